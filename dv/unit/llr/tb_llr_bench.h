#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtkd_llr.h"
#include "tb_common.h"
#include "tkd_llr_model.h"

using tkd_llr::Beat;
using tkd_llr::GlobalSettings;
using tkd_llr::LaneSettings;
using tkd_llr::Request;
using tkd_llr::Symbol;

constexpr int kLanes = tkd_llr::kLanes;
constexpr int kBeatLatency = 24;
constexpr int kQueueItems = 48;

// token field positions, as in the pipe include file
constexpr int kSyI = 0;
constexpr int kSyQ = 16;
constexpr int kSyDec = 32;
constexpr int kSyCls = 38;
constexpr int kSySeq = 42;
constexpr int kSyEpoch = 74;
constexpr int kSyLane = 78;
constexpr int kSyFlag = 81;
constexpr int kLbBeat = 128;
constexpr int kLbKind = 130;
constexpr int kLbEpoch = 131;
constexpr int kLbLane = 135;
constexpr int kRqSeq = 0;
constexpr int kRqEpoch = 32;
constexpr int kRqLane = 36;
constexpr int kRqReason = 39;

// one cycle of stimulus
struct Step {
    bool symbol_valid = false;
    Symbol symbol;
    bool close_valid = false;
    unsigned close_lane = 0;
    // lane settings and epochs change before the token of this cycle is taken, except the epoch of a close
    bool set_lane = false;
    unsigned set_lane_index = 0;
    LaneSettings lane_settings;
    bool set_epoch = false;
    unsigned set_epoch_lane = 0;
    unsigned epoch = 0;
    bool reset = false;
};

struct Output {
    std::vector<Beat> stream;
    std::vector<long> stream_cycles;
    std::array<std::vector<Beat>, kLanes> beats;
    std::array<std::vector<Request>, kLanes> requests;
    std::array<std::vector<long>, kLanes> request_cycles;
};

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv);
    ~Bench();

    void reset(int cycles);
    void reset_mid_traffic(int cycles);
    void run(const std::vector<Step>& steps);
    void drain(int cycles);

    // compares every lane's beats and requests to the model, returns mismatches
    long compare(const char* label);
    void check_no_minus_32();

    VerilatedContext* context() { return context_.get(); }
    TbResult& result() { return *result_; }
    tkd_llr::Model& model() { return model_; }
    Output& rtl() { return rtl_; }
    Output& expected() { return expected_; }
    long cycle() const { return cycle_; }

    void set_global(const GlobalSettings& global);
    std::array<LaneSettings, kLanes> lane_settings;
    std::array<unsigned, kLanes> epochs{};
    bool check_reset_outputs = true;

  private:
    void drive_settings();
    void step(const Step* step);
    void collect();
    void move_model_output();

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtkd_llr> top_;
    std::unique_ptr<TbResult> result_;
    tkd_llr::Model model_;
    GlobalSettings global_;
    Output rtl_;
    Output expected_;
    long cycle_ = 0;
    int cycles_since_reset_ = 1000;
    bool epoch_change_waiting_ = false;
    unsigned waiting_epoch_lane_ = 0;
    unsigned waiting_epoch_ = 0;
};

// stimulus helpers
struct Stream {
    unsigned lane = 0;
    unsigned epoch = 0;
    uint32_t seq = 0;
};

Symbol make_symbol(std::mt19937_64& rng, Stream& stream, unsigned cls, const LaneSettings& settings, double n0,
                   unsigned flags = 0, int forced_label = -1, unsigned carrier_cls = 0);
unsigned noise_mant(double n0);
unsigned noise_exp(double n0);
LaneSettings settings_for(double n0, unsigned gain);

// spreads per-lane token queues over cycles at an average of one symbol per two cycles
std::vector<Step> interleave(std::mt19937_64& rng, std::vector<std::deque<Step>> lanes, int back_to_back_percent);
