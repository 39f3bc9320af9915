#include <cmath>
#include <cstdio>
#include <vector>

#include "top_lanes.h"
#include "top_regs.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// a lane reset stops new bursts within a few cycles of its write, taken here as 8
constexpr long kStopCycles = 8;

// SCH_RETRY, so that an attempt that ends in a reject is retried after about 130,000 cycles at D = 8
// instead of a million
constexpr uint16_t kSchRetry = 0x098;
constexpr uint32_t kRetryPeriod = 0x20000;

// time for the acquisition and one retry
constexpr long kAcquireLimit = 700000;

// both carriers of top_reset_two are QPSK. Every decision is sent to the QPSK leaf, so that the lanes
// reach RUN whatever the classifier makes of the acquisition block.
void program_qpsk_tree(TopBench& bench) {
    bench.program(0x280, (leaf(kQpsk) << 26) | (leaf(kQpsk) << 20));
    bench.program(0x0C0, 0x1);
}

LaneSetup fixed_setup(int lane, const Carrier& carrier) {
    LaneSetup setup;
    setup.lane = lane;
    setup.automatic = false;
    setup.offset_hz = carrier.offset_hz;
    setup.bandwidth = unsigned(std::ceil(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
    setup.ring_base = 8 * unsigned(lane);
    setup.quota = 6;
    setup.descriptors = 0x0040000000ull + 0x01000000ull * unsigned(lane);
    setup.buffers = 0x0080000000ull + 0x04000000ull * unsigned(lane);
    setup.log2_size = 6;
    setup.buffer_len = 256;
    return setup;
}

// a fixed lane latches the tkd_psd floor at its tuning, so lanes are committed only once the floor is valid
void wait_for_floor(TopBench& bench) {
    start_psd(bench);
    const long start = bench.cycle;
    while (bench.alive() && !field(bench.read(0x04C), 16, 1) && bench.cycle - start < 300000) bench.ticks(256);
    bench.expect_read(0x04C, 1u << 16, 1u << 16, "PSD_FLOOR.VALID before the lanes are committed");
}

// short bursts so that records follow each other, random ready and response delays on both ports
void start_traffic(TopBench& bench, const Scenario& scenario) {
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.97;
    bench.adc.running = true;
    bench.memory.knobs = {0.6, 0.6, 0.6, 0.7, 12, 12};
    bench.axil.max_delay = 2;
    program_qpsk_tree(bench);
    bench.program(0x0A0, 2);
    bench.program(kSchRetry, kRetryPeriod);
    wait_for_floor(bench);
}

// until each lane has the given number of demodulated records with data
bool stream_until(TopBench& bench, const std::vector<LaneRun*>& lanes, const std::vector<long>& records, long limit) {
    const long start = bench.cycle;
    while (bench.alive() && bench.cycle - start < limit) {
        service(bench, lanes);
        bool done = true;
        for (std::size_t k = 0; k < lanes.size(); ++k) done &= lanes[k]->ring->records_checked >= records[k];
        if (done) return true;
    }
    bench.result.fail("demodulated records not written within %ld cycles", limit);
    return false;
}

// the lane's B responses are held from its next write burst on, until release_responses
bool wait_for_write_in_flight(TopBench& bench, int lane) {
    const long start = bench.cycle;
    while (bench.alive() && bench.memory.writes_outstanding(unsigned(lane)) == 0 && bench.cycle - start < 50000) bench.tick();
    bench.memory.hold_b_id = lane;
    bench.result.check(bench.memory.writes_outstanding(unsigned(lane)) > 0, "lane write in flight before the reset");
    return bench.memory.writes_outstanding(unsigned(lane)) > 0;
}

void release_responses(TopBench& bench) {
    bench.ticks(1 + long(bench.rng() % 16));
    bench.memory.hold_b_id = -1;
}

struct ResetWindow {
    long applied = -1;
    long last_high = -1;
    long first_low = -1;
};

// the reset ends after the last CTRL read of 1 and by the first read of 0. A lane whose ring stays enabled
// may fetch again as soon as it is out, so bursts are judged against the last read of 1.
void check_reset_traffic(TopBench& bench, const RingHost& ring, unsigned lane, const ResetWindow& window) {
    // Interface, Lane soft reset, and tkd_dma, Errors and lane reset
    int in_flight = 0;
    int in_flight_buffers = 0;
    for (const AxiWrite& write : bench.memory.write_log) {
        if (write.id != lane || write.aw_cycle < bench.cycle0) continue;
        if (write.aw_cycle <= window.applied && (write.b_cycle < 0 || write.b_cycle > window.applied)) {
            ++in_flight;
            in_flight_buffers += !ring.in_ring(write.addr);
        }
        if (write.aw_cycle <= window.last_high) {
            bench.result.count_check();
            if (write.b_cycle < 0 || write.b_cycle >= window.first_low) {
                bench.result.fail("lane %u: write 0x%llx (aw in cycle %ld) answered in cycle %ld, lane left reset by %ld",
                                  lane, (unsigned long long)write.addr, write.aw_cycle, write.b_cycle, window.first_low);
            }
        }
        if (!ring.in_ring(write.addr) && write.aw_first >= window.applied + kStopCycles && write.aw_first <= window.last_high) {
            bench.result.fail("lane %u: burst to 0x%llx presented in cycle %ld, reset applied in cycle %ld", lane,
                              (unsigned long long)write.addr, write.aw_first, window.applied);
        }
    }
    for (const AxiRead& read : bench.memory.read_log) {
        if (read.id != lane || read.ar_cycle < bench.cycle0) continue;
        if (read.ar_cycle <= window.last_high) {
            bench.result.count_check();
            if (read.r_cycle < 0 || read.r_cycle >= window.first_low) {
                bench.result.fail("lane %u: fetch (ar in cycle %ld) finished in cycle %ld, lane left reset by %ld", lane,
                                  read.ar_cycle, read.r_cycle, window.first_low);
            }
        }
        if (read.ar_first >= window.applied + kStopCycles && read.ar_first <= window.last_high) {
            bench.result.fail("lane %u: fetch presented in cycle %ld, reset applied in cycle %ld", lane, read.ar_first,
                              window.applied);
        }
    }

    std::vector<Completion> completions;
    std::vector<uint64_t> completed;
    std::vector<std::pair<uint64_t, uint64_t>> written;
    for (const AxiWrite& write : bench.memory.write_log) {
        if (write.id != lane || write.aw_cycle < bench.cycle0 || write.aw_cycle >= window.first_low) continue;
        if (ring.in_ring(write.addr)) {
            const Completion c = parse_completion(write.beats.at(0));
            completed.push_back(c.addr);
            if (write.aw_cycle > window.applied) completions.push_back(c);
        } else if (write.aw_cycle <= window.last_high && write.aw_cycle > window.applied - 20000) {
            written.push_back({write.addr, ring.buffer_of(write.addr)});
        }
    }

    // a buffer written before the stop is either closed or the open one, and both are completed in reset
    for (auto& [addr, buffer] : written) {
        bool found = false;
        for (uint64_t done : completed) found |= done == buffer;
        bench.result.count_check();
        if (!found) {
            bench.result.fail("lane %u: write to 0x%llx (buffer 0x%llx) before the reset, buffer not completed by its end",
                              lane, (unsigned long long)addr, (unsigned long long)buffer);
        }
    }
    // the open buffer is completed last, once nothing is outstanding
    int errors = 0;
    for (std::size_t k = 0; k < completions.size(); ++k) {
        if (!completions[k].error) continue;
        ++errors;
        bench.result.count_check();
        if (k + 1 != completions.size()) bench.result.fail("lane %u: ERROR completion %zu of %zu in reset", lane, k, completions.size());
    }
    bench.result.check(errors <= 1, "at most one ERROR completion in a lane reset");
    std::printf("  lane %u reset: applied in cycle %ld, %d writes in flight (%d into buffers), CTRL.RESET read 1 at %ld "
                "and 0 at %ld, %zu completions in reset (%d with ERROR)\n", lane, window.applied, in_flight,
                in_flight_buffers, window.last_high, window.first_low, completions.size(), errors);
    for (const Completion& c : completions) {
        std::printf("    completion 0x%llx RECORD %d LAST %d ERROR %d BURST %u BYTES %u\n", (unsigned long long)c.addr,
                    c.record, c.last, c.error, c.burst, c.bytes);
    }
    bench.result.check(in_flight > 0, "reset applied with a write burst of the lane outstanding");
}

void check_lane_silent(TopBench& bench, unsigned lane, long from, long to) {
    long writes = 0;
    for (const AxiWrite& write : bench.memory.write_log) writes += write.id == lane && write.aw_cycle >= from && write.aw_cycle < to;
    bench.result.count_check();
    if (writes) bench.result.fail("lane %u: %ld write bursts between the reset end and the next commit", lane, writes);
}

void check_time(TopBench& bench) {
    bench.adc.running = false;
    bench.ticks(16);
    bench.expect_read(0x010, uint32_t(bench.adc.beats_since_reset), 0xFFFFFFFF, "TIME_LO");
    bench.expect_read(0x014, uint32_t(bench.adc.beats_since_reset >> 32), 0xFFFFFFFF, "TIME_HI");
    bench.adc.running = true;
}

void check_new_epoch(TopBench& bench, const RingHost& ring, std::size_t from, const Acquisition& acq) {
    const Record* first = nullptr;
    for (std::size_t k = from; k < ring.record_log.size() && !first; ++k) {
        if (ring.record_log[k].epoch == epoch_of(acq.status)) first = &ring.record_log[k];
    }
    bench.result.count_check();
    if (!first) {
        bench.result.fail("no record of epoch %u after the reset", epoch_of(acq.status));
        return;
    }
    bench.result.count_check();
    if (!first->acquisition || first->burst != 0 || (acq.retries == 0 && first->first_seq != 0)) {
        bench.result.fail("first record after the reset: ACQUISITION %d BURST %u FIRST_SEQ %u", first->acquisition,
                          first->burst, first->first_seq);
    }
}

// the tuning advances the epoch once. A failed attempt advances it again, so the check needs a first attempt.
void check_tuning_epoch(TopBench& bench, const Acquisition& acq, unsigned before) {
    if (acq.retries) {
        std::printf("  epoch check skipped, RUN after %u failed attempts\n", acq.retries);
        return;
    }
    bench.result.count_check();
    if (epoch_of(acq.status) != ((before + 1) & 0xF)) {
        bench.result.fail("EPOCH %u in RUN, %u before the tuning", epoch_of(acq.status), before);
    }
}

// lane reset with bursts in flight while lane 1 keeps streaming
int test_lane_reset_in_flight(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_reset_two");
    if (!scenario.loaded) return 1;
    bench.reset();
    start_traffic(bench, scenario);

    LaneRun reset_lane;
    LaneRun other_lane;
    reset_lane.setup = fixed_setup(0, scenario.truth.carriers.at(0));
    other_lane.setup = fixed_setup(1, scenario.truth.carriers.at(1));

    // buffers of many bursts, so that the reset is likely to find one open
    reset_lane.setup.buffer_len = 1024;
    reset_lane.ring = &start_lane(bench, reset_lane.setup);
    other_lane.ring = &start_lane(bench, other_lane.setup);
    const std::vector<LaneRun*> lanes = {&reset_lane, &other_lane};

    const Acquisition first_a = acquire(bench, lanes, reset_lane, scenario.truth, kAcquireLimit);
    const Acquisition first_b = acquire(bench, lanes, other_lane, scenario.truth, kAcquireLimit);
    check_run(bench, first_a, scenario.truth.carriers[0], kQpsk, 0.01);
    check_run(bench, first_b, scenario.truth.carriers[1], kQpsk, 0.01);
    if (!first_a.run || !first_b.run) return 0;
    if (!stream_until(bench, lanes, {1, 1}, 200000)) return 0;

    // reset lane 0 with one of its bursts waiting for a response
    const uint32_t status_a = bench.read(lane_addr(0, kStatus));
    const uint32_t status_b = bench.read(lane_addr(1, kStatus));
    const long records_b = other_lane.ring->records_checked;
    bench.axil.max_delay = 0;
    bench.adc.valid_probability = 1.0;
    if (!wait_for_write_in_flight(bench, 0)) return 0;
    ResetWindow window;
    AxilDone reset_write;
    bench.wait(bench.issue_write(lane_addr(0, kCtrl), 0x2), &reset_write, 50);
    window.applied = reset_write.accept_cycle + 1;
    release_responses(bench);

    // poll CTRL, and once try a commit, refused with RESET in reset (Interface, Commits)
    bool commit_tried = false;
    while (bench.alive() && bench.cycle - window.applied < 20000) {
        AxilDone done;
        if (!bench.wait(bench.issue_read(lane_addr(0, kCtrl)), &done)) break;
        if (!field(done.data, 1, 1)) {
            window.first_low = done.accept_cycle + 1;
            break;
        }
        window.last_high = done.accept_cycle + 1;
        if (!commit_tried) {
            commit_tried = true;
            bench.program(lane_addr(0, kCtrl), 0x1);
            const uint32_t status = bench.read(lane_addr(0, kStatus));
            if (field(bench.read(lane_addr(0, kCtrl)), 1, 1)) {
                bench.result.count_check();
                if (field(status, 16, 4) != 6) bench.result.fail("commit in lane reset: REFUSE %u, expected RESET (6)", field(status, 16, 4));
            }
        }
    }
    bench.result.check(window.last_high >= 0, "CTRL.RESET read 1 after the write");
    bench.result.count_check();
    if (window.first_low < 0) {
        bench.result.fail("CTRL.RESET still 1 %ld cycles after the write", bench.cycle - window.applied);
        return 0;
    }

    // first reads after the reset end (Interface, Lane soft reset and Sequence numbers and timestamps)
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    bench.result.count_check();
    if ((status & ~0x0F000000u) != 0) bench.result.fail("STATUS 0x%08x after the lane reset, only EPOCH may be set", status);
    bench.result.count_check();
    if (epoch_of(status) != ((epoch_of(status_a) + 1) & 0xF)) {
        bench.result.fail("EPOCH %u after the lane reset, %u before", epoch_of(status), epoch_of(status_a));
    }
    bench.expect_read(lane_addr(0, kEvent), 0, 0xFFFFFFFF, "EVENT after the lane reset");
    bench.expect_read(lane_addr(0, kCtrl), 0, 0xFFFFFFFF, "CTRL after the lane reset");
    for (const RegSpec& reg : kLaneRegs) {
        if (reg.offset <= 0x028) bench.expect_read(lane_addr(0, reg.offset + 0x40), reg.reset, 0xFFFFFFFF, "active bank");
        if (reg.offset >= 0x0A0 && reg.offset <= 0x0B0) bench.expect_read(lane_addr(0, reg.offset), 0, 0xFFFFFFFF, reg.name);
    }
    bench.expect_read(lane_addr(0, kMode), mode_word(reset_lane.setup), 0xFFFFFFFF, "shadow MODE kept");
    bench.expect_read(lane_addr(0, 0x0C8), reset_lane.setup.log2_size | 0x100, 0xFFFFFFFF, "RING_CTRL kept");
    bench.expect_read(lane_addr(0, 0x0D0), reset_lane.ring->tail(), 0xFFFFFFFF, "RING_TAIL kept");
    bench.expect_read(lane_addr(0, kRingHead), reset_lane.ring->head(), 0xFFFFFFFF, "RING_HEAD at the last completion");
    check_reset_traffic(bench, *reset_lane.ring, 0, window);
    reset_lane.ring->epoch_break();

    // lane 1 unaffected (Interface, Lane soft reset)
    const uint32_t now_b = bench.read(lane_addr(1, kStatus));
    bench.result.count_check();
    if (epoch_of(now_b) != epoch_of(status_b) || (state_of(now_b) != kRun && state_of(now_b) != kReclass)) {
        bench.result.fail("lane 1 STATUS 0x%08x after the lane 0 reset, 0x%08x before", now_b, status_b);
    }
    bench.expect_read(lane_addr(1, kEvent), 0, kEventRestart | kEventError, "lane 1 EVENT.RESTART and ERROR");
    bench.expect_read(lane_addr(1, kCntError), 0, 0xFFFFFFFF, "lane 1 CNT_ERROR");

    // lane 0 stays off until its next commit, then acquires again
    bench.axil.max_delay = 2;
    bench.adc.valid_probability = 0.97;
    bench.ticks(2000);
    const long commit_cycle = bench.cycle;
    check_lane_silent(bench, 0, window.first_low, commit_cycle);
    const std::size_t records_before = reset_lane.ring->record_log.size();
    bench.program(lane_addr(0, kCtrl), 0x1);
    bench.expect_read(lane_addr(0, kStatus), 0, 0x000F0000, "commit after the reset not refused");
    const Acquisition second_a = acquire(bench, lanes, reset_lane, scenario.truth, kAcquireLimit);
    check_run(bench, second_a, scenario.truth.carriers[0], kQpsk, 0.01);
    if (!second_a.run) return 0;
    check_tuning_epoch(bench, second_a, epoch_of(status));
    stream_until(bench, lanes, {reset_lane.ring->records_checked + 1, records_b + 2}, 200000);
    check_new_epoch(bench, *reset_lane.ring, records_before, second_a);
    tally_records(bench, *reset_lane.ring, second_a, kQpsk, records_before);
    tally_records(bench, *other_lane.ring, first_b, kQpsk);

    // the stream wraps at its end, where both carriers jump in phase and timing and the quality monitor
    // may request reclassification, so the run must end before it
    bench.result.check(bench.adc.beats_since_reset < scenario.stream.size(), "run ends inside top_reset_two");
    bench.result.check(other_lane.trace.states.back().first == kRun || other_lane.trace.states.back().first == kReclass,
                       "lane 1 streaming at the end");
    bench.expect_read(lane_addr(1, kStatus), status_b, 0x0F0000F0, "lane 1 class and epoch unchanged");
    check_time(bench);
    return 0;
}

// global reset with lane 0 streaming, then a lane reset of lane 0 with commits written back to back
int test_reset_first_access(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_reset_two");
    if (!scenario.loaded) return 1;
    const Carrier& carrier = scenario.truth.carriers.at(0);
    bench.reset();
    start_traffic(bench, scenario);

    LaneRun lane;
    lane.setup = fixed_setup(0, carrier);
    lane.ring = &start_lane(bench, lane.setup);
    const Acquisition first = acquire(bench, {&lane}, lane, scenario.truth, kAcquireLimit);
    check_run(bench, first, carrier, kQpsk, 0.01);
    if (!first.run || !stream_until(bench, {&lane}, {1}, 200000)) return 0;

    // global reset with a write burst of lane 0 in flight, every port quiet up to cycle 0 (Interface, Global reset)
    bench.axil.max_delay = 0;
    bench.adc.valid_probability = 1.0;
    if (!wait_for_write_in_flight(bench, 0)) return 0;
    const std::size_t writes_before = bench.memory.write_log.size();
    const std::size_t reads_before = bench.memory.read_log.size();
    std::printf("  global reset at cycle %ld, %d writes and %d reads outstanding on the master\n", bench.cycle,
                bench.memory.writes_outstanding(), bench.memory.reads_outstanding());
    bench.assert_reset();
    bench.rings.clear();
    bench.memory.hold_b_id = -1;
    bench.ticks(3 + long(bench.rng() % 5));
    bench.release_reset();
    while (bench.alive() && bench.since_reset() < 0) bench.tick();

    // cycle 0: a read, a write and an ADC beat, taken in cycle 1 and cycle 0 (Interface, Global reset)
    const long read_tag = bench.issue_read(lane_addr(0, kStatus));
    const long write_tag = bench.issue_write(lane_addr(0, kEventEnable), 0x3FF);
    AxilDone read_done;
    AxilDone write_done;
    bench.wait(read_tag, &read_done, 20);
    bench.wait(write_tag, &write_done, 20);
    bench.result.count_check();
    if (read_done.accept_cycle - bench.cycle0 != 1 || write_done.accept_cycle - bench.cycle0 != 1) {
        bench.result.fail("read taken in cycle %ld and write in cycle %ld after reset, expected 1",
                          read_done.accept_cycle - bench.cycle0, write_done.accept_cycle - bench.cycle0);
    }
    bench.result.count_check();
    if (read_done.resp != kRespOkay || read_done.data != 0) {
        bench.result.fail("lane 0 STATUS read in cycle 1: 0x%08x resp %d, expected 0", read_done.data, read_done.resp);
    }
    bench.result.check(write_done.resp == kRespOkay, "write in cycle 1 answered OKAY");
    bench.adc.valid_probability = 0.97;
    check_time(bench);
    for (const RegSpec& reg : kGlobalRegs) {
        if (reg.offset != 0x010 && reg.offset != 0x014) bench.expect_read(reg.offset, reg.reset, 0xFFFFFFFF, reg.name);
    }
    for (const RegSpec& reg : lane_map()) {
        const uint32_t want = reg.offset == kEventEnable ? 0x3FF : reg.reset;
        bench.expect_read(lane_addr(0, reg.offset), want, 0xFFFFFFFF, reg.name);
    }
    // the master issues nothing until a ring is enabled (Interface, Global reset)
    bench.ticks(2000);
    bench.result.check(bench.memory.write_log.size() == writes_before && bench.memory.read_log.size() == reads_before,
                       "no master transaction after the global reset");

    // the lane comes back on a fresh ring, its tuning the first epoch advance after reset
    program_qpsk_tree(bench);
    bench.program(0x0A0, 2);
    bench.program(kSchRetry, kRetryPeriod);
    wait_for_floor(bench);
    lane.setup.descriptors += 0x00100000;
    lane.setup.buffers += 0x01000000;
    lane.trace = StateTrace();
    lane.ring = &start_lane(bench, lane.setup);
    const Acquisition second = acquire(bench, {&lane}, lane, scenario.truth, kAcquireLimit);
    check_run(bench, second, carrier, kQpsk, 0.01);
    if (!second.run) return 0;
    check_tuning_epoch(bench, second, 0);
    if (!stream_until(bench, {&lane}, {1}, 200000)) return 0;
    check_new_epoch(bench, *lane.ring, 0, second);

    // lane reset: commits are written back to back while CTRL is polled, until one is applied after CTRL
    // read 0, so that one lands within a few cycles of the reset end. Refusals before the end are cleared
    // by it, one in the end cycle loses to it, and every later one is accepted, so REFUSE reads 0 afterwards.
    bench.axil.max_delay = 0;
    bench.adc.valid_probability = 1.0;
    const uint32_t status_before = bench.read(lane_addr(0, kStatus));
    if (!wait_for_write_in_flight(bench, 0)) return 0;
    ResetWindow window;
    AxilDone reset_write;
    bench.wait(bench.issue_write(lane_addr(0, kCtrl), 0x2), &reset_write, 50);
    window.applied = reset_write.accept_cycle + 1;
    release_responses(bench);

    std::vector<long> commits_applied;
    long commit_tag = -1;
    long poll_tag = -1;
    auto accepted_for_sure = [&] { return window.first_low >= 0 && !commits_applied.empty() && commits_applied.back() >= window.first_low; };
    while (bench.alive() && bench.cycle - window.applied < 20000 && !accepted_for_sure()) {
        if (commit_tag < 0) commit_tag = bench.issue_write(lane_addr(0, kCtrl), 0x1);
        if (poll_tag < 0) poll_tag = bench.issue_read(lane_addr(0, kCtrl));
        bench.tick();
        AxilDone done;
        if (bench.done(commit_tag) && bench.wait(commit_tag, &done, 0)) {
            commits_applied.push_back(done.accept_cycle + 1);
            bench.result.count_check();
            if (done.resp != kRespOkay) bench.result.fail("commit write answered %d", done.resp);
            commit_tag = -1;
        }
        if (window.first_low < 0 && bench.done(poll_tag) && bench.wait(poll_tag, &done, 0)) {
            if (field(done.data, 1, 1)) {
                window.last_high = done.accept_cycle + 1;
            } else {
                window.first_low = done.accept_cycle + 1;
            }
            poll_tag = -1;
        }
    }
    if (commit_tag >= 0) bench.wait(commit_tag);
    if (poll_tag >= 0) bench.wait(poll_tag);
    bench.result.count_check();
    if (window.first_low < 0) {
        bench.result.fail("CTRL.RESET still 1 %ld cycles after the write", bench.cycle - window.applied);
        return 0;
    }
    std::printf("  %zu commits written in the lane reset, CTRL.RESET read 1 at %ld and 0 at %ld, commits applied at",
                commits_applied.size(), window.last_high, window.first_low);
    for (long applied : commits_applied) {
        if (applied >= window.last_high - 8) std::printf(" %ld", applied);
    }
    std::printf("\n");

    // the commit after the end was taken, so the active bank is the shadow bank and the lane tunes
    bench.expect_read(lane_addr(0, kMode + 0x40), mode_word(lane.setup), 0xFFFFFFFF, "active MODE after the reset");
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    bench.result.count_check();
    if (field(status, 16, 4) != 0) bench.result.fail("REFUSE %u after the lane reset, a commit after its end was refused", field(status, 16, 4));
    bench.expect_read(lane_addr(0, kEvent), 0, kEventRefused, "EVENT.REFUSED after the lane reset");
    uint32_t tuned = status;
    const long taken = bench.cycle;
    while (bench.alive() && state_of(tuned) == kOff && bench.cycle - taken < 2000) tuned = bench.read(lane_addr(0, kStatus));
    bench.result.count_check();
    if (epoch_of(tuned) != ((epoch_of(status_before) + 2) & 0xF) || state_of(tuned) == kOff) {
        bench.result.fail("STATUS 0x%08x after the reset and a commit, epoch %u before", tuned, epoch_of(status_before));
    }
    check_reset_traffic(bench, *lane.ring, 0, window);
    lane.ring->epoch_break();

    const std::size_t records_before = lane.ring->record_log.size();
    bench.axil.max_delay = 2;
    bench.adc.valid_probability = 0.97;
    const Acquisition third = acquire(bench, {&lane}, lane, scenario.truth, kAcquireLimit);
    check_run(bench, third, carrier, kQpsk, 0.01);
    if (!third.run) return 0;
    stream_until(bench, {&lane}, {lane.ring->records_checked + 1}, 200000);
    check_new_epoch(bench, *lane.ring, records_before, third);
    tally_records(bench, *lane.ring, third, kQpsk, records_before);
    check_time(bench);
    return 0;
}

const TopTestAdd kLaneResetInFlight("top_lane_reset_in_flight", test_lane_reset_in_flight, 2500000, 100);
const TopTestAdd kResetFirstAccess("top_reset_first_access", test_reset_first_access, 2500000, 150);

}  // namespace
