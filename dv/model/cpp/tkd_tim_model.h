#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace tkd_tim {

constexpr int kLanes = 8;
constexpr int kBanks = 7;
constexpr int kTaps = 65;
constexpr int kLoopDelay = 16;
constexpr int kMaxPending = 17;

// demod sample flags
constexpr unsigned kSampleBoundary = 1u << 0;
constexpr unsigned kSampleBlock = 1u << 1;

// T/2 token flags
constexpr unsigned kFlagStrobe = 1u << 0;
constexpr unsigned kFlagBoundary = 1u << 1;
constexpr unsigned kFlagBlock = 1u << 2;
constexpr unsigned kFlagMark = 1u << 3;

// rounding helpers of the arithmetic conventions
inline int64_t rnd(int64_t x, int s) { return (x + (int64_t(1) << (s - 1))) >> s; }
inline int64_t trn(int64_t x, int s) { return x >> s; }
inline int64_t sat(int64_t x, int w) {
    const int64_t high = (int64_t(1) << (w - 1)) - 1;
    const int64_t low = -(int64_t(1) << (w - 1));
    return x > high ? high : (x < low ? low : x);
}
inline int64_t clamp(int64_t x, int64_t low, int64_t high) { return x < low ? low : (x > high ? high : x); }

// rotator table, shared with the tkd_car derotator
const std::array<int32_t, 1024>& rotator_table();
void cos_sin(uint32_t phase, int32_t& c, int32_t& s);
void rotate(int32_t in_re, int32_t in_im, uint32_t phase, int sign, int32_t& out_re, int32_t& out_im);

// integer rrc taps and gardner gains per bank
const std::array<int32_t, kTaps>& rrc_taps(unsigned bank);
double rrc_pulse(double alpha, double t);
extern const std::array<int32_t, kBanks> kKp;
extern const std::array<int32_t, kBanks> kKi;

struct LaneSettings {
    uint32_t rot = 0;
    uint32_t rate = 1u << 30;
    uint32_t recip = 1u << 15;
    unsigned bank = 6;
};

struct Sample {
    int16_t re = 0;
    int16_t im = 0;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned flags = 0;
};

struct Token {
    int16_t re = 0;
    int16_t im = 0;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned flags = 0;
    int shift = 0;
    bool operator==(const Token& other) const {
        return re == other.re && im == other.im && seq == other.seq && epoch == other.epoch && lane == other.lane &&
               flags == other.flags && shift == other.shift;
    }
    bool operator!=(const Token& other) const { return !(*this == other); }
};

// one interpolation instant, kept for the instant error check
struct Instant {
    uint64_t sample = 0;
    int64_t residue = 0;
    int64_t step = 0;
    uint32_t rate = 0;
    int64_t raw = 0;
    unsigned mu = 0;
    unsigned lane = 0;
    uint64_t output = 0;
};

struct Lane {
    bool valid = false;
    unsigned epoch = 0;
    LaneSettings settings;
    bool reload = false;
    uint64_t samples = 0;
    uint32_t phase = 0;
    int64_t acc = 0;
    int64_t integ = 0;
    std::deque<std::pair<uint64_t, int64_t>> pending;
    std::array<int32_t, 4> history_re{};
    std::array<int32_t, 4> history_im{};
    uint64_t outputs = 0;
    std::array<int32_t, kTaps> farrow_re{};
    std::array<int32_t, kTaps> farrow_im{};
    uint64_t filtered = 0;
    uint64_t level = 0;
    int shift = 0;
    std::array<int32_t, 2> z_re{};
    std::array<int32_t, 2> z_im{};
    std::size_t most_pending = 0;
};

// level shift: power summed over filter outputs 32 to 287, shift in force from output 320
constexpr uint64_t kLevelFrom = 32;
constexpr uint64_t kLevelTo = 288;
constexpr uint64_t kShiftFrom = 320;
int level_shift(uint64_t power);

class Model {
  public:
    Model() { reset(); }
    void reset();

    // one popped sample with the lane's epoch and settings inputs of its arrival cycle, true if a token is sent
    bool sample(unsigned lane, const Sample& in, unsigned port_epoch, const LaneSettings& port, Token& out);

    // the sample takes the settings inputs in its arrival cycle
    bool loads(unsigned lane, const Sample& in, unsigned port_epoch) const {
        const Lane& state = lanes_[lane];
        return in.epoch == port_epoch && (!state.valid || state.epoch != in.epoch || state.reload);
    }

    // a change of the lane's epoch input empties its context
    void epoch_changed(unsigned lane) { lanes_[lane].valid = false; }

    const Lane& lane(unsigned index) const { return lanes_[index]; }
    bool keep_instants = false;
    std::vector<Instant> instants;
    std::array<std::vector<int64_t>, kLanes> corrections;

  private:
    void start(Lane& lane, unsigned epoch, const LaneSettings& port);
    void filter(Lane& lane, unsigned lane_index, bool& have, int32_t& out_re, int32_t& out_im, bool& strobe, int& shift);
    std::array<Lane, kLanes> lanes_;
};

int32_t farrow(int32_t x0, int32_t x1, int32_t x2, int32_t x3, int64_t mu);

}  // namespace tkd_tim
