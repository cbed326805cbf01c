SVL2_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# full: 1 MiB, 16 ways (make synth); pnr: 128 KiB, 8 ways (make pnr)
SVL2_BUILD ?= full
SVL2_TOP ?= svl2_top
# cpu, or io for the build with the io slave (full build only)
SVL2_VARIANT ?= cpu
SVL2_FILE_LIST ?= rtl/svl2_$(SVL2_VARIANT).f

ifeq ($(filter full pnr,$(SVL2_BUILD)),)
  $(error SVL2_BUILD must be full or pnr, not '$(SVL2_BUILD)')
endif
ifeq ($(filter cpu io,$(SVL2_VARIANT)),)
  $(error SVL2_VARIANT must be cpu or io, not '$(SVL2_VARIANT)')
endif
ifeq ($(SVL2_BUILD)-$(SVL2_VARIANT),pnr-io)
  $(error the pnr build has no io variant)
endif

# file lists name sources relative to the repository root and nest with -f
SVL2_SOURCES := $(shell cd $(SVL2_ROOT) && \
  expand() { while read -r word rest; do \
    case "$$word" in (-f) expand "$$rest" ;; (''|+*|-*|//*) ;; (*) echo "$(SVL2_ROOT)/$$word" ;; esac; \
  done < "$$1"; }; expand $(SVL2_FILE_LIST))

export PLATFORM = asap7
export DESIGN_NAME = $(SVL2_TOP)
export DESIGN_NICKNAME = $(SVL2_TOP)
export FLOW_VARIANT = $(SVL2_BUILD)$(if $(filter io,$(SVL2_VARIANT)),_io)
export WORK_HOME ?= $(SVL2_ROOT)/build/syn/orfs

export VERILOG_FILES = $(SVL2_SOURCES)
export SDC_FILE = $(SVL2_ROOT)/syn/constraints.sdc

# SYNTHESIS is defined by the flow itself
export SYNTH_HDL_FRONTEND = slang
# no FSM extraction: flattened, the MSHR index registers (u_mshr.u_victim.wb_owner_q,
# u_rd.fill_mshr_q) look like state machines and their extraction runs for more than 20 minutes
export SYNTH_ARGS = -noabc -nofsm
export VERILOG_DEFINES = -D SVL2_ASAP7
# the file lists' own defines are not read by the expansion above
ifeq ($(SVL2_VARIANT),io)
  export VERILOG_DEFINES += -D SVL2_IO
endif
ifeq ($(SVL2_BUILD),pnr)
  export VERILOG_DEFINES += -D SVL2_PNR
endif

# the RAM wrappers pick one macro kind per array from its depth and width, so each build
# lists exactly the kinds it instantiates (data RAM, tag RAM, then write-back buffers); the
# pnr build keeps its write-back buffers in flops
ifeq ($(SVL2_BUILD),pnr)
  SVL2_MACROS = fakeram7_256x256 fakeregfile_128x64
else
  SVL2_MACROS = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_32x46
endif
export ADDITIONAL_LEFS = $(foreach macro,$(SVL2_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SVL2_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# no adder map: the platform one places HAxp5 cells, which its own don't-use list excludes
export ADDER_MAP_FILE =

# The port's links and bank arbiters have about 4,100 ports each, its snoop response and ack
# unit about 3,200 and the tag pipe about 4,800, which a die sized by their cells cannot hold
# at the pin spacing of the IO placer, so their die is sized by the ports.
ifeq ($(SVL2_TOP),svl2_port_link)
  export DIE_AREA = 0 0 110 110
  export CORE_AREA = 2 2 108 108
else ifeq ($(SVL2_TOP),svl2_port_bank_arb)
  # The bank arbiter's pick runs from busy_set_i to every bit of op_o, and on the 110 um die
  # its wires took about 150 ps of setup slack after placement. With pins on two layers at
  # each edge, at the IO placer's default spacing, the 4,102 pins fit a 70 um die (4,976
  # places). Repair aims 150 ps above zero to leave a margin for the routed wires.
  export DIE_AREA = 0 0 70 70
  export CORE_AREA = 2 2 68 68
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
  export SETUP_SLACK_MARGIN = 150
else ifeq ($(SVL2_TOP),svl2_port_fwd)
  export DIE_AREA = 0 0 90 90
  export CORE_AREA = 2 2 88 88
else ifeq ($(SVL2_TOP),svl2_tagpipe)
  export DIE_AREA = 0 0 130 130
  export CORE_AREA = 2 2 128 128
else
  export CORE_UTILIZATION = 40
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.60

# Hold is repaired at clock tree synthesis and after global routing on estimated wires, and
# the detailed routes of short flop-to-macro paths came out a few ps faster at the fast corner
# than estimated, against the macros' 50 ps hold time. The repair therefore aims 20 ps above zero.
export HOLD_SLACK_MARGIN = 20

# The power grid keeps 2 um clear around every macro, so a halo of 2 um leaves rows between
# stacked macros that no strap reaches. A halo of 5 um keeps such channels wide enough for
# the grid to repair.
export MACRO_PLACE_HALO = 5 5

# the platform macros have no layout view
export GDS_ALLOW_EMPTY = fake.*
