#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "tb_channel.h"
#include "tkd_car_model.h"
#include "tkd_tim_model.h"

// one lane's acquisition: cma up to a block of block_symbols, the class decision after it, then run
struct LaneSpec {
    ChannelSpec channel;
    unsigned bank = 6;
    double residual = 0.0;
    int block_at = 1500;
    int block_symbols = 1024;
    unsigned cls = kChannelQpsk;
    unsigned epoch = 0;
    int extra_blocks = 0;
    int extra_spacing = 3000;
    int commit_every = 0;
    // carrier phase added to the channel, degrees
    double phase = 0.0;
    // the carrier changes to step_cls from channel symbol step_at on, 0 for none
    int step_at = 0;
    unsigned step_cls = kChannelQpsk;
};

struct LaneStream {
    std::vector<tkd_car::HalfToken> tokens;
    std::vector<std::complex<double>> sent;
    std::vector<std::size_t> decisions;
    double sps = 0.0;
};

// apsk radii of the channel in Q2.14, as software writes them
inline std::array<int32_t, 2> radii16() {
    const auto r = apsk_radii(kChannel16apsk);
    return {int32_t(std::lround(r[0] * 16384.0)), int32_t(std::lround(r[1] * 16384.0))};
}

inline std::array<int32_t, 3> radii32() {
    const auto r = apsk_radii(kChannel32apsk);
    return {int32_t(std::lround(r[0] * 16384.0)), int32_t(std::lround(r[1] * 16384.0)),
            int32_t(std::lround(r[2] * 16384.0))};
}

// lane samples through the tim model, with the block and boundary flags placed on lane samples
inline LaneStream make_lane_stream(std::mt19937_64& rng, const LaneSpec& spec, unsigned lane) {
    LaneStream stream;
    ChannelSpec channel = spec.channel;
    channel.cls = spec.cls;
    channel.alpha = 0.05 * (spec.bank + 1);
    const double sps = channel.sps;
    stream.sps = sps;
    // the front rotator removes all but the residual, given in cycles per symbol
    const double removed = channel.offset - spec.residual / sps;
    ChannelOut out = make_channel(rng, channel);

    // a class change keeps the level and the noise, so the new carrier is generated alike and spliced in
    if (spec.step_at > 0) {
        ChannelSpec next = channel;
        next.cls = spec.step_cls;
        std::mt19937_64 other(rng());
        const ChannelOut tail = make_channel(other, next);
        for (std::size_t n = std::size_t(spec.step_at * sps); n < out.re.size() && n < tail.re.size(); ++n) {
            out.re[n] = tail.re[n];
            out.im[n] = tail.im[n];
        }
        for (std::size_t k = std::size_t(spec.step_at); k < out.symbols.size(); ++k) out.symbols[k] = tail.symbols[k];
    }
    stream.sent = out.symbols;
    if (spec.phase != 0.0) {
        const double c = std::cos(spec.phase * M_PI / 180.0);
        const double s = std::sin(spec.phase * M_PI / 180.0);
        for (std::size_t n = 0; n < out.re.size(); ++n) {
            const double re = out.re[n];
            const double im = out.im[n];
            out.re[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * c - im * s))));
            out.im[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * s + im * c))));
        }
    }

    tkd_tim::LaneSettings settings;
    settings.rate = uint32_t(std::llround(4.0 / sps * double(1u << 30)));
    settings.recip = sch_recip(settings.rate);
    settings.bank = spec.bank;
    settings.rot = uint32_t(int64_t(std::llround(removed * 4294967296.0)));

    std::vector<long> block_samples;
    std::vector<long> boundary_samples;
    std::vector<long> commit_samples;
    long last_end = 0;
    for (int b = 0; b <= spec.extra_blocks; ++b) {
        const long start = spec.block_at + long(b) * (spec.block_symbols + spec.extra_spacing);
        block_samples.push_back(long(std::floor(start * sps)));
        boundary_samples.push_back(long(std::floor((start + spec.block_symbols) * sps)) - 1);
        last_end = start + spec.block_symbols;
    }
    for (long m = 1; spec.commit_every > 0 && (last_end + m * spec.commit_every) * sps < double(out.re.size()); ++m)
        commit_samples.push_back(long(std::floor((last_end + m * spec.commit_every) * sps)) - 1);
    tkd_tim::Model tim;
    for (std::size_t n = 0; n < out.re.size(); ++n) {
        tkd_tim::Sample sample;
        sample.re = out.re[n];
        sample.im = out.im[n];
        sample.seq = uint32_t(n);
        sample.epoch = spec.epoch;
        for (long value : block_samples)
            if (long(n) == value) sample.flags |= tkd_tim::kSampleBlock;
        bool decision = false;
        for (long value : boundary_samples)
            if (long(n) == value) decision = true;
        for (long value : commit_samples)
            if (long(n) == value) sample.flags |= tkd_tim::kSampleBoundary;
        if (decision || n + 1 == out.re.size()) sample.flags |= tkd_tim::kSampleBoundary;
        tkd_tim::Token token;
        if (!tim.sample(lane, sample, spec.epoch, settings, token)) continue;
        tkd_car::HalfToken half;
        half.re = token.re;
        half.im = token.im;
        half.seq = token.seq;
        half.epoch = token.epoch;
        half.lane = lane;
        half.flags = token.flags;
        if (decision) stream.decisions.push_back(stream.tokens.size());
        stream.tokens.push_back(half);
    }
    return stream;
}

// tap gain of the decision, one over the rms of the last 1,024 symbols, as the float prototype forms it
inline unsigned decision_gain(const std::vector<tkd_car::Symbol>& symbols) {
    double power = 0.0;
    long count = 0;
    for (auto it = symbols.rbegin(); it != symbols.rend() && count < 1024; ++it) {
        if (it->flags & tkd_car::kFlagMark) continue;
        power += (double(it->re) * it->re + double(it->im) * it->im) / (16384.0 * 16384.0);
        ++count;
    }
    if (count == 0 || power <= 0.0) return 1u << 14;
    const double gain = 16384.0 / std::sqrt(power / double(count));
    return unsigned(std::min(65535.0, std::round(gain)));
}
