# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tool
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# random start state of the named module, then a four-state comparison
export SBG_SIM  = poppy sim {files} --top {top} --seed {seed} {init} {args}
export SBG_INIT = --two-state=random:{seed} --two-state-module {dut}

# netlist with the kit's cell models, timing checks and path delays off
GATE_SIM_OPTS = -nospecify

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

# macro models are trusted and not judged
export SBG_ELAB = gatesyn lint --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

SYNTH_TOOL = gatesyn
