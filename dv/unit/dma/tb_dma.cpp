#include <algorithm>
#include <cinttypes>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "Vtkd_dma.h"
#include "tb_common.h"
#include "tb_dma_bench.h"

namespace {

constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

struct TestContext {
    VerilatedContext* context;
    TbResult& result;
    uint64_t seed;
    int argc;
    char** argv;
};

void start(DmaBench& bench) { bench.global_reset(4 + int(bench.rng() % 16)); }

// tests aimed at one rule keep buffers inside a page, page crossing has its own tests
void inside_pages(DmaBench& bench) {
    for (int lane = 0; lane < kLanes; ++lane) bench.host(lane).straddle = false;
}

// several lanes at once, small rings, random buffer sizes and page crossings
int test_multi_lane(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    for (int lane = 0; lane < 4; ++lane) {
        bench.host(lane).keep_posted = 6;
        bench.ring_enable(lane, 3, 1 + int(bench.rng() % 4));
        bench.queue_random_bursts(lane, 30, 200);
    }
    bench.drain(400000);
    bench.check_final();
    for (int lane = 0; lane < 4; ++lane) {
        test.result.check(bench.data_bursts(lane) >= 30, "every lane wrote data bursts");
        test.result.check(bench.record_completions(lane) == 30, "one record per burst");
    }
    return test.result.finish(200);
}

// rings of two and four descriptors wrap many times, one large ring alongside
int test_ring_wrap(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    const int sizes[3] = {1, 2, 12};
    for (int index = 0; index < 3; ++index) {
        const int lane = 5 + index;
        bench.host(lane).keep_posted = 5;
        bench.host(lane).len_max = 256;
        bench.ring_enable(lane, sizes[index], 2);
        bench.queue_random_bursts(lane, 25, 150);
    }
    bench.drain(400000);
    bench.check_final();
    test.result.check(bench.completions_seen(5) > 8, "ring of two wrapped");
    test.result.check(bench.completions_seen(6) > 16, "ring of four wrapped");
    return test.result.finish(100);
}

// tokenless bursts end their epoch, then acquisition and data bursts with fields before and after the token
void run_records(TestContext& test, VerilatedContext* context, uint64_t seed, int epoch_gap) {
    DmaBench bench(context, test.result, seed);
    start(bench);
    inside_pages(bench);
    bench.stream(1).epoch_gap = epoch_gap;
    bench.ring_enable(1, 4, 3);
    bench.ring_enable(4, 4, 1);
    bench.host(1).keep_posted = 8;
    BurstPlan tokenless;
    tokenless.tokenless = true;
    for (int epoch = 0; epoch < 2; ++epoch) {
        bench.queue_burst(1, tokenless);
        bench.queue_epoch_advance(1);
    }
    BurstPlan plan;
    plan.acquisition = true;
    plan.symbols = 700;
    bench.queue_burst(1, plan);
    for (int index = 0; index < 12; ++index) {
        plan = BurstPlan();
        plan.cls = 1 + index % 7;
        plan.symbols = index == 3 ? 64 : 1 + int(bench.rng() % 300);
        plan.fields_first = index % 2 == 0;
        bench.queue_burst(1, plan);
    }

    // a failure before admission is the only burst of its epoch
    bench.queue_epoch_advance(1);
    bench.queue_burst(1, tokenless);
    bench.queue_epoch_advance(1);
    bench.queue_random_bursts(1, 3, 100);
    bench.queue_random_bursts(4, 20, 100);
    bench.drain(300000);
    bench.check_final();
    test.result.check(bench.record_completions(1) == 19, "nineteen records on lane 1");
    if (context == test.context) test.result.save_coverage();
}

int test_records(TestContext& test) {
    run_records(test, test.context, test.seed, 8);
    return test.result.finish(100);
}

// the first group of a new epoch in the cycle in which sch_dma_epoch changes, over eight stimulus seeds
int test_epoch_first_beat(TestContext& test) {
    for (uint64_t index = 0; index < 8; ++index) {
        auto context = std::make_unique<VerilatedContext>();
        context->commandArgs(test.argc, test.argv);
        context->fatalOnError(false);
        run_records(test, context.get(), test.seed * 8 + index, 0);
        if (context->errorCount()) test.result.fail("%d assertion failures at stimulus seed %d", context->errorCount(), int(index));
    }
    return test.result.finish(800);
}

// record beats of one lane in consecutive cycles, with their fields already held
int test_token_back_to_back(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.ring_enable(2, 4, 2);
    bench.host(2).keep_posted = 8;
    bench.stream(2).record_gap = 0;
    for (int index = 0; index < 12; ++index) {
        BurstPlan plan;
        plan.acquisition = index % 3 != 2;
        plan.cls = 2;
        plan.symbols = 10 + index;
        plan.fields_first = true;
        bench.queue_burst(2, plan);
    }
    bench.drain(100000);
    bench.check_final();
    test.result.check(bench.record_completions(2) == 12, "twelve records");
    return test.result.finish(20);
}

// three records of every lane back to back while the rings are stalled, so that each record merges and
// holds the join for its read, merge and write. The fields come first, as for boundary bursts.
int test_join_crowd(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    for (int lane = 0; lane < kLanes; ++lane) {
        bench.host(lane).keep_posted = 7;
        bench.set_stalled(lane, true);
        bench.ring_enable(lane, 3, 1);
        bench.stream(lane).throttle = false;
    }

    // four records per lane fill the store, the last entry staying open
    for (int round = 0; round < 4; ++round) {
        for (int lane = 0; lane < kLanes; ++lane) {
            BurstPlan plan;
            plan.acquisition = true;
            bench.queue_burst(lane, plan);
        }
        bench.run_until([&]() { return bench.stream_idle(); }, 10000, "one record per lane");
        bench.run(140);
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        test.result.check(bench.model.store_used(lane) == 4, "store full before the crowd");
        test.result.check(bench.model.merges(lane) == 0, "no merge before the crowd");
    }

    // the fields leave one per cycle on their own bus while the tokens are held back
    bench.pause_stream(true);
    for (int lane = 0; lane < kLanes; ++lane) {
        for (int index = 0; index < 3; ++index) {
            BurstPlan plan;
            plan.acquisition = true;
            bench.queue_burst(lane, plan);
        }
        std::deque<StreamItem>& items = bench.stream(lane).items;
        std::stable_partition(items.begin(), items.end(),
                              [](const StreamItem& item) { return item.kind == StreamItem::kFields; });
    }
    auto front_is_record = [&]() {
        for (int lane = 0; lane < kLanes; ++lane) {
            const auto& items = bench.stream(lane).items;
            if (items.empty() || items.front().kind != StreamItem::kRecord) return false;
        }
        return true;
    };
    bench.run_until(front_is_record, 1000, "the fields of the crowd");

    // lane 0 sends its three tokens in three cycles, then lane 1, and so on
    for (int lane = 0; lane < kLanes; ++lane) {
        for (int index = 0; index < 3; ++index) {
            bench.send_beat_now(lane);
            bench.step();
        }
    }
    bench.pause_stream(false);
    bench.run(300);
    for (int lane = 0; lane < kLanes; ++lane) {
        test.result.check(bench.lane_stream_idle(lane), "every token sent");
        test.result.check(bench.model.merges(lane) == 3, "three records merged per lane");
        test.result.check(bench.completions_seen(lane) == 0, "nothing written while stalled");
    }

    for (int lane = 0; lane < kLanes; ++lane) bench.set_stalled(lane, false);
    bench.drain(400000);
    bench.check_final();
    for (int lane = 0; lane < kLanes; ++lane) {
        test.result.check(bench.record_completions(lane) == 4, "four records per lane, the last holding four bursts");
    }
    return test.result.finish(50);
}

// data responses held long, so a completion issued early would be seen
int test_completion_order(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.data_b_delay_extra = 150;
    bench.memory.b_delay_max = 8;
    for (int lane = 0; lane < 3; ++lane) {
        bench.host(lane).keep_posted = 4;
        bench.host(lane).len_max = 160;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 15, 120);
    }
    bench.drain(400000);
    bench.check_final();
    uint64_t completions = 0;
    for (int lane = 0; lane < 3; ++lane) completions += bench.completions_seen(lane);
    test.result.check(completions > 45, "completions written under slow data responses");
    return test.result.finish(100);
}

// write shares follow WEIGHT.DMA while every lane has bursts ready
int test_weights(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    // the address channel is the bottleneck, so every FIFO stays full and W beats leave at once
    bench.memory.wready_percent = 100;
    bench.memory.awready_percent = 5;
    bench.memory.b_delay_max = 6;
    const int weights[kLanes] = {1, 2, 3, 1, 2, 3, 1, 2};
    for (int lane = 0; lane < kLanes; ++lane) {
        LaneHost& host = bench.host(lane);
        host.keep_posted = 7;
        host.len_min = host.len_max = 4096;
        host.page_aligned = true;
        bench.ring_enable(lane, 3, weights[lane]);
        for (int burst = 0; burst < 12; ++burst) {
            BurstPlan plan;
            plan.cls = 2;
            plan.symbols = 32 * 120;
            bench.queue_burst(lane, plan);
        }
    }
    bench.run(3000);
    std::array<uint64_t, kLanes> before{};
    for (int lane = 0; lane < kLanes; ++lane) before[lane] = bench.bursts_issued(lane);
    bench.run(20000);
    uint64_t total = 0;
    std::array<uint64_t, kLanes> issued{};
    int weight_sum = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        issued[lane] = bench.bursts_issued(lane) - before[lane];
        total += issued[lane];
        weight_sum += weights[lane];
        test.result.check(!bench.lane_stream_idle(lane), "lane still backlogged at the end of the window");
    }
    for (int lane = 0; lane < kLanes; ++lane) {
        const double expected = double(total) * weights[lane] / weight_sum;
        const double tolerance = 2.0 * weights[lane] + 2.0;
        std::printf("  lane %d weight %d: %" PRIu64 " bursts, expected %.1f\n", lane, weights[lane], issued[lane],
                    expected);
        test.result.check(std::abs(double(issued[lane]) - expected) <= tolerance, "share within the round bound");
    }
    std::printf("  peak outstanding writes %d\n", bench.peak_outstanding());
    bench.drain(800000);
    bench.check_final();
    return test.result.finish(100);
}

// long write responses push the outstanding count to its limit
int test_outstanding(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.b_delay_min = 150;
    bench.memory.b_delay_max = 300;
    for (int lane = 0; lane < 4; ++lane) {
        bench.host(lane).keep_posted = 7;
        bench.ring_enable(lane, 3, 1 + lane);
        bench.queue_random_bursts(lane, 20, 300);
    }
    bench.drain(600000);
    bench.check_final();
    std::printf("  peak outstanding writes %d\n", bench.peak_outstanding());
    test.result.check(bench.peak_outstanding() > 1, "several writes were outstanding");
    return test.result.finish(100);
}

// a stalled ring across a class change, released later, with other lanes unaffected
int test_stall_class_change(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    const int stalled = 3;
    for (int lane : {0, 1}) {
        bench.host(lane).keep_posted = 5;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 25, 200);
    }
    bench.host(stalled).keep_posted = 7;
    bench.set_stalled(stalled, true);
    bench.ring_enable(stalled, 4, 2);
    bench.stream(stalled).throttle = false;

    // A QPSK 30 groups, B 8PSK, C 16QAM, then D to F that must merge
    const int classes[6] = {2, 3, 6, 6, 7, 2};
    const int groups[6] = {30, 10, 5, 4, 6, 3};
    for (int burst = 0; burst < 6; ++burst) {
        BurstPlan plan;
        plan.cls = classes[burst];
        const int bps = classes[burst] == 7 ? 6 : classes[burst] == 6 ? 4 : classes[burst];
        plan.symbols = groups[burst] * 64 / bps;
        plan.fields_first = burst % 2 == 0;
        bench.queue_burst(stalled, plan);
    }
    bench.run_until([&]() { return bench.lane_stream_idle(stalled) && !bench.group_in_progress(); }, 100000,
                    "the stalled lane's stream");
    bench.run(200);

    const uint64_t expected_drops = 9 + 10 + 5 + 4 + 6 + 3;
    test.result.check(bench.model.drops(stalled) == expected_drops, "model drops 21 groups kept, the rest dropped");
    test.result.check(bench.drop_pulses(stalled) == expected_drops, "drop pulses while stalled");
    test.result.check(bench.completions_seen(stalled) == 0, "nothing written while stalled");
    test.result.check(bench.model.merges(stalled) == 2, "two records merged into the open entry");

    // the open entry closes once record A has left, so D to F follow without a new burst
    bench.set_stalled(stalled, false);
    bench.run_until([&]() { return bench.record_completions(stalled) >= 4; }, 200000, "records A to F");
    bench.run(3000);
    test.result.check(bench.record_completions(stalled) == 4, "records A, B, C and the merged D to F");
    test.result.check(bench.model.merges(stalled) == 2, "no merge after the release");

    BurstPlan last;
    last.cls = 2;
    last.symbols = 5 * 32;
    bench.stream(stalled).throttle = true;
    bench.queue_burst(stalled, last);
    bench.drain(400000);
    bench.check_final();
    test.result.check(bench.record_completions(stalled) == 5, "records A, B, C, D to F and G written");

    // record fields read back from memory: FIRST_DROP, DROP_COUNT, BURST_COUNT, TRUNCATED, MERGED
    const uint64_t first_drop[5] = {21, 0, 0, 0, 5};
    const uint64_t drop_count[5] = {9, 10, 5, 13, 0};
    const uint64_t burst_count[5] = {1, 1, 1, 3, 1};
    int record = 0;
    for (const tkd::DmaCompletionWord& word : bench.completions_of(stalled)) {
        if (!word.record || record >= 5) continue;
        test.result.check(word.truncated == (record < 4), "TRUNCATED on the stalled bursts' record descriptors");
        test.result.check(bench.memory_field(word.addr, 192, 32) == first_drop[record], "FIRST_DROP");
        test.result.check(bench.memory_field(word.addr, 224, 32) == drop_count[record], "DROP_COUNT");
        test.result.check(bench.memory_field(word.addr, 352, 8) == burst_count[record], "BURST_COUNT");
        test.result.check(bench.memory_field(word.addr, 376, 1) == (record < 4), "TRUNCATED in the record");
        test.result.check(bench.memory_field(word.addr, 380, 1) == (record == 3), "MERGED only on D to F");
        ++record;
    }
    test.result.check(record == 5, "five records read back");
    for (int lane : {0, 1}) {
        test.result.check(bench.drop_pulses(lane) == 0, "other lanes dropped nothing");
        test.result.check(bench.record_completions(lane) == 25, "other lanes wrote every record");
    }
    return test.result.finish(100);
}

// error responses on data writes stop one lane while others stream
int test_error_response(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    for (int lane = 0; lane < 3; ++lane) {
        bench.host(lane).keep_posted = 5;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 40, 250);
    }
    const int victims[2] = {1, 2};
    const int responses[2] = {kRespSlverr, kRespDecerr};
    for (int round = 0; round < 2; ++round) {
        const int lane = victims[round];
        bench.inject_error(lane, DmaBench::ErrorTarget::kData, 4, responses[round]);
        bench.run_until([&]() { return bench.error_pulses(lane) > 0 || bench.sch_error_pulses(lane) > 0; }, 200000,
                        "the error pulse");
        bench.run_until([&]() { return bench.stop_done(lane) && bench.lane_idle(lane); }, 100000,
                        "the stopped lane to become idle");
        bench.run(10);
        test.result.check(bench.error_pulses(lane) == 1, "one dma_reg_error pulse");
        test.result.check(bench.sch_error_pulses(lane) == 1, "one dma_sch_error pulse");

        // tkd_sch restarts the lane in a new epoch
        bench.stream(lane).items.clear();
        bench.advance_epoch(lane);
        bench.run(6);
        bench.queue_random_bursts(lane, 6, 200);
    }
    bench.drain(600000);
    bench.check_final();
    test.result.check(bench.error_pulses(0) == 0 && bench.sch_error_pulses(0) == 0, "lane 0 saw no error");
    test.result.check(bench.record_completions(0) == 40, "lane 0 wrote every record");
    for (int lane : victims) {
        int errors = 0;
        for (const tkd::DmaCompletionWord& word : bench.completions_of(lane)) {
            errors += word.error && !bench.write_failed(word.addr, word.bytes);
        }
        test.result.check(errors <= 1, "at most one descriptor without an error response closed with ERROR");
    }
    return test.result.finish(100);
}

// SLVERR or DECERR on the write that closes a buffer: a record write on lane 1, the data burst that fills
// a buffer on lane 2. That buffer is completed with ERROR, BYTES as issued and RECORD as taken.
int test_error_closed_buffer(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    constexpr uint32_t kLen = 160;
    for (int lane = 0; lane < 3; ++lane) {
        bench.host(lane).keep_posted = 5;
        bench.host(lane).len_min = kLen;
        bench.host(lane).len_max = kLen;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 30, 200);
    }
    const DmaBench::ErrorTarget targets[2] = {DmaBench::ErrorTarget::kRecord, DmaBench::ErrorTarget::kFill};
    const int responses[2] = {kRespDecerr, kRespSlverr};
    for (int lane = 1; lane <= 2; ++lane) {
        bench.inject_error(lane, targets[lane - 1], 3, responses[lane - 1]);
        bench.run_until([&]() { return bench.error_pulses(lane) > 0 && bench.sch_error_pulses(lane) > 0; }, 200000,
                        "the error pulses");
        bench.run_until([&]() { return bench.stop_done(lane) && bench.lane_idle(lane); }, 100000,
                        "the stopped lane to become idle");
        bench.run(10);
        test.result.check(bench.error_pulses(lane) == 1, "one dma_reg_error pulse");
        bench.stream(lane).items.clear();
        bench.advance_epoch(lane);
        bench.run(6);
        bench.queue_random_bursts(lane, 6, 200);
    }
    bench.drain(600000);
    bench.check_final();

    for (int lane = 1; lane <= 2; ++lane) {
        int failed = 0;
        int flagged = 0;
        for (const tkd::DmaCompletionWord& word : bench.completions_of(lane)) {
            if (!bench.write_failed(word.addr, word.bytes)) continue;
            ++failed;
            flagged += word.error && !word.last && !word.truncated;
            if (lane == 1) {
                test.result.check(word.record && word.bytes == 48, "the record buffer holds its 48 record bytes");
            } else {
                test.result.check(!word.record && word.bytes == kLen, "the data buffer was filled");
            }
        }
        test.result.check(failed == 1, "one buffer got the error response");
        test.result.check(flagged == failed, "that buffer completed with ERROR, LAST and TRUNCATED clear");
    }
    test.result.check(bench.error_pulses(0) == 0, "lane 0 saw no error");
    test.result.check(bench.record_completions(0) == 30, "lane 0 wrote every record");
    return test.result.finish(100);
}

// error responses on a record write, a completion write and a descriptor fetch, each on its own lane
int test_error_kinds(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    for (int lane = 0; lane < 4; ++lane) {
        bench.host(lane).keep_posted = 5;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 30, 200);
    }
    const DmaBench::ErrorTarget targets[3] = {DmaBench::ErrorTarget::kRecord, DmaBench::ErrorTarget::kCompletion,
                                              DmaBench::ErrorTarget::kFetch};
    const int responses[3] = {kRespSlverr, kRespDecerr, kRespSlverr};
    for (int lane = 1; lane <= 3; ++lane) {
        bench.inject_error(lane, targets[lane - 1], 3, responses[lane - 1]);
        bench.run_until([&]() { return bench.error_pulses(lane) > 0 && bench.sch_error_pulses(lane) > 0; }, 200000,
                        "the error pulses");
        bench.run_until([&]() { return bench.stop_done(lane) && bench.lane_idle(lane); }, 100000,
                        "the stopped lane to become idle");
        bench.run(10);
        test.result.check(bench.error_pulses(lane) == 1, "one dma_reg_error pulse");
        test.result.check(bench.sch_error_pulses(lane) == 1, "one dma_sch_error pulse");
        bench.stream(lane).items.clear();
        bench.advance_epoch(lane);
        bench.run(6);
        bench.queue_random_bursts(lane, 6, 200);
    }
    bench.drain(600000);
    bench.check_final();
    test.result.check(bench.error_pulses(0) == 0 && bench.sch_error_pulses(0) == 0, "lane 0 saw no error");
    test.result.check(bench.record_completions(0) == 30, "lane 0 wrote every record");
    return test.result.finish(100);
}

// Error responses on writes of an ended epoch, answered after the bursts of the next epoch have reached the
// lane: the data write of a closing burst, then the record write of another closing burst. Each is reported
// with the epoch of its burst and completes its buffer with ERROR, and the lane keeps every burst of the new
// epoch.
int test_error_ended_epoch(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.data_b_delay_extra = 400;
    const int victim = 2;
    const int other = 0;
    for (int lane : {other, victim}) {
        bench.host(lane).keep_posted = 6;
        bench.ring_enable(lane, 4, 1);
    }
    bench.queue_random_bursts(other, 20, 250);

    const DmaBench::ErrorTarget targets[2] = {DmaBench::ErrorTarget::kData, DmaBench::ErrorTarget::kRecord};
    const int responses[2] = {kRespSlverr, kRespDecerr};
    int bursts = 0;
    for (int round = 0; round < 2; ++round) {
        bench.queue_random_bursts(victim, 3, 200);
        bench.run_until(
            [&]() {
                return bench.lane_stream_idle(victim) && bench.outstanding_writes(victim) == 0 &&
                       !bench.model.holds_output(victim);
            },
            400000, "the victim lane to write its bursts");

        // a closing burst of one group, then the new epoch at once
        bench.inject_error(victim, targets[round], 1, responses[round]);
        BurstPlan closing;
        closing.cls = 2;
        closing.symbols = 30;
        bench.queue_burst(victim, closing);
        bench.queue_epoch_advance(victim);
        bench.queue_random_bursts(victim, 8, 200);
        bursts += 12;
        const uint64_t pulses = bench.sch_error_pulses(victim);
        bench.run_until([&]() { return bench.sch_error_pulses(victim) > pulses; }, 200000, "the error pulse");
        test.result.check(bench.ended_epoch_errors(victim) == uint64_t(round + 1),
                          "the error response came after the epoch step");
        test.result.check(!bench.stopping(victim), "the lane did not stop");
    }
    bench.drain(800000);
    bench.check_final();

    int flagged = 0;
    for (const tkd::DmaCompletionWord& word : bench.completions_of(victim)) {
        if (!word.error) continue;
        ++flagged;
        test.result.check(bench.write_failed(word.addr, word.bytes), "only a buffer with an error response has ERROR");
    }
    test.result.check(flagged == 2, "two buffers completed with ERROR");
    test.result.check(bench.error_pulses(victim) == 2 && bench.sch_error_pulses(victim) == 2,
                      "two error pulses of each kind");
    test.result.check(bench.record_completions(victim) == uint64_t(bursts - 1),
                      "every record except the one answered with an error was written");
    test.result.check(bench.error_pulses(other) == 0 && bench.record_completions(other) == 20,
                      "the other lane wrote every record");
    return test.result.finish(100);
}

// A descriptor read is outstanding when a data write error stops the lane, and is answered with an error
// after tkd_sch has moved the lane to a new epoch. The read belongs to the stop, so its error carries the
// epoch of the stop, fails no second attempt and needs no second epoch step.
int test_error_read_in_stop(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.r_delay_min = 1500;
    bench.memory.r_delay_max = 1600;
    const int victim = 5;
    bench.host(victim).keep_posted = 6;
    bench.host(victim).len_min = 512;
    bench.host(victim).len_max = 512;
    bench.ring_enable(victim, 4, 1);
    bench.queue_random_bursts(victim, 40, 250);

    bench.run_until([&]() { return bench.data_bursts(victim) >= 4 && bench.reads_outstanding(victim) == 0; }, 400000,
                    "writes with no read outstanding");
    bench.inject_error(victim, DmaBench::ErrorTarget::kFetch, 1, kRespSlverr);
    bench.run_until([&]() { return bench.reads_outstanding(victim) == 1; }, 400000, "the failing read");
    bench.inject_error(victim, DmaBench::ErrorTarget::kData, 1, kRespDecerr);
    bench.run_until([&]() { return bench.sch_error_pulses(victim) == 1; }, 100000, "the write error");
    test.result.check(bench.reads_outstanding(victim) == 1, "the read is still outstanding at the stop");

    // tkd_sch ends the stream with an epoch step while the read is still out
    bench.run(10);
    bench.stream(victim).items.clear();
    bench.advance_epoch(victim);
    bench.run_until([&]() { return bench.sch_error_pulses(victim) == 2; }, 100000, "the read error");
    test.result.check(bench.ended_epoch_errors(victim) == 1, "the read error belongs to the ended epoch");
    bench.run_until([&]() { return !bench.stopping(victim) && bench.lane_idle(victim); }, 100000,
                    "the lane to leave its stop without a second epoch step");

    const uint64_t records = bench.record_completions(victim);
    bench.run(6);
    bench.queue_random_bursts(victim, 6, 200);
    bench.drain(600000);
    bench.check_final();
    test.result.check(bench.error_pulses(victim) == 2, "two dma_reg_error pulses");
    test.result.check(bench.record_completions(victim) == records + 6, "the new epoch wrote every record");
    return test.result.finish(100);
}

// lane reset with writes in flight while another lane streams
int test_lane_reset(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.b_delay_min = 60;
    bench.memory.b_delay_max = 120;
    const int victim = 2;
    const int other = 6;
    for (int lane : {victim, other}) {
        bench.host(lane).keep_posted = 6;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, lane == victim ? 40 : 30, 250);
    }
    bench.run_until([&]() { return bench.outstanding_writes(victim) >= 2 && bench.data_bursts(victim) > 6; }, 200000,
                    "writes in flight on the victim lane");
    const uint64_t other_before = bench.bursts_issued(other);
    bench.lane_reset(victim, true);

    // the close token of tkd_llr still carries the old epoch
    StreamItem close;
    close.kind = StreamItem::kRecord;
    close.epoch = (bench.stream(victim).epoch + 15) & 15;
    close.token.burst = 99;
    bench.stream(victim).items.push_back(close);

    bench.run_until([&]() { return bench.stop_done(victim) && bench.lane_idle(victim); }, 100000,
                    "the reset lane to become idle");
    test.result.check(bench.bursts_issued(other) > other_before, "the other lane kept writing during the reset");

    // The record rule of the producers can still hold the close token back here. tkd_llr sends it ahead of
    // every new-epoch beat of the lane, so it has to leave before such a beat can be the first access.
    auto quiet = [&]() {
        const LaneStream& stream = bench.stream(victim);
        return bench.lane_stream_idle(victim) && stream.token_bucket.allows() && stream.fields_bucket.allows();
    };
    bench.run_until(quiet, 1000, "the close token and room for a record");
    test.result.check(bench.lane_idle(victim), "the reset lane stays idle");

    // release with an access in the first cycle after the reset ends
    bench.pause_stream(true);
    bench.run(4);
    BurstPlan plan;
    plan.cls = 7;
    plan.symbols = 200;
    bench.queue_burst(victim, plan);
    bench.lane_reset(victim, false);
    bench.send_beat_now(victim);
    bench.run(1);
    bench.pause_stream(false);
    bench.queue_random_bursts(victim, 5, 200);

    // second reset, whose close token is still on its way when the reset ends and is the access in the
    // first cycle after it, so the lane must drop it by its old epoch
    bench.run_until([&]() { return bench.outstanding_writes(victim) >= 1; }, 200000,
                    "writes in flight on the victim lane again");
    bench.lane_reset(victim, true);
    bench.pause_stream(true);
    bench.run_until([&]() { return bench.stop_done(victim) && bench.lane_idle(victim); }, 100000,
                    "the reset lane to become idle again");
    bench.run_until([&]() { return bench.stream(victim).token_bucket.allows(); }, 1000, "room for the close token");
    close.epoch = (bench.stream(victim).epoch + 15) & 15;
    close.token.burst = 98;
    bench.stream(victim).items.push_back(close);
    bench.queue_burst(victim, plan);
    bench.lane_reset(victim, false);
    bench.send_beat_now(victim);
    bench.run(1);
    bench.pause_stream(false);
    bench.queue_random_bursts(victim, 5, 200);

    bench.drain(600000);
    bench.check_final();
    int errors = 0;
    for (const tkd::DmaCompletionWord& word : bench.completions_of(victim)) errors += word.error;
    test.result.check(errors <= 2, "at most one descriptor closed with ERROR per reset");
    test.result.check(bench.error_pulses(victim) == 0, "a lane reset is not an error response");
    test.result.check(bench.record_completions(other) == 30, "the other lane wrote every record");
    return test.result.finish(100);
}

// A lane reset while a 48-byte buffer is full with the first group of a burst and the end of the burst is
// not yet known. The buffer is closed, so it is completed without ERROR, with LAST clear and 48 bytes.
int test_stop_full_buffer(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    const int lane = 4;
    bench.host(lane).keep_posted = 4;
    bench.host(lane).len_min = 48;
    bench.host(lane).len_max = 48;
    bench.ring_enable(lane, 4, 1);
    bench.run(200);

    // the first of three groups, the other two and the token held back
    bench.pause_stream(true);
    BurstPlan plan;
    plan.cls = 2;
    plan.symbols = 96;
    bench.queue_burst(lane, plan);
    bench.run(2);
    bench.send_beat_now(lane);
    bench.run(1);
    auto written = [&]() {
        return !bench.model.next_write(lane) && bench.outstanding_writes(lane) == 0 &&
               bench.bursts_issued(lane) > 0;
    };
    bench.run_until(written, 10000, "the write of the first group");
    bench.run(50);
    test.result.check(bench.completions_of(lane).empty(), "the full buffer waits for the end of its burst");

    bench.lane_reset(lane, true);
    bench.run_until([&]() { return bench.stop_done(lane) && bench.lane_idle(lane); }, 10000,
                    "the reset lane to become idle");
    const std::vector<tkd::DmaCompletionWord> words = bench.completions_of(lane);
    test.result.check(words.size() == 1, "one completion at the stop");
    if (!words.empty()) {
        const tkd::DmaCompletionWord& word = words.front();
        test.result.check(word.addr == bench.host(lane).descriptors[0].addr, "the first buffer is completed");
        test.result.check(!word.error && !word.record && !word.last && !word.truncated,
                          "completed as closed, ERROR and LAST clear");
        test.result.check(word.bytes == 48 && word.burst == 0, "BYTES 48 and BURST 0");
    }

    bench.pause_stream(false);
    bench.run(4);
    bench.lane_reset(lane, false);
    bench.queue_random_bursts(lane, 4, 100);
    bench.drain(200000);
    bench.check_final();
    return test.result.finish(10);
}

// a lane reset while a buffer holds part of the third burst's data: its ERROR completion carries BURST 2
int test_error_burst(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    bench.memory.b_delay_min = 60;
    bench.memory.b_delay_max = 120;
    const int victim = 3;
    const int other = 5;
    for (int lane : {victim, other}) {
        bench.host(lane).keep_posted = 6;
        bench.host(lane).len_min = 4096;
        bench.host(lane).len_max = 4096;
        bench.ring_enable(lane, 4, 1);
    }
    bench.queue_random_bursts(other, 10, 300);
    const int symbols[3] = {2000, 2000, 20000};
    for (int count : symbols) {
        BurstPlan plan;
        plan.cls = 2;
        plan.symbols = count;
        bench.queue_burst(victim, plan);
    }
    bench.run_until([&]() { return bench.record_completions(victim) >= 2; }, 400000, "the first two records");
    const uint64_t bursts_before = bench.data_bursts(victim);
    bench.run_until([&]() { return bench.data_bursts(victim) >= bursts_before + 2; }, 100000,
                    "data of the third burst");
    bench.lane_reset(victim, true);
    bench.run_until([&]() { return bench.stop_done(victim) && bench.lane_idle(victim); }, 100000,
                    "the reset lane to become idle");
    bench.stream(victim).items.clear();
    bench.run(4);
    bench.lane_reset(victim, false);
    bench.drain(600000);
    bench.check_final();

    int errors = 0;
    for (const tkd::DmaCompletionWord& word : bench.completions_of(victim)) {
        if (!word.error) continue;
        ++errors;
        test.result.check(!word.record && word.burst == 2, "the ERROR completion holds data of burst 2");
    }
    test.result.check(errors == 1, "one descriptor closed with ERROR");
    test.result.check(bench.record_completions(other) == 10, "the other lane wrote every record");
    return test.result.finish(10);
}

// The closing burst of an epoch, whose record token is followed in the next cycle by the new epoch, so the
// burst's last data is issued or resolved while its record is still in the join. Lane 0 has 48-byte buffers,
// so the last group fills a buffer that waits for the token to know LAST. Lane 1 has 64-byte buffers and one
// to three groups, so the last beats wait for the token's end mark and go out as a short burst.
int test_closing_burst(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    constexpr int kEpochs = 20;
    const uint32_t lengths[2] = {48, 64};
    for (int lane = 0; lane < 2; ++lane) {
        bench.host(lane).keep_posted = 4;
        bench.host(lane).len_min = lengths[lane];
        bench.host(lane).len_max = lengths[lane];
        bench.ring_enable(lane, 4, 1);
    }

    int checked = 0;
    int wrong[2] = {0, 0};
    for (int epoch = 0; epoch < kEpochs; ++epoch) {
        for (int lane = 0; lane < 2; ++lane) {
            const size_t first_completion = bench.completions_of(lane).size();
            const int before = 1 + int(bench.rng() % 3);
            for (int burst = 0; burst < before; ++burst) {
                BurstPlan plan;
                plan.cls = 2;
                plan.symbols = 32 * (1 + int(bench.rng() % 4));
                plan.fields_first = bench.rng() % 2 == 0;
                bench.queue_burst(lane, plan);
            }
            BurstPlan closing;
            closing.cls = 2;
            closing.symbols = 32 * (1 + int(bench.rng() % 3));
            closing.fields_first = true;
            bench.queue_burst(lane, closing);
            bench.queue_epoch_advance(lane);

            // hold the closing token until the lane has written all it can
            auto token_next = [&]() {
                const auto& items = bench.stream(lane).items;
                return !items.empty() && items.front().kind == StreamItem::kRecord &&
                       items.front().token.burst == uint16_t(before);
            };
            if (!bench.run_until(token_next, 100000, "the closing token")) break;
            bench.pause_stream(true);
            auto written = [&]() {
                return !bench.model.next_write(lane) && !bench.model.completion_pending(lane) &&
                       bench.outstanding_writes(lane) == 0;
            };
            bench.run_until(written, 100000, "the lane to write the data before the token");
            bench.run(100);
            bench.run_until([&]() { return bench.stream(lane).token_bucket.allows(); }, 1000, "room for the token");
            bench.send_beat_now(lane);
            bench.step();
            bench.pause_stream(false);
            if (!bench.drain(100000)) break;

            // the last data completion before the closing record carries the closing burst's number
            const std::vector<tkd::DmaCompletionWord> words = bench.completions_of(lane);
            const tkd::DmaCompletionWord* last_data = nullptr;
            bool closed = false;
            for (size_t index = first_completion; index < words.size(); ++index) {
                const tkd::DmaCompletionWord& word = words[index];
                if (word.record && word.burst == before) {
                    closed = true;
                    break;
                }
                if (!word.record) last_data = &word;
            }
            test.result.check(closed && last_data && last_data->last, "closing burst with a LAST data buffer");
            if (!closed || !last_data) continue;
            ++checked;
            if (last_data->burst != before) {
                ++wrong[lane];
                test.result.fail("lane %d epoch %d: LAST data of burst %d carries BURST %u (%u bytes)", lane, epoch,
                                 before, last_data->burst, last_data->bytes);
            }
        }
    }
    std::printf("  %d closing bursts checked, wrong BURST in %d of lane 0 and %d of lane 1\n", checked, wrong[0],
                wrong[1]);
    test.result.check(checked == 2 * kEpochs, "every closing burst checked");

    // every data completion carries the BURST of the next record
    for (int lane = 0; lane < 2; ++lane) {
        const std::vector<tkd::DmaCompletionWord> words = bench.completions_of(lane);
        for (size_t index = 0; index < words.size(); ++index) {
            if (words[index].record) continue;
            size_t next = index + 1;
            while (next < words.size() && !words[next].record) ++next;
            test.result.check(next < words.size() && words[next].burst == words[index].burst,
                              "data BURST equals the BURST of its record");
        }
    }
    bench.check_final();
    return test.result.finish(200);
}

// global reset in mid-traffic, then traffic again from an access in the first cycle
int test_global_reset(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    inside_pages(bench);
    for (int lane = 0; lane < 4; ++lane) {
        bench.host(lane).keep_posted = 5;
        bench.ring_enable(lane, 3, 2);
        bench.queue_random_bursts(lane, 30, 250);
    }
    bench.run(3000 + int(bench.rng() % 2000));
    bench.global_reset(6);
    BurstPlan plan;
    plan.cls = 3;
    plan.symbols = 300;
    bench.queue_burst(0, plan);
    bench.send_beat_now(0);
    bench.run(1);
    for (int lane = 0; lane < 4; ++lane) {
        bench.host(lane).keep_posted = 5;
        bench.ring_enable(lane, 2, 1 + lane);
        bench.queue_random_bursts(lane, 10, 200);
    }
    bench.drain(400000);
    bench.check_final();
    test.result.check(bench.record_completions(0) == 11, "lane 0 wrote every record after the reset");
    return test.result.finish(100);
}

// RING_HEAD moves in the second cycle after the completion's response
int test_head_timing(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    bench.set_head_exact(true);
    start(bench);
    inside_pages(bench);
    for (int lane : {0, 7}) {
        bench.host(lane).keep_posted = 4;
        bench.ring_enable(lane, 2, 1);
        bench.queue_random_bursts(lane, 10, 150);
    }
    bench.drain(200000);
    bench.check_final();
    return test.result.finish(1000);
}

// every lane, random weights, rings, stalls and bus delays
int test_random(TestContext& test) {
    DmaBench bench(test.context, test.result, test.seed);
    start(bench);
    bench.memory.awready_percent = 40 + int(bench.rng() % 60);
    bench.memory.wready_percent = 40 + int(bench.rng() % 60);
    bench.memory.arready_percent = 40 + int(bench.rng() % 60);
    bench.memory.b_delay_max = 4 + int(bench.rng() % 60);
    bench.memory.r_delay_max = 4 + int(bench.rng() % 60);
    for (int lane = 0; lane < kLanes; ++lane) {
        bench.host(lane).keep_posted = 1 + int(bench.rng() % 8);
        bench.host(lane).len_max = 48 + 16 * uint32_t(bench.rng() % 60);
        bench.ring_enable(lane, 1 + int(bench.rng() % 5), 1 + int(bench.rng() % 15));
        bench.queue_random_bursts(lane, 20, 300);
    }
    for (int phase = 0; phase < 20; ++phase) {
        const int lane = int(bench.rng() % kLanes);
        bench.set_stalled(lane, bench.rng() % 2 == 0);
        bench.run(1000);
    }
    for (int lane = 0; lane < kLanes; ++lane) bench.set_stalled(lane, false);
    bench.drain(800000);
    bench.check_final();
    for (int lane = 0; lane < kLanes; ++lane) {
        test.result.check(bench.record_completions(lane) == 20, "every record written");
    }
    return test.result.finish(200);
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    std::string name;
    for (int index = 1; index < argc; ++index) {
        if (std::strncmp(argv[index], "+test=", 6) == 0) name = argv[index] + 6;
    }

    const std::map<std::string, std::function<int(TestContext&)>> tests = {
        {"dma_multi_lane", test_multi_lane},
        {"dma_ring_wrap", test_ring_wrap},
        {"dma_records", test_records},
        {"dma_token_back_to_back", test_token_back_to_back},
        {"dma_join_crowd", test_join_crowd},
        {"dma_epoch_first_beat", test_epoch_first_beat},
        {"dma_completion_order", test_completion_order},
        {"dma_weights", test_weights},
        {"dma_outstanding", test_outstanding},
        {"dma_stall_class_change", test_stall_class_change},
        {"dma_error_response", test_error_response},
        {"dma_error_kinds", test_error_kinds},
        {"dma_error_closed_buffer", test_error_closed_buffer},
        {"dma_error_ended_epoch", test_error_ended_epoch},
        {"dma_error_read_in_stop", test_error_read_in_stop},
        {"dma_lane_reset", test_lane_reset},
        {"dma_stop_full_buffer", test_stop_full_buffer},
        {"dma_error_burst", test_error_burst},
        {"dma_closing_burst", test_closing_burst},
        {"dma_global_reset", test_global_reset},
        {"dma_head_timing", test_head_timing},
        {"dma_random", test_random},
    };
    const auto found = tests.find(name);
    if (found == tests.end()) {
        std::printf("FAIL %s\n  unknown test\n", name.empty() ? "dma_unnamed" : name.c_str());
        return 1;
    }
    TbResult result(context.get(), name);
    TestContext test{context.get(), result, tb_seed(argc, argv), argc, argv};
    return found->second(test);
}
