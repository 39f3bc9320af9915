#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "tkd_cyc_model.h"
#include "tkd_ddc_model.h"
#include "tkd_demod_model.h"
#include "tkd_psd_model.h"
#include "tkd_sch_model.h"

namespace tkd_block {

constexpr int kLanes = 8;
constexpr int kTreeNodes = 32;

// the adc stream as the block sees it, beat b is stream sample (start + b) modulo its length
struct AdcSource {
    const std::vector<int16_t>* i = nullptr;
    const std::vector<int16_t>* q = nullptr;
    uint64_t start = 0;

    int16_t re(uint64_t beat) const { return (*i)[(start + beat) % i->size()]; }
    int16_t im(uint64_t beat) const { return (*q)[(start + beat) % q->size()]; }
};

// global registers as the lanes latch them
struct GlobalSettings {
    unsigned psd_fcode = 3;
    TkdPsdThresholds psd{0x080, 0x040, 0x040, 4};

    uint32_t cyc_budget = 16384;
    uint32_t cum_budget = 512;
    uint32_t backoff_base = 65536;
    unsigned backoff_cap = 4;
    uint32_t anchor_spacing = 1024;
    uint32_t retry_period = 0x100000;
    uint32_t max_burst = 256;
    uint32_t settle = 3072;
    int cyc_rate_threshold = tkd_cyc::kRateThreshold;
    int cyc_hint_threshold = tkd_cyc::kHintThreshold;

    uint32_t car_loop = 0x003B022C;
    uint32_t car_step = 0x00000A0C;
    uint32_t llr_monitor = 0x06000020;
    uint32_t llr_kappa = 0x6D1453D3;

    std::array<std::array<uint32_t, kTreeNodes>, 2> tree{};
    unsigned tree_select = 0;

    GlobalSettings() {
        for (auto& bank : tree) bank.fill(0xBEF00000u);
    }
};

// lane register bank in force after the commit
struct LaneBank {
    bool enable = false;
    bool automatic = false;
    unsigned clen = 0;
    uint32_t centre = 0;
    uint32_t bandwidth = 0;
    unsigned weight_lane = 1;
    unsigned ncode = 0;
    uint32_t gain = 0x100;
    uint32_t llr_scale = 0x10;
    uint32_t apsk16 = 0x486E196A;
    uint32_t apsk32_a = 0x2C090F81;
    uint32_t apsk32_b = 0x000051B7;
};

// record fields in the layout of the interface page
struct BurstRecord {
    uint64_t timestamp = 0;
    uint32_t first_seq = 0;
    uint32_t sample_count = 0;
    uint32_t first_symbol = 0;
    uint32_t symbol_count = 0;
    uint32_t first_drop = 0;
    uint32_t drop_count = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    int snr = 0;
    unsigned burst = 0;
    unsigned burst_count = 1;
    bool snr_low = false;
    bool reclass = false;
    bool short_window = false;
    bool truncated = false;
    bool error = false;
    bool acquisition = false;
    bool reject = false;
    bool merged = false;
    unsigned epoch = 0;
    unsigned cls = 0;
    unsigned lane = 0;
    unsigned dcode = 0;
};

struct Burst {
    BurstRecord record;
    std::vector<uint8_t> llr_bytes;
};

// one acquisition attempt from the start of its last capture, the confirming one after a first rate below the
// confirm level
struct Attempt {
    unsigned epoch = 0;
    uint32_t capture_start = 0;
    uint32_t anchor = 0;
    tkd_cyc::Result analysis;
    // set for a first rate at the confirm level and for a rate that the confirming capture repeated
    bool rate_known = false;
    uint32_t recip = 0;
    uint32_t block_start = 0;
    uint32_t block_end = 0;
    std::vector<tkd_demod::Decision> decisions;
    std::vector<tkd_demod::ReclassRequest> requests;
};

// one cyclic job of a lane in capture order, the first capture of a confirming pair included
struct Analysis {
    unsigned epoch = 0;
    uint32_t capture_start = 0;
    uint32_t anchor = 0;
    tkd_cyc::Result result;
    // a first rate below the confirm level, followed by a confirming capture
    bool candidate = false;
    bool rate_known = false;
};

// detection tables of tkd_psd in publication order, computed pass by pass on demand
class PsdTrack {
  public:
    PsdTrack(const AdcSource& adc, const GlobalSettings& settings);

    // the table published as PUBLISH = count (1 for the first table after reset)
    const TkdPsdTable& table(unsigned count);

    // ADC beat after the last frame of the period that published table count
    uint64_t period_end(unsigned count);

  private:
    void next_pass();

    AdcSource adc_;
    GlobalSettings settings_;
    TkdPsdModel model_;
    uint64_t frame_ = 0;
    std::vector<TkdPsdTable> tables_;
    std::vector<uint64_t> period_ends_;
};

// tuning that the auto claim or the fixed bank gives a lane
struct Tuning {
    int entry = -1;
    uint32_t word = 0;
    uint32_t width = 0;
    unsigned dcode = 0;
    unsigned floor = 0;
    uint32_t band_power = 0;

    // lane gain in force, set by LaneModel::tune from the bank and the band power
    uint32_t gain = 0x100;
};

// claims of the lanes in auto mode, served in increasing lane order
Tuning tune_fixed(const LaneBank& bank, unsigned floor);
std::vector<Tuning> tune_auto(const TkdPsdTable& table, const std::vector<int>& lanes,
                              std::array<int, tkd_sch::kDetMax>& claims);

// claim flags of a table, the lane whose tuned centre bin lies within half an entry's width of its centre
std::array<int, tkd_sch::kDetMax> claim_flags(const TkdPsdTable& table,
                                              const std::vector<std::pair<int, uint32_t>>& tuned_words);

// one lane from its tuning on, fed ADC beats in order
class LaneModel {
  public:
    LaneModel(unsigned lane, const GlobalSettings& settings);

    // a tuning commit whose first lane input is ADC beat t0, which advances the epoch
    void tune(const LaneBank& bank, const Tuning& tuning, uint64_t t0);

    // feeds beats up to but not including the given ADC index
    void run(const AdcSource& adc, uint64_t end);

    // a commit that keeps the tuning, taken by the demodulator at its next boundary lock
    void commit(const LaneBank& bank);

    // end boundary at lane sample b of a retune or an AXI error, after which the lane drains in a new epoch. The
    // burst that an AXI error ends has no record in memory, and the restart after its drain is not modelled.
    void end_at(uint32_t boundary, bool error);

    // AXI error of a lane without a demodulated stream (CAPTURE, ANALYSE, ADMIT, BACKOFF), seen when lane sample
    // x is the next to be written: a failed attempt without a record of its own
    void error_at(uint32_t known_at);

    // global registers written while the lane runs, used from the next capture or job on
    void update(const GlobalSettings& settings) { settings_ = settings; }

    // lane soft reset: the open burst is closed without a record and the lane is off in a new epoch
    void reset();

    unsigned lane() const { return lane_; }
    uint64_t t0() const { return t0_; }
    unsigned epoch() const { return epoch_; }
    bool tuned() const { return phase_ != Phase::kIdle; }
    bool automatic() const { return bank_.automatic; }
    unsigned dcode() const { return tuning_.dcode; }
    uint32_t decimation() const { return 4u << tuning_.dcode; }
    uint32_t next_seq() const { return next_seq_; }
    const Tuning& tuning() const { return tuning_; }
    const std::vector<Attempt>& attempts() const { return attempts_; }
    const std::vector<Analysis>& analyses() const { return analyses_; }
    const std::vector<Burst>& bursts() const { return bursts_; }
    // demodulator of the last attempt, null before the first
    const tkd_demod::LaneDemod* demod() const { return demod_.get(); }

    // timestamp of lane sample n
    uint64_t timestamp(uint32_t seq) const { return t0_ + uint64_t(decimation()) * seq; }

  private:
    enum class Phase { kIdle, kCapture, kWait, kDemod };

    void lane_sample(const TkdLaneSample& sample);
    void analyse();
    void fail(uint32_t known_at, bool before_admission);
    void start_capture(uint32_t start);
    void start_demod(const Attempt& attempt);
    void collect();
    BurstRecord record_base(uint32_t first_seq) const;

    unsigned lane_;
    GlobalSettings settings_;
    LaneBank bank_;
    Tuning tuning_;
    TkdDdcLaneModel ddc_;
    uint64_t t0_ = 0;
    uint64_t next_beat_ = 0;
    uint32_t next_seq_ = 0;
    unsigned epoch_ = 0;
    unsigned failures_ = 0;
    bool confirming_ = false;
    uint32_t first_rate_ = 0;

    Phase phase_ = Phase::kIdle;
    uint32_t capture_start_ = 0;
    std::vector<tkd_cyc::Sample> capture_;
    std::unique_ptr<tkd_demod::LaneDemod> demod_;
    std::vector<Attempt> attempts_;
    std::vector<Analysis> analyses_;
    std::vector<Burst> bursts_;
};

// the block from its ports: one tkd_psd track, the auto claims and one model per lane
class BlockModel {
  public:
    BlockModel(const AdcSource& adc, const GlobalSettings& settings);

    const TkdPsdTable& table(unsigned publish) { return psd_.table(publish); }

    uint64_t period_end(unsigned publish) { return psd_.period_end(publish); }

    // claim of one lane in auto mode from the table published as PUBLISH = publish
    Tuning claim(unsigned lane, unsigned publish);

    // tuning of a lane in fixed mode committed with PSD_FLOOR and PSD_CTRL.ENABLE as given. Before the first
    // table with tkd_psd enabled the lane waits in TUNE and takes the floor of table 1.
    Tuning tune_fixed_lane(const LaneBank& bank, bool psd_enable, bool floor_valid, unsigned floor);

    // lanes that claim from one table in the same cycle, served in increasing lane order
    std::vector<Tuning> claim_lanes(std::vector<int> lanes, unsigned publish);

    // entry flags of table publish for the auto lanes tuned so far, -1 where unclaimed
    std::array<int, tkd_sch::kDetMax> claim_flags(unsigned publish);

    // the claims of a lane end with its tuning
    void release(unsigned lane);

    LaneModel& lane(unsigned index) { return lanes_.at(index); }
    void run(uint64_t end);
    void run_lane(unsigned lane, uint64_t end) { lanes_.at(lane).run(adc_, end); }

  private:
    AdcSource adc_;
    PsdTrack psd_;
    std::vector<LaneModel> lanes_;
    std::array<int, tkd_sch::kDetMax> claims_{};
};

// the record store entry of bursts first to first + count - 1 of one epoch. written[k] is the number of groups of
// burst first + k that reached the ring before its first dropped group, and the LLR bytes are those groups.
Burst store_entry(const std::vector<Burst>& bursts, size_t first, size_t count, const std::vector<uint32_t>& written);

// groups of 64 LLRs of a burst
inline uint32_t groups_of(const Burst& burst) { return uint32_t(burst.llr_bytes.size() / 48); }

const char* class_name(unsigned cls);

}  // namespace tkd_block
