#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "top_lanes.h"

namespace tkd {

// kinds sent by dv/checkers/tkd_lane_traffic_chk.sv
enum TrafficKind {
    kCycStart = 1,
    kCycEnd = 2,
    kCumStart = 3,
    kCumEnd = 4,
    kCaptureDone = 5,
    kRestartCmd = 6,
    kReplayOn = 7,
    kReplayOff = 8,
    kCalWrite = 9,
    kEpochFirst = 10,
    kEpochSpan = 11,
    kOrderError = 12,
    kOverflowPulse = 13,
    kRingCmd = 14,
    kBoundaryLock = 15,
    kBoundaryCmd = 16,
};

struct TrafficEvent {
    long cycle;
    int kind;
    int lane;
    uint32_t a;
    uint32_t b;
    uint32_t c;
};

struct TrafficLog;

// the checker calls into the log of the bench that is running
inline TrafficLog*& active_traffic() {
    static TrafficLog* log = nullptr;
    return log;
}

struct TrafficLog {
    const TopBench* bench = nullptr;
    std::vector<TrafficEvent> events;

    std::vector<TrafficEvent> of(int kind, int lane = -1) const {
        std::vector<TrafficEvent> out;
        for (const TrafficEvent& e : events) {
            if (e.kind == kind && (lane < 0 || e.lane == lane)) out.push_back(e);
        }
        return out;
    }

    ~TrafficLog() {
        if (active_traffic() == this) active_traffic() = nullptr;
    }
};

// a second bench in the same process, in its own context and started from the rng state of the first,
// for runs that are compared
struct SecondRun {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<TopBench> bench;
    TrafficLog traffic;

    SecondRun(TopBench& first, const std::mt19937_64& initial, long watchdog) : context(new VerilatedContext) {
        context->randReset(first.context->randReset());
        context->randSeed(first.context->randSeed());
        context->fatalOnError(false);
        bench.reset(new TopBench(context.get(), first.result, 0, watchdog));
        bench->rng = initial;
        traffic.bench = bench.get();
        active_traffic() = &traffic;
    }

    // assertions of the second model count against the test like those of the first
    void finish(TopBench& first) {
        first.result.count_check();
        if (context->errorCount()) first.result.fail("%d assertion failures in the second run", context->errorCount());
    }
};

inline void watch(TopBench& bench, TrafficLog& traffic) {
    traffic.bench = &bench;
    active_traffic() = &traffic;
}

// anchor distance A in lane samples (Microarchitecture, Anchor and quota)
inline uint32_t anchor_distance(unsigned clen, unsigned dcode, uint32_t budget, uint32_t spacing) {
    const uint64_t d = 4u << dcode;
    return (2048u << clen) + uint32_t((8ull * budget + spacing + d - 1) / d);
}

// retry spacing R in lane samples (tkd_sch, Retry timing)
inline uint32_t retry_spacing(uint32_t period, unsigned weight, unsigned dcode) {
    const uint64_t rw = 65536 / weight;
    return uint32_t((uint64_t(period) * rw) >> (18 + dcode));
}

// calendar rebuilt from the entry writes, judged once it has been quiet for a period
struct CalendarView {
    long cycle = 0;
    std::array<int, 64> owner{};
};

inline std::vector<CalendarView> calendar_views(const TrafficLog& traffic, long end_cycle) {
    std::vector<CalendarView> views;
    CalendarView now;
    now.owner.fill(-1);
    const std::vector<TrafficEvent> writes = traffic.of(kCalWrite);
    for (std::size_t k = 0; k < writes.size(); ++k) {
        const TrafficEvent& e = writes[k];
        now.owner[e.a & 63] = e.b ? e.lane : -1;
        const long next = k + 1 < writes.size() ? writes[k + 1].cycle : end_cycle;
        if (next - e.cycle > 64) {
            now.cycle = e.cycle;
            views.push_back(now);
        }
    }
    return views;
}

inline std::vector<int> slots_of(const CalendarView& view, int lane) {
    std::vector<int> slots;
    for (int s = 0; s < 64; ++s) {
        if (view.owner[s] == lane) slots.push_back(s);
    }
    return slots;
}

// the slots form the residue class r modulo 64 / n
inline bool residue_class(const std::vector<int>& slots, int& residue, int& modulus) {
    if (slots.empty()) return false;
    modulus = 64 / int(slots.size());
    residue = slots[0];
    if (modulus * int(slots.size()) != 64 || residue >= modulus) return false;
    for (std::size_t k = 0; k < slots.size(); ++k) {
        if (slots[k] != residue + int(k) * modulus) return false;
    }
    return true;
}

// every quiet calendar: each holder's slots are one class of max(1, 64 / D) slots, at most 56 reserved
inline void check_calendar(TopBench& bench, const TrafficLog& traffic, const std::array<int, 8>& dcode) {
    long views_checked = 0;
    for (const CalendarView& view : calendar_views(traffic, bench.cycle)) {
        int total = 0;
        for (int lane = 0; lane < 8; ++lane) {
            const std::vector<int> slots = slots_of(view, lane);
            total += int(slots.size());
            if (slots.empty()) continue;
            int residue = 0;
            int modulus = 0;
            const int want = dcode[lane] < 0 ? -1 : std::max(1, 64 / (4 << dcode[lane]));
            bench.result.count_check();
            if (!residue_class(slots, residue, modulus) || (want > 0 && int(slots.size()) != want)) {
                bench.result.fail("cycle %ld: lane %d holds %zu slots from %d, not a class of %d", view.cycle, lane,
                                  slots.size(), slots[0], want);
            }
        }
        bench.result.count_check();
        if (total > 56) bench.result.fail("cycle %ld: %d slots reserved", view.cycle, total);
        ++views_checked;
    }
    std::printf("  calendar: %ld settled maps checked\n", views_checked);
}

// output of a lane as software sees it: records and the data of every completed data buffer, in ring order
struct LaneOutput {
    std::vector<Record> records;
    std::vector<uint8_t> data;
    std::vector<std::size_t> record_at;
};

inline LaneOutput lane_output(const TopBench& bench, const RingHost& ring) {
    LaneOutput out;
    out.records = ring.record_log;
    for (const Completion& c : ring.completion_log) {
        if (c.record || c.error) continue;
        for (uint32_t offset = 0; offset < c.bytes; offset += 16) {
            const Beat beat = bench.memory.line(c.addr + offset);
            for (int k = 0; k < 4; ++k) {
                for (int byte = 0; byte < 4; ++byte) out.data.push_back(uint8_t(beat[k] >> (8 * byte)));
            }
        }
    }
    return out;
}

// names of the fields in which two records differ
inline std::string record_difference(const Record& x, const Record& y) {
    std::string out;
    auto note = [&out](bool differs, const char* name, long long a, long long b) {
        if (!differs) return;
        char text[96];
        std::snprintf(text, sizeof(text), " %s %lld/%lld", name, a, b);
        out += text;
    };
    note(x.timestamp != y.timestamp, "TIMESTAMP", (long long)x.timestamp, (long long)y.timestamp);
    note(x.first_seq != y.first_seq, "FIRST_SEQ", x.first_seq, y.first_seq);
    note(x.sample_count != y.sample_count, "SAMPLE_COUNT", x.sample_count, y.sample_count);
    note(x.first_symbol != y.first_symbol, "FIRST_SYMBOL", x.first_symbol, y.first_symbol);
    note(x.symbol_count != y.symbol_count, "SYMBOL_COUNT", x.symbol_count, y.symbol_count);
    note(x.first_drop != y.first_drop, "FIRST_DROP", x.first_drop, y.first_drop);
    note(x.drop_count != y.drop_count, "DROP_COUNT", x.drop_count, y.drop_count);
    note(x.rate != y.rate, "RATE", x.rate, y.rate);
    note(x.offset != y.offset, "OFFSET", x.offset, y.offset);
    note(x.snr != y.snr, "SNR", x.snr, y.snr);
    note(x.burst != y.burst, "BURST", x.burst, y.burst);
    note(x.burst_count != y.burst_count, "BURST_COUNT", x.burst_count, y.burst_count);
    note(x.snr_low != y.snr_low, "SNR_LOW", x.snr_low, y.snr_low);
    note(x.reclass != y.reclass, "RECLASS", x.reclass, y.reclass);
    note(x.short_window != y.short_window, "SHORT", x.short_window, y.short_window);
    note(x.truncated != y.truncated, "TRUNCATED", x.truncated, y.truncated);
    note(x.error != y.error, "ERROR", x.error, y.error);
    note(x.acquisition != y.acquisition, "ACQUISITION", x.acquisition, y.acquisition);
    note(x.reject != y.reject, "REJECT", x.reject, y.reject);
    note(x.merged != y.merged, "MERGED", x.merged, y.merged);
    note(x.epoch != y.epoch, "EPOCH", x.epoch, y.epoch);
    note(x.cls != y.cls, "CLASS", x.cls, y.cls);
    note(x.lane != y.lane, "LANE", x.lane, y.lane);
    note(x.dcode != y.dcode, "DCODE", x.dcode, y.dcode);
    return out;
}

inline bool same_record(const Record& x, const Record& y) {
    return x.timestamp == y.timestamp && x.first_seq == y.first_seq && x.sample_count == y.sample_count &&
           x.first_symbol == y.first_symbol && x.symbol_count == y.symbol_count && x.first_drop == y.first_drop &&
           x.drop_count == y.drop_count && x.rate == y.rate && x.offset == y.offset && x.snr == y.snr &&
           x.burst == y.burst && x.burst_count == y.burst_count && x.snr_low == y.snr_low && x.reclass == y.reclass &&
           x.short_window == y.short_window && x.truncated == y.truncated && x.error == y.error &&
           x.acquisition == y.acquisition && x.reject == y.reject && x.merged == y.merged && x.epoch == y.epoch &&
           x.cls == y.cls && x.lane == y.lane && x.dcode == y.dcode;
}

// the shorter output must be a prefix of the longer one. Returns the records compared.
inline std::size_t compare_outputs(TopBench& bench, int lane, const LaneOutput& x, const LaneOutput& y, const char* what) {
    const std::size_t records = std::min(x.records.size(), y.records.size());
    for (std::size_t k = 0; k < records; ++k) {
        bench.result.count_check();
        if (!same_record(x.records[k], y.records[k])) {
            bench.result.fail("lane %d %s: record %zu (burst %u epoch %u) differs:%s", lane, what, k, x.records[k].burst,
                              x.records[k].epoch, record_difference(x.records[k], y.records[k]).c_str());
            break;
        }
    }
    const std::size_t bytes = std::min(x.data.size(), y.data.size());
    bench.result.count_check();
    for (std::size_t k = 0; k < bytes; ++k) {
        if (x.data[k] != y.data[k]) {
            bench.result.fail("lane %d %s: LLR data differs at byte %zu of %zu", lane, what, k, bytes);
            break;
        }
    }
    std::printf("  lane %d %s: %zu of %zu and %zu records, %zu of %zu and %zu LLR bytes compared\n", lane, what, records,
                x.records.size(), y.records.size(), bytes, x.data.size(), y.data.size());
    return records;
}

// sample order and ownership, run by every share, calendar and stress test
struct InvariantOptions {
    std::array<bool, 8> one_tuning{};
    // RING.BASE | QUOTA << 8 as committed, or -1 where not checked
    std::array<int, 8> capture_ring{-1, -1, -1, -1, -1, -1, -1, -1};
    std::array<bool, 8> cut{};
};

inline void check_invariants(TopBench& bench, const TrafficLog& traffic, const std::vector<RingHost*>& rings,
                             const InvariantOptions& options) {
    const std::vector<TrafficEvent> order_errors = traffic.of(kOrderError);
    bench.result.count_check();
    for (std::size_t k = 0; k < order_errors.size() && k < 5; ++k) {
        bench.result.fail("cycle %ld: lane %d demod sample %u, expected %u", order_errors[k].cycle, order_errors[k].lane,
                          order_errors[k].a, order_errors[k].b);
    }

    long spans_checked = 0;
    long anchors_checked = 0;
    for (RingHost* ring : rings) {
        const int lane = int(ring->lane());
        const std::vector<Record>& log = ring->record_log;
        for (std::size_t k = 1; k < log.size(); ++k) {
            const Record& p = log[k - 1];
            const Record& r = log[k];
            bench.result.count_check();
            if (r.epoch == p.epoch && r.first_seq != p.first_seq + p.sample_count) {
                bench.result.fail("lane %d: record %zu FIRST_SEQ %u after %u + %u in epoch %u", lane, k, r.first_seq,
                                  p.first_seq, p.sample_count, r.epoch);
            }
            if (r.epoch != p.epoch && options.one_tuning[lane] && r.first_seq < p.first_seq + p.sample_count) {
                bench.result.fail("lane %d: epoch %u starts at %u, inside the previous burst %u + %u", lane, r.epoch,
                                  r.first_seq, p.first_seq, p.sample_count);
            }
        }

        // the first demod sample of an epoch is the anchor of the RESTART that opened it
        const std::vector<TrafficEvent> restarts = traffic.of(kRestartCmd, lane);
        for (const TrafficEvent& first : traffic.of(kEpochFirst, lane)) {
            const TrafficEvent* opened = nullptr;
            for (const TrafficEvent& restart : restarts) {
                if (restart.cycle < first.cycle && restart.c == first.b) opened = &restart;
            }
            bench.result.count_check();
            if (!opened) {
                bench.result.fail("lane %d: demod samples of epoch %u from %u without a RESTART", lane, first.b, first.a);
            } else if (opened->b != first.a) {
                bench.result.fail("lane %d: epoch %u delivered from %u, anchor %u", lane, first.b, first.a, opened->b);
            }
            ++anchors_checked;
        }

        // a closed epoch delivered up to the end of its last record. An AXI error or a lane reset discards
        // the lane's record store (tkd_dma, Errors and lane reset), so there the records may end earlier.
        for (const TrafficEvent& span : traffic.of(kEpochSpan, lane)) {
            bool found = false;
            uint32_t end = 0;
            for (const Record& r : log) {
                if (r.epoch != span.c || r.first_seq > span.a + span.b || r.first_seq + r.sample_count < span.a) continue;
                found = true;
                end = std::max(end, r.first_seq + r.sample_count);
            }
            if (!found) continue;
            bench.result.count_check();
            if (end != span.a + span.b && !(options.cut[lane] && end < span.a + span.b)) {
                bench.result.fail("lane %d epoch %u: samples %u to %u delivered, its records end at %u", lane, span.c,
                                  span.a, span.a + span.b, end);
            }
            ++spans_checked;
        }
    }

    // capture rings that tkd_cap accepted are the committed ones, which do not overlap. tkd_cap_chk holds
    // every SRAM access of a lane inside its ring.
    long rings_checked = 0;
    std::array<int, 8> accepted{};
    for (const TrafficEvent& e : traffic.of(kRingCmd)) {
        if (!e.c) continue;
        ++rings_checked;
        ++accepted[e.lane];
        bench.result.count_check();
        const int want = options.capture_ring[e.lane];
        if (want >= 0 && int(e.a | (e.b << 8)) != want) {
            bench.result.fail("cycle %ld: lane %d capture ring base %u quota %u, committed 0x%x", e.cycle, e.lane, e.a,
                              e.b, want);
        }
    }
    std::array<uint32_t, 8> held{};
    for (int lane = 0; lane < 8; ++lane) {
        if (options.capture_ring[lane] < 0) continue;
        bench.result.count_check();
        if (!accepted[lane]) bench.result.fail("lane %d: no capture ring accepted by tkd_cap", lane);
        const uint32_t base = uint32_t(options.capture_ring[lane]) & 0x1F;
        const uint32_t quota = uint32_t(options.capture_ring[lane]) >> 8;
        held[lane] = uint32_t(((1ull << quota) - 1) << base);
        for (int other = 0; other < lane; ++other) {
            bench.result.count_check();
            if (held[lane] & held[other]) bench.result.fail("lanes %d and %d committed overlapping capture rings", other, lane);
        }
    }

    // ownership of every transfer by ID
    long transfers = 0;
    for (const AxiWrite& write : bench.memory.write_log) {
        int owner = -1;
        for (RingHost* ring : rings) {
            if (ring->in_ring(write.addr) || ring->buffer_of(write.addr) != ~0ull) owner = int(ring->lane());
        }
        ++transfers;
        if (owner != int(write.id)) {
            bench.result.fail("write 0x%llx with ID %u lies in lane %d's ring or buffers", (unsigned long long)write.addr,
                              write.id, owner);
        }
    }
    for (const AxiRead& read : bench.memory.read_log) {
        int owner = -1;
        for (RingHost* ring : rings) {
            if (ring->in_ring(read.addr)) owner = int(ring->lane());
        }
        ++transfers;
        if (owner != int(read.id)) {
            bench.result.fail("fetch 0x%llx with ID %u lies in lane %d's ring", (unsigned long long)read.addr, read.id, owner);
        }
    }
    bench.result.count_check();
    std::printf("  invariants: %zu order errors, %ld epochs started at their anchor, %ld closed epochs against their "
                "records, %ld capture rings accepted as committed, %ld transfers owned by their ID\n",
                order_errors.size(), anchors_checked, spans_checked, rings_checked, transfers);
}

// lanes of the share, calendar and stress tests
constexpr uint16_t kWeight = 0x010;
constexpr uint16_t kCntOverflow = 0x0A0;
constexpr uint16_t kCntRefuse = 0x0AC;
constexpr uint16_t kSchCycBudget = 0x088;
constexpr uint16_t kSchBackoff = 0x090;
constexpr uint16_t kSchRetry = 0x098;
constexpr uint16_t kSchMaxBurst = 0x0A0;

struct FixedLane {
    int lane;
    bool carrier;
    double offset_hz;
    unsigned bandwidth;
    unsigned weight;
};

inline int committed_ring(int lane) { return 4 * lane | 4 << 8; }

inline LaneSetup fixed_setup(const FixedLane& spec, unsigned log2_size, uint32_t buffer_len) {
    LaneSetup setup;
    setup.lane = spec.lane;
    setup.automatic = false;
    setup.offset_hz = spec.offset_hz;
    setup.bandwidth = spec.bandwidth;
    setup.ring_base = 4 * unsigned(spec.lane);
    setup.quota = 4;
    setup.descriptors = 0x0040000000ull + 0x01000000ull * unsigned(spec.lane);
    setup.buffers = 0x0080000000ull + 0x04000000ull * unsigned(spec.lane);
    setup.log2_size = log2_size;
    setup.buffer_len = buffer_len;
    return setup;
}

// shadow bank of a fixed lane with its weight, ENABLE as given
inline void write_fixed(TopBench& bench, const LaneSetup& setup, unsigned weight, bool enable) {
    const int lane = setup.lane;
    bench.program(lane_addr(lane, kEventEnable), 0x3FF);
    bench.program(lane_addr(lane, kWeight), 0x100 | weight);
    bench.program(lane_addr(lane, kCentre), uint32_t(int64_t(std::llround(setup.offset_hz / kFs * 4294967296.0))));
    bench.program(lane_addr(lane, kBandwidth), setup.bandwidth);
    bench.program(lane_addr(lane, kRing), setup.ring_base | (setup.quota << 8));
    bench.program(lane_addr(lane, kMode), enable ? 0x1 : 0x0);
}

// every decision goes to the QPSK leaf, so that a lane holds its slots whatever the classifier makes of a block
inline void program_qpsk_tree(TopBench& bench) {
    bench.program(0x280, (leaf(kQpsk) << 26) | (leaf(kQpsk) << 20));
    bench.program(0x0C0, 0x1);
}

inline void start_stream(TopBench& bench, const Scenario& scenario) {
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 1.0;
    bench.adc.running = true;
}

inline void refill_all(TopBench& bench, std::vector<LaneRun>& runs) {
    for (LaneRun& run : runs) {
        if (run.ring) refill(bench, *run.ring, run.setup);
    }
}

inline uint32_t status_of(TopBench& bench, int lane) { return bench.read(lane_addr(lane, kStatus)); }

inline bool admitted(uint32_t status) { return field(status, 10, 1) != 0; }

inline LaneRun& add_lane(TopBench& bench, std::vector<LaneRun>& runs, int lane, double offset_hz, unsigned width,
                         bool enable = true, unsigned log2_size = 7, uint32_t buffer_len = 1024) {
    LaneRun& lr = runs[lane];
    lr.setup = fixed_setup({lane, true, offset_hz, width, 1}, log2_size, buffer_len);
    lr.ring = &enable_ring(bench, lane, lr.setup.descriptors, lr.setup.log2_size, (1u << log2_size) - 1,
                           lr.setup.buffers, lr.setup.buffer_len);
    write_fixed(bench, lr.setup, 1, enable);
    return lr;
}

inline void disable_lane(TopBench& bench, int lane) {
    bench.program(lane_addr(lane, kMode), 0x0);
    bench.program(lane_addr(lane, kCtrl), 0x1);
}

// polls STATUS of the listed lanes and refills every ring until pred holds
template <class Pred>
inline bool pump_until(TopBench& bench, std::vector<LaneRun>& runs, const std::vector<int>& lanes, Pred pred,
                       long limit, const char* what) {
    const long start = bench.cycle;
    while (bench.alive()) {
        refill_all(bench, runs);
        for (int lane : lanes) runs[lane].trace.note(bench, lane, status_of(bench, lane));
        if (pred()) return true;
        if (bench.cycle - start > limit) {
            bench.result.fail("%s not reached within %ld cycles", what, limit);
            return false;
        }
        bench.ticks(2048);
    }
    return false;
}

inline void pump_for(TopBench& bench, std::vector<LaneRun>& runs, long cycles) {
    const long end = bench.cycle + cycles;
    while (bench.alive() && bench.cycle < end) {
        refill_all(bench, runs);
        bench.ticks(std::min(2048L, end - bench.cycle));
    }
}

// SCH_HANDOVER.THRESHOLD at its reset value
constexpr uint32_t kHandover = 32;

// every replay episode ends within the bound that the spare slots give: at least 8 unreserved slots per
// period of 64 cycles (Microarchitecture, Calendar admission), shared by the lanes in replay at once,
// while the lane's own slots keep pace with its input
inline void check_replay(TopBench& bench, const TrafficLog& traffic) {
    // replay intervals per lane, from each rise to the next fall
    std::array<std::vector<std::pair<long, long>>, 8> intervals;
    std::array<long, 8> rose;
    rose.fill(-1);
    for (const TrafficEvent& e : traffic.events) {
        if (e.kind == kReplayOn) rose[e.lane] = e.cycle;
        if (e.kind == kReplayOff && rose[e.lane] >= 0) {
            intervals[e.lane].push_back({rose[e.lane], e.cycle});
            rose[e.lane] = -1;
        }
    }
    for (int lane = 0; lane < 8; ++lane) {
        if (rose[lane] >= 0) intervals[lane].push_back({rose[lane], 1L << 60});
    }

    long worst = -1;
    long worst_bound = 0;
    long worst_backlog = 0;
    long episodes = 0;
    long least_margin = 1L << 60;
    long margin_took = 0;
    long margin_bound = 0;
    int margin_sharing = 0;
    for (const TrafficEvent& off : traffic.of(kReplayOff)) {
        const long peak_cycle = off.cycle - long(off.b);
        // lanes in replay at some point of [peak, off]
        int sharing = 0;
        for (int lane = 0; lane < 8; ++lane) {
            const auto& list = intervals[lane];
            auto it = std::lower_bound(list.begin(), list.end(), std::make_pair(peak_cycle, -1L),
                                       [](const std::pair<long, long>& x, const std::pair<long, long>& y) {
                                           return x.second < y.first;
                                       });
            sharing += it != list.end() && it->first <= off.cycle;
        }
        sharing = std::max(sharing, 1);
        const long excess = long(off.a) > long(kHandover) ? long(off.a) - long(kHandover) : 0;
        const long bound = 64 * ((sharing * excess + 7) / 8) + 128;
        const long took = long(off.b);
        ++episodes;
        bench.result.count_check();
        if (took > bound) {
            bench.result.fail("lane %d: replay from a backlog of %u took %ld cycles to hand over, bound %ld (%d lanes in "
                              "replay)", off.lane, off.a, took, bound, sharing);
        }
        if (took > worst) {
            worst = took;
            worst_bound = bound;
            worst_backlog = long(off.a);
        }
        if (bound - took < least_margin) {
            least_margin = bound - took;
            margin_took = took;
            margin_bound = bound;
            margin_sharing = sharing;
        }
    }
    std::printf("  replay: %ld episodes handed over to live, longest %ld cycles from a peak backlog of %ld samples "
                "against a bound of %ld\n", episodes, worst, worst_backlog, worst_bound);
    if (episodes) {
        std::printf("  replay: least margin %ld cycles (%ld against %ld, k = %d)\n", least_margin, margin_took,
                    margin_bound, margin_sharing);
    }
    bench.result.check(episodes > 0, "replay episodes seen");
}

// settings of the calendar and stress tests as the block model takes them
inline tkd_block::GlobalSettings calendar_settings(uint32_t cyc_budget, uint32_t max_burst) {
    tkd_block::GlobalSettings settings;
    settings.cyc_budget = cyc_budget;
    settings.retry_period = 0x20000;
    settings.max_burst = max_burst;
    settings.tree[1][0] = (leaf(kQpsk) << 26) | (leaf(kQpsk) << 20);
    settings.tree_select = 1;
    return settings;
}

// one lane against the one-lane block model from its fixed tuning, records and LLR bytes in order. T0 is
// taken from the first record, as in the use-case-1 tests. Returns the records compared.
inline std::size_t compare_with_model(TopBench& bench, const Scenario& scenario,
                                      const tkd_block::GlobalSettings& settings, const LaneSetup& setup,
                                      unsigned weight, const RingHost& ring) {
    const int lane = setup.lane;
    bench.result.count_check();
    if (ring.record_log.empty()) {
        bench.result.fail("lane %d: no record to compare with the model", lane);
        return 0;
    }
    bench.result.count_check();
    if (bench.adc.position % scenario.stream.size() != bench.adc.beats_since_reset % scenario.stream.size()) {
        bench.result.fail("stream position %zu is not beat %llu of the stream", bench.adc.position,
                          (unsigned long long)bench.adc.beats_since_reset);
    }
    const Record& first = ring.record_log[0];
    const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = false;
    bank.centre = uint32_t(int64_t(std::llround(setup.offset_hz / kFs * 4294967296.0)));
    bank.bandwidth = setup.bandwidth;
    bank.weight_lane = weight;
    const tkd_block::Tuning tuning = tkd_block::tune_fixed(bank, 0);
    const tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::LaneModel model(unsigned(lane), settings);
    model.tune(bank, tuning, t0);
    model.run(adc, bench.adc.beats_since_reset);

    const std::vector<tkd_block::Burst>& want = model.bursts();
    const std::vector<Record>& seen = ring.record_log;
    bench.result.count_check();
    if (want.size() < seen.size()) {
        bench.result.fail("lane %d: %zu records written, the model closes %zu", lane, seen.size(), want.size());
    }
    const std::size_t records = std::min(want.size(), seen.size());
    std::vector<uint8_t> want_bytes;
    long unknown_rate = 0;
    for (std::size_t k = 0; k < records; ++k) {
        const tkd_block::BurstRecord& w = want[k].record;
        const Record& r = seen[k];
        // the model writes the analysis RATE and OFFSET into the record of an attempt whose rate is unknown.
        // tkd_sch takes them only from an OK result (tkd_sch, Rate, bank and slot allocation), so before any
        // known rate of the tuning the record carries 0 for both, which is what is expected here.
        bool known_before = false;
        bool this_unknown = false;
        for (const tkd_block::Attempt& attempt : model.attempts()) {
            if (attempt.epoch == w.epoch && attempt.capture_start == w.first_seq) {
                this_unknown = !attempt.rate_known;
                break;
            }
            known_before |= attempt.rate_known;
        }
        Record model_record = r;
        model_record.timestamp = w.timestamp;
        model_record.first_seq = w.first_seq;
        model_record.sample_count = w.sample_count;
        model_record.first_symbol = w.first_symbol;
        model_record.symbol_count = w.symbol_count;
        model_record.first_drop = w.first_drop;
        model_record.drop_count = w.drop_count;
        model_record.rate = w.rate;
        model_record.offset = w.offset;
        model_record.snr = w.snr;
        model_record.burst = w.burst;
        model_record.burst_count = w.burst_count;
        model_record.snr_low = w.snr_low;
        model_record.reclass = w.reclass;
        model_record.short_window = w.short_window;
        model_record.truncated = w.truncated;
        model_record.error = w.error;
        model_record.acquisition = w.acquisition;
        model_record.reject = w.reject;
        model_record.merged = w.merged;
        model_record.epoch = w.epoch;
        model_record.cls = w.cls;
        model_record.lane = w.lane;
        model_record.dcode = w.dcode;
        if (w.acquisition && this_unknown && !known_before) {
            model_record.rate = 0;
            model_record.offset = 0;
            ++unknown_rate;
        }
        bench.result.count_check();
        if (!same_record(r, model_record)) {
            bench.result.fail("lane %d record %zu (burst %u epoch %u) differs from the model, RTL/model:%s", lane, k,
                              r.burst, r.epoch, record_difference(r, model_record).c_str());
            break;
        }
        want_bytes.insert(want_bytes.end(), want[k].llr_bytes.begin(), want[k].llr_bytes.end());
    }
    const LaneOutput out = lane_output(bench, ring);
    const std::size_t bytes = std::min(want_bytes.size(), out.data.size());
    bench.result.count_check();
    for (std::size_t k = 0; k < bytes; ++k) {
        if (want_bytes[k] != out.data[k]) {
            bench.result.fail("lane %d: LLR byte %zu differs from the model", lane, k);
            break;
        }
    }
    std::printf("  lane %d against the one-lane model: %zu of %zu records (model %zu), %zu LLR bytes, %ld records of "
                "unknown-rate attempts taken with RATE and OFFSET 0\n", lane, records, seen.size(), want.size(), bytes,
                unknown_rate);
    return records;
}

}  // namespace tkd
