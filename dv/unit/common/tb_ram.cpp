#include "Vdut.h"
#include "tb_common.h"

#include <optional>

// ONE_R_ONE_W and BUILD_KIND come from the build, the sizes from the top
using Word = std::vector<uint32_t>;

namespace {

const int kPortW = 256;

Word masked(const Word& word, uint32_t width) {
    Word out(word.begin(), word.begin() + (width + 31) / 32);
    if (width % 32) out.back() &= (1u << (width % 32)) - 1;
    return out;
}

struct Bench {
    VerilatedContext* context;
    Vdut* dut;

    void tick() {
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);
        dut->clk = 1;
        dut->eval();
        context->timeInc(1);
    }

    void idle() {
        dut->en = 0;
        dut->we = 0;
        dut->re = 0;
    }
};

std::vector<uint32_t> hot_addresses(uint32_t depth) {
    std::vector<uint32_t> hot = {0, depth - 1, depth / 2, depth / 2 - 1};
    for (uint32_t step : {32u, 64u, 128u, 256u, 512u, 2048u}) {
        if (step < depth) {
            hot.push_back(step);
            hot.push_back(step - 1);
        }
    }
    return hot;
}

// a read sees the array as it was before the write of its own cycle; rdata
// arrives two edges after the read and holds until the next read's data
int run_config(Bench& bench, std::mt19937_64& rng, int sel) {
    Vdut* dut = bench.dut;
    dut->sel = sel;
    dut->eval();
    const uint32_t width = dut->cfg_width;
    const uint32_t depth = dut->cfg_depth;
    char name[64];
    std::snprintf(name, sizeof name, "%s_%ux%u_%s", ONE_R_ONE_W ? "ram_1r1w" : "ram_sp", depth, width, BUILD_KIND);
    TbResult result(bench.context, name);

    std::vector<Word> model(depth);
    std::vector<bool> known(depth, false);
    std::optional<Word> expect_s1;
    bool read_s1 = false;
    Word last_rdata;
    uint32_t last_waddr = 0;
    long collisions = 0;
    long follows = 0;
    const std::vector<uint32_t> hot = hot_addresses(depth);

    bench.idle();
    bench.tick();
    bench.tick();

    const long cycles = 4L * depth + 60000;
    for (long cycle = 0; cycle < cycles; ++cycle) {
        bool write;
        bool read;
        uint32_t waddr;
        uint32_t raddr;
        if (cycle < depth) {
            write = true;
            waddr = uint32_t(cycle);
            read = ONE_R_ONE_W && cycle > 0 && rng() % 2;
            raddr = cycle ? uint32_t(rng() % cycle) : 0;
        } else if (ONE_R_ONE_W) {
            write = rng() % 4 != 0;
            read = rng() % 4 != 0;
            waddr = rng() % 2 ? hot[rng() % hot.size()] : uint32_t(rng() % depth);
            switch (rng() % 4) {
                case 0: raddr = waddr; break;
                case 1: raddr = last_waddr; break;
                case 2: raddr = hot[rng() % hot.size()]; break;
                default: raddr = uint32_t(rng() % depth); break;
            }
        } else {
            bool access = rng() % 8 != 0;
            write = access && rng() % 2;
            read = access && !write;
            waddr = rng() % 2 ? hot[rng() % hot.size()] : uint32_t(rng() % depth);
            raddr = rng() % 3 == 0 ? last_waddr : waddr;
        }
        Word wdata = random_word(rng, width);

        if (ONE_R_ONE_W) {
            dut->we = write;
            dut->addr = waddr;
            dut->re = read;
            dut->raddr = raddr;
        } else {
            dut->en = write || read;
            dut->we = write;
            dut->addr = write ? waddr : raddr;
        }
        port_set(dut->wdata, wdata);

        std::optional<Word> expect_now;
        if (read && known[raddr]) {
            expect_now = model[raddr];
            if (write && raddr == waddr) ++collisions;
            if (raddr == last_waddr) ++follows;
        }
        if (write) {
            model[waddr] = wdata;
            known[waddr] = true;
            last_waddr = waddr;
        }

        bench.tick();

        Word rdata = masked(port_get(dut->rdata, kPortW), width);
        if (read_s1) {
            if (expect_s1) result.check(rdata == *expect_s1, "read data differs from the array model");
        } else if (!last_rdata.empty()) {
            result.check(rdata == last_rdata, "rdata changed without a read");
        }
        last_rdata = rdata;
        read_s1 = read;
        expect_s1 = expect_now;
    }

    bench.idle();
    if (ONE_R_ONE_W) {
        result.check(collisions > 1000, "too few same-address read and write cycles");
    }
    result.check(follows > 1000, "too few reads right after a write of the address");
    return result.finish(20000);
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    std::mt19937_64 rng(tb_seed(argc, argv) * 7919 + ONE_R_ONE_W);
    Bench bench{context.get(), dut.get()};

    int status = 0;
    int configs = 0;
    for (int sel = 0; sel < 16; ++sel) {
        dut->sel = sel;
        dut->eval();
        if (dut->cfg_width == 0) break;
        status |= run_config(bench, rng, sel);
        ++configs;
    }
    if (configs == 0) {
        std::printf("FAIL %s_%s (no configuration)\n", ONE_R_ONE_W ? "ram_1r1w" : "ram_sp", BUILD_KIND);
        status = 1;
    }
    dut->final();
    return status;
}
