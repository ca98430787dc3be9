// Top-level tests of kp_top; +test=NAME picks one, else the name of the build folder does
#include "kp_top_tests.h"

#include <cmath>

namespace kp {

Pulse make_pulse(double start, double amplitude, bool neutron) {
    Pulse p;
    p.start = start;
    p.amplitude = amplitude;
    p.neutron = neutron;
    p.shape = neutron ? neutron_shape() : gamma_shape();
    return p;
}

void add_tail_pairs(Harness& h, double base, bool alternate_neutron) {
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k < 4; k++) {
            const int step = 4 * c + k;
            const double at = base + 1000.0 * k + 61.0 * c;
            h.lanes[size_t(c)].add_pulse(make_pulse(at, 1500, false));
            h.lanes[size_t(c)].add_pulse(
                make_pulse(at + 13 + 186.0 * step / 63.0, 300 + 20 * step, alternate_neutron && step % 2));
        }
}

void set_recovery(ChannelSetup& setup, const RecoverySettings& settings) {
    const RecoveryFit fit = recovery_fit(settings.decay, settings.fit_log2);
    setup.word[16] = KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_CUT_BACK(settings.cut_back) |
                     KP_CH_RECOVER_FIT_LOG2(settings.fit_log2) | KP_CH_RECOVER_MIN(settings.recover_min);
    setup.word[17] = uint32_t(settings.margin_lsb);
    setup.word[18] = fit.fraction[0] | fit.fraction[1] << 16;
    setup.word[19] = fit.fraction[2] | fit.decay3 << 16;
    setup.word[20] = KP_CH_CHECK(settings.check_margin_lsb, fit.decay32);
}

void quiet_lanes(Harness& h) {
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c] = Lane(named_seed("quiet" + std::to_string(c), h.seed), h.lanes[c].offset(), 0.0);
}

void start(Harness& h, uint32_t ring_bytes) {
    h.reset();
    h.standard_setup(0);
    h.start_ring(ring_bytes);
    h.set_run(true);
}

// Standard set-up with changes per channel, then the run
void start_with(Harness& h, const std::function<void(int, ChannelSetup&)>& change, uint32_t ring_bytes,
                const ForestBank& forest) {
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup setup = standard_channel(h.lanes[c].offset());
        change(c, setup);
        h.configure_channel(c, setup);
    }
    h.commit();
    h.load_bank(1, forest);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(ring_bytes);
    h.set_run(true);
}

void finish_checks(Harness& h, const CheckOptions& options) {
    h.drain();
    h.check_records(options);
    h.check_counters(options);
}

// The model saw the corner the test is after
void expect_corner(Harness& h, bool reached, const char* corner) {
    h.bench.check(reached, "stimulus missed its corner: %s", corner);
}

// Records of one channel from the host ring
std::vector<Record> records_of(const Harness& h, int channel) {
    std::vector<Record> out;
    for (const auto& record : h.received)
        if (int(KP_REC_CHANNEL(record.data())) == channel) out.push_back(record);
    return out;
}

}  // namespace kp

using namespace kp;

namespace {

// Events of the model closing together, as the largest group size
size_t largest_close_group(const std::vector<Event>& events) {
    size_t best = 0;
    for (size_t i = 0; i < events.size();) {
        size_t j = i;
        while (j < events.size() && events[j].close == events[i].close)
            j++;
        best = std::max(best, j - i);
        i = j;
    }
    return best;
}

// Tests

void single_pulse(Harness& h) {
    start(h);
    const double base = double(h.model.index()) + 500;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(base + 600.0 * c, 1500, c & 1));
    h.run(600 * kNumChannels + 1000);
    finish_checks(h);
    for (int c = 0; c < kNumChannels; c++)
        expect_corner(h, h.model.channel(c).triggers == 1, "one trigger on every channel");
}

void poisson_run(Harness& h, uint64_t cycles, int max_run, uint32_t coinc_window = 0, bool recover = false) {
    if (recover) {
        h.reset();
        start_with(h, [](int, ChannelSetup& s) {
            s.word[11] = 40u << 16;
            set_recovery(s);
        });
    } else {
        start(h, 16384);
    }
    h.axi.max_run = max_run;
    if (coinc_window != 0)
        h.expect_write(KP_COINC_WINDOW, coinc_window, false, "coincidence window");
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 500, first, first + int64_t(cycles), 0.4, 300, 3000);
    h.run(cycles + 500);
    finish_checks(h);
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles, %llu triggers\n", latency, (unsigned long long)h.model.triggers());
    h.bench.check(latency <= 40, "CLASS_LATENCY_MAX %u above 40", latency);
    if (!recover) return;

    size_t recovered = 0;
    for (const Record& record : h.received)
        recovered += KP_REC_RECOVERED(record.data());
    std::printf("recovered %zu of %zu records (%.2f %%)\n", recovered, h.received.size(),
                100.0 * double(recovered) / double(std::max<size_t>(h.received.size(), 1)));
    expect_corner(h, recovered > 0, "recovered events");
}

void poisson(Harness& h) { poisson_run(h, 60000, 0); }

// On the full build the coincidence window is at its widest, which holds every
// record longest in the reorder buffer
void use_case_rate(Harness& h) { poisson_run(h, 2000000, 1000, kFullBuild ? KP_COINC_WINDOW_MAX : 0); }

// The same with a pile-up threshold of 40 LSB and recovery on every channel, for pulses whose slow decay is
// 40 samples
void use_case_rate_recover(Harness& h) {
    poisson_run(h, 2000000, 1000, kFullBuild ? KP_COINC_WINDOW_MAX : 0, true);
}

// Forest rate: Poisson pulses offered at 2 Mcps on each channel with a 100-sample long gate, so that
// the sixteen channels together trigger at 16 Mcps or more, for at least 100,000 events
void forest_rate(Harness& h) {
    constexpr int64_t kCycles = 2800000;
    h.reset();
    for (int c = 0; c < kNumChannels; c++)
        h.configure_channel(c, standard_channel(h.lanes[size_t(c)].offset(), 100));
    h.commit();
    h.load_bank(1, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(65536);
    h.set_run(true);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 250, first, first + kCycles, 0.4, 300, 3000);
    h.run(uint64_t(kCycles) + 500);
    finish_checks(h);

    const double rate = 500.0 * double(h.model.triggers()) / double(kCycles);
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("%llu triggers in %lld cycles: %.2f Mcps at 500 MHz, class latency max %u cycles\n",
                (unsigned long long)h.model.triggers(), (long long)kCycles, rate, latency);
    expect_corner(h, rate >= 16.0 && h.model.triggers() >= 100000, "16 Mcps for 100,000 events");
}

void axi_backpressure(Harness& h) {
    h.axi.b_delay_max = 300;
    poisson_run(h, 60000, 1000);
}

// Same pulse on several channels, without noise, so that their gates close in one cycle
void close_together(Harness& h, const std::vector<std::vector<int>>& groups, size_t want) {
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);
    h.start_ring(8192);
    h.set_run(true);
    for (int post_window : {0, 2}) {
        if (post_window) {
            for (int c = 0; c < kNumChannels; c++) {
                ChannelSetup s = standard_channel(h.lanes[c].offset());
                s.word[11] |= uint32_t(post_window) << 8;
                h.configure_channel(c, s);
            }
            h.commit();
            h.run(1000);
        }
        double at = double(h.model.index()) + 400;
        for (const auto& group : groups) {
            for (int c : group)
                h.lanes[c].add_pulse(make_pulse(at, 1200 + 100 * (c % 3), c & 1));
            at += 500;
        }
        h.run(500 * groups.size() + 800);
    }
    finish_checks(h);
    const size_t group = largest_close_group(h.model.events());
    expect_corner(h, group >= want, "gates closing in one cycle");

    // Burst bound with two tests on the longest path, plus the five cycles from the last gate to close
    const int closes = int(group);
    const uint32_t bound = uint32_t(5 + 8 + 2 * closes + 5 * ((2 * closes + 4) / 5));
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles, bound %u for %d closes together\n", latency, bound, closes);
    h.bench.check(latency <= bound, "CLASS_LATENCY_MAX %u above %u for %d closes", latency, bound, closes);
}

void close_two(Harness& h) { close_together(h, {{3, 9}, {0, 15}, {7, 8}, {1, 2}}, 2); }

void close_six(Harness& h) {
    close_together(h, {{0, 1, 2, 3, 4, 5}, {10, 11, 12, 13, 14, 15}, {0, 3, 6, 9, 12, 15}}, 6);
}

// Every channel at once, beyond the seven closes the use-case latency is given for
void close_all(Harness& h) {
    std::vector<int> all;
    for (int c = 0; c < kNumChannels; c++)
        all.push_back(c);
    close_together(h, {all, all}, kNumChannels);
}

// DR4: the second pulse of a pair either opens no gate or one that cannot overlap the first
void pulse_pairs(Harness& h) {
    start(h);
    const int spacing[kNumChannels] = {8, 40, 63, 64, 65, 66, 150, 200, 201, 262, 263, 264, 265, 266, 268, 330};
    double at = double(h.model.index()) + 400;
    for (int round = 0; round < 2; round++) {
        for (int c = 0; c < kNumChannels; c++) {
            const double first = at + 37.0 * c;
            h.lanes[c].add_pulse(make_pulse(first, 1500, round));
            h.lanes[c].add_pulse(make_pulse(first + spacing[c] + 0.3 * round, 1500, !round));
        }
        at += 1200;
    }
    h.run(2 * 1200 + 37 * kNumChannels + 1000);
    finish_checks(h);
    bool single = false, both = false;
    for (int c = 0; c < kNumChannels; c++) {
        single |= h.model.channel(c).triggers == 2;
        both |= h.model.channel(c).triggers == 4;
    }
    expect_corner(h, single && both, "pairs merged into one event and pairs split into two");
}

void ring_full(Harness& h) {
    h.consume = false;
    start(h, 1024);
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k < 3; k++)
            h.lanes[c].add_pulse(make_pulse(base + 700.0 * k + 37.0 * c, 1000, k & 1));
    h.run(3 * 700 + 1200);
    h.drain();

    // One record slot stays empty, so 31 of 32 fit
    const RingCounters r = h.ring_counters();
    h.bench.check(r.written == 31, "WRITTEN %u, expected 31", r.written);
    h.bench.check(r.drop_full == h.model.triggers() - 31, "DROP_FULL %u, expected %llu", r.drop_full,
                  (unsigned long long)(h.model.triggers() - 31));
    h.bench.check(h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS)) & KP_RING_STATUS_FULL, "FULL status clear");
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_RING_DROP, "RING_DROP interrupt status clear");

    // The irq output follows status and enable; no drop happens while the pulses are over
    h.bench.check(!h.bench.dut->irq, "irq high with no interrupt enabled");
    h.expect_write(KP_IRQ_ENABLE, KP_IRQ_RING_DROP, false, "IRQ_ENABLE");
    h.run(2);
    h.bench.check(h.bench.dut->irq, "irq low with RING_DROP set and enabled");
    h.expect_write(KP_IRQ_STATUS, KP_IRQ_RING_DROP, false, "IRQ_STATUS clear");
    h.run(2);
    h.bench.check(!h.bench.dut->irq, "irq still high after RING_DROP was cleared");
    h.bench.check(!(h.read(KP_IRQ_STATUS) & KP_IRQ_RING_DROP), "RING_DROP not cleared by writing 1");

    h.consume = true;
    h.drain();
    h.check_records(CheckOptions{false, false});
    h.check_counters(CheckOptions{false, false});
}

// Records still count, nothing stalls, and no burst is issued
void ring_disabled(Harness& h) {
    h.reset();
    h.standard_setup(0);
    h.start_ring(8192, false);
    h.set_run(true);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 500, first, first + 40000, 0.4, 300, 3000);
    h.run(40500);
    h.drain();
    const RingCounters r = h.ring_counters();
    h.bench.check(r.drop_disabled == h.model.triggers(), "DROP_DISABLED %u, model triggers %llu", r.drop_disabled,
                  (unsigned long long)h.model.triggers());
    h.bench.check(h.axi.bursts(0) == 0, "%llu bursts issued by a disabled ring", (unsigned long long)h.axi.bursts(0));
    h.check_counters(CheckOptions{false, false});
}

// DR9: an error response stops the ring, and every record is written or counted
void axi_error(Harness& h, int response) {
    h.axi.inject[{0, 3}] = response;
    h.axi.b_delay_max = 120;
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 400, first, first + 30000, 0.4, 300, 3000);
    h.run(30500);
    h.drain();

    const uint32_t status = h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS));
    h.bench.check(status & KP_RING_STATUS_STOPPED, "ring not stopped by the error response");
    h.bench.check(!(h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL)) & KP_RING_CTRL_ENABLE), "ENABLE still set");
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_REC_ERROR, "REC_ERROR interrupt status clear");
    const uint32_t error_hi = h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_ERR_ADDR_HI));
    h.bench.check(((error_hi >> 16) & 3) == uint32_t(response), "ERR_ADDR_HI response %u, expected %d",
                  (error_hi >> 16) & 3, response);

    // Bursts 0 to 2 were OKAY, so the head stops at the fourth burst
    const uint64_t error_address = uint64_t(error_hi & 0xFF) << 32 |
                                   h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_ERR_ADDR_LO));
    const uint32_t head = h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_HEAD));
    h.bench.check(error_address == h.ring_base + head, "ERR_ADDR 0x%llx, head at 0x%llx",
                  (unsigned long long)error_address, (unsigned long long)(h.ring_base + head));
    h.check_records(CheckOptions{false, false});
    h.check_counters(CheckOptions{false, false});
    expect_corner(h, h.axi.error_responses() == 1, "one error response given");

    // Re-enable once idle; writing restarts at the head
    h.expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "re-enable after drain");
    h.bench.check(!(h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS)) & KP_RING_STATUS_STOPPED),
                  "STOPPED still set after re-enable");
}

void axi_slverr(Harness& h) { axi_error(h, kSlverr); }

void axi_decerr(Harness& h) { axi_error(h, kDecerr); }

void stray_response(Harness& h) {
    start(h);
    const uint64_t now = h.bench.cycle();
    h.axi.stray.push_back({now + 200, 0});
    h.axi.stray.push_back({now + 900, 1});
    const double base = double(h.model.index()) + 1200;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(base + 300.0 * c, 1500, c & 1));
    h.run(300 * kNumChannels + 1500);
    finish_checks(h);
    expect_corner(h, h.axi.stray_sent() == 2, "two stray responses taken");
}

// DR7: reset in mid-burst and mid APB access with the slave reset too, then an access at once
void reset_mid_traffic(Harness& h) {
    start(h, 16384);
    h.axi.max_run = 40;
    h.axi.b_delay_max = 60;
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 300, first, first + 20000, 0.4, 300, 3000);

    bool caught = false;
    for (int i = 0; i < 20000 && !caught; i++) {
        auto pending = h.post(KP_ROB_STATUS, 0, false);
        for (int k = 0; k < 4 && !pending->done; k++) {
            h.cycle();
            caught = h.axi.busy() && h.axi.outstanding() > 0 && !pending->done && h.model.index() > first + 3000;
            if (caught) break;
        }
        while (!caught && !pending->done)
            h.cycle();
    }
    expect_corner(h, caught, "reset with a burst and an APB access open");

    h.reset(6);
    auto first_access = h.post(KP_ID, 0, false);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
    while (!first_access->done)
        h.cycle();
    h.bench.check(first_access->rdata == KP_ID_VALUE && !first_access->slverr, "ID read right after reset 0x%08x",
                  first_access->rdata);
    h.bench.check(h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_HEAD)) == 0, "HEAD not cleared by reset");

    // A clean epoch after the reset
    h.received.clear();
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    const int64_t again = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 500, again, again + 20000, 0.4, 300, 3000);
    h.run(20500);
    finish_checks(h);
}

// The block alone: stop, drain, reset with the fabric left running
void drain_then_reset(Harness& h) {
    start(h, 16384);
    h.axi.b_delay_max = 80;
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 500, first, first + 15000, 0.4, 300, 3000);
    h.run(15500);
    h.set_run(false);
    h.drain();
    h.expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL), 0, false, "ring disable");
    int polls = 0;
    while (!(h.read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS)) & KP_RING_STATUS_IDLE) && polls++ < 1000)
        h.run(20);
    h.check_records(CheckOptions{});
    h.bench.check(h.axi.outstanding() == 0, "bursts still open after IDLE");

    h.reset(6, false);
    h.received.clear();
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(base + 300.0 * c, 1500, c & 1));
    h.run(300 * kNumChannels + 1000);
    finish_checks(h);
    h.bench.check(h.read(KP_DMA_PROTOCOL_ERRORS) == 0, "protocol errors after a drained reset");
}

// Every event classified by exactly one complete table, with the swap landing between triggers
void bank_swap(Harness& h) {
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);

    // Load bank 0 well after the set-up's swap, so that this test sees the swap timing alone;
    // tree_load_rules writes right after a swap
    h.run(400);
    h.load_bank(0, shape_forest(8, true));
    h.start_ring(8192);
    h.set_run(true);

    bool old_bank = false, new_bank = false;
    for (int round = 0; round < 4; round++) {
        const int64_t base = h.model.index() + 200;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(base + c), 1500, c & 1));
        while (h.model.index() < base + 3 + round)
            h.cycle();
        const ApbAccess swap = h.write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
        h.bench.check(!swap.slverr, "SWAP refused");
        h.run(800);
        for (int c = 0; c < kNumChannels; c++) {
            const int64_t edge = h.model.channel(c).last_trigger_edge;
            old_bank |= edge == swap.index;
            new_bank |= edge == swap.index + 1;
        }
    }
    finish_checks(h);
    expect_corner(h, old_bank && new_bank, "triggers in the swap cycle and the one after");
}

// TIME_LOAD taken at a PPS edge, timestamps on both sides of it, and TIME_LO/TIME_HI
void time_load(Harness& h) {
    start(h);
    const uint64_t load = 0x123456789ABCull;
    h.expect_write(KP_TIME_LOAD_LO, uint32_t(load), false, "TIME_LOAD_LO");
    h.expect_write(KP_TIME_LOAD_HI, uint32_t(load >> 32), false, "TIME_LOAD_HI");
    h.expect_write(KP_TIME_CTRL, KP_TIME_CTRL_ARM, false, "TIME_CTRL");
    h.bench.check(h.read(KP_TIME_CTRL) & KP_TIME_CTRL_ARM, "TIME_CTRL not armed");

    const int64_t edge = h.model.index() + 300;
    h.pps_pulses.push_back({edge, 3});
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(double(edge - 200 + 30 * c), 1200, c & 1));
    h.run(1200);
    h.bench.check(!(h.read(KP_TIME_CTRL) & KP_TIME_CTRL_ARM), "TIME_CTRL still armed after the PPS edge");
    const uint32_t irq = h.read(KP_IRQ_STATUS);
    h.bench.check((irq & KP_IRQ_PPS) && (irq & KP_IRQ_TIME_LOADED), "IRQ_STATUS 0x%03x without PPS and TIME_LOADED",
                  irq);

    // An edge with no arm changes nothing
    h.pps_pulses.push_back({h.model.index() + 50, 2});
    h.run(200);

    // TIME_HI holds the upper bits of the TIME_LO read
    auto low = h.post(KP_TIME_LO, 0, false);
    while (!low->done)
        h.cycle();
    const uint64_t at_read = h.model.time() - uint64_t(h.model.index() - 1 - low->index);
    const uint32_t high = h.read(KP_TIME_HI);
    h.bench.check(low->rdata == uint32_t(at_read) && high == uint32_t(at_read >> 32) & 0xFFFF,
                  "TIME 0x%04x%08x, model 0x%llx", high, low->rdata, (unsigned long long)at_read);

    finish_checks(h);
    bool before = false, after = false;
    for (const Event& event : h.model.events()) {
        before |= event.timestamp < load;
        after |= event.timestamp >= load;
    }
    expect_corner(h, before && after, "triggers on both sides of the load");
}

// TREE_STATUS bits 0 to 6 against the model: active bank, valid, held and failed
void check_tree_status(Harness& h, const char* when) {
    const uint32_t seen = h.read(KP_TREE_STATUS) & 0x7F;
    uint32_t want = uint32_t(h.model.active_bank());
    for (int b = 0; b < 2; b++) {
        want |= h.model.bank_valid(b) ? KP_TREE_STATUS_VALID(b) : 0;
        want |= h.model.bank_held(b) ? KP_TREE_STATUS_HELD(b) : 0;
        want |= h.model.bank_failed(b) ? KP_TREE_STATUS_FAILED(b) : 0;
    }
    h.bench.check(seen == want, "%s: TREE_STATUS 0x%02x, model 0x%02x", when, seen, want);
}

// A TREE_CTRL command, which the model must accept or refuse as the test expects
void tree_command(Harness& h, uint32_t value, bool accepted, const char* what) {
    const bool model = h.model_write(KP_TREE_CTRL, value, what);
    h.bench.check(model == accepted, "%s: model %s", what, model ? "accepts" : "refuses");
}

// Table load rules: refused writes, the failed flag, VALIDATE, CLEAR and SWAP
void tree_load_rules(Harness& h) {
    h.reset();
    auto status = [&](const char* when) { check_tree_status(h, when); };
    auto node = [&](int bank, int tree, int index, uint64_t word, bool accepted, const char* what) {
        h.write(KP_TREE_NODE_LO(bank, tree, index), uint32_t(word));
        const bool model = h.model_write(KP_TREE_NODE_HI(bank, tree, index), uint32_t(word >> 32), what);
        h.bench.check(model == accepted, "%s: model %s", what, model ? "accepts" : "refuses");
    };
    auto command = [&](uint32_t value, bool accepted, const char* what) { tree_command(h, value, accepted, what); };
    const uint64_t root = node_threshold(5, 1000, child_node(1), child_leaf(-3));
    const uint64_t second = node_ratio(2, 0, 100, 45, child_leaf(4), child_leaf(-4));
    status("after reset");

    // Bank 0 is active after reset
    node(0, 0, 0, root, false, "node of the active bank");

    // Refusals on bank 1 set its failed flag, which only CLEAR removes
    h.bench.check(!h.model_write(KP_TREE_BANK_TREES(1), 0, "tree count 0"), "tree count 0 accepted by the model");
    status("after a refused count");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), false, "VALIDATE with the failed flag");
    command(KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1), true, "CLEAR");
    status("after CLEAR");
    h.model_write(KP_TREE_BANK_TREES(1), 9, "tree count 9");
    command(KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1), true, "CLEAR");
    node(1, 0, 31, root, false, "node index 31");
    node(1, 0, 3, node_threshold(1, 0, child_node(2), child_leaf(1)), false, "child not above its node");
    node(1, 0, 3, node_threshold(1, 0, child_node(31), child_leaf(1)), false, "child index 31");
    node(1, 0, 3, root | (uint64_t(3) << 62), false, "TYPE 3");
    node(1, 0, 3, node_threshold(1, 0, uint16_t(3u << 8), child_leaf(1)), false, "child kind 3");
    node(1, 0, 3, node_leaf(child_node(5)), false, "LEAF word with a node as TRUE");
    command(KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1), true, "CLEAR");

    // A referenced node must be written before VALIDATE
    h.model_write(KP_TREE_BANK_TREES(1), 2, "tree count 2");
    h.model_write(KP_TREE_BANK_NEUTRON(1), 4, "neutron threshold");
    h.model_write(KP_TREE_BANK_GAMMA(1), uint32_t(-4) & 0xFFFF, "gamma threshold");
    node(1, 0, 0, root, true, "root of tree 0");
    node(1, 1, 0, node_leaf(child_leaf(2)) | uint64_t(0x300) << 32, true, "leaf root of tree 1, FALSE kind 3");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), false, "VALIDATE with node 1 missing");
    node(1, 0, 1, second, true, "node 1 of tree 0");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), true, "VALIDATE");
    status("bank 1 valid");
    const uint32_t low = h.read(KP_TREE_NODE_LO(1, 0, 1));
    const uint32_t high = h.read(KP_TREE_NODE_HI(1, 0, 1));
    h.bench.check((uint64_t(high) << 32 | low) == second, "node read back 0x%08x%08x", high, low);

    // After the swap bank 1 is active, and bank 0 is held for 32 cycles although no slot holds it
    command(KP_TREE_CMD_SWAP, true, "SWAP to bank 1");
    const int64_t swapped = h.model.index() - 1;
    status("bank 1 active, bank 0 held");
    h.bench.check(!h.model_write(KP_TREE_BANK_TREES(0), 1, "tree count inside the hold"),
                  "model accepts a write inside the hold");
    command(KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(0), false, "CLEAR inside the hold");
    h.bench.check(h.model.index() - 1 <= swapped + 24, "the hold checks ran late, at %lld cycles after SWAP",
                  (long long)(h.model.index() - 1 - swapped));
    status("bank 0 held, failed flag clear");
    node(1, 0, 2, second, false, "node of the active bank");
    bool refused = false;
    h.read(KP_TREE_NODE_LO(1, 0, 1), &refused);
    h.bench.check(refused, "read of the active bank answered");
    command(KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1), false, "CLEAR of the active bank");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), false, "VALIDATE of the active bank");
    command(KP_TREE_CMD_SWAP, false, "SWAP to a loading bank");

    // Past the hold; an accepted write makes a valid bank loading again
    while (h.model.index() - 1 <= swapped + 40)
        h.cycle();
    status("bank 0 no longer held");
    h.bench.check(h.model_write(KP_TREE_BANK_TREES(0), 1, "tree count"), "model refuses bank 0 after the hold");
    node(0, 0, 0, node_leaf(child_leaf(-9)), true, "leaf root");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(0), true, "VALIDATE bank 0");
    h.model_write(KP_TREE_BANK_GAMMA(0), 0, "threshold of a valid bank");
    status("bank 0 loading again");
    command(KP_TREE_CMD_SWAP, false, "SWAP after the bank became loading");
}

// VALIDATE while a bank's tree count is still 0, its reset value, is refused with PSLVERR and leaves
// the bank as it was, loading with its failed flag clear and its written nodes kept. The count alone
// then completes the bank, which validates, and the events after the swap are classified by it. The
// model decides every command and TREE_STATUS after each step.
void tree_validate_count(Harness& h) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++)
        h.configure_channel(c, standard_channel(h.lanes[c].offset()));
    h.commit();
    h.start_ring(16384);
    h.set_run(true);
    check_tree_status(h, "after reset");
    auto command = [&](uint32_t value, bool accepted, const char* what) { tree_command(h, value, accepted, what); };
    auto write = [&](uint32_t address, uint32_t data, const char* what) {
        h.bench.check(h.model_write(address, data, what), "%s: model refuses", what);
    };
    auto pulses = [&](bool neutron_odd) {
        const double base = double(h.model.index()) + 200;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(base + 300.0 * c, 1200 + 100 * (c % 3), (c & 1) == neutron_odd));
        h.run(300 * kNumChannels + 1500);
    };

    // Bank 1 with nothing written
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), false, "VALIDATE of bank 1 with count 0 from reset");
    check_tree_status(h, "after VALIDATE with count 0");
    command(KP_TREE_CMD_SWAP, false, "SWAP to bank 1 after the refused VALIDATE");

    // Every node and both thresholds of an eight-tree forest, but not the count
    const ForestBank forest = shape_forest(8, false);
    write(KP_TREE_BANK_NEUTRON(1), uint16_t(forest.neutron_thr), "neutron threshold");
    write(KP_TREE_BANK_GAMMA(1), uint16_t(forest.gamma_thr), "gamma threshold");
    for (int t = 0; t < forest.trees; t++)
        for (int n = 0; n < 3; n++) {
            h.write(KP_TREE_NODE_LO(1, t, n), uint32_t(forest.node[t][n]));
            write(KP_TREE_NODE_HI(1, t, n), uint32_t(forest.node[t][n] >> 32), "node high word");
        }
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), false, "VALIDATE of bank 1 with its nodes and count 0");
    check_tree_status(h, "after VALIDATE with every node and count 0");
    command(KP_TREE_CMD_SWAP, false, "SWAP to bank 1 with count 0");

    // Events before any swap latch bank 0, which is not valid: REJECT with FOREST and TABLE
    pulses(true);
    check_tree_status(h, "after the events of bank 0");

    // The count completes the bank without its nodes written again
    write(KP_TREE_BANK_TREES(1), uint32_t(forest.trees), "tree count 8");
    check_tree_status(h, "after the count");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), true, "VALIDATE of bank 1 with count 8");
    check_tree_status(h, "bank 1 valid");
    command(KP_TREE_CMD_SWAP, true, "SWAP to bank 1");
    const int64_t swapped = h.model.index() - 1;
    pulses(false);

    // Bank 0, past its hold, still has the count of reset
    h.bench.check(h.model.index() - 1 > swapped + 32, "bank 0 still inside the hold");
    check_tree_status(h, "bank 1 active");
    command(KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(0), false, "VALIDATE of bank 0 with count 0 from reset");
    check_tree_status(h, "after VALIDATE of bank 0 with count 0");
    h.load_bank(0, shape_forest(5, true));
    check_tree_status(h, "bank 0 valid");
    command(KP_TREE_CMD_SWAP, true, "SWAP to bank 0");
    pulses(true);
    finish_checks(h);

    int invalid = 0, of_bank[2] = {};
    for (const Event& event : h.model.events()) {
        if (!event.bank_valid) invalid++;
        else of_bank[event.bank]++;
    }
    expect_corner(h, invalid == kNumChannels && of_bank[1] == kNumChannels && of_bank[0] == kNumChannels,
                  "one event per channel before the first swap, on bank 1 and on bank 0");
}

// CH_BASELINE against the restorer of the model, read back to back through commits and pulses
void baseline_commit(Harness& h) {
    h.reset();
    int mismatches = 0;
    auto compare = [&](int channel, int reads) {
        for (int i = 0; i < reads; i++) {
            auto access = h.post(KP_CH_ADDR(channel, KP_CH_BASELINE), 0, false);
            while (!access->done)
                h.cycle();
            // A read at edge e returns the baseline of sample e - 1
            const uint32_t want = uint32_t(h.model.channel(channel).baseline_at(access->index - 1)) & 0xFFFFF;
            if (access->rdata != want && mismatches++ < 5)
                h.bench.check(false, "channel %d CH_BASELINE 0x%05x at edge %lld, model 0x%05x", channel,
                              access->rdata, (long long)access->index, want);
        }
    };
    compare(0, 200);
    h.standard_setup(0);
    compare(0, 300);

    // Commit again with the same settings, with no sample near the arm threshold
    h.commit(false);
    compare(0, 300);

    // A first commit soon after reset, while samples over the reset threshold are recent
    h.reset();
    h.standard_setup(0, 0xFFFF, false);
    compare(0, 300);
    h.set_run(true);
    const double base = double(h.model.index()) + 200;
    for (int k = 0; k < 4; k++)
        h.lanes[0].add_pulse(make_pulse(base + 400.0 * k, 1500, k & 1));
    compare(0, 1000);
    h.bench.check(mismatches == 0, "%d baseline reads differ from the model", mismatches);
}

// Past the capture, rate and coincidence pages
const uint32_t kUnbuilt[] = {0x03100u, 0x04500u, 0x04FFCu, 0x05100u};

// Reset values of the specification's register tables
void register_reset(Harness& h) {
    h.reset();
    auto first = h.post(KP_ID, 0, false);
    while (!first->done)
        h.cycle();
    h.bench.check(first->rdata == KP_ID_VALUE && !first->slverr, "ID 0x%08x", first->rdata);

    const uint32_t build = (TB_ENABLE_WAVE ? 1u : 0u) | (TB_ENABLE_PSD_MAP ? 2u : 0u) | (TB_ENABLE_COINC ? 4u : 0u) |
                           (TB_ENABLE_FIT ? 8u : 0u) | 16u << 8 | 1u << 16;
    struct Expect {
        uint32_t address;
        uint32_t value;
    };
    std::vector<Expect> table = {{KP_BUILD, build},
                                 {KP_CTRL, 0},
                                 {KP_COMMIT, 0},
                                 {KP_CLASS_LATENCY_MAX, 0},
                                 {KP_ROB_STATUS, 0},
                                 {KP_IRQ_STATUS, 0},
                                 {KP_IRQ_ENABLE, 0},
                                 {KP_TIME_LOAD_LO, 0},
                                 {KP_TIME_LOAD_HI, 0},
                                 {KP_TIME_CTRL, 0},
                                 {0x010, 0},
                                 {KP_DMA_PROTOCOL_ERRORS, 0},
                                 {KP_TREE_STATUS, 0},
                                 {KP_TREE_FAULTS, 0}};
    for (int b = 0; b < 2; b++) {
        table.push_back({KP_TREE_BANK_TREES(b), 0});
        table.push_back({KP_TREE_BANK_NEUTRON(b), 0});
        table.push_back({KP_TREE_BANK_GAMMA(b), 0});
    }
    if (TB_ENABLE_WAVE) {
        for (uint32_t address : {KP_WAVE_STATUS, KP_WAVE_SEQUENCE, KP_WAVE_TAKEN, KP_WAVE_SKIPPED})
            table.push_back({address, 0});
        table.push_back({KP_WAVE_SHAPE, 0x00100100u});
        for (int c = 0; c < kNumChannels; c++)
            table.push_back({KP_WAVE_PRESCALE(c), 0});
    }
    for (uint32_t address : {KP_HIST_CTRL, KP_HIST_STATUS, KP_HIST_SNAP_SEQUENCE})
        table.push_back({address, 0});
    for (int c = 0; c < kNumChannels; c++)
        table.push_back({KP_HIST_SHIFT(c), 0});
    if (TB_ENABLE_PSD_MAP) {
        for (uint32_t address : {KP_PSD_CTRL, KP_PSD_STATUS, KP_PSD_SWAP_SEQUENCE, KP_PSD_BOUNDARY(0, 0),
                                 KP_PSD_BOUNDARY(1, 126)})
            table.push_back({address, 0});
    }
    for (uint32_t ring : {KP_RING_RECORD, KP_RING_TRACE})
        for (uint32_t reg = 0; reg <= 0x38; reg += 4)
            table.push_back({KP_RING_ADDR(ring, reg),
                             reg == KP_RING_STATUS ? 1u : (reg == KP_RING_FLUSH_TIMEOUT ? 256u : 0u)});
    for (int c = 0; c < kNumChannels; c++) {
        for (uint32_t reg = 0; reg <= KP_CH_RECOVER_FIT23; reg += 4)
            table.push_back({KP_CH_ADDR(c, reg), reg == KP_CH_CTRL ? 0x40u : 0u});
        table.push_back({KP_CH_ADDR(c, KP_CH_LANE_STATUS), 0});
        table.push_back({KP_COUNTER_ADDR(c, KP_CNT_TRIGGERS), 0});
        table.push_back({KP_COUNTER_ADDR(c, KP_CNT_ROB_DROP), 0});
        for (uint32_t reg = KP_CNT_LIVE_LO; reg <= KP_CNT_VETOED; reg += 4)
            table.push_back({KP_COUNTER_ADDR(c, reg), 0});
    }
    for (uint32_t address = KP_RATE_LATCHES; address <= KP_RATE_RECOVERED(kNumChannels - 1); address += 4)
        table.push_back({address, 0});
    if (TB_ENABLE_COINC)
        table.push_back({KP_COINC_WINDOW, 0});
    for (const Expect& e : table) {
        bool slverr = false;
        const uint32_t value = h.read(e.address, &slverr);
        h.bench.check(value == e.value && !slverr, "0x%05x reads 0x%08x%s, reset value 0x%08x", e.address, value,
                      slverr ? " with PSLVERR" : "", e.value);
    }

    // The time counter and the restorer run from reset
    auto time = h.post(KP_TIME_LO, 0, false);
    while (!time->done)
        h.cycle();
    h.bench.check(time->rdata == uint32_t(time->index), "TIME_LO %u at edge %lld", time->rdata,
                  (long long)time->index);
    auto baseline = h.post(KP_CH_ADDR(5, KP_CH_BASELINE), 0, false);
    while (!baseline->done)
        h.cycle();
    const uint32_t want_baseline = uint32_t(h.model.channel(5).baseline_at(baseline->index - 1)) & 0xFFFFF;
    h.bench.check(baseline->rdata == want_baseline, "CH_BASELINE 0x%05x, model 0x%05x", baseline->rdata,
                  want_baseline);

    // Spaces: a partial strobe and an unmapped region are refused; a gap in a page reads 0
    auto partial = h.post(KP_IRQ_ENABLE, 0xFFF, true);
    partial->strobe = 0x3;
    while (!partial->done)
        h.cycle();
    h.bench.check(partial->slverr, "write with strobes 0x3 not refused");
    h.bench.check(h.read(KP_IRQ_ENABLE) == 0, "refused write changed IRQ_ENABLE");
    bool slverr = false;
    h.read(0x07000, &slverr);
    h.bench.check(slverr, "0x07000 outside every region answered without PSLVERR");
    h.read(0x40000, &slverr);
    h.bench.check(slverr, "0x40000 outside every region answered without PSLVERR");

    // Units not built yet answer PSLVERR in every build
    for (uint32_t address : kUnbuilt) {
        h.read(address, &slverr);
        h.bench.check(slverr, "0x%05x of a unit not built answered without PSLVERR", address);
    }
}

// The minimal build refuses the spaces of the units it leaves out
void minimal_refused(Harness& h) {
    h.reset();
    for (uint32_t address : {0x03000u, 0x03004u, 0x05000u, 0x05010u, 0x0C000u, 0x0C1FCu, 0xE0000u}) {
        bool slverr = false;
        h.read(address, &slverr);
        h.bench.check(slverr, "read 0x%05x accepted", address);
        const ApbAccess w = h.write(address, 0x1);
        h.bench.check(w.slverr, "write 0x%05x accepted", address);
    }
    h.bench.check(!kFullBuild, "minimal_refused runs on the minimal build only");
}

const std::map<std::string, std::pair<std::function<void(Harness&)>, uint64_t>>& tests() {
    static const std::map<std::string, std::pair<std::function<void(Harness&)>, uint64_t>> table = {
        {"single_pulse", {single_pulse, 200000}},
        {"poisson", {poisson, 600000}},
        {"use_case_rate", {use_case_rate, 6000000}},
        {"use_case_rate_recover", {use_case_rate_recover, 6000000}},
        {"forest_rate", {forest_rate, 4000000}},
        {"close_two", {close_two, 300000}},
        {"close_six", {close_six, 300000}},
        {"close_all", {close_all, 300000}},
        {"pulse_pairs", {pulse_pairs, 300000}},
        {"axi_backpressure", {axi_backpressure, 600000}},
        {"ring_full", {ring_full, 400000}},
        {"ring_disabled", {ring_disabled, 400000}},
        {"axi_slverr", {axi_slverr, 600000}},
        {"axi_decerr", {axi_decerr, 600000}},
        {"stray_response", {stray_response, 300000}},
        {"reset_mid_traffic", {reset_mid_traffic, 800000}},
        {"drain_then_reset", {drain_then_reset, 600000}},
        {"bank_swap", {bank_swap, 400000}},
        {"register_reset", {register_reset, 100000}},
        {"baseline_commit", {baseline_commit, 100000}},
        {"tree_load_rules", {tree_load_rules, 100000}},
        {"tree_validate_count", {tree_validate_count, 100000}},
        {"time_load", {time_load, 100000}},
        {"minimal_refused", {minimal_refused, 50000}},
    };
    return table;
}

// The registry runs build/NAME/obj/Vdut, with NAME as top_TEST and a build suffix
std::string test_name(int argc, char** argv) {
    for (int i = 1; i < argc; i++)
        if (std::string(argv[i]).rfind("+test=", 0) == 0) return std::string(argv[i]).substr(6);
    std::string path = argv[0];
    const size_t obj = path.rfind("/obj/");
    if (obj == std::string::npos) return "";
    std::string folder = path.substr(0, obj);
    folder = folder.substr(folder.rfind('/') + 1);
    if (folder.rfind("top_", 0) == 0) folder = folder.substr(4);

    // A test whose own name ends like a build suffix (ring_full) keeps it
    if (tests().count(folder) || extra_top_tests().count(folder)) return folder;
    for (const char* suffix : {"_minimal", "_min", "_full"}) {
        const std::string s = suffix;
        if (folder.size() > s.size() && folder.compare(folder.size() - s.size(), s.size(), s) == 0)
            return folder.substr(0, folder.size() - s.size());
    }
    return folder;
}

}  // namespace

int main(int argc, char** argv) {
    const std::string name = test_name(argc, argv);
    TopTest test;
    const auto found = tests().find(name);
    if (found != tests().end()) {
        test = TopTest{found->second.first, found->second.second};
    } else {
        const auto extra = extra_top_tests().find(name);
        if (extra == extra_top_tests().end()) {
            std::printf("FAIL kp_top: no test named '%s'\n", name.c_str());
            return 1;
        }
        test = extra->second;
    }
    Harness h(argc, argv, name.c_str(), test.max_cycles);
    test.run(h);
    return h.finish();
}
