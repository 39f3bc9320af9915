#include "tkd_block_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace tkd_block {

PsdTrack::PsdTrack(const AdcSource& adc, const GlobalSettings& settings) : adc_(adc), settings_(settings) {}

// frames start at ADC beat 0 and every frame is enabled, so period p holds frames p F to p F + F - 1
void PsdTrack::next_pass() {
    const int points = TkdPsdModel::kPoints;
    std::vector<int> i(points);
    std::vector<int> q(points);
    for (;;) {
        for (int n = 0; n < points; ++n) {
            i[n] = adc_.re(frame_ * points + n);
            q[n] = adc_.im(frame_ * points + n);
        }
        ++frame_;
        if (!model_.output_frame(model_.frame_power(i, q), true, settings_.psd_fcode)) continue;

        TkdPsdPass pass;
        model_.start_pass(settings_.psd, &pass);
        model_.update_floor(pass.floor_estimate);
        if (pass.published) {
            tables_.push_back(pass.table);
            period_ends_.push_back(frame_ * points);
            return;
        }
    }
}

const TkdPsdTable& PsdTrack::table(unsigned count) {
    while (tables_.size() < count) next_pass();
    return tables_.at(count - 1);
}

uint64_t PsdTrack::period_end(unsigned count) {
    table(count);
    return period_ends_.at(count - 1);
}

Tuning tune_fixed(const LaneBank& bank, unsigned floor) {
    Tuning tuning;
    tuning.word = bank.centre;
    tuning.width = bank.bandwidth;
    tuning.dcode = tkd_sch::decimation_code(bank.bandwidth);
    tuning.floor = floor;
    return tuning;
}

std::vector<Tuning> tune_auto(const TkdPsdTable& table, const std::vector<int>& lanes,
                              std::array<int, tkd_sch::kDetMax>& claims) {
    std::vector<tkd_sch::Detection> detections;
    for (const TkdPsdEntry& entry : table.entries) detections.push_back({entry.center, entry.width, entry.power});
    const std::vector<int> chosen = tkd_sch::claim_entries(detections, table.count, lanes, claims);

    std::vector<Tuning> tunings;
    for (int entry : chosen) {
        Tuning tuning;
        tuning.entry = entry;
        tuning.floor = table.floor;
        if (entry >= 0) {
            tuning.word = table.entries[entry].center << 20;
            tuning.width = table.entries[entry].width;
            tuning.dcode = tkd_sch::decimation_code(tuning.width);
            tuning.band_power = table.entries[entry].power;
        }
        tunings.push_back(tuning);
    }
    return tunings;
}

std::array<int, tkd_sch::kDetMax> claim_flags(const TkdPsdTable& table,
                                              const std::vector<std::pair<int, uint32_t>>& tuned_words) {
    std::array<int, tkd_sch::kDetMax> flags;
    flags.fill(-1);
    for (unsigned e = 0; e < table.count && e < flags.size(); ++e) {
        const int centre = int(table.entries[e].center & 0xFFF) - ((table.entries[e].center & 0x800) ? 4096 : 0);
        const int half = int(table.entries[e].width / 2);
        for (const auto& [lane, word] : tuned_words) {
            const int bin = int(word >> 20) - ((word & 0x80000000u) ? 4096 : 0);
            if (std::abs(bin - centre) <= half && (flags[e] < 0 || lane < flags[e])) flags[e] = lane;
        }
    }
    return flags;
}

LaneModel::LaneModel(unsigned lane, const GlobalSettings& settings) : lane_(lane), settings_(settings) {}

void LaneModel::tune(const LaneBank& bank, const Tuning& tuning, uint64_t t0) {
    bank_ = bank;
    tuning_ = tuning;
    tuning_.gain = tkd_sch::lane_gain(bank.gain, bank.automatic, tuning.band_power);
    t0_ = t0;
    next_beat_ = t0;
    next_seq_ = 0;
    epoch_ = (epoch_ + 1) & 15;
    failures_ = 0;
    confirming_ = false;
    attempts_.clear();
    analyses_.clear();
    bursts_.clear();

    TkdLaneTuning ddc;
    ddc.enable = true;
    ddc.word = tuning.word;
    ddc.dcode = tuning.dcode;
    ddc.gain = tuning_.gain;
    ddc.epoch = epoch_;
    ddc_.commit(ddc);
    start_capture(0);
}

void LaneModel::run(const AdcSource& adc, uint64_t end) {
    TkdLaneSample sample;
    while (next_beat_ < end) {
        const uint64_t beat = next_beat_++;
        if (!ddc_.push(adc.re(beat), adc.im(beat), &sample)) continue;
        next_seq_ = sample.seq + 1;
        lane_sample(sample);
    }
}

void LaneModel::commit(const LaneBank& bank) {
    bank_.clen = bank.clen;
    bank_.weight_lane = bank.weight_lane;
    bank_.ncode = bank.ncode;
    bank_.llr_scale = bank.llr_scale;
    bank_.apsk16 = bank.apsk16;
    bank_.apsk32_a = bank.apsk32_a;
    bank_.apsk32_b = bank.apsk32_b;
    if (!demod_) return;
    tkd_demod::LaneBank demod_bank;
    demod_bank.ncode = bank_.ncode & 3;
    demod_bank.llr_gain = bank_.llr_scale & 0xFF;
    demod_bank.r16 = {int32_t(bank_.apsk16 & 0xFFFF), int32_t(bank_.apsk16 >> 16)};
    demod_bank.r32 = {int32_t(bank_.apsk32_a & 0xFFFF), int32_t(bank_.apsk32_a >> 16), int32_t(bank_.apsk32_b & 0xFFFF)};
    demod_bank.gain = tuning_.gain;
    demod_->commit(demod_bank);
}

// the current epoch advances when the drain starts, the closing burst keeps the epoch of its stream
void LaneModel::end_at(uint32_t boundary, bool error) {
    if (demod_) demod_->end_at(boundary, error);
    epoch_ = (epoch_ + 1) & 15;
}

void LaneModel::error_at(uint32_t known_at) {
    if (phase_ == Phase::kIdle) return;
    if (phase_ == Phase::kDemod && demod_->next_seq() != attempts_.back().anchor)
        throw std::logic_error("tkd_block: AXI error of a lane past its anchor, which ends a stream (end_at)");

    // c is the start of the last capture, which BACKOFF has already replaced with the next one
    if (phase_ == Phase::kWait && !analyses_.empty()) capture_start_ = analyses_.back().capture_start;
    demod_.reset();
    fail(known_at, false);
}

void LaneModel::reset() {
    if (demod_) demod_->close();
    demod_.reset();
    capture_.clear();
    epoch_ = (epoch_ + 1) & 15;
    phase_ = Phase::kIdle;
}

void LaneModel::start_capture(uint32_t start) {
    capture_start_ = start;
    capture_.clear();
    phase_ = Phase::kCapture;
}

void LaneModel::lane_sample(const TkdLaneSample& sample) {
    if (phase_ == Phase::kDemod) {
        if (sample.seq >= attempts_.back().anchor) {
            demod_->push(int16_t(sample.i), int16_t(sample.q), sample.seq);
            collect();
        }
        return;
    }
    if (phase_ == Phase::kWait && sample.seq == capture_start_) phase_ = Phase::kCapture;
    if (phase_ != Phase::kCapture || sample.seq < capture_start_) return;

    capture_.push_back({int16_t(sample.i), int16_t(sample.q)});
    if (capture_.size() == tkd_sch::capture_length(bank_.clen)) analyse();
}

void LaneModel::analyse() {
    Attempt attempt;
    attempt.epoch = epoch_;
    attempt.capture_start = capture_start_;
    attempt.anchor = capture_start_ + tkd_sch::anchor_distance(bank_.clen, tuning_.dcode, settings_.cyc_budget,
                                                               settings_.anchor_spacing);

    tkd_cyc::Job job;
    job.lane = lane_;
    job.epoch = epoch_;
    job.clen = bank_.clen;
    job.dcode = tuning_.dcode;
    job.bandwidth = tuning_.width;
    job.rate_threshold = settings_.cyc_rate_threshold;
    job.hint_threshold = settings_.cyc_hint_threshold;
    attempt.analysis = tkd_cyc::analyse(capture_, job);
    const bool found = attempt.analysis.status == tkd_cyc::kOk;
    const bool first = !confirming_;
    const bool certain = tkd_sch::rate_certain(attempt.analysis.quality,
                                               tkd_sch::confirm_level(uint32_t(settings_.cyc_rate_threshold)));
    attempt.rate_known = found && (first ? certain : tkd_sch::rate_agrees(first_rate_, attempt.analysis.rate));
    const bool candidate = found && first && !certain;
    analyses_.push_back({attempt.epoch, attempt.capture_start, attempt.anchor, attempt.analysis, candidate,
                         attempt.rate_known});

    // a first rate below the confirm level only schedules the confirming capture, without a failure or a record,
    // so the attempt is the pair and is listed once, with the confirming capture
    if (candidate) {
        confirming_ = true;
        first_rate_ = attempt.analysis.rate;
        const uint32_t spacing = tkd_sch::retry_spacing(settings_.retry_period, bank_.weight_lane, tuning_.dcode);
        capture_start_ = tkd_sch::confirm_capture(capture_start_, attempt.anchor, spacing);
        capture_.clear();
        epoch_ = (epoch_ + 1) & 15;
        phase_ = Phase::kWait;
        return;
    }
    confirming_ = false;
    attempts_.push_back(attempt);
    if (!attempt.rate_known) {
        fail(attempt.anchor, true);
        return;
    }

    // acquisition block from the settle distance, in lane samples at 4 recip / 2^15 per symbol
    Attempt& admitted = attempts_.back();
    admitted.recip = tkd_sch::recip_of_rate(admitted.analysis.rate);
    admitted.block_start = tkd_sch::acquisition_start(admitted.anchor, settings_.settle, admitted.recip);
    admitted.block_end = tkd_sch::block_end(admitted.block_start, bank_.ncode, admitted.recip);
    start_demod(admitted);
}

void LaneModel::start_demod(const Attempt& attempt) {
    tkd_demod::LaneConfig config;
    config.lane = lane_;
    config.epoch = epoch_;
    config.dcode = tuning_.dcode;
    config.capture_start = attempt.capture_start;
    config.anchor = attempt.anchor;
    config.rot = attempt.analysis.offset;
    config.rate = attempt.analysis.rate;
    config.recip = attempt.recip;
    config.bank = attempt.analysis.bank;

    config.ncode = bank_.ncode;
    config.llr_gain = bank_.llr_scale & 0xFF;
    config.r16 = {int32_t(bank_.apsk16 & 0xFFFF), int32_t(bank_.apsk16 >> 16)};
    config.r32 = {int32_t(bank_.apsk32_a & 0xFFFF), int32_t(bank_.apsk32_a >> 16), int32_t(bank_.apsk32_b & 0xFFFF)};
    config.gain = tuning_.gain;

    config.cma_shift = settings_.car_step & 0x1F;
    config.lms_shift = (settings_.car_step >> 8) & 0x1F;
    config.kpc = settings_.car_loop & 0xFFFF;
    config.kic = settings_.car_loop >> 16;
    config.err_th = settings_.llr_monitor & 0xFF;
    config.snr_low = int16_t(settings_.llr_monitor >> 16);
    config.k16 = settings_.llr_kappa & 0xFFFF;
    config.k32 = settings_.llr_kappa >> 16;
    config.settle = settings_.settle & 0xFFFF;
    config.max_burst = settings_.max_burst & 0xFFFF;
    config.tree = settings_.tree[settings_.tree_select & 1];

    config.floor = tuning_.floor;
    config.fcode = settings_.psd_fcode;
    config.band_power = tuning_.band_power;

    demod_.reset(new tkd_demod::LaneDemod);
    demod_->start(config);
    phase_ = Phase::kDemod;
}

// records of the bursts the back end has closed, and a reject that ends the attempt
void LaneModel::collect() {
    Attempt& attempt = attempts_.back();
    if (demod_->decisions().size() != attempt.decisions.size()) attempt.decisions = demod_->decisions();
    if (demod_->requests().size() != attempt.requests.size()) attempt.requests = demod_->requests();
    for (tkd_demod::DemodBurst& closed : demod_->take_bursts()) {
        // tkd_dma discards the record of a burst that an AXI error ended
        if (closed.error) continue;
        Burst burst;
        BurstRecord& record = burst.record;
        record = record_base(closed.first_seq);
        record.epoch = closed.epoch;
        record.sample_count = closed.sample_count;
        record.first_symbol = closed.first_symbol;
        record.symbol_count = closed.symbol_count;
        record.first_drop = uint32_t(closed.llr_bytes.size() / 48);
        record.rate = attempt.analysis.rate;
        record.offset = attempt.analysis.offset;
        record.snr = closed.snr;
        record.burst = closed.burst;
        record.snr_low = (closed.flags & tkd_demod::kLlrFlagSnrLow) != 0;
        record.reclass = (closed.flags & tkd_demod::kLlrFlagReclass) != 0;
        record.short_window = (closed.flags & tkd_demod::kLlrFlagShort) != 0;
        record.acquisition = closed.acquisition;
        record.reject = closed.reject;
        record.error = closed.error;
        record.cls = closed.cls;
        burst.llr_bytes = std::move(closed.llr_bytes);
        bursts_.push_back(std::move(burst));
    }
    if (demod_->committed()) failures_ = 0;
    if (demod_->rejected()) {
        fail(tkd_sch::reject_index(demod_->stop_seq(), settings_.cum_budget, tuning_.dcode), false);
        demod_.reset();
    }
}

BurstRecord LaneModel::record_base(uint32_t first_seq) const {
    BurstRecord record;
    record.timestamp = timestamp(first_seq);
    record.first_seq = first_seq;
    record.epoch = epoch_;
    record.lane = lane_;
    record.dcode = tuning_.dcode;
    return record;
}

// a failure known at lane sample x and the retry capture it schedules. Before admission no token follows, so the
// record is written here with zero symbols.
void LaneModel::fail(uint32_t known_at, bool before_admission) {
    if (before_admission) {
        Burst burst;
        burst.record = record_base(capture_start_);
        burst.record.acquisition = true;
        burst.record.error = true;

        // no rate is known, RATE and OFFSET are zero
        burst.record.rate = 0;
        burst.record.offset = 0;
        bursts_.push_back(burst);
    }

    ++failures_;
    confirming_ = false;
    const uint32_t spacing = tkd_sch::retry_spacing(settings_.retry_period, bank_.weight_lane, tuning_.dcode);
    const uint32_t gap = tkd_sch::backoff(settings_.backoff_base, settings_.backoff_cap, failures_, tuning_.dcode);
    capture_start_ = tkd_sch::next_capture(capture_start_, known_at, spacing, gap);
    capture_.clear();
    epoch_ = (epoch_ + 1) & 15;
    phase_ = Phase::kWait;
}

BlockModel::BlockModel(const AdcSource& adc, const GlobalSettings& settings) : adc_(adc), psd_(adc, settings) {
    for (unsigned lane = 0; lane < kLanes; ++lane) lanes_.emplace_back(lane, settings);
    claims_.fill(-1);
}

Tuning BlockModel::tune_fixed_lane(const LaneBank& bank, bool psd_enable, bool floor_valid, unsigned floor) {
    if (tkd_sch::floor_ready(floor_valid, psd_enable)) return tune_fixed(bank, floor);
    return tune_fixed(bank, psd_.table(1).floor);
}

Tuning BlockModel::claim(unsigned lane, unsigned publish) {
    release(lane);
    return tune_auto(psd_.table(publish), {int(lane)}, claims_).at(0);
}

std::vector<Tuning> BlockModel::claim_lanes(std::vector<int> lanes, unsigned publish) {
    std::sort(lanes.begin(), lanes.end());
    for (int lane : lanes) release(unsigned(lane));
    return tune_auto(psd_.table(publish), lanes, claims_);
}

std::array<int, tkd_sch::kDetMax> BlockModel::claim_flags(unsigned publish) {
    std::vector<std::pair<int, uint32_t>> tuned;
    for (const LaneModel& lane : lanes_) {
        if (lane.tuned() && lane.automatic()) tuned.push_back({int(lane.lane()), lane.tuning().word});
    }
    return tkd_block::claim_flags(psd_.table(publish), tuned);
}

void BlockModel::release(unsigned lane) {
    for (int& holder : claims_) {
        if (holder == int(lane)) holder = -1;
    }
}

void BlockModel::run(uint64_t end) {
    for (LaneModel& lane : lanes_) {
        if (lane.tuned()) lane.run(adc_, end);
    }
}

Burst store_entry(const std::vector<Burst>& bursts, size_t first, size_t count, const std::vector<uint32_t>& written) {
    Burst entry;
    BurstRecord& record = entry.record;
    for (size_t k = 0; k < count; ++k) {
        const Burst& burst = bursts.at(first + k);
        const BurstRecord& later = burst.record;
        const uint32_t groups = groups_of(burst);
        const uint32_t kept = std::min(groups, written.at(k));
        if (k == 0) {
            record = later;
            record.sample_count = 0;
            record.symbol_count = 0;
            record.first_drop = 0;
            record.drop_count = 0;
        }
        record.rate = later.rate;
        record.offset = later.offset;
        record.snr = later.snr;
        record.cls = later.cls;
        record.dcode = later.dcode;
        record.epoch = later.epoch;
        record.sample_count += later.sample_count;
        record.symbol_count += later.symbol_count;
        record.first_drop += kept;
        record.drop_count += groups - kept;
        record.snr_low |= later.snr_low;
        record.reclass |= later.reclass;
        record.short_window |= later.short_window;
        record.error |= later.error;
        record.acquisition |= later.acquisition;
        record.reject |= later.reject;
        entry.llr_bytes.insert(entry.llr_bytes.end(), burst.llr_bytes.begin(), burst.llr_bytes.begin() + 48 * kept);
    }
    record.truncated = record.drop_count != 0;
    record.burst_count = unsigned(std::min<size_t>(count, 255));
    record.merged = count > 1;
    return entry;
}

const char* class_name(unsigned cls) {
    static const char* names[] = {"none", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    if (cls < 8) return names[cls];
    return cls == 15 ? "reject" : "invalid";
}

}  // namespace tkd_block
