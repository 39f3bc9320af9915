#pragma once

#include <cmath>
#include <cstring>
#include <string>
#include <vector>

#include "tb_top.h"
#include "tkd_regs.h"

namespace tkd {

constexpr int kLanes = 8;
constexpr double kFs = 450e6;
constexpr double kBinHz = kFs / 4096;

inline uint16_t lane_addr(int lane, uint16_t offset) { return uint16_t(TKD_REG_LANE_BASE + lane * TKD_REG_LANE_STRIDE + offset); }

inline uint32_t field(uint32_t value, int lsb, int width) { return (value >> lsb) & ((width >= 32) ? ~0u : ((1u << width) - 1)); }

inline int state_of(uint32_t status) { return int(field(status, 0, 4)); }

struct Background {
    std::vector<uint16_t> reads;
    std::vector<uint16_t> writes;
};

inline void keep_busy(TopBench& bench, const Background& traffic) {
    while (bench.axil.queued() < 2) {
        if (bench.rng() % 2) {
            bench.issue_read(traffic.reads[bench.rng() % traffic.reads.size()]);
        } else {
            bench.issue_write(traffic.writes[bench.rng() % traffic.writes.size()], uint32_t(bench.rng()) & 0xFFF);
        }
    }
}

// lane in fixed mode, its ring enabled separately so that the first fetch comes when wanted
inline void start_fixed_lane(TopBench& bench, int lane) {
    bench.program(lane_addr(lane, 0x004), 0x10000000);
    bench.program(lane_addr(lane, 0x008), 120);
    bench.program(lane_addr(lane, 0x00C), 4u << 8);
    bench.program(lane_addr(lane, 0x000), 0x1);
    bench.program(lane_addr(lane, 0x080), 0x1);
}

inline RingHost& enable_ring(TopBench& bench, int lane, uint64_t ring_base, unsigned log2_size, unsigned descriptors,
                      uint64_t buffers, uint32_t buffer_len, bool write_tail = true) {
    RingHost& ring = bench.add_ring(unsigned(lane), ring_base, log2_size);
    bench.program(lane_addr(lane, 0x0C0), uint32_t(ring_base) & 0xFFFFFFF0);
    bench.program(lane_addr(lane, 0x0C4), uint32_t(ring_base >> 32) & 0xFF);
    bench.program(lane_addr(lane, 0x0C8), log2_size | 0x100);
    ring.give(bench.memory, descriptors, buffers, buffer_len);
    if (write_tail) bench.program(lane_addr(lane, 0x0D0), ring.tail());
    return ring;
}

struct Scenario {
    AdcStream stream;
    Truth truth;
    std::string name;
    bool loaded = false;
};

inline Scenario load_scenario(TopBench& bench, const std::string& name) {
    Scenario scenario;
    scenario.name = name;
    const std::string base = tb_case_dir() + "/" + name;
    scenario.loaded = load_stream(base + ".bin", scenario.stream) && load_truth(base + ".txt", scenario.truth);
    bench.result.count_check();
    if (!scenario.loaded) bench.result.fail("scenario %s not generated", name.c_str());
    return scenario;
}

// on 20 dB, off 6 dB and dip 8 dB above the floor in Q4.6 octaves, 16 frames per period, so that
// the in-band ripple of the averaged spectrum stays well below the dip depth
inline void start_psd(TopBench& bench) {
    bench.program(0x044, 0x008001A9);
    bench.program(0x048, 0x000800AA);
    bench.program(0x040, 0x31);
}

struct Entry {
    int centre;
    unsigned width;
    unsigned power;
    uint32_t flags;
};

// a table is consistent when PUBLISH reads the same before and after the entries
inline bool read_table(TopBench& bench, uint32_t& status, uint32_t& floor, std::vector<Entry>& entries) {
    for (int attempt = 0; attempt < 4 && bench.alive(); ++attempt) {
        const uint32_t before = bench.read(0x050);
        floor = bench.read(0x04C);
        entries.clear();
        for (int e = 0; e < 16; ++e) {
            const uint16_t base = uint16_t(0x400 + 0x10 * e);
            const uint32_t centre = bench.read(base);
            const int signed_centre = int(centre & 0xFFF) - ((centre & 0x800) ? 4096 : 0);
            entries.push_back({signed_centre, bench.read(base + 4), bench.read(base + 8), bench.read(base + 12)});
            if (centre & ~0xFFFu) bench.result.fail("entry %d: DET_CENTRE reserved bits 0x%08x", e, centre);
        }
        status = bench.read(0x050);
        if (field(before, 16, 16) == field(status, 16, 16)) return true;
    }
    bench.result.fail("detection table never read consistently");
    return false;
}

// detection tolerances: centre within 2 + 2% of the width, width within 4 + 3%
inline int match_carriers(TopBench& bench, const Truth& truth, const std::vector<Entry>& entries, unsigned count,
                   std::vector<int>& matched) {
    int found = 0;
    for (const Carrier& carrier : truth.carriers) {
        const double centre = carrier.offset_hz / kBinHz;
        const double width = carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz;
        int hit = -1;
        for (unsigned e = 0; e < count && e < entries.size(); ++e) {
            if (std::fabs(entries[e].centre - centre) <= 2 + 0.02 * width) hit = int(e);
        }
        bench.result.count_check();
        if (hit < 0) {
            bench.result.fail("carrier at %.1f bins, width %.1f: no entry", centre, width);
            matched.push_back(-1);
            continue;
        }
        std::printf("  carrier at %.1f bins width %.1f: entry %d centre %d width %u power 0x%03x\n", centre, width, hit,
                    entries[hit].centre, entries[hit].width, entries[hit].power);
        bench.result.count_check();
        if (std::fabs(double(entries[hit].width) - width) > 4 + 0.03 * width) {
            bench.result.fail("carrier at %.1f bins: width %u, expected %.1f", centre, entries[hit].width, width);
        }
        matched.push_back(hit);
        ++found;
    }
    return found;
}

// decimation code from the claimed width
inline unsigned dcode_for(unsigned width) {
    if (width > 512) return 0;
    unsigned dcode = 0;
    for (unsigned d = 0; d <= 6; ++d) {
        if (width <= (512u >> d)) dcode = d;
    }
    return dcode;
}

// top-level tests register themselves at start-up, each runs in its own process
struct TopTest {
    const char* name;
    int (*body)(TopBench&);
    long watchdog;
    long min_checks;
    uint64_t seed_offset;
};

// stimulus seed offset from the test name, so that it does not depend on link order
inline uint64_t name_seed(const char* name) {
    uint64_t hash = 1469598103934665603ull;
    for (const char* c = name; *c; ++c) hash = (hash ^ uint8_t(*c)) * 1099511628211ull;
    return hash % 1000;
}

inline std::vector<TopTest>& top_tests() {
    static std::vector<TopTest> tests;
    return tests;
}

struct TopTestAdd {
    TopTestAdd(const char* name, int (*body)(TopBench&), long watchdog, long min_checks, long seed_offset = -1) {
        top_tests().push_back({name, body, watchdog, min_checks,
                               seed_offset >= 0 ? uint64_t(seed_offset) : name_seed(name)});
    }
};

}  // namespace tkd
