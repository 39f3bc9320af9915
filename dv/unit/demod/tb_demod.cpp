#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "tb_channel.h"
#include "tkd_demod_model.h"

namespace {

class Result {
  public:
    explicit Result(std::string name) : name_(std::move(name)) {}

    void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
        if (errors_ < 20) {
            va_list args;
            va_start(args, format);
            std::printf("  %s: ", name_.c_str());
            std::vprintf(format, args);
            std::printf("\n");
            va_end(args);
        }
        ++errors_;
    }

    bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
        ++checks_;
        if (condition) return true;
        if (errors_ < 20) {
            va_list args;
            va_start(args, format);
            std::printf("  %s: ", name_.c_str());
            std::vprintf(format, args);
            std::printf("\n");
            va_end(args);
        }
        ++errors_;
        return false;
    }

    // a run with too few checks fails, so a test that stops early cannot pass
    int finish(long min_checks) {
        const bool ok = errors_ == 0 && checks_ >= min_checks;
        if (checks_ < min_checks) std::printf("  %s: only %ld checks, %ld needed\n", name_.c_str(), checks_, min_checks);
        std::printf("%s %s\n", ok ? "PASS" : "FAIL", name_.c_str());
        std::fflush(stdout);
        return ok ? 0 : 1;
    }

  private:
    std::string name_;
    long checks_ = 0;
    long errors_ = 0;
};

const char* class_name(unsigned cls) {
    static const char* names[] = {"NONE", "BPSK", "QPSK", "8PSK", "16APSK", "32APSK", "16QAM", "64QAM"};
    return cls < 8 ? names[cls] : (cls == 15 ? "REJECT" : "?");
}

unsigned class_bits(unsigned cls) {
    static const unsigned bits[] = {0, 1, 2, 3, 4, 5, 4, 6};
    return cls < 8 ? bits[cls] : 0;
}

// the constellation symmetry that a decision-directed loop cannot resolve
unsigned class_symmetry(unsigned cls) {
    if (cls == kChannelBpsk) return 2;
    if (cls == kChannel8psk) return 8;
    return 4;
}

// K = round(2^14 / (2 - kappa)) from the radii that software writes, kappa = sum n r^4 / M
unsigned kappa_word(const std::vector<int32_t>& radii, const std::vector<int>& counts) {
    double sum4 = 0.0;
    double total = 0.0;
    for (std::size_t i = 0; i < radii.size(); ++i) {
        const double r = radii[i] / 16384.0;
        sum4 += counts[i] * r * r * r * r;
        total += counts[i];
    }
    return unsigned(std::lround(16384.0 / (2.0 - sum4 / total)));
}

// floor word that tkd_psd would latch for a lane noise of n0 (complex variance per lane sample, full scale),
// inverting Ls = 16 FL + K0 + B(fcode) + 32 (Lg - 512) + LD(dcode) - 1024 (dcode + 32) with GAIN = 256
unsigned floor_word(double n0, unsigned dcode, unsigned fcode) {
    static const int b_floor[8] = {1082, 674, 436, 290, 196, 134, 93, 65};
    const double ls = 1024.0 * std::log2(n0);
    const double fl = (ls - 3497.0 - b_floor[fcode & 7] - 6144.0 + 1024.0 * (dcode + 32.0)) / 16.0;
    return unsigned(std::max(0L, std::min(4095L, std::lround(fl))));
}

// set by +timing
bool timing_report = false;

struct RunSpec {
    unsigned cls = kChannelQpsk;
    double esn0_db = 15.0;
    double sps = 3.1;
    // RMS of the lane samples, 0.25 at the design level
    double level = 0.25;
    unsigned bank = 4;
    int symbols = 12000;
    unsigned ncode = 2;
    unsigned settle = 1500;
    unsigned max_burst = 4;
    unsigned dcode = 2;
    uint32_t capture_start = 0;
    uint32_t anchor = 2048;
    double offset = 0.004;
    double residual = 1e-5;
    // carrier phase at the anchor in degrees, or negative to leave the phase of the offset
    double phase = -1.0;
    bool noise_only = false;
    int attempts = 3;
    // a second class sent from this symbol on, 0 for none
    int switch_at = 0;
    unsigned switch_cls = 0;
    // a tree whose root is a leaf of this class, 0 for the default tree
    unsigned forced = 0;
};

// one acquisition attempt of the lane
struct Attempt {
    tkd_demod::LaneConfig config;
    std::vector<tkd_demod::Decision> decisions;
    std::vector<tkd_demod::ReclassRequest> requests;
    std::vector<tkd_demod::DemodBurst> bursts;
    bool rejected = false;
};

struct Run {
    RunSpec spec;
    ChannelOut channel;
    std::vector<Attempt> attempts;

    // the last attempt
    tkd_demod::LaneConfig config;
    tkd_demod::LaneDemod demod;
    std::vector<tkd_demod::DemodBurst> bursts;
    uint32_t pushed_end = 0;
};

// channel_edit changes the lane samples once the carrier phase is set
void make_run(std::mt19937_64& rng, const RunSpec& spec, Run& run,
              const std::function<void(Run&)>& channel_edit = nullptr) {
    run.spec = spec;
    ChannelSpec channel;
    channel.cls = spec.cls;
    channel.symbols = spec.symbols;
    channel.sps = spec.sps;
    channel.alpha = 0.05 * (spec.bank + 1);
    channel.esn0_db = spec.esn0_db;
    channel.level = spec.level;
    channel.tau = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    channel.offset = spec.offset;
    run.channel = make_channel(rng, channel);

    // a class change keeps the level and noise, so the second part is generated alike and spliced in
    if (spec.switch_at > 0) {
        ChannelSpec second = channel;
        second.cls = spec.switch_cls;
        std::mt19937_64 other(rng());
        ChannelOut tail = make_channel(other, second);
        const std::size_t from = std::size_t(spec.switch_at * spec.sps);
        for (std::size_t n = from; n < run.channel.re.size() && n < tail.re.size(); ++n) {
            run.channel.re[n] = tail.re[n];
            run.channel.im[n] = tail.im[n];
        }
        for (std::size_t k = std::size_t(spec.switch_at); k < run.channel.symbols.size(); ++k)
            run.channel.symbols[k] = tail.symbols[k];
    }

    if (spec.phase >= 0.0) {
        const double turn = 2.0 * M_PI * (spec.phase / 360.0 - spec.offset * double(spec.anchor));
        const double c = std::cos(turn);
        const double s = std::sin(turn);
        for (std::size_t n = 0; n < run.channel.re.size(); ++n) {
            const double re = run.channel.re[n];
            const double im = run.channel.im[n];
            run.channel.re[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * c - im * s))));
            run.channel.im[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * s + im * c))));
        }
    }

    if (channel_edit) channel_edit(run);

    const double es = channel.level * channel.level * spec.sps;
    const double n0 = es / std::pow(10.0, spec.esn0_db / 10.0);
    if (spec.noise_only) {
        std::normal_distribution<double> normal(0.0, std::sqrt(n0 / 2.0));
        for (std::size_t n = 0; n < run.channel.re.size(); ++n) {
            run.channel.re[n] = int16_t(std::lround(normal(rng) * 32768.0));
            run.channel.im[n] = int16_t(std::lround(normal(rng) * 32768.0));
        }
    }

    tkd_demod::LaneConfig config;
    config.lane = 5;
    config.epoch = 9;
    config.dcode = spec.dcode;
    config.capture_start = spec.capture_start;
    config.anchor = spec.anchor;
    config.rate = uint32_t(std::llround(4294967296.0 / spec.sps));
    config.recip = sch_recip(config.rate);
    config.bank = spec.bank;
    const double removed = spec.offset - spec.residual / spec.sps;
    config.rot = uint32_t(int64_t(std::llround(removed * 4294967296.0)));
    config.ncode = spec.ncode;
    config.settle = spec.settle;
    config.max_burst = spec.max_burst;
    config.tree = tkd_cum::default_tree();
    if (spec.forced) {
        config.tree = {};
        config.tree[0] = ((0x20u | spec.forced) << 26) | ((0x20u | spec.forced) << 20);
    }
    config.floor = floor_word(n0, spec.dcode, 0);
    config.fcode = 0;

    const auto r16 = apsk_radii(kChannel16apsk);
    const auto r32 = apsk_radii(kChannel32apsk);
    config.r16 = {int32_t(std::lround(r16[0] * 16384.0)), int32_t(std::lround(r16[1] * 16384.0))};
    config.r32 = {int32_t(std::lround(r32[0] * 16384.0)), int32_t(std::lround(r32[1] * 16384.0)),
                  int32_t(std::lround(r32[2] * 16384.0))};
    config.k16 = kappa_word({config.r16[0], config.r16[1]}, {4, 12});
    config.k32 = kappa_word({config.r32[0], config.r32[1], config.r32[2]}, {4, 12, 16});

    // a rejected attempt is followed by a capture 1,024 samples after its block end, with the next epoch,
    // as tkd_sch retries with a backoff
    for (int attempt = 0; attempt < spec.attempts; ++attempt) {
        run.config = config;
        run.demod.keep_symbols = true;
        run.demod.keep_instants(timing_report);
        run.demod.start(config);
        for (std::size_t n = config.anchor; n < run.channel.re.size(); ++n) {
            if (run.demod.rejected()) break;
            run.demod.push(run.channel.re[n], run.channel.im[n], uint32_t(n));
            run.pushed_end = uint32_t(n + 1);
        }
        run.bursts = run.demod.take_bursts();
        Attempt record;
        record.config = config;
        record.decisions = run.demod.decisions();
        record.requests = run.demod.requests();
        record.bursts = run.bursts;
        record.rejected = run.demod.rejected();
        run.attempts.push_back(record);
        if (!run.demod.rejected()) break;
        config.epoch = (config.epoch + 1) & 15;
        config.capture_start = run.demod.stop_seq() + 1024;
        config.anchor = config.capture_start + 2048;
    }
}

// block span with its margin of 1/512 and 8 lane samples
uint32_t block_span(unsigned ncode, uint32_t recip) {
    const uint32_t span = uint32_t((uint64_t(1024u << ncode) * recip) >> 13);
    return span + (span >> 9) + 8;
}

uint32_t acquisition_end(const tkd_demod::LaneConfig& config) {
    const uint32_t start = config.anchor + uint32_t((uint64_t(config.settle) * config.recip) >> 13);
    return start + block_span(config.ncode, config.recip);
}

// LLRs of a burst in stream order, with the padding of the last group kept
std::vector<int> unpack_llrs(const std::vector<uint8_t>& bytes) {
    std::vector<int> llrs;
    for (std::size_t group = 0; group + 48 <= bytes.size(); group += 48) {
        for (int j = 0; j < 64; ++j) {
            int value = 0;
            for (int bit = 0; bit < 6; ++bit) {
                const int position = 6 * j + bit;
                if (bytes[group + std::size_t(position / 8)] >> (position % 8) & 1) value |= 1 << bit;
            }
            llrs.push_back(value >= 32 ? value - 64 : value);
        }
    }
    return llrs;
}

unsigned nearest_label(const std::vector<std::complex<double>>& points, std::complex<double> value) {
    unsigned best = 0;
    double distance = 1e300;
    for (unsigned i = 0; i < points.size(); ++i) {
        const double d = std::norm(points[i] - value);
        if (d < distance) {
            distance = d;
            best = i;
        }
    }
    return best;
}

// bit error rate of the ideal slicer on the same constellation in white noise
double ideal_ber(unsigned cls, double esn0_db, long symbols, uint64_t seed) {
    std::mt19937_64 rng(seed);
    const auto points = class_points(cls);
    const unsigned bits = class_bits(cls);
    std::uniform_int_distribution<unsigned> pick(0, unsigned(points.size()) - 1);
    std::normal_distribution<double> normal(0.0, std::sqrt(std::pow(10.0, -esn0_db / 10.0) / 2.0));
    long errors = 0;
    for (long i = 0; i < symbols; ++i) {
        const unsigned label = pick(rng);
        const std::complex<double> y = points[label] + std::complex<double>(normal(rng), normal(rng));
        errors += __builtin_popcount(label ^ nearest_label(points, y));
    }
    return double(errors) / double(symbols * long(bits));
}

std::vector<RunSpec> class_specs(double esn0_db) {
    const unsigned classes[] = {kChannelBpsk,  kChannelQpsk,  kChannel8psk, kChannel16apsk,
                                kChannel32apsk, kChannel16qam, kChannel64qam};
    const double rates[] = {3.1, 2.7, 4.0, 3.1, 4.0, 2.7, 3.1};
    const unsigned banks[] = {4, 6, 3, 4, 3, 6, 4};
    std::vector<RunSpec> specs;
    for (int i = 0; i < 7; ++i) {
        RunSpec spec;
        spec.cls = classes[i];
        spec.esn0_db = esn0_db;
        spec.sps = rates[i];
        spec.bank = banks[i];
        specs.push_back(spec);
    }
    return specs;
}

// class decided on the first complete acquisition block
int test_classify(uint64_t seed) {
    Result r("demod_classify_15db");
    std::mt19937_64 rng(seed);
    for (RunSpec spec : class_specs(15.0)) {
        spec.symbols = 26000;
        Run run;
        make_run(rng, spec, run);
        const tkd_demod::Decision* decision = nullptr;
        for (const Attempt& attempt : run.attempts) {
            for (const auto& seen : attempt.decisions) {
                std::printf("  %-6s epoch %u decided %-6s status %u symbols %u features", class_name(spec.cls),
                            attempt.config.epoch, class_name(seen.result.cls), seen.result.status, seen.symbols);
                for (int value : seen.result.features) std::printf(" %d", value);
                std::printf("\n");
                if (!decision && seen.result.status != tkd_cum::kShort) decision = &seen;
            }
        }
        if (!r.check(decision != nullptr, "%s: no complete acquisition block", class_name(spec.cls))) continue;
        r.check(decision->result.cls == spec.cls, "%s sent, %s decided", class_name(spec.cls),
                class_name(decision->result.cls));
        r.check(!run.demod.rejected(), "%s rejected", class_name(spec.cls));
    }
    return r.finish(14);
}

// classification with the residual offset that tkd_cyc leaves at its 95th percentile for the line of the class
int test_classify_residual(uint64_t seed) {
    Result r("demod_classify_residual");
    std::mt19937_64 rng(seed);
    for (RunSpec spec : class_specs(15.0)) {
        // interpolated line offsets of the tkd_cyc page at 15 dB; 64QAM takes the 16QAM figure
        if (spec.cls == kChannelBpsk) spec.residual = 2.2e-6;
        else if (spec.cls == kChannelQpsk) spec.residual = 4.4e-6;
        else if (spec.cls == kChannel8psk) spec.residual = 8.0e-6;
        else if (spec.cls == kChannel16qam || spec.cls == kChannel64qam) spec.residual = 1.0e-5;
        else continue;
        spec.symbols = 26000;
        Run run;
        make_run(rng, spec, run);
        const tkd_demod::Decision* decision = nullptr;
        for (const Attempt& attempt : run.attempts)
            for (const auto& seen : attempt.decisions)
                if (!decision && seen.result.status != tkd_cum::kShort) decision = &seen;
        if (!r.check(decision != nullptr, "%s: no complete acquisition block", class_name(spec.cls))) continue;
        std::printf("  %-6s residual %.1e cycles per symbol decided %-6s features", class_name(spec.cls), spec.residual,
                    class_name(decision->result.cls));
        for (int value : decision->result.features) std::printf(" %d", value);
        std::printf("\n");
        r.check(decision->result.cls == spec.cls, "%s sent with a residual of %.1e, %s decided", class_name(spec.cls),
                spec.residual, class_name(decision->result.cls));
    }
    return r.finish(10);
}

// every acquisition block holds N symbols, so that tkd_cum does not mark it short
int test_block_length(uint64_t seed) {
    Result r("demod_acq_block_length");
    std::mt19937_64 rng(seed);
    int short_blocks = 0;
    int blocks = 0;
    for (int round = 0; round < 4; ++round) {
        for (RunSpec spec : class_specs(15.0)) {
            spec.attempts = 1;
            spec.symbols = 7000;
            Run run;
            make_run(rng, spec, run);
            const auto& decisions = run.attempts.front().decisions;
            if (!r.check(!decisions.empty(), "%s: no decision", class_name(spec.cls))) continue;
            const tkd_demod::Decision& decision = decisions.front();
            const uint32_t rate = run.config.rate;
            const double held = double(decision.block_end - decision.block_start) * rate / 4294967296.0;
            ++blocks;
            if (decision.symbols < (1024u << spec.ncode)) ++short_blocks;
            r.check(decision.symbols == (1024u << spec.ncode) && decision.result.status != tkd_cum::kShort,
                    "%s at %.2f samples per symbol: block of %u samples (%.3f symbol periods) holds %u symbols, "
                    "status %u",
                    class_name(spec.cls), spec.sps, decision.block_end - decision.block_start, held,
                    decision.symbols, decision.result.status);
        }
    }
    std::printf("  %d of %d acquisition blocks short\n", short_blocks, blocks);
    return r.finish(28);
}

// burst and tiling rules of the records of one attempt, which returns the bursts checked after the commit
long check_bursts(Result& r, const RunSpec& spec, const Attempt& attempt, uint32_t pushed_end) {
    const auto& config = attempt.config;
    const auto& bursts = attempt.bursts;
    const char* name = class_name(spec.cls);
    const uint32_t acq_end = acquisition_end(config);

    // an attempt whose block end lies past the last sample has written no record yet
    if (acq_end > pushed_end && bursts.empty()) return 0;
    if (!r.check(!bursts.empty(), "%s epoch %u: no burst", name, config.epoch)) return 0;
    const uint32_t length = (config.max_burst ? config.max_burst : 1u) * 1024u;
    const unsigned bits = class_bits(spec.cls);
    const double symbols_per_sample = double(config.rate) / 4294967296.0;

    // acquisition burst from the capture start to the block end
    const auto& first = bursts.front();
    r.check(first.acquisition && (first.flags & tkd_demod::kLlrFlagAcq), "%s: first burst not an acquisition", name);
    r.check(first.first_seq == config.capture_start && first.sample_count == acq_end - config.capture_start,
            "%s: acquisition burst %u+%u, expected %u+%u", name, first.first_seq, first.sample_count,
            config.capture_start, acq_end - config.capture_start);
    r.check(first.first_symbol == 0 && first.burst == 0, "%s: first burst symbol %u burst %u", name,
            first.first_symbol, first.burst);
    r.check(first.llr_bytes.empty() && first.cls == 0 && first.snr == 0, "%s: acquisition burst carries LLRs",
            name);
    r.check(first.reject == (attempt.rejected && bursts.size() == 1),
            "%s: REJECT %d on the acquisition burst", name, first.reject);
    const double acq_symbols = (acq_end - config.anchor) * symbols_per_sample;
    r.check(std::fabs(double(first.symbol_count) - acq_symbols) <= 3.0,
            "%s: acquisition burst %u symbols, %.1f expected", name, first.symbol_count, acq_symbols);

    long checked = 0;
    for (std::size_t i = 1; i < bursts.size(); ++i) {
        const auto& previous = bursts[i - 1];
        const auto& burst = bursts[i];
        const uint32_t end = burst.first_seq + burst.sample_count;
        r.check(burst.first_seq == previous.first_seq + previous.sample_count, "%s: burst %zu FIRST_SEQ %u after %u+%u",
                name, i, burst.first_seq, previous.first_seq, previous.sample_count);
        r.check(burst.first_symbol == previous.first_symbol + previous.symbol_count,
                "%s: burst %zu FIRST_SYMBOL %u after %u+%u", name, i, burst.first_symbol, previous.first_symbol,
                previous.symbol_count);
        r.check(burst.burst == i, "%s: burst number %u at %zu", name, burst.burst, i);
        r.check(!burst.acquisition && !(burst.flags & tkd_demod::kLlrFlagAcq), "%s: burst %zu marked acquisition",
                name, i);

        // a burst ends at the maximum length or at the end of a reclassification block
        bool at_block_end = false;
        for (const auto& decision : attempt.decisions)
            if (!decision.acquisition && decision.block_end == end) at_block_end = true;
        r.check(burst.sample_count == length || (at_block_end && burst.sample_count > 512),
                "%s: burst %zu has %u samples, %u expected", name, i, burst.sample_count, length);
        r.check(burst.reject == (attempt.rejected && i + 1 == bursts.size()), "%s: burst %zu REJECT %d", name, i,
                burst.reject);
        r.check(burst.cls == spec.cls && burst.llr_cls == spec.cls, "%s: burst %zu class %u/%u", name, i, burst.cls,
                burst.llr_cls);
        r.check(std::fabs(double(burst.symbol_count) - burst.sample_count * symbols_per_sample) <= 2.0,
                "%s: burst %zu has %u symbols, %.1f expected", name, i, burst.symbol_count,
                burst.sample_count * symbols_per_sample);

        // every symbol after the commit gives its LLRs, packed to whole groups
        const uint64_t llrs = uint64_t(burst.symbol_count) * bits;
        const uint64_t groups = (llrs + 63) / 64;
        r.check(burst.llr_bytes.size() == 48 * groups, "%s: burst %zu %zu bytes for %llu LLRs", name, i,
                burst.llr_bytes.size(), (unsigned long long)llrs);
        r.check(burst.pad == groups * 64 - llrs, "%s: burst %zu PAD %u for %llu LLRs", name, i, burst.pad,
                (unsigned long long)llrs);
        const std::vector<int> values = unpack_llrs(burst.llr_bytes);
        bool padded_zero = true;
        bool in_range = true;
        for (std::size_t j = 0; j < values.size(); ++j) {
            if (j >= llrs && values[j] != 0) padded_zero = false;
            if (values[j] < -31 || values[j] > 31) in_range = false;
        }
        r.check(padded_zero && in_range, "%s: burst %zu padding or LLR range", name, i);
        ++checked;
    }
    return checked;
}

struct BitErrors {
    long bits = 0;
    long errors = 0;
    long zeros = 0;
    int lag = 0;
    long bursts = 0;
    // bursts whose fitted rotation differs from that of the burst before
    unsigned turns = 0;
};

// hard decisions from the LLR signs against the sent symbols. The lag is fitted once. The rotation is fitted
// per burst, because a decision at a block end may lock the loop onto another point of the symmetry.
BitErrors hard_decisions(const Run& run, uint32_t settle) {
    const unsigned cls = run.spec.cls;
    const unsigned bits = class_bits(cls);
    const auto points = class_points(cls);
    const unsigned symmetry = class_symmetry(cls);

    struct Counted {
        uint32_t symbol = 0;
        std::vector<unsigned> labels;
        std::vector<bool> zero;
    };
    std::vector<Counted> counted;
    uint32_t commit_symbol = 0;
    for (const auto& burst : run.bursts) {
        if (burst.acquisition) continue;
        for (const auto& decision : run.demod.decisions())
            if (decision.block_end == burst.first_seq) commit_symbol = burst.first_symbol;
        const std::vector<int> values = unpack_llrs(burst.llr_bytes);
        Counted part;
        for (uint32_t k = 0; k < burst.symbol_count; ++k) {
            if (burst.first_symbol + k < commit_symbol + settle) continue;
            if (part.labels.empty()) part.symbol = burst.first_symbol + k;
            unsigned label = 0;
            bool any_zero = false;
            for (unsigned b = 0; b < bits; ++b) {
                const int llr = values[std::size_t(k) * bits + b];
                label = (label << 1) | (llr < 0 ? 1u : 0u);
                if (llr == 0) any_zero = true;
            }
            part.labels.push_back(label);
            part.zero.push_back(any_zero);
        }
        if (part.labels.size() >= 256) counted.push_back(part);
    }

    BitErrors out;
    if (counted.empty()) return out;
    auto matches = [&](const Counted& part, int lag, unsigned rot, std::size_t count) {
        const std::complex<double> turn = std::polar(1.0, 2.0 * M_PI * rot / symmetry);
        long match = 0;
        for (std::size_t i = 0; i < count && i < part.labels.size(); ++i) {
            const long k = long(part.symbol) + long(i) + lag;
            if (k < 0 || k >= long(run.channel.symbols.size())) continue;
            if (nearest_label(points, run.channel.symbols[std::size_t(k)] * turn) == part.labels[i]) ++match;
        }
        return match;
    };

    // symbol k of the lane is near sent symbol anchor / sps + k
    const int centre = int(std::lround(run.config.anchor / run.spec.sps));
    long best = -1;
    for (int lag = centre - 64; lag <= centre + 64; ++lag) {
        for (unsigned rot = 0; rot < symmetry; ++rot) {
            const long match = matches(counted.front(), lag, rot, 256);
            if (match > best) {
                best = match;
                out.lag = lag;
            }
        }
    }

    unsigned last_rotation = 0;
    for (const Counted& part : counted) {
        unsigned rotation = 0;
        long most = -1;
        for (unsigned rot = 0; rot < symmetry; ++rot) {
            const long match = matches(part, out.lag, rot, 256);
            if (match > most) {
                most = match;
                rotation = rot;
            }
        }
        if (out.bursts > 0 && rotation != last_rotation) ++out.turns;
        last_rotation = rotation;
        const std::complex<double> turn = std::polar(1.0, 2.0 * M_PI * rotation / symmetry);
        for (std::size_t i = 0; i < part.labels.size(); ++i) {
            const long k = long(part.symbol) + long(i) + out.lag;
            if (k < 0 || k + 40 >= long(run.channel.symbols.size())) continue;
            const unsigned expected = nearest_label(points, run.channel.symbols[std::size_t(k)] * turn);
            out.errors += __builtin_popcount(expected ^ part.labels[i]);
            if (part.zero[i]) ++out.zeros;
            out.bits += bits;
        }
        ++out.bursts;
    }
    return out;
}

// hard decisions of the LLR signs after the loops have settled
int test_ber(uint64_t seed) {
    Result r("demod_ber_20db");
    std::mt19937_64 rng(seed);
    for (RunSpec spec : class_specs(20.0)) {
        spec.symbols = 36000;
        Run run;
        make_run(rng, spec, run);
        if (!r.check(run.demod.committed() && run.demod.cls() == spec.cls, "%s: decided %s", class_name(spec.cls),
                     class_name(run.demod.cls())))
            continue;

        // the loops are given 3,000 symbols after the commit, as the slowest case of the tkd_car page needs
        const BitErrors measured = hard_decisions(run, 3000);
        std::printf("  %-6s %zu bursts, samples up to %u of %zu, decisions", class_name(spec.cls), run.bursts.size(),
                    run.pushed_end, run.channel.re.size());
        for (const Attempt& attempt : run.attempts)
            for (const auto& seen : attempt.decisions)
                std::printf(" %s (status %u, %u symbols)", class_name(seen.result.cls), seen.result.status, seen.symbols);
        std::printf("\n");
        for (const Attempt& attempt : run.attempts)
            for (const auto& request : attempt.requests)
                std::printf("  %-6s epoch %u request at sample %u reason %u placed %d, block end at %u\n",
                            class_name(spec.cls), attempt.config.epoch, request.seq, request.reason, request.placed,
                            attempt.decisions.empty() ? 0u : attempt.decisions.front().block_end);
        const double bound = ideal_ber(spec.cls, 19.0, 400000, seed + spec.cls);
        const double ber = measured.bits ? double(measured.errors) / double(measured.bits) : 1.0;
        std::printf("  %-6s bits %ld errors %ld (zero LLRs in %ld symbols) ber %.2e bound %.2e, %ld bursts\n",
                    class_name(spec.cls), measured.bits, measured.errors, measured.zeros, ber, bound,
                    measured.bursts);
        r.check(measured.bits >= 8000L * long(class_bits(spec.cls)), "%s: only %ld bits compared",
                class_name(spec.cls), measured.bits);
        r.check(measured.errors <= long(std::ceil(bound * double(measured.bits))) + 3,
                "%s: %ld bit errors, bound %.2e of %ld bits", class_name(spec.cls), measured.errors, bound,
                measured.bits);
    }
    return r.finish(21);
}

int test_burst_rules(uint64_t seed) {
    Result r("demod_burst_rules");
    std::mt19937_64 rng(seed);
    for (RunSpec spec : class_specs(20.0)) {
        spec.symbols = 30000;
        spec.max_burst = 2;
        Run run;
        make_run(rng, spec, run);
        long checked = 0;
        for (const Attempt& attempt : run.attempts) checked += check_bursts(r, spec, attempt, run.pushed_end);
        r.check(checked >= 5, "%s: only %ld bursts after a commit", class_name(spec.cls), checked);
    }
    return r.finish(7 * 60);
}

// noise alone is rejected at the end of the acquisition block
int test_reject(uint64_t seed) {
    Result r("demod_reject_noise");
    std::mt19937_64 rng(seed);
    RunSpec spec;
    spec.noise_only = true;
    spec.attempts = 1;
    spec.esn0_db = 10.0;
    spec.symbols = 8000;
    Run run;
    make_run(rng, spec, run);
    const uint32_t end = acquisition_end(run.config);
    r.check(run.demod.rejected(), "noise not rejected");
    r.check(run.demod.stop_seq() == end, "stop at %u, block end %u", run.demod.stop_seq(), end);
    r.check(run.pushed_end == end, "samples taken up to %u, block end %u", run.pushed_end, end);
    r.check(run.bursts.size() == 1, "%zu bursts", run.bursts.size());
    if (!run.bursts.empty()) {
        const auto& burst = run.bursts.front();
        r.check(burst.acquisition && burst.reject && (burst.flags & tkd_demod::kLlrFlagAcq),
                "flags acq %d reject %d llr %x", burst.acquisition, burst.reject, burst.flags);
        r.check(burst.first_seq == run.config.capture_start && burst.sample_count == end - run.config.capture_start,
                "burst %u+%u", burst.first_seq, burst.sample_count);
        r.check(burst.llr_bytes.empty() && burst.cls == 0, "LLRs or class in a rejected acquisition");
    }
    return r.finish(7);
}

// record SNR of the M2M4 windows against the channel Es/N0
int test_snr(uint64_t seed) {
    Result r("demod_snr_20db");
    std::mt19937_64 rng(seed);
    for (RunSpec spec : class_specs(20.0)) {
        if (spec.cls != kChannelQpsk && spec.cls != kChannel8psk && spec.cls != kChannelBpsk) continue;
        spec.symbols = 30000;
        spec.max_burst = 16;
        Run run;
        make_run(rng, spec, run);
        for (std::size_t i = 1; i < run.bursts.size(); ++i) {
            const auto& burst = run.bursts[i];
            if (burst.flags & tkd_demod::kLlrFlagShort) continue;
            const double snr = burst.snr / 256.0;
            std::printf("  %-6s burst %zu SNR %.2f dB\n", class_name(spec.cls), i, snr);
            r.check(snr > spec.esn0_db - 1.5 && snr < spec.esn0_db + 1.0, "%s: burst %zu SNR %.2f dB at %.1f dB",
                    class_name(spec.cls), i, snr, spec.esn0_db);
        }
    }
    return r.finish(3);
}

// a steady carrier raises no reclassification request, since its first window is not judged
int test_steady(uint64_t seed) {
    Result r("demod_steady_no_reclass");
    std::mt19937_64 rng(seed);
    for (double phase : {0.0, 15.0, 30.0, 45.0}) {
        for (RunSpec spec : class_specs(20.0)) {
            spec.symbols = 26000;
            spec.phase = phase;
            Run run;
            make_run(rng, spec, run);
            for (const Attempt& attempt : run.attempts)
                for (const auto& seen : attempt.decisions)
                    if (seen.result.cls != spec.cls)
                        std::printf("  %-6s phase %.0f epoch %u block %u to %u decided %s status %u, %u symbols\n",
                                    class_name(spec.cls), phase, attempt.config.epoch, seen.block_start,
                                    seen.block_end, class_name(seen.result.cls), seen.result.status, seen.symbols);
            for (const Attempt& attempt : run.attempts) {
                for (const auto& request : attempt.requests) {
                    const uint32_t commit = attempt.decisions.front().block_end;
                    r.fail("%s at phase %.0f degrees: request at sample %u (%.0f symbols after the commit), reason %u",
                           class_name(spec.cls), phase, request.seq, (request.seq - commit) / spec.sps,
                           request.reason);
                }
            }
            if (!r.check(run.demod.committed(), "%s: no class committed", class_name(spec.cls))) continue;
            const uint32_t commit = run.demod.decisions().front().block_end;
            r.check(run.pushed_end > commit + 4000 * spec.sps, "%s: too few symbols after the commit",
                    class_name(spec.cls));
        }
    }
    return r.finish(56);
}

// Lanes from 22 dB below to 1.6 dB above the design level, which the level shift of tkd_tim brings to within
// 3 dB of it: the class decided right, no request on the steady carrier, and for QPSK the record SNR within the
// bounds of demod_snr_20db
int test_lane_levels(uint64_t seed) {
    Result r("demod_lane_levels");
    std::mt19937_64 rng(seed);
    for (double level : {0.25 / 12.0, 0.25 / 5.0, 0.25 / 2.0, 0.3}) {
        for (RunSpec spec : class_specs(20.0)) {
            if (spec.cls != kChannelQpsk && spec.cls != kChannel32apsk && spec.cls != kChannel64qam) continue;
            spec.level = level;
            spec.symbols = 16000;
            spec.max_burst = 8;
            Run run;
            make_run(rng, spec, run);
            unsigned requests = 0;
            for (const Attempt& attempt : run.attempts) requests += unsigned(attempt.requests.size());
            const bool committed = run.demod.committed();
            std::printf("  %-6s level %.4f: decided %s, %u requests, %zu bursts\n", class_name(spec.cls), level,
                        committed ? class_name(run.demod.cls()) : "none", requests, run.bursts.size());
            r.check(committed && run.demod.cls() == spec.cls, "%s at level %.4f: decided %s", class_name(spec.cls),
                    level, committed ? class_name(run.demod.cls()) : "none");
            r.check(requests == 0, "%s at level %.4f: %u requests on a steady carrier", class_name(spec.cls), level,
                    requests);
            if (spec.cls != kChannelQpsk) continue;
            long judged = 0;
            for (std::size_t i = 1; i < run.bursts.size(); ++i) {
                const auto& burst = run.bursts[i];
                if (burst.flags & tkd_demod::kLlrFlagShort) continue;
                ++judged;
                const double snr = burst.snr / 256.0;
                r.check(snr > spec.esn0_db - 1.5 && snr < spec.esn0_db + 1.0, "QPSK at level %.4f: burst %zu SNR "
                        "%.2f dB at %.1f dB", level, i, snr, spec.esn0_db);
            }
            r.check(judged > 0, "QPSK at level %.4f: no burst with a window SNR", level);
        }
    }
    return r.finish(30);
}

// lock of the inner ring over run symbols [from, to) after the commit, degrees from the nearest quarter turn
double inner_lock(const Run& run, std::size_t from, std::size_t to) {
    std::vector<std::complex<double>> values;
    for (const auto& symbol : run.demod.symbols) {
        if (symbol.flags & (tkd_car::kFlagMark | tkd_car::kFlagAcq)) continue;
        values.push_back(std::complex<double>(symbol.re, symbol.im) / 16384.0);
    }
    const auto radii = apsk_radii(run.spec.cls);
    const double gate = std::pow((radii[0] + radii[1]) / 2.0, 2);
    std::complex<double> sum = 0.0;
    for (std::size_t i = from; i < to && i < values.size(); ++i)
        if (std::norm(values[i]) < gate) sum += values[i] * values[i] * values[i] * values[i];
    if (std::abs(sum) == 0.0) return 999.0;
    double degrees = (std::arg(sum) * 180.0 / M_PI - 180.0) / 4.0;
    degrees -= 90.0 * std::floor((degrees + 45.0) / 90.0);
    return degrees;
}

// Farrow instant about its nominal place over symbols 0 to 1,535 after the commit, in 64-symbol means, and the
// mean Gardner correction with the movement it would give if it were in force for every lane sample
void print_timing(const Run& run) {
    const auto& timing = run.demod.timing();
    const auto& instants = timing.instants;
    const auto& made = timing.corrections[run.config.lane];
    if (!run.demod.committed() || instants.empty()) {
        std::printf("    timing: no commit\n");
        return;
    }
    const double outputs_per_symbol = 4.0;
    const double samples_per_output = 1073741824.0 / run.config.rate;
    const double commit = double(run.demod.decisions().front().block_end - run.config.anchor);
    const std::size_t first = std::size_t(commit / samples_per_output);
    const std::size_t last = std::min(instants.size(), first + std::size_t(1536 * outputs_per_symbol));
    if (last < first + 512) {
        std::printf("    timing: fewer than 128 symbols after the commit\n");
        return;
    }

    std::vector<double> means;
    double sum = 0.0;
    long near_wrap = 0;
    for (std::size_t i = first; i < last; ++i) {
        const tkd_tim::Instant& instant = instants[i];
        sum += double(instant.sample) + instant.mu / 32768.0 - double(i) * samples_per_output;
        if (instant.mu < 2048 || instant.mu >= 30720) ++near_wrap;
        if ((i - first) % 256 == 255) {
            means.push_back(sum / 256.0);
            sum = 0.0;
        }
    }
    double made_sum = 0.0;
    long made_count = 0;
    for (std::size_t k = std::size_t(first / outputs_per_symbol); k < std::size_t(last / outputs_per_symbol); ++k) {
        if (k >= made.size()) break;
        made_sum += double(made[k]);
        ++made_count;
    }
    const double made_mean = made_count ? made_sum / made_count : 0.0;
    const double span = double(last - first) * samples_per_output;
    const auto range = std::minmax_element(means.begin(), means.end());
    std::printf("    timing: instant spread %.3f, moved %.3f lane samples, %.0f%% near the wrap, correction made %.0f "
                "(%.3f lane samples)\n", *range.second - *range.first, means.back() - means.front(),
                100.0 * near_wrap / double(last - first), made_mean, -made_mean / 1073741824.0 * span);
}

struct StartRow {
    double esn0_db;
    double residual;
};

// APSK lanes at five carrier phases per row, each checked for a quarter-turn lock and, if asked, for no request
void apsk_start_rows(Result& r, std::mt19937_64& rng, const std::vector<StartRow>& rows, bool requests_fail) {
    for (const StartRow& row : rows) {
        int wrong[2] = {0, 0};
        int lanes[2] = {0, 0};
        for (double phase : {0.0, 10.0, 20.0, 30.0, 40.0}) {
            for (RunSpec spec : class_specs(row.esn0_db)) {
                if (spec.cls != kChannel16apsk && spec.cls != kChannel32apsk) continue;
                spec.symbols = 12000;
                spec.phase = phase;
                spec.residual = row.residual;
                Run run;
                make_run(rng, spec, run);
                unsigned requests = 0;
                for (const Attempt& attempt : run.attempts) requests += unsigned(attempt.requests.size());
                const double lock = inner_lock(run, 2500, 8000);
                const int index = spec.cls == kChannel16apsk ? 0 : 1;
                ++lanes[index];
                if (std::fabs(lock) >= 5.0 || requests) ++wrong[index];
                std::printf("  %-6s %.0f dB residual %8.1e phase %2.0f: %u requests, lock %.1f degrees from a quarter "
                            "turn\n", class_name(spec.cls), row.esn0_db, row.residual, phase, requests, lock);
                if (timing_report) print_timing(run);
                if (requests_fail) {
                    r.check(requests == 0, "%s at %.0f dB, residual %.1e, phase %.0f: %u requests",
                            class_name(spec.cls), row.esn0_db, row.residual, phase, requests);
                }
                r.check(std::fabs(lock) < 5.0, "%s at %.0f dB, residual %.1e, phase %.0f: lock %.1f degrees off",
                        class_name(spec.cls), row.esn0_db, row.residual, phase, lock);
            }
        }
        std::printf("  %.0f dB residual %.1e: 16APSK %d of %d and 32APSK %d of %d lanes off a quarter turn or with a "
                    "request\n", row.esn0_db, row.residual, wrong[0], lanes[0], wrong[1], lanes[1]);
    }
}

// APSK carriers whose acquisition block keeps the residual offset of a front rotator set from the spectral
// centroid, so that the start phase of the block is arbitrary: the start check must bring every lane to a
// quarter turn without a request at 20 dB
int test_apsk_start_residual(uint64_t seed) {
    Result r("demod_apsk_start_residual");
    std::mt19937_64 rng(seed);
    apsk_start_rows(r, rng, {{20.0, 1e-3}, {20.0, -1e-2}}, true);
    return r.finish(40);
}

// The same at 16 dB, where 32APSK is still usable. A lane locked off a quarter turn delivers wrong labels on its
// outer rings, so only the lock is judged here; a request is printed.
int test_apsk_start_16db(uint64_t seed) {
    Result r("demod_apsk_start_16db");
    std::mt19937_64 rng(seed);
    apsk_start_rows(r, rng, {{16.0, 3e-3}}, false);
    return r.finish(10);
}

// symbol error rate of an ideal slicer on the sent symbols of a run with its own white noise
double ideal_ser(const Run& run, double esn0_db, uint64_t seed) {
    std::mt19937_64 rng(seed);
    const auto points = class_points(run.spec.cls);
    std::normal_distribution<double> normal(0.0, std::sqrt(std::pow(10.0, -esn0_db / 10.0) / 2.0));
    long errors = 0;
    for (const std::complex<double>& sent : run.channel.symbols) {
        const std::complex<double> y = sent + std::complex<double>(normal(rng), normal(rng));
        errors += nearest_label(points, y) != nearest_label(points, sent);
    }
    return run.channel.symbols.empty() ? 1.0 : double(errors) / double(run.channel.symbols.size());
}

struct HoldCount {
    long symbols = 0;
    long errors = 0;
    long worst = 0;
    unsigned rotations = 0;
    // chunks more than half wrong, and the first and last of them in symbols after the decision
    unsigned bad = 0;
    long first_bad = -1;
    long last_bad = -1;
};

// Hard decisions of the LLRs from `from` symbols after the decision against the sent symbols, in chunks of
// 256 with the rotation fitted per chunk at the lag of the first one. A rotation change between chunks is a
// cycle slip, and worst is the largest error count of any chunk.
HoldCount hold_errors(const Run& run, uint32_t from) {
    const unsigned bits = class_bits(run.spec.cls);
    const auto points = class_points(run.spec.cls);
    const unsigned symmetry = class_symmetry(run.spec.cls);
    std::vector<std::pair<uint32_t, unsigned>> labels;
    uint32_t decided = 0;
    bool found = false;
    for (const auto& burst : run.bursts) {
        if (burst.acquisition) continue;
        if (!found) decided = burst.first_symbol;
        found = true;
        const std::vector<int> values = unpack_llrs(burst.llr_bytes);
        for (uint32_t k = 0; k < burst.symbol_count; ++k) {
            if (burst.first_symbol + k < decided + from) continue;
            unsigned label = 0;
            for (unsigned b = 0; b < bits; ++b) label = (label << 1) | (values[std::size_t(k) * bits + b] < 0 ? 1u : 0u);
            labels.push_back({burst.first_symbol + k, label});
        }
    }

    HoldCount out;
    const std::size_t kChunk = 256;
    auto wrong = [&](std::size_t first, int lag, unsigned rot) {
        const std::complex<double> turn = std::polar(1.0, 2.0 * M_PI * rot / symmetry);
        long count = 0;
        for (std::size_t i = first; i < first + kChunk && i < labels.size(); ++i) {
            const long k = long(labels[i].first) + lag;
            if (k < 0 || k >= long(run.channel.symbols.size())) {
                ++count;
                continue;
            }
            count += nearest_label(points, run.channel.symbols[std::size_t(k)] * turn) != labels[i].second;
        }
        return count;
    };
    if (labels.size() < kChunk) return out;

    // symbol k of the lane is near sent symbol anchor / sps + k. The lag is fitted over the first eight chunks with
    // a rotation of its own for each, because a lane that starts on the wrong outer point makes the first chunk
    // fit a wrong lag.
    const int centre = int(std::lround(run.config.anchor / run.spec.sps));
    const std::size_t fitted = std::min<std::size_t>(8, labels.size() / kChunk);
    int lag = centre;
    long least = long(fitted * kChunk) + 1;
    for (int l = centre - 64; l <= centre + 64; ++l) {
        long total = 0;
        for (std::size_t chunk = 0; chunk < fitted; ++chunk) {
            long fewest = long(kChunk) + 1;
            for (unsigned rot = 0; rot < symmetry; ++rot) fewest = std::min(fewest, wrong(chunk * kChunk, l, rot));
            total += fewest;
        }
        if (total < least) {
            least = total;
            lag = l;
        }
    }
    unsigned last = symmetry;
    for (std::size_t first = 0; first + kChunk <= labels.size(); first += kChunk) {
        unsigned rotation = 0;
        long fewest = long(kChunk) + 1;
        for (unsigned rot = 0; rot < symmetry; ++rot) {
            const long count = wrong(first, lag, rot);
            if (count < fewest) {
                fewest = count;
                rotation = rot;
            }
        }
        if (last != symmetry && rotation != last) ++out.rotations;
        last = rotation;
        out.symbols += long(kChunk);
        out.errors += fewest;
        out.worst = std::max(out.worst, fewest);
        if (fewest > long(kChunk / 2)) {
            const long at = long(labels[first].first) - long(decided);
            if (!out.bad++) out.first_bad = at;
            out.last_bad = at;
        }
    }
    return out;
}

// The lanes of top_apsk_hold_ncode0 and top_apsk_hold_ncode2 in the block model: 16APSK and 32APSK at 16 dB,
// exactly 4.0 samples per symbol and roll-off 0.2, NCODE 0 and 2, held for 20,000 symbols after the decision.
// From the start check at symbol 256 on, the symbol errors must stay within those of an ideal slicer 1.5 dB
// below Es/N0, no 256-symbol chunk may be more than half wrong, the rotation must not change, and no request
// may be raised.
int test_apsk_hold_16db(uint64_t seed) {
    Result r("demod_apsk_hold_16db");
    std::mt19937_64 rng(seed);
    const double kLossDb = 1.5;
    for (unsigned ncode : {0u, 2u}) {
        for (double phase : {0.0, 20.0, 40.0}) {
            for (unsigned cls : {kChannel16apsk, kChannel32apsk}) {
                RunSpec spec;
                spec.cls = cls;
                spec.esn0_db = 16.0;
                spec.sps = 4.0;
                spec.bank = 3;
                spec.ncode = ncode;
                spec.settle = ncode ? 3072 : 800;
                spec.max_burst = ncode ? 8 : 4;
                spec.phase = phase;
                spec.symbols = ncode ? 30500 : 23500;
                spec.forced = cls;
                spec.attempts = 1;
                Run run;
                make_run(rng, spec, run);
                unsigned requests = 0;
                for (const Attempt& attempt : run.attempts) requests += unsigned(attempt.requests.size());
                const HoldCount count = hold_errors(run, 256);
                const auto& loaded = run.demod.car().omega_loaded[run.config.lane];
                const double omega = loaded.empty() ? 0.0 : double(loaded.front()) / 68719476736.0;
                const double budget = ideal_ser(run, spec.esn0_db - kLossDb, rng());
                const long allowed = long(std::ceil(budget * double(count.symbols)));
                std::printf("  %-6s NCODE %u phase %2.0f: %ld of %ld symbols wrong (budget %ld), worst chunk %ld, %u "
                            "rotation changes, %u requests, %u chunks more than half wrong from symbol %ld to %ld, "
                            "start frequency %.2e off\n", class_name(cls), ncode, phase, count.errors, count.symbols,
                            allowed, count.worst, count.rotations, requests, count.bad, count.first_bad,
                            count.last_bad, omega - spec.residual);
                r.check(count.symbols >= 19500, "%s NCODE %u phase %.0f: %ld symbols after the start check",
                        class_name(cls), ncode, phase, count.symbols);
                r.check(count.errors <= allowed, "%s NCODE %u phase %.0f: %ld of %ld symbols wrong, budget %ld",
                        class_name(cls), ncode, phase, count.errors, count.symbols, allowed);
                r.check(count.worst <= 128 && count.rotations == 0, "%s NCODE %u phase %.0f: worst chunk %ld of 256 "
                        "wrong, %u rotation changes", class_name(cls), ncode, phase, count.worst, count.rotations);
                r.check(requests == 0, "%s NCODE %u phase %.0f: %u requests", class_name(cls), ncode, phase,
                        requests);
            }
        }
    }
    return r.finish(48);
}

// APSK start frequency from a 1,024-symbol block (NCODE 0) at 16 dB, at ten carrier phases per class and with
// the small residual of demod_apsk_hold_16db and the residual that a centroid offset leaves. Every 32APSK lane
// must start within 2e-4 cycles per symbol of its carrier, the range its phase loop pulls in from without
// slipping through its outer points. The 16APSK lanes are printed only, because their range was not measured.
int test_apsk_offset_short_block(uint64_t seed) {
    Result r("demod_apsk_offset_short_block");
    std::mt19937_64 rng(seed);
    const double kLockIn = 2e-4;
    for (double residual : {1e-5, -6e-3}) {
        for (unsigned cls : {kChannel16apsk, kChannel32apsk}) {
            int outside = 0;
            double worst = 0.0;
            for (int step = 0; step < 10; ++step) {
                RunSpec spec;
                spec.cls = cls;
                spec.esn0_db = 16.0;
                spec.sps = 4.0;
                spec.bank = 3;
                spec.ncode = 0;
                spec.settle = 800;
                spec.symbols = 4000;
                spec.phase = 9.0 * step;
                spec.residual = residual;
                spec.forced = cls;
                spec.attempts = 1;
                Run run;
                make_run(rng, spec, run);
                const auto& loaded = run.demod.car().omega_loaded[run.config.lane];
                const bool have = !loaded.empty();
                const double error = have ? double(loaded.front()) / 68719476736.0 - residual : 1.0;
                outside += std::fabs(error) >= kLockIn;
                worst = std::max(worst, std::fabs(error));
                if (cls == kChannel32apsk) {
                    r.check(have && std::fabs(error) < kLockIn, "%s residual %.0e phase %.0f: start frequency %.2e off",
                            class_name(cls), residual, spec.phase, error);
                }
            }
            std::printf("  %-6s residual %8.1e: %d of 10 lanes 2e-4 or more off, worst %.2e cycles per symbol\n",
                        class_name(cls), residual, outside, worst);
        }
    }
    return r.finish(20);
}

// symbols of the lane in symbol order, with the first one after the first decision
struct LaneSymbols {
    std::vector<std::complex<double>> values;
    std::vector<unsigned> labels;
    std::size_t decision = 0;
    bool decided = false;
};

LaneSymbols lane_symbols(const Run& run) {
    LaneSymbols out;
    for (const auto& symbol : run.demod.symbols) {
        if (symbol.flags & tkd_car::kFlagMark) continue;
        if (!out.decided && !(symbol.flags & tkd_car::kFlagAcq)) {
            out.decided = true;
            out.decision = out.values.size();
        }
        out.values.push_back(std::complex<double>(symbol.re, symbol.im) / 16384.0);
        out.labels.push_back(symbol.dec);
    }
    return out;
}

struct LockMeasure {
    double mer_db = -99.0;
    long lock = -1;
    int lag = 0;
    unsigned rotation = 0;
};

// MER against the sent symbols from settle symbols after the decision, with the lag and rotation fitted on the
// first 512 of them, and the first 250-symbol window after the decision whose MER reaches the threshold
LockMeasure lock_measure(const Run& run, const LaneSymbols& lane, std::size_t settle, double threshold_db) {
    LockMeasure out;
    const auto points = class_points(run.spec.cls);
    const unsigned symmetry = class_symmetry(run.spec.cls);
    const std::size_t from = lane.decision + settle;
    const std::size_t end = lane.values.size() > 40 ? lane.values.size() - 40 : 0;
    if (!lane.decided || from + 512 > end) return out;
    const int centre = int(std::lround(run.config.anchor / run.spec.sps));
    long best = -1;
    for (int lag = centre - 64; lag <= centre + 64; ++lag) {
        for (unsigned rot = 0; rot < symmetry; ++rot) {
            const std::complex<double> turn = std::polar(1.0, 2.0 * M_PI * rot / symmetry);
            long match = 0;
            for (std::size_t k = from; k < from + 512; ++k) {
                const long sent = long(k) + lag;
                if (sent < 0 || sent >= long(run.channel.symbols.size())) continue;
                match += nearest_label(points, run.channel.symbols[std::size_t(sent)] * turn) == lane.labels[k];
            }
            if (match > best) {
                best = match;
                out.lag = lag;
                out.rotation = rot;
            }
        }
    }
    const std::complex<double> turn = std::polar(1.0, 2.0 * M_PI * out.rotation / symmetry);
    auto error_of = [&](std::size_t k) {
        const long sent = long(k) + out.lag;
        if (sent < 0 || sent >= long(run.channel.symbols.size())) return -1.0;
        return std::norm(lane.values[k] - run.channel.symbols[std::size_t(sent)] * turn);
    };
    double signal = 0.0;
    double error = 0.0;
    for (std::size_t k = from; k < end; ++k) {
        const double e = error_of(k);
        if (e < 0) continue;
        signal += std::norm(run.channel.symbols[std::size_t(long(k) + out.lag)]);
        error += e;
    }
    out.mer_db = error > 0 ? 10.0 * std::log10(signal / error) : 99.0;
    for (std::size_t start = lane.decision; start + 250 <= end && out.lock < 0; start += 250) {
        double window = 0.0;
        for (std::size_t k = start; k < start + 250; ++k) window += std::max(0.0, error_of(k));
        if (window > 0 && 10.0 * std::log10(250.0 / window) >= threshold_db) out.lock = long(start - lane.decision);
    }
    return out;
}

struct FrequencyRow {
    unsigned cls;
    double esn0_db;
    double bound;
    std::vector<double> residuals;
};

// Carriers whose front rotator leaves the residual offset of the spectral centroid, decided by a tree that
// holds only their class, so that a classification miss does not hide the start. With lock false the loaded
// omega is checked against the residual and the choice between h and the lag frequency against the range of h.
// With lock true the lane must lock after its decision: MER within 1 dB of Es/N0 from 3,000 symbols on, no
// request, and at 20 dB the bit errors of demod_ber_20db.
void frequency_rows(Result& r, std::mt19937_64& rng, const std::vector<FrequencyRow>& rows, bool lock) {
    for (const FrequencyRow& row : rows) {
        for (double residual : row.residuals) {
            RunSpec spec;
            for (const RunSpec& base : class_specs(row.esn0_db))
                if (base.cls == row.cls) spec = base;
            spec.residual = residual;
            spec.symbols = 16000;
            spec.attempts = 1;
            spec.forced = row.cls;
            Run run;
            make_run(rng, spec, run);
            const char* name = class_name(row.cls);
            const auto& decisions = run.attempts.front().decisions;
            const bool right = !decisions.empty() && decisions.front().result.cls == row.cls;
            if (!r.check(right, "%s at %.0f dB, residual %.1e: decided %s", name, row.esn0_db, residual,
                         decisions.empty() ? "none" : class_name(decisions.front().result.cls)))
                continue;
            const auto& loaded = run.demod.car().omega_loaded[run.config.lane];
            const auto& lag = run.demod.car().lag_loaded[run.config.lane];
            if (!r.check(!loaded.empty() && lag.size() == loaded.size(), "%s: no start frequency loaded", name)) continue;
            const double omega = double(loaded.front()) / 68719476736.0;
            const double error = omega - residual;
            const bool far = lag.front().second;

            if (!lock) {
                // M = 4 except for 8PSK, where h covers half as much
                const double half_range =
                    (row.cls == kChannelBpsk ? 2.0 : row.cls == kChannel8psk ? 0.5 : 1.0) / 8192.0;
                std::printf("  %-6s %2.0f dB residual %9.2e: omega %10.3e, error %9.2e from %s\n", name, row.esn0_db,
                            residual, omega, error, far ? "the lag frequency" : "h");
                r.check(std::fabs(error) < row.bound, "%s at %.0f dB, residual %.2e: omega %.6e, error %.2e against "
                        "%.0e", name, row.esn0_db, residual, omega, error, row.bound);
                if (std::fabs(residual) > 1.5 * half_range)
                    r.check(far, "%s residual %.2e: lag frequency %.6e not taken", name, residual,
                            double(lag.front().first) / 68719476736.0);
                if (std::fabs(residual) < 0.5 * half_range)
                    r.check(!far, "%s residual %.2e: lag frequency %.6e taken in place of h", name, residual,
                            double(lag.front().first) / 68719476736.0);
                continue;
            }

            unsigned requests = 0;
            for (const Attempt& attempt : run.attempts) requests += unsigned(attempt.requests.size());
            const LaneSymbols symbols = lane_symbols(run);
            const LockMeasure measured = lock_measure(run, symbols, 3000, row.esn0_db - 1.0);
            std::printf("  %-6s %2.0f dB residual %9.2e: omega error %9.2e (%s), MER %.2f dB from 3,000 symbols, "
                        "first window at %.0f dB after %ld symbols, %u requests\n", name, row.esn0_db, residual, error,
                        far ? "lag" : "h", measured.mer_db, row.esn0_db - 1.0, measured.lock, requests);
            r.check(requests == 0, "%s at %.0f dB, residual %.2e: %u requests", name, row.esn0_db, residual, requests);
            r.check(measured.mer_db >= row.esn0_db - 1.0, "%s at %.0f dB, residual %.2e: MER %.2f dB", name,
                    row.esn0_db, residual, measured.mer_db);
            if (row.esn0_db < 20.0) continue;
            const BitErrors bits = hard_decisions(run, 3000);
            const double bound = ideal_ber(row.cls, row.esn0_db - 1.0, 400000, row.cls);
            r.check(bits.bits >= 4000L * long(class_bits(row.cls)) &&
                        bits.errors <= long(std::ceil(bound * double(bits.bits))) + 3,
                    "%s at %.0f dB, residual %.2e: %ld bit errors in %ld, bound %.2e", name, row.esn0_db, residual,
                    bits.errors, bits.bits, bound);
        }
    }
}

std::vector<FrequencyRow> frequency_rows_20db() {
    const std::vector<double> residuals = {1e-5, -2e-3, 5e-3, -8e-3, 1.2e-2, -1.2e-2};
    std::vector<FrequencyRow> rows;
    for (unsigned cls : {kChannelQpsk, kChannel8psk, kChannel16qam, kChannel64qam})
        rows.push_back({cls, 20.0, 4e-5, residuals});
    return rows;
}

std::vector<FrequencyRow> frequency_rows_low() {
    const std::vector<double> residuals = {-1.2e-2, 7e-3, 1.2e-2};
    return {{kChannelQpsk, 10.0, 6e-5, residuals}, {kChannel16qam, 10.0, 6e-5, residuals},
            {kChannel8psk, 13.0, 6e-5, residuals}};
}

// the start frequency within 4e-5 cycles per symbol at 20 dB
int test_start_frequency_20db(uint64_t seed) {
    Result r("demod_start_frequency_20db");
    std::mt19937_64 rng(seed);
    frequency_rows(r, rng, frequency_rows_20db(), false);
    return r.finish(4 * 6 * 3);
}

// within 6e-5 at 10 dB for QPSK and 16QAM and at 13 dB for 8PSK
int test_start_frequency_low(uint64_t seed) {
    Result r("demod_start_frequency_low");
    std::mt19937_64 rng(seed);
    frequency_rows(r, rng, frequency_rows_low(), false);
    return r.finish(3 * 3 * 3);
}

// the same lanes, locked after the decision
int test_start_lock_20db(uint64_t seed) {
    Result r("demod_start_lock_20db");
    std::mt19937_64 rng(seed);
    frequency_rows(r, rng, frequency_rows_20db(), true);
    return r.finish(4 * 6 * 4);
}

int test_start_lock_low(uint64_t seed) {
    Result r("demod_start_lock_low");
    std::mt19937_64 rng(seed);
    frequency_rows(r, rng, frequency_rows_low(), true);
    return r.finish(3 * 3 * 3);
}

// Square QAM lanes with 4,096- and 8,192-symbol acquisition blocks and a residual offset within the tkd_cyc line
// error, decided by a tree that holds only their class. The loop must start within 6 degrees of the carrier, and
// from symbol 300 after the decision the LLR signs must equal the sent symbols up to the symmetry of the class,
// with no more bit errors than the ideal slicer 1 dB below the Es/N0 of the lane.
int test_qam_start_block(uint64_t seed) {
    Result r("demod_qam_start_block");
    std::mt19937_64 rng(seed);
    long lanes = 0;
    for (unsigned cls : {kChannel16qam, kChannel64qam}) {
        for (unsigned ncode : {2u, 3u}) {
            for (double esn0_db : {20.0, 26.0, 32.0, 37.0}) {
                for (double residual : {-1e-5, 1e-5}) {
                    RunSpec spec;
                    for (const RunSpec& base : class_specs(esn0_db))
                        if (base.cls == cls) spec = base;
                    spec.ncode = ncode;
                    spec.residual = residual;
                    spec.symbols = ncode == 3 ? 17000 : 13000;
                    spec.attempts = 1;
                    spec.forced = cls;
                    Run run;
                    make_run(rng, spec, run);
                    const char* name = class_name(cls);
                    const auto& decisions = run.attempts.front().decisions;
                    const bool right = !decisions.empty() && decisions.front().result.cls == cls;
                    if (!r.check(right, "%s N %u at %.0f dB, residual %.1e: decided %s", name, 1024u << ncode, esn0_db,
                                 residual, decisions.empty() ? "none" : class_name(decisions.front().result.cls)))
                        continue;
                    ++lanes;

                    // Phase of the derotated symbols against the sent ones, up to a quarter turn, over the 16
                    // symbols after the decision that are turned by phi0 alone and over symbols 300 to 811
                    const LaneSymbols symbols = lane_symbols(run);
                    const LockMeasure measured = lock_measure(run, symbols, 300, esn0_db - 1.0);
                    auto phase_over = [&](std::size_t from, std::size_t to) {
                        std::complex<double> sum = 0.0;
                        for (std::size_t k = symbols.decision + from; k < symbols.decision + to && k < symbols.values.size(); ++k) {
                            const long sent = long(k) + measured.lag;
                            if (sent >= 0 && sent < long(run.channel.symbols.size()))
                                sum += symbols.values[k] * std::conj(run.channel.symbols[std::size_t(sent)]);
                        }
                        double degrees = std::arg(sum) * 180.0 / M_PI;
                        return degrees - 90.0 * std::floor((degrees + 45.0) / 90.0);
                    };
                    const double start = phase_over(0, 16);
                    const double degrees = phase_over(300, 812);

                    unsigned requests = 0;
                    for (const Attempt& attempt : run.attempts) requests += unsigned(attempt.requests.size());
                    const BitErrors bits = hard_decisions(run, 300);
                    const double bound = ideal_ber(cls, esn0_db - 1.0, 400000, cls);
                    const double omega = run.demod.car().omega_loaded[run.config.lane].empty()
                                             ? 0.0
                                             : double(run.demod.car().omega_loaded[run.config.lane].front()) /
                                                   68719476736.0;
                    std::printf("  %-6s N %5u %2.0f dB residual %8.1e: omega error %9.2e, start phase %6.1f degrees, "
                                "phase %6.1f degrees and MER %.2f dB from symbol 300, %ld bit errors in %ld (bound "
                                "%.2e), %ld bursts, %u rotation changes, %u requests\n",
                                name, 1024u << ncode, esn0_db, residual, omega - residual, start, degrees, measured.mer_db,
                                bits.errors, bits.bits, bound, bits.bursts, bits.turns, requests);
                    r.check(bits.bits >= 2500L * long(class_bits(cls)) &&
                                bits.errors <= long(std::ceil(bound * double(bits.bits))) + 3,
                            "%s N %u at %.0f dB, residual %.1e: %ld bit errors in %ld from symbol 300, bound %.2e",
                            name, 1024u << ncode, esn0_db, residual, bits.errors, bits.bits, bound);
                    r.check(std::fabs(start) < 6.0, "%s N %u at %.0f dB, residual %.1e: start phase %.1f degrees off",
                            name, 1024u << ncode, esn0_db, residual, start);
                    r.check(bits.turns == 0, "%s N %u at %.0f dB, residual %.1e: rotation changes %u times", name,
                            1024u << ncode, esn0_db, residual, bits.turns);
                    r.check(requests == 0, "%s N %u at %.0f dB, residual %.1e: %u requests", name, 1024u << ncode,
                            esn0_db, residual, requests);
                }
            }
        }
    }
    r.check(lanes == 32, "%ld of 32 lanes decided", lanes);
    return r.finish(32 * 5 + 1);
}

// a step from 8PSK to QPSK is caught by the point count and decided again
int test_reclass(uint64_t seed) {
    Result r("demod_reclass_step");
    std::mt19937_64 rng(seed);
    for (unsigned max_burst : {4u, 16u}) {
        RunSpec spec;
        spec.cls = kChannel8psk;
        spec.sps = 3.1;
        spec.bank = 4;
        spec.esn0_db = 20.0;
        spec.symbols = 40000;
        spec.switch_at = 20000;
        spec.switch_cls = kChannelQpsk;
        spec.max_burst = max_burst;
        Run run;
        make_run(rng, spec, run);
        for (const Attempt& attempt : run.attempts) {
            for (const auto& seen : attempt.decisions)
                std::printf("  LENGTH %u epoch %u block %u to %u decided %s status %u, %u symbols\n", max_burst,
                            attempt.config.epoch, seen.block_start, seen.block_end, class_name(seen.result.cls),
                            seen.result.status, seen.symbols);
            for (const auto& request : attempt.requests)
                std::printf("  LENGTH %u epoch %u request at %u reason %u placed %d, block %u to %u\n", max_burst,
                            attempt.config.epoch, request.seq, request.reason, request.placed, request.block_start,
                            request.block_end);
        }

        // the attempt that sees the change
        const Attempt* seen_change = nullptr;
        const tkd_demod::ReclassRequest* placed = nullptr;
        for (const Attempt& attempt : run.attempts)
            for (const auto& request : attempt.requests)
                if (request.placed && !placed) {
                    placed = &request;
                    seen_change = &attempt;
                }
        if (!r.check(placed != nullptr, "no request placed")) continue;
        const double switch_seq = spec.switch_at * spec.sps;
        r.check(placed->reason == tkd_llr::kReasonPoints, "reason %u", placed->reason);
        r.check(placed->seq > switch_seq && placed->seq < switch_seq + 513 * spec.sps, "request at %u, change at %.0f",
                placed->seq, switch_seq);

        // s = max(q + 512, b + 1) with b the next maximum burst boundary after the commit, pending once b - 64 <= q
        // (the boundary lead of the tkd_sch page)
        const auto& decisions = seen_change->decisions;
        if (r.check(!decisions.empty(), "no decision before the request")) {
            const uint32_t length = spec.max_burst * 1024u;
            uint32_t next = decisions.front().block_end;
            while (next <= placed->seq) next += length;
            uint32_t start = placed->seq + 512;
            if (next - 64 <= placed->seq) start = std::max(start, next + 1);
            r.check(placed->block_start == start, "block start %u for request %u, %u expected", placed->block_start,
                    placed->seq, start);
        }
        r.check(placed->block_end - placed->block_start == block_span(spec.ncode, seen_change->config.recip),
                "block %u to %u", placed->block_start, placed->block_end);
        r.check(!decisions.empty() && decisions.front().result.cls == kChannel8psk, "first decision %s",
                decisions.empty() ? "none" : class_name(decisions.front().result.cls));

        // the block decides QPSK, or is rejected as short and the retry decides QPSK
        const tkd_demod::Decision* again = nullptr;
        for (const auto& decision : decisions)
            if (decision.block_start == placed->block_start) again = &decision;
        if (r.check(again != nullptr, "no decision on the reclassification block")) {
            if (again->symbols == (1024u << spec.ncode)) {
                r.check(again->result.cls == kChannelQpsk, "reclassified to %s", class_name(again->result.cls));
            } else {
                r.check(again->result.status == tkd_cum::kShort && seen_change->rejected, "short block status %u",
                        again->result.status);
                const Attempt& last = run.attempts.back();
                r.check(&last != seen_change && !last.decisions.empty() &&
                            last.decisions.front().result.cls == kChannelQpsk,
                        "no retry decides QPSK");
            }
        }

        // the burst that ends at the reclassification block end carries RECLASS and the old class
        bool seen_end = false;
        const auto& bursts = seen_change->bursts;
        for (std::size_t i = 1; i < bursts.size(); ++i) {
            const auto& burst = bursts[i];
            r.check(burst.first_seq == bursts[i - 1].first_seq + bursts[i - 1].sample_count, "burst %zu FIRST_SEQ %u", i,
                    burst.first_seq);
            r.check(burst.first_symbol == bursts[i - 1].first_symbol + bursts[i - 1].symbol_count,
                    "burst %zu FIRST_SYMBOL %u", i, burst.first_symbol);
            if (burst.first_seq + burst.sample_count == placed->block_end) {
                seen_end = true;
                r.check(burst.cls == kChannel8psk, "burst ending at the block has class %u", burst.cls);
                if (burst.first_seq <= placed->seq) r.check(burst.flags & tkd_demod::kLlrFlagReclass, "RECLASS flag missing");
            }
            if (burst.first_seq >= placed->block_end)
                r.check(burst.cls == kChannelQpsk && burst.llr_cls == kChannelQpsk, "burst %zu after the block class %u/%u",
                        i, burst.cls, burst.llr_cls);
        }
        r.check(seen_end, "no burst ends at the reclassification block end");

    }
    return r.finish(20);
}

// steps onto a smaller constellation: each is requested within 512 symbols, the block decides the new class and
// the new class holds without another request
int test_reclass_down(uint64_t seed) {
    Result r("demod_reclass_down");
    std::mt19937_64 rng(seed);
    struct Step {
        unsigned from;
        unsigned to;
        double residual;
    };
    // the APSK carrier keeps the residual of a centroid offset, which its own estimate takes out
    const Step steps[] = {{kChannel32apsk, kChannel8psk, 2e-3}, {kChannelQpsk, kChannelBpsk, 1e-5},
                          {kChannel8psk, kChannelQpsk, 1e-5}};
    for (const Step& step : steps) {
        RunSpec spec;
        spec.cls = step.from;
        spec.sps = 3.6;
        spec.bank = 4;
        spec.esn0_db = 20.0;
        spec.symbols = 30000;
        spec.switch_at = 16000;
        spec.switch_cls = step.to;
        spec.max_burst = 0;
        spec.residual = step.residual;
        Run run;
        make_run(rng, spec, run);
        const double switch_seq = spec.switch_at * spec.sps;
        const tkd_demod::ReclassRequest* placed = nullptr;
        const Attempt* seen_change = nullptr;
        for (const Attempt& attempt : run.attempts) {
            for (const auto& seen : attempt.decisions)
                std::printf("  %s to %s: block %u to %u decided %s status %u\n", class_name(step.from), class_name(step.to),
                            seen.block_start, seen.block_end, class_name(seen.result.cls), seen.result.status);
            for (const auto& request : attempt.requests) {
                std::printf("  %s to %s: request at %u reason %u placed %d\n", class_name(step.from), class_name(step.to),
                            request.seq, request.reason, request.placed);
                if (request.placed && request.seq > switch_seq && !placed) {
                    placed = &request;
                    seen_change = &attempt;
                }
            }
        }
        if (!r.check(placed != nullptr, "%s to %s: no request after the step", class_name(step.from),
                     class_name(step.to)))
            continue;
        r.check(placed->seq < switch_seq + 512 * spec.sps, "%s to %s: request %.0f symbols after the step",
                class_name(step.from), class_name(step.to), (placed->seq - switch_seq) / spec.sps);
        const tkd_demod::Decision* again = nullptr;
        for (const auto& decision : seen_change->decisions)
            if (decision.block_start == placed->block_start) again = &decision;
        if (r.check(again != nullptr, "%s to %s: no decision on the block", class_name(step.from), class_name(step.to))) {
            r.check(again->result.cls == step.to, "%s to %s: block decided %s", class_name(step.from),
                    class_name(step.to), class_name(again->result.cls));
        }
        for (const auto& request : seen_change->requests) {
            r.check(request.seq <= placed->seq, "%s to %s: request at %u, %.0f symbols after the new commit",
                    class_name(step.from), class_name(step.to), request.seq,
                    (double(request.seq) - placed->block_end) / spec.sps);
        }
    }
    return r.finish(9);
}

// a commit taken at the next boundary doubles the LLR gain, and an end boundary closes the lane with ERROR
// an end boundary known before a reclassification block starts drops the block, as tkd_sch never places one
// while a retune is pending, and the lane ends at the boundary without a BLOCK flag
int test_end_before_block(uint64_t seed) {
    Result r("demod_end_before_block");
    std::mt19937_64 rng(seed);
    RunSpec spec;
    spec.cls = kChannel8psk;
    spec.sps = 3.1;
    spec.bank = 4;
    spec.esn0_db = 20.0;
    spec.symbols = 40000;
    spec.switch_at = 20000;
    spec.switch_cls = kChannelQpsk;
    spec.max_burst = 16;
    spec.attempts = 1;

    Run run;
    make_run(rng, spec, run);
    tkd_demod::LaneDemod demod;
    demod.keep_symbols = true;
    demod.start(run.config);
    uint32_t end_boundary = 0;
    uint32_t request_seq = 0;
    for (std::size_t n = run.config.anchor; n < run.channel.re.size(); ++n) {
        demod.push(run.channel.re[n], run.channel.im[n], uint32_t(n));
        if (end_boundary == 0 && !demod.requests().empty() && demod.requests().back().placed) {
            const auto& request = demod.requests().back();
            request_seq = request.seq;
            end_boundary = request.block_start + 8;
            std::printf("  request at %u placed for block %u to %u, end boundary at %u\n", request.seq,
                        request.block_start, request.block_end, end_boundary);
            demod.end_at(end_boundary, false);
        }
    }
    if (!r.check(end_boundary != 0, "no request placed before the end")) return r.finish(6);

    r.check(!demod.requests().back().placed, "request still marked placed after the end boundary");
    r.check(demod.decisions().size() == 1, "%zu decisions, the acquisition block only", demod.decisions().size());
    long flagged = 0;
    for (const auto& symbol : demod.symbols)
        if ((symbol.flags & tkd_car::kFlagBlock) && int32_t(symbol.seq - request_seq) > 0) ++flagged;
    r.check(flagged == 0, "%ld BLOCK tokens after the request", flagged);
    r.check(demod.state() == tkd_demod::LaneDemod::kStopped && demod.next_seq() == end_boundary,
            "lane not stopped at the end boundary");
    const auto bursts = demod.take_bursts();
    r.check(!bursts.empty() && bursts.back().first_seq + bursts.back().sample_count == end_boundary,
            "last burst does not end at the boundary");
    return r.finish(6);
}

int test_commit_end(uint64_t seed) {
    Result r("demod_commit_end");
    std::mt19937_64 rng(seed);
    RunSpec spec;
    spec.cls = kChannelQpsk;
    spec.sps = 4.0;
    spec.bank = 6;
    spec.esn0_db = 10.0;
    spec.symbols = 20000;
    spec.max_burst = 4;
    spec.attempts = 1;
    spec.phase = 0.0;

    Run run;
    make_run(rng, spec, run);
    tkd_demod::LaneConfig config = run.config;
    config.llr_gain = 0x08;
    tkd_demod::LaneDemod demod;
    demod.start(config);
    const uint32_t commit_at = 40000;
    const uint32_t end_boundary = 60001;
    for (std::size_t n = config.anchor; n < run.channel.re.size(); ++n) {
        if (n == commit_at) {
            tkd_demod::LaneBank bank;
            bank.ncode = config.ncode;
            bank.llr_gain = 0x10;
            bank.r16 = config.r16;
            bank.r32 = config.r32;
            bank.gain = config.gain;
            demod.commit(bank);
        }
        if (n == 55000) demod.end_at(end_boundary, true);
        demod.push(run.channel.re[n], run.channel.im[n], uint32_t(n));
    }
    const auto bursts = demod.take_bursts();
    if (!r.check(demod.committed() && bursts.size() >= 4, "%zu bursts, class %s", bursts.size(),
                 class_name(demod.cls())))
        return r.finish(8);

    // the burst that holds the commit keeps the old gain, the next one takes the new gain
    double before = 0.0;
    double after = 0.0;
    long count_before = 0;
    long count_after = 0;
    for (const auto& burst : bursts) {
        if (burst.acquisition) continue;
        const std::vector<int> values = unpack_llrs(burst.llr_bytes);
        const std::size_t used = std::size_t(burst.symbol_count) * 2;
        const bool old_gain = burst.first_seq + burst.sample_count <= commit_at;
        const bool new_gain = burst.first_seq > commit_at;
        for (std::size_t j = 0; j < used; ++j) {
            if (old_gain) {
                before += std::abs(values[j]);
                ++count_before;
            } else if (new_gain) {
                after += std::abs(values[j]);
                ++count_after;
            }
        }
    }
    const double ratio = count_before && count_after ? (after / count_after) / (before / count_before) : 0.0;
    std::printf("  mean |LLR| %.2f before and %.2f after the commit, ratio %.3f\n",
                count_before ? before / count_before : 0.0, count_after ? after / count_after : 0.0, ratio);
    r.check(ratio > 1.8 && ratio < 2.2, "LLR gain ratio %.3f across the commit", ratio);

    // the lane ends at the end boundary and takes no sample after it
    const auto& last = bursts.back();
    r.check(last.first_seq + last.sample_count == end_boundary, "last burst ends at %u, boundary %u",
            last.first_seq + last.sample_count, end_boundary);
    r.check(last.error && !last.reject, "last burst ERROR %d REJECT %d", last.error, last.reject);
    r.check(demod.state() == tkd_demod::LaneDemod::kStopped && demod.next_seq() == end_boundary,
            "lane not stopped at the end boundary");
    for (std::size_t i = 1; i < bursts.size(); ++i) {
        r.check(bursts[i].first_seq == bursts[i - 1].first_seq + bursts[i - 1].sample_count, "burst %zu FIRST_SEQ", i);
        r.check(bursts[i].first_symbol == bursts[i - 1].first_symbol + bursts[i - 1].symbol_count,
                "burst %zu FIRST_SYMBOL", i);
        if (i + 1 < bursts.size()) r.check(!bursts[i].error, "burst %zu ERROR", i);
    }
    return r.finish(8);
}


// fraction of the outer-ring symbols whose phase lies within `zone` radians of the nearest point, with the slicer of
// the sent constellation, over symbols first to end of the lane; a zone of 0 takes a quarter of the ring spacing
double outer_near(unsigned cls, const LaneSymbols& lane, std::size_t first, std::size_t end, double zone = 0.0) {
    const auto points = class_points(cls);
    double outer = 0.0;
    for (const auto& point : points) outer = std::max(outer, std::abs(point));
    const double quarter = zone > 0.0 ? zone : M_PI / (cls == kChannel32apsk ? 32.0 : 24.0);
    long count = 0;
    long near = 0;
    for (std::size_t k = first; k < end && k < lane.values.size(); ++k) {
        const std::complex<double> point = points[nearest_label(points, lane.values[k])];
        if (std::abs(point) < 0.99 * outer) continue;
        ++count;
        near += std::fabs(std::arg(lane.values[k] * std::conj(point))) < quarter;
    }
    return count ? double(near) / double(count) : -1.0;
}

// APSK lanes at 16 dB whose carrier steps by 1e-2 cycles per symbol 4,000 symbols after the decision, so that the
// phase loop slips through the outer points from then on, and the same lanes without the step at 15 and 16 dB. A
// stepped lane must raise a request within 4,096 symbols of the step (the bound of the lock rule of tkd_llr). A lane
// without a step raises none while it is on its points, and one by symbol 6,144 after the decision when it is off them
// from the decision on (outer fraction below 0.6 from symbol 512 on). Each lane prints the outer-ring fraction of
// outer_near per 2,048 symbols, and the fraction within atan(1/8) over the blocks that tkd_llr judges.
int test_apsk_off_points(uint64_t seed) {
    Result r("demod_apsk_off_points");
    std::mt19937_64 rng(seed);
    const double kStep = 1e-2;
    const uint32_t kAfter = 4000;
    const uint32_t kBound = 4096;
    const uint32_t kBlock = 2048;
    struct Row {
        unsigned cls;
        double esn0_db;
        bool step;
    };
    const Row rows[] = {{kChannel16apsk, 16.0, true},  {kChannel32apsk, 16.0, true},  {kChannel16apsk, 16.0, false},
                        {kChannel32apsk, 16.0, false}, {kChannel16apsk, 15.0, false}, {kChannel32apsk, 15.0, false}};
    for (double phase : {0.0, 20.0}) {
        for (const Row& row : rows) {
            RunSpec spec;
            spec.cls = row.cls;
            spec.esn0_db = row.esn0_db;
            spec.sps = 4.0;
            spec.bank = 3;
            spec.ncode = 2;
            spec.settle = 3072;
            spec.max_burst = 8;
            spec.phase = phase;
            spec.symbols = 18000;
            spec.forced = row.cls;
            spec.attempts = 1;

            // the step sample from the block end of the acquisition, as tkd_sch places it
            tkd_demod::LaneConfig planned;
            planned.anchor = spec.anchor;
            planned.settle = spec.settle;
            planned.ncode = spec.ncode;
            planned.recip = sch_recip(uint32_t(std::llround(4294967296.0 / spec.sps)));
            const uint32_t step_at = acquisition_end(planned) + uint32_t(kAfter * spec.sps);
            auto edit = [&](Run& run) {
                if (!row.step) return;
                for (std::size_t n = step_at; n < run.channel.re.size(); ++n) {
                    const double turn = 2.0 * M_PI * kStep * double(n - step_at) / spec.sps;
                    const double c = std::cos(turn);
                    const double s = std::sin(turn);
                    const double re = run.channel.re[n];
                    const double im = run.channel.im[n];
                    run.channel.re[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * c - im * s))));
                    run.channel.im[n] = int16_t(std::max(-32768.0, std::min(32767.0, std::round(re * s + im * c))));
                }
            };
            Run run;
            make_run(rng, spec, run, edit);
            const char* name = class_name(row.cls);
            if (!r.check(run.demod.committed() && !run.demod.decisions().empty(), "%s phase %.0f: no class committed",
                         name, phase))
                continue;
            r.check(run.demod.decisions().front().block_end == acquisition_end(planned),
                    "%s phase %.0f: decision at sample %u, planned %u", name, phase,
                    run.demod.decisions().front().block_end, acquisition_end(planned));

            const LaneSymbols lane = lane_symbols(run);
            std::string blocks;
            for (std::size_t first = lane.decision + 512; first + kBlock <= lane.values.size(); first += kBlock) {
                char text[16];
                std::snprintf(text, sizeof text, " %.3f", outer_near(row.cls, lane, first, first + kBlock));
                blocks += text;
            }
            std::string judged;
            for (std::size_t first = lane.decision + 2 * kBlock; first + kBlock <= lane.values.size(); first += kBlock) {
                char text[16];
                std::snprintf(text, sizeof text, " %.3f",
                              outer_near(row.cls, lane, first, first + kBlock, std::atan(1.0 / 8.0)));
                judged += text;
            }
            long latency = -1;
            unsigned requests = 0;
            for (const auto& request : run.demod.requests()) {
                ++requests;
                if (latency < 0 && request.seq >= step_at) latency = long(std::lround((request.seq - step_at) / spec.sps));
            }
            std::printf("  %-6s %.0f dB phase %2.0f %s: %u requests, first after the step %ld symbols after it, outer "
                        "fraction per %u symbols from symbol 512:%s, within atan(1/8) per judged block:%s\n", name,
                        row.esn0_db, phase, row.step ? "step" : "steady", requests, latency, kBlock, blocks.c_str(),
                        judged.c_str());
            if (!row.step) {
                const double held = outer_near(row.cls, lane, lane.decision + 512, lane.values.size());
                if (held >= 0.6) {
                    r.check(requests == 0, "%s %.0f dB phase %.0f: %u requests on a lane on its points", name,
                            row.esn0_db, phase, requests);
                    continue;
                }
                long first = -1;
                for (const auto& request : run.demod.requests())
                    if (first < 0) first = long(std::lround((request.seq - acquisition_end(planned)) / spec.sps));
                std::printf("  %-6s %.0f dB phase %2.0f: off its points from the decision (outer fraction %.3f), first "
                            "request %ld symbols after the decision\n", name, row.esn0_db, phase, held, first);
                r.check(first >= 0 && first <= 6144 + 16, "%s %.0f dB phase %.0f: off its points and no request by "
                        "symbol 6,144", name, row.esn0_db, phase);
                continue;
            }

            // aim: the lane is off its points after the step
            const std::size_t step_symbol = lane.decision + kAfter;
            const double after = outer_near(row.cls, lane, step_symbol + 512, lane.values.size());
            r.check(after < 0.6, "%s phase %.0f: outer fraction %.3f after the step, the lane is not off its points",
                    name, phase, after);
            r.check(latency >= 0 && latency <= long(kBound), "%s phase %.0f: no request within %u symbols of the step",
                    name, phase, kBound);
        }
    }
    return r.finish(24);
}

}  // namespace

int main(int argc, char** argv) {
    uint64_t seed = 1;
    std::string name;
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
        else if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
        else if (std::strcmp(argv[i], "+timing") == 0) timing_report = true;
    }
    std::map<std::string, std::function<int()>> tests = {
        {"demod_classify_15db", [&] { return test_classify(seed); }},
        {"demod_acq_block_length", [&] { return test_block_length(seed); }},
        {"demod_classify_residual", [&] { return test_classify_residual(seed); }},
        {"demod_ber_20db", [&] { return test_ber(seed); }},
        {"demod_burst_rules", [&] { return test_burst_rules(seed); }},
        {"demod_reject_noise", [&] { return test_reject(seed); }},
        {"demod_snr_20db", [&] { return test_snr(seed); }},
        {"demod_reclass_step", [&] { return test_reclass(seed); }},
        {"demod_reclass_down", [&] { return test_reclass_down(seed); }},
        {"demod_steady_no_reclass", [&] { return test_steady(seed); }},
        {"demod_apsk_start_residual", [&] { return test_apsk_start_residual(seed); }},
        {"demod_apsk_start_16db", [&] { return test_apsk_start_16db(seed); }},
        {"demod_apsk_hold_16db", [&] { return test_apsk_hold_16db(seed); }},
        {"demod_apsk_off_points", [&] { return test_apsk_off_points(seed); }},
        {"demod_apsk_offset_short_block", [&] { return test_apsk_offset_short_block(seed); }},
        {"demod_lane_levels", [&] { return test_lane_levels(seed); }},
        {"demod_end_before_block", [&] { return test_end_before_block(seed); }},
        {"demod_commit_end", [&] { return test_commit_end(seed); }},
        {"demod_start_frequency_20db", [&] { return test_start_frequency_20db(seed); }},
        {"demod_start_frequency_low", [&] { return test_start_frequency_low(seed); }},
        {"demod_start_lock_20db", [&] { return test_start_lock_20db(seed); }},
        {"demod_start_lock_low", [&] { return test_start_lock_low(seed); }},
        {"demod_qam_start_block", [&] { return test_qam_start_block(seed); }},
    };
    if (name.empty()) {
        for (const auto& test : tests) std::printf("%s\n", test.first.c_str());
        return 0;
    }
    const auto found = tests.find(name);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", name.c_str());
        std::printf("  no such test\n");
        return 1;
    }
    try {
        return found->second();
    } catch (const std::exception& error) {
        std::printf("  exception: %s\n", error.what());
        std::printf("FAIL %s\n", name.c_str());
        return 1;
    }
}
