#include "tkd_cap_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace tkd_cap {

const char* phase_name(Phase phase) {
    switch (phase) {
    case Phase::kIdle: return "idle";
    case Phase::kCapture: return "capture";
    case Phase::kSkip: return "skip";
    case Phase::kRun: return "run";
    case Phase::kStop: return "stop";
    case Phase::kReset: return "reset";
    }
    return "?";
}

bool overlap(const Ring& a, const Ring& b) {
    if (!a.valid() || !b.valid()) return false;
    return a.base < b.base + b.quota && b.base < a.base + a.quota;
}

Model::Model() { reset(0); }

void Model::error(long cycle, const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    char line[600];
    std::snprintf(line, sizeof(line), "cycle %ld: %s", cycle, text);
    errors.push_back(line);
}

void Model::check(long cycle, bool condition, const char* what, unsigned lane) {
    ++checks;
    if (!condition) error(cycle, "lane %u: %s", lane, what);
}

void Model::clear_lane(Lane& lane) {
    lane.started = false;
    lane.staging.clear();
    lane.words.clear();
    lane.capture.clear();
    lane.post.clear();
    lane.capture_written = 0;
    lane.capture_stored = false;
    lane.cap_held = false;
    lane.cap_in_ring = false;
    lane.rd_en = false;
    lane.bnd_valid = false;
    lane.blk_valid = false;
    lane.paused = false;
    lane.ended = false;
    lane.drained_seen = false;
    lane.fifo.clear();
    lane.reads.clear();
    lane.eligible_cycles = 0;
    lane.capture_done.active = false;
    lane.popped = 0;
    lane.history.clear();
}

void Model::reset(long cycle) {
    for (auto& lane : lanes_) {
        lane = Lane();
        clear_lane(lane);
    }
    analysis_ = Analysis();
    analysis_.idle_from = cycle;
    tim_due_.clear();
    done_due_ = false;
}

unsigned Model::position(const Lane& lane, uint32_t first) const {
    return lane.capture_len / kWordSamples + (first - lane.anchor) / kWordSamples;
}

unsigned Model::address(const Lane& lane, const Word& word) const {
    const unsigned ring_word = word.capture ? word.index : position(lane, word.first) % ring_words(lane);
    return lane.active.base * kUnitWords + ring_word;
}

// the previous occupant of the ring word that receives the post-anchor word at first
bool Model::needed(const Lane& lane, uint32_t first, uint32_t rd_seq, bool cap_held, bool cap_in_ring) const {
    const unsigned words = ring_words(lane);
    const unsigned pos = position(lane, first);
    if (pos < words) return false;
    const unsigned previous = pos - words;
    if (previous < lane.capture_len / kWordSamples) return cap_held && cap_in_ring;
    const uint32_t old_first = first - words * kWordSamples;
    return !seq_before(old_first + kWordSamples - 1, rd_seq);
}

unsigned Model::fifo_available(const Lane& lane, long cycle) const {
    unsigned count = 0;
    for (const auto& queued : lane.fifo)
        if (queued.arrival <= cycle) ++count;
    return count;
}

// registered credit: samples in the fifo plus 8 for each read of the last two cycles
bool Model::demod_eligible(const Lane& lane, long cycle) const {
    if (!lane.rd_en || lane.paused || lane.ended) return false;
    if (lane.phase != Phase::kRun && lane.phase != Phase::kStop) return false;
    if (!seq_before(lane.rd_seq, lane.wr_top)) return false;
    if (lane.bnd_valid && lane.rd_seq == lane.bnd) return false;
    unsigned used = fifo_available(lane, cycle);
    for (long issue : lane.reads)
        if (issue >= cycle - 2) used += kReadCredit;
    return used + kReadCredit <= unsigned(kFifoSamples);
}

bool Model::ring_free(const Ring& ring) const {
    for (const auto& lane : lanes_) {
        if (overlap(ring, lane.active) || overlap(ring, lane.pending)) return false;
        for (const auto& held : lane.held)
            if (overlap(ring, held)) return false;
    }
    return true;
}

void Model::check_window(long cycle, Window& window, bool seen, const char* what, unsigned lane) {
    if (seen) {
        ++checks;
        if (!window.active || cycle < window.lo || cycle > window.hi) {
            error(cycle, "lane %u: unexpected %s pulse", lane, what);
        } else {
            window.active = false;
        }
        return;
    }
    if (window.active && cycle >= window.hi) {
        ++checks;
        if (!window.optional) error(cycle, "lane %u: %s pulse missing (due %ld..%ld)", lane, what, window.lo, window.hi);
        window.active = false;
    }
}

void Model::check_outputs(long cycle, const Outputs& out) {
    if (undo_.valid && undo_.cycle == cycle - 1 && out.overflow[undo_.lane]) {
        Lane& lane = lanes_[undo_.lane];
        if (undo_.op == kOpBnd) {
            lane.bnd_valid = undo_.was_valid;
            lane.bnd = undo_.index;
            lane.bnd_kind = undo_.kind;
        } else {
            lane.blk_valid = undo_.was_valid;
            lane.blk = undo_.index;
        }
        accept_due_ = false;
        --accepts;
        ++refusals;
    }
    undo_.valid = false;

    // command answer
    ++checks;
    if (out.cmd_done != (done_due_ && done_cycle_ == cycle)) {
        error(cycle, "cap_sch_cmd_done %d, expected %d", int(out.cmd_done), int(done_due_ && done_cycle_ == cycle));
    } else if (out.cmd_done && out.cmd_accept != accept_due_) {
        error(cycle, "cap_sch_cmd_accept %d, expected %d", int(out.cmd_accept), int(accept_due_));
    }
    if (done_due_ && done_cycle_ <= cycle) done_due_ = false;

    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];
        ++checks;
        if (out.epoch[l] != lane.epoch) error(cycle, "lane %u: epoch %u, expected %u", l, out.epoch[l], lane.epoch);
        ++checks;
        if (out.overflow[l] != out.reg_overflow[l])
            error(cycle, "lane %u: cap_sch_overflow %d and cap_reg_overflow %d differ", l, int(out.overflow[l]),
                  int(out.reg_overflow[l]));

        if (out.overflow[l]) take_overflow(cycle, l, out);

        check_window(cycle, lane.capture_done, out.capture_done[l], "capture done", l);
        if (out.drained[l]) {
            const bool expected = lane.drained.active;
            check_window(cycle, lane.drained, true, "drained", l);
            if (expected) lane.drained_seen = true;
        } else {
            check_window(cycle, lane.drained, false, "drained", l);
        }
        check_window(cycle, lane.release, out.reg_release[l], "release", l);
        if (out.reg_release[l]) lane.held.clear();

        ++checks;
        if (out.boundary[l] != (lane.boundary_due == cycle))
            error(cycle, "lane %u: cap_sch_boundary %d, expected %d", l, int(out.boundary[l]),
                  int(lane.boundary_due == cycle));

        // ready covers arrived samples not yet popped
        const unsigned available = fifo_available(lane, cycle);
        ++checks;
        if (out.ready[l] && available == 0) error(cycle, "lane %u: ready with no sample in the prefetch fifo", l);
        if (!out.ready[l] && available > 0)
            error(cycle, "lane %u: not ready with %u samples in the prefetch fifo", l, available);
        if (available >= 1 && lane.fifo.front().arrival == cycle) ++ready_latency_checks;

        // wr_seq follows every sample of the tuning epoch from RESTART on
        if (lane.restarted) {
            ++checks;
            if (out.wr_seq[l] != lane.wr_seq)
                error(cycle, "lane %u: wr_seq %u, expected %u", l, out.wr_seq[l], lane.wr_seq);
        }

        // the backlog lags the pointers by two cycles
        if (lane.backlog_history.size() >= unsigned(kBacklogLag)) {
            const unsigned expected = lane.backlog_history[lane.backlog_history.size() - kBacklogLag];
            ++checks;
            if (out.backlog[l] != expected)
                error(cycle, "lane %u: backlog %u, expected %u", l, out.backlog[l], expected);
        }
    }

    // demod stream
    while (!tim_due_.empty() && tim_due_.front().first < cycle) {
        error(cycle, "lane %u: popped sample %u not delivered", tim_due_.front().second.lane,
              tim_due_.front().second.sample.seq);
        tim_due_.pop_front();
    }
    const bool due = !tim_due_.empty() && tim_due_.front().first == cycle;
    ++checks;
    if (out.tim_valid != due) {
        error(cycle, "cap_tim_valid %d, expected %d", int(out.tim_valid), int(due));
    } else if (due) {
        const Delivered& want = tim_due_.front().second;
        const Sample& got = out.tim_sample;
        if (out.tim_lane != want.lane || got.seq != want.sample.seq || got.i != want.sample.i ||
            got.q != want.sample.q || got.epoch != want.sample.epoch || got.flags != want.sample.flags) {
            error(cycle,
                  "demod sample lane %u seq %u i %04x q %04x epoch %u flags %u, expected lane %u seq %u i %04x q %04x "
                  "epoch %u flags %u",
                  out.tim_lane, got.seq, got.i, got.q, got.epoch, got.flags, want.lane, want.sample.seq, want.sample.i,
                  want.sample.q, want.sample.epoch, want.sample.flags);
        }
        delivered.push_back(want);
        delivered.back().cycle = cycle;
    }
    if (due) tim_due_.pop_front();

    // analysis stream
    Analysis& ana = analysis_;
    if (ana.stop >= 0 && cycle > ana.stop) ana.pairs.clear();
    const bool busy = ana.active && ana.stop < 0 && cycle > ana.start;
    ++checks;
    if (out.ana_busy != busy) error(cycle, "cap_sch_ana_busy %d, expected %d", int(out.ana_busy), int(busy));
    if (out.cyc_valid) {
        ++checks;
        if (ana.pairs.empty()) {
            error(cycle, "cap_cyc_valid with no capture pair expected");
        } else {
            const Pair want = ana.pairs.front();
            ana.pairs.pop_front();
            if (cycle < want.earliest) error(cycle, "capture pair before its data can have returned");
            if (want.read_start && cycle == want.earliest) ++pair_latency_checks;
            if (out.cyc_lane != want.lane || out.cyc_epoch != want.epoch || out.cyc_even != want.even ||
                out.cyc_odd != want.odd || out.cyc_first != want.first || out.cyc_last != want.last) {
                error(cycle,
                      "capture pair lane %u epoch %u %08x %08x first %d last %d, expected lane %u epoch %u %08x %08x "
                      "first %d last %d",
                      out.cyc_lane, out.cyc_epoch, out.cyc_even, out.cyc_odd, int(out.cyc_first), int(out.cyc_last),
                      want.lane, want.epoch, want.even, want.odd, int(want.first), int(want.last));
            }
            pairs_seen.push_back(want);
            ana.last_pair = cycle;
        }
    } else if (!ana.pairs.empty() && ana.pairs.front().read_start && ana.pairs.front().earliest == cycle &&
               ana.stop < 0) {
        // an idle output takes the first pair of a read at the fixed latency
        ++checks;
        error(cycle, "capture pair missing %d cycles after its read", kReadToPair);
    }
    if (ana.active && ana.stop < 0 && ana.reads == ana.total && ana.pairs.empty()) {
        ana.active = false;
        ana.idle_from = cycle + 1;
    }
    // the second pass may wait for cyc_cap_next as long as tkd_cyc likes
    long waiting_from = std::max(ana.last_pair, ana.start);
    if (ana.next >= 0) waiting_from = std::max(waiting_from, ana.next);
    const bool waiting_next = next_port && ana.next < 0 && ana.reads >= ana.total / 2;
    if (ana.active && ana.stop < 0 && !waiting_next && cycle - waiting_from > kAnalysisStall) {
        error(cycle, "capture stream of lane %u stalled", ana.lane);
        ana.last_pair = cycle;
    }
}

void Model::take_overflow(long cycle, unsigned l, const Outputs& out) {
    (void)out;
    Lane& lane = lanes_[l];
    ++checks;
    ++overflows;
    ++lane.overflow_count;
    if (lane.phase != Phase::kRun) {
        error(cycle, "lane %u: overflow in phase %s", l, phase_name(lane.phase));
        return;
    }
    const Word* word = nullptr;
    for (const auto& candidate : lane.words) {
        if (!candidate.capture && !candidate.optional) {
            word = &candidate;
            break;
        }
    }
    if (!word || word->complete > cycle - 2) {
        error(cycle, "lane %u: overflow with no full word waiting", l);
        return;
    }
    const auto& state = lane.history.back();
    if (!needed(lane, word->first, state.rd_seq, state.cap_held, state.cap_in_ring)) error(cycle, "lane %u: overflow on word %u, whose ring word is free", l, word->first);

    // the burst ends at the last intact sample
    lane.words.clear();
    lane.staging.clear();
    lane.phase = Phase::kStop;
    lane.accepted = lane.wr_top - lane.anchor;
    if (!lane.backlog_history.empty())
        lane.backlog_history.back() =
            unsigned(std::min<long>(std::max<long>(long(lane.accepted) - long(lane.popped), 0), 65535));
    if (!lane.rd_en) {
        lane.ended = true;
        lane.drained.open(cycle, cycle);
    } else if (lane.paused) {
        lane.ended = true;
        lane.paused = false;
        lane.bnd_valid = false;
        maybe_drain(cycle - 1, l);
    } else if (lane.bnd_valid && !seq_before(lane.wr_top, lane.bnd)) {
        lane.bnd_kind = kEnd;
    } else {
        if (lane.rd_seq == lane.wr_top) error(cycle, "lane %u: overflow with every stored sample read", l);
        lane.bnd_valid = true;
        lane.bnd = lane.wr_top;
        lane.bnd_kind = kEnd;
    }
}

void Model::take_access(long cycle, const Access& access) {
    if (!access.valid) return;
    if (access.addr >= unsigned(kMemWords)) {
        error(cycle, "sram address %u outside the memory", access.addr);
        return;
    }
    if (access.write) {
        take_write(cycle, access);
        return;
    }

    // the analysis port reads capture words of its lane, the demod reader post-anchor words
    Analysis& ana = analysis_;
    if (ana.active && ana.stop < 0 && ana.reads < ana.total && lanes_[ana.lane].active.contains(access.addr)) {
        take_analysis_read(cycle, access.addr);
        return;
    }
    for (unsigned l = 0; l < kLanes; ++l) {
        if (lanes_[l].active.contains(access.addr)) {
            take_demod_read(cycle, l, access.addr);
            return;
        }
    }
    error(cycle, "read of sram word %u outside every active ring", access.addr);
}

void Model::take_write(long cycle, const Access& access) {
    ++writes;
    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];
        if (!lane.active.contains(access.addr)) continue;
        std::size_t index = 0;
        while (index < lane.words.size() && lane.words[index].optional && address(lane, lane.words[index]) != access.addr)
            ++index;
        if (index == lane.words.size()) {
            error(cycle, "lane %u: write of sram word %u with no word of the lane waiting for it", l, access.addr);
            return;
        }
        const Word word = lane.words[index];
        if (address(lane, word) != access.addr) {
            error(cycle, "lane %u: word %s%u written to sram word %u, expected %u", l, word.capture ? "capture " : "",
                  word.capture ? word.index : word.first, access.addr, address(lane, word));
            return;
        }
        if (word.complete > cycle - 1) error(cycle, "lane %u: word written before its last sample arrived", l);
        for (int k = 0; k < kWordSamples; ++k) {
            ++checks;
            if (access.data[k] != word.samples[k].cpx()) {
                error(cycle, "lane %u: sram word %u sample %d is %08x, expected %08x (seq %u)", l, access.addr, k,
                      access.data[k], word.samples[k].cpx(), word.samples[k].seq);
                break;
            }
        }
        lane.words.erase(lane.words.begin(), lane.words.begin() + long(index) + 1);
        if (word.optional) return;
        if (word.capture) {
            ++lane.capture_written;
            if (lane.capture_written == lane.capture_len / kWordSamples) {
                lane.capture_stored = true;
                lane.cap_held = true;
                lane.cap_in_ring = true;
                lane.capture_done.open(cycle + 1, cycle + 1);
            }
            return;
        }
        ++checks;
        if (needed(lane, word.first, lane.rd_seq, lane.cap_held, lane.cap_in_ring))
            error(cycle, "lane %u: word %u overwrote a ring word still needed (rd_seq %u)", l, word.first, lane.rd_seq);
        if (position(lane, word.first) % ring_words(lane) < lane.capture_len / kWordSamples) lane.cap_in_ring = false;
        lane.wr_top = word.first + kWordSamples;
        return;
    }
    error(cycle, "write of sram word %u outside every active ring", access.addr);
}

void Model::take_demod_read(long cycle, unsigned l, unsigned addr) {
    Lane& lane = lanes_[l];
    ++demod_reads;
    ++checks;
    if (!lane.rd_en || lane.paused || lane.ended || !(lane.phase == Phase::kRun || lane.phase == Phase::kStop)) {
        error(cycle, "lane %u: demod read of sram word %u while the reader may not read (phase %s, enabled %d, paused "
                     "%d, ended %d)",
              l, addr, phase_name(lane.phase), int(lane.rd_en), int(lane.paused), int(lane.ended));
        return;
    }
    if (!seq_before(lane.rd_seq, lane.wr_top)) {
        error(cycle, "lane %u: demod read at %u with nothing stored beyond it (wr_top %u)", l, lane.rd_seq, lane.wr_top);
        return;
    }
    if (lane.bnd_valid && lane.rd_seq == lane.bnd) {
        error(cycle, "lane %u: demod read at the pending boundary %u", l, lane.rd_seq);
        return;
    }
    const unsigned used = unsigned(lane.fifo.size());
    for (unsigned other = 0; other < kLanes; ++other) {
        for (const auto& waiting : lanes_[other].words) {
            if (!waiting.optional && waiting.complete <= cycle - 3)
                error(cycle, "lane %u: demod read while a full write buffer of lane %u waits", l, other);
            break;
        }
    }
    if (used + kReadCredit > unsigned(kFifoSamples))
        error(cycle, "lane %u: demod read with %u samples of the prefetch fifo taken", l, used);

    const uint32_t word_first = lane.anchor + (lane.rd_seq - lane.anchor) / kWordSamples * kWordSamples;
    const unsigned expected = lane.active.base * kUnitWords + position(lane, word_first) % ring_words(lane);
    if (addr != expected) {
        error(cycle, "lane %u: demod read of sram word %u for sample %u, expected word %u", l, addr, lane.rd_seq,
              expected);
        return;
    }

    uint32_t end = word_first + kWordSamples;
    if (seq_before(lane.wr_top, end)) end = lane.wr_top;
    if (lane.bnd_valid && seq_before(lane.bnd, end)) end = lane.bnd;
    for (uint32_t seq = lane.rd_seq; seq != end; ++seq) {
        Queued queued;
        queued.arrival = cycle + kReadToReady;
        queued.sample = lane.post[seq - lane.anchor];
        queued.sample.epoch = lane.epoch;
        queued.sample.flags = 0;
        if (lane.bnd_valid && seq + 1 == lane.bnd) queued.sample.flags |= kFlagBoundary;
        if (lane.blk_valid && seq == lane.blk) {
            queued.sample.flags |= kFlagBlock;
            lane.blk_valid = false;
        }
        lane.fifo.push_back(queued);
    }
    lane.rd_seq = end;
    lane.reads.push_back(cycle);
    lane.last_read = cycle;
    lane.eligible_cycles = 0;
    if (lane.bnd_valid && end == lane.bnd) {
        if (lane.bnd_kind == kCommit) {
            lane.bnd_valid = false;
        } else if (lane.bnd_kind == kPause) {
            lane.paused = true;
        } else {
            lane.ended = true;
            lane.bnd_valid = false;
            lane.accepted_cap = end - lane.anchor;
            if (lane.phase == Phase::kRun) end_lane(cycle, l);
        }
    }
    if (lane.fifo.size() > unsigned(kFifoSamples))
        error(cycle, "lane %u: prefetch fifo holds %zu samples", l, lane.fifo.size());
}

void Model::take_analysis_read(long cycle, unsigned addr) {
    Analysis& ana = analysis_;
    Lane& lane = lanes_[ana.lane];
    ++analysis_reads;
    const unsigned words = lane.capture_len / kWordSamples;
    const unsigned word = ana.reads % words;
    const unsigned expected = lane.active.base * kUnitWords + word;
    ++checks;
    if (addr != expected) error(cycle, "analysis read of sram word %u, expected %u", addr, expected);
    if (next_port && ana.reads == words && (ana.next < 0 || ana.next >= cycle))
        error(cycle, "second capture pass read before cyc_cap_next");

    // demod reads go before analysis reads
    for (unsigned l = 0; l < kLanes; ++l)
        if (lanes_[l].eligible_cycles > 0) error(cycle, "analysis read while lane %u can make a demod read", l);

    // a write buffer that has waited goes first
    for (unsigned l = 0; l < kLanes; ++l) {
        for (const auto& waiting : lanes_[l].words) {
            if (!waiting.optional && waiting.complete <= cycle - 3)
                error(cycle, "lane %u: analysis read while a full write buffer waits", l);
            break;
        }
    }

    for (int k = 0; k < kWordSamples / 2; ++k) {
        Pair pair;
        pair.lane = ana.lane;
        pair.epoch = ana.epoch;
        pair.even = lane.capture[word * kWordSamples + 2 * k].cpx();
        pair.odd = lane.capture[word * kWordSamples + 2 * k + 1].cpx();
        pair.first = word == 0 && k == 0;
        pair.last = word == words - 1 && k == kWordSamples / 2 - 1;
        pair.earliest = cycle + kReadToPair + k;
        pair.read_start = k == 0 && ana.pairs.empty();
        ana.pairs.push_back(pair);
    }
    ++ana.reads;
    ana.last_read = cycle;
    lane.last_read = cycle;
    if (ana.reads == ana.total) lane.cap_held = false;
}

void Model::take_pop(long cycle, unsigned l) {
    Lane& lane = lanes_[l];
    ++checks;
    if (lane.fifo.empty() || lane.fifo.front().arrival > cycle) {
        error(cycle, "lane %u: popped with no sample in the prefetch fifo", l);
        return;
    }
    Delivered item;
    item.lane = l;
    item.sample = lane.fifo.front().sample;
    lane.fifo.pop_front();
    tim_due_.emplace_back(cycle + kPopToValid, item);
    lane.last_pop = cycle;
    ++lane.popped;
    if (item.sample.flags & kFlagBoundary) lane.boundary_due = cycle + kPopToValid;
    maybe_drain(cycle, l);
}

void Model::maybe_drain(long cycle, unsigned l) {
    Lane& lane = lanes_[l];
    if (lane.phase != Phase::kStop || !lane.ended || lane.drained_seen || lane.drained.active) return;
    if (!lane.fifo.empty()) return;
    lane.drained.open(cycle + 2, cycle + 2);
}

void Model::end_lane(long cycle, unsigned l) {
    Lane& lane = lanes_[l];
    lane.phase = Phase::kStop;
    lane.staging.clear();
    for (auto& word : lane.words) word.optional = true;
    maybe_drain(cycle, l);
}

void Model::take_sample(long cycle, unsigned l, const Sample& sample) {
    Lane& lane = lanes_[l];
    if (!lane.restarted || sample.epoch != lane.tune_epoch) return;
    const uint32_t due = lane.wr_seq;
    lane.wr_seq = sample.seq + 1;
    if (lane.phase != Phase::kCapture && lane.phase != Phase::kSkip && lane.phase != Phase::kRun) return;
    if (lane.phase == Phase::kCapture && !lane.started) {
        if (seq_before(sample.seq, lane.start)) return;
        lane.started = true;
        lane.capture_first = sample.seq;
    } else if (sample.seq != due) {
        error(cycle, "lane %u: bench sent sample %u where %u was due", l, sample.seq, due);
    }

    if (lane.phase == Phase::kCapture) {
        lane.capture.push_back(sample);
        lane.staging.push_back(sample);
        if (lane.staging.size() == unsigned(kWordSamples)) {
            Word word;
            word.capture = true;
            word.index = unsigned(lane.capture.size() / kWordSamples - 1);
            word.first = lane.staging.front().seq;
            std::copy(lane.staging.begin(), lane.staging.end(), word.samples.begin());
            word.complete = cycle;
            lane.words.push_back(word);
            lane.staging.clear();
        }
        if (lane.capture.size() == lane.capture_len) lane.phase = Phase::kSkip;
        return;
    }
    if (lane.phase == Phase::kSkip) {
        if (sample.seq != lane.anchor) return;
        lane.phase = Phase::kRun;
    }
    lane.post.push_back(sample);
    ++lane.accepted;
    lane.staging.push_back(sample);
    if (lane.staging.size() == unsigned(kWordSamples)) {
        Word word;
        word.first = lane.staging.front().seq;
        std::copy(lane.staging.begin(), lane.staging.end(), word.samples.begin());
        word.complete = cycle;
        lane.words.push_back(word);
        lane.staging.clear();
    }
}

void Model::stop_analysis(long cycle) {
    if (!analysis_.active || analysis_.stop >= 0) return;
    analysis_.stop = cycle;
    analysis_.active = false;
    analysis_.idle_from = cycle + 1;
}

void Model::take_command(long cycle, const Command& command) {
    const unsigned l = command.lane;
    Lane& lane = lanes_[l];
    auto answer = [&](bool accept) {
        done_due_ = true;
        done_cycle_ = cycle + kCommandToDone;
        accept_due_ = accept;
        accept ? ++accepts : ++refusals;
    };

    switch (command.op) {
    case kOpRing: {
        Ring ring;
        ring.base = command.base;
        ring.quota = command.quota;
        const bool accept = ring_free(ring) && ring.quota >= unsigned(kMinUnits) &&
                            ring.base + ring.quota <= unsigned(kUnits) && lane.held.empty();
        if (accept) lane.pending = ring;
        answer(accept);
        break;
    }

    case kOpRestart: {
        const bool legal = lane.phase == Phase::kIdle ||
                           ((lane.phase == Phase::kStop || lane.phase == Phase::kReset) && lane.drained_seen);
        if (!legal) error(cycle, "lane %u: RESTART in phase %s before drained", l, phase_name(lane.phase));
        if (analysis_.active && analysis_.lane == l) stop_analysis(cycle);
        if (lane.pending.valid()) {
            if (lane.active.valid()) {
                lane.held.push_back(lane.active);
                lane.release.open(cycle + 1, std::max(cycle, lane.last_read) + kReleaseSlack);
            }
            lane.active = lane.pending;
            lane.pending = Ring();
        }
        if (!lane.active.valid()) error(cycle, "lane %u: RESTART without a ring", l);
        clear_lane(lane);
        lane.post.clear();
        lane.drained.active = false;
        lane.epoch = command.epoch;
        lane.tune_epoch = command.tune_epoch;
        lane.start = command.index;
        lane.anchor = command.anchor;
        lane.clen = command.clen;
        lane.capture_len = 2048u << command.clen;
        lane.restarted = true;
        lane.wr_seq = command.index;
        lane.accepted = 0;
        lane.accepted_cap = ~0u;
        lane.rd_seq = command.anchor;
        lane.wr_top = command.anchor;
        lane.phase = Phase::kCapture;
        if (lane.active.quota * kUnitSamples <= lane.capture_len)
            error(cycle, "lane %u: capture does not fit the ring", l);
        break;
    }

    case kOpDemod:
        if (lane.phase == Phase::kStop) break;
        if ((lane.phase != Phase::kSkip && lane.phase != Phase::kRun) || !lane.capture_stored || lane.cap_held ||
            lane.rd_en) {
            error(cycle, "lane %u: DEMOD in phase %s before the capture was read", l, phase_name(lane.phase));
            break;
        }
        lane.rd_en = true;
        break;

    case kOpBnd: {
        const bool accept = lane.command_phase == Phase::kRun && !lane.bnd_valid && !lane.ended &&
                            !seq_before(command.index - 1, lane.rd_seq);
        if (accept) {
            undo_ = Undo{true, cycle, l, kOpBnd, lane.bnd_valid, lane.bnd, lane.bnd_kind};
            lane.bnd_valid = true;
            lane.bnd = command.index;
            lane.bnd_kind = command.kind;
        }
        answer(accept);
        break;
    }

    case kOpBlock: {
        const bool accept =
            lane.command_phase == Phase::kRun && !lane.blk_valid && !seq_before(command.index, lane.rd_seq);
        if (accept) {
            undo_ = Undo{true, cycle, l, kOpBlock, lane.blk_valid, lane.blk, 0};
            lane.blk_valid = true;
            lane.blk = command.index;
        }
        answer(accept);
        break;
    }

    case kOpResume:
        if (lane.phase == Phase::kStop) break;
        if (!lane.paused) {
            error(cycle, "lane %u: RESUME while not paused", l);
            break;
        }
        lane.paused = false;
        lane.bnd_valid = false;
        break;

    case kOpEnd:
        if (lane.phase == Phase::kStop) break;
        if ((lane.phase != Phase::kCapture && lane.phase != Phase::kSkip && lane.phase != Phase::kRun) || lane.rd_en) {
            error(cycle, "lane %u: END in phase %s after DEMOD", l, phase_name(lane.phase));
            break;
        }
        lane.ended = true;
        lane.capture_done.active = false;
        end_lane(cycle, l);
        lane.drained.open(cycle + 1, cycle + 1);
        break;

    case kOpReset:
        if (analysis_.active && analysis_.lane == l) stop_analysis(cycle);
        if (lane.drained.active) lane.drained.hi = std::min(lane.drained.hi, cycle), lane.drained.optional = true;
        if (lane.capture_done.active)
            lane.capture_done.hi = std::min(lane.capture_done.hi, cycle), lane.capture_done.optional = true;
        clear_lane(lane);
        lane.post.clear();
        lane.pending = Ring();
        if (lane.active.valid()) {
            lane.held.push_back(lane.active);
            lane.active = Ring();
            lane.release.open(cycle + 1, std::max(cycle, lane.last_read) + kReleaseSlack);
        }
        lane.accepted = 0;
        lane.epoch = command.epoch;
        lane.phase = Phase::kReset;
        lane.drained.open(cycle + 1, cycle + 1);
        break;
    }
}

void Model::step(long cycle, const Inputs& in, const Outputs& out, const Access& access) {
    check_outputs(cycle, out);

    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];
        lane.history.push_back({lane.rd_seq, lane.cap_held, lane.cap_in_ring});
        while (lane.history.size() > 3) lane.history.pop_front();
    }

    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];
        while (!lane.reads.empty() && lane.reads.front() < cycle - 2) lane.reads.pop_front();
        if (demod_eligible(lane, cycle)) {
            if (++lane.eligible_cycles > kDemodWaitMax) {
                error(cycle, "lane %u: demod read waited more than %d cycles", l, kDemodWaitMax);
                lane.eligible_cycles = 0;
            }
        } else {
            lane.eligible_cycles = 0;
        }
    }

    take_access(cycle, access);
    for (auto& lane : lanes_) lane.command_phase = lane.phase;

    if (in.pop) take_pop(cycle, in.pop_lane);

    for (unsigned l = 0; l < kLanes; ++l)
        if (in.sample_valid[l]) take_sample(cycle, l, in.sample[l]);

    if (in.command.valid) take_command(cycle, in.command);

    if (in.ana_abort) stop_analysis(cycle);
    if (in.ana_start) {
        Lane& lane = lanes_[in.ana_lane];
        if (analysis_.active) error(cycle, "analysis start while the port streams lane %u", analysis_.lane);
        if (!lane.capture_stored || lane.phase == Phase::kIdle || lane.phase == Phase::kReset)
            error(cycle, "lane %u: analysis start before the capture is stored", in.ana_lane);
        analysis_ = Analysis();
        analysis_.active = true;
        analysis_.lane = in.ana_lane;
        analysis_.epoch = lane.epoch;
        analysis_.total = 2 * lane.capture_len / kWordSamples;
        analysis_.start = cycle;
        analysis_.last_pair = cycle;
    }
    if (in.cyc_next && analysis_.active && analysis_.stop < 0 && analysis_.next < 0) analysis_.next = cycle;

    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];

        // a full write buffer is written within a bounded wait
        for (const auto& word : lane.words) {
            if (!word.optional && cycle - word.complete > kWriteWaitMax) {
                error(cycle, "lane %u: word %u not written %d cycles after its last sample", l, word.first,
                      kWriteWaitMax);
                lane.words.pop_front();
            }
            break;
        }
        maybe_drain(cycle, l);

        unsigned backlog = 0;
        if (lane.phase == Phase::kRun || lane.phase == Phase::kStop) {
            const uint32_t accepted = std::min(lane.accepted, lane.accepted_cap);
            backlog = unsigned(std::min<long>(std::max<long>(long(accepted) - long(lane.popped), 0), 65535));
        }
        lane.backlog_history.push_back(backlog);
        while (lane.backlog_history.size() > 4) lane.backlog_history.pop_front();
    }
}

void Model::finish(long cycle, bool expect_idle_fifos) {
    for (unsigned l = 0; l < kLanes; ++l) {
        Lane& lane = lanes_[l];
        if (lane.capture_done.active && !lane.capture_done.optional)
            error(cycle, "lane %u: capture done pulse still due at the end", l);
        if (lane.drained.active && !lane.drained.optional) error(cycle, "lane %u: drained pulse still due at the end", l);
        if (lane.release.active && !lane.release.optional) error(cycle, "lane %u: release pulse still due at the end", l);
        for (const auto& word : lane.words)
            if (!word.optional) error(cycle, "lane %u: word %u never written", l, word.first);
        if (!expect_idle_fifos) continue;
        ++checks;
        if (lane.phase == Phase::kRun && lane.rd_en && !lane.paused && !lane.bnd_valid && lane.rd_seq != lane.wr_top)
            error(cycle, "lane %u: reader stopped at %u with samples stored up to %u", l, lane.rd_seq, lane.wr_top);
        ++checks;
        if (!lane.fifo.empty()) error(cycle, "lane %u: %zu samples left in the prefetch fifo", l, lane.fifo.size());
    }
    if (!tim_due_.empty()) error(cycle, "popped samples not delivered at the end");
}

}  // namespace tkd_cap
