BUILDS      := large small
BUILD_DIR   := build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
COVERAGE    ?= 1
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang test coverage elab formal mutants synth-pc synth sta-top pnr pnr-eco pnr-clean pnr-all pnr-report gate model clean

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator lint: $$build"; \
	  $(VERILATOR) --lint-only -Wall --top-module hbc_top rtl/hbc_lint.vlt -f rtl/hbc_$$build.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang lint: $$build"; \
	  $(SLANG) --quiet --error-limit=50 --top hbc_top -f rtl/hbc_$$build.f || exit 1; \
	done

# TESTS
# The test builds carry coverage by default, so make coverage only reads what make test wrote.
test:
	JOBS=$(JOBS) COVERAGE=$(COVERAGE) bash dv/run_all.sh

# COVERAGE
coverage:
	bash dv/coverage_report.sh

# ELABORATION CHECKS
elab:
	@for build in $(BUILDS); do \
	  echo "yosys elab: $$build"; \
	  bash syn/elab.sh $$build $(BUILD_DIR)/elab_$$build || exit 1; \
	done

# FORMAL PROOFS
formal:
	bash formal/run.sh $(BUILD_DIR)/formal

# MUTANTS
mutants:
	JOBS=$(JOBS) bash mutants/run.sh

# SYNTHESIS
synth-pc:
	bash syn/synth_pc.sh $(BUILD_DIR)/synth_pc

synth:
	bash syn/synth_all.sh $(BUILD_DIR)/synth

# The top-level run shares the machine with a layout and a two-core CI run, so it takes two cores.
STA_JOBS ?= 2

sta-top:
	JOBS=$(STA_JOBS) bash syn/sta_top.sh $(BUILD_DIR)/sta_top

# LAYOUT AND GATE LEVEL
UNIT      ?= ingress_rd
NUM_CORES ?= 4
PNR_FLOW  = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
            WORK_HOME=$(CURDIR)/$(BUILD_DIR)/pnr UNIT=$(UNIT) NUM_CORES=$(NUM_CORES)

# Each layout records the commit it was started from, so that pnr-report can tell a stale one.
PNR_VARIANT = $(if $(FLOW_VARIANT),$(FLOW_VARIANT),base)
PNR_SOURCE  = $(BUILD_DIR)/pnr/source/$(UNIT)/$(PNR_VARIANT).txt

pnr:
	@mkdir -p $(dir $(PNR_SOURCE))
	@{ echo "commit $$(git rev-parse HEAD 2>/dev/null || echo unknown)"; \
	   echo "build $(if $(BUILD),$(BUILD),large)"; \
	   if [ -n "$$(git status --porcelain -- rtl syn/pnr ":!syn/pnr/records" 2>/dev/null)" ]; then echo "tree modified"; else echo "tree clean"; fi; \
	 } > $(PNR_SOURCE)
	$(PNR_FLOW) finish
	python3 syn/pnr_record.py $(BUILD_DIR)/pnr $(UNIT) $(PNR_VARIANT)

# A routed layout whose detailed routing kept a few violations can have the nets of ECO_NETS ripped
# up and routed again, after which the steps from fill on are run again and the record is written.
pnr-eco:
	ECO_NETS='$(ECO_NETS)' $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr/eco_route.tcl RUN_LOG_NAME_STEM=5_2_route_eco run
	$(PNR_FLOW) finish
	python3 syn/pnr_record.py $(BUILD_DIR)/pnr $(UNIT) $(PNR_VARIANT)

pnr-clean:
	$(PNR_FLOW) clean_all

pnr-report:
	python3 syn/pnr_report.py

pnr-all:
	mkdir -p $(BUILD_DIR)
	NUM_CORES=$(NUM_CORES) bash syn/pnr_all.sh

gate:
	bash syn/gate.sh $(BUILD_DIR)/gate

# PROTOCOL MODELS
model:
	@command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	bash model/run.sh $(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)
