#include <cmath>
#include <complex>
#include <map>

#include "tb_common.h"
#include "tkd_fft_model.h"
#include VDUT_HEADER

#ifndef TWO_PER_CYCLE
#define TWO_PER_CYCLE 0
#endif

namespace {

constexpr int kLog2n = LOG2N;
constexpr int kPoints = 1 << LOG2N;
constexpr int kTwiddleWidth = 16;
constexpr bool kTwo = TWO_PER_CYCLE;
constexpr int kBeats = kTwo ? kPoints / 2 : kPoints;
constexpr int kBinBits = kTwo ? kLog2n - 1 : kLog2n;

constexpr long latency() {
    return kTwo ? kPoints / 2 + 2 * kLog2n + 3 * ((kLog2n - 2) / 2) + 1
                : kPoints + 2 * kLog2n + 3 * ((kLog2n - 1) / 2) - 2;
}

int64_t sign_extend(uint64_t value, int width) {
    const uint64_t mask = width == 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
    value &= mask;
    if (value >> (width - 1)) value |= ~mask;
    return int64_t(value);
}

uint64_t to_port(int64_t value, int width) { return uint64_t(value) & ((uint64_t(1) << width) - 1); }

struct Expected {
    long frame_key;
    int position;
    unsigned bin;
    TkdComplex first;
    TkdComplex second;
};

// drives the core, predicts every output from the frame model and checks it cycle by cycle
class FftBench {
  public:
    FftBench(VerilatedContext* context, TbResult& result)
        : context_(context), result_(result), dut_(new VDUT(context)) {}

    ~FftBench() { dut_->final(); }

    void reset(int cycles) {
        // a falling edge, so that the asynchronous reset also acts at time zero
        dut_->rst_n = 1;
        dut_->eval();
        dut_->rst_n = 0;
        for (int i = 0; i < cycles; ++i) idle_cycle(true);
        dut_->rst_n = 1;
        pending_.clear();
        segment_open_ = false;
    }

    // one cycle with no beat, optionally held in reset
    void idle_cycle(bool in_reset = false) {
        dut_->in_valid = 0;
        dut_->in_first = std::rand() & 1;
        step(in_reset);
    }

    void beat(const TkdComplex& even, const TkdComplex& odd, bool first) {
        dut_->in_valid = 1;
        dut_->in_first = first;
        set_data(even, odd);

        if (first && !(segment_open_ && (segment_count_ % kBeats) == 0)) {
            // resync, outputs of earlier samples still come out two cycles after them
            segment_open_ = true;
            ++segment_serial_;
            segment_count_ = 0;
            segment_samples_.clear();
            segment_frames_.clear();
        }
        if (segment_open_) {
            segment_samples_.push_back(even);
            if (kTwo) segment_samples_.push_back(odd);
            const long trigger = segment_count_ - latency();
            if (trigger >= 0) {
                const long frame = trigger / kBeats;
                const int position = int(trigger % kBeats);
                const std::vector<TkdComplex>& bins = frame_bins(frame);
                Expected expected;
                expected.frame_key = segment_serial_ * 1000000 + frame;
                expected.position = position;
                expected.bin = tkd_bitrev(unsigned(position), kBinBits);
                expected.first = bins[expected.bin];
                if (kTwo) expected.second = bins[expected.bin + kPoints / 2];
                pending_[cycle_ + 2] = expected;
            }
            ++segment_count_;
        }
        step(false);
    }

    long frames_checked() const { return frames_checked_; }
    long outputs_checked() const { return outputs_checked_; }
    long saturated_frames() const { return saturated_frames_; }
    // inputs and the bins seen at the ports for every complete unsaturated frame
    const std::vector<std::vector<TkdComplex>>& inputs() const { return seen_inputs_; }
    const std::vector<std::vector<TkdComplex>>& outputs() const { return seen_outputs_; }

  private:
    void set_data(const TkdComplex& even, const TkdComplex& odd) {
#if TWO_PER_CYCLE
        dut_->in0_re = to_port(even.re, IN_W);
        dut_->in0_im = to_port(even.im, IN_W);
        dut_->in1_re = to_port(odd.re, IN_W);
        dut_->in1_im = to_port(odd.im, IN_W);
#else
        (void)odd;
        dut_->in_re = to_port(even.re, IN_W);
        dut_->in_im = to_port(even.im, IN_W);
#endif
    }

    const std::vector<TkdComplex>& frame_bins(long frame) {
        while (long(segment_frames_.size()) <= frame) {
            const long index = long(segment_frames_.size());
            std::vector<TkdComplex> samples(segment_samples_.begin() + index * kPoints,
                                            segment_samples_.begin() + (index + 1) * kPoints);
            const long before = saturations();
            segment_frames_.push_back(transform(samples));
            const bool saturated = saturations() != before;
            saturated_frames_ += saturated;
            if (!saturated) unsaturated_inputs_[segment_serial_ * 1000000 + index] = samples;
        }
        return segment_frames_[frame];
    }

#if TWO_PER_CYCLE
    TkdFft2Model model_{LOG2N, IN_W, kTwiddleWidth, SHIFT_MASK};
#else
    TkdFftModel model_{LOG2N, IN_W, kTwiddleWidth, SHIFT_MASK};
#endif
    std::vector<TkdComplex> transform(const std::vector<TkdComplex>& samples) { return model_.transform(samples); }
    long saturations() const { return model_.saturations(); }

    void step(bool in_reset) {
        dut_->clk = 0;
        dut_->eval();
        check_outputs(in_reset);
        dut_->clk = 1;
        dut_->eval();
        context_->timeInc(1);
        ++cycle_;
    }

    void check_outputs(bool in_reset) {
        auto due = pending_.find(cycle_);
        const bool expected_valid = !in_reset && due != pending_.end();
        result_.count_check();
        if (bool(dut_->out_valid) != expected_valid) {
            result_.fail("cycle %ld: out_valid %d, expected %d", cycle_, int(dut_->out_valid), int(expected_valid));
        }
        if (!expected_valid || !dut_->out_valid) {
            if (due != pending_.end()) pending_.erase(due);
            return;
        }

        const Expected& expected = due->second;
        TkdComplex seen_first, seen_second;
#if TWO_PER_CYCLE
        seen_first = {sign_extend(dut_->out0_re, OUT_W), sign_extend(dut_->out0_im, OUT_W)};
        seen_second = {sign_extend(dut_->out1_re, OUT_W), sign_extend(dut_->out1_im, OUT_W)};
#else
        seen_first = {sign_extend(dut_->out_re, OUT_W), sign_extend(dut_->out_im, OUT_W)};
#endif
        const bool flags_ok = bool(dut_->out_first) == (expected.position == 0) &&
                              bool(dut_->out_last) == (expected.position == kBeats - 1) &&
                              unsigned(dut_->out_bin) == expected.bin;
        const bool data_ok = seen_first == expected.first && (!kTwo || seen_second == expected.second);
        ++outputs_checked_;
        if (expected.position == kBeats - 1) ++frames_checked_;
        record(expected, seen_first, seen_second);
        if (!flags_ok) {
            result_.fail("cycle %ld position %d: first %d last %d bin %u, expected bin %u", cycle_,
                         expected.position, int(dut_->out_first), int(dut_->out_last), unsigned(dut_->out_bin),
                         expected.bin);
        }
        if (!data_ok) {
            result_.fail("cycle %ld bin %u: (%lld, %lld) (%lld, %lld), expected (%lld, %lld) (%lld, %lld)", cycle_,
                         expected.bin, (long long)seen_first.re, (long long)seen_first.im,
                         (long long)seen_second.re, (long long)seen_second.im, (long long)expected.first.re,
                         (long long)expected.first.im, (long long)expected.second.re,
                         (long long)expected.second.im);
        }
        pending_.erase(due);
    }

    void record(const Expected& expected, const TkdComplex& first, const TkdComplex& second) {
        auto input = unsaturated_inputs_.find(expected.frame_key);
        if (input == unsaturated_inputs_.end()) return;
        SeenFrame& frame = seen_frames_[expected.frame_key];
        if (frame.bins.empty()) frame.bins.resize(kPoints);
        frame.bins[expected.bin] = first;
        if (kTwo) frame.bins[expected.bin + kPoints / 2] = second;
        if (++frame.count == kBeats) {
            seen_inputs_.push_back(input->second);
            seen_outputs_.push_back(frame.bins);
            seen_frames_.erase(expected.frame_key);
            unsaturated_inputs_.erase(input);
        }
    }

    struct SeenFrame {
        int count = 0;
        std::vector<TkdComplex> bins;
    };

    VerilatedContext* context_;
    TbResult& result_;
    std::unique_ptr<VDUT> dut_;
    long segment_serial_ = 0;
    std::map<long, std::vector<TkdComplex>> unsaturated_inputs_;
    std::map<long, SeenFrame> seen_frames_;
    long cycle_ = 0;
    bool segment_open_ = false;
    long segment_count_ = 0;
    std::vector<TkdComplex> segment_samples_;
    std::vector<std::vector<TkdComplex>> segment_frames_;
    std::map<long, Expected> pending_;
    long frames_checked_ = 0;
    long outputs_checked_ = 0;
    long saturated_frames_ = 0;
    std::vector<std::vector<TkdComplex>> seen_inputs_;
    std::vector<std::vector<TkdComplex>> seen_outputs_;
};

// frame generators
using Frame = std::vector<TkdComplex>;
const int64_t kMax = (int64_t(1) << (IN_W - 1)) - 1;
const int64_t kMin = -(int64_t(1) << (IN_W - 1));

Frame random_frame(std::mt19937_64& rng, int64_t amplitude) {
    std::uniform_int_distribution<int64_t> value(-amplitude - 1, amplitude);
    Frame frame(kPoints);
    for (auto& sample : frame) sample = {std::max(kMin, value(rng)), std::max(kMin, value(rng))};
    return frame;
}

Frame impulse_frame(std::mt19937_64& rng) {
    Frame frame(kPoints);
    std::uniform_int_distribution<int64_t> value(kMin, kMax);
    frame[rng() % kPoints] = {value(rng), value(rng)};
    if (rng() & 1) frame[0] = {kMax, kMin};
    return frame;
}

Frame tone_frame(std::mt19937_64& rng) {
    Frame frame(kPoints);
    const double bin = (rng() & 1) ? double(rng() % kPoints) : double(rng() % (kPoints * 16)) / 16.0;
    const double amplitude = double(kMax) * (0.5 + 0.49 * double(rng() % 1000) / 1000.0);
    const double phase = 2 * M_PI * double(rng() % 1000) / 1000.0;
    for (int n = 0; n < kPoints; ++n) {
        const double angle = 2 * M_PI * bin * n / kPoints + phase;
        frame[n] = {std::llround(amplitude * std::cos(angle)), std::llround(amplitude * std::sin(angle))};
    }
    return frame;
}

Frame full_scale_frame(std::mt19937_64& rng, int kind) {
    Frame frame(kPoints);
    for (int n = 0; n < kPoints; ++n) {
        switch (kind % 4) {
            case 0: frame[n] = {kMax, kMax}; break;
            case 1: frame[n] = (n & 1) ? TkdComplex{kMin, kMin} : TkdComplex{kMax, kMax}; break;
            case 2: frame[n] = {(rng() & 1) ? kMax : kMin, (rng() & 1) ? kMax : kMin}; break;
            default: frame[n] = {kMin, (n % 3) ? kMax : kMin}; break;
        }
    }
    return frame;
}

// feeds frames with random gaps and a flush behind them so that every frame comes out
void feed(FftBench& bench, std::mt19937_64& rng, const std::vector<Frame>& frames, int gap_percent,
          bool first_on_every_frame) {
    std::vector<Frame> stream(frames);
    const long flush_frames = (latency() + kBeats - 1) / kBeats;
    for (long i = 0; i < flush_frames; ++i) stream.push_back(Frame(kPoints));
    bool started = false;
    for (const Frame& frame : stream) {
        for (int beat = 0; beat < kBeats; ++beat) {
            while (int(rng() % 100) < gap_percent) bench.idle_cycle();
            const bool first = beat == 0 && (!started || first_on_every_frame);
            if (kTwo) {
                bench.beat(frame[2 * beat], frame[2 * beat + 1], first);
            } else {
                bench.beat(frame[beat], TkdComplex{}, first);
            }
        }
        started = true;
    }
    for (int i = 0; i < 8; ++i) bench.idle_cycle();
}

// worst-case error of the fixed-point core against the scaled dft, from the arithmetic of each stage
double error_bound(double amplitude) {
    const double rounding = 0.5 * std::sqrt(2.0);
    const double twiddle = rounding / std::ldexp(1.0, kTwiddleWidth - 2);
    double error = 0;
    double magnitude = amplitude;
    auto butterfly = [&](bool shift) {
        error *= 2;
        magnitude *= 2;
        if (shift) {
            error = error / 2 + rounding;
            magnitude /= 2;
        }
    };
    auto multiply = [&]() { error = error * (1 + twiddle) + magnitude * twiddle + rounding; };
    const int core_stages = kTwo ? kLog2n - 1 : kLog2n;
    for (int s = 0; s < core_stages; ++s) {
        butterfly((SHIFT_MASK >> s) & 1);
        if ((s & 1) && s <= core_stages - 2) multiply();
    }
    if (kTwo) {
        multiply();
        butterfly((SHIFT_MASK >> (kLog2n - 1)) & 1);
    }
    return error;
}

int test_dft(FftBench& bench, TbResult& result) {
    const double scale = std::ldexp(1.0, -__builtin_popcount(unsigned(SHIFT_MASK) & ((1u << kLog2n) - 1)));
    const auto& inputs = bench.inputs();
    const auto& outputs = bench.outputs();
    std::vector<std::complex<double>> roots(kPoints);
    for (int n = 0; n < kPoints; ++n) roots[n] = std::polar(1.0, -2 * M_PI * n / kPoints);
    const size_t frames = std::min<size_t>(inputs.size(), kPoints >= 4096 ? 4 : 64);
    double worst_ratio = 0;
    for (size_t f = 0; f < frames; ++f) {
        double amplitude = 0;
        for (const auto& x : inputs[f]) amplitude = std::max(amplitude, std::hypot(double(x.re), double(x.im)));
        // the double-precision dft itself carries a small error, exact sizes have a zero bound
        const double bound = error_bound(amplitude) + 1e-9 * amplitude * kPoints;
        for (int k = 0; k < kPoints; ++k) {
            std::complex<double> sum = 0;
            for (int n = 0; n < kPoints; ++n) {
                sum += std::complex<double>(double(inputs[f][n].re), double(inputs[f][n].im)) *
                       roots[(long(k) * n) % kPoints];
            }
            sum *= scale;
            const double error = std::abs(sum - std::complex<double>(double(outputs[f][k].re), double(outputs[f][k].im)));
            worst_ratio = std::max(worst_ratio, error / bound);
            result.count_check();
            if (error > bound) {
                result.fail("frame %zu bin %d: %.2f from the dft, bound %.2f", f, k, error, bound);
            }
        }
    }
    // the bound must be tight enough to reject a mirrored spectrum, the result of a wrong twiddle sign
    if (frames > 0) {
        double amplitude = 0;
        for (const auto& x : inputs[0]) amplitude = std::max(amplitude, std::hypot(double(x.re), double(x.im)));
        const double bound = error_bound(amplitude);
        double mirrored = 0;
        for (int k = 0; k < kPoints; ++k) {
            const TkdComplex& a = outputs[0][k];
            const TkdComplex& b = outputs[0][(kPoints - k) % kPoints];
            mirrored = std::max(mirrored, std::hypot(double(a.re - b.re), double(a.im - b.im)));
        }
        result.count_check();
        if (mirrored <= bound) result.fail("bound %.1f does not separate a mirrored spectrum (%.1f)", bound, mirrored);
    }
    std::printf("  dft: %zu frames, worst error %.3f of the bound\n", frames, worst_ratio);
    return int(frames);
}

void expect_frames(const FftBench& bench, TbResult& result, long frames) {
    result.count_check();
    if (bench.frames_checked() < frames) result.fail("%ld frames came out, %ld expected", bench.frames_checked(), frames);
}

}  // namespace

int main(int argc, char** argv) {
    // every test gets its own context, a model cannot restart its time
    std::unique_ptr<VerilatedContext> context;
    auto fresh = [&]() {
        context = std::make_unique<VerilatedContext>();
        context->commandArgs(argc, argv);
        context->fatalOnError(false);
    };
    const uint64_t seed = tb_seed(argc, argv);
    std::srand(unsigned(seed));
    const std::string prefix = TEST_PREFIX;
    const int frames = kPoints >= 1024 ? 4 : 24;
    int status = 0;

    // random frames with gaps, then a dft cross-check of every unsaturated frame
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 1);
        TbResult result(context.get(), prefix + "_random");
        TbResult dft(context.get(), prefix + "_dft");
        FftBench bench(context.get(), result);
        bench.reset(3);
        for (int i = 0; i < 5; ++i) bench.idle_cycle();
        std::vector<Frame> stream;
        for (int i = 0; i < frames; ++i) stream.push_back(random_frame(rng, i % 3 == 0 ? kMax / 2 : kMax >> (rng() % 8)));
        for (int i = 0; i < frames / 2; ++i) stream.push_back(tone_frame(rng));
        feed(bench, rng, stream, 30, false);
        expect_frames(bench, result, long(stream.size()));
        status |= result.finish(long(stream.size()) * kBeats);
        const int checked = test_dft(bench, dft);
        if (checked < int(stream.size()) / 2) dft.fail("only %d unsaturated frames", checked);
        status |= dft.finish(long(stream.size() / 2) * kPoints);
    }

    // impulses
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 2);
        TbResult result(context.get(), prefix + "_impulse");
        FftBench bench(context.get(), result);
        bench.reset(2);
        std::vector<Frame> stream;
        for (int i = 0; i < frames; ++i) stream.push_back(impulse_frame(rng));
        feed(bench, rng, stream, 10, true);
        expect_frames(bench, result, long(stream.size()));
        status |= result.finish(long(stream.size()) * kBeats);
    }

    // tones
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 3);
        TbResult result(context.get(), prefix + "_tone");
        FftBench bench(context.get(), result);
        bench.reset(2);
        std::vector<Frame> stream;
        for (int i = 0; i < frames; ++i) stream.push_back(tone_frame(rng));
        feed(bench, rng, stream, 15, false);
        expect_frames(bench, result, long(stream.size()));
        status |= result.finish(long(stream.size()) * kBeats);
    }

    // full-scale corners, where the multiplier may saturate
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 4);
        TbResult result(context.get(), prefix + "_full_scale");
        FftBench bench(context.get(), result);
        bench.reset(2);
        std::vector<Frame> stream;
        for (int i = 0; i < 8; ++i) stream.push_back(full_scale_frame(rng, i));
        feed(bench, rng, stream, 50, false);
        std::printf("  full scale: %ld of %zu frames saturate in the model\n", bench.saturated_frames(),
                    stream.size());
        expect_frames(bench, result, long(stream.size()));
        status |= result.finish(long(stream.size()) * kBeats);
    }

    // in_first in mid-frame drops the frame in progress and restarts the count
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 5);
        TbResult result(context.get(), prefix + "_resync");
        FftBench bench(context.get(), result);
        bench.reset(2);
        for (int round = 0; round < 3; ++round) {
            const Frame frame = random_frame(rng, kMax / 2);
            const long beats = latency() + kBeats / 2 + long(rng() % kBeats);
            for (long i = 0; i < beats; ++i) {
                if (rng() % 4 == 0) bench.idle_cycle();
                const int n = int(i % kBeats);
                bench.beat(frame[(kTwo ? 2 * n : n) % kPoints], frame[(2 * n + 1) % kPoints], i == 0);
            }
        }
        std::vector<Frame> stream;
        for (int i = 0; i < 3; ++i) stream.push_back(random_frame(rng, kMax));
        feed(bench, rng, stream, 20, true);
        expect_frames(bench, result, 3);
        status |= result.finish(3L * kBeats);
    }

    // reset in mid-traffic, then in_first in the first cycle after reset
    {
        fresh();
        std::mt19937_64 rng(seed * 7 + 6);
        TbResult result(context.get(), prefix + "_reset");
        FftBench bench(context.get(), result);
        bench.reset(2);
        const Frame frame = random_frame(rng, kMax);
        for (long i = 0; i < latency() + kBeats / 3; ++i) {
            if (rng() % 5 == 0) bench.idle_cycle();
            const int n = int(i % kBeats);
            bench.beat(frame[(kTwo ? 2 * n : n) % kPoints], frame[(2 * n + 1) % kPoints], i == 0);
        }
        bench.reset(3);

        // samples without in_first give no output
        for (int i = 0; i < kBeats + int(latency()); ++i) bench.beat(frame[i % kPoints], frame[(i + 1) % kPoints], false);

        bench.reset(1);
        std::vector<Frame> stream;
        for (int i = 0; i < 3; ++i) stream.push_back(random_frame(rng, kMax));
        feed(bench, rng, stream, 0, true);
        expect_frames(bench, result, 3);
        status |= result.finish(3L * kBeats);
    }

    return status;
}
