#include "Vdut.h"
#include "tb_common.h"
#include "tb_recip_model.h"

#include <deque>

// IN_W, TAG_W and TEST_NAME come from the build
namespace {

const int kLatency = 10;

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    TbResult result(context.get(), TEST_NAME);
    std::mt19937_64 rng(tb_seed(argc, argv) * 31337 + IN_W);

    const uint32_t in_max = (IN_W == 32) ? 0xFFFFFFFFu : ((1u << IN_W) - 1);
    const uint32_t tag_mask = (1u << TAG_W) - 1;
    std::deque<RecipExpect> pending;
    long cycle = 0;
    long results = 0;

    auto step = [&](bool valid, uint32_t x) {
        dut->in_valid = valid;
        dut->in_x = x;
        uint32_t tag = uint32_t(rng()) & tag_mask;
        dut->in_tag = tag;
        if (valid) {
            RecipExpect expect = reciprocal(x);
            expect.cycle = cycle + kLatency;
            expect.tag = tag;
            pending.push_back(expect);
        }
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);
        ++cycle;

        bool due = !pending.empty() && pending.front().cycle == cycle;
        result.check(dut->out_valid == due, "out_valid not exactly at the documented latency");
        if (due && dut->out_valid) {
            const RecipExpect& expect = pending.front();
            ++results;
            bool ok = dut->out_tag == expect.tag && dut->out_zero == expect.zero;
            if (!expect.zero) ok = ok && dut->out_mant == expect.mant && dut->out_exp == expect.exp;
            if (!ok) {
                result.fail("x result: mant %u exp %u zero %u tag %u, expected mant %u exp %u zero %u tag %u",
                            dut->out_mant, dut->out_exp, dut->out_zero, dut->out_tag, expect.mant, expect.exp,
                            expect.zero, expect.tag);
            }
        }
        if (due) pending.pop_front();
    };

    dut->clk = 0;
    dut->rst_n = 0;
    dut->in_valid = 0;
    dut->eval();
    step(false, 0);
    step(false, 0);
    dut->rst_n = 1;
    dut->eval();

    // every input value, back to back
    for (uint64_t x = 0; x <= in_max; ++x) step(true, uint32_t(x));

    // edges and random values with gaps, reset in mid-traffic
    std::vector<uint32_t> edges = {0, 1, 2, 3, in_max, in_max - 1};
    for (int bit = 1; bit < IN_W; ++bit) {
        edges.push_back(1u << bit);
        edges.push_back((1u << bit) - 1);
        edges.push_back((1u << bit) + 1);
    }
    long resets = 0;
    for (int round = 0; round < 200000; ++round) {
        uint32_t x = rng() % 4 == 0 ? edges[rng() % edges.size()] : uint32_t(rng()) & in_max;
        step(rng() % 10 < 7, x);
        if (rng() % 5000 == 0) {
            dut->rst_n = 0;
            dut->eval();
            result.check(dut->out_valid == 0, "out_valid during reset");
            pending.clear();
            step(false, 0);
            dut->rst_n = 1;
            dut->eval();
            ++resets;
        }
    }

    result.check(results > long(in_max), "fewer results than inputs swept");
    result.check(resets > 10, "too few resets");
    dut->final();
    return result.finish(long(in_max));
}
