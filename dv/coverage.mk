# line and branch coverage of the RTL over the top-level tests, under Verilator

COV_OUT = $(BUILD)/cov
COV_TARGET ?= 90
COV_EXCLUDE = dv/coverage_exclusions.txt

$(COV_OUT)/%/stamp: $(TB_SOURCES) dv/tb/vn_tb_%_top.sv $(TB_RTL) $(TB_LIST)
	mkdir -p $(@D)
	verilator $(TB_VL_FLAGS) --coverage-line -Mdir $(@D) -f $(FLIST_$*) -f $(TB_LIST) \
	  dv/tb/vn_tb_$*_top.sv --top-module $(TB_TOP_$*) > $(@D)/build.log 2>&1 \
	  || (tail -30 $(@D)/build.log; exit 1)
	touch $@

define COV_TEST_RULES
.PHONY: cov-$(call tb_id,$(1))
cov-$(call tb_id,$(1)): $(COV_OUT)/$(call tb_field,$(1),2)/stamp
	dv/tb/run_test.sh $(COV_OUT)/run/$(call tb_id,$(1)) $(call tb_field,$(1),1) \
	  $(call tb_field,$(1),2) $(call tb_field,$(1),3) $(call tb_monitors,$(1)) -- \
	  $(COV_OUT)/$(call tb_field,$(1),2)/V$(TB_TOP_$(call tb_field,$(1),2)) $(TB_VL_RUN_FLAGS) \
	  +verilator+coverage+file+$(COV_OUT)/run/$(call tb_id,$(1)).dat
endef

$(foreach t,$(TB_TESTS_CI),$(eval $(call COV_TEST_RULES,$(t))))

.PHONY: coverage
coverage: $(COV_OUT)/mem/stamp $(COV_OUT)/stream/stamp
	rm -rf $(COV_OUT)/run
	mkdir -p $(COV_OUT)/run
	-$(MAKE) --no-print-directory -k $(addprefix cov-,$(TB_IDS_CI))
	dv/tb/summary.sh $(COV_OUT)/run $(TB_KNOWN) $(TB_IDS_CI)
	verilator_coverage --write-info $(COV_OUT)/rtl.info $(COV_OUT)/run/*.dat
	$(PYTHON) dv/tb/coverage.py --info $(COV_OUT)/rtl.info --exclude $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --known $(TB_KNOWN) --report $(COV_OUT)/report.txt
