SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3
VFLAGS_COMMON := --timing --assert -Wall -Wno-fatal -O2 -j $(JOBS) --x-assign unique --x-initial unique
UNITS := $(notdir $(wildcard dv/unit/*))
SHIPPED_ROWS := 32 8

.PHONY: all ci lint elab test unit tb-test model-test numerics model mutants perf clean $(addprefix unit-,$(UNITS))

all: ci

ci: lint elab test

# lint: every shipped build through Verilator and slang
lint:
	@set -e; for rows in $(SHIPPED_ROWS); do \
	  echo "lint: verilator ROWS=$$rows"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/bza.f -f rtl/bza_chk.f --top-module bza_top -GROWS=$$rows; \
	  echo "lint: slang ROWS=$$rows"; \
	  slang -q -f rtl/bza.f -f rtl/bza_chk.f --top bza_top -G ROWS=$$rows; \
	done

# elab: no latch, combinational loop, undriven or multiply driven net
# The check pass grows faster than linearly with the array, and did not finish in
# 25 minutes at ROWS=8, so the whole design is checked with two rows.
ELAB_ROWS ?= 2

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys ROWS=$(ELAB_ROWS)"
	@yosys -q -l $(BUILD)/elab/rows$(ELAB_ROWS).log -p "read_slang --keep-hierarchy --unroll-limit 1000000 -f rtl/bza.f --top bza_top -G ROWS=$(ELAB_ROWS); hierarchy -check -top bza_top; proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || { tail -30 $(BUILD)/elab/rows$(ELAB_ROWS).log; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

# unit testbenches: dv/unit/NAME/files.f lists the sources, tb_NAME is the top
define unit_rule
unit-$(1):
	@mkdir -p $(BUILD)/unit/$(1)
	@$(VERILATOR) --binary $(VFLAGS_COMMON) rtl/lint.vlt -Mdir $(BUILD)/unit/$(1) -f dv/unit/$(1)/files.f --top-module tb_$(1) -o tb_$(1) > $(BUILD)/unit/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/unit/$(1)/build.log; exit 1; }
	$(BUILD)/unit/$(1)/tb_$(1) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1)
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

unit: $(addprefix unit-,$(UNITS))

tb-test:
	$(MAKE) -f dv/tb/tb.mk test

model-test:
	$(MAKE) -f dv/model/model.mk test

numerics:
	$(MAKE) -f dv/model/model.mk numerics

test: unit model-test numerics tb-test mutants

# one-line faults of dv/mutants/mutants.tsv, each run against its unit testbench
mutants:
	dv/mutants/run.sh

perf:
	$(MAKE) -f dv/tb/tb.mk tb-perf

# ordering models, outside CI
model:
	@command -v rumur >/dev/null || { echo "model: rumur is not installed (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@set -e; for m in model/*.m; do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$m; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

clean:
	rm -rf $(BUILD)

# early timing of one unit at the ASAP7 slow corner, before placement
TIMING_lane_TOP := bza_acc_lane
TIMING_lane_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_acc_lane.sv
TIMING_softmax_TOP := bza_softmax_rows
TIMING_softmax_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_mul_add.sv rtl/compute/bza_exp2_table.sv rtl/compute/bza_exp2.sv rtl/compute/bza_acc_lane.sv rtl/compute/bza_softmax_rows.sv
TIMING_softmax_PARAMS := ROWS 1
TIMING_score_TOP := bza_dot_rows
TIMING_score_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_csa_tree.sv rtl/compute/bza_mul_add.sv rtl/compute/bza_dot_rows.sv
TIMING_score_PARAMS := ROWS 1
FLOW_HOME ?= /opt/orfs/flow

timing-%:
	@command -v openroad >/dev/null || { echo "timing: openroad is not installed"; exit 1; }
	@test -d $(FLOW_HOME) || { echo "timing: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@mkdir -p $(BUILD)/timing/$*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/unit_config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/timing/$* PROJECT_ROOT=$(CURDIR) \
	  UNIT_TOP=$(TIMING_$*_TOP) UNIT_FILES="$(addprefix $(CURDIR)/,$(TIMING_$*_FILES))" \
	  VERILOG_TOP_PARAMS="$(TIMING_$*_PARAMS)" synth \
	  > $(BUILD)/timing/$*/synth.log 2>&1 || { tail -20 $(BUILD)/timing/$*/synth.log; exit 1; }
	LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  ODB=$(BUILD)/timing/$*/results/asap7/$(TIMING_$*_TOP)/base/1_synth.odb \
	  SDC=syn/unit.sdc openroad -exit -no_init syn/unit_sta.tcl > $(BUILD)/timing/$*/sta.log 2>&1
	@grep -E "worst slack|tns" $(BUILD)/timing/$*/sta.log

# coverage: line and branch coverage of rtl/ and the test plan's cover points
include dv/coverage/coverage.mk
