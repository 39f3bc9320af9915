#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "top_lanes.h"
#include "top_tests.h"
#include "top_traffic.h"

using namespace tkd;

// a lane invariant that fails ends the process at once, because the bench runs on with assertion errors
// and a broken invariant corrupts everything measured after it
extern "C" void tkd_invariant_stop() {
    const char* test = Verilated::commandArgsPlusMatch("test=");
    if (test && *test) std::printf("FAIL %s\n", test + 6);
    std::fflush(nullptr);
    std::_Exit(1);
}

extern "C" void tkd_traffic_note(int kind, int lane, int a, int b, int c) {
    TrafficLog* log = active_traffic();
    if (!log) return;
    log->events.push_back({log->bench ? log->bench->cycle : -1, kind, lane, uint32_t(a), uint32_t(b), uint32_t(c)});
}

namespace {


// a cyclic job takes at most 12,400 cycles (tkd_cyc, Cycles), so a budget of 13,000 never aborts one
// and keeps the anchor distance short
constexpr uint32_t kCycBudget = 13000;
constexpr uint32_t kSpacing = 1024;
constexpr uint32_t kCumBudget = 512;

// analysis shares

// weights 3, 1, 2, 2, 1, 1, 4, 2 (sum 16), D = 4, 8 and 16, three carriers and five lanes on noise only.
// Every carrier is rejected by the reset tree, so that all eight lanes keep asking for analysis.
const FixedLane kShareLanes[8] = {
    {0, false, -60e6, 200, 3}, {1, false, -100e6, 100, 1}, {2, true, 150e6, 296, 2}, {3, true, -150e6, 274, 2},
    {4, false, 100e6, 200, 1}, {5, false, -20e6, 300, 1},  {6, false, -20e6, 300, 4}, {7, true, 60e6, 137, 2},
};

// 2^19 cycles: the heaviest lane's spacing (131,072 cycles) still covers the longest anchor distance at
// its D, and the sum of weight x 12,400 / PERIOD is 0.38, so the cyclic unit is not saturated
constexpr uint32_t kSharePeriod = 1u << 19;
constexpr int kShareJobs = 64;

struct ShareVariant {
    bool changed = false;
    uint32_t period = kSharePeriod;
    const FixedLane* lanes = kShareLanes;
};

struct ShareRun {
    std::vector<LaneRun> lanes;
};

void setup_shares(TopBench& bench, const Scenario& scenario, ShareRun& run, const ShareVariant& variant) {
    bench.reset();
    start_stream(bench, scenario);
    bench.program(kSchCycBudget, kCycBudget);
    bench.program(kSchBackoff, 4u << 24);
    bench.program(kSchRetry, variant.period);
    run.lanes.resize(8);
    for (int lane = 0; lane < 8; ++lane) {
        LaneRun& lr = run.lanes[lane];
        lr.setup = fixed_setup(variant.lanes[lane], 7, 1024);
        lr.ring = &enable_ring(bench, lane, lr.setup.descriptors, lr.setup.log2_size, 127, lr.setup.buffers,
                               lr.setup.buffer_len);
        // the changed run gives lane 6 weight 1 instead of 4 and leaves lane 5 off, with the same writes
        const unsigned weight = (variant.changed && lane == 6) ? 1 : variant.lanes[lane].weight;
        write_fixed(bench, lr.setup, weight, !(variant.changed && lane == 5));
    }
    for (int lane = 0; lane < 8; ++lane) bench.program(lane_addr(lane, kCtrl), 0x1);
}

long jobs_ended(const TrafficLog& traffic) { return long(traffic.of(kCycEnd).size()); }

// attempt starts against c' = max(c + R, x) + G with G = 0 (tkd_sch, Retry timing)
void check_attempts(TopBench& bench, const TrafficLog& traffic, const RingHost& ring, int lane, unsigned dcode,
                    unsigned weight, long& checked, uint32_t period = kSharePeriod) {
    const uint32_t a = anchor_distance(0, dcode, kCycBudget, kSpacing);
    const uint32_t r = retry_spacing(period, weight, dcode);
    const uint32_t d = 4u << dcode;
    const std::vector<TrafficEvent> restarts = traffic.of(kRestartCmd, lane);
    bench.result.count_check();
    if (restarts.empty() || restarts[0].a != 0) {
        bench.result.fail("lane %d: first capture at %u, expected lane sample 0", lane, restarts.empty() ? ~0u : restarts[0].a);
        return;
    }
    for (std::size_t k = 0; k < restarts.size(); ++k) {
        const TrafficEvent& attempt = restarts[k];
        bench.result.count_check();
        if (attempt.b != attempt.a + a) {
            bench.result.fail("lane %d attempt %zu: anchor %u for capture %u, A = %u", lane, k, attempt.b, attempt.a, a);
        }
        if (k + 1 >= restarts.size()) break;
        const Record* acq = nullptr;
        for (const Record& rec : ring.record_log) {
            if (rec.acquisition && rec.epoch == attempt.c && rec.first_seq == attempt.a) acq = &rec;
        }
        bench.result.count_check();
        if (!acq) {
            bench.result.fail("lane %d attempt %zu at %u: no acquisition record", lane, k, attempt.a);
            continue;
        }
        uint32_t x = attempt.a + a;
        if (acq->reject) x = acq->first_seq + acq->sample_count + (512 + 8 * kCumBudget + d - 1) / d;
        const uint32_t want = std::max(attempt.a + r, x);
        bench.result.count_check();
        if (restarts[k + 1].a != want) {
            bench.result.fail("lane %d attempt %zu: next capture at %u, expected max(%u + %u, %u) = %u", lane, k,
                              restarts[k + 1].a, attempt.a, r, x, want);
        }
        ++checked;
    }
}

int test_share_weights(TopBench& bench) {
    const std::mt19937_64 initial = bench.rng;
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_weights");
    if (!scenario.loaded) return 1;

    ShareRun run;
    setup_shares(bench, scenario, run, ShareVariant{});
    const long start = bench.cycle;
    while (bench.alive() && jobs_ended(traffic) < kShareJobs + 1) bench.ticks(4096);
    std::printf("  %d cyclic jobs ended by cycle %ld (%ld cycles after the commits)\n", kShareJobs + 1, bench.cycle,
                bench.cycle - start);

    // shares of the first 64 jobs, in engine cycles from handshake to result
    const std::vector<TrafficEvent> starts = traffic.of(kCycStart);
    const std::vector<TrafficEvent> ends = traffic.of(kCycEnd);
    std::array<long, 8> cycles{};
    std::array<long, 8> jobs{};
    std::array<long, 8> known{};
    long total = 0;
    long aborted = 0;
    for (int k = 0; k < kShareJobs && k < int(ends.size()) && k < int(starts.size()); ++k) {
        bench.result.count_check();
        if (starts[k].lane != ends[k].lane) bench.result.fail("job %d: started for lane %d, ended for lane %d", k, starts[k].lane, ends[k].lane);
        const long length = ends[k].cycle - starts[k].cycle;
        cycles[starts[k].lane] += length;
        jobs[starts[k].lane] += 1;
        total += length;
        aborted += ends[k].a == 0xFFFFFFFFu;
    }
    for (const TrafficEvent& e : ends) known[e.lane] += e.a == 0;
    bench.result.check(int(ends.size()) >= kShareJobs, "64 cyclic jobs ended");
    bench.result.check(aborted == 0, "no cyclic job aborted at its budget");

    std::printf("  lane weight  D  expected  jobs  cycles     measured  error   (first %d cyclic jobs)\n", kShareJobs);
    double worst_error = 0;
    for (int lane = 0; lane < 8; ++lane) {
        const double expected = kShareLanes[lane].weight / 16.0;
        const double measured = total ? double(cycles[lane]) / double(total) : 0;
        const double error = measured - expected;
        worst_error = std::max(worst_error, std::fabs(error));
        std::printf("  %4d %6u %3u %8.2f%% %5ld %8ld %9.2f%% %+6.2f%%\n", lane, kShareLanes[lane].weight,
                    4u << dcode_for(kShareLanes[lane].bandwidth), 100 * expected, jobs[lane], cycles[lane],
                    100 * measured, 100 * error);
        bench.result.count_check();
        if (std::fabs(error) > 0.03) {
            bench.result.fail("lane %d: share %.2f%% against %.2f%%, beyond 3%%", lane, 100 * measured, 100 * expected);
        }
        // noise never gives a rate, every carrier does at least once
        bench.result.count_check();
        if (kShareLanes[lane].carrier ? known[lane] == 0 : known[lane] != 0) {
            bench.result.fail("lane %d: %ld cyclic results with a known rate on %s", lane, known[lane],
                              kShareLanes[lane].carrier ? "a carrier" : "noise");
        }
    }
    std::printf("  worst share error %.2f%% (limit 3%%)\n", 100 * worst_error);

    // cumulant shares are printed only, because the noise lanes never reach a block
    const std::vector<TrafficEvent> cum_starts = traffic.of(kCumStart);
    const std::vector<TrafficEvent> cum_ends = traffic.of(kCumEnd);
    std::printf("  cumulant jobs:");
    for (int lane = 0; lane < 8; ++lane) {
        long count = 0;
        long length = 0;
        for (std::size_t k = 0; k < cum_starts.size() && k < cum_ends.size(); ++k) {
            if (cum_starts[k].lane != lane) continue;
            ++count;
            length += cum_ends[k].cycle - cum_starts[k].cycle;
        }
        std::printf(" lane %d %ld (%ld cycles)", lane, count, length);
    }
    std::printf("\n");

    // wait from the capture written to the job start, against seven job budgets
    long worst_wait = 0;
    int worst_lane = -1;
    const std::vector<TrafficEvent> captured = traffic.of(kCaptureDone);
    for (const TrafficEvent& job : starts) {
        long done = -1;
        for (const TrafficEvent& c : captured) {
            if (c.lane == job.lane && c.cycle <= job.cycle) done = c.cycle;
        }
        if (done < 0) continue;
        if (job.cycle - done > worst_wait) {
            worst_wait = job.cycle - done;
            worst_lane = job.lane;
        }
    }
    const long wait_bound = 7L * kCycBudget;
    std::printf("  worst wait for a cyclic job %ld cycles (lane %d), bound seven budgets %ld cycles, over %zu jobs\n",
                worst_wait, worst_lane, wait_bound, starts.size());
    bench.result.count_check();
    if (worst_wait > wait_bound) bench.result.fail("lane %d waited %ld cycles for its job", worst_lane, worst_wait);

    long attempts_checked = 0;
    std::array<int, 8> dcodes{};
    std::vector<RingHost*> rings;
    for (int lane = 0; lane < 8; ++lane) {
        dcodes[lane] = int(dcode_for(kShareLanes[lane].bandwidth));
        check_attempts(bench, traffic, *run.lanes[lane].ring, lane, unsigned(dcodes[lane]), kShareLanes[lane].weight,
                       attempts_checked);
        rings.push_back(run.lanes[lane].ring);
    }
    std::printf("  %ld retry captures at c' = max(c + R, x)\n", attempts_checked);
    check_calendar(bench, traffic, dcodes);
    check_replay(bench, traffic);
    InvariantOptions options;
    options.one_tuning.fill(true);
    for (int lane = 0; lane < 8; ++lane) options.capture_ring[lane] = committed_ring(lane);
    check_invariants(bench, traffic, rings, options);
    tkd_block::GlobalSettings settings;
    settings.cyc_budget = kCycBudget;
    settings.backoff_base = 0;
    settings.backoff_cap = 4;
    settings.retry_period = kSharePeriod;
    for (int lane = 0; lane < 8; ++lane) {
        compare_with_model(bench, scenario, settings, run.lanes[lane].setup, kShareLanes[lane].weight,
                           *run.lanes[lane].ring);
    }
    const long end_a = bench.cycle;

    // the same start with lane 6 at weight 1 and lane 5 off: the other lanes' attempts and records stay
    // the same (design review, retries in cycles)
    const long second_length = std::min(650000L, end_a - start);
    SecondRun second(bench, initial, second_length + 200000);
    ShareRun run_b;
    ShareVariant changed;
    changed.changed = true;
    setup_shares(*second.bench, scenario, run_b, changed);
    const long start_b = second.bench->cycle;
    while (second.bench->alive() && second.bench->cycle - start_b < second_length) second.bench->ticks(4096);
    std::printf("  changed run: %ld cycles, %zu cyclic jobs\n", second.bench->cycle - start_b,
                second.traffic.of(kCycEnd).size());
    for (int lane : {0, 1, 2, 3, 4, 7}) {
        const std::vector<TrafficEvent> ra = traffic.of(kRestartCmd, lane);
        const std::vector<TrafficEvent> rb = second.traffic.of(kRestartCmd, lane);
        const std::size_t common = std::min(ra.size(), rb.size());
        bench.result.count_check();
        if (common < 2) bench.result.fail("lane %d: only %zu attempts in the changed run", lane, rb.size());
        std::printf("  lane %d attempt captures (lane samples):", lane);
        for (std::size_t k = 0; k < common; ++k) {
            std::printf(" %u", ra[k].a);
            bench.result.count_check();
            if (ra[k].a != rb[k].a || ra[k].b != rb[k].b) {
                bench.result.fail("lane %d attempt %zu: capture %u anchor %u, %u and %u in the changed run", lane, k,
                                  ra[k].a, ra[k].b, rb[k].a, rb[k].b);
            }
        }
        std::printf(" (same in both runs)\n");
        compare_outputs(bench, lane, lane_output(bench, *run.lanes[lane].ring),
                        lane_output(*second.bench, *run_b.lanes[lane].ring), "against the changed run");
    }
    std::vector<RingHost*> rings_b;
    for (LaneRun& lr : run_b.lanes) rings_b.push_back(lr.ring);
    options.capture_ring[5] = -1;
    check_invariants(*second.bench, second.traffic, rings_b, options);
    second.finish(bench);
    watch(bench, traffic);
    return 0;
}

// analysis shares with the cyclic engine busy

// longest cyclic job in cycles
constexpr long kJobCycles = 12500;
constexpr int kBusyJobs = 64;
// about 7 minutes at 10,000 cycles per second and about 10 jobs per lane. 64 jobs of a weight-1 lane
// need 64 periods, about 29 million cycles, so the test stops short of them and says how far it got.
constexpr long kBusyCycles = 4000000;

// shortest period, in steps of 1,024 cycles, with R >= A for every lane
uint32_t busy_period() {
    for (uint32_t period = 1024;; period += 1024) {
        bool fits = true;
        for (const FixedLane& spec : kShareLanes) {
            const unsigned dcode = dcode_for(spec.bandwidth);
            fits &= retry_spacing(period, spec.weight, dcode) >= anchor_distance(0, dcode, kCycBudget, kSpacing);
        }
        if (fits) return period;
    }
}

struct JobSpan {
    int lane;
    long start;
    long end;
    long requested;
};

// cyclic jobs from the handshake to the result, each with the capture that queued it; returns the aborted ones
long cyclic_jobs(TopBench& bench, const TrafficLog& traffic, std::vector<JobSpan>& jobs) {
    const std::vector<TrafficEvent> starts = traffic.of(kCycStart);
    const std::vector<TrafficEvent> ends = traffic.of(kCycEnd);
    const std::vector<TrafficEvent> captured = traffic.of(kCaptureDone);
    long aborted = 0;
    for (std::size_t k = 0; k < starts.size() && k < ends.size(); ++k) {
        bench.result.count_check();
        if (starts[k].lane != ends[k].lane) {
            bench.result.fail("job %zu: started for lane %d, ended for lane %d", k, starts[k].lane, ends[k].lane);
        }
        long requested = -1;
        for (const TrafficEvent& c : captured) {
            if (c.lane == starts[k].lane && c.cycle <= starts[k].cycle) requested = c.cycle;
        }
        jobs.push_back({starts[k].lane, starts[k].cycle, ends[k].cycle, requested});
        aborted += ends[k].a == 0xFFFFFFFFu;
    }
    return aborted;
}

// engine cycles of every lane in the jobs that start before window_end, cut at window_end
struct ShareWindow {
    long end = 0;
    std::array<long, 8> cycles{};
    std::array<long, 8> jobs{};
    long total = 0;
};

ShareWindow share_window(const std::vector<JobSpan>& jobs, long window_end) {
    ShareWindow window;
    window.end = window_end;
    for (const JobSpan& job : jobs) {
        if (job.start >= window_end) continue;
        const long length = std::min(job.end, window_end) - job.start;
        window.cycles[job.lane] += length;
        window.jobs[job.lane] += 1;
        window.total += length;
    }
    return window;
}

// share of every lane against weight / 16, within 3%
void check_shares(TopBench& bench, const FixedLane* lanes, const ShareWindow& window) {
    std::printf("  lane weight  D  expected  jobs    cycles  measured   error\n");
    double worst_error = 0;
    for (int lane = 0; lane < 8; ++lane) {
        const double expected = lanes[lane].weight / 16.0;
        const double measured = window.total ? double(window.cycles[lane]) / double(window.total) : 0;
        const double error = measured - expected;
        worst_error = std::max(worst_error, std::fabs(error));
        std::printf("  %4d %6u %3u %8.2f%% %5ld %9ld %8.2f%% %+6.2f%%\n", lane, lanes[lane].weight,
                    4u << dcode_for(lanes[lane].bandwidth), 100 * expected, window.jobs[lane], window.cycles[lane],
                    100 * measured, 100 * error);
        bench.result.count_check();
        if (std::fabs(error) > 0.03) {
            bench.result.fail("lane %d: share %.2f%% against %.2f%%, beyond 3%%", lane, 100 * measured, 100 * expected);
        }
    }
    std::printf("  worst share error %.2f%% (limit 3%%)\n", 100 * worst_error);
}

// wait from the capture written to the job start of the jobs that start before window_end, within seven budgets
void check_wait(TopBench& bench, const std::vector<JobSpan>& jobs, long window_end) {
    long worst_wait = 0;
    int worst_lane = -1;
    for (const JobSpan& job : jobs) {
        if (job.requested < 0 || job.start >= window_end) continue;
        if (job.start - job.requested > worst_wait) {
            worst_wait = job.start - job.requested;
            worst_lane = job.lane;
        }
    }
    const long wait_bound = 7L * kCycBudget;
    std::printf("  worst wait for a cyclic job %ld cycles (lane %d), bound seven budgets %ld cycles\n", worst_wait,
                worst_lane, wait_bound);
    bench.result.count_check();
    if (worst_wait > wait_bound) bench.result.fail("lane %d waited %ld cycles for its job", worst_lane, worst_wait);
}

int test_share_busy(TopBench& bench) {
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_weights");
    if (!scenario.loaded) return 1;

    ShareVariant variant;
    variant.period = busy_period();
    double load = 0;
    for (const FixedLane& spec : kShareLanes) load += double(spec.weight) * kJobCycles / variant.period;
    std::printf("  SCH_RETRY.PERIOD %u cycles, offered engine load %.3f, all lanes start together\n", variant.period,
                load);
    ShareRun run;
    setup_shares(bench, scenario, run, variant);
    const long start = bench.cycle;

    std::array<long, 8> ended{};
    auto fewest = [&] {
        ended.fill(0);
        for (const TrafficEvent& e : traffic.of(kCycEnd)) ++ended[e.lane];
        return *std::min_element(ended.begin(), ended.end());
    };
    // +share_cycles=N shortens the run on a loaded machine
    long limit = kBusyCycles;
    const char* arg = bench.context->commandArgsPlusMatch("share_cycles=");
    if (arg && *arg) limit = std::atol(arg + std::strlen("+share_cycles="));
    long reported = start;
    while (bench.alive() && fewest() < kBusyJobs && bench.cycle - start < limit) {
        refill_all(bench, run.lanes);
        bench.ticks(65536);
        if (bench.cycle - reported >= 1000000) {
            reported = bench.cycle;
            std::printf("  cycle %ld: jobs ended per lane", bench.cycle);
            for (long jobs : ended) std::printf(" %ld", jobs);
            std::printf("\n");
        }
    }
    const long reached = fewest();
    std::printf("  every lane ended at least %ld cyclic jobs by cycle %ld (%ld cycles after the commits, limit %ld)\n",
                reached, bench.cycle, bench.cycle - start, limit);
    bench.result.check(reached >= kBusyJobs, "every lane ended 64 cyclic jobs");

    std::vector<JobSpan> jobs;
    const long aborted = cyclic_jobs(bench, traffic, jobs);
    bench.result.check(aborted == 0, "no cyclic job aborted at its budget");

    // shares up to the end of the job in which the last lane reached 64, or as many as every lane ended
    const long target = std::min<long>(reached, kBusyJobs);
    long window_end = 0;
    std::array<long, 8> count{};
    for (const JobSpan& job : jobs) {
        if (++count[job.lane] == target) window_end = std::max(window_end, job.end);
    }
    bench.result.check(target > 0, "a job of every lane in the window");
    const ShareWindow window = share_window(jobs, window_end);
    const long span = window_end - start;
    std::printf("  window of %ld cycles, engine busy %.1f%% of it\n", span,
                span > 0 ? 100.0 * window.total / span : 0.0);
    check_shares(bench, kShareLanes, window);

    // queue depth from the capture written to the job start, and the worst wait of every job
    std::vector<std::pair<long, int>> edges;
    long queued_jobs = 0;
    for (const JobSpan& job : jobs) {
        if (job.requested < 0) continue;
        edges.push_back({job.requested, +1});
        edges.push_back({job.start, -1});
        bool engine_busy = false;
        for (const JobSpan& other : jobs) engine_busy |= other.start <= job.requested && job.requested < other.end;
        queued_jobs += engine_busy;
    }
    std::sort(edges.begin(), edges.end());
    int depth = 0;
    int deepest = 0;
    for (const auto& edge : edges) {
        depth += edge.second;
        deepest = std::max(deepest, depth);
    }
    std::printf("  %ld of %zu jobs requested while the engine was busy, at most %d lanes waiting at once\n", queued_jobs,
                jobs.size(), deepest);
    bench.result.check(deepest >= 4, "requests of at least four lanes queued at once");
    check_wait(bench, jobs, LONG_MAX);

    long attempts_checked = 0;
    std::array<int, 8> dcodes{};
    std::vector<RingHost*> rings;
    for (int lane = 0; lane < 8; ++lane) {
        dcodes[lane] = int(dcode_for(kShareLanes[lane].bandwidth));
        check_attempts(bench, traffic, *run.lanes[lane].ring, lane, unsigned(dcodes[lane]), kShareLanes[lane].weight,
                       attempts_checked, variant.period);
        rings.push_back(run.lanes[lane].ring);
    }
    std::printf("  %ld retry captures at c' = max(c + R, x)\n", attempts_checked);
    check_calendar(bench, traffic, dcodes);
    InvariantOptions options;
    options.one_tuning.fill(true);
    for (int lane = 0; lane < 8; ++lane) options.capture_ring[lane] = committed_ring(lane);
    check_invariants(bench, traffic, rings, options);
    return 0;
}

// analysis shares with the cyclic engine saturated

// eight lanes on noise at D = 4, 8 and 16, clear of the three carriers of top_share_weights, weights as above
const FixedLane kSaturatedLanes[8] = {
    {0, false, -60e6, 200, 3}, {1, false, -100e6, 100, 1}, {2, false, 20e6, 137, 2},  {3, false, -200e6, 100, 2},
    {4, false, 100e6, 200, 1}, {5, false, -20e6, 300, 1},  {6, false, -20e6, 300, 4}, {7, false, 200e6, 120, 2},
};

// a retry spacing far below the anchor distance, so that every lane captures again at its anchor, the earliest
// point the retry rule allows. The anchor lies eight job budgets after the capture, so each lane still asks at
// most once per eight budgets, and the test reports how close to saturation that brings the engine.
constexpr uint32_t kSaturatedPeriod = 4096;
constexpr long kSaturatedJobs = 16;

int test_share_saturated(TopBench& bench) {
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_weights");
    if (!scenario.loaded) return 1;

    // +share_jobs=N sets the jobs of the lowest-weight lanes (make share-long runs 64)
    long target = kSaturatedJobs;
    const char* arg = bench.context->commandArgsPlusMatch("share_jobs=");
    if (arg && *arg) target = std::atol(arg + std::strlen("+share_jobs="));
    ShareVariant variant;
    variant.period = kSaturatedPeriod;
    variant.lanes = kSaturatedLanes;
    // each lane asks once per max(R, A) lane samples
    double load = 0;
    unsigned lightest = 15;
    for (const FixedLane& spec : kSaturatedLanes) {
        const unsigned dcode = dcode_for(spec.bandwidth);
        const uint32_t spacing = std::max(retry_spacing(variant.period, spec.weight, dcode),
                                          anchor_distance(0, dcode, kCycBudget, kSpacing));
        load += double(kJobCycles) / (double(spacing) * (4u << dcode));
        lightest = std::min(lightest, spec.weight);
    }
    std::printf("  SCH_RETRY.PERIOD %u cycles, offered engine load %.2f at one capture per anchor distance, %ld jobs "
                "of every weight-%u lane\n", variant.period, load, target, lightest);
    ShareRun run;
    setup_shares(bench, scenario, run, variant);
    const long start = bench.cycle;

    // one capture per anchor distance, at most about 140,000 cycles at D = 16
    const long limit = 140000 * target + 400000;
    std::array<long, 8> ended{};
    auto fewest = [&] {
        ended.fill(0);
        for (const TrafficEvent& e : traffic.of(kCycEnd)) ++ended[e.lane];
        long least = 1L << 40;
        for (int lane = 0; lane < 8; ++lane) {
            if (kSaturatedLanes[lane].weight == lightest) least = std::min(least, ended[lane]);
        }
        return least;
    };
    long reported = start;
    while (bench.alive() && fewest() < target && bench.cycle - start < limit) {
        refill_all(bench, run.lanes);
        bench.ticks(16384);
        if (bench.cycle - reported >= 1000000) {
            reported = bench.cycle;
            std::printf("  cycle %ld: jobs ended per lane", bench.cycle);
            for (long jobs : ended) std::printf(" %ld", jobs);
            std::printf("\n");
        }
    }
    const long reached = fewest();
    std::printf("  the weight-%u lanes ended at least %ld cyclic jobs by cycle %ld (%ld cycles after the commits)\n",
                lightest, reached, bench.cycle, bench.cycle - start);
    bench.result.count_check();
    if (reached < target) bench.result.fail("lowest-weight lanes ended %ld of %ld cyclic jobs", reached, target);

    std::vector<JobSpan> jobs;
    cyclic_jobs(bench, traffic, jobs);

    // the window ends with the job in which the last lowest-weight lane reached the target
    long window_end = 0;
    std::array<long, 8> count{};
    for (const JobSpan& job : jobs) {
        if (++count[job.lane] == target && kSaturatedLanes[job.lane].weight == lightest) {
            window_end = std::max(window_end, job.end);
        }
    }
    if (!window_end && !jobs.empty()) window_end = jobs.back().end;
    const ShareWindow window = share_window(jobs, window_end);

    // saturation: the engine busy and every lane with a capture waiting at nearly every job start
    long full = 0;
    long judged = 0;
    for (const JobSpan& job : jobs) {
        if (job.start >= window_end) continue;
        int waiting = 0;
        for (const JobSpan& other : jobs) waiting += other.requested >= 0 && other.requested <= job.start && job.start <= other.start;
        ++judged;
        full += waiting >= 8;
    }
    const long span = window_end - start;
    const double busy = span > 0 ? double(window.total) / double(span) : 0.0;
    std::printf("  window of %ld cycles, engine busy %.1f%% of it, all eight lanes waiting at %ld of %ld job starts\n",
                span, 100 * busy, full, judged);
    bench.result.check(busy >= 0.95, "cyclic engine busy at least 95% of the window");
    bench.result.count_check();
    if (full * 10 < judged * 9) bench.result.fail("all eight lanes waiting at only %ld of %ld job starts", full, judged);
    check_shares(bench, kSaturatedLanes, window);
    check_wait(bench, jobs, window_end);

    std::vector<RingHost*> rings;
    std::array<int, 8> dcodes{};
    for (int lane = 0; lane < 8; ++lane) {
        dcodes[lane] = int(dcode_for(kSaturatedLanes[lane].bandwidth));
        rings.push_back(run.lanes[lane].ring);
    }
    check_calendar(bench, traffic, dcodes);
    InvariantOptions options;
    options.one_tuning.fill(true);
    for (int lane = 0; lane < 8; ++lane) options.capture_ring[lane] = committed_ring(lane);
    check_invariants(bench, traffic, rings, options);
    return 0;
}

// admission and replay

// P is a 25 Msym/s carrier at D = 4, Q a 12 Msym/s carrier at D = 8, both QPSK
constexpr double kCarrierP = 100e6;
constexpr unsigned kWidthP = 296;
constexpr double kCarrierQ = -100e6;
constexpr unsigned kWidthQ = 137;

void setup_calendar_globals(TopBench& bench, const Scenario& scenario) {
    bench.reset();
    start_stream(bench, scenario);
    program_qpsk_tree(bench);
    bench.program(kSchCycBudget, kCycBudget);
    bench.program(kSchRetry, 0x20000);
    bench.program(kSchMaxBurst, 4);
}

int test_admission(TopBench& bench) {
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_calendar");
    if (!scenario.loaded) return 1;
    setup_calendar_globals(bench, scenario);
    std::vector<LaneRun> runs(8);

    // three lanes at D = 4 and one at D = 8 reserve 56 slots, seven eighths of the calendar
    add_lane(bench, runs, 0, kCarrierP, kWidthP);
    add_lane(bench, runs, 1, kCarrierP, kWidthP);
    add_lane(bench, runs, 2, kCarrierP, kWidthP);
    add_lane(bench, runs, 3, kCarrierQ, kWidthQ);
    for (int lane = 0; lane < 4; ++lane) bench.program(lane_addr(lane, kCtrl), 0x1);
    pump_until(bench, runs, {0, 1, 2, 3}, [&] {
        for (int lane = 0; lane < 4; ++lane) {
            if (!admitted(runs[lane].trace.status)) return false;
        }
        return true;
    }, 600000, "four lanes admitted");
    pump_until(bench, runs, {0, 1, 2, 3}, [&] {
        for (int lane = 0; lane < 4; ++lane) {
            if (runs[lane].trace.last() != kRun) return false;
        }
        return true;
    }, 300000, "four lanes in RUN");

    std::array<int, 8> dcodes;
    dcodes.fill(-1);
    dcodes[0] = dcodes[1] = dcodes[2] = 0;
    dcodes[3] = dcodes[4] = 1;
    auto reserved_now = [&]() {
        const std::vector<CalendarView> views = calendar_views(traffic, bench.cycle + 1000);
        int total = 0;
        if (!views.empty()) {
            for (int s = 0; s < 64; ++s) total += views.back().owner[s] >= 0;
        }
        return total;
    };
    const int before = reserved_now();
    std::printf("  %d slots reserved by lanes 0 to 3\n", before);
    bench.result.check(before == 56, "56 slots reserved by three lanes at D = 4 and one at D = 8");

    // a fifth lane at D = 8 would take the calendar to 64 slots
    const uint32_t refuse_before = bench.read(lane_addr(4, kCntRefuse));
    add_lane(bench, runs, 4, kCarrierQ, kWidthQ);
    bench.program(lane_addr(4, kCtrl), 0x1);
    pump_until(bench, runs, {4}, [&] {
        return runs[4].trace.last() == kAdmit && bench.read(lane_addr(4, kCntRefuse)) > refuse_before;
    }, 400000, "lane 4 refused in ADMIT");
    const uint32_t status = status_of(bench, 4);
    const uint32_t refused = bench.read(lane_addr(4, kCntRefuse));
    const uint32_t event = bench.read(lane_addr(4, kEvent));
    std::printf("  lane 4 refused: STATUS 0x%08x (state %d, ADMITTED %u, REFUSE %u), CNT_REFUSE %u, EVENT 0x%03x, %d "
                "slots reserved\n", status, state_of(status), field(status, 10, 1), field(status, 16, 4), refused, event,
                reserved_now());
    bench.result.check(state_of(status) == kAdmit && !admitted(status), "refused lane waits in ADMIT without slots");
    bench.result.check(field(status, 16, 4) == 0, "an admission refusal is not a commit refusal (STATUS.REFUSE 0)");
    bench.result.check(refused >= 1, "CNT_REFUSE counts the refused admission");
    bench.result.check(reserved_now() == 56, "the refused lane reserves nothing");

    // its ring fills from the anchor, and the overflow ends the attempt
    pump_until(bench, runs, {4}, [&] { return bench.read(lane_addr(4, kCntOverflow)) > 0; }, 200000,
               "overflow of the refused lane");
    pump_until(bench, runs, {4}, [&] { return runs[4].trace.last() == kBackoff || runs[4].trace.last() == kCapture; },
               50000, "refused lane out of ADMIT after its overflow");
    bench.expect_read(lane_addr(4, kCntRetry), 1, 0xFFFFFFFF, "CNT_RETRY after the overflow in ADMIT");
    bool failure_record = false;
    for (const Record& r : runs[4].ring->record_log) failure_record |= r.acquisition && r.error && r.sample_count == 0;
    std::printf("  lane 4: CNT_OVERFLOW %u, failure record %s\n", bench.read(lane_addr(4, kCntOverflow)),
                failure_record ? "written" : "missing");
    bench.result.check(failure_record, "record of the failed attempt (ACQUISITION, ERROR, no samples)");

    // lane 0 leaves, and lane 4 is admitted at a later attempt
    disable_lane(bench, 0);
    pump_until(bench, runs, {0, 4}, [&] { return runs[0].trace.last() == kOff && runs[4].trace.last() == kRun; }, 700000,
               "lane 0 off and lane 4 in RUN");
    const std::vector<CalendarView> views = calendar_views(traffic, bench.cycle + 1000);
    const std::vector<int> slots4 = views.empty() ? std::vector<int>{} : slots_of(views.back(), 4);
    std::printf("  lane 4 in RUN with %zu slots, %d reserved in total\n", slots4.size(), reserved_now());
    bench.result.check(slots4.size() == 8, "lane 4 holds 8 slots");
    pump_until(bench, runs, {1, 2, 3, 4}, [&] { return runs[4].ring->records_checked >= 2; }, 300000,
               "two demodulated records of lane 4");

    check_calendar(bench, traffic, dcodes);
    std::vector<RingHost*> rings;
    InvariantOptions options;
    options.one_tuning.fill(true);
    for (int lane = 0; lane < 5; ++lane) {
        rings.push_back(runs[lane].ring);
        options.capture_ring[lane] = committed_ring(lane);
    }
    check_replay(bench, traffic);
    check_invariants(bench, traffic, rings, options);
    for (int lane = 1; lane < 4; ++lane) {
        compare_with_model(bench, scenario, calendar_settings(kCycBudget, 4), runs[lane].setup, 1, *runs[lane].ring);
    }
    return 0;
}

constexpr uint32_t kEventAdmission = 1u << 11;

// A lane refused on a full calendar overflows, fails and asks again at its next attempt, with the calendar
// unchanged. The allocator of the model refuses both requests, and each refusal sets EVENT.ADMISSION and counts
// in CNT_REFUSE (Interface, Counters).
int test_admission_again(TopBench& bench) {
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_calendar");
    if (!scenario.loaded) return 1;
    setup_calendar_globals(bench, scenario);
    std::vector<LaneRun> runs(8);
    tkd_sch::SlotAllocator calendar;
    const unsigned slots = tkd_sch::slots_needed(0);
    unsigned refusals = 0;

    // three lanes at D = 4 reserve 48 of the 56 slots
    for (int lane = 0; lane < 3; ++lane) add_lane(bench, runs, lane, kCarrierP, kWidthP);
    for (int lane = 0; lane < 3; ++lane) bench.program(lane_addr(lane, kCtrl), 0x1);
    if (!pump_until(bench, runs, {0, 1, 2}, [&] {
            for (int lane = 0; lane < 3; ++lane) {
                if (!admitted(runs[lane].trace.status) || runs[lane].trace.last() != kRun) return false;
            }
            return true;
        }, 900000, "three lanes admitted and in RUN")) {
        return 0;
    }
    for (int lane = 0; lane < 3; ++lane) {
        bench.result.check(calendar.request(lane, slots) != tkd_sch::SlotAllocator::kRefused, "model grants lanes 0 to 2");
    }
    auto reserved_now = [&]() {
        const std::vector<CalendarView> views = calendar_views(traffic, bench.cycle + 1000);
        int total = 0;
        if (!views.empty()) {
            for (int s = 0; s < 64; ++s) total += views.back().owner[s] >= 0;
        }
        return total;
    };
    auto others_admitted = [&]() {
        bool held = true;
        for (int lane = 0; lane < 3; ++lane) held &= admitted(status_of(bench, lane));
        return held;
    };
    bench.result.count_check();
    if (reserved_now() != int(calendar.total())) {
        bench.result.fail("%d slots reserved, the model reserves %u", reserved_now(), calendar.total());
    }

    // a fourth lane at D = 4 asks for 16 slots more than fit
    add_lane(bench, runs, 3, kCarrierP, kWidthP);
    bench.program(lane_addr(3, kCtrl), 0x1);
    refusals += calendar.request(3, slots) == tkd_sch::SlotAllocator::kRefused;
    if (!pump_until(bench, runs, {3}, [&] {
            return runs[3].trace.last() == kAdmit && bench.read(lane_addr(3, kCntRefuse)) != 0;
        }, 600000, "lane 3 refused in ADMIT")) {
        return 0;
    }
    const uint32_t event = bench.read(lane_addr(3, kEvent));
    std::printf("  lane 3 refused: STATUS 0x%08x, CNT_REFUSE %u, EVENT 0x%03x, %d slots reserved, model refusals %u\n",
                status_of(bench, 3), bench.read(lane_addr(3, kCntRefuse)), event, reserved_now(), refusals);
    bench.expect_read(lane_addr(3, kCntRefuse), refusals, 0xFFFFFFFF, "CNT_REFUSE after the first request");
    bench.result.check((event & kEventAdmission) != 0, "EVENT.ADMISSION after the first refusal");
    bench.program(lane_addr(3, kEvent), kEventAdmission);
    bench.expect_read(lane_addr(3, kEvent), 0, kEventAdmission, "EVENT.ADMISSION cleared by software");

    // the overflow ends the attempt, and the lane's release leaves the calendar as it was
    if (!pump_until(bench, runs, {3}, [&] {
            return bench.read(lane_addr(3, kCntOverflow)) != 0 && runs[3].trace.last() != kAdmit;
        }, 400000, "overflow of the refused lane")) {
        return 0;
    }
    calendar.release(3);
    bench.expect_read(lane_addr(3, kCntRetry), 1, 0xFFFFFFFF, "CNT_RETRY after the overflow in ADMIT");
    if (!pump_until(bench, runs, {3}, [&] { return runs[3].trace.last() == kAdmit; }, 600000,
                    "lane 3 in ADMIT at its next attempt")) {
        return 0;
    }
    const int reserved = reserved_now();
    const bool held = others_admitted();
    refusals += calendar.request(3, slots) == tkd_sch::SlotAllocator::kRefused;

    // the allocator serves a request within a few cycles, long before the ring can overflow again
    const long asked = bench.cycle;
    uint32_t refused = 0;
    while (bench.alive() && bench.cycle - asked < 20000) {
        refused = bench.read(lane_addr(3, kCntRefuse));
        if (refused != 1) break;
        bench.ticks(64);
    }
    const uint32_t status = status_of(bench, 3);
    const uint32_t again = bench.read(lane_addr(3, kEvent));
    std::printf("  lane 3 at its next attempt: STATUS 0x%08x, CNT_REFUSE %u, EVENT 0x%03x, CNT_OVERFLOW %u, %d slots "
                "reserved, lanes 0 to 2 admitted %d, model refusals %u\n", status, refused, again,
                bench.read(lane_addr(3, kCntOverflow)), reserved, held, refusals);
    bench.result.check(held && reserved == int(calendar.total()), "calendar unchanged at the second request");
    bench.result.check(refusals == 2, "the model refuses both requests");
    bench.result.count_check();
    if (refused != refusals || !(again & kEventAdmission)) {
        bench.result.fail("lane 3: CNT_REFUSE %u and EVENT.ADMISSION %u %ld cycles into its second ADMIT, expected %u "
                          "and 1", refused, field(again, 11, 1), bench.cycle - asked, refusals);
    }
    bench.result.check(state_of(status) == kAdmit && !admitted(status), "lane 3 waits in ADMIT without slots");
    bench.expect_read(lane_addr(3, kCntOverflow), 1, 0xFFFFFFFF, "no second overflow before the refusal");
    return 0;
}

// repack at a calendar wrap (design review, calendar fragmentation)

struct RepackRun {
    std::vector<LaneRun> runs = std::vector<LaneRun>(8);
    std::vector<int> kept;
    long diverge = 0;
    long repack_cycle = -1;
    std::array<std::size_t, 8> records_at_repack{};
};

// seven lanes on Q at D = 8 fill residues 0 to 6 modulo 8, the three in residues 4 to 6 end
bool fragment(TopBench& bench, TrafficLog& traffic, const Scenario& scenario, RepackRun& rr) {
    setup_calendar_globals(bench, scenario);
    for (int lane = 0; lane < 7; ++lane) add_lane(bench, rr.runs, lane, kCarrierQ, kWidthQ);
    for (int lane = 0; lane < 7; ++lane) bench.program(lane_addr(lane, kCtrl), 0x1);
    const std::vector<int> seven = {0, 1, 2, 3, 4, 5, 6};
    pump_until(bench, rr.runs, seven, [&] {
        for (int lane : seven) {
            if (rr.runs[lane].trace.last() != kRun) return false;
        }
        return true;
    }, 800000, "seven lanes in RUN");
    const std::vector<CalendarView> views = calendar_views(traffic, bench.cycle + 1000);
    if (views.empty()) {
        bench.result.fail("no calendar written");
        return false;
    }
    std::vector<int> ending;
    std::printf("  residues modulo 8:");
    for (int lane : seven) {
        int residue = -1;
        int modulus = 0;
        residue_class(slots_of(views.back(), lane), residue, modulus);
        std::printf(" lane %d %d", lane, residue);
        if (residue >= 4) ending.push_back(lane);
        else rr.kept.push_back(lane);
    }
    std::printf("\n");
    bench.result.check(ending.size() == 3 && rr.kept.size() == 4, "three lanes in residues 4 to 6 modulo 8");
    for (int lane : ending) disable_lane(bench, lane);
    pump_until(bench, rr.runs, ending, [&] {
        for (int lane : ending) {
            if (rr.runs[lane].trace.last() != kOff) return false;
        }
        return true;
    }, 300000, "three lanes off");
    bench.ticks(2000);
    return true;
}

int test_admission_repack(TopBench& bench) {
    const std::mt19937_64 initial = bench.rng;
    TrafficLog traffic;
    watch(bench, traffic);
    Scenario scenario = load_scenario(bench, "top_share_calendar");
    if (!scenario.loaded) return 1;

    RepackRun a;
    if (!fragment(bench, traffic, scenario, a)) return 1;
    a.diverge = bench.cycle;
    std::printf("  cycle %ld: lanes", bench.cycle);
    for (int lane : a.kept) std::printf(" %d", lane);
    std::printf(" live, lane 7 committed at D = 4\n");
    add_lane(bench, a.runs, 7, kCarrierP, kWidthP);
    bench.program(lane_addr(7, kCtrl), 0x1);
    std::vector<int> watched = a.kept;
    watched.push_back(7);
    pump_until(bench, a.runs, watched, [&] { return a.runs[7].trace.last() == kRun; }, 500000, "lane 7 in RUN");

    // the move: a kept lane changes its class while lane 7 gets its 16 slots
    std::array<int, 8> before{};
    before.fill(-1);
    for (const CalendarView& view : calendar_views(traffic, bench.cycle + 1000)) {
        int modulus = 0;
        int residue7 = -1;
        residue_class(slots_of(view, 7), residue7, modulus);
        if (view.cycle < a.diverge) {
            for (int lane : a.kept) residue_class(slots_of(view, lane), before[lane], modulus);
            continue;
        }
        if (residue7 < 0 || a.repack_cycle >= 0) continue;
        a.repack_cycle = view.cycle;
        std::printf("  cycle %ld: lane 7 holds %zu slots in residue %d modulo %d, kept lanes move", view.cycle,
                    slots_of(view, 7).size(), residue7, modulus);
        int moved = 0;
        for (int lane : a.kept) {
            int residue = -1;
            int m = 0;
            residue_class(slots_of(view, lane), residue, m);
            std::printf(" %d: %d to %d", lane, before[lane], residue);
            moved += residue != before[lane];
        }
        std::printf("\n");
        bench.result.check(moved > 0, "the repack moved live reservations");
        bench.result.check(slots_of(view, 7).size() == 16, "lane 7 holds 16 slots");
    }
    bench.result.check(a.repack_cycle >= 0, "lane 7 admitted");
    for (int lane : a.kept) a.records_at_repack[lane] = a.runs[lane].ring->record_log.size();
    pump_for(bench, a.runs, 200000);
    const long end = bench.cycle;

    std::array<int, 8> dcodes;
    dcodes.fill(1);
    dcodes[7] = 0;
    check_calendar(bench, traffic, dcodes);
    std::vector<RingHost*> rings;
    for (int lane = 0; lane < 8; ++lane) rings.push_back(a.runs[lane].ring);
    InvariantOptions options;
    options.one_tuning.fill(true);
    for (int lane = 0; lane < 8; ++lane) options.capture_ring[lane] = committed_ring(lane);
    check_replay(bench, traffic);
    check_invariants(bench, traffic, rings, options);
    // lane 7 as well, whose grant by the repack comes before its anchor in this run
    std::vector<int> modelled = a.kept;
    modelled.push_back(7);
    for (int lane : modelled) {
        compare_with_model(bench, scenario, calendar_settings(kCycBudget, 4), a.runs[lane].setup, 1,
                           *a.runs[lane].ring);
    }

    // the same run without lane 7, so nothing moves
    SecondRun second(bench, initial, end + 400000);
    RepackRun b;
    if (!fragment(*second.bench, second.traffic, scenario, b)) return 1;
    bench.result.check(second.bench->cycle == a.diverge, "both runs reach the fragmented calendar in the same cycle");
    add_lane(*second.bench, b.runs, 7, kCarrierP, kWidthP, false);
    second.bench->program(lane_addr(7, kCtrl), 0x1);
    pump_for(*second.bench, b.runs, end - second.bench->cycle);
    for (int lane : a.kept) {
        const std::size_t compared = compare_outputs(bench, lane, lane_output(bench, *a.runs[lane].ring),
                                                     lane_output(*second.bench, *b.runs[lane].ring), "against no move");
        bench.result.count_check();
        if (compared < a.records_at_repack[lane] + 2) {
            bench.result.fail("lane %d: %zu records compared, %zu were written before the move", lane, compared,
                              a.records_at_repack[lane]);
        }
    }
    std::vector<RingHost*> rings_b;
    for (int lane = 0; lane < 8; ++lane) rings_b.push_back(b.runs[lane].ring);
    options.capture_ring[7] = -1;
    check_invariants(*second.bench, second.traffic, rings_b, options);
    second.finish(bench);
    watch(bench, traffic);
    return 0;
}

const TopTestAdd kShareWeights("top_share_weights", test_share_weights, 2600000, 200);
const TopTestAdd kShareBusy("top_share_busy", test_share_busy, 9600000, 200);
const TopTestAdd kShareSaturated("top_share_saturated", test_share_saturated, 60000000, 40);
const TopTestAdd kAdmission("top_admission", test_admission, 3000000, 100);
const TopTestAdd kAdmissionRepack("top_admission_repack", test_admission_repack, 2500000, 100);
const TopTestAdd kAdmissionAgain("top_admission_again", test_admission_again, 3000000, 20);

}  // namespace
