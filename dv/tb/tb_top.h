#pragma once

#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtkd_top.h"
#include "tb_adc.h"
#include "tb_axi_mem.h"
#include "tb_axil.h"
#include "tb_common.h"
#include "tb_ring.h"

namespace tkd {

struct IrqEdge {
    long cycle;
    bool level;
};

class TopBench {
  public:
    TopBench(VerilatedContext* context, TbResult& result, uint64_t seed, long watchdog_cycles)
        : context(context), result(result), rng(seed), dut(new Vtkd_top(context)), axil(result, rng),
          memory(result, rng), adc(rng), watchdog_limit(watchdog_cycles) {
        axil.on_done = [this](const AxilDone& done) { finished_[done.access.tag] = done; };
        memory.on_read = [this](const AxiRead& read) {
            for (auto& ring : rings) {
                if (ring->in_ring(read.addr)) ring->on_read(read);
            }
        };
        memory.on_aw = [this](const AxiWrite& write, const std::deque<AxiWrite>& waiting) {
            for (auto& ring : rings) ring->on_aw(write, waiting);
        };
        memory.on_write = [this](const AxiWrite& write) {
            bool known = false;
            for (auto& ring : rings) {
                known |= ring->in_ring(write.addr) || ring->in_buffers(write.addr, write.len + 1);
                ring->on_write(write, memory);
            }
            if (!known) this->result.fail("cycle %ld: write to 0x%llx outside every ring and buffer", cycle,
                                    (unsigned long long)write.addr);
        };
        // rst_n falls after time 0, so the asynchronous reset sees an edge
        dut->clk = 0;
        dut->rst_n = 1;
        idle_inputs();
        dut->eval();
        dut->rst_n = 0;
        dut->eval();
    }

    ~TopBench() { dut->final(); }

    VerilatedContext* context;
    TbResult& result;
    std::mt19937_64 rng;
    std::unique_ptr<Vtkd_top> dut;
    AxilMaster<Vtkd_top> axil;
    AxiMemory<Vtkd_top> memory;
    AdcDriver adc;
    std::vector<std::unique_ptr<RingHost>> rings;

    long cycle = 0;
    long cycle0 = 1L << 60;
    bool reset_asserted = true;
    long watchdog_limit;
    bool expired = false;
    std::vector<IrqEdge> irq_edges;
    bool irq_level = false;

    // per-cycle hook for directed drive, runs after the drivers
    std::function<void(Vtkd_top&, long)> on_drive;

    bool alive() {
        if (!expired && cycle >= watchdog_limit) {
            expired = true;
            result.fail("watchdog expired at cycle %ld", cycle);
        }
        return !expired;
    }

    // cycle n after reset, as counted from the second edge after rst_n rises
    long since_reset() const { return cycle - cycle0; }
    bool out_of_reset() const { return !reset_asserted && cycle > cycle0; }

    void tick() {
        if (release_pending_) {
            dut->rst_n = 1;
            reset_asserted = false;
            release_pending_ = false;
            cycle0 = cycle + 2;
        }
        axil.drive(*dut, cycle);
        memory.drive(*dut, cycle);
        adc.drive(*dut);
        if (on_drive) on_drive(*dut, cycle);
        dut->clk = 0;
        dut->eval();

        // before the first edge the flops still hold their random initial state
        if (cycle > 0) check_quiet();
        if (cycle > 0 && bool(dut->irq) != irq_level) {
            irq_level = dut->irq;
            irq_edges.push_back({cycle, irq_level});
        }

        if (!reset_asserted) axil.sample(*dut, cycle);
        if (!reset_asserted) memory.sample(*dut, cycle, out_of_reset());
        adc.sample(!reset_asserted && cycle >= cycle0);

        dut->clk = 1;
        dut->eval();
        context->timeInc(1);
        ++cycle;
        alive();
    }

    void ticks(long count) {
        for (long i = 0; i < count && alive(); ++i) tick();
    }

    // rst_n falls between edges, the drivers and the memory abandon what is in flight
    void assert_reset() {
        dut->rst_n = 0;
        reset_asserted = true;
        cycle0 = 1L << 60;
        axil.abandon();
        memory.abandon();
        adc.beats_since_reset = 0;
        dut->eval();
    }

    void release_reset() { release_pending_ = true; }

    // reset with idle ports, returns at cycle 1, the first cycle a register access can be taken
    void reset(int cycles = 8) {
        assert_reset();
        ticks(cycles);
        release_reset();
        while (alive() && since_reset() < 1) tick();
    }

    long issue_read(uint16_t addr) {
        AxilAccess access;
        access.addr = addr;
        access.tag = ++tag_;
        axil.push(access);
        return tag_;
    }

    long issue_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
        AxilAccess access;
        access.write = true;
        access.addr = addr;
        access.data = data;
        access.strb = strb;
        access.tag = ++tag_;
        axil.push(access);
        return tag_;
    }

    bool done(long tag) const { return finished_.count(tag) != 0; }

    bool wait(long tag, AxilDone* out = nullptr, long limit = 200) {
        const long start = cycle;
        while (!done(tag) && alive()) {
            if (cycle - start > limit) {
                result.fail("register access %ld got no response within %ld cycles", tag, limit);
                return false;
            }
            tick();
        }
        if (!done(tag)) return false;
        if (out) *out = finished_[tag];
        finished_.erase(tag);
        return true;
    }

    uint32_t read(uint16_t addr, int* resp = nullptr) {
        AxilDone done;
        if (!wait(issue_read(addr), &done)) {
            if (resp) *resp = -1;
            return 0xFFFFFFFF;
        }
        if (resp) *resp = done.resp;
        return done.data;
    }

    int write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
        AxilDone done;
        if (!wait(issue_write(addr, data, strb), &done)) return -1;
        return done.resp;
    }

    // write with an OKAY response expected
    void program(uint16_t addr, uint32_t data) {
        const int resp = write(addr, data);
        result.count_check();
        if (resp != kRespOkay) result.fail("write 0x%08x to 0x%04x answered %d", data, unsigned(addr), resp);
    }

    void expect_read(uint16_t addr, uint32_t want, uint32_t mask = 0xFFFFFFFF, const char* what = "") {
        int resp = 0;
        const uint32_t got = read(addr, &resp);
        result.count_check();
        if (resp != kRespOkay || (got & mask) != (want & mask)) {
            result.fail("read 0x%04x %s: 0x%08x resp %d, expected 0x%08x (mask 0x%08x)", unsigned(addr), what, got,
                        resp, want, mask);
        }
    }

    template <class Pred>
    bool wait_until(Pred pred, long limit, const char* what) {
        const long start = cycle;
        while (alive() && !pred()) {
            if (cycle - start > limit) {
                result.fail("%s not seen within %ld cycles", what, limit);
                return false;
            }
            tick();
        }
        return alive();
    }

    RingHost& add_ring(unsigned lane, uint64_t base, unsigned log2_size) {
        rings.emplace_back(new RingHost(result, lane, base, log2_size));
        return *rings.back();
    }

  private:
    void idle_inputs() {
        dut->adc_tvalid = 0;
        dut->adc_tdata = 0;
        dut->s_axil_awvalid = 0;
        dut->s_axil_wvalid = 0;
        dut->s_axil_bready = 0;
        dut->s_axil_arvalid = 0;
        dut->s_axil_rready = 0;
        dut->m_axi_awready = 0;
        dut->m_axi_wready = 0;
        dut->m_axi_bvalid = 0;
        dut->m_axi_arready = 0;
        dut->m_axi_rvalid = 0;
    }

    // in reset and up to cycle 0 no port may take a transfer
    void check_quiet() {
        if (!reset_asserted && cycle > cycle0) return;
        const bool busy = dut->s_axil_awready || dut->s_axil_wready || dut->s_axil_arready || dut->s_axil_bvalid ||
                          dut->s_axil_rvalid || dut->m_axi_awvalid || dut->m_axi_wvalid || dut->m_axi_arvalid ||
                          dut->m_axi_bready || dut->m_axi_rready || dut->irq;
        result.count_check();
        if (busy && quiet_errors_++ < 5) {
            result.fail("cycle %ld (%ld from cycle 0): ready, valid or irq high in reset: awready %d wready %d "
                        "arready %d bvalid %d rvalid %d m_awvalid %d m_wvalid %d m_arvalid %d bready %d rready %d irq %d",
                        cycle, cycle - cycle0, dut->s_axil_awready, dut->s_axil_wready, dut->s_axil_arready,
                        dut->s_axil_bvalid, dut->s_axil_rvalid, dut->m_axi_awvalid, dut->m_axi_wvalid,
                        dut->m_axi_arvalid, dut->m_axi_bready, dut->m_axi_rready, dut->irq);
        }
    }

    bool release_pending_ = false;
    long tag_ = 0;
    long quiet_errors_ = 0;
    std::map<long, AxilDone> finished_;
};

}  // namespace tkd
