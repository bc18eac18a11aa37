# Formal proofs

FORMAL_OUT := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof, even after one fails; only a pass of every task passes
formal:
	$(MAKE) -k $(addprefix formal-,$(FORMAL_PROOFS))

# Run a file's tasks one after another, so that each gets its whole time limit, and fail after
# the last if any task failed, was unknown, timed out or broke
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal/%.sby
	@echo "formal $*"
	@mkdir -p $(FORMAL_OUT)
	cd formal && tasks="$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;p;}' $*.sby)"; \
	if [ -z "$$tasks" ]; then \
	  TMPDIR=/tmp sby -f --prefix ../$(FORMAL_OUT)/$* $*.sby; \
	else \
	  failed=""; \
	  for task in $$tasks; do \
	    echo "formal $* $$task"; \
	    TMPDIR=/tmp sby -f --prefix ../$(FORMAL_OUT)/$* $*.sby $$task || failed="$$failed $$task"; \
	  done; \
	  if [ -n "$$failed" ]; then echo "formal $*: failed:$$failed"; exit 1; fi; \
	fi
