#include "tkd_cyc_model.h"

#include <algorithm>
#include <cmath>

namespace tkd_cyc {

namespace {

int64_t rnd(int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; }

int64_t sat16(int64_t value) { return std::min<int64_t>(32767, std::max<int64_t>(-32768, value)); }

bool fits16(int64_t value) { return value >= -32768 && value <= 32767; }

// least n with -2^n <= value < 2^n
int signed_bits(int64_t value) { return tkd_bitlen(uint64_t(value < 0 ? ~value : value)); }

uint64_t power(const TkdComplex& bin) { return uint64_t(bin.re * bin.re + bin.im * bin.im); }

TkdComplex square(const TkdComplex& value, int shift) {
    return {sat16(rnd(value.re * value.re - value.im * value.im, shift)), sat16(rnd(2 * value.re * value.im, shift))};
}

// bins at which the tilt of the rate search steps up by one octave, from tkd_float_cyc.py tilt
const int64_t kTiltBins[6] = {2028, 2952, 3416, 3664, 3828, 3964};

int tilt(int64_t bin) {
    int octaves = 0;
    for (const int64_t step : kTiltBins) octaves += bin >= step;
    return octaves;
}

// padding correction G per clen code
const TkdBfp kCorrection[3] = {{29082, -13}, {20356, -13}, {16384, -14}};

// fraction of a bin in Q.19 from the peak and its neighbours, clamped to half a bin
int interpolate(const TkdComplex& xm, const TkdComplex& x0, const TkdComplex& xp, unsigned clen) {
    const TkdComplex d = {2 * x0.re - xm.re - xp.re, 2 * x0.im - xm.im - xp.im};
    const TkdComplex u = {xm.re - xp.re, xm.im - xp.im};
    const TkdBfp num = tkd_bfp_norm(u.re * d.re + u.im * d.im, 0);
    const TkdBfp den = tkd_bfp_norm(d.re * d.re + d.im * d.im, 0);
    int64_t fraction = 0;
    if (den.m > 0) {
        const TkdBfp delta = tkd_bfp_mul(tkd_bfp_mul(num, tkd_bfp_rec(den)), kCorrection[std::min(2u, clen)]);
        const int64_t shift_q19 = int64_t(delta.e) + 19;
        if (shift_q19 >= 0) fraction = shift_q19 > 40 ? (delta.m < 0 ? -(int64_t(1) << 40) : (int64_t(1) << 40))
                                                        : int64_t(delta.m) << shift_q19;
        else fraction = -shift_q19 >= 63 ? (delta.m < 0 ? -1 : 0) : (int64_t(delta.m) >> -shift_q19);
    }
    return int(std::min<int64_t>(1 << 18, std::max<int64_t>(-(1 << 18), fraction)));
}

Line search_line(const std::vector<TkdComplex>& spectrum, int order, int angle, int64_t half_width, unsigned clen) {
    const int64_t centre = (int64_t(order) * angle) >> 3;
    const int64_t first = centre - half_width;
    auto at = [&](int64_t j) -> const TkdComplex& { return spectrum[size_t(((j % kPoints) + kPoints) % kPoints)]; };
    Line line;
    line.bin = first;
    for (int64_t j = first; j <= centre + half_width; ++j) {
        const uint64_t p = power(at(j));
        if (p > line.peak) {
            line.peak = p;
            line.bin = j;
        }
        line.sum += p;
        ++line.count;
    }
    line.key = line.bin - first;
    line.quality = line.peak == 0 ? 0 : tkd_log2_q6(line.peak) - tkd_log2_q6(line.sum) + tkd_log2_q6(line.count);

    // the line store keeps the better bin of each pair j, j + 4096 in the window
    auto held = [&](int64_t key) {
        if (key < 0 || key > 2 * half_width) return false;
        const int64_t other_key = (key + kPoints / 2) % kPoints;
        if (other_key > 2 * half_width) return true;
        const uint64_t p = power(at(first + key));
        const uint64_t q = power(at(first + other_key));
        return p > q || (p == q && key < other_key);
    };
    if (held(line.key - 1) && held(line.key + 1)) {
        line.interpolated = true;
        line.fraction = interpolate(at(line.bin - 1), at(line.bin), at(line.bin + 1), clen);
    }
    return line;
}

// offset word of a line of x^n, n = 2 << shift
uint32_t line_offset(const Line& line, int shift) {
    return uint32_t((uint64_t(line.bin) << (19 - shift)) + uint64_t(int64_t(line.fraction) >> shift));
}

}  // namespace

const std::array<int, kTaps>& halfband_taps() {
    static const std::array<int, kTaps> taps = {-238, 0, 451, 0, -871, 0, 1610, 0, -3195, 0, 10435, 16384,
                                                10435, 0, -3195, 0, 1610, 0, -871, 0, 451, 0, -238};
    return taps;
}

int cordic_angle(int64_t re, int64_t im) {
    static const std::array<int, 14> table = [] {
        std::array<int, 14> t{};
        for (int i = 0; i < 14; ++i) t[i] = int(std::lround(65536.0 * std::atan(std::ldexp(1.0, -i)) / (2.0 * M_PI)));
        return t;
    }();
    int64_t x = re;
    int64_t y = im;
    int angle = 0;
    if (x < 0) {
        x = -x;
        y = -y;
        angle = 32768;
    }
    for (int i = 0; i < 14; ++i) {
        const int64_t dx = y >> i;
        const int64_t dy = x >> i;
        if (y >= 0) {
            x += dx;
            y -= dy;
            angle += table[i];
        } else {
            x -= dx;
            y += dy;
            angle -= table[i];
        }
    }
    return int(int16_t(uint16_t(angle & 0xFFFF)));
}

Result analyse(const std::vector<Sample>& capture, const Job& job) {
    const int length = int(job.samples());
    Result result;
    result.lane = job.lane;
    result.epoch = job.epoch;

    // prefilter
    const auto& taps = halfband_taps();
    std::vector<TkdComplex> filtered(kPoints);
    for (int n = 0; n < length; ++n) {
        int64_t re = 0;
        int64_t im = 0;
        for (int i = 0; i < kTaps; ++i) {
            const int index = n + 11 - i;
            if (index < 0 || index >= length) continue;
            re += int64_t(taps[i]) * capture[index].re;
            im += int64_t(taps[i]) * capture[index].im;
        }
        filtered[n] = {sat16(rnd(re, 15)), sat16(rnd(im, 15))};
    }

    // pass 1 exponent from the widest part of the first samples
    int widest = 0;
    for (int n = 0; n < kLevelSamples; ++n) {
        widest = std::max(widest, signed_bits(filtered[n].re));
        widest = std::max(widest, signed_bits(filtered[n].im));
    }
    result.first_shift = std::min(7, std::max(0, 13 - widest));

    // pass 1 powers
    std::vector<TkdComplex> magnitude(kPoints), squared(kPoints);
    uint64_t total = 0;
    for (int n = 0; n < length; ++n) {
        const TkdComplex v = {sat16(filtered[n].re << result.first_shift), sat16(filtered[n].im << result.first_shift)};
        magnitude[n] = {sat16(rnd(v.re * v.re + v.im * v.im, 15)), 0};
        squared[n] = {sat16(rnd(v.re * v.re - v.im * v.im, 15)), sat16(rnd(2 * v.re * v.im, 15))};
        total += uint64_t(magnitude[n].re);
    }

    // pass 2 powers, the level of pass 1 taken back by its exponent
    const int level = tkd_bitlen(total) - tkd_bitlen(uint64_t(length)) + 1;
    result.block_shift = std::min(7, std::max(0, ((13 - level) >> 1) + result.first_shift));
    std::vector<TkdComplex> fourth(kPoints), eighth(kPoints);
    for (int n = 0; n < length; ++n) {
        const TkdComplex w = {sat16(filtered[n].re << result.block_shift), sat16(filtered[n].im << result.block_shift)};
        fourth[n] = square(square(w, 15), 9);
        eighth[n] = square(fourth[n], 13);
    }

    // spectra
    TkdFft2Model fft(13, 16, 16, 0x1F00);
    const std::vector<TkdComplex> spec_mag = fft.transform(magnitude);
    const std::vector<TkdComplex> spec_2 = fft.transform(squared);
    const std::vector<TkdComplex> spec_4 = fft.transform(fourth);
    const std::vector<TkdComplex> spec_8 = fft.transform(eighth);
    result.fft_saturations = fft.saturations();

    // centroid from the filtered sample against the raw one before it
    int64_t r1_re = 0;
    int64_t r1_im = 0;
    for (int n = 1; n < length; ++n) {
        const int64_t ar = filtered[n].re, ai = filtered[n].im, br = capture[n - 1].re, bi = capture[n - 1].im;
        r1_re += ar * br + ai * bi;
        r1_im += ai * br - ar * bi;
    }
    int shift = 0;
    while (!fits16(r1_re >> shift) || !fits16(r1_im >> shift)) ++shift;
    result.angle = r1_re == 0 && r1_im == 0 ? 0 : cordic_angle(r1_re >> shift, r1_im >> shift);

    // x^n lines and hint
    const int64_t bw = int64_t(job.bandwidth) << (job.dcode + 3);
    const int64_t half_width = std::min<int64_t>(4095, std::max<int64_t>(1, (bw * 21845) >> 16));
    result.lines[0] = search_line(spec_2, 2, result.angle, half_width, job.clen);
    result.lines[1] = search_line(spec_4, 4, result.angle, half_width, job.clen);
    result.lines[2] = search_line(spec_8, 8, result.angle, half_width, job.clen);
    // q is signed, the threshold registers are unsigned
    const int hint_threshold = job.hint_threshold & 0xFFFF;
    if (result.lines[0].quality >= hint_threshold) {
        result.hint = kPsk2;
        result.offset = line_offset(result.lines[0], 1);
    } else if (result.lines[1].quality >= hint_threshold) {
        result.hint = kPsk4;
        result.offset = line_offset(result.lines[1], 2);
    } else if (result.lines[2].quality >= hint_threshold) {
        result.hint = kPsk8;
        result.offset = line_offset(result.lines[2], 3);
    } else {
        result.hint = kNone;
        result.offset = uint32_t(result.angle) << 16;
    }
    result.source = result.hint == kNone ? kCentroid : kLine;

    // rate window, widened by the uncertainty of the occupied bandwidth and cut at the lowest rate
    const int64_t bw_low = int64_t(job.bandwidth > kWidthMargin ? job.bandwidth - kWidthMargin : 0) << (job.dcode + 3);
    const int64_t bw_high = job.bandwidth == 0 ? 0 : int64_t(job.bandwidth + kWidthMargin) << (job.dcode + 3);
    const int64_t low_raw = (bw_low * 43691) >> 16;
    const int64_t high_raw = (bw_high * 68985) >> 16;
    const int64_t rate_floor = int64_t((uint64_t(kRateMin) << job.dcode) >> 19) - 1;
    const int64_t low = std::max<int64_t>(std::max<int64_t>(2, rate_floor), low_raw);
    const int64_t high = std::min<int64_t>(kHalf - 2, high_raw);
    if (low_raw > kHalf - 2) {
        result.window_empty = true;
        result.status = kLowSps;
        return result;
    }
    if (low > high) {
        result.window_empty = true;
        result.status = kBandwidth;
        return result;
    }
    int64_t peak = low;
    uint64_t peak_power = 0;
    uint64_t peak_score = 0;
    for (int64_t k = low; k <= high; ++k) {
        const uint64_t p = power(spec_mag[k]);
        const uint64_t score = p << tilt(k);
        if (score > peak_score) {
            peak_score = score;
            peak_power = p;
            peak = k;
        }
    }
    result.peak_bin = int(peak);

    // line quality against the local background
    uint64_t background = 0;
    unsigned background_count = 0;
    for (int64_t j = std::max<int64_t>(1, peak - 64); j <= std::min<int64_t>(kHalf - 1, peak + 64); ++j) {
        if (std::llabs(j - peak) < 4) continue;
        background += power(spec_mag[j]);
        ++background_count;
    }
    result.quality =
        peak_power == 0 ? 0 : tkd_log2_q6(peak_power) - tkd_log2_q6(background) + tkd_log2_q6(background_count);

    // interpolation
    const int64_t fraction = interpolate(spec_mag[peak - 1], spec_mag[peak], spec_mag[peak + 1], job.clen);
    result.fraction = int(fraction);
    result.rate = uint32_t((uint64_t(peak) << 19) + uint64_t(fraction));

    // status and bank
    if (peak == kHalf - 2 && high_raw > kHalf - 2) result.status = kLowSps;
    else if (peak == low || (peak == high && high == high_raw)) result.status = kBandwidth;
    else if (result.quality < (job.rate_threshold & 0xFFFF)) result.status = kLowQuality;
    else result.status = kOk;
    if (result.status == kOk) {
        // one bin wider than B, and bank 3 at least for B of 32 or fewer
        const int64_t rate_bw = (int64_t(job.bandwidth) + 1) << (job.dcode + 22);
        unsigned bank = 0;
        for (int b = 0; b <= 5; ++b) {
            if (40 * rate_bw >= int64_t(result.rate) * (43 + 2 * b)) ++bank;
        }
        if (job.bandwidth <= 32) bank = std::max(bank, 3u);
        result.bank = bank;
    }
    return result;
}

Result Result::unpack(const std::array<uint32_t, 3>& words) {
    Result result;
    result.rate = words[0];
    result.offset = words[1];
    result.quality = int(int16_t(words[2] & 0xFFFFu));
    result.hint = (words[2] >> 16) & 3u;
    result.bank = (words[2] >> 18) & 7u;
    result.status = (words[2] >> 21) & 7u;
    result.source = (words[2] >> 24) & 1u;
    result.epoch = (words[2] >> 25) & 0xFu;
    result.lane = (words[2] >> 29) & 7u;
    return result;
}

bool same_result(const Result& expected, const Result& seen) {
    return expected.rate == seen.rate && expected.offset == seen.offset &&
           int16_t(expected.quality) == int16_t(seen.quality) && expected.hint == seen.hint &&
           expected.bank == seen.bank && expected.status == seen.status && expected.source == seen.source &&
           expected.epoch == seen.epoch && expected.lane == seen.lane;
}

}  // namespace tkd_cyc
