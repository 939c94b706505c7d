# DESIGN
# syn.mk passes the top, the sources and the include folders through the environment
export PLATFORM = asap7
export DESIGN_NAME = $(ABD_SYN_TOP)
export DESIGN_NICKNAME = $(ABD_SYN_NAME)
export VERILOG_FILES = $(ABD_SYN_SOURCES)
export VERILOG_INCLUDE_DIRS = $(ABD_SYN_INCLUDES)
export VERILOG_DEFINES = -DABD_RAM_MACROS
export SDC_FILE = $(ABD_SYN_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The bin loops of hst and the sorting networks unroll past slang's default limit of 4000. slang
# also makes one module per instance unless instance caching is on, so abc would map each of the
# 128 bdt trees on its own.
export SYNTH_SLANG_ARGS = --unroll-limit 100000 --disable-instance-caching=false
# Modules over 1,000 gate equivalents keep their boundary and are mapped once however often they
# are instantiated
export SYNTH_HIERARCHICAL = 1
# Adders are left to abc rather than the platform's full-adder map
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# Exactly the macros that abd_ram_1rw and abd_ram_1r1w can pick
ABD_SYN_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 \
                 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ABD_SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABD_SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# LAYOUT (make pnr)
# Placement leaves room for the buffers and hold cells that timing repair adds
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20
# Timing repair works on every failing endpoint, not only the worst part
export TNS_END_PERCENT = 100
# Hold repair at clock-tree synthesis and after global routing leaves 30 ps of hold slack, because
# the detailed routes' parasitics take up to about 20 ps off the fast-corner hold slack of RAM
# macro data pins and the flow repairs no hold after detailed routing (ASAP7 times are in ps)
export HOLD_SLACK_MARGIN ?= 30
# The floorplan puts one tie cell beside every constant macro pin, such as the write masks. Where
# the macro placer abuts a row of macros at their halos, those ties sit in no free row, and the
# nearest free row can lie above the macros, about 190 rows away
export DETAIL_PLACEMENT_ARGS = -max_displacement {500 300}
