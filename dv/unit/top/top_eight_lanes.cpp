#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_cum_model.h"
#include "top_lanes.h"
#include "top_lock.h"
#include "top_model.h"
#include "top_tests.h"

using namespace tkd;

namespace {

constexpr uint16_t kWeight = 0x010;
constexpr uint16_t kCntOverflow = 0x0A0;
constexpr uint16_t kCntDrop = 0x0A4;
constexpr uint32_t kBufferLength = 1024;

constexpr uint64_t kRingArea = 0x80F0000000ull;
constexpr uint64_t kBufferArea = 0x8100000000ull;

uint64_t ring_address(int lane) { return kRingArea + (uint64_t(lane) << 16); }
uint64_t buffer_address(int lane) { return kBufferArea + (uint64_t(lane) << 28); }

struct LanePlan {
    int lane = 0;
    bool automatic = true;
    double offset_hz = 0;
    unsigned bandwidth = 0;
    unsigned weight_lane = 1;
    unsigned weight_dma = 1;
    unsigned ring_base = 0;
    unsigned quota = 4;
    unsigned clen = 0;
    unsigned log2_size = 6;
    unsigned expected_class = 0;
};

uint32_t centre_word(double offset_hz) { return uint32_t(int64_t(std::llround(offset_hz / kFs * 4294967296.0))); }

tkd_block::LaneBank bank_of(const LanePlan& plan) {
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = plan.automatic;
    bank.clen = plan.clen;
    bank.weight_lane = plan.weight_lane;
    if (!plan.automatic) {
        bank.centre = centre_word(plan.offset_hz);
        bank.bandwidth = plan.bandwidth;
    }
    return bank;
}

// completions with their buffer bytes, records with the groups of their bursts
class LaneOutput {
  public:
    LaneOutput(int lane, unsigned log2_size) : lane_(lane), base_(ring_address(lane)), size_(1u << log2_size) {}

    struct Written {
        Beat descriptor;
        std::vector<uint8_t> bytes;
    };

    struct Seen {
        Record record;
        std::vector<uint32_t> written;
        std::vector<uint8_t> llr_bytes;
        bool data_error = false;
        bool whole_groups = true;
        uint64_t beat = 0;
    };

    std::vector<Written> completions;
    std::vector<Seen> records;
    long data_descriptors = 0;

    unsigned data_bursts() const {
        unsigned count = 0;
        for (const Seen& seen : records) count += !seen.record.acquisition;
        return count;
    }

    bool take(const AxiWrite& write, const TopBench& bench) {
        if (write.addr < base_ || write.addr >= base_ + 16ull * size_ || write.id != unsigned(lane_)) return false;
        const Beat descriptor = write.beats.at(0);
        const Completion completion = parse_completion(descriptor);
        Written written{descriptor, {}};
        for (uint32_t offset = 0; offset < completion.bytes; offset += 16) {
            const Beat beat = bench.memory.line(completion.addr + offset);
            for (int word = 0; word < 4; ++word) {
                for (int byte = 0; byte < 4; ++byte) written.bytes.push_back(uint8_t(beat[word] >> (8 * byte)));
            }
        }
        if (completion.record) {
            if (!completion.error && completion.bytes == 48) {
                Beat beats[3] = {bench.memory.line(completion.addr), bench.memory.line(completion.addr + 16),
                                 bench.memory.line(completion.addr + 32)};
                Seen seen;
                seen.record = parse_record(beats);
                seen.beat = bench.adc.beats_since_reset;
                for (unsigned k = 0; k < std::max(1u, seen.record.burst_count); ++k) {
                    const unsigned burst = (seen.record.burst + k) & 0xFFFF;
                    const std::vector<uint8_t>& bytes = data_[burst];
                    seen.whole_groups &= bytes.size() % 48 == 0;
                    seen.written.push_back(uint32_t(bytes.size() / 48));
                    seen.llr_bytes.insert(seen.llr_bytes.end(), bytes.begin(), bytes.end());
                    seen.data_error |= data_error_[burst];
                    data_.erase(burst);
                    data_error_.erase(burst);
                }
                records.push_back(std::move(seen));
            }
        } else {
            ++data_descriptors;
            if (completion.error) data_error_[completion.burst] = true;
            std::vector<uint8_t>& bytes = data_[completion.burst];
            bytes.insert(bytes.end(), written.bytes.begin(), written.bytes.end());
        }
        completions.push_back(std::move(written));
        return true;
    }

  private:
    int lane_;
    uint64_t base_;
    unsigned size_;
    std::map<unsigned, std::vector<uint8_t>> data_;
    std::map<unsigned, bool> data_error_;
};

struct LaneState {
    LanePlan plan;
    RingHost* ring = nullptr;
    std::unique_ptr<LaneOutput> output;
    StateTrace trace;
    bool feeding = true;
    uint64_t commit_beat = 0;
    uint32_t floor = 0;
};

void start_plan(TopBench& bench, LaneState& state) {
    const LanePlan& plan = state.plan;
    const int lane = plan.lane;
    bench.program(lane_addr(lane, kEventEnable), 0x3FF);
    bench.program(lane_addr(lane, kWeight), plan.weight_lane | (plan.weight_dma << 8));
    state.ring = &enable_ring(bench, lane, ring_address(lane), plan.log2_size, (1u << plan.log2_size) - 1,
                              buffer_address(lane), kBufferLength);
    if (!plan.automatic) {
        bench.program(lane_addr(lane, kCentre), centre_word(plan.offset_hz));
        bench.program(lane_addr(lane, kBandwidth), plan.bandwidth);
    }
    bench.program(lane_addr(lane, kRing), plan.ring_base | (plan.quota << 8));
    bench.program(lane_addr(lane, kMode), 0x1 | (plan.automatic ? 0x2 : 0) | (plan.clen << 4));
    state.floor = field(bench.read(0x04C), 0, 12);
    state.commit_beat = bench.adc.beats_since_reset;
    bench.program(lane_addr(lane, kCtrl), 0x1);
}

void attach_outputs(TopBench& bench, const std::function<void(const AxiWrite&)>& checks,
                    std::vector<LaneState>& lanes) {
    bench.memory.on_write = [&bench, checks, &lanes](const AxiWrite& write) {
        checks(write);
        for (LaneState& state : lanes) {
            if (state.output->take(write, bench)) break;
        }
    };
}

// one refill and STATUS poll per lane
void service_lanes(TopBench& bench, std::vector<LaneState>& lanes) {
    for (LaneState& state : lanes) {
        serve_lane(bench, state.plan.lane, *state.ring, buffer_address(state.plan.lane), kBufferLength, state.trace,
                   state.feeding);
    }
}

struct RecordCheck {
    TopBench& bench;
    const char* what;
    int lane;
    size_t index;
    unsigned mismatches = 0;

    void same(const char* name, uint64_t want, uint64_t seen) {
        bench.result.count_check();
        if (want == seen) return;
        if (mismatches++ < 4) {
            bench.result.fail("%s lane %d record %zu: %s 0x%" PRIx64 ", model 0x%" PRIx64, what, lane, index, name,
                              seen, want);
        }
    }
};

struct ModelMatch {
    size_t records = 0;
    size_t bursts = 0;
    size_t llr_bytes = 0;
    uint64_t samples = 0;
    uint64_t model_samples = 0;
    unsigned mismatched = 0;
};

// records as the record store merges the model's bursts, LLRs up to each burst's first dropped group
ModelMatch compare_with_model(TopBench& bench, const char* what, int lane, const tkd_block::LaneModel& model,
                              const LaneOutput& output) {
    ModelMatch match;

    // analyses, decisions and requests of the model, to place a record difference in a reclassification
    for (const tkd_block::Attempt& attempt : model.attempts()) {
        std::printf("  %s lane %d: model analysis epoch %u status %u rate 0x%08x quality %d bank %u\n", what, lane,
                    attempt.epoch, attempt.analysis.status, attempt.analysis.rate, attempt.analysis.quality,
                    attempt.analysis.bank);
        for (size_t k = 0; k < attempt.decisions.size(); ++k) {
            const tkd_demod::Decision& decision = attempt.decisions[k];
            std::printf("  %s lane %d: model decision epoch %u block %u to %u, %s status %u\n", what, lane,
                        attempt.epoch, decision.block_start, decision.block_end,
                        tkd_block::class_name(decision.result.cls), decision.result.status);
        }
        for (const tkd_demod::ReclassRequest& request : attempt.requests) {
            std::printf("  %s lane %d: model request epoch %u at %u reason %u (error %" PRIu64 ", threshold %" PRId64
                        ") placed %d, block %u to %u\n", what, lane, attempt.epoch, request.seq, request.reason,
                        request.error, request.threshold, request.placed, request.block_start, request.block_end);
        }
    }
    const std::vector<tkd_block::Burst>& bursts = model.bursts();
    size_t next = 0;
    for (size_t k = 0; k < output.records.size(); ++k) {
        const LaneOutput::Seen& seen = output.records[k];
        const Record& r = seen.record;
        const size_t covered = std::max(1u, r.burst_count);
        bench.result.count_check();
        if (next + covered > bursts.size()) {
            bench.result.fail("%s lane %d: record %zu covers bursts %zu to %zu, the model closes %zu", what, lane, k,
                              next, next + covered - 1, bursts.size());
            ++match.mismatched;
            break;
        }
        bench.result.count_check();
        if (!seen.whole_groups || seen.data_error) {
            bench.result.fail("%s lane %d record %zu: data not in whole groups or completed with ERROR", what, lane, k);
            ++match.mismatched;
        }
        const tkd_block::Burst want = tkd_block::store_entry(bursts, next, covered, seen.written);
        const tkd_block::BurstRecord& w = want.record;
        RecordCheck check{bench, what, lane, k};
        check.same("TIMESTAMP", w.timestamp, r.timestamp);
        check.same("FIRST_SEQ", w.first_seq, r.first_seq);
        check.same("SAMPLE_COUNT", w.sample_count, r.sample_count);
        check.same("FIRST_SYMBOL", w.first_symbol, r.first_symbol);
        check.same("SYMBOL_COUNT", w.symbol_count, r.symbol_count);
        check.same("FIRST_DROP", w.first_drop, r.first_drop);
        check.same("DROP_COUNT", w.drop_count, r.drop_count);
        check.same("RATE", w.rate, r.rate);
        check.same("OFFSET", w.offset, r.offset);
        check.same("SNR", uint16_t(w.snr), uint16_t(r.snr));
        check.same("BURST", w.burst, r.burst);
        check.same("BURST_COUNT", w.burst_count, r.burst_count);
        check.same("SNR_LOW", w.snr_low, r.snr_low);
        check.same("RECLASS", w.reclass, r.reclass);
        check.same("SHORT", w.short_window, r.short_window);
        check.same("TRUNCATED", w.truncated, r.truncated);
        check.same("ERROR", w.error, r.error);
        check.same("ACQUISITION", w.acquisition, r.acquisition);
        check.same("REJECT", w.reject, r.reject);
        check.same("MERGED", w.merged, r.merged);
        check.same("EPOCH", w.epoch, r.epoch);
        check.same("CLASS", w.cls, r.cls);
        check.same("LANE", w.lane, r.lane);
        check.same("DCODE", w.dcode, r.dcode);
        for (size_t b = 0; b < covered; ++b) {
            bench.result.count_check();
            if (seen.written[b] > tkd_block::groups_of(bursts[next + b])) {
                check.same("groups written", tkd_block::groups_of(bursts[next + b]), seen.written[b]);
            }
        }
        bench.result.count_check();
        if (seen.llr_bytes != want.llr_bytes) {
            size_t at = 0;
            while (at < seen.llr_bytes.size() && at < want.llr_bytes.size() && seen.llr_bytes[at] == want.llr_bytes[at]) {
                ++at;
            }
            check.same("LLR bytes", want.llr_bytes.size(), seen.llr_bytes.size());
            bench.result.fail("%s lane %d record %zu: LLR bytes differ from byte %zu of %zu", what, lane, k, at,
                              want.llr_bytes.size());
            ++check.mismatches;
        }
        match.llr_bytes += seen.llr_bytes.size();
        match.samples += r.sample_count;
        match.model_samples += w.sample_count;
        match.bursts += covered;
        ++match.records;
        next += covered;
        if (check.mismatches) ++match.mismatched;
        if (match.mismatched > 3) break;
    }
    return match;
}

// T0 is a latency the pages leave to the design, so it is taken from the first record and must lie between
// the earliest point the lane could tune and the first poll that saw it past TUNE
bool lane_t0(TopBench& bench, const char* what, const LaneState& state, uint64_t earliest, uint64_t& t0) {
    bench.result.count_check();
    if (state.output->records.empty()) {
        bench.result.fail("%s lane %d: no record", what, state.plan.lane);
        return false;
    }
    const Record& first = state.output->records[0].record;
    t0 = first.timestamp - uint64_t(4u << first.dcode) * first.first_seq;
    bench.result.count_check();
    if (t0 < earliest || state.trace.started_beat == 0 || t0 > state.trace.started_beat) {
        bench.result.fail("%s lane %d: T0 %" PRIu64 " outside beats %" PRIu64 " to %" PRIu64, what, state.plan.lane,
                          t0, earliest, state.trace.started_beat);
        return false;
    }
    return true;
}

unsigned analysis_of(uint32_t status) { return field(status, 28, 3); }

// every analysis starts after its capture, ends before its anchor is written and leaves the model's code in
// STATUS.ANALYSIS at the first poll after it, the smallest margin returned. The model lists every cyclic job, the
// first capture of a confirming pair included, and only the last one can still be waiting for its result when
// the run stops.
int64_t check_analyses(TopBench& bench, const char* what, const LaneState& state, const tkd_block::LaneModel& model) {
    const std::vector<tkd_block::Analysis>& analyses = model.analyses();
    const size_t seen = state.trace.analyses.size();
    const size_t open = state.trace.in_analyse ? 1 : 0;
    bench.result.count_check();
    if (analyses.size() < seen + open || analyses.size() > seen + 1) {
        bench.result.fail("%s lane %d: %zu analyses seen (%zu still waiting), the model has %zu cyclic jobs", what,
                          state.plan.lane, seen, open, analyses.size());
    }
    int64_t margin = INT64_MAX;
    std::string codes;
    for (size_t k = 0; k < seen && k < analyses.size(); ++k) {
        const AnalysePolls& polls = state.trace.analyses[k];
        const uint64_t capture_end = model.timestamp(analyses[k].capture_start +
                                                     tkd_sch::capture_length(state.plan.clen) - 1);
        const uint64_t anchor = model.timestamp(analyses[k].anchor);
        bench.result.count_check();
        if (polls.first_after < capture_end || polls.last_before > anchor) {
            bench.result.fail("%s lane %d analysis %zu: ANALYSE seen from beat %" PRIu64 " to %" PRIu64
                              ", capture ends at %" PRIu64 " and the anchor is %" PRIu64, what, state.plan.lane, k,
                              polls.first_after, polls.last_before, capture_end, anchor);
        }
        margin = std::min(margin, int64_t(anchor) - int64_t(polls.leave_after));

        const unsigned want = model_analysis(analyses[k]);
        const unsigned code = analysis_of(polls.status_after);
        codes += "  " + std::to_string(code) + "/" + std::to_string(want);
        bench.result.count_check();
        if (code != want) {
            bench.result.fail("%s lane %d analysis %zu: STATUS 0x%08x after ANALYSE, ANALYSIS %u, the model %u "
                              "(status %u, quality %d, capture at lane sample %u)", what, state.plan.lane, k,
                              polls.status_after, code, want, analyses[k].result.status, analyses[k].result.quality,
                              analyses[k].capture_start);
        }
    }
    std::printf("  %s lane %d: ANALYSIS after each analysis, seen/model:%s\n", what, state.plan.lane,
                codes.empty() ? " none" : codes.c_str());
    return margin;
}

// table in force and its claim flags
void check_table(TopBench& bench, const char* what, tkd_block::BlockModel& block,
                 const std::vector<std::pair<int, uint32_t>>& tuned_words) {
    uint32_t status = 0;
    uint32_t floor = 0;
    std::vector<Entry> entries;
    if (!read_table(bench, status, floor, entries)) return;
    const unsigned publish = field(status, 16, 16);
    const TkdPsdTable& want = block.table(publish);
    bench.result.count_check();
    if (field(status, 0, 5) != want.count || field(floor, 0, 12) != want.floor) {
        bench.result.fail("%s: table %u count %u floor 0x%03x, model %u 0x%03x", what, publish, field(status, 0, 5),
                          field(floor, 0, 12), want.count, want.floor);
    }
    const std::array<int, tkd_sch::kDetMax> flags = tkd_block::claim_flags(want, tuned_words);
    for (unsigned e = 0; e < 16; ++e) {
        const unsigned centre = unsigned(entries[e].centre) & 0xFFF;
        const bool claimed = field(entries[e].flags, 1, 1);
        const int lane = claimed ? int(field(entries[e].flags, 4, 3)) : -1;
        bench.result.count_check();
        if (e < want.count && (centre != want.entries[e].center || entries[e].width != want.entries[e].width ||
                               entries[e].power != want.entries[e].power)) {
            bench.result.fail("%s: table %u entry %u centre 0x%03x width %u power 0x%03x, model 0x%03x %u 0x%03x", what,
                              publish, e, centre, entries[e].width, entries[e].power, want.entries[e].center,
                              want.entries[e].width, want.entries[e].power);
        }
        bench.result.count_check();
        if (lane != flags[e]) {
            bench.result.fail("%s: table %u entry %u claimed by %d, model %d (DET_FLAGS 0x%08x)", what, publish, e,
                              lane, flags[e], entries[e].flags);
        }
    }
    std::printf("  table %u: %u entries, claims", publish, field(status, 0, 5));
    for (unsigned e = 0; e < field(status, 0, 5) && e < 16; ++e) std::printf(" %d", flags[e]);
    std::printf("\n");
}

std::vector<std::pair<int, uint32_t>> tuned_words(const std::vector<LaneState>& lanes,
                                                  const std::vector<tkd_block::Tuning>& tunings) {
    std::vector<std::pair<int, uint32_t>> words;
    for (size_t k = 0; k < lanes.size() && k < tunings.size(); ++k) {
        if (lanes[k].plan.automatic && tunings[k].entry >= 0) words.push_back({lanes[k].plan.lane, tunings[k].word});
    }
    return words;
}

unsigned carrier_class(const Truth& truth, const unsigned* classes, uint32_t word) {
    const double bin = double(int32_t(word)) / 1048576.0;
    size_t best = 0;
    for (size_t c = 1; c < truth.carriers.size(); ++c) {
        if (std::fabs(truth.carriers[c].offset_hz / kBinHz - bin) < std::fabs(truth.carriers[best].offset_hz / kBinHz - bin)) {
            best = c;
        }
    }
    return truth.carriers.empty() ? 0 : classes[best];
}

unsigned data_class(const LaneOutput& output) {
    for (auto it = output.records.rbegin(); it != output.records.rend(); ++it) {
        if (!it->record.acquisition) return it->record.cls;
    }
    return 0;
}

// one QUOTA unit below the quota rule for every CLEN
void check_quota_refusals(TopBench& bench, int lane) {
    for (unsigned clen = 0; clen < 3; ++clen) {
        const unsigned needed = ((2048u << clen) + 2048) / 1024;
        bench.program(lane_addr(lane, kRing), (needed - 1) << 8);
        bench.program(lane_addr(lane, kMode), 0x3 | (clen << 4));
        bench.program(lane_addr(lane, kCtrl), 0x1);
        const uint32_t status = bench.read(lane_addr(lane, kStatus));
        const uint32_t event = bench.read(lane_addr(lane, kEvent));
        const uint32_t ctrl = bench.read(lane_addr(lane, kCtrl));
        const uint32_t active = bench.read(lane_addr(lane, 0x040));
        std::printf("  lane %d CLEN %u QUOTA %u: STATUS 0x%08x EVENT 0x%08x CTRL 0x%08x, active MODE 0x%08x\n", lane,
                    clen, needed - 1, status, event, ctrl, active);
        bench.result.count_check();
        if (field(status, 16, 4) != 1 || state_of(status) != kOff || !(event & kEventRefused) || (ctrl & 1) ||
            (active & 1)) {
            bench.result.fail("lane %d CLEN %u QUOTA %u (rule needs %u): STATUS 0x%08x EVENT 0x%08x CTRL 0x%08x, "
                              "expected a refusal with code QUOTA", lane, clen, needed - 1, needed, status, event, ctrl);
        }
        bench.program(lane_addr(lane, kEvent), kEventRefused);
    }
    bench.program(lane_addr(lane, kMode), 0);
}

// top_eight_auto carriers in scenario order
const unsigned kAutoClasses[] = {k32apsk, kBpsk, kBpsk, k16apsk, kBpsk, kBpsk, k8psk, k8psk};

// well above the drift of 20 ppm
constexpr double kRateTolerance = 2e-3;

// the D = 256 lane settles for 3,072 symbols after its anchor and closes its first data burst near beat
// 4,030,000, so the scenario is 4,400,000 samples long and never wraps within the run
constexpr uint64_t kAutoBeats = 4300000;

const Carrier* carrier_at(const Truth& truth, uint32_t word) {
    const double bin = double(int32_t(word)) / 1048576.0;
    const Carrier* best = nullptr;
    for (const Carrier& carrier : truth.carriers) {
        if (!best || std::fabs(carrier.offset_hz / kBinHz - bin) < std::fabs(best->offset_hz / kBinHz - bin)) best = &carrier;
    }
    return best;
}

// eight auto lanes of the scenario committed before the first table, each with its own 4K ring
struct AutoRun {
    Scenario scenario;
    tkd_block::GlobalSettings settings;
    std::vector<LaneState> lanes;
    std::unique_ptr<tkd_block::BlockModel> block;
    std::vector<tkd_block::Tuning> tunings;
    bool claims_checked = false;
};

bool start_auto(TopBench& bench, const char* what, AutoRun& run) {
    run.scenario = load_scenario(bench, what);
    if (!run.scenario.loaded) return false;
    // edges at 4 octaves above the floor, so that the narrowest carrier measures 8 bins or less and gets D = 256
    run.settings = compared_settings(1, 0x100, 4);
    program_block(bench, run.scenario, run.settings);
    check_quota_refusals(bench, 0);

    // eight 4K rings fill the 32K pool, each at the smallest quota the rule allows for a 2K capture
    const unsigned lane_weights[kLanes] = {3, 1, 4, 1, 5, 2, 6, 2};
    const unsigned dma_weights[kLanes] = {1, 2, 3, 4, 5, 6, 7, 8};
    run.lanes.resize(kLanes);
    const auto checks = bench.memory.on_write;
    for (int lane = 0; lane < kLanes; ++lane) {
        LanePlan& plan = run.lanes[lane].plan;
        plan.lane = lane;
        plan.weight_lane = lane_weights[lane];
        plan.weight_dma = dma_weights[lane];
        plan.ring_base = 4 * unsigned(lane);
        plan.quota = 4;
        run.lanes[lane].output.reset(new LaneOutput(lane, plan.log2_size));
    }
    attach_outputs(bench, checks, run.lanes);
    for (LaneState& state : run.lanes) start_plan(bench, state);

    // every lane must still be in TUNE, so that all claim from the first table in lane order
    const uint32_t det_before = bench.read(0x050);
    bench.result.count_check();
    if (field(det_before, 16, 16) != 0) {
        bench.result.fail("%s: table %u published before the last commit", what, field(det_before, 16, 16));
        return false;
    }

    tkd_block::AdcSource adc{&run.scenario.stream.i, &run.scenario.stream.q, 0};
    run.block.reset(new tkd_block::BlockModel(adc, run.settings));
    std::vector<int> auto_lanes;
    for (int lane = 0; lane < kLanes; ++lane) auto_lanes.push_back(lane);
    run.tunings = run.block->claim_lanes(auto_lanes, 1);
    for (int lane = 0; lane < kLanes; ++lane) {
        run.lanes[lane].plan.expected_class = carrier_class(run.scenario.truth, kAutoClasses, run.tunings[lane].word);
    }
    return true;
}

// one service round, and the table once every lane has tuned
void serve_auto(TopBench& bench, const char* what, AutoRun& run) {
    service_lanes(bench, run.lanes);
    if (run.claims_checked) return;
    for (LaneState& state : run.lanes) {
        if (state.trace.started_beat == 0) return;
    }
    run.claims_checked = true;
    check_table(bench, what, *run.block, tuned_words(run.lanes, run.tunings));
}

size_t auto_records(const AutoRun& run) {
    size_t count = 0;
    for (const LaneState& state : run.lanes) count += state.output->records.size();
    return count;
}

int test_eight_auto(TopBench& bench) {
    const char* what = "top_eight_auto";
    const auto started = std::chrono::steady_clock::now();
    AutoRun run;
    if (!start_auto(bench, what, run)) return 1;
    const Scenario& scenario = run.scenario;
    const tkd_block::GlobalSettings& settings = run.settings;
    std::vector<LaneState>& lanes = run.lanes;
    tkd_block::BlockModel& block = *run.block;
    const std::vector<tkd_block::Tuning>& tunings = run.tunings;

    auto done = [&] {
        bool all = true;
        for (LaneState& state : lanes) all &= state.output->data_bursts() >= 1;
        return all;
    };
    auto round = [&] { serve_auto(bench, what, run); };
    auto records = [&] { return auto_records(run); };
    const RunEnd end = run_lanes(bench, what, round, done, records, 1500000, kAutoBeats);
    if (end == RunEnd::kBeats) bench.result.fail("%s: not every lane has a data burst by beat %" PRIu64, what, kAutoBeats);
    std::vector<uint32_t> final_status;
    for (int lane = 0; lane < kLanes; ++lane) final_status.push_back(bench.read(lane_addr(lane, kStatus)));
    const uint64_t end_beat = bench.adc.beats_since_reset;
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %ld cycles, %" PRIu64 " beats, %.0f s, %.0f cycles/s\n", bench.cycle, end_beat, seconds,
                bench.cycle / seconds);

    std::set<unsigned> dcodes;
    unsigned wrong_class = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneState& state = lanes[lane];
        uint64_t t0 = 0;
        bench.result.count_check();
        if (tunings[lane].entry < 0) {
            bench.result.fail("%s lane %d: the model finds no entry to claim", what, lane);
            continue;
        }
        if (!lane_t0(bench, what, state, block.period_end(1), t0)) continue;
        tkd_block::LaneModel& model = block.lane(lane);
        model.tune(bank_of(state.plan), tunings[lane], t0);
        block.run_lane(unsigned(lane), end_beat);
        const ModelMatch match = compare_with_model(bench, what, lane, model, *state.output);
        const int64_t margin = check_analyses(bench, what, state, model);
        std::printf("  lane %d: SAMPLE_COUNT of %zu closed bursts adds to %" PRIu64 ", the model delivers %" PRIu64
                    " lane samples to the same bursts\n", lane, match.records, match.samples, match.model_samples);

        const uint32_t overflows = bench.read(lane_addr(lane, kCntOverflow));
        const uint32_t ring_in_force = bench.read(lane_addr(lane, kRing + 0x40));
        bench.result.count_check();
        if (ring_in_force != (state.plan.ring_base | (state.plan.quota << 8))) {
            bench.result.fail("%s lane %d: active RING 0x%08x", what, lane, ring_in_force);
        }
        const uint32_t retries = bench.read(lane_addr(lane, kCntRetry));
        const unsigned cls = data_class(*state.output);
        const unsigned dcode = model.dcode();
        int snr = 0;
        uint32_t rate = 0;
        for (const LaneOutput::Seen& seen : state.output->records) {
            if (seen.record.acquisition) continue;
            snr = seen.record.snr;
            rate = seen.record.rate;
        }
        const Carrier* carrier = carrier_at(scenario.truth, tunings[lane].word);
        const double want_rate = carrier ? rate_word(carrier->symbol_rate, dcode) : 0;
        const double rate_error = want_rate > 0 ? (double(rate) - want_rate) / want_rate : 1;
        dcodes.insert(dcode);
        const uint32_t anchor = tkd_sch::anchor_distance(state.plan.clen, dcode, settings.cyc_budget,
                                                         settings.anchor_spacing);
        std::printf("  lane %d: entry %d width %u D %u T0 %" PRIu64 ", RUN at cycle %ld, class %s (scenario %s), %zu "
                    "records, %u data, %zu LLR bytes equal to the model, %u retries, anchor distance %u samples "
                    "against a ring of %u, RATE off by %.1e, SNR %.1f dB, %zu analyses ended %" PRId64 " beats or "
                    "more before their anchor\n",
                    lane, tunings[lane].entry, tunings[lane].width, 4u << dcode, t0, state.trace.run_cycle,
                    tkd_block::class_name(cls), tkd_block::class_name(state.plan.expected_class), match.records,
                    state.output->data_bursts(), match.llr_bytes, retries, anchor, 1024 * state.plan.quota, rate_error,
                    snr / 256.0, state.trace.analyses.size(), margin);
        bench.result.count_check();
        if (std::fabs(rate_error) > kRateTolerance) {
            bench.result.fail("%s lane %d: RATE 0x%08x, carrier 0x%08x", what, lane, rate, uint32_t(want_rate));
        }
        bench.result.count_check();
        if (match.mismatched) bench.result.fail("%s lane %d: %u records differ from the model", what, lane, match.mismatched);
        bench.result.count_check();
        if (overflows != 0) bench.result.fail("%s lane %d: CNT_OVERFLOW %u", what, lane, overflows);
        bench.result.count_check();
        if (!state.trace.seen(kRun) || state.output->data_bursts() < 1) {
            bench.result.fail("%s lane %d: no data burst in RUN", what, lane);
        }
        for (const LaneOutput::Seen& seen : state.output->records) {
            bench.result.count_check();
            if (seen.record.error && (!seen.record.acquisition || seen.record.sample_count != 0)) {
                bench.result.fail("%s lane %d: burst %u ended on an error after admission", what, lane,
                                  seen.record.burst);
            }
        }
        wrong_class += cls != state.plan.expected_class;

        // the lane ends in RUN with its carrier's class
        const uint32_t status = final_status[lane];
        std::printf("  lane %d at the end: STATE %d class %s, carrier %s, records and LLRs %s the model\n", lane,
                    state_of(status), tkd_block::class_name(class_of(status)),
                    tkd_block::class_name(state.plan.expected_class), match.mismatched ? "differ from" : "equal to");
        bench.result.count_check();
        if (state_of(status) != kRun || class_of(status) != state.plan.expected_class) {
            bench.result.fail("%s lane %d: STATUS 0x%08x at the end, RUN with class %s expected", what, lane, status,
                              tkd_block::class_name(state.plan.expected_class));
        }
    }

    bench.result.count_check();
    if (dcodes.size() != 7) bench.result.fail("%s: %zu distinct decimations, expected 4 to 256", what, dcodes.size());
    bench.result.count_check();
    if (wrong_class) bench.result.fail("%s: %u lanes carry a class other than their carrier's", what, wrong_class);
    return 0;
}

// lane 7 on the 8PSK carrier of top_eight_auto at its former roll-off of 0.1, D = 256 and C = 2,048
constexpr int kNarrowLane = 7;
constexpr unsigned kNarrowDcode = 6;
constexpr unsigned kNarrowFailures = 3;

int test_eight_rolloff01(TopBench& bench) {
    const char* what = "top_eight_rolloff01";
    const auto started = std::chrono::steady_clock::now();
    AutoRun run;
    if (!start_auto(bench, what, run)) return 1;
    LaneState& narrow = run.lanes[kNarrowLane];
    const tkd_block::Tuning& claim = run.tunings[kNarrowLane];
    const Carrier* carrier = carrier_at(run.scenario.truth, claim.word);
    bench.result.count_check();
    if (claim.entry < 0 || !carrier || std::fabs(carrier->rolloff - 0.1) > 1e-6 || claim.dcode != kNarrowDcode) {
        bench.result.fail("%s: lane %d claims entry %d at DCODE %u, not the roll-off 0.1 carrier at D = 256", what,
                          kNarrowLane, claim.entry, claim.dcode);
        return 1;
    }

    // STATUS of the first poll after each ANALYSE of the narrow lane
    std::vector<uint32_t> outcomes;
    auto round = [&] {
        serve_auto(bench, what, run);
        if (narrow.trace.analyses.size() > outcomes.size()) outcomes.push_back(narrow.trace.status);
    };
    // every lane also needs a record, which gives its T0 for the model
    auto done = [&] {
        bool all = narrow.output->records.size() >= kNarrowFailures;
        for (const LaneState& state : run.lanes) all &= !state.output->records.empty();
        return all;
    };
    const RunEnd end = serve_until(bench, round, done, [&] { return auto_records(run); }, 1500000, kAutoBeats);
    bench.result.count_check();
    if (end != RunEnd::kDone) {
        bench.result.fail("%s: lane %d has %zu records by beat %" PRIu64 ", %u expected, or a lane has none", what,
                          kNarrowLane, narrow.output->records.size(), bench.adc.beats_since_reset, kNarrowFailures);
    }
    const uint32_t rate = bench.read(lane_addr(kNarrowLane, 0x088));
    const uint32_t retries = bench.read(lane_addr(kNarrowLane, kCntRetry));
    const uint64_t end_beat = bench.adc.beats_since_reset;
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  %ld cycles, %" PRIu64 " beats, %.0f s\n", bench.cycle, end_beat, seconds);

    // every lane against the model up to the end of the run
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneState& state = run.lanes[lane];
        uint64_t t0 = 0;
        bench.result.count_check();
        if (run.tunings[lane].entry < 0) {
            bench.result.fail("%s lane %d: the model finds no entry to claim", what, lane);
            continue;
        }
        if (!lane_t0(bench, what, state, run.block->period_end(1), t0)) continue;
        tkd_block::LaneModel& model = run.block->lane(lane);
        model.tune(bank_of(state.plan), run.tunings[lane], t0);
        run.block->run_lane(unsigned(lane), end_beat);
        const ModelMatch match = compare_with_model(bench, what, lane, model, *state.output);
        check_analyses(bench, what, state, model);
        std::printf("  lane %d: D %u, %zu records and %zu LLR bytes compared, %zu analyses\n", lane,
                    model.decimation(), match.records, match.llr_bytes, state.trace.analyses.size());
        bench.result.count_check();
        if (match.mismatched) bench.result.fail("%s lane %d: %u records differ from the model", what, lane, match.mismatched);
    }

    // each capture of the narrow lane as the model decides it, a rate only within 2.5e-4 of the carrier's
    const std::vector<tkd_block::Analysis>& analyses = run.block->lane(kNarrowLane).analyses();
    bool acquired = false;
    for (size_t k = 0; k < analyses.size(); ++k) {
        const tkd_cyc::Result& result = analyses[k].result;
        const uint32_t status = k < outcomes.size() ? outcomes[k] : 0;
        std::printf("  lane %d capture %zu at lane sample %u: model status %u quality %d, STATUS 0x%08x\n", kNarrowLane,
                    k, analyses[k].capture_start, result.status, result.quality, status);
        bench.result.count_check();
        if (result.status == tkd_cyc::kAbort) {
            bench.result.fail("%s lane %d capture %zu: the model aborts the analysis", what, kNarrowLane, k);
        }
        if (result.status == tkd_cyc::kOk) acquired = true;
        if (k >= outcomes.size()) continue;
        // ANALYSIS repeats an unknown status of tkd_cyc, and shows CANDIDATE or CONFIRMED for a rate
        const unsigned analysis = analysis_of(status);
        const bool matches = result.status == tkd_cyc::kOk ? (analysis == 4 || analysis == 5) : analysis == result.status;
        bench.result.count_check();
        if (!matches || dcode_of(status) != kNarrowDcode) {
            bench.result.fail("%s lane %d capture %zu: STATUS 0x%08x after ANALYSE, the model's status is %u", what,
                              kNarrowLane, k, status, result.status);
        }
        const int state = state_of(status);
        bench.result.count_check();
        if (result.status != tkd_cyc::kOk &&
            ((state != kBackoff && state != kCapture) || field(status, 12, 2) != 0 || class_of(status) != 0 ||
             field(status, 8, 1) != 0)) {
            bench.result.fail("%s lane %d capture %zu: STATUS 0x%08x after an unknown rate", what, kNarrowLane, k,
                              status);
        }
    }
    bench.result.count_check();
    if (outcomes.size() < 1 || (!acquired && outcomes.size() < kNarrowFailures)) {
        bench.result.fail("%s lane %d: %zu analyses ended", what, kNarrowLane, outcomes.size());
    }
    std::printf("  lane %d: %zu records, CNT_RETRY %u, RATE 0x%08x at the end, %s\n", kNarrowLane,
                narrow.output->records.size(), retries, rate, acquired ? "rate found" : "rate unknown");

    if (acquired) {
        // never a wrong rate, and the carrier's class in every data record
        const double expected = rate_word(carrier->symbol_rate, kNarrowDcode);
        const double error = (double(rate) - expected) / expected;
        std::printf("  lane %d: RATE 0x%08x, %.2e from the scenario rate\n", kNarrowLane, rate, error);
        bench.result.count_check();
        if (std::fabs(error) > 2.5e-4) {
            bench.result.fail("%s lane %d: RATE 0x%08x against %.0f for the carrier, a wrong rate", what, kNarrowLane,
                              rate, expected);
        }
        for (const LaneOutput::Seen& seen : narrow.output->records) {
            const Record& r = seen.record;
            if (r.acquisition) continue;
            bench.result.count_check();
            if (r.cls != class_code(carrier->modulation)) {
                bench.result.fail("%s lane %d record burst %u: CLASS %u, the carrier is %s", what, kNarrowLane,
                                  r.burst, r.cls, carrier->modulation.c_str());
            }
        }
        return 0;
    }

    // no rate in any capture
    for (const auto& entry : narrow.trace.states) {
        bench.result.count_check();
        if (entry.first != kOff && entry.first != kTune && entry.first != kCapture && entry.first != kAnalyse &&
            entry.first != kBackoff) {
            bench.result.fail("%s lane %d: STATE %d at cycle %ld", what, kNarrowLane, entry.first, entry.second);
        }
    }
    for (const LaneOutput::Seen& seen : narrow.output->records) {
        const Record& r = seen.record;
        bench.result.count_check();
        if (!r.acquisition || !r.error || r.rate || r.symbol_count || r.cls) {
            bench.result.fail("%s lane %d record burst %u: ACQUISITION %d ERROR %d RATE 0x%08x CLASS %u", what,
                              kNarrowLane, r.burst, r.acquisition, r.error, r.rate, r.cls);
        }
    }
    bench.result.count_check();
    if (rate != 0 || retries != narrow.output->records.size()) {
        bench.result.fail("%s lane %d: RATE 0x%08x and CNT_RETRY %u after %zu failures", what, kNarrowLane, rate,
                          retries, narrow.output->records.size());
    }
    return 0;
}


constexpr int kNoiseLane = 2;
constexpr int kStallLane = 7;
constexpr unsigned kStallBursts = 14;
const int kSixLanes[] = {0, 1, 3, 4, 5, 6};

// top_eight_isolation carriers in scenario order, the stalled lane's last
const unsigned kIsolationClasses[] = {k32apsk, kBpsk, k8psk, k64qam, k8psk, k8psk, k32apsk};

// empty band of 90 bins (D = 16)
constexpr double kNoiseOffsetHz = 150e6;
constexpr unsigned kNoiseBandwidth = 90;

struct IsolationRun {
    std::vector<LaneState> lanes;
    uint64_t end_beat = 0;
    uint64_t stall_begin = 0;
    uint64_t stall_end = 0;
    unsigned drops_before_resume = 0;
    unsigned left_run = 0;
    long cycles = 0;

    LaneState* find(int lane) {
        for (LaneState& state : lanes) {
            if (state.plan.lane == lane) return &state;
        }
        return nullptr;
    }
};

std::vector<LanePlan> isolation_plans(bool eight) {
    std::vector<LanePlan> plans;
    for (int lane = 0; lane < kLanes; ++lane) {
        const bool six = lane != kNoiseLane && lane != kStallLane;
        if (!six && !eight) continue;
        LanePlan plan;
        plan.lane = lane;
        plan.ring_base = 4 * unsigned(lane);
        plan.weight_lane = 1 + unsigned(lane) % 3;
        plan.weight_dma = 1 + unsigned(lane);
        if (lane == kNoiseLane) {
            plan.automatic = false;
            plan.offset_hz = kNoiseOffsetHz;
            plan.bandwidth = kNoiseBandwidth;
        }
        if (lane == kStallLane) plan.log2_size = 4;
        plans.push_back(plan);
    }
    return plans;
}

// The ADC stream has no valid gaps, so that the first table, and with it the claims and T0 of the six lanes,
// come at the same beat with and without the other two lanes.
void run_isolation(TopBench& bench, const Scenario& scenario, const tkd_block::GlobalSettings& settings,
                   const std::function<void(const AxiWrite&)>& checks, bool eight, uint64_t min_end, IsolationRun& run) {
    const char* what = eight ? "eight lanes" : "six lanes";
    program_block(bench, scenario, settings, 1.0, true);

    for (const LanePlan& plan : isolation_plans(eight)) {
        run.lanes.emplace_back();
        run.lanes.back().plan = plan;
        run.lanes.back().output.reset(new LaneOutput(plan.lane, plan.log2_size));
    }
    attach_outputs(bench, checks, run.lanes);
    for (LaneState& state : run.lanes) start_plan(bench, state);
    const uint32_t det_before = bench.read(0x050);
    bench.result.count_check();
    if (field(det_before, 16, 16) != 0) {
        bench.result.fail("%s: table %u published before the last commit", what, field(det_before, 16, 16));
    }

    LaneState* stalled = run.find(kStallLane);
    enum { kFeeding, kDraining, kStalled, kResumed } phase = kFeeding;
    unsigned resumed_records = 0;
    bool stop = false;
    bool done = false;
    auto round = [&] {
        service_lanes(bench, run.lanes);
        done = true;
        for (LaneState& state : run.lanes) {
            if (state.plan.lane != kNoiseLane && state.plan.lane != kStallLane) done &= state.output->data_bursts() >= 4;
        }
        done &= bench.adc.beats_since_reset >= min_end;
        if (!done && bench.adc.beats_since_reset >= scenario.stream.size()) {
            bench.result.fail("%s: lanes still short of data bursts at the end of the stream", what);
            stop = true;
            return;
        }

        // stall once the lane streams
        if (stalled) {
            const uint32_t status = stalled->trace.status;
            const uint32_t decimation = 4u << dcode_of(status);
            const int now = state_of(status);
            if (phase != kFeeding && ((now != kRun && now != kReclass && now != kDecide) || !field(status, 8, 1))) {
                ++run.left_run;
            }
            if (phase == kFeeding && stalled->output->data_bursts() >= 2) {
                stalled->feeding = false;
                phase = kDraining;
                std::printf("  cycle %ld beat %" PRIu64 ": descriptors of lane %d stop\n", bench.cycle,
                            bench.adc.beats_since_reset, kStallLane);
            } else if (phase == kDraining && bench.read(lane_addr(kStallLane, kRingHead)) == stalled->ring->tail()) {
                phase = kStalled;
                run.stall_begin = bench.adc.beats_since_reset;
                std::printf("  cycle %ld beat %" PRIu64 ": ring of lane %d empty\n", bench.cycle, run.stall_begin,
                            kStallLane);
            } else if (phase == kStalled &&
                       bench.adc.beats_since_reset >= run.stall_begin + uint64_t(kStallBursts) * 1024 * decimation) {
                phase = kResumed;
                run.stall_end = bench.adc.beats_since_reset;
                run.drops_before_resume = bench.read(lane_addr(kStallLane, kCntDrop));
                resumed_records = unsigned(stalled->output->records.size());
                stalled->feeding = true;
                std::printf("  cycle %ld beat %" PRIu64 ": descriptors of lane %d again, %u groups dropped\n",
                            bench.cycle, run.stall_end, kStallLane, run.drops_before_resume);
            }
            done &= phase == kResumed && stalled->output->records.size() >= resumed_records + 8;
        }
    };
    auto records = [&] {
        size_t count = 0;
        for (LaneState& state : run.lanes) count += state.output->records.size();
        return count;
    };
    run_lanes(bench, what, round, [&] { return stop || done; }, records, 1000000);
    run.end_beat = bench.adc.beats_since_reset;
    run.cycles = bench.cycle;
    bench.result.count_check();
    if (bench.adc.position % scenario.stream.size() != run.end_beat % scenario.stream.size()) {
        bench.result.fail("%s: stream position %zu is not beat %" PRIu64, what, bench.adc.position, run.end_beat);
    }
}

void isolation_model(TopBench& bench, const char* what, const Scenario& scenario,
                     const tkd_block::GlobalSettings& settings, IsolationRun& run) {
    tkd_block::AdcSource adc{&scenario.stream.i, &scenario.stream.q, 0};
    tkd_block::BlockModel block(adc, settings);
    std::vector<int> auto_lanes;
    for (const LaneState& state : run.lanes) {
        if (state.plan.automatic) auto_lanes.push_back(state.plan.lane);
    }
    const std::vector<tkd_block::Tuning> claimed = block.claim_lanes(auto_lanes, 1);
    for (LaneState& state : run.lanes) {
        const int lane = state.plan.lane;
        tkd_block::Tuning tuning;
        uint64_t earliest = state.commit_beat;
        if (state.plan.automatic) {
            const size_t index = size_t(std::find(auto_lanes.begin(), auto_lanes.end(), lane) - auto_lanes.begin());
            tuning = claimed[index];
            earliest = block.period_end(1);
            state.plan.expected_class = carrier_class(scenario.truth, kIsolationClasses, tuning.word);
            bench.result.count_check();
            if (tuning.entry < 0) {
                bench.result.fail("%s lane %d: the model finds no entry to claim", what, lane);
                continue;
            }
        } else {
            tuning = tkd_block::tune_fixed(bank_of(state.plan), state.floor);
        }
        uint64_t t0 = 0;
        if (!lane_t0(bench, what, state, earliest, t0)) continue;
        tkd_block::LaneModel& model = block.lane(unsigned(lane));
        model.tune(bank_of(state.plan), tuning, t0);
        block.run_lane(unsigned(lane), run.end_beat);
        const ModelMatch match = compare_with_model(bench, what, lane, model, *state.output);
        const int64_t margin = check_analyses(bench, what, state, model);
        std::printf("  lane %d: SAMPLE_COUNT of %zu closed bursts adds to %" PRIu64 ", the model delivers %" PRIu64
                    " lane samples to the same bursts\n", lane, match.records, match.samples, match.model_samples);
        std::printf("  %s, lane %d: D %u T0 %" PRIu64 ", %zu records for %zu bursts, %u data, %zu LLR bytes equal to "
                    "the model, class %s (carrier %s), %zu analyses ended %" PRId64 " beats or more before their "
                    "anchor\n",
                    what, lane, model.decimation(), t0, match.records, match.bursts, state.output->data_bursts(),
                    match.llr_bytes, tkd_block::class_name(data_class(*state.output)),
                    state.plan.automatic ? tkd_block::class_name(state.plan.expected_class) : "noise",
                    state.trace.analyses.size(), margin);
        bench.result.count_check();
        if (match.mismatched) bench.result.fail("%s lane %d: %u records differ from the model", what, lane, match.mismatched);

        // every carrier lane ends in RUN with its carrier's class
        if (state.plan.automatic) {
            const uint32_t status = state.trace.status;
            const unsigned cls = data_class(*state.output);
            bench.result.count_check();
            if (state_of(status) != kRun || class_of(status) != state.plan.expected_class ||
                cls != state.plan.expected_class) {
                bench.result.fail("%s lane %d: STATUS 0x%08x at the last poll and class %s in the last data record, "
                                  "RUN with class %s expected", what, lane, status, tkd_block::class_name(cls),
                                  tkd_block::class_name(state.plan.expected_class));
            }
        }

        // bursts and records of the stall
        if (lane == kStallLane && run.stall_end) {
            unsigned inside = 0;
            for (const tkd_block::Burst& burst : model.bursts()) {
                const uint64_t end = model.timestamp(burst.record.first_seq + burst.record.sample_count);
                inside += end >= run.stall_begin && end < run.stall_end;
            }
            std::map<uint32_t, uint64_t> ends;
            for (const tkd_block::Burst& burst : model.bursts()) {
                ends[burst.record.first_seq] = model.timestamp(burst.record.first_seq + burst.record.sample_count);
            }

            // no record is written during the stall, so only the last entry taken in it can be open and merge
            unsigned records = 0;
            unsigned merged_early = 0;
            bool last_merged = false;
            for (const LaneOutput::Seen& seen : state.output->records) {
                const uint64_t first_end = ends.count(seen.record.first_seq) ? ends[seen.record.first_seq] : 0;
                if (first_end < run.stall_begin || first_end >= run.stall_end) continue;
                ++records;
                merged_early += last_merged;
                last_merged = seen.record.merged;
            }
            std::printf("  lane %d: %u bursts end inside the stall, %u records start there, the last one %s\n", lane,
                        inside, records, last_merged ? "merged" : "not merged");
            bench.result.count_check();
            if (inside <= 4) bench.result.fail("lane %d: only %u bursts inside the stall", lane, inside);
            bench.result.count_check();
            if (records > 4 || !last_merged || merged_early) {
                bench.result.fail("lane %d: %u records for bursts of the stall, %u merged before the last, last merged %d",
                                  lane, records, merged_early, last_merged);
            }
        }
    }
}

int test_eight_isolation(TopBench& bench) {
    const auto started = std::chrono::steady_clock::now();
    Scenario scenario = load_scenario(bench, "top_eight_isolation");
    if (!scenario.loaded) return 1;
    const tkd_block::GlobalSettings settings = compared_settings(1, 0x080, 4);

    const auto checks = bench.memory.on_write;
    IsolationRun eight;
    run_isolation(bench, scenario, settings, checks, true, 0, eight);
    const double eight_seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  eight lanes: %ld cycles, %" PRIu64 " beats, %.0f s\n", eight.cycles, eight.end_beat, eight_seconds);
    const uint32_t noise_retries = bench.read(lane_addr(kNoiseLane, kCntRetry));
    const uint32_t stall_drops = bench.read(lane_addr(kStallLane, kCntDrop));
    std::vector<uint32_t> overflows;
    for (int lane = 0; lane < kLanes; ++lane) overflows.push_back(bench.read(lane_addr(lane, kCntOverflow)));
    isolation_model(bench, "eight lanes", scenario, settings, eight);

    // noise lane
    LaneState& noise = *eight.find(kNoiseLane);
    unsigned noise_data = 0;
    for (const LaneOutput::Written& written : noise.output->completions) {
        noise_data += !parse_completion(written.descriptor).record;
    }
    bool noise_classified = false;
    for (const auto& entry : noise.trace.states) noise_classified |= entry.first >= kAcquire && entry.first <= kReclass;
    std::printf("  lane %d (noise): %zu records, %u data descriptors, CNT_RETRY %u, capture starts", kNoiseLane,
                noise.output->records.size(), noise_data, noise_retries);
    for (const LaneOutput::Seen& seen : noise.output->records) std::printf(" %u", seen.record.first_seq);
    std::printf("\n");
    bench.result.count_check();
    if (noise.output->records.size() < 4 || noise_data != 0 || noise_classified ||
        noise_retries < noise.output->records.size()) {
        bench.result.fail("noise lane: %zu records, %u data descriptors, classified %d, %u retries",
                          noise.output->records.size(), noise_data, noise_classified, noise_retries);
    }
    for (const LaneOutput::Seen& seen : noise.output->records) {
        const Record& r = seen.record;
        bench.result.count_check();
        if (!r.acquisition || !r.error || r.symbol_count || r.sample_count || r.cls) {
            bench.result.fail("noise lane record burst %u epoch %u: ACQUISITION %d ERROR %d SYMBOL_COUNT %u CLASS %u",
                              r.burst, r.epoch, r.acquisition, r.error, r.symbol_count, r.cls);
        }
    }

    // stalled lane
    LaneState& stalled = *eight.find(kStallLane);
    uint64_t dropped = 0;
    unsigned merged = 0;
    unsigned widest = 0;
    unsigned epochs = 0;
    unsigned last_epoch = 99;
    for (const LaneOutput::Seen& seen : stalled.output->records) {
        dropped += seen.record.drop_count;
        merged += seen.record.merged;
        widest = std::max(widest, seen.record.burst_count);
        if (seen.record.epoch != last_epoch) ++epochs;
        last_epoch = seen.record.epoch;
    }
    unsigned clean_after = 0;
    for (size_t k = stalled.output->records.size(); k-- > 0;) {
        const Record& r = stalled.output->records[k].record;
        if (r.truncated || r.merged || r.acquisition) break;
        ++clean_after;
    }
    std::printf("  lane %d (stalled): ring empty at beat %" PRIu64 ", descriptors again at %" PRIu64 ", CNT_DROP %u, "
                "DROP_COUNT sum %" PRIu64 ", %u merged records, widest BURST_COUNT %u, %u clean records at the end, "
                "%u polls outside RUN with LOCK\n",
                kStallLane, eight.stall_begin, eight.stall_end, stall_drops, dropped, merged, widest, clean_after,
                eight.left_run);
    bench.result.count_check();
    if (!eight.stall_end) bench.result.fail("stalled lane: the stall never started or never ended");
    bench.result.count_check();
    if (stall_drops == 0 || stall_drops != dropped) {
        bench.result.fail("stalled lane: CNT_DROP %u, DROP_COUNT sum %" PRIu64, stall_drops, dropped);
    }
    bench.result.count_check();
    if (merged == 0 || widest < 2) bench.result.fail("stalled lane: no merged record");
    bench.result.count_check();
    if (clean_after < 3) bench.result.fail("stalled lane: %u clean records after the stall", clean_after);
    bench.result.count_check();
    if (eight.left_run || epochs != 1) {
        bench.result.fail("stalled lane: %u polls outside RUN with LOCK, %u epochs", eight.left_run, epochs);
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        bench.result.count_check();
        if (overflows[lane]) bench.result.fail("eight lanes, lane %d: CNT_OVERFLOW %u", lane, overflows[lane]);
    }

    IsolationRun six;
    run_isolation(bench, scenario, settings, checks, false, eight.end_beat, six);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  six lanes: %ld cycles, %" PRIu64 " beats, both runs %.0f s\n", six.cycles, six.end_beat, seconds);
    isolation_model(bench, "six lanes", scenario, settings, six);

    // six lanes, byte for byte
    for (int lane : kSixLanes) {
        const LaneOutput& a = *eight.find(lane)->output;
        const LaneOutput& b = *six.find(lane)->output;
        const size_t common = std::min(a.completions.size(), b.completions.size());
        size_t bytes = 0;
        size_t differ = common;
        for (size_t k = 0; k < common && differ == common; ++k) {
            if (a.completions[k].descriptor != b.completions[k].descriptor || a.completions[k].bytes != b.completions[k].bytes) {
                differ = k;
            }
            bytes += a.completions[k].bytes.size();
        }
        unsigned data_bursts = 0;
        for (size_t k = 0; k < a.records.size() && k < b.records.size(); ++k) data_bursts += !a.records[k].record.acquisition;
        std::printf("  lane %d: %zu and %zu completions, the first %zu compared (%zu buffer bytes), %u data bursts\n",
                    lane, a.completions.size(), b.completions.size(), common, bytes, data_bursts);
        bench.result.count_check();
        if (differ != common) {
            const Completion ca = parse_completion(a.completions[differ].descriptor);
            const Completion cb = parse_completion(b.completions[differ].descriptor);
            bench.result.fail("lane %d: completion %zu differs between the runs (burst %u and %u, bytes %u and %u, "
                              "record %d and %d)", lane, differ, ca.burst, cb.burst, ca.bytes, cb.bytes, ca.record,
                              cb.record);
        }
        bench.result.count_check();
        if (data_bursts < 3) bench.result.fail("lane %d: only %u data bursts in both runs", lane, data_bursts);
    }
    return 0;
}

}  // namespace

namespace {
const TopTestAdd kEightAuto("top_eight_auto", test_eight_auto, 6000000, 2000);
const TopTestAdd kEightRolloff01("top_eight_rolloff01", test_eight_rolloff01, 6000000, 200);
const TopTestAdd kEightIsolation("top_eight_isolation", test_eight_isolation, 4000000, 2000);
}  // namespace
