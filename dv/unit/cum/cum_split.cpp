#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <thread>
#include <vector>

#include "tb_cum_acq.h"
#include "tb_cum_symbols.h"
#include "tkd_cum_model.h"

namespace {

using Features = std::array<int, tkd_cum::kFeatures>;

constexpr int kLanes = tkd_cum::kLanes;

// bursts and acquisition blocks of one class at one level, as cum_classify draws them
struct ClassSet {
    std::vector<Features> bursts;
    std::vector<Features> blocks;
};

// model path of the bench for one burst on a lane whose epoch and peak history are kept
Features burst_features(tkd_cum::LaneAccumulator& lane, const CumBurst& burst, const tkd_cum::LaneSettings& settings) {
    for (std::size_t k = 0; k < burst.re.size(); ++k) {
        tkd_cum::Symbol s{burst.re[k], burst.im[k], 0, 0, tkd_cum::kFlagAcq};
        if (k == 0) s.flags |= tkd_cum::kFlagBlock;
        if (k + 1 == burst.re.size()) s.flags |= tkd_cum::kFlagBoundary;
        lane.token(s, settings.ncode);
    }
    const tkd_cum::Block& block = lane.closed();
    return tkd_cum::evaluate(block.sums, block.ncode, block.is_short, settings, tkd_cum::default_tree(), 0, 0).features;
}

Features acq_features(tkd_cum::LaneAccumulator& lane, const CumAcqBlock& block) {
    for (const tkd_cum::Symbol& token : block.tokens) lane.token(token, block.settings.ncode);
    const tkd_cum::Block& closed = lane.closed();
    return tkd_cum::evaluate(closed.sums, closed.ncode, closed.is_short, block.settings, tkd_cum::default_tree(), 0, 0)
        .features;
}

std::vector<CumAcqBlock> make_blocks(unsigned cls, double esn0, int count, uint64_t seed, unsigned workers,
                                     unsigned ncode, double residual) {
    std::vector<CumAcqBlock> blocks(static_cast<std::size_t>(count));
    const auto tree = tkd_cum::default_tree();
    std::vector<std::thread> threads;
    for (unsigned w = 0; w < workers; ++w) {
        threads.emplace_back([&, w]() {
            for (int b = int(w); b < count; b += int(workers)) {
                std::mt19937_64 rng(seed * 1000003u + uint64_t(b));
                blocks[std::size_t(b)] = cum_acq_block(rng, cls, esn0, residual, tree, 0.1, 0.35, false, ncode);
            }
        });
    }
    for (auto& thread : threads) thread.join();
    return blocks;
}

// the draws of cum_classify in its order, lanes taken in turn
std::vector<std::vector<ClassSet>> draw(int bursts, uint64_t burst_seed, uint64_t acq_seed, unsigned workers,
                                        unsigned ncode, double residual) {
    const std::vector<double> levels = {8.0, 11.0, 15.0};
    std::vector<std::vector<ClassSet>> sets(levels.size(), std::vector<ClassSet>(cum_classes().size()));
    std::array<tkd_cum::LaneAccumulator, kLanes> lanes{};
    std::mt19937_64 rng(burst_seed);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    unsigned lane = 0;
    for (std::size_t l = 0; l < levels.size(); ++l) {
        for (const auto& cls : cum_classes()) {
            for (int b = 0; b < bursts; ++b) {
                const CumBurst burst = cum_burst(rng, cls, levels[l], 1024 << ncode);
                lane = (lane + 1) % kLanes;
                const tkd_cum::LaneSettings settings = cum_settings(rng, burst.noise, 0.5 + 3.5 * unit(rng), ncode);
                sets[l][cum_class_code(cls) - 1].bursts.push_back(burst_features(lanes[lane], burst, settings));
            }
        }
    }
    for (int b = 0; b < bursts; ++b) {
        const CumBurst burst = cum_noise_burst(rng, 1024 << ncode);
        lane = (lane + 1) % kLanes;
        burst_features(lanes[lane], burst, cum_settings(rng, burst.noise, 0.5 + 3.5 * unit(rng), ncode));
    }
    for (std::size_t l = 0; l < levels.size(); ++l) {
        for (const auto& cls : cum_classes()) {
            for (const CumAcqBlock& block : make_blocks(cum_class_code(cls), levels[l], bursts, acq_seed++, workers, ncode, residual)) {
                lane = (lane + 1) % kLanes;
                if (block.tokens.empty()) continue;
                sets[l][cum_class_code(cls) - 1].blocks.push_back(acq_features(lanes[lane], block));
            }
        }
        std::fprintf(stderr, "  blocks at %.0f dB drawn\n", levels[l]);
    }
    return sets;
}

struct Candidate {
    const char* name;
    std::function<double(const Features&)> value;
};

double q412(int word) { return word / 4096.0; }

const std::vector<Candidate>& candidates() {
    static const std::vector<Candidate> list = {
        {"C42", [](const Features& f) { return q412(f[tkd_cum::kC42]); }},
        {"C63", [](const Features& f) { return q412(f[tkd_cum::kC63]); }},
        {"C40", [](const Features& f) { return q412(f[tkd_cum::kC40]); }},
        {"|C40|", [](const Features& f) { return std::sqrt(q412(f[tkd_cum::kC40])); }},
        {"C63/C42", [](const Features& f) { return -q412(f[tkd_cum::kC63]) / std::min(-1e-3, q412(f[tkd_cum::kC42])); }},
        {"C42+C63/6", [](const Features& f) { return q412(f[tkd_cum::kC42]) + q412(f[tkd_cum::kC63]) / 6.0; }},
        {"C42-C40/4", [](const Features& f) { return q412(f[tkd_cum::kC42]) - q412(f[tkd_cum::kC40]) / 4.0; }},
        {"RAT", [](const Features& f) { return q412(f[tkd_cum::kRatio]); }},
    };
    return list;
}

struct Stats {
    double mean = 0.0;
    double sd = 0.0;
    double low = 1e30;
    double high = -1e30;
};

Stats stats(const std::vector<double>& values) {
    Stats s;
    for (double v : values) {
        s.mean += v;
        s.low = std::min(s.low, v);
        s.high = std::max(s.high, v);
    }
    s.mean /= double(values.size());
    for (double v : values) s.sd += (v - s.mean) * (v - s.mean);
    s.sd = std::sqrt(s.sd / double(values.size()));
    return s;
}

// separation of two classes on one candidate: the gap of the means over the summed spreads, and the margin
// at the balanced threshold, which lies the same number of spreads from both means, as a share of the gap
void separation(const char* what, const Candidate& candidate, const std::vector<Features>& first,
                const std::vector<Features>& second) {
    std::vector<double> a, b;
    for (const auto& f : first) a.push_back(candidate.value(f));
    for (const auto& f : second) b.push_back(candidate.value(f));
    const Stats sa = stats(a), sb = stats(b);
    const bool rising = sb.mean > sa.mean;
    const Stats& low = rising ? sa : sb;
    const Stats& high = rising ? sb : sa;
    const double gap = high.mean - low.mean;
    const double threshold = (low.mean * high.sd + high.mean * low.sd) / (low.sd + high.sd);
    const double margin = std::min(threshold - low.high, high.low - threshold);
    std::printf("    %-7s %-10s means %8.4f %8.4f  sd %7.4f %7.4f  gap/(sd+sd) %5.2f  balanced threshold %8.4f  "
                "margin/gap %+6.3f\n",
                what, candidate.name, sa.mean, sb.mean, sa.sd, sb.sd, gap / (low.sd + high.sd), threshold, margin / gap);
}

}  // namespace

int main(int argc, char** argv) {
    // the cum_classify draws by default, another pair of seeds for selection
    uint64_t burst_seed = 20261220, acq_seed = 1;
    int count = 100;
    unsigned workers = 2;
    unsigned ncode = 2;
    double residual = 1e-5;
    const char* dump = nullptr;
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], "+burst_seed=", 12) == 0) burst_seed = std::strtoull(argv[i] + 12, nullptr, 10);
        if (std::strncmp(argv[i], "+acq_seed=", 10) == 0) acq_seed = std::strtoull(argv[i] + 10, nullptr, 10);
        if (std::strncmp(argv[i], "+count=", 7) == 0) count = std::atoi(argv[i] + 7);
        if (std::strncmp(argv[i], "+dump=", 6) == 0) dump = argv[i] + 6;
        if (std::strncmp(argv[i], "+ncode=", 7) == 0) ncode = unsigned(std::atoi(argv[i] + 7));
        if (std::strncmp(argv[i], "+residual=", 10) == 0) residual = std::atof(argv[i] + 10);
        if (std::strncmp(argv[i], "+threads=", 9) == 0) workers = unsigned(std::max(1, std::atoi(argv[i] + 9)));
    }
    const auto sets = draw(count, burst_seed, acq_seed, workers, ncode, residual);
    if (dump) {
        FILE* out = std::fopen(dump, "w");
        for (int l = 0; l < 3; ++l)
            for (unsigned c = 0; c < sets[l].size(); ++c)
                for (int which = 0; which < 2; ++which)
                    for (const auto& row : which ? sets[l][c].blocks : sets[l][c].bursts) {
                        std::fprintf(out, "%d %u %d", l, c + 1, which);
                        for (int f : row) std::fprintf(out, " %d", f);
                        std::fprintf(out, "\n");
                    }
        std::fclose(out);
    }
    const double levels[] = {8.0, 11.0, 15.0};
    const unsigned qam16 = tkd_cum::k16qam - 1, qam64 = tkd_cum::k64qam - 1;
    for (int l = 0; l < 3; ++l) {
        std::printf("  16QAM against 64QAM at %.0f dB, %d bursts and %d acquisition blocks each of %d symbols\n",
                    levels[l], count, count, 1024 << ncode);
        for (const Candidate& candidate : candidates()) {
            separation("bursts", candidate, sets[l][qam16].bursts, sets[l][qam64].bursts);
            separation("blocks", candidate, sets[l][qam16].blocks, sets[l][qam64].blocks);
            std::vector<Features> both16 = sets[l][qam16].bursts, both64 = sets[l][qam64].bursts;
            both16.insert(both16.end(), sets[l][qam16].blocks.begin(), sets[l][qam16].blocks.end());
            both64.insert(both64.end(), sets[l][qam64].blocks.begin(), sets[l][qam64].blocks.end());
            separation("both", candidate, both16, both64);
        }
    }

    // every feature of every class, for the other splits
    for (int l = 0; l < 3; ++l) {
        std::printf("  features at %.0f dB, bursts then blocks: mean, sd, low, high\n", levels[l]);
        for (const auto& cls : cum_classes()) {
            const ClassSet& set = sets[l][cum_class_code(cls) - 1];
            for (int which = 0; which < 2; ++which) {
                const auto& rows = which ? set.blocks : set.bursts;
                std::printf("    %-7s %-6s", cls.c_str(), which ? "blocks" : "bursts");
                for (unsigned f = 0; f < unsigned(tkd_cum::kFeatures); ++f) {
                    if (f == tkd_cum::kC41 || f == tkd_cum::kC60) continue;
                    std::vector<double> v;
                    for (const auto& row : rows) v.push_back(q412(row[f]));
                    const Stats s = stats(v);
                    std::printf("  f%u %7.3f %6.3f [%7.3f %7.3f]", f, s.mean, s.sd, s.low, s.high);
                }
                std::printf("\n");
            }
        }
    }
    return 0;
}
