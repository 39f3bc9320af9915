#include <chrono>
#include <cstdarg>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <memory>

#include "tkd_block_model.h"
#include "top_lanes.h"
#include "top_lock.h"

using namespace tkd;

namespace {

constexpr uint64_t kRingBase = 0x80F0000000ull;
constexpr uint64_t kBufferBase = 0x8100000000ull;
constexpr uint32_t kBufferLength = 1024;

// rate tolerance of the interface page for a rate reported as known
constexpr double kRateTolerance = 2.5e-4;

bool expect(TopBench& bench, bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));

bool expect(TopBench& bench, bool condition, const char* format, ...) {
    bench.result.count_check();
    if (condition) return true;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    bench.result.fail("%s", text);
    return false;
}

void program_psd(TopBench& bench, const tkd_block::GlobalSettings& settings) {
    bench.program(0x044, settings.psd.on | (settings.psd.off << 16));
    bench.program(0x048, settings.psd.dip | (settings.psd.min_width << 16));
    bench.program(0x040, 0x1 | (settings.psd_fcode << 4));
}

// the next published table, read over the register port and compared with the tkd_psd model
struct Published {
    unsigned publish = 0;
    unsigned count = 0;
    uint32_t status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
};

bool wait_table(TopBench& bench, const char* name, tkd_block::BlockModel& block, Published& table, long limit) {
    bench.program(0x024, 0x100);
    if (!bench.wait_until([&] { return bench.irq_level; }, limit, "irq after a published table")) return false;
    bench.program(0x024, 0);
    bench.program(0x020, 0x100);
    if (!read_table(bench, table.status, table.floor, table.entries)) return false;
    table.publish = field(table.status, 16, 16);
    table.count = field(table.status, 0, 5);
    std::printf("  table %u: COUNT %u PSD_FLOOR 0x%08x\n", table.publish, table.count, table.floor);
    for (unsigned e = 0; e < table.count && e < table.entries.size(); ++e) {
        std::printf("    entry %u centre %d width %u power 0x%03x flags 0x%08x\n", e, table.entries[e].centre,
                    table.entries[e].width, table.entries[e].power, table.entries[e].flags);
    }
    compare_table(bench, name, block.table(table.publish), table.status, table.floor, table.entries);
    return true;
}

void start_adc(TopBench& bench, Scenario& scenario) {
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
}

// the enable must reach tkd_psd within the first frame, so that the model's frame 0 is the first enabled one
void check_first_frame(TopBench& bench) {
    bench.result.count_check();
    if (bench.adc.beats_since_reset >= 4096) {
        bench.result.fail("PSD_CTRL written at beat %" PRIu64 ", after the first frame", bench.adc.beats_since_reset);
    }
}

// tkd_psd from its reset values: only PSD_CTRL.ENABLE is written (FCODE keeps its reset value 3)
int test_reset_values(TopBench& bench) {
    Scenario scenario = load_scenario(bench, "top_detect_two");
    if (!scenario.loaded) return 1;
    start_adc(bench, scenario);
    bench.program(0x040, 0x31);
    check_first_frame(bench);
    bench.expect_read(0x044, 0x00400080, 0xFFFFFFFF, "PSD_THRESHOLD at its reset value");
    bench.expect_read(0x048, 0x00040040, 0xFFFFFFFF, "PSD_SHAPE at its reset value");

    tkd_block::GlobalSettings settings;
    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    Published table;
    if (!wait_table(bench, "top_detect_two", block, table, 400000)) return 1;
    bench.result.check(field(table.floor, 16, 1) == 1, "PSD_FLOOR.VALID");
    bench.result.count_check();
    if (table.count != scenario.truth.carriers.size()) {
        bench.result.fail("COUNT %u with the reset thresholds, the stream has %zu carriers", table.count,
                          scenario.truth.carriers.size());
    }
    std::vector<int> matched;
    match_carriers(bench, scenario.truth, table.entries, table.count, matched);
    return 0;
}

// one wide carrier must give one entry of its occupied bandwidth at the given fcode, with on 20 dB, off 6 dB
// and dip 8 dB above the floor
int run_wide(TopBench& bench, unsigned fcode) {
    Scenario scenario = load_scenario(bench, "top_detect_wide");
    if (!scenario.loaded) return 1;
    start_adc(bench, scenario);
    tkd_block::GlobalSettings settings;
    settings.psd = {0x1A9, 0x080, 0x0AA, 8};
    settings.psd_fcode = fcode;
    program_psd(bench, settings);
    check_first_frame(bench);

    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);

    // three tables, so that more than one averaging period is looked at
    for (int pass = 0; pass < 3 && bench.alive(); ++pass) {
        Published table;
        if (!wait_table(bench, "top_detect_wide", block, table, 600000)) return 1;
        bench.result.count_check();
        if (table.count != 1) {
            bench.result.fail("table %u, %u frames per period: %u entries for one carrier of %.0f bins", table.publish,
                              2u << fcode, table.count,
                              scenario.truth.carriers[0].symbol_rate * (1 + scenario.truth.carriers[0].rolloff) / kBinHz);
        }
        std::vector<int> matched;
        match_carriers(bench, scenario.truth, table.entries, table.count, matched);
    }
    return 0;
}

int test_wide_4(TopBench& bench) { return run_wide(bench, 1); }
int test_wide_16(TopBench& bench) { return run_wide(bench, 3); }

// a lane in auto mode, its ring, collector and what was seen through the register port
struct AutoLane {
    int lane = 0;
    RingHost* ring = nullptr;
    std::unique_ptr<BurstCollector> collector;
    tkd_block::Tuning tuning;
    uint64_t commit_beats = 0;
    uint64_t capture_beats = 0;
    int last_state = -1;
    std::vector<int> states;
    std::vector<uint32_t> rates;
    uint32_t retries = 0;
    uint32_t events = 0;
    bool running = false;
};

void commit_auto(TopBench& bench, AutoLane& lane) {
    bench.program(lane_addr(lane.lane, 0x00C), (unsigned(lane.lane) * 8) | (4u << 8));
    bench.program(lane_addr(lane.lane, 0x000), 0x3);
    lane.commit_beats = bench.adc.beats_since_reset;
    bench.program(lane_addr(lane.lane, 0x080), 0x1);
}

void poll(TopBench& bench, AutoLane& lane) {
    const unsigned added = lane.ring->give(bench.memory, 8, kBufferBase + (uint64_t(lane.lane) << 24), kBufferLength);
    if (added) bench.program(lane_addr(lane.lane, 0x0D4), added);
    const uint32_t status = bench.read(lane_addr(lane.lane, kStatus));
    const int state = state_of(status);
    if (state == lane.last_state) return;
    const uint32_t rate = bench.read(lane_addr(lane.lane, kRate));
    lane.retries = bench.read(lane_addr(lane.lane, kCntRetry));
    lane.events |= bench.read(lane_addr(lane.lane, kEvent));
    std::printf("  cycle %ld beat %" PRIu64 ": lane %d STATE %d status 0x%08x RATE 0x%08x CNT_RETRY %u\n", bench.cycle,
                bench.adc.beats_since_reset, lane.lane, state, status, rate, lane.retries);
    if (state == kCapture && lane.capture_beats == 0) lane.capture_beats = bench.adc.beats_since_reset;
    if (state == kRun) lane.running = true;
    lane.states.push_back(state);
    lane.rates.push_back(rate);
    lane.last_state = state;
}

// the pages leave RATE and OFFSET of the record of a failure before admission open, so the model's values
// are printed and not compared. The tests check those fields against the carrier instead.
tkd_block::Burst open_fields(tkd_block::Burst want, const Record& seen, int lane) {
    tkd_block::BurstRecord& record = want.record;
    if (record.acquisition && record.error && record.symbol_count == 0 && record.sample_count == 0) {
        std::printf("  lane %d record epoch %u: RATE 0x%08x OFFSET 0x%08x, model 0x%08x 0x%08x (not compared)\n",
                    lane, seen.epoch, seen.rate, seen.offset, record.rate, record.offset);
        record.rate = seen.rate;
        record.offset = seen.offset;
    }
    return want;
}

// two carriers whose spectra overlap, so that tkd_psd reports one band. The lane tuned to it must find no rate,
// back off and retry, with a record of zero symbols for every failed attempt and CNT_RETRY and EVENT.RESTART
int test_merged(TopBench& bench) {
    const auto started = std::chrono::steady_clock::now();
    Scenario scenario = load_scenario(bench, "top_detect_merged");
    if (!scenario.loaded) return 1;
    start_adc(bench, scenario);

    tkd_block::GlobalSettings settings;
    settings.psd = {0x1A9, 0x080, 0x0AA, 8};
    settings.psd_fcode = 3;
    settings.max_burst = 1;
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    program_psd(bench, settings);
    check_first_frame(bench);
    bench.program(0x098, settings.retry_period);
    bench.program(0x090, settings.backoff_base | (settings.backoff_cap << 24));

    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    AutoLane lane;
    lane.lane = 1;
    bench.program(lane_addr(lane.lane, kEventEnable), 0x3FF);
    lane.ring = &enable_ring(bench, lane.lane, kRingBase, 6, 63, kBufferBase + (1ull << 24), kBufferLength);
    lane.collector.reset(new BurstCollector(bench, unsigned(lane.lane), kRingBase, 6));

    Published table;
    if (!wait_table(bench, "top_detect_merged", block, table, 400000)) return 1;

    // one entry spanning both carriers
    const Carrier& low = scenario.truth.carriers.at(0);
    const Carrier& high = scenario.truth.carriers.at(1);
    const double lower = (low.offset_hz - low.symbol_rate * (1 + low.rolloff) / 2) / kBinHz;
    const double upper = (high.offset_hz + high.symbol_rate * (1 + high.rolloff) / 2) / kBinHz;
    const double width = upper - lower;
    bench.result.count_check();
    if (table.count != 1 || std::fabs(table.entries[0].centre - (lower + upper) / 2) > 2 + 0.02 * width ||
        std::fabs(double(table.entries[0].width) - width) > 4 + 0.03 * width) {
        bench.result.fail("%u entries, entry 0 centre %d width %u, the merged band is centre %.1f width %.1f",
                          table.count, table.entries[0].centre, table.entries[0].width, (lower + upper) / 2, width);
        return 1;
    }
    lane.tuning = block.claim(unsigned(lane.lane), table.publish);
    commit_auto(bench, lane);

    // two failed attempts
    long last_change = bench.cycle;
    size_t failures_seen = 0;
    while (bench.alive() && lane.retries < 2) {
        poll(bench, lane);
        if (lane.states.size() != failures_seen) {
            failures_seen = lane.states.size();
            last_change = bench.cycle;
        }
        if (bench.cycle - last_change > 1500000) {
            bench.result.fail("lane %d: no state change for 1,500,000 cycles", lane.lane);
            break;
        }
        if (lane.running) break;
    }
    bench.ticks(20000);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    lane.retries = bench.read(lane_addr(lane.lane, kCntRetry));
    lane.events |= bench.read(lane_addr(lane.lane, kEvent));

    // ANALYSE is left for BACKOFF, never for ADMIT
    unsigned backoffs = 0;
    for (size_t k = 0; k + 1 < lane.states.size(); ++k) {
        if (lane.states[k] != kAnalyse) continue;
        bench.result.count_check();
        if (lane.states[k + 1] != kBackoff) {
            bench.result.fail("lane %d: ANALYSE of the merged band followed by state %d, BACKOFF expected", lane.lane,
                              lane.states[k + 1]);
        }
        backoffs += lane.states[k + 1] == kBackoff;
    }
    expect(bench, !lane.running, "lane %d reached RUN on the merged band", lane.lane);
    expect(bench, backoffs >= 2, "lane %d: %u BACKOFF after ANALYSE, 2 expected", lane.lane, backoffs);
    expect(bench, lane.retries >= 2, "lane %d: CNT_RETRY %u after two failed attempts", lane.lane, lane.retries);
    expect(bench, (lane.events & kEventRestart) != 0, "lane %d: EVENT 0x%03x without RESTART", lane.lane, lane.events);

    // a record of zero symbols for each failed attempt, at the capture start of the attempt
    const auto& seen = lane.collector->bursts;
    std::printf("  %zu records\n", seen.size());
    for (const auto& burst : seen) {
        const Record& r = burst.record;
        std::printf("  record burst %u epoch %u: FIRST_SEQ %u SAMPLE_COUNT %u SYMBOL_COUNT %u RATE 0x%08x OFFSET 0x%08x "
                    "CLASS %u ACQUISITION %d ERROR %d REJECT %d\n", r.burst, r.epoch, r.first_seq, r.sample_count,
                    r.symbol_count, r.rate, r.offset, r.cls, r.acquisition, r.error, r.reject);
        bench.result.count_check();
        if (r.symbol_count != 0 || !r.acquisition || r.reject || r.cls != 0 || !burst.llr_bytes.empty()) {
            bench.result.fail("lane %d record epoch %u: a failure before admission needs zero symbols, ACQUISITION, "
                              "no REJECT, class NONE and no data", lane.lane, r.epoch);
        }
    }
    if (!expect(bench, seen.size() >= 2, "lane %d: %zu records for two failed attempts", lane.lane, seen.size())) {
        return 1;
    }

    // every field against the block model
    const Record& first = seen[0].record;
    const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = true;
    tkd_block::LaneModel& model = block.lane(unsigned(lane.lane));
    model.tune(bank, lane.tuning, t0);
    block.run(end_beat);
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        std::printf("  model attempt epoch %u: capture %u anchor %u status %u rate 0x%08x\n", attempt.epoch,
                    attempt.capture_start, attempt.anchor, attempt.analysis.status, attempt.analysis.rate);
        bench.result.count_check();
        if (attempt.rate_known) bench.result.fail("model: attempt epoch %u finds a rate on the merged band", attempt.epoch);
    }
    const auto& want = model.bursts();
    for (size_t k = 0; k < seen.size() && k < want.size(); ++k) {
        compare_burst(bench, "top_detect_merged", k, open_fields(want[k], seen[k].record, lane.lane), seen[k]);
    }
    bench.result.count_check();
    if (want.size() < seen.size()) bench.result.fail("%zu records, the model has %zu", seen.size(), want.size());
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %ld cycles, %.0f s, %.0f cycles/s\n", bench.cycle, seconds, bench.cycle / seconds);
    return 0;
}

// three carriers at roll-off 0.05 at Es/N0 15, 20 and 25 dB, one lane each: every rate in RATE or in a record
// must be right or absent
int test_rolloff_005(TopBench& bench) {
    const auto started = std::chrono::steady_clock::now();
    Scenario scenario = load_scenario(bench, "top_detect_rolloff005");
    if (!scenario.loaded) return 1;
    start_adc(bench, scenario);

    tkd_block::GlobalSettings settings;
    settings.psd = {0x100, 0x080, 0x0AA, 8};
    settings.psd_fcode = 3;
    settings.max_burst = 1;
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    program_psd(bench, settings);
    check_first_frame(bench);
    bench.program(0x098, settings.retry_period);
    bench.program(0x090, settings.backoff_base | (settings.backoff_cap << 24));
    program_default_tree(bench);
    settings.tree[1] = tkd_cum::default_tree();
    settings.tree_select = 1;
    bench.program(0x0A0, settings.max_burst);

    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    std::vector<AutoLane> lanes(scenario.truth.carriers.size());
    for (size_t k = 0; k < lanes.size(); ++k) {
        AutoLane& lane = lanes[k];
        lane.lane = int(k);
        bench.program(lane_addr(lane.lane, kEventEnable), 0x3FF);
        lane.ring = &enable_ring(bench, lane.lane, kRingBase + 0x10000 * k, 6, 63, kBufferBase + (uint64_t(k) << 24),
                                 kBufferLength);
        lane.collector.reset(new BurstCollector(bench, unsigned(lane.lane), kRingBase + 0x10000 * k, 6));
    }

    Published table;
    if (!wait_table(bench, "top_detect_rolloff005", block, table, 400000)) return 1;
    std::vector<int> matched;
    match_carriers(bench, scenario.truth, table.entries, table.count, matched);
    for (AutoLane& lane : lanes) {
        lane.tuning = block.claim(unsigned(lane.lane), table.publish);
        commit_auto(bench, lane);
    }

    // until every lane runs or has failed three captures
    const long start = bench.cycle;
    while (bench.alive() && bench.cycle - start < 4000000) {
        bool done = true;
        for (AutoLane& lane : lanes) {
            poll(bench, lane);
            done &= lane.running || lane.retries >= 3;
        }
        if (done) break;
    }
    const uint64_t end_beat = bench.adc.beats_since_reset;

    // the carrier of a lane is the truth carrier nearest its claimed centre
    long captures = 0;
    for (AutoLane& lane : lanes) {
        lane.retries = bench.read(lane_addr(lane.lane, kCntRetry));
        const uint32_t status = bench.read(lane_addr(lane.lane, kStatus));
        lane.rates.push_back(bench.read(lane_addr(lane.lane, kRate)));
        const double centre = double(int32_t(lane.tuning.word)) / 4294967296.0 * kFs;
        const Carrier* carrier = nullptr;
        for (const Carrier& c : scenario.truth.carriers) {
            if (!carrier || std::fabs(c.offset_hz - centre) < std::fabs(carrier->offset_hz - centre)) carrier = &c;
        }
        const double want = rate_word(carrier->symbol_rate, lane.tuning.dcode);
        captures += lane.retries + (lane.running ? 1 : 0);
        std::printf("  lane %d: carrier %.1f Msym/s at %.1f MHz, dcode %u, rate word 0x%08x, %u failed captures, %s, "
                    "class %u\n", lane.lane, carrier->symbol_rate / 1e6, carrier->offset_hz / 1e6, lane.tuning.dcode,
                    uint32_t(want), lane.retries, lane.running ? "RUN" : "not running", class_of(status));
        for (uint32_t rate : lane.rates) {
            bench.result.count_check();
            if (rate != 0 && std::fabs(rate - want) > kRateTolerance * want) {
                bench.result.fail("lane %d: RATE register 0x%08x, %.2e off the carrier", lane.lane, rate,
                                  (rate - want) / want);
            }
        }
        for (const auto& burst : lane.collector->bursts) {
            const Record& r = burst.record;
            bench.result.count_check();
            if (r.rate != 0 && std::fabs(r.rate - want) > kRateTolerance * want) {
                bench.result.fail("lane %d record epoch %u burst %u (ACQUISITION %d ERROR %d SYMBOL_COUNT %u): RATE "
                                  "0x%08x, %.2e off the carrier", lane.lane, r.epoch, r.burst, r.acquisition, r.error,
                                  r.symbol_count, r.rate, (r.rate - want) / want);
            }
        }
    }
    std::printf("  %ld captures over %zu lanes\n", captures, lanes.size());
    expect(bench, captures >= long(lanes.size()), "%ld captures", captures);

    // the records against the block model
    for (AutoLane& lane : lanes) {
        const auto& seen = lane.collector->bursts;
        if (seen.empty()) continue;
        const Record& first = seen[0].record;
        const uint64_t t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
        tkd_block::LaneBank bank;
        bank.enable = true;
        bank.automatic = true;
        block.lane(unsigned(lane.lane)).tune(bank, lane.tuning, t0);
    }
    block.run(end_beat);
    for (AutoLane& lane : lanes) {
        const auto& seen = lane.collector->bursts;
        const auto& want = block.lane(unsigned(lane.lane)).bursts();
        for (const tkd_block::Attempt& attempt : block.lane(unsigned(lane.lane)).attempts()) {
            std::printf("  lane %d model attempt epoch %u: status %u rate 0x%08x\n", lane.lane, attempt.epoch,
                        attempt.analysis.status, attempt.analysis.rate);
        }
        size_t next = 0;
        for (size_t k = 0; k < seen.size() && next < want.size(); ++k) {
            const size_t covered = std::max<size_t>(1, seen[k].record.burst_count);
            const tkd_block::Burst expected = merged(want, next, std::min(covered, want.size() - next));
            next += covered;
            compare_burst(bench, "top_detect_rolloff005", k, open_fields(expected, seen[k].record, lane.lane), seen[k]);
        }
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %ld cycles, %.0f s, %.0f cycles/s\n", bench.cycle, seconds, bench.cycle / seconds);
    return 0;
}

const TopTestAdd kResetValues("top_detect_reset_values", test_reset_values, 600000, 10);
const TopTestAdd kWide4("top_detect_wide_4", test_wide_4, 900000, 6);
const TopTestAdd kWide16("top_detect_wide_16", test_wide_16, 1500000, 6);
const TopTestAdd kMerged("top_detect_merged", test_merged, 5000000, 20);
const TopTestAdd kRolloff("top_detect_rolloff005", test_rolloff_005, 5000000, 20);

}  // namespace
