#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

namespace tkd_llr {

constexpr int kLanes = 8;
constexpr int kGroup = 64;
constexpr int kM2m4Window = 1024;
constexpr int kMonitorWindow = 256;
constexpr int64_t kMonitorNoiseFloor = 32;
constexpr unsigned kMonitorLabels = 8;
// windows after a restart that are not judged
constexpr uint64_t kMonitorLead = 1;
// apsk lock rule: blocks of eight windows, the first two after a restart not judged, and the least fraction of
// outer-ring symbols near their decision in 1/64 for 16APSK and 32APSK
constexpr uint64_t kLockBlock = 8;
constexpr uint64_t kLockLead = 2;
constexpr unsigned kLockFraction16 = 38;
constexpr unsigned kLockFraction32 = 45;

enum Class : unsigned {
    kNone = 0,
    kBpsk = 1,
    kQpsk = 2,
    k8psk = 3,
    k16apsk = 4,
    k32apsk = 5,
    k16qam = 6,
    k64qam = 7,
    kReject = 15,
};

// symbol token flag bits
constexpr unsigned kFlagAcq = 1u << 0;
constexpr unsigned kFlagBoundary = 1u << 1;
constexpr unsigned kFlagBlock = 1u << 2;
constexpr unsigned kFlagMark = 1u << 3;

// record flag bits
constexpr unsigned kRecordAcq = 1u << 0;
constexpr unsigned kRecordSnrLow = 1u << 1;
constexpr unsigned kRecordReclass = 1u << 2;
constexpr unsigned kRecordShort = 1u << 3;

constexpr unsigned kReasonError = 1;
constexpr unsigned kReasonPoints = 2;

struct Symbol {
    int16_t re = 0;
    int16_t im = 0;
    unsigned dec = 0;
    unsigned cls = kNone;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned flags = 0;
};

struct Beat {
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned kind = 0;
    unsigned beat = 0;
    std::array<uint32_t, 4> data{};
    bool operator==(const Beat& other) const {
        return lane == other.lane && epoch == other.epoch && kind == other.kind && beat == other.beat &&
               data == other.data;
    }
};

struct Request {
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned reason = 0;
    // window error sum and its threshold, not part of the request token
    uint64_t error = 0;
    int64_t threshold = 0;
    bool operator==(const Request& other) const {
        return seq == other.seq && epoch == other.epoch && lane == other.lane && reason == other.reason;
    }
};

struct Record {
    unsigned burst = 0;
    uint32_t first = 0;
    uint32_t count = 0;
    int snr = 0;
    unsigned cls = 0;
    unsigned pad = 0;
    unsigned flags = 0;
};

// lane inputs as they stand when a burst starts
struct LaneSettings {
    unsigned gain = 0x10;
    unsigned noise_mant = 0x8000;
    unsigned noise_exp = 20;
    std::array<int, 2> r16{0x196A, 0x486E};
    std::array<int, 3> r32{0x0F81, 0x2C09, 0x51B7};
};

struct GlobalSettings {
    unsigned err_th = 0x20;
    int snr_low = 0x0600;
    unsigned k16 = 0x53D3;
    unsigned k32 = 0x6D14;
};

using Point = std::pair<int, int>;

// arithmetic helpers of the conventions
int64_t rnd(int64_t x, int s);
int64_t sat(int64_t x, int w);
int64_t usat(int64_t x, int w);
int bitlen(uint64_t x);
uint64_t isqrt(uint64_t x);
int log2q6(uint64_t v);
void reciprocal(uint32_t x, uint32_t& mant, int& exp, bool& zero);

unsigned bits_per_symbol(unsigned cls);
bool produces_llrs(const Symbol& symbol);
std::vector<Point> points(unsigned cls, const LaneSettings& settings);
unsigned slice(const std::vector<Point>& table, int re, int im);
void demap(const std::vector<Point>& table, unsigned nbits, int re, int im, unsigned scale, int* llr);
unsigned scale_from(uint64_t n_value, unsigned gain);
unsigned scale_from_noise(unsigned mant, unsigned exp, unsigned gain);
unsigned kappa_k(unsigned cls, const GlobalSettings& global);

class Model {
  public:
    Model();
    void reset();
    void set_global(const GlobalSettings& global) { global_ = global; }

    // one symbol token with the lane inputs of its cycle
    void symbol(const Symbol& symbol, unsigned sch_epoch, const LaneSettings& settings);
    void close(unsigned lane);

    std::deque<Beat> beats;
    std::deque<Request> requests;
    std::vector<Record> records;

  private:
    struct Lane {
        bool epoch_valid = false;
        unsigned epoch = 0;
        bool burst_open = false;
        LaneSettings settings;
        GlobalSettings global;
        unsigned burst = 0;
        uint32_t symbol_index = 0;
        uint32_t first = 0;
        uint32_t count = 0;
        bool reclass = false;

        std::array<int, 2> r16{};
        std::array<int, 3> r32{};
        unsigned llr_cls = kNone;
        std::vector<int> group;

        uint64_t llr_symbols = 0;
        uint64_t m2s = 0;
        uint64_t m4s = 0;
        bool from_window = false;
        int snr = 0;
        unsigned scale = 0;
        // results of windows w waiting for the first symbol of window w + 2
        std::deque<std::pair<uint64_t, std::pair<unsigned, int>>> pending;

        // the monitor runs on across boundaries and restarts at an epoch start and in a block
        bool in_block = false;
        bool skip_window = false;
        uint64_t monitor_symbols = 0;
        uint64_t error_sum = 0;
        std::array<unsigned, kMonitorLabels> counts{};
        unsigned outer_count = 0;
        unsigned near_count = 0;
    };

    void start_epoch(Lane& lane, unsigned epoch, const LaneSettings& settings);
    LaneSettings latched(const Lane& lane) const;
    void start_burst(Lane& lane, const LaneSettings& settings);
    void end_burst(unsigned lane_index);
    void push_group(unsigned lane_index, const std::vector<int>& group);
    void restart_monitor(Lane& lane);
    void monitor(Lane& lane, const Symbol& symbol);
    void m2m4(Lane& lane, const Symbol& symbol);

    GlobalSettings global_;
    std::array<Lane, kLanes> lanes_;
};

}  // namespace tkd_llr
