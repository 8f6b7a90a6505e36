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
   K14   the builds meet the clock by 4 ps (small) and   by the synthesis estimate of ``make synth`` at commit e71fa4b. The
         2 ps (large) by the synthesis estimate          latest path of the small build lies in a force pipeline's
                                                         geometry stage and that of the large build in a force
                                                         pipeline's energy sum. The unit layouts of ``make pnr`` at the
                                                         same commit have at least 41 ps of setup slack at the slow
                                                         corner with the nets between units split. The wire between
                                                         units and the select and gates of ``vmd_top`` are given
                                                         budgets that no layout measures (Verification, section 7.1)
   K15   coverage is one figure over both builds         the large build runs in ``top_step_large``, ``top_triclinic_large``
                                                         and three unit tests only, and no separate figure is computed for
                                                         it
   K16   continuous integration takes 91 minutes on two  a clean-clone run of ``.ci/run`` pinned to two cores passed in
         cores, and its processor time is 88% of         91 minutes, inside the 100 minutes aimed at and the two-hour limit
         release 1.5's, not half                         (Verification, section 8.3). Side by side on three cores each,
                                                         ``make check`` of release 1.5 took 12,347 s of processor time and
                                                         that of the current tree 10,877 s, of which the random rings take
                                                         950 s, so the jobs of release 1.5 take 80% of their old time. Two
                                                         rounds of cuts brought coverage models, mutant jobs, proof tasks
                                                         and coverage runs down by 18% to 55%, but the test modules on the
                                                         simulator, 41% of the total, only by 5%. Their time lies in the
                                                         simulator's evaluation of the design and of the bound checkers'
                                                         assertions. Rewriting the checkers whose operands are at most one
                                                         cycle old into registers and one-bit compares gained nothing
                                                         measurable, so the halving would need fewer assertion evaluations
                                                         or a faster simulator, and neither is planned
   K17   the reference model keeps the fraction sign     the Interface Specification clears the sign of a zero component
         of a component whose distance is zero           and the RTL follows it. No force, energy or virial depends on it,
                                                         so no test can see the difference
   K18   the skewed water boxes never need a shift       in both standard shapes the planes of the lattice lie 0.816 d
                                                         apart, above twice the largest cutoff, so every shift is tested
                                                         by the directed pairs of ``force_pipe`` and ``top_triclinic`` only
   K19   no checker asserts the box values of a run      the run-set checker covers the table top and floor only. The
         register set                                    sampled box and off-diagonal values are checked by the
                                                         descriptor engine's unit tests
   K22   accumulators after an error stop are not        the ring stays stopped until an abort, which clears them, so the
         visible to firmware                             specification's rule that an import keeps exactly the records
                                                         before its failing position, and that a refused export clears
                                                         nothing, is checked by reading the accumulator RAMs of the
                                                         simulated block (``top_halo`` and ``top_halo_import``), with the RAMs in flops only
   K23   an export cut short by a write error may have   the rows it read before the error response are zero and the rest
         cleared part of its range                       intact. The model clears none, and ``top_halo`` accepts either
                                                         value for each row of the range. Only an abort, which clears every
                                                         accumulator, leaves the stopped state
   K24   the model marks an overflow bit as unknown      the model treats all adds since the last clear as unordered, so a
         once an import can have brought a wrapped sum   bit that is certainly set can become unknown, and tests compare
         back into range                                 only the bits the model knows. No water-box case overflows
   K27   the list buffers of the list builder are flop   a list buffer takes up to 32 words a cycle at any word offset and
         arrays, not RAMs behind the wrappers            gives a whole beat a cycle, which a RAM of word width cannot do.
                                                         They are held in columns, as the j FIFOs are, and synthesis maps
                                                         them to flops
   K28   the list builder's 16-beat output buffer uses   the 1R1W wrapper tiles 16 x 512 bits onto eight 64 x 64 register
         eight register-file macros a quarter full       files, the smallest macro that takes a whole beat a cycle
   K29   the walker takes one range item a cycle and     cells of one to four atoms and home cells with few atoms lose lane
         about 85 cycles to load a home cell's range     slots, up to 1.4 times the model's chunk count on sparse grids. The
         table, and the i record read rides only on      water box is not affected (75.2% of lane slots in the large build
         the atom's last chunk                           against 70%), and about half the atoms spend a cycle on their
                                                         record read
   K30   merged builder write jobs rely on the packer    the DMA adds a builder job to the bursts of the one before it, which
         giving them back to back in address order       is correct only for consecutive addresses. The packer always does,
                                                         and the DMA's checker asserts it, but the write path itself does
                                                         not check it
   K31   the BUILD_LIST top-level decomposition on the   every region's window spans the whole four-cell grid, so every
         reduced box duplicates no cell                  region holds all 768 atoms. Duplicated cells are tested by the
                                                         full-box split of the large build in ``make test-full`` only
   K32   the gate-level case runs neither BUILD_LIST     ``make gates`` runs a short step of loads, one RUN_PAIRS without
         nor SPREAD_CHARGES nor STORE_GROUPS             ``groups`` and a store, so the netlists of the list builder, the
                                                         spread unit and the group sums are checked only for known
                                                         control outputs from reset. Their routed netlists are proved
                                                         equal to their RTL
   K33   an error report, an abort and a FENCE,          the spread unit sends every beat it owes before it is idle, so a
         LOAD_ATOMS or BUILD_LIST behind a spread wait   grid unit that never takes a beat holds them without a bound. The
         for the grid unit without a bound               Interface Specification, section 8.8, makes taking every beat a
                                                         rule for the system
   K35   the spread unit has no testbench of its own     it is tested at the top level (``top_spread``, ``top_spread_full``),
                                                         by its bound checker and by its proofs, and its datapath by
                                                         ``spread_calc``. Its control mutants run ``top_spread``
   K36   two spread jobs that meet on one window slot    when the second job's first atom and the first job's last atom lie
         lose three cycles                               in one slot of the eight-atom window. No target is affected
   K38   the total of the ten group sums of each energy  at 2-bit slices the proof was still open after five minutes,
         is proved at 1-bit slices only                  because the solver has to reorder the ten-term sum. At the real
                                                         32-bit slices each sum is proved against its own reference, and
                                                         the total is checked in every simulation by the group sum
                                                         checker (Verification, section 4.4)
   K39   the testbench check that the twenty group sums  the model adds up its own lane energies, so a fault shared by
         equal the energy added takes that energy from   its group sums and its lane arithmetic would pass. The check
         the model                                       against the energy trailers that the block stored is independent
                                                         of the model, but it applies only where ``groups`` and
                                                         ``energy`` are set on the same runs, not where they differ
                                                         between runs
   K40   the memory contents of a STORE_GROUPS cut by    ``top_groups_store`` requires zero sums and a clean step after
         an abort are not checked                        the abort, but not the bytes that the held beat and the beats
                                                         sent with their strobes low leave in the group area (Interface
                                                         Specification, section 9.3)
   K41   the STORE_GROUPS read-out time is measured      the take is not visible at the ports. The interval measured
         only with the block idle, from the arrival of   holds the one that the Interface Specification bounds, so the
         its ring beat                                   figure is an upper bound of it, and a read-out right behind a
                                                         run is not timed
   K42   the region case of the group tests splits part  ``region_sums_add_up_to_the_whole_box`` runs a 24,000-pair part
         of the list and checks the first pass only      of the reduced solute box's list in two regions, which keeps the
                                                         case short. The second pass runs no pairs and adds nothing to
                                                         the group sums, so it is left out
   K43   the engine's wait before STORE_GROUPS rests on  the scheduler reports idle only more than ``PIPE_LAT`` cycles
         the scheduler's idle report                     after its last issue, and ``GROUP_LAT`` is shorter, so the
                                                         engine adds no wait of its own. The top-level assertion
                                                         ``a_pairs_landed`` checks it in every simulation, and no proof
                                                         covers it
   K44   the reduction unit's cover point of an abort    the engine clears the group sums only after an abort's drain,
         during a group read-out is reached only in its  which lets a read-out finish, so at the top level no abort meets
         unit test                                       a read-out. ``reduce`` test_group_abort reaches the point
   K45   the spread datapath's unit test no longer       the datapath now forms an atom's weights once and holds them for
         offers the planes of different atoms in any     its four planes, so it takes the planes of one atom in order, as
         order                                           the spread unit always sends them. That case of ``spread_calc``
                                                         (test_single_planes) was replaced by test_gaps_and_last, which
                                                         offers whole atoms with idle cycles between any two planes, and
                                                         the checker asserts the order (a_plane_order, a_atom_fields)
   K46   the spread datapath's operands proof holds      with ``advance`` free the solver time doubled with every step and
         ``advance`` high                                passed ten minutes at step 18. Under stalls the operands rest on
                                                         every datapath register being written only with ``advance``, on
                                                         the flow task, which leaves ``advance`` free, and on the
                                                         simulation tests
   K48   four reset assertions of the force pipeline     the checkers' module-wide default disable iff (!rst_n) also
         checkers are held off during reset              applies to a_reset_clear of the accumulator checker,
                                                         a_reset_sums and a_reset_value of the group sum checker and
                                                         a_reset_quiet of the pipeline checker, so they check only the
                                                         first cycle after reset is released and never a cycle inside
                                                         reset. A short test and planted faults showed it. Their
                                                         properties are left as they are until each is given its own
                                                         disable condition and rerun
   K49   the random rings leave some meeting points of   the mixed rings reach 31 of the 52 rows on the small build and
         the Interface Specification to directed cases   20 on the large, and the fault rings add the rows of aborts,
                                                         resets and errors. The rows left need two register accesses in
                                                         one cycle, a register written while descriptors are in flight,
                                                         or firmware action that the specification forbids, and the
                                                         Verification document, section 3.2, names the directed case that
                                                         reaches each. The large build's mixed seed draws no BUILD_LIST,
                                                         and resets of a plain run, an import, a STORE_GROUPS and a
                                                         STORE_FORCES are drawn only in the full-box fault plans
   K50   the seeds of ``top_random`` depend on the       its cases draw from cocotb's per-test seed, which is the run
         test's name                                     seed plus a hash of the test name, so a case cannot be replayed
                                                         under another name and its seed is not the one its comment
                                                         gives. The mixed and fault rings take the run seed from the
                                                         environment instead
   ====  ==============================================  ================================================================
