// Top-level tests of waveform capture (use case 5)
#include <cmath>
#include <map>

#include "kp_top_tests.h"
#include "kp_trace_ring.h"

namespace kp {

void capture_setup(Harness& h, TraceRing& trace, uint32_t selected, uint32_t trace_ring_bytes, bool trace_enable,
                   uint32_t trace_flush) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup setup = standard_channel(h.lanes[c].offset());
        if ((selected >> c) & 1) setup.word[0] |= KP_CH_CTRL_CAPTURE;
        h.configure_channel(c, setup);
    }
    h.commit();
    h.load_bank(1, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(32768);
    trace.start(trace_ring_bytes, trace_enable, trace_flush);
    h.set_run(true);
}

void capture_finish(Harness& h, TraceRing& trace, const TraceCheckOptions& options, const CheckOptions& records) {
    h.drain();
    trace.drain();
    trace.check(options);
    h.check_records(records);
    h.check_counters(records);
}

namespace {

constexpr bool kWaveBuilt = TB_ENABLE_WAVE;

// Traces of the given length, and whether any held an invalid or an over-range sample
struct TraceCensus {
    std::map<int, int> by_length;
    std::map<int, int> by_pre;
    int invalid = 0;
    int overrange = 0;
};

TraceCensus census(const TraceRing& trace) {
    TraceCensus result;
    for (const HostTrace& t : trace.traces) {
        result.by_length[int(KP_TRACE_LENGTH(t.header.data()))]++;
        result.by_pre[int(KP_TRACE_PRE(t.header.data()))]++;
        bool invalid = false, overrange = false;
        for (uint16_t s : t.samples) {
            invalid |= !(s & 0x8000);
            overrange |= (s & 0xC000) == 0xC000;
        }
        result.invalid += invalid;
        result.overrange += overrange;
    }
    return result;
}

// Poisson pulses on every channel, lane faults, and the shape and prescales changed while engines are
// busy. With back-pressure the last beat of a trace reaches the bus long after the DMA master took it, so
// the design settles many candidates; with the bus always ready and a flush after one cycle few are left.
void capture_poisson_run(Harness& h, bool backpressure) {
    TraceRing trace(h);
    capture_setup(h, trace, 0xFFFF, 65536, true, backpressure ? 64 : 1);
    h.axi.max_run = backpressure ? 200 : 0;
    h.axi.b_delay_max = backpressure ? 80 : 4;
    const int prescale[kNumChannels] = {0, 1, 2, 3, 4, 5, 7, 8, 1, 2, 3, 16, 0, 6, 2, 1};
    for (int c = 0; c < kNumChannels; c++)
        trace.write(KP_WAVE_PRESCALE(c), uint32_t(prescale[c]), "WAVE_PRESCALE");

    const int shapes[6][2] = {{1, 0}, {64, 0}, {1000, 64}, {1024, 64}, {100, 64}, {1024, 0}};
    const int64_t phase = 20000;
    for (int p = 0; p < 6; p++) {
        trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(shapes[p][0], shapes[p][1]), "WAVE_SHAPE");
        const int64_t first = h.model.index() + 50;
        for (int c = 0; c < kNumChannels; c++) {
            h.lanes[c].poisson(1.0 / 500, first, first + phase, 0.4, 300, 3000);

            // Short gaps and over-range runs on some lanes, inside traces now and then
            if (c % 3 == 0)
                for (int64_t at = first + 700 + 97 * c; at < first + phase; at += 2300)
                    h.lanes[c].add_fault(Fault{Fault::kValidGap, at, at + 1 + (at % 5), 0, 0, 0, 0});
            if (c % 4 == 1)
                for (int64_t at = first + 1100 + 61 * c; at < first + phase; at += 3100)
                    h.lanes[c].add_fault(Fault{Fault::kOverrange, at, at + 3, 0, 0, 0, 0});
        }
        h.run(uint64_t(phase / 2));

        // A prescale written mid-phase restarts that channel's count
        trace.write(KP_WAVE_PRESCALE(p), uint32_t(prescale[p] + 1), "WAVE_PRESCALE");
        h.run(uint64_t(phase / 2 + 50));
    }
    capture_finish(h, trace);

    TraceCensus seen = census(trace);
    for (int length : {1, 64, 1000, 1024})
        expect_corner(h, seen.by_length[length] > 0, "a trace of each length");
    expect_corner(h, seen.by_pre[0] > 0 && seen.by_pre[64] > 0, "traces with 0 and 64 pre-trigger samples");
    expect_corner(h, seen.invalid > 0 && seen.overrange > 0, "traces holding invalid and over-range samples");
    expect_corner(h, trace.wave.skipped() > 0, "candidates skipped with both engines busy");
    expect_corner(h, trace.wave.passed_over() > 0, "triggers passed over by the prescale");
    if (!backpressure)
        expect_corner(h, trace.wave.uncertain() * 10 < trace.wave.decisions().size(),
                      "nine in ten candidates decided by the model alone");
}

void capture_poisson(Harness& h) { capture_poisson_run(h, true); }
void capture_poisson_ready(Harness& h) { capture_poisson_run(h, false); }

// Sparse single pulses on four channels: trace ring disabled, then full, then stopped by an error
void capture_ring_cases(Harness& h) {
    TraceRing trace(h);
    capture_setup(h, trace, 0x000F, 1024, false);
    trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(64, 8), "WAVE_SHAPE");
    auto pulses = [&](int count) {
        const double base = double(h.model.index()) + 300;
        for (int i = 0; i < count; i++)
            h.lanes[i % 4].add_pulse(make_pulse(base + 1500.0 * i, 1500, i & 1));
        h.run(uint64_t(1500 * count + 1500));
    };

    // Disabled: every trace dropped there, CAPTURED still set, nothing on the bus for the trace ring
    pulses(6);
    TraceRingCounters r = trace.counters();
    expect_corner(h, r.drop_disabled == 6, "six traces offered to a disabled trace ring");
    h.bench.check(h.axi.bursts(1) == 0, "%llu trace bursts from a disabled ring", (unsigned long long)h.axi.bursts(1));

    // Full: a 1 KiB ring the host does not read holds six traces of five slots
    trace.consume = false;
    h.expect_write(KP_RING_ADDR(KP_RING_TRACE, KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "trace ring enable");
    pulses(9);
    r = trace.counters();
    std::printf("full ring: written %u, dropped full %u\n", r.written, r.drop_full);
    h.bench.check(r.written == 6, "trace ring WRITTEN %u with room for six traces, expected 6", r.written);
    expect_corner(h, r.drop_full == 3, "three traces dropped at a full trace ring");
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_RING_DROP, "RING_DROP interrupt status clear");
    trace.consume = true;
    h.run(2000);

    // Error: the next trace burst answers SLVERR; the ring stops and its traces are error drops
    h.axi.inject[{1, h.axi.bursts(1)}] = kSlverr;
    pulses(3);
    const uint32_t status = h.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_STATUS));
    h.bench.check(status & KP_RING_STATUS_STOPPED, "trace ring not stopped by SLVERR");
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_TRC_ERROR, "TRC_ERROR interrupt status clear");
    r = trace.counters();
    expect_corner(h, r.drop_error >= 1, "a trace dropped by an error response");

    // Recovery: SIZE again, which clears head and tail, then enable and capture two more
    trace.start(4096);
    pulses(2);
    h.run(3000);
    capture_finish(h, trace, TraceCheckOptions{false, true});
    expect_corner(h, h.axi.error_responses() == 1, "one error response on the trace ring");
}

// Reset while an engine captures, then while a trace drains; the first access after reset, then a clean run
void capture_reset(Harness& h) {
    TraceRing trace(h);
    for (int round = 0; round < 2; round++) {
        capture_setup(h, trace, 0x0001, 16384);
        h.axi.max_run = round ? 30 : 0;
        trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(1024, 64), "WAVE_SHAPE");
        const double start = double(h.model.index()) + 300;
        h.lanes[0].add_pulse(make_pulse(start, 1500, true));

        // Mid-capture at t + 500; mid-drain once some beats of the trace are on the bus and not all
        const int64_t t = int64_t(start) + 2;
        const int64_t capture_end = t - 64 + 1024 + kWaveCaptureEnd;
        if (round == 0) {
            while (h.model.index() < t + 500)
                h.cycle();
            expect_corner(h, (h.read(KP_WAVE_STATUS) & 3) != 0, "reset while an engine captures");
        } else {
            const uint64_t bus_start = h.bench.cycle() + uint64_t(capture_end - h.model.index());
            auto beats = [&]() {
                int written = 0;
                for (const auto& line : h.axi.written_at)
                    written += line.first >= trace.ring_base && line.second >= bus_start;
                return written;
            };
            while (beats() < 20 && h.model.index() < capture_end + 3000)
                h.cycle();
            expect_corner(h, beats() >= 20 && beats() < 130, "reset while a trace drains");
        }
        h.reset(6);

        // The first access after reset completes normally and sees reset values
        auto first = h.post(KP_WAVE_SHAPE, 0, false);
        h.cycle();
        h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
        while (!first->done)
            h.cycle();
        h.bench.check(!first->slverr && first->rdata == 0x00100100u, "WAVE_SHAPE after reset 0x%08x",
                      first->rdata);
        h.bench.check(h.read(KP_WAVE_TAKEN) == 0 && h.read(KP_WAVE_SKIPPED) == 0 && h.read(KP_WAVE_SEQUENCE) == 0 &&
                          h.read(KP_WAVE_STATUS) == 0 && h.read(KP_WAVE_PRESCALE(0)) == 0,
                      "capture registers not at their reset values");
        h.bench.check(h.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_HEAD)) == 0, "trace ring HEAD not cleared by reset");
    }

    // Clean run after the resets: sequence from 0 and every sample
    h.received.clear();
    capture_setup(h, trace, 0x00FF, 16384);
    h.axi.max_run = 100;
    trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(200, 32), "WAVE_SHAPE");
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < 8; c++)
        h.lanes[c].poisson(1.0 / 2000, first, first + 20000, 0.4, 300, 3000);
    h.run(20500);
    capture_finish(h, trace);
    expect_corner(h, trace.checked >= 20, "traces after the reset");
}

// Requests that meet: three candidates at one edge, a prescale write at t + 11 and shape writes at t + 11
// and at the decision edge t + 12
void capture_meets(Harness& h) {
    TraceRing trace(h);
    capture_setup(h, trace, 0x108E, 16384);
    quiet_lanes(h);
    trace.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(64, 8), "WAVE_SHAPE");
    trace.write(KP_WAVE_PRESCALE(1), 3, "WAVE_PRESCALE");

    // No host polling while writes are timed, so that no other access waits in front of them
    h.consume = false;
    trace.consume = false;
    const int64_t probe = h.model.index() - 1;
    trace.write(KP_WAVE_PRESCALE(5), 0, "WAVE_PRESCALE");
    const int64_t write_latency = h.model.index() - 1 - probe;

    // Next trigger of a channel, then a write timed to complete at its edge t + offset
    auto pulse_and_write = [&](int channel, uint32_t address, uint32_t data, int offset) {
        const uint64_t before = h.model.channel(channel).triggers;
        h.lanes[channel].add_pulse(make_pulse(double(h.model.index()) + 200, 1500, true));
        while (h.model.channel(channel).triggers == before)
            h.cycle();
        const int64_t t = h.model.index() - 2;
        while (h.model.index() - 1 < t + offset - write_latency)
            h.cycle();
        const ApbAccess a = h.write(address, data);
        trace.wave.write(address, data, a.index);
        h.bench.check(!a.slverr, "timed write 0x%05x refused", address);
        h.run(1500);
        return a.index - t;
    };

    // Channels 3, 7 and 12 trigger at one edge with both engines free: 3 and 7 are taken, 12 is skipped
    const double at = double(h.model.index()) + 300;
    for (int c : {3, 7, 12})
        h.lanes[c].add_pulse(make_pulse(at, 1400, false));
    h.run(2000);

    // Channel 1 with prescale 3: the first pulse is a candidate, the second is passed over because its
    // t + 11 meets a prescale write, which leaves the count at 0 for the third
    h.lanes[1].add_pulse(make_pulse(double(h.model.index()) + 200, 1500, false));
    h.run(1500);
    const int64_t prescale_offset = pulse_and_write(1, KP_WAVE_PRESCALE(1), 3, kWaveCountEdge);
    h.lanes[1].add_pulse(make_pulse(double(h.model.index()) + 200, 1500, false));
    h.run(1500);

    // Shape writes at t + 11 (the decision takes the new shape) and at t + 12 (it keeps the old one)
    const int64_t new_shape_offset =
        pulse_and_write(2, KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(100, 20), kWaveDecisionEdge - 1);
    const int64_t old_shape_offset =
        pulse_and_write(2, KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(48, 0), kWaveDecisionEdge);

    h.consume = true;
    trace.consume = true;
    h.run(1000);
    capture_finish(h, trace);

    int largest_group = 0, skipped_in_group = 0;
    for (const WaveDecision& d : trace.wave.decisions()) {
        int group = 0, skipped = 0;
        for (const WaveDecision& other : trace.wave.decisions())
            if (other.edge == d.edge) {
                group++;
                skipped += !other.taken;
            }
        if (group > largest_group) {
            largest_group = group;
            skipped_in_group = skipped;
        }
    }
    std::printf("write latency %lld, writes at t + %lld, t + %lld and t + %lld, %d candidates at one edge\n",
                (long long)write_latency, (long long)prescale_offset, (long long)new_shape_offset,
                (long long)old_shape_offset, largest_group);
    expect_corner(h, largest_group == 3 && skipped_in_group == 1, "three candidates at one edge, one skipped");
    expect_corner(h, prescale_offset == kWaveCountEdge, "a prescale write completing at t + 11");
    expect_corner(h, new_shape_offset == kWaveDecisionEdge - 1 && old_shape_offset == kWaveDecisionEdge,
                  "shape writes completing at t + 11 and t + 12");
    expect_corner(h, trace.wave.passed_over() == 1, "one trigger passed over by the prescale");
}

// Minimal build: no engines, CAPTURED 0, capture space refused and nothing on the trace ring
void capture_minimal(Harness& h) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup setup = standard_channel(h.lanes[c].offset());
        setup.word[0] |= KP_CH_CTRL_CAPTURE;
        h.configure_channel(c, setup);
    }
    h.commit();
    h.load_bank(1, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(16384);
    h.expect_write(KP_RING_ADDR(KP_RING_TRACE, KP_RING_BASE_HI), 0x20, false, "trace ring base");
    h.expect_write(KP_RING_ADDR(KP_RING_TRACE, KP_RING_SIZE), 16384, false, "trace ring size");
    h.expect_write(KP_RING_ADDR(KP_RING_TRACE, KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "trace ring enable");
    for (uint32_t address : {KP_WAVE_SHAPE, KP_WAVE_STATUS, KP_WAVE_SEQUENCE, KP_WAVE_TAKEN, KP_WAVE_SKIPPED,
                             KP_WAVE_PRESCALE(0), KP_WAVE_PRESCALE(15), 0x030FCu, 0x03100u, 0x03FFCu}) {
        bool slverr = false;
        h.read(address, &slverr);
        h.bench.check(slverr, "capture read 0x%05x answered on the minimal build", address);
        const ApbAccess w = h.write(address, KP_WAVE_SHAPE_WORD(64, 8));
        h.bench.check(w.slverr, "capture write 0x%05x accepted on the minimal build", address);
    }
    h.set_run(true);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 1000, first, first + 20000, 0.4, 300, 3000);
    h.run(20500);
    h.drain();
    h.check_records(CheckOptions{});
    h.check_counters(CheckOptions{});
    for (const auto& record : h.received)
        h.bench.check(KP_REC_CAPTURED(record.data()) == 0, "CAPTURED set on the minimal build");
    h.bench.check(h.axi.bursts(1) == 0, "trace bursts on the minimal build");
    h.bench.check(h.read(KP_RING_ADDR(KP_RING_TRACE, KP_RING_WRITTEN)) == 0, "traces written on the minimal build");
    h.bench.check(!kWaveBuilt, "capture_minimal runs on the minimal build only");
    expect_corner(h, h.received.size() > 100, "records with CAPTURE set on every channel");
}

const TopTestEntry kTests[] = {
    {"capture_poisson", capture_poisson, 1500000},
    {"capture_poisson_ready", capture_poisson_ready, 1500000},
    {"capture_ring_cases", capture_ring_cases, 600000},
    {"capture_reset", capture_reset, 600000},
    {"capture_minimal", capture_minimal, 300000},
    {"capture_meets", capture_meets, 300000},
};

}  // namespace

}  // namespace kp
