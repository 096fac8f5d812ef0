# ============================================================================
# Makefile : lint, elaboration, simulation, model checks and synthesis
# ============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c

BUILD        := build
TOP          := sal_home_node
RTL_LIST     := rtl/sal_home_node.f
TB_LIST      := dv/sal_tb.f
TESTLIST     := dv/tests/testlist
WAIVERS      := rtl/lint/verilator.vlt

SIZE         ?= full
JOBS         ?= $(shell nproc)
NUM_CORES    ?= 2
TEST_TIMEOUT := 600

LAYOUT_PARAMS := NUM_TRACKERS=16 NUM_RESERVED=4 SF_SETS=256

SIM_DIR      := $(BUILD)/sim
LOG_DIR      := $(SIM_DIR)/logs
ELAB_DIR     := $(BUILD)/elab
SYN_DIR      := $(abspath $(BUILD))/syn-$(SIZE)
FORMAL_DIR   := $(abspath $(BUILD))/formal

require = command -v $(1) > /dev/null || { echo "error: $(1) is not on PATH" >&2; exit 1; }

.PHONY: lint elab test coverage formal mutants model synth pnr gate clean run-tests run-coverage-tests

# ============================================================================
# Lint
# ============================================================================

VERILATOR_LINT := verilator --lint-only --quiet-stats -Wall --top-module $(TOP) $(WAIVERS) -f $(RTL_LIST)
SLANG_LINT     := slang --quiet -Werror --top $(TOP) -f $(RTL_LIST)

# The testbench is linted with Verilator's default warnings, which leave out
# the style group (unused, undriven and naming) that -Wall adds.
lint:
	@$(call require,verilator)
	@$(call require,slang)
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) $(addprefix -G,$(LAYOUT_PARAMS))
	$(SLANG_LINT)
	$(SLANG_LINT) $(addprefix -G ,$(LAYOUT_PARAMS))
	verilator --lint-only --quiet-stats --timing --top-module sal_tb $(WAIVERS) -f $(TB_LIST)

# ============================================================================
# Elaboration checks
# ============================================================================

# A variable that nothing drives reaches Yosys as a buffer from an all-x
# constant, which check does not report, so such buffers are listed here.
elab:
	@$(call require,yosys)
	@mkdir -p $(ELAB_DIR)
	yosys -q -l $(ELAB_DIR)/elab.log \
	  -p 'read_slang -D SYNTHESIS --top $(TOP) -f $(RTL_LIST); script rtl/lint/elab.ys' \
	  -p 'write_rtlil $(ELAB_DIR)/$(TOP).il'
	@awk '/^ *cell \$$buf /            { in_buffer = 1; from_x = 0 } \
	      /^ *end$$/                    { in_buffer = 0 } \
	      in_buffer && /connect \\A / && /[0-9]+'"'"'[01xz]*x/ { from_x = 1 } \
	      in_buffer && from_x && /connect \\Y / { print "error: undriven " $$3 $$4; found++ } \
	      END { exit found > 0 }' $(ELAB_DIR)/$(TOP).il
	yosys -q -l $(ELAB_DIR)/ready.log \
	  -p 'read_slang -D SYNTHESIS --top sal_ingress -f $(RTL_LIST); script rtl/lint/ready.ys'
	@echo "elab: no latch, loop, initial value, undriven or multiply driven net"
	@echo "elab: no path from a requester VALID to AR or AW READY"

# ============================================================================
# Simulation
# ============================================================================

VERILATOR_SIM := verilator --binary --quiet-build --quiet-stats --timing --assert -j $(JOBS) \
                 --x-initial unique --x-assign unique --top-module sal_tb \
                 -Mdir $(SIM_DIR) -o Vsal_tb $(WAIVERS) -f $(TB_LIST)

# Testlist lines are "name seed [known-issue]" with # comments
TESTLIST_AWK := '{ sub(/\#.*/, "") } NF >= 2'

test:
	@$(call require,verilator)
	@test -s $(TESTLIST) || { echo "error: $(TESTLIST) is missing or empty" >&2; exit 1; }
	@mkdir -p $(SIM_DIR)
	$(VERILATOR_SIM)
	@rm -rf $(LOG_DIR)
	@mkdir -p $(LOG_DIR)
	@tests=$$(awk $(TESTLIST_AWK)' { print $$1 "." $$2 }' $(TESTLIST)); \
	  test -n "$$tests" || { echo "error: $(TESTLIST) lists no test" >&2; exit 1; }; \
	  $(MAKE) --no-print-directory -j$(JOBS) run-tests TESTS="$$tests"
	@awk $(TESTLIST_AWK)' { \
	    result = "$(LOG_DIR)/" $$1 "." $$2 ".result"; status = "MISSING"; \
	    if ((getline status < result) <= 0) status = "MISSING"; close(result); \
	    if (status == "PASS") passed++; \
	    else if ($$3 == "known-issue") { skipped++; print "known issue: " $$1 " seed " $$2 " (" status ")" } \
	    else { failed++; print "failed: " $$1 " seed " $$2 " (" status "), log $(LOG_DIR)/" $$1 "." $$2 ".log" } \
	  } END { \
	    summary = passed + 0 " passed, " failed + 0 " failed"; \
	    if (skipped) summary = summary ", " skipped " skipped"; \
	    print summary; exit failed > 0 }' $(TESTLIST)

run-tests: $(addprefix $(LOG_DIR)/,$(addsuffix .result,$(TESTS)))

# Verilator's own status lines start with "- " and are not test output
$(LOG_DIR)/%.result:
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); log=$(LOG_DIR)/$*.log; \
	  rc=0; timeout -k 10 $(TEST_TIMEOUT) $(SIM_DIR)/Vsal_tb +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet > $$log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^- ' $$log | tail -n 1 || true); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then status=PASS; \
	  elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=TIMEOUT; \
	  else status=FAIL; fi; \
	  echo $$status > $@; \
	  printf '%-8s %s seed %s\n' $$status $$name $$seed

# ============================================================================
# Coverage
# ============================================================================

COV_DIR      := $(BUILD)/coverage
COV_SIM_DIR  := $(COV_DIR)/sim
COV_LOG_DIR  := $(COV_DIR)/logs
COV_DATA_DIR := $(COV_DIR)/data
COV_LIST     := dv/coverage/sal_coverage.f
COV_EXCLUDE  := dv/coverage/exclusions.tsv
COV_TARGET   := 90

VERILATOR_COV := verilator --binary --quiet-build --quiet-stats --timing --assert -j $(JOBS) \
                 --x-initial unique --x-assign unique --top-module sal_tb \
                 --coverage-line --coverage-user \
                 -Mdir $(COV_SIM_DIR) -o Vsal_tb $(WAIVERS) -f $(COV_LIST)

# Every test of the list runs, known issues included, and each run writes its
# own database. A failing test that is not a known issue fails the target,
# but its coverage is still merged so the figures can be read.
coverage:
	@$(call require,verilator)
	@$(call require,verilator_coverage)
	@$(call require,python3)
	@test -s $(TESTLIST) || { echo "error: $(TESTLIST) is missing or empty" >&2; exit 1; }
	@test -f $(COV_EXCLUDE) || { echo "error: $(COV_EXCLUDE) is missing" >&2; exit 1; }
	@mkdir -p $(COV_SIM_DIR)
	$(VERILATOR_COV)
	@rm -rf $(COV_LOG_DIR) $(COV_DATA_DIR)
	@mkdir -p $(COV_LOG_DIR) $(COV_DATA_DIR)
	@tests=$$(awk $(TESTLIST_AWK)' { print $$1 "." $$2 }' $(TESTLIST)); \
	  test -n "$$tests" || { echo "error: $(TESTLIST) lists no test" >&2; exit 1; }; \
	  $(MAKE) --no-print-directory -j$(JOBS) run-coverage-tests TESTS="$$tests"
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA_DIR)/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@rc=0; python3 dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --holes $(COV_DIR)/holes.txt || rc=$$?; \
	  awk $(TESTLIST_AWK)' { \
	    result = "$(COV_LOG_DIR)/" $$1 "." $$2 ".result"; status = "MISSING"; \
	    if ((getline status < result) <= 0) status = "MISSING"; close(result); \
	    if (status != "PASS" && $$3 != "known-issue") { failed++; print "failed: " $$1 " seed " $$2 " (" status ")" } \
	    data = "$(COV_DATA_DIR)/" $$1 "." $$2 ".dat"; \
	    if (status == "PASS" && system("test -s " data) != 0) { failed++; print "error: no database from " $$1 " seed " $$2 } \
	  } END { exit failed > 0 }' $(TESTLIST) || rc=1; \
	  exit $$rc

run-coverage-tests: $(addprefix $(COV_LOG_DIR)/,$(addsuffix .result,$(TESTS)))

$(COV_LOG_DIR)/%.result:
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); log=$(COV_LOG_DIR)/$*.log; \
	  rc=0; timeout -k 10 $(TEST_TIMEOUT) $(COV_SIM_DIR)/Vsal_tb +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet \
	    +verilator+coverage+file+$(COV_DATA_DIR)/$*.dat > $$log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^- ' $$log | tail -n 1 || true); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then status=PASS; \
	  elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=TIMEOUT; \
	  else status=FAIL; fi; \
	  echo $$status > $@; \
	  printf '%-8s %s seed %s\n' $$status $$name $$seed

# ============================================================================
# Formal
# ============================================================================

# Each task of the sby file runs in its own sby call, JOBS at a time, so that
# the timeout of a task counts from its own start and not from the start of
# the whole run. sby fails a task that ends in any status other than the one it
# expects, and the table below is read back from the task folders, so a task
# that never ran shows as MISSING and fails the target.
FORMAL_TASKS = $(shell awk '/^\[/ { section = $$1; next } section == "[tasks]" && NF { print $$1 }' formal/sal_home_node.sby)

formal:
	@$(call require,sby)
	@$(call require,yosys-smtbmc)
	@$(call require,yices-smt2)
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@start=$$SECONDS; rc=0; \
	  printf '%s\n' $(FORMAL_TASKS) | \
	    xargs -P $(JOBS) -I {} sh -c \
	      'cd formal && exec sby -d $(FORMAL_DIR)/sal_{} sal_home_node.sby {} > $(FORMAL_DIR)/{}.log 2>&1' \
	    || rc=$$?; \
	  awk -v dir=$(FORMAL_DIR) -v sby_rc=$$rc -v total=$$((SECONDS - start)) \
	    -f formal/report.awk formal/sal_home_node.sby

# ============================================================================
# Mutants
# ============================================================================

# Each row of dv/mutants/table.tsv is built and run on its own, JOBS rows at once
mutants:
	@$(call require,verilator)
	dv/mutants/run.sh $(BUILD) $(JOBS)

# ============================================================================
# Model checking
# ============================================================================

model:
	@$(call require,rumur)
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model all

# ============================================================================
# Synthesis
# ============================================================================

synth:
	@$(call require,yosys)
	@$(call require,openroad)
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(SYN_DIR) SAL_ROOT=$(CURDIR) SAL_RTL_LIST=$(RTL_LIST) SIZE=$(SIZE) \
	  NUM_CORES=$(NUM_CORES) synth synth-report
	syn/report.sh $(SYN_DIR) $(TOP)

# ============================================================================
# Gate-level test of the block
# ============================================================================

# The layout-size netlist of make synth SIZE=layout runs one top-level test in
# Verilator and the reset check in Icarus, with the platform's cell models and
# the macro models of dv/gate. For the test its top module is renamed and
# wrapped in dv/gate/sal_home_node.sv, which takes the testbench's parameters,
# and SAL_GATE drops the bound properties.
GATE_DIR     := $(abspath $(BUILD))/gate
GATE_NETLIST := $(abspath $(BUILD))/syn-layout/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_MACROS  := $(wildcard dv/gate/fake*.sv)
GATE_TEST    := gate_mixed
GATE_SEED    := 1

gate:
	@$(call require,verilator)
	@$(call require,iverilog)
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "error: no netlist, run make synth SIZE=layout first" >&2; exit 1; }
	@test -n "$(GATE_MACROS)" || { echo "error: no macro models in dv/gate" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed 's#^-f $(RTL_LIST)$$#rtl/sal_pkg.sv#' $(TB_LIST) > $(GATE_DIR)/sal_gate_tb.f
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/$(TOP)_netlist.v
	verilator --binary --quiet-build --quiet-stats --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint \
	  --x-initial unique --x-assign unique --top-module sal_tb -DSAL_GATE \
	  -Mdir $(GATE_DIR)/sim -o Vsal_tb $(WAIVERS) -f $(GATE_DIR)/sal_gate_tb.f dv/gate/$(TOP).sv \
	  $(GATE_DIR)/$(TOP)_netlist.v $(GATE_MACROS) $(GATE_MODELS)/*RVT*.v $(GATE_MODELS)/empty.v \
	  > $(GATE_DIR)/build.log 2>&1 || { echo "error: gate testbench build fails, log $(GATE_DIR)/build.log" >&2; exit 1; }
	iverilog -g2012 -o $(GATE_DIR)/reset.vvp -s $(TOP)_gate_tb dv/gate/$(TOP)_gate_tb.sv \
	  $(GATE_NETLIST) $(GATE_MACROS) $(GATE_MODELS)/*RVT*.v $(GATE_MODELS)/empty.v \
	  > $(GATE_DIR)/reset.log 2>&1 || { echo "error: reset testbench build fails, log $(GATE_DIR)/reset.log" >&2; exit 1; }
	@rc=0; \
	  timeout -k 10 3600 $(GATE_DIR)/sim/Vsal_tb +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) +verilator+quiet \
	    > $(GATE_DIR)/test.log 2>&1 || true; \
	  if [ "$$(grep -v '^- ' $(GATE_DIR)/test.log | tail -n 1)" = "TEST PASSED" ]; then \
	    echo "gate: $(GATE_TEST) seed $(GATE_SEED) passes"; \
	  else \
	    echo "error: $(GATE_TEST) fails on the netlist, log $(GATE_DIR)/test.log" >&2; rc=1; \
	  fi; \
	  vvp -n $(GATE_DIR)/reset.vvp >> $(GATE_DIR)/reset.log 2>&1 || true; \
	  if [ "$$(tail -n 2 $(GATE_DIR)/reset.log | head -n 1)" = "TEST PASSED" ]; then \
	    echo "gate: reset from X leaves every control output known and idle"; \
	  else \
	    echo "error: reset check fails on the netlist, log $(GATE_DIR)/reset.log" >&2; rc=1; \
	  fi; \
	  exit $$rc

# ============================================================================
# Layout
# ============================================================================

# Each unit runs the whole flow in its own folder at layout size. A unit whose
# flow stops fails the target but is still reported, and the next unit starts. A unit with a testbench in dv/gate then simulates its
# routed netlist in Icarus, starting from X.
PNR_DIR      := $(abspath $(BUILD))/pnr
GATE_MODELS  := $${FLOW_HOME}/platforms/asap7/verilog/stdcell
LAYOUT_UNITS := $(shell sed -n 's/^LAYOUT_UNITS *= *//p' syn/config.mk)
UNIT         ?= $(LAYOUT_UNITS)

pnr:
	@$(call require,yosys)
	@$(call require,openroad)
	@$(call require,iverilog)
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@rc=0; \
	  for unit in $(UNIT); do \
	    work=$(PNR_DIR)/$$unit; mkdir -p $$work; \
	    echo "pnr: $$unit, log $$work/flow.log"; \
	    $(MAKE) -C $$work -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	      WORK_HOME=$$work SAL_ROOT=$(CURDIR) SAL_RTL_LIST=$(RTL_LIST) SIZE=layout UNIT=$$unit \
	      NUM_CORES=$(NUM_CORES) finish > $$work/flow.log 2>&1 \
	      || { echo "error: the flow stopped for $$unit" >&2; rc=1; }; \
	    syn/pnr_report.sh $$work $$unit || rc=1; \
	    test -f dv/gate/$${unit}_gate_tb.sv || continue; \
	    iverilog -g2012 -o $$work/gate.vvp -s $${unit}_gate_tb dv/gate/$${unit}_gate_tb.sv \
	      $$work/results/asap7/$$unit/base/6_final.v $(GATE_MODELS)/*RVT*.v $(GATE_MODELS)/empty.v \
	      > $$work/gate.log 2>&1 && vvp -n $$work/gate.vvp >> $$work/gate.log 2>&1; \
	    if [ "$$(tail -n 2 $$work/gate.log | head -n 1)" = "TEST PASSED" ]; then \
	      echo "gate: $$unit passes"; \
	    else \
	      echo "error: gate-level simulation of $$unit fails, log $$work/gate.log" >&2; rc=1; \
	    fi; \
	  done; \
	  exit $$rc

clean:
	rm -rf $(BUILD)
