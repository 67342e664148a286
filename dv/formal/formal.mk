# Formal proofs and covers, included by the top Makefile. Every job runs in parallel and the target
# fails on any failed, undecided, timed-out or missing result, and on any unreached cover.

FORMAL_OUT ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= $(shell nproc)

# Name, job file and task of each job
FORMAL_FILL_BUFS := 0 1 2 3 4 5 6 7
FORMAL_PROOFS := fill_own $(addprefix fill_progress_,$(FORMAL_FILL_BUFS)) itlb itlb_match ftq \
  ftq_cover ftq_cover_full ftq_cover_wrap
formal_job_fill_own := dv/formal/fill.sby own
$(foreach buf,$(FORMAL_FILL_BUFS),$(eval formal_job_fill_progress_$(buf) := dv/formal/fill.sby progress_$(buf)))
formal_job_itlb := dv/formal/itlb.sby prove
formal_job_itlb_match := dv/formal/itlb.sby match
formal_job_ftq := dv/formal/ftq.sby prove
formal_job_ftq_cover := dv/formal/ftq.sby cover
formal_job_ftq_cover_full := dv/formal/ftq.sby cover_full
formal_job_ftq_cover_wrap := dv/formal/ftq.sby cover_wrap

# Covers each cover job must reach, so that a cover lost in elaboration still fails
formal_covers_ftq_cover := 5
formal_covers_ftq_cover_full := 2
formal_covers_ftq_cover_wrap := 5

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
	echo "formal: every proof and cover passed"

# A bounded check prints its depth and a cover job the last step it needed. An undecided induction,
# an unreached cover or a time-out is a failure.
formal-%: formal-always
	@mkdir -p $(FORMAL_OUT)/results
	@set -- $(formal_job_$*); \
	dir=$(FORMAL_OUT)/$*; start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f $$1 -d $$dir $$2 > $(FORMAL_OUT)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	covers=$$(grep -c 'summary: *reached cover statement' $(FORMAL_OUT)/$*.log); \
	if [ $$status -eq 0 ] && [ "$$mode" = cover ] && [ "$$covers" != "$(formal_covers_$*)" ]; then status=3; fi; \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_OUT)/$*.log; then \
	  if [ "$$mode" = cover ]; then \
	    last=$$(grep -o 'summary: *reached cover statement.* step [0-9]*' $(FORMAL_OUT)/$*.log | awk '{print $$NF}' | sort -n | tail -n 1); \
	    how="every cover reached ($$covers), the last in step $$last of $$depth"; \
	  elif grep -q 'successful proof by' $(FORMAL_OUT)/$*.log; then \
	    how="proved unbounded ($$(grep -o 'successful proof by [A-Za-z-]*' $(FORMAL_OUT)/$*.log | head -n 1 | cut -d' ' -f4), depth $${depth:-none})"; \
	  else \
	    how="bounded, no counterexample within $$depth steps after reset"; \
	  fi; \
	  echo "formal: $* PASS $$how in $${seconds}s" > $(FORMAL_OUT)/results/$*; \
	else \
	  why=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_OUT)/$*.log | tail -n 1 | cut -c7-); \
	  grep -q 'Unreached cover' $(FORMAL_OUT)/$*.log && why=UNREACHED; \
	  [ $$status -eq 124 ] && why=TIMEOUT; \
	  [ $$status -eq 3 ] && why="$$covers OF $(formal_covers_$*) COVERS"; \
	  echo "formal: $* FAIL $${why:-ERROR} after $${seconds}s, see $(FORMAL_OUT)/$*.log" > $(FORMAL_OUT)/results/$*; \
	  grep -E 'failed assertion|counterexample trace|Unreached cover' $(FORMAL_OUT)/$*.log | sed 's/^/  /' >> $(FORMAL_OUT)/results/$*; \
	fi

# Progress is proved buffer by buffer
formal-fill_progress: $(addprefix formal-fill_progress_,$(FORMAL_FILL_BUFS))

formal-always:
