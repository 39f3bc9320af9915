#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <thread>

#include "Vtb_cum_top.h"
#include "tb_common.h"
#include "tb_cum_acq.h"
#include "tb_cum_symbols.h"
#include "tkd_cum_model.h"

namespace {

using tkd_cum::LaneSettings;
using tkd_cum::Result;
using tkd_cum::Symbol;
using Tree = std::array<uint32_t, tkd_cum::kNodes>;

constexpr int kLanes = tkd_cum::kLanes;
constexpr long kJobLimit = 480;
constexpr long kJobWatchdog = 4000;
constexpr long kBlockWatchdog = 200;
constexpr unsigned kProbeLast = 2 * tkd_cum::kFeatures - 1;

// least distance of a class from a threshold on its path, as a share of the gap between the class means
constexpr double kSplitRule = 0.1;

// symbol token fields
constexpr int kSyQ = 16;
constexpr int kSyEpoch = 74;
constexpr int kSyLane = 78;
constexpr int kSyFlag = 81;

struct Outcome {
    bool valid = false;
    Result result;
    long cycles = 0;
};

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv) : rng_(seed) {
        context_ = std::make_unique<VerilatedContext>();
        context_->commandArgs(argc, argv);
        context_->randSeed(int(seed));
        context_->fatalOnError(false);
        top_ = std::make_unique<Vtb_cum_top>(context_.get(), "tb_cum_top");
        result_ = std::make_unique<TbResult>(context_.get(), name);
        for (auto& tree : trees_) tree.fill(0xBEF00000u);
        top_->clk = 0;
        top_->rst_n = 0;
        top_->sym_valid = 0;
        top_->eqg_valid = 0;
        top_->job_valid = 0;
        top_->job_abort = 0;
        top_->node_we = 0;
        top_->other_req = 0;
        apply_settings();
        top_->eval();
    }

    ~Bench() { top_->final(); }

    TbResult& result() { return *result_; }
    std::mt19937_64& rng() { return rng_; }
    LaneSettings& lane(unsigned index) { return lanes_[index]; }
    const Tree& tree(unsigned bank) const { return trees_[bank]; }
    const tkd_cum::LaneAccumulator& accumulator(unsigned index) const { return accumulators_[index]; }

    void reset(int cycles) {
        top_->rst_n = 0;
        for (int i = 0; i < cycles; ++i) tick();
        top_->rst_n = 1;
        for (int i = 0; i < 4; ++i) tick();
        for (auto& acc : accumulators_) acc.restart();
        closed_valid_.fill(false);
        eqg_.fill({0, 0});

        // node registers come out of reset rejecting every carrier
        Tree reset_tree;
        reset_tree.fill(0xBEF00000u);
        write_tree(0, reset_tree);
        write_tree(1, reset_tree);
    }

    void write_tree(unsigned bank, const Tree& tree) {
        trees_[bank] = tree;
        for (unsigned n = 0; n < tree.size(); ++n) {
            top_->node_we = 1;
            top_->node_waddr = (bank << 5) | n;
            top_->node_wdata = tree[n];
            tick();
        }
        top_->node_we = 0;
    }

    // an epoch start drops the lane's blocks and its equalizer gain
    void set_epoch(unsigned index, unsigned epoch) {
        if (lanes_[index].epoch != epoch) {
            accumulators_[index].restart();
            closed_valid_[index] = false;
            eqg_[index] = {0, 0};
        }
        lanes_[index].epoch = epoch;
    }

    void send_eqg(unsigned index, unsigned epoch) {
        if (epoch == lanes_[index].epoch) eqg_[index] = {lanes_[index].eqg_mant, lanes_[index].eqg_exp};
        top_->eqg_valid = 1;
        top_->eqg_lane = index;
        top_->eqg_epoch = epoch;
        top_->eqg_mant = lanes_[index].eqg_mant;
        top_->eqg_exp = lanes_[index].eqg_exp;
        tick();
        top_->eqg_valid = 0;
    }

    // one token, the model takes it only with the lane's epoch
    void send(const Symbol& symbol) {
        top_->sym_valid = 1;
        uint32_t words[3] = {0, 0, 0};
        words[0] = uint32_t(uint16_t(symbol.re)) | uint32_t(uint16_t(symbol.im)) << kSyQ;
        words[2] |= (symbol.epoch & 0xFu) << (kSyEpoch - 64);
        words[2] |= (symbol.lane & 0x7u) << (kSyLane - 64);
        words[2] |= (symbol.flags & 0xFu) << (kSyFlag - 64);
        words[1] = uint32_t(rng_() & 0x3FFu) << 10;
        top_->sym_token[0] = words[0];
        top_->sym_token[1] = words[1];
        top_->sym_token[2] = words[2];
        if (symbol.epoch == lanes_[symbol.lane].epoch) {
            if (symbol.flags & tkd_cum::kFlagBlock) block_settings_[symbol.lane] = lanes_[symbol.lane];
            if (accumulators_[symbol.lane].token(symbol, lanes_[symbol.lane].ncode)) {
                expected_done_[symbol.lane]++;
                closed_valid_[symbol.lane] = true;
            }
        }
        tick();
        top_->sym_valid = 0;
    }

    void idle(int cycles) {
        for (int i = 0; i < cycles; ++i) tick();
    }

    // an abort while no job runs must be ignored
    void idle_abort(int cycles) {
        top_->job_abort = 1;
        for (int i = 0; i < cycles; ++i) {
            top_->eval();
            if (top_->result_valid) result_->fail("result after an abort while idle");
            tick();
        }
        top_->job_abort = 0;
        result_->count_check();
    }

    // block_done pulses seen against the blocks the model closed
    bool check_done(const char* what) {
        idle(int(kBlockWatchdog));
        bool same = true;
        for (int l = 0; l < kLanes; ++l) {
            if (done_[l] != expected_done_[l]) {
                result_->fail("%s: lane %d block_done pulses %d, expected %d", what, l, done_[l], expected_done_[l]);
                same = false;
            }
            done_[l] = expected_done_[l] = 0;
        }
        result_->count_check();
        return same;
    }

    Outcome run_job(unsigned index, unsigned epoch, unsigned bank, long abort_at = -1) {
        Outcome outcome;
        top_->job_valid = 1;
        top_->job_lane = index;
        top_->job_epoch = epoch;
        top_->job_bank = bank;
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
        while (cycle_ - start < kJobWatchdog) {
            const long elapsed = cycle_ - start;
            top_->job_abort = abort_at >= 0 && elapsed == abort_at;
            top_->other_req = unsigned(rng_() & 3) & unsigned(-int(recip_noise_));
            top_->eval();
            if (top_->result_valid) {
                outcome.valid = true;
                outcome.cycles = elapsed;
                outcome.result = Result::unpack(top_->result);
                tick();
                break;
            }
            tick();
        }
        top_->job_abort = 0;
        top_->other_req = 0;
        if (!outcome.valid) result_->fail("no result within %ld cycles of the job start", kJobWatchdog);
        for (int i = 0; i < 16; ++i) {
            top_->eval();
            if (top_->result_valid) result_->fail("extra result after the job of lane %u", index);
            tick();
        }
        return outcome;
    }

    // settings as latched at the BLOCK token, the equalizer gain as last taken
    Result expected(unsigned index, unsigned epoch, unsigned bank) const {
        if (!closed_valid_[index] || epoch != lanes_[index].epoch) {
            Result aborted;
            aborted.status = tkd_cum::kAbort;
            aborted.lane = index;
            aborted.epoch = epoch;
            return aborted;
        }
        const tkd_cum::Block& block = accumulators_[index].closed();
        LaneSettings settings = block_settings_[index];
        settings.eqg_mant = eqg_[index].first;
        settings.eqg_exp = eqg_[index].second;
        return tkd_cum::evaluate(block.sums, block.ncode, block.is_short, settings, trees_[bank], index, epoch);
    }

    bool compare(const Outcome& outcome, unsigned index, unsigned epoch, unsigned bank, const std::string& what,
                 bool check_time = true) {
        const Result want = expected(index, epoch, bank);
        const bool same = outcome.valid && tkd_cum::same_result(want, outcome.result);
        result_->check(same, (what + ": result differs from the model").c_str());
        if (!same) {
            print("expected", want);
            if (outcome.valid) print("seen    ", outcome.result);
        }
        if (check_time) result_->check(outcome.valid && outcome.cycles <= kJobLimit, (what + ": job over 480 cycles").c_str());
        return same;
    }

    static void print(const char* tag, const Result& r) {
        std::printf("    %s: cls %u status %u leaf %u noise %04x/%u gain %u lane %u epoch %u\n", tag, r.cls, r.status,
                    r.leaf, r.noise_mant, r.noise_exp, r.gain, r.lane, r.epoch);
    }

    void set_recip_noise(bool on) { recip_noise_ = on; }
    int finish(long min_checks) { return result_->finish(min_checks); }

  private:
    // the ports are repacked only when a lane setting changed, because the packing dominates the tick
    void apply_settings() {
        if (applied_valid_ && std::memcmp(&applied_, &lanes_, sizeof(lanes_)) == 0) return;
        applied_ = lanes_;
        applied_valid_ = true;
        for (int l = 0; l < kLanes; ++l) {
            const LaneSettings& s = lanes_[l];
            set_field(top_->lane_epoch, l * 4, 4, s.epoch);
            set_field(top_->lane_floor, l * 12, 12, s.floor);
            set_field(top_->lane_fcode, l * 3, 3, s.fcode);
            set_field(top_->lane_gain, l * 16, 16, s.gain);
            set_field(top_->lane_dcode, l * 3, 3, s.dcode);
            set_field(top_->lane_rate, l * 32, 32, s.rate);
            set_field(top_->lane_ncode, l * 2, 2, s.ncode);
        }
    }

    template <typename T>
    static void set_field(T& port, int lsb, int width, uint64_t value) {
        if constexpr (std::is_integral<T>::value) {
            const T mask = T(((uint64_t(1) << width) - 1) << lsb);
            port = T((port & ~mask) | (T(value << lsb) & mask));
        } else {
            for (int b = 0; b < width; ++b) {
                const int bit = lsb + b;
                uint32_t& word = port[bit / 32];
                word = (word & ~(1u << (bit % 32))) | (uint32_t((value >> b) & 1) << (bit % 32));
            }
        }
    }

    void tick() {
        apply_settings();
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
        top_->clk = 0;
        top_->eval();
        context_->timeInc(1);
        for (int l = 0; l < kLanes; ++l)
            if ((top_->block_done >> l) & 1) ++done_[l];
        ++cycle_;
    }

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtb_cum_top> top_;
    std::unique_ptr<TbResult> result_;
    std::mt19937_64 rng_;
    long cycle_ = 0;
    std::array<LaneSettings, kLanes> lanes_{};
    std::array<LaneSettings, kLanes> applied_{};
    bool applied_valid_ = false;
    std::array<LaneSettings, kLanes> block_settings_{};
    std::array<std::pair<unsigned, unsigned>, kLanes> eqg_{};
    std::array<bool, kLanes> closed_valid_{};
    std::array<tkd_cum::LaneAccumulator, kLanes> accumulators_{};
    std::array<Tree, 2> trees_{};
    std::array<int, kLanes> done_{};
    std::array<int, kLanes> expected_done_{};
    bool recip_noise_ = true;
};

// a block of one lane: BLOCK on the first symbol (or on a MARK token ahead of it) and BOUNDARY on the last
std::vector<Symbol> block_tokens(const CumBurst& burst, unsigned lane, unsigned epoch, size_t symbols, bool block_mark,
                                 bool boundary_mark) {
    std::vector<Symbol> tokens;
    if (block_mark) tokens.push_back({0, 0, epoch, lane, tkd_cum::kFlagBlock | tkd_cum::kFlagMark});
    for (size_t k = 0; k < symbols; ++k) {
        Symbol s{burst.re[k], burst.im[k], epoch, lane, tkd_cum::kFlagAcq};
        if (k == 0 && !block_mark) s.flags |= tkd_cum::kFlagBlock;
        if (k + 1 == symbols && !boundary_mark) s.flags |= tkd_cum::kFlagBoundary;
        tokens.push_back(s);
    }
    if (boundary_mark) tokens.push_back({0, 0, epoch, lane, tkd_cum::kFlagBoundary | tkd_cum::kFlagMark});
    return tokens;
}

// settings with random dcode, fcode and gain word, the floor word fitted to the noise
void random_settings(std::mt19937_64& rng, LaneSettings& lane, double noise, unsigned ncode) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    lane.ncode = ncode;
    lane.rate = uint32_t(std::ldexp(0.75 + 1.2 * unit(rng), 30));
    cum_eqg(0.3 + 3.0 * unit(rng), lane.eqg_mant, lane.eqg_exp);
    lane.dcode = unsigned(rng() % 7);
    lane.fcode = unsigned(rng() % 8);
    lane.gain = unsigned(64 + rng() % 4000);
    const int b_table[8] = {1082, 674, 436, 290, 196, 134, 93, 65};
    const double w = double((uint64_t(lane.rate) + (1u << 15)) >> 16) / 16384.0;
    const double g = std::ldexp(double(lane.eqg_mant), int(lane.eqg_exp) - 40);
    const double ls = 1024.0 * std::log2(noise / (w * g));
    const double rest = 3497 + b_table[lane.fcode] + 32.0 * (tkd_log2_q6(lane.gain) - 512) + 6144 -
                        1024.0 * (lane.dcode + 32);
    lane.floor = unsigned(std::min(4095L, std::max(0L, std::lround((ls - rest) / 16.0))));
}

// random gaps, one token per cycle at most
void send_all(Bench& bench, const std::vector<Symbol>& tokens, double gap_share) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (const Symbol& s : tokens) {
        while (gap_share > 0.0 && unit(bench.rng()) < gap_share) bench.idle(1);
        bench.send(s);
    }
}

Tree probe_tree(const std::array<int, tkd_cum::kFeatures>& features, unsigned final_class) {
    Tree tree;
    tree.fill(0xBEF00000u);
    for (unsigned f = 0; f < tkd_cum::kFeatures; ++f) {
        const unsigned node = 2 * f;
        const unsigned next = f + 1 < tkd_cum::kFeatures ? node + 2 : tkd_cum::leaf_target(final_class);
        tree[node] = tkd_cum::node_word(f, features[f], tkd_cum::leaf_target(tkd_cum::kReject), node + 1);
        if (features[f] < 32767) tree[node + 1] = tkd_cum::node_word(f, features[f] + 1, next, tkd_cum::leaf_target(tkd_cum::kReject));
        else tree[node + 1] = tkd_cum::node_word(f, features[f], tkd_cum::leaf_target(tkd_cum::kReject), next);
    }
    return tree;
}

int test_bitexact(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 3 + 1);
    int jobs = 0;
    for (const std::string& cls : cum_classes()) {
        const unsigned lane = unsigned(rng() % kLanes);
        const unsigned ncode = unsigned(rng() % 3);
        const double esn0 = 8.0 + double(rng() % 10);
        const CumBurst burst = cum_burst(rng, cls, esn0, int(1024u << ncode));
        bench.set_epoch(lane, unsigned(rng() & 15));
        random_settings(rng, bench.lane(lane), burst.noise, ncode);
        bench.send_eqg(lane, bench.lane(lane).epoch);
        send_all(bench, block_tokens(burst, lane, bench.lane(lane).epoch, burst.re.size(), rng() & 1, rng() & 1), 0.2);
        bench.check_done(cls.c_str());
        const Outcome outcome = bench.run_job(lane, bench.lane(lane).epoch, 0);
        bench.compare(outcome, lane, bench.lane(lane).epoch, 0, cls);
        std::printf("  %s at %.0f dB, N %u: decided %u in %ld cycles\n", cls.c_str(), esn0, 1024u << ncode,
                    outcome.result.cls, outcome.cycles);
        ++jobs;
    }

    // pure noise gives a reject with its fields
    const CumBurst noise = cum_noise_burst(rng, 1024);
    bench.set_epoch(2, 3);
    random_settings(rng, bench.lane(2), noise.noise, 0);
    bench.send_eqg(2, 3);
    send_all(bench, block_tokens(noise, 2, 3, 1024, false, false), 0.0);
    bench.check_done("noise");
    bench.compare(bench.run_job(2, 3, 0), 2, 3, 0, "noise");
    return bench.finish(3 * (jobs + 1));
}

int test_features_exact(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 5 + 2);
    unsigned bank = 0;
    for (const std::string& cls : cum_classes()) {
        const unsigned lane = unsigned(rng() % kLanes);
        const CumBurst burst = cum_burst(rng, cls, 6.0 + double(rng() % 14), 1024);
        bench.set_epoch(lane, unsigned(rng() & 15));
        random_settings(rng, bench.lane(lane), burst.noise * (0.5 + 0.5 * (rng() % 3)), 0);
        bench.send_eqg(lane, bench.lane(lane).epoch);
        send_all(bench, block_tokens(burst, lane, bench.lane(lane).epoch, 1024, false, false), 0.0);
        bench.check_done(cls.c_str());

        // every feature must hit its own threshold exactly, so the walk ends at the last probe node
        const Result want = bench.expected(lane, bench.lane(lane).epoch, 0);
        if (!want.c21s_positive) {
            std::printf("  %s: c21s not positive in the model, block skipped\n", cls.c_str());
            continue;
        }
        bank ^= 1;
        bench.write_tree(bank, probe_tree(want.features, cum_class_code(cls)));
        const Outcome outcome = bench.run_job(lane, bench.lane(lane).epoch, bank);
        bench.compare(outcome, lane, bench.lane(lane).epoch, bank, cls);
        bench.result().check(outcome.valid && outcome.result.leaf == kProbeLast && outcome.result.cls == cum_class_code(cls),
                             "probe walk did not reach its last node");
        if (outcome.valid && outcome.result.leaf != kProbeLast)
            std::printf("  %s: probe walk left at node %u, feature %u differs from the model\n", cls.c_str(),
                        outcome.result.leaf, outcome.result.leaf / 2);
        std::printf("  %s features:", cls.c_str());
        for (int f : want.features) std::printf(" %d", f);
        std::printf("\n");
    }
    return bench.finish(20);
}

// the floor word 0 at the largest dcode and fcode leaves s2 far below one LSB of M21
int test_moments_exact(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 23 + 9);
    unsigned bank = 0;
    for (const std::string& cls : cum_classes()) {
        const unsigned lane = unsigned(rng() % kLanes);
        const unsigned ncode = unsigned(rng() % 3);
        const CumBurst burst = cum_burst(rng, cls, 20.0, int(1024u << ncode));
        bench.set_epoch(lane, unsigned(rng() & 15));
        LaneSettings& settings = bench.lane(lane);
        settings = LaneSettings{settings.epoch, 0, 7, 1, 6, 0x40000000u, ncode, 0x8000, 0};
        bench.send_eqg(lane, settings.epoch);
        send_all(bench, block_tokens(burst, lane, settings.epoch, burst.re.size(), false, false), 0.0);
        bench.check_done(cls.c_str());
        const Result want = bench.expected(lane, settings.epoch, 0);
        bank ^= 1;
        bench.write_tree(bank, probe_tree(want.features, cum_class_code(cls)));
        const Outcome outcome = bench.run_job(lane, settings.epoch, bank);
        bench.compare(outcome, lane, settings.epoch, bank, cls);
        if (outcome.valid && outcome.result.leaf != kProbeLast)
            std::printf("  %s: probe walk left at node %u, feature %u differs from the model\n", cls.c_str(),
                        outcome.result.leaf, outcome.result.leaf / 2);
        std::printf("  %s c21s (%d, %d) s2 (%d, %d) features:", cls.c_str(), want.c21s.m, want.c21s.e, want.s2.m,
                    want.s2.e);
        for (int f : want.features) std::printf(" %d", f);
        std::printf("\n");
    }
    return bench.finish(14);
}

// the same symbols as a new block for every change of one noise input, so a mismatch names its input
int test_noise_path(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 29 + 11);
    const CumBurst burst = cum_burst(rng, "QPSK", 8.0, 1024);
    bench.set_epoch(3, 7);
    LaneSettings& lane = bench.lane(3);
    lane = cum_settings(rng, burst.noise, 1.0);
    lane.epoch = 7;
    lane.ncode = 0;
    const LaneSettings base = lane;
    int mismatches = 0;
    int jobs = 0;
    auto job = [&](const char* what, unsigned value) {
        bench.idle(4);
        bench.send_eqg(3, 7);
        send_all(bench, block_tokens(burst, 3, 7, 1024, false, false), 0.0);
        bench.check_done(what);
        const Outcome outcome = bench.run_job(3, 7, 0);
        if (!bench.compare(outcome, 3, 7, 0, std::string(what) + " " + std::to_string(value))) ++mismatches;
        ++jobs;
        lane = base;
    };
    job("base", 0);
    for (unsigned f = 0; f < 8; ++f) {
        lane.fcode = f;
        lane.floor = base.floor - 2 * f;
        job("fcode", f);
    }
    for (unsigned d = 0; d < 7; ++d) {
        lane.dcode = d;
        lane.floor = base.floor + 64 * d;
        job("dcode", d);
    }
    for (unsigned g : {256u, 257u, 300u, 511u, 512u, 1000u, 128u, 65535u}) {
        lane.gain = g;
        lane.floor = unsigned(int(base.floor) - 2 * (tkd_log2_q6(g) - 512));
        job("gain", g);
    }
    for (int step : {1, 3, 16, 17, 63, 64, 65, 200}) {
        lane.floor = base.floor + step;
        job("floor step", unsigned(step));
    }
    for (uint32_t rate : {0x30000000u, 0x40008000u, 0x4000FFFFu, 0x7FFF0000u}) {
        lane.rate = rate;
        job("rate", rate);
    }
    for (double g : {0.3, 0.5, 0.999, 2.0, 7.5}) {
        cum_eqg(g, lane.eqg_mant, lane.eqg_exp);
        job("eqg", unsigned(g * 1000));
    }
    std::printf("  %d of %d jobs differ\n", mismatches, jobs);
    return bench.finish(3 * jobs);
}

int test_tree_banks(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    std::mt19937_64 rng(seed * 7 + 3);
    const CumBurst burst = cum_burst(rng, "16QAM", 15.0, 1024);
    bench.set_epoch(4, 9);
    random_settings(rng, bench.lane(4), burst.noise, 0);
    bench.send_eqg(4, 9);
    send_all(bench, block_tokens(burst, 4, 9, 1024, false, false), 0.0);
    bench.check_done("block");

    // reset value of the nodes rejects
    bench.compare(bench.run_job(4, 9, 0), 4, 9, 0, "reset tree");
    bench.compare(bench.run_job(4, 9, 1), 4, 9, 1, "reset tree bank 1");

    // default tree in bank 1, a one-leaf tree in bank 0
    bench.write_tree(1, tkd_cum::default_tree());
    Tree single;
    single.fill(0xBEF00000u);
    single[0] = tkd_cum::node_word(tkd_cum::kC42, -32768, tkd_cum::leaf_target(1), tkd_cum::leaf_target(tkd_cum::k64qam));
    bench.write_tree(0, single);
    const Outcome by_default = bench.run_job(4, 9, 1);
    bench.compare(by_default, 4, 9, 1, "default tree");
    bench.result().check(by_default.result.cls == tkd_cum::k16qam, "default tree on 16QAM at 15 dB");
    const Outcome by_single = bench.run_job(4, 9, 0);
    bench.compare(by_single, 4, 9, 0, "one-leaf tree");
    bench.result().check(by_single.result.cls == tkd_cum::k64qam && by_single.result.leaf == 0, "one-leaf tree");

    // a loop through every node runs into the walk limit
    Tree loop;
    for (unsigned n = 0; n < loop.size(); ++n)
        loop[n] = tkd_cum::node_word(unsigned(n % 8), int(rng() % 65536) - 32768, (n + 1) % 32, (n + 1) % 32);
    bench.write_tree(1, loop);
    const Outcome limited = bench.run_job(4, 9, 1);
    bench.compare(limited, 4, 9, 1, "walk limit");
    bench.result().check(limited.result.cls == tkd_cum::kReject, "walk limit gives a reject");

    // random trees over every feature and leaf class
    for (int round = 0; round < 6; ++round) {
        Tree random_tree;
        for (unsigned n = 0; n < random_tree.size(); ++n) {
            auto target = [&]() {
                const unsigned pick = unsigned(rng() % 4);
                return pick == 0 ? tkd_cum::leaf_target(unsigned(rng() % 8))
                                 : pick == 1 ? tkd_cum::leaf_target(tkd_cum::kReject) : unsigned(rng() % 32);
            };
            const int threshold = int(rng() % 2 ? int(rng() % 65536) - 32768 : int(rng() % 8192) - 4096);
            random_tree[n] = tkd_cum::node_word(unsigned(rng() % 16), threshold, target(), target());
        }
        const unsigned bank = unsigned(round & 1);
        bench.write_tree(bank, random_tree);
        bench.compare(bench.run_job(4, 9, bank), 4, 9, bank, "random tree " + std::to_string(round));
    }
    return bench.finish(20);
}

int test_short_block(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 11 + 4);
    const CumBurst burst = cum_burst(rng, "QPSK", 12.0, 1024);
    bench.set_epoch(1, 2);
    random_settings(rng, bench.lane(1), burst.noise, 0);
    bench.send_eqg(1, 2);
    send_all(bench, block_tokens(burst, 1, 2, 700, false, false), 0.1);
    bench.check_done("short block");
    const Outcome outcome = bench.run_job(1, 2, 0);
    bench.compare(outcome, 1, 2, 0, "short block");
    bench.result().check(outcome.result.status == tkd_cum::kShort && outcome.result.cls == tkd_cum::kReject,
                         "short block gives SHORT and REJECT");

    // symbols beyond N are not counted, and a marked boundary closes the full block
    const CumBurst longer = cum_burst(rng, "8PSK", 14.0, 1300);
    send_all(bench, block_tokens(longer, 1, 2, 1300, true, true), 0.1);
    bench.check_done("long block");
    bench.compare(bench.run_job(1, 2, 0), 1, 2, 0, "block longer than N");
    return bench.finish(5);
}

int test_abort(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 13 + 5);
    for (long at : {0L, 1L, 7L, 40L, 120L, 300L}) {
        const unsigned lane = unsigned(rng() % kLanes);
        const CumBurst burst = cum_burst(rng, cum_classes()[rng() % 7], 15.0, 1024);
        bench.set_epoch(lane, unsigned(rng() & 15));
        random_settings(rng, bench.lane(lane), burst.noise, 0);
        bench.send_eqg(lane, bench.lane(lane).epoch);
        send_all(bench, block_tokens(burst, lane, bench.lane(lane).epoch, 1024, false, false), 0.0);
        bench.check_done("block");
        const Outcome aborted = bench.run_job(lane, bench.lane(lane).epoch, 0, at);
        if (aborted.valid && aborted.cycles < at) {
            std::printf("  job ended at cycle %ld before the abort at %ld\n", aborted.cycles, at);
            bench.compare(aborted, lane, bench.lane(lane).epoch, 0, "job before its abort");
        } else {
            bench.result().check(aborted.valid && aborted.result.status == tkd_cum::kAbort &&
                                     aborted.result.lane == lane && aborted.result.epoch == bench.lane(lane).epoch,
                                 "abort gives no ABORT result of the job's lane and epoch");
            bench.result().check(aborted.valid && aborted.cycles <= at + 1, "ABORT later than the next cycle");
            std::printf("  abort at cycle %ld: status %u in cycle %ld\n", at, aborted.result.status, aborted.cycles);
        }

        // the same block again must give the full result
        bench.idle_abort(int(rng() % 30));
        bench.compare(bench.run_job(lane, bench.lane(lane).epoch, 0), lane, bench.lane(lane).epoch, 0,
                      "job after an abort");
    }
    return bench.finish(24);
}

int test_stale_epoch(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 17 + 6);

    // stale tokens and a stale noise gain interleaved with a block
    const CumBurst burst = cum_burst(rng, "16APSK", 15.0, 1024);
    const CumBurst junk = cum_burst(rng, "BPSK", 20.0, 1024);
    bench.set_epoch(6, 4);
    random_settings(rng, bench.lane(6), burst.noise, 0);
    bench.send_eqg(6, 4);
    auto tokens = block_tokens(burst, 6, 4, 1024, false, false);
    auto stale = block_tokens(junk, 6, 3, 1024, false, false);
    std::vector<Symbol> mixed;
    for (size_t k = 0; k < tokens.size(); ++k) {
        mixed.push_back(tokens[k]);
        if (k % 3 == 0) mixed.push_back(stale[k]);
    }
    mixed.insert(mixed.begin() + 500, stale.back());
    send_all(bench, mixed, 0.0);
    const unsigned kept_mant = bench.lane(6).eqg_mant, kept_exp = bench.lane(6).eqg_exp;
    bench.lane(6).eqg_mant = 0x8000;
    bench.lane(6).eqg_exp = 20;
    bench.send_eqg(6, 3);
    bench.lane(6).eqg_mant = kept_mant;
    bench.lane(6).eqg_exp = kept_exp;
    bench.check_done("block with stale tokens");
    bench.compare(bench.run_job(6, 4, 0), 6, 4, 0, "block with stale tokens");

    // an epoch change in mid-block clears the lane, the old block never closes
    const CumBurst cut = cum_burst(rng, "QPSK", 15.0, 1024);
    auto first = block_tokens(cut, 6, 4, 1024, false, false);
    first.resize(600);
    send_all(bench, first, 0.0);
    bench.set_epoch(6, 5);
    bench.idle(2);
    auto rest = block_tokens(cut, 6, 4, 1024, false, false);
    send_all(bench, std::vector<Symbol>(rest.begin() + 600, rest.end()), 0.0);
    bench.check_done("block cut by an epoch change");
    const CumBurst fresh = cum_burst(rng, "8PSK", 15.0, 1024);
    bench.send_eqg(6, 5);
    send_all(bench, block_tokens(fresh, 6, 5, 1024, false, false), 0.0);
    bench.check_done("block of the new epoch");
    bench.compare(bench.run_job(6, 5, 0), 6, 5, 0, "block of the new epoch");

    // jobs of a stale epoch, and of a lane that never closed a block, give ABORT
    const Outcome stale_job = bench.run_job(6, 4, 0);
    bench.compare(stale_job, 6, 4, 0, "job of a stale epoch");
    bench.result().check(stale_job.valid && stale_job.cycles <= 1, "ABORT of a job without a block later than two cycles");
    bench.set_epoch(0, 2);
    bench.idle(2);
    bench.compare(bench.run_job(0, 2, 0), 0, 2, 0, "job of a lane without a block");

    // an epoch change after the block closed drops it
    bench.set_epoch(6, 6);
    bench.idle(2);
    bench.compare(bench.run_job(6, 6, 0), 6, 6, 0, "job after the epoch moved on");
    return bench.finish(14);
}

// an old-epoch BLOCK token still in the input register when the lane's epoch changes opens no block
int test_stale_block_token(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 31 + 12);
    int rounds = 0;
    for (unsigned lane = 0; lane < unsigned(kLanes); ++lane) {
        const bool block_mark = lane & 1;
        const unsigned old_epoch = unsigned(rng() & 15);
        const unsigned new_epoch = (old_epoch + 1 + unsigned(rng() % 15)) & 15;
        const CumBurst stale = cum_burst(rng, "BPSK", 20.0, 1024);
        const CumBurst fresh = cum_burst(rng, cum_classes()[rng() % 7], 15.0, 1024);
        bench.set_epoch(lane, old_epoch);
        random_settings(rng, bench.lane(lane), fresh.noise, 0);
        bench.send_eqg(lane, old_epoch);
        bench.idle(2);

        // the epoch moves on in the cycle after the BLOCK token is registered
        const auto old_tokens = block_tokens(stale, lane, old_epoch, 1024, block_mark, false);
        bench.send(old_tokens.front());
        bench.set_epoch(lane, new_epoch);

        // tokens of the new epoch without a BLOCK flag, ending in a BOUNDARY, must be ignored
        auto orphan = block_tokens(fresh, lane, new_epoch, 1024, false, false);
        orphan.front().flags &= ~tkd_cum::kFlagBlock;
        send_all(bench, orphan, 0.0);
        bench.check_done("new-epoch tokens after a stale BLOCK token");
        bench.compare(bench.run_job(lane, new_epoch, 0), lane, new_epoch, 0, "job after a stale BLOCK token");

        // a stale BLOCK token followed at once by the BLOCK token of the next epoch
        const unsigned next_epoch = (new_epoch + 1) & 15;
        bench.send(block_tokens(stale, lane, new_epoch, 1024, block_mark, false).front());
        bench.set_epoch(lane, next_epoch);
        send_all(bench, block_tokens(fresh, lane, next_epoch, 1024, block_mark, false), 0.0);
        bench.send_eqg(lane, next_epoch);
        bench.check_done("block right after a stale BLOCK token");
        bench.compare(bench.run_job(lane, next_epoch, 0), lane, next_epoch, 0, "block right after a stale BLOCK token");
        ++rounds;
    }
    return bench.finish(6L * rounds);
}

int test_lane_isolation(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    bench.write_tree(1, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 19 + 7);
    for (int round = 0; round < 2; ++round) {
        std::vector<std::vector<Symbol>> queues;
        std::vector<unsigned> lanes;
        for (unsigned lane = 0; lane < kLanes; ++lane) {
            if (round == 0 && lane % 2) continue;
            const std::string cls = cum_classes()[rng() % 7];
            const unsigned ncode = unsigned(rng() % 2);
            const CumBurst burst = cum_burst(rng, cls, 10.0 + double(rng() % 8), int(1024u << ncode));
            bench.set_epoch(lane, unsigned(rng() & 15));
            random_settings(rng, bench.lane(lane), burst.noise, ncode);
            bench.send_eqg(lane, bench.lane(lane).epoch);
            queues.push_back(block_tokens(burst, lane, bench.lane(lane).epoch, burst.re.size(), rng() & 1, rng() & 1));
            lanes.push_back(lane);
        }

        // tokens of all lanes interleaved at random, so that blocks close within a few cycles
        std::vector<size_t> next(queues.size(), 0);
        size_t left = 0;
        for (const auto& q : queues) left += q.size();
        std::vector<Symbol> mixed;
        while (left) {
            const size_t pick = size_t(rng() % queues.size());
            if (next[pick] >= queues[pick].size()) continue;
            mixed.push_back(queues[pick][next[pick]++]);
            --left;
        }
        send_all(bench, mixed, 0.05);
        bench.check_done("interleaved blocks");
        for (unsigned lane : lanes) {
            const unsigned bank = unsigned(rng() & 1);
            bench.compare(bench.run_job(lane, bench.lane(lane).epoch, bank), lane, bench.lane(lane).epoch, bank,
                          "lane " + std::to_string(lane));
        }
    }
    return bench.finish(24);
}

// one block through the unit on a lane of its own epoch, the unit's decision compared with the model
unsigned classify_block(Bench& bench, const CumBurst& burst, unsigned lane, const std::string& what,
                        std::array<int, tkd_cum::kFeatures>* features = nullptr) {
    bench.send_eqg(lane, bench.lane(lane).epoch);
    send_all(bench, block_tokens(burst, lane, bench.lane(lane).epoch, burst.re.size(), false, false), 0.0);
    bench.check_done(what.c_str());
    const Outcome outcome = bench.run_job(lane, bench.lane(lane).epoch, 0);
    bench.compare(outcome, lane, bench.lane(lane).epoch, 0, what);
    if (features) *features = bench.expected(lane, bench.lane(lane).epoch, 0).features;
    return outcome.valid ? outcome.result.cls : 0;
}

const char* const kFeatureNames[] = {"C20", "C40", "C41", "C42", "C60", "C63", "C80", "NSR", "RATIO", "L20", "L40"};

// the nodes from the root to the leaf of a class, with the side the class must take at each
bool class_path(const Tree& tree, unsigned node, unsigned cls, std::vector<std::pair<unsigned, bool>>& path,
                int depth = 0) {
    if (depth > tkd_cum::kMaxWalk) return false;
    const uint32_t word = tree[node];
    for (bool side : {false, true}) {
        const unsigned target = side ? (word >> 26) & 0x3Fu : (word >> 20) & 0x3Fu;
        path.push_back({node, side});
        if ((target & 0x20u) ? (target & 0xFu) == cls : class_path(tree, target & 0x1Fu, cls, path, depth + 1))
            return true;
        path.pop_back();
    }
    return false;
}

// worst and mean distance of a class from every threshold on its path, in feature units
void print_margins(const Tree& tree, const std::string& cls, const std::vector<std::array<int, tkd_cum::kFeatures>>& seen) {
    std::vector<std::pair<unsigned, bool>> path;
    if (!class_path(tree, 0, cum_class_code(cls), path)) {
        std::printf("  %-7s no path to its leaf\n", cls.c_str());
        return;
    }
    for (const auto& [node, side] : path) {
        const uint32_t word = tree[node];
        const unsigned feature = (word >> 16) & 0xFu;
        const int threshold = int16_t(word & 0xFFFFu);
        double worst = 1e9, sum = 0.0, square = 0.0;
        int wrong = 0;
        for (const auto& features : seen) {
            const int value = feature < unsigned(tkd_cum::kFeatures) ? features[feature] : 0;
            const double margin = (side ? value - threshold : threshold - value) / 4096.0;
            worst = std::min(worst, margin);
            sum += margin;
            square += margin * margin;
            wrong += side ? value < threshold : value >= threshold;
        }
        const double mean = sum / double(seen.size());
        const double spread = std::sqrt(std::max(0.0, square / double(seen.size()) - mean * mean));
        std::printf("  %-7s node %2u %-5s %s %7.3f  worst %+7.3f  mean %+7.3f  sd %6.3f  wrong side %d\n", cls.c_str(),
                    node, feature < unsigned(tkd_cum::kFeatures) ? kFeatureNames[feature] : "zero", side ? ">=" : "< ",
                    threshold / 4096.0, worst, mean, spread, wrong);
    }
}

// smallest distance of each class from every threshold on its path, as a share of the gap between the
// nearest class means on the two sides of the node. A side that ends in a reject leaf and holds no class
// takes the mirror of the nearest class mean about the threshold.
using FeatureSet = std::vector<std::array<int, tkd_cum::kFeatures>>;

bool split_margins(const Tree& tree, const std::vector<FeatureSet>& seen, double rule, const char* what) {
    std::printf("  split margins, %s, rule: smallest distance at least %.2f of the gap\n", what, rule);
    bool ok = true;
    std::vector<std::vector<std::pair<unsigned, bool>>> paths(seen.size());
    for (unsigned c = 0; c < seen.size(); ++c) {
        if (class_path(tree, 0, c + 1, paths[c]) && !seen[c].empty()) continue;
        std::printf("  %-7s no path to its leaf or no carrier\n", cum_classes()[c].c_str());
        ok = false;
    }
    for (unsigned node = 0; node < unsigned(tkd_cum::kNodes); ++node) {
        const uint32_t word = tree[node];
        const unsigned feature = (word >> 16) & 0xFu;
        const int threshold = int16_t(word & 0xFFFFu);
        auto value = [feature](const std::array<int, tkd_cum::kFeatures>& f) {
            return feature < unsigned(tkd_cum::kFeatures) ? f[feature] : 0;
        };

        // class means on each side of the node
        double below = -1e9, above = 1e9;
        std::vector<std::pair<unsigned, bool>> members;
        for (unsigned c = 0; c < seen.size(); ++c) {
            for (const auto& [n, side] : paths[c]) {
                if (n != node || seen[c].empty()) continue;
                double sum = 0.0;
                for (const auto& f : seen[c]) sum += value(f);
                const double mean = sum / double(seen[c].size());
                if (side) above = std::min(above, mean);
                else below = std::max(below, mean);
                members.push_back({c, side});
            }
        }
        if (members.empty()) continue;
        if (below < -1e8) below = 2.0 * threshold - above;
        if (above > 1e8) above = 2.0 * threshold - below;
        const double gap = above - below;

        for (const auto& [c, side] : members) {
            int worst = INT32_MAX, wrong = 0;
            for (const auto& f : seen[c]) {
                const int margin = side ? value(f) - threshold : threshold - value(f);
                worst = std::min(worst, margin);
                wrong += side ? value(f) < threshold : value(f) >= threshold;
            }
            const double share = gap > 0.0 ? worst / gap : -1.0;
            const bool met = share >= rule;
            ok = ok && met;
            std::printf("  node %2u %-5s %s %7.4f  %-7s smallest %+7.4f  gap %7.4f  share %+6.3f  wrong side %3d%s\n",
                        node, feature < unsigned(tkd_cum::kFeatures) ? kFeatureNames[feature] : "zero",
                        side ? ">=" : "< ", threshold / 4096.0, cum_classes()[c].c_str(), worst / 4096.0,
                        gap / 4096.0, share, wrong, met ? "" : "  below the rule");
        }
    }
    return ok;
}

// acquisition blocks are generated by worker threads ahead of the bench, each from its own seed
std::vector<CumAcqBlock> acq_blocks(unsigned cls, double esn0, int count, uint64_t seed, bool noise_only = false,
                                    double level_low = 0.1, double level_high = 0.35, unsigned ncode = 2,
                                    double residual = 1e-5) {
    std::vector<CumAcqBlock> blocks(static_cast<std::size_t>(count));
    const auto tree = tkd_cum::default_tree();
    const unsigned workers = 3;
    std::vector<std::thread> threads;
    for (unsigned w = 0; w < workers; ++w) {
        threads.emplace_back([&, w]() {
            for (int b = int(w); b < count; b += int(workers)) {
                std::mt19937_64 rng(seed * 1000003u + uint64_t(b));
                blocks[std::size_t(b)] =
                    cum_acq_block(rng, cls, esn0, residual, tree, level_low, level_high, noise_only, ncode);
            }
        });
    }
    for (auto& thread : threads) thread.join();
    return blocks;
}

// a block of tkd_car tokens with its history on a lane whose epoch is kept, so the lane's peak carries over
unsigned classify_acq(Bench& bench, const CumAcqBlock& block, unsigned lane, const std::string& what,
                      std::array<int, tkd_cum::kFeatures>& features) {
    const unsigned epoch = bench.lane(lane).epoch;
    bench.lane(lane) = block.settings;
    bench.lane(lane).epoch = epoch;
    bench.send_eqg(lane, epoch);
    std::vector<Symbol> tokens = block.tokens;
    for (Symbol& token : tokens) {
        token.lane = lane;
        token.epoch = epoch;
    }
    send_all(bench, tokens, 0.0);
    bench.check_done(what.c_str());
    const Outcome outcome = bench.run_job(lane, epoch, 0);
    bench.compare(outcome, lane, epoch, 0, what);
    features = bench.expected(lane, epoch, 0).features;
    return outcome.valid ? outcome.result.cls : 0;
}

void print_header(const char* what, double esn0, int bursts) {
    std::printf("  %s, Es/N0 %.0f dB, %d bursts per class, rows sent, columns decided\n  %-7s", what, esn0, bursts, "sent");
    for (const auto& cls : cum_classes()) std::printf("%8s", cls.c_str());
    std::printf("%8s%8s\n", "reject", "other");
}

void print_row(const std::string& cls, const std::array<int, 9>& row) {
    std::printf("  %-7s", cls.c_str());
    for (int v : row) std::printf("%8d", v);
    std::printf("\n");
}

int column(unsigned decided) { return decided >= 1 && decided <= 7 ? int(decided) - 1 : decided == tkd_cum::kReject ? 7 : 8; }

// bursts, pure noise and acquisition blocks of cum_classify and cum_split_margin, drawn from the same seeds
struct ClassifySets {
    // bursts and blocks with the line error, which the split rule covers, and blocks with the centroid error
    std::vector<std::vector<FeatureSet>> seen;
    std::vector<std::vector<FeatureSet>> centroid;
    bool bursts_ok = true;
    bool acq_ok = true;
    int noise_taken = 0;
    int acq_noise_taken = 0;
};

const double kLevels[] = {8.0, 11.0, 15.0};

// ideal symbols with a small residual offset, then acquisition blocks of the tkd_tim and tkd_car models
ClassifySets classify_sets(Bench& bench, const Tree& tree, int bursts, bool print, unsigned ncode = 2) {
    ClassifySets sets;
    sets.seen.assign(3, std::vector<FeatureSet>(cum_classes().size()));
    sets.centroid.assign(3, std::vector<FeatureSet>(cum_classes().size()));
    std::mt19937_64 rng(20261220);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    unsigned lane = 0;

    // equalized bursts
    for (int level = 0; level < 3; ++level) {
        const double esn0 = kLevels[level];
        if (print) print_header("equalized symbols", esn0, bursts);
        for (const auto& cls : cum_classes()) {
            std::array<int, 9> row{};
            for (int b = 0; b < bursts; ++b) {
                const CumBurst burst = cum_burst(rng, cls, esn0, int(1024u << ncode));
                lane = (lane + 1) % kLanes;
                const unsigned epoch = bench.lane(lane).epoch;
                bench.lane(lane) = cum_settings(rng, burst.noise, 0.5 + 3.5 * unit(rng), ncode);
                bench.lane(lane).epoch = epoch;
                std::array<int, tkd_cum::kFeatures> features{};
                ++row[column(classify_block(bench, burst, lane, cls, &features))];
                sets.seen[level][cum_class_code(cls) - 1].push_back(features);
            }
            if (print) print_row(cls, row);
            const int right = row[cum_class_code(cls) - 1];
            if (esn0 == 15.0 && right < 0.95 * bursts) {
                std::printf("  %s: %d of %d correct at 15 dB, target 95%%\n", cls.c_str(), right, bursts);
                sets.bursts_ok = false;
            }
        }
    }

    // pure noise
    for (int b = 0; b < bursts; ++b) {
        const CumBurst burst = cum_noise_burst(rng, int(1024u << ncode));
        lane = (lane + 1) % kLanes;
        const unsigned epoch = bench.lane(lane).epoch;
        bench.lane(lane) = cum_settings(rng, burst.noise, 0.5 + 3.5 * unit(rng), ncode);
        bench.lane(lane).epoch = epoch;
        const unsigned decided = classify_block(bench, burst, lane, "noise");
        if (decided != tkd_cum::kReject) ++sets.noise_taken;
    }
    if (print) std::printf("  pure noise decided as a class: %d of %d\n", sets.noise_taken, bursts);

    // acquisition blocks, residual offset within 1e-5 of the rate (line hint) and within 1.2e-2 (centroid)
    uint64_t acq_seed = 1;
    for (int level = 0; level < 6; ++level) {
        const double esn0 = kLevels[level % 3];
        const bool centroid = level >= 3;
        if (level == 3) acq_seed = 401;
        if (print)
            print_header(centroid ? "acquisition blocks, residual within 1.2e-2" : "acquisition blocks, residual within 1e-5",
                         esn0, bursts);
        std::vector<FeatureSet> acquired(cum_classes().size());
        for (const auto& cls : cum_classes()) {
            std::array<int, 9> row{};
            for (const CumAcqBlock& block : acq_blocks(cum_class_code(cls), esn0, bursts, acq_seed++, false, 0.1, 0.35,
                                                       ncode, centroid ? 1.2e-2 : 1e-5)) {
                lane = (lane + 1) % kLanes;
                std::array<int, tkd_cum::kFeatures> features{};
                ++row[column(block.tokens.empty() ? 0 : classify_acq(bench, block, lane, cls, features))];
                if (!block.tokens.empty()) {
                    acquired[cum_class_code(cls) - 1].push_back(features);
                    (centroid ? sets.centroid : sets.seen)[level % 3][cum_class_code(cls) - 1].push_back(features);
                }
                bench.result().check(!block.tokens.empty(), "acquisition block not closed");
            }
            if (print) print_row(cls, row);
            const int right = row[cum_class_code(cls) - 1];
            if (esn0 == 15.0 && right < 0.95 * bursts) {
                std::printf("  %s: %d of %d acquisition blocks correct at 15 dB, target 95%%\n", cls.c_str(), right,
                            bursts);
                sets.acq_ok = false;
            }
        }
        if (esn0 != 15.0 || !print) continue;
        std::printf("  margins of the acquisition blocks at 15 dB, feature units, positive on the side of the class\n");
        for (const auto& cls : cum_classes()) print_margins(tree, cls, acquired[cum_class_code(cls) - 1]);
    }

    // pure noise through tkd_tim and tkd_car
    for (const CumAcqBlock& block : acq_blocks(tkd_cum::kQpsk, 15.0, bursts, 22, true, 0.1, 0.35, ncode)) {
        lane = (lane + 1) % kLanes;
        std::array<int, tkd_cum::kFeatures> features{};
        const unsigned decided = block.tokens.empty() ? 0 : classify_acq(bench, block, lane, "noise", features);
        if (decided != tkd_cum::kReject) ++sets.acq_noise_taken;
    }
    if (print)
        std::printf("  pure noise through tkd_tim and tkd_car decided as a class: %d of %d\n", sets.acq_noise_taken,
                    bursts);
    return sets;
}

int test_classify(const std::string& name, uint64_t seed, int argc, char** argv, int bursts) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = tkd_cum::default_tree();
    bench.write_tree(0, tree);
    const ClassifySets sets = classify_sets(bench, tree, bursts, true);
    bench.result().check(sets.bursts_ok, "a class below 95% at 15 dB");
    bench.result().check(sets.noise_taken == 0, "pure noise decided as a class");
    bench.result().check(sets.acq_ok, "a class below 95% of its acquisition blocks at 15 dB");
    bench.result().check(sets.acq_noise_taken == 0, "pure noise through tkd_tim and tkd_car decided as a class");
    return bench.finish(long(bursts) * 7 * 3 * 3 * 2);
}

// the sets of cum_classify, the split rule checked at 15 dB and the lower levels printed. At NCODE 3 every burst
// and block holds 8,192 symbols and the same seeds are drawn
int test_split_margin(const std::string& name, uint64_t seed, int argc, char** argv, int bursts, unsigned ncode) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = tkd_cum::default_tree();
    bench.write_tree(0, tree);
    const ClassifySets sets = classify_sets(bench, tree, bursts, false, ncode);
    bool split_ok = true;
    for (int level = 0; level < 3; ++level) {
        char what[64];
        std::snprintf(what, sizeof(what), "bursts and acquisition blocks of %u symbols at %.0f dB", 1024u << ncode,
                      kLevels[level]);
        const bool met = split_margins(tree, sets.seen[level], kSplitRule, what);
        if (kLevels[level] == 15.0) split_ok = met;
    }

    // the rule is not required of the centroid error, its margins are reported against the gaps of its own means
    char what[96];
    std::snprintf(what, sizeof(what), "acquisition blocks with the centroid error at 15 dB, reported only");
    split_margins(tree, sets.centroid[2], kSplitRule, what);
    bench.result().check(split_ok, "a class nearer a threshold of its path than the split rule allows at 15 dB");
    return bench.finish(long(bursts) * 7 * 3 * 3 * 2);
}

// acquisition blocks with the line error whose lane level lies about the edge of the level shift, at the NCODE that
// separates 16QAM from 64QAM. Blocks that take s = 1 sit at the top of the band and blocks that take s = 0 at its
// bottom. The split rule is checked for every class at each edge against the means of that edge, at 15 dB and at
// 30 dB, where clipping in the equalizer rather than noise sets the margin
int test_split_band_edges(const std::string& name, uint64_t seed, int argc, char** argv, int count, unsigned ncode) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = tkd_cum::default_tree();
    bench.write_tree(0, tree);
    const int kEdges = 2;
    const char* edge_names[kEdges] = {"top of the band (s = 1)", "bottom of the band (s = 0)"};
    const double esn0_levels[] = {15.0, 30.0};
    bool met = true;
    unsigned lane = 0;
    uint64_t acq_seed = 701 + 16 * seed;
    for (const double esn0 : esn0_levels) {
        std::vector<std::vector<FeatureSet>> seen(kEdges, std::vector<FeatureSet>(cum_classes().size()));
        for (const auto& cls : cum_classes()) {
            int other = 0;
            for (const CumAcqBlock& block : acq_blocks(cum_class_code(cls), esn0, count, acq_seed++, false, 0.164,
                                                       0.188, ncode, 1e-5)) {
                bench.result().check(!block.tokens.empty(), "acquisition block not closed");
                if (block.tokens.empty()) continue;
                lane = (lane + 1) % kLanes;
                std::array<int, tkd_cum::kFeatures> features{};
                classify_acq(bench, block, lane, cls, features);
                if (block.shift == 1) seen[0][cum_class_code(cls) - 1].push_back(features);
                else if (block.shift == 0) seen[1][cum_class_code(cls) - 1].push_back(features);
                else ++other;
            }
            std::printf("  %.0f dB %-7s %zu blocks at the top, %zu at the bottom, %d at another shift\n", esn0,
                        cls.c_str(), seen[0][cum_class_code(cls) - 1].size(), seen[1][cum_class_code(cls) - 1].size(),
                        other);
            for (int edge = 0; edge < kEdges; ++edge) {
                bench.result().check(seen[edge][cum_class_code(cls) - 1].size() >= std::size_t(count / 8),
                                     "too few blocks at one edge of the band");
            }
        }
        for (int edge = 0; edge < kEdges; ++edge) {
            char what[128];
            std::snprintf(what, sizeof(what), "acquisition blocks of %u symbols at %.0f dB, %s", 1024u << ncode, esn0,
                          edge_names[edge]);
            met = split_margins(tree, seen[edge], kSplitRule, what) && met;
        }
    }
    bench.result().check(met, "a class nearer a threshold of its path than the split rule allows at an edge of the band");
    return bench.finish(long(count) * long(cum_classes().size()) * 2);
}

// offsets that tkd_cyc leaves: the 95th percentile of the line that sets the hint, in cycles per symbol, from the
// Offset accuracy table of the tkd_cyc page at the nearest tabulated level at or below (8PSK and 64QAM take the
// figures of their line), and where a class gives no line at that level the largest centroid error at 15 dB, which
// the page does not give for the lower levels
constexpr double kCentroidResidual = 1.2e-2;

struct CycRow {
    std::string name;
    unsigned cls;
    bool line;
};

const std::vector<CycRow>& cyc_rows() {
    static const std::vector<CycRow> rows = {
        {"BPSK", tkd_cum::kBpsk, true},      {"QPSK", tkd_cum::kQpsk, true},         {"8PSK", tkd_cum::k8psk, true},
        {"16APSK", tkd_cum::k16apsk, false}, {"32APSK", tkd_cum::k32apsk, false},   {"16QAM", tkd_cum::k16qam, true},
        {"64QAM", tkd_cum::k64qam, true},    {"16QAM/c", tkd_cum::k16qam, false},   {"64QAM/c", tkd_cum::k64qam, false},
    };
    return rows;
}

// level index 0 to 2 for 8, 11 and 15 dB. 8PSK gives no x^8 line below 15 dB and takes the centroid there
double cyc_residual(unsigned cls, bool line, int level) {
    static const double psk2[] = {8.1e-6, 3.4e-6, 2.2e-6};
    static const double psk4[] = {1.3e-5, 7.3e-6, 4.4e-6};
    static const double qam4[] = {2.2e-5, 1.5e-5, 1.0e-5};
    if (!line) return kCentroidResidual;
    switch (cls) {
    case tkd_cum::kBpsk: return psk2[level];
    case tkd_cum::kQpsk: return psk4[level];
    case tkd_cum::k8psk: return level == 2 ? 8.0e-6 : kCentroidResidual;
    case tkd_cum::k16qam:
    case tkd_cum::k64qam: return qam4[level];
    default: return kCentroidResidual;
    }
}

std::vector<CumAcqBlock> cyc_blocks(const CycRow& row, int level, int count, uint64_t seed) {
    std::vector<CumAcqBlock> blocks(static_cast<std::size_t>(count));
    const auto tree = tkd_cum::default_tree();
    const double residual = cyc_residual(row.cls, row.line, level);
    const unsigned workers = 3;
    std::vector<std::thread> threads;
    for (unsigned w = 0; w < workers; ++w) {
        threads.emplace_back([&, w]() {
            for (int b = int(w); b < count; b += int(workers)) {
                std::mt19937_64 rng(seed * 1000003u + uint64_t(b));
                blocks[std::size_t(b)] =
                    cum_acq_block(rng, row.cls, kLevels[level], residual, tree, 0.1, 0.35, false, 2, true);
            }
        });
    }
    for (auto& thread : threads) thread.join();
    return blocks;
}

// acquisition blocks with the offset of tkd_cyc, one set per row and level; rows marked /c are QAM carriers whose
// x^4 line stayed below the hint threshold
struct CycSets {
    std::vector<std::vector<FeatureSet>> seen;
    bool ok = true;
};

CycSets cyc_sets(Bench& bench, int count, bool print, int first_level) {
    CycSets sets;
    sets.seen.assign(3, std::vector<FeatureSet>(cyc_rows().size()));
    unsigned lane = 0;
    for (int level = first_level; level < 3; ++level) {
        if (print) print_header("acquisition blocks with the tkd_cyc offset", kLevels[level], count);
        for (std::size_t r = 0; r < cyc_rows().size(); ++r) {
            const CycRow& row = cyc_rows()[r];
            std::array<int, 9> counts{};
            const uint64_t seed = 301 + 16 * uint64_t(level) + r;
            for (const CumAcqBlock& block : cyc_blocks(row, level, count, seed)) {
                lane = (lane + 1) % kLanes;
                std::array<int, tkd_cum::kFeatures> features{};
                ++counts[column(block.tokens.empty() ? 0 : classify_acq(bench, block, lane, row.name, features))];
                if (!block.tokens.empty()) sets.seen[level][r].push_back(features);
                bench.result().check(!block.tokens.empty(), "acquisition block not closed");
            }
            if (print) print_row(row.name, counts);
            const int right = counts[row.cls - 1];
            if (kLevels[level] == 15.0 && right < 0.95 * count) {
                std::printf("  %s: %d of %d acquisition blocks correct at 15 dB, target 95%%\n", row.name.c_str(),
                            right, count);
                sets.ok = false;
            }
        }
    }
    return sets;
}

int test_classify_cyc_offset(const std::string& name, uint64_t seed, int argc, char** argv, int count) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::printf("  95th percentile of the residual offset in units of the rate: line of the hint as on the tkd_cyc "
                "page, centroid %.0e\n", kCentroidResidual);
    const CycSets sets = cyc_sets(bench, count, true, 0);
    bench.result().check(sets.ok, "a carrier below 95% of its acquisition blocks at 15 dB");
    return bench.finish(long(count) * 9 * 3 * 2);
}

// Margin of every carrier at every node of its class path, as a share of the gap of the node. The class means that
// set the gaps come from the populations of the split rule (equalized bursts and acquisition blocks within 1e-5 of
// the rate), and every carrier is measured against them, those with the tkd_cyc offset included.
int test_class_margin(const std::string& name, uint64_t seed, int argc, char** argv, int count) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = tkd_cum::default_tree();
    bench.write_tree(0, tree);
    const ClassifySets rule_sets = classify_sets(bench, tree, count, false);
    const CycSets offset_sets = cyc_sets(bench, count, false, 2);
    const std::vector<FeatureSet>& rule_seen = rule_sets.seen[2];

    std::vector<std::vector<std::pair<unsigned, bool>>> paths(rule_seen.size());
    bool ok = true;
    for (unsigned c = 0; c < rule_seen.size(); ++c) {
        if (class_path(tree, 0, c + 1, paths[c])) continue;
        std::printf("  %-7s no path to its leaf\n", cum_classes()[c].c_str());
        ok = false;
    }

    // the split rule covers the line error, carriers with the centroid error are reported
    struct Population {
        std::string name;
        unsigned cls;
        const FeatureSet* features;
        bool checked;
    };
    std::vector<Population> populations;
    for (unsigned c = 0; c < rule_seen.size(); ++c)
        populations.push_back({cum_classes()[c], c + 1, &rule_seen[c], true});
    for (std::size_t r = 0; r < cyc_rows().size(); ++r) {
        const CycRow& row = cyc_rows()[r];
        const bool marked = row.name.find('/') != std::string::npos;
        populations.push_back(
            {marked ? row.name : row.name + (row.line ? "/l" : "/c"), row.cls, &offset_sets.seen[2][r], row.line});
    }
    for (unsigned c = 0; c < rule_seen.size(); ++c)
        populations.push_back({cum_classes()[c] + "/u", c + 1, &rule_sets.centroid[2][c], false});

    std::printf("  margins at 15 dB as a share of the node gap, rule %.2f; plain names are the bursts and blocks of "
                "the split rule, /l the blocks with the offset of a line hint, /c with the centroid offset and /u "
                "the blocks drawn within 1.2e-2 of the rate, the last two reported only\n",
                kSplitRule);
    for (unsigned node = 0; node < unsigned(tkd_cum::kNodes); ++node) {
        const uint32_t word = tree[node];
        const unsigned feature = (word >> 16) & 0xFu;
        const int threshold = int16_t(word & 0xFFFFu);
        auto value = [feature](const std::array<int, tkd_cum::kFeatures>& f) {
            return feature < unsigned(tkd_cum::kFeatures) ? f[feature] : 0;
        };
        auto side_of = [&](unsigned cls, bool& side) {
            for (const auto& [n, s] : paths[cls - 1]) {
                if (n == node) {
                    side = s;
                    return true;
                }
            }
            return false;
        };

        // gap from the class means of the rule populations
        double below = -1e9, above = 1e9;
        bool used = false;
        for (unsigned c = 0; c < rule_seen.size(); ++c) {
            bool side = false;
            if (!side_of(c + 1, side) || rule_seen[c].empty()) continue;
            double sum = 0.0;
            for (const auto& f : rule_seen[c]) sum += value(f);
            const double mean = sum / double(rule_seen[c].size());
            if (side) above = std::min(above, mean);
            else below = std::max(below, mean);
            used = true;
        }
        if (!used) continue;
        if (below < -1e8) below = 2.0 * threshold - above;
        if (above > 1e8) above = 2.0 * threshold - below;
        const double gap = above - below;

        for (const Population& population : populations) {
            bool side = false;
            if (!side_of(population.cls, side) || population.features->empty()) continue;
            int worst = INT32_MAX, wrong = 0;
            for (const auto& f : *population.features) {
                const int margin = side ? value(f) - threshold : threshold - value(f);
                worst = std::min(worst, margin);
                wrong += margin < 0;
            }
            const double share = gap > 0.0 ? worst / gap : -1.0;
            const bool met = share >= kSplitRule;
            if (population.checked) ok = ok && met;
            std::printf("  node %2u %-5s %s %7.4f  %-8s smallest %+7.4f  gap %7.4f  share %+6.3f  wrong side %3d%s\n",
                        node, feature < unsigned(tkd_cum::kFeatures) ? kFeatureNames[feature] : "zero",
                        side ? ">=" : "< ", threshold / 4096.0, population.name.c_str(), worst / 4096.0, gap / 4096.0,
                        share, wrong, met ? "" : population.checked ? "  below the rule" : "  below the rule, reported");
        }
    }
    bench.result().check(ok, "a carrier nearer a threshold of its class path than the split rule allows at 15 dB");
    return bench.finish(long(count) * 7 * 3 * 3 * 2);
}

// acquisition blocks at lane levels of 0.05 to 0.1 rms, where the blind equalizer leaves interference of
// about -12 dB that the floor does not hold. The PSK and APSK classes must keep 95%. 16QAM and 64QAM need the
// absolute scale, which that interference takes away, so their rows are printed and not checked.
int test_classify_low_level(const std::string& name, uint64_t seed, int argc, char** argv, int bursts) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = tkd_cum::default_tree();
    bench.write_tree(0, tree);
    bool ok = true;
    unsigned lane = 0;
    uint64_t acq_seed = 101;
    print_header("acquisition blocks at lane levels 0.05 to 0.1", 15.0, bursts);
    std::vector<std::vector<std::array<int, tkd_cum::kFeatures>>> seen(cum_classes().size());
    for (const auto& cls : cum_classes()) {
        std::array<int, 9> row{};
        for (const CumAcqBlock& block : acq_blocks(cum_class_code(cls), 15.0, bursts, acq_seed++, false, 0.05, 0.1)) {
            lane = (lane + 1) % kLanes;
            std::array<int, tkd_cum::kFeatures> features{};
            ++row[column(block.tokens.empty() ? 0 : classify_acq(bench, block, lane, cls, features))];
            seen[cum_class_code(cls) - 1].push_back(features);
            bench.result().check(!block.tokens.empty(), "acquisition block not closed");
        }
        print_row(cls, row);
        const int right = row[cum_class_code(cls) - 1];
        if (cls.find("QAM") == std::string::npos && right < 0.95 * bursts) {
            std::printf("  %s: %d of %d acquisition blocks correct at 15 dB, target 95%%\n", cls.c_str(), right, bursts);
            ok = false;
        }
    }
    std::printf("  margins at 15 dB, feature units, positive on the side of the class\n");
    for (const auto& cls : cum_classes()) print_margins(tree, cls, seen[cum_class_code(cls) - 1]);
    bench.result().check(ok, "a PSK or APSK class below 95% of its acquisition blocks at low level");
    return bench.finish(long(bursts) * 7 * 3);
}

// one burst at levels 2^-k below the equalizer scale, each after 600 symbols of the same level, which set the
// block shift. The features must not depend on the level while the shift covers it.
int test_block_shift(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(seed * 29 + 3);
    const unsigned watched[] = {tkd_cum::kC42, tkd_cum::kC63, tkd_cum::kC40};
    const double tolerance[] = {0.01, 0.05, 0.01};
    unsigned epoch = 0;
    int blocks = 0;
    for (const std::string cls : {"16APSK", "32APSK", "64QAM", "8PSK"}) {
        const CumBurst burst = cum_burst(rng, cls, 25.0, 1624);
        std::array<int, tkd_cum::kFeatures> reference{};
        for (int k = 0; k <= 8; ++k) {
            const double scale = std::ldexp(k == 8 ? 0.7 : 1.0, -std::min(k, 7));
            CumBurst scaled = burst;
            for (std::size_t n = 0; n < burst.re.size(); ++n) {
                scaled.re[n] = int16_t(std::lround(burst.re[n] * scale));
                scaled.im[n] = int16_t(std::lround(burst.im[n] * scale));
            }
            scaled.noise = burst.noise * scale * scale;
            const unsigned lane = unsigned(rng() % kLanes);
            epoch = (epoch + 1) & 15;
            bench.set_epoch(lane, epoch);

            // the equalizer gain follows the level, so the floor word stays inside its range
            bench.lane(lane) = cum_settings(rng, scaled.noise, 2.0 * scale * scale);
            bench.lane(lane).ncode = 0;
            bench.lane(lane).epoch = epoch;
            bench.send_eqg(lane, epoch);
            std::vector<Symbol> tokens;
            for (std::size_t n = 0; n < 600; ++n) tokens.push_back({scaled.re[n], scaled.im[n], epoch, lane, tkd_cum::kFlagAcq});
            CumBurst block = scaled;
            block.re.erase(block.re.begin(), block.re.begin() + 600);
            block.im.erase(block.im.begin(), block.im.begin() + 600);
            for (const Symbol& token : block_tokens(block, lane, epoch, 1024, false, false)) tokens.push_back(token);
            send_all(bench, tokens, 0.1);
            const std::string what = cls + " at 2^-" + std::to_string(k);
            bench.check_done(what.c_str());
            bench.compare(bench.run_job(lane, epoch, 0), lane, epoch, 0, what);
            const Result want = bench.expected(lane, epoch, 0);
            ++blocks;
            if (k == 0) reference = want.features;
            std::printf("  %-6s scale %.5f:", cls.c_str(), scale);
            for (int f = 0; f < 3; ++f) {
                const double seen = want.features[watched[f]] / 4096.0;
                const double error = seen - reference[watched[f]] / 4096.0;
                std::printf("  %s %+.4f (%+.4f)", kFeatureNames[watched[f]], seen, error);
                char message[96];
                std::snprintf(message, sizeof(message), "%s: %s moved by %.4f at scale %.5f", cls.c_str(),
                              kFeatureNames[watched[f]], error, scale);
                bench.result().check(std::fabs(error) <= tolerance[f], message);
            }
            std::printf("\n");
        }
    }
    return bench.finish(long(blocks) * 6);
}

// the floor stays latched from the 6 dB state, tkd_car reports the noise gain of its new taps
int test_noise_step(const std::string& name, uint64_t seed, int argc, char** argv, int trials) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    bench.write_tree(0, tkd_cum::default_tree());
    std::mt19937_64 rng(8);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    const auto tree = tkd_cum::default_tree();
    int right_before = 0, right_after = 0, right_stale = 0;
    for (int t = 0; t < trials; ++t) {
        const unsigned lane = unsigned(t % kLanes);
        const CumBurst before = cum_burst(rng, "QPSK", 6.0, 4096);
        const CumBurst after = cum_burst(rng, "32APSK", 16.0, 4096);
        const double eq_before = before.gain / std::sqrt(std::pow(10.0, 0.6));
        const double eq_after = after.gain / std::sqrt(std::pow(10.0, 1.6));
        const double filter_gain = 0.25 + 0.5 * unit(rng);

        bench.set_epoch(lane, unsigned(t + 1) & 15);
        const unsigned epoch = bench.lane(lane).epoch;
        bench.lane(lane) = cum_settings(rng, before.noise, filter_gain);
        bench.lane(lane).epoch = epoch;
        right_before += classify_block(bench, before, lane, "QPSK at 6 dB") == tkd_cum::kQpsk;

        LaneSettings stale = bench.lane(lane);
        cum_eqg(filter_gain * (eq_after * eq_after) / (eq_before * eq_before), bench.lane(lane).eqg_mant,
                bench.lane(lane).eqg_exp);
        right_after += classify_block(bench, after, lane, "32APSK at 16 dB") == tkd_cum::k32apsk;

        // what the old noise gain would give, from the model only
        tkd_cum::Sums sums;
        for (size_t k = 0; k < after.re.size(); ++k) tkd_cum::accumulate(sums, after.re[k], after.im[k]);
        right_stale += tkd_cum::evaluate(sums, stale.ncode, false, stale, tree, lane, epoch).cls == tkd_cum::k32apsk;
    }
    std::printf("  QPSK at 6 dB right %d of %d, 32APSK at 16 dB after the step right %d of %d; with the noise gain "
                "of the 6 dB state the model gets %d of %d right\n",
                right_before, trials, right_after, trials, right_stale, trials);
    bench.result().check(right_before == trials, "QPSK at 6 dB misclassified");
    bench.result().check(right_after == trials, "32APSK after the step misclassified");
    return bench.finish(long(trials) * 6);
}

// the default tree of the tkd_cum page, written here from its table
Tree page_tree() {
    auto q = [](double value) { return int(std::lround(value * 4096.0)); };
    constexpr unsigned kL20 = 9;
    constexpr unsigned kL40 = 10;
    Tree tree;
    tree.fill(0xBEF00000u);
    tree[0] = tkd_cum::node_word(tkd_cum::kNsr, q(4.0), 1, tkd_cum::leaf_target(tkd_cum::kReject));
    tree[1] = tkd_cum::node_word(kL20, q(0.5), 2, tkd_cum::leaf_target(tkd_cum::kBpsk));
    tree[2] = tkd_cum::node_word(tkd_cum::kRatio, q(0.81), 3, 4);
    tree[3] = tkd_cum::node_word(kL40, q(0.30), tkd_cum::leaf_target(tkd_cum::k8psk), tkd_cum::leaf_target(tkd_cum::kQpsk));
    tree[4] = tkd_cum::node_word(kL40, q(0.15), 5, 6);
    tree[5] = tkd_cum::node_word(tkd_cum::kRatio, q(0.98), tkd_cum::leaf_target(tkd_cum::k16apsk), 7);
    tree[6] = tkd_cum::node_word(tkd_cum::kC42, q(-0.6512), tkd_cum::leaf_target(tkd_cum::k16qam), 8);
    tree[7] = tkd_cum::node_word(tkd_cum::kRatio, q(1.6), tkd_cum::leaf_target(tkd_cum::k32apsk),
                                 tkd_cum::leaf_target(tkd_cum::kReject));
    tree[8] = tkd_cum::node_word(tkd_cum::kC42, q(-0.40), tkd_cum::leaf_target(tkd_cum::k64qam),
                                 tkd_cum::leaf_target(tkd_cum::kReject));
    return tree;
}

// acquisition blocks of carriers without a line hint: the front rotator leaves the centroid error of tkd_cyc,
// drawn within 1.2e-2 of the rate, and every class must still be decided right
int test_acq_no_hint(const std::string& name, uint64_t seed, int argc, char** argv, int count) {
    Bench bench(name, seed, argc, argv);
    bench.reset(8);
    const Tree tree = page_tree();
    bench.write_tree(0, tree);
    print_header("acquisition blocks with a residual offset within 1.2e-2 of the rate", 15.0, count);
    unsigned lane = 0;
    uint64_t block_seed = 7100;
    bool ok = true;
    for (const auto& cls : cum_classes()) {
        std::vector<CumAcqBlock> blocks(static_cast<std::size_t>(count));
        std::vector<std::thread> threads;
        for (unsigned w = 0; w < 3; ++w) {
            threads.emplace_back([&, w]() {
                for (int b = int(w); b < count; b += 3) {
                    std::mt19937_64 rng(block_seed * 1000003u + uint64_t(b));
                    blocks[std::size_t(b)] = cum_acq_block(rng, cum_class_code(cls), 15.0, 1.2e-2, tree, 0.1, 0.35);
                }
            });
        }
        for (auto& thread : threads) thread.join();
        ++block_seed;
        std::array<int, 9> row{};
        for (const CumAcqBlock& block : blocks) {
            lane = (lane + 1) % kLanes;
            bench.result().check(!block.tokens.empty(), "acquisition block not closed");
            std::array<int, tkd_cum::kFeatures> features{};
            ++row[column(block.tokens.empty() ? 0 : classify_acq(bench, block, lane, cls, features))];
        }
        print_row(cls, row);
        const int right = row[cum_class_code(cls) - 1];
        if (right < 0.95 * count) {
            std::printf("  %s: %d of %d acquisition blocks correct, target 95%%\n", cls.c_str(), right, count);
            ok = false;
        }
    }
    bench.result().check(ok, "a class below 95% of its acquisition blocks with the centroid offset");
    return bench.finish(long(count) * 7 * 2);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string test;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;

    std::map<std::string, std::function<int()>> tests;
    tests["cum_bitexact"] = [&]() { return test_bitexact("cum_bitexact", seed, argc, argv); };
    tests["cum_features_exact"] = [&]() { return test_features_exact("cum_features_exact", seed, argc, argv); };
    tests["cum_moments_exact"] = [&]() { return test_moments_exact("cum_moments_exact", seed, argc, argv); };
    tests["cum_noise_path"] = [&]() { return test_noise_path("cum_noise_path", seed, argc, argv); };
    tests["cum_classify"] = [&]() { return test_classify("cum_classify", seed, argc, argv, 100); };
    tests["cum_split_margin"] = [&]() { return test_split_margin("cum_split_margin", seed, argc, argv, 100, 2); };
    tests["cum_split_margin_ncode3"] = [&]() {
        return test_split_margin("cum_split_margin_ncode3", seed, argc, argv, 100, 3);
    };
    tests["cum_split_band_edges"] = [&]() {
        return test_split_band_edges("cum_split_band_edges", seed, argc, argv, 120, 3);
    };
    tests["cum_classify_cyc_offset"] = [&]() {
        return test_classify_cyc_offset("cum_classify_cyc_offset", seed, argc, argv, 100);
    };
    tests["cum_class_margin"] = [&]() { return test_class_margin("cum_class_margin", seed, argc, argv, 100); };
    tests["cum_classify_low_level"] = [&]() {
        return test_classify_low_level("cum_classify_low_level", seed, argc, argv, 100);
    };
    tests["cum_block_shift"] = [&]() { return test_block_shift("cum_block_shift", seed, argc, argv); };
    tests["cum_noise_step_reclass"] = [&]() { return test_noise_step("cum_noise_step_reclass", seed, argc, argv, 20); };
    tests["cum_tree_banks"] = [&]() { return test_tree_banks("cum_tree_banks", seed, argc, argv); };
    tests["cum_short_block"] = [&]() { return test_short_block("cum_short_block", seed, argc, argv); };
    tests["cum_abort"] = [&]() { return test_abort("cum_abort", seed, argc, argv); };
    tests["cum_stale_epoch"] = [&]() { return test_stale_epoch("cum_stale_epoch", seed, argc, argv); };
    tests["cum_stale_block_token"] = [&]() { return test_stale_block_token("cum_stale_block_token", seed, argc, argv); };
    tests["cum_lane_isolation"] = [&]() { return test_lane_isolation("cum_lane_isolation", seed, argc, argv); };
    tests["cum_acq_no_hint"] = [&]() { return test_acq_no_hint("cum_acq_no_hint", seed, argc, argv, 50); };

    auto found = tests.find(test);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", test.empty() ? "cum_unknown_test" : test.c_str());
        return 1;
    }
    return found->second();
}
