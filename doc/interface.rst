.. ============================================================================
.. interface.rst : ports, registers, formats and behaviour
.. ============================================================================

###################################
Villena-MDA Interface Specification
###################################

1. Overview
===========

Villena-MDA computes range-limited pair forces for a molecular dynamics step.
Firmware writes 256-bit descriptors into a ring in memory and hands them over
by writing the ring tail register. The block fetches the descriptors through
its AXI4 master port, loads atoms, kernel tables and the type table into
on-chip memories, streams half neighbor lists, evaluates Lennard-Jones and
Ewald real-space forces on its force pipelines and adds them into integer
accumulators. STORE_FORCES writes the accumulated forces, the potential energy
and the virial back to memory.

A system can also be divided into regions, one per block. Each block holds its
own atoms and, after them in its atom store, copies of the nearby atoms of
neighboring regions (the halo). EXPORT_FORCES writes the forces accumulated on
a range of atoms, such as one neighbor's halo, and IMPORT_FORCES adds force
records that other blocks wrote into the accumulators of the atoms that a list
of indices names. Because every sum is an integer sum, a system divided in this
way gives forces, energy and virial bit-identical to the same system on one
block.

The block can also build its own neighbor lists. Firmware sorts the atoms into
a grid of cells and loads them so that the atoms of each cell are contiguous.
BUILD_LIST then reads a table of the cells and writes to memory a half
neighbor list of every pair of atoms within a list cutoff, in the format that
RUN_PAIRS reads. The list cutoff includes a skin, so a list built once serves
the steps that follow until the atoms have moved too far, and a RUN_PAIRS with
its ``built`` flag set runs the last list built. The list written depends only
on the inputs of the build, never on memory latency.

The block also spreads charges for the reciprocal-space part of the Ewald sum.
SPREAD_CHARGES reads a range of atoms from the atom store and sends each
atom's 64 contributions to the 4 x 4 x 4 grid points around it, weighted by
cubic B-splines, to the long-range grid unit over an AXI4-Stream port. The
contributions are integers, so the grid unit's sums do not depend on the
order in which it adds them, and the 64 contributions of an atom sum to
exactly its charge. Spreading uses only the bank cycles that the force
pipelines leave free, so it runs beside RUN_PAIRS without changing the run's
timing or results.

For free-energy runs each atom carries a group of 0 to 3. A RUN_PAIRS with its
``groups`` flag set also adds the Lennard-Jones and the Coulomb energy of every
pair into the sums of the pair's two groups, and STORE_GROUPS writes these
twenty sums to memory. Forces and the virial are not split by group.

Every sum in the block is an integer sum. The stored forces, energy and virial
are therefore identical for every order in which pairs are listed, dealt to
pipelines or delayed by memory, and the forces on all atoms sum to exactly zero
modulo 2^48 per component.

The block is built in two sizes from one top module.

.. table:: Builds

   =====  =========  =====  ======
   Build  Pipelines  Banks  Atoms
   =====  =========  =====  ======
   large  16         32     16,384
   small  4          8      4,096
   =====  =========  =====  ======

2. Ports
========

The block has one clock and one synchronous active-low reset. Both AXI
interfaces run on ``clk``. The following table lists the ports.

.. table:: Top-level ports

   ========================  ===  =====  =================================================
   Port                      Dir  Width  Description
   ========================  ===  =====  =================================================
   ``clk``                   in   1      clock, 400 MHz
   ``rst_n``                 in   1      synchronous reset, active low
   ``s_axil_awaddr``         in   12     register write address
   ``s_axil_awprot``         in   3      ignored
   ``s_axil_awvalid``        in   1
   ``s_axil_awready``        out  1
   ``s_axil_wdata``          in   32
   ``s_axil_wstrb``          in   4      byte strobes, honoured
   ``s_axil_wvalid``         in   1
   ``s_axil_wready``         out  1
   ``s_axil_bresp``          out  2      OKAY, or SLVERR for an unmapped address
   ``s_axil_bvalid``         out  1
   ``s_axil_bready``         in   1
   ``s_axil_araddr``         in   12     register read address
   ``s_axil_arprot``         in   3      ignored
   ``s_axil_arvalid``        in   1
   ``s_axil_arready``        out  1
   ``s_axil_rdata``          out  32
   ``s_axil_rresp``          out  2      OKAY, or SLVERR for an unmapped address
   ``s_axil_rvalid``         out  1
   ``s_axil_rready``         in   1
   ``m_axi_arid``            out  4      read slot number
   ``m_axi_araddr``          out  64
   ``m_axi_arlen``           out  8      at most 15 (16 beats)
   ``m_axi_arsize``          out  3      always 6 (64 bytes)
   ``m_axi_arburst``         out  2      always INCR
   ``m_axi_arlock``          out  1      always 0
   ``m_axi_arcache``         out  4      always 0011
   ``m_axi_arprot``          out  3      always 000
   ``m_axi_arqos``           out  4      always 0
   ``m_axi_arvalid``         out  1
   ``m_axi_arready``         in   1
   ``m_axi_rid``             in   4
   ``m_axi_rdata``           in   512
   ``m_axi_rresp``           in   2
   ``m_axi_rlast``           in   1
   ``m_axi_rvalid``          in   1
   ``m_axi_rready``          out  1
   ``m_axi_awid``            out  4      always 0
   ``m_axi_awaddr``          out  64
   ``m_axi_awlen``           out  8      at most 15 (16 beats)
   ``m_axi_awsize``          out  3      always 6
   ``m_axi_awburst``         out  2      always INCR
   ``m_axi_awlock``          out  1      always 0
   ``m_axi_awcache``         out  4      always 0011
   ``m_axi_awprot``          out  3      always 000
   ``m_axi_awqos``           out  4      always 0
   ``m_axi_awvalid``         out  1
   ``m_axi_awready``         in   1
   ``m_axi_wdata``           out  512
   ``m_axi_wstrb``           out  64
   ``m_axi_wlast``           out  1
   ``m_axi_wvalid``          out  1
   ``m_axi_wready``          in   1
   ``m_axi_bid``             in   4
   ``m_axi_bresp``           in   2
   ``m_axi_bvalid``          in   1
   ``m_axi_bready``          out  1
   ``m_axis_grid_tvalid``    out  1      grid beat valid
   ``m_axis_grid_tready``    in   1      grid beat accepted
   ``m_axis_grid_tdata``     out  512    sixteen 32-bit contributions (section 6.10)
   ``m_axis_grid_tuser``     out  28     grid indices and abort bit (section 6.10)
   ``m_axis_grid_tlast``     out  1      last beat of a SPREAD_CHARGES, or closing beat
   ``irq``                   out  1      level, high while an enabled interrupt is pending
   ========================  ===  =====  =================================================

Bursts never cross a 4 KB boundary. The master keeps at most 16 reads and at
most 16 write bursts outstanding. Read data of different IDs may arrive
interleaved and in any order. Write data follows the order of the write
addresses.

``m_axis_grid`` is an AXI4-Stream master on ``clk`` without ``tkeep``,
``tstrb``, ``tid`` or ``tdest``. A beat is transferred in a cycle in which
``tvalid`` and ``tready`` are both high. Once ``tvalid`` is high, it stays high
and ``tdata``, ``tuser`` and ``tlast`` stay unchanged until the beat is
transferred. A packet is the beats of one SPREAD_CHARGES and ends with
``tlast``. ``tready`` may be held low for any time and may depend on
``tvalid``.

3. Reset
========

``rst_n`` is sampled on the rising edge of ``clk``. It is also the ARESETn of
both AXI interfaces, so the interconnect and the memory must be reset with the
block, as the AXI protocol requires. Transactions outstanding when reset is
asserted are abandoned by both sides, and no response to them may reach the
block after reset.

While ``rst_n`` is low, every VALID and READY output of both interfaces is low,
``m_axis_grid_tvalid`` is low and ``irq`` is low. ``rst_n`` is also the
ARESETn of ``m_axis_grid``. A packet that is open when reset is asserted is
abandoned without a closing beat, so the grid unit must be reset with the
block. Every register returns to its reset value, the sums of
energy, virial and the pipelines' local sums are zero, every group sum is
zero, every load-valid flag is
clear, so no built list is held, and every counter is zero.

When ``rst_n`` rises, the register interface accepts transfers in the first
cycle. The block then clears the force accumulators in a sweep of 512 cycles,
with ``STATUS.SWEEP`` set. A doorbell written during the sweep is kept and is
honoured when the sweep ends. Atom, table and type memories are not cleared,
and their load-valid flags say whether they hold data.

4. Registers
============

4.1 Register map
----------------

Registers are 32 bits wide on 4-byte aligned addresses. Byte strobes are
honoured. A read or write of an address not listed returns SLVERR, and a read
of it returns zero. The access types are RW (read and write), RO (read only,
writes ignored), W1C (write 1 to clear) and W1P (write 1 to pulse, reads 0).
The following table lists the registers.

.. table:: Register map

   ======  =======================  ======  ============================================  =====================================================
   Offset  Name                     Access  Reset                                         Description
   ======  =======================  ======  ============================================  =====================================================
   0x000   ``ID``                   RO      0x564D4401                                    block identifier and version
   0x004   ``BUILD``                RO      see 4.2                                       pipelines, banks and atom capacity
   0x008   ``CTRL``                 W1P     0                                             bit 0 ``ABORT``
   0x00C   ``STATUS``               RO      see 4.2                                       engine state
   0x010   ``RING_BASE_LO``         RW      0                                             ring base address, bits 31:0 (bits 5:0 read 0)
   0x014   ``RING_BASE_HI``         RW      0                                             ring base address, bits 63:32
   0x018   ``RING_SIZE``            RW      0                                             descriptors in the ring, even, 2 to 65,536
   0x01C   ``RING_HEAD``            RO      0                                             index of the next descriptor to be taken
   0x020   ``RING_TAIL``            RW      0                                             doorbell, index one past the last handed over
   0x024   ``COMPLETED``            RO      0                                             descriptors completed, updated by FENCE
   0x028   ``IRQ_STATUS``           W1C     0                                             bit 0 fence, bit 1 error, bit 2 abort done
   0x02C   ``IRQ_ENABLE``           RW      0                                             enables for the bits of ``IRQ_STATUS``
   0x030   ``ERR_CAUSE``            RO      0                                             cause code of the error stop (table 9.1)
   0x034   ``ERR_ADDR_LO``          RO      0                                             failing descriptor address, bits 31:0
   0x038   ``ERR_ADDR_HI``          RO      0                                             failing descriptor address, bits 63:32
   0x03C   ``RUNS_STARTED``         RO      0                                             RUN_PAIRS descriptors started
   0x040   ``BOX_X``                RW      0                                             box vector a, x component (ax), unsigned, 2^-24 nm
   0x044   ``BOX_Y``                RW      0                                             box vector b, y component (by), unsigned
   0x048   ``BOX_Z``                RW      0                                             box vector c, z component (cz), unsigned
   0x04C   ``CUTOFF2``              RW      0x00A3D70A                                    cutoff squared, 2^-24 nm^2 (reset 0.64 nm^2)
   0x050   ``FLOOR2``               RW      0                                             table floor, r^2 in 2^-24 nm^2
   0x054   ``CLASS_MAP``            RW      0x005F3015                                    kernel slots per pair class (4.3)
   0x058   ``FLAGS``                W1C     0                                             bit 0 table clamp, bit 1 force saturation
   0x05C   ``LOADED``               RO      0                                             load-valid flags (4.2)
   0x060   ``ATOM_COUNT``           RO      0                                             atoms held by the atom store
   0x080   ``CNT_CTRL``             W1P     0                                             bit 0 clears every counter
   0x084   ``CNT_BUSY``             RO      0                                             cycles with ``STATUS.BUSY`` set
   0x088   ``CNT_RUN``              RO      0                                             cycles with a RUN_PAIRS active (section 8.4)
   0x08C   ``CNT_ISSUE``            RO      0                                             pairs issued to the pipelines
   0x090   ``CNT_STALL_BANK``       RO      0                                             pipeline-cycles lost to bank conflicts
   0x094   ``CNT_STALL_EMPTY``      RO      0                                             pipeline-cycles with no entry to issue
   0x098   ``CNT_STALL_CREDIT``     RO      0                                             pipeline-cycles waiting for a scatter credit
   0x09C   ``CNT_GAP_MAX``          RO      0                                             longest gap between issued pairs of back-to-back runs
   0x0A0   ``ENERGY_LO``            RO      0                                             potential energy total, bits 31:0
   0x0A4   ``ENERGY_HI``            RO      0                                             potential energy total, bits 63:32
   0x0B0   ``BOX_BX``               RW      0                                             box vector b, x component, signed, 2^-24 nm
   0x0B4   ``BOX_CX``               RW      0                                             box vector c, x component, signed
   0x0B8   ``BOX_CY``               RW      0                                             box vector c, y component, signed
   0x0C0   ``GRID_SIZE``            RW      0x00010101                                    cells along each axis (4.4)
   0x0C4   ``GRID_CTRL``            RW      0x00000001                                    reach and periodic axes (4.4)
   0x0C8   ``HOME_LO``              RW      0                                             lowest home cell on each axis (4.4)
   0x0CC   ``HOME_HI``              RW      0                                             highest home cell on each axis (4.4)
   0x0D0   ``LIST_CUTOFF2``         RW      0x00A3D70A                                    list cutoff squared, 2^-24 nm^2 (reset 0.64 nm^2)
   0x0D4   ``LIST_NLISTS``          RO      0                                             i-lists of the last completed BUILD_LIST
   0x0D8   ``LIST_NPAIRS``          RO      0                                             j entries of the last completed BUILD_LIST
   0x0E0   ``SPREAD_GRID``          RW      0x02008020                                    charge grid points along each axis (4.5)
   0x0E4   ``SPREAD_STALL``         RO      0                                             cycles in which a grid beat waits for ``tready``
   ======  =======================  ======  ============================================  =====================================================

``STATUS.BUSY`` stays set while the ring is stopped with the failing descriptor
still handed over. ``ATOM_COUNT`` takes
the new count when LOAD_ATOMS starts, and the atoms' load-valid bit is clear
until the load ends. In the same way, the bit of a kernel slot is clear while
a LOAD_TABLE loads that slot, and the type-table bit while a LOAD_TYPES runs.
Unused register bits read as zero, and address bits 1:0 of an access are
ignored.

Counters are 32 bits wide and saturate at their maximum. ``COMPLETED`` and
``RUNS_STARTED`` wrap modulo 2^32, and ``CNT_CTRL`` leaves them.
``CNT_GAP_MAX`` holds
the longest stretch of consecutive cycles without an issued pair between two
issued pairs that belong to one RUN_PAIRS or to RUN_PAIRS descriptors that
follow each other in the ring with ``STATUS.BUSY`` set throughout. It covers
the gap between back-to-back runs as well as stalls inside one run. The
pipeline utilization of a run is ``CNT_ISSUE / (pipelines x CNT_RUN)`` with the
counters cleared before the run. A pipeline-cycle counts in at most one of
``CNT_ISSUE`` and the three stall counters, and some count in none, so their
sum need not equal pipelines x ``CNT_RUN``.

``ENERGY_LO`` and ``ENERGY_HI`` hold the energy total. Each STORE_FORCES adds
the pipelines' sums into it before writing its trailer, and a STORE_FORCES
with clear, an abort or reset sets it to zero. Pairs computed since the last
STORE_FORCES are not included.

4.2 Read-only fields
--------------------

The fields of the read-only registers are given in the following table.

.. table:: Read-only fields

   ==========  =====  ==================================================================================
   Register    Bits   Field
   ==========  =====  ==================================================================================
   ``BUILD``   7:0    pipelines (16 or 4)
   ``BUILD``   15:8   banks (32 or 8)
   ``BUILD``   31:16  atom capacity divided by 256 (64 or 16)
   ``STATUS``  0      ``BUSY``: descriptors pending, a run or spread in flight, a descriptor or an abort executing
   ``STATUS``  1      ``ABORT_BUSY``: an abort drain is in progress
   ``STATUS``  2      ``STOPPED``: the ring stopped on an error
   ``STATUS``  3      ``SWEEP``: the accumulator clear sweep is running
   ``STATUS``  5:4    runs in flight (0 to 2)
   ``LOADED``  0      atoms loaded
   ``LOADED``  1      type table loaded
   ``LOADED``  2      a built list is held (section 8.5)
   ``LOADED``  15:8   kernel slot k loaded (bit 8 + k)
   ``LOADED``  22:16  number of types loaded (0 to 64), 0 while the type table is not loaded
   ==========  =====  ==================================================================================

4.3 Class map
-------------

Each pair carries a 2-bit class (section 6.3). ``CLASS_MAP`` holds one byte
per class at bits 8c+7 to 8c. The byte selects, for each of the three kernel
lanes, whether the lane contributes and which of its slots it reads. The
following table gives the fields of one byte.

.. table:: Class-map byte

   ====  ======================================================
   Bits  Field
   ====  ======================================================
   0     dispersion lane on
   1     dispersion slot: 0 selects slot 0, 1 selects slot 4
   2     repulsion lane on
   3     repulsion slot: 0 selects slot 1, 1 selects slot 5
   4     electrostatic lane on
   6:5   electrostatic slot: 0, 1, 2, 3 select slots 2, 3, 6, 7
   7     reserved, reads as written, no effect
   ====  ======================================================

The reset value maps normal pairs (class 0) to slots 0, 1 and 2, excluded pairs
(class 1) to slot 3 alone and scaled 1-4 pairs (class 2) to slots 4, 5 and 6.
Bits 31:24 are reserved and read zero.

4.4 List builder registers
--------------------------

The grid of a BUILD_LIST, its home window and its list cutoff are set by the
registers in the following table, which also gives the two counts of the last
completed build. The x, y and z axes of the grid are those of the fractions
along the box vectors a, b and c.

.. table:: List builder fields

   ================  =====  ==========================================================
   Register          Bits   Field
   ================  =====  ==========================================================
   ``GRID_SIZE``     6:0    nx, cells along x, 1 to 64
   ``GRID_SIZE``     14:8   ny, cells along y, 1 to 64
   ``GRID_SIZE``     22:16  nz, cells along z, 1 to 64
   ``GRID_CTRL``     1:0    reach R in cells, 1 or 2
   ``GRID_CTRL``     8      x axis periodic
   ``GRID_CTRL``     9      y axis periodic
   ``GRID_CTRL``     10     z axis periodic
   ``HOME_LO``       5:0    lowest home cell along x
   ``HOME_LO``       13:8   lowest home cell along y
   ``HOME_LO``       21:16  lowest home cell along z
   ``HOME_HI``       5:0    highest home cell along x
   ``HOME_HI``       13:8   highest home cell along y
   ``HOME_HI``       21:16  highest home cell along z
   ``LIST_CUTOFF2``  31:0   list cutoff squared, unsigned, 2^-24 nm^2
   ``LIST_NLISTS``   31:0   i-lists written by the last completed BUILD_LIST
   ``LIST_NPAIRS``   31:0   j entries written by the last completed BUILD_LIST
   ================  =====  ==========================================================

The other bits of these registers are reserved. They read zero and ignore
writes. A field holds any value written to it, and values outside the ranges
given are refused when a BUILD_LIST is taken (section 5.4). ``GRID_SIZE``,
``GRID_CTRL``, ``HOME_LO``, ``HOME_HI``, ``LIST_CUTOFF2`` and the six box
registers (the build registers) are sampled when a BUILD_LIST is taken, and the
build uses the sampled values throughout. ``LIST_NLISTS`` and ``LIST_NPAIRS``
change only when a build completes.

4.5 Charge-spreading registers
------------------------------

``SPREAD_GRID`` sets the size of the charge grid. Its fields are given in the
following table.

.. table:: Charge grid fields

   ===============  =====  ===========================================
   Register         Bits   Field
   ===============  =====  ===========================================
   ``SPREAD_GRID``  9:0    Kx, grid points along x (box vector a), 8 to 512
   ``SPREAD_GRID``  19:10  Ky, grid points along y (box vector b), 8 to 512
   ``SPREAD_GRID``  29:20  Kz, grid points along z (box vector c), 8 to 512
   ===============  =====  ===========================================

Bits 31:30 are reserved, read zero and ignore writes. The fields hold any value
written, and a value outside 8 to 512 is refused when a SPREAD_CHARGES is taken
(section 5.4). The reset value sets 32 points on every axis. ``SPREAD_GRID`` is
sampled when a SPREAD_CHARGES is taken, and the descriptor uses the sampled
value throughout, so a later write affects only later descriptors.
``SPREAD_STALL`` is a counter like those of section 4.1. It counts the cycles
in which ``m_axis_grid_tvalid`` is high and ``m_axis_grid_tready`` is low.

5. Descriptors
==============

5.1 Ring
--------

The ring holds ``RING_SIZE`` descriptors of 32 bytes from ``RING_BASE``, which
is 64-byte aligned. Descriptor k sits at ``RING_BASE + 32k``. The block takes
descriptors from ``RING_HEAD`` while ``RING_HEAD`` differs from ``RING_TAIL``,
and ``RING_HEAD`` wraps from ``RING_SIZE - 1`` to 0. Firmware writes
``RING_TAIL`` to hand over every descriptor up to the one before it. The block
may read a descriptor as soon as it is handed over and takes each descriptor
once. Reads are whole 64-byte beats, so a beat whose upper descriptor was
handed over later is read again. Writing ``RING_BASE`` or ``RING_SIZE`` while
``STATUS.BUSY`` is set has undefined results. ``RING_SIZE`` reads as written,
and the ring uses the value rounded down to an even number and limited to 2 to
65,536. ``RING_HEAD`` and ``RING_TAIL`` are 16 bits wide. ``RING_HEAD`` moves
past a descriptor when the descriptor is taken, and past a RUN_PAIRS when the
run starts.

5.2 Format
----------

Every descriptor has the common fields in the following table. Bits that an
opcode does not use are reserved and must be zero.

.. table:: Descriptor fields

   =======  ========  ==========================================================
   Bits     Field     Use
   =======  ========  ==========================================================
   7:0      opcode    table 5.3
   8        irq       FENCE: raise the fence interrupt on completion
   9        clear     STORE_FORCES: clear accumulators, energy and virial;
                      EXPORT_FORCES: clear the exported accumulators;
                      STORE_GROUPS: clear the group sums
   10       energy    RUN_PAIRS: accumulate potential energy
   11       virial    RUN_PAIRS: accumulate the virial
   12       built     RUN_PAIRS: run the built list (section 8.5)
   12       excl      BUILD_LIST: read exclusion rows (section 6.8)
   13       groups    RUN_PAIRS: accumulate the group sums (section 7.9)
   15:14    reserved
   22:16    arg       LOAD_TABLE: kernel slot 0 to 7; LOAD_TYPES: ntypes 1 to 64
   31:23    reserved
   63:32    count     LOAD_ATOMS: atoms 1 to capacity; RUN_PAIRS: i-lists;
                      EXPORT_FORCES: records from 1; IMPORT_FORCES: records 1
                      to 65,536; BUILD_LIST: list capacity in 16-bit words,
                      0 allowed; SPREAD_CHARGES: atoms from 1
   127:64   address   base address, 64-byte aligned (force records for
                      EXPORT_FORCES and IMPORT_FORCES, the list for
                      BUILD_LIST, the group sums for STORE_GROUPS)
   159:128  npairs    RUN_PAIRS: j entries in the list
   159:128  first     EXPORT_FORCES: first atom exported;
                      SPREAD_CHARGES: first atom spread
   191:160  reserved
   191:128  cells     BUILD_LIST: address of the cell table, 64-byte aligned
   255:192  index     IMPORT_FORCES: address of the index list, 64-byte aligned
   255:192  rows      BUILD_LIST: address of the exclusion rows, 64-byte
                      aligned with ``excl``, zero without it
   =======  ========  ==========================================================

Bits 255:192 are reserved for every opcode other than IMPORT_FORCES and
BUILD_LIST, and bits 191:160 for every opcode other than BUILD_LIST. A
SPREAD_CHARGES uses only ``opcode``, ``count`` and ``first``, and every other
bit of it, ``address`` and the flag bits included, is reserved. A
STORE_GROUPS uses only ``opcode``, ``clear`` and ``address``. The
``count``, ``address`` and ``npairs`` fields of a RUN_PAIRS with ``built`` set
are reserved.

5.3 Opcodes
-----------

The opcodes are given in the following table.

.. table:: Opcodes

   ====  ==============  =======================================================
   Code  Name            Effect
   ====  ==============  =======================================================
   0x01  LOAD_ATOMS      loads ``count`` atom records from ``address``
   0x02  LOAD_TABLE      loads kernel slot ``arg`` from ``address``
   0x03  LOAD_TYPES      loads the type table for ``arg`` types from ``address``
   0x04  RUN_PAIRS       streams ``count`` i-lists with ``npairs`` j entries,
                         or with ``built`` the built list
   0x05  STORE_FORCES    writes forces, energy and virial to ``address``
   0x06  FENCE           waits for everything before it, counts, interrupts
   0x07  EXPORT_FORCES   writes the force records of atoms ``first`` to
                         ``first + count - 1`` to ``address``
   0x08  IMPORT_FORCES   adds ``count`` force records from ``address`` into the
                         atoms named by the index list at ``index``
   0x09  BUILD_LIST      writes the half neighbor list of the home cells'
                         atoms to ``address``, at most ``count`` words
   0x0A  SPREAD_CHARGES  sends the grid contributions of atoms ``first`` to
                         ``first + count - 1`` on ``m_axis_grid``
   0x0B  STORE_GROUPS    writes the twenty group sums to ``address``
   ====  ==============  =======================================================

Every other opcode is a bad descriptor. A RUN_PAIRS may have zero lists and
zero pairs.

5.4 Checks
----------

A descriptor is checked when it is decoded. The following conditions stop the
ring with the cause given in section 9: an unknown opcode, a reserved bit set
(including flag bits that the opcode does not use), an address with any of bits
5:0 set, a count, slot or ntypes out of range, and a RUN_PAIRS, STORE_FORCES,
EXPORT_FORCES, IMPORT_FORCES or BUILD_LIST whose inputs are not loaded.
RUN_PAIRS needs the atoms, the type table and every kernel slot selected by an
enabled lane of the class map it samples, and with ``built`` set also a built
list. STORE_FORCES, EXPORT_FORCES, IMPORT_FORCES and BUILD_LIST need the atoms.
A RUN_PAIRS whose list of ``2 x count + npairs`` words exceeds 2^29 - 32 words
is out of range. An EXPORT_FORCES with a ``count`` of zero and an IMPORT_FORCES
with a ``count`` of zero or above 65,536 are out of range, and the ``index``
address of an IMPORT_FORCES is checked for alignment like ``address``. So are
the ``cells`` address of a BUILD_LIST and, with ``excl`` set, its ``rows``
address. A nonzero ``rows`` address without ``excl`` counts as a reserved bit
set. When a descriptor has several faults, the lowest cause code of table 9.1
is reported. A RUN_PAIRS stopped at decode does not count in ``RUNS_STARTED``.
STORE_GROUPS needs nothing loaded, so it can run before any atoms are loaded
and then writes zeros.

The range of an EXPORT_FORCES depends on ``ATOM_COUNT``, which an earlier
LOAD_ATOMS can change, so it is checked when the descriptor is taken, after
every earlier descriptor has finished. The range is out when
``first >= ATOM_COUNT`` or ``count > ATOM_COUNT - first``. The sum
``first + count`` is never formed, so a range that wraps past 2^32 (for example
``first = 2^32 - 16`` with ``count = 32``) is out of range too.

A BUILD_LIST depends on the atoms and registers that earlier descriptors and
firmware leave, so its loaded atoms and its grid are checked when it is taken,
after every earlier descriptor has completed. The grid is out of range when
any of the following holds:

* nx, ny or nz is 0 or above 64, or the product nx ny nz is above 4,096.
* R is 0 or 3.
* A periodic axis has fewer than 2R + 1 cells.
* ``HOME_LO`` or ``HOME_HI`` is at or past the cell count on some axis.

A home window whose ``HOME_LO`` is above its ``HOME_HI`` on any axis is empty,
which is valid. In the same way, a RUN_PAIRS with ``built`` set is checked for
a built list when it is taken, after every earlier BUILD_LIST has completed,
and one stopped by this check does not count in ``RUNS_STARTED``.

A SPREAD_CHARGES is checked when it is taken, after every earlier LOAD_ATOMS
and BUILD_LIST has completed (section 8.7). It is out of range (RANGE) when
``count`` is zero, ``first >= ATOM_COUNT``, ``count > ATOM_COUNT - first`` or
any field of ``SPREAD_GRID`` is below 8 or above 512, and it needs the atoms
(NOT_LOADED). As for EXPORT_FORCES the sum ``first + count`` is never formed,
and RANGE ranks before NOT_LOADED.

A descriptor stopped by a check reads, writes and clears nothing, and a
SPREAD_CHARGES stopped by a check sends no beat. A BUILD_LIST
stopped by a check therefore leaves the built list that was held before it.

6. Memory formats
=================

All multi-byte values in memory are little-endian, and bit 0 of a 512-bit beat
is bit 0 of the byte at the lowest address.

6.1 Atom record
---------------

An atom record is 16 bytes. Atom a is at ``address + 16a``, four to a beat. The
following table gives its fields.

.. table:: Atom record

   =======  ======  ==========================================
   Bits     Field   Format
   =======  ======  ==========================================
   31:0     x       unsigned fraction of box vector a, 2^-32
   63:32    y       unsigned fraction of box vector b, 2^-32
   95:64    z       unsigned fraction of box vector c, 2^-32
   101:96   type    0 to 63
   103:102  group   0 to 3, read by RUN_PAIRS with ``groups`` set
   111:104  —       ignored
   127:112  charge  signed, 2^-12 e
   =======  ======  ==========================================

LOAD_ATOMS replaces the whole atom store and sets ``ATOM_COUNT``. It does not
touch the force accumulators.

6.2 Kernel table
----------------

A kernel slot holds 256 segments of 32 bytes, segment n at ``address + 32n``.
Bits 127:0 of a segment hold the force cubic and bits 255:128 the energy cubic.
Each cubic has the fields in the following table.

.. table:: Cubic fields

   =======  =====  =======================
   Bits     Field  Format
   =======  =====  =======================
   27:0     c0     signed
   55:28    c1     signed
   83:56    c2     signed
   111:84   c3     signed
   117:112  e      unsigned shift, 0 to 63
   127:118  —      ignored
   =======  =====  =======================

6.3 Type table
--------------

The type table holds one 8-byte entry for every unordered pair of types a
and b with a <= b < ntypes, at index b(b+1)/2 + a. Entry k is at
``address + 8k``, so LOAD_TYPES reads ntypes(ntypes+1)/2 entries. Bits 31:0 of
an entry hold C6 and bits 63:32 hold C12, both signed integers in units that
the host chooses and folds into the dispersion and repulsion tables. A pair
whose larger type is at or past the loaded ntypes uses C6 = C12 = 0.

6.4 Neighbor list
-----------------

A neighbor list is a stream of 16-bit words from ``address``. It holds
``count`` i-lists. An i-list is a header of two words followed by its j
entries. The following table gives the words.

.. table:: List words

   ========  =====  ============================================
   Word      Bits   Field
   ========  =====  ============================================
   header 0  13:0   i atom index
   header 0  15:14  3
   header 1  15:0   number of j entries in this list (0 allowed)
   j entry   13:0   j atom index
   j entry   15:14  class: 0 normal, 1 excluded, 2 scaled 1-4
   ========  =====  ============================================

The list is ``2 x count + npairs`` words long. The block reads whole beats and
ignores the words past the end of the list in its last beat. A half neighbor
list names each pair once, and a pair may also be listed as (j, i) with exactly
negated results. An i or j index at or past ``ATOM_COUNT``, a first header word
whose class is not 3, a j entry with class 3, or counts that do not add up
(a list that runs past ``npairs``, lists left when the words run out, or words
left after the last list) stop the ring. An index equal to its own list's i
index is treated as any other pair and gives r^2 = 0.

6.5 Force record and trailer
----------------------------

STORE_FORCES writes one 32-byte record for each atom below ``ATOM_COUNT``,
atom a at ``address + 32a``, and then one 64-byte trailer at
``address + 64 x ceil(ATOM_COUNT / 2)``. When ``ATOM_COUNT`` is odd, the upper
half of the last record beat is written with its strobes low. The following
tables give the record and the trailer.

.. table:: Force record

   =======  ==========================================================
   Bits     Field
   =======  ==========================================================
   63:0     force x, 48-bit accumulator sign-extended, 2^-20 kJ/mol/nm
   127:64   force y
   191:128  force z
   192      overflow x
   193      overflow y
   194      overflow z
   255:195  zero
   =======  ==========================================================

.. table:: Trailer

   =======  ======================================
   Bits     Field
   =======  ======================================
   63:0     potential energy, signed, 2^-32 kJ/mol
   127:64   virial xx, signed, 2^-32 kJ/mol
   191:128  virial yy
   255:192  virial zz
   319:256  virial xy
   383:320  virial xz
   447:384  virial yz
   511:448  zero
   =======  ======================================

With ``clear`` set, each accumulator is set to zero, with its overflow bits,
as it is read out, and the energy and virial totals are set to zero after the
trailer has been taken. Only the accumulators of atoms below ``ATOM_COUNT`` are
read and cleared.

EXPORT_FORCES writes the record of atom ``first + k`` at ``address + 32k`` for
k from 0 to ``count - 1``, in the same format and two records to a beat, with no
trailer. When ``count`` is odd, the upper half of the last beat is written with
its strobes low. With ``clear`` set, each exported accumulator is set to zero,
with its overflow bits, as it is read out. EXPORT_FORCES never reads, writes or
clears the energy and virial totals.

6.6 Import records and index list
---------------------------------

IMPORT_FORCES reads ``count`` force records in the format of table 6.5, record
k at ``address + 32k``, and ``count`` index words, word k at ``index + 2k``.
Both are read as whole 64-byte beats. The upper record of the last record beat
when ``count`` is odd, and the index words past ``count`` in the last index
beat, are read and ignored. The following table gives the index word.

.. table:: Index word

   =====  ========================================
   Bits   Field
   =====  ========================================
   13:0   atom index, below ``ATOM_COUNT``
   15:14  zero
   =====  ========================================

Record k is added into the accumulator of the atom that word k names. The low
48 bits of each 64-bit component are added modulo 2^48, and bits 63:48 are
ignored. The record's overflow bits 194:192 are ORed into the atom's overflow
bits, and an addition that wraps sets the component's overflow bit, as for a
pair (section 7.6). Bits 255:195 of an import record are ignored. An atom may
appear several times in one index list, and every occurrence is added.

The records are added in list order. The import stops at the first position p
that fails one of the following checks, in this order of rank:

1. AXI_READ, when the beat holding index word p or the beat holding record p
   returned SLVERR or DECERR.
2. LIST_FORMAT, when bits 15:14 of index word p are not zero.
3. INDEX, when the atom index of word p is at or past ``ATOM_COUNT``.

The cause reported is the first of these that applies at p. Every record before
p has been added and none at or after p, whatever the read latencies, so the
cause and the accumulators after an error are deterministic. A record is never
added under an index word that came back with an error response.

6.7 Cell table
--------------

The cell table of a BUILD_LIST holds one 4-byte entry for each cell of the
grid. The entry of cell (x, y, z) has the index c = x + nx (y + ny z) and is
at ``cells + 4c``. The table is read in whole beats, and the entries past
index nx ny nz - 1 in its last beat are ignored. The following table gives an
entry.

.. table:: Cell table entry

   =====  =====  ========================================
   Bits   Field  Format
   =====  =====  ========================================
   15:0   first  first atom of the cell
   31:16  count  atoms in the cell, 0 for an empty cell
   =====  =====  ========================================

The atoms of a cell are ``first`` to ``first + count - 1`` in the atom store.
Every entry of the table is checked, whether its cell is a home cell or not
and whether it is empty or not. An entry whose ``first + count``, formed
without wrap, is above ``ATOM_COUNT`` is an INDEX error.

6.8 Exclusion rows
------------------

With ``excl`` set, a BUILD_LIST reads the exclusion row of every atom of its
home cells. The row of atom a is the 64-byte beat at ``rows + 64a`` and holds
32 words, word k at ``rows + 64a + 2k``. The following table gives a word.

.. table:: Exclusion word

   =====  =======  ================================================================
   Bits   Field    Format
   =====  =======  ================================================================
   13:0   partner  atom index, ignored in an empty word
   15:14  class    0 empty word, 1 excluded, 2 scaled 1-4, 3 not allowed
   =====  =======  ================================================================

A word of class 1 or 2 gives the class of the pair of atom a and its partner.
When several words of one row name the same partner, the lowest of them gives
the class. A row is judged as a whole, and the first of the following that
applies is its error:

1. AXI_READ, when its beat returned SLVERR or DECERR.
2. LIST_FORMAT, when a word has class 3.
3. INDEX, when a word of class 1 or 2 names a partner at or past
   ``ATOM_COUNT``.

Without ``excl`` no row is read.

6.9 Built list
--------------

A BUILD_LIST writes its i-lists in the format of section 6.4, back to back from
``address``, as 16-bit words of which 32 fill a beat. Each list has a header
of two words, with the count word from 1 to 256, followed by its entries. The
lists are taken in the order of section 8.5, so a completed build has written
``2 x LIST_NLISTS + LIST_NPAIRS`` words. Every beat is written with the
strobes of the words it holds set and the others low, so only the last beat of
a build can have strobes low. Nothing is written at or past
``address + 2 x count``.

6.10 Grid beats
---------------

A SPREAD_CHARGES sends four beats for each atom, atoms in increasing index
from ``first``, and beat a (0 to 3) of an atom holds the contributions of its
grid plane ``px(a)`` along x. Section 7.8 defines the grid points ``px(a)``,
``py(b)`` and ``pz(c)`` and the contribution ``v(a, b, c)``. The following
table gives the fields of a beat.

.. table:: Grid beat

   ==========  ================  ====================================================
   Signal      Bits              Field
   ==========  ================  ====================================================
   ``tdata``   32(4b+c)+31 to    ``v(a, b, c)`` for b and c from 0 to 3, signed, 2^-28 e
               32(4b+c)
   ``tuser``   8:0               ``px(a)``, 0 to Kx - 1
   ``tuser``   17:9              ``py(0)``, 0 to Ky - 1
   ``tuser``   26:18             ``pz(0)``, 0 to Kz - 1
   ``tuser``   27                abort, set on a closing beat only
   ``tlast``   —                 set on beat 3 of the last atom of the descriptor
   ==========  ================  ====================================================

The value at bits ``32(4b+c)`` belongs to grid point
``(px(a), (py(0) + b) mod Ky, (pz(0) + c) mod Kz)``, so ``py(b)`` and ``pz(c)``
follow from the first indices. A closing beat (section 9.3) has ``tdata``
zero, ``tuser`` bits 26:0 zero, the abort bit set and ``tlast`` set, and adds
nothing.

6.11 Group sums
---------------

STORE_GROUPS writes three beats (192 bytes) from ``address``. The ten group
pairs p are numbered as in section 7.9, and each holds two 64-bit sums in the
unit of the potential energy. STORE_GROUPS never reads, writes or clears the
energy and virial totals. The following table gives the layout.

.. table:: Group sums in memory

   ===================  =============================================
   Bytes                Field
   ===================  =============================================
   16p to 16p + 7       Lennard-Jones sum of group pair p, signed,
                        2^-32 kJ/mol
   16p + 8 to 16p + 15  Coulomb sum of group pair p, signed,
                        2^-32 kJ/mol
   160 to 191           zero
   ===================  =============================================

Every strobe of the three beats is high. With ``clear`` set, each sum is set
to zero as it is read out.

7. Arithmetic
=============

7.1 Conventions
---------------

This section defines every pair result bit for bit. All quantities are
integers. ``floor`` rounds toward minus infinity, and ``>>`` is an arithmetic
right shift, which is floor division by a power of two. ``bitlength(v)`` is the
number of bits of a non-negative v (0 for 0). ``sat_n(v)`` limits v to the
signed n-bit range, and ``wrap_n(v)`` reduces it modulo 2^n into that range.
Each pair uses the register values of the run register set of its RUN_PAIRS
(section 8.3).

7.2 Geometry
------------

The box is a lower-triangular matrix whose rows are the box vectors
a = (ax, 0, 0), b = (bx, by, 0) and c = (cx, cy, cz). ``BOX_X``, ``BOX_Y`` and
``BOX_Z`` hold the diagonal ax, by and cz as unsigned values, and ``BOX_BX``,
``BOX_CX`` and ``BOX_CY`` hold bx, cx and cy as signed two's-complement values,
all in units of 2^-24 nm. An atom's x, y and z fields are its fractions sx, sy
and sz of the box vectors, so its position is sx a + sy b + sz c. With the
three off-diagonal registers at zero the box is orthorhombic.

For a pair of atoms i and j the block computes the pair vector (x, y, z) from i
to j's nearest image in the following steps. Values of steps 2 and 3 are in
half units of 2^-25 nm.

1. For each axis k in x, y and z, ``u_k = (pos_i,k - pos_j,k) mod 2^32``. The
   sign ``g_k`` is bit 31 of ``u_k``, and the magnitude is
   ``m_k = 2^32 - u_k`` when ``g_k`` is set and ``u_k`` otherwise, so
   ``0 <= m_k <= 2^31``.
2. For a fraction axis k and a box register R, the term ``T(k, R)`` has the
   magnitude ``floor(m_k x |R| / 2^31)`` and is negative when ``g_k xor
   (R < 0)`` is set. The sums are ``z0 = T(z, cz)``,
   ``y0 = T(y, by) + T(z, cy)`` and
   ``x0 = T(x, ax) + T(y, bx) + T(z, cx)``.
3. One shift along b, then one along a. When ``y0 > by``, ``y1 = y0 - 2 by``
   and ``x1 = x0 - 2 bx``. When ``y0 < -by``, ``y1 = y0 + 2 by`` and
   ``x1 = x0 + 2 bx``. Otherwise ``y1 = y0`` and ``x1 = x0``. Then
   ``x2 = x1 - 2 ax`` when ``x1 > ax``, ``x2 = x1 + 2 ax`` when ``x1 < -ax``,
   and ``x2 = x1`` otherwise. Both comparisons are strict.
4. The distances along the axes are ``d_x = floor(|x2| / 2)``,
   ``d_y = floor(|y1| / 2)`` and ``d_z = floor(|z0| / 2)`` in units of
   2^-24 nm, and ``sgn_x``, ``sgn_y`` and ``sgn_z`` are set when x2, y1 and z0
   are below zero. A term or sum of zero is not below zero, whatever the signs
   of step 2.
5. When any ``d_k`` is 2^28 or more, ``r2 = 2^32 - 1``. Otherwise
   ``r2 = min(sum over k of floor(d_k^2 / 2^24), 2^32 - 1)``, in 2^-24 nm^2.

The pair contributes only when ``r2 < CUTOFF2``. A pair at or past the cutoff
adds zero force, energy and virial and still counts as one contribution to i
and one to j.

With the off-diagonal registers at zero, ``d_k = floor(m_k x L_k / 2^32)`` for
the box length ``L_k`` of axis k, and the shifts never act. A sign only
matters when its distance is nonzero, so the results are those of an
orthorhombic box with the same box lengths.

Listing a pair as (j, i) instead of (i, j) negates every term of step 2,
except on an axis with ``m_k = 2^31``, where both listings give the same exact
half-box term. The two vectors before the shifts then differ from exact
negatives by whole box vectors, which the shifts remove. Within the limits
below, the (j, i) listing therefore gives exactly the negated vector for every
pair inside the cutoff, and so exactly the negated force and the same energy
and virial, because only magnitudes enter the products and the sign is applied
last. A vector that ends exactly on the boundary ``|x2| = ax``, ``|y1| = by``
or ``|z0| = cz`` can come out the same in both listings, and the limits place
such a pair outside the cutoff.

The result is the minimum image when firmware keeps the box within these
limits: ``2 |bx| <= ax``, ``2 |cx| <= ax``, ``2 |cy| <= by``, and
``CUTOFF2 <= floor(floor(L / 2)^2 / 2^24)`` for each L of ax, by and cz, which
keeps the cutoff at or below half of the shortest diagonal after rounding. One
shift per axis then always reaches the region ``|x| <= ax / 2``, ``|y| <= by / 2`` and
``|z| <= cz / 2``, which holds the nearest image of every pair inside the
cutoff. The block does not check the limits. Outside them it computes the same
arithmetic, which stays deterministic and antisymmetric away from the half-box
planes, but the vector need not be that of the nearest image.

7.3 Segment index
-----------------

The table spans eight octaves of r^2 below the cutoff. With
``T = bitlength(CUTOFF2 - 1)`` and ``B = T - 8``, the table floor is
``F = max(min(FLOOR2, 2^T - 1), 2^B)``, so a floor at or above the cutoff
clamps every pair inside the cutoff into the floor's own segment. ``CUTOFF2`` must lie between
2^13 + 1 and 2^32 - 1.
For a pair inside the cutoff:

1. When ``r2 < F`` the pair raises ``FLAGS.CLAMP`` and ``q = F``, otherwise
   ``q = r2``.
2. ``p = bitlength(q) - 1``, so ``B <= p <= T - 1``.
3. The segment is ``n = 32 (p - B) + ((q >> (p - 5)) mod 32)``, 0 to 255.
4. With ``w = p - 5`` and ``rem = q mod 2^w``, the Horner variable is
   ``t = rem >> (w - 16)`` when ``w >= 16`` and ``t = rem x 2^(16 - w)``
   otherwise, so t is a 16-bit fraction of the segment.

Segment n thus covers ``q`` from ``2^(B+o) (1 + s/32)`` up to
``2^(B+o) (1 + (s+1)/32)``, with ``o = n div 32`` and ``s = n mod 32``.

7.4 Kernel lanes
----------------

There are three lanes: dispersion (slots 0 and 4), repulsion (slots 1 and 5)
and electrostatic (slots 2, 3, 6 and 7). The class map of the pair's class
selects each lane's slot or turns the lane off, and a lane that is off gives
zero. Each lane evaluates the force cubic and the energy cubic of segment n of
its slot with the same steps:

1. ``h = c3``.
2. ``h = wrap_32(c2 + ((h x t) >> 16))``, then the same with c1 and then c0,
   with c0 to c3 sign-extended.

The lane's coefficient K is C6 for dispersion, C12 for repulsion and
``q_i x q_j`` (a 32-bit product of the two 16-bit charges, 2^-24 e^2) for the
electrostatic lane. With hf and ef the force cubic's result and shift, and he
and ee the energy cubic's:

* ``sf_lane = sat_40((hf x K) >> ef)``
* ``e_lane = (he x K) >> ee``

The pair's force scalar is ``s = sat_40(sum of the three sf_lane)`` in units of
2^-16 kJ/mol/nm^2, and its energy is ``e = sat_64(sum of the three e_lane)``
in units of 2^-32 kJ/mol. A positive s pushes i away from j. When any of the
four ``sat_40`` limits acts, the pair force is saturated: the pair raises
``FLAGS.SATURATION`` and sets all three overflow bits of both atoms. This
happens for near-coincident atoms whose kernels grow past the scalar range.

7.5 Force and virial
--------------------

For each axis a:

1. ``f_a = floor(|s| x d_a / 2^20)``, which is below 2^47 because
   ``|s| <= 2^39`` and ``d_a < 2^28`` inside the cutoff.
2. The sign ``neg_a = sgn(s) xor sgn_a``, where ``sgn(s)`` is set for a
   negative s. The force on i is ``F_a = -f_a`` when ``neg_a`` is set and
   ``f_a`` otherwise, in 2^-20 kJ/mol/nm. The force on j is ``-F_a``.

For each of the six components ab in xx, yy, zz, xy, xz and yz, the virial
contribution is ``v = floor(d_a x f_b / 2^12)``, below 2^63, with the sign
``sgn_a xor neg_b``, in 2^-32 kJ/mol.

The 28-bit coefficients keep every Horner result below 2^29 in magnitude, so
the 32-bit wrap of section 7.4 and the 64-bit limit of the energy never act.
They stay in the definition as safety limits.

7.6 Sums
--------

The energy and virial of a pair are added only when its RUN_PAIRS has the
energy or virial flag set. Energy and virial totals are 64-bit sums modulo
2^64.

A force accumulator holds three 48-bit two's-complement components and an
overflow bit for each. A contribution is added modulo 2^48. The component's
overflow bit is set when an addition wraps (the exact sum leaves the signed
48-bit range) or when the contribution carries a set overflow bit. The force on
i is first summed over its i-list in the pipeline with the same rule, and that
sum and its overflow bits are added to i's accumulator once, at the end of the
list. The stored forces are therefore exact modulo 2^48 and sum to zero modulo
2^48 per component in any order. Without overflow bits they also sum to zero as
sign-extended values. With an overflow bit set, the bits reported may depend on
the order in which the hardware added, because wrapping depends on partial
sums.

7.7 List filter
---------------

BUILD_LIST passes or drops each candidate pair by a distance test of reduced
precision, defined bit for bit in this section. The test works with the six
box registers and ``LIST_CUTOFF2`` as sampled when the build is taken, and
with the positions in the atom store. It is set up once per build:

1. The magnitude ``|L|`` of a box register L is its value for ``BOX_X``,
   ``BOX_Y`` and ``BOX_Z``, and the absolute value of the signed register for
   ``BOX_BX``, ``BOX_CX`` and ``BOX_CY``, so that ``|-2^31| = 2^31``. ``o`` is
   the bitwise OR of the six magnitudes.
2. The shift ``sh`` is the number of leading zeros of ``o`` as a 32-bit value,
   or 31 when ``o < 2``.
3. Each register gives ``L16 = ((|L| x 2^sh) mod 2^32) >> 16``, written ax16,
   by16, cz16, bx16, cx16 and cy16, and its sign ``sL``, set for a negative
   off-diagonal register.
4. With ``C = LIST_CUTOFF2`` and ``e = 2 sh - 8``, the threshold is
   ``thr = min(C x 2^e, 2^32 - 1)`` when ``e >= 0`` and
   ``thr = (C + 2^-e - 1) >> -e`` otherwise.

For a candidate j of the i atom i the test takes these steps:

1. ``u_k``, ``g_k`` and ``m_k`` are those of step 1 of section 7.2, and
   ``n_k = m_k >> 16``, so ``0 <= n_k <= 2^15``.
2. The term ``T(k, L)`` has the magnitude ``(n_k x L16) >> 3`` and is
   negative when ``g_k xor sL`` is set. The sums are ``z0 = T(z, cz)``,
   ``y0 = T(y, by) + T(z, cy)`` and ``x0 = T(x, ax) + T(y, bx) + T(z, cx)``.
3. With ``Hb = by16 x 2^12``, ``Fb = by16 x 2^13`` and ``Fbx = bx16 x 2^13``,
   negated when bx is negative: when ``y0 > Hb``, ``y1 = y0 - Fb`` and
   ``x1 = x0 - Fbx``. When ``y0 < -Hb``, ``y1 = y0 + Fb`` and
   ``x1 = x0 + Fbx``. Otherwise ``y1 = y0`` and ``x1 = x0``. Then, with
   ``Ha = ax16 x 2^12`` and ``Fa = ax16 x 2^13``, ``x2 = x1 - Fa`` when
   ``x1 > Ha``, ``x2 = x1 + Fa`` when ``x1 < -Ha``, and ``x2 = x1``
   otherwise.
4. The distances are ``f_k = min(|v| >> 12, 65535)`` for v of x2, y1 and z0.
5. ``r2 = (f_x^2 >> 2) + (f_y^2 >> 2) + (f_z^2 >> 2)``.

The pair passes when ``r2 < thr``. Every value of steps 2 and 3 lies within
the signed 32-bit range, and r2 is below 2^32.

The test has the bound ``delta = 11 x 2^(15 - sh) + 5`` in units of 2^-24 nm
(3.4e-4 nm for a box of 3.47 nm, where sh is 6). Let
``d`` be the length of the vector ``(d_x, d_y, d_z)`` that section 7.2 gives
for the pair and ``c = sqrt(LIST_CUTOFF2 x 2^24)`` the list cutoff in the same
units. For a box within the limits of section 7.2, with ``LIST_CUTOFF2`` in
place of ``CUTOFF2``, every pair with ``d < c - delta`` passes. A pair at or
beyond the list cutoff may also pass. It is then listed, and a run whose
``CUTOFF2`` is below ``LIST_CUTOFF2`` gives it zero force, energy and virial.

7.8 Charge spreading
--------------------

A SPREAD_CHARGES uses the Kx, Ky and Kz of the ``SPREAD_GRID`` value it
sampled. For an atom with fractions fx, fy and fz (the 32-bit x, y and z
fields) and charge q (the signed 16-bit field), each axis k with its fraction
f and grid size K gives:

1. ``u = K x f``, exact. The grid index is ``g = u >> 32``, from 0 to K - 1,
   and the spline argument is ``T = (u >> 16) mod 2^16``, with ``A = 2^16 - T``.
2. The grid points are ``p(n) = (g - 3 + n) mod K`` for n from 0 to 3.
3. The weights, unsigned 16-bit fractions of 1, are

   * ``W(0) = floor((A^3 + 3 x 2^32) / (6 x 2^32))``,
   * ``W(3) = floor((T^3 + 3 x 2^32) / (6 x 2^32))``,
   * when ``T < 2^15``, ``W(2) = floor((M(T) + 3 x 2^32) / (6 x 2^32))`` and
     ``W(1) = 2^16 - W(0) - W(2) - W(3)``,
   * otherwise ``W(1) = floor((M(A) + 3 x 2^32) / (6 x 2^32))`` and
     ``W(2) = 2^16 - W(0) - W(1) - W(3)``,

   with ``M(s) = 2^48 + 3 s 2^32 + 3 s^2 2^16 - 3 s^3``. The three explicit
   weights are the cubic B-spline values ``M4(t + 3 - n)`` at
   ``t = T / 2^16`` rounded to the nearest multiple of 2^-16, which is never a
   tie, and the remainder weight, ``W(1)`` or ``W(2)``, is the largest of the
   four and lies within 1.5 units of its exact value. The four weights of an
   axis sum to exactly 2^16, and every weight lies from 0 to 43,691. The index
   of the remainder weight is written ``R``, 1 when ``T < 2^15`` and 2
   otherwise.

The contributions are formed from the magnitude ``Q = |q|`` (0 to 32,768) and
applied with the sign of q, in three levels, each along one axis:

1. ``cx(a) = Q x Wx(a)`` for a from 0 to 3, exact.
2. For each a, ``cxy(a, b) = floor(cx(a) x Wy(b) / 2^16)`` for the three b
   other than ``Ry``, and ``cxy(a, Ry) = cx(a)`` minus those three.
3. For each a and b, ``cxyz(a, b, c) = floor(cxy(a, b) x Wz(c) / 2^16)`` for
   the three c other than ``Rz``, and ``cxyz(a, b, Rz) = cxy(a, b)`` minus
   those three.
4. ``v(a, b, c) = cxyz(a, b, c)`` when q is zero or positive and
   ``-cxyz(a, b, c)`` when q is negative, a signed 32-bit value in units of
   2^-28 e.

The products are truncated, so every remainder of steps 2 and 3 is at least
its exact value and less than three units above it. No ``cxyz`` is negative,
and none exceeds ``cx(a) <= 32,768 x 43,691``, which is below 2^31. The 64
values of an atom sum to exactly ``q x 2^16``, an
atom of charge -q gives exactly the negated values of one of charge q, and a
charge of zero gives 64 zeros.

7.9 Group sums
--------------

Bits 103:102 of an atom record give its group, 0 to 3. The ten unordered
group pairs are numbered p = 0 to 9 in the order (0,0), (0,1), (0,2), (0,3),
(1,1), (1,2), (1,3), (2,2), (2,3), (3,3), and a pair of atoms whose groups are
a and b belongs to group pair (min(a, b), max(a, b)). The i atom's group is
read from its record together with its position, type and charge.

For every pair of a RUN_PAIRS with ``groups`` set, the block adds
``e_disp + e_rep`` to the Lennard-Jones sum of the pair's group pair and
``e_elec`` to its Coulomb sum, where each ``e_lane`` is the lane energy of
section 7.4 (zero for a lane that the class map turns off). Both sums are
modulo 2^64. A pair at or beyond the cutoff adds zero to both. The
electrostatic lane carries the Ewald correction of excluded pairs and the
scaled 1-4 pairs, as the class map selects. ``groups`` is independent of
``energy``: a run with ``groups`` and without ``energy`` adds to the group sums
and leaves the potential energy alone. A run without ``groups`` leaves the group
sums alone, whatever the group bits of its atoms.

Because the 64-bit limit of the pair energy never acts (section 7.5), the two
addends of a pair add up to exactly the energy ``e`` that the potential energy
receives. For runs that have both ``energy`` and ``groups`` set, the twenty
sums added together therefore equal the potential energy added by the same
runs, modulo 2^64. Like every sum of the block, the group sums do not depend
on list order, pipeline assignment or backpressure, and the group sums of the
regions of a decomposed system add up exactly to those of the whole system.

8. Operation
============

8.1 Descriptor order
--------------------

Descriptors take effect in ring order with one exception: a RUN_PAIRS may
overlap the RUN_PAIRS directly before it, because both only add into the
accumulators. At most two runs are in flight. The list of the next RUN_PAIRS is
read ahead while earlier runs are in flight, so back-to-back runs leave at most
64 idle cycles between them. Every other descriptor, and a RUN_PAIRS whose
predecessor is not a RUN_PAIRS, waits until every earlier descriptor has
finished its effect on the atom store, the tables and the accumulators.
STORE_FORCES waits until every earlier pair has been added to its accumulator.
EXPORT_FORCES and IMPORT_FORCES follow the same rule. A RUN_PAIRS after either
of them waits until it has completed, so no pair is in flight while an import
adds. STORE_GROUPS waits until every earlier pair has been added to the group
sums, and a RUN_PAIRS after it waits until it has completed. A BUILD_LIST runs alone. It waits until every earlier descriptor has
completed, and every later descriptor waits until the build has completed, so
no run, load, store, export or import overlaps a build. FENCE also waits until
every write has its response. It then adds the number of descriptors completed
since the previous FENCE, itself included, to ``COMPLETED`` and sets
``IRQ_STATUS`` bit 0 when its irq flag is set. A descriptor is completed when
its effect ends: a run when its last pair issues, a load when its last write is
done, a store or an export when its last write response has arrived, an import
when its last record has been added to its accumulator, a build when its
last write response has arrived and a STORE_GROUPS when its last write
response has arrived. A descriptor cut short by an error or an abort
does not count, and an abort leaves ``COMPLETED`` as it is. The number of
descriptors completed since the previous FENCE is kept through an error stop
and an abort, so the first FENCE of the next ring also adds the descriptors
that completed before the stop.

SPREAD_CHARGES follows its own rule, given in section 8.7. It is taken in
ring order, once every descriptor before it has been taken, and then waits for
earlier LOAD_ATOMS and BUILD_LIST descriptors and for room in the spread unit.
Only LOAD_ATOMS, BUILD_LIST and FENCE wait for it. A RUN_PAIRS may overlap the
RUN_PAIRS before it as if the SPREAD_CHARGES descriptors between them were not
in the ring. A SPREAD_CHARGES is completed when its last beat
has been transferred.

8.2 Meeting points
------------------

The following table states the outcome wherever two requests can meet on one
resource.

.. table:: Outcomes of meeting requests

   =================================================  =============================================
   Case                                               Outcome
   =================================================  =============================================
   two RUN_PAIRS add to the same atom                 order free, the sum is the same in any order
   STORE_FORCES after RUN_PAIRS                       sees every pair of every earlier run
   RUN_PAIRS after STORE_FORCES with clear            adds to the cleared accumulators only
   ``RING_TAIL`` written while ``ABORT_BUSY``         kept and honoured once the abort ends
   ``RING_TAIL`` written during the reset sweep       kept and honoured once the sweep ends
   ``CTRL.ABORT`` written while an abort runs         ignored
   register write and read in the same cycle          order free, each completes
   run registers written while a run is in flight     the run keeps the values it sampled
   run registers written while a run waits to start   the run may sample any mix of old and new values
   LOAD_TABLE or LOAD_TYPES while runs are in flight  waits for the runs, so runs see the old table
   ``IRQ_STATUS`` cleared as the engine sets the bit  the bit stays set
   a counter cleared as it counts                     the counter reads zero after the clear
   IMPORT_FORCES and RUN_PAIRS add to the same atom   order free, the sum is the same in any order
   one atom several times in one index list           every record is added, order free
   EXPORT_FORCES with clear, then IMPORT_FORCES       the import adds to the cleared accumulators
   EXPORT_FORCES after RUN_PAIRS or IMPORT_FORCES     sees every earlier pair and record
   RUN_PAIRS after IMPORT_FORCES                      waits until the last record is added
   two EXPORT_FORCES with overlapping ranges          in ring order; a clear by the first is seen
   abort during EXPORT_FORCES or IMPORT_FORCES        drained, then every accumulator is cleared
   error during IMPORT_FORCES                         records before the failing position added
   BUILD_LIST after any other descriptor              waits until that descriptor has completed
   any descriptor after BUILD_LIST                    waits for the build's last write response
   RUN_PAIRS with ``built`` after BUILD_LIST          runs the list of that build
   BUILD_LIST while a built list is held              the old list is dropped as the build starts
   LOAD_ATOMS while a built list is held              the list is kept and runs on the new atoms
   build registers written while a build runs         the build keeps the values it sampled
   build registers written while a build waits        the build may sample any mix of old and new
                                                      values
   abort during BUILD_LIST                            builder drained, no built list held
   reset during BUILD_LIST                            no built list, both list counts zero
   abort while a built list is held                   the list and both list counts are kept
   error stop of a later descriptor                   the built list and both list counts are kept
   list region over the cell table or rows            the list written is undefined
   SPREAD_CHARGES beside RUN_PAIRS                    both proceed, and the run's results and cycle
                                                      count are those it has alone
   SPREAD_CHARGES beside STORE_FORCES, EXPORT_FORCES  both proceed, neither changes the other
   or IMPORT_FORCES
   SPREAD_CHARGES after LOAD_ATOMS or BUILD_LIST      waits until that descriptor has completed
   LOAD_ATOMS, BUILD_LIST or FENCE after              waits until the last beat of every earlier
   SPREAD_CHARGES                                     SPREAD_CHARGES has been transferred
   SPREAD_CHARGES after SPREAD_CHARGES                sent in ring order, the second taken at once
   SPREAD_CHARGES while two are held                  waits until the first has completed
   RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS               the second run may overlap the first
   ``SPREAD_GRID`` written while a spread is held     the spread keeps the value it sampled
   error stop while a spread is held                  every spread taken before the stop is sent in
                                                      full, then the error is reported
   abort while a spread is held                       closing beat if a packet is open (9.3)
   reset while a spread is held                       ``tvalid`` low, no closing beat
   STORE_GROUPS after RUN_PAIRS                       sees every pair of every earlier run
   RUN_PAIRS after STORE_GROUPS with clear            adds to the cleared group sums only
   RUN_PAIRS after STORE_GROUPS                       waits until the last write response
   two overlapped runs, ``groups`` set on one only    only the pairs of the run with ``groups`` set
                                                      are added to the group sums
   STORE_FORCES and the group sums                    STORE_FORCES neither writes nor clears them
   STORE_GROUPS and the energy and virial totals      STORE_GROUPS neither writes nor clears them,
                                                      and the next STORE_FORCES adds the energy and
                                                      virial of every pair before it
   SPREAD_CHARGES beside STORE_GROUPS                 both proceed, neither changes the other
   two STORE_GROUPS in a row                          in ring order; a clear by the first is seen
   abort during a run with ``groups`` or during       drained, then every group sum is cleared
   STORE_GROUPS
   =================================================  =============================================

8.3 Run registers
-----------------

``BOX_X``, ``BOX_Y``, ``BOX_Z``, ``BOX_BX``, ``BOX_CX``, ``BOX_CY``,
``CUTOFF2``, ``FLOOR2`` and ``CLASS_MAP`` are sampled into one of two run
register sets when a RUN_PAIRS starts, together with its energy and virial
flags and the number of loaded types. A run starts
after the doorbell write that handed it over, once the run before the previous
one has left the pipelines, and increments ``RUNS_STARTED`` when it does.
Firmware writes these registers only while no handed-over RUN_PAIRS waits to
start. Firmware that changes them for a later run therefore writes them after
``RUNS_STARTED`` shows that the run before it has started and before the
doorbell write of the later run. Each register is written by an access of its own,
so a run that starts while they are being rewritten may take some old and some
new values, and a box mixed in this way can break the limits of section 7.2.

8.4 Run activity
----------------

A RUN_PAIRS is active from the cycle it starts until its last pair issues.
``CNT_RUN`` counts cycles in which at least one run is active.

8.5 List building
-----------------

A BUILD_LIST takes its cells from the cell table (section 6.7) and its grid
from the build registers. The home cells are the cells (x, y, z) with
``HOME_LO <= x, y, z <= HOME_HI`` on each axis, in increasing cell index c.
The i atoms are the atoms of the home cells, cell by cell and in increasing
index within a cell.

The candidates of an i atom in cell (x, y, z) lie in cell rows, each a run of
cells (x + dx, y + dy, z + dz) with one (dy, dz), taken in the following
order:

1. The own row (0, 0), which holds the own cell from atom i + 1 on and then
   the cells dx = 1 to R.
2. dz = 0 and dy = 1 to R, each with dx = -R to R.
3. dz = 1 to R, then dy = -R to R for each, each with dx = -R to R.

There are 1 + R + R (2R + 1) rows, 5 for R = 1 and 13 for R = 2. On a
periodic axis a coordinate is taken modulo the cell count of that axis, and
on an open axis a cell whose coordinate falls outside the grid is absent. The
candidate order is the rows in the order above, the cells of a row in dx
order, and the atoms of a cell in increasing index. The rows form a half
shell, so with a grid that keeps the rules of section 8.6 every pair of atoms
of home cells is a candidate exactly once, a pair of an atom of a home cell
and an atom of another cell at most once, and a pair of two atoms outside the
home cells never. No atom is a candidate of itself.

A candidate j is listed when the pair (i, j) passes the filter of section 7.7.
Its class is the one that the exclusion row of atom i gives for j, and 0
(normal) when that row does not name j or ``excl`` is clear. The listed
candidates of an i atom, in candidate order, are cut into i-lists of 256
entries, the last holding the rest. An i atom with no listed candidate has no
list.

When the build completes, ``LIST_NLISTS`` and ``LIST_NPAIRS`` hold the number
of lists and of entries written, ``LOADED`` bit 2 is set and the block keeps
the list address. ``LOADED`` bit 2 is cleared when a BUILD_LIST passes the
checks of section 5.4 and starts, so a build that stops or is aborted leaves
no built list, while the two counts keep the values of the last completed
build. The built list stays held through LOAD_ATOMS, through the error stop of
any other descriptor and through an abort. Reset clears it.

A RUN_PAIRS with ``built`` set runs the held list as a RUN_PAIRS with
``count = LIST_NLISTS``, ``npairs = LIST_NPAIRS`` and the kept list address
would, with the checks of section 6.4 against the ``ATOM_COUNT`` of that
moment.

8.6 Firmware rules for list building
------------------------------------

The block checks only the conditions of section 5.4 and the errors of section
9.2. Firmware also keeps the following rules, without which a built list can
miss pairs or hold wrong ones:

* The cells are at least the list cutoff divided by R wide, face to face, on
  every axis, so that every pair within the list cutoff lies within R cells
  along each axis. A grid that spans the box has every axis periodic, with
  at least 2R + 1 cells on each.
* The atoms of each cell are contiguous in the atom store, and no two cells
  share an atom.
* For a region of a decomposed system, the grid is a window of one global
  grid, and its open axes carry the halo cells around the home window. The
  atoms of the window must fit the atom store, with a global cell that
  appears on both sides of the window counted twice.
* Exclusion rows are symmetric. When the row of atom a gives a class for atom
  b, the row of atom b gives the same class for atom a, because a pair is
  found from whichever of its atoms holds the other in its half shell.
* The home cells are placed in x-fastest order, so that the atoms of a row of
  home cells are one contiguous range, which the build rate depends on.
* The halo cells of each neighboring region are placed in one contiguous
  block of the atom store, so that one EXPORT_FORCES covers them.
* ``LIST_CUTOFF2`` is at least the square of the force cutoff plus the skin
  plus delta (section 7.7), and the box keeps the limits of section 7.2 with
  ``LIST_CUTOFF2`` in place of ``CUTOFF2``.
* The build registers are written only while no handed-over BUILD_LIST waits
  to be taken, as for the run registers of section 8.3.
* The list region from ``address`` to ``address + 2 x count`` overlaps
  neither the cell table nor the exclusion rows.

8.7 Charge spreading
--------------------

The spread unit holds at most two SPREAD_CHARGES, the one whose beats it is
sending and one queued, each with its own ``first``, ``count`` and sampled
``SPREAD_GRID``, and sends them in ring order. Descriptors are taken in ring
order, so a SPREAD_CHARGES waits until every descriptor before it has been
taken, and an earlier descriptor that waits also holds it back. The
SPREAD_CHARGES is then taken, and its checks made, once every earlier
LOAD_ATOMS and BUILD_LIST has completed and the unit holds fewer than two.
Runs, stores, exports, imports and table loads in flight do not hold it back,
with one exception. A SPREAD_CHARGES with fourteen or more RUN_PAIRS and
SPREAD_CHARGES descriptors between it and an earlier RUN_PAIRS is not taken
before the last pair of that run has issued. No later descriptor other than
LOAD_ATOMS, BUILD_LIST and FENCE waits for a SPREAD_CHARGES. The atoms
therefore cannot change while they are spread.

The unit reads the atom records only in bank cycles in which the force
pipelines read no record from that bank, so a RUN_PAIRS never waits for it
and has the same timing and results with or without a spread beside it. With
``tready`` held high and no run beside it the unit sends one beat per cycle,
an atom every four cycles. A run that reads one bank in every cycle holds back
the spread of an atom in that bank until the run leaves it a free cycle.

8.8 Firmware rules for charge spreading
---------------------------------------

The block checks only the conditions of section 5.4. Firmware also keeps the
following rules:

* Each block spreads the atoms it owns and never its halo atoms, so that
  across a decomposed system every atom is spread by exactly one block.
* ``SPREAD_GRID`` is written only while no handed-over SPREAD_CHARGES waits to
  be taken, as for the run registers of section 8.3.
* The grid unit takes every beat in the end. A FENCE, a LOAD_ATOMS or a
  BUILD_LIST behind a spread, an error report and an abort all wait for the
  spread's beats.
* After an abort the grid of the node is invalid for that step. Firmware
  resets the grid unit's sums and then has every block spread again, and it
  hands this block a ring that holds SPREAD_CHARGES only after that reset.

8.9 Group sums in free-energy runs
----------------------------------

In an alchemical free-energy run, firmware gives the perturbed atoms the
charges and types of the current lambda window and marks the groups of the
system in the atom records (for example the ligand in group 1, a second
perturbed part in group 2 and the rest in group 0). On each sampled step it
runs the pairs with ``groups`` set and writes the sums with STORE_GROUPS, so
the host obtains every interaction energy between two groups, split into its
Lennard-Jones and Coulomb parts, and can weight the windows against each
other. The sampled step is LOAD_ATOMS, SPREAD_CHARGES, RUN_PAIRS with
``energy`` and ``groups``, STORE_FORCES with ``clear``, STORE_GROUPS with
``clear`` and FENCE. Steps that are not sampled run without ``groups``.

A STORE_GROUPS takes at most 20 x ``NUM_PIPES`` + 64 cycles from the cycle
in which it is taken, once every earlier pair has been added, to the cycle of
its last write beat, while the write channel is ready. With the block idle,
that interval lies inside the one from the arrival of the descriptor's ring
beat to its last write beat. A RUN_PAIRS with ``groups`` has the
same timing as without it.

9. Errors, abort and interrupt
==============================

9.1 Error stop
--------------

A bad descriptor, a list error or an AXI error response stops the ring. The
following table gives the cause codes.

.. table:: Error causes

   ====  ===========  ===================================================
   Code  Name         Cause
   ====  ===========  ===================================================
   0     NONE         no error
   1     BAD_OPCODE   unknown opcode
   2     RESERVED     a reserved bit is set
   3     MISALIGNED   an address has any of bits 5:0 set
   4     RANGE        count, slot, ntypes, export range or grid out of
                      range
   5     NOT_LOADED   an input of the descriptor is not loaded
   6     INDEX        an i, j or import index, a cell table entry's end or
                      an exclusion partner past ``ATOM_COUNT`` (sections 6.4,
                      6.6, 6.7 and 6.8)
   7     LIST_FORMAT  a bad header word, a j entry of class 3, an import
                      index word with bits 15:14 set or an exclusion word of
                      class 3
   8     LIST_COUNT   list and pair counts do not add up
   9     AXI_READ     SLVERR or DECERR on a read
   10    AXI_WRITE    SLVERR or DECERR on a write
   11    LIST_FULL    a built list would pass its capacity
   ====  ===========  ===================================================

On an error the block stops taking descriptors and discards list entries that
have not issued. Pairs already issued keep their contributions to both atoms,
and every open i-list is closed, so its force sum reaches its accumulator. When
everything in flight has drained, the block sets ``ERR_CAUSE``, ``ERR_ADDR`` (the
address of the descriptor that failed, or of the RUN_PAIRS, STORE_FORCES,
EXPORT_FORCES, IMPORT_FORCES, BUILD_LIST or STORE_GROUPS whose transfer
failed), ``STATUS.STOPPED`` and ``IRQ_STATUS`` bit 1.
``RING_HEAD`` then indexes the failing descriptor. Every descriptor before the
failing one completes, so when two errors occur, the one of the earlier
descriptor is reported. An AXI error on a list read names the RUN_PAIRS whose
list was being read, also when that list was read ahead while earlier runs
were still in flight. Such a run, and a RUN_PAIRS after it, may have started
before the error response arrived, because lists are read ahead. A run whose
list fails a check of section 6.4 has started, and the RUN_PAIRS after it may
have. No entry at or after the failing list word issues. A run that
started counts in ``RUNS_STARTED`` and its pairs issued before the stop keep
their contributions, but neither run counts as completed. A failed descriptor read may report an earlier
descriptor of the same read. A table or atom load cut short is
marked not loaded. An IMPORT_FORCES that fails keeps the records added before
its failing position (section 6.6), and an EXPORT_FORCES cut short by a write
error may have cleared accumulators that it read before the error. A
STORE_GROUPS always reads all twenty sums, so one with ``clear`` that stops on
a write error leaves every group sum zero. A SPREAD_CHARGES taken before the stop is sent in full, and the error is
reported once its last beat has been transferred. The ring stays stopped until
an abort.

9.2 Build stop
--------------

A BUILD_LIST stops at its first failing point in the following order, whatever
the read and write latencies:

1. The cell table entries in index order. An entry fails with AXI_READ when
   its beat returned SLVERR or DECERR, and with INDEX by the rule of
   section 6.7.
2. Then, for each i atom in the order of section 8.5, its exclusion row when
   ``excl`` is set, which fails by the rules of section 6.8.
3. And then that atom's lists in order. A list fails with LIST_FULL when the
   words written before it, its two header words and its entries add up to
   more than ``count``.

Every list before the failing point is written, and no word of the failing
list or of a later one. The build reports its stop only once every one of its
write responses has arrived. When any of them was SLVERR or DECERR the cause
is AXI_WRITE, otherwise the cause of the failing point. A write error can come
before the failing point is reached, and the lists after the failed write may
then be left unwritten. Nothing is ever written at or past
``address + 2 x count``. Cell table beats and exclusion rows past the failing
point may be read. A build that stops leaves no built list (section 8.5).

9.3 Abort
---------

Writing 1 to ``CTRL.ABORT`` sets ``RING_HEAD`` and ``RING_TAIL`` to zero at
once and sets ``STATUS.ABORT_BUSY``. The block drains all work in flight as for
an error, clears the force accumulators, the energy and virial totals, the
group sums,
``ERR_CAUSE``, ``ERR_ADDR`` and ``STATUS.STOPPED``, sets ``IRQ_STATUS`` bit 2 and
returns to idle. Ring registers written while ``ABORT_BUSY`` is set are kept and
honoured once it clears.

The write to ``CTRL`` is accepted in the cycle of the later of its address and
data transfers, or in the cycle in which the response of the previous register
write is transferred when that comes later. The write bursts in progress are
completed, and every write beat presented for the first time four or more
cycles after the write is accepted has its strobes low. A beat presented
earlier is held unchanged until it is transferred.

The abort reaches the spread unit two cycles after the write is accepted. It
stops the unit's reads and drops its queued SPREAD_CHARGES and every beat not
yet presented on ``m_axis_grid``, so no beat other than a closing beat is
presented for the first time three or more cycles after the write is accepted.
A beat already presented stays valid until it is transferred. When a packet is
then open, the unit presents one closing beat (section 6.10) with ``tlast`` and
the abort bit set. A packet is open when at least one of its beats has been
transferred and its beat with ``tlast`` has not. The abort ends only after
the closing beat has been transferred, so the grid unit always sees the
packet end. An abort between two packets sends no closing beat.

An abort during a BUILD_LIST drains the builder's reads and writes like other
work. The lists already written stay in memory, and no built list is held
afterwards. An abort while no build runs keeps the built list.

9.4 Interrupt
-------------

``irq`` is high while any bit of ``IRQ_STATUS`` is set with its enable bit in
``IRQ_ENABLE``. A bit is cleared by writing 1 to it.
