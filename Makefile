# ============================================================================
# Makefile : lint, tests, checks and flows of Shannonbridge-GC
# ============================================================================

MACRO_MODELS = rtl/models/fakeram7_256x256.sv \
               rtl/models/fakeram_256x64.sv \
               rtl/models/fakeregfile_64x64.sv

include tools/tools.mk

PYTHON ?= python3
JOBS   ?= $(shell nproc)
OUT    ?= build/results
RUN     = $(PYTHON) dv/run_tests.py --jobs $(JOBS) --out $(OUT)
CASES   = $(basename $(notdir $(shell grep -L '"ci": false' dv/tests/cases/*.json)))

.PHONY: all ci check mutant-proofs lint elab test cases model formal mutants perf synth synth-units pnr clean

all: lint elab test

# ----------------------------------------------------------------------------
# Per-landing checks
# ----------------------------------------------------------------------------

lint:
	$(RUN) dv/lists/lint.list

elab:
	$(RUN) dv/lists/elab.list

cases: $(addprefix build/cases/,$(addsuffix /case.txt,$(CASES)))

build/cases/%/case.txt: dv/tests/cases/%.json dv/model/sbg_gen.py dv/model/sbg_model.py dv/model/sbg_heap.py
	$(PYTHON) dv/model/sbg_gen.py $< $(dir $@)

test: cases
	$(RUN) dv/lists/test.list $(if $(ONLY),--only $(ONLY))

formal:
	$(RUN) dv/lists/formal.list

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --jobs $(JOBS) --out $(OUT)

ci:
	bash .ci/run

# ----------------------------------------------------------------------------
# Outside the per-landing checks
# ----------------------------------------------------------------------------

mutant-proofs:
	mkdir -p build/mutants_eqy
	for proof in dv/mutants/eqy/*.eqy; do \
	  eqy -f -j $(JOBS) -d build/mutants_eqy/$$(basename $$proof .eqy) $$proof || exit 1; \
	done
	for proof in dv/mutants/eqy/*.sby; do \
	  sby -f -d build/mutants_eqy/$$(basename $$proof .sby) $$proof || exit 1; \
	done

model:
	command -v rumur > /dev/null || apt-get install -y rumur
	$(RUN) dv/lists/model.list

perf: build/cases/bench4m/case.txt build/cases/bench64m/case.txt
	$(RUN) dv/lists/perf.list

synth:
	$(MAKE) -f tools/synth.mk synth

synth-units:
	$(MAKE) -f tools/synth.mk -j $(JOBS) synth-units

# whole instance, placed and routed at both corners
pnr: synth
	$(MAKE) -f tools/pnr.mk pnr LAYOUT_TOP=sbg_top
	$(PYTHON) syn/layout/check_layout.py build/layout/sbg_top sbg_top

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# The command that CI runs
# ----------------------------------------------------------------------------

check:
	-$(MAKE) lint
	-$(MAKE) elab
	-$(MAKE) test
	-$(MAKE) formal
	-$(MAKE) mutants
	$(PYTHON) dv/summary.py $(OUT) lint elab test formal mutants
