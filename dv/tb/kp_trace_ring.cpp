// Host side of the trace ring, and the checks of captured traces against the port samples
#include "kp_trace_ring.h"

#include <algorithm>
#include <map>
#include <string>

namespace kp {

TraceRing::TraceRing(Harness& h) : h_(h) {
    std::shared_ptr<bool> alive = alive_;
    h.after_edge.push_back([this, alive]() {
        if (*alive) edge();
    });
}

TraceRing::~TraceRing() {
    *alive_ = false;
    h_.model.captured_bit = nullptr;
}

// A reset restarts the sample index, the triggers and the model
void TraceRing::restart() {
    for (auto& samples : history_)
        samples.clear();
    std::fill(std::begin(seen_triggers_), std::end(seen_triggers_), 0);
    wave.reset();
    traces.clear();
    slots_.clear();
    head_read_.reset();
    tail_write_.reset();
    ring_size = 0;
    tail_ = 0;
    previous_time_ = 0;
}

void TraceRing::edge() {
    const int64_t n = h_.model.index() - 1;
    if (n == 0) restart();
    cycle_offset_ = int64_t(h_.bench.cycle()) - n;
    for (int c = 0; c < kNumChannels; c++) {
        const LaneSample& lane = h_.lane_sample(c);
        history_[c].push_back(
            uint16_t((lane.valid ? 0x8000 : 0) | (lane.overrange ? 0x4000 : 0) | (uint16_t(lane.x) & 0x3FFF)));

        // A trigger at edge n is of sample n - 1, with the channel's set in effect
        const ChannelModel& channel = h_.model.channel(c);
        if (channel.triggers != seen_triggers_[c]) {
            seen_triggers_[c] = channel.triggers;
            wave.trigger(WaveTrigger{c, n - 1, previous_time_, channel.config.capture});
        }
    }
    previous_time_ = h_.model.time();
    if (consume && ring_size != 0) poll();
}

uint16_t TraceRing::sample(int channel, int64_t index) const {
    if (index < 0) return 0;
    return index < int64_t(history_[channel].size()) ? history_[channel][size_t(index)] : 0xFFFF;
}

// Host: read HEAD, take the slots from the tail up to it, then write TAIL
void TraceRing::poll() {
    if (tail_write_ && tail_write_->done) {
        h_.bench.check(!tail_write_->slverr || tail_write_->aborted, "trace ring TAIL write refused");
        tail_write_.reset();
    }
    if (head_read_ && head_read_->done) {
        const bool aborted = head_read_->aborted;
        const uint32_t head = head_read_->rdata & 0xFFFFFF;
        head_read_.reset();
        if (aborted) return;
        h_.bench.check(head < ring_size && head % 32 == 0, "trace ring HEAD 0x%x outside the ring", head);
        if (head >= ring_size || head == tail_) return;
        take_slots(head);
        tail_write_ = h_.post(KP_RING_ADDR(KP_RING_TRACE, KP_RING_TAIL), head, true);
        return;
    }
    if (!head_read_ && !tail_write_ && h_.bench.cycle() >= next_poll_) {
        head_read_ = h_.post(KP_RING_ADDR(KP_RING_TRACE, KP_RING_HEAD), 0, false);
        next_poll_ = h_.bench.cycle() + uint64_t(poll_period);
    }
}

void TraceRing::take_slots(uint32_t head) {
    for (uint32_t offset = tail_; offset != head; offset = (offset + 32) % ring_size) {
        std::array<uint32_t, 8> slot;
        for (int i = 0; i < 8; i++)
            slot[size_t(i)] = h_.axi.read32(ring_base + offset + 4u * uint32_t(i));
        slots_.emplace_back(offset, slot);
    }
    tail_ = head;
    parse();
}

// Whole traces off the front of the slots read so far
void TraceRing::parse() {
    while (!slots_.empty()) {
        const auto& header = slots_.front().second;
        const uint32_t length = KP_TRACE_LENGTH(header.data());
        if (length == 0 || length > KP_WAVE_MAX_LENGTH) {
            h_.bench.check(false, "trace header at 0x%x with LENGTH %u; host lost the trace framing",
                           slots_.front().first, length);
            slots_.clear();
            return;
        }
        const size_t need = KP_TRACE_SLOTS(length);
        if (slots_.size() < need) return;

        HostTrace trace;
        trace.header = header;
        trace.offset = slots_.front().first;
        for (size_t s = 1; s < need; s++)
            for (int w = 0; w < 8; w++) {
                const uint32_t word = slots_[s].second[size_t(w)];
                for (int half = 0; half < 2; half++) {
                    const uint16_t value = uint16_t(word >> (16 * half));
                    if (trace.samples.size() < length)
                        trace.samples.push_back(value);
                    else
                        trace.padding_clear &= value == 0;
                }
            }

        // The bus wrote the last beat at some cycle; the engine was surely free after it
        const uint32_t last_slot = (trace.offset + 32u * uint32_t(need - 1)) % ring_size;
        const auto written = h_.axi.written_at.find(ring_base + last_slot + 16);
        if (written != h_.axi.written_at.end()) trace.freed_by = int64_t(written->second) - cycle_offset_ + 1;
        traces.push_back(trace);
        slots_.erase(slots_.begin(), slots_.begin() + long(need));
    }
}

void TraceRing::start(uint32_t size_bytes, bool enable, uint32_t flush_timeout) {
    const auto ring = [](uint32_t reg) { return KP_RING_ADDR(KP_RING_TRACE, reg); };
    h_.expect_write(ring(KP_RING_BASE_LO), uint32_t(ring_base), false, "trace ring base");
    h_.expect_write(ring(KP_RING_BASE_HI), uint32_t(ring_base >> 32), false, "trace ring base");
    h_.expect_write(ring(KP_RING_SIZE), size_bytes, false, "trace ring size");
    h_.expect_write(ring(KP_RING_FLUSH_TIMEOUT), flush_timeout, false, "trace ring flush timeout");
    if (enable) h_.expect_write(ring(KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "trace ring enable");
    ring_size = size_bytes;
    tail_ = 0;
    slots_.clear();
}

bool TraceRing::write(uint32_t address, uint32_t data, const char* what) {
    const ApbAccess a = h_.write(address, data);
    const bool accepts = wave.write(address, data, a.index);
    h_.bench.check(a.slverr != accepts, "%s: write 0x%05x <- 0x%08x %s, model %s", what, address, data,
                   a.slverr ? "refused" : "accepted", accepts ? "accepts" : "refuses");
    return accepts;
}

void TraceRing::drain(uint64_t limit) {
    const uint64_t start = h_.bench.cycle();
    while (h_.bench.cycle() - start < limit) {
        const bool engines_idle = (h_.read(KP_WAVE_STATUS) & 3) == 0;
        const uint32_t status = h_.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_STATUS));
        if (engines_idle && (status & KP_RING_STATUS_IDLE) && !h_.axi.busy()) break;
        h_.run(200);
    }
    h_.bench.check(h_.bench.cycle() - start < limit, "capture engines or trace ring not idle after %llu cycles",
                   (unsigned long long)limit);
    if (consume && ring_size != 0) {
        next_poll_ = 0;
        for (int i = 0; i < 100 && (head_read_ || tail_write_ || next_poll_ <= h_.bench.cycle()); i++)
            h_.run(10);
    }
}

TraceRingCounters TraceRing::counters() {
    TraceRingCounters r;
    r.written = h_.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_WRITTEN));
    r.drop_full = h_.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_DROP_FULL));
    r.drop_error = h_.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_DROP_ERROR));
    r.drop_disabled = h_.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_DROP_DISABLED));
    return r;
}

void TraceRing::check(const TraceCheckOptions& options) {
    // What the design showed of each candidate: its record's CAPTURED bit, else its trace
    std::map<std::pair<int, uint64_t>, int> shown;
    for (const HostTrace& trace : traces)
        shown[{int(KP_TRACE_CHANNEL(trace.header.data())), KP_TRACE_TIMESTAMP(trace.header.data())}] = 1;
    for (const auto& record : h_.received)
        shown[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] =
            int(KP_REC_CAPTURED(record.data()));
    std::map<std::pair<int, uint64_t>, int64_t> freed;
    for (const HostTrace& trace : traces)
        freed[{int(KP_TRACE_CHANNEL(trace.header.data())), KP_TRACE_TIMESTAMP(trace.header.data())}] = trace.freed_by;

    std::vector<std::string> errors;
    wave.resolve(
        [&](const WaveTrigger& t) {
            const auto found = shown.find({t.channel, t.timestamp});
            return found == shown.end() ? -1 : found->second;
        },
        [&](const WaveTrigger& t) {
            const auto found = freed.find({t.channel, t.timestamp});
            return found == freed.end() ? kNever : found->second;
        },
        errors);
    for (const std::string& e : errors)
        h_.bench.check(false, "%s", e.c_str());
    const WaveModel* model = &wave;
    h_.model.captured_bit = [model](const Event& event) {
        const WaveDecision* d = model->find(event.channel, event.t);
        return d != nullptr && d->taken;
    };

    // Every trace against its decision and the port samples, in the order captures end
    int64_t last_end = INT64_MIN;
    uint32_t last_sequence = 0;
    int reported = 0;
    for (const HostTrace& trace : traces) {
        const uint32_t* w = trace.header.data();
        const int channel = int(KP_TRACE_CHANNEL(w));
        const int64_t t = int64_t(KP_TRACE_TIMESTAMP(w));
        const WaveDecision* d = wave.find(channel, t);
        const bool reserved_clear = (w[1] >> 20) == 0 && (w[2] & 0xFF80F000u) == 0 && (w[3] >> 16) == 0 &&
                                    w[4] == 0 && w[5] == 0 && w[6] == 0 && w[7] == 0;
        h_.bench.check(reserved_clear && trace.padding_clear, "trace at 0x%x: reserved or padding bits set",
                       trace.offset);
        if (d == nullptr || !d->taken) {
            h_.bench.check(false, "trace of channel %d t %lld taken by no decision of the model", channel, (long long)t);
            continue;
        }
        h_.bench.check(KP_TRACE_SEQUENCE(w) == d->sequence, "trace of channel %d t %lld: SEQUENCE %u, model %u",
                       channel, (long long)t, KP_TRACE_SEQUENCE(w), d->sequence);
        h_.bench.check(int(KP_TRACE_LENGTH(w)) == d->shape.length && int(KP_TRACE_PRE(w)) == d->shape.pre,
                       "trace of channel %d t %lld: LENGTH %u PRE %u, model %d %d", channel, (long long)t,
                       KP_TRACE_LENGTH(w), KP_TRACE_PRE(w), d->shape.length, d->shape.pre);
        const int64_t end = d->capture_end();
        h_.bench.check(end > last_end || (end == last_end && d->sequence > last_sequence),
                       "trace of channel %d t %lld out of capture-end order", channel, (long long)t);
        last_end = end;
        last_sequence = d->sequence;

        int differ = 0;
        for (size_t k = 0; k < trace.samples.size() && int(k) < d->shape.length; k++) {
            const int64_t index = t - d->shape.pre + int64_t(k);
            const uint16_t want = sample(channel, index);
            if (trace.samples[k] == want) continue;
            if (differ++ == 0 && reported++ < 10)
                std::printf("  trace of channel %d t %lld sample %zu (index %lld): expected 0x%04x, seen 0x%04x\n",
                            channel, (long long)t, k, (long long)index, want, trace.samples[k]);
        }
        h_.bench.check(differ == 0, "trace of channel %d t %lld: %d samples differ", channel, (long long)t, differ);
        checked++;
    }

    // Counters
    const uint32_t taken = h_.read(KP_WAVE_TAKEN);
    const uint32_t skipped = h_.read(KP_WAVE_SKIPPED);
    const uint32_t sequence = h_.read(KP_WAVE_SEQUENCE) & 0xFFFF;
    const uint32_t busy = h_.read(KP_WAVE_STATUS) & 3;
    h_.bench.check(taken == wave.taken(), "WAVE_TAKEN %u, model %llu", taken, (unsigned long long)wave.taken());
    h_.bench.check(skipped == wave.skipped(), "WAVE_SKIPPED %u, model %llu", skipped,
                   (unsigned long long)wave.skipped());
    h_.bench.check(sequence == (wave.taken() & 0xFFFF), "WAVE_SEQUENCE %u, model %llu", sequence,
                   (unsigned long long)(wave.taken() & 0xFFFF));
    h_.bench.check(busy == 0, "WAVE_STATUS busy 0x%x after the drain", busy);
    const TraceRingCounters r = counters();
    if (options.count_drops)
        h_.bench.check(r.total() == wave.taken(), "trace ring written %u + full %u + error %u + disabled %u, taken %llu",
                       r.written, r.drop_full, r.drop_error, r.drop_disabled, (unsigned long long)wave.taken());
    if (consume && ring_size != 0 && options.count_drops)
        h_.bench.check(r.written == traces.size(), "trace ring WRITTEN %u, host read %zu traces", r.written,
                       traces.size());
    if (options.all_written)
        h_.bench.check(traces.size() == wave.taken(), "%zu traces read for %llu taken", traces.size(),
                       (unsigned long long)wave.taken());
    std::printf("capture: %zu candidates, %llu taken, %llu skipped, %llu settled by the design, %llu passed over by "
                "the prescale, %llu traces checked\n",
                wave.decisions().size(), (unsigned long long)wave.taken(), (unsigned long long)wave.skipped(),
                (unsigned long long)wave.uncertain(), (unsigned long long)wave.passed_over(),
                (unsigned long long)checked);
}

}  // namespace kp
