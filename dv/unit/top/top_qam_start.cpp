#include <cstdio>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_cyc_model.h"
#include "top_model.h"
#include "top_sent.h"
#include "top_tests.h"

using namespace tkd;

namespace {

const char* const kScenario = "top_qam_start_block";

// lanes claim in order of carrier level, so lane k holds carrier k of the scenario
// A start phase within 6 degrees keeps the corner points of 64QAM at 37 dB inside their decision regions, so that
// lane is judged from its decision on and not from symbol 300.
struct StartLane {
    unsigned cls;
    unsigned ncode;
    unsigned pull_in;
};

const StartLane kLanes[] = {
    {k64qam, 3, 0},
    {k64qam, 3, 300},
    {k64qam, 2, 300},
    {k16qam, 3, 300},
};

// Four auto lanes on 64QAM carriers at Es/N0 37, 32 and 26 dB and a 16QAM carrier at 24 dB, each lane with the
// block length of its row and the residual offset of its tkd_cyc line. Records and LLRs must equal the block model,
// and from symbol 300 after the decision the LLR signs must equal the sent symbols up to a quarter turn. The
// captures of 4,096 samples give every carrier its x^4 line. The error threshold at its maximum keeps a lane that
// locks off its points in RUN, so that its decisions are judged.
int test_qam_start_block(TopBench& bench) {
    tkd_block::GlobalSettings settings = compared_settings(4);
    settings.llr_monitor = 0x060000FF;

    TrafficRun run(bench, kScenario);
    for (const StartLane& lane : kLanes) run.ncodes.push_back(lane.ncode);
    run.clen = 1;
    run.quota = 6;
    const int count = int(sizeof(kLanes) / sizeof(kLanes[0]));
    if (!run.start(kScenario, count, settings)) return 1;
    run.stream_records(std::vector<size_t>(size_t(count), 3), 2500000);

    std::vector<unsigned> epochs;
    for (int index = 0; index < count; ++index) {
        unsigned epoch = 16;
        for (const BurstCollector::Seen& seen : run.lane(index).collector->bursts) {
            if (!seen.record.acquisition) {
                epoch = seen.record.epoch;
                break;
            }
        }
        epochs.push_back(epoch);
        bench.result.count_check();
        if (epoch == 16) {
            bench.result.fail("lane %d: no data record", index);
            return 0;
        }
        run.tuned(index, epoch);
    }
    const unsigned mismatched = run.compare(bench.adc.beats_since_reset);
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", kScenario, mismatched);

    for (int index = 0; index < count; ++index) {
        const ComparedLane& lane = run.lane(index);
        const StartLane& aimed = kLanes[index];
        const tkd_block::Attempt* admitted = nullptr;
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            for (const tkd_demod::Decision& decision : attempt.decisions) {
                std::printf("  lane %d epoch %u: model decision at %u, %s over %u symbols, hint %u\n", index,
                            attempt.epoch, decision.block_end, tkd_block::class_name(decision.result.cls),
                            decision.symbols, attempt.analysis.hint);
                if (attempt.epoch == epochs[size_t(index)]) admitted = &attempt;
            }
        }
        bench.result.count_check();
        if (!admitted || admitted->analysis.hint == tkd_cyc::kNone) {
            bench.result.fail("lane %d: the aimed case is not reached, the lane acquired without a line hint", index);
        }

        // the aimed pairing of class and block length
        const Carrier* carrier = tuned_carrier(run.scenario.truth, lane.tuning.word);
        bench.result.count_check();
        if (!carrier || class_code(carrier->modulation) != aimed.cls) {
            bench.result.fail("lane %d: the aimed case is not reached, the lane holds %s, %s wanted", index,
                              carrier ? carrier->modulation.c_str() : "no carrier", tkd_block::class_name(aimed.cls));
            continue;
        }
        char what[32];
        std::snprintf(what, sizeof(what), "lane %d NCODE %u", index, aimed.ncode);
        check_sent(bench, what, lane, epochs[size_t(index)], run.scenario, aimed.pull_in, 1e-3);
    }
    return 0;
}

const TopTestAdd kQamStartBlock(kScenario, test_qam_start_block, 3000000, 30);

}  // namespace
