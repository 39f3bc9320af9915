#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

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
    const unsigned cls = class_code(run.scenario.truth.carriers.at(0).modulation);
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

// A fixed lane committed before PSD_FLOOR.VALID takes the floor of the first table when VALID rises
// (Interface, Acquisition outcome). Every block of the scenario starts after that, so every decision and SNR
// uses the floor of table 1.
int test_fixed_before_floor(TopBench& bench) {
    const char* name = "top_fixed_before_floor";
    const tkd_block::GlobalSettings settings = compared_settings(kMaxBurst);
    LockRun run(bench, name);
    Scenario probe = load_scenario(bench, name);
    if (!probe.loaded) return 1;
    const Carrier carrier = probe.truth.carriers.at(0);
    const uint32_t centre = uint32_t(int64_t(std::llround(carrier.offset_hz / kFs * 4294967296.0)));
    const unsigned bandwidth = unsigned(std::lround(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
    uint32_t floor = 0;
    if (!run.start_fixed(name, kLane, settings, centre, bandwidth, floor)) return 1;
    std::printf("  fixed lane at centre 0x%08x, %u bins, PSD_FLOOR 0x%08x at the commit (beat %" PRIu64 ")\n", centre,
                bandwidth, floor, run.lane.commit_beat);
    bench.result.count_check();
    if (field(floor, 16, 1)) {
        bench.result.fail("%s: PSD_FLOOR.VALID already set at the commit", name);
        return 1;
    }
    run.stream([&] { return run.lane.collector->data_bursts() >= 3; }, 3000000);

    // program_settings enables tkd_psd, so the model lane waits for table 1's floor and keeps it
    run.lane.tuning = run.block->tune_fixed_lane(run.lane.bank, true, field(floor, 16, 1), field(floor, 0, 12));
    const unsigned first_floor = run.lane.tuning.floor;
    const uint64_t valid_beat = run.block->period_end(1);
    if (!run.run_model()) return 1;
    uint64_t first_block = UINT64_MAX;
    for (const tkd_block::Attempt& attempt : run.model().attempts()) {
        if (attempt.rate_known) first_block = std::min(first_block, run.model().timestamp(attempt.block_start));
    }
    std::printf("  table 1 floor 0x%03x at beat %" PRIu64 ", first block starts at beat %" PRIu64 "\n", first_floor,
                valid_beat, first_block);
    bench.result.count_check();
    if (first_block == UINT64_MAX || first_block < valid_beat + 16384) {
        bench.result.fail("%s: first block at beat %" PRIu64 " is not well after the first table at %" PRIu64, name,
                          first_block, valid_beat);
    }
    run.check_registers();
    size_t llrs = 0;
    const unsigned mismatched = run.compare_records(&llrs);
    for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
        const Record& r = seen.record;
        std::printf("  record burst %u: ACQUISITION %d class %s, SNR %.2f dB\n", r.burst, r.acquisition,
                    tkd_block::class_name(r.cls), r.snr / 256.0);
    }
    std::printf("  %zu records and %zu LLRs compared with the block model, %u records differ\n",
                run.lane.collector->bursts.size(), llrs, mismatched);

    // the model with floor 0 must give other records, or the test could not tell the two apart
    tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    tkd_block::BlockModel zero_block(adc, settings);
    tkd_block::LaneModel& zero = zero_block.lane(unsigned(kLane));
    zero.tune(run.lane.bank, tkd_block::tune_fixed(run.lane.bank, 0), run.t0);
    zero_block.run(run.end_beat);
    const std::vector<tkd_block::Burst>& floored = run.model().bursts();
    unsigned apart = 0;
    for (size_t k = 0; k < floored.size() && k < zero.bursts().size(); ++k) {
        const tkd_block::Burst& a = floored[k];
        const tkd_block::Burst& b = zero.bursts()[k];
        if (a.record.acquisition) continue;
        std::printf("  model burst %u: SNR %.2f dB with the floor of table 1, %.2f dB with floor 0\n", a.record.burst,
                    a.record.snr / 256.0, b.record.snr / 256.0);
        apart += a.record.snr != b.record.snr || a.record.cls != b.record.cls || a.llr_bytes != b.llr_bytes;
    }
    bench.result.count_check();
    if (!apart) bench.result.fail("%s: the model gives the same data bursts with floor 0", name);

    // a floor of zero shows as an SNR near 96 dB
    for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
        bench.result.count_check();
        if (!seen.record.acquisition && seen.record.snr / 256.0 > 90.0) {
            bench.result.fail("%s: burst %u SNR %.2f dB, the floor of zero in force", name, seen.record.burst,
                              seen.record.snr / 256.0);
        }
    }
    const unsigned cls = class_code(carrier.modulation);
    const unsigned locked = run.locked(cls, false);
    bench.result.count_check();
    if (locked < 3) bench.result.fail("%s: %u data bursts of class %s, 3 wanted", name, locked, tkd_block::class_name(cls));
    return 0;
}

const TopTestAdd kFixedBeforeFloor("top_fixed_before_floor", test_fixed_before_floor, 3000000, 40);

}  // namespace
