#pragma once

#include <cstdint>
#include <deque>
#include <vector>

struct TkdLaneSample {
    int32_t i = 0;
    int32_t q = 0;
    uint32_t seq = 0;
    uint32_t epoch = 0;
};

struct TkdLaneTuning {
    bool enable = false;
    uint32_t word = 0;
    unsigned dcode = 0;
    uint32_t gain = 0;
    uint32_t epoch = 0;
};

// one lane of tkd_ddc, advanced by valid adc beats
class TkdDdcLaneModel {
  public:
    TkdDdcLaneModel();

    void commit(const TkdLaneTuning& tuning);
    void lane_reset();

    // returns true with a lane sample when the beat completes one
    bool push(int xi, int xq, TkdLaneSample* out);

    bool enabled() const { return tuning_.enable; }
    unsigned dcode() const { return tuning_.dcode; }
    unsigned decimation() const { return 4u << tuning_.dcode; }

    static int32_t sine(unsigned index);
    static int32_t cosine(unsigned index);
    static const std::vector<int64_t>& halfband(int which);
    static const std::vector<int64_t>& droop(unsigned dcode);

  private:
    struct Complex {
        int64_t i = 0;
        int64_t q = 0;
    };

    void clear();
    bool cic(const Complex& in, Complex* out);
    static bool fir_decimate(std::deque<Complex>& history, uint64_t& count, const std::vector<int64_t>& taps,
                             const Complex& in, Complex* out);

    TkdLaneTuning tuning_;
    uint32_t phase_ = 0;
    std::vector<int64_t> cic_taps_;
    std::deque<Complex> cic_history_;
    uint64_t cic_count_ = 0;
    std::deque<Complex> hb1_history_;
    uint64_t hb1_count_ = 0;
    std::deque<Complex> hb2_history_;
    uint64_t hb2_count_ = 0;
    std::deque<Complex> droop_history_;
    uint32_t seq_ = 0;
};

class TkdDdcModel {
  public:
    explicit TkdDdcModel(int lanes) : lanes_(lanes) {}
    TkdDdcLaneModel& lane(int index) { return lanes_[index]; }
    int lanes() const { return int(lanes_.size()); }

  private:
    std::vector<TkdDdcLaneModel> lanes_;
};

int64_t tkd_rnd(int64_t value, int shift);
int64_t tkd_sat16(int64_t value);
