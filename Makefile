# Vihren-CAL build targets

PYTHON ?= python3
BUILDS ?= se de pc pcd
CHECK_BUILDS ?= se de pc pcd
GL_BUILDS ?= $(filter se de pc,$(BUILDS))
ELAB_NUM_CONV ?= 4 512
ELAB_MAX_ROW_LEN ?= 256 4095
TEST_JOBS ?= $(shell n=$$(nproc); if [ $$n -gt 6 ]; then n=6; fi; echo $$n)
PYTEST_ARGS ?=
MUTANT_ARGS ?=
FORMAL_ARGS ?=
SYNTH_FLOW_ARGS ?=
PNR_FLOW_ARGS ?=
GL_PNR_DIR ?= build/pnr
GL_STAGE ?= 6_final
GL_NUM_CONV ?= 16
GL_ARGS ?=

.PHONY: lint test coverage elab formal mutants mutant-proofs synth pnr gl clean

lint:
	VHC_BUILDS="$(CHECK_BUILDS)" scripts/lint.sh

test:
	$(PYTHON) -m pytest -v -p no:cacheprovider -n $(TEST_JOBS) $(PYTEST_ARGS) dv

coverage:
	$(PYTHON) scripts/coverage.py

elab:
	VHC_BUILDS="$(CHECK_BUILDS)" VHC_ELAB_NUM_CONV="$(ELAB_NUM_CONV)" VHC_ELAB_MAX_ROW_LEN="$(ELAB_MAX_ROW_LEN)" \
	  scripts/elab.sh

formal:
	$(PYTHON) scripts/formal.py $(FORMAL_ARGS)

mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_ARGS)

mutant-proofs:
	$(PYTHON) scripts/mutants.py prove

synth:
	@if [ ! -x syn/run_synth.sh ]; then \
	  echo "synth: syn/run_synth.sh is missing, so there is no synthesis flow to run" >&2; \
	  exit 1; \
	fi
	for build in $(BUILDS); do syn/run_synth.sh $$build $(SYNTH_FLOW_ARGS) || exit 1; done

pnr:
	@if [ ! -x syn/run_pnr.sh ]; then \
	  echo "pnr: syn/run_pnr.sh is missing, so there is no layout flow to run" >&2; \
	  exit 1; \
	fi
	status=0; \
	for build in $(BUILDS); do syn/run_pnr.sh $$build $(PNR_FLOW_ARGS) || status=1; done; \
	exit $$status

gl:
	$(PYTHON) dv/gl/run.py --builds $(GL_BUILDS) --pnr-dir $(GL_PNR_DIR) --stage $(GL_STAGE) --num-conv $(GL_NUM_CONV) $(GL_ARGS)

clean:
	rm -rf build/sim build/elab build/formal build/mutants build/synth build/gl build/venv build/pip-cache
	find dv scripts -name __pycache__ -type d -prune -exec rm -rf {} +
