# ============================================================================
# Makefile
# Top-level targets for lint, test, elab and sign-off
# ============================================================================

JOBS  ?= $(shell nproc)
TESTS ?=

.PHONY: lint test elab formal mutants-ci model coverage mutants synth pnr clean

# A check whose script is missing fails instead of passing silently
require = @test -x $(1) || { echo "make $@: $(1) not found, so this check cannot run" >&2; exit 1; }

# ----------------------------------------------------------------------------
# CI checks
# ----------------------------------------------------------------------------

lint:
	$(call require,scripts/lint)
	scripts/lint

test:
	$(call require,scripts/run_tests)
	python3 scripts/run_tests --jobs $(JOBS) $(if $(TESTS),--tests '$(TESTS)')

elab:
	$(call require,scripts/elab)
	scripts/elab

formal:
	$(call require,formal/run)
	formal/run

mutants-ci:
	$(call require,scripts/mutants)
	scripts/mutants ci --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Checks outside CI
# ----------------------------------------------------------------------------

model:
	$(call require,model/run)
	model/run

coverage:
	$(call require,scripts/coverage)
	scripts/coverage --jobs $(JOBS)

mutants:
	$(call require,scripts/mutants)
	scripts/mutants run --jobs $(JOBS)

synth:
	$(call require,syn/run)
	syn/run synth

pnr:
	$(call require,syn/run)
	syn/run pnr $(UNITS)

# ----------------------------------------------------------------------------
# Netlist checks outside CI
# ----------------------------------------------------------------------------

.PHONY: netlist-test netlist-reset

netlist-test:
	$(call require,scripts/netlist_test)
	scripts/netlist_test test $(UNIT)

netlist-reset:
	$(call require,scripts/netlist_test)
	scripts/netlist_test reset $(UNIT)

clean:
	rm -rf build
