# ============================================================================
# synth.mk : synthesis and timing of the whole instance
# ============================================================================

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       = $(PLATFORM_DIR)/lib/NLDM
SYNTH_DIR     = build/synth

SLOW_LIBS  = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
             $(LIB_DIR)/fakeram_256x64.lib \
             $(LIB_DIR)/fakeregfile_64x64.lib

UNITS         = mem job ingest filter markbit stack scanner livebytes reflist ring term
KEPT          = $(UNITS) rst_sync
SYNTH_THREADS ?= 2
SYNTH_OPTS    = $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
             --sdc syn/sbg_top.sdc \
             --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
             --same-polarity \
             --clock-gating --clock-gate-bits $(CLOCK_GATE_BITS)
CLOCK_GATE_BITS ?= 4:0

# Macro Liberty goes last, because the first file sets the time unit. Each
# unit and the reset synchronizer are kept as modules with the ports of their
# text and built in place, so that the equivalence check can take the netlist
# unit by unit. removed.txt
# has a line for each register bit of the text with its fate and reason.
.PHONY: synth synth-units FORCE

synth:
	mkdir -p $(SYNTH_DIR)
	rm -rf $(SYNTH_DIR)/hints $(SYNTH_DIR)/removed.txt
	gatesyn --top sbg_top $(SYNTH_OPTS) --threads $(SYNTH_THREADS) \
	  $(addprefix --keep sbg_,$(KEPT)) --in-place \
	  --hints $(SYNTH_DIR)/hints \
	  --removed $(SYNTH_DIR)/removed.txt \
	  -o $(SYNTH_DIR)/sbg_top.v -f rtl/sbg_top.f \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { grep -E 'ERROR' $(SYNTH_DIR)/synth.log; exit 1; }
	grep -E 'FLOW-040|FLOW-046|SEQ-011' $(SYNTH_DIR)/synth.log | tee $(SYNTH_DIR)/summary.txt
	$(call gate_cells,$(SYNTH_DIR)/sbg_top.v) >> $(SYNTH_DIR)/summary.txt
	tail -n 1 $(SYNTH_DIR)/summary.txt
	awk '!/^#/ && $$2 != "kept"' $(SYNTH_DIR)/removed.txt > $(SYNTH_DIR)/removed_bits.txt
	echo "$$(wc -l < $(SYNTH_DIR)/removed_bits.txt) register bits of the text have no flip-flop" \
	  | tee -a $(SYNTH_DIR)/summary.txt

# Every clock gate must be a library gate cell. The count of gate cells in
# the netlist has to match the count of gate instances that synthesis made.
# The count runs in a subshell, so that a redirection after the call takes
# its whole output.
gate_cells = ( made=$$(grep -cE '^ *[A-Za-z0-9_]+ clockgate' $(1)); \
  cells=$$(grep -cE '^ *ICGx[0-9A-Za-z]*_ASAP7_75t_[RLS] ' $(1)); \
  echo "$$cells clock gate cells of the library, $$made gates made"; \
  test "$$cells" -eq "$$made" || { echo "FAIL a clock gate is not a library gate cell" >&2; exit 1; } )

# one synthesis per unit, then a table of cells, registers, slack and gates
synth-units: $(foreach unit,$(UNITS),$(SYNTH_DIR)/units/$(unit)/summary.txt)
	@( for unit in $(UNITS); do \
	  figures=$$(sed -n "s/.*FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers.*clock of [0-9]* ps is \([^,]*\),.*/\1 \2 \3/p" \
	    $(SYNTH_DIR)/units/$$unit/summary.txt); \
	  test -n "$$figures" || { echo "$$unit: no figure"; exit 1; }; \
	  gates=$$(sed -n 's/.*clock gate cells of the library, \([0-9]*\) gates made.*/\1/p' $(SYNTH_DIR)/units/$$unit/summary.txt); \
	  test -n "$$gates" || { echo "$$unit: no gate count"; exit 1; }; \
	  echo "$$unit $$figures $$gates gates"; \
	done ) > $(SYNTH_DIR)/units.txt; status=$$?; cat $(SYNTH_DIR)/units.txt; exit $$status

$(SYNTH_DIR)/units/%/summary.txt: FORCE
	mkdir -p $(dir $@)
	gatesyn --top sbg_$* $(SYNTH_OPTS) --threads 2 -o $(dir $@)sbg_$*.v \
	  rtl/sbg_pkg.sv -f rtl/common.f -f rtl/sbg_$*.f \
	  > $(dir $@)synth.log 2>&1 || { grep -E 'ERROR' $(dir $@)synth.log; exit 1; }
	grep -E 'FLOW-040|FLOW-046|SEQ-011' $(dir $@)synth.log > $@
	$(call gate_cells,$(dir $@)sbg_$*.v) >> $@
