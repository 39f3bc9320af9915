#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <vector>

#include "tkd_block_model.h"
#include "top_lanes.h"
#include "top_lock.h"
#include "top_model.h"
#include "top_tests.h"
#include "top_traffic.h"

using namespace tkd;

namespace {

constexpr uint16_t kCumQuantum = 0x084;
constexpr uint32_t kEventOverflow = 1u << 4;
constexpr unsigned kKindCommit = 0;
constexpr unsigned kKindPause = 1;
// more than twice the 17,000 cycles in which a stopped reader lets the ring of four regions fill at D = 4
constexpr long kHeldCycles = 40000;

const char* kind_name(unsigned kind) { return kind == kKindCommit ? "commit" : kind == kKindPause ? "pause" : "end"; }

// boundaries of one lane as tkd_cap accepted them, each with the cycle of its lock or -1
struct LaneBoundary {
    long sent;
    uint32_t index;
    unsigned kind;
    long locked;
};

std::vector<LaneBoundary> lane_boundaries(const TrafficLog& traffic, int lane, long from) {
    std::vector<LaneBoundary> out;
    for (const TrafficEvent& e : traffic.of(kBoundaryCmd, lane)) {
        if (e.c && e.cycle >= from) out.push_back({e.cycle, e.a, e.b, -1});
    }
    // a lock belongs to the first boundary accepted before it that has no lock yet
    for (const TrafficEvent& lock : traffic.of(kBoundaryLock, lane)) {
        LaneBoundary* owner = nullptr;
        for (LaneBoundary& boundary : out) {
            if (boundary.sent < lock.cycle && boundary.locked < 0) {
                owner = &boundary;
                break;
            }
        }
        if (owner) owner->locked = lock.cycle;
    }
    return out;
}

// With SCH_MAX_BURST at 1,024 lane samples, the write channel is held first and then the cumulant scheduler is
// starved at a modulation step until the ring overflows. The outcome is judged by the boundary that was pending
// in tkd_cap at the overflow. A commit boundary read but not popped gives two records, the first with ERROR
// clear, and is told by a second lock between the overflow and the drain.
int test_overflow_read_boundary(TopBench& bench) {
    const char* name = "top_corner_overflow_read_boundary";
    TrafficLog traffic;
    watch(bench, traffic);
    TrafficRun run(bench, name);
    if (!run.start("top_mod_steps_up", 1, 1)) return 1;
    ComparedLane& lane = run.lane(0);
    const long start = bench.cycle;
    while (bench.alive() && lane.trace.last() != kRun && bench.cycle - start < 1500000) serve_compared(bench, run.all);
    bench.result.check(lane.trace.last() == kRun, "lane in RUN after the acquisition");
    if (lane.trace.last() != kRun) return 0;
    const unsigned epoch = epoch_of(lane.trace.status);
    bench.result.count_check();
    if (run.scenario.truth.steps.empty() || bench.adc.beats_since_reset > run.scenario.truth.steps[0].sample) {
        bench.result.fail("RUN after the first modulation step");
        return 0;
    }

    // a held write channel makes tkd_dma drop LLR groups and never holds back tkd_cap, so the ring must not fill
    const long held = bench.cycle;
    bench.memory.knobs.awready = 0.0;
    bench.memory.knobs.wready = 0.0;
    while (bench.alive() && bench.cycle - held < kHeldCycles) serve_compared(bench, run.all);
    bench.memory.knobs.awready = 1.0;
    bench.memory.knobs.wready = 1.0;
    bench.result.check(traffic.of(kOverflowPulse, 0).empty(), "no ring overflow while the write channel is held");
    std::printf("  write channel held for %ld cycles from cycle %ld, %zu overflows\n", kHeldCycles, held,
                traffic.of(kOverflowPulse, 0).size());

    // a base quantum of zero never covers the cost of a cumulant item
    while (bench.alive() && bench.adc.beats_since_reset < run.scenario.truth.steps[0].sample) serve_compared(bench, run.all);
    bench.program(kCumQuantum, 0);
    bench.program(lane_addr(0, kEvent), 0x3FF);
    const long starved = bench.cycle;
    auto overflowed = [&traffic, starved](TrafficEvent& found) {
        for (const TrafficEvent& e : traffic.of(kOverflowPulse, 0)) {
            if (e.cycle < starved) continue;
            found = e;
            return true;
        }
        return false;
    };
    TrafficEvent overflow{};
    while (bench.alive() && bench.cycle - starved < 1500000 && !overflowed(overflow)) serve_compared(bench, run.all);
    const uint32_t event = bench.read(lane_addr(0, kEvent));
    const bool seen = overflowed(overflow);
    bench.result.check((event & kEventOverflow) && seen, "ring overflow of lane 0 after the starved decision");
    if (!seen) return 0;
    bench.program(kCumQuantum, 512);

    const long drain = bench.cycle;
    bool renewed = false;
    while (bench.alive() && bench.cycle - drain < 2500000 && !renewed) {
        serve_compared(bench, run.all);
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            renewed |= !seen.record.acquisition && seen.record.epoch != epoch;
        }
    }
    bench.result.check(renewed, "demodulated record of a new epoch after the overflow");
    if (!renewed) return 0;
    run.tuned(0, epoch);

    // boundaries around the overflow, up to the RESTART that opens the next epoch
    long restarted = bench.cycle;
    for (const TrafficEvent& e : traffic.of(kRestartCmd, 0)) {
        if (e.cycle > overflow.cycle) {
            restarted = e.cycle;
            break;
        }
    }
    const std::vector<LaneBoundary> boundaries = lane_boundaries(traffic, 0, start);
    const LaneBoundary* pending = nullptr;
    for (const LaneBoundary& boundary : boundaries) {
        if (boundary.sent < overflow.cycle) pending = &boundary;
    }
    unsigned locks_after = 0;
    for (const TrafficEvent& lock : traffic.of(kBoundaryLock, 0)) {
        if (lock.cycle < overflow.cycle || lock.cycle > restarted) continue;
        ++locks_after;
        std::printf("  lock at cycle %ld, %ld after the overflow, popped up to lane sample %u\n", lock.cycle,
                    lock.cycle - overflow.cycle, lock.a - lock.b);
    }
    std::printf("  overflow at cycle %ld: writer at lane sample %u, backlog %u, so popped up to about %u\n",
                overflow.cycle, overflow.a, overflow.b, overflow.a - overflow.b);
    for (const LaneBoundary& boundary : boundaries) {
        if (boundary.sent < overflow.cycle - 200000) continue;
        std::printf("  %s boundary %u accepted at cycle %ld, locked at cycle %ld\n", kind_name(boundary.kind),
                    boundary.index, boundary.sent, boundary.locked);
    }
    const bool commit_unlocked = pending && pending->kind == kKindCommit &&
                                 (pending->locked < 0 || pending->locked >= overflow.cycle);
    const bool aimed = commit_unlocked && locks_after == 2;
    std::printf("  %u locks between the overflow and the RESTART at cycle %ld; pending at the overflow: %s %u\n",
                locks_after, restarted, pending ? kind_name(pending->kind) : "none", pending ? pending->index : 0);
    bench.result.count_check();
    if (!aimed) {
        bench.result.fail("no commit boundary read but not popped at the overflow: pending %s boundary %u, %u locks "
                          "after the overflow", pending ? kind_name(pending->kind) : "no", pending ? pending->index : 0,
                          locks_after);
    }

    // the records of the epoch, the last one closed by the overflow
    std::vector<const BurstCollector::Seen*> records;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (seen.record.epoch == epoch) records.push_back(&seen);
    }
    bench.result.count_check();
    if (records.size() < 2) {
        bench.result.fail("%zu records of epoch %u", records.size(), epoch);
        return 0;
    }
    const Record& closing = records.back()->record;
    const Record& before = records[records.size() - 2]->record;
    const uint32_t end = closing.first_seq + closing.sample_count;
    std::printf("  last two records: lane samples %u + %u ERROR %d, %u + %u ERROR %d\n", before.first_seq,
                before.sample_count, before.error, closing.first_seq, closing.sample_count, closing.error);
    if (aimed) {
        bench.result.count_check();
        if (before.first_seq + before.sample_count != pending->index || closing.first_seq != pending->index) {
            bench.result.fail("records do not meet at the commit boundary %u", pending->index);
        }
    }

    // the model ends a burst at wr_top only for a read commit boundary, every other end is one of its own
    tkd_block::LaneModel& model = run.block->lane(0);
    const uint64_t t0 = run.events[0].beat;
    const uint64_t d = 4u << lane.tuning.dcode;
    model.tune(lane.bank, lane.tuning, t0);
    if (aimed) {
        run.block->run(t0 + d * closing.first_seq);
        model.end_at(end, false);
    }
    run.block->run(t0 + d * (end + 8192));
    std::vector<tkd_block::Burst> want;
    for (const tkd_block::Burst& burst : model.bursts()) {
        if (burst.record.epoch == epoch) want.push_back(burst);
    }

    // ERROR is set on the burst cut by the overflow only
    size_t index = 0;
    unsigned mismatched = 0;
    for (size_t k = 0; k < records.size(); ++k) {
        bench.result.count_check();
        if (index >= want.size()) {
            bench.result.fail("record %zu of epoch %u beyond the %zu bursts of the model", k, epoch, want.size());
            break;
        }
        const size_t covered = std::min<size_t>(std::max(1u, records[k]->record.burst_count), want.size() - index);
        tkd_block::Burst expected = merged(want, index, covered);
        index += covered;
        expected.record.error = k + 1 == records.size();
        mismatched += compare_burst(bench, name, k, expected, *records[k]);
    }
    unsigned truncated = 0;
    for (const BurstCollector::Seen* seen : records) truncated += seen->record.truncated;
    bench.result.check(truncated > 0, "LLR groups dropped while the write channel was held");
    std::printf("  %zu records of epoch %u compared with the model (%zu bursts), %u differ, %u TRUNCATED\n",
                records.size(), epoch, want.size(), mismatched, truncated);
    check_sequence(bench, lane);
    return 0;
}

const TopTestAdd kOverflowReadBoundary("top_corner_overflow_read_boundary", test_overflow_read_boundary, 5000000, 20);

}  // namespace
