ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/resampler
PYTHON ?= python3
SEED ?= 1
RANDOM_RECORDS ?= 24
VL_JOBS ?= 0

RTL := $(ROOT)/rtl/pkg/vn_eq_pkg.sv $(ROOT)/rtl/carrier/vn_carrier_tab_pkg.sv \
	$(ROOT)/rtl/resampler/vn_rs_pkg.sv $(ROOT)/rtl/common/vn_fifo_flop.sv $(ROOT)/rtl/common/vn_atan.sv \
	$(ROOT)/rtl/common/vn_carry_save.sv $(ROOT)/rtl/common/vn_carry_save_chain.sv \
	$(ROOT)/rtl/common/vn_csel_add.sv \
	$(filter-out %/vn_rs_pkg.sv,$(wildcard $(ROOT)/rtl/resampler/*.sv))
TB := $(ROOT)/dv/unit/resampler/tb_resampler.sv
TB_TED := $(ROOT)/dv/unit/resampler/tb_ted.sv
MODEL := $(ROOT)/dv/model/vn_resampler.py $(ROOT)/dv/unit/resampler/gen_cases.py
MODEL_TED := $(ROOT)/dv/model/vn_resampler.py $(ROOT)/dv/unit/resampler/gen_ted.py

VERILATOR_FLAGS := --binary --timing --assert -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-assign unique --x-initial unique -I$(ROOT)/rtl/include

.PHONY: test test-resampler test-ted test-ted-follow clean

test: test-resampler test-ted

test-resampler: $(BUILD)/obj/Vtb_resampler $(BUILD)/cases_$(SEED).txt
	cd $(BUILD) && ./obj/Vtb_resampler +cases=cases_$(SEED).txt +verilator+seed+$(SEED) +verilator+rand+reset+2

# the detector alone, so its widths see the whole 13-bit sample range
test-ted: $(BUILD)/ted/Vtb_ted $(BUILD)/ted_cases_$(SEED).txt
	cd $(BUILD) && ./ted/Vtb_ted +cases=ted_cases_$(SEED).txt +verilator+seed+$(SEED) +verilator+rand+reset+2

# records that start while the pull-in passes of the one before run, a known failure kept out of
# test (verification plan, Unit testbenches)
test-ted-follow: $(BUILD)/ted/Vtb_ted $(BUILD)/ted_follow_$(SEED).txt
	cd $(BUILD) && ./ted/Vtb_ted +cases=ted_follow_$(SEED).txt +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD)/ted_follow_$(SEED).txt: $(MODEL_TED)
	mkdir -p $(BUILD)
	$(PYTHON) $(ROOT)/dv/unit/resampler/gen_ted.py --seed $(SEED) --follow $@

$(BUILD)/cases_$(SEED).txt: $(MODEL)
	mkdir -p $(BUILD)
	$(PYTHON) $(ROOT)/dv/unit/resampler/gen_cases.py --seed $(SEED) --random $(RANDOM_RECORDS) $@

$(BUILD)/ted_cases_$(SEED).txt: $(MODEL_TED)
	mkdir -p $(BUILD)
	$(PYTHON) $(ROOT)/dv/unit/resampler/gen_ted.py --seed $(SEED) $@

$(BUILD)/obj/Vtb_resampler: $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) --top-module tb_resampler --Mdir $(BUILD)/obj $(RTL) $(TB) >$(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

$(BUILD)/ted/Vtb_ted: $(RTL) $(TB_TED)
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) --top-module tb_ted --Mdir $(BUILD)/ted $(RTL) $(TB_TED) >$(BUILD)/build_ted.log 2>&1 || { tail -40 $(BUILD)/build_ted.log; exit 1; }

clean:
	rm -rf $(BUILD)
