# OpenROAD flow (ASAP7) configuration of one Abacus-HCE layout unit of the Secure-boot top level.
# One file for every unit: syn/pnr/run_unit.sh sets the unit through the environment
# (HCE_PNR_TOP module, HCE_PNR_NICK unit name, HCE_PNR_FILES sources, HCE_PNR_PARAMS the
# module's parameters as instantiated in the Secure-boot top level, HCE_UNIT_CLOCK its clock
# domain, HCE_PNR_DIE the die side) and calls the flow with this file.
export PLATFORM           = asap7
export DESIGN_NAME        = $(HCE_PNR_TOP)
export DESIGN_NICKNAME    = $(HCE_PNR_NICK)
export VERILOG_FILES      = $(HCE_PNR_FILES)
export VERILOG_TOP_PARAMS = $(HCE_PNR_PARAMS)
export SDC_FILE           = $(HCE_ROOT)/syn/hce.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the ASAP7 versions of the RAM wrappers (rtl/tech/asap7): fakeregfile for
# the 1R1W arrays, fakeram7 for the one-port arrays.
HCE_RF_MACROS  = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
HCE_RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS    = $(foreach m,$(HCE_RF_MACROS) $(HCE_RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(HCE_RF_MACROS) $(HCE_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO   = 2 2

# Square die of HCE_PNR_DIE um (run_unit.sh sizes it after synthesis from the cell area and
# the unit's core utilization, or from its port count where the ports need more edge); the
# core is the die less 1.08 um on each side.
ifneq ($(HCE_PNR_DIE),)
export DIE_AREA           = 0 0 $(HCE_PNR_DIE) $(HCE_PNR_DIE)
export CORE_AREA          = 1.08 1.08 $(shell echo "$(HCE_PNR_DIE) - 1.08" | bc) \
                            $(shell echo "$(HCE_PNR_DIE) - 1.08" | bc)
endif
export PLACE_DENSITY_LB_ADDON = 0.20
export CORE_ASPECT_RATIO  = 1
export ABC_CLOCK_PERIOD_IN_PS = $(HCE_PNR_PERIOD)
export TNS_END_PERCENT    = 100
# The per-stage metric reports are skipped (time); syn/pnr/unit_report.tcl reports the routed
# unit at both corners.
export SKIP_REPORT_METRICS = 1
# Hold is repaired with a 20 ps margin: the margin of the flow's default left the first routed
# run of the context store 4.5 ps short at BC after extraction (the macro inputs' 50 ps hold).
export HOLD_SLACK_MARGIN = 20
# The core's round-constant ROM (hce_core_rom, 256 x 64 constants) is inferred as a 16,384-bit
# ROM and maps to gates; the flow refuses any memory over 4,096 bits, a check kept for every
# other unit (an array over 4,096 bits must be behind the RAM wrapper).
ifeq ($(HCE_PNR_TOP),hce_core_rom)
export SYNTH_MEMORY_MAX_BITS = 16384
endif
