# phase search unit testbench, included from the top Makefile

BPS_DIR   := $(BUILD)/unit/bps
BPS_TESTS := formats rates noise limit clear

$(BPS_DIR)/formats.stim: dv/unit/bps/gen_bps_tests.py dv/unit/bps/bps_model.py
	$(PYTHON) dv/unit/bps/gen_bps_tests.py $(BPS_DIR)

$(BPS_DIR)/obj/tb_bps: dv/unit/bps/tb_bps.f dv/unit/bps/tb_bps.sv $(wildcard rtl/carrier/*.sv rtl/common/*.sv rtl/common/macros/*.sv)
	mkdir -p $(BPS_DIR)
	verilator --binary --timing --assert -Wno-fatal -j 4 -f dv/unit/bps/tb_bps.f \
	  --top-module tb_bps -Mdir $(BPS_DIR)/obj -o tb_bps

test-bps: $(BPS_DIR)/obj/tb_bps $(BPS_DIR)/formats.stim
	@for t in $(BPS_TESTS); do \
	  $(BPS_DIR)/obj/tb_bps +stim=$(BPS_DIR)/$$t.stim +exp=$(BPS_DIR)/$$t.exp || exit 1; \
	done

.PHONY: test-bps
