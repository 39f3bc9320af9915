#include "tkd_cum_model.h"

#include <algorithm>
#include <cmath>

namespace {

int64_t shift_right(int64_t value, int64_t amount) {
    if (amount <= 0) return value;
    return amount >= 63 ? (value < 0 ? -1 : 0) : (value >> amount);
}

int nb(int64_t value) { return tkd_bitlen(uint64_t(value >= 0 ? value : ~value)); }

int64_t rnd(int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; }

int64_t sat(int64_t value, int width) {
    const int64_t top = (int64_t(1) << (width - 1)) - 1;
    return std::min(top, std::max(-top - 1, value));
}

const std::array<int, 64>& log2_table() {
    static std::array<int, 64> table = [] {
        std::array<int, 64> t{};
        for (int m = 0; m < 64; ++m) t[m] = int(std::floor(64.0 * std::log2(1.0 + m / 64.0) + 0.5));
        return t;
    }();
    return table;
}

}  // namespace

int tkd_bitlen(uint64_t value) {
    int bits = 0;
    while (value) {
        ++bits;
        value >>= 1;
    }
    return bits;
}

TkdBfp tkd_bfp_norm(int64_t value, int64_t exponent) {
    if (value == 0) return {};
    const int64_t s = nb(value) - 15;
    int64_t mant = s >= 0 ? (value >> s) : (value << -s);
    int64_t exp = exponent + s;
    if (exp < -128) return {};
    if (exp > 127) return {mant < 0 ? -32768 : 32767, 127};
    return {int32_t(mant), int32_t(exp)};
}

TkdBfp tkd_bfp_mul(const TkdBfp& a, const TkdBfp& b) { return tkd_bfp_norm(int64_t(a.m) * b.m, int64_t(a.e) + b.e); }

TkdBfp tkd_bfp_kmul(const TkdBfp& a, int k) { return tkd_bfp_norm(int64_t(a.m) * k, a.e); }

// a zero operand gives the other one renormalized, because -(-2^15) needs it
TkdBfp tkd_bfp_add(const TkdBfp& a, const TkdBfp& b) {
    if (a.m == 0) return tkd_bfp_norm(b.m, b.e);
    if (b.m == 0) return tkd_bfp_norm(a.m, a.e);
    const int64_t top = std::max(a.e, b.e);
    const int64_t sum = shift_right(int64_t(a.m) << 16, top - a.e) + shift_right(int64_t(b.m) << 16, top - b.e);
    return tkd_bfp_norm(sum, top - 16);
}

TkdBfp tkd_bfp_sub(const TkdBfp& a, const TkdBfp& b) { return tkd_bfp_add(a, {-b.m, b.e}); }

TkdBfp tkd_bfp_rec(const TkdBfp& a) {
    if (a.m <= 0) return {};
    uint32_t mant = 0;
    int exp = 0;
    tkd_recip_value(uint64_t(a.m), mant, exp);
    return tkd_bfp_norm(mant, -int64_t(a.e) - exp);
}

TkdBfp tkd_bfp_abs2(const TkdBfpComplex& c) {
    return tkd_bfp_add(tkd_bfp_mul(c.re, c.re), tkd_bfp_mul(c.im, c.im));
}

TkdBfpComplex tkd_bfp_cmul(const TkdBfpComplex& a, const TkdBfpComplex& b) {
    return {tkd_bfp_sub(tkd_bfp_mul(a.re, b.re), tkd_bfp_mul(a.im, b.im)),
            tkd_bfp_add(tkd_bfp_mul(a.re, b.im), tkd_bfp_mul(a.im, b.re))};
}

double tkd_bfp_value(const TkdBfp& a) { return std::ldexp(double(a.m), a.e); }

void tkd_recip_value(uint64_t x, uint32_t& mant, int& exp) {
    mant = 0;
    exp = 0;
    if (x == 0) return;
    for (int e = 0; e < 100; ++e) {
        const unsigned __int128 quotient = (static_cast<unsigned __int128>(1) << e) / x;
        if (quotient >= (1u << 15)) {
            mant = uint32_t(quotient);
            exp = e;
            return;
        }
    }
}

int tkd_log2_q6(uint64_t value) {
    if (value == 0) return 0;
    const int e = tkd_bitlen(value) - 1;
    const uint64_t m = e >= 6 ? ((value >> (e - 6)) & 63) : ((value << (6 - e)) & 63);
    return 64 * e + log2_table()[m];
}

namespace tkd_cum {

namespace {

constexpr int kK0 = 3497;
constexpr int kBfloor[8] = {1082, 674, 436, 290, 196, 134, 93, 65};
constexpr int kLd = 6144;

int exp_table(int i) { return int(std::lround(32768.0 * std::exp2(i / 256.0))); }

int rs_table(int i) { return int(std::lround(262144.0 / std::sqrt(i + 0.5))); }

struct Cpx {
    int64_t re;
    int64_t im;
};

Cpx cprod(Cpx a, Cpx b) {
    return {sat(rnd(a.re * b.re - a.im * b.im, 15), 16), sat(rnd(a.re * b.im + a.im * b.re, 15), 16)};
}

int64_t rprod(int64_t a, int64_t b) { return sat(rnd(a * b, 15), 16); }

int to_q412(const TkdBfp& value) {
    if (value.m == 0) return 0;
    const int shift = value.e + 12;
    int64_t word;
    if (shift >= 0) word = shift >= 20 ? (value.m < 0 ? INT64_MIN / 2 : INT64_MAX / 2) : int64_t(value.m) << shift;
    else word = shift_right(value.m, -shift);
    return int(sat(word, 16));
}

// a moment of order k carries the block shift k times
TkdBfp moment(int64_t sum, int frac, unsigned ncode, int order, unsigned shift) {
    return tkd_bfp_norm(sum, -frac - 10 - int64_t(ncode) - int64_t(order) * shift);
}

TkdBfpComplex cmoment(int64_t re, int64_t im, int frac, unsigned ncode, int order, unsigned shift) {
    return {moment(re, frac, ncode, order, shift), moment(im, frac, ncode, order, shift)};
}

int64_t scaled(int16_t value, unsigned shift) { return sat(int64_t(value) * (int64_t(1) << shift), 16); }

unsigned magnitude(int16_t value) { return unsigned(value < 0 ? ~value : value) & 0x7FFFu; }

TkdBfpComplex scale(const TkdBfpComplex& c, const TkdBfp& r) { return {tkd_bfp_mul(c.re, r), tkd_bfp_mul(c.im, r)}; }

TkdBfpComplex kmul(const TkdBfpComplex& c, int k) { return {tkd_bfp_kmul(c.re, k), tkd_bfp_kmul(c.im, k)}; }

TkdBfpComplex csub(const TkdBfpComplex& a, const TkdBfpComplex& b) {
    return {tkd_bfp_sub(a.re, b.re), tkd_bfp_sub(a.im, b.im)};
}

TkdBfpComplex cadd(const TkdBfpComplex& a, const TkdBfpComplex& b) {
    return {tkd_bfp_add(a.re, b.re), tkd_bfp_add(a.im, b.im)};
}

}  // namespace

void accumulate(Sums& sums, int16_t re, int16_t im) {
    const Cpx y = {re, im};
    const Cpx p2 = cprod(y, y);
    const int64_t q = sat(rnd(int64_t(re) * re + int64_t(im) * im, 15), 16);
    const Cpx p4 = cprod(p2, p2);
    const Cpx m41 = {rprod(p2.re, q), rprod(p2.im, q)};
    const int64_t q2 = rprod(q, q);
    const Cpx p6 = cprod(p4, p2);
    const int64_t q3 = rprod(q2, q);
    const Cpx p8 = cprod(p4, p4);
    sums.p2_re += p2.re;
    sums.p2_im += p2.im;
    sums.q += q;
    sums.p4_re += p4.re;
    sums.p4_im += p4.im;
    sums.m41_re += m41.re;
    sums.m41_im += m41.im;
    sums.q2 += q2;
    sums.p6_re += p6.re;
    sums.p6_im += p6.im;
    sums.q3 += q3;
    sums.p8_re += p8.re;
    sums.p8_im += p8.im;

    // lag terms against the four counted symbols before this one
    int64_t h2_re = 0, h2_im = 0, h4_re = 0, h4_im = 0;
    for (int k = 0; k < kLags; ++k) {
        h2_re += sums.h2_re[k];
        h2_im += sums.h2_im[k];
        h4_re += sums.h4_re[k];
        h4_im += sums.h4_im[k];
    }
    sums.l2 += sat(rnd(p2.re * h2_re + p2.im * h2_im, 13), 19);
    sums.l4 += sat(rnd(p4.re * h4_re + p4.im * h4_im, 12), 19);
    for (int k = kLags - 1; k > 0; --k) {
        sums.h2_re[k] = sums.h2_re[k - 1];
        sums.h2_im[k] = sums.h2_im[k - 1];
        sums.h4_re[k] = sums.h4_re[k - 1];
        sums.h4_im[k] = sums.h4_im[k - 1];
    }
    sums.h2_re[0] = p2.re;
    sums.h2_im[0] = p2.im;
    sums.h4_re[0] = p4.re;
    sums.h4_im[0] = p4.im;
}

uint32_t node_word(unsigned feature, int threshold, unsigned below, unsigned at_or_above) {
    return (uint32_t(threshold) & 0xFFFFu) | ((feature & 0xFu) << 16) | ((below & 0x3Fu) << 20) |
           ((at_or_above & 0x3Fu) << 26);
}

unsigned leaf_target(unsigned cls) { return 0x20u | (cls & 0xFu); }

std::array<uint32_t, kNodes> default_tree() {
    auto q = [](double value) { return int(std::lround(value * 4096.0)); };
    std::array<uint32_t, kNodes> tree;
    tree.fill(0xBEF00000u);
    tree[0] = node_word(kNsr, q(4.0), 1, leaf_target(kReject));
    tree[1] = node_word(kL20, q(0.5), 2, leaf_target(kBpsk));
    tree[2] = node_word(kRatio, q(0.81), 3, 4);
    tree[3] = node_word(kL40, q(0.30), leaf_target(k8psk), leaf_target(kQpsk));
    tree[4] = node_word(kL40, q(0.15), 5, 6);
    tree[5] = node_word(kRatio, q(0.98), leaf_target(k16apsk), 7);
    tree[6] = node_word(kC42, q(-0.6512), leaf_target(k16qam), 8);
    tree[7] = node_word(kRatio, q(1.6), leaf_target(k32apsk), leaf_target(kReject));
    tree[8] = node_word(kC42, q(-0.40), leaf_target(k64qam), leaf_target(kReject));
    return tree;
}

TkdBfp noise_at_input(const LaneSettings& lane) {
    const int lg = tkd_log2_q6(lane.gain);
    const int64_t ls = 16 * int64_t(lane.floor) + kK0 + kBfloor[lane.fcode & 7] + 32 * (int64_t(lg) - 512) + kLd -
                       1024 * (int64_t(lane.dcode) + 32);
    const int64_t e = ls >> 10;
    const int i = int(((ls % 1024) + 1024) % 1024) >> 2;
    const TkdBfp nl = tkd_bfp_norm(exp_table(i), e - 15);
    const TkdBfp w = tkd_bfp_norm((int64_t(lane.rate) + (1 << 15)) >> 16, -14);
    const TkdBfp g = tkd_bfp_norm(lane.eqg_mant, int64_t(lane.eqg_exp) - 40);
    return tkd_bfp_mul(tkd_bfp_mul(nl, w), g);
}

unsigned walk(const std::array<uint32_t, kNodes>& tree, const std::array<int, kFeatures>& features, unsigned& leaf) {
    unsigned node = 0;
    for (int step = 0; step < kMaxWalk; ++step) {
        const uint32_t word = tree[node];
        const int threshold = int16_t(word & 0xFFFFu);
        const unsigned feature = (word >> 16) & 0xFu;
        const int value = feature < kFeatures ? features[feature] : 0;
        const unsigned target = value >= threshold ? (word >> 26) & 0x3Fu : (word >> 20) & 0x3Fu;
        leaf = node;
        if (target & 0x20u) return target & 0xFu;
        node = target & 0x1Fu;
    }
    return kReject;
}

unsigned gain_word(const TkdBfp& c21s) {
    int64_t m = c21s.m;
    int64_t e = c21s.e;
    if (e & 1) {
        m *= 2;
        e -= 1;
    }
    const int i = int(m >> 8);
    const int64_t shift = 8 + e / 2;
    int64_t value = rs_table(std::min(255, std::max(64, i)));
    if (shift >= 0) value = shift_right(value, shift);
    else value = -shift >= 20 ? 65535 : value << -shift;
    return unsigned(std::min<int64_t>(65535, std::max<int64_t>(0, value)));
}

Result evaluate(const Sums& sums, unsigned ncode, bool is_short, const LaneSettings& lane,
                const std::array<uint32_t, kNodes>& tree, unsigned lane_index, unsigned epoch) {
    Result result;
    result.lane = lane_index;
    result.epoch = epoch;
    result.cls = kReject;
    if (is_short) {
        result.status = kShort;
        return result;
    }

    // moments
    const unsigned shift = sums.shift;
    const TkdBfpComplex m20 = cmoment(sums.p2_re, sums.p2_im, 13, ncode, 2, shift);
    const TkdBfp m21 = moment(sums.q, 13, ncode, 2, shift);
    const TkdBfpComplex m40 = cmoment(sums.p4_re, sums.p4_im, 11, ncode, 4, shift);
    const TkdBfpComplex m41 = cmoment(sums.m41_re, sums.m41_im, 11, ncode, 4, shift);
    const TkdBfp m42 = moment(sums.q2, 11, ncode, 4, shift);
    const TkdBfpComplex m60 = cmoment(sums.p6_re, sums.p6_im, 9, ncode, 6, shift);
    const TkdBfp m63 = moment(sums.q3, 9, ncode, 6, shift);
    const TkdBfpComplex m80 = cmoment(sums.p8_re, sums.p8_im, 7, ncode, 8, shift);

    // four products per symbol, so the lag sums are divided by 4N
    const TkdBfp l2 = tkd_bfp_norm(sums.l2, -13 - 10 - int64_t(ncode) - 4 * int64_t(shift) - 2);
    const TkdBfp l4 = tkd_bfp_norm(sums.l4, -10 - 10 - int64_t(ncode) - 8 * int64_t(shift) - 2);

    // noise and normalizer
    result.s2 = noise_at_input(lane);
    result.c21s = tkd_bfp_sub(m21, result.s2);
    if (result.c21s.m <= 0) {
        result.status = kStatusReject;
        return result;
    }
    result.c21s_positive = true;
    const TkdBfp r = tkd_bfp_rec(result.c21s);
    const TkdBfp r2 = tkd_bfp_mul(r, r);
    const TkdBfp r3 = tkd_bfp_mul(r2, r);
    const TkdBfp r4 = tkd_bfp_mul(r2, r2);
    const TkdBfp r6 = tkd_bfp_mul(r4, r2);
    const TkdBfp r8 = tkd_bfp_mul(r4, r4);

    // cumulants
    const TkdBfpComplex a = tkd_bfp_cmul(m20, m20);
    const TkdBfpComplex c40 = csub(m40, kmul(a, 3));
    const TkdBfpComplex c41 = csub(m41, kmul(scale(m20, m21), 3));
    const TkdBfp d42 = tkd_bfp_sub(m42, tkd_bfp_abs2(m20));
    const TkdBfp v42 = tkd_bfp_kmul(tkd_bfp_mul(m21, m21), 2);
    const TkdBfp c42 = tkd_bfp_sub(d42, v42);
    const TkdBfpComplex c60 =
        cadd(csub(m60, kmul(tkd_bfp_cmul(m20, m40), 15)), kmul(tkd_bfp_cmul(a, m20), 30));
    const TkdBfp c63 = tkd_bfp_add(tkd_bfp_sub(m63, tkd_bfp_kmul(tkd_bfp_mul(m21, m42), 9)),
                                   tkd_bfp_kmul(tkd_bfp_mul(tkd_bfp_mul(m21, m21), m21), 12));
    const TkdBfpComplex c80 = csub(m80, kmul(tkd_bfp_cmul(m40, m40), 35));

    // 12 (-C42)^3 / C63^2, free of the normalizer
    const TkdBfp n42 = tkd_bfp_sub(v42, d42);
    const TkdBfp n12 = tkd_bfp_kmul(tkd_bfp_mul(tkd_bfp_mul(n42, n42), n42), 12);
    const TkdBfp ratio = tkd_bfp_mul(n12, tkd_bfp_rec(tkd_bfp_mul(c63, c63)));

    // features
    const TkdBfp nsr = tkd_bfp_mul(result.s2, r);
    result.features[kC20] = to_q412(tkd_bfp_mul(tkd_bfp_abs2(m20), r2));
    result.features[kC40] = to_q412(tkd_bfp_mul(tkd_bfp_abs2(c40), r4));
    result.features[kC41] = to_q412(tkd_bfp_mul(tkd_bfp_abs2(c41), r4));
    result.features[kC42] = to_q412(tkd_bfp_mul(c42, r2));
    result.features[kC60] = to_q412(tkd_bfp_mul(tkd_bfp_abs2(c60), r6));
    result.features[kC63] = to_q412(tkd_bfp_mul(c63, r3));
    result.features[kC80] = to_q412(tkd_bfp_mul(tkd_bfp_abs2(c80), r8));
    result.features[kNsr] = to_q412(nsr);
    result.features[kRatio] = to_q412(ratio);
    result.features[kL20] = to_q412(tkd_bfp_mul(l2, r2));
    result.features[kL40] = to_q412(tkd_bfp_mul(l4, r4));

    // decision
    // a leaf code outside the classes is a reject
    result.cls = walk(tree, result.features, result.leaf);
    if (result.cls < kBpsk || result.cls > k64qam) result.cls = kReject;
    result.status = result.cls == kReject ? kStatusReject : kOk;
    if (nsr.m > 0) {
        const int64_t exp = int64_t(nsr.e) + 31;
        if (exp > 63) {
            result.noise_mant = 65535;
            result.noise_exp = 63;
        } else if (exp >= 0) {
            result.noise_mant = unsigned(2 * nsr.m);
            result.noise_exp = unsigned(exp);
        }
    }
    result.gain = gain_word(result.c21s);
    return result;
}

Result Result::unpack(uint64_t token) {
    Result result;
    result.cls = unsigned(token & 0xF);
    result.noise_mant = unsigned((token >> 4) & 0xFFFF);
    result.noise_exp = unsigned((token >> 20) & 0x3F);
    result.gain = unsigned((token >> 26) & 0xFFFF);
    result.leaf = unsigned((token >> 42) & 0x1F);
    result.status = unsigned((token >> 47) & 0x3);
    result.epoch = unsigned((token >> 49) & 0xF);
    result.lane = unsigned((token >> 53) & 0x7);
    return result;
}

bool same_result(const Result& expected, const Result& seen) {
    return expected.cls == seen.cls && expected.noise_mant == seen.noise_mant &&
           expected.noise_exp == seen.noise_exp && expected.gain == seen.gain && expected.leaf == seen.leaf &&
           expected.status == seen.status && expected.epoch == seen.epoch && expected.lane == seen.lane;
}

unsigned block_shift(unsigned peak) {
    if (peak == 0) return 0;
    const int top = tkd_bitlen(peak) - 1;
    return unsigned(std::min<int>(kMaxShift, std::max(0, 13 - top)));
}

void LaneAccumulator::restart() {
    open_ = false;
    current_ = Block();
    peak_recent_ = 0;
    peak_older_ = 0;
    peak_count_ = 0;
}

bool LaneAccumulator::token(const Symbol& symbol, unsigned ncode_in_force) {
    const bool mark = symbol.flags & kFlagMark;
    if (symbol.flags & kFlagBlock) {
        current_ = Block();
        current_.ncode = ncode_in_force & 3;
        current_.sums.shift = block_shift(peak_recent_ | peak_older_);
        open_ = true;
    }
    if (open_ && !mark) {
        const unsigned length = 1024u << current_.ncode;
        if (current_.count < length) {
            const unsigned shift = current_.sums.shift;
            accumulate(current_.sums, int16_t(scaled(symbol.re, shift)), int16_t(scaled(symbol.im, shift)));
            ++current_.count;
        }
    }

    // peak of the last 256 to 511 symbols
    if (!mark) {
        peak_recent_ |= magnitude(symbol.re) | magnitude(symbol.im);
        if (++peak_count_ == kPeakWindow) {
            peak_older_ = peak_recent_;
            peak_recent_ = 0;
            peak_count_ = 0;
        }
    }
    if (open_ && (symbol.flags & kFlagBoundary)) {
        current_.is_short = current_.count < (1024u << current_.ncode);
        closed_ = current_;
        open_ = false;
        return true;
    }
    return false;
}

}  // namespace tkd_cum
