#include "Vdut.h"
#include "tb_common.h"

#include <deque>

// WIDTH, DEPTH_LOG2 and TEST_NAME come from the build
using Word = std::vector<uint32_t>;

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    TbResult result(context.get(), TEST_NAME);
    std::mt19937_64 rng(tb_seed(argc, argv) * 104729 + WIDTH);

    const unsigned depth = 1u << DEPTH_LOG2;
    std::deque<Word> model;
    long pops = 0;
    long full_cycles = 0;
    long resets = 0;
    long clears = 0;

    auto compare = [&](const char* where) {
        dut->eval();
        result.check(dut->empty == model.empty(), where);
        result.check(dut->full == (model.size() == depth), where);
        result.check(dut->count == model.size(), where);
        if (!model.empty()) result.check(port_get(dut->pop_data, WIDTH) == model.front(), where);
    };

    // reset from a random state
    dut->clk = 0;
    dut->rst_n = 0;
    dut->clr = 0;
    dut->push = 0;
    dut->pop = 0;
    dut->eval();
    for (int edge = 0; edge < 2; ++edge) {
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();

    // phases alternate between filling, draining and balanced traffic
    int push_percent = 50;
    int pop_percent = 50;
    for (long cycle = 0; cycle < 200000; ++cycle) {
        if (cycle % 500 == 0) {
            switch (rng() % 3) {
                case 0: push_percent = 80; pop_percent = 30; break;
                case 1: push_percent = 30; pop_percent = 80; break;
                default: push_percent = 60; pop_percent = 60; break;
            }
        }

        compare("flags, count or head differ from the queue model");
        if (model.size() == depth) ++full_cycles;

        bool clr = rng() % 1000 == 0;
        bool pop = !model.empty() && int(rng() % 100) < pop_percent;
        bool push = int(rng() % 100) < push_percent && (model.size() < depth || pop);
        Word data = random_word(rng, WIDTH);

        dut->clr = clr;
        dut->push = push;
        dut->pop = pop;
        port_set(dut->push_data, data);

        if (clr) {
            model.clear();
            ++clears;
        } else {
            if (pop) {
                model.pop_front();
                ++pops;
            }
            if (push) model.push_back(data);
        }

        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);

        // asynchronous reset between edges, seen at the outputs at once
        if (rng() % 2000 == 0) {
            dut->rst_n = 0;
            dut->push = rng() % 2;
            dut->pop = rng() % 2;
            model.clear();
            compare("outputs not empty during reset");
            dut->clk = 1;
            dut->eval();
            dut->clk = 0;
            dut->eval();
            compare("outputs not empty during reset");
            dut->rst_n = 1;
            ++resets;
        }
    }

    result.check(pops > 50000, "too few pops");
    result.check(full_cycles > 1000, "fifo rarely full");
    result.check(resets > 20 && clears > 50, "too few resets or clears");
    dut->final();
    return result.finish(100000);
}
