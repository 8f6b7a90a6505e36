# ============================================================================
# flow.mk : simulator and synthesis commands
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation with cocotb
# ----------------------------------------------------------------------------
# Arguments: toplevel, sources, seed, extra options. The run stops at the first
# $error, so that a failing checker ends the simulation inside the test that
# tripped it. Otherwise cocotb would still report that test as passed. The
# simulator builds and runs in one thread, so that a test module is one job
# of the make job limit.
SIM_TIMESCALE := 1ns/1ps

sim_cocotb = poppy sim $(2) --top $(1) --timescale $(SIM_TIMESCALE) \
  --seed $(3) --stop-after-errors 1 --threads 1 --build-threads 1 $(4) \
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
# Arguments: top, file list, parameters, output folder, kept units, 1 to
# write the reference for the equivalence check, and modules kept with the
# ports of their text. The other settings come from the SYNTH_ variables of
# the Makefile.
synth_run = mkdir -p $(4) && \
  SYNTH_TOP='$(1)' \
  SYNTH_FILELIST='$(abspath $(2))' \
  SYNTH_PARAMS='$(3)' \
  SYNTH_OUT='$(abspath $(4))' \
  SYNTH_UNITS='$(5)' \
  SYNTH_REFERENCE='$(6)' \
  SYNTH_KEPT='$(7)' \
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

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# One unit through the stock OpenROAD-flow-scripts, with the place-and-route
# tool in place of OpenROAD. Arguments: unit, gate netlist, constraints and
# work folder. MAKEFLAGS is cleared to keep the project's variables out of the
# flow.
layout_run = MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) \
  DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) \
  SDC_FILE=$(abspath $(3)) \
  WORK_HOME=$(abspath $(4)) \
  OPENROAD_EXE=$$(command -v laypnr) \
  PRE_FLOORPLAN_TCL=$(abspath tools/modules.tcl) \
  POST_FILLCELL_TCL=$(abspath tools/wiring.tcl) \
  $(if $(PNR_CORES),NUM_CORES=$(PNR_CORES)) \
  > $(4)/flow.log 2>&1 || { tail -n 20 $(4)/flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# A routed netlist against the reference that synthesis wrote. Arguments:
# top, synthesis folder, netlist and work folder. The checker refuses inputs
# in its working folder and paths through links, so they are copied one folder
# below it. Macros are compared at their pins, and only exit 0 passes.
comma       := ,
EQUIV_LIBS   = $(subst ' ','$(comma) ',$(foreach lib,$(SYNTH_LIBS),'$(abspath $(lib))'))

equiv_run = rm -rf $(4) && mkdir -p $(4)/in && \
  cp $(2)/reference.v $(2)/reference.v.boxes $(3) $(4)/in/ && \
  cp -r $(2)/stages $(4)/in/stages && \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/reference.v', 'in/reference.v.boxes']" \
    "  - ['in/$(notdir $(3))', 'in/reference.v.boxes']" \
    "verilog_design1_top: '$(1)'" \
    "verilog_design2_top: '$(1)'" \
    "liberty_files: [$(EQUIV_LIBS)]" \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    "hints: ['in/stages']" \
    "budget_wall_s: $(EQUIV_BUDGET)" \
    "report_json: report.json" \
    "log_file: equiv.log" > $(4)/job.yaml && \
  cd $(4) && eqcheck --config job.yaml > equiv.out 2>&1 || \
  { tail -n 3 equiv.out; exit 1; }

# A netlist whose modules were kept with the ports of their text. Each module
# is proved alone against its RTL, at the parameters of its instance, with the
# kept modules below it as black boxes matched by instance name. Arguments:
# top, file list, parameters, kept modules, netlist and work folder.
equiv_parts_run = rm -rf $(6) && mkdir -p $(6) && \
  $(PYTHON) $(abspath tools/equiv_parts.py) --top $(1) --file-list $(abspath $(2)) \
    $(addprefix --param ,$(3)) --kept $(4) --netlist $(abspath $(5)) --work $(abspath $(6)) \
    $(addprefix --define ,$(SYNTH_DEFINES)) $(addprefix --lib ,$(SYNTH_LIBS)) \
    --budget $(EQUIV_BUDGET) > $(6)/parts.log 2>&1 || \
  { tail -n 5 $(6)/parts.log; exit 1; }

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# Arguments: top, sources and plusargs. The cell models run without their
# timing, so the netlist starts from unknown values with zero delays.
sim_gates = poppy sim -nospecify $(2) --top $(1) --timescale $(SIM_TIMESCALE) $(3)
