#pragma once

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_cum_model.h"
#include "top_lanes.h"
#include "top_lock.h"
#include "top_tests.h"

namespace tkd {

// settings of a model-compared run, written to the block and handed to the model
inline tkd_block::GlobalSettings compared_settings(uint32_t max_burst, unsigned psd_off = 0x080,
                                                   unsigned psd_min_width = 8) {
    tkd_block::GlobalSettings settings;
    settings.psd = {0x1A9, psd_off, 0x0AA, psd_min_width};
    settings.psd_fcode = 3;
    settings.max_burst = max_burst;

    // a reject retries a few hundred lane samples after its reject index instead of a whole retry period later
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    settings.tree[1] = tkd_cum::default_tree();
    settings.tree_select = 1;
    return settings;
}

// Spectrum first, so that frame 0 is the first enabled frame as the model assumes. Settings left at the
// model's defaults, which are the reset values, are not written.
inline void program_settings(TopBench& bench, const tkd_block::GlobalSettings& settings) {
    const tkd_block::GlobalSettings defaults;
    bench.program(0x044, settings.psd.on | (settings.psd.off << 16));
    bench.program(0x048, settings.psd.dip | (settings.psd.min_width << 16));
    bench.program(0x040, 0x1 | (settings.psd_fcode << 4));
    bench.result.count_check();
    if (bench.adc.beats_since_reset >= 4096) {
        bench.result.fail("PSD_CTRL written at beat %" PRIu64 ", after the first frame", bench.adc.beats_since_reset);
    }
    for (int node = 0; node < tkd_block::kTreeNodes; ++node) {
        bench.program(uint16_t(0x280 + 4 * node), settings.tree[1][node]);
    }
    bench.program(0x0C0, settings.tree_select);
    bench.program(0x0A0, settings.max_burst);
    bench.program(0x098, settings.retry_period);
    bench.program(0x090, settings.backoff_base | (settings.backoff_cap << 24));

    // optional settings
    if (settings.cyc_budget != defaults.cyc_budget) bench.program(0x088, settings.cyc_budget);
    if (settings.cum_budget != defaults.cum_budget) bench.program(0x08C, settings.cum_budget);
    if (settings.anchor_spacing != defaults.anchor_spacing) bench.program(0x094, settings.anchor_spacing);
    if (settings.settle != defaults.settle) bench.program(0x0A4, settings.settle);
    if (settings.cyc_rate_threshold != defaults.cyc_rate_threshold ||
        settings.cyc_hint_threshold != defaults.cyc_hint_threshold) {
        bench.program(0x0A8, (uint32_t(settings.cyc_rate_threshold) & 0xFFFF) |
                                 (uint32_t(settings.cyc_hint_threshold) << 16));
    }
    if (settings.car_loop != defaults.car_loop) bench.program(0x0B0, settings.car_loop);
    if (settings.car_step != defaults.car_step) bench.program(0x0B4, settings.car_step);
    if (settings.llr_monitor != defaults.llr_monitor) bench.program(0x0B8, settings.llr_monitor);
    if (settings.llr_kappa != defaults.llr_kappa) bench.program(0x0BC, settings.llr_kappa);
}

// Block reset, the scenario on the ADC and the global settings written. A rewound run starts the stream and
// the beat count from zero again, as a second run of the same scenario needs.
inline void program_block(TopBench& bench, const Scenario& scenario, const tkd_block::GlobalSettings& settings,
                          double valid_probability = 0.95, bool rewind = false) {
    if (rewind) {
        bench.adc.running = false;
        bench.rings.clear();
    }
    bench.reset();
    bench.adc.stream = &scenario.stream;
    if (rewind) {
        bench.adc.beats_since_reset = 0;
        bench.adc.position = 0;
    }
    bench.adc.valid_probability = valid_probability;
    bench.adc.running = true;
    bench.memory.knobs = {0.7, 0.7, 0.7, 0.8, 8, 8};
    program_settings(bench, settings);
}

// the next published table, read consistently and checked against the model, returns its PUBLISH count
inline unsigned next_table(TopBench& bench, tkd_block::BlockModel& block, const char* scenario) {
    bench.program(0x020, 0x100);
    bench.program(0x024, 0x100);
    if (!bench.wait_until([&] { return bench.irq_level; }, 400000, "irq after a published table")) return 0;
    bench.program(0x024, 0);
    bench.program(0x020, 0x100);
    uint32_t det_status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    if (!read_table(bench, det_status, floor, entries)) return 0;
    const unsigned publish = field(det_status, 16, 16);
    compare_table(bench, scenario, block.table(publish), det_status, floor, entries);
    return publish;
}

// one lane of a model-compared run with its rings and the bursts it wrote
struct ComparedLane {
    int lane = 0;
    uint64_t ring_base = 0;
    uint64_t buffers = 0;
    RingHost* ring = nullptr;
    std::unique_ptr<BurstCollector> collector;
    StateTrace trace;
    tkd_block::LaneBank bank;
    tkd_block::Tuning tuning;
    uint64_t commit_beat = 0;
};

constexpr uint32_t kComparedBufferLength = 1024;

// auto lane with a descriptor ring of 63 buffers and its capture ring at capture_base (4 l by default)
inline void start_compared_lane(TopBench& bench, ComparedLane& lane, unsigned clen = 0, unsigned quota = 4,
                                int capture_base = -1, bool events = true) {
    lane.ring_base = 0x80F0000000ull + 0x100000ull * unsigned(lane.lane);
    lane.buffers = 0x8100000000ull + 0x10000000ull * unsigned(lane.lane);
    lane.ring = &enable_ring(bench, lane.lane, lane.ring_base, 6, 63, lane.buffers, kComparedBufferLength);
    lane.collector.reset(new BurstCollector(bench, unsigned(lane.lane), lane.ring_base, 6));
    lane.bank.enable = true;
    lane.bank.automatic = true;
    lane.bank.clen = clen;
    const unsigned base = capture_base >= 0 ? unsigned(capture_base) : 4u * unsigned(lane.lane);
    if (events) bench.program(lane_addr(lane.lane, kEventEnable), 0x3FF);
    if (lane.bank.ncode) bench.program(lane_addr(lane.lane, kBlock), lane.bank.ncode);
    bench.program(lane_addr(lane.lane, kRing), base | (quota << 8));
    bench.program(lane_addr(lane.lane, kMode), 0x3 | (clen << 4));
    lane.commit_beat = bench.adc.beats_since_reset;
    bench.program(lane_addr(lane.lane, kCtrl), 0x1);
}

inline void serve_compared(TopBench& bench, const std::vector<ComparedLane*>& lanes) {
    for (ComparedLane* lane : lanes) {
        serve_lane(bench, lane->lane, *lane->ring, lane->buffers, kComparedBufferLength, lane->trace);
    }
}

// serves the lanes until done() holds, idle_limit as in run_lanes (0 for no limit)
inline RunEnd run_compared(TopBench& bench, const std::vector<ComparedLane*>& lanes, const char* what,
                           const std::function<bool()>& done, long idle_limit, uint64_t beat_limit = UINT64_MAX) {
    auto records = [&lanes] {
        size_t count = 0;
        for (const ComparedLane* lane : lanes) count += lane->collector->bursts.size();
        return count;
    };
    return run_lanes(bench, what, [&] { serve_compared(bench, lanes); }, done, records, idle_limit, beat_limit);
}

// Lanes held in RUN after their decisions. A lane's held epoch is the first one seen in RUN (16 until then),
// and only the data records of that epoch count towards its symbols.
struct HeldLanes {
    std::vector<ComparedLane*> lanes;
    uint64_t wanted = 0;
    std::vector<unsigned> epochs;
    std::vector<uint32_t> status;
    std::vector<uint32_t> event;

    HeldLanes(const std::vector<ComparedLane*>& held, uint64_t symbols_wanted)
        : lanes(held), wanted(symbols_wanted), epochs(held.size(), 16) {}

    uint64_t symbols(size_t index) const {
        uint64_t total = 0;
        for (const BurstCollector::Seen& seen : lanes[index]->collector->bursts) {
            const Record& r = seen.record;
            if (!r.acquisition && r.epoch == epochs[index]) total += r.symbol_count;
        }
        return total;
    }

    // every lane has the wanted symbols in its held epoch or has left that epoch
    bool done() {
        bool all = true;
        for (size_t index = 0; index < lanes.size(); ++index) {
            const ComparedLane& lane = *lanes[index];
            unsigned& epoch = epochs[index];
            if (epoch == 16 && lane.trace.last() == kRun) epoch = epoch_of(lane.trace.status);
            all &= epoch != 16 && (epoch_of(lane.trace.status) != epoch || symbols(index) >= wanted);
        }
        return all;
    }

    // until done, or also until the ADC stream runs out
    RunEnd run(TopBench& bench, const char* what, bool until_exhausted, long idle_limit,
               uint64_t beat_limit = UINT64_MAX) {
        return run_compared(bench, lanes, what, [&] { return done() || (until_exhausted && bench.adc.exhausted); },
                            idle_limit, beat_limit);
    }

    void read_registers(TopBench& bench) {
        status.clear();
        event.clear();
        for (const ComparedLane* lane : lanes) {
            status.push_back(bench.read(lane_addr(lane->lane, kStatus)));
            event.push_back(bench.read(lane_addr(lane->lane, kEvent)));
        }
    }

    bool check_symbols(TopBench& bench, const char* name, size_t index) const {
        bench.result.count_check();
        if (epochs[index] != 16 && symbols(index) >= wanted) return true;
        bench.result.fail("%s lane %d: %llu symbols in RUN after the decision, %llu wanted", name, lanes[index]->lane,
                          (unsigned long long)symbols(index), (unsigned long long)wanted);
        return false;
    }

    void check_status(TopBench& bench, const char* name, size_t index, unsigned cls) const {
        const uint32_t now = status[index];
        bench.result.count_check();
        if (state_of(now) != kRun || class_of(now) != cls || epoch_of(now) != epochs[index]) {
            bench.result.fail("%s lane %d: STATUS 0x%08x at the end, RUN with class %s in epoch %u expected", name,
                              lanes[index]->lane, now, tkd_block::class_name(cls), epochs[index]);
        }
    }

    // The lane never left RUN once there, kept the class without RECLASS or RESTART, and every data record has
    // the class without REJECT, ERROR or RECLASS. held_only limits the records to the held epoch.
    void check_held(TopBench& bench, const char* name, size_t index, unsigned cls, bool held_only) const {
        const ComparedLane& lane = *lanes[index];
        check_symbols(bench, name, index);
        bool in_run = false;
        for (const auto& entry : lane.trace.states) {
            in_run |= entry.first == kRun;
            bench.result.count_check();
            if (in_run && entry.first != kRun) {
                bench.result.fail("%s lane %d: left RUN for state %d at cycle %ld", name, lane.lane, entry.first,
                                  entry.second);
            }
        }
        check_status(bench, name, index, cls);
        bench.result.count_check();
        if (event[index] & (kEventReclass | kEventRestart)) {
            bench.result.fail("%s lane %d: EVENT 0x%03x has RECLASS or RESTART", name, lane.lane, event[index]);
        }
        unsigned flagged = 0;
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            const Record& r = seen.record;
            if (r.acquisition || (held_only && r.epoch != epochs[index])) continue;
            flagged += r.reclass;
            bench.result.count_check();
            if (r.cls != cls || r.reject || r.error) {
                bench.result.fail("%s lane %d: record burst %u CLASS %u REJECT %d ERROR %d", name, lane.lane, r.burst,
                                  r.cls, r.reject, r.error);
            }
        }
        bench.result.count_check();
        if (flagged) bench.result.fail("%s lane %d: %u data records with RECLASS", name, lane.lane, flagged);
    }
};

// T0 of an epoch from its first record, checked against the commit that tuned it
inline uint64_t epoch_t0(TopBench& bench, const ComparedLane& lane, unsigned epoch, uint64_t not_before) {
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        const Record& r = seen.record;
        if (r.epoch != epoch) continue;
        const uint64_t t0 = r.timestamp - uint64_t(4u << r.dcode) * r.first_seq;
        bench.result.count_check();
        if (t0 < not_before) {
            bench.result.fail("lane %d epoch %u: T0 %" PRIu64 " before the commit at beat %" PRIu64, lane.lane, epoch,
                              t0, not_before);
        }
        return t0;
    }
    bench.result.count_check();
    bench.result.fail("lane %d: no record of epoch %u", lane.lane, epoch);
    return 0;
}

// STATUS.ANALYSIS that the model's outcome of a cyclic job gives
inline unsigned model_analysis(const tkd_block::Analysis& analysis) {
    if (analysis.result.status != tkd_cyc::kOk) return analysis.result.status;
    if (analysis.candidate) return tkd_sch::kAnCandidate;
    return analysis.rate_known ? tkd_sch::kAnConfirmed : tkd_sch::kAnMismatch;
}

// the lane's records from index first on against the model's bursts of the same epochs, in order
inline unsigned compare_lane(TopBench& bench, const char* name, const ComparedLane& lane, size_t first,
                             const std::vector<tkd_block::Burst>& bursts, unsigned epoch) {
    std::vector<tkd_block::Burst> want;
    for (const tkd_block::Burst& burst : bursts) {
        if (burst.record.epoch == epoch) want.push_back(burst);
    }
    size_t next = 0;
    unsigned mismatched = 0;
    size_t compared = 0;
    for (size_t k = first; k < lane.collector->bursts.size(); ++k) {
        const BurstCollector::Seen& seen = lane.collector->bursts[k];
        if (seen.record.epoch != epoch) continue;
        bench.result.count_check();
        if (next >= want.size()) {
            bench.result.fail("%s lane %d: record %zu of epoch %u beyond the %zu bursts of the model", name, lane.lane,
                              k, epoch, want.size());
            ++mismatched;
            break;
        }
        const size_t covered = std::max<size_t>(1, seen.record.burst_count);
        const tkd_block::Burst expected = merged(want, next, std::min(covered, want.size() - next));
        next += covered;
        ++compared;
        mismatched += compare_burst(bench, name, k, expected, seen);
        if (mismatched > 4) break;
    }
    std::printf("  lane %d epoch %u: %zu records compared with the model (%zu model bursts), %u differ\n", lane.lane,
                epoch, compared, want.size(), mismatched);
    return mismatched;
}

// per lane and epoch, FIRST_SEQ and FIRST_SYMBOL chain from record to record and burst numbers follow
inline void check_sequence(TopBench& bench, const ComparedLane& lane, size_t first = 0) {
    std::map<unsigned, const Record*> last;
    std::map<unsigned, unsigned> count;
    std::map<unsigned, uint64_t> samples;
    std::map<unsigned, uint32_t> start;
    unsigned breaks = 0;
    for (size_t k = first; k < lane.collector->bursts.size(); ++k) {
        const Record& r = lane.collector->bursts[k].record;
        auto found = last.find(r.epoch);
        if (found == last.end()) {
            start[r.epoch] = r.first_seq;
        } else {
            const Record& p = *found->second;
            bench.result.count_check();
            if (r.first_seq != p.first_seq + p.sample_count || r.first_symbol != p.first_symbol + p.symbol_count ||
                r.burst != ((p.burst + std::max(1u, p.burst_count)) & 0xFFFF)) {
                ++breaks;
                bench.result.fail("lane %d epoch %u: record at seq %u symbol %u burst %u after %u + %u, %u + %u, "
                                  "burst %u + %u", lane.lane, r.epoch, r.first_seq, r.first_symbol, r.burst,
                                  p.first_seq, p.sample_count, p.first_symbol, p.symbol_count, p.burst, p.burst_count);
            }
        }
        last[r.epoch] = &r;
        ++count[r.epoch];
        samples[r.epoch] += r.sample_count;
    }
    for (auto& [epoch, records] : count) {
        std::printf("  lane %d epoch %u: %u records tile lane samples %u to %" PRIu64 "\n", lane.lane, epoch, records,
                    start[epoch], start[epoch] + samples[epoch]);
    }
    std::printf("  lane %d: %u breaks in the sequence tags\n", lane.lane, breaks);
}

// every epoch the lane wrote against the model's bursts of the same epoch, then the sequence tags; returns the
// records that differ
inline unsigned compare_epochs(TopBench& bench, const char* name, const ComparedLane& lane,
                               const std::vector<tkd_block::Burst>& bursts) {
    std::vector<unsigned> epochs;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        if (std::find(epochs.begin(), epochs.end(), seen.record.epoch) == epochs.end()) epochs.push_back(seen.record.epoch);
    }
    unsigned mismatched = 0;
    for (unsigned epoch : epochs) mismatched += compare_lane(bench, name, lane, 0, bursts, epoch);
    check_sequence(bench, lane);
    return mismatched;
}

// the scenario carrier nearest a tuned NCO word, or nullptr when none lies within half its width and two bins
inline const Carrier* tuned_carrier(const Truth& truth, uint32_t word) {
    const double centre = double(int32_t(word)) / 4294967296.0 * kFs;
    const Carrier* nearest = nullptr;
    for (const Carrier& carrier : truth.carriers) {
        if (!nearest || std::fabs(carrier.offset_hz - centre) < std::fabs(nearest->offset_hz - centre)) nearest = &carrier;
    }
    if (!nearest) return nullptr;
    const double reach = nearest->symbol_rate * (1 + nearest->rolloff) / 2 + 2 * kBinHz;
    return std::fabs(nearest->offset_hz - centre) <= reach ? nearest : nullptr;
}

// A data record must carry the modulation of the carrier the lane is tuned to. A carrier with modulation steps may
// also carry any modulation it sent before the record's last sample, because a reclassification lags its step, and
// once the stream has wrapped every one of its modulations is allowed.
inline bool class_sent(const Truth& truth, const Carrier& carrier, const Record& record, size_t stream_size) {
    const size_t index = size_t(&carrier - truth.carriers.data());
    if (record.cls == class_code(carrier.modulation)) return true;
    const uint64_t end = record.timestamp + uint64_t(4u << record.dcode) * record.sample_count;
    for (const ModulationStep& step : truth.steps) {
        if (step.carrier != index || record.cls != class_code(step.modulation)) continue;
        if (end >= stream_size || step.sample <= double(end)) return true;
    }
    return false;
}

// every data record of a lane from index first on against the scenario, tuning_word giving the word in force at a
// record's timestamp; returns the records of another class
inline unsigned check_truth_classes(TopBench& bench, const char* name, const Scenario& scenario, const ComparedLane& lane,
                                    const std::function<uint32_t(const Record&)>& tuning_word, size_t first = 0) {
    unsigned data = 0;
    unsigned wrong = 0;
    for (size_t k = first; k < lane.collector->bursts.size(); ++k) {
        const Record& r = lane.collector->bursts[k].record;
        if (r.acquisition) continue;
        ++data;
        const Carrier* carrier = tuned_carrier(scenario.truth, tuning_word(r));
        bench.result.count_check();
        if (!carrier) {
            ++wrong;
            bench.result.fail("%s lane %d: data record burst %u of epoch %u, class %s, on no carrier of the scenario",
                              name, lane.lane, r.burst, r.epoch, tkd_block::class_name(r.cls));
        } else if (!class_sent(scenario.truth, *carrier, r, scenario.stream.size())) {
            ++wrong;
            bench.result.fail("%s lane %d: data record burst %u of epoch %u has class %s, the carrier at %.1f MHz is %s",
                              name, lane.lane, r.burst, r.epoch, tkd_block::class_name(r.cls), carrier->offset_hz / 1e6,
                              carrier->modulation.c_str());
        }
    }
    std::printf("  lane %d: %u data records against the scenario's modulation, %u of another class\n", lane.lane, data,
                wrong);
    return wrong;
}

// what the lanes were told, replayed on the model in ADC beat order once the run is over
struct ModelEvent {
    enum Kind { kTune, kCommit, kEnd, kReset } kind = kTune;
    int lane = 0;
    uint64_t beat = 0;
    uint32_t boundary = 0;
    tkd_block::LaneBank bank;
    tkd_block::Tuning tuning;
    uint64_t commit_beat = 0;
};

// several auto lanes on one scenario, each claiming from the same published table
struct TrafficRun {
    TopBench& bench;
    const char* name;
    Scenario scenario;
    tkd_block::GlobalSettings settings;
    std::unique_ptr<tkd_block::BlockModel> block;
    std::vector<std::unique_ptr<ComparedLane>> lanes;
    std::vector<ComparedLane*> all;
    std::vector<ModelEvent> events;
    unsigned publish = 0;
    // BLOCK.NCODE by lane index, 0 for lanes beyond the list
    std::vector<unsigned> ncodes;
    // capture length and ring size of every lane, whose ring starts at quota x lane
    unsigned clen = 0;
    unsigned quota = 4;

    TrafficRun(TopBench& bench, const char* name) : bench(bench), name(name) {}

    ComparedLane& lane(int index) { return *lanes.at(size_t(index)); }

    bool start(const char* scenario_name, int count, uint32_t max_burst) {
        return start(scenario_name, count, compared_settings(max_burst));
    }

    bool start(const char* scenario_name, int count, const tkd_block::GlobalSettings& global) {
        scenario = load_scenario(bench, scenario_name);
        if (!scenario.loaded) return false;
        // a long run sees the stream from its start again, as the model's AdcSource does
        settings = global;
        program_block(bench, scenario, settings);
        tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
        block.reset(new tkd_block::BlockModel(adc, settings));
        publish = next_table(bench, *block, scenario_name);
        if (!publish) return false;
        for (int index = 0; index < count; ++index) {
            lanes.emplace_back(new ComparedLane);
            ComparedLane& added = *lanes.back();
            added.lane = index;
            added.tuning = block->claim(unsigned(index), publish);
            if (size_t(index) < ncodes.size()) added.bank.ncode = ncodes[size_t(index)];
            all.push_back(&added);
        }
        for (auto& added : lanes) {
            start_compared_lane(bench, *added, clen, quota, int(quota) * added->lane);
            events.push_back({ModelEvent::kTune, added->lane, 0, 0, added->bank, added->tuning, added->commit_beat});
        }
        bench.result.count_check();
        if (field(bench.read(0x050), 16, 16) != publish) bench.result.fail("%s: a table was published during the claims", name);
        return true;
    }

    // every lane in RUN with the given number of demodulated records
    bool stream_records(const std::vector<size_t>& records, long limit) {
        const long start = bench.cycle;
        while (bench.alive() && bench.cycle - start < limit) {
            serve_compared(bench, all);
            bool done = true;
            for (size_t k = 0; k < all.size() && k < records.size(); ++k) {
                done &= all[k]->collector->data_bursts() >= records[k];
            }
            if (done) return true;
        }
        bench.result.fail("%s: demodulated records not written within %ld cycles", name, limit);
        for (ComparedLane* lane : all) {
            std::printf("  lane %d: %u data records, STATUS 0x%08x\n", lane->lane, lane->collector->data_bursts(),
                        lane->trace.status);
        }
        return false;
    }

    // T0 of the lane's last tuning, from a record of one of its epochs
    void tuned(int index, unsigned epoch) {
        for (auto event = events.rbegin(); event != events.rend(); ++event) {
            if (event->kind != ModelEvent::kTune || event->lane != index) continue;
            event->beat = epoch_t0(bench, lane(index), epoch, event->commit_beat);
            return;
        }
    }

    // lanes other than skip keep their epoch unless the model restarts them too, after compare
    void check_epochs(const std::vector<uint32_t>& before, int skip) {
        for (auto& other : lanes) {
            if (other->lane == skip) continue;
            const uint32_t now = bench.read(lane_addr(other->lane, kStatus));
            const unsigned was = epoch_of(before.at(size_t(other->lane)));
            const unsigned model = block->lane(unsigned(other->lane)).epoch();
            std::printf("  lane %d: EPOCH %u before and %u after, the model ends in epoch %u\n", other->lane, was,
                        epoch_of(now), model);
            bench.result.count_check();
            if (epoch_of(now) != was && model == was) {
                bench.result.fail("lane %d: EPOCH %u after the action on lane %d, %u before, the model stays in %u",
                                  other->lane, epoch_of(now), skip, was, model);
            }
        }
    }

    // the model replayed and every lane compared per epoch
    unsigned compare(uint64_t end_beat) {
        for (const ModelEvent& event : events) {
            bench.result.count_check();
            if (event.kind == ModelEvent::kTune && !event.beat) {
                bench.result.fail("%s: lane %d tuning without T0", name, event.lane);
                return 1;
            }
        }
        std::vector<ModelEvent> order = events;
        std::stable_sort(order.begin(), order.end(), [](const ModelEvent& a, const ModelEvent& b) { return a.beat < b.beat; });

        std::map<int, std::vector<tkd_block::Burst>> bursts;
        auto keep = [&](int index) {
            const std::vector<tkd_block::Burst>& done = block->lane(unsigned(index)).bursts();
            bursts[index].insert(bursts[index].end(), done.begin(), done.end());
        };
        for (const ModelEvent& event : order) {
            tkd_block::LaneModel& model = block->lane(unsigned(event.lane));
            if (event.kind == ModelEvent::kTune) {
                block->run(event.beat);
                keep(event.lane);
                model.tune(event.bank, event.tuning, event.beat);
            } else if (event.kind == ModelEvent::kCommit) {
                block->run(event.beat);
                model.commit(event.bank);
            } else if (event.kind == ModelEvent::kEnd) {
                block->run(event.beat);
                model.end_at(event.boundary, false);
            } else {
                block->run(event.beat);
                model.reset();
            }
        }
        block->run(end_beat);
        unsigned mismatched = 0;
        for (auto& added : lanes) {
            keep(added->lane);
            std::map<unsigned, std::vector<tkd_block::Burst>> by_epoch;
            for (const tkd_block::Burst& burst : bursts[added->lane]) by_epoch[burst.record.epoch].push_back(burst);
            std::vector<unsigned> epochs;
            for (const BurstCollector::Seen& seen : added->collector->bursts) {
                if (std::find(epochs.begin(), epochs.end(), seen.record.epoch) == epochs.end()) epochs.push_back(seen.record.epoch);
            }
            for (unsigned epoch : epochs) mismatched += compare_lane(bench, name, *added, 0, by_epoch[epoch], epoch);
            check_truth_classes(bench, name, scenario, *added, [&](const Record& r) { return word_at(added->lane, r.timestamp); });
        }
        return mismatched;
    }

    // NCO word of the lane's last tuning with T0 at or before the beat
    uint32_t word_at(int index, uint64_t beat) const {
        uint32_t word = 0;
        uint64_t latest = 0;
        for (const ModelEvent& event : events) {
            if (event.kind != ModelEvent::kTune || event.lane != index || event.beat > beat || event.beat < latest) continue;
            latest = event.beat;
            word = event.tuning.word;
        }
        return word;
    }
};

// one auto lane claimed from the first table after reset, its records and LLRs compared with the block model
struct LockRun {
    TopBench& bench;
    const char* name;
    Scenario scenario;
    tkd_block::GlobalSettings settings;
    std::unique_ptr<tkd_block::BlockModel> block;
    ComparedLane lane;
    std::vector<ComparedLane*> all;
    unsigned publish = 0;
    uint64_t end_beat = 0;
    uint32_t rate = 0;
    uint32_t offset = 0;
    uint64_t t0 = 0;
    std::chrono::steady_clock::time_point started = std::chrono::steady_clock::now();

    LockRun(TopBench& bench, const char* name) : bench(bench), name(name) {}

    bool start(const char* scenario_name, int index, const tkd_block::GlobalSettings& global, unsigned clen = 0,
               unsigned quota = 4) {
        scenario = load_scenario(bench, scenario_name);
        if (!scenario.loaded) return false;
        settings = global;
        program_block(bench, scenario, settings);
        tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
        block.reset(new tkd_block::BlockModel(adc, settings));
        publish = next_table(bench, *block, name);
        if (!publish) return false;

        lane.lane = index;
        lane.tuning = block->claim(unsigned(index), publish);
        bench.result.count_check();
        if (lane.tuning.entry < 0) {
            bench.result.fail("%s: model finds no entry to claim in table %u", name, publish);
            return false;
        }
        const TkdPsdTable& table = block->table(publish);
        std::printf("  table %u: lane %d claims entry %d, centre 0x%03x width %u dcode %u\n", publish, index,
                    lane.tuning.entry, table.entries[lane.tuning.entry].center, lane.tuning.width, lane.tuning.dcode);
        start_compared_lane(bench, lane, clen, quota, 0, false);
        all = {&lane};
        return true;
    }

    // fixed lane committed at once, PSD_FLOOR as read before the commit returned in floor
    bool start_fixed(const char* scenario_name, int index, const tkd_block::GlobalSettings& global, uint32_t centre,
                     unsigned bandwidth, uint32_t& floor) {
        scenario = load_scenario(bench, scenario_name);
        if (!scenario.loaded) return false;
        settings = global;
        program_block(bench, scenario, settings);
        tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
        block.reset(new tkd_block::BlockModel(adc, settings));

        lane.lane = index;
        lane.ring_base = 0x80F0000000ull + 0x100000ull * unsigned(index);
        lane.buffers = 0x8100000000ull + 0x10000000ull * unsigned(index);
        lane.ring = &enable_ring(bench, index, lane.ring_base, 6, 63, lane.buffers, kComparedBufferLength);
        lane.collector.reset(new BurstCollector(bench, unsigned(index), lane.ring_base, 6));
        lane.bank.enable = true;
        lane.bank.automatic = false;
        lane.bank.centre = centre;
        lane.bank.bandwidth = bandwidth;
        bench.program(lane_addr(index, kCentre), centre);
        bench.program(lane_addr(index, kBandwidth), bandwidth);
        bench.program(lane_addr(index, kRing), 4u << 8);
        bench.program(lane_addr(index, kMode), 0x1);
        floor = bench.read(0x04C);
        lane.commit_beat = bench.adc.beats_since_reset;
        bench.program(lane_addr(index, kCtrl), 0x1);
        all = {&lane};
        return true;
    }

    // until done() holds, the table in force checked at the first CAPTURE
    bool stream(const std::function<bool()>& done, long idle_limit) {
        bool table_checked = false;
        auto finished = [&] {
            if (!table_checked && lane.trace.capture_beat && lane.bank.automatic) {
                table_checked = true;
                const uint32_t now = bench.read(0x050);
                bench.result.count_check();
                if (field(now, 16, 16) != publish) {
                    bench.result.fail("%s: table %u published during the claim, model used %u", name,
                                      field(now, 16, 16), publish);
                }
            }
            return done();
        };
        const RunEnd end = run_compared(bench, all, name, finished, idle_limit);
        rate = bench.read(lane_addr(lane.lane, kRate));
        offset = bench.read(lane_addr(lane.lane, kOffset));
        end_beat = bench.adc.beats_since_reset;
        const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
        std::printf("  %zu records, %u with data, %ld cycles, %" PRIu64 " beats, %.0f s, %.0f cycles/s\n",
                    lane.collector->bursts.size(), lane.collector->data_bursts(), bench.cycle, end_beat, seconds,
                    bench.cycle / seconds);
        return end == RunEnd::kDone;
    }

    // T0 from the first record, then the model run to the end beat; false when there is nothing to compare
    bool run_model() {
        const std::vector<BurstCollector::Seen>& bursts = lane.collector->bursts;
        bench.result.count_check();
        if (bursts.empty()) {
            bench.result.fail("%s: no record written", name);
            return false;
        }

        // T0 is the ADC index of the lane's first beat, a latency the pages leave to the design, so it is taken
        // from the first record and checked to lie between the commit write and the first CAPTURE seen
        const Record& first = bursts[0].record;
        t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
        const uint64_t capture = lane.trace.capture_beat;
        std::printf("  T0 %" PRIu64 ", commit written at beat %" PRIu64 ", CAPTURE seen at beat %" PRIu64 "\n", t0,
                    lane.commit_beat, capture);
        bench.result.count_check();
        if (t0 < lane.commit_beat || capture == 0 || t0 > capture) {
            bench.result.fail("%s: T0 %" PRIu64 " outside beats %" PRIu64 " to %" PRIu64, name, t0, lane.commit_beat,
                              capture);
        }
        bench.result.count_check();
        if (bench.adc.position % scenario.stream.size() != end_beat % scenario.stream.size()) {
            bench.result.fail("%s: stream position %zu is not beat %" PRIu64 " of the stream", name,
                              bench.adc.position, end_beat);
        }
        model().tune(lane.bank, lane.tuning, t0);
        block->run(end_beat);
        return true;
    }

    tkd_block::LaneModel& model() { return block->lane(unsigned(lane.lane)); }

    // RATE and OFFSET of the last admitted attempt
    const tkd_block::Attempt* check_registers() {
        const tkd_block::Attempt* admitted = nullptr;
        for (const tkd_block::Attempt& attempt : model().attempts()) {
            if (attempt.rate_known) admitted = &attempt;
        }
        bench.result.count_check();
        if (!admitted) {
            bench.result.fail("%s: the model admits no attempt", name);
        } else if (rate != admitted->analysis.rate || offset != admitted->analysis.offset) {
            bench.result.fail("%s: RATE 0x%08x OFFSET 0x%08x, model 0x%08x 0x%08x", name, rate, offset,
                              admitted->analysis.rate, admitted->analysis.offset);
        }
        return admitted;
    }

    // records in order, every field, and the LLR bytes of every burst; returns the records that differ
    unsigned compare_records(size_t* llrs = nullptr) {
        const std::vector<tkd_block::Burst>& want = model().bursts();
        const std::vector<BurstCollector::Seen>& seen = lane.collector->bursts;
        bench.result.count_check();
        if (want.size() < seen.size()) {
            bench.result.fail("%s: %zu records written, the model closes only %zu by beat %" PRIu64, name, seen.size(),
                              want.size(), end_beat);
        }
        size_t next = 0;
        unsigned mismatched = 0;
        size_t compared = 0;
        for (size_t k = 0; k < seen.size() && next < want.size(); ++k) {
            const size_t covered = std::max<size_t>(1, seen[k].record.burst_count);
            const tkd_block::Burst expected = merged(want, next, std::min(covered, want.size() - next));
            next += covered;
            mismatched += compare_burst(bench, name, k, expected, seen[k]);
            compared += seen[k].llr_bytes.size() / 48 * 64;
            if (mismatched > 4) break;
        }
        if (llrs) *llrs = compared;
        return mismatched;
    }

    // data records of the class, without RECLASS if asked
    unsigned locked(unsigned cls, bool without_reclass) const {
        unsigned count = 0;
        for (const BurstCollector::Seen& seen : lane.collector->bursts) {
            const Record& r = seen.record;
            count += !r.acquisition && r.cls == cls && !(without_reclass && r.reclass);
        }
        return count;
    }
};

}  // namespace tkd
