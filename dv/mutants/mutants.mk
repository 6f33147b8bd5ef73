# Deliberate one-line RTL faults: each is applied to a copy of the tree and run
# against the test named in mutants.tsv, which must fail on it

# Units whose own tests pass; their rows of the table run in CI
MUTANT_UNITS := csr spad twid xform seq rdma wdma loc kes fix pwr

.PHONY: mutants mutants-all
mutants:
	MUTANT_JOBS=6 dv/mutants/run.sh $(MUTANT_UNITS)

mutants-all:
	dv/mutants/run.sh
