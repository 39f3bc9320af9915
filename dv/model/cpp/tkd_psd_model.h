#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "tkd_fft_model.h"

struct TkdPsdEntry {
    unsigned center = 0;
    unsigned width = 0;
    unsigned power = 0;
};

struct TkdPsdTable {
    unsigned count = 0;
    bool overflow = false;
    std::array<TkdPsdEntry, 16> entries{};
    unsigned floor = 0;
    bool floor_valid = false;
};

struct TkdPsdThresholds {
    unsigned on = 0;
    unsigned off = 0;
    unsigned dip = 0;
    unsigned min_width = 1;
};

// one pass over a finished period: the spectrum stream and, when a floor was valid, the published table
struct TkdPsdPass {
    std::vector<unsigned> bins;
    std::vector<unsigned> power;
    bool published = false;
    TkdPsdTable table;
    unsigned floor_estimate = 0;
    // largest bin power of each entry above the off level, for tests
    std::vector<int> tops;
};

bool operator==(const TkdPsdTable& a, const TkdPsdTable& b);

class TkdPsdModel {
  public:
    static constexpr int kLog2n = 12;
    static constexpr int kPoints = 4096;

    TkdPsdModel();

    // windowed fft of one frame of 12-bit samples, natural-order bin powers P
    std::vector<uint64_t> frame_power(const std::vector<int>& i, const std::vector<int>& q);

    // one core output frame with the enable and fcode seen at its first bin, true when it completes a period
    bool output_frame(const std::vector<uint64_t>& power, bool enable, unsigned fcode);

    // pass over the completed period with the thresholds at its start, the floor update is applied separately
    void start_pass(const TkdPsdThresholds& thresholds, TkdPsdPass* pass);
    void update_floor(unsigned estimate);
    void clear_floor() { floor_valid_ = false; }

    void reset();

    static constexpr int kNarrowSteps = 5;

    // width of a run less the window spreading, from the height of its largest bin above the off level
    static unsigned narrowed_width(unsigned width, int height);
    static const std::array<int, kNarrowSteps>& narrow_steps();

    static unsigned log2_power(uint64_t value);
    static unsigned window(unsigned position);
    static int windowed(int x, unsigned position);
    unsigned floor_level() const { return unsigned(floor_state_ >> 4); }
    bool floor_valid() const { return floor_valid_; }

  private:

    TkdFftModel fft_;
    std::vector<uint64_t> accumulator_;
    bool period_open_ = false;
    unsigned period_frames_ = 0;
    unsigned period_fcode_ = 0;
    unsigned frames_done_ = 0;
    std::vector<uint64_t> finished_;
    unsigned finished_fcode_ = 0;
    uint32_t floor_state_ = 0;
    bool floor_valid_ = false;
};
