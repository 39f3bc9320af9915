#include "tb_sch_lane.h"

#include <algorithm>
#include <cstdio>
#include <tuple>
#include <vector>

#include "tb_sch_bench.h"

namespace tb_sch {

namespace {

namespace model = tkd_sch;

std::vector<model::Record> records_of(const Bench& b, unsigned lane, unsigned epoch) {
    std::vector<model::Record> list;
    for (const auto& record : b.records)
        if (record.second.lane == lane && record.second.epoch == epoch) list.push_back(record.second);
    return list;
}

void print_record(const char* label, const model::Record& r) {
    std::printf("  %s: first %u samples %u burst %u token %d acq %d rej %d err %d\n", label, r.first_seq, r.samples,
                r.burst, r.token, r.acquisition, r.reject, r.error);
}

// a retune seen with the writer at w ends the stream with an end boundary at w + 1; the commit is seen one
// cycle after it is written, so at D = 4 the writer may have moved on by one sample
bool at_stop_point(uint32_t index, uint32_t written) { return index == written + 1 || index == written + 2; }

// retune, END at w + 1, commit taken at its lock, closing record without ERROR
struct RetuneSeen {
    const CapCommand* end = nullptr;
    uint64_t take = 0;
    bool retuned = false;
};

RetuneSeen retune(Bench& b, int lane, Bank& bank, size_t mark) {
    RetuneSeen seen;
    const unsigned takes = b.take_count[lane];
    const unsigned commits = b.ddc_commits[lane];
    bank.centre += 0x100000;
    b.commit(lane, bank);
    b.wait_for([&] {
        if (!seen.take && b.take_count[lane] > takes) seen.take = b.cycle();
        return b.ddc_commits[lane] > commits;
    }, 60000, "retune applied to tkd_ddc");
    seen.retuned = b.ddc_commits[lane] > commits;
    seen.end = find_after(b, unsigned(lane), kOpBnd, mark, kKindEnd);
    return seen;
}

void check_closing(TbResult& r, const Bench& b, int lane, unsigned epoch, uint32_t end, bool acquisition,
                   const char* what) {
    const std::vector<model::Record> seen = records_of(b, unsigned(lane), epoch);
    r.check(!seen.empty(), what);
    if (seen.empty()) return;
    const model::Record& last = seen.back();
    const bool ok = last.first_seq + last.samples == end && last.token && !last.error && !last.reject &&
                    last.acquisition == acquisition;
    r.check(ok, what);
    if (!ok) {
        print_record("closing record", last);
        std::printf("  expected end %u, acquisition %d\n", end, acquisition);
    }
}

}  // namespace

// RUN with SCH_MAX_BURST.LENGTH 2: a retune ends the stream after the next sample to be written, first with no
// boundary pending, then with a commit boundary pending that the writer is about to reach
int test_retune_run(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_run", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.max_burst = 2;
    Bank bank = lane_bank(5, 300);
    b.commit(5, bank);
    b.wait_for([&] { return b.state(5) == kRun; }, 200000, "lane 5 in RUN");
    const size_t run_mark = b.commands.size();
    b.wait_for([&] {
        int locked = 0;
        for (size_t i = run_mark; i < b.commands.size(); ++i)
            locked += b.commands[i].lane == 5 && b.commands[i].op == kOpBnd && b.commands[i].accepted;
        return locked >= 2 && b.boundary_next(5);
    }, 400000, "lock of the second commit boundary");
    b.run(500);

    // no boundary is due for another 1,900 lane samples
    unsigned epoch = b.llr_epoch(5);
    size_t mark = b.commands.size();
    uint32_t written = b.cap[5].wr;
    RetuneSeen seen = retune(b, 5, bank, mark);
    r.check(seen.end && seen.end->accepted && at_stop_point(seen.end->index, written),
            "end boundary after the next sample to be written");
    if (seen.end) std::printf("  retune with the writer at %u: END at %u\n", written, seen.end->index);
    else std::printf("  retune with the writer at %u: no END boundary\n", written);
    r.check(seen.end && seen.take >= seen.end->cycle, "commit taken at the lock of the end boundary");
    if (seen.end) check_closing(r, b, 5, epoch, seen.end->index, false, "closing record ends at the boundary");

    // a commit boundary is pending ahead of the writer, END follows its lock
    b.wait_for([&] { return b.state(5) == kRun; }, 400000, "lane 5 in RUN again");
    b.wait_for([&] { return b.cap[5].bnd_pending && b.cap[5].bnd_kind == kKindCommit; }, 400000,
               "commit boundary pending");
    const uint32_t boundary = b.cap[5].bnd;
    epoch = b.llr_epoch(5);
    mark = b.commands.size();
    written = b.cap[5].wr;
    seen = retune(b, 5, bank, mark);
    r.check(boundary <= written + 1 + model::kBurstLead, "commit boundary sent within the lead of the writer");
    uint64_t lock = 0;
    for (const auto& entry : b.locks)
        if (entry.second == 5 && seen.end && entry.first <= seen.end->cycle) lock = entry.first;
    r.check(seen.end && seen.end->accepted && seen.end->index > boundary &&
                (seen.end->index == seen.end->wr_at + 1 || seen.end->index == seen.end->wr_at) &&
                seen.end->cycle <= lock + 8,
            "end boundary after the next sample to be written at the lock of the pending boundary");
    if (seen.end)
        std::printf("  retune with the writer at %u and a boundary pending at %u: lock at cycle %llu, END at %u "
                    "sent at cycle %llu with the writer at %u\n", written, boundary, (unsigned long long)lock,
                    seen.end->index, (unsigned long long)seen.end->cycle, seen.end->wr_at);
    const std::vector<model::Record> records = records_of(b, 5, epoch);
    r.check(records.size() >= 2 && records[records.size() - 2].first_seq + records[records.size() - 2].samples ==
                                       boundary,
            "burst of the pending boundary recorded before the closing burst");
    if (seen.end) check_closing(r, b, 5, epoch, seen.end->index, false, "closing record after the pending boundary");
    b.wait_for([&] { return b.state(5) == kRun; }, 400000, "lane 5 in RUN after the second retune");
    return finish(b, 10);
}

// RECLASS: the retune ends the stream before the reclassification block end, whose boundary is not yet sent
int test_retune_reclass(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_reclass", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    Bank bank = lane_bank(2, 300);
    b.commit(2, bank);
    b.wait_for([&] { return b.state(2) == kRun; }, 200000, "lane 2 in RUN");
    b.run(2000);
    const unsigned epoch = b.llr_epoch(2);
    const size_t mark = b.commands.size();
    const uint32_t q = b.cap[2].rd;
    b.request_reclass(2, epoch, q);
    b.wait_for([&] { return b.state(2) == kReclass; }, 100, "RECLASS");
    b.wait_for([&] {
        const CapCommand* block = find_after(b, 2, kOpBlock, mark);
        return block && block->cycle + 4 < b.cycle();
    }, 1000, "reclassification block start answered");
    const uint32_t recip = model::recip_of_rate(CycAnswer{}.rate);
    const uint32_t block_end = model::block_end(model::reclass_start(q, 0), bank.ncode, recip);
    const uint32_t written = b.cap[2].wr;
    r.check(written + 1 + model::kBurstLead < block_end, "retune well before the block end");
    const RetuneSeen seen = retune(b, 2, bank, mark);
    r.check(seen.end && seen.end->accepted && at_stop_point(seen.end->index, written),
            "end boundary after the next sample to be written");
    std::printf("  retune with the writer at %u, block end %u: END at %u\n", written, block_end,
                seen.end ? seen.end->index : 0u);
    r.check(find_after(b, 2, kOpBnd, mark, kKindPause) == nullptr, "block end never sent");
    r.check(seen.end && seen.take >= seen.end->cycle, "commit taken at the lock of the end boundary");
    if (seen.end) check_closing(r, b, 2, epoch, seen.end->index, false, "closing record ends at the boundary");
    b.wait_for([&] { return b.state(2) == kRun; }, 400000, "lane 2 in RUN after the retune");
    return finish(b, 7);
}

// DECIDE: the lane is paused at the block end, so the retune is taken at once and the stream ends there
int test_retune_decide(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_decide", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    Bank bank = lane_bank(4, 300);
    b.commit(4, bank);
    b.wait_for([&] { return b.state(4) == kRun; }, 200000, "lane 4 in RUN");
    b.run(2000);

    // a base quantum of zero never covers a cumulant item, so the decision waits
    b.config.cum_quantum = 0;
    const unsigned epoch = b.llr_epoch(4);
    const size_t mark = b.commands.size();
    b.request_reclass(4, epoch, b.cap[4].rd);
    b.wait_for([&] { return b.state(4) == kDecide; }, 100000, "DECIDE");
    b.run(200);
    const CapCommand* pause = find_after(b, 4, kOpBnd, mark, kKindPause);
    const unsigned takes = b.take_count[4];
    const uint64_t written_at = b.cycle();
    RetuneSeen seen = retune(b, 4, bank, mark);
    r.check(seen.take && seen.take <= written_at + 4, "commit taken at once while paused");
    r.check(seen.end == nullptr, "no end boundary for a paused lane");
    r.check(find_after(b, 4, kOpReset, mark) != nullptr, "tkd_cap lane reset after the token");
    r.check(b.take_count[4] == takes + 1, "one take");
    if (pause) check_closing(r, b, 4, epoch, pause->index, false, "closing record ends at the block end");
    b.config.cum_quantum = 512;
    b.wait_for([&] { return b.state(4) == kRun; }, 400000, "lane 4 in RUN after the retune");
    return finish(b, 6);
}

// ACQUIRE: the acquisition block end is sent only near the writer, so a retune cuts the acquisition burst
int test_retune_acquire(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_acquire", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.settle = 3072;
    Bank bank = lane_bank(6, 300);
    const size_t start = b.commands.size();
    b.commit(6, bank);
    b.wait_for([&] { return find_after(b, 6, kOpDemod, start) != nullptr; }, 200000, "DEMOD of lane 6");
    b.run(100);
    const CapCommand* demod = find_after(b, 6, kOpDemod, start);
    const CapCommand* restart = nullptr;
    for (size_t i = start; i < b.commands.size(); ++i)
        if (b.commands[i].lane == 6 && b.commands[i].op == kOpRestart && b.commands[i].cycle < demod->cycle)
            restart = &b.commands[i];
    r.check(b.state(6) == kAcquire && restart != nullptr, "lane 6 in ACQUIRE after its capture");
    if (!restart) return finish(b, 5);
    const uint32_t recip = model::recip_of_rate(CycAnswer{}.rate);
    const uint32_t block_end =
        model::block_end(model::acquisition_start(restart->anchor, b.config.settle, recip), bank.ncode, recip);
    const unsigned epoch = b.llr_epoch(6);
    const size_t mark = b.commands.size();
    const uint32_t written = b.cap[6].wr;
    r.check(written + 1 + model::kBurstLead < block_end, "retune well before the acquisition block end");
    const RetuneSeen seen = retune(b, 6, bank, mark);
    r.check(seen.end && seen.end->accepted && at_stop_point(seen.end->index, written),
            "end boundary after the next sample to be written");
    std::printf("  retune with the writer at %u, acquisition block end %u: END at %u\n", written, block_end,
                seen.end ? seen.end->index : 0u);
    r.check(find_after(b, 6, kOpBnd, start, kKindPause) == nullptr, "acquisition block end never sent");
    if (seen.end) check_closing(r, b, 6, epoch, seen.end->index, true, "acquisition record ends at the boundary");
    const std::vector<model::Record> seen_records = records_of(b, 6, epoch);
    r.check(!seen_records.empty() && seen_records.back().first_seq == restart->index,
            "acquisition record starts at the capture start");
    return finish(b, 8);
}

// a retune in ANALYSE that cancels the lane's cyclic item in the cycle of its grant: the job is handed over and
// aborted, and never starts the capture stream
int test_cancel_grant(uint64_t seed, int argc, char** argv) {
    Bench b("sch_cancel_grant", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    Bank bank = lane_bank(1, 300);
    b.commit(1, bank);
    unsigned stale = 0;
    unsigned rounds = 0;
    for (unsigned delay = 0; delay < 16; ++delay) {
        const size_t done = b.capture_done_at[1].size();
        b.wait_for([&] { return b.capture_done_at[1].size() > done; }, 200000, "capture written");
        if (b.capture_done_at[1].size() <= done) break;
        const unsigned epoch = b.cap[1].epoch;
        b.run(delay);
        const unsigned takes = b.take_count[1];
        bank.centre += 0x100000;
        b.commit(1, bank);
        b.wait_for([&] { return b.take_count[1] > takes; }, 100, "retune taken in ANALYSE");
        const uint64_t taken = b.cycle();
        const unsigned commits = b.ddc_commits[1];
        b.wait_for([&] { return b.ddc_commits[1] > commits; }, 20000, "retune applied");
        for (const auto& start : b.ana_starts) {
            if (std::get<0>(start) + 1 >= taken && std::get<1>(start) == 1 && std::get<2>(start) == epoch) {
                ++stale;
                std::printf("  delay %u: capture stream of epoch %u started at cycle %llu, retune taken at %llu\n",
                            delay, epoch, (unsigned long long)std::get<0>(start), (unsigned long long)taken);
            }
        }
        ++rounds;
    }
    r.check(rounds == 16, "sixteen retunes after the capture");
    r.check(stale == 0, "no capture stream for a cancelled item");
    std::printf("  %u rounds, %zu cyclic jobs, %zu stream starts, %zu aborts\n", rounds, b.cyc_jobs.size(),
                b.ana_starts.size(), b.cyc_aborts.size());
    return finish(b, 2);
}

// an overflow after tkd_cap has read a commit boundary that tkd_tim has not popped: the burst up to the
// boundary closes without ERROR, and the samples from it to wr_top form the cut burst with ERROR
int test_overflow_read_boundary(uint64_t seed, int argc, char** argv) {
    Bench b("sch_overflow_read_boundary", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.max_burst = 1;
    b.config.handover = 4000;
    Bank bank = lane_bank(0, 300);
    bank.quota = 2;
    b.commit(0, bank);
    b.wait_for([&] { return b.state(0) == kRun; }, 300000, "lane 0 in RUN");
    b.run(3000);

    // the flagged sample waits in the stand-in FIFO past the overflow
    b.pop_delay[0] = 20000;
    b.wait_for([&] { return b.cap[0].bnd_pending && b.cap[0].bnd_kind == kKindCommit; }, 100000,
               "commit boundary pending");
    const uint32_t boundary = b.cap[0].bnd;
    b.wait_for([&] { return !b.cap[0].bnd_pending; }, 100000, "commit boundary read");
    b.stall_reader[0] = true;
    const unsigned epoch = b.llr_epoch(0);
    const size_t mark = b.commands.size();
    b.wait_for([&] { return !b.overflow_ends.empty(); }, 100000, "overflow");
    b.stall_reader[0] = false;
    b.wait_for([&] { return find_after(b, 0, kOpRestart, mark) != nullptr; }, 200000, "RESTART after the drain");
    if (b.overflow_ends.empty()) return finish(b, 6);
    const OverflowEnd& end = b.overflow_ends.front();
    r.check(!end.pending && end.end > boundary, "overflow end beyond the boundary already read");
    std::printf("  boundary %u read before the overflow, the burst ends at %u\n", boundary, end.end);

    const std::vector<model::Record> seen = records_of(b, 0, epoch);
    r.check(seen.size() >= 2, "records of the boundary and of the cut burst");
    if (seen.size() < 2) return finish(b, 6);
    const model::Record& first = seen[seen.size() - 2];
    const model::Record& cut = seen.back();
    const bool first_ok = first.first_seq + first.samples == boundary && first.token && !first.error;
    const bool cut_ok = cut.first_seq == boundary && cut.first_seq + cut.samples == end.end && cut.token && cut.error;
    r.check(first_ok, "burst up to the commit boundary closes without ERROR");
    r.check(cut_ok, "burst from the boundary to wr_top has ERROR");
    if (!first_ok) print_record("boundary burst", first);
    if (!cut_ok) print_record("cut burst", cut);
    r.check(cut.burst == first.burst + 1, "consecutive burst numbers");
    return finish(b, 6);
}

// a retune written while the lane drains after an overflow, with the end boundary still to be locked: the
// commit is not taken at that lock but after the drain, and the lane is tuned again
int test_overflow_retune(uint64_t seed, int argc, char** argv) {
    Bench b("sch_overflow_retune", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.max_burst = 1;
    b.config.handover = 4000;
    Bank bank = lane_bank(0, 300);
    bank.quota = 2;
    b.commit(0, bank);
    b.wait_for([&] { return b.state(0) == kRun; }, 300000, "lane 0 in RUN");
    b.run(3000);
    b.wait_for([&] { return b.cap[0].bnd_pending && b.cap[0].bnd_kind == kKindCommit; }, 100000,
               "commit boundary pending");
    b.stall_reader[0] = true;
    const size_t mark = b.commands.size();
    b.wait_for([&] { return !b.overflow_ends.empty() && b.state(0) == kDrain; }, 100000, "overflow and DRAIN");
    const unsigned commits = b.ddc_commits[0];
    const size_t locks = b.locks.size();
    const unsigned takes = b.take_count[0];
    bank.centre += 0x100000;
    b.commit(0, bank);
    b.run(100);
    r.check(b.take_count[0] == takes, "retune not taken while the end is still to be locked");
    b.stall_reader[0] = false;
    b.wait_for([&] { return b.ddc_commits[0] > commits; }, 200000, "retune applied after the drain");
    bool locked_in_drain = false;
    for (size_t i = locks; i < b.locks.size(); ++i) locked_in_drain |= b.locks[i].second == 0;
    r.check(locked_in_drain, "end of the overflow burst locked in DRAIN");
    r.check(b.take_count[0] == takes + 1 && b.ddc_commits[0] > commits && b.ddc_nco(0) == bank.centre,
            "retune taken after the drain and applied to tkd_ddc");
    std::printf("  takes %u, ddc commits %u, NCO 0x%08x expected 0x%08x\n", b.take_count[0] - takes,
                b.ddc_commits[0] - commits, b.ddc_nco(0), bank.centre);
    b.wait_for([&] { return b.state(0) == kRun; }, 400000, "lane 0 in RUN after the retune");

    // the first capture after the overflow is the one of the new tuning
    const CapCommand* restart = find_after(b, 0, kOpRestart, mark);
    r.check(restart && restart->index == 0 && restart->tune_epoch == b.ddc_epoch(0),
            "first capture after the overflow starts the new tuning at lane sample 0");
    if (restart) std::printf("  first RESTART after the overflow at lane sample %u\n", restart->index);
    return finish(b, 5);
}

namespace {

constexpr int kHeldLane = 2;
enum HeldExit { kExitError, kExitRetune, kExitReset };
const char* const kExitNames[3] = {"AXI error", "retune", "lane reset"};

// lane 2 leaves ANALYSE while tkd_cyc keeps its granted job waiting, and takes it from ready_from on; the
// return value is the cycle of the exit
uint64_t held_job_stimulus(Bench& b, HeldExit exit, uint64_t ready_from) {
    b.cyc_ready_from = ~0ull;
    b.reset();
    Bank bank = lane_bank(kHeldLane, 300);
    b.commit(kHeldLane, bank);
    b.wait_for([&] { return b.state(kHeldLane) == kAnalyse && b.top().sch_cyc_job_valid; }, 200000,
               "cyclic job of lane 2 offered");
    b.run(20);
    const uint64_t exit_at = b.cycle();
    if (exit == kExitError) b.dma_error[kHeldLane] = true;
    if (exit == kExitRetune) {
        bank.centre += 0x100000;
        b.commit(kHeldLane, bank);
    }
    if (exit == kExitReset) b.lane_reset[kHeldLane] = true;
    b.cyc_ready_from = ready_from;
    return exit_at;
}

// cycle of the first command of lane 2 after the exit that replaces its ring (RESTART, or RESET for a lane
// reset), or zero
uint64_t replace_cycle(const Bench& b, HeldExit exit, uint64_t exit_at) {
    const unsigned op = exit == kExitReset ? kOpReset : kOpRestart;
    for (const CapCommand& c : b.commands)
        if (c.lane == unsigned(kHeldLane) && c.op == op && c.cycle > exit_at) return c.cycle;
    return 0;
}

}  // namespace

namespace {

// boundaries and records of one placement of the reclassification request
struct Placement {
    uint64_t cycle = 0;
    uint32_t written = 0;
    uint32_t read = 0;
    std::vector<std::tuple<uint32_t, unsigned, bool>> boundaries;
    uint32_t block = 0;
    std::vector<model::Record> records;
};

constexpr int kLeadLane = 3;

}  // namespace

// A reclassification request at q = m - 200 is placed with the writer from 64 lane samples before the send point
// m - 64 of the next maximum burst boundary m to just after it, cycle by cycle around that point. m lies below
// q + 576, so every placement sends m as a commit boundary and starts the block at max(q + 512, m + 1).
int test_reclass_max_lead(uint64_t seed, int argc, char** argv) {
    Bench b("sch_reclass_max_lead", seed, argc, argv);
    TbResult& r = b.result();
    const Bank bank = lane_bank(kLeadLane, 300);
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const uint32_t distance =
        model::anchor_distance(bank.clen, dcode, b.config.cyc_budget, b.config.anchor_spacing);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    const uint32_t capture = model::confirm_capture(0, distance, spacing);
    const uint32_t recip = model::recip_of_rate(CycAnswer{}.rate);
    const uint32_t acquisition_end =
        model::block_end(model::acquisition_start(capture + distance, b.config.settle, recip), bank.ncode, recip);
    uint32_t first = 0;
    uint32_t m = 0;
    model::max_burst_boundary(acquisition_end, 1, first);
    model::max_burst_boundary(first, 1, m);
    const uint32_t q = m - 200;
    const bool keeps = model::reclass_keeps(q, m);
    const uint32_t start = model::reclass_start(q, keeps ? m : 0);
    const uint32_t end = model::block_end(start, bank.ncode, recip);
    r.check(keeps && start == q + 512, "model keeps m below q + 576 and starts the block at q + 512");

    // cycle in which the writer first shows each position from m - 128 to m - 56, without a request
    std::vector<uint64_t> reached(73, 0);
    {
        Bench probe("sch_reclass_max_lead_probe", seed, argc, argv);
        probe.reset();
        probe.config.max_burst = 1;
        probe.commit(kLeadLane, bank);
        probe.wait_for([&] {
            const uint32_t wr = probe.cap[kLeadLane].wr;
            if (probe.state(kLeadLane) == kRun && wr >= m - 128 && wr <= m - 56 && !reached[wr - (m - 128)])
                reached[wr - (m - 128)] = probe.cycle();
            return probe.state(kLeadLane) == kRun && wr > m - 56;
        }, 400000, "probe writer past m - 56");
    }
    r.check(reached.front() && reached[64] && reached.back(), "probe writer reaches m - 128, m - 64 and m - 56 in RUN");
    if (!reached.front() || !reached[64] || !reached.back()) return finish(b, 1);

    std::vector<uint64_t> cycles = {reached[0], reached[32], reached[63]};
    for (int offset = -3; offset <= 4; ++offset) cycles.push_back(uint64_t(int64_t(reached[64]) + offset));
    cycles.push_back(reached[68]);

    std::vector<Placement> placements;
    for (uint64_t at : cycles) {
        Bench run("sch_reclass_max_lead_run", seed, argc, argv);
        run.reset();
        run.config.max_burst = 1;
        run.commit(kLeadLane, bank);
        run.wait_for([&] { return run.cycle() + 1 >= at; }, 400000, "request cycle");
        Placement placed;
        placed.cycle = run.cycle() + 1;
        placed.written = run.cap[kLeadLane].wr;
        placed.read = run.cap[kLeadLane].rd;
        const unsigned epoch = run.llr_epoch(kLeadLane);
        const size_t mark = run.commands.size();
        run.request_reclass(kLeadLane, epoch, q);
        run.wait_for([&] {
            const CapCommand* pause = find_after(run, kLeadLane, kOpBnd, mark, kKindPause);
            const std::vector<model::Record> seen = records_of(run, kLeadLane, epoch);
            return pause && run.state(kLeadLane) == kRun && !seen.empty() &&
                   seen.back().first_seq + seen.back().samples == pause->index;
        }, 200000, "RUN after the reclassification block");
        for (const CapCommand& command : run.commands) {
            if (command.lane != unsigned(kLeadLane)) continue;
            if (command.op == kOpBnd) placed.boundaries.emplace_back(command.index, command.kind, command.accepted);
            if (command.op == kOpBlock) placed.block = command.index;
        }
        placed.records = records_of(run, kLeadLane, epoch);
        r.check(run.assertion_errors() == 0, "no assertion errors");
        placements.push_back(placed);
    }

    int mismatched = 0;
    int differing = 0;
    const std::vector<std::tuple<uint32_t, unsigned, bool>> want = {
        {acquisition_end, kKindPause, true}, {first, kKindCommit, true}, {m, kKindCommit, true}, {end, kKindPause, true}};
    for (const Placement& placed : placements) {
        std::printf("  request in cycle %llu with the writer at m - %d and the reader at m - %d:",
                    (unsigned long long)placed.cycle, int(m - placed.written), int(m - placed.read));
        for (const auto& boundary : placed.boundaries)
            std::printf(" %u(%u%s)", std::get<0>(boundary), std::get<1>(boundary), std::get<2>(boundary) ? "" : " refused");
        std::printf(", block %u, %zu records\n", placed.block, placed.records.size());
        r.check(placed.boundaries == want, "boundaries e0, e0 + 1,024, m and the block end");
        r.check(placed.block == start, "reclassification block at max(q + 512, m + 1)");
        const bool same = placed.records.size() == placements.front().records.size() &&
                          std::equal(placed.records.begin(), placed.records.end(), placements.front().records.begin(),
                                     [](const model::Record& x, const model::Record& y) { return model::same_record(x, y); });
        r.check(same, "records equal to those of the earliest placement");
        std::vector<std::pair<uint32_t, uint32_t>> spans;
        for (const model::Record& record : placed.records)
            if (!record.acquisition) spans.emplace_back(record.first_seq, record.first_seq + record.samples);
        const std::vector<std::pair<uint32_t, uint32_t>> bursts = {{acquisition_end, first}, {first, m}, {m, end}};
        r.check(spans == bursts, "bursts e0 to e0 + 1,024, to m and to the block end");
        mismatched += spans != bursts || placed.boundaries != want || placed.block != start;
        differing += !same;
    }
    std::printf("  m %u, q %u, block %u to %u; %d of %zu placements differ from the rule, %d from the earliest\n", m,
                q, start, end, mismatched, placements.size(), differing);
    return finish(b, 1 + 5 * long(cycles.size()));
}

// the handshake of a job that a lane cancelled, placed in the cycle of the lane's RESTART or RESET and around
// it: the job is taken and aborted, and no capture stream of the lane starts
int test_ana_restart_cycle(uint64_t seed, int argc, char** argv) {
    Bench b("sch_ana_restart_cycle", seed, argc, argv);
    TbResult& r = b.result();
    const int offsets[3] = {-1, 0, 1};
    for (int e = 0; e < 3; ++e) {
        const HeldExit exit = HeldExit(e);
        uint64_t replaced = 0;
        {
            Bench probe("sch_ana_restart_cycle_probe", seed, argc, argv);
            const uint64_t exit_at = held_job_stimulus(probe, exit, ~0ull);
            probe.wait_for([&] { return replace_cycle(probe, exit, exit_at) != 0; }, 300000, "ring replaced");
            replaced = replace_cycle(probe, exit, exit_at);
            r.check(probe.cyc_jobs.empty() && probe.ana_starts.empty(), "no job taken while held");
        }
        r.check(replaced != 0, "ring replaced while the job is held");
        if (!replaced) continue;
        for (int offset : offsets) {
            const uint64_t ready = uint64_t(int64_t(replaced) + offset);
            Bench probe("sch_ana_restart_cycle_probe", seed, argc, argv);
            const uint64_t exit_at = held_job_stimulus(probe, exit, ready);
            probe.run(replaced + 50 - probe.cycle());
            const uint64_t again = replace_cycle(probe, exit, exit_at);
            bool taken = false;
            for (const CycJob& job : probe.cyc_jobs) taken |= job.lane == unsigned(kHeldLane) && job.cycle == ready;
            bool aborted = false;
            for (uint64_t at : probe.cyc_aborts) aborted |= at == ready + 1;
            unsigned starts = 0;
            for (const auto& start : probe.ana_starts) starts += std::get<1>(start) == unsigned(kHeldLane);
            std::printf("  %s at cycle %llu: %s at cycle %llu, job taken at %llu (%s), aborted %s, %u stream "
                        "starts, %d assertion errors\n",
                        kExitNames[e], (unsigned long long)exit_at, exit == kExitReset ? "RESET" : "RESTART",
                        (unsigned long long)again, (unsigned long long)ready, taken ? "seen" : "not seen",
                        aborted ? "next cycle" : "no", starts, probe.assertion_errors());
            r.check(again == replaced, "the command comes in the same cycle as without the job");
            r.check(taken, "job handshake in the planned cycle");
            r.check(aborted, "the cancelled job is aborted in the next cycle");
            r.check(starts == 0, "no capture stream for the cancelled job");
            r.check(probe.assertion_errors() == 0, "no assertion errors");
        }
    }
    return finish(b, 45);
}

}  // namespace tb_sch
