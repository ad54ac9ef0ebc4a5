ROOT    := $(abspath ../..)
OUT     ?= $(ROOT)/build/dv/cells
SEED    ?= 1
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_eb.sv gl_fifo.sv gl_rr_arb.sv gl_prio_arb.sv \
             gl_credit_tx.sv gl_credit_rx.sv gl_fab_queue.sv gl_ram_1p.sv)
TB      := gl_cells_tb_pkg.sv gl_cells_src.sv gl_cells_sink.sv gl_cells_tb.sv

.PHONY: build run run_ram
build: $(OUT)/Vgl_cells_tb $(OUT)/Vgl_ram_tb

# -Wno-fatal: the RTL is linted by the lint target, and a testbench warning
# should not stop the build.
$(OUT)/Vgl_cells_tb: $(RTL) $(TB) Makefile
	mkdir -p $(OUT)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --x-assign unique --x-initial unique \
	  --Mdir $(OUT)/obj --top-module gl_cells_tb -o $(OUT)/Vgl_cells_tb $(RTL) $(TB) \
	  > $(OUT)/build.log 2>&1 || { cat $(OUT)/build.log; exit 1; }

run: $(OUT)/Vgl_cells_tb
	$(OUT)/Vgl_cells_tb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# The RAM wrapper is built with SYNTHESIS defined so that it tiles the macro
# models of gl_fakeram_models.sv.
RAM_TB  := gl_cells_tb_pkg.sv gl_fakeram_models.sv gl_ram_check.sv gl_ram_tb.sv

$(OUT)/Vgl_ram_tb: $(ROOT)/rtl/gl_ram_1p.sv $(RAM_TB) Makefile
	mkdir -p $(OUT)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 -DSYNTHESIS \
	  --x-assign unique --x-initial unique \
	  --Mdir $(OUT)/obj_ram --top-module gl_ram_tb -o $(OUT)/Vgl_ram_tb \
	  $(ROOT)/rtl/gl_ram_1p.sv $(RAM_TB) > $(OUT)/build_ram.log 2>&1 \
	  || { cat $(OUT)/build_ram.log; exit 1; }

run_ram: $(OUT)/Vgl_ram_tb
	$(OUT)/Vgl_ram_tb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
