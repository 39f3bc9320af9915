#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "tkd_cum_model.h"

using CumPoint = std::complex<double>;

inline const std::vector<std::string>& cum_classes() {
    static const std::vector<std::string> names = {"BPSK", "QPSK", "8PSK", "16APSK", "32APSK", "16QAM", "64QAM"};
    return names;
}

inline unsigned cum_class_code(const std::string& name) {
    const auto& names = cum_classes();
    return unsigned(std::find(names.begin(), names.end(), name) - names.begin()) + 1;
}

// unit-energy constellations, apsk rings of 2.85 and of 2.84 with 5.27
inline std::vector<CumPoint> cum_points(const std::string& cls) {
    std::vector<CumPoint> points;
    auto ring = [&points](int count, double radius, double phase_deg) {
        for (int m = 0; m < count; ++m) points.push_back(std::polar(radius, (phase_deg + 360.0 * m / count) * M_PI / 180.0));
    };
    if (cls == "BPSK") {
        ring(2, 1.0, 0.0);
    } else if (cls == "QPSK") {
        ring(4, 1.0, 45.0);
    } else if (cls == "8PSK") {
        ring(8, 1.0, 0.0);
    } else if (cls == "16QAM" || cls == "64QAM") {
        const int side = cls == "16QAM" ? 4 : 8;
        for (int i = 0; i < side; ++i)
            for (int q = 0; q < side; ++q) points.push_back({double(2 * i - side + 1), double(2 * q - side + 1)});
    } else if (cls == "16APSK") {
        ring(4, 1.0, 45.0);
        ring(12, 2.85, 15.0);
    } else if (cls == "32APSK") {
        ring(4, 1.0, 45.0);
        ring(12, 2.84, 15.0);
        ring(16, 5.27, 0.0);
    }
    double energy = 0.0;
    for (const auto& p : points) energy += std::norm(p);
    const double scale = 1.0 / std::sqrt(energy / points.size());
    for (auto& p : points) p *= scale;
    return points;
}

struct CumBurst {
    std::vector<int16_t> re;
    std::vector<int16_t> im;
    double noise = 0.0;
    double gain = 1.0;
};

inline int16_t cum_quantize(double value) {
    return int16_t(std::min(32767.0, std::max(-32768.0, std::round(value * 16384.0))));
}

// equalized symbols at the cma scale: gain, awgn at es/n0, residual offset and phase
inline CumBurst cum_burst(std::mt19937_64& rng, const std::string& cls, double esn0_db, int symbols,
                          double floor_error_db = 0.25) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::normal_distribution<double> gauss(0.0, 1.0);
    const auto points = cum_points(cls);
    std::uniform_int_distribution<size_t> pick(0, points.size() - 1);
    const double n0 = std::pow(10.0, -esn0_db / 10.0);
    double kappa = 0.0;
    for (const auto& p : points) kappa += std::norm(p) * std::norm(p);
    kappa /= points.size();
    CumBurst burst;
    burst.gain = std::sqrt((1.0 + n0) / (kappa + 4.0 * n0 + 2.0 * n0 * n0));
    const double residual = (cls.find("APSK") != std::string::npos ? 3e-3 : 1e-5) * (2.0 * unit(rng) - 1.0);
    const double phase = 2.0 * M_PI * unit(rng);
    const double sigma = std::sqrt(n0 / 2.0);
    burst.re.resize(symbols);
    burst.im.resize(symbols);
    for (int k = 0; k < symbols; ++k) {
        const CumPoint noise(sigma * gauss(rng), sigma * gauss(rng));
        const CumPoint y = burst.gain * (points[pick(rng)] + noise) * std::polar(1.0, phase + 2.0 * M_PI * residual * k);
        burst.re[k] = cum_quantize(y.real());
        burst.im[k] = cum_quantize(y.imag());
    }
    burst.noise = burst.gain * burst.gain * n0 * std::pow(10.0, floor_error_db * gauss(rng) / 10.0);
    return burst;
}

inline CumBurst cum_noise_burst(std::mt19937_64& rng, int symbols, double floor_error_db = 0.25) {
    std::normal_distribution<double> gauss(0.0, 1.0);
    CumBurst burst;
    burst.re.resize(symbols);
    burst.im.resize(symbols);
    for (int k = 0; k < symbols; ++k) {
        burst.re[k] = cum_quantize(std::sqrt(0.5) * gauss(rng));
        burst.im[k] = cum_quantize(std::sqrt(0.5) * gauss(rng));
    }
    burst.noise = std::pow(10.0, floor_error_db * gauss(rng) / 10.0);
    return burst;
}

// equalizer noise gain as tkd_car sends it: mantissa and exponent of an integer G, gain G x 2^-40
inline void cum_eqg(double gain, unsigned& mant, unsigned& exp) {
    const uint64_t value = uint64_t(std::llround(std::ldexp(gain, 40)));
    const int shift = std::max(0, tkd_bitlen(value) - 16);
    mant = unsigned(value >> shift);
    exp = unsigned(shift);
}

// floor word that makes the unit's noise at the symbol input equal noise, with dcode 0,
// fcode 0 and a gain word of 256, where Ls = 16 FL - 22045
inline unsigned cum_floor_for(double noise, const tkd_cum::LaneSettings& lane) {
    const double w = double((uint64_t(lane.rate) + (1u << 15)) >> 16) / 16384.0;
    const double g = std::ldexp(double(lane.eqg_mant), int(lane.eqg_exp) - 40);
    const double ls = 1024.0 * std::log2(noise / (w * g));
    const long floor_word = std::lround((ls + 22045.0) / 16.0);
    return unsigned(std::min(4095L, std::max(0L, floor_word)));
}

inline tkd_cum::LaneSettings cum_settings(std::mt19937_64& rng, double noise, double eq_gain, unsigned ncode = 2) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    tkd_cum::LaneSettings lane;
    lane.dcode = 0;
    lane.fcode = 0;
    lane.gain = 256;
    lane.ncode = ncode;
    lane.rate = uint32_t(std::ldexp(0.75 + 1.15 * unit(rng), 30));
    cum_eqg(eq_gain, lane.eqg_mant, lane.eqg_exp);
    lane.floor = cum_floor_for(noise, lane);
    return lane;
}
