BUILD     ?= large
JOBS      ?= $(shell nproc)
LONG      ?= 0
COVERAGE  ?= 0
VERILATOR ?= verilator
CCACHE    ?= $(shell command -v ccache)

ROOT     := $(abspath ../..)
OUT      := $(ROOT)/build/top/$(BUILD)
FLIST    ?= $(ROOT)/rtl/hbc_$(BUILD).f
CHKLIST  := $(wildcard $(ROOT)/rtl/hbc_chk.f)
BINARY   := $(OUT)/hbc_top_tb
SELFTEST := $(ROOT)/build/top/tlm_selftest
WAIVERS  := $(ROOT)/rtl/hbc_lint.vlt

COMMON   := $(ROOT)/dv/common
SOURCES  := $(ROOT)/dv/top/bench.cpp $(ROOT)/dv/top/tests.cpp $(ROOT)/dv/top/review_tests.cpp $(ROOT)/dv/top/feature_tests.cpp $(ROOT)/dv/top/sched_feature_tests.cpp $(ROOT)/dv/top/meet_tests.cpp $(ROOT)/dv/top/router_tests.cpp $(ROOT)/dv/top/reset_refresh_tests.cpp $(ROOT)/dv/top/fence_pool_tests.cpp \
            $(COMMON)/tlm.cpp $(COMMON)/axi_burst.cpp \
            $(COMMON)/axi_agent.cpp $(COMMON)/hbm_model.cpp $(COMMON)/coverage_dump.cpp
HEADERS  := $(wildcard $(ROOT)/dv/top/*.h $(COMMON)/*.h)
RTL      := $(shell sed 's|^|$(ROOT)/|' $(FLIST) 2>/dev/null | grep '\.s\?v$$')
CHECKERS := $(shell sed 's|^|$(ROOT)/|' $(CHKLIST) 2>/dev/null | grep '\.sv$$')

ifeq ($(BUILD),small)
BUILD_DEFINE := -DHBC_BUILD_SMALL
endif

# HIERARCHICAL BLOCKS
# The schedulers and data lanes are verilated and compiled once each as libraries, and the top
# links one copy per instance. Verilator's own --hierarchical cannot be used because the bound
# checkers reach into these modules, so each library gets the checkers bound inside it and the
# top gets the rest. The primitives of the data lane are used outside it as well, so their checkers
# go into its library and into the top.
BLOCKS             := hbc_pc_sched hbc_data_lane
SHARED_CHECKERS    := %/hbc_fifo_chk.sv %/hbc_rr_arb_chk.sv %/hbc_ram_1r1w_chk.sv
BLOCK_hbc_pc_sched  := %/hbc_pc_sched_chk.sv %/hbc_pc_sched_cov.sv \
                       %/hbc_refresh_chk.sv %/hbc_refresh_cov.sv %/hbc_age_matrix_chk.sv %/hbc_gated_reg_chk.sv
BLOCK_hbc_data_lane := %/hbc_data_lane_chk.sv %/hbc_data_lane_cov.sv $(SHARED_CHECKERS)

# GATE-LEVEL BUILD
# With GATE=1 the file list holds a gate-level model of hbc_top, verilated whole and without the
# block libraries or the bound checkers, whose modules are gone from a flat netlist.
ifeq ($(GATE),1)
BLOCKS   :=
CHECKERS :=
endif

TOP_RTL       := $(filter-out $(foreach block,$(BLOCKS),%/$(block).sv),$(RTL))
TOP_CHECKERS  := $(filter-out $(filter-out $(SHARED_CHECKERS),$(foreach block,$(BLOCKS),$(BLOCK_$(block)))),$(CHECKERS))
WRAPPERS      := $(foreach block,$(BLOCKS),$(OUT)/$(block)/$(block).sv)
LIBRARIES     := $(foreach block,$(BLOCKS),$(OUT)/$(block)/lib$(block).a)

# Generated code is compiled at -O1. At -O2 the largest file of the large build took four times as
# long to compile.
CXXOPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(if $(CCACHE),OBJCACHE=$(CCACHE))

COVFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
VCOMMON  := -Wall -Wno-fatal --assert --x-assign unique --x-initial unique $(COVFLAGS) $(WAIVERS)
VSPLIT   := --output-split 20000

# Short functions keep each compile job of a gate-level model near 1 GB. Initial edge triggers
# let a reset held from time zero clear the flops whose gated clock does not run.
ifeq ($(GATE),1)
VCOMMON  := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --x-initial-edge
VSPLIT   := --output-split 20000 --output-split-cfuncs 2000
endif

VFLAGS   := --cc --exe $(VCOMMON) --top-module hbc_top $(VSPLIT) -Mdir $(OUT) -o hbc_top_tb \
            -DHBC_COV_TOP=hbc_top -CFLAGS "-std=c++17 $(BUILD_DEFINE) -I$(COMMON) -I$(ROOT)/dv/top"

.PHONY: build selftest run list clean

build: $(BINARY)

# A change to the build options starts from an empty folder, because the objects of the harness
# do not depend on the options.
$(OUT)/options: FORCE
	@echo '$(VCOMMON) $(BLOCKS)' | cmp -s - $@ || (rm -rf $(OUT) && mkdir -p $(OUT) && echo '$(VCOMMON) $(BLOCKS)' >$@)

define block_rules
$(OUT)/$(1)/$(1).sv: $(RTL) $(CHECKERS) $(FLIST) $(CHKLIST) $(COMMON)/hbc_cov_dump.sv $(OUT)/options
	@rm -rf $(OUT)/$(1) && mkdir -p $(OUT)/$(1)
	$(VERILATOR) --cc $(VCOMMON) --top-module $(1) --lib-create $(1) --prefix V$(1) -Mdir $(OUT)/$(1) \
	  -DHBC_COV_TOP=$(1) $(RTL) $$(filter $(BLOCK_$(1)),$(CHECKERS)) $(COMMON)/hbc_cov_dump.sv \
	  >$(OUT)/$(1)/verilate.log 2>&1 \
	  || (tail -n 40 $(OUT)/$(1)/verilate.log; exit 1)

# The libraries leave out the Verilator runtime, which the top compiles and links once.
$(OUT)/$(1)/lib$(1).a: $(OUT)/$(1)/$(1).sv
	$(MAKE) -s -C $(OUT)/$(1) -f V$(1).mk -j $(JOBS) $(CXXOPT) VK_GLOBAL_OBJS= lib$(1).a \
	  >$(OUT)/$(1)/compile.log 2>&1 \
	  || (tail -n 40 $(OUT)/$(1)/compile.log; exit 1)
endef
$(foreach block,$(BLOCKS),$(eval $(call block_rules,$(block))))

# The harness files are named in the generated make file, so a change to their list verilates the
# top again. The stamp is rewritten only when the list changes.
$(OUT)/sources: $(OUT)/options FORCE
	@echo '$(SOURCES)' | cmp -s - $@ || echo '$(SOURCES)' >$@

# Verilation depends on the RTL only, so a change to the harness recompiles just the harness.
$(OUT)/Vhbc_top.mk: $(RTL) $(CHECKERS) $(FLIST) $(CHKLIST) $(WRAPPERS) $(COMMON)/hbc_cov_dump.sv $(OUT)/options $(OUT)/sources
	@mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) $(TOP_RTL) $(WRAPPERS) $(TOP_CHECKERS) $(COMMON)/hbc_cov_dump.sv $(SOURCES) \
	  $(LIBRARIES) >$(OUT)/verilate.log 2>&1 || (tail -n 40 $(OUT)/verilate.log; exit 1)

$(BINARY): $(OUT)/Vhbc_top.mk $(LIBRARIES) $(SOURCES) $(HEADERS)
	$(MAKE) -s -C $(OUT) -f Vhbc_top.mk -j $(JOBS) $(CXXOPT) hbc_top_tb >$(OUT)/compile.log 2>&1 \
	  || (tail -n 40 $(OUT)/compile.log; exit 1)

$(SELFTEST): $(COMMON)/tlm_selftest.cpp $(COMMON)/tlm.cpp $(COMMON)/axi_burst.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O1 -Wall -Wextra -I$(COMMON) $(filter %.cpp,$^) -o $@

selftest: $(SELFTEST)
	@$(SELFTEST)

run: $(SELFTEST) $(BINARY)
	@bash $(ROOT)/dv/top/run_tests.sh $(BINARY) $(BUILD) $(JOBS) $(LONG) $(SELFTEST)

list: $(BINARY)
	@$(BINARY) +list

clean:
	rm -rf $(OUT) $(SELFTEST)

FORCE:
