#include <cmath>
#include <complex>
#include <cstdio>
#include <string>

#include "tb_llr_bench.h"

using namespace tkd_llr;

namespace {

struct StepLane {
    unsigned cls = kQpsk;
    unsigned carrier_cls = k8psk;
    double n0 = 0.03;
    int burst_symbols = 280;
    int change_at = 300;
    int symbols = 1400;
};

// an acquisition burst opened by a BLOCK token, so that the lane's first llr symbol follows a decision, then
// bursts of burst_symbols llr symbols whose carrier changes class at symbol change_at after the decision.
// returns the seq of the first llr symbol.
uint32_t add_step_lane(std::mt19937_64& rng, Stream& stream, std::deque<Step>& queue, const StepLane& spec,
                       LaneSettings& settings) {
    const double n0 = spec.n0;
    settings.noise_mant = noise_mant(n0);
    settings.noise_exp = noise_exp(n0);

    for (int k = 0; k < 200; ++k) {
        Step step;
        step.symbol_valid = true;
        unsigned flags = kFlagAcq;
        if (k == 0) {
            flags |= kFlagBlock;
            step.set_lane = true;
            step.set_lane_index = stream.lane;
            step.lane_settings = settings;
        }
        if (k == 199) flags |= kFlagBoundary;
        step.symbol = make_symbol(rng, stream, kNone, settings, n0, flags);
        queue.push_back(step);
    }

    const uint32_t first_seq = stream.seq;
    for (int k = 0; k < spec.symbols; ++k) {
        Step step;
        step.symbol_valid = true;
        unsigned flags = 0;
        if (k % spec.burst_symbols == spec.burst_symbols - 1) flags |= kFlagBoundary;
        const unsigned carrier = k >= spec.change_at ? spec.carrier_cls : 0;
        step.symbol = make_symbol(rng, stream, spec.cls, settings, n0, flags, -1, carrier);
        queue.push_back(step);
    }
    return first_seq;
}

// requests of every lane against the model, and the first of each within 512 symbols of its change
int run_steps(const std::string& name, const StepLane* lanes, int count, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(static_cast<std::size_t>(count));
    std::vector<uint32_t> first_seq(static_cast<std::size_t>(count));
    for (int lane = 0; lane < count; ++lane) {
        Stream stream{unsigned(lane), 9, 0};
        bench.epochs[lane] = 9;
        first_seq[lane] = add_step_lane(rng, stream, queues[lane], lanes[lane], bench.lane_settings[lane]);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare(name.c_str());

    for (int lane = 0; lane < count; ++lane) {
        const auto& requests = bench.rtl().requests[lane];
        bench.result().check(!bench.expected().requests[lane].empty(), "model raises a request");
        bench.result().check(!requests.empty(), "rtl raises a request");
        if (requests.empty()) {
            std::printf("  %s lane %d: no request, change at symbol %d\n", name.c_str(), lane, lanes[lane].change_at);
            continue;
        }
        const long symbol = long(requests[0].seq - first_seq[lane]) / 2;
        const long latency = symbol - lanes[lane].change_at;
        std::printf("  %s lane %d: request at symbol %ld after the decision, %ld symbols after the change, reason %u\n",
                    name.c_str(), lane, symbol, latency, requests[0].reason);
        bench.result().check(latency >= 0 && latency < 512, "request within 512 symbols of the change");
    }
    bench.check_no_minus_32();
    return bench.result().finish(30);
}


struct TurnLane {
    unsigned cls = k32apsk;
    double n0 = 0.0251;
    // carrier turn in cycles per symbol from symbol turn_at after the decision on, 0 for none
    double turn = 0.0;
    int turn_at = 0;
    int symbols = 9000;
};

// an acquisition burst opened by a BLOCK token, then bursts of 1,000 apsk symbols whose carrier turns against the
// points from symbol turn_at on, sliced on the lane's points. returns the seq of the first llr symbol.
uint32_t add_turn_lane(std::mt19937_64& rng, Stream& stream, std::deque<Step>& queue, const TurnLane& spec,
                       LaneSettings& settings) {
    settings.noise_mant = noise_mant(spec.n0);
    settings.noise_exp = noise_exp(spec.n0);
    for (int k = 0; k < 200; ++k) {
        Step step;
        step.symbol_valid = true;
        unsigned flags = kFlagAcq;
        if (k == 0) {
            flags |= kFlagBlock;
            step.set_lane = true;
            step.set_lane_index = stream.lane;
            step.lane_settings = settings;
        }
        if (k == 199) flags |= kFlagBoundary;
        step.symbol = make_symbol(rng, stream, kNone, settings, spec.n0, flags);
        queue.push_back(step);
    }

    const auto table = points(spec.cls, settings);
    std::normal_distribution<double> gauss(0.0, std::sqrt(spec.n0 / 2.0) * 16384.0);
    const uint32_t first_seq = stream.seq;
    for (int k = 0; k < spec.symbols; ++k) {
        const auto& sent = table[rng() % table.size()];
        const double angle = k >= spec.turn_at ? 2.0 * M_PI * spec.turn * double(k - spec.turn_at) : 0.0;
        const std::complex<double> y =
            std::complex<double>(sent.first, sent.second) * std::polar(1.0, angle) +
            std::complex<double>(gauss(rng), gauss(rng));
        Step step;
        step.symbol_valid = true;
        step.symbol.lane = stream.lane;
        step.symbol.epoch = stream.epoch;
        step.symbol.seq = stream.seq;
        stream.seq += 2;
        step.symbol.cls = spec.cls;
        step.symbol.flags = k % 1000 == 999 ? kFlagBoundary : 0;
        step.symbol.re = int16_t(sat(std::llround(y.real()), 16));
        step.symbol.im = int16_t(sat(std::llround(y.imag()), 16));
        step.symbol.dec = slice(table, step.symbol.re, step.symbol.im);
        queue.push_back(step);
    }
    return first_seq;
}

}  // namespace

// bursts of about 280 symbols (maximum burst length 1 at 3.6 lane samples a symbol), change 300 symbols after the
// decision, at 39 dB and at the noise of the single-burst step tests
int test_monitor_short_bursts(uint64_t seed, int argc, char** argv) {
    const double high = 1.26e-4;
    const StepLane lanes[8] = {
        {kQpsk, k8psk, high, 280, 300, 1400},  {k8psk, kQpsk, high, 280, 300, 1400},
        {kQpsk, kBpsk, high, 280, 300, 1400},  {kBpsk, kQpsk, high, 280, 300, 1400},
        {k8psk, k32apsk, high, 280, 300, 1400}, {kQpsk, k8psk, 0.03, 262, 300, 1400},
        {k8psk, kQpsk, 0.1, 291, 300, 1400},   {kQpsk, kBpsk, 0.1, 275, 300, 1400},
    };
    return run_steps("llr_monitor_short_bursts", lanes, 8, seed, argc, argv);
}

// a change in the last 100 symbols of bursts of 790 to 1,100 symbols, and a 32APSK lane that changes 300 symbols
// after its decision
int test_monitor_late_step(uint64_t seed, int argc, char** argv) {
    const StepLane lanes[8] = {
        {k16apsk, k32apsk, 0.01, 790, 700, 2400}, {kQpsk, k8psk, 0.03, 790, 780, 2400},
        {k8psk, kQpsk, 0.1, 790, 1560, 2400},     {kQpsk, kBpsk, 0.1, 790, 750, 2400},
        {kBpsk, kQpsk, 0.05, 790, 1575, 2400},    {k8psk, k32apsk, 0.01, 1100, 1010, 2400},
        {k32apsk, k8psk, 0.01, 790, 2300, 3000},  {k32apsk, k8psk, 0.01, 790, 300, 2400},
    };
    return run_steps("llr_monitor_late_step", lanes, 8, seed, argc, argv);
}

// The apsk lock rule against the model: lanes at 15 and 16 dB on their points raise no request in 9,000 symbols,
// and lanes whose carrier turns by 1e-2 cycles per symbol raise POINTS at the end of the first judged block (symbol
// 6,144 after the decision) when they turn from the start, and within 4,096 symbols of a turn that starts later.
int test_monitor_apsk_lock(uint64_t seed, int argc, char** argv) {
    const std::string name = "llr_monitor_apsk_lock";
    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    const double n0_16 = std::pow(10.0, -1.6);
    const double n0_15 = std::pow(10.0, -1.5);
    const TurnLane lanes[8] = {
        {k16apsk, n0_16, 0.0, 0, 9000},     {k32apsk, n0_16, 0.0, 0, 9000},
        {k16apsk, n0_15, 0.0, 0, 9000},     {k32apsk, n0_15, 0.0, 0, 9000},
        {k16apsk, n0_16, 1e-2, 0, 7000},    {k32apsk, n0_16, 1e-2, 0, 7000},
        {k16apsk, n0_16, -1e-2, 5000, 9500}, {k32apsk, n0_16, 1e-2, 5000, 9500},
    };
    std::vector<std::deque<Step>> queues(8);
    std::vector<uint32_t> first_seq(8);
    for (int lane = 0; lane < 8; ++lane) {
        Stream stream{unsigned(lane), 9, 0};
        bench.epochs[lane] = 9;
        first_seq[lane] = add_turn_lane(rng, stream, queues[lane], lanes[lane], bench.lane_settings[lane]);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare(name.c_str());

    for (int lane = 0; lane < 8; ++lane) {
        const auto& requests = bench.rtl().requests[lane];
        const auto& expected = bench.expected().requests[lane];
        if (lanes[lane].turn == 0.0) {
            bench.result().check(requests.empty() && expected.empty(), "no request on a lane on its points");
            if (!requests.empty())
                std::printf("  %s lane %d: request at symbol %ld, reason %u\n", name.c_str(), lane,
                            long(requests[0].seq - first_seq[lane]) / 2, requests[0].reason);
            continue;
        }
        bench.result().check(!expected.empty(), "model raises a request");
        bench.result().check(!requests.empty(), "rtl raises a request");
        if (requests.empty()) continue;
        const long symbol = long(requests[0].seq - first_seq[lane]) / 2;
        const long latency = symbol - lanes[lane].turn_at;
        std::printf("  %s lane %d: request at symbol %ld after the decision, %ld symbols after the turn, reason %u\n",
                    name.c_str(), lane, symbol, latency, requests[0].reason);
        bench.result().check(requests[0].reason == kReasonPoints, "reason POINTS");
        if (lanes[lane].turn_at == 0)
            bench.result().check(symbol == 6143, "request at the end of the first judged block");
        else
            bench.result().check(latency >= 0 && latency < 4096, "request within 4,096 symbols of the turn");
    }
    bench.check_no_minus_32();
    return bench.result().finish(30);
}
