#include "tkd_tim_model.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace tkd_tim {

const std::array<int32_t, kBanks> kKp = {41387, 18614, 12103, 9020, 7214, 6050, 5239};
const std::array<int32_t, kBanks> kKi = {28259, 12710, 8264, 6159, 4926, 4131, 3578};

namespace {

// a table entry within 1e-6 of a tie would depend on the generator
int32_t round_checked(double value) {
    const double fraction = value - std::floor(value);
    if (std::fabs(fraction - 0.5) < 1e-6) {
        std::fprintf(stderr, "table entry %.9f is within 1e-6 of a tie\n", value);
        std::abort();
    }
    return int32_t(std::floor(value + 0.5));
}

}  // namespace

const std::array<int32_t, 1024>& rotator_table() {
    static const std::array<int32_t, 1024> table = [] {
        std::array<int32_t, 1024> values{};
        for (int i = 0; i < 1024; ++i) values[i] = round_checked(32767.0 * std::cos(2.0 * M_PI * (i + 0.5) / 4096.0));
        return values;
    }();
    return table;
}

void cos_sin(uint32_t phase, int32_t& c, int32_t& s) {
    const auto& table = rotator_table();
    const unsigned address = phase >> 20;
    const unsigned j = address & 1023u;
    switch (address >> 10) {
        case 0: c = table[j]; s = table[1023 - j]; break;
        case 1: c = -table[1023 - j]; s = table[j]; break;
        case 2: c = -table[j]; s = -table[1023 - j]; break;
        default: c = table[1023 - j]; s = -table[j]; break;
    }
}

// sign -1 negates s, which turns the rotation the other way
void rotate(int32_t in_re, int32_t in_im, uint32_t phase, int sign, int32_t& out_re, int32_t& out_im) {
    int32_t c = 0;
    int32_t s = 0;
    cos_sin(phase, c, s);
    s *= sign;
    out_re = int32_t(sat(rnd(int64_t(in_re) * c + int64_t(in_im) * s, 15), 16));
    out_im = int32_t(sat(rnd(int64_t(in_im) * c - int64_t(in_re) * s, 15), 16));
}

double rrc_pulse(double alpha, double t) {
    if (std::fabs(t) < 1e-12) return 1.0 - alpha + 4.0 * alpha / M_PI;
    if (std::fabs(std::fabs(4.0 * alpha * t) - 1.0) < 1e-9) {
        return alpha / std::sqrt(2.0) *
               ((1.0 + 2.0 / M_PI) * std::sin(M_PI / (4.0 * alpha)) + (1.0 - 2.0 / M_PI) * std::cos(M_PI / (4.0 * alpha)));
    }
    return (std::sin(M_PI * t * (1.0 - alpha)) + 4.0 * alpha * t * std::cos(M_PI * t * (1.0 + alpha))) /
           (M_PI * t * (1.0 - (4.0 * alpha * t) * (4.0 * alpha * t)));
}

const std::array<int32_t, kTaps>& rrc_taps(unsigned bank) {
    static const std::array<std::array<int32_t, kTaps>, kBanks> banks = [] {
        std::array<std::array<int32_t, kTaps>, kBanks> values{};
        for (int b = 0; b < kBanks; ++b) {
            const double alpha = 0.05 * (b + 1);
            std::array<double, kTaps> g0{};
            double sum = 0.0;
            for (int n = 0; n < kTaps; ++n) {
                g0[n] = rrc_pulse(alpha, (n - 32) / 4.0);
                sum += g0[n];
            }
            for (int n = 0; n < kTaps; ++n) values[b][n] = round_checked(32768.0 * g0[n] / sum);
        }
        return values;
    }();
    return banks[bank < kBanks ? bank : kBanks - 1];
}

int32_t farrow(int32_t x0, int32_t x1, int32_t x2, int32_t x3, int64_t mu) {
    const int64_t d1 = int64_t(x2) - x0;
    const int64_t d2 = 2 * int64_t(x0) - 5 * int64_t(x1) + 4 * int64_t(x2) - x3;
    const int64_t d3 = int64_t(x3) - x0 + 3 * (int64_t(x1) - x2);
    const int64_t c1 = sat(rnd(d1, 3), 16);
    const int64_t c2 = sat(rnd(d2, 3), 16);
    const int64_t c3 = sat(rnd(d3, 3), 16);
    int64_t h = sat(c2 + rnd(c3 * mu, 15), 16);
    h = sat(c1 + rnd(h * mu, 15), 16);
    return int32_t(sat(x1 + rnd(h * mu, 13), 16));
}

void Model::reset() {
    for (auto& lane : lanes_) lane = Lane();
    instants.clear();
    for (auto& list : corrections) list.clear();
}

void Model::start(Lane& lane, unsigned epoch, const LaneSettings& port) {
    lane = Lane();
    lane.valid = true;
    lane.epoch = epoch;
    lane.settings = port;
}

int level_shift(uint64_t power) {
    int length = 0;
    for (uint64_t value = power; value; value >>= 1) ++length;
    const int twice = 27 - length;
    const int shift = twice >= 0 ? twice / 2 : -((1 - twice) / 2);
    return int(clamp(shift, -1, 7));
}

// filter output for the newest farrow output, which must have an even index
void Model::filter(Lane& lane, unsigned lane_index, bool& have, int32_t& out_re, int32_t& out_im, bool& strobe,
                   int& shift) {
    const auto& g = rrc_taps(lane.settings.bank);
    int64_t sum_re = 0;
    int64_t sum_im = 0;
    for (int n = 0; n < kTaps; ++n) {
        sum_re += int64_t(g[n]) * lane.farrow_re[n];
        sum_im += int64_t(g[n]) * lane.farrow_im[n];
    }
    const uint64_t t = lane.filtered++;

    // level of the lane at s = 0, then the shift in the rounding
    if (t >= kLevelFrom && t < kLevelTo) {
        const int64_t level_re = sat(rnd(sum_re, 15), 16);
        const int64_t level_im = sat(rnd(sum_im, 15), 16);
        lane.level += uint64_t(trn(level_re * level_re + level_im * level_im, 8));
        if (t == kLevelTo - 1) lane.shift = level_shift(lane.level);
    }
    shift = t >= kShiftFrom ? lane.shift : 0;
    const int32_t z_re = int32_t(sat(rnd(sum_re, 15 - shift), 16));
    const int32_t z_im = int32_t(sat(rnd(sum_im, 15 - shift), 16));
    have = true;
    out_re = z_re;
    out_im = z_im;
    strobe = (t % 2) == 0;

    // gardner error at every strobe from symbol 1 on
    if (strobe && t >= 2) {
        const uint64_t k = t / 2;
        const int64_t a_re = sat(rnd(int64_t(lane.z_re[1]) - z_re, 1), 16);
        const int64_t a_im = sat(rnd(int64_t(lane.z_im[1]) - z_im, 1), 16);
        const int64_t e = sat(rnd(a_re * lane.z_re[0] + a_im * lane.z_im[0], 15), 16);
        const int64_t v = sat(-e, 16);
        const unsigned bank = lane.settings.bank < kBanks ? lane.settings.bank : kBanks - 1;
        lane.integ = sat(lane.integ + rnd(v * kKi[bank], 4), 32);
        const int64_t correction = sat(rnd(lane.integ, 4) + v * kKp[bank], 32);
        lane.pending.emplace_back(4 * (k + kLoopDelay), correction);
        if (lane.pending.size() > lane.most_pending) lane.most_pending = lane.pending.size();
        corrections[lane_index].push_back(correction);
    }
    lane.z_re[1] = lane.z_re[0];
    lane.z_im[1] = lane.z_im[0];
    lane.z_re[0] = z_re;
    lane.z_im[0] = z_im;
}

bool Model::sample(unsigned lane_index, const Sample& in, unsigned port_epoch, const LaneSettings& port, Token& out) {
    Lane& lane = lanes_[lane_index];
    if (in.epoch != port_epoch) return false;
    if (!lane.valid || lane.epoch != in.epoch) start(lane, in.epoch, port);
    if (lane.reload) {
        lane.settings = port;
        lane.reload = false;
    }

    // front rotator
    int32_t x_re = 0;
    int32_t x_im = 0;
    rotate(in.re, in.im, lane.phase, 1, x_re, x_im);
    lane.phase += lane.settings.rot;
    const uint64_t n = lane.samples++;

    for (int i = 0; i < 3; ++i) {
        lane.history_re[i] = lane.history_re[i + 1];
        lane.history_im[i] = lane.history_im[i + 1];
    }
    lane.history_re[3] = x_re;
    lane.history_im[3] = x_im;

    // a correction whose farrow output has been produced moves this sample's step alone
    int64_t step_correction = 0;
    while (!lane.pending.empty() && lane.pending.front().first < lane.outputs) {
        step_correction += 4 * lane.pending.front().second;
        lane.pending.pop_front();
    }

    // timing nco
    const int64_t weff =
        clamp(int64_t(lane.settings.rate) + step_correction, int64_t(1) << 29, (int64_t(1) << 31) - 1);
    const int64_t t = lane.acc + weff;
    const int count = int(t >> 30);
    lane.acc = t & ((int64_t(1) << 30) - 1);

    bool have = false;
    bool strobe = false;
    int shift = 0;
    int32_t z_re = 0;
    int32_t z_im = 0;
    for (int j = 1; j <= count; ++j) {
        const int64_t r = t - (int64_t(j) << 30);
        const int64_t m = trn(trn(r, 15) * int64_t(lane.settings.recip), 15);
        const int64_t mu = clamp(32768 - m, 0, 32767);
        const auto& h_re = lane.history_re;
        const auto& h_im = lane.history_im;
        const int32_t u_re = farrow(h_re[0], h_re[1], h_re[2], h_re[3], mu);
        const int32_t u_im = farrow(h_im[0], h_im[1], h_im[2], h_im[3], mu);
        for (int i = kTaps - 1; i > 0; --i) {
            lane.farrow_re[i] = lane.farrow_re[i - 1];
            lane.farrow_im[i] = lane.farrow_im[i - 1];
        }
        lane.farrow_re[0] = u_re;
        lane.farrow_im[0] = u_im;
        const uint64_t index = lane.outputs++;
        if (keep_instants)
            instants.push_back(Instant{n, r, weff, lane.settings.rate, 32768 - m, unsigned(mu), lane_index, index});
        if (index % 2 == 0) filter(lane, lane_index, have, z_re, z_im, strobe, shift);
    }

    out = Token();
    out.seq = in.seq;
    out.epoch = in.epoch;
    out.lane = lane_index;
    if (in.flags & kSampleBoundary) out.flags |= kFlagBoundary;
    if (in.flags & kSampleBlock) out.flags |= kFlagBlock;
    if (have) {
        out.re = int16_t(z_re);
        out.im = int16_t(z_im);
        if (strobe) out.flags |= kFlagStrobe;
    } else {
        out.flags |= kFlagMark;
        shift = lane.filtered >= kShiftFrom ? lane.shift : 0;
    }
    out.shift = shift;

    // settings are loaded when the next sample arrives
    if (in.flags & kSampleBoundary) lane.reload = true;
    return have || (in.flags & (kSampleBoundary | kSampleBlock));
}

}  // namespace tkd_tim
