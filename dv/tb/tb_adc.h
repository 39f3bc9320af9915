#pragma once

#include <cstdint>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

namespace tkd {

struct AdcStream {
    std::vector<int16_t> i;
    std::vector<int16_t> q;
    std::size_t size() const { return i.size(); }
};

// little-endian int16 (i, q) pairs as written by tkd_channel.py
inline bool load_stream(const std::string& path, AdcStream& stream) {
    std::ifstream file(path, std::ios::binary);
    if (!file) return false;
    int16_t pair[2];
    while (file.read(reinterpret_cast<char*>(pair), sizeof(pair))) {
        stream.i.push_back(pair[0]);
        stream.q.push_back(pair[1]);
    }
    return !stream.i.empty();
}

struct Carrier {
    double offset_hz = 0;
    double symbol_rate = 0;
    double rolloff = 0;
    double power_db = 0;
    std::string modulation;
};

// a modulation step of one carrier, sample is the adc index at which the first new symbol peaks
struct ModulationStep {
    unsigned carrier = 0;
    long symbol = 0;
    double sample = 0;
    std::string modulation;
};

struct Truth {
    double fs = 450e6;
    double noise_db = -300;
    std::vector<Carrier> carriers;
    std::vector<ModulationStep> steps;
};

// the --truth-text lines of tkd_channel.py, an unknown line fails the load
inline bool load_truth(const std::string& path, Truth& truth) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
        std::istringstream fields(line);
        std::string key;
        if (!(fields >> key)) continue;
        if (key == "fs") {
            if (!(fields >> truth.fs)) return false;
        } else if (key == "noise") {
            if (!(fields >> truth.noise_db)) return false;
        } else if (key == "carrier") {
            Carrier carrier;
            if (!(fields >> carrier.offset_hz >> carrier.symbol_rate >> carrier.rolloff >> carrier.power_db >>
                  carrier.modulation)) {
                return false;
            }
            truth.carriers.push_back(carrier);
        } else if (key == "step") {
            ModulationStep step;
            if (!(fields >> step.carrier >> step.symbol >> step.sample >> step.modulation)) return false;
            truth.steps.push_back(step);
        } else {
            return false;
        }
    }
    return true;
}

// one beat per cycle with random valid gaps, from a stream (wrapping) or uniform noise
class AdcDriver {
  public:
    explicit AdcDriver(std::mt19937_64& rng) : rng_(rng) {}

    const AdcStream* stream = nullptr;
    double valid_probability = 1.0;
    bool running = false;
    bool wrap = true;
    int noise_bits = 10;

    // beats taken since the block left reset, the expected TIME value
    uint64_t beats_since_reset = 0;
    std::size_t position = 0;
    bool exhausted = false;

    template <class Dut>
    void drive(Dut& dut) {
        valid_ = false;
        if (running && !exhausted && (valid_probability >= 1.0 || uniform() < valid_probability)) {
            int i;
            int q;
            if (stream) {
                if (position >= stream->size()) {
                    if (!wrap) {
                        exhausted = true;
                        dut.adc_tvalid = 0;
                        return;
                    }
                    position = 0;
                }
                i = stream->i[position];
                q = stream->q[position];
            } else {
                const int span = 1 << noise_bits;
                i = int(rng_() % span) - span / 2;
                q = int(rng_() % span) - span / 2;
            }
            valid_ = true;
            dut.adc_tdata = (uint32_t(q & 0xFFF) << 12) | uint32_t(i & 0xFFF);
        } else {
            dut.adc_tdata = uint32_t(rng_()) & 0xFFFFFF;
        }
        dut.adc_tvalid = valid_;
    }

    // counted only from cycle 0 after reset, earlier beats are ignored by the block
    void sample(bool counting) {
        if (!valid_) return;
        if (stream) ++position;
        if (counting) ++beats_since_reset;
    }

  private:
    double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
    std::mt19937_64& rng_;
    bool valid_ = false;
};

}  // namespace tkd
