#include <cmath>
#include <cstdio>
#include <vector>

#include "tkd_block_model.h"
#include "top_model.h"

using namespace tkd;

namespace {

struct MerCase {
    const char* test;
    const char* scenario;
    unsigned cls;
    unsigned bursts;
};

constexpr int kLane = 2;

// the top-level end of the MER sweep: a lane locked at Es/N0 20 dB with timing phase, drift and carrier offset,
// every record and LLR equal to the block model, whose back end is the bit-true chain of the sweep
int run_mer_lock(TopBench& bench, const MerCase& test) {
    // On 12 dB, off 6 dB and dip 8 dB above the floor, because the flat top of a carrier at Es/N0 20 dB is only
    // 20 dB above it. The tree forces the class of the scenario, as in the sweep, so that the comparison does not
    // depend on the classifier, and the error threshold at its maximum keeps the quality monitor from asking for
    // a new block.
    tkd_block::GlobalSettings settings = compared_settings(4);
    settings.psd.on = 0x100;
    settings.llr_monitor = 0x060000FF;
    settings.tree[1] = tkd_block::GlobalSettings().tree[1];
    settings.tree[1][0] = tree_node(7, 0.0, leaf(test.cls), leaf(test.cls));

    LockRun run(bench, test.scenario);
    if (!run.start(test.scenario, kLane, settings)) return 1;
    run.stream([&] { return run.lane.collector->data_bursts() >= test.bursts; }, 2000000);
    if (!run.run_model()) return 1;
    for (const tkd_block::Attempt& attempt : run.model().attempts()) {
        std::printf("  model attempt epoch %u: status %u rate 0x%08x offset 0x%08x bank %u block %u to %u\n",
                    attempt.epoch, attempt.analysis.status, attempt.analysis.rate, attempt.analysis.offset,
                    attempt.analysis.bank, attempt.block_start, attempt.block_end);
    }
    run.check_registers();

    // residual offset that the phase loop must track, from the scenario
    const Carrier& carrier = run.scenario.truth.carriers.at(0);
    const tkd_block::Tuning& tuning = run.lane.tuning;
    const TkdPsdTable& table = run.block->table(run.publish);
    const double lane_rate = kFs / (4 << tuning.dcode);
    const double want_rate = rate_word(carrier.symbol_rate, tuning.dcode);
    double offset_cycles = (carrier.offset_hz - double(int32_t(table.entries[tuning.entry].center << 20)) / 4294967296.0 * kFs) /
                           lane_rate;
    offset_cycles -= std::round(offset_cycles);
    const double removed = double(int32_t(run.offset)) / 4294967296.0;
    std::printf("  RATE 0x%08x (%.2e relative), %.2f samples per symbol, residual offset %.2e cycles per symbol\n",
                run.rate, (run.rate - want_rate) / want_rate, lane_rate / carrier.symbol_rate,
                (offset_cycles - removed) * lane_rate / carrier.symbol_rate);

    size_t llrs = 0;
    const unsigned mismatched = run.compare_records(&llrs);
    std::printf("  %zu records and %zu LLRs compared with the block model, %u records differ\n",
                run.lane.collector->bursts.size(), llrs, mismatched);

    const unsigned locked = run.locked(test.cls, true);
    bench.result.count_check();
    if (locked < test.bursts) {
        bench.result.fail("%s: %u data bursts of class %s without RECLASS, %u wanted", test.scenario, locked,
                          tkd_block::class_name(test.cls), test.bursts);
    }
    return 0;
}

const MerCase kCases[] = {
    {"top_mer_32apsk", "top_mer_32apsk", k32apsk, 3},
    {"top_mer_64qam", "top_mer_64qam", k64qam, 3},
    {"top_mer_32apsk_low_sps", "top_mer_32apsk_low_sps", k32apsk, 3},
    {"top_mer_64qam_low_sps", "top_mer_64qam_low_sps", k64qam, 3},
};

template <int N>
int mer_case(TopBench& bench) {
    return run_mer_lock(bench, kCases[N]);
}

constexpr long kWatchdog = 3000000;
constexpr long kMinChecks = 40;
const TopTestAdd kMer0(kCases[0].test, mer_case<0>, kWatchdog, kMinChecks);
const TopTestAdd kMer1(kCases[1].test, mer_case<1>, kWatchdog, kMinChecks);
const TopTestAdd kMer2(kCases[2].test, mer_case<2>, kWatchdog, kMinChecks);
const TopTestAdd kMer3(kCases[3].test, mer_case<3>, kWatchdog, kMinChecks);

constexpr uint64_t kSteadySymbols = 20000;

// APSK carriers at Es/N0 20 dB, each held for 20,000 symbols after its decision with the reset monitor
// threshold. The tree forces the class, so that only the back end is judged.
int run_apsk_steady(TopBench& bench, const char* scenario, unsigned cls, int count) {
    tkd_block::GlobalSettings settings = compared_settings(8);
    settings.psd.on = 0x100;
    settings.tree[1] = tkd_block::GlobalSettings().tree[1];
    settings.tree[1][0] = tree_node(7, 0.0, leaf(cls), leaf(cls));

    TrafficRun run(bench, scenario);
    if (!run.start(scenario, count, settings)) return 1;
    HeldLanes held(run.all, kSteadySymbols);
    held.run(bench, scenario, false, 2000000);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    held.read_registers(bench);
    for (int index = 0; index < count; ++index) {
        const std::vector<BurstCollector::Seen>& bursts = run.lane(index).collector->bursts;
        bench.result.count_check();
        if (bursts.empty()) {
            bench.result.fail("%s lane %d: no record", scenario, index);
            return 1;
        }
        run.tuned(index, bursts.front().record.epoch);
    }
    const unsigned mismatched = run.compare(end_beat);

    // decisions and quality requests of the model
    for (int index = 0; index < count; ++index) {
        unsigned requests = 0;
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            for (const tkd_demod::Decision& decision : attempt.decisions) {
                std::printf("  lane %d model decision at %u: %s\n", index, decision.block_end,
                            tkd_block::class_name(decision.result.cls));
            }
            requests += unsigned(attempt.requests.size());
        }
        std::printf("  lane %d: model with %u reclassification requests, %llu symbols after the decision, STATUS "
                    "0x%08x EVENT 0x%03x at the end\n", index, requests,
                    (unsigned long long)held.symbols(size_t(index)), held.status[size_t(index)],
                    held.event[size_t(index)]);
    }
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", scenario, mismatched);

    // every lane held in RUN with the class and no request
    for (size_t index = 0; index < size_t(count); ++index) held.check_held(bench, scenario, index, cls, false);
    return 0;
}

// four 16APSK carriers at 3.1 to 4.2 samples per symbol, since the phase the loop locks to differs from carrier
// to carrier
int test_apsk_steady_16apsk(TopBench& bench) {
    return run_apsk_steady(bench, "top_apsk_steady_16apsk", k16apsk, 4);
}

int test_apsk_steady_32apsk(TopBench& bench) {
    return run_apsk_steady(bench, "top_apsk_steady_32apsk", k32apsk, 1);
}

const TopTestAdd kApskSteady16("top_apsk_steady_16apsk", test_apsk_steady_16apsk, 3000000, 40);
const TopTestAdd kApskSteady32("top_apsk_steady_32apsk", test_apsk_steady_32apsk, 3000000, 40);

}  // namespace
