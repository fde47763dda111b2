ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/regs
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0
CCACHE    ?= $(shell command -v ccache)

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/hbc_regs_pkg.sv $(ROOT)/rtl/hbc_regs_decode.sv \
           $(ROOT)/rtl/hbc_regs_errors.sv $(ROOT)/rtl/hbc_regs_counters.sv $(ROOT)/rtl/hbc_regs_apb.sv \
           $(ROOT)/rtl/hbc_regs_control.sv $(ROOT)/rtl/hbc_regs_regions.sv \
           $(ROOT)/rtl/hbc_regs_isolation.sv $(ROOT)/rtl/hbc_regs_tables.sv $(ROOT)/rtl/hbc_regs.sv \
           $(ROOT)/rtl/chk/hbc_regs_chk.sv
TB      := $(ROOT)/dv/regs/hbc_regs_tb.sv $(ROOT)/dv/common/hbc_cov_dump.sv $(ROOT)/dv/regs/hbc_regs_test.cpp \
           $(ROOT)/dv/common/coverage_dump.cpp
HEADER  := $(ROOT)/sw/include/hbc_regs.h

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --top-module hbc_regs_tb -DHBC_COV_TOP=hbc_regs_tb \
          $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))

CFLAGS_large := -O1 -I$(ROOT)/sw/include
CFLAGS_small := -O1 -I$(ROOT)/sw/include -DHBC_BUILD_SMALL

.PHONY: all run clean FORCE

all: $(OUT)/large/hbc_regs_test $(OUT)/small/hbc_regs_test

# A change to the build options builds again.
$(OUT)/options: FORCE
	@mkdir -p $(OUT)
	@echo 'coverage $(COVERAGE)' | cmp -s - $@ || echo 'coverage $(COVERAGE)' >$@

$(OUT)/%/hbc_regs_test: $(RTL) $(TB) $(HEADER) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o hbc_regs_test -CFLAGS "$(CFLAGS_$*)" $(WAIVERS) \
	  $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB) >$(OUT)/$*/build.log 2>&1 \
	  || (tail -40 $(OUT)/$*/build.log; exit 1)

# Both builds run even when one fails, and the closing line adds them up. A run
# that stops without its own closing line (an assertion, for example) counts as
# one failed test.
run: all
	@status=0; passed=0; failed=0; \
	for build in large small; do \
	  log=$(OUT)/$$build/run.log; \
	  $(OUT)/$$build/hbc_regs_test +verilator+rand+reset+2 > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|  check)' $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL regs.$$build.run stopped early, see $$log"; tail -5 $$log; \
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
