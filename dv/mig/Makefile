ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/mig
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/prim/hbc_ram_1r1w.sv $(ROOT)/rtl/hbc_migrate.sv \
           $(ROOT)/rtl/chk/hbc_migrate_chk.sv
TB_CPP  := $(ROOT)/dv/mig/mig_tb.cpp
MAP_RTL := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/hbc_addr_map.sv $(ROOT)/rtl/chk/hbc_addr_map_chk.sv
MAP_CPP := $(ROOT)/dv/mig/map_swap_tb.cpp

VFLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --top-module hbc_migrate
MAP_FLAGS := $(subst hbc_migrate,hbc_addr_map,$(VFLAGS))

.PHONY: all run run-large run-small clean

all: $(OUT)/large/Vhbc_migrate $(OUT)/small/Vhbc_migrate $(OUT)/map_large/Vhbc_addr_map $(OUT)/map_small/Vhbc_addr_map

$(OUT)/large/Vhbc_migrate: CFG_FLAG :=
$(OUT)/small/Vhbc_migrate: CFG_FLAG := -DHBC_SMALL

$(OUT)/%/Vhbc_migrate: $(RTL) $(TB_CPP) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o Vhbc_migrate -CFLAGS "-O1 -std=c++17 $(CFG_FLAG)" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB_CPP) \
	  > $(OUT)/$*/build.log 2>&1 || (tail -40 $(OUT)/$*/build.log; exit 1)

# The address map alone, driven around a table swap and a migration start.
$(OUT)/map_large/Vhbc_addr_map: CFG_FLAG :=
$(OUT)/map_small/Vhbc_addr_map: CFG_FLAG := -DHBC_SMALL

$(OUT)/map_%/Vhbc_addr_map: $(MAP_RTL) $(MAP_CPP) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv
	rm -rf $(OUT)/map_$* && mkdir -p $(OUT)/map_$*
	$(VERILATOR) $(MAP_FLAGS) --Mdir $(OUT)/map_$* -o Vhbc_addr_map -CFLAGS "-O1 -std=c++17 $(CFG_FLAG)" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(MAP_RTL) $(MAP_CPP) \
	  > $(OUT)/map_$*/build.log 2>&1 || (tail -40 $(OUT)/map_$*/build.log; exit 1)

run-large: $(OUT)/large/Vhbc_migrate
	$(OUT)/large/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2

run-small: $(OUT)/small/Vhbc_migrate
	$(OUT)/small/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2

# Every binary runs even when one fails, and the closing line adds them up.
LOGS := $(OUT)/large.log $(OUT)/small.log $(OUT)/map_large.log $(OUT)/map_small.log

run: all
	@status=0; \
	$(OUT)/large/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/large.log 2>&1 || status=1; \
	$(OUT)/small/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/small.log 2>&1 || status=1; \
	$(OUT)/map_large/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_large.log 2>&1 || status=1; \
	$(OUT)/map_small/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_small.log 2>&1 || status=1; \
	grep -hE '^(PASS|FAIL) |^  \[|%Error|Assertion' $(LOGS); \
	tail -qn1 $(LOGS) | \
	  awk '$$2 == "passed," {p += $$1; f += $$3; n++} END {if (n < 4) f++; printf "%d passed, %d failed\n", p, f}'; \
	exit $$status

clean:
	rm -rf $(OUT)/large $(OUT)/small $(OUT)/map_large $(OUT)/map_small
