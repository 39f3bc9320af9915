#pragma once

#include <cinttypes>
#include <climits>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <vector>

#include "tkd_cum_model.h"
#include "top_tests.h"

namespace tkd {

enum StateCode { kOff = 0, kTune = 1, kCapture = 2, kAnalyse = 3, kAdmit = 4, kAcquire = 5, kDecide = 6, kRun = 7,
                 kReclass = 8, kBackoff = 9, kDrain = 10, kInReset = 11 };
enum ClassCode { kNoClass = 0, kBpsk = 1, kQpsk = 2, k8psk = 3, k16apsk = 4, k32apsk = 5, k16qam = 6, k64qam = 7,
                 kRejectClass = 15 };

constexpr uint16_t kMode = 0x000;
constexpr uint16_t kCentre = 0x004;
constexpr uint16_t kBandwidth = 0x008;
constexpr uint16_t kRing = 0x00C;
constexpr uint16_t kBlock = 0x014;
constexpr uint16_t kCtrl = 0x080;
constexpr uint16_t kStatus = 0x084;
constexpr uint16_t kRate = 0x088;
constexpr uint16_t kOffset = 0x08C;
constexpr uint16_t kEvent = 0x094;
constexpr uint16_t kEventEnable = 0x098;
constexpr uint16_t kCntRetry = 0x0A8;
constexpr uint16_t kCntError = 0x0B0;
constexpr uint16_t kRingHead = 0x0CC;
constexpr uint16_t kDoorbell = 0x0D4;

constexpr uint32_t kEventRestart = 1u << 1;
constexpr uint32_t kEventRefused = 1u << 3;
constexpr uint32_t kEventError = 1u << 5;
constexpr uint32_t kEventReclass = 1u << 9;

inline unsigned class_of(uint32_t status) { return field(status, 4, 4); }
inline unsigned dcode_of(uint32_t status) { return field(status, 20, 3); }
inline unsigned epoch_of(uint32_t status) { return field(status, 24, 4); }

inline double rate_word(double symbol_rate, unsigned dcode) { return symbol_rate / (kFs / (4 << dcode)) * 4294967296.0; }

// decision tree node, thresholds in Q4.12
inline uint32_t tree_node(unsigned feature, double threshold, unsigned below, unsigned at_or_above) {
    return (uint32_t(std::lround(threshold * 4096)) & 0xFFFF) | (feature << 16) | (below << 20) | (at_or_above << 26);
}

inline unsigned leaf(unsigned cls) { return 0x20 | cls; }

// bank 0 is busy after reset, so the default tree of the model goes into bank 1 and SELECT moves to it.
// Nodes left at their reset value are not written.
inline void program_default_tree(TopBench& bench) {
    const auto nodes = tkd_cum::default_tree();
    for (unsigned node = 0; node < nodes.size(); ++node) {
        if (nodes[node] != 0xBEF00000u) bench.program(uint16_t(0x280 + 4 * node), nodes[node]);
    }
    bench.program(0x0C0, 0x1);
}

// one lane with its descriptor ring, capture ring and shadow bank
struct LaneSetup {
    int lane = 0;
    bool automatic = true;
    double offset_hz = 0;
    unsigned bandwidth = 0;
    unsigned clen = 0;
    unsigned ring_base = 0;
    unsigned quota = 4;
    uint64_t descriptors = 0;
    uint64_t buffers = 0;
    unsigned log2_size = 5;
    uint32_t buffer_len = 1024;
};

inline uint32_t mode_word(const LaneSetup& setup) { return 0x1 | (setup.automatic ? 0x2 : 0) | (setup.clen << 4); }

inline void write_shadow(TopBench& bench, const LaneSetup& setup) {
    const int lane = setup.lane;
    if (!setup.automatic) {
        bench.program(lane_addr(lane, kCentre), uint32_t(int64_t(std::llround(setup.offset_hz / kFs * 4294967296.0))));
        bench.program(lane_addr(lane, kBandwidth), setup.bandwidth);
    }
    bench.program(lane_addr(lane, kRing), setup.ring_base | (setup.quota << 8));
    bench.program(lane_addr(lane, kMode), mode_word(setup));
}

inline RingHost& start_lane(TopBench& bench, const LaneSetup& setup) {
    bench.program(lane_addr(setup.lane, kEventEnable), 0x3FF);
    RingHost& ring = enable_ring(bench, setup.lane, setup.descriptors, setup.log2_size, (1u << setup.log2_size) - 1,
                                 setup.buffers, setup.buffer_len);
    write_shadow(bench, setup);
    bench.program(lane_addr(setup.lane, kCtrl), 0x1);
    return ring;
}

inline void refill(TopBench& bench, RingHost& ring, const LaneSetup& setup) {
    const unsigned added = ring.give(bench.memory, 8, setup.buffers, setup.buffer_len);
    if (added) bench.program(lane_addr(setup.lane, kDoorbell), added);
}

// one stay in ANALYSE as the polls saw it, in ADC beats before and after each STATUS read
struct AnalysePolls {
    uint64_t first_after = 0;
    uint64_t last_before = 0;
    uint64_t leave_after = 0;
    uint32_t status_after = 0;
};

// states seen by polling STATUS, each with the cycle of its first sample
struct StateTrace {
    std::vector<std::pair<int, long>> states;
    uint32_t status = 0;
    std::vector<AnalysePolls> analyses;
    AnalysePolls analysing;
    bool in_analyse = false;
    uint64_t started_beat = 0;
    uint64_t capture_beat = 0;
    long run_cycle = -1;

    void note(TopBench& bench, int lane, uint32_t value, uint64_t before) {
        status = value;
        const int state = state_of(value);
        const uint64_t after = bench.adc.beats_since_reset;
        if (states.empty() || states.back().first != state) {
            states.push_back({state, bench.cycle});
            std::printf("  cycle %ld beat %" PRIu64 ": lane %d STATE %d status 0x%08x\n", bench.cycle, after, lane,
                        state, value);
        }
        if (state == kAnalyse) {
            if (!in_analyse) analysing.first_after = after;
            in_analyse = true;
            analysing.last_before = before;
        } else if (in_analyse) {
            in_analyse = false;
            analysing.leave_after = after;
            analysing.status_after = value;
            analyses.push_back(analysing);
        }
        if (started_beat == 0 && state != kOff && state != kTune) started_beat = after;
        if (capture_beat == 0 && state == kCapture) capture_beat = after;
        if (run_cycle < 0 && state == kRun) run_cycle = bench.cycle;
    }
    void note(TopBench& bench, int lane, uint32_t value) { note(bench, lane, value, bench.adc.beats_since_reset); }
    bool seen(int state) const {
        for (auto& entry : states) {
            if (entry.first == state) return true;
        }
        return false;
    }
    int last() const { return states.empty() ? -1 : states.back().first; }
};

// one service round of a lane: new descriptors with their doorbell, then a STATUS poll
inline void serve_lane(TopBench& bench, int lane, RingHost& ring, uint64_t buffers, uint32_t buffer_length,
                       StateTrace& trace, bool feeding = true) {
    if (feeding) {
        const unsigned added = ring.give(bench.memory, 8, buffers, buffer_length);
        if (added) bench.program(lane_addr(lane, kDoorbell), added);
    }
    const uint64_t before = bench.adc.beats_since_reset;
    trace.note(bench, lane, bench.read(lane_addr(lane, kStatus)), before);
}

// How a run of service rounds ended. Rounds go on until done() holds, the ADC reaches beat_limit beats after
// reset, or progress() stays unchanged for idle_limit cycles (0 for no idle limit).
enum class RunEnd { kDone, kBeats, kIdle, kStopped };

inline RunEnd serve_until(TopBench& bench, const std::function<void()>& round, const std::function<bool()>& done,
                          const std::function<size_t()>& progress, long idle_limit, uint64_t beat_limit = UINT64_MAX) {
    size_t last = progress();
    long last_cycle = bench.cycle;
    while (bench.alive()) {
        round();
        if (done()) return RunEnd::kDone;
        if (bench.adc.beats_since_reset >= beat_limit) return RunEnd::kBeats;
        const size_t now = progress();
        if (now != last) {
            last = now;
            last_cycle = bench.cycle;
        }
        if (idle_limit > 0 && bench.cycle - last_cycle > idle_limit) return RunEnd::kIdle;
    }
    return RunEnd::kStopped;
}

// Service rounds as serve_until runs them. With an idle limit, a run that writes no record for that many
// cycles fails.
inline RunEnd run_lanes(TopBench& bench, const char* what, const std::function<void()>& round,
                        const std::function<bool()>& done, const std::function<size_t()>& records, long idle_limit,
                        uint64_t beat_limit = UINT64_MAX) {
    const RunEnd end = serve_until(bench, round, done, records, idle_limit, beat_limit);
    if (idle_limit > 0) {
        bench.result.count_check();
        if (end == RunEnd::kIdle) bench.result.fail("%s: no record for %ld cycles", what, idle_limit);
    }
    return end;
}

// claimed entry against the scenario, DCODE by the rule of tkd_sch, Tuning
inline int check_claim(TopBench& bench, const Truth& truth, int lane, unsigned& width) {
    uint32_t det_status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    read_table(bench, det_status, floor, entries);
    int claimed = -1;
    for (unsigned e = 0; e < field(det_status, 0, 5) && e < entries.size(); ++e) {
        if (field(entries[e].flags, 1, 1)) {
            bench.result.count_check();
            if (claimed >= 0 || field(entries[e].flags, 4, 3) != unsigned(lane)) {
                bench.result.fail("entry %u: DET_FLAGS 0x%08x", e, entries[e].flags);
            }
            claimed = int(e);
        }
    }
    bench.result.count_check();
    if (claimed < 0) {
        bench.result.fail("no entry claimed by lane %d in CAPTURE", lane);
        return -1;
    }
    width = entries[claimed].width;
    const unsigned want = dcode_for(width);
    const uint32_t now = bench.read(lane_addr(lane, kStatus));
    std::printf("  lane %d claims entry %d: centre %d width %u, DCODE %u, rule gives %u\n", lane, claimed,
                entries[claimed].centre, width, dcode_of(now), want);
    bench.result.count_check();
    if (dcode_of(now) != want) {
        bench.result.fail("DCODE %u for a claimed width of %u bins, expected %u", dcode_of(now), width, want);
    }
    std::vector<int> matched;
    match_carriers(bench, truth, entries, field(det_status, 0, 5), matched);
    return claimed;
}

// what an acquisition through tkd_top gave, kept for a comparison with the whole-block model
struct Acquisition {
    bool run = false;
    long run_cycle = -1;
    uint32_t status = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    int claimed_centre = 0;
    unsigned claimed_width = 0;
    unsigned retries = 0;
};

// a lane under test with its ring and the states it went through
struct LaneRun {
    LaneSetup setup;
    RingHost* ring = nullptr;
    StateTrace trace;
};

inline void service(TopBench& bench, const std::vector<LaneRun*>& lanes) {
    for (LaneRun* run : lanes) {
        serve_lane(bench, run->setup.lane, *run->ring, run->setup.buffers, run->setup.buffer_len, run->trace);
    }
}

// polls until the target lane reaches RUN, keeping the other lanes' rings served
inline Acquisition acquire(TopBench& bench, const std::vector<LaneRun*>& lanes, LaneRun& target, const Truth& truth,
                           long limit) {
    Acquisition result;
    const int lane = target.setup.lane;
    const long start = bench.cycle;
    bool claim_checked = !target.setup.automatic;
    auto in_run = [&] {
        const int state = target.trace.last();
        if (state == kCapture && !claim_checked) {
            claim_checked = true;
            const int entry = check_claim(bench, truth, lane, result.claimed_width);
            if (entry >= 0) result.claimed_centre = int(field(bench.read(uint16_t(0x400 + 0x10 * entry)), 0, 12) << 20) >> 20;
        }
        if (state != kRun) return false;
        result.run = true;
        result.run_cycle = bench.cycle;
        result.status = target.trace.status;
        result.rate = bench.read(lane_addr(lane, kRate));
        result.offset = bench.read(lane_addr(lane, kOffset));
        return true;
    };

    // no progress measure, so the limit counts from the start
    serve_until(bench, [&] { service(bench, lanes); }, in_run, [] { return size_t(0); }, limit);
    result.retries = bench.read(lane_addr(lane, kCntRetry));
    bench.result.count_check();
    if (!result.run) bench.result.fail("lane %d not in RUN %ld cycles after its commit", lane, bench.cycle - start);
    return result;
}

// class by the default tree (tkd_cum, Decision tree), LOCK (Interface, Lane registers), RATE against the carrier
inline void check_run(TopBench& bench, const Acquisition& acq, const Carrier& carrier, unsigned cls, double tolerance) {
    if (!acq.run) return;
    const unsigned dcode = dcode_of(acq.status);
    const double want = rate_word(carrier.symbol_rate, dcode);
    std::printf("  RUN at cycle %ld: class %u dcode %u, RATE 0x%08x against 0x%08x (%.2e relative), OFFSET 0x%08x, "
                "%u retries\n", acq.run_cycle, class_of(acq.status), dcode, acq.rate, uint32_t(want),
                (acq.rate - want) / want, acq.offset, acq.retries);
    bench.result.count_check();
    if (class_of(acq.status) != cls) bench.result.fail("class %u in RUN, expected %u", class_of(acq.status), cls);
    bench.result.check(field(acq.status, 8, 1) == 1, "STATUS.LOCK in RUN");
    bench.result.count_check();
    if (std::fabs(acq.rate - want) > tolerance * want) {
        bench.result.fail("RATE 0x%08x, expected 0x%08x within %.1e", acq.rate, uint32_t(want), tolerance);
    }
}

// records of the lane's epoch in RUN
struct RecordTally {
    long acquisition = 0;
    long demodulated = 0;
    long reclass = 0;
    uint64_t symbols = 0;
};

inline RecordTally tally_records(TopBench& bench, const RingHost& ring, const Acquisition& acq, unsigned cls,
                                 std::size_t from = 0) {
    RecordTally tally;
    const unsigned epoch = epoch_of(acq.status);
    for (std::size_t k = from; k < ring.record_log.size(); ++k) {
        const Record& r = ring.record_log[k];
        if (r.epoch != epoch) continue;
        bench.result.count_check();
        if (r.dcode != dcode_of(acq.status) || r.rate != acq.rate) {
            bench.result.fail("record burst %u: DCODE %u RATE 0x%08x, in force %u and 0x%08x", r.burst, r.dcode, r.rate,
                              dcode_of(acq.status), acq.rate);
        }
        if (r.acquisition) {
            ++tally.acquisition;
            continue;
        }
        ++tally.demodulated;
        tally.symbols += r.symbol_count;
        tally.reclass += r.reclass;
        bench.result.count_check();
        if (r.cls != cls || r.reject || r.error) {
            bench.result.fail("record burst %u: CLASS %u REJECT %d ERROR %d, expected class %u", r.burst, r.cls, r.reject,
                              r.error, cls);
        }
    }
    return tally;
}

}  // namespace tkd
