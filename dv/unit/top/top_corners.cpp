#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_sch_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_regs.h"
#include "top_sent.h"
#include "top_tests.h"

using namespace tkd;

namespace {

constexpr uint16_t kGain = 0x018;
constexpr uint16_t kCntOverflow = 0x0A0;
constexpr uint16_t kCumQuantum = 0x084;
constexpr uint16_t kCumBudget = 0x08C;
constexpr uint32_t kEventOverflow = 1u << 4;

unsigned last_data_epoch(const ComparedLane& lane) {
    unsigned epoch = 0;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (!seen.record.acquisition) epoch = seen.record.epoch;
    }
    return epoch;
}

// PUBLISH as the polls saw it, so that the table in force at a tuning can be told from T0
struct TableLog {
    struct Seen {
        unsigned publish;
        uint64_t before;
        uint64_t after;
    };
    std::vector<Seen> seen;
    uint64_t last_poll = 0;

    void note(TopBench& bench) {
        const uint64_t before = bench.adc.beats_since_reset;
        const unsigned publish = field(bench.read(0x050), 16, 16);
        if (seen.empty() || seen.back().publish != publish) seen.push_back({publish, last_poll, before});
        last_poll = bench.adc.beats_since_reset;
    }

    // the table published last before beat t0, 0 when a publication falls between two polls around t0
    unsigned in_force(uint64_t t0) const {
        unsigned publish = 0;
        for (const Seen& table : seen) {
            if (table.after <= t0) publish = table.publish;
            if (table.before < t0 && t0 < table.after) return 0;
        }
        return publish;
    }
};

// serves the lanes until one of them has demodulated records in an epoch other than the given one
bool wait_for_new_epoch(TrafficRun& run, ComparedLane& lane, unsigned old_epoch, unsigned records, long limit,
                        TableLog* tables = nullptr) {
    const long start = run.bench.cycle;
    while (run.bench.alive() && run.bench.cycle - start < limit) {
        serve_compared(run.bench, run.all);
        if (tables) tables->note(run.bench);
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            count += !seen.record.acquisition && seen.record.epoch != old_epoch;
        }
        if (count >= records) return true;
    }
    run.bench.result.fail("lane %d: %u demodulated records of a new epoch not written within %ld cycles", lane.lane,
                          records, limit);
    return false;
}

// the commit is checked when applied and a retune ends the stream at the next sample to be written, so the
// end boundary lies between the beats of the write and of the take, give or take the front-end latency
struct CommitWindow {
    uint64_t written = 0;
    uint64_t taken = 0;
};

CommitWindow commit_and_wait(TrafficRun& run, int lane, long limit, TableLog* tables = nullptr) {
    CommitWindow window;
    if (tables) tables->note(run.bench);
    window.written = run.bench.adc.beats_since_reset;
    run.bench.program(lane_addr(lane, kCtrl), 0x1);
    const long start = run.bench.cycle;
    while (run.bench.alive() && run.bench.cycle - start < limit) {
        if (!field(run.bench.read(lane_addr(lane, kCtrl)), 0, 1)) {
            window.taken = run.bench.adc.beats_since_reset;
            break;
        }
        serve_compared(run.bench, run.all);
        if (tables) tables->note(run.bench);
    }
    run.bench.result.count_check();
    if (!window.taken) run.bench.result.fail("lane %d: commit still pending %ld cycles after its write", lane, limit);
    return window;
}

// the closing record of an epoch ended by a retune: last of its epoch, before every record of a later epoch,
// ending between the write and the take
const Record* closing_record(TopBench& bench, const ComparedLane& lane, unsigned epoch, uint64_t t0,
                             const CommitWindow& window, bool in_window = true) {
    const Record* closing = nullptr;
    size_t index = 0;
    for (size_t k = 0; k < lane.collector->bursts.size(); ++k) {
        if (lane.collector->bursts[k].record.epoch == epoch) {
            closing = &lane.collector->bursts[k].record;
            index = k;
        }
    }
    bench.result.count_check();
    if (!closing) {
        bench.result.fail("lane %d: no record of epoch %u", lane.lane, epoch);
        return nullptr;
    }
    bool open = false;
    for (size_t k = 0; k < index; ++k) {
        const unsigned other = lane.collector->bursts[k].record.epoch;
        open |= other == epoch;
        bench.result.count_check();
        if (open && other != epoch) {
            bench.result.fail("lane %d: record of epoch %u written before the closing record of epoch %u", lane.lane,
                              other, epoch);
        }
    }
    const uint32_t boundary = closing->first_seq + closing->sample_count;
    const uint64_t decimation = 4u << closing->dcode;
    const uint64_t end_beat = t0 + decimation * boundary;
    std::printf("  lane %d closing record of epoch %u: burst %u, lane samples %u + %u, end at beat %" PRIu64
                ", commit written at beat %" PRIu64 " and taken by %" PRIu64 ", ERROR %d\n", lane.lane, epoch,
                closing->burst, closing->first_seq, closing->sample_count, end_beat, window.written, window.taken,
                closing->error);

    // lane samples that entered the lane between the write and the take
    const int64_t written = (int64_t(window.written) - int64_t(t0)) / int64_t(decimation);
    const int64_t taken = (int64_t(window.taken) - int64_t(t0)) / int64_t(decimation) + 1;
    std::printf("  lane %d closing burst: SAMPLE_COUNT %u delivers lane samples %u to %u, the commit window spans lane "
                "samples %" PRId64 " to %" PRId64 "\n", lane.lane, closing->sample_count, closing->first_seq,
                boundary - 1, written, taken);
    if (!in_window) return closing;
    bench.result.count_check();
    if (end_beat + 1024 < window.written || end_beat > window.taken + 1024) {
        bench.result.fail("lane %d: end boundary at beat %" PRIu64 " outside the commit window", lane.lane, end_beat);
    }
    return closing;
}

// DET_FLAGS of the table in force against the claim rule of the interface for the given tunings
void check_claims(TopBench& bench, const char* what, tkd_block::BlockModel& block,
                  const std::vector<std::pair<int, uint32_t>>& words) {
    uint32_t status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    if (!read_table(bench, status, floor, entries)) return;
    const unsigned publish = field(status, 16, 16);
    const TkdPsdTable& table = block.table(publish);
    const std::array<int, tkd_sch::kDetMax> flags = tkd_block::claim_flags(table, words);
    std::printf("  %s: table %u, entries (centre, width, claimed by, model)", what, publish);
    for (unsigned e = 0; e < table.count && e < entries.size(); ++e) {
        const int lane = field(entries[e].flags, 1, 1) ? int(field(entries[e].flags, 4, 3)) : -1;
        std::printf(" (%u, %u, %d, %d)", unsigned(entries[e].centre) & 0xFFF, entries[e].width, lane, flags[e]);
    }
    std::printf("\n");
    for (unsigned e = 0; e < table.count && e < entries.size(); ++e) {
        const int lane = field(entries[e].flags, 1, 1) ? int(field(entries[e].flags, 4, 3)) : -1;
        bench.result.count_check();
        if (lane != flags[e]) {
            bench.result.fail("%s: table %u entry %u at centre 0x%03x claimed by %d, the model has %d", what, publish, e,
                              unsigned(entries[e].centre) & 0xFFF, lane, flags[e]);
        }
    }
}

std::vector<std::pair<int, uint32_t>> tuned_words(const TrafficRun& run) {
    std::vector<std::pair<int, uint32_t>> words;
    for (const ComparedLane* lane : run.all) words.push_back({lane->lane, lane->tuning.word});
    return words;
}

// a retune of one lane while three stream: the open burst closes with its record, the lane acquires again
int test_retune_record(TopBench& bench) {
    TrafficRun run(bench, "top_corner_retune_record");
    if (!run.start("top_mod_traffic", 3, 2)) return 1;
    if (!run.stream_records({2, 2, 2}, 2500000)) return 0;
    std::vector<uint32_t> status;
    for (ComparedLane* lane : run.all) {
        run.tuned(lane->lane, last_data_epoch(*lane));
        status.push_back(bench.read(lane_addr(lane->lane, kStatus)));
    }

    // GAIN retunes (Interface, Commits), the lane restarts at acquisition in a new epoch
    ComparedLane& target = run.lane(2);
    const unsigned old_epoch = last_data_epoch(target);
    const uint64_t t0 = run.events[2].beat;
    const long wait = bench.cycle;
    while (bench.alive() && state_of(bench.read(lane_addr(2, kStatus))) != kRun && bench.cycle - wait < 400000) {
        serve_compared(bench, run.all);
    }
    check_claims(bench, "claims before the retune", *run.block, tuned_words(run));
    tkd_block::LaneBank bank = target.bank;
    bank.gain = 0x00C0;
    bench.program(lane_addr(2, kGain), bank.gain);
    TableLog tables;
    const CommitWindow window = commit_and_wait(run, 2, 400000, &tables);
    if (!wait_for_new_epoch(run, target, old_epoch, 2, 2500000, &tables)) return 0;

    const Record* closing = closing_record(bench, target, old_epoch, t0, window);
    if (!closing) return 0;
    const uint32_t boundary = closing->first_seq + closing->sample_count;
    const uint32_t decimation = 4u << target.tuning.dcode;
    run.events.push_back({ModelEvent::kEnd, 2, t0 + uint64_t(decimation) * (boundary - 64), boundary, bank,
                          target.tuning, 0});

    // the lane claims when it tunes after the drain, from the table in force at its new T0
    const unsigned new_epoch = last_data_epoch(target);
    const uint64_t new_t0 = epoch_t0(bench, target, new_epoch, window.written);
    const unsigned publish = tables.in_force(new_t0);
    std::printf("  lane 2 tuned again at beat %" PRIu64 " with table %u in force\n", new_t0, publish);
    bench.result.count_check();
    if (!publish) {
        bench.result.fail("lane 2: a table was published between the polls around T0 %" PRIu64, new_t0);
        return 0;
    }
    const tkd_block::Tuning retuned = run.block->claim(2, publish);
    std::printf("  model claims entry %d, width %u, dcode %u; the lane's records carry dcode %u\n", retuned.entry,
                retuned.width, retuned.dcode, target.collector->bursts.back().record.dcode);
    run.events.push_back({ModelEvent::kTune, 2, 0, 0, bank, retuned, window.written});
    target.tuning = retuned;
    check_claims(bench, "claims after the retune", *run.block, tuned_words(run));
    run.tuned(2, new_epoch);
    std::printf("  lane 2 epoch %u after epoch %u, new T0 %" PRIu64 "\n", new_epoch, old_epoch, run.events.back().beat);
    if (new_epoch != ((old_epoch + 2) & 15)) {
        std::printf("  lane 2 demodulates in epoch %u, %u after a drain and a tuning with no failed attempt\n",
                    new_epoch, (old_epoch + 2) & 15);
    }

    run.compare(bench.adc.beats_since_reset);
    run.check_epochs(status, 2);
    for (ComparedLane* lane : run.all) check_sequence(bench, *lane);
    return 0;
}

// a lane reset with a write of the lane in flight while three lanes stream
int test_lane_reset_traffic(TopBench& bench) {
    TrafficRun run(bench, "top_corner_lane_reset_traffic");
    if (!run.start("top_mod_traffic", 3, 2)) return 1;
    if (!run.stream_records({2, 2, 2}, 2500000)) return 0;
    std::vector<uint32_t> status;
    for (ComparedLane* lane : run.all) {
        run.tuned(lane->lane, last_data_epoch(*lane));
        status.push_back(bench.read(lane_addr(lane->lane, kStatus)));
    }
    ComparedLane& target = run.lane(1);
    const unsigned old_epoch = epoch_of(status[1]);

    // hold the lane's B responses so that a buffer write is outstanding at the reset
    bench.memory.hold_b_id = 1;
    const long start = bench.cycle;
    while (bench.alive() && bench.memory.writes_outstanding(1u) == 0 && bench.cycle - start < 200000) bench.tick();
    bench.result.check(bench.memory.writes_outstanding(1u) > 0, "lane 1 write in flight before the reset");
    const size_t completions_before = target.ring->completion_log.size();
    const size_t records_before = target.collector->bursts.size();
    AxilDone reset_write;
    bench.wait(bench.issue_write(lane_addr(1, kCtrl), 0x2), &reset_write, 50);
    const long applied = reset_write.accept_cycle + 1;
    const uint64_t reset_beat = bench.adc.beats_since_reset;
    bench.ticks(1 + long(bench.rng() % 16));
    bench.memory.hold_b_id = -1;

    // CTRL.RESET polled until it reads 0
    long last_high = -1;
    long first_low = -1;
    while (bench.alive() && bench.cycle - applied < 40000) {
        AxilDone done;
        if (!bench.wait(bench.issue_read(lane_addr(1, kCtrl)), &done)) break;
        if (!field(done.data, 1, 1)) {
            first_low = done.accept_cycle + 1;
            break;
        }
        last_high = done.accept_cycle + 1;
    }
    bench.result.count_check();
    if (first_low < 0) {
        bench.result.fail("lane 1: CTRL.RESET still 1 %ld cycles after the write", bench.cycle - applied);
        return 0;
    }

    // every write of the lane issued before the reset ended has its response, the open buffer closes with ERROR
    // and no record of the reset epoch is written (Interface, Lane soft reset)
    int outstanding = 0;
    for (const AxiWrite& write : bench.memory.write_log) {
        if (write.id != 1 || write.aw_cycle > last_high) continue;
        outstanding += write.b_cycle < 0 || write.b_cycle >= first_low;
    }
    bench.result.count_check();
    if (outstanding) bench.result.fail("lane 1: %d writes without a response when the reset ended", outstanding);
    int errors = 0;
    for (size_t k = completions_before; k < target.ring->completion_log.size(); ++k) {
        const Completion& c = target.ring->completion_log[k];
        std::printf("  lane 1 completion in reset: 0x%llx RECORD %d LAST %d ERROR %d BURST %u BYTES %u\n",
                    (unsigned long long)c.addr, c.record, c.last, c.error, c.burst, c.bytes);
        errors += c.error;
    }
    bench.result.check(errors <= 1, "at most one ERROR completion in the lane reset");
    for (size_t k = records_before; k < target.collector->bursts.size(); ++k) {
        bench.result.count_check();
        if (target.collector->bursts[k].record.epoch == old_epoch) {
            bench.result.fail("lane 1: record of burst %u of the reset epoch written after the reset",
                              target.collector->bursts[k].record.burst);
        }
    }
    std::printf("  lane 1 reset applied in cycle %ld (beat %" PRIu64 "), CTRL.RESET read 1 at %ld and 0 at %ld, %d ERROR "
                "completions\n", applied, reset_beat, last_high, first_low, errors);
    target.ring->epoch_break();
    target.collector->drop_open();
    const uint32_t after = bench.read(lane_addr(1, kStatus));
    bench.result.count_check();
    if ((after & ~0x0F000000u) != 0 || epoch_of(after) != ((old_epoch + 1) & 15)) {
        bench.result.fail("lane 1: STATUS 0x%08x after the reset, epoch %u before", after, old_epoch);
    }

    // the lane acquires again from its kept shadow bank
    run.events.push_back({ModelEvent::kReset, 1, reset_beat, 0, target.bank, target.tuning, 0});
    const uint64_t commit_beat = bench.adc.beats_since_reset;
    bench.program(lane_addr(1, kCtrl), 0x1);
    const unsigned publish = field(bench.read(0x050), 16, 16);
    const tkd_block::Tuning retuned = run.block->claim(1, publish);
    run.events.push_back({ModelEvent::kTune, 1, 0, 0, target.bank, retuned, commit_beat});
    if (!wait_for_new_epoch(run, target, old_epoch, 2, 2500000)) return 0;
    run.tuned(1, last_data_epoch(target));
    run.compare(bench.adc.beats_since_reset);
    run.check_epochs(status, 1);
    for (ComparedLane* lane : run.all) check_sequence(bench, *lane);

    // lane 2 streams on through the reset of lane 1
    check_sent(bench, "lane 2", run.lane(2), last_data_epoch(run.lane(2)), run.scenario, 256, 1e-3);
    return 0;
}

// a stronger carrier appears, and a retune of the lane is committed as the table that holds it is published
int test_carrier_during_retune(TopBench& bench) {
    TrafficRun run(bench, "top_corner_carrier_during_retune");
    if (!run.start("top_corner_new_carrier", 1, 2)) return 1;
    const std::vector<Carrier>& carriers = run.scenario.truth.carriers;
    bench.result.count_check();
    if (carriers.size() != 2) {
        bench.result.fail("two carriers expected");
        return 1;
    }
    if (!run.stream_records({2}, 2500000)) return 0;
    ComparedLane& lane = run.lane(0);
    const unsigned old_epoch = last_data_epoch(lane);
    run.tuned(0, old_epoch);
    const uint64_t t0 = run.events[0].beat;

    // tables until one holds both carriers, then the retune within a few cycles of its publication
    unsigned publish = 0;
    uint64_t irq_beat = 0;
    for (int table = 0; table < 12 && bench.alive(); ++table) {
        bench.program(0x020, 0x100);
        bench.program(0x024, 0x100);
        const long start = bench.cycle;
        while (bench.alive() && !bench.irq_level && bench.cycle - start < 400000) {
            const unsigned added = lane.ring->give(bench.memory, 8, lane.buffers, kComparedBufferLength);
            if (added) bench.program(lane_addr(0, kDoorbell), added);
            bench.tick();
        }
        if (!bench.irq_level) break;
        irq_beat = bench.adc.beats_since_reset;
        const uint32_t det_status = bench.read(0x050);
        if (field(det_status, 0, 5) >= 2) {
            publish = field(det_status, 16, 16);
            break;
        }
    }
    bench.result.count_check();
    if (!publish) {
        bench.result.fail("no table with the new carrier published");
        return 0;
    }
    tkd_block::LaneBank bank = lane.bank;
    bank.gain = 0x00E0;
    bench.program(lane_addr(0, kGain), bank.gain);
    TableLog tables;
    const CommitWindow window = commit_and_wait(run, 0, 400000, &tables);
    bench.program(0x024, 0);
    bench.program(0x020, 0x100);
    std::printf("  table %u with the new carrier, retune written at beat %" PRIu64 " (%" PRIu64 " beats after the irq)\n",
                publish, window.written, window.written - irq_beat);
    uint32_t det_status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    if (read_table(bench, det_status, floor, entries)) {
        compare_table(bench, "top_corner_new_carrier", run.block->table(field(det_status, 16, 16)), det_status, floor, entries);
    }
    if (!wait_for_new_epoch(run, lane, old_epoch, 2, 3000000, &tables)) return 0;
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    const uint32_t rate = bench.read(lane_addr(0, kRate));
    const double want = rate_word(carriers[1].symbol_rate, dcode_of(status));
    std::printf("  lane 0 after the retune: STATUS 0x%08x, RATE 0x%08x, the new carrier gives 0x%08x\n", status, rate,
                uint32_t(want));
    bench.result.count_check();
    if (std::fabs(rate - want) > 0.01 * want || !field(status, 8, 1)) {
        bench.result.fail("lane 0 not locked on the new carrier: STATUS 0x%08x RATE 0x%08x", status, rate);
    }

    const Record* closing = closing_record(bench, lane, old_epoch, t0, window);
    if (!closing) return 0;
    const uint32_t boundary = closing->first_seq + closing->sample_count;
    const uint32_t decimation = 4u << lane.tuning.dcode;
    run.events.push_back({ModelEvent::kEnd, 0, t0 + uint64_t(decimation) * (boundary - 64), boundary, bank,
                          lane.tuning, 0});
    const unsigned new_epoch = last_data_epoch(lane);
    const uint64_t new_t0 = epoch_t0(bench, lane, new_epoch, window.written);
    const unsigned claimed_from = tables.in_force(new_t0);
    bench.result.count_check();
    if (!claimed_from) {
        bench.result.fail("lane 0: a table was published between the polls around T0 %" PRIu64, new_t0);
        return 0;
    }
    const tkd_block::Tuning retuned = run.block->claim(0, claimed_from);
    std::printf("  lane 0 tuned again at beat %" PRIu64 " with table %u in force, the model claims entry %d, width "
                "%u, dcode %u\n", new_t0, claimed_from, retuned.entry, retuned.width, retuned.dcode);
    run.events.push_back({ModelEvent::kTune, 0, 0, 0, bank, retuned, window.written});
    run.tuned(0, new_epoch);

    // the first record of the new tuning starts at lane sample 0, after the closing record
    for (size_t k = 0; k < lane.collector->bursts.size(); ++k) {
        const Record& r = lane.collector->bursts[k].record;
        if (r.epoch == old_epoch || k == 0) continue;
        if (lane.collector->bursts[k - 1].record.epoch != old_epoch) continue;
        bench.result.count_check();
        if (r.first_seq != 0) bench.result.fail("first record after the retune starts at lane sample %u", r.first_seq);
    }
    run.compare(bench.adc.beats_since_reset);
    check_sequence(bench, lane);
    return 0;
}

// the cumulant scheduler starved, so a reclassification block stays paused until the ring overflows: the open
// burst ends at the pause point, not at the writer
int test_overflow_record(TopBench& bench) {
    TrafficRun run(bench, "top_corner_overflow_record");
    if (!run.start("top_mod_steps_up", 1, 0)) return 1;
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

    // a base quantum of zero never covers the cost of a cumulant item (tkd_common, tkd_drr)
    while (bench.alive() && bench.adc.beats_since_reset < run.scenario.truth.steps[0].sample) serve_compared(bench, run.all);
    bench.program(kCumQuantum, 0);
    bench.program(lane_addr(0, kEvent), 0x3FF);
    const long starved = bench.cycle;
    while (bench.alive() && bench.cycle - starved < 1500000 && !(bench.read(lane_addr(0, kEvent)) & kEventOverflow)) {
        serve_compared(bench, run.all);
    }
    const uint32_t event = bench.read(lane_addr(0, kEvent));
    const uint32_t overflows = bench.read(lane_addr(0, kCntOverflow));
    const uint64_t overflow_beat = bench.adc.beats_since_reset;
    std::printf("  EVENT 0x%03x CNT_OVERFLOW %u at beat %" PRIu64 "\n", event, overflows, overflow_beat);
    bench.result.check((event & kEventOverflow) && overflows >= 1, "ring overflow while the decision waits");
    bench.program(kCumQuantum, 512);
    if (!wait_for_new_epoch(run, lane, epoch, 1, 2500000)) return 0;
    run.tuned(0, epoch);

    // the records of the locked epoch against the model, the last one cut at the block end by the overflow
    std::vector<const BurstCollector::Seen*> locked;
    bool later = false;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (seen.record.epoch == epoch) {
            locked.push_back(&seen);
            bench.result.count_check();
            if (later) bench.result.fail("record of epoch %u after a record of a later epoch", epoch);
        } else if (!locked.empty()) {
            later = true;
        }
    }
    bench.result.count_check();
    if (locked.empty()) {
        bench.result.fail("no record of epoch %u", epoch);
        return 0;
    }
    const Record& closing = locked.back()->record;
    const uint32_t end = closing.first_seq + closing.sample_count;
    tkd_block::LaneModel& model = run.block->lane(0);
    model.tune(lane.bank, lane.tuning, run.events[0].beat);
    run.block->run(run.events[0].beat + uint64_t(4u << lane.tuning.dcode) * (end + 8192));
    const tkd_demod::ReclassRequest* placed = nullptr;
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            if (request.placed && request.block_end == end) placed = &request;
        }
    }
    const uint64_t writer = (overflow_beat - run.events[0].beat) / (4u << lane.tuning.dcode);
    std::printf("  closing record: burst %u, lane samples %u + %u, RECLASS %d ERROR %d class %s; the writer was near "
                "lane sample %" PRIu64 " when the overflow was seen\n", closing.burst, closing.first_seq,
                closing.sample_count, closing.reclass, closing.error, tkd_block::class_name(closing.cls), writer);
    bench.result.count_check();
    if (!placed) {
        bench.result.fail("closing record ends at %u, no model reclassification block ends there", end);
    } else {
        std::printf("  model request at %u, block %u to %u\n", placed->seq, placed->block_start, placed->block_end);
    }

    // every record of the epoch equals the model, the ERROR flag of the cut burst is printed only
    std::vector<tkd_block::Burst> want = model.bursts();
    size_t index = 0;
    size_t compared = 0;
    unsigned mismatched = 0;
    for (size_t k = 0; k < locked.size() && index < want.size(); ++k) {
        const size_t covered = std::min<size_t>(std::max(1u, locked[k]->record.burst_count), want.size() - index);
        tkd_block::Burst expected = merged(want, index, covered);
        index += covered;
        ++compared;
        if (k + 1 == locked.size()) expected.record.error = locked[k]->record.error;
        mismatched += compare_burst(bench, "top_corner_overflow_record", k, expected, *locked[k]);
    }
    bench.result.count_check();
    if (compared < locked.size()) bench.result.fail("%zu records of epoch %u, the model has %zu", locked.size(), epoch, want.size());
    std::printf("  %zu records of epoch %u compared with the model, %u differ\n", locked.size(), epoch, mismatched);
    check_sequence(bench, lane);

    // the lane acquires again after the overflow
    const long again = bench.cycle;
    while (bench.alive() && bench.cycle - again < 1500000 && state_of(bench.read(lane_addr(0, kStatus))) != kRun) {
        serve_compared(bench, run.all);
    }
    bench.result.check(state_of(bench.read(lane_addr(0, kStatus))) == kRun, "lane in RUN again after the overflow");

    // an acquisition burst carries no LLRs and no class is committed in it (Interface, Records, and tkd_llr,
    // Burst boundaries), also in the attempts that follow the overflow
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (!seen.record.acquisition) continue;
        bench.result.count_check();
        if (seen.record.cls != kNoClass) {
            bench.result.fail("acquisition record of epoch %u, burst %u, has CLASS %s", seen.record.epoch,
                              seen.record.burst, tkd_block::class_name(seen.record.cls));
        }
    }
    return 0;
}

// eight fixed lanes, one per carrier of top_corner_eight, each decision sent to the QPSK leaf so that every
// lane reaches RUN whatever the classifier makes of its block
LaneSetup eight_setup(int lane, const Carrier& carrier, uint64_t generation) {
    LaneSetup setup;
    setup.lane = lane;
    setup.automatic = false;
    setup.offset_hz = carrier.offset_hz;
    setup.bandwidth = unsigned(std::ceil(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
    setup.ring_base = 4 * unsigned(lane);
    setup.quota = 4;
    setup.descriptors = 0x0040000000ull + 0x01000000ull * unsigned(lane) + 0x00100000ull * generation;
    setup.buffers = 0x0080000000ull + 0x04000000ull * unsigned(lane) + 0x01000000ull * generation;
    setup.log2_size = 6;
    setup.buffer_len = 256;
    return setup;
}

void start_eight(TopBench& bench, const Scenario& scenario, std::vector<LaneRun>& lanes, uint64_t generation) {
    bench.program(0x280, (leaf(kQpsk) << 26) | (leaf(kQpsk) << 20));
    bench.program(0x0C0, 0x1);
    bench.program(0x0A0, 1);
    bench.program(0x098, 0x20000);
    start_psd(bench);
    const long start = bench.cycle;
    while (bench.alive() && !field(bench.read(0x04C), 16, 1) && bench.cycle - start < 300000) bench.ticks(256);
    bench.expect_read(0x04C, 1u << 16, 1u << 16, "PSD_FLOOR.VALID before the lanes are committed");
    lanes.clear();
    lanes.resize(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
        lanes[size_t(lane)].setup = eight_setup(lane, scenario.truth.carriers.at(size_t(lane)), generation);
        lanes[size_t(lane)].ring = &start_lane(bench, lanes[size_t(lane)].setup);
    }
}

bool eight_streaming(TopBench& bench, const Scenario& scenario, std::vector<LaneRun>& lanes) {
    std::vector<LaneRun*> all;
    for (LaneRun& lane : lanes) all.push_back(&lane);
    bool running = true;
    for (LaneRun& lane : lanes) {
        const Acquisition acq = acquire(bench, all, lane, scenario.truth, 1500000);
        running &= acq.run;
    }
    const long start = bench.cycle;
    while (running && bench.alive() && bench.cycle - start < 600000) {
        service(bench, all);
        bool done = true;
        for (LaneRun& lane : lanes) done &= lane.ring->records_checked >= 1;
        if (done) return true;
    }
    bench.result.fail("eight lanes not streaming");
    return false;
}

bool write_in_flight(TopBench& bench, std::vector<LaneRun>& lanes, int lane) {
    std::vector<LaneRun*> all;
    for (LaneRun& other : lanes) all.push_back(&other);
    service(bench, all);
    bench.memory.hold_b_id = lane;
    const long start = bench.cycle;
    while (bench.alive() && bench.memory.writes_outstanding(unsigned(lane)) == 0 && bench.cycle - start < 200000) {
        bench.tick();
    }
    bench.result.check(bench.memory.writes_outstanding(unsigned(lane)) > 0, "lane write in flight before the reset");
    return bench.memory.writes_outstanding(unsigned(lane)) > 0;
}

// global reset with eight lanes streaming, then a soft reset of every lane in turn, each with commits written
// back to back and CTRL polled so that the first access after the end lands within a few cycles of it
int test_reset_every_lane(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_corner_eight");
    if (!scenario.loaded) return 1;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.97;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    std::vector<LaneRun> lanes;
    start_eight(bench, scenario, lanes, 0);
    if (!eight_streaming(bench, scenario, lanes)) return 0;

    // global reset with a write in flight, a read, a write and an ADC beat in cycle 0 (Interface, Global reset)
    bench.axil.max_delay = 0;
    bench.adc.valid_probability = 1.0;
    if (!write_in_flight(bench, lanes, int(bench.rng() % kLanes))) return 0;
    const std::size_t writes_before = bench.memory.write_log.size();
    const std::size_t reads_before = bench.memory.read_log.size();
    std::printf("  global reset at cycle %ld with %d writes and %d reads outstanding\n", bench.cycle,
                bench.memory.writes_outstanding(), bench.memory.reads_outstanding());
    bench.assert_reset();
    bench.rings.clear();
    bench.memory.hold_b_id = -1;
    bench.ticks(3 + long(bench.rng() % 5));
    bench.release_reset();
    while (bench.alive() && bench.since_reset() < 0) bench.tick();
    const int probe = int(bench.rng() % kLanes);
    const long read_tag = bench.issue_read(lane_addr(probe, kStatus));
    const long write_tag = bench.issue_write(lane_addr(probe, kEventEnable), 0x3FF);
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
        bench.result.fail("lane %d STATUS in cycle 1: 0x%08x resp %d", probe, read_done.data, read_done.resp);
    }
    bench.result.check(write_done.resp == kRespOkay, "write in cycle 1 answered OKAY");
    bench.ticks(16);
    bench.expect_read(0x010, uint32_t(bench.adc.beats_since_reset), 0xFFFFFFFF, "TIME_LO counts beats from cycle 0");
    for (const RegSpec& reg : kGlobalRegs) {
        if (reg.offset != 0x010 && reg.offset != 0x014) bench.expect_read(reg.offset, reg.reset, 0xFFFFFFFF, reg.name);
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        for (const RegSpec& reg : lane_map()) {
            const uint32_t want = lane == probe && reg.offset == kEventEnable ? 0x3FF : reg.reset;
            bench.expect_read(lane_addr(lane, reg.offset), want, 0xFFFFFFFF, reg.name);
        }
    }
    bench.ticks(2000);
    bench.result.check(bench.memory.write_log.size() == writes_before && bench.memory.read_log.size() == reads_before,
                       "no master transaction after the global reset");

    // every lane streaming again, then reset one after the other
    bench.adc.valid_probability = 0.97;
    start_eight(bench, scenario, lanes, 1);
    if (!eight_streaming(bench, scenario, lanes)) return 0;
    bench.adc.valid_probability = 1.0;
    for (int lane = 0; lane < kLanes && bench.alive(); ++lane) {
        std::vector<uint32_t> before;
        for (int other = 0; other < kLanes; ++other) before.push_back(bench.read(lane_addr(other, kStatus)));
        if (!write_in_flight(bench, lanes, lane)) return 0;
        AxilDone reset_write;
        bench.wait(bench.issue_write(lane_addr(lane, kCtrl), 0x2), &reset_write, 50);
        const long applied = reset_write.accept_cycle + 1;
        bench.ticks(1 + long(bench.rng() % 16));
        bench.memory.hold_b_id = -1;

        // commits and CTRL reads back to back until a commit is applied after CTRL.RESET read 0
        long last_high = -1;
        long first_low = -1;
        std::vector<long> commits;
        long commit_tag = -1;
        long poll_tag = -1;
        while (bench.alive() && bench.cycle - applied < 40000 &&
               !(first_low >= 0 && !commits.empty() && commits.back() >= first_low)) {
            if (commit_tag < 0) commit_tag = bench.issue_write(lane_addr(lane, kCtrl), 0x1);
            if (poll_tag < 0) poll_tag = bench.issue_read(lane_addr(lane, kCtrl));
            bench.tick();
            AxilDone done;
            if (bench.done(commit_tag) && bench.wait(commit_tag, &done, 0)) {
                commits.push_back(done.accept_cycle + 1);
                commit_tag = -1;
            }
            if (first_low < 0 && bench.done(poll_tag) && bench.wait(poll_tag, &done, 0)) {
                if (field(done.data, 1, 1)) {
                    last_high = done.accept_cycle + 1;
                } else {
                    first_low = done.accept_cycle + 1;
                }
                poll_tag = -1;
            }
        }
        if (commit_tag >= 0) bench.wait(commit_tag);
        if (poll_tag >= 0) bench.wait(poll_tag);
        bench.result.count_check();
        if (first_low < 0) {
            bench.result.fail("lane %d: CTRL.RESET still 1 %ld cycles after the write", lane, bench.cycle - applied);
            return 0;
        }
        long nearest = -1;
        for (long commit : commits) {
            if (commit >= first_low && nearest < 0) nearest = commit;
        }
        std::printf("  lane %d reset applied in cycle %ld, CTRL.RESET read 1 at %ld and 0 at %ld, first commit after "
                    "it applied at %ld\n", lane, applied, last_high, first_low, nearest);

        // the commit after the end is accepted, the lane tunes in a new epoch, the other lanes are untouched
        const uint32_t status = bench.read(lane_addr(lane, kStatus));
        bench.result.count_check();
        if (field(status, 16, 4) != 0) bench.result.fail("lane %d: REFUSE %u after its reset", lane, field(status, 16, 4));
        bench.expect_read(lane_addr(lane, kMode + 0x40), mode_word(lanes[size_t(lane)].setup), 0xFFFFFFFF,
                          "active MODE after the reset");
        bench.expect_read(lane_addr(lane, kCntError), 0, 0xFFFFFFFF, "CNT_ERROR after the reset");
        for (int other = 0; other < kLanes; ++other) {
            if (other == lane) continue;
            const uint32_t now = bench.read(lane_addr(other, kStatus));
            bench.result.count_check();
            if (epoch_of(now) != epoch_of(before[size_t(other)])) {
                bench.result.fail("lane %d: EPOCH %u after the reset of lane %d, %u before", other, epoch_of(now),
                                  lane, epoch_of(before[size_t(other)]));
            }
        }
        lanes[size_t(lane)].ring->epoch_break();
        lanes[size_t(lane)].trace = StateTrace();
    }
    bench.ticks(16);
    bench.expect_read(0x010, uint32_t(bench.adc.beats_since_reset), 0xFFFFFFFF, "TIME_LO after the lane resets");

    // every lane acquires again
    bench.adc.valid_probability = 0.97;
    std::vector<LaneRun*> all;
    for (LaneRun& lane : lanes) all.push_back(&lane);
    for (LaneRun& lane : lanes) {
        const Acquisition acq = acquire(bench, all, lane, scenario.truth, 1500000);
        bench.result.count_check();
        if (acq.run && field(acq.status, 8, 1) == 0) bench.result.fail("lane %d in RUN without LOCK", lane.setup.lane);
    }
    return 0;
}

// a retuning commit ends the stream after the next lane sample to be written (Interface, Commits), so the end
// boundary's beat lies within the front-end latency before the write and a few lane samples after it
void check_end_at_write(TopBench& bench, const ComparedLane& lane, const Record& closing, uint64_t t0,
                        const CommitWindow& window) {
    const uint64_t decimation = 4u << closing.dcode;
    const uint64_t end_beat = t0 + decimation * (closing.first_seq + closing.sample_count);
    const int64_t after = int64_t(end_beat) - int64_t(window.written);
    std::printf("  lane %d old stream ends %" PRId64 " beats (%.1f lane samples) after the retune was written, commit "
                "taken %" PRIu64 " beats after it\n", lane.lane, after, double(after) / double(decimation),
                window.taken - window.written);
    bench.result.count_check();
    if (after < -2048 || after > 1024) {
        bench.result.fail("lane %d: old stream ends %" PRId64 " beats after the retune was written, not at the next "
                          "lane sample to be written", lane.lane, after);
    }
}

// the lane's state, polled with its ring served, until it reads the given state or the limit passes
bool poll_state(TrafficRun& run, ComparedLane& lane, int state, long limit) {
    const long start = run.bench.cycle;
    while (run.bench.alive() && run.bench.cycle - start < limit) {
        serve_compared(run.bench, run.all);
        if (lane.trace.last() == state) return true;
    }
    run.bench.result.fail("lane %d: state %d not seen within %ld cycles", lane.lane, state, limit);
    return false;
}

// after a retune of an auto lane: the model ends the old stream where the closing record ends, the lane claims
// from the table in force at its new T0, and every record of both epochs is compared
void compare_retuned(TrafficRun& run, ComparedLane& lane, const tkd_block::LaneBank& bank, unsigned old_epoch,
                     const Record& closing, const CommitWindow& window, const TableLog& tables) {
    TopBench& bench = run.bench;
    const uint64_t t0 = run.events[size_t(lane.lane)].beat;
    const uint32_t boundary = closing.first_seq + closing.sample_count;
    const uint32_t decimation = 4u << lane.tuning.dcode;
    run.events.push_back({ModelEvent::kEnd, lane.lane, t0 + uint64_t(decimation) * (boundary - 64), boundary, bank,
                          lane.tuning, 0});
    const unsigned new_epoch = last_data_epoch(lane);
    const uint64_t new_t0 = epoch_t0(bench, lane, new_epoch, window.written);
    const unsigned publish = tables.in_force(new_t0);
    bench.result.count_check();
    if (!publish) {
        bench.result.fail("lane %d: a table was published between the polls around T0 %" PRIu64, lane.lane, new_t0);
        return;
    }
    const tkd_block::Tuning retuned = run.block->claim(unsigned(lane.lane), publish);
    run.events.push_back({ModelEvent::kTune, lane.lane, 0, 0, bank, retuned, window.written});
    lane.tuning = retuned;
    run.tuned(lane.lane, new_epoch);
    std::printf("  lane %d epoch %u after epoch %u, new T0 %" PRIu64 " with table %u in force\n", lane.lane, new_epoch,
                old_epoch, new_t0, publish);
    run.compare(bench.adc.beats_since_reset);
    check_sequence(bench, lane);
}

// ends of the reclassification blocks that the model places for the lane's first tuning up to lane sample end
std::vector<uint32_t> model_block_ends(TrafficRun& run, ComparedLane& lane, uint32_t end) {
    tkd_block::BlockModel block(tkd_block::AdcSource{&run.scenario.stream.i, &run.scenario.stream.q, 0}, run.settings);
    tkd_block::LaneModel& model = block.lane(unsigned(lane.lane));
    const uint64_t t0 = run.events[size_t(lane.lane)].beat;
    model.tune(lane.bank, lane.tuning, t0);
    block.run_lane(unsigned(lane.lane), t0 + uint64_t(4u << lane.tuning.dcode) * (end + 8192));
    std::vector<uint32_t> ends;
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            if (request.placed) ends.push_back(request.block_end);
        }
    }
    return ends;
}

// a retune written in RUN with a maximum burst of 2,048 lane samples, so that a commit boundary is nearly always
// pending: the old stream still ends after the next lane sample to be written and does not wait for the pending
// boundary (Interface, Commits)
int test_retune_run_pending(TopBench& bench) {
    TrafficRun run(bench, "top_corner_retune_run_pending");
    if (!run.start("top_mod_traffic", 1, 2)) return 1;
    if (!run.stream_records({3}, 2500000)) return 0;
    ComparedLane& lane = run.lane(0);
    const unsigned old_epoch = last_data_epoch(lane);
    run.tuned(0, old_epoch);
    const uint64_t t0 = run.events[0].beat;
    if (!poll_state(run, lane, kRun, 400000)) return 0;

    // the write lands in the first half of a burst, so that the next commit boundary is far ahead
    const uint64_t decimation = 4u << lane.tuning.dcode;
    uint32_t burst_end = 0;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (seen.record.epoch == old_epoch) burst_end = seen.record.first_seq + seen.record.sample_count;
    }
    const uint64_t from = t0 + decimation * (burst_end + 2048 + 256);
    while (bench.alive() && bench.adc.beats_since_reset < from) serve_compared(bench, run.all);

    tkd_block::LaneBank bank = lane.bank;
    bank.gain = 0x00C0;
    bench.program(lane_addr(0, kGain), bank.gain);
    TableLog tables;
    const CommitWindow window = commit_and_wait(run, 0, 400000, &tables);
    std::printf("  retune written at beat %" PRIu64 " (lane sample %" PRIu64 "), taken by beat %" PRIu64 "\n",
                window.written, (window.written - t0) / decimation, window.taken);
    if (!wait_for_new_epoch(run, lane, old_epoch, 2, 2500000, &tables)) return 0;

    const Record* closing = closing_record(bench, lane, old_epoch, t0, window);
    if (!closing) return 0;
    check_end_at_write(bench, lane, *closing, t0, window);
    compare_retuned(run, lane, bank, old_epoch, *closing, window, tables);
    return 0;
}

// a retune written while the lane is paused in DECIDE at the end of a reclassification block, the decision held
// back by a cumulant base quantum of zero: the old stream ends at the block end, and the commit is taken
// without the decision (tkd_sch, Decisions of the built design, Stopping a paused lane)
int test_retune_decide(TopBench& bench) {
    TrafficRun run(bench, "top_corner_retune_decide");
    if (!run.start("top_mod_steps_up", 1, 0)) return 1;
    ComparedLane& lane = run.lane(0);
    if (!poll_state(run, lane, kRun, 1500000)) return 0;
    const unsigned old_epoch = epoch_of(lane.trace.status);
    bench.result.count_check();
    if (run.scenario.truth.steps.empty() || bench.adc.beats_since_reset > run.scenario.truth.steps[0].sample) {
        bench.result.fail("RUN after the first modulation step");
        return 0;
    }
    while (bench.alive() && bench.adc.beats_since_reset < run.scenario.truth.steps[0].sample) {
        serve_compared(bench, run.all);
    }

    // the longest cumulant budget keeps the wait bound of the lane checker above the time to the retune; the
    // budget only moves the retry after a reject, and this lane is not rejected
    bench.program(kCumBudget, 0xFFF);
    bench.program(kCumQuantum, 0);
    if (!poll_state(run, lane, kReclass, 1500000)) return 0;
    if (!poll_state(run, lane, kDecide, 400000)) return 0;
    run.tuned(0, old_epoch);
    const uint64_t t0 = run.events[0].beat;
    tkd_block::LaneBank bank = lane.bank;
    bank.gain = 0x00C0;
    bench.program(lane_addr(0, kGain), bank.gain);
    TableLog tables;
    const CommitWindow window = commit_and_wait(run, 0, 200000, &tables);
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    std::printf("  retune written in DECIDE at beat %" PRIu64 ", taken by beat %" PRIu64 ", STATUS 0x%08x\n",
                window.written, window.taken, status);
    bench.program(kCumQuantum, 512);
    if (!window.taken) return 0;
    if (!wait_for_new_epoch(run, lane, old_epoch, 2, 2500000, &tables)) return 0;

    const Record* closing = closing_record(bench, lane, old_epoch, t0, window, false);
    if (!closing) return 0;
    const uint32_t end = closing->first_seq + closing->sample_count;
    const std::vector<uint32_t> ends = model_block_ends(run, lane, end);
    std::printf("  model block ends:");
    for (uint32_t e : ends) std::printf(" %u", e);
    std::printf("; closing record ends at %u, CLASS %s RECLASS %d ERROR %d\n", end,
                tkd_block::class_name(closing->cls), closing->reclass, closing->error);
    bench.result.count_check();
    if (std::find(ends.begin(), ends.end(), end) == ends.end()) {
        bench.result.fail("closing record ends at lane sample %u, at no block end of the model", end);
    }
    bench.result.count_check();
    if (closing->cls != kQpsk) bench.result.fail("closing record CLASS %u, the class in force was QPSK", closing->cls);
    compare_retuned(run, lane, bank, old_epoch, *closing, window, tables);
    return 0;
}

// a retune written while a reclassification block accumulates, without a maximum burst, so that only the block
// end is pending: the old stream ends after the next lane sample to be written (Interface, Commits), not at the
// block end
int test_retune_reclass(TopBench& bench) {
    TrafficRun run(bench, "top_corner_retune_reclass");
    if (!run.start("top_mod_steps_up", 1, 0)) return 1;
    ComparedLane& lane = run.lane(0);
    if (!poll_state(run, lane, kRun, 1500000)) return 0;
    const unsigned old_epoch = epoch_of(lane.trace.status);
    if (!poll_state(run, lane, kReclass, 1500000)) return 0;
    run.tuned(0, old_epoch);
    const uint64_t t0 = run.events[0].beat;
    tkd_block::LaneBank bank = lane.bank;
    bank.gain = 0x00C0;
    bench.program(lane_addr(0, kGain), bank.gain);
    TableLog tables;
    const CommitWindow window = commit_and_wait(run, 0, 400000, &tables);
    std::printf("  retune written in RECLASS at beat %" PRIu64 ", taken by beat %" PRIu64 "\n", window.written,
                window.taken);
    if (!wait_for_new_epoch(run, lane, old_epoch, 2, 2500000, &tables)) return 0;

    const Record* closing = closing_record(bench, lane, old_epoch, t0, window);
    if (!closing) return 0;
    const uint32_t end = closing->first_seq + closing->sample_count;
    const std::vector<uint32_t> ends = model_block_ends(run, lane, end);
    std::printf("  model block ends:");
    for (uint32_t e : ends) std::printf(" %u", e);
    std::printf("; closing record ends at %u, RECLASS %d\n", end, closing->reclass);
    check_end_at_write(bench, lane, *closing, t0, window);
    compare_retuned(run, lane, bank, old_epoch, *closing, window, tables);
    return 0;
}

const TopTestAdd kRetuneRecord("top_corner_retune_record", test_retune_record, 5000000, 60);
const TopTestAdd kLaneResetTraffic("top_corner_lane_reset_traffic", test_lane_reset_traffic, 5000000, 60);
const TopTestAdd kCarrierDuringRetune("top_corner_carrier_during_retune", test_carrier_during_retune, 5000000, 40);
const TopTestAdd kOverflowRecord("top_corner_overflow_record", test_overflow_record, 5000000, 20);
const TopTestAdd kResetEveryLane("top_corner_reset_every_lane", test_reset_every_lane, 8000000, 400);
const TopTestAdd kRetuneRunPending("top_corner_retune_run_pending", test_retune_run_pending, 5000000, 40);
const TopTestAdd kRetuneDecide("top_corner_retune_decide", test_retune_decide, 5000000, 40);
const TopTestAdd kRetuneReclass("top_corner_retune_reclass", test_retune_reclass, 5000000, 40);

}  // namespace
