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

# lint of each build, of each build with its checkers bound under the
# top-level testbench, and of every unit testbench. the testbenches keep a
# timescale that the RTL has not, so their runs give it to every file. the
# waivers of dv/lint hold for files under dv alone.
LINT_STEPS := $(foreach build,$(BUILD),lint-verilator-$(build) lint-slang-$(build))
LINT_TB_STEPS := $(foreach build,$(BUILD),lint-verilator-tb-$(build) lint-slang-tb-$(build))
LINT_UNIT_STEPS := $(foreach unit,$(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)), \
	lint-verilator-unit-$(unit) lint-slang-unit-$(unit))
LINT_TB_VERILATOR := --timing --timescale 1ns/1ps --top-module tb rtl/lint/verilator.vlt dv/lint/verilator.vlt
LINT_TB_SLANG := --timescale 1ns/1ps --top tb -f rtl/lint/slang.args
.PHONY: $(LINT_STEPS) $(LINT_TB_STEPS) $(LINT_UNIT_STEPS)
lint: $(LINT_STEPS) $(LINT_TB_STEPS) $(LINT_UNIT_STEPS)

$(filter lint-verilator-%,$(LINT_STEPS)): lint-verilator-%:
	verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt -f rtl/tmg_$*.f $(PARAMS_$*)

$(filter lint-slang-%,$(LINT_STEPS)): lint-slang-%:
	slang --quiet -Wextra -Werror --top $(TOP) -f rtl/lint/slang.args -f rtl/tmg_$*.f $(PARAMS_$*)

$(filter lint-verilator-%,$(LINT_TB_STEPS)): lint-verilator-tb-%:
	verilator --lint-only -Wall --quiet $(LINT_TB_VERILATOR) -f dv/tb/tb.f $(PARAMS_$*)

$(filter lint-slang-%,$(LINT_TB_STEPS)): lint-slang-tb-%:
	slang --quiet -Wextra -Werror $(LINT_TB_SLANG) -f dv/tb/tb.f $(PARAMS_$*)

$(filter lint-verilator-%,$(LINT_UNIT_STEPS)): lint-verilator-unit-%:
	verilator --lint-only -Wall --quiet $(LINT_TB_VERILATOR) -f dv/unit/$*/tb.f

$(filter lint-slang-%,$(LINT_UNIT_STEPS)): lint-slang-unit-%:
	slang --quiet -Wextra -Werror $(LINT_TB_SLANG) -f dv/unit/$*/tb.f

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
DIRECTED ?= $(if $(wildcard $(CASE_RUNNER)),$(shell python3 $(CASE_RUNNER) --list))
MEASURED := feedback feedback-spent feedback-spent-full purity share share-loops \
	share-loops-small pd-worth
# a random seed is named <build>-<number>, with its profile tags and -reset
# or -abort added for a seed whose program is cut by that in mid-run.
# dv/gen/run_seed.py runs it
RANDOM_SEEDS := dv/tests/random_seeds.txt
RANDOM_RUNNER := dv/gen/run_seed.py
RANDOM ?= $(shell sed 's/#.*//' $(RANDOM_SEEDS) 2> /dev/null)
TESTS := $(addprefix unit/,$(UNITS)) $(addprefix case/,$(TOP_CASES)) \
	$(addprefix directed/,$(DIRECTED)) $(addprefix directed-small/,$(DIRECTED)) \
	model/checks $(addprefix target/,$(MEASURED)) $(addprefix random/,$(RANDOM))

test: $(TESTS:%=$(TEST_DIR)/%.result)
	@test -n "$(RANDOM)" || { echo "no random seeds in $(RANDOM_SEEDS)"; exit 1; }
	@$(call REPORT,$(TESTS))

unit: $(if $(UNIT),$(TEST_DIR)/unit/$(UNIT).result)
	@test -n "$(UNIT)" || { echo "usage: make unit UNIT=<folder in dv/unit>"; exit 1; }
	@cat $(TEST_DIR)/unit/$(UNIT).log
	@$(call REPORT,unit/$(UNIT))

# a test passes only if its run exits 0 and its log has a line PASS and no
# error line. the result file holds pass or the reason of the failure.
define JUDGE
if [ $$status -ne 0 ]; then echo "exit status $$status"; \
elif grep -Eq '$(ERROR_LINE)' $(@:.result=.log); then echo "error in log"; \
elif ! grep -qx 'PASS' $(@:.result=.log); then echo "no PASS line"; \
else echo pass; fi > $@
endef

# a unit folder that holds vectors.py gets its stimulus and expected files
# from it, written for the seed into the test's own folder, which the
# testbench takes from +vectors=<folder>. $(1) unit, $(2) folder
UNIT_VECTORS = $(if $(wildcard dv/unit/$(1)/vectors.py),mkdir -p $(2) && python3 dv/unit/$(1)/vectors.py $(abspath $(2)) $(SEED) &&)
UNIT_PLUSARGS = $(if $(wildcard dv/unit/$(1)/vectors.py),+vectors=$(abspath $(2)))

# a unit testbench that draws its own stimulus takes the seed from +seed. seed
# 1 is the default of every one of them, so it goes without the plusarg and
# the testbenches that then take the simulator's seed keep their stimulus.
UNIT_SEED = $(if $(filter-out 1,$(SEED)),+seed=$(SEED))

$(TEST_DIR)/unit/%.result: FORCE
	@mkdir -p $(@D)
	@status=0; test -f dv/unit/$*/tb.f || { echo "dv/unit/$*/tb.f not found" > $(@:.result=.log); status=1; }; \
	if [ $$status -eq 0 ]; then \
	  { $(call UNIT_VECTORS,$*,$(@D)/$*) $(call SIM_UNIT,dv/unit/$*/tb.f,tmg_$(patsubst tmg_%,%,$*)) \
	    $(call UNIT_PLUSARGS,$*,$(@D)/$*) $(UNIT_SEED); } > $(@:.result=.log) 2>&1 || status=$$?; \
	fi; \
	$(JUDGE)

$(TEST_DIR)/case/%.result: FORCE
	@mkdir -p $(@D)/$*
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) dv/tests/cases/$*.tmg > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

$(TEST_DIR)/directed/%.result: FORCE
	@mkdir -p $(@D)/$*
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) --directed $* > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# the model's own hand-worked checks
$(TEST_DIR)/model/checks.result: FORCE
	@mkdir -p $(@D)
	@status=0; python3 dv/model/test_model.py > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# a target of the requirements, measured by scripts/measure.py, which ends
# its log with a line PASS or FAIL and names its figures on lines figure:,
# joined here into one line
$(TEST_DIR)/target/%.result: FORCE
	@mkdir -p $(@D)
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" \
	  python3 scripts/measure.py $* --out $(abspath $(@D)) > $(@:.result=.log) 2>&1 || status=$$?; \
	awk 'sub(/^figure: /, "") { printf "%s%s", join, $$0; join = "; " } END { if (join) print "" }' \
	  $(@:.result=.log) > $(@:.result=.figure); \
	test -s $(@:.result=.figure) || { echo "no figure line" > $(@:.result=.figure); status=1; }; \
	$(JUDGE)

$(TEST_DIR)/directed-small/%.result: FORCE
	@mkdir -p $(@D)/$*
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) --directed $* --build small > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# the simulator starts from the state drawn from the seed's own number
$(TEST_DIR)/random/%.result: SEED = $(word 2,$(subst -, ,$*))
$(TEST_DIR)/random/%.result: FORCE
	@mkdir -p $(@D)/$*
	@status=0; \
	TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(RANDOM_RUNNER) $* > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# one line a test, then the totals. fails on a failure that is not listed in
# the known failures, on a missing simulator, or when nothing ran. a line of
# the known failures holds a test name as printed here (unit/<name> or
# case/<name>) and the reason. a measured target's figure follows its name.
# $(2) to $(4) can name another result folder, simulator and known-failure
# list.
ERROR_LINE = $(SIM_ERROR_LINE)
REPORT_DIR = $(or $(2),$(TEST_DIR))
REPORT_TOOL = $(or $(3),$(SIM_EXE))
REPORT_KNOWN = $(or $(4),$(KNOWN_FAILING))
define REPORT
passed=0; failed=0; unexpected=0; \
for test in $(1); do \
  result=$$(cat $(REPORT_DIR)/$$test.result); \
  figure=$$(cat $(REPORT_DIR)/$$test.figure 2>/dev/null); \
  known=$$(test -f $(REPORT_KNOWN) && awk -v name=$$test '$$1 == name { $$1 = ""; print substr($$0, 2) }' $(REPORT_KNOWN)); \
  if [ "$$result" = pass ]; then \
    passed=$$((passed + 1)); echo "PASS $$test$${figure:+: $$figure}$${known:+ (listed as known failing)}"; \
  else \
    failed=$$((failed + 1)); \
    if [ -n "$$known" ]; then echo "FAIL $$test: $$result$${figure:+, $$figure} (known failing: $$known)"; \
    else unexpected=$$((unexpected + 1)); echo "FAIL $$test: $$result$${figure:+, $$figure}, see $(REPORT_DIR)/$$test.log"; fi; \
  fi; \
done; \
tool=ok; command -v $(REPORT_TOOL) > /dev/null || { tool=missing; echo "simulator $(REPORT_TOOL) not found"; }; \
echo "$$passed passed, $$failed failed"; \
test $$unexpected -eq 0 -a $$((passed + failed)) -gt 0 -a $$tool = ok
endef

.PHONY: FORCE
FORCE:

# synthesis of the full-size design and of its units, each unit at the
# parameters of the large build, which are its defaults. UNIT=<name> runs
# one unit alone (tmg_lane or lane). small_top is the small build's top with
# its lanes and readout lane left as boxes, for the layout of the small
# build.
SYNTH_DIR := $(OUT)/synth
SYNTH_UNITS := tmg_lane tmg_ro tmg_fetch tmg_sched tmg_exec tmg_host tmg_fb tmg_xt
UNIT_MODULE := $(if $(UNIT),tmg_$(patsubst tmg_%,%,$(UNIT)))
SYNTH_RUNS := $(if $(UNIT_MODULE),$(UNIT_MODULE),large $(SYNTH_UNITS))
BLOCKS := tmg_lane tmg_ro
BOXES_small_top := $(BLOCKS)

RUN_BUILD = $(filter $(BUILDS),$(patsubst %_top,%,$(1)))
RUN_TOP = $(if $(call RUN_BUILD,$(1)),$(TOP),$(1))

synth: $(addprefix synth-,$(SYNTH_RUNS))
	@$(call IMPL_SUMMARY,synth,$(addprefix $(SYNTH_DIR)/,$(SYNTH_RUNS)))

synth-%: FORCE
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@echo "synthesis of $* into $(SYNTH_DIR)/$*"
	@$(call SYNTH,$(call RUN_TOP,$*),rtl/tmg_$(or $(call RUN_BUILD,$*),large).f,$(SYNTH_DIR)/$*,$(PARAMS_$(call RUN_BUILD,$*)),$(BOXES_$*)) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/$*/synth.log; exit 1; }

# layout of the large build unit by unit and of the small build from its
# boxed top, all from syn/config.mk and syn/tmg.sdc. the lane and readout
# lane are laid out first, and their abstracts and timing models are placed
# in the small build as macros. a run passes with every net routed, no
# router DRC violation, no setup, hold, recovery or removal violation at
# either corner, no slew, load or fanout violation, and a routed netlist
# proved equal to its RTL. UNIT=<name> lays out one unit.
PNR_DIR := $(OUT)/pnr
PNR_UNITS := tmg_lane tmg_ro tmg_fetch tmg_sched tmg_exec tmg_host tmg_fb tmg_xt
PNR_RUNS := $(if $(UNIT_MODULE),$(UNIT_MODULE),$(BLOCKS) small $(filter-out $(BLOCKS),$(PNR_UNITS)))
PNR_SYNTH_small := small_top

pnr: $(addprefix pnr-,$(PNR_RUNS))
	@$(call IMPL_SUMMARY,pnr,$(addprefix $(PNR_DIR)/,$(PNR_RUNS)))

# make pnr lays out the blocks before the small build. make pnr-small alone
# takes the abstracts that earlier block runs left.
ifneq ($(filter pnr,$(MAKECMDGOALS)),)
pnr-small: | $(addprefix pnr-,$(BLOCKS))
endif

.SECONDEXPANSION:
pnr-%: synth-$$(or $$(PNR_SYNTH_$$*),$$*) FORCE
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@$(if $(filter small,$*),$(call BLOCK_ABSTRACTS,$(PNR_DIR)/$*/blocks))
	@echo "layout of $* in $(PNR_DIR)/$*"
	@$(call PNR_OF,$*) $(if $(filter $(BLOCKS),$*),finish generate_abstract) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }
	@$(call PNR_CORNERS,$*)
	@$(call IMPL_SUMMARY,clocks,$(PNR_DIR)/$*)
	@$(if $(filter small,$*),$(call PNR_PINS,$*))
	@$(call PNR_CHECK,$(PNR_DIR)/$*,$(call RUN_TOP,$*))
	@$(call PNR_EQUIV,$*)

# the equivalence check alone, on a run laid out before
equiv-routed-%: FORCE
	@$(call PNR_EQUIV,$*)

define PNR_EQUIV
echo "equivalence check of $(1)"; \
$(call EQUIV,$(SYNTH_DIR)/$(or $(PNR_SYNTH_$(1)),$(1)),$(PNR_DIR)/$(1),$(call RUN_TOP,$(1)),$(BOXES_$(PNR_SYNTH_$(1))))
endef

# the flow on run $(1), from its synthesized netlist
PNR_OF = $(call PNR,$(SYNTH_DIR)/$(or $(PNR_SYNTH_$(1)),$(1))/$(call RUN_TOP,$(1)).v,$(PNR_DIR)/$(1),$(call RUN_TOP,$(1))) \
	$(if $(filter small,$(1)),BLOCK_DIR=$(abspath $(PNR_DIR)/$(1)/blocks))

# the router's own limits on the clock trees of the blocks and the small
# build's top
PNR_OF += $(if $(filter $(BLOCKS),$(1)),CTS_TOOL_ARGS="$(PNR_BLOCK_CTS_ARGS)")
PNR_OF += $(if $(filter small,$(1)),CTS_TOOL_ARGS="$(PNR_TOP_CTS_ARGS)")

# setup, hold, recovery and removal at each corner of a routed run, and the
# paths through the crossbar's select mux against their budgets, timed on the
# parasitics of its final report. a negative slack or a missing section of
# the report fails the run. make corners-<run> reports a run laid out before.
corners-%: FORCE
	@$(call PNR_CORNERS,$*)

define PNR_CORNERS
test -s $(PNR_DIR)/$(1)/results/asap7/$(call RUN_TOP,$(1))/base/6_final.spef || { echo "$(1): no routed layout in $(PNR_DIR)/$(1)"; exit 1; }; \
$(call PNR_OF,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/corners.tcl RUN_LOG_NAME_STEM=6_corners \
  > $(PNR_DIR)/$(1)/corners.log 2>&1 || { echo "$(1): the report of the corners failed, see $(PNR_DIR)/$(1)/corners.log"; exit 1; }; \
$(call IMPL_SUMMARY,corners,$(PNR_DIR)/$(1))
endef

# clock latency and skew of the tree step and the hold buffers of the
# repairs of a layout run
clocks-%: FORCE
	@$(call IMPL_SUMMARY,clocks,$(PNR_DIR)/$*)

# slew, load and fanout at every block pin of the small build's top, at each
# corner, on the parasitics of its final report
pins-%: FORCE
	@$(call PNR_PINS,$*)

define PNR_PINS
test -s $(PNR_DIR)/$(1)/results/asap7/$(call RUN_TOP,$(1))/base/6_final.spef || { echo "$(1): no routed layout in $(PNR_DIR)/$(1)"; exit 1; }; \
$(call PNR_OF,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/block_pins.tcl RUN_LOG_NAME_STEM=6_block_pins \
  > $(PNR_DIR)/$(1)/block_pins.log 2>&1 || { echo "$(1): the report of the block pins failed, see $(PNR_DIR)/$(1)/block_pins.log"; exit 1; }; \
$(call IMPL_SUMMARY,pins,$(PNR_DIR)/$(1))
endef

# abstract, timing models and layout of each block, from its own run
define BLOCK_ABSTRACTS
mkdir -p $(1); \
for block in $(BLOCKS); do \
  results=$(PNR_DIR)/$$block/results/asap7/$$block/base; \
  for file in $$block.lef $${block}_WC.lib $${block}_BC.lib 6_final.gds; do \
    test -s $$results/$$file || { echo "no $$results/$$file, run make pnr-$$block first"; exit 1; }; \
  done; \
  cp $$results/$$block.lef $$results/$${block}_WC.lib $$results/$${block}_BC.lib $(1)/; \
  cp $$results/6_final.gds $(1)/$$block.gds; \
done
endef

# every net routed with no DRC violation left, no negative setup or hold
# slack, and no slew, load or fanout violation in the final report. recovery
# and removal are judged in the report of the corners.
define PNR_CHECK
reports=$(1)/reports/asap7/$(2)/base; logs=$(1)/logs/asap7/$(2)/base; \
test -f $$reports/6_finish.rpt || { echo "$(1): no final report"; exit 1; }; \
test ! -s $$reports/5_route_drc.rpt || { echo "$(1): router DRC violations in $$reports/5_route_drc.rpt"; exit 1; }; \
python3 -c 'import json, sys; r = json.load(open(sys.argv[1])); f = json.load(open(sys.argv[2])); \
  sys.exit(r["detailedroute__route__drc_errors"] != 0 or \
    r["detailedroute__route__net"] + r["detailedroute__route__net__special"] != f["finish__design__nets"])' \
  $$logs/5_2_route.json $$logs/6_report.json || { echo "$(1): nets left unrouted or with DRC errors"; exit 1; }; \
for check in setup hold 'max slew' 'max cap' 'max fanout'; do \
  grep -q "^$$check violation count 0$$" $$reports/6_finish.rpt || { echo "$(1): $$check violations"; exit 1; }; \
done
endef

# netlist checks, outside CI, on the small build's netlist of make
# synth-small (NETLIST_SYNTH names another synthesis folder). netlist-case
# runs the chain case against the model with the flops started from values
# drawn from the seed. netlist-reset starts every flop unknown and checks
# that the control outputs are known late in reset and after it, and that
# dac_data_o is zero after it.
NETLIST_DIR := $(OUT)/netlist
NETLIST_SYNTH ?= $(SYNTH_DIR)/small
NETLIST_CASE := chain
NETLIST_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: netlist netlist-case netlist-reset
netlist: netlist-case netlist-reset

# the netlist's top is renamed and wrapped in a tmg_top that takes the
# testbench's parameters and refuses any other build
$(NETLIST_DIR)/netlist.f: FORCE
	@test -f $(NETLIST_SYNTH)/$(TOP).v || { echo "netlist: no $(NETLIST_SYNTH)/$(TOP).v, run make synth-small"; exit 1; }
	@test -n "$(NETLIST_CELLS)" || { echo "netlist: no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(@D)
	@python3 scripts/netlist_top.py $(NETLIST_SYNTH)/$(TOP).v --renamed $(@D)/netlist.v \
	  --wrapper $(@D)/top.sv --parameters $(PARAMS_small:-G%=%)
	@{ echo rtl/tmg_pkg.sv; echo $(@D)/top.sv; echo $(@D)/netlist.v; grep -v ICG rtl/tmg_macros.f; \
	  printf '%s\n' $(NETLIST_CELLS); } > $@

netlist-case: $(NETLIST_DIR)/netlist.f
	@{ cat $<; echo +incdir+dv/tb; echo dv/tb/tmg_tb_pkg.sv; echo dv/tb/tb.sv; } > $(NETLIST_DIR)/case.f
	@{ echo "build small"; cat dv/tests/cases/$(NETLIST_CASE).tmg; } > $(NETLIST_DIR)/$(NETLIST_CASE).tmg
	@echo "case $(NETLIST_CASE) on the netlist of $(NETLIST_SYNTH) in $(NETLIST_DIR)/case"
	@TMG_SIM="$(SIM_NETLIST) $(SIM_NETLIST_RANDOM)" python3 $(CASE_RUNNER) $(NETLIST_DIR)/$(NETLIST_CASE).tmg \
	  --files $(NETLIST_DIR)/case.f --out $(abspath $(NETLIST_DIR)/case) | tee $(NETLIST_DIR)/case.log

netlist-reset: $(NETLIST_DIR)/netlist.f
	@{ cat $<; echo dv/netlist/tb_reset.sv; } > $(NETLIST_DIR)/reset.f
	@echo "reset from unknown flops on the netlist of $(NETLIST_SYNTH)"
	@status=0; $(SIM_NETLIST) -f $(NETLIST_DIR)/reset.f --top tb_reset $(PARAMS_small) \
	  > $(NETLIST_DIR)/reset.log 2>&1 || status=$$?; \
	grep -E '$(SIM_ERROR_LINE)' $(NETLIST_DIR)/reset.log | head -20; \
	if [ $$status -ne 0 ]; then echo "netlist-reset: exit status $$status, see $(NETLIST_DIR)/reset.log"; exit 1; fi; \
	if grep -Eq '$(SIM_ERROR_LINE)' $(NETLIST_DIR)/reset.log; then echo "netlist-reset: errors in $(NETLIST_DIR)/reset.log"; exit 1; fi; \
	grep -qx PASS $(NETLIST_DIR)/reset.log || { echo "netlist-reset: no PASS line in $(NETLIST_DIR)/reset.log"; exit 1; }; \
	echo PASS

# equivalence of a unit's synthesized netlist with its RTL. the units that
# synthesis keeps in modules (tmg_lane, tmg_ro) are proved module by module,
# the others in one check.
equiv-synth: $(if $(UNIT_MODULE),equiv-synth-$(UNIT_MODULE))
	@test -n "$(UNIT)" || { echo "usage: make equiv-synth UNIT=<name>"; exit 1; }

equiv-synth-%: synth-% FORCE
	@echo "equivalence check of the synthesized $*"
	@$(call EQUIV,$(SYNTH_DIR)/$*,-,$(call RUN_TOP,$*))

# formal proofs. a proof is dv/formal/<dir>/<name>.sby, or one task of it,
# named <dir>/<name>@<task>. one that fails, errors or runs past the time-out
# fails the target.
FORMAL_DIR := $(OUT)/formal
FORMAL_TIMEOUT ?= 1200
sby_tasks = $(shell awk '/^\[/ { tasks = ($$0 == "[tasks]"); next } tasks && NF { sub(":", "", $$1); print $$1 }' $(1))
FORMAL_PROOFS := $(foreach file,$(wildcard dv/formal/*/*.sby),$(patsubst dv/formal/%,%,$(or \
	$(addprefix $(basename $(file))@,$(call sby_tasks,$(file))),$(basename $(file)))))

.PHONY: formal
formal: $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result)
	@cat $^; passed=$$(grep -c '^PASS' $^ /dev/null | awk -F: '{ n += $$2 } END { print n + 0 }'); \
	echo "$$passed passed, $$(($(words $^) - passed)) failed"; test $$passed -eq $(words $^) -a $$passed -gt 0

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@scripts/formal.sh $* $(@:.result=) $(FORMAL_TIMEOUT) > $@ || true

# coverage. the tests of make test run again in Verilator with line, branch
# and user coverage, scripts/cov_sim.sh standing in for the simulator. the
# package and the bound checkers are not counted. the model's checks run no
# RTL and the measured targets run in make test alone.
COV_DIR := $(OUT)/coverage
COV_SIM := scripts/cov_sim.sh
COV_FILES := $(filter-out rtl/tmg_pkg.sv %_chk.sv,$(shell grep -h '^rtl/.*\.sv$$' rtl/tmg_common.f))
COV_TESTS := $(filter-out model/% target/%,$(TESTS))

# the top-level models take longest to build, so a seed of each build starts
# ahead of the unit testbenches
COV_FIRST := $(firstword $(filter random/large-%,$(COV_TESTS))) \
	$(firstword $(filter random/small-%,$(COV_TESTS)))
COV_ORDER := $(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_TESTS))

.PHONY: coverage
coverage: $(COV_ORDER:%=$(COV_DIR)/%.result)
	@test -n "$(RANDOM)" || { echo "no random seeds in $(RANDOM_SEEDS)"; exit 1; }
	@$(call REPORT,$(COV_TESTS),$(COV_DIR),verilator); status=$$?; \
	rm -f $(COV_DIR)/merged.dat; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$(find $(COV_DIR) -name '*.dat' ! -name 'V*.dat') || status=1; \
	python3 scripts/coverage.py $(COV_DIR)/merged.dat --files $(COV_FILES) \
	  --exclude dv/coverage_exclude.txt --report $(COV_DIR)/report.txt || status=1; \
	exit $$status

$(COV_DIR)/%.result: ERROR_LINE = ^(\[[0-9]+\] )?%(Error|Fatal)|^(ERROR|FATAL)\b

# the unit testbenches wait for top.clean too, so that the seeds of COV_FIRST
# take the first job slots
$(COV_DIR)/unit/%.result: $(COV_DIR)/top.clean FORCE
	@rm -rf $(COV_DIR)/unit/$* && mkdir -p $(@D)
	@status=0; { $(call UNIT_VECTORS,$*,$(COV_DIR)/unit/$*/vectors) SEED=$(SEED) $(COV_SIM) $(COV_DIR)/unit/$* \
	  -f dv/unit/$*/tb.f --top tb $(call UNIT_PLUSARGS,$*,$(COV_DIR)/unit/$*/vectors) $(UNIT_SEED); } \
	  > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

# the top-level model is built once per build and shared by the cases,
# directed tests and random seeds of that build
$(COV_DIR)/case/%.result: $(COV_DIR)/top.clean FORCE
	@mkdir -p $(@D)/$*
	@status=0; SEED=$(SEED) TMG_SIM="$(COV_SIM) $(abspath $(COV_DIR)/top)" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) dv/tests/cases/$*.tmg > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

$(COV_DIR)/directed/%.result: $(COV_DIR)/top.clean FORCE
	@mkdir -p $(@D)/$*
	@status=0; SEED=$(SEED) TMG_SIM="$(COV_SIM) $(abspath $(COV_DIR)/top)" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) --directed $* > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

$(COV_DIR)/directed-small/%.result: $(COV_DIR)/top.clean FORCE
	@mkdir -p $(@D)/$*
	@status=0; SEED=$(SEED) TMG_SIM="$(COV_SIM) $(abspath $(COV_DIR)/top)" TMG_OUT=$(abspath $(@D)/$*) \
	  python3 $(CASE_RUNNER) --directed $* --build small > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

$(COV_DIR)/random/%.result: $(COV_DIR)/top.clean FORCE
	@mkdir -p $(@D)/$*
	@status=0; SEED=$(word 2,$(subst -, ,$*)) TMG_SIM="$(COV_SIM) $(abspath $(COV_DIR)/top)" \
	  TMG_OUT=$(abspath $(@D)/$*) python3 $(RANDOM_RUNNER) $* > $(@:.result=.log) 2>&1 || status=$$?; \
	$(JUDGE)

$(COV_DIR)/top.clean: FORCE
	@rm -rf $(COV_DIR)/top && mkdir -p $(COV_DIR) && touch $@

# mutants. dv/mutants/table.csv holds the faults, drawn once by
# scripts/mutants.py draw. the rows of the units listed here are run, each on
# its own copy of the tree, against the test named in its row.
MUTANT_UNITS ?= env exec fb fetch frame host lane mix nco pd ro sched tq xt
MUTANT_TIMEOUT ?= 600

.PHONY: mutants
mutants:
	@python3 scripts/mutants.py run --table dv/mutants/table.csv --units "$(MUTANT_UNITS)" \
	  --out $(OUT)/mutants --timeout $(MUTANT_TIMEOUT) --sim-seed $(SEED)

# targets of the requirements, each run prints its figure and PASS or FAIL;
# make test runs them too. the share run observes dispatch at the
# scheduler's issue port by name.
.PHONY: $(MEASURED)
$(filter-out feedback-spent share,$(MEASURED)):
	@TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" python3 scripts/measure.py $@ --out $(OUT)

# the share of straight-line code and timer wakes, and the share of threads
# in loops on each build, each with its own verdict
share:
	@status=0; for target in share share-loops share-loops-small; do \
	  TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" python3 scripts/measure.py $$target --out $(OUT) || status=1; \
	done; exit $$status

# both share tables of a woken thread that has used its share, each with its
# own verdict
feedback-spent:
	@status=0; for target in feedback-spent feedback-spent-full; do \
	  TMG_SIM="$(SIM) $(call SIM_RANDOM_START,$(TOP))" python3 scripts/measure.py $$target --out $(OUT) || status=1; \
	done; exit $$status

# power. each block is synthesized flat and runs its own testbench in
# dv/power, one instance busy and one idle, and the flops of both are counted
# over one window of cycles. the timing tool then reports the power of each
# from the same activity, at the typical corner. the lane plays, and the
# readout lane acquires all eight tones. a third lane plays the same pulses
# through a non-identity predistorter set and is judged against the idle one
# as well.
POWER_DIR := $(OUT)/power
POWER_BLOCKS := lane ro
POWER_TOP_lane := tmg_lane
POWER_TOP_ro := tmg_ro
POWER_TB_lane := dv/power/tb.sv
POWER_TB_ro := dv/power/tb_ro.sv
POWER_BUSY_lane := playing
POWER_BUSY_ro := acquiring
POWER_BUSY_SCOPE_lane := tb/u_play
POWER_BUSY_SCOPE_ro := tb/u_acquire
POWER_ALSO_lane := --also tb/u_predistort predistorting
POWER_WINDOW_START_lane := 600
POWER_WINDOW_START_ro := 1000
POWER_WINDOW_CYCLES := 2000
POWER_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
POWER_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
	fakeram7_128x64.lib fakeram_256x128.lib)
POWER_NETLIST = $(POWER_DIR)/$(1)/synth/$(POWER_TOP_$(1)).v
POWER_NETLISTS := $(foreach block,$(POWER_BLOCKS),$(call POWER_NETLIST,$(block)))

# one block, $(1) lane or ro. the simulation, its check and the report each
# stop the block's run with a message.
define POWER_RUN
{ dir=$(POWER_DIR)/$(1); rm -f $$dir/result.txt; \
  { echo rtl/tmg_pkg.sv; echo $(POWER_TB_$(1)); echo $(call POWER_NETLIST,$(1)); grep -v ICG rtl/tmg_macros.f; \
    printf '%s\n' $(POWER_CELLS); } > $$dir/netlist.f && \
  echo "simulation of the $(POWER_TOP_$(1)) netlist in $$dir" && \
  { SEED=$(SEED) tools/power_sim.sh $$dir/netlist.f $$dir/activity.saif $(POWER_WINDOW_START_$(1)) \
      $(POWER_WINDOW_CYCLES) > $$dir/sim.log 2>&1 || { tail -20 $$dir/sim.log; false; }; } && \
  { grep -qx PASS $$dir/sim.log || { echo "power: $(1) testbench failed, see $$dir/sim.log"; false; }; } && \
  python3 scripts/power.py --netlist $(call POWER_NETLIST,$(1)) --top $(POWER_TOP_$(1)) \
    --saif $$dir/activity.saif --busy $(POWER_BUSY_SCOPE_$(1)) \
    --busy-name $(POWER_BUSY_$(1)) $(POWER_ALSO_$(1)) --sdc syn/tmg.sdc --lib $(POWER_LIBS) \
    --out $$dir --sta "$(POWER_STA)"; }
endef

# every block is measured and judged, also after another has failed
.PHONY: power
power: $(POWER_NETLISTS)
	@test -n "$(POWER_CELLS)" || { echo "power: no cell models under FLOW_HOME"; exit 1; }
	@status=0; $(foreach block,$(POWER_BLOCKS),$(call POWER_RUN,$(block)) || status=1;) \
	  python3 scripts/power.py --summary $(addprefix $(POWER_DIR)/,$(POWER_BLOCKS)) || status=1; \
	  exit $$status

# the activity is matched to the flops of a flat netlist, so no module is kept
$(POWER_NETLISTS): $(POWER_DIR)/%.v: $(shell grep '^rtl/.*\.sv$$' rtl/tmg_common.f) rtl/tmg_large.f \
	tools/synth.tcl syn/tmg.sdc
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synthesis of $(notdir $*) into $(@D)"
	@env -u SYNTH_KEEP_$(notdir $*) $(call SYNTH,$(notdir $*),rtl/tmg_large.f,$(@D)) > $(@D)/synth.log 2>&1 \
	  || { tail -20 $(@D)/synth.log; exit 1; }

clean:
	rm -rf $(OUT)
