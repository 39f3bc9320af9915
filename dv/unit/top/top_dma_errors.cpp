#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "tkd_block_model.h"
#include "top_lanes.h"
#include "top_lock.h"
#include "top_model.h"
#include "top_tests.h"
#include "top_traffic.h"

using namespace tkd;

namespace {

constexpr uint16_t kGain = 0x018;
constexpr uint32_t kCycBudget = 13000;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

// carrier Q of top_stress_axi, QPSK at 12 Msym/s, which a fixed lane of this width takes at D = 8
constexpr double kCarrier = -100e6;
constexpr unsigned kWidth = 137;

struct DmaRun {
    std::vector<LaneRun> runs = std::vector<LaneRun>(8);
    ComparedLane compared;
    // burst length of every AW by address, because the error hook sees only the address
    std::map<uint64_t, unsigned> lengths;
};

void start_run(TopBench& bench, const Scenario& scenario, DmaRun& run, int lane, unsigned log2_size,
               uint32_t buffer_len) {
    bench.reset();
    start_stream(bench, scenario);
    bench.memory.knobs = {0.8, 0.8, 0.8, 0.8, 8, 8};
    auto earlier = bench.memory.on_aw;
    bench.memory.on_aw = [earlier, &run](const AxiWrite& write, const std::deque<AxiWrite>& waiting) {
        if (earlier) earlier(write, waiting);
        run.lengths[write.addr] = write.len + 1;
    };
    program_qpsk_tree(bench);
    bench.program(kSchCycBudget, kCycBudget);
    bench.program(kSchRetry, 0x20000);
    bench.program(kSchMaxBurst, 1);
    LaneRun& added = add_lane(bench, run.runs, lane, kCarrier, kWidth, true, log2_size, buffer_len);
    run.compared.lane = lane;
    run.compared.ring = added.ring;
    run.compared.collector.reset(new BurstCollector(bench, unsigned(lane), added.setup.descriptors, log2_size));
    bench.program(lane_addr(lane, kCtrl), 0x1);
}

unsigned data_records(const RingHost& ring, unsigned epoch) {
    unsigned count = 0;
    for (const Record& r : ring.record_log) count += !r.acquisition && r.epoch == epoch;
    return count;
}

// the lane in RUN with two demodulated records of its epoch written, which is returned
bool streaming(TopBench& bench, DmaRun& run, int lane, long limit, unsigned& epoch) {
    return pump_until(bench, run.runs, {lane}, [&] {
        const uint32_t status = run.runs[lane].trace.status;
        epoch = epoch_of(status);
        return state_of(status) == kRun && data_records(*run.runs[lane].ring, epoch) >= 2;
    }, limit, "two demodulated records in RUN");
}

const Record* last_record(const RingHost& ring, unsigned epoch) {
    const Record* last = nullptr;
    for (const Record& r : ring.record_log) {
        if (r.epoch == epoch) last = &r;
    }
    return last;
}

uint64_t t0_of(const Record& r) { return r.timestamp - uint64_t(4u << r.dcode) * r.first_seq; }

const Completion* completion_at(const RingHost& ring, uint64_t addr) {
    for (const Completion& c : ring.completion_log) {
        if (c.addr == addr) return &c;
    }
    return nullptr;
}

void check_error_reported(TopBench& bench, DmaRun& run, int lane) {
    pump_for(bench, run.runs, 20000);
    bench.expect_read(lane_addr(lane, kCntError), 1, 0xFFFFFFFF, "CNT_ERROR after one error response");
    bench.expect_read(lane_addr(lane, kEvent), kEventError, kEventError, "EVENT.ERROR after the error response");
}

// The B response of a record write of the running epoch is DECERR. A record write is told by its content:
// three beats at the start of a buffer holding a record of this lane and epoch at the lane's rate, with its
// TIMESTAMP on the lane's sample grid.
int test_error_record_buffer(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_stress_axi");
    if (!scenario.loaded) return 1;
    const int lane = 1;
    DmaRun run;
    start_run(bench, scenario, run, lane, 7, 1024);
    RingHost& ring = *run.runs[lane].ring;
    unsigned epoch = 0;
    if (!streaming(bench, run, lane, 900000, epoch)) return 0;
    const Record reference = *last_record(ring, epoch);
    const uint64_t t0 = t0_of(reference);

    Record failed{};
    uint64_t failed_addr = ~0ull;
    long failed_cycle = -1;
    bench.memory.error_hook = [&](bool write, uint64_t addr, unsigned id) {
        if (!write || id != unsigned(lane) || failed_cycle >= 0 || ring.in_ring(addr) || ring.buffer_of(addr) != addr ||
            run.lengths[addr] != 3) {
            return 0;
        }
        Beat beats[3] = {bench.memory.line(addr), bench.memory.line(addr + 16), bench.memory.line(addr + 32)};
        const Record r = parse_record(beats);
        if (r.lane != unsigned(lane) || r.epoch != epoch || r.zero_bits || r.rate != reference.rate ||
            r.dcode != reference.dcode || r.timestamp != t0 + uint64_t(4u << r.dcode) * r.first_seq) {
            return 0;
        }
        failed = r;
        failed_addr = addr;
        failed_cycle = bench.cycle;
        return kRespDecerr;
    };

    const bool answered = pump_until(bench, run.runs, {lane}, [&] { return completion_at(ring, failed_addr) != nullptr; },
                                     400000, "completion of the record buffer answered DECERR");
    bench.result.check(failed_cycle >= 0, "a record write of the lane answered DECERR");
    if (!answered) return 0;

    const Completion& done = *completion_at(ring, failed_addr);
    std::printf("  record of burst %u (epoch %u, lane samples %u + %u) at 0x%" PRIx64 ", DECERR in cycle %ld\n",
                failed.burst, failed.epoch, failed.first_seq, failed.sample_count, failed_addr, failed_cycle);
    std::printf("  its completion: RECORD %d ERROR %d LAST %d TRUNCATED %d BURST %u BYTES %u SEQ %u\n", done.record,
                done.error, done.last, done.truncated, done.burst, done.bytes, done.seq);
    bench.result.check(done.error, "the record buffer answered DECERR completes with ERROR");
    bench.result.check(done.record, "the record buffer completes with RECORD");
    bench.result.check(done.bytes == 48, "BYTES 48, as issued");
    bench.result.check(!done.last && !done.truncated, "LAST and TRUNCATED clear");
    bench.result.check(done.burst == failed.burst, "BURST of the record issued into the buffer");
    check_error_reported(bench, run, lane);
    return 0;
}

// The B response of the data burst that fills a buffer is SLVERR. A maximum burst carries about 21 beats, so
// buffers of 11 beats fill once per burst, two beats into an LLR group, and the buffer is closed as full
// before the response.
int test_error_data_buffer(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_stress_axi");
    if (!scenario.loaded) return 1;
    const int lane = 1;
    const uint32_t length = 176;
    DmaRun run;
    start_run(bench, scenario, run, lane, 7, length);
    RingHost& ring = *run.runs[lane].ring;
    unsigned epoch = 0;
    if (!streaming(bench, run, lane, 900000, epoch)) return 0;

    uint64_t failed_buffer = ~0ull;
    uint64_t failed_addr = 0;
    long failed_cycle = -1;
    bench.memory.error_hook = [&](bool write, uint64_t addr, unsigned id) {
        if (!write || id != unsigned(lane) || failed_cycle >= 0 || ring.in_ring(addr)) return 0;
        const uint64_t buffer = ring.buffer_of(addr);
        if (buffer == ~0ull || addr + 16ull * run.lengths[addr] != buffer + length) return 0;
        failed_buffer = buffer;
        failed_addr = addr;
        failed_cycle = bench.cycle;
        return kRespSlverr;
    };

    const bool answered = pump_until(bench, run.runs, {lane}, [&] { return completion_at(ring, failed_buffer) != nullptr; },
                                     400000, "completion of the data buffer answered SLVERR");
    bench.result.check(failed_cycle >= 0, "the burst that fills a data buffer answered SLVERR");
    if (!answered) return 0;

    // the data belongs to the burst after the record that precedes the buffer in the ring
    const Completion& done = *completion_at(ring, failed_buffer);
    const Completion* before = nullptr;
    for (const Completion& c : ring.completion_log) {
        if (&c == &done) break;
        if (c.record && !c.error) before = &c;
    }
    const Record* previous = nullptr;
    for (const Record& r : ring.record_log) {
        if (before && r.burst == before->burst && r.epoch == epoch) previous = &r;
    }
    std::printf("  buffer 0x%" PRIx64 " filled by the burst at 0x%" PRIx64 " of %u beats, SLVERR in cycle %ld\n",
                failed_buffer, failed_addr, run.lengths[failed_addr], failed_cycle);
    std::printf("  its completion: RECORD %d ERROR %d LAST %d TRUNCATED %d BURST %u BYTES %u SEQ %u\n", done.record,
                done.error, done.last, done.truncated, done.burst, done.bytes, done.seq);
    bench.result.check(done.error, "the data buffer answered SLVERR completes with ERROR");
    bench.result.check(!done.record, "the data buffer completes without RECORD");
    bench.result.check(done.bytes == length, "BYTES equal to LEN, as issued");
    bench.result.check(!done.last && !done.truncated, "LAST and TRUNCATED clear");
    bench.result.check(previous != nullptr, "a record of the epoch before the failed buffer");
    if (previous) {
        const unsigned want = (previous->burst + std::max(1u, previous->burst_count)) & 0xFFFF;
        std::printf("  record before it: burst %u, BURST_COUNT %u\n", previous->burst, previous->burst_count);
        bench.result.check(done.burst == want, "BURST of the data in the buffer");
    }
    check_error_reported(bench, run, lane);
    return 0;
}

// lane samples written into the capture ring by the current beat. Lane sample n leaves tkd_ddc a fixed
// latency after ADC beat T0 + D n + D - 1 (tkd_ddc, Latency), and tkd_cap writes it in the next cycle.
double samples_written(const TopBench& bench, uint64_t t0, unsigned decimation) {
    const double latency = decimation == 4 ? 30 : 41;
    return (double(bench.adc.beats_since_reset) - double(t0) - latency - 1 - (decimation - 1)) / decimation + 1;
}

// the lane in RUN with the first demodulated record of its epoch written
bool decided(TopBench& bench, DmaRun& run, int lane, long limit, unsigned& epoch) {
    return pump_until(bench, run.runs, {lane}, [&] {
        const uint32_t status = run.runs[lane].trace.status;
        epoch = epoch_of(status);
        return state_of(status) == kRun && data_records(*run.runs[lane].ring, epoch) >= 1;
    }, limit, "a demodulated record in RUN");
}

// one commit aimed at a maximum burst boundary
struct Aim {
    unsigned epoch = 0;
    uint64_t t0 = 0;
    uint32_t boundary = 0;
    double sent = -1;
    double written = 0;
    uint32_t lead = 0;
    uint32_t monitor_end = 0;
    uint32_t end = 0;
    bool hit = false;
};

constexpr uint32_t kKindCommit = 0;

// The shadow bank is written by the caller. tkd_sch sends a maximum burst boundary when the read position of the
// lane reaches 64 samples before it, which lies a backlog behind the writer. The commit therefore goes out once
// tkd_cap has accepted the boundary and the writer is aim.lead lane samples before it, or at once if the writer
// is already closer. The tkd_llr monitor of this steady QPSK lane asks for a reclassification at the end of its
// first judged window, 512 symbols after the decision, and tkd_sch places no maximum burst boundary inside the
// block that follows. A retune in that block ends the stream at the next sample to be written, so the aim has to
// lie before that window ends, with room for a closing burst of 64 samples.
bool aimed_commit(TopBench& bench, DmaRun& run, const TrafficLog& traffic, int lane, Aim& aim) {
    const RingHost& ring = *run.runs[lane].ring;
    const Record* last = last_record(ring, aim.epoch);
    const Record* first = nullptr;
    for (const Record& r : ring.record_log) {
        if (r.epoch == aim.epoch && !r.acquisition && !first) first = &r;
    }
    if (!last || !first || !first->symbol_count) return false;
    const unsigned decimation = 4u << last->dcode;
    aim.t0 = t0_of(*last);
    aim.monitor_end = first->first_seq + uint32_t(512.0 * first->sample_count / first->symbol_count);
    aim.boundary = last->first_seq + last->sample_count;
    while (double(aim.boundary - aim.lead) < samples_written(bench, aim.t0, decimation) + 300) aim.boundary += 1024;
    if (aim.boundary + 64 > aim.monitor_end) {
        std::printf("  epoch %u: boundary %u lies past the first judged monitor window, which ends near %u\n",
                    aim.epoch, aim.boundary, aim.monitor_end);
    }

    // BND of the aimed boundary as tkd_cap accepts it
    size_t scanned = traffic.events.size();
    auto accepted = [&] {
        for (; scanned < traffic.events.size(); ++scanned) {
            const TrafficEvent& e = traffic.events[scanned];
            const bool aimed = e.a == aim.boundary || e.a + 1 == aim.boundary;
            if (e.kind == kBoundaryCmd && e.lane == lane && e.c && e.b == kKindCommit && aimed) return true;
        }
        return false;
    };

    // Refills are register writes, so they stop well before the aim point. A boundary not sent by the time the
    // writer is 64 samples past it has been dropped, and the commit then goes out to be judged a miss.
    long refilled = bench.cycle;
    while (bench.alive()) {
        const double written = samples_written(bench, aim.t0, decimation);
        if (aim.sent < 0 && accepted()) aim.sent = written;
        if ((aim.sent >= 0 && written >= double(aim.boundary - aim.lead)) || written > double(aim.boundary + 64)) break;
        if (written < double(aim.boundary - aim.lead - 80) && bench.cycle - refilled > 1024) {
            refill_all(bench, run.runs);
            refilled = bench.cycle;
        }
        bench.tick();
    }
    aim.written = samples_written(bench, aim.t0, decimation);
    bench.program(lane_addr(lane, kCtrl), 0x1);
    return pump_until(bench, run.runs, {lane}, [&] { return !field(bench.read(lane_addr(lane, kCtrl)), 0, 1); }, 200000,
                      "the aimed commit taken");
}

// the closing burst of the epoch starts at the aimed boundary, after a whole maximum burst
void judge(TopBench& bench, const RingHost& ring, Aim& aim, const char* what) {
    const Record* closing = nullptr;
    const Record* before = nullptr;
    for (const Record& r : ring.record_log) {
        if (r.epoch != aim.epoch) continue;
        before = closing;
        closing = &r;
    }
    if (!closing || !before) {
        std::printf("  %s: epoch %u has fewer than two records\n", what, aim.epoch);
        return;
    }
    aim.end = closing->first_seq + closing->sample_count;
    aim.hit = aim.sent >= 0 && before->first_seq + before->sample_count == aim.boundary &&
              closing->first_seq == aim.boundary && closing->sample_count <= 64 && closing->first_drop > 0;
    std::printf("  %s: boundary at %u accepted by tkd_cap at about lane sample %.1f, commit at about %.1f (lead %u); "
                "burst %u ends at %u, closing burst %u covers %u + %u with %u groups; %s\n", what, aim.boundary,
                aim.sent, aim.written, aim.lead, before->burst, before->first_seq + before->sample_count,
                closing->burst, closing->first_seq, closing->sample_count, closing->first_drop,
                aim.hit ? "closing burst after the boundary" : "missed");
}

// every data completion carries the BURST of the record after it in the ring
void check_data_bursts(TopBench& bench, const RingHost& ring) {
    std::vector<const Completion*> waiting;
    long checked = 0;
    long wrong = 0;
    for (const Completion& c : ring.completion_log) {
        if (!c.record) {
            if (!c.error) waiting.push_back(&c);
            continue;
        }
        if (c.error) continue;
        for (const Completion* data : waiting) {
            ++checked;
            bench.result.count_check();
            if (data->burst != c.burst && wrong++ < 8) {
                bench.result.fail("data completion SEQ %u (%u bytes, LAST %d) has BURST %u, its record BURST %u",
                                  data->seq, data->bytes, data->last, data->burst, c.burst);
            }
        }
        waiting.clear();
    }
    std::printf("  %ld data completions against the BURST of their record, %ld differ, %zu without a record\n",
                checked, wrong, waiting.size());
    bench.result.check(waiting.empty(), "every data completion followed by its record");
}

// ends of the old epoch as the model takes them, and the tuning that follows
struct Tuned {
    tkd_block::LaneBank bank;
    uint64_t t0 = 0;
    uint32_t end = 0;
    bool after_off = false;
};

// A lane at D = 8 with SCH_MAX_BURST.LENGTH 1 and buffers of one LLR group. A GAIN retune and then ENABLE 0
// are committed while the second maximum burst boundary after the class decision is pending in tkd_cap, the
// writer at most 36 and 6 lane samples before it, so the stream goes on past the boundary into a closing burst
// of a group or two. Records and LLRs are compared with the block model per burst as the data completions number
// them.
int test_closing_burst_number(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_stress_axi");
    if (!scenario.loaded) return 1;
    const int lane = 0;
    DmaRun run;
    start_run(bench, scenario, run, lane, 8, 48);
    TrafficLog traffic;
    watch(bench, traffic);
    RingHost& ring = *run.runs[lane].ring;

    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = false;
    bank.centre = uint32_t(int64_t(std::llround(kCarrier / kFs * 4294967296.0)));
    bank.bandwidth = kWidth;
    bank.weight_lane = 1;
    std::vector<Tuned> tunings(1, Tuned{bank, 0, 0});
    std::vector<Aim> aims;
    bool gain_hit = false;
    bool disable_hit = false;

    // GAIN retunes first, then ENABLE 0, each tried again after a miss
    for (int attempt = 0; attempt < 6 && bench.alive() && !disable_hit; ++attempt) {
        const bool disable = gain_hit || attempt >= 3;
        unsigned epoch = 0;
        if (!decided(bench, run, lane, 1500000, epoch)) break;
        if (!tunings.back().t0) tunings.back().t0 = t0_of(*last_record(ring, epoch));
        tkd_block::LaneBank next = tunings.back().bank;
        if (disable) {
            next.enable = false;
            bench.program(lane_addr(lane, kMode), 0x0);
        } else {
            next.gain = next.gain == 0x100 ? 0x0C0 : 0x100;
            bench.program(lane_addr(lane, kGain), next.gain);
        }
        Aim aim;
        aim.epoch = epoch;
        aim.lead = disable ? 6 : 36;
        if (!aimed_commit(bench, run, traffic, lane, aim)) break;

        // the closing record is written after the drain, before any record of a later epoch
        if (disable) {
            pump_until(bench, run.runs, {lane}, [&] { return state_of(run.runs[lane].trace.status) == kOff; }, 200000,
                       "the lane off after ENABLE 0");
            pump_for(bench, run.runs, 30000);
        } else {
            pump_until(bench, run.runs, {lane}, [&] { return epoch_of(run.runs[lane].trace.status) != epoch; }, 200000,
                       "a new epoch after the GAIN retune");
            pump_for(bench, run.runs, 30000);
        }
        judge(bench, ring, aim, disable ? "ENABLE 0" : "GAIN retune");
        tunings.back().end = aim.end;
        aims.push_back(aim);
        (disable ? disable_hit : gain_hit) |= aim.hit;
        if (disable && !aim.hit) {
            next.enable = true;
            bench.program(lane_addr(lane, kMode), 0x1);
            bench.program(lane_addr(lane, kCtrl), 0x1);
        }
        if (!disable || !aim.hit) tunings.push_back(Tuned{next, 0, 0, disable});
    }
    std::printf("  %zu aimed commits\n", aims.size());
    bench.result.check(gain_hit, "a GAIN retune committed while a maximum burst boundary is pending");
    bench.result.check(disable_hit, "ENABLE 0 committed while a maximum burst boundary is pending");

    check_data_bursts(bench, ring);

    // the tunings replayed on the lane model, each ended where its closing record ends
    const tkd_block::GlobalSettings settings = calendar_settings(kCycBudget, 1);
    const tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::LaneModel model(unsigned(lane), settings);
    std::vector<tkd_block::Burst> bursts;
    uint64_t last_end = 0;
    for (const Tuned& tuning : tunings) {
        if (!tuning.t0 || !tuning.end) continue;
        if (last_end) {
            model.run(adc, tuning.t0);
            bursts.insert(bursts.end(), model.bursts().begin(), model.bursts().end());
        }

        // ENABLE 0 resets the lane in tkd_cap with the next epoch before OFF, one step more than a retune
        if (tuning.after_off) model.reset();
        model.tune(tuning.bank, tkd_block::tune_fixed(tuning.bank, 0), tuning.t0);
        model.run(adc, tuning.t0 + uint64_t(model.decimation()) * (tuning.end - 64));
        model.end_at(tuning.end, false);
        last_end = tuning.t0 + uint64_t(model.decimation()) * (tuning.end + 4096);
    }
    model.run(adc, last_end);
    bursts.insert(bursts.end(), model.bursts().begin(), model.bursts().end());
    std::vector<unsigned> epochs;
    for (const BurstCollector::Seen& seen : run.compared.collector->bursts) {
        if (std::find(epochs.begin(), epochs.end(), seen.record.epoch) == epochs.end()) epochs.push_back(seen.record.epoch);
    }
    unsigned mismatched = 0;
    std::size_t compared = 0;
    for (unsigned epoch : epochs) {
        bool ended = false;
        for (const Aim& aim : aims) ended |= aim.epoch == epoch;
        if (!ended) continue;
        mismatched += compare_lane(bench, "top_dma_closing_burst_number", run.compared, 0, bursts, epoch);
        ++compared;
    }
    std::printf("  %zu of %zu epochs compared with the model, %u records differ\n", compared, epochs.size(),
                mismatched);
    bench.result.check(compared == aims.size(), "every epoch ended by an aimed commit compared with the model");
    return 0;
}

// Lane 1 in RUN is retuned to CENTRE + 0x200000. B responses of its ID are held from the commit until the
// RESTART of the new attempt, and then the last data write of the ended stream still waiting is answered
// SLVERR. The error carries the old epoch, so the lane acquires on the new bank without a failed attempt, and
// the burst that the retune closed has no record in memory.
int test_retune_stale_error(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_stress_axi");
    if (!scenario.loaded) return 1;
    const int lane = 1;
    DmaRun run;
    start_run(bench, scenario, run, lane, 7, 1024);
    TrafficLog traffic;
    watch(bench, traffic);
    RingHost& ring = *run.runs[lane].ring;
    unsigned epoch = 0;
    if (!streaming(bench, run, lane, 900000, epoch)) return 0;
    const uint32_t retries = bench.read(lane_addr(lane, kCntRetry));
    const uint32_t centre = uint32_t(int64_t(std::llround(kCarrier / kFs * 4294967296.0)));

    bench.program(lane_addr(lane, kCentre), centre + 0x200000);
    bench.memory.hold_b_id = lane;
    const long commit_cycle = bench.cycle;
    bench.program(lane_addr(lane, kCtrl), 0x1);
    auto restarted = [&] {
        for (const TrafficEvent& e : traffic.of(kRestartCmd, lane)) {
            if (e.cycle > commit_cycle) return true;
        }
        return false;
    };
    while (bench.alive() && !restarted() && bench.cycle - commit_cycle < 200000) bench.tick();
    bench.result.check(restarted(), "RESTART of the new attempt after the retune");
    const long restart_cycle = bench.cycle;

    // The newest waiting write that is not a record of the old epoch is answered SLVERR, or else the next
    // one to land, because the last group can still be on its way to tkd_dma at the RESTART. The new stream
    // writes no data before its decision.
    auto is_record = [&](const AxiWrite& write) {
        if (write.len + 1 != 3) return false;
        Beat beats[3] = {bench.memory.line(write.addr), bench.memory.line(write.addr + 16),
                         bench.memory.line(write.addr + 32)};
        const Record r = parse_record(beats);
        return r.lane == unsigned(lane) && r.epoch == epoch && !r.zero_bits;
    };
    uint64_t failed_addr = ~0ull;
    long failed_cycle = -1;
    for (AxiWrite& write : bench.memory.waiting_writes()) {
        if (write.id != unsigned(lane) || is_record(write)) continue;
        failed_addr = write.addr;
        failed_cycle = write.aw_cycle;
    }
    for (AxiWrite& write : bench.memory.waiting_writes()) {
        if (write.id == unsigned(lane) && write.addr == failed_addr) write.resp = kRespSlverr;
    }
    if (failed_cycle < 0) {
        bench.memory.error_hook = [&](bool write, uint64_t addr, unsigned id) {
            if (!write || id != unsigned(lane) || failed_cycle >= 0 || ring.in_ring(addr)) return 0;
            AxiWrite landed;
            landed.addr = addr;
            landed.len = run.lengths[addr] - 1;
            if (is_record(landed)) return 0;
            failed_addr = addr;
            failed_cycle = bench.cycle;
            return kRespSlverr;
        };
        while (bench.alive() && failed_cycle < 0 && bench.cycle - restart_cycle < 20000) bench.tick();
    }
    bench.memory.hold_b_id = -1;
    bench.result.check(failed_cycle >= 0, "a data write of the ended stream answered SLVERR after the RESTART");
    std::printf("  retune committed in cycle %ld, RESTART by cycle %ld; data write at 0x%" PRIx64 " of %u beats "
                "(cycle %ld) answered SLVERR\n", commit_cycle, restart_cycle, failed_addr, run.lengths[failed_addr],
                failed_cycle);

    const bool acquired = pump_until(bench, run.runs, {lane}, [&] {
        const uint32_t status = run.runs[lane].trace.status;
        return state_of(status) == kRun && epoch_of(status) != epoch;
    }, 1500000, "RUN on the new bank");
    bool backoff = false;
    for (const auto& seen : run.runs[lane].trace.states) backoff |= seen.second > commit_cycle && seen.first == kBackoff;
    const uint32_t retries_after = bench.read(lane_addr(lane, kCntRetry));
    std::printf("  CNT_RETRY %u before the retune and %u in RUN, BACKOFF %s\n", retries, retries_after,
                backoff ? "seen" : "not seen");
    bench.result.check(acquired, "the lane acquires on the new bank");
    bench.result.check(!backoff, "no failed attempt after the retune");
    bench.result.check(retries_after == retries, "CNT_RETRY unchanged");

    // the end boundary of the retune and the record of the burst it closes
    uint32_t end = 0;
    for (const TrafficEvent& e : traffic.of(kBoundaryCmd, lane)) {
        if (e.cycle > commit_cycle && e.b == 2 && e.c && !end) end = e.a;
    }
    bench.result.check(end != 0, "end boundary of the retune accepted");
    const Record* closing = nullptr;
    for (const Record& r : ring.record_log) {
        if (r.epoch == epoch && r.first_seq + r.sample_count == end) closing = &r;
    }
    if (closing) {
        std::printf("  record of the closing burst %u (%u + %u) in memory, ERROR %d\n", closing->burst,
                    closing->first_seq, closing->sample_count, closing->error);
    }
    bench.result.check(end && !closing, "no record of the burst that the retune closed");
    const Completion* done = completion_at(ring, ring.buffer_of(failed_addr));
    if (done) std::printf("  buffer of the failed write: ERROR %d RECORD %d BURST %u\n", done->error, done->record, done->burst);
    bench.memory.error_hook = nullptr;
    return 0;
}

const TopTestAdd kErrorRecordBuffer("top_dma_error_record_buffer", test_error_record_buffer, 2000000, 10);
const TopTestAdd kErrorDataBuffer("top_dma_error_data_buffer", test_error_data_buffer, 2000000, 10);
const TopTestAdd kClosingBurstNumber("top_dma_closing_burst_number", test_closing_burst_number, 6000000, 40);
const TopTestAdd kRetuneStaleError("top_sch_retune_stale_error", test_retune_stale_error, 3000000, 6);

}  // namespace
