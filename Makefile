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

.PHONY: lint elab test coverage formal mutants model synth pnr gate budget clean run-tests \
        $(addprefix lint-,$(LINT_STEPS))

# ============================================================================
# Lint
# ============================================================================

VERILATOR_LINT := verilator --lint-only --quiet-stats -Wall --top-module $(TOP) $(WAIVERS) -f $(RTL_LIST)
SLANG_LINT     := slang --quiet -Werror --top $(TOP) -f $(RTL_LIST)

# Each shipped build is linted, and the one-way filter of the victim proofs
# with it. The steps run side by side, JOBS at a time.
LINT_STEPS := verilator-full verilator-one-way testbench verilator-layout slang-full slang-layout \
              slang-one-way

lint:
	@$(call require,verilator)
	@$(call require,slang)
	@$(MAKE) --no-print-directory -j$(JOBS) -O $(addprefix lint-,$(LINT_STEPS))

lint-verilator-full:
	$(VERILATOR_LINT)

lint-verilator-layout:
	$(VERILATOR_LINT) $(addprefix -G,$(LAYOUT_PARAMS))

lint-verilator-one-way:
	$(VERILATOR_LINT) -GSF_WAYS=1

lint-slang-full:
	$(SLANG_LINT)

lint-slang-layout:
	$(SLANG_LINT) $(addprefix -G ,$(LAYOUT_PARAMS))

lint-slang-one-way:
	$(SLANG_LINT) -G SF_WAYS=1

# The testbench is linted with Verilator's default warnings, which leave out
# the style group (unused, undriven and naming) that -Wall adds.
lint-testbench:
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

# The C++ is compiled at -O1, which takes two thirds of the CPU time of
# Verilator's default -Os for the coverage build and runs the tests as fast
VERILATOR_TB := verilator --binary --quiet-build --quiet-stats --timing --assert -j $(JOBS) \
                --x-initial unique --x-assign unique --top-module sal_tb -o Vsal_tb $(WAIVERS) \
                -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# Testlist lines are "name seed [known-issue] [PARAMETER=value ...]" with #
# comments. The parameters of a line are passed to sal_tb, and the tests that
# share them share one build, in the folder of the plain build with the
# parameters appended (build/sim-SF_WAYS_1). The awk prefix below sets key to
# the path of a test's result and log below the log folder.
TESTLIST_AWK := '{ sub(/\#.*/, ""); known = 0; config = ""; \
                   for (field = 3; field <= NF; field++) \
                     if ($$field == "known-issue") known = 1; \
                     else if ($$field ~ /^[A-Z_]+=[0-9]+$$/) config = config (config == "" ? "" : "-") $$field; \
                   gsub(/=/, "_", config); key = (config == "" ? "" : config "/") $$1 "." $$2 } NF >= 2'

# Builds every testbench that the test list needs, side by side. A build with
# parameters serves only a few short tests, so its C++ is compiled without
# optimization, which takes a fraction of the time.
# Arguments: build folder, file list, extra Verilator options.
define build_testbenches
  @test -s $(TESTLIST) || { echo "error: $(TESTLIST) is missing or empty" >&2; exit 1; }
  @configs=$$(awk $(TESTLIST_AWK)' { print config == "" ? "-" : config }' $(TESTLIST) | sort -u); \
    test -n "$$configs" || { echo "error: $(TESTLIST) lists no test" >&2; exit 1; }; \
    pids=(); \
    for config in $$configs; do \
      folder=$(1); params=""; \
      if [ "$$config" != "-" ]; then \
        folder=$(1)-$$config; params=$$(echo "$$config" | tr - '\n' | sed 's/^\([A-Z_]*\)_/-G\1=/'); \
        params="$$params -CFLAGS -O0"; \
      fi; \
      mkdir -p $$folder; \
      echo "$(VERILATOR_TB) $(3) -Mdir $$folder" $$params "-f $(2)"; \
      $(VERILATOR_TB) $(3) -Mdir $$folder $$params -f $(2) & pids+=($$!); \
    done; \
    rc=0; for pid in "$${pids[@]}"; do wait $$pid || rc=1; done; exit $$rc
endef

# Runs every test of the list, known issues included, JOBS at a time.
# Arguments: build folder, log folder, coverage data folder or empty.
define run_testlist
  @rm -rf $(2)
  @mkdir -p $(2)
  @tests=$$(awk $(TESTLIST_AWK)' { print key }' $(TESTLIST)); \
    $(MAKE) --no-print-directory -j$(JOBS) run-tests TESTS="$$tests" \
      RUN_BUILD=$(1) RUN_LOGS=$(2) RUN_DATA=$(3)
endef

# A test passes when its last line of output is TEST PASSED and it exits with
# 0. A test that does not pass fails the target unless it is a known issue.
# The figures that the tests measure and check against their targets are
# printed after the list. Argument: log folder.
define check_results
  { grep -rh --include='*.log' '(make test)' $(1) | sed 's/ (make test)$$//' || true; \
    awk $(TESTLIST_AWK)' { \
      result = "$(1)/" key ".result"; status = "MISSING"; \
      if ((getline status < result) <= 0) status = "MISSING"; close(result); \
      if (status == "PASS") passed++; \
      else if (known) { skipped++; print "known issue: " key " (" status ")" } \
      else { failed++; print "failed: " key " (" status "), log $(1)/" key ".log" } \
    } END { \
      summary = passed + 0 " passed, " failed + 0 " failed"; \
      if (skipped) summary = summary ", " skipped " skipped"; \
      print summary; exit failed > 0 }' $(TESTLIST); }
endef

test:
	@$(call require,verilator)
	$(call build_testbenches,$(SIM_DIR),$(TB_LIST))
	$(call run_testlist,$(SIM_DIR),$(LOG_DIR))
	@$(call check_results,$(LOG_DIR))

run-tests: $(addprefix $(RUN_LOGS)/,$(addsuffix .result,$(TESTS)))

# Verilator's own status lines start with "- " and are not test output
$(RUN_LOGS)/%.result:
	@name=$(basename $(notdir $*)); seed=$(patsubst .%,%,$(suffix $*)); log=$(RUN_LOGS)/$*.log; \
	  config=$(patsubst %/,%,$(dir $*)); build=$(RUN_BUILD); \
	  if [ "$$config" != "." ]; then build=$$build-$$config; mkdir -p $(RUN_LOGS)/$$config; fi; \
	  rc=0; timeout -k 10 $(TEST_TIMEOUT) $$build/Vsal_tb +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet \
	    $(if $(RUN_DATA),+verilator+coverage+file+$(RUN_DATA)/$(subst /,.,$*).dat) > $$log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^- ' $$log | tail -n 1 || true); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then status=PASS; \
	  elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=TIMEOUT; \
	  else status=FAIL; fi; \
	  echo $$status > $@; \
	  printf '%-8s %s seed %s%s\n' $$status $$name $$seed "$$( [ "$$config" = . ] || echo " ($$config)")"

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

# The coverage build runs and checks the test list exactly as make test does,
# so CI runs the list once, here. Each run writes its own database. A failing
# test still has its coverage merged so that the figures can be read.
coverage:
	@$(call require,verilator)
	@$(call require,verilator_coverage)
	@$(call require,python3)
	@test -f $(COV_EXCLUDE) || { echo "error: $(COV_EXCLUDE) is missing" >&2; exit 1; }
	$(call build_testbenches,$(COV_SIM_DIR),$(COV_LIST),--coverage-line --coverage-user)
	@rm -rf $(COV_DATA_DIR)
	@mkdir -p $(COV_DATA_DIR)
	$(call run_testlist,$(COV_SIM_DIR),$(COV_LOG_DIR),$(COV_DATA_DIR))
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA_DIR)/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@rc=0; python3 dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --holes $(COV_DIR)/holes.txt || rc=1; \
	  awk $(TESTLIST_AWK)' { \
	    result = "$(COV_LOG_DIR)/" key ".result"; name = key; gsub(/\//, ".", name); \
	    status = ""; getline status < result; close(result); \
	    if (status == "PASS" && system("test -s $(COV_DATA_DIR)/" name ".dat") != 0) { \
	      failed++; print "error: no database from " key } \
	  } END { exit failed > 0 }' $(TESTLIST) || rc=1; \
	  $(call check_results,$(COV_LOG_DIR)) || rc=1; \
	  exit $$rc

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

# The rows of dv/mutants/table.tsv that name a test share one testbench build,
# and their tests and the proofs run JOBS at once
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

# The layout-size netlist of make synth SIZE=layout runs the test gate_mixed
# in Verilator and the reset check from X in Icarus. For the test, Yosys reads
# the cell functions from the worst-case Liberty files of the flow, flattens
# the netlist into plain gates and flops, and renames its top module, which
# dv/gate/sal_home_node.sv then wraps to take the testbench's parameters.
# Verilator does not compile the platform's cell models in reasonable time
# and memory at this size. The reset check needs their X behaviour, so it
# reads them and the netlist as synthesized. The macros stay black boxes and
# take the models of dv/gate. SAL_GATE drops the bound properties.
GATE_DIR     := $(abspath $(BUILD))/gate
GATE_NETLIST ?= $(abspath $(BUILD))/syn-layout/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_MACROS  := $(wildcard dv/gate/fake*.sv)
GATE_TEST    := gate_mixed
GATE_SEED    := 1
GATE_TIMEOUT := 1800

gate:
	@$(call require,yosys)
	@$(call require,verilator)
	@$(call require,iverilog)
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "error: no netlist, run make synth SIZE=layout first" >&2; exit 1; }
	@test -n "$(GATE_MACROS)" || { echo "error: no macro models in dv/gate" >&2; exit 1; }
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)

# Cell functions from the flow's own Liberty files
	@libs=$$($(MAKE) -s --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	    WORK_HOME=$(GATE_DIR)/flow SAL_ROOT=$(CURDIR) SIZE=layout print-WC_LIB_FILES | \
	    sed -n 's/^WC_LIB_FILES: //p'); \
	  test -n "$$libs" || { echo "error: the flow names no Liberty files" >&2; exit 1; }; \
	  for lib in $$libs; do \
	    case $$(basename $$lib) in \
	      fake*) echo "read_liberty -lib $$lib" ;; \
	      *)     echo "read_liberty -ignore_miss_func $$lib" ;; \
	    esac; \
	  done > $(GATE_DIR)/liberty.ys

# Flat netlist of gates and flops
	@echo "yosys: flatten $(GATE_NETLIST)"
	@start=$$SECONDS; yosys -q -l $(GATE_DIR)/flatten.log \
	  -p 'script $(GATE_DIR)/liberty.ys; read_verilog $(GATE_NETLIST)' \
	  -p 'hierarchy -check -top $(TOP); setattr -mod -unset keep_hierarchy; flatten' \
	  -p 'hierarchy -top $(TOP); opt_clean; rename $(TOP) $(TOP)_netlist' \
	  -p 'write_verilog -noattr $(GATE_DIR)/$(TOP)_netlist.v' \
	  || { echo "error: the netlist does not flatten, log $(GATE_DIR)/flatten.log" >&2; exit 1; }; \
	  echo "yosys: $$((SECONDS - start)) s"

# Testbench build
	@echo "verilator: gate testbench, log $(GATE_DIR)/build.log"
	@sed 's#^-f $(RTL_LIST)$$#rtl/sal_pkg.sv#' $(TB_LIST) > $(GATE_DIR)/sal_gate_tb.f
	@start=$$SECONDS; verilator --binary --quiet-build --quiet-stats --timing --assert -j $(NUM_CORES) -Wno-fatal -Wno-lint \
	  --x-initial unique --x-assign unique --top-module sal_tb -DSAL_GATE \
	  -Mdir $(GATE_DIR)/sim -o Vsal_tb $(WAIVERS) -f $(GATE_DIR)/sal_gate_tb.f dv/gate/$(TOP).sv \
	  $(GATE_DIR)/$(TOP)_netlist.v $(GATE_MACROS) > $(GATE_DIR)/build.log 2>&1 \
	  || { echo "error: gate testbench build fails, log $(GATE_DIR)/build.log" >&2; exit 1; }; \
	  echo "verilator: $$((SECONDS - start)) s"

# Reset check build
	@echo "iverilog: reset check, log $(GATE_DIR)/reset.log"
	@start=$$SECONDS; iverilog -g2012 -o $(GATE_DIR)/reset.vvp -s $(TOP)_gate_tb dv/gate/$(TOP)_gate_tb.sv \
	  $(GATE_NETLIST) $(GATE_MACROS) $(GATE_MODELS)/*RVT*.v $(GATE_MODELS)/empty.v \
	  > $(GATE_DIR)/reset.log 2>&1 || { echo "error: reset testbench build fails, log $(GATE_DIR)/reset.log" >&2; exit 1; }; \
	  echo "iverilog: $$((SECONDS - start)) s"

# Runs
	@rc=0; start=$$SECONDS; \
	  timeout -k 10 $(GATE_TIMEOUT) \
	    $(GATE_DIR)/sim/Vsal_tb +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) +verilator+quiet \
	    > $(GATE_DIR)/test.log 2>&1 || true; \
	  sed -n 's/^\[edge [0-9]*\] \(.*memory reads by port.*\)/gate: \1/p' $(GATE_DIR)/test.log; \
	  if [ "$$(grep -v '^- ' $(GATE_DIR)/test.log | tail -n 1)" = "TEST PASSED" ]; then \
	    echo "gate: $(GATE_TEST) seed $(GATE_SEED) passes in $$((SECONDS - start)) s"; \
	  else \
	    echo "error: $(GATE_TEST) fails on the netlist, log $(GATE_DIR)/test.log" >&2; rc=1; \
	  fi; \
	  start=$$SECONDS; \
	  timeout -k 10 $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/reset.vvp >> $(GATE_DIR)/reset.log 2>&1 || true; \
	  if grep -qx 'TEST PASSED' $(GATE_DIR)/reset.log; then \
	    echo "gate: reset from X leaves every control output known and idle, $$((SECONDS - start)) s"; \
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
#
# The flow writes the port delays of the budget table into 1_synth.sdc when it
# makes 1_synth.odb and tracks only the netlist after that, so a unit whose
# 1_synth.sdc is older than the table has that step and the layout redone.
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
	    results=$$work/results/asap7/$$unit/base; \
	    if [ -f $$results/1_synth.sdc ] && [ syn/budget_table.tcl -nt $$results/1_synth.sdc ]; then \
	      rm -f $$results/1_synth.odb $$results/1_synth.sdc; \
	    fi; \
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

# ============================================================================
# Connection budgets
# ============================================================================

# Synthesizes every unit as make pnr does and the block at layout size, puts
# the units under the block's top module, times the composed block with the
# reserve on every crossing between units and writes the share of each
# connection to syn/budget_table.tcl. The run fails on a composed path that
# misses, and the table is written all the same.
BUDGET_TOP := $(PNR_DIR)/budget_top.v

budget:
	@$(call require,yosys)
	@$(call require,sta)
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@for unit in $(LAYOUT_UNITS); do \
	  work=$(PNR_DIR)/$$unit; mkdir -p $$work; \
	  echo "budget: synthesis of $$unit, log $$work/synth.log"; \
	  $(MAKE) -C $$work -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	    WORK_HOME=$$work SAL_ROOT=$(CURDIR) SAL_RTL_LIST=$(RTL_LIST) SIZE=layout UNIT=$$unit \
	    NUM_CORES=$(NUM_CORES) synth > $$work/synth.log 2>&1 || exit 1; \
	  done
	$(MAKE) --no-print-directory synth SIZE=layout
	awk '/^module \\sal_/ { skip = 1 } !skip { print } skip && /^endmodule/ { skip = 0 }' \
	  $(BUILD)/syn-layout/results/asap7/$(TOP)/base/1_2_yosys.v | grep -v '^ *(\*.*\*) *$$' | \
	  sed 's/^\( *\)\\\(sal_[a-z_]*\)\$$$(TOP)\.[^ ]* /\1\2 /' > $(BUDGET_TOP)
	NETLIST=$(BUDGET_TOP) \
	  UNIT_NETLISTS="$(foreach unit,$(LAYOUT_UNITS),$(PNR_DIR)/$(unit)/results/asap7/$(unit)/base/1_2_yosys.v)" \
	  LIBS="$$($(MAKE) -s -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) SAL_ROOT=$(CURDIR) \
	    SIZE=layout UNIT=sal_regs WORK_HOME=$(PNR_DIR)/sal_regs print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  SDC=syn/constraint.sdc SDC_FILE=$(abspath syn/constraint.sdc) TABLE=syn/budget_table.tcl \
	  sta -no_init -exit syn/budget.tcl > $(PNR_DIR)/budget.log 2>&1 \
	  || { echo "error: sta stopped, log $(PNR_DIR)/budget.log" >&2; exit 1; }
	@grep '^budget:' $(PNR_DIR)/budget.log
	@if grep -q VIOLATED $(PNR_DIR)/budget.log; then \
	  echo "error: composed paths miss, log $(PNR_DIR)/budget.log" >&2; exit 1; fi

clean:
	rm -rf $(BUILD)
