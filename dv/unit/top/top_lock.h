#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "top_tests.h"

// record and LLR comparison against the block model, shared by the tests that lock a lane

namespace tkd {

// data and record descriptors of one lane as completed, with the LLR bytes of each burst
class BurstCollector {
  public:
    BurstCollector(TopBench& bench, unsigned lane, uint64_t ring_base, unsigned log2_size)
        : lane_(lane), base_(ring_base), size_(1u << log2_size) {
        auto earlier = bench.memory.on_write;
        bench.memory.on_write = [this, earlier, &bench](const AxiWrite& write) {
            if (earlier) earlier(write);
            take(write, bench);
        };
    }

    struct Seen {
        Record record;
        std::vector<uint8_t> llr_bytes;
        bool data_error = false;
    };

    std::vector<Seen> bursts;

    // a lane reset or an error leaves data without a record, and burst numbers restart
    void drop_open() {
        data_.clear();
        data_error_.clear();
    }

    unsigned data_bursts() const {
        unsigned count = 0;
        for (const Seen& seen : bursts) count += !seen.record.acquisition;
        return count;
    }

  private:
    void take(const AxiWrite& write, TopBench& bench) {
        if (write.addr < base_ || write.addr >= base_ + 16ull * size_ || write.id != lane_) return;
        const Completion completion = parse_completion(write.beats.at(0));
        if (completion.record) {
            if (completion.error || completion.bytes != 48) return;
            Beat beats[3] = {bench.memory.line(completion.addr), bench.memory.line(completion.addr + 16),
                             bench.memory.line(completion.addr + 32)};
            Seen seen;
            seen.record = parse_record(beats);

            // a merged record covers the data of BURST_COUNT consecutive burst numbers
            for (unsigned k = 0; k < std::max(1u, seen.record.burst_count); ++k) {
                const unsigned burst = (seen.record.burst + k) & 0xFFFF;
                seen.llr_bytes.insert(seen.llr_bytes.end(), data_[burst].begin(), data_[burst].end());
                seen.data_error |= data_error_[burst];
                data_.erase(burst);
                data_error_.erase(burst);
            }
            bursts.push_back(std::move(seen));
            return;
        }
        if (completion.error) data_error_[completion.burst] = true;
        std::vector<uint8_t>& bytes = data_[completion.burst];
        for (uint32_t offset = 0; offset < completion.bytes; offset += 16) {
            const Beat beat = bench.memory.line(completion.addr + offset);
            for (int word = 0; word < 4; ++word) {
                for (int byte = 0; byte < 4; ++byte) bytes.push_back(uint8_t(beat[word] >> (8 * byte)));
            }
        }
    }

    unsigned lane_;
    uint64_t base_;
    unsigned size_;
    std::map<unsigned, std::vector<uint8_t>> data_;
    std::map<unsigned, bool> data_error_;
};

struct FieldCheck {
    TopBench& bench;
    const char* scenario;
    size_t index;
    unsigned mismatches = 0;

    void same(const char* name, uint64_t want, uint64_t seen) {
        bench.result.count_check();
        if (want == seen) return;
        ++mismatches;
        bench.result.fail("%s burst %zu: %s 0x%" PRIx64 ", expected 0x%" PRIx64, scenario, index, name, seen, want);
    }
};

// six-bit LLR k of a stream of 48-byte groups, bit j of a group at bit j mod 8 of byte j / 8
inline int llr_at(const std::vector<uint8_t>& bytes, size_t k) {
    const size_t bit = (k / 64) * 384 + (k % 64) * 6;
    unsigned value = 0;
    for (int b = 0; b < 6; ++b) value |= unsigned((bytes[(bit + b) / 8] >> ((bit + b) % 8)) & 1u) << b;
    return value >= 32 ? int(value) - 64 : int(value);
}

inline unsigned bits_per_symbol(unsigned cls) {
    static const unsigned bits[] = {0, 1, 2, 3, 4, 5, 4, 6};
    return cls < 8 ? bits[cls] : 0;
}

inline unsigned class_code(const std::string& modulation) {
    static const char* names[] = {"none", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    for (unsigned cls = 1; cls < 8; ++cls) {
        if (modulation == names[cls]) return cls;
    }
    return 0;
}

inline void compare_table(TopBench& bench, const char* scenario, const TkdPsdTable& want, uint32_t status, uint32_t floor,
                   const std::vector<Entry>& entries) {
    bench.result.count_check();
    if (field(status, 0, 5) != want.count || field(status, 8, 1) != unsigned(want.overflow)) {
        bench.result.fail("%s: DET_STATUS 0x%08x, model count %u overflow %d", scenario, status, want.count,
                          want.overflow);
    }
    bench.result.count_check();
    if (field(floor, 0, 12) != want.floor) {
        bench.result.fail("%s: PSD_FLOOR 0x%03x, model 0x%03x", scenario, field(floor, 0, 12), want.floor);
    }
    for (unsigned e = 0; e < 16 && e < entries.size(); ++e) {
        const TkdPsdEntry& model = want.entries[e];
        const unsigned centre = unsigned(entries[e].centre) & 0xFFF;
        bench.result.count_check();
        if (centre != model.center || entries[e].width != model.width || entries[e].power != model.power) {
            bench.result.fail("%s: entry %u centre 0x%03x width %u power 0x%03x, model 0x%03x %u 0x%03x", scenario, e,
                              centre, entries[e].width, entries[e].power, model.center, model.width, model.power);
        }
    }
}

// the model's record of bursts first to first + count - 1 as tkd_dma merges them
inline tkd_block::Burst merged(const std::vector<tkd_block::Burst>& bursts, size_t first, size_t count) {
    tkd_block::Burst result = bursts[first];
    if (count <= 1) return result;
    tkd_block::BurstRecord& record = result.record;
    for (size_t k = first + 1; k < first + count; ++k) {
        const tkd_block::BurstRecord& later = bursts[k].record;
        record.rate = later.rate;
        record.offset = later.offset;
        record.snr = later.snr;
        record.cls = later.cls;
        record.dcode = later.dcode;
        record.epoch = later.epoch;
        record.sample_count += later.sample_count;
        record.symbol_count += later.symbol_count;
        record.first_drop += later.first_drop;
        record.snr_low |= later.snr_low;
        record.reclass |= later.reclass;
        record.short_window |= later.short_window;
        record.error |= later.error;
        record.acquisition |= later.acquisition;
        record.reject |= later.reject;
        result.llr_bytes.insert(result.llr_bytes.end(), bursts[k].llr_bytes.begin(), bursts[k].llr_bytes.end());
    }
    record.burst_count = unsigned(std::min<size_t>(count, 255));
    record.merged = true;
    return result;
}

// returns 1 on any difference, after printing the first differing LLR
inline unsigned compare_burst(TopBench& bench, const char* scenario, size_t index, const tkd_block::Burst& want,
                       const BurstCollector::Seen& seen) {
    const tkd_block::BurstRecord& w = want.record;
    const Record& r = seen.record;
    FieldCheck check{bench, scenario, index};
    check.same("TIMESTAMP", w.timestamp, r.timestamp);
    check.same("FIRST_SEQ", w.first_seq, r.first_seq);
    check.same("SAMPLE_COUNT", w.sample_count, r.sample_count);
    check.same("FIRST_SYMBOL", w.first_symbol, r.first_symbol);
    check.same("SYMBOL_COUNT", w.symbol_count, r.symbol_count);
    check.same("RATE", w.rate, r.rate);
    check.same("OFFSET", w.offset, r.offset);
    check.same("SNR", uint16_t(w.snr), uint16_t(r.snr));
    check.same("BURST", w.burst, r.burst);
    check.same("BURST_COUNT", w.burst_count, r.burst_count);
    check.same("SNR_LOW", w.snr_low, r.snr_low);
    check.same("RECLASS", w.reclass, r.reclass);
    check.same("SHORT", w.short_window, r.short_window);
    check.same("ERROR", w.error, r.error);
    check.same("ACQUISITION", w.acquisition, r.acquisition);
    check.same("REJECT", w.reject, r.reject);
    check.same("MERGED", w.merged, r.merged);
    check.same("EPOCH", w.epoch, r.epoch);
    check.same("CLASS", w.cls, r.cls);
    check.same("LANE", w.lane, r.lane);
    check.same("DCODE", w.dcode, r.dcode);

    // dropped groups depend on descriptor traffic, so only the groups before the first drop are compared
    if (r.truncated) {
        std::printf("  %s burst %zu: TRUNCATED, %u groups dropped after %u\n", scenario, index, r.drop_count,
                    r.first_drop);
        check.same("FIRST_DROP", 1, r.first_drop <= w.first_drop);
    } else {
        check.same("FIRST_DROP", w.first_drop, r.first_drop);
        check.same("DROP_COUNT", 0, r.drop_count);
    }
    const size_t bytes = r.truncated ? size_t(r.first_drop) * 48 : want.llr_bytes.size();
    bench.result.count_check();
    if (seen.data_error) {
        ++check.mismatches;
        bench.result.fail("%s burst %zu: a data descriptor completed with ERROR", scenario, index);
    } else if (seen.llr_bytes.size() < bytes || want.llr_bytes.size() < bytes ||
               (!r.truncated && seen.llr_bytes.size() != bytes)) {
        ++check.mismatches;
        bench.result.fail("%s burst %zu: %zu LLR bytes written, model %zu", scenario, index, seen.llr_bytes.size(),
                          want.llr_bytes.size());
    } else {
        for (size_t llr = 0; llr < bytes / 48 * 64; ++llr) {
            const int want_llr = llr_at(want.llr_bytes, llr);
            const int seen_llr = llr_at(seen.llr_bytes, llr);
            if (want_llr == seen_llr) continue;
            ++check.mismatches;
            const unsigned bits = bits_per_symbol(w.cls);
            bench.result.fail("%s burst %zu: LLR %zu, lane symbol %zu, %d, expected %d", scenario, index, llr,
                              size_t(w.first_symbol) + (bits ? llr / bits : 0), seen_llr, want_llr);
            break;
        }
    }
    return check.mismatches ? 1 : 0;
}

}  // namespace tkd
