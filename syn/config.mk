export PLATFORM = asap7

LDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LDR_UNIT ?= top
LDR_WORDS_LOG2 ?= 19
LDR_FRAME_CYCLES ?= 4096
LDR_GROUPS ?= 3

# RTL files in file-list order: package and interfaces, the unit lists, then the top
LDR_HEAD := $(filter-out rtl/ldr_top.sv,$(shell grep -v '^-f' $(LDR_ROOT)/rtl/ldr.f))
LDR_UNITS := $(shell cd $(LDR_ROOT) && cat $$(sed -n 's/^-f //p' rtl/ldr_units.f))
LDR_FILES := $(LDR_HEAD) $(LDR_UNITS) rtl/ldr_top.sv

# A unit is laid out through the flat-port wrapper that its lint and tests already use,
# since the flow cannot take interface ports at the top.
LDR_WRAPPER_link := ldr_link_lint dv/link/ldr_link_lint.sv
LDR_WRAPPER_axi := ldr_axi_wrap dv/axi/ldr_axi_wrap.sv
LDR_WRAPPER_arb := ldr_arb_wrap dv/arb/ldr_arb_wrap.sv
LDR_WRAPPER_share := ldr_share_wrap dv/share/ldr_share_wrap.sv
LDR_WRAPPER_codec := ldr_codec_lint dv/codec/ldr_codec_lint.sv
LDR_WRAPPER_xsched := ldr_xsched_wrap dv/xsched/ldr_xsched_wrap.sv
LDR_WRAPPER_frame := ldr_frame_lint dv/frame/ldr_frame_lint.sv
LDR_WRAPPER_scx := ldr_scx_wrap dv/scx/ldr_scx_wrap.sv
LDR_WRAPPER_scrub := ldr_scrub_wrap dv/scrub/ldr_scrub_wrap.sv
LDR_WRAPPER_fault := ldr_fault_wrap dv/fault/ldr_fault_wrap.sv
LDR_WRAPPER_regs := ldr_regs_wrap dv/regs/ldr_regs_wrap.sv
ifeq ($(LDR_UNIT),top)
export DESIGN_NAME = ldr_top
export VERILOG_TOP_PARAMS = WordsLog2 $(LDR_WORDS_LOG2) FrameCycles $(LDR_FRAME_CYCLES) \
  Groups $(LDR_GROUPS)
# The block is mapped unit by unit, since one flat mapping of all of it takes hours.
export SYNTH_HIERARCHICAL = 1
else
export DESIGN_NAME = $(word 1,$(LDR_WRAPPER_$(LDR_UNIT)))
LDR_FILES += $(word 2,$(LDR_WRAPPER_$(LDR_UNIT)))
ifneq ($(filter share,$(LDR_UNIT)),)
export VERILOG_TOP_PARAMS = WordsLog2 $(LDR_WORDS_LOG2)
endif
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(LDR_ROOT)/,$(LDR_FILES))
export VERILOG_DEFINES = -D LDR_ASAP7
export SDC_FILE = $(LDR_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# share macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.55

# Hold repair aims 20 ps past zero, because the fast-corner hold slack after routing
# came out a few picoseconds below the repaired figure on register-to-port paths.
export HOLD_SLACK_MARGIN ?= 20
