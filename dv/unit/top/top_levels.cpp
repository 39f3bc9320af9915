#include <cinttypes>
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <vector>

#include "tkd_block_model.h"
#include "top_model.h"
#include "top_tests.h"

using namespace tkd;

namespace {

constexpr uint16_t kBlock = 0x014;
constexpr uint16_t kGain = 0x018;
constexpr uint64_t kLevelSymbols = 1536;
constexpr uint64_t kLevelBeats = 7500000;

struct LevelLane {
    const char* what;
    size_t carrier;
    uint32_t gain;
    unsigned clen;
    unsigned quota;
    unsigned capture_base;
    unsigned ncode = 0;
};

// The two narrow carriers of top_narrow_classes reach their lanes at D = 256 about 37 dB below the design
// level at unity GAIN, and carrier Q of top_stress_axi reaches its D = 8 lane 8 dB below it. The last two
// lanes take the same carrier at GAIN 4, about 4 dB above the design level, and at GAIN 1/64, about 44 dB
// below it, where tkd_tim takes its largest shift.
const std::vector<LevelLane> kLevelLanes = {
    {"8PSK at D = 256, unity GAIN", 0, 0x100, 2, 10, 0},
    {"16QAM at D = 256, unity GAIN", 1, 0x100, 2, 10, 10},
    {"QPSK at D = 8, unity GAIN", 2, 0x100, 0, 4, 20},
    {"QPSK at D = 8, GAIN 4", 2, 0x400, 0, 4, 24},
    {"QPSK at D = 8, GAIN 1/64", 2, 0x004, 0, 4, 28},
};

tkd_block::LaneBank level_bank(const Carrier& carrier, const LevelLane& plan) {
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = false;
    bank.clen = plan.clen;
    bank.centre = uint32_t(int64_t(std::llround(carrier.offset_hz / kFs * 4294967296.0)));
    bank.bandwidth = unsigned(std::lround(carrier.symbol_rate * (1 + carrier.rolloff) / kBinHz));
    bank.gain = plan.gain;
    bank.ncode = plan.ncode;
    return bank;
}

// fixed lane on the carrier, committed at once
void start_level_lane(TopBench& bench, TrafficRun& run, int index, const LevelLane& plan) {
    const Carrier& carrier = run.scenario.truth.carriers.at(plan.carrier);
    run.lanes.emplace_back(new ComparedLane);
    ComparedLane& lane = *run.lanes.back();
    run.all.push_back(&lane);
    lane.lane = index;
    lane.ring_base = 0x80F0000000ull + 0x100000ull * unsigned(index);
    lane.buffers = 0x8100000000ull + 0x10000000ull * unsigned(index);
    lane.ring = &enable_ring(bench, index, lane.ring_base, 6, 63, lane.buffers, kComparedBufferLength);
    lane.collector.reset(new BurstCollector(bench, unsigned(index), lane.ring_base, 6));
    lane.bank = level_bank(carrier, plan);
    bench.program(lane_addr(index, kEventEnable), 0x3FF);
    bench.program(lane_addr(index, kCentre), lane.bank.centre);
    bench.program(lane_addr(index, kBandwidth), lane.bank.bandwidth);
    bench.program(lane_addr(index, kGain), plan.gain);
    if (plan.ncode) bench.program(lane_addr(index, kBlock), plan.ncode);
    bench.program(lane_addr(index, kRing), plan.capture_base | (plan.quota << 8));
    bench.program(lane_addr(index, kMode), 0x1 | (plan.clen << 4));
    lane.commit_beat = bench.adc.beats_since_reset;
    bench.program(lane_addr(index, kCtrl), 0x1);
    std::printf("  lane %d: %s, %s at %.1f MHz, centre 0x%08x, %u bins, D %u, GAIN 0x%03x, NCODE %u\n", index,
                plan.what, carrier.modulation.c_str(), carrier.offset_hz / 1e6, lane.bank.centre,
                lane.bank.bandwidth, 4u << dcode_for(lane.bank.bandwidth), plan.gain, plan.ncode);
}

using PlanLanes = std::function<void(TrafficRun&, uint32_t, std::vector<LevelLane>&)>;
using CheckLanes = std::function<void(TrafficRun&)>;

// Fixed lanes, each held on its steady carrier after the decision: the class of the carrier, no reclassification
// request, every record and LLR equal to the model. plan may set the lanes from the model before they start.
int run_level_lanes(TopBench& bench, const char* name, const char* scenario_name, std::vector<LevelLane> plans,
                    uint64_t beats, const PlanLanes& plan, const CheckLanes& check) {
    const int kLevelCount = int(plans.size());
    tkd_block::GlobalSettings settings = compared_settings(2);
    // a short settle brings the first data bursts of the D = 256 lanes within the run, as in top_narrow_classes
    settings.settle = 512;

    TrafficRun run(bench, name);
    run.scenario = load_scenario(bench, scenario_name);
    if (!run.scenario.loaded) return 1;
    run.settings = settings;
    program_block(bench, run.scenario, run.settings);
    tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    run.block.reset(new tkd_block::BlockModel(adc, run.settings));
    const uint32_t floor = bench.read(0x04C);
    if (plan) plan(run, floor, plans);
    for (int index = 0; index < kLevelCount; ++index) start_level_lane(bench, run, index, plans[size_t(index)]);

    HeldLanes held(run.all, kLevelSymbols);
    held.run(bench, name, false, 2000000, beats);
    const uint64_t end_beat = bench.adc.beats_since_reset;
    std::printf("  run ended at beat %" PRIu64 "\n", end_beat);

    held.read_registers(bench);
    for (int index = 0; index < kLevelCount; ++index) {
        ComparedLane& lane = run.lane(index);
        bench.result.count_check();
        if (lane.collector->bursts.empty()) {
            bench.result.fail("%s lane %d: no record", name, index);
            return 1;
        }
        lane.tuning = run.block->tune_fixed_lane(lane.bank, true, field(floor, 16, 1), field(floor, 0, 12));
        run.events.push_back({ModelEvent::kTune, index, 0, 0, lane.bank, lane.tuning, lane.commit_beat});
        run.tuned(index, lane.collector->bursts.front().record.epoch);
    }
    const unsigned mismatched = run.compare(end_beat);
    bench.result.count_check();
    if (mismatched) bench.result.fail("%s: %u records differ from the block model", name, mismatched);

    for (int index = 0; index < kLevelCount; ++index) {
        const ComparedLane& lane = run.lane(index);
        const unsigned cls = class_code(run.scenario.truth.carriers.at(plans[size_t(index)].carrier).modulation);
        unsigned requests = 0;
        for (const tkd_block::Attempt& attempt : run.block->lane(unsigned(index)).attempts()) {
            for (const tkd_demod::Decision& decision : attempt.decisions) {
                std::printf("  lane %d model decision at %u: %s, C42 %.3f C63 %.3f\n", index, decision.block_end,
                            tkd_block::class_name(decision.result.cls), decision.result.features[3] / 4096.0,
                            decision.result.features[5] / 4096.0);
            }
            requests += unsigned(attempt.requests.size());
        }
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            const Record& r = seen.record;
            std::printf("  lane %d record: epoch %u burst %u, %u symbols, ACQUISITION %d RECLASS %d ERROR %d, class %s, "
                        "SNR %.2f dB\n", index, r.epoch, r.burst, r.symbol_count, r.acquisition, r.reclass, r.error,
                        tkd_block::class_name(r.cls), r.snr / 256.0);
        }
        std::printf("  lane %d: model with %u reclassification requests, %llu symbols after the decision, STATUS "
                    "0x%08x EVENT 0x%03x at the end\n", index, requests,
                    (unsigned long long)held.symbols(size_t(index)), held.status[size_t(index)],
                    held.event[size_t(index)]);

        // held in RUN with the class of its carrier and no request
        held.check_held(bench, name, size_t(index), cls, true);
    }
    if (check) check(run);
    return 0;
}

// fixed lanes far below, below and above the design level
int test_lane_levels(TopBench& bench) {
    return run_level_lanes(bench, "top_lane_levels", "top_lane_levels", kLevelLanes, kLevelBeats, nullptr, nullptr);
}

const TopTestAdd kLaneLevels("top_lane_levels", test_lane_levels, 8000000, 40);

// S of tkd_tim in the lane's first epoch, 0 until its level has been measured
uint64_t model_level(const tkd_block::LaneModel& lane) {
    const tkd_demod::LaneDemod* demod = lane.demod();
    if (!demod) return 0;
    const tkd_tim::Lane& timing = demod->timing().lane(lane.lane());
    return timing.filtered >= tkd_tim::kLevelTo ? timing.level : 0;
}

// S of every planned lane on a model of its own, each lane tuned at beat t0
std::vector<uint64_t> planned_levels(const TrafficRun& run, const std::vector<LevelLane>& plans, uint32_t floor,
                                     uint64_t t0) {
    tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, run.settings);
    for (size_t index = 0; index < plans.size(); ++index) {
        const tkd_block::LaneBank bank = level_bank(run.scenario.truth.carriers.at(plans[index].carrier), plans[index]);
        const tkd_block::Tuning tuning = block.tune_fixed_lane(bank, true, field(floor, 16, 1), field(floor, 0, 12));
        block.lane(unsigned(index)).tune(bank, tuning, t0);
    }
    std::vector<uint64_t> levels(plans.size(), 0);
    for (uint64_t end = t0 + 4096; end < t0 + 400000; end += 4096) {
        block.run(end);
        bool measured = true;
        for (size_t index = 0; index < plans.size(); ++index) {
            levels[index] = model_level(block.lane(unsigned(index)));
            measured &= levels[index] != 0;
        }
        if (measured) break;
    }
    return levels;
}

// a 64QAM and a 16QAM lane at each edge of the level band of tkd_tim. S just below 2^25 gives the shift that
// puts the lane at the top of the band, S just above 2^25 leaves it at the bottom.
constexpr uint64_t kBandEdge = uint64_t(1) << 25;
constexpr uint64_t kBandBeats = 780000;
// T0 of these lanes came 8,034 to 8,066 beats after the end of table 1 at SEED=1
constexpr uint64_t kBandTuneLead = 8050;
const double kBandTarget[2] = {0.96, 1.04};
const double kBandLow[2] = {0.95, 1.03};
const double kBandHigh[2] = {0.97, 1.05};

// The GAIN of each lane is found on a model of the lane tuned near the T0 of the run, raised or lowered by one
// LSB until S lies in its window. S moves by a few percent with T0, so the S of the run is checked after it.
void plan_band(TrafficRun& run, uint32_t floor, std::vector<LevelLane>& plans) {
    const uint64_t t0 = run.block->period_end(1) + kBandTuneLead;
    std::printf("  table 1 ends at beat %" PRIu64 "\n", run.block->period_end(1));
    std::vector<uint64_t> levels = planned_levels(run, plans, floor, t0);
    for (size_t index = 0; index < plans.size(); ++index) {
        if (levels[index] == 0) continue;
        const double target = kBandTarget[index % 2] * double(kBandEdge);
        const double gain = double(plans[index].gain) * std::sqrt(target / double(levels[index]));
        plans[index].gain = uint32_t(std::max(1L, std::min(0xFFFFL, std::lround(gain))));
    }
    for (int round = 0; round < 6; ++round) {
        levels = planned_levels(run, plans, floor, t0);
        bool settled = true;
        for (size_t index = 0; index < plans.size(); ++index) {
            const double level = double(levels[index]) / double(kBandEdge);
            if (level < kBandLow[index % 2]) {
                ++plans[index].gain;
                settled = false;
            } else if (level >= kBandHigh[index % 2]) {
                --plans[index].gain;
                settled = false;
            }
        }
        if (settled) break;
    }
    for (size_t index = 0; index < plans.size(); ++index) {
        std::printf("  lane %zu planned: GAIN 0x%03x, S %.4f x 2^25 on the model tuned at beat %" PRIu64 "\n", index,
                    plans[index].gain, double(levels[index]) / double(kBandEdge), t0);
    }
}

// the lanes of the run at their edges: S of the decided epoch on its side of 2^25 and within 8% of it
void check_band(TopBench& bench, const char* name, TrafficRun& run) {
    for (size_t index = 0; index < run.lanes.size(); ++index) {
        const tkd_block::LaneModel& lane = run.block->lane(unsigned(index));
        const uint64_t level = model_level(lane);
        const tkd_demod::LaneDemod* demod = lane.demod();
        const int shift = demod ? demod->timing().lane(unsigned(index)).shift : 99;
        const double ratio = double(level) / double(kBandEdge);
        const bool top = index % 2 == 0;
        std::printf("  lane %zu run: S %.4f x 2^25, shift %d, %s of the band, T0 %" PRIu64 "\n", index, ratio, shift,
                    top ? "top" : "bottom", lane.t0());
        bench.result.count_check();
        if (top ? !(ratio >= 0.92 && ratio < 1.0) : !(ratio >= 1.0 && ratio < 1.08)) {
            bench.result.fail("%s lane %zu: the aimed level is not reached, S %.4f x 2^25", name, index, ratio);
        }
    }
}

// 64QAM and 16QAM lanes at D = 8 at the top and the bottom of the level band, acquired and decided right
int run_level_band(TopBench& bench, const char* name, unsigned ncode) {
    std::vector<LevelLane> plans = {
        {"64QAM, top of the band", 0, 0x100, 1, 6, 0, ncode},
        {"64QAM, bottom of the band", 0, 0x100, 1, 6, 6, ncode},
        {"16QAM, top of the band", 1, 0x100, 1, 6, 12, ncode},
        {"16QAM, bottom of the band", 1, 0x100, 1, 6, 18, ncode},
    };
    return run_level_lanes(
        bench, name, "top_level_band", plans, kBandBeats,
        [](TrafficRun& run, uint32_t floor, std::vector<LevelLane>& lanes) { plan_band(run, floor, lanes); },
        [&bench, name](TrafficRun& run) { check_band(bench, name, run); });
}

int test_level_band_ncode2(TopBench& bench) { return run_level_band(bench, "top_level_band_ncode2", 2); }
int test_level_band_ncode3(TopBench& bench) { return run_level_band(bench, "top_level_band_ncode3", 3); }

const TopTestAdd kLevelBandNcode2("top_level_band_ncode2", test_level_band_ncode2, 1500000, 40);
const TopTestAdd kLevelBandNcode3("top_level_band_ncode3", test_level_band_ncode3, 1500000, 40);

}  // namespace
