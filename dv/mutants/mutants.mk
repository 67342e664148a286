# Mutant runs: one-line faults of dv/mutants/mutants.tsv, each applied to a copy of the tree

# Units whose own tests pass
MUTANT_UNITS ?= lk_hist lk_ftq lk_btb lk_bp_dir lk_bp_sel lk_ras_ind lk_itlb lk_icache lk_align lk_dec

.PHONY: mutants mutants-draw

mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

# Writes the table once; ADD=N appends N rows to an existing table
mutants-draw:
	bash dv/mutants/draw.sh $(if $(ADD),--add $(ADD))
