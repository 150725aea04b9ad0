export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_NAME)
export PLATFORM = asap7

export VERILOG_FILES = $(SYNTH_FILES)
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)
export SDC_FILE = $(PROJECT_ROOT)/syn/top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit 1000000 --allow-toplevel-iface-ports -D BZA_RAM_MACROS
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# the speed script had not mapped one 32-lane multiplier of the softmax after ten minutes
export ABC_AREA = 1
export ADDER_MAP_FILE :=

# RAMs over 4096 bits are fakeregfile tiles behind the wrapper. The front end still
# infers memories from the register arrays of the datapath, which become flops.
export SYNTH_MEMORY_MAX_BITS = 1048576
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(SYNTH_BOX_LEFS)
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(SYNTH_BOX_LIBS)
export SYNTH_BLACKBOXES = $(SYNTH_BOX_MODULES)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
