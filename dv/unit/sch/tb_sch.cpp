#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>

#include "tb_sch_bench.h"
#include "tb_sch_lane.h"
#include "tb_sch_stop.h"
#include "tb_sch_wait.h"
#include "tb_sch_rate.h"

using namespace tb_sch;
namespace model = tkd_sch;

namespace {

Bank fixed_bank(int lane, uint32_t bandwidth, unsigned weight = 1) {
    Bank bank;
    bank.enable = true;
    bank.centre = 0x01000000u * unsigned(lane + 1) + 0x5678;
    bank.bandwidth = bandwidth;
    bank.base = unsigned(4 * lane);
    bank.quota = 4;
    bank.weight = weight;
    return bank;
}

const CapCommand* find_command(const Bench& b, unsigned lane, unsigned op, size_t from = 0) {
    for (size_t i = from; i < b.commands.size(); ++i)
        if (b.commands[i].lane == lane && b.commands[i].op == op) return &b.commands[i];
    return nullptr;
}

std::vector<const CapCommand*> commands_of(const Bench& b, unsigned lane, unsigned op) {
    std::vector<const CapCommand*> list;
    for (const CapCommand& c : b.commands)
        if (c.lane == lane && c.op == op) list.push_back(&c);
    return list;
}

uint32_t anchor_of(const Bench& b, const Bank& bank, unsigned dcode) {
    return model::anchor_distance(bank.clen, dcode, b.config.cyc_budget, b.config.anchor_spacing);
}

// acquisition of one lane, checked against the model from tuning to RUN
void check_acquisition(Bench& b, int lane, const Bank& bank, const CycAnswer& cyc, const CumAnswer& cum,
                       size_t command_from, size_t record_from) {
    TbResult& r = b.result();
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const uint32_t anchor = anchor_of(b, bank, dcode);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    const uint32_t second = model::confirm_capture(0, anchor, spacing);
    const uint32_t recip = model::recip_of_rate(cyc.rate);
    const uint32_t start = model::acquisition_start(second + anchor, b.config.settle, recip);
    const uint32_t end = model::block_end(start, bank.ncode, recip);

    r.check(b.ddc_dcode(lane) == dcode, "ddc dcode follows the bandwidth rule");
    r.check(b.ddc_nco(lane) == bank.centre, "ddc NCO word is CENTRE in fixed mode");
    const unsigned epoch = b.ddc_epoch(lane);

    const CapCommand* restart = find_command(b, lane, kOpRestart, command_from);
    r.check(restart != nullptr, "RESTART sent");
    if (restart) {
        r.check(restart->index == 0, "first capture starts at c = 0");
        r.check(restart->anchor == anchor, "anchor a = c + A");
        if (restart->anchor != anchor) std::printf("  anchor %u expected %u\n", restart->anchor, anchor);
        r.check(restart->clen == bank.clen, "RESTART clen");
        r.check(restart->tune_epoch == epoch, "RESTART tuning epoch is the ddc epoch");
        r.check(restart->epoch == epoch, "first capture in the tuning epoch");
    }
    const CapCommand* confirming =
        restart ? find_command(b, lane, kOpRestart, size_t(restart - b.commands.data()) + 1) : nullptr;
    r.check(confirming != nullptr, "RESTART of the confirming capture");
    if (confirming) {
        r.check(confirming->index == second, "confirming capture at max(c + R, a)");
        if (confirming->index != second) std::printf("  confirming capture %u expected %u\n", confirming->index, second);
        r.check(confirming->anchor == second + anchor, "confirming anchor");
        r.check(confirming->epoch == ((epoch + 1) & 15) && confirming->tune_epoch == epoch,
                "confirming capture in the next epoch of the same tuning");
        const CapCommand* end_cmd = find_command(b, lane, kOpEnd, command_from);
        r.check(end_cmd && end_cmd->cycle < confirming->cycle, "END of the first capture before the confirming one");
    }
    const CapCommand* block = find_command(b, lane, kOpBlock, command_from);
    const CapCommand* bnd = find_command(b, lane, kOpBnd, command_from);
    const CapCommand* demod = find_command(b, lane, kOpDemod, command_from);
    r.check(block && bnd && demod, "BLOCK, BND and DEMOD sent");
    if (block && bnd && demod) {
        r.check(block->cycle < demod->cycle && demod->cycle < bnd->cycle, "BLOCK, DEMOD, BND in order");
        r.check(bnd->wr_at + model::kBurstLead >= bnd->index, "block end sent no earlier than e - 64");
        r.check(block->index == start, "acquisition block start s = a + (SETTLE x recip) >> 13");
        if (block->index != start) std::printf("  block start %u expected %u\n", block->index, start);
        r.check(bnd->index == end, "block end e = s + (N x recip) >> 13");
        if (bnd->index != end) std::printf("  block end %u expected %u\n", bnd->index, end);
        r.check(bnd->kind == kKindPause, "block end is a pause");
    }
    r.check(find_command(b, lane, kOpResume, command_from) != nullptr, "RESUME after the decision");
    if (const CapCommand* resume = find_command(b, lane, kOpResume, command_from)) {
        uint64_t lock = 0;
        for (auto& entry : b.locks)
            if (entry.second == unsigned(lane) && entry.first < resume->cycle) lock = entry.first;
        r.check(lock && resume->cycle >= lock + 512, "RESUME at least 512 cycles after the lock");
    }
    if (!find_command(b, lane, kOpResume, command_from))
        for (size_t i = command_from; i < b.commands.size(); ++i)
            if (b.commands[i].lane == unsigned(lane))
                std::printf("  cycle %llu op %u index %u kind %u accepted %d\n",
                            (unsigned long long)b.commands[i].cycle, b.commands[i].op, b.commands[i].index,
                            b.commands[i].kind, b.commands[i].accepted);

    int jobs_seen = 0;
    for (const CycJob& job : b.cyc_jobs) {
        if (job.lane != unsigned(lane) || (job.epoch != epoch && job.epoch != ((epoch + 1) & 15))) continue;
        ++jobs_seen;
        r.check(job.clen == bank.clen && job.dcode == dcode && job.bandwidth == bank.bandwidth,
                "cyclic job fields");
    }
    r.check(jobs_seen == 2, "cyclic jobs of the first and the confirming capture");
    bool recip_seen = false;
    for (auto& request : b.recip_requests) recip_seen |= request.second == (cyc.rate >> 8);
    r.check(recip_seen, "reciprocal asked for rate >> 8");

    r.check(b.tim_rate(lane) == cyc.rate, "tkd_tim rate word");
    r.check(b.reg_rate(lane) == cyc.rate && b.analysis(lane) == model::kAnConfirmed, "RATE and STATUS.ANALYSIS");
    r.check(b.tim_recip(lane) == recip, "tkd_tim recip in U1.15");
    if (b.tim_recip(lane) != recip) std::printf("  recip %u expected %u\n", b.tim_recip(lane), recip);
    r.check(b.car_cls(lane) == cum.cls, "class committed to tkd_car");
    r.check(b.llr_noise(lane) == ((cum.noise_exp << 16) | cum.noise_mant), "decision noise to tkd_llr");

    // record of the acquisition burst
    model::Record expect;
    expect.lane = unsigned(lane);
    expect.epoch = (epoch + 1) & 15;
    expect.burst = 0;
    expect.first_seq = second;
    expect.samples = end - second;
    expect.time = model::record_time(b.t0[lane], dcode, second);
    expect.rate = cyc.rate;
    expect.offset = cyc.offset;
    expect.cls = 0;
    expect.dcode = dcode;
    expect.token = true;
    expect.acquisition = true;
    int found = 0;
    for (size_t i = record_from; i < b.records.size(); ++i) {
        const model::Record& seen = b.records[i].second;
        if (seen.lane != unsigned(lane)) continue;
        ++found;
        r.check(model::same_record(seen, expect), "acquisition record fields");
        if (!model::same_record(seen, expect))
            std::printf("  record seen: time %llu first %u samples %u rate %08x offset %08x burst %u cls %u "
                        "dcode %u epoch %u token %d acq %d rej %d err %d\n"
                        "  expected:    time %llu first %u samples %u rate %08x offset %08x burst %u cls %u "
                        "dcode %u epoch %u token %d acq %d rej %d err %d\n",
                        (unsigned long long)seen.time, seen.first_seq, seen.samples, seen.rate, seen.offset,
                        seen.burst, seen.cls, seen.dcode, seen.epoch, seen.token, seen.acquisition, seen.reject,
                        seen.error, (unsigned long long)expect.time, expect.first_seq, expect.samples,
                        expect.rate, expect.offset, expect.burst, expect.cls, expect.dcode, expect.epoch,
                        expect.token, expect.acquisition, expect.reject, expect.error);
    }
    r.check(found == 1, "one record for the acquisition burst");
}

int test_lifecycle(uint64_t seed, int argc, char** argv) {
    Bench b("sch_lifecycle", seed, argc, argv);
    b.reset();
    const Bank bank = fixed_bank(0, 300);
    const CycAnswer cyc;
    const CumAnswer cum;
    b.commit(0, bank);
    b.wait_for([&] { return b.state(0) == kRun; }, 200000, "lane 0 in RUN");
    b.run(300);
    b.result().check(b.state(0) == kRun, "lane stays in RUN");
    check_acquisition(b, 0, bank, cyc, cum, 0, 0);

    // first grant into an empty map
    model::SlotAllocator alloc;
    const unsigned n = model::slots_needed(model::decimation_code(bank.bandwidth));
    b.result().check(alloc.request(0, n) == model::SlotAllocator::kGranted, "model grants the first lane");
    b.result().check(b.calendar_mask(0) == alloc.lane_mask(0), "calendar holds the model class");
    b.result().check(b.admitted(0), "STATUS.ADMITTED");
    return finish(b, 20);
}

// lanes at D = 8 acquire one after another, the eighth is refused
int test_admit_limit(uint64_t seed, int argc, char** argv) {
    Bench b("sch_admission_limit", seed, argc, argv);
    b.reset();
    for (int l = 0; l < kLanes; ++l) b.commit(l, fixed_bank(l, 200));
    std::vector<int> order;
    std::array<bool, kLanes> seen{};
    b.wait_for(
        [&] {
            for (int l = 0; l < kLanes; ++l)
                if (!seen[l] && b.admitted(l)) {
                    seen[l] = true;
                    order.push_back(l);
                }
            return order.size() == 7;
        },
        400000, "seven lanes admitted");
    b.wait_for(
        [&] {
            for (int l = 0; l < kLanes; ++l)
                if (!b.admitted(l) && b.refusals[l]) return true;
            return false;
        },
        100000, "refusal of the eighth lane");
    model::SlotAllocator alloc;
    b.run(3000);
    int refused = -1;
    for (int l = 0; l < kLanes; ++l)
        if (!b.admitted(l)) refused = l;
    b.result().check(refused >= 0, "one lane not admitted");
    if (refused >= 0) {
        b.result().check(b.refusals[refused] > 0, "refusal event of the eighth lane");
        b.result().check(b.state(refused) == kAdmit, "refused lane stays in ADMIT");
    }
    for (int l : order) alloc.request(l, 8);
    for (int l : order)
        b.result().check(b.calendar_mask(l) == alloc.lane_mask(l), "calendar class matches the model");
    if (refused >= 0)
        b.result().check(alloc.request(refused, 8) == model::SlotAllocator::kRefused, "model refuses 64 slots");
    b.result().check(b.calendar_total() == 56, "56 slots reserved");
    int matched = 0;
    for (int l = 0; l < kLanes; ++l) matched += __builtin_popcountll(b.calendar_mask(l)) == (l == refused ? 0 : 8);
    b.result().check(matched == kLanes, "every admitted lane holds 8 slots");
    return finish(b, 8);
}

// seven lanes at D = 8, three end, a D = 4 carrier needs a repack
int test_repack(uint64_t seed, int argc, char** argv) {
    Bench b("sch_admission_repack", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    std::vector<int> order;
    std::array<bool, kLanes> seen{};
    for (int l = 0; l < 7; ++l) b.commit(l, fixed_bank(l, 200));
    b.wait_for(
        [&] {
            for (int l = 0; l < 7; ++l)
                if (!seen[l] && b.admitted(l)) {
                    seen[l] = true;
                    order.push_back(l);
                }
            return order.size() == 7;
        },
        400000, "seven lanes admitted");

    model::SlotAllocator alloc;
    for (int l : order) alloc.request(l, 8);
    b.run(200);
    for (int l = 0; l < 7; ++l) {
        r.check(b.calendar_mask(l) == alloc.lane_mask(l), "calendar class of a D = 8 lane matches the model");
        if (b.calendar_mask(l) != alloc.lane_mask(l))
            std::printf("  lane %d calendar %016llx model %016llx\n", l, (unsigned long long)b.calendar_mask(l),
                        (unsigned long long)alloc.lane_mask(l));
    }

    // reset the lanes in residues 4 to 6, so the four left cover every class modulo 4
    std::vector<int> ending;
    for (int l = 0; l < 7; ++l)
        if (alloc.lane_class(l).valid && alloc.lane_class(l).residue >= 4) ending.push_back(l);
    r.check(ending.size() == 3, "three lanes in residues 4 to 6");
    for (int l : ending) b.lane_reset[l] = true;
    b.wait_for([&] {
        for (int l : ending)
            if (b.lane_reset[l]) return false;
        return true;
    }, 20000, "lane resets done");
    for (int l : ending) alloc.release(l);
    b.run(200);
    for (int l : ending) r.check(b.calendar_mask(l) == 0, "slots of a reset lane released");

    unsigned dummy = 0;
    r.check(!alloc.find(alloc.map(), 4, dummy), "no free class modulo 4 before the carrier");
    Bank carrier = fixed_bank(7, 400);
    b.commit(7, carrier);
    b.wait_for([&] { return b.admitted(7); }, 200000, "D = 4 carrier admitted");
    const auto outcome = alloc.request(7, 16);
    r.check(outcome == model::SlotAllocator::kRepacked, "model repacks");
    b.run(300);
    for (int l = 0; l < kLanes; ++l) {
        r.check(b.calendar_mask(l) == alloc.lane_mask(l), "calendar after the repack matches the model");
        if (b.calendar_mask(l) != alloc.lane_mask(l))
            std::printf("  lane %d calendar %016llx model %016llx\n", l, (unsigned long long)b.calendar_mask(l),
                        (unsigned long long)alloc.lane_mask(l));
    }
    r.check(b.calendar_total() == 48, "48 slots reserved");
    return finish(b, 12);
}

// unknown rates only, the capture spacing follows the weights
int test_retry_share(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retry_weight_share", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.cyc_answer = [](const CycJob&) {
        CycAnswer a;
        a.status = 1;
        a.latency = 400;
        return a;
    };
    const Bank heavy = fixed_bank(0, 300, 3);
    const Bank light = fixed_bank(1, 300, 1);
    b.commit(0, heavy);
    b.commit(1, light);
    b.wait_for([&] { return b.cyc_jobs.size() >= 64; }, 3000000, "64 cyclic jobs");
    int count[2] = {0, 0};
    for (size_t i = 0; i < 64 && i < b.cyc_jobs.size(); ++i)
        if (b.cyc_jobs[i].lane < 2) ++count[b.cyc_jobs[i].lane];
    std::printf("  jobs: weight 3 lane %d, weight 1 lane %d\n", count[0], count[1]);
    r.check(count[0] >= 46 && count[0] <= 50, "weight 3 lane gets 48 of 64 jobs within two");
    r.check(count[1] >= 14 && count[1] <= 18, "weight 1 lane gets 16 of 64 jobs within two");

    // retry captures at c' = max(c + R, c + A) + G, G = 0
    for (int lane = 0; lane < 2; ++lane) {
        const Bank& bank = lane == 0 ? heavy : light;
        const auto restarts = commands_of(b, unsigned(lane), kOpRestart);
        const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, 0);
        const uint32_t a = anchor_of(b, bank, 0);
        int wrong = 0;
        for (size_t i = 1; i < restarts.size(); ++i) {
            const uint32_t c = restarts[i - 1]->index;
            const uint32_t expect = model::next_capture(c, c + a, spacing, 0);
            wrong += restarts[i]->index != expect;
            if (restarts[i]->index != expect && wrong < 3)
                std::printf("  lane %d retry %zu at %u expected %u\n", lane, i, restarts[i]->index, expect);
        }
        r.check(restarts.size() > 8 && wrong == 0, "retry capture indices follow the model");
    }
    return finish(b, 5);
}

// every requesting lane starts within seven job budgets
int test_drr_wait(uint64_t seed, int argc, char** argv) {
    Bench b("sch_drr_wait", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x8000;
    b.cyc_answer = [&](const CycJob&) {
        CycAnswer a;
        a.status = 1;
        a.latency = b.config.cyc_budget - 50;
        return a;
    };
    for (int l = 0; l < kLanes; ++l) b.commit(l, fixed_bank(l, 300, unsigned(1 + (l * 5) % 15)));
    b.wait_for([&] { return b.cyc_jobs.size() >= 48; }, 3000000, "48 cyclic jobs");
    // SPACING is the allowance for arbitration and hand-over on top of the seven jobs
    const uint64_t limit = 7ull * b.config.cyc_budget + b.config.anchor_spacing;
    uint64_t worst = 0;
    int served = 0;
    for (int l = 0; l < kLanes; ++l) {
        std::vector<uint64_t> starts;
        for (const CycJob& job : b.cyc_jobs)
            if (job.lane == unsigned(l)) starts.push_back(job.cycle);
        for (uint64_t done : b.capture_done_at[l]) {
            auto it = std::lower_bound(starts.begin(), starts.end(), done);
            if (it == starts.end()) continue;
            worst = std::max(worst, *it - done);
            ++served;
        }
    }
    std::printf("  longest wait %llu cycles, limit %llu\n", (unsigned long long)worst, (unsigned long long)limit);
    r.check(served >= 40, "queued items served");
    r.check(worst <= limit, "wait within seven job budgets");
    for (int l = 0; l < kLanes; ++l) r.check(!b.capture_done_at[l].empty(), "every lane queued an item");
    return finish(b, 10);
}

// backoff growth with consecutive failures
int test_retry_backoff(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retry_backoff", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.backoff_base = 40000;
    b.config.backoff_cap = 2;
    b.cyc_answer = [](const CycJob&) {
        CycAnswer a;
        a.status = 2;
        return a;
    };
    const Bank bank = fixed_bank(2, 200, 2);
    b.commit(2, bank);
    b.wait_for([&] { return commands_of(b, 2, kOpRestart).size() >= 6; }, 2000000, "six captures");
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const auto restarts = commands_of(b, 2, kOpRestart);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    const uint32_t a = anchor_of(b, bank, dcode);
    for (size_t i = 1; i < restarts.size(); ++i) {
        const uint32_t c = restarts[i - 1]->index;
        const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, unsigned(i), dcode);
        const uint32_t expect = model::next_capture(c, c + a, spacing, gap);
        r.check(restarts[i]->index == expect, "retry capture c' with backoff");
        if (restarts[i]->index != expect) std::printf("  retry %zu at %u expected %u\n", i, restarts[i]->index, expect);
        r.check(restarts[i]->anchor == restarts[i]->index + a, "retry anchor");
    }
    int failures = 0;
    for (auto& record : b.records) {
        const model::Record& seen = record.second;
        if (seen.lane != 2) continue;
        r.check(seen.samples == 0 && seen.acquisition && seen.error && !seen.token && !seen.reject,
                "failure before admission record flags");
        if (size_t(failures) < restarts.size()) {
            const CapCommand* restart = restarts[failures];
            r.check(seen.first_seq == restart->index && seen.epoch == restart->epoch,
                    "failure record FIRST_SEQ = c and epoch of the attempt");
            r.check(seen.time == model::record_time(b.t0[2], dcode, restart->index), "failure record timestamp");
        }
        ++failures;
    }
    r.check(failures >= 4, "records of failed attempts");
    return finish(b, 10);
}

// a result of another epoch is ignored
int test_stale_epoch(uint64_t seed, int argc, char** argv) {
    Bench b("sch_stale_result", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    bool first = true;
    b.cyc_answer = [&](const CycJob&) {
        CycAnswer a;
        if (first) a.epoch_delta = 5;
        first = false;
        return a;
    };
    const Bank bank = fixed_bank(3, 300);
    b.commit(3, bank);
    b.wait_for([&] { return !b.cyc_jobs.empty() && b.cyc_running && b.cyc_current.epoch_delta == 0; }, 100000,
               "stale result sent");
    b.run(150);
    r.check(b.state(3) == kAnalyse, "lane still in ANALYSE after the stale result");
    r.check(b.recip_requests.empty(), "no reciprocal request for the stale result");
    r.check(find_command(b, 3, kOpBlock) == nullptr, "no acquisition block after the stale result");
    b.wait_for([&] { return b.state(3) == kRun; }, 200000, "lane 3 in RUN after the real result");
    b.run(200);
    check_acquisition(b, 3, bank, CycAnswer{}, CumAnswer{}, 0, 0);
    return finish(b, 15);
}

// lane reset while two lanes run
int test_lane_reset(uint64_t seed, int argc, char** argv) {
    Bench b("sch_lane_reset_close", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.commit(0, fixed_bank(0, 300));
    b.commit(1, fixed_bank(1, 200));
    b.wait_for([&] { return b.state(0) == kRun && b.state(1) == kRun; }, 300000, "lanes 0 and 1 in RUN");
    b.run(3000);
    const unsigned old_epoch = b.llr_epoch(0);
    const unsigned other_epoch = b.llr_epoch(1);
    const size_t command_mark = b.commands.size();

    b.lane_reset[0] = true;
    const uint64_t start = b.cycle();
    b.step();
    r.check(!b.closes.empty() && b.closes.front().first == start && b.closes.front().second == 0,
            "close token in the first cycle of the reset");
    const unsigned new_epoch = b.llr_epoch(0);
    r.check(new_epoch != old_epoch, "llr epoch advances in the next cycle");
    r.check(b.dma_epoch(0) == new_epoch && b.car_epoch(0) == new_epoch && b.tim_epoch(0) == new_epoch &&
                b.cum_epoch(0) == new_epoch,
            "every demodulator view shows the new epoch");
    b.step();
    r.check(b.status_epoch(0) == new_epoch, "STATUS.EPOCH shows the new epoch one cycle later");
    r.check(b.llr_epoch(1) == other_epoch, "lane 1 epoch untouched");
    b.wait_for([&] { return !b.lane_reset[0]; }, 20000, "reset done");
    const CapCommand* reset = find_command(b, 0, kOpReset, command_mark);
    r.check(reset && reset->epoch == new_epoch, "RESET to tkd_cap with the new epoch");
    r.check(b.closes.size() == 1, "one close token");

    // a commit in the first cycle after the reset
    b.commit(0, fixed_bank(0, 300));
    const unsigned takes = b.take_count[0];
    b.wait_for([&] { return b.take_count[0] > takes; }, 4, "commit taken right after the reset");
    b.run(200);
    r.check(b.calendar_mask(0) == 0, "slots of lane 0 released");
    r.check(b.state(1) == kRun, "lane 1 stays in RUN");
    b.wait_for([&] { return b.state(0) == kRun; }, 300000, "lane 0 back in RUN");
    r.check(b.llr_epoch(1) == other_epoch, "lane 1 epoch untouched at the end");
    return finish(b, 14);
}

// rst_n in mid traffic, then a fresh start
int test_global_reset(uint64_t seed, int argc, char** argv) {
    Bench b("sch_global_reset", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    for (int l = 0; l < 3; ++l) b.commit(l, fixed_bank(l, 300 - 100 * (l % 2)));
    b.wait_for([&] { return b.state(0) == kRun; }, 300000, "lane 0 in RUN");
    b.run(1234);

    b.hold_reset(true);
    bool quiet = true;
    for (int i = 0; i < 5; ++i) {
        b.step();
        quiet &= !b.top().sch_cap_cmd_valid && !b.top().sch_cyc_job_valid && !b.top().sch_cum_job_valid &&
                 !b.top().sch_dma_rec_valid && !b.top().sch_tim_cal_we && !b.top().sch_llr_close_valid;
    }
    r.check(quiet, "no command, job, record or calendar write in reset");
    b.hold_reset(false);
    b.active.fill(Bank{});
    b.pending_valid.fill(false);
    b.lane_reset.fill(false);
    const size_t command_mark = b.commands.size();
    const size_t record_mark = b.records.size();
    b.cyc_jobs.clear();
    b.recip_requests.clear();

    // a commit in the first cycle after rst_n
    const Bank bank = fixed_bank(0, 300);
    b.commit(0, bank);
    b.step();
    bool off = true;
    for (int l = 0; l < kLanes; ++l) off &= b.state(l) == kOff && b.status_epoch(l) == 0 && !b.admitted(l);
    r.check(off, "every lane OFF with epoch 0 after rst_n");
    b.wait_for([&] { return b.take_count[0] > 0 || !b.pending_valid[0]; }, 4, "commit taken after rst_n");
    b.wait_for([&] { return b.state(0) == kRun; }, 300000, "lane 0 in RUN after rst_n");
    b.run(300);
    bool others_quiet = true;
    for (size_t i = command_mark; i < b.commands.size(); ++i) others_quiet &= b.commands[i].lane == 0;
    for (size_t i = record_mark; i < b.records.size(); ++i) others_quiet &= b.records[i].second.lane == 0;
    r.check(others_quiet, "no command or record of another lane after rst_n");
    r.check(b.ddc_epoch(0) == 1, "first tuning after rst_n has epoch 1");
    check_acquisition(b, 0, bank, CycAnswer{}, CumAnswer{}, command_mark, record_mark);
    return finish(b, 20);
}

// auto lanes claim the strongest unclaimed entries in lane order
int test_claim(uint64_t seed, int argc, char** argv) {
    Bench b("sch_auto_claim", seed, argc, argv);
    TbResult& r = b.result();
    b.table = {{100, 300, 50}, {900, 200, 80}, {1700, 120, 80}, {2500, 60, 20}};
    b.table_count = 4;
    b.reset();
    for (int l = 0; l < 3; ++l) {
        Bank bank = fixed_bank(l, 0);
        bank.automatic = true;
        bank.centre = 0;
        b.commit(l, bank);
    }
    b.wait_for([&] { return b.ddc_commits[0] && b.ddc_commits[1] && b.ddc_commits[2]; }, 20000, "three tunings");
    std::array<int, model::kDetMax> claims;
    claims.fill(-1);
    const auto chosen = model::claim_entries(b.table, b.table_count, {0, 1, 2}, claims);
    for (int l = 0; l < 3; ++l) {
        const auto& entry = b.table[chosen[l]];
        r.check(b.ddc_nco(l) == (entry.centre << 20), "NCO word is the claimed centre << 20");
        r.check(b.ddc_dcode(l) == model::decimation_code(entry.width), "dcode of the claimed width");
        const uint64_t claim = (uint64_t(b.top().sch_reg_claim) >> (4 * chosen[l])) & 15;
        r.check(claim == (1u | (unsigned(l) << 1)), "claim field of the entry");
    }
    return finish(b, 9);
}

// an entry stays claimed while its lane is tuned within half its width of the centre, rounded down
int test_claim_near(uint64_t seed, int argc, char** argv) {
    Bench b("sch_claim_near", seed, argc, argv);
    TbResult& r = b.result();
    b.table = {{100, 300, 50}, {900, 200, 80}, {1700, 121, 80}, {2500, 60, 20}};
    b.table_count = 4;
    b.reset();
    for (int l = 0; l < 2; ++l) {
        Bank bank = fixed_bank(l, 0);
        bank.automatic = true;
        bank.centre = 0;
        b.commit(l, bank);
    }
    b.wait_for([&] { return b.ddc_commits[0] && b.ddc_commits[1]; }, 20000, "two tunings");
    std::array<int, model::kDetMax> claims;
    claims.fill(-1);
    const auto chosen = model::claim_entries(b.table, b.table_count, {0, 1}, claims);
    r.check(chosen[0] >= 0 && chosen[1] >= 0, "both lanes hold an entry");
    if (chosen[0] < 0 || chosen[1] < 0) return finish(b, 1);
    const unsigned tuned[2] = {b.table[chosen[0]].centre, b.table[chosen[1]].centre};

    auto flags = [&](int entry) { return unsigned((uint64_t(b.top().sch_reg_claim) >> (4 * entry)) & 15); };
    auto expected = [&](int entry) {
        const auto& d = b.table[entry];
        for (unsigned l = 0; l < 2; ++l) {
            if (std::abs(int(tuned[l]) - int(d.centre)) <= int(d.width / 2)) return 1u | (l << 1);
        }
        return 0u;
    };
    auto check_table = [&](const char* what) {
        b.run(8);
        for (int e = 0; e < 4; ++e) {
            if (flags(e) != expected(e)) {
                r.fail("%s: entry %d at %u width %u has claim %u, expected %u", what, e, b.table[e].centre,
                       b.table[e].width, flags(e), expected(e));
            }
            r.count_check();
        }
    };

    check_table("claimed table");
    b.table[1].centre = 1000;
    b.table[2].centre = 1640;
    check_table("centres moved to the edge of half the width");
    r.check(flags(1) != 0 && flags(2) != 0, "entries at the edge stay claimed");
    b.table[1].centre = 1001;
    b.table[2].centre = 1639;
    check_table("centres moved past half the width");
    r.check(flags(1) == 0 && flags(2) == 0, "entries past the edge are free");
    return finish(b, 14);
}

// lane 4 at D = 4 whose cyclic jobs all run past their budget, until four captures
void abort_every_job(Bench& b, const Bank& bank, uint64_t limit) {
    b.config.backoff_base = 8000;
    b.config.backoff_cap = 1;
    b.cyc_answer = [&b](const CycJob&) {
        CycAnswer a;
        a.latency = 100 * b.config.cyc_budget;
        return a;
    };
    b.commit(4, bank);
    b.wait_for([&] { return commands_of(b, 4, kOpRestart).size() >= 4; }, limit, "four captures");
}

// every capture of lane 4 after an aborted job lies at c' with x = c + A
void check_abort_retries(Bench& b, const Bank& bank, const char* what) {
    TbResult& r = b.result();
    const auto restarts = commands_of(b, 4, kOpRestart);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, 0);
    const uint32_t a = anchor_of(b, bank, 0);
    for (size_t i = 1; i < restarts.size(); ++i) {
        const uint32_t c = restarts[i - 1]->index;
        const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, unsigned(i), 0);
        const uint32_t expect = model::next_capture(c, c + a, spacing, gap);
        r.check(restarts[i]->index == expect, what);
        if (restarts[i]->index != expect) std::printf("  retry %zu at %u expected %u\n", i, restarts[i]->index, expect);
    }
}

// R = (PERIOD x RW) >> (18 + dcode) with every bit of PERIOD, here with its low 16 bits set
int test_retry_period_bits(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retry_period_bits", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x6EC00;
    const Bank bank = fixed_bank(4, 300, 3);
    abort_every_job(b, bank, 4000000);
    r.check(commands_of(b, 4, kOpRestart).size() >= 4, "four captures");
    r.check(model::retry_spacing(b.config.retry_period, bank.weight, 0) > anchor_of(b, bank, 0),
            "retry spacing longer than the anchor distance");
    check_abort_retries(b, bank, "retry at c' with the full period product");
    return finish(b, 5);
}

struct Acquisition {
    unsigned dcode = 0;
    uint32_t capture = 0;
    uint32_t anchor = 0;
    uint32_t recip = 0;
    uint32_t start = 0;
    uint32_t end = 0;
};

// the attempt whose first capture starts at capture, admitted from its confirming capture
Acquisition expected_acquisition(const Bench& b, const Bank& bank, uint32_t capture, uint32_t rate) {
    Acquisition acq;
    acq.dcode = model::decimation_code(bank.bandwidth);
    const uint32_t distance = anchor_of(b, bank, acq.dcode);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, acq.dcode);
    acq.capture = model::confirm_capture(capture, capture + distance, spacing);
    acq.anchor = acq.capture + distance;
    acq.recip = model::recip_of_rate(rate);
    acq.start = model::acquisition_start(acq.anchor, b.config.settle, acq.recip);
    acq.end = model::block_end(acq.start, bank.ncode, acq.recip);
    return acq;
}

void print_record(const char* label, const model::Record& r) {
    std::printf("  %s: time %llu first %u samples %u burst %u cls %u epoch %u token %d acq %d rej %d err %d\n", label,
                (unsigned long long)r.time, r.first_seq, r.samples, r.burst, r.cls, r.epoch, r.token, r.acquisition,
                r.reject, r.error);
}

void check_record(TbResult& r, const model::Record& seen, const model::Record& expect, const char* what) {
    const bool same = model::same_record(seen, expect);
    r.check(same, what);
    if (!same) {
        print_record("seen", seen);
        print_record("expected", expect);
    }
}

// A for every C and D at budget extremes
int test_anchor(uint64_t seed, int argc, char** argv) {
    Bench b("sch_anchor", seed, argc, argv);
    TbResult& r = b.result();
    const uint32_t budgets[3] = {1, 1000, 0xffffff};
    const uint32_t spacings[3] = {0, 1024, 0xffff};
    const uint32_t widths[8] = {400, 200, 100, 50, 25, 12, 6, 600};
    for (int round = 0; round < 3; ++round) {
        b.config.cyc_budget = budgets[round];
        b.config.anchor_spacing = spacings[round];
        b.active.fill(Bank{});
        b.pending_valid.fill(false);
        b.reset();
        const size_t mark = b.commands.size();
        std::array<Bank, kLanes> banks;
        for (int l = 0; l < kLanes; ++l) {
            banks[l] = fixed_bank(l, widths[l]);
            banks[l].clen = unsigned((l + round) % 3);
            b.commit(l, banks[l]);
        }
        b.wait_for([&] {
            for (int l = 0; l < kLanes; ++l)
                if (!find_command(b, unsigned(l), kOpRestart, mark)) return false;
            return true;
        }, 5000, "RESTART of every lane");
        for (int l = 0; l < kLanes; ++l) {
            const CapCommand* restart = find_command(b, unsigned(l), kOpRestart, mark);
            if (!restart) continue;
            const uint32_t expect = anchor_of(b, banks[l], model::decimation_code(widths[l]));
            r.check(b.ddc_dcode(l) == model::decimation_code(widths[l]), "dcode of the bandwidth");
            r.check(restart->index == 0 && restart->anchor == expect, "anchor a = c + A");
            if (restart->anchor != expect)
                std::printf("  round %d lane %d clen %u anchor %u expected %u\n", round, l, banks[l].clen,
                            restart->anchor, expect);
        }
    }
    return finish(b, 51);
}

// a job at its budget is aborted and counts as a failure with x = a
int test_budget_abort(uint64_t seed, int argc, char** argv) {
    Bench b("sch_budget_abort", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const Bank bank = fixed_bank(4, 300, 4);
    abort_every_job(b, bank, 2000000);
    const uint64_t budget = b.config.cyc_budget;
    const size_t jobs = std::min(b.cyc_jobs.size(), b.cyc_aborts.size());
    r.check(jobs >= 3, "aborted jobs");
    for (size_t i = 0; i < jobs; ++i) {
        const uint64_t ran = b.cyc_aborts[i] - b.cyc_jobs[i].cycle;
        r.check(ran >= budget && ran <= budget + 8, "abort at the job budget");
        if (ran < budget || ran > budget + 8)
            std::printf("  job %zu aborted after %llu cycles, budget %llu\n", i, (unsigned long long)ran,
                        (unsigned long long)budget);
    }
    check_abort_retries(b, bank, "retry after an abort at c'");
    return finish(b, 8);
}

// a reject ends the acquisition at the pause, x = e + ceil((512 + 8 x CUM_BUDGET) / D)
int test_retry_reject(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retry_reject", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.retry_period = 0x4000;
    b.config.backoff_base = 4000;
    b.config.backoff_cap = 3;
    b.cum_answer = [](unsigned, unsigned) {
        CumAnswer a;
        a.status = 1;
        a.cls = 15;
        return a;
    };
    const Bank bank = fixed_bank(5, 300, 1);
    b.commit(5, bank);
    b.wait_for([&] { return commands_of(b, 5, kOpRestart).size() >= 7; }, 2000000, "four attempts");
    if (commands_of(b, 5, kOpRestart).size() < 7) {
        std::printf("  lane 5 state %u\n", b.state(5));
        for (const CapCommand& c : b.commands)
            if (c.lane == 5)
                std::printf("  cycle %llu op %u index %u kind %u epoch %u accepted %d\n", (unsigned long long)c.cycle, c.op,
                            c.index, c.kind, c.epoch, c.accepted);
    }
    const auto restarts = commands_of(b, 5, kOpRestart);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, 0);
    std::vector<model::Record> seen;
    for (auto& record : b.records)
        if (record.second.lane == 5) seen.push_back(record.second);
    r.check(seen.size() >= 3, "records of rejected attempts");
    // restarts alternate between the first capture of an attempt and its confirming capture
    for (size_t i = 2; i < restarts.size(); i += 2) {
        const size_t attempt = i / 2;
        const Acquisition acq = expected_acquisition(b, bank, restarts[i - 2]->index, CycAnswer{}.rate);
        r.check(restarts[i - 1]->index == acq.capture, "confirming capture at max(c + R, a)");
        const uint32_t c = restarts[i - 1]->index;
        const uint32_t x = model::reject_index(acq.end, b.config.cum_budget, acq.dcode);
        const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, unsigned(attempt), acq.dcode);
        const uint32_t expect = model::next_capture(c, x, spacing, gap);
        r.check(restarts[i]->index == expect, "retry after a reject at c'");
        if (restarts[i]->index != expect)
            std::printf("  retry %zu at %u expected %u\n", attempt, restarts[i]->index, expect);
        const CapCommand* reset = nullptr;
        for (const CapCommand& command : b.commands)
            if (command.lane == 5 && command.op == kOpReset && command.cycle > restarts[i - 1]->cycle &&
                command.cycle < restarts[i]->cycle)
                reset = &command;
        r.check(reset != nullptr, "paused lane stopped with RESET before the retry");
        if (attempt - 1 < seen.size()) {
            model::Record expect_record;
            expect_record.lane = 5;
            expect_record.epoch = restarts[i - 1]->epoch;
            expect_record.first_seq = c;
            expect_record.samples = acq.end - c;
            expect_record.time = model::record_time(b.t0[5], acq.dcode, c);
            expect_record.rate = CycAnswer{}.rate;
            expect_record.offset = CycAnswer{}.offset;
            expect_record.dcode = acq.dcode;
            expect_record.token = true;
            expect_record.acquisition = true;
            expect_record.reject = true;
            check_record(r, seen[attempt - 1], expect_record, "record of a rejected acquisition");
        }
    }
    return finish(b, 10);
}

// maximum burst boundaries in RUN and their records
int test_max_burst(uint64_t seed, int argc, char** argv) {
    Bench b("sch_max_burst", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.max_burst = 2;
    const Bank bank = fixed_bank(6, 300);
    b.commit(6, bank);
    b.wait_for([&] { return commands_of(b, 6, kOpBnd).size() >= 5; }, 400000, "four maximum burst boundaries");
    b.run(300);
    const Acquisition acq = expected_acquisition(b, bank, 0, CycAnswer{}.rate);
    const auto bnds = commands_of(b, 6, kOpBnd);
    uint32_t previous = acq.end;
    for (size_t i = 1; i < bnds.size(); ++i) {
        r.check(bnds[i]->kind == kKindCommit && bnds[i]->index == previous + 2048, "commit boundary b + LENGTH x 1024");
        if (bnds[i]->index != previous + 2048) std::printf("  boundary %zu at %u expected %u\n", i, bnds[i]->index, previous + 2048);
        r.check(bnds[i]->wr_at + model::kBurstLead >= bnds[i]->index, "boundary sent no earlier than b - 64");
        previous = bnds[i]->index;
    }
    std::vector<model::Record> seen;
    for (auto& record : b.records)
        if (record.second.lane == 6) seen.push_back(record.second);
    r.check(seen.size() >= 4, "records of the bursts");
    uint32_t first = acq.end;
    for (size_t i = 1; i < seen.size(); ++i) {
        model::Record expect;
        expect.lane = 6;
        expect.epoch = b.llr_epoch(6);
        expect.burst = unsigned(i);
        expect.first_seq = first;
        expect.samples = 2048;
        expect.time = model::record_time(b.t0[6], acq.dcode, first);
        expect.rate = CycAnswer{}.rate;
        expect.offset = CycAnswer{}.offset;
        expect.cls = CumAnswer{}.cls;
        expect.dcode = acq.dcode;
        expect.token = true;
        check_record(r, seen[i], expect, "record of a maximum length burst");
        first += 2048;
    }
    return finish(b, 10);
}

// LENGTH 0 places no maximum burst boundary, a new LENGTH takes effect at the next boundary
int test_max_burst_zero(uint64_t seed, int argc, char** argv) {
    Bench b("sch_max_burst_zero", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.max_burst = 0;
    const Bank bank = fixed_bank(5, 300);
    b.commit(5, bank);
    b.wait_for([&] { return b.state(5) == kRun; }, 200000, "lane 5 in RUN");
    const Acquisition acq = expected_acquisition(b, bank, 0, CycAnswer{}.rate);
    uint32_t unused = 0;
    r.check(!model::max_burst_boundary(acq.end, 0, unused), "model places no boundary for LENGTH 0");

    // about 15 units of 1,024 samples at D = 4 without a boundary
    b.run(60000);
    r.check(b.cap[5].rd > acq.end + 8 * 1024, "lane read well past the block end");
    r.check(commands_of(b, 5, kOpBnd).size() == 1, "only the acquisition block end with LENGTH 0");
    size_t lane_records = 0;
    for (auto& record : b.records) lane_records += record.second.lane == 5;
    r.check(lane_records == 1, "only the acquisition record with LENGTH 0");

    // the zero latched at the decision holds, so nothing is sent or refused
    b.config.max_burst = 1;
    b.run(20000);
    const auto bnds_after = commands_of(b, 5, kOpBnd);
    r.check(bnds_after.size() == 1, "no boundary before the next lock after LENGTH changes");
    if (bnds_after.size() != 1)
        std::printf("  %zu BND commands, last at %u accepted %d\n", bnds_after.size(), bnds_after.back()->index,
                    bnds_after.back()->accepted);

    // a reclassification block end latches LENGTH 1
    const size_t mark = b.commands.size();
    const uint32_t q = b.cap[5].rd;
    b.request_reclass(5, b.llr_epoch(5), q);
    b.wait_for([&] {
        const auto list = commands_of(b, 5, kOpBnd);
        return list.size() >= 4;
    }, 200000, "two boundaries after the reclassification");
    const CapCommand* block = find_command(b, 5, kOpBlock, mark);
    const uint32_t start = model::reclass_start(q, 0);
    const uint32_t end = model::block_end(start, bank.ncode, acq.recip);
    r.check(block && block->index == start, "reclassification block start");
    std::vector<const CapCommand*> later;
    for (size_t i = mark; i < b.commands.size(); ++i)
        if (b.commands[i].lane == 5 && b.commands[i].op == kOpBnd) later.push_back(&b.commands[i]);
    uint32_t previous = end;
    r.check(later.size() >= 3 && later[0]->index == end && later[0]->kind == kKindPause, "block end boundary");
    for (size_t i = 1; i < later.size(); ++i) {
        uint32_t expect = 0;
        r.check(model::max_burst_boundary(previous, 1, expect), "model places a boundary for LENGTH 1");
        r.check(later[i]->kind == kKindCommit && later[i]->index == expect && later[i]->accepted,
                "commit boundary at the previous boundary + 1,024");
        if (later[i]->index != expect) std::printf("  boundary %zu at %u expected %u\n", i, later[i]->index, expect);
        previous = expect;
    }
    return finish(b, 12);
}

// replay while admitted and the backlog is above the threshold
int test_handover(uint64_t seed, int argc, char** argv) {
    Bench b("sch_handover", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.handover = 48;
    b.commit(0, fixed_bank(0, 200));
    b.commit(1, fixed_bank(1, 300));
    std::array<std::array<bool, 3>, 2> history{};
    long replay_cycles = 0;
    long live_cycles = 0;
    long mismatches = 0;
    for (int i = 0; i < 120000; ++i) {
        for (int l = 0; l < 2; ++l) {
            auto& h = history[l];
            h[2] = h[1];
            h[1] = h[0];
            h[0] = b.admitted(l) && b.backlog_input(l) > b.config.handover;
            const bool replay = b.replay(l);
            if (replay != h[0] && replay != h[1] && replay != h[2]) {
                if (mismatches < 3) std::printf("  lane %d replay %d at cycle %llu\n", l, replay, (unsigned long long)b.cycle());
                ++mismatches;
            }
            replay_cycles += replay;
            live_cycles += b.admitted(l) && !replay;
        }
        b.step();
    }
    std::printf("  replay %ld cycles, live %ld cycles\n", replay_cycles, live_cycles);
    r.check(mismatches == 0, "replay follows the backlog and admission");
    r.check(replay_cycles > 0 && live_cycles > 0, "both replay and live seen");
    r.check(b.state(0) == kRun && b.state(1) == kRun, "both lanes in RUN");
    return finish(b, 3);
}

// equal weights at different D get equal shares
int test_share_dcode(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retry_share_dcode", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.cyc_answer = [](const CycJob&) {
        CycAnswer a;
        a.status = 1;
        a.latency = 400;
        return a;
    };
    b.commit(0, fixed_bank(0, 300, 2));
    b.commit(1, fixed_bank(1, 200, 2));
    b.wait_for([&] { return b.cyc_jobs.size() >= 32; }, 3000000, "32 cyclic jobs");
    int count[2] = {0, 0};
    for (size_t i = 0; i < 32 && i < b.cyc_jobs.size(); ++i)
        if (b.cyc_jobs[i].lane < 2) ++count[b.cyc_jobs[i].lane];
    std::printf("  jobs: D = 4 lane %d, D = 8 lane %d\n", count[0], count[1]);
    r.check(count[0] >= 14 && count[0] <= 18 && count[1] >= 14 && count[1] <= 18, "16 to 16 within two jobs");
    return finish(b, 2);
}

// a reclassification request places a block after the guard
int test_reclass(uint64_t seed, int argc, char** argv) {
    Bench b("sch_reclass", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    int decisions = 0;
    b.cum_answer = [&](unsigned, unsigned) {
        CumAnswer a;
        if (decisions++ > 0) a.cls = 3;
        return a;
    };
    const Bank bank = fixed_bank(2, 300);
    b.commit(2, bank);
    b.wait_for([&] { return b.state(2) == kRun; }, 200000, "lane 2 in RUN");
    b.run(2000);
    const Acquisition acq = expected_acquisition(b, bank, 0, CycAnswer{}.rate);
    const size_t mark = b.commands.size();
    const uint32_t q = b.cap[2].rd;
    b.request_reclass(2, b.llr_epoch(2), q);
    b.wait_for([&] { return b.state(2) == kReclass; }, 100, "RECLASS");
    b.wait_for([&] { return b.state(2) == kRun && decisions == 2; }, 200000, "RUN after the reclassification");
    b.run(300);
    const CapCommand* block = find_command(b, 2, kOpBlock, mark);
    const CapCommand* bnd = find_command(b, 2, kOpBnd, mark);
    const uint32_t start = model::reclass_start(q, 0);
    const uint32_t end = model::block_end(start, bank.ncode, acq.recip);
    r.check(block && block->index == start, "reclassification block at max(q + 512, b + 1)");
    r.check(bnd && bnd->index == end && bnd->kind == kKindPause, "reclassification block end");
    if (block && bnd) std::printf("  block %u..%u expected %u..%u\n", block->index, bnd->index, start, end);
    r.check(b.car_cls(2) == 3, "new class committed");
    std::vector<model::Record> seen;
    for (auto& record : b.records)
        if (record.second.lane == 2) seen.push_back(record.second);
    r.check(seen.size() == 2, "acquisition and reclassified burst records");
    if (seen.size() >= 2) {
        model::Record expect;
        expect.lane = 2;
        expect.epoch = b.llr_epoch(2);
        expect.burst = 1;
        expect.first_seq = acq.end;
        expect.samples = end - acq.end;
        expect.time = model::record_time(b.t0[2], acq.dcode, acq.end);
        expect.rate = CycAnswer{}.rate;
        expect.offset = CycAnswer{}.offset;
        expect.cls = CumAnswer{}.cls;
        expect.dcode = acq.dcode;
        expect.token = true;
        check_record(r, seen[1], expect, "record of the burst before the reclassification");
    }
    return finish(b, 8);
}

// a retune in RUN drains the lane before the demodulator epoch moves
int test_drain_epoch(uint64_t seed, int argc, char** argv) {
    Bench b("sch_drain_epoch", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    Bank bank = fixed_bank(1, 300);
    b.commit(1, bank);
    b.wait_for([&] { return b.state(1) == kRun; }, 200000, "lane 1 in RUN");
    b.run(3000);
    const Acquisition acq = expected_acquisition(b, bank, 0, CycAnswer{}.rate);
    const unsigned demod_epoch = b.llr_epoch(1);
    const size_t mark = b.commands.size();
    const size_t token_mark = b.tokens.size();
    const unsigned commits = b.ddc_commits[1];
    const uint64_t t0 = b.t0[1];
    bank.centre += 0x100000;
    b.commit(1, bank);
    b.wait_for([&] { return b.state(1) == kDrain; }, 2000, "DRAIN");
    r.check(b.status_epoch(1) != demod_epoch || b.ddc_epoch(1) != demod_epoch, "current view advances at the drain");
    uint64_t moved = 0;
    b.wait_for([&] {
        if (!moved && b.llr_epoch(1) != demod_epoch) moved = b.cycle();
        return b.ddc_commits[1] > commits;
    }, 20000, "retune after the drain");
    const CapCommand* end = find_command(b, 1, kOpBnd, mark);
    // b = wr_seq is accepted too, because the page does not say in which cycle wr_seq is sampled
    r.check(end && end->kind == kKindEnd && end->accepted && (end->index == end->wr_at + 1 || end->index == end->wr_at),
            "end boundary at wr_seq + 1");
    if (end) std::printf("  end boundary %u kind %u, wr_seq %u\n", end->index, end->kind, end->wr_at);
    uint64_t token = 0;
    for (size_t i = token_mark; i < b.tokens.size(); ++i)
        if (b.tokens[i].second == 1) token = b.tokens[i].first;
    r.check(token && moved > token, "demodulator epoch moves after the record token");
    r.check(b.llr_epoch(1) == b.dma_epoch(1) && b.llr_epoch(1) == b.car_epoch(1) && b.llr_epoch(1) == b.tim_epoch(1),
            "demodulator views agree");
    std::vector<model::Record> seen;
    for (auto& record : b.records)
        if (record.second.lane == 1) seen.push_back(record.second);
    r.check(seen.size() >= 2, "record of the retuned burst");
    if (seen.size() >= 2 && end) {
        model::Record expect;
        expect.lane = 1;
        expect.epoch = demod_epoch;
        expect.burst = 1;
        expect.first_seq = acq.end;
        expect.samples = end->index - acq.end;
        expect.time = model::record_time(t0, acq.dcode, acq.end);
        expect.rate = CycAnswer{}.rate;
        expect.offset = CycAnswer{}.offset;
        expect.cls = CumAnswer{}.cls;
        expect.dcode = acq.dcode;
        expect.token = true;
        check_record(r, seen[1], expect, "record of the burst ended by the retune");
    }
    b.wait_for([&] { return b.state(1) == kRun; }, 200000, "lane 1 back in RUN");
    return finish(b, 10);
}

// commits are taken at the lock of the next boundary
int test_commit_lock(uint64_t seed, int argc, char** argv) {
    Bench b("sch_commit_lock", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.max_burst = 1;
    Bank bank = fixed_bank(3, 300);
    b.commit(3, bank);
    b.wait_for([&] { return b.state(3) == kRun; }, 200000, "lane 3 in RUN");
    b.run(100);

    // before the lock
    bank.ncode = 1;
    b.commit(3, bank);
    const unsigned takes = b.take_count[3];
    bool lock_seen = false;
    bool taken_at_lock = false;
    b.wait_for([&] {
        const bool lock = (b.top().cap_sch_boundary >> 3) & 1;
        const bool take = (b.top().sch_reg_take >> 3) & 1;
        if (take) taken_at_lock = lock;
        lock_seen |= lock;
        return b.take_count[3] > takes;
    }, 20000, "commit taken");
    r.check(lock_seen && taken_at_lock, "commit taken in the lock cycle");
    b.step();
    r.check(b.cum_ncode(3) == 1, "NCODE switched at the lock");

    // in the lock cycle; tkd_reg raises reg_sch_pending one cycle after it
    // accepts a commit, so the pending bit of this commit appears after the lock
    b.wait_for([&] { return b.boundary_next(3); }, 20000, "next lock");
    const uint64_t lock_cycle = b.cycle();
    b.step();
    bank.ncode = 2;
    b.commit(3, bank);
    const unsigned takes_before = b.take_count[3];
    b.step();
    r.check(b.take_count[3] == takes_before, "commit of the lock cycle not taken");
    b.run(2);
    r.check(b.take_count[3] == takes_before && b.pending_valid[3], "commit of the lock cycle waits");
    if (b.take_count[3] != takes_before)
        std::printf("  lock in cycle %llu, commit taken by cycle %llu\n", (unsigned long long)lock_cycle,
                    (unsigned long long)b.cycle());
    b.wait_for([&] { return b.take_count[3] > takes_before; }, 20000, "commit taken at the following lock");
    b.step();
    r.check(b.cum_ncode(3) == 2, "NCODE switched at the following lock");
    r.check(b.state(3) == kRun, "lane stays in RUN");
    return finish(b, 8);
}

// random admissions and releases against the buddy model
int test_admission_buddy(uint64_t seed, int argc, char** argv) {
    Bench b("sch_admission_buddy", seed, argc, argv);
    TbResult& r = b.result();
    std::mt19937_64 rng(seed * 7919 + 3);
    b.reset();
    const uint32_t widths[4] = {400, 200, 100, 50};
    model::SlotAllocator alloc;
    std::array<bool, kLanes> seen{};
    long compared = 0;
    for (int round = 0; round < 14; ++round) {
        const int lane = int(rng() % kLanes);
        if (b.admitted(lane) || b.state(lane) != kOff) {
            b.lane_reset[lane] = true;
            b.wait_for([&] { return !b.lane_reset[lane]; }, 20000, "lane reset done");
            alloc.release(lane);
            seen[lane] = false;
            b.run(200);
        } else {
            b.commit(lane, fixed_bank(lane, widths[rng() % 4]));
        }

        // follow grants in the order they appear
        for (int i = 0; i < 60000; ++i) {
            for (int l = 0; l < kLanes; ++l) {
                if (!seen[l] && b.admitted(l)) {
                    seen[l] = true;
                    const auto outcome = alloc.request(l, model::slots_needed(b.ddc_dcode(l)));
                    r.check(outcome != model::SlotAllocator::kRefused, "model grants what the RTL grants");
                }
            }
            b.step();
        }
        for (int l = 0; l < kLanes; ++l) {
            ++compared;
            r.check(b.calendar_mask(l) == alloc.lane_mask(l), "calendar equals the model");
            if (b.calendar_mask(l) != alloc.lane_mask(l))
                std::printf("  round %d lane %d calendar %016llx model %016llx\n", round, l,
                            (unsigned long long)b.calendar_mask(l), (unsigned long long)alloc.lane_mask(l));
        }
        for (int l = 0; l < kLanes; ++l) {
            if (b.state(l) != kAdmit) continue;
            model::SlotAllocator trial = alloc;
            r.check(trial.request(l, model::slots_needed(b.ddc_dcode(l))) == model::SlotAllocator::kRefused,
                    "a lane left in ADMIT is refused by the model");
        }
    }
    r.check(b.calendar_total() <= 56, "at most 56 slots");
    return finish(b, 100);
}

// an AXI error ends the burst like a retune and restarts acquisition at c'
int test_axi_error(uint64_t seed, int argc, char** argv) {
    Bench b("sch_axi_error", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.backoff_base = 12000;
    const Bank bank = fixed_bank(4, 300);
    b.commit(4, bank);
    b.wait_for([&] { return b.state(4) == kRun; }, 200000, "lane 4 in RUN");
    b.run(20000);
    const Acquisition acq = expected_acquisition(b, bank, 0, CycAnswer{}.rate);
    const unsigned epoch = b.llr_epoch(4);
    const size_t mark = b.commands.size();
    const unsigned commits = b.ddc_commits[4];
    b.dma_error[4] = true;
    const uint32_t x = b.cap[4].wr;
    b.step();
    b.wait_for([&] { return find_command(b, 4, kOpRestart, mark) != nullptr; }, 200000, "RESTART after the error");
    const CapCommand* end = find_command(b, 4, kOpBnd, mark);
    r.check(end && end->kind == kKindEnd && end->accepted && (end->index == end->wr_at + 1 || end->index == end->wr_at),
            "end boundary at wr_seq + 1");
    const CapCommand* restart = find_command(b, 4, kOpRestart, mark);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, acq.dcode);
    const uint32_t expect =
        model::next_capture(acq.capture, x, spacing,
                            model::backoff(b.config.backoff_base, b.config.backoff_cap, 1, acq.dcode));
    if (restart) {
        // x is wr_seq in the cycle the error is seen, one cycle of slack for a sample written in between
        const bool close = restart->index == expect || restart->index == expect + 1;
        r.check(close, "retry at c' with x the next sample to be written");
        if (!close) std::printf("  retry at %u expected %u\n", restart->index, expect);
        r.check(restart->epoch != epoch, "new epoch for the retry");
    }
    r.check(b.ddc_commits[4] == commits, "no retune for an AXI error");
    std::vector<model::Record> seen;
    for (auto& record : b.records)
        if (record.second.lane == 4) seen.push_back(record.second);
    r.check(seen.size() >= 2, "record of the burst ended by the error");
    if (seen.size() >= 2 && end) {
        model::Record rec;
        rec.lane = 4;
        rec.epoch = epoch;
        rec.burst = 1;
        rec.first_seq = acq.end;
        rec.samples = end->index - acq.end;
        rec.time = model::record_time(b.t0[4], acq.dcode, acq.end);
        rec.rate = CycAnswer{}.rate;
        rec.offset = CycAnswer{}.offset;
        rec.cls = CumAnswer{}.cls;
        rec.dcode = acq.dcode;
        rec.token = true;
        rec.error = true;
        check_record(r, seen[1], rec, "record of the burst ended by the error");
    }
    return finish(b, 6);
}

// An AXI error in the END of a first capture kept for confirmation fails the attempt: the candidate is
// dropped, a failed attempt is counted, and the next capture is a first capture at c' = max(c + R, x) + G.
int test_error_confirm_end(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_confirm_end", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.backoff_base = 12000;
    const int lane = 3;
    b.cyc_answer = [](const CycJob&) {
        CycAnswer answer;
        answer.quality = model::kConfirmQuality - 1;
        return answer;
    };
    const Bank bank = fixed_bank(lane, 300);
    const size_t mark = b.commands.size();
    b.commit(lane, bank);
    b.wait_for([&] { return !b.cyc_jobs.empty() && find_command(b, lane, kOpEnd, mark) != nullptr; }, 400000,
               "END of the first capture");
    const CapCommand* first = find_command(b, lane, kOpRestart, mark);
    const unsigned epoch = b.dma_epoch(lane);
    const size_t retries = b.retry_events.size();
    const size_t end_mark = b.commands.size();
    r.check(first && epoch == first->epoch, "the error comes before the epoch step of the END");
    b.dma_error[lane] = true;
    const uint32_t x = b.cap[lane].wr;
    b.step();

    b.wait_for([&] { return find_command(b, lane, kOpRestart, end_mark) != nullptr; }, 400000, "the next RESTART");
    r.check(b.retry_events.size() == retries + 1, "one failed attempt");
    const CapCommand* next = find_command(b, lane, kOpRestart, end_mark);
    if (first && next) {
        const unsigned dcode = 0;
        const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
        const uint32_t expect = model::next_capture(
            first->index, x, spacing, model::backoff(b.config.backoff_base, b.config.backoff_cap, 1, dcode));
        const bool close = next->index == expect || next->index == expect + 1;
        r.check(close, "the next capture at c' with the backoff");
        if (!close) std::printf("  next capture at %u expected %u\n", next->index, expect);
    }
    bool failure_record = false;
    for (auto& record : b.records) failure_record |= record.second.lane == unsigned(lane);
    r.check(!failure_record, "no failure record for the attempt with the error");

    // the candidate was dropped, so two more captures confirm the rate
    b.wait_for([&] { return b.state(lane) == kRun; }, 2000000, "lane 3 in RUN");
    r.check(b.cyc_jobs.size() == 3, "a new first capture and its confirming capture");
    return finish(b, 5);
}

// Error responses of the previous epoch, answered in ACQUIRE of a new tuning and again in RUN. tkd_sch
// ignores them: no end boundary, no epoch step, no failed attempt, and the stream goes on.
int test_error_ended_epoch(uint64_t seed, int argc, char** argv) {
    Bench b("sch_error_ended_epoch", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const Bank bank = fixed_bank(4, 300);
    b.commit(4, bank);
    b.wait_for([&] { return b.state(4) == kAcquire; }, 200000, "lane 4 in ACQUIRE");
    const unsigned epoch = b.llr_epoch(4);
    const size_t mark = b.commands.size();
    const size_t retries = b.retry_events.size();
    b.dma_error_epoch[4] = int((epoch + 15) & 15);
    b.dma_error[4] = true;
    b.step();
    b.wait_for([&] { return b.state(4) == kRun; }, 200000, "lane 4 in RUN after the error");
    b.run(5000);
    b.dma_error_epoch[4] = int((epoch + 14) & 15);
    b.dma_error[4] = true;
    b.step();
    b.run(20000);

    r.check(b.state(4) == kRun, "the lane stays in RUN");
    r.check(b.llr_epoch(4) == epoch && b.dma_epoch(4) == epoch, "no epoch step");
    r.check(b.retry_events.size() == retries, "no failed attempt");
    r.check(find_command(b, 4, kOpRestart, mark) == nullptr, "no RESTART");
    const CapCommand* end = find_command(b, 4, kOpBnd, mark);
    r.check(end == nullptr || end->kind != kKindEnd, "no end boundary");
    bool error_record = false;
    for (auto& record : b.records) error_record |= record.second.lane == 4 && record.second.error;
    r.check(!error_record, "no record with ERROR");
    return finish(b, 6);
}

// a cumulant job at its budget is aborted, the retry uses x = a
int test_cum_abort(uint64_t seed, int argc, char** argv) {
    Bench b("sch_cum_abort", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.cum_budget = 300;
    b.config.retry_period = 0x1000;
    b.config.backoff_base = 200000;
    b.config.backoff_cap = 0;
    b.cum_answer = [](unsigned, unsigned) {
        CumAnswer a;
        a.latency = 5000;
        return a;
    };
    const Bank bank = fixed_bank(6, 200, 2);
    b.commit(6, bank);
    b.wait_for([&] { return commands_of(b, 6, kOpRestart).size() >= 5; }, 2000000, "three attempts");
    r.check(b.cum_jobs.size() >= 2 && b.cum_aborts.size() >= 2, "cumulant jobs aborted");
    for (size_t i = 0; i < b.cum_jobs.size() && i < b.cum_aborts.size(); ++i) {
        const uint64_t ran = b.cum_aborts[i] - b.cum_jobs[i].first;
        r.check(ran >= b.config.cum_budget && ran <= b.config.cum_budget + 8, "abort at the cumulant budget");
        if (ran < b.config.cum_budget || ran > b.config.cum_budget + 8)
            std::printf("  job %zu aborted after %llu cycles\n", i, (unsigned long long)ran);
    }
    const auto restarts = commands_of(b, 6, kOpRestart);
    const unsigned dcode = model::decimation_code(bank.bandwidth);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, bank.weight, dcode);
    const uint32_t a = anchor_of(b, bank, dcode);
    int on_time = 0;
    for (size_t i = 1; i < restarts.size(); ++i) {
        // odd captures confirm the rate of the one before, even ones retry after an abort
        const uint32_t c = restarts[i - 1]->index;
        const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, unsigned(i / 2), dcode);
        const uint32_t expect =
            i % 2 ? model::confirm_capture(c, c + a, spacing) : model::next_capture(c, c + a, spacing, gap);
        // a c' already written moves to wr_seq + 64, with wr_seq taken some cycles before the command
        const bool late = restarts[i]->wr_at + 64 > expect;
        on_time += !late;
        const bool ok = late ? restarts[i]->index >= restarts[i]->wr_at && restarts[i]->index <= restarts[i]->wr_at + 64
                             : restarts[i]->index == expect;
        r.check(ok, "retry after a cumulant abort");
        if (!ok)
            std::printf("  retry %zu at %u expected %u (wr_seq %u)\n", i, restarts[i]->index, expect, restarts[i]->wr_at);
    }
    r.check(on_time >= 3, "captures placed by the rule rather than by a late restart");
    return finish(b, 6);
}

// a refused lane overflows its ring, x is the first sample not written
int test_overflow_refused(uint64_t seed, int argc, char** argv) {
    Bench b("sch_overflow_refused", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.backoff_base = 8000;
    for (int l = 0; l < kLanes; ++l) b.commit(l, fixed_bank(l, 200, 15));
    b.wait_for([&] { return !b.overflows.empty(); }, 400000, "overflow of the refused lane");
    if (b.overflows.empty()) return finish(b, 6);
    const auto [pulse, lane, written] = b.overflows.front();
    const size_t mark = b.commands.size();
    r.check(!b.admitted(int(lane)), "the overflowing lane holds no slots");
    b.step();
    uint32_t x = 0;
    b.wait_for([&] { return b.cycle() > pulse; }, 10, "overflow pulse");
    x = b.cap[lane].wr;
    b.wait_for([&] { return find_command(b, lane, kOpRestart, mark) != nullptr; }, 100000, "RESTART after the overflow");
    const CapCommand* restart = find_command(b, lane, kOpRestart, mark);
    const auto restarts = commands_of(b, lane, kOpRestart);
    const unsigned dcode = model::decimation_code(200);
    const uint32_t spacing = model::retry_spacing(b.config.retry_period, 15, dcode);
    const uint32_t gap = model::backoff(b.config.backoff_base, b.config.backoff_cap, 1, dcode);
    if (restart && restarts.size() >= 2) {
        const uint32_t c = restarts[restarts.size() - 2]->index;
        // one sample of slack, x may be taken before or after a write of the pulse cycle
        const uint32_t expect = model::next_capture(c, x, spacing, gap);
        const bool close = restart->index == expect || restart->index + 1 == expect;
        r.check(close, "retry at c' with x the first sample not written");
        if (!close) std::printf("  retry at %u expected %u (x %u, written %u)\n", restart->index, expect, x, written);
    }
    bool record_ok = false;
    for (auto& record : b.records) {
        const model::Record& seen = record.second;
        if (seen.lane != lane || record.first < pulse) continue;
        record_ok = restarts.size() >= 2 && seen.first_seq == restarts[restarts.size() - 2]->index &&
                    seen.samples == 0 && seen.rate == 0 && seen.offset == 0 && seen.acquisition && seen.error &&
                    !seen.token;
        if (!record_ok) print_record("seen", seen);
        break;
    }
    r.check(record_ok, "record of a failure before admission");
    return finish(b, 6);
}

// overflows in RUN, SAMPLE_COUNT ends at the sample tkd_cap delivers last
int test_overflow_count(uint64_t seed, int argc, char** argv) {
    Bench b("sch_overflow_count", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    b.config.max_burst = 4;
    b.config.handover = 4000;
    Bank pending_lane = fixed_bank(0, 300);
    Bank open_lane = fixed_bank(1, 300);
    open_lane.quota = 2;
    b.commit(0, pending_lane);
    b.commit(1, open_lane);
    b.wait_for([&] { return b.state(0) == kRun && b.state(1) == kRun; }, 300000, "lanes 0 and 1 in RUN");
    b.run(3000);

    // lane 0 stops reading with a commit boundary pending, lane 1 with none
    b.wait_for([&] { return b.cap[0].bnd_pending && b.cap[0].bnd_kind == kKindCommit; }, 100000,
               "commit boundary pending on lane 0");
    b.stall_reader[0] = true;
    b.wait_for([&] { return !b.cap[1].bnd_pending; }, 100000, "no boundary pending on lane 1");
    b.stall_reader[1] = true;
    const unsigned epochs[2] = {b.llr_epoch(0), b.llr_epoch(1)};
    const size_t mark = b.commands.size();
    b.wait_for([&] { return b.overflow_ends.size() >= 2; }, 200000, "overflow of both lanes");
    b.stall_reader.fill(false);
    b.wait_for([&] {
        return find_command(b, 0, kOpRestart, mark) != nullptr && find_command(b, 1, kOpRestart, mark) != nullptr;
    }, 400000, "RESTART of both lanes after the drain");

    for (const OverflowEnd& end : b.overflow_ends) {
        if (end.lane > 1) continue;
        const unsigned lane = end.lane;
        r.check(!end.paused, "overflow while reading");
        r.check(b.end_read[lane] == end.end, "stand-in read up to the end it placed");
        const uint32_t expect = model::overflow_end(model::overflow_top(end.anchor, end.wr), end.pending, end.boundary);
        r.check(expect == end.end, "model end of the overflow burst");
        std::printf("  lane %u: wr_seq %u, boundary %s %u, end %u, model %u\n", lane, end.wr,
                    end.pending ? "pending at" : "none,", end.boundary, end.end, expect);
        std::vector<model::Record> seen;
        for (auto& record : b.records)
            if (record.second.lane == lane && record.second.epoch == epochs[lane]) seen.push_back(record.second);
        r.check(seen.size() >= 2, "records of the epoch");
        if (seen.size() < 2) continue;
        const model::Record& last = seen.back();
        const model::Record& before = seen[seen.size() - 2];
        r.check(last.error && last.token && !last.acquisition, "overflow record flags");
        r.check(last.first_seq == before.first_seq + before.samples, "overflow burst follows the previous burst");
        r.check(last.first_seq + last.samples == end.end, "SAMPLE_COUNT ends at the last delivered sample");
        if (last.first_seq + last.samples != end.end) {
            print_record("seen", last);
            std::printf("  lane %u delivered up to %u\n", lane, end.end);
        }
        const CapCommand* restart = find_command(b, lane, kOpRestart, mark);
        r.check(restart && restart->epoch != epochs[lane], "retry with a new epoch");
    }
    const CapCommand* bnd0 = nullptr;
    const uint64_t first_overflow = b.overflow_ends.empty() ? b.cycle() : b.overflow_ends.front().cycle;
    for (const CapCommand* command : commands_of(b, 0, kOpBnd))
        if (command->cycle < first_overflow && command->accepted) bnd0 = command;
    for (const OverflowEnd& end : b.overflow_ends)
        if (end.lane == 0) r.check(bnd0 && end.end == bnd0->index, "lane 0 ends at its pending boundary");
    return finish(b, 16);
}

// an overflow in RECLASS ends the class in force, the next attempts carry none
int test_overflow_class(uint64_t seed, int argc, char** argv) {
    Bench b("sch_overflow_class", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.allow_overflow = true;
    bool failing = false;
    b.cyc_answer = [&](const CycJob&) {
        CycAnswer a;
        if (failing) a.status = 1;
        return a;
    };
    const Bank bank = fixed_bank(1, 300);
    b.commit(1, bank);
    b.wait_for([&] { return b.state(1) == kRun; }, 300000, "lane 1 in RUN");
    b.run(2000);
    r.check(b.status_class(1) == CumAnswer{}.cls, "STATUS.CLASS in RUN");

    // reclassification block, then the reader stops until the ring overflows
    b.request_reclass(1, b.llr_epoch(1), b.cap[1].rd);
    b.wait_for([&] { return b.state(1) == kReclass; }, 100, "RECLASS");
    const unsigned epoch = b.llr_epoch(1);
    const size_t record_mark = b.records.size();
    b.stall_reader[1] = true;
    b.wait_for([&] { return !b.overflows.empty() || b.state(1) != kReclass; }, 400000, "overflow in RECLASS");
    r.check(!b.overflows.empty(), "ring overflow while the lane is in RECLASS");
    if (b.overflows.empty()) return finish(b, 10);
    failing = true;
    b.stall_reader[1] = false;
    b.wait_for([&] { return b.state(1) == kBackoff || b.state(1) == kCapture; }, 400000, "lane 1 leaves DRAIN");

    // every state before the next admission
    unsigned wrong_status = 0;
    unsigned failures = 0;
    b.wait_for([&] {
        const unsigned state = b.state(1);
        if ((state == kBackoff || state == kCapture || state == kAnalyse) && b.status_class(1) != 0) ++wrong_status;
        for (size_t i = record_mark; i < b.records.size(); ++i)
            if (b.records[i].second.lane == 1 && b.records[i].second.epoch != epoch) failures = 1;
        return failures != 0;
    }, 2000000, "failure record of the attempt after the overflow");
    r.check(wrong_status == 0, "STATUS.CLASS reads none in BACKOFF, CAPTURE and ANALYSE after the overflow");
    if (wrong_status) std::printf("  %u cycles with a class in force before admission\n", wrong_status);
    failing = false;
    b.wait_for([&] { return b.state(1) == kRun; }, 2000000, "lane 1 in RUN again");
    b.run(2000);

    // the cut burst keeps the class, the later acquisition records carry none
    unsigned cut = 0;
    unsigned acquisitions = 0;
    for (size_t i = record_mark; i < b.records.size(); ++i) {
        const model::Record& seen = b.records[i].second;
        if (seen.lane != 1) continue;
        if (seen.epoch == epoch) {
            ++cut;
            r.check(seen.cls == CumAnswer{}.cls && seen.error && !seen.acquisition, "record of the cut burst");
            continue;
        }
        r.check(seen.acquisition, "only acquisition records after the overflow");
        r.check(seen.cls == 0, "acquisition record after the overflow carries no class");
        if (seen.cls != 0 || !seen.acquisition) print_record("seen", seen);
        ++acquisitions;
    }
    std::printf("  %u records of the cut epoch %u, %u acquisition records after it\n", cut, epoch, acquisitions);
    r.check(cut >= 1, "record of the burst cut by the overflow");
    r.check(acquisitions >= 2, "failure and acquisition records after the overflow");
    r.check(b.status_class(1) == CumAnswer{}.cls, "STATUS.CLASS of the new decision");
    return finish(b, 12);
}

// a record token that never comes ends DRAIN after 2^22 cycles
int test_drain_expire(uint64_t seed, int argc, char** argv) {
    Bench b("sch_drain_expire", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const Bank bank = fixed_bank(3, 300);
    b.commit(3, bank);
    b.wait_for([&] { return b.state(3) == kRun; }, 200000, "lane 3 in RUN");
    b.run(3000);
    const unsigned old_epoch = b.llr_epoch(3);
    const size_t mark = b.commands.size();
    b.drop_tokens[3] = true;
    b.dma_error[3] = true;
    b.wait_for([&] { return b.state(3) == kDrain; }, 20000, "DRAIN after the error");
    const uint64_t entered = b.cycle();
    const size_t retries = b.retry_events.size();
    const uint64_t limit = model::kDrainLimit;
    b.run(limit - 200);
    r.check(b.state(3) == kDrain && b.llr_epoch(3) == old_epoch, "lane waits in DRAIN up to the bound");
    r.check(b.retry_events.size() == retries, "no event before the bound");
    const size_t expiries = b.expire_events.size();
    const size_t closes = b.closes.size();
    b.wait_for([&] { return b.retry_events.size() > retries; }, 1000, "failed attempt event at the bound");
    if (b.retry_events.size() > retries) {
        // the close token of the owed record goes out at the bound, its token comes back before the reset
        const uint64_t at = b.retry_events[retries].first;
        r.check(b.retry_events[retries].second == 3, "event of lane 3");
        r.check(at >= entered + limit - 1 && at <= entered + limit + 64, "event 2^22 cycles after DRAIN");
        std::printf("  event %llu cycles after DRAIN\n", (unsigned long long)(at - entered));
        r.check(b.expire_events.size() == expiries + 1 && b.expire_events.back().first == at &&
                    b.expire_events.back().second == 3,
                "expiry event with the failed attempt");
    }
    r.check(b.closes.size() == closes + 1 && b.closes.back().second == 3 &&
                b.closes.back().first + 8 >= entered + limit,
            "close token of the lane at the bound");
    if (!b.closes.empty())
        std::printf("  %zu close tokens, the last for lane %u %llu cycles after DRAIN\n", b.closes.size() - closes,
                    b.closes.back().second, (unsigned long long)(b.closes.back().first - entered));
    const CapCommand* reset = find_command(b, 3, kOpReset, mark);
    r.check(reset != nullptr, "tkd_cap lane reset at the bound");
    r.check(reset && !b.closes.empty() && reset->cycle > b.closes.back().first, "close token before the lane reset");
    const unsigned new_epoch = b.llr_epoch(3);
    r.check(new_epoch != old_epoch, "demodulator epoch moves on");
    r.check(reset && reset->epoch == new_epoch, "RESET carries the new epoch");
    b.drop_tokens[3] = false;
    b.wait_for([&] { return find_command(b, 3, kOpRestart, mark) != nullptr; }, 300000, "RESTART after the bound");
    const CapCommand* restart = find_command(b, 3, kOpRestart, mark);
    r.check(restart && restart->epoch == new_epoch, "retry in the new epoch");
    b.wait_for([&] { return b.state(3) == kRun; }, 300000, "lane 3 back in RUN");
    r.check(b.calendar_total() == model::slots_needed(0), "slots held once after the retry");
    return finish(b, 15);
}

// a paused lane whose block end token never comes leaves the wait for RESET at the bound
int test_halt_expire(uint64_t seed, int argc, char** argv) {
    Bench b("sch_halt_expire", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    // the paused lane stops reading, so its ring overflows while it waits
    b.allow_overflow = true;
    b.cum_answer = [](unsigned, unsigned) {
        CumAnswer a;
        a.latency = 5000;
        return a;
    };
    const Bank bank = fixed_bank(6, 300);
    b.commit(6, bank);
    b.wait_for([&] { return b.state(6) == kAcquire; }, 200000, "lane 6 in ACQUIRE");
    b.drop_tokens[6] = true;
    const unsigned old_epoch = b.llr_epoch(6);
    const size_t mark = b.commands.size();
    b.wait_for([&] { return !b.cum_aborts.empty(); }, 200000, "cumulant job aborted at its budget");
    b.wait_for([&] { return b.state(6) == kDrain; }, 100, "waiting for the block end token");
    const uint64_t entered = b.cycle();
    const size_t retries = b.retry_events.size();
    const uint64_t limit = model::kDrainLimit;
    b.run(limit - 200);
    r.check(b.state(6) == kDrain && b.llr_epoch(6) == old_epoch, "lane waits for the token up to the bound");
    r.check(find_command(b, 6, kOpReset, mark) == nullptr, "no RESET before the bound");
    b.wait_for([&] { return b.retry_events.size() > retries; }, 1000, "failed attempt event at the bound");
    if (b.retry_events.size() > retries) {
        const uint64_t at = b.retry_events[retries].first;
        r.check(at >= entered + limit - 2 && at <= entered + limit + 64, "event 2^22 cycles after the wait began");
        std::printf("  event %llu cycles after the wait began\n", (unsigned long long)(at - entered));
        r.check(!b.expire_events.empty() && b.expire_events.back().first == at && b.expire_events.back().second == 6,
                "expiry event with the failed attempt");
    }
    const CapCommand* reset = find_command(b, 6, kOpReset, mark);
    const unsigned new_epoch = b.llr_epoch(6);
    r.check(new_epoch != old_epoch, "demodulator epoch moves on");
    r.check(reset && reset->epoch == new_epoch, "RESET with the new epoch at the bound");
    b.drop_tokens[6] = false;
    b.wait_for([&] { return find_command(b, 6, kOpRestart, mark) != nullptr; }, 300000, "RESTART after the bound");
    const CapCommand* restart = find_command(b, 6, kOpRestart, mark);
    r.check(restart && restart->epoch == new_epoch, "retry in the new epoch");
    return finish(b, 10);
}

// a ring that tkd_cap keeps refusing ends the attempt after 1,024 refusals
int test_ring_expire(uint64_t seed, int argc, char** argv) {
    Bench b("sch_ring_expire", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    Bank bank = fixed_bank(2, 300);
    bank.quota = 1;
    b.commit(2, bank);
    b.wait_for([&] { return !b.retry_events.empty(); }, 100000, "failed attempt event");
    const auto rings = commands_of(b, 2, kOpRing);
    const uint64_t event_at = b.retry_events.empty() ? b.cycle() : b.retry_events.front().first;
    if (!rings.empty()) std::printf("  event %llu cycles after the first RING\n", (unsigned long long)(event_at - rings.front()->cycle));
    size_t refused = 0;
    for (const CapCommand* ring : rings) refused += !ring->accepted && ring->cycle < event_at;
    r.check(refused == model::kRingTries, "1,024 refusals before the event");
    if (refused != model::kRingTries) std::printf("  %zu refusals before the event\n", refused);
    r.check(b.status_epoch(2) != b.ddc_epoch(2), "new epoch after the event");
    r.check(!b.expire_events.empty() && b.expire_events.front().first == event_at &&
                b.expire_events.front().second == 2,
            "expiry event with the failed attempt");
    r.check(b.closes.empty(), "no close token for a refused ring");
    const size_t mark = b.commands.size();
    b.wait_for([&] { return find_command(b, 2, kOpRing, mark) != nullptr; }, 20000, "RING sent again");
    r.check(find_command(b, 2, kOpRestart) == nullptr, "no capture without a ring");

    // a bank with a valid ring is taken in BACKOFF
    bank.quota = 4;
    b.commit(2, bank);
    b.wait_for([&] { return b.state(2) == kRun; }, 300000, "lane 2 in RUN with the new ring");
    r.check(b.retry_events.size() >= 2, "the attempt ended again before the bank was taken");
    const CapCommand* restart = find_command(b, 2, kOpRestart);
    r.check(restart && restart->epoch == b.ddc_epoch(2) && restart->tune_epoch == b.ddc_epoch(2),
            "capture in the epoch of the retune");
    return finish(b, 10);
}

// model arithmetic against hand-worked values
int test_model(uint64_t seed, int argc, char** argv) {
    Bench b("sch_model", seed, argc, argv);
    TbResult& r = b.result();
    r.check(model::decimation_code(513) == 0 && model::decimation_code(512) == 0 &&
                model::decimation_code(256) == 1 && model::decimation_code(257) == 0 &&
                model::decimation_code(8) == 6 && model::decimation_code(1) == 6 && model::decimation_code(9) == 5,
            "dcode rule");
    r.check(model::slots_needed(0) == 16 && model::slots_needed(4) == 1 && model::slots_needed(6) == 1,
            "slots per dcode");
    r.check(model::retry_weight(3) == 21845 && model::retry_weight(15) == 4369, "RW table");
    r.check(model::anchor_distance(0, 0, 1000, 1024) == 2048 + 2256, "A at D = 4");
    r.check(model::anchor_distance(1, 1, 1001, 1) == 4096 + 1002, "A rounds up");
    r.check(model::retry_spacing(0x10000, 3, 0) == 5461, "R weight 3");
    r.check(model::backoff(40000, 2, 1, 1) == 5000 && model::backoff(40000, 2, 4, 1) == 20000, "G capped");
    r.check(model::next_capture(100, 5000, 200, 7) == 5007, "c' takes x");
    r.check(model::reject_index(1000, 512, 0) == 1000 + 1152, "reject distance");
    r.check(model::recip_of_rate(0x40000000) == 32768 && model::recip_of_rate(0x80000000) == 16384,
            "recip of W = 1 and 2");
    r.check(model::recip_of_rate(0x60000000) == 21845, "recip of W = 1.5");
    r.check(model::acquisition_start(100, 256, 32768) == 100 + 1024, "four samples a symbol");
    r.check(model::block_end(0, 1, 16384) == 4096 + 8 + 8, "N = 2048 at two samples a symbol, with the margin");
    r.check(model::reclass_start(1000, 0) == 1512 && model::reclass_start(1000, 2000) == 2001, "reclass start");
    uint32_t boundary = 0;
    r.check(!model::max_burst_boundary(1000, 0, boundary), "no maximum burst boundary for LENGTH 0");
    r.check(model::max_burst_boundary(1000, 3, boundary) && boundary == 1000 + 3072, "LENGTH 3");
    r.check(model::overflow_top(100, 111) == 100 && model::overflow_top(100, 116) == 108, "overflowing word");
    r.check(model::overflow_end(108, true, 104) == 104 && model::overflow_end(108, true, 109) == 108 &&
                model::overflow_end(108, false, 0) == 108,
            "overflow end at a pending boundary within the written words");

    // buddy order of seven D = 8 lanes, then the repack of the fragmentation case
    model::SlotAllocator alloc;
    const unsigned residues[7] = {0, 4, 2, 6, 1, 5, 3};
    bool order_ok = true;
    for (int l = 0; l < 7; ++l) {
        order_ok &= alloc.request(l, 8) == model::SlotAllocator::kGranted;
        order_ok &= alloc.lane_class(l).residue == residues[l] && alloc.lane_class(l).modulus == 8;
    }
    r.check(order_ok, "buddy residues 0 4 2 6 1 5 3");
    r.check(alloc.request(7, 8) == model::SlotAllocator::kRefused && alloc.total() == 56, "limit of 56");
    alloc.release(1);
    alloc.release(3);
    alloc.release(5);
    r.check(alloc.request(7, 16) == model::SlotAllocator::kRepacked, "repack of the D = 4 carrier");
    r.check(alloc.lane_class(7).residue == 0 && alloc.lane_class(7).modulus == 4 &&
                alloc.lane_class(0).residue == 2 && alloc.lane_class(2).residue == 6 &&
                alloc.lane_class(4).residue == 1 && alloc.lane_class(6).residue == 5 && alloc.total() == 48,
            "repacked classes");

    std::array<int, model::kDetMax> claims;
    claims.fill(-1);
    const std::vector<model::Detection> table = {{1, 1, 50}, {2, 1, 80}, {3, 1, 80}, {4, 1, 20}};
    const auto chosen = model::claim_entries(table, 4, {2, 0, 1}, claims);
    r.check(chosen == std::vector<int>({1, 2, 0}), "claims in lane order, ties to the lowest entry");

    uint32_t words[8] = {};
    model::Record record;
    record.time = 0x123456789abcull;
    record.samples = 77;
    record.lane = 5;
    record.epoch = 9;
    record.error = true;
    model::pack_record(record, words);
    r.check(model::same_record(model::unpack_record(words), record) && ((words[7] >> 1) & 1), "record packing");
    (void)seed;
    return b.result().finish(22);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string test;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;

    std::map<std::string, std::function<int()>> tests;
    tests["sch_model"] = [&]() { return test_model(seed, argc, argv); };
    tests["sch_lifecycle"] = [&]() { return test_lifecycle(seed, argc, argv); };
    tests["sch_admission_limit"] = [&]() { return test_admit_limit(seed, argc, argv); };
    tests["sch_admission_repack"] = [&]() { return test_repack(seed, argc, argv); };
    tests["sch_retry_weight_share"] = [&]() { return test_retry_share(seed, argc, argv); };
    tests["sch_drr_wait"] = [&]() { return test_drr_wait(seed, argc, argv); };
    tests["sch_retry_backoff"] = [&]() { return test_retry_backoff(seed, argc, argv); };
    tests["sch_stale_result"] = [&]() { return test_stale_epoch(seed, argc, argv); };
    tests["sch_lane_reset_close"] = [&]() { return test_lane_reset(seed, argc, argv); };
    tests["sch_global_reset"] = [&]() { return test_global_reset(seed, argc, argv); };
    tests["sch_anchor"] = [&]() { return test_anchor(seed, argc, argv); };
    tests["sch_budget_abort"] = [&]() { return test_budget_abort(seed, argc, argv); };
    tests["sch_retry_reject"] = [&]() { return test_retry_reject(seed, argc, argv); };
    tests["sch_max_burst"] = [&]() { return test_max_burst(seed, argc, argv); };
    tests["sch_max_burst_zero"] = [&]() { return test_max_burst_zero(seed, argc, argv); };
    tests["sch_handover"] = [&]() { return test_handover(seed, argc, argv); };
    tests["sch_retry_share_dcode"] = [&]() { return test_share_dcode(seed, argc, argv); };
    tests["sch_reclass"] = [&]() { return test_reclass(seed, argc, argv); };
    tests["sch_drain_epoch"] = [&]() { return test_drain_epoch(seed, argc, argv); };
    tests["sch_commit_lock"] = [&]() { return test_commit_lock(seed, argc, argv); };
    tests["sch_admission_buddy"] = [&]() { return test_admission_buddy(seed, argc, argv); };
    tests["sch_axi_error"] = [&]() { return test_axi_error(seed, argc, argv); };
    tests["sch_error_ended_epoch"] = [&]() { return test_error_ended_epoch(seed, argc, argv); };
    tests["sch_error_confirm_end"] = [&]() { return test_error_confirm_end(seed, argc, argv); };
    tests["sch_cum_abort"] = [&]() { return test_cum_abort(seed, argc, argv); };
    tests["sch_overflow_refused"] = [&]() { return test_overflow_refused(seed, argc, argv); };
    tests["sch_overflow_count"] = [&]() { return test_overflow_count(seed, argc, argv); };
    tests["sch_overflow_class"] = [&]() { return test_overflow_class(seed, argc, argv); };
    tests["sch_drain_expire"] = [&]() { return test_drain_expire(seed, argc, argv); };
    tests["sch_halt_expire"] = [&]() { return test_halt_expire(seed, argc, argv); };
    tests["sch_ring_expire"] = [&]() { return test_ring_expire(seed, argc, argv); };
    tests["sch_auto_claim"] = [&]() { return test_claim(seed, argc, argv); };
    tests["sch_rate_confirm"] = [&]() { return test_rate_confirm(seed, argc, argv); };
    tests["sch_rate_mismatch"] = [&]() { return test_rate_mismatch(seed, argc, argv); };
    tests["sch_rate_certain"] = [&]() { return test_rate_certain(seed, argc, argv); };
    tests["sch_confirm_level"] = [&]() { return test_confirm_level(seed, argc, argv); };
    tests["sch_fixed_floor_late"] = [&]() { return test_floor_late(seed, argc, argv); };
    tests["sch_fixed_floor_psd_off"] = [&]() { return test_floor_psd_off(seed, argc, argv); };
    tests["sch_confirm_threshold"] = [&]() { return test_confirm_threshold(seed, argc, argv); };
    tests["sch_confirm_latch"] = [&]() { return test_confirm_latch(seed, argc, argv); };
    tests["sch_auto_gain"] = [&]() { return test_auto_gain(seed, argc, argv); };
    tests["sch_merged_carriers"] = [&]() { return test_merged_carriers(seed, argc, argv); };
    tests["sch_claim_near"] = [&]() { return test_claim_near(seed, argc, argv); };
    tests["sch_retry_period_bits"] = [&]() { return test_retry_period_bits(seed, argc, argv); };
    tests["sch_retune_run"] = [&]() { return test_retune_run(seed, argc, argv); };
    tests["sch_retune_axi_error"] = [&]() { return test_retune_axi_error(seed, argc, argv); };
    tests["sch_drain_expire_token"] = [&]() { return test_expire_token(seed, argc, argv); };
    tests["sch_drain_expire_two_owed"] = [&]() { return test_expire_two_owed(seed, argc, argv); };
    tests["sch_retune_reclass"] = [&]() { return test_retune_reclass(seed, argc, argv); };
    tests["sch_retune_decide"] = [&]() { return test_retune_decide(seed, argc, argv); };
    tests["sch_retune_acquire"] = [&]() { return test_retune_acquire(seed, argc, argv); };
    tests["sch_cancel_grant"] = [&]() { return test_cancel_grant(seed, argc, argv); };
    tests["sch_ana_restart_cycle"] = [&]() { return test_ana_restart_cycle(seed, argc, argv); };
    tests["sch_overflow_read_boundary"] = [&]() { return test_overflow_read_boundary(seed, argc, argv); };
    tests["sch_overflow_retune"] = [&]() { return test_overflow_retune(seed, argc, argv); };
    tests["sch_retune_anchor"] = [&]() { return test_retune_anchor(seed, argc, argv); };
    tests["sch_error_capture"] = [&]() { return test_error_capture(seed, argc, argv); };
    tests["sch_error_admit"] = [&]() { return test_error_admit(seed, argc, argv); };
    tests["sch_error_backoff"] = [&]() { return test_error_backoff(seed, argc, argv); };
    tests["sch_refuse_again"] = [&]() { return test_refuse_again(seed, argc, argv); };
    tests["sch_commit_capture_done"] = [&]() { return test_commit_capture_done(seed, argc, argv); };
    tests["sch_error_before_capture"] = [&]() { return test_error_before_capture(seed, argc, argv); };
    tests["sch_error_analyse"] = [&]() { return test_error_analyse(seed, argc, argv); };
    tests["sch_error_refused"] = [&]() { return test_error_refused(seed, argc, argv); };
    tests["sch_error_fail_end"] = [&]() { return test_error_fail_end(seed, argc, argv); };
    tests["sch_retune_anchor_error"] = [&]() { return test_retune_anchor_error(seed, argc, argv); };
    tests["sch_drain_restart"] = [&]() { return test_drain_restart(seed, argc, argv); };
    tests["sch_reclass_max_lead"] = [&]() { return test_reclass_max_lead(seed, argc, argv); };

    auto found = tests.find(test);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", test.empty() ? "sch_unknown_test" : test.c_str());
        return 1;
    }
    return found->second();
}
