#pragma once

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtkd_tim.h"
#include "tb_common.h"
#include "tkd_tim_model.h"

using tkd_tim::LaneSettings;
using tkd_tim::Sample;
using tkd_tim::Token;

constexpr int kLanes = tkd_tim::kLanes;
constexpr int kSlots = 64;
constexpr int kTokenLatency = 26;

struct CalendarEntry {
    bool valid = false;
    unsigned lane = 0;
};

struct CalendarWrite {
    unsigned slot = 0;
    bool valid = false;
    unsigned lane = 0;
};

struct Timed {
    Token token;
    long cycle = 0;
};

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv);
    ~Bench();

    void reset(int cycles);
    void push(unsigned lane, const Sample& sample) { queues_[lane].push_back(sample); }
    void write_calendar(unsigned slot, bool valid, unsigned lane) { writes_.push_back({slot, valid, lane}); }
    void set_calendar(const std::array<CalendarEntry, kSlots>& table);

    // runs until every queue is empty and the pipeline has drained, false on the watchdog
    bool run(long max_cycles, const std::function<void(Bench&, long)>& hook = nullptr);
    void step();

    // compares the tokens of every lane with the model, in order and in latency
    void compare(const char* label);

    // tokens before a reset are a prefix of the model's, then both lists restart
    void reset_mid_traffic(int cycles);

    TbResult& result() { return *result_; }
    tkd_tim::Model& model() { return model_; }
    long cycle() const { return cycle_; }
    long slot_counter() const { return slot_counter_; }
    std::size_t queued(unsigned lane) const { return queues_[lane].size(); }
    std::deque<Sample>& queue(unsigned lane) { return queues_[lane]; }

    std::array<LaneSettings, kLanes> settings;
    std::array<unsigned, kLanes> epochs{};
    unsigned replay = 0;
    std::array<int, kLanes> ready_percent{};
    bool scramble_settings = false;
    std::array<std::vector<Timed>, kLanes> rtl;
    std::array<std::vector<Timed>, kLanes> expected;
    std::array<long, kLanes> pops{};
    long spare_pops = 0;
    std::mt19937_64 rng;

  private:
    void drive(int loading_lane);
    unsigned reference_pop(unsigned ready, bool& pop);

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtkd_tim> top_;
    std::unique_ptr<TbResult> result_;
    tkd_tim::Model model_;
    std::array<std::deque<Sample>, kLanes> queues_;
    std::deque<CalendarWrite> writes_;
    std::array<CalendarEntry, kSlots> calendar_{};
    std::array<unsigned, kLanes> driven_epochs_{};
    unsigned spare_pointer_ = 7;
    bool delivery_ = false;
    unsigned delivery_lane_ = 0;
    Sample delivery_sample_;
    long cycle_ = 0;
    long slot_counter_ = 0;
    bool in_reset_ = false;
    long last_activity_ = 0;
};

// samples of one lane from a channel run
std::vector<Sample> lane_samples(const std::vector<int16_t>& re, const std::vector<int16_t>& im, unsigned epoch,
                                 uint32_t first_seq);
LaneSettings lane_settings(uint32_t rate, uint32_t rot, unsigned bank);
std::array<CalendarEntry, kSlots> spread_calendar();
