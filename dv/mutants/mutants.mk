# Mutant runs: one-line faults of dv/mutants/mutants.tsv, each applied to a copy of the tree

# Units whose own tests pass
MUTANT_UNITS ?= lk_hist lk_ftq lk_btb lk_bp_dir lk_bp_sel lk_ras_ind lk_itlb lk_icache lk_align lk_dec

.PHONY: mutants mutants-draw

mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

# Writes the table once; ADD=N appends N rows to an existing table
mutants-draw:
	bash dv/mutants/draw.sh $(if $(ADD),--add $(ADD))

# Deliberate test bugs, one per directed test, that show each test can fail. They are not rows
# of the mutant draw, and only copies under $(BUILD)/test_bugs ever hold them.
TEST_BUG_JOBS ?= 2
TEST_BUG_UNITS ?=

.PHONY: test-bugs

test-bugs:
	MUTANT_TABLE=dv/mutants/test_bugs.tsv MUTANT_BUILD=$(BUILD)/test_bugs MUTANT_WAIVERS=/dev/null \
	  MUTANT_EQUIVALENTS=/dev/null MUTANT_JOBS=$(TEST_BUG_JOBS) bash dv/mutants/run.sh $(TEST_BUG_UNITS)
