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
#include "top_tests.h"

using namespace tkd;

namespace {

constexpr int kLane = 0;

// the quality monitor asks within 512 symbols of a change, also across boundaries that keep the class
constexpr double kRequestBound = 512;

// request, guard, block of 1,024 symbols, decision and at least one burst of the new class
constexpr double kSymbolsAfterStep = 3600;

// where the step of the scenario has to lie for the test to mean anything: symbols after the decision, or
// symbols before the end of the data burst that holds it
struct BurstStepCase {
    const char* test;
    uint32_t max_burst;
    bool tail;
    double from;
    double to;
};

const BurstStepCase kOne = {"top_mod_burst_one", 1, false, 250, 350};
const BurstStepCase kTail = {"top_mod_burst_tail", 4, true, 20, 100};

unsigned class_of_name(const std::string& name) {
    for (unsigned cls = 1; cls < 8; ++cls) {
        if (name == tkd_block::class_name(cls)) return cls;
    }
    return kNoClass;
}

int run_burst_step(TopBench& bench, const BurstStepCase& test) {
    const tkd_block::GlobalSettings settings = compared_settings(test.max_burst);
    LockRun run(bench, test.test);
    Scenario probe = load_scenario(bench, test.test);
    if (!probe.loaded) return 1;
    bench.result.count_check();
    if (probe.truth.carriers.size() != 1 || probe.truth.steps.size() != 1) {
        bench.result.fail("%s: one carrier with one modulation step expected", test.test);
        return 1;
    }
    const Carrier carrier = probe.truth.carriers[0];
    const ModulationStep step = probe.truth.steps[0];
    const unsigned old_class = class_of_name(carrier.modulation);
    const unsigned new_class = class_of_name(step.modulation);
    const uint32_t centre = uint32_t(int64_t(std::llround(carrier.offset_hz / kFs * 4294967296.0)));
    const unsigned bandwidth = unsigned(std::lround(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));

    // committed before the first table, so that the capture waits for its floor at a beat fixed by the scenario
    uint32_t floor = 0;
    if (!run.start_fixed(test.test, kLane, settings, centre, bandwidth, floor)) return 1;
    bench.result.count_check();
    if (field(floor, 16, 1)) {
        bench.result.fail("%s: PSD_FLOOR.VALID already set at the commit", test.test);
        return 1;
    }
    std::printf("  fixed lane at centre 0x%08x, %u bins, SCH_MAX_BURST.LENGTH %u\n", centre, bandwidth,
                test.max_burst);

    const double beats_per_symbol = kFs / carrier.symbol_rate;
    const uint64_t end_beat = uint64_t(step.sample + kSymbolsAfterStep * beats_per_symbol);
    uint64_t reclass_beat = 0;
    run.stream([&] {
        if (!reclass_beat && run.lane.trace.last() == kReclass) reclass_beat = bench.adc.beats_since_reset;
        return bench.adc.beats_since_reset >= end_beat || bench.adc.exhausted;
    }, 600000);
    bench.result.count_check();
    if (bench.adc.exhausted) {
        bench.result.fail("%s: scenario stream ended at beat %" PRIu64, test.test, bench.adc.beats_since_reset);
        return 0;
    }

    run.lane.tuning = run.block->tune_fixed_lane(run.lane.bank, true, field(floor, 16, 1), field(floor, 0, 12));
    if (!run.run_model()) return 1;

    // registers only after the model run, which takes the ADC position where the stream stopped
    const uint32_t status = bench.read(lane_addr(kLane, kStatus));
    const uint32_t event = bench.read(lane_addr(kLane, kEvent));
    run.check_registers();
    size_t llrs = 0;
    const unsigned mismatched = run.compare_records(&llrs);
    std::printf("  %zu records and %zu LLRs compared with the block model, %u records differ\n",
                run.lane.collector->bursts.size(), llrs, mismatched);

    const std::vector<BurstCollector::Seen>& seen = run.lane.collector->bursts;
    const Record* decided = nullptr;
    for (const BurstCollector::Seen& burst : seen) {
        const Record& r = burst.record;
        std::printf("  record burst %u epoch %u: seq %u + %u, symbol %u + %u, class %s, ACQUISITION %d RECLASS %d\n",
                    r.burst, r.epoch, r.first_seq, r.sample_count, r.first_symbol, r.symbol_count,
                    tkd_block::class_name(r.cls), r.acquisition, r.reclass);
        if (!decided && !r.acquisition) decided = &r;
    }
    for (const tkd_block::Attempt& attempt : run.model().attempts()) {
        std::printf("  model analysis epoch %u status %u rate 0x%08x quality %d bank %u\n", attempt.epoch,
                    attempt.analysis.status, attempt.analysis.rate, attempt.analysis.quality, attempt.analysis.bank);
        for (const tkd_demod::Decision& decision : attempt.decisions) {
            std::printf("  model decision epoch %u block %u to %u: %s status %u\n", attempt.epoch,
                        decision.block_start, decision.block_end, tkd_block::class_name(decision.result.cls),
                        decision.result.status);
        }
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            std::printf("  model request epoch %u at %u reason %u placed %d, block %u to %u\n", attempt.epoch,
                        request.seq, request.reason, request.placed, request.block_start, request.block_end);
        }
    }
    bench.result.count_check();
    if (!decided) {
        bench.result.fail("%s: no data record", test.test);
        return 0;
    }
    bench.result.count_check();
    if (decided->cls != old_class) {
        bench.result.fail("%s: first data record has class %s, the carrier starts as %s", test.test,
                          tkd_block::class_name(decided->cls), carrier.modulation.c_str());
        return 0;
    }

    // the step in lane samples of the epoch and its place against the decision and its burst
    const unsigned decimation = 4u << decided->dcode;
    const double samples_per_symbol = 4294967296.0 / decided->rate;
    const double step_seq = (step.sample - double(run.t0)) / decimation;
    const Record* holder = nullptr;
    for (const BurstCollector::Seen& burst : seen) {
        const Record& r = burst.record;
        if (r.epoch == decided->epoch && r.first_seq <= step_seq && step_seq < double(r.first_seq + r.sample_count)) {
            holder = &r;
        }
    }
    bench.result.count_check();
    if (!holder || holder->acquisition) {
        bench.result.fail("%s: the step at lane sample %.1f lies in no data record", test.test, step_seq);
        return 0;
    }
    const double after_decision = (step_seq - decided->first_seq) / samples_per_symbol;
    const double before_end = (holder->first_seq + holder->sample_count - step_seq) / samples_per_symbol;
    std::printf("  step %s to %s at lane sample %.1f: %.1f symbols after the decision at %u, %.1f symbols before "
                "the end of burst %u (%.1f symbols long)\n", carrier.modulation.c_str(), step.modulation.c_str(),
                step_seq, after_decision, decided->first_seq, before_end, holder->burst,
                holder->sample_count / samples_per_symbol);
    const double place = test.tail ? before_end : after_decision;
    bench.result.count_check();
    if (place < test.from || place > test.to) {
        bench.result.fail("%s: the step lies %.1f symbols %s, %.0f to %.0f wanted", test.test, place,
                          test.tail ? "before the end of its burst" : "after the decision", test.from, test.to);
    }
    bench.result.count_check();
    if (test.tail && holder->sample_count / samples_per_symbol < 2 * 256 + 100) {
        bench.result.fail("%s: burst %u holds %.1f symbols, not a long one", test.test, holder->burst,
                          holder->sample_count / samples_per_symbol);
    }

    // the request from the records: the block end is the first boundary into the new class, the block starts
    // span samples before it and 512 after the request (tkd_sch, Blocks, boundaries and commits)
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
        bench.result.fail("%s: no data record of class %s after the step, %.0f symbols streamed after it", test.test,
                          step.modulation.c_str(), kSymbolsAfterStep);
    } else if (changed->first_seq < span + 512) {
        bench.result.fail("%s: class %s from lane sample %u, before any block could end", test.test,
                          step.modulation.c_str(), changed->first_seq);
    } else {
        const uint32_t request = changed->first_seq - span - 512;
        const double latency = (request - step_seq) / samples_per_symbol;
        const char* reason = "none";
        for (const tkd_block::Attempt& attempt : run.model().attempts()) {
            for (const tkd_demod::ReclassRequest& r : attempt.requests) {
                if (r.placed && r.block_end == changed->first_seq && r.seq == request) {
                    reason = r.reason == tkd_llr::kReasonPoints ? "POINTS" : "ERROR";
                }
            }
        }
        std::printf("  request at lane sample %u (model reason %s), %.1f symbols after the step, bound %.0f; "
                    "class %s from burst %u at %u\n", request, reason, latency, kRequestBound,
                    tkd_block::class_name(changed->cls), changed->burst, changed->first_seq);
        bench.result.count_check();
        if (std::string(reason) == "none") {
            bench.result.fail("%s: request at %u has no model request with block end %u", test.test, request,
                              changed->first_seq);
        }
        bench.result.count_check();
        if (latency < 0 || latency > kRequestBound) {
            bench.result.fail("%s: request %.1f symbols after the step, bound %.0f", test.test, latency,
                              kRequestBound);
        }
    }

    // what software sees: STATUS went through RECLASS, EVENT.RECLASS, the new class in force and no restart
    if (reclass_beat) {
        std::printf("  STATUS first read RECLASS at beat %" PRIu64 ", %.1f symbols after the step\n", reclass_beat,
                    (double(reclass_beat) - step.sample) / beats_per_symbol);
    }
    std::printf("  STATUS 0x%08x EVENT 0x%08x at the end\n", status, event);
    bench.result.check(run.lane.trace.seen(kReclass), "STATUS read RECLASS after the step");
    bench.result.check((event & kEventReclass) != 0, "EVENT.RECLASS set after the step");
    bench.result.check((event & kEventRestart) == 0 && epoch_of(status) == decided->epoch,
                       "no restart over the step");
    bench.result.count_check();
    if (class_of(status) != new_class) {
        bench.result.fail("%s: STATUS class %s at the end, the carrier sends %s", test.test,
                          tkd_block::class_name(class_of(status)), step.modulation.c_str());
    }
    bench.result.check(field(status, 8, 1) == 1, "STATUS.LOCK at the end");
    return 0;
}

int test_one(TopBench& bench) { return run_burst_step(bench, kOne); }
int test_tail(TopBench& bench) { return run_burst_step(bench, kTail); }

const TopTestAdd kBurstOne("top_mod_burst_one", test_one, 3000000, 30);
const TopTestAdd kBurstTail("top_mod_burst_tail", test_tail, 3000000, 30);

}  // namespace
