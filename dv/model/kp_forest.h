// Decision forest traversal
#pragma once

#include <cstdint>

namespace kp {

constexpr int kNumTrees = 8;
constexpr int kTreeNodes = 31;
constexpr int kMaxTests = 5;
constexpr int kNumFeatures = 12;

enum Class { kGamma = 0, kNeutron = 1, kAmbiguous = 2, kReject = 3 };

enum NodeType { kThreshold = 0, kRatio = 1, kLeaf = 2 };
enum ChildKind { kChildNode = 0, kChildLeaf = 1, kChildReject = 2 };

struct ForestBank {
    int trees;
    int16_t neutron_thr;
    int16_t gamma_thr;
    uint64_t node[8][31];
};

struct ForestResult {
    int cls;
    bool forest_reject;
    bool table_fault;
    // Trees that reached a sixth test
    int table_fault_trees;
    int score_sum;
    int tests[8];
    uint16_t needed[8];
};

ForestResult forest_eval(const ForestBank& bank, const int32_t features[kNumFeatures]);

// X and Y of a node word, four bits each
int node_x(uint64_t word);
int node_y(uint64_t word);

// Node word assembly
uint16_t child_node(int index);
uint16_t child_leaf(int score);
uint16_t child_reject();
uint64_t node_threshold(int x, int32_t threshold, uint16_t if_true, uint16_t if_false);
uint64_t node_ratio(int x, int y, uint16_t a, uint16_t b, uint16_t if_true, uint16_t if_false);
uint64_t node_leaf(uint16_t child);

}  // namespace kp
