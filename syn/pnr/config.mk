# Block layout on ASAP7

export PLATFORM = asap7

# Block from the environment
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export VERILOG_FILES = $(PNR_SOURCES)
export VERILOG_DEFINES = -D DLN_RAM_MACROS
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# Skip the generic ABC pass inside synth, because the flow maps with its own
# liberty ABC pass afterwards.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
ifneq ($(strip $(PNR_MACROS)),)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Timing repair
# Over-repair hold by 35 ps because the output ports lost about 30 ps of fast-corner
# hold slack between the repair after global routing and the extracted final timing.
# A 60 ps margin ran the hold repair of snap into its buffer limit.
export HOLD_SLACK_MARGIN ?= 35
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100

# Report setup and hold at each corner after extraction
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_slack.tcl
