# gradient engine and carry-select adder unit testbenches, included from the top Makefile

GRAD_DIR   := $(BUILD)/unit/adapt_grad
GRAD_TESTS := random extremes ties edges corner random_moved extremes_moved edges_moved wide
GRAD_SEED  ?= 1
GRAD_CASES  = $(GRAD_DIR)/seed$(GRAD_SEED)
GRAD_RTL    = $(ADAPT_PKGS) $(wildcard rtl/common/*.sv rtl/common/macros/*.sv rtl/eq/*.sv) \
  $(filter-out $(ADAPT_PKGS),$(wildcard rtl/carrier/*.sv rtl/adapt/*.sv))
GRAD_VERILATOR = verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
  -j $(VL_JOBS) +incdir+rtl/include

$(GRAD_CASES)/random.stim: dv/unit/adapt_grad/gen_grad_tests.py $(wildcard dv/model/*.py)
	mkdir -p $(GRAD_CASES)
	$(PYTHON) dv/unit/adapt_grad/gen_grad_tests.py $(GRAD_CASES) $(GRAD_SEED)

$(GRAD_DIR)/obj/tb_adapt_grad: dv/unit/adapt_grad/tb_adapt_grad.sv $(GRAD_RTL)
	mkdir -p $(GRAD_DIR)
	$(GRAD_VERILATOR) $(GRAD_RTL) dv/unit/adapt_grad/tb_adapt_grad.sv --top-module tb_adapt_grad \
	  -Mdir $(GRAD_DIR)/obj -o tb_adapt_grad > $(GRAD_DIR)/build.log 2>&1 \
	  || (tail -30 $(GRAD_DIR)/build.log; exit 1)

$(GRAD_DIR)/csel/tb_csel_add: dv/unit/adapt_grad/tb_csel_add.sv rtl/common/vn_csel_add.sv
	mkdir -p $(GRAD_DIR)
	$(GRAD_VERILATOR) rtl/common/vn_csel_add.sv dv/unit/adapt_grad/tb_csel_add.sv --top-module tb_csel_add \
	  -Mdir $(GRAD_DIR)/csel -o tb_csel_add > $(GRAD_DIR)/csel_build.log 2>&1 \
	  || (tail -30 $(GRAD_DIR)/csel_build.log; exit 1)

$(GRAD_DIR)/scale/tb_grad_scale: dv/unit/adapt_grad/tb_grad_scale.sv rtl/adapt/vn_adapt_grad_scale.sv \
  rtl/pkg/vn_eq_pkg.sv $(wildcard rtl/common/*.sv)
	mkdir -p $(GRAD_DIR)
	$(GRAD_VERILATOR) rtl/pkg/vn_eq_pkg.sv -y rtl/common rtl/adapt/vn_adapt_grad_scale.sv \
	  dv/unit/adapt_grad/tb_grad_scale.sv --top-module tb_grad_scale -Mdir $(GRAD_DIR)/scale -o tb_grad_scale \
	  > $(GRAD_DIR)/scale_build.log 2>&1 || (tail -30 $(GRAD_DIR)/scale_build.log; exit 1)

test-grad-scale: $(GRAD_DIR)/scale/tb_grad_scale
	$(GRAD_DIR)/scale/tb_grad_scale +verilator+rand+reset+2 +verilator+seed+$(GRAD_SEED) > $(GRAD_DIR)/scale.log 2>&1 \
	  || (tail -20 $(GRAD_DIR)/scale.log; exit 1)
	grep '^grad_scale' $(GRAD_DIR)/scale.log

test-csel-add: $(GRAD_DIR)/csel/tb_csel_add
	$(GRAD_DIR)/csel/tb_csel_add +verilator+seed+$(GRAD_SEED) > $(GRAD_DIR)/csel.log 2>&1 \
	  || (tail -20 $(GRAD_DIR)/csel.log; exit 1)
	grep '^csel_add' $(GRAD_DIR)/csel.log

# a run listed in the known failures as adapt_grad-NAME is reported but does not fail the target
test-adapt-grad: test-csel-add test-grad-scale $(GRAD_DIR)/obj/tb_adapt_grad $(GRAD_CASES)/random.stim
	@failed=0; for t in $(GRAD_TESTS); do \
	  listed=$$(awk -v name=adapt_grad-$$t '$$1 == name { print; exit }' dv/tests/known_failures.txt); \
	  if $(GRAD_DIR)/obj/tb_adapt_grad +stim=$(GRAD_CASES)/$$t.stim +exp=$(GRAD_CASES)/$$t.exp \
	      +verilator+rand+reset+2 +verilator+seed+$(GRAD_SEED) > $(GRAD_CASES)/$$t.log 2>&1; then \
	    echo "PASS adapt_grad-$$t"; \
	    [ -n "$$listed" ] && echo "note: adapt_grad-$$t passes but is listed as a known failure"; \
	  elif [ -n "$$listed" ]; then \
	    echo "known failure: $$listed"; grep -m 1 'mismatches' $(GRAD_CASES)/$$t.log; \
	  else \
	    echo "FAIL adapt_grad-$$t"; grep -m 8 -i -A3 'error\|fatal' $(GRAD_CASES)/$$t.log; failed=1; \
	  fi; \
	done; exit $$failed

.PHONY: test-csel-add test-grad-scale test-adapt-grad
