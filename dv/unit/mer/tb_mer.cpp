#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <string>
#include <vector>

#include "tb_channel.h"
#include "tkd_cum_model.h"
#include "tkd_demod_model.h"

namespace {

// floor word that tkd_psd would latch for a lane noise of n0 (complex variance per lane sample, full scale),
// inverting Ls = 16 FL + K0 + B(fcode) + 32 (Lg - 512) + LD(dcode) - 1024 (dcode + 32) with GAIN = 256
unsigned floor_word(double n0, unsigned dcode, unsigned fcode) {
    static const int b_floor[8] = {1082, 674, 436, 290, 196, 134, 93, 65};
    const double ls = 1024.0 * std::log2(n0);
    const double fl = (ls - 3497.0 - b_floor[fcode & 7] - 6144.0 + 1024.0 * (dcode + 32.0)) / 16.0;
    return unsigned(std::max(0L, std::min(4095L, std::lround(fl))));
}

// K = round(2^14 / (2 - kappa)) from the radii that software writes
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

struct Options {
    std::string input;
    std::string output;
    unsigned cls = kChannel64qam;
    uint32_t rate = 1u << 30;
    uint32_t rot = 0;
    unsigned bank = 6;
    double n0 = 1e-4;
    uint32_t anchor = 2048;
    unsigned settle = 2500;
    unsigned ncode = 0;
};

bool parse(int argc, char** argv, Options& options) {
    std::map<std::string, std::string> values;
    for (int i = 1; i < argc; ++i) {
        const char* text = argv[i];
        const char* equals = std::strchr(text, '=');
        if (text[0] != '+' || !equals) return false;
        values[std::string(text + 1, equals)] = equals + 1;
    }
    for (const char* key : {"in", "out", "cls", "rate", "rot", "bank", "n0"})
        if (!values.count(key)) return false;
    options.input = values["in"];
    options.output = values["out"];
    options.cls = unsigned(std::stoul(values["cls"]));
    options.rate = uint32_t(std::stoul(values["rate"]));
    options.rot = uint32_t(std::stoul(values["rot"]));
    options.bank = unsigned(std::stoul(values["bank"]));
    options.n0 = std::stod(values["n0"]);
    if (values.count("anchor")) options.anchor = uint32_t(std::stoul(values["anchor"]));
    if (values.count("settle")) options.settle = unsigned(std::stoul(values["settle"]));
    if (values.count("ncode")) options.ncode = unsigned(std::stoul(values["ncode"]));
    return true;
}

}  // namespace

int main(int argc, char** argv) {
    Options options;
    if (!parse(argc, argv, options)) {
        std::fprintf(stderr, "usage: tb_mer +in=FILE +out=FILE +cls=N +rate=W +rot=R +bank=B +n0=X "
                             "[+anchor=A] [+settle=S] [+ncode=C]\n");
        return 2;
    }

    std::vector<int16_t> pairs;
    FILE* file = std::fopen(options.input.c_str(), "rb");
    if (!file) {
        std::fprintf(stderr, "cannot open %s\n", options.input.c_str());
        return 1;
    }
    int16_t buffer[4096];
    for (std::size_t got; (got = std::fread(buffer, sizeof(int16_t), 4096, file)) > 0;)
        pairs.insert(pairs.end(), buffer, buffer + got);
    std::fclose(file);

    tkd_demod::LaneConfig config;
    config.lane = 3;
    config.epoch = 5;
    config.dcode = 2;
    config.capture_start = 0;
    config.anchor = options.anchor;
    config.rate = options.rate;
    config.recip = sch_recip(options.rate);
    config.bank = options.bank;
    config.rot = options.rot;
    config.ncode = options.ncode;
    config.settle = options.settle;
    config.max_burst = 4;
    config.floor = floor_word(options.n0, config.dcode, 0);
    config.fcode = 0;

    // the error threshold at its maximum keeps the quality monitor from asking for a new block, which
    // the floating-point chain does not model
    config.err_th = 0xFF;

    // a tree of one node whose both branches lead to the class sent, as software forces a class
    config.tree.fill(0xBEF00000u);
    config.tree[0] = tkd_cum::node_word(0, 0, tkd_cum::leaf_target(options.cls), tkd_cum::leaf_target(options.cls));

    const auto r16 = apsk_radii(kChannel16apsk);
    const auto r32 = apsk_radii(kChannel32apsk);
    config.r16 = {int32_t(std::lround(r16[0] * 16384.0)), int32_t(std::lround(r16[1] * 16384.0))};
    config.r32 = {int32_t(std::lround(r32[0] * 16384.0)), int32_t(std::lround(r32[1] * 16384.0)),
                  int32_t(std::lround(r32[2] * 16384.0))};
    config.k16 = kappa_word({config.r16[0], config.r16[1]}, {4, 12});
    config.k32 = kappa_word({config.r32[0], config.r32[1], config.r32[2]}, {4, 12, 16});

    tkd_demod::LaneDemod demod;
    demod.keep_symbols = true;
    try {
        demod.start(config);
        for (std::size_t n = config.anchor; 2 * n + 1 < pairs.size(); ++n) {
            if (demod.rejected()) break;
            demod.push(pairs[2 * n], pairs[2 * n + 1], uint32_t(n));
        }
    } catch (const std::exception& error) {
        std::fprintf(stderr, "exception: %s\n", error.what());
        return 1;
    }

    FILE* out = std::fopen(options.output.c_str(), "w");
    if (!out) {
        std::fprintf(stderr, "cannot write %s\n", options.output.c_str());
        return 1;
    }
    for (const auto& decision : demod.decisions())
        std::fprintf(out, "decision %u %u %u %u %u %u\n", decision.block_start, decision.block_end, decision.symbols,
                     decision.result.cls, decision.result.status, decision.result.gain);
    for (const auto& request : demod.requests()) std::fprintf(out, "request %u %u\n", request.seq, request.reason);
    for (const auto& symbol : demod.symbols) {
        if (symbol.flags & tkd_car::kFlagMark) continue;
        std::fprintf(out, "symbol %u %d %d %u\n", symbol.seq, symbol.re, symbol.im, symbol.flags);
    }
    std::fclose(out);
    return 0;
}
