#include "tb_cap_bench.h"

#include <algorithm>
#include <cstdio>

#include "Vtkd_cap__Dpi.h"
#include "svdpi.h"

namespace {

constexpr int kLsI = 0;
constexpr int kLsQ = 16;
constexpr int kLsSeq = 32;
constexpr int kLsEpoch = 64;
constexpr int kLsW = 68;
constexpr int kDsFlag = 68;
constexpr int kBacklogW = 16;

struct Peek {
    bool enable = false;
    bool write = false;
    unsigned addr = 0;
};

Access* g_access = nullptr;
Peek g_peek;

template <typename T>
uint64_t field(const T& port, int lsb, int width) {
    return (uint64_t(port) >> lsb) & ((width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

template <std::size_t N>
uint64_t field(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

bool capture_sram(unsigned width, unsigned depth) {
    return width == unsigned(tkd_cap::kWordSamples * 32) && depth == unsigned(tkd_cap::kMemWords);
}

}  // namespace

void tkd_cap_tb_access(unsigned int width, unsigned int depth, svBit write, unsigned int address, const svBitVecVal* data) {
    if (!g_access || !capture_sram(unsigned(width), unsigned(depth))) return;
    if (g_access->valid) return;
    g_access->valid = true;
    g_access->write = write;
    g_access->addr = unsigned(address);
    for (int k = 0; k < tkd_cap::kWordSamples; ++k) g_access->data[k] = data[k];
}

void Bench::trace(const Inputs& in, const Outputs& out) {
    const unsigned l = unsigned(trace_lane_);
    const Command& command = in.command;
    if (command.valid && command.lane == l)
        std::printf("  trace %ld: command %u index %u kind %u epoch %u\n", cycle_, command.op, command.index,
                    command.kind, command.epoch);
    if (out.cmd_done) std::printf("  trace %ld: answer %d\n", cycle_, int(out.cmd_accept));
    if (out.capture_done[l] || out.drained[l] || out.overflow[l] || out.boundary[l] || out.reg_release[l])
        std::printf("  trace %ld: capture_done %d drained %d overflow %d boundary %d release %d epoch %u\n", cycle_,
                    int(out.capture_done[l]), int(out.drained[l]), int(out.overflow[l]), int(out.boundary[l]),
                    int(out.reg_release[l]), out.epoch[l]);
    if (std::getenv("TB_CAP_TRACE_BACKLOG")) {
        const auto& lane = model_.lane(l);
        std::printf("  trace %ld: backlog %u phase %s accepted %u cap %u popped %u wr_top %u rd_seq %u bnd %d:%u blk %d:%u "
                    "paused %d ended %d anchor %u\n",
                    cycle_, out.backlog[l], tkd_cap::phase_name(lane.phase), lane.accepted, lane.accepted_cap,
                    lane.popped, lane.wr_top - lane.anchor, lane.rd_seq - lane.anchor, int(lane.bnd_valid),
                    lane.bnd - lane.anchor, int(lane.blk_valid), lane.blk - lane.anchor, int(lane.paused),
                    int(lane.ended), lane.anchor);
    }
    if (in.ana_start || in.ana_abort)
        std::printf("  trace %ld: analysis start %d lane %u abort %d\n", cycle_, int(in.ana_start), in.ana_lane,
                    int(in.ana_abort));
}

void tkd_cap_tb_peek(unsigned int width, unsigned int depth, svBit enable, svBit write, unsigned int address) {
    if (!capture_sram(unsigned(width), unsigned(depth))) return;
    g_peek.enable = enable;
    g_peek.write = write;
    g_peek.addr = unsigned(address);
}

Bench::Bench(const std::string& name, uint64_t seed, int argc, char** argv) : rng_(seed) {
    if (const char* lane = std::getenv("TB_CAP_TRACE")) trace_lane_ = std::atoi(lane);
    for (auto& pulses : last_pulse_) pulses.fill(-1);
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtkd_cap>(context_.get(), "tkd_cap");
#ifdef TB_CAP_NEXT
    model_.next_port = true;
#endif
    result_ = std::make_unique<TbResult>(context_.get(), name);
    pop_allowed.fill(true);

    // clock low before the first eval so that the first edge in reset is seen
    top_->clk = 0;
    top_->rst_n = 0;
    apply(Inputs());
    top_->eval();
}

Bench::~Bench() {
    g_access = nullptr;
    top_->final();
}

void Bench::apply(const Inputs& in) {
    top_->ddc_cap_valid = 0;
    for (unsigned l = 0; l < kLanes; ++l) {
        const Sample& sample = in.sample[l];
        if (in.sample_valid[l]) top_->ddc_cap_valid |= uint8_t(1u << l);
        port_set_field(top_->ddc_cap_data, kLsW * l + kLsI, 16, sample.i);
        port_set_field(top_->ddc_cap_data, kLsW * l + kLsQ, 16, sample.q);
        port_set_field(top_->ddc_cap_data, kLsW * l + kLsSeq, 32, sample.seq);
        port_set_field(top_->ddc_cap_data, kLsW * l + kLsEpoch, 4, sample.epoch);
    }
    const Command& command = in.command;
    top_->sch_cap_cmd_valid = command.valid;
    top_->sch_cap_cmd_op = command.op;
    top_->sch_cap_cmd_lane = command.lane;
    top_->sch_cap_cmd_epoch = command.epoch;
    top_->sch_cap_cmd_tune_epoch = command.tune_epoch;
    top_->sch_cap_cmd_index = command.index;
    top_->sch_cap_cmd_anchor = command.anchor;
    top_->sch_cap_cmd_clen = command.clen;
    top_->sch_cap_cmd_kind = command.kind;
    top_->sch_cap_cmd_base = command.base;
    top_->sch_cap_cmd_quota = command.quota;
    top_->sch_cap_ana_start = in.ana_start;
    top_->sch_cap_ana_lane = in.ana_lane;
    top_->sch_cap_ana_abort = in.ana_abort;
    top_->tim_cap_pop = in.pop;
    top_->tim_cap_lane = in.pop_lane;
#ifdef TB_CAP_NEXT
    top_->cyc_cap_next = in.cyc_next;
#endif
}

void Bench::read_outputs(Outputs& out) {
    for (unsigned l = 0; l < kLanes; ++l) {
        out.ready[l] = (top_->cap_tim_ready >> l) & 1u;
        out.epoch[l] = unsigned(field(top_->cap_sch_epoch, 4 * l, 4));
        out.capture_done[l] = (top_->cap_sch_capture_done >> l) & 1u;
        out.boundary[l] = (top_->cap_sch_boundary >> l) & 1u;
        out.overflow[l] = (top_->cap_sch_overflow >> l) & 1u;
        out.drained[l] = (top_->cap_sch_drained >> l) & 1u;
        out.wr_seq[l] = uint32_t(field(top_->cap_sch_wr_seq, 32 * l, 32));
        out.backlog[l] = unsigned(field(top_->cap_sch_backlog, kBacklogW * l, kBacklogW));
        out.reg_overflow[l] = (top_->cap_reg_overflow >> l) & 1u;
        out.reg_release[l] = (top_->cap_reg_release >> l) & 1u;
    }
    out.tim_valid = top_->cap_tim_valid;
    out.tim_lane = top_->cap_tim_lane;
    out.tim_sample.i = uint16_t(field(top_->cap_tim_sample, kLsI, 16));
    out.tim_sample.q = uint16_t(field(top_->cap_tim_sample, kLsQ, 16));
    out.tim_sample.seq = uint32_t(field(top_->cap_tim_sample, kLsSeq, 32));
    out.tim_sample.epoch = unsigned(field(top_->cap_tim_sample, kLsEpoch, 4));
    out.tim_sample.flags = unsigned(field(top_->cap_tim_sample, kDsFlag, 2));
    out.cyc_valid = top_->cap_cyc_valid;
    out.cyc_even = uint32_t(field(top_->cap_cyc_data, 0, 32));
    out.cyc_odd = uint32_t(field(top_->cap_cyc_data, 32, 32));
    out.cyc_first = top_->cap_cyc_first;
    out.cyc_last = top_->cap_cyc_last;
    out.cyc_lane = top_->cap_cyc_lane;
    out.cyc_epoch = top_->cap_cyc_epoch;
    out.ana_busy = top_->cap_sch_ana_busy;
    out.cmd_done = top_->cap_sch_cmd_done;
    out.cmd_accept = top_->cap_sch_cmd_accept;
}

void Bench::check_quiet(const char* when) {
    Outputs out;
    read_outputs(out);
    bool quiet = !out.tim_valid && !out.cyc_valid && !out.cmd_done && !out.ana_busy;
    for (unsigned l = 0; l < kLanes; ++l) {
        quiet = quiet && !out.ready[l] && !out.capture_done[l] && !out.boundary[l] && !out.overflow[l] &&
                !out.drained[l] && !out.reg_overflow[l] && !out.reg_release[l] && out.epoch[l] == 0;
    }
    result_->count_check();
    if (!quiet) result_->fail("outputs not quiet %s (cycle %ld)", when, cycle_);
}

void Bench::reset(int cycles) {
    top_->rst_n = 0;
    apply(Inputs());
    for (int k = 0; k < cycles; ++k) {
        top_->clk = 0;
        top_->eval();
        top_->clk = 1;
        top_->eval();
        if (k > 0) check_quiet("in reset");
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    check_quiet("after reset");
    model_.reset(cycle_);
    read_outputs(out_);
}

void Bench::global_reset(int cycles) {
    top_->clk = 0;
    top_->rst_n = 0;
    apply(Inputs());
    top_->eval();
    check_quiet("at the reset edge");
    for (int k = 0; k < cycles; ++k) {
        top_->clk = 1;
        top_->eval();
        top_->clk = 0;
        top_->eval();
        check_quiet("in reset");
        ++cycle_;
    }
    top_->rst_n = 1;
    top_->eval();
    check_quiet("after reset");
    model_.reset(cycle_);
    read_outputs(out_);

    // the unit, tkd_ddc and tkd_sch all restart from reset values
    script_.clear();
    ana_start_pending_ = false;
    ana_abort_pending_ = false;
    ana_owner_valid_ = false;
    for (unsigned l = 0; l < kLanes; ++l) {
        Agent& agent = agents_[l];
        const AgentPolicy policy = agent.policy;
        agent = Agent();
        agent.policy = policy;
        agent.ring_wanted = true;
        Source& source = sources_[l];
        source.seq = 0;
        source.tune_epoch = 0;
        source.stale_until = -1;
        source.log.clear();
        board_started_[l] = false;
        board_ring_[l] = Ring();
        board_pending_[l] = Ring();
    }
}

void Bench::enable_source(unsigned lane, unsigned dcode, int jitter) {
    Source& source = sources_[lane];
    source.enabled = true;
    source.dcode = dcode;
    source.jitter = jitter;
    source.next = cycle_ + long(rng_() % (4u << dcode));
}

void Bench::retune(unsigned lane, unsigned tune_epoch) {
    Source& source = sources_[lane];
    source.tune_epoch = tune_epoch;
    source.seq = 0;
    source.log[tune_epoch].clear();
}

Command Bench::ring(unsigned lane, unsigned base, unsigned quota) {
    Command command;
    command.valid = true;
    command.op = tkd_cap::kOpRing;
    command.lane = lane;
    command.base = base;
    command.quota = quota;
    return command;
}

Command Bench::restart(unsigned lane, unsigned epoch, unsigned tune_epoch, uint32_t start, uint32_t anchor,
                       unsigned clen) {
    Command command;
    command.valid = true;
    command.op = tkd_cap::kOpRestart;
    command.lane = lane;
    command.epoch = epoch;
    command.tune_epoch = tune_epoch;
    command.index = start;
    command.anchor = anchor;
    command.clen = clen;
    return command;
}

Command Bench::simple(unsigned op, unsigned lane, uint32_t index, unsigned kind, unsigned epoch) {
    Command command;
    command.valid = true;
    command.op = op;
    command.lane = lane;
    command.index = index;
    command.kind = kind;
    command.epoch = epoch;
    return command;
}

void Bench::drive_sources(Inputs& in) {
    for (unsigned l = 0; l < kLanes; ++l) {
        Source& source = sources_[l];
        if (!source.enabled || cycle_ < source.next) continue;
        const long spacing = long(4u << source.dcode);
        source.next = cycle_ + spacing + (source.jitter > 0 ? long(rng_() % unsigned(source.jitter + 1)) : 0);
        Sample& sample = in.sample[l];
        in.sample_valid[l] = true;
        sample.i = uint16_t(rng_());
        sample.q = uint16_t(rng_());
        if (cycle_ < source.stale_until) {
            sample.epoch = source.stale_epoch;
            sample.seq = source.stale_seq++;
            continue;
        }
        sample.epoch = source.tune_epoch;
        sample.seq = source.seq++;
        auto& log = source.log[source.tune_epoch];
        if (log.size() != sample.seq) log.resize(sample.seq);
        log.push_back(sample.cpx());
        ++stats.samples[l];

        Agent& agent = agents_[l];
        if (!agent.capture_first_known && board_tune_[l] == sample.epoch && !tkd_cap::seq_before(sample.seq, agent.start)) {
            agent.capture_first_known = true;
            agent.capture_first = sample.seq;
        }
    }
}

unsigned Bench::next_epoch(unsigned lane) { return (agents_[lane].epoch + 1) & 15u; }

Ring Bench::pick_ring(unsigned lane) {
    const AgentPolicy& policy = agents_[lane].policy;
    const unsigned need = (2048u << policy.clen) / tkd_cap::kUnitSamples + 1;
    Ring ring;
    ring.quota = std::max<unsigned>(need, unsigned(tkd_cap::kMinUnits)) + unsigned(rng_() % 3);
    ring.base = unsigned(rng_() % (tkd_cap::kUnits - ring.quota + 1));
    return ring;
}

void Bench::agent_step(unsigned l, Inputs& in, bool& command_taken) {
    Agent& agent = agents_[l];
    const AgentPolicy& policy = agent.policy;
    Source& source = sources_[l];
    const Outputs& out = out_;
    const bool current = out.epoch[l] == agent.epoch;
    auto uniform = [&](uint32_t n) { return n ? uint32_t(rng_() % n) : 0u; };
    auto send = [&](const Command& command) {
        in.command = command;
        command_taken = true;
        if (command.op == tkd_cap::kOpBnd || command.op == tkd_cap::kOpBlock || command.op == tkd_cap::kOpRing) {
            agent.waiting_answer = true;
            agent.answer_op = command.op;
        }
    };

    // answers come one cycle after the command
    if (agent.waiting_answer) {
        agent.waiting_answer = false;
        const bool accept = out.cmd_done && out.cmd_accept;
        if (agent.answer_op == tkd_cap::kOpBnd) {
            agent.bnd_out = accept;
            if (!accept) ++stats.refused;
        } else if (agent.answer_op == tkd_cap::kOpBlock) {
            agent.block_out = accept;
            if (!accept) ++stats.refused;
        } else {
            accept ? ++stats.ring_granted : ++stats.ring_refused;
            agent.ring_wanted = false;
            if (accept) {
                board_pending_[l] = agent.next_ring;
                agent.has_ring = true;
            } else {
                agent.ring_wait = cycle_ + 4;
                ++agent.ring_tries;
            }
        }
    }

    if (current && out.overflow[l] &&
        (agent.state == AgentState::kCapture || agent.state == AgentState::kAnalysisWait ||
         agent.state == AgentState::kAnalysing || agent.state == AgentState::kRun)) {
        ++stats.overflows;
        agent.stopped = true;
    }
    if (current && out.boundary[l] && agent.state == AgentState::kRun && agent.bnd_out) {
        ++stats.boundaries;
        if (agent.bnd_kind == tkd_cap::kCommit) {
            agent.bnd_out = false;
        } else if (agent.bnd_kind == tkd_cap::kPause) {
            agent.paused = true;
            agent.resume_at = cycle_ + long(uniform(uint32_t(policy.pause_max) + 1));
        } else {
            agent.stopped = true;
        }
    }
    if (current && out.drained[l]) agent.drained_seen = true;
    const bool owns_port = ana_owner_valid_ && ana_owner_ == l;
    if ((agent.stopped || agent.state == AgentState::kEnding || agent.state == AgentState::kResetting) &&
        agent.drained_seen && !owns_port) {
        agent.state = AgentState::kOff;
        agent.stopped = false;
        agent.drained_seen = false;
    }

    if (command_taken) return;

    // lane reset at any time after the first start
    const bool random_reset = policy.reset_per_million && agent.state != AgentState::kOff &&
                              agent.state != AgentState::kResetting && agent.state != AgentState::kRing &&
                              int(uniform(1000000)) < policy.reset_per_million;
    if (random_reset || (agent.force_reset && agent.state == AgentState::kRun)) {
        agent.force_reset = false;
        const unsigned epoch = next_epoch(l);
        send(simple(tkd_cap::kOpReset, l, 0, 0, epoch));
        agent.epoch = epoch;
        agent.state = AgentState::kResetting;
        agent.stopped = agent.drained_seen = false;
        agent.bnd_out = agent.block_out = agent.paused = false;
        agent.abort_planned = false;
        if (ana_owner_valid_ && ana_owner_ == l) ana_owner_valid_ = false;
        ++stats.resets;
        return;
    }

    switch (agent.state) {
    case AgentState::kOff: {
        if (cycle_ < agent.ring_wait) return;
        if (!agent.has_ring || agent.ring_wanted ||
            (agent.attempts > 0 && int(uniform(100)) < policy.ring_move_percent)) {
            // a lane without a ring asks for its own region first, which frees once its held ring is released
            const bool own = !agent.has_ring && agent.ring_tries % 2 == 0 && policy.ring.valid();
            agent.next_ring = own ? policy.ring : pick_ring(l);
            send(ring(l, agent.next_ring.base, agent.next_ring.quota));
            agent.ring_wanted = false;
            agent.state = AgentState::kRing;
            return;
        }
        if (agent.attempts > 0 && int(uniform(100)) < policy.retune_percent) retune(l, next_epoch(l));
        const unsigned capture = 2048u << policy.clen;
        agent.epoch = next_epoch(l);
        agent.start = source.seq + policy.lead;
        agent.anchor = agent.start + capture + uniform(policy.anchor_gap_max + 1);
        agent.capture_first_known = false;
        agent.delivered_any = false;
        agent.delivered_next = agent.anchor;
        agent.bnd_out = agent.block_out = agent.paused = false;
        agent.abort_planned = false;
        agent.stopped = agent.drained_seen = false;
        ++agent.attempts;
        ++stats.attempts[l];
        send(restart(l, agent.epoch, source.tune_epoch, agent.start, agent.anchor, policy.clen));
        agent.state = AgentState::kCapture;
        return;
    }

    case AgentState::kRing:
        agent.state = AgentState::kOff;
        return;

    case AgentState::kCapture:
        if (current && out.capture_done[l]) agent.state = AgentState::kAnalysisWait;
        return;

    case AgentState::kAnalysisWait:
        if (agent.stopped) return;
        if (!ana_owner_valid_ && !out.ana_busy && !ana_start_pending_) {
            in.ana_start = true;
            in.ana_lane = l;
            ana_owner_valid_ = true;
            ana_owner_ = l;
            ana_lasts_ = 0;
            board_pair_ = 0;
            board_pass_ = 0;
            agent.state = AgentState::kAnalysing;
            agent.abort_planned = int(uniform(100)) < policy.abort_percent;
            agent.abort_at = cycle_ + 50 + long(uniform(2000));
        }
        return;

    case AgentState::kAnalysing:
        if (agent.stopped) return;
        if (agent.abort_planned && cycle_ >= agent.abort_at && ana_owner_valid_ && ana_owner_ == l) {
            in.ana_abort = true;
            ana_owner_valid_ = false;
            send(simple(tkd_cap::kOpEnd, l));
            agent.drained_seen = false;
            agent.state = AgentState::kEnding;
            return;
        }
        if (ana_owner_valid_ && ana_owner_ == l) return;
        if (int(uniform(100)) < policy.end_percent) {
            send(simple(tkd_cap::kOpEnd, l));
            agent.drained_seen = false;
            agent.state = AgentState::kEnding;
            return;
        }
        send(simple(tkd_cap::kOpDemod, l));
        agent.state = AgentState::kRun;
        return;

    case AgentState::kRun: {
        if (agent.waiting_answer || agent.stopped) return;
        if (agent.paused) {
            if (cycle_ >= agent.resume_at) {
                send(simple(tkd_cap::kOpResume, l));
                agent.paused = false;
                agent.bnd_out = false;
            }
            return;
        }
        const uint32_t reach = policy.bnd_reach;
        const bool long_enough = policy.attempt_samples &&
                                 uint32_t(agent.delivered_next - agent.anchor) >= policy.attempt_samples;
        if (!agent.bnd_out && (long_enough || int(uniform(1000)) < policy.bnd_per_mille)) {
            unsigned kind = tkd_cap::kEnd;
            if (!long_enough) {
                const int total = policy.kind_weight[0] + policy.kind_weight[1] + policy.kind_weight[2];
                const int pick = int(uniform(uint32_t(total)));
                kind = pick < policy.kind_weight[0] ? tkd_cap::kCommit
                       : pick < policy.kind_weight[0] + policy.kind_weight[1] ? tkd_cap::kPause
                                                                              : tkd_cap::kEnd;
            }
            agent.bnd_kind = kind;
            agent.bnd_index = agent.delivered_next + uniform(reach + 1);
            send(simple(tkd_cap::kOpBnd, l, agent.bnd_index, kind));
            return;
        }
        if (!agent.block_out && int(uniform(1000)) < policy.block_per_mille) {
            agent.block_index = agent.delivered_next + uniform(reach + 1);
            send(simple(tkd_cap::kOpBlock, l, agent.block_index));
            return;
        }
        return;
    }

    case AgentState::kEnding:
    case AgentState::kResetting:
        return;
    }
}

void Bench::drive_agents(Inputs& in) {
    bool command_taken = in.command.valid;
    const unsigned first = command_rotate_;
    command_rotate_ = (command_rotate_ + 1) % kLanes;
    for (unsigned k = 0; k < kLanes; ++k) {
        const unsigned l = (first + k) % kLanes;
        if (agents_[l].policy.enabled) agent_step(l, in, command_taken);
    }
}

void Bench::drive_popper(Inputs& in) {
    if (int(rng_() % 100) >= pop_percent) return;
    unsigned candidates[kLanes];
    unsigned count = 0;
    for (unsigned l = 0; l < kLanes; ++l)
        if (out_.ready[l] && pop_allowed[l]) candidates[count++] = l;
    if (!count) return;
    in.pop = true;
    in.pop_lane = candidates[rng_() % count];
}

void Bench::scoreboard(const Inputs& in, const Outputs& out) {
    // demod stream from the anchor on, every sample once and in order
    if (out.tim_valid) {
        const unsigned l = out.tim_lane & 7u;
        const Sample& sample = out.tim_sample;
        result_->count_check();
        if (board_started_[l] && sample.seq != board_next_[l]) {
            result_->fail("lane %u: demod sample %u delivered after %u", l, sample.seq, board_next_[l] - 1);
        } else if (!board_started_[l] && sample.seq != board_anchor_[l]) {
            result_->fail("lane %u: first demod sample %u is not the anchor %u", l, sample.seq, board_anchor_[l]);
        }
        const auto& log = sources_[l].log[board_tune_[l]];
        result_->count_check();
        if (sample.seq >= log.size() || log[sample.seq] != sample.cpx())
            result_->fail("lane %u: demod sample %u differs from the sample sent", l, sample.seq);
        result_->count_check();
        if (sample.epoch != pop_epoch_)
            result_->fail("lane %u: demod sample %u carries epoch %u, popped in epoch %u", l, sample.seq, sample.epoch,
                          pop_epoch_);
        board_started_[l] = true;
        board_next_[l] = sample.seq + 1;
        ++stats.delivered[l];
        Agent& agent = agents_[l];
        agent.delivered_next = sample.seq + 1;
        if ((sample.flags & tkd_cap::kFlagBlock) && agent.block_out) {
            agent.block_out = false;
            ++stats.blocks;
        }
    }

    // capture stream, two passes of the capture in order
    if (out.cyc_valid) {
        ++stats.pairs;
        const unsigned l = out.cyc_lane & 7u;
        const Agent& agent = agents_[l];
        const unsigned pairs = agent.capture_len / 2;
        const auto& log = sources_[l].log[board_tune_[l]];
        const uint32_t seq = agent.capture_first + 2 * board_pair_;
        result_->count_check();
        if (agent.capture_first_known) {
            if (seq + 1 >= log.size() || log[seq] != out.cyc_even || log[seq + 1] != out.cyc_odd)
                result_->fail("lane %u: capture pair %u of pass %u differs from samples %u and %u", l, board_pair_,
                              board_pass_, seq, seq + 1);
            if (out.cyc_first != (board_pair_ == 0) || out.cyc_last != (board_pair_ == pairs - 1))
                result_->fail("lane %u: capture pair %u of pass %u has first %d last %d", l, board_pair_, board_pass_,
                              int(out.cyc_first), int(out.cyc_last));
        }
        if (board_pass_ >= 2) result_->fail("lane %u: capture pair after two passes", l);
        if (++board_pair_ == pairs) {
            board_pair_ = 0;
            ++board_pass_;
            ++stats.passes;
            ++stats.lane_passes[l];
            if (ana_owner_valid_ && ana_owner_ == l && ++ana_lasts_ == 2) ana_owner_valid_ = false;
        }
    }

    // every write lands in the ring of a lane
    if (access_.valid && access_.write) {
        bool owned = false;
        for (unsigned l = 0; l < kLanes; ++l) owned = owned || board_ring_[l].contains(access_.addr);
        result_->count_check();
        if (!owned) result_->fail("sram write to word %u outside every granted ring", access_.addr);
    }

    // bench view of the command just taken, RESET and RESTART stop the lane's capture stream
    const Command& command = in.command;
    if (command.valid && (command.op == tkd_cap::kOpReset || command.op == tkd_cap::kOpRestart) &&
        ana_owner_valid_ && ana_owner_ == command.lane)
        ana_owner_valid_ = false;

    // RESET leaves the lane without a ring
    if (command.valid && command.op == tkd_cap::kOpReset) {
        board_ring_[command.lane] = Ring();
        board_pending_[command.lane] = Ring();
        agents_[command.lane].has_ring = false;
        agents_[command.lane].ring_tries = 0;
    }
    if (command.valid && command.op == tkd_cap::kOpRestart) {
        const unsigned l = command.lane;
        restart_cycle_[l] = cycle_;
        board_started_[l] = false;
        board_anchor_[l] = command.anchor;
        board_tune_[l] = command.tune_epoch;
        agents_[l].start = command.index;
        agents_[l].capture_first_known = false;
        agents_[l].capture_len = 2048u << command.clen;
        if (board_pending_[l].valid()) {
            board_ring_[l] = board_pending_[l];
            board_pending_[l] = Ring();
        }
    }
}

void Bench::report_model() {
    auto& errors = model_.errors;
    while (errors_reported_ < errors.size()) result_->fail("%s", errors[errors_reported_++].c_str());
}

void Bench::step() {
    Inputs in;
    drive_sources(in);
    if (!script_.empty()) {
        in.command = script_.front();
        script_.pop_front();
    }
    if (agents_on) drive_agents(in);
    // a scripted start waits for the port like a tkd_sch job would
    if (ana_start_pending_ && !in.ana_start && !ana_owner_valid_ && !out_.ana_busy) {
        in.ana_start = true;
        in.ana_lane = ana_start_lane_;
        ana_start_pending_ = false;
        ana_owner_valid_ = true;
        ana_owner_ = ana_start_lane_;
        ana_lasts_ = 0;
        board_pair_ = 0;
        board_pass_ = 0;
    }
    if (ana_abort_pending_) {
        in.ana_abort = true;
        ana_abort_pending_ = false;
        ana_owner_valid_ = false;
    }

    // tkd_cyc asks for the second pass at a random point of the first
    if (in.ana_start) {
        const long words = long(model_.lane(in.ana_lane).capture_len) / tkd_cap::kWordSamples;
        next_at_ = next_with_start[in.ana_lane] ? cycle_ : cycle_ + long(rng_() % uint64_t(4 * words));
    }
    const tkd_cap::Analysis& job = model_.analysis();
    if (cycle_ == next_at_ && !hold_next && (in.ana_start || (job.active && job.stop < 0)) && !in.ana_abort)
        in.cyc_next = true;
    drive_popper(in);
    if (cycle_hook) cycle_hook(in);

    apply(in);
    top_->clk = 0;
    top_->eval();
    if (peek_hook) {
        const Command before = in.command;
        peek_hook(in, g_peek.enable, g_peek.write, g_peek.addr);
        if (in.command.valid != before.valid || in.command.op != before.op) {
            apply(in);
            top_->eval();
        }
    }
    read_outputs(out_);
    for (unsigned l = 0; l < kLanes; ++l) {
        if (out_.capture_done[l]) last_pulse_[kPulseCaptureDone][l] = cycle_;
        if (out_.drained[l]) last_pulse_[kPulseDrained][l] = cycle_;
        if (out_.overflow[l]) last_pulse_[kPulseOverflow][l] = cycle_;
        if (out_.boundary[l]) last_pulse_[kPulseBoundary][l] = cycle_;
        if (out_.reg_release[l]) last_pulse_[kPulseRelease][l] = cycle_;
    }
    if (trace_lane_ >= 0) trace(in, out_);

    access_ = Access();
    g_access = &access_;
    top_->clk = 1;
    top_->eval();
    g_access = nullptr;

    // a scripted RING is pending only once the answer grants it
    if (script_ring_wait_) {
        script_ring_wait_ = false;
        if (out_.cmd_done && out_.cmd_accept) board_pending_[script_ring_lane_] = script_ring_;
    }
    if (in.command.valid && in.command.op == tkd_cap::kOpRing && !agents_[in.command.lane].policy.enabled) {
        script_ring_wait_ = true;
        script_ring_lane_ = in.command.lane;
        script_ring_ = Ring{in.command.base, in.command.quota};
    }

    scoreboard(in, out_);
    if (in.pop) pop_epoch_ = model_.lane(in.pop_lane).epoch;
    model_.step(cycle_, in, out_, access_);
    report_model();
    ++cycle_;
    read_outputs(out_);

    if (cycle_ > watchdog) {
        result_->fail("watchdog: %ld cycles", cycle_);
        result_->finish(0);
        std::exit(1);
    }
}

void Bench::run(long cycles) {
    for (long k = 0; k < cycles; ++k) step();
}

bool Bench::run_until(const std::function<bool()>& done, long limit, const char* what) {
    for (long k = 0; k < limit; ++k) {
        if (done()) return true;
        step();
    }
    if (done()) return true;
    result_->fail("watchdog: %s not reached within %ld cycles (cycle %ld)", what, limit, cycle_);
    return false;
}

void Bench::drain_script(long limit) {
    run_until([&]() { return script_.empty(); }, limit, "script sent");
}

int Bench::finish(long min_checks, bool idle_fifos) {
    model_.finish(cycle_, idle_fifos);
    report_model();
    result_->check(model_.writes > 0, "no sram write seen at the tkd_ram_sp wrapper");
    std::printf("  %s: %ld cycles, %ld model checks, %ld writes, %ld demod reads, %ld analysis reads, %ld overflows, "
                "%ld accepted and %ld refused answers\n",
                "stats", cycle_, model_.checks, model_.writes, model_.demod_reads, model_.analysis_reads,
                model_.overflows, model_.accepts, model_.refusals);
    for (long k = 0; k < model_.checks; ++k) result_->count_check();
    return result_->finish(min_checks);
}
