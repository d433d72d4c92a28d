# frequency unit testbench, included from the top Makefile

FOE_DIR   := $(BUILD)/unit/foe
FOE_TESTS := coarse staged track records events clears

$(FOE_DIR)/coarse.stim: dv/unit/foe/gen_foe_tests.py dv/unit/foe/foe_ref.py
	$(PYTHON) dv/unit/foe/gen_foe_tests.py $(FOE_DIR)

$(FOE_DIR)/obj/tb_foe: dv/unit/foe/tb_foe.f dv/unit/foe/tb_foe.sv $(wildcard rtl/carrier/*.sv rtl/common/*.sv)
	mkdir -p $(FOE_DIR)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) -f dv/unit/foe/tb_foe.f \
	  --top-module tb_foe -Mdir $(FOE_DIR)/obj -o tb_foe > $(FOE_DIR)/build.log 2>&1 \
	  || (tail -30 $(FOE_DIR)/build.log; exit 1)

test-foe: $(FOE_DIR)/obj/tb_foe $(FOE_DIR)/coarse.stim
	@for t in $(FOE_TESTS); do \
	  $(FOE_DIR)/obj/tb_foe +stim=$(FOE_DIR)/$$t.stim +exp=$(FOE_DIR)/$$t.exp > $(FOE_DIR)/$$t.log 2>&1 \
	    || { tail -20 $(FOE_DIR)/$$t.log; exit 1; }; \
	  grep '^tb_foe' $(FOE_DIR)/$$t.log || { echo "foe_unit-$$t: no result line"; exit 1; }; \
	done

.PHONY: test-foe
