# DESIGN SELECTION
# NEN_BLOCK names the build file rtl/$(NEN_BLOCK).f and NEN_TOP its top module.
NEN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NEN_BLOCK ?= $(if $(wildcard $(NEN_ROOT)/rtl/nen_top.f),nen_top,nen_fe)
NEN_TOP ?= $(NEN_BLOCK)
NEN_FILELIST ?= $(NEN_ROOT)/rtl/$(NEN_BLOCK).f

export PLATFORM = asap7
export DESIGN_NAME = $(NEN_TOP)
export DESIGN_NICKNAME = $(NEN_BLOCK)
export VERILOG_FILES := $(addprefix $(NEN_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's|//.*||' $(NEN_FILELIST))))
export SDC_FILE = $(NEN_ROOT)/syn/constraint.sdc
export TMPDIR ?= /tmp
export NUM_CORES ?= $(shell nproc)

# REDUCED SIZE
# NEN_CFG names a configuration of nen_pkg that replaces the top's CFG parameter, for a block too
# large to lay out at full size.
NEN_CFG ?=
export VERILOG_TOP_PARAMS = $(if $(NEN_CFG),CFG nen_pkg::$(NEN_CFG))

# SYNTHESIS
# The define maps RAM wrapper arrays above 4,096 bits onto the fakeram macros.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -DNEN_ASAP7_MACROS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
# The fakeram views exist at one corner only, so both corners read the same files.
NEN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram_256x128 \
             fakeram_256x64 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(NEN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NEN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The epoch gatherer's 1,920 latch inputs need the routing of a larger die.
ifeq ($(NEN_BLOCK),nen_epoch)
NEN_UTILIZATION ?= 35
endif
NEN_UTILIZATION ?= 40
NEN_DENSITY ?= 0.60
export CORE_UTILIZATION = $(NEN_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(NEN_DENSITY)

# PINS
# Blocks whose ports crowd two tracks on M4 and M5 around their die (the dump merge takes every
# lane's dump bus, the epoch gatherer every lane's latches, the DMA every record port, the context
# control a whole pass state in and out) place their pins at one track on M4 to M7.
NEN_WIDE_PORTS = nen_dump_merge nen_epoch nen_dma nen_chctx
ifneq ($(filter $(NEN_BLOCK),$(NEN_WIDE_PORTS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# A block with a file syn/io/<block>.tcl places its port groups on the die edges that the file names.
NEN_PIN_FILE = $(NEN_ROOT)/syn/io/$(NEN_BLOCK).tcl
ifneq ($(wildcard $(NEN_PIN_FILE)),)
export IO_CONSTRAINTS = $(NEN_PIN_FILE)
endif
