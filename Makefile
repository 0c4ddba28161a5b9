SHELL := bash
.SHELLFLAGS := -o pipefail -c

TOP := tmg_top
BUILDS := large small
BUILD ?= $(BUILDS)
SEED ?= 1
OUT ?= build

include tools/tools.mk

.PHONY: all lint elab test unit synth pnr clean
all: lint test elab

# lint
LINT_STEPS := $(foreach build,$(BUILD),lint-verilator-$(build) lint-slang-$(build))
.PHONY: $(LINT_STEPS)
lint: $(LINT_STEPS)

$(filter lint-verilator-%,$(LINT_STEPS)): lint-verilator-%:
	verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt -f rtl/tmg_$*.f $(PARAMS_$*)

$(filter lint-slang-%,$(LINT_STEPS)): lint-slang-%:
	slang --quiet -Wextra -Werror --top $(TOP) -f rtl/lint/slang.args -f rtl/tmg_$*.f $(PARAMS_$*)

# elaboration check
ELAB_STEPS := $(addprefix elab-,$(BUILD))
.PHONY: $(ELAB_STEPS)
elab: $(ELAB_STEPS)

$(ELAB_STEPS): elab-%:
	$(call ELAB,rtl/tmg_$*.f,$(PARAMS_$*))

# tests
# a unit testbench is dv/unit/<name>/tb.f with top tb, and its unit is the
# module tmg_<name>. a top-level case is dv/tests/cases/<name>.tmg, run by
# dv/run_case.py, which takes the simulator command from TMG_SIM and writes
# into the folder TMG_OUT.
TEST_DIR := $(OUT)/test
KNOWN_FAILING := dv/known_failing.txt
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
CASE_RUNNER := dv/run_case.py
TOP_CASES ?= $(if $(wildcard $(CASE_RUNNER)),$(basename $(notdir $(wildcard dv/tests/cases/*.tmg))))
TESTS := $(addprefix unit/,$(UNITS)) $(addprefix case/,$(TOP_CASES))

test: $(TESTS:%=$(TEST_DIR)/%.result)
	@$(call REPORT,$(TESTS))

unit: $(if $(UNIT),$(TEST_DIR)/unit/$(UNIT).result)
	@test -n "$(UNIT)" || { echo "usage: make unit UNIT=<folder in dv/unit>"; exit 1; }
	@cat $(TEST_DIR)/unit/$(UNIT).log
	@$(call REPORT,unit/$(UNIT))

# a test passes only if its run exits 0 and its log has a line PASS and no
# error line. the result file holds pass or the reason of the failure.
define JUDGE
if [ $$status -ne 0 ]; then echo "exit status $$status"; \
elif grep -Eq '$(SIM_ERROR_LINE)' $(@:.result=.log); then echo "error in log"; \
elif ! grep -qx 'PASS' $(@:.result=.log); then echo "no PASS line"; \
else echo pass; fi > $@
endef

$(TEST_DIR)/unit/%.result: FORCE
	@mkdir -p $(@D)
	@status=0; test -f dv/unit/$*/tb.f || { echo "dv/unit/$*/tb.f not found" > $(@:.result=.log); status=1; }; \
	if [ $$status -eq 0 ]; then \
	  $(call SIM_UNIT,dv/unit/$*/tb.f,tmg_$(patsubst tmg_%,%,$*)) > $(@:.result=.log) 2>&1 || status=$$?; \
	fi; \
	$(JUDGE)

$(TEST_DIR)/case/%.result: FORCE
	@mkdir -p $(@D)/$*
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) dv/tests/cases/$*.tmg > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# one line a test, then the totals. fails on a failure that is not listed in
# the known failures, on a missing simulator, or when nothing ran. a line of
# the known failures holds a test name as printed here (unit/<name> or
# case/<name>) and the reason.
define REPORT
passed=0; failed=0; unexpected=0; \
for test in $(1); do \
  result=$$(cat $(TEST_DIR)/$$test.result); \
  known=$$(test -f $(KNOWN_FAILING) && awk -v name=$$test '$$1 == name { $$1 = ""; print substr($$0, 2) }' $(KNOWN_FAILING)); \
  if [ "$$result" = pass ]; then \
    passed=$$((passed + 1)); echo "PASS $$test$${known:+ (listed as known failing)}"; \
  else \
    failed=$$((failed + 1)); \
    if [ -n "$$known" ]; then echo "FAIL $$test: $$result (known failing: $$known)"; \
    else unexpected=$$((unexpected + 1)); echo "FAIL $$test: $$result, see $(TEST_DIR)/$$test.log"; fi; \
  fi; \
done; \
tool=ok; command -v $(SIM_EXE) > /dev/null || { tool=missing; echo "simulator $(SIM_EXE) not found"; }; \
echo "$$passed passed, $$failed failed"; \
test $$unexpected -eq 0 -a $$((passed + failed)) -gt 0 -a $$tool = ok
endef

.PHONY: FORCE
FORCE:

# synthesis of the full-size design
SYNTH_BUILD ?= large
synth:
	mkdir -p $(OUT)/synth/$(SYNTH_BUILD)
	$(call SYNTH,$(SYNTH_BUILD),$(OUT)/synth/$(SYNTH_BUILD)) 2>&1 | tee $(OUT)/synth/$(SYNTH_BUILD)/synth.log

# layout of the small build whole, which passes with no router DRC
# violation and no setup or hold violation at either corner
PNR_DIR := $(OUT)/pnr/small
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(TOP)/base
pnr:
	$(MAKE) synth SYNTH_BUILD=small
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	$(call PNR,$(OUT)/synth/small/$(TOP).v,$(PNR_DIR),$(TOP)) > $(PNR_DIR)/flow.log 2>&1
	test ! -s $(PNR_REPORTS)/5_route_drc.rpt
	grep -q '^setup violation count 0$$' $(PNR_REPORTS)/6_finish.rpt
	grep -q '^hold violation count 0$$' $(PNR_REPORTS)/6_finish.rpt

# not set up yet
PENDING := coverage formal mutants feedback purity power
.PHONY: $(PENDING)
$(PENDING):
	@echo "make $@: this flow is not set up yet" >&2; exit 1

clean:
	rm -rf $(OUT)
