#pragma once

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdio>
#include <fstream>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "tkd_car_model.h"
#include "top_lock.h"
#include "top_model.h"

namespace tkd {

// symbols of one carrier as tkd_channel.py --symbols writes them, sent[m - first] for symbol m
struct SentCarrier {
    int64_t first = 0;
    std::vector<std::complex<double>> symbols;
};

inline bool load_sent(const std::string& path, std::vector<SentCarrier>& carriers) {
    std::ifstream file(path, std::ios::binary);
    if (!file) return false;
    uint32_t count = 0;
    if (!file.read(reinterpret_cast<char*>(&count), sizeof(count))) return false;
    for (uint32_t c = 0; c < count; ++c) {
        SentCarrier carrier;
        uint32_t symbols = 0;
        if (!file.read(reinterpret_cast<char*>(&carrier.first), sizeof(carrier.first))) return false;
        if (!file.read(reinterpret_cast<char*>(&symbols), sizeof(symbols))) return false;
        std::vector<float> pairs(2 * size_t(symbols));
        if (symbols && !file.read(reinterpret_cast<char*>(pairs.data()), std::streamsize(pairs.size() * sizeof(float)))) {
            return false;
        }
        for (uint32_t k = 0; k < symbols; ++k) carrier.symbols.push_back({pairs[2 * k], pairs[2 * k + 1]});
        carriers.push_back(std::move(carrier));
    }
    return true;
}

// the phase loop keeps the rotational symmetry of its constellation
inline unsigned symmetry_of(unsigned cls) {
    switch (cls) {
        case tkd_cum::kBpsk: return 2;
        case tkd_cum::k8psk: return 8;
        default: return 4;
    }
}

// the carrier nearest the lane's centre
inline size_t held_carrier(const ComparedLane& lane, const Scenario& scenario) {
    const double centre = double(int32_t(lane.tuning.word)) / 4294967296.0 * kFs;
    size_t held = 0;
    for (size_t c = 1; c < scenario.truth.carriers.size(); ++c) {
        if (std::fabs(scenario.truth.carriers[c].offset_hz - centre) <
            std::fabs(scenario.truth.carriers[held].offset_hz - centre)) {
            held = c;
        }
    }
    return held;
}

inline double carrier_es_n0(const Scenario& scenario, size_t index) {
    const Carrier& carrier = scenario.truth.carriers.at(index);
    return carrier.power_db - scenario.truth.noise_db - 10 * std::log10(carrier.symbol_rate / scenario.truth.fs);
}

// Symbol error rate of an ideal slicer on the sent symbols of a carrier with complex Gaussian noise at
// es_n0_db. The slicer takes the distinct sent values as its points, so the rate owes nothing to the design.
inline double ideal_ser(const SentCarrier& carrier, double es_n0_db, uint64_t seed) {
    std::map<std::pair<float, float>, bool> distinct;
    double energy = 0;
    for (const std::complex<double>& s : carrier.symbols) {
        distinct[{float(s.real()), float(s.imag())}] = true;
        energy += std::norm(s);
    }
    if (carrier.symbols.empty()) return 1.0;
    energy /= double(carrier.symbols.size());
    std::vector<std::complex<double>> points;
    for (const auto& point : distinct) points.push_back({point.first.first, point.first.second});

    std::mt19937_64 rng(seed);
    std::normal_distribution<double> normal(0.0, std::sqrt(energy * std::pow(10.0, -es_n0_db / 10) / 2));
    uint64_t errors = 0;
    for (const std::complex<double>& s : carrier.symbols) {
        const std::complex<double> received = s + std::complex<double>(normal(rng), normal(rng));
        size_t best = 0;
        for (size_t i = 1; i < points.size(); ++i) {
            if (std::norm(received - points[i]) < std::norm(received - points[best])) best = i;
        }
        errors += std::norm(points[best] - s) > 1e-9;
    }
    return double(errors) / double(carrier.symbols.size());
}

struct SentTally {
    unsigned bursts = 0;
    uint64_t checked = 0;
    uint64_t symbol_errors = 0;
    uint64_t bit_errors = 0;
    uint64_t skipped = 0;
    unsigned slips = 0;
    unsigned failed_bursts = 0;
};

// Hard decisions of the LLRs of every data burst of one epoch against the symbols of the carrier that the lane
// holds. Each chunk of 256 symbols is aligned on its own over every lag and every rotation of the class's
// symmetry. A burst fails when more than max_ser of its symbols are wrong or when its alignment changes inside
// the burst, which is a cycle slip or a lost symbol. The probe of an alignment allows 2.5 times max_ser of
// its symbols wrong, and at least six. The first pull_in symbols after a decision are not counted. A chunk that spans the wrap of the stream is skipped, because the sent sequence starts again there.
inline SentTally check_sent(TopBench& bench, const char* what, const ComparedLane& lane, unsigned epoch,
                            const Scenario& scenario, unsigned pull_in, double max_ser) {
    SentTally tally;
    std::vector<SentCarrier> sent;
    bench.result.count_check();
    if (!load_sent(tb_case_dir() + "/" + scenario.name + ".sym", sent) || sent.size() != scenario.truth.carriers.size()) {
        bench.result.fail("%s: sent symbols of the scenario not generated", what);
        return tally;
    }

    const double centre = double(int32_t(lane.tuning.word)) / 4294967296.0 * kFs;
    const size_t held = held_carrier(lane, scenario);
    const Carrier& carrier = scenario.truth.carriers[held];
    const SentCarrier& symbols = sent[held];
    const unsigned cls = class_code(carrier.modulation);
    const double es_n0 = carrier_es_n0(scenario, held);
    std::printf("  %s: lane %d at %.3f MHz holds carrier %zu (%s at %.3f MHz, Es/N0 %.1f dB), %zu symbols sent\n", what,
                lane.lane, centre / 1e6, held, carrier.modulation.c_str(), carrier.offset_hz / 1e6, es_n0,
                symbols.symbols.size());

    // ring radii of the lane's bank
    const tkd_block::LaneBank& bank = lane.bank;
    const std::array<int32_t, 2> r16 = {int32_t(bank.apsk16 & 0xFFFF), int32_t(bank.apsk16 >> 16)};
    const std::array<int32_t, 3> r32 = {int32_t(bank.apsk32_a & 0xFFFF), int32_t(bank.apsk32_a >> 16),
                                        int32_t(bank.apsk32_b & 0xFFFF)};
    const std::vector<std::pair<int32_t, int32_t>> points = tkd_car::class_points(cls, r16, r32);
    const unsigned bits = bits_per_symbol(cls);
    const unsigned turns = symmetry_of(cls);
    bench.result.count_check();
    if (points.empty() || !bits || symbols.symbols.empty()) {
        bench.result.fail("%s: carrier modulation %s has no points", what, carrier.modulation.c_str());
        return tally;
    }

    // labels of the sent symbols after each rotation
    std::vector<std::vector<uint8_t>> sent_label(turns);
    for (unsigned r = 0; r < turns; ++r) {
        const std::complex<double> turn = std::polar(1.0, 2 * M_PI * r / turns);
        for (const std::complex<double>& s : symbols.symbols) {
            const std::complex<double> x = s * turn;
            unsigned best = 0;
            double least = 1e9;
            for (unsigned i = 0; i < points.size(); ++i) {
                const double distance = std::norm(x - std::complex<double>(points[i].first, points[i].second) / 16384.0);
                if (distance < least) {
                    least = distance;
                    best = i;
                }
            }
            sent_label[r].push_back(uint8_t(best));
        }
    }

    const size_t stream = scenario.stream.size();
    const size_t total = symbols.symbols.size();
    const size_t kChunk = 256;
    const size_t kProbe = 48;
    const unsigned probe_wrong = std::max(6u, unsigned(std::ceil(2.5 * max_ser * kProbe)));
    bool after_decision = true;
    for (const BurstCollector::Seen& seen : lane.collector->bursts) {
        const Record& r = seen.record;
        if (r.epoch != epoch || r.acquisition) continue;
        ++tally.bursts;
        bench.result.count_check();
        if (r.cls != cls) {
            bench.result.fail("%s: burst %u of epoch %u carries %s, the carrier is %s", what, r.burst, epoch,
                              tkd_block::class_name(r.cls), carrier.modulation.c_str());
            ++tally.failed_bursts;
            after_decision = true;
            continue;
        }

        // decided labels, as far as LLR groups were written
        size_t count = r.symbol_count;
        if (r.truncated) count = std::min<size_t>(count, size_t(r.first_drop) * 64 / bits);
        count = std::min(count, seen.llr_bytes.size() / 48 * 64 / bits);
        std::vector<uint8_t> label(count);
        for (size_t k = 0; k < count; ++k) {
            unsigned value = 0;
            for (unsigned b = 0; b < bits; ++b) value = (value << 1) | unsigned(llr_at(seen.llr_bytes, k * bits + b) < 0);
            label[k] = uint8_t(value);
        }

        if (tally.bursts == 1) {
            const double removed = centre + double(int32_t(r.offset)) / 4294967296.0 * kFs / double(4u << r.dcode);
            std::printf("  %s: front rotator at %.4f MHz with OFFSET, %.3e of the rate from the carrier\n", what,
                        removed / 1e6, (carrier.offset_hz - removed) / carrier.symbol_rate);
        }
        const double beats_per_symbol = r.symbol_count ? double(4u << r.dcode) * r.sample_count / r.symbol_count : 0;
        const size_t skip = after_decision ? std::min<size_t>(pull_in, count) : 0;
        after_decision = r.reclass;
        uint64_t errors = 0;
        uint64_t bit_errors = 0;
        uint64_t checked = 0;
        unsigned slips = 0;
        long last_lag = 0;
        unsigned last_turn = 0;
        bool aligned = false;
        uint64_t last_wrap = 0;
        for (size_t start = skip; start + kProbe <= count; start += kChunk) {
            const size_t length = std::min(kChunk, count - start);
            const uint64_t beat_first = r.timestamp + uint64_t(beats_per_symbol * double(start));
            const uint64_t beat_last = r.timestamp + uint64_t(beats_per_symbol * double(start + length));
            if (beat_first / stream != beat_last / stream) {
                tally.skipped += length;
                continue;
            }

            // best lag and rotation, probing the first symbols before counting the chunk
            size_t best_errors = length + 1;
            long best_lag = 0;
            unsigned best_turn = 0;
            for (unsigned t = 0; t < turns; ++t) {
                const std::vector<uint8_t>& want = sent_label[t];
                for (size_t p = 0; p + length <= total; ++p) {
                    unsigned wrong = 0;
                    for (size_t k = 0; k < kProbe && wrong <= probe_wrong; ++k) wrong += want[p + k] != label[start + k];
                    if (wrong > probe_wrong) continue;
                    size_t chunk_errors = 0;
                    for (size_t k = 0; k < length; ++k) chunk_errors += want[p + k] != label[start + k];
                    if (chunk_errors < best_errors) {
                        best_errors = chunk_errors;
                        best_lag = long(p) - long(r.first_symbol + start);
                        best_turn = t;
                    }
                }
            }
            checked += length;
            if (best_errors > length) {
                errors += length;
                bit_errors += length * bits / 2;
                aligned = false;
                continue;
            }
            errors += best_errors;
            const std::vector<uint8_t>& want = sent_label[best_turn];
            for (size_t k = 0; k < length; ++k) {
                bit_errors += __builtin_popcount(unsigned(want[size_t(best_lag + long(r.first_symbol + start + k))] ^
                                                         label[start + k]));
            }
            const uint64_t wrap = beat_first / stream;
            if (aligned && wrap == last_wrap && (best_lag != last_lag || best_turn != last_turn)) ++slips;
            aligned = true;
            last_lag = best_lag;
            last_turn = best_turn;
            last_wrap = wrap;
        }

        const double ser = checked ? double(errors) / double(checked) : 1.0;
        std::printf("  %s: burst %u of epoch %u, %u symbols, SNR %.2f dB, RECLASS %d: %" PRIu64 " of %" PRIu64
                    " symbols wrong (%" PRIu64 " bits), %u alignment changes, last rotation %u of %u, lag %ld\n",
                    what, r.burst, epoch, r.symbol_count, int16_t(r.snr) / 256.0, r.reclass, errors, checked, bit_errors,
                    slips, last_turn, turns, last_lag);
        tally.checked += checked;
        tally.symbol_errors += errors;
        tally.bit_errors += bit_errors;
        tally.slips += slips;
        bench.result.count_check();
        if (!checked || ser > max_ser || slips) {
            ++tally.failed_bursts;
            bench.result.fail("%s: burst %u of epoch %u not locked to the sent symbols: %" PRIu64 " of %" PRIu64
                              " wrong (bound %.0e), %u alignment changes", what, r.burst, epoch, errors, checked, max_ser,
                              slips);
        }
    }
    std::printf("  %s: %u data bursts, %" PRIu64 " symbols checked, %" PRIu64 " wrong, %" PRIu64 " bit errors, %" PRIu64
                " skipped at the stream wrap, %u bursts failed\n", what, tally.bursts, tally.checked,
                tally.symbol_errors, tally.bit_errors, tally.skipped, tally.failed_bursts);
    bench.result.count_check();
    if (!tally.bursts) bench.result.fail("%s: no data burst in epoch %u", what, epoch);
    return tally;
}

}  // namespace tkd
