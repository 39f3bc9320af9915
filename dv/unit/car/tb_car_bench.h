#pragma once

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtkd_car.h"
#include "tb_car_stim.h"
#include "tb_common.h"
#include "tkd_car_model.h"

using tkd_car::Globals;
using tkd_car::HalfToken;
using tkd_car::LaneSettings;
using tkd_car::NoiseGain;
using tkd_car::Symbol;

constexpr int kLanes = tkd_car::kLanes;
constexpr int kSymbolLatency = 27;
constexpr int kDecisionWait = 512;
constexpr int kNoiseGainLimit = 5 + 8 * 54;

struct TimedSymbol {
    Symbol symbol;
    long cycle = 0;
};

struct TimedGain {
    NoiseGain gain;
    long cycle = 0;
};

// a lane's token queue and the class decisions the bench plays for tkd_sch
struct LaneFeed {
    std::deque<HalfToken> tokens;
    std::deque<std::size_t> decisions;
    std::size_t sent = 0;
    unsigned cls = tkd_car::kQpsk;
    std::vector<unsigned> decision_classes;
    std::vector<unsigned> decision_banks;
    std::size_t decisions_made = 0;
    long hold_until = -1;
};

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv);
    ~Bench();

    void reset(int cycles);
    void reset_mid_traffic(int cycles);
    void add(unsigned lane, const LaneStream& stream, unsigned cls);

    // runs until every feed is empty, false on the watchdog
    bool run(long max_cycles, const std::function<void(Bench&, long)>& hook = nullptr);
    void step();
    void compare(const char* label);

    TbResult& result() { return *result_; }
    tkd_car::Model& model() { return model_; }
    long cycle() const { return cycle_; }

    std::array<LaneSettings, kLanes> settings;
    Globals globals;
    std::array<LaneFeed, kLanes> feeds;
    int valid_percent = 60;
    bool scramble_settings = false;
    unsigned last_flags = 0;
    long last_sent_cycle = -1;
    int burst_percent = 0;
    std::array<int, kLanes> lane_weight{};
    std::array<std::vector<TimedSymbol>, kLanes> rtl;
    std::array<std::vector<TimedSymbol>, kLanes> expected;
    std::array<std::vector<Symbol>, kLanes> model_symbols;
    std::vector<TimedGain> rtl_gains;
    std::vector<TimedGain> expected_gains;
    std::mt19937_64 rng;

  private:
    void drive(int latching_lane, int radii_lane);
    int pick_lane();

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtkd_car> top_;
    std::unique_ptr<TbResult> result_;
    tkd_car::Model model_;
    long cycle_ = 0;
    bool in_reset_ = false;
    long last_activity_ = 0;
    int last_lane_ = 0;
};

std::vector<std::complex<double>> run_symbols(const std::vector<TimedSymbol>& list, long* first_run);
