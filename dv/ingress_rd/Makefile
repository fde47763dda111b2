ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/ingress_rd
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0
CCACHE    ?= $(shell command -v ccache)

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/hbc_ingress_pkg.sv $(ROOT)/rtl/prim/hbc_fifo.sv \
           $(ROOT)/rtl/prim/hbc_ram_1r1w.sv $(ROOT)/rtl/hbc_ingress_dec.sv $(ROOT)/rtl/hbc_ingress_rd.sv \
           $(ROOT)/rtl/chk/hbc_fifo_chk.sv $(ROOT)/rtl/chk/hbc_ram_1r1w_chk.sv \
           $(ROOT)/rtl/chk/hbc_ingress_rd_chk.sv $(ROOT)/rtl/chk/hbc_ingress_rd_prop_chk.sv
TB      := $(ROOT)/dv/ingress_rd/hbc_ingress_rd_tb.sv $(ROOT)/dv/common/hbc_cov_dump.sv \
           $(ROOT)/dv/ingress_rd/ingress_rd_tb.cpp $(ROOT)/dv/common/axi_burst.cpp \
           $(ROOT)/dv/common/coverage_dump.cpp

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --top-module hbc_ingress_rd_tb -DHBC_COV_TOP=hbc_ingress_rd_tb \
          $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))

CFLAGS_large := -O1 -std=c++17 -I$(ROOT)/dv/common
CFLAGS_small := -O1 -std=c++17 -I$(ROOT)/dv/common -DHBC_BUILD_SMALL

.PHONY: all run clean FORCE

all: $(OUT)/large/ingress_rd_tb $(OUT)/small/ingress_rd_tb

# A change to the build options builds again.
$(OUT)/options: FORCE
	@mkdir -p $(OUT)
	@echo 'coverage $(COVERAGE)' | cmp -s - $@ || echo 'coverage $(COVERAGE)' >$@

$(OUT)/%/ingress_rd_tb: $(RTL) $(TB) $(ROOT)/dv/common/axi_burst.h $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o ingress_rd_tb -CFLAGS "$(CFLAGS_$*)" $(WAIVERS) \
	  $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB) >$(OUT)/$*/build.log 2>&1 \
	  || (tail -40 $(OUT)/$*/build.log; exit 1)

# Both builds run even when one fails, and the closing line adds them up. A run
# that stops without its own closing line (an assertion, for example) counts as
# one failed test.
run: all
	@status=0; passed=0; failed=0; \
	for build in large small; do \
	  log=$(OUT)/$$build/run.log; \
	  $(OUT)/$$build/ingress_rd_tb +verilator+rand+reset+2 > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|    )' $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL ingress_rd.$$build.run stopped early, see $$log"; tail -5 $$log; \
	    failed=$$((failed + 1)); status=1; \
	  else \
	    passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

clean:
	rm -rf $(OUT)

FORCE:
