ROOT    := $(abspath ../..)
OUT     ?= $(ROOT)/build/dv/cells
SEED    ?= 1
RTL     := $(addprefix $(ROOT)/rtl/,gl_pkg.sv gl_eb.sv gl_fifo.sv gl_rr_arb.sv gl_prio_arb.sv \
             gl_credit_tx.sv gl_credit_rx.sv gl_fab_queue.sv gl_ram_1p.sv)
TB      := gl_cells_tb_pkg.sv gl_cells_src.sv gl_cells_sink.sv gl_cells_tb.sv

# COVERAGE=1 builds a separate image with coverage counters, and every run
# writes its counts to a file of its own under COVER_DIR.
COVERAGE    ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
COVER_DIR   ?= $(OUT)/coverage
IMAGE       := $(OUT)$(if $(filter 1,$(COVERAGE)),/cov)

.PHONY: build run run_ram
build: $(IMAGE)/Vgl_cells_tb $(IMAGE)/Vgl_ram_tb

# -Wno-fatal: the RTL is linted by the lint target, and a testbench warning
# should not stop the build.
$(IMAGE)/Vgl_cells_tb: $(RTL) $(TB) Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COVER_FLAGS) \
	  --x-assign unique --x-initial unique \
	  --Mdir $(IMAGE)/obj --top-module gl_cells_tb -o $(IMAGE)/Vgl_cells_tb $(RTL) $(TB) \
	  > $(IMAGE)/build.log 2>&1 || { cat $(IMAGE)/build.log; exit 1; }

run: $(IMAGE)/Vgl_cells_tb
	$(IMAGE)/Vgl_cells_tb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  $(call COVER_FILE,cells_$(SEED))

# The RAM wrapper is built with SYNTHESIS defined so that it tiles the macro
# models of gl_fakeram_models.sv.
RAM_TB  := gl_cells_tb_pkg.sv gl_fakeram_models.sv gl_ram_check.sv gl_ram_tb.sv

$(IMAGE)/Vgl_ram_tb: $(ROOT)/rtl/gl_ram_1p.sv $(RAM_TB) Makefile
	mkdir -p $(IMAGE)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 -DSYNTHESIS \
	  $(COVER_FLAGS) --x-assign unique --x-initial unique \
	  --Mdir $(IMAGE)/obj_ram --top-module gl_ram_tb -o $(IMAGE)/Vgl_ram_tb \
	  $(ROOT)/rtl/gl_ram_1p.sv $(RAM_TB) > $(IMAGE)/build_ram.log 2>&1 \
	  || { cat $(IMAGE)/build_ram.log; exit 1; }

run_ram: $(IMAGE)/Vgl_ram_tb
	$(IMAGE)/Vgl_ram_tb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  $(call COVER_FILE,ram_$(SEED))
