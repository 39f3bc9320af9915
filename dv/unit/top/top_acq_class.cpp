#include <cinttypes>
#include <cstdio>

#include "tkd_block_model.h"
#include "tkd_cum_model.h"
#include "tkd_cyc_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_sent.h"
#include "top_tests.h"

using namespace tkd;

namespace {

const Record* first_data_record(const ComparedLane& lane) {
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (!seen.record.acquisition) return &seen.record;
    }
    return nullptr;
}

// Lane 2 of top_mod_traffic holds the 16QAM carrier at D = 16 with C = 2,048, where its x^4 line stays below the
// hint threshold of tkd_cyc. The lane then acquires on the centroid offset, and its first data burst must still
// carry 16QAM.
int test_acq_16qam_no_line(TopBench& bench) {
    TrafficRun run(bench, "top_acq_16qam_no_line");
    if (!run.start("top_mod_traffic", 3, 2)) return 1;
    if (!run.stream_records({1, 1, 3}, 2500000)) return 0;

    std::vector<unsigned> epochs;
    for (ComparedLane* lane : run.all) {
        const Record* first = first_data_record(*lane);
        epochs.push_back(first ? first->epoch : 0);
        run.tuned(lane->lane, epochs.back());
    }
    run.compare(bench.adc.beats_since_reset);

    // the aimed case, taken from the model: the admitted analysis of lane 2 has no line hint
    ComparedLane& target = run.lane(2);
    const tkd_block::Attempt* admitted = nullptr;
    for (const tkd_block::Attempt& attempt : run.block->lane(2).attempts()) {
        if (attempt.epoch == epochs[2] && !attempt.decisions.empty()) admitted = &attempt;
    }
    bench.result.count_check();
    if (!admitted) {
        bench.result.fail("lane 2: the model has no decided attempt in epoch %u", epochs[2]);
        return 0;
    }
    const tkd_cyc::Result& analysis = admitted->analysis;
    const tkd_cum::Result& decided = admitted->decisions.front().result;
    std::printf("  lane 2 epoch %u: dcode %u, hint %u, source %u, x^4 line quality %d against %d, acquisition "
                "class %s (C40 %.4f, C42 %.4f, RAT %.4f)\n",
                epochs[2], target.tuning.dcode, analysis.hint, analysis.source, analysis.lines[1].quality,
                run.settings.cyc_hint_threshold, tkd_block::class_name(decided.cls),
                decided.features[tkd_cum::kC40] / 4096.0, decided.features[tkd_cum::kC42] / 4096.0,
                decided.features[tkd_cum::kRatio] / 4096.0);
    bench.result.count_check();
    if (analysis.hint != tkd_cyc::kNone) {
        bench.result.fail("lane 2: the aimed case is not reached, the analysis has hint %u with x^4 quality %d",
                          analysis.hint, analysis.lines[1].quality);
    }

    const Record* first = first_data_record(target);
    bench.result.count_check();
    if (!first) {
        bench.result.fail("lane 2: no data record");
    } else if (first->cls != tkd_cum::k16qam) {
        bench.result.fail("lane 2: first data burst %u of epoch %u carries %s, the carrier is 16QAM", first->burst,
                          first->epoch, tkd_block::class_name(first->cls));
    }

    // the data of the epoch against the sent symbols, after a pull-in of 256 symbols from the decision
    check_sent(bench, "lane 2", target, epochs[2], run.scenario, 256, 1e-3);
    return 0;
}

// Whether the centroid offset leaves the block turning depends on where the capture starts, so the test takes the
// stimulus seed of top_corner_lane_reset_traffic, whose first acquisition of lane 2 is such a case at SEED=1.
const TopTestAdd kAcq16qamNoLine("top_acq_16qam_no_line", test_acq_16qam_no_line, 3000000, 20,
                                 long(name_seed("top_corner_lane_reset_traffic")));

}  // namespace
