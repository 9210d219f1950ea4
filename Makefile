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

.PHONY: all ci check check-proofs check-runs mutant-proofs lint elab test cases model formal mutants perf synth synth-units pnr \
        eq gate verilate coverage clean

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

PERF_CASES = bench4m bench64m last_new_region perf_slot1_bench4m perf_bench4m_go_never \
             perf_bench4m_held_record perf_two_bench4m perf_term_slot0 perf_term_slot1 \
             perf_abort_slot0 perf_abort_slot1

perf: $(addprefix build/cases/,$(addsuffix /case.txt,$(PERF_CASES)))
	$(RUN) dv/lists/perf.list; status=$$?; grep -H '^MEASURE' $(OUT)/perf/*.log; exit $$status

synth:
	$(MAKE) -f tools/synth.mk synth

synth-units:
	$(MAKE) -f tools/synth.mk -j $(JOBS) synth-units

# whole instance, placed and routed at both corners
pnr: synth
	$(MAKE) -f tools/pnr.mk pnr LAYOUT_TOP=sbg_top
	$(PYTHON) syn/layout/check_layout.py build/layout/sbg_top sbg_top

# ----------------------------------------------------------------------------
# Verilator runs and line, branch and cover-point coverage
# ----------------------------------------------------------------------------

# Every Verilator build is instrumented, so a run under `verilate` also leaves
# coverage data. A top is built once and shared by every row that names it.
VL_LIST   ?= dv/lists/verilator.list
COV_LIST  ?= dv/lists/test.list
COV_ONLY  ?= unit_ top_
# two-slot rows run again under Verilator only through coverage.list
COV_SKIP  ?= top_two_ top_slot1_
VL_DIR     = $(dir $(OUT))verilator
COV_DIR    = $(dir $(OUT))coverage
VL_OPT    ?= -O0
VL_FLAGS   = --binary --timing --assert -j 2 -CFLAGS $(VL_OPT) \
             --x-initial unique --x-assign unique \
             --coverage-line --coverage-user \
             -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT

# tops of a list, keeping the rows that ONLY selects: $(call vl_tops,LIST,ONLY)
vl_tops = $(shell awk -v only="$(2)" 'BEGIN { n = split(only, prefix, " ") } \
            !/^ *\#/ && NF > 3 && $$2 != "-" { \
              keep = (n == 0); \
              for (k = 1; k <= n; k++) if (index($$1, prefix[k]) == 1) keep = 1; \
              if (keep) print $$2 }' $(1) | sort -u)

# file lists of a top as its rows give them, and every file they name
vl_lists = $(shell awk '$$2 == "$(1)" { gsub(",", " ", $$3); print $$3; exit }' \
             dv/lists/test.list dv/lists/verilator.list)
vl_deps  = $(shell awk 'function expand(list,  line) { \
             while ((getline line < list) > 0) { \
               if (line ~ /^-f /) expand(substr(line, 4)); else if (line ~ /\.sv$$/) print line } \
             close(list) } \
             BEGIN { n = split("$(1)", lists, " "); \
                     for (k = 1; k <= n; k++) { print lists[k]; expand(lists[k]) } }')

# Each run writes its own coverage file, because many rows share a top and seed.
VL_SIM = $(abspath $(VL_DIR))/{top}/sim +verilator+seed+{seed} +verilator+rand+reset+2 \
         +verilator+coverage+file+$$(mktemp -p $(abspath $(COV_DIR))/data {top}.s{seed}.XXXXXX) \
         {args}

.SECONDEXPANSION:
$(VL_DIR)/%/sim: $$(call vl_deps,$$(call vl_lists,$$*))
	@mkdir -p $(@D)
	verilator $(VL_FLAGS) --top $* $(addprefix -f ,$(call vl_lists,$*)) --Mdir $(@D) -o sim \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

verilate: cases
	$(MAKE) -j $(JOBS) $(foreach top,$(call vl_tops,$(VL_LIST),$(ONLY)),$(VL_DIR)/$(top)/sim)
	mkdir -p $(COV_DIR)/data
	SBG_SIM='$(VL_SIM)' SBG_INIT= $(RUN) $(VL_LIST) $(if $(ONLY),--only $(ONLY))

coverage: cases
	$(MAKE) -j $(JOBS) $(foreach top,$(call vl_tops,$(COV_LIST),$(COV_ONLY)) \
	  $(call vl_tops,dv/lists/coverage.list),$(VL_DIR)/$(top)/sim)
	rm -rf $(COV_DIR)/data $(COV_DIR)/results $(OUT)/coverage_runs.txt
	mkdir -p $(COV_DIR)/data $(OUT)
	-SBG_SIM='$(VL_SIM)' SBG_INIT= $(PYTHON) dv/run_tests.py --jobs $(JOBS) \
	  --out $(COV_DIR)/results $(COV_LIST) --only $(COV_ONLY) --skip $(COV_SKIP)
	-SBG_SIM='$(VL_SIM)' SBG_INIT= $(PYTHON) dv/run_tests.py --jobs $(JOBS) \
	  --out $(COV_DIR)/results dv/lists/coverage.list
	sed -E 's/^(PASS|FAIL) /\1 vl_/' $(COV_DIR)/results/test.txt \
	  $(COV_DIR)/results/coverage.txt > $(OUT)/coverage_runs.txt
	$(PYTHON) dv/coverage.py --data $(COV_DIR)/data --out $(COV_DIR) \
	  --exclude dv/coverage/exclusions.txt --result $(OUT)/coverage.txt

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
	printf '%s\n' +define+SBG_NETLIST rtl/sbg_pkg.sv $(GATE_DIR)/sbg_top_netlist.v dv/gate/sbg_top.sv > $(GATE_DIR)/netlist.f
	printf '%s\n' $(GATE_SIM_OPTS) $(CELL_MODELS) > $(GATE_DIR)/cells.f
	$(RUN) dv/lists/signoff.list

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# The command that CI runs
# ----------------------------------------------------------------------------

# The proofs run beside the simulations, so their long single runs fill the
# cores that the simulations leave idle.
check:
	-$(MAKE) lint
	-$(MAKE) elab
	-$(MAKE) -j 2 check-proofs check-runs
	$(PYTHON) dv/summary.py $(OUT) lint elab test formal mutants verilator coverage_runs coverage

check-proofs:
	-$(MAKE) formal

check-runs:
	-$(MAKE) test
	-$(MAKE) mutants
	-$(MAKE) verilate
	-$(MAKE) coverage
