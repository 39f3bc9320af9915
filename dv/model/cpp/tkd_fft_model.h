#pragma once

#include <cstdint>
#include <vector>

struct TkdComplex {
    int64_t re = 0;
    int64_t im = 0;
};

inline bool operator==(const TkdComplex& a, const TkdComplex& b) { return a.re == b.re && a.im == b.im; }
inline bool operator!=(const TkdComplex& a, const TkdComplex& b) { return !(a == b); }

unsigned tkd_bitrev(unsigned value, int bits);

class TkdFftModel {
  public:
    TkdFftModel(int log2n, int in_w, int tw_w, uint32_t shift_mask);

    // natural-order bins of one frame
    std::vector<TkdComplex> transform(const std::vector<TkdComplex>& frame);

    int log2n() const { return log2n_; }
    int out_w() const { return widths_.back(); }
    int stage_width(int stage) const { return stage < 0 ? in_w_ : widths_[stage]; }
    long saturations() const { return saturations_; }

    TkdComplex twiddle(int64_t exponent, int64_t size) const;
    TkdComplex cmul(const TkdComplex& x, const TkdComplex& w, int width);

  private:
    int log2n_;
    int in_w_;
    int tw_w_;
    uint32_t shift_mask_;
    std::vector<int> widths_;
    long saturations_ = 0;
};

// two samples per cycle, final radix-2 stage after two half-size cores
class TkdFft2Model {
  public:
    TkdFft2Model(int log2n, int in_w, int tw_w, uint32_t shift_mask);

    std::vector<TkdComplex> transform(const std::vector<TkdComplex>& frame);

    int out_w() const { return out_w_; }
    long saturations() const { return half_.saturations(); }

  private:
    int log2n_;
    uint32_t shift_mask_;
    TkdFftModel half_;
    int out_w_;
};
