#include "tkd_ddc_model.h"

#include <cmath>

namespace {

constexpr int kSineEntries = 1024;

std::vector<int32_t> build_quadrant() {
    std::vector<int32_t> table(kSineEntries);
    for (int k = 0; k < kSineEntries; ++k) {
        table[k] = int32_t(std::floor(32767.0 * std::sin(2.0 * M_PI * (k + 0.5) / 4096.0) + 0.5));
    }
    return table;
}

std::vector<int64_t> mirror(const std::vector<int64_t>& half) {
    std::vector<int64_t> taps(half);
    for (int i = int(half.size()) - 2; i >= 0; --i) taps.push_back(half[i]);
    return taps;
}

}  // namespace

int64_t tkd_rnd(int64_t value, int shift) {
    if (shift == 0) return value;
    return (value + (int64_t(1) << (shift - 1))) >> shift;
}

int64_t tkd_sat16(int64_t value) { return value > 32767 ? 32767 : value < -32768 ? -32768 : value; }

int32_t TkdDdcLaneModel::sine(unsigned index) {
    static const std::vector<int32_t> table = build_quadrant();
    const unsigned quadrant = (index >> 10) & 3;
    const unsigned k = index & 1023;
    switch (quadrant) {
        case 0: return table[k];
        case 1: return table[1023 - k];
        case 2: return -table[k];
        default: return -table[1023 - k];
    }
}

int32_t TkdDdcLaneModel::cosine(unsigned index) { return sine((index + 1024) % 4096); }

const std::vector<int64_t>& TkdDdcLaneModel::halfband(int which) {
    static const std::vector<int64_t> hb1 = mirror({233, 0, -1714, 0, 9673, 16384});
    static const std::vector<int64_t> hb2 = mirror({-11, 0, 82, 0, -333, 0, 1001, 0, -2686, 0, 10139, 16384});
    return which == 1 ? hb1 : hb2;
}

const std::vector<int64_t>& TkdDdcLaneModel::droop(unsigned dcode) {
    static const std::vector<std::vector<int64_t>> banks = {
        mirror({0, 0, 0, 16384}),         mirror({-4, 33, -221, 16770}),    mirror({-5, 40, -276, 16866}),
        mirror({-6, 42, -290, 16890}),    mirror({-6, 43, -293, 16896}),    mirror({-6, 43, -294, 16897}),
        mirror({-6, 43, -294, 16898}),
    };
    return banks[dcode > 6 ? 6 : dcode];
}

TkdDdcLaneModel::TkdDdcLaneModel() { clear(); }

void TkdDdcLaneModel::clear() {
    phase_ = 0;
    cic_history_.clear();
    cic_count_ = 0;
    hb1_history_.clear();
    hb1_count_ = 0;
    hb2_history_.clear();
    hb2_count_ = 0;
    droop_history_.clear();
    seq_ = 0;

    // coefficients of ((1 - z^-R) / (1 - z^-1))^4
    const unsigned ratio = 1u << tuning_.dcode;
    cic_taps_.assign(1, 1);
    for (int order = 0; order < 4; ++order) {
        std::vector<int64_t> next(cic_taps_.size() + ratio - 1, 0);
        for (size_t i = 0; i < cic_taps_.size(); ++i) {
            for (unsigned j = 0; j < ratio; ++j) next[i + j] += cic_taps_[i];
        }
        cic_taps_ = next;
    }
}

void TkdDdcLaneModel::commit(const TkdLaneTuning& tuning) {
    tuning_ = tuning;
    if (tuning_.dcode > 6) tuning_.dcode = 6;
    clear();
}

void TkdDdcLaneModel::lane_reset() {
    tuning_ = TkdLaneTuning();
    clear();
}

bool TkdDdcLaneModel::cic(const Complex& in, Complex* out) {
    const unsigned ratio = 1u << tuning_.dcode;
    if (ratio == 1) {
        *out = in;
        return true;
    }
    cic_history_.push_front(in);
    if (cic_history_.size() > cic_taps_.size()) cic_history_.pop_back();
    const bool ready = (cic_count_ % ratio) == ratio - 1;
    ++cic_count_;
    if (!ready) return false;
    Complex sum;
    for (size_t k = 0; k < cic_history_.size(); ++k) {
        sum.i += cic_taps_[k] * cic_history_[k].i;
        sum.q += cic_taps_[k] * cic_history_[k].q;
    }
    out->i = tkd_rnd(sum.i, 4 * int(tuning_.dcode));
    out->q = tkd_rnd(sum.q, 4 * int(tuning_.dcode));
    return true;
}

bool TkdDdcLaneModel::fir_decimate(std::deque<Complex>& history, uint64_t& count, const std::vector<int64_t>& taps,
                                   const Complex& in, Complex* out) {
    history.push_front(in);
    if (history.size() > taps.size()) history.pop_back();
    const bool odd = count & 1;
    ++count;
    if (!odd) return false;
    Complex sum;
    for (size_t i = 0; i < history.size(); ++i) {
        sum.i += taps[i] * history[i].i;
        sum.q += taps[i] * history[i].q;
    }
    out->i = tkd_sat16(tkd_rnd(sum.i, 15));
    out->q = tkd_sat16(tkd_rnd(sum.q, 15));
    return true;
}

bool TkdDdcLaneModel::push(int xi, int xq, TkdLaneSample* out) {
    if (!tuning_.enable) return false;

    // nco and mixer
    const unsigned index = phase_ >> 20;
    phase_ += tuning_.word;
    const int64_t c = cosine(index);
    const int64_t s = sine(index);
    Complex mixed;
    mixed.i = tkd_rnd(int64_t(xi) * c + int64_t(xq) * s, 12);
    mixed.q = tkd_rnd(int64_t(xq) * c - int64_t(xi) * s, 12);

    // cic, two halfbands
    Complex decimated, first, second;
    if (!cic(mixed, &decimated)) return false;
    if (!fir_decimate(hb1_history_, hb1_count_, halfband(1), decimated, &first)) return false;
    if (!fir_decimate(hb2_history_, hb2_count_, halfband(2), first, &second)) return false;

    // droop fir at the output rate
    droop_history_.push_front(second);
    const std::vector<int64_t>& taps = droop(tuning_.dcode);
    if (droop_history_.size() > taps.size()) droop_history_.pop_back();
    Complex flat;
    for (size_t i = 0; i < droop_history_.size(); ++i) {
        flat.i += taps[i] * droop_history_[i].i;
        flat.q += taps[i] * droop_history_[i].q;
    }
    flat.i = tkd_sat16(tkd_rnd(flat.i, 14));
    flat.q = tkd_sat16(tkd_rnd(flat.q, 14));

    // gain
    out->i = int32_t(tkd_sat16(tkd_rnd(flat.i * int64_t(tuning_.gain), 8)));
    out->q = int32_t(tkd_sat16(tkd_rnd(flat.q * int64_t(tuning_.gain), 8)));
    out->seq = seq_++;
    out->epoch = tuning_.epoch;
    return true;
}
