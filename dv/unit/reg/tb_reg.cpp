#include <functional>
#include <map>

#include "tb_reg_bench.h"

using namespace tkd;

namespace {

uint16_t lane_addr(int lane, uint16_t offset) { return uint16_t(TKD_LANE_ADDR(lane, offset)); }

constexpr uint16_t kGlobalRw[] = {
    TKD_REG_INT_ENABLE,      TKD_REG_PSD_CTRL,       TKD_REG_PSD_THRESHOLD,  TKD_REG_PSD_SHAPE,
    TKD_REG_SCH_CYC_QUANTUM, TKD_REG_SCH_CUM_QUANTUM, TKD_REG_SCH_CYC_BUDGET, TKD_REG_SCH_CUM_BUDGET,
    TKD_REG_SCH_BACKOFF,     TKD_REG_SCH_ANCHOR,     TKD_REG_SCH_RETRY,      TKD_REG_SCH_HANDOVER,
    TKD_REG_SCH_MAX_BURST,   TKD_REG_SCH_SETTLE,     TKD_REG_CYC_THRESHOLD,  TKD_REG_CAR_LOOP,
    TKD_REG_CAR_STEP,        TKD_REG_LLR_MONITOR,    TKD_REG_LLR_KAPPA,      TKD_REG_TREE_CTRL};
constexpr uint16_t kGlobalRo[] = {TKD_REG_ID,        TKD_REG_VERSION,   TKD_REG_CONFIG,    TKD_REG_TIME_LO,
                                  TKD_REG_TIME_HI,   TKD_REG_INT_STATUS, TKD_REG_PSD_FLOOR, TKD_REG_DET_STATUS};
constexpr uint16_t kLaneStatus[] = {TKD_LREG_STATUS,       TKD_LREG_RATE,      TKD_LREG_OFFSET,
                                    TKD_LREG_SNR,          TKD_LREG_CNT_OVERFLOW, TKD_LREG_CNT_DROP,
                                    TKD_LREG_CNT_RETRY,    TKD_LREG_CNT_REFUSE, TKD_LREG_CNT_ERROR,
                                    TKD_LREG_RING_HEAD,    TKD_LREG_EVENT,     TKD_LREG_CTRL};
constexpr uint16_t kLaneRing[] = {TKD_LREG_RING_BASE_LO, TKD_LREG_RING_BASE_HI, TKD_LREG_RING_CTRL,
                                  TKD_LREG_RING_TAIL, TKD_LREG_RING_DOORBELL};
constexpr uint16_t kGlobalHoles[] = {0x00C, 0x018, 0x01C, 0x028, 0x030, 0x054, 0x07C, 0x0AC,
                                     0x0C4, 0x100, 0x1FC, 0x300, 0x3FC, 0x500, 0x800, 0xFFC};
constexpr uint16_t kLaneHoles[] = {0x02C, 0x03C, 0x06C, 0x07C, 0x09C, 0x0B4, 0x0BC, 0x0D8, 0x100, 0xFFC};

// values typed from the register tables
const std::map<uint16_t, uint32_t> kDocResets = {
    {TKD_REG_ID, 0x544B4430},         {TKD_REG_VERSION, 0x00000100},      {TKD_REG_CONFIG, 0x20104008},
    {TKD_REG_PSD_CTRL, 0x00000030},   {TKD_REG_PSD_THRESHOLD, 0x00400080}, {TKD_REG_PSD_SHAPE, 0x00040040},
    {TKD_REG_SCH_CYC_QUANTUM, 16384}, {TKD_REG_SCH_CUM_QUANTUM, 512},     {TKD_REG_SCH_CYC_BUDGET, 16384},
    {TKD_REG_SCH_CUM_BUDGET, 512},    {TKD_REG_SCH_BACKOFF, 0x04010000},  {TKD_REG_SCH_ANCHOR, 1024},
    {TKD_REG_SCH_RETRY, 0x100000},    {TKD_REG_SCH_HANDOVER, 32},         {TKD_REG_SCH_MAX_BURST, 256},
    {TKD_REG_SCH_SETTLE, 3072},       {TKD_REG_CYC_THRESHOLD, 0x012A00EA}, {TKD_REG_CAR_LOOP, (59u << 16) | 556u},
    {TKD_REG_CAR_STEP, (10u << 8) | 12u}, {TKD_REG_LLR_MONITOR, 0x06000020}, {TKD_REG_LLR_KAPPA, 0x6D1453D3},
    {0x200, 0xBEF00000},              {0x2FC, 0xBEF00000},
};
const std::map<uint16_t, uint32_t> kDocLaneResets = {
    {TKD_LREG_WEIGHT, 0x101},       {TKD_LREG_GAIN, 0x100},         {TKD_LREG_LLR_SCALE, 0x10},
    {TKD_LREG_APSK16, 0x486E196A},  {TKD_LREG_APSK32_A, 0x2C090F81}, {TKD_LREG_APSK32_B, 0x51B7},
    {TKD_LREG_MODE, 0},             {TKD_LREG_RING, 0},
};

struct Profile {
    int global_rw = 2;
    int global_ro = 1;
    int tree = 1;
    int det = 1;
    int shadow = 3;
    int active = 1;
    int ctrl = 0;
    int event = 0;
    int event_enable = 1;
    int status = 1;
    int ring = 1;
    int holes = 1;
};

uint16_t pick_address(RegBench& tb, const Profile& profile) {
    const int weights[] = {profile.global_rw, profile.global_ro, profile.tree,   profile.det,
                           profile.shadow,    profile.active,    profile.ctrl,   profile.event,
                           profile.event_enable, profile.status, profile.ring,   profile.holes};
    int total = 0;
    for (int weight : weights) total += weight;
    int pick = tb.below(total);
    int kind = 0;
    while (pick >= weights[kind]) pick -= weights[kind++];
    const int lane = tb.below(kRegLanes);
    uint16_t addr = 0;
    switch (kind) {
        case 0:
            addr = kGlobalRw[tb.below(std::size(kGlobalRw))];
            break;
        case 1:
            addr = kGlobalRo[tb.below(std::size(kGlobalRo))];
            break;
        case 2:
            addr = uint16_t(TKD_REG_TREE_BASE + 4 * tb.below(kRegTreeBanks * kRegTreeNodes));
            break;
        case 3:
            addr = uint16_t(TKD_REG_DET_BASE + 4 * tb.below(4 * kRegDetections));
            break;
        case 4:
            addr = lane_addr(lane, uint16_t(4 * tb.below(kRegBankWords)));
            break;
        case 5:
            addr = lane_addr(lane, uint16_t(TKD_LREG_ACTIVE + 4 * tb.below(kRegBankWords)));
            break;
        case 6:
            addr = lane_addr(lane, TKD_LREG_CTRL);
            break;
        case 7:
            addr = lane_addr(lane, TKD_LREG_EVENT);
            break;
        case 8:
            addr = lane_addr(lane, TKD_LREG_EVENT_ENABLE);
            break;
        case 9:
            addr = lane_addr(lane, kLaneStatus[tb.below(std::size(kLaneStatus))]);
            break;
        case 10:
            addr = lane_addr(lane, kLaneRing[tb.below(std::size(kLaneRing))]);
            break;
        default:
            if (tb.chance(0.4))
                addr = uint16_t(((9 + tb.below(7)) << 12) | (tb.rng() & 0xFFC));
            else if (tb.chance(0.5))
                addr = kGlobalHoles[tb.below(std::size(kGlobalHoles))];
            else
                addr = lane_addr(lane, kLaneHoles[tb.below(std::size(kLaneHoles))]);
            break;
    }
    // address bits 1:0 are ignored
    if (tb.chance(0.1)) addr |= uint16_t(tb.rng() & 3);
    return addr;
}

void fill_traffic(RegBench& tb, const Profile& writes, const Profile& reads, double strobe_error = 0.02) {
    while (tb.write_queue.size() < 2) {
        WriteOp op;
        op.addr = pick_address(tb, writes);
        op.data = tb.random_data(op.addr);
        op.strb = tb.chance(strobe_error) ? uint8_t(tb.rng() & 7) : 0xF;
        const int order = tb.below(3);
        op.aw_delay = tb.below(tb.max_delay + 1);
        op.w_delay = order == 0 ? op.aw_delay : tb.below(tb.max_delay + 1);
        tb.write_queue.push_back(op);
    }
    while (tb.read_queue.size() < 2) tb.read_queue.push_back(ReadOp{pick_address(tb, reads),
                                                                     tb.below(tb.max_delay + 1)});
}

void run_traffic(RegBench& tb, long cycles, const Profile& writes, const Profile& reads) {
    for (long i = 0; i < cycles; ++i) {
        fill_traffic(tb, writes, reads);
        tb.tick();
    }
    tb.write_queue.clear();
    tb.read_queue.clear();
    tb.wait_idle();
}

void check_value(RegBench& tb, const char* what, uint64_t got, uint64_t want) {
    if (got == want)
        tb.result.count_check();
    else
        tb.result.fail("%s: got 0x%llx, expected 0x%llx", what, (unsigned long long)got, (unsigned long long)want);
}

void setup_lane(RegBench& tb, int lane, uint32_t base, uint32_t quota, uint32_t clen = 0) {
    tb.write(lane_addr(lane, TKD_LREG_MODE), 1u | (clen << TKD_LREG_MODE_CLEN_LSB));
    tb.write(lane_addr(lane, TKD_LREG_BANDWIDTH), 100);
    tb.write(lane_addr(lane, TKD_LREG_RING), base | (quota << TKD_LREG_RING_QUOTA_LSB));
    tb.write(lane_addr(lane, TKD_LREG_WEIGHT), 0x0101);
}

uint32_t refuse_code(RegBench& tb, int lane) {
    return TKD_FIELD_GET(tb.read(lane_addr(lane, TKD_LREG_STATUS)), TKD_LREG_STATUS_REFUSE_LSB,
                         TKD_LREG_STATUS_REFUSE_W);
}

// STATUS.REFUSE keeps the last refusal, so EVENT.REFUSED tells whether this request was refused
void clear_refused(RegBench& tb, int lane) {
    tb.write(lane_addr(lane, TKD_LREG_EVENT), 1u << TKD_LREG_EVENT_REFUSED_LSB);
}

uint32_t outcome(RegBench& tb, int lane) {
    const bool refused = tb.read(lane_addr(lane, TKD_LREG_EVENT)) & (1u << TKD_LREG_EVENT_REFUSED_LSB);
    return refused ? refuse_code(tb, lane) : 0;
}

// a commit request whose outcome is read back: 0 when accepted, otherwise the refusal code
uint32_t commit(RegBench& tb, int lane) {
    clear_refused(tb, lane);
    tb.write(lane_addr(lane, TKD_LREG_CTRL), 1);
    return outcome(tb, lane);
}

void take(RegBench& tb, int lane) {
    tb.force.take[lane] = true;
    tb.tick();
}

// a take followed by tkd_cap freeing whatever region the take left
void take_and_release(RegBench& tb, int lane) {
    take(tb, lane);
    tb.ticks(2);
    tb.force.release[lane] = true;
    tb.tick();
}

// directed tests

void test_reset_values(RegBench& tb) {
    tb.hw.adc_count = 0;
    tb.knobs.adc = 0;
    tb.reset(4);
    tb.max_delay = 3;
    tb.p_rready = 0.7;
    long requested = 0;
    for (int page = 0; page < 16; ++page) {
        for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
            if (page > kRegLanes && (offset & 0x3C)) continue;
            tb.read_queue.push_back(ReadOp{uint16_t((page << 12) | offset), tb.below(4)});
            ++requested;
        }
    }
    tb.reads_done.clear();
    for (long i = 0; i < 40 * requested && (long)tb.reads_done.size() < requested; ++i) tb.tick();
    check_value(tb, "reads answered", tb.reads_done.size(), requested);
    for (const ReadDone& done : tb.reads_done) {
        const int page = done.addr >> 12;
        const uint16_t offset = done.addr & 0xFFC;
        if (page == 0 && kDocResets.count(offset)) check_value(tb, "documented reset", done.data, kDocResets.at(offset));
        if (page >= 1 && page <= kRegLanes && kDocLaneResets.count(offset))
            check_value(tb, "documented lane reset", done.data, kDocLaneResets.at(offset));
        if (!RegModel::mapped(done.addr)) check_value(tb, "unmapped read response", done.resp, kRespSlverr);
    }
}

void test_rw_fields(RegBench& tb) {
    tb.reset(3);
    std::vector<uint16_t> rw;
    for (uint16_t addr : kGlobalRw) rw.push_back(addr);
    for (int lane = 0; lane < kRegLanes; ++lane) {
        for (int word = 0; word < kRegBankWords; ++word) rw.push_back(lane_addr(lane, uint16_t(4 * word)));
        for (uint16_t offset : {TKD_LREG_EVENT_ENABLE, TKD_LREG_RING_BASE_LO, TKD_LREG_RING_BASE_HI,
                                TKD_LREG_RING_TAIL, TKD_LREG_RING_CTRL})
            rw.push_back(lane_addr(lane, offset));
    }

    for (int round = 0; round < 6; ++round) {
        for (uint16_t addr : rw) {
            uint32_t data = uint32_t(tb.rng());
            // keep the descriptor ring disabled in early rounds so that its base stays writable
            if ((addr & 0xFFC) == TKD_LREG_RING_CTRL && round < 4) data &= ~0x100u;
            const uint16_t offset = addr & 0xFFC;
            const bool ring_guarded = (addr & 0xF000) && (offset == TKD_LREG_RING_BASE_LO ||
                                                          offset == TKD_LREG_RING_BASE_HI ||
                                                          offset == TKD_LREG_RING_CTRL);
            const int resp = tb.write(addr, data);
            const uint32_t after = tb.read(addr);
            const uint32_t mask = RegModel::rw_mask(addr);
            if (ring_guarded && round >= 4) continue;
            check_value(tb, "write response", resp, kRespOkay);
            check_value(tb, "read after write", after & mask, data & mask);
            if (addr != TKD_REG_TREE_CTRL) check_value(tb, "reserved bits read zero", after & ~mask, 0);
        }
    }

    // tree nodes, the selected bank refuses writes
    for (int select = 0; select < 2; ++select) {
        tb.write(TKD_REG_TREE_CTRL, uint32_t(select));
        for (int node = 0; node < kRegTreeBanks * kRegTreeNodes; ++node) {
            const uint16_t addr = uint16_t(TKD_REG_TREE_BASE + 4 * node);
            const uint32_t before = tb.read(addr);
            const uint32_t data = uint32_t(tb.rng());
            const bool busy = node / kRegTreeNodes == select;
            check_value(tb, "node write response", tb.write(addr, data), busy ? kRespSlverr : kRespOkay);
            check_value(tb, "node read back", tb.read(addr), busy ? before : data);
        }
    }

    // read-only registers ignore writes and answer OKAY
    std::vector<uint16_t> ro(std::begin(kGlobalRo), std::end(kGlobalRo));
    for (int entry = 0; entry < 4 * kRegDetections; ++entry) ro.push_back(uint16_t(TKD_REG_DET_BASE + 4 * entry));
    for (int lane = 0; lane < kRegLanes; ++lane) {
        for (int word = 0; word < kRegBankWords; ++word)
            ro.push_back(lane_addr(lane, uint16_t(TKD_LREG_ACTIVE + 4 * word)));
        for (uint16_t offset : kLaneStatus)
            if (offset != TKD_LREG_EVENT && offset != TKD_LREG_CTRL) ro.push_back(lane_addr(lane, offset));
    }
    for (uint16_t addr : ro) {
        if (addr == TKD_REG_INT_STATUS) continue;
        const uint32_t before = tb.read(addr);
        check_value(tb, "read-only write response", tb.write(addr, uint32_t(tb.rng())), kRespOkay);
        if (addr != TKD_REG_TIME_LO) check_value(tb, "read-only unchanged", tb.read(addr), before);
    }

    // partial strobes and unmapped addresses answer SLVERR and change nothing
    for (int i = 0; i < 200; ++i) {
        const uint16_t addr = rw[tb.below(int(rw.size()))];
        const uint32_t before = tb.read(addr);
        check_value(tb, "partial strobe response", tb.write(addr, uint32_t(tb.rng()), uint8_t(tb.rng() % 15)),
                    kRespSlverr);
        check_value(tb, "partial strobe unchanged", tb.read(addr), before);
    }
    for (int i = 0; i < 300; ++i) {
        uint16_t addr = uint16_t(tb.rng());
        if (RegModel::mapped(addr)) continue;
        check_value(tb, "unmapped write response", tb.write(addr, uint32_t(tb.rng())), kRespSlverr);
        int resp = 0;
        check_value(tb, "unmapped read data", tb.read(addr, &resp), 0);
        check_value(tb, "unmapped read response", resp, kRespSlverr);
    }
    for (uint16_t addr : rw) tb.read(addr);
}

void test_axi_ordering(RegBench& tb) {
    tb.reset(3);
    Profile writes;
    writes.ctrl = 0;
    writes.event = 0;
    Profile reads;
    for (int phase = 0; phase < 4; ++phase) {
        tb.max_delay = phase == 0 ? 0 : 2 * phase + 1;
        tb.p_bready = phase == 0 ? 1.0 : 0.4 + 0.15 * phase;
        tb.p_rready = phase == 0 ? 1.0 : 0.9 - 0.15 * phase;
        run_traffic(tb, 15000, writes, reads);
    }

    // address before data, data before address, both together, and a read meeting the write
    tb.p_bready = tb.p_rready = 1.0;
    tb.max_delay = 0;
    for (int i = 0; i < 300; ++i) {
        const uint16_t addr = kGlobalRw[tb.below(std::size(kGlobalRw))];
        const uint32_t old_value = tb.read(addr);
        tb.wait_idle();
        const int lead = tb.below(5);
        WriteOp op{addr, uint32_t(tb.rng()), 0xF, 0, 0};
        if (i % 3 == 0) op.aw_delay = lead;
        if (i % 3 == 1) op.w_delay = lead;
        const int read_delay = std::max(op.aw_delay, op.w_delay);
        tb.writes_done.clear();
        tb.reads_done.clear();
        tb.write_queue.push_back(op);
        tb.read_queue.push_back(ReadOp{addr, read_delay});
        for (int k = 0; k < 40 && (tb.writes_done.empty() || tb.reads_done.empty()); ++k) tb.tick();
        check_value(tb, "write and read handshakes in one cycle", tb.last_ar_cycle,
                    std::max(tb.last_aw_cycle, tb.last_w_cycle));
        check_value(tb, "read meeting a write sees the old value",
                    tb.reads_done.empty() ? ~0ull : tb.reads_done.front().data, old_value);
        check_value(tb, "write applied one cycle after the later handshake", tb.last_apply_cycle,
                    std::max(tb.last_aw_cycle, tb.last_w_cycle) + 1);
    }
}

void test_w1c_race(RegBench& tb) {
    tb.reset(3);
    struct Source {
        int bit;
        std::function<void(RegHwInputs&, int)> pulse;
    };
    const std::vector<Source> sources = {
        {TKD_LREG_EVENT_LOCK_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventLock; }},
        {TKD_LREG_EVENT_RESTART_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventRestart; }},
        {TKD_LREG_EVENT_CLASS_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventClass; }},
        {TKD_LREG_EVENT_RECLASS_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventReclass; }},
        {TKD_LREG_EVENT_OVERFLOW_LSB, [](RegHwInputs& h, int l) { h.overflow[l] = true; }},
        {TKD_LREG_EVENT_ERROR_LSB, [](RegHwInputs& h, int l) { h.error[l] = true; }},
        {TKD_LREG_EVENT_DESC_LSB, [](RegHwInputs& h, int l) { h.desc[l] = true; }},
        {TKD_LREG_EVENT_RECORD_LSB, [](RegHwInputs& h, int l) { h.record[l] = true; }},
        {TKD_LREG_EVENT_DROP_LSB, [](RegHwInputs& h, int l) { h.drop[l] = true; }},
        {TKD_LREG_EVENT_EXPIRED_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventExpire; }},
        {TKD_LREG_EVENT_ADMISSION_LSB, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventRefuse; }},
    };

    for (int lane = 0; lane < kRegLanes; ++lane) {
        const uint16_t event = lane_addr(lane, TKD_LREG_EVENT);
        for (const Source& source : sources) {
            const uint32_t bit = 1u << source.bit;
            source.pulse(tb.force, lane);
            tb.tick();
            check_value(tb, "event set by its source", tb.read(event) & bit, bit);

            // clear meets set, the set wins
            tb.write_now(event, bit);
            tb.tick();
            source.pulse(tb.force, lane);
            tb.tick();
            check_value(tb, "W1C applied in the pulse cycle", tb.last_apply_cycle, tb.cycle - 1);
            tb.wait_idle();
            check_value(tb, "event kept by a set in the clearing cycle", tb.read(event) & bit, bit);

            tb.write(event, bit);
            check_value(tb, "event cleared", tb.read(event) & bit, 0);
        }

        // counter increment in the sample cycle, the read returns the value before
        struct Counter {
            uint16_t offset;
            std::function<void(RegHwInputs&, int)> pulse;
        };
        const std::vector<Counter> counters = {
            {TKD_LREG_CNT_OVERFLOW, [](RegHwInputs& h, int l) { h.overflow[l] = true; }},
            {TKD_LREG_CNT_DROP, [](RegHwInputs& h, int l) { h.drop[l] = true; }},
            {TKD_LREG_CNT_RETRY, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventRetry; }},
            {TKD_LREG_CNT_REFUSE, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventRefuse; }},
            {TKD_LREG_CNT_ERROR, [](RegHwInputs& h, int l) { h.error[l] = true; }},
            {TKD_LREG_CNT_EXPIRE, [](RegHwInputs& h, int l) { h.sch_event[l] |= 1u << kSchEventExpire; }},
        };
        for (const Counter& counter : counters) {
            const uint16_t addr = lane_addr(lane, counter.offset);
            const uint32_t before = tb.read(addr);
            tb.read_now(addr);
            tb.tick();
            counter.pulse(tb.force, lane);
            tb.tick();
            check_value(tb, "counter sampled in the pulse cycle", tb.last_sample_cycle, tb.cycle - 1);
            tb.wait_idle();
            for (int k = 0; k < 10 && tb.reads_done.empty(); ++k) tb.tick();
            check_value(tb, "counter read meeting an increment", tb.reads_done.empty() ? ~0ull : tb.reads_done.front().data,
                        before);
            check_value(tb, "counter after the increment", tb.read(addr), before + 1);
        }
        tb.write(event, 0xFFF);
    }

    // INT_STATUS.PSD, clear meets a new publish
    tb.force.det_pulse = true;
    tb.tick();
    const uint32_t psd = 1u << TKD_REG_INT_STATUS_PSD_LSB;
    check_value(tb, "psd status set", tb.read(TKD_REG_INT_STATUS) & psd, psd);
    tb.write_now(TKD_REG_INT_STATUS, psd);
    tb.tick();
    tb.force.det_pulse = true;
    tb.tick();
    tb.wait_idle();
    check_value(tb, "psd status kept by a publish in the clearing cycle", tb.read(TKD_REG_INT_STATUS) & psd, psd);
    tb.write(TKD_REG_INT_STATUS, psd);
    check_value(tb, "psd status cleared", tb.read(TKD_REG_INT_STATUS) & psd, 0);

    // random traffic with clears aimed at pulses
    tb.knobs.event = 0.01;
    tb.knobs.race = 0.7;
    tb.knobs.publish = 0.002;
    Profile writes;
    writes.event = 6;
    writes.global_rw = 1;
    Profile reads;
    reads.event = 4;
    reads.status = 4;
    tb.max_delay = 2;
    run_traffic(tb, 30000, writes, reads);
}

void test_commit_boundary(RegBench& tb) {
    tb.reset(3);
    for (int lane = 0; lane < kRegLanes; ++lane) {
        setup_lane(tb, lane, uint32_t(4 * lane), 4);
        const uint32_t scale = 0x20u + uint32_t(lane);
        tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), scale);
        tb.write(lane_addr(lane, TKD_LREG_APSK16), 0x11110000u * uint32_t(lane + 1));
        check_value(tb, "commit accepted", commit(tb, lane), 0);
        check_value(tb, "CTRL.COMMIT while pending", tb.read(lane_addr(lane, TKD_LREG_CTRL)) & 1, 1);

        // shadow writes before the boundary stay out of the active bank
        for (int i = 0; i < 20; ++i) {
            tb.write(lane_addr(lane, uint16_t(4 * tb.below(kRegBankWords))), uint32_t(tb.rng()));
            tb.ticks(tb.below(5));
        }
        check_value(tb, "active LLR_SCALE before the boundary", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE)),
                    TKD_LREG_LLR_SCALE_RST);
        check_value(tb, "active MODE before the boundary", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_MODE)), 0);

        take(tb, lane);
        check_value(tb, "active LLR_SCALE after the boundary",
                    tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE)), scale);
        check_value(tb, "reg_llr_gain after the boundary", bits(tb.top->reg_llr_gain, 8 * lane, 8), scale);
        check_value(tb, "CTRL.COMMIT after the take", tb.read(lane_addr(lane, TKD_LREG_CTRL)) & 1, 0);
    }

    // a commit request applied in the cycle in which the boundary is locked
    for (int lane = 0; lane < kRegLanes; ++lane) {
        setup_lane(tb, lane, uint32_t(4 * lane), 4);
        tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), 0x31);
        check_value(tb, "first commit", commit(tb, lane), 0);
        tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), 0x42);
        tb.write_now(lane_addr(lane, TKD_LREG_CTRL), 1);
        tb.tick();
        tb.force.take[lane] = true;
        tb.tick();
        check_value(tb, "commit applied in the take cycle", tb.last_apply_cycle, tb.cycle - 1);
        tb.wait_idle();
        check_value(tb, "earlier commit taken at this boundary",
                    tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE)), 0x31);
        check_value(tb, "new commit still pending", tb.read(lane_addr(lane, TKD_LREG_CTRL)) & 1, 1);
        check_value(tb, "reg_sch_pending after the race", bits(tb.top->reg_sch_pending, lane, 1), 1);
        take(tb, lane);
        check_value(tb, "new commit taken at the following boundary",
                    tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE)), 0x42);
    }

    // retune follows the fields that restart the lane, against the bank in force after the cycle
    const int lane = 2;
    const uint32_t gain = tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_GAIN));
    tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), 0x57);
    check_value(tb, "scale-only commit", commit(tb, lane), 0);
    check_value(tb, "scale change keeps lock", bits(tb.top->reg_sch_retune, lane, 1), 0);
    tb.write(lane_addr(lane, TKD_LREG_GAIN), gain ^ 0x40);
    check_value(tb, "gain commit", commit(tb, lane), 0);
    check_value(tb, "gain change retunes", bits(tb.top->reg_sch_retune, lane, 1), 1);
    tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), 0x58);
    tb.write_now(lane_addr(lane, TKD_LREG_CTRL), 1);
    tb.tick();
    tb.force.take[lane] = true;
    tb.tick();
    tb.wait_idle();
    check_value(tb, "request in the take cycle pending", bits(tb.top->reg_sch_pending, lane, 1), 1);
    check_value(tb, "compared with the bank taken in that cycle", bits(tb.top->reg_sch_retune, lane, 1), 0);
    take(tb, lane);
    check_value(tb, "gain in force", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_GAIN)), gain ^ 0x40);

    // random commits and boundaries
    tb.knobs.take = 0.02;
    tb.knobs.race = 0.5;
    tb.knobs.release = 0.05;
    tb.max_delay = 2;
    Profile writes;
    writes.ctrl = 2;
    writes.shadow = 6;
    writes.global_rw = 0;
    writes.holes = 0;
    Profile reads;
    reads.active = 4;
    reads.ctrl = 2;
    run_traffic(tb, 60000, writes, reads);
}

void test_commit_refuse(RegBench& tb) {
    tb.reset(3);
    const int lane = 3;
    struct Case {
        const char* name;
        uint32_t mode, bandwidth, ring, weight;
        uint32_t code;
    };
    const uint32_t fixed = 1u;
    const uint32_t automatic = 3u;
    const auto ring = [](uint32_t base, uint32_t quota) { return base | (quota << TKD_LREG_RING_QUOTA_LSB); };
    const auto clen = [](uint32_t value) { return value << TKD_LREG_MODE_CLEN_LSB; };
    const std::vector<Case> cases = {
        {"valid 2K", fixed, 100, ring(0, 4), 0x101, 0},
        {"quota 2K short", fixed, 100, ring(0, 3), 0x101, TKD_REFUSE_QUOTA},
        {"quota 4K short", fixed | clen(1), 100, ring(0, 5), 0x101, TKD_REFUSE_QUOTA},
        {"quota 4K exact", fixed | clen(1), 100, ring(0, 6), 0x101, 0},
        {"quota 8K short", fixed | clen(2), 100, ring(0, 9), 0x101, TKD_REFUSE_QUOTA},
        {"quota 8K exact", fixed | clen(2), 100, ring(0, 10), 0x101, 0},
        {"range end", fixed, 100, ring(30, 4), 0x101, TKD_REFUSE_RANGE},
        {"range exact", fixed, 100, ring(28, 4), 0x101, 0},
        {"clen 3", fixed | clen(3), 100, ring(0, 18), 0x101, TKD_REFUSE_RANGE},
        {"clen 3 short", fixed | clen(3), 100, ring(0, 17), 0x101, TKD_REFUSE_QUOTA},
        {"weight lane", fixed, 100, ring(0, 4), 0x100, TKD_REFUSE_WEIGHT},
        {"weight dma", fixed, 100, ring(0, 4), 0x001, TKD_REFUSE_WEIGHT},
        {"bandwidth 0", fixed, 0, ring(0, 4), 0x101, TKD_REFUSE_BANDWIDTH},
        {"bandwidth 1025", fixed, 1025, ring(0, 4), 0x101, TKD_REFUSE_BANDWIDTH},
        {"bandwidth 1024", fixed, 1024, ring(0, 4), 0x101, 0},
        {"auto ignores bandwidth", automatic, 0, ring(0, 4), 0x101, 0},
        {"quota before weight", fixed, 0, ring(0, 2), 0x000, TKD_REFUSE_QUOTA},
        {"range before weight", fixed, 100, ring(31, 4), 0x000, TKD_REFUSE_RANGE},
        {"weight before bandwidth", fixed, 0, ring(0, 4), 0x100, TKD_REFUSE_WEIGHT},
        {"disabled is not checked", clen(3), 0, ring(31, 63), 0x000, 0},
    };
    for (const Case& c : cases) {
        tb.write(lane_addr(lane, TKD_LREG_MODE), c.mode);
        tb.write(lane_addr(lane, TKD_LREG_BANDWIDTH), c.bandwidth);
        tb.write(lane_addr(lane, TKD_LREG_RING), c.ring);
        tb.write(lane_addr(lane, TKD_LREG_WEIGHT), c.weight);
        const uint32_t code = commit(tb, lane);
        if (code != c.code) tb.result.fail("%s: refusal code %u, expected %u", c.name, code, c.code);
        else tb.result.count_check();
        check_value(tb, "CTRL.COMMIT after the check", tb.read(lane_addr(lane, TKD_LREG_CTRL)) & 1, c.code ? 0 : 1);
        if (!c.code) take_and_release(tb, lane);
        tb.ticks(2);
    }

    // a refused request leaves an earlier pending commit in place
    setup_lane(tb, lane, 8, 4);
    check_value(tb, "pending commit", commit(tb, lane), 0);
    tb.write(lane_addr(lane, TKD_LREG_WEIGHT), 0);
    check_value(tb, "refused over a pending commit", commit(tb, lane), TKD_REFUSE_WEIGHT);
    check_value(tb, "earlier commit still pending", bits(tb.top->reg_sch_pending, lane, 1), 1);
    check_value(tb, "CTRL.COMMIT after a refusal over a pending commit", tb.read(lane_addr(lane, TKD_LREG_CTRL)) & 1, 1);
    take_and_release(tb, lane);
    check_value(tb, "earlier commit taken", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_RING)), ring(8, 4));

    // overlap with another lane's active ring, then next to it
    setup_lane(tb, 1, 0, 4);
    check_value(tb, "lane 1 commit", commit(tb, 1), 0);
    take(tb, 1);
    setup_lane(tb, 2, 2, 4);
    check_value(tb, "overlap with an active ring", commit(tb, 2), TKD_REFUSE_OVERLAP);
    setup_lane(tb, 2, 4, 4);
    check_value(tb, "adjacent ring", commit(tb, 2), 0);
    setup_lane(tb, 4, 6, 4);
    check_value(tb, "overlap with a pending ring", commit(tb, 4), TKD_REFUSE_OVERLAP);
    tb.write(lane_addr(4, TKD_LREG_WEIGHT), 0);
    check_value(tb, "overlap before weight", commit(tb, 4), TKD_REFUSE_OVERLAP);

    // random configurations near the rules
    tb.knobs.take = 0.05;
    tb.knobs.release = 0.05;
    tb.max_delay = 1;
    Profile writes;
    writes.ctrl = 3;
    writes.shadow = 8;
    writes.global_rw = 0;
    writes.holes = 0;
    writes.ring = 0;
    Profile reads;
    reads.status = 4;
    run_traffic(tb, 60000, writes, reads);
}

void test_ring_race(RegBench& tb) {
    tb.reset(3);
    const auto ring = [](uint32_t base, uint32_t quota) { return base | (quota << TKD_LREG_RING_QUOTA_LSB); };

    // one region per lane in release, a second move or a drop waits for it
    setup_lane(tb, 3, 0, 4);
    check_value(tb, "lane 3 first ring", commit(tb, 3), 0);
    take(tb, 3);
    setup_lane(tb, 3, 4, 4);
    check_value(tb, "lane 3 move", commit(tb, 3), 0);
    take(tb, 3);
    setup_lane(tb, 3, 8, 4);
    check_value(tb, "move during a release", commit(tb, 3), TKD_REFUSE_RELEASE);
    setup_lane(tb, 3, 4, 4);
    tb.write(lane_addr(3, TKD_LREG_GAIN), 0x180);
    check_value(tb, "same ring during a release", commit(tb, 3), 0);
    take(tb, 3);
    tb.write(lane_addr(3, TKD_LREG_MODE), 0);
    check_value(tb, "drop during a release", commit(tb, 3), TKD_REFUSE_RELEASE);
    tb.write(lane_addr(3, TKD_LREG_MODE), 1);
    tb.write(lane_addr(3, TKD_LREG_WEIGHT), 0);
    tb.write(lane_addr(3, TKD_LREG_RING), ring(8, 4));
    check_value(tb, "weight before release", commit(tb, 3), TKD_REFUSE_WEIGHT);
    tb.force.release[3] = true;
    tb.tick();
    setup_lane(tb, 3, 8, 4);
    check_value(tb, "move after the release", commit(tb, 3), 0);
    take(tb, 3);
    tb.force.release[3] = true;
    tb.tick();
    tb.write(lane_addr(3, TKD_LREG_MODE), 0);
    check_value(tb, "drop after the release", commit(tb, 3), 0);
    take(tb, 3);
    tb.force.release[3] = true;
    tb.tick();
    setup_lane(tb, 4, 0, 12);
    check_value(tb, "every region of lane 3 free again", commit(tb, 4), 0);
    tb.write(lane_addr(4, TKD_LREG_MODE), 0);
    check_value(tb, "pending of lane 4 replaced", commit(tb, 4), 0);
    take(tb, 4);

    // a move of lane 2 is pending when idle lane 5 asks for an overlapping region
    setup_lane(tb, 2, 8, 4);
    check_value(tb, "lane 2 first ring", commit(tb, 2), 0);
    take(tb, 2);
    setup_lane(tb, 2, 24, 4);
    check_value(tb, "lane 2 move requested", commit(tb, 2), 0);
    setup_lane(tb, 5, 26, 4);
    check_value(tb, "lane 5 against the pending move", commit(tb, 5), TKD_REFUSE_OVERLAP);
    setup_lane(tb, 5, 28, 4);
    check_value(tb, "lane 5 beside the pending move", commit(tb, 5), 0);

    // the old region stays held after the move until tkd_cap releases it
    take(tb, 2);
    setup_lane(tb, 6, 8, 4);
    check_value(tb, "old region before its release", commit(tb, 6), TKD_REFUSE_OVERLAP);
    tb.force.release[2] = true;
    tb.tick();
    check_value(tb, "old region after its release", commit(tb, 6), 0);
    take(tb, 6);

    // a move asked in the cycle of a moving take waits for the release that take starts
    setup_lane(tb, 6, 12, 4);
    check_value(tb, "lane 6 first move", commit(tb, 6), 0);
    setup_lane(tb, 6, 16, 4);
    clear_refused(tb, 6);
    tb.write_now(lane_addr(6, TKD_LREG_CTRL), 1);
    tb.tick();
    tb.force.take[6] = true;
    tb.tick();
    tb.wait_idle();
    check_value(tb, "second move in the take cycle", outcome(tb, 6), TKD_REFUSE_RELEASE);
    check_value(tb, "first move active", tb.read(lane_addr(6, TKD_LREG_ACTIVE + TKD_LREG_RING)), ring(12, 4));
    tb.force.release[6] = true;
    tb.tick();
    check_value(tb, "second move after the release", commit(tb, 6), 0);

    // a new release in the cycle of a release report keeps the new region
    tb.force.take[6] = true;
    tb.force.release[6] = true;
    tb.tick();
    setup_lane(tb, 7, 12, 4);
    check_value(tb, "region left in the release cycle stays held", commit(tb, 7), TKD_REFUSE_OVERLAP);
    setup_lane(tb, 7, 8, 4);
    check_value(tb, "earlier region free", commit(tb, 7), 0);
    take(tb, 7);
    tb.force.release[6] = true;
    tb.tick();

    // two lanes ask for overlapping rings as close together as the port allows
    setup_lane(tb, 0, 0, 4);
    setup_lane(tb, 1, 2, 4);
    clear_refused(tb, 0);
    clear_refused(tb, 1);
    tb.wait_idle();
    tb.write_queue.push_back(WriteOp{lane_addr(0, TKD_LREG_CTRL), 1, 0xF, 0, 0});
    tb.write_queue.push_back(WriteOp{lane_addr(1, TKD_LREG_CTRL), 1, 0xF, 0, 0});
    tb.wait_idle();
    check_value(tb, "first of two overlapping requests", outcome(tb, 0), 0);
    check_value(tb, "second of two overlapping requests", outcome(tb, 1), TKD_REFUSE_OVERLAP);
    check_value(tb, "lane 1 nothing pending", bits(tb.top->reg_sch_pending, 1, 1), 0);
    take(tb, 0);

    // the ring of a lane in soft reset stays held until it leaves reset
    tb.write(lane_addr(0, TKD_LREG_CTRL), 2);
    setup_lane(tb, 1, 1, 4);
    check_value(tb, "ring of a lane in reset", commit(tb, 1), TKD_REFUSE_OVERLAP);
    tb.ticks(3);
    clear_refused(tb, 1);
    tb.write_now(lane_addr(1, TKD_LREG_CTRL), 1);
    tb.force.reset_done[0] = true;
    tb.tick();
    tb.tick();
    check_value(tb, "commit applied in the first cycle after the reset", tb.last_apply_cycle, tb.cycle - 1);
    tb.wait_idle();
    check_value(tb, "ring free in the first cycle after the reset", outcome(tb, 1), 0);
    if (!tb.model.pending(1)) check_value(tb, "ring free after the reset", commit(tb, 1), 0);
    take(tb, 1);
    check_value(tb, "lane 1 active ring", tb.read(lane_addr(1, TKD_LREG_ACTIVE + TKD_LREG_RING)), ring(1, 4));

    // random ring traffic with releases and boundaries
    tb.knobs.take = 0.03;
    tb.knobs.release = 0.03;
    tb.knobs.race = 0.5;
    tb.knobs.reset_done = 0.05;
    tb.max_delay = 1;
    Profile writes;
    writes.ctrl = 6;
    writes.shadow = 6;
    writes.global_rw = 0;
    writes.holes = 0;
    writes.event_enable = 0;
    writes.ring = 0;
    Profile reads;
    reads.status = 3;
    run_traffic(tb, 80000, writes, reads);
}

void test_irq(RegBench& tb) {
    tb.reset(3);

    // lane event to irq in three cycles, publish to irq in two
    tb.write(TKD_REG_INT_ENABLE, 0x1FF);
    tb.write(lane_addr(3, TKD_LREG_EVENT_ENABLE), 1u << TKD_LREG_EVENT_LOCK_LSB);
    check_value(tb, "irq idle", tb.top->irq, 0);
    tb.force.sch_event[3] = 1u << kSchEventLock;
    tb.tick();
    const long pulse = tb.cycle - 1;
    long rise = -1;
    for (int i = 0; i < 10 && rise < 0; ++i) {
        if (tb.top->irq) rise = tb.cycle;
        else tb.tick();
    }
    check_value(tb, "irq three cycles after a lane event", rise - pulse, 3);
    check_value(tb, "INT_STATUS lane summary", tb.read(TKD_REG_INT_STATUS) & 0xFF, 1u << 3);
    tb.write(lane_addr(3, TKD_LREG_EVENT), 0xFFF);
    tb.ticks(3);
    check_value(tb, "irq low after the clear", tb.top->irq, 0);
    check_value(tb, "summary low after the clear", tb.read(TKD_REG_INT_STATUS), 0);

    tb.force.det_pulse = true;
    tb.tick();
    const long publish = tb.cycle - 1;
    rise = -1;
    for (int i = 0; i < 10 && rise < 0; ++i) {
        if (tb.top->irq) rise = tb.cycle;
        else tb.tick();
    }
    check_value(tb, "irq two cycles after a publish", rise - publish, 2);
    tb.write(TKD_REG_INT_ENABLE, 0);
    tb.ticks(2);
    check_value(tb, "irq masked by INT_ENABLE", tb.top->irq, 0);
    tb.write(TKD_REG_INT_STATUS, 1u << TKD_REG_INT_STATUS_PSD_LSB);

    // an event whose enable is clear shows in neither the summary nor irq
    tb.write(TKD_REG_INT_ENABLE, 0x1FF);
    tb.force.overflow[5] = true;
    tb.ticks(4);
    check_value(tb, "disabled event stays out of the summary", tb.read(TKD_REG_INT_STATUS), 0);
    check_value(tb, "disabled event keeps irq low", tb.top->irq, 0);
    tb.write(lane_addr(5, TKD_LREG_EVENT_ENABLE), 1u << TKD_LREG_EVENT_OVERFLOW_LSB);
    tb.ticks(3);
    check_value(tb, "enabling a set event raises irq", tb.top->irq, 1);
    tb.write(lane_addr(5, TKD_LREG_EVENT), 0xFFF);

    // random events, enables and clears
    tb.knobs.event = 0.004;
    tb.knobs.publish = 0.002;
    tb.knobs.race = 0.5;
    tb.knobs.level = 0.01;
    tb.max_delay = 3;
    tb.p_bready = 0.7;
    tb.p_rready = 0.7;
    Profile writes;
    writes.event = 6;
    writes.event_enable = 4;
    writes.global_rw = 2;
    writes.global_ro = 1;
    writes.shadow = 0;
    writes.holes = 0;
    Profile reads;
    reads.global_ro = 4;
    reads.event = 4;
    run_traffic(tb, 80000, writes, reads);
}

void test_global_reset(RegBench& tb) {
    tb.reset(3);
    tb.quiet_in_reset_valids = false;
    tb.lane_resets = false;
    tb.knobs.take = 0.02;
    tb.knobs.event = 0.003;
    tb.knobs.release = 0.03;
    tb.knobs.level = 0.01;
    tb.knobs.publish = 0.001;
    tb.knobs.race = 0.5;
    tb.max_delay = 2;
    tb.p_bready = 0.8;
    tb.p_rready = 0.8;
    Profile writes;
    writes.ctrl = 2;
    writes.event = 1;
    Profile reads;

    for (int round = 0; round < 12; ++round) {
        const long length = 1000 + tb.below(4000);
        for (long i = 0; i < length; ++i) {
            fill_traffic(tb, writes, reads);
            tb.tick();
        }

        // asynchronous reset in the middle of traffic, requests held by the master
        tb.start_reset();
        tb.ticks(1 + tb.below(4));
        tb.end_reset();

        // requests present from cycle 0 are accepted in cycle 1
        // TREE_CTRL.BUSY follows sch_reg_tree_busy, so its read is left to the model
        uint16_t addr = TKD_REG_TREE_CTRL;
        while (addr == TKD_REG_TREE_CTRL) addr = kGlobalRw[tb.below(std::size(kGlobalRw))];
        const uint16_t shadow = lane_addr(tb.below(kRegLanes), uint16_t(4 * tb.below(kRegBankWords)));
        const uint32_t data = uint32_t(tb.rng());
        tb.read_queue.push_back(ReadOp{addr, 0});
        tb.write_queue.push_back(WriteOp{shadow, data, 0xF, 0, 0});
        const long cycle0 = tb.cycle;
        tb.reads_done.clear();
        tb.writes_done.clear();
        for (int i = 0; i < 20 && (tb.reads_done.empty() || tb.writes_done.empty()); ++i) tb.tick();
        check_value(tb, "read accepted in cycle 1", tb.last_ar_cycle - cycle0, 1);
        check_value(tb, "write address accepted in cycle 1", tb.last_aw_cycle - cycle0, 1);
        check_value(tb, "write data accepted in cycle 1", tb.last_w_cycle - cycle0, 1);
        check_value(tb, "read in cycle 1 returns the reset value",
                    tb.reads_done.empty() ? ~0ull : tb.reads_done.front().data, RegModel::reset_value(addr));
        check_value(tb, "write in cycle 1 answered OKAY", tb.writes_done.empty() ? -1 : tb.writes_done.front(),
                    kRespOkay);
        check_value(tb, "write in cycle 1 applied", tb.read(shadow), data & RegModel::rw_mask(shadow));
    }
}

void test_lane_reset(RegBench& tb) {
    tb.reset(3);
    for (int lane = 0; lane < kRegLanes; ++lane) {
        // a committed lane with events and counts
        setup_lane(tb, lane, uint32_t(4 * lane), 4);
        tb.write(lane_addr(lane, TKD_LREG_LLR_SCALE), 0x55);
        check_value(tb, "commit before the reset", commit(tb, lane), 0);
        take(tb, lane);
        tb.write(lane_addr(lane, TKD_LREG_EVENT_ENABLE), 0x3FF);
        tb.write(TKD_REG_INT_ENABLE, 0xFF);
        tb.force.overflow[lane] = true;
        tb.force.error[lane] = true;
        tb.tick();
        tb.write(lane_addr(lane, TKD_LREG_MODE), 0);
        check_value(tb, "commit pending at the reset", commit(tb, lane), 0);

        // a boundary in the cycle the reset is applied takes nothing
        tb.write_now(lane_addr(lane, TKD_LREG_CTRL), 2);
        tb.tick();
        tb.force.take[lane] = true;
        tb.tick();
        check_value(tb, "reset applied in the take cycle", tb.last_apply_cycle, tb.cycle - 1);
        tb.wait_idle();
        check_value(tb, "take ignored in the reset cycle", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_MODE)), 1);
        const uint32_t ctrl = tb.read(lane_addr(lane, TKD_LREG_CTRL));
        check_value(tb, "CTRL.RESET in reset", ctrl & 2, 2);
        check_value(tb, "pending commit dropped", ctrl & 1, 0);
        check_value(tb, "reg_sch_pending in reset", bits(tb.top->reg_sch_pending, lane, 1), 0);
        check_value(tb, "commit in reset", commit(tb, lane), TKD_REFUSE_RESET);
        tb.write(lane_addr(lane, TKD_LREG_CTRL), 3);
        check_value(tb, "COMMIT with RESET in reset", refuse_code(tb, lane), TKD_REFUSE_RESET);
        tb.write(lane_addr(lane, TKD_LREG_GAIN), 0x1234);
        check_value(tb, "shadow written in reset", tb.read(lane_addr(lane, TKD_LREG_GAIN)), 0x1234);
        check_value(tb, "active bank kept in reset", tb.read(lane_addr(lane, TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE)),
                    0x55);
        tb.force.drop[lane] = true;
        tb.tick();

        // the read sampled in the first cycle after the reset ends
        const uint16_t probes[] = {TKD_LREG_CTRL, TKD_LREG_EVENT, TKD_LREG_CNT_OVERFLOW,
                                   TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE, TKD_LREG_STATUS};
        const uint16_t probe = probes[lane % std::size(probes)];
        tb.read_now(lane_addr(lane, probe));
        tb.force.reset_done[lane] = true;
        tb.force.overflow[lane] = true;
        tb.force.sch_event[lane] = 1u << kSchEventRetry | 1u << kSchEventLock;
        tb.tick();
        tb.wait_idle();
        for (int k = 0; k < 10 && tb.reads_done.empty(); ++k) tb.tick();
        check_value(tb, "read sampled in the first cycle after the reset",
                    tb.reads_done.empty() ? ~0ull : tb.reads_done.front().data,
                    probe == TKD_LREG_ACTIVE + TKD_LREG_LLR_SCALE ? TKD_LREG_LLR_SCALE_RST : 0);
        check_value(tb, "counter cleared", tb.read(lane_addr(lane, TKD_LREG_CNT_ERROR)), 0);
        check_value(tb, "pulse in the reset end cycle lost", tb.read(lane_addr(lane, TKD_LREG_CNT_OVERFLOW)), 0);
        check_value(tb, "retry in the reset end cycle lost", tb.read(lane_addr(lane, TKD_LREG_CNT_RETRY)), 0);
        check_value(tb, "events cleared", tb.read(lane_addr(lane, TKD_LREG_EVENT)), 0);
        check_value(tb, "shadow kept", tb.read(lane_addr(lane, TKD_LREG_GAIN)), 0x1234);
        check_value(tb, "event enable kept", tb.read(lane_addr(lane, TKD_LREG_EVENT_ENABLE)), 0x3FF);

        // a commit applied in the first cycle after the next reset is accepted
        tb.write(lane_addr(lane, TKD_LREG_CTRL), 2);
        tb.ticks(2);
        tb.write(lane_addr(lane, TKD_LREG_MODE), 1);
        clear_refused(tb, lane);
        tb.write_now(lane_addr(lane, TKD_LREG_CTRL), 1);
        tb.force.reset_done[lane] = true;
        tb.tick();
        tb.wait_idle();
        check_value(tb, "commit in the first cycle after the reset", outcome(tb, lane), 0);
        check_value(tb, "commit pending after the reset", bits(tb.top->reg_sch_pending, lane, 1), 1);
        take(tb, lane);
        tb.write(lane_addr(lane, TKD_LREG_EVENT), 0xFFF);
    }

    // random lane resets under traffic
    tb.knobs.take = 0.03;
    tb.knobs.event = 0.003;
    tb.knobs.release = 0.03;
    tb.knobs.reset_done = 0.02;
    tb.knobs.race = 0.5;
    tb.knobs.level = 0.01;
    tb.max_delay = 2;
    Profile writes;
    writes.ctrl = 4;
    writes.shadow = 4;
    writes.event = 1;
    Profile reads;
    reads.ctrl = 3;
    reads.status = 3;
    reads.active = 2;
    run_traffic(tb, 80000, writes, reads);
}

void test_random(RegBench& tb) {
    Profile writes;
    writes.ctrl = 2;
    writes.event = 1;
    writes.tree = 1;
    Profile reads;
    for (int segment = 0; segment < 4; ++segment) {
        tb.reset(3);
        tb.knobs.take = 0.005 + 0.01 * segment;
        tb.knobs.event = 0.001 + 0.002 * segment;
        tb.knobs.release = 0.03;
        tb.knobs.reset_done = 0.01 + 0.02 * segment;
        tb.knobs.level = 0.02;
        tb.knobs.publish = 0.001;
        tb.knobs.race = 0.5;
        tb.max_delay = 1 + segment;
        tb.p_bready = 1.0 - 0.15 * segment;
        tb.p_rready = 0.55 + 0.15 * segment;
        run_traffic(tb, 100000, writes, reads);
    }
}

void test_inputs(RegBench& tb) {
    tb.hw.adc_count = 0x00000001FFFFFFF0ull;
    tb.reset(3);

    // TIME_HI holds the upper half seen by the last TIME_LO read
    for (int i = 0; i < 6; ++i) {
        tb.read_now(TKD_REG_TIME_LO);
        tb.tick();
        tb.tick();
        const uint64_t sampled = tb.hw.adc_count;
        tb.wait_idle();
        for (int k = 0; k < 10 && tb.reads_done.empty(); ++k) tb.tick();
        check_value(tb, "TIME_LO", tb.reads_done.empty() ? ~0ull : tb.reads_done.front().data, uint32_t(sampled));
        tb.ticks(tb.below(20));
        check_value(tb, "TIME_HI", tb.read(TKD_REG_TIME_HI), uint32_t(sampled >> 32));
    }

    // published table, counted one cycle after it shows
    for (int round = 0; round < 3; ++round) {
        const uint32_t publish = tb.read(TKD_REG_DET_STATUS) >> TKD_REG_DET_STATUS_PUBLISH_LSB;
        tb.force.det_pulse = true;
        tb.hw.det_count = uint8_t(5 + 4 * round);
        tb.hw.det_overflow = round == 2;
        for (int entry = 0; entry < kRegDetections; ++entry) {
            tb.hw.det_centre[entry] = uint16_t(0x800 + 16 * entry + round);
            tb.hw.det_bandwidth[entry] = uint16_t(0x1000 + entry);
            tb.hw.det_power[entry] = uint16_t(0x300 + entry);
            tb.hw.claim[entry] = uint8_t(entry & 1 ? (1 | (entry & 7) << 1) : 0);
        }
        tb.hw.floor = uint16_t(0x123 + round);
        tb.hw.floor_valid = true;
        tb.tick();
        const uint32_t status = tb.read(TKD_REG_DET_STATUS);
        check_value(tb, "DET_STATUS.COUNT", status & 0x1F, 5u + 4u * round);
        check_value(tb, "DET_STATUS.OVERFLOW", (status >> 8) & 1, round == 2);
        check_value(tb, "DET_STATUS.PUBLISH", status >> 16, (publish + 1) & 0xFFFF);
        check_value(tb, "PSD_FLOOR", tb.read(TKD_REG_PSD_FLOOR), (1u << 16) | (0x123u + round));
        for (int entry = 0; entry < kRegDetections; ++entry) {
            const uint16_t base = uint16_t(TKD_REG_DET_BASE + TKD_REG_DET_STRIDE * entry);
            check_value(tb, "DET_CENTRE", tb.read(base), 0x800u + 16u * entry + round);
            check_value(tb, "DET_BANDWIDTH", tb.read(base + 4), 0x1000u + entry);
            check_value(tb, "DET_POWER", tb.read(base + 8), 0x300u + entry);
            const uint32_t claimed = entry & 1;
            check_value(tb, "DET_FLAGS", tb.read(base + 12),
                        uint32_t(entry < int(5 + 4 * round)) | claimed << 1 | (claimed ? (entry & 7) << 4 : 0));
        }
    }

    // lane status from tkd_sch, REFUSE from the commit check
    for (int lane = 0; lane < kRegLanes; ++lane) {
        tb.hw.status[lane] = 0x5A3037A7u & 0x7F7037FFu;
        tb.hw.rate[lane] = 0x10000000u * uint32_t(lane) + 0x1234u;
        tb.hw.offset[lane] = 0xFFFF0000u - uint32_t(lane);
        tb.hw.snr[lane] = uint16_t(0x8000 + lane);
        tb.hw.head[lane] = uint16_t(0x0F0 + lane);
        tb.write(lane_addr(lane, TKD_LREG_WEIGHT), 0);
        tb.write(lane_addr(lane, TKD_LREG_MODE), 1);
        tb.write(lane_addr(lane, TKD_LREG_RING), 4u << TKD_LREG_RING_QUOTA_LSB);
        tb.write(lane_addr(lane, TKD_LREG_BANDWIDTH), 10);
        check_value(tb, "weight refusal", commit(tb, lane), TKD_REFUSE_WEIGHT);
        check_value(tb, "STATUS", tb.read(lane_addr(lane, TKD_LREG_STATUS)),
                    (0x5A3037A7u & 0x7F7037FFu) | (uint32_t(TKD_REFUSE_WEIGHT) << TKD_LREG_STATUS_REFUSE_LSB));
        check_value(tb, "RATE", tb.read(lane_addr(lane, TKD_LREG_RATE)), 0x10000000u * uint32_t(lane) + 0x1234u);
        check_value(tb, "OFFSET", tb.read(lane_addr(lane, TKD_LREG_OFFSET)), 0xFFFF0000u - uint32_t(lane));
        check_value(tb, "SNR", tb.read(lane_addr(lane, TKD_LREG_SNR)), 0x8000u + lane);
        check_value(tb, "RING_HEAD", tb.read(lane_addr(lane, TKD_LREG_RING_HEAD)), 0x0F0u + lane);
    }

    // tree banks held by a lane refuse node writes
    tb.write(TKD_REG_TREE_CTRL, 1);
    tb.hw.tree_busy = 1;
    tb.tick();
    check_value(tb, "TREE_CTRL.BUSY", tb.read(TKD_REG_TREE_CTRL), 1u | (3u << TKD_REG_TREE_CTRL_BUSY_LSB));
    check_value(tb, "node write to a held bank", tb.write(TKD_REG_TREE_BASE + 8, 0x12345678), kRespSlverr);
    tb.hw.tree_busy = 0;
    tb.tick();
    check_value(tb, "node write to a free bank", tb.write(TKD_REG_TREE_BASE + 8, 0x12345678), kRespOkay);
    check_value(tb, "node read", tb.read(TKD_REG_TREE_BASE + 8), 0x12345678);

    // node read port, one cycle behind its address
    for (int i = 0; i < 200; ++i) {
        tb.tick();
        const uint8_t addr = tb.hw.node_addr;
        const uint32_t want = addr == 2 ? 0x12345678u : TKD_REG_TREE_NODE_RST;
        check_value(tb, "reg_cum_node", tb.top->reg_cum_node, want);
    }

    // descriptor ring registers while the ring is on
    const int lane = 5;
    tb.write(lane_addr(lane, TKD_LREG_RING_BASE_LO), 0xABCDE120);
    tb.write(lane_addr(lane, TKD_LREG_RING_BASE_HI), 0x7F);
    tb.write(lane_addr(lane, TKD_LREG_RING_TAIL), 0x15);
    tb.write(lane_addr(lane, TKD_LREG_RING_CTRL), 4);
    tb.write_now(lane_addr(lane, TKD_LREG_RING_CTRL), 0x104);
    tb.tick();
    tb.tick();
    check_value(tb, "ring enabled", bits(tb.top->reg_dma_ring_enable, lane, 1), 1);
    check_value(tb, "RING_TAIL cleared by the enable", bits(tb.top->reg_dma_ring_tail, 12 * lane, 12), 0);
    check_value(tb, "ring start pulse", bits(tb.top->reg_dma_ring_start, lane, 1), 1);
    tb.tick();
    check_value(tb, "ring start one cycle", bits(tb.top->reg_dma_ring_start, lane, 1), 0);
    check_value(tb, "reg_dma_ring_base", bits(tb.top->reg_dma_ring_base, 40 * lane, 40), 0x7FABCDE120ull);
    check_value(tb, "base write while on", tb.write(lane_addr(lane, TKD_LREG_RING_BASE_LO), 0), kRespSlverr);
    check_value(tb, "base kept", tb.read(lane_addr(lane, TKD_LREG_RING_BASE_LO)), 0xABCDE120);
    check_value(tb, "size change while on", tb.write(lane_addr(lane, TKD_LREG_RING_CTRL), 0x105), kRespSlverr);
    tb.write(lane_addr(lane, TKD_LREG_RING_DOORBELL), 12);
    tb.write(lane_addr(lane, TKD_LREG_RING_DOORBELL), 7);
    check_value(tb, "doorbell wraps at the ring size", tb.read(lane_addr(lane, TKD_LREG_RING_TAIL)), 3);
    check_value(tb, "doorbell reads zero", tb.read(lane_addr(lane, TKD_LREG_RING_DOORBELL)), 0);
    check_value(tb, "disable keeping the size", tb.write(lane_addr(lane, TKD_LREG_RING_CTRL), 4), kRespOkay);
    check_value(tb, "ring off", bits(tb.top->reg_dma_ring_enable, lane, 1), 0);
    check_value(tb, "base write while off", tb.write(lane_addr(lane, TKD_LREG_RING_BASE_HI), 3), kRespOkay);
}

struct TestEntry {
    const char* name;
    void (*body)(RegBench&);
    long min_checks;
};

const TestEntry kTests[] = {
    {"reg_reset_values", test_reset_values, 10000},
    {"reg_rw_fields", test_rw_fields, 5000},
    {"reg_axi_ordering", test_axi_ordering, 10000},
    {"reg_w1c_race", test_w1c_race, 5000},
    {"reg_commit_boundary", test_commit_boundary, 5000},
    {"reg_commit_refuse", test_commit_refuse, 5000},
    {"reg_ring_race", test_ring_race, 5000},
    {"reg_irq", test_irq, 5000},
    {"reg_global_reset", test_global_reset, 5000},
    {"reg_lane_reset", test_lane_reset, 5000},
    {"reg_inputs", test_inputs, 5000},
    {"reg_random", test_random, 10000},
};

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string only;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) only = argv[i] + 6;

    int failures = 0;
    bool found = false;
    for (const TestEntry& test : kTests) {
        if (!only.empty() && only != test.name) continue;
        found = true;
        auto context = std::make_unique<VerilatedContext>();
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
        TbResult result(context.get(), test.name);
        {
            RegBench bench(context.get(), result, seed * 1000 + uint64_t(&test - kTests));
            test.body(bench);
            result.save_coverage();
        }
        failures += result.finish(test.min_checks);
    }
    if (!found) {
        std::printf("FAIL %s\n", only.c_str());
        return 1;
    }
    return failures ? 1 : 0;
}
