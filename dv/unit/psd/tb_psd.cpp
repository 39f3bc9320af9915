#include <algorithm>
#include <cmath>
#include <fstream>
#include <functional>
#include <queue>
#include <sstream>

#include "Vtkd_psd.h"
#include "tb_common.h"
#include "tkd_psd_model.h"
#include "tkd_regs.h"

namespace {

constexpr int kPoints = 4096;
constexpr int kEntries = 16;
constexpr long kLatency = 4133;
constexpr long kSettingPoint = 2085;
constexpr int kPublishAfterStart = 4120;
constexpr long kCoreDelay = 6;
constexpr double kFs = 450e6;
constexpr double kBinHz = kFs / kPoints;

unsigned to_units(double db) { return unsigned(std::lround(db / (10 * std::log10(2.0)) * 64)); }

template <std::size_t N>
unsigned wide_bits(const VlWide<N>& port, int lsb, int width) {
    unsigned value = 0;
    for (int b = 0; b < width; ++b) {
        const int index = lsb + b;
        value |= unsigned((port[index / 32] >> (index % 32)) & 1u) << b;
    }
    return value;
}

struct Settings {
    bool enable = true;
    unsigned fcode = 0;
    TkdPsdThresholds thresholds;
};

struct Stream {
    std::vector<int> i;
    std::vector<int> q;
};

struct ObservedPass {
    long start = 0;
    std::vector<unsigned> bins;
    std::vector<unsigned> power;
};

struct Publish {
    long cycle = 0;
    TkdPsdTable table;
};

using SettingsSource = std::function<Settings(long sample, long cycle)>;

class PsdBench {
  public:
    PsdBench(VerilatedContext* context, TbResult& result)
        : context_(context), result_(result), dut_(new Vtkd_psd(context)) {}

    ~PsdBench() { dut_->final(); }

    // one segment from reset: the stream with random gaps, then idle cycles, or cut by the next reset
    void run(const Stream& stream, const SettingsSource& source, int gap_percent, std::mt19937_64& rng,
             long reset_at = -1, int reset_cycles = 3) {
        reset(reset_cycles);
        segment_stream_ = &stream;
        segment_start_ = cycle_;
        sample_cycles_.clear();
        cycle_settings_.clear();
        long sample = 0;
        const long samples = reset_at >= 0 ? reset_at : long(stream.i.size());
        while (sample < samples) {
            const bool valid = int(rng() % 100) >= gap_percent;
            const Settings settings = source(sample, cycle_ - segment_start_);
            if (valid) sample_cycles_.push_back(cycle_);
            step(valid, valid ? stream.i[sample] : int(rng() % 4096) - 2048, valid ? stream.q[sample] : 0, settings);
            if (valid) ++sample;
        }
        if (reset_at < 0) {
            for (int c = 0; c < 5000; ++c) step(false, 0, 0, source(sample, cycle_ - segment_start_));
        }
        close_segment();
    }

    // tables seen at the ports at every expected publish, over all segments
    const std::vector<Publish>& publishes() const { return publishes_; }
    long passes_checked() const { return passes_checked_; }
    long cancelled_updates() const { return cancelled_updates_; }

  private:
    void reset(int cycles) {
        dut_->rst_n = 1;
        dut_->eval();
        dut_->rst_n = 0;
        for (int c = 0; c < cycles; ++c) {
            dut_->adc_tvalid = c & 1;
            dut_->adc_tdata = 0x5a5a5a;
            dut_->clk = 0;
            dut_->eval();
            check_reset_outputs();
            dut_->clk = 1;
            dut_->eval();
            context_->timeInc(1);
            ++cycle_;
        }
        dut_->rst_n = 1;
        observed_.clear();
        current_ = ObservedPass();
        in_pass_ = false;
        last_table_ = TkdPsdTable();
        table_changes_.clear();
        pulses_.clear();
    }

    void check_reset_outputs() {
        const TkdPsdTable table = read_table();
        result_.count_check();
        if (!(table == TkdPsdTable()) || dut_->psd_det_pulse || dut_->psd_spec_valid) {
            result_.fail("cycle %ld: outputs not cleared in reset", cycle_);
        }
    }

    TkdPsdTable read_table() {
        TkdPsdTable table;
        table.count = dut_->psd_det_count;
        table.overflow = dut_->psd_det_overflow;
        table.floor = dut_->psd_floor;
        table.floor_valid = dut_->psd_floor_valid;
        for (int e = 0; e < kEntries; ++e) {
            table.entries[e].center = wide_bits(dut_->psd_det_center, 12 * e, 12);
            table.entries[e].width = wide_bits(dut_->psd_det_width, 13 * e, 13);
            table.entries[e].power = wide_bits(dut_->psd_det_power, 12 * e, 12);
        }
        return table;
    }

    void step(bool valid, int i, int q, const Settings& settings) {
        dut_->adc_tvalid = valid;
        dut_->adc_tdata = (uint32_t(q & 0xfff) << 12) | uint32_t(i & 0xfff);
        dut_->reg_psd_enable = settings.enable;
        dut_->reg_psd_fcode = settings.fcode;
        dut_->reg_psd_on_th = settings.thresholds.on;
        dut_->reg_psd_off_th = settings.thresholds.off;
        dut_->reg_psd_dip = settings.thresholds.dip;
        dut_->reg_psd_min_width = settings.thresholds.min_width;
        cycle_settings_.push_back(settings);
        dut_->clk = 0;
        dut_->eval();
        observe();
        dut_->clk = 1;
        dut_->eval();
        context_->timeInc(1);
        ++cycle_;
    }

    void observe() {
        // spectrum stream, 4096 consecutive cycles per pass
        if (dut_->psd_spec_valid) {
            if (!in_pass_) {
                in_pass_ = true;
                current_ = ObservedPass();
                current_.start = cycle_;
            }
            current_.bins.push_back(dut_->psd_spec_bin);
            current_.power.push_back(dut_->psd_spec_power);
            if (current_.bins.size() == kPoints) {
                observed_.push_back(current_);
                in_pass_ = false;
            }
        } else if (in_pass_) {
            result_.fail("cycle %ld: spectrum stream stopped after %zu bins", cycle_, current_.bins.size());
            in_pass_ = false;
        }

        // published outputs change only together, in one cycle
        const TkdPsdTable table = read_table();
        if (!(table == last_table_)) {
            table_changes_.push_back({cycle_, table});
            last_table_ = table;
        }
        if (dut_->psd_det_pulse) pulses_.push_back(cycle_);
    }

    const Settings& settings_in(long cycle) const { return cycle_settings_[cycle - segment_start_]; }

    // core cycle of an adc sample, and whether the sample was fed before the segment ended
    bool core_cycle(long sample, long* cycle) const {
        if (sample >= long(sample_cycles_.size())) return false;
        *cycle = sample_cycles_[sample] + kCoreDelay;
        return true;
    }

    enum EventKind { kClear = 0, kFloorUpdate = 1, kFrameStart = 2, kPassStart = 3 };

    struct Event {
        long cycle;
        EventKind kind;
        long index;
        bool operator>(const Event& other) const {
            return cycle != other.cycle ? cycle > other.cycle : kind > other.kind;
        }
    };

    struct ExpectedPass {
        long t0;
        TkdPsdPass pass;
        bool cancelled = false;
    };

    // replays the segment through the model in cycle order and compares pass by pass
    void close_segment() {
        const long end = cycle_;
        TkdPsdModel model;
        std::priority_queue<Event, std::vector<Event>, std::greater<Event>> events;
        std::vector<ExpectedPass> passes;

        for (long f = 0;; ++f) {
            long first;
            if (!core_cycle(f * kPoints + kLatency, &first)) break;
            events.push({first + 2, kFrameStart, f});
        }
        while (!events.empty()) {
            const Event event = events.top();
            events.pop();
            if (event.cycle >= end) break;
            if (event.kind == kClear) {
                model.clear_floor();
            } else if (event.kind == kFloorUpdate) {
                if (!passes[event.index].cancelled) model.update_floor(passes[event.index].pass.floor_estimate);
            } else if (event.kind == kFrameStart) {
                const long f = event.index;
                const Settings& settings = settings_in(event.cycle);
                if (!settings.enable) {
                    // the flag clears at the end of the next cycle and cancels a floor update in flight
                    events.push({event.cycle + 2, kClear, 0});
                    for (ExpectedPass& pass : passes) {
                        if (event.cycle + 1 >= pass.t0 && event.cycle + 1 <= pass.t0 + 4360 && !pass.cancelled) {
                            pass.cancelled = true;
                            ++cancelled_updates_;
                        }
                    }
                }
                std::vector<int> i(segment_stream_->i.begin() + f * kPoints, segment_stream_->i.begin() + (f + 1) * kPoints);
                std::vector<int> q(segment_stream_->q.begin() + f * kPoints, segment_stream_->q.begin() + (f + 1) * kPoints);
                long last;
                if (model.output_frame(model.frame_power(i, q), settings.enable, settings.fcode) &&
                    core_cycle(f * kPoints + kLatency + kPoints - 1, &last)) {
                    events.push({last + 2 + 11, kPassStart, 0});
                }
            } else {
                ExpectedPass expected;
                expected.t0 = event.cycle;
                model.start_pass(settings_in(event.cycle).thresholds, &expected.pass);
                passes.push_back(expected);
                events.push({event.cycle + 4361, kFloorUpdate, long(passes.size() - 1)});
            }
        }

        // passes that finish their stream before the segment ends
        std::vector<const ExpectedPass*> complete;
        for (const ExpectedPass& pass : passes) {
            if (pass.t0 + 7 + kPoints - 1 < end) complete.push_back(&pass);
        }
        result_.count_check();
        if (observed_.size() != complete.size()) {
            result_.fail("%zu passes seen, %zu expected", observed_.size(), complete.size());
        }
        std::vector<long> publish_cycles;
        for (size_t p = 0; p < std::min(observed_.size(), complete.size()); ++p) {
            const ObservedPass& seen = observed_[p];
            const ExpectedPass& want = *complete[p];
            result_.count_check();
            if (seen.start != want.t0 + 7) result_.fail("pass %zu: stream starts in cycle %ld, expected %ld", p, seen.start, want.t0 + 7);
            int mismatches = 0;
            for (int j = 0; j < kPoints; ++j) {
                result_.count_check();
                if (seen.bins[j] != want.pass.bins[j] || seen.power[j] != want.pass.power[j]) {
                    if (mismatches++ < 4) {
                        result_.fail("pass %zu step %d: bin %u power %u, expected bin %u power %u", p, j, seen.bins[j],
                                     seen.power[j], want.pass.bins[j], want.pass.power[j]);
                    }
                }
            }
            ++passes_checked_;
            const long publish_cycle = want.t0 + kPublishAfterStart;
            if (!want.pass.published || publish_cycle >= end) continue;
            publish_cycles.push_back(publish_cycle);
            const TkdPsdTable at_publish = table_at(publish_cycle);
            result_.count_check();
            if (!(at_publish == want.pass.table)) {
                result_.fail("pass %zu: table in cycle %ld differs from the model", p, publish_cycle);
                print_table("seen", at_publish);
                print_table("expected", want.pass.table);
            }
            result_.count_check();
            if (std::find(pulses_.begin(), pulses_.end(), publish_cycle) == pulses_.end()) {
                result_.fail("pass %zu: no psd_det_pulse in cycle %ld", p, publish_cycle);
            }
            publishes_.push_back({publish_cycle, at_publish});
        }

        // every change of the published outputs and every pulse belongs to a publish
        for (const auto& change : table_changes_) {
            result_.count_check();
            if (std::find(publish_cycles.begin(), publish_cycles.end(), change.cycle) == publish_cycles.end()) {
                result_.fail("cycle %ld: published outputs changed outside a publish", change.cycle);
            }
        }
        for (long pulse : pulses_) {
            result_.count_check();
            if (std::find(publish_cycles.begin(), publish_cycles.end(), pulse) == publish_cycles.end()) {
                result_.fail("cycle %ld: psd_det_pulse without a publish", pulse);
            }
        }
    }

    TkdPsdTable table_at(long cycle) const {
        TkdPsdTable table;
        for (const auto& change : table_changes_) {
            if (change.cycle <= cycle) table = change.table;
        }
        return table;
    }

    static void print_table(const char* label, const TkdPsdTable& table) {
        std::printf("    %s: count %u overflow %d floor %u valid %d\n", label, table.count, int(table.overflow), table.floor,
                    int(table.floor_valid));
        for (unsigned e = 0; e < table.count && e < kEntries; ++e) {
            std::printf("      centre %u width %u power %u\n", table.entries[e].center, table.entries[e].width,
                        table.entries[e].power);
        }
    }

    struct Change {
        long cycle;
        TkdPsdTable table;
    };

    VerilatedContext* context_;
    TbResult& result_;
    std::unique_ptr<Vtkd_psd> dut_;
    long cycle_ = 0;
    long segment_start_ = 0;
    const Stream* segment_stream_ = nullptr;
    std::vector<long> sample_cycles_;
    std::vector<Settings> cycle_settings_;
    std::vector<ObservedPass> observed_;
    ObservedPass current_;
    bool in_pass_ = false;
    std::vector<Publish> publishes_;
    long passes_checked_ = 0;
    long cancelled_updates_ = 0;
    TkdPsdTable last_table_;
    std::vector<Change> table_changes_;
    std::vector<long> pulses_;
};

// settings that change only at input samples 4096 g + 2085, far from every point where they are sampled
SettingsSource by_sample(const std::vector<Settings>& schedule) {
    return [schedule](long sample, long) {
        long point = sample < kSettingPoint ? 0 : (sample - kSettingPoint) / kPoints;
        if (point >= long(schedule.size())) point = long(schedule.size()) - 1;
        return schedule[point];
    };
}

// scenario streams and their carriers, written by tkd_channel.py
struct Carrier {
    double offset = 0;
    double rate = 0;
    double rolloff = 0;
    double power_db = 0;
};

struct Scenario {
    Stream stream;
    double noise_db = -300;
    std::vector<Carrier> carriers;
    bool loaded = false;
};

Scenario load(const std::string& name) {
    Scenario scenario;
    const std::string base = tb_case_dir() + "/" + name;
    std::ifstream data(base + ".bin", std::ios::binary);
    std::ifstream truth(base + ".txt");
    if (!data || !truth) return scenario;
    int16_t pair[2];
    while (data.read(reinterpret_cast<char*>(pair), sizeof(pair))) {
        scenario.stream.i.push_back(pair[0]);
        scenario.stream.q.push_back(pair[1]);
    }
    std::string line;
    while (std::getline(truth, line)) {
        std::istringstream fields(line);
        std::string key;
        fields >> key;
        if (key == "noise") fields >> scenario.noise_db;
        if (key == "carrier") {
            Carrier carrier;
            fields >> carrier.offset >> carrier.rate >> carrier.rolloff >> carrier.power_db;
            scenario.carriers.push_back(carrier);
        }
    }
    scenario.loaded = !scenario.stream.i.empty();
    return scenario;
}

// 25th percentile of the mean of F unit exponentials
double gamma_quartile(int frames) {
    auto cdf = [&](double x) {
        double term = 1, sum = 1;
        for (int k = 1; k < frames; ++k) {
            term *= frames * x / k;
            sum += term;
        }
        return 1 - std::exp(-frames * x) * sum;
    };
    double low = 0, high = 1;
    for (int n = 0; n < 60; ++n) {
        const double mid = (low + high) / 2;
        (cdf(mid) < 0.25 ? low : high) = mid;
    }
    return low;
}

// expected noise bin power P from the window and scaling: sum of w^2 is 1536, P drops 14 bits
double noise_bin_power(double noise_db) { return std::pow(10, noise_db / 10) * 2048.0 * 2048.0 * 1536.0 / 16384.0; }

// edges where carrier plus noise crosses a level above the floor, raised-cosine skirt
double expected_width_bins(const Carrier& carrier, double noise_db, int frames, double level_db) {
    const double density = std::pow(10, (carrier.power_db - noise_db) / 10) * kFs / carrier.rate;
    const double ratio = (gamma_quartile(frames) * std::pow(10, level_db / 10) - 1) / density;
    const double beta = carrier.rolloff;
    double edge;
    if (ratio >= 1) return 0;
    if (ratio <= 0) return kPoints;
    edge = (1 - beta) / 2 + beta / M_PI * std::acos(2 * ratio - 1);
    return 2 * edge * carrier.rate / kBinHz;
}

double center_bins(const TkdPsdEntry& entry) {
    const int signed_center = entry.center >= 2048 ? int(entry.center) - 4096 : int(entry.center);
    return signed_center;
}

void print_entries(const TkdPsdTable& table) {
    for (unsigned e = 0; e < table.count && e < kEntries; ++e) {
        std::printf("    entry %u: centre %.0f width %u\n", e, center_bins(table.entries[e]), table.entries[e].width);
    }
}

struct Detection {
    double center;
    double width;
};

std::vector<Detection> detections(const TkdPsdTable& table) {
    std::vector<Detection> list;
    for (unsigned e = 0; e < table.count && e < kEntries; ++e) list.push_back({center_bins(table.entries[e]), double(table.entries[e].width)});
    return list;
}

// a detection matches a carrier when centre and width fall in the stated tolerances
bool check_carrier(TbResult& result, const std::vector<Detection>& found, const Carrier& carrier, double noise_db,
                   int frames, double off_db) {
    const double center = carrier.offset / kBinHz;
    const double width = expected_width_bins(carrier, noise_db, frames, off_db);
    const double center_tolerance = 2 + 0.02 * width;
    const double width_tolerance = 4 + 0.03 * width;
    for (const Detection& d : found) {
        if (std::fabs(d.center - center) <= center_tolerance) {
            result.count_check();
            std::printf("  carrier at %.1f bins: centre %.0f, width %.0f (expected %.1f +- %.1f)\n", center, d.center,
                        d.width, width, width_tolerance);
            if (std::fabs(d.width - width) > width_tolerance) {
                result.fail("carrier at %.1f bins: width %.0f, expected %.1f", center, d.width, width);
            }
            return true;
        }
    }
    result.count_check();
    result.fail("carrier at %.1f bins (width %.1f) not detected", center, width);
    return false;
}

std::vector<Settings> constant_schedule(int points, unsigned fcode, double on_db, double off_db, double dip_db,
                                        unsigned min_width) {
    Settings settings;
    settings.fcode = fcode;
    settings.thresholds = {to_units(on_db), to_units(off_db), to_units(dip_db), min_width};
    return std::vector<Settings>(points, settings);
}

int missing(TbResult& result, const std::string& name) {
    result.fail("scenario %s not generated", name.c_str());
    return result.finish(1);
}

// published tables of a scenario run at one setting, checked against the model on the way
std::vector<TkdPsdTable> run_scenario(VerilatedContext* context, TbResult& result, const Scenario& scenario,
                                      const std::vector<Settings>& schedule, uint64_t seed) {
    std::mt19937_64 rng(seed);
    PsdBench bench(context, result);
    bench.run(scenario.stream, by_sample(schedule), 10, rng);
    std::vector<TkdPsdTable> tables;
    for (const auto& publish : bench.publishes()) tables.push_back(publish.table);
    result.count_check();
    if (tables.empty()) result.fail("no table published");
    return tables;
}

constexpr double kOnDb = 20;
constexpr double kOffDb = 6;
constexpr double kDipDb = 8;
constexpr unsigned kMinWidth = 8;

// a dip depth no spectrum reaches, for tests at short averaging where the in-band ripple is large
constexpr double kNoSplitDb = 48;

int test_carriers(VerilatedContext* context, uint64_t seed, const std::string& name, int expected_count,
                  unsigned fcode, double dip_db) {
    TbResult result(context, name);
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const int points = int(scenario.stream.i.size() / kPoints) + 1;
    const auto tables = run_scenario(context, result, scenario, constant_schedule(points, fcode, kOnDb, kOffDb, dip_db, kMinWidth), seed);
    if (tables.empty()) return result.finish(1);
    const TkdPsdTable& table = tables.back();
    const auto found = detections(table);
    result.count_check();
    if (int(table.count) != expected_count) result.fail("%u entries, %d expected", table.count, expected_count);
    for (const Carrier& carrier : scenario.carriers) check_carrier(result, found, carrier, scenario.noise_db, 2 << fcode, kOffDb);
    return result.finish(kPoints);
}

// two carriers with a dip above the off level are split at the dip
int test_adjacent(VerilatedContext* context, uint64_t seed) {
    const std::string name = "psd_adjacent";
    TbResult result(context, name);
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const unsigned fcode = 3;
    const int points = int(scenario.stream.i.size() / kPoints) + 1;
    const auto tables = run_scenario(context, result, scenario, constant_schedule(points, fcode, kOnDb, kOffDb, kDipDb, kMinWidth), seed);
    if (tables.empty()) return result.finish(1);
    const TkdPsdTable& table = tables.back();
    const auto found = detections(table);
    result.count_check();
    if (table.count != 2) {
        result.fail("%u entries, 2 expected", table.count);
        return result.finish(1);
    }
    const double low = scenario.carriers[0].offset / kBinHz, high = scenario.carriers[1].offset / kBinHz;
    const double middle = (low + high) / 2;
    const double low_end = found[0].center + (found[0].width - 1) / 2;
    const double high_start = found[1].center - (found[1].width - 1) / 2;
    std::printf("  split between %.0f and %.0f, carriers at %.1f and %.1f\n", low_end, high_start, low, high);

    // the split lies at the dip minimum, within three bins of the midpoint between the carriers
    result.count_check();
    if (std::fabs(low_end - middle) > 3 || std::fabs(high_start - 1 - low_end) > 1.5) result.fail("split at %.0f, midpoint %.1f", low_end, middle);
    result.count_check();
    if (found[0].center - (found[0].width - 1) / 2 > low - 60 || found[1].center + (found[1].width - 1) / 2 < high + 60) {
        result.fail("outer edges do not cover the carriers");
    }
    return result.finish(kPoints);
}

unsigned reg_field(uint32_t value, unsigned lsb, unsigned width) { return (value >> lsb) & ((1u << width) - 1); }

double to_db(unsigned units) { return units * 10 * std::log10(2.0) / 64; }

// every published table of a scenario holds exactly its carriers, one entry each
int test_every_table(VerilatedContext* context, uint64_t seed, const std::string& test, const std::string& name,
                     const Settings& settings) {
    TbResult result(context, test);
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const int points = int(scenario.stream.i.size() / kPoints) + 1;
    const std::vector<Settings> schedule(points, settings);
    const auto tables = run_scenario(context, result, scenario, schedule, seed);
    const double off_db = to_db(settings.thresholds.off);
    for (size_t t = 0; t < tables.size(); ++t) {
        std::printf("  table %zu: %u entries\n", t, tables[t].count);
        result.count_check();
        if (tables[t].count != scenario.carriers.size()) {
            result.fail("table %zu: %u entries for %zu carriers", t, tables[t].count, scenario.carriers.size());
            print_entries(tables[t]);
            continue;
        }
        const auto found = detections(tables[t]);
        for (const Carrier& carrier : scenario.carriers) {
            check_carrier(result, found, carrier, scenario.noise_db, 2 << settings.fcode, off_db);
        }
    }
    return result.finish(kPoints);
}

// the reset values of PSD_CTRL.FCODE, PSD_THRESHOLD and PSD_SHAPE on two carriers of 180 and 260 bins
int test_reset_values(VerilatedContext* context, uint64_t seed) {
    Settings settings;
    settings.fcode = reg_field(TKD_REG_PSD_CTRL_RST, TKD_REG_PSD_CTRL_FCODE_LSB, TKD_REG_PSD_CTRL_FCODE_W);
    settings.thresholds.on = reg_field(TKD_REG_PSD_THRESHOLD_RST, TKD_REG_PSD_THRESHOLD_ON_LSB, TKD_REG_PSD_THRESHOLD_ON_W);
    settings.thresholds.off =
        reg_field(TKD_REG_PSD_THRESHOLD_RST, TKD_REG_PSD_THRESHOLD_OFF_LSB, TKD_REG_PSD_THRESHOLD_OFF_W);
    settings.thresholds.dip = reg_field(TKD_REG_PSD_SHAPE_RST, TKD_REG_PSD_SHAPE_DIP_LSB, TKD_REG_PSD_SHAPE_DIP_W);
    settings.thresholds.min_width =
        reg_field(TKD_REG_PSD_SHAPE_RST, TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB, TKD_REG_PSD_SHAPE_MIN_WIDTH_W);
    return test_every_table(context, seed, "psd_reset_values", "top_detect_two", settings);
}

// one carrier of 874 bins at 37 dB above the floor, on 20 dB, off 6 dB and dip 8 dB
int test_wide_carrier(VerilatedContext* context, uint64_t seed, unsigned fcode) {
    Settings settings;
    settings.fcode = fcode;
    settings.thresholds = {0x1A9, 0x080, 0x0AA, kMinWidth};
    return test_every_table(context, seed, "psd_wide_" + std::to_string(2 << fcode), "top_detect_wide", settings);
}

// more carriers than entries, the first 16 in frequency order are kept
int test_many(VerilatedContext* context, uint64_t seed) {
    const std::string name = "psd_many";
    TbResult result(context, name);
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const unsigned fcode = 3;
    const int points = int(scenario.stream.i.size() / kPoints) + 1;
    const auto tables = run_scenario(context, result, scenario, constant_schedule(points, fcode, kOnDb, kOffDb, kDipDb, kMinWidth), seed);
    if (tables.empty()) return result.finish(1);
    const TkdPsdTable& table = tables.back();
    result.count_check();
    if (table.count != 16 || !table.overflow) result.fail("count %u overflow %d, expected 16 and 1", table.count, int(table.overflow));
    std::vector<Carrier> sorted = scenario.carriers;
    std::sort(sorted.begin(), sorted.end(), [](const Carrier& a, const Carrier& b) { return a.offset < b.offset; });
    const auto found = detections(table);
    for (size_t e = 0; e < found.size() && e < sorted.size(); ++e) {
        result.count_check();
        if (std::fabs(found[e].center - sorted[e].offset / kBinHz) > 3) {
            result.fail("entry %zu at %.0f, carrier %zu at %.1f", e, found[e].center, e, sorted[e].offset / kBinHz);
        }
    }
    return result.finish(kPoints);
}

// noise only, the floor sits at the quartile of the averaged bin power and nothing is detected
int test_noise(VerilatedContext* context, uint64_t seed) {
    const std::string name = "psd_noise";
    TbResult result(context, name);
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const unsigned fcode = 3;
    const int points = int(scenario.stream.i.size() / kPoints) + 1;
    const auto tables = run_scenario(context, result, scenario, constant_schedule(points, fcode, 10, 6, kDipDb, kMinWidth), seed);
    if (tables.empty()) return result.finish(1);
    const double expected = 64 * std::log2(noise_bin_power(scenario.noise_db) * gamma_quartile(2 << fcode));
    for (const TkdPsdTable& table : tables) {
        std::printf("  floor %u, expected %.1f, %u entries\n", table.floor, expected, table.count);

        // histogram bins are 8 units wide, so allow one bin either side
        result.count_check();
        if (std::fabs(double(table.floor) - expected) > 8) result.fail("floor %u, expected %.1f", table.floor, expected);
        result.count_check();
        if (table.count != 0) result.fail("%u detections in noise", table.count);
    }
    return result.finish(kPoints);
}

// a run starts only at the on level and extends to where the level last crossed the off level
int test_hysteresis(VerilatedContext* context, uint64_t seed) {
    const std::string name = "psd_single";
    TbResult result(context, "psd_hysteresis");
    const Scenario scenario = load(name);
    if (!scenario.loaded) return missing(result, name);
    const unsigned fcode = 1;
    const int period = 2 << fcode;
    const int points = int(scenario.stream.i.size() / kPoints) + 1;

    // thresholds for the pass of the period that ends with frame f come from setting point f + 1
    struct Step {
        double on, off;
    };
    const Step steps[] = {{50, 6}, {50, 6}, {30, 6}, {30, 30}, {50, 30}};
    std::vector<Settings> schedule;
    for (int point = 0; point < points; ++point) {
        const int pass = std::min(4, std::max(0, (point - 1) / period));
        Settings settings;
        settings.fcode = fcode;
        settings.thresholds = {to_units(steps[pass].on), to_units(steps[pass].off), to_units(kNoSplitDb), kMinWidth};
        schedule.push_back(settings);
    }
    const auto tables = run_scenario(context, result, scenario, schedule, seed);
    result.count_check();
    if (tables.size() != 4) {
        result.fail("%zu tables, 4 expected", tables.size());
        return result.finish(1);
    }
    const double carrier_db = scenario.carriers[0].power_db - scenario.noise_db + 10 * std::log10(kFs / scenario.carriers[0].rate);
    std::printf("  carrier %.1f dB above the noise density\n", carrier_db);
    result.count_check();
    if (tables[0].count != 0) result.fail("on above the carrier: %u entries", tables[0].count);
    result.count_check();
    if (tables[3].count != 0) result.fail("on above the carrier, off inside it: %u entries", tables[3].count);
    result.count_check();
    if (tables[1].count != 1 || tables[2].count != 1) {
        result.fail("on inside the carrier: %u and %u entries, 1 expected", tables[1].count, tables[2].count);
        return result.finish(1);
    }
    const auto low_off = detections(tables[1]);
    const auto high_off = detections(tables[2]);
    check_carrier(result, low_off, scenario.carriers[0], scenario.noise_db, period, 6);
    check_carrier(result, high_off, scenario.carriers[0], scenario.noise_db, period, 30);
    result.count_check();
    if (!(low_off[0].width > high_off[0].width)) result.fail("width %g at off 6 dB, %g at off 30 dB", low_off[0].width, high_off[0].width);
    return result.finish(kPoints);
}

// tones, noise, full-scale and zero frames with gaps, enable drops, an fcode change and random thresholds
int test_exact(VerilatedContext* context, uint64_t seed, const std::string& name) {
    TbResult result(context, name);
    std::mt19937_64 rng(seed * 13 + 1);
    const int frames = 48;
    Stream stream;
    double phase = 0, step = 0.01;
    for (int n = 0; n < frames * kPoints; ++n) {
        if (n % kPoints == 0) step = double(rng() % 10000) / 10000.0 * 2 * M_PI;
        phase += step;
        const int noise_i = int(rng() % 301) - 150, noise_q = int(rng() % 301) - 150;
        const int region = (n / kPoints) % 5;
        int i = int(std::lround(1200 * std::cos(phase))) + noise_i;
        int q = int(std::lround(1200 * std::sin(phase))) + noise_q;
        if (region == 3) {
            i = (rng() & 1) ? 2047 : -2048;
            q = (rng() & 1) ? 2047 : -2048;
        }
        if (region == 4) i = q = 0;
        stream.i.push_back(std::max(-2048, std::min(2047, i)));
        stream.q.push_back(std::max(-2048, std::min(2047, q)));
    }
    // thresholds change at random cycles, and enable drops at a frame start after a pass has begun, which
    // cancels its floor update, and at one just before a pass, which clears the flag the pass reads
    Settings settings;
    settings.thresholds = {to_units(10), to_units(3), to_units(3), 1};
    std::mt19937_64 settings_rng(seed * 13 + 3);
    auto source = [&](long sample, long) {
        if (settings_rng() % 3000 == 0) {
            if (settings_rng() % 3 == 0) {
                settings.thresholds = {to_units(10), to_units(3), to_units(3), 1};
            } else {
                settings.thresholds = {unsigned(settings_rng() % 1024), unsigned(settings_rng() % 400),
                                       unsigned(settings_rng() % 300), unsigned(settings_rng() % 40)};
            }
        }
        auto near = [&](long frame) { return std::labs(sample - (frame * kPoints + kLatency)) < 2000; };
        settings.enable = !(near(7) || near(14) || near(35));
        settings.fcode = sample < 20 * kPoints + kSettingPoint ? 0 : 1;
        return settings;
    };
    PsdBench bench(context, result);
    bench.run(stream, source, 25, rng);

    // without gaps the frame start after the pass start falls inside its floor update window
    bench.run(stream, source, 0, rng);
    std::printf("  exact: %ld passes, %zu tables, %ld floor updates cancelled by an enable drop\n", bench.passes_checked(),
                bench.publishes().size(), bench.cancelled_updates());
    result.count_check();
    if (bench.publishes().size() < 8) result.fail("only %zu tables published", bench.publishes().size());
    result.count_check();
    if (bench.cancelled_updates() < 1) result.fail("no enable drop met a floor update in flight");
    return result.finish(kPoints * 6);
}

// the longest period at full scale for the 40-bit accumulator, then 64 frames against that floor
int test_long(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "psd_long");
    std::mt19937_64 rng(seed * 13 + 4);
    const int frames = 256 + 64 + 3;
    Stream stream;
    for (int n = 0; n < frames * kPoints; ++n) {
        stream.i.push_back((rng() % 8) ? int(rng() % 4096) - 2048 : 2047);
        stream.q.push_back((rng() % 8) ? int(rng() % 4096) - 2048 : -2048);
    }
    std::vector<Settings> schedule(frames + 1);
    for (int point = 0; point <= frames; ++point) {
        schedule[point].fcode = point < 256 ? 7 : 5;
        schedule[point].thresholds = {to_units(1), to_units(0.5), to_units(1), 2};
    }
    PsdBench bench(context, result);
    bench.run(stream, by_sample(schedule), 5, rng);
    result.count_check();
    if (bench.passes_checked() != 2 || bench.publishes().size() != 1) {
        result.fail("%ld passes and %zu tables, 2 and 1 expected", bench.passes_checked(), bench.publishes().size());
    }
    return result.finish(kPoints * 2);
}

// reset in mid-accumulation and in mid-pass, a sample in the first cycle after each
int test_reset(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "psd_reset");
    std::mt19937_64 rng(seed * 13 + 2);
    Stream stream;
    for (int n = 0; n < 12 * kPoints; ++n) {
        stream.i.push_back(int(rng() % 4096) - 2048);
        stream.q.push_back(int(rng() % 2048) - 1024);
    }
    Settings settings;
    settings.thresholds = {to_units(3), to_units(1), to_units(2), 1};
    const std::vector<Settings> schedule(13, settings);
    PsdBench bench(context, result);
    bench.run(stream, by_sample(schedule), 0, rng, 8 * kPoints + 2085);
    bench.run(stream, by_sample(schedule), 0, rng, 9 * kPoints + 1000);
    bench.run(stream, by_sample(schedule), 0, rng);
    result.count_check();
    if (bench.publishes().size() < 5) result.fail("only %zu tables published", bench.publishes().size());
    return result.finish(kPoints * 6);
}

// a one-cycle reset in each cycle from just before the last bin of a period leaves the core until just after
// its pass has started, every segment after a reset running on until the pass of its first period is checked
int test_reset_period_end(VerilatedContext* context, uint64_t seed) {
    TbResult result(context, "psd_reset_period_end");
    std::mt19937_64 rng(seed * 13 + 5);
    Stream stream;
    for (int n = 0; n < 6 * kPoints; ++n) {
        stream.i.push_back(int(rng() % 4096) - 2048);
        stream.q.push_back(int(rng() % 2048) - 1024);
    }
    Settings settings;
    settings.thresholds = {to_units(3), to_units(1), to_units(2), 1};
    const std::vector<Settings> schedule(7, settings);
    const long first_end = kPoints + kLatency + kPoints - 1;
    const long second_end = first_end + 2 * kPoints;
    PsdBench bench(context, result);
    for (long delay = 0; delay <= 24; ++delay) {
        bench.run(stream, by_sample(schedule), 0, rng, second_end + delay, 1);
    }
    bench.run(stream, by_sample(schedule), 0, rng, -1, 1);
    std::printf("  reset at period end: %ld passes, %zu tables\n", bench.passes_checked(), bench.publishes().size());
    result.count_check();
    if (bench.passes_checked() != 27) result.fail("%ld passes checked, 27 expected", bench.passes_checked());
    return result.finish(kPoints * 27);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    int status = 0;
    auto run = [&](auto test) {
        auto context = std::make_unique<VerilatedContext>();
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
        status |= test(context.get());
    };
    run([&](VerilatedContext* c) { return test_exact(c, seed, "psd_exact"); });

    // a second random stream, which at the default seed ends a run on a step whose smoothed level rises out of a dip
    run([&](VerilatedContext* c) { return test_exact(c, seed + 1, "psd_exact_next"); });
    run([&](VerilatedContext* c) { return test_reset(c, seed); });
    run([&](VerilatedContext* c) { return test_reset_period_end(c, seed); });
    run([&](VerilatedContext* c) { return test_long(c, seed); });
    run([&](VerilatedContext* c) { return test_carriers(c, seed, "psd_single", 1, 1, kNoSplitDb); });
    run([&](VerilatedContext* c) { return test_carriers(c, seed, "psd_multi", 4, 3, kDipDb); });
    run([&](VerilatedContext* c) { return test_carriers(c, seed, "psd_wide", 1, 3, kDipDb); });
    run([&](VerilatedContext* c) { return test_adjacent(c, seed); });
    run([&](VerilatedContext* c) { return test_many(c, seed); });
    run([&](VerilatedContext* c) { return test_noise(c, seed); });
    run([&](VerilatedContext* c) { return test_hysteresis(c, seed); });
    run([&](VerilatedContext* c) { return test_reset_values(c, seed); });
    run([&](VerilatedContext* c) { return test_wide_carrier(c, seed, 1); });
    run([&](VerilatedContext* c) { return test_wide_carrier(c, seed, 3); });
    return status;
}
