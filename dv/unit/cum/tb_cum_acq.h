#pragma once

#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "tb_channel.h"
#include "tkd_car_model.h"
#include "tkd_cum_model.h"
#include "tkd_sch_model.h"
#include "tkd_tim_model.h"

// acquisition block of one carrier as tkd_car delivers it: CMA and the timing loop still adapting, phase loop
// off, and the residual offset of tkd_cyc turning the constellation over the block
struct CumAcqBlock {
    // the tokens of the block and the 600 before it, which set the block shift
    std::vector<tkd_cum::Symbol> tokens;
    tkd_cum::LaneSettings settings;
    tkd_cum::Result result;
    double sps = 0.0;
    double residual = 0.0;
    // level shift of tkd_tim in force at the end of the block
    int shift = 0;
};

constexpr std::size_t kCumAcqHistory = 600;

// floor word of a lane noise n0 at GAIN 256 and fcode 0, the inverse of the noise path of the tkd_cum page
inline unsigned cum_acq_floor(double n0, unsigned dcode) {
    const double ls = 1024.0 * std::log2(n0);
    const double fl = (ls - 3497.0 - 1082.0 - 6144.0 + 1024.0 * (dcode + 32.0)) / 16.0;
    return unsigned(std::max(0L, std::min(4095L, std::lround(fl))));
}

// make_channel of tb_channel.h with the pulse taken from a table at 1/512 symbol with linear interpolation,
// which keeps its error near 1e-6 of the peak and makes a block about four times faster to generate
inline ChannelOut cum_acq_channel(std::mt19937_64& rng, const ChannelSpec& spec) {
    constexpr int kSteps = 512;
    const int half = spec.span / 2 + 1;
    std::vector<double> pulse(std::size_t(2 * half * kSteps + 2));
    for (std::size_t i = 0; i < pulse.size(); ++i)
        pulse[i] = tkd_tim::rrc_pulse(spec.alpha, double(i) / kSteps - half);
    auto shape = [&](double t) {
        const double position = (t + half) * kSteps;
        const std::size_t index = std::size_t(position);
        const double fraction = position - double(index);
        return pulse[index] + fraction * (pulse[index + 1] - pulse[index]);
    };

    ChannelOut out;
    const auto points = class_points(spec.cls);
    std::uniform_int_distribution<std::size_t> pick(0, points.size() - 1);
    for (int k = 0; k < spec.symbols; ++k) out.symbols.push_back(points[pick(rng)]);
    const long samples = long((spec.symbols - spec.span) * spec.sps);
    std::vector<std::complex<double>> x(std::size_t(samples > 0 ? samples : 0));
    const double step = (1.0 + spec.drift) / spec.sps;
    double power = 0.0;
    for (long n = 0; n < samples; ++n) {
        const double t = n * step - spec.tau;
        const long first = long(std::floor(t - spec.span / 2.0));
        std::complex<double> sum = 0.0;
        for (int d = 0; d <= spec.span; ++d) {
            const long k = first + d;
            if (k < 0 || k >= spec.symbols) continue;
            sum += out.symbols[std::size_t(k)] * shape(t - double(k));
        }
        x[std::size_t(n)] = sum;
        power += std::norm(sum);
    }
    const double scale = samples > 0 ? spec.level / std::sqrt(power / double(samples)) : 1.0;
    const double es = spec.level * spec.level * spec.sps;
    const double n0 = es / std::pow(10.0, spec.esn0_db / 10.0);
    std::normal_distribution<double> normal(0.0, std::sqrt(n0 / 2.0));
    for (long n = 0; n < samples; ++n) {
        std::complex<double> value = x[std::size_t(n)] * scale + std::complex<double>(normal(rng), normal(rng));
        value *= std::polar(1.0, 2.0 * M_PI * spec.offset * double(n));
        out.re.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(value.real() * 32768.0)))));
        out.im.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(value.imag() * 32768.0)))));
    }
    return out;
}

// settle is the SCH_SETTLE reset value and the block 1,024 << ncode symbols (4,096 by default). The residual is drawn within
// +-residual_limit cycles per symbol, or with residual_normal from a normal law whose 95th percentile of the magnitude
// is residual_limit. The rate is drawn from 2.4 to 4.6 samples per symbol, roll-off 0.2 to 0.35, timing drift within
// 20 ppm and the lane level (signal rms at the lane input) log-uniform between its limits
inline CumAcqBlock cum_acq_block(std::mt19937_64& rng, unsigned cls, double esn0_db, double residual_limit,
                                 const std::array<uint32_t, tkd_cum::kNodes>& tree, double level_low,
                                 double level_high, bool noise_only = false, unsigned ncode = 2,
                                 bool residual_normal = false) {
    const unsigned settle = 3072;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    CumAcqBlock block;
    block.sps = 2.4 + 2.2 * unit(rng);
    if (residual_normal) {
        std::normal_distribution<double> normal(0.0, residual_limit / 1.96);
        block.residual = normal(rng);
    } else {
        block.residual = residual_limit * (2.0 * unit(rng) - 1.0);
    }
    const unsigned bank = 3 + unsigned(rng() % 4);
    const unsigned dcode = 2;
    const uint32_t anchor = 2048;
    const double offset = 0.01 * (2.0 * unit(rng) - 1.0);

    ChannelSpec channel;
    channel.cls = cls;
    channel.sps = block.sps;
    channel.alpha = 0.05 * (bank + 1);
    channel.esn0_db = esn0_db;
    channel.tau = unit(rng);
    channel.drift = 20e-6 * (2.0 * unit(rng) - 1.0);
    channel.offset = offset;
    channel.level = level_low * std::pow(level_high / level_low, unit(rng));
    channel.symbols = int(anchor / block.sps) + int(settle) + (1024 << ncode) + 120 + channel.span;
    ChannelOut out = cum_acq_channel(rng, channel);

    const double es = channel.level * channel.level * block.sps;
    const double n0 = es / std::pow(10.0, esn0_db / 10.0);
    if (noise_only) {
        std::normal_distribution<double> normal(0.0, std::sqrt(n0 / 2.0));
        for (std::size_t n = 0; n < out.re.size(); ++n) {
            out.re[n] = int16_t(std::lround(normal(rng) * 32768.0));
            out.im[n] = int16_t(std::lround(normal(rng) * 32768.0));
        }
    }

    tkd_tim::LaneSettings tim_settings;
    tim_settings.rate = uint32_t(std::llround(4294967296.0 / block.sps));
    tim_settings.recip = sch_recip(tim_settings.rate) & 0xFFFFu;
    tim_settings.bank = bank;
    tim_settings.rot = uint32_t(int64_t(std::llround((offset - block.residual / block.sps) * 4294967296.0)));
    tkd_car::LaneSettings car_settings;
    car_settings.epoch = 0;
    car_settings.cls = tkd_car::kNone;
    car_settings.bank = bank;
    car_settings.r16 = {0x196A, 0x486E};
    car_settings.r32 = {0x0F81, 0x2C09, 0x51B7};
    const tkd_car::Globals car_globals;

    block.settings.floor = cum_acq_floor(n0, dcode);
    block.settings.dcode = dcode;
    block.settings.rate = tim_settings.rate;
    block.settings.ncode = ncode;

    // block start and end as tkd_sch places them from the anchor
    const uint32_t block_start = tkd_sch::acquisition_start(anchor, settle, tim_settings.recip);
    const uint32_t block_end = tkd_sch::block_end(block_start, ncode, tim_settings.recip);

    tkd_tim::Model tim;
    tkd_car::Model car;
    tkd_cum::LaneAccumulator accumulator;
    bool open = false;
    bool closed = false;
    for (std::size_t n = anchor; n < out.re.size() && !closed; ++n) {
        tkd_tim::Sample sample;
        sample.re = out.re[n];
        sample.im = out.im[n];
        sample.seq = uint32_t(n);
        if (sample.seq == block_start) sample.flags |= tkd_tim::kSampleBlock;
        if (sample.seq + 1 == block_end) sample.flags |= tkd_tim::kSampleBoundary;
        tkd_tim::Token token;
        if (!tim.sample(0, sample, 0, tim_settings, token)) continue;
        tkd_car::HalfToken half;
        half.re = token.re;
        half.im = token.im;
        half.seq = token.seq;
        half.epoch = token.epoch;
        half.lane = token.lane;
        half.flags = token.flags;
        half.shift = token.shift;
        block.shift = token.shift;
        tkd_car::Symbol symbol;
        if (!car.token(half, car_settings, car_globals, symbol)) continue;

        // the noise gain last sent before the block closes is the one the job uses
        for (const tkd_car::NoiseGain& gain : car.gains) {
            block.settings.eqg_mant = gain.mant;
            block.settings.eqg_exp = gain.exp;
        }
        car.gains.clear();

        tkd_cum::Symbol cum_symbol;
        cum_symbol.re = symbol.re;
        cum_symbol.im = symbol.im;
        cum_symbol.flags = symbol.flags & 0xFu;
        if (cum_symbol.flags & tkd_cum::kFlagBlock) open = true;
        if (!open && block.tokens.size() == kCumAcqHistory) block.tokens.erase(block.tokens.begin());
        block.tokens.push_back(cum_symbol);
        closed = accumulator.token(cum_symbol, ncode);
    }
    if (!closed) {
        block.tokens.clear();
        return block;
    }
    const tkd_cum::Block& sums = accumulator.closed();
    block.result = tkd_cum::evaluate(sums.sums, sums.ncode, sums.is_short, block.settings, tree, 0, 0);
    return block;
}
