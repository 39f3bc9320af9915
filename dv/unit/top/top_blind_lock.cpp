#include <cstdio>
#include <string>

#include "tkd_block_model.h"
#include "top_model.h"
#include "top_tests.h"

using namespace tkd;

namespace {

struct LockCase {
    const char* test;
    const char* scenario;
    unsigned clen;
    unsigned quota;
    unsigned bursts;
};

// max burst of 1,024 lane samples, so that the data bursts close within a short run
constexpr uint32_t kMaxBurst = 1;
constexpr int kLane = 0;

// the modulation is the last part of the scenario name
std::string scenario_modulation(const LockCase& test) {
    const std::string name = test.scenario;
    return name.substr(name.rfind('_') + 1);
}

int run_blind_lock(TopBench& bench, const LockCase& test) {
    const tkd_block::GlobalSettings settings = compared_settings(kMaxBurst);
    LockRun run(bench, test.scenario);
    if (!run.start(test.scenario, kLane, settings, test.clen, test.quota)) return 1;
    run.stream([&] { return run.lane.collector->data_bursts() >= test.bursts; }, 3000000);
    if (!run.run_model()) return 1;

    tkd_block::LaneModel& model = run.model();
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        std::printf("  model attempt epoch %u: capture %u anchor %u status %u rate 0x%08x offset 0x%08x bank %u "
                    "block %u to %u\n", attempt.epoch, attempt.capture_start, attempt.anchor, attempt.analysis.status,
                    attempt.analysis.rate, attempt.analysis.offset, attempt.analysis.bank, attempt.block_start,
                    attempt.block_end);
        for (const tkd_demod::Decision& decision : attempt.decisions) {
            std::printf("    decision at %u: %s, status %u, leaf %u, C20 %.3f C40 %.3f C42 %.3f C63 %.3f C80 %.3f\n",
                        decision.block_end, tkd_block::class_name(decision.result.cls), decision.result.status,
                        decision.result.leaf, decision.result.features[0] / 4096.0,
                        decision.result.features[1] / 4096.0, decision.result.features[3] / 4096.0,
                        decision.result.features[5] / 4096.0, decision.result.features[6] / 4096.0);
        }
    }

    // the back end must close each acquisition burst at the block end the tkd_sch rules give
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        for (const tkd_block::Burst& burst : model.bursts()) {
            if (!attempt.rate_known || !burst.record.acquisition || burst.record.epoch != attempt.epoch) continue;
            bench.result.count_check();
            if (burst.record.first_seq != attempt.capture_start ||
                burst.record.sample_count != attempt.block_end - attempt.capture_start) {
                bench.result.fail("%s: model acquisition burst %u + %u, block end %u", test.scenario,
                                  burst.record.first_seq, burst.record.sample_count, attempt.block_end);
            }
        }
    }
    run.check_registers();
    run.compare_records();

    // the class the lane locks to is the modulation of the scenario
    const unsigned cls = class_code(scenario_modulation(test));
    const unsigned locked = run.locked(cls, false);
    bench.result.count_check();
    if (locked < test.bursts) {
        bench.result.fail("%s: %u data bursts of class %s, %u wanted", test.scenario, locked,
                          tkd_block::class_name(cls), test.bursts);
    }
    return 0;
}

const LockCase kCases[] = {
    {"top_blind_lock_one_qpsk", "top_one_qpsk", 0, 4, 3},
    {"top_blind_lock_bpsk", "top_blind_lock_bpsk", 0, 4, 3},
    {"top_blind_lock_qpsk", "top_blind_lock_qpsk", 0, 4, 3},
    {"top_blind_lock_8psk", "top_blind_lock_8psk", 0, 4, 3},
    {"top_blind_lock_16apsk", "top_blind_lock_16apsk", 0, 4, 3},
    {"top_blind_lock_32apsk", "top_blind_lock_32apsk", 0, 4, 3},
    {"top_blind_lock_16qam", "top_blind_lock_16qam", 0, 4, 3},
    {"top_blind_lock_64qam", "top_blind_lock_64qam", 0, 4, 3},
    {"top_blind_lock_low_qpsk", "top_blind_lock_low_qpsk", 0, 4, 3},
    {"top_blind_lock_low_8psk", "top_blind_lock_low_8psk", 0, 4, 3},
};

template <int N>
int lock_case(TopBench& bench) {
    return run_blind_lock(bench, kCases[N]);
}

constexpr long kWatchdog = 4000000;
constexpr long kMinChecks = 60;
const TopTestAdd kLock0(kCases[0].test, lock_case<0>, kWatchdog, kMinChecks);
const TopTestAdd kLock1(kCases[1].test, lock_case<1>, kWatchdog, kMinChecks);
const TopTestAdd kLock2(kCases[2].test, lock_case<2>, kWatchdog, kMinChecks);
const TopTestAdd kLock3(kCases[3].test, lock_case<3>, kWatchdog, kMinChecks);
const TopTestAdd kLock4(kCases[4].test, lock_case<4>, kWatchdog, kMinChecks);
const TopTestAdd kLock5(kCases[5].test, lock_case<5>, kWatchdog, kMinChecks);
const TopTestAdd kLock6(kCases[6].test, lock_case<6>, kWatchdog, kMinChecks);
const TopTestAdd kLock7(kCases[7].test, lock_case<7>, kWatchdog, kMinChecks);
const TopTestAdd kLock8(kCases[8].test, lock_case<8>, kWatchdog, kMinChecks);
const TopTestAdd kLock9(kCases[9].test, lock_case<9>, kWatchdog, kMinChecks);

}  // namespace
