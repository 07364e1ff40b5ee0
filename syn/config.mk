# DESIGN SELECTION
SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_BUILD ?= full
SYN_TOP ?= cfec_top
SYN_FILE_LIST ?= $(SYN_ROOT)/rtl/cfec_$(SYN_BUILD).f

ifeq ($(wildcard $(SYN_FILE_LIST)),)
  $(error file list $(SYN_FILE_LIST) not found)
endif

# The file list holds +define+ lines and paths relative to the repository.
syn_list_words := $(file < $(SYN_FILE_LIST))

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_BUILD)_$(SYN_TOP)
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(filter-out +%,$(syn_list_words)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(syn_list_words)))
export SDC_FILE = $(SYN_ROOT)/syn/constraints.sdc

# SYNTHESIS
# Unit tops have interface ports, which slang refuses at the top by default.
# The syndrome store unrolls one loop nest per store, entry and flip port, which
# passes the default limit of 4,000 iterations.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/dedup_modules.tcl

# A store entry and a flip row are below the flow's keep size, but mapping them
# once rather than inside every store and slot keeps ABC off the wide XOR
# sums, where its choice computation takes tens of minutes per store.
# The flow stops on a kept module that the top does not hold, so each is kept
# only under the tops that instantiate it.
store_tops := cfec_top cfec_decoder cfec_synd_store cfec_synd_store_slot
window_tops := cfec_top cfec_decoder cfec_window cfec_window_slot
export SYNTH_KEEP_MODULES = $(if $(filter $(store_tops),$(SYN_TOP)),cfec_synd_store_entry) \
	$(if $(filter $(window_tops),$(SYN_TOP)),cfec_window_flip_row)

# The own logic of the window and the store stays out of their wrappers in the
# netlist, as the blocks that make pnr lays out alone.
window_logic_tops := cfec_top cfec_decoder cfec_window
store_logic_tops := cfec_top cfec_decoder cfec_synd_store
SYNTH_KEEP_MODULES += $(if $(filter $(window_logic_tops),$(SYN_TOP)),cfec_window_fill cfec_window_drain cfec_window_lookup) \
	$(if $(filter $(store_logic_tops),$(SYN_TOP)),cfec_synd_store_fill cfec_synd_store_decode cfec_synd_store_read)
export ADDER_MAP_FILE =

# The RAM wrappers go through the flow alone in the shapes the window gives
# them, a stripe of a hard-decision bank and the hold buffer, because their
# defaults match no instance. A row write is N/16 rows of N bits, a bank holds
# four slots of 16 writes in four stripes, and the hold buffer keeps two blocks.
syn_n := $(patsubst +define+CFEC_N=%,%,$(filter +define+CFEC_N=%,$(syn_list_words)))
syn_write_bits = $(shell echo $$(( $(syn_n) / 16 * $(syn_n) )))
ifeq ($(SYN_TOP),cfec_ram_1p)
  export SYNTH_SLANG_ARGS += -G DEPTH=64 -G WIDTH=$(shell echo $$(( $(syn_write_bits) / 4 )))
endif
ifeq ($(SYN_TOP),cfec_ram_1r1w)
  export SYNTH_SLANG_ARGS += -G DEPTH=32 -G WIDTH=$(syn_write_bits)
endif

# The memory check also counts constant tables. It is raised to the engine's
# root table (256 by 18 bits), which maps to logic. Arrays that are written
# reach synthesis only through the RAM wrappers, which use macros above 4,096
# bits.
export SYNTH_MEMORY_MAX_BITS = 4608

# MACROS
syn_macros = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)
export ADDITIONAL_LIBS = $(syn_macros)
export ADDITIONAL_LEFS = $(patsubst $(PLATFORM_DIR)/lib/NLDM/%.lib,$(PLATFORM_DIR)/lef/%.lef,$(syn_macros))
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

# The window slot is almost all flops in gated tiles, and at 40 percent its
# detailed routing kept thousands of M1 and M2 faults between clock nets and
# flop pins. It is spread out to give the router room for pin access.
ifeq ($(SYN_TOP),cfec_window_slot)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY = 0.45
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# PINS
# The window crossbar has about 6,500 ports on a die of 2,000 um2, twice what
# M4 and M5 hold at two tracks apart. Pins go on M4 to M7, one track apart.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# In the scheduler and the arbiter's check stage the router left the clock pin
# one track from a data pin on M5, a spacing fault that no iteration cleared.
# Their pins are two tracks apart.
ifneq ($(filter cfec_sched cfec_arbiter_check_stage,$(SYN_TOP)),)
  export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# HOLD AT THE MACROS
# The deskew's register-file inputs came out of detailed routing a few
# picoseconds short of hold after a clean repair on estimated wires, and a
# margin on every endpoint overflows the buffer limit of the repair in clock
# tree synthesis. Its repair after global routing keeps 15 ps more at the
# macros' clock pins only, and the margin is taken off before the block is
# written, so the final timing uses the SDC alone.
ifeq ($(SYN_TOP),cfec_deskew)
  export PRE_GLOBAL_ROUTE_TCL = $(SYN_ROOT)/syn/macro_hold_margin.tcl
  export POST_GLOBAL_ROUTE_TCL = $(SYN_ROOT)/syn/macro_hold_margin.tcl
endif

# Other builds share the machine, so the flow gets at most four threads.
export NUM_CORES := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
