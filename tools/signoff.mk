# sign-off around layout: routed netlists against the RTL, and gate-level runs of both builds and
# of routed units
SIGNOFF_DIR = $(BUILD)/signoff
PNR_EQUIV_DIR = $(SIGNOFF_DIR)/equiv
PNR_EQUIV_THREADS ?= 2
PNR_EQUIV_WALL ?= 3600
# A unit is claimed equal from reset. Without the reset eqcheck found no relation between the
# registers of vn_adapt_err within 1,028 s, because the netlist may power up in a state that the
# RTL lacks. Set PNR_EQUIV_RESET empty for the stronger claim from any power-up.
PNR_EQUIV_RESET ?= rst_ni: 0
PNR_EQUIV_RESET_CYCLES ?= 2
# Under golden_x: free the netlist has to agree with every value of an x of the reference, under
# dont_care with one of them. vn_ted_pull reads its sub-block store past the last of its 12
# entries when a record starts during the turn passes, and that x reaches phase_o, so its claim
# holds under dont_care alone. Under free no answer came within the budget.
PNR_EQUIV_GOLDEN_X ?= free
PNR_EQUIV_GOLDEN_X_vn_ted_pull ?= dont_care
GATE_DIR = $(SIGNOFF_DIR)/gate
GATE_SYNTH_THREADS ?= 3
GATE_TEST = short_records
GATE_CASE = tb_short_records
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)
GATE_UNIT_DIR = $(GATE_DIR)/unit
# GATE_UNIT_NETLIST takes another netlist of the unit than its routed one, and GATE_UNIT_BOXED
# the netlist with the black boxes of that layout
GATE_UNIT_NETLIST ?=
GATE_UNIT_BOXED ?=
GATE_UNIT_TB_vn_ted_pull = dv/unit/resampler/tb_ted.sv
GATE_UNIT_CASES_vn_ted_pull = dv/unit/resampler/gen_ted.py --seed $(SEED)
GATE_UNIT_TB_vn_resampler = dv/unit/resampler/tb_resampler.sv
GATE_UNIT_CASES_vn_resampler = dv/unit/resampler/gen_cases.py --seed $(SEED) --random 24
signoff_comma := ,
signoff_space := $(subst ,, )

pnr_final = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
gate_unit_netlist = $(or $(GATE_UNIT_NETLIST),$(call pnr_final,$(1)))
gate_unit_top = $(basename $(notdir $(GATE_UNIT_TB_$(1))))
gate_unit_boxed = $(or $(GATE_UNIT_BOXED),$(PNR_DIR)/$(1)/synth/boxed.v)
gate_unit_box_netlists = $(strip $(foreach box,$(call pnr_boxes,$(1)),$(if $(wildcard $(call pnr_final,$(box))),$(box))))
pnr_golden_x = $(or $(PNR_EQUIV_GOLDEN_X_$(1)),$(PNR_EQUIV_GOLDEN_X))
signoff_quoted = [$(subst $(signoff_space),$(signoff_comma)$(signoff_space),$(strip $(patsubst %,'%',$(1))))]

.PHONY: pnr-equiv gate $(addprefix pnr-equiv-,$(PNR_UNITS))

# The units run one after another so that each proof keeps its threads. A unit without a routed
# netlist is listed as not run and fails the target.
pnr-equiv:
	test -n "$(strip $(PNR_UNITS))"
	mkdir -p $(PNR_EQUIV_DIR)
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory pnr-equiv-$$unit || status=1; \
	done; \
	for unit in $(PNR_UNITS); do \
	  printf '%-14s %s\n' $$unit "$$(cat $(PNR_EQUIV_DIR)/$$unit/verdict 2> /dev/null || echo 'no verdict')"; \
	done | tee $(PNR_EQUIV_DIR)/summary.txt; \
	exit $$status

# The reference is the unit's RTL with the RAM macros as black boxes, which the macros' Liberty
# files then define, so the proof compares them at their pins. The stages of the layout's own
# synthesis go along as hints, which eqcheck uses to pair registers and does not trust.
# eqcheck wants its inputs one folder below the folder it runs in, and no links on the way.
#
# A unit laid out with black boxes has ports in place of them, named after nets of its synthesis,
# which the reference cannot share. Both sides therefore get one port for each box pin instead:
# the reference in place of its box instances, and the routed netlist in place of the ports that
# the layout's netlist with the boxes shows to stand for these pins. The two port lists must match.
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	rm -rf $(PNR_EQUIV_DIR)/$*
	mkdir -p $(PNR_EQUIV_DIR)/$*/in
	if ! test -s $(call pnr_final,$*); then \
	  echo "not run: no routed netlist $(call pnr_final,$*)" | tee $(PNR_EQUIV_DIR)/$*/verdict; \
	  exit 1; \
	fi
	$(if $(call pnr_boxes,$*), \
	  if ! test -s $(PNR_DIR)/$*/synth/boxed.v; then \
	    echo "not run: no netlist with the black boxes $(PNR_DIR)/$*/synth/boxed.v" | tee $(PNR_EQUIV_DIR)/$*/verdict; \
	    exit 1; \
	  fi)
	cp $(call pnr_final,$*) $(PNR_EQUIV_DIR)/$*/in/$(if $(call pnr_boxes,$*),routed.v,net.v)
	$(if $(call pnr_boxes,$*),cp $(PNR_DIR)/$*/synth/boxed.v $(PNR_EQUIV_DIR)/$*/in/net_boxed.v)
	if test -d $(PNR_DIR)/$*/synth/stages; then cp -r $(PNR_DIR)/$*/synth/stages $(PNR_EQUIV_DIR)/$*/in/stages; fi
	{ echo "+incdir+$(abspath rtl/include)"; \
	  echo $(abspath rtl/pkg/vn_eq_pkg.sv); \
	  ls $(abspath rtl)/*/*_pkg.sv | grep -v /vn_eq_pkg.sv; \
	  ls $(abspath rtl)/*/*.sv | grep -v '_pkg.sv$$'; \
	  ls $(abspath rtl/common/macros)/*.sv; } > $(PNR_EQUIV_DIR)/$*/in/files.f
	gatesyn ref --top $* -o $(PNR_EQUIV_DIR)/$*/in/$(if $(call pnr_boxes,$*),ref_boxed.v,ref.v) \
	  $(addprefix --blackbox ,$(SYNTH_MACROS) $(call pnr_boxes,$*)) $(if $(call pnr_boxes,$*),--boxes-by-parameters) \
	  --findings $(PNR_EQUIV_DIR)/$*/in/findings.txt -f $(PNR_EQUIV_DIR)/$*/in/files.f \
	  > $(PNR_EQUIV_DIR)/$*/in/ref.log 2>&1 \
	  || { echo "not run: the reference was not written" | tee $(PNR_EQUIV_DIR)/$*/verdict; exit 1; }
	$(if $(filter dont_care,$(call pnr_golden_x,$*)), \
	  grep '^x ' $(PNR_EQUIV_DIR)/$*/in/findings.txt | sed 's/^x /x taken as any value: /' || true)
	$(if $(call pnr_boxes,$*), \
	  cd $(PNR_EQUIV_DIR)/$*/in && \
	  { $(PYTHON) $(abspath syn/layout/box_ports.py) --pins ref_boxed.v.boxes ref_boxed.v ref.v $(call pnr_boxes,$*) \
	    > pins.log 2>&1 \
	    || { echo "not run: the reference got no ports for the box pins (in/pins.log)" | tee ../verdict; exit 1; }; } && \
	  { $(PYTHON) $(abspath syn/layout/box_ports.py) --pins ref_boxed.v.boxes --boxed net_boxed.v \
	      routed.v net.v $(call pnr_boxes,$*) >> pins.log 2>&1 \
	    || { echo "not run: the routed ports do not follow the netlist with the black boxes (in/pins.log)" \
	      | tee ../verdict; exit 1; }; } && \
	  { diff ref.v.ports net.v.ports > ports.diff \
	    || { echo "failed: the reference and the routed netlist differ in their ports (in/ports.diff)" \
	      | tee ../verdict; exit 1; }; })
	{ echo "input_paths: ['in/ref.v', 'in/net.v']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: $(call signoff_quoted,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))"; \
	  echo "clock: ['clk_i']"; \
	  echo "mode: replace"; \
	  $(if $(PNR_EQUIV_RESET),echo "reset: {$(PNR_EQUIV_RESET)}"; echo "reset_cycles: $(PNR_EQUIV_RESET_CYCLES)";) \
	  echo "golden_x: $(call pnr_golden_x,$*)"; \
	  echo "coarse_cells: true"; \
	  if test -d $(PNR_EQUIV_DIR)/$*/in/stages; then echo "hints: ['in/stages']"; fi; \
	  echo "report_json: report.json"; \
	  echo "threads: $(PNR_EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQUIV_WALL)"; } > $(PNR_EQUIV_DIR)/$*/job.yaml
	cd $(PNR_EQUIV_DIR)/$* && start=$$(date +%s) && status=0 && \
	eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	case $$status in \
	  0) word=equivalent ;; \
	  1) word=different ;; \
	  2) word=undecided ;; \
	  3) word="refused: the routed netlist" ;; \
	  4) word="refused: the job, a library or the reference" ;; \
	  *) word="not run: eqcheck exit $$status" ;; \
	esac; \
	echo "$$word in $$seconds s" | tee verdict; \
	grep -m 1 'Verdict:' eqcheck.log | sed 's/.*Verdict: /  /' | cut -c1-400; \
	exit $$status

# gate-level runs, one build after the other because each synthesis takes about 10 GB
gate:
	status=0; \
	for build in $(BUILDS); do \
	  for step in test xstart; do \
	    $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory gate-$$step-$$build || status=1; \
	  done; \
	done; \
	for build in $(BUILDS); do \
	  for step in test xstart; do \
	    printf '%-8s %-7s %s\n' $$build $$step "$$(cat $(GATE_DIR)/$$build/$$step/verdict 2> /dev/null || echo 'no verdict')"; \
	  done; \
	done | tee $(GATE_DIR)/summary.txt; \
	exit $$status

# The netlist of make synth. The core is not synthesized for this, because only the two builds
# are simulated.
gate-netlist-%:
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory SYNTH_THREADS=$(GATE_SYNTH_THREADS) \
	  -o $(SYNTH_DIR)/vn_eq_core/synth.log $(SYNTH_DIR)/$(TOP_$*)/synth.log
	test -s $(SYNTH_DIR)/$(TOP_$*)/$(TOP_$*).v

# The cells' specify blocks are left out, because the netlist is checked for function alone.
# The netlist reads the RTL packages for the testbench's types, and no RTL module.
gate-list-%: gate-netlist-%
	mkdir -p $(GATE_DIR)/$*
	{ echo "+incdir+rtl/include"; \
	  printf '%s\n' $(SYNTH_PKGS); \
	  printf -- '-v %s\n' $(GATE_CELLS); \
	  ls rtl/common/macros/*.sv; \
	  echo $(SYNTH_DIR)/$(TOP_$*)/$(TOP_$*).v; \
	  echo "-f $(TB_LIST)"; } > $(GATE_DIR)/$*/files.f
	test -n "$(strip $(GATE_CELLS))"

# The bound monitors reach into RTL modules that the netlist no longer has, so the gate-level
# copy of the testbench top drops their include line and the test runs with monitors none.
# The outputs are compared with the model on their own as well, so the verdict tells a fault of
# the netlist from a failed check that needed a bound monitor.
gate-test-%: gate-list-%
	rm -rf $(GATE_DIR)/$*/test
	mkdir -p $(GATE_DIR)/$*/cache
	test $$(grep -c '^ *`include "vn_tb_binds.svh"' dv/tb/vn_tb_$*_top.sv) -eq 1
	sed '/^ *`include "vn_tb_binds.svh"/d' dv/tb/vn_tb_$*_top.sv > $(GATE_DIR)/$*/vn_tb_$*_top.sv
	{ cat $(GATE_DIR)/$*/files.f; echo $(GATE_DIR)/$*/vn_tb_$*_top.sv; } > $(GATE_DIR)/$*/test.f
	start=$$(date +%s); status=0; \
	dv/tb/run_test.sh $(GATE_DIR)/$*/test $(GATE_TEST) $* $(GATE_CASE) none -- \
	  poppy sim --timescale 1ns/1ps -nospecify --cache $(GATE_DIR)/$*/cache --top $(TB_TOP_$*) \
	  -f $(GATE_DIR)/$*/test.f --seed $(SEED) || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	model="not run"; \
	if test -s $(GATE_DIR)/$*/test/result_0_status.txt; then \
	  $(PYTHON) dv/model/vn_case.py check --case dv/tests/cases/$(GATE_CASE).json \
	    --dir $(GATE_DIR)/$*/test --build $* > $(GATE_DIR)/$*/test/model.log 2>&1 \
	    && model=pass || model=FAIL; \
	fi; \
	echo "$$(cat $(GATE_DIR)/$*/test/result 2> /dev/null || echo FAIL) $(GATE_TEST) in $$seconds s, model comparison $$model" \
	  | tee $(GATE_DIR)/$*/test/verdict; \
	exit $$status

# started from x: no random initial state, and no --x-initial
gate-xstart-%: gate-list-%
	rm -rf $(GATE_DIR)/$*/xstart
	mkdir -p $(GATE_DIR)/$*/cache
	{ cat $(GATE_DIR)/$*/files.f; echo dv/gate/vn_gate_pkg.sv; echo dv/gate/vn_gate_xstart_host.sv; \
	  echo dv/gate/vn_gate_xstart_$*.sv; } \
	  > $(GATE_DIR)/$*/xstart.f
	start=$$(date +%s); status=0; \
	dv/tb/run_test.sh $(GATE_DIR)/$*/xstart xstart $* none none -- \
	  poppy sim --timescale 1ns/1ps -nospecify --cache $(GATE_DIR)/$*/cache --top vn_gate_xstart_$* \
	  -f $(GATE_DIR)/$*/xstart.f --seed $(SEED) || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$(cat $(GATE_DIR)/$*/xstart/result 2> /dev/null || echo FAIL) xstart in $$seconds s" \
	  | tee $(GATE_DIR)/$*/xstart/verdict; \
	exit $$status

# A routed unit netlist inside the unit's own testbench, in place of the unit's RTL, with the
# expected values that the model writes for the RTL run. Every other module comes from the RTL,
# from which the files of the modules taken from netlists are left out, so a netlist without its
# module cannot pass on the RTL. The platform's empty cells stand in for physical cells that a
# netlist may keep. The clock tree runs without delays, which Poppy settles before any register
# samples (checked on a chain of 12 buffers, where Icarus let the register take the new value).
#
# A unit laid out with black boxes gets them back around its routed netlist. box_ports.py gives
# the netlist one port for each box pin, as for its proof, and writes the unit with the boxes on
# these ports. A box is taken from its own routed netlist where that exists, else from the RTL
# with the parameters that the reference's box definitions give.
gate-unit-%:
	test -n "$(GATE_UNIT_TB_$*)"
	test -n "$(strip $(GATE_CELLS))"
	rm -rf $(GATE_UNIT_DIR)/$*
	mkdir -p $(GATE_UNIT_DIR)/$* $(GATE_UNIT_DIR)/cache
	for netlist in $(call gate_unit_netlist,$*) $(foreach box,$(call gate_unit_box_netlists,$*),$(call pnr_final,$(box))); do \
	  if ! test -s $$netlist; then \
	    echo "not run: no routed netlist $$netlist" | tee $(GATE_UNIT_DIR)/$*/verdict; exit 1; \
	  fi; \
	done
	if ! grep -q '^module $* *(' $(call gate_unit_netlist,$*); then \
	  echo "not run: no module $* in $(call gate_unit_netlist,$*)" | tee $(GATE_UNIT_DIR)/$*/verdict; exit 1; \
	fi
	$(if $(call pnr_boxes,$*), \
	  if ! test -s $(call gate_unit_boxed,$*); then \
	    echo "not run: no netlist with the black boxes $(call gate_unit_boxed,$*)" | tee $(GATE_UNIT_DIR)/$*/verdict; \
	    exit 1; \
	  fi; \
	  { echo "+incdir+rtl/include"; \
	    printf '%s\n' $(SYNTH_PKGS); \
	    ls rtl/*/*.sv | grep -v '_pkg\.sv$$'; } > $(GATE_UNIT_DIR)/$*/ref.f; \
	  gatesyn ref --top $* -o $(GATE_UNIT_DIR)/$*/ref_boxed.v \
	    $(addprefix --blackbox ,$(SYNTH_MACROS) $(call pnr_boxes,$*)) --boxes-by-parameters \
	    -f $(GATE_UNIT_DIR)/$*/ref.f > $(GATE_UNIT_DIR)/$*/ref.log 2>&1 \
	    || { echo "not run: no box definitions (ref.log)" | tee $(GATE_UNIT_DIR)/$*/verdict; exit 1; }; \
	  $(PYTHON) syn/layout/box_ports.py --pins $(GATE_UNIT_DIR)/$*/ref_boxed.v.boxes \
	    --boxed $(call gate_unit_boxed,$*) --wrap $(GATE_UNIT_DIR)/$*/boxes.v \
	    $(addprefix --netlist-box ,$(call gate_unit_box_netlists,$*)) \
	    $(call gate_unit_netlist,$*) $(GATE_UNIT_DIR)/$*/routed.v $(call pnr_boxes,$*) \
	    > $(GATE_UNIT_DIR)/$*/boxes.log 2>&1 \
	    || { echo "not run: the boxes were not put back (boxes.log)" | tee $(GATE_UNIT_DIR)/$*/verdict; exit 1; })
	{ echo "+incdir+rtl/include"; \
	  printf '%s\n' $(SYNTH_PKGS); \
	  printf -- '-v %s\n' $(GATE_CELLS) $(GATE_CELL_DIR)/empty.v; \
	  ls rtl/*/*.sv | grep -v -e '_pkg\.sv$$' $(foreach module,$* $(call gate_unit_box_netlists,$*),-e '/$(module)\.sv$$'); \
	  ls rtl/common/macros/*.sv; \
	  $(if $(call pnr_boxes,$*), \
	    echo $(GATE_UNIT_DIR)/$*/routed.v; \
	    echo $(GATE_UNIT_DIR)/$*/boxes.v; \
	    $(foreach box,$(call gate_unit_box_netlists,$*),echo $(call pnr_final,$(box));), \
	    echo $(call gate_unit_netlist,$*);) \
	  echo $(GATE_UNIT_TB_$*); } > $(GATE_UNIT_DIR)/$*/files.f
	$(PYTHON) $(GATE_UNIT_CASES_$*) $(GATE_UNIT_DIR)/$*/cases.txt > $(GATE_UNIT_DIR)/$*/cases.log 2>&1 \
	  || { echo "not run: the model wrote no cases" | tee $(GATE_UNIT_DIR)/$*/verdict; exit 1; }
	start=$$(date +%s); status=0; \
	poppy sim --timescale 1ns/1ps -nospecify --cache $(GATE_UNIT_DIR)/cache --top $(call gate_unit_top,$*) \
	  -f $(GATE_UNIT_DIR)/$*/files.f +cases=$(GATE_UNIT_DIR)/$*/cases.txt --seed $(SEED) \
	  > $(GATE_UNIT_DIR)/$*/sim.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	errors=$$(grep -c '^error:' $(GATE_UNIT_DIR)/$*/sim.log || true); \
	summary=$$(grep -m 1 -E '^[a-z]+: [0-9]+ records, [0-9]+ checks$$' $(GATE_UNIT_DIR)/$*/sim.log || echo 'no summary'); \
	if test $$status -eq 0 && test $$errors -eq 0 && grep -qx '1 passed, 0 failed' $(GATE_UNIT_DIR)/$*/sim.log; then \
	  word=PASS; \
	else \
	  word="FAIL (exit $$status, $$errors error lines)"; status=1; \
	fi; \
	echo "$$word $(call gate_unit_top,$*) on $(call gate_unit_netlist,$*)$(if $(call pnr_boxes,$*), with \
	  $(or $(call gate_unit_box_netlists,$*),no box) from netlists) in $$seconds s, $$summary" \
	  | tee $(GATE_UNIT_DIR)/$*/verdict; \
	exit $$status
