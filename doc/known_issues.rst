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
   K4    the full 4,096-atom step is not part of ``make  it takes several minutes on the simulator, so CI runs a 768-atom
         test``                                          box and ``make test-full`` runs the full one (Verification,
                                                         section 3.2)
   K6    the streamer deals on counts that leave out     keeps the header decode off the comparison path, and dealing
         the pops of the same cycle                      does not change any result
   K7    one-entry lists issue at about 8 cycles per     no target covers it, and water-box lists are about 100 entries
         list                                            long
   K14   the small build meets the clock by 5 to 6 ps    the force pipeline's Horner and coefficient product stages hold
         by the synthesis estimate                       one 16x16 partial product each, the limit the plan allows. The
                                                         unit layout of the force pipeline has 364 ps of setup slack at
                                                         the slow corner
   K15   coverage is one figure over both builds         the large build runs in ``top_step_large`` and three unit tests
                                                         only, and no separate figure is computed for it
   K16   continuous integration may pass half an hour    the coverage models compile for about 60 CPU minutes, so a
         on a two-core machine                           two-core machine needs over 30 minutes for coverage alone
   ====  ==============================================  ================================================================
