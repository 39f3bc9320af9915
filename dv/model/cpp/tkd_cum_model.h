#pragma once

#include <array>
#include <cstdint>
#include <vector>

// block floating point of the job engines, value m x 2^e
struct TkdBfp {
    int32_t m = 0;
    int32_t e = 0;
};

struct TkdBfpComplex {
    TkdBfp re;
    TkdBfp im;
};

inline bool operator==(const TkdBfp& a, const TkdBfp& b) { return a.m == b.m && a.e == b.e; }

int tkd_bitlen(uint64_t value);
TkdBfp tkd_bfp_norm(int64_t value, int64_t exponent);
TkdBfp tkd_bfp_mul(const TkdBfp& a, const TkdBfp& b);
TkdBfp tkd_bfp_kmul(const TkdBfp& a, int k);
TkdBfp tkd_bfp_add(const TkdBfp& a, const TkdBfp& b);
TkdBfp tkd_bfp_sub(const TkdBfp& a, const TkdBfp& b);
TkdBfp tkd_bfp_rec(const TkdBfp& a);
TkdBfp tkd_bfp_abs2(const TkdBfpComplex& c);
TkdBfpComplex tkd_bfp_cmul(const TkdBfpComplex& a, const TkdBfpComplex& b);
double tkd_bfp_value(const TkdBfp& a);

// tkd_recip result for x > 0: mant = floor(2^exp / x) in [2^15, 2^16)
void tkd_recip_value(uint64_t x, uint32_t& mant, int& exp);

// log2 in Q.6 of an unsigned integer, the L function of tkd_psd
int tkd_log2_q6(uint64_t value);

namespace tkd_cum {

constexpr int kLanes = 8;
constexpr int kNodes = 32;
constexpr int kFeatures = 11;
constexpr int kMaxWalk = 32;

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

enum Status : unsigned { kOk = 0, kStatusReject = 1, kShort = 2, kAbort = 3 };

enum Feature : unsigned { kC20 = 0, kC40, kC41, kC42, kC60, kC63, kC80, kNsr, kRatio, kL20, kL40 };

// symbol token flags
constexpr unsigned kFlagAcq = 1u << 0;
constexpr unsigned kFlagBoundary = 1u << 1;
constexpr unsigned kFlagBlock = 1u << 2;
constexpr unsigned kFlagMark = 1u << 3;

struct Symbol {
    int16_t re = 0;
    int16_t im = 0;
    unsigned epoch = 0;
    unsigned lane = 0;
    unsigned flags = 0;
};

constexpr int kLags = 4;

// the fifteen block sums of the scaled symbols y 2^shift, with p2 and p4 of the last four counted symbols of the
// block for the lag terms (newest first)
struct Sums {
    unsigned shift = 0;
    int64_t p2_re = 0, p2_im = 0, q = 0;
    int64_t p4_re = 0, p4_im = 0, m41_re = 0, m41_im = 0, q2 = 0;
    int64_t p6_re = 0, p6_im = 0, q3 = 0;
    int64_t p8_re = 0, p8_im = 0;
    int64_t l2 = 0, l4 = 0;
    std::array<int64_t, kLags> h2_re{}, h2_im{}, h4_re{}, h4_im{};
};

void accumulate(Sums& sums, int16_t re, int16_t im);

struct Block {
    Sums sums;
    unsigned ncode = 0;
    unsigned count = 0;
    bool is_short = false;
};

// per-lane context of the unit as seen from tkd_sch
struct LaneSettings {
    unsigned epoch = 0;
    unsigned floor = 0;
    unsigned fcode = 0;
    unsigned gain = 256;
    unsigned dcode = 0;
    uint32_t rate = 0x40000000u;
    unsigned ncode = 2;
    unsigned eqg_mant = 0;
    unsigned eqg_exp = 0;
};

struct Result {
    unsigned cls = kReject;
    unsigned noise_mant = 0;
    unsigned noise_exp = 0;
    unsigned gain = 0;
    unsigned leaf = 0;
    unsigned status = kStatusReject;
    unsigned epoch = 0;
    unsigned lane = 0;

    // job internals for tests and reports
    bool c21s_positive = false;
    std::array<int, kFeatures> features{};
    TkdBfp s2;
    TkdBfp c21s;

    static Result unpack(uint64_t token);
};

bool same_result(const Result& expected, const Result& seen);

uint32_t node_word(unsigned feature, int threshold, unsigned below, unsigned at_or_above);
unsigned leaf_target(unsigned cls);
std::array<uint32_t, kNodes> default_tree();

TkdBfp noise_at_input(const LaneSettings& lane);
Result evaluate(const Sums& sums, unsigned ncode, bool is_short, const LaneSettings& lane,
                const std::array<uint32_t, kNodes>& tree, unsigned lane_index, unsigned epoch);
unsigned walk(const std::array<uint32_t, kNodes>& tree, const std::array<int, kFeatures>& features, unsigned& leaf);
unsigned gain_word(const TkdBfp& c21s);

constexpr unsigned kPeakWindow = 256;
constexpr unsigned kMaxShift = 7;

// block shift from the peak magnitude of the symbols before the block
unsigned block_shift(unsigned peak);

// symbol stream side of the unit, one lane
class LaneAccumulator {
  public:
    // returns true when the token closed a block
    bool token(const Symbol& symbol, unsigned ncode_in_force);
    void restart();
    const Block& closed() const { return closed_; }

  private:
    unsigned peak_recent_ = 0;
    unsigned peak_older_ = 0;
    unsigned peak_count_ = 0;
    bool open_ = false;
    Block current_;
    Block closed_;
};

}  // namespace tkd_cum
