// Hand-worked cases for the forest model
#include <cstdio>
#include <cstring>

#include "kp_forest.h"
#include "kp_hand_check.h"

using namespace kp;

namespace {

constexpr int kFitB = 9, kFitEnergy = 10, kFitResidual = 11;

ForestBank empty_bank(int trees, int neutron_thr, int gamma_thr) {
    ForestBank bank;
    std::memset(&bank, 0, sizeof bank);
    bank.trees = trees;
    bank.neutron_thr = int16_t(neutron_thr);
    bank.gamma_thr = int16_t(gamma_thr);
    return bank;
}

// Tree: total >= 1000 ? (4*tail1 >= total ? +10 : -10) : -3
void shape_tree(uint64_t* nodes) {
    nodes[0] = node_threshold(0, 1000, child_node(1), child_leaf(-3));
    nodes[1] = node_ratio(2, 0, 4, 1, child_leaf(10), child_leaf(-10));
}

void single_leaf() {
    ForestBank bank = empty_bank(1, 5, -5);
    bank.node[0][0] = node_leaf(child_leaf(5));
    const int32_t features[kNumFeatures] = {};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 5, "single_leaf", "class or sum");
    expect(r.tests[0] == 0 && r.needed[0] == 0, "single_leaf", "a leaf root takes no test");
}

void ratio_path() {
    ForestBank bank = empty_bank(1, 10, -10);
    shape_tree(bank.node[0]);

    // 4*600 = 2400 >= 2000
    int32_t features[kNumFeatures] = {2000, 0, 600};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 10, "ratio_path", "neutron branch");
    expect(r.tests[0] == 2 && r.needed[0] == 0x05, "ratio_path", "tests or needed mask");

    // 4*499 = 1996 < 2000, and -10 <= GAMMA_THR
    features[2] = 499;
    r = forest_eval(bank, features);
    expect(r.cls == kGamma && r.score_sum == -10, "ratio_path", "gamma branch");

    // Equality takes the true child in both node types
    features[0] = 1000;
    features[2] = 250;
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.tests[0] == 2, "ratio_path", "equality");

    // Below the energy cut
    features[0] = 999;
    r = forest_eval(bank, features);
    expect(r.cls == kAmbiguous && r.score_sum == -3 && r.tests[0] == 1 && r.needed[0] == 0x01, "ratio_path",
           "energy cut");
}

void nonpositive_denominator() {
    ForestBank bank = empty_bank(2, 1, -1);
    bank.node[0][0] = node_leaf(child_leaf(20));
    bank.node[1][0] = node_ratio(3, 0, 1, 1, child_leaf(1), child_leaf(1));
    int32_t features[kNumFeatures] = {0, 0, 0, 50};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kReject && r.forest_reject && !r.table_fault, "nonpositive_denominator", "zero total");
    expect(r.needed[1] == 0x09, "nonpositive_denominator", "needed mask");

    features[0] = -7;
    r = forest_eval(bank, features);
    expect(r.cls == kReject, "nonpositive_denominator", "negative total");

    features[0] = 1;
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 21, "nonpositive_denominator", "positive total");
}

void depth_limit() {
    ForestBank bank = empty_bank(1, 1, -1);

    // Chain 0 -> 1 -> ... on peak >= i, always true; node 4 ends in a leaf
    for (int i = 0; i < 4; i++)
        bank.node[0][i] = node_threshold(5, i, child_node(i + 1), child_leaf(-1));
    bank.node[0][4] = node_threshold(5, 4, child_leaf(7), child_leaf(-1));
    int32_t features[kNumFeatures] = {0, 0, 0, 0, 0, 100};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.tests[0] == 5 && !r.table_fault, "depth_limit", "five tests");

    // A sixth test is a table fault and a reject leaf
    bank.node[0][4] = node_threshold(5, 4, child_node(9), child_leaf(-1));
    bank.node[0][9] = node_threshold(6, 0, child_leaf(7), child_leaf(7));
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.forest_reject && r.table_fault, "depth_limit", "sixth test");
    expect(r.tests[0] == 5 && r.needed[0] == 0x20, "depth_limit", "the sixth node is not read");

    // A LEAF word counts as a visited word: fifth is fine, sixth is a fault
    bank.node[0][4] = node_leaf(child_leaf(7));
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.tests[0] == 4 && !r.table_fault, "depth_limit", "LEAF as the fifth word");
    bank.node[0][4] = node_threshold(5, 4, child_node(9), child_leaf(-1));
    bank.node[0][9] = node_leaf(child_leaf(7));
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.table_fault && r.tests[0] == 5, "depth_limit", "LEAF as the sixth word");

    // A RATIO ending on Y <= 0 as the fifth test is no fault
    bank.node[0][4] = node_ratio(5, 7, 1, 1, child_node(9), child_node(9));
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.forest_reject && !r.table_fault && r.tests[0] == 5, "depth_limit",
           "fifth test a RATIO on Y = 0");

    // The FALSE field of a LEAF word is ignored
    bank.node[0][0] = node_leaf(child_leaf(3)) | uint64_t(3u << 8) << 32;
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 3, "depth_limit", "LEAF word with FALSE kind 3");
}

void wide_products() {
    // 65535 * (2^31 - 1) needs 48 bits; equal products take the true child
    ForestBank bank = empty_bank(1, 1, -1);
    bank.node[0][0] = node_ratio(1, 0, 0xFFFF, 0xFFFF, child_leaf(2), child_leaf(-2));
    int32_t features[kNumFeatures] = {INT32_MAX, INT32_MAX};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron, "wide_products", "equal products");

    features[1] = INT32_MAX - 1;
    r = forest_eval(bank, features);
    expect(r.cls == kGamma, "wide_products", "one below");

    // Negative X with a positive Y fails
    features[1] = -1;
    r = forest_eval(bank, features);
    expect(r.cls == kGamma, "wide_products", "negative numerator");

    // Negative threshold on a signed feature
    bank.node[0][0] = node_threshold(4, -100, child_leaf(2), child_leaf(-2));
    features[4] = -100;
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron, "wide_products", "signed threshold");
}

void eight_trees() {
    ForestBank bank = empty_bank(8, 40, -40);
    for (int t = 0; t < 8; t++)
        shape_tree(bank.node[t]);
    int32_t features[kNumFeatures] = {2000, 0, 600};
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 80, "eight_trees", "sum of eight leaves");

    // One reject leaf rejects the event while the other trees still add up
    bank.node[7][1] = node_ratio(2, 0, 4, 1, child_reject(), child_leaf(-10));
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.forest_reject && r.score_sum == 70, "eight_trees", "reject leaf");

    // Trees past the count are not walked
    bank.trees = 7;
    r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.score_sum == 70 && r.tests[7] == 0, "eight_trees", "tree count");
}

// Residual against energy, the fit's reject test: 16*FIT_RESIDUAL >= FIT_ENERGY is a reject. The
// indices 10 and 11 put bit 3 of X and Y in bits 55 and 54.
void fit_features() {
    ForestBank bank = empty_bank(1, 4, -4);
    bank.node[0][0] = node_ratio(kFitResidual, kFitEnergy, 16, 1, child_reject(), child_node(1));
    bank.node[0][1] = node_threshold(kFitB, 500, child_leaf(5), child_leaf(-5));
    expect(bank.node[0][0] >> 54 == (uint64_t(kRatio) << 8 | 3u << 5 | 2u << 2 | 3u), "fit_features",
           "X and Y of 11 and 10 in bits 61 to 54");
    expect(node_x(bank.node[0][0]) == 11 && node_y(bank.node[0][0]) == 10 && node_x(bank.node[0][1]) == 9,
           "fit_features", "indices read back");

    int32_t features[kNumFeatures] = {};
    features[kFitB] = 500;
    features[kFitEnergy] = 1600;
    features[kFitResidual] = 99;
    ForestResult r = forest_eval(bank, features);
    expect(r.cls == kNeutron && r.tests[0] == 2 && r.needed[0] == 0xE00, "fit_features", "in the plane, neutron side");
    features[kFitResidual] = 100;
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.forest_reject && r.needed[0] == 0xC00, "fit_features", "residual reject");

    // Features 8 to 11 read 0 without the fit, so the RATIO node sees Y = 0 and rejects
    features[kFitEnergy] = features[kFitResidual] = features[kFitB] = 0;
    r = forest_eval(bank, features);
    expect(r.cls == kReject && r.tests[0] == 1, "fit_features", "no fit: Y of 0 rejects");

    // An index above 11 cannot be loaded, and the model rejects it
    bank.node[0][0] = node_threshold(12, 0, child_leaf(5), child_leaf(5));
    r = forest_eval(bank, features);
    expect(r.cls == kReject, "fit_features", "index 12 rejects");
}

}  // namespace

int main() {
    single_leaf();
    ratio_path();
    nonpositive_denominator();
    depth_limit();
    wide_products();
    eight_trees();
    fit_features();
    return hand_verdict("forest_model");
}
