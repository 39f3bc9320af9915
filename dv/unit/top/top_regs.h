#pragma once

#include <vector>

#include "top_tests.h"

namespace tkd {

enum Access { kRo, kRw, kW1c, kW1s, kWo };

struct RegSpec {
    uint16_t offset;
    uint32_t reset;
    Access access;
    uint32_t writable;
    const char* name;
};

// reset values and writable bits as listed on the interface page
inline const std::vector<RegSpec> kGlobalRegs = {
    {0x000, 0x544B4430, kRo, 0, "ID"},
    {0x004, 0x00000100, kRo, 0, "VERSION"},
    {0x008, 0x20104008, kRo, 0, "CONFIG"},
    {0x010, 0, kRo, 0, "TIME_LO"},
    {0x014, 0, kRo, 0, "TIME_HI"},
    {0x020, 0, kW1c, 0, "INT_STATUS"},
    {0x024, 0, kRw, 0x000001FF, "INT_ENABLE"},
    {0x040, 0x00000030, kRw, 0x00000071, "PSD_CTRL"},
    {0x044, 0x00400080, kRw, 0x03FF03FF, "PSD_THRESHOLD"},
    {0x048, 0x00040040, kRw, 0x1FFF03FF, "PSD_SHAPE"},
    {0x04C, 0, kRo, 0, "PSD_FLOOR"},
    {0x050, 0, kRo, 0, "DET_STATUS"},
    {0x080, 16384, kRw, 0x00FFFFFF, "SCH_CYC_QUANTUM"},
    {0x084, 512, kRw, 0x0000FFFF, "SCH_CUM_QUANTUM"},
    {0x088, 16384, kRw, 0x00FFFFFF, "SCH_CYC_BUDGET"},
    {0x08C, 512, kRw, 0x00000FFF, "SCH_CUM_BUDGET"},
    {0x090, 0x04010000, kRw, 0x0FFFFFFF, "SCH_BACKOFF"},
    {0x094, 1024, kRw, 0x0000FFFF, "SCH_ANCHOR"},
    {0x098, 0x00100000, kRw, 0x0FFFFFFF, "SCH_RETRY"},
    {0x09C, 32, kRw, 0x00000FFF, "SCH_HANDOVER"},
    {0x0A0, 256, kRw, 0x0000FFFF, "SCH_MAX_BURST"},
    {0x0A4, 3072, kRw, 0x0000FFFF, "SCH_SETTLE"},
    {0x0A8, 0x012A00EA, kRw, 0xFFFFFFFF, "CYC_THRESHOLD"},
    {0x0B0, 0x003B022C, kRw, 0xFFFFFFFF, "CAR_LOOP"},
    {0x0B4, 0x00000A0C, kRw, 0x00001F1F, "CAR_STEP"},
    {0x0B8, 0x06000020, kRw, 0xFFFF00FF, "LLR_MONITOR"},
    {0x0BC, 0x6D1453D3, kRw, 0xFFFFFFFF, "LLR_KAPPA"},
    {0x0C0, 0x00000100, kRo, 0, "TREE_CTRL"},
};

inline const std::vector<RegSpec> kLaneRegs = {
    {0x000, 0, kRw, 0x00000033, "MODE"},
    {0x004, 0, kRw, 0xFFFFFFFF, "CENTRE"},
    {0x008, 0, kRw, 0x00001FFF, "BANDWIDTH"},
    {0x00C, 0, kRw, 0x00003F1F, "RING"},
    {0x010, 0x00000101, kRw, 0x00000F0F, "WEIGHT"},
    {0x014, 0, kRw, 0x00000003, "BLOCK"},
    {0x018, 0x00000100, kRw, 0x0000FFFF, "GAIN"},
    {0x01C, 0x00000010, kRw, 0x000000FF, "LLR_SCALE"},
    {0x020, 0x486E196A, kRw, 0xFFFFFFFF, "APSK16"},
    {0x024, 0x2C090F81, kRw, 0xFFFFFFFF, "APSK32_A"},
    {0x028, 0x000051B7, kRw, 0x0000FFFF, "APSK32_B"},
    {0x080, 0, kW1s, 0, "CTRL"},
    {0x084, 0, kRo, 0, "STATUS"},
    {0x088, 0, kRo, 0, "RATE"},
    {0x08C, 0, kRo, 0, "OFFSET"},
    {0x090, 0, kRo, 0, "SNR"},
    {0x094, 0, kW1c, 0, "EVENT"},
    {0x098, 0, kRw, 0x00000FFF, "EVENT_ENABLE"},
    {0x0A0, 0, kRo, 0, "CNT_OVERFLOW"},
    {0x0A4, 0, kRo, 0, "CNT_DROP"},
    {0x0A8, 0, kRo, 0, "CNT_RETRY"},
    {0x0AC, 0, kRo, 0, "CNT_REFUSE"},
    {0x0B0, 0, kRo, 0, "CNT_ERROR"},
    {0x0B4, 0, kRo, 0, "CNT_EXPIRE"},
    {0x0C0, 0, kRw, 0xFFFFFFF0, "RING_BASE_LO"},
    {0x0C4, 0, kRw, 0x000000FF, "RING_BASE_HI"},
    {0x0C8, 0, kRw, 0x0000000F, "RING_CTRL"},
    {0x0CC, 0, kRo, 0, "RING_HEAD"},
    {0x0D0, 0, kRw, 0x00000FFF, "RING_TAIL"},
    {0x0D4, 0, kWo, 0, "RING_DOORBELL"},
};

constexpr uint32_t kTreeNodeReset = 0xBEF00000;

// shadow and active bank, with the active copy at +0x40
inline std::vector<RegSpec> lane_map() {
    std::vector<RegSpec> map = kLaneRegs;
    for (const RegSpec& reg : kLaneRegs) {
        if (reg.offset <= 0x028) map.push_back({uint16_t(reg.offset + 0x40), reg.reset, kRo, 0, reg.name});
    }
    return map;
}

inline void check_reset_values(TopBench& bench) {
    for (const RegSpec& reg : kGlobalRegs) bench.expect_read(reg.offset, reg.reset, 0xFFFFFFFF, reg.name);
    for (int lane = 0; lane < kLanes; ++lane) {
        for (const RegSpec& reg : lane_map()) bench.expect_read(lane_addr(lane, reg.offset), reg.reset, 0xFFFFFFFF, reg.name);
    }
}

}  // namespace tkd
