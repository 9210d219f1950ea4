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
TIMES  ?= build/row_times.txt
RUN     = $(PYTHON) dv/run_tests.py --jobs $(JOBS) --out $(OUT) --times $(TIMES)
CASES   = $(basename $(notdir $(shell grep -L '"ci": false' dv/tests/cases/*.json)))

.PHONY: all ci check check-pool regress mutant-proofs lint elab test cases model formal mutants perf synth synth-units pnr \
        eq gate verilate coverage coverage-clean coverage-report clean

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

MUTANTS = $(PYTHON) dv/mutants/run_mutants.py --out $(OUT)

mutants:
	$(MUTANTS) --jobs $(JOBS)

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
             perf_abort_slot0 perf_abort_slot1 disc_bench4m

# The 64 MiB row runs under Verilator at -O2 (perf_verilator.list) in the same
# pool as the simulator's rows. In the simulator it fell back to slower modes
# after internal faults and had not ended after an hour.
PERF_VL_DIR  = $(dir $(OUT))verilator_perf
PERF_VL_SIM  = $(abspath $(PERF_VL_DIR))/{top}/sim +verilator+seed+{seed} +verilator+rand+reset+2 {args}
PERF_VL_STAGE = --stage 'list=dv/lists/perf_verilator.list sim=SBG_VL_PERF \
                  build="$(MAKE) --no-print-directory $(PERF_VL_DIR)/{top}/sim"'

perf: $(addprefix build/cases/,$(addsuffix /case.txt,$(PERF_CASES)))
	SBG_VL_PERF='$(PERF_VL_SIM)' $(RUN) --build-timeout 7200 --stage 'list=dv/lists/perf.list' $(PERF_VL_STAGE); \
	  status=$$?; grep -H '^MEASURE' $(OUT)/perf/*.log $(OUT)/perf_verilator/*.log; exit $$status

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
# coverage data. A top is built once, by the run pool, ahead of the rows that
# name it.
VL_LIST   ?= dv/lists/verilator.list
COV_LIST  ?= dv/lists/test.list
COV_ONLY  ?= unit_ top_
# Two-slot rows run again under Verilator only through coverage.list. The
# one-slot rows of regress.list (the seeds after the first) also run here, so
# the coverage figures do not depend on which list holds a seed. The
# scanner's unit rows are left out: with the referent cases its testbench's
# Verilator build ran past its one-hour limit on a loaded machine, so the
# scanner's coverage comes from the top-level runs.
COV_SKIP  ?= top_two_ top_slot1_ unit_scanner
VL_DIR     = $(dir $(OUT))verilator
COV_DIR    = $(dir $(OUT))coverage
VL_OPT    ?= -O0
VL_JOBS   ?= 2
# The scanner testbench is built at -O2, because its nine runs outweigh the
# longer build: a seed took 190 s of CPU time at -O0 and 25 s at -O2, with
# the same coverage data, and the build 490 s against 1,000 s.
VL_OPT_tb_scanner ?= -O2
VL_FLAGS   = --binary --timing --assert -j $(VL_JOBS) -CFLAGS $(or $(VL_OPT_$*),$(VL_OPT)) \
             --x-initial unique --x-assign unique \
             --coverage-line --coverage-user \
             -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT

# file lists of a top as its rows give them, and every file they name
vl_lists = $(shell awk '$$2 == "$(1)" { gsub(",", " ", $$3); print $$3; exit }' \
             dv/lists/test.list dv/lists/verilator.list dv/lists/coverage.list)
vl_deps  = $(shell awk 'function expand(list,  line) { \
             while ((getline line < list) > 0) { \
               if (line ~ /^-f /) expand(substr(line, 4)); else if (line ~ /\.sv$$/) print line } \
             close(list) } \
             BEGIN { n = split("$(1)", lists, " "); \
                     for (k = 1; k <= n; k++) { print lists[k]; expand(lists[k]) } }')

# Each run writes its own coverage file, because many rows share a top and
# seed: $(call vl_sim,DATA_DIR). Runs of `verilate` keep their data apart from
# the coverage runs, so the coverage figures count the coverage rows only.
vl_sim = $(abspath $(VL_DIR))/{top}/sim +verilator+seed+{seed} +verilator+rand+reset+2 \
         +verilator+coverage+file+$$(mktemp -p $(1) {top}.s{seed}.XXXXXX) \
         {args}
VL_RUN_DATA = $(abspath $(VL_DIR))/data
COV_DATA    = $(abspath $(COV_DIR))/data

.SECONDEXPANSION:
$(VL_DIR)/%/sim: $$(call vl_deps,$$(call vl_lists,$$*))
	@mkdir -p $(@D)
	verilator $(VL_FLAGS) --top $* $(addprefix -f ,$(call vl_lists,$*)) --Mdir $(@D) -o sim \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# performance build: no coverage counters
#
# Verilator inlines a host task at every call, so each host's initial block
# becomes one coroutine of about 164,000 lines, and the two hosts make three
# quarters of the C++. The design is compiled at -O2 and the host files at -O0,
# each file on its own (no output groups), on PERF_VL_JOBS cores. The pool
# would give this build one slot, because it has one row.
PERF_VL_JOBS     ?= 3
PERF_VL_OPT      ?= -O2
PERF_VL_OPT_HOST ?= -O0
PERF_VL_FLAGS = --cc --exe --main --timing --assert -j $(PERF_VL_JOBS) --output-groups 0 \
                --x-initial unique --x-assign unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT
# The host files get a precompiled header of their own, because GCC refuses
# one built with other optimization flags.
perf_vl_make = --eval='override OPT_FAST = $(PERF_VL_OPT)' \
               --eval='override OPT_GLOBAL = $(PERF_VL_OPT)' \
               --eval='override OPT_SLOW = -O0' \
               --eval='V$(1)_sbg_host%.o: private override OPT_FAST = $(PERF_VL_OPT_HOST)' \
               --eval='V$(1)_sbg_host%.o: private override VK_PCH_I_FAST = -include V$(1)__pch.h.host' \
               --eval='V$(1)__pch.h.fast.gch: | V$(1)__pch.h.host.gch' \
               --eval='V$(1)__pch.h.host.gch: V$(1)__pch.h ; \
                       $$(CXX) $(PERF_VL_OPT_HOST) $$(CXXFLAGS) $$(CPPFLAGS) $$(CFG_CXXFLAGS_PCH) $$< -o $$@'

$(PERF_VL_DIR)/%/sim: $$(call vl_deps,$$(call vl_lists,$$*))
	@mkdir -p $(@D)
	{ start=$$(date +%s); \
	  verilator $(PERF_VL_FLAGS) --top $* $(addprefix -f ,$(call vl_lists,$*)) --Mdir $(@D) -o sim && \
	  echo "verilated in $$(( $$(date +%s) - start )) s" && start=$$(date +%s) && \
	  $(MAKE) --no-print-directory -C $(@D) -f V$*.mk -j $(PERF_VL_JOBS) $(call perf_vl_make,$*) sim && \
	  echo "compiled in $$(( $$(date +%s) - start )) s"; } \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# pool stages: a top's build waits on make, with one job per slot it is given
VL_BUILD  = build="$(MAKE) --no-print-directory VL_JOBS={slots} $(VL_DIR)/{top}/sim" build_slots=4
VL_STAGE  = --stage 'list=$(VL_LIST) sim=SBG_VL_RUN $(VL_BUILD) $(if $(ONLY),only=$(subst $(space),$(comma),$(ONLY)))'
# The coverage stage runs these rows again with the same build, seeds and
# arguments, so the check leaves them to it.
VL_CHECK_SKIP ?= vl_unit_ vl_top_small_
VL_CHECK_STAGE = --stage 'list=$(VL_LIST) sim=SBG_VL_RUN $(VL_BUILD) skip=$(subst $(space),$(comma),$(VL_CHECK_SKIP))'
COV_STAGES = --stage 'name=coverage_test list=$(COV_LIST) out=$(COV_DIR)/results sim=SBG_VL_COV $(VL_BUILD) \
               only=$(subst $(space),$(comma),$(COV_ONLY)) skip=$(subst $(space),$(comma),$(COV_SKIP))' \
             --stage 'list=dv/lists/coverage.list out=$(COV_DIR)/results sim=SBG_VL_COV $(VL_BUILD)' \
             --stage 'name=coverage_regress list=dv/lists/regress.list out=$(COV_DIR)/results sim=SBG_VL_COV $(VL_BUILD) \
               only=top_ skip=$(subst $(space),$(comma),$(COV_SKIP))'
VL_ENV     = SBG_VL_RUN='$(call vl_sim,$(VL_RUN_DATA))' SBG_VL_COV='$(call vl_sim,$(COV_DATA))'
comma := ,
space := $(subst ,, )

verilate: cases
	mkdir -p $(VL_RUN_DATA)
	$(VL_ENV) $(RUN) $(VL_STAGE)

coverage-clean:
	rm -rf $(COV_DIR)/data $(COV_DIR)/results $(OUT)/coverage_runs.txt
	mkdir -p $(COV_DIR)/data $(OUT)

coverage-report:
	sed -E 's/^(PASS|FAIL) /\1 vl_/' $(COV_DIR)/results/test.txt \
	  $(COV_DIR)/results/coverage.txt $(COV_DIR)/results/regress.txt > $(OUT)/coverage_runs.txt
	$(PYTHON) dv/coverage.py --data $(COV_DATA) --out $(COV_DIR) \
	  --exclude dv/coverage/exclusions.txt --result $(OUT)/coverage.txt

coverage: cases coverage-clean
	-$(VL_ENV) $(RUN) $(COV_STAGES)
	$(MAKE) coverage-report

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
# The command that CI runs, and the full regression
# ----------------------------------------------------------------------------

CHECK_RESULTS = lint elab test formal mutants verilator coverage_runs coverage

check:
	-$(MAKE) check-pool
	$(PYTHON) dv/summary.py $(OUT) $(CHECK_RESULTS)

# The regression adds the rows of regress.list to the same pool.
regress:
	-$(MAKE) check-pool EXTRA_LISTS=dv/lists/regress.list
	$(PYTHON) dv/summary.py $(OUT) $(CHECK_RESULTS) regress

# Every check runs in one pool, so that the long proofs and the Verilator
# build start at once and the short rows fill the gaps.
check-pool: cases coverage-clean
	mkdir -p $(VL_RUN_DATA)
	-$(VL_ENV) $(RUN) \
	  --stage 'list=dv/lists/lint.list' \
	  --stage 'list=dv/lists/elab.list' \
	  --stage 'list=dv/lists/test.list' \
	  --stage 'list=dv/lists/formal.list' \
	  $(foreach list,$(EXTRA_LISTS),--stage 'list=$(list)') \
	  $(VL_CHECK_STAGE) $(COV_STAGES) \
	  --task 'name=mutants slots=2 weight=900 command="SBG_SIM_CACHE= $(MUTANTS) --jobs 2"'
	-$(MAKE) coverage-report
