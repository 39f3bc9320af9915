#include "tb_reg_bench.h"

namespace tkd {

namespace {

constexpr uint32_t kStatusFieldsMask = 0x7F7037FF;  // STATUS fields without REFUSE
constexpr int kClaimW = 4;
constexpr int kSnrW = 16;
constexpr int kIndexW = TKD_LREG_RING_TAIL_INDEX_W;

int lane_of(uint16_t addr) { return (addr >> TKD_REG_PAGE_LSB) - 1; }

}  // namespace

RegBench::RegBench(VerilatedContext* context_in, TbResult& result_in, uint64_t seed)
    : top(new Vtkd_reg(context_in)), rng(seed), result(result_in), context(context_in) {
    if (const char* window = std::getenv("TB_TRACE")) std::sscanf(window, "%ld:%ld", &trace_first, &trace_last);
    hw.adc_count = 0xFFFFF000ull + (rng() & 0xFFF);

    // a real falling edge so the asynchronous reset acts on the random start state
    top->clk = 0;
    top->rst_n = 1;
    drive_ports();
    top->eval();
    start_reset();
}

RegBench::~RegBench() { top->final(); }

void RegBench::start_reset() {
    in_reset = true;
    since_release = -1;
    top->rst_n = 0;
    top->eval();
    model.reset();
    clear_bus();
    write_queue.clear();
    read_queue.clear();
}

void RegBench::end_reset() {
    in_reset = false;
    since_release = 0;
}

void RegBench::reset(int cycles) {
    start_reset();
    ticks(cycles);
    end_reset();
    tick();
}

void RegBench::clear_bus() {
    write_active_ = read_active_ = false;
    aw_done_ = w_done_ = false;
    aw_full_ = w_full_ = applied_ = b_pending_ = false;
    ar_full_ = sampled_ = r_pending_ = false;
    reset_high_.fill(0);
}

bool RegBench::idle() const {
    return !write_active_ && !read_active_ && write_queue.empty() && read_queue.empty() && !aw_full_ && !w_full_ &&
           !ar_full_ && since_release >= 1;
}

void RegBench::wait_idle(int limit) {
    for (int i = 0; i < limit; ++i) {
        if (idle()) return;
        tick();
    }
    result.fail("bus did not become idle in %d cycles", limit);
}

uint32_t RegBench::read(uint16_t addr, int* resp) {
    wait_idle();
    reads_done.clear();
    read_queue.push_back(ReadOp{addr, 0});
    for (int i = 0; i < 200 && reads_done.empty(); ++i) tick();
    if (reads_done.empty()) {
        result.fail("read of 0x%04x got no response", addr);
        return 0;
    }
    const ReadDone done = reads_done.front();
    reads_done.clear();
    if (resp) *resp = done.resp;
    return done.data;
}

int RegBench::write(uint16_t addr, uint32_t data, uint8_t strb) {
    wait_idle();
    writes_done.clear();
    write_queue.push_back(WriteOp{addr, data, strb, 0, 0});
    for (int i = 0; i < 200 && writes_done.empty(); ++i) tick();
    if (writes_done.empty()) {
        result.fail("write of 0x%04x got no response", addr);
        return -1;
    }
    const int resp = writes_done.front();
    writes_done.clear();
    return resp;
}

void RegBench::write_now(uint16_t addr, uint32_t data) {
    wait_idle();
    writes_done.clear();
    write_queue.push_back(WriteOp{addr, data, 0xF, 0, 0});
}

void RegBench::read_now(uint16_t addr) {
    wait_idle();
    reads_done.clear();
    read_queue.push_back(ReadOp{addr, 0});
}

void RegBench::ticks(int count) {
    for (int i = 0; i < count; ++i) tick();
}

uint32_t RegBench::random_data(uint16_t addr) {
    const uint32_t data = uint32_t(rng());
    const int lane = lane_of(addr);
    if (lane < 0 || lane >= kRegLanes) return data;
    switch (addr & 0xFFC) {
        case TKD_LREG_MODE:
            return chance(0.8) ? (1u | (data & 2u) | (uint32_t(below(3)) << TKD_LREG_MODE_CLEN_LSB)) : data;
        case TKD_LREG_RING: {
            const uint32_t quota = 2 + below(12);
            const uint32_t base = below(32 - quota + 1);
            return chance(0.85) ? (base | (quota << TKD_LREG_RING_QUOTA_LSB)) : data;
        }
        case TKD_LREG_WEIGHT:
            return chance(0.9) ? (1u + below(15)) | ((1u + below(15)) << TKD_LREG_WEIGHT_DMA_LSB) : data;
        case TKD_LREG_BANDWIDTH:
            return chance(0.9) ? 1u + below(1024) : data;
        case TKD_LREG_CTRL:
            if (!lane_resets) return 1u;
            return chance(0.85) ? 1u : (chance(0.7) ? 2u : data & 3u);
        case TKD_LREG_RING_CTRL:
            return chance(0.7) ? (data & 0x100u) | (1u + below(12)) : data;
        default:
            return data;
    }
}

void RegBench::plan_hw() {
    // pulses last one cycle
    hw.take.fill(false);
    hw.reset_done.fill(false);
    hw.sch_event.fill(0);
    hw.overflow.fill(false);
    hw.release.fill(false);
    hw.desc.fill(false);
    hw.record.fill(false);
    hw.drop.fill(false);
    hw.error.fill(false);
    hw.det_pulse = false;
    hw.node_addr = uint8_t(rng() & 63);
    if (chance(knobs.adc)) ++hw.adc_count;

    const bool active = !in_reset && since_release >= 0;
    for (int lane = 0; lane < kRegLanes; ++lane) {
        const bool level = bits(top->reg_sch_lane_reset, lane, 1);
        reset_high_[lane] = (active && level) ? reset_high_[lane] + 1 : 0;
    }
    if (!active || since_release == 0) return;

    // the write that applies in this cycle, if any
    const bool write_now = aw_full_ && w_full_ && !applied_ && w_strb_ == 0xF;
    const uint16_t write_offset = aw_addr_ & 0x0FFC;
    const int write_lane = write_now ? lane_of(aw_addr_) : -1;

    for (int lane = 0; lane < kRegLanes; ++lane) {
        const RegLane& state = model.state().lane[lane];
        const bool ctrl_write = write_lane == lane && write_offset == TKD_LREG_CTRL;
        const bool reset_write = ctrl_write && (w_data_ & 2u) && !state.in_reset;
        const bool pending_port = bits(top->reg_sch_pending, lane, 1);

        if (state.release_mask && chance(knobs.release)) hw.release[lane] = true;

        bool take = pending_port && chance(knobs.take);
        if (ctrl_write && pending_port && chance(knobs.race)) take = true;
        // tkd_cap holds one old region per lane, so a second move waits for the first release
        if (take && !reset_write && model.take_moves_ring(lane) && state.release_mask && !hw.release[lane])
            take = false;
        hw.take[lane] = take;

        hw.reset_done[lane] = reset_high_[lane] >= 2 && chance(knobs.reset_done);

        {
            for (int bit = 0; bit < 7; ++bit)
                if (chance(knobs.event)) hw.sch_event[lane] |= uint8_t(1u << bit);
            hw.overflow[lane] = chance(knobs.event);
            hw.desc[lane] = chance(knobs.event);
            hw.record[lane] = chance(knobs.event);
            hw.drop[lane] = chance(knobs.event);
            hw.error[lane] = chance(knobs.event);

            // set meets clear
            if (write_lane == lane && write_offset == TKD_LREG_EVENT && chance(knobs.race)) {
                const uint32_t clear = w_data_;
                if (clear & (1u << TKD_LREG_EVENT_LOCK_LSB)) hw.sch_event[lane] |= 1u << kSchEventLock;
                if (clear & (1u << TKD_LREG_EVENT_RESTART_LSB)) hw.sch_event[lane] |= 1u << kSchEventRestart;
                if (clear & (1u << TKD_LREG_EVENT_CLASS_LSB)) hw.sch_event[lane] |= 1u << kSchEventClass;
                if (clear & (1u << TKD_LREG_EVENT_RECLASS_LSB)) hw.sch_event[lane] |= 1u << kSchEventReclass;
                if (clear & (1u << TKD_LREG_EVENT_EXPIRED_LSB)) hw.sch_event[lane] |= 1u << kSchEventExpire;
                if (clear & (1u << TKD_LREG_EVENT_ADMISSION_LSB)) hw.sch_event[lane] |= 1u << kSchEventRefuse;
                if (clear & (1u << TKD_LREG_EVENT_OVERFLOW_LSB)) hw.overflow[lane] = true;
                if (clear & (1u << TKD_LREG_EVENT_ERROR_LSB)) hw.error[lane] = true;
                if (clear & (1u << TKD_LREG_EVENT_DESC_LSB)) hw.desc[lane] = true;
                if (clear & (1u << TKD_LREG_EVENT_RECORD_LSB)) hw.record[lane] = true;
                if (clear & (1u << TKD_LREG_EVENT_DROP_LSB)) hw.drop[lane] = true;
            }
        }

        if (chance(knobs.level)) hw.status[lane] = uint32_t(rng()) & kStatusFieldsMask;
        if (chance(knobs.level)) hw.rate[lane] = uint32_t(rng());
        if (chance(knobs.level)) hw.offset[lane] = uint32_t(rng());
        if (chance(knobs.level)) hw.snr[lane] = uint16_t(rng());
        if (chance(knobs.level)) hw.head[lane] = uint16_t(rng() & low_mask(kIndexW));
    }

    if (chance(knobs.level)) hw.tree_busy = uint8_t(rng() & 3);
    if (chance(knobs.level)) hw.claim[below(kRegDetections)] = uint8_t(rng() & 15);
    bool publish = chance(knobs.publish);
    if (write_now && (aw_addr_ & 0xFFFC) == TKD_REG_INT_STATUS && chance(knobs.race)) publish = true;
    if (publish) {
        hw.det_pulse = true;
        hw.det_count = uint8_t(below(kRegDetections + 1));
        hw.det_overflow = chance(0.2);
        for (int entry = 0; entry < kRegDetections; ++entry) {
            hw.det_centre[entry] = uint16_t(rng() & 0xFFF);
            hw.det_bandwidth[entry] = uint16_t(rng() & 0x1FFF);
            hw.det_power[entry] = uint16_t(rng() & 0xFFF);
        }
        hw.floor = uint16_t(rng() & 0xFFF);
        hw.floor_valid = true;
    }
}

void RegBench::drive_master() {
    const bool active = !in_reset && since_release >= 0;

    if (!active) {
        // the master may hold requests during reset, none may be taken
        const bool noisy = !quiet_in_reset_valids;
        top->s_axil_awvalid = noisy && chance(0.5);
        top->s_axil_wvalid = noisy && chance(0.5);
        top->s_axil_arvalid = noisy && chance(0.5);
        top->s_axil_bready = chance(0.5);
        top->s_axil_rready = chance(0.5);
        top->s_axil_awaddr = uint16_t(rng());
        top->s_axil_araddr = uint16_t(rng());
        top->s_axil_wdata = uint32_t(rng());
        top->s_axil_wstrb = 0xF;
        return;
    }

    if (!write_active_ && !write_queue.empty()) {
        write_op_ = write_queue.front();
        write_queue.pop_front();
        write_active_ = true;
        write_start_ = cycle;
        aw_done_ = w_done_ = false;
    }
    if (!read_active_ && !read_queue.empty()) {
        read_op_ = read_queue.front();
        read_queue.pop_front();
        read_active_ = true;
        read_start_ = cycle;
    }

    const bool awvalid = write_active_ && !aw_done_ && cycle >= write_start_ + write_op_.aw_delay;
    const bool wvalid = write_active_ && !w_done_ && cycle >= write_start_ + write_op_.w_delay;
    const bool arvalid = read_active_ && cycle >= read_start_ + read_op_.delay;
    top->s_axil_awvalid = awvalid;
    top->s_axil_awaddr = awvalid ? write_op_.addr : uint16_t(rng());
    top->s_axil_awprot = uint8_t(rng() & 7);
    top->s_axil_wvalid = wvalid;
    top->s_axil_wdata = wvalid ? write_op_.data : uint32_t(rng());
    top->s_axil_wstrb = wvalid ? write_op_.strb : uint8_t(rng() & 15);
    top->s_axil_arvalid = arvalid;
    top->s_axil_araddr = arvalid ? read_op_.addr : uint16_t(rng());
    top->s_axil_arprot = uint8_t(rng() & 7);
    top->s_axil_bready = chance(p_bready);
    top->s_axil_rready = chance(p_rready);
}

void RegBench::drive_ports() {
    top->sch_reg_take = 0;
    top->sch_reg_reset_done = 0;
    top->cap_reg_overflow = 0;
    top->cap_reg_release = 0;
    top->dma_reg_desc = 0;
    top->dma_reg_record = 0;
    top->dma_reg_drop = 0;
    top->dma_reg_error = 0;
    for (int lane = 0; lane < kRegLanes; ++lane) {
        put(top->sch_reg_take, lane, 1, hw.take[lane]);
        put(top->sch_reg_reset_done, lane, 1, hw.reset_done[lane]);
        put(top->sch_reg_status, 32 * lane, 32, hw.status[lane]);
        put(top->sch_reg_rate, 32 * lane, 32, hw.rate[lane]);
        put(top->sch_reg_offset, 32 * lane, 32, hw.offset[lane]);
        put(top->sch_reg_snr, kSnrW * lane, kSnrW, hw.snr[lane]);
        put(top->sch_reg_event, 7 * lane, 7, hw.sch_event[lane]);
        put(top->cap_reg_overflow, lane, 1, hw.overflow[lane]);
        put(top->cap_reg_release, lane, 1, hw.release[lane]);
        put(top->dma_reg_head, kIndexW * lane, kIndexW, hw.head[lane]);
        put(top->dma_reg_desc, lane, 1, hw.desc[lane]);
        put(top->dma_reg_record, lane, 1, hw.record[lane]);
        put(top->dma_reg_drop, lane, 1, hw.drop[lane]);
        put(top->dma_reg_error, lane, 1, hw.error[lane]);
    }
    for (int entry = 0; entry < kRegDetections; ++entry) {
        put(top->sch_reg_claim, kClaimW * entry, kClaimW, hw.claim[entry]);
        put(top->psd_det_center, TKD_REG_DET_CENTRE_VALUE_W * entry, TKD_REG_DET_CENTRE_VALUE_W,
            hw.det_centre[entry]);
        put(top->psd_det_width, TKD_REG_DET_BANDWIDTH_VALUE_W * entry, TKD_REG_DET_BANDWIDTH_VALUE_W,
            hw.det_bandwidth[entry]);
        put(top->psd_det_power, TKD_REG_DET_POWER_VALUE_W * entry, TKD_REG_DET_POWER_VALUE_W, hw.det_power[entry]);
    }
    top->sch_reg_tree_busy = hw.tree_busy;
    top->ddc_sch_adc_count = hw.adc_count;
    top->psd_det_pulse = hw.det_pulse;
    top->psd_det_count = hw.det_count;
    top->psd_det_overflow = hw.det_overflow;
    top->psd_floor = hw.floor;
    top->psd_floor_valid = hw.floor_valid;
    top->cum_reg_node_addr = hw.node_addr;
}

void RegBench::expect(bool condition, const char* what, int lane, uint64_t got, uint64_t want) {
    if (condition) {
        result.count_check();
        return;
    }
    if (lane >= 0)
        result.fail("cycle %ld: %s lane %d is 0x%llx, expected 0x%llx", cycle, what, lane, (unsigned long long)got,
                    (unsigned long long)want);
    else
        result.fail("cycle %ld: %s is 0x%llx, expected 0x%llx", cycle, what, (unsigned long long)got,
                    (unsigned long long)want);
}

#define EXPECT_PORT(got, want, what, lane)                                   \
    do {                                                                     \
        const uint64_t got_value = (got), want_value = (want);               \
        expect(got_value == want_value, what, lane, got_value, want_value);  \
    } while (0)

void RegBench::check_outputs() {
    const RegState& state = model.state();
    const bool quiet = in_reset || since_release == 0;

    // bus handshake outputs
    if (quiet) {
        EXPECT_PORT(top->s_axil_awready, 0, "awready in reset", -1);
        EXPECT_PORT(top->s_axil_wready, 0, "wready in reset", -1);
        EXPECT_PORT(top->s_axil_arready, 0, "arready in reset", -1);
        EXPECT_PORT(top->s_axil_bvalid, 0, "bvalid in reset", -1);
        EXPECT_PORT(top->s_axil_rvalid, 0, "rvalid in reset", -1);
        EXPECT_PORT(top->irq, 0, "irq in reset", -1);
    } else {
        EXPECT_PORT(top->s_axil_awready, !aw_full_, "awready", -1);
        EXPECT_PORT(top->s_axil_wready, !w_full_, "wready", -1);
        EXPECT_PORT(top->s_axil_arready, !ar_full_, "arready", -1);
        EXPECT_PORT(top->s_axil_bvalid, b_pending_ && cycle >= b_cycle_, "bvalid", -1);
        EXPECT_PORT(top->s_axil_rvalid, r_pending_ && cycle >= r_cycle_, "rvalid", -1);
        EXPECT_PORT(top->irq, model.irq(), "irq", -1);
    }

    // global settings
    const auto g = [&](uint16_t offset, int lsb, int width) { return bits(model.global(offset), lsb, width); };
    EXPECT_PORT(top->reg_psd_enable, g(TKD_REG_PSD_CTRL, 0, 1), "reg_psd_enable", -1);
    EXPECT_PORT(top->reg_psd_fcode, g(TKD_REG_PSD_CTRL, 4, 3), "reg_psd_fcode", -1);
    EXPECT_PORT(top->reg_psd_on_th, g(TKD_REG_PSD_THRESHOLD, 0, 10), "reg_psd_on_th", -1);
    EXPECT_PORT(top->reg_psd_off_th, g(TKD_REG_PSD_THRESHOLD, 16, 10), "reg_psd_off_th", -1);
    EXPECT_PORT(top->reg_psd_dip, g(TKD_REG_PSD_SHAPE, 0, 10), "reg_psd_dip", -1);
    EXPECT_PORT(top->reg_psd_min_width, g(TKD_REG_PSD_SHAPE, 16, 13), "reg_psd_min_width", -1);
    EXPECT_PORT(top->reg_cyc_rate_th, g(TKD_REG_CYC_THRESHOLD, 0, 16), "reg_cyc_rate_th", -1);
    EXPECT_PORT(top->reg_cyc_hint_th, g(TKD_REG_CYC_THRESHOLD, 16, 16), "reg_cyc_hint_th", -1);
    EXPECT_PORT(top->reg_car_kpc, g(TKD_REG_CAR_LOOP, 0, 16), "reg_car_kpc", -1);
    EXPECT_PORT(top->reg_car_kic, g(TKD_REG_CAR_LOOP, 16, 16), "reg_car_kic", -1);
    EXPECT_PORT(top->reg_car_cma_shift, g(TKD_REG_CAR_STEP, 0, 5), "reg_car_cma_shift", -1);
    EXPECT_PORT(top->reg_car_lms_shift, g(TKD_REG_CAR_STEP, 8, 5), "reg_car_lms_shift", -1);
    EXPECT_PORT(top->reg_llr_err_th, g(TKD_REG_LLR_MONITOR, 0, 8), "reg_llr_err_th", -1);
    EXPECT_PORT(top->reg_llr_snr_low, g(TKD_REG_LLR_MONITOR, 16, 16), "reg_llr_snr_low", -1);
    EXPECT_PORT(top->reg_llr_k16, g(TKD_REG_LLR_KAPPA, 0, 16), "reg_llr_k16", -1);
    EXPECT_PORT(top->reg_llr_k32, g(TKD_REG_LLR_KAPPA, 16, 16), "reg_llr_k32", -1);
    EXPECT_PORT(top->reg_sch_cfg_cyc_quantum, g(TKD_REG_SCH_CYC_QUANTUM, 0, 24), "reg_sch_cfg_cyc_quantum", -1);
    EXPECT_PORT(top->reg_sch_cfg_cum_quantum, g(TKD_REG_SCH_CUM_QUANTUM, 0, 16), "reg_sch_cfg_cum_quantum", -1);
    EXPECT_PORT(top->reg_sch_cfg_cyc_budget, g(TKD_REG_SCH_CYC_BUDGET, 0, 24), "reg_sch_cfg_cyc_budget", -1);
    EXPECT_PORT(top->reg_sch_cfg_cum_budget, g(TKD_REG_SCH_CUM_BUDGET, 0, 12), "reg_sch_cfg_cum_budget", -1);
    EXPECT_PORT(top->reg_sch_cfg_backoff_base, g(TKD_REG_SCH_BACKOFF, 0, 24), "reg_sch_cfg_backoff_base", -1);
    EXPECT_PORT(top->reg_sch_cfg_backoff_cap, g(TKD_REG_SCH_BACKOFF, 24, 4), "reg_sch_cfg_backoff_cap", -1);
    EXPECT_PORT(top->reg_sch_cfg_anchor_spacing, g(TKD_REG_SCH_ANCHOR, 0, 16), "reg_sch_cfg_anchor_spacing", -1);
    EXPECT_PORT(top->reg_sch_cfg_retry_period, g(TKD_REG_SCH_RETRY, 0, 28), "reg_sch_cfg_retry_period", -1);
    EXPECT_PORT(top->reg_sch_cfg_handover, g(TKD_REG_SCH_HANDOVER, 0, 12), "reg_sch_cfg_handover", -1);
    EXPECT_PORT(top->reg_sch_cfg_max_burst, g(TKD_REG_SCH_MAX_BURST, 0, 16), "reg_sch_cfg_max_burst", -1);
    EXPECT_PORT(top->reg_sch_cfg_settle, g(TKD_REG_SCH_SETTLE, 0, 16), "reg_sch_cfg_settle", -1);
    EXPECT_PORT(top->reg_sch_cfg_tree_select, g(TKD_REG_TREE_CTRL, 0, 1), "reg_sch_cfg_tree_select", -1);
    if (since_release >= 1) EXPECT_PORT(top->reg_cum_node, state.cum_node, "reg_cum_node", -1);

    // per lane outputs
    for (int lane = 0; lane < kRegLanes; ++lane) {
        const RegLane& ln = state.lane[lane];
        const auto& active = ln.active.word;
        const auto& pending = ln.pending.word;
        EXPECT_PORT(bits(top->reg_ddc_lane_reset, lane, 1), ln.in_reset, "reg_ddc_lane_reset", lane);
        EXPECT_PORT(bits(top->reg_cap_lane_reset, lane, 1), ln.in_reset, "reg_cap_lane_reset", lane);
        EXPECT_PORT(bits(top->reg_sch_lane_reset, lane, 1), ln.in_reset, "reg_sch_lane_reset", lane);
        EXPECT_PORT(bits(top->reg_dma_lane_reset, lane, 1), ln.in_reset, "reg_dma_lane_reset", lane);
        EXPECT_PORT(bits(top->reg_car_r16, 32 * lane, 32), active[TKD_LREG_APSK16 / 4], "reg_car_r16", lane);
        EXPECT_PORT(bits(top->reg_car_r32, 48 * lane, 48),
                    (uint64_t(active[TKD_LREG_APSK32_B / 4]) << 32) | active[TKD_LREG_APSK32_A / 4], "reg_car_r32",
                    lane);
        EXPECT_PORT(bits(top->reg_llr_gain, 8 * lane, 8), active[TKD_LREG_LLR_SCALE / 4], "reg_llr_gain", lane);
        EXPECT_PORT(bits(top->reg_dma_ring_weight, 4 * lane, 4), bits(active[TKD_LREG_WEIGHT / 4], 8, 4),
                    "reg_dma_ring_weight", lane);
        EXPECT_PORT(bits(top->reg_dma_ring_base, 40 * lane, 40), model.dma_ring_base(lane), "reg_dma_ring_base",
                    lane);
        EXPECT_PORT(bits(top->reg_dma_ring_log2_size, 4 * lane, 4), bits(ln.ring_ctrl, 0, 4),
                    "reg_dma_ring_log2_size", lane);
        EXPECT_PORT(bits(top->reg_dma_ring_enable, lane, 1), bits(ln.ring_ctrl, 8, 1), "reg_dma_ring_enable", lane);
        EXPECT_PORT(bits(top->reg_dma_ring_tail, kIndexW * lane, kIndexW), ln.ring_tail, "reg_dma_ring_tail", lane);
        EXPECT_PORT(bits(top->reg_dma_ring_start, lane, 1), ln.ring_start, "reg_dma_ring_start", lane);
        EXPECT_PORT(bits(top->reg_sch_pending, lane, 1), ln.pending_valid, "reg_sch_pending", lane);
        if (!ln.pending_valid) continue;
        EXPECT_PORT(bits(top->reg_sch_retune, lane, 1), model.retune(lane), "reg_sch_retune", lane);
        const uint32_t mode = pending[TKD_LREG_MODE / 4];
        const uint32_t ring = pending[TKD_LREG_RING / 4];
        EXPECT_PORT(bits(top->reg_sch_pend_enable, lane, 1), bits(mode, 0, 1), "reg_sch_pend_enable", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_auto, lane, 1), bits(mode, 1, 1), "reg_sch_pend_auto", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_clen, 2 * lane, 2), bits(mode, 4, 2), "reg_sch_pend_clen", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_centre, 32 * lane, 32), pending[TKD_LREG_CENTRE / 4],
                    "reg_sch_pend_centre", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_bandwidth, 13 * lane, 13), pending[TKD_LREG_BANDWIDTH / 4],
                    "reg_sch_pend_bandwidth", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_ring_base, 5 * lane, 5), bits(ring, 0, 5), "reg_sch_pend_ring_base",
                    lane);
        EXPECT_PORT(bits(top->reg_sch_pend_ring_quota, 6 * lane, 6), bits(ring, 8, 6), "reg_sch_pend_ring_quota",
                    lane);
        EXPECT_PORT(bits(top->reg_sch_pend_weight, 4 * lane, 4), bits(pending[TKD_LREG_WEIGHT / 4], 0, 4),
                    "reg_sch_pend_weight", lane);
        EXPECT_PORT(bits(top->reg_sch_pend_ncode, 2 * lane, 2), pending[TKD_LREG_BLOCK / 4], "reg_sch_pend_ncode",
                    lane);
        EXPECT_PORT(bits(top->reg_sch_pend_gain, 16 * lane, 16), pending[TKD_LREG_GAIN / 4], "reg_sch_pend_gain",
                    lane);
    }
}

void RegBench::trace(const RegAccess& write, const RegResult& write_result, const RegAccess& read,
                     const RegResult& read_result) {
    std::printf("  %ld%s", cycle, in_reset ? " reset" : "");
    if (write.valid) std::printf(" write %04x=%08x resp %d", write.addr, write.data, write_result.resp);
    if (read.valid) std::printf(" read %04x=%08x", read.addr, read_result.data);
    for (int lane = 0; lane < kRegLanes; ++lane) {
        if (hw.take[lane]) std::printf(" take%d", lane);
        if (hw.reset_done[lane]) std::printf(" done%d", lane);
        if (hw.release[lane]) std::printf(" release%d", lane);
    }
    if (write.valid && (write.addr & 0xFFC) == TKD_LREG_CTRL && (write.addr >> 12)) {
        std::printf(" held");
        for (int lane = 0; lane < kRegLanes; ++lane)
            std::printf(" %08x/%08x", model.held_mask(lane), model.state().lane[lane].release_mask);
        const RegBank& shadow = model.state().lane[(write.addr >> 12) - 1].shadow;
        std::printf(" shadow");
        for (uint32_t word : shadow.word) std::printf(" %x", word);
    }
    std::printf(" pending %02x/%02x reset %02x\n", unsigned(top->reg_sch_pending), [&] {
        unsigned mask = 0;
        for (int lane = 0; lane < kRegLanes; ++lane) mask |= unsigned(model.pending(lane)) << lane;
        return mask;
    }(), unsigned(top->reg_sch_lane_reset));
}

void RegBench::tick() {
    plan_hw();
    if (!in_reset && since_release >= 1) {
        // directed pulses
        for (int lane = 0; lane < kRegLanes; ++lane) {
            hw.take[lane] = hw.take[lane] || force.take[lane];
            hw.reset_done[lane] = hw.reset_done[lane] || force.reset_done[lane];
            hw.sch_event[lane] |= force.sch_event[lane];
            hw.overflow[lane] = hw.overflow[lane] || force.overflow[lane];
            hw.release[lane] = hw.release[lane] || force.release[lane];
            hw.desc[lane] = hw.desc[lane] || force.desc[lane];
            hw.record[lane] = hw.record[lane] || force.record[lane];
            hw.drop[lane] = hw.drop[lane] || force.drop[lane];
            hw.error[lane] = hw.error[lane] || force.error[lane];
        }
        hw.det_pulse = hw.det_pulse || force.det_pulse;
    }
    force = RegHwInputs();

    drive_master();
    drive_ports();
    top->rst_n = in_reset ? 0 : 1;
    top->clk = 0;
    top->eval();

    if (in_reset) model.reset();
    check_outputs();

    const bool aw_hs = top->s_axil_awvalid && top->s_axil_awready;
    const bool w_hs = top->s_axil_wvalid && top->s_axil_wready;
    const bool ar_hs = top->s_axil_arvalid && top->s_axil_arready;
    const bool b_hs = top->s_axil_bvalid && top->s_axil_bready;
    const bool r_hs = top->s_axil_rvalid && top->s_axil_rready;

    // responses against what the model said when the access happened
    if (b_hs && !in_reset) {
        EXPECT_PORT(top->s_axil_bresp, b_resp_, "bresp", -1);
        writes_done.push_back(top->s_axil_bresp);
    }
    if (r_hs && !in_reset) {
        if (top->s_axil_rdata != r_expected_.data || top->s_axil_rresp != r_expected_.resp)
            result.fail("cycle %ld: read of 0x%04x returned 0x%08x resp %d, expected 0x%08x resp %d", cycle, ar_addr_,
                        top->s_axil_rdata, top->s_axil_rresp, r_expected_.data, r_expected_.resp);
        else
            result.count_check();
        reads_done.push_back(ReadDone{ar_addr_, top->s_axil_rdata, top->s_axil_rresp});
    }

    // model step with the access of this cycle
    RegAccess write_access;
    RegAccess read_access;
    const bool applying = !in_reset && aw_full_ && w_full_ && !applied_;
    const bool sampling = !in_reset && ar_full_ && !sampled_;
    if (applying) write_access = RegAccess{true, aw_addr_, w_data_, w_strb_};
    if (sampling) read_access = RegAccess{true, ar_addr_, 0, 0xF};
    RegResult write_result;
    RegResult read_result;
    if (!in_reset) model.step(hw, write_access, read_access, &write_result, &read_result);
    if (cycle >= trace_first && cycle <= trace_last) trace(write_access, write_result, read_access, read_result);

    // slave view after this edge
    if (!in_reset) {
        if (applying) {
            applied_ = true;
            b_pending_ = true;
            b_cycle_ = cycle + 1;
            b_resp_ = write_result.resp;
            last_apply_cycle = cycle;
        }
        if (sampling) {
            sampled_ = true;
            r_pending_ = true;
            r_cycle_ = cycle + 2;
            r_expected_ = read_result;
            last_sample_cycle = cycle;
        }
        if (b_hs) aw_full_ = w_full_ = applied_ = b_pending_ = false;
        if (r_hs) ar_full_ = sampled_ = r_pending_ = false;
        if (aw_hs) {
            aw_full_ = true;
            aw_addr_ = top->s_axil_awaddr;
            last_aw_cycle = cycle;
        }
        if (w_hs) {
            w_full_ = true;
            w_data_ = top->s_axil_wdata;
            w_strb_ = top->s_axil_wstrb;
            last_w_cycle = cycle;
        }
        if (ar_hs) {
            ar_full_ = true;
            ar_addr_ = top->s_axil_araddr;
            last_ar_cycle = cycle;
        }

        // master side
        if (aw_hs) aw_done_ = true;
        if (w_hs) w_done_ = true;
        if (write_active_ && aw_done_ && w_done_) write_active_ = false;
        if (ar_hs) read_active_ = false;
    } else if (aw_hs || w_hs || ar_hs) {
        result.fail("cycle %ld: transfer accepted in reset", cycle);
    }

    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    ++cycle;
    if (!in_reset) ++since_release;
}

}  // namespace tkd
