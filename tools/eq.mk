# ============================================================================
# eq.mk : RTL against the routed netlist in eqcheck, in two proofs
# ============================================================================

include tools/synth.mk

.DEFAULT_GOAL := eq

LAYOUT_RESULTS = build/layout/sbg_top/results/asap7/sbg_top/base
EQ_DIR         = build/eq
EQ_IN          = $(EQ_DIR)/in
EQ_WALL_S     ?= 3000
EQ_THREADS    ?= 4

# The reset is held long enough to flush the unreset link synchronizer, so
# no register of the netlist starts in a state the RTL cannot reach.
EQ_RESET_CYCLES = 4

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# The layout must have started from the netlist whose hints are used.
$(EQ_IN)/synth.v: build/synth/sbg_top.v $(LAYOUT_RESULTS)/1_2_yosys.v
	mkdir -p $(EQ_IN)
	cmp -s build/synth/sbg_top.v $(LAYOUT_RESULTS)/1_2_yosys.v || \
	  { echo "FAIL the layout did not start from this synthesis netlist"; exit 1; }
	test -f build/synth/hints/hints.lec || { echo "FAIL no hints from the synthesis run"; exit 1; }
	rm -rf $(EQ_IN)/hints
	cp -r build/synth/hints $(EQ_IN)/hints
	cp build/synth/sbg_top.v $@

$(EQ_IN)/ref.v: build/synth/sbg_top.v
	mkdir -p $(EQ_IN)
	gatesyn ref --top sbg_top $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  --findings $(EQ_DIR)/findings.txt -o $@ -f rtl/sbg_top.f \
	  > $(EQ_DIR)/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }

$(EQ_IN)/routed.v: $(LAYOUT_RESULTS)/6_final.v
	mkdir -p $(EQ_IN)
	python3 syn/layout/lec_netlist.py $< $@ | tee $(EQ_DIR)/removed.txt

# Liberty files are copied unpacked beside the netlists.
$(EQ_IN)/libs.txt: $(SLOW_LIBS) $(MACRO_LIBS)
	mkdir -p $(EQ_IN)/lib
	for lib in $^; do \
	  name=$$(basename $$lib .gz); \
	  case $$lib in *.gz) gzip -dc $$lib > $(EQ_IN)/lib/$$name ;; *) cp $$lib $(EQ_IN)/lib/$$name ;; esac; \
	  echo in/lib/$$name; \
	done > $@

# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------

eq_common = \
  echo "verilog_design1_top: 'sbg_top'"; \
  echo "verilog_design2_top: 'sbg_top'"; \
  echo "liberty_files: [$$(sed "s/.*/'&'/" $(EQ_IN)/libs.txt | paste -sd, | sed 's/,/, /g')]"; \
  echo "clock: ['clk_i']"; \
  echo "budget_wall_s: $(EQ_WALL_S)"; \
  echo "threads: $(EQ_THREADS)"

# RTL against the synthesis netlist, guided by the hints of that run. Where
# the reference holds x (listed in the findings), the netlist may take any
# value there; elsewhere it must agree with every value of an x.
$(EQ_DIR)/rtl.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/ref.v $(EQ_IN)/synth.v
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/findings.txt; \
	  then golden_x=dont_care; else golden_x=free; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	  $(eq_common); \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "reset: {rst_ni: 0}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/hints']"; \
	  echo "report_json: 'rtl.json'"; \
	  echo "log_file: 'rtl.log'"; \
	} > $@

# Synthesis netlist against the routed one, register by register.
$(EQ_DIR)/routed.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/ref.v $(EQ_IN)/synth.v $(EQ_IN)/routed.v
	{ echo "input_paths:"; \
	  echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  $(eq_common); \
	  echo "registers: paired"; \
	  echo "golden_x: free"; \
	  echo "report_json: 'routed.json'"; \
	  echo "log_file: 'routed.log'"; \
	} > $@

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# eqcheck refuses inputs in its own folder, so it runs in EQ_DIR with them
# one folder below. Only exit 0 is a proof, and both proofs must pass.
.PHONY: eq eq-rtl eq-routed

eq: eq-routed eq-rtl

eq-rtl eq-routed: eq-%: $(EQ_DIR)/%.yaml
	cd $(EQ_DIR) && eqcheck --config $*.yaml > $*.run.log 2>&1; \
	  status=$$?; tail -n 5 $*.run.log; \
	  if [ $$status -eq 0 ]; then echo "PASS $* proof"; \
	  else echo "FAIL $* proof, eqcheck exit $$status"; exit 1; fi
