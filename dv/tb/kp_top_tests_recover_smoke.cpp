// Pile-up recovery at the top against the model: pulse pairs, then random settings under Poisson pulses
#include <random>

#include "kp_top_tests.h"

namespace kp {
namespace {

void fraction_words(const RecoveryFit& fit, ChannelSetup& s) {
    s.word[18] = KP_CH_FRACTIONS(fit.fraction[0], fit.fraction[1]);
    s.word[19] = KP_CH_FRACTIONS(fit.fraction[2], fit.decay3);
}

// The channels take four settings in turn: the example of the specification, FIT_LOG2 0 with
// CUT_BACK 0, FIT_LOG2 4 with a margin of 0, and RECOVER clear. Each channel gets four pairs of a
// 1500 LSB gamma and a 300 to 1560 LSB pulse 13 to 199 samples after it, so some cuts fall before
// RECOVER_MIN and some pairs are recovered.
void recover_smoke(Harness& h) {
    h.reset();
    start_with(h, [&h](int c, ChannelSetup& s) {
        s = use_case_channel(h.lanes[size_t(c)].offset());
        switch (c % 4) {
        case 0:
            s.word[16] = KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_CUT_BACK(2) | KP_CH_RECOVER_FIT_LOG2(3) |
                         KP_CH_RECOVER_MIN(30);
            s.word[17] = KP_CH_MARGIN(10);
            fraction_words(recovery_fit(40.0, 3), s);
            break;
        case 1:
            s.word[16] = KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_FIT_LOG2(0) | KP_CH_RECOVER_MIN(20);
            s.word[17] = KP_CH_MARGIN(10);
            fraction_words(recovery_fit(40.0, 0), s);
            break;
        case 2:
            s.word[16] = KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_CUT_BACK(4) | KP_CH_RECOVER_FIT_LOG2(4) |
                         KP_CH_RECOVER_MIN(40);
            fraction_words(recovery_fit(40.0, 4), s);
            break;
        default:
            s.word[16] = KP_CH_RECOVER_CUT_BACK(2) | KP_CH_RECOVER_FIT_LOG2(3);
            fraction_words(recovery_fit(40.0, 3), s);
            break;
        }
    });

    // A refused word leaves the shadow, which reads back
    h.bench.check(!h.model_write(KP_CH_ADDR(5, KP_CH_RECOVER), 0x0000'0501u, "FIT_LOG2 5"), "model accepts FIT_LOG2 5");
    for (int c = 0; c < kNumChannels; c++)
        for (int word = 16; word < kConfigWords; word++) {
            const uint32_t seen = h.read(KP_CH_ADDR(c, 4u * uint32_t(word)));
            const uint32_t want = h.model.channel(c).shadow[word];
            h.bench.check(seen == want, "channel %d word 0x%02x reads 0x%08x, shadow 0x%08x", c, 4 * word, seen, want);
        }

    add_tail_pairs(h, double(h.model.index()) + 400, true);
    h.run(4000 + 61 * kNumChannels + 800);
    finish_checks(h);
    check_reason_counts(h);

    int recovered = 0, refused = 0, off = 0;
    for (const Event& event : h.model.events()) {
        recovered += event.recovered();
        refused += event.recovery.verdict >= kCutTooEarly;
        off += event.recovery.verdict == kRecoverOff;
    }
    std::printf("recovery: %d recovered, %d refused by a condition, %d with RECOVER clear\n", recovered, refused, off);
    expect_corner(h, recovered >= 12, "recovered pairs");
    expect_corner(h, refused >= 4, "pairs refused by RECOVER_MIN or another condition");
    expect_corner(h, off == 16, "every pair of the channels with RECOVER clear");
}

// Recovery words with a random decay, a random FIT_LOG2 and RECOVER clear one time in six. The low
// bits of F0 and R3 are disturbed so that the fractions do not all follow the rule software uses. The
// decay test is drawn from a generator of its own, so that the other words are those the run drew
// before the test existed: CHECK_MARGIN 0 one time in three, else 1 to 24 LSB, and R32 of the same
// decay with its low bits disturbed.
void random_recovery(std::mt19937_64& random, std::mt19937_64& check, uint32_t words[5]) {
    const int fit_log2 = int(random() % 5);
    const RecoveryFit fit = recovery_fit(20.0 + double(random() % 60), fit_log2);
    words[0] = (random() % 6 != 0 ? KP_CH_RECOVER_ENABLE : 0u) | KP_CH_RECOVER_CUT_BACK(random() % 16) |
               KP_CH_RECOVER_FIT_LOG2(fit_log2) | KP_CH_RECOVER_MIN(random() % 60);
    words[1] = KP_CH_MARGIN(random() % 40);
    words[2] = KP_CH_FRACTIONS(fit.fraction[0] ^ (random() % 64), fit.fraction[1]);
    words[3] = KP_CH_FRACTIONS(fit.fraction[2], fit.decay3 ^ (random() % 64));
    const uint32_t margin = check() % 3 == 0 ? 0u : 1u + uint32_t(check() % 24);
    words[4] = KP_CH_CHECK(margin, fit.decay32 ^ (check() % 64));
}

// Poisson pulses at 400 kcps a channel on the use-case settings, with random gates and peak windows
// up to 410 samples long, so that the peak window reaches past the cut now and then. Every 10,000
// cycles four channels take new recovery words with a COMMIT, and short valid gaps and over-range
// runs land on random channels.
void recover_random(Harness& h) {
    h.reset();
    std::mt19937_64 random(named_seed("recover", h.seed));
    std::mt19937_64 check(named_seed("recover check", h.seed));
    start_with(h, [&random, &check, &h](int c, ChannelSetup& s) {
        s = use_case_channel(h.lanes[size_t(c)].offset());
        const int end = 100 + int(random() % 300);
        s.word[4] = KP_GATE(-8 + int(random() % 8), end);
        s.word[6] = KP_GATE(10 + int(random() % 20), end - int(random() % 50));
        s.word[7] = KP_GATE(30 + int(random() % 40), end);
        s.word[9] = KP_GATE(-4, 10 + int(random() % 400));
        s.word[10] = 20 + uint32_t(random() % 100);
        random_recovery(random, check, &s.word[16]);
    });

    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 400, first, first + 80000, 0.4, 300, 3000);
    for (int64_t at = first + 500; at < first + 79000; at += 3000) {
        const int64_t gap = at + int64_t(random() % 1000);
        const Fault::Kind kind = random() % 2 ? Fault::kValidGap : Fault::kOverrange;
        h.lanes[random() % kNumChannels].add_fault(Fault{kind, gap, gap + int64_t(random() % 4), 0, 0, 0, 0});
    }
    for (int round = 0; round < 8; round++) {
        h.run(10000);
        for (int k = 0; k < 4; k++) {
            const int c = int(random() % kNumChannels);
            uint32_t words[5];
            random_recovery(random, check, words);
            for (uint32_t i = 0; i < 5; i++)
                h.expect_write(KP_CH_ADDR(c, KP_CH_RECOVER + 4 * i), words[i], false, "recovery word");
        }
        h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");
    }
    h.run(2000);
    finish_checks(h);
    check_reason_counts(h);

    int verdicts[kDecayTestFailed + 1] = {};
    int checked = 0;
    for (const Event& event : h.model.events()) {
        verdicts[event.recovery.verdict]++;
        checked += event.recovered() && event.recovery.decay_test;
    }
    std::printf("recovery: %d recovered, %d without a PU_IN edge, %d with RECOVER clear, %d refused by a condition, "
                "%d of them by the decay test; %d recovered with the test on\n",
                verdicts[kRecovered], verdicts[kNoPileupEdge], verdicts[kRecoverOff],
                verdicts[kCutTooEarly] + verdicts[kPeakInLevelWindow] + verdicts[kInvalidInLevelWindow] +
                    verdicts[kTailNotFalling] + verdicts[kDecayTestFailed],
                verdicts[kDecayTestFailed], checked);
    expect_corner(h, verdicts[kRecovered] >= 200, "recovered events");
    expect_corner(h, verdicts[kTailNotFalling] >= 10, "events refused by the falling-tail test");
    expect_corner(h, verdicts[kDecayTestFailed] >= 10, "events refused by the decay test");
    expect_corner(h, checked >= 100, "events recovered with the decay test on");
}

const TopTestEntry kTests[] = {
    {"recover_smoke", recover_smoke, 200000},
    {"recover_random", recover_random, 400000},
};

}  // namespace
}  // namespace kp
