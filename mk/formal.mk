# Formal proofs

FORMAL_OUT := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

# Name every task as FILE.TASK, or a file without tasks as FILE
formal_tasks_of = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;s/[ :].*//;p;}' formal/$(1).sby)
FORMAL_TASKS := $(foreach proof,$(FORMAL_PROOFS),$(or $(addprefix $(proof).,$(call \
  formal_tasks_of,$(proof))),$(proof)))

# Run one task from the top of the tree. The proof tool exits non-zero on a failed property, an
# undecided proof, a time-out or an error.
formal_command = cd formal && TMPDIR=/tmp sby -f -d ../$(FORMAL_OUT)/$(subst .,_,$(1)) \
  $(basename $(1)).sby $(patsubst .%,%,$(suffix $(1)))

# Give the test runner one job per task, as --also 'NAME: COMMAND', so that make test runs the
# proofs beside the tests
FORMAL_ALSO := $(foreach task,$(FORMAL_TASKS),--also 'formal-$(task): $(call \
  formal_command,$(task))')

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))

# Run every task, even after one fails; only a pass of every task passes
formal:
	$(MAKE) -k $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@echo "formal $*"
	@mkdir -p $(FORMAL_OUT)
	$(call formal_command,$*)
