# OpenROAD flow configuration for ASAP7. SJ_UNIT picks the block, SJ_BUILD
# the parameter set of the large or small build, and SJ_VARIANT the round of
# an AES round unit or the direction (enc or dec) of a sequencer.
SJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SJ_UNIT ?= sj_top
SJ_BUILD ?= large
SJ_VARIANT ?=

export DESIGN_NAME = $(SJ_UNIT)
export DESIGN_NICKNAME = storsjon_$(SJ_UNIT)_$(SJ_BUILD)$(if $(SJ_VARIANT),_$(SJ_VARIANT))
export PLATFORM = asap7

# Sources, with the macro RAM wrappers of syn/asap7 in place of the behavioural ones
SJ_RTL := $(filter-out $(SJ_ROOT)/rtl/sj_pkg.sv $(SJ_ROOT)/rtl/aes/sj_aes_pkg.sv \
  $(SJ_ROOT)/rtl/common/sj_ram_1p.sv $(SJ_ROOT)/rtl/common/sj_ram_1r1w.sv, \
  $(sort $(wildcard $(SJ_ROOT)/rtl/*.sv $(SJ_ROOT)/rtl/*/*.sv)))
export VERILOG_FILES = $(SJ_ROOT)/rtl/sj_pkg.sv \
  $(SJ_ROOT)/rtl/aes/sj_aes_pkg.sv \
  $(SJ_ROOT)/syn/asap7/sj_ram_1p.sv \
  $(SJ_ROOT)/syn/asap7/sj_ram_1r1w.sv \
  $(filter-out $(SJ_ROOT)/rtl/chk/%,$(SJ_RTL))
export SDC_FILE = $(SJ_ROOT)/syn/constraint.sdc

# Build parameters, applied to whichever of them the top has. An AES lane is
# laid out one round at a time (SJ_VARIANT), because a whole lane of about
# 130,000 cells is far past the 40,000 cells that one layout run may take.
SJ_Lanes_large = 2
SJ_NumSlots_large = 256
SJ_NumCtx_large = 256
SJ_NumNs_large = 32
SJ_Lanes_small = 1
SJ_NumSlots_small = 32
SJ_NumCtx_small = 64
SJ_NumNs_small = 8
SJ_PARAMS_sj_top = Lanes NumSlots NumCtx NumNs
SJ_PARAMS_sj_regs = Lanes NumSlots NumCtx NumNs
SJ_PARAMS_sj_ingress = Lanes NumCtx TweakSlot
SJ_PARAMS_sj_ctx = NumCtx NumNs
SJ_PARAMS_sj_egress = Lanes
SJ_PARAMS_sj_scope = NumSlots NumNs
SJ_PARAMS_sj_keymgr = NumSlots
SJ_PARAMS_sj_cts = Lanes NumCtx
SJ_PARAMS_sj_tweak_gen = NumCtx TweakSlot
SJ_PARAMS_sj_tweak_jump = TagW
SJ_PARAMS_sj_xts_seq = Lanes NumCtx NumNs Decrypt TweakSlot
SJ_PARAMS_sj_aes_enc_round = Round
SJ_PARAMS_sj_aes_dec_round = Round
SJ_Round_$(SJ_BUILD) = $(or $(SJ_VARIANT),1)

# The jump carries the tweak generator's jump tag (JumpTagW), 55 bits in
# both builds
SJ_TagW_$(SJ_BUILD) = 55

# A sequencer is laid out one direction at a time, the write direction unless
# the variant is dec. The small build's write direction carries the tweak slot,
# and the small ingress unit is laid out as the write port, which makes the
# tweak generator's bubbles.
SJ_DECRYPT := $(if $(filter dec,$(SJ_VARIANT)),1,0)
SJ_Decrypt_$(SJ_BUILD) = $(SJ_DECRYPT)
SJ_TweakSlot_large = 0
SJ_TweakSlot_small = $(if $(filter 1,$(SJ_DECRYPT)),0,1)
export VERILOG_TOP_PARAMS = $(foreach name,$(SJ_PARAMS_$(SJ_UNIT)),$(name) $(SJ_$(name)_$(SJ_BUILD)))

# Memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Synthesis and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Floorplan. The register file and the context unit of the large build
# are mostly wide multiplexers into flop arrays and records, and at 45%
# their detailed routes did not converge, so they start sparser.
SJ_UTILIZATION_sj_regs_large = 30
SJ_UTILIZATION_sj_ctx_large = 35
SJ_DENSITY_sj_regs_large = 0.50
SJ_DENSITY_sj_ctx_large = 0.55
export CORE_UTILIZATION ?= $(or $(SJ_UTILIZATION_$(SJ_UNIT)_$(SJ_BUILD)),45)
export PLACE_DENSITY ?= $(or $(SJ_DENSITY_$(SJ_UNIT)_$(SJ_BUILD)),0.60)

# Global routing capacity. The small tweak generator's three request ports
# enter at its top left corner, and their hold buffer chains (about 4,000 of
# 10,700), the request skids and the job lines crowd it, so global routing
# overflowed there on 21 edges, mostly of M3 and M4, by one or two tracks at
# the platform's 25% adjustment. At 20% a trial global route of the same
# clock tree netlist had no overflow. The rest of the die uses under a fifth
# of its tracks.
SJ_LAYER_ADJUSTMENT_sj_tweak_gen_small = 0.20
ifneq ($(SJ_LAYER_ADJUSTMENT_$(SJ_UNIT)_$(SJ_BUILD)),)
export ROUTING_LAYER_ADJUSTMENT = $(SJ_LAYER_ADJUSTMENT_$(SJ_UNIT)_$(SJ_BUILD))
export FASTROUTE_TCL = $(SJ_ROOT)/syn/fastroute.tcl
endif

# Detailed placement may move a cell up to 100 um, because the resizer's
# port buffers of sj_ctx can land under the macro halos, where 500 sites
# is too short a reach to find a free site.
export DETAIL_PLACEMENT_ARGS ?= -max_displacement {100 100}

# Hold repair. A unit whose wide inputs land straight in flops needs a chain
# of hold buffers on every such bit, because its own clock tree is later than
# the 100 ps minimum input delay. The resizer stops at a fifth of the
# instance count, which such a unit can exceed, so for these units we run
# the repair after clock tree synthesis ourselves with a higher cap. The
# ingress unit also gets a 15 ps hold margin, because routing took 6.8 ps
# (small) and 4.6 ps (large) of hold from its carry RAM write data at the
# fast corner. The small sequencer lost 15.6 ps the same way on its tweak
# record write data, so it gets 20 ps. The small context unit ended its hold
# repair at 0.0 ps on a RAM macro's write data, which routing would take, so
# it gets 15 ps as well. The small tweak generator did the same, and with
# 15 ps routing still took 19 ps from its result RAM's write data, so it
# gets 25 ps. The key manager's key port
# RAM write data was already 2.4 ps short at BC after global routing. The
# decrypt sequencer later lost 22.3 ps on the same tweak record write data,
# so it gets 30 ps, and a setting with the variant in its name wins.
SJ_HOLD_BUFFERS_sj_tweak_gen_small = 40
SJ_HOLD_BUFFERS_sj_ingress_small = 40
SJ_HOLD_BUFFERS_sj_ingress_large = 40
SJ_HOLD_BUFFERS_sj_xts_seq_small = 40
SJ_HOLD_MARGIN_sj_ingress_small = 15
SJ_HOLD_MARGIN_sj_ingress_large = 15
SJ_HOLD_MARGIN_sj_xts_seq_small = 20
SJ_HOLD_MARGIN_sj_xts_seq_small_dec = 30
SJ_HOLD_MARGIN_sj_tweak_gen_small = 25
SJ_HOLD_MARGIN_sj_ctx_small = 15
SJ_HOLD_MARGIN_sj_keymgr_small = 15
ifneq ($(SJ_HOLD_BUFFERS_$(SJ_UNIT)_$(SJ_BUILD)),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SJ_ROOT)/syn/cts_repair.tcl
export SJ_HOLD_BUFFER_PERCENT = $(SJ_HOLD_BUFFERS_$(SJ_UNIT)_$(SJ_BUILD))
endif
SJ_HOLD_MARGIN := $(or $(SJ_HOLD_MARGIN_$(SJ_UNIT)_$(SJ_BUILD)_$(SJ_VARIANT)),$(SJ_HOLD_MARGIN_$(SJ_UNIT)_$(SJ_BUILD)))
ifneq ($(SJ_HOLD_MARGIN),)
export HOLD_SLACK_MARGIN = $(SJ_HOLD_MARGIN)
endif

# The key manager's macro clock pins face halo-only channels at the die
# edge, where a dummy clock load cannot be legalized, so its tree gets none.
# Its key gate flop-to-output paths came out of the tree 20 ps inside their
# budget, so repair aims for a 50 ps setup margin there.
SJ_CTS_ARGS_sj_keymgr_small = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
SJ_SETUP_MARGIN_sj_keymgr_small = 50

# The tweak generator's jump tweak leaves the first-tweak queue's head
# register and had only 1.7 ps of setup after global routing, so its repair
# aims for 30 ps.
SJ_SETUP_MARGIN_sj_tweak_gen_small = 30

# The large context unit's intake reduction (unit_last_q, below_low_cmp_q)
# came out of global routing with 4.6 ps of setup, so its repair aims for
# 20 ps. It repairs hold with no margin, because a 15 ps margin once broke
# rst_n recovery by 29 ps, and the present netlist passes hold without one.
SJ_SETUP_MARGIN_sj_ctx_large = 20

# The large context unit's clock tree step placed a leaf buffer of its record
# RAMs' clock pins between macros, beyond the default reach of a free site
SJ_PRE_CTS_TCL_sj_ctx_large = $(SJ_ROOT)/syn/cts_place.tcl
ifneq ($(SJ_PRE_CTS_TCL_$(SJ_UNIT)_$(SJ_BUILD)),)
export PRE_CTS_TCL = $(SJ_PRE_CTS_TCL_$(SJ_UNIT)_$(SJ_BUILD))
endif

export CTS_ARGS ?= $(SJ_CTS_ARGS_$(SJ_UNIT)_$(SJ_BUILD))
export SETUP_SLACK_MARGIN ?= $(or $(SJ_SETUP_MARGIN_$(SJ_UNIT)_$(SJ_BUILD)),0)
