#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <unordered_map>
#include <vector>

#include "Vtkd_dma.h"
#include "tb_common.h"
#include "tkd_dma_model.h"

constexpr int kLanes = tkd::kDmaLanes;
constexpr int kMaxOutstanding = 8;
// bursts chosen in the two cycles after an error or a lane reset may still leave, because the
// issue decision and the AW port are registered
constexpr int kStopGrace = 2;

struct MemoryConfig {
    int awready_percent = 80;
    int wready_percent = 80;
    int arready_percent = 80;
    int b_delay_min = 1;
    int b_delay_max = 24;
    int r_delay_min = 1;
    int r_delay_max = 24;
    int r_gap_percent = 10;
    int data_b_delay_extra = 0;
};

// one symbol stream burst of a lane as tkd_llr and tkd_sch would send it
struct BurstPlan {
    int symbols = 0;
    int cls = 2;
    bool acquisition = false;
    bool tokenless = false;
    bool fields_first = true;
};

struct StreamItem {
    enum Kind { kGroup, kRecord, kFields, kEpoch } kind = kGroup;
    std::array<tkd::DmaBeat, 3> beats{};
    tkd::DmaToken token;
    tkd::DmaFields fields;
    int epoch = 0;
};

struct LaneHost {
    bool enabled = false;
    uint64_t base = 0;
    int log2_size = 0;
    int weight = 1;
    uint64_t posted = 0;
    uint64_t completed = 0;
    uint64_t fetch_next = 0;
    bool refetch_allowed = false;
    bool stalled = false;
    int keep_posted = 3;
    uint32_t len_min = 48;
    uint32_t len_max = 512;
    bool page_aligned = false;
    bool straddle = true;
    uint64_t next_buffer = 0;
    std::map<uint64_t, tkd::DmaDescriptor> descriptors;
};

// records of one lane kept to the join rule of the tkd_dma page: three back to back, then one per 256 cycles
struct RecordBucket {
    static constexpr int kDepth = 3;
    static constexpr int kDrain = 256;
    int level = 0;
    int age = 0;
    bool drain() const { return level != 0 && age == kDrain - 1; }
    bool allows() const { return level - int(drain()) < kDepth; }
    void step(bool push) {
        const bool drained = drain();
        age = (level == 0 || drained) ? 0 : age + 1;
        level = level - int(drained) + int(push);
    }
};

struct LaneStream {
    int epoch = 0;
    uint16_t burst = 0;
    uint32_t symbol = 0;
    uint32_t sample = 0;
    uint64_t timestamp = 1000;
    std::deque<StreamItem> items;
    bool throttle = true;
    int record_gap = 16;
    uint64_t last_record = 0;
    int epoch_gap = 8;
    uint64_t epoch_cycle = 0;
    RecordBucket token_bucket;
    RecordBucket fields_bucket;
};

struct WriteRecord {
    int lane = 0;
    uint64_t addr = 0;
    int beats = 0;
    bool responded = false;
    uint64_t valid_cycle = 0;
    tkd::DmaWriteKind kind = tkd::DmaWriteKind::kData;
    bool ends_record = false;
    int epoch = 0;
};

class DmaBench {
  public:
    DmaBench(VerilatedContext* context, TbResult& result, uint64_t seed);
    ~DmaBench();

    MemoryConfig memory;
    std::mt19937_64 rng;
    tkd::TkdDmaModel model;

    void global_reset(int cycles);
    void step();
    void run(int cycles);
    bool run_until(const std::function<bool()>& done, int limit, const char* what);
    bool drain(int limit);
    uint64_t cycle() const { return cycle_; }

    // software and tkd_reg side
    void ring_enable(int lane, int log2_size, int weight);
    void set_stalled(int lane, bool stalled) { host_[lane].stalled = stalled; }
    LaneHost& host(int lane) { return host_[lane]; }

    // tkd_llr and tkd_sch side
    void queue_burst(int lane, const BurstPlan& plan);
    void queue_random_bursts(int lane, int count, int max_symbols);
    bool stream_idle() const;
    bool lane_stream_idle(int lane) const { return stream_[lane].items.empty(); }
    LaneStream& stream(int lane) { return stream_[lane]; }
    void advance_epoch(int lane);
    void queue_epoch_advance(int lane);
    void send_beat_now(int lane);
    void pause_stream(bool paused) { paused_ = paused; }
    bool group_in_progress() const { return group_lane_ >= 0; }

    // errors and lane reset
    // kFill is a data burst that fills its buffer while later data is already held, so the buffer closes at once
    enum class ErrorTarget { kData, kRecord, kCompletion, kFetch, kFill };
    void inject_error(int lane, ErrorTarget target, int nth, int resp);
    void lane_reset(int lane, bool level);
    bool lane_idle(int lane) const;
    bool stop_done(int lane) const {
        return stop_applied_[lane] && stop_closed_[lane] && !model.completion_pending(lane) && outstanding_writes(lane) == 0;
    }

    // observations
    uint64_t completions_seen(int lane) const { return completions_seen_[lane]; }
    uint64_t record_completions(int lane) const { return record_completions_[lane]; }
    uint64_t bursts_issued(int lane) const { return bursts_issued_[lane]; }
    uint64_t data_bursts(int lane) const { return data_bursts_[lane]; }
    uint64_t drop_pulses(int lane) const { return drop_pulses_[lane]; }
    uint64_t error_pulses(int lane) const { return error_pulses_[lane]; }
    uint64_t sch_error_pulses(int lane) const { return sch_error_pulses_[lane]; }
    uint64_t ended_epoch_errors(int lane) const { return ended_epoch_errors_[lane]; }
    int reads_outstanding(int lane) const { return reads_outstanding_[lane]; }
    bool stopping(int lane) const { return stop_cycle_[lane] >= 0; }
    uint64_t desc_pulses(int lane) const { return desc_pulses_[lane]; }
    uint64_t record_pulses(int lane) const { return record_pulses_[lane]; }
    int peak_outstanding() const { return peak_outstanding_; }
    int outstanding_writes(int lane) const;
    std::vector<tkd::DmaCompletionWord> completions_of(int lane) const { return completion_log_[lane]; }
    void set_head_exact(bool exact) { head_exact_ = exact; }
    void check_final();
    bool write_failed(uint64_t addr, uint32_t bytes) const;
    uint64_t memory_field(uint64_t addr, int lsb, int width) const;

  private:
    struct AwEntry {
        int id = 0;
        uint64_t addr = 0;
        int len = 0;
        uint64_t valid_cycle = 0;
        size_t write_index = 0;
    };
    struct BPending {
        uint64_t ready = 0;
        int resp = 0;
        size_t write_index = 0;
        std::vector<tkd::DmaBeat> beats;
        uint64_t addr = 0;
    };
    struct RPending {
        uint64_t ready = 0;
        uint64_t addr = 0;
        int len = 0;
        int beat = 0;
        uint64_t first = 0;
        int resp = 0;
    };

    VerilatedContext* context_;
    TbResult& result_;
    std::unique_ptr<Vtkd_dma> top_;
    uint64_t cycle_ = 0;
    bool in_reset_ = true;
    uint64_t out_of_reset_ = 0;

    std::array<LaneHost, kLanes> host_;
    std::array<LaneStream, kLanes> stream_;
    std::array<int, kLanes> epoch_{};
    std::array<bool, kLanes> lane_reset_{};
    std::array<bool, kLanes> start_pulse_{};

    std::unordered_map<uint64_t, tkd::DmaBeat> memory_;
    std::deque<AwEntry> aw_waiting_;
    std::deque<std::pair<tkd::DmaBeat, bool>> w_waiting_;
    std::vector<WriteRecord> writes_;
    std::array<std::deque<BPending>, 16> b_queue_;
    std::array<std::deque<RPending>, 16> r_queue_;
    std::optional<int> b_id_;
    std::optional<int> r_id_;
    int r_gap_ = 0;
    std::array<int, kLanes> reads_outstanding_{};
    std::array<uint64_t, kLanes> read_tail_{};
    int writes_outstanding_ = 0;
    int peak_outstanding_ = 0;

    // group in progress on the beat stream
    int group_lane_ = -1;
    int group_beat_ = 0;
    int group_epoch_ = 0;
    std::array<tkd::DmaBeat, 3> group_beats_{};
    int rr_lane_ = 0;
    int forced_lane_ = -1;

    // previous cycle outputs for stability checks
    bool aw_hold_ = false;
    uint64_t aw_prev_[4]{};
    bool ar_hold_ = false;
    uint64_t ar_prev_[4]{};
    bool w_hold_ = false;
    tkd::DmaBeat w_prev_{};
    bool w_in_burst_ = false;
    uint64_t aw_first_valid_ = 0;
    uint64_t ar_first_valid_ = 0;
    bool aw_was_valid_ = false;

    std::array<int, kLanes> error_lane_nth_{};
    std::array<int, kLanes> error_lane_resp_{};
    std::array<ErrorTarget, kLanes> error_target_{};
    std::array<std::array<int, 5>, kLanes> seen_by_target_{};
    std::array<int64_t, kLanes> stop_cycle_{};
    std::array<bool, kLanes> stop_applied_{};
    std::array<bool, kLanes> stop_closed_{};
    std::array<int, kLanes> stop_epoch_{};
    std::array<bool, kLanes> leave_pending_{};
    std::array<std::deque<int>, kLanes> error_epochs_;
    std::array<uint64_t, kLanes> ended_epoch_errors_{};

    std::array<uint64_t, kLanes> completions_seen_{};
    std::array<uint64_t, kLanes> record_completions_{};
    std::array<uint64_t, kLanes> bursts_issued_{};
    std::array<uint64_t, kLanes> data_bursts_{};
    std::array<uint64_t, kLanes> drop_pulses_{};
    std::array<uint64_t, kLanes> error_pulses_{};
    std::array<uint64_t, kLanes> sch_error_pulses_{};
    std::array<uint64_t, kLanes> desc_pulses_{};
    std::array<uint64_t, kLanes> record_pulses_{};
    std::array<uint64_t, kLanes> head_expected_{};
    std::array<std::deque<uint64_t>, kLanes> head_pending_;
    std::array<std::array<uint64_t, 64>, kLanes> tail_history_{};
    std::array<std::vector<tkd::DmaCompletionWord>, kLanes> completion_log_;
    bool head_exact_ = false;
    bool paused_ = false;
    bool trace_ = false;
    std::vector<uint64_t> error_writes_;
    std::map<tkd::DmaBeat, uint64_t> sent_beats_;
    uint64_t reset_cycle_ = 0;
    std::array<uint64_t, kLanes> start_cycle_{};

    void drive_ring_ports();
    void host_post();
    void drive_stream(bool& beat_valid, bool& fields_valid);
    bool item_ready(int lane, const StreamItem& item) const;
    void drive_memory();
    void check_outputs();
    void after_handshakes(bool aw_hs, bool w_hs, bool ar_hs, bool b_hs, bool r_hs);
    void assemble_writes();
    void report_record_difference(int lane, const std::vector<tkd::DmaBeat>& want,
                                  const std::vector<tkd::DmaBeat>& seen);
    void finish_write(const AwEntry& aw, const std::vector<tkd::DmaBeat>& beats);
    void on_aw(const AwEntry& aw);
    void on_b(const BPending& b, int id);
    void on_read_done(int id, const RPending& read, int resp);
    void on_ar(int id, uint64_t addr, int len);
    void update_stops();
    void try_leave_stop(int lane);
    void note_error(int lane, int epoch);
    int response_for(int lane, ErrorTarget target);
    tkd::DmaBeat read_memory(uint64_t addr) const;
    void clear_state();
};
