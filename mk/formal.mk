# Formal proofs of five units, and the equivalence proofs of surviving mutants

SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_WALL ?= 900
# The DMA order proof takes 8 to 20 minutes under load
FORMAL_WALL.kp_dma ?= 1800
FORMAL_PROOFS := kp_tree kp_rob kp_rate kp_hist kp_dma

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mk/formal_run.sh $(SBY) $(or $(FORMAL_WALL.$*),$(FORMAL_WALL)) dv/formal/$*.sby $(FORMAL_DIR)/$*

# Surviving mutant rows shown equivalent to the design
.PHONY: mutant-proofs

mutant-proofs:
	python3 dv/mutants/prove.py
