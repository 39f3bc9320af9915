#pragma once

#include <deque>

#include "Vtkd_reg.h"
#include "tb_common.h"
#include "tkd_reg_model.h"
#include "tkd_regs.h"

namespace tkd {

inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

template <typename T>
uint64_t bits(const T& port, int lsb, int width) {
    return (static_cast<uint64_t>(port) >> lsb) & low_mask(width);
}

template <std::size_t N>
uint64_t bits(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        value |= uint64_t((port[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
}

template <typename T>
void put(T& port, int lsb, int width, uint64_t value) {
    const uint64_t mask = low_mask(width) << lsb;
    port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        const uint32_t one = 1u << (bit % 32);
        if ((value >> i) & 1)
            port[bit / 32] |= one;
        else
            port[bit / 32] &= ~one;
    }
}

struct WriteOp {
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    int aw_delay = 0;
    int w_delay = 0;
};

struct ReadOp {
    uint16_t addr = 0;
    int delay = 0;
};

struct ReadDone {
    uint16_t addr;
    uint32_t data;
    int resp;
};

// random hardware activity, probabilities per cycle
struct HwKnobs {
    double take = 0;
    double reset_done = 0;
    double event = 0;
    double release = 0;
    double level = 0;
    double publish = 0;
    double race = 0;
    double adc = 0.75;
};

class RegBench {
  public:
    RegBench(VerilatedContext* context, TbResult& result, uint64_t seed);
    ~RegBench();

    void tick();
    void ticks(int count);
    void start_reset();
    void end_reset();
    void reset(int cycles);
    bool idle() const;
    void wait_idle(int limit = 2000);

    // blocking accesses with zero delays, checked against the model
    uint32_t read(uint16_t addr, int* resp = nullptr);
    int write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
    // write whose address and data handshakes happen in the next tick, so it applies one tick later
    void write_now(uint16_t addr, uint32_t data);
    void read_now(uint16_t addr);

    uint32_t random_data(uint16_t addr);

    std::unique_ptr<Vtkd_reg> top;
    RegModel model;
    std::mt19937_64 rng;
    TbResult& result;
    VerilatedContext* context;

    long cycle = 0;
    bool in_reset = false;
    long since_release = -1;

    HwKnobs knobs;
    double p_bready = 1.0;
    double p_rready = 1.0;
    int max_delay = 0;
    bool quiet_in_reset_valids = true;
    bool lane_resets = true;

    RegHwInputs hw;
    RegHwInputs force;  // pulses added in the next tick

    std::deque<WriteOp> write_queue;
    std::deque<ReadOp> read_queue;
    std::deque<ReadDone> reads_done;
    std::deque<int> writes_done;

    // handshake record, for directed timing checks
    long last_aw_cycle = -1;
    long last_w_cycle = -1;
    long last_ar_cycle = -1;
    long last_apply_cycle = -1;
    long last_sample_cycle = -1;

    bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
    int below(int n) { return int(rng() % uint64_t(n)); }

  private:
    void plan_hw();
    void drive_master();
    void drive_ports();
    void check_outputs();
    void expect(bool condition, const char* what, int lane, uint64_t got, uint64_t want);
    void clear_bus();
    void trace(const RegAccess& write, const RegResult& write_result, const RegAccess& read,
               const RegResult& read_result);
    long trace_first = -1;
    long trace_last = -2;

    // master state
    bool write_active_ = false;
    WriteOp write_op_;
    long write_start_ = 0;
    bool aw_done_ = false;
    bool w_done_ = false;
    bool read_active_ = false;
    ReadOp read_op_;
    long read_start_ = 0;

    // slave view from the handshakes
    bool aw_full_ = false;
    bool w_full_ = false;
    uint16_t aw_addr_ = 0;
    uint32_t w_data_ = 0;
    uint8_t w_strb_ = 0;
    bool applied_ = false;
    bool b_pending_ = false;
    long b_cycle_ = 0;
    int b_resp_ = 0;
    bool ar_full_ = false;
    uint16_t ar_addr_ = 0;
    bool sampled_ = false;
    bool r_pending_ = false;
    long r_cycle_ = 0;
    RegResult r_expected_;

    std::array<int, kRegLanes> reset_high_{};
};

}  // namespace tkd
