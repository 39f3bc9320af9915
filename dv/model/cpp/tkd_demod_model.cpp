#include "tkd_demod_model.h"

#include <stdexcept>
#include <string>

#include "tkd_sch_model.h"

namespace tkd_demod {

namespace {

// true when a comes at or before b in the wrapping sample index
bool not_after(uint32_t a, uint32_t b) { return int32_t(a - b) <= 0; }

}  // namespace

void LaneDemod::start(const LaneConfig& config) {
    config_ = config;
    tim_.reset();
    car_.reset();
    llr_.reset();
    accumulator_.restart();
    symbols.clear();

    tim_settings_.rot = config.rot;
    tim_settings_.rate = config.rate;
    tim_settings_.recip = config.recip & 0xFFFFu;
    tim_settings_.bank = config.bank;

    car_settings_ = tkd_car::LaneSettings();
    car_settings_.epoch = config.epoch;
    car_settings_.cls = tkd_car::kNone;
    car_settings_.bank = config.bank;
    car_settings_.r16 = config.r16;
    car_settings_.r32 = config.r32;
    car_globals_.cma_shift = config.cma_shift;
    car_globals_.lms_shift = config.lms_shift;
    car_globals_.kpc = config.kpc;
    car_globals_.kic = config.kic;

    cum_settings_ = tkd_cum::LaneSettings();
    cum_settings_.epoch = config.epoch;
    cum_settings_.floor = config.floor;
    cum_settings_.fcode = config.fcode;
    cum_settings_.gain = config.gain;
    cum_settings_.dcode = config.dcode;
    cum_settings_.rate = config.rate;
    cum_settings_.ncode = config.ncode & 3;

    // no decision yet, so tkd_sch drives a zero noise word
    llr_settings_ = tkd_llr::LaneSettings();
    llr_settings_.gain = config.llr_gain & 0xFFu;
    llr_settings_.noise_mant = 0;
    llr_settings_.noise_exp = 0;
    llr_settings_.r16 = {int(config.r16[0]), int(config.r16[1])};
    llr_settings_.r32 = {int(config.r32[0]), int(config.r32[1]), int(config.r32[2])};
    tkd_llr::GlobalSettings global;
    global.err_th = config.err_th;
    global.snr_low = config.snr_low;
    global.k16 = config.k16;
    global.k32 = config.k32;
    llr_.set_global(global);

    state_ = kAcquire;
    rejected_ = false;
    committed_ = false;
    cls_ = tkd_cum::kNone;
    expected_seq_ = config.anchor;
    stop_seq_ = 0;

    // acquisition block from the settle count after the anchor
    block_start_ = tkd_sch::acquisition_start(config.anchor, config.settle & 0xFFFFu, tim_settings_.recip);
    block_end_ = tkd_sch::block_end(block_start_, config.ncode & 3, tim_settings_.recip);
    block_pending_ = true;
    end_pending_ = true;
    block_closed_ = false;
    max_pending_ = false;
    max_boundary_ = 0;
    stop_pending_ = false;
    stop_boundary_ = 0;
    stop_error_ = false;
    bank_pending_ = false;

    burst_first_seq_ = config.capture_start;
    burst_cls_ = tkd_cum::kNone;
    burst_acquisition_ = true;
    sch_fields_.clear();
    decisions_.clear();
    requests_.clear();
    bursts_.clear();
    records_taken_ = 0;
    group_bytes_.clear();
}

void LaneDemod::push(int16_t re, int16_t im, uint32_t seq) {
    if (state_ == kIdle || state_ == kStopped) return;
    if (seq != expected_seq_)
        throw std::runtime_error("tkd_demod: lane sample " + std::to_string(seq) + " pushed where " +
                                 std::to_string(expected_seq_) + " was expected");
    ++expected_seq_;

    // flags that tkd_cap puts on the popped sample
    tkd_tim::Sample sample;
    sample.re = re;
    sample.im = im;
    sample.seq = seq;
    sample.epoch = config_.epoch;
    const bool at_block = block_pending_ && seq == block_start_;
    const bool at_end = end_pending_ && seq + 1 == block_end_;
    const bool at_max = max_pending_ && seq + 1 == max_boundary_;
    const bool at_stop = stop_pending_ && seq + 1 == stop_boundary_;
    if (at_block) {
        sample.flags |= tkd_tim::kSampleBlock;
        block_pending_ = false;
    }
    if (at_end || at_max || at_stop) sample.flags |= tkd_tim::kSampleBoundary;

    // tkd_tim, tkd_car, then tkd_cum and tkd_llr on the same symbol token
    tkd_tim::Token token;
    if (tim_.sample(config_.lane, sample, config_.epoch, tim_settings_, token)) {
        tkd_car::HalfToken half;
        half.re = token.re;
        half.im = token.im;
        half.seq = token.seq;
        half.epoch = token.epoch;
        half.lane = token.lane;
        half.flags = token.flags;
        half.shift = token.shift;
        tkd_car::Symbol symbol;
        if (car_.token(half, car_settings_, car_globals_, symbol)) {
            if (keep_symbols) symbols.push_back(symbol);

            tkd_cum::Symbol cum_symbol;
            cum_symbol.re = symbol.re;
            cum_symbol.im = symbol.im;
            cum_symbol.epoch = symbol.epoch;
            cum_symbol.lane = symbol.lane;
            cum_symbol.flags = symbol.flags;
            if (accumulator_.token(cum_symbol, cum_settings_.ncode)) block_closed_ = true;

            tkd_llr::Symbol llr_symbol;
            llr_symbol.re = symbol.re;
            llr_symbol.im = symbol.im;
            llr_symbol.dec = symbol.dec;
            llr_symbol.cls = symbol.cls;
            llr_symbol.seq = symbol.seq;
            llr_symbol.epoch = symbol.epoch;
            llr_symbol.lane = symbol.lane;
            llr_symbol.flags = symbol.flags;
            llr_.symbol(llr_symbol, config_.epoch, llr_settings_);
        }
    }

    // the boundary locks when its flagged sample is popped, ahead of the request of the same token
    if (at_stop) {
        DemodBurst fields;
        fields.lane = config_.lane;
        fields.epoch = config_.epoch;
        fields.first_seq = burst_first_seq_;
        fields.sample_count = stop_boundary_ - burst_first_seq_;
        fields.cls = burst_cls_;
        fields.acquisition = burst_acquisition_;
        fields.error = stop_error_;
        sch_fields_.push_back(fields);
        stop_pending_ = false;
        stop_seq_ = stop_boundary_;
        state_ = kStopped;
        llr_.requests.clear();
    } else if (at_end || at_max) {
        lock_boundary(at_end);
    }

    while (!llr_.requests.empty()) {
        const tkd_llr::Request request = llr_.requests.front();
        llr_.requests.pop_front();
        place_reclass(request);
    }
    collect();
}

void LaneDemod::lock_boundary(bool block_end) {
    const uint32_t boundary = block_end ? block_end_ : max_boundary_;

    DemodBurst fields;
    fields.lane = config_.lane;
    fields.epoch = config_.epoch;
    fields.first_seq = burst_first_seq_;
    fields.sample_count = boundary - burst_first_seq_;
    fields.cls = burst_cls_;
    fields.acquisition = burst_acquisition_;

    if (!block_end) {
        max_pending_ = false;
        if (state_ == kRun) max_pending_ = tkd_sch::max_burst_boundary(boundary, config_.max_burst, max_boundary_);
        sch_fields_.push_back(fields);
        burst_first_seq_ = boundary;
        burst_acquisition_ = false;
        take_bank();
        return;
    }

    // decision on the block that the boundary token closed
    end_pending_ = false;
    if (!block_closed_) throw std::logic_error("tkd_demod: block end without a closed block");
    block_closed_ = false;
    // tkd_cum keeps the last noise gain of the epoch
    for (const tkd_car::NoiseGain& gain : car_.gains) {
        if (gain.lane != config_.lane || gain.epoch != config_.epoch) continue;
        cum_settings_.eqg_mant = gain.mant;
        cum_settings_.eqg_exp = gain.exp;
    }
    car_.gains.clear();
    const tkd_cum::Block& block = accumulator_.closed();
    Decision decision;
    decision.acquisition = state_ == kAcquire;
    decision.block_start = block_start_;
    decision.block_end = block_end_;
    decision.symbols = block.count;
    decision.result = tkd_cum::evaluate(block.sums, block.ncode, block.is_short, cum_settings_, config_.tree,
                                        config_.lane, config_.epoch);
    decisions_.push_back(decision);

    if (decision.result.status != tkd_cum::kOk) {
        fields.reject = true;
        sch_fields_.push_back(fields);
        rejected_ = true;
        stop_seq_ = boundary;
        state_ = kStopped;
        max_pending_ = false;
        return;
    }

    // commit at e, in force from the first token after the boundary
    take_bank();
    cls_ = decision.result.cls;
    committed_ = true;
    car_settings_.cls = cls_;
    car_settings_.gain = decision.result.gain;
    llr_settings_.noise_mant = decision.result.noise_mant;
    llr_settings_.noise_exp = decision.result.noise_exp;
    sch_fields_.push_back(fields);
    burst_first_seq_ = boundary;
    burst_cls_ = cls_;
    burst_acquisition_ = false;
    state_ = kRun;
    max_pending_ = tkd_sch::max_burst_boundary(boundary, config_.max_burst, max_boundary_);
}

void LaneDemod::place_reclass(const tkd_llr::Request& monitor) {
    const uint32_t request_seq = monitor.seq;
    ReclassRequest request;
    request.seq = request_seq;
    request.reason = monitor.reason;
    request.error = monitor.error;
    request.threshold = monitor.threshold;
    if (state_ != kRun) {
        requests_.push_back(request);
        return;
    }

    uint32_t pending = 0;
    if (max_pending_ && tkd_sch::reclass_keeps(request_seq, max_boundary_)) pending = max_boundary_;
    else max_pending_ = false;
    block_start_ = tkd_sch::reclass_start(request_seq, pending);
    block_end_ = tkd_sch::block_end(block_start_, config_.ncode & 3, tim_settings_.recip);
    block_pending_ = true;
    end_pending_ = true;
    state_ = kReclass;
    request.placed = true;
    request.block_start = block_start_;
    request.block_end = block_end_;
    requests_.push_back(request);
}

void LaneDemod::collect() {
    for (const tkd_llr::Beat& beat : llr_.beats) {
        if (beat.kind == 0) {
            for (uint32_t word : beat.data)
                for (int byte = 0; byte < 4; ++byte) group_bytes_.push_back(uint8_t(word >> (8 * byte)));
            continue;
        }
        if (records_taken_ >= llr_.records.size() || sch_fields_.empty())
            throw std::logic_error("tkd_demod: record token without its burst fields");
        const tkd_llr::Record& record = llr_.records[records_taken_++];
        DemodBurst burst = sch_fields_.front();
        sch_fields_.pop_front();
        burst.burst = record.burst;
        burst.first_symbol = record.first;
        burst.symbol_count = record.count;
        burst.snr = record.snr;
        burst.flags = record.flags;
        burst.llr_cls = record.cls;
        burst.pad = record.pad;
        burst.llr_bytes.swap(group_bytes_);
        group_bytes_.clear();
        bursts_.push_back(std::move(burst));
    }
    llr_.beats.clear();
}

void LaneDemod::take_bank() {
    if (!bank_pending_) return;
    bank_pending_ = false;
    config_.ncode = bank_.ncode & 3;
    config_.llr_gain = bank_.llr_gain & 0xFFu;
    config_.r16 = bank_.r16;
    config_.r32 = bank_.r32;
    config_.gain = bank_.gain & 0xFFFFu;
    cum_settings_.ncode = config_.ncode;
    cum_settings_.gain = config_.gain;
    car_settings_.r16 = config_.r16;
    car_settings_.r32 = config_.r32;
    llr_settings_.gain = config_.llr_gain;
    llr_settings_.r16 = {int(config_.r16[0]), int(config_.r16[1])};
    llr_settings_.r32 = {int(config_.r32[0]), int(config_.r32[1]), int(config_.r32[2])};
}

void LaneDemod::commit(const LaneBank& bank) {
    bank_ = bank;
    bank_pending_ = true;
}

// the end replaces a block or a maximum burst boundary that has not been reached
void LaneDemod::end_at(uint32_t boundary, bool error) {
    if (state_ == kIdle || state_ == kStopped) return;
    if (!not_after(expected_seq_ + 1, boundary))
        throw std::runtime_error("tkd_demod: end boundary " + std::to_string(boundary) + " already passed");
    stop_pending_ = true;
    stop_boundary_ = boundary;
    stop_error_ = error;
    if (max_pending_ && !not_after(max_boundary_, boundary)) max_pending_ = false;

    // No reclassification block is cut by an end boundary. tkd_sch places none while the retune or error is
    // pending, because its block would start after the end, and one placed before waits for its block end.
    // A block that has not started when the end is known therefore belongs to a request the design never placed.
    if (state_ == kReclass && block_pending_ && !not_after(block_end_, boundary)) {
        block_pending_ = false;
        end_pending_ = false;
        state_ = kRun;
        if (!requests_.empty() && requests_.back().placed) requests_.back().placed = false;
    }
    if (end_pending_ && !not_after(block_end_, boundary)) end_pending_ = false;
    if (block_pending_ && !not_after(block_start_ + 1, boundary)) block_pending_ = false;
}

void LaneDemod::close() {
    if (state_ == kIdle) return;
    llr_.close(config_.lane);
    llr_.beats.clear();
    group_bytes_.clear();
    sch_fields_.clear();
    state_ = kStopped;
}

std::vector<DemodBurst> LaneDemod::take_bursts() {
    std::vector<DemodBurst> out;
    out.swap(bursts_);
    return out;
}

}  // namespace tkd_demod
