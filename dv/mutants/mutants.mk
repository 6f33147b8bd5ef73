# Deliberate one-line RTL faults: each is applied to a copy of the tree and run
# against the test named in mutants.tsv, which must fail on it

# Units whose own tests pass; their rows of the table run in CI
MUTANT_UNITS := csr spad twid xform seq rdma wdma loc kes fix pwr top

# Rows as id:unit:test
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 {print $$1 ":" $$2 ":" $$8}' $(MUTANT_TABLE))
mutant_field = $(word $(2),$(subst :, ,$(1)))
MUTANT_RUNS_ALL := $(foreach row,$(MUTANT_ROWS),mutant-$(call mutant_field,$(row),1))
MUTANT_RUNS := $(foreach row,$(MUTANT_ROWS),$(if $(filter $(call mutant_field,$(row),2),$(MUTANT_UNITS)),\
	mutant-$(call mutant_field,$(row),1)))

.PHONY: mutants mutants-all $(MUTANT_RUNS_ALL)
mutants: $(MUTANT_RUNS)
	@BUILD=$(BUILD) dv/mutants/run.sh report $(MUTANT_UNITS)

mutants-all: $(MUTANT_RUNS_ALL)
	@BUILD=$(BUILD) dv/mutants/run.sh report

# A row runs after its test has passed on the unmutated tree, which also leaves that
# model's objects in the compiler cache. A row records its result and never stops make.
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(call mutant_field,$(row),1): $(call mutant_field,$(row),3)))

$(MUTANT_RUNS_ALL): mutant-%:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh row $*
