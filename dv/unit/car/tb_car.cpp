#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstring>

#include "tb_car_bench.h"

namespace {

using tkd_car::kFlagAcq;
using tkd_car::kFlagMark;

constexpr long kWatchdog = 1500000;
constexpr double kEsN0 = 20.0;

bool is_apsk(unsigned cls) { return cls == tkd_car::k16apsk || cls == tkd_car::k32apsk; }

// 95th percentile of the tkd_cyc line offset error, in cycles per symbol, for the line the class gives
double line_error(unsigned cls) {
    if (cls == tkd_car::kBpsk) return 1.3e-4;
    if (cls == tkd_car::k8psk) return 3e-5;
    return 6e-5;
}

LaneSpec lock_spec(unsigned cls, int variant) {
    struct Variant {
        double sps;
        unsigned bank;
        double tau;
        double residual;
        double apsk_residual;
    };
    const Variant variants[4] = {{2.4, 3, 0.3, 1.0, 0.005},
                                 {3.1, 4, -0.2, -1.0, -0.008},
                                 {4.0, 3, 0.45, 0.5, 0.003},
                                 {5.3, 6, -0.4, -0.5, -0.011}};
    const Variant& v = variants[variant % 4];
    LaneSpec spec;
    spec.cls = cls;
    spec.bank = v.bank;
    spec.residual = is_apsk(cls) ? v.apsk_residual : v.residual * line_error(cls);
    spec.channel.sps = v.sps;
    spec.channel.tau = v.tau;
    spec.channel.drift = 5e-5 * (variant % 2 ? -1.0 : 1.0);
    spec.channel.offset = 0.013 * (variant + 1);
    spec.channel.esn0_db = kEsN0;
    spec.block_at = 2000;
    spec.block_symbols = is_apsk(cls) ? 4096 : 1024;
    spec.channel.symbols = spec.block_at + spec.block_symbols + 5200;
    return spec;
}

// mer of the run symbols from 2,500 symbols after the decision, lock at the first 250-symbol window above threshold
void measure_lock(Bench& bench, int lane, const LaneStream& stream, double threshold, const char* name) {
    long first = -1;
    const auto values = run_symbols(bench.rtl[lane], &first);
    bench.result().check(first >= 0 && values.size() > std::size_t(first) + 3500, "run symbols after the decision");
    if (first < 0 || values.size() <= std::size_t(first) + 3500) return;
    const std::vector<std::complex<double>> tail(values.end() - 1000, values.end());
    int lag = 0;
    mer_db(tail, stream.sent, int(values.size()) + 200, &lag);
    lag -= int(values.size()) - 1000;
    const std::vector<std::complex<double>> run(values.begin() + first, values.end());
    const WindowMer windows = windowed_mer(run, stream.sent, lag + int(first), 250, 2500);
    const double mer = 10.0 * std::log10(windows.signal / windows.error);
    long lock = -1;
    for (std::size_t i = 0; i < windows.mer.size() && lock < 0; ++i)
        if (windows.mer[i] >= threshold) lock = long(i * 250);
    std::printf("  lane %d %s sps %.2f: mer %.2f dB, lock within %ld symbols of the decision\n", lane, name,
                stream.sps, mer, lock);
    bench.result().check(mer >= threshold, "run mer within 1 dB of Es/N0");
    bench.result().check(lock >= 0 && lock <= 2500, "lock within 2,500 symbols of the decision");
}

int run_lock(Bench& bench, unsigned cls, const char* name) {
    std::array<LaneStream, 4> streams;
    for (int variant = 0; variant < 4; ++variant) {
        const unsigned lane = unsigned(2 * variant + (cls % 2));
        const LaneSpec spec = lock_spec(cls, variant);
        streams[variant] = make_lane_stream(bench.rng, spec, lane);
        bench.settings[lane].bank = spec.bank;
        bench.add(lane, streams[variant], cls);
    }
    bench.run(kWatchdog);
    bench.compare(name);
    for (int variant = 0; variant < 4; ++variant)
        measure_lock(bench, 2 * variant + int(cls % 2), streams[variant], kEsN0 - 1.0, name);
    for (int lane = 0; lane < kLanes; ++lane) {
        for (int64_t omega : bench.model().omega_loaded[lane])
            std::printf("  lane %d: offset estimate %.6f cycles per symbol\n", lane, double(omega) / 68719476736.0);
    }
    return 0;
}

int test_lock_bpsk(Bench& bench) { return run_lock(bench, tkd_car::kBpsk, "bpsk"); }
int test_lock_qpsk(Bench& bench) { return run_lock(bench, tkd_car::kQpsk, "qpsk"); }
int test_lock_8psk(Bench& bench) { return run_lock(bench, tkd_car::k8psk, "8psk"); }
int test_lock_16apsk(Bench& bench) { return run_lock(bench, tkd_car::k16apsk, "16apsk"); }
int test_lock_32apsk(Bench& bench) { return run_lock(bench, tkd_car::k32apsk, "32apsk"); }
int test_lock_16qam(Bench& bench) { return run_lock(bench, tkd_car::k16qam, "16qam"); }
int test_lock_64qam(Bench& bench) { return run_lock(bench, tkd_car::k64qam, "64qam"); }

// the apsk estimate of the block against the residual offset, at the es/n0 where the page quotes it
int test_apsk_estimate(Bench& bench) {
    std::array<double, kLanes> residual{};
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = lane < 4 ? tkd_car::k16apsk : tkd_car::k32apsk;
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.residual = -0.015 + 0.03 * double(bench.rng() % 10001) / 10000.0;
        spec.channel.esn0_db = cls == tkd_car::k16apsk ? 13.0 : 16.0;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 600;
        residual[lane] = spec.residual;
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
    }
    bench.run(kWatchdog);
    bench.compare("apsk offset");
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& loaded = bench.model().omega_loaded[lane];
        bench.result().check(loaded.size() == 1, "one estimate per lane");
        if (loaded.empty()) continue;
        const double estimate = double(loaded[0]) / 68719476736.0;
        const double error = std::fabs(estimate - residual[lane]);
        std::printf("  lane %d %s: residual %.6f, estimate %.6f, error %.2e cycles per symbol\n", lane,
                    lane < 4 ? "16apsk 13 dB" : "32apsk 16 dB", residual[lane], estimate, error);
        bench.result().check(error < 6e-4, "apsk estimate within 6e-4 cycles per symbol");
    }
    return 0;
}

// apsk lanes at carrier phases spread over a quarter turn: the decision-directed loop must settle at a
// multiple of the 90 degree symmetry and not one outer point away
int run_start_phase(Bench& bench, bool centroid) {
    std::array<LaneStream, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = lane < 4 ? tkd_car::k16apsk : tkd_car::k32apsk;
        LaneSpec spec = lock_spec(cls, lane % 4);
        const double sign = lane % 2 ? -1.0 : 1.0;
        // a front rotator set from a line leaves 1e-5, one set from the spectral centroid up to about 1e-2
        if (centroid) spec.residual = sign * (0.002 + 0.009 * double(bench.rng() % 1000) / 1000.0);
        else spec.residual = sign * 1e-5;
        spec.channel.offset = 0.003 + 0.0071 * double(bench.rng() % 1000) / 1000.0;
        spec.phase = 11.25 * double(lane) + double(bench.rng() % 1000) / 100.0;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], cls);
        std::printf("  lane %d: carrier phase %.1f degrees, residual %.2e cycles per symbol\n", lane, spec.phase,
                    spec.residual);
    }
    bench.run(kWatchdog);
    bench.compare("apsk start phase");
    for (int lane = 0; lane < kLanes; ++lane) {
        long first = -1;
        const auto values = run_symbols(bench.rtl[lane], &first);
        bench.result().check(first >= 0 && values.size() > std::size_t(first) + 3500, "run symbols after the decision");
        if (first < 0 || values.size() <= std::size_t(first) + 3500) continue;

        // rotation of the symbols against the sent ones over the last 2,000, folded into the quarter turn
        const std::vector<std::complex<double>> tail(values.end() - 2000, values.end());
        int lag = 0;
        mer_db(tail, streams[lane].sent, int(values.size()) + 200, &lag);
        std::complex<double> sum = 0.0;
        for (std::size_t i = 0; i < tail.size(); ++i) {
            const long k = long(i) + lag;
            if (k >= 0 && k < long(streams[lane].sent.size())) sum += std::conj(streams[lane].sent[std::size_t(k)]) * tail[i];
        }
        const double degrees = std::arg(sum) * 180.0 / M_PI;
        const double folded = degrees - 90.0 * std::floor((degrees + 45.0) / 90.0);
        std::printf("  lane %d %s: rotation %.1f degrees, %.1f from the nearest quarter turn\n", lane,
                    lane < 4 ? "16apsk" : "32apsk", degrees, folded);
        bench.result().check(std::fabs(folded) < 5.0, "lock within 5 degrees of a quarter turn");
    }
    return 0;
}

int test_apsk_start_phase(Bench& bench) { return run_start_phase(bench, false); }
int test_apsk_start_centroid(Bench& bench) { return run_start_phase(bench, true); }

// lag of the run symbols [from, from + count) against the sent symbols, values[i] carrying sent[i + lag]
int sent_lag(const std::vector<std::complex<double>>& values, const std::vector<std::complex<double>>& sent, long from,
             long count) {
    const std::vector<std::complex<double>> part(values.begin() + from, values.begin() + from + count);
    int lag = 0;
    mer_db(part, sent, int(values.size()) + 200, &lag);
    return lag - int(from);
}

// last run symbol of every 256-symbol window whose error would raise a request, by the error rule of the tkd_llr
// quality monitor: windows counted from the first symbol after the decision, the first not judged, nor the one
// after a request, threshold 16 N0f Te at Te = 2.0 with the decision noise of the carrier's Es/N0
std::vector<long> monitor_requests(const Bench& bench, int lane, double esn0_db, long* run_count) {
    const auto points = tkd_car::class_points(tkd_car::k32apsk, bench.settings[lane].r16, bench.settings[lane].r32);
    const int64_t noise = std::max<int64_t>(int64_t(std::floor(16384.0 * std::pow(10.0, -esn0_db / 10.0))), 32);
    const int64_t threshold = (256 * noise * 32 + 8) >> 4;
    std::vector<long> requests;
    long index = 0;
    int64_t error = 0;
    bool skip = false;
    for (const auto& timed : bench.rtl[lane]) {
        const Symbol& symbol = timed.symbol;
        if (symbol.flags & (kFlagMark | kFlagAcq)) continue;
        const auto& d = points[symbol.dec % points.size()];
        const int64_t er = int64_t(symbol.re) - d.first;
        const int64_t ei = int64_t(symbol.im) - d.second;
        error += (er * er + ei * ei + 8192) >> 14;
        if (++index % 256 != 0) continue;
        const long window = index / 256 - 1;
        if (window > 0 && !skip && error > threshold) {
            requests.push_back(index - 1);
            skip = true;
        } else {
            skip = false;
        }
        error = 0;
    }
    if (run_count) *run_count = index;
    return requests;
}

LaneSpec request_spec(Bench& bench, int lane, double esn0_db) {
    const double sign = lane % 2 ? -1.0 : 1.0;
    LaneSpec spec;
    spec.cls = tkd_car::k32apsk;
    spec.bank = unsigned(4 + lane % 3);
    spec.residual = sign * (0.002 + 0.009 * double(bench.rng() % 1000) / 1000.0);
    spec.channel.sps = 3.1 + 0.12 * double(lane);
    spec.channel.tau = double(bench.rng() % 1000) / 1000.0 - 0.5;
    spec.channel.drift = 2e-5 * sign;
    spec.channel.offset = 0.003 + 0.0071 * double(bench.rng() % 1000) / 1000.0;
    spec.channel.esn0_db = esn0_db;
    spec.phase = 11.25 * double(lane) + double(bench.rng() % 1000) / 100.0;
    spec.block_at = 1500;
    spec.block_symbols = 1024;
    return spec;
}

// 32APSK lanes at 39 dB whose carrier steps to 8PSK or QPSK 300 to 1,200 symbols after the decision: no request
// before the step and one within 512 symbols of it
int test_apsk_step_request(Bench& bench) {
    const double esn0_db = 39.0;
    std::array<LaneStream, kLanes> streams;
    std::array<int, kLanes> delta{};
    std::array<LaneSpec, kLanes> specs;
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSpec spec = request_spec(bench, lane, esn0_db);
        delta[lane] = 300 + (900 * lane) / (kLanes - 1);
        spec.step_at = spec.block_at + spec.block_symbols + delta[lane];
        spec.step_cls = lane % 2 ? kChannelQpsk : kChannel8psk;
        spec.channel.symbols = spec.step_at + 1400;
        specs[lane] = spec;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], tkd_car::k32apsk);
    }
    bench.run(kWatchdog);
    bench.compare("apsk step request");
    for (int lane = 0; lane < kLanes; ++lane) {
        long first = -1;
        const auto values = run_symbols(bench.rtl[lane], &first);
        const bool enough = first >= 0 && values.size() > std::size_t(first) + std::size_t(delta[lane]) + 1000;
        bench.result().check(enough, "run symbols after the step");
        if (!enough) continue;
        const int lag = sent_lag(values, streams[lane].sent, first + 32, delta[lane] - 64);
        const long change = specs[lane].step_at - lag - first;
        const auto requests = monitor_requests(bench, lane, esn0_db, nullptr);
        long seen = -1;
        for (long request : requests) {
            bench.result().check(request >= change, "no request before the step");
            if (seen < 0 && request >= change) seen = request;
        }
        std::printf("  lane %d: step to %s at run symbol %ld (%d after the decision), request at %ld, %ld after the step\n",
                    lane, specs[lane].step_cls == kChannelQpsk ? "QPSK" : "8PSK", change, delta[lane], seen,
                    seen < 0 ? -1 : seen - change);
        bench.result().check(seen >= change && seen - change < 512, "request within 512 symbols of the step");
    }
    return 0;
}

// steady 32APSK lanes at 20 to 39 dB held for 20,000 symbols after the decision: no request and the lock on a
// quarter turn
int test_apsk_steady_request(Bench& bench) {
    const double levels[4] = {20.0, 24.0, 30.0, 39.0};
    std::array<LaneStream, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSpec spec = request_spec(bench, lane, levels[lane / 2]);
        spec.channel.symbols = spec.block_at + spec.block_symbols + 20300;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], tkd_car::k32apsk);
    }
    bench.run(4 * kWatchdog);
    bench.compare("apsk steady request");
    for (int lane = 0; lane < kLanes; ++lane) {
        long count = 0;
        const auto requests = monitor_requests(bench, lane, levels[lane / 2], &count);
        bench.result().check(count >= 20000, "20,000 symbols after the decision");
        for (long request : requests)
            std::printf("  lane %d %.0f dB: request at run symbol %ld\n", lane, levels[lane / 2], request);
        bench.result().check(requests.empty(), "no request on a steady carrier");

        long first = -1;
        const auto values = run_symbols(bench.rtl[lane], &first);
        if (first < 0 || values.size() < 2000) continue;
        const std::vector<std::complex<double>> tail(values.end() - 2000, values.end());
        int lag = 0;
        mer_db(tail, streams[lane].sent, int(values.size()) + 200, &lag);
        std::complex<double> sum = 0.0;
        for (std::size_t i = 0; i < tail.size(); ++i) {
            const long k = long(i) + lag;
            if (k >= 0 && k < long(streams[lane].sent.size())) sum += std::conj(streams[lane].sent[std::size_t(k)]) * tail[i];
        }
        const double degrees = std::arg(sum) * 180.0 / M_PI;
        const double folded = degrees - 90.0 * std::floor((degrees + 45.0) / 90.0);
        std::printf("  lane %d %.0f dB: %zu requests, lock %.1f degrees from the nearest quarter turn\n", lane,
                    levels[lane / 2], requests.size(), folded);
        bench.result().check(std::fabs(folded) < 5.0, "lock within 5 degrees of a quarter turn");
    }
    return 0;
}

// a reclassification block that starts on the first sample after a maximum burst boundary, cut eight lane
// samples later by the end boundary of a retune, as a retuning commit places it
int test_block_cut(Bench& bench) {
    const unsigned classes[4] = {tkd_car::k64qam, tkd_car::k16qam, tkd_car::kQpsk, tkd_car::k8psk};
    for (int lane = 0; lane < 4; ++lane) {
        LaneSpec spec = lock_spec(classes[lane], lane);
        spec.extra_blocks = 1;
        spec.extra_spacing = 1500 + 37 * lane;
        spec.channel.symbols = spec.block_at + 2 * spec.block_symbols + spec.extra_spacing + 200;
        LaneStream stream = make_lane_stream(bench.rng, spec, unsigned(lane));

        // boundary on the token before the second block token, end boundary on the token of its eighth sample
        std::size_t block = 0;
        int seen = 0;
        for (std::size_t i = 0; i < stream.tokens.size() && seen < 2; ++i) {
            if (stream.tokens[i].flags & tkd_tim::kFlagBlock) {
                block = i;
                ++seen;
            }
        }
        bench.result().check(seen == 2 && block > 0, "second block token found");
        if (seen != 2 || block == 0) continue;
        stream.tokens[block - 1].flags |= tkd_tim::kFlagBoundary;
        const uint32_t last_seq = stream.tokens[block].seq + 7;
        std::size_t end = block;
        while (end + 1 < stream.tokens.size() && stream.tokens[end + 1].seq <= last_seq) ++end;
        stream.tokens[end].flags |= tkd_tim::kFlagBoundary;
        stream.tokens.resize(end + 1);
        while (!stream.decisions.empty() && stream.decisions.back() >= end) stream.decisions.pop_back();
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), stream, classes[lane]);
    }
    bench.valid_percent = 80;
    bench.burst_percent = 60;
    bench.run(kWatchdog);
    bench.compare("block cut");
    return 0;
}

// frequency of the block for the classes with a line, residual within the line error of tkd_cyc, against
// the bounds of the tkd_car page (Phase and frequency of the block)
int run_frequency(Bench& bench, double esn0_db, double bound) {
    const unsigned classes[kLanes] = {tkd_car::kBpsk,  tkd_car::kQpsk,  tkd_car::k8psk,  tkd_car::k16qam,
                                      tkd_car::k64qam, tkd_car::kQpsk, tkd_car::k16qam, tkd_car::k64qam};
    const char* names[8] = {"", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    std::array<double, kLanes> residual{};
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = classes[lane];
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.residual = line_error(cls) * (-1.0 + 2.0 * double(bench.rng() % 10001) / 10000.0);
        spec.channel.esn0_db = esn0_db;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 600;
        residual[lane] = spec.residual;
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
    }
    bench.run(kWatchdog);
    bench.compare("block frequency");
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& loaded = bench.model().omega_loaded[lane];
        bench.result().check(loaded.size() == 1, "one estimate per lane");
        if (loaded.empty()) continue;
        const double error = std::fabs(double(loaded[0]) / 68719476736.0 - residual[lane]);
        std::printf("  lane %d %-5s %.0f dB: residual %9.2e, error %.2e cycles per symbol\n", lane,
                    names[classes[lane]], esn0_db, residual[lane], error);
        bench.result().check(error < bound, "block frequency within the bound");
    }
    return 0;
}

int test_frequency_10db(Bench& bench) { return run_frequency(bench, 10.0, 6e-5); }
int test_frequency_20db(Bench& bench) { return run_frequency(bench, 20.0, 4e-5); }

// lag frequency of an acquisition block after a front rotator set from the spectral centroid, residual up to
// 1.2e-2 of the rate, against the bounds of the tkd_car page (Phase and frequency of the block)
int run_frequency_centroid(Bench& bench, const unsigned (&classes)[kLanes], const double (&esn0_db)[kLanes],
                           double bound) {
    const char* names[8] = {"", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    std::array<double, kLanes> residual{};
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = classes[lane];
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.residual = -0.012 + 0.024 * double(bench.rng() % 10001) / 10000.0;
        spec.channel.esn0_db = esn0_db[lane];
        spec.block_symbols = 4096;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 600;
        residual[lane] = spec.residual;
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
    }
    bench.run(kWatchdog);
    bench.compare("lag frequency");
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& loaded = bench.model().omega_loaded[lane];
        bench.result().check(loaded.size() == 1, "one estimate per lane");
        if (loaded.empty()) continue;
        const double error = std::fabs(double(loaded[0]) / 68719476736.0 - residual[lane]);
        std::printf("  lane %d %-5s %.0f dB: residual %9.2e, error %.2e cycles per symbol\n", lane,
                    names[classes[lane]], esn0_db[lane], residual[lane], error);
        bench.result().check(error < bound, "lag frequency within the bound");
    }
    return 0;
}

// nearest point of a square qam grid at unit mean energy
std::complex<double> slice_qam(std::complex<double> y, int levels) {
    const double scale = std::sqrt(2.0 * (double(levels) * double(levels) - 1.0) / 3.0);
    auto axis = [&](double value) {
        const double index = std::floor((value * scale + double(levels)) / 2.0);
        const double clipped = std::min(std::max(index, 0.0), double(levels - 1));
        return (2.0 * clipped - double(levels - 1)) / scale;
    };
    return {axis(y.real()), axis(y.imag())};
}

// square qam lanes with long acquisition blocks and a line residual: the loop must start within 6 degrees of
// a quarter turn and stay within 3 degrees of it from symbol 300 after the decision, where the decisions must
// be the sent points up to that turn. The error rate bound of 1e-2 lies far below that of a 64QAM lane
// locked 15 degrees off and above the noise errors of a 64QAM lane at 26 dB.
int test_start_phase_long(Bench& bench) {
    const double esn0_db[kLanes] = {20.0, 20.0, 26.0, 26.0, 26.0, 26.0, 30.0, 30.0};
    std::array<LaneStream, kLanes> streams;
    std::array<unsigned, kLanes> classes{};
    for (int lane = 0; lane < kLanes; ++lane) {
        classes[lane] = lane < 4 ? tkd_car::k16qam : tkd_car::k64qam;
        LaneSpec spec = lock_spec(classes[lane], lane % 4);
        spec.channel.esn0_db = esn0_db[lane];
        spec.phase = double(bench.rng() % 36000) / 100.0;
        spec.block_symbols = lane % 2 ? 8192 : 4096;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 5200;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], classes[lane]);
        std::printf("  lane %d %s %.0f dB: block %d, residual %.2e cycles per symbol, carrier phase %.1f degrees\n",
                    lane, lane < 4 ? "16qam" : "64qam", esn0_db[lane], spec.block_symbols, spec.residual,
                    spec.phase);
    }
    bench.run(kWatchdog);
    bench.compare("start phase long");

    constexpr long kWindow = 250;
    constexpr long kFrom = 300;
    for (int lane = 0; lane < kLanes; ++lane) {
        const int levels = lane < 4 ? 4 : 8;
        long first = -1;
        const auto values = run_symbols(bench.rtl[lane], &first);
        const auto& sent = streams[lane].sent;
        bench.result().check(first >= 0 && values.size() > std::size_t(first) + 4000, "run symbols after the decision");
        if (first < 0 || values.size() <= std::size_t(first) + 4000) continue;
        const std::vector<std::complex<double>> tail(values.end() - 1000, values.end());
        int lag = 0;
        mer_db(tail, sent, int(values.size()) + 200, &lag);
        lag -= int(values.size()) - 1000;

        // best lag near the tail lag for each window, because the channel drifts
        auto window_lag = [&](long start) {
            double best = -1.0;
            int best_lag = lag;
            for (int candidate = lag - 3; candidate <= lag + 3; ++candidate) {
                std::complex<double> sum = 0.0;
                for (long i = start; i < start + kWindow && i < long(values.size()); ++i) {
                    const long k = i + candidate;
                    if (k >= 0 && k < long(sent.size())) sum += values[std::size_t(i)] * std::conj(sent[std::size_t(k)]);
                }
                if (std::abs(sum) > best) {
                    best = std::abs(sum);
                    best_lag = candidate;
                }
            }
            return best_lag;
        };

        // start phase over the 16 symbols that the loaded phase alone derotates
        const int start_lag = window_lag(first);
        std::complex<double> start_sum = 0.0;
        for (long i = first; i < first + 16; ++i) {
            const long k = i + start_lag;
            if (k >= 0 && k < long(sent.size())) start_sum += values[std::size_t(i)] * std::conj(sent[std::size_t(k)]);
        }
        const double start_degrees = std::arg(start_sum) * 180.0 / M_PI;
        const double quarters = std::round(start_degrees / 90.0);
        const double start_error = start_degrees - 90.0 * quarters;
        const std::complex<double> turn = std::polar(1.0, quarters * M_PI / 2.0);

        long errors = 0;
        long count = 0;
        double worst = 0.0;
        for (long start = first + kFrom; start + kWindow <= long(values.size()); start += kWindow) {
            const int current = window_lag(start);
            std::complex<double> window_sum = 0.0;
            for (long i = start; i < start + kWindow; ++i) {
                const long k = i + current;
                if (k < 0 || k >= long(sent.size())) continue;
                ++count;
                window_sum += values[std::size_t(i)] * std::conj(sent[std::size_t(k)] * turn);
                if (std::abs(slice_qam(values[std::size_t(i)], levels) - sent[std::size_t(k)] * turn) > 1e-6) ++errors;
            }
            worst = std::max(worst, std::fabs(std::arg(window_sum) * 180.0 / M_PI));
        }
        std::printf("  lane %d: start phase %.2f degrees off a quarter turn, run phase within %.2f degrees of it, "
                    "%ld symbol errors in %ld from symbol %ld\n",
                    lane, start_error, worst, errors, count, kFrom);
        bench.result().check(std::fabs(start_error) <= 6.0, "start phase within 6 degrees of a quarter turn");
        bench.result().check(worst <= 3.0, "run phase within 3 degrees of the start quarter turn");
        bench.result().check(count >= 4000, "symbols compared after the decision");
        bench.result().check(errors * 100 <= count, "symbol error rate at most 1e-2 from symbol 300");
    }
    return 0;
}

// lanes loaded with a far lag frequency: the start correction must put y' within 8 degrees of the carrier phase
// at symbol 256 after the decision, up to the symmetry of the class, and the first judged window of tkd_llr
// (symbols 256 to 511) must stay within 3 dB of Es/N0
int test_start_phase_far(Bench& bench) {
    const unsigned classes[kLanes] = {tkd_car::k16qam, tkd_car::k64qam, tkd_car::kQpsk,  tkd_car::k8psk,
                                      tkd_car::k16qam, tkd_car::k64qam, tkd_car::k16qam, tkd_car::k64qam};
    const char* names[8] = {"", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    std::array<LaneStream, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSpec spec = lock_spec(classes[lane], lane % 4);
        spec.residual = (lane % 2 ? -1.0 : 1.0) * (0.002 + 0.01 * double(bench.rng() % 1001) / 1000.0);
        spec.phase = double(bench.rng() % 36000) / 100.0;
        spec.block_symbols = 4096;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 2000;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], classes[lane]);
        std::printf("  lane %d %s: residual %.2e cycles per symbol, carrier phase %.1f degrees\n", lane,
                    names[classes[lane]], spec.residual, spec.phase);
    }
    bench.run(kWatchdog);
    bench.compare("start phase far");

    constexpr long kApply = 256;
    constexpr long kJudged = 256;
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& lag_loaded = bench.model().lag_loaded[lane];
        bench.result().check(lag_loaded.size() == 1 && lag_loaded[0].second, "one far lag frequency per lane");
        long first = -1;
        const auto values = run_symbols(bench.rtl[lane], &first);
        const auto& sent = streams[lane].sent;
        bench.result().check(first >= 0 && values.size() > std::size_t(first) + 1500, "run symbols after the decision");
        if (first < 0 || values.size() <= std::size_t(first) + 1500) continue;
        const std::vector<std::complex<double>> tail(values.end() - 1000, values.end());
        int lag = 0;
        mer_db(tail, sent, int(values.size()) + 200, &lag);
        lag -= int(values.size()) - 1000;
        auto window_lag = [&](long start, long length) {
            double best = -1.0;
            int best_lag = lag;
            for (int candidate = lag - 3; candidate <= lag + 3; ++candidate) {
                std::complex<double> sum = 0.0;
                for (long i = start; i < start + length && i < long(values.size()); ++i) {
                    const long k = i + candidate;
                    if (k >= 0 && k < long(sent.size())) sum += values[std::size_t(i)] * std::conj(sent[std::size_t(k)]);
                }
                if (std::abs(sum) > best) {
                    best = std::abs(sum);
                    best_lag = candidate;
                }
            }
            return best_lag;
        };

        // phase over the 16 symbols from the correction, before any kept error acts
        const long start = first + kApply;
        const int start_lag = window_lag(start, kJudged);
        std::complex<double> start_sum = 0.0;
        for (long i = start; i < start + 16; ++i) {
            const long k = i + start_lag;
            if (k >= 0 && k < long(sent.size())) start_sum += values[std::size_t(i)] * std::conj(sent[std::size_t(k)]);
        }
        const double symmetry = classes[lane] == tkd_car::k8psk ? 45.0 : 90.0;
        const double start_degrees = std::arg(start_sum) * 180.0 / M_PI;
        const double turns = std::round(start_degrees / symmetry);
        const double start_error = start_degrees - symmetry * turns;
        const std::complex<double> turn = std::polar(1.0, turns * symmetry * M_PI / 180.0);

        // error against the sent symbols over the first judged window, scaled by the fitted gain
        std::complex<double> fit = 0.0;
        double energy = 0.0;
        for (long i = start; i < start + kJudged; ++i) {
            const long k = i + start_lag;
            if (k < 0 || k >= long(sent.size())) continue;
            fit += values[std::size_t(i)] * std::conj(sent[std::size_t(k)] * turn);
            energy += std::norm(sent[std::size_t(k)]);
        }
        const double gain = energy > 0.0 ? std::abs(fit) / energy : 1.0;
        double error = 0.0;
        double signal = 0.0;
        for (long i = start; i < start + kJudged; ++i) {
            const long k = i + start_lag;
            if (k < 0 || k >= long(sent.size())) continue;
            const std::complex<double> want = gain * sent[std::size_t(k)] * turn;
            error += std::norm(values[std::size_t(i)] - want);
            signal += std::norm(want);
        }
        const double mer = error > 0.0 ? 10.0 * std::log10(signal / error) : 99.0;
        std::printf("  lane %d %s: start phase %.2f degrees off the symmetry at symbol 256, mer %.2f dB over symbols "
                    "256 to 511\n",
                    lane, names[classes[lane]], start_error, mer);
        bench.result().check(std::fabs(start_error) <= 8.0, "start phase within 8 degrees at symbol 256");
        bench.result().check(mer >= kEsN0 - 3.0, "mer of symbols 256 to 511 within 3 dB of Es/N0");
    }
    return 0;
}

// lanes after a front rotator set from the spectral centroid lock at the lag frequency from an arbitrary phase
int test_lock_centroid(Bench& bench) {
    const unsigned classes[kLanes] = {tkd_car::kBpsk,  tkd_car::kQpsk, tkd_car::k8psk,  tkd_car::k16qam,
                                      tkd_car::k64qam, tkd_car::kQpsk, tkd_car::k16qam, tkd_car::k64qam};
    const char* names[8] = {"", "bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"};
    std::array<LaneStream, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneSpec spec = lock_spec(classes[lane], lane % 4);
        spec.residual = (lane % 2 ? -1.0 : 1.0) * (0.002 + 0.01 * double(bench.rng() % 1001) / 1000.0);
        spec.phase = double(bench.rng() % 36000) / 100.0;
        spec.block_symbols = 4096;
        spec.channel.symbols = spec.block_at + spec.block_symbols + 5200;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), streams[lane], classes[lane]);
        std::printf("  lane %d %s: residual %.2e cycles per symbol, carrier phase %.1f degrees\n", lane,
                    names[classes[lane]], spec.residual, spec.phase);
    }
    bench.run(kWatchdog);
    bench.compare("lock centroid");
    for (int lane = 0; lane < kLanes; ++lane) {
        for (int64_t omega : bench.model().omega_loaded[lane])
            std::printf("  lane %d: start frequency %.6f cycles per symbol\n", lane, double(omega) / 68719476736.0);
        measure_lock(bench, lane, streams[lane], kEsN0 - 1.0, names[classes[lane]]);
    }
    return 0;
}

int test_frequency_centroid_10db(Bench& bench) {
    const unsigned classes[kLanes] = {tkd_car::kBpsk, tkd_car::kQpsk,  tkd_car::k16qam, tkd_car::k8psk,
                                      tkd_car::kBpsk, tkd_car::k16qam, tkd_car::kQpsk,  tkd_car::k8psk};
    const double esn0_db[kLanes] = {10.0, 10.0, 10.0, 13.0, 10.0, 10.0, 10.0, 13.0};
    return run_frequency_centroid(bench, classes, esn0_db, 6e-5);
}

int test_frequency_centroid_20db(Bench& bench) {
    const unsigned classes[kLanes] = {tkd_car::kBpsk,  tkd_car::kQpsk,  tkd_car::k8psk, tkd_car::k16qam,
                                      tkd_car::k64qam, tkd_car::k8psk, tkd_car::k16qam, tkd_car::k64qam};
    const double esn0_db[kLanes] = {20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 20.0};
    return run_frequency_centroid(bench, classes, esn0_db, 4e-5);
}

// cma until the decision, then decision-directed for a class, acquisition again for none and reject
int test_cma_to_dd(Bench& bench) {
    const unsigned first[4] = {tkd_car::kQpsk, tkd_car::kNone, tkd_car::kReject, tkd_car::kNone};
    const unsigned second[4] = {tkd_car::kQpsk, tkd_car::kNone, tkd_car::kReject, tkd_car::k16qam};
    for (int lane = 0; lane < 4; ++lane) {
        LaneSpec spec = lock_spec(lane == 3 ? tkd_car::k16qam : tkd_car::kQpsk, lane);
        spec.extra_blocks = 1;
        spec.extra_spacing = 1500;
        spec.channel.symbols = spec.block_at + 2 * spec.block_symbols + 1500 + 3000;
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), first[lane]);
        bench.feeds[lane].decision_classes = {first[lane], second[lane]};
    }
    bench.run(kWatchdog);
    bench.compare("cma to dd");

    // mode flags on the rtl tokens against the decisions
    for (int lane = 0; lane < 4; ++lane) {
        int decisions = 0;
        unsigned cls = tkd_car::kNone;
        long wrong = 0;
        long acq = 0;
        long run = 0;
        for (const auto& timed : bench.rtl[lane]) {
            const Symbol& symbol = timed.symbol;
            const bool in_acq = decisions == 0 || !(cls >= tkd_car::kBpsk && cls <= tkd_car::k64qam);
            if (!(symbol.flags & kFlagMark)) {
                if (bool(symbol.flags & kFlagAcq) != in_acq || symbol.cls != cls || (in_acq && symbol.dec != 0)) ++wrong;
                in_acq ? ++acq : ++run;
            }
            if (symbol.flags & tkd_car::kFlagBoundary) {
                if (decisions < 2) cls = decisions == 0 ? first[lane] : second[lane];
                ++decisions;
            }
        }
        std::printf("  lane %d: %ld acquisition and %ld run symbols, %ld with wrong flags\n", lane, acq, run, wrong);
        bench.result().check(wrong == 0, "acq flag, class and label follow the decisions");
        bench.result().check(decisions >= 2 && acq > 2000, "decisions seen");
        bench.result().check((lane == 0 || lane == 3) ? run > 2000 : run == 0, "run symbols only after a class");
    }
    return 0;
}

double float_noise_gain(const tkd_car::Lane& lane, unsigned bank) {
    const auto& g = tkd_tim::rrc_taps(bank);
    double total = 0.0;
    for (int l = 0; l < tkd_car::kTaps; ++l) {
        double a = 0.0;
        for (int i = 0; i + 2 * l < tkd_tim::kTaps; ++i) a += double(g[i]) * g[i + 2 * l];
        double s = 0.0;
        for (int m = 0; m + l < tkd_car::kTaps; ++m) {
            s += std::floor(lane.taps_re[m] / 65536.0) * std::floor(lane.taps_re[m + l] / 65536.0) +
                 std::floor(lane.taps_im[m] / 65536.0) * std::floor(lane.taps_im[m + l] / 65536.0);
        }
        total += (l == 0 ? 1.0 : 2.0) * a / 16384.0 * s;
    }
    return total;
}

// taps and omega stay constant over a block, and the noise gain matches a floating-point evaluation
int run_hold(Bench& bench, bool mixed) {
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = mixed ? unsigned(1 + bench.rng() % 7) : (lane % 2 ? tkd_car::k8psk : tkd_car::k16apsk);
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.block_symbols = 1024;
        spec.extra_blocks = 2;
        spec.extra_spacing = 1200;
        if (mixed) {
            spec.block_at = 300 + int(bench.rng() % 2000);
            spec.channel.esn0_db = 10.0 + double(bench.rng() % 20);
            spec.channel.level = 0.12 + 0.002 * double(bench.rng() % 100);
            spec.bank = unsigned(bench.rng() % 7);
        }
        spec.channel.symbols = spec.block_at + 3 * (spec.block_symbols + 1200) + 300;
        bench.settings[lane].bank = mixed ? unsigned(bench.rng() % 7) : unsigned(lane % 7);
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
        if (mixed) {
            for (int d = 0; d < 3; ++d) {
                bench.feeds[lane].decision_classes.push_back(d == 1 ? tkd_car::kNone : unsigned(1 + bench.rng() % 7));
                bench.feeds[lane].decision_banks.push_back(unsigned(bench.rng() % 7));
            }
        }
    }
    std::array<tkd_car::Lane, kLanes> held;
    std::array<bool, kLanes> holding{};
    std::array<std::vector<double>, kLanes> reference;
    long hold_symbols = 0;
    long changed = 0;
    bench.run(kWatchdog, [&](Bench& b, long) {
        for (int lane = 0; lane < kLanes; ++lane) {
            const tkd_car::Lane& now = b.model().lane(unsigned(lane));
            if (now.mode != tkd_car::kHold) {
                holding[lane] = false;
                continue;
            }
            if (!holding[lane]) {
                held[lane] = now;
                holding[lane] = true;
                reference[lane].push_back(float_noise_gain(now, now.bank));
                continue;
            }
            ++hold_symbols;
            if (now.taps_re != held[lane].taps_re || now.taps_im != held[lane].taps_im ||
                (!now.acq_flag && now.omega != held[lane].omega))
                ++changed;
        }
    });
    bench.compare(mixed ? "noise gain" : "hold");
    std::printf("  %ld lane cycles in hold, %ld with taps or omega changed\n", hold_symbols, changed);
    bench.result().check(hold_symbols > 10000 && changed == 0, "taps and omega held over every block");

    // noise gain of the held taps against a floating-point evaluation with unrounded coefficients
    long matched = 0;
    std::array<std::size_t, kLanes> next{};
    for (const auto& timed : bench.expected_gains) {
        const unsigned lane = timed.gain.lane;
        if (next[lane] >= reference[lane].size()) continue;
        const double want = reference[lane][next[lane]++];
        const double got = double(timed.gain.mant) * std::ldexp(1.0, int(timed.gain.exp));
        matched += std::fabs(got - want) <= 2e-3 * std::fabs(want);
    }
    std::printf("  %ld of %zu noise gains within 0.2 %% of the floating-point value\n", matched,
                bench.expected_gains.size());
    bench.result().check(matched == long(bench.expected_gains.size()) && matched >= 3 * kLanes,
                         "noise gains match the floating-point evaluation");
    return 0;
}

int test_hold(Bench& bench) { return run_hold(bench, false); }

// noise gains over random classes, banks, levels and decisions
int test_noise_gain(Bench& bench) { return run_hold(bench, true); }

std::array<LaneStream, kLanes> mixed_streams(Bench& bench, int symbols) {
    std::array<LaneStream, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = unsigned(1 + lane % 7);
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.block_at = 600;
        spec.block_symbols = 512;
        spec.channel.symbols = symbols;
        bench.settings[lane].bank = spec.bank;
        streams[lane] = make_lane_stream(bench.rng, spec, unsigned(lane));
    }
    return streams;
}

// tokens of one lane back to back against the same tokens spread
int test_back_to_back(Bench& bench) {
    const auto streams = mixed_streams(bench, 2500);
    for (int lane = 0; lane < kLanes; ++lane) bench.add(unsigned(lane), streams[lane], unsigned(1 + lane % 7));
    bench.valid_percent = 100;
    bench.burst_percent = 97;
    bench.run(kWatchdog);
    bench.compare("back to back");
    const auto first = bench.rtl;

    bench.reset(3);
    for (auto& list : bench.rtl) list.clear();
    for (auto& list : bench.expected) list.clear();
    for (auto& list : bench.model_symbols) list.clear();
    bench.rtl_gains.clear();
    bench.expected_gains.clear();
    for (int lane = 0; lane < kLanes; ++lane) {
        bench.feeds[lane] = LaneFeed();
        bench.settings[lane].cls = 0;
        bench.add(unsigned(lane), streams[lane], unsigned(1 + lane % 7));
    }
    bench.valid_percent = 40;
    bench.burst_percent = 0;
    bench.run(kWatchdog);
    bench.compare("spread");
    for (int lane = 0; lane < kLanes; ++lane) {
        bool same = first[lane].size() == bench.rtl[lane].size() && !first[lane].empty();
        for (std::size_t i = 0; same && i < first[lane].size(); ++i)
            same = first[lane][i].symbol == bench.rtl[lane][i].symbol;
        bench.result().check(same, "lane output identical for back-to-back and spread tokens");
    }
    return 0;
}

// a new epoch with stale tokens still queued, which must be dropped
int test_epoch_change(Bench& bench) {
    const auto streams = mixed_streams(bench, 2600);
    for (int lane = 0; lane < kLanes; ++lane) {
        auto stream = streams[lane];
        for (auto& token : stream.tokens) token.epoch = 9;
        bench.settings[lane].epoch = 9;
        bench.add(unsigned(lane), stream, unsigned(1 + lane % 7));
    }
    LaneSpec spec = lock_spec(tkd_car::k8psk, 1);
    spec.block_at = 700;
    spec.block_symbols = 512;
    spec.channel.symbols = 2200;
    spec.epoch = 10;
    const LaneStream fresh = make_lane_stream(bench.rng, spec, 3);
    long stale = -1;
    bench.run(kWatchdog, [&](Bench& b, long cycle) {
        // lane 3 is held back around the change so that no token meets the epoch edge
        if (cycle == 4000) b.lane_weight[3] = 0;
        if (cycle == 4040) {
            stale = long(b.feeds[3].tokens.size());
            b.settings[3].epoch = 10;
            b.settings[3].cls = 0;
            b.feeds[3].decisions.clear();
            b.add(3, fresh, tkd_car::k8psk);
        }
        if (cycle == 4080) b.lane_weight[3] = 1;
    });
    bench.compare("epoch change");
    std::printf("  %ld stale tokens of lane 3 queued at the change\n", stale);
    bench.result().check(stale > 500, "stale tokens were still queued");
    bench.result().check(!bench.rtl[3].empty() && bench.rtl[3].back().symbol.epoch == 10, "lane 3 ends in the new epoch");
    return 0;
}

// the first token of a new epoch right behind a burst of old-epoch tokens of the lane, on lane 2 a MARK
int test_epoch_back_to_back(Bench& bench) {
    const int lanes[2] = {2, 5};
    std::array<std::size_t, 2> old_length{};
    for (int i = 0; i < 2; ++i) {
        const unsigned lane = unsigned(lanes[i]);
        const unsigned cls = i == 0 ? tkd_car::kQpsk : tkd_car::k16qam;
        LaneSpec old_spec = lock_spec(cls, i);
        old_spec.block_at = 400;
        old_spec.block_symbols = 512;
        old_spec.channel.symbols = 1700;
        old_spec.epoch = 4;
        LaneSpec new_spec = lock_spec(cls, i + 2);
        new_spec.block_at = 300;
        new_spec.block_symbols = 512;
        new_spec.channel.symbols = 1500;
        new_spec.epoch = 5;
        const LaneStream old_stream = make_lane_stream(bench.rng, old_spec, lane);
        LaneStream new_stream = make_lane_stream(bench.rng, new_spec, lane);
        if (i == 0) {
            HalfToken mark = new_stream.tokens.front();
            mark.re = 0;
            mark.im = 0;
            mark.flags = tkd_car::kFlagMark;
            new_stream.tokens.insert(new_stream.tokens.begin(), mark);
            for (auto& index : new_stream.decisions) ++index;
        }
        old_length[i] = old_stream.tokens.size();
        bench.settings[lane].epoch = 4;
        bench.settings[lane].bank = old_spec.bank;
        bench.add(lane, old_stream, cls);
        bench.add(lane, new_stream, cls);
    }
    int active = -1;
    std::array<bool, 2> switched{};
    std::array<bool, 2> done{};
    const int running = bench.valid_percent;
    bench.run(kWatchdog, [&](Bench& b, long) {
        for (int i = 0; i < 2; ++i) {
            LaneFeed& feed = b.feeds[lanes[i]];
            if (active < 0 && !done[i] && feed.sent + 24 >= old_length[i]) {
                active = i;
                for (int lane = 0; lane < kLanes; ++lane) b.lane_weight[lane] = lane == lanes[i] ? 1 : 0;
                b.valid_percent = 100;
            }
            if (active == i && !switched[i] && feed.sent == old_length[i]) {
                b.settings[lanes[i]].epoch = 5;
                switched[i] = true;
            }
            if (active == i && switched[i] && feed.sent >= old_length[i] + 40) {
                b.lane_weight.fill(1);
                b.valid_percent = running;
                done[i] = true;
                active = -1;
            }
        }
    });
    bench.compare("epoch back to back");
    for (int i = 0; i < 2; ++i) {
        bench.result().check(switched[i], "epoch switched right behind the old tokens");
        const auto& list = bench.rtl[lanes[i]];
        bench.result().check(!list.empty() && list.back().symbol.epoch == 5, "lane ends in the new epoch");
    }
    return 0;
}

// flag corners: BLOCK inside a block, BLOCK on a MARK, BLOCK and BOUNDARY on one token, a boundary in ACQ
int test_flag_corners(Bench& bench) {
    for (int lane = 0; lane < 4; ++lane) {
        const unsigned cls = unsigned(1 + lane);
        LaneSpec spec = lock_spec(cls, lane);
        spec.block_at = 900;
        spec.block_symbols = 1024;
        spec.channel.symbols = 3400;
        LaneStream stream = make_lane_stream(bench.rng, spec, unsigned(lane));
        const std::size_t block_end = stream.decisions.front();
        auto& tokens = stream.tokens;
        if (lane == 0) {
            // a second BLOCK in the middle of the block changes nothing
            tokens[block_end - 600].flags |= tkd_car::kFlagBlock;
            tokens[block_end - 300].flags |= tkd_car::kFlagBlock;
        } else if (lane == 1) {
            // a MARK that carries BLOCK starts the block ahead of the flagged sample
            HalfToken mark = tokens[block_end - 2300];
            mark.re = 0;
            mark.im = 0;
            mark.flags = tkd_car::kFlagMark | tkd_car::kFlagBlock;
            tokens.insert(tokens.begin() + long(block_end - 2300), mark);
            for (auto& index : stream.decisions) ++index;
        } else if (lane == 2) {
            // a boundary in ACQ only latches, then BLOCK and BOUNDARY on one token make a block of one symbol
            tokens[400].flags |= tkd_car::kFlagBoundary;
            const std::size_t both = 1200;
            tokens[both].flags |= tkd_car::kFlagBlock | tkd_car::kFlagBoundary;
            stream.decisions.insert(stream.decisions.begin(), both);
        } else {
            // BOUNDARY on the token right after the one that ends the block
            tokens[block_end + 1].flags |= tkd_car::kFlagBoundary;
        }
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), stream, cls);
        bench.feeds[lane].decision_classes = {lane == 2 ? tkd_car::kNone : cls, cls};
    }
    bench.run(kWatchdog);
    bench.compare("flag corners");
    long marks = 0;
    for (const auto& list : bench.rtl)
        for (const auto& timed : list) marks += (timed.symbol.flags & kFlagMark) != 0;
    std::printf("  %ld mark tokens, %zu noise gains\n", marks, bench.expected_gains.size());
    bench.result().check(bench.expected_gains.size() == 5, "one noise gain per block start, none for a BLOCK in HOLD");
    return 0;
}

// global reset in the middle of traffic, each lane starts again at its next token
int test_reset_mid_traffic(Bench& bench) {
    const auto streams = mixed_streams(bench, 2600);
    for (int lane = 0; lane < kLanes; ++lane) bench.add(unsigned(lane), streams[lane], unsigned(1 + lane % 7));
    for (int i = 0; i < 9000; ++i) bench.step();
    bench.reset_mid_traffic(3);

    // a token in the first cycle after reset
    const long first = bench.cycle();
    const int running = bench.valid_percent;
    bench.valid_percent = 100;
    bench.step();
    bench.valid_percent = running;
    bench.result().check(bench.last_sent_cycle == first, "token in the first cycle after reset");
    bench.run(kWatchdog);
    bench.compare("after reset");
    return 0;
}

// boundaries in run that are not decisions, with the loop settings changed between them
int run_commit_boundary(Bench& bench) {
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = unsigned(1 + lane % 7);
        LaneSpec spec = lock_spec(cls, lane % 4);
        spec.block_at = 800;
        spec.block_symbols = 1024;
        spec.commit_every = 700;
        spec.channel.symbols = 6000;
        bench.settings[lane].bank = spec.bank;
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
    }
    // the stream stops after a boundary token, the registers change, and the stream goes on, so the lane
    // must take the values present at its next token
    long changes = 0;
    long stopped_at = -1;
    const int running = bench.valid_percent;
    bench.run(kWatchdog, [&](Bench& b, long) {
        if (stopped_at < 0 && b.last_sent_cycle == b.cycle() - 1 && (b.last_flags & tkd_car::kFlagBoundary)) {
            stopped_at = b.cycle();
            b.valid_percent = 0;
        }
        if (stopped_at >= 0 && b.cycle() == stopped_at + 40) {
            b.globals.lms_shift = 8 + unsigned(b.rng() % 5);
            b.globals.cma_shift = 10 + unsigned(b.rng() % 5);
            b.globals.kpc = 300 + unsigned(b.rng() % 600);
            b.globals.kic = 20 + unsigned(b.rng() % 80);
            ++changes;
        }
        if (stopped_at >= 0 && b.cycle() == stopped_at + 80) {
            b.valid_percent = running;
            stopped_at = -1;
        }
    });
    bench.compare("commit boundary");
    long boundaries = 0;
    for (const auto& list : bench.rtl)
        for (const auto& timed : list) boundaries += (timed.symbol.flags & tkd_car::kFlagBoundary) != 0;
    std::printf("  %ld register changes, %ld boundary tokens\n", changes, boundaries);
    bench.result().check(changes > 5 && boundaries > 5 * kLanes, "commits and register changes seen");
    return 0;
}

int test_commit_boundary(Bench& bench) { return run_commit_boundary(bench); }

// settings and registers carry noise except in the cycles in which a token latches them
int test_settings_scrambled(Bench& bench) {
    bench.scramble_settings = true;
    return run_commit_boundary(bench);
}

// random classes, decisions, gaps and bursts over eight lanes
int test_random(Bench& bench) {
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned cls = unsigned(1 + bench.rng() % 7);
        LaneSpec spec = lock_spec(cls, int(bench.rng() % 4));
        spec.block_at = 300 + int(bench.rng() % 800);
        spec.block_symbols = 256 << (bench.rng() % 3);
        spec.extra_blocks = int(bench.rng() % 3);
        spec.extra_spacing = 200 + int(bench.rng() % 600);
        spec.commit_every = bench.rng() % 2 ? 0 : 300 + int(bench.rng() % 500);
        spec.channel.esn0_db = 8.0 + double(bench.rng() % 25);
        spec.channel.level = 0.1 + 0.002 * double(bench.rng() % 150);
        spec.channel.symbols = spec.block_at + (spec.extra_blocks + 1) * (spec.block_symbols + spec.extra_spacing) + 400;
        spec.epoch = unsigned(bench.rng() % 16);
        bench.settings[lane].epoch = spec.epoch;
        bench.settings[lane].bank = unsigned(bench.rng() % 7);
        bench.add(unsigned(lane), make_lane_stream(bench.rng, spec, unsigned(lane)), cls);
        const unsigned choices[4] = {cls, tkd_car::kNone, tkd_car::kReject, unsigned(1 + bench.rng() % 7)};
        for (int d = 0; d <= spec.extra_blocks; ++d) bench.feeds[lane].decision_classes.push_back(choices[bench.rng() % 4]);
        bench.lane_weight[lane] = 1 + int(bench.rng() % 4);
    }
    bench.globals.cma_shift = 10 + unsigned(bench.rng() % 5);
    bench.globals.lms_shift = 8 + unsigned(bench.rng() % 5);
    bench.valid_percent = 70;
    bench.burst_percent = 30;
    bench.run(kWatchdog);
    bench.compare("random");
    return 0;
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    const char* test = nullptr;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (!test) {
        std::printf("FAIL no test named\n");
        return 1;
    }

    struct Entry {
        const char* name;
        int (*run)(Bench&);
        long min_checks;
    };
    const Entry tests[] = {
        {"car_lock_bpsk", test_lock_bpsk, 20000},
        {"car_lock_qpsk", test_lock_qpsk, 20000},
        {"car_lock_8psk", test_lock_8psk, 20000},
        {"car_lock_16apsk", test_lock_16apsk, 20000},
        {"car_lock_32apsk", test_lock_32apsk, 20000},
        {"car_lock_16qam", test_lock_16qam, 20000},
        {"car_lock_64qam", test_lock_64qam, 20000},
        {"car_apsk_offset", test_apsk_estimate, 20000},
        {"car_apsk_start_phase", test_apsk_start_phase, 20000},
        {"car_apsk_start_centroid", test_apsk_start_centroid, 20000},
        {"car_apsk_step_request", test_apsk_step_request, 20000},
        {"car_apsk_steady_request", test_apsk_steady_request, 20000},
        {"car_block_cut", test_block_cut, 2000},
        {"car_frequency_10db", test_frequency_10db, 20000},
        {"car_frequency_20db", test_frequency_20db, 20000},
        {"car_frequency_centroid_10db", test_frequency_centroid_10db, 20000},
        {"car_frequency_centroid_20db", test_frequency_centroid_20db, 20000},
        {"car_lock_centroid", test_lock_centroid, 20000},
        {"car_start_phase_long", test_start_phase_long, 20000},
        {"car_start_phase_far", test_start_phase_far, 20000},
        {"car_cma_to_dd", test_cma_to_dd, 20000},
        {"car_hold", test_hold, 20000},
        {"car_noise_gain", test_noise_gain, 20000},
        {"car_back_to_back", test_back_to_back, 20000},
        {"car_epoch_change", test_epoch_change, 10000},
        {"car_epoch_back_to_back", test_epoch_back_to_back, 5000},
        {"car_reset_mid_traffic", test_reset_mid_traffic, 10000},
        {"car_commit_boundary", test_commit_boundary, 20000},
        {"car_settings_scrambled", test_settings_scrambled, 20000},
        {"car_flag_corners", test_flag_corners, 10000},
        {"car_random", test_random, 10000},
    };
    for (const Entry& entry : tests) {
        if (std::strcmp(entry.name, test) != 0) continue;
        Bench bench(entry.name, seed, argc, argv);
        bench.reset(4);
        entry.run(bench);
        return bench.result().finish(entry.min_checks);
    }
    std::printf("FAIL %s\n", test);
    return 1;
}
