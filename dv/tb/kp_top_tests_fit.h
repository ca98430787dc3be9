// Fit tables and forests of the template-fit tests
#pragma once

#include <functional>
#include <vector>

#include "kp_top_tests.h"

namespace kp {

// The setting and weights a channel takes in a bank
struct FitPlan {
    uint32_t setting = 0;
    FitWeights weights;
};

uint32_t fit_setting_word(bool on, int start, int length);

// The use cases' gamma and neutron shapes as templates for the standard CFD, fit enabled
FitPlan use_case_fit(int start, int length);

// The use cases' fit window: 128 samples from the trigger sample on
constexpr int kUseCaseFitStart = 0;
constexpr int kUseCaseFitLength = 128;

// THRESHOLD on FIT_RESIDUAL against the noise floor, then RATIO of FIT_RESIDUAL against FIT_ENERGY
// into a reject leaf, as tree `tree` of a bank, for a window of `length` samples from offset `start`
struct ResidualCut {
    int32_t floor = 0;
    uint16_t a = 0;
    uint16_t b = 0;
};
ResidualCut residual_cut(int start, int length);
void add_residual_tree(ForestBank& bank, int tree, int start, int length);

// Seven trees of the shape forest and the residual tree
ForestBank use_case_fit_forest(int start, int length);

// The residual tree of a bank alone on an event's features
bool residual_rejects(const Event& event, const ForestBank& bank, int tree);

// How much of FIT_ENERGY the residuals above the floor leave, of `events` events: the median, 99th and
// 99.9th percentile and largest share, and how many leave 1 % or more
void print_residual_shares(const char* what, std::vector<double> shares, size_t events);

// CLEAR of the bank, its fit tables, then its trees and VALIDATE. One plan for every channel goes
// by broadcast.
void load_fit_bank(Harness& h, int bank, const ForestBank& forest, const std::function<FitPlan(int)>& plan);
void load_fit_bank(Harness& h, int bank, const ForestBank& forest, const FitPlan& every_channel);

// Until neither the model nor TREE_STATUS shows the bank held
void wait_until_free(Harness& h, int bank);

// Bank 0 with its fit tables and the swap to it, once the swap that made bank 1 active has left it
void swap_to_fit_bank(Harness& h, const ForestBank& forest, const FitPlan& every_channel);

// Channel sets and a commit, then bank 1 with its fit tables, the swap to it, the ring and RUN
void start_fit(Harness& h, const std::function<void(int, ChannelSetup&)>& change, const ForestBank& forest,
               const std::function<FitPlan(int)>& plan, uint32_t ring_bytes = 16384);
void start_fit(Harness& h, const std::function<void(int, ChannelSetup&)>& change, const ForestBank& forest,
               const FitPlan& every_channel, uint32_t ring_bytes = 16384);

// A window loaded into a bank at an edge. Each event must have latched the window its bank held at the
// trigger, and the result counts those that did not.
struct BankLoad {
    int64_t edge = 0;
    int bank = 0;
    int start = 0;
    int length = 0;
};
int events_off_their_bank(const Harness& h, const std::vector<BankLoad>& loads);

// The record checks with the fit monitor required
void finish_fit_checks(Harness& h, CheckOptions options = {});

}  // namespace kp
