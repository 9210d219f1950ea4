# ============================================================================
# eq.mk : RTL against the routed netlist in eqcheck, in two proofs
# ============================================================================

include tools/synth.mk

.DEFAULT_GOAL := eq

LAYOUT_RESULTS = build/layout/sbg_top/results/asap7/sbg_top/base
EQ_DIR         = build/eq
EQ_IN          = $(EQ_DIR)/in
EQ_WALL_S     ?= 1800
EQ_THREADS    ?= 2
REF_LIBS       = $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS))

# Each unit, the reset synchronizer included, is held in reset for two clocks.
EQ_RESET_CYCLES = 2
EQ_RESET        = {rst_ni: 0}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# The layout must have started from the netlist that is proved.
$(EQ_IN)/synth.v: build/synth/sbg_top.v $(LAYOUT_RESULTS)/1_2_yosys.v
	mkdir -p $(EQ_IN)
	cmp -s build/synth/sbg_top.v $(LAYOUT_RESULTS)/1_2_yosys.v || \
	  { echo "FAIL the layout did not start from this synthesis netlist"; exit 1; }
	cp build/synth/sbg_top.v $@

# one reference for the whole instance, for its macro pins
$(EQ_IN)/ref.v: build/synth/sbg_top.v
	mkdir -p $(EQ_IN)
	gatesyn ref --top sbg_top $(REF_LIBS) --findings $(EQ_DIR)/findings.txt -o $@ -f rtl/sbg_top.f \
	  > $(EQ_DIR)/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }

$(EQ_IN)/routed.v: $(LAYOUT_RESULTS)/6_final.v
	mkdir -p $(EQ_IN)
	python3 syn/layout/lec_netlist.py $< $@ | tee $(EQ_DIR)/removed.txt

# The hints of the same synthesis run are copied beside the netlists and
# named by the unit jobs. Their stages are netlists of the whole instance, so
# eqcheck leaves them out of a unit job ("ladder left out" in its run log).
# Their head line asks for clock_gates: as_enables. The unit jobs leave that
# key out, so each gate is read as its library cell and the claim stays the
# stronger one.
$(EQ_IN)/hints/hints.lec: build/synth/sbg_top.v
	test -f build/synth/hints/hints.lec || { echo "FAIL synthesis wrote no hints"; exit 1; }
	rm -rf $(EQ_IN)/hints
	mkdir -p $(EQ_IN)
	cp -r build/synth/hints $(EQ_IN)/hints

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
  echo "liberty_files: [$$(sed "s/.*/'&'/" $(EQ_IN)/libs.txt | paste -sd, | sed 's/,/, /g')]"; \
  echo "clock: ['clk_i']"; \
  echo "budget_wall_s: $(EQ_WALL_S)"; \
  echo "threads: $(EQ_THREADS)"

# Where the findings of a reference name x, the netlist may take any value
# there; elsewhere it must agree with every value of an x.
golden_x = $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(1) && echo dont_care || echo free)

# One RTL unit against its module of the synthesis netlist. Registers are
# related from the reset on, so bits that synthesis removed need no partner.
$(EQ_IN)/unit_%.v: build/synth/sbg_top.v
	mkdir -p $(EQ_IN)
	gatesyn ref --top sbg_$* $(REF_LIBS) --findings $(EQ_DIR)/unit_$*.findings -o $@ \
	  rtl/sbg_pkg.sv -f rtl/common.f $(addprefix -f ,$(wildcard rtl/sbg_$*.f)) \
	  > $(EQ_DIR)/unit_$*.ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/unit_$*.ref.log; exit 1; }

# kept for a later run and for review, although nothing else names them
.SECONDARY: $(foreach unit,$(KEPT),$(EQ_IN)/unit_$(unit).v)

$(EQ_DIR)/unit_%.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/unit_%.v $(EQ_IN)/synth.v $(EQ_IN)/hints/hints.lec
	{ echo "input_paths:"; \
	  echo "  - ['in/unit_$*.v', 'in/unit_$*.v.boxes']"; \
	  echo "  - ['in/synth.v', 'in/unit_$*.v.boxes']"; \
	  echo "verilog_design1_top: 'sbg_$*'"; \
	  echo "verilog_design2_top: 'sbg_$*'"; \
	  $(eq_common); \
	  echo "mode: replace"; \
	  echo "golden_x: $(call golden_x,$(EQ_DIR)/unit_$*.findings)"; \
	  echo "coarse_cells: true"; \
	  echo "reset: $(or $(EQ_RESET_$*),$(EQ_RESET))"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/hints']"; \
	  echo "report_json: 'unit_$*.json'"; \
	  echo "log_file: 'unit_$*.log'"; \
	} > $@

# The top-level glue. Its golden is the RTL top level around wrappers that
# hold the units of the netlist, and the candidate is the netlist with the
# same wrapper level, so the units are the same on both sides. The glue's
# own output flops do not pair by name (the reference writes them as one
# word-level cell), so they are compared in mode replace, as in the unit jobs.
$(EQ_IN)/glue.v: $(EQ_IN)/synth.v
	python3 syn/eq/split_units.py $< rtl $(EQ_IN)/split $(KEPT)
	gatesyn ref --top sbg_top $(REF_LIBS) --all-boxes --findings $(EQ_DIR)/glue.findings -o $@ \
	  -f $(EQ_IN)/split/glue.f > $(EQ_DIR)/glue.ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/glue.ref.log; exit 1; }

$(EQ_DIR)/glue.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/glue.v $(EQ_IN)/synth.v
	{ echo "input_paths:"; \
	  echo "  - ['in/glue.v', 'in/glue.v.boxes']"; \
	  echo "  - ['in/split/candidate.v', 'in/glue.v.boxes']"; \
	  echo "verilog_design1_top: 'sbg_top'"; \
	  echo "verilog_design2_top: 'sbg_top'"; \
	  $(eq_common); \
	  echo "mode: replace"; \
	  echo "golden_x: $(call golden_x,$(EQ_DIR)/glue.findings)"; \
	  echo "coarse_cells: true"; \
	  echo "report_json: 'glue.json'"; \
	  echo "log_file: 'glue.log'"; \
	} > $@

# Synthesis netlist against the routed one, register by register.
$(EQ_DIR)/routed.yaml: $(EQ_IN)/libs.txt $(EQ_IN)/ref.v $(EQ_IN)/synth.v $(EQ_IN)/routed.v
	{ echo "input_paths:"; \
	  echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'sbg_top'"; \
	  echo "verilog_design2_top: 'sbg_top'"; \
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
# one folder below. Only exit 0 is a proof. eq-rtl runs every unit and the
# glue, lists each result in rtl.txt, and passes only when all pass.
EQ_RTL_JOBS = $(addprefix unit_,$(KEPT)) glue

.PHONY: eq eq-rtl eq-routed

eq: eq-routed eq-rtl

eq_run = ( cd $(EQ_DIR) && start=$$(date +%s); \
  eqcheck --config $(1).yaml > $(1).run.log 2>&1; status=$$?; \
  seconds=$$(( $$(date +%s) - start )); \
  if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
  echo "$$result $(1) exit $$status $${seconds} s" )

eq-routed: $(EQ_DIR)/routed.yaml
	@$(call eq_run,routed) | tee $(EQ_DIR)/routed.txt
	@grep -q '^PASS' $(EQ_DIR)/routed.txt

eq-rtl: $(foreach job,$(EQ_RTL_JOBS),$(EQ_DIR)/$(job).yaml)
	@rm -f $(EQ_DIR)/rtl.txt
	@for job in $(EQ_RTL_JOBS); do \
	  $(call eq_run,$$job) | tee -a $(EQ_DIR)/rtl.txt; \
	done
	@if grep -q '^FAIL' $(EQ_DIR)/rtl.txt; then echo "FAIL eq-rtl proof"; exit 1; fi
	@echo "PASS eq-rtl proof, $$(grep -c '^PASS' $(EQ_DIR)/rtl.txt) jobs"
