# Delano-DBF build and test targets

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
PYTHON      ?= python3

RTL_LARGE   := rtl/dln_large.f
RTL_SMALL   := rtl/dln_small.f

VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
                --x-assign unique --x-initial unique -j $(JOBS) \
                -CFLAGS "-O1" -Idv/common

# Line, branch and cover-point instrumentation (make coverage sets it). The coverage
# set-up function is split because GCC takes most of an hour on it whole in the large build.
COVERAGE    ?=
ifneq ($(COVERAGE),)
VL_SIM_FLAGS += --coverage-line --coverage-user --output-split-cfuncs 1000 dv/coverage/dln_cov.vlt
endif

UNIT_TESTS  := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all lint elab test coverage unit top proto synth pnr ram-check formal check clean FORCE

CFG         ?= large
TEST        ?= smoke
SEED        ?= 1

all: lint elab test

# Prototype table (generated, committed)
proto:
	$(PYTHON) scripts/gen_proto.py --out rtl/dln_proto_pkg.sv

# Verilator -Wall and slang on each shipped build
lint:
	$(VERILATOR) --lint-only -Wall rtl/dln_lint.vlt -f $(RTL_LARGE) --top-module dln_top
	$(VERILATOR) --lint-only -Wall rtl/dln_lint.vlt -f $(RTL_SMALL) --top-module dln_top
	slang -f $(RTL_LARGE) --top dln_top -Werror
	slang -f $(RTL_SMALL) --top dln_top -Werror
	for file in $(filter %.sv,$(shell cat $(RTL_LARGE))); do \
	  verible-verilog-format --verify $$file || { echo "$$file is not Verible-formatted"; exit 1; }; \
	done

# Yosys reads the whole design and checks its structure
elab:
	mkdir -p $(BUILD)/elab
	bash syn/elab.sh $(RTL_LARGE) large $(BUILD)/elab
	bash syn/elab.sh $(RTL_SMALL) small $(BUILD)/elab

# Unit synthesis and static timing of the large build and the whole small build
# (SYNTH_UNITS="a b" picks units)
synth:
	bash syn/synth.sh $(BUILD)/synth

# Block layout of the small build on ASAP7 (PNR_BLOCKS="a b" picks blocks), then its report.
# Each block's layout is kept in PNR_STORE under a key of all that it reads.
PNR_BUILD   ?= $(BUILD)/pnr
PNR_STORE   ?= /var/tmp/dln-pnr
pnr:
	status=0; PNR_STORE=$(PNR_STORE) bash syn/pnr.sh $(PNR_BUILD) || status=1; \
	  $(PYTHON) syn/pnr_report.py $(PNR_BUILD) || status=1; exit $$status

# RAM wrappers as flops and as macro tiles against the macro models, also run by synth
ram-check:
	JOBS=$(JOBS) bash syn/ram_check.sh $(BUILD)/ram-check

# Gate-level runs of the small build's netlist: one top-level test for each group of units
# in GATES_GROUPS and a reset from X for each in GATES_RESET_GROUPS, with the other units
# simulated from their RTL
GATES_UNIT     ?= top_small_units
GATES_TEST     ?= dp_smoke
GATES_GROUPS   ?= afb_small-afb_branch-afb_fft canc_small qrd_small-qrd_icell qrd_icell sfb_small \
                  comb_small afb_branch,afb_fft ingress_small,power_small,snap_small,rst_sync,wbank_small
GATES_RESET_GROUPS ?= afb_small-afb_branch-afb_fft,sfb_small afb_branch,afb_fft qrd_small comb_small \
                  canc_small,ingress_small,power_small,snap_small,rst_sync,wbank_small
GATES_MEM_GB   ?= 6
GATES_PARALLEL ?= 2

.PHONY: gates
gates:
	JOBS=$(JOBS) GATES_UNIT=$(GATES_UNIT) GATES_TEST=$(GATES_TEST) GATES_GROUPS="$(GATES_GROUPS)" \
	  GATES_RESET_GROUPS="$(GATES_RESET_GROUPS)" GATES_MEM_GB=$(GATES_MEM_GB) \
	  GATES_PARALLEL=$(GATES_PARALLEL) \
	  bash syn/gates.sh $(BUILD)/synth $(BUILD)/gates

# Unit testbench: dv/unit/<name>/files.f, optional prep.py before and check.py after the run
unit-%: FORCE
	@echo "=== unit $*"
	@mkdir -p $(BUILD)/unit-$*
	@if [ -f dv/unit/$*/prep.py ]; then $(PYTHON) dv/unit/$*/prep.py $(BUILD)/unit-$*; fi
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_dln_$* -f $(RTL_LARGE) -f dv/unit/$*/files.f \
	  --Mdir $(BUILD)/unit-$*/obj -o ../Vtb > $(BUILD)/unit-$*/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit-$*/build.log; exit 1; }
	cd $(BUILD)/unit-$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
	@grep -q "^TEST PASSED" $(BUILD)/unit-$*/run.log
	@if [ -f dv/unit/$*/check.py ]; then $(PYTHON) dv/unit/$*/check.py $(BUILD)/unit-$*; fi

unit: $(addprefix unit-,$(UNIT_TESTS))

# Top-level testbench for one build
tb-%: FORCE
	@echo "=== build tb_top ($*)"
	@mkdir -p $(BUILD)/top-$*
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_top -f rtl/dln_$*.f -f dv/top/files.f \
	  --Mdir $(BUILD)/top-$*/obj -o ../Vtb > $(BUILD)/top-$*/build.log 2>&1 || \
	  { tail -40 $(BUILD)/top-$*/build.log; exit 1; }

# One top-level test: CFG=large|small TEST=name SEED=n
top:
	@echo "=== top $(CFG) $(TEST) seed $(SEED)"
	@mkdir -p $(BUILD)/top-$(CFG)/$(TEST)
	@if [ -f dv/py/prep_$(TEST).py ]; then $(PYTHON) dv/py/prep_$(TEST).py $(BUILD)/top-$(CFG)/$(TEST) $(CFG); fi
	cd $(BUILD)/top-$(CFG)/$(TEST) && ../Vtb +TEST=$(TEST) +SEED=$(SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) | tee run.log
	@grep -q "^TEST PASSED" $(BUILD)/top-$(CFG)/$(TEST)/run.log
	@if [ -f dv/py/check_$(TEST).py ]; then $(PYTHON) dv/py/check_$(TEST).py $(BUILD)/top-$(CFG)/$(TEST) $(CFG); fi

test:
	bash scripts/run_tests.sh

# The same suite on instrumented builds, then the RTL coverage report
coverage:
	JOBS=$(JOBS) bash scripts/coverage.sh $(BUILD)/coverage

# Lint and elab beside the instrumented suite, then the proofs beside the mutants
check:
	bash scripts/check.sh

# SymbiYosys proofs at small sizes (dv/formal/<name>/<name>.sby)
formal:
	bash scripts/run_formal.sh

# One-line RTL mutants, each on its own copy of rtl/ (dv/mutants/table.tsv). Each mutant builds
# with two compile jobs and then simulates on one thread, so three quarters of the cores run mutants.
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) * 3 / 4 )))
# MUTANT_ROWS=m07,m10 runs only those rows
MUTANT_ROWS ?=

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --make-jobs 2 --build $(BUILD) \
	  $(if $(MUTANT_ROWS),--only $(MUTANT_ROWS))

clean:
	rm -rf $(BUILD)

FORCE:
