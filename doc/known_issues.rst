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
   K1    the DMA and scatter layouts fail on router DRC  at the pins of the ``fakeregfile_128x64`` macros the router's M4
                                                         access wires come within corner and end-of-line spacing of the
                                                         macro's own M4 power rails, which end 24 nm from the pins. About
                                                         1,300 violations stay in the DMA and 4,600 in the scatter unit,
                                                         which also has 12 open wires. The other seven units pass
                                                         (Verification, section 6.1)
   K2    ``make gates`` fails because AXI outputs are    ``s_axil_bresp``, ``s_axil_rresp``, ``m_axi_awlen``,
         unknown after reset, and the force pipeline     ``m_axi_wstrb`` and ``m_axi_wlast`` stay unknown after reset,
         has no equivalence verdict                      and ``m_axi_arid`` and ``m_axi_arlen`` are unknown in reset, in
                                                         the netlist and the RTL alike, because their registers are not
                                                         reset. The short step on the netlist is bit-exact. The
                                                         equivalence proof of the force pipeline's routed netlist had not
                                                         ended after 33 minutes (Verification, sections 6.2 and 6.3)
   K4    the full 4,096-atom step is not part of ``make  it takes several minutes on the simulator, so CI runs a 768-atom
         test``                                          box and ``make test-full`` runs the full one (Verification,
                                                         section 3.2)
   K6    the streamer deals on counts that leave out     keeps the header decode off the comparison path, and dealing
         the pops of the same cycle                      does not change any result
   K7    one-entry lists issue at about 8 cycles per     no target covers it, and water-box lists are about 100 entries
         list                                            long
   K8    two meeting points of Interface Specification   the bit set and cleared in one cycle and the counter cleared as
         8.2 are tested only in the register unit test   it counts are not reached from the top-level tests
   ====  ==============================================  ================================================================
