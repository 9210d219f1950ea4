# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tool
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# One thread a run, because the pool already fills every core. A run keeps
# the compiled design in the cache folder for the next run of the same top.
# SBG_SIM_CACHE is set empty for the mutants, each of which is compiled once.
export SBG_SIM_CACHE = --cache $(abspath build/sim_cache)
export SBG_SIM  = poppy sim {files} --top {top} --seed {seed} --threads 1 $$SBG_SIM_CACHE {init} {args}

# random start state of the named module, then a four-state comparison
export SBG_INIT = --two-state=random:{seed} --two-state-module {dut}

# netlist with the kit's cell models, timing checks and path delays off
GATE_SIM_OPTS = -nospecify

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

# Macro models are trusted and not judged. --no-guess makes SV-222 (a signal
# read inside a function, not through an argument) an error, because a
# continuous assignment that calls such a function is not evaluated again when
# the signal changes. --allow GUESS keeps the GUESS-* findings as warnings.
export SBG_ELAB = gatesyn --no-guess --allow GUESS lint --rules chip --no-latches \
                  $(addprefix --ours ,$(MACRO_MODELS))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

SYNTH_TOOL = gatesyn
