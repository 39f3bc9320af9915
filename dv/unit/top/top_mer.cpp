#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "tkd_block_model.h"
#include "top_lanes.h"
#include "top_lock.h"

using namespace tkd;

namespace {

struct MerCase {
    const char* test;
    const char* scenario;
    unsigned cls;
    unsigned bursts;
};

constexpr int kLane = 2;
constexpr uint64_t kRingBase = 0x80F0000000ull;
constexpr uint64_t kBufferBase = 0x8100000000ull;
constexpr uint32_t kBufferLength = 1024;

// the top-level end of the MER sweep: a lane locked at Es/N0 20 dB with timing phase, drift and carrier offset,
// every record and LLR equal to the block model, whose back end is the bit-true chain of the sweep
int run_mer_lock(TopBench& bench, const MerCase& test) {
    const auto started = std::chrono::steady_clock::now();
    Scenario scenario = load_scenario(bench, test.scenario);
    if (!scenario.loaded) return 1;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};

    // on 12 dB, off 6 dB and dip 8 dB above the floor, because the flat top of a carrier at Es/N0 20 dB is only
    // 20 dB above it. The tree forces the class of the scenario, as in the sweep, so that the comparison does not
    // depend on the classifier, and the error threshold at its maximum keeps the quality monitor from asking for
    // a new block.
    tkd_block::GlobalSettings settings;
    settings.psd = {0x100, 0x080, 0x0AA, 8};
    settings.psd_fcode = 3;
    settings.max_burst = 4;
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    settings.llr_monitor = 0x060000FF;
    settings.tree[1][0] = tree_node(7, 0.0, leaf(test.cls), leaf(test.cls));
    settings.tree_select = 1;

    bench.program(0x044, settings.psd.on | (settings.psd.off << 16));
    bench.program(0x048, settings.psd.dip | (settings.psd.min_width << 16));
    bench.program(0x040, 0x1 | (settings.psd_fcode << 4));
    for (int node = 0; node < tkd_block::kTreeNodes; ++node) {
        bench.program(uint16_t(0x280 + 4 * node), settings.tree[1][node]);
    }
    bench.program(0x0C0, settings.tree_select);
    bench.program(0x0A0, settings.max_burst);
    bench.program(0x098, settings.retry_period);
    bench.program(0x090, settings.backoff_base | (settings.backoff_cap << 24));
    bench.program(0x0B8, settings.llr_monitor);

    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = true;
    RingHost& ring = enable_ring(bench, kLane, kRingBase, 6, 63, kBufferBase, kBufferLength);
    BurstCollector collector(bench, kLane, kRingBase, 6);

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

    bench.program(lane_addr(kLane, 0x00C), 4u << 8);
    bench.program(lane_addr(kLane, 0x000), 0x3);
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
            if (state == kCapture && capture_beats == 0) capture_beats = bench.adc.beats_since_reset;
            last_state = state;
        }
        if (collector.bursts.size() != last_count) {
            last_count = collector.bursts.size();
            last_progress = bench.cycle;
        }
        if (bench.cycle - last_progress > 2000000) {
            bench.result.fail("%s: no record for 2,000,000 cycles", test.scenario);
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

    // T0 from the first record, between the commit write and the first CAPTURE seen
    const Record& first = collector.bursts[0].record;
    const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    bench.result.count_check();
    if (t0 < commit_beats || capture_beats == 0 || t0 > capture_beats) {
        bench.result.fail("%s: T0 %" PRIu64 " outside beats %" PRIu64 " to %" PRIu64, test.scenario, t0, commit_beats,
                          capture_beats);
    }

    tkd_block::LaneModel& model = block.lane(kLane);
    model.tune(bank, tuning, t0);
    block.run(end_beat);
    const tkd_block::Attempt* admitted = nullptr;
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        std::printf("  model attempt epoch %u: status %u rate 0x%08x offset 0x%08x bank %u block %u to %u\n",
                    attempt.epoch, attempt.analysis.status, attempt.analysis.rate, attempt.analysis.offset,
                    attempt.analysis.bank, attempt.block_start, attempt.block_end);
        if (attempt.rate_known) admitted = &attempt;
    }
    bench.result.count_check();
    if (!admitted) {
        bench.result.fail("%s: the model admits no attempt", test.scenario);
    } else if (rate_register != admitted->analysis.rate || offset_register != admitted->analysis.offset) {
        bench.result.fail("%s: RATE 0x%08x OFFSET 0x%08x, model 0x%08x 0x%08x", test.scenario, rate_register,
                          offset_register, admitted->analysis.rate, admitted->analysis.offset);
    }

    // residual offset that the phase loop must track, from the scenario
    const Carrier& carrier = scenario.truth.carriers.at(0);
    const unsigned dcode = tuning.dcode;
    const double lane_rate = kFs / (4 << dcode);
    const double want_rate = rate_word(carrier.symbol_rate, dcode);
    double offset_cycles = (carrier.offset_hz - double(int32_t(table.entries[tuning.entry].center << 20)) / 4294967296.0 * kFs) /
                           lane_rate;
    offset_cycles -= std::round(offset_cycles);
    const double removed = double(int32_t(offset_register)) / 4294967296.0;
    std::printf("  RATE 0x%08x (%.2e relative), %.2f samples per symbol, residual offset %.2e cycles per symbol\n",
                rate_register, (rate_register - want_rate) / want_rate, lane_rate / carrier.symbol_rate,
                (offset_cycles - removed) * lane_rate / carrier.symbol_rate);

    // records and LLRs
    const std::vector<tkd_block::Burst>& want = model.bursts();
    bench.result.count_check();
    if (want.size() < collector.bursts.size()) {
        bench.result.fail("%s: %zu records written, the model closes only %zu by beat %" PRIu64, test.scenario,
                          collector.bursts.size(), want.size(), end_beat);
    }
    size_t next = 0;
    unsigned mismatched = 0;
    size_t llrs = 0;
    for (size_t k = 0; k < collector.bursts.size() && next < want.size(); ++k) {
        const BurstCollector::Seen& seen = collector.bursts[k];
        const size_t covered = std::max<size_t>(1, seen.record.burst_count);
        const tkd_block::Burst expected = merged(want, next, std::min(covered, want.size() - next));
        next += covered;
        mismatched += compare_burst(bench, test.scenario, k, expected, seen);
        llrs += seen.llr_bytes.size() / 48 * 64;
        if (mismatched > 4) break;
    }
    std::printf("  %zu records and %zu LLRs compared with the block model, %u records differ\n", collector.bursts.size(),
                llrs, mismatched);

    unsigned locked = 0;
    for (const BurstCollector::Seen& seen : collector.bursts) {
        if (!seen.record.acquisition && seen.record.cls == test.cls && !seen.record.reclass) ++locked;
    }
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
