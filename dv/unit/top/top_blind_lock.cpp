#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_cum_model.h"
#include "top_lock.h"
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
constexpr uint64_t kRingBase = 0x80F0000000ull;
constexpr uint64_t kBufferBase = 0x8100000000ull;
constexpr uint32_t kBufferLength = 1024;

// the modulation is the last part of the scenario name
std::string scenario_modulation(const LockCase& test) {
    const std::string name = test.scenario;
    return name.substr(name.rfind('_') + 1);
}

int run_blind_lock(TopBench& bench, const LockCase& test) {
    const auto started = std::chrono::steady_clock::now();
    Scenario scenario = load_scenario(bench, test.scenario);
    if (!scenario.loaded) return 1;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};

    tkd_block::GlobalSettings settings;
    settings.psd = {0x1A9, 0x080, 0x0AA, 8};
    settings.psd_fcode = 3;
    settings.max_burst = kMaxBurst;
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    settings.tree[1] = tkd_cum::default_tree();
    settings.tree_select = 1;

    // spectrum first, so that frame 0 is the first enabled frame
    start_psd(bench);
    bench.result.count_check();
    if (bench.adc.beats_since_reset >= 4096) {
        bench.result.fail("PSD_CTRL written at beat %" PRIu64 ", after the first frame", bench.adc.beats_since_reset);
    }
    for (int node = 0; node < tkd_block::kTreeNodes; ++node) {
        bench.program(uint16_t(0x280 + 4 * node), settings.tree[1][node]);
    }
    bench.program(0x0C0, settings.tree_select);
    bench.program(0x0A0, settings.max_burst);

    // a reject retries a few hundred lane samples after its reject index instead of a whole retry period later
    bench.program(0x098, settings.retry_period);
    bench.program(0x090, settings.backoff_base | (settings.backoff_cap << 24));

    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = true;
    bank.clen = test.clen;
    RingHost& ring = enable_ring(bench, kLane, kRingBase, 6, 63, kBufferBase, kBufferLength);
    BurstCollector collector(bench, kLane, kRingBase, 6);

    // wait for a published table and check it against the model
    bench.program(0x024, 0x100);
    if (!bench.wait_until([&] { return bench.irq_level; }, 400000, "irq after a published table")) return 1;
    bench.program(0x024, 0);
    bench.program(0x020, 0x100);
    uint32_t det_status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    if (!read_table(bench, det_status, floor, entries)) return 1;
    const unsigned publish = field(det_status, 16, 16);

    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    const TkdPsdTable& table = block.table(publish);
    compare_table(bench, test.scenario, table, det_status, floor, entries);
    const tkd_block::Tuning tuning = block.claim(kLane, publish);
    bench.result.count_check();
    if (tuning.entry < 0) {
        bench.result.fail("%s: model finds no entry to claim in table %u", test.scenario, publish);
        return 1;
    }
    std::printf("  table %u: lane %d claims entry %d, centre 0x%03x width %u dcode %u\n", publish, kLane,
                tuning.entry, table.entries[tuning.entry].center, tuning.width, tuning.dcode);

    // commit the lane in auto mode
    bench.program(lane_addr(kLane, 0x00C), test.quota << 8);
    bench.program(lane_addr(kLane, 0x000), 0x3 | (test.clen << 4));
    const uint64_t commit_beats = bench.adc.beats_since_reset;
    bench.program(lane_addr(kLane, 0x080), 0x1);

    uint64_t capture_beats = 0;
    int last_state = -1;
    long last_progress = bench.cycle;
    size_t last_count = 0;
    while (bench.alive() && collector.data_bursts() < test.bursts) {
        const unsigned added = ring.give(bench.memory, 8, kBufferBase, kBufferLength);
        if (added) bench.program(lane_addr(kLane, 0x0D4), added);
        const uint32_t status = bench.read(lane_addr(kLane, 0x084));
        const int state = state_of(status);
        if (state != last_state) {
            std::printf("  cycle %ld beat %" PRIu64 ": STATE %d status 0x%08x\n", bench.cycle,
                        bench.adc.beats_since_reset, state, status);
            if (state == 2 && capture_beats == 0) {
                capture_beats = bench.adc.beats_since_reset;
                const uint32_t now = bench.read(0x050);
                bench.result.count_check();
                if (field(now, 16, 16) != publish) {
                    bench.result.fail("%s: table %u published during the claim, model used %u", test.scenario,
                                      field(now, 16, 16), publish);
                }
            }
            last_state = state;
        }
        if (collector.bursts.size() != last_count) {
            last_count = collector.bursts.size();
            last_progress = bench.cycle;
        }
        if (bench.cycle - last_progress > 3000000) {
            bench.result.fail("%s: no record for 3,000,000 cycles", test.scenario);
            break;
        }
    }
    const uint32_t rate_register = bench.read(lane_addr(kLane, 0x088));
    const uint32_t offset_register = bench.read(lane_addr(kLane, 0x08C));
    const uint64_t end_beat = bench.adc.beats_since_reset;
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %zu records, %u with data, %ld cycles, %" PRIu64 " beats, %.0f s, %.0f cycles/s\n",
                collector.bursts.size(), collector.data_bursts(), bench.cycle, end_beat, seconds,
                bench.cycle / seconds);
    bench.result.count_check();
    if (collector.bursts.empty()) {
        bench.result.fail("%s: no record written", test.scenario);
        return 1;
    }

    // T0 is the ADC index of the lane's first beat, a latency the pages leave to the design, so it is taken from
    // the first record and checked to lie between the commit write and the first CAPTURE seen
    const Record& first = collector.bursts[0].record;
    const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    std::printf("  T0 %" PRIu64 ", commit written at beat %" PRIu64 ", CAPTURE seen at beat %" PRIu64 "\n", t0,
                commit_beats, capture_beats);
    bench.result.count_check();
    if (t0 < commit_beats || capture_beats == 0 || t0 > capture_beats) {
        bench.result.fail("%s: T0 %" PRIu64 " outside beats %" PRIu64 " to %" PRIu64, test.scenario, t0, commit_beats,
                          capture_beats);
    }

    bench.result.count_check();
    if (bench.adc.position % scenario.stream.size() != end_beat % scenario.stream.size()) {
        bench.result.fail("%s: stream position %zu is not beat %" PRIu64 " of the stream", test.scenario,
                          bench.adc.position, end_beat);
    }

    tkd_block::LaneModel& model = block.lane(kLane);
    model.tune(bank, tuning, t0);
    block.run(end_beat);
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

    // RATE and OFFSET of the admitted attempt
    const tkd_block::Attempt* admitted = nullptr;
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        if (attempt.rate_known) admitted = &attempt;
    }
    bench.result.count_check();
    if (!admitted) {
        bench.result.fail("%s: the model admits no attempt", test.scenario);
    } else if (rate_register != admitted->analysis.rate || offset_register != admitted->analysis.offset) {
        bench.result.fail("%s: RATE 0x%08x OFFSET 0x%08x, model 0x%08x 0x%08x", test.scenario, rate_register,
                          offset_register, admitted->analysis.rate, admitted->analysis.offset);
    }

    // records in order, every field, and the LLR bytes of every burst
    const std::vector<tkd_block::Burst>& want = model.bursts();
    bench.result.count_check();
    if (want.size() < collector.bursts.size()) {
        bench.result.fail("%s: %zu records written, the model closes only %zu by beat %" PRIu64, test.scenario,
                          collector.bursts.size(), want.size(), end_beat);
    }
    size_t next = 0;
    unsigned mismatched = 0;
    for (size_t k = 0; k < collector.bursts.size() && next < want.size(); ++k) {
        const BurstCollector::Seen& seen = collector.bursts[k];
        const size_t covered = std::max<size_t>(1, seen.record.burst_count);
        const tkd_block::Burst expected = merged(want, next, std::min(covered, want.size() - next));
        next += covered;
        mismatched += compare_burst(bench, test.scenario, k, expected, seen);
        if (mismatched > 4) break;
    }

    // the class the lane locks to is the modulation of the scenario
    const unsigned cls = class_code(scenario_modulation(test));
    unsigned locked = 0;
    for (const BurstCollector::Seen& seen : collector.bursts) {
        if (!seen.record.acquisition && seen.record.cls == cls) ++locked;
    }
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
