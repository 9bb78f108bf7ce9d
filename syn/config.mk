export PLATFORM         = asap7
BLY_PNR_TOP ?= bly_venc_top
export DESIGN_NAME      = $(BLY_PNR_TOP)
export DESIGN_NICKNAME  = $(BLY_PNR_TOP)

BLY_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BLY_ROOT    ?= $(abspath $(BLY_SYN_DIR)/..)
BLY_LIST    ?= $(BLY_ROOT)/rtl/bly_venc.f

# SOURCES
# The flow takes the shipped list without the macro simulation models and the bound checkers.
export VERILOG_FILES     := $(addprefix $(BLY_ROOT)/,$(shell grep -E '^[^#+-].*\.sv$$' $(BLY_LIST) | \
                              grep -v -e '/model/' -e '_checker\.sv$$'))
# Only the units that hold line-sized storage take the width.
BLY_WIDE_UNITS := bly_venc_top bly_input bly_line_store bly_reg_file
export VERILOG_TOP_PARAMS = $(if $(filter $(BLY_PNR_TOP),$(BLY_WIDE_UNITS)),MAX_WIDTH 1280)
export SDC_FILE           = $(BLY_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# MACROS
BLY_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x32 fakeram7_128x64 fakeram_512x8 fakeregfile_128x64 \
             fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(BLY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(BLY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
# The input unit packs 18 row-buffer macros into a core of about 60,000 um2, and with a 2 um halo the
# power grid could not strap the channels left between them (PDN-0179), so that unit gets wider halos.
export MACRO_PLACE_HALO = $(if $(filter bly_input,$(BLY_PNR_TOP)),6 6,2 2)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# An empty map keeps adders as generic cells, which the flow then maps with the rest of the logic.
export ADDER_MAP_FILE :=

# FLOORPLAN
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

# SIGN-OFF
# After its final report the flow writes the worst slack of every check kind at each corner, the
# recovery and removal checks of the clear pins among them, for dv/tools/bly_pnr_check.py.
export POST_FINAL_REPORT_TCL = $(BLY_ROOT)/syn/signoff.tcl

# TIMING REPAIR
# The bin buffer's register-file read addresses missed hold at the fast corner by 2.7 ps without a
# margin for the repair. The frame contexts have some 300 short flop-to-flop paths into their
# latched banks, and a 15 ps margin on every one of them ran the hold repair out of buffers, so
# that unit repairs to 5 ps. The line store ran out of buffers the same way in clock tree synthesis
# on the write data of its line RAM macros, so it repairs to 5 ps too.
export HOLD_SLACK_MARGIN = $(if $(filter bly_frame_ctx bly_line_store,$(BLY_PNR_TOP)),5,15)
