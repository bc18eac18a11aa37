# Formal proofs

FORMAL_OUT := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof, even after one fails; only a pass of every task passes
formal:
	$(MAKE) -k $(addprefix formal-,$(FORMAL_PROOFS))

# A failed, unknown, timed-out or broken proof gives a nonzero exit status
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal/%.sby
	@echo "formal $*"
	@mkdir -p $(FORMAL_OUT)
	cd formal && TMPDIR=/tmp sby -f --prefix ../$(FORMAL_OUT)/$* $*.sby
