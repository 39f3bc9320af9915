#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>

#include "tb_channel.h"
#include "tb_tim_bench.h"

namespace {

using tkd_tim::kFlagBlock;
using tkd_tim::kFlagBoundary;
using tkd_tim::kFlagMark;
using tkd_tim::kFlagStrobe;
using tkd_tim::kSampleBlock;
using tkd_tim::kSampleBoundary;

constexpr long kWatchdog = 400000;

uint32_t rate_for(double sps) { return uint32_t(std::llround(4.0 / sps * double(1u << 30))); }

void load_lane(Bench& bench, unsigned lane, const std::vector<Sample>& samples) {
    for (const Sample& sample : samples) bench.push(lane, sample);
}

std::vector<Sample> channel_samples(std::mt19937_64& rng, const ChannelSpec& spec, unsigned epoch,
                                    ChannelOut* kept = nullptr) {
    ChannelOut out = make_channel(rng, spec);
    auto samples = lane_samples(out.re, out.im, epoch, 1000);
    if (kept) *kept = std::move(out);
    return samples;
}

std::vector<std::complex<double>> strobes(const std::vector<Timed>& tokens, std::size_t skip) {
    std::vector<std::complex<double>> values;
    for (const auto& timed : tokens) {
        if (!(timed.token.flags & kFlagStrobe)) continue;
        values.emplace_back(timed.token.re / 32768.0, timed.token.im / 32768.0);
    }
    if (skip >= values.size()) return {};
    return std::vector<std::complex<double>>(values.begin() + long(skip), values.end());
}

// lane rates over the whole range, with W = 2 exactly at the decimation boundary, clamped by the nco
int test_rates(Bench& bench) {
    const uint32_t rates[kLanes] = {1u << 29, 0x2E8BA2E9u, 1u << 30, 0x55555555u,
                                    0x6AAAAAABu, 0x7FFFFFFFu, 0x80000000u, 0};
    for (int lane = 0; lane < kLanes; ++lane) {
        uint32_t rate = rates[lane];
        if (rate == 0) rate = uint32_t((1u << 29) + bench.rng() % (3u << 29));
        const double sps = 4.0 * double(1u << 30) / double(rate);
        ChannelSpec spec;
        spec.sps = sps;
        spec.symbols = 1200;
        spec.alpha = 0.05 * (lane % 7 + 1);
        spec.tau = 0.1 * lane;
        spec.esn0_db = 30.0;
        bench.settings[lane] = lane_settings(rate, 0, unsigned(lane % 7));
        bench.ready_percent[lane] = 60 + 5 * lane;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
        std::printf("  lane %d rate %08x sps %.4f recip %u\n", lane, rate, sps, bench.settings[lane].recip);
    }
    bench.set_calendar(spread_calendar());
    bench.run(kWatchdog);
    bench.compare("rates");
    for (int lane = 0; lane < kLanes; ++lane) {
        bench.result().check(bench.model().lane(unsigned(lane)).most_pending <= tkd_tim::kMaxPending,
                             "no more than 17 corrections waiting");
    }
    return 0;
}

// rotator steps over the range and inputs at full scale
int test_steps(Bench& bench) {
    const uint32_t steps[kLanes] = {0, 1, 0x7FFFFFFFu, 0x80000000u, 0xFFFFFFFFu, 0x00100000u, 0, 0};
    for (int lane = 0; lane < kLanes; ++lane) {
        uint32_t rot = steps[lane];
        if (lane >= 6) rot = uint32_t(bench.rng());
        bench.settings[lane] = lane_settings(rate_for(2.5 + 0.6 * lane), rot, unsigned(6 - lane % 7));
        bench.ready_percent[lane] = 75;
        std::vector<Sample> samples;
        if (lane < 4) {
            ChannelSpec spec;
            spec.sps = 2.5 + 0.6 * lane;
            spec.symbols = 800;
            spec.offset = double(int32_t(rot)) / 4294967296.0;
            samples = channel_samples(bench.rng, spec, 0);
        } else {
            // full-scale noise saturates the rotator, farrow and filter
            for (int n = 0; n < 2500; ++n) {
                Sample sample;
                const int pick = int(bench.rng() % 4);
                sample.re = pick == 0 ? int16_t(-32768) : (pick == 1 ? int16_t(32767) : int16_t(bench.rng()));
                sample.im = pick == 2 ? int16_t(-32768) : (pick == 3 ? int16_t(32767) : int16_t(bench.rng()));
                sample.seq = uint32_t(n);
                samples.push_back(sample);
            }
        }
        load_lane(bench, unsigned(lane), samples);
    }
    bench.set_calendar(spread_calendar());
    bench.run(kWatchdog);
    bench.compare("steps");
    return 0;
}

// one lane per roll-off bank, the on-time mer is printed for reference
int test_banks(Bench& bench) {
    std::array<ChannelOut, kLanes> channels;
    for (int lane = 0; lane < kLanes; ++lane) {
        const unsigned bank = unsigned(lane % 7);
        ChannelSpec spec;
        spec.sps = 3.0 + 0.25 * lane;
        spec.symbols = 3000;
        spec.alpha = 0.05 * (bank + 1);
        spec.tau = 0.25;
        spec.esn0_db = 40.0;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), 0, bank);
        bench.ready_percent[lane] = 80;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0, &channels[lane]));
    }
    bench.set_calendar(spread_calendar());
    bench.run(kWatchdog);
    bench.compare("banks");
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto values = strobes(bench.rtl[lane], 2000);
        std::printf("  lane %d bank %d: on-time mer %.1f dB over %zu symbols\n", lane, lane % 7,
                    mer_db(values, channels[lane].symbols, 2100), values.size());
    }
    return 0;
}

// farrow instants of the model against the exact instant 1 - r/W on streams the rtl matches bit for bit
int run_instant(Bench& bench, bool check_clamp) {
    bench.model().keep_instants = true;
    for (int lane = 0; lane < kLanes; ++lane) {
        const double sps = 2.0 + 0.85 * lane + 0.013;
        const uint32_t rate = lane == 7 ? (1u << 29) : rate_for(sps);
        ChannelSpec spec;
        spec.sps = 4.0 * double(1u << 30) / double(rate);
        spec.symbols = 700;
        spec.tau = 0.4;
        spec.drift = check_clamp ? 4e-4 : 2e-4;
        spec.esn0_db = check_clamp ? 10.0 : 25.0;
        bench.settings[lane] = lane_settings(rate, 0, 6);
        bench.ready_percent[lane] = 90;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    bench.set_calendar(spread_calendar());
    bench.run(kWatchdog);
    bench.compare("instant");

    // mu against 32768 (1 - r/W) before the clamp, within the bound of the tim page
    const double bound = 6.0;
    double worst = 0.0;
    double worst_clamp = 0.0;
    long clamped = 0;
    for (const auto& instant : bench.model().instants) {
        const double exact = 32768.0 * (1.0 - double(instant.residue) / double(instant.rate));
        worst = std::max(worst, std::fabs(double(instant.raw) - exact));
        const double outside = instant.raw > 32767 ? double(instant.raw - 32767) : (instant.raw < 0 ? -double(instant.raw) : 0.0);
        if (outside > 0.0) ++clamped;
        worst_clamp = std::max(worst_clamp, outside);
    }
    const long counted = long(bench.model().instants.size());
    std::printf("  %ld instants, largest error %.2f lsb of mu against 1 - r/W, %ld clamped by up to %.0f lsb\n",
                counted, worst, clamped, worst_clamp);
    bench.result().check(counted > 10000, "enough instants");
    bench.result().check(worst <= bound, "instant error within 6 lsb of mu");
    if (check_clamp) {
        long beyond = 0;
        for (const auto& instant : bench.model().instants) {
            const double allowed = 32768.0 * double(instant.step - int64_t(instant.rate)) / double(instant.rate);
            if (instant.raw > 32768 || (instant.raw < 0 && -double(instant.raw) >= allowed)) ++beyond;
        }
        std::printf("  %ld instants clamped beyond 32768 (weff - W) / W\n", beyond);
        bench.result().check(beyond == 0, "clamp of mu within the bound of the page");
    }
    return 0;
}

int test_instant(Bench& bench) { return run_instant(bench, false); }

// the clamp only turns 32768 into 32767 at the top, and stays below 2^15 (weff - W) / W at the bottom,
// on a noisier stream with more drift so that the corrections are larger
int test_mu_clamp(Bench& bench) { return run_instant(bench, true); }

// timing offset and drift, gardner lock measured on the on-time samples of the rtl
int test_gardner(Bench& bench) {
    struct Case {
        double sps;
        unsigned bank;
        double tau;
        double drift;
    };
    // rates inside the range that the decimation rule of tkd_sch gives (W from 0.74 to 2)
    const Case cases[kLanes] = {{2.7, 6, 0.45, 1e-4},  {4.0, 3, -0.3, -1e-4}, {5.3, 6, 0.2, 5e-5},
                                {3.1, 4, 0.35, -2e-4}, {2.4, 3, -0.45, 0.0},  {3.6, 5, 0.1, 1e-4},
                                {5.0, 6, 0.5, -5e-5},  {2.25, 3, 0.3, 1e-4}};
    const double esn0 = 20.0;
    std::array<ChannelOut, kLanes> channels;
    for (int lane = 0; lane < kLanes; ++lane) {
        const Case& c = cases[lane];
        ChannelSpec spec;
        spec.sps = c.sps;
        spec.symbols = 6000;
        spec.alpha = 0.05 * (c.bank + 1);
        spec.tau = c.tau;
        spec.drift = c.drift;
        spec.esn0_db = esn0;
        bench.settings[lane] = lane_settings(rate_for(c.sps), 0, c.bank);
        bench.ready_percent[lane] = 85;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0, &channels[lane]));
    }
    bench.set_calendar(spread_calendar());
    bench.run(4 * kWatchdog);
    bench.compare("gardner");

    // locked mer from symbol 3,000 on, lock at the first 250-symbol window above the threshold
    const double threshold = esn0 - 1.0;
    for (int lane = 0; lane < kLanes; ++lane) {
        const auto all = strobes(bench.rtl[lane], 0);
        bench.result().check(all.size() > 4000, "enough on-time samples");
        if (all.size() <= 4000) continue;
        const std::vector<std::complex<double>> tail(all.end() - 1000, all.end());
        int lag = 0;
        mer_db(tail, channels[lane].symbols, int(all.size()) + 200, &lag);
        lag -= int(all.size()) - 1000;
        const WindowMer windows = windowed_mer(all, channels[lane].symbols, lag, 250, 3000);
        const double mer = 10.0 * std::log10(windows.signal / windows.error);
        long lock = -1;
        for (std::size_t i = 0; i < windows.mer.size() && lock < 0; ++i)
            if (windows.mer[i] >= threshold) lock = long(i * 250);
        std::printf("  lane %d sps %.2f bank %u tau %.2f drift %.0e: mer %.2f dB, lock by symbol %ld\n", lane,
                    cases[lane].sps, cases[lane].bank, cases[lane].tau, cases[lane].drift, mer, lock);
        bench.result().check(mer >= threshold, "locked mer within 1 dB of Es/N0");
        bench.result().check(lock >= 0 && lock < 3000, "lock before symbol 3,000");
    }
    return 0;
}

// exactly 4.0 samples per symbol with timing phases that put the instant at and near the nco wrap, and two
// lanes well off it; from the lock bound of tim_gardner_lock on, every on-time instant is measured against the
// symbol instant of the channel
int test_gardner_wrap(Bench& bench) {
    const double taus[kLanes] = {0.0, -0.004, -0.008, -0.015, 0.25, 0.5, 0.06, 0.125};
    const double sps = 4.0;
    const int symbols = 8000;
    const uint64_t judged_from = 3000;
    const double peak_bound = 0.05;
    bench.model().keep_instants = true;
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.cls = kChannel32apsk;
        spec.sps = sps;
        spec.symbols = symbols;
        spec.alpha = 0.2;
        spec.tau = taus[lane];
        spec.esn0_db = 20.0;
        bench.settings[lane] = lane_settings(1u << 30, 0, 3);
        bench.ready_percent[lane] = 85;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    bench.set_calendar(spread_calendar());
    bench.run(4 * kWatchdog);
    bench.compare("gardner wrap");

    // on-time instants are the farrow outputs 4k, whose filter output is the strobe of symbol k + 8
    std::array<double, kLanes> worst{};
    std::array<double, kLanes> squares{};
    std::array<long, kLanes> counted{};
    std::array<long, kLanes> near_wrap{};
    for (const auto& instant : bench.model().instants) {
        if (instant.output % 4 != 0 || instant.output / 4 < judged_from) continue;
        const unsigned lane = instant.lane;
        const double place = double(instant.sample) - 2.0 + instant.mu / 32768.0;
        const double time = place / sps - taus[lane];
        const double error = time - std::round(time);
        worst[lane] = std::max(worst[lane], std::fabs(error));
        squares[lane] += error * error;
        ++counted[lane];
        if (instant.mu < 2048 || instant.mu >= 30720) ++near_wrap[lane];
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        const long count = std::max(counted[lane], 1L);
        std::printf("  lane %d tau %6.3f: instants timing error %.4f peak, %.4f rms symbols, %.0f%% near the wrap\n",
                    lane, taus[lane], worst[lane], std::sqrt(squares[lane] / double(count)),
                    100.0 * double(near_wrap[lane]) / double(count));
        bench.result().check(counted[lane] > 4000, "enough on-time instants");
        bench.result().check(worst[lane] <= peak_bound, "on-time instant within 0.05 symbols of the channel");
    }
    return 0;
}

// the same streams with back-to-back pops of each lane and with spread slots
int test_back_to_back(Bench& bench) {
    std::array<std::vector<Sample>, kLanes> streams;
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 2.2 + 0.7 * lane;
        spec.symbols = 900;
        spec.alpha = 0.35;
        spec.tau = 0.3;
        spec.esn0_db = 25.0;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), uint32_t(bench.rng()) >> 12, unsigned(lane % 7));
        streams[lane] = channel_samples(bench.rng, spec, 3);
        bench.epochs[lane] = 3;
    }

    // eight consecutive slots per lane, always ready
    std::array<CalendarEntry, kSlots> blocks{};
    for (int slot = 0; slot < kSlots; ++slot) blocks[slot] = {true, unsigned(slot / 8)};
    bench.set_calendar(blocks);
    for (int lane = 0; lane < kLanes; ++lane) load_lane(bench, unsigned(lane), streams[lane]);
    bench.run(kWatchdog);
    bench.compare("back to back");
    const auto first = bench.rtl;

    bench.reset(3);
    for (auto& list : bench.rtl) list.clear();
    for (auto& list : bench.expected) list.clear();
    bench.set_calendar(spread_calendar());
    bench.ready_percent.fill(35);
    for (int lane = 0; lane < kLanes; ++lane) load_lane(bench, unsigned(lane), streams[lane]);
    bench.run(kWatchdog);
    bench.compare("spread");

    for (int lane = 0; lane < kLanes; ++lane) {
        bool same = first[lane].size() == bench.rtl[lane].size();
        for (std::size_t i = 0; same && i < first[lane].size(); ++i) same = first[lane][i].token == bench.rtl[lane][i].token;
        bench.result().check(same, "lane output identical for back-to-back and spread samples");
        bench.result().check(!first[lane].empty(), "lane produced tokens");
    }
    return 0;
}

// one lane on every slot, always ready, so its samples come in consecutive cycles
int run_one_lane(Bench& bench, uint32_t rot) {
    std::array<CalendarEntry, kSlots> table{};
    for (int slot = 0; slot < kSlots; ++slot) table[slot] = {true, 0};
    bench.set_calendar(table);
    ChannelSpec spec;
    spec.sps = 3.3;
    spec.symbols = 600;
    spec.tau = 0.2;
    bench.settings[0] = lane_settings(rate_for(spec.sps), rot, 6);
    load_lane(bench, 0, channel_samples(bench.rng, spec, 0));
    bench.run(kWatchdog);
    bench.compare("one lane");
    return 0;
}

int test_one_lane(Bench& bench) { return run_one_lane(bench, 0); }
int test_one_lane_rotated(Bench& bench) { return run_one_lane(bench, 0x00A3D70Au); }

// reserved slots for four lanes, replay over the spare slots, lane 2 both owner and in replay
int test_replay(Bench& bench) {
    std::array<CalendarEntry, kSlots> table{};
    for (int slot = 0; slot < kSlots; slot += 4) table[slot] = {true, unsigned((slot / 4) % 4)};
    bench.set_calendar(table);
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 2.5 + 0.5 * lane;
        spec.symbols = 700;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), 0, 6);
        bench.ready_percent[lane] = 70;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    bench.replay = 0xF4;
    long toggles = 0;
    bench.run(kWatchdog, [&toggles](Bench& b, long cycle) {
        // replay follows the backlog in tkd_sch, here it toggles now and then
        if (cycle > 0 && cycle % 997 == 0) {
            b.replay ^= 1u << (b.rng() % kLanes);
            ++toggles;
        }
        if (b.queued(0) == 0 && b.queued(1) == 0 && b.queued(3) == 0) b.replay = 0xFF;
    });
    bench.compare("replay");
    std::printf("  %ld spare pops, %ld replay toggles\n", bench.spare_pops, toggles);
    bench.result().check(bench.spare_pops > 1000, "replay lanes served from spare slots");
    return 0;
}

// calendar rewrites during traffic, some in the cycle their slot is used
int test_calendar_writes(Bench& bench) {
    bench.set_calendar(spread_calendar());
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 3.0 + 0.3 * lane;
        spec.symbols = 800;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), 0, unsigned(lane % 7));
        bench.ready_percent[lane] = 65;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    long same_cycle = 0;
    bench.run(kWatchdog, [&same_cycle](Bench& b, long cycle) {
        if (cycle < 100 || b.rng() % 5 != 0) return;
        const bool current = b.rng() % 2 == 0;
        const unsigned slot = current ? unsigned(b.slot_counter() % kSlots) : unsigned(b.rng() % kSlots);
        // slots 0 to 7 keep one lane each, so the run drains
        if (slot < kLanes) return;
        if (current) ++same_cycle;
        b.write_calendar(slot, b.rng() % 3 != 0, unsigned(b.rng() % kLanes));
    });
    bench.compare("calendar writes");
    std::printf("  %ld writes to the slot in use\n", same_cycle);
    return 0;
}

// an epoch change with stale samples still queued, and a new lane start
int test_epoch_change(Bench& bench) {
    bench.set_calendar(spread_calendar());
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 2.8 + 0.4 * lane;
        spec.symbols = 900;
        bench.epochs[lane] = 5;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), uint32_t(bench.rng()) >> 14, 6);
        bench.ready_percent[lane] = 70;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 5));
    }
    ChannelSpec next;
    next.sps = 5.1;
    next.symbols = 800;
    next.alpha = 0.2;
    const auto fresh = channel_samples(bench.rng, next, 6);
    long stale_left = -1;
    bench.run(kWatchdog, [&](Bench& b, long cycle) {
        // lane 2 pauses around the change so that no sample meets the epoch edge
        if (cycle == 1500) b.ready_percent[2] = 0;
        if (cycle == 1504) {
            stale_left = long(b.queued(2));
            b.epochs[2] = 6;
            b.settings[2] = lane_settings(rate_for(next.sps), 0x01000000u, 3);
            for (const auto& sample : fresh) b.push(2, sample);
        }
        if (cycle == 1508) b.ready_percent[2] = 70;
        // lane 6 starts a new epoch without stale samples
        if (cycle == 2500) b.ready_percent[6] = 0;
        if (cycle == 2504) {
            b.epochs[6] = 0;
            b.queue(6).clear();
            for (auto sample : fresh) {
                sample.epoch = 0;
                b.push(6, sample);
            }
        }
        if (cycle == 2508) b.ready_percent[6] = 70;
        // lane 4 goes to another epoch and back without a sample, which restarts its context
        if (cycle == 3000) b.ready_percent[4] = 0;
        if (cycle == 3004) b.epochs[4] = 6;
        if (cycle == 3006) b.epochs[4] = 5;
        if (cycle == 3010) b.ready_percent[4] = 70;
    });
    bench.compare("epoch change");
    std::printf("  %ld stale samples of lane 2 queued at the change\n", stale_left);
    bench.result().check(stale_left > 100, "stale samples were still queued");
    bench.result().check(!bench.rtl[2].empty() && bench.rtl[2].back().token.epoch == 6, "lane 2 ends in the new epoch");
    return 0;
}

// boundary and block flags, settings switched at the boundary
int run_boundary(Bench& bench) {
    bench.set_calendar(spread_calendar());
    std::array<std::vector<std::size_t>, kLanes> boundaries;
    std::array<std::vector<LaneSettings>, kLanes> next_settings;
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 3.0 + 0.5 * lane;
        spec.symbols = 1000;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), 0, 6);
        bench.ready_percent[lane] = 70;
        auto samples = channel_samples(bench.rng, spec, 0);
        for (std::size_t n = 0; n < samples.size(); ++n) {
            if (bench.rng() % 97 == 0) samples[n].flags |= kSampleBlock;
            if (n % 700 == 350) {
                samples[n].flags |= kSampleBoundary;
                boundaries[lane].push_back(n);
                const double sps = 2.2 + 0.001 * double(bench.rng() % 5000);
                next_settings[lane].push_back(
                    lane_settings(rate_for(sps), uint32_t(bench.rng()) >> 10, unsigned(bench.rng() % 7)));
            }
        }
        samples.back().flags |= kSampleBoundary | kSampleBlock;
        load_lane(bench, unsigned(lane), samples);
    }
    std::array<std::size_t, kLanes> next_boundary{};
    bench.run(kWatchdog, [&](Bench& b, long) {
        // new settings go out before the flagged sample is popped and hold to the next boundary
        for (int lane = 0; lane < kLanes; ++lane) {
            if (next_boundary[lane] >= boundaries[lane].size()) continue;
            if (std::size_t(b.pops[lane]) == boundaries[lane][next_boundary[lane]]) {
                b.settings[lane] = next_settings[lane][next_boundary[lane]];
                ++next_boundary[lane];
            }
        }
    });
    bench.compare("boundary");
    long marks = 0;
    long blocks = 0;
    long bounds = 0;
    for (const auto& list : bench.rtl) {
        for (const auto& timed : list) {
            marks += (timed.token.flags & kFlagMark) != 0;
            blocks += (timed.token.flags & kFlagBlock) != 0;
            bounds += (timed.token.flags & kFlagBoundary) != 0;
        }
    }
    std::printf("  %ld mark, %ld block and %ld boundary tokens\n", marks, blocks, bounds);
    bench.result().check(marks > 10 && blocks > 50 && bounds >= 3 * kLanes, "flag tokens seen");
    return 0;
}

int test_boundary(Bench& bench) { return run_boundary(bench); }

// the settings inputs carry noise except in the cycles in which a sample loads them
int test_settings_scrambled(Bench& bench) {
    bench.scramble_settings = true;
    return run_boundary(bench);
}

// global reset in the middle of traffic, then the lanes start again from their next sample
int test_reset_mid_traffic(Bench& bench) {
    bench.set_calendar(spread_calendar());
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 2.6 + 0.45 * lane;
        spec.symbols = 1000;
        bench.settings[lane] = lane_settings(rate_for(spec.sps), uint32_t(bench.rng()) >> 12, unsigned(lane % 7));
        bench.ready_percent[lane] = 80;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    for (int i = 0; i < 2000; ++i) bench.step();
    bench.reset_mid_traffic(3);
    bench.set_calendar(spread_calendar());
    bench.run(kWatchdog);
    bench.compare("after reset");
    return 0;
}

// pops and calendar writes in the first cycle after reset
int test_reset_first_cycle(Bench& bench) {
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 4.0;
        spec.symbols = 200;
        load_lane(bench, unsigned(lane), channel_samples(bench.rng, spec, 0));
    }
    bench.replay = 0x28;
    bench.write_calendar(0, true, 1);
    bench.write_calendar(1, true, 5);
    long first_pops = -1;
    bench.run(kWatchdog, [&first_pops](Bench& b, long cycle) {
        if (cycle == 1) first_pops = b.spare_pops;
        if (cycle == 200) b.replay = 0xFF;
    });
    bench.compare("first cycle");
    bench.result().check(first_pops == 1, "replay pop in the first cycle after reset");
    bench.result().check(bench.pops[1] > 0 && bench.pops[5] > 0, "calendar written in the first cycles serves");
    return 0;
}

// random settings, readiness, replay and calendar over eight lanes
int test_random(Bench& bench) {
    std::array<CalendarEntry, kSlots> table{};
    for (int slot = 0; slot < kSlots; ++slot)
        table[slot] = {bench.rng() % 4 != 0, unsigned(bench.rng() % kLanes)};
    for (int lane = 0; lane < kLanes; ++lane) table[size_t(lane)] = {true, unsigned(lane)};
    bench.set_calendar(table);
    for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSpec spec;
        spec.sps = 2.05 + 0.001 * double(bench.rng() % 5900);
        spec.symbols = 900;
        spec.cls = unsigned(1 + bench.rng() % 7);
        spec.alpha = 0.05 * double(1 + bench.rng() % 7);
        spec.tau = 0.001 * double(bench.rng() % 1000) - 0.5;
        spec.drift = 1e-6 * double(int(bench.rng() % 400) - 200);
        spec.esn0_db = 10.0 + double(bench.rng() % 30);
        spec.level = 0.1 + 0.001 * double(bench.rng() % 300);
        bench.epochs[lane] = unsigned(bench.rng() % 16);
        bench.settings[lane] = lane_settings(rate_for(spec.sps), uint32_t(bench.rng()) >> 8, unsigned(bench.rng() % 7));
        bench.ready_percent[lane] = int(20 + bench.rng() % 81);
        auto samples = channel_samples(bench.rng, spec, bench.epochs[lane]);
        for (auto& sample : samples)
            if (bench.rng() % 211 == 0) sample.flags |= kSampleBlock;
        load_lane(bench, unsigned(lane), samples);
    }
    bench.replay = unsigned(bench.rng() & 0xff);
    bench.run(2 * kWatchdog, [](Bench& b, long cycle) {
        if (cycle % 613 == 0) b.replay = unsigned(b.rng() & 0xff);
        if (cycle > 20000) b.replay = 0xff;
    });
    bench.compare("random");
    return 0;
}

int test_random_2(Bench& bench) {
    bench.rng.seed(bench.rng() ^ 0x2545F4914F6CDD1Dull);
    bench.scramble_settings = true;
    return test_random(bench);
}

// the first sample of a new epoch arrives in the cycle after the last sample of the old one
int test_epoch_back_to_back(Bench& bench) {
    std::array<CalendarEntry, kSlots> table{};
    for (int slot = 0; slot < kSlots; ++slot) table[slot] = {true, 0};
    bench.set_calendar(table);
    ChannelSpec spec;
    spec.sps = 2.9;
    spec.symbols = 500;
    spec.tau = 0.3;
    bench.epochs[0] = 7;
    bench.settings[0] = lane_settings(rate_for(spec.sps), 0x00300000u, 5);
    const auto old_samples = channel_samples(bench.rng, spec, 7);
    load_lane(bench, 0, old_samples);
    spec.sps = 4.4;
    const auto new_samples = channel_samples(bench.rng, spec, 8);
    load_lane(bench, 0, new_samples);
    long switched = -1;
    bench.run(kWatchdog, [&](Bench& b, long) {
        if (switched < 0 && std::size_t(b.pops[0]) == old_samples.size() + 1) {
            switched = b.cycle();
            b.epochs[0] = 8;
            b.settings[0] = lane_settings(rate_for(4.4), 0xFFF00000u, 2);
        }
    });
    bench.compare("epoch back to back");
    bench.result().check(switched > 0, "epoch switched between consecutive samples");
    bench.result().check(!bench.rtl[0].empty() && bench.rtl[0].back().token.epoch == 8, "lane ends in the new epoch");
    return 0;
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = tb_seed(argc, argv);
    const char* test = nullptr;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (!test) {
        std::printf("FAIL no test named\n");
        return 1;
    }

    struct Entry {
        const char* name;
        int (*run)(Bench&);
        long min_checks;
        bool reset_first;
    };
    const Entry tests[] = {
        {"tim_rates", test_rates, 10000, true},
        {"tim_steps", test_steps, 10000, true},
        {"tim_banks", test_banks, 10000, true},
        {"tim_farrow_instant", test_instant, 5000, true},
        {"tim_mu_clamp", test_mu_clamp, 5000, true},
        {"tim_gardner_lock", test_gardner, 50000, true},
        {"tim_gardner_wrap", test_gardner_wrap, 50000, true},
        {"tim_back_to_back", test_back_to_back, 10000, true},
        {"tim_one_lane", test_one_lane, 1000, true},
        {"tim_one_lane_rotated", test_one_lane_rotated, 1000, true},
        {"tim_replay", test_replay, 5000, true},
        {"tim_calendar_writes", test_calendar_writes, 5000, true},
        {"tim_epoch", test_epoch_change, 5000, true},
        {"tim_epoch_back_to_back", test_epoch_back_to_back, 2000, true},
        {"tim_boundary", test_boundary, 5000, true},
        {"tim_settings_scrambled", test_settings_scrambled, 5000, true},
        {"tim_reset_mid_traffic", test_reset_mid_traffic, 5000, true},
        {"tim_reset_first_cycle", test_reset_first_cycle, 1000, true},
        {"tim_random", test_random, 10000, true},
        {"tim_random_2", test_random_2, 10000, true},
    };
    for (const Entry& entry : tests) {
        if (std::strcmp(entry.name, test) != 0) continue;
        Bench bench(entry.name, seed, argc, argv);
        if (entry.reset_first) bench.reset(4);
        entry.run(bench);
        return bench.result().finish(entry.min_checks);
    }
    std::printf("FAIL %s\n", test);
    return 1;
}
