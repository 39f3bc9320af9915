#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <random>
#include <vector>

#include "tb_cyc_channel.h"
#include "tkd_cyc_model.h"
#include "tkd_psd_model.h"

// one carrier at the adc, measured by the tkd_psd model
struct NarrowCarrier {
    double occupied = 0.0;
    double rolloff = 0.0;
    double esn0_db = 0.0;
    unsigned frames = 0;
    bool found = false;
    unsigned width = 0;
    int top = 0;
};

constexpr int kNarrowPoints = 4096;
constexpr double kNarrowNoise = 64.0;

// settings in force after reset, with the minimum width of 4 bins
inline TkdPsdThresholds narrow_thresholds() { return {0x080, 0x040, 0x040, 4}; }

// qpsk carrier of the given occupied bandwidth in bins of fs/4096 over two periods of frames
inline NarrowCarrier narrow_measure(std::mt19937_64& rng, double occupied, double rolloff, double esn0_db,
                                    unsigned fcode) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::normal_distribution<double> gauss(0.0, 1.0);
    NarrowCarrier carrier;
    carrier.occupied = occupied;
    carrier.rolloff = rolloff;
    carrier.esn0_db = esn0_db;
    carrier.frames = 2u << fcode;

    const double sps = kNarrowPoints * (1.0 + rolloff) / occupied;
    const double offset = (200.0 + 400.0 * unit(rng)) / kNarrowPoints;
    const double tau = unit(rng);
    const int frames = int(2 * carrier.frames);
    const int count = frames * kNarrowPoints;
    const int span = 24;
    const auto points = cyc_points("QPSK");
    const int nsym = int(count / sps) + span + 4;
    std::vector<std::complex<double>> symbols(nsym);
    for (auto& s : symbols) s = points[rng() & 3];

    // symbol energy against the noise density of the adc, one sample per fs
    const double noise_power = 2.0 * kNarrowNoise * kNarrowNoise;
    const double signal_power = std::pow(10.0, esn0_db / 10.0) * noise_power / sps;
    const double pulse_gain = std::sqrt(signal_power);

    // pulse sampled at 1/512 symbol, interpolated linearly
    const int steps = 512;
    std::vector<double> pulse(size_t(span * steps + 2));
    for (size_t p = 0; p < pulse.size(); ++p) pulse[p] = rrc_pulse(rolloff, double(p) / steps - span / 2.0);
    auto shape = [&](double t) {
        const double position = (t + span / 2.0) * steps;
        const int p = int(position);
        if (p < 0 || p + 1 >= int(pulse.size())) return 0.0;
        return pulse[size_t(p)] + (position - p) * (pulse[size_t(p) + 1] - pulse[size_t(p)]);
    };

    TkdPsdModel model;
    std::vector<int> i(kNarrowPoints), q(kNarrowPoints);
    TkdPsdPass pass;
    for (int f = 0; f < frames; ++f) {
        for (int n = 0; n < kNarrowPoints; ++n) {
            const int index = f * kNarrowPoints + n;
            const double t = index / sps - tau + span / 2.0;
            const int first = int(std::floor(t - span / 2.0));
            std::complex<double> acc = 0.0;
            for (int d = 0; d <= span; ++d) {
                const int k = first + d;
                if (k < 0 || k >= nsym) continue;
                acc += symbols[k] * shape(t - k);
            }
            const std::complex<double> x = acc * pulse_gain * std::polar(1.0, 2.0 * M_PI * offset * index) +
                                           std::complex<double>(kNarrowNoise * gauss(rng), kNarrowNoise * gauss(rng));
            i[n] = int(std::lround(std::min(2047.0, std::max(-2048.0, x.real()))));
            q[n] = int(std::lround(std::min(2047.0, std::max(-2048.0, x.imag()))));
        }
        if (!model.output_frame(model.frame_power(i, q), true, fcode)) continue;
        model.start_pass(narrow_thresholds(), &pass);
        model.update_floor(pass.floor_estimate);
    }

    // the entry nearest the carrier centre
    const double centre = offset * kNarrowPoints;
    double best = 1e9;
    for (unsigned e = 0; pass.published && e < pass.table.count; ++e) {
        const TkdPsdEntry& entry = pass.table.entries[e];
        const double seen = entry.center >= 2048 ? double(entry.center) - 4096.0 : double(entry.center);
        if (std::fabs(seen - centre) < best && std::fabs(seen - centre) <= 2.0 + entry.width / 2.0) {
            best = std::fabs(seen - centre);
            carrier.found = true;
            carrier.width = entry.width;
            carrier.top = e < pass.tops.size() ? pass.tops[e] : 0;
        }
    }
    return carrier;
}

// lane capture of the same carrier after decimation by 4 << dcode, c = 8,192 samples
inline CycCapture narrow_capture(std::mt19937_64& rng, const NarrowCarrier& carrier, unsigned dcode) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    CycCapture capture;
    const double decimation = double(4u << dcode);
    const double sps = kNarrowPoints * (1.0 + carrier.rolloff) / carrier.occupied / decimation;
    capture.rolloff = carrier.rolloff;
    capture.offset = 0.01 * (2.0 * unit(rng) - 1.0);
    capture.rate = 1.0 / sps;
    capture.dcode = dcode;
    capture.bins = carrier.width;
    const int length = 8192;
    const auto x = cyc_waveform(rng, "QPSK", int(length / sps) + 60, sps, carrier.rolloff, carrier.esn0_db, unit(rng),
                                capture.offset);
    capture.samples.resize(length);
    for (int n = 0; n < length; ++n) capture.samples[n] = {cyc_quantize(x[n].real()), cyc_quantize(x[n].imag())};
    return capture;
}
