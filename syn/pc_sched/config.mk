REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM    = asap7
export DESIGN_NAME ?= hbc_pc_sched
export DESIGN_NICKNAME = pc_sched

export VERILOG_FILES = $(REPO_ROOT)/rtl/cfg_large/hbc_cfg_pkg.sv \
                       $(REPO_ROOT)/rtl/hbc_pkg.sv \
                       $(REPO_ROOT)/rtl/prim/hbc_age_matrix.sv \
                       $(REPO_ROOT)/rtl/prim/hbc_gated_reg.sv \
                       $(REPO_ROOT)/rtl/hbc_refresh.sv \
                       $(REPO_ROOT)/rtl/hbc_pc_sched_timing.sv \
                       $(REPO_ROOT)/rtl/hbc_pc_sched.sv
export SDC_FILE      = $(REPO_ROOT)/syn/pc_sched/constraint.sdc

# The clock-gate wrapper instantiates the PDK's ICG, which the platform lists as DONT_USE.
export VERILOG_DEFINES    = -D HBC_ICG_CELL
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export ABC_AREA           = 0

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
