#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>

#include "tb_common.h"

namespace tkd {

constexpr int kRespOkay = 0;
constexpr int kRespSlvErr = 2;

struct AxilAccess {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    int aw_delay = 0;
    int w_delay = 0;
    int ar_delay = 0;
    int ready_delay = 0;
    long tag = 0;
};

struct AxilDone {
    AxilAccess access;
    uint32_t data = 0;
    int resp = 0;
    long accept_cycle = 0;
    long response_cycle = 0;
};

// axi4-lite master with one write and one read in flight, each channel with its own delay.
// drive() runs with the outputs of the current cycle settled, sample() just before the edge.
template <class Dut>
class AxilMaster {
  public:
    AxilMaster(TbResult& result, std::mt19937_64& rng) : result_(result), rng_(rng) {}

    int max_delay = 0;
    bool check_timing = true;
    std::function<void(const AxilDone&)> on_done;

    void push(AxilAccess access) {
        if (max_delay > 0) {
            access.aw_delay = int(rng_() % (max_delay + 1));
            access.w_delay = int(rng_() % (max_delay + 1));
            access.ar_delay = int(rng_() % (max_delay + 1));
            access.ready_delay = int(rng_() % (max_delay + 1));
        }
        (access.write ? writes_ : reads_).push_back(access);
    }

    bool idle() const { return writes_.empty() && reads_.empty() && !write_.active && !read_.active; }
    std::size_t queued() const { return writes_.size() + reads_.size() + write_.active + read_.active; }

    // in-flight accesses are abandoned at a global reset
    void abandon() {
        writes_.clear();
        reads_.clear();
        write_ = WriteState();
        read_ = ReadState();
    }

    void drive(Dut& dut, long cycle) {
        if (!write_.active && !writes_.empty()) {
            write_ = WriteState();
            write_.active = true;
            write_.access = writes_.front();
            write_.start = cycle;
            writes_.pop_front();
        }
        if (!read_.active && !reads_.empty()) {
            read_ = ReadState();
            read_.active = true;
            read_.access = reads_.front();
            read_.start = cycle;
            reads_.pop_front();
        }

        const AxilAccess& w = write_.access;
        dut.s_axil_awvalid = write_.active && !write_.aw_done && cycle - write_.start >= w.aw_delay;
        dut.s_axil_awaddr = w.addr;
        dut.s_axil_awprot = 0;
        dut.s_axil_wvalid = write_.active && !write_.w_done && cycle - write_.start >= w.w_delay;
        dut.s_axil_wdata = w.data;
        dut.s_axil_wstrb = w.strb;
        dut.s_axil_bready = write_.active && write_.aw_done && write_.w_done &&
                            cycle - write_.both_cycle > w.ready_delay;

        const AxilAccess& r = read_.access;
        dut.s_axil_arvalid = read_.active && !read_.ar_done && cycle - read_.start >= r.ar_delay;
        dut.s_axil_araddr = r.addr;
        dut.s_axil_arprot = 0;
        dut.s_axil_rready = read_.active && read_.ar_done && cycle - read_.ar_cycle > r.ready_delay;
    }

    void sample(Dut& dut, long cycle) {
        if (write_.active) {
            if (dut.s_axil_awvalid && dut.s_axil_awready) write_.aw_done = true, write_.aw_cycle = cycle;
            if (dut.s_axil_wvalid && dut.s_axil_wready) write_.w_done = true, write_.w_cycle = cycle;
            if (write_.aw_done && write_.w_done && write_.both_cycle < 0) {
                write_.both_cycle = std::max(write_.aw_cycle, write_.w_cycle);
            }
            if (write_.both_cycle >= 0 && cycle > write_.both_cycle) {
                // applied in the cycle after both handshakes, bvalid one cycle later
                if (dut.s_axil_bvalid && write_.b_first < 0) {
                    write_.b_first = cycle;
                    if (check_timing && cycle != write_.both_cycle + 2) {
                        result_.fail("write 0x%04x: bvalid in cycle %ld, handshakes done in cycle %ld", w_addr(),
                                     cycle, write_.both_cycle);
                    }
                }
                if (dut.s_axil_bvalid && dut.s_axil_bready) {
                    AxilDone done{write_.access, 0, int(dut.s_axil_bresp), write_.both_cycle, cycle};
                    write_ = WriteState();
                    if (on_done) on_done(done);
                }
            }
        } else if (dut.s_axil_bvalid) {
            result_.fail("cycle %ld: bvalid with no write in flight", cycle);
        }

        if (read_.active) {
            if (!read_.ar_done && dut.s_axil_arvalid && dut.s_axil_arready) read_.ar_done = true, read_.ar_cycle = cycle;
            if (read_.ar_done && cycle > read_.ar_cycle) {
                if (dut.s_axil_rvalid && read_.r_first < 0) {
                    read_.r_first = cycle;
                    if (check_timing && cycle != read_.ar_cycle + 3) {
                        result_.fail("read 0x%04x: rvalid in cycle %ld, address taken in cycle %ld",
                                     unsigned(read_.access.addr), cycle, read_.ar_cycle);
                    }
                }
                if (dut.s_axil_rvalid && dut.s_axil_rready) {
                    AxilDone done{read_.access, uint32_t(dut.s_axil_rdata), int(dut.s_axil_rresp), read_.ar_cycle,
                                  cycle};
                    read_ = ReadState();
                    if (on_done) on_done(done);
                }
            }
        } else if (dut.s_axil_rvalid) {
            result_.fail("cycle %ld: rvalid with no read in flight", cycle);
        }
    }

    long aw_cycle() const { return write_.aw_cycle; }

  private:
    struct WriteState {
        bool active = false;
        AxilAccess access;
        long start = 0;
        bool aw_done = false;
        bool w_done = false;
        long aw_cycle = -1;
        long w_cycle = -1;
        long both_cycle = -1;
        long b_first = -1;
    };
    struct ReadState {
        bool active = false;
        AxilAccess access;
        long start = 0;
        bool ar_done = false;
        long ar_cycle = -1;
        long r_first = -1;
    };

    unsigned w_addr() const { return write_.access.addr; }

    TbResult& result_;
    std::mt19937_64& rng_;
    std::deque<AxilAccess> writes_;
    std::deque<AxilAccess> reads_;
    WriteState write_;
    ReadState read_;
};

}  // namespace tkd
