#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <memory>
#include <random>
#include <vector>

#include "tb_cyc_channel.h"
#include "tkd_cyc_model.h"
#include "tkd_ddc_model.h"
#include "tkd_psd_model.h"

constexpr int kNarrowPoints = 4096;
constexpr double kNarrowNoise = 64.0;
constexpr int kNarrowSpan = 24;
constexpr int kNarrowSteps = 512;
constexpr int kNarrowSettle = 128;

// qpsk carrier at the adc with awgn, samples in order from index 0
class NarrowChannel {
  public:
    NarrowChannel(std::mt19937_64& rng, double occupied, double rolloff, double esn0_db, long length,
                  int span = kNarrowSpan)
        : rng_(rng), rolloff_(rolloff), esn0_db_(esn0_db), span_(span) {
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        sps_ = kNarrowPoints * (1.0 + rolloff) / occupied;
        offset_ = (200.0 + 400.0 * unit(rng)) / kNarrowPoints;
        tau_ = unit(rng);
        const auto points = cyc_points("QPSK");
        symbols_.resize(size_t(length / sps_) + span_ + 4);
        for (auto& s : symbols_) s = points[rng() & 3];

        // symbol energy against the noise density of the adc, one sample per fs
        const double noise_power = 2.0 * kNarrowNoise * kNarrowNoise;
        gain_ = std::sqrt(std::pow(10.0, esn0_db / 10.0) * noise_power / sps_);

        // pulse sampled at 1/512 symbol, interpolated linearly
        pulse_.resize(size_t(span_ * kNarrowSteps + 2));
        for (size_t p = 0; p < pulse_.size(); ++p) pulse_[p] = rrc_pulse(rolloff, double(p) / kNarrowSteps - span_ / 2.0);
    }

    // the same carrier later on, with symbols and noise from another generator
    NarrowChannel(const NarrowChannel& earlier, std::mt19937_64& rng, long length)
        : rng_(rng), rolloff_(earlier.rolloff_), esn0_db_(earlier.esn0_db_), span_(earlier.span_), sps_(earlier.sps_),
          offset_(earlier.offset_), gain_(earlier.gain_), pulse_(earlier.pulse_) {
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        tau_ = unit(rng);
        const auto points = cyc_points("QPSK");
        symbols_.resize(size_t(length / sps_) + span_ + 4);
        for (auto& s : symbols_) s = points[rng() & 3];
    }

    void next(int* i, int* q) {
        const double t = double(index_++) / sps_ - tau_ + span_ / 2.0;
        const long first = long(std::floor(t - span_ / 2.0));
        std::complex<double> acc = 0.0;
        for (int d = 0; d <= span_; ++d) {
            const long k = first + d;
            if (k < 0 || k >= long(symbols_.size())) continue;
            acc += symbols_[size_t(k)] * shape(t - double(k));
        }
        const std::complex<double> x = acc * gain_ * std::polar(1.0, 2.0 * M_PI * offset_ * double(index_ - 1)) +
                                       std::complex<double>(kNarrowNoise * gauss_(rng_), kNarrowNoise * gauss_(rng_));
        *i = int(std::lround(std::min(2047.0, std::max(-2048.0, x.real()))));
        *q = int(std::lround(std::min(2047.0, std::max(-2048.0, x.imag()))));
    }

    double sps() const { return sps_; }
    double centre_bins() const { return offset_ * kNarrowPoints; }
    double rolloff() const { return rolloff_; }
    double esn0_db() const { return esn0_db_; }

  private:
    double shape(double t) const {
        const double position = (t + span_ / 2.0) * kNarrowSteps;
        const int p = int(position);
        if (p < 0 || p + 1 >= int(pulse_.size())) return 0.0;
        return pulse_[size_t(p)] + (position - p) * (pulse_[size_t(p) + 1] - pulse_[size_t(p)]);
    }

    std::mt19937_64& rng_;
    std::normal_distribution<double> gauss_{0.0, 1.0};
    double rolloff_;
    double esn0_db_;
    int span_;
    double sps_ = 0.0;
    double offset_ = 0.0;
    double tau_ = 0.0;
    double gain_ = 0.0;
    long index_ = 0;
    std::vector<std::complex<double>> symbols_;
    std::vector<double> pulse_;
};

// the carrier as the tkd_psd model measures it
struct NarrowCarrier {
    double occupied = 0.0;
    unsigned frames = 0;
    bool found = false;
    unsigned center = 0;
    unsigned width = 0;
};

// settings in force after reset, with the minimum width of 4 bins
inline TkdPsdThresholds narrow_thresholds() { return {0x080, 0x040, 0x040, 4}; }

// two periods of frames, the table of the second is taken
inline NarrowCarrier narrow_measure(NarrowChannel& channel, double occupied, unsigned fcode,
                                    const TkdPsdThresholds& thresholds = narrow_thresholds()) {
    NarrowCarrier carrier;
    carrier.occupied = occupied;
    carrier.frames = 2u << fcode;
    TkdPsdModel model;
    std::vector<int> i(kNarrowPoints), q(kNarrowPoints);
    TkdPsdPass pass;
    for (unsigned f = 0; f < 2 * carrier.frames; ++f) {
        for (int n = 0; n < kNarrowPoints; ++n) channel.next(&i[size_t(n)], &q[size_t(n)]);
        if (!model.output_frame(model.frame_power(i, q), true, fcode)) continue;
        model.start_pass(thresholds, &pass);
        model.update_floor(pass.floor_estimate);
    }

    // the entry nearest the carrier centre
    double best = 1e9;
    for (unsigned e = 0; pass.published && e < pass.table.count; ++e) {
        const TkdPsdEntry& entry = pass.table.entries[e];
        const double seen = entry.center >= 2048 ? double(entry.center) - 4096.0 : double(entry.center);
        const double distance = std::fabs(seen - channel.centre_bins());
        if (distance < best && distance <= 2.0 + entry.width / 2.0) {
            best = distance;
            carrier.found = true;
            carrier.center = entry.center;
            carrier.width = entry.width;
        }
    }
    return carrier;
}

// c = 8,192 lane samples through the tkd_ddc model tuned to the entry, after the filters have settled
inline CycCapture narrow_capture(NarrowChannel& channel, const NarrowCarrier& carrier, unsigned dcode) {
    CycCapture capture;
    const double decimation = double(4u << dcode);
    capture.rolloff = channel.rolloff();
    capture.rate = decimation / channel.sps();
    capture.dcode = dcode;
    capture.bins = carrier.width;

    TkdDdcLaneModel ddc;
    TkdLaneTuning tuning;
    tuning.enable = true;
    tuning.word = carrier.center << 20;
    tuning.dcode = dcode;
    tuning.gain = 0x100;
    ddc.commit(tuning);
    int settled = 0;
    while (capture.samples.size() < 8192) {
        int i = 0, q = 0;
        channel.next(&i, &q);
        TkdLaneSample lane;
        if (!ddc.push(i, q, &lane)) continue;
        if (settled < kNarrowSettle) {
            ++settled;
            continue;
        }
        capture.samples.push_back({int16_t(lane.i), int16_t(lane.q)});
    }
    return capture;
}
