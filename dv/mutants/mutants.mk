# MUTANTS
# Each row of the table runs on its own copy of the tree, against the quick
# test named in the row. The CI target takes the rows marked ci=yes.
MUTANTS_BUILD ?= $(abspath $(BUILD_DIR))/mutants
MUTANTS_JOBS ?= 4
MUTANTS_ARGS ?=
PYTHON ?= python3

.PHONY: mutants mutants-all

mutants:
	$(PYTHON) dv/mutants/mutate.py run --build $(MUTANTS_BUILD) --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Every row, including units whose own tests do not pass yet.
mutants-all:
	$(PYTHON) dv/mutants/mutate.py run --all --build $(MUTANTS_BUILD)/all --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)
