# equivalence of one unit of a mutated copy of the tree with the same unit of this tree
#   make -f tools/equiv.mk equiv EQUIV_UNIT=vn_rdma EQUIV_MUTANT=DIR [EQUIV_MODE=reset|settled]
# The verdict file holds equivalent, different or undecided. Only equivalent counts as a proof.
BUILD ?= build
EQUIV_UNIT ?=
EQUIV_MUTANT ?=
EQUIV_MODE ?= reset
EQUIV_OUT ?= $(BUILD)/equiv/$(EQUIV_UNIT)
EQUIV_THREADS ?= 2
EQUIV_WALL ?= 1200
comma := ,
empty :=
space := $(empty) $(empty)

# the library set of synthesis, so the mutant is built as it would be for layout
EQUIV_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_LIBS = $(addprefix $(EQUIV_LIB_DIR)/asap7sc7p5t_, \
  SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib)
# The RAM wrappers and the other modules of the unit's own folder stay black boxes. The
# mutation lies in the unit's own file, so the boxes are the same on both sides and are compared
# at their pins, which keeps the proof of a large unit such as ingest within its budget.
EQUIV_FOLDER = $(dir $(wildcard rtl/*/$(EQUIV_UNIT).sv))
EQUIV_SIBLINGS = $(filter-out %_pkg $(EQUIV_UNIT),$(basename $(notdir $(wildcard $(EQUIV_FOLDER)*.sv))))
EQUIV_MACROS = $(basename $(notdir $(wildcard rtl/common/macros/*.sv)))
EQUIV_BOXES = $(addprefix --blackbox ,vn_ram_1rw vn_ram_1r1w $(EQUIV_MACROS) $(EQUIV_SIBLINGS)) \
  --boxes-by-parameters

# A RAM wrapper under test is built from registers, so the limit covers its default size.
EQUIV_MEM_BITS = 16384

# packages first, then every module
define equiv_files
{ echo "+incdir+$(1)/rtl/include"; \
  echo $(1)/rtl/pkg/vn_eq_pkg.sv; \
  ls $(1)/rtl/*/*_pkg.sv | grep -v /vn_eq_pkg.sv; \
  ls $(1)/rtl/*/*.sv | grep -v '_pkg.sv$$'; \
  ls $(1)/rtl/common/macros/*.sv; }
endef

.PHONY: equiv

# eqcheck wants its inputs one folder below the folder it runs in, and no links on the way
equiv:
	test -n "$(EQUIV_UNIT)" && test -d "$(EQUIV_MUTANT)/rtl"
	rm -rf $(EQUIV_OUT)
	mkdir -p $(EQUIV_OUT)/golden $(EQUIV_OUT)/mutant
	$(call equiv_files,$(abspath .)) > $(EQUIV_OUT)/golden/files.f
	$(call equiv_files,$(abspath $(EQUIV_MUTANT))) > $(EQUIV_OUT)/mutant/files.f
	gatesyn ref --top $(EQUIV_UNIT) -o $(EQUIV_OUT)/golden/ref.v $(EQUIV_BOXES) \
	  -f $(EQUIV_OUT)/golden/files.f > $(EQUIV_OUT)/golden/ref.log 2>&1
	gatesyn --top $(EQUIV_UNIT) $(addprefix --lib ,$(EQUIV_LIBS)) --threads $(EQUIV_THREADS) \
	  --same-polarity --mem-max-bits $(EQUIV_MEM_BITS) $(EQUIV_BOXES) \
	  --stages $(EQUIV_OUT)/mutant/stages -o $(EQUIV_OUT)/mutant/net.v \
	  -f $(EQUIV_OUT)/mutant/files.f > $(EQUIV_OUT)/mutant/synth.log 2>&1
	{ echo "input_paths:"; \
	  echo "  - ['golden/ref.v', 'golden/ref.v.boxes']"; \
	  echo "  - ['mutant/net.v', 'golden/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQUIV_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQUIV_UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(patsubst %,'%',$(EQUIV_LIBS))))]"; \
	  echo "clock: ['clk_i']"; \
	  echo "mode: $(EQUIV_MODE)"; \
	  $(if $(filter reset,$(EQUIV_MODE)),echo "reset: {rst_ni: 0}"; echo "reset_cycles: 2";) \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "report_json: report.json"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; } > $(EQUIV_OUT)/job.yaml
	cd $(EQUIV_OUT) && status=0 && eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$$?; \
	case $$status in 0) echo equivalent ;; 1) echo different ;; *) echo undecided ;; esac > verdict; \
	cat verdict; exit $$status
