export PLATFORM      = asap7
export DESIGN_NAME  ?= hk_rsp
export DESIGN_NICKNAME = $(DESIGN_NAME)

export HK_ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -n 's|^rtl/|$(HK_ROOT)/rtl/|p' $(HK_ROOT)/rtl/hk_rsp.f)
export VERILOG_INCLUDE_DIRS = $(HK_ROOT)/rtl
export VERILOG_DEFINES = -D HK_SYNTH_MACROS
export SDC_FILE      = $(HK_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS    = -noabc
export SYNTH_HIERARCHICAL = 1
# Every unit stays a module of its own, also where its own logic is below the
# flow's keep size, so that cell counts are reported per unit.
ifeq ($(DESIGN_NAME),hk_rsp)
export SYNTH_KEEP_MODULES = $(foreach unit,ctl snap cov cfma chol spec sfu iqc,hk_$(unit)$$hk_rsp.u_$(unit))
endif
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
# hk_snap is the densest unit in wiring (the calibration and the snapshot
# buffer muxes). At 0.55 detailed routing left thousands of M2 end-of-line
# and spacing violations after three iterations; at 0.45 with one site of
# padding on each side of a cell it routes clean.
ifeq ($(DESIGN_NAME),hk_snap)
export PLACE_DENSITY = 0.45
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
else
export PLACE_DENSITY = 0.55
endif

# LAYOUT AND GATE-LEVEL RUNS
# HK_DEFINES adds defines to one run, such as -D HK_PROOF_SIZE for the
# gate-level test or a reduced lane count for the layout of a large unit.
HK_DEFINES ?=
export VERILOG_DEFINES += $(HK_DEFINES)

# Hold is repaired twice. The first repair, on placement parasitics before
# routing, uses the margin below. The 4,096 flops of the denominator register
# files of hk_spec sit 0 to 5 ps above hold after the clock tree, where a
# 10 ps margin gives each a buffer and takes the repair past its buffer
# limit, so hk_spec gets 3 ps there. The second repair, on global-route
# parasitics, uses 20 ps for every design (syn/pnr_grt_hold.tcl), because
# detailed routing took up to 17 ps of hold from an endpoint repaired to
# 10 ps after global routing.
ifeq ($(DESIGN_NAME),hk_spec)
export HOLD_SLACK_MARGIN = 3
else
export HOLD_SLACK_MARGIN = 10
endif

# The clock tree is built without an insertion delay target for the macros.
# With one, the macro clock pins were balanced on slow-corner arrival and
# reached the Z file macros of hk_chol_subst 30 to 70 ps after the registers
# that drive their pins at the fast corner, against the fake macros' 50 ps
# hold time plus the clock uncertainty. Their Liberty files carry no
# insertion delay to balance.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

# Before the clock tree is built, each port's delays are counted from the
# clock pin of the register or macro at the end of the port's shortest path
# (see the script).
export PRE_CTS_TCL = $(HK_ROOT)/syn/pnr_port_clocks.tcl

# Sets the hold margin of the repair after global routing (see above).
export PRE_GLOBAL_ROUTE_TCL = $(HK_ROOT)/syn/pnr_grt_hold.tcl
