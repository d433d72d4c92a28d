# layout of each unit: gatesyn netlist, then the stock flow on laypnr
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/layout/config.mk
PNR_UNIT_LIST = syn/layout/units.txt
PNR_UNITS = $(shell sed -e 's/#.*//' $(PNR_UNIT_LIST) | awk 'NF { print $$1 }')
pnr_boxes = $(shell sed -e 's/#.*//' $(PNR_UNIT_LIST) | awk '$$1 == "$(1)" { $$1 = ""; print }')
PNR_CORES ?= 2
PNR_SYNTH_THREADS ?= 2
PNR_EXE = $(shell command -v laypnr)

PNR_DEPS = $(wildcard rtl/*/*.sv rtl/include/*.svh) syn/vn_eq.sdc
PNR_FLOW_DEPS = $(PNR_CONFIG) syn/vn_eq.sdc $(wildcard syn/layout/*.tcl) tools/pnr_align.tcl

# The same libraries and cells as make synth, with registers kept at their own polarity so
# that the routed netlist can be proved against the RTL.
PNR_SYNTH_ARGS = --sdc syn/vn_eq.sdc --reset rst_ni --same-polarity --threads $(PNR_SYNTH_THREADS) \
  $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)')

# Port delays stand on the virtual clock clk_port. The stock scripts do not act on the flow
# variable PNR_ALIGN_VIRTUAL_CLOCKS, so a hook after the floorplan has laypnr keep that clock's
# latency equal to the arrival of clk at the registers.
PNR_FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  POST_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl)

.PHONY: pnr pnr-runs pnr-summary pnr-clean
.PRECIOUS: $(PNR_DIR)/%/synth/files.f $(PNR_DIR)/%/synth/netlist.v $(PNR_DIR)/%/flow.log

# The summary is printed even when a run fails.
pnr:
	status=0; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory pnr-runs || status=1; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory pnr-summary || status=1; \
	exit $$status

pnr-runs: $(foreach name,$(PNR_UNITS),$(PNR_DIR)/$(name)/flow.log)

# The summary also fails when a module of a build lies in no unit of the list.
pnr-summary: $(foreach build,$(BUILDS),$(PNR_DIR)/modules-$(build).txt)
	$(PYTHON) syn/layout/pnr_report.py --out $(PNR_DIR)/summary.txt --unit-list $(PNR_UNIT_LIST) \
	  $(foreach build,$(BUILDS),--build $(TOP_$(build))=$(PNR_DIR)/modules-$(build).txt) $(PNR_DIR) $(PNR_UNITS)

# source files of every module that a build elaborates, without packages and macro models
$(PNR_DIR)/modules-%.txt: $(PNR_DEPS) $(wildcard rtl/*.f)
	mkdir -p $(@D)
	slang --top $(TOP_$*) -f $(FLIST_$*) -q --depfile-trim --Mmodule $@.deps
	tr ' ' '\n' < $@.deps | grep '\.sv$$' | grep -v -e '_pkg\.sv$$' -e '/macros/' > $@.part
	rm $@.deps
	mv $@.part $@

pnr-%: $(PNR_DIR)/%/flow.log
	$(PYTHON) syn/layout/pnr_report.py $(PNR_DIR) $*

$(PNR_DIR)/%/synth/files.f: $(PNR_DEPS)
	mkdir -p $(@D)
	{ echo "+incdir+rtl/include"; \
	  printf '%s\n' $(SYNTH_PKGS); \
	  printf -- '-y %s\n' $(SYNTH_LIB_DIRS:/=); \
	  ls rtl/*/$*.sv; } > $@.part
	mv $@.part $@

# A unit with black boxes is synthesized with them, and their pins then become ports of the unit.
$(PNR_DIR)/%/synth/netlist.v: $(PNR_DIR)/%/synth/files.f
	rm -rf $@ $(@D)/boxed.v $(@D)/stages
	gatesyn --top $* $(PNR_SYNTH_ARGS) \
	  $(if $(call pnr_boxes,$*),--boxes-by-parameters $(addprefix --blackbox ,$(call pnr_boxes,$*))) \
	  --stages $(@D)/stages -o $(@D)/boxed.v -f $< > $(@D)/synth.log 2>&1
	$(if $(call pnr_boxes,$*), \
	  $(PYTHON) syn/layout/box_ports.py $(@D)/boxed.v $@.part $(call pnr_boxes,$*), \
	  mv $(@D)/boxed.v $@.part)
	mv $@.part $@

# Each run starts from empty folders, because the flow would otherwise copy the netlist again
# and redo every step anyway. The flow's make gets none of our flags: under -k or -j it stops
# at the result files that its steps write on the side.
$(PNR_DIR)/%/flow.log: $(PNR_DIR)/%/synth/netlist.v $(PNR_FLOW_DEPS)
	rm -rf $(addprefix $(PNR_DIR)/$*/,results logs reports objects) $@
	unset MAKEFLAGS MFLAGS MAKEOVERRIDES MAKELEVEL; \
	status=0; \
	$(MAKE) --no-print-directory $(PNR_FLOW_ARGS) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  LAYOUT_UNIT=$* LAYOUT_NETLIST=$(abspath $<) finish > $@.part 2>&1 || status=$$?; \
	rm -f $(PNR_STAGE_FILES); \
	test $$status -eq 0
	mv $@.part $@

# The stage databases of a unit of a million cells take about 20 GB, and those of all units
# together more than a machine's disk may hold, so each run deletes them when the flow ends,
# passed or failed. The final database, netlist, DEF, GDS and parasitics stay, with the reports
# and logs that the summary reads.
PNR_STAGE_FILES = $(addprefix $(abspath $(PNR_DIR)/$*)/results/asap7/$*/base/, \
  [1-5]_*.odb 6_1_*.odb 6_1_merged.gds route.guide)

pnr-clean:
	rm -rf $(PNR_DIR)
