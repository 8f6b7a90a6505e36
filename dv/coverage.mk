# ============================================================================
# coverage.mk : line and branch coverage under Verilator
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
COVERAGE_DIR        := $(BUILD_DIR)/coverage
COVERAGE_MIN        ?= 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_REPORT     := $(PYTHON) dv/coverage_report.py

# Limit of each step of a model build. The macro model took 24 minutes on a
# loaded machine.
COVERAGE_TIMEOUT    ?= 5400

# -O1 compiles the large build in half the time of the default -Os, and the
# model runs faster as well. Code that runs once at start-up is compiled
# without optimization, because the symbol and coverage tables of a model with
# every signal public take ten times as long at -O1.
COVERAGE_OPTIMIZE  := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# A unit model runs for seconds, so its own code is compiled without
# optimization. The runtime keeps the level of the top-level models, so that
# ccache compiles it once for all models. The force pipe and scatter runs
# spend their time in the model and take two to three times as long at -O0,
# so they keep -O1.
COVERAGE_OPTIMIZE_unit       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_OPTIMIZE_force_pipe := $(COVERAGE_OPTIMIZE)
COVERAGE_OPTIMIZE_scatter    := $(COVERAGE_OPTIMIZE)
coverage_optimize = $(or $(COVERAGE_OPTIMIZE_$(1)),$(COVERAGE_OPTIMIZE_$(call test_build,$(1))),$(COVERAGE_OPTIMIZE))

# Every model compiles the same Verilator runtime, which ccache then compiles
# only once. It is used where installed and changes only the build time.
COVERAGE_CCACHE    := $(if $(shell command -v ccache),OBJCACHE=ccache)

# Verilation runs in one thread, so that a model build is one job until its
# compile, whose make takes further slots from the job server. The C++ files
# are joined into about eight of fast and eight of slow code, because every
# file loads the precompiled header of all the model's classes. The small
# build has some 640 files and a header of 100 MB, and it compiles in a third
# of the time when grouped. Grouping leaves the model's code as it was.
COVERAGE_GROUPS    := 8
COVERAGE_VERILATOR := verilator --cc --exe --vpi --prefix Vtop -o Vtop --verilate-jobs 1 \
  --output-groups $(COVERAGE_GROUPS) --compiler-include $(abspath dv/coverage_assert.h) \
  --assert --coverage-line --coverage-user --x-assign unique --x-initial unique \
  --timescale $(SIM_TIMESCALE) -Wno-fatal -Wno-lint -Wno-style

# Every assertion check of a model first asks the runtime, by a call that the
# compiler cannot inline, whether it is enabled. The calls are rewritten to an
# inline template of dv/coverage_assert.h, which reads the same state of the
# context.
COVERAGE_ASSERT_INLINE := sed -i -e 's/vlSymsp->_vm_contextp__->assertCtlGet(\(VerilatedAssertCtlQuery::[A-Z_]*\), \([0-9]*\), \([0-9]*\))/VmdAssertControl::get<\1, \2, \3>(vlSymsp->_vm_contextp__)/g'

# Modules with the same toplevel and sources share one model, named after the
# first of them. A module with access of its own has a model of its own.
coverage_same  = $(if $(COVERAGE_ACCESS_$(2)),,$(if $(filter-out $(TEST_$(1)),$(TEST_$(2)))$(filter-out $(TEST_$(2)),$(TEST_$(1))),,$(2)))
coverage_model = $(if $(COVERAGE_ACCESS_$(1)),$(1),$(firstword $(foreach other,$(TEST_NAMES),$(call coverage_same,$(1),$(other)))))

# Tests of the whole block drive only its ports. Its inner signals stay
# private and its modules apart, which shrinks the C++ of the large build to
# a third, so that it compiles in minutes. The few inner signals and scopes
# that the halo and macro modules of the small build reach are made public by
# COVERAGE_PUBLIC. A unit test reads the signals of its toplevel, which are
# all that its model makes public. The unit models stay inlined, because the
# random start state of a signal is drawn from a hash of its scope and name,
# which a model with its modules apart would change. A module that needs other
# access sets COVERAGE_ACCESS_<name> and gets a model of its own.
COVERAGE_PUBLIC := $(abspath dv/coverage_public.vlt)
coverage_access = $(or $(COVERAGE_ACCESS_$(1)),$(if $(filter unit,$(call test_build,$(1))),--public-depth 1,\
  --public-depth 1 -fno-inline $(if $(filter small,$(call test_build,$(1))),$(COVERAGE_PUBLIC))))

# Unit modules that reach below their toplevel
COVERAGE_ACCESS_regs                      := --public-depth 2
COVERAGE_ACCESS_desc_engine               := --public-depth 3
COVERAGE_ACCESS_scatter                   := --public-depth 2
COVERAGE_ACCESS_list_builder_filter       := --public-flat-rw
COVERAGE_ACCESS_list_builder_filter_large := --public-flat-rw
COVERAGE_ACCESS_prim_ram_1rw              := --public-flat-rw
COVERAGE_ACCESS_prim_ram_1r1w             := --public-flat-rw
COVERAGE_ACCESS_prim_ram_1rw_macros       := --public-flat-rw
COVERAGE_ACCESS_prim_ram_1r1w_macros      := --public-flat-rw

# Random start state drawn from SEED
coverage_start  = $(if $(filter random,$(or $(START),$(START_$(1)))),+verilator+rand+reset+2 +verilator+seed+$(SEED))

COVERAGE_MODELS := $(sort $(foreach name,$(TEST_NAMES),$(call coverage_model,$(name))))

# The models start first, the large build first because it takes longest to
# compile, and the runs follow in the order of the tests
COVERAGE_MODEL_ORDER   := $(foreach build,large small unit,$(foreach name,$(COVERAGE_MODELS),$(if $(filter $(build),$(call test_build,$(name))),$(name))))
COVERAGE_MODEL_TARGETS := $(addprefix coverage-model-,$(COVERAGE_MODEL_ORDER))
COVERAGE_RUN_TARGETS   := $(addprefix coverage-run-,$(TEST_ORDER))

.PHONY: coverage
.PHONY: $(addprefix coverage-model-,$(COVERAGE_MODELS)) $(addprefix coverage-run-,$(TEST_NAMES))

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Failed tests and a low figure both fail the target, but the coverage report
# is still written first. The summary sets status in the recipe that runs it.
coverage_clean = rm -rf $(COVERAGE_DIR)

coverage_summary = \
  $(PYTHON) dv/tests/results.py --dir $(COVERAGE_DIR) $(TEST_NAMES) || status=1; \
  $(COVERAGE_REPORT) --dir $(COVERAGE_DIR) --root $(CURDIR) --exclusions $(COVERAGE_EXCLUSIONS) \
    --minimum $(COVERAGE_MIN) $(TEST_NAMES) || status=1

coverage: $(VENV_STAMP)
	$(coverage_clean)
	$(if $(TEST_NAMES),$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(jobs_flag) \
	  $(COVERAGE_MODEL_TARGETS) $(COVERAGE_RUN_TARGETS) || true)
	status=0; \
	$(coverage_summary); \
	exit $$status

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
# A model that fails to build leaves its status for the runs to report.
$(addprefix coverage-model-,$(COVERAGE_MODELS)): coverage-model-%: $(VENV_STAMP)
	@rm -rf $(COVERAGE_DIR)/model_$*
	@mkdir -p $(COVERAGE_DIR)/model_$*
	@echo "build $*"
	@start=$$(date +%s); \
	export PATH="$(abspath $(VENV))/bin:$$PATH" CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache; \
	cd $(COVERAGE_DIR)/model_$*; \
	library="$$(cocotb-config --lib-dir)"; \
	status=0; \
	{ timeout $(COVERAGE_TIMEOUT) $(COVERAGE_VERILATOR) -Mdir obj --top-module $(call test_top,$*) $(call coverage_access,$*) \
	    -LDFLAGS "-Wl,-rpath,$$library -L$$library -lcocotbvpi_verilator" \
	    $(call test_sources,$*) "$$(cocotb-config --share)/lib/verilator/verilator.cpp" && \
	  $(COVERAGE_ASSERT_INLINE) obj/Vtop*.cpp && \
	  timeout $(COVERAGE_TIMEOUT) $(MAKE) --no-print-directory -C obj -f Vtop.mk $(call coverage_optimize,$*) $(COVERAGE_CCACHE); } \
	  > build.log 2>&1 || status=$$?; \
	rm -f obj/*.o obj/*.gch; \
	echo $$status > status; \
	$(call job_seconds,seconds)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
$(foreach name,$(TEST_NAMES),$(eval coverage-run-$(name): coverage-model-$(call coverage_model,$(name))))

$(addprefix coverage-run-,$(TEST_NAMES)): coverage-run-%:
	@rm -rf $(COVERAGE_DIR)/$*
	@mkdir -p $(COVERAGE_DIR)/$*
	@echo "coverage run $*"
	@start=$$(date +%s); \
	model=$(abspath $(COVERAGE_DIR)/model_$(call coverage_model,$*)); \
	if [ "$$(cat $$model/status)" != 0 ]; then \
	  echo "model failed to build, see $$model/build.log" > $(COVERAGE_DIR)/$*/sim.log; \
	  cp $$model/status $(COVERAGE_DIR)/$*/status; \
	  exit 0; \
	fi; \
	export PATH="$(abspath $(VENV))/bin:$$PATH" \
	  PYTHONPATH="$(abspath dv/model):$(abspath dv/tests)" \
	  COCOTB_TEST_MODULES=test_$* \
	  COCOTB_TOPLEVEL=$(call test_top,$*) \
	  COCOTB_RESULTS_FILE=results.xml \
	  COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_TRUST_INERTIAL_WRITES=1 \
	  PYGPI_PYTHON_BIN=$(abspath $(VENV))/bin/python \
	  $(JOB_THREADS); \
	export GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)"; \
	cd $(COVERAGE_DIR)/$*; \
	status=0; \
	timeout --kill-after=10 $$(( $(TEST_TIMEOUT) * $(or $(TIMEOUT_SCALE_$*),1) )) $$model/obj/Vtop $(call coverage_start,$*) \
	  > sim.log 2>&1 || status=$$?; \
	echo $$status > status; \
	$(call job_seconds,seconds)
