#include "tb_sch_bench.h"

#include <tuple>

namespace tb_sch {

namespace {

template <typename T>
uint64_t field_of(const T& port, int lsb, int width) {
    return (uint64_t(port) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t field_of(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

template <typename T>
void set_bit(T& port, int index, bool value) {
    port_set_field(port, index, 1, value ? 1u : 0u);
}

}  // namespace

Bench::Bench(const std::string& name, uint64_t seed, int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtkd_sch>(context_.get(), "tkd_sch");
    result_ = std::make_unique<TbResult>(context_.get(), name);
    calendar.fill(-1);
    cyc_answer = [](const CycJob&) { return CycAnswer{}; };
    cum_answer = [](unsigned, unsigned) { return CumAnswer{}; };

    // clock low before the first eval so that the first edge in reset is seen
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::reset(int cycles) {
    hold_reset_ = true;
    for (int i = 0; i < cycles; ++i) step();
    hold_reset_ = false;
}

void Bench::commit(int lane, const Bank& bank) {
    pending[lane] = bank;
    pending_valid[lane] = true;
}

void Bench::request_reclass(unsigned lane, unsigned epoch, uint32_t seq) {
    const uint64_t word = uint64_t(seq) | (uint64_t(epoch & 15) << 32) | (uint64_t(lane & 7) << 36) |
                          (uint64_t(2) << 39);
    llr_requests.emplace_back(cycle_ + 1, word);
}

void Bench::reset_standins() {
    for (auto& lane : cap) lane = LaneCap{};
    for (auto& lane : ddc) lane = LaneDdc{};
    next_capture_done.fill(false);
    next_boundary.fill(false);
    next_overflow.fill(false);
    next_drained.fill(false);
    next_cmd_done = next_cmd_accept = false;
    ana_busy = false;
    cyc_running = false;
    cum_running = false;
    cyc_results.clear();
    cum_results.clear();
    cum_block_done.clear();
    llr_records.clear();
    delayed_boundaries.clear();
    llr_requests.clear();
    recip_pipe.clear();
    calendar.fill(-1);
    slot_ = 0;
}

void Bench::drive_inputs() {
    Vtkd_sch& t = *top_;
    t.rst_n = hold_reset_ ? 0 : 1;

    // registers
    for (int l = 0; l < kLanes; ++l) {
        const Bank& bank = pending_valid[l] ? pending[l] : active[l];
        const Bank& now = active[l];
        const bool retune = pending_valid[l] &&
                            (bank.enable != now.enable || bank.automatic != now.automatic ||
                             bank.centre != now.centre || bank.bandwidth != now.bandwidth ||
                             bank.gain != now.gain || bank.base != now.base || bank.quota != now.quota ||
                             bank.clen != now.clen);
        set_bit(t.reg_sch_pending, l, pending_valid[l]);
        set_bit(t.reg_sch_retune, l, retune);
        set_bit(t.reg_sch_lane_reset, l, lane_reset[l]);
        set_bit(t.reg_sch_pend_enable, l, bank.enable);
        set_bit(t.reg_sch_pend_auto, l, bank.automatic);
        port_set_field(t.reg_sch_pend_clen, 2 * l, 2, bank.clen);
        port_set_field(t.reg_sch_pend_centre, 32 * l, 32, bank.centre);
        port_set_field(t.reg_sch_pend_bandwidth, 13 * l, 13, bank.bandwidth);
        port_set_field(t.reg_sch_pend_ring_base, 5 * l, 5, bank.base);
        port_set_field(t.reg_sch_pend_ring_quota, 6 * l, 6, bank.quota);
        port_set_field(t.reg_sch_pend_weight, 4 * l, 4, bank.weight);
        port_set_field(t.reg_sch_pend_ncode, 2 * l, 2, bank.ncode);
        port_set_field(t.reg_sch_pend_gain, 16 * l, 16, bank.gain);
    }
    t.reg_sch_cfg_cyc_quantum = config.cyc_quantum;
    t.reg_sch_cfg_cum_quantum = config.cum_quantum;
    t.reg_sch_cfg_cyc_budget = config.cyc_budget;
    t.reg_sch_cfg_cum_budget = config.cum_budget;
    t.reg_sch_cfg_backoff_base = config.backoff_base;
    t.reg_sch_cfg_backoff_cap = config.backoff_cap;
    t.reg_sch_cfg_anchor_spacing = config.anchor_spacing;
    t.reg_sch_cfg_retry_period = config.retry_period;
    t.reg_sch_cfg_handover = config.handover;
    t.reg_sch_cfg_max_burst = config.max_burst;
    t.reg_sch_cfg_settle = config.settle;
    t.reg_sch_cfg_tree_select = config.tree_select;
    t.reg_sch_cfg_rate_threshold = config.rate_threshold;
    t.reg_psd_fcode = config.fcode;

    // published table
    t.psd_det_pulse = 0;
    t.psd_det_overflow = 0;
    t.psd_det_count = table_count;
    for (int e = 0; e < tkd_sch::kDetMax; ++e) {
        const tkd_sch::Detection d = e < int(table.size()) ? table[e] : tkd_sch::Detection{};
        port_set_field(t.psd_det_center, 12 * e, 12, d.centre);
        port_set_field(t.psd_det_width, 13 * e, 13, d.width);
        port_set_field(t.psd_det_power, 12 * e, 12, d.power);
    }
    t.psd_floor = floor;
    t.psd_floor_valid = floor_valid;
    t.reg_psd_enable = psd_enable;
    t.ddc_sch_adc_count = cycle_;

    // capture stand-in
    t.cap_sch_cmd_done = next_cmd_done;
    t.cap_sch_cmd_accept = next_cmd_accept;
    t.cap_sch_ana_busy = ana_busy;
    for (int l = 0; l < kLanes; ++l) {
        const LaneCap& c = cap[l];
        port_set_field(t.cap_sch_epoch, 4 * l, 4, c.epoch);
        set_bit(t.cap_sch_capture_done, l, next_capture_done[l]);
        set_bit(t.cap_sch_boundary, l, next_boundary[l]);
        if (next_boundary[l] && !hold_reset_) locks.emplace_back(cycle_, unsigned(l));
        set_bit(t.cap_sch_overflow, l, next_overflow[l]);
        set_bit(t.cap_sch_drained, l, next_drained[l]);
        port_set_field(t.cap_sch_wr_seq, 32 * l, 32, c.wr);
        uint32_t backlog = 0;
        if ((c.phase == kPhaseRun || c.phase == kPhaseStop) && c.wr > c.anchor && c.wr > c.rd)
            backlog = c.wr - std::max(c.rd, c.anchor);
        port_set_field(t.cap_sch_backlog, 16 * l, 16, std::min<uint32_t>(backlog, 0xffff));
    }

    // cyclic unit
    t.cyc_sch_job_ready = !cyc_running && cycle_ >= cyc_ready_from;
    t.cyc_sch_valid = 0;
    if (!cyc_results.empty() && cyc_results.front().first <= cycle_) {
        t.cyc_sch_valid = 1;
        port_set(t.cyc_sch_result, cyc_results.front().second);
        cyc_results.pop_front();
    }

    // cumulant unit
    t.cum_sch_job_ready = !cum_running;
    t.cum_sch_valid = 0;
    if (!cum_results.empty() && cum_results.front().first <= cycle_) {
        t.cum_sch_valid = 1;
        t.cum_sch_result = cum_results.front().second;
        cum_results.pop_front();
    }
    t.cum_sch_block_done = 0;
    while (!cum_block_done.empty() && cum_block_done.front().due <= cycle_) {
        const Delayed d = cum_block_done.front();
        cum_block_done.pop_front();
        if (cap[d.lane].epoch == d.epoch) set_bit(t.cum_sch_block_done, d.lane, true);
    }

    // llr requests and record tokens, one beat a cycle
    t.llr_sch_req_valid = 0;
    if (!llr_requests.empty() && llr_requests.front().first <= cycle_) {
        t.llr_sch_req_valid = 1;
        t.llr_sch_req = llr_requests.front().second;
        llr_requests.pop_front();
    }
    t.llr_dma_valid = 0;
    for (auto it = llr_records.begin(); it != llr_records.end(); ++it) {
        if (it->due > cycle_) continue;
        std::vector<uint32_t> beat(5, 0);
        port_set(t.llr_dma_beat, beat);
        port_set_field(t.llr_dma_beat, 128, 2, 0);
        port_set_field(t.llr_dma_beat, 130, 1, 1);
        port_set_field(t.llr_dma_beat, 131, 4, it->epoch);
        port_set_field(t.llr_dma_beat, 135, 3, it->lane);
        t.llr_dma_valid = 1;
        tokens.emplace_back(cycle_, it->lane);
        llr_records.erase(it);
        break;
    }

    // dma
    t.dma_sch_error = 0;
    for (int l = 0; l < kLanes; ++l) {
        set_bit(t.dma_sch_error, l, dma_error[l]);
        // the bench answers the current stream unless told otherwise, so the error carries the demodulator epoch
        const bool ended = dma_error[l] && dma_error_epoch[l] >= 0;
        port_set_field(t.dma_sch_error_epoch, 4 * l, 4, ended ? unsigned(dma_error_epoch[l]) : dma_epoch(l));
        if (dma_error[l]) dma_error_epoch[l] = -1;
        dma_error[l] = false;
    }
    uint32_t idle = 0xff;
    for (const Delayed& d : llr_records) idle &= ~(1u << d.lane);
    t.dma_sch_idle = idle;

    // reciprocal
    t.recip_sch_valid = 0;
    t.recip_sch_ack = 0;
    if (!recip_pipe.empty() && std::get<0>(recip_pipe.front()) <= cycle_) {
        const auto [due, tag, x] = recip_pipe.front();
        recip_pipe.pop_front();
        const tkd_sch::Recip r = tkd_sch::reciprocal(x);
        t.recip_sch_valid = 1;
        t.recip_sch_tag = tag;
        t.recip_sch_zero = r.zero;
        t.recip_sch_mant = r.mant;
        t.recip_sch_exp = r.exp;
    }
}

void Bench::cap_command(const CapCommand& command) {
    LaneCap& c = cap[command.lane];
    CapCommand logged = command;
    logged.wr_at = c.wr;
    switch (command.op) {
    case kOpRestart:
        if (!(c.phase == kPhaseIdle || ((c.phase == kPhaseStop || c.phase == kPhaseReset) && c.drained_once))) {
            ++protocol_errors;
            result_->fail("RESTART of lane %u in phase %d at cycle %llu", command.lane, int(c.phase),
                          (unsigned long long)cycle_);
        }
        if (c.pending_ring) {
            c.ring = true;
            c.pending_ring = false;
        }
        if (!c.ring) {
            ++protocol_errors;
            result_->fail("RESTART of lane %u without a ring", command.lane);
        }
        c.epoch = command.epoch;
        c.tune_epoch = command.tune_epoch;
        c.tune_known = true;
        c.start = command.index;
        c.anchor = command.anchor;
        c.clen = command.clen;
        c.phase = kPhaseCapture;
        c.capture_started = false;
        c.wr = command.index;
        c.rd = command.anchor;
        c.top = command.anchor;
        c.wbuf_valid = false;
        c.demod = c.paused = c.read_stopped = false;
        c.bnd_pending = c.blk_pending = false;
        c.drained_once = false;
        c.drain_countdown = -1;
        if (ana_busy && ana_lane == command.lane) ana_busy = false;
        break;
    case kOpDemod:
        if (c.phase == kPhaseSkip || c.phase == kPhaseRun) {
            c.demod = true;
            c.rd = c.anchor;
        } else if (c.phase != kPhaseStop) {
            ++protocol_errors;
            result_->fail("DEMOD of lane %u in phase %d", command.lane, int(c.phase));
        }
        break;
    case kOpBnd:
        logged.accepted = c.phase == kPhaseRun && !c.bnd_pending && command.index >= c.rd + 1;
        if (logged.accepted) {
            c.bnd_pending = true;
            c.bnd = command.index;
            c.bnd_kind = command.kind;
        }
        next_cmd_done = true;
        next_cmd_accept = logged.accepted;
        break;
    case kOpBlock:
        logged.accepted = c.phase == kPhaseRun && !c.blk_pending && command.index >= c.rd;
        if (logged.accepted) {
            c.blk_pending = true;
            c.blk = command.index;
        }
        next_cmd_done = true;
        next_cmd_accept = logged.accepted;
        break;
    case kOpResume:
        c.paused = false;
        break;
    case kOpEnd:
        if ((c.phase == kPhaseCapture || c.phase == kPhaseSkip || c.phase == kPhaseRun) && !c.demod) {
            c.phase = kPhaseStop;
            next_drained[command.lane] = true;
            c.drained_once = true;
        } else if (c.phase != kPhaseStop) {
            ++protocol_errors;
            result_->fail("END of lane %u in phase %d", command.lane, int(c.phase));
        }
        break;
    case kOpReset:
        c.phase = kPhaseReset;
        c.epoch = command.epoch;
        c.ring = c.pending_ring = false;
        c.demod = c.paused = false;
        c.bnd_pending = c.blk_pending = false;
        next_drained[command.lane] = true;
        c.drained_once = true;
        if (ana_busy && ana_lane == command.lane) ana_busy = false;
        break;
    case kOpRing:
        logged.accepted = command.quota >= 2 && command.base + command.quota <= 32;
        if (logged.accepted) c.pending_ring = true;
        next_cmd_done = true;
        next_cmd_accept = logged.accepted;
        break;
    }
    commands.push_back(logged);
}

void Bench::cap_samples() {
    for (int l = 0; l < kLanes; ++l) {
        LaneCap& c = cap[l];

        // word write, an overflow when the ring from the word holding rd is full
        if (c.wbuf_valid && cycle_ >= c.wbuf_due && c.phase == kPhaseRun) {
            c.wbuf_valid = false;
            const uint32_t ring_words = 128u * active[l].quota;
            const uint32_t read_word = (std::max(c.rd, c.anchor) - c.anchor) / 8;
            const uint32_t write_word = (c.wbuf_first - c.anchor) / 8;
            if (write_word - read_word >= ring_words) {
                next_overflow[l] = true;
                c.phase = kPhaseStop;
                overflows.emplace_back(cycle_ + 1, unsigned(l), c.wr);
                OverflowEnd end;
                end.cycle = cycle_ + 1;
                end.lane = unsigned(l);
                end.paused = c.paused;
                end.anchor = c.anchor;
                end.wr = c.wr;
                end.pending = c.bnd_pending;
                end.boundary = c.bnd;
                if (!c.demod) {
                    c.read_stopped = true;
                    next_drained[l] = true;
                    c.drained_once = true;
                } else if (c.paused) {
                    c.read_stopped = true;
                    c.drain_countdown = 2;
                    end.end = c.rd;
                } else if (c.bnd_pending && c.bnd <= c.wbuf_first) {
                    c.bnd_kind = kKindEnd;
                    end.end = c.bnd;
                } else {
                    c.bnd_pending = true;
                    c.bnd = c.wbuf_first;
                    c.bnd_kind = kKindEnd;
                    end.end = c.wbuf_first;
                }
                overflow_ends.push_back(end);
                if (!allow_overflow)
                    result_->fail("ring overflow of lane %d at cycle %llu", l, (unsigned long long)cycle_);
            } else {
                c.top = c.wbuf_first + 8;
            }
        }

        LaneDdc& d = ddc[l];
        if (!d.enable) continue;
        if (--d.countdown != 0) continue;
        d.countdown = tkd_sch::decimation(d.dcode);
        const uint32_t seq = d.seq++;
        if (!c.tune_known || d.epoch != c.tune_epoch) continue;
        c.wr = seq + 1;
        if (c.phase == kPhaseCapture && seq >= c.start) {
            if (!c.capture_started) {
                c.capture_started = true;
                c.capture_first = seq;
            }
            if (seq == c.capture_first + tkd_sch::capture_length(c.clen) - 1) {
                next_capture_done[l] = true;
                capture_done_at[l].push_back(cycle_ + 1);
                c.phase = kPhaseSkip;
            }
        } else if (c.phase == kPhaseSkip && seq >= c.anchor) {
            c.phase = kPhaseRun;
        }
        if (c.phase == kPhaseRun && (seq - c.anchor) % 8 == 7) {
            c.wbuf_valid = true;
            c.wbuf_first = seq - 7;
            c.wbuf_due = cycle_ + 1 + seq % 3;
        }
    }
}

void Bench::cap_reader() {
    const int slot = int(slot_ % tkd_sch::kSlots);
    auto ready = [&](int l) {
        const LaneCap& c = cap[l];
        return l >= 0 && c.demod && !c.paused && !c.read_stopped && !stall_reader[l] &&
               (c.phase == kPhaseRun || c.phase == kPhaseStop) && c.rd < c.top;
    };
    int lane = -1;
    if (ready(calendar[slot])) {
        lane = calendar[slot];
    } else {
        for (int l = 0; l < kLanes; ++l)
            if (ready(l) && field_of(top_->sch_tim_replay, l, 1)) {
                lane = l;
                break;
            }
    }
    if (lane < 0) return;

    LaneCap& c = cap[lane];
    const uint32_t seq = c.rd++;
    if (c.blk_pending && seq == c.blk) c.blk_pending = false;
    if (c.bnd_pending && seq + 1 == c.bnd) {
        c.bnd_pending = false;
        if (pop_delay[lane]) delayed_boundaries.push_back({cycle_ + pop_delay[lane], unsigned(lane), c.epoch, 0});
        else next_boundary[lane] = true;
        if (!drop_tokens[lane]) llr_records.push_back({cycle_ + 20 + pop_delay[lane], unsigned(lane), c.epoch, 0});
        if (c.bnd_kind == kKindPause) {
            c.paused = true;
            cum_block_done.push_back({cycle_ + 10, unsigned(lane), c.epoch, 0});
        } else if (c.bnd_kind == kKindEnd) {
            end_read[lane] = seq + 1;
            c.read_stopped = true;
            c.phase = kPhaseStop;
            c.drain_countdown = 3 + int(pop_delay[lane]);
        }
    }
}

void Bench::observe() {
    Vtkd_sch& t = *top_;
    next_capture_done.fill(false);
    next_boundary.fill(false);
    next_overflow.fill(false);
    next_drained.fill(false);
    next_cmd_done = next_cmd_accept = false;
    while (!delayed_boundaries.empty() && delayed_boundaries.front().due <= cycle_) {
        const Delayed d = delayed_boundaries.front();
        delayed_boundaries.pop_front();
        if (cap[d.lane].epoch == d.epoch) next_boundary[d.lane] = true;
    }

    if (hold_reset_) {
        reset_standins();
        return;
    }

    // tuning commits
    for (int l = 0; l < kLanes; ++l) {
        if (!field_of(t.sch_ddc_commit, l, 1)) continue;
        LaneDdc& d = ddc[l];
        d.enable = field_of(t.sch_ddc_enable, l, 1);
        d.epoch = unsigned(field_of(t.sch_ddc_epoch, 4 * l, 4));
        d.dcode = unsigned(field_of(t.sch_ddc_dcode, 3 * l, 3));
        d.seq = 0;
        d.countdown = tkd_sch::decimation(d.dcode);
        commit_cycle[l] = cycle_;
        t0[l] = cycle_ + 1;
        ++ddc_commits[l];
    }

    // commands
    if (t.sch_cap_cmd_valid) {
        CapCommand c;
        c.cycle = cycle_;
        c.op = t.sch_cap_cmd_op;
        c.lane = t.sch_cap_cmd_lane;
        c.epoch = t.sch_cap_cmd_epoch;
        c.tune_epoch = t.sch_cap_cmd_tune_epoch;
        c.index = t.sch_cap_cmd_index;
        c.anchor = t.sch_cap_cmd_anchor;
        c.clen = t.sch_cap_cmd_clen;
        c.kind = t.sch_cap_cmd_kind;
        c.base = t.sch_cap_cmd_base;
        c.quota = t.sch_cap_cmd_quota;
        cap_command(c);
    }

    // cyclic unit
    if (ana_busy && cycle_ >= ana_until) ana_busy = false;
    if (t.sch_cap_ana_start) {
        ana_starts.emplace_back(cycle_, unsigned(t.sch_cap_ana_lane), unsigned(field_of(t.sch_cyc_job, 3, 4)));
        ana_busy = true;
        ana_lane = t.sch_cap_ana_lane;
        ana_until = cycle_ + tkd_sch::capture_length(cap[ana_lane].clen);
    }
    if (t.sch_cap_ana_abort) ana_busy = false;
    auto cyc_word = [](unsigned lane, unsigned epoch, const CycAnswer& a, unsigned status) {
        std::vector<uint32_t> w(3, 0);
        w[0] = a.rate;
        w[1] = a.offset;
        w[2] = (uint32_t(a.quality) & 0xFFFFu) | (uint32_t(a.hint & 3) << 16) | (uint32_t(a.bank & 7) << 18) |
               (uint32_t(status & 7) << 21) | (uint32_t(epoch & 15) << 25) | (uint32_t(lane & 7) << 29);
        if (status == 7) w[0] = w[1] = 0, w[2] &= ~0x1fffffu;
        return w;
    };
    if (t.sch_cyc_abort) cyc_aborts.push_back(cycle_);
    if (t.sch_cum_abort) cum_aborts.push_back(cycle_);
    if (cyc_running && t.sch_cyc_abort) {
        CycAnswer zero;
        cyc_results.emplace_back(cycle_ + 1, cyc_word(cyc_job.lane, cyc_job.epoch, zero, 7));
        cyc_running = false;
    } else if (cyc_running && cycle_ >= cyc_done_at) {
        const unsigned epoch = (cyc_job.epoch + cyc_current.epoch_delta) & 15;
        cyc_results.emplace_back(cycle_ + 1, cyc_word(cyc_job.lane, epoch, cyc_current, cyc_current.status));
        ana_busy = false;
        if (cyc_current.epoch_delta != 0) {
            cyc_current.epoch_delta = 0;
            cyc_done_at = cycle_ + 200;
        } else {
            cyc_running = false;
        }
    }
    if (t.sch_cyc_job_valid && !cyc_running && t.cyc_sch_job_ready) {
        CycJob job;
        job.cycle = cycle_;
        job.lane = unsigned(field_of(t.sch_cyc_job, 0, 3));
        job.epoch = unsigned(field_of(t.sch_cyc_job, 3, 4));
        job.clen = unsigned(field_of(t.sch_cyc_job, 7, 2));
        job.dcode = unsigned(field_of(t.sch_cyc_job, 9, 3));
        job.bandwidth = uint32_t(field_of(t.sch_cyc_job, 12, 13));
        cyc_jobs.push_back(job);
        cyc_job = job;
        cyc_current = cyc_answer(job);
        cyc_running = true;
        cyc_done_at = cycle_ + cyc_current.latency;
    }

    // cumulant unit
    auto cum_word = [](unsigned lane, unsigned epoch, const CumAnswer& a, unsigned status) {
        uint64_t w = uint64_t(a.cls & 15) | (uint64_t(a.noise_mant & 0xffff) << 4) |
                     (uint64_t(a.noise_exp & 63) << 20) | (uint64_t(a.gain & 0xffff) << 26) |
                     (uint64_t(status & 3) << 47) | (uint64_t(epoch & 15) << 49) | (uint64_t(lane & 7) << 53);
        if (status == 3) w = (uint64_t(15)) | (uint64_t(3) << 47) | (uint64_t(epoch & 15) << 49) |
                             (uint64_t(lane & 7) << 53);
        return w;
    };
    if (cum_running && t.sch_cum_abort) {
        cum_results.emplace_back(cycle_ + 1, cum_word(cum_lane, cum_epoch_job, cum_current, 3));
        cum_running = false;
    } else if (cum_running && cycle_ >= cum_done_at) {
        cum_results.emplace_back(cycle_ + 1, cum_word(cum_lane, cum_epoch_job, cum_current, cum_current.status));
        cum_running = false;
    }
    if (t.sch_cum_job_valid && !cum_running && t.cum_sch_job_ready) {
        cum_lane = unsigned(field_of(t.sch_cum_job, 0, 3));
        cum_epoch_job = unsigned(field_of(t.sch_cum_job, 3, 4));
        cum_current = cum_answer(cum_lane, cum_epoch_job);
        cum_jobs.emplace_back(cycle_, cum_lane);
        cum_running = true;
        cum_done_at = cycle_ + cum_current.latency;
    }

    // lanes
    cap_samples();
    cap_reader();
    for (int l = 0; l < kLanes; ++l) {
        LaneCap& c = cap[l];
        if (c.drain_countdown > 0 && --c.drain_countdown == 0) {
            next_drained[l] = true;
            c.drained_once = true;
            c.drain_countdown = -1;
        }
    }

    // records, calendar, events
    if (t.sch_dma_rec_valid) {
        std::vector<uint32_t> words = port_get(t.sch_dma_rec, tkd_sch::kDrWidth);
        records.emplace_back(cycle_, tkd_sch::unpack_record(words.data()));
    }
    if (t.sch_tim_cal_we) calendar[t.sch_tim_cal_slot] = t.sch_tim_cal_valid ? int(t.sch_tim_cal_lane) : -1;
    for (int l = 0; l < kLanes; ++l) {
        if (field_of(t.sch_reg_event, kEventWidth * l + 5, 1)) ++refusals[l];
        if (field_of(t.sch_reg_event, kEventWidth * l + 4, 1)) retry_events.emplace_back(cycle_, unsigned(l));
        if (field_of(t.sch_reg_event, kEventWidth * l + 1, 1)) restart_events.emplace_back(cycle_, unsigned(l));
        if (field_of(t.sch_reg_event, kEventWidth * l + 6, 1)) expire_events.emplace_back(cycle_, unsigned(l));
        if (field_of(t.sch_reg_take, l, 1)) {
            if (pending_valid[l]) active[l] = pending[l];
            pending_valid[l] = false;
            ++take_count[l];
        }
        if (field_of(t.sch_reg_reset_done, l, 1)) {
            lane_reset[l] = false;
            reset_done.emplace_back(cycle_, unsigned(l));
        }
    }
    if (t.sch_llr_close_valid) {
        const unsigned lane = t.sch_llr_close_lane;
        closes.emplace_back(cycle_, lane);
        if (cap[lane].demod) llr_records.push_back({cycle_ + 5, lane, llr_epoch(int(lane)), 0});
    }
    if (t.sch_recip_req && t.recip_sch_ack) {
        recip_pipe.emplace_back(cycle_ + 11, t.sch_recip_tag, t.sch_recip_x);
        recip_requests.emplace_back(cycle_, t.sch_recip_x);
    }
}

void Bench::step() {
    drive_inputs();
    top_->clk = 0;
    top_->eval();

    // the shared reciprocal acknowledges in the cycle of the request
    top_->recip_sch_ack = !hold_reset_ && top_->sch_recip_req;
    top_->eval();

    observe();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    slot_ = hold_reset_ ? 0 : slot_ + 1;
}

void Bench::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Bench::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit; ++i) {
        if (done()) {
            result_->count_check();
            return true;
        }
        step();
    }
    if (done()) {
        result_->count_check();
        return true;
    }
    result_->fail("watchdog: %s not seen within %llu cycles (cycle %llu)", what, (unsigned long long)limit,
                  (unsigned long long)cycle_);
    return false;
}

unsigned Bench::state(int lane) const { return unsigned(field_of(top_->sch_reg_status, 32 * lane, 4)); }
unsigned Bench::status_class(int lane) const { return unsigned(field_of(top_->sch_reg_status, 32 * lane + 4, 4)); }
unsigned Bench::status_epoch(int lane) const {
    return unsigned(field_of(top_->sch_reg_status, 32 * lane + 24, 4));
}
bool Bench::admitted(int lane) const { return field_of(top_->sch_reg_status, 32 * lane + 10, 1); }
unsigned Bench::ddc_epoch(int lane) const { return unsigned(field_of(top_->sch_ddc_epoch, 4 * lane, 4)); }
unsigned Bench::llr_epoch(int lane) const { return unsigned(field_of(top_->sch_llr_epoch, 4 * lane, 4)); }
unsigned Bench::dma_epoch(int lane) const { return unsigned(field_of(top_->sch_dma_epoch, 4 * lane, 4)); }
unsigned Bench::car_epoch(int lane) const { return unsigned(field_of(top_->sch_car_epoch, 4 * lane, 4)); }
unsigned Bench::tim_epoch(int lane) const { return unsigned(field_of(top_->sch_tim_epoch, 4 * lane, 4)); }
unsigned Bench::cum_epoch(int lane) const { return unsigned(field_of(top_->sch_cum_epoch, 4 * lane, 4)); }
unsigned Bench::car_cls(int lane) const { return unsigned(field_of(top_->sch_car_cls, 4 * lane, 4)); }
uint32_t Bench::tim_rate(int lane) const { return uint32_t(field_of(top_->sch_tim_rate, 32 * lane, 32)); }
unsigned Bench::analysis(int lane) const { return unsigned(field_of(top_->sch_reg_status, 32 * lane + 28, 3)); }
uint32_t Bench::reg_rate(int lane) const { return uint32_t(field_of(top_->sch_reg_rate, 32 * lane, 32)); }
uint32_t Bench::reg_offset(int lane) const { return uint32_t(field_of(top_->sch_reg_offset, 32 * lane, 32)); }
unsigned Bench::hint(int lane) const { return unsigned(field_of(top_->sch_reg_status, 32 * lane + 12, 2)); }
uint32_t Bench::cum_floor(int lane) const { return uint32_t(field_of(top_->sch_cum_floor, 12 * lane, 12)); }
uint32_t Bench::cum_gain(int lane) const { return uint32_t(field_of(top_->sch_cum_gain, 16 * lane, 16)); }
uint32_t Bench::ddc_gain(int lane) const { return uint32_t(field_of(top_->sch_ddc_gain, 16 * lane, 16)); }
uint32_t Bench::tim_recip(int lane) const { return uint32_t(field_of(top_->sch_tim_recip, 16 * lane, 16)); }
uint32_t Bench::llr_noise(int lane) const { return uint32_t(field_of(top_->sch_llr_noise, 22 * lane, 22)); }
uint32_t Bench::ddc_nco(int lane) const { return uint32_t(field_of(top_->sch_ddc_nco_word, 32 * lane, 32)); }
unsigned Bench::ddc_dcode(int lane) const { return unsigned(field_of(top_->sch_ddc_dcode, 3 * lane, 3)); }

unsigned Bench::cum_ncode(int lane) const { return unsigned(field_of(top_->sch_cum_ncode, 2 * lane, 2)); }
bool Bench::replay(int lane) const { return field_of(top_->sch_tim_replay, lane, 1); }
uint32_t Bench::backlog_input(int lane) const { return uint32_t(field_of(top_->cap_sch_backlog, 16 * lane, 16)); }

std::vector<int> Bench::calendar_slots(int lane) const {
    std::vector<int> slots;
    for (int s = 0; s < tkd_sch::kSlots; ++s)
        if (calendar[s] == lane) slots.push_back(s);
    return slots;
}

unsigned Bench::calendar_total() const {
    unsigned total = 0;
    for (int s = 0; s < tkd_sch::kSlots; ++s) total += calendar[s] >= 0;
    return total;
}

uint64_t Bench::calendar_mask(int lane) const {
    uint64_t mask = 0;
    for (int s = 0; s < tkd_sch::kSlots; ++s)
        if (calendar[s] == lane) mask |= uint64_t(1) << s;
    return mask;
}

}  // namespace tb_sch
