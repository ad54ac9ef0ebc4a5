# Fabric port testbench, built once per configuration and run per test and seed.
ROOT    := $(abspath ../..)
OUT     ?= $(ROOT)/build/dv/fab
CFG     ?= large
TEST    ?= random
SEED    ?= 1
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_eb.sv gl_fifo.sv gl_rr_arb.sv \
             gl_credit_tx.sv gl_credit_rx.sv gl_fab_bypass.sv gl_fab_queue.sv gl_fab_rx_guard.sv \
             gl_fab_link.sv gl_fab_req.sv gl_fab_rsp_in.sv gl_fab.sv)
TB      := gl_fab_tb.sv
DEFINES := $(if $(filter small,$(CFG)),+define+GL_CFG_SMALL,)

# COVERAGE=1 builds a separate image with coverage counters, and every run
# writes its counts to a file of its own under COVER_DIR.
COVERAGE    ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
COVER_DIR   ?= $(OUT)/$(CFG)/coverage
IMAGE       := $(OUT)/$(CFG)$(if $(filter 1,$(COVERAGE)),_cov)
SIM     := $(IMAGE)/Vgl_fab_tb

.PHONY: build run
build: $(SIM)

$(SIM): $(RTL) $(TB) Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COVER_FLAGS) \
	  --x-assign unique --x-initial unique $(DEFINES) \
	  --Mdir $(IMAGE)/obj --top-module gl_fab_tb -o $(SIM) $(RTL) $(TB) \
	  > $(IMAGE)/build.log 2>&1 || { cat $(IMAGE)/build.log; exit 1; }

run: build
	$(SIM) +test=$(TEST) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  $(call COVER_FILE,$(TEST)_$(SEED))
