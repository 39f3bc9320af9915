#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "tkd_car_model.h"
#include "tkd_cum_model.h"
#include "tkd_llr_model.h"
#include "tkd_tim_model.h"

namespace tkd_demod {

constexpr unsigned kLlrFlagAcq = tkd_llr::kRecordAcq;
constexpr unsigned kLlrFlagSnrLow = tkd_llr::kRecordSnrLow;
constexpr unsigned kLlrFlagReclass = tkd_llr::kRecordReclass;
constexpr unsigned kLlrFlagShort = tkd_llr::kRecordShort;

// settings latched when the lane is admitted
struct LaneConfig {
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned dcode = 0;

    // capture start c, which opens the acquisition burst, and anchor a, the first sample pushed
    uint32_t capture_start = 0;
    uint32_t anchor = 0;

    // tkd_tim
    uint32_t rot = 0;
    uint32_t rate = 1u << 30;
    uint32_t recip = 1u << 15;
    unsigned bank = 6;

    // lane bank
    unsigned ncode = 0;
    unsigned llr_gain = 0x10;
    std::array<int32_t, 2> r16{0x196A, 0x486E};
    std::array<int32_t, 3> r32{0x0F81, 0x2C09, 0x51B7};
    unsigned gain = 0x100;

    // global registers
    unsigned cma_shift = 12;
    unsigned lms_shift = 10;
    unsigned kpc = 556;
    unsigned kic = 59;
    unsigned err_th = 0x20;
    int snr_low = 0x0600;
    unsigned k16 = 0x53D3;
    unsigned k32 = 0x6D14;
    unsigned settle = 256;
    unsigned max_burst = 256;
    std::array<uint32_t, tkd_cum::kNodes> tree{};

    // floor (Q6.6 log2) and its period code, latched at tuning
    unsigned floor = 0;
    unsigned fcode = 0;
    uint32_t band_power = 0;
};

struct DemodBurst {
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned burst = 0;

    uint32_t first_seq = 0;
    uint32_t sample_count = 0;
    uint32_t first_symbol = 0;
    uint32_t symbol_count = 0;

    // CLASS of the record, the class in force during the burst (NONE for acquisition)
    unsigned cls = 0;
    int snr = 0;

    // FLAG of the tkd_llr record token (kLlrFlag*)
    unsigned flags = 0;
    bool acquisition = false;
    bool reject = false;
    bool error = false;

    // class of the last LLR symbol and the zero LLRs that pad the last group, from the record token
    unsigned llr_cls = 0;
    unsigned pad = 0;

    // 48 bytes per group of 64 LLRs, in bus byte order, beats 0 to 2
    std::vector<uint8_t> llr_bytes;
};

// lane bank fields that a commit without a retune changes
struct LaneBank {
    unsigned ncode = 0;
    unsigned llr_gain = 0x10;
    std::array<int32_t, 2> r16{0x196A, 0x486E};
    std::array<int32_t, 3> r32{0x0F81, 0x2C09, 0x51B7};
    unsigned gain = 0x100;
};

// outcome of one cumulant block
struct Decision {
    bool acquisition = true;
    uint32_t block_start = 0;
    uint32_t block_end = 0;
    unsigned symbols = 0;
    tkd_cum::Result result;
};

// reclassification request of the quality monitor as tkd_sch takes it
struct ReclassRequest {
    uint32_t seq = 0;
    unsigned reason = 0;
    uint64_t error = 0;
    int64_t threshold = 0;
    bool placed = false;
    uint32_t block_start = 0;
    uint32_t block_end = 0;
};

class LaneDemod {
  public:
    enum State { kIdle, kAcquire, kRun, kReclass, kStopped };

    void start(const LaneConfig& config);

    // one lane sample in sequence order, from the anchor on
    void push(int16_t re, int16_t im, uint32_t seq);

    // lane soft reset, the close token of tkd_llr, whose record tkd_dma discards
    void close();

    // a commit pending in tkd_reg, taken at the next boundary lock
    void commit(const LaneBank& bank);

    // tree bank content latched by the blocks placed from now on
    void set_tree(const std::array<uint32_t, tkd_cum::kNodes>& tree) { config_.tree = tree; }

    // end boundary at b for a retune, a ring change or an AXI error, after which the lane drains
    void end_at(uint32_t boundary, bool error);

    // a reject decision ends the attempt, and samples pushed after it are ignored
    bool rejected() const { return rejected_; }

    // lane sample index at which the stream stopped, the block end of a reject or the end boundary
    uint32_t stop_seq() const { return stop_seq_; }

    State state() const { return state_; }
    bool committed() const { return committed_; }
    unsigned cls() const { return cls_; }
    uint32_t next_seq() const { return expected_seq_; }

    std::vector<DemodBurst> take_bursts();
    const std::vector<Decision>& decisions() const { return decisions_; }
    const tkd_car::Model& car() const { return car_; }
    const std::vector<ReclassRequest>& requests() const { return requests_; }

    // symbol tokens from tkd_car, kept while set and cleared by start
    bool keep_symbols = false;
    std::vector<tkd_car::Symbol> symbols;

    // Farrow instants of tkd_tim, kept while set and cleared by start, and its Gardner corrections
    void keep_instants(bool keep) { tim_.keep_instants = keep; }
    const tkd_tim::Model& timing() const { return tim_; }

  private:
    void place_reclass(const tkd_llr::Request& monitor);
    void lock_boundary(bool block_end);
    void take_bank();
    void collect();

    LaneConfig config_;
    tkd_tim::Model tim_;
    tkd_car::Model car_;
    tkd_llr::Model llr_;
    tkd_cum::LaneAccumulator accumulator_;

    tkd_tim::LaneSettings tim_settings_;
    tkd_car::LaneSettings car_settings_;
    tkd_car::Globals car_globals_;
    tkd_cum::LaneSettings cum_settings_;
    tkd_llr::LaneSettings llr_settings_;

    State state_ = kIdle;
    bool rejected_ = false;
    bool committed_ = false;
    unsigned cls_ = tkd_cum::kNone;
    uint32_t expected_seq_ = 0;
    uint32_t stop_seq_ = 0;

    // pending block start, block end and maximum burst boundary
    bool block_pending_ = false;
    uint32_t block_start_ = 0;
    bool end_pending_ = false;
    uint32_t block_end_ = 0;
    bool block_closed_ = false;
    bool max_pending_ = false;
    uint32_t max_boundary_ = 0;
    bool stop_pending_ = false;
    uint32_t stop_boundary_ = 0;
    bool stop_error_ = false;
    bool bank_pending_ = false;
    LaneBank bank_;

    // fields of the open burst as tkd_sch keeps them
    uint32_t burst_first_seq_ = 0;
    unsigned burst_cls_ = tkd_cum::kNone;
    bool burst_acquisition_ = true;
    std::deque<DemodBurst> sch_fields_;

    std::vector<Decision> decisions_;
    std::vector<ReclassRequest> requests_;
    std::vector<DemodBurst> bursts_;
    std::size_t records_taken_ = 0;
    std::vector<uint8_t> group_bytes_;
};

}  // namespace tkd_demod
