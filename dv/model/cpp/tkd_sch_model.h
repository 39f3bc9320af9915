#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace tkd_sch {

constexpr int kLanes = 8;
constexpr int kSlots = 64;
constexpr int kSlotLimit = 56;
constexpr int kDetMax = 16;
constexpr int kDcodeMax = 6;

// record field positions, TKD_DR_* of tkd_dma_defs.vh
constexpr int kDrTimeLsb = 0;
constexpr int kDrFirstSeqLsb = 64;
constexpr int kDrSamplesLsb = 96;
constexpr int kDrRateLsb = 128;
constexpr int kDrOffsetLsb = 160;
constexpr int kDrBurstLsb = 192;
constexpr int kDrClsLsb = 208;
constexpr int kDrDcodeLsb = 212;
constexpr int kDrLaneLsb = 215;
constexpr int kDrEpochLsb = 218;
constexpr int kDrToken = 222;
constexpr int kDrAcq = 223;
constexpr int kDrReject = 224;
constexpr int kDrError = 225;
constexpr int kDrWidth = 226;

// decimation and slots
unsigned decimation_code(uint32_t bandwidth_bins);
inline uint32_t decimation(unsigned dcode) { return 4u << dcode; }
unsigned slots_needed(unsigned dcode);
inline uint32_t capture_length(unsigned clen) { return 2048u << clen; }

// a maximum burst or block end boundary b is sent when the writer reaches b - kBurstLead
constexpr uint32_t kBurstLead = 64;

// sample index arithmetic
uint32_t retry_weight(unsigned weight);
uint32_t anchor_distance(unsigned clen, unsigned dcode, uint32_t cyc_budget, uint32_t spacing);
uint32_t retry_spacing(uint32_t period, unsigned weight, unsigned dcode);
uint32_t backoff(uint32_t base, unsigned cap, unsigned failures, unsigned dcode);
uint32_t next_capture(uint32_t c, uint32_t x, uint32_t spacing, uint32_t gap);
uint32_t reject_index(uint32_t block_end, uint32_t cum_budget, unsigned dcode);

// rate confirmation, a first rate below the confirm level is used only when a second capture repeats it
constexpr unsigned kConfirmShift = 11;
constexpr int kConfirmStep = 54;
constexpr int kConfirmQuality = 234 + kConfirmStep;
inline int confirm_level(uint32_t rate_threshold) { return int(rate_threshold & 0xFFFF) + kConfirmStep; }
enum Analysis : unsigned {
    kAnNone = 0,
    kAnLowQuality = 1,
    kAnBandwidth = 2,
    kAnLowSps = 3,
    kAnCandidate = 4,
    kAnConfirmed = 5,
    kAnMismatch = 6,
    kAnAbort = 7
};
bool rate_certain(int quality, int level = kConfirmQuality);
bool rate_agrees(uint32_t first, uint32_t second);
uint32_t confirm_capture(uint32_t c, uint32_t anchor, uint32_t spacing);

// STATUS.ANALYSIS after a result, first says whether it is the first result of the attempt and quality is the
// line quality of that result
unsigned analysis_code(unsigned status, bool late, bool first, int quality, uint32_t first_rate, uint32_t rate,
                       int level = kConfirmQuality);

// a lane in fixed mode tunes once tkd_psd has published a floor, or at once while tkd_psd is off
inline bool floor_ready(bool floor_valid, bool psd_enable) { return floor_valid || !psd_enable; }

// lane gain at tuning. An auto lane shifts GAIN by the octaves that bring its claimed band power to the design
// level, a fixed lane uses GAIN as it is.
constexpr int kAutoLevel = 1829;
int auto_shift(uint32_t band_power);
uint32_t lane_gain(uint32_t gain, bool automatic, uint32_t band_power);

// reciprocal of the rate word in U1.15
struct Recip {
    bool zero = false;
    uint32_t mant = 0;
    unsigned exp = 0;
};
Recip reciprocal(uint32_t x, unsigned in_width = 24);
uint32_t recip_from(uint32_t mant, unsigned exp);
uint32_t recip_of_rate(uint32_t rate);

// block placement
uint32_t acquisition_start(uint32_t anchor, uint32_t settle, uint32_t recip);
uint32_t block_end(uint32_t start, unsigned ncode, uint32_t recip);
uint32_t reclass_start(uint32_t request_seq, uint32_t pending_boundary);

// a reclassification request at q keeps the next maximum burst boundary m, sent or not, when m < q + 576, so
// that m closes a burst before the block; a later m is dropped
constexpr uint32_t kReclassKeep = 576;
bool reclass_keeps(uint32_t request_seq, uint32_t boundary);

// maximum burst boundary after the boundary at previous, none for LENGTH 0
bool max_burst_boundary(uint32_t previous, uint32_t length, uint32_t& boundary);

// end of a burst cut by an overflow, from wr_seq in the cycle of the overflowing write
uint32_t overflow_top(uint32_t anchor, uint32_t wr_seq);
uint32_t overflow_end(uint32_t top, bool pending, uint32_t boundary);

// bounded waits
constexpr uint64_t kDrainLimit = uint64_t(1) << 22;
constexpr unsigned kRingTries = 1024;

// step after the drain of a stream that a retune, an AXI error or both ended. The retune wins, so the lane tunes
// to the new bank, or turns off for a disable, and counts no failed attempt.
enum class AfterDrain { kTune, kOff, kBackoff };
AfterDrain after_drain(bool retune, bool enable, bool error);

// record tokens owed after a cycle with a boundary lock and a record token of the lane as given
unsigned owed_after(unsigned owed, bool lock, bool token);

// an expired drain closes the burst in tkd_llr only while a token is still owed after the cycle of the expiry
inline bool expiry_close(unsigned owed, bool lock, bool token) { return owed_after(owed, lock, token) != 0; }

// the fields of a burst that ends at an end boundary are held while a token of an earlier burst is owed
inline bool end_fields_held(unsigned owed, bool token) { return owed_after(owed, false, token) != 0; }

// slot allocator with buddy classes and repacking
struct SlotClass {
    bool valid = false;
    unsigned residue = 0;
    unsigned modulus = 0;
};

class SlotAllocator {
public:
    enum Outcome { kGranted, kRepacked, kRefused };

    uint64_t map() const { return map_; }
    unsigned total() const;
    const SlotClass& lane_class(int lane) const { return lanes_[lane]; }
    uint64_t lane_mask(int lane) const;
    bool class_free(uint64_t map, unsigned residue, unsigned modulus) const;
    bool find(uint64_t map, unsigned modulus, unsigned& residue) const;
    Outcome request(int lane, unsigned slots);
    void release(int lane);
    void clear();

private:
    static uint64_t class_mask(unsigned residue, unsigned modulus);
    uint64_t map_ = 0;
    std::array<SlotClass, kLanes> lanes_{};
};

// auto claim over a published table
struct Detection {
    uint32_t centre = 0;
    uint32_t width = 0;
    uint32_t power = 0;
};

// claims[e] is the lane holding entry e or -1, lanes in increasing order
std::vector<int> claim_entries(const std::vector<Detection>& table, unsigned count,
                               const std::vector<int>& claiming_lanes, std::array<int, kDetMax>& claims);

// burst record fields
struct Record {
    uint64_t time = 0;
    uint32_t first_seq = 0;
    uint32_t samples = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    uint32_t burst = 0;
    unsigned cls = 0;
    unsigned dcode = 0;
    unsigned lane = 0;
    unsigned epoch = 0;
    bool token = false;
    bool acquisition = false;
    bool reject = false;
    bool error = false;
};

Record unpack_record(const uint32_t* words);
void pack_record(const Record& record, uint32_t* words);
uint64_t record_time(uint64_t t0, unsigned dcode, uint32_t first_seq);
bool same_record(const Record& a, const Record& b);

}  // namespace tkd_sch
