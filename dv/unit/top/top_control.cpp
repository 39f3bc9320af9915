#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_sch_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_regs.h"
#include "top_tests.h"

using namespace tkd;

namespace {

constexpr uint16_t kActiveCentre = 0x044;
constexpr uint16_t kPsdFloor = 0x04C;
constexpr uint16_t kCycThreshold = 0x0A8;
constexpr int kRespDecErr = 3;

// carriers 3 and 4 of top_corner_eight are QPSK at 10 Msym/s, 114 bins wide, so the lane runs at D = 16
constexpr int kLane = 3;
constexpr const char* kScenario = "top_corner_eight";

// Every decision goes to QPSK and bursts are 1,024 lane samples long. SCH_RETRY.PERIOD gives a retry spacing R of
// 16,384 lane samples at D = 16, longer than the anchor distance of 10,304, so the capture after a failure before
// the anchor starts at c + R + G whatever the failure index x is.
tkd_block::GlobalSettings control_settings() {
    tkd_block::GlobalSettings settings = compared_settings(1);
    settings.retry_period = 0x40000;
    settings.tree[1].fill(kTreeNodeReset);
    settings.tree[1][0] = (leaf(kQpsk) << 26) | (leaf(kQpsk) << 20);
    return settings;
}

tkd_block::LaneBank carrier_bank(const Carrier& carrier) {
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = false;
    bank.centre = uint32_t(int64_t(std::llround(carrier.offset_hz / kFs * 4294967296.0)));
    bank.bandwidth = unsigned(std::ceil(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
    return bank;
}

inline bool admitted(uint32_t status) { return field(status, 10, 1) != 0; }

// a commit as written, with the floor the lane latches at its tuning
struct Tuned {
    tkd_block::LaneBank bank;
    tkd_block::Tuning tuning;
    uint64_t written = 0;
};

// first AXI transaction of the lane answered with an error
struct Injected {
    long cycle = -1;
    uint64_t beat = 0;
    bool write = false;
};

// one fixed lane of top_corner_eight against the block model, whose steps are replayed in ADC beat order
struct ControlRun {
    TopBench& bench;
    const char* name;
    Scenario scenario;
    tkd_block::GlobalSettings settings;
    std::unique_ptr<tkd_block::BlockModel> block;
    ComparedLane lane;
    bool ring_open = false;

    struct Step {
        uint64_t beat;
        bool tunes;
        std::function<void(tkd_block::LaneModel&)> apply;
    };
    std::vector<Step> steps;

    ControlRun(TopBench& bench, const char* name) : bench(bench), name(name) {}

    // the lane is committed once tkd_psd has a floor, so that it tunes at once
    bool start(const tkd_block::GlobalSettings& global) {
        scenario = load_scenario(bench, kScenario);
        if (!scenario.loaded) return false;
        settings = global;
        program_block(bench, scenario, settings);
        block.reset(new tkd_block::BlockModel(tkd_block::AdcSource{&scenario.stream.i, &scenario.stream.q, 0}, settings));
        lane.lane = kLane;
        lane.ring_base = 0x80F0000000ull + 0x100000ull * kLane;
        lane.buffers = 0x8100000000ull + 0x10000000ull * kLane;
        return bench.wait_until([&] { return field(bench.read(kPsdFloor), 16, 1) != 0; }, 400000, "PSD_FLOOR.VALID");
    }

    void open_ring() {
        lane.ring = &enable_ring(bench, kLane, lane.ring_base, 6, 63, lane.buffers, kComparedBufferLength);
        lane.collector.reset(new BurstCollector(bench, kLane, lane.ring_base, 6));
        ring_open = true;
    }

    // A fixed lane latches the floor when it tunes, which is two cycles after the commit is accepted, so the
    // floor is read on both sides of the commit and must not change in between.
    Tuned commit(const tkd_block::LaneBank& bank) {
        Tuned tuned;
        tuned.bank = bank;
        bench.program(lane_addr(kLane, kCentre), bank.centre);
        bench.program(lane_addr(kLane, kBandwidth), bank.bandwidth);
        bench.program(lane_addr(kLane, kRing), 4u << 8);
        bench.program(lane_addr(kLane, kMode), 0x1);
        const uint32_t floor = bench.read(kPsdFloor);
        tuned.written = bench.adc.beats_since_reset;
        bench.program(lane_addr(kLane, kCtrl), 0x1);
        const uint32_t after = bench.read(kPsdFloor);
        bench.result.count_check();
        if (after != floor) bench.result.fail("PSD_FLOOR 0x%08x before the commit, 0x%08x after", floor, after);
        tuned.tuning = block->tune_fixed_lane(bank, true, true, field(floor, 0, 12));
        return tuned;
    }

    void poll() {
        if (ring_open) {
            serve_compared(bench, {&lane});
        } else {
            const uint64_t before = bench.adc.beats_since_reset;
            lane.trace.note(bench, kLane, bench.read(lane_addr(kLane, kStatus)), before);
        }
    }

    bool until(const std::function<bool()>& done, long limit, const char* what) {
        const long start = bench.cycle;
        while (bench.alive() && bench.cycle - start < limit) {
            poll();
            if (done()) return true;
        }
        bench.result.fail("%s not seen within %ld cycles", what, limit);
        return false;
    }

    unsigned data_records(unsigned epoch) const {
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            count += seen.record.epoch == epoch && !seen.record.acquisition;
        }
        return count;
    }

    unsigned records(unsigned epoch) const {
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : lane.collector->bursts) count += seen.record.epoch == epoch;
        return count;
    }

    tkd_block::LaneModel& model() { return block->lane(unsigned(kLane)); }

    // the steps in beat order up to the end beat, with the bursts of every tuning kept
    std::vector<tkd_block::Burst> replay(uint64_t end) {
        std::stable_sort(steps.begin(), steps.end(), [](const Step& a, const Step& b) { return a.beat < b.beat; });
        std::vector<tkd_block::Burst> bursts;
        auto keep = [&] { bursts.insert(bursts.end(), model().bursts().begin(), model().bursts().end()); };
        for (const Step& step : steps) {
            if (model().tuned()) block->run_lane(unsigned(kLane), step.beat);
            if (step.tunes) keep();
            step.apply(model());
        }
        block->run_lane(unsigned(kLane), end);
        keep();
        return bursts;
    }

    void compare(const std::vector<tkd_block::Burst>& bursts) { compare_epochs(bench, name, lane, bursts); }
};

// the model's bursts of one epoch
unsigned model_records(const std::vector<tkd_block::Burst>& bursts, unsigned epoch) {
    unsigned count = 0;
    for (const tkd_block::Burst& burst : bursts) count += burst.record.epoch == epoch;
    return count;
}

// A retune (CENTRE moved to carrier 4) written in ADMIT with ADMITTED set, long before the anchor. The lane either
// tunes at once in the next epoch without a record of the old attempt, or the retune waits for DEMOD and ends the
// acquisition stream at the next sample to be written, which gives the acquisition record and a drain (tkd_sch,
// Decisions of the built design, Retune before DEMOD). Either way the new tuning's records equal the block model.
int test_retune_admitted(TopBench& bench) {
    ControlRun run(bench, "top_corner_retune_admitted");
    if (!run.start(control_settings())) return 1;
    run.open_ring();
    const Tuned first = run.commit(carrier_bank(run.scenario.truth.carriers.at(kLane)));
    if (!run.until([&] { return run.lane.trace.last() == kAdmit && admitted(run.lane.trace.status); }, 1500000,
                   "ADMIT with ADMITTED")) {
        return 0;
    }
    const unsigned old_epoch = epoch_of(run.lane.trace.status);
    const uint32_t old_rate = bench.read(lane_addr(kLane, kRate));

    tkd_block::LaneBank bank = first.bank;
    bank.centre = carrier_bank(run.scenario.truth.carriers.at(kLane + 1)).centre;
    const Tuned second = run.commit(bank);
    const uint32_t status = bench.read(lane_addr(kLane, kStatus));
    std::printf("  retune written at beat %" PRIu64 " in epoch %u, RATE 0x%08x, STATUS 0x%08x after the write\n",
                second.written, old_epoch, old_rate, status);

    // pending at most until the old attempt's acquisition stream has begun
    const long written = bench.cycle;
    long taken = -1;
    uint64_t taken_beat = 0;
    while (bench.alive() && bench.cycle - written < 400000) {
        if (!field(bench.read(lane_addr(kLane, kCtrl)), 0, 1)) {
            taken = bench.cycle;
            taken_beat = bench.adc.beats_since_reset;
            break;
        }
        run.poll();
    }
    bench.result.count_check();
    if (taken < 0) {
        bench.result.fail("retune still pending 400,000 cycles after its write");
        return 0;
    }
    bench.expect_read(lane_addr(kLane, kActiveCentre), bank.centre, 0xFFFFFFFF, "active CENTRE after the take");
    uint32_t now = 0;
    while (bench.alive() && bench.cycle - taken < 20000) {
        now = bench.read(lane_addr(kLane, kStatus));
        if (epoch_of(now) != old_epoch) break;
    }
    std::printf("  taken %ld cycles after the write (beat %" PRIu64 "), %ld cycles later STATUS 0x%08x (state %d, epoch "
                "%u)\n", taken - written, taken_beat, bench.cycle - taken, now, state_of(now), epoch_of(now));
    bench.result.count_check();
    if (epoch_of(now) == old_epoch) {
        bench.result.fail("EPOCH still %u 20,000 cycles after the retune was taken", old_epoch);
        return 0;
    }

    // RATE reads 0 from the new tuning until a rate is taken
    if (!run.until([&] { return state_of(run.lane.trace.status) == kCapture && epoch_of(run.lane.trace.status) != old_epoch; },
                   100000, "CAPTURE of the new tuning")) {
        return 0;
    }
    bench.expect_read(lane_addr(kLane, kRate), 0, 0xFFFFFFFF, "RATE in CAPTURE of the new tuning");
    auto new_data = [&] {
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
            count += seen.record.epoch != old_epoch && !seen.record.acquisition;
        }
        return count;
    };
    if (!run.until([&] { return new_data() >= 2; }, 1500000, "two data records of the new tuning")) return 0;
    const uint64_t end = bench.adc.beats_since_reset;
    unsigned new_epoch = 0;
    for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
        if (seen.record.epoch != old_epoch && !seen.record.acquisition) new_epoch = seen.record.epoch;
    }
    const uint64_t t0 = epoch_t0(bench, run.lane, new_epoch, second.written);

    // the old attempt: no record when the retune was taken in ADMIT, otherwise the acquisition record of the
    // stream that the retune ended
    const Record* closing = nullptr;
    for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
        if (seen.record.epoch == old_epoch) closing = &seen.record;
    }
    uint64_t old_t0 = first.written;
    uint32_t boundary = 0;
    if (closing) {
        old_t0 = closing->timestamp - uint64_t(4u << closing->dcode) * closing->first_seq;
        boundary = closing->first_seq + closing->sample_count;
        std::printf("  old attempt ended in ACQUIRE: %u records of epoch %u, the last ends at lane sample %u, T0 %" PRIu64
                    "\n", run.records(old_epoch), old_epoch, boundary, old_t0);
        bench.result.check(run.records(old_epoch) == 1 && closing->acquisition && !closing->error,
                           "one record of the old attempt, with ACQUISITION and without ERROR");
    } else {
        // without a record the old T0 is taken as the beat of its commit write, and the model serves only for its
        // state at the retune
        std::printf("  old attempt ended in ADMIT without a record\n");
        bench.result.check(taken - written <= 2000, "retune taken in ADMIT within 2,000 cycles of its write");
    }

    run.steps.push_back({old_t0, true, [&](tkd_block::LaneModel& model) { model.tune(first.bank, first.tuning, old_t0); }});
    bool model_admitted = false;
    uint32_t anchor = 0;
    uint64_t anchor_beat = 0;
    run.steps.push_back({second.written, false, [&](tkd_block::LaneModel& model) {
        const tkd_block::Attempt* attempt = model.attempts().empty() ? nullptr : &model.attempts().back();
        model_admitted = attempt && attempt->rate_known && model.epoch() == old_epoch &&
                         int32_t(model.next_seq() - attempt->anchor) < 0;
        if (attempt) anchor = attempt->anchor;
        anchor_beat = model.timestamp(anchor);
    }});
    if (closing) {
        const uint64_t end_beat = old_t0 + uint64_t(4u << closing->dcode) * (boundary - 64);
        run.steps.push_back({end_beat, false, [&](tkd_block::LaneModel& model) { model.end_at(boundary, false); }});
    }
    run.steps.push_back({t0, true, [&](tkd_block::LaneModel& model) { model.tune(bank, second.tuning, t0); }});
    const std::vector<tkd_block::Burst> bursts = run.replay(end);
    std::printf("  model at the retune: admitted %d in epoch %u, anchor lane sample %u at beat %" PRIu64 " (%" PRId64
                " beats after the write); new T0 %" PRIu64 " in epoch %u\n", model_admitted, old_epoch, anchor,
                anchor_beat, int64_t(anchor_beat) - int64_t(second.written), t0, new_epoch);
    bench.result.check(model_admitted, "the model is admitted and before its anchor at the retune");
    bench.result.count_check();
    if (anchor_beat < second.written + 16 * 1024) {
        bench.result.fail("retune written %" PRId64 " beats before the anchor, not well before it",
                          int64_t(anchor_beat) - int64_t(second.written));
    }
    if (closing) {
        // DEMOD is sent once the anchor is written, and the stream ends after the next sample to be written
        bench.result.count_check();
        if (int32_t(boundary - anchor) < 1 || int32_t(boundary - anchor) > 1024) {
            bench.result.fail("old stream ends at lane sample %u, anchor %u", boundary, anchor);
        }
    }
    bench.result.count_check();
    if (model_records(bursts, new_epoch) == 0) bench.result.fail("the model has no record of epoch %u", new_epoch);
    run.compare(bursts);
    return 0;
}

// after an AXI error of a lane without a stream: EVENT.ERROR and CNT_ERROR, a failed attempt in the next epoch
// (Interface, Lane errors), and a new descriptor fetch once tkd_dma leaves its stopping state (tkd_dma, Errors and
// lane reset). errors counts every error response of the run so far.
bool check_restart(ControlRun& run, const Injected& injected, unsigned epoch, unsigned retries, unsigned errors = 1) {
    TopBench& bench = run.bench;
    if (!run.until([&] { return injected.cycle >= 0 && bench.read(lane_addr(kLane, kCntError)) >= errors; }, 400000,
                   "the error response")) {
        return false;
    }
    long response = -1;
    if (injected.write) {
        for (const AxiWrite& write : bench.memory.write_log) {
            if (write.id == unsigned(kLane) && write.resp) response = write.b_cycle;
        }
    } else {
        for (const AxiRead& read : bench.memory.read_log) {
            if (read.id == unsigned(kLane) && read.resp) response = read.r_cycle;
        }
    }
    uint32_t status = 0;
    const long seen = bench.cycle;
    while (bench.alive() && bench.cycle - seen < 20000) {
        status = bench.read(lane_addr(kLane, kStatus));
        if (epoch_of(status) == epoch && state_of(status) == kBackoff) break;
        run.poll();
    }
    const uint32_t event = bench.read(lane_addr(kLane, kEvent));
    const uint32_t counted = bench.read(lane_addr(kLane, kCntError));
    const uint32_t retry = bench.read(lane_addr(kLane, kCntRetry));
    std::printf("  error response in cycle %ld; then STATUS 0x%08x (state %d, epoch %u), EVENT 0x%03x, CNT_ERROR %u, "
                "CNT_RETRY %u\n", response, status, state_of(status), epoch_of(status), event, counted, retry);
    bench.result.check(response >= 0, "error response returned");
    bench.result.check((event & kEventError) != 0, "EVENT.ERROR set");
    bench.result.count_check();
    if (counted != errors) bench.result.fail("CNT_ERROR %u, %u error responses given", counted, errors);
    bench.result.count_check();
    if (epoch_of(status) != epoch || state_of(status) != kBackoff || retry != retries) {
        bench.result.fail("STATE %d EPOCH %u CNT_RETRY %u after the error, expected BACKOFF, epoch %u and %u failed "
                          "attempts", state_of(status), epoch_of(status), retry, epoch, retries);
        return false;
    }

    long fetch = -1;
    run.until([&] {
        for (const AxiRead& read : bench.memory.read_log) {
            if (read.id == unsigned(kLane) && read.ar_cycle > response) fetch = read.ar_cycle;
        }
        return fetch >= 0;
    }, 40000, "a descriptor fetch after the error");
    std::printf("  first fetch %ld cycles after the error response\n", fetch - response);
    return fetch >= 0;
}

// the model's bursts of the run, replayed with the tuning and the error
struct ErrorReplay {
    bool streamed = false;
    uint64_t t0 = 0;
    uint32_t error_seq = 0;
    std::vector<tkd_block::Burst> bursts;
};

// The attempt after the error streams two data records, then the counters are read and the model replays the run
// from T0 of that epoch with the error at the beat it was injected. Steps of the caller are replayed with them.
ErrorReplay stream_after_error(ControlRun& run, const Tuned& tuned, const Injected& injected, unsigned epoch,
                               unsigned retries, unsigned errors = 1) {
    TopBench& bench = run.bench;
    ErrorReplay result;
    if (!run.until([&] { return run.data_records(epoch) >= 2; }, 2000000, "two data records after the error")) {
        return result;
    }
    const uint64_t end = bench.adc.beats_since_reset;
    bench.expect_read(lane_addr(kLane, kCntRetry), retries, 0xFFFFFFFF, "CNT_RETRY after the next attempt streams");
    bench.expect_read(lane_addr(kLane, kCntError), errors, 0xFFFFFFFF, "CNT_ERROR after the next attempt streams");

    const uint64_t t0 = epoch_t0(bench, run.lane, epoch, tuned.written);
    uint32_t error_seq = 0;
    run.steps.push_back({t0, true, [&](tkd_block::LaneModel& model) { model.tune(tuned.bank, tuned.tuning, t0); }});
    run.steps.push_back({injected.beat, false, [&](tkd_block::LaneModel& model) {
        error_seq = model.next_seq();
        model.error_at(error_seq);
    }});
    result.bursts = run.replay(end);
    run.steps.clear();
    result.streamed = true;
    result.t0 = t0;
    result.error_seq = error_seq;
    return result;
}

// the first descriptor fetch of a lane in CAPTURE is answered SLVERR: the attempt fails without a record, and the
// next attempt streams in the next epoch
int test_error_fetch_capture(TopBench& bench) {
    ControlRun run(bench, "top_error_fetch_capture");
    if (!run.start(control_settings())) return 1;
    const Tuned tuned = run.commit(carrier_bank(run.scenario.truth.carriers.at(kLane)));
    if (!run.until([&] { return run.lane.trace.last() == kCapture; }, 100000, "CAPTURE")) return 0;
    const unsigned epoch = epoch_of(run.lane.trace.status);

    Injected injected;
    bench.memory.error_hook = [&](bool write, uint64_t, unsigned id) {
        if (write || id != unsigned(kLane) || injected.cycle >= 0) return 0;
        injected.cycle = bench.cycle;
        injected.beat = bench.adc.beats_since_reset;
        return kRespSlvErr;
    };
    run.open_ring();
    const unsigned next_epoch = (epoch + 1) & 15;
    if (!check_restart(run, injected, next_epoch, 1)) return 0;
    const ErrorReplay replayed = stream_after_error(run, tuned, injected, next_epoch, 1);
    if (!replayed.streamed) return 0;
    const std::vector<tkd_block::Burst>& bursts = replayed.bursts;
    std::printf("  T0 %" PRIu64 ", error at lane sample %u, model epochs %u to %u\n", replayed.t0, replayed.error_seq,
                epoch, run.model().epoch());
    bench.result.count_check();
    if (model_records(bursts, epoch) != 0 || model_records(bursts, next_epoch) == 0) {
        bench.result.fail("the model has %u records of epoch %u and %u of epoch %u", model_records(bursts, epoch), epoch,
                          model_records(bursts, next_epoch), next_epoch);
    }
    run.compare(bursts);
    return 0;
}

// The rate threshold at its maximum fails the first attempt (LOW_QUALITY), and the B response of its failure record
// is DECERR. That record carries the failed epoch and goes out with the epoch step, so the error is stale: the
// lane waits in BACKOFF of the next epoch unchanged (Interface, Lane errors). tkd_dma then fetches descriptors
// again, and the first fetch is answered SLVERR in that epoch, which fails the waiting attempt without a record.
// The attempt after it, with the threshold back at its reset value, streams.
int test_error_record_backoff(TopBench& bench) {
    ControlRun run(bench, "top_error_record_backoff");
    tkd_block::GlobalSettings settings = control_settings();
    settings.cyc_rate_threshold = 0x7FFF;
    if (!run.start(settings)) return 1;
    run.open_ring();

    Injected stale;
    Injected current;
    long stale_response = -1;
    bench.memory.error_hook = [&](bool write, uint64_t addr, unsigned id) {
        if (id != unsigned(kLane)) return 0;
        if (write && !run.lane.ring->in_ring(addr) && stale.cycle < 0) {
            stale.cycle = bench.cycle;
            stale.beat = bench.adc.beats_since_reset;
            stale.write = true;
            return kRespDecErr;
        }
        if (!write && stale_response >= 0 && current.cycle < 0) {
            current.cycle = bench.cycle;
            current.beat = bench.adc.beats_since_reset;
            return kRespSlvErr;
        }
        return 0;
    };
    const Tuned tuned = run.commit(carrier_bank(run.scenario.truth.carriers.at(kLane)));
    if (!run.until([&] { return run.lane.trace.last() == kCapture; }, 100000, "CAPTURE")) return 0;
    const unsigned epoch = epoch_of(run.lane.trace.status);
    const unsigned waiting_epoch = (epoch + 1) & 15;
    const unsigned next_epoch = (epoch + 2) & 15;

    // stale error on the failure record
    if (!run.until([&] { return stale.cycle >= 0 && bench.read(lane_addr(kLane, kCntError)) != 0; }, 400000,
                   "the error response on the failure record")) {
        return 0;
    }
    for (const AxiWrite& write : bench.memory.write_log) {
        if (write.id == unsigned(kLane) && write.resp) stale_response = write.b_cycle;
    }
    bench.result.check(stale_response >= 0, "error response on the failure record returned");
    if (stale_response < 0) return 0;
    const uint32_t stale_status = bench.read(lane_addr(kLane, kStatus));
    const uint32_t stale_event = bench.read(lane_addr(kLane, kEvent));
    std::printf("  DECERR on the failure record in cycle %ld, STATUS 0x%08x (state %d, epoch %u), EVENT 0x%03x\n",
                stale_response, stale_status, state_of(stale_status), epoch_of(stale_status), stale_event);
    bench.result.check((stale_event & kEventError) != 0, "EVENT.ERROR set by the stale error");

    // the lane keeps its epoch and failure count until the next error, which comes with the next fetch
    unsigned moved = 0;
    uint32_t moved_status = 0;
    run.until([&] {
        const uint32_t status = run.lane.trace.status;
        if (current.cycle < 0 && (epoch_of(status) != waiting_epoch || state_of(status) != kBackoff) && !moved++) {
            moved_status = status;
        }
        return current.cycle >= 0;
    }, 100000, "a descriptor fetch after the stale error");
    const uint32_t retries = bench.read(lane_addr(kLane, kCntRetry));
    std::printf("  first fetch %ld cycles after the stale error response, CNT_RETRY %u\n",
                current.cycle - stale_response, retries);
    bench.result.count_check();
    if (moved) {
        bench.result.fail("STATUS 0x%08x before the next error, BACKOFF in epoch %u expected", moved_status,
                          waiting_epoch);
    }
    bench.result.count_check();
    if (current.cycle >= 0 && retries != 1) bench.result.fail("CNT_RETRY %u after the stale error, 1 expected", retries);
    if (current.cycle < 0) return 0;

    // the fetch error fails the attempt waiting in BACKOFF
    if (!check_restart(run, current, next_epoch, 2, 2)) return 0;
    unsigned closed = 0;
    for (const Completion& c : run.lane.ring->completion_log) closed += c.record && c.error && c.bytes == 48 && c.burst == 0;
    bench.result.check(closed == 1 && run.lane.ring->completion_log.size() == 1,
                       "one completion, the failure record's, with RECORD, ERROR, BYTES 48 and BURST 0");

    settings.cyc_rate_threshold = tkd_block::GlobalSettings().cyc_rate_threshold;
    const uint64_t restored = bench.adc.beats_since_reset;
    bench.program(kCycThreshold, uint32_t(settings.cyc_rate_threshold) | uint32_t(settings.cyc_hint_threshold) << 16);
    run.steps.push_back({restored, false, [&](tkd_block::LaneModel& model) { model.update(settings); }});
    const ErrorReplay replayed = stream_after_error(run, tuned, current, next_epoch, 2, 2);
    if (!replayed.streamed) return 0;
    const std::vector<tkd_block::Burst>& bursts = replayed.bursts;
    uint32_t capture = 0;
    for (const BurstCollector::Seen& seen : run.lane.collector->bursts) {
        if (seen.record.epoch == next_epoch && seen.record.acquisition) capture = seen.record.first_seq;
    }
    std::printf("  T0 %" PRIu64 ", fetch error at lane sample %u, threshold restored at beat %" PRIu64 " (lane sample %"
                PRIu64 "), the next attempt captures from %u\n", replayed.t0, replayed.error_seq, restored,
                (restored - replayed.t0) / 16, capture);
    bench.result.count_check();
    if (restored >= run.model().timestamp(capture)) {
        bench.result.fail("threshold restored at beat %" PRIu64 ", after the capture start of the next attempt",
                          restored);
    }
    bench.result.count_check();
    if (model_records(bursts, epoch) != 1 || model_records(bursts, waiting_epoch) != 0 ||
        model_records(bursts, next_epoch) == 0) {
        bench.result.fail("the model has %u, %u and %u records of epochs %u to %u", model_records(bursts, epoch),
                          model_records(bursts, waiting_epoch), model_records(bursts, next_epoch), epoch, next_epoch);
    }
    run.compare(bursts);
    return 0;
}

// line quality of the first capture of a model lane tuned at the given beat
int first_quality(const ControlRun& run, const tkd_block::LaneBank& bank, const tkd_block::Tuning& tuning,
                  uint64_t beat) {
    tkd_block::BlockModel probe(tkd_block::AdcSource{&run.scenario.stream.i, &run.scenario.stream.q, 0}, run.settings);
    tkd_block::LaneModel& model = probe.lane(unsigned(kLane));
    model.tune(bank, tuning, beat);
    for (uint64_t end = beat + 65536; model.analyses().empty() && end < beat + 4000000; end += 65536) {
        probe.run_lane(unsigned(kLane), end);
    }
    return model.analyses().empty() ? INT_MIN : model.analyses()[0].result.quality;
}

// One run of the fixed lane with CYC_THRESHOLD.RATE placed so that the line quality of the first capture lies
// 27 steps below the confirm level RATE + 54, or 27 steps above it. The quality is taken from a model of the
// lane tuned at the commit, and the run then checks the model's own outcome.
void confirm_case(TopBench& bench, bool below) {
    const char* what = below ? "quality below the level" : "quality above the level";
    ControlRun run(bench, "top_confirm_threshold");
    if (!run.start(control_settings())) return;
    run.open_ring();
    const tkd_block::LaneBank bank = carrier_bank(run.scenario.truth.carriers.at(kLane));
    const uint32_t floor = field(bench.read(kPsdFloor), 0, 12);
    const int quality = first_quality(run, bank, run.block->tune_fixed_lane(bank, true, true, floor),
                                      bench.adc.beats_since_reset);
    bench.result.count_check();
    if (quality < 300) {
        bench.result.fail("%s: first capture quality %d in the model, too low to place the threshold", what, quality);
        return;
    }

    run.settings.cyc_rate_threshold = quality - (below ? 27 : 81);
    const int level = tkd_sch::confirm_level(uint32_t(run.settings.cyc_rate_threshold));
    run.block.reset(new tkd_block::BlockModel(tkd_block::AdcSource{&run.scenario.stream.i, &run.scenario.stream.q, 0},
                                              run.settings));
    bench.program(kCycThreshold,
                  uint32_t(run.settings.cyc_rate_threshold) | uint32_t(run.settings.cyc_hint_threshold) << 16);
    bench.expect_read(kCycThreshold,
                      uint32_t(run.settings.cyc_rate_threshold) | uint32_t(run.settings.cyc_hint_threshold) << 16,
                      0xFFFFFFFF, "CYC_THRESHOLD as written");
    const Tuned tuned = run.commit(bank);

    auto data = [&] {
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : run.lane.collector->bursts) count += !seen.record.acquisition;
        return count;
    };
    if (!run.until([&] { return data() >= 2; }, 3000000, "two data records")) return;
    const uint64_t end = bench.adc.beats_since_reset;
    const unsigned epoch = epoch_of(run.lane.trace.status);
    const uint64_t t0 = epoch_t0(bench, run.lane, epoch, tuned.written);
    run.steps.push_back({t0, true, [&](tkd_block::LaneModel& model) { model.tune(tuned.bank, tuned.tuning, t0); }});
    const std::vector<tkd_block::Burst> bursts = run.replay(end);

    // the model takes the path the threshold was placed for
    const std::vector<tkd_block::Analysis>& analyses = run.model().analyses();
    std::printf("  %s: probe quality %d, RATE %d, confirm level %d, T0 %" PRIu64 ", epoch %u\n", what, quality,
                run.settings.cyc_rate_threshold, level, t0, epoch);
    for (const tkd_block::Analysis& analysis : analyses) {
        std::printf("  %s: model capture at lane sample %u epoch %u status %u quality %d rate 0x%08x, candidate %d, "
                    "rate known %d\n", what, analysis.capture_start, analysis.epoch, analysis.result.status,
                    analysis.result.quality, analysis.result.rate, analysis.candidate, analysis.rate_known);
    }
    bench.result.count_check();
    if (below ? (analyses.size() != 2 || !analyses[0].candidate || !analyses[1].rate_known)
              : (analyses.size() != 1 || analyses[0].candidate || !analyses[0].rate_known)) {
        bench.result.fail("%s: the model has %zu cyclic jobs and does not take the %s path", what, analyses.size(),
                          below ? "confirming" : "single capture");
    }

    // the lane's analyses and their codes against the model
    const std::vector<AnalysePolls>& seen = run.lane.trace.analyses;
    bench.result.count_check();
    if (seen.size() != analyses.size()) {
        bench.result.fail("%s: %zu analyses seen in STATUS, the model has %zu cyclic jobs", what, seen.size(),
                          analyses.size());
    }
    for (size_t k = 0; k < seen.size() && k < analyses.size(); ++k) {
        const unsigned code = field(seen[k].status_after, 28, 3);
        std::printf("  %s: analysis %zu, STATUS 0x%08x after it, ANALYSIS %u, model %u\n", what, k,
                    seen[k].status_after, code, model_analysis(analyses[k]));
        bench.result.count_check();
        if (code != model_analysis(analyses[k])) {
            bench.result.fail("%s: analysis %zu shows ANALYSIS %u, the model %u", what, k, code,
                              model_analysis(analyses[k]));
        }
    }
    bench.result.count_check();
    if (state_of(run.lane.trace.status) != kRun || field(run.lane.trace.status, 28, 3) != tkd_sch::kAnConfirmed) {
        bench.result.fail("%s: STATUS 0x%08x at the end, RUN with ANALYSIS CONFIRMED expected", what,
                          run.lane.trace.status);
    }
    run.compare(bursts);
}

// The confirm level follows CYC_THRESHOLD.RATE: the same first capture is confirmed by a second one at one
// threshold and taken at once at a threshold 54 steps lower.
int test_confirm_threshold(TopBench& bench) {
    const auto checks = bench.memory.on_write;
    confirm_case(bench, true);

    // the collector of the first run is gone, so its write hook and ring host must go too
    bench.adc.running = false;
    bench.rings.clear();
    bench.memory.on_write = checks;
    bench.adc.position = 0;
    confirm_case(bench, false);
    return 0;
}

const TopTestAdd kRetuneAdmitted("top_corner_retune_admitted", test_retune_admitted, 3000000, 40);
const TopTestAdd kErrorFetchCapture("top_error_fetch_capture", test_error_fetch_capture, 3000000, 40);
const TopTestAdd kErrorRecordBackoff("top_error_record_backoff", test_error_record_backoff, 3000000, 40);
const TopTestAdd kConfirmThreshold("top_confirm_threshold", test_confirm_threshold, 8000000, 40);

}  // namespace
