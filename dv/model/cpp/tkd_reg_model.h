#pragma once

#include <array>
#include <cstdint>

namespace tkd {

constexpr int kRegLanes = 8;
constexpr int kRegDetections = 16;
constexpr int kRegTreeBanks = 2;
constexpr int kRegTreeNodes = 32;
constexpr int kRegBankWords = 11;
constexpr int kRegCounters = 6;
constexpr int kRegRingUnits = 32;

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

// sch_reg_event bit order
constexpr int kSchEventLock = 0;
constexpr int kSchEventRestart = 1;
constexpr int kSchEventClass = 2;
constexpr int kSchEventReclass = 3;
constexpr int kSchEventRetry = 4;
constexpr int kSchEventRefuse = 5;
constexpr int kSchEventExpire = 6;

// counter order, CNT_OVERFLOW first as in the map
enum RegCounter { kCntOverflow = 0, kCntDrop, kCntRetry, kCntRefuse, kCntError, kCntExpire };

struct RegHwInputs {
    std::array<bool, kRegLanes> take{};
    std::array<bool, kRegLanes> reset_done{};
    std::array<uint8_t, kRegLanes> sch_event{};
    std::array<uint32_t, kRegLanes> status{};
    std::array<uint32_t, kRegLanes> rate{};
    std::array<uint32_t, kRegLanes> offset{};
    std::array<uint16_t, kRegLanes> snr{};
    std::array<uint8_t, kRegDetections> claim{};
    uint8_t tree_busy = 0;
    uint64_t adc_count = 0;
    std::array<bool, kRegLanes> overflow{};
    std::array<bool, kRegLanes> release{};
    std::array<uint16_t, kRegLanes> head{};
    std::array<bool, kRegLanes> desc{};
    std::array<bool, kRegLanes> record{};
    std::array<bool, kRegLanes> drop{};
    std::array<bool, kRegLanes> error{};
    bool det_pulse = false;
    uint8_t det_count = 0;
    bool det_overflow = false;
    std::array<uint16_t, kRegDetections> det_centre{};
    std::array<uint16_t, kRegDetections> det_bandwidth{};
    std::array<uint16_t, kRegDetections> det_power{};
    uint16_t floor = 0;
    bool floor_valid = false;
    uint8_t node_addr = 0;
};

struct RegAccess {
    bool valid = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
};

struct RegResult {
    uint32_t data = 0;
    int resp = kRespOkay;
};

// shadow, pending and active banks share this layout, word i at offset 4 i
struct RegBank {
    std::array<uint32_t, kRegBankWords> word{};
};

struct RegLane {
    RegBank shadow;
    RegBank pending;
    RegBank active;
    bool pending_valid = false;
    bool in_reset = false;
    uint8_t refuse = 0;
    uint16_t event = 0;
    uint16_t event_enable = 0;
    std::array<uint32_t, kRegCounters> counter{};
    uint32_t release_mask = 0;
    uint32_t ring_base_lo = 0;
    uint32_t ring_base_hi = 0;
    uint32_t ring_ctrl = 0;
    uint32_t ring_tail = 0;
    bool ring_start = false;
};

struct RegState {
    std::array<uint32_t, 64> global{};  // word-indexed RW globals of page 0, offsets below 0x100
    std::array<uint32_t, kRegTreeBanks * kRegTreeNodes> node{};
    uint32_t time_hi = 0;
    uint16_t publish = 0;
    bool int_psd = false;
    uint8_t int_lane = 0;
    bool irq = false;
    uint32_t cum_node = 0;
    std::array<RegLane, kRegLanes> lane;
};

// one refusal verdict of the commit check
struct RegCommitCheck {
    bool accepted = false;
    uint8_t code = 0;
};

class RegModel {
  public:
    RegModel();

    void reset();

    // one clock cycle: the read is sampled and the write applied before the edge
    void step(const RegHwInputs& hw, const RegAccess& write, const RegAccess& read, RegResult* write_result,
              RegResult* read_result);

    const RegState& state() const { return state_; }

    // address classification, used by stimulus
    static bool mapped(uint16_t addr);
    static uint32_t rw_mask(uint16_t addr);
    static uint32_t reset_value(uint16_t addr);

    // ring regions for the overlap check, as the lane holds them now
    uint32_t held_mask(int lane) const;
    static uint32_t ring_mask(uint32_t ring_word);
    bool take_moves_ring(int lane) const;

    // expected unit outputs in the current cycle
    bool irq() const { return state_.irq; }
    bool lane_reset(int lane) const { return state_.lane[lane].in_reset; }
    bool pending(int lane) const { return state_.lane[lane].pending_valid; }
    bool retune(int lane) const;
    uint32_t global(uint16_t offset) const { return state_.global[offset >> 2]; }
    uint64_t dma_ring_base(int lane) const;

    RegCommitCheck check_commit(int lane, bool take) const;

  private:
    uint32_t read_value(uint16_t addr, const RegHwInputs& hw, bool* ok) const;
    uint32_t read_lane(int lane, uint16_t offset, const RegHwInputs& hw, bool* ok) const;
    int write_value(uint16_t addr, uint32_t data, uint8_t strb, const RegHwInputs& hw, RegState& next);
    int write_lane(int lane, uint16_t offset, uint32_t data, const RegHwInputs& hw, RegState& next);

    RegState state_;
    std::array<bool, kRegLanes> accepted_{};
    std::array<bool, kRegLanes> reset_started_{};
    std::array<bool, kRegLanes> reset_written_{};
};

}  // namespace tkd
