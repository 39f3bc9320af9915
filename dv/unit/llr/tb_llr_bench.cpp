#include "tb_llr_bench.h"

#include <algorithm>

namespace {

template <std::size_t N>
uint64_t field(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

uint64_t field(uint64_t port, int lsb, int width) { return (port >> lsb) & ((uint64_t(1) << width) - 1); }

}  // namespace

Bench::Bench(const std::string& name, uint64_t seed, int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtkd_llr>(context_.get(), "tkd_llr");
    result_ = std::make_unique<TbResult>(context_.get(), name);
    for (auto& settings : lane_settings) settings = settings_for(0.05, 0x10);

    // clock low before the first eval so that the first edge in reset is seen
    top_->clk = 0;
    top_->rst_n = 0;
    top_->car_sym_valid = 0;
    top_->sch_llr_close_valid = 0;
    top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::set_global(const GlobalSettings& global) {
    global_ = global;
    model_.set_global(global);
}

void Bench::drive_settings() {
    for (int lane = 0; lane < kLanes; ++lane) {
        const LaneSettings& settings = lane_settings[lane];
        port_set_field(top_->sch_llr_epoch, 4 * lane, 4, epochs[lane]);
        port_set_field(top_->sch_llr_noise, 22 * lane, 16, settings.noise_mant);
        port_set_field(top_->sch_llr_noise, 22 * lane + 16, 6, settings.noise_exp);
        port_set_field(top_->reg_llr_gain, 8 * lane, 8, settings.gain);
        for (int ring = 0; ring < 2; ++ring)
            port_set_field(top_->reg_llr_r16, 16 * (2 * lane + ring), 16, uint32_t(settings.r16[ring]));
        for (int ring = 0; ring < 3; ++ring)
            port_set_field(top_->reg_llr_r32, 16 * (3 * lane + ring), 16, uint32_t(settings.r32[ring]));
    }
    top_->reg_llr_err_th = global_.err_th;
    top_->reg_llr_snr_low = uint16_t(global_.snr_low);
    top_->reg_llr_k16 = global_.k16;
    top_->reg_llr_k32 = global_.k32;
}

void Bench::collect() {
    if (top_->llr_dma_valid) {
        Beat beat;
        for (int word = 0; word < 4; ++word) beat.data[word] = top_->llr_dma_beat[word];
        beat.beat = unsigned(field(top_->llr_dma_beat, kLbBeat, 2));
        beat.kind = unsigned(field(top_->llr_dma_beat, kLbKind, 1));
        beat.epoch = unsigned(field(top_->llr_dma_beat, kLbEpoch, 4));
        beat.lane = unsigned(field(top_->llr_dma_beat, kLbLane, 3));
        rtl_.beats[beat.lane].push_back(beat);
        rtl_.stream.push_back(beat);
        rtl_.stream_cycles.push_back(cycle_);
    }
    if (top_->llr_sch_req_valid) {
        Request request;
        const uint64_t word = top_->llr_sch_req;
        request.seq = uint32_t(field(word, kRqSeq, 32));
        request.epoch = unsigned(field(word, kRqEpoch, 4));
        request.lane = unsigned(field(word, kRqLane, 3));
        request.reason = unsigned(field(word, kRqReason, 2));
        rtl_.requests[request.lane].push_back(request);
        rtl_.request_cycles[request.lane].push_back(cycle_);
    }
}

void Bench::move_model_output() {
    while (!model_.beats.empty()) {
        const Beat& beat = model_.beats.front();
        expected_.beats[beat.lane].push_back(beat);
        expected_.stream.push_back(beat);
        expected_.stream_cycles.push_back(cycle_);
        model_.beats.pop_front();
    }
    while (!model_.requests.empty()) {
        const Request& request = model_.requests.front();
        expected_.requests[request.lane].push_back(request);
        model_.requests.pop_front();
    }
}

// inputs are set with the clock low, outputs are sampled before the rising edge
void Bench::step(const Step* input) {
    top_->car_sym_valid = 0;
    top_->sch_llr_close_valid = 0;
    if (input && input->set_lane) lane_settings[input->set_lane_index] = input->lane_settings;
    // a lane reset shows the new epoch from the cycle after its close
    if (epoch_change_waiting_) {
        epochs[waiting_epoch_lane_] = waiting_epoch_;
        epoch_change_waiting_ = false;
    }
    if (input && input->set_epoch && input->close_valid) {
        epoch_change_waiting_ = true;
        waiting_epoch_lane_ = input->set_epoch_lane;
        waiting_epoch_ = input->epoch;
    } else if (input && input->set_epoch) {
        epochs[input->set_epoch_lane] = input->epoch;
    }
    drive_settings();

    if (input && input->symbol_valid) {
        const Symbol& symbol = input->symbol;
        top_->car_sym_valid = 1;
        for (int word = 0; word < 3; ++word) top_->car_sym_token[word] = 0;
        port_set_field(top_->car_sym_token, kSyI, 16, uint16_t(symbol.re));
        port_set_field(top_->car_sym_token, kSyQ, 16, uint16_t(symbol.im));
        port_set_field(top_->car_sym_token, kSyDec, 6, symbol.dec);
        port_set_field(top_->car_sym_token, kSyCls, 4, symbol.cls);
        port_set_field(top_->car_sym_token, kSySeq, 32, symbol.seq);
        port_set_field(top_->car_sym_token, kSyEpoch, 4, symbol.epoch);
        port_set_field(top_->car_sym_token, kSyLane, 3, symbol.lane);
        port_set_field(top_->car_sym_token, kSyFlag, 4, symbol.flags);
        model_.symbol(symbol, epochs[symbol.lane], lane_settings[symbol.lane]);
    }
    if (input && input->close_valid) {
        top_->sch_llr_close_valid = 1;
        top_->sch_llr_close_lane = input->close_lane;
        model_.close(input->close_lane);
    }
    move_model_output();

    top_->eval();
    if (cycle_ > 0) collect();
    if (check_reset_outputs && cycles_since_reset_ <= 1 && cycle_ > 0) {
        result_->check(!top_->llr_dma_valid && !top_->llr_sch_req_valid,
                       "output valid in reset or in the first cycle after it");
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (cycles_since_reset_ < 1000) ++cycles_since_reset_;
}

void Bench::reset(int cycles) {
    top_->rst_n = 0;
    model_.reset();
    epoch_change_waiting_ = false;
    cycles_since_reset_ = 0;
    for (int i = 0; i < cycles; ++i) {
        cycles_since_reset_ = 0;
        step(nullptr);
    }
    top_->rst_n = 1;
    cycles_since_reset_ = 1;
}

// beats still queued when reset falls are lost, so only a prefix of the expected stream is due
void Bench::reset_mid_traffic(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
        cycles_since_reset_ = 0;
        Step garbage;
        garbage.symbol_valid = true;
        garbage.symbol.lane = unsigned(i % kLanes);
        garbage.symbol.epoch = epochs[garbage.symbol.lane];
        garbage.symbol.cls = tkd_llr::kQpsk;
        garbage.symbol.flags = tkd_llr::kFlagBoundary;
        garbage.close_valid = true;
        garbage.close_lane = unsigned((i + 1) % kLanes);
        step(&garbage);
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        auto& got = rtl_.beats[lane];
        const auto& want = expected_.beats[lane];
        result_->check(got.size() <= want.size(), "no more beats before the reset than the model gives");
        for (std::size_t i = 0; i < std::min(got.size(), want.size()); ++i)
            result_->check(got[i] == want[i], "beat before the reset");
        result_->check(rtl_.requests[lane].size() <= expected_.requests[lane].size(), "requests before the reset");
    }
    const auto& got = rtl_.stream;
    const auto& want = expected_.stream;
    result_->check(got.size() <= want.size() && std::equal(got.begin(), got.end(), want.begin()),
                   "stream before the reset is a prefix of the model stream");
    rtl_ = Output();
    expected_ = Output();
    model_.reset();
    epoch_change_waiting_ = false;
    top_->rst_n = 1;
    cycles_since_reset_ = 1;
}

void Bench::run(const std::vector<Step>& steps) {
    for (const Step& input : steps) {
        if (input.reset) {
            reset(3);
            continue;
        }
        step(&input);
    }
}

void Bench::drain(int cycles) {
    for (int i = 0; i < cycles; ++i) step(nullptr);
}

long Bench::compare(const char* label) {
    long mismatches = 0;

    // lanes interleave in token order, so the whole stream is checked as well as each lane
    result_->count_check();
    if (rtl_.stream != expected_.stream) {
        std::size_t index = 0;
        while (index < rtl_.stream.size() && index < expected_.stream.size() &&
               rtl_.stream[index] == expected_.stream[index])
            ++index;
        result_->fail("%s: beat stream differs from beat %zu (lane %u kind %u seen, lane %u kind %u expected)",
                      label, index, index < rtl_.stream.size() ? rtl_.stream[index].lane : 99u,
                      index < rtl_.stream.size() ? rtl_.stream[index].kind : 9u,
                      index < expected_.stream.size() ? expected_.stream[index].lane : 99u,
                      index < expected_.stream.size() ? expected_.stream[index].kind : 9u);
        ++mismatches;
    }

    // a beat leaves 21 cycles after its token with the queues empty, and later behind other beats,
    // each of which can take up to three cycles with the gaps after records
    long shortest = 1000000;
    long longest = 0;
    for (std::size_t i = 0; i < std::min(rtl_.stream.size(), expected_.stream.size()); ++i) {
        const long latency = rtl_.stream_cycles[i] - expected_.stream_cycles[i];
        shortest = std::min(shortest, latency);
        longest = std::max(longest, latency);
    }
    result_->count_check();
    if (!rtl_.stream.empty() && (shortest != kBeatLatency || longest > kBeatLatency + 3 * 3 * kQueueItems)) {
        result_->fail("%s: beat latency from %ld to %ld cycles, %d expected with the queue empty", label, shortest,
                      longest, kBeatLatency);
        ++mismatches;
    }

    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& got = rtl_.beats[lane];
        const auto& want = expected_.beats[lane];
        const std::size_t common = std::min(got.size(), want.size());
        for (std::size_t i = 0; i < common; ++i) {
            result_->count_check();
            if (!(got[i] == want[i])) {
                if (mismatches < 6) {
                    result_->fail("%s lane %d beat %zu: kind %u/%u beat %u/%u epoch %u/%u data %08x%08x%08x%08x "
                                  "expected %08x%08x%08x%08x",
                                  label, lane, i, got[i].kind, want[i].kind, got[i].beat, want[i].beat, got[i].epoch,
                                  want[i].epoch, got[i].data[3], got[i].data[2], got[i].data[1], got[i].data[0],
                                  want[i].data[3], want[i].data[2], want[i].data[1], want[i].data[0]);
                } else {
                    result_->fail("%s lane %d beat %zu differs", label, lane, i);
                }
                ++mismatches;
            }
        }
        result_->count_check();
        if (got.size() != want.size()) {
            result_->fail("%s lane %d: %zu beats, %zu expected", label, lane, got.size(), want.size());
            ++mismatches;
        }

        const auto& got_requests = rtl_.requests[lane];
        const auto& want_requests = expected_.requests[lane];
        result_->count_check();
        if (got_requests.size() != want_requests.size()) {
            result_->fail("%s lane %d: %zu requests, %zu expected", label, lane, got_requests.size(),
                          want_requests.size());
            ++mismatches;
        }
        for (std::size_t i = 0; i < std::min(got_requests.size(), want_requests.size()); ++i) {
            result_->count_check();
            if (!(got_requests[i] == want_requests[i])) {
                result_->fail("%s lane %d request %zu: seq %u epoch %u reason %u, expected seq %u epoch %u reason %u",
                              label, lane, i, got_requests[i].seq, got_requests[i].epoch, got_requests[i].reason,
                              want_requests[i].seq, want_requests[i].epoch, want_requests[i].reason);
                ++mismatches;
            }
        }
    }
    return mismatches;
}

// no llr field of a data beat may hold -32, including the two that straddle beats
void Bench::check_no_minus_32() {
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto& beats = rtl_.beats[lane];
        std::size_t i = 0;
        while (i + 2 < beats.size()) {
            if (beats[i].kind != 0 || beats[i].beat != 0) {
                ++i;
                continue;
            }
            std::array<uint32_t, 12> word{};
            for (int b = 0; b < 3; ++b)
                for (int w = 0; w < 4; ++w) word[4 * b + w] = beats[i + b].data[w];
            for (int j = 0; j < 64; ++j) {
                unsigned value = 0;
                for (int bit = 0; bit < 6; ++bit) {
                    const int position = 6 * j + bit;
                    value |= ((word[position / 32] >> (position % 32)) & 1u) << bit;
                }
                result_->check(value != 0x20, "llr of -32 in a data beat");
            }
            i += 3;
        }
    }
}

unsigned noise_exp(double n0) {
    int exp = 0;
    while (n0 * std::ldexp(1.0, 32 - exp) >= 65536.0) ++exp;
    while (exp > 0 && n0 * std::ldexp(1.0, 32 - exp) < 32768.0) --exp;
    return unsigned(exp);
}

unsigned noise_mant(double n0) {
    const double mant = std::floor(n0 * std::ldexp(1.0, 32 - int(noise_exp(n0))) + 0.5);
    return unsigned(std::min(65535.0, mant));
}

LaneSettings settings_for(double n0, unsigned gain) {
    LaneSettings settings;
    settings.gain = gain;
    settings.noise_mant = noise_mant(n0);
    settings.noise_exp = noise_exp(n0);
    return settings;
}

// symbol of carrier class carrier_cls (the lane class when zero) plus complex noise n0 at unit energy
Symbol make_symbol(std::mt19937_64& rng, Stream& stream, unsigned cls, const LaneSettings& settings, double n0,
                   unsigned flags, int forced_label, unsigned carrier_cls) {
    Symbol symbol;
    symbol.lane = stream.lane;
    symbol.epoch = stream.epoch;
    symbol.seq = stream.seq;
    stream.seq += 2;
    symbol.cls = cls;
    symbol.flags = flags;
    if (flags & tkd_llr::kFlagMark) return symbol;

    const unsigned sent_cls = carrier_cls ? carrier_cls : cls;
    auto sent_table = tkd_llr::points(sent_cls == tkd_llr::kNone ? tkd_llr::kQpsk : sent_cls, settings);
    // a bpsk carrier under a qpsk phase loop settles on the diagonal, on two of the four qpsk points
    if (sent_cls == tkd_llr::kBpsk && cls == tkd_llr::kQpsk) sent_table = {{11585, 11585}, {-11585, -11585}};
    const int label = forced_label >= 0 ? forced_label : int(rng() % sent_table.size());
    std::normal_distribution<double> gauss(0.0, std::sqrt(n0 / 2.0) * 16384.0);
    const double re = sent_table[label].first + (n0 > 0 ? gauss(rng) : 0.0);
    const double im = sent_table[label].second + (n0 > 0 ? gauss(rng) : 0.0);
    symbol.re = int16_t(tkd_llr::sat(std::llround(re), 16));
    symbol.im = int16_t(tkd_llr::sat(std::llround(im), 16));
    if ((flags & tkd_llr::kFlagAcq) == 0 && tkd_llr::bits_per_symbol(cls)) {
        symbol.dec = tkd_llr::slice(tkd_llr::points(cls, settings), symbol.re, symbol.im);
    }
    return symbol;
}

// each lane keeps its own order, back_to_back_percent of tokens follow the previous one directly
std::vector<Step> interleave(std::mt19937_64& rng, std::vector<std::deque<Step>> lanes, int back_to_back_percent) {
    std::vector<Step> steps;
    long credit = 0;
    int last_lane = -1;
    for (;;) {
        std::vector<int> ready;
        for (int lane = 0; lane < int(lanes.size()); ++lane)
            if (!lanes[lane].empty()) ready.push_back(lane);
        if (ready.empty()) break;

        // a symbol costs two cycles of credit, so the average stays at one per two cycles
        ++credit;
        bool send = credit >= 2;
        if (!send && credit >= -2 && last_lane >= 0 && !lanes[last_lane].empty() &&
            int(rng() % 100) < back_to_back_percent)
            send = true;
        if (!send) {
            steps.push_back(Step());
            continue;
        }
        int lane = ready[rng() % ready.size()];
        if (last_lane >= 0 && !lanes[last_lane].empty() && int(rng() % 100) < back_to_back_percent) lane = last_lane;
        Step step = lanes[lane].front();
        lanes[lane].pop_front();
        if (step.symbol_valid) credit -= 2;
        steps.push_back(step);
        last_lane = lane;
    }
    return steps;
}
