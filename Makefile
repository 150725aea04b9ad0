SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3
VFLAGS_COMMON := --timing --assert -Wall -Wno-fatal -O2 -j $(JOBS) --x-assign unique --x-initial unique
UNITS := $(notdir $(wildcard dv/unit/*))
SHIPPED_ROWS := 32 8

.PHONY: all ci lint elab test unit tb-test model-test numerics model mutants clean $(addprefix unit-,$(UNITS))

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
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for rows in $(SHIPPED_ROWS); do \
	  echo "elab: yosys ROWS=$$rows"; \
	  yosys -q -l $(BUILD)/elab/rows$$rows.log -p "read_slang -f rtl/bza.f --top bza_top -G ROWS=$$rows; hierarchy -check -top bza_top; proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || { tail -30 $(BUILD)/elab/rows$$rows.log; exit 1; }; \
	done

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

test: unit model-test numerics tb-test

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
FLOW_HOME ?= /opt/orfs/flow

timing-%:
	@command -v openroad >/dev/null || { echo "timing: openroad is not installed"; exit 1; }
	@test -d $(FLOW_HOME) || { echo "timing: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@mkdir -p $(BUILD)/timing/$*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/unit_config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/timing/$* PROJECT_ROOT=$(CURDIR) \
	  UNIT_TOP=$(TIMING_$*_TOP) UNIT_FILES="$(addprefix $(CURDIR)/,$(TIMING_$*_FILES))" synth \
	  > $(BUILD)/timing/$*/synth.log 2>&1 || { tail -20 $(BUILD)/timing/$*/synth.log; exit 1; }
	LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  ODB=$(BUILD)/timing/$*/results/asap7/$(TIMING_$*_TOP)/base/1_synth.odb \
	  SDC=syn/unit.sdc openroad -exit -no_init syn/unit_sta.tcl > $(BUILD)/timing/$*/sta.log 2>&1
	@grep -E "worst slack|tns" $(BUILD)/timing/$*/sta.log
