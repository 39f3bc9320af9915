#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_llr_model.h"
#include "tkd_sch_model.h"
#include "top_lanes.h"
#include "top_model.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// the quality monitor judges a step within two windows of 256 symbols (tkd_llr, Quality monitor)
constexpr double kRequestBound = 512;

// symbols of RUN kept after the last step, for its request, block, decision and some LLRs of the new class
constexpr double kSymbolsAfterStep = 4500;

unsigned class_of_name(const std::string& name) {
    for (unsigned cls = 1; cls < 8; ++cls) {
        if (name == tkd_block::class_name(cls)) return cls;
    }
    return kNoClass;
}

struct StepCase {
    const char* test;
    const char* scenario;
};

// lane samples from a block start to its end boundary (tkd_sch, Blocks, boundaries and commits)
uint32_t block_span(uint32_t rate, unsigned ncode) {
    const uint32_t recip = tkd_sch::recip_of_rate(rate);
    return tkd_sch::block_end(0, ncode, recip);
}

// polls the lane until the ADC has passed the given beat, keeping its ring served
bool stream_to(TopBench& bench, std::vector<ComparedLane*>& lanes, uint64_t beat) {
    while (bench.alive() && bench.adc.beats_since_reset < beat) {
        serve_compared(bench, lanes);
        if (bench.adc.exhausted) {
            bench.result.fail("scenario stream ended at beat %" PRIu64 ", %" PRIu64 " wanted", bench.adc.beats_since_reset, beat);
            return false;
        }
    }
    return bench.alive();
}

// a commit with ENABLE clear while the lane is in RUN: the end boundary closes the open burst and the lane turns off.
// Returns the end boundary from the closing record.
bool disable_in_run(TopBench& bench, std::vector<ComparedLane*>& lanes, ComparedLane& lane, unsigned epoch,
                    uint64_t t0, uint32_t& boundary) {
    const long start = bench.cycle;
    while (bench.alive() && state_of(bench.read(lane_addr(lane.lane, kStatus))) != kRun) {
        serve_compared(bench, lanes);
        if (bench.cycle - start > 400000) {
            bench.result.fail("lane %d not in RUN within 400,000 cycles before the disable", lane.lane);
            return false;
        }
    }
    const size_t records = lane.collector->bursts.size();
    bench.program(lane_addr(lane.lane, kMode), 0x2);
    const uint64_t written = bench.adc.beats_since_reset;
    bench.program(lane_addr(lane.lane, kCtrl), 0x1);
    uint64_t taken = 0;
    while (bench.alive() && bench.cycle - start < 800000) {
        serve_compared(bench, lanes);
        if (!taken && !field(bench.read(lane_addr(lane.lane, kCtrl)), 0, 1)) taken = bench.adc.beats_since_reset;
        if (taken && lane.trace.last() == kOff) break;
    }
    bench.ticks(4000);
    bench.result.check(lane.trace.last() == kOff, "lane OFF after the disable");

    // the closing record is the last of the epoch, and no record of a later epoch is written
    const Record* closing = nullptr;
    for (size_t k = records; k < lane.collector->bursts.size(); ++k) {
        const Record& r = lane.collector->bursts[k].record;
        bench.result.count_check();
        if (r.epoch != epoch) bench.result.fail("record of epoch %u after the disable of epoch %u", r.epoch, epoch);
        if (r.epoch == epoch) closing = &r;
    }
    bench.result.count_check();
    if (!closing) {
        bench.result.fail("lane %d: no record closes the burst open at the disable", lane.lane);
        return false;
    }
    boundary = closing->first_seq + closing->sample_count;
    const uint64_t end_beat = t0 + uint64_t(4u << closing->dcode) * boundary;
    std::printf("  disable written at beat %" PRIu64 ", taken by beat %" PRIu64 ", closing record ends at lane sample %u "
                "(beat %" PRIu64 ")\n", written, taken, boundary, end_beat);

    // b is the writer position plus one when the commit is seen, so it lies between the write and the take
    bench.result.count_check();
    if (end_beat + 1024 < written || end_beat > taken + 1024) {
        bench.result.fail("end boundary at beat %" PRIu64 ", commit written at %" PRIu64 " and taken by %" PRIu64,
                          end_beat, written, taken);
    }
    return true;
}

// the request that follows a step, taken from the records: a burst with RECLASS that ends at a block end e
// has its block start at e - span and, with no maximum burst boundary pending, its request at s - 512
struct StepSeen {
    double step_seq = 0;
    bool requested = false;
    uint32_t request = 0;
    uint32_t block_end = 0;
    unsigned old_class = 0;
    unsigned new_class = 0;
    unsigned next_class = 0;
    bool committed = false;
};

int run_steps(TopBench& bench, const StepCase& test) {
    Scenario scenario = load_scenario(bench, test.scenario);
    if (!scenario.loaded) return 1;
    bench.result.count_check();
    if (scenario.truth.steps.empty() || scenario.truth.carriers.size() != 1) {
        bench.result.fail("%s: one carrier with modulation steps expected", test.scenario);
        return 1;
    }
    const Carrier& carrier = scenario.truth.carriers[0];
    const unsigned first_class = class_of_name(carrier.modulation);
    const std::vector<ModulationStep>& steps = scenario.truth.steps;
    bench.reset();
    bench.adc.stream = &scenario.stream;
    bench.adc.wrap = false;
    bench.adc.valid_probability = 0.95;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};

    // no maximum burst length, so that only block ends cut the monitor windows
    const tkd_block::GlobalSettings settings = compared_settings(0);
    program_settings(bench, settings);
    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);

    ComparedLane lane;
    lane.lane = 0;
    std::vector<ComparedLane*> lanes = {&lane};
    const unsigned publish = next_table(bench, block, test.scenario);
    if (!publish) return 1;
    lane.tuning = block.claim(0, publish);
    bench.result.count_check();
    if (lane.tuning.entry < 0) {
        bench.result.fail("%s: model claims no entry of table %u", test.scenario, publish);
        return 1;
    }
    start_compared_lane(bench, lane);
    bench.result.count_check();
    if (field(bench.read(0x050), 16, 16) != publish) bench.result.fail("%s: a table was published during the claim", test.scenario);

    // first RUN, then the epoch, retry count and lock are held until the disable
    const long start = bench.cycle;
    while (bench.alive() && lane.trace.last() != kRun && bench.cycle - start < 1500000) serve_compared(bench, lanes);
    bench.result.check(lane.trace.last() == kRun, "lane in RUN after the acquisition");
    if (lane.trace.last() != kRun) return 0;
    const uint32_t run_status = lane.trace.status;
    const uint32_t retries = bench.read(lane_addr(0, kCntRetry));
    const unsigned epoch = epoch_of(run_status);
    std::printf("  RUN at cycle %ld beat %" PRIu64 ": class %s, epoch %u, %u retries\n", bench.cycle,
                bench.adc.beats_since_reset, tkd_block::class_name(class_of(run_status)), epoch, retries);
    bench.result.count_check();
    if (class_of(run_status) != first_class) {
        bench.result.fail("%s: class %s after the acquisition, carrier sent as %s", test.scenario,
                          tkd_block::class_name(class_of(run_status)), tkd_block::class_name(first_class));
    }
    bench.result.count_check();
    if (bench.adc.beats_since_reset > steps.front().sample) {
        bench.result.fail("%s: RUN only at beat %" PRIu64 ", after the first step at %.0f", test.scenario,
                          bench.adc.beats_since_reset, steps.front().sample);
    }
    bench.program(lane_addr(0, kEvent), 0x3FF);

    const double beats_per_symbol = kFs / carrier.symbol_rate;
    const uint64_t end_beat = uint64_t(steps.back().sample + kSymbolsAfterStep * beats_per_symbol);
    if (!stream_to(bench, lanes, end_beat)) return 0;
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    const uint32_t event = bench.read(lane_addr(0, kEvent));
    std::printf("  at beat %" PRIu64 ": STATUS 0x%08x EVENT 0x%08x, %zu records\n", bench.adc.beats_since_reset, status,
                event, lane.collector->bursts.size());
    bench.result.count_check();
    if (epoch_of(status) != epoch || bench.read(lane_addr(0, kCntRetry)) != retries || (event & kEventRestart)) {
        bench.result.fail("lane lost lock over the steps: EPOCH %u (was %u), EVENT 0x%03x, CNT_RETRY %u (was %u)",
                          epoch_of(status), epoch, event, bench.read(lane_addr(0, kCntRetry)), retries);
    }
    bench.result.check(field(status, 8, 1) == 1, "STATUS.LOCK at the end of the steps");
    bench.result.check((event & kEventReclass) != 0, "EVENT.RECLASS set over the steps");

    uint32_t boundary = 0;
    const uint64_t t0 = epoch_t0(bench, lane, epoch, lane.commit_beat);
    if (!disable_in_run(bench, lanes, lane, epoch, t0, boundary)) return 0;

    // the model from the same T0, ended at the same boundary
    tkd_block::LaneModel& model = block.lane(0);
    model.tune(lane.bank, lane.tuning, t0);
    const uint32_t decimation = 4u << lane.tuning.dcode;
    block.run(t0 + uint64_t(decimation) * (boundary - 64));
    model.end_at(boundary, false);
    block.run(t0 + uint64_t(decimation) * (boundary + 4096));
    unsigned model_epoch = model.epoch();
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        for (const tkd_demod::Decision& decision : attempt.decisions) {
            std::printf("  model decision epoch %u block %u to %u: %s status %u, C20 %.3f C40 %.3f C42 %.3f\n",
                        attempt.epoch, decision.block_start, decision.block_end,
                        tkd_block::class_name(decision.result.cls), decision.result.status,
                        decision.result.features[0] / 4096.0, decision.result.features[1] / 4096.0,
                        decision.result.features[3] / 4096.0);
        }
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            std::printf("  model request epoch %u at %u reason %u placed %d, block %u to %u\n", attempt.epoch,
                        request.seq, request.reason, request.placed, request.block_start, request.block_end);
        }
        model_epoch = attempt.epoch;
    }
    bench.result.count_check();
    if (model_epoch != epoch) bench.result.fail("model locks in epoch %u, the lane in %u", model_epoch, epoch);
    compare_lane(bench, test.test, lane, 0, model.bursts(), epoch);
    check_sequence(bench, lane);

    // records of the epoch in order, each data burst with the symbols its samples hold at the rate in force
    std::vector<Record> records;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (seen.record.epoch == epoch) records.push_back(seen.record);
    }
    for (const Record& r : records) {
        if (r.acquisition) continue;
        const double symbols = double(r.sample_count) * r.rate / 4294967296.0;
        bench.result.count_check();
        if (std::fabs(symbols - r.symbol_count) > 3 + 5e-4 * symbols) {
            bench.result.fail("burst %u: %u symbols in %u lane samples, %.1f at the rate", r.burst, r.symbol_count,
                              r.sample_count, symbols);
        }
    }

    // each step: the request from the records, its latency in symbol periods, the block end and the new class
    const uint32_t rate = records.empty() ? 0 : records.front().rate;
    const uint32_t span = block_span(rate, 0);
    const double samples_per_symbol = kFs / decimation / carrier.symbol_rate;
    unsigned previous = first_class;
    double worst = 0;
    for (size_t k = 0; k < steps.size(); ++k) {
        const ModulationStep& step = steps[k];
        StepSeen seen;
        seen.step_seq = (step.sample - double(t0)) / decimation;
        seen.new_class = class_of_name(step.modulation);
        const double next_step = k + 1 < steps.size() ? (steps[k + 1].sample - double(t0)) / decimation : 1e18;
        for (size_t r = 0; r < records.size(); ++r) {
            const Record& record = records[r];
            const uint32_t end = record.first_seq + record.sample_count;
            if (!record.reclass || record.acquisition || end < span + 512) continue;
            const uint32_t request = end - span - 512;
            if (double(request) < seen.step_seq) continue;
            if (double(request) >= next_step) break;
            seen.requested = true;
            seen.request = request;
            seen.block_end = end;
            seen.old_class = record.cls;
            if (r + 1 < records.size() && records[r + 1].first_seq == end) {
                seen.next_class = records[r + 1].cls;
                seen.committed = records[r + 1].cls == seen.new_class;
                std::printf("  step %zu: burst %u from the block end has class %s\n", k, records[r + 1].burst,
                            tkd_block::class_name(records[r + 1].cls));
            }
            break;
        }
        // the request read from the records is the one the model raised for the same block
        const char* reason = "none";
        if (seen.requested) {
            bool modelled = false;
            for (const tkd_block::Attempt& attempt : model.attempts()) {
                for (const tkd_demod::ReclassRequest& request : attempt.requests) {
                    if (!request.placed || request.block_end != seen.block_end || request.seq != seen.request) continue;
                    modelled = true;
                    reason = request.reason == tkd_llr::kReasonPoints ? "POINTS" : "ERROR";
                }
            }
            bench.result.count_check();
            if (!modelled) bench.result.fail("step %zu: request at %u has no model request with block end %u", k, seen.request, seen.block_end);
        }
        const double latency = seen.requested ? (seen.request - seen.step_seq) / samples_per_symbol : -1;
        std::printf("  step %zu at symbol %ld (lane sample %.1f) %s to %s: request at lane sample %u (model reason %s), "
                    "latency %.1f symbols against the bound of %.0f, block end %u, committed %s\n",
                    k, step.symbol, seen.step_seq, tkd_block::class_name(previous), step.modulation.c_str(),
                    seen.request, reason, latency, kRequestBound, seen.block_end, seen.committed ? "yes" : "no");
        bench.result.count_check();
        if (!seen.requested) {
            bench.result.fail("step %zu to %s: no reclassification request before the next step", k,
                              step.modulation.c_str());
        } else if (latency > kRequestBound) {
            bench.result.fail("step %zu to %s: request %.1f symbols after the step, bound %.0f", k,
                              step.modulation.c_str(), latency, kRequestBound);
        }
        worst = std::max(worst, latency);
        bench.result.count_check();
        if (seen.requested && seen.old_class != previous) {
            bench.result.fail("step %zu: burst ending at the block has class %s, %s was in force", k,
                              tkd_block::class_name(seen.old_class), tkd_block::class_name(previous));
        }
        bench.result.count_check();
        if (!seen.committed) {
            bench.result.fail("step %zu: the burst after the block end does not have class %s", k,
                              step.modulation.c_str());
        }
        previous = seen.next_class ? seen.next_class : seen.new_class;
    }
    std::printf("  worst request latency %.1f symbols, bound %.0f\n", worst, kRequestBound);
    return 0;
}

// epoch of the lane's last demodulated record
unsigned data_epoch(const ComparedLane& lane) {
    unsigned epoch = 0;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (!seen.record.acquisition) epoch = seen.record.epoch;
    }
    return epoch;
}

// mean magnitude of the non-zero LLRs of the lane's data records from index first to last - 1
double mean_llr(const ComparedLane& lane, size_t first, size_t last) {
    double sum = 0;
    long count = 0;
    for (size_t k = first; k < last && k < lane.collector->bursts.size(); ++k) {
        const std::vector<uint8_t>& bytes = lane.collector->bursts[k].llr_bytes;
        for (size_t llr = 0; llr < bytes.size() / 48 * 64; ++llr) {
            const int value = llr_at(bytes, llr);
            if (value) {
                sum += std::abs(value);
                ++count;
            }
        }
    }
    return count ? sum / count : 0;
}

// the burst boundary after which a commit is taken: the end of a data record just written, with the next
// maximum burst boundary not yet reached by the ADC stream
bool wait_for_fresh_boundary(TrafficRun& run, ComparedLane& lane, uint64_t t0, uint32_t& boundary) {
    const uint32_t length = run.settings.max_burst << 10;
    for (int attempt = 0; attempt < 8 && run.bench.alive(); ++attempt) {
        const size_t seen = lane.collector->bursts.size();
        const long start = run.bench.cycle;
        while (run.bench.alive() && lane.collector->bursts.size() == seen && run.bench.cycle - start < 400000) {
            serve_compared(run.bench, run.all);
        }
        if (lane.collector->bursts.size() == seen) break;
        const Record& r = lane.collector->bursts.back().record;
        boundary = r.first_seq + r.sample_count;
        const uint64_t next = t0 + uint64_t(4u << r.dcode) * (boundary + length - 1);
        if (!r.acquisition && run.bench.adc.beats_since_reset + 512 < next) return true;
    }
    run.bench.result.fail("lane %d: no record written early enough in its next burst", lane.lane);
    return false;
}

// the shadow bank of one lane rewritten and committed while three lanes stream
int test_reprogram_traffic(TopBench& bench) {
    TrafficRun run(bench, "top_reprogram_traffic");
    if (!run.start("top_mod_traffic", 3, 2)) return 1;
    if (!run.stream_records({2, 2, 2}, 2500000)) return 0;
    std::vector<uint32_t> status;
    for (ComparedLane* lane : run.all) {
        run.tuned(lane->lane, data_epoch(*lane));
        status.push_back(bench.read(lane_addr(lane->lane, kStatus)));
    }

    // LLR_SCALE of lane 1 set to zero, a field that keeps timing and carrier lock (Interface, Commits). At these
    // SNRs every LLR sits at the clamp for any gain down to 1/16, so only a zero gain changes the bytes.
    ComparedLane& target = run.lane(1);
    const uint64_t t0 = run.events[1].beat;
    uint32_t boundary = 0;
    if (!wait_for_fresh_boundary(run, target, t0, boundary)) return 0;
    const size_t before = target.collector->bursts.size();
    tkd_block::LaneBank bank = target.bank;
    bank.llr_scale = 0x00;
    bench.program(lane_addr(1, 0x01C), bank.llr_scale);
    bench.program(lane_addr(1, kCtrl), 0x1);
    const uint32_t decimation = 4u << target.tuning.dcode;
    run.events.push_back({ModelEvent::kCommit, 1, t0 + uint64_t(decimation) * (boundary + 256), 0, bank, target.tuning, 0});
    std::printf("  lane 1 commit written at beat %" PRIu64 ", after the boundary at lane sample %u (beat %" PRIu64 ")\n",
                bench.adc.beats_since_reset, boundary, t0 + uint64_t(decimation) * boundary);
    const long written = bench.cycle;
    while (bench.alive() && field(bench.read(lane_addr(1, kCtrl)), 0, 1) && bench.cycle - written < 400000) {
        serve_compared(bench, run.all);
    }
    bench.expect_read(lane_addr(1, kCtrl), 0, 0x1, "CTRL.COMMIT after the take");
    bench.expect_read(lane_addr(1, 0x05C), bank.llr_scale, 0xFF, "active LLR_SCALE after the take");
    const std::vector<size_t> more = {run.lane(0).collector->data_bursts() + 2u, target.collector->data_bursts() + 3u,
                                      run.lane(2).collector->data_bursts() + 2u};
    if (!run.stream_records(more, 2000000)) return 0;
    run.compare(bench.adc.beats_since_reset);
    run.check_epochs(status, -1);
    for (ComparedLane* lane : run.all) check_sequence(bench, *lane);

    // the same lane without the commit: identical up to the boundary after the write, different after it
    size_t switched = before;
    while (switched < target.collector->bursts.size() && target.collector->bursts[switched].record.first_seq <= boundary) {
        ++switched;
    }
    tkd_block::LaneModel unchanged(1, run.settings);
    const tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    unchanged.tune(target.bank, target.tuning, t0);
    unchanged.run(adc, bench.adc.beats_since_reset);
    const unsigned epoch = data_epoch(target);
    std::vector<const tkd_block::Burst*> plain;
    for (const tkd_block::Burst& burst : unchanged.bursts()) {
        if (burst.record.epoch == epoch) plain.push_back(&burst);
    }
    std::vector<const BurstCollector::Seen*> epoch_bursts;
    for (const BurstCollector::Seen& seen : target.collector->bursts) {
        if (seen.record.epoch == epoch) epoch_bursts.push_back(&seen);
    }
    unsigned same_before = 0;
    unsigned differ_after = 0;
    unsigned after = 0;
    size_t before_take = 0;
    for (size_t k = 0; k < epoch_bursts.size() && k < plain.size(); ++k) {
        if (epoch_bursts[k]->record.merged) break;
        const bool same = epoch_bursts[k]->llr_bytes == plain[k]->llr_bytes;
        if (epoch_bursts[k]->record.first_seq <= boundary) {
            ++before_take;
            same_before += same;
        } else {
            ++after;
            differ_after += !same;
        }
    }
    std::printf("  lane 1 mean |LLR| %.2f before the commit and %.2f after the take; against the lane without the commit "
                "%u of %zu bursts before the take equal and %u of %u after it differ\n",
                mean_llr(target, 0, switched), mean_llr(target, switched, target.collector->bursts.size()),
                same_before, before_take, differ_after, after);
    bench.result.count_check();
    if (same_before != before_take || after == 0 || differ_after == 0) {
        bench.result.fail("lane 1 does not switch at the boundary after the commit: %u of %zu bursts before it equal "
                          "the lane without the commit, %u of %u after it differ", same_before, before_take,
                          differ_after, after);
    }
    return 0;
}

const StepCase kUp = {"top_mod_steps_up", "top_mod_steps_up"};
const StepCase kDown = {"top_mod_steps_down", "top_mod_steps_down"};

int test_steps_up(TopBench& bench) { return run_steps(bench, kUp); }
int test_steps_down(TopBench& bench) { return run_steps(bench, kDown); }

const TopTestAdd kStepsUp("top_mod_steps_up", test_steps_up, 2500000, 40);
const TopTestAdd kStepsDown("top_mod_steps_down", test_steps_down, 2500000, 40);
const TopTestAdd kReprogram("top_reprogram_traffic", test_reprogram_traffic, 4000000, 60);

}  // namespace
