# ============================================================================
# flow.mk : simulator and synthesis commands
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation with cocotb
# ----------------------------------------------------------------------------
# Arguments: toplevel, sources, seed, extra options. The run stops at the first
# $error, so that a failing checker ends the simulation inside the test that
# tripped it. Otherwise cocotb would still report that test as passed.
SIM_TIMESCALE := 1ns/1ps

sim_cocotb = poppy sim $(2) --top $(1) --timescale $(SIM_TIMESCALE) \
  --seed $(3) --stop-after-errors 1 $(4) \
  -vpi "$$(cocotb-config --lib-name-path vpi icarus)"

# Random start state: arguments are the module and the seed
sim_random_start = --two-state=random:$(2) --two-state-module $(1)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Arguments: top and sources
elab_check = gatesyn lint --top $(1) --rules chip --no-latches --portable $(2)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Arguments: top, file list, parameters, output folder, kept units and 1 to
# write the reference for the equivalence check. The other settings come from
# the SYNTH_ variables of the Makefile.
synth_run = mkdir -p $(4) && \
  SYNTH_TOP='$(1)' \
  SYNTH_FILELIST='$(abspath $(2))' \
  SYNTH_PARAMS='$(3)' \
  SYNTH_OUT='$(abspath $(4))' \
  SYNTH_UNITS='$(5)' \
  SYNTH_REFERENCE='$(6)' \
  SYNTH_DEFINES='$(SYNTH_DEFINES)' \
  SYNTH_LIBS='$(SYNTH_LIBS)' \
  SYNTH_LEFS='$(SYNTH_LEFS)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_SDC='$(abspath $(SYNTH_SDC))' \
  SYNTH_RESET='$(SYNTH_RESET)' \
  SYNTH_THREADS='$(SYNTH_THREADS)' \
  TMPDIR=/tmp \
  gatesyn $(abspath tools/synth.tcl) > $(4)/synth.log 2>&1 || \
  { tail -n 20 $(4)/synth.log; exit 1; }; \
  $(call synth_estimate,$(4))

# The slack of the layout estimate is printed only in the log (FLOW-040)
synth_estimate = sed -n \
  -e 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ps.*/estimated slack \1/p' \
  -e 's/.*\[FLOW-040\].* is missed by \([0-9.]*\) ps.*/estimated slack -\1/p' \
  $(1)/synth.log > $(1)/estimate_slack.rpt
