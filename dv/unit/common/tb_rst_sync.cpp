#include "Vdut.h"
#include "tb_common.h"

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    TbResult result(context.get(), "rst_sync");
    std::mt19937_64 rng(tb_seed(argc, argv));

    const int release_edges = 2;
    long releases = 0;
    int edges_since_release = -1;
    bool async_n = false;

    dut->clk = 0;
    dut->rst_n_async = 0;
    dut->eval();

    for (long step = 0; step < 100000; ++step) {
        // the asynchronous input moves between edges
        if (rng() % 16 == 0) {
            bool next = !async_n;
            dut->rst_n_async = next;
            dut->eval();
            if (!next) {
                result.check(dut->rst_n_sync == 0, "reset assertion not passed through at once");
                edges_since_release = -1;
            } else {
                edges_since_release = 0;
            }
            async_n = next;
        }

        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);

        if (async_n) {
            if (edges_since_release >= 0) ++edges_since_release;
            bool expect = edges_since_release < 0 || edges_since_release >= release_edges;
            result.check(dut->rst_n_sync == expect, "release not exactly two edges after the input");
            if (edges_since_release == release_edges) ++releases;
        } else {
            result.check(dut->rst_n_sync == 0, "output released while the input is low");
        }
    }

    result.check(releases > 1000, "too few releases");
    dut->final();
    return result.finish(50000);
}
