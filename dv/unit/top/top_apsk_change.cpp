#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_llr_model.h"
#include "tkd_sch_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_sent.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// a lane asks within 512 symbols of a change at any time after its decision (tkd_llr, Quality monitor)
constexpr double kRequestBound = 512;

// where a step of the scenario must lie, in symbols after the decision of its lane
constexpr double kStepFrom = 300;
constexpr double kStepTo = 1200;

// request, guard, block of 1,024 symbols, decision and a burst of the new class
constexpr double kSymbolsAfterStep = 3600;

constexpr unsigned kSettle = 800;
constexpr uint64_t kSteadySymbols = 20000;

unsigned class_of_name(const std::string& name) {
    for (unsigned cls = 1; cls < 8; ++cls) {
        if (name == tkd_block::class_name(cls)) return cls;
    }
    return kNoClass;
}

tkd_block::GlobalSettings change_settings(uint32_t max_burst) {
    tkd_block::GlobalSettings settings = compared_settings(max_burst);
    settings.settle = kSettle;
    return settings;
}

// Every lane is committed in fixed mode before the first table, so that its capture waits for the floor at a
// beat set by the scenario, and lane k takes carrier k. GAIN brings the carrier to the design level.
bool start_fixed_lanes(TrafficRun& run, const char* scenario, const tkd_block::GlobalSettings& settings,
                       uint32_t gain, unsigned ncode = 0) {
    TopBench& bench = run.bench;
    run.scenario = load_scenario(bench, scenario);
    if (!run.scenario.loaded) return false;
    run.settings = settings;
    program_block(bench, run.scenario, settings);
    const tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    run.block.reset(new tkd_block::BlockModel(adc, settings));

    for (size_t k = 0; k < run.scenario.truth.carriers.size(); ++k) {
        const Carrier& carrier = run.scenario.truth.carriers[k];
        const int index = int(k);
        run.lanes.emplace_back(new ComparedLane);
        ComparedLane& lane = *run.lanes.back();
        lane.lane = index;
        lane.ring_base = 0x80F0000000ull + 0x100000ull * k;
        lane.buffers = 0x8100000000ull + 0x10000000ull * k;
        lane.ring = &enable_ring(bench, index, lane.ring_base, 6, 63, lane.buffers, kComparedBufferLength);
        lane.collector.reset(new BurstCollector(bench, unsigned(index), lane.ring_base, 6));
        lane.bank.enable = true;
        lane.bank.automatic = false;
        lane.bank.centre = uint32_t(int64_t(std::llround(carrier.offset_hz / kFs * 4294967296.0)));
        lane.bank.bandwidth = unsigned(std::ceil(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
        lane.bank.gain = gain;
        lane.bank.ncode = ncode;
        bench.program(lane_addr(index, kEventEnable), 0x3FF);
        if (ncode) bench.program(lane_addr(index, 0x014), ncode);
        bench.program(lane_addr(index, kCentre), lane.bank.centre);
        bench.program(lane_addr(index, kBandwidth), lane.bank.bandwidth);
        bench.program(lane_addr(index, kRing), (4u * k) | (4u << 8));
        bench.program(lane_addr(index, 0x018), gain);
        bench.program(lane_addr(index, kMode), 0x1);
        const uint32_t floor = bench.read(0x04C);
        lane.commit_beat = bench.adc.beats_since_reset;
        bench.program(lane_addr(index, kCtrl), 0x1);
        bench.result.count_check();
        if (field(floor, 16, 1)) bench.result.fail("%s lane %d: PSD_FLOOR.VALID already set at the commit", scenario, index);
        lane.tuning = run.block->tune_fixed_lane(lane.bank, true, field(floor, 16, 1), field(floor, 0, 12));
        std::printf("  lane %d fixed at centre 0x%08x, %u bins, DCODE %u, GAIN 0x%03x\n", index, lane.bank.centre,
                    lane.bank.bandwidth, lane.tuning.dcode, gain);
        bench.result.count_check();
        if (lane.tuning.dcode != 0) bench.result.fail("%s lane %d: DCODE %u, the test needs D = 4", scenario, index,
                                                      lane.tuning.dcode);
        run.all.push_back(&lane);
        run.events.push_back({ModelEvent::kTune, index, 0, 0, lane.bank, lane.tuning, lane.commit_beat});
    }
    return true;
}

// T0 of every lane from its first record, then the model replayed and compared record by record
unsigned compare_with_model(TrafficRun& run, uint64_t end_beat) {
    for (size_t k = 0; k < run.lanes.size(); ++k) {
        const std::vector<BurstCollector::Seen>& bursts = run.lanes[k]->collector->bursts;
        run.bench.result.count_check();
        if (bursts.empty()) {
            run.bench.result.fail("%s lane %zu: no record", run.name, k);
            return 1;
        }
        run.tuned(int(k), bursts.front().record.epoch);
    }
    return run.compare(end_beat);
}

void print_model(TrafficRun& run, int index) {
    for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
        for (const tkd_demod::Decision& decision : attempt.decisions) {
            std::printf("  lane %d model decision epoch %u block %u to %u: %s status %u\n", index, attempt.epoch,
                        decision.block_start, decision.block_end, tkd_block::class_name(decision.result.cls),
                        decision.result.status);
        }
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            std::printf("  lane %d model request epoch %u at %u reason %u placed %d, block %u to %u\n", index,
                        attempt.epoch, request.seq, request.reason, request.placed, request.block_start,
                        request.block_end);
        }
    }
}

uint64_t event_beat(const TrafficRun& run, int index) {
    for (const ModelEvent& event : run.events) {
        if (event.kind == ModelEvent::kTune && event.lane == index) return event.beat;
    }
    return 0;
}

// one lane of the change test: the step after the decision, the request from the records and its latency
void check_change(TrafficRun& run, int index, const ModulationStep& step, uint32_t status, uint32_t event) {
    TopBench& bench = run.bench;
    const ComparedLane& lane = run.lane(index);
    const unsigned new_class = class_of_name(step.modulation);
    const std::vector<BurstCollector::Seen>& seen = lane.collector->bursts;
    const Record* decided = nullptr;
    for (const BurstCollector::Seen& burst : seen) {
        const Record& r = burst.record;
        std::printf("  lane %d record burst %u epoch %u: seq %u + %u, symbol %u + %u, class %s, ACQUISITION %d "
                    "RECLASS %d\n", index, r.burst, r.epoch, r.first_seq, r.sample_count, r.first_symbol,
                    r.symbol_count, tkd_block::class_name(r.cls), r.acquisition, r.reclass);
        if (!decided && !r.acquisition) decided = &r;
    }
    print_model(run, index);
    bench.result.count_check();
    if (!decided) {
        bench.result.fail("%s lane %d: no data record", run.name, index);
        return;
    }
    bench.result.count_check();
    if (decided->cls != k32apsk) {
        bench.result.fail("%s lane %d: first data record has class %s, the carrier starts as 32APSK", run.name, index,
                          tkd_block::class_name(decided->cls));
        return;
    }

    const uint64_t t0 = event_beat(run, index);
    const unsigned decimation = 4u << decided->dcode;
    const double samples_per_symbol = 4294967296.0 / decided->rate;
    const double step_seq = (step.sample - double(t0)) / decimation;
    const double after_decision = (step_seq - decided->first_seq) / samples_per_symbol;
    std::printf("  lane %d: step 32APSK to %s at lane sample %.1f, %.1f symbols after the decision at %u\n", index,
                step.modulation.c_str(), step_seq, after_decision, decided->first_seq);
    bench.result.count_check();
    if (after_decision < kStepFrom || after_decision > kStepTo) {
        bench.result.fail("%s lane %d: the step lies %.1f symbols after the decision, %.0f to %.0f wanted", run.name,
                          index, after_decision, kStepFrom, kStepTo);
    }

    // no request of the steady carrier before the step
    for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            bench.result.count_check();
            if (double(request.seq) < step_seq) {
                bench.result.fail("%s lane %d: model request at %u, before the step at %.1f", run.name, index,
                                  request.seq, step_seq);
            }
        }
    }
    for (const BurstCollector::Seen& burst : seen) {
        const Record& r = burst.record;
        bench.result.count_check();
        if (r.reclass && double(r.first_seq + r.sample_count) < step_seq) {
            bench.result.fail("%s lane %d: burst %u with RECLASS ends at %u, before the step", run.name, index,
                              r.burst, r.first_seq + r.sample_count);
        }
    }

    // the block end is the first boundary into the new class, and the block starts span samples before it and
    // 512 after the request (tkd_sch, Blocks, boundaries and commits)
    const Record* changed = nullptr;
    for (const BurstCollector::Seen& burst : seen) {
        const Record& r = burst.record;
        if (!changed && r.epoch == decided->epoch && !r.acquisition && r.first_seq > step_seq && r.cls == new_class) {
            changed = &r;
        }
    }
    const uint32_t span = tkd_sch::block_end(0, 0, tkd_sch::recip_of_rate(decided->rate));
    bench.result.count_check();
    if (!changed) {
        bench.result.fail("%s lane %d: no data record of class %s after the step, %.0f symbols streamed after it",
                          run.name, index, step.modulation.c_str(), kSymbolsAfterStep);
    } else if (changed->first_seq < span + 512) {
        bench.result.fail("%s lane %d: class %s from lane sample %u, before any block could end", run.name, index,
                          step.modulation.c_str(), changed->first_seq);
    } else {
        const uint32_t request = changed->first_seq - span - 512;
        const double latency = (request - step_seq) / samples_per_symbol;
        const char* reason = "none";
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            for (const tkd_demod::ReclassRequest& r : attempt.requests) {
                if (r.placed && r.block_end == changed->first_seq && r.seq == request) {
                    reason = r.reason == tkd_llr::kReasonPoints ? "POINTS" : "ERROR";
                }
            }
        }
        std::printf("  lane %d: request at lane sample %u (model reason %s), %.1f symbols after the step and %.1f "
                    "after the decision, bound %.0f; class %s from burst %u at %u\n", index, request, reason, latency,
                    (request - decided->first_seq) / samples_per_symbol, kRequestBound,
                    tkd_block::class_name(changed->cls), changed->burst, changed->first_seq);
        bench.result.count_check();
        if (std::string(reason) == "none") {
            bench.result.fail("%s lane %d: request at %u has no model request with block end %u", run.name, index,
                              request, changed->first_seq);
        }
        bench.result.count_check();
        if (latency < 0 || latency > kRequestBound) {
            bench.result.fail("%s lane %d: request %.1f symbols after the step %.1f symbols after the decision, "
                              "bound %.0f", run.name, index, latency, after_decision, kRequestBound);
        }
    }

    std::printf("  lane %d: STATUS 0x%08x EVENT 0x%08x at the end\n", index, status, event);
    bench.result.check((event & kEventReclass) != 0, "EVENT.RECLASS set after the step");
    bench.result.check((event & kEventRestart) == 0 && epoch_of(status) == decided->epoch, "no restart over the step");
    bench.result.count_check();
    if (class_of(status) != new_class) {
        bench.result.fail("%s lane %d: STATUS class %s at the end, the carrier sends %s", run.name, index,
                          tkd_block::class_name(class_of(status)), step.modulation.c_str());
    }
    bench.result.check(field(status, 8, 1) == 1, "STATUS.LOCK at the end");
}

// three 32APSK carriers at about 39 dB, each stepping to 8PSK or QPSK 300 to 1,200 symbols after its decision
int run_change(TopBench& bench, const char* name, uint32_t max_burst) {
    TrafficRun run(bench, name);
    if (!start_fixed_lanes(run, "top_apsk_change", change_settings(max_burst), 0x130)) return 1;
    const std::vector<ModulationStep>& steps = run.scenario.truth.steps;
    bench.result.count_check();
    if (steps.size() != run.lanes.size() || run.lanes.size() != 3) {
        bench.result.fail("%s: three carriers with one step each expected", name);
        return 1;
    }
    double last_step = 0;
    for (const ModulationStep& step : steps) {
        bench.result.count_check();
        if (step.carrier >= run.lanes.size()) {
            bench.result.fail("%s: step on carrier %u", name, step.carrier);
            return 1;
        }
        last_step = std::max(last_step, step.sample);
    }
    std::printf("  SCH_MAX_BURST.LENGTH %u, SCH_SETTLE.COUNT %u\n", max_burst, kSettle);

    const double slowest = run.scenario.truth.carriers[0].symbol_rate;
    const uint64_t end_beat = uint64_t(last_step + kSymbolsAfterStep * kFs / slowest);
    run_compared(bench, run.all, name, [&] {
        return bench.adc.beats_since_reset >= end_beat || bench.adc.exhausted;
    }, 600000);
    bench.result.count_check();
    if (bench.adc.exhausted || bench.adc.beats_since_reset < end_beat) {
        bench.result.fail("%s: stream stopped at beat %" PRIu64 ", %" PRIu64 " wanted", name,
                          bench.adc.beats_since_reset, end_beat);
        return 0;
    }
    const uint64_t stop_beat = bench.adc.beats_since_reset;
    std::vector<uint32_t> status;
    std::vector<uint32_t> event;
    for (size_t k = 0; k < run.lanes.size(); ++k) {
        status.push_back(bench.read(lane_addr(int(k), kStatus)));
        event.push_back(bench.read(lane_addr(int(k), kEvent)));
    }

    const unsigned mismatched = compare_with_model(run, stop_beat);
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", name, mismatched);
    for (const ModulationStep& step : steps) {
        check_change(run, int(step.carrier), step, status[step.carrier], event[step.carrier]);
    }
    return 0;
}

int test_change_one(TopBench& bench) { return run_change(bench, "top_apsk_change_burst1", 1); }
int test_change_two(TopBench& bench) { return run_change(bench, "top_apsk_change_burst2", 2); }
int test_change_five(TopBench& bench) { return run_change(bench, "top_apsk_change_burst5", 5); }

// a 16APSK and a 32APSK carrier at 20 dB under the settings of the change test, held for 20,000 symbols after
// their decisions without a request
int test_steady_pair(TopBench& bench) {
    const char* name = "top_apsk_steady_pair";
    TrafficRun run(bench, name);
    if (!start_fixed_lanes(run, name, change_settings(2), 0x100)) return 1;
    const size_t count = run.lanes.size();
    std::vector<unsigned> classes;
    for (const Carrier& carrier : run.scenario.truth.carriers) classes.push_back(class_of_name(carrier.modulation));
    bench.result.count_check();
    if (count != 2 || classes[0] != k16apsk || classes[1] != k32apsk || !run.scenario.truth.steps.empty()) {
        bench.result.fail("%s: a steady 16APSK and a steady 32APSK carrier expected", name);
        return 1;
    }

    HeldLanes held(run.all, kSteadySymbols);
    held.run(bench, name, true, 600000);
    const uint64_t stop_beat = bench.adc.beats_since_reset;
    held.read_registers(bench);
    const unsigned mismatched = compare_with_model(run, stop_beat);
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", name, mismatched);

    for (size_t index = 0; index < count; ++index) {
        const int lane_index = int(index);
        const unsigned cls = classes[index];
        print_model(run, lane_index);
        unsigned requests = 0;
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            requests += unsigned(attempt.requests.size());
        }
        std::printf("  lane %d %s: %llu symbols after the decision, model with %u requests, STATUS 0x%08x EVENT "
                    "0x%03x at the end\n", lane_index, tkd_block::class_name(cls),
                    (unsigned long long)held.symbols(index), requests, held.status[index], held.event[index]);
        held.check_held(bench, name, index, cls, false);
        bench.result.count_check();
        if (requests) bench.result.fail("%s lane %d: the model raises %u requests", name, lane_index, requests);
    }
    return 0;
}

// Implementation margin of the symbol error budget: a lane may lose up to this much Es/N0 against an ideal
// slicer on the sent symbols before its burst fails.
constexpr double kHoldLossDb = 1.5;

// start check of the tkd_car page: the first correction at symbol 256 after the decision
constexpr unsigned kHoldFrom = 256;

// Two 32APSK carriers at 16.0 and 16.5 dB and a 16APSK carrier at 16.0 dB, exactly 4.0 samples per symbol with
// timing phases a third of a lane sample apart, on fixed lanes committed before the first floor. Each lane must
// hold its class for 20,000 symbols after the decision, with records and LLRs equal to the block model and
// hard decisions on the sent symbols, up to a quarter turn, from the start check on.
int run_hold(TopBench& bench, const char* name, unsigned ncode, uint32_t settle, uint32_t max_burst) {
    tkd_block::GlobalSettings settings = compared_settings(max_burst);
    settings.psd = tkd_block::GlobalSettings().psd;
    settings.psd_fcode = 0;
    settings.cyc_budget = 13000;
    settings.anchor_spacing = 500;
    settings.settle = settle;

    TrafficRun run(bench, name);
    if (!start_fixed_lanes(run, "top_apsk_hold", settings, 0x180, ncode)) return 1;
    const size_t count = run.lanes.size();
    std::vector<unsigned> classes;
    for (const Carrier& carrier : run.scenario.truth.carriers) classes.push_back(class_of_name(carrier.modulation));
    bench.result.count_check();
    if (count != 3 || !run.scenario.truth.steps.empty()) {
        bench.result.fail("%s: three steady carriers expected", name);
        return 1;
    }
    std::printf("  BLOCK.NCODE %u, SCH_SETTLE.COUNT %u, SCH_MAX_BURST.LENGTH %u\n", ncode, settle, max_burst);

    HeldLanes in_run(run.all, kSteadySymbols);
    in_run.run(bench, name, true, 600000);
    const uint64_t stop_beat = bench.adc.beats_since_reset;
    in_run.read_registers(bench);
    const unsigned mismatched = compare_with_model(run, stop_beat);
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", name, mismatched);

    std::vector<SentCarrier> sent;
    bench.result.count_check();
    if (!load_sent(tb_case_dir() + "/top_apsk_hold.sym", sent) || sent.size() != count) {
        bench.result.fail("%s: sent symbols of the scenario not generated", name);
        return 1;
    }
    for (size_t index = 0; index < count; ++index) {
        const int lane_index = int(index);
        const ComparedLane& lane = *run.lanes[index];
        const unsigned cls = classes[index];
        print_model(run, lane_index);
        std::printf("  lane %d %s: %llu symbols after the decision, STATUS 0x%08x EVENT 0x%03x at the end\n",
                    lane_index, tkd_block::class_name(cls), (unsigned long long)in_run.symbols(index),
                    in_run.status[index], in_run.event[index]);
        if (!in_run.check_symbols(bench, name, index)) continue;
        in_run.check_status(bench, name, index, cls);

        // start frequency that the model loaded at its last decision
        const tkd_demod::LaneDemod* demod = run.block->lane(unsigned(index)).demod();
        if (demod) {
            for (int car_lane = 0; car_lane < tkd_car::kLanes; ++car_lane) {
                for (const int64_t omega : demod->car().omega_loaded[car_lane]) {
                    std::printf("  lane %d: model start frequency %.3e cycles per symbol\n", lane_index,
                                double(omega) / 68719476736.0);
                }
            }
        }

        const size_t held = held_carrier(lane, run.scenario);
        const double es_n0 = carrier_es_n0(run.scenario, held);
        const double budget = ideal_ser(sent[held], es_n0 - kHoldLossDb, 1000 + index);
        std::printf("  lane %d: ideal slicer at %.2f dB, %.2f dB below Es/N0, %.4f of the symbols wrong\n",
                    lane_index, es_n0 - kHoldLossDb, kHoldLossDb, budget);
        const std::string what = "lane " + std::to_string(index);
        const SentTally tally = check_sent(bench, what.c_str(), lane, in_run.epochs[index], run.scenario, kHoldFrom,
                                           budget);
        bench.result.count_check();
        if (tally.checked + tally.skipped + kHoldFrom + 1024 < kSteadySymbols) {
            bench.result.fail("%s lane %d: %" PRIu64 " symbols compared with the sent ones", name, lane_index,
                              tally.checked);
        }
    }
    return 0;
}

int test_hold_ncode0(TopBench& bench) { return run_hold(bench, "top_apsk_hold_ncode0", 0, 800, 4); }
int test_hold_ncode2(TopBench& bench) { return run_hold(bench, "top_apsk_hold_ncode2", 2, 3072, 8); }

const TopTestAdd kChangeOne("top_apsk_change_burst1", test_change_one, 3000000, 40);
const TopTestAdd kChangeTwo("top_apsk_change_burst2", test_change_two, 3000000, 40);
const TopTestAdd kChangeFive("top_apsk_change_burst5", test_change_five, 3000000, 40);
const TopTestAdd kSteadyPair("top_apsk_steady_pair", test_steady_pair, 3000000, 40);
const TopTestAdd kHoldZero("top_apsk_hold_ncode0", test_hold_ncode0, 3000000, 40);
const TopTestAdd kHoldTwo("top_apsk_hold_ncode2", test_hold_ncode2, 3000000, 40);

}  // namespace
