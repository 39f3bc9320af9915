#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "tkd_cum_model.h"
#include "tkd_fft_model.h"

namespace tkd_cyc {

constexpr int kPoints = 8192;
constexpr int kHalf = 4096;
constexpr int kTaps = 23;
// samples of pass 1 that set its exponent
constexpr int kLevelSamples = 32;

enum Status : unsigned { kOk = 0, kLowQuality = 1, kBandwidth = 2, kLowSps = 3, kAbort = 7 };
enum Hint : unsigned { kNone = 0, kPsk2 = 1, kPsk4 = 2, kPsk8 = 3 };
enum Source : unsigned { kLine = 0, kCentroid = 1 };

constexpr int kRateThreshold = 234;
constexpr int kHintThreshold = 298;
// bins of fs/4096 by which the rate window allows the occupied bandwidth to be off
constexpr unsigned kWidthMargin = 4;
// rate word of 500 ksym/s at D = 4, the lowest rate of the block
constexpr uint32_t kRateMin = 19088744;

struct Sample {
    int16_t re = 0;
    int16_t im = 0;
};

struct Job {
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned clen = 2;
    unsigned dcode = 0;
    unsigned bandwidth = 0;
    int rate_threshold = kRateThreshold;
    int hint_threshold = kHintThreshold;
    unsigned samples() const { return 2048u << clen; }
};

struct Line {
    int64_t bin = 0;
    int64_t key = 0;
    int fraction = 0;
    bool interpolated = false;
    uint64_t peak = 0;
    uint64_t sum = 0;
    unsigned count = 0;
    int quality = 0;
};

struct Result {
    uint32_t rate = 0;
    uint32_t offset = 0;
    int quality = 0;
    unsigned hint = kNone;
    unsigned bank = 0;
    unsigned status = kOk;
    unsigned source = kLine;
    unsigned epoch = 0;
    unsigned lane = 0;

    // analysis internals for tests and reports
    bool window_empty = false;
    int peak_bin = 0;
    int fraction = 0;
    int angle = 0;
    int first_shift = 0;
    int block_shift = 0;
    std::array<Line, 3> lines{};
    long fft_saturations = 0;

    static Result unpack(const std::array<uint32_t, 3>& words);
};

bool same_result(const Result& expected, const Result& seen);

const std::array<int, kTaps>& halfband_taps();
int cordic_angle(int64_t re, int64_t im);
Result analyse(const std::vector<Sample>& capture, const Job& job);

}  // namespace tkd_cyc
