#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "top_lanes.h"
#include "top_regs.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// reset values, identification and the access rules of every register
int test_reg_access(TopBench& bench) {
    bench.reset();
    check_reset_values(bench);

    for (int node = 0; node < 64; ++node) bench.expect_read(uint16_t(0x200 + 4 * node), kTreeNodeReset, 0xFFFFFFFF, "TREE_NODE");
    for (int entry = 0; entry < 16; ++entry) {
        for (int word = 0; word < 4; ++word) bench.expect_read(uint16_t(0x400 + 0x10 * entry + 4 * word), 0, 0xFFFFFFFF, "DET entry");
    }

    // unmapped offsets and pages answer SLVERR, reads return zero
    std::vector<uint16_t> unmapped = {0x00C, 0x018, 0x028, 0x054, 0x07C, 0x0AC, 0x0C4, 0x100, 0x1FC, 0x300, 0x500, 0xFFC};
    for (uint16_t offset : {0x02C, 0x03C, 0x06C, 0x07C, 0x09C, 0x0B8, 0x0BC, 0x0D8, 0x100, 0xFFC}) {
        unmapped.push_back(lane_addr(int(bench.rng() % kLanes), uint16_t(offset)));
    }
    for (int page = 9; page < 16; ++page) unmapped.push_back(uint16_t(page << 12 | (bench.rng() % 0x400) * 4));
    for (uint16_t addr : unmapped) {
        int resp = 0;
        const uint32_t data = bench.read(addr, &resp);
        bench.result.count_check();
        if (resp != kRespSlvErr || data != 0) bench.result.fail("unmapped read 0x%04x: 0x%08x resp %d", addr, data, resp);
        const int wresp = bench.write(addr, 0xFFFFFFFF);
        bench.result.count_check();
        if (wresp != kRespSlvErr) bench.result.fail("unmapped write 0x%04x: resp %d", addr, wresp);
    }

    // random values into every rw field with random channel delays, read back through the top
    bench.axil.max_delay = 4;
    std::vector<std::pair<uint16_t, uint32_t>> written;
    for (const RegSpec& reg : kGlobalRegs) {
        if (reg.access != kRw) continue;
        const uint32_t value = uint32_t(bench.rng());
        bench.program(reg.offset, value);
        written.push_back({reg.offset, value & reg.writable});
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        for (const RegSpec& reg : kLaneRegs) {
            if (reg.access != kRw) continue;
            uint32_t value = uint32_t(bench.rng());
            // ring stays disabled, log2 size in its legal range
            if (reg.offset == 0x0C8) value = 1 + uint32_t(bench.rng() % 12);
            bench.program(lane_addr(lane, reg.offset), value);
            written.push_back({lane_addr(lane, reg.offset), value & reg.writable});
        }
    }
    for (auto& [addr, value] : written) bench.expect_read(addr, value, 0xFFFFFFFF, "rw readback");
    for (int lane = 0; lane < kLanes; ++lane) {
        for (const RegSpec& reg : kLaneRegs) {
            if (reg.offset <= 0x028) bench.expect_read(lane_addr(lane, reg.offset + 0x40), reg.reset, 0xFFFFFFFF, "active bank");
        }
    }
    bench.axil.max_delay = 0;

    // partial strobes change nothing
    const int strobe_resp = bench.write(0x0A4, 0x1234, 0x3);
    bench.result.count_check();
    if (strobe_resp != kRespSlvErr) bench.result.fail("partial strobe write answered %d", strobe_resp);
    for (auto& [addr, value] : written) {
        if (addr == 0x0A4) bench.expect_read(addr, value, 0xFFFFFFFF, "after partial strobe");
    }

    // read-only and write-only
    bench.program(0x000, 0);
    bench.expect_read(0x000, 0x544B4430, 0xFFFFFFFF, "ID after write");
    bench.program(0x008, 0);
    bench.expect_read(0x008, 0x20104008, 0xFFFFFFFF, "CONFIG after write");
    bench.program(lane_addr(3, 0x0D4), 1);
    bench.expect_read(lane_addr(3, 0x0D4), 0, 0xFFFFFFFF, "RING_DOORBELL");

    // bank 0 is selected after reset, so busy and refused, bank 1 is free
    const int busy_resp = bench.write(0x200 + 4 * 5, 0x12345678);
    bench.result.count_check();
    if (busy_resp != kRespSlvErr) bench.result.fail("node write to busy bank 0 answered %d", busy_resp);
    bench.expect_read(0x200 + 4 * 5, kTreeNodeReset, 0xFFFFFFFF, "busy node");
    bench.program(0x280 + 4 * 7, 0x9A512345);
    bench.expect_read(0x280 + 4 * 7, 0x9A512345, 0xFFFFFFFF, "bank 1 node");

    // time counts valid beats from cycle 0
    bench.adc.valid_probability = 0.7;
    bench.adc.running = true;
    bench.ticks(1000 + long(bench.rng() % 100));
    bench.adc.running = false;
    bench.ticks(16);
    bench.expect_read(0x010, uint32_t(bench.adc.beats_since_reset), 0xFFFFFFFF, "TIME_LO");
    bench.expect_read(0x014, 0, 0xFFFFFFFF, "TIME_HI");
    bench.result.check(!bench.irq_level && bench.irq_edges.empty(), "irq stays low");
    return 0;
}

// reset in mid traffic, then accesses presented from cycle 0
int test_global_reset(TopBench& bench) {
    bench.reset();
    bench.adc.valid_probability = 0.8;
    bench.adc.running = true;
    bench.memory.knobs = {0.6, 0.6, 0.5, 0.7, 6, 6};

    bench.program(0x040, 0x01);
    bench.program(0x024, 0x1FF);
    bench.program(0x0A4, 0x0777);
    bench.program(lane_addr(5, 0x018), 0x0333);
    bench.program(lane_addr(0, 0x098), 0x3FF);
    start_fixed_lane(bench, 0);

    Background traffic;
    traffic.reads = {0x000, 0x010, 0x020, 0x050, lane_addr(0, 0x084), lane_addr(0, 0x0CC), lane_addr(2, 0x000)};
    traffic.writes = {0x0A4, 0x09C, lane_addr(5, 0x018), lane_addr(6, 0x01C)};
    bench.axil.max_delay = 3;
    const long busy_until = bench.cycle + 3000 + long(bench.rng() % 2000);
    while (bench.alive() && bench.cycle < busy_until) {
        keep_busy(bench, traffic);
        bench.tick();
    }

    // reset while a descriptor fetch and register accesses are in flight
    RingHost& ring = enable_ring(bench, 0, 0x0012340000ull, 4, 8, 0x0012400000ull, 1024, false);
    bench.issue_write(lane_addr(0, 0x0D0), ring.tail());
    const long start = bench.cycle;
    while (bench.alive() && bench.memory.reads_outstanding() == 0 && bench.cycle - start < 20000) {
        keep_busy(bench, traffic);
        bench.tick();
    }
    bench.result.check(bench.memory.reads_outstanding() > 0, "descriptor fetch in flight at the reset");
    while (bench.alive() && bench.axil.queued() == 0) {
        keep_busy(bench, traffic);
        bench.tick();
    }
    const std::size_t reads_before = bench.memory.read_log.size();
    const std::size_t writes_before = bench.memory.write_log.size();
    std::printf("  reset at cycle %ld, %d reads and %d writes outstanding on the master, %zu register accesses queued\n",
                bench.cycle, bench.memory.reads_outstanding(), bench.memory.writes_outstanding(), bench.axil.queued());

    bench.assert_reset();
    bench.rings.clear();
    bench.axil.max_delay = 0;
    bench.ticks(3 + long(bench.rng() % 5));
    bench.release_reset();
    while (bench.alive() && bench.since_reset() < 0) bench.tick();

    // cycle 0: present a read of a changed register and a write, both must be taken in cycle 1
    const long read_tag = bench.issue_read(0x0A4);
    const long write_tag = bench.issue_write(0x024, 0x100);
    AxilDone read_done;
    AxilDone write_done;
    bench.wait(read_tag, &read_done, 20);
    bench.wait(write_tag, &write_done, 20);
    bench.result.count_check();
    if (read_done.accept_cycle - bench.cycle0 != 1) {
        bench.result.fail("read address taken in cycle %ld after reset, expected 1", read_done.accept_cycle - bench.cycle0);
    }
    bench.result.count_check();
    if (write_done.accept_cycle - bench.cycle0 != 1) {
        bench.result.fail("write taken in cycle %ld after reset, expected 1", write_done.accept_cycle - bench.cycle0);
    }
    bench.result.count_check();
    if (read_done.resp != kRespOkay || read_done.data != 3072) {
        bench.result.fail("SCH_SETTLE read in cycle 1: 0x%08x resp %d, expected the reset value 3072", read_done.data,
                          read_done.resp);
    }
    bench.result.check(write_done.resp == kRespOkay, "write in cycle 1 answered OKAY");

    // beats from cycle 0 on are counted
    bench.ticks(200 + long(bench.rng() % 50));
    bench.adc.running = false;
    bench.ticks(16);
    bench.expect_read(0x010, uint32_t(bench.adc.beats_since_reset), 0xFFFFFFFF, "TIME_LO after reset");
    bench.expect_read(0x014, 0, 0xFFFFFFFF, "TIME_HI after reset");
    bench.expect_read(0x024, 0x100, 0xFFFFFFFF, "INT_ENABLE written in cycle 1");

    for (const RegSpec& reg : kGlobalRegs) {
        if (reg.offset != 0x010 && reg.offset != 0x024) bench.expect_read(reg.offset, reg.reset, 0xFFFFFFFF, reg.name);
    }
    for (int lane : {0, 5, 6}) {
        for (const RegSpec& reg : lane_map()) bench.expect_read(lane_addr(lane, reg.offset), reg.reset, 0xFFFFFFFF, reg.name);
    }

    // the master stays quiet until a ring is enabled again
    bench.ticks(2000);
    bench.result.check(bench.memory.read_log.size() == reads_before && bench.memory.write_log.size() == writes_before,
                       "no axi master transaction after reset");
    bool irq_after = false;
    for (const IrqEdge& edge : bench.irq_edges) irq_after |= edge.cycle >= bench.cycle0 && edge.level;
    bench.result.check(!irq_after, "irq low after reset");
    return 0;
}

// soft reset of an idle lane, then the first accesses after CTRL.RESET reads 0
int test_lane_reset_idle(TopBench& bench) {
    const int lane = 2;
    bench.reset();
    bench.adc.valid_probability = 0.9;
    bench.adc.running = true;

    bench.program(lane_addr(lane, 0x098), 0x3FF);
    bench.program(0x024, 1u << lane);
    bench.program(lane_addr(lane, 0x0C0), 0x00ABC000);
    bench.program(lane_addr(lane, 0x0C4), 0x12);
    bench.program(lane_addr(lane, 0x0C8), 6);
    bench.program(lane_addr(lane, 0x0D0), 9);

    // an accepted commit that leaves the lane off changes the active bank
    bench.program(lane_addr(lane, 0x018), 0x0180);
    bench.program(lane_addr(lane, 0x01C), 0x21);
    bench.program(lane_addr(lane, 0x010), 0x0302);
    bench.program(lane_addr(lane, 0x080), 0x1);
    bench.ticks(4);
    bench.expect_read(lane_addr(lane, 0x058), 0x0180, 0xFFFFFFFF, "active GAIN after commit");
    bench.expect_read(lane_addr(lane, 0x050), 0x0302, 0xFFFFFFFF, "active WEIGHT after commit");
    bench.expect_read(lane_addr(lane, 0x080), 0, 0x1, "CTRL.COMMIT after take");

    // a refused commit sets REFUSE and EVENT.REFUSED, which raise irq
    bench.program(lane_addr(lane, 0x008), 100);
    bench.program(lane_addr(lane, 0x00C), 0);
    bench.program(lane_addr(lane, 0x000), 0x1);
    bench.program(lane_addr(lane, 0x080), 0x1);
    bench.ticks(4);
    bench.expect_read(lane_addr(lane, 0x084), 1u << 16, 0x000F0000, "STATUS.REFUSE QUOTA");
    bench.expect_read(lane_addr(lane, 0x094), 1u << 3, 0x3FF, "EVENT.REFUSED");
    bench.expect_read(0x020, 1u << lane, 0x1FF, "INT_STATUS lane bit");
    bench.result.check(bench.irq_level, "irq high with EVENT.REFUSED enabled");
    const uint32_t epoch_before = field(bench.read(lane_addr(lane, 0x084)), 24, 4);

    // soft reset and poll until CTRL.RESET reads 0
    bench.program(lane_addr(lane, 0x080), 0x2);
    const long reset_write = bench.cycle;
    bool reset_seen = false;
    bool left = false;
    while (bench.alive() && bench.cycle - reset_write < 5000) {
        const uint32_t ctrl = bench.read(lane_addr(lane, 0x080));
        if (field(ctrl, 1, 1)) {
            reset_seen = true;
        } else {
            left = true;
            break;
        }
    }
    bench.result.check(left, "CTRL.RESET back to 0 within 5000 cycles");
    std::printf("  lane reset left %ld cycles after the write, CTRL.RESET seen high: %d\n", bench.cycle - reset_write,
                reset_seen);

    // the first reads after the reset show the reset values, epoch advanced by one
    const uint32_t status = bench.read(lane_addr(lane, 0x084));
    bench.result.count_check();
    if ((status & ~0x0F000000u) != 0) bench.result.fail("STATUS after lane reset 0x%08x, expected 0 but EPOCH", status);
    bench.result.count_check();
    if (field(status, 24, 4) != ((epoch_before + 1) & 0xF)) {
        bench.result.fail("EPOCH %u after lane reset, %u before", field(status, 24, 4), epoch_before);
    }
    bench.expect_read(lane_addr(lane, 0x094), 0, 0xFFFFFFFF, "EVENT after lane reset");
    for (const RegSpec& reg : kLaneRegs) {
        if (reg.offset <= 0x028) bench.expect_read(lane_addr(lane, reg.offset + 0x40), reg.reset, 0xFFFFFFFF, "active bank");
        if (reg.offset >= 0x0A0 && reg.offset <= 0x0B0) bench.expect_read(lane_addr(lane, reg.offset), 0, 0xFFFFFFFF, reg.name);
    }
    bench.expect_read(lane_addr(lane, 0x080), 0, 0xFFFFFFFF, "CTRL after lane reset");
    bench.expect_read(lane_addr(lane, 0x0CC), 0, 0xFFFFFFFF, "RING_HEAD after lane reset");

    // kept: shadow bank, EVENT_ENABLE, ring registers
    bench.expect_read(lane_addr(lane, 0x018), 0x0180, 0xFFFFFFFF, "shadow GAIN kept");
    bench.expect_read(lane_addr(lane, 0x000), 0x1, 0xFFFFFFFF, "shadow MODE kept");
    bench.expect_read(lane_addr(lane, 0x098), 0x3FF, 0xFFFFFFFF, "EVENT_ENABLE kept");
    bench.expect_read(lane_addr(lane, 0x0C0), 0x00ABC000, 0xFFFFFFFF, "RING_BASE_LO kept");
    bench.expect_read(lane_addr(lane, 0x0C4), 0x12, 0xFFFFFFFF, "RING_BASE_HI kept");
    bench.expect_read(lane_addr(lane, 0x0C8), 6, 0xFFFFFFFF, "RING_CTRL kept");
    bench.expect_read(lane_addr(lane, 0x0D0), 9, 0xFFFFFFFF, "RING_TAIL kept");
    bench.expect_read(0x020, 0, 0x0FF, "INT_STATUS lane bits after lane reset");
    bench.ticks(2);
    bench.result.check(!bench.irq_level, "irq low after lane reset");

    // out of reset a commit is checked by the ordinary rules, not refused with RESET
    bench.program(lane_addr(lane, 0x080), 0x1);
    bench.ticks(4);
    bench.expect_read(lane_addr(lane, 0x084), 1u << 16, 0x000F0000, "REFUSE QUOTA, not RESET, after lane reset");
    bench.program(lane_addr(lane, 0x094), 0x3FF);
    bench.program(lane_addr(lane, 0x000), 0x0);
    bench.program(lane_addr(lane, 0x018), 0x0200);
    bench.program(lane_addr(lane, 0x080), 0x1);
    bench.ticks(4);
    bench.expect_read(lane_addr(lane, 0x058), 0x0200, 0xFFFFFFFF, "active GAIN after commit");
    bench.expect_read(lane_addr(lane, 0x080), 0, 0x1, "CTRL.COMMIT after take");
    bench.expect_read(lane_addr(lane, 0x094), 0, 0x008, "no EVENT.REFUSED after accepted commit");
    return 0;
}


int test_psd_detect(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_two_carrier");
    if (!scenario.loaded) return 1;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;

    // the first table comes from the second complete period
    start_psd(bench);
    bench.program(0x024, 0x100);
    if (!bench.wait_until([&] { return bench.irq_level; }, 220000, "irq after a published table")) return 1;
    const long irq_cycle = bench.cycle;
    std::printf("  irq at cycle %ld, %llu beats\n", irq_cycle, (unsigned long long)bench.adc.beats_since_reset);
    bench.expect_read(0x020, 0x100, 0x1FF, "INT_STATUS.PSD");

    uint32_t status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    read_table(bench, status, floor, entries);
    const unsigned count = field(status, 0, 5);
    std::printf("  DET_STATUS 0x%08x PSD_FLOOR 0x%08x\n", status, floor);
    bench.result.check(field(floor, 16, 1) == 1, "PSD_FLOOR.VALID");
    bench.result.check(field(status, 16, 16) >= 1, "PUBLISH counted");
    bench.result.check(field(status, 8, 1) == 0, "no OVERFLOW");
    bench.result.count_check();
    if (count != scenario.truth.carriers.size()) {
        bench.result.fail("COUNT %u, scenario has %zu carriers", count, scenario.truth.carriers.size());
    }
    for (unsigned e = 0; e < 16; ++e) {
        const Entry& entry = entries[e];
        bench.result.count_check();
        if (e < count) {
            if ((entry.flags & 0x73) != 0x1) bench.result.fail("entry %u: DET_FLAGS 0x%08x, expected VALID only", e, entry.flags);
        } else if (entry.centre || entry.width || entry.power || entry.flags) {
            bench.result.fail("entry %u above COUNT not zero", e);
        }
    }
    std::vector<int> matched;
    match_carriers(bench, scenario.truth, entries, count, matched);

    // power ratio of the two carriers within 1 dB, Q6.6 log2 units per frame
    if (matched.size() == 2 && matched[0] >= 0 && matched[1] >= 0) {
        const double want = (scenario.truth.carriers[0].power_db - scenario.truth.carriers[1].power_db) / (10 * std::log10(2.0)) * 64;
        const double got = double(entries[matched[0]].power) - double(entries[matched[1]].power);
        bench.result.count_check();
        if (std::fabs(got - want) > 64 / (10 * std::log10(2.0))) {
            bench.result.fail("power difference %.1f units, expected %.1f", got, want);
        }
    }

    // W1C clears the status and irq follows in the next cycle
    bench.program(0x020, 0x100);
    const long cleared = bench.cycle;
    bench.ticks(2);
    bench.result.count_check();
    if (bench.irq_level) bench.result.fail("irq still high %ld cycles after the W1C", bench.cycle - cleared);
    bench.expect_read(0x020, 0, 0x100, "INT_STATUS.PSD after W1C");
    return 0;
}


int test_one_lane_smoke(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_one_qpsk");
    if (!scenario.loaded) return 1;
    const int lane = 0;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.97;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    bench.axil.max_delay = 2;

    program_default_tree(bench);
    start_psd(bench);
    bench.program(lane_addr(lane, 0x098), 0x3FF);
    bench.program(0x024, 1u << lane);

    // bursts of 1,024 lane samples, so that a lane that stays in RUN closes two records within the run
    bench.program(0x0A0, 1);

    RingHost& ring = enable_ring(bench, lane, 0x80F0000000ull, 5, 31, 0x8100000000ull, 1024);

    bench.program(lane_addr(lane, 0x00C), 4u << 8);
    bench.program(lane_addr(lane, 0x000), 0x3);
    bench.program(lane_addr(lane, 0x080), 0x1);
    const long commit_cycle = bench.cycle;

    // poll STATUS and note every state with its first cycle
    std::vector<std::pair<int, long>> states;
    int last_state = -1;
    long analyse_start = -1;
    long analyse_end = -1;
    int after_analyse = -1;
    uint32_t status = 0;
    uint32_t run_status = 0;
    bool run_seen = false;
    bool claim_checked = false;
    const long limit = 8 * 16384 + 1024;
    while (bench.alive()) {
        // hand completed descriptors back with fresh buffers
        const unsigned added = ring.give(bench.memory, 8, 0x8100000000ull, 1024);
        if (added) bench.program(lane_addr(lane, 0x0D4), added);

        status = bench.read(lane_addr(lane, 0x084));
        const int state = state_of(status);
        if (state != last_state) {
            states.push_back({state, bench.cycle});
            std::printf("  cycle %ld: STATE %d status 0x%08x\n", bench.cycle, state, status);
            if (state == 3) analyse_start = bench.cycle;
            if (last_state == 3) {
                analyse_end = bench.cycle;
                after_analyse = state;
            }
            if (state == kRun && !run_seen) {
                run_seen = true;
                run_status = status;
            }
            last_state = state;
        }
        if (state == 2 && !claim_checked) {
            claim_checked = true;
            uint32_t det_status = 0;
            uint32_t floor = 0;
            std::vector<Entry> entries;
            read_table(bench, det_status, floor, entries);
            int claimed = -1;
            for (unsigned e = 0; e < field(det_status, 0, 5); ++e) {
                if (field(entries[e].flags, 1, 1)) {
                    bench.result.count_check();
                    if (claimed >= 0 || field(entries[e].flags, 4, 3) != unsigned(lane)) {
                        bench.result.fail("entry %u: DET_FLAGS 0x%08x", e, entries[e].flags);
                    }
                    claimed = int(e);
                }
            }
            bench.result.count_check();
            if (claimed < 0) {
                bench.result.fail("no entry claimed by lane %d in CAPTURE", lane);
            } else {
                const unsigned want = dcode_for(entries[claimed].width);
                bench.result.count_check();
                const uint32_t now = bench.read(lane_addr(lane, 0x084));
                if (field(now, 20, 3) != want) {
                    bench.result.fail("DCODE %u for a claimed width of %u bins, expected %u", field(now, 20, 3),
                                      entries[claimed].width, want);
                }
            }
            std::vector<int> matched;
            match_carriers(bench, scenario.truth, entries, field(det_status, 0, 5), matched);
        }
        if (analyse_start >= 0 && analyse_end < 0 && bench.cycle - analyse_start > limit + 4000) {
            bench.result.fail("lane still in ANALYSE %ld cycles after it entered", bench.cycle - analyse_start);
            break;
        }
        // past the analysis, run on to RUN and two demodulated records
        if (analyse_end >= 0 && (bench.cycle - analyse_end > 400000 || (run_seen && ring.records_checked >= 2))) break;
        if (state == 0 && bench.cycle - commit_cycle > 2000) {
            bench.result.fail("lane still OFF 2000 cycles after the commit");
            break;
        }
    }

    bool seen_capture = false;
    bool seen_analyse = false;
    for (auto& [state, when] : states) {
        seen_capture |= state == 2;
        seen_analyse |= state == 3;
    }
    bench.result.check(!states.empty(), "STATUS polled");
    bench.result.check(seen_capture, "lane reached CAPTURE");
    bench.result.check(seen_analyse, "lane reached ANALYSE");
    bench.result.check(analyse_end >= 0, "lane left ANALYSE");
    bench.expect_read(lane_addr(lane, 0x084), 0, 0x000F0000, "no refused commit");
    bench.result.check(after_analyse == kAdmit, "rate known at the first analysis");
    bench.result.check(run_seen, "lane reached RUN");
    bench.result.count_check();
    if (run_seen && (class_of(run_status) != kQpsk || !field(run_status, 8, 1))) {
        bench.result.fail("STATUS 0x%08x in RUN, expected class QPSK (2) with LOCK", run_status);
    }
    bench.result.check(ring.records_checked >= 2, "two demodulated records with their data");

    if (after_analyse >= 4 && after_analyse <= 8) {
        const uint32_t rate = bench.read(lane_addr(lane, 0x088));
        const unsigned dcode = field(bench.read(lane_addr(lane, 0x084)), 20, 3);
        const double want = scenario.truth.carriers[0].symbol_rate / (kFs / (4 << dcode)) * 4294967296.0;
        std::printf("  RATE 0x%08x, expected about 0x%08x at dcode %u\n", rate, uint32_t(want), dcode);
        bench.result.count_check();
        if (std::fabs(rate - want) > 0.01 * want) bench.result.fail("RATE 0x%08x off by more than 1%%", rate);
    } else if (after_analyse == 9) {
        bench.result.count_check();
        if (bench.read(lane_addr(lane, 0x0A8)) == 0) bench.result.fail("BACKOFF without CNT_RETRY");
    }
    // the first burst of a tuning starts at its capture, lane sample 0
    if (!ring.record_log.empty()) {
        bench.result.count_check();
        if (ring.record_log[0].first_seq != 0) bench.result.fail("first record FIRST_SEQ %u, expected 0", ring.record_log[0].first_seq);
    }
    std::printf("  ring: %ld fetches, %ld completions, %ld records (%ld with data checked), %ld data buffers, %ld buffer "
                "writes\n", ring.reads, ring.completions, ring.records, ring.records_checked, ring.data_buffers,
                ring.buffer_writes);
    std::printf("  states:");
    for (auto& [state, when] : states) std::printf(" %d", state);
    std::printf("\n");
    return 0;
}

const TopTestAdd kRegAccess("top_reg_access", test_reg_access, 400000, 900, 0);
const TopTestAdd kGlobalReset("top_global_reset", test_global_reset, 200000, 150, 1);
const TopTestAdd kLaneResetIdle("top_lane_reset_idle", test_lane_reset_idle, 100000, 40, 2);
const TopTestAdd kPsdDetect("top_psd_detect", test_psd_detect, 300000, 30, 3);
const TopTestAdd kOneLaneSmoke("top_one_lane_smoke", test_one_lane_smoke, 900000, 10, 4);

}  // namespace

// +list prints the registered tests, +test=NAME runs one of them
int main(int argc, char** argv) {
    // line buffered, so that the log of a test killed by its time-out still shows how far it got
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    const uint64_t seed = tb_seed(argc, argv);
    std::string only;
    for (int i = 1; i < argc; ++i) {
        if (std::strcmp(argv[i], "+list") == 0) {
            for (const TopTest& test : top_tests()) std::printf("%s\n", test.name);
            return 0;
        }
        if (std::strncmp(argv[i], "+test=", 6) == 0) only = argv[i] + 6;
    }

    int failures = 0;
    bool found = false;
    for (const TopTest& test : top_tests()) {
        if (!only.empty() && only != test.name) continue;
        found = true;
        auto context = std::make_unique<VerilatedContext>();
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
        TbResult result(context.get(), test.name);
        {
            TopBench bench(context.get(), result, seed * 1000 + test.seed_offset, test.watchdog);
            const auto start = std::chrono::steady_clock::now();
            test.body(bench);
            const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
            std::printf("  %ld cycles in %.1f s, %.0f cycles per second\n", bench.cycle, seconds, bench.cycle / seconds);
            result.save_coverage();
        }
        failures += result.finish(test.min_checks);
    }
    if (!found) {
        std::printf("FAIL %s\n", only.c_str());
        return 1;
    }
    return failures ? 1 : 0;
}
