# Formal proofs, included by the top Makefile. Every proof runs in parallel and the target fails
# on any failed, undecided, timed-out or missing result.

FORMAL_OUT ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= $(shell nproc)

# Name, job file and task of each proof
FORMAL_FILL_BUFS := 0 1 2 3 4 5 6 7
FORMAL_PROOFS := fill_own $(addprefix fill_progress_,$(FORMAL_FILL_BUFS)) itlb ftq
formal_job_fill_own := dv/formal/fill.sby own
$(foreach buf,$(FORMAL_FILL_BUFS),$(eval formal_job_fill_progress_$(buf) := dv/formal/fill.sby progress_$(buf)))
formal_job_itlb := dv/formal/itlb.sby prove
formal_job_ftq := dv/formal/ftq.sby prove

.PHONY: formal formal-always formal-fill_progress

formal:
	@rm -rf $(FORMAL_OUT)/results
	@mkdir -p $(FORMAL_OUT)/results
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(FORMAL_OUT)/results/$$proof; \
	  if [ ! -s $$result ]; then echo "formal: $$proof FAIL no result"; failed=1; continue; fi; \
	  cat $$result; \
	  grep -q '^formal: [a-z0-9_]* PASS ' $$result || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: every proof passed"

# A bounded check prints its depth. An undecided induction or a time-out is a failure.
formal-%: formal-always
	@mkdir -p $(FORMAL_OUT)/results
	@set -- $(formal_job_$*); \
	dir=$(FORMAL_OUT)/$*; start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f $$1 -d $$dir $$2 > $(FORMAL_OUT)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_OUT)/$*.log; then \
	  if grep -q 'successful proof by' $(FORMAL_OUT)/$*.log; then \
	    how="proved unbounded ($$(grep -o 'successful proof by [A-Za-z-]*' $(FORMAL_OUT)/$*.log | head -n 1 | cut -d' ' -f4), depth $${depth:-none})"; \
	  else \
	    how="bounded, no counterexample within $$depth steps after reset"; \
	  fi; \
	  echo "formal: $* PASS $$how in $${seconds}s" > $(FORMAL_OUT)/results/$*; \
	else \
	  why=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_OUT)/$*.log | tail -n 1 | cut -c7-); \
	  [ $$status -eq 124 ] && why=TIMEOUT; \
	  echo "formal: $* FAIL $${why:-ERROR} after $${seconds}s, see $(FORMAL_OUT)/$*.log" > $(FORMAL_OUT)/results/$*; \
	  grep -E 'failed assertion|counterexample trace' $(FORMAL_OUT)/$*.log | sed 's/^/  /' >> $(FORMAL_OUT)/results/$*; \
	fi

# Progress is proved buffer by buffer
formal-fill_progress: $(addprefix formal-fill_progress_,$(FORMAL_FILL_BUFS))

formal-always:
