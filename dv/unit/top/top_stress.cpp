#include <algorithm>
#include <cstdio>
#include <vector>

#include "top_lanes.h"
#include "top_tests.h"
#include "top_traffic.h"

using namespace tkd;

namespace {

constexpr uint16_t kCntDrop = 0x0A4;
constexpr uint32_t kEventDrop = 1u << 8;
constexpr uint32_t kCycBudget = 13000;

// P (D = 4) and Q (D = 8) as in the calendar tests
constexpr double kCarrierP = 100e6;
constexpr unsigned kWidthP = 296;
constexpr double kCarrierQ = -100e6;
constexpr unsigned kWidthQ = 137;

// lanes 0 and 4 are the reference. Lane 1 gets an error response on a buffer write, lane 2 on a descriptor
// fetch, lane 3 a stalled ring and then a lane reset with transfers outstanding.
struct StressRun {
    std::vector<LaneRun> runs = std::vector<LaneRun>(8);
    int buffer_writes_seen = 0;
    int fetches_seen = 0;
    long buffer_error_cycle = -1;
    long fetch_error_cycle = -1;
    bool inject = false;
};

void start_stress(TopBench& bench, const Scenario& scenario, StressRun& sr) {
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 1.0;
    bench.adc.running = true;
    bench.memory.knobs = {0.6, 0.7, 0.5, 0.7, 24, 24};
    program_qpsk_tree(bench);
    bench.program(kSchCycBudget, kCycBudget);
    bench.program(kSchRetry, 0x20000);
    bench.program(kSchMaxBurst, 2);
    add_lane(bench, sr.runs, 0, kCarrierP, kWidthP, true, 6, 512);
    add_lane(bench, sr.runs, 1, kCarrierQ, kWidthQ, true, 6, 512);
    add_lane(bench, sr.runs, 2, kCarrierQ, kWidthQ, true, 6, 512);
    add_lane(bench, sr.runs, 3, kCarrierP, kWidthP, true, 4, 512);
    add_lane(bench, sr.runs, 4, kCarrierQ, kWidthQ, true, 6, 512);
    for (int lane = 0; lane < 5; ++lane) bench.program(lane_addr(lane, kCtrl), 0x1);

    // the third buffer write of lane 1 and the fourth fetch of lane 2 after the lanes run are answered with
    // SLVERR and DECERR
    bench.memory.error_hook = [&bench, &sr](bool write, uint64_t addr, unsigned id) {
        if (!sr.inject) return 0;
        if (write && id == 1 && !sr.runs[1].ring->in_ring(addr) && ++sr.buffer_writes_seen == 3) {
            sr.buffer_error_cycle = bench.cycle;
            return 2;
        }
        if (!write && id == 2 && ++sr.fetches_seen == 4) {
            sr.fetch_error_cycle = bench.cycle;
            return 3;
        }
        return 0;
    };
    const std::vector<int> lanes = {0, 1, 2, 3, 4};
    pump_until(bench, sr.runs, lanes, [&] {
        for (int lane : lanes) {
            if (sr.runs[lane].trace.last() != kRun) return false;
        }
        return true;
    }, 700000, "five lanes in RUN");
    pump_for(bench, sr.runs, 30000);
}

uint32_t count_of(TopBench& bench, int lane, uint16_t offset) { return bench.read(lane_addr(lane, offset)); }

void check_error_lane(TopBench& bench, StressRun& sr, int lane, long injected, const char* what) {
    const uint32_t errors = count_of(bench, lane, kCntError);
    const uint32_t event = count_of(bench, lane, kEvent);
    const uint32_t retries = count_of(bench, lane, kCntRetry);
    bool error_completion = false;
    for (const Completion& c : sr.runs[lane].ring->completion_log) error_completion |= c.error;
    std::printf("  lane %d, %s in cycle %ld: CNT_ERROR %u, EVENT 0x%03x, CNT_RETRY %u, ERROR completion %s, states",
                lane, what, injected, errors, event, retries, error_completion ? "written" : "none");
    for (auto& [state, when] : sr.runs[lane].trace.states) std::printf(" %d", state);
    std::printf("\n");
    bench.result.check(injected >= 0, "error response injected");
    bench.result.check(errors == 1, "CNT_ERROR counts the one error response");
    bench.result.check((event & kEventError) != 0, "EVENT.ERROR set");
    bench.result.check(retries >= 1, "the error counts as a failed attempt (CNT_RETRY)");
    bench.result.check(sr.runs[lane].trace.seen(kDrain) || sr.runs[lane].trace.seen(kBackoff),
                       "the lane ends its attempt after the error");
}

// a lane reset while a buffer write waits for its response and a fetch is outstanding
void reset_with_outstanding(TopBench& bench, StressRun& sr, int lane) {
    const long start = bench.cycle;
    bench.memory.knobs.r_delay_max = 400;
    while (bench.alive() && bench.cycle - start < 100000 &&
           !(bench.memory.writes_outstanding(unsigned(lane)) > 0 && bench.memory.reads_outstanding(unsigned(lane)) > 0)) {
        if ((bench.cycle - start) % 2048 == 0) refill_all(bench, sr.runs);
        bench.tick();
    }
    bench.memory.hold_b_id = lane;
    const int writes = bench.memory.writes_outstanding(unsigned(lane));
    const int reads = bench.memory.reads_outstanding(unsigned(lane));
    std::printf("  lane %d reset in cycle %ld, writes outstanding %d, fetches outstanding %d\n", lane, bench.cycle, writes,
                reads);
    bench.result.check(writes > 0 && reads > 0, "a write and a fetch of the lane outstanding at its reset");
    const long applied = bench.cycle;
    bench.program(lane_addr(lane, kCtrl), 0x2);
    bench.ticks(300);
    bench.memory.hold_b_id = -1;
    bench.memory.knobs.r_delay_max = 24;

    const long completions_before = sr.runs[0].ring->completions;
    long left = -1;
    while (bench.alive() && bench.cycle - applied < 400000) {
        if (!field(bench.read(lane_addr(lane, kCtrl)), 1, 1)) {
            left = bench.cycle;
            break;
        }
        refill_all(bench, sr.runs);
        bench.ticks(512);
    }
    std::printf("  lane %d left reset %ld cycles after the write, %d writes and %d fetches of it outstanding\n", lane,
                left - applied, bench.memory.writes_outstanding(unsigned(lane)), bench.memory.reads_outstanding(unsigned(lane)));
    bench.result.check(left >= 0, "lane reset ends");
    bench.result.check(bench.memory.writes_outstanding(unsigned(lane)) == 0 && bench.memory.reads_outstanding(unsigned(lane)) == 0,
                       "nothing of the lane outstanding after its reset");
    sr.runs[lane].ring->epoch_break();
    bench.expect_read(lane_addr(lane, kStatus), 0, 0xF, "STATE OFF after the lane reset");

    // the master keeps serving the other lanes
    pump_for(bench, sr.runs, 60000);
    const long completions_after = sr.runs[0].ring->completions;
    std::printf("  lane 0: %ld completions in the 60,000 cycles after lane %d left reset\n",
                completions_after - completions_before, lane);
    bench.result.check(completions_after > completions_before, "lane 0 completes descriptors after the lane reset");
}

// a ring without descriptors fills the lane's output FIFO, which drops whole groups and keeps every record
void stall_ring(TopBench& bench, StressRun& sr, int lane) {
    RingHost* ring = sr.runs[lane].ring;
    const uint32_t drops_before = count_of(bench, lane, kCntDrop);
    sr.runs[lane].ring = nullptr;
    const long start = bench.cycle;
    while (bench.alive() && ring->head() != ring->tail() && bench.cycle - start < 300000) pump_for(bench, sr.runs, 2048);
    std::printf("  lane %d ring empty %ld cycles after its last refill\n", lane, bench.cycle - start);
    pump_for(bench, sr.runs, 100000);
    sr.runs[lane].ring = ring;
    pump_for(bench, sr.runs, 100000);
    const uint32_t drops = count_of(bench, lane, kCntDrop) - drops_before;
    const uint32_t event = count_of(bench, lane, kEvent);
    uint64_t dropped_in_records = 0;
    long truncated = 0;
    long merged = 0;
    for (const Record& r : ring->record_log) {
        dropped_in_records += r.drop_count;
        truncated += r.truncated;
        merged += r.merged;
    }
    std::printf("  lane %d stalled ring: CNT_DROP %u, EVENT 0x%03x, %ld records (%ld truncated, %ld merged) with DROP_COUNT "
                "summing to %llu\n", lane, drops, event, long(ring->record_log.size()), truncated, merged,
                (unsigned long long)dropped_in_records);
    bench.result.check(drops > 0, "the stalled lane dropped LLR groups");
    bench.result.check((event & kEventDrop) != 0, "EVENT.DROP set");
    bench.result.check(truncated > 0, "a record with TRUNCATED");
    bench.result.check(dropped_in_records == drops, "DROP_COUNT of the records sums to CNT_DROP");
}

void run_stress(TopBench& bench, TrafficLog& traffic, const Scenario& scenario, StressRun& sr, bool disturb, long end) {
    start_stress(bench, scenario, sr);
    if (disturb) {
        sr.inject = true;
        pump_until(bench, sr.runs, {1, 2}, [&] {
            return sr.buffer_error_cycle >= 0 && sr.fetch_error_cycle >= 0 && (count_of(bench, 1, kEvent) & kEventError) &&
                   (count_of(bench, 2, kEvent) & kEventError);
        }, 200000, "both error responses reported");
        pump_for(bench, sr.runs, 20000);
        for (int lane : {1, 2}) sr.runs[lane].trace.note(bench, lane, bench.read(lane_addr(lane, kStatus)));
        check_error_lane(bench, sr, 1, sr.buffer_error_cycle, "SLVERR on a buffer write");
        check_error_lane(bench, sr, 2, sr.fetch_error_cycle, "DECERR on a descriptor fetch");
        for (int lane : {0, 3, 4}) {
            bench.expect_read(lane_addr(lane, kCntError), 0, 0xFFFFFFFF, "CNT_ERROR of a lane without an error");
            bench.expect_read(lane_addr(lane, kEvent), 0, kEventError, "EVENT.ERROR of a lane without an error");
        }
        stall_ring(bench, sr, 3);
        reset_with_outstanding(bench, sr, 3);
    }
    if (end > bench.cycle) pump_for(bench, sr.runs, end - bench.cycle);

    std::vector<RingHost*> rings;
    InvariantOptions options;
    for (int lane = 0; lane < 5; ++lane) {
        rings.push_back(sr.runs[lane].ring);
        options.capture_ring[lane] = committed_ring(lane);
    }
    options.one_tuning.fill(true);
    options.one_tuning[3] = false;
    options.cut[1] = options.cut[2] = options.cut[3] = disturb;
    check_invariants(bench, traffic, rings, options);
    std::array<int, 8> dcodes;
    dcodes.fill(-1);
    dcodes[0] = dcodes[3] = 0;
    dcodes[1] = dcodes[2] = dcodes[4] = 1;
    check_calendar(bench, traffic, dcodes);
    check_replay(bench, traffic);
}

int test_axi_stress(TopBench& bench) {
    const std::mt19937_64 initial = bench.rng;
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_stress_axi");
    if (!scenario.loaded) return 1;

    StressRun a;
    run_stress(bench, traffic, scenario, a, true, 0);
    const long end = bench.cycle;
    std::printf("  disturbed run ends at cycle %ld\n", end);
    for (int lane : {0, 4}) {
        compare_with_model(bench, scenario, calendar_settings(kCycBudget, 2), a.runs[lane].setup, 1, *a.runs[lane].ring);
    }

    // lanes 0 and 4 against a run without errors, stall or reset
    SecondRun second(bench, initial, end + 300000);
    StressRun b;
    run_stress(*second.bench, second.traffic, scenario, b, false, end);
    for (int lane : {0, 4}) {
        const std::size_t compared = compare_outputs(bench, lane, lane_output(bench, *a.runs[lane].ring),
                                                     lane_output(*second.bench, *b.runs[lane].ring), "against no disturbance");
        bench.result.check(compared >= 8, "at least eight records of the reference lane compared");
    }
    second.finish(bench);
    watch(bench, traffic);
    return 0;
}

const TopTestAdd kAxiStress("top_axi_stress", test_axi_stress, 2500000, 60);

}  // namespace
