SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3
VFLAGS_COMMON := --timing --assert -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique
UNITS := $(notdir $(wildcard dv/unit/*))
SHIPPED_ROWS := 32 8
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

# mutants of the units named in MUTANT_UNITS, or of every unit
MUTANT_IDS := $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" 'NR > 1 && (units == "" || index(" " units " ", " " $$2 " ")) { print $$1 }' dv/mutants/mutants.tsv)

# C++ optimisation of the unit models, passed to the makefile that Verilator writes. -O1
# compiles in about half the time of Verilator's default -Os, and the benches run no slower.
UNIT_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# compiler cache for the Verilator models, shared with the mutant copies of the tree
# A mutant changes the C++ of one module, so once the unmutated model has filled the cache
# the mutant's build compiles only those files. Paths under the tree are hashed relative to
# the build folder, which is laid out alike in every copy.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD)/ccache)
export CCACHE_BASEDIR ?= $(CURDIR)
endif

.PHONY: all ci lint elab test unit tb-test model-test numerics model mutants perf soak synth pnr formal formal-pdr clean \
  $(addprefix lint-rows,$(SHIPPED_ROWS)) $(addprefix unit-,$(UNITS)) $(addprefix mutant-,$(MUTANT_IDS))

all: ci

# coverage: line and branch coverage of rtl/ and the test plan's cover points
include dv/coverage/coverage.mk

# one job pool for the whole test command, long chains first
# The mutant copy is laid out before the pool starts. Make starts the jobs that become ready
# only after it has gone through every goal, so the proofs would otherwise start last.
ci:
	@dv/mutants/run.sh prepare
	@TOP_FIRST=1 $(MAKE) --no-print-directory -j$(JOBS) --output-sync=target MUTANT_PREPARED=1 \
	  tb-test mutants-equiv elab unit mutants lint model-test numerics formal coverage

# lint: every shipped build through Verilator and slang
lint: $(addprefix lint-rows,$(SHIPPED_ROWS))

$(addprefix lint-rows,$(SHIPPED_ROWS)): lint-rows%:
	@echo "lint: verilator ROWS=$*"
	@$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/bza.f -f rtl/bza_chk.f --top-module bza_top -GROWS=$*
	@echo "lint: slang ROWS=$*"
	@slang -q -f rtl/bza.f -f rtl/bza_chk.f --top bza_top -G ROWS=$*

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
# Verilator only writes the C++ here, and the compile runs in a sub-make that takes its jobs
# from the caller's pool. Each run writes its coverage data beside its model.
define unit_rule
$(BUILD)/unit/$(1)/tb_$(1): $(wildcard dv/unit/$(1)/*) $(RTL_SOURCES) $(COV_DEPS)
	@mkdir -p $$(@D)
	@$(VERILATOR) --cc --exe --main $(VFLAGS_COMMON) rtl/lint.vlt $(COV_VFLAGS) -Mdir $$(@D) -f dv/unit/$(1)/files.f --top-module tb_$(1) -o tb_$(1) > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $$(@D) -f Vtb_$(1).mk $(UNIT_OPT) >> $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }

unit-$(1): $(BUILD)/unit/$(1)/tb_$(1)
	@rm -f $(BUILD)/unit/$(1)/coverage.dat
	$(BUILD)/unit/$(1)/tb_$(1) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1) \
	  +verilator+coverage+file+$(BUILD)/unit/$(1)/coverage.dat
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

unit: $(addprefix unit-,$(UNITS))

# top-level harness, whose test processes take their slots from the job pool
TB_BUILD := $(BUILD)/tb
TB_JOBS ?= $(JOBS)
include dv/tb/tb.mk

# top-level models first in make ci
# The unit models and the mutants wait for both top-level models, which head the longest
# chain. TOP_FIRST is set in the environment of the ci sub-make and not exported, so the
# builds in the mutant copies do not see it.
unexport TOP_FIRST
ifneq ($(TOP_FIRST),)
$(foreach u,$(UNITS),$(BUILD)/unit/$(u)/tb_$(u)) $(addprefix mutant-,$(MUTANT_IDS)): | $(TB_BIN32) $(TB_BIN8)
endif

MODEL_ARGS := MODEL_BUILD=$(BUILD)/model_tb NUMERICS_BUILD=$(BUILD)/numerics

model-test:
	@$(MAKE) --no-print-directory -f dv/model/model.mk $(MODEL_ARGS) test

numerics:
	@$(MAKE) --no-print-directory -f dv/model/model.mk $(MODEL_ARGS) numerics

test: tb-test mutants unit model-test numerics

# one-line faults of dv/mutants/mutants.tsv, each run against its unit testbench or one
# top-level test in a copy of the committed tree
# A mutant waits for the unmutated model of its test, so that its own build finds the rest of
# that model in the compiler cache.
# The eqy proofs are the longest of these jobs, so they are started first.
export MUTANT_WORK ?= $(abspath $(BUILD)/mutants)
MUTANT_MODEL = $(if $(filter tb:%,$(1)),$(TB_BIN8),$(BUILD)/unit/$(1:unit-%=%)/tb_$(1:unit-%=%))
MUTANT_PROOFS := $(filter $(MUTANT_IDS),$(basename $(notdir $(wildcard dv/mutants/equiv/*.eqy))))

.PHONY: mutants-prepare mutants-equiv $(addprefix equiv-,$(MUTANT_PROOFS))

mutants: mutants-equiv $(addprefix mutant-,$(MUTANT_IDS))
	@dv/mutants/run.sh report $(MUTANT_IDS)

mutants-prepare:
ifeq ($(MUTANT_PREPARED),)
	@dv/mutants/run.sh prepare
endif

mutants-equiv: $(addprefix equiv-,$(MUTANT_PROOFS))

$(addprefix equiv-,$(MUTANT_PROOFS)): equiv-%: mutants-prepare
	@dv/mutants/run.sh equiv $*

MUTANT_TESTS := $(shell awk -F'\t' 'NR > 1 { print $$1 "=" $$9 }' dv/mutants/mutants.tsv)
$(foreach pair,$(filter $(addsuffix =%,$(MUTANT_IDS)),$(MUTANT_TESTS)),$(eval \
  mutant-$(firstword $(subst =, ,$(pair))): mutants-prepare $(call MUTANT_MODEL,$(lastword $(subst =, ,$(pair))))))

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	+@dv/mutants/run.sh one $*

perf: tb-perf

# randomized workloads over the seeds of dv/tests/cases/soak.list, outside CI
soak: tb-soak

# ordering models, outside CI
model:
	@command -v rumur >/dev/null || { echo "model: rumur is not installed (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@set -e; for m in model/*.m; do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$m; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

# formal: SymbiYosys proofs at the shipped sizes, each passed only on a full proof
# Every proof file has a k-induction task (kind) and an abc pdr task. The progress proofs
# also have a cover task, which fails unless the bounded run is reachable. CI runs kind and
# cover, and formal-pdr repeats every proof with pdr, which takes far longer.
FORMAL_PROOFS := tracker reorder tracker_progress reorder_progress
FORMAL_COVERS := tracker_progress reorder_progress

.PHONY: formal formal-pdr

formal: FORMAL_RUNS = $(addsuffix :kind,$(FORMAL_PROOFS)) $(addsuffix :cover,$(FORMAL_COVERS))
formal-pdr: FORMAL_RUNS = $(addsuffix :pdr,$(FORMAL_PROOFS))

formal formal-pdr:
	@command -v sby >/dev/null || { echo "$@: sby is not installed"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@set -e; for pair in $(FORMAL_RUNS); do \
	  proof=$${pair%:*}; task=$${pair#*:}; \
	  echo "$@: $$proof $$task"; \
	  run=$(abspath $(BUILD))/formal/$${proof}_$$task; \
	  if ! (cd formal && sby -f -d $$run $$proof.sby $$task) > $$run.log 2>&1 \
	    || ! grep -q "DONE (PASS" $$run.log; then \
	    tail -20 $$run.log; echo "$@: $$proof $$task failed"; exit 1; \
	  fi; \
	  grep -E "successful proof|returned PASS|reached cover|Elapsed clock" $$run.log \
	    | sed 's/^.*summary: */  /'; \
	done

clean:
	rm -rf $(BUILD)

# early timing of one unit at the ASAP7 slow corner, before placement, with the
# constraints of the synthesis builds. A build fails on negative worst slack, and
# when the report has no worst slack.
TIMING_lane_TOP := bza_acc_lane
TIMING_lane_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_acc_lane.sv
TIMING_softmax_TOP := bza_softmax_rows
TIMING_softmax_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_mul_add.sv rtl/compute/bza_exp2_table.sv rtl/compute/bza_exp2.sv rtl/compute/bza_acc_lane.sv rtl/compute/bza_softmax_rows.sv
TIMING_softmax_PARAMS := ROWS 1
TIMING_score_TOP := bza_dot_row
TIMING_score_FILES := rtl/bza_pkg.sv rtl/compute/bza_compute_pkg.sv rtl/compute/bza_prefix_add.sv rtl/compute/bza_csa_tree.sv rtl/compute/bza_mul_add.sv rtl/compute/bza_dot_row.sv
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
	  SDC=syn/top.sdc openroad -exit -no_init syn/unit_sta.tcl > $(BUILD)/timing/$*/sta.log 2>&1 \
	  || { tail -20 $(BUILD)/timing/$*/sta.log; exit 1; }
	@grep -E "^(worst slack|tns)" $(BUILD)/timing/$*/sta.log
	@awk '/^worst slack max / { n++; slack = $$NF } \
	  END { if (n != 1 || slack !~ /^-?[0-9]+([.][0-9]+)?$$/) { print "timing: no worst slack in the report"; exit 1 } \
	    if (slack < 0) { print "timing: negative slack"; exit 1 } }' $(BUILD)/timing/$*/sta.log

# synthesis with the stock flow, timed at the slow corner before placement. A build
# with SYNTH_<name>_BLACKBOXES takes the top modules of the builds named there as
# black boxes, each with a timing model and an abstract written from that build's own
# netlist. Units with interface ports cannot be boxed by the front end.
SYNTH_ROWS ?= 2
SYNTH_BUILDS ?= score_row pv-row score pv qload softmax wb fetch front sched walk append tracker top-boxed
SYNTH_top_TOP := bza_top
SYNTH_top_PARAMS = ROWS $(SYNTH_ROWS)
SYNTH_top-boxed_TOP := bza_top
SYNTH_top-boxed_PARAMS = ROWS $(SYNTH_ROWS)
SYNTH_top-boxed_BLACKBOXES := pv-row score_row
SYNTH_qload_TOP := bza_qload
SYNTH_softmax_TOP := bza_softmax
# reference maximum and running-sum lanes, each reported as its own loop
SYNTH_softmax_LOOP := *u_rows/max_q* *u_sum/*_q*
SYNTH_wb_TOP := bza_wb
SYNTH_score_TOP := bza_score
SYNTH_score_row_TOP := bza_score_row
SYNTH_score_row_STAGE := *u_dot/sum_q3* *u_dot/carry_q3*
SYNTH_score_rows4_TOP := bza_score
SYNTH_score_rows4_PARAMS := ROWS 4
SYNTH_pv_TOP := bza_pv
SYNTH_pv_BLACKBOXES := pv-row
SYNTH_score_BLACKBOXES := score_row
SYNTH_pv-row_TOP := bza_pv_row
SYNTH_pv-row_LOOP := *u_lanes/u_lanes/*_q*
SYNTH_PV_ROWS ?= 2
SYNTH_pv-rows_TOP := bza_pv
SYNTH_pv-rows_PARAMS = ROWS $(SYNTH_PV_ROWS)
SYNTH_pv-rows_LOOP := $(SYNTH_pv-row_LOOP)
SYNTH_fetch_TOP := bza_fetch
SYNTH_front_TOP := bza_front
SYNTH_sched_TOP := bza_sched
SYNTH_sched_PARAMS := RESERVE_AT_ISSUE 0
SYNTH_walk_TOP := bza_walker
SYNTH_append_TOP := bza_append
SYNTH_tracker_TOP := bza_tracker
SYNTH_FILES = $(shell awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/bza.f)

synth:
	@status=0; for build in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || status=1; \
	done; exit $$status

# A boxed module is read as its port list only, because the front end otherwise puts
# the generate parameters of its body on every box instance, which the hierarchy
# check then refuses. The abstracts are named by module, because the flow takes the
# LEF library name from the file name.
synth_odb = $(BUILD)/synth/$(1)/results/asap7/$(1)/base/1_synth.odb
synth_boxes = $(foreach box,$(SYNTH_$(1)_BLACKBOXES),$(BUILD)/synth/$(box)/box/box.$(2))
synth_box_lefs = $(foreach box,$(SYNTH_$(1)_BLACKBOXES),$(BUILD)/synth/$(box)/box/$(SYNTH_$(box)_TOP).lef)
synth_boxed_files = $(foreach box,$(SYNTH_$(1)_BLACKBOXES),$(filter %/$(SYNTH_$(box)_TOP).sv,$(SYNTH_FILES)))
synth_files = $(filter-out $(call synth_boxed_files,$(1)),$(SYNTH_FILES)) \
  $(addprefix $(BUILD)/synth/$(1)/stub/,$(notdir $(call synth_boxed_files,$(1))))
SYNTH_MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib

synth-%:
	@command -v openroad >/dev/null || { echo "synth: openroad is not installed"; exit 1; }
	@test -d $(FLOW_HOME) || { echo "synth: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@for box in $(SYNTH_$*_BLACKBOXES); do \
	  $(MAKE) --no-print-directory $(BUILD)/synth/$$box/box/box.lib || exit 1; \
	done
	@rm -rf $(BUILD)/synth/$*/box
	@mkdir -p $(BUILD)/synth/$*/stub
	@for file in $(call synth_boxed_files,$*); do \
	  stub=$(BUILD)/synth/$*/stub/$$(basename $$file); \
	  { sed -n '/^module /,/^);/p' $$file; echo endmodule; } > $$stub.new; \
	  cmp -s $$stub.new $$stub && rm $$stub.new || mv $$stub.new $$stub; \
	done
	@echo "synth: $(SYNTH_$*_TOP) $(SYNTH_$*_PARAMS)"
	@$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top_config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/synth/$* PROJECT_ROOT=$(CURDIR) \
	  SYNTH_TOP=$(SYNTH_$*_TOP) SYNTH_NAME=$* SYNTH_PARAMS="$(SYNTH_$*_PARAMS)" \
	  SYNTH_FILES="$(addprefix $(CURDIR)/,$(call synth_files,$*))" \
	  SYNTH_BOX_MODULES="$(foreach box,$(SYNTH_$*_BLACKBOXES),$(SYNTH_$(box)_TOP))" \
	  SYNTH_BOX_LIBS="$(abspath $(call synth_boxes,$*,lib))" \
	  SYNTH_BOX_LEFS="$(abspath $(call synth_box_lefs,$*))" synth \
	  > $(BUILD)/synth/$*/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$*/synth.log; exit 1; }
	@LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  MACRO_LIBS="$(SYNTH_MACRO_LIBS) $(call synth_boxes,$*,lib)" BOX_STATS="$(call synth_boxes,$*,stats)" \
	  ODB=$(call synth_odb,$*) SDC=syn/top.sdc LOOP_CELLS='$(SYNTH_$*_LOOP)' \
	  STAGE_CELLS='$(SYNTH_$*_STAGE)' \
	  openroad -exit -no_init syn/synth_report.tcl > $(BUILD)/synth/$*/report.log 2>&1; \
	  status=$$?; sed -n '/^unit /,$$p' $(BUILD)/synth/$*/report.log; exit $$status

# timing model and abstract of a build's top, for the builds that box it. A build
# that fails on negative slack still leaves its netlist, and the model takes it.
$(BUILD)/synth/%/box/box.lib:
	@test -f $(call synth_odb,$*) || $(MAKE) --no-print-directory synth-$* || test -f $(call synth_odb,$*)
	@LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	  ODB=$(call synth_odb,$*) BOX_DIR=$(BUILD)/synth/$*/box \
	  openroad -exit -no_init syn/box_model.tcl > $(BUILD)/synth/$*/box.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/$*/box.log; rm -f $@; exit 1; }
	@grep "^box:" $(BUILD)/synth/$*/box.log

# gate-level checks of the synthesized netlists
# The harness runs nothing below 8 rows, and the flat top at 8 rows does not fit this
# machine, so netlist-test runs the RTL top at 8 rows with the units of NETLIST_UNITS
# replaced by their netlists. netlist-xreset starts the flat top at SYNTH_ROWS rows from X.
NETLIST_ROWS := 8
NETLIST_UNITS ?= front netlist-qload
NETLIST_TEST ?= decode_one_token
NETLIST_XRESET ?= top
SYNTH_netlist-qload_TOP := bza_qload
SYNTH_netlist-qload_PARAMS := ROWS $(NETLIST_ROWS)
SYNTH_netlist-wrarb_TOP := bza_wr_arb
NETLIST_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*) $(SYNTH_MACRO_LIBS)
NETLIST_MODELS := syn/models/fakeregfile_128x64.sv
NETLIST_TB := $(BUILD)/netlist/tb/Vbza_top
netlist_yosys = $(BUILD)/synth/$(1)/results/asap7/$(1)/base/1_2_yosys.v
netlist_flat = $(BUILD)/netlist/$(1)/netlist.v
netlist_wrap = $(BUILD)/netlist/$(1)/wrap.sv
NETLIST_RTL = $(filter-out $(foreach unit,$(NETLIST_UNITS),%/$(SYNTH_$(unit)_TOP).sv),$(SYNTH_FILES))
NETLIST_CHK = $(filter-out $(foreach unit,$(NETLIST_UNITS),%/$(SYNTH_$(unit)_TOP)_chk.sv), \
  $(shell awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/bza_chk.f))
NETLIST_VFLAGS := --timescale 1ns/1ps -Wno-SPECIFYIGN -Wno-PINMISSING -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL
NETLIST_MONITORS := $(BUILD)/netlist/tb/bza_fetch_account.sv
NETLIST_SVA = $(filter-out dv/sva/bza_cover.sv dv/sva/bza_cover_bind.sv dv/sva/bza_fetch_account.sv,$(TB_SVA)) \
  $(NETLIST_MONITORS)

.PHONY: netlist-synth netlist-test netlist-xreset netlist-xreset-top-boxed

netlist-synth: $(addprefix netlist-synth-,$(sort $(NETLIST_UNITS) $(NETLIST_XRESET)))

# the flow's synthesis step alone, because the timing report of the flat top needs more
# than 11 GB. The netlist is flattened onto the library cells and its top renamed, so that
# it can stand beside the RTL of its own submodules.
netlist-synth-%:
	@command -v openroad >/dev/null || { echo "netlist: openroad is not installed"; exit 1; }
	@mkdir -p $(BUILD)/synth/$* $(BUILD)/netlist/$*
	@echo "netlist: synthesize $(SYNTH_$*_TOP) $(SYNTH_$*_PARAMS)"
	@$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top_config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/synth/$* PROJECT_ROOT=$(CURDIR) \
	  SYNTH_TOP=$(SYNTH_$*_TOP) SYNTH_NAME=$* SYNTH_PARAMS="$(SYNTH_$*_PARAMS)" \
	  SYNTH_FILES="$(addprefix $(CURDIR)/,$(SYNTH_FILES))" \
	  SYNTH_BOX_MODULES= SYNTH_BOX_LIBS= SYNTH_BOX_LEFS= $(CURDIR)/$(call netlist_yosys,$*) \
	  > $(BUILD)/netlist/$*/synth.log 2>&1 || { tail -20 $(BUILD)/netlist/$*/synth.log; exit 1; }
	@test $(call netlist_flat,$*) -nt $(call netlist_yosys,$*) || { \
	  echo "netlist: flatten $(SYNTH_$*_TOP)"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/netlist/$*/flatten.log -p "$(foreach lib,$(NETLIST_LIBS),read_liberty -lib $(lib);) \
	    read_verilog $(call netlist_yosys,$*); hierarchy -check -top $(SYNTH_$*_TOP); setattr -mod -unset keep_hierarchy; flatten; \
	    rename $(SYNTH_$*_TOP) $(SYNTH_$*_TOP)_netlist; stat; write_verilog -noattr $(call netlist_flat,$*)" \
	  || { tail -20 $(BUILD)/netlist/$*/flatten.log; exit 1; }; }
	@$(PYTHON) dv/netlist/netlist.py wrap --netlist $(call netlist_flat,$*) --netlist-top $(SYNTH_$*_TOP)_netlist \
	  --rtl $(filter %/$(SYNTH_$*_TOP).sv,$(SYNTH_FILES)) --module $(SYNTH_$*_TOP) \
	  --params $(SYNTH_$*_PARAMS) --out $(call netlist_wrap,$*)
	@awk '/^ +[0-9]+ cells$$/ { cells = $$1 } END { print "netlist: " cells " cells" }' $(BUILD)/netlist/$*/flatten.log

# the harness at 8 rows with the netlists in place of their units. Their own bound
# checkers look at internal signals and are left out, and so are the cover points, which
# look into the front. The port checkers stay.
$(NETLIST_TB): $(TB_DEPS) $(NETLIST_MONITORS) \
  $(foreach unit,$(NETLIST_UNITS),$(call netlist_flat,$(unit)) $(call netlist_wrap,$(unit)))
	@mkdir -p $(@D)
	@echo "verilator bza_top ROWS=$(NETLIST_ROWS) with the netlists of $(NETLIST_UNITS)"
	@$(VERILATOR) $(TB_VFLAGS) $(NETLIST_VFLAGS) -GROWS=$(NETLIST_ROWS) -CFLAGS -DBZA_ROWS=$(NETLIST_ROWS) \
	  -Mdir $(@D) -o Vbza_top $(NETLIST_RTL) $(NETLIST_CHK) $(NETLIST_SVA) \
	  $(foreach unit,$(NETLIST_UNITS),$(call netlist_wrap,$(unit)) $(call netlist_flat,$(unit))) \
	  $(NETLIST_MODELS) $(NETLIST_CELLS) $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) $(TB_MODEL_FLAGS) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vbza_top.mk $(TB_OPT) -j$(JOBS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# The query monitor looks into the query loader, so its bind is cut from a copy of the
# monitors. The walker and append monitors stay, because tests wait on their reports.
$(NETLIST_MONITORS): dv/sva/bza_fetch_account.sv
	@mkdir -p $(@D)
	@awk '/^bind bza_top bza_query_account/ { skip = 1 } !skip { print } skip && /^\);/ { skip = 0 }' $< > $@

netlist-test: $(addprefix netlist-synth-,$(NETLIST_UNITS))
	@$(MAKE) --no-print-directory $(NETLIST_TB)
	@$(NETLIST_TB) +test=$(NETLIST_TEST) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/netlist/tb/coverage.dat > $(BUILD)/netlist/tb/$(NETLIST_TEST).log 2>&1; \
	  status=$$?; tail -5 $(BUILD)/netlist/tb/$(NETLIST_TEST).log; \
	  grep -q "RESULT PASS" $(BUILD)/netlist/tb/$(NETLIST_TEST).log && exit $$status || exit 1

# the flat netlist in Icarus with the platform's cell models, every register from X. Only
# the fan-in cone of the handshake outputs and the interrupt is kept, which leaves their
# values as they are and makes the flat top fit in memory. Timing checks are left out,
# because every delay of the cell models is zero.
# $(1) flat netlist, in Verilog or in RTLIL (.il), $(2) its top, $(3) work folder,
# $(4) endings of the control port names, $(5) options of the bench
define xreset_run
@echo "netlist: cone of the control outputs of $(2)"
@TMPDIR=/tmp yosys -q -l $(3)/cone.log -p "$(foreach lib,$(NETLIST_LIBS),read_liberty -lib $(lib);) \
  $(if $(filter %.il,$(1)),read_rtlil,read_verilog) $(1); hierarchy -top $(2)_netlist; \
  select -set keep $(foreach name,$(4),o:*$(name)) i:*; delete -port o:* @keep %d; opt_clean -purge; stat; \
  write_verilog -noattr $(3)/cone.v" || { tail -20 $(3)/cone.log; exit 1; }
@awk '/^ +[0-9]+ cells$$/ { cells = $$1 } END { print "netlist: " cells " cells in the cone" }' $(3)/cone.log
@$(PYTHON) dv/netlist/netlist.py xreset --netlist $(3)/cone.v --netlist-top $(2)_netlist \
  --controls $(4) $(5) --out $(3)/xreset_tb.sv
@echo "netlist: icarus $(2)"
@iverilog -g2012 -gno-specify -o $(3)/xreset.vvp -s xreset_tb $(3)/xreset_tb.sv \
  $(3)/cone.v $(NETLIST_MODELS) $(NETLIST_CELLS) > $(3)/iverilog.log 2>&1 \
  || { tail -20 $(3)/iverilog.log; exit 1; }
@vvp -n $(3)/xreset.vvp > $(3)/xreset.log 2>&1; \
  grep -E "^(X|HIGH) " $(3)/xreset.log | head -40; grep -E "^xreset:|^RESULT" $(3)/xreset.log; \
  grep -q "RESULT PASS" $(3)/xreset.log
endef

netlist-xreset: netlist-xreset-$(NETLIST_XRESET)

netlist-xreset-%: netlist-synth-%
	$(call xreset_run,$(call netlist_flat,$*),$(SYNTH_$*_TOP),$(BUILD)/netlist/$*,valid ready irq,$(if $(filter bza_top,$(SYNTH_$*_TOP)),--low))

# The boxed top takes the netlists of make synth-top-boxed and of its row builds in the
# same BUILD. The Verilog front end of Yosys cannot read the 32-row netlist whole in 8 GB,
# so the cone is cut module by module before anything is flattened. The rows named in
# XRESET_X_BOXES drive their outputs X, and the run reports any of them left in the cone.
# With XRESET_X_BOXES empty the rows are filled in from their netlists, which at 32 rows
# also exceeds 8 GB.
XRESET_BOXED_DIR = $(BUILD)/netlist/top-boxed
XRESET_X_BOXES ?= $(foreach box,$(SYNTH_top-boxed_BLACKBOXES),$(SYNTH_$(box)_TOP))

netlist-xreset-top-boxed:
	@for file in $(call netlist_yosys,top-boxed) \
	  $(foreach box,$(SYNTH_top-boxed_BLACKBOXES),$(call netlist_yosys,$(box))); do \
	  test -f $$file || { echo "netlist: no $$file, make synth-top-boxed first"; exit 1; }; \
	done
	@rm -rf $(XRESET_BOXED_DIR)
	@mkdir -p $(XRESET_BOXED_DIR)
	@echo "netlist: cone of the control outputs of $(SYNTH_top-boxed_TOP) with its rows"
	@$(PYTHON) dv/netlist/netlist.py cone --netlist $(call netlist_yosys,top-boxed) \
	  --netlist-top $(SYNTH_top-boxed_TOP) --controls valid ready irq --libs $(NETLIST_LIBS) \
	  --box-netlists $(foreach box,$(SYNTH_top-boxed_BLACKBOXES),$(call netlist_yosys,$(box))) \
	  --x-boxes $(XRESET_X_BOXES) --out $(XRESET_BOXED_DIR)
	$(call xreset_run,$(XRESET_BOXED_DIR)/netlist.il,$(SYNTH_top-boxed_TOP),$(XRESET_BOXED_DIR),valid ready irq,$(if $(filter bza_top,$(SYNTH_top-boxed_TOP)),--low))

# The same check on the final netlist of a routed build, with the buffers and the clock
# tree of the layout. The flat top cannot be synthesized here, so the top's control
# outputs are checked on the units that drive them. Ports are picked by the ending of
# their names, and strobes named otherwise are added per build. Inputs so picked are
# held low. Datapath builds have no control port and are left out.
PNR_XRESET_CONTROLS := valid ready busy irq
# doorbell_error goes from the register file to the interrupt unit
PNR_front-regs_XRESET_CONTROLS := doorbell_error
PNR_front-irq_XRESET_CONTROLS := doorbell_error
# hold is the write tracker's answer to a read or write check
PNR_tracker_XRESET_CONTROLS := hold
PNR_append-write_XRESET_CONTROLS := hold
# the burst issue also takes the front's job kills, the reorder buffers' can_alloc and
# the merge stage's pops and partition ends
PNR_fetch-issue_XRESET_CONTROLS := hold job_kill can_alloc blk_pop part_end
PNR_append-div_XRESET_CONTROLS := start done
# full is the grant queue's answer to the issue stage
PNR_sched-grant_XRESET_CONTROLS := full
# the issue stage's fire strobes go to the job tracker
PNR_sched-issue_XRESET_CONTROLS := fire fire_first
PNR_sched-track_XRESET_CONTROLS := issue_fire issue_first
# the write queue's pops come from the writer, and its space goes to the producer
PNR_wb-wrq_XRESET_CONTROLS := space pop
# these drive ports of the top, so their outputs must also be low in reset
PNR_XRESET_LOW := fetch-rdport front-regs front-irq
PNR_XRESET_BUILDS ?= $(filter-out append-lane front-stats softmax-sum score-count pv-lane \
  softmax-scale softmax-exp2 score-tree,$(PNR_BUILDS))
pnr_final = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v

.PHONY: pnr-xreset

pnr-xreset:
	@status=0; for build in $(PNR_XRESET_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-xreset-$$build || status=1; \
	done; exit $$status

pnr-xreset-%:
	@test -f $(call pnr_final,$*) || { echo "netlist: no routed netlist of $*, make pnr-$* first"; exit 1; }
	@mkdir -p $(BUILD)/netlist/pnr-$*
	@echo "netlist: flatten the routed $(PNR_$*_TOP)"
	@TMPDIR=/tmp yosys -q -l $(BUILD)/netlist/pnr-$*/flatten.log -p "$(foreach lib,$(NETLIST_LIBS),read_liberty -lib $(lib);) \
	  read_verilog -lib $(filter %/empty.v,$(NETLIST_CELLS)); read_verilog $(call pnr_final,$*); \
	  hierarchy -check -top $(PNR_$*_TOP); flatten; rename $(PNR_$*_TOP) $(PNR_$*_TOP)_netlist; stat; \
	  write_verilog -noattr $(BUILD)/netlist/pnr-$*/netlist.v" \
	  || { tail -20 $(BUILD)/netlist/pnr-$*/flatten.log; exit 1; }
	$(call xreset_run,$(BUILD)/netlist/pnr-$*/netlist.v,$(PNR_$*_TOP),$(BUILD)/netlist/pnr-$*,$(PNR_XRESET_CONTROLS) $(PNR_$*_XRESET_CONTROLS),$(if $(filter $*,$(PNR_XRESET_LOW)),--low))

# layout with the stock flow, from one config and one SDC
# Units over about 40,000 cells are laid out as their sub-modules, with the parameters that
# the parent gives them, or at fewer lanes or entries. Builds run smallest first.
PNR_BUILDS ?= fetch-reorder front-irq append-div fetch-rdport append-lane front-stats \
  softmax-sum front-cpl wb-ser sched-issue front-regs score-count pv-lane walk-xlate \
  append-write front-desc softmax-scale qload walk-prefetch sched-track append-read \
  append-rsv tracker wb-wrq fetch-issue walk-out fetch-merge softmax-exp2 sched-queue \
  wb-wr score-tree sched-grant wb-comb-read wb-ready
PNR_STEP ?= finish

# A build with more pins than the edge of a 40% core can hold gets a lower utilization.
PNR_wb-ser_UTILIZATION := 20
PNR_append-write_UTILIZATION := 30
PNR_fetch-merge_UTILIZATION := 30
# At 40% the reservation table and the walker's output stage leave thousands of
# violations to detailed routing, so their cores are larger.
PNR_append-rsv_UTILIZATION := 30
PNR_walk-out_UTILIZATION := 30
# The walker table cache's read enable enters at a port and meets a macro pin with no
# register between. The flow repairs hold on global-route parasitics, so this build
# repairs with a 10 ps margin (the platform counts in ps) for what detailed routing changes.
PNR_walk-prefetch_HOLD_MARGIN := 10
# the same holds for the write data of the ready list's parameter RAM
PNR_wb-ready_HOLD_MARGIN := 10
# with a pin on every track, the clock pin of the query loader sits between two data
# pins on M5, and the router leaves two spacing violations there
PNR_qload_PIN_TRACKS := 2
# The append writer has 8,552 pins, so they are placed on M4 and M6 at the sides and on M5
# and M7 at the top and bottom, and its core stays at 30%. Its clock pin meets the same
# spacing violations as that of the query loader, so it is placed apart from the other pins.
PNR_append-write_HOR_PIN_LAYERS := M4 M6
PNR_append-write_VER_PIN_LAYERS := M5 M7
PNR_append-write_CLOCK_KEEPOUT := 1

PNR_qload_TOP := bza_qload
PNR_sched-queue_TOP := bza_sched_queue
PNR_sched-queue_PARAMS := SET_DROP 1 RESERVE_AT_ISSUE 0
PNR_sched-issue_TOP := bza_sched_issue
PNR_sched-issue_PARAMS := RESERVE_AT_ISSUE 0
PNR_sched-track_TOP := bza_sched_track
PNR_sched-grant_TOP := bza_sched_grant
PNR_sched-grant_PARAMS := RESERVE_AT_ISSUE 0
PNR_walk-prefetch_TOP := bza_walk_prefetch
PNR_walk-xlate_TOP := bza_walk_xlate
PNR_walk-out_TOP := bza_walk_out
PNR_front-regs_TOP := bza_regs
PNR_front-desc_TOP := bza_desc_fetch
PNR_front-cpl_TOP := bza_cpl_writer
PNR_front-irq_TOP := bza_irq
PNR_front-stats_TOP := bza_stats
PNR_fetch-rdport_TOP := bza_rdport
PNR_fetch-reorder_TOP := bza_reorder
PNR_fetch-issue_TOP := bza_kv_issue
PNR_fetch-merge_TOP := bza_kv_merge
PNR_tracker_TOP := bza_tracker
PNR_tracker_PARAMS := ENTRIES 4
PNR_append-read_TOP := bza_append_read
PNR_append-rsv_TOP := bza_append_rsv
PNR_append-write_TOP := bza_append_write
PNR_append-div_TOP := bza_append_div
PNR_append-lane_TOP := bza_append_lane
PNR_wb-ser_TOP := bza_wb_ser
PNR_wb-wr_TOP := bza_wb_wr
PNR_wb-wrq_TOP := bza_wb_wrq
PNR_wb-comb-read_TOP := bza_wb_comb_read
PNR_wb-ready_TOP := bza_wb_ready
PNR_softmax-exp2_TOP := bza_exp2
PNR_softmax-exp2_PARAMS := LANES 1
PNR_softmax-sum_TOP := bza_acc_lane
PNR_softmax-sum_PARAMS := LANES 1
PNR_softmax-scale_TOP := bza_mul_add
PNR_softmax-scale_PARAMS := A_W 32 B_W 24 OUT_W 56 LANES 1
PNR_pv-lane_TOP := bza_pv_lanes
PNR_pv-lane_PARAMS := LANES 1
PNR_score-count_TOP := bza_csa_tree
PNR_score-count_PARAMS := COUNT 128 WIDTH 8 LANES 1
PNR_score-tree_TOP := bza_csa_tree
PNR_score-tree_PARAMS := COUNT 129 WIDTH 44 LANES 1

pnr:
	@status=0; for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; \
	done; \
	for build in $(PNR_BUILDS); do \
	  test -s $(BUILD)/pnr/$$build/table.md && table=$(BUILD)/pnr/$$build/table.md; \
	done; \
	test -n "$$table" && head -2 $$table; \
	for build in $(PNR_BUILDS); do \
	  sed -n 3p $(BUILD)/pnr/$$build/table.md 2>/dev/null; \
	done; exit $$status

pnr-%:
	@command -v openroad >/dev/null || { echo "pnr: openroad is not installed"; exit 1; }
	@test -d $(FLOW_HOME) || { echo "pnr: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@test -n "$(PNR_$*_TOP)" || { echo "pnr: no build $*"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$* && rm -f $(BUILD)/pnr/$*/table.md
	@echo "pnr: $(PNR_$*_TOP) $(PNR_$*_PARAMS)"
	@$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr_config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* PROJECT_ROOT=$(CURDIR) \
	  SYNTH_TOP=$(PNR_$*_TOP) SYNTH_NAME=$* SYNTH_PARAMS="$(PNR_$*_PARAMS)" \
	  SYNTH_FILES="$(addprefix $(CURDIR)/,$(SYNTH_FILES))" \
	  SYNTH_BOX_MODULES= SYNTH_BOX_LIBS= SYNTH_BOX_LEFS= \
	  $(if $(PNR_$*_UTILIZATION),CORE_UTILIZATION=$(PNR_$*_UTILIZATION)) \
	  $(if $(PNR_$*_HOLD_MARGIN),HOLD_SLACK_MARGIN=$(PNR_$*_HOLD_MARGIN)) \
	  $(if $(PNR_$*_PIN_TRACKS),PLACE_PINS_ARGS="-min_distance $(PNR_$*_PIN_TRACKS) -min_distance_in_tracks") \
	  $(if $(PNR_$*_HOR_PIN_LAYERS),IO_PLACER_H="$(PNR_$*_HOR_PIN_LAYERS)") \
	  $(if $(PNR_$*_VER_PIN_LAYERS),IO_PLACER_V="$(PNR_$*_VER_PIN_LAYERS)") \
	  $(if $(PNR_$*_CLOCK_KEEPOUT),PRE_IO_PLACEMENT_TCL=$(CURDIR)/syn/pnr_clock_pin.tcl CLOCK_PIN_KEEPOUT=$(PNR_$*_CLOCK_KEEPOUT)) \
	  $(PNR_STEP) \
	  >> $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -20 $(BUILD)/pnr/$*/flow.log; exit 1; }
ifeq ($(PNR_STEP),finish)
	@LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	  RESULTS_DIR=$(BUILD)/pnr/$*/results/asap7/$*/base LOGS_DIR=$(BUILD)/pnr/$*/logs/asap7/$*/base \
	  BUILD_NAME=$* TOP=$(PNR_$*_TOP) PARAMS="$(PNR_$*_PARAMS)" \
	  openroad -exit -no_init syn/pnr_report.tcl > $(BUILD)/pnr/$*/report.log 2>&1; \
	  status=$$?; grep '^|' $(BUILD)/pnr/$*/report.log > $(BUILD)/pnr/$*/table.md; \
	  grep '^pnr:' $(BUILD)/pnr/$*/report.log; exit $$status
endif
