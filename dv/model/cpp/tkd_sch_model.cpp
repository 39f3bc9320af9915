#include "tkd_sch_model.h"

#include <algorithm>

namespace tkd_sch {

namespace {

uint32_t ceil_div(uint64_t a, uint64_t b) { return uint32_t((a + b - 1) / b); }

uint32_t field(const uint32_t* words, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int position = lsb + bit;
        value |= uint64_t((words[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return uint32_t(value);
}

void set_field(uint32_t* words, int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
        const int position = lsb + bit;
        const uint32_t mask = 1u << (position % 32);
        if ((value >> bit) & 1u)
            words[position / 32] |= mask;
        else
            words[position / 32] &= ~mask;
    }
}

}  // namespace

unsigned decimation_code(uint32_t bandwidth_bins) {
    if (bandwidth_bins > 512) return 0;
    unsigned dcode = 0;
    for (unsigned d = 0; d <= unsigned(kDcodeMax); ++d)
        if (bandwidth_bins <= (512u >> d)) dcode = d;
    return dcode;
}

unsigned slots_needed(unsigned dcode) {
    const uint32_t d = decimation(dcode);
    return d >= 64 ? 1 : unsigned(64 / d);
}

uint32_t retry_weight(unsigned weight) {
    // weight 0 is taken as 1, the page defines RW for 1 to 15 only
    return weight == 0 ? 65536u : 65536u / weight;
}

uint32_t anchor_distance(unsigned clen, unsigned dcode, uint32_t cyc_budget, uint32_t spacing) {
    return capture_length(clen) + ceil_div(8ull * cyc_budget + spacing, decimation(dcode));
}

uint32_t retry_spacing(uint32_t period, unsigned weight, unsigned dcode) {
    return uint32_t((uint64_t(period) * retry_weight(weight)) >> (18 + dcode));
}

uint32_t backoff(uint32_t base, unsigned cap, unsigned failures, unsigned dcode) {
    const unsigned shift = std::min(failures == 0 ? 0u : failures - 1, cap);
    return uint32_t((uint64_t(base) << shift) >> (2 + dcode));
}

uint32_t next_capture(uint32_t c, uint32_t x, uint32_t spacing, uint32_t gap) {
    return std::max(c + spacing, x) + gap;
}

uint32_t reject_index(uint32_t block_end, uint32_t cum_budget, unsigned dcode) {
    return block_end + ceil_div(512ull + 8ull * cum_budget, decimation(dcode));
}

bool rate_certain(int quality, int level) { return quality >= level; }

bool rate_agrees(uint32_t first, uint32_t second) {
    const uint64_t margin = first >> kConfirmShift;
    return uint64_t(second) + margin >= first && second <= uint64_t(first) + margin;
}

uint32_t confirm_capture(uint32_t c, uint32_t anchor, uint32_t spacing) { return std::max(c + spacing, anchor); }

unsigned analysis_code(unsigned status, bool late, bool first, int quality, uint32_t first_rate, uint32_t rate,
                       int level) {
    if (status != 0) return status;
    if (late) return kAnAbort;
    if (first) return rate_certain(quality, level) ? kAnConfirmed : kAnCandidate;
    return rate_agrees(first_rate, rate) ? kAnConfirmed : kAnMismatch;
}

// nearest whole octave of (kAutoLevel - P) / 128, half octaves rounded up
int auto_shift(uint32_t band_power) {
    const int p = int(band_power & 0xFFF);
    const int numerator = kAutoLevel + 64 - p;
    return numerator >= 0 ? numerator / 128 : -((-numerator + 127) / 128);
}

uint32_t lane_gain(uint32_t gain, bool automatic, uint32_t band_power) {
    gain &= 0xFFFF;
    if (!automatic) return gain;
    const int shift = auto_shift(band_power);
    const uint64_t scaled = shift >= 0 ? (uint64_t(gain) << shift) : (uint64_t(gain) >> -shift);
    return uint32_t(std::min<uint64_t>(scaled, 0xFFFF));
}

Recip reciprocal(uint32_t x, unsigned in_width) {
    Recip result;
    if (x == 0) {
        result.zero = true;
        return result;
    }
    unsigned z = 0;
    while (!((x >> (in_width - 1 - z)) & 1u)) ++z;
    const unsigned p = (x & (x - 1)) == 0 ? 1 : 0;
    result.exp = 15 + in_width - z - p;
    result.mant = uint32_t((uint64_t(1) << result.exp) / x);
    return result;
}

uint32_t recip_from(uint32_t mant, unsigned exp) {
    uint64_t value;
    if (exp <= 37)
        value = uint64_t(mant) << (37 - exp);
    else
        value = uint64_t(mant) >> (exp - 37);
    return uint32_t(std::min<uint64_t>(65535, value));
}

uint32_t recip_of_rate(uint32_t rate) {
    const Recip r = reciprocal(rate >> 8);
    if (r.zero) return 65535;
    return recip_from(r.mant, r.exp);
}

uint32_t acquisition_start(uint32_t anchor, uint32_t settle, uint32_t recip) {
    return anchor + uint32_t((uint64_t(settle) * recip) >> 13);
}

uint32_t block_end(uint32_t start, unsigned ncode, uint32_t recip) {
    const uint64_t symbols = 1024ull << ncode;
    const uint32_t span = uint32_t((symbols * recip) >> 13);
    return start + span + (span >> 9) + 8;
}

uint32_t reclass_start(uint32_t request_seq, uint32_t pending_boundary) {
    return std::max(request_seq + 512, pending_boundary + 1);
}

bool reclass_keeps(uint32_t request_seq, uint32_t boundary) {
    return int32_t(boundary - (request_seq + kReclassKeep)) < 0;
}

bool max_burst_boundary(uint32_t previous, uint32_t length, uint32_t& boundary) {
    if (length == 0) return false;
    boundary = previous + (length << 10);
    return true;
}

uint32_t overflow_top(uint32_t anchor, uint32_t wr_seq) {
    // the overflowing word starts one word below the word of wr_seq, words counted from the anchor
    return anchor + ((wr_seq - anchor) & ~7u) - 8;
}

uint32_t overflow_end(uint32_t top, bool pending, uint32_t boundary) {
    return pending && int32_t(top - boundary) >= 0 ? boundary : top;
}

uint64_t SlotAllocator::class_mask(unsigned residue, unsigned modulus) {
    uint64_t mask = 0;
    for (unsigned s = residue; s < unsigned(kSlots); s += modulus) mask |= uint64_t(1) << s;
    return mask;
}

AfterDrain after_drain(bool retune, bool enable, bool error) {
    if (retune || !error) return enable ? AfterDrain::kTune : AfterDrain::kOff;
    return AfterDrain::kBackoff;
}

unsigned owed_after(unsigned owed, bool lock, bool token) {
    const unsigned left = (token && owed) ? owed - 1 : owed;
    return lock ? left + 1 : left;
}

unsigned SlotAllocator::total() const { return unsigned(__builtin_popcountll(map_)); }

uint64_t SlotAllocator::lane_mask(int lane) const {
    const SlotClass& c = lanes_[lane];
    return c.valid ? class_mask(c.residue, c.modulus) : 0;
}

bool SlotAllocator::class_free(uint64_t map, unsigned residue, unsigned modulus) const {
    return (map & class_mask(residue, modulus)) == 0;
}

bool SlotAllocator::find(uint64_t map, unsigned modulus, unsigned& residue) const {
    // maximal free classes, the largest modulus first, then the lowest residue
    for (unsigned m = modulus; m >= 1; m >>= 1) {
        for (unsigned r = 0; r < m; ++r) {
            if (!class_free(map, r, m)) continue;
            const bool maximal = m == 1 || !class_free(map, r % (m / 2), m / 2);
            if (!maximal) continue;
            residue = r;
            return true;
        }
        if (m == 1) break;
    }
    return false;
}

SlotAllocator::Outcome SlotAllocator::request(int lane, unsigned slots) {
    release(lane);
    const unsigned modulus = unsigned(kSlots) / slots;
    if (total() + slots > unsigned(kSlotLimit)) return kRefused;

    unsigned residue = 0;
    if (find(map_, modulus, residue)) {
        lanes_[lane] = {true, residue, modulus};
        map_ |= class_mask(residue, modulus);
        return kGranted;
    }

    // repack, the largest reservations first, ties by lane number
    std::array<SlotClass, kLanes> next = lanes_;
    next[lane] = {true, 0, modulus};
    std::vector<int> order;
    for (int l = 0; l < kLanes; ++l)
        if (next[l].valid) order.push_back(l);
    std::stable_sort(order.begin(), order.end(),
                     [&](int a, int b) { return next[a].modulus < next[b].modulus; });
    uint64_t scratch = 0;
    for (int l : order) {
        unsigned r = 0;
        if (!find(scratch, next[l].modulus, r)) return kRefused;
        next[l].residue = r;
        scratch |= class_mask(r, next[l].modulus);
    }
    lanes_ = next;
    map_ = scratch;
    return kRepacked;
}

void SlotAllocator::release(int lane) {
    map_ &= ~lane_mask(lane);
    lanes_[lane] = SlotClass{};
}

void SlotAllocator::clear() {
    map_ = 0;
    lanes_.fill(SlotClass{});
}

std::vector<int> claim_entries(const std::vector<Detection>& table, unsigned count,
                               const std::vector<int>& claiming_lanes, std::array<int, kDetMax>& claims) {
    std::vector<int> chosen;
    std::vector<int> lanes = claiming_lanes;
    std::sort(lanes.begin(), lanes.end());
    for (int lane : lanes) {
        int best = -1;
        for (unsigned e = 0; e < count && e < table.size() && e < unsigned(kDetMax); ++e) {
            if (claims[e] >= 0) continue;
            if (best < 0 || table[e].power > table[best].power) best = int(e);
        }
        if (best >= 0) claims[best] = lane;
        chosen.push_back(best);
    }
    return chosen;
}

Record unpack_record(const uint32_t* words) {
    Record r;
    r.time = uint64_t(field(words, kDrTimeLsb, 32)) | (uint64_t(field(words, kDrTimeLsb + 32, 32)) << 32);
    r.first_seq = field(words, kDrFirstSeqLsb, 32);
    r.samples = field(words, kDrSamplesLsb, 32);
    r.rate = field(words, kDrRateLsb, 32);
    r.offset = field(words, kDrOffsetLsb, 32);
    r.burst = field(words, kDrBurstLsb, 16);
    r.cls = field(words, kDrClsLsb, 4);
    r.dcode = field(words, kDrDcodeLsb, 3);
    r.lane = field(words, kDrLaneLsb, 3);
    r.epoch = field(words, kDrEpochLsb, 4);
    r.token = field(words, kDrToken, 1);
    r.acquisition = field(words, kDrAcq, 1);
    r.reject = field(words, kDrReject, 1);
    r.error = field(words, kDrError, 1);
    return r;
}

void pack_record(const Record& r, uint32_t* words) {
    set_field(words, kDrTimeLsb, 32, r.time & 0xffffffffu);
    set_field(words, kDrTimeLsb + 32, 32, r.time >> 32);
    set_field(words, kDrFirstSeqLsb, 32, r.first_seq);
    set_field(words, kDrSamplesLsb, 32, r.samples);
    set_field(words, kDrRateLsb, 32, r.rate);
    set_field(words, kDrOffsetLsb, 32, r.offset);
    set_field(words, kDrBurstLsb, 16, r.burst);
    set_field(words, kDrClsLsb, 4, r.cls);
    set_field(words, kDrDcodeLsb, 3, r.dcode);
    set_field(words, kDrLaneLsb, 3, r.lane);
    set_field(words, kDrEpochLsb, 4, r.epoch);
    set_field(words, kDrToken, 1, r.token);
    set_field(words, kDrAcq, 1, r.acquisition);
    set_field(words, kDrReject, 1, r.reject);
    set_field(words, kDrError, 1, r.error);
}

uint64_t record_time(uint64_t t0, unsigned dcode, uint32_t first_seq) {
    return t0 + uint64_t(decimation(dcode)) * first_seq;
}

bool same_record(const Record& a, const Record& b) {
    return a.time == b.time && a.first_seq == b.first_seq && a.samples == b.samples && a.rate == b.rate &&
           a.offset == b.offset && a.burst == b.burst && a.cls == b.cls && a.dcode == b.dcode &&
           a.lane == b.lane && a.epoch == b.epoch && a.token == b.token && a.acquisition == b.acquisition &&
           a.reject == b.reject && a.error == b.error;
}

}  // namespace tkd_sch
