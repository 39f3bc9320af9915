#include "tb_car_bench.h"

#include <algorithm>

namespace {

constexpr int kHsSeq = 32;
constexpr int kHsEpoch = 64;
constexpr int kHsLane = 68;
constexpr int kHsFlag = 71;
constexpr int kHsShift = 75;
constexpr int kSyDec = 32;
constexpr int kSyCls = 38;
constexpr int kSySeq = 42;
constexpr int kSyEpoch = 74;
constexpr int kSyLane = 78;
constexpr int kSyFlag = 81;

}  // namespace

std::vector<std::complex<double>> run_symbols(const std::vector<TimedSymbol>& list, long* first_run) {
    std::vector<std::complex<double>> values;
    if (first_run) *first_run = -1;
    for (const auto& timed : list) {
        if (timed.symbol.flags & tkd_car::kFlagMark) continue;
        if (first_run && *first_run < 0 && !(timed.symbol.flags & tkd_car::kFlagAcq)) *first_run = long(values.size());
        values.emplace_back(timed.symbol.re / 16384.0, timed.symbol.im / 16384.0);
    }
    return values;
}

Bench::Bench(const std::string& name, uint64_t seed, int argc, char** argv) : rng(seed * 104729 + 3) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtkd_car>(context_.get(), "tkd_car");
    result_ = std::make_unique<TbResult>(context_.get(), name);
    lane_weight.fill(1);
    for (auto& lane : settings) {
        lane.r16 = radii16();
        lane.r32 = radii32();
    }

    top_->clk = 0;
    top_->rst_n = 0;
    top_->tim_car_valid = 0;
    top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::add(unsigned lane, const LaneStream& stream, unsigned cls) {
    LaneFeed& feed = feeds[lane];
    const std::size_t base = feed.sent + feed.tokens.size();
    for (const auto& token : stream.tokens) feed.tokens.push_back(token);
    for (std::size_t index : stream.decisions) feed.decisions.push_back(base + index);
    feed.cls = cls;
}

// with scrambling, settings and registers carry noise except in the cycle in which a token latches them
void Bench::drive(int latching_lane, int radii_lane) {
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSettings lane_set = settings[lane];
        if (scramble_settings && lane != latching_lane) {
            lane_set.cls = unsigned(rng() % 16);
            lane_set.gain = unsigned(rng() & 0xFFFF);
            lane_set.bank = unsigned(rng() % 8);
        }
        if (scramble_settings && lane != radii_lane) {
            for (auto& radius : lane_set.r16) radius = int32_t(rng() & 0xFFFF);
            for (auto& radius : lane_set.r32) radius = int32_t(rng() & 0xFFFF);
        }
        port_set_field(top_->sch_car_epoch, 4 * lane, 4, lane_set.epoch);
        port_set_field(top_->sch_car_cls, 4 * lane, 4, lane_set.cls);
        port_set_field(top_->sch_car_gain, 16 * lane, 16, lane_set.gain);
        port_set_field(top_->sch_car_bank, 3 * lane, 3, lane_set.bank);
        for (int ring = 0; ring < 2; ++ring)
            port_set_field(top_->reg_car_r16, 16 * (2 * lane + ring), 16, uint32_t(lane_set.r16[ring]));
        for (int ring = 0; ring < 3; ++ring)
            port_set_field(top_->reg_car_r32, 16 * (3 * lane + ring), 16, uint32_t(lane_set.r32[ring]));
    }
    Globals registers = globals;
    if (scramble_settings && latching_lane < 0) {
        registers.cma_shift = unsigned(rng() % 32);
        registers.lms_shift = unsigned(rng() % 32);
        registers.kpc = unsigned(rng() & 0xFFFF);
        registers.kic = unsigned(rng() & 0xFFFF);
    }
    top_->reg_car_cma_shift = registers.cma_shift;
    top_->reg_car_lms_shift = registers.lms_shift;
    top_->reg_car_kpc = registers.kpc;
    top_->reg_car_kic = registers.kic;
}

// a weighted random lane with tokens, or the same lane again in a burst
int Bench::pick_lane() {
    auto ready = [this](int lane) { return !feeds[lane].tokens.empty() && cycle_ >= feeds[lane].hold_until; };
    if (ready(last_lane_) && int(rng() % 100) < burst_percent) return last_lane_;
    int total = 0;
    for (int lane = 0; lane < kLanes; ++lane)
        if (ready(lane)) total += lane_weight[lane];
    if (total == 0) return -1;
    int pick = int(rng() % unsigned(total));
    for (int lane = 0; lane < kLanes; ++lane) {
        if (!ready(lane)) continue;
        if (pick < lane_weight[lane]) return lane;
        pick -= lane_weight[lane];
    }
    return -1;
}

void Bench::step() {
    // after the boundary token that ends a block the lane waits for the decision, which is driven before the
    // next token of the lane, the one that takes it
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneFeed& feed = feeds[lane];
        if (feed.decisions.empty() || feed.sent != feed.decisions.front() + 1) continue;
        const unsigned cls = feed.decisions_made < feed.decision_classes.size()
                                 ? feed.decision_classes[feed.decisions_made]
                                 : feed.cls;
        settings[lane].cls = cls;
        settings[lane].gain = decision_gain(model_symbols[lane]);
        if (feed.decisions_made < feed.decision_banks.size()) settings[lane].bank = feed.decision_banks[feed.decisions_made];
        feed.decisions.pop_front();
        ++feed.decisions_made;
        feed.hold_until = cycle_ + kDecisionWait + long(rng() % 64);
    }
    top_->tim_car_valid = 0;
    for (int word = 0; word < 3; ++word) top_->tim_car_token[word] = uint32_t(rng());
    const int lane = (!in_reset_ && int(rng() % 100) < valid_percent) ? pick_lane() : -1;
    int latching_lane = -1;
    int radii_lane = -1;
    if (lane >= 0) {
        const HalfToken& next = feeds[lane].tokens.front();
        const unsigned port_epoch = settings[next.lane % kLanes].epoch;
        if (model_.latches(next, port_epoch)) latching_lane = int(next.lane);
        if (model_.takes_radii(next, port_epoch)) radii_lane = int(next.lane);
    }
    drive(latching_lane, radii_lane);

    if (lane >= 0) {
        LaneFeed& feed = feeds[lane];
        const HalfToken token = feed.tokens.front();
        feed.tokens.pop_front();
        ++feed.sent;
        last_lane_ = lane;
        last_flags = token.flags;
        last_sent_cycle = cycle_;
        top_->tim_car_valid = 1;
        port_set_field(top_->tim_car_token, 0, 16, uint16_t(token.re));
        port_set_field(top_->tim_car_token, 16, 16, uint16_t(token.im));
        port_set_field(top_->tim_car_token, kHsSeq, 32, token.seq);
        port_set_field(top_->tim_car_token, kHsEpoch, 4, token.epoch);
        port_set_field(top_->tim_car_token, kHsLane, 3, token.lane);
        port_set_field(top_->tim_car_token, kHsFlag, 4, token.flags);
        // the stimulus is at the design level, where tkd_tim shifts by zero
        port_set_field(top_->tim_car_token, kHsShift, 4, 0);
        Symbol symbol;
        const std::size_t gains_before = model_.gains.size();
        if (model_.token(token, settings[token.lane], globals, symbol)) {
            expected[token.lane].push_back({symbol, cycle_});
            if (!(symbol.flags & tkd_car::kFlagMark)) model_symbols[token.lane].push_back(symbol);
        }
        while (model_.gains.size() > gains_before) {
            expected_gains.push_back({model_.gains.front(), cycle_});
            model_.gains.pop_front();
        }
        last_activity_ = cycle_;
    }

    top_->eval();

    // the state before the first clock edge is random, so the reset check starts after it
    if (in_reset_) {
        if (cycle_ > 0) result_->check(!top_->car_sym_valid && !top_->car_cum_eqg_valid, "output valid in reset");
    } else {
        if (top_->car_sym_valid) {
            TimedSymbol seen;
            seen.cycle = cycle_;
            seen.symbol.re = int16_t(port_get_field(top_->car_sym_token, 0, 16));
            seen.symbol.im = int16_t(port_get_field(top_->car_sym_token, 16, 16));
            seen.symbol.dec = unsigned(port_get_field(top_->car_sym_token, kSyDec, 6));
            seen.symbol.cls = unsigned(port_get_field(top_->car_sym_token, kSyCls, 4));
            seen.symbol.seq = uint32_t(port_get_field(top_->car_sym_token, kSySeq, 32));
            seen.symbol.epoch = unsigned(port_get_field(top_->car_sym_token, kSyEpoch, 4));
            seen.symbol.lane = unsigned(port_get_field(top_->car_sym_token, kSyLane, 3));
            seen.symbol.flags = unsigned(port_get_field(top_->car_sym_token, kSyFlag, 4));
            rtl[seen.symbol.lane].push_back(seen);
            last_activity_ = cycle_;
        }
        if (top_->car_cum_eqg_valid) {
            TimedGain seen;
            seen.cycle = cycle_;
            seen.gain.lane = top_->car_cum_eqg_lane;
            seen.gain.epoch = top_->car_cum_eqg_epoch;
            seen.gain.mant = top_->car_cum_eqg_mant;
            seen.gain.exp = top_->car_cum_eqg_exp;
            rtl_gains.push_back(seen);
            last_activity_ = cycle_;
        }
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
}

void Bench::reset(int cycles) {
    in_reset_ = true;
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) step();
    model_.reset();
    top_->rst_n = 1;
    in_reset_ = false;
}

void Bench::reset_mid_traffic(int cycles) {
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = rtl[lane];
        const auto& want = expected[lane];
        result_->check(got.size() <= want.size(), "no more symbols before the reset than the model gives");
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i)
            result_->check(got[i].symbol == want[i].symbol, "symbol before the reset");
    }
    reset(cycles);
    for (int lane = 0; lane < kLanes; ++lane) {
        rtl[lane].clear();
        expected[lane].clear();
    }
    rtl_gains.clear();
    expected_gains.clear();
}

bool Bench::run(long max_cycles, const std::function<void(Bench&, long)>& hook) {
    const long start = cycle_;
    while (true) {
        if (hook) hook(*this, cycle_ - start);
        bool empty = true;
        for (const auto& feed : feeds) empty = empty && feed.tokens.empty();
        if (empty && cycle_ - last_activity_ > kNoiseGainLimit + 8) return true;
        if (cycle_ - start >= max_cycles) {
            result_->fail("watchdog: %ld cycles without draining", max_cycles);
            return false;
        }
        step();
    }
}

void Bench::compare(const char* label) {
    long symbols = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = rtl[lane];
        const auto& want = expected[lane];
        result_->count_check();
        if (got.size() != want.size())
            result_->fail("%s lane %d: %zu symbol tokens seen, %zu expected", label, lane, got.size(), want.size());
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i) {
            const Symbol& a = got[i].symbol;
            const Symbol& b = want[i].symbol;
            result_->count_check();
            if (a != b) {
                result_->fail("%s lane %d token %zu (in at cycle %ld): seen %d %d dec %u cls %u seq %u ep %u fl %x, "
                              "expected %d %d dec %u cls %u seq %u ep %u fl %x",
                              label, lane, i, want[i].cycle, a.re, a.im, a.dec, a.cls, a.seq, a.epoch, a.flags, b.re,
                              b.im, b.dec, b.cls, b.seq, b.epoch, b.flags);
            }
            result_->count_check();
            const long latency = got[i].cycle - want[i].cycle;
            if (latency != kSymbolLatency)
                result_->fail("%s lane %d token %zu: latency %ld cycles, %d expected", label, lane, i, latency,
                              kSymbolLatency);
        }
        symbols += long(want.size());
    }

    // noise gains per lane in order, each within the time of eight jobs of the sequential engine
    std::array<std::vector<TimedGain>, kLanes> got_gains;
    std::array<std::vector<TimedGain>, kLanes> want_gains;
    for (const auto& timed : rtl_gains) got_gains[timed.gain.lane % kLanes].push_back(timed);
    for (const auto& timed : expected_gains) want_gains[timed.gain.lane % kLanes].push_back(timed);
    long longest = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = got_gains[lane];
        const auto& want = want_gains[lane];
        result_->count_check();
        if (got.size() != want.size())
            result_->fail("%s lane %d: %zu noise gains seen, %zu expected", label, lane, got.size(), want.size());
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i) {
            const NoiseGain& a = got[i].gain;
            const NoiseGain& b = want[i].gain;
            result_->count_check();
            if (!(a == b))
                result_->fail("%s lane %d noise gain %zu: seen ep %u %u x 2^%u, expected ep %u %u x 2^%u", label, lane,
                              i, a.epoch, a.mant, a.exp, b.epoch, b.mant, b.exp);
            const long latency = got[i].cycle - want[i].cycle;
            longest = std::max(longest, latency);
            result_->count_check();
            if (latency < 0 || latency > kNoiseGainLimit)
                result_->fail("%s lane %d noise gain %zu: %ld cycles after its block token, at most %d expected", label,
                              lane, i, latency, kNoiseGainLimit);
        }
    }
    if (!expected_gains.empty()) std::printf("  %s: noise gains up to %ld cycles after their block token\n", label, longest);
    std::printf("  %s: %ld symbol tokens and %zu noise gains expected\n", label, symbols, expected_gains.size());
}
