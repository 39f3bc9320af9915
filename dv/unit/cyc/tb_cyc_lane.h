#pragma once

#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "tb_cyc_channel.h"
#include "tkd_ddc_model.h"

constexpr int kSceneSpan = 24;
constexpr int kSceneSteps = 512;
constexpr int kSceneSettle = 128;

// one carrier at the adc, rate and centre in units of fs, power relative to full scale
struct SceneCarrier {
    std::string cls;
    double rate = 0.0;
    double rolloff = 0.0;
    double centre = 0.0;
    double power_db = 0.0;
};

// carriers and awgn at the adc, samples in order from index 0
class AdcScene {
  public:
    AdcScene(std::mt19937_64& rng, const std::vector<SceneCarrier>& carriers, double noise_db, long length)
        : rng_(rng), noise_(2048.0 * std::sqrt(std::pow(10.0, noise_db / 10.0) / 2.0)) {
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        for (const SceneCarrier& spec : carriers) {
            Part part;
            part.spec = spec;
            part.tau = unit(rng);
            part.phase = 2.0 * M_PI * unit(rng);
            part.gain = 2048.0 * std::sqrt(std::pow(10.0, spec.power_db / 10.0));
            const auto points = cyc_points(spec.cls);
            part.symbols.resize(size_t(double(length) * spec.rate) + kSceneSpan + 4);
            for (auto& s : part.symbols) s = points[size_t(rng() % points.size())];
            part.pulse.resize(size_t(kSceneSpan * kSceneSteps + 2));
            for (size_t p = 0; p < part.pulse.size(); ++p) {
                part.pulse[p] = rrc_pulse(spec.rolloff, double(p) / kSceneSteps - kSceneSpan / 2.0);
            }
            parts_.push_back(part);
        }
    }

    void next(int* i, int* q) {
        std::complex<double> x(noise_ * gauss_(rng_), noise_ * gauss_(rng_));
        for (const Part& part : parts_) {
            const double t = double(index_) * part.spec.rate - part.tau + kSceneSpan / 2.0;
            const long first = long(std::floor(t - kSceneSpan / 2.0));
            std::complex<double> acc = 0.0;
            for (int d = 0; d <= kSceneSpan; ++d) {
                const long k = first + d;
                if (k < 0 || k >= long(part.symbols.size())) continue;
                acc += part.symbols[size_t(k)] * part.shape(t - double(k));
            }
            x += acc * part.gain * std::polar(1.0, 2.0 * M_PI * part.spec.centre * double(index_) + part.phase);
        }
        ++index_;
        *i = int(std::lround(std::min(2047.0, std::max(-2048.0, x.real()))));
        *q = int(std::lround(std::min(2047.0, std::max(-2048.0, x.imag()))));
    }

  private:
    struct Part {
        SceneCarrier spec;
        double tau = 0.0;
        double phase = 0.0;
        double gain = 0.0;
        std::vector<std::complex<double>> symbols;
        std::vector<double> pulse;

        double shape(double t) const {
            const double position = (t + kSceneSpan / 2.0) * kSceneSteps;
            const int p = int(position);
            if (p < 0 || p + 1 >= int(pulse.size())) return 0.0;
            return pulse[size_t(p)] + (position - p) * (pulse[size_t(p) + 1] - pulse[size_t(p)]);
        }
    };

    std::mt19937_64& rng_;
    std::normal_distribution<double> gauss_{0.0, 1.0};
    double noise_;
    long index_ = 0;
    std::vector<Part> parts_;
};

// length lane samples of the tkd_ddc model tuned to a tkd_psd bin, after the filters have settled
inline std::vector<tkd_cyc::Sample> scene_capture(AdcScene& scene, int bin, unsigned dcode, unsigned length,
                                                  uint32_t gain = 0x100) {
    TkdDdcLaneModel ddc;
    TkdLaneTuning tuning;
    tuning.enable = true;
    tuning.word = uint32_t(bin) << 20;
    tuning.dcode = dcode;
    tuning.gain = gain;
    ddc.commit(tuning);
    std::vector<tkd_cyc::Sample> samples;
    int settled = 0;
    while (samples.size() < length) {
        int i = 0, q = 0;
        scene.next(&i, &q);
        TkdLaneSample lane;
        if (!ddc.push(i, q, &lane)) continue;
        if (settled < kSceneSettle) {
            ++settled;
            continue;
        }
        samples.push_back({int16_t(lane.i), int16_t(lane.q)});
    }
    return samples;
}
