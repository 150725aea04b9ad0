TB_BUILD ?= build/tb
# about a third of the model's C++ is trace code, so only the models of tb-run TRACE=1 trace
TB_TRACE ?=
TB_JOBS ?= $(shell nproc)
TB_CASES ?= dv/tests/cases
TB_COVERAGE ?= $(TB_BUILD)/coverage
VERILATOR ?= verilator

ifndef COV_VFLAGS
include dv/coverage/coverage.mk
endif

TB_RTL_F := rtl/bza.f
TB_SVA := dv/sva/bza_axil_chk.sv dv/sva/bza_axi_rd_chk.sv dv/sva/bza_axi_wr_chk.sv dv/sva/bza_top_bind.sv \
  dv/sva/bza_fetch_account.sv dv/sva/bza_cover.sv dv/sva/bza_cover_bind.sv
TB_SRCS := $(wildcard dv/tb/*.cpp)
TB_DEPS := dv/tb/tb.mk $(TB_SRCS) $(wildcard dv/tb/*.h) $(TB_SVA) $(COV_DEPS) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# the reference model's own tools have a main and are left out
TB_MODEL_SRCS := $(shell grep -L 'int main' $(wildcard dv/model/*.cpp))
TB_MODEL_FLAGS := -CFLAGS -I$(abspath dv/model)
TB_DEPS += $(wildcard dv/model/*.h) $(TB_MODEL_SRCS)

TB_RTL_ARGS := -f $(TB_RTL_F) -f rtl/bza_chk.f

TB_VFLAGS := --cc --exe --timing --assert -Wall -Wno-fatal --unroll-count 4 \
  --x-assign unique --x-initial unique $(if $(TB_TRACE),--trace-fst) -O2 --top-module bza_top \
  $(COV_VFLAGS) -CFLAGS -I$(abspath dv/tb)

# C++ optimisation of the model, passed to the makefile that Verilator writes. At -O1 the
# compile takes a fifth of the -O2 time and the tests run about a tenth slower.
TB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# In make ci the two models are compiled with half the job count each, outside the shared pool.
# Drawn from the pool they got about one job each, because the proofs, the elaboration, lint and
# the unit builds held the other slots for most of the compile.
TB_COMPILE_JOBS ?= $(if $(TOP_FIRST),-j$(shell echo $$(( ($(TB_JOBS) + 1) / 2 ))))

TB_BIN32 := $(TB_BUILD)/rows32/Vbza_top
TB_BIN8 := $(TB_BUILD)/rows8/Vbza_top
TB_NUMERICS := $(TB_BUILD)/numerics
TB_RUN_FLAGS := +known=$(TB_CASES)/known_issues.list +rows8=$(TB_BIN8) +jobs=$(TB_JOBS) +logs=$(TB_BUILD)/logs \
  +numerics=$(TB_NUMERICS)

.PHONY: tb-build tb-test tb-perf tb-soak tb-run tb-clean

$(TB_BUILD)/rows%/Vbza_top: $(TB_DEPS)
	@mkdir -p $(@D)
	@echo "verilator bza_top ROWS=$* -> $@"
	@$(VERILATOR) $(TB_VFLAGS) -GROWS=$* -CFLAGS -DBZA_ROWS=$* -Mdir $(@D) -o Vbza_top \
	  $(TB_RTL_ARGS) $(TB_SVA) $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) $(TB_MODEL_FLAGS) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vbza_top.mk $(TB_OPT) $(TB_COMPILE_JOBS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

tb-build: $(TB_BIN32) $(TB_BIN8)

# The logs and coverage data of earlier runs are removed first, because the coverage report
# takes every passing log of the folder with its data.
tb-test: tb-build
	@rm -rf $(TB_BUILD)/logs $(TB_COVERAGE)
	@mkdir -p $(TB_BUILD)/logs $(TB_COVERAGE)
	+$(TB_BIN32) +list=$(TB_CASES)/ci.list $(TB_RUN_FLAGS) +coverage=$(TB_COVERAGE)

tb-perf: tb-build
	$(TB_BIN32) +list=$(TB_CASES)/perf.list $(TB_RUN_FLAGS) +logs=$(TB_BUILD)/perf +timeout=14400

tb-soak: tb-build
	$(TB_BIN32) +list=$(TB_CASES)/soak.list $(TB_RUN_FLAGS) +logs=$(TB_BUILD)/soak +timeout=3600

ifneq ($(TRACE),)
tb-run:
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$(TB_BUILD)/trace TB_TRACE=1 TRACE= \
	  TEST=$(TEST) ROWS=$(ROWS) SEED=$(SEED) tb-run
else
tb-run: $(TB_BUILD)/rows$(or $(ROWS),32)/Vbza_top
	$< +test=$(TEST) +verilator+rand+reset+2 $(if $(SEED),+seed=$(SEED)) $(if $(TB_TRACE),+trace) \
	  +verilator+coverage+file+$(TB_BUILD)/run.dat
endif

tb-clean:
	rm -rf $(TB_BUILD)

# short names when this file is the makefile
ifeq ($(firstword $(MAKEFILE_LIST)),dv/tb/tb.mk)
.PHONY: build test perf soak run clean
build: tb-build
test: tb-test
perf: tb-perf
soak: tb-soak
run: tb-run
clean: tb-clean
endif
