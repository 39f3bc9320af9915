#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "Vtb_cyc_top.h"
#include "tb_common.h"
#include "tb_cyc_channel.h"
#include "tb_cyc_lane.h"
#include "tb_cyc_narrow.h"
#include "tkd_cyc_model.h"
#include "tkd_sch_model.h"

namespace {

constexpr long kJobWatchdog = 60000;
constexpr long kBudget = 16384;
constexpr long kReadLatency = 3;
constexpr long kCycleTarget = 13000;

struct Outcome {
    bool valid = false;
    tkd_cyc::Result result;
    long cycles = 0;
};

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv) : rng_(seed) {
        context_ = std::make_unique<VerilatedContext>();
        context_->commandArgs(argc, argv);
        context_->randSeed(int(seed));
        context_->fatalOnError(false);
        top_ = std::make_unique<Vtb_cyc_top>(context_.get(), "tb_cyc_top");
        result_ = std::make_unique<TbResult>(context_.get(), name);
        top_->clk = 0;
        top_->rst_n = 0;
        idle_inputs();
        top_->eval();
    }

    ~Bench() { top_->final(); }

    TbResult& result() { return *result_; }
    long cycle() const { return cycle_; }
    std::mt19937_64& rng() { return rng_; }

    void reset(int cycles) {
        top_->rst_n = 0;
        for (int i = 0; i < cycles; ++i) tick();
        top_->rst_n = 1;
        for (int i = 0; i < 4; ++i) tick();
    }

    // capture stream of the analysis port, gap_share of the cycles without a pair
    void set_gaps(double share) { gap_share_ = share; }
    // pairs of an old stream still in flight when the next job starts
    void add_stale(unsigned lane, unsigned epoch, int pairs) {
        for (int i = 0; i < pairs; ++i) stale_.push_back({lane, epoch});
    }

    // cycles watched for a second result after each job, 0 lets the next job follow at once
    void set_tail(int cycles) { tail_ = cycles; }

    void set_thresholds(int rate, int hint) {
        top_->rate_th = uint16_t(rate);
        top_->hint_th = uint16_t(hint);
    }

    // runs one job to its result, abort_at counts cycles from the job handshake (negative for none)
    Outcome run_job(const std::vector<tkd_cyc::Sample>& capture, const tkd_cyc::Job& job, long abort_at = -1) {
        Outcome outcome;
        capture_ = &capture;
        passes_.clear();
        unexpected_results_ = 0;

        // job handshake
        top_->job_valid = 1;
        top_->job_lane = job.lane;
        top_->job_epoch = job.epoch;
        top_->job_clen = job.clen;
        top_->job_dcode = job.dcode;
        top_->job_bandwidth = job.bandwidth;
        long waited = 0;
        while (true) {
            top_->eval();
            const bool taken = top_->job_ready;
            tick();
            if (taken) break;
            if (++waited > kJobWatchdog) {
                result_->fail("job not taken within %ld cycles", kJobWatchdog);
                top_->job_valid = 0;
                return outcome;
            }
        }
        top_->job_valid = 0;
        const long start = cycle_;
        start_stream(job);

        // stream and wait
        while (cycle_ - start < kJobWatchdog) {
            const long elapsed = cycle_ - start;
            // a job past the default budget is aborted, as tkd_sch does, so that later jobs can run
            if (elapsed == kBudget && abort_at < 0) {
                result_->fail("no result within the budget of %ld cycles, job aborted", kBudget);
                abort_at = kBudget;
            }
            top_->job_abort = abort_at >= 0 && elapsed == abort_at;
            drive_stream();
            top_->eval();
            if (top_->cap_next && !next_seen_) {
                next_seen_ = true;
                next_release_ = cycle_ + kReadLatency;
            }
            if (top_->result_valid) {
                outcome.valid = true;
                outcome.cycles = elapsed;
                std::array<uint32_t, 3> words = {top_->result[0], top_->result[1], top_->result[2]};
                outcome.result = tkd_cyc::Result::unpack(words);
                tick();
                top_->job_abort = 0;
                cap_idle();
                break;
            }
            tick();
        }
        top_->job_abort = 0;
        cap_idle();
        if (!outcome.valid) result_->fail("no result within %ld cycles of the job start", kJobWatchdog);

        // a second result for the same job is a fault
        for (int i = 0; i < tail_; ++i) {
            top_->eval();
            if (top_->result_valid) ++unexpected_results_;
            tick();
        }
        result_->check(unexpected_results_ == 0, "extra result after the job");
        capture_ = nullptr;
        return outcome;
    }

    // an abort while no job runs must be ignored
    void idle_abort(int cycles) {
        top_->job_abort = 1;
        idle(cycles);
        top_->job_abort = 0;
        result_->count_check();
    }

    void idle(int cycles) {
        for (int i = 0; i < cycles; ++i) {
            top_->eval();
            if (top_->result_valid) result_->fail("result without a job at cycle %ld", cycle_);
            tick();
        }
    }

    int finish(long min_checks) { return result_->finish(min_checks); }

  private:
    void idle_inputs() {
        top_->job_valid = 0;
        top_->job_lane = 0;
        top_->job_epoch = 0;
        top_->job_clen = 0;
        top_->job_dcode = 0;
        top_->job_bandwidth = 0;
        top_->job_abort = 0;
        top_->rate_th = tkd_cyc::kRateThreshold;
        top_->hint_th = tkd_cyc::kHintThreshold;
        top_->other_req = 0;
        cap_idle();
    }

    void cap_idle() {
        top_->cap_valid = 0;
        top_->cap_first = 0;
        top_->cap_last = 0;
        top_->cap_data = uint64_t(rng_());
        top_->cap_lane = unsigned(rng_() & 7);
        top_->cap_epoch = unsigned(rng_() & 15);
    }

    // both passes follow one start, the second no earlier than the read latency after cyc_cap_next
    void start_stream(const tkd_cyc::Job& job) {
        const unsigned pairs = job.samples() / 2;
        for (int pass = 0; pass < 2; ++pass)
            for (unsigned p = 0; p < pairs; ++p) passes_.push_back(p);
        pairs_ = pairs;
        lead_ = int(kReadLatency);
        lane_ = job.lane;
        epoch_ = job.epoch;
        next_seen_ = false;
    }

    void drive_stream() {
        cap_idle();
        top_->other_req = unsigned(rng_() & 3) & unsigned(-int(gap_share_ > 0.0));
        if (!stale_.empty()) {
            top_->cap_valid = 1;
            top_->cap_lane = stale_.front().first;
            top_->cap_epoch = stale_.front().second;
            stale_.pop_front();
            return;
        }
        if (lead_ > 0) {
            --lead_;
            return;
        }
        if (passes_.empty() || capture_ == nullptr) return;
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        if (gap_share_ > 0.0 && unit(rng_) < gap_share_) return;
        const unsigned pair = passes_.front();
        if (passes_.size() == pairs_ && (!next_seen_ || cycle_ < next_release_)) return;
        passes_.pop_front();
        const auto& a = (*capture_)[2 * pair];
        const auto& b = (*capture_)[2 * pair + 1];
        top_->cap_valid = 1;
        top_->cap_lane = lane_;
        top_->cap_epoch = epoch_;
        top_->cap_first = pair == 0;
        top_->cap_last = pair == pairs_ - 1;
        top_->cap_data = uint64_t(uint16_t(a.re)) | uint64_t(uint16_t(a.im)) << 16 | uint64_t(uint16_t(b.re)) << 32 |
                         uint64_t(uint16_t(b.im)) << 48;
    }

    void tick() {
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
        top_->clk = 0;
        top_->eval();
        context_->timeInc(1);
        ++cycle_;
    }

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtb_cyc_top> top_;
    std::unique_ptr<TbResult> result_;
    std::mt19937_64 rng_;
    long cycle_ = 0;
    double gap_share_ = 0.0;
    const std::vector<tkd_cyc::Sample>* capture_ = nullptr;
    std::deque<unsigned> passes_;
    unsigned pairs_ = 0;
    int lead_ = 0;
    unsigned lane_ = 0;
    unsigned epoch_ = 0;
    std::deque<std::pair<unsigned, unsigned>> stale_;
    bool next_seen_ = false;
    long next_release_ = 0;

    int unexpected_results_ = 0;
    int tail_ = 64;
};

struct Case {
    std::string label;
    CycCapture capture;
    tkd_cyc::Job job;
};

Case make_case(std::mt19937_64& rng, const std::string& label, const std::string& cls, unsigned clen, double esn0,
               double alpha_low, double alpha_high, double offset_max = 0.01, int dcode_max = 2) {
    Case c;
    c.label = label;
    c.capture = cyc_capture(rng, int(2048u << clen), esn0, alpha_low, alpha_high, cls, offset_max, dcode_max);
    c.job.clen = clen;
    c.job.dcode = c.capture.dcode;
    c.job.bandwidth = c.capture.bins;
    c.job.lane = unsigned(rng() & 7);
    c.job.epoch = unsigned(rng() & 15);
    return c;
}

void print_result(const char* tag, const tkd_cyc::Result& r) {
    std::printf("    %s: status %u rate %08x offset %08x qual %d hint %u bank %u src %u lane %u epoch %u\n", tag, r.status,
                r.rate, r.offset, r.quality, r.hint, r.bank, r.source, r.lane, r.epoch);
}

bool compare(Bench& bench, const Case& c, const Outcome& outcome) {
    const tkd_cyc::Result expected = tkd_cyc::analyse(c.capture.samples, c.job);
    const bool same = outcome.valid && tkd_cyc::same_result(expected, outcome.result);
    bench.result().check(same, ("result of " + c.label + " differs from the model").c_str());
    if (!same) {
        print_result("expected", expected);
        if (outcome.valid) print_result("seen    ", outcome.result);
    }
    return same;
}

std::vector<Case> directed_cases(std::mt19937_64& rng) {
    std::vector<Case> cases;
    cases.push_back(make_case(rng, "qpsk 10 dB C 8192", "QPSK", 2, 10.0, 0.2, 0.35));
    cases.push_back(make_case(rng, "bpsk 8 dB C 4096", "BPSK", 1, 8.0, 0.2, 0.35, 0.05, 4));
    cases.push_back(make_case(rng, "8psk 15 dB C 2048", "8PSK", 0, 15.0, 0.2, 0.35));
    cases.push_back(make_case(rng, "16qam 12 dB C 8192", "16QAM", 2, 12.0, 0.25, 0.35, 0.02, 3));
    cases.push_back(make_case(rng, "qpsk roll-off 0.05 C 8192", "QPSK", 2, 15.0, 0.05, 0.05));
    Case wide = make_case(rng, "qpsk bandwidth beyond the window", "QPSK", 1, 10.0, 0.2, 0.35);
    wide.job.bandwidth = 1000u >> wide.job.dcode;
    cases.push_back(wide);
    Case narrow = make_case(rng, "qpsk bandwidth far too small", "QPSK", 2, 10.0, 0.2, 0.35);
    narrow.job.bandwidth = std::max(1u, narrow.job.bandwidth / 3);
    cases.push_back(narrow);
    cases.push_back(make_case(rng, "8psk 15 dB C 8192", "8PSK", 2, 15.0, 0.2, 0.35));

    // edge cases of the arithmetic: nothing at all, and a tone near full scale that saturates the powers
    Case silent = make_case(rng, "all-zero capture", "QPSK", 2, 10.0, 0.2, 0.35);
    for (auto& sample : silent.capture.samples) sample = {0, 0};
    cases.push_back(silent);
    Case tone = make_case(rng, "tone at full scale", "QPSK", 1, 10.0, 0.2, 0.35);
    for (size_t n = 0; n < tone.capture.samples.size(); ++n) {
        const std::complex<double> z = std::polar(0.97, 2.0 * M_PI * 0.0123 * double(n));
        tone.capture.samples[n] = {cyc_quantize(z.real()), cyc_quantize(z.imag())};
    }
    cases.push_back(tone);
    return cases;
}

int test_bitexact(const std::string& name, uint64_t seed, int argc, char** argv, double gaps) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.set_gaps(gaps);
    std::mt19937_64 rng(seed * 7 + 1);
    auto cases = directed_cases(rng);
    if (gaps > 0.0) cases.resize(3);
    std::map<unsigned, int> statuses;
    for (const Case& c : cases) {
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        compare(bench, c, outcome);
        statuses[outcome.result.status]++;
        std::printf("  %s: status %u, hint %u, bank %u, %ld cycles\n", c.label.c_str(), outcome.result.status,
                    outcome.result.hint, outcome.result.bank, outcome.cycles);
        bench.idle(int(rng() % 20));
    }
    return bench.finish(long(cases.size()) * 2);
}

int test_cycles(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 11 + 3);
    long worst = 0;
    for (unsigned clen : {2u, 1u, 0u}) {
        const Case c = make_case(rng, "C " + std::to_string(2048u << clen), "QPSK", clen, 10.0, 0.2, 0.35);
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        compare(bench, c, outcome);
        std::printf("  cycles per analysis at C %u: %ld (target %ld)\n", 2048u << clen, outcome.cycles, kCycleTarget);

        bench.result().check(outcome.valid && outcome.cycles <= kCycleTarget, "cycles per analysis above 13,000");
        worst = std::max(worst, outcome.cycles);
    }
    std::printf("  cycles per analysis, worst %ld\n", worst);
    return bench.finish(6);
}

int test_abort(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 13 + 5);
    for (long at : {0L, 5L, 1500L, 4100L, 6000L, 9000L, 11000L, 12200L}) {
        Case c = make_case(rng, "aborted job", "QPSK", unsigned(rng() % 3), 10.0, 0.2, 0.35);
        const Outcome aborted = bench.run_job(c.capture.samples, c.job, at);
        if (aborted.valid && aborted.cycles < at) {
            std::printf("  job ended at cycle %ld before the abort at %ld\n", aborted.cycles, at);
            compare(bench, c, aborted);
        } else {
            tkd_cyc::Result expected;
            expected.status = tkd_cyc::kAbort;
            expected.source = tkd_cyc::kLine;
            expected.lane = c.job.lane;
            expected.epoch = c.job.epoch;
            bench.result().check(aborted.valid && tkd_cyc::same_result(expected, aborted.result),
                                 "abort gives no ABORT result of the job's lane and epoch with other fields zero");
            bench.result().check(aborted.valid && aborted.cycles <= at + 1, "ABORT later than the next cycle");
            std::printf("  abort at cycle %ld: status %u in cycle %ld\n", at, aborted.result.status, aborted.cycles);
        }

        // an abort while idle is ignored, and the next job must be untouched by the aborted one
        bench.idle_abort(int(rng() % 20));
        const Case next = make_case(rng, "job after an abort", "BPSK", unsigned(rng() % 3), 12.0, 0.2, 0.35);
        compare(bench, next, bench.run_job(next.capture.samples, next.job));
    }

    // an abort in the cycle of a normal result is ignored
    const Case c = make_case(rng, "abort with the result", "QPSK", 2, 10.0, 0.2, 0.35);
    const Outcome first = bench.run_job(c.capture.samples, c.job);
    compare(bench, c, first);
    const Outcome again = bench.run_job(c.capture.samples, c.job, first.cycles);
    compare(bench, c, again);
    return bench.finish(30);
}

// every job follows the previous result in the next cycle, so the job clear meets a busy pipeline
int test_job_clear(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.set_tail(0);
    std::mt19937_64 rng(seed * 19 + 11);

    // back to back after normal results
    const Case lead = make_case(rng, "8psk ahead of a silent capture", "8PSK", 2, 15.0, 0.2, 0.35);
    const Outcome reference = bench.run_job(lead.capture.samples, lead.job);
    compare(bench, lead, reference);
    Case silent = make_case(rng, "silent capture right after a result", "QPSK", 2, 10.0, 0.2, 0.35);
    for (auto& sample : silent.capture.samples) sample = {0, 0};
    compare(bench, silent, bench.run_job(silent.capture.samples, silent.job));
    const Case bpsk = make_case(rng, "bpsk right after a result", "BPSK", 1, 10.0, 0.2, 0.35, 0.05, 4);
    compare(bench, bpsk, bench.run_job(bpsk.capture.samples, bpsk.job));

    // aborts while the last qualities are in flight, each followed at once by the next job
    int aborted_jobs = 0;
    for (long back = 1; back <= 12; ++back) {
        const long at = reference.cycles - back;
        const Outcome aborted = bench.run_job(lead.capture.samples, lead.job, at);
        if (aborted.valid && aborted.result.status != tkd_cyc::kAbort) {
            compare(bench, lead, aborted);
        } else {
            tkd_cyc::Result expected;
            expected.status = tkd_cyc::kAbort;
            expected.source = tkd_cyc::kLine;
            expected.lane = lead.job.lane;
            expected.epoch = lead.job.epoch;
            bench.result().check(aborted.valid && tkd_cyc::same_result(expected, aborted.result),
                                 "abort gives no ABORT result of the job's lane and epoch with other fields zero");
            ++aborted_jobs;
        }
        const char* classes[3] = {"QPSK", "8PSK", "BPSK"};
        const Case next = make_case(rng, "job right after an abort", classes[back % 3], unsigned(rng() % 3), 12.0,
                                    0.2, 0.35);
        compare(bench, next, bench.run_job(next.capture.samples, next.job));
    }
    std::printf("  %d of 12 late aborts taken\n", aborted_jobs);
    bench.result().check(aborted_jobs >= 10, "late aborts taken");
    return bench.finish(30);
}

// tkd_cap may still deliver a few pairs of an aborted stream after the next job has started
int test_stale_epoch(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 17 + 7);
    Case first = make_case(rng, "epoch 15", "QPSK", 2, 10.0, 0.2, 0.35);
    first.job.lane = 5;
    first.job.epoch = 15;
    const Outcome aborted = bench.run_job(first.capture.samples, first.job, 3000);
    bench.result().check(aborted.valid && aborted.result.status == tkd_cyc::kAbort && aborted.result.epoch == 15,
                         "abort of the old epoch");

    // same lane, the epoch wraps to 0 with a new capture
    Case second = make_case(rng, "epoch 0 after stale pairs of epoch 15", "8PSK", 2, 15.0, 0.2, 0.35);
    second.job.lane = 5;
    second.job.epoch = 0;
    bench.add_stale(5, 15, 6);
    compare(bench, second, bench.run_job(second.capture.samples, second.job));
    bench.idle(200);

    // another lane's pairs ahead of the stream
    Case third = make_case(rng, "epoch 1 after stale pairs of lane 2", "QPSK", 2, 12.0, 0.2, 0.35);
    third.job.lane = 5;
    third.job.epoch = 1;
    bench.add_stale(2, 1, 4);
    compare(bench, third, bench.run_job(third.capture.samples, third.job));
    return bench.finish(5);
}

struct Row {
    int within = 0;
    int unknown = 0;
    int wrong = 0;
    int count = 0;
    int differ = 0;
    std::vector<double> errors;
};

// a capture reported as unknown counts as outside, every result is also compared with the model
Row sweep(Bench& bench, uint64_t seed, unsigned clen, double esn0_db, double alpha_low, double alpha_high, int captures) {
    std::mt19937_64 rng(seed);
    Row row;
    for (int i = 0; i < captures; ++i) {
        Case c = make_case(rng, "capture " + std::to_string(i), "QPSK", clen, esn0_db, alpha_low, alpha_high);
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        if (!compare(bench, c, outcome)) ++row.differ;
        ++row.count;
        if (!outcome.valid || outcome.result.status != tkd_cyc::kOk) {
            ++row.unknown;
            row.errors.push_back(std::numeric_limits<double>::infinity());
            continue;
        }
        const double error = std::fabs(outcome.result.rate / 4294967296.0 - c.capture.rate) / c.capture.rate;
        row.errors.push_back(error);
        if (error <= 2.5e-4) ++row.within;
        if (error > 2.5e-3) ++row.wrong;
    }
    std::sort(row.errors.begin(), row.errors.end());
    return row;
}

void print_row(unsigned clen, double esn0_db, const Row& row) {
    const double p95 = row.errors[size_t(std::ceil(0.95 * row.count)) - 1];
    char text[32] = "unknown";
    if (std::isfinite(p95)) std::snprintf(text, sizeof text, "%.2e", p95);
    std::printf("  captures C %5u Es/N0 %4.1f dB: within 2.5e-4 %.3f (%d of %d), 95th percentile %s, unknown %d, "
                "differing from the model %d\n",
                2048u << clen, esn0_db, double(row.within) / row.count, row.within, row.count, text, row.unknown,
                row.differ);
}

int test_rate_accuracy(const std::string& name, uint64_t seed, int argc, char** argv, int captures) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    for (double esn0 : {6.0, 10.0}) {
        for (unsigned clen : {2u, 1u, 0u}) {
            if (esn0 > 6.0 && clen != 2) continue;
            const Row row = sweep(bench, 20261221 + clen * 1000 + unsigned(esn0), clen, esn0, 0.2, 0.35, captures);
            print_row(clen, esn0, row);
            if (clen == 2) bench.result().check(row.within >= 0.95 * row.count, "C 8192 below 95% within 2.5e-4");
        }
    }
    return bench.finish(long(captures) * 4 * 2 + 2);
}

int test_unknown_rate(const std::string& name, uint64_t seed, int argc, char** argv, int captures) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Row row = sweep(bench, 5, 2, 15.0, 0.05, 0.05, captures);
    std::printf("  captures roll-off 0.05, C 8192, 15 dB: unknown %d, within 2.5e-4 %d, reported with an error above "
                "2.5e-3 %d, of %d, differing from the model %d\n",
                row.unknown, row.within, row.wrong, row.count, row.differ);
    bench.result().check(row.wrong == 0, "roll-off 0.05 reported with a wrong rate");
    return bench.finish(long(captures) * 2 + 1);
}

// two adjacent carriers of equal power inside one occupied bandwidth
int test_merged_carriers(const std::string& name, uint64_t seed, int argc, char** argv, int captures) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 31 + 9);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::normal_distribution<double> gauss(0.0, 1.0);
    int unknown = 0, one_rate = 0, wrong = 0, differ = 0;
    for (int i = 0; i < captures; ++i) {
        double rate[2], alpha[2], width[2];
        for (int k = 0; k < 2; ++k) {
            alpha[k] = 0.2 + 0.15 * unit(rng);
            width[k] = 0.16 + 0.08 * unit(rng);
            rate[k] = width[k] / (1.0 + alpha[k]);
        }
        const double total = width[0] + width[1];
        const double centre[2] = {-total / 2 + width[0] / 2, total / 2 - width[1] / 2};
        Case c;
        c.label = "merged carriers " + std::to_string(i);
        c.job.clen = 2;
        c.job.dcode = unsigned(rng() % 3);
        c.job.lane = unsigned(rng() & 7);
        c.job.epoch = unsigned(rng() & 15);
        c.job.bandwidth = unsigned(std::lround(total * (1.0 + 0.03 * gauss(rng)) * (1024 >> c.job.dcode)));
        std::vector<std::complex<double>> x(8192, 0.0);
        for (int k = 0; k < 2; ++k) {
            const double sps = 1.0 / rate[k];
            const auto part = cyc_waveform(rng, "QPSK", int(8192 / sps) + 60, sps, alpha[k], k ? 60.0 : 15.0, unit(rng),
                                           centre[k], 0.25 / std::sqrt(2.0));
            for (int n = 0; n < 8192; ++n) x[n] += part[n];
        }
        c.capture.samples.resize(8192);
        for (int n = 0; n < 8192; ++n) c.capture.samples[n] = {cyc_quantize(x[n].real()), cyc_quantize(x[n].imag())};
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        if (!compare(bench, c, outcome)) ++differ;
        if (!outcome.valid || outcome.result.status != tkd_cyc::kOk) {
            ++unknown;
            continue;
        }
        const double seen = outcome.result.rate / 4294967296.0;
        const bool near = std::fabs(seen - rate[0]) <= 2.5e-3 * rate[0] || std::fabs(seen - rate[1]) <= 2.5e-3 * rate[1];
        near ? ++one_rate : ++wrong;
    }
    std::printf("  captures two merged carriers, C 8192, 15 dB: unknown %d, OK with the rate of one carrier %d, OK with "
                "a wrong rate %d, of %d, differing from the model %d\n",
                unknown, one_rate, wrong, captures, differ);
    bench.result().check(wrong == 0, "merged carriers reported with a wrong rate");
    return bench.finish(long(captures) * 2 + 1);
}

// offset of the line that sets the hint against the channel's offset, in units of the symbol rate. each bound
// is twice the 95th percentile of the floating-point prototype for the class and es/n0 (make -C dv/model/py hint)
int test_offset_interp(const std::string& name, uint64_t seed, int argc, char** argv, int captures) {
    struct Group {
        const char* cls;
        unsigned hint;
        double esn0_db;
        double bound;
    };
    const Group groups[] = {{"BPSK", tkd_cyc::kPsk2, 15.0, 4.4e-6},
                            {"QPSK", tkd_cyc::kPsk4, 15.0, 8.8e-6},
                            {"8PSK", tkd_cyc::kPsk8, 15.0, 1.6e-5},
                            {"QPSK", tkd_cyc::kPsk4, 10.0, 1.46e-5}};
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 19 + 11);
    for (const Group& group : groups) {
        std::vector<double> errors;
        int hinted = 0, interpolated = 0, differ = 0;
        for (int i = 0; i < captures; ++i) {
            const Case c = make_case(rng, std::string(group.cls) + " capture " + std::to_string(i), group.cls, 2,
                                     group.esn0_db, 0.2, 0.35);
            const Outcome outcome = bench.run_job(c.capture.samples, c.job);
            if (!compare(bench, c, outcome)) ++differ;
            if (!outcome.valid || outcome.result.hint != group.hint) {
                errors.push_back(std::numeric_limits<double>::infinity());
                continue;
            }
            ++hinted;
            const tkd_cyc::Result model = tkd_cyc::analyse(c.capture.samples, c.job);
            if (model.lines[group.hint - 1].interpolated) ++interpolated;
            const double offset = double(int32_t(outcome.result.offset)) / 4294967296.0;
            errors.push_back(std::fabs(offset - c.capture.offset) / c.capture.rate);
        }
        std::sort(errors.begin(), errors.end());
        const double p95 = errors[size_t(std::ceil(0.95 * captures)) - 1];
        std::printf("  captures %s %4.1f dB: hint %u in %d of %d, interpolated %d, offset error 95th percentile %.2e of "
                    "Rs (bound %.2e), largest %.2e, differing from the model %d\n",
                    group.cls, group.esn0_db, group.hint, hinted, captures, interpolated, p95, group.bound,
                    errors.back(), differ);
        bench.result().check(p95 <= group.bound, "offset error above the bound at the 95th percentile");
    }
    return bench.finish(long(captures) * 4 + 4);
}

// carriers of 2 to 40 bins of fs/4096 through the tkd_psd model at 4 and 16 frames, then at 16 frames the narrow
// ones through the tkd_ddc model and tkd_cyc at the decimation their measured width gives (D = 256 up to 8 bins,
// 128 up to 16)
constexpr double kNarrowFs = 450e6;
constexpr double kNarrowRateMin = 500e3;
// carriers this far below the lowest rate of the block must never be reported with a rate
constexpr double kNarrowBelow = 0.99 * kNarrowRateMin;

// analyses, within 2.5e-4 and wrong of one group of carriers
struct NarrowCount {
    int jobs = 0;
    int within = 0;
    int wrong = 0;
};

struct NarrowRow {
    int found = 0;
    int missed = 0;
    int jobs = 0;
    int within = 0;
    int wrong = 0;
    int differ = 0;
    int status[8] = {};
    double error_sum = 0.0;
    int error_low = 1 << 20;
    int error_high = -(1 << 20);
    // tkd_cyc alone and the rate the block takes after its confirmation, per roll-off 0.1, 0.2 and 0.35, for
    // carriers inside the rate range of the block
    NarrowCount single[3];
    NarrowCount block[3];
    int confirming = 0;
    int block_wrong = 0;
    // carriers below the rate range, and those of them reported OK
    int below = 0;
    int below_ok = 0;
    // the bit-true model on the same captures 16 times louder
    int loud_within = 0;
    int loud_wrong = 0;
};

double narrow_error(uint32_t rate, double truth) { return std::fabs(rate / 4294967296.0 - truth) / truth; }

Case narrow_case(std::mt19937_64& rng, NarrowChannel& channel, const NarrowCarrier& carrier, unsigned dcode, int index) {
    Case c;
    c.label = "narrow carrier " + std::to_string(index);
    c.capture = narrow_capture(channel, carrier, dcode);
    c.job.clen = 2;
    c.job.dcode = dcode;
    c.job.bandwidth = carrier.width;
    c.job.lane = unsigned(rng() & 7);
    c.job.epoch = unsigned(rng() & 15);
    return c;
}

std::map<std::pair<unsigned, int>, NarrowRow> narrow_sweep(Bench& bench, uint64_t seed, int trials, int* outside) {
    const double widths[] = {2, 3, 4, 5, 6, 8, 10, 13, 16, 20, 28, 40};
    std::mt19937_64 rng(seed * 13 + 5);
    // the confirming captures draw from their own generator, so the first captures do not depend on them
    std::mt19937_64 confirm_rng(seed * 29 + 3);
    const int level = tkd_sch::confirm_level(tkd_cyc::kRateThreshold);
    std::map<std::pair<unsigned, int>, NarrowRow> rows;
    std::printf("  width error of tkd_psd against the occupied bandwidth, bins of fs/4096: mean [lowest, highest]\n");
    for (unsigned fcode : {1u, 3u}) {
        for (double esn0 : {6.0, 15.0}) {
            NarrowRow& row = rows[{2u << fcode, int(esn0)}];
            for (double width : widths) {
                std::printf("  frames %2u Es/N0 %4.1f dB width %4.1f:", 2u << fcode, esn0, width);
                for (double alpha : {0.1, 0.2, 0.35}) {
                    int sum = 0, count = 0, low = 1 << 20, high = -(1 << 20);
                    for (int t = 0; t < trials; ++t) {
                        const long length = long(4 * kNarrowPoints) << fcode;
                        const long lane_span = (8192L + kNarrowSettle + 64) * 256;
                        NarrowChannel channel(rng, width, alpha, esn0, length + lane_span);
                        const NarrowCarrier carrier = narrow_measure(channel, width, fcode);
                        if (!carrier.found) {
                            ++row.missed;
                            continue;
                        }
                        const int error = int(std::lround(carrier.width - width));
                        sum += error;
                        ++count;
                        low = std::min(low, error);
                        high = std::max(high, error);
                        if (width > 16) continue;
                        ++row.found;
                        row.error_sum += error;
                        row.error_low = std::min(row.error_low, error);
                        row.error_high = std::max(row.error_high, error);
                        // the rate window spans (B - margin) / 1.5 to (B + margin) / 0.95
                        const double rate_bins = width / (1.0 + alpha);
                        const double margin = tkd_cyc::kWidthMargin;
                        if (fcode == 3 && (rate_bins < (carrier.width - margin) / 1.5 ||
                                           rate_bins > (carrier.width + margin) / 0.95)) {
                            ++*outside;
                        }
                        // the lane capture takes up to 2.1 million adc samples, so only the default of 16 frames is analysed
                        if (carrier.width > 16 || fcode != 3) continue;

                        const unsigned dcode = carrier.width <= 8 ? 6 : 5;
                        const Case c = narrow_case(rng, channel, carrier, dcode, row.jobs);
                        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
                        if (!compare(bench, c, outcome)) ++row.differ;
                        ++row.jobs;
                        const int rolloff = alpha < 0.15 ? 0 : alpha < 0.3 ? 1 : 2;
                        const double symbol_rate = c.capture.rate * kNarrowFs / double(4u << dcode);
                        const bool in_range = symbol_rate >= kNarrowRateMin;
                        std::vector<tkd_cyc::Sample> loud = c.capture.samples;
                        for (auto& sample : loud) {
                            sample = {int16_t(std::clamp(sample.re * 16, -32768, 32767)),
                                      int16_t(std::clamp(sample.im * 16, -32768, 32767))};
                        }
                        const tkd_cyc::Result louder = tkd_cyc::analyse(loud, c.job);
                        if (louder.status == tkd_cyc::kOk) {
                            const double loud_error = narrow_error(louder.rate, c.capture.rate);
                            row.loud_within += loud_error <= 2.5e-4;
                            row.loud_wrong += loud_error > 2.5e-3;
                        }
                        if (in_range) ++row.single[rolloff].jobs;
                        if (in_range) ++row.block[rolloff].jobs;
                        if (symbol_rate < kNarrowBelow) ++row.below;
                        if (!outcome.valid) continue;
                        const tkd_cyc::Result& first = outcome.result;
                        ++row.status[first.status & 7];
                        if (first.status != tkd_cyc::kOk) continue;
                        if (symbol_rate < kNarrowBelow) ++row.below_ok;
                        const double relative = narrow_error(first.rate, c.capture.rate);
                        row.within += relative <= 2.5e-4;
                        if (in_range) row.single[rolloff].within += relative <= 2.5e-4;
                        if (relative > 2.5e-3) {
                            ++row.wrong;
                            if (in_range) ++row.single[rolloff].wrong;
                            std::printf(" [rate %.4f of %.4f, D %u, Q %d]", first.rate / 4294967296.0, c.capture.rate,
                                        4u << dcode, first.quality);
                        }

                        // tkd_sch takes a first rate below the confirm level only when a second capture repeats it
                        uint32_t taken = first.rate;
                        if (!tkd_sch::rate_certain(first.quality, level)) {
                            NarrowChannel later(channel, confirm_rng, lane_span);
                            const Case again = narrow_case(confirm_rng, later, carrier, dcode, row.jobs);
                            const Outcome second = bench.run_job(again.capture.samples, again.job);
                            if (!compare(bench, again, second)) ++row.differ;
                            ++row.confirming;
                            if (!second.valid || second.result.status != tkd_cyc::kOk ||
                                !tkd_sch::rate_agrees(first.rate, second.result.rate)) {
                                continue;
                            }
                            taken = second.result.rate;
                        }
                        const double block_error = narrow_error(taken, c.capture.rate);
                        if (in_range) row.block[rolloff].within += block_error <= 2.5e-4;
                        if (block_error > 2.5e-3) {
                            ++row.block_wrong;
                            if (in_range) ++row.block[rolloff].wrong;
                            std::printf(" [rate taken %.4f of %.4f, D %u]", taken / 4294967296.0, c.capture.rate,
                                        4u << dcode);
                        }
                    }
                    if (count) std::printf("  a %.2f %+5.2f [%+d, %+d]", alpha, double(sum) / count, low, high);
                    else std::printf("  a %.2f not found", alpha);
                }
                std::printf("\n");
            }
        }
    }
    return rows;
}

void print_narrow(const std::map<std::pair<unsigned, int>, NarrowRow>& rows) {
    for (const auto& entry : rows) {
        const NarrowRow& row = entry.second;
        std::printf("  captures frames %2u Es/N0 %2d dB, up to 16 bins: found %d, missed %d, width error mean %+.2f "
                    "[%+d, %+d]; %d analyses: OK %d, within 2.5e-4 %d (%.3f), wrong %d, LOW_QUALITY %d, BANDWIDTH %d, "
                    "LOW_SPS %d, differing from the model %d\n",
                    entry.first.first, entry.first.second, row.found, row.missed,
                    row.found ? row.error_sum / row.found : 0.0, row.error_low, row.error_high, row.jobs,
                    row.status[tkd_cyc::kOk], row.within, row.jobs ? double(row.within) / row.jobs : 0.0, row.wrong,
                    row.status[tkd_cyc::kLowQuality], row.status[tkd_cyc::kBandwidth], row.status[tkd_cyc::kLowSps],
                    row.differ);
        if (row.jobs == 0) continue;
        const char* names[3] = {"0.1", "0.2", "0.35"};
        std::printf("    model on the captures 16 times louder: within 2.5e-4 %d, wrong %d\n", row.loud_within,
                    row.loud_wrong);
        std::printf("    below 495 ksym/s: %d, reported OK %d; confirming captures %d, rates taken wrong %d\n", row.below,
                    row.below_ok, row.confirming, row.block_wrong);
        std::printf("    from 500 ksym/s, tkd_cyc alone:");
        for (int r = 0; r < 3; ++r) {
            std::printf(" roll-off %s within %d of %d, wrong %d;", names[r], row.single[r].within, row.single[r].jobs,
                        row.single[r].wrong);
        }
        std::printf("\n    from 500 ksym/s, rate taken by tkd_sch:");
        for (int r = 0; r < 3; ++r) {
            std::printf(" roll-off %s within %d of %d, wrong %d;", names[r], row.block[r].within, row.block[r].jobs,
                        row.block[r].wrong);
        }
        std::printf("\n");
    }
}

// no narrow carrier is reported with a wrong rate, by tkd_cyc alone or after the confirmation of tkd_sch, none far
// below the rate range of the block is reported OK, and at 16 frames the measured width puts the symbol rate inside
// the rate window
void check_narrow(Bench& bench, const std::map<std::pair<unsigned, int>, NarrowRow>& rows) {
    for (const auto& entry : rows) {
        const NarrowRow& row = entry.second;
        bench.result().check(row.wrong == 0, "narrow carrier reported with a wrong rate");
        bench.result().check(row.block_wrong == 0, "narrow carrier taken with a wrong rate after the confirmation");
        bench.result().check(row.below_ok == 0, "narrow carrier below the rate range reported OK");
    }
}

int test_narrow_rate(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    int outside = 0;
    const auto rows = narrow_sweep(bench, seed, trials, &outside);
    print_narrow(rows);
    check_narrow(bench, rows);
    int jobs = 0;
    for (const auto& entry : rows) jobs += entry.second.jobs;
    std::printf("  carriers at 16 frames whose rate lies outside the window of their measured width: %d\n", outside);
    bench.result().check(outside == 0, "rate outside the window of the measured width at 16 frames");
    bench.result().check(jobs >= 80, "fewer than 80 narrow analyses");
    return bench.finish(jobs + 6);
}

// 95% of the narrow carriers of roll-off 0.2 to 0.35 from 500 ksym/s within 2.5e-4 at 6 dB, from tkd_cyc alone as
// for the wide ones. Roll-off 0.1 and the rates below the range stay in the sweep for the checks of check_narrow.
int test_narrow_accuracy(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    int outside = 0;
    const auto rows = narrow_sweep(bench, seed + 1, trials, &outside);
    print_narrow(rows);
    check_narrow(bench, rows);
    for (const auto& entry : rows) {
        const NarrowRow& row = entry.second;
        if (entry.first.second != 6 || row.jobs == 0) continue;
        const int jobs = row.single[1].jobs + row.single[2].jobs;
        const int within = row.single[1].within + row.single[2].within;
        std::printf("  captures roll-off 0.2 to 0.35 from 500 ksym/s at 6 dB: within 2.5e-4 %d of %d (%.3f)\n", within,
                    jobs, jobs ? double(within) / jobs : 0.0);
        bench.result().check(jobs >= 15, "fewer than 15 narrow carriers of roll-off 0.2 to 0.35 inside the rate range");
        bench.result().check(within >= 0.95 * jobs, "narrow carriers at 6 dB below 95% within 2.5e-4");
    }
    return bench.finish(3);
}

// the bpsk carrier of the eight-lane scenario at D = 4, with the carriers beside it in the outer half of its lane.
// the x^2 line must set the hint and the offset, and the rate must come from the |x|^2 line
int test_bpsk_hint(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    constexpr double kFs = 450e6;
    constexpr double kRateBound = 2.5e-4;
    // offset error in units of Rs, twice the prototype figure of bpsk x^2 at 6 dB
    constexpr double kOffsetBound = 1.62e-5;
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 23 + 3);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    int hinted = 0, rate_within = 0, offset_within = 0, differ = 0, jobs = 0;
    double worst_rate = 0.0, worst_offset = 0.0;
    for (int t = 0; t < trials; ++t) {
        const unsigned clen = unsigned(t % 3);
        const unsigned length = 2048u << clen;
        // centre anywhere within half a tkd_psd bin of the scenario's
        const double jitter = (unit(rng) - 0.5) / 4096.0;
        const SceneCarrier bpsk = {"BPSK", 25.4e6 / kFs, 0.21, -105e6 / kFs + jitter, -12.0};
        const std::vector<SceneCarrier> carriers = {
            bpsk,
            {"16QAM", 31e6 / kFs, 0.29, -160e6 / kFs, -13.0},
            {"BPSK", 13.6e6 / kFs, 0.275, -60e6 / kFs, -14.0},
            {"16QAM", 8e6 / kFs, 0.25, -30e6 / kFs, -17.0},
        };
        AdcScene scene(rng, carriers, -40.0, 4L * (length + kSceneSettle + 64));
        const int bin = int(std::lround(bpsk.centre * 4096.0));

        Case c;
        c.label = "bpsk beside carriers " + std::to_string(t);
        c.capture.samples = scene_capture(scene, bin, 0, length);
        c.capture.rate = 4.0 * bpsk.rate;
        c.capture.offset = 4.0 * (bpsk.centre - double(bin) / 4096.0);
        c.job.clen = clen;
        c.job.dcode = 0;
        c.job.bandwidth = unsigned(std::lround(bpsk.rate * (1.0 + bpsk.rolloff) * 4096.0)) - 3 + unsigned(rng() % 7);
        c.job.lane = unsigned(rng() & 7);
        c.job.epoch = unsigned(rng() & 15);
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        if (!compare(bench, c, outcome)) ++differ;
        ++jobs;
        if (!outcome.valid) continue;
        const tkd_cyc::Result& r = outcome.result;
        const double rate_error = std::fabs(r.rate / 4294967296.0 - c.capture.rate) / c.capture.rate;
        const double offset_error = std::fabs(double(int32_t(r.offset)) / 4294967296.0 - c.capture.offset) / c.capture.rate;
        const bool rate_ok = r.status == tkd_cyc::kOk && rate_error <= kRateBound;
        const bool offset_ok = offset_error <= kOffsetBound;
        hinted += r.hint == tkd_cyc::kPsk2;
        rate_within += rate_ok;
        offset_within += offset_ok;
        worst_rate = std::max(worst_rate, rate_error);
        worst_offset = std::max(worst_offset, offset_error);
        std::printf("  C %5u: status %u hint %u rate error %.2e offset error %.2e of Rs (angle %d)\n", length, r.status,
                    r.hint, rate_error, offset_error, tkd_cyc::analyse(c.capture.samples, c.job).angle);
        bench.result().check(r.hint == tkd_cyc::kPsk2, "bpsk carrier without the PSK2 hint");
        bench.result().check(rate_ok, "bpsk rate not OK within 2.5e-4");
        bench.result().check(offset_ok, "bpsk offset error above the bound");
    }
    std::printf("  captures bpsk beside carriers, D 4: hint PSK2 %d, rate within 2.5e-4 %d (largest %.2e), offset within "
                "%.2e of Rs %d (largest %.2e), of %d, differing from the model %d\n",
                hinted, rate_within, worst_rate, kOffsetBound, offset_within, worst_offset, jobs, differ);
    return bench.finish(long(trials) * 4);
}

// 32APSK carriers at D = 4, tuned 0.4% to 1.5% of the rate off, must give no line hint. The offset is then the
// centroid, the model's angle in the upper half of the word.
int test_apsk_hint(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    constexpr double kFs = 450e6;
    constexpr double kPower = -12.0;
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 29 + 7);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    int none = 0, psk8 = 0, psk8_near_zero = 0, rate_within = 0, differ = 0;
    double worst_offset = 0.0;
    for (int t = 0; t < trials; ++t) {
        // three of every four at C = 4,096, the others at 2,048
        const unsigned clen = t % 4 == 3 ? 0u : 1u;
        const unsigned length = 2048u << clen;
        const double rate = (23e6 + 5e6 * unit(rng)) / kFs;
        const double rolloff = 0.2 + 0.15 * unit(rng);
        const double esn0 = 20.0 + 10.0 * unit(rng);
        const double detune = (0.004 + 0.011 * unit(rng)) * (unit(rng) < 0.5 ? -1.0 : 1.0) * rate;
        const int bin = int(rng() % 2001) - 1000;
        const SceneCarrier apsk = {"32APSK", rate, rolloff, double(bin) / 4096.0 + detune, kPower};
        AdcScene scene(rng, {apsk}, kPower - esn0 - 10.0 * std::log10(rate), 4L * (length + kSceneSettle + 64));

        Case c;
        c.label = "32apsk capture " + std::to_string(t);
        c.capture.samples = scene_capture(scene, bin, 0, length);
        c.capture.rate = 4.0 * rate;
        c.capture.offset = 4.0 * detune;
        c.job.clen = clen;
        c.job.dcode = 0;
        c.job.bandwidth = unsigned(std::lround(rate * (1.0 + rolloff) * 4096.0)) - 3 + unsigned(rng() % 7);
        c.job.lane = unsigned(rng() & 7);
        c.job.epoch = unsigned(rng() & 15);
        const Outcome outcome = bench.run_job(c.capture.samples, c.job);
        if (!compare(bench, c, outcome)) ++differ;
        if (!outcome.valid) continue;

        const tkd_cyc::Result& r = outcome.result;
        const tkd_cyc::Result model = tkd_cyc::analyse(c.capture.samples, c.job);
        const double offset = double(int32_t(r.offset)) / 4294967296.0;
        const double offset_error = std::fabs(offset - c.capture.offset) / c.capture.rate;
        const double rate_error = std::fabs(r.rate / 4294967296.0 - c.capture.rate) / c.capture.rate;
        none += r.hint == tkd_cyc::kNone;
        psk8 += r.hint == tkd_cyc::kPsk8;
        psk8_near_zero += r.hint == tkd_cyc::kPsk8 && std::fabs(offset) < 1e-4 * c.capture.rate;
        rate_within += r.status == tkd_cyc::kOk && rate_error <= 2.5e-4;
        worst_offset = std::max(worst_offset, offset_error);
        std::printf("  C %5u Es/N0 %4.1f dB: status %u hint %u src %u rate error %.2e offset %+.2e of Rs (true %+.2e), "
                    "x^8 quality %d\n",
                    length, esn0, r.status, r.hint, r.source, rate_error, offset / c.capture.rate,
                    c.capture.offset / c.capture.rate, model.lines[2].quality);
        bench.result().check(r.hint == tkd_cyc::kNone, "32apsk carrier with a line hint");
        bench.result().check(r.source == tkd_cyc::kCentroid, "32apsk offset not from the centroid");
        bench.result().check(r.offset == uint32_t(model.angle) << 16, "32apsk offset differs from the model's centroid");
    }
    std::printf("  captures 32apsk, D 4: hint NONE %d, PSK8 %d (offset within 1e-4 of Rs from zero %d), rate within "
                "2.5e-4 %d, largest offset error %.2e of Rs, of %d, differing from the model %d\n",
                none, psk8, psk8_near_zero, rate_within, worst_offset, trials, differ);
    return bench.finish(long(trials) * 4);
}

// APSK carriers of a fixed lane at D = 4 and 4.0 samples per symbol, roll-off 0.2, Es/N0 16 to 17 dB, at every
// capture length. Half are tuned exactly to the carrier, half up to half a tkd_psd bin off it. The centroid offset
// must leave the front rotator within the 1/32 of the rate that the APSK offset estimate of tkd_car can take.
int test_centroid_range(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    constexpr double kFs = 450e6;
    constexpr double kPower = -12.0;
    constexpr double kRate = 28.125e6 / kFs;
    constexpr double kRange = 1.0 / 32.0;
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 31 + 5);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    int differ = 0, total = 0, measured = 0;
    for (unsigned clen : {0u, 1u, 2u}) {
        const unsigned length = 2048u << clen;
        const int count = clen == 0 ? trials : trials / 2;
        int outside = 0;
        std::vector<double> errors;
        for (int t = 0; t < count; ++t) {
            const char* cls = t % 2 ? "16APSK" : "32APSK";
            const double esn0 = 16.0 + unit(rng);
            const double detune = t % 4 < 2 ? 0.0 : (unit(rng) - 0.5) / 4096.0;
            const int bin = int(rng() % 2001) - 1000;
            const SceneCarrier apsk = {cls, kRate, 0.2, double(bin) / 4096.0 + detune, kPower};
            AdcScene scene(rng, {apsk}, kPower - esn0 - 10.0 * std::log10(kRate), 4L * (length + kSceneSettle + 64));

            Case c;
            c.label = std::string(cls) + " capture " + std::to_string(t) + " of C " + std::to_string(length);
            c.capture.samples = scene_capture(scene, bin, 0, length);
            c.capture.rate = 4.0 * kRate;
            c.capture.offset = 4.0 * detune;
            c.job.clen = clen;
            c.job.dcode = 0;
            c.job.bandwidth = unsigned(std::ceil(kRate * 1.2 * 4096.0));
            c.job.lane = unsigned(rng() & 7);
            c.job.epoch = unsigned(rng() & 15);
            const Outcome outcome = bench.run_job(c.capture.samples, c.job);
            ++total;
            if (!compare(bench, c, outcome)) ++differ;
            if (!outcome.valid) continue;

            const tkd_cyc::Result& r = outcome.result;
            bench.result().check(r.source == tkd_cyc::kCentroid, (c.label + " offset not from the centroid").c_str());
            if (r.source != tkd_cyc::kCentroid) continue;
            const double error = (double(int32_t(r.offset)) / 4294967296.0 - c.capture.offset) / c.capture.rate;
            ++measured;
            errors.push_back(std::fabs(error));
            if (std::fabs(error) >= kRange) {
                ++outside;
                std::printf("  %s, Es/N0 %.1f dB, detune %+.2e of Rs: centroid angle %d, offset error %+.3e of Rs\n",
                            c.label.c_str(), esn0, c.capture.offset / c.capture.rate, int(int16_t(r.offset >> 16)),
                            error);
            }
            bench.result().check(std::fabs(error) < kRange,
                                 (c.label + " centroid offset beyond 1/32 of the rate").c_str());
        }
        std::sort(errors.begin(), errors.end());
        const double p95 = errors.empty() ? 0.0 : errors[size_t(0.95 * double(errors.size() - 1))];
        std::printf("  captures apsk, D 4, C %u: %zu with the centroid, 95th percentile %.2e, largest %.2e of Rs, "
                    "%d at 1/32 or beyond, of %d\n",
                    length, errors.size(), p95, errors.empty() ? 0.0 : errors.back(), outside, count);
    }
    std::printf("  captures apsk: %d analyses, differing from the model %d\n", total, differ);
    bench.result().check(measured == total, "not every capture gave a centroid offset");
    return bench.finish(long(total) * 3);
}


// roll-off bank of the tkd_cyc page from the entry width B and the rate in bins of fs/4096, without the extra bin
// and the floor as the rule stood before
unsigned page_bank(unsigned width, double rate_bins, bool narrow_floor) {
    const double bandwidth = narrow_floor ? width + 1.0 : width;
    unsigned bank = 0;
    for (int b = 0; b <= 5; ++b) bank += 40.0 * bandwidth >= rate_bins * (43 + 2 * b);
    if (narrow_floor && width <= 32) bank = std::max(bank, 3u);
    return bank;
}

// decimation code of tkd_sch for an entry width
unsigned sch_dcode(unsigned width) {
    unsigned dcode = 0;
    for (unsigned d = 0; d <= 6; ++d) {
        if (width <= (512u >> d)) dcode = d;
    }
    return dcode;
}

// edge settings after reset, and the raised ones of the eight-lane tests
const TkdPsdThresholds kBankEdges[2] = {{0x080, 0x040, 0x040, 4}, {0x1A9, 0x100, 0x0AA, 4}};
const char* const kBankEdgeNames[2] = {"default", "raised"};

// the louder level is the highest Es/N0 up to 40 dB at which the carrier stays near 700 rms at the adc
double bank_esn0(int level, double occupied, double alpha) {
    if (level == 0) return 25.0;
    const double sps = kNarrowPoints * (1.0 + alpha) / occupied;
    const double loudest = 10.0 * std::log10(700.0 * 700.0 * sps / (2.0 * kNarrowNoise * kNarrowNoise));
    return std::min(40.0, std::floor(loudest));
}

// a pulse of 64 symbols, because the sidelobes of a roll-off 0.05 pulse cut at 24 symbols widen its entry by up to
// 19 bins at 35 dB
constexpr int kBankSpan = 64;

long bank_length() { return 2L * 16 * kNarrowPoints + (8192L + kNarrowSettle + 64) * 256; }

struct BankCell {
    int count = 0;
    double error_sum = 0.0;
    int error_low = 1 << 20;
    int error_high = -(1 << 20);
    unsigned old_low = 7, old_high = 0, new_low = 7, new_high = 0;
};

// width of the tkd_psd entry against Rs (1 + alpha) at 16 frames, and the banks that the rule before and after
// the extra bin and the floor give with the true rate
void bank_width_table(std::mt19937_64& rng, int trials, int* wide_low_rolloff_high, int* narrow_read_low) {
    const double widths[] = {5, 7, 10, 14, 20, 28, 40, 80, 160, 320};
    const double alphas[] = {0.05, 0.1, 0.15, 0.2, 0.25, 0.3, 0.35};
    std::printf("  entry width less Rs (1 + alpha) in bins of fs/4096, mean [lowest, highest], and the banks before and "
                "after (lowest-highest) with the true rate\n");
    for (int edges = 0; edges < 2; ++edges) {
        for (int level = 0; level < 2; ++level) {
            for (double width : widths) {
                std::printf("  edges %-7s %s occupied %3.0f:", kBankEdgeNames[edges], level ? "loud " : "25 dB", width);
                for (double alpha : alphas) {
                    const double esn0 = bank_esn0(level, width, alpha);
                    BankCell cell;
                    for (int t = 0; t < trials; ++t) {
                        NarrowChannel channel(rng, width, alpha, esn0, 2L * 16 * kNarrowPoints, kBankSpan);
                        const NarrowCarrier carrier = narrow_measure(channel, width, 3, kBankEdges[edges]);
                        if (!carrier.found) continue;
                        const int error = int(std::lround(carrier.width - width));
                        const double rate_bins = width / (1.0 + alpha);
                        const unsigned before = page_bank(carrier.width, rate_bins, false);
                        const unsigned after = page_bank(carrier.width, rate_bins, true);
                        ++cell.count;
                        cell.error_sum += carrier.width - width;
                        cell.error_low = std::min(cell.error_low, error);
                        cell.error_high = std::max(cell.error_high, error);
                        cell.old_low = std::min(cell.old_low, before);
                        cell.old_high = std::max(cell.old_high, before);
                        cell.new_low = std::min(cell.new_low, after);
                        cell.new_high = std::max(cell.new_high, after);
                        if (alpha < 0.075 && carrier.width > 64 && after > 1) ++*wide_low_rolloff_high;
                        if (alpha > 0.175 && carrier.width <= 32 && after < 3) ++*narrow_read_low;
                    }
                    if (cell.count == 0) {
                        std::printf("  %.2f %2.0f dB not found", alpha, esn0);
                        continue;
                    }
                    std::printf("  %.2f %2.0f dB %+5.1f [%+d, %+d] %u-%u %u-%u", alpha, esn0, cell.error_sum / cell.count,
                                cell.error_low, cell.error_high, cell.old_low, cell.old_high, cell.new_low, cell.new_high);
                }
                std::printf("\n");
            }
        }
    }
}

struct BankJobs {
    int jobs = 0;
    int ok = 0;
    int wrong = 0;
    int differ = 0;
    unsigned low = 7;
    unsigned high = 0;
    int histogram[8] = {};
};

// one carrier measured by the tkd_psd model, captured at the decimation of tkd_sch and analysed by the unit
void bank_job(Bench& bench, std::mt19937_64& rng, double occupied, double alpha, int edges, int level, BankJobs* jobs,
              std::vector<unsigned>* widths, int rate_threshold = tkd_cyc::kRateThreshold) {
    const double esn0 = bank_esn0(level, occupied, alpha);
    NarrowChannel channel(rng, occupied, alpha, esn0, bank_length(), kBankSpan);
    const NarrowCarrier carrier = narrow_measure(channel, occupied, 3, kBankEdges[edges]);
    bench.result().check(carrier.found, "carrier not found by the tkd_psd model");
    if (!carrier.found) return;
    const unsigned dcode = sch_dcode(carrier.width);
    Case c = narrow_case(rng, channel, carrier, dcode, jobs->jobs);
    c.job.rate_threshold = rate_threshold;
    bench.set_thresholds(rate_threshold, tkd_cyc::kHintThreshold);
    const Outcome outcome = bench.run_job(c.capture.samples, c.job);
    bench.set_thresholds(tkd_cyc::kRateThreshold, tkd_cyc::kHintThreshold);
    if (!compare(bench, c, outcome)) ++jobs->differ;
    ++jobs->jobs;
    widths->push_back(carrier.width);
    std::printf("    roll-off %.2f occupied %5.1f edges %-7s Es/N0 %2.0f dB: B %3u D %3u", alpha, occupied,
                kBankEdgeNames[edges], esn0, carrier.width, 4u << dcode);
    if (!outcome.valid) {
        std::printf(" no result\n");
        return;
    }
    const tkd_cyc::Result& r = outcome.result;
    const double error = narrow_error(r.rate, c.capture.rate);
    std::printf(" status %u qual %d rate error %.1e bank %u\n", r.status, r.quality, error, r.bank);
    if (r.status != tkd_cyc::kOk) return;
    // a wrong rate gives a wrong bank whatever the rule
    if (error > 2.5e-3) {
        ++jobs->wrong;
        return;
    }
    ++jobs->ok;
    ++jobs->histogram[r.bank & 7];
    jobs->low = std::min(jobs->low, r.bank);
    jobs->high = std::max(jobs->high, r.bank);
}

void print_bank_jobs(const char* what, const BankJobs& jobs) {
    std::printf("  %s: %d analyses, OK with the rate within 2.5e-3 %d, OK with a wrong rate %d, banks", what, jobs.jobs,
                jobs.ok, jobs.wrong);
    for (int b = 0; b <= 6; ++b) std::printf(" %d", jobs.histogram[b]);
    std::printf(" (bank 0 to 6), differing from the model %d\n", jobs.differ);
}

// roll-off 0.2 carriers with entries of 32 bins or fewer (D = 64 to 256) must not get a bank below 3, and roll-off
// 0.05 carriers with entries above 64 bins (D = 4 to 16) must stay on bank 0 or 1, at both edge settings. Most
// roll-off 0.05 lines stay below the rate threshold at C = 8,192, so those jobs run with a rate threshold of 0 and
// only their results within 2.5e-3 of the rate are judged.
int test_bank_rolloff(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 31 + 7);

    int wide_high = 0, narrow_low = 0;
    bank_width_table(rng, trials, &wide_high, &narrow_low);
    std::printf("  with the true rate: roll-off 0.05 entries above 64 bins on a bank above 1: %d, roll-off 0.2 to 0.35 "
                "entries of 32 bins or fewer on a bank below 3: %d\n", wide_high, narrow_low);
    bench.result().check(wide_high == 0, "roll-off 0.05 entry above 64 bins on a bank above 1 with the true rate");

    BankJobs narrow, wide;
    std::vector<unsigned> narrow_widths, other_widths;
    for (int edges = 0; edges < 2; ++edges) {
        for (int level = 0; level < 2; ++level) {
            for (double occupied : {6.0, 12.0, 18.0, 24.0, 30.0}) {
                bank_job(bench, rng, occupied, 0.2, edges, level, &narrow, &narrow_widths);
            }
            for (double occupied : {100.0, 190.0, 380.0}) {
                for (int t = 0; t < 4; ++t) bank_job(bench, rng, occupied, 0.05, edges, level, &wide, &other_widths, 0);
            }
        }
    }
    print_bank_jobs("roll-off 0.2, occupied 6 to 30 bins", narrow);
    print_bank_jobs("roll-off 0.05, occupied 100 to 380 bins", wide);

    const unsigned widest = *std::max_element(narrow_widths.begin(), narrow_widths.end());
    std::printf("  widest entry of the roll-off 0.2 carriers %u bins\n", widest);
    bench.result().check(widest <= 32, "roll-off 0.2 carrier of 30 bins or fewer with an entry above 32 bins");
    bench.result().check(narrow.ok >= 15, "fewer than 15 of the 20 narrow roll-off 0.2 analyses OK");
    bench.result().check(narrow.ok == 0 || narrow.low >= 3, "narrow roll-off 0.2 carrier on a bank below 3");
    bench.result().check(wide.ok >= 2, "fewer than 2 of the 48 wide roll-off 0.05 analyses with a right rate");
    bench.result().check(wide.ok == 0 || wide.high <= 1, "wide roll-off 0.05 carrier on a bank above 1");
    return bench.finish(narrow.jobs + wide.jobs + 7);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string test;
    int captures = 300;
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
        if (std::strncmp(argv[i], "+captures=", 10) == 0) captures = std::atoi(argv[i] + 10);
    }

    std::map<std::string, std::function<int()>> tests;
    tests["cyc_bitexact"] = [&]() { return test_bitexact("cyc_bitexact", seed, argc, argv, 0.0); };
    tests["cyc_gaps"] = [&]() { return test_bitexact("cyc_gaps", seed + 1, argc, argv, 0.3); };
    tests["cyc_rate_accuracy"] = [&]() { return test_rate_accuracy("cyc_rate_accuracy", seed, argc, argv, captures); };
    tests["cyc_unknown_rate"] = [&]() { return test_unknown_rate("cyc_unknown_rate", seed, argc, argv, captures); };
    tests["cyc_merged_carriers"] = [&]() { return test_merged_carriers("cyc_merged_carriers", seed, argc, argv, 50); };
    tests["cyc_cycles_per_analysis"] = [&]() { return test_cycles("cyc_cycles_per_analysis", seed, argc, argv); };
    tests["cyc_abort"] = [&]() { return test_abort("cyc_abort", seed, argc, argv); };
    tests["cyc_stale_epoch"] = [&]() { return test_stale_epoch("cyc_stale_epoch", seed, argc, argv); };
    tests["cyc_job_clear"] = [&]() { return test_job_clear("cyc_job_clear", seed, argc, argv); };
    tests["cyc_narrow_rate"] = [&]() { return test_narrow_rate("cyc_narrow_rate", seed, argc, argv, 2); };
    tests["cyc_narrow_accuracy"] = [&]() { return test_narrow_accuracy("cyc_narrow_accuracy", seed, argc, argv, 2); };
    tests["cyc_bpsk_hint"] = [&]() { return test_bpsk_hint("cyc_bpsk_hint", seed, argc, argv, 12); };
    tests["cyc_apsk_hint"] = [&]() { return test_apsk_hint("cyc_apsk_hint", seed, argc, argv, 80); };
    tests["cyc_centroid_range"] = [&]() { return test_centroid_range("cyc_centroid_range", seed, argc, argv, 400); };
    tests["cyc_bank_rolloff"] = [&]() { return test_bank_rolloff("cyc_bank_rolloff", seed, argc, argv, 2); };
    tests["cyc_offset_interp"] = [&]() { return test_offset_interp("cyc_offset_interp", seed, argc, argv, 60); };

    auto found = tests.find(test);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", test.empty() ? "cyc_unknown_test" : test.c_str());
        return 1;
    }
    return found->second();
}
