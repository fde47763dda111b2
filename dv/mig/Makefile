ROOT      ?= $(abspath ../..)
OUT       ?= $(ROOT)/build/mig
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0
CCACHE    ?= $(shell command -v ccache)
SEED      ?= 1

WAIVERS := $(wildcard $(ROOT)/rtl/hbc_lint.vlt)
RTL     := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/prim/hbc_ram_1r1w.sv $(ROOT)/rtl/hbc_migrate.sv \
           $(ROOT)/rtl/chk/hbc_ram_1r1w_chk.sv $(ROOT)/rtl/chk/hbc_migrate_chk.sv $(ROOT)/rtl/chk/hbc_migrate_cov.sv \
           $(ROOT)/dv/common/hbc_cov_dump.sv
TB_CPP  := $(ROOT)/dv/mig/mig_tb.cpp $(ROOT)/dv/common/coverage_dump.cpp
MAP_RTL := $(ROOT)/rtl/hbc_pkg.sv $(ROOT)/rtl/hbc_addr_map.sv $(ROOT)/rtl/chk/hbc_addr_map_chk.sv \
           $(ROOT)/dv/common/hbc_cov_dump.sv
MAP_CPP := $(ROOT)/dv/mig/map_swap_tb.cpp $(ROOT)/dv/common/coverage_dump.cpp
RAM_RTL := $(ROOT)/rtl/prim/hbc_ram_1r1w_asap7.sv $(ROOT)/rtl/chk/hbc_ram_1r1w_chk.sv $(ROOT)/dv/mig/fakeregfile_model.sv \
           $(ROOT)/dv/mig/hbc_ram_layout_tb.sv
RAM_CPP := $(ROOT)/dv/mig/ram_layout_tb.cpp

COMMON_FLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
                $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))
VFLAGS    := $(COMMON_FLAGS) --top-module hbc_migrate -DHBC_COV_TOP=hbc_migrate
MAP_FLAGS := $(COMMON_FLAGS) --top-module hbc_addr_map -DHBC_COV_TOP=hbc_addr_map
# The layout view is no part of the simulated design, so its bench collects no coverage.
RAM_FLAGS := --cc --exe --build -j $(JOBS) -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
             $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE)) --top-module hbc_ram_layout_tb

.PHONY: all run run-large run-small clean FORCE

all: $(OUT)/large/Vhbc_migrate $(OUT)/small/Vhbc_migrate $(OUT)/map_large/Vhbc_addr_map $(OUT)/map_small/Vhbc_addr_map \
     $(OUT)/map_mig_large/Vhbc_addr_map $(OUT)/map_mig_small/Vhbc_addr_map $(OUT)/ram_layout/Vhbc_ram_layout_tb

$(OUT)/large/Vhbc_migrate: CFG_FLAG :=
$(OUT)/small/Vhbc_migrate: CFG_FLAG := -DHBC_SMALL

# A change to the build options builds again.
$(OUT)/options: FORCE
	@mkdir -p $(OUT)
	@echo 'coverage $(COVERAGE)' | cmp -s - $@ || echo 'coverage $(COVERAGE)' >$@

$(OUT)/%/Vhbc_migrate: $(RTL) $(TB_CPP) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/$* && mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/$* -o Vhbc_migrate -CFLAGS "-O1 -std=c++17 $(CFG_FLAG)" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(RTL) $(TB_CPP) \
	  > $(OUT)/$*/build.log 2>&1 || (tail -40 $(OUT)/$*/build.log; exit 1)

# The address map alone, driven around a table swap and a migration start.
$(OUT)/map_large/Vhbc_addr_map: CFG_FLAG :=
$(OUT)/map_small/Vhbc_addr_map: CFG_FLAG := -DHBC_SMALL

$(OUT)/map_%/Vhbc_addr_map: $(MAP_RTL) $(MAP_CPP) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/map_$* && mkdir -p $(OUT)/map_$*
	$(VERILATOR) $(MAP_FLAGS) --Mdir $(OUT)/map_$* -o Vhbc_addr_map -CFLAGS "-O1 -std=c++17 $(CFG_FLAG)" \
	  $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(MAP_RTL) $(MAP_CPP) \
	  > $(OUT)/map_$*/build.log 2>&1 || (tail -40 $(OUT)/map_$*/build.log; exit 1)

# The migration engine's map, with a copy read and a copy write channel per stack.
$(OUT)/map_mig_large/Vhbc_addr_map: CFG_FLAG := -DHBC_MAP_MIGRATION
$(OUT)/map_mig_small/Vhbc_addr_map: CFG_FLAG := -DHBC_MAP_MIGRATION -DHBC_SMALL

$(OUT)/map_mig_%/Vhbc_addr_map: $(MAP_RTL) $(MAP_CPP) $(ROOT)/rtl/cfg_%/hbc_cfg_pkg.sv $(OUT)/options
	rm -rf $(OUT)/map_mig_$* && mkdir -p $(OUT)/map_mig_$*
	$(VERILATOR) $(MAP_FLAGS) -GMIGRATION=1 -GHAS_DATA=1 --Mdir $(OUT)/map_mig_$* -o Vhbc_addr_map \
	  -CFLAGS "-O1 -std=c++17 $(CFG_FLAG)" $(WAIVERS) $(ROOT)/rtl/cfg_$*/hbc_cfg_pkg.sv $(MAP_RTL) $(MAP_CPP) \
	  > $(OUT)/map_mig_$*/build.log 2>&1 || (tail -40 $(OUT)/map_mig_$*/build.log; exit 1)

# The RAM wrapper's layout view, on models of its two macros.
$(OUT)/ram_layout/Vhbc_ram_layout_tb: $(RAM_RTL) $(RAM_CPP)
	rm -rf $(OUT)/ram_layout && mkdir -p $(OUT)/ram_layout
	$(VERILATOR) $(RAM_FLAGS) --Mdir $(OUT)/ram_layout -o Vhbc_ram_layout_tb -CFLAGS "-O1 -std=c++17" \
	  $(WAIVERS) $(RAM_RTL) $(RAM_CPP) > $(OUT)/ram_layout/build.log 2>&1 || (tail -40 $(OUT)/ram_layout/build.log; exit 1)

run-large: $(OUT)/large/Vhbc_migrate
	$(OUT)/large/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2

run-small: $(OUT)/small/Vhbc_migrate
	$(OUT)/small/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2

# Every binary runs even when one fails, and the closing line adds them up.
LOGS := $(OUT)/large.log $(OUT)/small.log $(OUT)/map_large.log $(OUT)/map_small.log \
        $(OUT)/map_mig_large.log $(OUT)/map_mig_small.log $(OUT)/ram_layout.log

run: all
	@status=0; \
	$(OUT)/large/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/large.log 2>&1 || status=1; \
	$(OUT)/small/Vhbc_migrate --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/small.log 2>&1 || status=1; \
	$(OUT)/map_large/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_large.log 2>&1 || status=1; \
	$(OUT)/map_small/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_small.log 2>&1 || status=1; \
	$(OUT)/map_mig_large/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_mig_large.log 2>&1 || status=1; \
	$(OUT)/map_mig_small/Vhbc_addr_map --seed=$(SEED) +verilator+rand+reset+2 > $(OUT)/map_mig_small.log 2>&1 || status=1; \
	$(OUT)/ram_layout/Vhbc_ram_layout_tb --seed=$(SEED) > $(OUT)/ram_layout.log 2>&1 || status=1; \
	grep -hE '^(PASS|FAIL) |^  \[|%Error|Assertion' $(LOGS); \
	tail -qn1 $(LOGS) | \
	  awk '$$2 == "passed," {p += $$1; f += $$3; n++} END {if (n < 7) f++; printf "%d passed, %d failed\n", p, f}'; \
	exit $$status

clean:
	rm -rf $(OUT)/large $(OUT)/small $(OUT)/map_large $(OUT)/map_small $(OUT)/map_mig_large $(OUT)/map_mig_small $(OUT)/ram_layout

FORCE:
