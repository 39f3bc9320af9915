#include "tkd_reg_model.h"

#include "tkd_regs.h"

namespace tkd {

namespace {

constexpr uint32_t field(uint32_t lsb, uint32_t width) { return TKD_FIELD_MASK(width) << lsb; }

constexpr uint16_t kPageMask = 0xF000;
constexpr uint16_t kOffsetMask = 0x0FFC;
constexpr int kLanePageFirst = 1;
constexpr int kLanePageLast = kLanePageFirst + kRegLanes - 1;
constexpr uint32_t kDetEnd = TKD_REG_DET_BASE + kRegDetections * TKD_REG_DET_STRIDE;
constexpr uint32_t kTreeEnd = TKD_REG_TREE_BASE + kRegTreeBanks * TKD_REG_TREE_BANK_STRIDE;

struct GlobalReg {
    uint16_t offset;
    uint32_t mask;
    uint32_t reset;
};

// read-write globals kept in RegState::global
constexpr GlobalReg kGlobalRw[] = {
    {TKD_REG_INT_ENABLE, field(TKD_REG_INT_ENABLE_LANE_LSB, TKD_REG_INT_ENABLE_LANE_W) |
                             field(TKD_REG_INT_ENABLE_PSD_LSB, TKD_REG_INT_ENABLE_PSD_W),
     TKD_REG_INT_ENABLE_RST},
    {TKD_REG_PSD_CTRL, field(TKD_REG_PSD_CTRL_ENABLE_LSB, TKD_REG_PSD_CTRL_ENABLE_W) |
                           field(TKD_REG_PSD_CTRL_FCODE_LSB, TKD_REG_PSD_CTRL_FCODE_W),
     TKD_REG_PSD_CTRL_RST},
    {TKD_REG_PSD_THRESHOLD, field(TKD_REG_PSD_THRESHOLD_ON_LSB, TKD_REG_PSD_THRESHOLD_ON_W) |
                                field(TKD_REG_PSD_THRESHOLD_OFF_LSB, TKD_REG_PSD_THRESHOLD_OFF_W),
     TKD_REG_PSD_THRESHOLD_RST},
    {TKD_REG_PSD_SHAPE, field(TKD_REG_PSD_SHAPE_DIP_LSB, TKD_REG_PSD_SHAPE_DIP_W) |
                            field(TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB, TKD_REG_PSD_SHAPE_MIN_WIDTH_W),
     TKD_REG_PSD_SHAPE_RST},
    {TKD_REG_SCH_CYC_QUANTUM, field(0, TKD_REG_SCH_CYC_QUANTUM_VALUE_W), TKD_REG_SCH_CYC_QUANTUM_RST},
    {TKD_REG_SCH_CUM_QUANTUM, field(0, TKD_REG_SCH_CUM_QUANTUM_VALUE_W), TKD_REG_SCH_CUM_QUANTUM_RST},
    {TKD_REG_SCH_CYC_BUDGET, field(0, TKD_REG_SCH_CYC_BUDGET_VALUE_W), TKD_REG_SCH_CYC_BUDGET_RST},
    {TKD_REG_SCH_CUM_BUDGET, field(0, TKD_REG_SCH_CUM_BUDGET_VALUE_W), TKD_REG_SCH_CUM_BUDGET_RST},
    {TKD_REG_SCH_BACKOFF, field(TKD_REG_SCH_BACKOFF_BASE_LSB, TKD_REG_SCH_BACKOFF_BASE_W) |
                              field(TKD_REG_SCH_BACKOFF_CAP_LSB, TKD_REG_SCH_BACKOFF_CAP_W),
     TKD_REG_SCH_BACKOFF_RST},
    {TKD_REG_SCH_ANCHOR, field(0, TKD_REG_SCH_ANCHOR_SPACING_W), TKD_REG_SCH_ANCHOR_RST},
    {TKD_REG_SCH_RETRY, field(0, TKD_REG_SCH_RETRY_PERIOD_W), TKD_REG_SCH_RETRY_RST},
    {TKD_REG_SCH_HANDOVER, field(0, TKD_REG_SCH_HANDOVER_THRESHOLD_W), TKD_REG_SCH_HANDOVER_RST},
    {TKD_REG_SCH_MAX_BURST, field(0, TKD_REG_SCH_MAX_BURST_LENGTH_W), TKD_REG_SCH_MAX_BURST_RST},
    {TKD_REG_SCH_SETTLE, field(0, TKD_REG_SCH_SETTLE_COUNT_W), TKD_REG_SCH_SETTLE_RST},
    {TKD_REG_CYC_THRESHOLD, field(TKD_REG_CYC_THRESHOLD_RATE_LSB, TKD_REG_CYC_THRESHOLD_RATE_W) |
                                field(TKD_REG_CYC_THRESHOLD_HINT_LSB, TKD_REG_CYC_THRESHOLD_HINT_W),
     TKD_REG_CYC_THRESHOLD_RST},
    {TKD_REG_CAR_LOOP, field(TKD_REG_CAR_LOOP_KPC_LSB, TKD_REG_CAR_LOOP_KPC_W) |
                           field(TKD_REG_CAR_LOOP_KIC_LSB, TKD_REG_CAR_LOOP_KIC_W),
     TKD_REG_CAR_LOOP_RST},
    {TKD_REG_CAR_STEP, field(TKD_REG_CAR_STEP_CMA_SHIFT_LSB, TKD_REG_CAR_STEP_CMA_SHIFT_W) |
                           field(TKD_REG_CAR_STEP_LMS_SHIFT_LSB, TKD_REG_CAR_STEP_LMS_SHIFT_W),
     TKD_REG_CAR_STEP_RST},
    {TKD_REG_LLR_MONITOR, field(TKD_REG_LLR_MONITOR_ERR_TH_LSB, TKD_REG_LLR_MONITOR_ERR_TH_W) |
                              field(TKD_REG_LLR_MONITOR_SNR_LOW_LSB, TKD_REG_LLR_MONITOR_SNR_LOW_W),
     TKD_REG_LLR_MONITOR_RST},
    {TKD_REG_LLR_KAPPA, field(TKD_REG_LLR_KAPPA_K16_LSB, TKD_REG_LLR_KAPPA_K16_W) |
                            field(TKD_REG_LLR_KAPPA_K32_LSB, TKD_REG_LLR_KAPPA_K32_W),
     TKD_REG_LLR_KAPPA_RST},
    {TKD_REG_TREE_CTRL, field(TKD_REG_TREE_CTRL_SELECT_LSB, TKD_REG_TREE_CTRL_SELECT_W), TKD_REG_TREE_CTRL_RST},
};

// read-only globals with a fixed or input-driven value
constexpr uint16_t kGlobalRo[] = {TKD_REG_ID,         TKD_REG_VERSION,   TKD_REG_CONFIG,
                                  TKD_REG_TIME_LO,    TKD_REG_TIME_HI,   TKD_REG_INT_STATUS,
                                  TKD_REG_PSD_FLOOR, TKD_REG_DET_STATUS};

struct BankReg {
    uint32_t mask;
    uint32_t reset;
};

constexpr BankReg kBank[kRegBankWords] = {
    {field(TKD_LREG_MODE_ENABLE_LSB, 1) | field(TKD_LREG_MODE_AUTO_LSB, 1) |
         field(TKD_LREG_MODE_CLEN_LSB, TKD_LREG_MODE_CLEN_W),
     TKD_LREG_MODE_RST},
    {field(0, TKD_LREG_CENTRE_VALUE_W), TKD_LREG_CENTRE_RST},
    {field(0, TKD_LREG_BANDWIDTH_VALUE_W), TKD_LREG_BANDWIDTH_RST},
    {field(TKD_LREG_RING_BASE_LSB, TKD_LREG_RING_BASE_W) | field(TKD_LREG_RING_QUOTA_LSB, TKD_LREG_RING_QUOTA_W),
     TKD_LREG_RING_RST},
    {field(TKD_LREG_WEIGHT_LANE_LSB, TKD_LREG_WEIGHT_LANE_W) | field(TKD_LREG_WEIGHT_DMA_LSB, TKD_LREG_WEIGHT_DMA_W),
     TKD_LREG_WEIGHT_RST},
    {field(0, TKD_LREG_BLOCK_NCODE_W), TKD_LREG_BLOCK_RST},
    {field(0, TKD_LREG_GAIN_VALUE_W), TKD_LREG_GAIN_RST},
    {field(0, TKD_LREG_LLR_SCALE_VALUE_W), TKD_LREG_LLR_SCALE_RST},
    {0xFFFFFFFFu, TKD_LREG_APSK16_RST},
    {0xFFFFFFFFu, TKD_LREG_APSK32_A_RST},
    {field(0, TKD_LREG_APSK32_B_R3_W), TKD_LREG_APSK32_B_RST},
};

constexpr int kWordMode = TKD_LREG_MODE / 4;
constexpr int kWordCentre = TKD_LREG_CENTRE / 4;
constexpr int kWordBandwidth = TKD_LREG_BANDWIDTH / 4;
constexpr int kWordRing = TKD_LREG_RING / 4;
constexpr int kWordWeight = TKD_LREG_WEIGHT / 4;
constexpr int kWordGain = TKD_LREG_GAIN / 4;

constexpr uint32_t kStatusMask =
    field(TKD_LREG_STATUS_STATE_LSB, TKD_LREG_STATUS_STATE_W) |
    field(TKD_LREG_STATUS_CLASS_LSB, TKD_LREG_STATUS_CLASS_W) | field(TKD_LREG_STATUS_LOCK_LSB, 1) |
    field(TKD_LREG_STATUS_REPLAY_LSB, 1) | field(TKD_LREG_STATUS_ADMITTED_LSB, 1) |
    field(TKD_LREG_STATUS_HINT_LSB, TKD_LREG_STATUS_HINT_W) |
    field(TKD_LREG_STATUS_DCODE_LSB, TKD_LREG_STATUS_DCODE_W) |
    field(TKD_LREG_STATUS_EPOCH_LSB, TKD_LREG_STATUS_EPOCH_W) |
    field(TKD_LREG_STATUS_ANALYSIS_LSB, TKD_LREG_STATUS_ANALYSIS_W);
constexpr uint32_t kEventMask = field(0, TKD_LREG_EVENT_ENABLE_MASK_W);
constexpr uint32_t kRingCtrlMask =
    field(TKD_LREG_RING_CTRL_LOG2_SIZE_LSB, TKD_LREG_RING_CTRL_LOG2_SIZE_W) |
    field(TKD_LREG_RING_CTRL_ENABLE_LSB, TKD_LREG_RING_CTRL_ENABLE_W);
constexpr uint32_t kRingEnable = field(TKD_LREG_RING_CTRL_ENABLE_LSB, 1);
constexpr uint32_t kRingLog2 = field(TKD_LREG_RING_CTRL_LOG2_SIZE_LSB, TKD_LREG_RING_CTRL_LOG2_SIZE_W);
constexpr uint32_t kIndexMask = field(0, TKD_LREG_RING_TAIL_INDEX_W);

uint32_t get(uint32_t word, uint32_t lsb, uint32_t width) { return TKD_FIELD_GET(word, lsb, width); }

uint32_t saturating_add(uint32_t value) { return value == 0xFFFFFFFFu ? value : value + 1; }

const GlobalReg* find_global_rw(uint16_t offset) {
    for (const auto& reg : kGlobalRw)
        if (reg.offset == offset) return &reg;
    return nullptr;
}

bool lane_offset_mapped(uint16_t offset) {
    if (offset < kRegBankWords * 4) return true;
    if (offset >= TKD_LREG_ACTIVE && offset < TKD_LREG_ACTIVE + kRegBankWords * 4) return true;
    switch (offset) {
        case TKD_LREG_CTRL:
        case TKD_LREG_STATUS:
        case TKD_LREG_RATE:
        case TKD_LREG_OFFSET:
        case TKD_LREG_SNR:
        case TKD_LREG_EVENT:
        case TKD_LREG_EVENT_ENABLE:
        case TKD_LREG_CNT_OVERFLOW:
        case TKD_LREG_CNT_DROP:
        case TKD_LREG_CNT_RETRY:
        case TKD_LREG_CNT_REFUSE:
        case TKD_LREG_CNT_ERROR:
        case TKD_LREG_CNT_EXPIRE:
        case TKD_LREG_RING_BASE_LO:
        case TKD_LREG_RING_BASE_HI:
        case TKD_LREG_RING_CTRL:
        case TKD_LREG_RING_HEAD:
        case TKD_LREG_RING_TAIL:
        case TKD_LREG_RING_DOORBELL:
            return true;
        default:
            return false;
    }
}

RegBank reset_bank() {
    RegBank bank;
    for (int i = 0; i < kRegBankWords; ++i) bank.word[i] = kBank[i].reset;
    return bank;
}

bool bank_enabled(const RegBank& bank) { return get(bank.word[kWordMode], TKD_LREG_MODE_ENABLE_LSB, 1); }

}  // namespace

RegModel::RegModel() { reset(); }

void RegModel::reset() {
    state_ = RegState();
    for (const auto& reg : kGlobalRw) state_.global[reg.offset >> 2] = reg.reset & reg.mask;
    for (auto& node : state_.node) node = TKD_REG_TREE_NODE_RST;
    for (auto& lane : state_.lane) {
        lane = RegLane();
        lane.shadow = reset_bank();
        lane.pending = reset_bank();
        lane.active = reset_bank();
    }
}

bool RegModel::mapped(uint16_t addr) {
    const int page = addr >> TKD_REG_PAGE_LSB;
    const uint16_t offset = addr & kOffsetMask;
    if (page >= kLanePageFirst && page <= kLanePageLast) return lane_offset_mapped(offset);
    if (page != 0) return false;
    if (find_global_rw(offset)) return true;
    for (uint16_t ro : kGlobalRo)
        if (ro == offset) return true;
    if (offset >= TKD_REG_TREE_BASE && offset < kTreeEnd) return true;
    return offset >= TKD_REG_DET_BASE && offset < kDetEnd;
}

uint32_t RegModel::rw_mask(uint16_t addr) {
    const int page = addr >> TKD_REG_PAGE_LSB;
    const uint16_t offset = addr & kOffsetMask;
    if (page == 0) {
        if (const GlobalReg* reg = find_global_rw(offset)) return reg->mask;
        if (offset >= TKD_REG_TREE_BASE && offset < kTreeEnd) return 0xFFFFFFFFu;
        return 0;
    }
    if (page > kLanePageLast) return 0;
    if (offset < kRegBankWords * 4) return kBank[offset >> 2].mask;
    switch (offset) {
        case TKD_LREG_EVENT_ENABLE:
            return kEventMask;
        case TKD_LREG_RING_BASE_LO:
            return field(TKD_LREG_RING_BASE_LO_ADDR_LSB, TKD_LREG_RING_BASE_LO_ADDR_W);
        case TKD_LREG_RING_BASE_HI:
            return field(0, TKD_LREG_RING_BASE_HI_ADDR_W);
        case TKD_LREG_RING_CTRL:
            return kRingCtrlMask;
        case TKD_LREG_RING_TAIL:
            return kIndexMask;
        default:
            return 0;
    }
}

uint32_t RegModel::reset_value(uint16_t addr) {
    const int page = addr >> TKD_REG_PAGE_LSB;
    const uint16_t offset = addr & kOffsetMask;
    if (page == 0) {
        switch (offset) {
            case TKD_REG_ID:
                return TKD_REG_ID_RST;
            case TKD_REG_VERSION:
                return TKD_REG_VERSION_RST;
            case TKD_REG_CONFIG:
                return TKD_REG_CONFIG_RST;
            default:
                break;
        }
        if (const GlobalReg* reg = find_global_rw(offset)) return reg->reset;
        if (offset >= TKD_REG_TREE_BASE && offset < kTreeEnd) return TKD_REG_TREE_NODE_RST;
        return 0;
    }
    if (offset < kRegBankWords * 4) return kBank[offset >> 2].reset;
    if (offset >= TKD_LREG_ACTIVE && offset < TKD_LREG_ACTIVE + kRegBankWords * 4)
        return kBank[(offset - TKD_LREG_ACTIVE) >> 2].reset;
    return 0;
}

uint32_t RegModel::ring_mask(uint32_t ring_word) {
    const uint32_t base = get(ring_word, TKD_LREG_RING_BASE_LSB, TKD_LREG_RING_BASE_W);
    const uint32_t quota = get(ring_word, TKD_LREG_RING_QUOTA_LSB, TKD_LREG_RING_QUOTA_W);
    const uint64_t units = quota >= 64 ? ~0ull : (1ull << quota) - 1;
    return uint32_t(units << base);
}

uint32_t RegModel::held_mask(int lane) const {
    const RegLane& state = state_.lane[lane];
    uint32_t mask = state.release_mask;
    if (bank_enabled(state.active)) mask |= ring_mask(state.active.word[kWordRing]);
    if (state.pending_valid && bank_enabled(state.pending)) mask |= ring_mask(state.pending.word[kWordRing]);
    return mask;
}

bool RegModel::take_moves_ring(int lane) const {
    const RegLane& state = state_.lane[lane];
    if (!state.pending_valid || !bank_enabled(state.active)) return false;
    if (!bank_enabled(state.pending)) return true;
    return state.pending.word[kWordRing] != state.active.word[kWordRing];
}

bool RegModel::retune(int lane) const {
    const RegLane& state = state_.lane[lane];
    const uint32_t mode_bits = field(TKD_LREG_MODE_ENABLE_LSB, 1) | field(TKD_LREG_MODE_AUTO_LSB, 1);
    const RegBank& pending = state.pending;
    const RegBank& active = state.active;
    return ((pending.word[kWordMode] ^ active.word[kWordMode]) & mode_bits) != 0 ||
           pending.word[kWordCentre] != active.word[kWordCentre] ||
           pending.word[kWordBandwidth] != active.word[kWordBandwidth] ||
           pending.word[kWordGain] != active.word[kWordGain] ||
           pending.word[kWordRing] != active.word[kWordRing];
}

uint64_t RegModel::dma_ring_base(int lane) const {
    const RegLane& state = state_.lane[lane];
    return (uint64_t(state.ring_base_hi) << 32) | state.ring_base_lo;
}

RegCommitCheck RegModel::check_commit(int lane, bool take) const {
    const RegLane& state = state_.lane[lane];
    const RegBank& shadow = state.shadow;
    RegCommitCheck verdict;
    if (state.in_reset) {
        verdict.code = TKD_REFUSE_RESET;
        return verdict;
    }
    // a move or drop of the enabled ring must wait for the previous release. A take in this cycle
    // makes the pending bank the one in force, and its own move counts as a release already.
    const bool taking = take && state.pending_valid;
    const RegBank& in_force = taking ? state.pending : state.active;
    const bool moves = bank_enabled(in_force) &&
                       (!bank_enabled(shadow) || shadow.word[kWordRing] != in_force.word[kWordRing]);
    const bool releasing = moves && (state.release_mask != 0 || (taking && take_moves_ring(lane)));
    if (!bank_enabled(shadow)) {
        verdict.accepted = !releasing;
        if (releasing) verdict.code = TKD_REFUSE_RELEASE;
        return verdict;
    }

    const uint32_t mode = shadow.word[kWordMode];
    const uint32_t ring = shadow.word[kWordRing];
    const uint32_t weight = shadow.word[kWordWeight];
    const bool automatic = get(mode, TKD_LREG_MODE_AUTO_LSB, 1);
    const uint32_t clen = get(mode, TKD_LREG_MODE_CLEN_LSB, TKD_LREG_MODE_CLEN_W);
    const uint32_t base = get(ring, TKD_LREG_RING_BASE_LSB, TKD_LREG_RING_BASE_W);
    const uint32_t quota = get(ring, TKD_LREG_RING_QUOTA_LSB, TKD_LREG_RING_QUOTA_W);
    const uint32_t capture = 2048u << clen;
    const uint32_t bandwidth = shadow.word[kWordBandwidth];

    uint32_t others = 0;
    for (int other = 0; other < kRegLanes; ++other)
        if (other != lane) others |= held_mask(other);
    const uint64_t own = (((1ull << quota) - 1) << base);

    if (capture + TKD_QUOTA_MARGIN_UNITS * 1024u > 1024u * quota)
        verdict.code = TKD_REFUSE_QUOTA;
    else if (base + quota > kRegRingUnits || clen == 3)
        verdict.code = TKD_REFUSE_RANGE;
    else if (own & others)
        verdict.code = TKD_REFUSE_OVERLAP;
    else if (get(weight, TKD_LREG_WEIGHT_LANE_LSB, TKD_LREG_WEIGHT_LANE_W) == 0 ||
             get(weight, TKD_LREG_WEIGHT_DMA_LSB, TKD_LREG_WEIGHT_DMA_W) == 0)
        verdict.code = TKD_REFUSE_WEIGHT;
    else if (!automatic && (bandwidth == 0 || bandwidth > 1024))
        verdict.code = TKD_REFUSE_BANDWIDTH;
    else if (releasing)
        verdict.code = TKD_REFUSE_RELEASE;
    else
        verdict.accepted = true;
    return verdict;
}

uint32_t RegModel::read_lane(int lane, uint16_t offset, const RegHwInputs& hw, bool* ok) const {
    const RegLane& state = state_.lane[lane];
    *ok = true;
    if (offset < kRegBankWords * 4) return state.shadow.word[offset >> 2];
    if (offset >= TKD_LREG_ACTIVE && offset < TKD_LREG_ACTIVE + kRegBankWords * 4)
        return state.active.word[(offset - TKD_LREG_ACTIVE) >> 2];
    switch (offset) {
        case TKD_LREG_CTRL:
            return (uint32_t(state.pending_valid) << TKD_LREG_CTRL_COMMIT_LSB) |
                   (uint32_t(state.in_reset) << TKD_LREG_CTRL_RESET_LSB);
        case TKD_LREG_STATUS:
            return (hw.status[lane] & kStatusMask) | (uint32_t(state.refuse) << TKD_LREG_STATUS_REFUSE_LSB);
        case TKD_LREG_RATE:
            return hw.rate[lane];
        case TKD_LREG_OFFSET:
            return hw.offset[lane];
        case TKD_LREG_SNR:
            return hw.snr[lane];
        case TKD_LREG_EVENT:
            return state.event;
        case TKD_LREG_EVENT_ENABLE:
            return state.event_enable;
        case TKD_LREG_CNT_OVERFLOW:
            return state.counter[kCntOverflow];
        case TKD_LREG_CNT_DROP:
            return state.counter[kCntDrop];
        case TKD_LREG_CNT_RETRY:
            return state.counter[kCntRetry];
        case TKD_LREG_CNT_REFUSE:
            return state.counter[kCntRefuse];
        case TKD_LREG_CNT_ERROR:
            return state.counter[kCntError];
        case TKD_LREG_CNT_EXPIRE:
            return state.counter[kCntExpire];
        case TKD_LREG_RING_BASE_LO:
            return state.ring_base_lo;
        case TKD_LREG_RING_BASE_HI:
            return state.ring_base_hi;
        case TKD_LREG_RING_CTRL:
            return state.ring_ctrl;
        case TKD_LREG_RING_HEAD:
            return hw.head[lane] & kIndexMask;
        case TKD_LREG_RING_TAIL:
            return state.ring_tail;
        case TKD_LREG_RING_DOORBELL:
            return 0;
        default:
            *ok = false;
            return 0;
    }
}

uint32_t RegModel::read_value(uint16_t addr, const RegHwInputs& hw, bool* ok) const {
    *ok = mapped(addr);
    if (!*ok) return 0;
    const int page = addr >> TKD_REG_PAGE_LSB;
    const uint16_t offset = addr & kOffsetMask;
    if (page != 0) return read_lane(page - kLanePageFirst, offset, hw, ok);

    if (offset >= TKD_REG_TREE_BASE && offset < kTreeEnd) return state_.node[(offset - TKD_REG_TREE_BASE) >> 2];
    if (offset >= TKD_REG_DET_BASE && offset < kDetEnd) {
        const int entry = (offset - TKD_REG_DET_BASE) / TKD_REG_DET_STRIDE;
        switch ((offset - TKD_REG_DET_BASE) % TKD_REG_DET_STRIDE) {
            case TKD_REG_DET_CENTRE - TKD_REG_DET_BASE:
                return hw.det_centre[entry] & field(0, TKD_REG_DET_CENTRE_VALUE_W);
            case TKD_REG_DET_BANDWIDTH - TKD_REG_DET_BASE:
                return hw.det_bandwidth[entry] & field(0, TKD_REG_DET_BANDWIDTH_VALUE_W);
            case TKD_REG_DET_POWER - TKD_REG_DET_BASE:
                return hw.det_power[entry] & field(0, TKD_REG_DET_POWER_VALUE_W);
            default: {
                const uint8_t claim = hw.claim[entry];
                return (uint32_t(entry < hw.det_count) << TKD_REG_DET_FLAGS_VALID_LSB) |
                       (uint32_t(claim & 1) << TKD_REG_DET_FLAGS_CLAIMED_LSB) |
                       (uint32_t((claim >> 1) & 7) << TKD_REG_DET_FLAGS_LANE_LSB);
            }
        }
    }

    switch (offset) {
        case TKD_REG_TIME_LO:
            return uint32_t(hw.adc_count);
        case TKD_REG_TIME_HI:
            return state_.time_hi;
        case TKD_REG_INT_STATUS:
            return state_.int_lane | (uint32_t(state_.int_psd) << TKD_REG_INT_STATUS_PSD_LSB);
        case TKD_REG_PSD_FLOOR:
            return (hw.floor & field(0, TKD_REG_PSD_FLOOR_VALUE_W)) |
                   (uint32_t(hw.floor_valid) << TKD_REG_PSD_FLOOR_VALID_LSB);
        case TKD_REG_DET_STATUS:
            return (hw.det_count & field(0, TKD_REG_DET_STATUS_COUNT_W)) |
                   (uint32_t(hw.det_overflow) << TKD_REG_DET_STATUS_OVERFLOW_LSB) |
                   (uint32_t(state_.publish) << TKD_REG_DET_STATUS_PUBLISH_LSB);
        case TKD_REG_TREE_CTRL: {
            const uint32_t select = state_.global[TKD_REG_TREE_CTRL >> 2] & 1;
            const uint32_t busy = (hw.tree_busy & 3) | (1u << select);
            return select | (busy << TKD_REG_TREE_CTRL_BUSY_LSB);
        }
        default:
            break;
    }
    if (find_global_rw(offset)) return state_.global[offset >> 2];
    return reset_value(addr);
}

int RegModel::write_lane(int lane, uint16_t offset, uint32_t data, const RegHwInputs& hw, RegState& next) {
    const RegLane& state = state_.lane[lane];
    RegLane& after = next.lane[lane];
    const bool ring_on = state.ring_ctrl & kRingEnable;

    if (offset < kRegBankWords * 4) {
        after.shadow.word[offset >> 2] = data & kBank[offset >> 2].mask;
        return kRespOkay;
    }
    switch (offset) {
        case TKD_LREG_CTRL: {
            const bool commit = get(data, TKD_LREG_CTRL_COMMIT_LSB, 1);
            const bool reset = get(data, TKD_LREG_CTRL_RESET_LSB, 1);
            reset_written_[lane] = reset;
            if (reset && !state.in_reset) {
                after.in_reset = true;
                after.pending_valid = false;
                reset_started_[lane] = true;
            }
            if (commit) {
                RegCommitCheck verdict = check_commit(lane, hw.take[lane]);
                if (reset) verdict = RegCommitCheck{false, TKD_REFUSE_RESET};
                if (verdict.accepted) {
                    after.pending = state.shadow;
                    after.pending_valid = true;
                    accepted_[lane] = true;
                } else {
                    after.refuse = verdict.code;
                    after.event |= 1u << TKD_LREG_EVENT_REFUSED_LSB;
                }
            }
            return kRespOkay;
        }
        case TKD_LREG_EVENT:
            after.event = state.event & ~data & kEventMask;
            return kRespOkay;
        case TKD_LREG_EVENT_ENABLE:
            after.event_enable = data & kEventMask;
            return kRespOkay;
        case TKD_LREG_RING_BASE_LO:
            if (ring_on) return kRespSlverr;
            after.ring_base_lo = data & rw_mask(TKD_REG_LANE_BASE + offset);
            return kRespOkay;
        case TKD_LREG_RING_BASE_HI:
            if (ring_on) return kRespSlverr;
            after.ring_base_hi = data & rw_mask(TKD_REG_LANE_BASE + offset);
            return kRespOkay;
        case TKD_LREG_RING_CTRL: {
            const uint32_t value = data & kRingCtrlMask;
            if (ring_on && (value & kRingLog2) != (state.ring_ctrl & kRingLog2)) return kRespSlverr;
            after.ring_ctrl = value;
            if (!ring_on && (value & kRingEnable)) {
                after.ring_tail = 0;
                after.ring_start = true;
            }
            return kRespOkay;
        }
        case TKD_LREG_RING_TAIL:
            after.ring_tail = data & kIndexMask;
            return kRespOkay;
        case TKD_LREG_RING_DOORBELL: {
            const uint32_t log2 = state.ring_ctrl & kRingLog2;
            const uint32_t add = data & field(0, TKD_LREG_RING_DOORBELL_ADD_W);
            after.ring_tail = (state.ring_tail + add) & field(0, log2) & kIndexMask;
            return kRespOkay;
        }
        default:
            return kRespOkay;
    }
}

int RegModel::write_value(uint16_t addr, uint32_t data, uint8_t strb, const RegHwInputs& hw, RegState& next) {
    if (!mapped(addr) || strb != 0xF) return kRespSlverr;
    const int page = addr >> TKD_REG_PAGE_LSB;
    const uint16_t offset = addr & kOffsetMask;
    if (page != 0) return write_lane(page - kLanePageFirst, offset, data, hw, next);

    if (offset >= TKD_REG_TREE_BASE && offset < kTreeEnd) {
        const int index = (offset - TKD_REG_TREE_BASE) >> 2;
        const int bank = index / kRegTreeNodes;
        const int select = state_.global[TKD_REG_TREE_CTRL >> 2] & 1;
        if (((hw.tree_busy >> bank) & 1) || select == bank) return kRespSlverr;
        next.node[index] = data;
        return kRespOkay;
    }
    if (offset == TKD_REG_INT_STATUS) {
        if (get(data, TKD_REG_INT_STATUS_PSD_LSB, 1)) next.int_psd = false;
        return kRespOkay;
    }
    if (const GlobalReg* reg = find_global_rw(offset)) next.global[offset >> 2] = data & reg->mask;
    return kRespOkay;
}

void RegModel::step(const RegHwInputs& hw, const RegAccess& write, const RegAccess& read, RegResult* write_result,
                    RegResult* read_result) {
    RegState next = state_;
    for (auto& lane : next.lane) lane.ring_start = false;
    accepted_.fill(false);
    reset_started_.fill(false);
    reset_written_.fill(false);

    // read samples the state before this edge
    if (read.valid) {
        bool ok = false;
        const uint32_t data = read_value(read.addr, hw, &ok);
        *read_result = ok ? RegResult{data, kRespOkay} : RegResult{0, kRespSlverr};
        if (ok && (read.addr & 0xFFFC) == TKD_REG_TIME_LO) next.time_hi = uint32_t(hw.adc_count >> 32);
    }

    if (write.valid) write_result->resp = write_value(write.addr, write.data, write.strb, hw, next);

    // psd publish and node port
    if (hw.det_pulse) {
        next.int_psd = true;
        next.publish = uint16_t(state_.publish + 1);
    }
    next.cum_node = state_.node[hw.node_addr & (kRegTreeBanks * kRegTreeNodes - 1)];

    for (int lane = 0; lane < kRegLanes; ++lane) {
        const RegLane& state = state_.lane[lane];
        RegLane& after = next.lane[lane];

        // commit taken at the boundary
        uint32_t new_release = 0;
        if (hw.take[lane] && state.pending_valid && !reset_started_[lane]) {
            if (take_moves_ring(lane)) new_release = ring_mask(state.active.word[kWordRing]);
            after.active = state.pending;
            if (!accepted_[lane]) after.pending_valid = false;
        }
        if (hw.release[lane])
            after.release_mask = new_release;
        else
            after.release_mask = state.release_mask | new_release;

        // events and counters
        uint16_t set = 0;
        const uint8_t sch = hw.sch_event[lane];
        if (sch & (1u << kSchEventLock)) set |= 1u << TKD_LREG_EVENT_LOCK_LSB;
        if (sch & (1u << kSchEventRestart)) set |= 1u << TKD_LREG_EVENT_RESTART_LSB;
        if (sch & (1u << kSchEventClass)) set |= 1u << TKD_LREG_EVENT_CLASS_LSB;
        if (sch & (1u << kSchEventReclass)) set |= 1u << TKD_LREG_EVENT_RECLASS_LSB;
        if (sch & (1u << kSchEventExpire)) set |= 1u << TKD_LREG_EVENT_EXPIRED_LSB;
        if (sch & (1u << kSchEventRefuse)) set |= 1u << TKD_LREG_EVENT_ADMISSION_LSB;
        if (hw.overflow[lane]) set |= 1u << TKD_LREG_EVENT_OVERFLOW_LSB;
        if (hw.error[lane]) set |= 1u << TKD_LREG_EVENT_ERROR_LSB;
        if (hw.desc[lane]) set |= 1u << TKD_LREG_EVENT_DESC_LSB;
        if (hw.record[lane]) set |= 1u << TKD_LREG_EVENT_RECORD_LSB;
        if (hw.drop[lane]) set |= 1u << TKD_LREG_EVENT_DROP_LSB;
        after.event |= set;
        if (hw.overflow[lane]) after.counter[kCntOverflow] = saturating_add(state.counter[kCntOverflow]);
        if (hw.drop[lane]) after.counter[kCntDrop] = saturating_add(state.counter[kCntDrop]);
        if (sch & (1u << kSchEventRetry)) after.counter[kCntRetry] = saturating_add(state.counter[kCntRetry]);
        if (sch & (1u << kSchEventRefuse)) after.counter[kCntRefuse] = saturating_add(state.counter[kCntRefuse]);
        if (hw.error[lane]) after.counter[kCntError] = saturating_add(state.counter[kCntError]);
        if (sch & (1u << kSchEventExpire)) after.counter[kCntExpire] = saturating_add(state.counter[kCntExpire]);

        // leaving a lane soft reset. A reset written in the same cycle starts again at once.
        if (hw.reset_done[lane] && state.in_reset) {
            after.in_reset = reset_written_[lane];
            after.active = reset_bank();
            after.refuse = 0;
            after.event = 0;
            after.counter.fill(0);
            after.pending_valid = false;
            after.release_mask = 0;
        }

        // interrupt summary, registered
        if (state.event & state.event_enable)
            next.int_lane |= uint8_t(1u << lane);
        else
            next.int_lane &= uint8_t(~(1u << lane));
    }

    const uint32_t status = state_.int_lane | (uint32_t(state_.int_psd) << TKD_REG_INT_STATUS_PSD_LSB);
    next.irq = (status & state_.global[TKD_REG_INT_ENABLE >> 2]) != 0;

    state_ = next;
}

}  // namespace tkd
