# kieserite-PSD: lint, elaboration, tests, coverage and mutants

SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD_DIR := build
TOP := kp_top

# Shipped builds; their parameters, and those of each unit, are in syn/units.mk
BUILDS := full minimal
include syn/units.mk
RTL_LIST.full := rtl/full.f
RTL_LIST.minimal := rtl/minimal.f
DESIGN_LIST := rtl/design.f
MACRO_LIST := rtl/macros.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

include mk/test.mk
include mk/coverage.mk
include tools/tools.mk
include mk/lint.mk
include mk/mutants.mk
include mk/formal.mk

.PHONY: ci clean

# In this order, so that a lint or elaboration fault is seen first
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) coverage
	$(MAKE) mutants-ci
	$(MAKE) formal
	$(MAKE) formal-sva

clean:
	rm -rf $(BUILD_DIR)
