BUILD     ?= large
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0
VERILATOR ?= verilator
CCACHE    ?= $(shell command -v ccache)
CXX       := $(if $(CCACHE),$(CCACHE) )g++

ROOT    := $(abspath ../..)
OUT     := $(ROOT)/build/top_mig/$(BUILD)
FLIST   := $(ROOT)/rtl/hbc_$(BUILD).f
CHKLIST := $(wildcard $(ROOT)/rtl/hbc_chk.f)
MODEL_DIR := $(ROOT)/build/top/$(BUILD)
MODEL   := $(MODEL_DIR)/Vhbc_top__ALL.a
BLOCKS  := $(MODEL_DIR)/hbc_pc_sched/libhbc_pc_sched.a $(MODEL_DIR)/hbc_data_lane/libhbc_data_lane.a
BINARY  := $(OUT)/hbc_top_mig_tb
VROOT   := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)

COMMON  := $(ROOT)/dv/common
SOURCES := $(ROOT)/dv/top_mig/mig_tests.cpp $(ROOT)/dv/top_mig/review_mig_tests.cpp $(ROOT)/dv/top_mig/feature_mig_tests.cpp \
           $(ROOT)/dv/top_mig/meet_mig_tests.cpp $(ROOT)/dv/top_mig/router_mig_tests.cpp \
           $(ROOT)/dv/top_mig/mig_helpers.cpp $(ROOT)/dv/top/bench.cpp \
           $(COMMON)/tlm.cpp $(COMMON)/axi_burst.cpp $(COMMON)/axi_agent.cpp $(COMMON)/hbm_model.cpp \
           $(COMMON)/coverage_dump.cpp
HEADERS := $(wildcard $(ROOT)/dv/top_mig/*.h $(ROOT)/dv/top/*.h $(COMMON)/*.h)
OBJECTS := $(patsubst %.cpp,$(OUT)/tb/%.o,$(notdir $(SOURCES)))

ifeq ($(BUILD),small)
BUILD_DEFINE := -DHBC_BUILD_SMALL
endif

TB_FLAGS := -std=c++17 -O2 $(BUILD_DEFINE) -faligned-new -DVM_COVERAGE=$(if $(filter 1,$(COVERAGE)),1,0) -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 \
            -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 \
            -I$(MODEL_DIR) -I$(VROOT)/include -I$(VROOT)/include/vltstd -I$(COMMON) -I$(ROOT)/dv/top -I$(ROOT)/dv/top_mig

.PHONY: build run list clean FORCE

build: $(BINARY)

# The Verilated model is the one the top-level bench builds, so the RTL is verilated once per build.
# The model is always asked for, so that a change of options in the top-level bench reaches it.
$(MODEL): FORCE
	$(MAKE) -s -C $(ROOT)/dv/top build BUILD=$(BUILD)

$(OUT)/tb/%.o: $(ROOT)/dv/top_mig/%.cpp $(HEADERS) $(MODEL)
	@mkdir -p $(OUT)/tb
	$(CXX) $(TB_FLAGS) -c -o $@ $<

$(OUT)/tb/%.o: $(ROOT)/dv/top/%.cpp $(HEADERS) $(MODEL)
	@mkdir -p $(OUT)/tb
	$(CXX) $(TB_FLAGS) -c -o $@ $<

$(OUT)/tb/%.o: $(COMMON)/%.cpp $(HEADERS) $(MODEL)
	@mkdir -p $(OUT)/tb
	$(CXX) $(TB_FLAGS) -c -o $@ $<

# The runtime objects are those the top-level bench compiled, found when the link runs.
$(BINARY): $(OBJECTS) $(MODEL)
	$(CXX) -o $@ $(OBJECTS) $(wildcard $(MODEL_DIR)/verilated*.o) $(MODEL) $(BLOCKS) -pthread -latomic

run: $(BINARY)
	@bash $(ROOT)/dv/top_mig/run_tests.sh $(BINARY) $(BUILD) $(JOBS)

list: $(BINARY)
	@$(BINARY) +list

clean:
	rm -rf $(OUT)

FORCE:
