#include "Vdut.h"
#include "tb_common.h"

#include <algorithm>
#include <array>
#include <cmath>

// LANES, COST_W, WEIGHT_W, BASE_W come from the build
namespace {

enum Step { kPick, kQuantum, kAdd, kCheck, kWait };

struct Inputs {
    std::array<bool, LANES> req{};
    std::array<uint32_t, LANES> cost{};
    std::array<uint32_t, LANES> weight{};
    uint32_t base = 0;
    bool done = false;
};

// the arbiter as the reference manual describes it, one call per clock edge
struct DrrModel {
    Step step = kPick;
    int ptr = 0;
    int lane = 0;
    bool first = false;
    uint64_t quantum = 0;
    std::array<uint64_t, LANES> deficit{};
    bool grant = false;
    int grant_lane = 0;
    bool grant_first = false;

    void reset() { *this = DrrModel(); }

    static bool eligible(const Inputs& in, int l) { return in.req[l] && in.weight[l] != 0; }

    void clock(const Inputs& in) {
        Step next = step;
        std::array<uint64_t, LANES> next_deficit = deficit;
        bool next_grant = false;
        int next_lane = lane;
        bool next_first = first;
        int next_ptr = ptr;
        int out_lane = grant_lane;
        bool out_first = grant_first;

        switch (step) {
            case kPick:
                for (int offset = 0; offset < LANES; ++offset) {
                    int candidate = (ptr + offset) % LANES;
                    if (eligible(in, candidate)) {
                        next_lane = candidate;
                        next_first = true;
                        next = kQuantum;
                        break;
                    }
                }
                break;
            case kQuantum: next = kAdd; break;
            case kAdd: next_deficit[lane] = deficit[lane] + quantum; next = kCheck; break;
            case kCheck:
                if (eligible(in, lane) && deficit[lane] >= in.cost[lane]) {
                    next_deficit[lane] = deficit[lane] - in.cost[lane];
                    next_grant = true;
                    out_lane = lane;
                    out_first = first;
                    next_first = false;
                    next = kWait;
                } else {
                    next_ptr = (lane + 1) % LANES;
                    next = kPick;
                }
                break;
            case kWait:
                if (in.done) next = kCheck;
                break;
        }
        for (int l = 0; l < LANES; ++l) {
            if (!eligible(in, l)) next_deficit[l] = 0;
        }
        quantum = uint64_t(in.weight[lane]) * in.base;
        step = next;
        deficit = next_deficit;
        grant = next_grant;
        grant_lane = out_lane;
        grant_first = out_first;
        lane = next_lane;
        first = next_first;
        ptr = next_ptr;
    }
};

struct Bench {
    VerilatedContext* context;
    Vdut* dut;
    DrrModel model;
    Inputs in;
    long busy_left = -1;

    void apply() {
        uint32_t req = 0;
        for (int l = 0; l < LANES; ++l) req |= uint32_t(in.req[l]) << l;
        dut->req = req;
        for (int l = 0; l < LANES; ++l) {
            port_set_field(dut->cost, l * COST_W, COST_W, in.cost[l]);
            port_set_field(dut->weight, l * WEIGHT_W, WEIGHT_W, in.weight[l]);
        }
        dut->base = in.base;
        dut->done = in.done;
    }

    void clock() {
        apply();
        dut->clk = 1;
        dut->eval();
        model.clock(in);
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);
    }

    // clk starts low so that the first edge in reset is a rising edge
    void reset() {
        dut->clk = 0;
        dut->rst_n = 0;
        dut->eval();
        busy_left = -1;
        in.done = false;
        clock();
        model.reset();
        dut->rst_n = 1;
        dut->eval();
    }

    bool matches() const {
        return dut->grant == model.grant &&
               (!model.grant || (dut->grant_lane == model.grant_lane && dut->grant_first == model.grant_first));
    }
};

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    std::mt19937_64 rng(tb_seed(argc, argv) * 2654435761u);
    Bench bench{context.get(), dut.get()};
    const uint32_t cost_max = 40;
    int status = 0;
    const uint32_t weight_max = (1u << WEIGHT_W) - 1;

    // random requests, weights and costs against the reference, with resets
    {
        TbResult result(context.get(), std::string(TEST_NAME) + "_random");
        bench.reset();
        long grants = 0;
        long jobs = 0;
        std::array<int, LANES> waited{};
        int waited_max = 0;
        for (long cycle = 0; cycle < 400000; ++cycle) {
            if (cycle % 20000 == 0) {
                bench.in.base = cost_max + uint32_t(rng() % cost_max);
                for (int l = 0; l < LANES; ++l) bench.in.weight[l] = rng() % 6 ? 1 + rng() % weight_max : 0;
            }
            for (int l = 0; l < LANES; ++l) {
                if (rng() % 300 == 0) bench.in.req[l] = !bench.in.req[l];
                if (rng() % 100 == 0) bench.in.cost[l] = 1 + rng() % cost_max;
            }
            bench.in.done = bench.busy_left == 0;
            if (bench.busy_left >= 0) --bench.busy_left;

            bench.clock();
            result.count_check();
            if (!bench.matches()) {
                result.fail("cycle %ld: grant %d lane %d first %d, reference grant %d lane %d first %d", cycle, dut->grant,
                            dut->grant_lane, dut->grant_first, bench.model.grant, bench.model.grant_lane,
                            bench.model.grant_first);
            }
            if (dut->grant) {
                ++grants;
                bench.busy_left = 1 + rng() % 30;
                if (dut->grant_first) {
                    ++jobs;
                    for (int l = 0; l < LANES; ++l) {
                        if (l == dut->grant_lane) waited[l] = 0;
                        else if (DrrModel::eligible(bench.in, l)) waited_max = std::max(waited_max, ++waited[l]);
                    }
                }
            }
            for (int l = 0; l < LANES; ++l) {
                if (!DrrModel::eligible(bench.in, l)) waited[l] = 0;
            }
            if (rng() % 50000 == 0) bench.reset();
        }
        std::printf("  %s_random: %ld items, %ld jobs, longest wait %d jobs of other lanes\n", TEST_NAME, grants, jobs, waited_max);
        result.check(waited_max <= LANES - 1, "a requesting lane waited for more than LANES - 1 jobs");
        result.check(jobs > 1000, "too few jobs");
        status |= result.finish(300000);
    }

    // shares over the whole rounds in 64 jobs, every lane backlogged: fixed item
    // cost with the base a whole number of items, then per-lane costs
    const int window = LANES * (64 / LANES);
    for (int variant = 0; variant < 2; ++variant) {
        const std::string name = std::string(TEST_NAME) + (variant == 0 ? "_share_fixed_cost" : "_share_lane_cost");
        TbResult result(context.get(), name);
        const uint32_t item = 50;
        bench.in.base = variant == 0 ? item : 4 * item;
        uint32_t weight_sum = 0;
        for (int l = 0; l < LANES; ++l) {
            bench.in.weight[l] = 1 + rng() % weight_max;
            weight_sum += bench.in.weight[l];
            bench.in.cost[l] = variant == 0 ? item : item / 4 + rng() % (3 * item / 4 + 1);
            bench.in.req[l] = true;
        }
        bench.reset();
        std::array<uint64_t, LANES> served{};
        std::array<int, LANES> turns{};
        std::array<int, LANES> waited{};
        int waited_max = 0;
        long jobs = 0;
        long cycles = 0;
        while (jobs <= window) {
            // cycle watchdog, so an arbiter that stops granting fails instead of hanging
            if (++cycles > 1000000) {
                result.check(false, "watchdog: 64 jobs not granted within 1,000,000 cycles");
                break;
            }
            bench.in.done = bench.busy_left == 0;
            if (bench.busy_left >= 0) --bench.busy_left;
            bench.clock();
            result.check(bench.matches(), "grant differs from the reference model");
            if (dut->grant) {
                bench.busy_left = 2 + rng() % 5;
                if (dut->grant_first && ++jobs > window) break;
                if (dut->grant_first) {
                    ++turns[dut->grant_lane];
                    for (int l = 0; l < LANES; ++l) {
                        waited[l] = l == dut->grant_lane ? 0 : waited[l] + 1;
                        waited_max = std::max(waited_max, waited[l]);
                    }
                }
                served[dut->grant_lane] += bench.in.cost[dut->grant_lane];
            }
        }
        uint64_t served_sum = 0;
        for (int l = 0; l < LANES; ++l) served_sum += served[l];
        double worst = 0;
        for (int l = 0; l < LANES; ++l) {
            double share = double(served[l]) / served_sum;
            double target = double(bench.in.weight[l]) / weight_sum;
            worst = std::max(worst, std::fabs(share / target - 1));
            // served work stays within one item of turns times quantum
            int64_t quota = int64_t(turns[l]) * bench.in.weight[l] * bench.in.base;
            result.check(int64_t(served[l]) <= quota && int64_t(served[l]) > quota - int64_t(bench.in.cost[l]),
                         "served work outside turns times quantum minus one item");
        }
        std::printf("  %s: worst share error %.2f%% of weight over %d jobs, longest wait %d jobs of other lanes\n",
                    name.c_str(), 100 * worst, window, waited_max);
        result.check(waited_max <= LANES - 1, "a requesting lane waited for more than LANES - 1 jobs");
        if (variant == 0) result.check(worst <= 0.03, "share more than 3% away from weight");
        status |= result.finish(window);
    }

    dut->final();
    return status;
}
