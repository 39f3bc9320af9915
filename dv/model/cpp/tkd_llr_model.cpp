#include "tkd_llr_model.h"

#include <algorithm>
#include <cmath>
#include <limits>

namespace tkd_llr {

int64_t rnd(int64_t x, int s) { return (x + (int64_t(1) << (s - 1))) >> s; }

int64_t sat(int64_t x, int w) {
    const int64_t high = (int64_t(1) << (w - 1)) - 1;
    const int64_t low = -(int64_t(1) << (w - 1));
    return std::min(high, std::max(low, x));
}

int64_t usat(int64_t x, int w) {
    const int64_t high = (int64_t(1) << w) - 1;
    return std::min(high, std::max(int64_t(0), x));
}

int bitlen(uint64_t x) {
    int length = 0;
    while (x) {
        ++length;
        x >>= 1;
    }
    return length;
}

uint64_t isqrt(uint64_t x) {
    uint64_t root = 0;
    for (int bit = 31; bit >= 0; --bit) {
        const uint64_t trial = root | (uint64_t(1) << bit);
        if (trial * trial <= x) root = trial;
    }
    return root;
}

int log2q6(uint64_t v) {
    if (v == 0) return 0;
    const int e = bitlen(v) - 1;
    const uint64_t scaled = e >= 6 ? (v >> (e - 6)) : (v << (6 - e));
    const int m = int(scaled) - 64;
    const int lut = int(std::floor(64.0 * std::log2(1.0 + m / 64.0) + 0.5));
    return 64 * e + lut;
}

void reciprocal(uint32_t x, uint32_t& mant, int& exp, bool& zero) {
    zero = x == 0;
    mant = 0;
    exp = 0;
    if (zero) return;
    for (int e = 0; e < 64; ++e) {
        const uint64_t value = (e < 63 ? (uint64_t(1) << e) : (uint64_t(1) << 63)) / x;
        if (value >= 0x8000) {
            mant = uint32_t(value);
            exp = e;
            return;
        }
    }
}

unsigned bits_per_symbol(unsigned cls) {
    switch (cls) {
        case kBpsk: return 1;
        case kQpsk: return 2;
        case k8psk: return 3;
        case k16apsk: return 4;
        case k32apsk: return 5;
        case k16qam: return 4;
        case k64qam: return 6;
        default: return 0;
    }
}

bool produces_llrs(const Symbol& symbol) {
    if (symbol.flags & (kFlagAcq | kFlagMark)) return false;
    return bits_per_symbol(symbol.cls) != 0;
}

namespace {

int unit(double degrees, bool sine) {
    const double radians = degrees * M_PI / 180.0;
    return int(std::lround(32767.0 * (sine ? std::sin(radians) : std::cos(radians))));
}

Point ring_point(int radius, double degrees) {
    const int re = int(sat(rnd(int64_t(radius) * unit(degrees, false), 15), 16));
    const int im = int(sat(rnd(int64_t(radius) * unit(degrees, true), 15), 16));
    return {re, im};
}

unsigned gray(unsigned value) { return value ^ (value >> 1); }

const unsigned kApskOuterLabels[12] = {0x0, 0x1, 0x5, 0x7, 0x3, 0xB, 0x9, 0x8, 0xA, 0x2, 0x6, 0x4};
const unsigned kApskInnerLabels[4] = {0xC, 0xD, 0xF, 0xE};

void qam_points(std::vector<Point>& table, int bits_per_axis, double norm) {
    const int levels = 1 << bits_per_axis;
    std::vector<int> level(levels);
    for (int i = 0; i < levels; ++i) level[i] = int(std::lround(16384.0 * (2 * i - (levels - 1)) / norm));
    for (int i_index = 0; i_index < levels; ++i_index) {
        for (int q_index = 0; q_index < levels; ++q_index) {
            const unsigned label = (gray(i_index) << bits_per_axis) | gray(q_index);
            table[label] = {level[i_index], level[q_index]};
        }
    }
}

}  // namespace

std::vector<Point> points(unsigned cls, const LaneSettings& settings) {
    const unsigned nbits = bits_per_symbol(cls);
    std::vector<Point> table(nbits ? (1u << nbits) : 0);
    switch (cls) {
        case kBpsk:
            table[0] = {16384, 0};
            table[1] = {-16384, 0};
            break;
        case kQpsk:
            for (unsigned label = 0; label < 4; ++label)
                table[label] = {(label & 2) ? -11585 : 11585, (label & 1) ? -11585 : 11585};
            break;
        case k8psk:
            for (unsigned m = 0; m < 8; ++m) {
                const double radians = 2.0 * M_PI * m / 8.0;
                table[gray(m)] = {int(std::lround(16384.0 * std::cos(radians))),
                                  int(std::lround(16384.0 * std::sin(radians)))};
            }
            break;
        case k16qam: qam_points(table, 2, std::sqrt(10.0)); break;
        case k64qam: qam_points(table, 3, std::sqrt(42.0)); break;
        case k16apsk:
            for (unsigned m = 0; m < 4; ++m) table[kApskInnerLabels[m]] = ring_point(settings.r16[0], 45.0 + 90.0 * m);
            for (unsigned m = 0; m < 12; ++m)
                table[kApskOuterLabels[m]] = ring_point(settings.r16[1], 15.0 + 30.0 * m);
            break;
        case k32apsk:
            for (unsigned m = 0; m < 4; ++m)
                table[0x10 | kApskInnerLabels[m]] = ring_point(settings.r32[0], 45.0 + 90.0 * m);
            for (unsigned m = 0; m < 12; ++m)
                table[0x10 | kApskOuterLabels[m]] = ring_point(settings.r32[1], 15.0 + 30.0 * m);
            for (unsigned m = 0; m < 16; ++m) table[gray(m)] = ring_point(settings.r32[2], 22.5 * m);
            break;
        default: break;
    }
    return table;
}

static int64_t distance(const Point& point, int re, int im) {
    const int64_t s_re = point.first;
    const int64_t s_im = point.second;
    return s_re * s_re + s_im * s_im - 2 * (int64_t(re) * s_re + int64_t(im) * s_im);
}

unsigned slice(const std::vector<Point>& table, int re, int im) {
    unsigned best = 0;
    int64_t best_distance = std::numeric_limits<int64_t>::max();
    for (unsigned label = 0; label < table.size(); ++label) {
        const int64_t d = distance(table[label], re, im);
        if (d < best_distance) {
            best_distance = d;
            best = label;
        }
    }
    return best;
}

void demap(const std::vector<Point>& table, unsigned nbits, int re, int im, unsigned scale, int* llr) {
    for (unsigned b = 0; b < nbits; ++b) {
        const unsigned mask = 1u << (nbits - 1 - b);
        int64_t min_set = std::numeric_limits<int64_t>::max();
        int64_t min_clear = std::numeric_limits<int64_t>::max();
        for (unsigned label = 0; label < table.size(); ++label) {
            const int64_t d = distance(table[label], re, im);
            if (label & mask)
                min_set = std::min(min_set, d);
            else
                min_clear = std::min(min_clear, d);
        }
        const int64_t delta = min_set - min_clear;
        const int64_t d16 = sat(rnd(delta, 16), 16);
        const int64_t value = rnd(d16 * int64_t(scale), 16);
        llr[b] = int(std::min<int64_t>(31, std::max<int64_t>(-31, value)));
    }
}

// s = usat(trn(gain M, E + e - 24), 16), with a left shift for a negative count
static unsigned scale_from_mantissa(uint32_t m, int e, unsigned gain) {
    uint32_t mant;
    int exp;
    bool zero;
    reciprocal(m, mant, exp, zero);
    if (zero) return 0xFFFF;
    const int shift = exp + e - 24;
    int64_t product = int64_t(gain) * mant;
    product = shift >= 0 ? (product >> shift) : (product << -shift);
    return unsigned(usat(product, 16));
}

unsigned scale_from(uint64_t n_value, unsigned gain) {
    const int e = bitlen(n_value) - 16;
    const uint32_t m = uint32_t(e >= 0 ? (n_value >> e) : (n_value << -e));
    return scale_from_mantissa(m, e, gain);
}

unsigned scale_from_noise(unsigned mant, unsigned exp, unsigned gain) {
    return scale_from_mantissa(mant, int(exp) - 8, gain);
}

unsigned kappa_k(unsigned cls, const GlobalSettings& global) {
    switch (cls) {
        case k16qam: return 24824;
        case k64qam: return 26469;
        case k16apsk: return global.k16;
        case k32apsk: return global.k32;
        default: return 16384;
    }
}

Model::Model() { reset(); }

void Model::reset() {
    for (auto& lane : lanes_) lane = Lane();
    beats.clear();
    requests.clear();
    records.clear();
}

void Model::start_epoch(Lane& lane, unsigned epoch, const LaneSettings& settings) {
    lane = Lane();
    lane.epoch_valid = true;
    lane.epoch = epoch;
    lane.r16 = settings.r16;
    lane.r32 = settings.r32;
}

// burst settings with the radii of the last epoch start or block token
LaneSettings Model::latched(const Lane& lane) const {
    LaneSettings settings = lane.settings;
    settings.r16 = lane.r16;
    settings.r32 = lane.r32;
    return settings;
}

void Model::start_burst(Lane& lane, const LaneSettings& settings) {
    lane.burst_open = true;
    lane.settings = settings;
    lane.global = global_;
    lane.first = lane.symbol_index;
    lane.count = 0;
    lane.llr_cls = kNone;
    lane.reclass = false;
    lane.group.clear();
    lane.llr_symbols = 0;
    lane.m2s = 0;
    lane.m4s = 0;
    lane.from_window = false;
    lane.scale = scale_from_noise(settings.noise_mant, settings.noise_exp, settings.gain);
    const int64_t log_noise = int64_t(log2q6(settings.noise_mant)) + 64 * int64_t(settings.noise_exp);
    lane.snr = int(sat(rnd((2048 - log_noise) * 771, 6), 16));
    lane.pending.clear();
    lane.in_block = false;
}

void Model::push_group(unsigned lane_index, const std::vector<int>& group) {
    const Lane& lane = lanes_[lane_index];
    std::array<uint32_t, 12> word{};
    for (int j = 0; j < kGroup; ++j) {
        const uint32_t value = uint32_t(j < int(group.size()) ? group[j] : 0) & 0x3F;
        for (int bit = 0; bit < 6; ++bit) {
            const int position = 6 * j + bit;
            if (value >> bit & 1) word[position / 32] |= 1u << (position % 32);
        }
    }
    for (unsigned beat = 0; beat < 3; ++beat) {
        Beat out;
        out.lane = lane_index;
        out.epoch = lane.epoch;
        out.kind = 0;
        out.beat = beat;
        for (int w = 0; w < 4; ++w) out.data[w] = word[4 * beat + w];
        beats.push_back(out);
    }
}

void Model::end_burst(unsigned lane_index) {
    Lane& lane = lanes_[lane_index];

    unsigned pad = 0;
    if (!lane.group.empty()) {
        pad = unsigned(kGroup - lane.group.size());
        push_group(lane_index, lane.group);
        lane.group.clear();
    }

    Record record;
    record.burst = lane.burst & 0xFFFF;
    record.first = lane.first;
    record.count = lane.count;
    record.cls = lane.llr_cls & 0xF;
    record.pad = pad;
    if (lane.llr_symbols == 0) {
        record.flags |= kRecordAcq;
        record.snr = 0;
    } else {
        record.snr = lane.snr;
        if (!lane.from_window) record.flags |= kRecordShort;
        if (record.snr < lane.global.snr_low) record.flags |= kRecordSnrLow;
    }
    if (lane.reclass) record.flags |= kRecordReclass;
    records.push_back(record);

    // record token in the low bits of a record beat
    Beat out;
    out.lane = lane_index;
    out.epoch = lane.epoch;
    out.kind = 1;
    out.beat = 0;
    uint64_t low = uint64_t(record.burst) | (uint64_t(record.first) << 16) | (uint64_t(record.count & 0xFFFF) << 48);
    uint64_t high = uint64_t(record.count >> 16) | (uint64_t(uint16_t(record.snr)) << 16) |
                    (uint64_t(record.cls) << 32) | (uint64_t(record.pad) << 36) | (uint64_t(record.flags) << 42);
    out.data = {uint32_t(low), uint32_t(low >> 32), uint32_t(high), uint32_t(high >> 32)};
    beats.push_back(out);

    lane.burst = (lane.burst + 1) & 0xFFFF;
    lane.burst_open = false;
}

void Model::m2m4(Lane& lane, const Symbol& symbol) {
    // a window result takes effect at the first symbol of the window after next
    if (!lane.pending.empty() && lane.pending.front().first == lane.llr_symbols) {
        lane.scale = lane.pending.front().second.first;
        lane.snr = lane.pending.front().second.second;
        lane.from_window = true;
        lane.pending.pop_front();
    }

    const int64_t re = symbol.re;
    const int64_t im = symbol.im;
    const uint64_t q = uint64_t(usat(rnd(re * re + im * im, 14), 16));
    lane.m2s += q;
    lane.m4s += q * q;
    ++lane.llr_symbols;
    if (lane.llr_symbols % kM2m4Window != 0) return;

    const __int128 m2 = lane.m2s;
    const __int128 dx = 2 * m2 * m2 - (__int128(lane.m4s) << 10);
    const __int128 product = dx * __int128(kappa_k(symbol.cls, lane.global));
    __int128 s2 = product >> 14;
    if (s2 < 0) s2 = 0;
    const uint64_t sg = isqrt(uint64_t(s2));
    const int64_t n = std::max<int64_t>(1, int64_t(lane.m2s) - int64_t(sg));
    const unsigned scale = scale_from(uint64_t(n), lane.settings.gain);
    const int snr = int(sat(rnd(int64_t(log2q6(sg) - log2q6(uint64_t(n))) * 771, 6), 16));
    lane.pending.push_back({lane.llr_symbols + kM2m4Window, {scale, snr}});
    lane.m2s = 0;
    lane.m4s = 0;
}

void Model::restart_monitor(Lane& lane) {
    lane.skip_window = false;
    lane.monitor_symbols = 0;
    lane.error_sum = 0;
    lane.counts.fill(0);
    lane.outer_count = 0;
    lane.near_count = 0;
}

static bool outer_label(unsigned cls, unsigned label) {
    if (cls == k32apsk) return (label & 0x10) == 0;
    if (cls == k16apsk) return (label & 0xC) != 0xC;
    return false;
}

// within atan(1/8) of the decision point: 8 |y x d| < y . d
static bool near_point(const Point& d, int re, int im) {
    const int64_t dot = int64_t(re) * d.first + int64_t(im) * d.second;
    const int64_t cross = int64_t(im) * d.first - int64_t(re) * d.second;
    return 8 * cross - dot < 0 && 8 * cross + dot > 0;
}

void Model::monitor(Lane& lane, const Symbol& symbol) {
    if (symbol.flags & kFlagBlock) lane.in_block = true;
    if (lane.in_block) {
        restart_monitor(lane);
        return;
    }
    if (!produces_llrs(symbol)) return;

    const std::vector<Point> table = points(symbol.cls, latched(lane));
    const unsigned size = unsigned(table.size());
    const Point& d = table[symbol.dec % size];
    const int64_t er = int64_t(symbol.re) - d.first;
    const int64_t ei = int64_t(symbol.im) - d.second;
    lane.error_sum += uint64_t(rnd(er * er + ei * ei, 14));
    if (symbol.dec < kMonitorLabels) ++lane.counts[symbol.dec];
    if (outer_label(symbol.cls, symbol.dec)) {
        ++lane.outer_count;
        if (near_point(d, symbol.re, symbol.im)) ++lane.near_count;
    }
    ++lane.monitor_symbols;
    if (lane.monitor_symbols % kMonitorWindow != 0) return;

    // window w since the restart, judged with the settings latched by the burst it ends in
    const uint64_t window = lane.monitor_symbols / kMonitorWindow - 1;
    const bool judged = window >= kMonitorLead && !lane.skip_window;
    lane.skip_window = false;
    if (judged) {
        const int shift = 18 - int(lane.settings.noise_exp);
        const int64_t mant = lane.settings.noise_mant;
        const int64_t n0q = usat(shift >= 0 ? (mant >> shift) : (mant << -shift), 16);
        const int64_t n0f = std::max(n0q, kMonitorNoiseFloor);
        const int64_t threshold = rnd(256 * n0f * int64_t(lane.global.err_th), 4);
        unsigned reason = 0;
        if (symbol.cls == kQpsk || symbol.cls == k8psk) {
            unsigned used = 0;
            for (unsigned label = 0; label < size; ++label)
                if (lane.counts[label] >= 128 / size) ++used;
            if (used <= size / 2) reason = kReasonPoints;
        }
        const bool block_end = window % kLockBlock == kLockBlock - 1 && window >= kLockLead * kLockBlock;
        if (block_end && (symbol.cls == k16apsk || symbol.cls == k32apsk)) {
            const unsigned fraction = symbol.cls == k16apsk ? kLockFraction16 : kLockFraction32;
            if (64 * lane.near_count < fraction * lane.outer_count) reason = kReasonPoints;
        }
        if (int64_t(lane.error_sum) > threshold) reason = kReasonError;
        if (reason) {
            Request request;
            request.seq = symbol.seq;
            request.epoch = lane.epoch;
            request.lane = symbol.lane;
            request.reason = reason;
            request.error = lane.error_sum;
            request.threshold = threshold;
            requests.push_back(request);
            lane.skip_window = true;
            lane.reclass = true;
        }
    }
    lane.error_sum = 0;
    lane.counts.fill(0);
    if (window % kLockBlock == kLockBlock - 1) {
        lane.outer_count = 0;
        lane.near_count = 0;
    }
}

void Model::symbol(const Symbol& symbol, unsigned sch_epoch, const LaneSettings& settings) {
    if (symbol.epoch != sch_epoch) return;
    Lane& lane = lanes_[symbol.lane];
    if (!lane.epoch_valid || lane.epoch != symbol.epoch) start_epoch(lane, symbol.epoch, settings);
    if (!lane.burst_open) start_burst(lane, settings);
    if (symbol.flags & kFlagBlock) {
        lane.r16 = settings.r16;
        lane.r32 = settings.r32;
    }

    if (!(symbol.flags & kFlagMark)) {
        ++lane.symbol_index;
        ++lane.count;
    }

    if (produces_llrs(symbol)) {
        lane.llr_cls = symbol.cls;
        const unsigned nbits = bits_per_symbol(symbol.cls);
        m2m4(lane, symbol);
        int llr[6];
        demap(points(symbol.cls, latched(lane)), nbits, symbol.re, symbol.im, lane.scale, llr);
        for (unsigned b = 0; b < nbits; ++b) {
            lane.group.push_back(llr[b]);
            if (lane.group.size() == kGroup) {
                push_group(symbol.lane, lane.group);
                lane.group.clear();
            }
        }
    }

    monitor(lane, symbol);

    if (symbol.flags & kFlagBoundary) end_burst(symbol.lane);
}

// a close right after a boundary still sends a record, with COUNT 0 and ACQ
void Model::close(unsigned lane_index) {
    Lane& lane = lanes_[lane_index];
    if (!lane.epoch_valid) return;
    if (!lane.burst_open) start_burst(lane, lane.settings);
    end_burst(lane_index);
    lane = Lane();
}

}  // namespace tkd_llr
