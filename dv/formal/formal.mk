BUILD ?= build
FORMAL_BUILD ?= $(BUILD)/formal
SBY ?= sby

# proof file and task
FORMAL_RUNS := \
	vn_seq:prove vn_seq:cover \
	vn_rs_buffer:prove vn_rs_buffer:cover \
	vn_fifo_sp:prove4 vn_fifo_sp:prove6 vn_fifo_sp:cover \
	vn_rdma:prove vn_rdma:cover vn_rdma:stop vn_rdma:ar_end

.PHONY: formal

# proofs run in parallel and the tasks of one proof in turn, because the tasks of one proof
# file share its status database; only a PASS status file counts, so a failure, an error, an
# undecided induction or a missing status fails the target
FORMAL_PROOFS := $(sort $(foreach run,$(FORMAL_RUNS),$(firstword $(subst :, ,$(run)))))

formal:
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
