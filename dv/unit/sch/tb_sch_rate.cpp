#include "tb_sch_rate.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <thread>
#include <vector>

#include "tb_cyc_channel.h"
#include "tb_sch_bench.h"
#include "tkd_cyc_model.h"

namespace tb_sch {

namespace {

namespace model = tkd_sch;

constexpr double kWithin = 2.5e-4;
constexpr double kWrong = 2.5e-3;
constexpr int kCaptureLength = 8192;

const CapCommand* find_command(const Bench& b, unsigned lane, unsigned op, size_t from = 0) {
    for (size_t i = from; i < b.commands.size(); ++i)
        if (b.commands[i].lane == lane && b.commands[i].op == op) return &b.commands[i];
    return nullptr;
}

size_t count_of(const std::vector<std::pair<uint64_t, unsigned>>& events, unsigned lane) {
    size_t count = 0;
    for (const auto& event : events) count += event.second == lane;
    return count;
}

double rate_error(uint32_t word, double rate) { return std::fabs(word / 4294967296.0 - rate) / rate; }

// two independent captures of one carrier, analysed by the bit-true tkd_cyc model
struct Pair {
    tkd_cyc::Result first;
    tkd_cyc::Result second;
    double rate = 0.0;
};

// capture i of the tkd_cyc unit test with the same seed is the first capture of pair i, because the draws are
// repeated in the same order. The second capture has its own symbols, noise and timing phase. The first captures
// are drawn in order, the rest runs on the given number of threads.
std::vector<Pair> capture_pairs(uint64_t seed, double esn0_db, double alpha_low, double alpha_high, int count,
                                unsigned threads = 1) {
    std::mt19937_64 rng(seed);
    std::vector<CycCapture> firsts;
    std::vector<tkd_cyc::Job> jobs;
    for (int i = 0; i < count; ++i) {
        firsts.push_back(cyc_capture(rng, kCaptureLength, esn0_db, alpha_low, alpha_high));
        tkd_cyc::Job job;
        job.clen = 2;
        job.dcode = firsts.back().dcode;
        job.bandwidth = firsts.back().bins;
        job.lane = unsigned(rng() & 7);
        job.epoch = unsigned(rng() & 15);
        jobs.push_back(job);
    }

    std::vector<Pair> pairs(static_cast<size_t>(count));
    auto work = [&](unsigned part) {
        for (int i = int(part); i < count; i += int(threads)) {
            const CycCapture& first = firsts[size_t(i)];
            std::mt19937_64 other(seed * 7919 + uint64_t(i));
            const double tau = std::uniform_real_distribution<double>(0.0, 1.0)(other);
            const double sps = 1.0 / first.rate;
            const auto x = cyc_waveform(other, "QPSK", int(kCaptureLength / sps) + 60, sps, first.rolloff, esn0_db,
                                        tau, first.offset);
            std::vector<tkd_cyc::Sample> second(kCaptureLength);
            for (int n = 0; n < kCaptureLength; ++n)
                second[n] = {cyc_quantize(x[n].real()), cyc_quantize(x[n].imag())};

            Pair& pair = pairs[size_t(i)];
            pair.first = tkd_cyc::analyse(first.samples, jobs[size_t(i)]);
            pair.second = tkd_cyc::analyse(second, jobs[size_t(i)]);
            pair.rate = first.rate;
        }
    };
    std::vector<std::thread> pool;
    for (unsigned part = 1; part < threads; ++part) pool.emplace_back(work, part);
    work(0);
    for (std::thread& thread : pool) thread.join();
    return pairs;
}

CycAnswer answer_of(const tkd_cyc::Result& result) {
    CycAnswer answer;
    answer.status = result.status;
    answer.rate = result.rate;
    answer.offset = result.offset;
    answer.bank = result.bank;
    answer.hint = result.hint;
    answer.quality = result.quality;
    answer.latency = 300;
    return answer;
}

// STATUS.ANALYSIS that the page gives at the end of the attempt
unsigned expected_analysis(const Pair& pair) {
    if (pair.first.status != tkd_cyc::kOk || model::rate_certain(pair.first.quality))
        return model::analysis_code(pair.first.status, false, true, pair.first.quality, 0, 0);
    return model::analysis_code(pair.second.status, false, false, pair.second.quality, pair.first.rate,
                                pair.second.rate);
}

struct Tally {
    int count = 0;
    int unknown = 0;
    int within = 0;
    int wrong = 0;
    int mismatch = 0;
    int confirmed = 0;
    int differ = 0;
    int rate_shown = 0;
    int second_captures = 0;
    int first_ok = 0;
};

// one capture alone, as tkd_cyc reports it
Tally single_tally(const std::vector<Pair>& pairs) {
    Tally tally;
    for (const Pair& pair : pairs) {
        ++tally.count;
        if (pair.first.status != tkd_cyc::kOk) {
            ++tally.unknown;
            continue;
        }
        const double error = rate_error(pair.first.rate, pair.rate);
        tally.within += error <= kWithin;
        tally.wrong += error > kWrong;
    }
    return tally;
}

// every pair on the RTL from a fresh tuning, eight lanes at once, each lane reset after its outcome
Tally run_pairs(Bench& b, const std::vector<Pair>& pairs) {
    struct LaneRun {
        int pair = -1;
        size_t retries = 0;
        size_t records = 0;
        bool resetting = false;
        bool early = false;
        uint64_t start_cycle = 0;
        unsigned jobs = 0;
    };
    std::array<LaneRun, kLanes> runs{};
    Tally tally;

    b.cyc_answer = [&](const CycJob& job) {
        const LaneRun& run = runs[job.lane];
        CycAnswer none;
        none.status = tkd_cyc::kLowQuality;
        none.latency = 300;
        if (run.pair < 0 || run.resetting) return none;
        const Pair& pair = pairs[size_t(run.pair)];
        const unsigned tuning = b.ddc_epoch(int(job.lane));
        if (job.epoch == tuning) return answer_of(pair.first);
        if (job.epoch == ((tuning + 1) & 15)) return answer_of(pair.second);
        return none;
    };

    size_t next = 0;
    auto start = [&](int lane) {
        runs[lane] = LaneRun{};
        if (next >= pairs.size()) return;
        runs[lane].pair = int(next);
        runs[lane].retries = count_of(b.retry_events, unsigned(lane));
        runs[lane].records = b.records.size();
        runs[lane].start_cycle = b.cycle();
        Bank bank = lane_bank(lane, 300);
        bank.centre += unsigned(next) << 8;
        ++next;
        b.commit(lane, bank);
    };
    for (int l = 0; l < kLanes; ++l) start(l);

    const uint64_t limit = b.cycle() + 60000ull * (pairs.size() / kLanes + 2);
    size_t finished = 0;
    while (finished < pairs.size() && b.cycle() < limit) {
        b.step();
        for (int l = 0; l < kLanes; ++l) {
            LaneRun& run = runs[l];
            if (run.pair < 0) continue;
            if (run.resetting) {
                if (!b.lane_reset[l]) start(l);
                continue;
            }
            const Pair& pair = pairs[size_t(run.pair)];
            const unsigned want = expected_analysis(pair);

            // RATE and OFFSET stay zero unless this attempt confirms a rate, STATUS.ANALYSIS shows it a cycle later
            const bool confirmed_now = b.analysis(l) == model::kAnConfirmed;
            if (run.early && !confirmed_now) ++tally.rate_shown;
            run.early = !confirmed_now && (b.reg_rate(l) != 0 || b.reg_offset(l) != 0);

            const bool failed = count_of(b.retry_events, unsigned(l)) > run.retries;
            if (!confirmed_now && !failed) continue;

            ++tally.count;
            const unsigned seen = b.analysis(l);
            if (seen != want) {
                ++tally.differ;
                if (tally.differ <= 5)
                    std::printf("  pair %d: STATUS.ANALYSIS %u, the rule gives %u\n", run.pair, seen, want);
            }
            if (confirmed_now) {
                ++tally.confirmed;
                const tkd_cyc::Result& taken = model::rate_certain(pair.first.quality) ? pair.first : pair.second;
                const bool same = b.reg_rate(l) == taken.rate && b.tim_rate(l) == taken.rate &&
                                  b.reg_offset(l) == taken.offset && b.hint(l) == taken.hint;
                if (!same) ++tally.differ;
                const double error = rate_error(b.reg_rate(l), pair.rate);
                tally.within += error <= kWithin;
                tally.wrong += error > kWrong;
            } else {
                seen == model::kAnMismatch ? ++tally.mismatch : ++tally.unknown;
            }
            for (size_t i = run.records; i < b.records.size(); ++i) {
                const model::Record& record = b.records[i].second;
                if (record.lane != unsigned(l)) continue;
                if (record.rate != 0 || record.offset != 0 || !record.acquisition || !record.error) ++tally.rate_shown;
            }
            for (const CycJob& job : b.cyc_jobs)
                if (job.lane == unsigned(l) && job.cycle >= run.start_cycle) ++run.jobs;
            tally.second_captures += run.jobs > 1;
            if (run.jobs != (pair.first.status == tkd_cyc::kOk && !model::rate_certain(pair.first.quality) ? 2 : 1))
                ++tally.differ;
            b.lane_reset[l] = true;
            run.resetting = true;
            ++finished;
        }
    }
    if (finished < pairs.size())
        b.result().fail("watchdog: %zu of %zu pairs finished by cycle %llu", finished, pairs.size(),
                        (unsigned long long)b.cycle());
    return tally;
}

void print_single(const char* label, const Tally& t) {
    std::printf("  %s, one capture: unknown %d, within 2.5e-4 %d, wrong (error above 2.5e-3) %d, of %d\n", label,
                t.unknown, t.within, t.wrong, t.count);
}

void print_pairs(const char* label, const Tally& t) {
    std::printf("  %s, pairs on the RTL: rate taken %d (within 2.5e-4 %d, %.1f%%, wrong %d), mismatch %d, unknown %d, "
                "of %d; confirming captures %d; outcome differing from the rule %d, nonzero RATE or OFFSET before a "
                "rate is taken %d\n",
                label, t.confirmed, t.within, 100.0 * t.within / std::max(1, t.count), t.wrong, t.mismatch, t.unknown,
                t.count, t.second_captures, t.differ, t.rate_shown);
}

// outcome of every pair under the confirm rule at a given level, from the model alone
Tally rule_tally(const std::vector<Pair>& pairs, int level) {
    Tally tally;
    for (const Pair& pair : pairs) {
        ++tally.count;
        if (pair.first.status != tkd_cyc::kOk) {
            ++tally.unknown;
            continue;
        }
        ++tally.first_ok;
        const tkd_cyc::Result* taken = &pair.first;
        if (pair.first.quality < level) {
            ++tally.second_captures;
            if (pair.second.status != tkd_cyc::kOk) {
                ++tally.unknown;
                continue;
            }
            if (!model::rate_agrees(pair.first.rate, pair.second.rate)) {
                ++tally.mismatch;
                continue;
            }
            taken = &pair.second;
        }
        ++tally.confirmed;
        const double error = rate_error(taken->rate, pair.rate);
        tally.within += error <= kWithin;
        tally.wrong += error > kWrong;
    }
    return tally;
}

void print_rule(const char* label, int level, const Tally& t) {
    std::printf("  %s, level %d: rate taken %d (within 2.5e-4 %d, %.1f%%, wrong %d), mismatch %d, unknown %d, of %d; "
                "confirming captures %d of %d first rates\n",
                label, level, t.confirmed, t.within, 100.0 * t.within / std::max(1, t.count), t.wrong, t.mismatch,
                t.unknown, t.count, t.second_captures, t.first_ok);
}

}  // namespace

int test_rate_confirm(uint64_t seed, int argc, char** argv) {
    Bench b("sch_rate_confirm", seed, argc, argv);
    TbResult& r = b.result();
    b.config.retry_period = 0x4000;
    b.reset();

    // the capture sets of cyc_unknown_rate (seed 5) and cyc_rate_accuracy at C 8192 and 6 dB
    const std::vector<Pair> narrow = capture_pairs(5, 15.0, 0.05, 0.05, 300);
    const std::vector<Pair> noisy = capture_pairs(20261221 + 2 * 1000 + 6, 6.0, 0.2, 0.35, 300);
    print_single("roll-off 0.05 at 15 dB", single_tally(narrow));
    print_single("roll-off 0.2 to 0.35 at 6 dB", single_tally(noisy));

    const Tally narrow_pairs = run_pairs(b, narrow);
    print_pairs("roll-off 0.05 at 15 dB", narrow_pairs);
    const Tally noisy_pairs = run_pairs(b, noisy);
    print_pairs("roll-off 0.2 to 0.35 at 6 dB", noisy_pairs);

    for (const Tally* t : {&narrow_pairs, &noisy_pairs}) {
        r.check(t->count == 300, "every pair has an outcome");
        r.check(t->wrong == 0, "no wrong rate confirmed");
        r.check(t->differ == 0, "outcome, RATE, OFFSET and HINT follow the rule");
        r.check(t->rate_shown == 0, "no unconfirmed rate in RATE, OFFSET or a record");
    }
    r.check(noisy_pairs.within >= 0.95 * noisy_pairs.count, "95% of the 6 dB pairs within 2.5e-4");
    return finish(b, 9);
}

// a mismatch fails the attempt, the next attempt confirms at the edge of the tolerance
int test_rate_mismatch(uint64_t seed, int argc, char** argv) {
    Bench b("sch_rate_mismatch", seed, argc, argv);
    TbResult& r = b.result();
    b.config.backoff_base = 40000;
    b.config.backoff_cap = 2;
    b.reset();
    const uint32_t base = 0x50000000u;
    const uint32_t margin = base >> model::kConfirmShift;
    const uint32_t rates[4] = {base, base + margin + 1, base - 5, base - 5 + ((base - 5) >> model::kConfirmShift)};
    int job = 0;
    b.cyc_answer = [&](const CycJob&) {
        CycAnswer answer;
        answer.rate = rates[std::min(job, 3)];
        answer.offset = 0x00100000u + unsigned(job);
        answer.hint = unsigned(job + 1) & 3;
        ++job;
        return answer;
    };
    const int lane = 2;
    const Bank bank = lane_bank(lane, 200);
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const uint32_t distance = model::anchor_distance(bank.clen, dcode, b.config.cyc_budget, b.config.anchor_spacing);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    b.commit(lane, bank);

    // RATE stays zero until the fourth result confirms the third. STATUS is registered once more than RATE, so
    // ANALYSIS may show CONFIRMED one cycle after the rate.
    int shown = 0;
    bool early = false;
    auto watch = [&](const std::function<bool()>& done) {
        return [&, done] {
            const bool confirmed = b.analysis(lane) == model::kAnConfirmed;
            if (early && !confirmed && shown++ == 0)
                std::printf("  cycle %llu: RATE %08x OFFSET %08x with STATUS.ANALYSIS %u\n",
                            (unsigned long long)b.cycle(), b.reg_rate(lane), b.reg_offset(lane), b.analysis(lane));
            early = !confirmed && (b.reg_rate(lane) != 0 || b.reg_offset(lane) != 0);
            return done();
        };
    };

    b.wait_for(watch([&] { return b.analysis(lane) == model::kAnCandidate; }), 200000, "first rate");
    const unsigned tuning = b.ddc_epoch(lane);
    b.run(20);
    r.check(b.state(lane) == kCapture, "STATE CAPTURE while the confirming capture waits");
    r.check(b.retry_events.empty() && b.records.empty(), "no failure and no record for a first rate");
    b.wait_for(watch([&] { return b.state(lane) == kAnalyse && b.cyc_jobs.size() == 2; }), 200000,
               "confirming job");
    const CapCommand* first = find_command(b, lane, kOpRestart);
    const CapCommand* second = first ? find_command(b, lane, kOpRestart, size_t(first - b.commands.data()) + 1) : nullptr;
    r.check(first && second, "two captures");
    uint32_t c2 = 0;
    if (first && second) {
        c2 = second->index;
        const uint32_t want = model::confirm_capture(first->index, first->anchor, spacing);
        r.check(c2 == want, "confirming capture at max(c + R, a) without backoff");
        if (c2 != want) std::printf("  confirming capture %u expected %u\n", c2, want);
        r.check(second->epoch == ((tuning + 1) & 15) && b.cyc_jobs[1].epoch == second->epoch,
                "confirming capture and job in the next epoch");
    }
    r.check(b.restart_events.empty(), "no RESTART event for the confirming capture");

    b.wait_for(watch([&] { return !b.retry_events.empty(); }), 200000, "mismatch failure");
    b.run(20);
    r.check(b.analysis(lane) == model::kAnMismatch, "STATUS.ANALYSIS MISMATCH");
    r.check(b.records.size() == 1, "one record for the refused pair");
    if (!b.records.empty()) {
        const model::Record& record = b.records[0].second;
        r.check(record.first_seq == c2 && record.samples == 0 && record.rate == 0 && record.offset == 0 &&
                    record.acquisition && record.error && !record.token && record.epoch == ((tuning + 1) & 15),
                "failure record of the confirming capture without a rate");
    }

    b.wait_for(watch([&] { return b.state(lane) == kRun; }), 400000, "lane in RUN after the next attempt");
    const auto restarts = [&] {
        std::vector<const CapCommand*> list;
        for (const CapCommand& command : b.commands)
            if (command.lane == unsigned(lane) && command.op == kOpRestart) list.push_back(&command);
        return list;
    }();
    r.check(restarts.size() == 4, "four captures");
    if (restarts.size() == 4) {
        const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, 1, dcode);
        const uint32_t c3 = model::next_capture(c2, c2 + distance, spacing, gap);
        r.check(restarts[2]->index == c3, "retry after the mismatch with the backoff of one failure");
        if (restarts[2]->index != c3) std::printf("  third capture %u expected %u\n", restarts[2]->index, c3);
        const uint32_t c4 = model::confirm_capture(c3, c3 + distance, spacing);
        r.check(restarts[3]->index == c4, "confirming capture after a failure has no backoff either");
        if (restarts[3]->index != c4) std::printf("  fourth capture %u expected %u\n", restarts[3]->index, c4);
        r.check(count_of(b.restart_events, unsigned(lane)) == 1, "RESTART event for the retry only");
    }
    r.check(b.analysis(lane) == model::kAnConfirmed, "STATUS.ANALYSIS CONFIRMED");
    r.check(b.reg_rate(lane) == rates[3] && b.tim_rate(lane) == rates[3], "RATE is the confirming rate");
    r.check(b.reg_offset(lane) == 0x00100003u && b.hint(lane) == 0, "OFFSET and HINT of the confirming result");
    r.check(shown == 0, "no RATE or OFFSET before the confirmation");
    r.check(b.retry_events.size() == 1, "one failed attempt");
    b.run(2000);
    bool acquisition_seen = false;
    for (const auto& entry : b.records) {
        const model::Record& record = entry.second;
        if (!record.token) continue;
        acquisition_seen = true;
        r.check(record.acquisition && record.rate == rates[3] && restarts.size() == 4 &&
                    record.first_seq == restarts[3]->index,
                "acquisition record from the confirming capture with its rate");
    }
    r.check(acquisition_seen, "acquisition record");

    // a retune clears RATE, OFFSET and STATUS.ANALYSIS
    Bank moved = bank;
    moved.centre += 0x100000;
    b.commit(lane, moved);
    b.wait_for([&] { return b.ddc_commits[lane] == 2; }, 400000, "retune");
    b.run(2);
    r.check(b.reg_rate(lane) == 0 && b.reg_offset(lane) == 0 && b.analysis(lane) == model::kAnNone,
            "RATE, OFFSET and ANALYSIS zero after a tuning");
    return finish(b, 25);
}

// the confirm level: outcomes on the selection pairs for a range of levels, then the chosen level on held-out pairs
int test_confirm_level(uint64_t seed, int argc, char** argv) {
    Bench b("sch_confirm_level", seed, argc, argv);
    TbResult& r = b.result();
    unsigned threads = 2;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+threads=", 9) == 0) threads = unsigned(std::max(1, std::atoi(argv[i] + 9)));

    struct Set {
        const char* label;
        uint64_t seed;
        double esn0_db;
        double alpha_low;
        double alpha_high;
        int count;
        bool held_out;
    };
    const Set sets[] = {{"selection, roll-off 0.05 at 15 dB", 101, 15.0, 0.05, 0.05, 3000, false},
                        {"selection, roll-off 0.2 to 0.35 at 6 dB", 102, 6.0, 0.2, 0.35, 1000, false},
                        {"held out, roll-off 0.05 at 15 dB", 201, 15.0, 0.05, 0.05, 3000, true},
                        {"held out, roll-off 0.2 to 0.35 at 6 dB", 202, 6.0, 0.2, 0.35, 1000, true},
                        {"held out, roll-off 0.2 to 0.35 at 15 dB", 203, 15.0, 0.2, 0.35, 300, true}};
    const int levels[] = {234, 256, 272, 288, 304, 320};
    for (const Set& set : sets) {
        const std::vector<Pair> pairs =
            capture_pairs(set.seed, set.esn0_db, set.alpha_low, set.alpha_high, set.count, threads);
        for (int level : levels) {
            if (set.held_out && level != model::kConfirmQuality) continue;
            const Tally t = rule_tally(pairs, level);
            print_rule(set.label, level, t);
            if (level != model::kConfirmQuality) continue;
            r.check(t.wrong == 0, "no wrong rate taken at the confirm level");
            if (set.alpha_low > 0.1 && set.esn0_db < 10.0)
                r.check(t.within >= 0.95 * t.count, "95% of the 6 dB attempts within 2.5e-4 at the confirm level");
        }
        std::fflush(stdout);
    }
    return b.result().finish(7);
}

// a first rate at the confirm level is taken without a second capture, one step below it is confirmed
int test_rate_certain(uint64_t seed, int argc, char** argv) {
    Bench b("sch_rate_certain", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const int qualities[3] = {model::kConfirmQuality, model::kConfirmQuality - 1, -300};
    const int lanes[3] = {1, 4, 6};
    const uint32_t rate = 0x48000000u;
    b.cyc_answer = [&](const CycJob& job) {
        CycAnswer answer;
        answer.rate = rate + job.lane;
        answer.offset = 0x00200000u + job.lane;
        answer.hint = 2;
        for (int k = 0; k < 3; ++k)
            if (job.lane == unsigned(lanes[k])) answer.quality = qualities[k];
        return answer;
    };
    std::array<Bank, 3> banks;
    for (int k = 0; k < 3; ++k) {
        banks[k] = lane_bank(lanes[k], 300);
        b.commit(lanes[k], banks[k]);
    }

    int shown = 0;
    b.wait_for([&] {
        for (int lane : lanes)
            if (b.analysis(lane) != model::kAnConfirmed && (b.reg_rate(lane) != 0 || b.reg_offset(lane) != 0)) ++shown;
        return b.state(lanes[0]) == kRun && b.state(lanes[1]) == kRun && b.state(lanes[2]) == kRun;
    }, 600000, "three lanes in RUN");
    b.run(2000);
    r.check(shown <= 3, "RATE and OFFSET change at most one cycle before STATUS.ANALYSIS");

    for (int k = 0; k < 3; ++k) {
        const int lane = lanes[k];
        const bool certain = k == 0;
        const unsigned dcode = model::decimation_code(banks[k].bandwidth);
        const uint32_t distance = model::anchor_distance(banks[k].clen, dcode, b.config.cyc_budget,
                                                         b.config.anchor_spacing);
        const uint32_t spacing = model::retry_spacing(b.config.retry_period, banks[k].weight, dcode);
        const uint32_t capture = certain ? 0 : model::confirm_capture(0, distance, spacing);
        unsigned jobs = 0;
        for (const CycJob& job : b.cyc_jobs) jobs += job.lane == unsigned(lane);
        std::printf("  lane %d, quality %d: %u cyclic jobs, acquisition capture at %u\n", lane, qualities[k], jobs,
                    capture);
        r.check(jobs == (certain ? 1u : 2u), certain ? "one capture at the confirm level" : "confirming capture below it");
        r.check(b.analysis(lane) == model::kAnConfirmed && b.reg_rate(lane) == rate + unsigned(lane) &&
                    b.reg_offset(lane) == 0x00200000u + unsigned(lane) && b.hint(lane) == 2,
                "STATUS.ANALYSIS, RATE, OFFSET and HINT");
        r.check(b.retry_events.empty() && b.restart_events.empty(), "no failure and no RESTART event");

        const CapCommand* block = find_command(b, unsigned(lane), kOpBlock);
        const uint32_t recip = model::recip_of_rate(rate + unsigned(lane));
        const uint32_t start = model::acquisition_start(capture + distance, b.config.settle, recip);
        const uint32_t end = model::block_end(start, banks[k].ncode, recip);
        r.check(block && block->index == start, "acquisition block from the anchor of the capture that gave the rate");
        const model::Record* acquisition = nullptr;
        for (const auto& entry : b.records)
            if (entry.second.lane == unsigned(lane)) acquisition = &entry.second;
        r.check(acquisition && acquisition->acquisition && acquisition->token && acquisition->first_seq == capture &&
                    acquisition->samples == end - capture && acquisition->rate == rate + unsigned(lane) &&
                    acquisition->cls == 0,
                "one acquisition record from the capture that gave the rate");
    }
    return finish(b, 16);
}

// a fixed lane committed before the first published table waits in TUNE and tunes with the first valid floor
int test_floor_late(uint64_t seed, int argc, char** argv) {
    Bench b("sch_fixed_floor_late", seed, argc, argv);
    TbResult& r = b.result();
    b.floor = 0x155;
    b.floor_valid = false;
    b.reset();
    const int lane = 1;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.run(3000);
    r.check(b.ddc_commits[lane] == 0, "no tuning without a valid floor");
    r.check(b.state(lane) == kTune, "STATE TUNE while the floor is not valid");
    r.check(find_command(b, unsigned(lane), kOpRing) == nullptr, "no RING before the tuning");
    r.check(b.cyc_jobs.empty(), "no capture before the tuning");

    // a retune while waiting is taken at once and the lane keeps waiting
    Bank moved = bank;
    moved.centre += 0x100000;
    b.commit(lane, moved);
    b.run(2000);
    r.check(b.take_count[lane] == 2, "retune taken while waiting");
    r.check(b.ddc_commits[lane] == 0 && b.state(lane) == kTune, "still waiting after the retune");

    b.floor = 0x1A5;
    b.floor_valid = true;
    b.wait_for([&] { return b.ddc_commits[lane] == 1; }, 100, "tuning at the first valid floor");
    b.run(2);
    r.check(b.ddc_nco(lane) == moved.centre, "NCO word of the retuned bank");
    r.check(b.cum_floor(lane) == 0x1A5, "first valid floor latched at the tuning");
    b.floor = 0x0C0;
    b.wait_for([&] { return b.state(lane) == kRun; }, 300000, "lane in RUN");
    r.check(b.cum_floor(lane) == 0x1A5, "later floors not taken within the tuning");
    r.check(b.ddc_commits[lane] == 1, "one tuning");

    // a tuning with a valid floor latches it and holds it
    Bank again = moved;
    again.centre += 0x100000;
    b.commit(lane, again);
    b.wait_for([&] { return b.ddc_commits[lane] == 2; }, 400000, "retune");
    b.run(2);
    r.check(b.cum_floor(lane) == 0x0C0, "floor of the retune");
    b.floor = 0x0D0;
    b.run(2000);
    r.check(b.cum_floor(lane) == 0x0C0, "floor held after a tuning with a valid floor");
    return finish(b, 14);
}

// with PSD_CTRL.ENABLE at 0 a fixed lane does not wait for PSD_FLOOR.VALID and tunes on the floor in force
int test_floor_psd_off(uint64_t seed, int argc, char** argv) {
    Bench b("sch_fixed_floor_psd_off", seed, argc, argv);
    TbResult& r = b.result();
    b.floor = 0x000;
    b.floor_valid = false;
    b.psd_enable = false;
    b.reset();
    const int lane = 2;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    const bool ready = model::floor_ready(b.floor_valid, b.psd_enable);
    r.check(ready, "the model tunes a fixed lane while tkd_psd is off");
    b.run(40);
    r.check(b.ddc_commits[lane] == (ready ? 1u : 0u), "tuning without a valid floor while tkd_psd is off");
    b.run(2);
    r.check(b.cum_floor(lane) == 0x000, "floor in force latched at the tuning");
    b.wait_for([&] { return b.state(lane) == kRun; }, 300000, "lane in RUN");

    // a second lane waits while tkd_psd runs and tunes when it is turned off
    const int other = 5;
    b.psd_enable = true;
    b.floor = 0x0E0;
    b.commit(other, lane_bank(other, 300));
    b.run(3000);
    r.check(!model::floor_ready(b.floor_valid, b.psd_enable), "the model waits while tkd_psd runs");
    r.check(b.ddc_commits[other] == 0 && b.state(other) == kTune, "lane waits in TUNE while tkd_psd runs");
    b.psd_enable = false;
    b.wait_for([&] { return b.ddc_commits[other] == 1; }, 100, "tuning once tkd_psd is off");
    b.run(2);
    r.check(b.cum_floor(other) == 0x0E0, "floor in force when tkd_psd is turned off");
    r.check(b.ddc_commits[lane] == 1, "the first lane keeps its tuning");
    return finish(b, 7);
}

// the confirm level follows CYC_THRESHOLD.RATE of the job, here 250 and then 200
int test_confirm_threshold(uint64_t seed, int argc, char** argv) {
    Bench b("sch_confirm_threshold", seed, argc, argv);
    TbResult& r = b.result();
    b.config.rate_threshold = 250;
    b.reset();
    const int level = model::confirm_level(250);
    const int qualities[3] = {level, level - 1, model::kConfirmQuality};
    const int lanes[3] = {0, 3, 5};
    const uint32_t rate = 0x44000000u;
    b.cyc_answer = [&](const CycJob& job) {
        CycAnswer answer;
        answer.rate = rate + job.lane;
        for (int k = 0; k < 3; ++k)
            if (job.lane == unsigned(lanes[k])) answer.quality = qualities[k];
        return answer;
    };
    for (int lane : lanes) b.commit(lane, lane_bank(lane, 300));
    b.wait_for([&] {
        return b.state(lanes[0]) == kRun && b.state(lanes[1]) == kRun && b.state(lanes[2]) == kRun;
    }, 600000, "three lanes in RUN");
    for (int k = 0; k < 3; ++k) {
        unsigned jobs = 0;
        for (const CycJob& job : b.cyc_jobs) jobs += job.lane == unsigned(lanes[k]);
        const bool certain = model::rate_certain(qualities[k], level);
        std::printf("  threshold 250, lane %d, quality %d: %u cyclic jobs\n", lanes[k], qualities[k], jobs);
        r.check(jobs == (certain ? 1u : 2u), certain ? "one capture at RATE + 54" : "confirming capture below RATE + 54");
        r.check(b.reg_rate(lanes[k]) == rate + unsigned(lanes[k]), "RATE taken");
    }

    // a lower threshold makes a weaker first rate certain
    b.config.rate_threshold = 200;
    const int lane = 6;
    const int low_level = model::confirm_level(200);
    b.cyc_answer = [&](const CycJob& job) {
        CycAnswer answer;
        answer.rate = rate + job.lane;
        answer.quality = low_level;
        return answer;
    };
    const size_t jobs_before = b.cyc_jobs.size();
    b.commit(lane, lane_bank(lane, 60));
    b.wait_for([&] { return b.state(lane) == kRun; }, 600000, "lane 6 in RUN");
    std::printf("  threshold 200, lane %d, quality %d: %zu cyclic jobs\n", lane, low_level,
                b.cyc_jobs.size() - jobs_before);
    r.check(b.cyc_jobs.size() - jobs_before == 1, "one capture at the lower level");
    r.check(b.analysis(lane) == model::kAnConfirmed, "STATUS.ANALYSIS CONFIRMED");
    return finish(b, 9);
}

// the confirm level is latched with RATE at the cyclic job handshake, so a change in the next cycle waits for the
// next job
int test_confirm_latch(uint64_t seed, int argc, char** argv) {
    Bench b("sch_confirm_latch", seed, argc, argv);
    TbResult& r = b.result();
    b.config.rate_threshold = 234;
    b.reset();
    const uint32_t rate = 0x44000000u;

    // job at 234 answered at its level, the register raised to 300 right after the handshake
    const int lane = 1;
    const int at_level = model::confirm_level(234);
    b.cyc_answer = [&](const CycJob& job) {
        CycAnswer answer;
        answer.rate = rate + job.lane;
        answer.quality = at_level;
        b.config.rate_threshold = 300;
        return answer;
    };
    b.commit(lane, lane_bank(lane, 300));
    b.wait_for([&] { return b.state(lane) == kRun; }, 600000, "lane 1 in RUN");
    const size_t first_jobs = b.cyc_jobs.size();
    std::printf("  threshold 234 at the handshake, 300 after it, quality %d: %zu cyclic jobs\n", at_level, first_jobs);
    r.check(first_jobs == 1, "one capture at the level latched with the job");
    r.check(b.analysis(lane) == model::kAnConfirmed, "STATUS.ANALYSIS CONFIRMED");

    // job at 300 answered one step below its level, the register lowered to 234 right after the handshake
    const int other = 4;
    const int below = model::confirm_level(300) - 1;
    b.cyc_answer = [&](const CycJob& job) {
        CycAnswer answer;
        answer.rate = rate + job.lane;
        answer.quality = below;
        b.config.rate_threshold = 234;
        return answer;
    };
    b.commit(other, lane_bank(other, 60));
    b.wait_for([&] { return b.state(other) == kRun; }, 600000, "lane 4 in RUN");
    const size_t second_jobs = b.cyc_jobs.size() - first_jobs;
    std::printf("  threshold 300 at the handshake, 234 after it, quality %d: %zu cyclic jobs\n", below, second_jobs);
    r.check(second_jobs == 2, "confirming capture below the level latched with the job");
    r.check(b.analysis(other) == model::kAnConfirmed, "STATUS.ANALYSIS CONFIRMED after the confirming capture");
    r.check(b.reg_rate(other) == rate + unsigned(other), "RATE taken");
    return finish(b, 5);
}

// an auto lane shifts GAIN by whole octaves from the claimed band power, a fixed lane keeps GAIN
int test_auto_gain(uint64_t seed, int argc, char** argv) {
    Bench b("sch_auto_gain", seed, argc, argv);
    TbResult& r = b.result();

    // powers in decreasing order, so lane l claims entry l: saturation, right shifts, the rounding edges, no shift
    const uint32_t powers[6] = {2700, 1894, 1893, 1766, 1765, 100};
    const uint32_t gains[6] = {0x0100, 0x0100, 0x0300, 0x1234, 0x0100, 0x0100};
    b.table.clear();
    for (int e = 0; e < 6; ++e) b.table.push_back({uint32_t(200 + 300 * e), 40, powers[e]});
    b.table_count = 6;
    b.reset();
    for (int lane = 0; lane < 6; ++lane) {
        Bank bank = lane_bank(lane, 0);
        bank.automatic = true;
        bank.gain = gains[lane];
        b.commit(lane, bank);
        b.wait_for([&] { return b.ddc_commits[lane] == 1; }, 20000, "auto tuning");
        b.run(2);
        const uint32_t want = model::lane_gain(gains[lane], true, powers[lane]);
        std::printf("  lane %d: DET_POWER %u, GAIN 0x%04x, shift %d, gain 0x%04x (ddc 0x%04x, cum 0x%04x)\n", lane,
                    powers[lane], gains[lane], model::auto_shift(powers[lane]), want, b.ddc_gain(lane),
                    b.cum_gain(lane));
        r.check(b.ddc_nco(lane) == (b.table[lane].centre << 20), "lane claims the expected entry");
        r.check(b.ddc_gain(lane) == want, "tkd_ddc gain of the auto lane");
        r.check(b.cum_gain(lane) == want, "gain in force for tkd_cum");
    }

    // a fixed lane uses GAIN as it is
    const int lane = 7;
    Bank bank = lane_bank(lane, 300);
    bank.gain = 0x0321;
    b.commit(lane, bank);
    b.wait_for([&] { return b.ddc_commits[lane] == 1; }, 20000, "fixed tuning");
    b.run(2);
    r.check(b.ddc_gain(lane) == 0x0321 && b.cum_gain(lane) == 0x0321, "fixed lane gain is GAIN");
    return finish(b, 19);
}

// a detection of two adjacent carriers: unknown rates, backoff, and what software sees
int test_merged_carriers(uint64_t seed, int argc, char** argv) {
    Bench b("sch_merged_carriers", seed, argc, argv);
    TbResult& r = b.result();
    b.config.backoff_base = 20000;
    b.table = {{1200, 420, 90}};
    b.table_count = 1;
    b.reset();

    // BANDWIDTH, LOW_QUALITY, then a first rate of one carrier and a second rate of the other
    const unsigned statuses[4] = {tkd_cyc::kBandwidth, tkd_cyc::kLowQuality, tkd_cyc::kOk, tkd_cyc::kOk};
    const uint32_t rates[4] = {0, 0, 0x3A000000u, 0x46000000u};
    int job = 0;
    b.cyc_answer = [&](const CycJob&) {
        CycAnswer answer;
        answer.status = statuses[job % 4];
        answer.rate = statuses[job % 4] == tkd_cyc::kOk ? rates[job % 4] : 0;
        ++job;
        return answer;
    };
    const int lane = 0;
    Bank bank = lane_bank(lane, 0);
    bank.automatic = true;
    b.commit(lane, bank);

    const unsigned want[3] = {model::kAnBandwidth, model::kAnLowQuality, model::kAnMismatch};
    int shown = 0;
    for (int attempt = 0; attempt < 3; ++attempt) {
        b.wait_for([&] {
            if (b.reg_rate(lane) != 0 || b.reg_offset(lane) != 0) ++shown;
            return b.retry_events.size() == size_t(attempt + 1);
        }, 400000, "failed attempt");
        b.run(3);
        r.check(b.analysis(lane) == want[attempt], "STATUS.ANALYSIS gives the cause");
        if (b.analysis(lane) != want[attempt])
            std::printf("  attempt %d: ANALYSIS %u expected %u\n", attempt, b.analysis(lane), want[attempt]);
        r.check(b.state(lane) == kBackoff, "STATE BACKOFF");
        const uint64_t claim = uint64_t(b.top().sch_reg_claim) & 15;
        r.check(claim == 1, "the merged detection stays claimed by the lane");
    }
    b.wait_for([&] { return count_of(b.restart_events, lane) >= 3; }, 400000, "third retry");
    r.check(b.ddc_commits[lane] == 1, "no retune, the lane keeps its tuning");
    r.check(b.records.size() >= 3, "one record per attempt");
    for (const auto& entry : b.records) {
        const model::Record& record = entry.second;
        r.check(record.acquisition && record.error && !record.token && record.samples == 0 && record.rate == 0 &&
                    record.offset == 0,
                "record with ACQUISITION and ERROR and no rate");
    }
    r.check(shown == 0, "RATE and OFFSET stay zero");
    r.check(b.cyc_jobs.size() >= 4, "the mismatched pair took two jobs");
    return finish(b, 15);
}

}  // namespace tb_sch
