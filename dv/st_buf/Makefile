SHELL   := /bin/bash
ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/dv/st_buf
CFG     ?= large
TEST    ?= random
SEED    ?= 1
CYCLES  ?= 200000
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_eb.sv gl_fifo.sv gl_prio_arb.sv gl_rr_arb.sv \
             gl_ram_1p.sv gl_data_arr.sv) \
           $(sort $(wildcard $(ROOT)/rtl/gl_st_buf*.sv))
TB      := gl_st_buf_model.sv gl_st_buf_tb.sv
DEFS    := $(if $(filter small,$(CFG)),+define+GL_CFG_SMALL,)

# COVERAGE=1 builds a separate image with coverage counters, and every run
# writes its counts to a file of its own under COVER_DIR.
COVERAGE    ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
COVER_DIR   ?= $(BUILD)/$(CFG)/coverage
IMAGE       := $(BUILD)/$(CFG)$(if $(filter 1,$(COVERAGE)),_cov)
BIN     := $(IMAGE)/Vgl_st_buf_tb

.PHONY: build run
build: $(BIN)

$(BIN): $(RTL) $(TB) gl_st_buf_tests.svh Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COVER_FLAGS) \
	  --x-assign unique --x-initial unique $(DEFS) -I$(CURDIR) \
	  --Mdir $(IMAGE)/obj --top-module gl_st_buf_tb -o $(BIN) $(RTL) $(TB) \
	  > $(IMAGE)/build.log 2>&1 || { cat $(IMAGE)/build.log; exit 1; }

# a run passes only with a clean exit and the testbench's own verdict
run: build
	$(BIN) +test=$(TEST) +seed=$(SEED) +cycles=$(CYCLES) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 $(call COVER_FILE,$(TEST)_$(SEED)) | tee $(IMAGE)/$(TEST)_$(SEED).log; \
	  status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q "TEST PASSED" $(IMAGE)/$(TEST)_$(SEED).log
