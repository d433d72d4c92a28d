BUILD ?= build
FORMAL_BUILD ?= $(BUILD)/formal
SBY ?= sby

# proof file and task
FORMAL_RUNS := \
	vn_seq:prove vn_seq:cover \
	vn_rs_buffer:prove vn_rs_buffer:cover \
	vn_fifo_sp:prove4 vn_fifo_sp:prove6 vn_fifo_sp:cover \
	vn_rdma:prove vn_rdma:cover vn_rdma:stop vn_rdma:ar_end \
	vn_desc_queue:prove vn_desc_queue:cover \
	vn_axil_slave:prove vn_axil_slave:cover \
	vn_outq:prove vn_outq:cover \
	vn_wdma:prove vn_wdma:cover

.PHONY: formal formal-proofs formal-sim

# proofs run in parallel and the tasks of one proof in turn, because the tasks of one proof
# file share its status database; only a PASS status file counts, so a failure, an error, an
# undecided induction or a missing status fails the target
FORMAL_PROOFS := $(sort $(foreach run,$(FORMAL_RUNS),$(firstword $(subst :, ,$(run)))))

formal:
	@failed=0; \
	$(MAKE) --no-print-directory formal-proofs || failed=1; \
	$(MAKE) --no-print-directory formal-sim || failed=1; \
	exit $$failed

formal-proofs:
	@mkdir -p $(FORMAL_BUILD)
	@for proof in $(FORMAL_PROOFS); do \
	  ( for run in $(FORMAL_RUNS); do \
	      [ "$${run%%:*}" = "$$proof" ] || continue; task=$${run#*:}; \
	      rm -rf $(FORMAL_BUILD)/$${proof}_$$task; \
	      $(SBY) -f dv/formal/$$proof.sby --prefix $(FORMAL_BUILD)/$$proof $$task \
	        > $(FORMAL_BUILD)/$${proof}_$$task.log 2>&1 || true; \
	    done ) & \
	done; \
	wait
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run#*:}; file=dv/formal/$$proof.sby; \
	  dir=$(FORMAL_BUILD)/$${proof}_$$task; \
	  mode=$$(awk -v t="$$task:" '$$1 == t && $$2 == "mode" {print $$3}' $$file); \
	  depth=$$(awk -v t="$$task:" '$$1 == t && $$2 == "depth" {print $$3}' $$file); \
	  engine=$$(awk -v t="$$task:" '$$1 == t && ($$2 == "smtbmc" || $$2 == "abc") {print $$2}' $$file); \
	  case "$$mode:$$engine" in \
	    prove:abc) kind="unbounded (pdr)";; \
	    prove:*) kind="k-induction, k = $$depth";; \
	    bmc:*) kind="bounded, depth $$depth";; \
	    *) kind="cover, depth $$depth";; \
	  esac; \
	  result=NONE; \
	  for status in PASS FAIL ERROR UNKNOWN TIMEOUT; do \
	    if [ -e $$dir/$$status ]; then result=$$status; fi; \
	  done; \
	  printf '%-14s %-8s %-26s %s\n' $$proof $$task "$$kind" $$result; \
	  if [ $$result != PASS ]; then \
	    failed=1; \
	    grep -h -E 'failed assertion|unreached cover' $$dir.log | sed 's/^.*summary: */    /' || true; \
	  fi; \
	done; \
	exit $$failed

# every wrapper also runs in the simulator under a random testbench that keeps to the proof's
# assumptions. A run passes only with exit status 0 and its PASS line, which the testbench
# prints only when every cover point of the wrapper was reached.
FORMAL_SIMS := vn_seq vn_rs_buffer vn_fifo_sp vn_rdma vn_desc_queue vn_axil_slave vn_outq vn_wdma
FORMAL_SIM_SHARED := dv/formal/sim/vn_formal_sim_pkg.sv dv/formal/sim/vn_formal_sim_harness.sv

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim $(SIM_CACHE)
	@failed=0; \
	for bench in $(FORMAL_SIMS); do \
	  list=$(FORMAL_BUILD)/sim/$$bench.f; log=$(FORMAL_BUILD)/sim/$$bench.log; \
	  printf '%s\n' "-f rtl/vn_eq_mem.f" $(FORMAL_SIM_SHARED) dv/formal/$${bench}_formal.sv \
	    dv/formal/sim/$${bench}_formal_tb.sv > $$list; \
	  result=PASS; \
	  $(call SIM_RUN,$${bench}_formal_tb,$$list) +seed=$(SEED) > $$log 2>&1 || result=FAIL; \
	  grep -q "^PASS $${bench}_formal_tb" $$log || result=FAIL; \
	  summary=$$(grep -h '^clocks' $$log || echo 'no summary'); \
	  printf '%-14s %-8s %-36s %s\n' $$bench sim "$$summary" $$result; \
	  if [ $$result != PASS ]; then \
	    failed=1; \
	    grep -h -E '^ERROR|error|fatal' $$log | sort | uniq -c | head -5 || true; \
	  fi; \
	done; \
	exit $$failed
