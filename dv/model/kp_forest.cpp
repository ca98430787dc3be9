// Decision forest traversal
#include "kp_forest.h"

namespace kp {

namespace {

struct TreeResult {
    bool reject = false;
    bool table_fault = false;
    int score = 0;
    int tests = 0;
    uint16_t needed = 0;
};

unsigned field(uint64_t word, int lsb, int width) {
    return static_cast<unsigned>((word >> lsb) & ((uint64_t{1} << width) - 1));
}

TreeResult walk_tree(const uint64_t* nodes, const int32_t features[kNumFeatures]) {
    TreeResult result;
    int index = 0;

    // A tree visits at most five node words, LEAF words included
    for (int visited = 1;; visited++) {
        const uint64_t word = nodes[index];
        const unsigned type = field(word, 62, 2);
        const int x = node_x(word);
        const int y = node_y(word);
        bool taken = true;

        // Test. Loading refuses an index above 11, so only a unit test names one.
        if (type == kThreshold || type == kRatio) {
            result.tests++;
            if (x >= kNumFeatures || (type == kRatio && y >= kNumFeatures)) {
                result.reject = true;
                return result;
            }
            result.needed |= uint16_t(1u << x);

            if (type == kThreshold) {
                taken = features[x] >= static_cast<int32_t>(field(word, 0, 32));
            } else {
                result.needed |= uint16_t(1u << y);
                if (features[y] <= 0) {
                    result.reject = true;
                    return result;
                }
                const int64_t a = field(word, 16, 16);
                const int64_t b = field(word, 0, 16);
                taken = a * features[x] >= b * features[y];
            }
        } else if (type != kLeaf) {
            // TYPE 3 is refused at load, so only a unit test can get here
            result.reject = true;
            return result;
        }

        // Child; a LEAF word's FALSE field is never looked at
        const unsigned child = field(word, taken ? 42 : 32, 10);
        const unsigned kind = child >> 8;
        const unsigned payload = child & 0xFF;
        if (kind == kChildLeaf) {
            result.score = static_cast<int8_t>(payload);
            return result;
        }
        if (kind == kChildReject || type == kLeaf) {
            result.reject = true;
            return result;
        }

        // Following a node child from the fifth word is the sixth test
        if (visited == kMaxTests) {
            result.reject = true;
            result.table_fault = true;
            return result;
        }

        // Loading refuses a backward child or index 31, so they only reach us from a unit test
        const int next = int(payload & 0x1F);
        if (kind != kChildNode || next >= kTreeNodes || next <= index) {
            result.reject = true;
            return result;
        }
        index = next;
    }
}

}  // namespace

ForestResult forest_eval(const ForestBank& bank, const int32_t features[kNumFeatures]) {
    ForestResult result{};
    const int trees = bank.trees < 0 ? 0 : (bank.trees > kNumTrees ? kNumTrees : bank.trees);

    for (int tree = 0; tree < trees; tree++) {
        const TreeResult walked = walk_tree(bank.node[tree], features);
        result.tests[tree] = walked.tests;
        result.needed[tree] = walked.needed;
        result.forest_reject |= walked.reject;
        result.table_fault |= walked.table_fault;
        result.table_fault_trees += walked.table_fault;
        result.score_sum += walked.score;
    }

    if (result.forest_reject)
        result.cls = kReject;
    else if (result.score_sum >= bank.neutron_thr)
        result.cls = kNeutron;
    else if (result.score_sum <= bank.gamma_thr)
        result.cls = kGamma;
    else
        result.cls = kAmbiguous;
    return result;
}

int node_x(uint64_t word) { return int(field(word, 55, 1) << 3 | field(word, 59, 3)); }

int node_y(uint64_t word) { return int(field(word, 54, 1) << 3 | field(word, 56, 3)); }

uint16_t child_node(int index) { return uint16_t(kChildNode << 8 | (index & 0x1F)); }

uint16_t child_leaf(int score) { return uint16_t(kChildLeaf << 8 | (score & 0xFF)); }

uint16_t child_reject() { return uint16_t(kChildReject << 8); }

uint64_t node_threshold(int x, int32_t threshold, uint16_t if_true, uint16_t if_false) {
    return uint64_t(kThreshold) << 62 | uint64_t(x & 7) << 59 | uint64_t(x >> 3 & 1) << 55 | uint64_t(if_true & 0x3FF) << 42 |
           uint64_t(if_false & 0x3FF) << 32 | uint32_t(threshold);
}

uint64_t node_ratio(int x, int y, uint16_t a, uint16_t b, uint16_t if_true, uint16_t if_false) {
    return uint64_t(kRatio) << 62 | uint64_t(x & 7) << 59 | uint64_t(y & 7) << 56 | uint64_t(x >> 3 & 1) << 55 |
           uint64_t(y >> 3 & 1) << 54 | uint64_t(if_true & 0x3FF) << 42 | uint64_t(if_false & 0x3FF) << 32 | uint64_t(a) << 16 | b;
}

uint64_t node_leaf(uint16_t child) {
    return uint64_t(kLeaf) << 62 | uint64_t(child & 0x3FF) << 42 | uint64_t(child & 0x3FF) << 32;
}

}  // namespace kp
