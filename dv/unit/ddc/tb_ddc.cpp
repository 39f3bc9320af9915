#include <cmath>
#include <complex>
#include <deque>
#include <fstream>
#include <sstream>

#include "Vtkd_ddc.h"
#include "tb_common.h"
#include "tkd_ddc_model.h"

namespace {

constexpr int kLanes = 8;
constexpr int kWordW = 32;
constexpr int kDcodeW = 3;
constexpr int kGainW = 16;
constexpr int kEpochW = 4;
constexpr int kSampleW = 68;

int latency(unsigned dcode) { return dcode == 0 ? 30 : 41; }

template <std::size_t N>
uint64_t wide_bits(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
        const int index = lsb + b;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << b;
    }
    return value;
}

template <std::size_t N>
void wide_set(VlWide<N>& port, int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
        const int index = lsb + b;
        const uint32_t mask = 1u << (index % 32);
        port[index / 32] = ((value >> b) & 1) ? (port[index / 32] | mask) : (port[index / 32] & ~mask);
    }
}

int64_t sign_extend(uint64_t value, int width) {
    value &= (uint64_t(1) << width) - 1;
    return (value >> (width - 1)) ? int64_t(value) - (int64_t(1) << width) : int64_t(value);
}

struct Due {
    long cycle;
    TkdLaneSample sample;
};

struct Seen {
    long cycle;
    TkdLaneSample sample;
};

struct Beat {
    bool valid = false;
    int i = 0;
    int q = 0;
};

// per-cycle stimulus for every input port
struct Stimulus {
    Beat beat;
    uint32_t commit = 0;
    uint32_t lane_reset = 0;
    TkdLaneTuning tuning[kLanes];
};

// drives tkd_ddc, runs the lane models beside it and checks every output port every cycle
class DdcBench {
  public:
    DdcBench(VerilatedContext* context, TbResult& result)
        : context_(context), result_(result), dut_(new Vtkd_ddc(context)), model_(kLanes) {}

    ~DdcBench() { dut_->final(); }

    void global_reset(int cycles, std::mt19937_64* rng = nullptr) {
        // a falling edge, so that the asynchronous reset also acts at time zero
        dut_->rst_n = 1;
        dut_->eval();
        dut_->rst_n = 0;
        for (int c = 0; c < cycles; ++c) {
            Stimulus junk;
            if (rng) {
                junk.beat = {bool((*rng)() & 1), int((*rng)() % 4096) - 2048, int((*rng)() % 4096) - 2048};
                junk.commit = uint32_t((*rng)() & 0xff);
            }
            apply(junk);
            dut_->clk = 0;
            dut_->eval();
            result_.count_check();
            if (dut_->ddc_cap_valid != 0) result_.fail("cycle %ld: ddc_cap_valid %x in reset", cycle_, unsigned(dut_->ddc_cap_valid));
            result_.count_check();
            if (dut_->ddc_sch_adc_count != 0) result_.fail("cycle %ld: adc count %llu in reset", cycle_, (unsigned long long)dut_->ddc_sch_adc_count);
            dut_->clk = 1;
            dut_->eval();
            context_->timeInc(1);
            ++cycle_;
        }
        dut_->rst_n = 1;
        for (int l = 0; l < kLanes; ++l) {
            model_.lane(l).lane_reset();
            due_[l].clear();
        }
        beats_since_reset_.clear();
        since_reset_ = 0;
    }

    void step(const Stimulus& stimulus) {
        apply(stimulus);
        dut_->clk = 0;
        dut_->eval();
        check();
        advance_model(stimulus);
        dut_->clk = 1;
        dut_->eval();
        context_->timeInc(1);
        ++cycle_;
        ++since_reset_;
    }

    long cycle() const { return cycle_; }
    long next_due(int lane) const { return due_[lane].empty() ? -1 : due_[lane].front().cycle; }
    const std::vector<Seen>& seen(int lane) const { return seen_[lane]; }
    long outputs(int lane) const { return long(seen_[lane].size()); }

  private:
    void apply(const Stimulus& stimulus) {
        dut_->adc_tvalid = stimulus.beat.valid;
        dut_->adc_tdata = (uint32_t(stimulus.beat.q & 0xfff) << 12) | uint32_t(stimulus.beat.i & 0xfff);
        dut_->sch_ddc_commit = stimulus.commit;
        dut_->reg_ddc_lane_reset = stimulus.lane_reset;
        uint32_t enable = 0, dcode = 0, epoch = 0;
        for (int l = 0; l < kLanes; ++l) {
            const TkdLaneTuning& tuning = stimulus.tuning[l];
            enable |= uint32_t(tuning.enable) << l;
            dcode |= (tuning.dcode & 7u) << (kDcodeW * l);
            epoch |= (tuning.epoch & 15u) << (kEpochW * l);
            wide_set(dut_->sch_ddc_nco_word, kWordW * l, kWordW, tuning.word);
            wide_set(dut_->sch_ddc_gain, kGainW * l, kGainW, tuning.gain);
        }
        dut_->sch_ddc_enable = enable;
        dut_->sch_ddc_dcode = dcode;
        dut_->sch_ddc_epoch = epoch;
    }

    void check() {
        // beats in cycles 0 to t - 2 after the release of rst_n
        uint64_t expected_count = 0;
        if (since_reset_ >= 2) expected_count = beats_since_reset_[since_reset_ - 2];
        result_.count_check();
        if (dut_->ddc_sch_adc_count != expected_count) {
            result_.fail("cycle %ld: adc count %llu, expected %llu", cycle_,
                         (unsigned long long)dut_->ddc_sch_adc_count, (unsigned long long)expected_count);
        }

        for (int l = 0; l < kLanes; ++l) {
            const bool valid = (dut_->ddc_cap_valid >> l) & 1;
            const bool expected = !due_[l].empty() && due_[l].front().cycle == cycle_;
            result_.count_check();
            if (!due_[l].empty() && due_[l].front().cycle < cycle_) {
                result_.fail("lane %d: sample %u due in cycle %ld missing", l, due_[l].front().sample.seq,
                             due_[l].front().cycle);
                due_[l].pop_front();
            }
            if (valid != expected) {
                result_.fail("cycle %ld lane %d: valid %d, expected %d", cycle_, l, int(valid), int(expected));
            }
            if (!valid) {
                if (expected) due_[l].pop_front();
                continue;
            }
            TkdLaneSample sample;
            sample.i = int32_t(sign_extend(wide_bits(dut_->ddc_cap_data, kSampleW * l + 0, 16), 16));
            sample.q = int32_t(sign_extend(wide_bits(dut_->ddc_cap_data, kSampleW * l + 16, 16), 16));
            sample.seq = uint32_t(wide_bits(dut_->ddc_cap_data, kSampleW * l + 32, 32));
            sample.epoch = uint32_t(wide_bits(dut_->ddc_cap_data, kSampleW * l + 64, 4));
            seen_[l].push_back({cycle_, sample});
            if (!expected) continue;
            const TkdLaneSample& want = due_[l].front().sample;
            if (sample.i != want.i || sample.q != want.q || sample.seq != want.seq || sample.epoch != want.epoch) {
                result_.fail("cycle %ld lane %d: (%d, %d) seq %u epoch %u, expected (%d, %d) seq %u epoch %u", cycle_,
                             l, sample.i, sample.q, sample.seq, sample.epoch, want.i, want.q, want.seq, want.epoch);
            }
            due_[l].pop_front();
        }
    }

    void advance_model(const Stimulus& stimulus) {
        for (int l = 0; l < kLanes; ++l) {
            // an old sample may still leave in the cycle after a commit or a lane reset
            if ((stimulus.lane_reset >> l) & 1) {
                model_.lane(l).lane_reset();
                drop_after(l, cycle_ + 1);
            } else if ((stimulus.commit >> l) & 1) {
                model_.lane(l).commit(stimulus.tuning[l]);
                drop_after(l, cycle_ + 1);
            }
            TkdLaneSample sample;
            if (stimulus.beat.valid && !((stimulus.lane_reset >> l) & 1) &&
                model_.lane(l).push(stimulus.beat.i, stimulus.beat.q, &sample)) {
                due_[l].push_back({cycle_ + latency(model_.lane(l).dcode()), sample});
            }
        }
        const uint64_t before = beats_since_reset_.empty() ? 0 : beats_since_reset_.back();
        beats_since_reset_.push_back(before + stimulus.beat.valid);
    }

    void drop_after(int lane, long cycle) {
        while (!due_[lane].empty() && due_[lane].back().cycle > cycle) due_[lane].pop_back();
    }

    VerilatedContext* context_;
    TbResult& result_;
    std::unique_ptr<Vtkd_ddc> dut_;
    TkdDdcModel model_;
    std::deque<Due> due_[kLanes];
    std::vector<Seen> seen_[kLanes];
    std::vector<uint64_t> beats_since_reset_;
    long since_reset_ = 0;
    long cycle_ = 0;
};

TkdLaneTuning random_tuning(std::mt19937_64& rng, unsigned dcode, uint32_t epoch) {
    TkdLaneTuning tuning;
    tuning.enable = true;
    tuning.word = uint32_t(rng());
    tuning.dcode = dcode;
    const int pick = int(rng() % 8);
    tuning.gain = pick == 0 ? uint32_t(rng() & 0xffff) : pick == 1 ? 256u : uint32_t(64 + rng() % 2000);
    tuning.epoch = epoch & 15u;
    return tuning;
}

// wideband noise with occasional full-scale bursts
Beat random_beat(std::mt19937_64& rng, int gap_percent) {
    Beat beat;
    beat.valid = int(rng() % 100) >= gap_percent;
    if (rng() % 64 == 0) {
        beat.i = (rng() & 1) ? 2047 : -2048;
        beat.q = (rng() & 1) ? 2047 : -2048;
    } else {
        beat.i = int(rng() % 4096) - 2048;
        beat.q = int(rng() % 4096) - 2048;
    }
    return beat;
}

void expect_outputs(const DdcBench& bench, TbResult& result, int lane, long minimum) {
    result.count_check();
    if (bench.outputs(lane) < minimum) result.fail("lane %d: %ld samples, at least %ld expected", lane, bench.outputs(lane), minimum);
}

// every decimation on its own lane, lane 7 with the out-of-range code 7
int test_decimations(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_decimation");
    std::mt19937_64 rng(seed * 11 + 1);
    DdcBench bench(context, result);
    bench.global_reset(4);
    Stimulus stimulus;
    for (int l = 0; l < kLanes; ++l) stimulus.tuning[l] = random_tuning(rng, unsigned(l), unsigned(l));
    const long cycles = 24000;
    for (long c = 0; c < cycles; ++c) {
        stimulus.beat = random_beat(rng, 25);
        stimulus.commit = 0;
        for (int l = 0; l < kLanes; ++l) {
            if (c == 3 + 37 * l) stimulus.commit |= 1u << l;
        }
        bench.step(stimulus);
    }
    for (int l = 0; l < kLanes; ++l) expect_outputs(bench, result, l, (cycles * 3 / 4 - 400) / (4 << std::min(l, 6)) - 2);
    return result.finish(cycles * (kLanes + 1));
}

// retunes in mid-traffic, with new epochs, a disabled lane and a commit on an idle beat
int test_retune(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_retune");
    std::mt19937_64 rng(seed * 11 + 2);
    DdcBench bench(context, result);
    bench.global_reset(4);
    Stimulus stimulus;
    uint32_t epoch[kLanes] = {};
    for (int l = 0; l < kLanes; ++l) stimulus.tuning[l] = random_tuning(rng, unsigned(rng() % 7), epoch[l]);
    long retunes = 0, edges = 0;
    int edge_lane = -1;
    long edge_cycle = -1;
    for (long c = 0; c < 30000; ++c) {
        stimulus.beat = random_beat(rng, 20);
        stimulus.commit = c == 2 ? 0xffu : 0u;
        stimulus.lane_reset = 0;

        // commits and lane resets two, one and zero cycles before an old sample is due
        if (c > 2000 && c % 2000 == 0 && edge_lane < 0) edge_lane = int(rng() % kLanes);
        const long now = bench.cycle();
        if (edge_lane >= 0 && edge_cycle < 0 && bench.next_due(edge_lane) > now + 2) {
            edge_cycle = bench.next_due(edge_lane) - long(edges % 3);
        }
        if (edge_lane >= 0 && now == edge_cycle) {
            stimulus.tuning[edge_lane] = random_tuning(rng, unsigned(rng() % 7), ++epoch[edge_lane]);
            if ((edges / 3) % 2) {
                stimulus.lane_reset = 1u << edge_lane;
            } else {
                stimulus.commit = 1u << edge_lane;
            }
            ++edges;
            ++retunes;
        }
        if (edge_lane >= 0 && now == edge_cycle + 1) {
            // a lane reset ends with a commit in the next cycle
            if (((edges - 1) / 3) % 2) stimulus.commit = 1u << edge_lane;
            edge_lane = -1;
            edge_cycle = -1;
        }
        if (c > 2 && stimulus.commit == 0 && stimulus.lane_reset == 0 && rng() % 1500 == 0) {
            const int l = int(rng() % kLanes);
            stimulus.tuning[l] = random_tuning(rng, unsigned(rng() % 7), ++epoch[l]);
            if (rng() % 6 == 0) stimulus.tuning[l].enable = false;
            if (rng() % 3 == 0) stimulus.beat.valid = false;
            stimulus.commit = 1u << l;
            ++retunes;
        }
        bench.step(stimulus);
    }
    std::printf("  retune: %ld commits in traffic, %ld next to a due sample\n", retunes, edges);
    result.count_check();
    if (retunes < 10 || edges < 6) result.fail("only %ld retunes, %ld next to a due sample", retunes, edges);
    return result.finish(30000L * (kLanes + 1));
}

// lane 3 soft reset in mid-traffic, the other lanes must match a run without it
void run_isolation(VerilatedContext* context, TbResult& result, uint64_t seed, bool with_reset,
                   std::vector<Seen> (&seen)[kLanes]) {
    std::mt19937_64 rng(seed * 11 + 3);
    DdcBench bench(context, result);
    bench.global_reset(4);
    Stimulus stimulus;
    for (int l = 0; l < kLanes; ++l) stimulus.tuning[l] = random_tuning(rng, unsigned(l % 4), unsigned(l));
    const TkdLaneTuning retune = random_tuning(rng, 1, 9);
    const long reset_start = 6000, reset_end = 6040;
    for (long c = 0; c < 14000; ++c) {
        stimulus.beat = random_beat(rng, 15);
        stimulus.commit = c == 1 ? 0xffu : 0u;
        stimulus.lane_reset = 0;
        if (with_reset && c >= reset_start && c < reset_end) {
            stimulus.lane_reset = 1u << 3;
            // a commit while the lane is held is ignored
            if (c == reset_start + 10) stimulus.commit = 1u << 3;
        }
        if (c == reset_end) {
            stimulus.tuning[3] = retune;
            stimulus.commit = 1u << 3;
        }
        bench.step(stimulus);
    }
    for (int l = 0; l < kLanes; ++l) seen[l] = bench.seen(l);
}

int test_lane_reset(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_lane_reset");
    std::vector<Seen> plain[kLanes], reset[kLanes];
    run_isolation(context, result, seed, false, plain);
    auto second = std::make_unique<VerilatedContext>();
    second->fatalOnError(false);
    second->randReset(2);
    second->randSeed(int(seed));
    run_isolation(second.get(), result, seed, true, reset);
    result.count_check();
    if (second->errorCount()) result.fail("%d assertion failures in the run with the reset", second->errorCount());
    for (int l = 0; l < kLanes; ++l) {
        if (l == 3) continue;
        result.count_check();
        if (plain[l].size() != reset[l].size()) {
            result.fail("lane %d: %zu samples with the reset, %zu without", l, reset[l].size(), plain[l].size());
            continue;
        }
        for (size_t n = 0; n < plain[l].size(); ++n) {
            const Seen& a = plain[l][n];
            const Seen& b = reset[l][n];
            result.count_check();
            if (a.cycle != b.cycle || a.sample.i != b.sample.i || a.sample.q != b.sample.q || a.sample.seq != b.sample.seq ||
                a.sample.epoch != b.sample.epoch) {
                result.fail("lane %d sample %zu differs when lane 3 is reset", l, n);
                break;
            }
        }
    }
    result.count_check();
    if (plain[0].size() < 100) result.fail("lane 0: only %zu samples", plain[0].size());
    result.count_check();
    if (!reset[3].empty() && reset[3].back().sample.epoch != 9) result.fail("lane 3 did not restart after the reset");
    return result.finish(10000);
}

// global reset in mid-traffic, commit and beat in the first cycle after it
int test_global_reset(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_global_reset");
    std::mt19937_64 rng(seed * 11 + 4);
    DdcBench bench(context, result);
    bench.global_reset(3);
    Stimulus stimulus;
    for (int l = 0; l < kLanes; ++l) stimulus.tuning[l] = random_tuning(rng, unsigned(l % 7), 1);
    for (int round = 0; round < 3; ++round) {
        for (long c = 0; c < 5000; ++c) {
            stimulus.beat = random_beat(rng, 10);
            if (c == 0) stimulus.beat.valid = true;
            stimulus.commit = c == 0 ? 0xffu : 0u;
            bench.step(stimulus);
        }
        bench.global_reset(1 + round * 2, &rng);
        for (int l = 0; l < kLanes; ++l) stimulus.tuning[l] = random_tuning(rng, unsigned((l + round) % 7), unsigned(round + 2));
    }
    for (int l = 0; l < kLanes; ++l) expect_outputs(bench, result, l, 5);
    return result.finish(15000L * (kLanes + 1));
}

// passband tones land at the expected frequency and level
int test_spectral(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_spectral");
    std::mt19937_64 rng(seed * 11 + 5);
    DdcBench bench(context, result);
    bench.global_reset(4);

    constexpr int kPoints = 256;
    constexpr int kSettle = 48;
    constexpr double kAmplitude = 1800.0;
    const uint32_t tone = uint32_t(rng());
    const unsigned dcodes[kLanes] = {0, 1, 2, 3, 4, 5, 6, 2};
    int bins[kLanes];
    Stimulus stimulus;
    for (int l = 0; l < kLanes; ++l) {
        const unsigned decimation = 4u << dcodes[l];
        const int limit = kPoints / 4 - 4;
        do {
            bins[l] = int(rng() % (2 * limit + 1)) - limit;
        } while (bins[l] == 0);

        // the nco word puts the tone exactly on bin k of the output spectrum
        const int64_t step = (int64_t(1) << 32) / (int64_t(decimation) * kPoints);
        stimulus.tuning[l].enable = true;
        stimulus.tuning[l].dcode = dcodes[l];
        stimulus.tuning[l].word = uint32_t(int64_t(tone) - int64_t(bins[l]) * step);
        stimulus.tuning[l].gain = l == 7 ? 300 : 256;
        stimulus.tuning[l].epoch = unsigned(l);
    }

    uint32_t phase = 0;
    const long cycles = long(kPoints + kSettle + 4) * 256 * 10 / 9 + 400;
    for (long c = 0; c < cycles; ++c) {
        stimulus.commit = c == 0 ? 0xffu : 0u;
        stimulus.beat.valid = rng() % 10 != 0;
        const double angle = 2 * M_PI * double(phase) / 4294967296.0;
        stimulus.beat.i = int(std::lround(kAmplitude * std::cos(angle)));
        stimulus.beat.q = int(std::lround(kAmplitude * std::sin(angle)));
        if (stimulus.beat.valid) phase += tone;
        bench.step(stimulus);
    }

    for (int l = 0; l < kLanes; ++l) {
        const std::vector<Seen>& seen = bench.seen(l);
        result.count_check();
        if (int(seen.size()) < kSettle + kPoints) {
            result.fail("lane %d: %zu samples", l, seen.size());
            continue;
        }
        std::vector<std::complex<double>> spectrum(kPoints);
        for (int k = 0; k < kPoints; ++k) {
            std::complex<double> sum = 0;
            for (int n = 0; n < kPoints; ++n) {
                const Seen& s = seen[kSettle + n];
                sum += std::complex<double>(s.sample.i, s.sample.q) * std::polar(1.0, -2 * M_PI * double(k * n) / kPoints);
            }
            spectrum[k] = sum / double(kPoints);
        }
        int peak = 0;
        double other = 0;
        for (int k = 0; k < kPoints; ++k) {
            if (std::abs(spectrum[k]) > std::abs(spectrum[peak])) peak = k;
        }
        for (int k = 0; k < kPoints; ++k) {
            if (k != peak) other = std::max(other, std::abs(spectrum[k]));
        }
        const int want = (bins[l] + kPoints) % kPoints;
        const std::vector<int64_t>& droop = TkdDdcLaneModel::droop(dcodes[l]);
        double droop_sum = 0;
        for (int64_t tap : droop) droop_sum += double(tap);
        const double gain = 32767.0 / 4096.0 * droop_sum / 16384.0 * stimulus.tuning[l].gain / 256.0;
        const double level_db = 20 * std::log10(std::abs(spectrum[peak]) / (kAmplitude * gain));
        const double spur_db = 20 * std::log10(std::abs(spectrum[peak]) / std::max(other, 1e-9));
        std::printf("  lane %d D %u: tone at bin %d (expected %d), level %+.4f dB, largest spur -%.1f dBc\n", l,
                    4u << dcodes[l], peak, want, level_db, spur_db);

        // passband flatness is within 0.0011 dB, rounding and the 12-bit phase leave well under 0.02 dB
        result.count_check();
        if (peak != want) result.fail("lane %d: tone at bin %d, expected %d", l, peak, want);
        result.count_check();
        if (std::fabs(level_db) > 0.05) result.fail("lane %d: level %+.4f dB", l, level_db);

        // a 12-bit phase and 16-bit sine give spurs near -72 dBc, so 60 dBc leaves margin
        result.count_check();
        if (spur_db < 60) result.fail("lane %d: spur at -%.1f dBc", l, spur_db);
    }
    return result.finish(cycles);
}

// carriers from the channel model, each lane tuned to one, output power against the carrier power
int test_carriers(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "ddc_carriers");
    const std::string base = tb_case_dir() + "/ddc_multi";
    std::ifstream data(base + ".bin", std::ios::binary);
    std::ifstream truth(base + ".txt");
    std::vector<Beat> stream;
    int16_t pair[2];
    while (data && data.read(reinterpret_cast<char*>(pair), sizeof(pair))) stream.push_back({true, pair[0], pair[1]});
    struct Carrier {
        double offset, rate, rolloff, power_db;
    };
    std::vector<Carrier> carriers;
    std::string line;
    while (truth && std::getline(truth, line)) {
        std::istringstream fields(line);
        std::string key;
        fields >> key;
        Carrier carrier;
        if (key == "carrier" && fields >> carrier.offset >> carrier.rate >> carrier.rolloff >> carrier.power_db) {
            carriers.push_back(carrier);
        }
    }
    result.count_check();
    if (stream.empty() || carriers.empty() || int(carriers.size()) > kLanes) {
        result.fail("scenario ddc_multi not generated");
        return result.finish(1);
    }

    // decimation as the lane controller picks it: largest D with fs/D at least twice the occupied band
    constexpr double kFs = 450e6;
    std::mt19937_64 rng(seed * 11 + 6);
    DdcBench bench(context, result);
    bench.global_reset(4);
    Stimulus stimulus;
    for (size_t l = 0; l < carriers.size(); ++l) {
        const double band = carriers[l].rate * (1 + carriers[l].rolloff);
        unsigned dcode = 0;
        for (unsigned code = 0; code <= 6; ++code) {
            if (kFs / double(4u << code) >= 2 * band) dcode = code;
        }
        const double turns = carriers[l].offset / kFs;
        stimulus.tuning[l].enable = true;
        stimulus.tuning[l].dcode = dcode;
        stimulus.tuning[l].word = uint32_t(int64_t(std::llround(turns * 4294967296.0)));
        stimulus.tuning[l].gain = 256;
        stimulus.tuning[l].epoch = unsigned(l);
    }
    size_t next = 0;
    for (long c = 0; next < stream.size(); ++c) {
        stimulus.commit = c == 0 ? 0xffu : 0u;
        stimulus.beat = stream[next];
        stimulus.beat.valid = c == 0 || rng() % 8 != 0;
        if (stimulus.beat.valid) ++next;
        bench.step(stimulus);
    }
    for (int c = 0; c < 100; ++c) {
        stimulus.beat.valid = false;
        bench.step(stimulus);
    }

    for (size_t l = 0; l < carriers.size(); ++l) {
        const std::vector<Seen>& seen = bench.seen(int(l));
        const size_t settle = 64;
        result.count_check();
        if (seen.size() < settle + 256) {
            result.fail("lane %zu: %zu samples", l, seen.size());
            continue;
        }
        double power = 0;
        for (size_t n = settle; n < seen.size(); ++n) {
            power += double(seen[n].sample.i) * seen[n].sample.i + double(seen[n].sample.q) * seen[n].sample.q;
        }
        power /= double(seen.size() - settle);
        double droop_sum = 0;
        for (int64_t tap : TkdDdcLaneModel::droop(stimulus.tuning[l].dcode)) droop_sum += double(tap);
        const double gain = 32767.0 / 4096.0 * droop_sum / 16384.0;
        const double expected = std::pow(10, carriers[l].power_db / 10) * 2048.0 * 2048.0 * gain * gain;
        const double error_db = 10 * std::log10(power / expected);
        std::printf("  lane %zu D %u: %zu samples, power %+.3f dB from the carrier\n", l, 4u << stimulus.tuning[l].dcode,
                    seen.size(), error_db);

        // a power estimate over a few hundred samples of a shaped random carrier scatters by about 0.2 dB
        result.count_check();
        if (std::fabs(error_db) > 0.5) result.fail("lane %zu: power %+.3f dB from the carrier", l, error_db);
    }
    return result.finish(long(stream.size()));
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    int status = 0;
    auto run = [&](int (*test)(VerilatedContext*, uint64_t)) {
        auto context = std::make_unique<VerilatedContext>();
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
        status |= test(context.get(), seed);
    };
    run(test_decimations);
    run(test_retune);
    run(test_lane_reset);
    run(test_global_reset);
    run(test_spectral);
    run(test_carriers);
    return status;
}
