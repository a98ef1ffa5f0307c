# Lamongan-LL on ASAP7, one design per run

# Repository root, or a copy of it given on the command line
LMG_SYN  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LMG_ROOT ?= $(abspath $(LMG_SYN)/..)

export PLATFORM    = asap7
export DESIGN_NAME ?= lmg_crc

# Sources of the shipped build that holds the design
LMG_BUILD ?= $(if $(filter lmg_sec%,$(DESIGN_NAME)),sec,default)
LMG_LIST  := $(shell cat $(LMG_ROOT)/rtl/lmg_$(LMG_BUILD).f)

export VERILOG_FILES   = $(addprefix $(LMG_ROOT)/,$(filter-out +% rtl/lmg_ram_macro.sv,$(LMG_LIST))) \
                         $(LMG_ROOT)/rtl/lmg_ram_macro.sv
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(LMG_LIST))) -D LMG_ASAP7_MACROS
export SDC_FILE        = $(LMG_SYN)/constraints.sdc

# Frontend and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Keep the units of the tile as modules, so that cells and area are reported per unit
ifeq ($(DESIGN_NAME),lmg_tile)
export SYNTH_HIERARCHICAL = 1
endif

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind lmg_ram_1p
LMG_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(LMG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LMG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

# About 5,450 pins need a die edge of at least 525 um at two tracks per pin
ifeq ($(DESIGN_NAME),lmg_red_out)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 170 170
export CORE_AREA = 2 2 168 168
# Hold repair of its 1,234 input-fed end points needs more than the stock 20 % of buffers
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 50
endif

# About 4,810 pins need a die edge of at least 460 um at two tracks per pin
ifeq ($(DESIGN_NAME),lmg_rx_unpack)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 150 150
export CORE_AREA = 2 2 148 148
# Its 1,792 data registers are fed straight from input ports, as in lmg_red_out
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 50
endif

# About 5,300 pins, nearly as many as lmg_red_out, so the same die
ifeq ($(DESIGN_NAME),lmg_rx_deliver)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 170 170
export CORE_AREA = 2 2 168 168
# Its output data registers take the beat data of the receive buffers straight from the ports
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 50
endif

# About 6,240 pins need a die edge of at least 600 um at two tracks per pin
ifeq ($(DESIGN_NAME),lmg_tx_arbiter)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 195 195
export CORE_AREA = 2 2 193 193
# Its 1,033 beat registers take the source heads from the input ports. Half its cell count in
# buffers is fewer than the 5,636 that lmg_red_out needed on a smaller die, so allow as many
# buffers as cells.
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 100
endif

# Hold repair of the input-fed receive and transmit lane registers, which took 32,777 buffers
# before the port clock reference and 5,892 with it
ifeq ($(DESIGN_NAME),lmg_phy_adapt)
# Room for the hold buffers in detailed placement
export CORE_UTILIZATION = 25
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 50
endif

# Room between the RAM macros for the power grid rails
ifeq ($(DESIGN_NAME),lmg_replay)
export MACRO_PLACE_HALO = 10 10
# Hold repair of the 2,048 RAM write data pins, which take the input flit body directly, needs
# about 6,700 buffers for the skew of the clock between the macros, past the stock 20 %
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 100
endif

# Sixteen RAM macros. As for lmg_replay, room between them for the power grid rails, and hold
# buffers for the write data pins, which take the arriving flit body through one select
ifeq ($(DESIGN_NAME),lmg_rx_reorder)
export MACRO_PLACE_HALO = 10 10
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 100
endif

# The staging RAM has ten of the replay RAM macros, and their write data pins take the input row
# directly, so it gets the halo and the hold buffer limit of lmg_replay
ifeq ($(DESIGN_NAME),lmg_red_stage_ram)
export MACRO_PLACE_HALO = 10 10
export PRE_CTS_TCL = $(LMG_SYN)/hold_buffers.tcl
export LMG_HOLD_BUFFER_PERCENT = 100
endif

# Clock arrival in ps that the core ports of a layout refer to: the earliest clock arrival at a
# register or macro clock pin of the unit after clock tree synthesis, from the run named beside
# it. A measurement run gives LMG_PORT_LATENCY=0 on the command line.

# lmg_replay: 80.4 ps at BC (148.2 ps at WC), at a RAM macro, measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_replay/base = 80
# lmg_fec decoder: 105.8 ps at BC (191.9 ps at WC), measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_fec/decode = 105
# lmg_crc: 86.3 ps at BC (156.9 ps at WC), measured on commit b7ddd24
LMG_PORT_LATENCY_lmg_crc/base = 86
# lmg_crc checker: 90.0 ps at BC (162.5 ps at WC), measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_crc/check = 89
# lmg_rx_unpack: 89.3 ps at BC (161.5 ps at WC), measured on commit 23b69b6
LMG_PORT_LATENCY_lmg_rx_unpack/base = 89
# lmg_regs: 75.2 ps at BC (134.7 ps at WC), measured on commit b7ddd24
LMG_PORT_LATENCY_lmg_regs/base = 75
# lmg_apb_bridge: 35.1 ps at BC (66.7 ps at WC), measured on commit 1b1a668
LMG_PORT_LATENCY_lmg_apb_bridge/base = 35
# lmg_red_lane: 82.4 ps at BC (136.8 ps at WC), measured on commit ca4ec69
LMG_PORT_LATENCY_lmg_red_lane/base = 82
# lmg_fec encoder: 66.5 ps at BC (120.6 ps at WC), measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_fec/base = 66
# lmg_red_out: 88.5 ps at BC (160.2 ps at WC), measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_red_out/base = 88
# lmg_lsm: 58.3 ps at BC (109.3 ps at WC), measured on commit d552ce6
LMG_PORT_LATENCY_lmg_lsm/base = 58
# lmg_phy_adapt: 290.4 ps at BC (436.1 ps at WC), measured on commit ac5ba83
LMG_PORT_LATENCY_lmg_phy_adapt/base = 290
# lmg_tx_credit: 39.5 ps at BC (75.0 ps at WC), measured on commit 4a36d11
LMG_PORT_LATENCY_lmg_tx_credit/base = 39
# lmg_tx_result: 66.9 ps at BC (121.4 ps at WC), measured on commit 4a36d11
LMG_PORT_LATENCY_lmg_tx_result/base = 66
# lmg_tx_arbiter: 88.9 ps at BC (161.2 ps at WC), measured on commit 4a36d11
LMG_PORT_LATENCY_lmg_tx_arbiter/base = 88
# lmg_rx_reorder: 131.0 ps at BC (243.0 ps at WC), at a RAM macro, measured on commit 23b69b6
LMG_PORT_LATENCY_lmg_rx_reorder/base = 131
# lmg_rx_deliver: 87.9 ps at BC (159.4 ps at WC), measured on commit ec23b78
LMG_PORT_LATENCY_lmg_rx_deliver/base = 87
# lmg_red_ctx_checksum: 33.9 ps at BC (63.6 ps at WC), measured on commit 217bb8b
LMG_PORT_LATENCY_lmg_red_ctx_checksum/base = 33
# lmg_red_ctx_assemble: 73.5 ps at BC (132.0 ps at WC), measured on commit 217bb8b
LMG_PORT_LATENCY_lmg_red_ctx_assemble/base = 73
# lmg_red_regs at 16 contexts: 68.3 ps at BC (124.1 ps at WC), measured on commit 217bb8b
LMG_PORT_LATENCY_lmg_red_regs/small = 68
# lmg_red_ctx_table at 16 contexts: 74.8 ps at BC (134.2 ps at WC), measured on commit 217bb8b
LMG_PORT_LATENCY_lmg_red_ctx_table/small = 74
# lmg_red_stage_ram at 16 contexts: 118.8 ps at BC (218.8 ps at WC), at a RAM macro, measured
# on commit 217bb8b
LMG_PORT_LATENCY_lmg_red_stage_ram/small = 118
# lmg_sec_regs: 53.1 ps at BC (96.1 ps at WC), measured on commit 4bef01e
LMG_PORT_LATENCY_lmg_sec_regs/base = 53
# lmg_sec_aes_round is combinational and has no clock tree, so its ports take no latency
LMG_PORT_LATENCY_lmg_sec_aes_round/base = 0
# lmg_sec_ghash_mul: 58.2 ps at BC (103.6 ps at WC), measured on commit 4bef01e
LMG_PORT_LATENCY_lmg_sec_ghash_mul/base = 58

ifeq ($(LMG_LAYOUT),1)
LMG_UNIT := $(DESIGN_NAME)/$(or $(FLOW_VARIANT),base)
export LMG_PORT_LATENCY ?= $(LMG_PORT_LATENCY_$(LMG_UNIT))
ifeq ($(LMG_PORT_LATENCY),)
$(error no port clock latency is set for the layout of $(LMG_UNIT))
endif
endif

# At most three threads, because the whole tile shares the machine with other jobs
export NUM_CORES ?= 3
