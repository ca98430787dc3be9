// Top-level tests for cover points that the other tests leave unreached
#include "kp_count_host.h"
#include "kp_top_tests.h"

using namespace kp;

namespace {

// Poisson pulses at 1 Mcps a channel while the bus holds ready low in runs of up to 20,000 cycles,
// so the reorder buffer fills and admission drops events. Each drop is counted on its channel, the
// records that do arrive follow the model's close order, and every trigger is a record or a drop.
void rob_full(Harness& h) {
    constexpr uint64_t kCycles = 120000;
    start(h, 16384);
    h.axi.max_run = 20000;
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, first + int64_t(kCycles), 0.4, 300, 3000);
    h.run(kCycles + 500);

    CheckOptions options;
    options.expect_no_drops = false;
    options.rob_drops = true;
    finish_checks(h, options);
    const uint64_t drops = rob_drop_total(h);
    std::printf("%llu reorder-buffer drops of %llu triggers\n", (unsigned long long)drops,
                (unsigned long long)h.model.triggers());
    expect_corner(h, drops > 0, "admission dropped an event at a full reorder buffer");
    expect_corner(h, h.records_checked > 0, "records arrived around the drops");
}

// TREE_CTRL writes with command 0, with and without the bank bit, among Poisson pulses: each
// completes with OKAY and changes neither TREE_STATUS nor the bank the records are classed by
void tree_command_zero(Harness& h) {
    constexpr uint64_t kCycles = 20000;
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, first + int64_t(kCycles), 0.4, 300, 3000);
    h.run(kCycles / 4);

    const uint32_t status = h.read(KP_TREE_STATUS);
    for (uint32_t data : {0u, KP_TREE_CMD_BANK(0), KP_TREE_CMD_BANK(1), 0xFFFFFFFCu}) {
        expect_corner(h, h.model_write(KP_TREE_CTRL, data, "command 0"), "the model accepts command 0");
        h.run(kCycles / 8);
        const uint32_t now = h.read(KP_TREE_STATUS);
        h.bench.check(now == status, "TREE_STATUS 0x%08x after command 0 (0x%08x), 0x%08x before", now, data,
                      status);
    }
    h.run(kCycles / 2 + 500);
    finish_checks(h);
}

const TopTestEntry kTests[] = {
    {"rob_full", rob_full, 400000},
    {"tree_command_zero", tree_command_zero, 100000},
};

}  // namespace
