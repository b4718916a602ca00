# =============================================================================
# tools.mk : command lines of the simulator and synthesis
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# Compiles and runs in one call, exits 1 on $error or a failed assertion.
# $(1) top, $(2) sources and defines, $(3) seed, $(4) module started from a
# random two-state value, $(5) plusargs
SIM_NAME  := poppy
SIM_RUN    = poppy sim --timescale 1ns/1ps --top $(1) --seed $(3) \
             $(if $(strip $(4)),--two-state=random:$(3) --two-state-module $(strip $(4))) \
             $(2) $(5)
SIM_VERSION = poppy --version

# -----------------------------------------------------------------------------
# Synthesis lint (elab)
# -----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets.
# $(1) top, $(2) sources and defines
CLOCK_GATE ?=
ELAB_RUN   = gatesyn lint --top $(1) --rules chip --no-latches \
             $(if $(CLOCK_GATE),--blackbox $(CLOCK_GATE)) $(2)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# $(1) top, $(2) defines, $(3) output folder
SYNTH_RUN  = mkdir -p $(3) && TMPDIR=/tmp gatesyn tools/synth.tcl $(1) $(3) $(2) 2>&1 | tee $(3)/synth.log; test $${PIPESTATUS[0]} -eq 0

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------
TOOL_VERSIONS = gatesyn --version; laypnr --version; poppy --version; eqcheck --version
