BUILDS := gl_l1d_large gl_l1d_small
OUT    := build

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
RUMUR     ?= rumur
CC        ?= cc

MODELS        := $(wildcard model/*.m)
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 4

.PHONY: all ci lint test elab model clean format-check $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: ci

# Every target runs even when an earlier one fails, and ci fails if any did.
# coverage reads the counts that test leaves, so it follows test. The start
# and end lines mark each target's part of the log for .ci/run.
CI_TARGETS := lint test elab coverage formal mutants

ci:
	@status=0; for target in $(CI_TARGETS); do \
	  echo "ci: $$target started"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k $$target; result=$$?; \
	  echo "ci: $$target ended with status $$result after $$(( $$(date +%s) - start )) s"; \
	  [ $$result -eq 0 ] || status=1; \
	done; exit $$status

# LINT
# Each build is linted twice by each tool: as simulated, with the assertions,
# and as synthesized, with the macro black boxes.
# Waiver -Wno-SYNCASYNCNET in the simulation pass only: Verilator counts the
# reset in `disable iff` of an assertion that uses |=> or $stable as a
# synchronous use. The synthesis pass keeps the warning for the RTL itself.
# Waivers in rtl/gl_lint.vlt carry their reasons there.
lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET rtl/gl_lint.vlt -f rtl/$*.f --top-module $*
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS rtl/gl_lint.vlt syn/gl_fakeram_bb.sv -f rtl/$*.f \
	  --top-module $*
	$(SLANG) -q -Wextra -Werror -f rtl/$*.f --top $*
	$(SLANG) -q -Wextra -Werror -DSYNTHESIS syn/gl_fakeram_bb.sv -f rtl/$*.f --top $*
	@echo "lint $*: clean in Verilator and slang, simulated and synthesized"

# TESTS
# Tests run in parallel, one per core unless TEST_JOBS says otherwise. Their
# images and logs go under OUT. The images carry coverage counters unless
# COVERAGE=0, and every test writes its counts under OUT/coverage. TESTS is a
# regular expression of test names, all tests when empty.
TEST_JOBS ?= $(shell nproc)
COVERAGE  ?= 1
TESTS     ?=

test:
	COVERAGE=$(COVERAGE) TEST_JOBS=$(TEST_JOBS) OUT=$(abspath $(OUT)) dv/run_tests.sh '$(TESTS)'

# COVERAGE
# Merges the counts of the last make test and checks lines, branches and the
# cover points of dv/cover. Exclusions and their reasons are in
# dv/cover/exclusions.tsv.
.PHONY: coverage
coverage:
	scripts/coverage_report.py --counts $(OUT)/coverage --tests '$(TESTS)'

# ELABORATION
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	mkdir -p $(OUT)/elab
	$(YOSYS) -q -l $(OUT)/elab/$*.log \
	  -p 'read_slang --no-proc -f rtl/$*.f syn/gl_fakeram_bb.sv --top $*; script syn/elab.ys' \
	  > /dev/null 2>&1 || { grep -v '/\$$[0-9]' $(OUT)/elab/$*.log | tail -n 40; exit 1; }
	@echo "elab $*: no undriven bit, latch, combinational loop or multiple driver"

# PROTOCOL MODELS
# A model that runs past MODEL_TIMEOUT seconds fails, because it has to be cut down.
model: $(MODELS:model/%.m=$(OUT)/model/%.pass)

$(OUT)/model/%.pass: model/%.m
	mkdir -p $(OUT)/model
	$(RUMUR) --threads $(MODEL_THREADS) --output $(OUT)/model/$*.c $<
	$(CC) -O2 -mcx16 -o $(OUT)/model/$* $(OUT)/model/$*.c -lpthread
	@rm -f $@
	@timeout $(MODEL_TIMEOUT) $(OUT)/model/$* > $(OUT)/model/$*.log 2>&1; \
	status=$$?; tail -n 15 $(OUT)/model/$*.log; echo; \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(OUT)/model/$*.log; then \
	  echo "model $*: failed, exit status $$status"; exit 1; fi
	@touch $@

# FORMAL
# SymbiYosys proofs of formal/*.sby, run from formal/ because the .sby files
# name their sources relative to it. The target fails when a proof fails or
# does not finish within its own timeout. The MSHR proof is bounded, and its
# depth is set in formal/mshr.sby.
SBY            ?= sby
FORMAL_PROOFS  := eb fifo credit mshr
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 900

.PHONY: formal
formal:
	@mkdir -p $(OUT)/formal; status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  (cd formal && timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -j $(FORMAL_JOBS) \
	    --prefix $(CURDIR)/$(OUT)/formal/$$proof $$proof.sby) > $(OUT)/formal/$$proof.log 2>&1; \
	  result=$$?; seconds=$$(( $$(date +%s) - start )); \
	  grep -E '\] DONE' $(OUT)/formal/$$proof.log | sed 's/^SBY *[0-9:]* //'; \
	  if [ $$result -eq 0 ]; then echo "formal $$proof: passed in $$seconds s"; \
	  else echo "formal $$proof: failed or did not finish, exit status $$result, $$seconds s"; \
	    status=1; fi; \
	done; exit $$status

# FORMAT
VERIBLE_FLAGS := --port_declarations_indentation=indent --formal_parameters_indentation=indent \
  --named_port_indentation=indent --named_parameter_indentation=indent \
  --port_declarations_alignment=align

format-check:
	@status=0; for file in rtl/*.sv dv/*/*.sv; do \
	  verible-verilog-format $(VERIBLE_FLAGS) --verify $$file > /dev/null 2>&1 \
	    || { echo "$$file is not formatted"; status=1; }; \
	done; exit $$status

# MUTANTS
# Every row of dv/mutants/table.tsv runs against its test in a copy of the
# repository. The rows of the load pipe, tag array, data array and atomic unit
# each build the top-level testbench. Those images are compiled at -O0 and
# through ccache, which the first build of each image fills, so a mutant
# recompiles only the generated C++ that its change touches.
MUTANT_UNITS ?= cells mshr fab coh st_buf ld_pipe tag_arr data_arr amo
MUTANT_JOBS  ?= $(shell echo $$(( $$(nproc) / 2 > 1 ? $$(nproc) / 2 : 1 )))

.PHONY: mutants
mutants:
	scripts/mutants_run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --work $(OUT)/mutants

# SYNTHESIS
# Each build goes through the OpenROAD flow's synthesis for ASAP7, and
# syn/report.tcl times the netlist at the slow corner. The target also fails
# when the report lacks one of its figures.
FLOW_HOME   ?=
SYNTH_CORES ?= 2
SYNTH_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
  WORK_HOME=$(CURDIR)/$(OUT)/synth/$* NUM_CORES=$(SYNTH_CORES)
SYNTH_FIGURES := 'cells' 'macros' 'area \(um2\)' 'worst setup slack WC \(ps\)'

# The builds run one after the other, because each flow takes a few cores.
.PHONY: synth $(BUILDS:%=synth-%)
synth:
	@for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || exit 1; \
	done

$(BUILDS:%=synth-%): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -f $(OUT)/synth/$*/report.txt
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
	  GL_REPORT=$(CURDIR)/$(OUT)/synth/$*/report.txt > $(OUT)/synth/$*/report.log 2>&1 \
	  || { tail -n 20 $(OUT)/synth/$*/report.log; exit 1; }
	@for figure in $(SYNTH_FIGURES); do \
	  grep -Eq "^$$figure +-?[0-9]" $(OUT)/synth/$*/report.txt 2>/dev/null \
	    || { echo "synth $*: the report lacks a figure for $$figure"; exit 1; }; \
	done
	@cat $(OUT)/synth/$*/report.txt

clean:
	rm -rf $(OUT)
