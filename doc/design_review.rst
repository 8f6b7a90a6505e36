.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

#########################
Villena-MDA Design Review
#########################

1. Method
=========

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. They worked concrete cases
through it step by step (operations that meet on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets. A second
review of the plan followed with five further cases. Each finding below gives
the failing case, its severity, the fix and the test or run that covers it.
The microarchitecture and interface specifications already contain every fix.
The plan for triclinic boxes was reviewed in the same way before its design
work, with cases worked through the geometry and checked against a search of
the 27 neighbouring images.
The plan for halo export and import was reviewed in the same way, with cases
worked through the descriptor engine, the shared read slots, the scatter unit
and the error rules.
The plan for on-chip neighbor-list generation was reviewed in the same way,
with a normal build and run, grid edges, rows that wrap in x, the minimum
periodic grid, open axes, a two-region split, the error rules and the rate
budget worked through it.
The plan for charge spreading was reviewed in the same way, with the
arithmetic at the limits of every field, a spread beside runs, imports and
builds, two spreads in one ring, error stops and aborts worked through it.
The plan for per-group accumulators was reviewed in the same way, with a
normal step with groups, two overlapped runs with ``groups`` set on one and
clear on the other, STORE_GROUPS beside runs, spreads, errors, aborts and
resets, and the ordering rules of the earlier features worked through it.
Faults found later by the testbench in a design that had passed its review
are given in section 9.

2. First review
===============

The findings of the first review are given in the following table.

.. table:: First review

   =====  ============================================================  ========  =================================================================  ============================================================================
   Case   Failing case                                                  Severity  Fix                                                                Covered by
   =====  ============================================================  ========  =================================================================  ============================================================================
   DR-1   abort with open lists leaks scatter credits, next list hangs  high      drain closes open lists with list-end bubbles, waits for credits   top_abort abort_mid_list_then_step; scheduler checker credits home when idle
   DR-2   RUN B overtakes STORE X clear=1 and loses its forces          high      RUN_PAIRS overlaps only a directly preceding RUN_PAIRS             top_overlap store_between_runs; desc_engine test_store_waits_for_runs
   DR-3   overlapping runs share one sampled register set               high      two run register sets, run tag on every entry and pair             top_overlap run_registers_per_run; desc_engine test_run_registers
   DR-4   doorbell written during the abort drain is lost               high      ring pointers reset at the abort write, writes kept and honoured   top_abort abort_then_new_ring_at_once; desc_engine test_abort_with_doorbell
   DR-5   reset leaves energy and virial partials stale                 high      every sum, flag and counter reset, accumulator sweep after reset   top_reset reset_mid_run_then_step; reduce test_reset_mid_collect
   DR-6   i register overwritten while the previous list is in flight   high      i type and charge carried per pair, two i registers by list tag    top_overlap alternating_i_types; force_pipe test_alternating_lists
   DR-7   list-end mark on the final entry although issue is reordered  high      mark on the pair whose issue leaves the list with nothing left     gather_sched final_entry_first; top-level zero-sum checks; formal proofs
   DR-8   window starts every list empty and loses 6 to 8%              medium    windows refilled 8 wide, holding two consecutive lists             top_step step_reduced_box and top_step_large; make sched-model
   DR-9   two-pass allocator misses 2.5 ns, one pass estimated at 84%   high      one registered pass, oldest entries first, cycle model             make sched-model (90.5% large build); top_step_large step_reduced_box_large
   DR-10  memory table did not map onto the ASAP7 macros                medium    memory table restated in macro terms, tiling in the RAM wrapper    prim_ram_1rw_macros, prim_ram_1r1w_macros (tiles checked by name)
   DR-11  48- and 64-bit accumulate loops exceed one 32-bit add         medium    sums in slices with registered carries, staggered 24-bit halves    scatter test_hot_atom; force_pipe test_sum_edges; formal proofs
   DR-12  overflow flag depends on the order of addition                low       stated: exact modulo 2^48, flags may differ by order after a wrap  scatter test_overflow; top_corners accumulator_overflow
   =====  ============================================================  ========  =================================================================  ============================================================================

3. Second review
================

The cases of the second review are given in the following table.

.. table:: Second review

   ====  ==============================================================  ========  =================================================================  =========================================================================
   Case  Failing case                                                    Severity  Fix                                                                Covered by
   ====  ==============================================================  ========  =================================================================  =========================================================================
   SR-1  a wrap in a pipeline's local i sum is stored with clear flags   high      overflow flags kept with each local i sum, carried with the total  force_pipe test_limits_and_wrap and test_scalar_saturation; top_corners
   SR-2  short lists put three lists in one window with two i registers  high      i read held until the previous same-tag list has fully issued      gather_sched one_entry_lists; window checker (two open lists at most)
   SR-3  reset in mid-traffic leaves old AXI transactions in flight      medium    rst_n is also ARESETn, memory and interconnect reset with it       Interface Specification section 3; top_reset resets memory with the block
   SR-4  three short back-to-back runs exceed 64 idle cycles             medium    list jobs issued ahead of run start into free landing slots        top_perf utilization_back_to_back; desc_engine test_back_to_back_runs
   SR-5  an i read waiting for a credit has no bound on its wait         high      credits reserved per bank by a separate round-robin pointer        gather_sched credit_starvation; bank checker; formal bound
   ====  ==============================================================  ========  =================================================================  =========================================================================

4. Triclinic review
===================

The review of the triclinic plan confirmed the register ranges, one shift per
axis, the minimum image under the stated box limits, the reduction to the
orthorhombic arithmetic and the antisymmetry away from the half-box plane. Its
cases are given in the following table.

.. table:: Triclinic review

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-T1  box registers written while a run waits to start are            medium    none in hardware; firmware writes run registers only while no      top_triclinic box_changed_between_runs and box_rewritten_in_flight;
          sampled half old and half new, which can break the skew limits            handed-over RUN_PAIRS waits to start (Interface Specification,     desc_engine test_tilt_kept_in_flight
                                                                                    sections 8.2 and 8.3)
   DR-T2  a (j, i) listing on the plane sigma = -1/2 differs by one LSB   low       products keep one bit below the unit, shifts by 2L against L,      force_pipe test_half_box_plane; top_triclinic half_box_plane; model
          with odd register values                                                  truncation toward zero at the end                                  test_design_review_half_plane_case
   DR-T3  box registers at their maximum overflow a 32-bit x0 and give    low       widths stated (35 bits signed in half units), adds past 32 bits    force_pipe test_largest_box; model test_maximum_registers_do_not_wrap;
          the wrong image                                                           split by a 32-bit slice and carry select or carry-save form        ``make synth`` and the force pipeline layout
   DR-T4  two pipeline depths in the plan                                 low       one latency parameter, ``PIPE_LAT`` (44), from which every depth   top_abort, top_errors and top_step at the new depth; the force
                                                                                    constant is derived                                                pipeline checker's contributions ``PIPE_LAT`` cycles after issue
   =====  ==============================================================  ========  =================================================================  ==========================================================================

5. Halo review
==============

The review of the halo plan worked the cases of the following table through
the read slots, the import unit, the scatter unit and the engine.

.. table:: Halo review

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-H1  the import's two read streams share the read slots: records     high      own client buffer and valid per stream; index job only with        top_halo_import import_no_hang (4,096 records, latency 200/50 and
          take every slot and index 0 never lands, or index beats fill              buffer space reserved for all its beats; record job only after     50/200); dma_import test_paired_streams and
          the buffer behind queued records, and an import of more than              the index job covering it; records hold at most 14 slots; list     test_streams_independent; halo_import test_index_buffer_bound;
          1,024 records hangs                                                       read-ahead held during an import                                   DMA checker slot limits
   DR-H2  a mid-import error gives INDEX on one seed and AXI_READ on      medium    every landed beat carries its response; positions judged in        halo_import test_read_errors and test_bad_index_words (random
          another, and a SLVERR index beat with zero data adds records              order once both beats are present; first failing position          landing order); top_halo_import import_read_errors and
          to atom 0                                                                 stops, ranked AXI_READ, LIST_FORMAT, INDEX                         import_index_errors (seven of its cases on three latency
                                                                                                                                                       settings), accumulators read back after the stop; model
                                                                                                                                                       test_walk_stop_rules
   DR-H3  index list [7, 7], flagged record then clean record: the        medium    every update carries its overflow bits, ORed with the base         top_halo_import import_adds (same atom at distances 1 to 6, flagged
          combined write carries the flags read before the first write              word's flags in the add stage, forwarded rows included (the        then clean and clean then flagged); formal vmd_accum_bank-prove
          and loses the overflow bit                                                accumulator bank already did so for i totals)                      with free incoming flags and its covers at distances 1 to 5
   DR-H4  an import overlapping a run with every j and every record in    medium    the engine takes an import from global idle and, while it runs,    formal vmd_desc_engine-prove; formal vmd_scatter-queue_b2 and
          bank 0 overflows the six-entry queue, and an ordinary                     no run is in flight or starting and no list read is requested;     queue_b4 with the exclusion assumed; scatter checker
          back-to-back test cannot see a missing wait                               the import ends only after its last add is written                 a_import_exclusive; top_halo_import import_and_run_back_to_back
   DR-H5  first = 0xFFFFFFF0, count = 0x20: a 32-bit first + count        low       first < ATOM_COUNT and count <= ATOM_COUNT - first, in two         top_halo export_range_and_decode_errors (both wrapped forms);
          passes the range check and the clear wraps into atoms 0-15                registered stages, no sum formed                                   model test_export_range_clears_nothing
   =====  ==============================================================  ========  =================================================================  ==========================================================================

6. List builder review
======================

The review of the list builder plan confirmed that every pair is a candidate
exactly once, that no atom is paired with itself, that the written lists pass
the list checks of RUN_PAIRS, that a list split at 256 entries works with the
list tags and credits, and that the cell reach covers the list cutoff in
skewed boxes. Its cases are given in the following table.

.. table:: List builder review

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-L1  water box, R = 2, 7 cells per axis, 32 lanes: one range per     medium    cell RAM filled one landed beat per cycle, i record read in a      build rate against 70% in the full-box build tests of both builds
          chunk fills 72.1% of lane slots, 70.0% with a cycle per i                 free bank of a partial chunk, first exclusion-row reads issued     (``make test-full``, ``top_build_full``); ``make build-model``
          read, and less once a word-by-word cell RAM fill and the                  with the cell table reads, idle lanes take the next range where
          first exclusion-row latency are added                                     their banks are free; rate computed by the model's walk first
   DR-L2  two regions split along x: in x-fastest order the neighbor's    medium    cell table of a first atom and a count per cell, abutting cells    ``top_build_decomp`` split along x and along y; ``top_build`` directed
          halo falls into 50 index runs, and one EXPORT_FORCES with                 of a row joined into one range; firmware keeps home cells in       case with cells out of order and a halo block between home cells
          clear over it zeroes about 2,340 owned atoms                              x-fastest order and each neighbor's halo in one block
   DR-L3  a two-region split of the 4,096-atom box needs about 4,681      low       stated that a window, duplicated cells included, must fit the      ``top_build_decomp`` on the reduced box; ``top_build_full`` on the large
          atoms, past the small build, and the 768-atom CI box has too              atom store; the full-box split runs on the large build and the     build
          few cells for R = 2 at a 0.9 nm list cutoff                               CI box takes a cutoff that gives 2R + 1 cells per periodic axis
   DR-L4  capacity 120,000 words and DECERR from word 119,520 on: the     low       on a stop every list before the failing point is written and       ``top_build_errors``, capacity 1 to 300 words past a write error
          cause is AXI_WRITE at write latency 50 and LIST_FULL at 200               every write response awaited; a write error is reported as         boundary, AXI_WRITE on every seed
                                                                                    AXI_WRITE, otherwise the cause found
   =====  ==============================================================  ========  =================================================================  ==========================================================================

7. Charge-spreading review
==========================

The review of the charge-spreading plan confirmed that u = K f fits a
product of 10 by 32 bits, that the largest weight and the largest
contribution fit their widths, that a spread of 4,096 atoms hides under the
run of that box on both builds, that taking only the bank cycles left by the
registered grants never delays a run, and that the accuracy is about 5e-5
relative RMS. One further case (DR-S4) was found when the model first ran the
water box. The cases are given in the following table.

.. table:: Charge-spreading review

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-S1  all fractions 0 and q = 1 with rounded products: the three      high      the products truncate their magnitudes and every remainder is      ``spread_calc`` test_corners (T at 0 and below 0.036 with q of 1, -1 and
          explicit products of cx(0) = 10,923 sum to 10,924 and the                 formed at the largest weight, so it lies from its exact value to   -32,768, bit for bit); ``top_spread`` corner_fractions_and_grids; model
          remainder is -1, which wraps to a near-full-scale value in a              three units above it                                               test_small_t_no_negative_remainder; calc checker a_value_range
          magnitude path; a remainder weight at M4(t) is 0xFFFF at t = 0
   DR-S2  LOAD_ATOMS, SPREAD(0, 2,048), SPREAD(3,072, 2,048), RUN_PAIRS:  medium    the spread unit holds one queued job with its own sampled grid,    ``top_spread`` two_spreads_then_run (the run starts with two spreads
          the second spread waits for the first and the run starts                  and a SPREAD_CHARGES waits only for a full queue; the list cursor  held), third_spread_waits and run_spread_run_gap (``CNT_GAP_MAX`` 0)
          about 8,200 cycles late, or never while ``tready`` is low                 and the run overlap treat a spread as absent
   DR-S3  an abort at atom 1,000 with ``tready`` high and the next        medium    an abort closes an open packet with one zero beat carrying         ``top_spread`` abort_mid_spread_tready_low and _tready_high,
          ring's tail written during the drain: the new spread's beats              ``tlast`` and an abort bit; firmware hands over a ring with        abort_with_job_queued and abort_between_packets, each checking the closing
          continue the old packet, which never ends, and a merge in                 SPREAD_CHARGES only after resetting the grid unit (Interface       beat and followed by a clean spread; spread checker a_closing_owed and
          front of a shared grid unit stays locked on it                            Specification, section 8.8)                                        a_closing_zero
   DR-S4  the 4,096-atom water box at K = 32 with all four weights        medium    the three explicit weights are rounded to nearest, which is never  model test_full_box_accuracy (5.5e-5 on three seeds); ``top_spread_full``
          truncated: the grid is 1.40e-4 relative RMS from float64,                 a tie, and the remainder weight stays at the largest, within 1.5   spread_reduced_box (3.7e-5) and spread_full_box
          against the 1e-4 target, because every explicit weight is                 units of its exact value; the products stay truncated, so DR-S1
          biased low and the water molecules' charges nearly cancel on              holds
          the grid
   =====  ==============================================================  ========  =================================================================  ==========================================================================

8. Per-group accumulator review
===============================

The review of the per-group accumulator plan found no failing case among the
operations worked through it. It confirmed that each slice loop of the group
sums (one ten-way selection and one 32-bit add) fits the clock, that two
consecutive pairs of one group pair need no forwarding, and that STORE_GROUPS
fits its bound of 20 x ``NUM_PIPES`` + 64 cycles. Its two findings are given
in the following table.

.. table:: Per-group accumulator review

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-G1  an energy split after its conversion to accumulator units:      high if   each lane energy is an integer after its own shift and the pair    force pipeline checker a_group_split on every pair; the testbench check
          LJ = 0.75 u and Coulomb = 0.50 u below the unit give the        violated  energy is their plain sum, whose 64-bit limit never acts, so the   after every STORE_GROUPS that the twenty sums equal the energy added
          potential energy 1 u and the group sums 0, and a saturating               group sums take the dispersion-plus-repulsion sum and the          (``top_groups``, ``top_groups_store``, ``top_groups_full``);
          conversion gives MAX against MAX + C                                      electrostatic lane energy with no rounding of their own            ``top_groups`` near_coincident_pairs_at_the_floor
   DR-G2  each of the four slice loops needs its own ten-way selection,   low       the figures are restated, and STORE_GROUPS reads sum by sum, each  ``make synth`` cell and register counts of the force pipeline and the
          the carried group data add about 300 flops per pipeline, and              sum from every pipeline before the next, into one running total    reduction unit before and after (README, section 5);
          a read-out of every sum of one pipeline before the next would                                                                                ``top_groups_store`` store_groups_read_out_time; ``top_groups_full_large``
          need twenty running totals in the reduction unit                                                                                             groups_reduced_box_large; ``reduce`` test_group_readout
   =====  ==============================================================  ========  =================================================================  ==========================================================================

9. Findings of verification
===========================

The random fault rings of the top-level tests found one fault that the
review had missed. It is given in the following table.

.. table:: Findings of verification

   =====  ==============================================================  ========  =================================================================  ==========================================================================
   Case   Failing case                                                    Severity  Fix                                                                Covered by
   =====  ==============================================================  ========  =================================================================  ==========================================================================
   DR-V1  a STORE_GROUPS after a STORE_FORCES with clear ends with        high      the end of a group job is kept out of the engine's                 ``top_mix_faults`` energy_after_store_groups; engine checker
          ``reduce_clear``, because the group job leaves the store's                ``reduce_clear`` condition, which now needs the group job flag     a_reduce_clear_cause in every simulation, which fails in ``desc_engine``
          ``clear`` and trailer flags in place, so the energy and                   low                                                                test_groups_step on the old engine; ``top_mix_faults_aborts``
          virial of the runs since that store are lost and the next                                                                                    aborts_and_resets
          trailer is short
   =====  ==============================================================  ========  =================================================================  ==========================================================================
