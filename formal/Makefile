# Random simulation of the proof harnesses, so every property also runs in Verilator.
SHELL   := /bin/bash
ROOT    := $(abspath ..)
OUT     ?= $(ROOT)/build/formal/sim
HARNESS ?= eb
DEPTH   ?= 2
CREDITS ?= 4
SEED    ?= 1
CYCLES  ?= 100000

RTL_eb     := gl_eb.sv
RTL_fifo   := gl_fifo.sv
RTL_credit := gl_credit_tx.sv gl_credit_rx.sv
RTL_mshr   := gl_pkg.sv gl_mshr_alloc.sv gl_mshr_answer.sv gl_mshr_fill.sv gl_mshr_entry.sv gl_mshr.sv
RTL_st_buf := gl_pkg.sv gl_st_buf_fwd.sv gl_st_buf_rmw.sv gl_st_buf.sv
RTL_fab    := gl_pkg.sv gl_eb.sv gl_rr_arb.sv gl_credit_tx.sv gl_credit_rx.sv gl_fab_link.sv \
  gl_fab_bypass.sv gl_fab_queue.sv gl_fab_req.sv gl_fab_rsp_in.sv gl_fab_rx_guard.sv gl_fab.sv
RTL_coh_lock := gl_pkg.sv gl_eb.sv gl_fifo.sv gl_prio_arb.sv gl_coh_pkg.sv gl_coh_admit.sv \
  gl_coh_lookup.sv gl_coh_maint.sv gl_coh_decide.sv gl_coh_write.sv gl_coh_buf.sv gl_coh_track.sv \
  gl_coh_notice.sv gl_coh_result.sv gl_coh.sv
HARNESS_mshr := gl_formal_mshr.sv
HARNESS_fab  := gl_formal_fab.sv
HARNESS_st_buf := gl_formal_st_buf.sv
HARNESS_coh_lock := gl_formal_coh_lock.sv
RTL_coh_lock_large := $(RTL_coh_lock)
HARNESS_coh_lock_large := $(HARNESS_coh_lock)
HARNESS_eb     := gl_formal_order.sv gl_formal_eb.sv
HARNESS_fifo   := gl_formal_order.sv gl_formal_fifo.sv
HARNESS_credit := gl_formal_order.sv gl_formal_credit.sv

# The coh_lock harness feeds gl_coh free tag rows and fabric messages, which
# break the unit's own assertions on its neighbours, so they are left out of
# that build. The harness asserts the one-owner property itself.
DEFINES_coh_lock := +define+SYNTHESIS
DEFINES_coh_lock_large := $(DEFINES_coh_lock)

SOURCES := $(addprefix $(ROOT)/rtl/,$(RTL_$(HARNESS))) \
  $(addprefix $(CURDIR)/,gl_formal_source.sv $(HARNESS_$(HARNESS)) gl_formal_tb.sv)
BUILD   := $(HARNESS)_d$(DEPTH)_c$(CREDITS)
BIN     := $(OUT)/$(BUILD)/Vgl_formal_tb

.PHONY: build run
build: $(BIN)

# -Wno-fatal: the RTL is linted by the lint target, and a harness warning
# should not stop the build. Verilator runs in the build folder so that it
# does not pick up the harnesses of other units from this one.
$(BIN): $(SOURCES) Makefile
	mkdir -p $(OUT)/$(BUILD)
	cd $(OUT)/$(BUILD) && verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --x-assign unique --x-initial unique --top-module gl_formal_tb $(DEFINES_$(HARNESS)) \
	  -GHarness='"$(HARNESS)"' -GDepth=$(DEPTH) -GMaxCredits=$(CREDITS) -GCycles=$(CYCLES) \
	  --Mdir $(OUT)/$(BUILD)/obj -o $(BIN) $(SOURCES) \
	  > $(OUT)/$(BUILD)/build.log 2>&1 || { cat $(OUT)/$(BUILD)/build.log; exit 1; }

run: build
	$(BIN) +verilator+seed+$(SEED) +verilator+rand+reset+2
