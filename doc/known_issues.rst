.. ============================================================================
.. known_issues.rst : missed targets, failing tests and limitations
.. ============================================================================

########################
Villena-MDA Known Issues
########################

1. Open items
=============

The following table lists the features not yet built, the checks not yet run
and the limitations found by tests, reviews and reasoning. Each has a reason.

.. table:: Open items

   ====  ==============================================  ================================================================
   Item  Issue                                           Reason or state
   ====  ==============================================  ================================================================
   K4    the full 4,096-atom steps are not part of       they take about half an hour on the simulator, so CI runs reduced
         ``make test``                                   boxes of 768 and 820 atoms and ``make test-full`` runs the full
                                                         ones in all three box shapes and the four-region decompositions
                                                         (Verification, section 3.2)
   K6    the streamer deals on counts that leave out     keeps the header decode off the comparison path, and dealing
         the pops of the same cycle                      does not change any result
   K7    one-entry lists issue at about 8 cycles per     no target covers it, and water-box lists are about 100 entries
         list                                            long
   K14   the builds meet the clock by 125 ps (small)     the latest paths of both builds by the ideal-clock report are
         and 9 ps (large) by the synthesis estimate      Horner product stages of the kernel lanes and the signed term
                                                         stage of the triclinic geometry, each with one 16x16 partial
                                                         product or one 32-bit add, the limit the plan allows. The unit
                                                         layout of the force pipeline has 359 ps of setup slack at the
                                                         slow corner
   K15   coverage is one figure over both builds         the large build runs in ``top_step_large``, ``top_triclinic_large``
                                                         and three unit tests only, and no separate figure is computed for
                                                         it
   K16   continuous integration takes about an hour      62 minutes in a clean-clone run on a partly loaded eight-core
         on an eight-core machine, over the half hour    machine: the coverage models compile for about 60 CPU minutes,
         it aims at                                      and the mutant proofs run one after another, the scatter unit's
                                                         store read flag taking about 20 minutes. A two-core machine
                                                         needs longer
   K17   the reference model keeps the fraction sign     the Interface Specification clears the sign of a zero component
         of a component whose distance is zero           and the RTL follows it. No force, energy or virial depends on it,
                                                         so no test can see the difference
   K18   the skewed water boxes never need a shift       in both standard shapes the planes of the lattice lie 0.816 d
                                                         apart, above twice the largest cutoff, so every shift is tested
                                                         by the directed pairs of ``force_pipe`` and ``top_triclinic`` only
   K19   no checker asserts the box values of a run      the run-set checker covers the table top and floor only. The
         register set                                    sampled box and off-diagonal values are checked by the
                                                         descriptor engine's unit tests
   K20   on-chip neighbor lists, charge spreading and    later work of the requirements, built one feature at a time after
         per-group accumulators are not built            halo export and import
   K22   accumulators after an error stop are not        the ring stays stopped until an abort, which clears them, so the
         visible to firmware                             specification's rule that an import keeps exactly the records
                                                         before its failing position, and that a refused export clears
                                                         nothing, is checked by reading the accumulator RAMs of the
                                                         simulated block (``top_halo``), with the RAMs in flops only
   K23   an export cut short by a write error may have   the rows it read before the error response are zero and the rest
         cleared part of its range                       intact. The model clears none, and ``top_halo`` accepts either
                                                         value for each row of the range. Only an abort, which clears every
                                                         accumulator, leaves the stopped state
   K24   the model marks an overflow bit as unknown      the model treats all adds since the last clear as unordered, so a
         once an import can have brought a wrapped sum   bit that is certainly set can become unknown, and tests compare
         back into range                                 only the bits the model knows. No water-box case overflows
   K25   the engine's run-start state moves to the       found by reading the RTL. Every error raised during a run start
         error wait with ``run_valid`` still high when   is taken at once, so no test reaches the path, and a start
         an error is not taken at once                   handshake there would hand over a run the engine does not record
   ====  ==============================================  ================================================================
