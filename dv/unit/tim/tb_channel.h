#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "tkd_tim_model.h"

// class numbers of tkd_defs.vh
enum ChannelClass : unsigned {
    kChannelBpsk = 1,
    kChannelQpsk = 2,
    kChannel8psk = 3,
    kChannel16apsk = 4,
    kChannel32apsk = 5,
    kChannel16qam = 6,
    kChannel64qam = 7,
};

struct ChannelSpec {
    unsigned cls = kChannelQpsk;
    int symbols = 4000;
    double sps = 4.0;
    double alpha = 0.35;
    double esn0_db = 60.0;
    double tau = 0.0;
    double drift = 0.0;
    double offset = 0.0;
    double level = 0.25;
    int span = 40;
};

struct ChannelOut {
    std::vector<int16_t> re;
    std::vector<int16_t> im;
    std::vector<std::complex<double>> symbols;
};

inline unsigned gray(unsigned m) { return m ^ (m >> 1); }

// apsk ring radii at unit energy, ring ratios 2.85 and 2.84, 5.27
inline std::vector<double> apsk_radii(unsigned cls) {
    std::vector<double> r;
    std::vector<double> n;
    if (cls == kChannel16apsk) {
        r = {1.0, 2.85};
        n = {4, 12};
    } else {
        r = {1.0, 2.84, 5.27};
        n = {4, 12, 16};
    }
    double energy = 0.0;
    double count = 0.0;
    for (std::size_t i = 0; i < r.size(); ++i) {
        energy += n[i] * r[i] * r[i];
        count += n[i];
    }
    for (auto& value : r) value /= std::sqrt(energy / count);
    return r;
}

// unit-energy points indexed by label
inline std::vector<std::complex<double>> class_points(unsigned cls) {
    const double deg = M_PI / 180.0;
    static const unsigned outer12[12] = {0, 1, 5, 7, 3, 11, 9, 8, 10, 2, 6, 4};
    static const unsigned inner4[4] = {12, 13, 15, 14};
    std::vector<std::complex<double>> p;
    switch (cls) {
        case kChannelBpsk:
            p = {1.0, -1.0};
            break;
        case kChannelQpsk:
            p.resize(4);
            for (unsigned label = 0; label < 4; ++label)
                p[label] = std::complex<double>((label & 2) ? -1.0 : 1.0, (label & 1) ? -1.0 : 1.0) / std::sqrt(2.0);
            break;
        case kChannel8psk:
            p.resize(8);
            for (unsigned m = 0; m < 8; ++m) p[gray(m)] = std::polar(1.0, 2.0 * M_PI * m / 8.0);
            break;
        case kChannel16qam:
        case kChannel64qam: {
            const unsigned bits = cls == kChannel16qam ? 2 : 3;
            const unsigned levels = 1u << bits;
            const double scale = cls == kChannel16qam ? std::sqrt(10.0) : std::sqrt(42.0);
            p.resize(levels * levels);
            for (unsigned i = 0; i < levels; ++i)
                for (unsigned q = 0; q < levels; ++q)
                    p[(gray(i) << bits) | gray(q)] =
                        std::complex<double>(2.0 * i - levels + 1, 2.0 * q - levels + 1) / scale;
            break;
        }
        case kChannel16apsk: {
            const auto r = apsk_radii(cls);
            p.resize(16);
            for (unsigned m = 0; m < 4; ++m) p[inner4[m]] = std::polar(r[0], (45.0 + 90.0 * m) * deg);
            for (unsigned m = 0; m < 12; ++m) p[outer12[m]] = std::polar(r[1], (15.0 + 30.0 * m) * deg);
            break;
        }
        default: {
            const auto r = apsk_radii(kChannel32apsk);
            p.resize(32);
            for (unsigned m = 0; m < 4; ++m) p[16 | inner4[m]] = std::polar(r[0], (45.0 + 90.0 * m) * deg);
            for (unsigned m = 0; m < 12; ++m) p[16 | outer12[m]] = std::polar(r[1], (15.0 + 30.0 * m) * deg);
            for (unsigned m = 0; m < 16; ++m) p[gray(m)] = std::polar(r[2], 22.5 * m * deg);
            break;
        }
    }
    return p;
}

// rrc-shaped symbols at a fractional rate, evaluated at the exact instants, so no resampler is involved
inline ChannelOut make_channel(std::mt19937_64& rng, const ChannelSpec& spec) {
    ChannelOut out;
    const auto points = class_points(spec.cls);
    std::uniform_int_distribution<std::size_t> pick(0, points.size() - 1);
    for (int k = 0; k < spec.symbols; ++k) out.symbols.push_back(points[pick(rng)]);

    const long samples = long((spec.symbols - spec.span) * spec.sps);
    std::vector<std::complex<double>> x(std::size_t(samples > 0 ? samples : 0));
    const double step = (1.0 + spec.drift) / spec.sps;
    double power = 0.0;
    for (long n = 0; n < samples; ++n) {
        const double t = n * step - spec.tau;
        const long first = long(std::floor(t - spec.span / 2.0));
        std::complex<double> sum = 0.0;
        for (int d = 0; d <= spec.span; ++d) {
            const long k = first + d;
            if (k < 0 || k >= spec.symbols) continue;
            sum += out.symbols[std::size_t(k)] * tkd_tim::rrc_pulse(spec.alpha, t - double(k));
        }
        x[std::size_t(n)] = sum;
        power += std::norm(sum);
    }
    const double scale = samples > 0 ? spec.level / std::sqrt(power / double(samples)) : 1.0;
    const double es = spec.level * spec.level * spec.sps;
    const double n0 = es / std::pow(10.0, spec.esn0_db / 10.0);
    std::normal_distribution<double> normal(0.0, std::sqrt(n0 / 2.0));
    for (long n = 0; n < samples; ++n) {
        std::complex<double> value = x[std::size_t(n)] * scale + std::complex<double>(normal(rng), normal(rng));
        value *= std::polar(1.0, 2.0 * M_PI * spec.offset * double(n));
        out.re.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(value.real() * 32768.0)))));
        out.im.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(value.imag() * 32768.0)))));
    }
    return out;
}

// 1/W in U1.15 as tkd_sch forms it from tkd_recip with x = rate >> 8
inline uint32_t sch_recip(uint32_t rate) {
    const uint32_t x = rate >> 8;
    if (x == 0) return 65535;
    for (int exp = 0; exp < 64; ++exp) {
        const uint64_t mant = (uint64_t(1) << exp) / x;
        if (mant >= (1u << 15)) {
            const int shift = 37 - exp;
            const uint64_t value = shift >= 0 ? mant << shift : mant >> -shift;
            return uint32_t(value > 65535 ? 65535 : value);
        }
    }
    return 65535;
}

// data-aided mer with y[i] against sent[i + lag] and a fitted complex gain
inline double mer_at_lag(const std::vector<std::complex<double>>& y, const std::vector<std::complex<double>>& sent,
                         int lag) {
    std::complex<double> num = 0.0;
    double den = 0.0;
    for (std::size_t i = 0; i < y.size(); ++i) {
        const long k = long(i) + lag;
        if (k < 0 || k >= long(sent.size())) continue;
        num += std::conj(sent[std::size_t(k)]) * y[i];
        den += std::norm(sent[std::size_t(k)]);
    }
    const std::complex<double> gain = den > 0 ? num / den : 1.0;
    double signal = 0.0;
    double error = 0.0;
    for (std::size_t i = 0; i < y.size(); ++i) {
        const long k = long(i) + lag;
        if (k < 0 || k >= long(sent.size())) continue;
        signal += std::norm(sent[std::size_t(k)]);
        error += std::norm(y[i] / gain - sent[std::size_t(k)]);
    }
    return error > 0 ? 10.0 * std::log10(signal / error) : 200.0;
}

// data-aided mer of on-time samples against the sent symbols, best lag and complex gain
inline double mer_db(const std::vector<std::complex<double>>& y, const std::vector<std::complex<double>>& sent,
                     int max_lag, int* found_lag = nullptr) {
    double best = -1.0;
    int lag_best = 0;
    for (int lag = -max_lag; lag <= max_lag; ++lag) {
        std::complex<double> c = 0.0;
        long count = 0;
        for (std::size_t i = 0; i < y.size(); ++i) {
            const long k = long(i) + lag;
            if (k < 0 || k >= long(sent.size())) continue;
            c += std::conj(sent[std::size_t(k)]) * y[i];
            ++count;
        }
        if (count >= long(y.size() / 2) && std::abs(c) / double(count) > best) {
            best = std::abs(c) / double(count);
            lag_best = lag;
        }
    }
    if (found_lag) *found_lag = lag_best;
    return mer_at_lag(y, sent, lag_best);
}

// mer per window with the lag tracked within +-3 of lag0 (the slip of a drifting stream) and one complex gain,
// fitted over the windows from symbol from on, as the float prototype fits one gain over its measurement
struct WindowMer {
    std::vector<double> mer;
    double signal = 0.0;
    double error = 0.0;
};

inline WindowMer windowed_mer(const std::vector<std::complex<double>>& y,
                              const std::vector<std::complex<double>>& sent, int lag0, std::size_t window,
                              std::size_t from) {
    std::vector<int> lags;
    for (std::size_t start = 0; start + window <= y.size(); start += window) {
        std::vector<std::complex<double>> part(y.begin() + long(start), y.begin() + long(start + window));
        double best = -1000.0;
        int best_lag = lag0;
        for (int lag = lag0 - 3; lag <= lag0 + 3; ++lag) {
            const double value = mer_at_lag(part, sent, lag + int(start));
            if (value > best) {
                best = value;
                best_lag = lag;
            }
        }
        lags.push_back(best_lag);
    }
    auto reference = [&](std::size_t index, std::size_t w) -> const std::complex<double>* {
        const long k = long(index) + lags[w];
        return k >= 0 && k < long(sent.size()) ? &sent[std::size_t(k)] : nullptr;
    };

    std::complex<double> num = 0.0;
    double den = 0.0;
    for (std::size_t w = 0; w < lags.size(); ++w) {
        if (w * window < from) continue;
        for (std::size_t i = w * window; i < (w + 1) * window; ++i) {
            if (const auto* s = reference(i, w)) {
                num += std::conj(*s) * y[i];
                den += std::norm(*s);
            }
        }
    }
    const std::complex<double> gain = den > 0 ? num / den : 1.0;

    WindowMer out;
    for (std::size_t w = 0; w < lags.size(); ++w) {
        double signal = 0.0;
        double error = 0.0;
        for (std::size_t i = w * window; i < (w + 1) * window; ++i) {
            if (const auto* s = reference(i, w)) {
                signal += std::norm(*s);
                error += std::norm(y[i] / gain - *s);
            }
        }
        out.mer.push_back(error > 0 ? 10.0 * std::log10(signal / error) : 200.0);
        if (w * window >= from) {
            out.signal += signal;
            out.error += error;
        }
    }
    return out;
}
