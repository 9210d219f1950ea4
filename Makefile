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

.PHONY: all ci check mutant-proofs lint elab test cases model formal mutants perf synth synth-units pnr eq gate clean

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
	$(PYTHON) dv/mutants/run_mutants.py --jobs $(JOBS)

ci:
	bash .ci/run

# ----------------------------------------------------------------------------
# Outside the per-landing checks
# ----------------------------------------------------------------------------

mutant-proofs:
	for proof in dv/mutants/eqy/*.eqy; do \
	  eqy -f -j $(JOBS) -d build/mutants_eqy/$$(basename $$proof .eqy) $$proof || exit 1; \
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

# routed netlist against the RTL, after a layout run if there is none
LAYOUT_FINAL = build/layout/sbg_top/results/asap7/sbg_top/base/6_final.v

eq: $(LAYOUT_FINAL)
	$(MAKE) -f tools/eq.mk eq

$(LAYOUT_FINAL):
	$(MAKE) pnr

# synthesis netlist in the simulator: one top-level case and reset from X
GATE_DIR    = build/gate
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate: synth build/cases/small_64/case.txt
	mkdir -p $(GATE_DIR)
	sed -E 's/^module sbg_top\b/module sbg_top_netlist/' build/synth/sbg_top.v > $(GATE_DIR)/sbg_top_netlist.v
	grep -q '^module sbg_top_netlist\b' $(GATE_DIR)/sbg_top_netlist.v
	printf '%s\n' rtl/sbg_pkg.sv $(GATE_DIR)/sbg_top_netlist.v dv/gate/sbg_top.sv > $(GATE_DIR)/netlist.f
	printf '%s\n' $(GATE_SIM_OPTS) $(CELL_MODELS) > $(GATE_DIR)/cells.f
	$(RUN) dv/lists/signoff.list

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
