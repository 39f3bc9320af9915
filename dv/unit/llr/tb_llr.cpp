#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <set>

#include "tb_llr_bench.h"

using namespace tkd_llr;

namespace {

struct BurstSpec {
    unsigned cls = kQpsk;
    int symbols = 100;
    double n0 = 0.05;
    unsigned gain = 0x10;
    unsigned flags = 0;
    bool mark_boundary = false;
    bool boundary = true;
    int change_at = -1;
    unsigned carrier_cls = 0;
    double noise_setting = 0.0;
    int forced_label = -1;
};

// the settings of a burst are driven from the boundary that ends the previous one, or from the start for
// the first, and held up to its own boundary, so they are stable whenever the lane latches them
void add_burst(std::mt19937_64& rng, Stream& stream, std::deque<Step>& queue, const BurstSpec& spec,
               LaneSettings settings, LaneSettings* initial = nullptr) {
    settings.gain = spec.gain;
    const double setting = spec.noise_setting > 0.0 ? spec.noise_setting : spec.n0;
    settings.noise_mant = noise_mant(setting);
    settings.noise_exp = noise_exp(setting);
    if (queue.empty()) {
        if (initial) *initial = settings;
    } else {
        queue.back().set_lane = true;
        queue.back().set_lane_index = stream.lane;
        queue.back().lane_settings = settings;
    }
    for (int k = 0; k < spec.symbols; ++k) {
        Step step;
        if (k == 0) {
            step.set_lane = true;
            step.set_lane_index = stream.lane;
            step.lane_settings = settings;
        }
        unsigned flags = spec.flags;
        if (spec.boundary && !spec.mark_boundary && k == spec.symbols - 1) flags |= kFlagBoundary;
        const unsigned carrier = (spec.change_at >= 0 && k >= spec.change_at) ? spec.carrier_cls : 0;
        step.symbol_valid = true;
        step.symbol = make_symbol(rng, stream, spec.cls, settings, spec.n0, flags, spec.forced_label, carrier);
        queue.push_back(step);
    }
    if (spec.boundary && spec.mark_boundary) {
        Step step;
        step.symbol_valid = true;
        step.symbol = make_symbol(rng, stream, spec.cls, settings, spec.n0, kFlagMark | kFlagBoundary);
        queue.push_back(step);
    }
}

std::vector<int> decode_llrs(const std::vector<Beat>& beats) {
    std::vector<int> llrs;
    for (std::size_t i = 0; i + 2 < beats.size(); ++i) {
        if (beats[i].kind != 0 || beats[i].beat != 0) continue;
        std::array<uint32_t, 12> word{};
        for (int b = 0; b < 3; ++b)
            for (int w = 0; w < 4; ++w) word[4 * b + w] = beats[i + b].data[w];
        for (int j = 0; j < 64; ++j) {
            int value = 0;
            for (int bit = 0; bit < 6; ++bit) {
                const int position = 6 * j + bit;
                value |= int((word[position / 32] >> (position % 32)) & 1u) << bit;
            }
            llrs.push_back(value >= 32 ? value - 64 : value);
        }
        i += 2;
    }
    return llrs;
}

int finish(Bench& bench, long min_checks) {
    bench.check_no_minus_32();
    return bench.result().finish(min_checks);
}

const char* class_name(unsigned cls) {
    switch (cls) {
        case kBpsk: return "bpsk";
        case kQpsk: return "qpsk";
        case k8psk: return "8psk";
        case k16apsk: return "16apsk";
        case k32apsk: return "32apsk";
        case k16qam: return "16qam";
        case k64qam: return "64qam";
        default: return "none";
    }
}

// random symbols with noise on three lanes, each long enough for a window result to take effect
int test_class(const std::string& name, unsigned cls, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed * 7919 + cls);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(3);
    const double noise[3] = {0.02, 0.06, 0.15};
    const unsigned gains[3] = {0x10, 0x28, 0x08};
    for (int lane = 0; lane < 3; ++lane) {
        Stream stream{unsigned(lane), unsigned(lane + 1), uint32_t(1000 * lane)};
        bench.epochs[lane] = stream.epoch;
        BurstSpec first;
        first.cls = cls;
        first.symbols = 3100 + 37 * lane;
        first.n0 = noise[lane];
        first.gain = gains[lane];
        add_burst(rng, stream, queues[lane], first, bench.lane_settings[lane], &bench.lane_settings[lane]);
        BurstSpec second = first;
        second.symbols = 100 + int(rng() % 300);
        second.gain = gains[(lane + 1) % 3];
        second.n0 = noise[(lane + 2) % 3];
        add_burst(rng, stream, queues[lane], second, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare(name.c_str());
    return finish(bench, 1000);
}

// every point of every class exactly, with the sign of each llr against its label bit
int test_points_exact(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_points_exact", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    const unsigned classes[7] = {kBpsk, kQpsk, k8psk, k16apsk, k32apsk, k16qam, k64qam};
    std::vector<std::deque<Step>> queues(7);
    std::vector<std::vector<int>> labels(7);
    for (int lane = 0; lane < 7; ++lane) {
        const unsigned cls = classes[lane];
        Stream stream{unsigned(lane), 3, 0};
        bench.epochs[lane] = 3;
        LaneSettings settings = settings_for(0.3, 0x04 + 0x10 * (lane % 3));
        bench.lane_settings[lane] = settings;
        const auto table = points(cls, settings);
        for (int repeat = 0; repeat < 2; ++repeat) {
            for (unsigned label = 0; label < table.size(); ++label) {
                Step step;
                if (repeat == 0 && label == 0) {
                    step.set_lane = true;
                    step.set_lane_index = unsigned(lane);
                    step.lane_settings = settings;
                }
                const bool last = repeat == 1 && label + 1 == table.size();
                step.symbol_valid = true;
                step.symbol = make_symbol(rng, stream, cls, settings, 0.0, last ? kFlagBoundary : 0, int(label));
                queues[lane].push_back(step);
                labels[lane].push_back(int(label));
            }
        }
    }
    bench.run(interleave(rng, queues, 50));
    bench.drain(300);
    bench.compare("llr_points_exact");

    // a received point is its own nearest neighbour, so no llr may favour the other bit value
    long nonzero = 0;
    for (int lane = 0; lane < 7; ++lane) {
        const unsigned nbits = bits_per_symbol(classes[lane]);
        const std::vector<int> llrs = decode_llrs(bench.expected().beats[lane]);
        for (std::size_t k = 0; k < labels[lane].size(); ++k) {
            for (unsigned b = 0; b < nbits; ++b) {
                const std::size_t index = k * nbits + b;
                if (index >= llrs.size()) break;
                const bool bit = (labels[lane][k] >> (nbits - 1 - b)) & 1;
                bench.result().check(bit ? llrs[index] <= 0 : llrs[index] >= 0, "llr sign against the label bit");
                if (llrs[index] != 0) ++nonzero;
            }
        }
    }
    bench.result().check(nonzero > 500, "exact points give non-zero llrs");
    return finish(bench, 500);
}

// scale at both ends of the clamp and the 16-bit difference saturation
int test_saturation(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_saturation", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(3);
    const unsigned classes[3] = {kQpsk, k64qam, kBpsk};
    for (int lane = 0; lane < 3; ++lane) {
        Stream stream{unsigned(lane), 9, 0};
        bench.epochs[lane] = 9;
        LaneSettings settings = settings_for(0.0005, 0xFF);
        bench.lane_settings[lane] = settings;
        for (int k = 0; k < 400; ++k) {
            Step step;
            if (k == 0) {
                step.set_lane = true;
                step.set_lane_index = unsigned(lane);
                step.lane_settings = settings;
            }
            step.symbol_valid = true;
            step.symbol = make_symbol(rng, stream, classes[lane], settings, 0.01, k == 399 ? kFlagBoundary : 0);
            // full-scale inputs saturate the difference before the scale
            if (k % 5 == 0) {
                const int16_t corners[4] = {32767, -32768, 0, 1};
                step.symbol.re = corners[rng() % 4];
                step.symbol.im = corners[rng() % 4];
                step.symbol.dec = slice(points(classes[lane], settings), step.symbol.re, step.symbol.im);
            }
            queues[lane].push_back(step);
        }
    }
    bench.run(interleave(rng, queues, 40));
    bench.drain(300);
    bench.compare("llr_saturation");

    bool high = false;
    bool low = false;
    for (int lane = 0; lane < 3; ++lane) {
        for (int value : decode_llrs(bench.expected().beats[lane])) {
            high |= value == 31;
            low |= value == -31;
        }
    }
    bench.result().check(high && low, "stimulus reaches both clamp ends");
    return finish(bench, 500);
}

// exact points of constant-modulus classes for more than three windows, so the window estimate of the
// noise is one unit and the scale from the third window on clamps at 0xFFFF
int test_scale_clamp(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_scale_clamp", seed, argc, argv);
    std::mt19937_64 rng(seed * 31 + 3);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(3);
    const unsigned classes[3] = {kQpsk, kBpsk, k8psk};
    const unsigned gains[3] = {0x10, 0x40, 0xFF};
    for (int lane = 0; lane < 3; ++lane) {
        Stream stream{unsigned(lane), unsigned(lane + 3), uint32_t(500 * lane)};
        bench.epochs[lane] = stream.epoch;
        BurstSpec spec;
        spec.cls = classes[lane];
        spec.symbols = 3300 + 50 * lane;
        spec.n0 = 0.0;
        spec.noise_setting = 0.05;
        spec.gain = gains[lane];
        add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
        bench.result().check(tkd_llr::scale_from(1, gains[lane]) == 0xFFFF, "model scale clamped for a unit noise");
    }

    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_scale_clamp");
    return finish(bench, 1000);
}

// bursts of every length class for 1 to 6 bits per symbol
int test_packing(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_packing", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    const unsigned classes[6] = {kBpsk, kQpsk, k8psk, k16qam, k32apsk, k64qam};
    std::vector<std::deque<Step>> queues(6);
    for (int lane = 0; lane < 6; ++lane) {
        Stream stream{unsigned(lane), 5, 0};
        bench.epochs[lane] = 5;
        const unsigned nbits = bits_per_symbol(classes[lane]);
        // exact fills, one symbol short and over, and random lengths
        const int filling = 64 % nbits == 0 ? int(64 / nbits) : 64;
        std::vector<int> lengths = {filling, 1, 2, 63, 65, 129};
        lengths.push_back(int(192 / nbits));
        lengths.push_back(int(192 / nbits) + 1);
        for (int i = 0; i < 6; ++i) lengths.push_back(1 + int(rng() % 200));
        for (int length : lengths) {
            BurstSpec spec;
            spec.cls = classes[lane];
            spec.symbols = length;
            spec.n0 = 0.03;
            add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
        }
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_packing");

    std::set<unsigned> pads;
    for (const Record& record : bench.model().records) pads.insert(record.pad);
    bench.result().check(pads.count(0) && pads.size() > 10, "pad values spread");
    return finish(bench, 500);
}

// partial groups, records with window and decision snr, mark boundaries, short and acquisition bursts
int test_boundary(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_boundary", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(3);
    Stream stream0{0, 2, 100};
    bench.epochs[0] = 2;
    BurstSpec acquisition;
    acquisition.cls = kNone;
    acquisition.flags = kFlagAcq;
    acquisition.symbols = 300;
    add_burst(rng, stream0, queues[0], acquisition, bench.lane_settings[0], &bench.lane_settings[0]);
    BurstSpec exact;
    exact.cls = kQpsk;
    exact.symbols = 1024;
    exact.n0 = 0.04;
    add_burst(rng, stream0, queues[0], exact, bench.lane_settings[0], &bench.lane_settings[0]);
    BurstSpec marked = exact;
    marked.symbols = 1100;
    marked.mark_boundary = true;
    add_burst(rng, stream0, queues[0], marked, bench.lane_settings[0], &bench.lane_settings[0]);
    BurstSpec shortest = exact;
    shortest.symbols = 37;
    add_burst(rng, stream0, queues[0], shortest, bench.lane_settings[0], &bench.lane_settings[0]);

    Stream stream1{1, 7, 0};
    bench.epochs[1] = 7;
    BurstSpec noisy;
    noisy.cls = k8psk;
    noisy.symbols = 1500;
    noisy.n0 = 0.5;
    add_burst(rng, stream1, queues[1], noisy, bench.lane_settings[1], &bench.lane_settings[1]);
    noisy.symbols = 45;
    add_burst(rng, stream1, queues[1], noisy, bench.lane_settings[1], &bench.lane_settings[1]);

    Stream stream2{2, 0, 0};
    bench.epochs[2] = 0;
    BurstSpec qam;
    qam.cls = k16qam;
    qam.symbols = 2100;
    qam.n0 = 0.01;
    add_burst(rng, stream2, queues[2], qam, bench.lane_settings[2], &bench.lane_settings[2]);

    // ends long after the result of window 1 is ready, which is not yet in force
    queues.emplace_back();
    Stream stream3{3, 4, 0};
    bench.epochs[3] = 4;
    BurstSpec late;
    late.cls = k8psk;
    late.symbols = 2600;
    late.n0 = 0.03;
    add_burst(rng, stream3, queues[3], late, bench.lane_settings[3], &bench.lane_settings[3]);

    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_boundary");

    unsigned flags = 0;
    bool partial = false;
    for (const Record& record : bench.model().records) {
        flags |= record.flags;
        partial |= record.pad != 0;
    }
    bench.result().check(bench.model().records.size() == 8, "eight records in the model");
    bench.result().check(partial && (flags & kRecordShort) && (flags & kRecordSnrLow) && (flags & kRecordAcq),
                         "stimulus covers pad, SHORT, SNR_LOW and ACQ");
    return finish(bench, 300);
}

// lane reset in mid-burst with a neighbour running, stale tokens after it, and a new epoch
int test_close(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_close", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(3);
    Stream stream0{0, 4, 0};
    Stream stream1{1, 1, 0};
    bench.epochs[0] = 4;
    bench.epochs[1] = 1;

    BurstSpec spec;
    spec.cls = k8psk;
    spec.symbols = 523;
    spec.n0 = 0.03;
    spec.boundary = false;
    add_burst(rng, stream0, queues[0], spec, bench.lane_settings[0], &bench.lane_settings[0]);

    // close in the cycle of a lane 0 symbol, which is taken ahead of it
    Step closing;
    closing.symbol_valid = true;
    closing.symbol = make_symbol(rng, stream0, k8psk, bench.lane_settings[0], 0.03);
    closing.close_valid = true;
    closing.close_lane = 0;
    closing.set_epoch = true;
    closing.set_epoch_lane = 0;
    closing.epoch = 5;
    queues[0].push_back(closing);

    for (int k = 0; k < 5; ++k) {
        Step stale;
        stale.symbol_valid = true;
        stale.symbol = make_symbol(rng, stream0, k8psk, bench.lane_settings[0], 0.03);
        queues[0].push_back(stale);
    }

    Stream fresh{0, 5, 0};
    BurstSpec after;
    after.cls = k16apsk;
    after.symbols = 211;
    after.n0 = 0.02;
    add_burst(rng, fresh, queues[0], after, bench.lane_settings[0], &bench.lane_settings[0]);

    BurstSpec neighbour;
    neighbour.cls = kQpsk;
    neighbour.symbols = 1400;
    neighbour.n0 = 0.05;
    add_burst(rng, stream1, queues[1], neighbour, bench.lane_settings[1], &bench.lane_settings[1]);

    // a close right after a boundary gives an empty record, a lane without a context gives none
    Stream stream2{2, 9, 0};
    bench.epochs[2] = 9;
    BurstSpec ended;
    ended.cls = k64qam;
    ended.symbols = 150;
    ended.n0 = 0.01;
    add_burst(rng, stream2, queues[2], ended, bench.lane_settings[2], &bench.lane_settings[2]);
    for (unsigned lane : {2u, 3u}) {
        Step closing;
        closing.close_valid = true;
        closing.close_lane = lane;
        closing.set_epoch = true;
        closing.set_epoch_lane = lane;
        closing.epoch = 10;
        queues[2].push_back(closing);
    }

    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_close");

    bool old_epoch_record = false;
    for (const Beat& beat : bench.expected().beats[0]) old_epoch_record |= beat.kind == 1 && beat.epoch == 4;
    bench.result().check(old_epoch_record, "close record with the old epoch expected");
    const auto& lane2 = bench.expected().beats[2];
    bench.result().check(lane2.size() >= 2 && lane2.back().kind == 1 && lane2[lane2.size() - 2].kind == 1,
                         "empty record after a boundary expected");
    bench.result().check(bench.expected().beats[3].empty(), "no record for a lane without a context");
    return finish(bench, 300);
}

std::deque<Step> isolation_lane(uint64_t seed, unsigned lane, LaneSettings* initial) {
    std::mt19937_64 rng(seed + 17);
    std::deque<Step> queue;
    Stream stream{lane, 6, 40};
    LaneSettings settings;
    BurstSpec first;
    first.cls = k8psk;
    first.symbols = 2600;
    first.n0 = 0.04;
    add_burst(rng, stream, queue, first, settings, initial);
    BurstSpec second;
    second.cls = k64qam;
    second.symbols = 1300;
    second.n0 = 0.005;
    second.gain = 0x30;
    add_burst(rng, stream, queue, second, settings);
    BurstSpec third;
    third.cls = k32apsk;
    third.symbols = 1100;
    third.n0 = 0.01;
    add_burst(rng, stream, queue, third, settings);
    return queue;
}

// the same lane stream alone and among seven busy neighbours gives bit-identical output
int test_isolation(const std::string& name, uint64_t seed, int argc, char** argv) {
    const unsigned lane = 3;
    std::vector<Beat> alone_beats;
    std::vector<Request> alone_requests;
    int status = 0;
    {
        Bench bench(name + "_alone", seed, argc, argv);
        std::mt19937_64 rng(seed);
        bench.reset(4);
        bench.epochs[lane] = 6;
        std::vector<std::deque<Step>> queues(1);
        queues[0] = isolation_lane(seed, lane, &bench.lane_settings[lane]);
        bench.run(interleave(rng, queues, 0));
        bench.drain(400);
        bench.compare("alone");
        alone_beats = bench.rtl().beats[lane];
        alone_requests = bench.rtl().requests[lane];
        status |= finish(bench, 300);
    }

    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed + 1);
    bench.reset(4);
    std::vector<std::deque<Step>> queues(8);
    for (unsigned other = 0; other < 8; ++other) {
        bench.epochs[other] = 6;
        if (other == lane) {
            queues[other] = isolation_lane(seed, lane, &bench.lane_settings[lane]);
            continue;
        }
        Stream stream{other, 6, 0};
        // windows of the neighbours close near those of the lane under test
        BurstSpec spec;
        spec.cls = 1 + other % 7;
        spec.symbols = 2048 + int(other);
        spec.n0 = 0.03;
        spec.gain = 0x10 + other;
        add_burst(rng, stream, queues[other], spec, bench.lane_settings[other], &bench.lane_settings[other]);
        spec.symbols = 1500;
        add_burst(rng, stream, queues[other], spec, bench.lane_settings[other], &bench.lane_settings[other]);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(600);
    bench.compare("interleaved");

    const auto& beats = bench.rtl().beats[lane];
    bench.result().check(beats.size() == alone_beats.size(), "same number of beats alone and interleaved");
    for (std::size_t i = 0; i < std::min(beats.size(), alone_beats.size()); ++i)
        bench.result().check(beats[i] == alone_beats[i], "beat identical alone and interleaved");
    bench.result().check(bench.rtl().requests[lane].size() == alone_requests.size(),
                         "same requests alone and interleaved");
    return status | finish(bench, 300);
}

// one lane with token pairs in consecutive cycles, then the same lane spread out
int test_back_to_back(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_back_to_back", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    bench.epochs[5] = 11;
    Stream stream{5, 11, 0};
    std::deque<Step> fast;
    BurstSpec spec;
    spec.cls = k32apsk;
    spec.symbols = 2500;
    spec.n0 = 0.01;
    add_burst(rng, stream, fast, spec, bench.lane_settings[5], &bench.lane_settings[5]);
    spec.cls = k16apsk;
    spec.symbols = 777;
    add_burst(rng, stream, fast, spec, bench.lane_settings[5], &bench.lane_settings[5]);
    spec.cls = kBpsk;
    spec.symbols = 1111;
    const std::size_t fast_steps = fast.size();
    add_burst(rng, stream, fast, spec, bench.lane_settings[5], &bench.lane_settings[5]);
    std::deque<Step> slow(fast.begin() + long(fast_steps), fast.end());
    fast.resize(fast_steps);

    std::vector<Step> steps;
    while (!fast.empty()) {
        for (int k = 0; k < 2 && !fast.empty(); ++k) {
            steps.push_back(fast.front());
            fast.pop_front();
        }
        steps.push_back(Step());
        steps.push_back(Step());
    }
    while (!slow.empty()) {
        steps.push_back(slow.front());
        slow.pop_front();
        for (int k = 0; k < int(rng() % 12); ++k) steps.push_back(Step());
    }
    bench.run(steps);
    bench.drain(400);
    bench.compare("llr_back_to_back");
    return finish(bench, 300);
}

// request latency after a modulation change of the carrier, the lane class staying as it was
int test_monitor_step(const std::string& name, unsigned lane_cls, unsigned carrier_cls, double n0, uint64_t seed,
                      int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    // a change at symbol 0 falls in the first window, which is not judged
    const int change_offsets[4] = {1000, 1280, 1535, 0};
    std::vector<std::deque<Step>> queues(4);
    for (int lane = 0; lane < 4; ++lane) {
        Stream stream{unsigned(lane), 8, 0};
        bench.epochs[lane] = 8;
        BurstSpec spec;
        spec.cls = lane_cls;
        spec.symbols = 2600;
        spec.n0 = n0;
        spec.change_at = change_offsets[lane];
        spec.carrier_cls = carrier_cls;
        add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare(name.c_str());

    for (int lane = 0; lane < 4; ++lane) {
        const auto& requests = bench.rtl().requests[lane];
        bench.result().check(!bench.expected().requests[lane].empty(), "model raises a request");
        bench.result().check(!requests.empty(), "rtl raises a request");
        if (requests.empty()) continue;
        const long symbol = long(requests[0].seq / 2);
        const long latency = symbol - change_offsets[lane];
        std::printf("  %s lane %d: request at symbol %ld, %ld symbols after the change, reason %u\n", name.c_str(),
                    lane, symbol, latency, requests[0].reason);
        bench.result().check(latency >= 0 && latency < 512, "request within 512 symbols of the change");
    }
    return finish(bench, 30);
}

// no request on a steady carrier of any class
int test_monitor_steady(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_monitor_steady", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    const unsigned classes[7] = {kBpsk, kQpsk, k8psk, k16apsk, k32apsk, k16qam, k64qam};
    const double noise[7] = {0.1, 0.1, 0.1, 0.02, 0.01, 0.02, 0.005};
    std::vector<std::deque<Step>> queues(7);
    for (int lane = 0; lane < 7; ++lane) {
        Stream stream{unsigned(lane), 12 % 16, 0};
        bench.epochs[lane] = 12;
        BurstSpec spec;
        spec.cls = classes[lane];
        spec.symbols = 2600;
        spec.n0 = noise[lane];
        add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }

    // an unmodulated bpsk carrier uses one of two points, which is no reason for a request
    queues.emplace_back();
    Stream pilot{7, 12, 0};
    bench.epochs[7] = 12;
    BurstSpec spec;
    spec.cls = kBpsk;
    spec.symbols = 1200;
    spec.n0 = 0.1;
    spec.forced_label = 0;
    add_burst(rng, pilot, queues[7], spec, bench.lane_settings[7], &bench.lane_settings[7]);

    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_monitor_steady");
    for (int lane = 0; lane < 8; ++lane) {
        bench.result().check(bench.rtl().requests[lane].empty(), "no request from the rtl on a steady carrier");
        bench.result().check(bench.expected().requests[lane].empty(), "no request from the model on a steady carrier");
    }
    return finish(bench, 100);
}

// no request on a steady carrier at high snr, where the latched noise is near or below one lsb of q.14
int test_monitor_steady_high_snr(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_monitor_steady_high_snr", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    // lanes 3 and 5 truncate the latched noise to one and zero lsb, lane 4 latches a noise below the true one
    const unsigned classes[8] = {kQpsk, k16qam, k64qam, kQpsk, kQpsk, kQpsk, k64qam, k8psk};
    const double noise[8] = {1e-4, 1e-4, 1e-4, 1.2e-4, 7.08e-5, 1e-5, 2e-5, 1e-4};
    const double latched[8] = {1e-4, 1e-4, 1e-4, 1.2e-4, 1.8e-5, 1e-5, 2e-5, 1e-4};
    std::vector<std::deque<Step>> queues(8);
    for (int lane = 0; lane < 8; ++lane) {
        Stream stream{unsigned(lane), 5, 0};
        bench.epochs[lane] = 5;
        BurstSpec spec;
        spec.cls = classes[lane];
        spec.symbols = 3000;
        spec.n0 = noise[lane];
        spec.noise_setting = latched[lane];
        add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }

    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_monitor_steady_high_snr");
    for (int lane = 0; lane < 8; ++lane) {
        bench.result().check(bench.rtl().requests[lane].empty(), "no request from the rtl on a steady carrier");
        bench.result().check(bench.expected().requests[lane].empty(), "no request from the model on a steady carrier");
        if (!bench.rtl().requests[lane].empty())
            std::printf("  llr_monitor_steady_high_snr lane %d: request at symbol %ld, reason %u\n", lane,
                        long(bench.rtl().requests[lane][0].seq / 2), bench.rtl().requests[lane][0].reason);
    }
    return finish(bench, 100);
}

// record snr on both sides of SNR_LOW, and monitor error sums on both sides of the threshold
int test_thresholds(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_thresholds", seed, argc, argv);
    std::mt19937_64 rng(seed);
    GlobalSettings global;
    global.snr_low = 0x606;
    global.err_th = 0x1C;
    bench.set_global(global);
    bench.reset(4);

    // decision noise 0.25 gives a record snr of exactly 0x606, 0.2539 one step below
    std::vector<std::deque<Step>> queues(7);
    Stream stream0{0, 1, 0};
    bench.epochs[0] = 1;
    for (int burst = 0; burst < 4; ++burst) {
        BurstSpec spec;
        spec.cls = kQpsk;
        spec.symbols = 300;
        spec.n0 = burst % 2 ? 0.25390625 : 0.25;
        add_burst(rng, stream0, queues[0], spec, bench.lane_settings[0], &bench.lane_settings[0]);
    }

    // latched noise near the measured error over Te, so that windows fall on both sides
    const double ratios[6] = {0.48, 0.51, 0.54, 0.57, 0.60, 0.63};
    for (unsigned lane = 1; lane < 7; ++lane) {
        Stream stream{lane, 2, 0};
        bench.epochs[lane] = 2;
        for (int burst = 0; burst < 4; ++burst) {
            BurstSpec spec;
            spec.cls = lane % 2 ? kQpsk : k8psk;
            spec.symbols = 800;
            spec.n0 = 0.05;
            spec.noise_setting = 0.05 * ratios[(lane + burst) % 6];
            add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
        }
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_thresholds");

    unsigned low = 0;
    unsigned reclass = 0;
    for (const Record& record : bench.model().records) {
        low += (record.flags & kRecordSnrLow) != 0;
        reclass += (record.flags & kRecordReclass) != 0;
    }
    bench.result().check(low == 2, "two records below SNR_LOW");
    bench.result().check(reclass > 2 && reclass < 22, "error requests on some bursts only");
    std::printf("  llr_thresholds: %u of 24 monitored bursts raised a request\n", reclass);
    return finish(bench, 300);
}

// block tokens: radii latched from them on, monitor off up to the boundary
int test_block(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_block", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    const unsigned classes[4] = {k16apsk, k32apsk, kQpsk, k8psk};
    std::vector<std::deque<Step>> queues(4);
    for (unsigned lane = 0; lane < 4; ++lane) {
        Stream stream{lane, 3, 0};
        bench.epochs[lane] = 3;
        BurstSpec spec;
        spec.cls = classes[lane];
        spec.symbols = 1500;
        spec.n0 = 0.01;
        spec.change_at = 900;
        spec.carrier_cls = lane == 2 ? k8psk : (lane == 3 ? kQpsk : 0);
        add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);

        // odd lanes mark the block with a token of its own
        const std::size_t start = 700;
        LaneSettings settings = queues[lane].front().lane_settings;
        settings.r16 = {0x1800, 0x4900};
        settings.r32 = {0x1000, 0x2C00, 0x5200};
        Step block;
        if (lane % 2) {
            block.symbol_valid = true;
            block.symbol = queues[lane][start].symbol;
            block.symbol.flags = kFlagMark | kFlagBlock;
            queues[lane].insert(queues[lane].begin() + long(start), block);
        } else {
            queues[lane][start].symbol.flags |= kFlagBlock;
        }
        queues[lane][start].set_lane = true;
        queues[lane][start].set_lane_index = lane;
        queues[lane][start].lane_settings = settings;
        spec.symbols = 600;
        spec.change_at = -1;
        add_burst(rng, stream, queues[lane], spec, settings);
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(400);
    bench.compare("llr_block");
    for (int lane = 0; lane < 4; ++lane)
        bench.result().check(bench.rtl().requests[lane].empty(), "no request after a block token");
    return finish(bench, 300);
}

// boundaries of all eight lanes close together, each token queueing a full group, a padded group and a record
int test_boundary_crowd(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_boundary_crowd", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    // symbol 10 of a 64qam burst holds llrs 60 to 65, so it completes a group and starts the next
    std::vector<std::deque<Step>> queues(8);
    for (unsigned lane = 0; lane < 8; ++lane) {
        Stream stream{lane, 7, 0};
        bench.epochs[lane] = 7;
        for (int burst = 0; burst < 4; ++burst) {
            BurstSpec spec;
            spec.cls = k64qam;
            spec.symbols = 11;
            spec.n0 = 0.01;
            add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
        }
    }
    std::vector<Step> steps;
    for (std::size_t k = 0; k < queues[0].size(); ++k) {
        for (unsigned lane = 0; lane < 8; ++lane) {
            steps.push_back(queues[lane][k]);
            steps.push_back(Step());
        }
    }
    bench.run(steps);
    bench.drain(400);
    bench.compare("llr_boundary_crowd");
    return finish(bench, 300);
}

// lane resets of every lane in consecutive cycles while one lane sends a token every cycle. The closed
// lanes hold whole groups only, so the closes queue records and little else.
int test_close_crowd(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_close_crowd", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(8);
    std::vector<Stream> streams;
    for (unsigned lane = 0; lane < 8; ++lane) {
        streams.push_back(Stream{lane, 2, 0});
        bench.epochs[lane] = 2;
        BurstSpec spec;
        spec.cls = lane == 7 ? kQpsk : kBpsk;
        spec.symbols = lane == 7 ? 64 : 128;
        spec.boundary = false;
        add_burst(rng, streams[lane], queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }
    std::vector<Step> steps = interleave(rng, queues, 30);

    // lane 7 sends back to back while lanes 0 to 7 are closed one per cycle
    LaneSettings settings = bench.lane_settings[7];
    for (unsigned cycle = 0; cycle < 16; ++cycle) {
        Step step;
        step.symbol_valid = true;
        step.symbol = make_symbol(rng, streams[7], kQpsk, settings, 0.01);
        if (cycle < 8) {
            step.close_valid = true;
            step.close_lane = cycle;
            step.set_epoch = true;
            step.set_epoch_lane = cycle;
            step.epoch = 3;
        }
        steps.push_back(step);
    }
    for (int k = 0; k < 16; ++k) steps.push_back(Step());

    // every lane starts epoch 3 right away
    std::vector<std::deque<Step>> after(8);
    for (unsigned lane = 0; lane < 8; ++lane) {
        Stream stream{lane, 3, 0};
        BurstSpec spec;
        spec.cls = 7 - lane % 7;
        spec.symbols = 50 + int(rng() % 50);
        add_burst(rng, stream, after[lane], spec, bench.lane_settings[lane]);
    }
    const std::vector<Step> rest = interleave(rng, after, 30);
    steps.insert(steps.end(), rest.begin(), rest.end());

    bench.run(steps);
    bench.drain(400);
    bench.compare("llr_close_crowd");
    return finish(bench, 200);
}

// the worst rate of both queues: a token every cycle while all eight lanes reach a boundary that completes
// a group and leaves a partial one, then one symbol per lane, then all eight lanes closed in consecutive
// cycles, each close with a token beside it
int test_queue_worst(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_queue_worst", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    // 107 symbols of 64qam are 642 llrs, so the last symbol completes group 10 and leaves two llrs
    std::vector<std::deque<Step>> queues(8);
    std::vector<Stream> streams;
    std::vector<Step> boundaries;
    for (unsigned lane = 0; lane < 8; ++lane) {
        streams.push_back(Stream{lane, 6, 0});
        bench.epochs[lane] = 6;
        BurstSpec spec;
        spec.cls = k64qam;
        spec.symbols = 107;
        spec.n0 = 0.01;
        add_burst(rng, streams[lane], queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
        boundaries.push_back(queues[lane].back());
        queues[lane].pop_back();
    }
    std::vector<Step> steps = interleave(rng, queues, 30);
    steps.insert(steps.end(), boundaries.begin(), boundaries.end());

    for (unsigned lane = 0; lane < 8; ++lane) {
        Step step;
        step.symbol_valid = true;
        step.symbol = make_symbol(rng, streams[lane], k64qam, bench.lane_settings[lane], 0.01);
        steps.push_back(step);
    }

    // lane k is closed while lane k + 1 sends, lane 0 starts its new epoch beside the last close
    std::vector<Stream> fresh;
    for (unsigned lane = 0; lane < 8; ++lane) fresh.push_back(Stream{lane, 7, 0});
    for (unsigned lane = 0; lane < 8; ++lane) {
        Step step;
        step.symbol_valid = true;
        if (lane < 7) {
            step.symbol = make_symbol(rng, streams[lane + 1], k64qam, bench.lane_settings[lane + 1], 0.01);
        } else {
            step.symbol = make_symbol(rng, fresh[0], k64qam, bench.lane_settings[0], 0.01);
        }
        step.close_valid = true;
        step.close_lane = lane;
        step.set_epoch = true;
        step.set_epoch_lane = lane;
        step.epoch = 7;
        steps.push_back(step);
    }

    // tokens of the new epochs keep coming every cycle, then at the average rate
    for (int cycle = 0; cycle < 24; ++cycle) {
        const unsigned lane = unsigned(cycle + 1) % 8;
        Step step;
        step.symbol_valid = true;
        step.symbol = make_symbol(rng, fresh[lane], k64qam, bench.lane_settings[lane], 0.01);
        steps.push_back(step);
    }
    std::vector<std::deque<Step>> after(8);
    for (unsigned lane = 0; lane < 8; ++lane) {
        BurstSpec spec;
        spec.cls = k64qam;
        spec.symbols = 40;
        spec.n0 = 0.01;
        add_burst(rng, fresh[lane], after[lane], spec, bench.lane_settings[lane]);
    }
    const std::vector<Step> rest = interleave(rng, after, 30);
    steps.insert(steps.end(), rest.begin(), rest.end());

    bench.run(steps);
    bench.drain(600);
    bench.compare("llr_queue_worst");
    return finish(bench, 300);
}

// settings change around the first token of every burst, which alone latches them
int test_latch_points(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_latch_points", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    auto scramble = [&](LaneSettings settings) {
        settings.gain = 1 + unsigned(rng() % 255);
        settings.noise_mant = 0x8000 + unsigned(rng() % 0x8000);
        settings.noise_exp = 8 + unsigned(rng() % 10);
        settings.r16 = {0x1000 + int(rng() % 0x800), 0x4000 + int(rng() % 0x1000)};
        settings.r32 = {0x0E00 + int(rng() % 0x200), 0x2A00 + int(rng() % 0x400), 0x5000 + int(rng() % 0x400)};
        return settings;
    };

    std::vector<std::deque<Step>> queues(4);
    for (unsigned lane = 0; lane < 4; ++lane) {
        Stream stream{lane, 5, 0};
        bench.epochs[lane] = 5;
        for (int burst = 0; burst < 6; ++burst) {
            BurstSpec spec;
            spec.cls = 1 + unsigned(rng() % 7);
            spec.symbols = 1 + int(rng() % 400);
            spec.n0 = 0.005 + 0.1 * double(rng() % 100) / 100.0;
            spec.gain = 1 + unsigned(rng() % 255);
            const std::size_t start = queues[lane].size();
            add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
            const LaneSettings real = queues[lane][start].lane_settings;
            if (start > 0) queues[lane][start - 1].lane_settings = scramble(real);

            // the page does not give the sampling cycle within the pipeline, so the levels change only
            // twenty tokens (at least twenty cycles) after the first one
            if (spec.symbols > 20) {
                queues[lane][start + 20].set_lane = true;
                queues[lane][start + 20].set_lane_index = lane;
                queues[lane][start + 20].lane_settings = scramble(real);
            }
        }
    }
    bench.run(interleave(rng, queues, 50));
    bench.drain(400);
    bench.compare("llr_latch_points");
    return finish(bench, 300);
}

// global reset with bursts open on four lanes, a token in the first cycle after it
int test_global_reset(uint64_t seed, int argc, char** argv) {
    Bench bench("llr_global_reset", seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(4);
    std::vector<Stream> streams;
    for (int lane = 0; lane < 4; ++lane) {
        streams.push_back(Stream{unsigned(lane), unsigned(2 + lane), 0});
        bench.epochs[lane] = 2 + lane;
        BurstSpec spec;
        spec.cls = 1 + lane;
        spec.symbols = 700;
        spec.n0 = 0.03;
        add_burst(rng, streams[lane], queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }
    std::vector<Step> steps = interleave(rng, queues, 30);
    steps.resize(steps.size() / 2);
    bench.run(steps);

    bench.reset_mid_traffic(3);

    // the same epochs continue, so a context that kept its epoch would show
    std::vector<std::deque<Step>> after(4);
    for (int lane = 0; lane < 4; ++lane) {
        BurstSpec spec;
        spec.cls = 7 - lane;
        spec.symbols = 300 + 50 * lane;
        spec.n0 = 0.02;
        add_burst(rng, streams[lane], after[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
    }
    std::vector<Step> rest = interleave(rng, after, 30);
    while (!rest.empty() && !rest.front().symbol_valid) rest.erase(rest.begin());
    bench.run(rest);
    bench.drain(400);
    bench.compare("after reset");
    return finish(bench, 300);
}

// eight lanes, random classes, lengths, gains and lane resets
int test_random(const std::string& name, uint64_t seed, int argc, char** argv) {
    Bench bench(name, seed, argc, argv);
    std::mt19937_64 rng(seed);
    bench.reset(4);

    std::vector<std::deque<Step>> queues(8);
    for (unsigned lane = 0; lane < 8; ++lane) {
        unsigned epoch = unsigned(rng() % 16);
        bench.epochs[lane] = epoch;
        Stream stream{lane, epoch, uint32_t(rng())};
        for (int burst = 0; burst < 4; ++burst) {
            BurstSpec spec;
            spec.cls = 1 + unsigned(rng() % 7);
            spec.symbols = 1 + int(rng() % 3000);
            spec.n0 = 0.002 + 0.2 * double(rng() % 1000) / 1000.0;
            spec.gain = 1 + unsigned(rng() % 255);
            spec.mark_boundary = rng() % 4 == 0;
            const bool reset_lane = rng() % 5 == 0;
            spec.boundary = !reset_lane;
            add_burst(rng, stream, queues[lane], spec, bench.lane_settings[lane], &bench.lane_settings[lane]);
            if (reset_lane) {
                Step closing;
                closing.close_valid = true;
                closing.close_lane = lane;
                closing.set_epoch = true;
                closing.set_epoch_lane = lane;
                epoch = (epoch + 1) % 16;
                closing.epoch = epoch;
                queues[lane].push_back(closing);
                stream.epoch = epoch;
                stream.seq = 0;
            }
        }
    }
    bench.run(interleave(rng, queues, 30));
    bench.drain(600);
    bench.compare(name.c_str());
    return finish(bench, 1000);
}

}  // namespace

int test_monitor_short_bursts(uint64_t seed, int argc, char** argv);
int test_monitor_late_step(uint64_t seed, int argc, char** argv);
int test_monitor_apsk_lock(uint64_t seed, int argc, char** argv);

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    std::string test;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;

    std::map<std::string, std::function<int()>> tests;
    const unsigned classes[7] = {kBpsk, kQpsk, k8psk, k16apsk, k32apsk, k16qam, k64qam};
    for (unsigned cls : classes) {
        const std::string name = std::string("llr_class_") + class_name(cls);
        tests[name] = [=]() { return test_class(name, cls, seed, argc, argv); };
    }
    tests["llr_points_exact"] = [&]() { return test_points_exact(seed, argc, argv); };
    tests["llr_saturation"] = [&]() { return test_saturation(seed, argc, argv); };
    tests["llr_scale_clamp"] = [&]() { return test_scale_clamp(seed, argc, argv); };
    tests["llr_packing"] = [&]() { return test_packing(seed, argc, argv); };
    tests["llr_boundary"] = [&]() { return test_boundary(seed, argc, argv); };
    tests["llr_close"] = [&]() { return test_close(seed, argc, argv); };
    // the second round runs the stimulus of seed + 5, where a seed sweep found a record fault
    for (int round = 0; round < 2; ++round) {
        const std::string name = "llr_isolation_" + std::to_string(round);
        tests[name] = [=]() { return test_isolation(name, seed + 5 * round, argc, argv); };
    }
    tests["llr_back_to_back"] = [&]() { return test_back_to_back(seed, argc, argv); };
    tests["llr_monitor_qpsk_8psk"] = [&]() {
        return test_monitor_step("llr_monitor_qpsk_8psk", kQpsk, k8psk, 0.03, seed, argc, argv);
    };
    tests["llr_monitor_8psk_qpsk"] = [&]() {
        return test_monitor_step("llr_monitor_8psk_qpsk", k8psk, kQpsk, 0.1, seed, argc, argv);
    };
    tests["llr_monitor_qpsk_bpsk"] = [&]() {
        return test_monitor_step("llr_monitor_qpsk_bpsk", kQpsk, kBpsk, 0.1, seed, argc, argv);
    };
    tests["llr_monitor_steady"] = [&]() { return test_monitor_steady(seed, argc, argv); };
    tests["llr_monitor_apsk_lock"] = [&]() { return test_monitor_apsk_lock(seed, argc, argv); };
    tests["llr_queue_worst"] = [&]() { return test_queue_worst(seed, argc, argv); };
    tests["llr_monitor_qpsk_8psk_high_snr"] = [&]() {
        return test_monitor_step("llr_monitor_qpsk_8psk_high_snr", kQpsk, k8psk, 1e-4, seed, argc, argv);
    };
    tests["llr_monitor_steady_high_snr"] = [&]() { return test_monitor_steady_high_snr(seed, argc, argv); };
    tests["llr_monitor_short_bursts"] = [&]() { return test_monitor_short_bursts(seed, argc, argv); };
    tests["llr_monitor_late_step"] = [&]() { return test_monitor_late_step(seed, argc, argv); };
    tests["llr_block"] = [&]() { return test_block(seed, argc, argv); };
    tests["llr_boundary_crowd"] = [&]() { return test_boundary_crowd(seed, argc, argv); };
    tests["llr_close_crowd"] = [&]() { return test_close_crowd(seed, argc, argv); };
    tests["llr_latch_points"] = [&]() { return test_latch_points(seed, argc, argv); };
    tests["llr_thresholds"] = [&]() { return test_thresholds(seed, argc, argv); };
    tests["llr_global_reset"] = [&]() { return test_global_reset(seed, argc, argv); };
    for (int round = 0; round < 3; ++round) {
        const std::string name = "llr_random_" + std::to_string(round);
        tests[name] = [=]() { return test_random(name, seed + 2 * round, argc, argv); };
    }

    auto found = tests.find(test);
    if (found == tests.end()) {
        std::printf("FAIL %s\n", test.empty() ? "llr_unknown_test" : test.c_str());
        return 1;
    }
    return found->second();
}
