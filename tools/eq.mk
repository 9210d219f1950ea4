# ============================================================================
# eq.mk : routed netlist against the RTL in eqcheck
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

# The stages come from a second synthesis run, so its netlist must match the
# one the layout started from byte for byte. --stages does not change it.
$(EQ_IN)/stages/ladder.txt: build/synth/sbg_top.v
	rm -rf $(EQ_IN)/stages
	mkdir -p $(EQ_IN)
	gatesyn --top sbg_top $(SYNTH_OPTS) --threads $(EQ_THREADS) \
	  --stages $(EQ_IN)/stages -o $(EQ_IN)/synth.v -f rtl/sbg_top.f \
	  > $(EQ_DIR)/synth.log 2>&1 || { grep -E 'ERROR' $(EQ_DIR)/synth.log; exit 1; }
	cmp -s $(EQ_IN)/synth.v build/synth/sbg_top.v || \
	  { echo "FAIL the layout did not start from this synthesis netlist"; exit 1; }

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

# Where the reference holds x (reads past the end of an array, listed as x in
# the findings), the netlist may take any value there, so such an x is a
# don't-care. Elsewhere the netlist must agree with every value of an x.
$(EQ_DIR)/job.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/ref.v
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/findings.txt; \
	  then golden_x=dont_care; else golden_x=free; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'sbg_top'"; \
	  echo "verilog_design2_top: 'sbg_top'"; \
	  echo "liberty_files: [$$(sed "s/.*/'&'/" $< | paste -sd, | sed 's/,/, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "reset: {rst_ni: 0}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $@

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

# eqcheck refuses inputs in its own folder, so it runs in EQ_DIR with them
# one folder below. Only exit 0 is a proof.
.PHONY: eq

eq: $(EQ_IN)/stages/ladder.txt $(EQ_IN)/ref.v $(EQ_IN)/routed.v $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; \
	  if [ $$status -eq 0 ]; then echo "PASS routed netlist equals the RTL"; \
	  else echo "FAIL eqcheck exit $$status"; exit 1; fi
