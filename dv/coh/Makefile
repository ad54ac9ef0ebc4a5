# State pipe testbench, one Verilator build per configuration, run per test and seed.
SHELL   := /bin/bash
ROOT    := $(abspath ../..)
OUT     ?= $(ROOT)/build/dv/coh
CFG     ?= large
TEST    ?= snoop_table
SEED    ?= 1
ARGS    ?=
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_coh_pkg.sv gl_eb.sv gl_fifo.sv gl_prio_arb.sv \
             gl_coh_lookup.sv gl_coh_track.sv gl_coh_notice.sv gl_coh_buf.sv gl_coh_admit.sv \
             gl_coh_decide.sv gl_coh_write.sv gl_coh_maint.sv gl_coh_result.sv gl_coh.sv)
TB      := gl_coh_tb.sv
DEFS    := $(if $(filter small,$(CFG)),+define+GL_CFG_SMALL,)

# COVERAGE=1 builds a separate image with coverage counters, and every run
# writes its counts to a file of its own under COVER_DIR.
COVERAGE    ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
COVER_DIR   ?= $(OUT)/$(CFG)/coverage
IMAGE       := $(OUT)/$(CFG)$(if $(filter 1,$(COVERAGE)),_cov)
BIN     := $(IMAGE)/Vgl_coh_tb

.PHONY: build run
build: $(BIN)

$(BIN): $(RTL) $(TB) gl_coh_tests.svh gl_coh_tests_races.svh gl_coh_tests_owed.svh \
	  gl_coh_tests_wb.svh gl_coh_tests_ids.svh gl_coh_tb_amo.svh Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COVER_FLAGS) \
	  --x-assign unique --x-initial unique $(DEFS) -I$(CURDIR) \
	  --Mdir $(IMAGE)/obj --top-module gl_coh_tb -o $(BIN) $(RTL) $(TB) \
	  > $(IMAGE)/build.log 2>&1 || { cat $(IMAGE)/build.log; exit 1; }

# a run passes only with a clean exit and the testbench's own verdict
run: build
	$(BIN) +test=$(TEST) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 $(ARGS) \
	  $(call COVER_FILE,$(TEST)_$(SEED)) \
	  | tee $(IMAGE)/$(TEST)_$(SEED).log; \
	  status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q "TEST PASSED" $(IMAGE)/$(TEST)_$(SEED).log
