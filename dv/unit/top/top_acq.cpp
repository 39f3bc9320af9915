#include <cmath>
#include <cstdio>

#include "top_lanes.h"
#include "top_tests.h"

using namespace tkd;

namespace {

// one auto lane on the only carrier of a scenario, the stream played once without a wrap
struct AutoLane {
    Scenario scenario;
    LaneRun run;
    Acquisition acq;
};

bool start_auto(TopBench& bench, AutoLane& auto_lane, const char* name, unsigned clen, unsigned max_burst) {
    auto_lane.scenario = load_scenario(bench, name);
    if (!auto_lane.scenario.loaded) return false;
    bench.reset();
    bench.adc.stream = &auto_lane.scenario.stream;
    bench.adc.wrap = false;
    bench.adc.valid_probability = 0.97;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    bench.axil.max_delay = 2;

    program_default_tree(bench);
    start_psd(bench);
    bench.program(0x0A0, max_burst);

    LaneSetup& setup = auto_lane.run.setup;
    setup.lane = 0;
    setup.automatic = true;
    setup.clen = clen;
    setup.quota = (2u << clen) + 4;
    setup.descriptors = 0x80F0000000ull;
    setup.buffers = 0x8100000000ull;
    auto_lane.run.ring = &start_lane(bench, setup);
    return true;
}

// OFFSET against the carrier left after tuning to the claimed bin (tkd_cyc, Offset accuracy). With a hint
// the offset comes from a line, and the loosest line figure applies, otherwise the loosest centroid figure.
void check_offset(TopBench& bench, const Acquisition& acq, const Carrier& carrier) {
    if (!acq.run) return;
    const double lane_rate = kFs / (4 << dcode_of(acq.status));
    const double residual = (carrier.offset_hz - acq.claimed_centre * kBinHz) / lane_rate * 4294967296.0;
    const double share = field(acq.status, 12, 2) ? 1.3e-4 : 1.8e-2;
    const double tolerance = share * carrier.symbol_rate / lane_rate * 4294967296.0;
    const double got = double(int32_t(acq.offset));
    std::printf("  OFFSET %.0f, residual after tuning to bin %d is %.0f (tolerance %.0f)\n", got, acq.claimed_centre,
                residual, tolerance);
    bench.result.count_check();
    if (std::fabs(got - residual) > tolerance) bench.result.fail("OFFSET %.0f, expected %.0f", got, residual);
}

void check_first_record(TopBench& bench, const RingHost& ring, const Acquisition& acq) {
    const Record* first = nullptr;
    for (const Record& r : ring.record_log) {
        if (r.epoch == epoch_of(acq.status)) {
            first = &r;
            break;
        }
    }
    bench.result.count_check();
    if (!first) {
        bench.result.fail("no record of epoch %u", epoch_of(acq.status));
        return;
    }
    bench.result.count_check();
    if (!first->acquisition || first->burst != 0) {
        bench.result.fail("first record of the epoch: ACQUISITION %d BURST %u", first->acquisition, first->burst);
    }
    if (acq.retries == 0) {
        bench.result.count_check();
        if (first->first_seq != 0) bench.result.fail("first record FIRST_SEQ %u, expected 0", first->first_seq);
    }
}

int acquisition_corner(TopBench& bench, const char* scenario, double rate_tolerance) {
    AutoLane auto_lane;
    if (!start_auto(bench, auto_lane, scenario, 2, 4)) return 1;
    LaneRun& run = auto_lane.run;
    const Carrier& carrier = auto_lane.scenario.truth.carriers.at(0);
    auto_lane.acq = acquire(bench, {&run}, run, auto_lane.scenario.truth, 700000);
    const Acquisition& acq = auto_lane.acq;

    // rate within the target of tkd_cyc, Rate accuracy (C = 8,192)
    check_run(bench, acq, carrier, kQpsk, rate_tolerance);
    check_offset(bench, acq, carrier);
    bench.result.check(acq.retries == 0, "acquired at the first attempt");

    // two demodulated bursts
    if (acq.run) {
        serve_until(bench, [&] { service(bench, {&run}); }, [&] { return run.ring->records_checked >= 2; },
                    [] { return size_t(0); }, 200000);
    }
    bench.result.check(run.ring->records_checked >= 2, "two demodulated records with their data");
    // Interface, Records, and tkd_sch, Records
    const RecordTally tally = tally_records(bench, *run.ring, acq, kQpsk);
    bench.result.check(tally.acquisition == 1, "one acquisition record in the epoch");
    check_first_record(bench, *run.ring, acq);
    bench.result.check(!bench.adc.exhausted, "scenario stream long enough");

    // the whole-block model comparison takes acq and run.ring->record_log as they stand here
    std::printf("  ring: %ld completions, %ld records, %ld data buffers\n", run.ring->completions, run.ring->records,
                run.ring->data_buffers);
    return 0;
}

// 50 Msym/s at roll-off 0.35 is 614 bins wide, so D clamps at 4 and the lane sees 2.25 samples per symbol
int test_acq_50msym(TopBench& bench) { return acquisition_corner(bench, "top_acq_50msym", 2.5e-4); }

// 22.5 Msym/s at roll-off 0.25 occupies exactly 256 bins, the edge between dcode 0 and 1
int test_acq_decimation_boundary(TopBench& bench) { return acquisition_corner(bench, "top_acq_boundary", 2.5e-4); }

constexpr uint64_t kSteadySymbols = 20000;

// a clean carrier held after the decision: RUN throughout, no RECLASS in any record or event
int steady_carrier(TopBench& bench, const char* scenario) {
    AutoLane auto_lane;
    if (!start_auto(bench, auto_lane, scenario, 0, 8)) return 1;
    LaneRun& run = auto_lane.run;
    const Carrier& carrier = auto_lane.scenario.truth.carriers.at(0);
    auto_lane.acq = acquire(bench, {&run}, run, auto_lane.scenario.truth, 700000);
    const Acquisition& acq = auto_lane.acq;
    check_run(bench, acq, carrier, kQpsk, 0.01);
    if (!acq.run) return 0;

    const std::size_t states_at_run = run.trace.states.size();
    uint64_t symbols = 0;
    auto held = [&] {
        if (epoch_of(run.trace.status) != epoch_of(acq.status)) return true;
        symbols = 0;
        for (const Record& r : run.ring->record_log) {
            if (r.epoch == epoch_of(acq.status) && !r.acquisition) symbols += r.symbol_count;
        }
        return symbols >= kSteadySymbols;
    };
    serve_until(bench, [&] { service(bench, {&run}); }, held, [] { return size_t(0); }, 700000);
    std::printf("  %llu symbols in closed bursts %ld cycles after the decision\n", (unsigned long long)symbols,
                bench.cycle - acq.run_cycle);

    bench.result.count_check();
    if (symbols < kSteadySymbols) bench.result.fail("only %llu symbols recorded after the decision", (unsigned long long)symbols);
    for (std::size_t k = states_at_run; k < run.trace.states.size(); ++k) {
        bench.result.count_check();
        bench.result.fail("lane left RUN for state %d at cycle %ld", run.trace.states[k].first, run.trace.states[k].second);
    }
    const uint32_t status = bench.read(lane_addr(0, kStatus));
    bench.result.count_check();
    if (state_of(status) != kRun || class_of(status) != kQpsk || epoch_of(status) != epoch_of(acq.status)) {
        bench.result.fail("STATUS 0x%08x at the end, RUN with class %u in epoch %u expected", status, kQpsk,
                          epoch_of(acq.status));
    }
    const uint32_t event = bench.read(lane_addr(0, kEvent));
    bench.result.count_check();
    if (event & (kEventReclass | kEventRestart)) bench.result.fail("EVENT 0x%03x has RECLASS or RESTART", event);

    const RecordTally tally = tally_records(bench, *run.ring, acq, kQpsk);
    std::printf("  %ld demodulated records, %ld with RECLASS\n", tally.demodulated, tally.reclass);
    bench.result.count_check();
    if (tally.reclass) bench.result.fail("%ld records with RECLASS set", tally.reclass);
    check_first_record(bench, *run.ring, acq);
    bench.result.check(!bench.adc.exhausted, "scenario stream long enough");
    return 0;
}

int test_steady_41db(TopBench& bench) { return steady_carrier(bench, "top_steady_41db"); }
int test_steady_30db(TopBench& bench) { return steady_carrier(bench, "top_steady_30db"); }

const TopTestAdd kAcq50("top_acq_50msym", test_acq_50msym, 1000000, 20);
const TopTestAdd kAcqBoundary("top_acq_decimation_boundary", test_acq_decimation_boundary, 1000000, 20);
const TopTestAdd kSteady41("top_steady_41db", test_steady_41db, 1500000, 20);
const TopTestAdd kSteady30("top_steady_30db", test_steady_30db, 1500000, 20);

}  // namespace
