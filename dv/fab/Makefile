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
SIM     := $(OUT)/$(CFG)/Vgl_fab_tb

.PHONY: build run
build: $(SIM)

$(SIM): $(RTL) $(TB) Makefile
	mkdir -p $(OUT)/$(CFG)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --x-assign unique --x-initial unique $(DEFINES) \
	  --Mdir $(OUT)/$(CFG)/obj --top-module gl_fab_tb -o $(SIM) $(RTL) $(TB) \
	  > $(OUT)/$(CFG)/build.log 2>&1 || { cat $(OUT)/$(CFG)/build.log; exit 1; }

run: build
	$(SIM) +test=$(TEST) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
