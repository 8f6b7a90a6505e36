# ============================================================================
# formal.mk : proof jobs of the formal target
# ============================================================================

FORMAL_DIR     ?= $(or $(BUILD_DIR),build)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS    ?= $(or $(JOBS),$(shell nproc))

# Job and task of each proof, as <sby file>-<task>
FORMAL_RUNS := \
  vmd_gather_sched-grant_p2 \
  vmd_gather_sched-credit_p2 \
  vmd_gather_sched-bound_p2 \
  vmd_gather_sched-cover_p2 \
  vmd_gather_sched-grant_p4 \
  vmd_gather_sched-credit_p4 \
  vmd_gather_sched-bound_p4 \
  vmd_gather_sched-cover_p4 \
  vmd_accum_bank-prove \
  vmd_accum_bank-cover \
  vmd_desc_engine-prove \
  vmd_desc_engine-seq \
  vmd_scatter-queue_b2 \
  vmd_scatter-queue_b4 \
  vmd_scatter-cover_b2 \
  vmd_list_builder_pack-capacity_b4 \
  vmd_list_builder_pack-entries_b4 \
  vmd_spread-bank_b8 \
  vmd_spread-hold_b8 \
  vmd_spread_calc-flow \
  vmd_spread_calc-operands \
  vmd_spread_calc-cover \
  vmd_spread_weights-weights \
  vmd_spread_weights-bounds \
  vmd_spread_weights-cover \
  vmd_spread_prod-row_bound \
  vmd_spread_prod-point_bound \
  vmd_spread_prod-row_value \
  vmd_spread_prod-point_value \
  vmd_spread_prod-rows \
  vmd_spread_prod-column_0 \
  vmd_spread_prod-column_1 \
  vmd_spread_prod-column_2 \
  vmd_spread_prod-column_3 \
  vmd_spread_prod-cover \
  vmd_pipe_groups-sums \
  vmd_pipe_groups-total \
  vmd_pipe_groups-cover

# A run with a larger time limit starts first. SymbiYosys takes a slot of the
# job server for each solver process beyond the first, such as the induction
# beside the base case of a proof.
FORMAL_TARGETS = $(addprefix formal-,$(call long_first,$(FORMAL_RUNS),FORMAL_TIMEOUT_SCALE_))

# Runs that need more than FORMAL_TIMEOUT for three times their time in a
# full run of the check target
FORMAL_TIMEOUT_SCALE_vmd_gather_sched-grant_p4 := 2
FORMAL_TIMEOUT_SCALE_vmd_gather_sched-bound_p4 := 2

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

# Only an exit status of zero is a pass. A failed, undecided or timed-out
# proof, or one that never wrote its status, fails the target. The summary
# sets status in the recipe that runs it.
formal_clean = rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)

formal_summary = \
  for run in $(FORMAL_RUNS); do \
    result=$$(cat $(FORMAL_DIR)/$$run.result 2>/dev/null || echo MISSING); \
    printf '%-28s %s\n' $$run "$$result"; \
    [ "$$result" = PASS ] || status=1; \
  done

formal:
	$(formal_clean)
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k \
	  $(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) $(FORMAL_TARGETS) || true
	@status=0; \
	$(formal_summary); \
	exit $$status

$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@echo "prove $*"
	@start=$$(date +%s); \
	out=$(abspath $(FORMAL_DIR)); \
	job=$(word 1,$(subst -, ,$*)); \
	task=$(word 2,$(subst -, ,$*)); \
	status=0; \
	cd formal && timeout --kill-after=10 $$(( $(FORMAL_TIMEOUT) * $(or $(FORMAL_TIMEOUT_SCALE_$*),1) )) \
	  sby -f -d $$out/$* $$job.sby $$task > $$out/$*.log 2>&1 || status=$$?; \
	case $$status in \
	  0) result=PASS ;; \
	  2) result=FAIL ;; \
	  4) result=UNKNOWN ;; \
	  8 | 124 | 137) result=TIMEOUT ;; \
	  *) result="ERROR ($$status)" ;; \
	esac; \
	echo "$$result" > $$out/$*.result; \
	$(call job_seconds,$$out/$*.seconds)
