REPO            := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD           ?= $(REPO)/build/dv_tb
BUILD_NAME      ?= large
SEED            ?= 1
ARGS            ?=
FLIST           ?= $(REPO)/rtl/gl_l1d_$(BUILD_NAME).f
JOBS            ?= 2
OPT             ?= -O1
VERILATOR_EXTRA ?=
COVERAGE        ?= 0
COVER_DIR       ?= $(BUILD)/coverage

TB_SRCS  := $(addprefix $(REPO)/dv/tb/,gl_tb_pkg.sv gl_tb_core.sv gl_tb_store.sv gl_tb_amo.sv gl_tb_home.sv gl_tb_top.sv)
TB_INCS  := $(addprefix $(REPO)/dv/tb/,gl_tb_directed.svh gl_tb_directed_amo.svh \
                                     gl_tb_directed_progress.svh \
                                     gl_tb_directed_checks.svh gl_tb_directed_races.svh \
                                     gl_tb_directed_grants.svh gl_tb_directed_kills.svh \
                                     gl_tb_directed_fabric.svh gl_tb_directed_bounds.svh \
                                     gl_tb_directed_edges.svh \
                                     gl_tb_directed_owed.svh \
                                     gl_tb_directed_kill_notice.svh)
REF_SRCS := $(REPO)/dv/ref/gl_ref.c
RTL_SRCS := $(wildcard $(REPO)/rtl/*.sv $(REPO)/rtl/*.f)

DEFINES_large :=
DEFINES_small := +define+GL_SMALL

# A coverage image is built apart from the plain one, with the cover points
# of dv/cover bound into the design, and every run writes its counts to a file
# of its own under COVER_DIR.
COVER_SRCS  := $(if $(filter 1,$(COVERAGE)),$(sort $(wildcard $(REPO)/dv/cover/*.sv)))
COVER_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
IMAGE       := $(BUILD_NAME)$(if $(filter 1,$(COVERAGE)),_cov)
COVER_FILE   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)

SIM := $(BUILD)/$(IMAGE)/Vgl_tb_top

# Warnings do not stop this build, because make lint checks the RTL on its own.
# Verilator runs in REPO and is given the sources by relative name, so the
# generated C++ of two copies of the repository is the same and a compiler
# cache can share it.
# The code that runs once at start-up, which holds every coverage point's
# declaration, is compiled without optimization, because at -O1 it took one
# compiler process over a quarter of an hour.
VFLAGS := --binary --timing --assert -j $(JOBS) --top-module gl_tb_top \
          --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
          -CFLAGS -I$(REPO)/dv/ref +incdir+dv/tb -MAKEFLAGS OPT_FAST=$(OPT) -MAKEFLAGS OPT_SLOW=-O0

.PHONY: build run equiv clean

build: $(SIM)

$(SIM): $(TB_SRCS) $(TB_INCS) $(REF_SRCS) $(RTL_SRCS) $(COVER_SRCS) $(FLIST)
	@test -f $(FLIST) || { echo "missing file list $(FLIST)"; exit 1; }
	mkdir -p $(BUILD)/$(IMAGE)
	cd $(REPO) && verilator $(VFLAGS) $(COVER_FLAGS) $(VERILATOR_EXTRA) $(DEFINES_$(BUILD_NAME)) \
	  -Mdir $(BUILD)/$(IMAGE)/obj -o $(SIM) \
	  -f $(FLIST) $(patsubst $(REPO)/%,%,$(TB_SRCS) $(REF_SRCS) $(COVER_SRCS)) \
	  > $(BUILD)/$(IMAGE)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(IMAGE)/build.log; exit 1; }

# every register starts from a random value drawn from the seed
run: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS) \
	  $(call COVER_FILE,run_$(SEED))

# transfer equivalence: the final response of every load, per port in program order, and the
# home's memory at the end must not depend on bubbles
EQUIV_BUBBLES       := +core_bubble_pct=30 +rsp_stop_pct=30 +stall_pct=2 +store_bubble_pct=40 \
                       +home_bubble_pct=30 +evn_stop_pct=50
EQUIV_MIN_BUBBLES   ?= 10
EQUIV_MIN_RESPONSES ?= 1000
# The trace names carry a digest of the arguments, so two rows with one seed can run at once.
EQUIV_TRACE         := $(BUILD)/$(IMAGE)/equiv_$(shell printf '%s' '$(ARGS)' | md5sum | cut -c1-8)

equiv: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS) \
	  +smooth +min_responses=$(EQUIV_MIN_RESPONSES) +trace=$(EQUIV_TRACE)_smooth_$(SEED).txt \
	  $(call COVER_FILE,smooth_$(SEED))
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS) $(EQUIV_BUBBLES) \
	  +min_bubbles=$(EQUIV_MIN_BUBBLES) +min_responses=$(EQUIV_MIN_RESPONSES) \
	  +trace=$(EQUIV_TRACE)_bubbles_$(SEED).txt $(call COVER_FILE,bubbles_$(SEED))
	@cmp -s $(EQUIV_TRACE)_smooth_$(SEED).txt $(EQUIV_TRACE)_bubbles_$(SEED).txt || { \
	  echo "transfer equivalence fails for seed $(SEED), smooth run (<) against bubbles (>):"; \
	  diff $(EQUIV_TRACE)_smooth_$(SEED).txt $(EQUIV_TRACE)_bubbles_$(SEED).txt | head -20; \
	  exit 1; }
	@echo "transfer equivalence holds for seed $(SEED)"

clean:
	rm -rf $(BUILD)
