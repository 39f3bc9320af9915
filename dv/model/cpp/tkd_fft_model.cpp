#include "tkd_fft_model.h"

#include <cmath>

namespace {

int64_t half(int64_t value) { return value / 2; }

bool bit(uint64_t value, int index) { return index >= 0 && ((value >> index) & 1); }

}  // namespace

unsigned tkd_bitrev(unsigned value, int bits) {
    unsigned result = 0;
    for (int i = 0; i < bits; ++i) result |= ((value >> i) & 1u) << (bits - 1 - i);
    return result;
}

TkdFftModel::TkdFftModel(int log2n, int in_w, int tw_w, uint32_t shift_mask)
    : log2n_(log2n), in_w_(in_w), tw_w_(tw_w), shift_mask_(shift_mask) {
    int width = in_w;
    for (int s = 0; s < log2n; ++s) {
        width += bit(shift_mask, s) ? 0 : 1;
        widths_.push_back(width);
    }
}

TkdComplex TkdFftModel::twiddle(int64_t exponent, int64_t size) const {
    const double scale = std::ldexp(1.0, tw_w_ - 2);
    const double angle = 2.0 * M_PI * double(exponent) / double(size);
    return {std::llround(scale * std::cos(angle)), -std::llround(scale * std::sin(angle))};
}

TkdComplex TkdFftModel::cmul(const TkdComplex& x, const TkdComplex& w, int width) {
    const int64_t product_re = x.re * w.re - x.im * w.im;
    const int64_t product_im = x.re * w.im + x.im * w.re;
    const int64_t round = int64_t(1) << (tw_w_ - 3);
    const int64_t top = (int64_t(1) << (width - 1)) - 1;
    const int64_t bottom = -(int64_t(1) << (width - 1));
    int64_t parts[2] = {(product_re + round) >> (tw_w_ - 2), (product_im + round) >> (tw_w_ - 2)};
    for (auto& part : parts) {
        if (part > top || part < bottom) ++saturations_;
        part = part > top ? top : part < bottom ? bottom : part;
    }
    return {parts[0], parts[1]};
}

std::vector<TkdComplex> TkdFftModel::transform(const std::vector<TkdComplex>& frame) {
    const int bits = log2n_;
    const int64_t points = int64_t(1) << bits;
    std::vector<TkdComplex> z(frame);

    for (int s = 0; s < bits; ++s) {
        const int64_t delay = int64_t(1) << (bits - 1 - s);

        // butterflies of stage s
        for (int64_t q = 0; q < points; ++q) {
            if (bit(q, bits - 1 - s)) continue;
            TkdComplex a = z[q];
            TkdComplex c = z[q + delay];
            if ((s & 1) && bit(q, bits - s)) c = {c.im, -c.re};
            TkdComplex u = {a.re + c.re, a.im + c.im};
            TkdComplex v = {a.re - c.re, a.im - c.im};
            if (bit(shift_mask_, s)) {
                u = {half(u.re), half(u.im)};
                v = {half(v.re), half(v.im)};
            }
            z[q] = u;
            z[q + delay] = v;
        }

        // twiddles after the pair
        if ((s & 1) && s <= bits - 2) {
            const int64_t block = int64_t(1) << (bits - s + 1);
            for (int64_t q = 0; q < points; ++q) {
                const int64_t k1 = bit(q, bits - s);
                const int64_t k2 = bit(q, bits - s - 1);
                const int64_t n3 = q % (block / 4);
                z[q] = cmul(z[q], twiddle(n3 * (k1 + 2 * k2), block), widths_[s]);
            }
        }
    }

    std::vector<TkdComplex> bins(points);
    for (int64_t q = 0; q < points; ++q) bins[tkd_bitrev(unsigned(q), bits)] = z[q];
    return bins;
}

TkdFft2Model::TkdFft2Model(int log2n, int in_w, int tw_w, uint32_t shift_mask)
    : log2n_(log2n),
      shift_mask_(shift_mask),
      half_(log2n - 1, in_w, tw_w, shift_mask & ((1u << (log2n - 1)) - 1)) {
    out_w_ = half_.out_w() + (((shift_mask >> (log2n - 1)) & 1) ? 0 : 1);
}

std::vector<TkdComplex> TkdFft2Model::transform(const std::vector<TkdComplex>& frame) {
    const int64_t points = int64_t(1) << log2n_;
    std::vector<TkdComplex> even(points / 2), odd(points / 2);
    for (int64_t n = 0; n < points / 2; ++n) {
        even[n] = frame[2 * n];
        odd[n] = frame[2 * n + 1];
    }
    const std::vector<TkdComplex> e = half_.transform(even);
    const std::vector<TkdComplex> o = half_.transform(odd);
    const bool shift = (shift_mask_ >> (log2n_ - 1)) & 1;

    std::vector<TkdComplex> bins(points);
    for (int64_t k = 0; k < points / 2; ++k) {
        const TkdComplex t = half_.cmul(o[k], half_.twiddle(k, points), half_.out_w());
        TkdComplex u = {e[k].re + t.re, e[k].im + t.im};
        TkdComplex v = {e[k].re - t.re, e[k].im - t.im};
        if (shift) {
            u = {half(u.re), half(u.im)};
            v = {half(v.re), half(v.im)};
        }
        bins[k] = u;
        bins[k + points / 2] = v;
    }
    return bins;
}
