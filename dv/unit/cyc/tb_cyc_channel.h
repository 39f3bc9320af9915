#pragma once

#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "tkd_cyc_model.h"

struct CycCapture {
    std::vector<tkd_cyc::Sample> samples;
    double rate = 0.0;
    double bandwidth = 0.0;
    double rolloff = 0.0;
    double offset = 0.0;
    unsigned dcode = 0;
    unsigned bins = 0;
};

inline double rrc_pulse(double alpha, double t) {
    if (std::fabs(t) < 1e-12) return 1.0 - alpha + 4.0 * alpha / M_PI;
    if (std::fabs(std::fabs(4.0 * alpha * t) - 1.0) < 1e-9) {
        return alpha / std::sqrt(2.0) *
               ((1.0 + 2.0 / M_PI) * std::sin(M_PI / (4.0 * alpha)) + (1.0 - 2.0 / M_PI) * std::cos(M_PI / (4.0 * alpha)));
    }
    return (std::sin(M_PI * t * (1.0 - alpha)) + 4.0 * alpha * t * std::cos(M_PI * t * (1.0 + alpha))) /
           (M_PI * t * (1.0 - 16.0 * alpha * alpha * t * t));
}

inline std::vector<std::complex<double>> cyc_points(const std::string& cls) {
    std::vector<std::complex<double>> points;
    if (cls == "BPSK") return {{1.0, 0.0}, {-1.0, 0.0}};
    if (cls == "QPSK") {
        for (int i = 0; i < 4; ++i) points.push_back(std::polar(1.0, M_PI / 4 + M_PI / 2 * i));
    } else if (cls == "8PSK") {
        for (int i = 0; i < 8; ++i) points.push_back(std::polar(1.0, M_PI / 4 * i));
    } else if (cls == "16QAM") {
        for (int i = 0; i < 4; ++i)
            for (int q = 0; q < 4; ++q) points.push_back({(2 * i - 3) / std::sqrt(10.0), (2 * q - 3) / std::sqrt(10.0)});
    } else if (cls == "16APSK") {
        const double scale = std::sqrt(16.0 / (4.0 + 12.0 * 2.85 * 2.85));
        for (int i = 0; i < 4; ++i) points.push_back(std::polar(scale, M_PI / 4 + M_PI / 2 * i));
        for (int i = 0; i < 12; ++i) points.push_back(std::polar(2.85 * scale, M_PI / 12 + M_PI / 6 * i));
    } else if (cls == "32APSK") {
        // dvb-s2 rings of rate 3/4 at unit energy
        const double scale = std::sqrt(32.0 / (4.0 + 12.0 * 2.84 * 2.84 + 16.0 * 5.27 * 5.27));
        for (int i = 0; i < 4; ++i) points.push_back(std::polar(scale, M_PI / 4 + M_PI / 2 * i));
        for (int i = 0; i < 12; ++i) points.push_back(std::polar(2.84 * scale, M_PI / 12 + M_PI / 6 * i));
        for (int i = 0; i < 16; ++i) points.push_back(std::polar(5.27 * scale, M_PI / 8 * i));
    }
    return points;
}

// rrc carrier at a fractional rate, pulse taken at the exact instants, awgn at es/n0
inline std::vector<std::complex<double>> cyc_waveform(std::mt19937_64& rng, const std::string& cls, int nsym, double sps,
                                                       double alpha, double esn0_db, double tau, double offset,
                                                       double level = 0.25, int span = 40) {
    const auto points = cyc_points(cls);
    std::uniform_int_distribution<size_t> pick(0, points.size() - 1);
    std::normal_distribution<double> gauss(0.0, 1.0);
    std::vector<std::complex<double>> symbols(nsym);
    for (auto& s : symbols) s = points[pick(rng)];

    const int count = int((nsym - span) * sps);
    std::vector<std::complex<double>> x(count);
    double energy = 0.0;
    for (int n = 0; n < count; ++n) {
        const double t = n / sps - tau;
        const int first = int(std::floor(t - span / 2.0));
        std::complex<double> acc = 0.0;
        for (int d = 0; d <= span; ++d) {
            const int k = first + d;
            if (k < 0 || k >= nsym) continue;
            acc += symbols[k] * rrc_pulse(alpha, t - k);
        }
        x[n] = acc;
        energy += std::norm(acc);
    }

    const double gain = level / std::sqrt(energy / count);
    const double n0 = level * level * sps / std::pow(10.0, esn0_db / 10.0);
    const double sigma = std::sqrt(n0 / 2.0);
    for (int n = 0; n < count; ++n) {
        const std::complex<double> noise(sigma * gauss(rng), sigma * gauss(rng));
        x[n] = (x[n] * gain + noise) * std::polar(1.0, 2.0 * M_PI * offset * n);
    }
    return x;
}

inline int16_t cyc_quantize(double value) {
    return int16_t(std::lround(std::min(32767.0, std::max(-32768.0, std::round(value * 32768.0)))));
}

// capture of the prototype run: rate inside the decimation rule, bandwidth known to 3% rms
inline CycCapture cyc_capture(std::mt19937_64& rng, int length, double esn0_db, double alpha_low, double alpha_high,
                              const std::string& cls = "QPSK", double offset_max = 0.01, int dcode_max = 2) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::normal_distribution<double> gauss(0.0, 1.0);
    CycCapture capture;
    capture.rolloff = alpha_low + (alpha_high - alpha_low) * unit(rng);
    const double sps = 2.0 * (1.0 + capture.rolloff) * (1.0 + unit(rng));
    const double tau = unit(rng);
    capture.offset = offset_max * (2.0 * unit(rng) - 1.0);
    const int nsym = int(length / sps) + 60;
    const auto x = cyc_waveform(rng, cls, nsym, sps, capture.rolloff, esn0_db, tau, capture.offset);
    capture.samples.resize(length);
    for (int n = 0; n < length; ++n) capture.samples[n] = {cyc_quantize(x[n].real()), cyc_quantize(x[n].imag())};
    capture.rate = 1.0 / sps;
    capture.bandwidth = (1.0 + capture.rolloff) / sps * (1.0 + 0.03 * gauss(rng));
    capture.dcode = unsigned(std::uniform_int_distribution<int>(0, dcode_max)(rng));
    capture.bins = unsigned(std::max(1L, std::lround(capture.bandwidth * (1024 >> capture.dcode))));
    return capture;
}
