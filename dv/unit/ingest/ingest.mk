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
