# ============================================================================
# Makefile : lint, test and elaboration checks
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
BUILD_DIR    := build
TEST_DIR     := $(BUILD_DIR)/test
VENV         := $(BUILD_DIR)/venv
VENV_STAMP   := $(VENV)/.installed
PYTHON       ?= python3
JOBS         ?= $(shell nproc)
SEED         ?= 1
TEST_TIMEOUT ?= 600

BUILDS       := small large
TOP_small    := vmd_top
TOP_large    := vmd_top
LIST_small   := rtl/vmd_small.f
LIST_large   := rtl/vmd_large.f
CHECKERS     := dv/checkers.f
INCLUDES     := +incdir+$(CURDIR)/rtl
LINT_WAIVERS := rtl/lint.vlt
MACRO_DEFINE := VMD_USE_MACROS
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.v))

VERILATOR_LINT := verilator --lint-only --quiet -Wall --default-language 1364-2005
SLANG_LINT     := slang --quiet -Wextra -Werror

include tools/flow.mk

# Test modules are the TEST_ variables that the manifest adds
VARIABLES_BEFORE := $(.VARIABLES)
include dv/tests/tests.mk
TEST_NAMES := $(sort $(patsubst TEST_%,%,$(filter TEST_%,$(filter-out $(VARIABLES_BEFORE),$(.VARIABLES)))))

.PHONY: all venv lint test test-one elab clean check

all: lint test elab

# ----------------------------------------------------------------------------
# Job limit and job times
# ----------------------------------------------------------------------------
# A make below another make takes its slots from the job server it inherits,
# so it gets a -j of its own only where none runs. A second -j would open a
# second server and let both run JOBS jobs at once.
jobs_flag = $(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,-j$(JOBS))

# Wall and processor seconds of a job, written to the file given. The recipe
# sets start to the output of date +%s first. The builtin times gives the
# processor time of the commands that the shell has waited for.
job_seconds = times > $(1).tmp; \
  awk -v wall=$$(( $$(date +%s) - start )) 'NR == 2 { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
    printf "wall %d cpu %d\n", wall, user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] + 0.5 }' $(1).tmp > $(1); \
  rm -f $(1).tmp

# Only one thread per simulation, so that a job is one core
JOB_THREADS := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1

# Jobs with a larger time limit are the longer ones, so they start first.
# Arguments: names and the prefix of their scale variables.
TIMEOUT_SCALES := 9 8 7 6 5 4 3 2
long_first = $(foreach scale,$(TIMEOUT_SCALES),$(foreach name,$(1),$(if $(filter $(scale),$($(2)$(name))),$(name)))) \
  $(foreach name,$(1),$(if $(filter $(TIMEOUT_SCALES),$($(2)$(name))),,$(name)))

# ----------------------------------------------------------------------------
# Per-landing checks
# ----------------------------------------------------------------------------
# The jobs of lint, test, coverage, elab, formal and mutants run in one make
# under one limit of JOBS jobs, in the order listed: the short lint and
# elaboration jobs, the mutant proofs, the coverage models, tests and coverage
# runs module by module, longest first, the proofs and the mutant test runs.
# The summaries follow, the test summary last.
CHECK_TARGETS = $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
  $(MUTANT_PROOF_TARGETS) $(COVERAGE_MODEL_TARGETS) \
  $(foreach name,$(TEST_ORDER),run-$(name) coverage-run-$(name)) $(FORMAL_TARGETS) $(MUTANT_TEST_TARGETS)
JOB_TIMES := $(PYTHON) dv/job_times.py

check: $(VENV_STAMP)
	$(test_clean)
	$(coverage_clean)
	$(formal_clean)
	$(mutants_clean)
	start=$$(date +%s); \
	status=0; \
	$(MAKE) --no-print-directory -k $(jobs_flag) $(CHECK_TARGETS) || status=1; \
	echo "jobs done after $$(( $$(date +%s) - start )) s on $$(nproc) cores, load $$(cut -d ' ' -f 1-3 /proc/loadavg)"; \
	echo "---- coverage ----"; \
	$(coverage_summary); \
	echo "---- formal ----"; \
	$(formal_summary); \
	echo "---- mutants ----"; \
	$(mutants_summary); \
	echo "---- jobs ----"; \
	$(JOB_TIMES) $(TEST_DIR) $(COVERAGE_DIR) $(FORMAL_DIR) $(MUTANT_DIR) || status=1; \
	echo "---- test ----"; \
	$(SUMMARY) $(TEST_NAMES) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Python environment
# ----------------------------------------------------------------------------
venv: $(VENV_STAMP)

$(VENV_STAMP): requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/python -m pip install --quiet -r requirements.txt
	touch $@

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

.PHONY: $(addprefix lint-,$(BUILDS))
# Each build is linted twice: with the RAMs in flops, as the tests mostly run
# it, and with the RAMs mapped to the macro models, as synthesis reads it.
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR_LINT) --top-module $(TOP_$*) $(LINT_WAIVERS) -F $(LIST_$*)
	$(SLANG_LINT) --top $(TOP_$*) -F $(LIST_$*)
	$(SLANG_LINT) --top $(TOP_$*) -F $(LIST_$*) -F $(CHECKERS)
	$(VERILATOR_LINT) --top-module $(TOP_$*) $(LINT_WAIVERS) +define+$(MACRO_DEFINE) -F $(LIST_$*) $(MACRO_MODELS)
	$(SLANG_LINT) --top $(TOP_$*) -D $(MACRO_DEFINE) -F $(LIST_$*) $(MACRO_MODELS) -F $(CHECKERS)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A module runs in its own folder, so every path it is given is absolute
test_top     = $(word 1,$(TEST_$(1)))
test_build   = $(word 2,$(TEST_$(1)))
test_extra   = $(wordlist 3,$(words $(TEST_$(1))),$(TEST_$(1)))
test_lists   = $(LIST_$(call test_build,$(1))) $(filter %.f,$(call test_extra,$(1))) $(CHECKERS)
test_sources = $(INCLUDES) $(addprefix -F ,$(abspath $(test_lists))) $(abspath $(filter-out %.f,$(call test_extra,$(1))))
test_start   = $(if $(filter random,$(or $(START),$(START_$(1)))),$(call sim_random_start,$(call test_top,$(1)),$(SEED)))

ifneq ($(TESTCASE),)
ifneq ($(COCOTB_TEST_FILTER),)
$(error set only one of TESTCASE and COCOTB_TEST_FILTER)
endif
endif
TEST_FILTER := $(if $(TESTCASE),(^|\.)$(TESTCASE)$$,$(COCOTB_TEST_FILTER))
SUMMARY     := $(PYTHON) dv/tests/results.py --dir $(TEST_DIR) $(if $(TEST_FILTER),--filtered)

# Modules with a larger time limit start first, the others by build with the
# large build first
TEST_ORDER   := $(strip $(call long_first,$(foreach build,large small unit,$(foreach name,$(TEST_NAMES),$(if $(filter $(build),$(call test_build,$(name))),$(name)))),TIMEOUT_SCALE_))
TEST_TARGETS := $(addprefix run-,$(TEST_ORDER))

# Old results go first, so that a module that fails to start is never read
# from an earlier run.
test_clean = rm -rf $(addprefix $(TEST_DIR)/,$(TEST_NAMES))

test: $(VENV_STAMP)
	$(test_clean)
	$(if $(TEST_NAMES),$(MAKE) --no-print-directory -k $(jobs_flag) $(TEST_TARGETS) || true)
	$(SUMMARY) $(TEST_NAMES)

test-one: $(VENV_STAMP)
	$(if $(filter $(T),$(TEST_NAMES)),,$(error T must name a module of dv/tests/tests.mk))
	rm -rf $(TEST_DIR)/$(T)
	$(MAKE) --no-print-directory run-$(T) || true
	$(SUMMARY) $(T)

.PHONY: $(addprefix run-,$(TEST_NAMES))
$(addprefix run-,$(TEST_NAMES)): run-%: $(VENV_STAMP)
	@rm -rf $(TEST_DIR)/$*
	@mkdir -p $(TEST_DIR)/$*
	@case "$(call test_build,$*)" in small|large|unit) ;; \
	  *) echo "TEST_$* names no build of small, large or unit" | tee $(TEST_DIR)/$*/sim.log; exit 1 ;; esac
	@echo "run $*"
	@start=$$(date +%s); \
	export PATH="$(abspath $(VENV))/bin:$$PATH" \
	  PYTHONPATH="$(abspath dv/model):$(abspath dv/tests)" \
	  COCOTB_TEST_MODULES=test_$* \
	  COCOTB_TOPLEVEL=$(call test_top,$*) \
	  COCOTB_RESULTS_FILE=results.xml \
	  COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_TEST_FILTER="$(TEST_FILTER)" \
	  PYGPI_PYTHON_BIN=$(abspath $(VENV))/bin/python \
	  $(JOB_THREADS); \
	export GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)"; \
	cd $(TEST_DIR)/$*; \
	status=0; \
	timeout --kill-after=10 $$(( $(TEST_TIMEOUT) * $(or $(TIMEOUT_SCALE_$*),1) )) \
	  $(call sim_cocotb,$(call test_top,$*),$(call test_sources,$*),$(SEED),$(call test_start,$*)) \
	  > sim.log 2>&1 || status=$$?; \
	echo $$status > status; \
	$(call job_seconds,seconds)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

.PHONY: $(addprefix elab-,$(BUILDS))
$(addprefix elab-,$(BUILDS)): elab-%:
	$(call elab_check,$(TOP_$*),-F $(LIST_$*))

# ----------------------------------------------------------------------------
# Full 4,096-atom steps on both builds, outside the per-landing tests
# ----------------------------------------------------------------------------
# The orthorhombic box and the two skewed boxes, whole and divided into
# regions with halo export and import, built on the block from cell lists and
# spread to the charge grid, every case named *full_box*. A module
# runs two full steps, which takes longer than the per-module limit of the
# per-landing tests. The mixed random rings add nine seeds and the large
# build's fault ring here.
FULL_TESTS   := top_step top_step_large top_triclinic_step top_triclinic_large \
                top_halo_decomp top_halo_decomp_large top_build_full top_build_full_large \
                top_build_decomp_large top_spread_full top_spread_full_large top_groups_full \
                top_groups_full_large top_mix top_mix_faults top_mix_faults_large
FULL_JOBS    ?= $(JOBS)
FULL_TIMEOUT ?= 3600

.PHONY: test-full
test-full: $(VENV_STAMP)
	rm -rf $(addprefix $(TEST_DIR)/,$(FULL_TESTS))
	VMD_FULL_BOX=1 $(MAKE) --no-print-directory -k -j$(FULL_JOBS) $(addprefix run-,$(FULL_TESTS)) \
	  COCOTB_TEST_FILTER=full_box TEST_TIMEOUT=$(FULL_TIMEOUT) || true
	$(PYTHON) dv/tests/results.py --dir $(TEST_DIR) --filtered $(FULL_TESTS)

# ----------------------------------------------------------------------------
# Cycle model of list dealing and gather scheduling
# ----------------------------------------------------------------------------
.PHONY: sched-model
sched-model: $(VENV_STAMP)
	PYTHONPATH=$(abspath dv/model) $(VENV)/bin/python dv/model/sched_cycle_model.py

# Lane-slot rate of the list builder walk
.PHONY: build-model
build-model: $(VENV_STAMP)
	PYTHONPATH=$(abspath dv/model) $(VENV)/bin/python dv/model/build_walk_rate.py

clean:
	rm -rf $(TEST_DIR)

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
include formal/formal.mk

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
include dv/mutants/mutants.mk

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
include dv/coverage.mk

# ----------------------------------------------------------------------------
# Synthesis, outside the per-landing checks
# ----------------------------------------------------------------------------
# A design is a build (small, large) or one unit of a build, named
# <build>-<module> (large-vmd_force_pipe). Its folder $(call synth_dir,NAME)
# holds netlist.v, the stages/ folder that guides the equivalence check, for a
# unit also reference.v with reference.v.boxes, and the reports that
# syn/synth_report.py checks and sums up into summary.txt. Layout reads
# $(call synth_netlist,NAME) with the constraints SYNTH_SDC. A build is
# synthesized flat, which gives the netlist and the timing that decides, and a
# second time with its units kept apart (<build>-apart), which only gives the
# table of cells per unit. Synthesis estimates a design with kept units by a
# coarser timing of the whole, which gave 160 ps less slack on the small build.
SYNTH_DIR      := $(BUILD_DIR)/synth
SYNTH_SDC      := syn/vmd.sdc
SYNTH_THREADS  ?= $(JOBS)
SYNTH_RESET    := rst_n
SYNTH_DEFINES  := $(MACRO_DEFINE)
SYNTH_PLATFORM  = $(FLOW_HOME)/platforms/asap7
SYNTH_MACROS   := $(basename $(notdir $(MACRO_MODELS)))
SYNTH_REPORT    = $(PYTHON) syn/synth_report.py

synth_dir     = $(SYNTH_DIR)/$(1)
synth_netlist = $(SYNTH_DIR)/$(1)/netlist.v
synth_stages  = $(SYNTH_DIR)/$(1)/stages

# Slow corner (SS, RVT) and barred cells as the platform sets them for layout.
# The macros come last because the first Liberty file sets the time unit.
platform_value = $(shell printf 'print:\n\t@echo "$$(%s)"\n' $(1) | env -u MAKEFLAGS \
  $(MAKE) --no-print-directory -s -f $(SYNTH_PLATFORM)/config.mk -f - \
  PLATFORM_DIR=$(SYNTH_PLATFORM) print)

SYNTH_LIBS     = $(call platform_value,WC_NLDM_LIB_FILES) \
                 $(foreach name,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lib/NLDM/$(name).lib)
SYNTH_LEFS     = $(call platform_value,TECH_LEF) $(call platform_value,SC_LEF) \
                 $(foreach name,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(name).lef)
SYNTH_DONT_USE = $(call platform_value,DONT_USE_CELLS)

synth_platform_check = $(if $(wildcard $(SYNTH_PLATFORM)/config.mk),,\
  $(error $(SYNTH_PLATFORM)/config.mk is missing, so FLOW_HOME must name the flow folder of OpenROAD-flow-scripts))

# Units of vmd_top, the parameters of each build and those each unit takes
SYNTH_UNITS := vmd_regs vmd_desc_engine vmd_dma vmd_list_streamer vmd_gather_sched \
               vmd_atom_store vmd_force_pipe vmd_scatter vmd_reduce vmd_halo_import \
               vmd_list_builder vmd_spread

SYNTH_PARAMS_small := NUM_PIPES=4 NUM_BANKS=8 MAX_ATOMS=4096
SYNTH_PARAMS_large := NUM_PIPES=16 NUM_BANKS=32 MAX_ATOMS=16384

UNIT_PARAMS_vmd_regs          := NUM_PIPES NUM_BANKS MAX_ATOMS
UNIT_PARAMS_vmd_desc_engine   := NUM_PIPES NUM_BANKS MAX_ATOMS
UNIT_PARAMS_vmd_dma           :=
UNIT_PARAMS_vmd_list_streamer := NUM_PIPES
UNIT_PARAMS_vmd_gather_sched  := NUM_PIPES NUM_BANKS
UNIT_PARAMS_vmd_atom_store    := NUM_PIPES NUM_BANKS
UNIT_PARAMS_vmd_force_pipe    :=
UNIT_PARAMS_vmd_scatter       := NUM_PIPES NUM_BANKS
UNIT_PARAMS_vmd_reduce        := NUM_PIPES
UNIT_PARAMS_vmd_halo_import   :=
UNIT_PARAMS_vmd_list_builder  := NUM_BANKS MAX_ATOMS
UNIT_PARAMS_vmd_spread        := NUM_BANKS

unit_build  = $(word 1,$(subst -, ,$(1)))
unit_module = $(word 2,$(subst -, ,$(1)))
unit_params = $(filter $(addsuffix =%,$(UNIT_PARAMS_$(call unit_module,$(1)))),$(SYNTH_PARAMS_$(call unit_build,$(1))))

SYNTH_UNIT_NAMES := $(foreach build,$(BUILDS),$(addprefix $(build)-,$(SYNTH_UNITS)))

.PHONY: synth $(addprefix synth-,$(BUILDS) $(SYNTH_UNIT_NAMES)) \
        $(addprefix synth-run-,$(BUILDS) $(SYNTH_UNIT_NAMES)) $(addprefix synth-units-,$(BUILDS))

# Both builds run one after the other, because the large one alone takes 9 GB
synth:
	status=0; \
	$(MAKE) --no-print-directory -k -j1 $(foreach build,$(BUILDS),synth-run-$(build) synth-run-$(build)-apart) || status=1; \
	$(SYNTH_REPORT) $(addprefix $(SYNTH_DIR)/,$(BUILDS)) --units $(addprefix $(SYNTH_DIR)/,$(addsuffix -apart,$(BUILDS))) || status=1; \
	exit $$status

$(addprefix synth-,$(BUILDS)): synth-%: synth-run-% synth-run-%-apart
	$(SYNTH_REPORT) $(call synth_dir,$*) --units $(call synth_dir,$*-apart)

$(addprefix synth-,$(SYNTH_UNIT_NAMES)): synth-%: synth-run-%
	$(SYNTH_REPORT) $(call synth_dir,$*)

$(addprefix synth-units-,$(BUILDS)): synth-units-%:
	status=0; \
	$(MAKE) --no-print-directory -k $(addprefix synth-run-$*-,$(SYNTH_UNITS)) || status=1; \
	$(SYNTH_REPORT) $(addprefix $(SYNTH_DIR)/$*-,$(SYNTH_UNITS)) || status=1; \
	exit $$status

$(addprefix synth-run-,$(BUILDS)): synth-run-%:
	$(synth_platform_check)
	rm -rf $(call synth_dir,$*)
	$(call synth_run,$(TOP_$*),$(LIST_$*),,$(call synth_dir,$*),,0)

.PHONY: $(addprefix synth-run-,$(addsuffix -apart,$(BUILDS)))
$(addprefix synth-run-,$(addsuffix -apart,$(BUILDS))): synth-run-%-apart:
	$(synth_platform_check)
	rm -rf $(call synth_dir,$*-apart)
	$(call synth_run,$(TOP_$*),$(LIST_$*),,$(call synth_dir,$*-apart),$(SYNTH_UNITS),0)

$(addprefix synth-run-,$(SYNTH_UNIT_NAMES)): synth-run-%:
	$(synth_platform_check)
	rm -rf $(call synth_dir,$*)
	$(call synth_run,$(call unit_module,$*),$(LIST_$(call unit_build,$*)),$(call unit_params,$*),$(call synth_dir,$*),,1)

# ----------------------------------------------------------------------------
# Sign-off: unit layouts, equivalence and gate-level simulation
# ----------------------------------------------------------------------------
# Every unit is synthesized alone with the block's constraints and laid out
# from pnr/config.mk with the small build's parameters. The scatter unit keeps
# half of its banks, which bounds the layout run and leaves every bank path
# in place. A unit named <build>-<module> takes that build's file list and
# parameters instead (large-vmd_gather_sched).
PNR_DIR       := $(BUILD_DIR)/pnr
PNR_UNITS     := vmd_force_pipe vmd_list_streamer vmd_scatter vmd_dma vmd_atom_store \
                 vmd_desc_engine vmd_gather_sched large-vmd_gather_sched vmd_regs vmd_reduce \
                 vmd_halo_import vmd_list_builder vmd_spread
PNR_JOBS      ?= 2

# Budget of one proof, for a unit with kept modules that of each module
EQUIV_BUDGET  ?= 5400

PNR_PARAMS_vmd_scatter := NUM_PIPES=4 NUM_BANKS=4
PNR_SIZE_vmd_scatter   := 4 banks

# The force pipeline keeps its sub-modules, with the ports of their text,
# through synthesis and layout, so that each is proved alone
PNR_KEPT_vmd_force_pipe := vmd_pipe_geom vmd_kernel_lane vmd_kernel_lane_step vmd_pipe_kmul \
                           vmd_pipe_force vmd_pipe_virial vmd_pipe_isum vmd_pipe_acc64 \
                           vmd_pipe_lanesum vmd_pipe_delay vmd_pipe_groups vmd_type_table \
                           vmd_ram_1rw

pnr_module = $(lastword $(subst -, ,$(1)))
pnr_build  = $(if $(findstring -,$(1)),$(call unit_build,$(1)),small)
pnr_params = $(or $(PNR_PARAMS_$(1)),$(call unit_params,$(call pnr_build,$(1))-$(call pnr_module,$(1))))
pnr_size   = $(or $(PNR_SIZE_$(1)),$(call pnr_build,$(1)) build)
pnr_routed = $(PNR_DIR)/$(1)/results/asap7/$(call pnr_module,$(1))/base/6_final.v

.PHONY: pnr equiv $(addprefix pnr-,$(PNR_UNITS)) $(addprefix equiv-,$(PNR_UNITS))

pnr:
	status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) pnr/check_layout.py --dir $(PNR_DIR) $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) equiv || status=1; \
	exit $$status

# The layout sets VMD_LAYOUT, which times the reset once the placer has
# buffered its net and adds the clock tree to the port delays. The run time
# covers synthesis and layout.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	echo "$(call pnr_size,$*)" > $(PNR_DIR)/$*/size.txt
	start=$$(date +%s); \
	status=0; \
	( $(call synth_run,$(call pnr_module,$*),$(LIST_$(call pnr_build,$*)),$(call pnr_params,$*),$(PNR_DIR)/$*/synth,,1,$(PNR_KEPT_$*)) && \
	  VMD_LAYOUT=1 $(call layout_run,$(call pnr_module,$*),$(PNR_DIR)/$*/synth/netlist.v,$(SYNTH_SDC),$(PNR_DIR)/$*) ) \
	  || status=1; \
	echo "seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/runtime.txt; \
	exit $$status

equiv: $(addprefix equiv-,$(PNR_UNITS))

$(addprefix equiv-,$(PNR_UNITS)): equiv-%:
	start=$$(date +%s); \
	status=0; \
	( $(if $(PNR_KEPT_$*),\
	  $(call equiv_parts_run,$(call pnr_module,$*),$(LIST_$(call pnr_build,$*)),$(call pnr_params,$*),$(PNR_KEPT_$*),$(call pnr_routed,$*),$(PNR_DIR)/$*/equiv),\
	  $(call equiv_run,$(call pnr_module,$*),$(PNR_DIR)/$*/synth,$(call pnr_routed,$*),$(PNR_DIR)/$*/equiv)) ) || status=1; \
	echo "equivalence $* $$([ $$status = 0 ] && echo proved || echo failed) in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The small build's netlist runs the gate-level testbench on the kit's cell
# models and the macro models: reset from unknown values, then a short step
# whose stored forces and trailer are compared with the model.
GATES_DIR     := $(BUILD_DIR)/gates
GATES_TIMEOUT ?= 7200
GATES_CASE     = PYTHONPATH="$(abspath dv/model):$(abspath dv/tests)" $(VENV)/bin/python dv/tests/gates_case.py
GATE_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SOURCES   = $(GATE_CELLS) $(abspath $(wildcard rtl/macros/*.v)) \
                 $(abspath $(call synth_netlist,small)) $(abspath dv/tests/hdl/tb_gates.sv)

.PHONY: gates
gates: $(VENV_STAMP)
	$(MAKE) --no-print-directory synth-run-small
	rm -rf $(GATES_DIR)
	mkdir -p $(GATES_DIR)
	$(GATES_CASE) inputs $(GATES_DIR)
	start=$$(date +%s); \
	status=0; \
	cd $(GATES_DIR); \
	timeout --kill-after=10 $(GATES_TIMEOUT) \
	  $(call sim_gates,tb_gates,$(GATE_SOURCES),+CASE_DIR=$(abspath $(GATES_DIR))) \
	  > sim.log 2>&1 || status=$$?; \
	echo "gate-level simulation: exit $$status after $$(( $$(date +%s) - start )) s"; \
	exit $$status
	$(GATES_CASE) check $(GATES_DIR)
