// Top-level tests of traces cut by clearing the trace ring's ENABLE
#include <algorithm>
#include <map>

#include "kp_top_tests.h"
#include "kp_trace_ring.h"

namespace kp {

namespace {

constexpr uint32_t kSlot = 32;
constexpr int kPre = 16;

uint32_t trace_register(uint32_t reg) { return KP_RING_ADDR(KP_RING_TRACE, reg); }

void run_to(Harness& h, int64_t edge) {
    while (h.model.index() - 1 < edge)
        h.cycle();
}

uint32_t head(Harness& h) { return h.read(trace_register(KP_RING_HEAD)) & 0xFFFFFF; }

void expect_head(Harness& h, uint32_t want, const char* when) {
    const uint32_t seen = head(h);
    h.bench.check(seen == want, "%s: trace ring HEAD 0x%03x, expected 0x%03x", when, seen, want);
}

void expect_drop_disabled(Harness& h, uint32_t want, const char* when) {
    const uint32_t seen = h.read(trace_register(KP_RING_DROP_DISABLED));
    h.bench.check(seen == want, "%s: trace ring DROP_DISABLED %u, expected %u", when, seen, want);
}

void expect_trace_bursts(Harness& h, uint64_t want, const char* when) {
    h.bench.check(h.axi.bursts(1) == want, "%s: %llu trace bursts on the bus, expected %llu", when,
                  (unsigned long long)h.axi.bursts(1), (unsigned long long)want);
}

// A pulse on the channel; the result is its trigger sample
int64_t pulse_trigger(Harness& h, int channel) {
    const uint64_t before = h.model.channel(channel).triggers;
    h.lanes[channel].add_pulse(make_pulse(double(h.model.index()) + 100, 1500, false));
    for (int i = 0; i < 1000 && h.model.channel(channel).triggers == before; i++)
        h.cycle();
    h.bench.check(h.model.channel(channel).triggers == before + 1, "no trigger on channel %d", channel);
    return h.model.index() - 2;
}

// A trace of length samples from a pulse on channel 0; the result is the edge its capture ends
int64_t capture(Harness& h, TraceRing& trace, int length) {
    trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(length, kPre), "WAVE_SHAPE");
    return pulse_trigger(h, 0) - kPre + length + kWaveCaptureEnd;
}

// An edge by which a trace of length samples is flushed and answered, with the bus always ready
int64_t flushed(int64_t capture_end, int length, int flush_timeout) {
    const int beats = 2 + 2 * ((length + 15) / 16);
    return capture_end + 2 * beats + 2 + flush_timeout + 200;
}

// Lines of the trace ring written on the bus since a cycle, as ring offsets
std::vector<uint32_t> lines_since(const Harness& h, const TraceRing& trace, uint64_t cycle) {
    std::vector<uint32_t> lines;
    for (const auto& line : h.axi.written_at)
        if (line.first >= trace.ring_base && line.first < trace.ring_base + trace.ring_size && line.second >= cycle)
            lines.push_back(uint32_t(line.first - trace.ring_base));
    return lines;
}

// Channel 0 selected, the host paused, and a first trace of 80 samples in slots 0x000 to 0x0BF
void first_trace(Harness& h, TraceRing& trace, int flush_timeout) {
    capture_setup(h, trace, 0x0001, 4096, true, uint32_t(flush_timeout));
    h.axi.b_delay_max = 8;
    trace.consume = false;
    h.consume = false;
    expect_head(h, 0, "ring started");

    const int64_t end = capture(h, trace, 80);
    run_to(h, flushed(end, 80, flush_timeout));
    expect_head(h, 0x0C0, "first trace flushed");
    expect_trace_bursts(h, 1, "first trace flushed");
}

// The ring after the cut is written again from rewrite, one trace of length samples, and the host then reads the
// first trace and that one whole
void rewrite_and_read(Harness& h, TraceRing& trace, uint32_t rewrite, uint64_t bursts_before, uint32_t cut_sequence,
                      int flush_timeout) {
    const uint64_t enable_cycle = h.bench.cycle();
    h.expect_write(trace_register(KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "trace ring enable again");
    expect_head(h, rewrite, "ENABLE set again");

    constexpr int kLength = 51;
    const int64_t end = capture(h, trace, kLength);
    run_to(h, flushed(end, kLength, flush_timeout));
    const uint32_t size = kSlot * KP_TRACE_SLOTS(kLength);
    expect_head(h, rewrite + size, "trace after the re-enable flushed");
    expect_trace_bursts(h, bursts_before + 2, "trace after the re-enable flushed");
    const std::vector<uint32_t> lines = lines_since(h, trace, enable_cycle);
    const uint32_t low = lines.empty() ? 0 : *std::min_element(lines.begin(), lines.end());
    const uint32_t high = lines.empty() ? 0 : *std::max_element(lines.begin(), lines.end()) + 16;
    h.bench.check(lines.size() == size / 16 && low == rewrite && high == rewrite + size,
                  "after the re-enable %zu lines written from 0x%03x to 0x%03x, expected 0x%03x to 0x%03x",
                  lines.size(), low, high, rewrite, rewrite + size);

    trace.consume = true;
    h.consume = true;
    capture_finish(h, trace, TraceCheckOptions{false, true});
    const TraceRingCounters r = trace.counters();
    h.bench.check(r.written == 2 && r.drop_full == 0 && r.drop_error == 0,
                  "trace ring WRITTEN %u, DROP_FULL %u, DROP_ERROR %u, expected 2, 0 and 0", r.written, r.drop_full,
                  r.drop_error);
    h.bench.check(trace.traces.size() == 2, "host read %zu traces, expected the first and the last",
                  trace.traces.size());
    if (trace.traces.size() != 2) return;
    const HostTrace& first = trace.traces[0];
    const HostTrace& last = trace.traces[1];
    h.bench.check(first.offset == 0 && KP_TRACE_SEQUENCE(first.header.data()) == 0 &&
                      KP_TRACE_LENGTH(first.header.data()) == 80,
                  "first trace read at 0x%03x with SEQUENCE %u and LENGTH %u, expected 0x000, 0 and 80", first.offset,
                  KP_TRACE_SEQUENCE(first.header.data()), KP_TRACE_LENGTH(first.header.data()));
    h.bench.check(last.offset == rewrite && KP_TRACE_SEQUENCE(last.header.data()) == cut_sequence + 1 &&
                      KP_TRACE_LENGTH(last.header.data()) == uint32_t(kLength),
                  "last trace read at 0x%03x with SEQUENCE %u and LENGTH %u, expected 0x%03x, %u and %d", last.offset,
                  KP_TRACE_SEQUENCE(last.header.data()), KP_TRACE_LENGTH(last.header.data()), rewrite,
                  cut_sequence + 1, kLength);
}

// An 80-sample trace fills slots 0x000 to 0x0BF. A 51-sample trace follows from 0x0C0: its first two slots close
// the 256-byte block and go out, and its last three wait for the flush when ENABLE is cleared. The next trace must
// be written from 0x0C0 again.
void trace_cut_rewrite(Harness& h) {
    constexpr int kFlush = 600;
    TraceRing trace(h);
    first_trace(h, trace, kFlush);

    // Second trace, one block out and three slots staged
    const int64_t cut_end = capture(h, trace, 51);
    run_to(h, cut_end + 100);
    expect_trace_bursts(h, 2, "first block of the second trace");
    h.bench.check(h.axi.outstanding() == 0, "a burst still in flight before the disable");
    expect_head(h, 0x0C0, "first block of the second trace answered");
    const uint32_t status = h.read(trace_register(KP_RING_STATUS));
    expect_corner(h, !(status & KP_RING_STATUS_IDLE) && KP_RING_STATUS_INFLIGHT(status) == 0,
                  "slots of the second trace staged with no trace burst in flight");

    // Cut
    h.expect_write(trace_register(KP_RING_CTRL), 0, false, "trace ring disable");
    h.run(20);
    expect_drop_disabled(h, 1, "second trace cut");
    expect_head(h, 0x0C0, "second trace cut");
    h.run(280);
    expect_trace_bursts(h, 2, "ring disabled");
    expect_drop_disabled(h, 1, "ring disabled");
    h.bench.check(h.read(trace_register(KP_RING_STATUS)) & KP_RING_STATUS_IDLE, "trace ring not idle once disabled");

    rewrite_and_read(h, trace, 0x0C0, 2, 1, kFlush);
    expect_drop_disabled(h, 1, "end of the run");
}

// A 32-sample trace from 0x0C0 sends its first block and leaves its last slot staged, complete. A 256-sample trace
// then starts at 0x120, and ENABLE is cleared while its first slots are staged and before they can close the block.
// Both are cut, and the next trace must be written from 0x0C0 again.
void trace_cut_open(Harness& h) {
    constexpr int kFlush = 1500;
    constexpr int kDisableAfterEnd = 16;
    TraceRing trace(h);
    first_trace(h, trace, kFlush);

    // Edges from a write's start to its completion, with nothing else on APB
    const int64_t probe = h.model.index() - 1;
    const ApbAccess probe_write = h.write(trace_register(KP_RING_IRQ_THRESHOLD), 0);
    const int64_t write_latency = probe_write.index - probe;

    // Complete trace, first block out
    const int64_t complete_end = capture(h, trace, 32);
    run_to(h, complete_end + 100);
    expect_trace_bursts(h, 2, "first block of the complete trace");
    h.bench.check(h.axi.outstanding() == 0, "a burst still in flight before the open trace");
    expect_head(h, 0x0C0, "first block of the complete trace answered");

    // Open trace, cut a few beats after its header can be taken
    const int64_t open_end = capture(h, trace, 256);
    run_to(h, open_end + kDisableAfterEnd - write_latency);
    const ApbAccess off = h.write(trace_register(KP_RING_CTRL), 0);
    h.bench.check(!off.slverr, "trace ring disable refused");
    expect_corner(h, off.index == open_end + kDisableAfterEnd, "ENABLE cleared while the open trace streams");
    expect_trace_bursts(h, 2, "open trace cut");
    expect_head(h, 0x0C0, "open trace cut");
    h.run(300);
    expect_trace_bursts(h, 2, "ring disabled");
    expect_drop_disabled(h, 2, "both traces cut");
    expect_head(h, 0x0C0, "ring disabled");

    rewrite_and_read(h, trace, 0x0C0, 2, 2, kFlush);
    expect_drop_disabled(h, 2, "end of the run");
}

// Poisson pulses on eight selected channels with AXI back-pressure, traces of seven shapes, and ENABLE of the trace
// ring cleared and set again at random: at once, once a trace burst is in flight, or once slots are staged with
// none in flight. Every trace the host reads is checked, and every capture is read once or counted once.
void trace_ring_toggle(Harness& h) {
    constexpr int64_t kCycles = 125000;
    constexpr int kShapes[][2] = {{1, 0}, {17, 4}, {51, 16}, {80, 16}, {200, 32}, {333, 64}, {700, 64}};
    TraceRing trace(h);
    capture_setup(h, trace, 0x00FF, 65536, true, 200);
    h.axi.max_run = 60;
    h.axi.b_delay_max = 80;
    std::mt19937_64 random(named_seed("trace toggle", h.seed));
    const int64_t first = h.model.index() + 200;
    for (int c = 0; c < 8; c++)
        h.lanes[c].poisson(1.0 / 2600, first, first + kCycles, 0.4, 300, 3000);

    // Disabled edges, from the clearing write to the setting one
    std::vector<std::pair<int64_t, int64_t>> disabled;
    int in_flight = 0, staged = 0, idle = 0, enabled_in_flight = 0;
    int64_t next_shape = first, next_toggle = first + 500;
    while (h.model.index() < first + kCycles) {
        if (h.model.index() >= next_shape) {
            const auto& shape = kShapes[random() % 7];
            trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(shape[0], shape[1]), "WAVE_SHAPE");
            next_shape = h.model.index() + 2000 + int64_t(random() % 4000);
        }
        if (h.model.index() < next_toggle) {
            h.cycle();
            continue;
        }

        const int wanted = int(random() % 3);
        uint32_t status = h.read(trace_register(KP_RING_STATUS));
        auto found = [&]() {
            const bool bursts = KP_RING_STATUS_INFLIGHT(status) != 0;
            return wanted == 0 || (wanted == 1 && bursts) ||
                   (wanted == 2 && !bursts && !(status & KP_RING_STATUS_IDLE));
        };
        for (int i = 0; i < 500 && !found(); i++)
            status = h.read(trace_register(KP_RING_STATUS));
        if (KP_RING_STATUS_INFLIGHT(status) != 0)
            in_flight++;
        else if (!(status & KP_RING_STATUS_IDLE))
            staged++;
        else
            idle++;

        const ApbAccess off = h.write(trace_register(KP_RING_CTRL), 0);
        h.run(random() % 4 == 0 ? 0 : random() % 800);
        enabled_in_flight += KP_RING_STATUS_INFLIGHT(h.read(trace_register(KP_RING_STATUS))) != 0;
        const ApbAccess on = h.write(trace_register(KP_RING_CTRL), KP_RING_CTRL_ENABLE);
        h.bench.check(!off.slverr && !on.slverr, "trace ring ENABLE write refused");
        disabled.push_back({off.index, on.index});
        next_toggle = h.model.index() + 300 + int64_t(random() % 2500);
    }
    capture_finish(h, trace, TraceCheckOptions{false, true});

    // Each capture read once, or missing with ENABLE clear at some edge between its capture's end and the last beat
    // of the next trace read, by which its fate was settled. Traces enter the ring in the order their captures end.
    const TraceRingCounters r = trace.counters();
    std::map<uint64_t, const HostTrace*> read_as;
    for (const HostTrace& t : trace.traces) {
        const WaveDecision* d = trace.wave.find(int(KP_TRACE_CHANNEL(t.header.data())),
                                                int64_t(KP_TRACE_TIMESTAMP(t.header.data())));
        if (d == nullptr) continue;
        h.bench.check(read_as.count(d->number) == 0, "trace SEQUENCE %u read twice", d->sequence);
        read_as[d->number] = &t;
    }
    std::vector<const WaveDecision*> order;
    for (const WaveDecision& d : trace.wave.decisions())
        if (d.taken) order.push_back(&d);
    std::sort(order.begin(), order.end(), [](const WaveDecision* a, const WaveDecision* b) {
        return a->capture_end() != b->capture_end() ? a->capture_end() < b->capture_end() : a->number < b->number;
    });
    uint64_t missing = 0, unexplained = 0;
    int64_t settled = kNever;
    for (auto d = order.rbegin(); d != order.rend(); ++d) {
        const auto seen = read_as.find((*d)->number);
        if (seen != read_as.end()) {
            settled = seen->second->freed_by;
            continue;
        }
        missing++;
        const int64_t from = (*d)->capture_end() + 4;
        bool explained = false;
        for (const auto& span : disabled)
            explained |= std::max(span.first, from) <= std::min(span.second - 1, settled);
        if (!explained && unexplained++ < 10)
            std::printf("  trace SEQUENCE %u of channel %d t %lld missing with ENABLE set from %lld to %lld\n",
                        (*d)->sequence, (*d)->trigger.channel, (long long)(*d)->trigger.t, (long long)from,
                        (long long)settled);
    }
    h.bench.check(unexplained == 0, "%llu traces missing at the host while ENABLE was set",
                  (unsigned long long)unexplained);
    h.bench.check(missing == r.drop_disabled && r.drop_full == 0 && r.drop_error == 0,
                  "%llu traces missing at the host; DROP_DISABLED %u, DROP_FULL %u, DROP_ERROR %u",
                  (unsigned long long)missing, r.drop_disabled, r.drop_full, r.drop_error);

    std::printf("%zu toggles (%d with trace bursts in flight, %d with slots staged, %d idle, %d set again with bursts "
                "in flight); %llu traces taken, %zu read, %u dropped while disabled\n",
                disabled.size(), in_flight, staged, idle, enabled_in_flight, (unsigned long long)trace.wave.taken(),
                trace.traces.size(), r.drop_disabled);
    expect_corner(h, trace.wave.taken() >= 200, "at least 200 traces taken");
    expect_corner(h, in_flight >= 10 && staged >= 10, "ten disables with trace bursts in flight and ten with slots staged");
    expect_corner(h, r.drop_disabled >= 10, "ten traces dropped while disabled");
    expect_corner(h, enabled_in_flight >= 5, "five re-enables with trace bursts from before still in flight");
}

const TopTestEntry kTests[] = {
    {"trace_cut_rewrite", trace_cut_rewrite, 100000},
    {"trace_cut_open", trace_cut_open, 100000},
    {"trace_ring_toggle", trace_ring_toggle, 400000},
};

}  // namespace

}  // namespace kp
