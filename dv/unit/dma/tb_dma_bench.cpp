#include "tb_dma_bench.h"

#include <algorithm>
#include <cinttypes>

#include "tb_dma_ports.h"

using tkd::DmaBeat;
using tkd::DmaWriteKind;

namespace {

constexpr int kRespOkay = 0;
constexpr uint64_t kRingRegion = 0xF000000000ull;
constexpr uint64_t kRingSpacing = 0x10000ull;
constexpr int kBaseW = 40;
constexpr int kLog2W = 4;
constexpr int kIndexW = 12;
constexpr int kWeightW = 4;
constexpr int kEpochW = 4;
constexpr uint64_t kPage = 4096;
constexpr uint64_t kHeadDelay = 2;
constexpr int kTailHistory = 64;

int bits_per_symbol(int cls) {
    static const int table[8] = {0, 1, 2, 3, 4, 5, 4, 6};
    return cls >= 1 && cls <= 7 ? table[cls] : 0;
}

bool in_range(uint64_t addr, uint64_t base, uint64_t bytes) { return addr >= base && addr < base + bytes; }

}  // namespace

DmaBench::DmaBench(VerilatedContext* context, TbResult& result, uint64_t seed)
    : rng(seed), context_(context), result_(result), top_(new Vtkd_dma(context)) {
    trace_ = std::getenv("TB_DMA_TRACE") != nullptr;
    stop_cycle_.fill(-1);
    error_lane_nth_.fill(-1);
    for (int lane = 0; lane < kLanes; ++lane) {
        host_[lane].base = kRingRegion + kRingSpacing * uint64_t(lane);
        host_[lane].next_buffer = uint64_t(lane + 1) << 32;
    }
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
}

DmaBench::~DmaBench() { top_->final(); }

void DmaBench::clear_state() {
    model = tkd::TkdDmaModel();
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneHost fresh;
        fresh.base = host_[lane].base;
        fresh.next_buffer = host_[lane].next_buffer;
        host_[lane] = fresh;
        stream_[lane] = LaneStream();
        stream_[lane].timestamp = 1000 + cycle_;
    }
    epoch_.fill(0);
    lane_reset_.fill(false);
    start_pulse_.fill(false);
    memory_.clear();
    aw_waiting_.clear();
    w_waiting_.clear();
    writes_.clear();
    for (auto& queue : b_queue_) queue.clear();
    for (auto& queue : r_queue_) queue.clear();
    b_id_.reset();
    r_id_.reset();
    r_gap_ = 0;
    reads_outstanding_.fill(0);
    writes_outstanding_ = 0;
    group_lane_ = -1;
    group_beat_ = 0;
    forced_lane_ = -1;
    aw_hold_ = ar_hold_ = w_hold_ = w_in_burst_ = aw_was_valid_ = false;
    error_lane_nth_.fill(-1);
    for (auto& counts : seen_by_target_) counts.fill(0);
    stop_cycle_.fill(-1);
    stop_applied_.fill(false);
    stop_closed_.fill(false);
    stop_epoch_.fill(0);
    leave_pending_.fill(false);
    for (auto& epochs : error_epochs_) epochs.clear();
    ended_epoch_errors_.fill(0);
    head_expected_.fill(0);
    for (auto& pending : head_pending_) pending.clear();
    start_cycle_.fill(0);
    completions_seen_.fill(0);
    record_completions_.fill(0);
    bursts_issued_.fill(0);
    data_bursts_.fill(0);
    drop_pulses_.fill(0);
    error_pulses_.fill(0);
    sch_error_pulses_.fill(0);
    desc_pulses_.fill(0);
    record_pulses_.fill(0);
    for (auto& log : completion_log_) log.clear();
    error_writes_.clear();
    paused_ = false;
}

void DmaBench::global_reset(int cycles) {
    top_->rst_n = 0;
    in_reset_ = true;
    reset_cycle_ = cycle_;
    clear_state();
    for (int index = 0; index < cycles; ++index) step();
    top_->rst_n = 1;
    in_reset_ = false;
    out_of_reset_ = cycle_;
}

void DmaBench::run(int cycles) {
    for (int index = 0; index < cycles; ++index) step();
}

bool DmaBench::run_until(const std::function<bool()>& done, int limit, const char* what) {
    for (int index = 0; index < limit; ++index) {
        if (done()) return true;
        step();
    }
    result_.fail("time-out after %d cycles waiting for %s", limit, what);
    std::printf("  awvalid %d wvalid %d arvalid %d bready %d rready %d, %d writes and %d reads outstanding, idle 0x%x\n",
                top_->m_axi_awvalid, top_->m_axi_wvalid, top_->m_axi_arvalid, top_->m_axi_bready,
                top_->m_axi_rready, writes_outstanding_, reads_outstanding_[0] + reads_outstanding_[1] +
                reads_outstanding_[2] + reads_outstanding_[3], unsigned(top_->dma_sch_idle));
    for (int lane = 0; lane < kLanes; ++lane) {
        if (!host_[lane].enabled) continue;
        std::printf("  %s, rtl drops %" PRIu64 " completions %" PRIu64 "\n", model.describe(lane).c_str(),
                    drop_pulses_[lane], completions_seen_[lane]);
        const std::optional<tkd::DmaWrite> next = model.next_write(lane);
        if (next) std::printf("    next write 0x%" PRIx64 " of %zu beats\n", next->addr, next->beats.size());
        for (const auto& entry : host_[lane].descriptors) {
            if (entry.first >= host_[lane].completed && entry.first < host_[lane].completed + 4) {
                std::printf("    descriptor %" PRIu64 " 0x%" PRIx64 " len %u\n", entry.first, entry.second.addr,
                            entry.second.len);
            }
        }
    }
    return false;
}

int DmaBench::outstanding_writes(int lane) const {
    int count = 0;
    for (const WriteRecord& write : writes_) count += write.lane == lane && !write.responded;
    return count;
}

bool DmaBench::stream_idle() const {
    if (group_lane_ >= 0) return false;
    for (const LaneStream& stream : stream_) {
        if (!stream.items.empty()) return false;
    }
    return true;
}

bool DmaBench::drain(int limit) {
    auto settled = [this]() {
        if (!stream_idle()) return false;
        if (writes_outstanding_ != 0 || !aw_waiting_.empty()) return false;
        for (int lane = 0; lane < kLanes; ++lane) {
            if (reads_outstanding_[lane] != 0) return false;
            if (model.completion_pending(lane) || model.next_write(lane)) return false;
            if (host_[lane].enabled && !host_[lane].stalled && model.holds_output(lane)) return false;
            if (stop_applied_[lane] && !stop_closed_[lane]) return false;
        }
        return true;
    };
    if (!run_until(settled, limit, "the lanes to drain")) return false;
    run(8);
    return true;
}

// software and tkd_reg side

void DmaBench::ring_enable(int lane, int log2_size, int weight) {
    LaneHost& host = host_[lane];
    host.enabled = true;
    host.log2_size = log2_size;
    host.weight = weight;
    host.posted = 0;
    host.completed = 0;
    host.fetch_next = 0;
    host.refetch_allowed = false;
    host.descriptors.clear();
    start_pulse_[lane] = true;
    start_cycle_[lane] = cycle_;
    head_expected_[lane] = 0;
    head_pending_[lane].clear();
    model.ring_enable(lane, host.base, log2_size);
}

void DmaBench::host_post() {
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneHost& host = host_[lane];
        if (!host.enabled || host.stalled || start_pulse_[lane]) continue;
        const uint64_t size = uint64_t(1) << host.log2_size;
        const uint64_t limit = std::min<uint64_t>(size - 1, uint64_t(host.keep_posted));
        if (host.posted - host.completed >= limit) continue;

        tkd::DmaDescriptor descriptor;
        const uint32_t span = (host.len_max - host.len_min) / 16;
        descriptor.len = host.len_min + 16 * uint32_t(rng() % (span + 1));

        if (!host.straddle && (host.next_buffer % kPage) + descriptor.len > kPage) {
            host.next_buffer = (host.next_buffer | (kPage - 1)) + 1;
        }

        // some buffers are placed to straddle a 4 KB page
        if (host.page_aligned) {
            host.next_buffer = (host.next_buffer + 0xFFF) & ~uint64_t(0xFFF);
        } else if (host.straddle && rng() % 4 == 0) {
            const uint64_t page_end = (host.next_buffer | 0xFFF) + 1;
            host.next_buffer = std::max(host.next_buffer, page_end - 16 * (1 + rng() % 20));
        }
        descriptor.addr = host.next_buffer;
        host.next_buffer += descriptor.len + 16 * (rng() % 4);

        DmaBeat beat;
        tkd::dma_pack_descriptor(descriptor, beat);
        memory_[(host.base + 16 * (host.posted % size)) >> 4] = beat;
        host.descriptors[host.posted] = descriptor;
        model.post_descriptor(lane, descriptor);
        ++host.posted;
    }
}

void DmaBench::drive_ring_ports() {
    for (int lane = 0; lane < kLanes; ++lane) {
        const LaneHost& host = host_[lane];

        // posted count by age in cycles, index 0 is this cycle
        auto& history = tail_history_[lane];
        std::copy_backward(history.begin(), history.end() - 1, history.end());
        history[0] = start_pulse_[lane] ? 0 : host.posted;
        const uint64_t size = uint64_t(1) << host.log2_size;
        field_set(top_->reg_dma_ring_base, lane * kBaseW, kBaseW, host.base);
        field_set(top_->reg_dma_ring_log2_size, lane * kLog2W, kLog2W, uint64_t(host.log2_size));
        field_set(top_->reg_dma_ring_enable, lane, 1, host.enabled);
        field_set(top_->reg_dma_ring_start, lane, 1, start_pulse_[lane]);
        field_set(top_->reg_dma_ring_tail, lane * kIndexW, kIndexW, start_pulse_[lane] ? 0 : host.posted % size);
        field_set(top_->reg_dma_ring_weight, lane * kWeightW, kWeightW, uint64_t(host.weight));
        field_set(top_->reg_dma_lane_reset, lane, 1, lane_reset_[lane]);
        field_set(top_->sch_dma_epoch, lane * kEpochW, kEpochW, uint64_t(epoch_[lane]));
    }
}

// tkd_llr and tkd_sch side

void DmaBench::queue_burst(int lane, const BurstPlan& plan) {
    LaneStream& stream = stream_[lane];
    const int cls = plan.acquisition ? 0 : plan.cls;

    StreamItem fields_item;
    fields_item.kind = StreamItem::kFields;
    fields_item.epoch = stream.epoch;
    tkd::DmaFields& fields = fields_item.fields;
    fields.lane = lane;
    fields.epoch = stream.epoch;
    fields.burst = stream.burst;
    fields.token = !plan.tokenless;
    fields.timestamp = stream.timestamp;
    fields.first_seq = stream.sample;
    fields.sample_count = uint32_t(plan.symbols * 2 + rng() % 64);
    fields.rate = uint32_t(rng());
    fields.offset = uint32_t(rng());
    fields.cls = cls;
    fields.dcode = int(rng() % 7);
    fields.acquisition = plan.acquisition || plan.tokenless;
    fields.reject = rng() % 8 == 0;
    fields.error = rng() % 16 == 0;
    stream.timestamp += uint64_t(fields.sample_count) * (4ull << fields.dcode);
    stream.sample += fields.sample_count;
    ++stream.burst;

    if (plan.tokenless) {
        stream.items.push_back(fields_item);
        return;
    }

    StreamItem record;
    record.kind = StreamItem::kRecord;
    record.epoch = stream.epoch;
    tkd::DmaToken& token = record.token;
    token.burst = fields.burst;
    token.first = stream.symbol;
    token.count = uint32_t(plan.symbols);
    token.snr = uint16_t(rng());
    token.cls = cls;
    token.flags = int(rng() % 16) & ~1;
    if (plan.acquisition) token.flags |= 1;
    stream.symbol += uint32_t(plan.symbols);

    std::vector<StreamItem> groups;
    const int bps = bits_per_symbol(cls);
    if (!plan.acquisition && bps > 0 && plan.symbols > 0) {
        const int llrs = plan.symbols * bps;
        const int group_count = (llrs + 63) / 64;
        token.pad = group_count * 64 - llrs;
        for (int group = 0; group < group_count; ++group) {
            StreamItem item;
            item.kind = StreamItem::kGroup;
            item.epoch = stream.epoch;
            uint8_t word[48] = {};
            for (int k = 0; k < 64; ++k) {
                const int index = group * 64 + k;
                const int llr = index < llrs ? int(rng() % 63) - 31 : 0;
                for (int bit = 0; bit < 6; ++bit) {
                    const int position = 6 * k + bit;
                    if ((uint32_t(llr) >> bit) & 1u) word[position / 8] |= uint8_t(1u << (position % 8));
                }
            }
            for (int beat = 0; beat < 3; ++beat) std::copy(word + 16 * beat, word + 16 * beat + 16, item.beats[beat].begin());
            groups.push_back(item);
        }
    }

    if (plan.fields_first) stream.items.push_back(fields_item);
    for (const StreamItem& item : groups) stream.items.push_back(item);
    stream.items.push_back(record);
    if (!plan.fields_first) stream.items.push_back(fields_item);
}

void DmaBench::queue_random_bursts(int lane, int count, int max_symbols) {
    for (int index = 0; index < count; ++index) {
        BurstPlan plan;
        plan.cls = 1 + int(rng() % 7);
        plan.symbols = 1 + int(rng() % uint64_t(max_symbols));
        plan.acquisition = rng() % 10 == 0;
        plan.fields_first = rng() % 2 == 0;
        queue_burst(lane, plan);
    }
}

void DmaBench::advance_epoch(int lane) {
    epoch_[lane] = (epoch_[lane] + 1) & 15;
    LaneStream& stream = stream_[lane];
    stream.epoch_cycle = cycle_;
    stream.epoch = epoch_[lane];
    stream.burst = 0;
    stream.symbol = 0;
    model.set_epoch(lane, epoch_[lane]);

    // an error stop ends once tkd_sch has moved the lane to a new epoch and the lane is idle
    if (!lane_reset_[lane] && stop_cycle_[lane] >= 0) {
        leave_pending_[lane] = true;
        try_leave_stop(lane);
    }
}

void DmaBench::try_leave_stop(int lane) {
    if (!leave_pending_[lane] || !stop_applied_[lane] || !stop_closed_[lane] || outstanding_writes(lane) != 0 ||
        reads_outstanding_[lane] != 0 || model.completion_pending(lane)) {
        return;
    }
    leave_pending_[lane] = false;
    model.leave_stop(lane);
    stop_cycle_[lane] = -1;
    stop_applied_[lane] = false;
    stop_closed_[lane] = false;
    host_[lane].refetch_allowed = true;
}

// The expected epoch of an error pulse. An error of an ended epoch is reported but does not stop the lane.
void DmaBench::note_error(int lane, int epoch) {
    error_epochs_[lane].push_back(epoch);
    if (!model.error_stops(lane, epoch)) {
        ++ended_epoch_errors_[lane];
        return;
    }
    if (stop_cycle_[lane] < 0) {
        stop_cycle_[lane] = int64_t(cycle_);
        stop_epoch_[lane] = epoch;
    }
}

void DmaBench::queue_epoch_advance(int lane) {
    LaneStream& stream = stream_[lane];
    stream.epoch = (stream.epoch + 1) & 15;
    stream.burst = 0;
    stream.symbol = 0;
    StreamItem item;
    item.kind = StreamItem::kEpoch;
    item.epoch = stream.epoch;
    stream.items.push_back(item);
}

void DmaBench::send_beat_now(int lane) { forced_lane_ = lane; }

bool DmaBench::item_ready(int lane, const StreamItem& item) const {
    // the demodulator pipeline keeps new-epoch beats some cycles behind the epoch change
    if (cycle_ < stream_[lane].epoch_cycle + uint64_t(stream_[lane].epoch_gap)) return false;
    if (item.kind == StreamItem::kRecord && !stream_[lane].token_bucket.allows()) return false;
    if (!stream_[lane].throttle) return true;
    switch (item.kind) {
        case StreamItem::kGroup:
            return model.fifo_held(lane) + tkd::kDmaGroupBeats <= tkd::kDmaFifoBeats;
        case StreamItem::kRecord:
            return stream_[lane].token_bucket.allows() && model.store_used(lane) <= tkd::kDmaStoreEntries - 2 &&
                   cycle_ >= stream_[lane].last_record + uint64_t(stream_[lane].record_gap);
        default:
            return true;
    }
}

void DmaBench::drive_stream(bool& beat_valid, bool& fields_valid) {
    beat_valid = false;
    fields_valid = false;
    for (int word = 0; word < 5; ++word) top_->llr_dma_beat[word] = 0;

    // tkd_sch moves the lane to a new epoch once the burst before has gone
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneStream& stream = stream_[lane];
        if (stream.items.empty() || stream.items.front().kind != StreamItem::kEpoch || group_lane_ == lane) continue;
        epoch_[lane] = stream.items.front().epoch;
        stream.epoch_cycle = cycle_;
        model.set_epoch(lane, epoch_[lane]);
        if (trace_) std::printf("  [%" PRIu64 "] epoch lane %d now %d\n", cycle_, lane, epoch_[lane]);
        stream.items.pop_front();
    }

    // record fields on their own bus, one set per cycle
    for (int word = 0; word < 8; ++word) top_->sch_dma_rec[word] = 0;
    int fields_lane = -1;
    int start = int(rng() % kLanes);
    if (forced_lane_ >= 0 && !stream_[forced_lane_].items.empty() &&
        stream_[forced_lane_].items.front().kind == StreamItem::kFields) {
        start = forced_lane_;
    }
    for (int offset = 0; offset < kLanes; ++offset) {
        const int lane = (start + offset) % kLanes;
        LaneStream& stream = stream_[lane];
        if (stream.items.empty() || stream.items.front().kind != StreamItem::kFields) continue;
        if (group_lane_ == lane || !stream.fields_bucket.allows()) continue;
        const tkd::DmaFields fields = stream.items.front().fields;
        stream.items.pop_front();
        field_set(top_->sch_dma_rec, kDrTimeLsb, 64, fields.timestamp);
        field_set(top_->sch_dma_rec, kDrFirstSeqLsb, 32, fields.first_seq);
        field_set(top_->sch_dma_rec, kDrSamplesLsb, 32, fields.sample_count);
        field_set(top_->sch_dma_rec, kDrRateLsb, 32, fields.rate);
        field_set(top_->sch_dma_rec, kDrOffsetLsb, 32, fields.offset);
        field_set(top_->sch_dma_rec, kDrBurstLsb, 16, fields.burst);
        field_set(top_->sch_dma_rec, kDrClsLsb, 4, uint64_t(fields.cls));
        field_set(top_->sch_dma_rec, kDrDcodeLsb, 3, uint64_t(fields.dcode));
        field_set(top_->sch_dma_rec, kDrLaneLsb, 3, uint64_t(fields.lane));
        field_set(top_->sch_dma_rec, kDrEpochLsb, 4, uint64_t(fields.epoch));
        field_set(top_->sch_dma_rec, kDrToken, 1, fields.token);
        field_set(top_->sch_dma_rec, kDrAcq, 1, fields.acquisition);
        field_set(top_->sch_dma_rec, kDrReject, 1, fields.reject);
        field_set(top_->sch_dma_rec, kDrError, 1, fields.error);
        model.fields(fields);
        if (trace_) {
            std::printf("  [%" PRIu64 "] fields lane %d burst %u token %d ts 0x%" PRIx64 "\n", cycle_, lane, fields.burst,
                        fields.token, fields.timestamp);
        }
        fields_valid = true;
        fields_lane = lane;
        break;
    }
    int send_lane = -1;
    int send_beat = 0;
    const DmaBeat* send_data = nullptr;
    const tkd::DmaToken* send_token = nullptr;
    StreamItem popped;

    if (group_lane_ >= 0) {
        send_lane = group_lane_;
        send_beat = group_beat_;
        send_data = &group_beats_[group_beat_];
        if (++group_beat_ == 3) group_lane_ = -1;
    } else {
        int start = int(rng() % kLanes);
        if (forced_lane_ >= 0) start = forced_lane_;
        for (int offset = 0; offset < kLanes && send_lane < 0; ++offset) {
            const int lane = (start + offset) % kLanes;
            LaneStream& stream = stream_[lane];
            if (stream.items.empty() || stream.items.front().kind == StreamItem::kFields ||
                stream.items.front().kind == StreamItem::kEpoch) {
                continue;
            }
            if (forced_lane_ < 0 && (paused_ || rng() % 100 < 15)) continue;
            if (!item_ready(lane, stream.items.front())) continue;
            popped = stream.items.front();
            stream.items.pop_front();
            send_lane = lane;
            if (popped.kind == StreamItem::kGroup) {
                group_beats_ = popped.beats;
                group_lane_ = lane;
                group_beat_ = 1;
                send_data = &group_beats_[0];
            } else {
                send_token = &popped.token;
                stream.last_record = cycle_;
            }
        }
    }
    if (forced_lane_ >= 0 && send_lane != forced_lane_) result_.fail("forced beat of lane %d was not sent", forced_lane_);
    forced_lane_ = -1;

    if (send_lane >= 0) {
        beat_valid = true;
        if (send_data && send_beat == 0) group_epoch_ = popped.epoch;
        const int epoch = send_token ? popped.epoch : group_epoch_;
        field_set(top_->llr_dma_beat, kLbLaneLsb, 3, uint64_t(send_lane));
        field_set(top_->llr_dma_beat, kLbEpochLsb, 4, uint64_t(epoch));
        if (send_data) {
            bytes_set(top_->llr_dma_beat, 0, send_data->data(), 16);
            field_set(top_->llr_dma_beat, kLbBeatLsb, 2, uint64_t(send_beat));
            field_set(top_->llr_dma_beat, kLbKindLsb, 1, 0);
            const bool taken = model.data_beat(send_lane, epoch, send_beat, *send_data);
            if (trace_) sent_beats_[*send_data] = cycle_;
            if (trace_ && send_beat == 0) {
                std::printf("  [%" PRIu64 "] group lane %d epoch %d taken %d\n", cycle_, send_lane, epoch, taken);
            }
        } else {
            const tkd::DmaToken& token = *send_token;
            field_set(top_->llr_dma_beat, kRtBurstLsb, 16, token.burst);
            field_set(top_->llr_dma_beat, kRtFirstLsb, 32, token.first);
            field_set(top_->llr_dma_beat, kRtCountLsb, 32, token.count);
            field_set(top_->llr_dma_beat, kRtSnrLsb, 16, token.snr);
            field_set(top_->llr_dma_beat, kRtClsLsb, 4, uint64_t(token.cls));
            field_set(top_->llr_dma_beat, kRtPadLsb, 6, uint64_t(token.pad));
            field_set(top_->llr_dma_beat, kRtFlagLsb, 4, uint64_t(token.flags));
            field_set(top_->llr_dma_beat, kLbKindLsb, 1, 1);
            const bool taken = model.record_beat(send_lane, epoch, token);
            if (trace_) {
                std::printf("  [%" PRIu64 "] token lane %d burst %u first %u count %u taken %d\n", cycle_, send_lane,
                            token.burst, token.first, token.count, taken);
            }
        }
    }

    top_->llr_dma_valid = beat_valid;
    top_->sch_dma_rec_valid = fields_valid;
    for (int lane = 0; lane < kLanes; ++lane) {
        stream_[lane].fields_bucket.step(lane == fields_lane);
        stream_[lane].token_bucket.step(send_token != nullptr && lane == send_lane);
    }
}

// errors and lane reset

void DmaBench::inject_error(int lane, ErrorTarget target, int nth, int resp) {
    error_target_[lane] = target;
    error_lane_nth_[lane] = seen_by_target_[lane][int(target)] + nth;
    error_lane_resp_[lane] = resp;
}

int DmaBench::response_for(int lane, ErrorTarget target) {
    if (++seen_by_target_[lane][int(target)] != error_lane_nth_[lane] || error_target_[lane] != target) return kRespOkay;
    error_lane_nth_[lane] = -1;
    return error_lane_resp_[lane];
}

bool DmaBench::write_failed(uint64_t addr, uint32_t bytes) const {
    for (uint64_t failed : error_writes_) {
        if (in_range(failed, addr, bytes)) return true;
    }
    return false;
}

void DmaBench::lane_reset(int lane, bool level) {
    if (level && !lane_reset_[lane]) {
        lane_reset_[lane] = true;
        stop_cycle_[lane] = int64_t(cycle_);
        leave_pending_[lane] = false;
        advance_epoch(lane);
        stop_epoch_[lane] = epoch_[lane];
        stream_[lane].items.clear();
    } else if (!level && lane_reset_[lane]) {
        lane_reset_[lane] = false;
        leave_pending_[lane] = false;
        model.leave_stop(lane);
        stop_cycle_[lane] = -1;
        stop_applied_[lane] = false;
        stop_closed_[lane] = false;
        host_[lane].refetch_allowed = true;
    }
}

bool DmaBench::lane_idle(int lane) const { return field_get(top_->dma_sch_idle, lane, 1); }

// memory side

DmaBeat DmaBench::read_memory(uint64_t addr) const {
    const auto found = memory_.find(addr >> 4);
    if (found == memory_.end()) {
        DmaBeat zero{};
        return zero;
    }
    return found->second;
}

uint64_t DmaBench::memory_field(uint64_t addr, int lsb, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        const DmaBeat beat = read_memory(addr + 16 * uint64_t(index / 128));
        value |= uint64_t((beat[(index % 128) / 8] >> (index % 8)) & 1u) << bit;
    }
    return value;
}

void DmaBench::drive_memory() {
    top_->m_axi_awready = in_reset_ ? 0 : int(rng() % 100) < memory.awready_percent;
    top_->m_axi_wready = in_reset_ ? 0 : int(rng() % 100) < memory.wready_percent;
    top_->m_axi_arready = in_reset_ ? 0 : int(rng() % 100) < memory.arready_percent;

    // responses of different ids leave in random order, one id in issue order
    if (!b_id_) {
        std::vector<int> ready;
        for (int id = 0; id < 16; ++id) {
            if (!b_queue_[id].empty() && b_queue_[id].front().ready <= cycle_) ready.push_back(id);
        }
        if (!ready.empty()) b_id_ = ready[rng() % ready.size()];
    }
    top_->m_axi_bvalid = b_id_.has_value();
    top_->m_axi_bid = b_id_ ? *b_id_ : int(rng() % 16);
    top_->m_axi_bresp = b_id_ ? b_queue_[*b_id_].front().resp : int(rng() % 4);

    if (!r_id_) {
        std::vector<int> ready;
        for (int id = 0; id < 16; ++id) {
            if (!r_queue_[id].empty() && r_queue_[id].front().ready <= cycle_) ready.push_back(id);
        }
        if (!ready.empty()) r_id_ = ready[rng() % ready.size()];
    }
    bool rvalid = false;
    if (r_id_) {
        if (r_gap_ > 0) {
            --r_gap_;
        } else {
            rvalid = true;
        }
    }
    top_->m_axi_rvalid = rvalid;
    if (rvalid) {
        const RPending& read = r_queue_[*r_id_].front();
        const DmaBeat beat = read_memory(read.addr + 16 * uint64_t(read.beat));
        bytes_set(top_->m_axi_rdata, 0, beat.data(), 16);
        top_->m_axi_rid = *r_id_;
        top_->m_axi_rresp = read.resp;
        top_->m_axi_rlast = read.beat == read.len;
    } else {
        for (int word = 0; word < 4; ++word) top_->m_axi_rdata[word] = uint32_t(rng());
        top_->m_axi_rid = int(rng() % 16);
        top_->m_axi_rresp = int(rng() % 4);
        top_->m_axi_rlast = rng() % 2;
    }
}

void DmaBench::on_aw(const AwEntry& aw) {
    const int lane = aw.id;
    if (lane >= kLanes) {
        result_.fail("awid %d is not a lane", aw.id);
        return;
    }
    result_.count_check();
    if (aw.addr % 16 != 0) result_.fail("awaddr 0x%" PRIx64 " not 16-byte aligned", aw.addr);
    if (aw.len > 15) result_.fail("awlen %d above 15", aw.len);
    if ((aw.addr % 4096) + uint64_t(aw.len + 1) * 16 > 4096) {
        result_.fail("write 0x%" PRIx64 " len %d crosses 4 KB", aw.addr, aw.len + 1);
    }

    const LaneHost& host = host_[lane];
    const bool completion = host.enabled && in_range(aw.addr, host.base, uint64_t(16) << host.log2_size);
    if (!completion && stop_cycle_[lane] >= 0 && int64_t(aw.valid_cycle) > stop_cycle_[lane] + kStopGrace) {
        result_.fail("lane %d issued a write burst at 0x%" PRIx64 " after it stopped", lane, aw.addr);
    }
    if (completion) {
        if (aw.len != 0) result_.fail("completion of lane %d has %d beats", lane, aw.len + 1);
        const uint64_t size = uint64_t(1) << host.log2_size;
        const uint64_t index = (aw.addr - host.base) / 16;
        for (const auto& entry : host.descriptors) {
            if (entry.first < host.completed || entry.first % size != index) continue;
            const tkd::DmaDescriptor& descriptor = entry.second;
            for (const WriteRecord& write : writes_) {
                if (write.lane != lane || write.responded || write.kind == DmaWriteKind::kCompletion) continue;
                if (in_range(write.addr, descriptor.addr, descriptor.len)) {
                    result_.fail("lane %d completion of index %" PRIu64 " issued before the write at 0x%" PRIx64
                                 " was answered",
                                 lane, index, write.addr);
                }
            }
            result_.count_check();
            break;
        }
    }

    WriteRecord record;
    record.lane = lane;
    record.addr = aw.addr;
    record.beats = aw.len + 1;
    record.valid_cycle = aw.valid_cycle;
    record.kind = completion ? DmaWriteKind::kCompletion : DmaWriteKind::kData;
    writes_.push_back(record);
    ++writes_outstanding_;
    peak_outstanding_ = std::max(peak_outstanding_, writes_outstanding_);
    if (writes_outstanding_ > kMaxOutstanding) {
        result_.fail("%d write bursts outstanding", writes_outstanding_);
    }
    ++bursts_issued_[lane];
}

void DmaBench::finish_write(const AwEntry& aw, const std::vector<DmaBeat>& beats) {
    const int lane = aw.id;
    if (trace_) std::printf("  [%" PRIu64 "] write lane %d 0x%" PRIx64 " beats %zu\n", cycle_, lane, aw.addr, beats.size());
    if (lane >= kLanes) return;
    WriteRecord& record = writes_[aw.write_index];
    int resp = kRespOkay;

    if (record.kind == DmaWriteKind::kCompletion) {
        const tkd::DmaCompletionWord word = tkd::dma_unpack_completion(beats[0]);
        const LaneHost& host = host_[lane];
        const uint32_t index = uint32_t((aw.addr - host.base) / 16);
        const std::optional<tkd::DmaCompletion> expected = model.pop_completion(lane);
        result_.count_check();
        if (!expected) {
            result_.fail("lane %d unexpected completion at index %u (bytes %u error %d record %d last %d)", lane, index,
                         word.bytes, word.error, word.record, word.last);
        } else {
            // a buffer into which a write was answered with SLVERR or DECERR is completed with ERROR
            tkd::DmaCompletion want = *expected;
            want.error = want.error || write_failed(want.addr, want.bytes);
            record.epoch = want.epoch;
            bool same = index == want.index && word.addr == want.addr && word.done && word.error == want.error &&
                        word.bytes == want.bytes && word.seq == want.seq && word.burst == want.burst;
            if (!want.error) {
                same = same && word.record == want.record;
                same = same && word.truncated == want.truncated;
                if (want.record) {
                    same = same && !word.last;
                } else {
                    same = same && word.last == want.last;
                }
            } else {
                same = same && word.record == want.record && !word.last && !word.truncated;
            }
            if (!same) {
                result_.fail("lane %d completion: index %u addr 0x%" PRIx64 " done %d rec %d last %d err %d trunc %d "
                             "burst %u bytes %u seq %u, expected index %u addr 0x%" PRIx64
                             " rec %d last %d err %d trunc %d burst %u bytes %u seq %u",
                             lane, index, word.addr, word.done, word.record, word.last, word.error, word.truncated,
                             word.burst, word.bytes, word.seq, want.index, want.addr, want.record, want.last,
                             want.error, want.truncated, want.burst, want.bytes, want.seq);
            }

            // the buffer's writes were all answered, so memory already holds those answered OKAY
            if (!want.error) {
                result_.count_check();
                for (size_t byte = 0; byte < want.content.size(); byte += 16) {
                    const DmaBeat stored = read_memory(want.addr + byte);
                    if (!std::equal(stored.begin(), stored.end(), want.content.begin() + long(byte))) {
                        result_.fail("lane %d buffer 0x%" PRIx64 " differs from the model at byte %zu", lane,
                                     want.addr, byte);
                        break;
                    }
                }
            }
        }
        completion_log_[lane].push_back(word);
        resp = response_for(lane, ErrorTarget::kCompletion);
    } else {
        const std::optional<tkd::DmaWrite> expected = model.next_write(lane);
        result_.count_check();
        if (!expected) {
            result_.fail("lane %d unexpected write 0x%" PRIx64 " of %zu beats (%s)", lane, aw.addr, beats.size(),
                         model.describe(lane).c_str());
        } else if (expected->addr != aw.addr || expected->beats.size() != beats.size() || expected->beats != beats) {
            if (expected->kind == DmaWriteKind::kRecord && expected->beats.size() == beats.size()) {
                report_record_difference(lane, expected->beats, beats);
            }
            size_t same_beats = 0;
            while (same_beats < beats.size() && same_beats < expected->beats.size() &&
                   beats[same_beats] == expected->beats[same_beats]) {
                ++same_beats;
            }
            if (expected->addr == aw.addr) std::printf("  lane %d: the first %zu beats match\n", lane, same_beats);
            if (trace_) {
                for (const DmaBeat& beat : beats) {
                    const auto found = sent_beats_.find(beat);
                    if (found == sent_beats_.end()) {
                        std::printf("    beat never sent\n");
                    } else {
                        std::printf("    beat sent in cycle %" PRIu64 "\n", found->second);
                    }
                }
            }
            result_.fail("lane %d write 0x%" PRIx64 " of %zu beats, expected %s at 0x%" PRIx64 " of %zu beats%s (%s)",
                         lane, aw.addr, beats.size(), expected->kind == DmaWriteKind::kRecord ? "record" : "data",
                         expected->addr, expected->beats.size(),
                         expected->addr == aw.addr && expected->beats.size() == beats.size() ? ", data differs" : "",
                         model.describe(lane).c_str());
        } else {
            record.kind = expected->kind;
            record.epoch = expected->epoch;
            record.ends_record = model.take_write(lane);

            // the entry is free once the record's last W beat is taken
            if (record.ends_record) model.record_done(lane);
            if (expected->kind == DmaWriteKind::kData) {
                model.beats_sent(lane, int(beats.size()));
                ++data_bursts_[lane];
                resp = response_for(lane, ErrorTarget::kData);
                bool fills = false;
                for (const auto& entry : host_[lane].descriptors) {
                    const tkd::DmaDescriptor& descriptor = entry.second;
                    fills |= entry.first >= host_[lane].completed &&
                             aw.addr + uint64_t(tkd::kDmaBeatBytes) * beats.size() == descriptor.addr + descriptor.len;
                }
                if (fills && model.fifo_held(lane) > 0) {
                    const int fill_resp = response_for(lane, ErrorTarget::kFill);
                    if (fill_resp != kRespOkay) resp = fill_resp;
                }
            } else if (record.ends_record) {
                resp = response_for(lane, ErrorTarget::kRecord);
            }
        }
    }

    BPending pending;
    const int spread = std::max(1, memory.b_delay_max - memory.b_delay_min + 1);
    pending.ready = cycle_ + uint64_t(memory.b_delay_min) + rng() % uint64_t(spread);
    if (record.kind == DmaWriteKind::kData) pending.ready += uint64_t(memory.data_b_delay_extra);
    pending.resp = resp;
    pending.write_index = aw.write_index;
    pending.beats = beats;
    pending.addr = aw.addr;
    b_queue_[lane].push_back(pending);
}

void DmaBench::report_record_difference(int lane, const std::vector<DmaBeat>& want,
                                        const std::vector<DmaBeat>& seen) {
    struct Field {
        const char* name;
        int lsb;
        int width;
    };
    static const Field fields[] = {
        {"TIMESTAMP", 0, 64}, {"FIRST_SEQ", 64, 32}, {"SAMPLE_COUNT", 96, 32}, {"FIRST_SYMBOL", 128, 32},
        {"SYMBOL_COUNT", 160, 32}, {"FIRST_DROP", 192, 32}, {"DROP_COUNT", 224, 32}, {"RATE", 256, 32},
        {"OFFSET", 288, 32}, {"SNR", 320, 16}, {"BURST", 336, 16}, {"BURST_COUNT", 352, 8},
        {"SNR_LOW", 360, 1}, {"RECLASS", 361, 1}, {"SHORT", 362, 1}, {"bit 363", 363, 1},
        {"EPOCH", 364, 4}, {"CLASS", 368, 4}, {"LANE", 372, 3}, {"bit 375", 375, 1},
        {"TRUNCATED", 376, 1}, {"ERROR", 377, 1}, {"ACQUISITION", 378, 1}, {"REJECT", 379, 1},
        {"MERGED", 380, 1}, {"DCODE", 381, 3}};
    uint8_t want_bytes[48] = {};
    uint8_t seen_bytes[48] = {};
    for (size_t beat = 0; beat < want.size() && beat < 3; ++beat) {
        std::copy(want[beat].begin(), want[beat].end(), want_bytes + 16 * beat);
        std::copy(seen[beat].begin(), seen[beat].end(), seen_bytes + 16 * beat);
    }
    auto get = [](const uint8_t* bytes, int lsb, int width) {
        uint64_t value = 0;
        for (int bit = 0; bit < width; ++bit) value |= uint64_t((bytes[(lsb + bit) / 8] >> ((lsb + bit) % 8)) & 1) << bit;
        return value;
    };
    for (const Field& field : fields) {
        const uint64_t a = get(want_bytes, field.lsb, field.width);
        const uint64_t b = get(seen_bytes, field.lsb, field.width);
        if (a != b) {
            std::printf("  lane %d record %s 0x%" PRIx64 ", expected 0x%" PRIx64 "\n", lane, field.name, b, a);
        }
    }
}

void DmaBench::assemble_writes() {
    while (!aw_waiting_.empty() && int(w_waiting_.size()) >= aw_waiting_.front().len + 1) {
        const AwEntry aw = aw_waiting_.front();
        aw_waiting_.pop_front();
        std::vector<DmaBeat> beats;
        for (int beat = 0; beat <= aw.len; ++beat) {
            const bool last = w_waiting_.front().second;
            if (last != (beat == aw.len)) {
                result_.fail("wlast %d on beat %d of a %d-beat burst", last, beat, aw.len + 1);
            }
            beats.push_back(w_waiting_.front().first);
            w_waiting_.pop_front();
        }
        finish_write(aw, beats);
    }
}

void DmaBench::on_b(const BPending& b, int id) {
    if (trace_) std::printf("  [%" PRIu64 "] b id %d resp %d 0x%" PRIx64 "\n", cycle_, id, b.resp, b.addr);
    WriteRecord& write = writes_[b.write_index];
    write.responded = true;
    --writes_outstanding_;
    if (b.resp != kRespOkay) error_writes_.push_back(b.addr);
    if (b.resp != kRespOkay && id < kLanes && write.kind != DmaWriteKind::kCompletion) model.write_error(id, b.addr);
    if (b.resp == kRespOkay) {
        for (size_t beat = 0; beat < b.beats.size(); ++beat) memory_[(b.addr >> 4) + beat] = b.beats[beat];
    }
    if (id >= kLanes) return;
    if (write.kind == DmaWriteKind::kCompletion) {
        ++host_[id].completed;
        ++completions_seen_[id];
        head_pending_[id].push_back(cycle_);
        const tkd::DmaCompletionWord word = tkd::dma_unpack_completion(b.beats[0]);
        if (word.record && !word.error) ++record_completions_[id];
    }
    if (b.resp != kRespOkay) note_error(id, write.epoch);
}

void DmaBench::on_ar(int id, uint64_t addr, int len) {
    if (trace_) std::printf("  [%" PRIu64 "] read id %d 0x%" PRIx64 " len %d\n", cycle_, id, addr, len + 1);
    result_.count_check();
    if (id >= kLanes) {
        result_.fail("arid %d is not a lane", id);
        return;
    }
    LaneHost& host = host_[id];
    const uint64_t size = uint64_t(1) << host.log2_size;
    const int count = len + 1;
    int total = 0;
    for (int lane = 0; lane < kLanes; ++lane) total += reads_outstanding_[lane];
    if (reads_outstanding_[id] != 0) result_.fail("lane %d has a second read outstanding", id);
    if (total >= kMaxOutstanding) result_.fail("more than 8 reads outstanding");
    if (count > 4) result_.fail("lane %d fetch of %d descriptors", id, count);
    if ((addr % 4096) + uint64_t(count) * 16 > 4096) result_.fail("fetch 0x%" PRIx64 " crosses 4 KB", addr);
    if (stop_cycle_[id] >= 0 && int64_t(ar_first_valid_) > stop_cycle_[id] + kStopGrace) {
        result_.fail("lane %d fetched descriptors while stopping", id);
    }

    uint64_t first = host.fetch_next;
    if (!host.enabled || !in_range(addr, host.base, size * 16) || addr % 16 != 0) {
        result_.fail("lane %d fetch at 0x%" PRIx64 " outside its ring", id, addr);
    } else {
        // after a stop the held descriptors were given back, so fetching starts again at the head
        const uint64_t index = (addr - host.base) / 16;
        const uint64_t expected = host.refetch_allowed ? host.completed : host.fetch_next;
        first = expected;
        host.refetch_allowed = false;
        if (index != expected % size) {
            result_.fail("lane %d fetch of index %" PRIu64 ", expected %" PRIu64, id, index, expected % size);
        }
        if (index + uint64_t(count) > size) result_.fail("lane %d fetch wraps the ring", id);
        const uint64_t age = std::min<uint64_t>(cycle_ - ar_first_valid_ + 1, kTailHistory - 1);
        if (first + uint64_t(count) > tail_history_[id][age]) {
            result_.fail("lane %d fetched index %" PRIu64 " beyond RING_TAIL", id, (first + count - 1) % size);
        }
    }
    ++reads_outstanding_[id];

    RPending read;
    const int spread = std::max(1, memory.r_delay_max - memory.r_delay_min + 1);
    read.ready = cycle_ + uint64_t(memory.r_delay_min) + rng() % uint64_t(spread);
    read.addr = addr;
    read.len = len;
    read.first = first;
    read.resp = response_for(id, ErrorTarget::kFetch);
    r_queue_[id].push_back(read);
}

void DmaBench::on_read_done(int id, const RPending& read, int resp) {
    if (trace_) std::printf("  [%" PRIu64 "] read done id %d resp %d\n", cycle_, id, resp);
    --reads_outstanding_[id];
    if (resp != kRespOkay) {
        // a read issued before a stop is answered within it and belongs to it
        note_error(id, stop_cycle_[id] >= 0 ? stop_epoch_[id] : epoch_[id]);
        return;
    }
    model.descriptors_fetched(id, read.first, read.len + 1);
    host_[id].fetch_next = read.first + uint64_t(read.len + 1);
}

void DmaBench::update_stops() {
    for (int lane = 0; lane < kLanes; ++lane) {
        if (stop_cycle_[lane] < 0) continue;
        if (!stop_applied_[lane]) {
            // a burst whose address is already presented is committed and still compared
            bool waiting = top_->m_axi_awvalid && top_->m_axi_awid == lane;
            for (const AwEntry& aw : aw_waiting_) waiting |= aw.id == lane;
            if (int64_t(cycle_) >= stop_cycle_[lane] + kStopGrace && !waiting) {
                model.stop(lane);
                stop_applied_[lane] = true;
            }
        }
        if (stop_applied_[lane] && !stop_closed_[lane] && outstanding_writes(lane) == 0 &&
            reads_outstanding_[lane] == 0 && !model.completion_pending(lane)) {
            model.close_stopped(lane);
            stop_closed_[lane] = true;
        }
        try_leave_stop(lane);
    }
}

// per-cycle checks of the outputs

void DmaBench::check_outputs() {
    if (in_reset_ && cycle_ > reset_cycle_) {
        if (top_->m_axi_awvalid || top_->m_axi_wvalid || top_->m_axi_arvalid || top_->m_axi_bready ||
            top_->m_axi_rready) {
            result_.fail("AXI valid or ready output high in reset");
        }
    }
    if (in_reset_) return;
    result_.count_check();
    if (cycle_ > out_of_reset_ + 2 && (!top_->m_axi_bready || !top_->m_axi_rready)) {
        result_.fail("bready %d rready %d low out of reset", top_->m_axi_bready, top_->m_axi_rready);
    }

    const uint64_t aw_now[4] = {top_->m_axi_awid, top_->m_axi_awaddr, top_->m_axi_awlen, 0};
    if (aw_hold_ && (!top_->m_axi_awvalid || !std::equal(aw_now, aw_now + 3, aw_prev_))) {
        result_.fail("AW changed before its handshake");
    }
    if (top_->m_axi_awvalid) {
        if (top_->m_axi_awsize != 4 || top_->m_axi_awburst != 1 || top_->m_axi_awcache != 2 ||
            top_->m_axi_awprot != 0) {
            result_.fail("AW size %d burst %d cache %d prot %d", top_->m_axi_awsize, top_->m_axi_awburst,
                         top_->m_axi_awcache, top_->m_axi_awprot);
        }
        if (!aw_was_valid_) aw_first_valid_ = cycle_;
    }
    std::copy(aw_now, aw_now + 4, aw_prev_);

    const uint64_t ar_now[4] = {top_->m_axi_arid, top_->m_axi_araddr, top_->m_axi_arlen, 0};
    if (ar_hold_ && (!top_->m_axi_arvalid || !std::equal(ar_now, ar_now + 3, ar_prev_))) {
        result_.fail("AR changed before its handshake");
    }
    if (top_->m_axi_arvalid && (top_->m_axi_arsize != 4 || top_->m_axi_arburst != 1 || top_->m_axi_arcache != 2 ||
                                top_->m_axi_arprot != 0 || top_->m_axi_arlen > 3)) {
        result_.fail("AR size %d burst %d cache %d prot %d len %d", top_->m_axi_arsize, top_->m_axi_arburst,
                     top_->m_axi_arcache, top_->m_axi_arprot, top_->m_axi_arlen);
    }
    if (top_->m_axi_arvalid && !ar_hold_) ar_first_valid_ = cycle_;
    std::copy(ar_now, ar_now + 4, ar_prev_);

    DmaBeat wdata;
    bytes_get(top_->m_axi_wdata, 0, wdata.data(), 16);
    if (w_hold_ && (!top_->m_axi_wvalid || wdata != w_prev_)) result_.fail("W changed before its handshake");
    if (w_in_burst_ && !top_->m_axi_wvalid) result_.fail("wvalid fell inside a burst");
    if (top_->m_axi_wvalid && top_->m_axi_wstrb != 0xFFFF) result_.fail("wstrb 0x%x", top_->m_axi_wstrb);
    w_prev_ = wdata;

    for (int lane = 0; lane < kLanes; ++lane) {
        drop_pulses_[lane] += field_get(top_->dma_reg_drop, lane, 1);
        error_pulses_[lane] += field_get(top_->dma_reg_error, lane, 1);
        sch_error_pulses_[lane] += field_get(top_->dma_sch_error, lane, 1);
        if (field_get(top_->dma_sch_error, lane, 1)) {
            result_.count_check();
            const int seen = int(field_get(top_->dma_sch_error_epoch, lane * kEpochW, kEpochW));
            if (error_epochs_[lane].empty()) {
                result_.fail("lane %d error pulse with epoch %d and no error response", lane, seen);
            } else {
                if (seen != error_epochs_[lane].front()) {
                    result_.fail("lane %d error pulse with epoch %d, expected %d", lane, seen,
                                 error_epochs_[lane].front());
                }
                error_epochs_[lane].pop_front();
            }
        }
        desc_pulses_[lane] += field_get(top_->dma_reg_desc, lane, 1);
        record_pulses_[lane] += field_get(top_->dma_reg_record, lane, 1);

        // idle in the stopping state means the close has been answered
        if (stop_applied_[lane] && lane_idle(lane) && int64_t(cycle_) > stop_cycle_[lane] + kStopGrace + 2) {
            if (!stop_closed_[lane] || outstanding_writes(lane) != 0 || reads_outstanding_[lane] != 0 ||
                model.completion_pending(lane)) {
                result_.fail("lane %d idle with transactions outstanding or its close not written", lane);
            }
        }

        const LaneHost& host = host_[lane];
        if (!host.enabled) continue;
        const uint64_t size = uint64_t(1) << host.log2_size;
        const uint64_t head = field_get(top_->dma_reg_head, lane * kIndexW, kIndexW);
        const uint64_t before = head_expected_[lane];
        while (!head_pending_[lane].empty() && head_pending_[lane].front() + kHeadDelay <= cycle_) {
            ++head_expected_[lane];
            head_pending_[lane].pop_front();
        }
        if (cycle_ < start_cycle_[lane] + 3) continue;
        if (head_exact_) {
            result_.count_check();
            if (head != head_expected_[lane] % size) {
                result_.fail("lane %d RING_HEAD %" PRIu64 ", expected %" PRIu64 " (second cycle after the response)",
                             lane, head, head_expected_[lane] % size);
            }
        } else if (head != head_expected_[lane] % size && head != before % size &&
                   head != (before + size - 1) % size) {
            result_.fail("lane %d RING_HEAD %" PRIu64 " does not follow the completions (%" PRIu64 ")", lane, head,
                         head_expected_[lane] % size);
        }
    }
}

void DmaBench::after_handshakes(bool aw_hs, bool w_hs, bool ar_hs, bool b_hs, bool r_hs) {
    aw_hold_ = top_->m_axi_awvalid && !aw_hs;
    ar_hold_ = top_->m_axi_arvalid && !ar_hs;
    w_hold_ = top_->m_axi_wvalid && !w_hs;
    aw_was_valid_ = top_->m_axi_awvalid && !aw_hs;

    if (aw_hs) {
        AwEntry aw;
        aw.id = top_->m_axi_awid;
        aw.addr = top_->m_axi_awaddr;
        aw.len = top_->m_axi_awlen;
        aw.valid_cycle = aw_first_valid_;
        aw.write_index = writes_.size();
        on_aw(aw);
        if (aw.id < kLanes) aw_waiting_.push_back(aw);
    }
    if (w_hs) {
        DmaBeat beat;
        bytes_get(top_->m_axi_wdata, 0, beat.data(), 16);
        w_waiting_.push_back({beat, bool(top_->m_axi_wlast)});
        w_in_burst_ = !top_->m_axi_wlast;
    }
    assemble_writes();

    if (ar_hs) on_ar(top_->m_axi_arid, top_->m_axi_araddr, top_->m_axi_arlen);
    if (b_hs) {
        const int id = *b_id_;
        const BPending pending = b_queue_[id].front();
        b_queue_[id].pop_front();
        b_id_.reset();
        on_b(pending, id);
    }
    if (r_hs) {
        const int id = *r_id_;
        RPending& read = r_queue_[id].front();
        if (read.beat == read.len) {
            const RPending done = read;
            r_queue_[id].pop_front();
            r_id_.reset();
            on_read_done(id, done, done.resp);
        } else {
            ++read.beat;
        }
        r_gap_ = int(rng() % 100) < memory.r_gap_percent ? 1 + int(rng() % 3) : 0;
    }
}

void DmaBench::step() {
    check_outputs();
    update_stops();
    host_post();
    drive_memory();
    bool beat_valid = false;
    bool fields_valid = false;
    if (in_reset_) {
        top_->llr_dma_valid = 0;
        top_->sch_dma_rec_valid = 0;
    } else {
        drive_stream(beat_valid, fields_valid);
    }

    // after the stream, so that an epoch change shows in the cycle of the first beat that uses it
    drive_ring_ports();
    top_->eval();

    if (!in_reset_) {
        const bool aw_hs = top_->m_axi_awvalid && top_->m_axi_awready;
        const bool w_hs = top_->m_axi_wvalid && top_->m_axi_wready;
        const bool ar_hs = top_->m_axi_arvalid && top_->m_axi_arready;
        const bool b_hs = top_->m_axi_bvalid && top_->m_axi_bready;
        const bool r_hs = top_->m_axi_rvalid && top_->m_axi_rready;
        after_handshakes(aw_hs, w_hs, ar_hs, b_hs, r_hs);
    }
    start_pulse_.fill(false);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
}

void DmaBench::check_final() {
    for (int lane = 0; lane < kLanes; ++lane) {
        result_.count_check();
        if (model.completion_pending(lane)) result_.fail("lane %d: expected completions never written", lane);
        if (model.holds_output(lane)) result_.fail("lane %d: data or records never written", lane);
        if (drop_pulses_[lane] != model.drops(lane)) {
            result_.fail("lane %d: %" PRIu64 " drop pulses, model dropped %" PRIu64 " groups", lane,
                         drop_pulses_[lane], model.drops(lane));
        }
        if (desc_pulses_[lane] + record_pulses_[lane] != completions_seen_[lane]) {
            result_.fail("lane %d: %" PRIu64 " desc and %" PRIu64 " record pulses for %" PRIu64 " completions", lane,
                         desc_pulses_[lane], record_pulses_[lane], completions_seen_[lane]);
        }
    }
}
