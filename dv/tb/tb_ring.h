#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "tb_axi_mem.h"
#include "tb_common.h"

namespace tkd {

// bits of a 128-bit beat or a 384-bit word of three beats
inline uint64_t word_bits(const Beat* beats, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        const Beat& beat = beats[index / 128];
        value |= uint64_t((beat[(index % 128) / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

inline Beat descriptor_beat(uint64_t addr, uint32_t len) {
    Beat beat{};
    beat[0] = uint32_t(addr);
    beat[1] = uint32_t(addr >> 32) & 0xFF;
    beat[2] = len & 0xFFFFFF;
    return beat;
}

struct Completion {
    uint64_t addr;
    bool done;
    bool record;
    bool last;
    bool error;
    bool truncated;
    unsigned reserved;
    unsigned burst;
    uint32_t bytes;
    uint32_t seq;
};

inline Completion parse_completion(const Beat& beat) {
    const Beat* b = &beat;
    return {word_bits(b, 0, 40),          bool(word_bits(b, 40, 1)),      bool(word_bits(b, 41, 1)),
            bool(word_bits(b, 42, 1)),    bool(word_bits(b, 43, 1)),      bool(word_bits(b, 44, 1)),
            unsigned(word_bits(b, 45, 3)), unsigned(word_bits(b, 48, 16)), uint32_t(word_bits(b, 64, 24)),
            uint32_t(word_bits(b, 96, 32))};
}

struct Record {
    uint64_t timestamp;
    uint32_t first_seq, sample_count, first_symbol, symbol_count, first_drop, drop_count;
    uint32_t rate, offset;
    int snr;
    unsigned burst, burst_count;
    bool snr_low, reclass, short_window, truncated, error, acquisition, reject, merged;
    unsigned epoch, cls, lane, dcode, zero_bits;
};

inline Record parse_record(const Beat* beats) {
    Record r;
    r.timestamp = word_bits(beats, 0, 64);
    r.first_seq = uint32_t(word_bits(beats, 64, 32));
    r.sample_count = uint32_t(word_bits(beats, 96, 32));
    r.first_symbol = uint32_t(word_bits(beats, 128, 32));
    r.symbol_count = uint32_t(word_bits(beats, 160, 32));
    r.first_drop = uint32_t(word_bits(beats, 192, 32));
    r.drop_count = uint32_t(word_bits(beats, 224, 32));
    r.rate = uint32_t(word_bits(beats, 256, 32));
    r.offset = uint32_t(word_bits(beats, 288, 32));
    r.snr = int16_t(word_bits(beats, 320, 16));
    r.burst = unsigned(word_bits(beats, 336, 16));
    r.burst_count = unsigned(word_bits(beats, 352, 8));
    r.snr_low = word_bits(beats, 360, 1);
    r.reclass = word_bits(beats, 361, 1);
    r.short_window = word_bits(beats, 362, 1);
    r.zero_bits = unsigned(word_bits(beats, 363, 1) | (word_bits(beats, 375, 1) << 1));
    r.epoch = unsigned(word_bits(beats, 364, 4));
    r.cls = unsigned(word_bits(beats, 368, 4));
    r.lane = unsigned(word_bits(beats, 372, 3));
    r.truncated = word_bits(beats, 376, 1);
    r.error = word_bits(beats, 377, 1);
    r.acquisition = word_bits(beats, 378, 1);
    r.reject = word_bits(beats, 379, 1);
    r.merged = word_bits(beats, 380, 1);
    r.dcode = unsigned(word_bits(beats, 381, 3));
    return r;
}

// software side of one lane's descriptor ring, checking what the block writes into it
class RingHost {
  public:
    RingHost(TbResult& result, unsigned lane, uint64_t base, unsigned log2_size)
        : result_(result), lane_(lane), base_(base), size_(1u << log2_size), log2_size_(log2_size),
          slots_(size_) {}

    unsigned lane() const { return lane_; }
    uint64_t base() const { return base_; }
    unsigned log2_size() const { return log2_size_; }
    unsigned tail() const { return tail_; }
    unsigned head() const { return head_; }

    // a lane reset or an error ends the burst without a LAST buffer, and burst numbers restart
    void epoch_break() {
        stream_.clear();
        in_burst_ = false;
        groups_ = 0;
        groups_by_burst_.clear();
    }

    // writes descriptors at the tail, returns how many were given
    template <class Memory>
    unsigned give(Memory& memory, unsigned count, uint64_t buffer_base, uint32_t buffer_len) {
        unsigned given = 0;
        while (given < count && (tail_ + 1) % size_ != head_) {
            const uint64_t addr = buffer_base + uint64_t(next_buffer_++) * buffer_len;
            slots_[tail_] = {addr, buffer_len};
            given_[addr] = buffer_len;
            memory.set_line(base_ + 16 * tail_, descriptor_beat(addr, buffer_len));
            memory.fill(addr, buffer_len, 0xDEADBEEF);
            tail_ = (tail_ + 1) % size_;
            ++given;
        }
        return given;
    }

    bool in_ring(uint64_t addr) const { return addr >= base_ && addr < base_ + 16ull * size_; }

    // start of the buffer ever given that holds an address, or ~0 when none does
    uint64_t buffer_of(uint64_t addr) const {
        auto it = given_.upper_bound(addr);
        if (it == given_.begin()) return ~0ull;
        --it;
        return addr < it->first + it->second ? it->first : ~0ull;
    }
    bool in_buffers(uint64_t addr, unsigned beats) const {
        for (unsigned k = 0; k < size_; ++k) {
            const Slot& slot = slots_[k];
            if (slot.len && addr >= slot.addr && addr + 16ull * beats <= slot.addr + slot.len) return true;
        }
        return false;
    }

    void on_read(const AxiRead& read) {
        ++reads;
        if (read.id != lane_) result_.fail("lane %u: descriptor read with id %u", lane_, read.id);
        const unsigned owned = (tail_ + size_ - head_) % size_;
        for (unsigned k = 0; k <= read.len; ++k) {
            const unsigned index = unsigned((read.addr - base_) / 16 + k);
            if (index >= size_ || (index + size_ - head_) % size_ >= owned) {
                result_.fail("lane %u: fetch of descriptor %u, hardware owns %u from %u", lane_, index, owned, head_);
            }
        }
    }

    // a completion is issued only once every write into its buffer has its response
    void on_aw(const AxiWrite& write, const std::deque<AxiWrite>& waiting) {
        if (!in_ring(write.addr)) return;
        const Slot& slot = slots_[(write.addr - base_) / 16 % size_];
        for (const AxiWrite& other : waiting) {
            if (other.addr >= slot.addr && other.addr < slot.addr + slot.len) {
                result_.fail("lane %u: completion of 0x%llx issued before the response of a write into it", lane_,
                             (unsigned long long)slot.addr);
            }
        }
    }

    template <class Memory>
    void on_write(const AxiWrite& write, const Memory& memory) {
        if (in_ring(write.addr)) {
            complete(write, memory);
        } else if (in_buffers(write.addr, write.len + 1)) {
            if (write.id != lane_) result_.fail("lane %u: buffer write with id %u", lane_, write.id);
            ++buffer_writes;
            for (const Slot& slot : slots_) {
                if (slot.len && write.addr >= slot.addr && write.addr < slot.addr + slot.len) {
                    issued_[slot.addr] += 16 * (write.len + 1);
                }
            }
        }
    }

    long completions = 0;
    long records = 0;
    long data_buffers = 0;
    long buffer_writes = 0;
    long reads = 0;
    long records_checked = 0;
    std::vector<Record> record_log;
    std::vector<Completion> completion_log;

  private:
    struct Slot {
        uint64_t addr = 0;
        uint32_t len = 0;
    };

    template <class Memory>
    void complete(const AxiWrite& write, const Memory& memory) {
        ++completions;
        const unsigned index = unsigned((write.addr - base_) / 16);
        if (write.id != lane_) result_.fail("lane %u: completion with id %u", lane_, write.id);
        if (write.len != 0) result_.fail("lane %u: completion burst of %u beats", lane_, write.len + 1);
        if (index != head_) result_.fail("lane %u: completion of descriptor %u, expected %u", lane_, index, head_);

        const Slot slot = slots_[index];
        const Completion c = parse_completion(write.beats.at(0));
        if (!c.done) result_.fail("lane %u: completion %u without DONE", lane_, index);
        if (c.addr != slot.addr) {
            result_.fail("lane %u: completion ADDR 0x%llx, descriptor 0x%llx", lane_, (unsigned long long)c.addr,
                         (unsigned long long)slot.addr);
        }
        if (c.seq != seq_) result_.fail("lane %u: completion SEQ %u, expected %u", lane_, c.seq, seq_);
        if (c.bytes > slot.len || c.bytes % 16) result_.fail("lane %u: BYTES %u in a buffer of %u", lane_, c.bytes, slot.len);
        if (c.bytes != issued_[slot.addr]) {
            result_.fail("lane %u: completion %u BYTES %u, %u bytes written into the buffer", lane_, index, c.bytes,
                         issued_[slot.addr]);
        }
        issued_.erase(slot.addr);
        if (c.error && (c.last || c.truncated)) result_.fail("lane %u: ERROR completion %u with LAST or TRUNCATED", lane_, index);
        completion_log.push_back(c);
        seq_ += 1;
        head_ = (head_ + 1) % size_;

        if (c.record) {
            ++records;
            if (c.last) result_.fail("lane %u: record descriptor with LAST", lane_);
            if (slot.len < 48) {
                if (!c.error || c.bytes) result_.fail("lane %u: short record buffer not completed with ERROR", lane_);
                return;
            }
            if (!c.error && c.bytes != 48) result_.fail("lane %u: record BYTES %u", lane_, c.bytes);
            if (c.error) return;
            Beat beats[3] = {memory.line(slot.addr), memory.line(slot.addr + 16), memory.line(slot.addr + 32)};
            check_record(parse_record(beats), c);
        } else {
            ++data_buffers;
            if (c.error) {
                stream_.clear();
                in_burst_ = false;
                return;
            }
            if (in_burst_ && c.burst != burst_) {
                result_.fail("lane %u: data of burst %u before the LAST buffer of burst %u", lane_, c.burst, burst_);
                stream_.clear();
            }
            if (!in_burst_) groups_ = 0;
            in_burst_ = true;
            burst_ = c.burst;
            if (!c.last && c.bytes != slot.len) {
                result_.fail("lane %u: data buffer completed with %u of %u bytes and no LAST", lane_, c.bytes, slot.len);
            }
            for (uint32_t offset = 0; offset < c.bytes; offset += 16) stream_.push_back(memory.line(slot.addr + offset));
            take_groups();
            if (c.last) {
                if (!stream_.empty()) result_.fail("lane %u: burst %u ends inside an LLR group", lane_, c.burst);
                stream_.clear();
                in_burst_ = false;
                groups_by_burst_[c.burst] = groups_;
            }
        }
    }

    // a group of 64 LLRs is three beats and may straddle two buffers
    void take_groups() {
        while (stream_.size() >= 3) {
            Beat beats[3] = {stream_[0], stream_[1], stream_[2]};
            for (int k = 0; k < 64; ++k) {
                if (word_bits(beats, 6 * k, 6) == 0x20) {
                    result_.fail("lane %u: LLR %d of group %u of burst %u is -32", lane_, k, groups_, burst_);
                    break;
                }
            }
            stream_.erase(stream_.begin(), stream_.begin() + 3);
            ++groups_;
        }
    }

    static unsigned bits_per_symbol(unsigned cls) {
        static const unsigned bits[] = {0, 1, 2, 3, 4, 5, 4, 6};
        return cls < 8 ? bits[cls] : 0;
    }

    void check_record(const Record& r, const Completion& c) {
        record_log.push_back(r);
        if (r.lane != lane_) result_.fail("lane %u: record LANE %u", lane_, r.lane);
        if (r.zero_bits) result_.fail("lane %u: record bits 363 or 375 set", lane_);
        if (r.burst != c.burst) result_.fail("lane %u: record BURST %u, descriptor BURST %u", lane_, r.burst, c.burst);
        if (r.burst_count == 0) result_.fail("lane %u: record BURST_COUNT 0", lane_);
        if (r.merged != (r.burst_count != 1)) result_.fail("lane %u: MERGED %d with BURST_COUNT %u", lane_, r.merged, r.burst_count);
        if (r.truncated != (r.drop_count != 0)) result_.fail("lane %u: TRUNCATED %d with DROP_COUNT %u", lane_, r.truncated, r.drop_count);
        if (r.truncated != c.truncated) result_.fail("lane %u: record TRUNCATED differs from its descriptor", lane_);
        if (r.dcode > 6) result_.fail("lane %u: record DCODE %u", lane_, r.dcode);
        if (r.acquisition && r.drop_count) result_.fail("lane %u: acquisition record with dropped groups", lane_);
        // groups written before the first drop, and all groups of the symbols when none was dropped
        if (!r.acquisition && !r.error && !r.merged) {
            const unsigned written = groups_by_burst_.count(r.burst) ? groups_by_burst_[r.burst] : 0;
            if (written != r.first_drop) {
                result_.fail("lane %u: burst %u wrote %u groups, FIRST_DROP %u", lane_, r.burst, written, r.first_drop);
            }
            const unsigned bits = bits_per_symbol(r.cls);
            const uint64_t want = (uint64_t(r.symbol_count) * bits + 63) / 64;
            if (!r.truncated && bits && written != want) {
                result_.fail("lane %u: burst %u wrote %u groups for %u symbols of class %u", lane_, r.burst, written,
                             r.symbol_count, r.cls);
            }
            ++records_checked;
        }
        groups_by_burst_.erase(r.burst);
        if (record_log.size() > 1) {
            const Record& p = record_log[record_log.size() - 2];
            if (p.epoch == r.epoch) {
                if (r.first_seq != p.first_seq + p.sample_count) {
                    result_.fail("lane %u: FIRST_SEQ %u after %u + %u", lane_, r.first_seq, p.first_seq, p.sample_count);
                }
                if (r.first_symbol != p.first_symbol + p.symbol_count) {
                    result_.fail("lane %u: FIRST_SYMBOL %u after %u + %u", lane_, r.first_symbol, p.first_symbol,
                                 p.symbol_count);
                }
                if (p.burst_count < 255 && r.burst != ((p.burst + p.burst_count) & 0xFFFF)) {
                    result_.fail("lane %u: BURST %u after %u + %u", lane_, r.burst, p.burst, p.burst_count);
                }
                // lane sample n has the timestamp T0 + D n
                const uint64_t step = (uint64_t(4) << r.dcode) * uint32_t(r.first_seq - p.first_seq);
                if (r.dcode == p.dcode && r.timestamp != p.timestamp + step) {
                    result_.fail("lane %u: TIMESTAMP %llu after %llu, FIRST_SEQ %u after %u at D = %u", lane_,
                                 (unsigned long long)r.timestamp, (unsigned long long)p.timestamp, r.first_seq,
                                 p.first_seq, 4u << r.dcode);
                }
            }
        }
        std::printf("  lane %u record: burst %u epoch %u class %u dcode %u samples %u symbols %u snr %.2f dB acq %d "
                    "reject %d error %d reclass %d short %d merged %d\n",
                    lane_, r.burst, r.epoch, r.cls, r.dcode, r.sample_count, r.symbol_count, r.snr / 256.0,
                    r.acquisition, r.reject, r.error, r.reclass, r.short_window, r.merged);
    }

    TbResult& result_;
    unsigned lane_;
    uint64_t base_;
    unsigned size_;
    unsigned log2_size_;
    std::vector<Slot> slots_;
    unsigned head_ = 0;
    unsigned tail_ = 0;
    uint32_t seq_ = 0;
    unsigned next_buffer_ = 0;
    std::vector<Beat> stream_;
    bool in_burst_ = false;
    unsigned burst_ = 0;
    unsigned groups_ = 0;
    std::map<unsigned, unsigned> groups_by_burst_;
    std::map<uint64_t, uint32_t> issued_;
    std::map<uint64_t, uint32_t> given_;
};

}  // namespace tkd
