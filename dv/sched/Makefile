ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/sched
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0
CXX       ?= g++
CCACHE    ?= $(shell command -v ccache)

# The scheduler and whatever it instantiates are found by module name under rtl/.
SCHED_DIR ?= $(ROOT)/rtl
CHECKERS  ?= $(wildcard $(ROOT)/rtl/chk/hbc_pc_sched_chk.sv $(ROOT)/rtl/chk/hbc_refresh_chk.sv \
               $(ROOT)/rtl/chk/hbc_age_matrix_chk.sv $(ROOT)/rtl/chk/hbc_fifo_chk.sv $(ROOT)/rtl/chk/hbc_rr_arb_chk.sv \
               $(ROOT)/rtl/chk/hbc_gated_reg_chk.sv \
               $(ROOT)/rtl/chk/hbc_pc_sched_cov.sv $(ROOT)/rtl/chk/hbc_refresh_cov.sv \
               $(ROOT)/rtl/chk/hbc_pc_sched_prop_chk.sv $(ROOT)/dv/sched/hbc_pc_sched_prop_bind.sv)
WAIVERS   := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)

PRIMS   := $(wildcard $(ROOT)/rtl/prim/*.sv)
TB_SV   := $(ROOT)/dv/sched/hbc_pc_sched_tb.sv
TB_CPP  := $(ROOT)/dv/sched/sched_tb.cpp $(ROOT)/dv/common/hbm_model.cpp $(ROOT)/dv/common/coverage_dump.cpp
DUMP    := $(ROOT)/dv/common/hbc_cov_dump.sv
HEADERS := $(ROOT)/dv/common/hbm_model.h

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) \
          $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE)) -DHBC_COV_TOP=hbc_pc_sched_tb \
          --top-module hbc_pc_sched_tb -y $(SCHED_DIR) -y $(ROOT)/rtl/prim \
          -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/common"

.PHONY: all test test-large test-small test-icg selftest soak clean FORCE

all: $(OUT)/large/Vhbc_pc_sched_tb $(OUT)/small/Vhbc_pc_sched_tb $(OUT)/icg/Vhbc_pc_sched_tb $(OUT)/hbm_model_selftest

# A change to the build options builds again.
$(OUT)/options: FORCE
	@mkdir -p $(OUT)
	@echo 'coverage $(COVERAGE)' | cmp -s - $@ || echo 'coverage $(COVERAGE)' >$@

$(OUT)/%/Vhbc_pc_sched_tb: $(TB_SV) $(TB_CPP) $(DUMP) $(HEADERS) $(PRIMS) $(CHECKERS) $(wildcard $(SCHED_DIR)/*.sv) \
                           $(OUT)/options
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o Vhbc_pc_sched_tb $(WAIVERS) \
	  $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(ROOT)/rtl/hbc_pkg.sv $(PRIMS) $(CHECKERS) $(TB_SV) $(DUMP) $(TB_CPP) \
	  > $(OUT)/$*/build.log 2>&1 || (tail -40 $(OUT)/$*/build.log; exit 1)

# The large build again with the gated registers clocked through a model of the PDK clock gate.
$(OUT)/icg/Vhbc_pc_sched_tb: $(TB_SV) $(TB_CPP) $(HEADERS) $(PRIMS) $(CHECKERS) $(wildcard $(SCHED_DIR)/*.sv) $(ROOT)/dv/sched/icg_model.sv \
                           $(DUMP) $(OUT)/options
	rm -rf $(OUT)/icg && mkdir -p $(OUT)/icg
	$(VERILATOR) $(VFLAGS) -DHBC_ICG_CELL --Mdir $(OUT)/icg -o Vhbc_pc_sched_tb $(WAIVERS) \
	  $(ROOT)/rtl/cfg_large/hbc_cfg_pkg.sv $(ROOT)/rtl/hbc_pkg.sv $(PRIMS) $(ROOT)/dv/sched/icg_model.sv $(CHECKERS) \
	  $(TB_SV) $(DUMP) $(TB_CPP) > $(OUT)/icg/build.log 2>&1 || (tail -40 $(OUT)/icg/build.log; exit 1)

test-icg: $(OUT)/icg/Vhbc_pc_sched_tb
	$(OUT)/icg/Vhbc_pc_sched_tb --build=large-icg $(ARGS)

$(OUT)/hbm_model_selftest: $(ROOT)/dv/common/hbm_model_selftest.cpp $(ROOT)/dv/common/hbm_model.cpp $(HEADERS)
	mkdir -p $(OUT)
	$(CXX) -O1 -std=c++17 -Wall -Wextra -I$(ROOT)/dv/common -o $@ $(ROOT)/dv/common/hbm_model_selftest.cpp \
	  $(ROOT)/dv/common/hbm_model.cpp

selftest: $(OUT)/hbm_model_selftest
	$(OUT)/hbm_model_selftest

test-large: $(OUT)/large/Vhbc_pc_sched_tb
	$(OUT)/large/Vhbc_pc_sched_tb --build=large $(ARGS)

test-small: $(OUT)/small/Vhbc_pc_sched_tb
	$(OUT)/small/Vhbc_pc_sched_tb --build=small $(ARGS)

# Every bench runs even when one fails, and the closing line adds them up.
test: all
	@status=0; \
	$(OUT)/hbm_model_selftest > $(OUT)/selftest.log || status=1; \
	tail -1 $(OUT)/selftest.log | sed 's/^/hbm_model_selftest: /'; \
	grep FAIL $(OUT)/selftest.log || true; \
	$(OUT)/large/Vhbc_pc_sched_tb --build=large $(ARGS) | tee $(OUT)/large.log || status=1; \
	$(OUT)/small/Vhbc_pc_sched_tb --build=small $(ARGS) | tee $(OUT)/small.log || status=1; \
	$(OUT)/icg/Vhbc_pc_sched_tb --build=large-icg $(ARGS) | tee $(OUT)/icg.log || status=1; \
	tail -qn1 $(OUT)/selftest.log $(OUT)/large.log $(OUT)/small.log $(OUT)/icg.log | \
	  awk '{p += $$1; f += $$3} END {printf "%d passed, %d failed\n", p, f}'; \
	exit $$status

# Extra seeds on top of the named ones, for longer runs outside CI.
SEEDS ?= 1 2 3 4 5 6 7 8
soak: $(OUT)/large/Vhbc_pc_sched_tb $(OUT)/small/Vhbc_pc_sched_tb
	@for s in $(SEEDS); do for b in large small; do \
	  $(OUT)/$$b/Vhbc_pc_sched_tb --build=$$b --seed=$$s $(ARGS) | sed "s/^/seed $$s: /"; \
	done; done | tee $(OUT)/soak.log | grep -v "^seed [0-9]*: PASS"; \
	! grep -q "^seed [0-9]*: FAIL" $(OUT)/soak.log

clean:
	rm -rf $(OUT)/large $(OUT)/small $(OUT)/icg $(OUT)/hbm_model_selftest

FORCE:
