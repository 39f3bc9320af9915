#include "Vdut.h"
#include "tb_common.h"
#include "tb_recip_model.h"

#include <algorithm>
#include <deque>

// PORTS, IN_W, TAG_W and TEST_NAME come from the build
namespace {

const int kLatency = 11;

struct Port {
    bool req = false;
    uint32_t x = 0;
    uint32_t tag = 0;
    int gap = 0;
    int waited = 0;
};

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Vdut>(context.get());
    TbResult result(context.get(), TEST_NAME);
    std::mt19937_64 rng(tb_seed(argc, argv) * 7777 + PORTS);

    const uint32_t in_mask = (IN_W == 32) ? 0xFFFFFFFFu : ((1u << IN_W) - 1);
    const uint32_t tag_mask = (1u << TAG_W) - 1;
    std::vector<Port> ports(PORTS);
    std::deque<RecipExpect> pending;
    long results = 0;
    long resets = 0;
    int waited_max = 0;
    bool first_after_reset = true;

    auto drive = [&]() {
        uint32_t req = 0;
        for (int p = 0; p < PORTS; ++p) {
            req |= uint32_t(ports[p].req) << p;
            port_set_field(dut->req_x, p * IN_W, IN_W, ports[p].x);
            port_set_field(dut->req_tag, p * TAG_W, TAG_W, ports[p].tag);
        }
        dut->req = req;
    };

    dut->clk = 0;
    dut->rst_n = 0;
    dut->req = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->rst_n = 1;
    dut->eval();

    for (long cycle = 0; cycle < 300000; ++cycle) {
        // new requests, each held until its ack
        for (auto& port : ports) {
            if (!port.req && port.gap-- <= 0) {
                port.req = true;
                port.x = rng() % 8 == 0 ? uint32_t(1) << (rng() % IN_W) : uint32_t(rng()) & in_mask;
                port.tag = uint32_t(rng()) & tag_mask;
            }
        }
        drive();
        dut->eval();

        int acks = 0;
        for (int p = 0; p < PORTS; ++p) {
            bool acked = (dut->ack >> p) & 1;
            result.check(!acked || ports[p].req, "ack without a request");
            if (acked) {
                ++acks;
                RecipExpect expect = reciprocal(ports[p].x);
                expect.cycle = cycle + kLatency;
                expect.port = p;
                expect.tag = ports[p].tag;
                pending.push_back(expect);
            }
        }
        // no ack in the first cycle after reset, then exactly one while a port requests
        bool any_req = std::any_of(ports.begin(), ports.end(), [](const Port& port) { return port.req; });
        result.check(acks == (any_req && !first_after_reset ? 1 : 0), "not exactly one ack while a port requests");
        first_after_reset = false;
        for (int p = 0; p < PORTS; ++p) {
            if (!ports[p].req) continue;
            if ((dut->ack >> p) & 1) {
                ports[p].req = false;
                ports[p].waited = 0;
                ports[p].gap = rng() % 3 == 0 ? int(rng() % 20) : 0;
            } else if (acks) {
                waited_max = std::max(waited_max, ++ports[p].waited);
            }
        }

        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);

        bool due = !pending.empty() && pending.front().cycle == cycle + 1;
        result.check(dut->out_valid == due, "out_valid not exactly at the documented latency");
        if (due && dut->out_valid) {
            const RecipExpect& expect = pending.front();
            ++results;
            bool ok = dut->out_port == expect.port && dut->out_tag == expect.tag && dut->out_zero == expect.zero;
            if (!expect.zero) ok = ok && dut->out_mant == expect.mant && dut->out_exp == expect.exp;
            if (!ok) {
                result.fail("port %u tag %u mant %u exp %u, expected port %u tag %u mant %u exp %u", dut->out_port,
                            dut->out_tag, dut->out_mant, dut->out_exp, expect.port, expect.tag, expect.mant,
                            expect.exp);
            }
        }
        if (due) pending.pop_front();

        // reset in mid-traffic drops every request in flight
        if (rng() % 20000 == 0) {
            dut->rst_n = 0;
            dut->eval();
            result.check(dut->out_valid == 0 && dut->ack == 0, "out_valid or ack during reset");
            dut->clk = 1;
            dut->eval();
            dut->clk = 0;
            dut->rst_n = 1;
            dut->eval();
            pending.clear();
            for (auto& port : ports) port.waited = 0;
            first_after_reset = true;
            ++resets;
            ++cycle;
        }
    }

    std::printf("  %s: %ld results, longest wait %d acks of other ports\n", TEST_NAME, results, waited_max);
    result.check(waited_max <= PORTS - 1, "a requesting port waited for more than PORTS - 1 acks");
    result.check(results > 100000, "too few results");
    result.check(resets > 5, "too few resets");
    dut->final();
    return result.finish(200000);
}
