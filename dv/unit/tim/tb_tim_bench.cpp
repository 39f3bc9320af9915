#include "tb_tim_bench.h"

#include <algorithm>

#include "tb_channel.h"

namespace {

constexpr int kHsI = 0;
constexpr int kHsQ = 16;
constexpr int kHsSeq = 32;
constexpr int kHsEpoch = 64;
constexpr int kHsLane = 68;
constexpr int kHsFlag = 71;
constexpr int kHsShift = 75;
constexpr int kDsSeq = 32;
constexpr int kDsEpoch = 64;
constexpr int kDsFlag = 68;

}  // namespace

std::vector<Sample> lane_samples(const std::vector<int16_t>& re, const std::vector<int16_t>& im, unsigned epoch,
                                 uint32_t first_seq) {
    std::vector<Sample> samples(re.size());
    for (std::size_t n = 0; n < re.size(); ++n) {
        samples[n].re = re[n];
        samples[n].im = im[n];
        samples[n].seq = first_seq + uint32_t(n);
        samples[n].epoch = epoch;
    }
    return samples;
}

LaneSettings lane_settings(uint32_t rate, uint32_t rot, unsigned bank) {
    LaneSettings settings;
    settings.rate = rate;
    settings.rot = rot;
    settings.recip = sch_recip(rate);
    settings.bank = bank;
    return settings;
}

std::array<CalendarEntry, kSlots> spread_calendar() {
    std::array<CalendarEntry, kSlots> table{};
    for (int slot = 0; slot < kSlots; ++slot) table[slot] = {true, unsigned(slot % kLanes)};
    return table;
}

Bench::Bench(const std::string& name, uint64_t seed, int argc, char** argv) : rng(seed * 7919 + 17) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtkd_tim>(context_.get(), "tkd_tim");
    result_ = std::make_unique<TbResult>(context_.get(), name);
    ready_percent.fill(100);
    for (auto& lane : settings) lane = lane_settings(1u << 30, 0, 6);

    top_->clk = 0;
    top_->rst_n = 0;
    top_->sch_tim_cal_we = 0;
    top_->cap_tim_valid = 0;
    top_->cap_tim_ready = 0;
    top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::set_calendar(const std::array<CalendarEntry, kSlots>& table) {
    for (int slot = 0; slot < kSlots; ++slot) write_calendar(unsigned(slot), table[slot].valid, table[slot].lane);
}

// with scrambling, the settings inputs carry noise except in the cycle in which a sample loads them
void Bench::drive(int loading_lane) {
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSettings lane_set = settings[lane];
        if (scramble_settings && lane != loading_lane) {
            lane_set.rot = uint32_t(rng());
            lane_set.rate = uint32_t(rng());
            lane_set.recip = uint32_t(rng() & 0xFFFF);
            lane_set.bank = unsigned(rng() % 8);
        }
        port_set_field(top_->sch_tim_epoch, 4 * lane, 4, epochs[lane]);
        port_set_field(top_->sch_tim_rot, 32 * lane, 32, lane_set.rot);
        port_set_field(top_->sch_tim_rate, 32 * lane, 32, lane_set.rate);
        port_set_field(top_->sch_tim_recip, 16 * lane, 16, lane_set.recip);
        port_set_field(top_->sch_tim_bank, 3 * lane, 3, lane_set.bank);
    }
    top_->sch_tim_replay = replay & 0xff;
}

// the calendar rules of the unit page, evaluated on this cycle's inputs
unsigned Bench::reference_pop(unsigned ready, bool& pop) {
    const CalendarEntry& entry = calendar_[slot_counter_ % kSlots];
    pop = false;
    if (entry.valid && ((ready >> entry.lane) & 1u)) {
        pop = true;
        return entry.lane;
    }
    const unsigned candidates = ready & replay;
    for (unsigned i = 1; i <= kLanes; ++i) {
        const unsigned lane = (spare_pointer_ + i) % kLanes;
        if ((candidates >> lane) & 1u) {
            pop = true;
            spare_pointer_ = lane;
            ++spare_pops;
            return lane;
        }
    }
    return 0;
}

void Bench::step() {
    for (int lane = 0; lane < kLanes; ++lane) {
        if (epochs[lane] != driven_epochs_[lane]) model_.epoch_changed(unsigned(lane));
        driven_epochs_[lane] = epochs[lane];
    }
    const bool arriving = delivery_ && !in_reset_;
    drive(arriving && model_.loads(delivery_lane_, delivery_sample_, epochs[delivery_lane_]) ? int(delivery_lane_) : -1);

    // calendar write, at most one per cycle
    CalendarWrite write;
    const bool writing = !in_reset_ && !writes_.empty();
    if (writing) {
        write = writes_.front();
        writes_.pop_front();
    }
    top_->sch_tim_cal_we = writing;
    top_->sch_tim_cal_slot = write.slot;
    top_->sch_tim_cal_valid = write.valid;
    top_->sch_tim_cal_lane = write.lane;

    // readiness, randomly withheld
    unsigned ready = 0;
    if (!in_reset_) {
        for (int lane = 0; lane < kLanes; ++lane) {
            if (!queues_[lane].empty() && int(rng() % 100) < ready_percent[lane]) ready |= 1u << lane;
        }
    }
    top_->cap_tim_ready = ready;

    // the sample popped in the previous cycle
    top_->cap_tim_valid = delivery_ && !in_reset_;
    top_->cap_tim_lane = delivery_lane_;
    for (int word = 0; word < 3; ++word) top_->cap_tim_sample[word] = uint32_t(rng());
    if (delivery_ && !in_reset_) {
        port_set_field(top_->cap_tim_sample, 0, 16, uint16_t(delivery_sample_.re));
        port_set_field(top_->cap_tim_sample, 16, 16, uint16_t(delivery_sample_.im));
        port_set_field(top_->cap_tim_sample, kDsSeq, 32, delivery_sample_.seq);
        port_set_field(top_->cap_tim_sample, kDsEpoch, 4, delivery_sample_.epoch);
        port_set_field(top_->cap_tim_sample, kDsFlag, 2, delivery_sample_.flags);
        Token token;
        if (model_.sample(delivery_lane_, delivery_sample_, epochs[delivery_lane_], settings[delivery_lane_], token))
            expected[delivery_lane_].push_back({token, cycle_});
        last_activity_ = cycle_;
    }
    delivery_ = false;

    top_->eval();

    // the state before the first clock edge is random, so the reset check starts after it
    if (in_reset_) {
        if (cycle_ > 0) result_->check(!top_->tim_car_valid && !top_->tim_cap_pop, "token or pop in reset");
    } else {
        // pop against the calendar rules
        bool want_pop = false;
        const unsigned want_lane = reference_pop(ready, want_pop);
        result_->count_check();
        if (bool(top_->tim_cap_pop) != want_pop || (want_pop && top_->tim_cap_lane != want_lane)) {
            result_->fail("cycle %ld slot %ld ready %02x replay %02x: pop %d lane %d seen, pop %d lane %u expected",
                          cycle_, slot_counter_ % kSlots, ready, replay, int(top_->tim_cap_pop),
                          int(top_->tim_cap_lane), int(want_pop), want_lane);
        }
        if (top_->tim_cap_pop) {
            const unsigned lane = top_->tim_cap_lane;
            if (!((ready >> lane) & 1u)) {
                result_->fail("cycle %ld: pop of lane %u without ready", cycle_, lane);
            } else {
                delivery_ = true;
                delivery_lane_ = lane;
                delivery_sample_ = queues_[lane].front();
                queues_[lane].pop_front();
                ++pops[lane];
            }
            last_activity_ = cycle_;
        }

        if (top_->tim_car_valid) {
            Timed seen;
            seen.cycle = cycle_;
            seen.token.re = int16_t(port_get_field(top_->tim_car_token, kHsI, 16));
            seen.token.im = int16_t(port_get_field(top_->tim_car_token, kHsQ, 16));
            seen.token.seq = uint32_t(port_get_field(top_->tim_car_token, kHsSeq, 32));
            seen.token.epoch = unsigned(port_get_field(top_->tim_car_token, kHsEpoch, 4));
            seen.token.lane = unsigned(port_get_field(top_->tim_car_token, kHsLane, 3));
            seen.token.flags = unsigned(port_get_field(top_->tim_car_token, kHsFlag, 4));
            seen.token.shift = int(port_get_field(top_->tim_car_token, kHsShift, 4) ^ 8) - 8;
            rtl[seen.token.lane].push_back(seen);
            last_activity_ = cycle_;
        }
        if (writing) calendar_[write.slot] = {write.valid, write.lane};
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    slot_counter_ = in_reset_ ? 0 : slot_counter_ + 1;
}

void Bench::reset(int cycles) {
    in_reset_ = true;
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) step();
    model_.reset();
    for (auto& entry : calendar_) entry.valid = false;
    spare_pointer_ = 7;
    slot_counter_ = 0;
    delivery_ = false;
    writes_.clear();
    top_->rst_n = 1;
    in_reset_ = false;
}

void Bench::reset_mid_traffic(int cycles) {
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = rtl[lane];
        const auto& want = expected[lane];
        result_->check(got.size() <= want.size(), "no more tokens before the reset than the model gives");
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i)
            result_->check(got[i].token == want[i].token, "token before the reset");
    }
    reset(cycles);
    for (int lane = 0; lane < kLanes; ++lane) {
        rtl[lane].clear();
        expected[lane].clear();
    }
}

bool Bench::run(long max_cycles, const std::function<void(Bench&, long)>& hook) {
    const long start = cycle_;
    while (true) {
        if (hook) hook(*this, cycle_ - start);
        bool empty = writes_.empty() && !delivery_;
        for (const auto& queue : queues_) empty = empty && queue.empty();
        if (empty && cycle_ - last_activity_ > kTokenLatency + 8) return true;
        if (cycle_ - start >= max_cycles) {
            result_->fail("watchdog: %ld cycles without draining", max_cycles);
            return false;
        }
        step();
    }
}

void Bench::compare(const char* label) {
    long tokens = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = rtl[lane];
        const auto& want = expected[lane];
        result_->count_check();
        if (got.size() != want.size())
            result_->fail("%s lane %d: %zu tokens seen, %zu expected", label, lane, got.size(), want.size());
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i) {
            const Token& a = got[i].token;
            const Token& b = want[i].token;
            result_->count_check();
            if (a != b) {
                result_->fail("%s lane %d token %zu: seen %d %d seq %u ep %u fl %x shift %d, expected %d %d seq %u ep "
                              "%u fl %x shift %d", label, lane, i, a.re, a.im, a.seq, a.epoch, a.flags, a.shift, b.re,
                              b.im, b.seq, b.epoch, b.flags, b.shift);
            }
            result_->count_check();
            const long latency = got[i].cycle - want[i].cycle;
            if (latency != kTokenLatency) {
                result_->fail("%s lane %d token %zu: latency %ld cycles, %d expected", label, lane, i, latency,
                              kTokenLatency);
            }
        }
        tokens += long(want.size());
    }
    std::printf("  %s: %ld tokens expected\n", label, tokens);
}
