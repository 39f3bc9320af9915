#include <cmath>
#include <cstdio>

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

}  // namespace
