export PLATFORM = asap7

# A unit run sets DESIGN_NAME to the unit on the command line.
export DESIGN_NAME = mdk_top

# build selection
MDK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MDK_BUILD ?= full
MDK_FILELIST ?= $(MDK_ROOT)/rtl/$(MDK_BUILD).f
export DESIGN_NICKNAME = mdk_$(MDK_BUILD)

# sources, include directories and defines from the file list
mdk_entries := $(shell cd $(MDK_ROOT) && awk -f syn/filelist.awk $(MDK_FILELIST))
export VERILOG_FILES = $(addprefix $(MDK_ROOT)/,$(filter %.v %.sv,$(mdk_entries)))
export VERILOG_INCLUDE_DIRS = \
	$(addprefix $(MDK_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(mdk_entries))))
export VERILOG_DEFINES = -D MDK_SYNTH_MACROS \
	$(patsubst +define+%,-D %,$(filter +define+%,$(mdk_entries)))
export SDC_FILE = $(MDK_ROOT)/syn/constraints.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Area mapping, and Yosys's own Brent-Kung carry chains in place of the flow's
# Kogge-Stone map (any value here replaces that map). On the full build the two
# take about 5,000 cells off the speed mapping and still leave positive setup
# slack after synthesis at 2.60 ns in the slow corner, and least area wins.
export ABC_AREA = 1
export SYNTH_OPERATIONS_ARGS = -booth

# An empty adder map keeps the generic parallel-prefix adders instead of
# ripple chains of full-adder cells.
export ADDER_MAP_FILE =

# memory macros
MDK_MACROS = fakeram_256x128 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
	fakeram7_256x34 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 \
	fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MDK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MDK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# Utilization counts the macros, and a unit whose macros outweigh its logic
# (mdk_rbuf, mdk_bcm) needs the room to set them in one row with their halos,
# so units run at 30 percent. The pins sit on the edge two tracks apart, and
# mdk_csr's 2,704 pins would take 84 percent of the pin slots that 30 percent
# gives its logic; that layout still had 424 routing violations after the third
# iteration of its detailed route. At 10 percent the pins take about half.
MDK_UTILIZATION_mdk_csr = 10
export CORE_UTILIZATION = $(or $(MDK_UTILIZATION_$(DESIGN_NAME)),30)
export PLACE_DENSITY = 0.60

# hold repair margin, in ps
# Repair after clock tree synthesis and global route sees estimated wires, and
# the extracted routes have taken up to 11 ps of hold away from paths that it
# left at zero (register to output on a gated clock branch). The margin keeps
# those paths positive after the detailed route.
# mdk_ing drives 322 outputs straight from flops, and a hold buffer on each
# would pass the repair's limit of 20 percent added buffers, so it repairs to
# zero. mdk_axw writes its register files from flops, whose data pins hold for
# 50 ps, and reaches that limit with a margin of 20 ps, so it repairs to 15.
MDK_HOLD_MARGIN_mdk_ing = 0
MDK_HOLD_MARGIN_mdk_axw = 15
export HOLD_SLACK_MARGIN = $(or $(MDK_HOLD_MARGIN_$(DESIGN_NAME)),20)
