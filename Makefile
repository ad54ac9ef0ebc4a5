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
ci:
	@status=0; \
	$(MAKE) --no-print-directory -k lint || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory -k elab || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	exit $$status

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

# TESTS
# Tests run in parallel, one per core unless TEST_JOBS says otherwise. Their
# images and logs go under OUT.
TEST_JOBS ?= $(shell nproc)

test:
	TEST_JOBS=$(TEST_JOBS) OUT=$(abspath $(OUT)) dv/run_tests.sh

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

# PROTOCOL MODEL AT THREE CACHES
# The protocol model at three caches and two lines, outside make model
# because it runs for over an hour on two threads. A copy in OUT sets the size
# and drops the liveness property, whose pass rumur cannot finish at this
# size, so the run checks the invariants, assertions, cover points and
# deadlock only.
MODEL3_TIMEOUT ?= 7200

.PHONY: model-protocol3
model-protocol3:
	mkdir -p $(OUT)/model3
	sed -e 's/^  NumCaches: 2;.*/  NumCaches: 3;/' \
	  -e '/^liveness "quiescence reachable"/,/^  end;/d' model/gl_protocol.m \
	  > $(OUT)/model3/gl_protocol3.m
	grep -q '^  NumCaches: 3;' $(OUT)/model3/gl_protocol3.m
	! grep -q '^liveness' $(OUT)/model3/gl_protocol3.m
	$(RUMUR) --threads $(MODEL_THREADS) --output $(OUT)/model3/gl_protocol3.c \
	  $(OUT)/model3/gl_protocol3.m
	$(CC) -O2 -mcx16 -o $(OUT)/model3/gl_protocol3 $(OUT)/model3/gl_protocol3.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL3_TIMEOUT) $(OUT)/model3/gl_protocol3 > $(OUT)/model3/gl_protocol3.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); tail -n 15 $(OUT)/model3/gl_protocol3.log; \
	echo "model gl_protocol3: exit status $$status, $$seconds s"; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(OUT)/model3/gl_protocol3.log; then \
	  echo "model gl_protocol3: failed"; exit 1; fi

# FORMAL
# SymbiYosys proofs of formal/*.sby, run from formal/ because the .sby files
# name their sources relative to it. FORMAL_JOBS proofs run at once, each on
# one core. A proof fails when it finds a counterexample, errs or does not
# finish within its own timeout. The MSHR proof is bounded, and its depth is
# set in formal/mshr.sby. The m28 proof is the equivalence of the flush
# walker with the mutant of that row of the mutant table, applied to a copy.
SBY            ?= sby
FORMAL_PROOFS  := mshr st_buf credit fab fifo eb
FORMAL_RUNS    := $(FORMAL_PROOFS) m28
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 900

# $(call formal_run,name,folder,sby file)
define formal_run
	@mkdir -p $(OUT)/formal; start=$$(date +%s); \
	(cd $(2) && timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -j 1 \
	  --prefix $(abspath $(OUT))/formal/$(1) $(3)) > $(OUT)/formal/$(1).log 2>&1; \
	result=$$?; seconds=$$(( $$(date +%s) - start )); \
	{ grep -E '\] DONE' $(OUT)/formal/$(1).log | sed 's/^SBY *[0-9:]* //'; \
	  if [ $$result -eq 0 ]; then echo "formal $(1): passed in $$seconds s"; \
	  else echo "formal $(1): failed or did not finish, exit status $$result, $$seconds s"; fi; \
	} > $(OUT)/formal/$(1).result; cat $(OUT)/formal/$(1).result; exit $$result
endef

.PHONY: formal $(FORMAL_RUNS:%=formal-%)
formal:
	@mkdir -p $(OUT)/formal; rm -f $(FORMAL_RUNS:%=$(OUT)/formal/%.result)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(FORMAL_RUNS:%=formal-%); \
	status=0; for proof in $(FORMAL_RUNS); do \
	  cat $(OUT)/formal/$$proof.result 2>/dev/null || { echo "formal $$proof: no result"; status=1; }; \
	  grep -q ': passed' $(OUT)/formal/$$proof.result 2>/dev/null || status=1; \
	done; exit $$status

$(FORMAL_PROOFS:%=formal-%): formal-%:
	$(call formal_run,$*,formal,$*.sby)

formal-m28:
	@mkdir -p $(OUT)/formal/m28_src
	@formal/mutant_copy.py --table dv/mutants/table.tsv --id m28 --root . \
	  --out $(OUT)/formal/m28_src/gl_amo_flush_mutant.sv
	@sed -e 's|@ROOT@|$(CURDIR)|' -e 's|@MUTANT@|$(abspath $(OUT))/formal/m28_src|' \
	  formal/flush_equiv.sby > $(OUT)/formal/m28_src/flush_equiv.sby
	$(call formal_run,m28,$(OUT)/formal/m28_src,flush_equiv.sby)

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
# A unit's rows run once its own tests pass; see dv/mutants/table.tsv. The
# units in MUTANT_UNITS_TOP are tested only at the top level, so each of their
# rows builds the whole top-level testbench, about ten minutes on two cores.
# make ci runs the rows of the units with testbenches of their own, and
# make mutants-all runs every row.
MUTANT_UNITS     ?= cells mshr fab coh st_buf
MUTANT_UNITS_TOP := ld_pipe tag_arr data_arr amo
MUTANT_JOBS      ?= 2

.PHONY: mutants mutants-all
mutants:
	scripts/mutants_run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --work $(OUT)/mutants

mutants-all:
	scripts/mutants_run.py --units "$(MUTANT_UNITS) $(MUTANT_UNITS_TOP)" --jobs $(MUTANT_JOBS) \
	  --work $(OUT)/mutants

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
