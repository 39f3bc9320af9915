#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtkd_cap.h"
#include "tb_common.h"
#include "tkd_cap_model.h"

using tkd_cap::Access;
using tkd_cap::Command;
using tkd_cap::Inputs;
using tkd_cap::Outputs;
using tkd_cap::Ring;
using tkd_cap::Sample;

constexpr int kLanes = tkd_cap::kLanes;

// lane sample source in the manner of tkd_ddc
struct Source {
    bool enabled = false;
    unsigned dcode = 0;
    int jitter = 0;
    unsigned tune_epoch = 0;
    uint32_t seq = 0;
    long next = 0;
    // samples sent per tuning epoch, by index
    std::map<unsigned, std::vector<uint32_t>> log;
    // a late retune keeps sending the old epoch until this cycle
    long stale_until = -1;
    unsigned stale_epoch = 0;
    uint32_t stale_seq = 0;
};

// per-lane command agent in the manner of tkd_sch
enum class AgentState { kOff, kRing, kCapture, kAnalysisWait, kAnalysing, kRun, kEnding, kResetting };

struct AgentPolicy {
    bool enabled = false;
    unsigned clen = 0;
    Ring ring;
    uint32_t anchor_gap_max = 64;
    uint32_t lead = 16;
    int end_percent = 0;
    int abort_percent = 0;
    int bnd_per_mille = 0;
    int block_per_mille = 0;
    int reset_per_million = 0;
    int retune_percent = 0;
    int ring_move_percent = 0;
    std::array<int, 3> kind_weight{{6, 3, 1}};
    uint32_t bnd_reach = 48;
    int pause_max = 400;
    uint32_t attempt_samples = 0;
};

struct Agent {
    AgentPolicy policy;
    AgentState state = AgentState::kOff;
    unsigned epoch = 0;
    uint32_t start = 0;
    uint32_t anchor = 0;
    uint32_t capture_first = 0;
    unsigned capture_len = 2048;
    bool capture_first_known = false;
    bool waiting_answer = false;
    unsigned answer_op = 0;
    bool bnd_out = false;
    unsigned bnd_kind = 0;
    uint32_t bnd_index = 0;
    bool block_out = false;
    uint32_t block_index = 0;
    bool paused = false;
    long resume_at = 0;
    uint32_t delivered_next = 0;
    bool delivered_any = false;
    long attempts = 0;
    bool stopped = false;
    bool drained_seen = false;
    bool abort_planned = false;
    long abort_at = 0;
    Ring next_ring;
    bool ring_wanted = false;
    bool has_ring = false;
    bool force_reset = false;
    long ring_wait = 0;
    unsigned ring_tries = 0;
};

struct BenchStats {
    std::array<long, kLanes> samples{};
    std::array<long, kLanes> delivered{};
    std::array<long, kLanes> attempts{};
    long pairs = 0;
    long passes = 0;
    std::array<long, kLanes> lane_passes{};
    long overflows = 0;
    long boundaries = 0;
    long blocks = 0;
    long refused = 0;
    long resets = 0;
    long ring_refused = 0;
    long ring_granted = 0;
};

enum Pulse { kPulseCaptureDone, kPulseDrained, kPulseOverflow, kPulseBoundary, kPulseRelease, kPulses };

class Bench {
  public:
    Bench(const std::string& name, uint64_t seed, int argc, char** argv);
    ~Bench();

    void reset(int cycles);
    void global_reset(int cycles);
    void step();
    void run(long cycles);
    bool run_until(const std::function<bool()>& done, long limit, const char* what);
    int finish(long min_checks, bool idle_fifos = true);

    // stimulus
    void send(const Command& command) { script_.push_back(command); }
    void drain_script(long limit);
    Command ring(unsigned lane, unsigned base, unsigned quota);
    Command restart(unsigned lane, unsigned epoch, unsigned tune_epoch, uint32_t start, uint32_t anchor, unsigned clen);
    Command simple(unsigned op, unsigned lane, uint32_t index = 0, unsigned kind = 0, unsigned epoch = 0);
    void start_analysis(unsigned lane) { ana_start_pending_ = true, ana_start_lane_ = lane; }
    void abort_analysis() { ana_abort_pending_ = true; }

    Source& source(unsigned lane) { return sources_[lane]; }
    Agent& agent(unsigned lane) { return agents_[lane]; }
    void enable_source(unsigned lane, unsigned dcode, int jitter);
    void retune(unsigned lane, unsigned tune_epoch);

    // tkd_cyc holds back cyc_cap_next until release_next()
    bool hold_next = false;
    // lanes whose cyc_cap_next comes with the start, as for an 8K capture
    std::array<bool, kLanes> next_with_start{};
    void release_next() { hold_next = false, next_at_ = cycle_; }

    // popper
    int pop_percent = 60;
    std::array<bool, kLanes> pop_allowed{};

    std::function<void(Inputs&)> cycle_hook;
    // the SRAM access about to be made, for a command placed in the same cycle
    std::function<void(Inputs&, bool enable, bool write, unsigned addr)> peek_hook;

    tkd_cap::Model& model() { return model_; }
    TbResult& result() { return *result_; }
    const Outputs& out() const { return out_; }
    const Access& last_access() const { return access_; }
    long cycle() const { return cycle_; }
    bool pulsed(Pulse pulse, unsigned lane, long since) const { return last_pulse_[pulse][lane] >= since; }
    long restart_cycle(unsigned lane) const { return restart_cycle_[lane]; }
    std::mt19937_64& rng() { return rng_; }
    BenchStats stats;
    long watchdog = 2000000;
    bool agents_on = false;

  private:
    void read_outputs(Outputs& out);
    void apply(const Inputs& in);
    void drive_sources(Inputs& in);
    void drive_agents(Inputs& in);
    void agent_step(unsigned lane, Inputs& in, bool& command_taken);
    void drive_popper(Inputs& in);
    void scoreboard(const Inputs& in, const Outputs& out);
    void check_quiet(const char* when);
    void report_model();
    unsigned next_epoch(unsigned lane);
    Ring pick_ring(unsigned lane);

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtkd_cap> top_;
    std::unique_ptr<TbResult> result_;
    tkd_cap::Model model_;
    std::mt19937_64 rng_;
    std::array<Source, kLanes> sources_;
    std::array<Agent, kLanes> agents_;
    std::deque<Command> script_;
    bool ana_start_pending_ = false;
    unsigned ana_start_lane_ = 0;
    bool ana_abort_pending_ = false;
    bool ana_owner_valid_ = false;
    unsigned ana_owner_ = 0;
    unsigned ana_lasts_ = 0;
    Outputs out_;
    Access access_;
    long cycle_ = 0;
    std::size_t errors_reported_ = 0;
    unsigned command_rotate_ = 0;
    void trace(const Inputs& in, const Outputs& out);
    int trace_lane_ = -1;
    unsigned pop_epoch_ = 0;
    std::array<std::array<long, kLanes>, kPulses> last_pulse_{};
    std::array<long, kLanes> restart_cycle_{};
    std::array<uint32_t, kLanes> board_next_{};
    std::array<bool, kLanes> board_started_{};
    std::array<uint32_t, kLanes> board_anchor_{};
    std::array<unsigned, kLanes> board_tune_{};
    std::array<Ring, kLanes> board_ring_{};
    std::array<Ring, kLanes> board_pending_{};
    bool script_ring_wait_ = false;
    unsigned script_ring_lane_ = 0;
    Ring script_ring_;
    long next_at_ = -1;
    unsigned board_pair_ = 0;
    unsigned board_pass_ = 0;
};
