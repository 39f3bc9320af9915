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
