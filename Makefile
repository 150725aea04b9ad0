SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
VFLAGS_COMMON := --timing --assert -Wall -Wno-fatal -O2 -j $(JOBS) --x-assign unique --x-initial unique
UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test unit model mutants clean $(addprefix unit-,$(UNITS))

all: lint elab test

# unit testbenches: dv/unit/NAME/files.f lists the sources, tb_NAME is the top
define unit_rule
unit-$(1):
	@mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) --binary $(VFLAGS_COMMON) -Mdir $(BUILD)/unit/$(1) -f dv/unit/$(1)/files.f --top-module tb_$(1) -o tb_$(1) > $(BUILD)/unit/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/unit/$(1)/build.log; exit 1; }
	$(BUILD)/unit/$(1)/tb_$(1) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1)
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

unit: $(addprefix unit-,$(UNITS))

clean:
	rm -rf $(BUILD)
