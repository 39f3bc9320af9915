#include <cstdio>
#include <cstring>
#include <functional>
#include <map>

#include "tb_cap_bench.h"

using tkd_cap::Delivered;
using tkd_cap::Phase;
using tkd_cap::kEnd;
using tkd_cap::kCommit;
using tkd_cap::kPause;
using tkd_cap::kFlagBlock;
using tkd_cap::kFlagBoundary;
using tkd_cap::kOpBlock;
using tkd_cap::kOpBnd;
using tkd_cap::kOpDemod;
using tkd_cap::kOpEnd;
using tkd_cap::kOpReset;
using tkd_cap::kUnitWords;

namespace {

constexpr long kMinChecks = 2000;

std::unique_ptr<Bench> make_bench(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = std::make_unique<Bench>(name, seed, argc, argv);
    bench->reset(4);
    return bench;
}

unsigned capture_of(unsigned clen) { return 2048u << clen; }

// scripted RESTART a few samples ahead of the source, returns the anchor
uint32_t restart_lane(Bench& bench, unsigned lane, unsigned epoch, unsigned clen, uint32_t gap) {
    Source& source = bench.source(lane);
    const uint32_t start = source.seq + 4;
    const uint32_t anchor = start + capture_of(clen) + gap;
    bench.send(bench.restart(lane, epoch, source.tune_epoch, start, anchor, clen));
    bench.drain_script(4);
    bench.agent(lane).epoch = epoch;
    return anchor;
}

uint32_t start_lane(Bench& bench, unsigned lane, unsigned base, unsigned quota, unsigned clen, unsigned epoch,
                    uint32_t gap) {
    bench.send(bench.ring(lane, base, quota));
    bench.drain_script(4);
    bench.run(1);
    return restart_lane(bench, lane, epoch, clen, gap);
}

bool wait_capture(Bench& bench, unsigned lane, unsigned clen) {
    const long limit = long(capture_of(clen)) * long(8u << bench.source(lane).dcode) + 2000;
    const long since = bench.restart_cycle(lane);
    return bench.run_until([&]() { return bench.pulsed(kPulseCaptureDone, lane, since); }, limit, "capture done");
}

bool analyse(Bench& bench, unsigned lane) {
    const long passes = bench.stats.lane_passes[lane];
    bench.start_analysis(lane);
    bench.run(1);
    return bench.run_until([&]() { return bench.stats.lane_passes[lane] >= passes + 2; }, 60000,
                           "two capture passes");
}

void send_now(Bench& bench, const Command& command) {
    bench.send(command);
    bench.drain_script(4);
}

// the pulse of the current cycle, for a command placed in that cycle
bool wait_pulse(Bench& bench, std::array<bool, kLanes> Outputs::*member, unsigned lane, long limit, const char* what) {
    return bench.run_until([&]() { return (bench.out().*member)[lane]; }, limit, what);
}

bool wait_since(Bench& bench, Pulse pulse, unsigned lane, long since, long limit, const char* what) {
    return bench.run_until([&]() { return bench.pulsed(pulse, lane, since); }, limit, what);
}

// RESET leaves the lane without a ring, its old region frees with the release pulse
void reset_and_regrant(Bench& bench, unsigned lane, unsigned epoch, unsigned base, unsigned quota, long gap = 0) {
    const long reset = bench.cycle();
    send_now(bench, bench.simple(kOpReset, lane, 0, 0, epoch));
    bench.run(gap);
    wait_since(bench, kPulseRelease, lane, reset, 20, "release of the ring after RESET");
    const long accepts = bench.model().accepts;
    send_now(bench, bench.ring(lane, base, quota));
    bench.run(1);
    bench.result().check(bench.model().accepts == accepts + 1, "released ring granted again");
}

uint32_t delivered_next(Bench& bench, unsigned lane) { return bench.agent(lane).delivered_next; }

// the prefetch fifo of the model holds a flagged sample
bool flag_queued(Bench& bench, unsigned lane, unsigned flag) {
    for (const auto& queued : bench.model().lane(lane).fifo)
        if (queued.sample.flags & flag) return true;
    return false;
}

const Delivered* last_delivered(Bench& bench, unsigned lane) {
    const auto& delivered = bench.model().delivered;
    for (auto it = delivered.rbegin(); it != delivered.rend(); ++it)
        if (it->lane == lane) return &*it;
    return nullptr;
}

bool delivered_with_flag(Bench& bench, unsigned lane, uint32_t seq, unsigned flag) {
    for (const auto& item : bench.model().delivered)
        if (item.lane == lane && item.sample.seq == seq && (item.sample.flags & flag)) return true;
    return false;
}

bool lanes_empty(Bench& bench) {
    for (unsigned l = 0; l < kLanes; ++l) {
        const tkd_cap::Lane& lane = bench.model().lane(l);
        if (!lane.fifo.empty()) return false;
        if (lane.phase == Phase::kRun && lane.rd_en && !lane.paused && !lane.bnd_valid && lane.rd_seq != lane.wr_top)
            return false;
    }
    return true;
}

// sources stop, every lane is popped until the stored samples are out
void drain_all(Bench& bench, long cycles) {
    bench.agents_on = false;
    for (unsigned l = 0; l < kLanes; ++l) bench.source(l).enabled = false;
    bench.pop_allowed.fill(true);
    bench.pop_percent = 100;
    bench.run(cycles);
    bench.run_until([&]() { return lanes_empty(bench); }, 40000, "prefetch fifos empty");
    bench.pop_percent = 0;
    bench.run(4);
}

AgentPolicy streaming_policy(unsigned base, unsigned quota) {
    AgentPolicy policy;
    policy.enabled = true;
    policy.ring = Ring{base, quota};
    policy.bnd_per_mille = 3;
    policy.kind_weight = {{1, 0, 0}};
    policy.attempt_samples = 2500;
    return policy;
}

void use_agent(Bench& bench, unsigned lane, const AgentPolicy& policy) {
    bench.agent(lane).policy = policy;
    bench.agent(lane).ring_wanted = true;
    bench.agents_on = true;
}

// slow lanes capture at a fast rate and then fall to their run rate
void run_rates(Bench& bench, const std::array<unsigned, kLanes>& capture, const std::array<unsigned, kLanes>& run) {
    bench.cycle_hook = [&bench, capture, run](Inputs&) {
        for (unsigned l = 0; l < kLanes; ++l)
            bench.source(l).dcode = bench.model().lane(l).phase == Phase::kRun ? run[l] : capture[l];
    };
}

int test_capture_anchor(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 2);
    b.enable_source(1, 0, 0);
    b.run(20);
    start_lane(b, 0, 0, 4, 0, 1, 100);

    // lane 1 gets DEMOD while it still skips towards a far anchor
    start_lane(b, 1, 8, 8, 0, 1, 3000);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    wait_capture(b, 1, 0);
    analyse(b, 1);
    b.result().check(b.model().lane(1).phase == Phase::kSkip, "lane 1 still before its anchor");
    send_now(b, b.simple(kOpDemod, 1));
    b.pop_percent = 60;
    b.run(20000);
    drain_all(b, 3000);
    b.result().check(b.stats.passes == 4, "both captures streamed twice");
    b.result().check(b.stats.delivered[0] > 3000, "demod samples delivered");
    b.result().check(b.stats.delivered[1] > 1000 && b.model().lane(1).popped > 0, "lane 1 delivered from its anchor");

    return b.finish(kMinChecks);
}

int test_clen(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    const unsigned bases[3] = {0, 3, 8};
    const unsigned quotas[3] = {3, 5, 9};
    for (unsigned l = 0; l < 3; ++l) {
        AgentPolicy policy = streaming_policy(bases[l], quotas[l]);
        policy.clen = l;
        policy.attempt_samples = 3000;
        use_agent(b, l, policy);
        b.enable_source(l, l == 1 ? 1 : 0, 3);
    }
    b.next_with_start[2] = true;
    b.pop_percent = 70;
    b.run(150000);
    drain_all(b, 4000);
    for (unsigned l = 0; l < 3; ++l) b.result().check(b.stats.attempts[l] >= 2, "every capture length restarted");
    b.result().check(b.stats.passes >= 6, "every capture length streamed");
    return b.finish(kMinChecks);
}

int test_ring_order(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    std::array<unsigned, kLanes> capture{};
    std::array<unsigned, kLanes> run{};
    for (unsigned l = 0; l < kLanes; ++l) {
        use_agent(b, l, streaming_policy(4 * l, 4));
        capture[l] = unsigned(b.rng()() % 2);
        run[l] = unsigned(b.rng()() % 7);
        b.enable_source(l, capture[l], int(b.rng()() % 9));
    }
    run[0] = 0;
    run[7] = 6;
    run_rates(b, capture, run);
    b.pop_percent = 70;
    b.run(160000);
    drain_all(b, 5000);
    long lanes_with_demod = 0;
    for (unsigned l = 0; l < kLanes; ++l) lanes_with_demod += b.stats.delivered[l] > 0;
    b.result().check(lanes_with_demod == kLanes, "every lane delivered demod samples");
    return b.finish(kMinChecks);
}

// the capture stays protected until the last read of the second pass, also after an abort
int test_capture_held(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 0);
    b.pop_percent = 90;
    uint32_t anchor = start_lane(b, 0, 0, 3, 0, 1, 8);
    wait_capture(b, 0, 0);

    // the second pass waits for cyc_cap_next while the ring comes round to the capture
    b.hold_next = true;
    b.start_analysis(0);
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow while the second pass waits");
    b.result().check(b.stats.lane_passes[0] == 1, "first pass streamed before the overflow");
    b.result().check(b.model().lane(0).wr_top == anchor + 1024, "burst ends before the capture words");
    b.release_next();
    b.run_until([&]() { return b.stats.lane_passes[0] == 2; }, 4000, "second pass after the overflow");

    // an aborted stream leaves the capture protected
    b.run(10);
    anchor = restart_lane(b, 0, 2, 0, 8);
    wait_capture(b, 0, 0);
    b.start_analysis(0);
    b.run(200);
    b.abort_analysis();
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow after the abort");
    b.result().check(b.model().lane(0).wr_top == anchor + 1024, "aborted capture still protected");

    // read in time, the ring then reuses the capture words without an overflow
    b.run(10);
    restart_lane(b, 0, 3, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    const long overflows = b.model().lane(0).overflow_count;
    b.run(3072 * 8);
    b.result().check(b.model().lane(0).overflow_count == overflows && !b.model().lane(0).cap_in_ring,
                     "capture words reused after the second pass");
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

int test_latency(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 0);
    start_lane(b, 0, 4, 4, 0, 2, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.pop_percent = 100;
    b.run(400);
    b.source(0).dcode = 6;
    b.run(30000);
    send_now(b, b.simple(kOpReset, 0, 0, 0, 3));
    b.run(20);
    b.result().check(b.model().ready_latency_checks >= 8, "ready seen at the read latency into an empty fifo");
    b.result().check(b.model().pair_latency_checks >= 1, "capture pair seen at the read latency");
    std::printf("  %s: %ld ready and %ld pair latency checks\n", name.c_str(), b.model().ready_latency_checks,
                b.model().pair_latency_checks);
    return b.finish(kMinChecks, false);
}

int test_boundary_commit(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    AgentPolicy policy = streaming_policy(0, 4);
    policy.bnd_per_mille = 150;
    policy.bnd_reach = 20;
    policy.attempt_samples = 0;
    use_agent(b, 0, policy);
    use_agent(b, 1, streaming_policy(8, 4));
    b.enable_source(0, 0, 1);
    b.enable_source(1, 1, 4);
    b.pop_percent = 50;
    b.run(60000);
    drain_all(b, 3000);
    b.result().check(b.stats.boundaries >= 20, "commit boundaries passed");
    b.result().check(b.stats.refused >= 1, "late boundaries refused");
    return b.finish(kMinChecks);
}

int test_pause_resume(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    AgentPolicy policy = streaming_policy(0, 8);
    policy.kind_weight = {{4, 1, 0}};
    policy.bnd_per_mille = 10;
    policy.pause_max = 1500;
    policy.attempt_samples = 0;
    use_agent(b, 0, policy);
    b.enable_source(0, 0, 2);
    b.pop_percent = 80;
    b.run(80000);
    drain_all(b, 4000);
    b.result().check(b.stats.boundaries >= 5, "pauses passed");
    b.result().check(b.model().overflows == 0, "the ring absorbed every pause");
    return b.finish(kMinChecks, false);
}

int test_boundary_end(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 1);
    start_lane(b, 0, 0, 4, 0, 1, 40);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.pop_percent = 100;
    b.run_until([&]() { return b.stats.delivered[0] >= 200; }, 5000, "demod samples");
    const uint32_t end = delivered_next(b, 0) + 24;
    send_now(b, b.simple(kOpBnd, 0, end, kEnd));
    b.run(2);
    b.result().check(b.model().lane(0).bnd_valid && b.model().lane(0).bnd == end, "end boundary accepted");

    // tkd_tim holds back the flagged sample, so no drained pulse may come
    b.run_until([&]() { return flag_queued(b, 0, kFlagBoundary); }, 2000, "flagged sample in the prefetch fifo");
    b.pop_allowed[0] = false;
    bool early = false;
    for (int k = 0; k < 600; ++k) {
        b.step();
        early = early || b.out().drained[0];
    }
    b.result().check(!early, "no drained pulse while the flagged sample waits in the prefetch fifo");
    b.pop_allowed[0] = true;
    wait_since(b, kPulseDrained, 0, b.cycle(), 200, "drained after the flagged pop");
    const Delivered* last = last_delivered(b, 0);
    b.result().check(last && last->sample.seq == end - 1 && (last->sample.flags & kFlagBoundary),
                     "burst ends at the end boundary with its flag");

    b.run(1);
    restart_lane(b, 0, 2, 0, 16);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(3000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

int test_block(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    AgentPolicy policy = streaming_policy(8, 4);
    policy.block_per_mille = 100;
    policy.bnd_per_mille = 30;
    policy.bnd_reach = 32;
    use_agent(b, 1, policy);
    b.enable_source(1, 0, 3);
    b.enable_source(0, 0, 1);
    const uint32_t anchor = start_lane(b, 0, 0, 4, 0, 1, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);

    // both flags on the anchor, placed before the reader starts
    b.send(b.simple(kOpBlock, 0, anchor));
    b.send(b.simple(kOpBnd, 0, anchor + 1, kCommit));
    b.send(b.simple(kOpDemod, 0));
    b.drain_script(8);
    b.pop_percent = 60;
    b.run(600);
    b.result().check(delivered_with_flag(b, 0, anchor, kFlagBlock) && delivered_with_flag(b, 0, anchor, kFlagBoundary),
                     "block and boundary flags on the anchor");

    // a second block start waits, a boundary can be pending with the block start
    const uint32_t next = delivered_next(b, 0);
    const long refused = b.model().refusals;
    b.send(b.simple(kOpBlock, 0, next + 40));
    b.send(b.simple(kOpBlock, 0, next + 60));
    b.send(b.simple(kOpBnd, 0, next + 50, kCommit));
    b.drain_script(8);
    b.run(2);
    b.result().check(b.model().refusals == refused + 1, "second block start refused, boundary accepted");
    b.run(3000);
    b.result().check(delivered_with_flag(b, 0, next + 40, kFlagBlock), "block flag on the block start");
    b.result().check(delivered_with_flag(b, 0, next + 49, kFlagBoundary), "boundary flag with a block pending");
    b.run(40000);
    drain_all(b, 3000);
    b.result().check(b.stats.blocks >= 5, "random block starts flagged");
    return b.finish(kMinChecks, false);
}

int test_ring_release(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 1);
    b.enable_source(1, 0, 1);
    auto answer = [&](const Command& command, bool expected, const char* what) {
        const long accepts = b.model().accepts;
        send_now(b, command);
        b.run(1);
        b.result().check((b.model().accepts > accepts) == expected, what);
    };
    answer(b.ring(0, 0, 4), true, "free ring granted");
    answer(b.ring(1, 2, 4), false, "ring overlapping another lane's pending ring refused");
    answer(b.ring(1, 4, 4), true, "adjacent ring granted");
    answer(b.ring(1, 6, 2), false, "ring overlapping the lane's own pending ring refused");
    answer(b.ring(4, 20, 1), false, "quota below the minimum refused");
    answer(b.ring(4, 30, 3), false, "ring past the end of the memory refused");

    // RESET drops a pending ring
    answer(b.ring(5, 24, 3), true, "ring of an idle lane granted");
    send_now(b, b.simple(kOpReset, 5, 0, 0, 1));
    b.run(2);
    answer(b.ring(6, 24, 3), true, "ring dropped by RESET granted to another lane");

    // two requests in consecutive cycles, the second sees the first reservation
    const long accepts = b.model().accepts;
    b.send(b.ring(2, 8, 3));
    b.send(b.ring(3, 9, 3));
    b.drain_script(4);
    b.run(1);
    b.result().check(b.model().accepts == accepts + 1, "back-to-back overlapping rings, one granted");

    restart_lane(b, 0, 1, 0, 0);
    restart_lane(b, 1, 1, 0, 0);
    answer(b.ring(3, 0, 3), false, "ring overlapping an active ring refused");
    wait_capture(b, 0, 0);
    answer(b.ring(0, 12, 4), true, "new ring for lane 0 granted");
    analyse(b, 0);
    const long ended = b.cycle();
    send_now(b, b.simple(kOpEnd, 0));
    wait_since(b, kPulseDrained, 0, ended, 10, "drained after END");

    // the old ring is held until its reads are back, then released
    const long restarted = b.cycle();
    b.send(b.restart(0, 2, b.source(0).tune_epoch, b.source(0).seq + 4, b.source(0).seq + 4 + 2048, 0));
    b.drain_script(4);
    wait_since(b, kPulseRelease, 0, restarted, 20, "release of the old ring");
    b.run(1);
    answer(b.ring(3, 0, 3), true, "released ring granted to another lane");
    answer(b.ring(2, 16, 4), true, "free ring granted");
    b.result().check(b.model().lane(0).active.base == 12, "lane 0 moved to its new ring");

    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(4000);
    drain_all(b, 2000);
    return b.finish(kMinChecks, false);
}

void background_lanes(Bench& bench, unsigned first, unsigned count) {
    for (unsigned l = first; l < first + count; ++l) {
        use_agent(bench, l, streaming_policy(4 * l, 4));
        bench.enable_source(l, unsigned(bench.rng()() % 3), 3);
    }
}

int test_overflow(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    background_lanes(b, 1, 3);
    b.pop_percent = 80;
    b.enable_source(0, 0, 0);
    b.send(b.ring(0, 20, 3));
    b.drain_script(20);
    b.run(1);
    const uint32_t anchor = restart_lane(b, 0, 1, 0, 24);
    wait_capture(b, 0, 0);

    // the capture is never read, so the ring wraps onto it
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow onto the unread capture");
    b.result().check(b.out().drained[0], "overflow and drained in one cycle");
    b.result().check(b.model().lane(0).wr_top == anchor + 3 * 1024 - 2048, "burst ends before the capture words");
    b.run(50);
    restart_lane(b, 0, 2, 0, 24);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(20000);
    drain_all(b, 3000);
    return b.finish(kMinChecks);
}

int test_overflow_demod(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    background_lanes(b, 1, 3);
    b.pop_percent = 90;
    b.enable_source(0, 0, 1);
    b.send(b.ring(0, 20, 4));
    b.drain_script(20);
    b.run(1);
    restart_lane(b, 0, 1, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run_until([&]() { return b.stats.delivered[0] >= 500; }, 5000, "demod samples");

    // tkd_tim stops popping the lane, the ring fills behind the reader
    b.pop_allowed[0] = false;
    wait_pulse(b, &Outputs::overflow, 0, 4096 * 6, "overflow behind the reader");
    const long overflowed = b.cycle();
    const uint32_t top = b.model().lane(0).wr_top;
    b.pop_allowed[0] = true;
    wait_since(b, kPulseDrained, 0, overflowed, 8000, "drained after the overflow");
    const Delivered* last = last_delivered(b, 0);
    b.result().check(last && last->sample.seq == top - 1 && (last->sample.flags & kFlagBoundary),
                     "burst ends at the last intact sample with the boundary flag");
    b.result().check(b.model().lane(0).overflow_count == 1, "one overflow counted");
    b.run(20000);
    drain_all(b, 3000);
    return b.finish(kMinChecks);
}

int test_overflow_pause(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    background_lanes(b, 2, 2);
    b.pop_percent = 90;
    b.enable_source(0, 0, 1);
    start_lane(b, 0, 0, 3, 0, 1, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run_until([&]() { return b.stats.delivered[0] >= 300; }, 5000, "demod samples");
    const uint32_t pause = delivered_next(b, 0) + 30;
    send_now(b, b.simple(kOpBnd, 0, pause, kPause));
    wait_pulse(b, &Outputs::boundary, 0, 2000, "pause boundary popped");

    // no RESUME, the ring fills up to the pause point
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow while paused");
    wait_since(b, kPulseDrained, 0, b.cycle(), 100, "drained after the overflow");
    const Delivered* last = last_delivered(b, 0);
    b.result().check(last && last->sample.seq == pause - 1, "burst ends at the pause point");
    b.run(10000);
    drain_all(b, 3000);
    return b.finish(kMinChecks);
}

int test_overflow_boundary(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    background_lanes(b, 2, 2);
    b.pop_percent = 90;
    b.enable_source(0, 0, 1);
    start_lane(b, 0, 0, 3, 0, 1, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run_until([&]() { return b.stats.delivered[0] >= 300; }, 5000, "demod samples");
    b.pop_allowed[0] = false;
    const uint32_t boundary = delivered_next(b, 0) + 100;
    send_now(b, b.simple(kOpBnd, 0, boundary, kCommit));
    b.run(2);
    b.result().check(b.model().lane(0).bnd_valid, "commit boundary accepted");
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow with a boundary pending");
    const long overflowed = b.cycle();
    b.pop_allowed[0] = true;
    wait_since(b, kPulseDrained, 0, overflowed, 2000, "drained at the boundary");
    const Delivered* last = last_delivered(b, 0);
    b.result().check(last && last->sample.seq == boundary - 1 && (last->sample.flags & kFlagBoundary),
                     "pending boundary becomes the end");
    b.run(10000);
    drain_all(b, 3000);
    return b.finish(kMinChecks);
}

int test_end_reset(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 1);
    start_lane(b, 0, 0, 4, 0, 1, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);

    // END, RESET on the next cycle, RING in the first cycle after the reset, which the
    // held old ring refuses until its release
    const long ended = b.cycle();
    b.send(b.simple(kOpEnd, 0));
    b.send(b.simple(kOpReset, 0, 0, 0, 2));
    b.send(b.ring(0, 16, 4));
    std::vector<Outputs> seen;
    for (int k = 0; k < 4; ++k) {
        b.step();
        seen.push_back(b.out());
    }
    // seen[k] is the cycle after step k, so END is at step 0, RESET at step 1
    b.result().check(seen[0].epoch[0] == 1 && seen[1].epoch[0] == 2 && seen[1].drained[0],
                     "drained with the new epoch in the cycle after RESET");
    b.result().check(!seen[0].drained[0] || seen[0].epoch[0] == 1, "a drained pulse of the END carries the old epoch");
    b.result().check(seen[2].cmd_done, "RING answered in the first cycle after the reset");
    if (!seen[2].cmd_accept) {
        wait_since(b, kPulseRelease, 0, ended, 20, "release of the ring after RESET");
        send_now(b, b.ring(0, 16, 4));
        b.run(1);
        b.result().check(b.out().cmd_accept || b.model().lane(0).pending.valid(), "ring granted after the release");
    }
    Source& source = b.source(0);
    send_now(b, b.restart(0, 3, source.tune_epoch, source.seq + 4, source.seq + 4 + 2048 + 8, 0));
    b.run(1);
    b.result().check(b.out().epoch[0] == 3, "RESTART taken on the new ring");
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(3000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

int overflow_then(const std::string& name, uint64_t seed, int argc, char** argv, unsigned op) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    background_lanes(b, 4, 2);
    b.pop_percent = 80;
    b.enable_source(0, 0, 0);
    start_lane(b, 0, 0, 3, 0, 1, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    wait_pulse(b, &Outputs::overflow, 0, 3072 * 6, "overflow before DEMOD");
    const long drained = b.out().drained[0];
    b.step();
    long pulses = drained + b.out().drained[0];

    // the command arrives at the stopped lane and is ignored
    send_now(b, b.simple(op, 0));
    for (int k = 0; k < 100; ++k) {
        b.step();
        pulses += b.out().drained[0];
    }
    b.result().check(pulses == 1, "exactly one drained pulse");
    b.result().check(!b.model().lane(0).rd_en, "reader stays off");
    restart_lane(b, 0, 2, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(3000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

// RESET of a lane with popped samples, RESTART a few cycles later
int test_reset_backlog(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 1);
    b.send(b.ring(0, 0, 4));
    b.drain_script(4);
    b.run(1);
    unsigned epoch = 1;
    b.pop_percent = 70;
    for (int round = 0; round < 6; ++round) {
        restart_lane(b, 0, epoch, 0, 8);
        wait_capture(b, 0, 0);
        analyse(b, 0);
        send_now(b, b.simple(kOpDemod, 0));
        b.run(300 + long(b.rng()() % 300));
        epoch = (epoch + 1) & 15u;
        reset_and_regrant(b, 0, epoch, 0, 4, round % 3);
        epoch = (epoch + 1) & 15u;
    }
    drain_all(b, 1000);
    return b.finish(kMinChecks, false);
}

int test_reset_analysis(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 0);
    b.send(b.ring(0, 0, 3));
    b.drain_script(4);
    b.run(1);
    unsigned epoch = 1;
    long stopped = 0;
    for (int round = 0; round < 17; ++round) {
        restart_lane(b, 0, epoch, 0, 8);
        epoch = (epoch + 1) & 15u;
        wait_capture(b, 0, 0);
        b.start_analysis(0);
        b.run(10 + long(b.rng()() % 1500));
        const long pairs = b.stats.pairs;
        reset_and_regrant(b, 0, epoch, 0, 3);
        epoch = (epoch + 1) & 15u;
        b.run(30);
        stopped += b.stats.pairs <= pairs + 1;
        b.result().check(!b.out().ana_busy, "capture stream stopped by the lane reset");
    }
    b.result().check(stopped == 17, "no capture pair after any reset");
    restart_lane(b, 0, epoch, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(2000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

int test_reset_in_flight(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 0);
    b.enable_source(1, 1, 2);
    start_lane(b, 1, 8, 4, 0, 1, 8);
    start_lane(b, 0, 0, 4, 0, 1, 8);
    unsigned epoch = 1;
    long hits = 0;
    bool armed = false;

    // RESET in the cycle of a read of the lane and again in the next cycle
    b.peek_hook = [&](Inputs& in, bool enable, bool write, unsigned addr) {
        if (!armed || in.command.valid || !enable || write || addr >= 4 * kUnitWords) return;
        epoch = (epoch + 1) & 15u;
        in.command = b.simple(kOpReset, 0, 0, 0, epoch);
        epoch = (epoch + 1) & 15u;
        b.send(b.simple(kOpReset, 0, 0, 0, epoch));
        armed = false;
        ++hits;
    };
    auto read_went_out = [&](const char* what) {
        const Access& read = b.last_access();
        b.result().check(read.valid && !read.write && read.addr < 4 * kUnitWords, what);
    };

    // two resets while an analysis read of the lane is in flight
    wait_capture(b, 0, 0);
    b.start_analysis(0);
    b.run(40);
    armed = true;
    const long first = b.cycle();
    b.run_until([&]() { return !armed; }, 2000, "analysis read of the lane");
    read_went_out("analysis read issued in the cycle of the first reset");
    b.run(40);
    b.result().check(!b.out().ana_busy, "capture stream stopped");
    b.result().check(b.pulsed(kPulseRelease, 0, first), "ring released after the resets");
    send_now(b, b.ring(0, 0, 4));

    // two resets while a prefetch read of the lane is in flight
    epoch = (epoch + 1) & 15u;
    restart_lane(b, 0, epoch, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.pop_percent = 100;
    b.run(600);
    armed = true;
    const long second = b.cycle();
    b.run_until([&]() { return !armed; }, 2000, "prefetch read of the lane");
    read_went_out("prefetch read issued in the cycle of the first reset");
    b.run(40);
    b.result().check(!b.out().ready[0], "nothing of the lane left in the prefetch fifo");
    b.result().check(hits == 2, "both reads hit by two resets");
    b.result().check(b.pulsed(kPulseRelease, 0, second), "ring released after the resets");
    send_now(b, b.ring(0, 0, 4));
    epoch = (epoch + 1) & 15u;
    restart_lane(b, 0, epoch, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    b.run(3000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

AgentPolicy random_policy(std::mt19937_64& rng, unsigned lane) {
    AgentPolicy policy;
    policy.enabled = true;
    policy.ring = Ring{3 * lane, 3};
    policy.end_percent = 10;
    policy.abort_percent = 5;
    policy.bnd_per_mille = 15;
    policy.block_per_mille = 10;
    policy.kind_weight = {{6, 3, 1}};
    policy.retune_percent = 30;
    policy.ring_move_percent = 30;
    policy.pause_max = 2000;
    policy.attempt_samples = 1000 + uint32_t(rng() % 4000);
    policy.anchor_gap_max = 200;
    return policy;
}

int test_random(const std::string& name, uint64_t seed, int argc, char** argv, int pop_percent, long cycles,
                int reset_per_million) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    std::array<unsigned, kLanes> capture{};
    std::array<unsigned, kLanes> run{};
    for (unsigned l = 0; l < kLanes; ++l) {
        AgentPolicy policy = random_policy(b.rng(), l);
        policy.reset_per_million = reset_per_million;
        use_agent(b, l, policy);
        capture[l] = unsigned(b.rng()() % 2);
        run[l] = unsigned(b.rng()() % 7);
        b.enable_source(l, capture[l], int(b.rng()() % 9));
    }
    run_rates(b, capture, run);
    b.pop_percent = pop_percent;
    b.run(cycles);
    drain_all(b, 5000);
    b.result().check(b.stats.passes >= 8, "captures streamed");
    std::printf("  %s: %ld passes, %ld boundaries, %ld blocks, %ld refused, %ld overflows, %ld resets, rings %ld "
                "granted %ld refused\n",
                name.c_str(), b.stats.passes, b.stats.boundaries, b.stats.blocks, b.stats.refused, b.stats.overflows,
                b.stats.resets, b.stats.ring_granted, b.stats.ring_refused);
    return b.finish(kMinChecks, false);
}

int test_global_reset(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    for (unsigned l = 0; l < kLanes; ++l) {
        AgentPolicy policy = streaming_policy(4 * l, 4);
        policy.kind_weight = {{3, 1, 0}};
        policy.bnd_per_mille = 10;
        use_agent(b, l, policy);
        b.enable_source(l, unsigned(b.rng()() % 2), 4);
    }
    b.pop_percent = 80;
    long first_cycle_accesses = 0;
    for (int round = 0; round < 2; ++round) {
        b.run(30000 + long(b.rng()() % 5000));
        b.global_reset(round == 0 ? 3 : 1);

        // a command and lane samples in the first cycle after the reset
        for (unsigned l = 0; l < kLanes; ++l) b.source(l).next = b.cycle();
        b.cycle_hook = [&](Inputs& in) {
            first_cycle_accesses += in.command.valid && in.sample_valid[0];
            b.cycle_hook = nullptr;
        };
        b.step();
    }
    b.run(30000);
    drain_all(b, 4000);
    b.result().check(first_cycle_accesses == 2, "access in the first cycle after each reset");
    b.result().check(b.stats.passes >= 4, "captures streamed after the resets");
    return b.finish(kMinChecks);
}

int test_lane_reset(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    for (unsigned l = 0; l < kLanes; ++l) {
        AgentPolicy policy = streaming_policy(4 * l, 4);
        policy.kind_weight = {{3, 2, 0}};
        policy.bnd_per_mille = 15;
        policy.block_per_mille = 10;
        policy.reset_per_million = 40;
        use_agent(b, l, policy);
        b.enable_source(l, unsigned(b.rng()() % 2), 3);
    }
    b.pop_percent = 85;

    // a pop of the lane in the cycle of its RESET, with a reset asked of a ready lane now and then
    long pops_at_reset = 0;
    long commands_after_reset = 0;
    std::array<long, kLanes> reset_at{};
    reset_at.fill(-10);
    b.cycle_hook = [&](Inputs& in) {
        const Command& command = in.command;
        if (command.valid && reset_at[command.lane] == b.cycle() - 1) ++commands_after_reset;
        if (command.valid && command.op == kOpReset) reset_at[command.lane] = b.cycle();
        if (command.valid && command.op == kOpReset && b.out().ready[command.lane]) {
            in.pop = true;
            in.pop_lane = command.lane;
            ++pops_at_reset;
        }
        if (b.cycle() % 5000 == 0) {
            for (unsigned l = 0; l < kLanes; ++l) {
                if (b.out().ready[l]) {
                    b.agent(l).force_reset = true;
                    break;
                }
            }
        }
    };
    b.run(150000);
    b.cycle_hook = nullptr;
    drain_all(b, 4000);
    b.result().check(b.stats.resets >= 10, "lane resets in traffic");
    b.result().check(pops_at_reset >= 5, "pops in the cycle of a RESET");
    b.result().check(commands_after_reset >= 5, "commands in the first cycle after a lane reset");
    std::printf("  %s: %ld lane resets, %ld with a pop in the same cycle, %ld with a command in the next\n",
                name.c_str(), b.stats.resets, pops_at_reset, commands_after_reset);
    return b.finish(kMinChecks, false);
}

int test_stale_epoch(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    Source& source = b.source(0);
    source.tune_epoch = 3;
    b.enable_source(0, 0, 1);
    b.pop_percent = 100;
    auto attempt = [&](unsigned epoch, uint32_t start) {
        const uint32_t anchor = start + 2048 + 40;
        b.send(b.restart(0, epoch, source.tune_epoch, start, anchor, 0));
        b.drain_script(4);
        wait_capture(b, 0, 0);
        analyse(b, 0);
        send_now(b, b.simple(kOpDemod, 0));
        b.run(3000);
        const uint32_t end = delivered_next(b, 0) + 20;
        const long sent = b.cycle();
        send_now(b, b.simple(kOpBnd, 0, end, kEnd));
        wait_since(b, kPulseDrained, 0, sent, 2000, "drained at the end boundary");
        b.result().check(b.agent(0).capture_first_known, "capture start seen");
        return anchor;
    };
    send_now(b, b.ring(0, 0, 4));
    b.run(1);
    attempt(5, source.seq + 4);

    // a retry without a retune, the capture start has already passed
    const uint32_t late = source.seq;
    attempt(6, late - 40);
    b.result().check(b.agent(0).capture_first >= late, "capture starts at the first sample after RESTART");

    // a retune that reaches tkd_ddc late, its old samples are dropped
    source.stale_until = b.cycle() + 500;
    source.stale_epoch = 3;
    source.stale_seq = source.seq;
    b.retune(0, 7);
    attempt(7, 4);
    b.result().check(b.agent(0).capture_first == 4, "capture of the new tuning from its start");
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

int test_analysis_abort(const std::string& name, uint64_t seed, int argc, char** argv) {
    auto bench = make_bench(name, seed, argc, argv);
    Bench& b = *bench;
    b.enable_source(0, 0, 1);
    b.enable_source(1, 0, 1);
    start_lane(b, 0, 0, 4, 0, 1, 8);
    start_lane(b, 1, 4, 4, 0, 1, 8);
    wait_capture(b, 0, 0);
    wait_capture(b, 1, 0);
    b.start_analysis(0);
    b.run_until([&]() { return b.stats.pairs >= 300; }, 2000, "capture pairs");
    const long pairs = b.stats.pairs;
    b.abort_analysis();
    b.run(20);
    b.result().check(b.stats.pairs <= pairs + 2, "capture stream stopped by the abort");
    b.result().check(!b.out().ana_busy, "port idle after the abort");
    const long ended = b.cycle();
    send_now(b, b.simple(kOpEnd, 0));
    wait_since(b, kPulseDrained, 0, ended, 10, "drained after END");
    analyse(b, 1);
    b.run(1);
    restart_lane(b, 0, 2, 0, 8);
    wait_capture(b, 0, 0);
    analyse(b, 0);
    send_now(b, b.simple(kOpDemod, 0));
    send_now(b, b.simple(kOpDemod, 1));
    b.pop_percent = 90;
    b.run(4000);
    drain_all(b, 2000);
    return b.finish(kMinChecks);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string test;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;

    using Test = std::function<int(const std::string&)>;
    std::map<std::string, Test> tests;
    auto add = [&](const char* name, int (*body)(const std::string&, uint64_t, int, char**), uint64_t offset = 0) {
        tests[name] = [=](const std::string& full) { return body(full, seed + offset, argc, argv); };
    };
    add("cap_capture_anchor", test_capture_anchor);
    add("cap_clen", test_clen);
    add("cap_ring_order", test_ring_order);
    add("cap_latency", test_latency);
    add("cap_capture_held", test_capture_held);
    add("cap_boundary_commit", test_boundary_commit);
    add("cap_pause_resume", test_pause_resume);
    add("cap_boundary_end", test_boundary_end);
    add("cap_block", test_block);
    add("cap_ring_release", test_ring_release);
    add("cap_overflow", test_overflow);
    add("cap_overflow_demod", test_overflow_demod);
    add("cap_overflow_pause", test_overflow_pause);
    add("cap_overflow_boundary", test_overflow_boundary);
    add("cap_end_reset", test_end_reset);
    tests["cap_demod_after_overflow"] = [=](const std::string& full) {
        return overflow_then(full, seed, argc, argv, kOpDemod);
    };
    tests["cap_end_after_overflow"] = [=](const std::string& full) {
        return overflow_then(full, seed, argc, argv, kOpEnd);
    };
    add("cap_reset_analysis", test_reset_analysis);
    add("cap_reset_backlog", test_reset_backlog);
    add("cap_reset_in_flight", test_reset_in_flight);
    add("cap_lane_reset", test_lane_reset);
    add("cap_global_reset", test_global_reset);
    add("cap_stale_epoch", test_stale_epoch);
    add("cap_analysis_abort", test_analysis_abort);
    const int pops[3] = {50, 75, 95};
    const int resets[3] = {10, 20, 5};
    for (int round = 0; round < 3; ++round) {
        const std::string name = "cap_random_" + std::to_string(round);
        tests[name] = [=](const std::string& full) {
            return test_random(full, seed + 7 * uint64_t(round + 1), argc, argv, pops[round], 200000, resets[round]);
        };
    }

#ifdef TB_CAP_MACROS
    for (const char* base : {"ring_order", "overflow_demod", "random_0"}) {
        const std::string plain = std::string("cap_") + base;
        const Test body = tests.at(plain);
        tests[std::string("cap_macro_") + base] = body;
    }
#endif

    auto found = tests.find(test);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", test.empty() ? "cap_unknown_test" : test.c_str());
        return 1;
    }
    return found->second(found->first);
}
