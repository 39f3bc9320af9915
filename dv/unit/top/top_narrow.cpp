#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <memory>
#include <vector>

#include "tkd_block_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_regs.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// the rate accuracy target of tkd_cyc holds at C = 8,192, so both lanes capture with CLEN 2
constexpr unsigned kClen = 2;
constexpr unsigned kQuota = 10;
constexpr double kRateWithin = 2.5e-4;
constexpr uint64_t kNarrowBeats = 4000000;

// scenario carriers in order, with the decimation code that the claim must give each
const unsigned kNarrowDcodes[] = {6, 5};

tkd_block::GlobalSettings narrow_settings() {
    tkd_block::GlobalSettings settings = compared_settings(1);
    settings.psd = {0x1A9, 0x100, 0x0AA, 4};

    // a short settle brings the D = 256 acquisition record within the run. The rate comes from the capture
    // and does not depend on it.
    settings.settle = 512;
    return settings;
}

const Carrier* nearest_carrier(const Truth& truth, uint32_t word, size_t& index) {
    const double bin = double(int32_t(word)) / 1048576.0;
    const Carrier* best = nullptr;
    for (size_t c = 0; c < truth.carriers.size(); ++c) {
        const Carrier& carrier = truth.carriers[c];
        if (!best || std::fabs(carrier.offset_hz / kBinHz - bin) < std::fabs(best->offset_hz / kBinHz - bin)) {
            best = &carrier;
            index = c;
        }
    }
    return best;
}

struct RateTally {
    unsigned within = 0;
    unsigned wrong = 0;
    double worst = 0;
};

void judge_rate(TopBench& bench, const char* where, int lane, uint32_t rate, double want, RateTally& tally) {
    const double error = (double(rate) - want) / want;
    bench.result.count_check();
    if (std::fabs(error) <= kRateWithin) {
        ++tally.within;
    } else {
        ++tally.wrong;
        bench.result.fail("lane %d: %s RATE 0x%08x is %.2e from the carrier's 0x%08x", lane, where, rate, error,
                          uint32_t(want));
    }
    if (std::fabs(error) > std::fabs(tally.worst)) tally.worst = error;
}

// a 0.38 Msym/s carrier at D = 256 and a 0.7 Msym/s carrier at D = 128, both claimed from the first table
int test_narrow_rates(TopBench& bench) {
    const char* name = "top_narrow_rates";
    Scenario scenario = load_scenario(bench, name);
    if (!scenario.loaded) return 1;
    bench.result.count_check();
    if (scenario.truth.carriers.size() != 2) {
        bench.result.fail("two carriers expected");
        return 1;
    }
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    const tkd_block::GlobalSettings settings = narrow_settings();
    program_settings(bench, settings);

    std::vector<std::unique_ptr<ComparedLane>> lanes;
    std::vector<ComparedLane*> all;
    for (int index = 0; index < 2; ++index) {
        lanes.emplace_back(new ComparedLane);
        lanes.back()->lane = index;
        all.push_back(lanes.back().get());
    }
    for (ComparedLane* lane : all) start_compared_lane(bench, *lane, kClen, kQuota, int(kQuota) * lane->lane);
    bench.result.count_check();
    if (field(bench.read(0x050), 16, 16) != 0) {
        bench.result.fail("a table was published before the last commit");
        return 1;
    }
    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    const std::vector<tkd_block::Tuning> tunings = block.claim_lanes({0, 1}, 1);

    // RATE is judged in every state that has a rate in force
    std::vector<RateTally> register_tally(2);
    std::vector<double> want_rate(2, 0.0);
    std::vector<const Carrier*> carriers(2, nullptr);
    for (int lane = 0; lane < 2; ++lane) {
        size_t index = 0;
        carriers[lane] = nearest_carrier(scenario.truth, tunings[lane].word, index);
        want_rate[lane] = rate_word(carriers[lane]->symbol_rate, tunings[lane].dcode);
        std::printf("  lane %d claims entry %d width %u, D %u, carrier %.3f Msym/s at %.1f MHz, rate word 0x%08x\n",
                    lane, tunings[lane].entry, tunings[lane].width, 4u << tunings[lane].dcode,
                    carriers[lane]->symbol_rate / 1e6, carriers[lane]->offset_hz / 1e6, uint32_t(want_rate[lane]));
        bench.result.count_check();
        if (tunings[lane].entry < 0 || tunings[lane].dcode != kNarrowDcodes[index]) {
            bench.result.fail("lane %d: the model claim gives dcode %u for carrier %zu, the scenario wants %u", lane,
                              tunings[lane].dcode, index, kNarrowDcodes[index]);
            return 0;
        }
    }
    std::vector<uint32_t> last_judged(2, 0);
    std::vector<unsigned> last_epoch(2, 16);
    auto judged = [&] {
        bool done = true;
        for (ComparedLane* lane : all) {
            done &= lane->collector->data_bursts() >= 1;
            const int state = lane->trace.last();
            if (state < kAdmit || state > kReclass) continue;
            const uint32_t rate = bench.read(lane_addr(lane->lane, kRate));
            const unsigned epoch = epoch_of(lane->trace.status);
            if (epoch == last_epoch[lane->lane] && rate == last_judged[lane->lane]) continue;
            last_epoch[lane->lane] = epoch;
            last_judged[lane->lane] = rate;
            std::printf("  lane %d epoch %u: RATE 0x%08x in state %d\n", lane->lane, epoch, rate, state);
            judge_rate(bench, "register", lane->lane, rate, want_rate[lane->lane], register_tally[lane->lane]);
        }
        return done;
    };
    run_compared(bench, all, name, judged, 0, kNarrowBeats);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    std::printf("  run ended at beat %" PRIu64 "\n", end_beat);

    for (ComparedLane* lane : all) {
        const int index = lane->lane;
        bench.result.count_check();
        if (lane->collector->bursts.empty()) {
            bench.result.fail("lane %d: no record by beat %" PRIu64, index, end_beat);
            continue;
        }

        // records of bursts that reached the demodulator carry the rate in force, failures before admission
        // report it unknown
        RateTally record_tally;
        unsigned unknown = 0;
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            const Record& r = seen.record;
            if (r.symbol_count == 0) {
                ++unknown;
                continue;
            }
            judge_rate(bench, "record", index, r.rate, want_rate[index], record_tally);
        }
        std::printf("  lane %d: RATE register %u within %.1e and %u wrong, records %u within, %u wrong and %u "
                    "without symbols, worst error %.2e\n", index, register_tally[index].within, kRateWithin,
                    register_tally[index].wrong, record_tally.within, record_tally.wrong, unknown,
                    std::fabs(record_tally.worst) > std::fabs(register_tally[index].worst) ? record_tally.worst
                                                                                          : register_tally[index].worst);

        // T0 from the first record, every later epoch is a retry on the same tuning
        const Record& first = lane->collector->bursts.front().record;
        const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
        bench.result.count_check();
        if (t0 < block.period_end(1) || t0 < lane->commit_beat) {
            bench.result.fail("lane %d: T0 %" PRIu64 " before the first table at beat %" PRIu64, index, t0,
                              block.period_end(1));
            continue;
        }
        tkd_block::LaneModel& model = block.lane(unsigned(index));
        model.tune(lane->bank, tunings[index], t0);
        block.run_lane(unsigned(index), end_beat);
        for (const tkd_block::Attempt& attempt : model.attempts()) {
            std::printf("  lane %d model attempt of epoch %u: capture %u, status %u, rate 0x%08x (%.2e from the "
                        "carrier)\n", index, attempt.epoch, attempt.capture_start, attempt.analysis.status,
                        attempt.analysis.rate, (double(attempt.analysis.rate) - want_rate[index]) / want_rate[index]);
        }
        std::vector<unsigned> epochs;
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            if (std::find(epochs.begin(), epochs.end(), seen.record.epoch) == epochs.end()) {
                epochs.push_back(seen.record.epoch);
            }
        }
        unsigned mismatched = 0;
        for (unsigned epoch : epochs) mismatched += compare_lane(bench, name, *lane, 0, model.bursts(), epoch);
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            const Record& r = seen.record;
            std::printf("  lane %d record: epoch %u burst %u, lane samples %u + %u, %u symbols, ACQUISITION %d REJECT %d "
                        "ERROR %d, class %s, RATE 0x%08x\n", index, r.epoch, r.burst, r.first_seq, r.sample_count,
                        r.symbol_count, r.acquisition, r.reject, r.error, tkd_block::class_name(r.cls), r.rate);
        }
        check_sequence(bench, *lane);
        bench.result.count_check();
        if (mismatched) bench.result.fail("lane %d: %u records differ from the model", index, mismatched);
    }
    return 0;
}

const TopTestAdd kNarrowRates("top_narrow_rates", test_narrow_rates, 4800000, 20);

// scenario carriers of top_narrow_classes in order, both claimed at D = 256
const unsigned kClassCarriers[] = {3, 6};
constexpr unsigned kClassDcode = 6;
constexpr uint64_t kClassBeats = 5000000;

// an 8PSK and a 16QAM carrier of about 0.5 Msym/s at D = 256, where the auto lane gain must bring the lane
// and the equalizer to their design level for the class to be right
int test_narrow_classes(TopBench& bench) {
    const char* name = "top_narrow_classes";
    Scenario scenario = load_scenario(bench, name);
    if (!scenario.loaded) return 1;
    bench.result.count_check();
    if (scenario.truth.carriers.size() != 2) {
        bench.result.fail("two carriers expected");
        return 1;
    }
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    const tkd_block::GlobalSettings settings = narrow_settings();
    program_settings(bench, settings);

    std::vector<std::unique_ptr<ComparedLane>> lanes;
    std::vector<ComparedLane*> all;
    for (int index = 0; index < 2; ++index) {
        lanes.emplace_back(new ComparedLane);
        lanes.back()->lane = index;
        all.push_back(lanes.back().get());
    }
    for (ComparedLane* lane : all) start_compared_lane(bench, *lane, kClen, kQuota, int(kQuota) * lane->lane);
    bench.result.count_check();
    if (field(bench.read(0x050), 16, 16) != 0) {
        bench.result.fail("a table was published before the last commit");
        return 1;
    }
    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    const std::vector<tkd_block::Tuning> tunings = block.claim_lanes({0, 1}, 1);

    std::vector<double> want_rate(2, 0.0);
    std::vector<unsigned> want_class(2, 0);
    for (int lane = 0; lane < 2; ++lane) {
        size_t index = 0;
        const Carrier* carrier = nearest_carrier(scenario.truth, tunings[lane].word, index);
        want_rate[lane] = rate_word(carrier->symbol_rate, tunings[lane].dcode);
        want_class[lane] = kClassCarriers[index];
        std::printf("  lane %d claims entry %d width %u power 0x%03x, D %u, carrier %.3f Msym/s %s, rate word 0x%08x\n",
                    lane, tunings[lane].entry, tunings[lane].width, tunings[lane].band_power,
                    4u << tunings[lane].dcode, carrier->symbol_rate / 1e6, tkd_block::class_name(want_class[lane]),
                    uint32_t(want_rate[lane]));
        bench.result.count_check();
        if (tunings[lane].entry < 0 || tunings[lane].dcode != kClassDcode) {
            bench.result.fail("lane %d: the model claim gives dcode %u, the scenario wants %u", lane,
                              tunings[lane].dcode, kClassDcode);
            return 0;
        }
    }

    // until both lanes have written a data burst
    while (bench.alive() && bench.adc.beats_since_reset < kClassBeats) {
        serve_compared(bench, all);
        bool done = true;
        for (ComparedLane* lane : all) done &= lane->collector->data_bursts() >= 1;
        if (done) break;
    }
    const uint64_t end_beat = bench.adc.beats_since_reset;
    std::printf("  run ended at beat %" PRIu64 "\n", end_beat);

    for (ComparedLane* lane : all) {
        const int index = lane->lane;
        bench.result.count_check();
        if (lane->collector->data_bursts() == 0) {
            bench.result.fail("lane %d: no data burst by beat %" PRIu64, index, end_beat);
            continue;
        }
        const Record& first = lane->collector->bursts.front().record;
        const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
        bench.result.count_check();
        if (t0 < block.period_end(1) || t0 < lane->commit_beat) {
            bench.result.fail("lane %d: T0 %" PRIu64 " before the first table at beat %" PRIu64, index, t0,
                              block.period_end(1));
            continue;
        }
        tkd_block::LaneModel& model = block.lane(unsigned(index));
        model.tune(lane->bank, tunings[index], t0);
        block.run_lane(unsigned(index), end_beat);
        std::printf("  lane %d: lane gain 0x%04x from DET_POWER 0x%03x\n", index, model.tuning().gain,
                    tunings[index].band_power);
        for (const tkd_block::Attempt& attempt : model.attempts()) {
            std::printf("  lane %d model attempt of epoch %u: status %u, rate 0x%08x, %zu decisions", index,
                        attempt.epoch, attempt.analysis.status, attempt.analysis.rate, attempt.decisions.size());
            for (const tkd_demod::Decision& decision : attempt.decisions) {
                std::printf(" %s", tkd_block::class_name(decision.result.cls));
            }
            std::printf("\n");
        }

        std::vector<unsigned> epochs;
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            if (std::find(epochs.begin(), epochs.end(), seen.record.epoch) == epochs.end()) {
                epochs.push_back(seen.record.epoch);
            }
        }
        unsigned mismatched = 0;
        for (unsigned epoch : epochs) mismatched += compare_lane(bench, name, *lane, 0, model.bursts(), epoch);
        unsigned right = 0;
        unsigned data = 0;
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            const Record& r = seen.record;
            std::printf("  lane %d record: epoch %u burst %u, lane samples %u + %u, %u symbols, ACQUISITION %d REJECT %d "
                        "ERROR %d, class %s, RATE 0x%08x, SNR %.2f dB\n", index, r.epoch, r.burst, r.first_seq,
                        r.sample_count, r.symbol_count, r.acquisition, r.reject, r.error, tkd_block::class_name(r.cls),
                        r.rate, r.snr / 256.0);
            if (r.acquisition || r.symbol_count == 0) continue;
            ++data;
            right += r.cls == want_class[index];
            const double error = (double(r.rate) - want_rate[index]) / want_rate[index];
            bench.result.count_check();
            if (std::fabs(error) > kRateWithin) {
                bench.result.fail("lane %d: record RATE 0x%08x is %.2e from the carrier's", index, r.rate, error);
            }
        }
        check_sequence(bench, *lane);
        bench.result.count_check();
        if (mismatched) bench.result.fail("lane %d: %u records differ from the model", index, mismatched);
        bench.result.count_check();
        if (right != data) {
            bench.result.fail("lane %d: %u of %u data bursts of class %s", index, right, data,
                              tkd_block::class_name(want_class[index]));
        }
    }
    return 0;
}

const TopTestAdd kNarrowClasses("top_narrow_classes", test_narrow_classes, 5600000, 16);

}  // namespace
