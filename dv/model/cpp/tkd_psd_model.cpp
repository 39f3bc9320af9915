#include "tkd_psd_model.h"

#include <cmath>

namespace {

constexpr int kEntries = 16;
constexpr int kSmoothLog2 = 4;
constexpr int kSmoothBins = 1 << kSmoothLog2;

std::vector<unsigned> build_log_table() {
    std::vector<unsigned> table(64);
    for (int m = 0; m < 64; ++m) table[m] = unsigned(std::floor(64.0 * std::log2(1.0 + m / 64.0) + 0.5));
    return table;
}

std::vector<unsigned> build_window_table() {
    std::vector<unsigned> table(1025);
    for (int n = 0; n <= 1024; ++n) {
        table[n] = unsigned(std::floor(32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * n / 4096.0)) + 0.5));
    }
    return table;
}

}  // namespace

bool operator==(const TkdPsdTable& a, const TkdPsdTable& b) {
    if (a.count != b.count || a.overflow != b.overflow || a.floor != b.floor || a.floor_valid != b.floor_valid) {
        return false;
    }
    for (int e = 0; e < kEntries; ++e) {
        if (a.entries[e].center != b.entries[e].center || a.entries[e].width != b.entries[e].width ||
            a.entries[e].power != b.entries[e].power) {
            return false;
        }
    }
    return true;
}

TkdPsdModel::TkdPsdModel() : fft_(kLog2n, 16, 16, 0xF00), accumulator_(kPoints, 0) {}

void TkdPsdModel::reset() {
    period_open_ = false;
    frames_done_ = 0;
    floor_state_ = 0;
    floor_valid_ = false;
    finished_.clear();
}

unsigned TkdPsdModel::log2_power(uint64_t value) {
    static const std::vector<unsigned> table = build_log_table();
    if (value == 0) return 0;
    int exponent = 63 - __builtin_clzll(value);
    const uint64_t mantissa = exponent >= 6 ? (value >> (exponent - 6)) & 63 : (value << (6 - exponent)) & 63;
    return unsigned(64 * exponent) + table[mantissa];
}

unsigned TkdPsdModel::window(unsigned position) {
    static const std::vector<unsigned> table = build_window_table();
    const unsigned a = position <= 2048 ? position : 4096 - position;
    return a <= 1024 ? table[a] : 32768 - table[2048 - a];
}

int TkdPsdModel::windowed(int x, unsigned position) {
    const int64_t product = int64_t(x) * int64_t(window(position)) + 1024;
    return int(product >> 11);
}

std::vector<uint64_t> TkdPsdModel::frame_power(const std::vector<int>& i, const std::vector<int>& q) {
    std::vector<TkdComplex> frame(kPoints);
    for (int n = 0; n < kPoints; ++n) frame[n] = {windowed(i[n], unsigned(n)), windowed(q[n], unsigned(n))};
    const std::vector<TkdComplex> bins = fft_.transform(frame);
    std::vector<uint64_t> power(kPoints);
    for (int k = 0; k < kPoints; ++k) {
        const uint64_t square = uint64_t(bins[k].re * bins[k].re) + uint64_t(bins[k].im * bins[k].im);
        const uint64_t value = (square + 8192) >> 14;
        power[k] = value > 0xffffffffull ? 0xffffffffull : value;
    }
    return power;
}

bool TkdPsdModel::output_frame(const std::vector<uint64_t>& power, bool enable, unsigned fcode) {
    if (!enable) {
        period_open_ = false;
        return false;
    }
    if (!period_open_) {
        period_open_ = true;
        period_fcode_ = fcode & 7;
        period_frames_ = 2u << period_fcode_;
        frames_done_ = 0;
    }
    for (int k = 0; k < kPoints; ++k) {
        accumulator_[k] = frames_done_ == 0 ? power[k] : accumulator_[k] + power[k];
    }
    if (++frames_done_ < period_frames_) return false;
    period_open_ = false;
    finished_ = accumulator_;
    finished_fcode_ = period_fcode_;
    return true;
}

void TkdPsdModel::update_floor(unsigned estimate) {
    if (!floor_valid_) {
        floor_state_ = uint32_t(16 * estimate);
        floor_valid_ = true;
    } else {
        const int32_t difference = int32_t(16 * estimate) - int32_t(floor_state_);
        floor_state_ = uint32_t(int32_t(floor_state_) + (difference >> 2));
    }
}

void TkdPsdModel::start_pass(const TkdPsdThresholds& thresholds, TkdPsdPass* pass) {
    const int frames_log2 = int(finished_fcode_) + 1;
    auto per_frame = [&](uint64_t value) {
        const int level = int(log2_power(value)) - 64 * frames_log2;
        return unsigned(level < 0 ? 0 : level);
    };

    // spectrum stream and running band sum
    std::vector<unsigned> power(kPoints);
    std::vector<uint64_t> running(kPoints);
    std::vector<unsigned> histogram(256, 0);
    uint64_t sum = 0;
    pass->bins.assign(kPoints, 0);
    for (int j = 0; j < kPoints; ++j) {
        const unsigned k = unsigned(j) ^ 2048u;
        power[j] = per_frame(finished_[k]);
        sum += finished_[k];
        running[j] = sum;
        pass->bins[j] = k;
        ++histogram[(power[j] >> 3) & 255];
    }
    pass->power = power;

    // centred moving average for the dip decisions, zero outside the pass
    std::vector<unsigned> smooth(kPoints);
    for (int j = 0; j < kPoints; ++j) {
        unsigned total = 0;
        for (int i = j - kSmoothBins / 2; i < j + kSmoothBins / 2; ++i) {
            if (i >= 0 && i < kPoints) total += power[i];
        }
        smooth[j] = total >> kSmoothLog2;
    }

    // detector against the floor of earlier passes
    TkdPsdTable building;
    const bool publish = floor_valid_;
    const int floor = int(floor_level());
    const int on = floor + int(thresholds.on);
    const int off = floor + int(thresholds.off);
    const int depth = int(thresholds.dip);
    auto before = [&](int j) { return j == 0 ? uint64_t(0) : running[j - 1]; };
    auto emit = [&](int start, int end, uint64_t band) {
        const unsigned width = unsigned(end - start + 1);
        if (width < thresholds.min_width) return;
        if (building.count >= kEntries) {
            building.overflow = true;
            return;
        }
        TkdPsdEntry& entry = building.entries[building.count++];
        entry.center = (unsigned(start + end) / 2) ^ 2048u;
        entry.width = width;
        entry.power = per_frame(band);
    };

    bool running_state = false, candidate = false, dip = false;
    int cand_start = 0, run_start = 0, min_step = 0;
    uint64_t cand_base = 0, run_base = 0, min_sum = 0;
    int cand_peak = 0, run_peak = 0, min_value = 0, after_peak = 0;
    for (int j = 0; j < kPoints; ++j) {
        const int s = int(power[j]);
        const int d = int(smooth[j]);
        if (!running_state) {
            if (s < off) {
                candidate = false;
                continue;
            }
            if (!candidate) {
                cand_start = j;
                cand_base = before(j);
                cand_peak = d;
            } else {
                cand_peak = std::max(cand_peak, d);
            }
            if (s >= on) {
                running_state = true;
                run_start = cand_start;
                run_base = cand_base;
                run_peak = cand_peak;
                dip = false;
                candidate = false;
            } else {
                candidate = true;
            }
            continue;
        }
        if (s < off) {
            emit(run_start, j - 1, before(j) - run_base);
            running_state = false;
            candidate = false;
        } else if (!dip && d < run_peak - depth) {
            dip = true;
            min_value = d;
            min_step = j;
            min_sum = running[j];
            after_peak = d;
        } else if (!dip) {
            run_peak = std::max(run_peak, d);
        } else if (d >= min_value + depth) {
            emit(run_start, min_step, min_sum - run_base);
            run_start = min_step + 1;
            run_base = min_sum;
            run_peak = std::max(after_peak, d);
            dip = false;
        } else if (d < min_value) {
            min_value = d;
            min_step = j;
            min_sum = running[j];
            after_peak = d;
        } else {
            after_peak = std::max(after_peak, d);
        }
    }
    if (running_state) emit(run_start, kPoints - 1, running[kPoints - 1] - run_base);

    pass->published = publish;
    if (publish) {
        building.floor = unsigned(floor);
        building.floor_valid = true;
        pass->table = building;
    }

    // 25th percentile of the pass
    unsigned cumulative = 0;
    int h = 0;
    for (; h < 256; ++h) {
        cumulative += histogram[h];
        if (cumulative >= 1024) break;
    }
    pass->floor_estimate = unsigned(8 * h + 4);
}
