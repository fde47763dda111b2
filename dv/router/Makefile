ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/router
VERILATOR ?= verilator
JOBS      ?= 2
COVERAGE  ?= 0
CCACHE    ?= $(shell command -v ccache)
SEED      ?= 1

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/prim/hbc_rr_arb.sv $(ROOT)/rtl/prim/hbc_rst_sync.sv \
           $(ROOT)/rtl/hbc_stack_router.sv $(ROOT)/rtl/chk/hbc_rr_arb_chk.sv $(ROOT)/rtl/chk/hbc_rst_sync_chk.sv \
           $(ROOT)/rtl/chk/hbc_stack_router_chk.sv \
           $(ROOT)/dv/common/hbc_cov_dump.sv $(ROOT)/dv/router/hbc_router_tb.sv
TB_CPP  := $(ROOT)/dv/router/router_tb.cpp $(ROOT)/dv/common/coverage_dump.cpp
HEADERS := $(ROOT)/dv/common/dv_rand.h

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
          --top-module hbc_router_tb -DHBC_COV_TOP=hbc_router_tb \
          $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))

.PHONY: all run run-large run-small clean FORCE

all: $(OUT)/large/Vhbc_router_tb $(OUT)/small/Vhbc_router_tb

# A change to the build options builds again.
$(OUT)/options: FORCE
	@mkdir -p $(OUT)
	@echo 'coverage $(COVERAGE)' | cmp -s - $@ || echo 'coverage $(COVERAGE)' >$@

$(OUT)/%/Vhbc_router_tb: $(RTL) $(TB_CPP) $(HEADERS) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o Vhbc_router_tb \
	  -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/common -DBUILD_NAME=\\\"$*\\\"" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB_CPP) \
	  > $(OUT)/$*/build.log 2>&1 || (tail -40 $(OUT)/$*/build.log; exit 1)

run-large: $(OUT)/large/Vhbc_router_tb
	$(OUT)/large/Vhbc_router_tb --seed=$(SEED) $(ARGS)

run-small: $(OUT)/small/Vhbc_router_tb
	$(OUT)/small/Vhbc_router_tb --seed=$(SEED) $(ARGS)

# Both builds run even when one fails, and the closing line adds them up.
run: all
	@status=0; \
	$(OUT)/large/Vhbc_router_tb --seed=$(SEED) > $(OUT)/large.log 2>&1 || status=1; \
	$(OUT)/small/Vhbc_router_tb --seed=$(SEED) > $(OUT)/small.log 2>&1 || status=1; \
	grep -hE '^(PASS|FAIL) |^    |%Error|Assertion' $(OUT)/large.log $(OUT)/small.log; \
	tail -qn1 $(OUT)/large.log $(OUT)/small.log | \
	  awk '$$2 == "passed," {p += $$1; f += $$3; n++} END {if (n < 2) f++; printf "%d passed, %d failed\n", p, f}'; \
	exit $$status

clean:
	rm -rf $(OUT)/large $(OUT)/small

FORCE:
