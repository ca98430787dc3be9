# Line, branch and cover-point coverage of the test run

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVER_SOURCES = $(filter %_cover.sv,$(CHECKERS))

# Tests whose runs do not count: the model tests never run their design
# model, and gate_checker drives kp_gate outside its legal use to see that the
# checker flags it
COVERAGE_EXEMPT := forest_model count_model channel_model fit_model led_model gate_checker

.PHONY: coverage coverage-report

# Every registered test, then the report on their data
coverage: $(foreach test,$(TESTS),$(BUILD_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(TESTS)
	@$(MAKE) --no-print-directory coverage-report

# The report alone, on the data the last test run left. Every counted test
# must have left its data, a known failure too, since it counts as known only
# when its run reached the verdict, where the data is written.
coverage-report: check-lists
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@status=0; data=(); \
	for test in $(filter-out $(COVERAGE_EXEMPT),$(TESTS)); do \
	  file=$(BUILD_DIR)/$$test/coverage.dat; \
	  if [ -s $$file ]; then \
	    data+=($$file); \
	  else \
	    echo "FAIL   $$test left no coverage data ($$file); a test that runs no design model belongs in COVERAGE_EXEMPT"; \
	    status=1; \
	  fi; \
	done; \
	[ $${#data[@]} -gt 0 ] || { echo "coverage: no data at all"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat "$${data[@]}" \
	    > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat \
	    >> $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; exit 1; }; \
	python3 mk/coverage_report.py --info $(COVERAGE_DIR)/merged.info \
	    --data $(COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
	    --known $(KNOWN_ISSUES) --target $(COVERAGE_TARGET) --missed $(COVERAGE_DIR)/missed.txt \
	    --cover-sources $(COVER_SOURCES) --rtl $$(mk/list_files.sh $(DESIGN_LIST)) || status=1; \
	exit $$status

# Annotated sources for reading the holes, outside CI
.PHONY: coverage-annotate
coverage-annotate:
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	    $(COVERAGE_DIR)/merged.dat
