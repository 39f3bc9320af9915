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
// the 0.38 Msym/s lane writes its first data burst near beat 4,450,000
constexpr uint64_t kNarrowBeats = 4700000;
constexpr unsigned kAnalysisConfirmed = 5;

tkd_block::GlobalSettings narrow_settings() {
    tkd_block::GlobalSettings settings = compared_settings(1, 0x100, 4);

    // a short settle brings the D = 256 acquisition record within the run. The rate comes from the capture
    // and does not depend on it.
    settings.settle = 512;
    return settings;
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

// two auto lanes claimed from the first table with C = 8,192, each with the scenario carrier of its claim
struct NarrowRun {
    const char* name = nullptr;
    Scenario scenario;
    tkd_block::GlobalSettings settings = narrow_settings();
    std::unique_ptr<tkd_block::BlockModel> block;
    std::vector<std::unique_ptr<ComparedLane>> lanes;
    std::vector<ComparedLane*> all;
    std::vector<tkd_block::Tuning> tunings;
    std::vector<double> want_rate;
};

// the claims of the model give each lane its entry and D, which must follow the decimation rule of tkd_sch
bool start_narrow(TopBench& bench, const char* name, NarrowRun& run) {
    run.name = name;
    run.scenario = load_scenario(bench, name);
    if (!run.scenario.loaded) return false;
    bench.result.count_check();
    if (run.scenario.truth.carriers.size() != 2) {
        bench.result.fail("%s: two carriers expected", name);
        return false;
    }
    program_block(bench, run.scenario, run.settings);

    for (int index = 0; index < 2; ++index) {
        run.lanes.emplace_back(new ComparedLane);
        run.lanes.back()->lane = index;
        run.all.push_back(run.lanes.back().get());
    }
    for (ComparedLane* lane : run.all) start_compared_lane(bench, *lane, kClen, kQuota, int(kQuota) * lane->lane);
    bench.result.count_check();
    if (field(bench.read(0x050), 16, 16) != 0) {
        bench.result.fail("%s: a table was published before the last commit", name);
        return false;
    }
    tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    run.block.reset(new tkd_block::BlockModel(adc, run.settings));
    run.tunings = run.block->claim_lanes({0, 1}, 1);

    bool claimed = true;
    for (int lane = 0; lane < 2; ++lane) {
        const tkd_block::Tuning& tuning = run.tunings[lane];
        const Carrier* carrier = tuning.entry < 0 ? nullptr : tuned_carrier(run.scenario.truth, tuning.word);
        run.want_rate.push_back(carrier ? rate_word(carrier->symbol_rate, tuning.dcode) : 0.0);
        bench.result.count_check();
        if (!carrier) {
            bench.result.fail("%s lane %d: the model claims entry %d, which holds no carrier of the scenario", name,
                              lane, tuning.entry);
            claimed = false;
            continue;
        }
        const double occupied = carrier->symbol_rate * (1 + carrier->rolloff) / kBinHz;
        std::printf("  lane %d claims entry %d width %u power 0x%03x, D %u (rule %u), carrier %.3f Msym/s %s at %.1f "
                    "MHz of %.2f bins, rate word 0x%08x\n", lane, tuning.entry, tuning.width, tuning.band_power,
                    4u << tuning.dcode, 4u << dcode_for(tuning.width), carrier->symbol_rate / 1e6,
                    carrier->modulation.c_str(), carrier->offset_hz / 1e6, occupied, uint32_t(run.want_rate[lane]));
        bench.result.count_check();
        if (tuning.dcode != dcode_for(tuning.width)) {
            bench.result.fail("%s lane %d: the model claim gives dcode %u for width %u, the rule gives %u", name, lane,
                              tuning.dcode, tuning.width, dcode_for(tuning.width));
        }
    }
    return claimed;
}

// T0 from the lane's first record, then the model of the lane run to the end beat
bool run_lane_model(TopBench& bench, NarrowRun& run, const ComparedLane& lane, uint64_t end_beat) {
    bench.result.count_check();
    if (lane.collector->bursts.empty()) {
        bench.result.fail("%s lane %d: no record by beat %" PRIu64, run.name, lane.lane, end_beat);
        return false;
    }

    // every later epoch is a retry on the same tuning
    const Record& first = lane.collector->bursts.front().record;
    const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    bench.result.count_check();
    if (t0 < run.block->period_end(1) || t0 < lane.commit_beat) {
        bench.result.fail("%s lane %d: T0 %" PRIu64 " before the first table at beat %" PRIu64, run.name, lane.lane,
                          t0, run.block->period_end(1));
        return false;
    }
    tkd_block::LaneModel& model = run.block->lane(unsigned(lane.lane));
    model.tune(lane.bank, run.tunings[lane.lane], t0);
    run.block->run_lane(unsigned(lane.lane), end_beat);
    return true;
}

// records of every epoch against the model's bursts, the sequence tags, and the classes against the scenario
unsigned compare_narrow_records(TopBench& bench, NarrowRun& run, const ComparedLane& lane) {
    const unsigned mismatched = compare_epochs(bench, run.name, lane, run.block->lane(unsigned(lane.lane)).bursts());
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s lane %d: %u records differ from the model", run.name, lane.lane, mismatched);
    const uint32_t word = run.tunings[lane.lane].word;
    check_truth_classes(bench, run.name, run.scenario, lane, [word](const Record&) { return word; });
    return mismatched;
}

// RATE, OFFSET and STATUS at the end against the model's last admitted attempt
void compare_narrow_registers(TopBench& bench, NarrowRun& run, const ComparedLane& lane) {
    tkd_block::LaneModel& model = run.block->lane(unsigned(lane.lane));
    const tkd_block::Attempt* admitted = nullptr;
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        if (attempt.rate_known) admitted = &attempt;
    }
    const uint32_t status = bench.read(lane_addr(lane.lane, kStatus));
    const uint32_t rate = bench.read(lane_addr(lane.lane, kRate));
    const uint32_t offset = bench.read(lane_addr(lane.lane, kOffset));
    std::printf("  lane %d at the end: STATUS 0x%08x (state %d, DCODE %u, EPOCH %u, HINT %u, ANALYSIS %u), RATE 0x%08x "
                "OFFSET 0x%08x; model %s", lane.lane, status, state_of(status), dcode_of(status), epoch_of(status),
                field(status, 12, 2), field(status, 28, 3), rate, offset, admitted ? "admits epoch" : "admits no attempt");
    if (admitted) {
        std::printf(" %u with RATE 0x%08x OFFSET 0x%08x HINT %u", admitted->epoch, admitted->analysis.rate,
                    admitted->analysis.offset, admitted->analysis.hint);
    }
    std::printf("\n");

    bench.result.count_check();
    if (dcode_of(status) != model.dcode()) {
        bench.result.fail("%s lane %d: STATUS.DCODE %u, the model claim gives %u", run.name, lane.lane, dcode_of(status),
                          model.dcode());
    }
    bench.result.count_check();
    if (!admitted) {
        if (rate != 0 || offset != 0) {
            bench.result.fail("%s lane %d: RATE 0x%08x OFFSET 0x%08x, the model takes no rate", run.name, lane.lane,
                              rate, offset);
        }
        return;
    }
    if (rate != admitted->analysis.rate || offset != admitted->analysis.offset) {
        bench.result.fail("%s lane %d: RATE 0x%08x OFFSET 0x%08x, model 0x%08x 0x%08x", run.name, lane.lane, rate, offset,
                          admitted->analysis.rate, admitted->analysis.offset);
    }

    // a lane that streams holds the attempt that took its rate
    const int state = state_of(status);
    if (state < kAcquire || state > kReclass) return;
    bench.result.count_check();
    if (epoch_of(status) != admitted->epoch || field(status, 12, 2) != admitted->analysis.hint ||
        field(status, 28, 3) != kAnalysisConfirmed) {
        bench.result.fail("%s lane %d: STATUS 0x%08x in state %d, the model admits epoch %u with HINT %u (ANALYSIS "
                          "CONFIRMED)", run.name, lane.lane, status, state, admitted->epoch, admitted->analysis.hint);
    }
}

// a 0.38 Msym/s and a 0.7 Msym/s carrier, both claimed from the first table
int test_narrow_rates(TopBench& bench) {
    const char* name = "top_narrow_rates";
    NarrowRun run;
    if (!start_narrow(bench, name, run)) return 0;

    // RATE is judged in every state that has a rate in force
    std::vector<RateTally> register_tally(2);
    std::vector<uint32_t> last_judged(2, 0);
    std::vector<unsigned> last_epoch(2, 16);
    auto judged = [&] {
        bool done = true;
        for (ComparedLane* lane : run.all) {
            done &= lane->collector->data_bursts() >= 1;
            const int state = lane->trace.last();
            if (state < kAdmit || state > kReclass) continue;
            const uint32_t rate = bench.read(lane_addr(lane->lane, kRate));
            const unsigned epoch = epoch_of(lane->trace.status);
            if (epoch == last_epoch[lane->lane] && rate == last_judged[lane->lane]) continue;
            last_epoch[lane->lane] = epoch;
            last_judged[lane->lane] = rate;
            std::printf("  lane %d epoch %u: RATE 0x%08x in state %d\n", lane->lane, epoch, rate, state);
            judge_rate(bench, "register", lane->lane, rate, run.want_rate[lane->lane], register_tally[lane->lane]);
        }
        return done;
    };
    run_compared(bench, run.all, name, judged, 0, kNarrowBeats);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    std::printf("  run ended at beat %" PRIu64 "\n", end_beat);

    for (ComparedLane* lane : run.all) {
        const int index = lane->lane;
        if (!run_lane_model(bench, run, *lane, end_beat)) continue;

        // records of bursts that reached the demodulator carry the rate in force, failures before admission
        // report it unknown
        RateTally record_tally;
        unsigned unknown = 0;
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            const Record& r = seen.record;
            std::printf("  lane %d record: epoch %u burst %u, lane samples %u + %u, %u symbols, ACQUISITION %d REJECT %d "
                        "ERROR %d, class %s, RATE 0x%08x\n", index, r.epoch, r.burst, r.first_seq, r.sample_count,
                        r.symbol_count, r.acquisition, r.reject, r.error, tkd_block::class_name(r.cls), r.rate);
            if (r.symbol_count == 0) {
                ++unknown;
                continue;
            }
            judge_rate(bench, "record", index, r.rate, run.want_rate[index], record_tally);
        }
        std::printf("  lane %d: RATE register %u within %.1e and %u wrong, records %u within, %u wrong and %u "
                    "without symbols, worst error %.2e\n", index, register_tally[index].within, kRateWithin,
                    register_tally[index].wrong, record_tally.within, record_tally.wrong, unknown,
                    std::fabs(record_tally.worst) > std::fabs(register_tally[index].worst) ? record_tally.worst
                                                                                          : register_tally[index].worst);
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            std::printf("  lane %d model attempt of epoch %u: capture %u, status %u, quality %d, rate 0x%08x (%.2e from "
                        "the carrier)\n", index, attempt.epoch, attempt.capture_start, attempt.analysis.status,
                        attempt.analysis.quality, attempt.analysis.rate,
                        (double(attempt.analysis.rate) - run.want_rate[index]) / run.want_rate[index]);
        }
        compare_narrow_registers(bench, run, *lane);
        compare_narrow_records(bench, run, *lane);
    }
    return 0;
}

const TopTestAdd kNarrowRates("top_narrow_rates", test_narrow_rates, 5600000, 20);

constexpr uint64_t kClassBeats = 5000000;

// an 8PSK and a 16QAM carrier of about 0.5 Msym/s at D = 256, where the auto lane gain must bring the lane
// and the equalizer to their design level for the class to be right
int test_narrow_classes(TopBench& bench) {
    const char* name = "top_narrow_classes";
    NarrowRun run;
    if (!start_narrow(bench, name, run)) return 0;

    // until both lanes have written a data burst
    auto written = [&] {
        bool done = true;
        for (ComparedLane* lane : run.all) done &= lane->collector->data_bursts() >= 1;
        return done;
    };
    run_compared(bench, run.all, name, written, 0, kClassBeats);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    std::printf("  run ended at beat %" PRIu64 "\n", end_beat);

    for (ComparedLane* lane : run.all) {
        const int index = lane->lane;
        bench.result.count_check();
        if (lane->collector->data_bursts() == 0) {
            bench.result.fail("lane %d: no data burst by beat %" PRIu64, index, end_beat);
            continue;
        }
        if (!run_lane_model(bench, run, *lane, end_beat)) continue;
        tkd_block::LaneModel& model = run.block->lane(unsigned(index));
        std::printf("  lane %d: lane gain 0x%04x from DET_POWER 0x%03x\n", index, model.tuning().gain,
                    run.tunings[index].band_power);
        for (const tkd_block::Attempt& attempt : model.attempts()) {
            std::printf("  lane %d model attempt of epoch %u: status %u, rate 0x%08x, %zu decisions", index,
                        attempt.epoch, attempt.analysis.status, attempt.analysis.rate, attempt.decisions.size());
            for (const tkd_demod::Decision& decision : attempt.decisions) {
                std::printf(" %s", tkd_block::class_name(decision.result.cls));
            }
            std::printf("\n");
        }
        for (const BurstCollector::Seen& seen : lane->collector->bursts) {
            const Record& r = seen.record;
            std::printf("  lane %d record: epoch %u burst %u, lane samples %u + %u, %u symbols, ACQUISITION %d REJECT %d "
                        "ERROR %d, class %s, RATE 0x%08x, SNR %.2f dB\n", index, r.epoch, r.burst, r.first_seq,
                        r.sample_count, r.symbol_count, r.acquisition, r.reject, r.error, tkd_block::class_name(r.cls),
                        r.rate, r.snr / 256.0);
            if (r.acquisition || r.symbol_count == 0) continue;
            const double error = (double(r.rate) - run.want_rate[index]) / run.want_rate[index];
            bench.result.count_check();
            if (std::fabs(error) > kRateWithin) {
                bench.result.fail("lane %d: record RATE 0x%08x is %.2e from the carrier's", index, r.rate, error);
            }
        }
        compare_narrow_records(bench, run, *lane);
    }
    return 0;
}

const TopTestAdd kNarrowClasses("top_narrow_classes", test_narrow_classes, 5600000, 16);

}  // namespace
