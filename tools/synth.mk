# synthesis of each unit and of the full-size builds at the ASAP7 slow corner
BUILD ?= build
PYTHON ?= python3
SYNTH_DIR = $(BUILD)/syn
SYNTH_SDC = syn/vn_eq.sdc
SYNTH_RULES = syn/vn_eq_synth.sdc
SYNTH_THREADS ?= 4

SYNTH_UNITS = vn_ctrl vn_ingest vn_resampler vn_mimo vn_butterfly vn_adapt vn_foe vn_bps \
  vn_decide vn_stats vn_outq vn_rdma vn_wdma vn_sin vn_sout
SYNTH_TOPS = vn_eq_core vn_eq_mem_top vn_eq_stream_top

# slow corner, regular threshold voltage, the platform's own dont-use list
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The RAM wrappers tile their arrays with these macros, which synthesis takes as Liberty
# cells. Their simulation models under rtl/common/macros stay out of the file list.
SYNTH_MACROS = fakeram7_64x28 fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# Each run reads the packages, its own top file and the RTL folders as libraries, so a
# file list that lags behind a new submodule does not hold up timing.
SYNTH_PKGS = rtl/pkg/vn_eq_pkg.sv $(filter-out rtl/pkg/vn_eq_pkg.sv,$(wildcard rtl/*/*_pkg.sv))
SYNTH_LIB_DIRS = $(filter-out rtl/pkg/ rtl/include/,$(sort $(dir $(wildcard rtl/*/*.sv))))
SYNTH_DEPS = $(wildcard rtl/*.f rtl/*/*.sv rtl/include/*.svh) $(SYNTH_SDC) $(SYNTH_RULES) tools/synth.tcl \
  tools/synth.mk

SYNTH_ARGS = -sdc $(SYNTH_SDC) -sdc $(SYNTH_RULES) -reset rst_ni -threads $(SYNTH_THREADS) \
  $(addprefix -lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)')

# Above about 4 million cells the synthesis note leaves the slack of paths across the borders
# of modules built apart unknown, so each full-size netlist is also timed as a whole.
SYNTH_WHOLE_ARGS = -sdc $(SYNTH_SDC) $(addprefix -lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))

.PHONY: synth synth-runs synth-clean

# The summary is printed even when a run fails, which leaves no log for it.
synth:
	status=0; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory synth-runs || status=1; \
	$(PYTHON) tools/synth_summary.py --out $(SYNTH_DIR)/summary.txt $(SYNTH_DIR) \
	  $(SYNTH_UNITS) $(SYNTH_TOPS) || status=1; \
	exit $$status

synth-runs: $(foreach name,$(SYNTH_UNITS) $(SYNTH_TOPS),$(SYNTH_DIR)/$(name)/synth.log) \
  $(foreach name,$(SYNTH_TOPS),$(SYNTH_DIR)/$(name)/whole.log)

$(foreach name,$(SYNTH_UNITS) $(SYNTH_TOPS),$(SYNTH_DIR)/$(name)/files.f): $(SYNTH_DEPS)
	mkdir -p $(@D)
	{ echo "+incdir+rtl/include"; \
	  printf '%s\n' $(SYNTH_PKGS); \
	  printf -- '-y %s\n' $(SYNTH_LIB_DIRS:/=); \
	  ls rtl/*/$(notdir $(@D)).sv; } > $@.part
	mv $@.part $@

$(SYNTH_DIR)/%/synth.log: $(SYNTH_DIR)/%/files.f
	rm -f $@
	gatesyn tools/synth.tcl -top $* -f $< -out $(@D) $(SYNTH_ARGS) > $@.part 2>&1
	mv $@.part $@

$(SYNTH_DIR)/%/whole.log: $(SYNTH_DIR)/%/synth.log tools/synth_whole.tcl
	rm -f $@
	gatesyn tools/synth_whole.tcl -top $* -netlist $(@D)/$*.v $(SYNTH_WHOLE_ARGS) > $@.part 2>&1
	mv $@.part $@

# A build takes about 10 GB, so the three and their timing as a whole run one after another
# even under make -j.
$(SYNTH_DIR)/vn_eq_mem_top/synth.log: | $(SYNTH_DIR)/vn_eq_core/synth.log
$(SYNTH_DIR)/vn_eq_stream_top/synth.log: | $(SYNTH_DIR)/vn_eq_mem_top/synth.log
$(SYNTH_DIR)/vn_eq_core/whole.log: | $(SYNTH_DIR)/vn_eq_stream_top/synth.log
$(SYNTH_DIR)/vn_eq_mem_top/whole.log: | $(SYNTH_DIR)/vn_eq_core/whole.log
$(SYNTH_DIR)/vn_eq_stream_top/whole.log: | $(SYNTH_DIR)/vn_eq_mem_top/whole.log

synth-clean:
	rm -rf $(SYNTH_DIR)
