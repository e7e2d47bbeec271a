SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

BUILDS := small mid full
TOP := iocb_top
BUILD_DIR := build
WAIVERS := rtl/iocb_waivers.vlt
ASSERTIONS := dv/assert/iocb_assert.f
MACRO_MODELS := rtl/common/asap7/fakeregfile_128x64.v rtl/common/asap7/fakeregfile_64x64.v
FULL_PARAMETERS = $(shell grep -- '^-G' rtl/iocb_full.f)

# Every test binary is built with line, branch and user coverage, so make test
# and make coverage share one build. dv/coverage.vlt turns coverage off in the
# testbench, whose line coverage also breaks the top-level testbench under
# Verilator 5.052. The C++ of a class-based testbench is one file per class,
# and at -O0 most of its compile time goes into the headers, so the files are
# compiled in SIM_GROUPS groups.
SIM_GROUPS ?= 8
SIM_FLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique --quiet \
	--prefix Vsim --output-groups $(SIM_GROUPS) --coverage-line --coverage-user dv/coverage.vlt
# Test binaries are compiled without optimization. The larger unit testbenches
# then compile in a quarter of the time, and every test still runs in seconds.
SIM_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0
# The wall-clock limit only guards against a stuck process, because every
# test has its own cycle watchdog. top_stress_full took 15.6 minutes on a
# loaded machine.
TEST_TIMEOUT ?= 1800

.PHONY: all lint elab test coverage model mutants synth formal gate pnr clean FORCE

all: lint test elab mutants coverage

# LINT
LINT_TARGETS := $(addprefix lint-verilator-,$(BUILDS)) lint-verilator-asap7 \
	$(addprefix lint-slang-,$(BUILDS))

.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	$(VERILATOR) --lint-only --quiet -Wall --top-module $(TOP) $(WAIVERS) -f rtl/iocb_$*.f

lint-verilator-asap7:
	$(VERILATOR) --lint-only --quiet -Wall --top-module $(TOP) $(WAIVERS) $(FULL_PARAMETERS) \
		-f rtl/iocb_asap7.f $(MACRO_MODELS)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	$(SLANG) --quiet --top $(TOP) -Wextra -Werror -f rtl/iocb_$*.f

# ELABORATION
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

ELAB_SCRIPT = read_slang -f rtl/iocb_$*.f --top $(TOP); \
	hierarchy -check -top $(TOP); \
	proc; \
	flatten; \
	select -set latches t:$$dlatch t:$$adlatch t:$$dlatchsr; \
	tee -q -o $(BUILD_DIR)/elab/$*.latches select -list @latches %co:+[Q] w:* %i; \
	select -assert-none @latches; \
	check -assert

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.latches
	@echo "yosys elaboration of the $* build"
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1 \
		|| { grep -E '^(ERROR|Warning)|error:' $(BUILD_DIR)/elab/$*.log | head -40; \
		     if [[ -s $(BUILD_DIR)/elab/$*.latches ]]; then \
		       echo "latches drive:"; sort -u $(BUILD_DIR)/elab/$*.latches | head -40; \
		     fi; \
		     exit 1; }

# TESTS
# Every line of dv/tests.list names a test, its build, the file list of its
# testbench, its seed and any further plusargs. File list names must be unique
# because each gives its simulation folder its name.
TEST_LINES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' \
	-e 's/^[[:space:]]*//' -e 's/[[:space:]]\+/|/g' dv/tests.list)

test_field = $(word $(2),$(subst |, ,$(1)))
test_rest = $(wordlist 5,99,$(subst |, ,$(1)))
tb_name = $(basename $(notdir $(1)))

define TEST_RULES
TEST_NAMES += $(call test_field,$(1),1)
TEST_NAMES_$(call test_field,$(1),2) += $(call test_field,$(1),1)
TB_FILE_$(call tb_name,$(call test_field,$(1),3)) := $(call test_field,$(1),3)

.PHONY: test-$(call test_field,$(1),1)
test-$(call test_field,$(1),1): \
		$(BUILD_DIR)/sim/$(call test_field,$(1),2)/$(call tb_name,$(call test_field,$(1),3))/sim
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(call test_field,$(1),1) $$< \
		$(call test_field,$(1),4) $(call test_rest,$(1))
endef

$(foreach line,$(TEST_LINES),$(eval $(call TEST_RULES,$(line))))

build_files = $(if $(filter none,$(1)),,-f rtl/iocb_$(1).f)

# VERILATOR RUNTIME
# The runtime objects are compiled once, from an empty model with the flags of
# the test binaries, and copied into each object folder. A copy is made only
# when it is not newer than the generated makefile, which the runtime objects
# depend on.
SIM_RUNTIME_DIR ?= $(CURDIR)/$(BUILD_DIR)/sim/runtime
RUNTIME_UNITS := verilated verilated_dpi verilated_cov verilated_covergroup verilated_timing \
	verilated_threads
RUNTIME_OBJECTS := $(addprefix $(SIM_RUNTIME_DIR)/,$(addsuffix .o,$(RUNTIME_UNITS)))

$(SIM_RUNTIME_DIR)/runtime.stamp:
	@mkdir -p $(@D)
	@printf 'module runtime;\n  initial #1 $$finish;\nendmodule\n' > $(@D)/runtime.sv
	+@$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) -o sim $(@D)/runtime.sv > $(@D)/build.log 2>&1 \
		&& $(MAKE) -C $(@D) -f Vsim.mk $(SIM_OPT) VM_GLOBAL_FAST="$(RUNTIME_UNITS)" \
			$(addsuffix .o,$(RUNTIME_UNITS)) >> $(@D)/build.log 2>&1 \
		&& touch $@ \
		|| { echo "BUILD FAILED Verilator runtime (see $(@D)/build.log)"; exit 1; }

# TEST BINARIES
# Verilator is run every time and skips the work itself when no input has
# changed. Its C++ is compiled by a sub-make that shares the job slots of this
# one. A model that does not build is left without a binary, and its tests
# then fail in the runner instead of stopping the other tests.
$(BUILD_DIR)/sim/%/sim: FORCE | $(SIM_RUNTIME_DIR)/runtime.stamp
	@mkdir -p $(@D)
	+@{ $(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) -o sim $(WAIVERS) +incdir+rtl/include \
		$(call build_files,$(word 1,$(subst /, ,$*))) \
		-f $(ASSERTIONS) -f $(TB_FILE_$(notdir $*)) \
		&& for object in $(RUNTIME_OBJECTS); do \
			[[ $(@D)/$$(basename $$object) -nt $(@D)/Vsim.mk ]] || cp $$object $(@D)/; \
		done \
		&& $(MAKE) -C $(@D) -f Vsim.mk $(SIM_OPT) sim; } > $(@D)/build.log 2>&1 \
		|| { rm -f $@; echo "BUILD FAILED $* (see $(@D)/build.log)"; }

# Tests of the largest builds are listed first, so that make starts their
# testbench builds first and the long builds do not finish last.
TEST_ORDER := $(TEST_NAMES_full) $(TEST_NAMES_mid) $(TEST_NAMES_small) $(TEST_NAMES_none)

test: $(addprefix test-,$(TEST_ORDER))
	@scripts/test_summary.sh $(TEST_NAMES)

# COVERAGE
# Merges the coverage data of the runs of make test. Fails below 90% of the
# RTL's line or branch points, or with a cover point never hit that
# dv/coverage_exclusions does not list.
.PHONY: coverage

coverage: $(addprefix test-,$(TEST_ORDER))
	@python3 scripts/coverage_report.py $(TEST_NAMES)

# REGRESSION
# Every line of dv/regress.list expands to one run per seed of the top-level
# testbench, named regress_<test>_<build>_<seed>. The runs share the binaries
# of make test. Run it outside CI, for example make -j3 regress.
REGRESS_LINES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' \
	-e 's/^[[:space:]]*//' -e 's/[[:space:]]\+/|/g' dv/regress.list)

regress_seeds = $(shell seq $(call test_field,$(1),3) \
	$$(($(call test_field,$(1),3) + $(call test_field,$(1),4) - 1)))

define REGRESS_RULES
REGRESS_NAMES += regress_$(call test_field,$(1),1)_$(call test_field,$(1),2)_$(2)

.PHONY: regress_$(call test_field,$(1),1)_$(call test_field,$(1),2)_$(2)
regress_$(call test_field,$(1),1)_$(call test_field,$(1),2)_$(2): \
		$(BUILD_DIR)/sim/$(call test_field,$(1),2)/iocb_tb/sim
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $$@ $$< $(2) \
		+TEST=$(call test_field,$(1),1) +SEED=$(2) $(call test_rest,$(1))
endef

$(foreach line,$(REGRESS_LINES),$(foreach seed,$(call regress_seeds,$(line)), \
	$(eval $(call REGRESS_RULES,$(line),$(seed)))))

.PHONY: regress
regress: $(REGRESS_NAMES)
	@scripts/test_summary.sh $(REGRESS_NAMES)
# SYNTHESIS
# Not part of CI. The stock OpenROAD flow is run in build/synth/<build>, and
# syn/report.sh times its netlist with OpenSTA at the slow corner. The small
# build is synthesized only for the gate-level checks.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILDS := mid full
SYNTH_TARGETS := $(addprefix synth-,small $(SYNTH_BUILDS))

.PHONY: $(SYNTH_TARGETS)

synth: $(addprefix synth-,$(SYNTH_BUILDS))

# The flow's own steps must run one at a time, because some of its outputs
# have no rule of their own. Every call of the flow is given -j1, so that
# make -jN runs several builds or units side by side without running the
# steps of one of them in parallel.
FLOW_MAKE = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk REPO_DIR=$(CURDIR) FLOW_HOME=$(FLOW_HOME)

SYNTH_FLOW = $(FLOW_MAKE) SYNTH_BUILD=$* WORK_HOME=$(CURDIR)/$(BUILD_DIR)/synth/$*

$(SYNTH_TARGETS): synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	@echo "synthesis of the $* build"
	@TMPDIR=/tmp TERM=xterm $(SYNTH_FLOW) NUM_CORES=$$(nproc) synth > $(BUILD_DIR)/synth/$*/flow.log 2>&1 \
		|| { tail -30 $(BUILD_DIR)/synth/$*/flow.log; exit 1; }
	@LIB_FILES="$$($(SYNTH_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		syn/report.sh iocb_$* $(BUILD_DIR)/synth/$* iocb_top

# One unit alone at a build, for example synth-unit-full-order_table, in
# build/synth/<build>-<unit>. Its ports get the budgets of the SDC.
SYNTH_UNITS := addr_map apb_regs axi_front error_unit fabric_port maint_atomic \
	order_table read_tracker resp_rob snoop_engine write_tracker
SYNTH_UNIT_TARGETS := $(foreach build,small mid full,$(addprefix synth-unit-$(build)-,$(SYNTH_UNITS)))
unit_build = $(word 1,$(subst -, ,$(1)))
unit_name = $(word 2,$(subst -, ,$(1)))

SYNTH_UNIT_FLOW = $(FLOW_MAKE) SYNTH_BUILD=$(call unit_build,$*) UNIT=$(call unit_name,$*) \
	WORK_HOME=$(CURDIR)/$(BUILD_DIR)/synth/$*

.PHONY: $(SYNTH_UNIT_TARGETS)

$(SYNTH_UNIT_TARGETS): synth-unit-%:
	@rm -rf $(BUILD_DIR)/synth/$*
	@mkdir -p $(BUILD_DIR)/synth/$*
	@echo "synthesis of $(call unit_name,$*) alone, $(call unit_build,$*) build"
	@TMPDIR=/tmp TERM=xterm $(SYNTH_UNIT_FLOW) NUM_CORES=$$(nproc) synth > $(BUILD_DIR)/synth/$*/flow.log 2>&1 \
		|| { tail -30 $(BUILD_DIR)/synth/$*/flow.log; exit 1; }
	@LIB_FILES="$$($(SYNTH_UNIT_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		syn/report.sh iocb_$(call unit_name,$*) $(BUILD_DIR)/synth/$* iocb_$(call unit_name,$*)

# TIMING BETWEEN UNITS
# Not part of CI. syn/interunit.tcl times the units-kept netlist of the mid
# build with OpenSTA, setup at WC and hold at BC, with the wire and skew
# allowance on every net between units, and writes the worst paths between
# units to build/sta/mid/report.txt. make budgets writes the port budgets of
# every unit from the same timing to syn/budgets. Another netlist of the mid
# build is given with STA_NETLIST.
STA_NETLIST ?= $(BUILD_DIR)/synth/mid/results/asap7/iocb_mid/base/1_2_yosys.v
STA_LIBS = $$($(SYNTH_FLOW_mid) print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')
SYNTH_FLOW_mid = $(FLOW_MAKE) SYNTH_BUILD=mid WORK_HOME=$(CURDIR)/$(BUILD_DIR)/synth/mid
STA_RUN = NETLIST=$(STA_NETLIST) RTL_TOP=rtl/iocb_top.v sta -no_init -exit syn/interunit.tcl

.PHONY: sta-mid budgets

sta-mid:
	@test -s $(STA_NETLIST) || { echo "no netlist $(STA_NETLIST), run make synth-mid"; exit 1; }
	@mkdir -p $(BUILD_DIR)/sta/mid
	@LIB_FILES="$(call STA_LIBS,WC)" CHECK=max $(STA_RUN) > $(BUILD_DIR)/sta/mid/report.txt 2>&1
	@LIB_FILES="$(call STA_LIBS,BC)" CHECK=min $(STA_RUN) >> $(BUILD_DIR)/sta/mid/report.txt 2>&1
	@! grep -E '^(Error|ERROR)' $(BUILD_DIR)/sta/mid/report.txt
	@grep -A2 '^== WORST SLACK BETWEEN UNITS' $(BUILD_DIR)/sta/mid/report.txt | grep -v '^from'

budgets:
	@test -s $(STA_NETLIST) || { echo "no netlist $(STA_NETLIST), run make synth-mid"; exit 1; }
	@mkdir -p $(BUILD_DIR)/sta/mid
	@LIB_FILES="$(call STA_LIBS,WC)" CHECK=max BUDGET_DIR=syn/budgets $(STA_RUN) \
		> $(BUILD_DIR)/sta/mid/budgets.txt 2>&1
	@! grep -E '^(Error|ERROR)' $(BUILD_DIR)/sta/mid/budgets.txt
	@grep -E 'budgeted$$' $(BUILD_DIR)/sta/mid/budgets.txt

# GATE-LEVEL CHECKS
# Not part of CI. The synthesized small build replaces the RTL in one
# top-level test under Verilator, and gate-reset starts the netlist from X in
# Icarus with the platform's cell models. The bound checkers of dv/assert
# and the cover points bound into the top name RTL internals and are left
# out, and the two port checkers of the testbench stay in.
GATE_DIR := $(BUILD_DIR)/gate
GATE_NETLIST := $(BUILD_DIR)/synth/small/results/asap7/iocb_small/base/1_2_yosys.v
GATE_TEST := top_random_small
GATE_TEST_LINE = $(subst |, ,$(filter $(GATE_TEST)|%,$(TEST_LINES)))
GATE_LEFT_OUT := dv/assert/iocb_cover_top.sv
SMALL_PARAMETERS = $(shell grep -- '^-G' rtl/iocb_small.f)
STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SMALL_LIB_FILES = $$($(SYNTH_FLOW_small) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
SYNTH_FLOW_small = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_BUILD=small REPO_DIR=$(CURDIR) \
	WORK_HOME=$(CURDIR)/$(BUILD_DIR)/synth/small FLOW_HOME=$(FLOW_HOME)

.PHONY: gate-netlist gate-test gate-reset

gate: gate-test gate-reset

# Flattening takes several minutes, so it is skipped while the netlist is older.
gate-netlist: synth-small
	@mkdir -p $(GATE_DIR)
	@if [[ ! $(GATE_DIR)/iocb_top_gates.v -nt $(GATE_NETLIST) ]]; then \
	  LIB_FILES="$(SMALL_LIB_FILES)" YOSYS=$(YOSYS) \
	    scripts/gate_netlist.sh $(GATE_NETLIST) rtl/iocb_small.f $(GATE_DIR)/iocb_top_gates.v; \
	fi

gate-test: gate-netlist | $(SIM_RUNTIME_DIR)/runtime.stamp
	@echo "gate-level $(GATE_TEST)"
	@mkdir -p $(GATE_DIR)/sim
	@grep -vxF '$(GATE_LEFT_OUT)' dv/tb/iocb_tb.f > $(GATE_DIR)/sim/iocb_tb.f
	+@{ $(VERILATOR) $(SIM_FLAGS) -Mdir $(GATE_DIR)/sim -o sim +incdir+rtl/include \
		$(SMALL_PARAMETERS) $(GATE_DIR)/iocb_top_gates.v -f $(GATE_DIR)/sim/iocb_tb.f \
		&& for object in $(RUNTIME_OBJECTS); do \
			[[ $(GATE_DIR)/sim/$$(basename $$object) -nt $(GATE_DIR)/sim/Vsim.mk ]] \
				|| cp $$object $(GATE_DIR)/sim/; \
		done \
		&& $(MAKE) -C $(GATE_DIR)/sim -f Vsim.mk $(SIM_OPT) sim; } > $(GATE_DIR)/sim/build.log 2>&1 \
		|| { rm -f $(GATE_DIR)/sim/sim; echo "BUILD FAILED (see $(GATE_DIR)/sim/build.log)"; }
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh gate_$(GATE_TEST) $(GATE_DIR)/sim/sim \
		$(wordlist 4,99,$(GATE_TEST_LINE))
	@scripts/test_summary.sh gate_$(GATE_TEST)

gate-reset: gate-netlist
	@echo "gate-level reset from X"
	@iverilog -g2005 -o $(GATE_DIR)/reset_sim -I rtl/include \
		$(patsubst -G%,-Piocb_gate_reset_tb.%,$(filter -GDATA_WIDTH=% -GID_WIDTH=%,$(SMALL_PARAMETERS))) \
		dv/gate/iocb_gate_reset_tb.v $(GATE_NETLIST) rtl/common/asap7/fakeregfile_*.v \
		$(STDCELL_MODELS) > $(GATE_DIR)/reset_build.log 2>&1 \
		|| { tail -20 $(GATE_DIR)/reset_build.log; exit 1; }
	@vvp -n $(GATE_DIR)/reset_sim > $(GATE_DIR)/reset.log 2>&1 || true
	@grep -E '^(PASS|FAIL)' $(GATE_DIR)/reset.log | head -20
	@grep -E '^(PASS|FAIL)' $(GATE_DIR)/reset.log | tail -1 | grep -q '^PASS'

# PLACE AND ROUTE
# Not part of CI. Each unit of the top level is laid out alone by the stock
# OpenROAD flow in build/pnr/<unit>, with the config and SDC of synthesis.
# syn/pnr_report.sh reads the flow's reports. Runs take several GB each, so
# make pnr runs them one after the other. The flow does not notice a changed
# row, so remove the unit's folder after editing it.
# Columns: unit, build, write trackers, read trackers, core utilization in
# percent. Every unit is laid out at the mid build, the largest build at
# which each unit stays under the 60,000 cells we allow a run (the ordering
# table has 44,330 cells at the mid build and 532,098 at the full build).
# The pins must fit along the die edge, about ten per micron, so the snoop
# engine (2,224 pins) and fabric port (3,537) are laid out at lower
# utilization than 40%. The error unit has 610 pins since it lost the
# per-tracker vectors. The write and read trackers are laid out at 30%,
# because at 40% global routing of the write tracker overflowed and the
# read tracker's clock tree step could not place a dummy load. The top has
# no row, because it holds only the wiring between units.
PNR_UNITS := \
	maint_atomic:mid:16:32:40 \
	apb_regs:mid:16:32:40 \
	addr_map:mid:16:32:40 \
	snoop_engine:mid:16:32:20 \
	error_unit:mid:16:32:40 \
	fabric_port:mid:16:32:20 \
	axi_front:mid:16:32:40 \
	resp_rob:mid:16:32:40 \
	read_tracker:mid:16:32:30 \
	order_table:mid:16:32:40 \
	write_tracker:mid:16:32:30
PNR_CORES ?= 2
PNR_NAMES := $(foreach row,$(PNR_UNITS),$(word 1,$(subst :, ,$(row))))
PNR_TARGETS := $(addprefix pnr-,$(PNR_NAMES))
pnr_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(PNR_UNITS))))

PNR_FLOW = $(FLOW_MAKE) UNIT=$* SYNTH_BUILD=$(call pnr_field,$*,2) \
	UNIT_WRITE_TRACKERS=$(call pnr_field,$*,3) UNIT_READ_TRACKERS=$(call pnr_field,$*,4) \
	UNIT_UTILIZATION=$(call pnr_field,$*,5) WORK_HOME=$(CURDIR)/$(BUILD_DIR)/pnr/$*

.PHONY: $(PNR_TARGETS)

pnr:
	@status=0; \
	for unit in $(PNR_NAMES); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	exit $$status

$(PNR_TARGETS): pnr-%:
	@mkdir -p $(BUILD_DIR)/pnr/$*
	@echo "layout of $*, $(call pnr_field,$*,2) build, $(call pnr_field,$*,3) write and $(call pnr_field,$*,4) read trackers"
	@TMPDIR=/tmp TERM=xterm $(PNR_FLOW) NUM_CORES=$(PNR_CORES) finish > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 \
		|| { tail -30 $(BUILD_DIR)/pnr/$*/flow.log; echo "flow failed for $*"; }
	@syn/pnr_report.sh $* iocb_$* $(BUILD_DIR)/pnr/$*

# PLANTED FAULTS
# Each row of dv/mutants.tsv is applied to its own copy of the tree.
MUTANT_JOBS ?= 4

# The copies link the Verilator runtime of this tree.
mutants: $(SIM_RUNTIME_DIR)/runtime.stamp
	MUTANT_JOBS=$(MUTANT_JOBS) SIM_RUNTIME_DIR=$(SIM_RUNTIME_DIR) python3 scripts/mutants.py run

# FORMAL
# Each row of dv/formal/proofs.tsv is a SymbiYosys task, and each row of
# dv/formal/faults.tsv plants a deliberate fault in a copy of the tree that
# its proof must catch. Run with one job per core, for example make -j8 formal.
FORMAL_PROOFS := $(shell sed -e '/^\#/d' -e '/^[[:space:]]*$$/d' dv/formal/proofs.tsv | cut -f1)
FORMAL_FAULTS := $(shell sed -e '/^\#/d' -e '/^[[:space:]]*$$/d' dv/formal/faults.tsv | cut -f1)

.PHONY: $(addprefix formal-proof-,$(FORMAL_PROOFS)) $(addprefix formal-fault-,$(FORMAL_FAULTS))

formal: $(addprefix formal-proof-,$(FORMAL_PROOFS)) $(addprefix formal-fault-,$(FORMAL_FAULTS))
	@python3 scripts/formal.py summary

$(addprefix formal-proof-,$(FORMAL_PROOFS)): formal-proof-%:
	@python3 scripts/formal.py proof $*

$(addprefix formal-fault-,$(FORMAL_FAULTS)): formal-fault-%:
	@python3 scripts/formal.py fault $*

# The deeper bounded read ordering proof runs outside CI. sby exits nonzero
# on a failed, undecided or timed-out run.
.PHONY: formal-deep-readorder
formal-deep-readorder:
	@mkdir -p $(BUILD_DIR)/formal
	cd dv/formal && sby -f order_table.sby readorder_deep -d $(CURDIR)/$(BUILD_DIR)/formal/deep_readorder \
		> $(CURDIR)/$(BUILD_DIR)/formal/deep_readorder.log

# MODEL CHECKING
model:
	$(MAKE) -C model model

clean:
	rm -rf $(BUILD_DIR)

FORCE:
