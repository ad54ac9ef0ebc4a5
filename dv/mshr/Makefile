# Miss file testbench, one Verilator build per configuration, run per test and seed.
SHELL   := /bin/bash
ROOT    := $(abspath ../..)
OUT     ?= $(ROOT)/build/dv/mshr
CFG     ?= large
TEST    ?= random
SEED    ?= 1
CYCLES  ?= 20000
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_mshr_alloc.sv gl_mshr_answer.sv gl_mshr_fill.sv gl_mshr_entry.sv gl_mshr.sv)
TB      := gl_mshr_tb_pkg.sv gl_mshr_tb.sv
DEFS_large :=
DEFS_small := +define+GL_CFG_SMALL
# error injection checks the sticky flag instead of the protocol assertion
BUILD   := $(CFG)$(if $(filter proto,$(TEST)),_proto,)
DEFS    := $(DEFS_$(CFG)) $(if $(filter proto,$(TEST)),+define+GL_MSHR_NO_PROTO_ASSERT,)

# COVERAGE=1 builds a separate image with coverage counters, and every run
# writes its counts to a file of its own under COVER_DIR.
COVERAGE    ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
COVER_DIR   ?= $(OUT)/$(BUILD)/coverage
IMAGE       := $(OUT)/$(BUILD)$(if $(filter 1,$(COVERAGE)),_cov)
BIN     := $(IMAGE)/Vgl_mshr_tb

.PHONY: build run
build: $(BIN)

$(BIN): $(RTL) $(TB) Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COVER_FLAGS) \
	  --x-assign unique --x-initial unique $(DEFS) \
	  --Mdir $(IMAGE)/obj --top-module gl_mshr_tb -o $(BIN) $(RTL) $(TB) \
	  > $(IMAGE)/build.log 2>&1 || { cat $(IMAGE)/build.log; exit 1; }

# a run passes only with a clean exit and the testbench's own verdict
run: build
	$(BIN) +test=$(TEST) +seed=$(SEED) +cycles=$(CYCLES) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 $(call COVER_FILE,$(TEST)_$(SEED)) | tee $(IMAGE)/$(TEST)_$(SEED).log; \
	  status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q "TEST PASSED" $(IMAGE)/$(TEST)_$(SEED).log
