#pragma once

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "Vtkd_sch.h"
#include "tb_common.h"
#include "tkd_sch_model.h"

namespace tb_sch {

using tkd_sch::kLanes;

enum State { kOff = 0, kTune, kCapture, kAnalyse, kAdmit, kAcquire, kDecide, kRun, kReclass, kBackoff, kDrain, kReset };
enum CapOp { kOpRestart = 0, kOpDemod, kOpBnd, kOpBlock, kOpResume, kOpEnd, kOpReset, kOpRing };
enum CapKind { kKindCommit = 0, kKindPause, kKindEnd };
// sch_reg_event bits per lane, bit 6 an expired DRAIN or RING wait
constexpr int kEventWidth = 7;
enum CapPhase { kPhaseIdle, kPhaseCapture, kPhaseSkip, kPhaseRun, kPhaseStop, kPhaseReset };

struct Config {
    uint32_t cyc_quantum = 16384;
    uint32_t cum_quantum = 512;
    uint32_t cyc_budget = 1000;
    uint32_t cum_budget = 512;
    uint32_t backoff_base = 0;
    uint32_t backoff_cap = 4;
    uint32_t anchor_spacing = 1024;
    uint32_t retry_period = 0x10000;
    uint32_t handover = 32;
    uint32_t max_burst = 0;
    uint32_t settle = 256;
    uint32_t tree_select = 0;
    uint32_t fcode = 0;
    uint32_t rate_threshold = 234;
};

struct Bank {
    bool enable = false;
    bool automatic = false;
    unsigned clen = 0;
    uint32_t centre = 0;
    uint32_t bandwidth = 0;
    unsigned base = 0;
    unsigned quota = 4;
    unsigned weight = 1;
    unsigned ncode = 0;
    uint32_t gain = 0x4000;
};

struct CapCommand {
    uint64_t cycle = 0;
    unsigned op = 0;
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned tune_epoch = 0;
    uint32_t index = 0;
    uint32_t anchor = 0;
    unsigned clen = 0;
    unsigned kind = 0;
    unsigned base = 0;
    unsigned quota = 0;
    uint32_t wr_at = 0;
    bool accepted = false;
};

struct CycJob {
    uint64_t cycle = 0;
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned clen = 0;
    unsigned dcode = 0;
    uint32_t bandwidth = 0;
};

struct CycAnswer {
    unsigned status = 0;
    uint32_t rate = 0x60000000;
    uint32_t offset = 0x01234567;
    unsigned bank = 2;
    unsigned hint = 0;
    // a weak line by default, so that an attempt takes the confirming capture
    int quality = 240;
    int epoch_delta = 0;
    uint32_t latency = 500;
};

struct CumAnswer {
    unsigned status = 0;
    unsigned cls = 2;
    uint32_t noise_mant = 0x8123;
    unsigned noise_exp = 9;
    uint32_t gain = 0x4321;
    uint32_t latency = 300;
};

struct LaneCap {
    CapPhase phase = kPhaseIdle;
    unsigned epoch = 0;
    unsigned tune_epoch = 0;
    bool tune_known = false;
    uint32_t start = 0;
    uint32_t anchor = 0;
    unsigned clen = 0;
    bool capture_started = false;
    uint32_t capture_first = 0;
    uint32_t wr = 0;
    bool ring = false;
    bool pending_ring = false;
    bool demod = false;
    bool paused = false;
    bool read_stopped = false;
    uint32_t rd = 0;
    bool bnd_pending = false;
    uint32_t bnd = 0;
    unsigned bnd_kind = 0;
    bool blk_pending = false;
    uint32_t blk = 0;
    int drain_countdown = -1;
    bool drained_once = false;
    // ring words of eight samples from the anchor, written a few cycles after they fill
    uint32_t top = 0;
    bool wbuf_valid = false;
    uint32_t wbuf_first = 0;
    uint64_t wbuf_due = 0;
};

struct OverflowEnd {
    uint64_t cycle = 0;
    unsigned lane = 0;
    uint32_t end = 0;
    bool paused = false;
    uint32_t anchor = 0;
    uint32_t wr = 0;
    bool pending = false;
    uint32_t boundary = 0;
};

struct LaneDdc {
    bool enable = false;
    unsigned epoch = 0;
    unsigned dcode = 0;
    uint32_t seq = 0;
    uint32_t countdown = 0;
};

struct Delayed {
    uint64_t due = 0;
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned kind = 0;
};

class Bench {
public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv);
    ~Bench();

    TbResult& result() { return *result_; }
    int assertion_errors() const { return context_->errorCount(); }
    Vtkd_sch& top() { return *top_; }
    uint64_t cycle() const { return cycle_; }

    void reset(int cycles = 4);
    void hold_reset(bool low) { hold_reset_ = low; }
    void step();
    void run(uint64_t cycles);
    bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);

    // register file stand-in
    Config config;
    std::array<Bank, kLanes> active{};
    std::array<Bank, kLanes> pending{};
    std::array<bool, kLanes> pending_valid{};
    std::array<bool, kLanes> lane_reset{};
    std::array<bool, kLanes> dma_error{};
    // epoch sent with the next error pulse instead of the demodulator epoch, for an error of an ended stream
    std::array<int, kLanes> dma_error_epoch{-1, -1, -1, -1, -1, -1, -1, -1};
    void commit(int lane, const Bank& bank);

    // published table
    std::vector<tkd_sch::Detection> table;
    unsigned table_count = 0;
    uint32_t floor = 0x180;
    bool floor_valid = true;
    bool psd_enable = true;

    // analysis stand-ins
    std::function<CycAnswer(const CycJob&)> cyc_answer;
    std::function<CumAnswer(unsigned lane, unsigned epoch)> cum_answer;
    bool cyc_running = false;
    CycJob cyc_job;
    uint64_t cyc_done_at = 0;
    CycAnswer cyc_current;
    bool cyc_stale_sent = false;
    // tkd_cyc takes no job before this cycle
    uint64_t cyc_ready_from = 0;

    // observed traffic
    std::vector<CapCommand> commands;
    std::vector<CycJob> cyc_jobs;
    std::vector<std::pair<uint64_t, tkd_sch::Record>> records;
    std::array<std::vector<uint64_t>, kLanes> capture_done_at{};
    std::array<uint64_t, kLanes> commit_cycle{};
    std::array<uint64_t, kLanes> t0{};
    std::array<unsigned, kLanes> ddc_commits{};
    std::array<int, tkd_sch::kSlots> calendar{};
    std::array<unsigned, kLanes> refusals{};
    std::array<unsigned, kLanes> take_count{};
    std::vector<std::pair<uint64_t, unsigned>> closes;
    bool allow_overflow = false;
    std::vector<std::tuple<uint64_t, unsigned, uint32_t>> overflows;
    std::vector<OverflowEnd> overflow_ends;
    std::array<bool, kLanes> stall_reader{};
    std::array<bool, kLanes> drop_tokens{};
    // cycles from the read of a flagged sample to its pop, as samples wait in the prefetch FIFO
    std::array<uint32_t, kLanes> pop_delay{};
    // capture stream starts: cycle, lane and epoch of the job
    std::vector<std::tuple<uint64_t, unsigned, unsigned>> ana_starts;
    std::array<uint32_t, kLanes> end_read{};
    std::vector<std::pair<uint64_t, unsigned>> retry_events;
    std::vector<std::pair<uint64_t, unsigned>> restart_events;
    std::vector<std::pair<uint64_t, unsigned>> expire_events;
    std::vector<uint64_t> cyc_aborts;
    std::vector<std::pair<uint64_t, unsigned>> locks;
    std::vector<uint64_t> cum_aborts;
    std::vector<std::pair<uint64_t, unsigned>> tokens;
    std::vector<std::pair<uint64_t, unsigned>> cum_jobs;
    std::vector<std::pair<uint64_t, unsigned>> reset_done;
    std::vector<std::pair<uint64_t, unsigned>> recip_requests;
    uint64_t protocol_errors = 0;

    // lane stand-ins
    std::array<LaneCap, kLanes> cap{};
    std::array<LaneDdc, kLanes> ddc{};

    // decoded outputs
    unsigned state(int lane) const;
    unsigned status_epoch(int lane) const;
    unsigned status_class(int lane) const;
    bool admitted(int lane) const;
    unsigned ddc_epoch(int lane) const;
    unsigned llr_epoch(int lane) const;
    unsigned dma_epoch(int lane) const;
    unsigned car_epoch(int lane) const;
    unsigned tim_epoch(int lane) const;
    unsigned cum_epoch(int lane) const;
    unsigned car_cls(int lane) const;
    uint32_t tim_rate(int lane) const;
    unsigned analysis(int lane) const;
    uint32_t reg_rate(int lane) const;
    uint32_t reg_offset(int lane) const;
    unsigned hint(int lane) const;
    uint32_t cum_floor(int lane) const;
    uint32_t cum_gain(int lane) const;
    uint32_t ddc_gain(int lane) const;
    uint32_t tim_recip(int lane) const;
    uint32_t llr_noise(int lane) const;
    uint32_t ddc_nco(int lane) const;
    unsigned ddc_dcode(int lane) const;
    bool replay(int lane) const;
    uint32_t backlog_input(int lane) const;
    std::vector<int> calendar_slots(int lane) const;
    unsigned calendar_total() const;
    uint64_t calendar_mask(int lane) const;

    void request_reclass(unsigned lane, unsigned epoch, uint32_t seq);
    // a record token of the lane's demodulator epoch on the beat stream in the given cycle
    void send_record_token(unsigned lane, uint64_t due) { llr_records.push_back({due, lane, llr_epoch(int(lane)), 0}); }
    bool boundary_next(int lane) const { return next_boundary[lane]; }
    unsigned cum_ncode(int lane) const;

private:
    void drive_inputs();
    void observe();
    void reset_standins();
    void cap_command(const CapCommand& command);
    void cap_samples();
    void cap_reader();

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtkd_sch> top_;
    std::unique_ptr<TbResult> result_;
    uint64_t cycle_ = 0;
    uint64_t slot_ = 0;
    bool hold_reset_ = false;

    // pulses and answers for the next cycle
    std::array<bool, kLanes> next_capture_done{};
    std::array<bool, kLanes> next_boundary{};
    std::array<bool, kLanes> next_overflow{};
    std::array<bool, kLanes> next_drained{};
    bool next_cmd_done = false;
    bool next_cmd_accept = false;
    bool ana_busy = false;
    unsigned ana_lane = 0;
    uint64_t ana_until = 0;
    std::deque<std::pair<uint64_t, std::vector<uint32_t>>> cyc_results;
    bool cum_running = false;
    unsigned cum_lane = 0;
    unsigned cum_epoch_job = 0;
    uint64_t cum_done_at = 0;
    CumAnswer cum_current;
    std::deque<Delayed> cum_block_done;
    std::deque<std::pair<uint64_t, uint64_t>> cum_results;
    std::deque<Delayed> llr_records;
    std::deque<Delayed> delayed_boundaries;
    std::deque<std::pair<uint64_t, uint64_t>> llr_requests;
    std::deque<std::tuple<uint64_t, unsigned, uint32_t>> recip_pipe;
};

inline Bank lane_bank(int lane, uint32_t bandwidth) {
    Bank bank;
    bank.enable = true;
    bank.centre = 0x01000000u * unsigned(lane + 1) + 0x5678;
    bank.bandwidth = bandwidth;
    bank.base = unsigned(4 * lane);
    bank.quota = 4;
    return bank;
}

inline int finish(Bench& b, long min_checks) {
    if (b.protocol_errors) b.result().fail("%llu capture protocol errors", (unsigned long long)b.protocol_errors);
    return b.result().finish(min_checks);
}

inline const CapCommand* find_after(const Bench& b, unsigned lane, unsigned op, size_t from, int kind = -1) {
    for (size_t i = from; i < b.commands.size(); ++i) {
        const CapCommand& c = b.commands[i];
        if (c.lane == lane && c.op == op && (kind < 0 || int(c.kind) == kind)) return &c;
    }
    return nullptr;
}

}  // namespace tb_sch
