REPO       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD      ?= $(REPO)/build/dv_tb
BUILD_NAME ?= large
SEED       ?= 1
ARGS       ?=
FLIST      ?= $(REPO)/rtl/gl_l1d_$(BUILD_NAME).f
JOBS       ?= 2

TB_SRCS  := $(addprefix $(REPO)/dv/tb/,gl_tb_pkg.sv gl_tb_core.sv gl_tb_store.sv gl_tb_amo.sv gl_tb_home.sv gl_tb_top.sv)
TB_INCS  := $(addprefix $(REPO)/dv/tb/,gl_tb_directed.svh gl_tb_directed_amo.svh \
                                     gl_tb_directed_checks.svh)
REF_SRCS := $(REPO)/dv/ref/gl_ref.c
RTL_SRCS := $(wildcard $(REPO)/rtl/*.sv $(REPO)/rtl/*.f)

DEFINES_large :=
DEFINES_small := +define+GL_SMALL

SIM := $(BUILD)/$(BUILD_NAME)/Vgl_tb_top

# Warnings do not stop this build, because make lint checks the RTL on its own.
VFLAGS := --binary --timing --assert -j $(JOBS) --top-module gl_tb_top \
          --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
          -CFLAGS -O1 -CFLAGS -I$(REPO)/dv/ref +incdir+$(REPO)/dv/tb

.PHONY: build run equiv clean

build: $(SIM)

$(SIM): $(TB_SRCS) $(TB_INCS) $(REF_SRCS) $(RTL_SRCS)
	@test -f $(FLIST) || { echo "missing file list $(FLIST)"; exit 1; }
	mkdir -p $(BUILD)/$(BUILD_NAME)
	cd $(REPO) && verilator $(VFLAGS) $(DEFINES_$(BUILD_NAME)) \
	  -Mdir $(BUILD)/$(BUILD_NAME)/obj -o $(SIM) \
	  -f $(FLIST) $(TB_SRCS) $(REF_SRCS) > $(BUILD)/$(BUILD_NAME)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(BUILD_NAME)/build.log; exit 1; }

# every register starts from a random value drawn from the seed
run: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS)

# transfer equivalence: the final response of every load, per port in program order, and the
# home's memory at the end must not depend on bubbles
EQUIV_BUBBLES       := +core_bubble_pct=30 +rsp_stop_pct=30 +stall_pct=2 +store_bubble_pct=40 \
                       +home_bubble_pct=30 +evn_stop_pct=50
EQUIV_MIN_BUBBLES   ?= 10
EQUIV_MIN_RESPONSES ?= 1000
EQUIV_TRACE         := $(BUILD)/$(BUILD_NAME)/equiv

equiv: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS) \
	  +smooth +min_responses=$(EQUIV_MIN_RESPONSES) +trace=$(EQUIV_TRACE)_smooth_$(SEED).txt
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS) $(EQUIV_BUBBLES) \
	  +min_bubbles=$(EQUIV_MIN_BUBBLES) +min_responses=$(EQUIV_MIN_RESPONSES) \
	  +trace=$(EQUIV_TRACE)_bubbles_$(SEED).txt
	@cmp -s $(EQUIV_TRACE)_smooth_$(SEED).txt $(EQUIV_TRACE)_bubbles_$(SEED).txt || { \
	  echo "transfer equivalence fails for seed $(SEED), smooth run (<) against bubbles (>):"; \
	  diff $(EQUIV_TRACE)_smooth_$(SEED).txt $(EQUIV_TRACE)_bubbles_$(SEED).txt | head -20; \
	  exit 1; }
	@echo "transfer equivalence holds for seed $(SEED)"

clean:
	rm -rf $(BUILD)
