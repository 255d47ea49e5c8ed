# OpenROAD flow configuration on ASAP7, shared by make synth and make pnr

NENG ?= 4
MPAR ?= 8
LLR_WIDTH ?= 5

# ekt_top unless a unit is laid out on its own with its own parameters
UNIT ?= ekt_top
UNIT_PARAMS ?= NENG $(NENG) MPAR $(MPAR) LLR_WIDTH $(LLR_WIDTH)

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7
export FLOW_VARIANT ?= n$(NENG)_m$(MPAR)_q$(LLR_WIDTH)

EKT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
EKT_RTL := $(EKT_ROOT)/rtl

export VERILOG_FILES = $(addprefix $(EKT_RTL)/,$(shell cd $(EKT_RTL) && grep -h '\.v$$' ekt_lane.f ekt_engine.f ekt_top.f))
export VERILOG_INCLUDE_DIRS = $(EKT_RTL)/include
export VERILOG_DEFINES = -D EKT_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(EKT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# make synth builds the full size in parts (the top, the engine, the lane and
# the other large units), each with the parts below it as black boxes, and
# keeps the units that make pnr lays out so that their ports can be timed.
# Every part but the lane is flattened around its kept units (EKT_FLAT=1),
# because the flow cannot weigh a black box when it decides which modules to
# keep. Other builds keep every module above the platform's keep size, which
# keeps each abc run small.
#
# Yosys names a unit by its instance path after a '$', which no layer of make
# and shell passes intact, so EKT_KEEP carries '@' in its place.
EKT_BLACKBOXES ?=
EKT_KEEP ?=
EKT_FLAT ?= $(if $(EKT_BLACKBOXES),1,0)
export SYNTH_BLACKBOXES = $(EKT_BLACKBOXES)
export SYNTH_KEEP_MODULES = $(subst @,$$,$(EKT_KEEP))
export SYNTH_HIERARCHICAL = $(if $(filter 1,$(EKT_FLAT)),0,1)

# Frame store slots and band delays are tiled from the 1R1W register file
# macros, the 64-word one for 64-word arrays (a slot at MPAR = 16)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The emit feed's held-word ring (LANE_EMIT_LAT words of 832 bits at MPAR=8,
# of up to 3,840 bits at MPAR=16, which Yosys counts as 8 words) is inferred
# as a memory and built from flops, as intended
ifneq ($(findstring MPAR 16,$(UNIT_PARAMS)),)
export SYNTH_MEMORY_MAX_BITS = 32768
else
export SYNTH_MEMORY_MAX_BITS = 8192
endif

# Slow corner for synthesis, both corners for layout
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's adder map gives slower ripple adders than abc finds alone
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40

# Egress was bound by its pins before the soft output stream (3,520 at
# MPAR = 4 on a die edge of 2,620 positions at the usual spacing), so its pins
# may take every track.
ifeq ($(UNIT),ekt_egress)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# The emit feed's twelve band-delay macros have their 210 signal pins along
# one 33.6 um edge, and the macro placer set pairs of them with those edges
# facing across the 4 um that a 2 um halo leaves, where global routing
# overflowed. A 5 um halo across the pin edges leaves 10 um there.
ifeq ($(UNIT),ekt_emit_feed)
export MACRO_PLACE_HALO = 5 2
endif

# The frame store is mostly its 72 register file macros, each with its 210
# signal pins along one 33.6 um edge on M4. Placed by the flow's macro
# placer, they packed with pins facing narrow gaps, and the global router
# could not clear the overflow at 40% utilization; at 20% it did, but the
# 348 um die took the detailed router past 20 GB. So the macros are placed by
# a script in a grid of back-to-back pairs, every channel between pairs
# facing two pin edges, on a die fixed here: six rows of 33.6 um with 3.12 um
# gaps, and six pairs with seven channels of 18 um that hold the
# multiplexers and read registers.
ifeq ($(UNIT),ekt_frame_store)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 233.28 244.08
export CORE_AREA = 2.16 2.16 231.12 241.92
export MACRO_PLACEMENT_TCL = $(EKT_ROOT)/syn/frame_store_macros.tcl
endif

# The flow repairs hold on global-route parasitics, and the extracted routes
# can be a little faster, so the repair aims 20 ps past zero at both corners.
export HOLD_SLACK_MARGIN = 20

# In units with thousands of register-to-register paths the repair can need
# more buffers than the flow allows to bring every one of them 20 ps past
# zero, and the flow then stops. The encoder stopped at 9,251 buffers with
# every endpoint at +14.8 ps or more, and the repairs of egress and ingress
# stalled on one register each (a tag register, and the engine index of the
# slot writes at -1.6 ps) while spending the whole allowance. These units aim
# at 10 ps, at which a trial repair of ingress at the BC corner cleared every
# endpoint with 2,743 buffers. The R' stage, with its wide read pipeline,
# stopped at the limit after 3,235 buffers with one endpoint at -3.7 ps.
# The encoder's column and cube units, laid out apart since the cube path,
# keep the encoder's aim.
# Their routed hold slack is checked against zero like every other.
ifneq ($(filter $(UNIT),ekt_egress ekt_enc_columns ekt_enc_cube ekt_emit_feed ekt_ingress ekt_rprime_stage),)
export HOLD_SLACK_MARGIN = 10
endif
