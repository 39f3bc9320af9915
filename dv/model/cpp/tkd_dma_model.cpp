#include "tkd_dma_model.h"

#include <algorithm>
#include <cstdio>

namespace tkd {

namespace {

void put_bits(uint8_t* bytes, int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        const uint8_t mask = uint8_t(1u << (index % 8));
        if ((value >> bit) & 1u) {
            bytes[index / 8] |= mask;
        } else {
            bytes[index / 8] &= uint8_t(~mask);
        }
    }
}

uint64_t get_bits(const uint8_t* bytes, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((bytes[index / 8] >> (index % 8)) & 1u) << bit;
    }
    return value;
}

}  // namespace

std::array<uint8_t, kDmaRecordBytes> DmaRecord::bytes() const {
    std::array<uint8_t, kDmaRecordBytes> word{};
    uint8_t* out = word.data();
    put_bits(out, 0, 64, timestamp);
    put_bits(out, 64, 32, first_seq);
    put_bits(out, 96, 32, sample_count);
    put_bits(out, 128, 32, first_symbol);
    put_bits(out, 160, 32, symbol_count);
    put_bits(out, 192, 32, first_drop);
    put_bits(out, 224, 32, drop_count);
    put_bits(out, 256, 32, rate);
    put_bits(out, 288, 32, offset);
    put_bits(out, 320, 16, snr);
    put_bits(out, 336, 16, burst);
    put_bits(out, 352, 8, burst_count);
    put_bits(out, 360, 1, snr_low);
    put_bits(out, 361, 1, reclass);
    put_bits(out, 362, 1, short_window);
    put_bits(out, 364, 4, uint64_t(epoch));
    put_bits(out, 368, 4, uint64_t(cls));
    put_bits(out, 372, 3, uint64_t(lane));
    put_bits(out, 376, 1, truncated);
    put_bits(out, 377, 1, error);
    put_bits(out, 378, 1, acquisition);
    put_bits(out, 379, 1, reject);
    put_bits(out, 380, 1, merged);
    put_bits(out, 381, 3, uint64_t(dcode));
    return word;
}

DmaCompletionWord dma_unpack_completion(const DmaBeat& beat) {
    DmaCompletionWord word;
    const uint8_t* in = beat.data();
    word.addr = get_bits(in, 0, 40);
    word.done = get_bits(in, 40, 1);
    word.record = get_bits(in, 41, 1);
    word.last = get_bits(in, 42, 1);
    word.error = get_bits(in, 43, 1);
    word.truncated = get_bits(in, 44, 1);
    word.burst = uint16_t(get_bits(in, 48, 16));
    word.bytes = uint32_t(get_bits(in, 64, 24));
    word.seq = uint32_t(get_bits(in, 96, 32));
    return word;
}

void dma_pack_descriptor(const DmaDescriptor& descriptor, DmaBeat& beat) {
    beat.fill(0);
    put_bits(beat.data(), 0, 40, descriptor.addr);
    put_bits(beat.data(), 64, 24, descriptor.len);
}

TkdDmaModel::TkdDmaModel() = default;

void TkdDmaModel::ring_enable(int lane_index, uint64_t base, int log2_size) {
    Lane& lane = lanes_[lane_index];
    lane.enabled = true;
    lane.ring_base = base;
    lane.log2_size = log2_size;
    lane.posted.clear();
    lane.posted_total = 0;
    lane.fetched = 0;
    lane.used = 0;
    lane.completions = 0;
    lane.cur_beats = 0;
    lane.cur_content.clear();
}

void TkdDmaModel::post_descriptor(int lane_index, const DmaDescriptor& descriptor) {
    Lane& lane = lanes_[lane_index];
    lane.posted.push_back(descriptor);
    ++lane.posted_total;
}

void TkdDmaModel::descriptors_fetched(int lane_index, uint64_t first, int count) {
    Lane& lane = lanes_[lane_index];
    lane.fetched = std::max(lane.fetched, std::min<uint64_t>(first + uint64_t(count), lane.posted_total));
}

void TkdDmaModel::set_epoch(int lane_index, int epoch) {
    Lane& lane = lanes_[lane_index];
    if (lane.epoch == epoch) return;
    lane.epoch = epoch;
    lane.burst_restart = true;
    lane.dropping = false;
    lane.group_taken = false;
    lane.burst_groups = 0;
    lane.burst_first_drop = 0;
    lane.burst_drops = 0;
}

const DmaDescriptor* TkdDmaModel::descriptor_at(const Lane& lane, uint64_t absolute) const {
    const uint64_t first = lane.posted_total - lane.posted.size();
    if (absolute < first || absolute >= lane.posted_total) return nullptr;
    return &lane.posted[absolute - first];
}

// data of the old epoch still waiting after an epoch change keeps its burst, the new epoch starts at 0
void TkdDmaModel::restart_burst(Lane& lane) {
    if (!lane.burst_restart) return;
    lane.burst_restart = false;
    lane.next_burst = 0;
}

bool TkdDmaModel::data_beat(int lane_index, int epoch, int beat_index, const DmaBeat& beat) {
    Lane& lane = lanes_[lane_index];
    if (lane.stopping || epoch != lane.epoch) return false;
    restart_burst(lane);

    // the whole group follows the decision taken at beat 0
    if (beat_index == 0) {
        lane.group_taken = false;
        if (!lane.dropping && lane.fifo_held + kDmaGroupBeats <= kDmaFifoBeats) {
            lane.group_taken = true;
            ++lane.burst_groups;
        } else {
            if (!lane.dropping) lane.burst_first_drop = lane.burst_groups;
            lane.dropping = true;
            ++lane.burst_drops;
            ++lane.drops_total;
        }
    }
    if (!lane.group_taken) return false;
    if (beat_index == 0) settle_full(lane, true);
    lane.data.push_back(beat);
    ++lane.data_total;
    ++lane.fifo_held;
    return true;
}

bool TkdDmaModel::record_beat(int lane_index, int epoch, const DmaToken& token) {
    Lane& lane = lanes_[lane_index];
    if (lane.stopping || epoch != lane.epoch) return false;
    restart_burst(lane);

    DmaRecord drops;
    drops.first_drop = lane.dropping ? lane.burst_first_drop : lane.burst_groups;
    drops.drop_count = lane.burst_drops;
    drops.truncated = lane.burst_drops != 0;
    lane.burst_ends.push_back({lane.data_total, drops.truncated});
    settle_full(lane, false);

    // the writer may already stand at the end, after a burst cut at a 4 KB boundary
    if (lane.cur_beats > 0 && lane.written == lane.data_total) {
        complete(lane, false, true, false, drops.truncated, lane.cur_burst, lane.cur_beats * kDmaBeatBytes,
                 lane.cur_content);
    }
    lane.dropping = false;
    lane.group_taken = false;
    lane.burst_groups = 0;
    lane.burst_first_drop = 0;
    lane.burst_drops = 0;

    if (lane.token) std::printf("  model: lane %d token arrived while one is held\n", lane_index);
    lane.token = token;
    lane.token_epoch = epoch;
    lane.token_drops = drops;
    lane.token_end = lane.data_total;
    try_join(lane);
    return true;
}

bool TkdDmaModel::fields(const DmaFields& fields) {
    Lane& lane = lanes_[fields.lane];
    if (lane.stopping || fields.epoch != lane.epoch) return false;
    restart_burst(lane);
    lane.fields.push_back(fields);
    try_join(lane);
    return true;
}

void TkdDmaModel::try_join(Lane& lane) {
    while (!lane.fields.empty()) {
        const DmaFields front = lane.fields.front();
        if (!front.token) {
            lane.fields.pop_front();
            join(lane, front, nullptr, DmaRecord{}, lane.data_total);
            continue;
        }
        if (!lane.token || lane.token->burst != front.burst) break;
        const DmaToken token = *lane.token;
        const DmaRecord drops = *lane.token_drops;
        lane.token.reset();
        lane.token_drops.reset();
        lane.fields.pop_front();
        join(lane, front, &token, drops, lane.token_end);
    }
}

void TkdDmaModel::join(Lane& lane, const DmaFields& fields, const DmaToken* token, const DmaRecord& drops,
                       uint64_t end_beat) {
    DmaRecord record;
    record.timestamp = fields.timestamp;
    record.first_seq = fields.first_seq;
    record.sample_count = fields.sample_count;
    record.rate = fields.rate;
    record.offset = fields.offset;
    record.burst = fields.burst;
    record.cls = fields.cls;
    record.lane = fields.lane;
    record.epoch = fields.epoch;
    record.dcode = fields.dcode;
    record.error = fields.error;
    record.acquisition = fields.acquisition;
    record.reject = fields.reject;
    if (token) {
        record.first_symbol = token->first;
        record.symbol_count = token->count;
        record.snr = token->snr;
        record.snr_low = (token->flags >> 1) & 1;
        record.reclass = (token->flags >> 2) & 1;
        record.short_window = (token->flags >> 3) & 1;
        record.first_drop = drops.first_drop;
        record.drop_count = drops.drop_count;
        record.truncated = drops.truncated;
    }

    // a tokenless burst carries no data, so it ends where the data stands now
    if (!token) lane.burst_ends.push_back({end_beat, false});
    lane.next_burst = uint16_t(fields.burst + 1);

    const bool open = !lane.entries.empty() && lane.entries.back().open;
    const int free_entries = kDmaStoreEntries - int(lane.entries.size());
    if (open && free_entries == 0) {
        Entry& entry = lane.entries.back();
        DmaRecord& merged = entry.record;
        merged.rate = record.rate;
        merged.offset = record.offset;
        merged.snr = record.snr;
        merged.cls = record.cls;
        merged.dcode = record.dcode;
        merged.epoch = record.epoch;
        merged.sample_count += record.sample_count;
        merged.symbol_count += record.symbol_count;
        if (merged.drop_count == 0) merged.first_drop += record.first_drop;
        merged.drop_count += record.drop_count;
        merged.burst_count = std::min<uint32_t>(merged.burst_count + record.burst_count, 255);
        merged.snr_low |= record.snr_low;
        merged.reclass |= record.reclass;
        merged.short_window |= record.short_window;
        merged.truncated |= record.truncated;
        merged.error |= record.error;
        merged.acquisition |= record.acquisition;
        merged.reject |= record.reject;
        merged.merged = true;
        entry.end_burst = end_beat;
        ++lane.merges;
        return;
    }
    if (open) lane.entries.back().open = false;
    Entry entry;
    entry.record = record;
    entry.end_burst = end_beat;
    lane.entries.push_back(entry);
    lane.entries.back().open = int(lane.entries.size()) == kDmaStoreEntries;
}

bool TkdDmaModel::holds_output(int lane_index) const {
    const Lane& lane = lanes_[lane_index];
    return !lane.data.empty() || !lane.entries.empty() || !lane.fields.empty() || lane.token.has_value();
}

bool TkdDmaModel::has_open_entry(int lane_index) const {
    const Lane& lane = lanes_[lane_index];
    return !lane.entries.empty() && lane.entries.back().open;
}

void TkdDmaModel::beats_sent(int lane_index, int count) {
    Lane& lane = lanes_[lane_index];
    lane.fifo_held = std::max(0, lane.fifo_held - count);
}

void TkdDmaModel::record_done(int lane_index) {
    Lane& lane = lanes_[lane_index];
    if (lane.entries_written > 0 && !lane.entries.empty()) {
        lane.entries.pop_front();
        --lane.entries_written;
    }

    // an open entry closes as soon as another entry is free
    if (!lane.entries.empty()) lane.entries.back().open = false;
}

void TkdDmaModel::settle_full(Lane& lane, bool more_data) {
    if (!lane.full_waiting) return;
    lane.full_waiting = false;
    bool last = false;
    bool truncated = false;
    if (!more_data && !lane.burst_ends.empty() && lane.burst_ends.back().end_beat == lane.written) {
        last = true;
        truncated = lane.burst_ends.back().truncated;
    }
    complete(lane, false, last, false, truncated, lane.cur_burst, lane.cur_beats * kDmaBeatBytes, lane.cur_content);
}

// the oldest record entry not yet written, a token waiting for its fields, otherwise the burst the input
// side is filling
uint16_t TkdDmaModel::data_burst(const Lane& lane) const {
    if (lane.entries_written < int(lane.entries.size())) return lane.entries[lane.entries_written].record.burst;
    if (lane.token) return lane.token->burst;
    return lane.next_burst;
}

int TkdDmaModel::data_epoch(const Lane& lane) const {
    if (lane.entries_written < int(lane.entries.size())) return lane.entries[lane.entries_written].record.epoch;
    if (lane.token) return lane.token_epoch;
    return lane.epoch;
}

void TkdDmaModel::complete(Lane& lane, bool record, bool last, bool error, bool truncated, uint16_t burst,
                           uint32_t bytes, std::vector<uint8_t> content) {
    const DmaDescriptor* descriptor = descriptor_at(lane, lane.used);
    DmaCompletion done;
    done.index = uint32_t(lane.used & ((uint64_t(1) << lane.log2_size) - 1));
    done.addr = descriptor ? descriptor->addr : 0;
    done.record = record;
    done.last = last;
    done.error = error;
    done.truncated = truncated;
    done.burst = burst;
    done.epoch = lane.cur_epoch;
    done.bytes = bytes;
    done.seq = uint32_t(lane.completions);
    done.len = descriptor ? descriptor->len : 0;
    done.content = std::move(content);
    lane.done.push_back(std::move(done));
    ++lane.completions;
    ++lane.used;
    lane.cur_beats = 0;
    lane.cur_content.clear();
}

std::optional<DmaWrite> TkdDmaModel::next_write(int lane_index) const {
    const Lane& lane = lanes_[lane_index];
    if (lane.stopping || lane.full_waiting || lane.used >= lane.fetched) return std::nullopt;
    const DmaDescriptor* descriptor = descriptor_at(lane, lane.used);
    if (!descriptor) return std::nullopt;

    // the writer stops at the end of the oldest unwritten entry
    const Entry* entry = lane.entries_written < int(lane.entries.size()) ? &lane.entries[lane.entries_written] : nullptr;
    uint64_t barrier = UINT64_MAX;
    if (entry) {
        barrier = entry->end_burst;
    } else {
        for (const BurstEnd& end : lane.burst_ends) {
            if (end.end_beat >= lane.written) {
                barrier = end.end_beat;
                break;
            }
        }
    }

    if (entry && lane.written == barrier) {
        if (entry->open || descriptor->len < kDmaRecordBytes) return std::nullopt;
        // a record in a buffer that straddles a 4 KB page is written in two bursts
        DmaWrite write;
        write.kind = DmaWriteKind::kRecord;
        write.addr = descriptor->addr + uint64_t(lane.record_beats) * kDmaBeatBytes;
        write.epoch = entry->record.epoch;
        const int page_beats = int((kDmaPage - write.addr % kDmaPage) / kDmaBeatBytes);
        const int last = std::min(3, lane.record_beats + page_beats);
        const auto bytes = entry->record.bytes();
        for (int beat = lane.record_beats; beat < last; ++beat) {
            DmaBeat data;
            std::copy(bytes.begin() + beat * kDmaBeatBytes, bytes.begin() + (beat + 1) * kDmaBeatBytes, data.begin());
            write.beats.push_back(data);
        }
        return write;
    }
    if (lane.written >= barrier) return std::nullopt;

    uint64_t end = barrier;
    for (const BurstEnd& burst_end : lane.burst_ends) {
        if (burst_end.end_beat > lane.written) {
            end = std::min(end, burst_end.end_beat);
            break;
        }
    }
    const uint64_t addr = descriptor->addr + uint64_t(lane.cur_beats) * kDmaBeatBytes;
    uint64_t beats = kDmaMaxBurst;
    beats = std::min<uint64_t>(beats, descriptor->len / kDmaBeatBytes - lane.cur_beats);
    beats = std::min<uint64_t>(beats, (kDmaPage - addr % kDmaPage) / kDmaBeatBytes);
    if (end != UINT64_MAX) beats = std::min<uint64_t>(beats, end - lane.written);
    if (beats == 0 || lane.data_total - lane.written < beats) return std::nullopt;

    DmaWrite write;
    write.kind = DmaWriteKind::kData;
    write.addr = addr;
    write.epoch = lane.cur_beats == 0 ? data_epoch(lane) : lane.cur_epoch;
    for (uint64_t beat = 0; beat < beats; ++beat) write.beats.push_back(lane.data[beat]);
    return write;
}

bool TkdDmaModel::take_write(int lane_index) {
    Lane& lane = lanes_[lane_index];
    const std::optional<DmaWrite> write = next_write(lane_index);
    if (!write) return false;
    const DmaDescriptor* descriptor = descriptor_at(lane, lane.used);

    if (write->kind == DmaWriteKind::kRecord) {
        lane.cur_burst = lane.entries[lane.entries_written].record.burst;
        lane.cur_epoch = lane.entries[lane.entries_written].record.epoch;
        lane.record_beats += int(write->beats.size());
        if (lane.record_beats < 3) return false;
        lane.record_beats = 0;
        const Entry& entry = lane.entries[lane.entries_written];
        const auto bytes = entry.record.bytes();
        while (!lane.burst_ends.empty() && lane.burst_ends.front().end_beat <= entry.end_burst) {
            lane.burst_ends.pop_front();
        }
        ++lane.entries_written;
        complete(lane, true, false, false, entry.record.truncated, entry.record.burst, kDmaRecordBytes,
                 std::vector<uint8_t>(bytes.begin(), bytes.end()));
        return true;
    }

    if (lane.cur_beats == 0) {
        lane.cur_burst = data_burst(lane);
        lane.cur_epoch = data_epoch(lane);
    }
    for (const DmaBeat& beat : write->beats) {
        lane.cur_content.insert(lane.cur_content.end(), beat.begin(), beat.end());
        lane.data.pop_front();
    }
    lane.written += write->beats.size();
    lane.cur_beats += uint32_t(write->beats.size());

    // burst ends stay until the record that covers them is written
    bool at_end = false;
    bool truncated = false;
    for (const BurstEnd& end : lane.burst_ends) {
        if (end.end_beat == lane.written) {
            at_end = true;
            truncated = end.truncated;
        }
    }
    // a buffer that fills with the last beat received waits for the next group or the record beat
    const bool full = lane.cur_beats * kDmaBeatBytes >= descriptor->len;
    if (at_end) {
        complete(lane, false, true, false, truncated, lane.cur_burst, lane.cur_beats * kDmaBeatBytes,
                 lane.cur_content);
    } else if (full && lane.written < lane.data_total) {
        complete(lane, false, false, false, false, lane.cur_burst, lane.cur_beats * kDmaBeatBytes,
                 lane.cur_content);
    } else if (full) {
        lane.full_waiting = true;
    }
    return false;
}

bool TkdDmaModel::completion_pending(int lane_index) const { return !lanes_[lane_index].done.empty(); }

std::optional<DmaCompletion> TkdDmaModel::pop_completion(int lane_index) {
    Lane& lane = lanes_[lane_index];

    // a record descriptor too short for the record closes with an error and loses it
    if (lane.done.empty() && !lane.stopping && lane.used < lane.fetched) {
        const DmaDescriptor* descriptor = descriptor_at(lane, lane.used);
        const bool record_due = lane.entries_written < int(lane.entries.size()) &&
                                !lane.entries[lane.entries_written].open &&
                                lane.written == lane.entries[lane.entries_written].end_burst;
        if (descriptor && record_due && descriptor->len < kDmaRecordBytes) {
            const uint16_t burst = lane.entries[lane.entries_written].record.burst;
            lane.cur_epoch = lane.entries[lane.entries_written].record.epoch;
            lane.entries.erase(lane.entries.begin() + lane.entries_written);
            complete(lane, true, false, true, false, burst, 0, {});
        }
    }
    if (lane.done.empty()) return std::nullopt;
    DmaCompletion done = lane.done.front();
    lane.done.pop_front();

    // every response into the buffer has come before its completion, so a failed write is known here
    auto& failed = lane.error_writes;
    const auto inside = [&done](uint64_t addr) { return addr >= done.addr && addr < done.addr + done.len; };
    if (std::any_of(failed.begin(), failed.end(), inside)) {
        done.error = true;
        done.last = false;
        done.truncated = false;
        failed.erase(std::remove_if(failed.begin(), failed.end(), inside), failed.end());
    }
    return done;
}

void TkdDmaModel::write_error(int lane_index, uint64_t addr) { lanes_[lane_index].error_writes.push_back(addr); }

void TkdDmaModel::stop(int lane_index) {
    Lane& lane = lanes_[lane_index];
    lane.stopping = true;
    lane.data.clear();
    lane.data_total = lane.written;
    lane.burst_ends.clear();
    lane.fields.clear();
    lane.token.reset();
    lane.token_drops.reset();
    lane.entries.erase(lane.entries.begin() + lane.entries_written, lane.entries.end());
    lane.fifo_held = 0;
    lane.dropping = false;
    lane.group_taken = false;
    lane.burst_groups = 0;
    lane.burst_first_drop = 0;
    lane.burst_drops = 0;
}

void TkdDmaModel::close_stopped(int lane_index) {
    Lane& lane = lanes_[lane_index];

    // a full buffer still waiting for its burst end is closed and completes without ERROR and LAST. Only a
    // buffer with a burst issued into it is open, every other held descriptor is given back. Its BURST is
    // that of the data or record part issued into it.
    if (lane.full_waiting) {
        complete(lane, false, false, false, false, lane.cur_burst, lane.cur_beats * kDmaBeatBytes, lane.cur_content);
    } else if (lane.cur_beats > 0) {
        complete(lane, false, false, true, false, lane.cur_burst, lane.cur_beats * kDmaBeatBytes, {});
    } else if (lane.record_beats > 0) {
        complete(lane, true, false, true, false, lane.cur_burst, uint32_t(lane.record_beats) * kDmaBeatBytes, {});
    }
    lane.full_waiting = false;
    lane.record_beats = 0;
    lane.fetched = lane.used;
}

void TkdDmaModel::leave_stop(int lane_index) {
    Lane& lane = lanes_[lane_index];
    lane.stopping = false;
    lane.entries.clear();
    lane.entries_written = 0;
}

std::string TkdDmaModel::describe(int lane_index) const {
    const Lane& lane = lanes_[lane_index];
    const DmaDescriptor* descriptor = descriptor_at(lane, lane.used);
    const uint64_t next_end = lane.burst_ends.empty() ? 0 : lane.burst_ends.front().end_beat;
    char text[320];
    std::snprintf(text, sizeof(text),
                  "lane %d: held %d data %zu written %llu used %llu fetched %llu entries %zu issued %d open %d, "
                  "buffer 0x%llx len %u at %u, next end %llu",
                  lane_index, lane.fifo_held, lane.data.size(), (unsigned long long)lane.written,
                  (unsigned long long)lane.used, (unsigned long long)lane.fetched, lane.entries.size(),
                  lane.entries_written, has_open_entry(lane_index) ? 1 : 0,
                  (unsigned long long)(descriptor ? descriptor->addr : 0), descriptor ? descriptor->len : 0,
                  lane.cur_beats, (unsigned long long)next_end);
    return text;
}

}  // namespace tkd
