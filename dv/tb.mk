# top-level tests under Verilator and under the simulator
include tools/sim.mk
include dv/unit/sin/sin.mk
include dv/unit/ingest/ingest.mk

SEED ?= 1
VL_JOBS ?= 0
TB_OUT = $(BUILD)/tb
TB_LIST = dv/tb/vn_tb.f
TB_SOURCES = $(shell sed -n 's/^\(dv\/tb\/.*\.sv\)$$/\1/p' $(TB_LIST)) dv/tb/vn_tb_binds.svh
TB_TOP_mem = vn_tb_mem_top
TB_TOP_stream = vn_tb_stream_top
TB_KNOWN = dv/tests/known_failures.txt
TB_MONITORS = grp,rs,mimo,bfly,foe,bps,dec,outq
TB_RTL = $(wildcard rtl/*/*.sv rtl/common/macros/*.sv rtl/include/*.svh rtl/*.f)

# test, build, case file (none without one), monitors compared (none or all)
TB_TESTS_CI = \
  reg_access:mem:none:none \
  reg_access:stream:none:none \
  hw_reset:mem:tb_reset:all \
  hw_reset:stream:tb_reset:all \
  soft_reset:mem:tb_reset:all \
  soft_reset:stream:tb_reset:all \
  commit_srst:mem:tb_commit_srst:all \
  commit_srst:stream:tb_commit_srst:all \
  queue8:mem:tb_queue8:all \
  queue8:stream:tb_queue8:all \
  taps_commit:mem:tb_taps_commit:all \
  taps_commit:stream:tb_taps_commit:all \
  short_records:mem:tb_short_records:all \
  short_records:stream:tb_short_records:all \
  rerun:mem:tb_rerun:all \
  rerun:stream:tb_rerun:all \
  mem_traffic:mem:tb_mem_traffic:all \
  mem_slverr:mem:tb_read_errors:all \
  mem_decerr:mem:tb_read_errors:all \
  mem_bresp:mem:tb_write_error:all \
  mem_stop:mem:tb_stop:all \
  stream_gaps:stream:tb_stream_traffic:all \
  stream_tlast:stream:tb_stream_tlast:all \
  ratios:mem:resample_ratios:all \
  packing:mem:ingest_packing:all \
  deskew:mem:ingest_deskew:all \
  deskew_dc:mem:ingest_deskew_dc:all \
  deskew_dc:stream:ingest_deskew_dc:all \
  equalizer:mem:equalizer_taps:all \
  phase_search:mem:phase_search:all \
  prbs_sync:mem:prbs_sync:all \
  prbs_zero:mem:prbs_zero:all \
  prbs_zero:stream:prbs_zero:all \
  cycle_slip:mem:cycle_slip:all \
  coef_access:mem:none:none \
  dc_limits:mem:ingest_dc_limits:all \
  stats:mem:stats_records:all \
  stats:stream:stats_records:all \
  stats_hw_reset:mem:stats_reset:all \
  stats_hw_reset:stream:stats_reset:all \
  stats_soft_reset:mem:stats_reset:all \
  stats_soft_reset:stream:stats_reset:all
TB_TESTS_CI += \
  bps_small_phase:mem:bps_small_phase:all \
  bps_small_phase:stream:bps_small_phase:all \
  bps_overshoot:mem:bps_overshoot:all \
  bps_overshoot:stream:bps_overshoot:all \
  loop_ppm:mem:loop_ppm:all \
  loop_ppm:stream:loop_ppm:all \
  loop_wrap:mem:loop_wrap:all \
  loop_dgd:mem:loop_dgd:all \
  loop_foe:mem:loop_foe:all \
  loop_commit:mem:loop_commit:all \
  loop_srst:mem:loop_reset:all \
  loop_srst:stream:loop_reset:all
TB_TESTS_CI += \
  pull_range:mem:pull_range:all \
  pull_range:stream:pull_range:all \
  pull_low:mem:pull_range_low:all \
  pull_low:stream:pull_range_low:all \
  pull_high:mem:pull_range_high:all \
  pull_high:stream:pull_range_high:all \
  pull_short:mem:pull_short:all
TB_TESTS_CI += \
  pull_count:mem:pull_count:all \
  pull_count:stream:pull_count:all \
  pull_count_walk:mem:pull_count_walk:all \
  pull_count_walk:stream:pull_count_walk:all \
  pull_count_ends:mem:pull_count_ends:all \
  pull_count_ends:stream:pull_count_ends:all \
  pull_range_held:mem:pull_range_held:all \
  pull_range_held:stream:pull_range_held:all
TB_TESTS_CI += \
  adapt_cma:mem:adapt_cma:all \
  adapt_cma:stream:adapt_cma:all \
  adapt_rde:mem:adapt_rde:all \
  adapt_dd:mem:adapt_dd:all \
  adapt_guard:mem:adapt_guard:all \
  adapt_commit:mem:adapt_commit:all \
  adapt_mimo:mem:adapt_mimo:all \
  adapt_hw_reset:mem:adapt_reset:all \
  adapt_srst:mem:adapt_reset:all \
  adapt_srst:stream:adapt_reset:all
TB_TESTS_CI += \
  acq_stages:mem:acq_stages:all \
  acq_stages:stream:acq_stages:all \
  acq_restart:mem:acq_restart:all \
  acq_restart:stream:acq_restart:all \
  acq_monitor:mem:acq_monitor:all \
  acq_monitor:stream:acq_monitor:all \
  acq_aided:mem:acq_aided:all \
  acq_aided:stream:acq_aided:all \
  acq_commit:mem:acq_commit:all \
  acq_commit:stream:acq_commit:all \
  acq_commit_guard:mem:acq_commit_guard:all \
  acq_commit_guard:stream:acq_commit_guard:all \
  acq_freq:mem:acq_freq:all \
  acq_freq:stream:acq_freq:all \
  acq_hw_reset:mem:acq_reset:all \
  acq_hw_reset:stream:acq_reset:all \
  acq_srst:mem:acq_reset:all \
  acq_srst:stream:acq_reset:all \
  acq_rerun:mem:acq_rerun:all \
  acq_rerun:stream:acq_rerun:all
TB_TESTS_CI += \
  cal_commit:mem:cal_commit:all \
  cal_commit:stream:cal_commit:all \
  cal_freeze:mem:cal_freeze:all \
  cal_freeze:stream:cal_freeze:all \
  cal_srst:mem:cal_reset:all \
  cal_srst:stream:cal_reset:all \
  cal_readout:mem:cal_readout:all \
  cal_readout:stream:cal_readout:all \
  cal_skew:mem:cal_skew:all \
  cal_skew:stream:cal_skew:all \
  cal_restart:mem:cal_restart:all \
  cal_restart:stream:cal_restart:all \
  cal_imbalance:mem:cal_imbalance:all \
  cal_imbalance:stream:cal_imbalance:all \
  cal_pair:mem:cal_pair:all \
  cal_pair:stream:cal_pair:all \
  cal_nearer:mem:cal_nearer:all \
  cal_nearer:stream:cal_nearer:all \
  cal_schedule:mem:cal_schedule:all \
  cal_schedule:stream:cal_schedule:all \
  acq_blind_short:mem:acq_blind_short:all \
  acq_blind_short:stream:acq_blind_short:all
TB_TESTS_CI += \
  rs_headroom:mem:rs_headroom:all \
  rs_headroom:stream:rs_headroom:all \
  queue_full:mem:tb_queue_full:all \
  queue_full:stream:tb_queue_full:all \
  commit_first:mem:tb_commit_first:all \
  commit_first:stream:tb_commit_first:all \
  commit_inc:mem:tb_commit_inc:all \
  commit_inc:stream:tb_commit_inc:all \
  mem_slow_b:mem:tb_mem_traffic:all \
  stream_empty:stream:tb_stream_empty:all
TB_TESTS_CI += \
  commit_guard_mirror:mem:commit_guard_mirror:all \
  commit_guard_mirror:stream:commit_guard_mirror:all \
  commit_strobe_restart:mem:commit_strobe_restart:all \
  commit_strobe_update:mem:commit_strobe_update:all \
  foe_short_blocks:mem:foe_short_blocks:all \
  foe_short_blocks:stream:foe_short_blocks:all \
  srst_aided:mem:srst_aided:all \
  srst_aided:stream:srst_aided:all \
  commit_block_write:mem:commit_block_write:all \
  commit_block_write:stream:commit_block_write:all
TB_TESTS_LONG = throughput:mem:tb_throughput:none loop_throughput:mem:loop_throughput:none \
  ratio_long:mem:ratio_long:none

tb_field = $(word $(2),$(subst :, ,$(1)))
tb_id = $(call tb_field,$(1),1)-$(call tb_field,$(1),2)
tb_monitors = $(if $(filter all,$(call tb_field,$(1),4)),$(TB_MONITORS),none)
TB_IDS_CI = $(foreach t,$(TB_TESTS_CI),$(call tb_id,$(t)))

# Verilator builds, one per top level, from random initial state and with line, branch and
# cover-property coverage, so every top-level test also leaves the data that make coverage
# merges. About 100 MB of C++ come out. They are compiled file by file (no output groups) at -O1,
# and the constructors and coverage set-up at -O0, because grouped into one file per job at the
# default -Os the compile took over 20 minutes, against about 4 this way, with no loss of run
# speed.
# The C++ make gets its job count here, because a make argument of Verilator's replaces the
# count that its own -j would pass.
TB_VL_BUILD_JOBS = $(if $(filter 0,$(VL_JOBS)),$(shell nproc),$(VL_JOBS))
TB_VL_FLAGS = --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -O3 --threads 1 -j $(VL_JOBS) --output-groups 0 --coverage-line --coverage-user \
  -MAKEFLAGS "-j $(TB_VL_BUILD_JOBS) OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0"
# A run that names no coverage file of its own (accuracy, acquisition) writes its data to
# /dev/null, because the default file lands in the working folder, which is the repository root.
TB_VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+coverage+file+/dev/null

$(TB_OUT)/verilator/%/stamp: $(TB_SOURCES) dv/tb/vn_tb_%_top.sv $(TB_RTL) $(TB_LIST)
	mkdir -p $(@D)
	verilator $(TB_VL_FLAGS) -Mdir $(@D) -f $(FLIST_$*) -f $(TB_LIST) dv/tb/vn_tb_$*_top.sv \
	  --top-module $(TB_TOP_$*) > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)
	touch $@

.PHONY: tb-build-verilator test-verilator test-sim throughput throughput-sim

tb-build-verilator: $(TB_OUT)/verilator/mem/stamp $(TB_OUT)/verilator/stream/stamp

define TB_TEST_RULES
.PHONY: test-$(call tb_id,$(1)) test-sim-$(call tb_id,$(1))
test-$(call tb_id,$(1)): $(TB_OUT)/verilator/$(call tb_field,$(1),2)/stamp
	dv/tb/run_test.sh $(TB_OUT)/verilator/$(call tb_id,$(1)) $(call tb_field,$(1),1) \
	  $(call tb_field,$(1),2) $(call tb_field,$(1),3) $(call tb_monitors,$(1)) -- \
	  $(TB_OUT)/verilator/$(call tb_field,$(1),2)/V$(TB_TOP_$(call tb_field,$(1),2)) $(TB_VL_RUN_FLAGS) \
	  +verilator+coverage+file+$(TB_OUT)/verilator/$(call tb_id,$(1))/coverage.dat

test-sim-$(call tb_id,$(1)): $(TB_OUT)/sim/$(call tb_field,$(1),2).f
	mkdir -p $(SIM_CACHE)
	dv/tb/run_test.sh $(TB_OUT)/sim/$(call tb_id,$(1)) $(call tb_field,$(1),1) \
	  $(call tb_field,$(1),2) $(call tb_field,$(1),3) $(call tb_monitors,$(1)) -- \
	  $(call SIM_RUN,$(TB_TOP_$(call tb_field,$(1),2)),$(TB_OUT)/sim/$(call tb_field,$(1),2).f) \
	  $(if $(RANDOM_INIT),$(call SIM_RANDOM_INIT,$(TOP_$(call tb_field,$(1),2))))
endef

$(foreach t,$(TB_TESTS_CI) $(TB_TESTS_LONG),$(eval $(call TB_TEST_RULES,$(t))))

# The simulator reads the design and the testbench through one list per build. The list is
# written under another name and renamed, because separate make calls in one tree (the mutant
# baseline) rewrite it while other runs read it.
$(TB_OUT)/sim/%.f: FORCE
	mkdir -p $(@D)
	printf '%s\n' "-f $(FLIST_$*)" "-f $(TB_LIST)" dv/tb/vn_tb_$*_top.sv > $@.$$$$ && mv $@.$$$$ $@

.PHONY: FORCE
FORCE:

test-verilator: tb-build-verilator
	-$(MAKE) --no-print-directory -k $(addprefix test-,$(TB_IDS_CI))
	dv/tb/summary.sh $(TB_OUT)/verilator $(TB_KNOWN) $(TB_IDS_CI)

test-sim:
	-$(MAKE) --no-print-directory -k $(addprefix test-sim-,$(TB_IDS_CI))
	dv/tb/summary.sh $(TB_OUT)/sim $(TB_KNOWN) $(TB_IDS_CI)

throughput: test-throughput-mem test-loop_throughput-mem test-ratio_long-mem

throughput-sim: test-sim-throughput-mem

test: test-verilator test-sim
