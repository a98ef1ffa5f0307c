# Lamongan-LL build, lint, elaboration and tests

SHELL        := bash
BUILD        := build
PYTHON       := $(BUILD)/venv/bin/python
PYTHON_BOOT  ?= /usr/bin/python3
JOBS         ?= $(shell nproc)
BUILDS       := default link sec
UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))
# Reference packages at fixed versions. galois 0.4.11 decodes a word with syndromes (0, nonzero)
# as clean, and 0.5 no longer takes the errors argument that the FEC vector cross-check uses.
PY_PACKAGES  := galois==0.4.13 reedsolo==1.7.0 numpy==2.5.5 ml-dtypes==0.7.0 softfloatpy==1.2.3.post1 \
                cryptography==51.0.1

# Every test binary counts line, branch and user coverage for make coverage
COVERAGE_VFLAGS := --coverage-line --coverage-user

# Unit testbenches and mutant copies compile without optimization. Most run for seconds, and
# at -Os the reduction engine's testbench alone took 23 minutes of processor time to compile,
# against 6 at -O0 with a run of 96 s instead of 9 s.
VERILATOR_SIM := dv/verilate.sh 2 OPT_FAST=-O0 --assert -Wall -Wno-fatal \
                 --x-initial unique --x-assign unique -O2 --output-split 20000 \
                 -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET $(COVERAGE_VFLAGS)
RUN_SEED     := +verilator+rand+reset+2 +verilator+seed+1

# Share compiled objects between testbench builds and mutant copies. Verilator's makefiles put
# $(OBJCACHE) in front of every compile, and ccache keys on the preprocessed source, so a hit
# gives the same object as a fresh compile.
export OBJCACHE          := $(shell command -v ccache)
export CCACHE_DIR        ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all lint elab test model venv clean $(addprefix lint-,$(BUILDS)) \
        $(addprefix elab-,$(BUILDS)) unit-bins top-bins test-list test-run

all: lint elab test

# Python environment for vector generators
venv: $(BUILD)/venv/.done
$(BUILD)/venv/.done:
	$(PYTHON_BOOT) -m venv $(BUILD)/venv
	$(PYTHON) -m pip install --quiet $(PY_PACKAGES)
	touch $@

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build, Verilator"
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/lmg_$*.f --top-module lmg_tile
	@echo "lint: $* build, slang"
	slang -q -f rtl/lmg_$*.f --top lmg_tile

# Elaborate every shipped build with Yosys
elab: $(addprefix elab-,$(BUILDS))
# Blocks with registered outputs are checked once on their own (see syn/elab.sh)
ELAB_ALONE_default := lmg_red_lane
ELAB_ALONE_sec := lmg_red_lane lmg_sec_aes_pipe
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab_$*
	TMPDIR=/tmp syn/elab.sh $* $(BUILD)/elab_$* $(ELAB_ALONE_$*)

# Unit testbenches
define unit_rule
$(BUILD)/unit_$(1)/Vtb_$(1): $(BUILD)/venv/.done $(wildcard rtl/*.sv) $(wildcard dv/unit/$(1)/*) dv/lmg_hier.vlt \
  $(wildcard syn/models/*.sv)
	@mkdir -p $(BUILD)/unit_$(1)
	@echo "build: unit $(1)"
	@$(VERILATOR_SIM) -f dv/unit/$(1)/files.f $(wildcard dv/unit/$(1)/*.c) \
	  --top-module tb_$(1) -Mdir $(BUILD)/unit_$(1) -o Vtb_$(1) > $(BUILD)/unit_$(1)/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/unit_$(1)/build.log; exit 1; }
	@if [ -f dv/unit/$(1)/gen.py ]; then \
	  mkdir -p $(BUILD)/unit_$(1)/vectors && $(PYTHON) dv/unit/$(1)/gen.py $(BUILD)/unit_$(1)/vectors; fi
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))
unit-bins: $(foreach u,$(UNITS),$(BUILD)/unit_$(u)/Vtb_$(u))
# Rebuild the in-order check variant of the rx_order testbench when its shared testbench changes
$(BUILD)/unit_rx_order_sec/Vtb_rx_order_sec: $(wildcard dv/unit/rx_order/*)

# Top-level testbench, one binary per shipped build
include dv/top/top.mk

top-bins: $(addprefix top-bin-,$(BUILDS))
top-bin-%: $(BUILD)/venv/.done
	@echo "build: top-level testbench, $* build"
	@$(MAKE) --no-print-directory top-build top-vectors TOP_CFG=$*

top_test_line = top_$(1)_$(2) $(BUILD)/top_$(1)/Vtb_top +test=$(2) +seed=1 $(RUN_SEED) \
  $(subst $(TOP_BUILD),$(BUILD)/top_$(1),$(TOP_ARGS_$(2))) $(TOP_ARGS_$(1)_$(2))

# Extra runs of a unit test, each a name and its plusargs. The lane adapter runs its peer
# restart case again on channels where the restarted side confirms TS2 that predates the restart,
# once per restart and with two and three restarts within one round trip. With two restarts the
# run must also confirm older TS2 whose acknowledge has the parity of the latest restart.
UNIT_RUNS_phy_adapt := restart_29_5_2 restart_10_80_2 restart_60_38_30 restart_100_80_70 \
                       restart2_60_38_2 restart2_100_80_30 restart3_100_38_10 restart3_100_80_2
UNIT_ARGS_phy_adapt_restart_29_5_2     := +restart_delay0=29 +restart_delay1=5 +restart_gap=2
UNIT_ARGS_phy_adapt_restart_10_80_2    := +restart_delay0=10 +restart_delay1=80 +restart_gap=2
UNIT_ARGS_phy_adapt_restart_60_38_30   := +restart_delay0=60 +restart_delay1=38 +restart_gap=30
UNIT_ARGS_phy_adapt_restart_100_80_70  := +restart_delay0=100 +restart_delay1=80 +restart_gap=70
UNIT_ARGS_phy_adapt_restart2_60_38_2   := +restart_delay0=60 +restart_delay1=38 +restart_gap=2 \
                                          +restarts=2 +restart_expect_alias
UNIT_ARGS_phy_adapt_restart2_100_80_30 := +restart_delay0=100 +restart_delay1=80 +restart_gap=30 \
                                          +restarts=2 +restart_expect_alias
UNIT_ARGS_phy_adapt_restart3_100_38_10 := +restart_delay0=100 +restart_delay1=38 +restart_gap=10 \
                                          +restarts=3
UNIT_ARGS_phy_adapt_restart3_100_80_2  := +restart_delay0=100 +restart_delay1=80 +restart_gap=2 \
                                          +restarts=3
$(foreach r,$(UNIT_RUNS_phy_adapt),$(eval UNIT_ARGS_phy_adapt_$(r) += +restart_expect_stale))

unit_test_line = unit_$(1) $(BUILD)/unit_$(1)/Vtb_$(1) $(RUN_SEED) +vectors=$(BUILD)/unit_$(1)/vectors
unit_run_line = unit_$(1)_$(2) $(BUILD)/unit_$(1)/Vtb_$(1) $(RUN_SEED) \
  +vectors=$(BUILD)/unit_$(1)/vectors $(UNIT_ARGS_$(1)_$(2))

# The lane adapter's peer restart case over grids of channel delays, restart gaps and restarts
.PHONY: phy-restart-sweep
phy-restart-sweep: $(BUILD)/unit_phy_adapt/Vtb_phy_adapt
	dv/phy_restart_sweep.sh $(BUILD) $(BUILD)/phy_restart_sweep $(JOBS)

# Test list: the long tests of the default build first so that they start first, then units,
# then the top-level tests of each build
TEST_UNITS  ?= $(UNITS)
TEST_BUILDS ?= $(BUILDS)
TEST_LIST   ?= $(BUILD)/tests.list
test-list:
	@mkdir -p $(BUILD)
	@: > $(TEST_LIST)
	@$(if $(filter default,$(TEST_BUILDS)),$(foreach t,$(TOP_TESTS_LONG),echo "$(call top_test_line,default,$(t))" >> $(TEST_LIST);))
	@$(foreach u,$(TEST_UNITS),echo "$(call unit_test_line,$(u))" >> $(TEST_LIST);)
	@$(foreach u,$(TEST_UNITS),$(foreach r,$(UNIT_RUNS_$(u)),echo "$(call unit_run_line,$(u),$(r))" >> $(TEST_LIST);))
	@$(foreach c,$(TEST_BUILDS),$(foreach t,$(TOP_TESTS_$(c)),echo "$(call top_test_line,$(c),$(t))" >> $(TEST_LIST);))

# Run the list on binaries already built
test-run: test-list
	dv/run_tests.sh $(TEST_LIST) $(BUILD)/logs $(JOBS)

test: unit-bins top-bins
	@$(MAKE) --no-print-directory test-run

# Coverage of every shipped build from the data that the tests of the whole list wrote. It
# writes the list again only to know which tests to expect, and builds and runs nothing.
COVERAGE_BUILDS ?= $(BUILDS)
.PHONY: coverage
coverage:
	@mkdir -p $(BUILD)/coverage
	@$(MAKE) --no-print-directory test-list TEST_UNITS='$(UNITS)' TEST_BUILDS='$(BUILDS)' \
	  TEST_LIST=$(BUILD)/coverage/tests.list
	python3 dv/coverage.py $(BUILD)/coverage/tests.list $(BUILD)/logs $(BUILD)/coverage \
	  $(COVERAGE_BUILDS)

# Protocol models, outside CI
model:
	dv/model/run.sh

clean:
	rm -rf $(BUILD)


# Physical flow on ASAP7, outside CI
FLOW_HOME ?= /opt/orfs/flow
SYN_UNITS ?= lmg_crc lmg_fec lmg_tx_pack lmg_replay lmg_rx_order lmg_red_alu lmg_red_ctx lmg_sec
# Parts of the units above that also synthesize alone, through the same synth-% rule
SYN_PARTS ?= lmg_red_lane lmg_sec_aes_pipe lmg_sec_ghash
# Units laid out by make pnr, a unit with other than default parameters written as a leaf above
PNR_UNITS ?= lmg_lsm lmg_phy_adapt lmg_crc lmg_crc/check lmg_fec lmg_fec/decode lmg_replay \
             lmg_tx_credit lmg_tx_result lmg_tx_arbiter lmg_rx_reorder lmg_rx_unpack \
             lmg_rx_deliver lmg_red_out lmg_red_lane $(PNR_RED_CTX_PARTS) lmg_regs \
             lmg_apb_bridge lmg_sec_regs lmg_sec_aes_round lmg_sec_ghash_mul
# Parts of lmg_red_ctx, each alone, at 16 contexts where the part takes the configuration
PNR_RED_CTX_PARTS = lmg_red_ctx_checksum lmg_red_ctx_assemble lmg_red_regs/small \
                    lmg_red_ctx_table/small lmg_red_stage_ram/small
ORFS       = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/syn

.PHONY: synth synth-units synth-parts pnr FORCE

# Full-size synthesis of the tile, bottom-up, timed with a timing model of every leaf
synth: synth-models-lmg_tile
synth-units: $(addprefix synth-,$(SYN_UNITS))
synth-parts: $(addprefix synth-,$(SYN_PARTS))
synth-%:
	$(ORFS) DESIGN_NAME=$* synth
	$(ORFS) DESIGN_NAME=$* RUN_SCRIPT=$(CURDIR)/syn/timing.tcl run
	python3 syn/check_timing.py $* $(BUILD)/syn/reports/asap7/$*/$(or $(FLOW_VARIANT),base)/synth_timing.rpt

# Bottom-up synthesis. Every leaf is synthesized flat on its own, the glue above the leaves
# with the leaves as black boxes, and the joined netlist is timed. A leaf with other than
# default parameters is written module/variant. SYN_PARAMS_leaf gives the top parameters of
# its run, and the glue binds each instance to the leaf whose parameters it has, so every leaf
# of a module with several leaves names the parameters that tell them apart.
SYN_LEAVES_lmg_tile    ?= lmg_tx_pack lmg_replay lmg_crc lmg_crc/check lmg_fec lmg_fec/decode \
                          lmg_phy_adapt lmg_lsm lmg_rx_order lmg_red_lane lmg_red_regs \
                          lmg_red_ctx_table lmg_red_gate lmg_red_stage_ram lmg_red_out lmg_regs \
                          lmg_apb_bridge
SYN_LEAVES_lmg_replay  ?= lmg_replay_nak_queue
SYN_LEAVES_lmg_red_alu ?= lmg_red_lane
SYN_LEAVES_lmg_sec     ?= lmg_sec_aes_pipe lmg_sec_ghash
SYN_PARAMS_lmg_crc        := Check 0
SYN_PARAMS_lmg_crc/check  := Check 1
SYN_PARAMS_lmg_fec        := Decode 0
SYN_PARAMS_lmg_fec/decode := Decode 1
# Context unit at 16 contexts, for gate-level simulation only
SYN_PARAMS_lmg_red_ctx/small := Cfg lmg_pkg::LmgCfgSmall
# Its parts at 16 contexts, for layout
SYN_PARAMS_lmg_red_regs/small      := Cfg lmg_pkg::LmgCfgSmall
SYN_PARAMS_lmg_red_ctx_table/small := Cfg lmg_pkg::LmgCfgSmall
SYN_PARAMS_lmg_red_stage_ram/small := Cfg lmg_pkg::LmgCfgSmall
# Leaf runs at once, each with NUM_CORES threads
SYN_LEAF_JOBS ?= 2

SYN_RESULTS   = $(abspath $(BUILD))/syn/results/asap7
SYN_LEAF_DIR  = $(abspath $(BUILD))/syn/leaves
SYN_GLUE_DIR  = $(abspath $(BUILD))/syn/glue
leaf_module   = $(firstword $(subst /, ,$(1)))
leaf_variant  = $(or $(word 2,$(subst /, ,$(1))),base)
leaf_name     = $(subst /,_,$(1))
leaf_netlists = $(foreach l,$(SYN_LEAVES_$(1)),$(SYN_LEAF_DIR)/$(call leaf_name,$(l)).v)
leaf_table    = $(foreach l,$(SYN_LEAVES_$(1)),$(call leaf_name,$(l)) $(call leaf_module,$(l)) \
                  {$(SYN_PARAMS_$(l))})
# Leaf modules without type parameters, which the front end can leave unelaborated
leaf_boxes    = $(sort $(foreach l,$(SYN_LEAVES_$(1)),$(if $(shell grep -l 'parameter type' \
                  rtl/$(call leaf_module,$(l)).sv),,$(call leaf_module,$(l)))))

# One leaf, renamed after the leaf and copied only when it changed, so that the glue and the
# join run again only then
define leaf_rule
$(SYN_LEAF_DIR)/$(call leaf_name,$(1)).v: FORCE
	@echo "synth: leaf $(1)"
	$(ORFS) DESIGN_NAME=$(call leaf_module,$(1)) FLOW_VARIANT=$(call leaf_variant,$(1)) \
	  VERILOG_TOP_PARAMS='$(SYN_PARAMS_$(1))' \
	  $(SYN_RESULTS)/$(call leaf_module,$(1))/$(call leaf_variant,$(1))/1_2_yosys.v
	@mkdir -p $(SYN_LEAF_DIR)
	sed 's/^module $(call leaf_module,$(1))(/module $(call leaf_name,$(1))(/' \
	  $(SYN_RESULTS)/$(call leaf_module,$(1))/$(call leaf_variant,$(1))/1_2_yosys.v > $$@.new
	@test "$$$$(grep -c '^module ' $$@.new)" = 1 && grep -q '^module $(call leaf_name,$(1))(' $$@.new \
	  || { echo "synth: leaf $(1) is not one module named $(call leaf_name,$(1))"; exit 1; }
	@cmp -s $$@.new $$@ && rm $$@.new || mv $$@.new $$@
endef
SYN_BOTTOM_UP := $(patsubst SYN_LEAVES_%,%,$(filter SYN_LEAVES_%,$(.VARIABLES)))
$(foreach l,$(sort $(foreach d,$(SYN_BOTTOM_UP),$(SYN_LEAVES_$(d)))),$(eval $(call leaf_rule,$(l))))

# Glue with the leaves as black boxes, then the joined netlist and its timing
define bottom_up_rule
$(SYN_GLUE_DIR)/$(1).v: $(call leaf_netlists,$(1)) $(wildcard rtl/*.sv) syn/leaves.tcl
	@echo "synth: glue of $(1)"
	rm -f $(SYN_RESULTS)/$(1)/glue/1_1_yosys_canonicalize.rtlil
	$(ORFS) DESIGN_NAME=$(1) FLOW_VARIANT=glue SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES='$(call leaf_boxes,$(1))' \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/leaves.tcl LMG_LEAF_DIR=$(SYN_LEAF_DIR) \
	  LMG_LEAVES='$(call leaf_table,$(1))' $(SYN_RESULTS)/$(1)/glue/1_2_yosys.v
	@mkdir -p $(SYN_GLUE_DIR)
	cp $(SYN_RESULTS)/$(1)/glue/1_2_yosys.v $$@

.PHONY: synth-bottom-up-$(1)
synth-bottom-up-$(1):
	@$(MAKE) --no-print-directory -j$(SYN_LEAF_JOBS) $(SYN_GLUE_DIR)/$(1).v
	@echo "synth: joining $(1)"
	$(ORFS) DESIGN_NAME=$(1) FLOW_VARIANT=bottom_up \
	  SYNTH_NETLIST_FILES='$(SYN_GLUE_DIR)/$(1).v $(call leaf_netlists,$(1))' synth
	$(ORFS) DESIGN_NAME=$(1) FLOW_VARIANT=bottom_up RUN_SCRIPT=$(CURDIR)/syn/timing.tcl run
	python3 syn/check_timing.py $(1) $(BUILD)/syn/reports/asap7/$(1)/bottom_up/synth_timing.rpt
endef
$(foreach d,$(SYN_BOTTOM_UP),$(eval $(call bottom_up_rule,$(d))))

# Timing of each leaf alone and its timing model at every corner, by the standalone timer,
# which needs no layout database. The time and peak memory of each run end its log.
SYN_STA = /usr/bin/time -f 'sta: %e s elapsed, %U s user, peak %M KB' sta -no_init -exit \
          -threads $(or $(NUM_CORES),3)
SYN_CORNERS = WC BC
define leaf_model_rule
$(SYN_LEAF_DIR)/$(call leaf_name,$(1)).models: $(SYN_LEAF_DIR)/$(call leaf_name,$(1)).v \
    syn/leaf_timing.tcl syn/constraints.sdc
	@echo "synth: timing models of leaf $(1)"
	rm -f $$@ $(foreach c,$(SYN_CORNERS),$(SYN_LEAF_DIR)/$(call leaf_name,$(1)).$(c).*)
	$(foreach c,$(SYN_CORNERS),$(ORFS) DESIGN_NAME=$(call leaf_module,$(1)) \
	  FLOW_VARIANT=$(call leaf_variant,$(1)) OPENROAD_CMD="$(SYN_STA)" \
	  RUN_SCRIPT=$(CURDIR)/syn/leaf_timing.tcl RUN_LOG_NAME_STEM=leaf_timing_$(c) \
	  LMG_LEAF=$(call leaf_name,$(1)) LMG_LEAF_DIR=$(SYN_LEAF_DIR) LMG_CORNER=$(c) run &&) true
	cd $(SYN_LEAF_DIR) && ls $(foreach c,$(SYN_CORNERS),$(call leaf_name,$(1)).$(c).lib \
	  $(call leaf_name,$(1)).$(c).timing $(call leaf_name,$(1)).$(c).paths) > $$@ \
	  || { rm -f $$@; echo "synth: leaf $(1) has no timing models"; exit 1; }
endef
$(foreach l,$(sort $(foreach d,$(SYN_BOTTOM_UP),$(SYN_LEAVES_$(d)))),$(eval $(call leaf_model_rule,$(l))))

# Second model of a leaf with slow inputs in a design, at the input slews of that design
SYN_SLEW_DIR = $(abspath $(BUILD))/syn/slews
define slew_model_rule
$(SYN_SLEW_DIR)/$(1)/$(call leaf_name,$(2)).models: $(SYN_SLEW_DIR)/$(1)/$(call leaf_name,$(2)).slews \
    $(SYN_LEAF_DIR)/$(call leaf_name,$(2)).v syn/leaf_model.tcl syn/constraints.sdc
	@echo "synth: timing models of leaf $(2) at the input slews of $(1)"
	rm -f $$@ $(foreach c,$(SYN_CORNERS),$(SYN_SLEW_DIR)/$(1)/$(call leaf_name,$(2)).$(c).*)
	$(foreach c,$(SYN_CORNERS),$(ORFS) DESIGN_NAME=$(call leaf_module,$(2)) \
	  FLOW_VARIANT=$(call leaf_variant,$(2)) OPENROAD_CMD="$(SYN_STA)" \
	  RUN_SCRIPT=$(CURDIR)/syn/leaf_model.tcl RUN_LOG_NAME_STEM=leaf_model_$(1)_$(c) \
	  LMG_LEAF=$(call leaf_name,$(2)) LMG_LEAF_DIR=$(SYN_LEAF_DIR) \
	  LMG_SLEW_DIR=$(SYN_SLEW_DIR)/$(1) LMG_CORNER=$(c) run &&) true
	cd $(SYN_SLEW_DIR)/$(1) && ls $(foreach c,$(SYN_CORNERS),$(call leaf_name,$(2)).$(c).lib \
	  $(call leaf_name,$(2)).$(c).slew) > $$@ \
	  || { rm -f $$@; echo "synth: leaf $(2) has no timing models at the slews of $(1)"; exit 1; }
endef
$(foreach d,$(SYN_BOTTOM_UP),$(foreach l,$(SYN_LEAVES_$(d)),$(eval $(call slew_model_rule,$(d),$(l)))))

# Glue timed with the leaf models, and the inside of every leaf from its own run. The first
# pass finds the leaf inputs that switch more slowly in the design than in the model run of
# their leaf, those leaves get a second model at the slews of the design, and the second pass
# gives the figures.
define models_rule
.PHONY: synth-models-$(1)
synth-models-$(1):
	@$(MAKE) --no-print-directory -j$(SYN_LEAF_JOBS) $(SYN_GLUE_DIR)/$(1).v \
	  $(patsubst %.v,%.models,$(call leaf_netlists,$(1)))
	@echo "synth: timing $(1) with leaf models, first pass"
	rm -f $(SYN_SLEW_DIR)/$(1)/slow_leaves
	$(ORFS) DESIGN_NAME=$(1) FLOW_VARIANT=models_first OPENROAD_CMD="$(SYN_STA)" \
	  RUN_SCRIPT=$(CURDIR)/syn/timing_models.tcl RUN_LOG_NAME_STEM=timing_models \
	  LMG_GLUE=$(SYN_GLUE_DIR)/$(1).v LMG_LEAF_DIR=$(SYN_LEAF_DIR) LMG_SLEW_DIR=$(SYN_SLEW_DIR)/$(1) \
	  LMG_LEAVES='$(call leaf_table,$(1))' LMG_PASS=1 run
	@$(MAKE) --no-print-directory -j$(SYN_LEAF_JOBS) FORCE \
	  $$$$(sed 's|.*|$(SYN_SLEW_DIR)/$(1)/&.models|' $(SYN_SLEW_DIR)/$(1)/slow_leaves)
	@echo "synth: timing $(1) with leaf models, second pass"
	rm -f $(BUILD)/syn/reports/asap7/$(1)/models/synth_timing.rpt
	$(ORFS) DESIGN_NAME=$(1) FLOW_VARIANT=models OPENROAD_CMD="$(SYN_STA)" \
	  RUN_SCRIPT=$(CURDIR)/syn/timing_models.tcl RUN_LOG_NAME_STEM=timing_models \
	  LMG_GLUE=$(SYN_GLUE_DIR)/$(1).v LMG_LEAF_DIR=$(SYN_LEAF_DIR) LMG_SLEW_DIR=$(SYN_SLEW_DIR)/$(1) \
	  LMG_LEAVES='$(call leaf_table,$(1))' LMG_PASS=2 run
	python3 syn/check_timing.py $(1) $(BUILD)/syn/reports/asap7/$(1)/models/synth_timing.rpt
endef
$(foreach d,$(SYN_BOTTOM_UP),$(eval $(call models_rule,$(d))))

# Layout per unit, then routing, router DRC, setup and hold at both corners. A unit written
# module/variant is laid out with the parameters and flow variant of the leaf of that name.
# make pnr lays out every unit, PNR_JOBS at once, and then checks the report of each, so it
# fails when any layout fails or left no complete report.
PNR_JOBS ?= 1
pnr:
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(foreach u,$(PNR_UNITS),pnr-$(call leaf_name,$(u)))
	@failed=0; $(foreach u,$(PNR_UNITS),if python3 syn/check_timing.py $(call leaf_module,$(u)) \
	  $(call pnr_report,$(u)) > /dev/null; then echo "pnr: $(u) PASS"; \
	  else echo "pnr: $(u) FAILED"; failed=1; fi;) exit $$failed
pnr_run = $(ORFS) DESIGN_NAME=$(call leaf_module,$(1)) FLOW_VARIANT=$(call leaf_variant,$(1)) \
            VERILOG_TOP_PARAMS='$(SYN_PARAMS_$(1))'
pnr_report = $(BUILD)/syn/reports/asap7/$(call leaf_module,$(1))/$(call leaf_variant,$(1))/final_timing.rpt
# Remove the database of synthesis, so that the layout reads the constraints with the port
# reference of this unit, and the report of an earlier layout
define pnr_steps
	rm -f $(SYN_RESULTS)/$(call leaf_module,$(1))/$(call leaf_variant,$(1))/1_synth.* $(call pnr_report,$(1))
	$(call pnr_run,$(1)) LMG_LAYOUT=1 finish
	$(call pnr_run,$(1)) LMG_LAYOUT=1 LMG_STAGE=final RUN_SCRIPT=$(CURDIR)/syn/timing.tcl run
	python3 syn/check_timing.py $(call leaf_module,$(1)) $(call pnr_report,$(1))
endef
define pnr_rule
pnr-$(call leaf_name,$(1)):
$(call pnr_steps,$(1))
endef
$(foreach u,$(PNR_UNITS),$(if $(findstring /,$(u)),$(eval $(call pnr_rule,$(u)))))
pnr-%:
	$(call pnr_steps,$*)

# Gate-level simulation in Icarus of the units with a testbench in dv/gate, from their
# synthesized netlists, with the cell models of the platform and the macro models of syn/models
GATESIM_UNITS   ?= lmg_lsm lmg_phy_adapt lmg_crc lmg_crc/check lmg_fec lmg_fec/decode lmg_replay \
                   lmg_red_out lmg_red_lane lmg_rx_unpack lmg_regs lmg_apb_bridge lmg_red_ctx/small
GATESIM_TIMEOUT ?= 120
ASAP7_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
                      AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                      SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
RAM_MODELS        = $(addprefix syn/models/,fakeram7_64x256.sv fakeram7_256x256.sv \
                      fakeram7_2048x39.sv)

.PHONY: gatesim gatesim-rtl
gatesim: $(foreach u,$(GATESIM_UNITS),gatesim-$(call leaf_name,$(u)))
gatesim_netlist = $(SYN_RESULTS)/$(call leaf_module,$(1))/$(call leaf_variant,$(1))/1_2_yosys.v
define gatesim_steps
	$(call pnr_run,$(1)) $(call gatesim_netlist,$(1))
	GATESIM_TIMEOUT=$(GATESIM_TIMEOUT) dv/gate/run.sh gate $(call leaf_name,$(1)) \
	  $(BUILD)/gate/$(call leaf_name,$(1)) $(call gatesim_netlist,$(1)) $(ASAP7_CELL_MODELS) \
	  $(RAM_MODELS)
endef
define gatesim_rule
gatesim-$(call leaf_name,$(1)):
$(call gatesim_steps,$(1))
endef
$(foreach u,$(GATESIM_UNITS),$(if $(findstring /,$(u)),$(eval $(call gatesim_rule,$(u)))))
gatesim-%:
	$(call gatesim_steps,$*)

# The same testbenches on the RTL in Verilator, which Icarus cannot read
gatesim-rtl:
	$(foreach u,$(GATESIM_UNITS),GATESIM_TIMEOUT=$(GATESIM_TIMEOUT) dv/gate/run.sh rtl \
	  $(call leaf_name,$(u)) $(BUILD)/gate/$(call leaf_name,$(u))/rtl rtl/lmg_default.f &&) true

# Top-level tests of the default build with the synthesized netlists of small units in port 0
# of tile A, in Verilator, with the cells expanded from their Liberty functions. Every other
# port stays on the RTL.
GATETOP_LEAVES  ?= lmg_lsm lmg_phy_adapt lmg_crc lmg_crc/check lmg_fec lmg_fec/decode lmg_replay
GATETOP_TESTS   ?= smoke burst12
GATETOP_TIMEOUT ?= 3600
# Folder of finished leaf netlists to use instead of synthesizing the leaves
GATETOP_NETLISTS ?=
GATETOP_BUILD    = $(BUILD)/gatetop
ASAP7_LIBERTY    = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
                     AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                     OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
                     SIMPLE_RVT_TT_nldm_211120.lib.gz)
RAM_LIBERTY      = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_64x256.lib \
                     fakeram7_256x256.lib fakeram7_2048x39.lib)
GATETOP_SRC      = $(addprefix $(GATETOP_BUILD)/,lmg_probe_gate.sv lmg_port_gate.sv lmg_tile_gate.sv \
                     $(foreach l,$(GATETOP_LEAVES),$(call leaf_name,$(l))_gate.v))
GATETOP_VARS     = TOP_CFG=default TOP_BUILD=$(GATETOP_BUILD) TOP_RTL_LIST=$(GATETOP_BUILD)/files.f \
                   TOP_TB_SRC='$(filter-out dv/top/tb_top.sv,$(TOP_TB_SRC)) $(GATETOP_SRC) \
                   $(GATETOP_BUILD)/tb_top.sv' TOP_TIMEOUT=$(GATETOP_TIMEOUT)

.PHONY: gatesim-top gatesim-top-sources gatesim-top-build
gatesim-top-sources:
	$(if $(GATETOP_NETLISTS),,@$(MAKE) --no-print-directory -j$(SYN_LEAF_JOBS) \
	  $(foreach l,$(GATETOP_LEAVES),$(SYN_LEAF_DIR)/$(call leaf_name,$(l)).v))
	GATETOP_LIBERTY='$(ASAP7_LIBERTY)' GATETOP_MACRO_LIBERTY='$(RAM_LIBERTY)' GATETOP_MODELS='$(RAM_MODELS)' \
	  dv/gate/gatetop.sh $(GATETOP_BUILD) $(or $(GATETOP_NETLISTS),$(SYN_LEAF_DIR)) $(GATETOP_LEAVES)
gatesim-top-build: gatesim-top-sources $(BUILD)/venv/.done
	@$(MAKE) --no-print-directory top-build top-vectors $(GATETOP_VARS)
	@! grep -E '%Warning-WIDTH[A-Z]*: [^:]*(lmg_port_gate\.sv|_gate\.v):' $(GATETOP_BUILD)/verilate.log \
	  || { echo "gatetop: FAIL: a netlist port differs in width from its connection"; exit 1; }
gatesim-top: gatesim-top-build
	@$(MAKE) --no-print-directory -k $(addprefix top-run-,$(GATETOP_TESTS)) $(GATETOP_VARS)

# Mutant runs, each planted in its own copy under build/mutants
.PHONY: mutants ci
mutants: $(BUILD)/venv/.done
	JOBS=$(JOBS) VERILATOR_SIM='$(VERILATOR_SIM)' RUN_SEED='$(RUN_SEED)' dv/mutants/run.sh

# Proofs at small sizes with SymbiYosys
.PHONY: formal
formal:
	dv/formal/run.sh $(BUILD)/formal $(JOBS)

# Everything CI runs, in stages that bound memory use, with the time of each stage
ci: $(BUILD)/venv/.done
	JOBS=$(JOBS) dv/run_ci.sh
