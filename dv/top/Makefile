BUILD    ?= large
JOBS     ?= 4
LONG     ?= 0
VERILATOR ?= verilator

ROOT     := $(abspath ../..)
OUT      := $(ROOT)/build/top/$(BUILD)
FLIST    ?= $(ROOT)/rtl/hbc_$(BUILD).f
CHKLIST  := $(wildcard $(ROOT)/rtl/hbc_chk.f)
BINARY   := $(OUT)/hbc_top_tb
SELFTEST := $(ROOT)/build/top/tlm_selftest

COMMON   := $(ROOT)/dv/common
SOURCES  := $(ROOT)/dv/top/bench.cpp $(ROOT)/dv/top/tests.cpp $(ROOT)/dv/top/review_tests.cpp $(COMMON)/tlm.cpp $(COMMON)/axi_burst.cpp \
            $(COMMON)/axi_agent.cpp $(COMMON)/hbm_model.cpp
HEADERS  := $(wildcard $(ROOT)/dv/top/*.h $(COMMON)/*.h)
RTL      := $(shell sed 's|^|$(ROOT)/|' $(FLIST) $(CHKLIST) 2>/dev/null | grep '\.sv$$')

ifeq ($(BUILD),small)
BUILD_DEFINE := -DHBC_BUILD_SMALL
endif

VFLAGS := --cc --exe -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
          --top-module hbc_top --output-split 20000 -Mdir $(OUT) -o hbc_top_tb \
          -CFLAGS "-std=c++17 -O2 $(BUILD_DEFINE) -I$(COMMON) -I$(ROOT)/dv/top"
CXXOPT := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

.PHONY: build selftest run list clean

build: $(BINARY)

# Verilation depends on the RTL only, so a change to the harness recompiles just the harness.
$(OUT)/Vhbc_top.mk: $(RTL) $(FLIST) $(CHKLIST)
	@mkdir -p $(OUT)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f $(FLIST) $(if $(CHKLIST),-f $(CHKLIST)) $(SOURCES) >$(OUT)/verilate.log 2>&1 \
	  || (tail -n 40 $(OUT)/verilate.log; exit 1)

$(BINARY): $(OUT)/Vhbc_top.mk $(SOURCES) $(HEADERS)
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
