// Top-level tests of the histograms, the rate counters and coincidence
#include <algorithm>
#include <functional>
#include <memory>

#include "kp_count_host.h"

using namespace kp;

namespace {

// Histograms

void poisson_pulses(Harness& h, int64_t cycles, double rate = 1.0 / 500) {
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(rate, first, first + cycles, 0.4, 300, 3000);
}

// A Poisson run, then one snapshot read back bin by bin
void hist_poisson(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 40000);
    h.run(40500);
    h.drain();
    const uint64_t first_after = host.snapshot();

    // Every bin of the spectra on the minimal build; on the full build, where reads are slower,
    // every bin of the map and every eighth of the spectra besides the bins records can reach
    host.read_frozen(kFullBuild ? 8 : 1, 1);
    finish_checks(h);
    host.check();
    expect_corner(h, first_after == h.model.events().size() && first_after > 500, "every record in the snapshot");
    expect_corner(h, host.counted() > 300, "records counted by class");
}

// Use case 4's histogram part: the boundary banks swap mid-run and every record is searched with
// exactly one complete bank, the split being the sequence number PSD_SWAP_SEQUENCE gives
void hist_boundary_swap(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 30000);
    h.run(12000);
    host.load_boundaries(1, true);
    host.load_boundaries(0);
    const uint64_t swap = host.swap_boundaries();
    h.bench.check(!(h.read(KP_PSD_STATUS) & KP_PSD_STATUS_ACTIVE), "boundary bank 0 not active after the swap");
    h.run(18500);
    h.drain();
    const uint64_t last = host.snapshot();
    host.read_frozen(-1, 1);
    finish_checks(h);
    host.check();
    expect_corner(h, swap > 100 && last > swap + 100, "records searched with each boundary bank");
}

// Snapshots while sixteen channels close together, so records retire back to back at the full
// rate; the records of every burst are split between the two banks by HIST_SNAP_SEQUENCE and none
// is lost or counted twice
void hist_snapshot_rate(Harness& h) {
    HistHost host(h);
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);
    host.set_shifts();
    host.clear_both();
    h.start_ring(16384);
    h.set_run(true);

    // Bursts of sixteen noise-free pulses, the snapshot landing a few cycles later each round. The
    // bins are read once the model has every record of the burst.
    std::vector<uint64_t> splits;
    const int rounds = 24;
    for (int round = 0; round < rounds; round++) {
        const int64_t at = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(at), 900 + 150 * (c % 5), c & 1));
        while (h.model.index() < at + 200 + 5 * round)
            h.cycle();
        splits.push_back(host.snapshot());
        h.run(150);
        host.read_frozen(0, 0);
        h.run(300);
    }
    h.drain();
    splits.push_back(host.snapshot());
    host.read_frozen(16, 16);
    finish_checks(h);
    host.check();

    // A split inside a burst
    bool inside = false;
    for (uint64_t split : splits)
        inside |= split % kNumChannels != 0;
    expect_corner(h, inside, "a snapshot between two records of one burst");
    expect_corner(h, h.model.events().size() == size_t(rounds * kNumChannels), "sixteen records in every burst");
}

// CLEAR: refusals and CLEARING while it runs, HIST_CLEARED at w + 2048, every bin 0 after it.
// Window reads are issued back to back through the clear and each is judged by its own edge.
void hist_clear(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 8000);
    h.run(8500);
    h.drain();
    host.snapshot();

    h.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS");
    h.expect_write(KP_IRQ_ENABLE, KP_IRQ_HIST_CLEARED, false, "IRQ_ENABLE");
    const ApbAccess clear = h.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
    h.bench.check(!clear.slverr, "CLEAR refused");
    const int64_t w = clear.index;
    const uint32_t probe = KP_HIST_SPECTRUM(3, 0, 100);
    int refused_reads = 0, accepted_reads = 0, wrong = 0, clearing_seen = 0;
    bool snapshot_tried = false, clear_tried = false;
    int64_t irq_first = -1;
    while (h.model.index() < w + 2100) {
        auto access = h.post(probe, 0, false);
        while (!access->done) {
            h.cycle();
            if (irq_first < 0 && h.bench.dut->irq) irq_first = h.model.index() - 1;
        }
        const bool in_clear = access->index >= w + 1 && access->index <= w + 2050;
        if (access->slverr != in_clear || (access->slverr && access->rdata != 0)) wrong++;
        (access->slverr ? refused_reads : accepted_reads)++;

        // One SNAPSHOT and one CLEAR attempt while the clear runs, both refused
        if (!snapshot_tried && access->index > w + 500) {
            const ApbAccess a = h.write(KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT);
            h.bench.check(a.slverr || a.index > w + 2048, "SNAPSHOT at edge %lld during the clear accepted",
                          (long long)a.index);
            snapshot_tried = true;
        }
        if (!clear_tried && access->index > w + 1000) {
            const ApbAccess a = h.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
            h.bench.check(a.slverr || a.index > w + 2048, "CLEAR at edge %lld during the clear accepted",
                          (long long)a.index);
            clear_tried = true;
        }
        if (access->index > w + 1200 && access->index < w + 1300)
            clearing_seen += (h.read(KP_HIST_STATUS) & KP_HIST_STATUS_CLEARING) != 0;
    }
    h.bench.check(wrong == 0, "%d window reads against the refusal window [w+1, w+2050]", wrong);
    h.bench.check(clearing_seen > 0, "HIST_STATUS.CLEARING not seen during the clear");
    h.bench.check(!(h.read(KP_HIST_STATUS) & KP_HIST_STATUS_CLEARING), "CLEARING still set after the clear");

    // The irq output rises one edge after the status bit is set at w + 2048
    h.bench.check(irq_first >= w + 2048 && irq_first <= w + 2049, "irq for HIST_CLEARED first seen at w + %lld",
                  (long long)(irq_first - w));
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_HIST_CLEARED, "HIST_CLEARED not set");
    h.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS clear");
    h.run(2);
    h.bench.check(!h.bench.dut->irq, "irq high after HIST_CLEARED was cleared");

    // The frozen bank reads 0 where it held counts and at every seventh bin
    host.log_clear();
    host.read_frozen(7, 7);
    finish_checks(h);
    host.check();
    std::printf("clear: %d window reads refused, %d answered\n", refused_reads, accepted_reads);
    expect_corner(h, refused_reads > 100 && accepted_reads > 5, "reads on both sides of the clear");
}


// Reset while a clear runs: a window read in the first cycle after reset returns bank 1, the
// frozen bank, and every bin of it is either 0 or its count from before; the registers are reset
void hist_reset_clear(Harness& h) {
    HistHost host(h);
    hist_start(h, host);

    // Records in bank 1, which a snapshot then freezes, so that bank 1 is frozen before and after reset
    poisson_pulses(h, 8000);
    h.run(8500);
    h.drain();
    h.bench.check((h.read(KP_HIST_STATUS) & KP_HIST_STATUS_LIVE) == 1, "bank 1 not live before the snapshot");
    host.snapshot();
    finish_checks(h);

    // The bins the records reached and every sixteenth bin, before and after
    const std::vector<uint8_t> spectrum_mask = host.spectrum_mask(16);
    const std::vector<uint8_t> map_mask = host.map_mask(16);
    const std::vector<uint32_t> before = host.read_marked(KP_HIST_SPECTRUM(0, 0, 0), spectrum_mask, "spectrum");
    const std::vector<uint32_t> map_before = host.read_marked(KP_HIST_MAP(0, 0), map_mask, "map");

    const ApbAccess clear = h.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
    h.bench.check(!clear.slverr, "CLEAR refused");
    h.run(700);
    h.reset(6);

    // First cycle after reset: a bin that held a count
    size_t probe = 0;
    for (size_t i = 0; i < before.size(); i++)
        if (before[i] != 0) {
            probe = i;
            break;
        }
    auto first = h.post(KP_HIST_SPECTRUM(0, 0, 0) + uint32_t(4 * probe), 0, false);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
    while (!first->done)
        h.cycle();
    h.bench.check(!first->slverr && (first->rdata == 0 || first->rdata == before[probe]),
                  "window read right after reset: 0x%08x, count before %u", first->rdata, before[probe]);

    // Partly cleared, never anything else
    const std::vector<uint32_t> after = host.read_marked(KP_HIST_SPECTRUM(0, 0, 0), spectrum_mask, "spectrum");
    size_t cleared = 0, kept = 0, wrong = 0;
    for (size_t i = 0; i < after.size(); i++) {
        if (before[i] == 0) {
            wrong += after[i] != 0;
            continue;
        }
        cleared += after[i] == 0;
        kept += after[i] == before[i];
        wrong += after[i] != 0 && after[i] != before[i];
    }
    const std::vector<uint32_t> map_after = host.read_marked(KP_HIST_MAP(0, 0), map_mask, "map");
    for (size_t i = 0; i < map_after.size(); i++)
        wrong += map_after[i] != 0 && map_after[i] != map_before[i];
    h.bench.check(wrong == 0, "%zu bins neither 0 nor their count after a reset in mid-clear", wrong);
    std::printf("reset in mid-clear: %zu counted bins cleared, %zu kept\n", cleared, kept);
    expect_corner(h, cleared + kept > 50, "bins with counts in the frozen bank");

    // Registers back at their reset values, HIST_CLEARED never set
    h.bench.check(h.read(KP_HIST_STATUS) == 0, "HIST_STATUS after reset");
    h.bench.check(h.read(KP_HIST_SNAP_SEQUENCE) == 0, "HIST_SNAP_SEQUENCE after reset");
    h.bench.check(h.read(KP_HIST_SHIFT(4)) == 0, "HIST_SHIFT after reset");
    if (TB_ENABLE_PSD_MAP) {
        h.bench.check(h.read(KP_PSD_STATUS) == 0, "PSD_STATUS after reset");
        h.bench.check(h.read(KP_PSD_SWAP_SEQUENCE) == 0, "PSD_SWAP_SEQUENCE after reset");
        h.bench.check(h.read(KP_PSD_BOUNDARY(1, 40)) == 0, "boundary after reset");
    }
    h.run(2200);
    h.bench.check(!(h.read(KP_IRQ_STATUS) & KP_IRQ_HIST_CLEARED), "HIST_CLEARED set by a clear that reset stopped");
}

// The minimal build refuses the map part of the window and the boundary region, and keeps the
// spectra and the histogram control page
void hist_minimal_refused(Harness& h) {
    h.reset();
    for (uint32_t address : {KP_HIST_MAP(0, 0), KP_HIST_MAP(255, 127), KP_HIST_MAP(100, 3)}) {
        bool slverr = false;
        const uint32_t value = h.read(address, &slverr);
        h.bench.check(slverr && value == 0, "map read 0x%05x: 0x%08x%s", address, value, slverr ? "" : " accepted");
    }
    for (uint32_t address : {KP_PSD_BOUNDARY(0, 0), KP_PSD_BOUNDARY(1, 126), KP_PSD_CTRL, KP_PSD_STATUS,
                             KP_PSD_SWAP_SEQUENCE, 0x0C4FCu}) {
        bool slverr = false;
        h.read(address, &slverr);
        const ApbAccess w = h.write(address, 1);
        h.bench.check(slverr && w.slverr, "boundary region 0x%05x answered without PSLVERR", address);
    }
    bool slverr = false;
    h.read(KP_HIST_SPECTRUM(15, 2, 2047), &slverr);
    h.bench.check(!slverr, "last spectrum bin refused on the minimal build");
    h.expect_write(KP_HIST_SHIFT(3), 7, false, "HIST_SHIFT");
    h.bench.check(h.read(KP_HIST_SHIFT(3)) == 7, "HIST_SHIFT does not read back");
    h.expect_write(KP_HIST_CTRL, 3, true, "HIST_CTRL command 3");
    h.expect_write(KP_HIST_SPECTRUM(0, 0, 0), 1, true, "window write");
    h.bench.check(!kFullBuild, "hist_minimal_refused runs on the minimal build only");
}

// Rates

// Every counter against the model over a Poisson run with PPS edges 20,000 cycles apart
void rate_counters(Harness& h) {
    h.reset();
    RateHost host(h);
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 400, first, first + 60000, 0.4, 300, 3000);
    host.read();
    for (int i = 0; i < 4; i++) {
        const int64_t edge = first + 1000 + 20000 * i;
        pps_pulse(h, edge);
        host.read_after(edge);
    }
    run_until(h, first + 60500);
    finish_checks(h);
    host.latch_and_check();
    expect_corner(h, host.intervals_checked() == 5, "five latched sets read");
}

// Bursts of sixteen noise-free pulses closing together, so that sixteen records retire back to
// back, from about 300 cycles after the pulses on the minimal build. The PPS edge comes one cycle
// later against its burst each round, sweeping the latch across the burst and the cycles around it.
std::vector<int64_t> pps_sweep(Harness& h, RateHost& host, int rounds, int64_t offset) {
    std::vector<int64_t> edges;
    for (int round = 0; round < rounds; round++) {
        const int64_t at = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(at), 900 + 120 * (c % 6), (c + round) & 1));
        const int64_t edge = at + offset + round;
        pps_pulse(h, edge);
        edges.push_back(edge);
        host.read_after(edge);
        h.run(300);
    }
    return edges;
}

// Latch splits that fall inside a burst of sixteen records
int splits_inside_bursts(const RateHost& host) {
    int inside = 0;
    for (const LatchedSet& set : host.sets())
        inside += set.sequence % kNumChannels != 0;
    return inside;
}

// PPS at every phase of a burst of retires
void rate_pps_retire(Harness& h) {
    h.reset();
    RateHost host(h);
    quiet_lanes(h);
    start(h, 16384);
    pps_sweep(h, host, 48, 290);
    finish_checks(h);
    host.count_ring_drops_from_host();
    host.check(rob_drop_total(h));
    std::printf("%d latches split a burst\n", splits_inside_bursts(host));
    expect_corner(h, splits_inside_bursts(host) >= 10, "latches inside bursts of retires");
    expect_corner(h, host.intervals_checked() == 48, "every latched set read");
}

// PPS at every phase of a burst of ring drops, with the record ring full at every latch: a 1 KiB
// ring the host leaves alone holds 31 records, and every later record is dropped as full at its
// handover
void rate_pps_ring_full(Harness& h) {
    h.reset();
    RateHost host(h);
    quiet_lanes(h);
    h.consume = false;
    start(h, 1024);
    int full_at_latch = 0;
    const int rounds = 40;
    for (int round = 0; round < rounds; round++) {
        const int64_t at = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(at), 900 + 120 * (c % 6), (c + round) & 1));
        const int64_t edge = at + 290 + round;
        pps_pulse(h, edge);
        while (h.model.index() < edge + 2)
            h.cycle();

        // Full at the latch when head and tail stand one record apart just after it. The latch of
        // round 1 comes before that round's records retire, so the ring fills in round 2.
        const uint32_t head = h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_HEAD));
        const uint32_t tail = h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_TAIL));
        const bool full = (h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS)) & KP_RING_STATUS_FULL) != 0;
        full_at_latch += round >= 2 && head == 1024 - 32 && tail == 0 && full;
        host.read();
        h.run(300);
    }
    h.consume = true;
    h.drain();
    h.check_records(CheckOptions{false, false});
    h.check_counters(CheckOptions{false, false});
    host.latch_and_check();
    std::printf("%d latches with the ring full, %d split a burst, %llu ring drops\n", full_at_latch,
                splits_inside_bursts(host), (unsigned long long)host.ring_drops_seen());
    expect_corner(h, full_at_latch == rounds - 2, "record ring full at every latch from round 2");
    expect_corner(h, splits_inside_bursts(host) >= 8, "latches inside bursts of ring drops");
}

// PPS edges three edges apart, the closest the specification allows, and a third right after
void rate_back_to_back(Harness& h) {
    h.reset();
    RateHost host(h);
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 400, first, first + 12000, 0.4, 300, 3000);
    for (int round = 0; round < 3; round++) {
        const int64_t edge = first + 2000 + 4000 * round;
        pps_pulse(h, edge, 2);
        pps_pulse(h, edge + 3, 2);
        if (round == 2) pps_pulse(h, edge + 6, 2);
        host.read_after(edge + 6);
    }
    run_until(h, first + 12500);
    finish_checks(h);
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    host.read_after(edge);
    host.check(rob_drop_total(h));

    bool three = false;
    for (const LatchedSet& set : host.sets())
        three |= set.counts.elapsed == 3;
    expect_corner(h, host.model().latches().size() == 8, "eight latches from eight PPS edges");
    expect_corner(h, three, "a latched interval of three edges");
    h.bench.check(host.sets().back().latches == 8, "RATE_LATCHES %u after eight PPS edges",
                  host.sets().back().latches);
}

// Reset in mid-interval loses it; an access in the first cycle after reset reads 0, and the first
// interval after reset counts from edge 0 with indices -3 to -1 dead
void rate_reset(Harness& h) {
    h.reset();
    RateHost host(h);
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 400, first, first + 8000, 0.4, 300, 3000);
    pps_pulse(h, first + 3000);
    host.read_after(first + 3000);
    run_until(h, first + 6000);
    host.check(~0ull);

    h.reset(6);
    host.restart();
    auto access = h.post(KP_RATE_LATCHES, 0, false);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
    while (!access->done)
        h.cycle();
    h.bench.check(access->rdata == 0 && !access->slverr, "RATE_LATCHES right after reset 0x%08x%s", access->rdata,
                  access->slverr ? " with PSLVERR" : "");
    host.read();

    // A PPS edge early in the set-up, then a checked run
    pps_pulse(h, 600);
    host.read_after(600);
    h.received.clear();
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    const int64_t again = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 400, again, again + 8000, 0.4, 300, 3000);
    pps_pulse(h, again + 4000);
    host.read_after(again + 4000);
    run_until(h, again + 8500);
    finish_checks(h);
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    host.read_after(edge);
    host.check(rob_drop_total(h));
    expect_corner(h, !host.model().latches().empty() && host.model().latches()[0].edge == 602,
                  "a first latch at edge 602 after reset");
}

// The neutron rate alarm at, just below and just above its threshold: each window gets a number
// of neutron-like pulses on channel 2, and the model says how many became neutron records
void rate_alarm(Harness& h) {
    constexpr uint32_t kThreshold = 4;
    constexpr uint32_t kWindow = 60000;
    h.reset();
    start(h, 16384);
    quiet_lanes(h);
    h.expect_write(KP_IRQ_ENABLE, KP_IRQ_ALARM, false, "IRQ_ENABLE");
    h.expect_write(KP_RATE_ALARM_THRESHOLD, kThreshold, false, "ALARM_THRESHOLD");

    bool below = false, at = false, above = false;
    for (int pulses : {3, 4, 5, 2, 6}) {
        const ApbAccess start_window = h.write(KP_RATE_ALARM_WINDOW, kWindow);
        h.bench.check(!start_window.slverr, "ALARM_WINDOW refused");
        const size_t before = h.model.events().size();
        int fired_after = -1;
        for (int p = 0; p < pulses; p++) {
            h.lanes[2].add_pulse(make_pulse(double(h.model.index() + 100), 1500, true));
            h.run(900);
            const bool alarm = h.read(KP_RATE_ALARM_STATUS) & KP_RATE_ALARM;
            if (alarm && fired_after < 0) fired_after = p + 1;

            // Cleared at once, so that a second firing in the window would show
            if (alarm) {
                h.expect_write(KP_RATE_ALARM_STATUS, KP_RATE_ALARM, false, "ALARM_STATUS clear");
                h.bench.check(h.bench.dut->irq, "irq low with ALARM set and enabled");
                h.expect_write(KP_IRQ_STATUS, KP_IRQ_ALARM, false, "IRQ_STATUS clear");
                if (fired_after != p + 1) h.bench.check(false, "alarm fired twice in one window");
            }
        }
        h.bench.check(start_window.index + int64_t(kWindow) > h.model.index(), "pulses ran past the window");

        // Neutron records of this window in the model, in order
        const std::vector<Event> events = h.model.events();
        int neutrons = 0, reached = -1;
        for (size_t i = before; i < events.size(); i++)
            if (events[i].cls == kNeutron && !events[i].veto && ++neutrons == int(kThreshold)) reached = int(i - before) + 1;
        h.bench.check(fired_after == reached, "window of %d pulses, %d neutron records: alarm after pulse %d, model %d",
                      pulses, neutrons, fired_after, reached);
        below |= neutrons == int(kThreshold) - 1;
        at |= neutrons == int(kThreshold);
        above |= neutrons == int(kThreshold) + 1;
    }
    h.expect_write(KP_RATE_ALARM_WINDOW, 0, false, "ALARM_WINDOW off");
    h.lanes[2].add_pulse(make_pulse(double(h.model.index() + 100), 1500, true));
    h.run(900);
    h.bench.check(!(h.read(KP_RATE_ALARM_STATUS) & KP_RATE_ALARM), "alarm fired with ALARM_WINDOW 0");
    finish_checks(h);
    expect_corner(h, below && at && above, "windows just below, at and just above the threshold");
}

// Coincidence

void coinc_reset(Harness& h, int window) {
    h.build.coinc = true;
    h.build.coinc_window = window;
    h.model.build = h.build;
    h.reset();
    quiet_lanes(h);
}

// Pairs of channels triggering W and W + 1 samples apart, either way round, against the model;
// the pulses are noise-free and alike, so triggers lie exactly as far apart as the pulses
void coinc_pairs(Harness& h, int window) {
    coinc_reset(h, window);
    start(h, 16384);
    h.expect_write(KP_COINC_WINDOW, uint32_t(window), false, "COINC_WINDOW");
    const int spacing[] = {window, window + 1, -window, -(window + 1), 0, window - 1};
    double at = double(h.model.index()) + 400;
    for (int k = 0; k < 6; k++) {
        for (int pair = 0; pair < 8; pair++) {
            const int a = 2 * pair, b = 2 * pair + 1;
            const double start_b = at + spacing[(k + pair) % 6] + 0.25 * pair;
            h.lanes[a].add_pulse(make_pulse(at + 0.25 * pair, 1200, pair & 1));
            h.lanes[b].add_pulse(make_pulse(start_b, 1200, pair & 1));
        }
        at += 700 + 2 * window;
    }
    run_until(h, int64_t(at) + 1000);
    finish_checks(h);

    int exact = 0, beyond = 0;
    for (const Event& event : h.model.events())
        for (const Event& other : h.model.events()) {
            if (other.channel != (event.channel ^ 1)) continue;
            exact += std::llabs(other.t - event.t) == window;
            beyond += std::llabs(other.t - event.t) == window + 1;
        }
    expect_corner(h, exact >= 8 && beyond >= 8, "triggers exactly W and W + 1 apart, both ways");
}

void coinc_window(Harness& h) { coinc_pairs(h, 20); }

void coinc_window_255(Harness& h) { coinc_pairs(h, 255); }

// Sixteen non-paddle channels in one cycle give MULT 16 on every event
void coinc_all_channels(Harness& h) {
    coinc_reset(h, 4);
    start(h, 16384);
    h.expect_write(KP_COINC_WINDOW, 4, false, "COINC_WINDOW");
    for (int round = 0; round < 3; round++) {
        const double at = double(h.model.index()) + 400;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(at, 1000 + 50 * c, (c + round) & 1));
        h.run(900);
    }
    finish_checks(h);
    int sixteen = 0;
    for (const Event& event : h.model.events())
        sixteen += event.mult == 16;
    expect_corner(h, sixteen == 3 * kNumChannels, "MULT 16 on every event");
}

// A paddle on channel 15 vetoes the events around its triggers: VETO in the records, vetoed events
// out of the class spectra and the class counts and counted in VETOED
void coinc_paddle(Harness& h) {
    coinc_reset(h, 30);
    HistHost hist(h);
    start_with(h, [](int c, ChannelSetup& s) {
        if (c == 15) s.word[0] |= KP_CH_CTRL_PADDLE;
    });
    hist.set_shifts();
    hist.clear_both();
    h.expect_write(KP_COINC_WINDOW, 30, false, "COINC_WINDOW");
    for (int round = 0; round < 12; round++) {
        const double at = double(h.model.index()) + 400;
        for (int c = 0; c < 15; c++)
            if ((c + round) % 3 == 0) h.lanes[c].add_pulse(make_pulse(at + 3 * c, 1100 + 40 * c, (c + round) & 1));
        if (round % 2 == 0) h.lanes[15].add_muon(at + 10 + 2 * round);
        h.run(900);
    }
    finish_checks(h);
    hist.snapshot();
    hist.read_frozen(8, 8);
    hist.check();
    check_reason_counts(h);

    int vetoed = 0, clean = 0;
    for (const Event& event : h.model.events()) {
        vetoed += event.veto && event.channel != 15;
        clean += !event.veto;
    }
    expect_corner(h, vetoed >= 20 && clean >= 20, "vetoed and clean events");
}

// The minimal build: MULT 0 and no veto with a paddle channel, and the coincidence page refused
void coinc_minimal(Harness& h) {
    h.reset();
    start_with(h, [](int c, ChannelSetup& s) {
        if (c == 15) s.word[0] |= KP_CH_CTRL_PADDLE;
    });
    const ApbAccess write = h.write(KP_COINC_WINDOW, 30);
    bool slverr = false;
    h.read(KP_COINC_WINDOW, &slverr);
    h.bench.check(write.slverr && slverr, "coincidence page answered without PSLVERR on the minimal build");
    for (int round = 0; round < 4; round++) {
        const double at = double(h.model.index()) + 400;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(at + c, 1200, c & 1));
        h.run(900);
    }
    finish_checks(h);
    for (const auto& record : h.received)
        h.bench.check(KP_REC_MULT(record.data()) == 0 && !KP_REC_VETO(record.data()),
                      "channel %u: MULT %u VETO %u on the minimal build", KP_REC_CHANNEL(record.data()),
                      KP_REC_MULT(record.data()), KP_REC_VETO(record.data()));
    expect_corner(h, h.received.size() == size_t(4 * kNumChannels), "every event of a paddle round recorded");
}

const TopTestEntry kTests[] = {
    {"hist_poisson", hist_poisson, 900000},
    {"hist_boundary_swap", hist_boundary_swap, 600000},
    {"hist_snapshot_rate", hist_snapshot_rate, 1500000},
    {"hist_clear", hist_clear, 800000},
    {"hist_reset_clear", hist_reset_clear, 1200000},
    {"hist_minimal_refused", hist_minimal_refused, 50000},
    {"rate_counters", rate_counters, 600000},
    {"rate_pps_retire", rate_pps_retire, 800000},
    {"rate_pps_ring_full", rate_pps_ring_full, 800000},
    {"rate_back_to_back", rate_back_to_back, 400000},
    {"rate_reset", rate_reset, 400000},
    {"rate_alarm", rate_alarm, 400000},
    {"coinc_window", coinc_window, 300000},
    {"coinc_window_255", coinc_window_255, 300000},
    {"coinc_all_channels", coinc_all_channels, 300000},
    {"coinc_paddle", coinc_paddle, 800000},
    {"coinc_minimal", coinc_minimal, 300000},
};

}  // namespace

namespace kp {

// Reason and class counts of a whole run, latched by one PPS edge after it has drained; for runs
// with input faults, where every affected event must be counted by reason
std::array<uint32_t, 12> check_reason_counts(Harness& h) {
    const uint32_t before = h.read(KP_RATE_LATCHES);
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    while (h.model.index() < edge + 8)
        h.cycle();
    const LatchedSet set = read_latched(h);
    h.bench.check(set.latches == before + 1, "RATE_LATCHES %u after one PPS edge, %u before", set.latches, before);

    // The records since the previous latch; a run without one counts from reset
    const std::vector<Event> records = h.model.events();
    h.bench.check(before == 0, "reason counts need a run without an earlier PPS edge");
    h.bench.check(HistModel::unwrap(0, set.sequence) == records.size() % 65536, "RATE_SEQUENCE %u for %zu records",
                  set.sequence, records.size());
    RateSet want;
    rate_count_records(want, records, 0, records.size());
    std::array<uint32_t, 12> seen{};
    for (int r = 0; r < kNumReasons; r++) {
        seen[size_t(r)] = set.counts.reason[r];
        h.bench.check(set.counts.reason[r] == want.reason[r], "REASON_%d %u, model %u", r, set.counts.reason[r],
                      want.reason[r]);
        if (want.reason[r]) std::printf("REASON_%d: %u records\n", r, set.counts.reason[r]);
    }
    for (int c = 0; c < kNumChannels; c++) {
        for (int k = 0; k < 4; k++)
            h.bench.check(set.counts.cls[c][k] == want.cls[c][k], "channel %d class %d: %u, model %u", c, k,
                          set.counts.cls[c][k], want.cls[c][k]);
        h.bench.check(set.counts.vetoed[c] == want.vetoed[c], "channel %d VETOED %u, model %u", c,
                      set.counts.vetoed[c], want.vetoed[c]);
        h.bench.check(set.counts.recovered[c] == want.recovered[c], "channel %d RECOVERED %u, model %u", c,
                      set.counts.recovered[c], want.recovered[c]);
    }
    return seen;
}

}  // namespace kp
