#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <unordered_map>
#include <vector>

#include "tb_common.h"

namespace tkd {

using Beat = std::array<uint32_t, 4>;

struct AxiWrite {
    unsigned id = 0;
    uint64_t addr = 0;
    unsigned len = 0;
    std::vector<Beat> beats;
    long aw_cycle = -1;
    long aw_first = -1;
    long b_cycle = -1;
    int resp = 0;
};

struct AxiRead {
    unsigned id = 0;
    uint64_t addr = 0;
    unsigned len = 0;
    long ar_cycle = -1;
    long ar_first = -1;
    long r_cycle = -1;
    int resp = 0;
    unsigned sent = 0;
    long ready_at = 0;
};

struct AxiMemoryKnobs {
    double awready = 1.0;
    double wready = 1.0;
    double arready = 1.0;
    double rvalid = 1.0;
    int b_delay_max = 0;
    int r_delay_max = 0;
};

// axi4 slave memory on the 128-bit master, in 16-byte lines
template <class Dut>
class AxiMemory {
  public:
    AxiMemory(TbResult& result, std::mt19937_64& rng) : result_(result), rng_(rng) {}

    AxiMemoryKnobs knobs;
    int max_write_outstanding = 8;
    // B responses of this ID are held back while it is set
    int hold_b_id = -1;
    int max_read_outstanding = 8;
    unsigned max_id = 7;

    // returns SLVERR (2) or DECERR (3) to inject an error, otherwise 0
    std::function<int(bool write, uint64_t addr, unsigned id)> error_hook;
    // called at the aw handshake with the writes still waiting for their response
    std::function<void(const AxiWrite&, const std::deque<AxiWrite>&)> on_aw;
    // called when the last data beat of a burst has landed in memory
    std::function<void(const AxiWrite&)> on_write;
    std::function<void(const AxiRead&)> on_read;

    std::vector<AxiWrite> write_log;
    std::vector<AxiRead> read_log;

    Beat line(uint64_t addr) const {
        auto it = lines_.find(addr >> 4);
        return it == lines_.end() ? Beat{} : it->second;
    }
    void set_line(uint64_t addr, const Beat& beat) { lines_[addr >> 4] = beat; }
    void fill(uint64_t addr, std::size_t bytes, uint32_t pattern) {
        for (uint64_t a = addr; a < addr + bytes; a += 16) set_line(a, {pattern, pattern, pattern, pattern});
    }

    // transactions in flight when rst_n falls are abandoned, as by an interconnect reset with the block
    void abandon() {
        aw_queue_.clear();
        w_data_.clear();
        w_open_ = false;
        b_queue_.clear();
        reads_.clear();
        r_active_ = -1;
        b_pick_ = -1;
        b_hold_ = -1;
        r_hold_ = false;
        aw_pending_ = false;
        ar_pending_ = false;
    }

    // writes waiting for their response, whose resp can still be changed while hold_b_id holds them
    std::deque<AxiWrite>& waiting_writes() { return b_queue_; }

    int writes_outstanding() const { return int(aw_queue_.size() + b_queue_.size()); }
    int reads_outstanding() const { return int(reads_.size()); }

    int writes_outstanding(unsigned id) const {
        int count = 0;
        for (const AxiWrite& write : aw_queue_) count += write.id == id;
        for (const AxiWrite& write : b_queue_) count += write.id == id;
        return count;
    }
    int reads_outstanding(unsigned id) const {
        int count = 0;
        for (const AxiRead& read : reads_) count += read.id == id;
        return count;
    }

    void drive(Dut& dut, long cycle) {
        dut.m_axi_awready = chance(knobs.awready);
        dut.m_axi_wready = chance(knobs.wready);
        dut.m_axi_arready = chance(knobs.arready);

        // b responses, in order per id, any id first
        dut.m_axi_bvalid = 0;
        b_pick_ = -1;
        std::vector<int> ready;
        for (std::size_t i = 0; i < b_queue_.size(); ++i) {
            if (b_queue_[i].b_cycle > cycle || int(b_queue_[i].id) == hold_b_id) continue;
            bool older = false;
            for (std::size_t j = 0; j < i; ++j) older |= b_queue_[j].id == b_queue_[i].id;
            if (!older) ready.push_back(int(i));
        }
        if (b_hold_ >= 0 && b_hold_ < int(b_queue_.size())) {
            b_pick_ = b_hold_;
        } else if (!ready.empty()) {
            b_pick_ = ready[rng_() % ready.size()];
        }
        if (b_pick_ >= 0) {
            dut.m_axi_bvalid = 1;
            dut.m_axi_bid = b_queue_[b_pick_].id;
            dut.m_axi_bresp = b_queue_[b_pick_].resp;
        }

        // r beats, one burst at a time, in order per id
        dut.m_axi_rvalid = 0;
        if (r_active_ < 0) {
            std::vector<int> candidates;
            for (std::size_t i = 0; i < reads_.size(); ++i) {
                if (reads_[i].ready_at > cycle) continue;
                bool older = false;
                for (std::size_t j = 0; j < i; ++j) older |= reads_[j].id == reads_[i].id;
                if (!older) candidates.push_back(int(i));
            }
            if (!candidates.empty()) r_active_ = candidates[rng_() % candidates.size()];
        }
        if (r_active_ >= 0 && (r_hold_ || chance(knobs.rvalid))) {
            const AxiRead& read = reads_[r_active_];
            Beat beat = read.resp ? Beat{} : line(read.addr + 16 * read.sent);
            dut.m_axi_rvalid = 1;
            dut.m_axi_rid = read.id;
            for (int k = 0; k < 4; ++k) dut.m_axi_rdata[k] = beat[k];
            dut.m_axi_rresp = read.resp;
            dut.m_axi_rlast = read.sent == read.len;
        }
    }

    void sample(Dut& dut, long cycle, bool out_of_reset) {
        if (out_of_reset && (!dut.m_axi_bready || !dut.m_axi_rready)) {
            if (ready_errors_++ < 3) result_.fail("cycle %ld: bready or rready low out of reset", cycle);
        }

        check_stable(dut, cycle);

        if (dut.m_axi_awvalid && dut.m_axi_awready) accept_aw(dut, cycle);
        if (dut.m_axi_wvalid && dut.m_axi_wready) accept_w(dut, cycle);
        if (dut.m_axi_arvalid && dut.m_axi_arready) accept_ar(dut, cycle);
        match_writes(cycle);

        // a valid with no ready must stay up, so hold the same response
        b_hold_ = -1;
        if (b_pick_ >= 0) {
            if (dut.m_axi_bready) {
                AxiWrite done = b_queue_[b_pick_];
                done.b_cycle = cycle;
                b_queue_.erase(b_queue_.begin() + b_pick_);
                for (auto& logged : write_log) {
                    if (logged.aw_cycle == done.aw_cycle && logged.id == done.id && logged.addr == done.addr) {
                        logged.b_cycle = cycle;
                    }
                }
            } else {
                b_hold_ = b_pick_;
            }
        }
        r_hold_ = false;
        if (dut.m_axi_rvalid) {
            if (dut.m_axi_rready) {
                AxiRead& read = reads_[r_active_];
                if (read.sent == read.len) {
                    for (auto& logged : read_log) {
                        if (logged.ar_cycle == read.ar_cycle && logged.id == read.id) logged.r_cycle = cycle;
                    }
                    if (on_read) on_read(read);
                    reads_.erase(reads_.begin() + r_active_);
                    r_active_ = -1;
                } else {
                    ++read.sent;
                }
            } else {
                r_hold_ = true;
            }
        }
    }

    long protocol_errors() const { return protocol_errors_; }

  private:
    bool chance(double p) { return p >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
    int delay(int max) { return max > 0 ? int(rng_() % (max + 1)) : 0; }

    void error(long cycle, const char* what, uint64_t value) {
        ++protocol_errors_;
        result_.fail("cycle %ld: axi master %s (0x%llx)", cycle, what, (unsigned long long)value);
    }

    void check_attributes(long cycle, bool write, unsigned id, uint64_t addr, unsigned len, unsigned size,
                          unsigned burst, unsigned cache, unsigned prot) {
        if (id > max_id) error(cycle, write ? "awid above 7" : "arid above 7", id);
        if (addr & 0xF) error(cycle, write ? "awaddr not 16-byte aligned" : "araddr not 16-byte aligned", addr);
        if (size != 4) error(cycle, "size not 16 bytes", size);
        if (burst != 1) error(cycle, "burst not INCR", burst);
        if (cache != 2) error(cycle, "cache not 4'b0010", cache);
        if (prot != 0) error(cycle, "prot not zero", prot);
        if (write && len > 15) error(cycle, "awlen above 15", len);
        if (!write && len > 3) error(cycle, "arlen above 3", len);
        if ((addr >> 12) != ((addr + 16 * (len + 1) - 1) >> 12)) error(cycle, "burst crosses 4 KB", addr);
    }

    void accept_aw(Dut& dut, long cycle) {
        AxiWrite write;
        write.id = dut.m_axi_awid;
        write.addr = uint64_t(dut.m_axi_awaddr);
        write.len = dut.m_axi_awlen;
        write.aw_cycle = cycle;
        write.aw_first = aw_since_;
        check_attributes(cycle, true, write.id, write.addr, write.len, dut.m_axi_awsize, dut.m_axi_awburst,
                         dut.m_axi_awcache, dut.m_axi_awprot);
        aw_queue_.push_back(write);
        if (writes_outstanding() > max_write_outstanding) error(cycle, "more than 8 writes outstanding", writes_outstanding());
        if (on_aw) {
            std::deque<AxiWrite> waiting(b_queue_.begin(), b_queue_.end());
            for (std::size_t i = 0; i + 1 < aw_queue_.size(); ++i) waiting.push_back(aw_queue_[i]);
            on_aw(write, waiting);
        }
    }

    void accept_w(Dut& dut, long cycle) {
        Beat beat;
        for (int k = 0; k < 4; ++k) beat[k] = dut.m_axi_wdata[k];
        if (dut.m_axi_wstrb != 0xFFFF) error(cycle, "wstrb not all ones", dut.m_axi_wstrb);
        w_data_.push_back({beat, bool(dut.m_axi_wlast), cycle});
        w_open_ = !dut.m_axi_wlast;
    }

    // w beats follow aw order, so the oldest address takes the oldest beats
    void match_writes(long cycle) {
        while (!aw_queue_.empty()) {
            AxiWrite& write = aw_queue_.front();
            std::size_t need = write.len + 1;
            for (std::size_t i = 0; i < w_data_.size() && i + 1 < need; ++i) {
                if (w_data_[i].last) {
                    error(cycle, "wlast before the burst length", write.addr);
                    need = i + 1;
                }
            }
            if (w_data_.size() < need) return;
            if (!w_data_[need - 1].last) error(cycle, "wlast missing on the last beat", write.addr);
            for (std::size_t i = 0; i < need; ++i) {
                write.beats.push_back(w_data_[i].beat);
                set_line(write.addr + 16 * i, w_data_[i].beat);
            }
            w_data_.erase(w_data_.begin(), w_data_.begin() + need);
            write.resp = error_hook ? error_hook(true, write.addr, write.id) : 0;
            write.b_cycle = cycle + 1 + delay(knobs.b_delay_max);
            write_log.push_back(write);
            write_log.back().b_cycle = -1;
            if (on_write) on_write(write);
            b_queue_.push_back(write);
            aw_queue_.pop_front();
        }
    }

    void accept_ar(Dut& dut, long cycle) {
        AxiRead read;
        read.id = dut.m_axi_arid;
        read.addr = uint64_t(dut.m_axi_araddr);
        read.len = dut.m_axi_arlen;
        read.ar_cycle = cycle;
        read.ar_first = ar_since_;
        check_attributes(cycle, false, read.id, read.addr, read.len, dut.m_axi_arsize, dut.m_axi_arburst,
                         dut.m_axi_arcache, dut.m_axi_arprot);
        int same_id = 0;
        for (const AxiRead& other : reads_) same_id += other.id == read.id;
        if (same_id) error(cycle, "second read outstanding on one id", read.id);
        read.resp = error_hook ? error_hook(false, read.addr, read.id) : 0;
        read.ready_at = cycle + 1 + delay(knobs.r_delay_max);
        reads_.push_back(read);
        read_log.push_back(read);
        if (int(reads_.size()) > max_read_outstanding) error(cycle, "more than 8 reads outstanding", reads_.size());
    }

    // a valid stays up with a stable payload until its handshake, and wvalid stays up within a burst.
    // the first cycle of each valid is kept, so a test can tell when a transfer was presented
    void check_stable(Dut& dut, long cycle) {
        const bool aw_valid = dut.m_axi_awvalid;
        if (aw_valid && !aw_pending_) aw_since_ = cycle;
        if (dut.m_axi_arvalid && !ar_pending_) ar_since_ = cycle;
        if (aw_pending_ && !aw_valid) error(cycle, "awvalid dropped before awready", 0);
        if (aw_pending_ && aw_valid && uint64_t(dut.m_axi_awaddr) != aw_addr_) error(cycle, "awaddr changed before awready", aw_addr_);
        aw_pending_ = aw_valid && !dut.m_axi_awready;
        aw_addr_ = uint64_t(dut.m_axi_awaddr);

        const bool ar_valid = dut.m_axi_arvalid;
        if (ar_pending_ && !ar_valid) error(cycle, "arvalid dropped before arready", 0);
        if (ar_pending_ && ar_valid && uint64_t(dut.m_axi_araddr) != ar_addr_) error(cycle, "araddr changed before arready", ar_addr_);
        ar_pending_ = ar_valid && !dut.m_axi_arready;
        ar_addr_ = uint64_t(dut.m_axi_araddr);

        if (w_open_ && !dut.m_axi_wvalid) error(cycle, "wvalid low inside a burst", 0);
        if (dut.m_axi_wvalid && !dut.m_axi_wready) w_open_ = true;
    }

    struct WBeat {
        Beat beat;
        bool last;
        long cycle;
    };

    TbResult& result_;
    std::mt19937_64& rng_;
    std::unordered_map<uint64_t, Beat> lines_;
    std::deque<AxiWrite> aw_queue_;
    std::deque<WBeat> w_data_;
    std::deque<AxiWrite> b_queue_;
    std::deque<AxiRead> reads_;
    int b_pick_ = -1;
    int b_hold_ = -1;
    int r_active_ = -1;
    bool r_hold_ = false;
    bool w_open_ = false;
    bool aw_pending_ = false;
    bool ar_pending_ = false;
    uint64_t aw_addr_ = 0;
    uint64_t ar_addr_ = 0;
    long aw_since_ = -1;
    long ar_since_ = -1;
    long ready_errors_ = 0;
    long protocol_errors_ = 0;
};

}  // namespace tkd
