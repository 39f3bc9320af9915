#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace tkd_cap {

constexpr int kLanes = 8;
constexpr int kWordSamples = 8;
constexpr int kMemWords = 4096;
constexpr int kUnitWords = 128;
constexpr int kUnitSamples = 1024;
constexpr int kUnits = 32;
constexpr int kMinUnits = 2;
constexpr int kFifoSamples = 16;
constexpr int kReadCredit = 8;

// latencies in cycles from the latency table
constexpr int kReadToReady = 3;
constexpr int kReadToPair = 3;
constexpr int kPopToValid = 1;
constexpr int kCommandToDone = 1;

// a full write buffer waits at most 7 cycles, and its word reaches it 2 cycles after the last sample
constexpr int kWriteWaitMax = 9;
constexpr int kBacklogLag = 3;

// the held ring frees once no read of the lane is in the two-cycle read pipeline, and the pulse follows
constexpr int kReleaseSlack = 4;

// bounds where the page gives no figure
constexpr int kDemodWaitMax = 24;
constexpr int kAnalysisStall = 64;

enum Op : unsigned {
    kOpRestart = 0,
    kOpDemod = 1,
    kOpBnd = 2,
    kOpBlock = 3,
    kOpResume = 4,
    kOpEnd = 5,
    kOpReset = 6,
    kOpRing = 7
};

enum Kind : unsigned { kCommit = 0, kPause = 1, kEnd = 2 };

constexpr unsigned kFlagBoundary = 1;
constexpr unsigned kFlagBlock = 2;

enum class Phase { kIdle, kCapture, kSkip, kRun, kStop, kReset };
const char* phase_name(Phase phase);

inline bool seq_before(uint32_t a, uint32_t b) { return int32_t(a - b) < 0; }

struct Sample {
    uint16_t i = 0;
    uint16_t q = 0;
    uint32_t seq = 0;
    unsigned epoch = 0;
    unsigned flags = 0;
    uint32_t cpx() const { return uint32_t(i) | uint32_t(q) << 16; }
};

struct Command {
    bool valid = false;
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
};

struct Inputs {
    std::array<bool, kLanes> sample_valid{};
    std::array<Sample, kLanes> sample{};
    Command command;
    bool ana_start = false;
    unsigned ana_lane = 0;
    bool ana_abort = false;
    bool cyc_next = false;
    bool pop = false;
    unsigned pop_lane = 0;
};

// one access of the capture sram, seen at the wrapper ports
struct Access {
    bool valid = false;
    bool write = false;
    unsigned addr = 0;
    std::array<uint32_t, kWordSamples> data{};
};

struct Outputs {
    std::array<bool, kLanes> ready{};
    bool tim_valid = false;
    unsigned tim_lane = 0;
    Sample tim_sample;
    bool cyc_valid = false;
    uint32_t cyc_even = 0;
    uint32_t cyc_odd = 0;
    bool cyc_first = false;
    bool cyc_last = false;
    unsigned cyc_lane = 0;
    unsigned cyc_epoch = 0;
    bool ana_busy = false;
    bool cmd_done = false;
    bool cmd_accept = false;
    std::array<unsigned, kLanes> epoch{};
    std::array<bool, kLanes> capture_done{};
    std::array<bool, kLanes> boundary{};
    std::array<bool, kLanes> overflow{};
    std::array<bool, kLanes> drained{};
    std::array<uint32_t, kLanes> wr_seq{};
    std::array<unsigned, kLanes> backlog{};
    std::array<bool, kLanes> reg_overflow{};
    std::array<bool, kLanes> reg_release{};
};

struct Ring {
    unsigned base = 0;
    unsigned quota = 0;
    bool valid() const { return quota != 0; }
    bool contains(unsigned addr) const {
        return valid() && addr >= base * kUnitWords && addr < (base + quota) * kUnitWords;
    }
};

bool overlap(const Ring& a, const Ring& b);

// a pulse that must come once within [lo, hi], or may come there when optional
struct Window {
    bool active = false;
    bool optional = false;
    long lo = 0;
    long hi = 0;
    void open(long from, long to, bool maybe = false) {
        active = true;
        optional = maybe;
        lo = from;
        hi = to;
    }
};

struct Word {
    bool capture = false;
    unsigned index = 0;
    uint32_t first = 0;
    std::array<Sample, kWordSamples> samples{};
    long complete = 0;
    bool optional = false;
};

struct Queued {
    Sample sample;
    long arrival = 0;
};

struct Pair {
    unsigned lane = 0;
    unsigned epoch = 0;
    uint32_t even = 0;
    uint32_t odd = 0;
    bool first = false;
    bool last = false;
    long earliest = 0;
    bool read_start = false;
};

struct Lane {
    Phase phase = Phase::kIdle;
    unsigned epoch = 0;
    unsigned tune_epoch = 0;
    uint32_t start = 0;
    uint32_t anchor = 0;
    unsigned clen = 0;
    unsigned capture_len = 2048;
    bool restarted = false;
    bool started = false;
    uint32_t capture_first = 0;
    uint32_t wr_seq = 0;
    uint32_t accepted = 0;
    uint32_t accepted_cap = ~0u;
    std::deque<unsigned> backlog_history;
    std::vector<Sample> staging;
    std::deque<Word> words;
    std::vector<Sample> capture;
    std::vector<Sample> post;
    unsigned capture_written = 0;
    bool capture_stored = false;
    bool cap_held = false;
    bool cap_in_ring = false;
    uint32_t wr_top = 0;
    bool rd_en = false;
    uint32_t rd_seq = 0;
    bool bnd_valid = false;
    uint32_t bnd = 0;
    unsigned bnd_kind = 0;
    bool blk_valid = false;
    uint32_t blk = 0;
    bool paused = false;
    bool ended = false;
    // phase after the reader's request of the cycle and before its samples, which BND and BLOCK see
    Phase command_phase = Phase::kIdle;
    bool drained_seen = false;
    std::deque<Queued> fifo;
    std::deque<long> reads;
    long last_read = -10;
    int eligible_cycles = 0;
    long last_pop = -10;
    Ring active;
    Ring pending;
    // a RESTART can leave an old ring held when a RESET follows before its release
    std::vector<Ring> held;
    Window capture_done;
    Window drained;
    Window release;
    long boundary_due = -1;
    uint32_t popped = 0;
    // registered state of the last cycles, newest last, for the overflow check
    struct History {
        uint32_t rd_seq = 0;
        bool cap_held = false;
        bool cap_in_ring = false;
    };
    std::deque<History> history;
    long overflow_count = 0;
};

struct Analysis {
    bool active = false;
    unsigned lane = 0;
    unsigned epoch = 0;
    unsigned reads = 0;
    unsigned total = 0;
    long start = 0;
    long last_read = 0;
    long stop = -1;
    long next = -1;
    long last_pair = 0;
    long idle_from = 0;
    std::deque<Pair> pairs;
};

struct Delivered {
    long cycle = 0;
    unsigned lane = 0;
    Sample sample;
};

class Model {
  public:
    Model();

    void reset(long cycle);
    void step(long cycle, const Inputs& in, const Outputs& out, const Access& access);
    void finish(long cycle, bool expect_idle_fifos);

    // command answers, from the state after the sram access of the cycle
    bool ring_free(const Ring& ring) const;

    const Lane& lane(unsigned index) const { return lanes_[index]; }
    const Analysis& analysis() const { return analysis_; }

    // cyc_cap_next exists on the unit, so the second pass waits for it
    bool next_port = false;

    std::vector<std::string> errors;
    long checks = 0;
    std::vector<Delivered> delivered;
    std::vector<Pair> pairs_seen;
    long writes = 0;
    long demod_reads = 0;
    long analysis_reads = 0;
    long overflows = 0;
    long refusals = 0;
    long ready_latency_checks = 0;
    long pair_latency_checks = 0;
    long accepts = 0;

  private:
    void error(long cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));
    void check(long cycle, bool condition, const char* what, unsigned lane);
    void check_outputs(long cycle, const Outputs& out);
    void check_window(long cycle, Window& window, bool seen, const char* what, unsigned lane);
    void take_overflow(long cycle, unsigned lane, const Outputs& out);
    void take_access(long cycle, const Access& access);
    void take_write(long cycle, const Access& access);
    void take_demod_read(long cycle, unsigned lane, unsigned addr);
    void take_analysis_read(long cycle, unsigned addr);
    void take_pop(long cycle, unsigned lane);
    void take_sample(long cycle, unsigned lane, const Sample& sample);
    void take_command(long cycle, const Command& command);
    void stop_analysis(long cycle);
    void end_lane(long cycle, unsigned lane);
    void clear_lane(Lane& lane);
    void maybe_drain(long cycle, unsigned lane);
    unsigned ring_words(const Lane& lane) const { return lane.active.quota * kUnitWords; }
    unsigned position(const Lane& lane, uint32_t first) const;
    unsigned address(const Lane& lane, const Word& word) const;
    bool needed(const Lane& lane, uint32_t first, uint32_t rd_seq, bool cap_held, bool cap_in_ring) const;
    unsigned fifo_available(const Lane& lane, long cycle) const;
    bool demod_eligible(const Lane& lane, long cycle) const;

    std::array<Lane, kLanes> lanes_;
    Analysis analysis_;
    std::deque<std::pair<long, Delivered>> tim_due_;
    bool done_due_ = false;
    long done_cycle_ = 0;
    bool accept_due_ = false;

    // an overflow at the edge of an accepted BND or BLOCK refuses it, which the pulse shows a cycle later
    struct Undo {
        bool valid = false;
        long cycle = 0;
        unsigned lane = 0;
        unsigned op = 0;
        bool was_valid = false;
        uint32_t index = 0;
        unsigned kind = 0;
    } undo_;
};

}  // namespace tkd_cap
