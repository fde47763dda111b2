ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/thermal
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/prim/hbc_sync.sv $(ROOT)/rtl/hbc_rebalancer.sv \
           $(ROOT)/rtl/hbc_refresh_tick.sv $(ROOT)/rtl/chk/hbc_rebalancer_chk.sv \
           $(ROOT)/rtl/chk/hbc_refresh_tick_chk.sv $(ROOT)/rtl/chk/hbc_sync_chk.sv $(ROOT)/dv/thermal/hbc_thermal_tb.sv
TB_CPP  := $(ROOT)/dv/thermal/thermal_tb.cpp $(ROOT)/dv/common/hbm_model.cpp
HEADERS := $(ROOT)/dv/common/hbm_model.h $(ROOT)/dv/common/dv_rand.h

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --top-module hbc_thermal_tb

.PHONY: all run run-large run-small clean

all: $(OUT)/large/Vhbc_thermal_tb $(OUT)/small/Vhbc_thermal_tb

$(OUT)/%/Vhbc_thermal_tb: $(RTL) $(TB_CPP) $(HEADERS) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o Vhbc_thermal_tb \
	  -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/common -DBUILD_NAME=\\\"$*\\\"" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB_CPP) \
	  > $(OUT)/$*/build.log 2>&1 || (tail -40 $(OUT)/$*/build.log; exit 1)

run-large: $(OUT)/large/Vhbc_thermal_tb
	$(OUT)/large/Vhbc_thermal_tb --seed=$(SEED) $(ARGS)

run-small: $(OUT)/small/Vhbc_thermal_tb
	$(OUT)/small/Vhbc_thermal_tb --seed=$(SEED) $(ARGS)

# Both builds run even when one fails, and the closing line adds them up.
run: all
	@status=0; \
	$(OUT)/large/Vhbc_thermal_tb --seed=$(SEED) > $(OUT)/large.log 2>&1 || status=1; \
	$(OUT)/small/Vhbc_thermal_tb --seed=$(SEED) > $(OUT)/small.log 2>&1 || status=1; \
	grep -hE '^(PASS|FAIL) |^    |%Error|Assertion' $(OUT)/large.log $(OUT)/small.log; \
	tail -qn1 $(OUT)/large.log $(OUT)/small.log | \
	  awk '$$2 == "passed," {p += $$1; f += $$3; n++} END {if (n < 2) f++; printf "%d passed, %d failed\n", p, f}'; \
	exit $$status

clean:
	rm -rf $(OUT)/large $(OUT)/small
