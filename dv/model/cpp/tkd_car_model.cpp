#include "tkd_car_model.h"

#include <cmath>

namespace tkd_car {

using tkd_tim::rnd;
using tkd_tim::sat;
using tkd_tim::trn;

namespace {

// sign-extends the low w bits, as a register of w bits holds them
int64_t wrap(int64_t x, int w) {
    const uint64_t mask = (uint64_t(1) << w) - 1;
    uint64_t value = uint64_t(x) & mask;
    if (value >> (w - 1)) value |= ~mask;
    return int64_t(value);
}

int32_t unit(double degrees, bool sine) {
    const double value = 32767.0 * (sine ? std::sin(degrees * M_PI / 180.0) : std::cos(degrees * M_PI / 180.0));
    return int32_t(std::floor(value + 0.5));
}

std::pair<int32_t, int32_t> ring_point(int32_t radius, double degrees) {
    return {int32_t(sat(rnd(int64_t(radius) * unit(degrees, false), 15), 16)),
            int32_t(sat(rnd(int64_t(radius) * unit(degrees, true), 15), 16))};
}

std::array<int32_t, 2> unsigned_radii(const std::array<int32_t, 2>& r) {
    return {int32_t(uint16_t(r[0])), int32_t(uint16_t(r[1]))};
}

std::array<int32_t, 3> unsigned_radii(const std::array<int32_t, 3>& r) {
    return {int32_t(uint16_t(r[0])), int32_t(uint16_t(r[1])), int32_t(uint16_t(r[2]))};
}

int32_t coordinate(double value) { return int32_t(std::floor(16384.0 * value + 0.5)); }

const unsigned kOuter12[12] = {0x0, 0x1, 0x5, 0x7, 0x3, 0xB, 0x9, 0x8, 0xA, 0x2, 0x6, 0x4};
const unsigned kInner4[4] = {0xC, 0xD, 0xF, 0xE};
const int kLags[5] = {1, 2, 4, 8, 16};

// round(2^32 / 12)
constexpr int64_t kThirtyDegrees = 357913941;

}  // namespace

std::vector<std::pair<int32_t, int32_t>> class_points(unsigned cls, const std::array<int32_t, 2>& r16,
                                                      const std::array<int32_t, 3>& r32) {
    std::vector<std::pair<int32_t, int32_t>> points;
    switch (cls) {
        case kBpsk:
            points = {{16384, 0}, {-16384, 0}};
            break;
        case kQpsk:
            points.resize(4);
            for (unsigned label = 0; label < 4; ++label)
                points[label] = {(label & 2) ? -11585 : 11585, (label & 1) ? -11585 : 11585};
            break;
        case k8psk:
            points.resize(8);
            for (unsigned m = 0; m < 8; ++m) {
                const unsigned label = m ^ (m >> 1);
                if (m % 2) {
                    points[label] = {(m == 1 || m == 7) ? 11585 : -11585, (m == 1 || m == 3) ? 11585 : -11585};
                } else {
                    const double angle = 2.0 * M_PI * m / 8.0;
                    points[label] = {coordinate(std::round(std::cos(angle))), coordinate(std::round(std::sin(angle)))};
                }
            }
            break;
        case k16qam:
        case k64qam: {
            const unsigned bits = cls == k16qam ? 2 : 3;
            const unsigned levels = 1u << bits;
            const double scale = cls == k16qam ? std::sqrt(10.0) : std::sqrt(42.0);
            points.resize(levels * levels);
            for (unsigned i = 0; i < levels; ++i)
                for (unsigned q = 0; q < levels; ++q)
                    points[((i ^ (i >> 1)) << bits) | (q ^ (q >> 1))] = {
                        coordinate((2.0 * i - levels + 1) / scale), coordinate((2.0 * q - levels + 1) / scale)};
            break;
        }
        case k16apsk:
            points.resize(16);
            for (unsigned m = 0; m < 4; ++m) points[kInner4[m]] = ring_point(r16[0], 45.0 + 90.0 * m);
            for (unsigned m = 0; m < 12; ++m) points[kOuter12[m]] = ring_point(r16[1], 15.0 + 30.0 * m);
            break;
        case k32apsk:
            points.resize(32);
            for (unsigned m = 0; m < 4; ++m) points[0x10 | kInner4[m]] = ring_point(r32[0], 45.0 + 90.0 * m);
            for (unsigned m = 0; m < 12; ++m) points[0x10 | kOuter12[m]] = ring_point(r32[1], 15.0 + 30.0 * m);
            for (unsigned m = 0; m < 16; ++m) points[m ^ (m >> 1)] = ring_point(r32[2], 22.5 * m);
            break;
        default:
            break;
    }
    return points;
}

unsigned slice(const std::vector<std::pair<int32_t, int32_t>>& points, int32_t re, int32_t im) {
    unsigned best = 0;
    int64_t best_distance = 0;
    for (unsigned i = 0; i < points.size(); ++i) {
        const int64_t s_re = points[i].first;
        const int64_t s_im = points[i].second;
        const int64_t distance = s_re * s_re + s_im * s_im - 2 * (int64_t(re) * s_re + int64_t(im) * s_im);
        if (i == 0 || distance < best_distance) {
            best = i;
            best_distance = distance;
        }
    }
    return best;
}

// 16-bit angle, 2^16 per turn, with 18-bit i and q
int32_t cordic_angle(int64_t re, int64_t im) {
    static const std::array<int32_t, 14> table = [] {
        std::array<int32_t, 14> values{};
        for (int i = 0; i < 14; ++i) values[i] = int32_t(std::floor(65536.0 * std::atan(std::ldexp(1.0, -i)) / (2.0 * M_PI) + 0.5));
        return values;
    }();
    int64_t x = re;
    int64_t y = im;
    int64_t angle = 0;
    if (x < 0) {
        x = -x;
        y = -y;
        angle = 32768;
    }
    for (int i = 0; i < 14; ++i) {
        const int64_t dx = y >> i;
        const int64_t dy = x >> i;
        if (y >= 0) {
            x = wrap(x + dx, 18);
            y = wrap(y - dy, 18);
            angle += table[i];
        } else {
            x = wrap(x - dx, 18);
            y = wrap(y + dy, 18);
            angle -= table[i];
        }
    }
    return int32_t(angle & 0xFFFF);
}

int64_t noise_coefficient(unsigned bank, int lag) {
    const auto& g = tkd_tim::rrc_taps(bank);
    int64_t sum = 0;
    for (int i = 0; i + 2 * lag < tkd_tim::kTaps; ++i) sum += int64_t(g[i]) * g[i + 2 * lag];
    return rnd(sum, 14);
}

void Model::reset() {
    for (auto& lane : lanes_) lane = Lane();
    gains.clear();
    for (auto& list : omega_loaded) list.clear();
    for (auto& list : lag_loaded) list.clear();
}

void Model::start(Lane& lane, unsigned epoch, const LaneSettings& port, const Globals& globals) {
    lane = Lane();
    lane.valid = true;
    lane.epoch = epoch;
    lane.latched = globals;
    lane.bank = port.bank;
    lane.r16 = unsigned_radii(port.r16);
    lane.r32 = unsigned_radii(port.r32);
    lane.taps_re[5] = int64_t(3) << 28;
}

void Model::apply_updates(Lane& lane, uint64_t k) {
    while (!lane.pending.empty() && lane.pending.front().symbol + kUpdateDelay <= k) {
        const Pending& update = lane.pending.front();
        const unsigned shift = lane.mode == kRun ? lane.latched.lms_shift : lane.latched.cma_shift;
        for (int n = 0; n < kTaps; ++n) {
            const int64_t index = int64_t(2 * update.symbol + 5) - n;
            const int64_t z_re = index >= 0 ? lane.history_re[std::size_t(index)] : 0;
            const int64_t z_im = index >= 0 ? lane.history_im[std::size_t(index)] : 0;
            const int64_t p_re = int64_t(update.err_re) * z_re + int64_t(update.err_im) * z_im;
            const int64_t p_im = int64_t(update.err_im) * z_re - int64_t(update.err_re) * z_im;
            lane.taps_re[n] = sat(lane.taps_re[n] + rnd(p_re, int(shift) + 1), 32);
            lane.taps_im[n] = sat(lane.taps_im[n] + rnd(p_im, int(shift) + 1), 32);
        }
        lane.pending.pop_front();
    }
}

// theta(k) = phi(k - 15), with the loop advanced from errors that are at least 16 symbols old
uint32_t Model::theta_for(Lane& lane, uint64_t k) {
    if (k < lane.loop_base + kPhaseDelay) return lane.phi_start;
    const uint64_t target = k - kPhaseDelay;
    while (lane.loop_index < target) {
        int64_t e = 0;
        for (const Pending& entry : lane.pending_phase)
            if (entry.symbol == lane.loop_index) e = entry.phase_error;
        const int64_t phase_step = int64_t(lane.latched.kpc) * e;
        const int64_t freq_step = int64_t(lane.latched.kic) * e;
        if (lane.mode == kHold) {
            lane.phi = uint32_t(int64_t(lane.phi) + rnd(lane.omega_mean, 4));
        } else {
            // the start correction takes the place of the proportional term at its step
            const bool correct = lane.start_armed && lane.loop_index == lane.start_index;
            if (correct) lane.start_armed = false;
            lane.phi = uint32_t(int64_t(lane.phi) + rnd(lane.omega, 4) + (correct ? lane.start_correction : phase_step));
            lane.omega_mean += (lane.omega - lane.omega_mean) >> kMeanShift;
            lane.omega = sat(lane.omega + freq_step, 32);
        }
        ++lane.loop_index;
        while (!lane.pending_phase.empty() && lane.pending_phase.front().symbol < lane.loop_index)
            lane.pending_phase.pop_front();
    }
    return lane.phi;
}

// lag products of the fourth power at lags 1, 4, 16, 64, 256 and 512, and of the eighth power as their squares
void Model::lag_accumulate(Lane& lane, int32_t d_re, int32_t d_im) {
    const uint32_t j = lane.block_count;
    const int64_t r2_re = sat(rnd(int64_t(d_re) * d_re - int64_t(d_im) * d_im, 16), 16);
    const int64_t r2_im = sat(rnd(2 * int64_t(d_re) * d_im, 16), 16);
    const int64_t r4_re = sat(rnd(r2_re * r2_re - r2_im * r2_im, 14), 16);
    const int64_t r4_im = sat(rnd(2 * r2_re * r2_im, 14), 16);
    if (j >= kBlockCountMax) return;

    for (int l = 0; l < kLagCount; ++l) {
        const uint32_t lag = 1u << kLagLog2[l];
        if (j < lag) continue;
        const auto& earlier = lane.lag_r4[(j - lag) % kLagHistory];
        const int64_t x = sat(rnd(r4_re * earlier.first + r4_im * earlier.second, 12), 16);
        const int64_t y = sat(rnd(r4_im * earlier.first - r4_re * earlier.second, 12), 16);
        lane.lag_re[0][l] += x;
        lane.lag_im[0][l] += y;
        lane.lag_re[1][l] += sat(rnd(x * x - y * y, 8), 16);
        lane.lag_im[1][l] += sat(rnd(2 * x * y, 8), 16);
    }
    lane.lag_r4[j % kLagHistory] = {int32_t(r4_re), int32_t(r4_im)};
}

void Model::apsk_accumulate(Lane& lane, int32_t y_re, int32_t y_im, int64_t q, int32_t d_re, int32_t d_im) {
    lag_accumulate(lane, d_re, d_im);
    int64_t p_re = d_re;
    int64_t p_im = d_im;
    int64_t fourth_re = 0;
    int64_t fourth_im = 0;
    const uint32_t index = lane.block_count;
    for (int power = 0; power < 3; ++power) {
        const int64_t next_re = sat(rnd(p_re * p_re - p_im * p_im, 15), 16);
        const int64_t next_im = sat(rnd(2 * p_re * p_im, 15), 16);
        p_re = next_re;
        p_im = next_im;
        if (power == 1) {
            fourth_re = p_re;
            fourth_im = p_im;
        }
        lane.power_re[power] = lane.power_re[power] - (lane.power_re[power] >> 8) + p_re;
        lane.power_im[power] = lane.power_im[power] - (lane.power_im[power] >> 8) + p_im;
        if (index < 2 * kHalf) {
            const int half = index < kHalf ? 0 : 1;
            lane.half_re[half][power] += p_re;
            lane.half_im[half][power] += p_im;
        }
    }
    if (lane.block_count < kBlockCountMax) ++lane.block_count;

    // inner rings below their gates, the recent sum restarting from the window sum at every new window
    const bool roll = index >= kInnerWindow && index % kInnerWindow == 0;
    const std::array<bool, 2> inner = {q < lane.gate12, q < lane.gate_inner32};
    for (int o = 0; o < 2; ++o) {
        const int64_t term_re = inner[o] ? fourth_re : 0;
        const int64_t term_im = inner[o] ? fourth_im : 0;
        const int64_t base_re = roll ? lane.inner_window_re[o] : lane.inner_recent_re[o];
        const int64_t base_im = roll ? lane.inner_window_im[o] : lane.inner_recent_im[o];
        lane.inner_recent_re[o] = wrap(base_re + term_re, 27);
        lane.inner_recent_im[o] = wrap(base_im + term_im, 27);
        lane.inner_window_re[o] = wrap((roll ? 0 : lane.inner_window_re[o]) + term_re, 26);
        lane.inner_window_im[o] = wrap((roll ? 0 : lane.inner_window_im[o]) + term_im, 26);
    }

    const int32_t angle = cordic_angle(y_re, y_im);
    const std::array<bool, 2> gate = {q >= lane.gate12, q >= lane.gate16};
    const int orders[2] = {12, 16};
    for (int o = 0; o < 2; ++o) {
        if (!gate[o]) continue;
        for (int l = 0; l < 5; ++l) {
            const std::size_t back = std::size_t(kLags[l]);
            if (back > lane.angles.size()) continue;
            const auto& earlier = lane.angles[lane.angles.size() - back];
            if (!earlier.second[o]) continue;
            const uint32_t b = uint32_t(orders[o] * (angle - earlier.first)) & 0xFFFFu;
            int32_t c = 0;
            int32_t s = 0;
            tkd_tim::cos_sin(b << 16, c, s);
            lane.acc_re[o][l] = wrap(lane.acc_re[o][l] + (c >> 4), 28);
            lane.acc_im[o][l] = wrap(lane.acc_im[o][l] + (s >> 4), 28);
        }
    }
    lane.angles.push_back({angle, gate});
    if (lane.angles.size() > 16) lane.angles.pop_front();
}

int64_t Model::apsk_estimate(const Lane& lane, unsigned cls) const {
    const int o = cls == k16apsk ? 0 : 1;
    const int64_t order = cls == k16apsk ? 12 : 16;
    int64_t w = 0;
    for (int l = 0; l < 5; ++l) {
        int64_t a_re = lane.acc_re[o][l];
        int64_t a_im = lane.acc_im[o][l];
        while (a_re < -32768 || a_re > 32767 || a_im < -32768 || a_im > 32767) {
            a_re >>= 1;
            a_im >>= 1;
        }
        const int64_t v = cordic_angle(a_re, a_im);
        const int64_t p = (order * kLags[l] * w) >> 20;
        const int64_t d = wrap(v - p, 16);
        if (order == 16) {
            w += d * (int64_t(1) << (16 - l));
        } else {
            w += l == 0 ? d * 87381 : rnd(d * 87381, l);
        }
    }
    return w;
}

namespace {

int power_of(unsigned cls) {
    if (cls == kBpsk) return 0;
    if (cls == kQpsk || cls == k16qam || cls == k64qam) return 1;
    if (cls == k8psk) return 2;
    return -1;
}

int32_t sum_angle(int64_t re, int64_t im) {
    while (re < -32768 || re > 32767 || im < -32768 || im > 32767) {
        re >>= 1;
        im >>= 1;
    }
    return cordic_angle(re, im);
}

}  // namespace

// angle of the M-th power over the second half of the block minus that over the first, 2^-16 turns
static int32_t half_delta(const Lane& lane, int power) {
    const int32_t first = sum_angle(lane.half_re[0][power], lane.half_im[0][power]);
    const int32_t second = sum_angle(lane.half_re[1][power], lane.half_im[1][power]);
    return int32_t(wrap(second - first, 16));
}

uint32_t Model::block_phase(const Lane& lane, unsigned cls) const {
    const int power = power_of(cls);
    if (power < 0) return 0;

    // the recent sum gives the phase 255 symbols before the block end, taken on 271 symbols to symbol k0 + 15
    const int64_t recent = sum_angle(lane.power_re[power], lane.power_im[power]);
    const uint32_t v = uint32_t(recent + rnd(int64_t(half_delta(lane, power)) * 271, 9)) & 0xFFFFu;
    if (power == 0) return v << 15;
    if (power == 1) return ((v - 32768u) & 0xFFFFu) << 14;
    return v << 13;
}

// angle of the inner ring's fourth power over the last one or two windows, less the half turn of -r1^4
uint32_t Model::inner_phase(const Lane& lane, unsigned cls) const {
    const int o = cls == k16apsk ? 0 : 1;
    const uint32_t v = uint32_t(sum_angle(lane.inner_recent_re[o], lane.inner_recent_im[o]));
    return ((v - 32768u) & 0xFFFFu) << 14;
}

// Unit vectors of the M-th power of each ring of the derotated symbols over the check window after an APSK
// decision, gated at unit energy because the taps carry the decision gain. The angle of y' is that of y less
// the derotation phase.
void Model::start_check(Lane& lane, unsigned n, int32_t y_re, int32_t y_im, uint32_t theta, int64_t q) {
    if (lane.mode != kRun || (lane.cls != k16apsk && lane.cls != k32apsk)) return;
    const bool apsk16 = lane.cls == k16apsk;
    const bool first = n >= kStartFirst[0] && n < kStartFirst[1];
    const bool second = n >= kStartSecond[0] && n < kStartSecond[1];
    const bool repeat = n >= kStartRepeat[0] && n < kStartRepeat[1];
    if (!first && !second && !repeat) return;
    if (n == kStartFirst[0] || n == kStartSecond[0] || n == kStartRepeat[0]) {
        lane.start_re.fill(0);
        lane.start_im.fill(0);
    }

    // ring and order of the symbol
    const int64_t r1 = apsk16 ? lane.r16[0] : lane.r32[0];
    const int64_t r2 = apsk16 ? lane.r16[1] : lane.r32[1];
    const int64_t r3 = apsk16 ? 0 : lane.r32[2];
    const int64_t gate1 = rnd((r1 + r2) * (r1 + r2), 16);
    const int64_t gate2 = rnd((r2 + r3) * (r2 + r3), 16);
    int ring = 2;
    uint32_t order = apsk16 ? 12 : 16;
    if (q < gate1) {
        ring = 0;
        order = 4;
    } else if (!apsk16 && q < gate2) {
        ring = 1;
        order = 12;
    }
    const uint32_t angle = uint32_t(cordic_angle(y_re, y_im) - rnd(int64_t(theta), 16)) & 0xFFFFu;
    int32_t c = 0;
    int32_t s = 0;
    tkd_tim::cos_sin(((order * angle) & 0xFFFFu) << 16, c, s);
    lane.start_re[ring] = wrap(lane.start_re[ring] + (c >> 4), 24);
    lane.start_im[ring] = wrap(lane.start_im[ring] + (s >> 4), 24);
    if (n != kStartFirst[1] - 1 && n != kStartSecond[1] - 1 && n != kStartRepeat[1] - 1) return;

    // the outer ring on its own, the inner and middle rings with one common shift
    int64_t o_re = lane.start_re[2];
    int64_t o_im = lane.start_im[2];
    while (o_re < -32768 || o_re > 32767 || o_im < -32768 || o_im > 32767) {
        o_re >>= 1;
        o_im >>= 1;
    }
    int64_t i_re = lane.start_re[0];
    int64_t i_im = lane.start_im[0];
    int64_t j_re = lane.start_re[1];
    int64_t j_im = lane.start_im[1];
    auto wide = [](int64_t v) { return v < -32768 || v > 32767; };
    while (wide(i_re) || wide(i_im) || wide(j_re) || wide(j_im)) {
        i_re >>= 1;
        i_im >>= 1;
        j_re >>= 1;
        j_im >>= 1;
    }

    // fine phase delta of the outer ring removed from the inner ring, and for 32APSK the conjugate of the
    // middle ring added
    const int64_t phi = cordic_angle(o_re, o_im);
    int64_t re = 0;
    int64_t im = 0;
    int32_t u = 0;
    int32_t v = 0;
    if (apsk16) {
        const int64_t e = wrap(phi - 32768, 16);
        const int64_t t4 = rnd(e * 21845, 16);
        tkd_tim::rotate(int32_t(i_re), int32_t(i_im), uint32_t((32768 + t4) & 0xFFFF) << 16, 1, u, v);
        re = u;
        im = v;
    } else {
        const int64_t e = wrap(phi, 16);
        const int64_t t4 = rnd(e, 2);
        const int64_t t12 = rnd(3 * e, 2);
        int32_t w_re = 0;
        int32_t w_im = 0;
        tkd_tim::rotate(int32_t(j_re), int32_t(j_im), uint32_t((32768 + t12) & 0xFFFF) << 16, 1, w_re, w_im);
        tkd_tim::rotate(int32_t(i_re), int32_t(i_im), uint32_t((32768 + t4) & 0xFFFF) << 16, 1, u, v);
        re = int64_t(u) + w_re;
        im = int64_t(v) - w_im;
    }

    // The sector gives the outer point the loop settled on, as a multiple of the outer point spacing (30 or
    // 22.5 degrees) within the quarter turn. After a repeated window the lane is normally locked, so its
    // sector of no correction spans three quarters of the spacing instead of half.
    const bool repeated = n == kStartRepeat[1] - 1;
    const int64_t mag_re = re < 0 ? -re : re;
    const int64_t mag_im = im < 0 ? -im : im;
    int steps = 0;
    if (apsk16) {
        const bool locked = repeated ? re > 0 : 4 * mag_im < 7 * re;
        if (!locked) steps = im >= 0 ? 1 : -1;
        lane.start_correction = steps * kThirtyDegrees;
    } else {
        const bool locked = repeated ? 2 * mag_im < 5 * re : re > mag_im;
        if (locked) steps = 0;
        else if (im > mag_re) steps = 1;
        else if (-im > mag_re) steps = -1;
        else steps = 2;
        lane.start_correction = steps * (int64_t(1) << 28);
    }
}

int64_t Model::block_omega(const Lane& lane, unsigned cls) const {
    const int power = power_of(cls);
    if (power < 0) return 0;
    return int64_t(half_delta(lane, power)) * (int64_t(1) << (10 - power));
}

// Each lag predicts the angle of the next to within half a turn. w is in 2^-36 cycles per symbol and always a
// multiple of 2^s, so the shift that forms the prediction is exact.
int64_t Model::lag_frequency(const Lane& lane, unsigned cls) const {
    const int order = cls == k8psk ? 1 : 0;
    const int m = order ? 3 : 2;
    int64_t w = 0;
    for (int l = 0; l < kLagCount; ++l) {
        const int s = 20 - m - kLagLog2[l];
        const int64_t v = sum_angle(lane.lag_re[order][l], lane.lag_im[order][l]);
        const int64_t p = (w >> s) & 0xFFFF;
        const int64_t d = wrap(v - p, 16);
        w += d * (int64_t(1) << s);
    }
    return sat(w, 32);
}

void Model::block_start(Lane& lane, unsigned lane_index, const LaneSettings& port, int shift) {
    lane.mode = kHold;
    lane.pending.clear();
    lane.pending_phase.clear();
    lane.r16 = unsigned_radii(port.r16);
    lane.r32 = unsigned_radii(port.r32);

    // noise gain of the held taps, raised by 4^s for the level shift of tkd_tim
    std::array<int64_t, kTaps> f_re{};
    std::array<int64_t, kTaps> f_im{};
    for (int n = 0; n < kTaps; ++n) {
        f_re[n] = trn(lane.taps_re[n], 16);
        f_im[n] = trn(lane.taps_im[n], 16);
    }
    int64_t total = 0;
    for (int l = 0; l < kTaps; ++l) {
        int64_t s = 0;
        for (int m = 0; m + l < kTaps; ++m) s += f_re[m] * f_re[m + l] + f_im[m] * f_im[m + l];
        total += (l == 0 ? 1 : 2) * noise_coefficient(lane.bank, l) * s;
    }
    int bits = 0;
    for (int64_t value = total > 0 ? total : 0; value; value >>= 1) ++bits;
    const int exp = bits > 16 ? bits - 16 : 0;
    const int scaled = exp + 2 * shift;
    NoiseGain gain;
    gain.lane = lane_index;
    gain.epoch = lane.epoch;
    gain.mant = total > 0 ? unsigned(((total >> exp) >> (scaled < 0 ? -scaled : 0)) & 0xFFFF) : 0;
    gain.exp = total >= 0 ? unsigned(scaled > 0 ? scaled : 0) : 0;
    gains.push_back(gain);

    // apsk gates from the last complete power window
    const int64_t power = lane.last_window >> 8;
    const int64_t inner16 = int64_t(lane.r16[0]) + lane.r16[1];
    const int64_t outer32 = int64_t(lane.r32[1]) + lane.r32[2];
    lane.gate12 = rnd(power * rnd(inner16 * inner16, 16), 14);
    lane.gate16 = rnd(power * rnd(outer32 * outer32, 16), 14);
    const int64_t inner32 = int64_t(lane.r32[0]) + lane.r32[1];
    lane.gate_inner32 = rnd(power * rnd(inner32 * inner32, 16), 14);
    lane.angles.clear();
    for (auto& order : lane.acc_re) order.fill(0);
    for (auto& order : lane.acc_im) order.fill(0);
    lane.power_re.fill(0);
    lane.power_im.fill(0);
    lane.block_count = 0;
    for (auto& half : lane.half_re) half.fill(0);
    for (auto& half : lane.half_im) half.fill(0);
    lane.inner_window_re.fill(0);
    lane.inner_window_im.fill(0);
    lane.inner_recent_re.fill(0);
    lane.inner_recent_im.fill(0);
    for (auto& order : lane.lag_re) order.fill(0);
    for (auto& order : lane.lag_im) order.fill(0);
}

void Model::decide(Lane& lane, unsigned lane_index, unsigned gain) {
    for (int n = 0; n < kTaps; ++n) {
        const int64_t f_re = sat(rnd(trn(lane.taps_re[n], 16) * int64_t(gain), 14), 16);
        const int64_t f_im = sat(rnd(trn(lane.taps_im[n], 16) * int64_t(gain), 14), 16);
        lane.taps_re[n] = f_re * 65536;
        lane.taps_im[n] = f_im * 65536;
    }
    // phase and frequency of the held loop carried on to symbol k0 + 15
    uint32_t held_phi = 0;
    int64_t held_omega = 0;
    if (!lane.acq_flag) {
        held_phi = theta_for(lane, lane.symbols + kPhaseDelay);
        held_omega = lane.omega_mean;
    }

    lane.pending.clear();
    lane.pending_phase.clear();
    lane.loop_index = lane.symbols;
    lane.loop_base = lane.symbols;
    if (lane.cls == k16apsk || lane.cls == k32apsk) {
        lane.phi_start = held_phi + inner_phase(lane, lane.cls);
        lane.omega = sat(apsk_estimate(lane, lane.cls), 32);
    } else if (power_of(lane.cls) >= 0) {
        // a far lag frequency, beyond half the range of h, takes the place of h
        const int64_t lag = lag_frequency(lane, lane.cls);
        const int64_t threshold = int64_t(1) << (lane.cls == kBpsk ? 24 : lane.cls == k8psk ? 22 : 23);
        const bool far = lane.block_count >= kLagBlockMin && (lag >= threshold || lag <= -threshold);
        lane.phi_start = held_phi + block_phase(lane, lane.cls);
        lane.omega = sat(held_omega + (far ? lag : block_omega(lane, lane.cls)), 32);
        lag_loaded[lane_index].push_back({lag, far});
    } else {
        lane.phi_start = 0;
        lane.omega = 0;
    }
    lane.phi = lane.phi_start;
    lane.omega_mean = lane.omega;
    lane.run_count = 0;
    lane.start_armed = false;
    omega_loaded[lane_index].push_back(lane.omega);
    const bool run = lane.cls >= kBpsk && lane.cls <= k64qam;
    lane.mode = run ? kRun : kAcq;
    lane.acq_flag = !run;
    lane.first_after_decision = run;
}

void Model::symbol(Lane& lane, uint64_t k, Symbol& out) {
    apply_updates(lane, k);

    // symbols since the decision, and the loop step that takes the start correction
    const unsigned n = lane.run_count;
    lane.run_count = n + 1 == kRunCountWrap ? kStartApplyLater : n + 1;
    const bool apsk_run = lane.mode == kRun && (lane.cls == k16apsk || lane.cls == k32apsk);
    if (apsk_run && (n == kStartApply || n == kStartApplyLater)) {
        lane.start_armed = true;
        lane.start_index = k - kUpdateDelay;
    }

    // equalizer
    int64_t sum_re = 0;
    int64_t sum_im = 0;
    for (int n = 0; n < kTaps; ++n) {
        const int64_t index = int64_t(2 * k + 5) - n;
        const int64_t z_re = index >= 0 ? lane.history_re[std::size_t(index)] : 0;
        const int64_t z_im = index >= 0 ? lane.history_im[std::size_t(index)] : 0;
        const int64_t f_re = trn(lane.taps_re[n], 16);
        const int64_t f_im = trn(lane.taps_im[n], 16);
        sum_re += f_re * z_re - f_im * z_im;
        sum_im += f_re * z_im + f_im * z_re;
    }
    const int32_t y_re = int32_t(sat(rnd(sum_re, 13), 16));
    const int32_t y_im = int32_t(sat(rnd(sum_im, 13), 16));
    const int64_t q = rnd(int64_t(y_re) * y_re + int64_t(y_im) * y_im, 14);

    // derotation
    const uint32_t theta = lane.acq_flag ? 0 : theta_for(lane, k);
    int32_t d_re = 0;
    int32_t d_im = 0;
    tkd_tim::rotate(y_re, y_im, theta, 1, d_re, d_im);

    // slicer
    unsigned label = 0;
    int32_t s_re = 0;
    int32_t s_im = 0;
    if (!lane.acq_flag) {
        const auto points = class_points(lane.cls, lane.r16, lane.r32);
        if (!points.empty()) {
            label = slice(points, d_re, d_im);
            s_re = points[label].first;
            s_im = points[label].second;
        }
    }

    // errors, discarded in hold
    if (lane.mode == kAcq) {
        const int64_t w = sat(16384 - q, 16);
        Pending update;
        update.symbol = k;
        update.err_re = int32_t(sat(rnd(int64_t(y_re) * w, 14), 16));
        update.err_im = int32_t(sat(rnd(int64_t(y_im) * w, 14), 16));
        lane.pending.push_back(update);
    } else if (lane.mode == kRun) {
        const int32_t x_re = int32_t(sat(int64_t(s_re) - d_re, 16));
        const int32_t x_im = int32_t(sat(int64_t(s_im) - d_im, 16));
        Pending update;
        update.symbol = k;
        tkd_tim::rotate(x_re, x_im, theta, -1, update.err_re, update.err_im);
        lane.pending.push_back(update);
        int64_t e = sat(rnd(int64_t(d_im) * s_re - int64_t(d_re) * s_im, 14), 16);
        if (lane.first_after_decision) e = 0;
        Pending phase;
        phase.symbol = k;
        phase.phase_error = e;
        lane.pending_phase.push_back(phase);
    }
    lane.first_after_decision = false;

    // apsk power windows, block accumulation and start check
    if (lane.mode == kHold) apsk_accumulate(lane, y_re, y_im, q, d_re, d_im);
    start_check(lane, n, y_re, y_im, theta, q);
    lane.window_sum += q;
    if (k % kWindow == kWindow - 1) {
        lane.last_window = lane.window_sum;
        lane.window_sum = 0;
    }

    out.re = int16_t(d_re);
    out.im = int16_t(d_im);
    out.dec = label;
}

bool Model::token(const HalfToken& in, const LaneSettings& port, const Globals& globals, Symbol& out) {
    if (in.lane >= kLanes || in.epoch != port.epoch) return false;
    Lane& lane = lanes_[in.lane];
    if (!lane.valid || lane.epoch != in.epoch) start(lane, in.epoch, port, globals);

    // the first token after a boundary latches the settings, and after a block it is the class decision
    if (lane.latch_next) {
        lane.cls = port.cls;
        lane.bank = port.bank;
        lane.latched = globals;
        if (lane.decision_next) decide(lane, in.lane, port.gain);
        lane.latch_next = false;
        lane.decision_next = false;
    }

    if ((in.flags & kFlagBlock) && lane.mode != kHold) block_start(lane, in.lane, port, in.shift);

    out = Symbol();
    out.seq = in.seq;
    out.epoch = in.epoch;
    out.lane = in.lane;
    out.flags = in.flags & (kFlagBoundary | kFlagBlock);
    bool have = false;
    if (!(in.flags & kFlagMark)) {
        lane.history_re.push_back(in.re);
        lane.history_im.push_back(in.im);
        const uint64_t t = lane.halves++;
        if (t >= 5 && (t - 5) % 2 == 0) {
            symbol(lane, lane.symbols++, out);
            have = true;
        }
    }
    out.cls = lane.cls;
    if (lane.acq_flag) out.flags |= kFlagAcq;
    if (!have) out.flags |= kFlagMark;

    if (in.flags & kFlagBoundary) {
        lane.latch_next = true;
        lane.decision_next = lane.mode == kHold;
    }
    return have || (in.flags & (kFlagBoundary | kFlagBlock));
}

}  // namespace tkd_car
