# adaptation engine unit testbench, included from the top Makefile

ADAPT_DIR   := $(BUILD)/unit/adapt
ADAPT_TESTS := modes commit guard snapshot resets stages calibration blind_short first_commit clear_entry \
  forced_commit commit_points short_after_long guard_commit commit_strobe
ADAPT_PKGS  := rtl/pkg/vn_eq_pkg.sv rtl/carrier/vn_carrier_tab_pkg.sv rtl/carrier/vn_foe_pkg.sv \
  rtl/adapt/vn_adapt_pkg.sv rtl/adapt/vn_adapt_cal_tab_pkg.sv
ADAPT_RTL    = $(ADAPT_PKGS) $(wildcard rtl/common/*.sv rtl/common/macros/*.sv rtl/eq/*.sv) \
  $(filter-out $(ADAPT_PKGS),$(wildcard rtl/carrier/*.sv rtl/adapt/*.sv rtl/decide/*.sv)) \
  rtl/resampler/vn_rs_sum.sv rtl/resampler/vn_ted.sv
ADAPT_SEED  ?= 1

$(ADAPT_DIR)/modes.stim: dv/unit/adapt/gen_adapt_tests.py $(wildcard dv/model/*.py)
	mkdir -p $(ADAPT_DIR)
	$(PYTHON) dv/unit/adapt/gen_adapt_tests.py $(ADAPT_DIR)

$(ADAPT_DIR)/obj/tb_adapt: dv/unit/adapt/tb_adapt.sv $(ADAPT_RTL)
	mkdir -p $(ADAPT_DIR)
	verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -j $(VL_JOBS) +incdir+rtl/include $(ADAPT_RTL) dv/unit/adapt/tb_adapt.sv \
	  --top-module tb_adapt -Mdir $(ADAPT_DIR)/obj -o tb_adapt > $(ADAPT_DIR)/build.log 2>&1 \
	  || (tail -30 $(ADAPT_DIR)/build.log; exit 1)

# a run listed in the known failures as adapt_unit-NAME is reported but does not fail the target
test-adapt: $(ADAPT_DIR)/obj/tb_adapt $(ADAPT_DIR)/modes.stim
	@failed=0; for t in $(ADAPT_TESTS); do \
	  listed=$$(awk -v name=adapt_unit-$$t '$$1 == name { print; exit }' dv/tests/known_failures.txt); \
	  if $(ADAPT_DIR)/obj/tb_adapt +stim=$(ADAPT_DIR)/$$t.stim +exp=$(ADAPT_DIR)/$$t.exp \
	      +verilator+rand+reset+2 +verilator+seed+$(ADAPT_SEED) > $(ADAPT_DIR)/$$t.log 2>&1; then \
	    echo "PASS adapt_unit-$$t"; \
	    [ -n "$$listed" ] && echo "note: adapt_unit-$$t passes but is listed as a known failure"; \
	  elif [ -n "$$listed" ]; then \
	    echo "known failure: $$listed"; \
	  else \
	    echo "FAIL adapt_unit-$$t"; grep -m 5 -i error $(ADAPT_DIR)/$$t.log; failed=1; \
	  fi; \
	done; exit $$failed

.PHONY: test-adapt
