#include "tb_sch_stop.h"

#include <array>
#include <cstdio>
#include <vector>

#include "tb_sch_bench.h"

namespace tb_sch {

namespace {

namespace model = tkd_sch;

void print_record(const char* label, const model::Record& r) {
    std::printf("  %s: epoch %u burst %u first %u samples %u time %llu rate %08x cls %u token %d acq %d rej %d "
                "err %d\n", label, r.epoch, r.burst, r.first_seq, r.samples, (unsigned long long)r.time, r.rate,
                r.cls, r.token, r.acquisition, r.reject, r.error);
}

std::vector<model::Record> records_between(const Bench& b, unsigned lane, uint64_t from, uint64_t to) {
    std::vector<model::Record> list;
    for (const auto& record : b.records)
        if (record.second.lane == lane && record.first >= from && record.first < to) list.push_back(record.second);
    return list;
}

size_t events_between(const std::vector<std::pair<uint64_t, unsigned>>& list, unsigned lane, uint64_t from,
                      uint64_t to) {
    size_t count = 0;
    for (const auto& entry : list) count += entry.second == lane && entry.first >= from && entry.first < to;
    return count;
}

CapCommand last_restart(const Bench& b, unsigned lane) {
    CapCommand found;
    for (const CapCommand& c : b.commands)
        if (c.lane == lane && c.op == kOpRestart) found = c;
    return found;
}

size_t restarts_of(const Bench& b, unsigned lane) {
    size_t count = 0;
    for (const CapCommand& c : b.commands) count += c.lane == lane && c.op == kOpRestart;
    return count;
}

// the failed attempt that an AXI error of the lane must give
struct ErrorCase {
    int lane = 0;
    uint32_t capture = 0;
    unsigned failures = 1;
    bool end = true;
    // RESTARTs of the failing attempt itself that come after the error
    size_t own_restarts = 0;
};

const CapCommand* restart_after(const Bench& b, unsigned lane, size_t from, size_t skip) {
    for (size_t i = from; i < b.commands.size(); ++i) {
        const CapCommand& c = b.commands[i];
        if (c.lane != lane || c.op != kOpRestart) continue;
        if (skip == 0) return &c;
        --skip;
    }
    return nullptr;
}

// pulses the lane's AXI error and checks the failure up to the next RESTART, which it returns
CapCommand error_fails(Bench& b, const ErrorCase& e, const Bank& bank, const char* what) {
    TbResult& r = b.result();
    const unsigned lane = unsigned(e.lane);
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const unsigned epoch = b.dma_epoch(e.lane);
    const size_t mark = b.commands.size();
    const uint64_t at = b.cycle();
    b.dma_error[e.lane] = true;
    const uint32_t x = b.cap[e.lane].wr;
    uint64_t moved = 0;
    b.wait_for([&] {
        if (!moved && b.dma_epoch(e.lane) != epoch) moved = b.cycle();
        return restart_after(b, lane, mark, e.own_restarts) != nullptr;
    }, 400000, "RESTART after the error");
    const CapCommand* found = restart_after(b, lane, mark, e.own_restarts);
    if (!found) return CapCommand{};
    const CapCommand restart = *found;
    std::printf("  %s: error at cycle %llu with the writer at %u, demodulator epoch %u moved at cycle %llu, "
                "RESTART at %u in epoch %u\n", what, (unsigned long long)at, x, epoch, (unsigned long long)moved,
                restart.index, restart.epoch);

    r.check(moved != 0 && moved <= at + 256, "demodulator epoch advanced after the error");
    r.check(restart.epoch != epoch && restart.epoch == b.dma_epoch(e.lane), "next attempt in a new epoch");
    r.check(events_between(b.retry_events, lane, at, restart.cycle) == 1, "one failed attempt counted");
    const CapCommand* end = find_after(b, lane, kOpEnd, mark);
    const bool end_seen = end && end->cycle < restart.cycle;
    r.check(end_seen == e.end, e.end ? "END of the capture" : "no END");

    // the failed attempt sends no record fields, since they would reach tkd_dma after the epoch step
    const std::vector<model::Record> seen = records_between(b, lane, at, restart.cycle);
    r.check(seen.empty(), "no record fields of the failed attempt");
    for (const model::Record& record : seen) print_record("unexpected", record);

    // x is the next sample to be written in the cycle the error is seen, one sample of slack
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, e.failures, dcode);
    const uint32_t expect = model::next_capture(e.capture, x, spacing, gap);
    r.check(restart.wr_at < expect, "retry placed by the rule rather than by a late restart");
    const bool placed = restart.index == expect || restart.index == expect + 1;
    r.check(placed, "retry at c' with x the next sample to be written");
    if (!placed) std::printf("  retry at %u expected %u (c %u, x %u)\n", restart.index, expect, e.capture, x);
    return restart;
}

// a lane whose first cyclic job reports an unknown rate and whose later jobs find a strong line
Bank commit_first_unknown(Bench& b, int lane, uint32_t backoff_base) {
    b.reset();
    b.config.retry_period = 0x1000;
    b.config.backoff_base = backoff_base;
    b.cyc_answer = [lane, jobs = 0](const CycJob& job) mutable {
        CycAnswer a;
        a.quality = 400;
        if (job.lane == unsigned(lane) && jobs++ == 0) a.status = 1;
        return a;
    };
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    return bank;
}

// the attempt after an error reaches RUN in its own epoch, with its acquisition record
void next_attempt_runs(Bench& b, int lane, const CapCommand& restart, uint64_t limit) {
    TbResult& r = b.result();
    b.wait_for([&] { return b.state(lane) == kRun; }, limit, "RUN after the error");
    b.run(200);
    const unsigned epoch = b.llr_epoch(lane);
    r.check(b.state(lane) == kRun && b.status_epoch(lane) == epoch, "lane in RUN in the epoch of STATUS");
    r.check(epoch == restart.epoch || epoch == ((restart.epoch + 1) & 15), "RUN in the epoch of the next attempt");
    bool acquisition = false;
    for (const auto& record : b.records)
        if (record.second.lane == unsigned(lane) && record.first > restart.cycle && record.second.epoch == epoch)
            acquisition |= record.second.acquisition && record.second.token && !record.second.error;
    r.check(acquisition, "acquisition record in the new epoch");
}

}  // namespace

// a retune committed after the slot grant and before the anchor waits, ends the acquisition stream at its end
// boundary and tunes the lane with a new epoch, T0 and NCO word
int test_retune_anchor(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_anchor", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.cyc_answer = [](const CycJob&) {
        CycAnswer a;
        a.quality = 400;
        return a;
    };
    const int lane = 3;
    Bank bank = lane_bank(lane, 300);
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    b.commit(lane, bank);
    b.wait_for([&] { return b.admitted(lane) && b.state(lane) == kAdmit; }, 200000, "ADMIT with the slots granted");
    const CapCommand first = last_restart(b, unsigned(lane));
    r.check(b.cap[lane].wr + 1000 < first.anchor, "retune well before the anchor");

    const unsigned epoch = b.status_epoch(lane);
    const unsigned commits = b.ddc_commits[lane];
    const unsigned takes = b.take_count[lane];
    const uint64_t t0 = b.t0[lane];
    const size_t mark = b.commands.size();
    bank.centre += 0x100000;
    b.commit(lane, bank);
    uint64_t taken = 0;
    b.wait_for([&] {
        if (!taken && b.take_count[lane] > takes) taken = b.cycle();
        return b.ddc_commits[lane] > commits;
    }, 200000, "retune applied to tkd_ddc");
    b.run(2);

    const CapCommand* demod = find_after(b, unsigned(lane), kOpDemod, mark);
    const CapCommand* end = find_after(b, unsigned(lane), kOpBnd, mark, kKindEnd);
    r.check(demod && end && end->accepted && demod->cycle < end->cycle, "acquisition stream ended by an end boundary");
    r.check(end && taken >= end->cycle, "commit taken at the lock of the end boundary");
    r.check(b.ddc_nco(lane) == bank.centre, "NCO word of the new bank");
    r.check(b.status_epoch(lane) != epoch && b.status_epoch(lane) == b.ddc_epoch(lane), "new epoch in STATUS");
    r.check(b.t0[lane] > t0, "new T0");
    std::printf("  retune with the writer at %u, anchor %u: DEMOD at cycle %llu, END at %u, take at cycle %llu, "
                "epoch %u to %u, NCO 0x%08x\n", b.cap[lane].wr, first.anchor,
                (unsigned long long)(demod ? demod->cycle : 0), end ? end->index : 0u, (unsigned long long)taken,
                epoch, b.status_epoch(lane), b.ddc_nco(lane));

    // closing acquisition record of the old tuning
    const std::vector<model::Record> old_records = records_between(b, unsigned(lane), 0, b.cycle());
    bool closed = false;
    for (const model::Record& record : old_records)
        if (record.epoch == epoch && end)
            closed |= record.first_seq == first.index && record.first_seq + record.samples == end->index &&
                      record.acquisition && record.token && !record.error;
    r.check(closed, "acquisition record of the old tuning ends at the end boundary");

    // acquisition of the new tuning, checked against the model
    const unsigned new_epoch = b.ddc_epoch(lane);
    const uint64_t tuned = b.cycle();
    b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "RUN after the retune");
    b.run(200);
    r.check(b.status_epoch(lane) == new_epoch && b.llr_epoch(lane) == new_epoch, "RUN in the new epoch");
    const CapCommand* restart = find_after(b, unsigned(lane), kOpRestart, mark);
    const uint32_t anchor = model::anchor_distance(bank.clen, dcode, b.config.cyc_budget, b.config.anchor_spacing);
    r.check(restart && restart->index == 0 && restart->anchor == anchor && restart->epoch == new_epoch,
            "capture of the new tuning from lane sample 0");
    const uint32_t recip = model::recip_of_rate(CycAnswer{}.rate);
    const uint32_t block_end = model::block_end(model::acquisition_start(anchor, b.config.settle, recip),
                                                bank.ncode, recip);
    model::Record expect;
    expect.lane = unsigned(lane);
    expect.epoch = new_epoch;
    expect.first_seq = 0;
    expect.samples = block_end;
    expect.time = model::record_time(b.t0[lane], dcode, 0);
    expect.rate = CycAnswer{}.rate;
    expect.offset = CycAnswer{}.offset;
    expect.dcode = dcode;
    expect.token = true;
    expect.acquisition = true;
    const std::vector<model::Record> new_records = records_between(b, unsigned(lane), tuned, b.cycle());
    r.check(new_records.size() == 1, "one acquisition record of the new tuning");
    if (!new_records.empty()) {
        const bool same = model::same_record(new_records.front(), expect);
        r.check(same, "acquisition record with the new epoch and T0");
        if (!same) {
            print_record("seen", new_records.front());
            print_record("expected", expect);
        }
    }
    return finish(b, 14);
}

// an AXI error in the first capture and in the confirming capture, each a failed attempt with END and no record
int test_error_capture(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_capture", seed, argc, argv);
    b.reset();
    b.config.retry_period = 0x1000;
    b.config.backoff_base = 8000;
    const int lane = 2;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);

    b.wait_for([&] { return b.state(lane) == kCapture && b.cap[lane].capture_started && b.cap[lane].wr >= 1500; },
               100000, "first capture under way");
    ErrorCase first;
    first.lane = lane;
    first.capture = last_restart(b, unsigned(lane)).index;
    first.failures = 1;
    const CapCommand retry = error_fails(b, first, bank, "first capture");

    // the retry finds a weak rate, so a confirming capture follows
    const size_t before = restarts_of(b, unsigned(lane));
    b.wait_for([&] {
        return restarts_of(b, unsigned(lane)) > before && b.state(lane) == kCapture && b.cap[lane].capture_started &&
               b.cap[lane].wr >= last_restart(b, unsigned(lane)).index + 1500;
    }, 200000, "confirming capture under way");
    ErrorCase second;
    second.lane = lane;
    second.capture = last_restart(b, unsigned(lane)).index;
    second.failures = 2;
    b.result().check(b.analysis(lane) == model::kAnCandidate && second.capture != retry.index,
                     "error in the confirming capture");
    const CapCommand next = error_fails(b, second, bank, "confirming capture");
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 22);
}

// an AXI error in ADMIT after the slot grant, before the anchor
int test_error_admit(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_admit", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x1000;
    b.config.backoff_base = 8000;
    const int lane = 6;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return b.admitted(lane) && b.state(lane) == kAdmit; }, 200000, "ADMIT with the slots granted");
    b.run(100);
    r.check(b.cap[lane].wr < b.cap[lane].anchor, "error before the anchor");
    ErrorCase admit;
    admit.lane = lane;
    admit.capture = last_restart(b, unsigned(lane)).index;
    const CapCommand next = error_fails(b, admit, bank, "ADMIT");
    r.check(find_after(b, unsigned(lane), kOpDemod, 0) == nullptr || find_after(b, unsigned(lane), kOpDemod, 0)->cycle
                > next.cycle, "no DEMOD for the failed attempt");
    r.check(b.calendar_mask(lane) == 0 && !b.admitted(lane), "slots released");
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 14);
}

// an AXI error in BACKOFF, on the write of the failure record, ends the wait as a failed attempt without a record
int test_error_backoff(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_backoff", seed, argc, argv);
    TbResult& r = b.result();
    const int lane = 3;
    const Bank bank = commit_first_unknown(b, lane, 40000);
    b.wait_for([&] { return b.state(lane) == kBackoff && !b.records.empty(); }, 200000, "failure record in BACKOFF");
    b.run(300);
    r.check(b.state(lane) == kBackoff && b.records.size() == 1, "lane waits in BACKOFF after its failure record");
    ErrorCase backoff;
    backoff.lane = lane;
    backoff.capture = last_restart(b, unsigned(lane)).index;
    backoff.failures = 2;
    backoff.end = false;
    const CapCommand next = error_fails(b, backoff, bank, "BACKOFF");
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 14);
}

// an AXI error between the tuning and RESTART is held, and the capture that follows fails
int test_error_before_capture(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_before_capture", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x1000;
    b.config.backoff_base = 8000;
    const int lane = 5;
    const Bank bank = lane_bank(lane, 300);
    const unsigned commits = b.ddc_commits[lane];
    b.commit(lane, bank);
    b.wait_for([&] { return b.ddc_commits[lane] > commits; }, 1000, "tuning");
    b.run(2);
    r.check(b.state(lane) == kCapture && restarts_of(b, unsigned(lane)) == 0, "error before the first RESTART");
    ErrorCase early;
    early.lane = lane;
    early.capture = 0;
    early.own_restarts = 1;
    const CapCommand next = error_fails(b, early, bank, "before RESTART");
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 14);
}

// an AXI error while the cyclic job of the first capture runs
int test_error_analyse(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_analyse", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x1000;
    b.config.backoff_base = 8000;
    const int lane = 4;
    b.cyc_answer = [](const CycJob&) {
        CycAnswer a;
        a.quality = 400;
        return a;
    };
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return b.state(lane) == kAnalyse && b.cyc_running && b.cyc_job.lane == unsigned(lane); },
               100000, "cyclic job of the first capture");
    b.run(100);
    r.check(b.state(lane) == kAnalyse && b.cyc_running, "error while the job runs");
    ErrorCase analyse;
    analyse.lane = lane;
    analyse.capture = last_restart(b, unsigned(lane)).index;
    const CapCommand next = error_fails(b, analyse, bank, "ANALYSE");
    r.check(!b.cyc_aborts.empty(), "cyclic job cancelled");
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 14);
}

// an AXI error of a lane that waits in ADMIT after a refusal
int test_error_refused(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_refused", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.backoff_base = 8000;
    std::array<Bank, kLanes> banks;
    for (int l = 0; l < kLanes; ++l) {
        banks[l] = lane_bank(l, 200);
        banks[l].weight = 15;
        b.commit(l, banks[l]);
    }
    int refused = -1;
    b.wait_for([&] {
        for (int l = 0; l < kLanes; ++l)
            if (!b.admitted(l) && b.refusals[l] && b.state(l) == kAdmit) refused = l;
        return refused >= 0;
    }, 400000, "refused lane in ADMIT");
    if (refused < 0) return finish(b, 6);
    b.run(50);
    r.check(b.state(refused) == kAdmit && !b.admitted(refused) && b.cap[refused].wr < b.cap[refused].anchor,
            "error in ADMIT before the grant and the anchor");
    ErrorCase admit;
    admit.lane = refused;
    admit.capture = last_restart(b, unsigned(refused)).index;
    error_fails(b, admit, banks[refused], "refused ADMIT");
    return finish(b, 10);
}

// an AXI error in the END of an attempt that failed for an unknown rate, before the epoch step
int test_error_fail_end(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_fail_end", seed, argc, argv);
    TbResult& r = b.result();
    const int lane = 7;
    commit_first_unknown(b, lane, 8000);
    b.wait_for([&] { return find_after(b, unsigned(lane), kOpEnd, 0) != nullptr; }, 200000, "END of the failure");
    const CapCommand* end = find_after(b, unsigned(lane), kOpEnd, 0);
    if (!end) return finish(b, 6);
    const uint64_t ended = end->cycle;
    const CapCommand capture = last_restart(b, unsigned(lane));
    const unsigned epoch = b.dma_epoch(lane);
    r.check(epoch == capture.epoch, "error before the epoch step of the failure");
    const size_t mark = b.commands.size();
    const uint64_t at = b.cycle();
    b.dma_error[lane] = true;
    b.wait_for([&] { return find_after(b, unsigned(lane), kOpRestart, mark) != nullptr; }, 200000, "next RESTART");
    const CapCommand* restart = find_after(b, unsigned(lane), kOpRestart, mark);
    if (!restart) return finish(b, 6);
    const CapCommand next = *restart;
    std::printf("  END at cycle %llu, error at cycle %llu in epoch %u, RESTART at cycle %llu in epoch %u\n",
                (unsigned long long)ended, (unsigned long long)at, epoch, (unsigned long long)next.cycle, next.epoch);

    r.check(next.epoch == ((epoch + 1) & 15), "one epoch step for the failure and the error");
    r.check(events_between(b.retry_events, unsigned(lane), ended, next.cycle) == 1, "one failed attempt counted");
    const std::vector<model::Record> seen = records_between(b, unsigned(lane), ended, next.cycle);
    r.check(seen.empty(), "no failure record");
    for (const model::Record& record : seen) print_record("unexpected", record);
    next_attempt_runs(b, lane, next, 400000);
    return finish(b, 10);
}

// an AXI error while a retune waits for the anchor: the stream ends in ACQUIRE as for the retune, and no failed
// attempt is counted
int test_retune_anchor_error(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_anchor_error", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const int lane = 1;
    Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return b.admitted(lane) && b.state(lane) == kAdmit; }, 200000, "ADMIT with the slots granted");
    const unsigned commits = b.ddc_commits[lane];
    const uint64_t at = b.cycle();
    const size_t mark = b.commands.size();
    bank.centre += 0x100000;
    b.commit(lane, bank);
    b.run(20);
    b.dma_error[lane] = true;
    b.wait_for([&] { return b.ddc_commits[lane] > commits; }, 200000, "retune applied to tkd_ddc");
    b.run(2);
    const CapCommand* end = find_after(b, unsigned(lane), kOpBnd, mark, kKindEnd);
    r.check(end && end->accepted && find_after(b, unsigned(lane), kOpEnd, mark) == nullptr,
            "acquisition stream ended by an end boundary, no END");
    r.check(events_between(b.retry_events, unsigned(lane), at, b.cycle()) == 0, "no failed attempt");
    r.check(b.ddc_nco(lane) == bank.centre, "NCO word of the new bank");
    bool error_record = false;
    for (const model::Record& record : records_between(b, unsigned(lane), at, b.cycle()))
        error_record |= record.acquisition && record.token && record.error && end &&
                        record.first_seq + record.samples == end->index;
    r.check(error_record, "acquisition record with ERROR up to the end boundary");
    b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "RUN after the retune");
    return finish(b, 6);
}

// a refused lane overflows in ADMIT, fails, and its next attempt on the unchanged calendar is refused and reported
int test_refuse_again(uint64_t seed, int argc, char** argv) {
    Bench b("sch_refuse_again", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.backoff_base = 8000;
    for (int l = 0; l < kLanes; ++l) {
        Bank bank = lane_bank(l, 200);
        bank.weight = 15;
        b.commit(l, bank);
    }
    int refused = -1;
    b.wait_for([&] {
        for (int l = 0; l < kLanes; ++l)
            if (!b.admitted(l) && b.refusals[l]) refused = l;
        return refused >= 0;
    }, 400000, "first refusal");
    if (refused < 0) return finish(b, 6);
    b.run(3000);
    std::array<uint64_t, kLanes> masks{};
    for (int l = 0; l < kLanes; ++l) masks[l] = b.calendar_mask(l);
    const unsigned first = b.refusals[refused];
    r.check(first == 1, "one refusal of the first attempt");
    b.wait_for([&] {
        for (const auto& entry : b.overflows)
            if (std::get<1>(entry) == unsigned(refused)) return true;
        return false;
    }, 400000, "overflow of the refused lane");
    b.wait_for([&] { return b.refusals[refused] > first; }, 600000, "refusal of the next attempt");
    b.run(3000);
    std::printf("  lane %d: %u refusals, %zu failed attempts, state %u\n", refused, b.refusals[refused],
                events_between(b.retry_events, unsigned(refused), 0, b.cycle()), b.state(refused));
    r.check(b.refusals[refused] == first + 1, "the next attempt is refused and reported once");
    r.check(b.state(refused) == kAdmit && !b.admitted(refused), "lane waits in ADMIT again");
    bool unchanged = true;
    for (int l = 0; l < kLanes; ++l) unchanged &= b.calendar_mask(l) == masks[l];
    r.check(unchanged && b.calendar_total() == 56, "calendar unchanged");
    model::SlotAllocator alloc;
    for (int l = 0; l < kLanes; ++l)
        if (l != refused) alloc.request(l, 8);
    r.check(alloc.request(refused, 8) == model::SlotAllocator::kRefused, "model refuses the request");
    return finish(b, 8);
}

// a commit that does not retune, seen in the cycle of the capture-done pulse, is taken and the capture analysed
int test_commit_capture_done(uint64_t seed, int argc, char** argv) {
    Bench b("sch_commit_capture_done", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const int lane = 4;
    Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return !b.capture_done_at[lane].empty() && b.capture_done_at[lane].back() == b.cycle(); },
               100000, "cycle of the capture-done pulse");
    const unsigned takes = b.take_count[lane];
    const unsigned epoch = b.cap[lane].epoch;
    const uint64_t pulse = b.cycle();
    bank.weight = 3;
    b.commit(lane, bank);
    b.run(2);
    r.check(b.take_count[lane] == takes + 1, "commit taken in the cycle of the pulse");
    bool analysed = false;
    b.wait_for([&] {
        for (const CycJob& job : b.cyc_jobs) analysed |= job.lane == unsigned(lane) && job.epoch == epoch;
        return analysed;
    }, 4000, "cyclic job of the capture");
    std::printf("  capture done at cycle %llu, commit seen with it, cyclic job %s\n", (unsigned long long)pulse,
                analysed ? "issued" : "missing");
    b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "RUN");
    return finish(b, 4);
}

namespace {

constexpr int kDrainLane = 1;
constexpr int kRestartLane = 2;
constexpr uint64_t kSecondCommit = 3000;

// lane 1 captures, lane 2 is committed later, lane 1 is reset at the given cycle
void drain_stimulus(Bench& b, uint64_t reset_at, uint64_t until) {
    b.reset();
    b.commit(kDrainLane, lane_bank(kDrainLane, 300));
    while (b.cycle() < until) {
        if (b.cycle() == kSecondCommit) b.commit(kRestartLane, lane_bank(kRestartLane, 300));
        if (b.cycle() == reset_at) b.lane_reset[kDrainLane] = true;
        b.step();
    }
}

// cycle of a RESTART of lane 2 that comes with the drain of lane 1 after its RESET, or zero
uint64_t drain_with_restart(const Bench& b) {
    for (const CapCommand& reset : b.commands) {
        if (reset.lane != unsigned(kDrainLane) || reset.op != kOpReset) continue;
        for (const CapCommand& restart : b.commands)
            if (restart.lane == unsigned(kRestartLane) && restart.op == kOpRestart && restart.cycle == reset.cycle + 1)
                return restart.cycle;
    }
    return 0;
}

}  // namespace

// the drain of one lane in the cycle of another lane's RESTART; the checker must keep the drain, so the next
// RESTART of the drained lane raises no assertion
int test_drain_restart(uint64_t seed, int argc, char** argv) {
    uint64_t restart_at = 0;
    {
        Bench probe("sch_drain_restart_probe", seed, argc, argv);
        drain_stimulus(probe, ~0ull, kSecondCommit + 3000);
        for (const CapCommand& c : probe.commands)
            if (c.lane == unsigned(kRestartLane) && c.op == kOpRestart) {
                restart_at = c.cycle;
                break;
            }
    }
    uint64_t reset_at = 0;
    for (uint64_t lead = 1; restart_at > kSecondCommit && lead <= 16 && !reset_at; ++lead) {
        Bench probe("sch_drain_restart_probe", seed, argc, argv);
        drain_stimulus(probe, restart_at - lead, restart_at + 40);
        if (drain_with_restart(probe)) reset_at = restart_at - lead;
    }

    Bench b("sch_drain_restart", seed, argc, argv);
    TbResult& r = b.result();
    r.check(reset_at != 0, "a reset time that puts the drain in the cycle of the other RESTART");
    drain_stimulus(b, reset_at ? reset_at : restart_at, (reset_at ? reset_at : restart_at) + 100);
    const uint64_t together = drain_with_restart(b);
    r.check(together != 0, "drain of lane 1 in the cycle of the RESTART of lane 2");
    std::printf("  RESTART of lane %d at cycle %llu, RESET of lane %d at cycle %llu, both at cycle %llu\n",
                kRestartLane, (unsigned long long)restart_at, kDrainLane, (unsigned long long)reset_at,
                (unsigned long long)together);
    b.wait_for([&] { return !b.lane_reset[kDrainLane]; }, 100000, "lane reset done");
    const size_t mark = b.commands.size();
    b.commit(kDrainLane, lane_bank(kDrainLane, 300));
    b.wait_for([&] { return find_after(b, kDrainLane, kOpRestart, mark) != nullptr; }, 100000,
               "RESTART of the drained lane");
    b.run(200);
    return finish(b, 4);
}

}  // namespace tb_sch
