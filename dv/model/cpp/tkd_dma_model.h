#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

namespace tkd {

constexpr int kDmaLanes = 8;
constexpr int kDmaFifoBeats = 64;
constexpr int kDmaGroupBeats = 3;
constexpr int kDmaStoreEntries = 4;
constexpr int kDmaMaxBurst = 16;
constexpr int kDmaBeatBytes = 16;
constexpr int kDmaRecordBytes = 48;
constexpr uint64_t kDmaPage = 4096;

using DmaBeat = std::array<uint8_t, kDmaBeatBytes>;

struct DmaFields {
    int lane = 0;
    int epoch = 0;
    uint16_t burst = 0;
    bool token = true;
    uint64_t timestamp = 0;
    uint32_t first_seq = 0;
    uint32_t sample_count = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    int cls = 0;
    int dcode = 0;
    bool acquisition = false;
    bool reject = false;
    bool error = false;
};

struct DmaToken {
    uint16_t burst = 0;
    uint32_t first = 0;
    uint32_t count = 0;
    uint16_t snr = 0;
    int cls = 0;
    int pad = 0;
    int flags = 0;
};

struct DmaRecord {
    uint64_t timestamp = 0;
    uint32_t first_seq = 0;
    uint32_t sample_count = 0;
    uint32_t first_symbol = 0;
    uint32_t symbol_count = 0;
    uint32_t first_drop = 0;
    uint32_t drop_count = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    uint16_t snr = 0;
    uint16_t burst = 0;
    uint32_t burst_count = 1;
    bool snr_low = false;
    bool reclass = false;
    bool short_window = false;
    int epoch = 0;
    int cls = 0;
    int lane = 0;
    bool truncated = false;
    bool error = false;
    bool acquisition = false;
    bool reject = false;
    bool merged = false;
    int dcode = 0;

    std::array<uint8_t, kDmaRecordBytes> bytes() const;
};

struct DmaCompletion {
    uint32_t index = 0;
    uint64_t addr = 0;
    bool record = false;
    bool last = false;
    bool error = false;
    bool truncated = false;
    uint16_t burst = 0;
    uint32_t bytes = 0;
    uint32_t seq = 0;
    uint32_t len = 0;
    int epoch = 0;
    std::vector<uint8_t> content;
};

enum class DmaWriteKind { kData, kRecord, kCompletion };

struct DmaWrite {
    DmaWriteKind kind = DmaWriteKind::kData;
    uint64_t addr = 0;
    int epoch = 0;
    std::vector<DmaBeat> beats;
};

struct DmaDescriptor {
    uint64_t addr = 0;
    uint32_t len = 0;
};

// unpacked completion word as read back from the ring
struct DmaCompletionWord {
    uint64_t addr = 0;
    bool done = false;
    bool record = false;
    bool last = false;
    bool error = false;
    bool truncated = false;
    uint16_t burst = 0;
    uint32_t bytes = 0;
    uint32_t seq = 0;
};

DmaCompletionWord dma_unpack_completion(const DmaBeat& beat);
void dma_pack_descriptor(const DmaDescriptor& descriptor, DmaBeat& beat);

// FIFO beats and record entries are freed by the caller from the W beats it sees, because the
// model has no bus timing of its own.
class TkdDmaModel {
  public:
    TkdDmaModel();

    void ring_enable(int lane, uint64_t base, int log2_size);
    void post_descriptor(int lane, const DmaDescriptor& descriptor);
    void descriptors_fetched(int lane, uint64_t first, int count);
    void set_epoch(int lane, int epoch);

    // input stream, return true when the beat is taken
    bool data_beat(int lane, int epoch, int beat_index, const DmaBeat& beat);
    bool record_beat(int lane, int epoch, const DmaToken& token);
    bool fields(const DmaFields& fields);

    // releases seen at the memory port
    void beats_sent(int lane, int count);
    void record_done(int lane);

    // SLVERR or DECERR on a data or record write at addr, before the completion of its buffer
    void write_error(int lane, uint64_t addr);

    // an error response stops the lane only when its transaction carries the lane's epoch
    bool error_stops(int lane, int epoch) const { return epoch == lanes_[lane].epoch; }

    // next data or record burst of the lane
    std::optional<DmaWrite> next_write(int lane) const;
    bool take_write(int lane);

    bool completion_pending(int lane) const;
    std::optional<DmaCompletion> pop_completion(int lane);

    // stopping state, entered for an error response or a lane reset
    void stop(int lane);
    void close_stopped(int lane);
    void leave_stop(int lane);

    int fifo_held(int lane) const { return lanes_[lane].fifo_held; }
    int store_used(int lane) const { return int(lanes_[lane].entries.size()); }
    uint64_t drops(int lane) const { return lanes_[lane].drops_total; }
    int merges(int lane) const { return lanes_[lane].merges; }
    bool has_open_entry(int lane) const;
    bool holds_output(int lane) const;
    std::string describe(int lane) const;

  private:
    struct Entry {
        DmaRecord record;
        bool open = false;
        uint64_t end_burst = 0;
    };

    struct BurstEnd {
        uint64_t end_beat = 0;
        bool truncated = false;
    };

    struct Lane {
        bool enabled = false;
        uint64_t ring_base = 0;
        int log2_size = 0;
        std::deque<DmaDescriptor> posted;
        uint64_t posted_total = 0;
        uint64_t fetched = 0;
        uint64_t used = 0;
        uint64_t completions = 0;
        int epoch = 0;
        bool stopping = false;

        int fifo_held = 0;
        bool dropping = false;
        bool group_taken = false;
        uint32_t burst_groups = 0;
        uint32_t burst_first_drop = 0;
        uint32_t burst_drops = 0;
        uint64_t drops_total = 0;

        std::deque<DmaFields> fields;
        std::optional<DmaToken> token;
        int token_epoch = 0;
        std::optional<DmaRecord> token_drops;
        uint64_t token_end = 0;

        std::deque<DmaBeat> data;
        uint64_t data_base = 0;
        uint64_t data_total = 0;
        std::deque<BurstEnd> burst_ends;
        uint64_t bursts_ended = 0;
        uint64_t bursts_written = 0;

        std::deque<Entry> entries;
        int entries_written = 0;
        int merges = 0;

        uint64_t written = 0;
        uint16_t next_burst = 0;
        bool burst_restart = false;
        uint16_t cur_burst = 0;
        int cur_epoch = 0;
        uint32_t cur_beats = 0;
        int record_beats = 0;
        bool full_waiting = false;
        std::deque<DmaCompletion> done;
        std::vector<uint8_t> cur_content;
        std::vector<uint64_t> error_writes;
    };

    std::array<Lane, kDmaLanes> lanes_;

    void join(Lane& lane, const DmaFields& fields, const DmaToken* token, const DmaRecord& drops, uint64_t end_beat);
    void try_join(Lane& lane);
    const DmaDescriptor* descriptor_at(const Lane& lane, uint64_t absolute) const;
    void complete(Lane& lane, bool record, bool last, bool error, bool truncated, uint16_t burst,
                  uint32_t bytes, std::vector<uint8_t> content);
    void settle_full(Lane& lane, bool more_data);
    uint16_t data_burst(const Lane& lane) const;
    int data_epoch(const Lane& lane) const;
    void restart_burst(Lane& lane);
};

}  // namespace tkd
