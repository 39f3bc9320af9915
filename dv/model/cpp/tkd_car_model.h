#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "tkd_tim_model.h"

namespace tkd_car {

constexpr int kLanes = 8;
constexpr int kTaps = 12;
constexpr int kUpdateDelay = 16;
constexpr int kPhaseDelay = 15;
constexpr int kMeanShift = 11;
constexpr int kWindow = 256;
constexpr uint32_t kHalf = 512;
constexpr uint32_t kBlockCountMax = (1u << 14) - 1;
constexpr uint32_t kInnerWindow = 1024;
// lag frequency of the fourth and eighth power at lags 1 to 512, taken in place of h from blocks this long
constexpr int kLagCount = 6;
constexpr int kLagLog2[kLagCount] = {0, 2, 4, 6, 8, 9};
constexpr uint32_t kLagHistory = 512;
constexpr uint32_t kLagBlockMin = 4096;
// start check windows after an APSK decision, first n and one past the last; the count since the decision
// runs from 0 to 1,791 and then again from 768
constexpr unsigned kStartFirst[2] = {64, 216};
constexpr unsigned kStartSecond[2] = {288, 728};
constexpr unsigned kStartRepeat[2] = {800, 1752};
constexpr unsigned kStartApply = 256;
constexpr unsigned kStartApplyLater = 768;
constexpr unsigned kRunCountWrap = 1792;

enum Class : unsigned {
    kNone = 0,
    kBpsk = 1,
    kQpsk = 2,
    k8psk = 3,
    k16apsk = 4,
    k32apsk = 5,
    k16qam = 6,
    k64qam = 7,
    kReject = 15,
};

// symbol token flags
constexpr unsigned kFlagAcq = 1u << 0;
constexpr unsigned kFlagBoundary = 1u << 1;
constexpr unsigned kFlagBlock = 1u << 2;
constexpr unsigned kFlagMark = 1u << 3;

enum Mode { kAcq, kRun, kHold };

struct Globals {
    unsigned cma_shift = 12;
    unsigned lms_shift = 10;
    unsigned kpc = 556;
    unsigned kic = 59;
};

struct LaneSettings {
    unsigned epoch = 0;
    unsigned cls = kNone;
    unsigned gain = 1u << 14;
    unsigned bank = 6;
    std::array<int32_t, 2> r16{};
    std::array<int32_t, 3> r32{};
};

struct HalfToken {
    int16_t re = 0;
    int16_t im = 0;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned flags = 0;
    int shift = 0;
};

struct Symbol {
    int16_t re = 0;
    int16_t im = 0;
    unsigned dec = 0;
    unsigned cls = 0;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned flags = 0;
    bool operator==(const Symbol& other) const {
        return re == other.re && im == other.im && dec == other.dec && cls == other.cls && seq == other.seq &&
               epoch == other.epoch && lane == other.lane && flags == other.flags;
    }
    bool operator!=(const Symbol& other) const { return !(*this == other); }
};

struct NoiseGain {
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned mant = 0;
    unsigned exp = 0;
    bool operator==(const NoiseGain& other) const {
        return lane == other.lane && epoch == other.epoch && mant == other.mant && exp == other.exp;
    }
};

struct Pending {
    uint64_t symbol = 0;
    int32_t err_re = 0;
    int32_t err_im = 0;
    int64_t phase_error = 0;
};

struct Lane {
    bool valid = false;
    unsigned epoch = 0;
    Mode mode = kAcq;
    bool acq_flag = true;
    unsigned cls = kNone;
    unsigned bank = 0;
    Globals latched;
    bool latch_next = false;
    bool decision_next = false;
    std::array<int32_t, 2> r16{};
    std::array<int32_t, 3> r32{};
    std::array<int64_t, kTaps> taps_re{};
    std::array<int64_t, kTaps> taps_im{};
    uint64_t halves = 0;
    uint64_t symbols = 0;
    std::deque<int32_t> history_re;
    std::deque<int32_t> history_im;
    std::deque<Pending> pending;
    std::deque<Pending> pending_phase;

    // phase loop state at symbol loop_index, phi history before it is zero
    uint64_t loop_index = 0;
    uint64_t loop_base = 0;
    uint32_t phi = 0;
    int64_t omega = 0;
    int64_t omega_mean = 0;
    uint32_t phi_start = 0;
    bool first_after_decision = false;

    // apsk estimate
    int64_t window_sum = 0;
    int64_t last_window = 0;
    int64_t gate12 = 0;
    int64_t gate16 = 0;
    int64_t gate_inner32 = 0;
    std::deque<std::pair<int32_t, std::array<bool, 2>>> angles;
    std::array<std::array<int64_t, 5>, 2> acc_re{};
    std::array<std::array<int64_t, 5>, 2> acc_im{};

    // recent sums of the second, fourth and eighth powers for the phase of the block
    std::array<int64_t, 3> power_re{};
    std::array<int64_t, 3> power_im{};

    // sums of the same powers over block symbols 0 to 511 and 512 to 1023
    uint32_t block_count = 0;
    std::array<std::array<int64_t, 3>, 2> half_re{};
    std::array<std::array<int64_t, 3>, 2> half_im{};

    // fourth power of the inner ring of 16APSK and 32APSK over the current 1,024-symbol
    // window of the block, and over that window and the one before it
    std::array<int64_t, 2> inner_window_re{};
    std::array<int64_t, 2> inner_window_im{};
    std::array<int64_t, 2> inner_recent_re{};
    std::array<int64_t, 2> inner_recent_im{};

    // fourth power r4 of the last block symbols by j mod 512, and the lag sums E4 and E8 at every lag
    std::array<std::pair<int32_t, int32_t>, kLagHistory> lag_r4{};
    std::array<std::array<int64_t, kLagCount>, 2> lag_re{};
    std::array<std::array<int64_t, kLagCount>, 2> lag_im{};

    // start check after an APSK decision: symbols since the decision, the inner, middle and outer ring sums
    // over the check window and the phase correction they give
    unsigned run_count = 0;
    std::array<int64_t, 3> start_re{};
    std::array<int64_t, 3> start_im{};
    int64_t start_correction = 0;
    bool start_armed = false;
    uint64_t start_index = 0;
};

// constellation points of a class in Q2.14, indexed by label
std::vector<std::pair<int32_t, int32_t>> class_points(unsigned cls, const std::array<int32_t, 2>& r16,
                                                      const std::array<int32_t, 3>& r32);
unsigned slice(const std::vector<std::pair<int32_t, int32_t>>& points, int32_t re, int32_t im);
int32_t cordic_angle(int64_t re, int64_t im);
int64_t noise_coefficient(unsigned bank, int lag);

class Model {
  public:
    Model() { reset(); }
    void reset();

    // one T/2 token with the lane's inputs of its arrival cycle, true if a symbol token is sent
    bool token(const HalfToken& in, const LaneSettings& port, const Globals& globals, Symbol& out);

    // the token takes the lane settings, or the radii only, in its arrival cycle
    bool latches(const HalfToken& in, unsigned port_epoch) const {
        const Lane& state = lanes_[in.lane % kLanes];
        return in.epoch == port_epoch && (!state.valid || state.epoch != in.epoch || state.latch_next);
    }
    bool takes_radii(const HalfToken& in, unsigned port_epoch) const {
        const Lane& state = lanes_[in.lane % kLanes];
        return latches(in, port_epoch) || (in.epoch == port_epoch && (in.flags & kFlagBlock) && state.mode != kHold);
    }

    const Lane& lane(unsigned index) const { return lanes_[index]; }
    std::deque<NoiseGain> gains;
    std::array<std::vector<int64_t>, kLanes> omega_loaded;
    // per decision of a PSK or QAM class: the lag frequency fM and whether it was far
    std::array<std::vector<std::pair<int64_t, bool>>, kLanes> lag_loaded;

  private:
    void start(Lane& lane, unsigned epoch, const LaneSettings& port, const Globals& globals);
    void block_start(Lane& lane, unsigned lane_index, const LaneSettings& port, int shift);
    void decide(Lane& lane, unsigned lane_index, unsigned gain);
    void apply_updates(Lane& lane, uint64_t k);
    uint32_t theta_for(Lane& lane, uint64_t k);
    void symbol(Lane& lane, uint64_t k, Symbol& out);
    void apsk_accumulate(Lane& lane, int32_t y_re, int32_t y_im, int64_t q, int32_t d_re, int32_t d_im);
    int64_t apsk_estimate(const Lane& lane, unsigned cls) const;
    uint32_t block_phase(const Lane& lane, unsigned cls) const;
    uint32_t inner_phase(const Lane& lane, unsigned cls) const;
    void start_check(Lane& lane, unsigned n, int32_t y_re, int32_t y_im, uint32_t theta, int64_t q);
    int64_t block_omega(const Lane& lane, unsigned cls) const;
    void lag_accumulate(Lane& lane, int32_t d_re, int32_t d_im);
    int64_t lag_frequency(const Lane& lane, unsigned cls) const;
    std::array<Lane, kLanes> lanes_;
};

}  // namespace tkd_car
