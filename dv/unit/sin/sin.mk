# stream input unit testbench, included from dv/tb.mk

SIN_DIR = $(BUILD)/unit/sin

.PHONY: test-sin

test-sin:
	mkdir -p $(SIN_DIR) $(SIM_CACHE)
	printf '%s\n' "-f rtl/vn_eq_stream.f" dv/unit/sin/tb_sin.sv > $(SIN_DIR)/files.f
	$(call SIM_RUN,tb_sin,$(SIN_DIR)/files.f) +seed=$(SEED) > $(SIN_DIR)/sim.log 2>&1 || \
	  { tail -20 $(SIN_DIR)/sim.log; exit 1; }
	grep '^records' $(SIN_DIR)/sim.log
	grep -q '^PASS tb_sin' $(SIN_DIR)/sim.log

test-units: test-sin
