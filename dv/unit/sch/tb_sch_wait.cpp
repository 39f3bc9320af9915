#include "tb_sch_wait.h"

#include <cstdio>
#include <vector>

#include "tb_sch_bench.h"

namespace tb_sch {

namespace {

namespace model = tkd_sch;

std::vector<model::Record> records_of(const Bench& b, unsigned lane, unsigned epoch, size_t from = 0) {
    std::vector<model::Record> list;
    for (size_t i = from; i < b.records.size(); ++i)
        if (b.records[i].second.lane == lane && b.records[i].second.epoch == epoch) list.push_back(b.records[i].second);
    return list;
}

void print_record(const char* label, const model::Record& r) {
    std::printf("  %s: first %u samples %u burst %u token %d acq %d err %d\n", label, r.first_seq, r.samples, r.burst,
                r.token, r.acquisition, r.error);
}

size_t closes_of(const Bench& b, unsigned lane) {
    size_t count = 0;
    for (const auto& close : b.closes) count += close.second == lane;
    return count;
}

}  // namespace

// an AXI error and a retune end the same burst, first the error and then the retune, then the other way round
int test_retune_axi_error(uint64_t seed, int argc, char** argv) {
    Bench b("sch_retune_axi_error", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const int lane = 5;
    Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    const char* orders[2] = {"error then retune", "retune then error"};
    for (int order = 0; order < 2; ++order) {
        b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "lane in RUN");
        b.run(3000);
        const unsigned epoch = b.llr_epoch(lane);
        const unsigned commits = b.ddc_commits[lane];
        const size_t retries = b.retry_events.size();
        const size_t mark = b.commands.size();
        bank.centre += 0x100000;
        if (order == 0) {
            b.dma_error[lane] = true;
            b.step();
            b.commit(lane, bank);
        } else {
            b.commit(lane, bank);
            b.step();
            b.dma_error[lane] = true;
        }
        b.wait_for([&] { return b.ddc_commits[lane] > commits || b.retry_events.size() > retries; }, 200000,
                   "end of the drain");
        b.run(4);
        const model::AfterDrain after = model::after_drain(true, bank.enable, true);
        std::printf("  %s: %u tunings, %zu failed attempts, NCO 0x%08x for 0x%08x\n", orders[order],
                    b.ddc_commits[lane] - commits, b.retry_events.size() - retries, b.ddc_nco(lane), bank.centre);
        r.check(after == model::AfterDrain::kTune, "the model tunes the lane after the drain");
        r.check(b.ddc_commits[lane] == commits + (after == model::AfterDrain::kTune ? 1u : 0u),
                "the retune reaches tkd_ddc");
        r.check(b.ddc_nco(lane) == bank.centre, "NCO word of the new bank");
        r.check(b.retry_events.size() == retries, "no failed attempt for a stream that a retune ended");
        const CapCommand* end = find_after(b, unsigned(lane), kOpBnd, mark, kKindEnd);
        r.check(end && end->accepted, "end boundary of the stop");
        const std::vector<model::Record> seen = records_of(b, unsigned(lane), epoch);
        r.check(!seen.empty() && seen.back().token && seen.back().error && end &&
                    seen.back().first_seq + seen.back().samples == end->index,
                "closing record with ERROR up to the end boundary");
        if (!seen.empty()) print_record("closing record", seen.back());
    }
    return finish(b, 16);
}

// the record token that the drain waited for leaves tkd_llr in the cycle in which the wait expires
int test_expire_token(uint64_t seed, int argc, char** argv) {
    Bench b("sch_drain_expire_token", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    const int lane = 3;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return b.state(lane) == kRun; }, 200000, "lane in RUN");
    b.run(3000);
    const unsigned old_epoch = b.llr_epoch(lane);
    const size_t mark = b.commands.size();
    b.drop_tokens[lane] = true;
    b.dma_error[lane] = true;
    b.wait_for([&] { return b.state(lane) == kDrain; }, 20000, "DRAIN after the error");
    const uint64_t entered = b.cycle();

    // STATUS shows DRAIN a cycle after the wait starts, and the wait expires after 2^22 - 1 cycles of it
    const uint64_t expiry = entered + model::kDrainLimit - 3;
    b.send_record_token(unsigned(lane), expiry);
    const size_t closes = closes_of(b, unsigned(lane));
    const size_t expiries = b.expire_events.size();
    b.run(model::kDrainLimit - 200);
    b.wait_for([&] { return b.expire_events.size() > expiries; }, 1000, "expiry at the bound");
    bool token_seen = false;
    for (const auto& token : b.tokens) token_seen |= token.first == expiry && token.second == unsigned(lane);
    r.check(token_seen, "record token in the cycle of the expiry");
    const bool close = model::expiry_close(1, false, true);
    std::printf("  token at %llu cycles after DRAIN, %zu close tokens, the model sends %d\n",
                (unsigned long long)(expiry - entered), closes_of(b, unsigned(lane)) - closes, int(close));
    r.check(closes_of(b, unsigned(lane)) == closes + (close ? 1u : 0u), "no close token once nothing is owed");
    r.check(b.expire_events.size() == expiries + 1, "one expiry");
    const CapCommand* reset = find_after(b, unsigned(lane), kOpReset, mark);
    r.check(reset != nullptr && b.llr_epoch(lane) != old_epoch, "tkd_cap lane reset and a new epoch at the bound");
    b.drop_tokens[lane] = false;
    b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "lane back in RUN");
    return finish(b, 7);
}

// two record tokens owed when the drain expires, of a commit boundary and of the end boundary right after it
int test_expire_two_owed(uint64_t seed, int argc, char** argv) {
    Bench b("sch_drain_expire_two_owed", seed, argc, argv);
    TbResult& r = b.result();
    b.reset();
    b.config.max_burst = 2;
    const int lane = 6;
    const Bank bank = lane_bank(lane, 300);
    b.commit(lane, bank);
    b.wait_for([&] { return b.state(lane) == kRun; }, 200000, "lane in RUN");
    b.run(3000);
    b.wait_for([&] { return b.cap[lane].bnd_pending && b.cap[lane].bnd_kind == kKindCommit; }, 400000,
               "commit boundary pending");
    const uint32_t boundary = b.cap[lane].bnd;
    const unsigned old_epoch = b.llr_epoch(lane);
    const size_t mark = b.commands.size();
    const size_t record_mark = b.records.size();
    const size_t locks = b.locks.size();
    b.drop_tokens[lane] = true;
    b.wait_for([&] {
        for (size_t i = locks; i < b.locks.size(); ++i)
            if (b.locks[i].second == unsigned(lane)) return true;
        return false;
    }, 400000, "lock of the commit boundary");
    b.dma_error[lane] = true;
    b.wait_for([&] { return b.state(lane) == kDrain; }, 20000, "DRAIN after the error");
    const size_t closes = closes_of(b, unsigned(lane));
    const size_t expiries = b.expire_events.size();
    b.run(model::kDrainLimit - 200);
    b.wait_for([&] { return b.expire_events.size() > expiries; }, 2000, "expiry at the bound");
    b.run(10);
    const CapCommand* end = find_after(b, unsigned(lane), kOpBnd, mark, kKindEnd);
    r.check(end && end->accepted && end->index > boundary, "end boundary after the commit boundary");
    const size_t sent = closes_of(b, unsigned(lane)) - closes;
    std::printf("  commit boundary %u, end boundary %u, %zu close tokens at the expiry\n", boundary,
                end ? end->index : 0u, sent);
    r.check(sent == 1, "one close token for the burst that tkd_llr holds");

    // every record with TOKEN set gets its token, from the close; the burst after it goes without one
    const std::vector<model::Record> seen = records_of(b, unsigned(lane), old_epoch, record_mark);
    unsigned with_token = 0;
    for (const model::Record& record : seen) {
        print_record("record after the last token", record);
        with_token += record.token;
    }
    r.check(seen.size() == 2, "records of the commit burst and of the end burst");
    r.check(with_token == sent, "a token for every record with TOKEN set");
    // the commit burst's token is owed at the end lock, so the model holds the end burst's fields
    const bool held = model::end_fields_held(1, false);
    r.check(held, "the model holds the fields of the end burst");
    if (seen.size() == 2 && end) {
        r.check(seen[0].token && seen[0].first_seq + seen[0].samples == boundary, "commit burst closed by the close");
        r.check(seen[1].token == !held && seen[1].error && seen[1].first_seq == boundary &&
                    seen[1].first_seq + seen[1].samples == end->index,
                "end burst written without a token, with ERROR");
    }
    b.drop_tokens[lane] = false;
    b.wait_for([&] { return b.state(lane) == kRun; }, 400000, "lane back in RUN");
    return finish(b, 9);
}

}  // namespace tb_sch
