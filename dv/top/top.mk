# Lamongan-LL top-level testbench

TOP_CFG ?= $(or $(CFG),default)
TOP_BUILD := $(or $(BUILD),build)/top_$(TOP_CFG)
TOP_SEED ?= 1
TOP_GBN_FLITS ?= 200000
TOP_GBN_FLITS_SHORT ?= 20000
TOP_TIMEOUT ?= 900
TOP_PYTHON ?= $(or $(BUILD),build)/venv/bin/python
TOP_VERILATOR ?= dv/verilate.sh

TOP_PARAM_default := LmgCfgDefault
TOP_PARAM_link := LmgCfgLink
TOP_PARAM_sec := LmgCfgSec

# Shipped file list of the build, or every RTL file with the packages first until it exists
TOP_RTL_F := $(wildcard rtl/lmg_$(TOP_CFG).f)
TOP_RTL_PKGS := rtl/lmg_pkg.sv $(filter-out rtl/lmg_pkg.sv,$(wildcard rtl/*_pkg.sv))
TOP_RTL_LOCAL := $(TOP_RTL_PKGS) $(filter-out $(TOP_RTL_PKGS),$(wildcard rtl/*.sv))
TOP_RTL_LIST := $(if $(TOP_RTL_F),$(TOP_RTL_F),$(TOP_BUILD)/rtl_local.f)

TOP_TB_SRC := dv/top/lmg_apb_if.sv dv/top/lmg_tb_pkg.sv dv/top/lmg_tb_random.sv dv/top/lmg_tb_cover.sv \
  dv/top/tb_top.sv
TOP_TB_INC := dv/top/tb_tests_mut.svh dv/top/tb_tests_sec.svh dv/top/tb_tests_corner.svh \
  dv/top/tb_tests_random.svh dv/top/tb_tests_lsm.svh dv/top/tb_tests_restart.svh \
  dv/top/tb_tests_axis.svh
TOP_DPI_SRC := dv/top/lmg_ref_dpi.c dv/top/lmg_ref_aes.c

# Compile the reduction lane and the AES pipeline once for all their instances. Verilator 5.052
# leaves a block's library off the link line of the testbench, so each is named here.
TOP_HIER_default := --hierarchical dv/lmg_hier.vlt -LDFLAGS Vlmg_red_lane/liblmg_red_lane.a
TOP_HIER_sec := $(TOP_HIER_default) -LDFLAGS Vlmg_sec_aes_pipe/liblmg_sec_aes_pipe.a

TOP_JOBS ?= 0
TOP_VFLAGS := --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
  -DLMG_TB_CFG=$(TOP_PARAM_$(TOP_CFG)) +incdir+dv/top --top-module tb_top -Mdir $(TOP_BUILD) -o Vtb_top \
  $(TOP_HIER_$(TOP_CFG)) $(COVERAGE_VFLAGS) dv/lmg_tb.vlt

# Tests of each build; the reduction tests need the engine, the sec_ tests need security
TOP_TESTS_LINK := ref_selfcheck smoke random_traffic vc_stall skew_bubbles latency axis_rules axis_tlast32 \
  regs   fec_bitflip replay_random acknak_loss burst12 burst40 goodput nak_latency \
  retrain_mid_traffic retrain_mid_replay retrain_noisy reset_core_mid_traffic \
  reset_core_mid_message reset_credit_hold_a reset_credit_hold_b retrain_credit_hold \
  reset_apb_alone reset_first_access reset_apb_in_core_reset idle_gaps corner_wrap_replay \
  corner_lost_ack corner_lost_nak corner_retrain_half_full corner_gbn_queue_full \
  corner_nak_third_replay lsm_error_window lsm_lock_loss lsm_heartbeat lsm_replay_limit \
  lsm_sw_peer lsm_resync_timeout
TOP_TESTS_RED := red_formats red_many_contexts red_rank0_last red_vc2_modes red_port_mask \
  red_vc2_mixed red_throughput red_error_seeds red_residue red_bad_checksum corner_rank0_held \
  corner_residue_last lsm_train_timeout red_reinit_held restart_burst
TOP_TESTS_LONG := gbn_1e3
# Constrained-random regression, one test per seed (random_regress_sN runs seed N)
TOP_TESTS_RANDOM := $(addprefix random_regress_s,1 2 3 4 5 6 7 8 52 81)
# Seeds whose bring-up has a peer restart next to a training exit. They were drawn before the
# drawing process was seeded, so each replays its old draw from the process RNG state that the
# draw started from, and runs with its own simulator seed for the same initial register values.
TOP_RANDOM_OWN_SEEDS := 38 44 46
TOP_RANDOM_DRAW_STATE_38 := Rnlfpdokpnoepgdnbbipmecmcncmbjhfe
TOP_RANDOM_DRAW_STATE_44 := Rhepkoflljkmhjolhidplkgoohbckmbkc
TOP_RANDOM_DRAW_STATE_46 := Rjljfindadhpakgnhipmgbaiacafodcfh
TOP_TESTS_RANDOM_OWN_SEED := $(addprefix random_regress_s,$(TOP_RANDOM_OWN_SEEDS))
$(foreach s,$(TOP_RANDOM_OWN_SEEDS),$(eval TOP_ARGS_default_random_regress_s$(s) := +verilator+seed+$(s) \
  +random_draw_state=$(TOP_RANDOM_DRAW_STATE_$(s))))
TOP_TESTS_default := $(TOP_TESTS_LINK) $(TOP_TESTS_RED) $(TOP_TESTS_RANDOM) $(TOP_TESTS_RANDOM_OWN_SEED)
TOP_TESTS_link := $(TOP_TESTS_LINK) gbn_1e3
TOP_TESTS_sec := $(TOP_TESTS_LINK) $(TOP_TESTS_RED) gbn_1e3 sec_reset_rekey sec_key_rotation \
  sec_tag_attack sec_tag_backlog sec_key_backlog sec_forge_burst sec_rx_key_refusal
TOP_TESTS := $(TOP_TESTS_$(TOP_CFG))

# Extra plusargs per test, then per build and test. The go-back-N soak runs at its full size in
# the default build and shorter in the link and security builds, where it checks function only.
# The security build measures goodput over windows of 5,000 cycles instead of 20,000, because
# its simulation is several times slower.
TOP_ARGS_ref_selfcheck := +vectors=$(TOP_BUILD)/ref_vectors.txt
TOP_ARGS_default_gbn_1e3 := +flits=$(TOP_GBN_FLITS)
TOP_ARGS_link_gbn_1e3 := +flits=$(TOP_GBN_FLITS_SHORT)
TOP_ARGS_sec_gbn_1e3 := +flits=$(TOP_GBN_FLITS_SHORT)
TOP_ARGS_sec_goodput := +window=5000

# top-run-<test> stays off .PHONY, because make skips pattern rules for phony targets
.PHONY: top-build top-vectors top-test top-test-long

$(TOP_BUILD)/rtl_local.f: $(TOP_RTL_LOCAL)
	@mkdir -p $(TOP_BUILD)
	@printf '%s\n' $(TOP_RTL_LOCAL) > $@

$(TOP_BUILD)/Vtb_top: $(TOP_RTL_LIST) $(TOP_RTL_LOCAL) $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_DPI_SRC) dv/lmg_hier.vlt \
  dv/lmg_tb.vlt
	@mkdir -p $(TOP_BUILD)
	$(TOP_VERILATOR) $(TOP_JOBS) OPT_FAST=-O1 $(TOP_VFLAGS) -f $(TOP_RTL_LIST) $(TOP_TB_SRC) $(abspath $(TOP_DPI_SRC)) \
	  > $(TOP_BUILD)/verilate.log 2>&1 || (tail -40 $(TOP_BUILD)/verilate.log; exit 1)
	@echo "top: built $@ ($(TOP_CFG))"

$(TOP_BUILD)/ref_vectors.txt: dv/top/gen_ref_vectors.py $(TOP_DPI_SRC) dv/tests/cases/red_corner_operands.txt
	@mkdir -p $(TOP_BUILD)
	$(TOP_PYTHON) dv/top/gen_ref_vectors.py $(TOP_BUILD)

top-build: $(TOP_BUILD)/Vtb_top
top-vectors: $(TOP_BUILD)/ref_vectors.txt

# One test: its log is build/top_<cfg>/<test>.log and it passes only on its PASS line
top-run-%: $(TOP_BUILD)/Vtb_top $(TOP_BUILD)/ref_vectors.txt
	@echo "top: running $* ($(TOP_CFG), seed $(TOP_SEED))"
	@timeout $(TOP_TIMEOUT) $(TOP_BUILD)/Vtb_top +test=$* +seed=$(TOP_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_ARGS_$*) $(TOP_ARGS_$(TOP_CFG)_$*) \
	  +verilator+coverage+file+$(TOP_BUILD)/$*.dat \
	  > $(TOP_BUILD)/$*.log 2>&1; \
	if grep -q "^PASS $*$$" $(TOP_BUILD)/$*.log; then echo "PASS $* ($(TOP_CFG))"; \
	else echo "FAIL $* ($(TOP_CFG)): $$(grep -m1 -E 'ERROR|%Error|Assertion' $(TOP_BUILD)/$*.log || tail -1 $(TOP_BUILD)/$*.log)"; exit 1; fi

top-test: $(addprefix top-run-,$(TOP_TESTS))
top-test-long: $(addprefix top-run-,$(TOP_TESTS_LONG))
