# synthesis lint of each shipped build
ELAB_DIR = $(BUILD)/elab

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(ELAB_DIR)/$*
	gatesyn lint --top $(TOP_$*) --rules chip --no-latches --check-all \
	  --lists $(ELAB_DIR)/$*/ -f $(FLIST_$*) 2>&1 | tee $(ELAB_DIR)/$*/lint.log
include tools/pnr.mk
include tools/signoff.mk
