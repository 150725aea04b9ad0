COV_BUILD ?= $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_PARALLEL ?= 4
COV_BUILD_JOBS ?= 2
COV_TARGET ?= 90
COV_CASES ?= dv/tests/cases
COV_UNITS := $(notdir $(wildcard dv/unit/*))
COV_ROWS := 8 32
COV_TBS := $(foreach rows,$(COV_ROWS),$(COV_BUILD)/rows$(rows)/Vbza_top)
COV_LISTS := $(foreach rows,$(COV_ROWS),$(COV_BUILD)/rows$(rows).list)

COV_VFLAGS := --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  --coverage-line --coverage-user -j $(COV_BUILD_JOBS) rtl/lint.vlt dv/coverage/waivers.vlt

# the unit testbenches run for seconds, so their C++ is compiled without optimization, which builds
# several times faster
COV_UNIT_VFLAGS := $(COV_VFLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

COV_RTL_DEPS := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt') \
  dv/coverage/waivers.vlt dv/coverage/coverage.mk
COV_TB_SRCS := $(wildcard dv/tb/*.cpp) $(shell grep -L 'int main' $(wildcard dv/model/*.cpp))
COV_TB_DEPS := $(COV_RTL_DEPS) $(COV_TB_SRCS) $(wildcard dv/tb/*.h dv/model/*.h dv/sva/*.sv)

.PHONY: coverage coverage-build coverage-runs $(addprefix coverage-run-tb,$(COV_ROWS)) coverage-clean $(addprefix coverage-run-unit-,$(COV_UNITS))

# top-level harness with the bound checkers and the test plan's cover points, one build per shipped ROWS
# Verilator leaves an unchanged binary untouched, so the rules touch it to keep it newer than its sources.
$(COV_BUILD)/rows%/Vbza_top: $(COV_TB_DEPS)
	@mkdir -p $(@D)
	@echo "coverage: verilator bza_top ROWS=$*"
	@$(VERILATOR) --cc --exe --build $(COV_VFLAGS) --trace-fst --unroll-count 4 --top-module bza_top \
	  -GROWS=$* -CFLAGS -DBZA_ROWS=$* \
	  -CFLAGS -I$(abspath dv/tb) -CFLAGS -I$(abspath dv/model) -Mdir $(@D) -o Vbza_top \
	  -f rtl/bza.f -f rtl/bza_chk.f $(wildcard dv/sva/*.sv) $(abspath $(COV_TB_SRCS)) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@touch $@

# unit testbenches
define coverage_unit_rule
$(COV_BUILD)/unit/$(1)/tb_$(1): $(COV_RTL_DEPS) $(wildcard dv/unit/$(1)/*)
	@mkdir -p $$(@D)
	@echo "coverage: verilator tb_$(1)"
	@$(VERILATOR) --binary $(COV_UNIT_VFLAGS) -Mdir $$(@D) -f dv/unit/$(1)/files.f --top-module tb_$(1) -o tb_$(1) \
	  > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
	@touch $$@

coverage-run-unit-$(1): $(COV_BUILD)/unit/$(1)/tb_$(1)
	@echo "coverage: tb_$(1)"
	@$$< +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(COV_BUILD)/dat/unit_$(1).dat \
	  > $(COV_BUILD)/logs/unit_$(1).txt 2>&1 || { echo "coverage: tb_$(1) failed (log $(COV_BUILD)/logs/unit_$(1).txt)"; exit 1; }
endef
$(foreach u,$(COV_UNITS),$(eval $(call coverage_unit_rule,$(u))))

COV_UNIT_BINS := $(foreach u,$(COV_UNITS),$(COV_BUILD)/unit/$(u)/tb_$(u))

# every test of the CI list once, on the smallest build that it fits
$(COV_BUILD)/rows%.list: $(COV_CASES)/ci.list $(COV_BUILD)/rows8/Vbza_top
	@$(COV_BUILD)/rows8/Vbza_top +tests | awk -v rows=$* 'NR == FNR { if ($$2 == rows) fits[$$1] = 1; next } \
	  { sub(/#.*/, "") } NF && fits[$$1] && !seen[$$1]++ { print $$1 }' - $< > $@

coverage-build: $(COV_TBS) $(COV_UNIT_BINS) $(COV_LISTS)

# runs, each writing its own data files
define coverage_tb_rule
coverage-run-tb$(1): $(COV_BUILD)/rows$(1)/Vbza_top $(COV_BUILD)/rows$(1).list
	@echo "coverage: top-level tests, ROWS=$(1)"
	@$$< +list=$(COV_BUILD)/rows$(1).list +known=$(COV_CASES)/known_issues.list +jobs=$(COV_JOBS) \
	  +logs=$(COV_BUILD)/logs +verilator+coverage+file+$(COV_BUILD)/dat/rows$(1).dat
endef
$(foreach rows,$(COV_ROWS),$(eval $(call coverage_tb_rule,$(rows))))

coverage-runs: $(addprefix coverage-run-tb,$(COV_ROWS)) $(addprefix coverage-run-unit-,$(COV_UNITS))

# builds and runs go in parallel up to COV_PARALLEL at a time; a failed run still lets the report show
coverage:
	@$(MAKE) --no-print-directory -j $(COV_PARALLEL) coverage-build
	@rm -rf $(COV_BUILD)/dat $(COV_BUILD)/logs
	@mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/logs
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(COV_PARALLEL) coverage-runs || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COV_BUILD) --units $(COV_UNITS) \
	  --points dv/coverage/cover_points.csv --target $(COV_TARGET) || status=1; \
	exit $$status

coverage-clean:
	rm -rf $(COV_BUILD)
