#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <thread>
#include <vector>

#include "tkd_block_model.h"
#include "tkd_cum_model.h"
#include "tkd_demod_model.h"
#include "tkd_sch_model.h"

namespace {

struct Options {
    std::string scenario;
    uint64_t t0 = 0;
    unsigned lanes = 1;
    unsigned lane = 0;
    unsigned blocks = 48;
    unsigned spacing = 4608;
    unsigned threads = 2;
};

std::string arg(int argc, char** argv, const char* key, const std::string& fallback) {
    const std::size_t length = std::strlen(key);
    for (int i = argc - 1; i >= 1; --i)
        if (std::strncmp(argv[i], key, length) == 0) return argv[i] + length;
    return fallback;
}

bool load(const std::string& path, std::vector<int16_t>& i, std::vector<int16_t>& q) {
    std::ifstream file(path, std::ios::binary);
    int16_t pair[2];
    while (file.read(reinterpret_cast<char*>(pair), sizeof(pair))) {
        i.push_back(pair[0]);
        q.push_back(pair[1]);
    }
    return !i.empty();
}

// the global registers of the model-compared top-level runs
tkd_block::GlobalSettings top_settings() {
    tkd_block::GlobalSettings settings;
    settings.psd = {0x1A9, 0x080, 0x0AA, 8};
    settings.psd_fcode = 3;
    settings.max_burst = 1;
    settings.retry_period = 0;
    settings.backoff_base = 4096;
    settings.tree[1] = tkd_cum::default_tree();
    settings.tree_select = 1;
    return settings;
}

struct LaneSample {
    int16_t re;
    int16_t im;
};

// one setting changed against the top-level run
struct Variant {
    std::string name;
    unsigned ncode = 0;
    unsigned cma_shift = 12;
    unsigned settle = 3072;
    double scale = 1.0;
    bool floor = true;
};

struct Outcome {
    bool tried = false;
    bool closed = false;
    tkd_cum::Result result;
    double c42 = 0.0;
    double rms = 0.0;
    double peak = 0.0;
    double dispersion = 0.0;
    int clipped = 0;
};

// C42 in floating point over the block symbols, as tkd_cum counts them, without the noise correction
void block_statistics(const std::vector<tkd_car::Symbol>& symbols, unsigned count, Outcome& outcome) {
    bool open = false;
    unsigned taken = 0;
    std::complex<double> m20 = 0.0;
    double m21 = 0.0, m42 = 0.0, peak = 0.0;
    int clipped = 0;
    for (const tkd_car::Symbol& symbol : symbols) {
        if (symbol.flags & tkd_car::kFlagBlock) open = true;
        if (!open || (symbol.flags & tkd_car::kFlagMark) || taken == count) continue;
        const std::complex<double> y(symbol.re / 16384.0, symbol.im / 16384.0);
        m20 += y * y;
        m21 += std::norm(y);
        m42 += std::norm(y) * std::norm(y);
        peak = std::max(peak, std::abs(y));
        clipped += symbol.re == 32767 || symbol.re == -32768 || symbol.im == 32767 || symbol.im == -32768;
        ++taken;
    }
    if (!taken) return;
    m20 /= taken;
    m21 /= taken;
    m42 /= taken;
    outcome.c42 = (m42 - std::norm(m20) - 2.0 * m21 * m21) / (m21 * m21);
    outcome.rms = std::sqrt(m21);
    outcome.peak = peak;
    outcome.dispersion = m42 / m21;
    outcome.clipped = clipped;
}

tkd_demod::LaneConfig lane_config(const tkd_block::GlobalSettings& settings, const tkd_block::Tuning& tuning,
                                  const tkd_block::Attempt& attempt, uint32_t gain, const Variant& variant,
                                  uint32_t anchor) {
    tkd_demod::LaneConfig config;
    config.lane = 0;
    config.epoch = attempt.epoch;
    config.dcode = tuning.dcode;
    config.capture_start = anchor;
    config.anchor = anchor;
    config.rot = attempt.analysis.offset;
    config.rate = attempt.analysis.rate;
    config.recip = attempt.recip;
    config.bank = attempt.analysis.bank;
    config.ncode = variant.ncode;
    config.gain = gain;
    config.cma_shift = variant.cma_shift;
    config.lms_shift = (settings.car_step >> 8) & 0x1F;
    config.kpc = settings.car_loop & 0xFFFF;
    config.kic = settings.car_loop >> 16;
    config.err_th = settings.llr_monitor & 0xFF;
    config.snr_low = int16_t(settings.llr_monitor >> 16);
    config.k16 = settings.llr_kappa & 0xFFFF;
    config.k32 = settings.llr_kappa >> 16;
    config.settle = variant.settle;
    config.max_burst = settings.max_burst & 0xFFFF;
    config.tree = settings.tree[settings.tree_select & 1];
    config.floor = variant.floor ? tuning.floor : 0;
    config.fcode = settings.psd_fcode;
    config.band_power = tuning.band_power;
    return config;
}

Outcome run_block(const std::vector<LaneSample>& lane, const tkd_demod::LaneConfig& config, double scale) {
    Outcome outcome;
    outcome.tried = true;
    tkd_demod::LaneDemod demod;
    demod.keep_symbols = true;
    demod.start(config);
    for (uint32_t seq = config.anchor; seq < lane.size(); ++seq) {
        const auto level = [scale](int16_t x) {
            return int16_t(std::max(-32768L, std::min(32767L, std::lround(x * scale))));
        };
        demod.push(level(lane[seq].re), level(lane[seq].im), seq);
        if (!demod.decisions().empty()) break;
    }
    if (demod.decisions().empty()) return outcome;
    outcome.closed = true;
    outcome.result = demod.decisions().front().result;
    block_statistics(demod.symbols, 1024u << config.ncode, outcome);
    return outcome;
}

struct Summary {
    double mean = 0.0, spread = 0.0, low = 0.0, high = 0.0;
};

Summary summary(const std::vector<double>& values) {
    Summary s;
    if (values.empty()) return s;
    double sum = 0.0, square = 0.0;
    s.low = 1e9;
    s.high = -1e9;
    for (double v : values) {
        sum += v;
        square += v * v;
        s.low = std::min(s.low, v);
        s.high = std::max(s.high, v);
    }
    s.mean = sum / double(values.size());
    s.spread = std::sqrt(std::max(0.0, square / double(values.size()) - s.mean * s.mean));
    return s;
}

}  // namespace

int main(int argc, char** argv) {
    Options options;
    options.scenario = arg(argc, argv, "+scenario=", "");
    options.t0 = std::stoull(arg(argc, argv, "+t0=", "0"));
    options.lanes = unsigned(std::stoul(arg(argc, argv, "+lanes=", "1")));
    options.lane = unsigned(std::stoul(arg(argc, argv, "+lane=", "0")));
    options.blocks = unsigned(std::stoul(arg(argc, argv, "+blocks=", "48")));
    options.spacing = unsigned(std::stoul(arg(argc, argv, "+spacing=", "4608")));
    options.threads = unsigned(std::stoul(arg(argc, argv, "+threads=", "2")));
    std::vector<int16_t> adc_i, adc_q;
    if (!load(options.scenario, adc_i, adc_q)) {
        std::printf("FAIL cum_top_acq: scenario %s not loaded\n", options.scenario.c_str());
        return 1;
    }

    // the top-level run: lanes 0 to lanes - 1 claim from the first table, the chosen one is tuned at t0 and
    // runs until its acquisition decision. Without t0 the lane starts 160 beats after the table.
    const tkd_block::GlobalSettings settings = top_settings();
    const tkd_block::AdcSource adc{&adc_i, &adc_q, 0};
    tkd_block::BlockModel block(adc, settings);
    std::vector<int> claiming;
    for (unsigned l = 0; l < options.lanes; ++l) claiming.push_back(int(l));
    const std::vector<tkd_block::Tuning> tunings = block.claim_lanes(claiming, 1);
    if (options.lane >= tunings.size()) {
        std::printf("FAIL cum_top_acq: lane %u not among the %u claiming lanes\n", options.lane, options.lanes);
        return 1;
    }
    const tkd_block::Tuning tuning = tunings[options.lane];
    if (!options.t0) options.t0 = block.period_end(1) + 160;
    if (tuning.entry < 0) {
        std::printf("FAIL cum_top_acq: no entry to claim\n");
        return 1;
    }
    tkd_block::LaneBank bank;
    bank.enable = true;
    bank.automatic = true;
    tkd_block::LaneModel& model = block.lane(options.lane);
    model.tune(bank, tuning, options.t0);
    const tkd_block::Attempt* admitted = nullptr;
    for (uint64_t end = options.t0; end < options.t0 + 4000000 && !admitted; end += 16384) {
        block.run_lane(options.lane, end);
        for (const tkd_block::Attempt& attempt : model.attempts())
            if (attempt.rate_known && !attempt.decisions.empty()) admitted = &attempt;
    }
    if (!admitted) {
        std::printf("FAIL cum_top_acq: no acquisition decision\n");
        return 1;
    }
    const tkd_cum::Result& top = admitted->decisions.front().result;
    const uint32_t gain = tkd_sch::lane_gain(bank.gain, true, tuning.band_power);
    std::printf("  top-level run, lane %u of %u, t0 %llu: dcode %u gain 0x%x floor 0x%x rate 0x%08x offset 0x%08x "
                "bank %u anchor %u block %u to %u\n",
                options.lane, options.lanes, (unsigned long long)options.t0, tuning.dcode, gain, tuning.floor,
                admitted->analysis.rate, admitted->analysis.offset, admitted->analysis.bank, admitted->anchor,
                admitted->block_start, admitted->block_end);
    std::printf("  analysis hint %u source %u quality %d, line qualities %d %d %d\n", admitted->analysis.hint,
                admitted->analysis.source, admitted->analysis.quality, admitted->analysis.lines[0].quality,
                admitted->analysis.lines[1].quality, admitted->analysis.lines[2].quality);
    std::printf("  decision class %u C40 %.4f C42 %.4f C63 %.4f RATIO %.4f NSR %.5f\n", top.cls,
                top.features[tkd_cum::kC40] / 4096.0, top.features[tkd_cum::kC42] / 4096.0,
                top.features[tkd_cum::kC63] / 4096.0, top.features[tkd_cum::kRatio] / 4096.0,
                top.features[tkd_cum::kNsr] / 4096.0);

    // lane samples of the same tuning from the stream start, one pass without the wrap
    TkdDdcLaneModel ddc;
    TkdLaneTuning lane_tuning;
    lane_tuning.enable = true;
    lane_tuning.word = tuning.word;
    lane_tuning.dcode = tuning.dcode;
    lane_tuning.gain = gain;
    lane_tuning.epoch = 1;
    ddc.commit(lane_tuning);
    std::vector<LaneSample> lane;
    std::vector<LaneSample> lane_t0;
    TkdLaneSample sample;
    double power = 0.0;
    for (uint64_t beat = 0; beat < adc_i.size(); ++beat) {
        if (!ddc.push(adc_i[beat], adc_q[beat], &sample)) continue;
        lane.push_back({int16_t(sample.i), int16_t(sample.q)});
        power += double(sample.i) * sample.i + double(sample.q) * sample.q;
    }
    std::printf("  lane samples %zu, rms %.4f of full scale\n", lane.size(),
                std::sqrt(power / double(lane.size())) / 32768.0);

    // the lane as the top-level run sees it, from t0, checked against the block model's decision
    TkdDdcLaneModel ddc_t0;
    ddc_t0.commit(lane_tuning);
    for (uint64_t beat = options.t0; lane_t0.size() <= admitted->block_end + 64; ++beat) {
        if (ddc_t0.push(adc.re(beat), adc.im(beat), &sample)) lane_t0.push_back({int16_t(sample.i), int16_t(sample.q)});
    }
    Variant base;
    base.name = "top-level settings";
    const Outcome replay =
        run_block(lane_t0, lane_config(settings, tuning, *admitted, gain, base, admitted->anchor), 1.0);
    const bool same = replay.closed && replay.result.features == top.features && replay.result.cls == top.cls;
    std::printf("  replay of the top-level block: C42 %.4f, float C42 %.4f, %s the block model\n",
                replay.result.features[tkd_cum::kC42] / 4096.0, replay.c42, same ? "equal to" : "DIFFERENT from");

    std::vector<Variant> variants;
    variants.push_back(base);
    auto add = [&](const std::string& name, auto change) {
        Variant v = base;
        v.name = name;
        change(v);
        variants.push_back(v);
    };
    add("NCODE 2", [](Variant& v) { v.ncode = 2; });
    add("cma_shift 10", [](Variant& v) { v.cma_shift = 10; });
    add("cma_shift 14", [](Variant& v) { v.cma_shift = 14; });
    add("cma_shift 16", [](Variant& v) { v.cma_shift = 16; });
    add("cma_shift 14, NCODE 2", [](Variant& v) { v.cma_shift = 14; v.ncode = 2; });
    add("SCH_SETTLE 1024", [](Variant& v) { v.settle = 1024; });
    add("SCH_SETTLE 8192", [](Variant& v) { v.settle = 8192; });
    add("lane level x0.25", [](Variant& v) { v.scale = 0.25; });
    add("lane level x0.5", [](Variant& v) { v.scale = 0.5; });
    add("lane level x2", [](Variant& v) { v.scale = 2.0; });
    add("no floor (s2 = 0)", [](Variant& v) { v.floor = false; });

    // blocks from anchors spread over the stream, each chain started afresh with the analysis of the top run
    std::printf("  up to %u anchors from 4096 every %u lane samples, those whose block fits in the stream, rate and "
                "offset of the top-level analysis\n", options.blocks, options.spacing);
    std::printf("  %-24s %6s %8s %7s %8s %8s %8s %7s %7s %6s %6s %5s %7s\n", "variant", "blocks", "C42", "sd",
                "min", "max", "float", "C40", "RATIO", "NSR", "rms", "peak", "clipped decided");
    bool complete = true;
    for (const Variant& variant : variants) {
        std::vector<Outcome> outcomes(options.blocks);
        std::vector<std::thread> workers;
        for (unsigned w = 0; w < options.threads; ++w) {
            workers.emplace_back([&, w]() {
                for (unsigned b = w; b < options.blocks; b += options.threads) {
                    const uint32_t anchor = 4096 + b * options.spacing;
                    const double symbols = variant.settle + (1024u << variant.ncode) + 64.0;
                    if (anchor + symbols * 4294967296.0 / admitted->analysis.rate >= double(lane.size())) continue;
                    outcomes[b] = run_block(lane, lane_config(settings, tuning, *admitted, gain, variant, anchor),
                                            variant.scale);
                }
            });
        }
        for (auto& worker : workers) worker.join();
        std::vector<double> c42, flt, c40, ratio, nsr, rms, peak;
        int clipped = 0, open = 0;
        std::array<int, 16> decided{};
        for (const Outcome& o : outcomes) {
            if (!o.tried) continue;
            if (!o.closed) {
                ++open;
                continue;
            }
            c42.push_back(o.result.features[tkd_cum::kC42] / 4096.0);
            flt.push_back(o.c42);
            c40.push_back(o.result.features[tkd_cum::kC40] / 4096.0);
            ratio.push_back(o.result.features[tkd_cum::kRatio] / 4096.0);
            nsr.push_back(o.result.features[tkd_cum::kNsr] / 4096.0);
            rms.push_back(o.rms);
            peak.push_back(o.peak);
            clipped += o.clipped;
            ++decided[o.result.cls & 15];
        }
        if (open) complete = false;
        const Summary s = summary(c42);
        std::string classes;
        for (unsigned c = 0; c < decided.size(); ++c) {
            if (decided[c]) classes += std::string(" ") + tkd_block::class_name(c) + " " + std::to_string(decided[c]);
        }
        std::printf("  %-24s %6zu %8.4f %7.4f %8.4f %8.4f %8.4f %7.4f %7.4f %6.4f %6.3f %5.3f %7d %s%s\n",
                    variant.name.c_str(), c42.size(), s.mean, s.spread, s.low, s.high, summary(flt).mean,
                    summary(c40).mean, summary(ratio).mean, summary(nsr).mean, summary(rms).mean, summary(peak).high,
                    clipped, classes.c_str(), open ? "  (blocks not closed)" : "");
    }
    if (!same || !complete) {
        std::printf("FAIL cum_top_acq\n");
        return 1;
    }
    std::printf("PASS cum_top_acq\n");
    return 0;
}
