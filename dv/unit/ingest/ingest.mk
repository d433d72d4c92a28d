# ingest record-start unit testbench, included from dv/tb.mk

INGEST_DIR = $(BUILD)/unit/ingest

.PHONY: test-ingest

test-ingest:
	mkdir -p $(INGEST_DIR) $(SIM_CACHE)
	printf '%s\n' "-f rtl/vn_eq_mem.f" dv/unit/ingest/tb_ingest_start.sv > $(INGEST_DIR)/files.f
	$(call SIM_RUN,tb_ingest_start,$(INGEST_DIR)/files.f) +seed=$(SEED) > $(INGEST_DIR)/sim.log 2>&1 || \
	  { tail -20 $(INGEST_DIR)/sim.log; exit 1; }
	grep '^rounds' $(INGEST_DIR)/sim.log
	grep -q '^PASS tb_ingest_start' $(INGEST_DIR)/sim.log

test-units: test-ingest

# anti-alias filter unit testbench, vectors from the model
AAF_DIR   = $(BUILD)/unit/aaf
AAF_TESTS = sets short clear

.PHONY: test-aaf

$(AAF_DIR)/sets.stim: dv/unit/ingest/gen_aaf_tests.py dv/model/vn_aaf.py
	$(PYTHON) dv/unit/ingest/gen_aaf_tests.py $(AAF_DIR) $(SEED)

test-aaf: $(AAF_DIR)/sets.stim
	mkdir -p $(SIM_CACHE)
	printf '%s\n' "-f rtl/vn_eq_mem.f" dv/unit/ingest/tb_aaf.sv > $(AAF_DIR)/files.f
	@for t in $(AAF_TESTS); do \
	  $(call SIM_RUN,tb_aaf,$(AAF_DIR)/files.f) +stim=$(AAF_DIR)/$$t.stim +exp=$(AAF_DIR)/$$t.exp \
	    > $(AAF_DIR)/$$t.log 2>&1 || { tail -20 $(AAF_DIR)/$$t.log; exit 1; }; \
	  grep '^tb_aaf' $(AAF_DIR)/$$t.log || { echo "aaf_unit-$$t: no result line"; exit 1; }; \
	  grep -q '^PASS tb_aaf' $(AAF_DIR)/$$t.log || { grep -m 10 -i error $(AAF_DIR)/$$t.log; exit 1; }; \
	done

test-units: test-aaf
