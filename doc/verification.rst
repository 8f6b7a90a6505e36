.. ============================================================================
.. verification.rst : test plan, checkers, proofs and mutants
.. ============================================================================

##########################
Villena-MDA Verification
##########################

1. Approach
===========

The testbench is written in Python with cocotb 2.1 and runs on the team
simulator. One transaction-level reference model in ``dv/model/vmd_model``
gives every expected value. It was written from the interface specification
without reading the RTL, and where the two disagreed the specification decided
which was fixed. Bound SystemVerilog checkers in ``dv/checkers`` hold the
concurrent assertions of every handshake, FIFO and invariant, and they are
compiled into every test module. A failing assertion stops the simulation and
fails the test that tripped it.

Every test is self-checking and runs on a fixed seed (``SEED``, default 1).
Top-level tests drive the register port with cocotbext-axi's AXI4-Lite master
and serve the memory port from cocotbext-axi's AXI4 RAM behind a latency
stage, which gives every read burst a random latency of 50 to 200 cycles with
many bursts in flight, and random backpressure on every channel. ``rst_n`` is
also the AXI reset, so the memory model is reset with the block. Each
top-level test has a watchdog in clock cycles, and a hang fails it.

The grid-unit sink checks ``m_axis_grid`` at the end of every cycle in which
it could see something new. With ``tready`` held high, a cycle in which
``rst_n`` is high, ``tvalid`` is low and no beat waits has nothing to check,
so after 16 such cycles in a row the sink waits for a change of ``rst_n`` or
``tvalid`` and samples the cycle in which it comes. A test that drives
``tready`` high, low, at random or in stretches asks for a sink that wakes in
every cycle (``grid_patterns``), and a pattern set without it fails the test.

A test case that fails and is listed in the Known Issues stays in the suite.
``dv/tests/known_failures.txt`` names it with its item, and the results
summary then reports it as known without failing the run. A listed case that
passes fails the run until its line and its item are removed. The list is
empty.

2. Reference model
==================

The model has two paths. The bit-exact path reproduces interface section 7
on Python integers and the descriptor, error and ordering rules of sections 5,
8 and 9 at transaction level: from the memory image and register writes it
gives the force records, overflow bits, trailer, ``COMPLETED``, error cause and
address. The float64 path evaluates Lennard-Jones, Ewald real space with
SciPy's ``erfc``, exclusion corrections and 1-4 terms from the same
dequantized positions and charges, and bounds the accuracy of the fixed-point
path. The host-side kernel-table generator (``tables.py``) fits each segment's
force and energy cubic and chooses its shift so that no Horner step wraps.
``system.py`` builds the synthetic water box and its half neighbor lists.
The model's own checks are in ``dv/model/tests`` (pytest).

In a skewed box the bit-exact path follows the geometry steps of interface
section 7.2: six products that keep one bit below the length unit, one shift
along b and one along a with strict comparisons, and truncation toward zero.
With the off-diagonal registers at zero it gives exactly the release 1.0
distances. The float64 path takes the pair vector as the shortest of the 27
images around the fraction difference in Cartesian space. Under the limits of
interface section 7.2 that search holds the nearest image of every pair inside the
cutoff, and the model's checks compare the two paths there on random boxes.
Each product truncates by less than half a unit of 2^-24 nm and the final
step by at most another half. A component of the vector may therefore differ
from the exact image by up to 2 units along x, 1.5 along y and 1 along z.

``system.py`` also builds the water box as a rhombic dodecahedron or a
truncated octahedron in lower-triangular form, with the same molecules,
chains, exclusions and 1-4 pairs as the cubic box. The placement clearance and
the half list use the 27-image search. The diagonals are rounded to even
values, so that an off-diagonal of exactly half a diagonal stays exact and the
skew limits hold in integers. Test inputs also keep ``CUTOFF2`` at or below
floor(floor(L/2)^2 / 2^24) for every diagonal L, because a pair half a
diagonal apart must stay outside the cutoff after its distance is truncated.
The smallest box that holds the 0.8 nm cutoff in both shapes has 820 atoms.
The register values of the skewed boxes are given in the following table.

.. table:: Skewed water boxes

   ============  =====  ==========  ==========  ==========  ==========  ===========  ==========
   Shape         Atoms  BOX_X       BOX_Y       BOX_Z       BOX_BX      BOX_CX       BOX_CY
   ============  =====  ==========  ==========  ==========  ==========  ===========  ==========
   dodecahedron  820    37,974,860  37,974,860  26,852,280  0           18,987,430   18,987,430
   octahedron    820    36,914,626  34,803,444  30,140,666  12,304,875  -12,304,875  17,401,722
   dodecahedron  4,096  64,914,972  64,914,972  45,901,818  0           32,457,486   32,457,486
   octahedron    4,096  63,102,588  59,493,692  51,523,048  21,034,196  -21,034,196  29,746,846
   ============  =====  ==========  ==========  ==========  ==========  ===========  ==========

The bit-exact path also executes EXPORT_FORCES and IMPORT_FORCES
(``model.py`` and ``halo.py``). An export writes the records of atoms
``first`` to ``first + count - 1`` in the format of STORE_FORCES, keeps them
with the descriptor's address for the tests, and with ``clear`` zeroes those
accumulators and their overflow bits, leaving the energy and virial totals as
they are. An import reads the index words and records and hands them to the
import walk, which takes the positions in list order and stops at the first
one whose index or record beat failed (AXI_READ), whose word has bits 15:14
set (LIST_FORMAT) or whose atom is at or past ``ATOM_COUNT`` (INDEX), ranked in
that order. Every record before that position is added through the same
accumulator add as a pair, as the low 48 bits of each component modulo 2^48
with the record's overflow bits ORed in and a wrap setting its bit. The decode
checks of both opcodes (reserved bits, the alignment of both addresses, and
the count ranges) run in cause-code order with those of the other
descriptors. The export range and the loaded checks of both are head checks
against ``ATOM_COUNT`` as the earlier descriptors left it, and a descriptor
that fails one writes and clears nothing.

For the tests, ``halo.py`` also splits a water box into regions. Each atom
belongs to the cell of equal fractions along the three box axes that holds it
(2 x 1 x 1 cells for two regions and 2 x 2 x 1 for four), so in a skewed box
the cells follow the skewed axes. A region's atom store holds its owned atoms
first and then its halo, the atoms of each neighboring region that lie within
the cutoff of an owned atom or are listed with one, in one contiguous range per
neighbor. Every pair of the whole box's half list is placed on the region that
owns its i atom, in the same orientation, so each pair is listed once and every
force, energy and virial term is that of the whole box. Each halo range is
exported by one EXPORT_FORCES with clear, and the region that owns those atoms
gets an index list that maps each exported record back to its own owned atom.
Because one block serves every region in turn, each region runs two passes. The
first loads its atoms, runs its pairs, exports and clears every halo range, and
stores the owned sums with clear. Once every export is in memory, the second
reloads the atoms, restores the stored sums by an IMPORT_FORCES of that store
with the identity index list, imports the records of every neighbor and stores
again. The model's own checks run this plan on the reduced orthorhombic box and
dodecahedron in 2 x 1 x 1, 2 x 2 x 1 and 4 x 1 x 1 regions. They require the
owned forces to equal those of the whole box bit for bit, and the energies and
virials of the regions to sum exactly to the whole box's.

The bit-exact path also executes BUILD_LIST and RUN_PAIRS with ``built``
(``build.py``). It reproduces the filter of interface section 7.7 on Python
integers, the home cells, rows and merged ranges of section 8.5, the exclusion
classes, the cut into lists of at most 256 entries and the stop order of
section 9.2, and it writes the list words into its memory image, so a written
list is compared byte for byte. It keeps the built list, its counts and
``LOADED`` bit 2 as section 8.5 states. ``build.py`` also derives the bound
delta from the filter constants, and it counts the chunks, lone record reads
and table fill cycles of the walk under two issue policies: one range per
chunk, and one range with the start of the next range in the idle lanes.

The model's checks of BUILD_LIST are in ``dv/model/tests/test_build.py``, 97 of
the 212 model checks. The filter is checked by hand for its constants, at the
threshold and at the half box, and on 100,000 pairs in each of several
orthorhombic, skewed and random boxes. There every pair closer than
sqrt(``LIST_CUTOFF2``) - delta by the exact geometry must pass, the filtered
distance may read long by at most delta, and the float64 nearest image must
agree with the exact geometry within 3 units of 2^-24 nm. The walk is compared
with a reference written from the rules, every pair of atoms within reach must
be a candidate exactly once, and the built lists of the reduced and the
4,096-atom water box, a dodecahedron and an octahedron must hold every pair
within the list cutoff minus delta by float64 exactly once. Two regions split
along x and then along y must give the pairs of the whole box. The other
checks cover the exclusion classes, every stop cause at the first, a middle
and the last position, the capacity met exactly, passed by one word and zero,
a capacity 1 to 300 words past a failing write beat (AXI_WRITE), the decode,
range and built-run checks, the built-list state, the list registers, and a
RUN_PAIRS of the built list, whose forces, energy and virial must equal those
of a RUN_PAIRS of the host's list.

``make build-model`` counts the walk on the 4,096-atom water box with a 0.9 nm
list cutoff and R = 2 (7 x 7 x 7 cells, 738 candidates per i atom), and it
fails when a build reaches 70% of its lane slots with neither policy. The
figures are given in the following table.

.. table:: Lane slots of the walk on the water box

   =====  =====  ===================  ===================  ======
   Build  Lanes  One range per chunk  With the next range  Target
   =====  =====  ===================  ===================  ======
   large  32     70.1%                75.6%                >= 70%
   small  8      90.5%                93.8%                >= 70%
   =====  =====  ===================  ===================  ======

The walker issues chunks with the next range, and the lane-slot cases of
``list_builder_walk`` require its chunk count to equal the model's count of
that walk.

The bit-exact path also keeps the twenty group sums of interface section 7.9.
A RUN_PAIRS with ``groups`` adds each pair's dispersion plus repulsion lane
energy and its electrostatic lane energy into the two sums of its group pair,
modulo 2^64 and whatever its ``energy`` flag. STORE_GROUPS writes the sums in
the layout of section 6.11 and with ``clear`` zeroes all twenty, also when a
write error stops it. A reserved bit or a misaligned address refuses it before
it reads or clears anything. Abort and reset clear the sums, and STORE_FORCES
leaves them. For the invariant check the model keeps the energy of every run,
whatever its flags, and for every STORE_FORCES and STORE_GROUPS the runs since
the last clear. The float64 path gives the Lennard-Jones and Coulomb energy of
every group pair and the sums of the magnitudes of its pair energies. The
model's own checks of these rules, against a pair-by-pair reading of section
7.9, are in ``dv/model/tests/test_groups.py``.

3. Test plan
============

3.1 Unit tests
--------------

The units with their own testbenches and what each checks are given in the
following table. Expected values come from Python references written from the
specification.

.. table:: Unit test modules

   =============================  =======================================================================
   Module                         Cases
   =============================  =======================================================================
   ``prim_*``                     FIFO, arbiter and RAM wrappers against Python, both RAM mappings
   ``atom_store``                 loads and gathers at both sizes, reset in mid-gather, spread reads alone
                                  and beside gathers, builder reads and loads, which each win the bank
   ``regs``                       reset values, access types, strobes, SLVERR, irq, counters, first cycle,
                                  off-diagonal box registers with every strobe pattern and their outputs
   ``desc_engine``                every decode check and cause, ordering, fence, abort, sweep, rings,
                                  list read errors of runs read ahead, an abort and an error that
                                  drains at once in the cycle of a run request, ``STATUS.BUSY``
                                  through a run handed over last, job numbers,
                                  off-diagonals sampled per run and held while the registers are
                                  rewritten, STORE_GROUPS decode, order, timing, write error and
                                  abort, 0x0C as the unknown opcode
   ``dma``                        all clients under random latency, boundaries, rates, errors, drain
   ``list_streamer``              dealing, straddling headers, long lists, errors, drain, rate
   ``gather_sched``               exclusivity, credits, wait bound, list ends, drain bubbles, rate
   ``force_pipe``                 bit-exact pairs in every class and map, corners, saturation, wraps,
                                  skewed boxes, group sums of all ten group pairs with clear, reset and
                                  mixed run sets
   ``scatter``                    random sums, one atom every cycle, collisions, overflow, store, sweep
   ``reduce``                     collections with carries, back to back, clear and reset in mid-run,
                                  group read-outs with carries, backpressure, abort and reset
   ``halo_import``                counts around the beat and buffer sizes, duplicate atoms, ignored tails,
                                  bad index words and read errors at the first, a middle and the last
                                  position, drain and reset in mid-import, random jobs, index buffer
                                  bound, one add per cycle, 65,536 records
   ``dma_import``                 both import clients among random traffic, jobs of 1 to 33 beats at four
                                  offsets in a 1 KB block, one stream stalled while the other and
                                  descriptor reads flow, error beats flagged to the end of their burst
                                  with no DMA error, drain, 4,096 paired records at index and record
                                  latencies of 200 and 50 and the reverse
   ``list_builder_filter``        random boxes of six kinds with gaps and i switches, every shift from 0
                                  to 31, pairs at r2 of thr - 1, thr and thr + 1, shifts along b and a
                                  both ways with negative off-diagonals, ties at the half box, saturated
                                  distances, record loads on the chunk before a first chunk and in a
                                  cycle of their own, reset in mid-stream and during setup, a chunk in
                                  the first cycle after ``SETUP_LAT``
   ``list_builder_filter_large``  random builds and one-chunk i atoms over 32 lanes, with the i record in
                                  every bank
   ``list_builder_walk``          idle after reset and a walk started in the first cycle after it, the
                                  minimum periodic grids for R = 1 and 2, open axes, rows that wrap in x,
                                  sparse and empty home cells and empty windows, cells out of order with
                                  gaps and a halo block, cells of up to 40 atoms, INDEX and AXI_READ at
                                  the first, a middle and the last entry and both in one table, row beats
                                  with read errors, row jobs ahead of the end of a long table, a slow
                                  packer holding ``LB_CREDITS`` chunks, drain and reset in mid-walk,
                                  random grids and traffic, lane slots at water density
   ``list_builder_walk_large``    both reaches with cells of several 32-atom chunks, random walks, lane
                                  slots at water density, with 32 banks
   ``list_builder_pack``          lists of 0 to 513 entries with the 256th entry anywhere in a chunk,
                                  whole builds of the model's walk and filter, random streams, many short
                                  lists, exclusion classes with a partner named twice and class-0 words,
                                  every row error at the first, a middle and the last i atom, capacity
                                  met exactly, short by one word, at a list split and zero, cell table
                                  failures and an empty window, drain and reset in mid-list and mid-job,
                                  one chunk per cycle
   ``list_builder_pack_large``    the cases of ``list_builder_pack`` with 32 banks
   ``dma_build``                  builder reads among import and list traffic, jobs of 1 to 33 beats at
                                  four offsets in a 1 KB block, a stalled builder stream holding 15 slots
                                  while descriptor reads flow, error beats flagged to the end of their
                                  burst with no DMA error, builder and store writes in turn with partial
                                  last beats, one write beat per cycle, back-to-back 16-beat jobs at
                                  write latencies of 100 and 200, jobs at the packer's rate of five words
                                  per cycle that never fill its 16-beat buffer, random write latency, a
                                  write error, drain and reset
   ``spread_calc``                beats of every mix of fractions 0 and 2^32 - 1, T at 0, below 0.036,
                                  2^15 - 1 and 2^15, grid sizes 8, 13, 511 and 512 and charges 0, 1, -1,
                                  32,767 and -32,768, a few thousand random beats with ``advance`` low at
                                  random, each atom's planes 0 to 3 in order with idle cycles between
                                  any two planes and any last flag, flush pulses in traffic and in the
                                  cycle of an input, a flush after a whole or a part atom with its beats
                                  at every position followed at once by the next atom's plane 0, reset
                                  in mid-stream, each beat against the model
   =============================  =======================================================================

The ``halo_import`` bench serves both read streams with random latency and
backpressure, takes adds with a random ``add_ready``, and compares every add
and the cause and position of every stop with the model's import walk. It also
checks that each read job stays within 1 KB and continues where the previous
one ended, that no record job runs ahead of the index job covering it, that an
add follows within 8 cycles once its beats have landed and ``add_ready`` has
been high, and that the unit is idle within 32 cycles of ``drain``. The
benches of the descriptor engine and the scatter unit hold the import inputs
idle, and the scatter bench starts every read-out at atom 0 with its trailer.
Export and import through these two units are therefore tested at the top
level only, and their exclusion and queue properties are proved (section 4).

The descriptor engine bench holds both tags busy from the first cycle of a
drain until ``PIPE_LAT`` + 4 cycles after it, as the gather scheduler does.
Its drain-start cases (``test_abort_at_run_request`` and
``test_error_at_run_request``) raise ``CTRL.ABORT``, or an error of the run in
flight that drains at once, in the cycle in which the sequencer's start
condition for the next run is high. The run request then rises in the first
drain cycle, falls in the next one and is never handed over. The engine
checker's ``a_tag_free`` therefore checks the tag only of a request that rises
outside a drain.

In a skewed box the force pipeline bench takes the pair vector from the
reference model, and a pair whose result differs from the model's full pair
evaluation fails the case. Pairs are built from fractions chosen so that the
condition under test holds, and the model's intermediate terms confirm each
one before it is issued. The skewed box cases are given in the following table.

.. table:: Skewed box cases of the force pipeline

   ===============================  ==========================================================
   Case                             Stimulus and check
   ===============================  ==========================================================
   ``test_skewed_boxes``            random boxes in all eight sign patterns of the
                                    off-diagonals, pairs near and across the skewed faces
   ``test_skewed_listings``         every pair listed as (i, j) and as (j, i), forces exactly
                                    negated, energy and virial equal
   ``test_half_box_plane``          u = 2^31 on x, y or both inside the cutoff with odd
                                    register values, including the design review case
                                    (``BOX_X`` = 50,331,649, sy = 0.2), in both listings
   ``test_shift_directions``        pairs inside the cutoff that take the b shift, the a
                                    shift or both, each in both directions and listings
   ``test_skew_limits_and_cutoff``  off-diagonals at the skew limits, pairs with r2 equal to
                                    ``CUTOFF2`` (excluded) and ``CUTOFF2`` - 1 (included)
   ``test_largest_box``             diagonal registers at 2^32 - 1, off-diagonals at and past
                                    the limits, sigma near +-1/2, far and saturated r2
   ``test_two_skewed_boxes``        two run sets with different boxes on interleaved lists,
                                    noise on the set that no pair reads
   ===============================  ==========================================================

The force pipeline bench keeps the twenty group sums of its pairs. For every
pair of a run set with ``groups`` it takes the Lennard-Jones term (the
dispersion plus the repulsion lane energy) and the Coulomb term (the
electrostatic lane energy) from the model's lane steps, requires the two to
add up to the pair energy, and adds them into the two sums of the pair's group
pair. The sums are read through the group read port, one per cycle, and
compared with these. The reduction unit bench stands for the pipelines' group
sums, which answer a select in the next cycle and are zeroed as the unit asks,
and for the store write port. It compares every beat with the sums added over
the pipelines modulo 2^64. The engine bench stands for the read-out, which
takes 20 x ``NUM_PIPES`` + 6 cycles unless a case sets another time, and it
fails a read-out that starts while a pair is in flight, during another
read-out or beside a store read-out, and a clear of the sums during a
read-out. The group cases of the three benches are given in the following
table.

.. table:: Group sum cases of the unit benches

   ===============  ================================  ============================================================
   Bench            Case                              Stimulus and check
   ===============  ================================  ============================================================
   ``force_pipe``   ``test_group_sums``               pairs of random groups in all ten group pairs, in four
                                                      phases with ``energy`` set on both run sets, on each one
                                                      alone and on neither, with random ready and idle cycles, the
                                                      sums read after each phase and in two phases read with clear
                                                      and read again
   ``force_pipe``   ``test_group_sums_off``           runs without ``groups`` on atoms with random group bits, the
                                                      sums read zero
   ``force_pipe``   ``test_group_sums_mixed_runs``    interleaved lists of two run sets with ``groups`` on one of
                                                      them, both ways, each read with clear
   ``force_pipe``   ``test_group_sums_same_pair``     lists whose pairs each fall in one group pair, the ten group
                                                      pairs in turn, run in list order and then interleaved, with
                                                      wide tables, so that more than 20 low slices carry
   ``force_pipe``   ``test_group_clear_and_reset``    a read with clear before any pair, a clear-all after each
                                                      run, and a reset with pairs in the group path, after which
                                                      the sums read zero
   ``force_pipe``   ``test_group_energy_unchanged``   the same pairs with ``groups`` clear and then set on both
                                                      run sets, equal contributions, i totals, energy and virial
   ``reduce``       ``test_group_readout``            read-outs after reset and of random sums, once with every
                                                      sum at 2^64 - 1 so that every low slice carries on every
                                                      add, with and without clear, beats 8 x ``NUM_PIPES`` and 4 x
                                                      ``NUM_PIPES`` cycles apart and the last within 20 x
                                                      ``NUM_PIPES`` + 64 cycles of the start
   ``reduce``       ``test_group_backpressure``       ready high at rates of 0.02 to 0.9 with and without clear,
                                                      and ready low until the read-out stalls, every held beat
                                                      unchanged, no select past the sums of the beat after the
                                                      held one, every sum read and cleared once
   ``reduce``       ``test_group_abort``              an abort 1 to 20 x ``NUM_PIPES`` + 3 cycles into a read-out
                                                      with random ready ends it at once with one clear-all pulse,
                                                      and the next read-out gives zeros
   ``reduce``       ``test_group_reset``              reset 2, 3 x ``NUM_PIPES`` and 17 x ``NUM_PIPES`` cycles
                                                      into a read-out leaves no beat, clear or busy, and a
                                                      read-out with clear started in the first cycle after reset
                                                      runs in full
   ``reduce``       ``test_group_apart_from_totals``  collections and a clear of the energy and virial totals
                                                      leave the group sums and never clear them, and a read-out
                                                      with clear leaves the totals
   ``desc_engine``  ``test_decode_checks``            STORE_GROUPS misaligned, with a count, ``npairs``, ``irq``,
                                                      ``energy``, ``groups``, ``arg`` or index field bits, and
                                                      with a reserved bit and a misaligned address together,
                                                      ``groups`` on STORE_FORCES and FENCE, RUN_PAIRS bits 14 and
                                                      15
   ``desc_engine``  ``test_groups_step``              STORE_GROUPS with clear behind two overlapped runs and
                                                      without clear behind a STORE_FORCES, ``groups`` on the first
                                                      and third of three runs: each read-out starts more than
                                                      ``PIPE_LAT`` cycles after the last issue and never beside a
                                                      store read-out, and the next run and the FENCE wait for the
                                                      read-out and the write response
   ``desc_engine``  ``test_groups_timing``            two STORE_GROUPS in a row with the read-out ending before,
                                                      after and with the write response: the second starts within
                                                      8 cycles of the later end
   ``desc_engine``  ``test_groups_write_error``       a write error with clear is reported after the whole
                                                      read-out and the drain, nothing behind it runs, and the
                                                      abort then clears the sums
   ``desc_engine``  ``test_groups_abort``             an abort during a read-out lets it finish in the drain and
                                                      clears the sums after it, a clean step follows, and an abort
                                                      before the read-out drops it and clears the sums
   ``desc_engine``  ``test_groups_beside_spread``     a spread taken during a read-out, the FENCE after both
   ``desc_engine``  ``test_groups_built_run``         two runs of the built list sample their own ``groups``
   ===============  ================================  ============================================================

The list builder's units are tested with benches of their own against the model
of section 2. The filter bench drives chunks of pairs that the model chose for
the condition under test, with their positions on the bank outputs, and
compares every lane's pass bit, and its r2 in stage 8, with the model's filter.
It also counts the shifts that its pairs reach. The walker bench serves the
cell table and the exclusion rows with random latency and backpressure and
stands for a packer with random credit returns and row readiness. It checks
every read job, every row passed on and every chunk against the candidate
ranges of each i atom, which it derives both from the walk rules in the test
and from the model. The packer bench feeds chunks under the walker's rules,
from the model's walk and filter or from random ranges and pass masks, serves
the write client with random readiness and response latency, and compares the
memory image byte for byte, the cause and both counts with the model's list
packing. After a drain the image must be a prefix of the model's. The
``dma_build`` bench adds both builder clients to the benches of ``dma`` and
``dma_import`` and compares every delivered beat and the memory image with its
requests. The rate case of ``list_builder_pack`` requires at least 0.95 chunks
popped per cycle while one chunk is offered in every cycle.

The bound checkers of the list builder are given in the following table.

.. table:: List builder checkers

   ================================  =========  ========================================================
   Checker                           Bound to   Assertions
   ================================  =========  ========================================================
   ``vmd_list_builder_chk``          top level  strobed bytes inside the list area and whole words,
                                                entries written equal to the lanes passed at ``done``
                                                and at most those at a stop, builder reads only while no
                                                run, load or import is active
   ``vmd_list_builder_walk_chk``     walker     quiet in reset and drain, idle after a drain, read jobs
                                                held and shaped, beats only of accepted jobs, rows
                                                unchanged and only after the whole table, one table
                                                error before any chunk, no chunk after a failure or the
                                                end chunk
   ``vmd_list_builder_chunks_chk``   chunks     each read followed by its chunk and only its banks, the
                                                record bank free of candidates, lane count equal to the
                                                range lengths, the end chunk alone, credits conserved,
                                                the item FIFO never full
   ``vmd_list_builder_filter_chk``   filter     known inputs, the record bank free of candidates, a
                                                first chunk only after a load, no chunk before
                                                ``SETUP_LAT``, the i position of every chunk, valid
                                                and tag delayed by ``FILT_LAT``, passes only on valid
                                                lanes
   ``vmd_list_builder_lane_chk``     lane       no component both above and below the half box, with
                                                covers of every shift direction
   ``vmd_list_builder_pack_chk``     packer     quiet in reset, start only when idle, chunk queue within
                                                the credits, each row ahead of its first chunk, open
                                                list buffers, held requests and data, jobs back to back
                                                from the list address within the capacity, only the last
                                                beat partial, one outcome after every response, words
                                                written equal to the counts and entries to the lanes
                                                passed
   ================================  =========  ========================================================

The checkers of the neighboring units cover the builder's interfaces. The
atom store checker asserts that a builder read meets no gather and no load
write. The DMA checkers assert that builder reads run one job at a time with
their errors flagged to the end of the burst and never reported, that the
builder read client holds at most 15 slots, that store and builder write jobs
never overlap and each data stream is taken only inside its own job, and that
a joined write job continues at the end of the open one and a held tail is
released below four bursts. The engine checker asserts that a build starts
from global idle with aligned fields, runs alone and reports once, that the
built list and its counts change only as interface section 8.5 states, and
``a_run_recorded`` (section 4.1).

The bound checkers of the group sums are given in the following table. The
pipeline checker's ``a_group_split`` checks every pair as finding DR-G1 of the
Design Review asks, and the testbench checks the twenty sums against the
energy added after every STORE_GROUPS (section 3.2).

.. table:: Group sum checkers

   ========================  ==============  ================================================================
   Checker                   Bound to        Assertions
   ========================  ==============  ================================================================
   ``vmd_pipe_groups_chk``   group sums      reset to zero, known controls and addends, at most one group
                                             pair a cycle, a select with clear in range, each high slice on
                                             the pair that its low slice took a cycle before and a carry owed
                                             only to that pair, every sum with its owed carry equal to a
                                             plain sum of its addends less what clears took (``a_sums``), the
                                             ten sums of each energy equal to the total of that energy's
                                             addends less what was cleared (``a_total_lj``,
                                             ``a_total_coulomb``), the read port one cycle after its select,
                                             with covers of one group pair twice in a row, a carry, a read
                                             with clear of a nonzero sum, a clear-all of nonzero sums and the
                                             last group pair
   ``vmd_pipe_lanesum_chk``  lane sum        the Lennard-Jones term equal to the dispersion plus the
                                             repulsion lane energy modulo 2^64 and the Coulomb term to the
                                             electrostatic lane energy, each low half one cycle and each high
                                             half two cycles after the lane energies (``a_lj_low``,
                                             ``a_lj_high``, ``a_coulomb_low``, ``a_coulomb_high``)
   ``vmd_force_pipe_chk``    pipeline        ``GROUP_LAT`` equal to the pipeline's group stage, which lies
                                             between the lane energies and the energy sum, at elaboration,
                                             every pair of a run set with ``groups`` adding exactly once,
                                             ``GROUP_LAT`` - 2 cycles after its input, into the group pair of
                                             its i and j groups, and nothing else adding, also after reset
                                             (``a_group_add``, ``a_group_add_after_reset``,
                                             ``a_group_one_pair``), the two addends of every pair adding up
                                             to the energy that the potential energy sum receives, whatever
                                             ``energy`` (``a_group_split``), zero energy from a lane that is
                                             off and from every lane of a pair outside the cutoff or of an
                                             entry that is no pair (``a_lane_zero``), a known read port
   ``vmd_reduce_chk``        reduction unit  a read-out started only while idle and busy until its third beat
                                             is taken or an abort, at most three beats, each only in a
                                             read-out and held until taken, the pad bits of the last beat
                                             zero, a select in range, at most one pipeline cleared a cycle
                                             and only in a read-out with clear, every sum of every pipeline
                                             cleared exactly once in such a read-out (``a_clear_once``,
                                             ``a_all_cleared``), the clear-all only in the cycle after an
                                             abort, which ends the read-out at once, quiet after reset
   ``vmd_desc_engine_chk``   engine          a one-cycle ``groups_start`` outside a drain, with no run in
                                             flight or requested and the streamer, scheduler, scatter unit,
                                             reduction unit, import unit and builder idle, together with its
                                             write job of three beats at an aligned address
                                             (``a_groups_from_idle``, ``a_groups_with_job``,
                                             ``a_groups_beats``), no run start, store read-out, collection,
                                             import or build while the read-out is busy, a drain that ends
                                             only after the read-out, ``groups_abort`` a one-cycle pulse with
                                             the error clear and the totals' clear, outside a drain and a
                                             read-out, the totals' clear only with an abort or once after a
                                             STORE_FORCES with clear, never after a STORE_GROUPS
                                             (``a_reduce_clear_cause``), all quiet in reset
   ``vmd_groups_chk``        top level       the store data port carrying the group beats or the scatter
                                             unit's beats, never both, no pair entering a pipeline while the
                                             sums are read or cleared (``a_no_pair_in_readout``), a read-out
                                             or clear-all only when the last pair entered at least the larger
                                             of ``GROUP_LAT`` and ``PIPE_LAT`` cycles before
                                             (``a_pairs_landed``), and a read with clear at least
                                             ``GROUP_LAT`` cycles after it, with covers of a read-out and of
                                             a held group beat
   ========================  ==============  ================================================================

3.2 Top-level tests
-------------------

Top-level tests run the small build unless their name says otherwise. Each
compares the stored forces, overflow bits, energy, virial and registers with
the bit-exact model. The modules and their cases are given in the following
table.

.. table:: Top-level test modules

   ============================  ============================================================================
   Module                        Cases
   ============================  ============================================================================
   ``top_regs``                  reset values and an access in the first cycle after reset, access rules,
                                 a fence bit cleared in the cycle the FENCE sets it, counters cleared in
                                 every cycle of a busy stretch
   ``top_ring``                  ring wrap, doorbells while busy, high ring address, odd size, fence counts,
                                 ``STATUS`` read until ``BUSY`` clears after a RUN_PAIRS handed over last
                                 (``BUSY`` set in every read with a run in flight, every pair issued when
                                 it clears, ``CNT_RUN`` not above ``CNT_BUSY``), then its forces stored
   ``top_store``                 loads then STORE_FORCES clear=1 and FENCE irq=1, irq masking
   ``top_step``                  full step on a water box: bit-exact, zero sum, float64 accuracy, utilization
   ``top_step_large``            the step on the large build
   ``top_triclinic_step``        the step on a rhombic dodecahedron and on a truncated octahedron of water
   ``top_triclinic``             pairs that take the b shift, the a shift or both in each direction, pairs
                                 on the half-box plane with odd register values, the skew at its limits in
                                 four sign patterns and every box register at its maximum, pairs at the
                                 cutoff and one below it across skewed faces, the box changed between
                                 back-to-back runs and rewritten while two runs are in flight, and the
                                 reset values, access and byte strobes of ``BOX_BX``, ``BOX_CX`` and
                                 ``BOX_CY``
   ``top_triclinic_large``       the step on the rhombic dodecahedron on the large build
   ``top_order``                 bit-identical forces across list orderings, splits and backpressure seeds
   ``top_overlap``               store between runs, registers rewritten per run, alternating i types
   ``top_perf``                  ``CNT_GAP_MAX`` of four back-to-back runs, which hold half of one list, so
                                 their utilization is printed without its target
   ``top_corners``               one bank, same j everywhere, boundary, exact cutoff, coincident atoms,
                                 empty and one-entry lists, accumulator overflow, scalar saturation
   ``top_abort``                 abort in the middle of a list then a step, abort then a new ring at once
   ``top_errors``                every cause code with its address and interrupt, a list read error of the
                                 third of four back-to-back runs while the first still issues
   ``top_reset``                 reset alone in mid-run, mid-store and mid-load, doorbell in the sweep
   ``top_random``                random rings on fixed seeds with reloads, stores, fences, varied lists and
                                 doorbells while busy, failing descriptors and aborts with recovery, every
                                 store, register and counter
   ``top_mix``                   random rings of every descriptor and flag on seeds 1, 2 and 4, three phases
                                 each, with box, cutoff, class map, build and charge grid registers changed
                                 between phases and between descriptors, and the energy and virial of a run
                                 carried through a STORE_GROUPS to the next trailer after a cleared store
   ``top_mix_large``             one seed of the mixed random rings on the large build (seed 501)
   ``top_mix_fresh``             the first BUILD_LIST after reset, on two corner cells, which must run first
                                 after the simulation starts because the packer's unknown words past a list
                                 showed only while its beat buffer was unwritten
   ``top_macros``                RAMs tiled onto the macro models: loads, an abort in the middle of a list,
                                 then a step in two back-to-back runs, with backpressure on every channel,
                                 and the ``top_ring`` case of a RUN_PAIRS handed over last
   ``top_halo``                  exports of one atom, of an odd count from an odd first, of the last atom and
                                 of ranges at the limit, with and without clear, each followed by a store,
                                 adjacent and back-to-back exports, RANGE one past the limit and for both
                                 wrapped ranges with nothing written or cleared, decode faults alone and
                                 combined, export write errors, NOT_LOADED for an export inside the
                                 ``ATOM_COUNT`` of an atom load cut short by a read error and an abort
   ``top_halo_import``           imports of one record, of one atom at distances 1 to 6 flagged then clean
                                 and clean then flagged, into one bank, of overflow bits and of wrapping
                                 adds, INDEX and LIST_FORMAT at the first, a middle and the last position and
                                 a word of 0xFFFF, read errors on records and index list with atom 0
                                 untouched, 4,096 records at index and record latencies of 200 and 50 and the
                                 reverse, the import rate, abort and reset in mid-import then a step, import
                                 and RUN_PAIRS back to back both ways with every j and record in bank 0
   ``top_halo_decomp``           a reduced orthorhombic water box in two regions with halo export and import
   ``top_halo_decomp_large``     a reduced rhombic dodecahedron in two regions on the large build
   ``top_build``                 the reduced water box built at a reach of 2 and of 1 on the minimum grid,
                                 then run with ``built`` against a run of the host list, periodic and open
                                 axes, empty cells and an empty home window, a dense cluster with lists over
                                 256 entries
   ``top_build_lists``           pairs at the list cutoff across every face of an orthorhombic
                                 and a skewed box, exclusion partners in the own cell, in a halo cell, beyond
                                 the cutoff and named twice, cells out of x-fastest order with a halo block
                                 between home cells, capacity met exactly and passed by one word, abort and
                                 reset in mid-build each followed by a clean step, grid registers written
                                 during a build, the built-list state through abort, load and error stops,
                                 RUN_PAIRS ``built`` with and without a list, and the grid registers' reset
                                 values, access, byte strobes and RANGE checks at each boundary
   ``top_build_errors``          decode faults and their ranking, INDEX and AXI_READ in the cell table, row
                                 AXI_READ, LIST_FORMAT and INDEX, and LIST_FULL, each at the first, a middle
                                 and the last i atom on three seeds, the first failing point of two faults,
                                 a capacity 1 to 300 words past the start of a failing write region on three
                                 seeds with their own write latencies, and an error on the last list beat
                                 alone at three write latencies
   ``top_build_decomp``          the reduced box in two regions along x and along y, each region building its
                                 own list, with halo export and import
   ``top_build_decomp_large``    the reduced box in two regions along x on the large build, and the full box
                                 along x and along y in ``make test-full``
   ``top_build_full``            the reduced box built and run with its rate and utilization printed, and the
                                 4,096-atom box in both shapes in ``make test-full``
   ``top_build_full_large``      the same on the large build
   ``top_spread``                SPREAD_CHARGES against the model with random ``tready``: fractions 0 and
                                 2^32 - 1, T at 0 and below 0.036 on every axis with charges 1, -1,
                                 -32,768, 32,767 and 0, grids of 8, 512 and sizes not a multiple of 4;
                                 negation symmetry; one atom, the last atom, a range ending at
                                 ``ATOM_COUNT``; every refused spread (wrapped ``first + count``, count 0,
                                 no atoms, first past the count, each grid field at 7 and 513, a
                                 reserved bit) with its cause and no beat; ``SPREAD_GRID`` reset, strobes
                                 and sampling; ``tready`` low for thousands of cycles with
                                 ``SPREAD_STALL``; two spreads held before a run, a third that waits;
                                 LOAD_ATOMS, BUILD_LIST and FENCE after a spread; RUN_PAIRS,
                                 SPREAD_CHARGES, RUN_PAIRS with ``CNT_GAP_MAX``; an error stop behind a
                                 spread; a spread in the bank that every j of a run reads; aborts with
                                 ``tready`` low and high, with a job queued and between packets; resets
                                 with ``tready`` low and high, each followed by a first-cycle access and a
                                 clean spread
   ``top_spread_full``           the reduced water box spread alone (one beat per cycle, accuracy against
                                 float64) and in front of its RUN_PAIRS (results, counters and cycles equal
                                 to the run behind a one-atom spread), and the 4,096 atoms spread alone
   ``top_spread_large``          the reduced water box spread alone and beside its run on the large build
   ``top_spread_full_large``     the 4,096 atoms spread alone on the large build
   ``top_groups``                the reduced water box with solute groups, and with random groups in four
                                 back-to-back runs (float64 group accuracy, utilization, ``CNT_GAP_MAX``),
                                 every atom in each group, excluded and 1-4 pairs in every group pair and a
                                 run of excluded pairs alone, group and ignored record bits in runs without
                                 ``groups``, near-coincident pairs at the table floor, and a built list with
                                 ``groups`` against the host list
   ``top_groups_store``          STORE_GROUPS before any load, with and without clear, three in a row and
                                 beside STORE_FORCES, two overlapped runs with ``groups`` on one of them both
                                 ways, write errors on each beat with and without clear, misaligned
                                 addresses and reserved flag bits and fields with nothing written, abort and
                                 reset in mid-run with ``groups`` and in mid-STORE_GROUPS, each followed by
                                 zero sums and a clean step, each reset with an access in the first cycle
                                 after it, STORE_GROUPS behind a run and a spread in both orders, writing
                                 while the spread still sends, the first passes of two regions on 24,000
                                 pairs of the solute box, whose group sums add up to the whole box's, the
                                 read-out time against 20 x ``NUM_PIPES`` + 64 cycles, and STORE_GROUPS
                                 with and without clear while the memory holds its write data channel, so
                                 that the group beats wait on the store path
   ``top_groups_full``           16,000 pairs of the reduced box without ``groups``, then with solute and
                                 with random groups at the same memory timing (results, counters and cycles
                                 equal, float64 group accuracy), and the 4,096-atom box the same way with
                                 its utilization in ``make test-full``
   ``top_groups_full_large``     the same on the large build with 32,000 pairs of the reduced box, and the
                                 read-out time with and without clear
   ``top_mix_faults``            AXI read errors on ring, list, import, cell-table and exclusion beats, write
                                 errors on store, export, built-list and group beats, the build stops, and
                                 NOT_LOADED of every input after a load cut by a read error, each at a
                                 random place of a random ring with its report, counters, accumulators and
                                 written memory checked before the abort, each followed by a clean ring
                                 (seed 7002), and two rings that carry a run's energy and virial through a
                                 STORE_GROUPS to the next trailer, after a cleared store and behind an
                                 earlier STORE_GROUPS (Design Review, DR-V1)
   ``top_mix_faults_decode``     decode faults of every opcode and list faults of runs and imports the same way
                                 (seed 7001)
   ``top_mix_faults_aborts``     aborts in the middle of every long descriptor and at random cycles, and
                                 resets in mid-traffic with an access in the first cycle after them (seed
                                 7003)
   ``top_mix_faults_large``      the first BUILD_LIST after reset of ``top_mix_fresh`` on the large build,
                                 and in ``make test-full`` list, store, import and exclusion-row errors, a
                                 NOT_LOADED, an abort in mid-run, an abort at a random cycle and a reset in
                                 mid-spread on the large build (seed 7005)
   ============================  ============================================================================

A missed utilization or idle-gap target fails the case that measures it.
Utilization of at least 85% is required of the steps of ``top_step``,
``top_step_large``, ``top_triclinic_step`` and ``top_triclinic_large`` on the
reduced and the full boxes, of the run of the full box's built list in
``top_build_full`` and ``top_build_full_large``, of the four runs with groups
in ``top_groups`` and of the full-box runs with groups in ``top_groups_full``
and ``top_groups_full_large``. ``CNT_GAP_MAX`` of at most 64 cycles is required
of the back-to-back runs of ``top_perf``, ``top_triclinic``, ``top_spread`` and
``top_groups`` and of the full-box runs with groups. Where a target is stated
for other runs, the figure is printed with the reason instead. This holds for
the utilization of the reduced box's built list and of parts of a list, and
for ``CNT_GAP_MAX`` of a lone RUN_PAIRS. The other rate targets fail their
cases in the same way: the lane slots of the full box's build in
``top_build_full`` and ``top_build_full_large``, the beats per cycle of every
spread of ``top_spread_full`` and ``top_spread_full_large``, and the extra
cycles of the full box's step with a spread.

The fault rings of the four ``top_mix_faults`` modules draw every ring from
the case's own seed alone, which each case logs. Their clean rings draw
RUN_PAIRS with 34%, STORE_FORCES 10%, EXPORT_FORCES 8%, IMPORT_FORCES 9%,
SPREAD_CHARGES 9%, STORE_GROUPS 8%, BUILD_LIST 6%, RUN_PAIRS ``built`` 6%
(once a list is held), LOAD_TABLE 4% and FENCE 6%, behind the reloads that the
last fault made necessary and ahead of a STORE_FORCES, a STORE_GROUPS and a
FENCE. A clean ring holds 2 to 6 drawn descriptors in ``top_mix_faults_decode``
and ``top_mix_faults_aborts`` and 0 to 2 in the other two, and an error ring 0
to 3 in front of the failing descriptor and 0 to 2 behind it. Each module logs
the meeting points of the Interface Specification, section 8.2, that its rings
brought together and checked, and the (descriptor, cause) pairs it reached.
``top_mix_faults`` reached six cause codes (AXI_READ, AXI_WRITE, INDEX,
LIST_FORMAT, LIST_FULL and NOT_LOADED) and 12 rows, ``top_mix_faults_decode``
eight (AXI_READ, BAD_OPCODE, INDEX, LIST_COUNT, LIST_FORMAT, MISALIGNED, RANGE
and RESERVED) and 20 rows, so the default run reaches all eleven cause codes.
Each of these cases fails unless its seed has reached the rows and cause
codes that its module lists, which are those given here.
``top_mix_faults_aborts`` reached 24 rows, among them every abort and reset
row of a build, a spread, an export or import and a run with ``groups``, a
second abort during an abort and ``RING_TAIL`` written during the reset sweep.
It aborts every long descriptor and at random cycles, and resets a run with
``groups``, a build, a spread and an export. The resets of a plain run, an
import, a STORE_GROUPS and a STORE_FORCES run only in the plans of ``make
test-full`` (``top_mix_faults`` cases ``full_box_faults_a`` to ``_d``, seeds
7101 to 7104), as does the large build's fault ring, which reached 12 rows and
four cause codes. The
rows that these rings cannot reach, because the rings write no register while
descriptors are in flight, are reached by directed cases: register writes and
reads in one cycle, the fence bit and counters cleared as they are set
(``top_regs``), run registers written while a run is in flight or waits
(``top_overlap``), build registers written during a build and the built-list
state through loads, builds and stops (``top_build_lists``), ``SPREAD_GRID``
written while a spread is held (``top_spread``), ``RING_TAIL`` written while
``ABORT_BUSY`` (``top_abort``) and a list region over the cell table or rows,
whose result is undefined and only its stop is checked (``top_build_errors``).

The skewed-box corner cases of ``top_triclinic`` use a few dozen atoms in
boxes just over twice the 0.8 nm cutoff, so that pairs inside the cutoff reach
across the skewed faces. Every pair set runs twice, listed as (i, j) and then
as (j, i), with a STORE_FORCES after each run. No two pairs share an atom, so
besides matching the model the two stores must be equal and the two atoms of
each pair must hold exact negatives. A pair whose nearest image, found in
float64 among 27 images, lies inside the cutoff must give a force, and one
outside it must give none. The box-change cases require ``CNT_GAP_MAX`` of at
most 64 cycles over their runs, and each of their runs must give other forces
under the box of the run before, so that a run that took a stale box fails.

The error cases of ``top_halo`` and ``top_halo_import`` read every
accumulator of the stopped block through the hierarchy before the abort clears
it and compare it with the model. After an abort every accumulator is zero and the atoms are not loaded,
so ``export_refused_not_loaded`` writes random forces and overflow bits into
every accumulator row through the hierarchy, and into the model, before each
refused export. The stopped block must then hold those rows unchanged and must
have written nothing. Import results are also compared with a sequential
reading of the import rule written in the test itself, so that a fault of the
model shows as a disagreement. The read-error cases, and one INDEX and one
LIST_FORMAT word at each position and the word 0xFFFF, run at three latency
settings (random 50 to 200 cycles, fixed 4 cycles, and a slow index list with
fast records), and each case must give the same cause and accumulators at all
three. In ``import_and_run_back_to_back`` the run's first list read must
follow the last beat of every import read on ``m_axi``, and the reverse, while
the scatter checker watches the depth of the bank 0 queue. ``import_rate``
imports 4,096 records at a fixed read latency of 100 cycles without
backpressure. From the cycle in which each position's index and record beats
landed, it computes the finish of an import that adds one record per cycle
whenever its data is there, and the fence interrupt must follow within 64
cycles of that finish.

Every build case compares the list in memory with the model's byte for byte,
with a canary pattern around the list region that must stay untouched, and
reads ``LIST_NLISTS``, ``LIST_NPAIRS`` and ``LOADED`` against the model. The
list read back is also checked for completeness independently of the model:
every pair of the box within the list cutoff less the bound delta of the
Interface Specification, section 7.7, found in float64, must be listed exactly
once, and no pair twice. After an AXI_WRITE stop only the words from the
failing beat on, which the specification leaves undefined, are skipped. A stop
must be reported with no write response still due. ``write_error_on_last_beat``
puts an error on the last list beat of a clean build, where the builder's done
and the error report meet, and requires AXI_WRITE with no built list.

``top_halo_decomp`` runs the region plan of section 2 on one block without
backpressure, each region's pass in a ring of its own that ends in a FENCE.
Every store and export is compared with the model. The owned rows of the final
stores must equal the model's store of the whole box bit for bit, their halo
rows must be zero with no overflow bit, and the energies and virials of the
first stores must sum exactly to those of the whole box.

After every STORE_GROUPS of every test the testbench compares the 192 bytes
written with the model, bytes 160 to 191 included, and requires the twenty
sums to add up to the pair energy of the runs with ``groups`` since the last
clear. Where two checked trailers of one energy total, or its clear and one
trailer, bound exactly those runs and every one of them has ``energy``, the
sums must also add up to the difference of the energies that the block stored.
A run with ``groups`` must give the results, the counters and the cycles from
the doorbell to the FENCE interrupt of the same run without it. The two runs
read the same list and write the same buffers from the same place in the ring,
with the memory latencies drawn from one seed. The read-out time of STORE_GROUPS is
measured with the block idle and the write channel always ready. Its take is
not visible at the ports, so the count starts at the first arrival of the ring
beat that holds it on the read data channel after the doorbell, which can only
lengthen the interval, and ends with the handshake of its third data beat.
The group sums of a run must lie within 1e-5, relative to the sum of the
magnitudes of the pair energies, of each group pair's float64 Lennard-Jones
and Coulomb energy.

The mixed random rings of ``top_mix`` draw every descriptor with every flag
in phases of 14 draws, each followed by a STORE_FORCES, a STORE_GROUPS and a
FENCE with irq. A draw is a single descriptor or, 35% of the time, a short run
of descriptors that meet, such as RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS or
EXPORT_FORCES with clear and then IMPORT_FORCES. A single descriptor is
RUN_PAIRS on a host list with 22%, RUN_PAIRS ``built`` 8% (once a list is
held), STORE_FORCES 8%, EXPORT_FORCES 8%, IMPORT_FORCES 7%, BUILD_LIST 6%
(with the whole atom set loaded), SPREAD_CHARGES 10%, STORE_GROUPS 7%, FENCE
7%, LOAD_TABLE 4%, LOAD_TYPES 3%, LOAD_ATOMS 4% and a register change 6%. No
kind is held back for a known fault, so STORE_GROUPS also follows runs with
``energy`` or ``virial`` after a STORE_FORCES with clear, and the first
BUILD_LIST after reset may be of any size. The lists are
host lists of the shapes that ``top_random`` draws and the list last built,
the atoms are three water boxes of 384 atoms (orthorhombic and both skewed
shapes) in the store order of three grids, with three sets of group bits and
partial counts, and every BUILD_LIST has random home windows, an empty one
among them, at list cutoffs of 0.3 to 0.62 nm. Register changes between
descriptors wait until ``RING_HEAD`` has reached the tail and ``RUNS_STARTED``
counts every run handed over, as the Interface Specification requires of
firmware (sections 8.3, 8.6 and 8.8). Reads take 50 to 200 cycles, write
responses 2 to 40, 20 to 300 or 1 to 3 cycles, and ``tready`` of
``m_axis_grid`` is high, random, or low in stretches of up to 1,500 cycles.
After each phase every store and trailer, export, built list, group store and
grid beat is compared with the model, with the checks of the paragraphs above,
and so are the registers, the interrupt pin and ``CNT_ISSUE``. Each seed logs
the rows of the table of meeting points (Interface Specification, section 8.2)
that its phases reached, from the order of the descriptors handed over and
from the cycles of their transfers on ``m_axi`` and ``m_axis_grid``. Seeds 1, 2
and 4 reach 31 of the 52 rows together, seed 3 none besides them, and the
large build's seed 501 reaches 20. These rows are cover points of the
tests: the last case of ``top_mix``, meeting_points_of_the_seeds, fails
unless seeds 1, 2 and 4 together have reached the 31 rows that the module
lists, and the case of ``top_mix_large`` fails unless seed 501 has reached its
20. Of the longer seeds of ``make test-full``,
seed 101, run first in a fresh simulation, passed with 28 rows and none
besides those of the three seeds. The other seven were not run after the
draws changed. Two rows are within reach of the draws and reached by none of
these seeds: RUN_PAIRS ``built`` after BUILD_LIST and LOAD_ATOMS while a built
list is held, which ``top_build_lists`` reaches. The others need an abort, an
error or a reset, which the fault rings above reach, or a race of two register
accesses (``top_regs``), ``RING_TAIL`` written while ``ABORT_BUSY``
(``top_abort``), run or build registers written while their descriptor waits,
which firmware must not do (``top_overlap`` and ``top_build_lists``), or a
list region over the cell table (``top_build_errors``). ``ring_mix.py`` holds
the generator, whose phases have a hook before every doorbell for cases that
add faults.

The full 4,096-atom steps run as the cases named ``full_box`` of ``top_step``,
``top_step_large``, ``top_triclinic_step``, ``top_triclinic_large``,
``top_halo_decomp``, ``top_halo_decomp_large``, ``top_build_full``,
``top_build_full_large``, ``top_build_decomp_large``, ``top_spread_full``,
``top_spread_full_large``, ``top_groups_full`` and ``top_groups_full_large``
through ``make test-full``, which sets ``VMD_FULL_BOX=1``. The build cases build the
orthorhombic box and the rhombic dodecahedron on each build, measure the lane
slots of the build and the utilization of a run of the built list, and split
the box in two regions along x and then along y on the large build. The
spread cases spread the 4,096-atom water box alone, in front of its RUN_PAIRS
and inside its whole step, whose cycles are compared with the same step
without the spread at fixed memory latencies. They cover the orthorhombic box and both skewed
shapes on each build. The decomposition cases split the orthorhombic box and
the rhombic dodecahedron into four regions (2 x 2 x 1) on each build, and
first run the whole box on the block against the model. The group cases run
the 4,096-atom water box without ``groups``, then with the solute groups and
with random groups on each build at the same memory timing, and require
equal results, counters and cycles, 85% utilization and the float64 group
accuracy. The eight longer seeds of ``top_mix`` run there too, as its case
``mix_full_box``, with its seed 3 (``full_box_mix_seed_3``), the four full
fault plans of ``top_mix_faults`` and the fault ring of
``top_mix_faults_large`` (``full_box_faults_large``). ``make test`` skips
these cases and runs reduced boxes of 768 atoms (orthorhombic) and 820 atoms
(skewed), so that the per-landing run stays short.

4. Formal proofs
================

SymbiYosys proves fourteen properties of the gather scheduler, the accumulator
bank, the descriptor engine, the scatter unit, the list packer, the spread
unit and the force pipeline's group sums, the ones
that simulation misses most easily. The scheduler is proved with 2 and 4
pipelines and 4 banks, the smallest sizes at which several pipelines request
one bank and one pipeline's entries request several banks. The accumulator bank
has no size parameters and is proved at its real widths. The descriptor engine
is proved at the small build (4 pipelines, 8 banks, 4,096 atoms) and its
sequencer also alone, the scatter unit with 2 pipelines and 2 banks and with 4
pipelines and 4 banks, at the real ``CREDITS`` of 4 and queue depth of 6, and
the list packer with 4 banks at the full 32-bit capacity. The group sum
module of one pipeline is proved at its real 32-bit slices, and the total of
its sums at 1-bit slices. Each harness in
``formal/`` wraps one module, states its environment as assumptions and each
property as one expression per assertion. ``make formal`` runs every task with
the time limits of section 8.2 (900 s by default), and a failed,
undecided or timed-out proof fails it. Every property is also written as a
concurrent assertion in the module's bound checker, so that every simulation
checks it as well.

4.1 Properties
--------------

The properties, the harness assertions that prove them and the checker
assertions that check them in simulation are given in the following table.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 40 30 30

   * - Property
     - Proof (harness assertions)
     - Simulation (checker assertions)
   * - Exclusive bank grant. Each bank grants at most one pipeline and at
       most one pipeline takes it, each pipeline takes at most one grant, and
       a grant is taken only where it was given. Every bank read goes to a
       different pipeline, and the entry that pipeline issues ``GATHER_LAT``
       cycles later has the bank and row that were read for it. A bubble
       reads no bank.
     - ``a_grant_one``, ``a_accept_one``, ``a_accept_granted``,
       ``a_read_is_accept``, ``a_read_pipe``, ``a_read_pipe_distinct``,
       ``a_pipe_accept_one``, ``a_issue_has_read``, ``a_issue_one_read``,
       ``a_issue_bank``, ``a_issue_row``
     - bank: ``a_grant_one``, ``a_read_is_accept``; scheduler:
       ``a_bank_accept_one``, ``a_read_pipe_range``, ``a_one_read``,
       ``a_read_issued``, ``a_read_bank``; window: ``a_one_accept``,
       ``a_accept_granted``
   * - Conserved credits. Per bank, the home and reserved counts stay within
       0 to ``CREDITS``, and home, reserved and taken credits add up to
       ``CREDITS``, taken credits being those spent by i reads and not yet
       returned. The reserved count equals the number of pipelines whose
       oldest unissued i entry holds a reservation of that bank, and an i
       read needs a reservation.
     - ``a_home_range``, ``a_reserved_range``, ``a_taken_range``,
       ``a_credit_sum``, ``a_reserved_held``, ``a_take_reserved``
     - bank: ``a_home_range``, ``a_reserved_range``, ``a_taken_range``,
       ``a_credit_sum``, ``a_return_taken``, ``a_i_reserved``; scheduler:
       ``a_resv_single``, ``a_i_holds``
   * - No contribution lost or duplicated. For one symbolic row, once the
       bank is idle, each stored sum is the start value plus every accepted
       update modulo 2^48, and each overflow flag is the start flag ORed with
       the update flags and every signed overflow of the running sum. Every
       pipeline write adds exactly its own update to the stored word, and the
       stored word with the updates in flight added equals the shadow sum in
       every cycle. The three incoming overflow bits of an update are free,
       so the proof covers a flagged update combined in flight with a clean
       one to the same row, in either order, as an import can present them.
     - ``a_drained_sums``, ``a_drained_flags``, ``a_written``,
       ``a_in_flight``
     - combining checker: ``a_drained_sums``, ``a_drained_flags`` (at every
       store read of a row swept or cleared before), ``a_written_row``,
       ``a_written``
   * - Grant within a bound. A pipeline's oldest eligible entry, which is
       always window slot 0, is refused in at most ``NUM_PIPES - 1``
       consecutive cycles, so it is taken in its ``NUM_PIPES``-th eligible
       cycle at the latest. It stays eligible and unchanged until it is
       taken, except in a drain. A window still requests during a drain,
       but no grant is taken, so the count of refusals restarts when the
       drain ends.
     - ``a_head_bound``, ``a_head_stays``, ``a_head_first``,
       ``a_head_oldest``
     - scheduler: ``a_head_bound``; window: ``a_head_stays``,
       ``a_head_first``, ``a_head_oldest``
   * - Import exclusion. While the engine runs an import, no run is in
       flight, no run start is requested and no list read is requested. An
       import starts only from global idle, with no run in flight, the list
       streamer, scheduler, scatter unit, reduction, write path and import
       unit idle, and no run start or list read requested.
     - the harness's two assertions on ``import_active``
     - descriptor engine: ``a_import_alone``, ``a_import_from_idle``;
       scatter: ``a_import_exclusive``
   * - Bounded scatter queues with import adds. Each bank queue takes every
       j contribution offered and holds at most ``CREDITS + 1`` entries.
       Every j contribution, i total and import add taken for a bank waits
       in its queue or hold register, counted once, until it enters the
       accumulator pipeline. A credit returns only while an i total of the
       bank owes one, never for an import add. A held import add takes its
       bank in the next cycle, and ``imp_ready`` is high in every cycle but
       the first after reset, so an import adds one record per cycle.
     - ``a_queue_no_overflow``, ``a_queue_bound``, ``a_conserved``,
       ``a_credit_owed``, ``a_imp_at_once``, ``a_imp_ready``
     - scatter: ``a_queue_no_overflow``, ``a_queue_bound``,
       ``a_waiting_bound``, ``a_idle_settled``, ``a_credit_owed``,
       ``a_credit_is_itot``, ``a_imp_uncontested``, ``a_imp_ready_taken``
   * - No write past the capacity. With drains and resets in any cycle,
       every write job of a build continues at the end of the jobs before it
       from the list address and ends at or before the beat that holds the
       last word of the capacity, and no strobed byte reaches the list
       address plus twice the capacity.
     - ``a_job_capacity``, ``a_strb_capacity``
     - packer: ``a_req_addr``, ``a_req_capacity``, ``a_strb_capacity``;
       top level: ``a_beat_below_capacity``, ``a_beat_above_base``
   * - Listed entries written once. The chunk queue never refuses a chunk
       under the walker's credits. A list model cuts the passed candidates of
       each chunk, counted where it leaves the queue, into lists of at most
       256 entries, closes one at each i atom's last chunk and stops at a
       failing exclusion row or at the first list past the capacity. In every
       cycle of a build its words equal the words sent under their strobes
       plus the words held in the list buffers, the copy register and the
       beat side, and at the outcome the words sent and both counts are the
       model's.
     - ``a_queue_room``, ``a_entries_held``, ``a_entries_written``
     - packer: ``a_queue_room``, ``a_words_written``, ``a_pairs_passed``;
       top level: ``a_done_pairs``, ``a_stop_pairs``
   * - Recorded run starts. The engine hands a run over (``run_valid`` and
       ``run_ready`` outside a drain) only in a start handshake that the
       sequencer records, so the run's tag is in flight from the next cycle.
       This holds for an error of any rank and hold arriving in any cycle.
     - the assertion on ``run_valid`` and ``run_ready`` in the sequencer
       harness, also in the engine harness
     - descriptor engine: ``a_run_recorded``
   * - No spread read meets a gather. With every input of the spread unit
       free at 8 banks, ``rd_valid[b]`` is never high in a cycle in which
       ``gather_valid[b]`` is.
     - ``a_bank_free``
     - spread unit: ``a_bank_free``
   * - Grid beats held. ``tvalid`` is low in reset and in the cycle after it,
       and a presented beat keeps ``tvalid``, ``tdata``, ``tuser`` and
       ``tlast`` until it is transferred.
     - ``a_reset_quiet``, ``a_valid_hold``, ``a_beat_stable``
     - spread unit: ``a_reset_quiet``, ``a_beat_hold``
   * - Charge sum of an atom, in pieces. The four weights of the x axis sum
       to exactly 2^16, and the explicit weights of the y and z axes stay
       within bounds. With the product multipliers cut, the four rows of a
       plane sum to exactly its plane value and the four values of a row to
       exactly plus or minus the row, by the sign of q, given bounds on the
       products that are proved with the multipliers in place. The weight
       unit is fed each axis of an atom in turn, and every plane of the atom
       reaches the products with ``|q|``, the sign of q, the x weight of its
       own plane from one output of the unit and the y and z weights of its
       atom, also when the next atom follows at once or a flush ends an atom.
       Exactly the beats that entered and were not flushed leave, each the
       latency after its entry. The plane value is the product of ``|q|`` and
       the x weight, so the 64 values sum to ``q x 2^16``.
     - ``a_weight_sum``, ``a_weight_bounds``, ``a_row_bound``,
       ``a_point_bound``, ``a_row_value_bound``, ``a_point_value_bound``,
       ``a_row_sum``, ``a_column_sum``, ``a_feed``, ``a_plane_operands``,
       ``a_row_weights``, ``a_point_weights``, ``a_index``, ``a_presented``,
       ``a_busy``
     - spread datapath: ``a_charge_sum``, ``a_value_range``,
       ``a_plane_order``, ``a_atom_fields``
   * - No group energy lost or duplicated. With adds, selects, reads with
       clear, clear-alls and resets free, every sum with the carry still
       owed to it equals its own reference in every cycle: the addends of
       its group pair, each low half in the pair's cycle and the high half in
       the next, less what clears took away, also where a clear meets an
       add. Each high slice works on the one pair that the low slice took a
       cycle before and owes a carry only to that pair. At 1-bit slices the
       ten sums of each energy with the owed carry equal one reference sum of
       all addends of that energy less what reads with clear returned,
       restarted by a clear-all, and the sums alone equal it once no pair is
       in the group path.
     - ``a_sums``, ``a_high_one_pair``, ``a_high_pair``,
       ``a_lj_carry_owed``, ``a_coulomb_carry_owed``; total task:
       ``a_lj_total``, ``a_coulomb_total``, ``a_lj_settled``,
       ``a_coulomb_settled``
     - group sums: ``a_sums``, ``a_total_lj``, ``a_total_coulomb``,
       ``a_high_pair``, ``a_carry_with_pair``, ``a_one_pair``; force
       pipeline: ``a_group_add``, ``a_group_one_pair``, ``a_group_split``
   * - Group read-out after the runs. The engine starts a group read-out
       only with no run in flight and no run start requested, so no pair of
       a later run reaches the sums while they are read.
     - the harness's assertion on ``groups_start``
     - descriptor engine: ``a_groups_from_idle``, ``a_groups_no_run``;
       top level: ``a_no_pair_in_readout``, ``a_pairs_landed``

The grant bound is stated for the one-cycle allocation, in which a grant is
taken in the cycle it is given. The same bound of ``NUM_PIPES - 1`` refusals
is checked in simulation on both builds, where the longest wait measured by
``make sched-model`` on the water box is 10 cycles in the large build.

The credit and bound proofs also prove the invariants they use as induction
hints: dense windows (``a_count_range``, ``a_valid_dense``), banks decoded
from the entry (``a_onehot_decoded``), a held reservation only with an
unissued i entry (``a_held_has_i``), window contents in stream list order
(``a_list_order``, ``a_last_open``), and one i total for every open or closed
list (``a_open_limit``, ``a_open_counted``). The window checker holds the same
invariants, the last as ``a_open_total``.

The engine proof also proves three invariants of the sequencer: an import
lasts only in the job, error-wait and drain states, the drain output is high
exactly in the drain state, and a run start is held only while a run starts,
while an error waits, or in the first drain cycle. The scatter proof uses
per-bank hints on the queue flags, the credit and owed counts and the
one-hot held banks, and a hint that a held import add is alone in the unit
(the assertions named ``h_*``). The sequencer proof uses the engine proof's
hints on the drain output and the run start request.

The packer proofs use hints on the beat pointers and their tallies, the
stage in front of the write port, the list buffers and the copy row, the
capacity left and the words in flight, and the entries proof also a shadow of
the four packer stages and of the list model's state (the assertions named
``h_*``). The entries proof counts words, not their values. The atom and class
of each entry, its place in the beat, the header values and a build cut short
by a drain are left to the unit tests.

The run start property was added for a fault found by reading the sequencer.
An error that does not stop the engine at once moved the sequencer into the
error wait even in the cycle in which it raised ``run_valid`` for a run start,
so ``run_valid`` could stay high outside the start state and the streamer could
take a run that the engine never recorded. The sequencer now holds such an
error until a run start in progress has finished. The fault cannot be reached
from the block's ports. During a run start the only other run in flight is the
older one, whose errors stop the engine at once, and the starting run's own
list read error was already held until the start completed. A proof of the
unfixed engine with every input free confirms this. The fix is therefore
covered by the proof of the sequencer alone with the error map's outputs free,
which failed in 4 steps on a copy carrying the old line.

The charge sum is proved in pieces because a proof of the whole sum with the
multipliers in place did not finish in 900 seconds with any of the engines,
nor on the product stage alone. Every remainder is taken modulo its width, so
a sum with free products holds only modulo that width, and the value tasks
therefore assume bounds that the bound tasks prove with the multipliers in
place, from the first filled state of the pipeline with ``advance`` high. One
step is not proved by a solver: that the plane value is the product of its two
operands, which is the multiplier itself. The datapath holds one set of
weights per atom, so the operands task of ``vmd_spread_calc`` proves, with
the weight unit's outputs cut, that the four planes of an atom take their x
weights from the one output of the unit that followed the atom's x fraction
and grid size. It runs two atoms with free fields, idle cycles and flush
pulses, and holds ``advance`` high, because every register of the datapath
other than the valid and start bits is written only with ``advance``. With
``advance`` free the solver's time doubled with every step and passed ten
minutes at step 18. The flow task keeps ``advance`` free. The datapath
checker's ``a_charge_sum`` checks the whole sum of every atom in every
simulation, and ``a_plane_order`` and ``a_atom_fields`` check that the planes
of an atom enter in order with the fields of its plane 0. The spread datapath
tasks are bounded, each at the depth that fills its pipeline and checks the
filled state, which the clocked assertions of this flow check one step late,
and those of ``vmd_spread_calc`` at depth 26, which takes both atoms through
the whole pipeline.

The engine proof also proves that no spread is taken while a LOAD_ATOMS or a
BUILD_LIST executes.

The group sum proofs take the sum module of one pipeline with every input
free except that at most one group pair adds in a cycle. The sums task
compares each of the twenty sums with a reference of its own at the real
32-bit slices. It shows that no addend is lost, added twice or added to
another sum, and that the high slice, one pair behind the low slice, adds its
half and the carry to the right sum. The total task compares the ten sums of
each energy with one reference, and so shows also that a read with clear
takes away exactly the value that the read port returns. It runs at 1-bit
slices, because at 2-bit slices it was still open after five minutes, the
solver having to reorder the ten-term sum. Both are unbounded proofs by
k-induction at depth 3. The engine's read-out property (14) covers the runs
that the engine tracks. That the last pairs issued have reached the sums rests
on the scheduler's idle report, which the engine proof leaves free (section
4.4).

4.2 Results
-----------

The tasks, their engines and their results are given in the following table.
Every proof of the earlier units, the spread unit's bank and hold proofs and
the group sum proofs are complete. The spread datapath tasks are bounded at
the depths given. The results and times of the gather scheduler, accumulator
bank, scatter unit and list packer rows are those of the ``make formal`` step
of one clean-clone run of ``.ci/run`` on the RTL of release 1.3, which ran
seventeen tasks eight at a time on a machine shared with layout and test jobs.
Those of the spread rows come from the RTL that forms each atom's weights
once, each task run by its own ``make formal-<job>-<task>`` target, one to
three at a time on a loaded machine, and every task passed. The descriptor
engine and group sum rows come from the RTL of release 1.5 with the group
sums, each task run by its own ``make formal-<job>-<task>`` target, two at a
time on a machine loaded with test jobs, and every task passed. The times are
the process times that SymbiYosys reports.

The two bound tasks of the gather scheduler were moved from Yices to
Bitwuzla, which proves them by the same k-induction at depth 10. On the RTL
of release 1.5 and a loaded machine, SymbiYosys took 166 s with Yices and 68
s with Bitwuzla for bound_p4, and 30 s and 21 s for bound_p2, one after the
other on the same files. Boolector took 273 s for bound_p4, and PDR had not
proved it after 116 s. The table gives the times of the
``make formal-vmd_gather_sched-bound_p4`` and ``-bound_p2`` targets with
Bitwuzla, which passed. Bitwuzla took 34 s for credit_p4 against 40 s with
Yices, too small a gain to change that task.

The four column tasks of ``vmd_spread_prod`` give the smtbmc engine
``--stbv``, so the SMT-LIB model holds the state in bit vectors rather than in
uninterpreted functions. The design, properties and depth are unchanged, and
the only solver call that takes time is the check of the filled state in the
last step. Run side by side with the old setting, two tasks at a time on a
loaded machine, column_0 took 101 s of processor time against 118 s and
column_1 112 s against 187 s. With the
``make formal-vmd_spread_prod-column_<n>`` targets run in both trees, column_2
took 97 s against 130 s and column_3 73 s against 82 s. Other engines were
tried on column_0 without the option. Bitwuzla and Boolector were stopped
without an answer after 268 s and 205 s of wall time, where Yices had taken
155 s, and btormc and ABC's bmc3 were stopped in the last step after 149 s and
134 s, so none was shown to be faster. Yices was slower than Bitwuzla on
point_bound (still running after 228 s against 142 s) and on entries_b4 (still
running after 228 s against 103 s), and ``--stbv`` did not help Bitwuzla on
point_bound (128 s against 116 s), so those tasks are unchanged. The table
gives the column tasks' processor times from ``make formal JOBS=2`` after the
change, in which all 38 tasks passed and took 1,392 s of processor time on a
loaded machine.

.. table:: Proof tasks

   =================================  ==========  ==================  =====================================  ========
   Task                               Property    Engine              Result                                 Time (s)
   =================================  ==========  ==================  =====================================  ========
   vmd_gather_sched grant_p2          1           abc pdr             proved                                 30
   vmd_gather_sched grant_p4          1           abc pdr             proved                                 90
   vmd_gather_sched credit_p2         2           smtbmc, Yices       proved, k-induction at depth 10        21
   vmd_gather_sched credit_p4         2           smtbmc, Yices       proved, k-induction at depth 10        68
   vmd_gather_sched bound_p2          4           smtbmc, Bitwuzla    proved, k-induction at depth 10        18
   vmd_gather_sched bound_p4          4           smtbmc, Bitwuzla    proved, k-induction at depth 10        53
   vmd_gather_sched cover_p2          all         smtbmc, Yices       all 11 covers reached, last in step 8  11
   vmd_gather_sched cover_p4          all         smtbmc, Yices       all 13 covers reached, last in step 8  36
   vmd_accum_bank prove               3           smtbmc, Yices       proved, k-induction at depth 6         57
   vmd_accum_bank cover               3           smtbmc, Yices       all 16 covers reached, last in step 7  2
   vmd_desc_engine prove              5, 9, 14    abc pdr             proved                                 7
   vmd_desc_engine seq                9           abc pdr             proved                                 1
   vmd_scatter queue_b2               6           smtbmc, Yices       proved, k-induction at depth 8         1
   vmd_scatter queue_b4               6           smtbmc, Yices       proved, k-induction at depth 8         3
   vmd_scatter cover_b2               6           smtbmc, Yices       all 6 covers reached, last in step 12  1
   vmd_list_builder_pack capacity_b4  7           smtbmc, Bitwuzla    proved, k-induction at depth 4         41
   vmd_list_builder_pack entries_b4   8           smtbmc, Bitwuzla    proved, k-induction at depth 4         88
   vmd_spread bank_b8                 10          abc pdr             proved                                 5
   vmd_spread hold_b8                 11          abc pdr             proved                                 44
   vmd_spread_weights weights         12          smtbmc, Bitwuzla    proved to depth 9                      15
   vmd_spread_weights bounds          12          smtbmc, Bitwuzla    proved to depth 9                      0
   vmd_spread_weights cover           12          smtbmc, Bitwuzla    all covers reached                     0
   vmd_spread_prod row_bound          12          smtbmc, Bitwuzla    proved to depth 4                      29
   vmd_spread_prod point_bound        12          smtbmc, Bitwuzla    proved to depth 7                      116
   vmd_spread_prod row_value          12          smtbmc, Yices       proved to depth 5                      0
   vmd_spread_prod point_value        12          smtbmc, Yices       proved to depth 8                      3
   vmd_spread_prod rows               12          smtbmc, Yices       proved to depth 9                      27
   vmd_spread_prod column_0 to _3     12          smtbmc, Yices       proved to depth 9, one task each       57 to 98
   vmd_spread_prod cover              12          smtbmc, Yices       all covers reached                     0
   vmd_spread_calc operands           12          smtbmc, Bitwuzla    proved to depth 26                     62
   vmd_spread_calc flow               12          smtbmc, Bitwuzla    proved to depth 26                     3
   vmd_spread_calc cover              12          smtbmc, Bitwuzla    all 3 covers reached, last in step 24  2
   vmd_pipe_groups sums               13          smtbmc, Bitwuzla    proved, k-induction at depth 3         29
   vmd_pipe_groups total              13          smtbmc, Bitwuzla    proved, k-induction at depth 3         14
   vmd_pipe_groups cover              13          smtbmc, Yices       all 4 covers reached, last in step 4   0
   =================================  ==========  ==================  =====================================  ========

The cover tasks show that the proofs are not vacuous. A bank refuses a grant,
two banks are read in one cycle, all credits of a bank are taken while a
pipeline waits for one, and an oldest entry waits ``NUM_PIPES - 1`` cycles,
so the bound is reached. In the accumulator bank, updates to one row follow
each other at distances 1 to 4 and in five consecutive cycles, a flagged
update is followed by a clean one to the same row and a clean one by a
flagged one at distances 1 to 5, and an update sets an overflow flag by
wrapping. In the scatter unit, each bank queue reaches ``CREDITS + 1``
entries, each bank takes an import add, import adds are taken in back-to-back
cycles, and a j contribution arrives in the cycle after an import add was
held. In the group sums, at 4-bit slices, one group pair adds in two
consecutive cycles, a low slice carries, a read with clear of a nonzero sum
meets the high half of a pair, and a clear-all clears nonzero sums of both
energies.

4.3 Environment
---------------

The harnesses assume the following of the environment. Each assumption on an
input of the module is checked in simulation by the assertion named.

Gather scheduler:

- Reset is asserted in the first cycle and may be asserted again at any time.
- ``fifo_count`` is at most ``JFIFO_DEPTH``. The FIFO head entries are
  otherwise free in the grant and credit proofs.
- A credit of a bank returns only while an i read of that bank holds one that
  has not returned (``a_return_taken``). The proof lets it return as early as
  the next cycle.
- ``drain``, ``run_accept``, ``tag_written`` and ``tag_stream_done`` are free.
- In the bound proof only, the entries taken from the FIFO are in list order,
  an i entry and then its j entries, the last one marked, with list tags
  alternating and the first list after reset or drain taking either tag
  (``a_stream_order``). An i total leaves a pipeline only while the end of one
  of its lists has issued and that total has not left (``a_pop_needs_total``,
  ``a_open_total``).

Accumulator bank:

- Reset lasts two cycles or more and carries no traffic. The shadow starts
  from the word stored when reset ends.
- A store read or the sweep runs only while the bank is idle and takes no
  update, and never both in one cycle (``a_store_alone``, ``a_sweep_alone``).
- The watched row is constant, and update data is free, overflow bits
  included.
- The RAM wrapper is proved in its flop form. Its macro tiling is not part of
  the proof and is covered by the RAM wrapper tests.

Descriptor engine:

- Reset is asserted in the first cycle and may be asserted again at any time.
- Every other input is free, the descriptor data and the done, idle and error
  inputs of the neighboring units included.

Descriptor engine sequencer:

- Reset is asserted in the first cycle and may be asserted again at any time.
- Every other input is free, the outputs of the error map included, so an
  error of any rank, cause and hold can arrive in any cycle.

Scatter unit:

- Reset is asserted in the first cycle and may be asserted again at any time.
  Nothing arrives in reset or in the first cycle after it.
- At most one j contribution reaches a bank in a cycle (``a_one_j``).
- An i total or import add offered and not taken is offered again unchanged
  in the next cycle (``a_itot_held``, ``a_imp_offer_held``).
- A list of a bank starts with its i read, in a cycle in which no j reaches
  that bank, and only while the bank has a free credit out of ``CREDITS``. An
  i total is handed over only for a started list. These stand for the
  scheduler's exclusive grant and credit discipline (properties 1 and 2).
- While an import add is offered, no j contribution or i total is offered or
  held and no list is open or starts (``a_import_exclusive``). This is the
  import exclusion proved on the engine.
- The store read-out and the sweep are left out, because they start only
  while the unit is idle, and the force data is not observed.

List packer:

- Reset is asserted in the first cycle and may be asserted again at any time,
  and ``drain`` is free.
- A build starts only while the packer is idle, never with a drain, at a
  64-byte aligned list address (``a_start_idle`` of the packer checker,
  ``a_lb_fields`` of the engine checker).
- ``wr_idle`` is high only with no job offered and every beat of the accepted
  jobs taken.
- A chunk arrives only inside a build, before its end chunk and after no cell
  table failure, and only with a credit of the walker (``a_credits``). The
  first and last chunks of each i atom open and close it, the end chunk is
  alone and empty, a chunk holds at most ``NUM_BANKS`` candidates in disjoint
  lanes and passes none outside them, and with exclusions the first chunk of
  an i atom follows its row (``a_row_first``, and the assertions of the
  walker and chunk checkers).
- Rows arrive only with exclusions, and a cell table failure only before any
  chunk (``a_err_before_chunks``). The row data, pass bits, capacity and list
  address are otherwise free.
- The memories are mapped to flops and split by bit, so the entry values,
  which no property reads, drop out of the proof.

Group sums:

- Reset is asserted in the first cycle and may be asserted again at any time.
- At most one group pair adds in a cycle (``a_one_pair`` of the group sum
  checker, ``a_group_one_pair`` of the pipeline checker).
- The addends, the select, reads with clear and clear-alls are otherwise
  free, and in the sums task a clear may meet an add to the same sum.
- In the total task only, a clear-all comes with no pair adding and no high
  half to add, so with no pair in the group path. The engine clears the sums
  only after an abort's drain (``a_no_pair_in_readout`` and
  ``a_pairs_landed`` of the top-level group checker).

4.4 Not proved
--------------

The fairness of credit reservations is checked in simulation only
(``a_resv_bound``). The bound applies to an entry that is eligible, and the
time an i entry waits for a credit or for room in the i-total FIFO is not
bounded by a proof. Bubbles are sent only while ``drain`` is high, so the
drain must last until ``sched_idle``, which the proof does not check. The
large build is checked in simulation only.

The list packer is proved with 4 banks only. The walker, the filter and the
list builder as a whole are checked in simulation only, and the walker's chunk
and row rules that the packer proofs assume are asserted only there.

The engine proof ends at the engine's ports. That the import unit offers adds
only while the engine's import runs, which joins that proof to the assumption
of the scatter proof, is checked in simulation only, by ``a_import_exclusive``
at the scatter unit's inputs. The credit discipline assumed by the scatter
proof is proved on the scheduler at its own sizes, not on the two units
together.

The total of the ten group sums of each energy is proved at 1-bit slices
only. At 2-bit slices the proof was still open after five minutes, so at the
real 32-bit slices each sum is proved against its own reference, and the total
is checked in every simulation by ``a_total_lj`` and ``a_total_coulomb`` of
the group sum checker. That each pair adds once into the group pair of its two
groups, and that its two addends add up to its energy, are checked in
simulation only (``a_group_add`` and ``a_group_split`` of the pipeline
checker), and so is the reduction unit's read-out.

The engine proof shows that a group read-out starts with no run in flight.
The engine adds no wait of its own for the group path, because the scheduler
reports idle only more than ``PIPE_LAT`` cycles after its last issue and
``GROUP_LAT`` is shorter. That the last pairs have reached the sums when a
read-out or a clear-all starts is therefore checked in simulation only, by
``a_pairs_landed`` of the top-level group checker.

5. Mutants
==========

Thirty one-line faults were drawn with ``shuf`` across the units, fifteen in
control logic and fifteen in datapath units, by ``dv/mutants/mutants.py draw``,
and each one's fault was picked from the script's fixed list of operators. They
are deliberate test bugs. Each is applied to a copy of ``rtl/`` only and run
against the test named in its row by ``make mutants``. A build error or a
wall-clock time-out counts as no kill, and the testbench's cycle watchdog
counts as one. The table was committed before any run. A row leaves it only if
it does not build or its line is gone, and later draws only add rows. Rows
M31 to M34 were drawn for triclinic boxes, two in control and two in datapath
units, from the lines added or changed since release 1.0 only
(``mutants.py draw --since``). Rows M35 to M40 were drawn for halo export and
import in the same way, three in control and three in datapath units, from
the lines added or changed since release 1.1. The datapath units changed since
release 1.1 only in constants, which the draw skips, so the new import unit
(``vmd_halo_import``) was counted as a datapath unit and holds the three
datapath rows. Rows whose text moved to another line are moved with it by
``mutants.py follow``. Two rows were dropped because their lines are gone. M01
stood in the scatter unit's store read-out, which was rewritten for the ranged
read-out of exports, and M06 in the DMA's delivery order queue. Rows M41 to
M45 were drawn for the list builder from the lines added or changed since
release 1.2, three in control and two in datapath units, with the walker and
packer counted as control units and the filter as a datapath unit. The draw
picked three rows in the packer and two in the filter lanes. Rows M46 to M51
were drawn for charge spreading from the lines added or changed since release
1.3, three in control and three in datapath units, with the spread unit's job
queue, reader and output counted as control units and its datapath modules as
datapath units. M49 was dropped because it does not build: it turns the step
of a generate loop into a decrement, so the loop never ends, which Verilator
refuses as an infinite loop and the simulator never finishes elaborating.
Rows M52 to M57 were drawn for the per-group energy sums and the per-atom
spread weights from the lines added or changed since release 1.4, three in
control and three in datapath units, with ``--seed 15``. The group sum
module (``vmd_pipe_groups``) is counted with the force pipeline as a datapath
unit, and the descriptor engine's modules and the reduction unit keep their
kinds (control and datapath).
Six of the 74 datapath lines that the draw could pick stand in the spread
datapath, and it picked none of them. The three control rows fell in the
engine's job sequencer, and the datapath rows in the group sum module, the
force pipeline's group pair register and the reduction unit's group read-out.
Twelve rows (M11, M17, M20, M22, M23, M25 to M27, M36, M37, M47 and M48) moved
with the new lines and were followed. The formatter realigned the line of M21
when the group read-out was added, leaving the statement unchanged, so the
row was moved to its new line with its old and new text realigned in the
same way. No row was dropped at this draw.
Rows M58 and M59 were drawn for the fix of the engine's totals clear after a
STORE_GROUPS (Design Review, DR-V1) from the lines changed by that fix, with
``--control 5 --datapath 0`` and the default seed. The fix changed two lines
that the draw can pick, both in the engine's job sequencer, so the draw
returned two rows. M11 and M54 moved with the new lines and were followed.
Rows M60 to M62 were drawn for the change of the list builder's beat assembly
that takes the lanes past a copy's count as zero, from the lines changed since
release 1.5 with ``--control 3 --datapath 0`` and the default seed, and run
alone with ``make mutants-test-<row>``. M61 and M62 are killed by
``list_builder_pack`` test_list_sizes, and M60 is waived.
Row M63 was not drawn: it is a fault that passed every test of the
integration run at the time, and was added with the tests that catch it. It
clears ``STATUS.BUSY`` while a run is in flight once the ring is empty. The
``desc_engine`` case test_run_busy and the ``top_ring`` and ``top_macros``
cases last_run_busy each fail on it, each also with the engine checker's
``a_busy_runs`` (``STATUS.BUSY`` set in every cycle with a run in flight)
taken out of the copy, and that property stops 36 of the 50 ``desc_engine``
cases on it.

A run that a checker assertion stops leaves no results file. Such a run counts
as a kill when its log shows a test case running and failing, and as no build
otherwise.

Each killed row names the test case that killed it in its ``case`` column.
The cases were taken from a run of every killed row against its whole module,
which stops at the first failed case, and each one killed its row again when
run alone. ``mutants.py test`` runs the named case alone first, with the test
filter that ``make test-one TESTCASE=`` sets, and runs the whole module as
before only if that case passes. A row without a case, such as a newly drawn
one, runs its whole module. The verdict rule is unchanged.

The table holds 60 rows, 33 in control and 27 in datapath units. The
following table lists them.

.. csv-table:: Mutant table (deliberate test bugs)
   :file: ../dv/mutants/mutants.tsv
   :delim: tab
   :header-rows: 1

The run kills 49 rows with failed test cases. Rows M07, M24, M28, M30, M36,
M40, M48, M52, M53 and M57 survive their tests and are proved equivalent with
eqy, by the jobs in ``dv/mutants/equiv``, because the team's equivalence
checker compares a netlist with its RTL and refused two RTL copies. M60 is
waived: it fills the lanes of the list builder's beat assembly past a copy's
count with ones instead of zeros, which reach memory only under low strobes,
whose bytes the Interface Specification leaves undefined, or are overwritten
by later words of the list, so no test at the ports can see it, and the
words differ at ``m_axi_wdata``, so no equivalence proof holds. ``make mutants`` runs the tests of the killed rows and the proofs, and
fails on a survivor without a verdict or on a proof that does not pass. The
verdicts are given in the following table.

.. csv-table:: Mutant verdicts
   :file: ../dv/mutants/verdicts.tsv
   :delim: tab
   :header-rows: 1

M07 changes which open list tag the scheduler closes first in a drain. It is
equivalent only because the engine lowers ``drain`` when the scheduler is idle,
so no list is open afterwards, which the engine checker asserts
(``a_drain_end``). M24 is equivalent at the scatter unit's ports but not at
the accumulator bank's, because the store word it changes after reset is read
only one cycle after a load.

M36 changes the reset value of the table load slot, which the descriptor
engine drives on ``tload_req_slot``. The slot differs only from reset until
the first load starts, and then only while ``tload_req_valid`` is low. Every
job request is a valid/ready handshake and the DMA takes the slot only with a
valid request, so the job ``table_slot_reset`` compares the slot as the DMA
reads it, masked with ``tload_req_valid`` by the wrapper
``table_slot_taken.v``. Without the mask the same job fails. M40 changes the
reset and drain value of the import unit's count of record beats still to
request. The count is read only in the run state, which is entered only with
a job start that loads it. Its job starts both sides from zeroed flops,
because from an unknown start the proof of the record address registers did
not finish in twenty minutes. The run time of pdr on those registers also
varies widely between runs of the same model, so the job starts a run that
takes over two minutes again. With the fault of M38 in place of M40 the same
job fails.

M48 changes the reset value of the first atom of a spread job, which the
engine drives on ``spr_job_first``. The value is loaded when a spread is
checked, before the job is offered, and the spread unit takes it only with
``spr_job_valid``. The job ``spread_first_reset`` therefore compares
``spr_job_first`` masked with ``spr_job_valid``, through the wrapper
``spread_first_taken.v``, and proves the valid register in one piece with the
first atom. Without the mask the same job fails, with the all-ones value on
the port in the first cycle after reset. The wrappers ``table_slot_taken.v``
and ``spread_first_taken.v`` now carry the whole port lists of the engine's
jobs and sequencer modules, which had gained the list builder and group
ports, so no input is left undriven in either job. Each job still fails
without its mask.

M52 changes the reset value of the engine's group read-out clear flag, which
it drives on ``groups_clear``. The flag is loaded when a STORE_GROUPS starts,
and the reduction unit samples it only with ``groups_start``, which needs the
group job flag that only that descriptor sets. The job ``groups_clear_reset``
therefore compares ``groups_clear`` masked with ``groups_start``, through the
wrapper ``groups_clear_taken.v``, and proves the group job flag and the start
register in one piece with the clear flag. Without the mask the same job
fails. M53 changes the reset value of the group job flag itself. The flag
selects the read-out busy input only in the collect and store states, which
are entered only by a store, export or STORE_GROUPS start that loads it, so
the job ``groups_job_reset`` proves the job state and the busy select in one
piece with the flag, at the jobs module's own ports. M57 changes the reset and
abort value of the reduction unit's read-out carry. The carry is cleared
together with the stage 3 valid and reloaded in the next cycle, and the high
slice adds it only for a valid stage 3 sum, so the job ``group_carry_reset``
proves the valid and the high slice nets in one piece with the carry, at the
unit's own ports. Each of the three jobs fails on a fault that is not
equivalent: M52's with the clear flag set at every STORE_GROUPS, M53's with
the group job flag cleared at STORE_GROUPS and M57's with the carry reload
taken as an OR of its two terms.

Every job proves with the ``abc pdr`` engine alone. eqy's ``sat`` strategy,
which most jobs tried first until release 1.5, can pass a sequential
partition that differs. It sets every initial register value undefined and
also requires the gate design's free initial values to be defined, so its
base case has no model. With the mask of its wrapper removed, the M52 job
passed with the ``sat`` strategy on a partition whose output differs one
cycle after reset, and it fails with pdr. The strategy was taken out of
every job, and all ten jobs were proved again with pdr.

The scatter unit's read-out was rewritten for exports, so the job
``scatter_store_reset`` keeps the new read-out in the piece proved with the
bank registers: the bank selects and rows of each read (``rd_*_reg``,
``hold_*``, ``pick_*``) and each bank's ``store_row``. With the names of the
old read-out it fails on the output FIFO, because the upper bank select of a
held read (``hold_up_sel``) is then cut loose from the bank that was read.

The mutated line of M24 lies in the accumulator bank, which is not
equivalent at its own ports, so the scatter unit is the smallest unit that
the job can compare. Below the unit's top level only the registers and the
RAM connections are match points, and every other net there is proved in the
piece of the register that it feeds. The four output FIFO slots, each of
which holds the whole store read path, are proved as one piece. The job has
478 pieces instead of 1,135. Fewer match points only take assumptions away,
and every port of the unit is still compared. With a second fault added to
the mutant, which drops the store read from the load of the bank's base word
(``b_valid_reg || b_store_reg`` to ``b_valid_reg``), the FIFO piece fails.

In the ``make mutants`` step of the clean-clone integration run of release
1.4, on a machine loaded with two full-box simulations and proofs, the seven
proofs passed and 38 of the 41 tested rows were killed. Two register rows (M31
and M32) had moved with the new register lines and were reported as gone, and
M11 ran into the wall-clock limit of its test module, which had grown by the
spread cases. M31 and M32 were moved to their lines with ``mutants.py follow``,
the descriptor engine module was given twice the time limit
(``TIMEOUT_SCALE_desc_engine``), and the three rows were run again alone, each
killed.

For release 1.5 the six new rows and the twelve tested rows whose lines or
surrounding code changed (M11, M17, M20 to M23, M25 to M27, M37, M47 and
M50) were run against their tests with ``mutants.py test``, three at a time,
after the modules ``reduce``, ``desc_engine``, ``force_pipe`` and
``spread_calc`` had passed on the unchanged tree. All twelve and M54 to M56
were killed, and M52, M53 and M57 survived. The ten proofs were then run with
pdr alone, three at a time, and each passed. ``make mutants`` as a whole was
not run. The wall-clock times of the proofs in the following table are eqy's
own times in that run.

.. table:: Equivalence proofs of the surviving rows

   ===  ========================  ======  ========
   Row  Job                       Result  Time (s)
   ===  ========================  ======  ========
   M07  window_first_tag          proved  45
   M24  scatter_store_reset       proved  1096
   M28  accum_forward_reset       proved  32
   M30  type_table_extend         proved  13
   M36  table_slot_reset          proved  83
   M40  import_record_left_reset  proved  91
   M48  spread_first_reset        proved  103
   M52  groups_clear_reset        proved  64
   M53  groups_job_reset          proved  44
   M57  group_carry_reset         proved  68
   ===  ========================  ======  ========

The named test cases and the present form of ``scatter_store_reset`` were
measured with ``make mutants-test-<row>`` and ``make mutants-prove-M24``, two
jobs at a time on a loaded eight-core machine, before and after the change.
The 44 test runs took 413 s of processor time against their whole modules and
189 s with the named case first, and every named case killed its row alone.
The rows killed by a late case gained most: M54 went from 73 s to 6 s, M55 and
M56 from 40 s and 41 s to 3 s, and M34 from 37 s to 5 s. The M24 proof took
879 s of processor time and 1,206 s of wall time in the old form that the
table gives, and 429 s and 580 s in the present one. ``make mutants JOBS=2``
then passed all 54 rows in 652 s of wall time on the same machine, and its
jobs took 1,169 s of processor time, 503 s of them in the M24 proof and 150 s
in the 44 test runs.

A cheaper form of the M24 proof was sought and not found. Run by ``make
mutants-prove-M24`` on a loaded machine, the proof took 768 s of processor
time and 864 s of wall time. The FIFO piece took 256 s of pdr, and the other
477 pieces took about one second each. Fewer and larger pieces cost more.
With the whole unit as one piece, the preparation of the model alone took
about six minutes before pdr began, and with one piece for each bank, pdr on
the first bank had not finished after 70 s. K-induction with Yices at depth
6 did not prove the FIFO piece.
eqy's ``sat`` strategy was not used, for the reason given above. The job is
unchanged.

After the fix of DR-V1, M58 and M59 were run alone with ``make
mutants-test-M58`` and ``make mutants-test-M59``. Both were killed in
``desc_engine`` test_step by the engine checker's ``a_reduce_clear_cause``.
The moved rows M11 and M54 were run again in the same way and were killed.
The runs of section 8.3 then accounted for all 56 rows, 46 killed and 10
proved equivalent.


6. Coverage
===========

The simulator counts no line or branch coverage, so ``make coverage`` runs
every module of ``dv/tests/tests.mk`` a second time under Verilator, with line
and branch coverage of ``rtl/``, the cover properties of the checkers and
every assertion enabled. Modules with the same toplevel and sources share one
model, so the small build is compiled twice (with and without the RAM macro
models), the large build once and each unit testbench once. The top-level
models keep their inner signals private, but for the accumulator rows that
the halo modules read and set through the hierarchy and the RAM tiles that the
macro module looks up, which ``dv/coverage_public.vlt`` makes public in the
small build. A unit model makes public the signals of its toplevel alone, since
most unit tests drive and read nothing else. The unit modules whose tests
reach further down are given in the following table.

.. table:: Unit models with further access

   ===========================================  ===============================================  ============
   Module                                       Signals reached                                  Public
   ===========================================  ===============================================  ============
   ``desc_engine``                              run start of the engine's sequencer              three levels
   ``regs``                                     counters and interrupt status of the registers   two levels
   ``scatter``                                  bank queue count of the scatter unit             two levels
   ``list_builder_filter`` and its large build  squared distance of each filter lane             every signal
   the four RAM primitive modules               generate branches and macro tiles of each RAM    every signal
   ===========================================  ===============================================  ============

The C++ files of a model are joined into about eight of fast and eight of
slow code, because each file loads a precompiled header of every class of the
model (about 100 MB for the small build), and the small build has some 640
files otherwise. The top-level models compile their fast code at ``-O1``. The
unit models run for seconds and compile their own code at ``-O0``, except
``force_pipe`` and ``scatter``, whose runs take two to three times as long
at ``-O0`` and which keep ``-O1``. The Verilator runtime is compiled at
``-O1`` for every model, so that ccache compiles it once. Neither the grouping
nor the optimization level changes the generated model, and each narrower
access was checked to reach the same points in every module it serves.

Before every assertion check the model asks the runtime whether the check and
its pass or fail action are enabled, by a call that the compiler cannot
inline. The coverage build rewrites each of these calls in the generated C++,
whose arguments are constants, to an inline template in
``dv/coverage_assert.h``. The template reads the same state of the runtime, so
``$assertcontrol`` and ``+verilator+noassert`` still act on every check, and
every assertion is checked as before. Section 6.4 gives its effect.

Every module runs on ``SEED`` from its usual start state, and the counts of
all modules are merged. A line or branch reached by any instance in any build
counts as reached, so the figures cover both builds. The large build is run by
``top_step_large``, ``atom_store_large``, ``list_streamer_large`` and the
large instance of ``gather_sched``.

The target fails on a failed test case, on line or branch coverage below 90%,
on a cover property that no module reaches, on an exclusion that matches no
point and on an RTL file that no model compiles. Include files count as RTL.
The uncovered lines and branches are listed in
``$BUILD_DIR/coverage/uncovered.txt``.

6.1 Exclusions
--------------

An exclusion names a file, a piece of its source text and a reason in
``dv/coverage_exclusions.txt``, and it leaves out every point that starts on a
line holding that text, so exclusions do not move with line numbers. The
excluded groups are given in the following table.

.. table:: Coverage exclusions

   ============================================  =========================================================
   Points                                        Reason
   ============================================  =========================================================
   constant functions of ``vmd_pipe_virial``,    they set localparams only, so they run at elaboration and
   ``vmd_pipe_geom`` and ``vmd_ram_macros.vh``   never in simulation
   cover property ``c_all_banks`` of the atom    each pipeline takes at most one bank read per cycle, and
   store checker                                 both builds have fewer pipelines than banks
   ============================================  =========================================================

6.2 Cover points
----------------

The cover points are the cover properties of the bound checkers, one per
source line, whatever the number of instances. The meeting points of the
Interface Specification, section 8.2, that the random rings reach are cover
points of the tests themselves, which fail when a seed misses one that it is
listed to reach (section 3.2). The points that no test
reached before are given in the following table with the case that reaches
them now, or the reason they are excluded.

.. table:: Cover points added to the plan

   ==================================  ================================================================
   Cover point                         Case
   ==================================  ================================================================
   ``c_two_bubbles`` (scheduler        ``gather_sched`` ``drain_two_open_lists``: a drain while one
   window)                             pipeline holds two open lists closes both, one bubble a cycle
   ``c_mark`` (descriptor fetch)       ``desc_engine`` ``test_list_read_error_behind_head``: a failed
                                       list read of a RUN_PAIRS still in the descriptor queue marks
                                       its entry
   ``c_mark_behind_head`` (descriptor  ``desc_engine`` ``test_list_read_error_behind_head``: the
   engine)                             failed list read of the fourth of four runs returns while the
                                       third waits at the queue head
   ``c_all_banks`` (atom store)        excluded, see section 6.1
   ==================================  ================================================================

The cover points of halo export and import, among them each stop cause of
the import unit (``c_err_axi``, ``c_err_format`` and ``c_err_index`` of its
checker), an export with an odd first atom and an odd count
(``c_export_odd_first_odd_count`` of the scatter checker), the record client
at 14 read slots and errored import beats in the DMA, are all reached in the
run of section 6.3.

6.3 Results
-----------

The figures of the run of ``make coverage`` with ``SEED=1`` in the clean-clone
run of the continuous integration script on the RTL of release 1.4, in which
all 351 test cases passed and eighteen full-box cases were skipped as in
``make test``, are given in the following table. That run reached 173 of the
175 cover points. The two it missed, an abort while a spread job is held and
none of its beats has been presented, and an abort while the ``tlast`` beat
of a packet waits on ``tready``, are reached by ``abort_before_first_beat``
and ``abort_with_last_beat_presented`` of ``top_spread``, added after it. The
table merges the coverage of that run with a new run of ``top_spread`` on the
same RTL, by the same report script.

The 19 lines not reached are the unused body of a constant function of the
filter lane, which synthesis evaluates at elaboration, drains of the engine's
fetch unit in two of its states, the default arms of four state machines, and
the carries into the upper 32 address bits of the import unit's index and
record jobs and of the packer's write jobs, which need a list or an index
list that crosses a 4 GB boundary. The branches not reached are those carries,
a drain in two states of the fetch unit, which the fetch no longer passes
through while it waits for a doorbell, the import unit's stop while its add
register is still full, a drain or write error arriving in the two cycles in
which the engine forms a built list's length, the sequencer's arm after a
range check whose descriptor is not taken, and a carry select of the force
stage. Every line and branch of the spread unit is reached.

.. table:: Coverage results

   ==========================================  ========  ==================  ===================
   Figure                                      Target    Measured            Make target
   ==========================================  ========  ==================  ===================
   line coverage of ``rtl/``                   >= 90%    99.5% (4152/4171)   ``make coverage``
   branch coverage of ``rtl/``                 >= 90%    99.2% (1386/1396)   ``make coverage``
   cover points reached                        all       175 of 175          ``make coverage``
   ==========================================  ========  ==================  ===================

Section 8 gives the run time of the continuous integration script.

6.4 Model speed
---------------

The inline assertion-control queries of section 6 were measured on the small
build's model, built once with them and once without them from the same
sources, and run on ``SEED=1`` with the settings of ``make
coverage-run-<module>``. Each pair of runs gave the same test results and
byte-identical ``coverage.dat`` files. Counted by callgrind, which machine
load does not change, the coverage run of ``top_store`` took the instructions given in the following table.

.. table:: Instructions of the coverage run of top_store

   ==============================  ===============  ===============  ======
   Part                            Runtime calls    Inline template  Change
   ==============================  ===============  ===============  ======
   model and Verilator runtime     6.08e9           4.21e9           -31%
   whole run, Python included      26.75e9          24.89e9          -7%
   ==============================  ===============  ===============  ======

The two models were also run side by side on the same loaded machine, each
module once on each model at the same time. A unit model, that of
``force_pipe``, was built by ``make coverage-model-force_pipe`` both ways for
the same comparison. The following table gives the processor time of the
runs, as each job's ``seconds`` file records it.

.. table:: Processor time of coverage runs side by side

   =================  ==============  ================  ======
   Module             Runtime calls   Inline template   Change
   =================  ==============  ================  ======
   ``force_pipe``     28 s            25 s              -11%
   ``top_mix_fresh``  23 s            20 s              -13%
   ``top_step``       31 s            26 s              -16%
   ``top_reset``      59 s            52 s              -12%
   ``top_halo``       140 s           125 s             -11%
   ``top_abort``      51 s            44 s              -14%
   ``top_errors``     90 s            76 s              -16%
   all seven          422 s           368 s             -13%
   =================  ==============  ================  ======

The fast code of the small build's model compiled in 103 s of processor time
with the template and in 101 s without it, compiled one group after the other
in turns. The large build's model was built by ``make
coverage-model-top_build_decomp_large`` with all 16,601 queries rewritten, and
``top_step_large`` passed on it, but it was not compared with a model without
the template. The macro model was not measured.

Two other settings were measured and left as they were. With the template in
place, a small-build model whose fast code was compiled at ``-O2`` ran
``top_halo``, ``top_errors`` and ``top_step`` side by side with the ``-O1``
model in 194 s instead of 203 s, with identical coverage data, which is
within the spread of such runs. Its fast code took 140 s to compile instead of
83 s, compiled in turns as above, so the builds of the two small-build models
and the large one would cost more than the runs gain. Compiling the Verilator
runtime at ``-O2`` or ``-O3`` instead of ``-O1`` cut the share of the
assertion-control call in a perf profile of ``top_step`` only from 12% to 10%
or 9%, and the template removes that call.

7. Sign-off
===========

7.1 Unit layouts
----------------

The small build synthesizes to about 1.04 million cells and the large build
to about 3.69 million (``make synth``), so the block is laid out unit by unit.
``make pnr`` synthesizes each unit alone with the block's constraints and lays
it out with the stock OpenROAD-flow-scripts flow from the
one configuration in ``pnr/``, on ASAP7 at the slow (WC) and fast (BC) corners
with a 2.5 ns clock. Every unit keeps the small build's parameters except the
scatter unit, which keeps 4 of its 8 banks (48 of its 96 register-file
macros) to bound the run. The gather scheduler is laid out a second time from
``rtl/vmd_large.f`` with the large build's 16 pipelines and 32 banks
(``large-vmd_gather_sched``), because its one-cycle allocation grows with both.
The descriptor engine and the register block are separate modules and are
laid out separately.

A layout passes when the router leaves no DRC violation, the wiring check
finds no open or dangling wire and neither corner has negative setup or hold
slack. ``pnr/check_layout.py`` reads these from the flow's reports and fails
on any miss, on a missing report and on a line it cannot parse.

A path that leaves one unit can pass through the logic of a second before it
ends in a register of a third, so the constraints give every net between two
units one split time, counted from the clock. The driving unit sees an output
delay of the period less the split and every receiving unit an input delay of
the split, which bounds a path through any number of units by the period. A net
that leaves a register takes the default split of 500 ps. Outputs with logic
after their register, outputs that the reset or the drain of the engine or the
list builder gates within the cycle, and feed-throughs such as the gather
scheduler's ``fifo_pop``, which it forms from the list streamer's
``fifo_count`` and the streamer's dealer subtracts into its claim registers,
take later splits of 550 to 1,250 ps. The constraints list each such net with
its split, its driver and every receiver. The store-data select of
``vmd_top``, which lies in no unit, is given 200 ps between the splits of its
two sides, and the gates of ``vmd_top`` on ``sdata_ready``, ``itot_pop`` and
the error flags 100 ps each. These top-level budgets and the wire between
units, which the constraints model as a 10 fF load on every unit output and a
``BUFx2`` driving every unit input, are allowances that no layout measures.
The ports of ``vmd_top`` face registers of the interconnect and keep 500 ps on
each side. Unit outputs have a minimum output delay of -35 ps, which gives
every unit input the 35 ps of earliest arrival that its minimum input delay
assumes.

The registers beyond a port hang on the same clock tree as the unit's own
registers, so in layout the port delays of the constraints count from the
clock pin of one flop of the unit (the first by name), whose arrival carries
the latency of the routed tree at each corner. Depending on the unit, the
routed tree reaches its latest flop 90 to 500 ps after the clock edge at the
slow corner and about 40% sooner at the fast one, so no single latency value
would fit every unit and both corners. Synthesis times the ports on a virtual
clock without latency, which its layout estimate places on the tree of the
registers (Tools, section 5).

Release 1.0 timed the ports against the ideal clock edge, so every input that
reached a register missed hold by the whole latency and was padded with hold
buffers. The hold buffers in each routed netlist under both sets of
constraints, on the same RTL and with the same flow except where noted, are
given in the following table. Both columns were measured with 500 ps on every
port, before the nets between units were split. The large gather scheduler's release 1.0
figure comes from the RTL before its drain wait followed the new
``PIPE_LAT``, which differs in that constant only.

.. table:: Hold buffers in the routed netlists

   ======================  ====================  ====================
   Unit                    Ideal port timing     Port timing from a
                           (release 1.0)         unit flop
   ======================  ====================  ====================
   vmd_force_pipe          21,609                2,938
   vmd_list_streamer       7,790                 292
   vmd_scatter             14,371                473
   vmd_dma                 18,874                42
   vmd_atom_store          9,643                 41
   vmd_desc_engine         3,902                 18
   vmd_gather_sched        546                   0
   large-vmd_gather_sched  21,967                201
   vmd_regs                312                   0
   vmd_reduce              680                   0
   ======================  ====================  ====================

The buffers that remain pad paths inside the units. Of the 2,355 padded nets,
2,220 are reached from flops and macros alone. In the force pipeline 775 of
these follow a kernel table macro, whose clock pin the tree reaches earlier
than the flops that take its data. The other 135 have an input in their
fan-in, 125 of them in the force pipeline, where the tree reaches the
capturing flop later than the reference flop and the 35 ps of minimum input
delay does not cover that skew and the hold time. ``pnr/hold.tcl`` repeats
the flow's hold repair without its cap on the number of buffers.

The results of the layouts are given in the following table. Slacks are in
picoseconds and times in minutes, synthesis included.

.. table:: Unit layouts

   ======================  ===========  =======  ======  ========  =======  ========  =======  =====  =======  ======
   Unit                    Size         Cells    Macros  WC setup  WC hold  BC setup  BC hold  DRC    Minutes  Result
   ======================  ===========  =======  ======  ========  =======  ========  =======  =====  =======  ======
   vmd_force_pipe          small build  166,268  10      112.2     5.0      176.3     12.9     0      5.5      pass
   vmd_list_streamer       small build  135,479  0       57.3      24.1     140.4     23.0     0      3.7      pass
   vmd_scatter             4 banks      60,659   48      67.3      39.7     129.0     17.2     0      2.7      pass
   vmd_dma                 small build  66,755   16      118.4     27.4     211.3     17.6     0      2.0      pass
   vmd_atom_store          small build  15,737   16      44.2      17.7     275.3     19.4     0      1.0      pass
   vmd_desc_engine         small build  27,790   0       41.2      21.5     95.0      19.3     0      1.0      pass
   vmd_gather_sched        small build  14,089   0       124.8     53.1     189.9     23.4     0      0.8      pass
   large-vmd_gather_sched  large build  106,298  0       126.9     49.2     186.2     20.3     0      2.9      pass
   vmd_regs                small build  6,380    0       292.9     46.8     403.9     18.1     0      0.6      pass
   vmd_reduce              small build  11,504   0       228.2     55.9     366.7     23.9     0      0.6      pass
   vmd_halo_import         small build  12,258   8       105.8     38.0     177.9     27.3     0      0.7      pass
   vmd_list_builder        small build  160,436  24      65.3      37.6     152.3     18.7     0      4.1      pass
   vmd_spread              small build  41,353   0       45.9      51.4     97.4      16.3     0      1.4      pass
   ======================  ===========  =======  ======  ========  =======  ========  =======  =====  =======  ======

The M4 obstruction of the ``fakeregfile`` macros leaves a strip open between
their pins and the ends of their M4 power rails. Where a macro's pins fall on
an M5 track, the router drops vias onto them whose M4 landing runs into that
strip, which gave 1,292 violations in the DMA and 4,570 in the scatter unit.
``pnr/macro_pins.tcl`` therefore moves each such macro after placement so that
its pins lie midway between M5 tracks, and blocks M5 over the open strip. The
wiring check finds no fault in any unit.

The worst setup path of most units now ends or starts at a port whose split
is later than the default: ``drain`` into the ready and valid outputs of the
DMA, the halo import unit, the list builder and the gather schedulers,
``rst_n`` into the gated outputs of the force pipeline, the list streamer and
the scatter unit, ``abort_req`` into the engine's ``spr_abort``, and
``gather_valid`` into the spread unit's ``rd_valid``. The atom store's runs
from a macro's read-slot register into ``bank_pos``, the reduction unit's into
``groups_busy`` and the register block's into ``class_map``. Synthesis does
not time the reset, so the splits of the outputs that the reset gates were
taken from their layouts.

The spread unit forms each atom's weights once, with one weight unit for the three axes. Its
synthesis alone is given in the following table, with the setup slack that
synthesis estimates for layout, and with that of the earlier datapath, which
had a weight unit for each axis and formed the weights again for every beat.
That datapath's layout had 52,527 cells, 338.3 ps of setup slack at the slow
corner and 20.9 ps of hold slack at the fast one.

.. table:: Synthesis of the spread unit alone

   ===========  ==================  =======  =========  ==========  ============  ===============================
   Build        Datapath            Cells    Registers  Area (um2)  Slack (ps)    Make target
   ===========  ==================  =======  =========  ==========  ============  ===============================
   small build  weights every beat  46,570   6,945      6,641.2     25            ``make synth-small-vmd_spread``
   small build  weights once        36,415   5,778      5,198.0     8             ``make synth-small-vmd_spread``
   large build  weights every beat  48,185   6,992      6,884.5     3             ``make synth-large-vmd_spread``
   large build  weights once        38,001   5,819      5,453.3     17            ``make synth-large-vmd_spread``
   ===========  ==================  =======  =========  ==========  ============  ===============================

The saving is 10,155 cells (22%) in the small build. The per-beat product
stages, whose 31 partial products form the sixteen values of every beat, hold
most of the remaining cells.

Every row comes from one run of ``make pnr`` on the RTL and constraints of
commit e71fa4b, four units at a time with two cores each (``PNR_JOBS=4``,
``PNR_CORES=2``) on an eight-core machine shared with test jobs, so the times
depend on its load. The whole run, with synthesis, layout and the proofs of
section 7.2, took 10 minutes. The force pipeline keeps its sub-modules
(section 7.2). The halo import unit keeps its 32-beat index buffer in eight
``fakeregfile_64x64`` macros. The list builder is laid out flat at the small
build's size with its cell RAM in 16 ``fakeregfile_128x64`` macros and its
output buffer in eight ``fakeregfile_64x64`` macros. The spread unit is laid
out flat with the small build's 8 banks and holds no macro. The
ideal-timing column of the hold buffer table comes from the same targets run
with the release 1.0 constraints.

The force pipeline keeps its sub-modules through synthesis and layout, so
that its routed netlist can be proved module by module. The RTL before the
group sums, laid out flat and with the modules kept, is compared in the
following table. Slacks are in picoseconds and times in minutes. Synthesis
estimated 15 ps of setup slack flat and 26 ps with the modules kept.

.. table:: Force pipeline layout, flat and with kept modules

   ============  =======  ========  =======  ========  =======  ============  =======
   Netlist       Cells    WC setup  WC hold  BC setup  BC hold  Hold buffers  Minutes
   ============  =======  ========  =======  ========  =======  ============  =======
   flat          157,967  375.1     23.8     1284.2    15.8     2,938         15.3
   kept modules  166,822  359.0     22.9     1306.7    13.6     3,257         13.4
   ============  =======  ========  =======  ========  =======  ============  =======

Keeping the modules costs 16 ps of setup slack at the slow corner and 5.6% more
cells, because buffers, clock trees and rebuilt logic stay on one side of
every module port and all instances of a module share one layout.

7.2 Equivalence
---------------

``make pnr`` then proves every routed netlist equal to the RTL of its unit,
with the macros compared at their pins (``make equiv`` runs this step alone).
Only a proof passes, and a run that ends without an answer fails. The results
for the layouts of section 7.1 are given in the following table.

.. table:: Equivalence of the routed netlists

   ======================  ======  ========
   Unit                    Result  Time (s)
   ======================  ======  ========
   vmd_force_pipe          proved  85
   vmd_list_streamer       proved  38
   vmd_scatter             proved  14
   vmd_dma                 proved  12
   vmd_atom_store          proved  2
   vmd_desc_engine         proved  10
   vmd_gather_sched        proved  7
   large-vmd_gather_sched  proved  41
   vmd_regs                proved  2
   vmd_reduce              proved  2
   vmd_halo_import         proved  2
   vmd_list_builder        proved  38
   vmd_spread              proved  16
   ======================  ======  ========

The flat netlist of the force pipeline could not be proved. Two attempts
ended without an answer after 90 and 64 minutes, with 3,224 and 3,405 compare
points undecided in the partial-product registers of the kernel lanes'
multipliers and the triangle index register of the type table. The force
pipeline is therefore proved module by module (Tools, section 7). Synthesis
and layout keep its sub-modules with the ports of their text, and the layout
gives all instances of a module one layout, so the routed netlist holds 42
modules. These are the pipeline's own logic, which includes its i total FIFO,
and one module for each set of parameters of every sub-module. Each is proved
once against its RTL at those parameters, with the sub-modules below it as
black boxes matched by instance name, so every module of the pipeline is
covered by exactly one proof. The time in the first table covers all 42
proofs and the references they need.

The proofs are given in the following table. Instances counts the places of
the module in the pipeline. Dead bits counts the port bits whose logic the
layout removed because nothing reads them. An output bit of this kind is left
out of its module's proof once its parent is shown not to read it. An input
bit of this kind is tied to 0 in the netlist and left free in the RTL, which
proves that the module never depends on it.

.. table:: Module proofs of the routed force pipeline

   ====================  ================================  =========  =========  ======  ========
   Module                Parameters                        Instances  Dead bits  Result  Time (s)
   ====================  ================================  =========  =========  ======  ========
   vmd_force_pipe        -                                 1          0          proved  2
   vmd_pipe_geom         -                                 1          3          proved  41
   vmd_kernel_lane       SEL_W=1                           2          0          proved  0
   vmd_kernel_lane       SEL_W=2                           1          0          proved  0
   vmd_kernel_lane_step  BUNDLE_W=6                        6          0          proved  1
   vmd_kernel_lane_step  BUNDLE_W=50                       6          0          proved  1
   vmd_kernel_lane_step  BUNDLE_W=78                       6          0          proved  1
   vmd_ram_1rw           ADDR_W=9, DEPTH=512, WIDTH=256    2          20         proved  0
   vmd_ram_1rw           ADDR_W=10, DEPTH=1024, WIDTH=256  1          20         proved  0
   vmd_ram_1rw           ADDR_W=12, DEPTH=2080, WIDTH=64   1          0          proved  1
   vmd_type_table        -                                 1          0          proved  1
   vmd_pipe_kmul         OUT_W=40                          3          0          proved  3
   vmd_pipe_kmul         OUT_W=64                          3          1          proved  2
   vmd_pipe_lanesum      -                                 1          39         proved  0
   vmd_pipe_force        -                                 1          39         proved  3
   vmd_pipe_virial       -                                 1          0          proved  5
   vmd_pipe_acc64        -                                 7          0          proved  1
   vmd_pipe_isum         -                                 1          0          proved  1
   vmd_pipe_groups       -                                 1          0          proved  1
   vmd_pipe_delay        RESET=1, STAGES=1, WIDTH=1        2          0          proved  1
   vmd_pipe_delay        RESET=1, STAGES=6, WIDTH=3        2          0          proved  0
   vmd_pipe_delay        RESET=1, STAGES=13, WIDTH=3       1          0          proved  1
   vmd_pipe_delay        RESET=1, STAGES=16, WIDTH=3       1          0          proved  1
   vmd_pipe_delay        RESET=1, STAGES=31, WIDTH=1       1          0          proved  0
   vmd_pipe_delay        STAGES=3, WIDTH=144               1          0          proved  0
   vmd_pipe_delay        STAGES=3, WIDTH=147               1          0          proved  0
   vmd_pipe_delay        STAGES=4, WIDTH=87                1          0          proved  1
   vmd_pipe_delay        STAGES=5, WIDTH=3                 1          0          proved  0
   vmd_pipe_delay        STAGES=6, WIDTH=96                1          1          proved  0
   vmd_pipe_delay        STAGES=7, WIDTH=87                1          1          proved  0
   vmd_pipe_delay        STAGES=13, WIDTH=12               1          9          proved  0
   vmd_pipe_delay        STAGES=13, WIDTH=64               1          1          proved  0
   vmd_pipe_delay        STAGES=16, WIDTH=7                1          0          proved  0
   vmd_pipe_delay        STAGES=18, WIDTH=87               1          0          proved  0
   vmd_pipe_delay        STAGES=22, WIDTH=19               1          0          proved  0
   vmd_pipe_delay        STAGES=25, WIDTH=32               1          0          proved  1
   vmd_pipe_delay        STAGES=27, WIDTH=1                1          0          proved  1
   vmd_pipe_delay        STAGES=31, WIDTH=4                1          0          proved  0
   vmd_pipe_delay        STAGES=35, WIDTH=1                1          0          proved  1
   vmd_pipe_delay        STAGES=41, WIDTH=14               1          0          proved  0
   vmd_pipe_delay        STAGES=42, WIDTH=1                1          0          proved  0
   vmd_pipe_delay        STAGES=43, WIDTH=14               1          0          proved  0
   ====================  ================================  =========  =========  ======  ========

Every proof ended with an answer well inside ``EQUIV_BUDGET``, so no open tool
stands in for any of them.

7.3 Gate-level simulation
-------------------------

``make gates`` synthesizes the small build and runs the testbench
``dv/tests/hdl/tb_gates.sv`` on its netlist, with the kit's cell models
without timing and the macro models of ``rtl/macros``. Every register starts
unknown. The testbench holds reset for 20 cycles and checks that every valid,
ready and ``irq`` output and every AXI control field is known at the end of
reset and in each of the 600 cycles after it. The control fields are the IDs,
lengths, sizes, bursts, lock, cache, protection and QoS of both address
channels, ``m_axi_wstrb``, ``m_axi_wlast`` and both responses of the register
port. The testbench then writes the registers of a short step and serves the
memory port with a read latency of 60 cycles. The step loads 512 water atoms,
the seven kernel slots of the reset class map and the types, and runs one
RUN_PAIRS of 214 pairs, STORE_FORCES and FENCE. ``dv/tests/gates_case.py``
writes the memory image and the register writes from the model's scenario
code and compares every byte of the 512 force records and the trailer with
the model.

The results of ``make gates`` on the RTL of release 1.5 at commit e71fa4b are
given in the following table. The small build synthesized to 1,036,208 cells
in about 2 minutes with two threads, and the simulation took 12 s. The whole
target took about 2 minutes. The short step runs neither BUILD_LIST nor SPREAD_CHARGES,
so the netlists of the list builder and the spread unit are checked only for
known control outputs from reset. Among these are ``m_axis_grid_tvalid``,
which must be low in reset, and ``m_axis_grid_tlast``, with
``m_axis_grid_tready`` held high. The step's RUN_PAIRS leaves the ``groups``
flag clear and no STORE_GROUPS follows, so no group sum of the netlist is
compared with the model. The step ends with the fence interrupt 3,480 cycles after the
first register write.

.. table:: Gate-level cases

   ====================  ======  ==============================================================
   Case                  Result  Outputs unknown
   ====================  ======  ==============================================================
   reset_from_unknown    pass    none, in reset or after it
   short_step            pass    none, every stored byte equals the model's
   ====================  ======  ==============================================================

The first run of this case found ``s_axil_bresp``, ``s_axil_rresp``,
``m_axi_arid``, ``m_axi_arlen``, ``m_axi_awlen``, ``m_axi_wstrb`` and
``m_axi_wlast`` unknown, in the netlist and the RTL alike. Their registers are
now reset, and the length, strobe and last registers load only with a
transfer.



8. Continuous integration
=========================

8.1 Job limit
-------------

``make check`` runs the jobs of ``lint``, ``test``, ``coverage``, ``elab``,
``formal`` and ``mutants`` in one make with one job server of ``JOBS`` slots,
by default the number of cores that ``nproc`` gives. A make below it, such as
the compile of a coverage model, a mutant's test run or the make that eqy
starts, takes its slots from the same server and never gets a ``-j`` of its
own, because GNU make would then open a second server beside the first. A
target run alone, such as ``make test`` or ``make mutants``, runs the same jobs
under the same limit. The work that a tool could spread over several cores is
held to the limit as the following table gives.

.. table:: Parallel work inside a job

   ===============  ===========================================  ============================================
   Job              Parallel work                                Held to the limit by
   ===============  ===========================================  ============================================
   test module      simulator build and run threads, NumPy       one thread each, OpenBLAS and OpenMP at one
   coverage model   verilation threads, C++ compile              one verilation thread, compile on the server
   coverage run     NumPy                                        OpenBLAS and OpenMP at one
   proof task       base case and induction side by side         SymbiYosys takes a slot for the second
   mutant proof     eqy partitions                               eqy's make on the server, without ``-j``
   mutant test run  the make of its module in the mutant's tree  that make on the server
   ===============  ===========================================  ============================================

The jobs start in the order of the ``check`` target: lint and elaboration, the
mutant proofs, the coverage models with the large build first, each test
module with its coverage run, the proof tasks and last the mutant test runs.
Within each group a job with a larger time limit starts first, so that no long
job is left for the end. A mutant's test run stops at its first failed test
case, which decides the row.

Every job writes one line, ``wall N cpu M``, to a file named ``seconds`` in its
result folder (``<task>.seconds`` for a proof task). ``cpu`` is the processor
time of all processes that the job waited for. ``make check`` prints the
slowest jobs and the totals before the test summary, and
``python3 dv/job_times.py --all build/test build/coverage build/formal build/mutants``
lists every job.

8.2 Time limits
---------------

Every job has a wall-clock limit that guards against a hang. A time-out is
never a pass, and inside a test case the testbench's cycle watchdog decides a
hang. Each limit is at least three times the job's wall time in a full run of
``.ci/run``. A test module that grows past a third of its limit is split, by
moving whole cases with their seeds and checks into a new module, before its
scale is raised. A new module takes the default limit until a full run shows
that it needs a scale. The limits are given in the following table.

.. table:: Wall-clock limits

   ===============  =======================================================  ===========
   Job              Limit                                                    Default (s)
   ===============  =======================================================  ===========
   test module      ``TEST_TIMEOUT`` x ``TIMEOUT_SCALE_<module>``            600
   coverage run     that of its test module
   coverage model   ``COVERAGE_TIMEOUT`` for each step                       5,400
   proof task       ``FORMAL_TIMEOUT`` x ``FORMAL_TIMEOUT_SCALE_<task>``     900
   mutant test run  that of its test module
   mutant proof     ``MUTANT_PROOF_TIMEOUT`` x ``MUTANT_PROOF_SCALE_<row>``  900
   ===============  =======================================================  ===========

The jobs with a scale are given in the following table with their wall times
in the run of release 1.4 in section 8.3. ``top_build`` and ``top_halo`` were split after
that run, so their parts are given with the summed times of their cases.
``desc_engine`` is given with its longest mutant run in that run, made before
a mutant run stopped at its first failed case. The proof of M24 ran into the
limit of 900 s that it had in that run, so its time is that of its proof with
pdr alone in section 5.

.. table:: Scaled jobs

   =============================  =====  =======  ================  =========
   Job                            Scale  Run (s)  Coverage run (s)  Limit (s)
   =============================  =====  =======  ================  =========
   ``top_build``                  2      262      172               1,200
   ``top_build_lists``            2      377      208               1,200
   ``top_build_errors``           2      272      235               1,200
   ``top_halo``                   2      160      155               1,200
   ``top_halo_import``            2      166      243               1,200
   ``top_halo_decomp_large``      2      150      97                1,200
   ``top_spread_large``           2      311      89                1,200
   ``top_triclinic_large``        2      261      161               1,200
   ``top_abort``                  2      224      140               1,200
   ``top_step_large``             2      203      87                1,200
   ``desc_engine``                2      341      54                1,200
   ``vmd_gather_sched-bound_p4``  2      369                        1,800
   ``vmd_gather_sched-grant_p4``  2      272                        1,800
   mutant proof of M24            4      1,096                      3,600
   =============================  =====  =======  ================  =========

``top_groups_store``, added for release 1.5 after that run, has a scale of 2
because it took 189 s in a run of its own on a loaded machine. In the
six-core run of the new tree in section 8.3 the proof of M24 took 575 s and
``vmd_gather_sched-bound_p4`` 49 s, and no job came within a third of its
limit. The modules of the random rings have the default limit.

8.3 Measured runs
-----------------

The processor time of ``make check`` was cut after release 1.5 without
dropping any check. The changes were these:

* Each killed mutant row names the test case that kills it, and its test run
  runs that case alone first and the rest of its module only if the case
  passes (section 5).
* The proof of M24 compares the four output slots of the scatter unit as one
  piece, and the bound tasks of the gather scheduler use Bitwuzla
  (sections 4.2 and 5).
* The coverage models join their C++ files into groups, and the unit models
  make public only the signals that their tests reach and compile their own
  code without optimization, except the force pipeline and the scatter unit
  (section 6).
* The checkers of the force pipeline keep their histories in rings written
  one entry a cycle instead of past values and shift registers, and give
  their properties one-bit operands. Each rewritten assertion was shown to
  fire in the same cycle as before on planted faults, with the same cover
  hits.

The random rings of section 3.2 were added in the same period. Their seven
modules took 491 s in tests and 410 s in coverage runs in the six-core run
below.

The old and the new tree were measured one after the other in clean clones,
with an empty ``HOME`` and ``CI=true``, on one eight-core machine. ``make
check`` of each ran on six cores beside a run of ``.ci/run`` of the new tree
pinned to the two others, so that both saw the same load: the old tree in the
first 38 minutes of the two-core run and the new tree in minutes 40 to 71.
The two-core run ran alone for its last 25 minutes. While the old tree ran,
single test modules of the random rings also ran on one of its six cores for
about 20 minutes. The following table gives the runs.

.. table:: Runs of the processor-time cuts

   =====================================  =====  ========  =============  ======
   Run                                    Cores  Time (s)  Processor (s)  Result
   =====================================  =====  ========  =============  ======
   ``make check``, release 1.5 (932d4dd)  6      2,287     12,657         passed
   ``make check``, new tree (5799023)     6      1,867     10,800         passed
   ``.ci/run``, new tree (2e7bef5)        2      5,763     11,283         passed
   =====================================  =====  ========  =============  ======

The two-core run, pinned to two cores so that ``nproc`` gave 2, took 96
minutes, 5,737 s of them in the jobs of ``make check``. A machine with only
two cores shares its caches with no other run, which the pinned run did for
71 of its minutes. Its tree lacks only
the cover case of ``top_mix`` and the cover checks of the random rings, which
run no simulation of their own, and documents. The six-core runs passed every
test case (391 in the old tree, 404 in the new, with the full-box cases
skipped), reached 99.5% of lines, 99.0% of
branches and 195 of 195 cover points, passed 38 proof tasks and accounted for
every mutant row (54 in the old tree, 56 in the new). The following table
gives the processor time of the jobs by kind, with the part of the new figure
that the random rings take.

.. table:: Processor time by kind of job, six-core runs

   ================  ========  ========  ===============  ===================
   Jobs              Old (s)   New (s)   Random rings     Change of old jobs
   ================  ========  ========  ===============  ===================
   test modules      4,154     4,229     491              -10%
   coverage runs     2,676     2,976     410              -4%
   coverage models   2,153     1,017                      -53%
   mutant proofs     1,981     1,201                      -39%
   mutant test runs  356       172                        -52%
   proof tasks       1,337     1,205                      -10%
   all jobs          12,657    10,800    901              -22%
   ================  ========  ========  ===============  ===================

The target of half the processor time of release 1.5 is missed. The jobs of
the old tree take 9,899 s in the new one, 78% of their earlier time, and the
random rings add 901 s. The test modules and coverage runs, 67% of the new
total, gained least. By perf, the simulator's evaluation of the design and of
the bound checkers' assertions takes about 80% of a top-level module and the
Python testbench about 20%, and dropping the assertions, as an experiment
only, took ``top_step`` from 54 s to 31 s after the checker changes (Known
Issues, K16). An earlier clean-clone run of release 1.5 with eight jobs on an
idle eight-core machine took 21,495 s, since the processor time of a job
grows with the number of jobs beside it.

A second round of cuts followed, again without dropping any check:

* The coverage models read the runtime's assertion-control state inline
  instead of calling it before every assertion check (sections 6 and 6.4).
* The testbench freezes the objects of its imports out of the garbage
  collector's scans, lets the grid-unit sink sleep through idle cycles
  (section 1), writes each beat of the memory model as runs of strobed bytes,
  and times out the wait for an interrupt with one timer. The logs of the
  changed modules are the same as before apart from wall time.
* The column tasks of the charge spread proofs hold their state in bit
  vectors (section 4.2).

Rewrites of the remaining checkers were tried and not taken. The DMA,
primitive, engine, list streamer, register, reduction, scatter, bank and
gather scheduler checkers were rewritten with registers and one-bit compares
in place of their stable and past values, and the rewrites were run side by
side with the current checkers. None gave a change beyond the spread of such
runs (``top_step``, nine pairs: 626 s against 633 s of processor time), since
the wide operands of these checkers are at most one cycle old, where those of
the force pipeline's were deep histories. Replacing these checkers by empty
modules, as an experiment only, showed that they take about a tenth to a fifth
of ``top_step``.

The old and the new tree were then run side by side in clean clones, with an
empty ``HOME`` and ``CI=true``, on one eight-core machine: ``make check`` of
each pinned to three cores, and ``.ci/run`` of the new tree pinned to the two
others, all three started together. The new tree's ``make check`` ended after
62 minutes and the old tree's after 70, and the two-core run was alone for its
last 20 minutes. The following table gives the runs.

.. table:: Runs of the second round of cuts

   =====================================  =====  ========  =============  ======
   Run                                    Cores  Time (s)  Processor (s)  Result
   =====================================  =====  ========  =============  ======
   ``make check``, release 1.5 (932d4dd)  3      4,206     12,347         passed
   ``make check``, new tree (bdbf773)     3      3,699     10,877         passed
   ``.ci/run``, new tree (bdbf773)        2      5,433     10,637         passed
   ``.ci/run``, new tree (bdbf773), idle  8      1,388     10,370         passed
   =====================================  =====  ========  =============  ======

The two-core run took 91 minutes, 5,405 s of them in the jobs of ``make
check``. The eight-core run was made after the others, alone on the idle
machine, and took 23 minutes. Every run passed every test case (391 in the old tree and 404 in the
new, with the full-box cases skipped), reached 99.5% of lines, 99.0% of
branches and 195 of 195 cover points, passed 38 proof tasks and accounted for
every mutant row. The following table gives the processor time of the jobs of
the two three-core runs by kind.

.. table:: Processor time by kind of job, three-core runs

   ================  ========  ========  ===============  ===================
   Jobs              Old (s)   New (s)   Random rings     Change of old jobs
   ================  ========  ========  ===============  ===================
   test modules      4,120     4,463     554              -5%
   coverage runs     2,684     2,600     396              -18%
   coverage models   2,054     1,197                      -42%
   mutant proofs     1,784     1,340                      -25%
   mutant test runs  347       157                        -55%
   proof tasks       1,358     1,120                      -18%
   all jobs          12,347    10,877    950              -20%
   ================  ========  ========  ===============  ===================

The target of half the processor time of release 1.5 is missed after both
rounds. The new tree takes 88% of the old tree's processor time, and the jobs
of the old tree take 80% of it. The test modules on the simulator, now 41% of
the total, gained least, because their time lies in the simulator's
evaluation of the design and of the bound checkers (Known Issues, K16).

The runs before these cuts are given below.

One clean-clone run of ``.ci/run`` with an empty ``HOME`` and ``CI=true`` was
made on the RTL of release 1.4 with the job limit of section 8.1, on an
eight-core machine on which other work ran at the same time. The one-minute
load average stayed between 7 and 15 (median 12), where the run alone gives
8. The run took 55 minutes, 3,220 s of them in the jobs of ``make check`` and
the rest in the packages and the Python environment. Every test passed (353
cases, with the 18 full-box cases skipped), coverage reached the figures of
section 6.3, every proof task passed, and 47 of the 48 mutant rows passed. The
proof of M24 ran into the limit of 900 s that its job had then, and has 3,600
s since. The 226 jobs that ended took 19,959 s of wall time and 12,126 s of
processor time: 3,718 s in coverage models, 3,430 s in test modules, 2,299 s in
coverage runs, 1,559 s in proof tasks and 1,120 s in mutant jobs. The slowest
fifteen jobs of that run are given in the following table.

.. table:: Slowest jobs of the measured run

   =========================================  ========  =============
   Job                                        Wall (s)  Processor (s)
   =========================================  ========  =============
   ``coverage/model_top_macros``              1,458     1,009
   ``coverage/model_top_build_decomp_large``  1,429     644
   ``coverage/model_top_halo``                1,336     935
   ``mutants/M24``                            901       18
   ``coverage/model_top_abort``               900       377
   ``test/top_build``                         646       392
   ``coverage/top_halo``                      401       273
   ``coverage/model_force_pipe``              394       168
   ``coverage/top_build``                     383       286
   ``formal/vmd_gather_sched-bound_p4``       369       230
   ``mutants/M11``                            341       280
   ``test/top_halo``                          330       256
   ``test/top_spread_large``                  311       166
   ``coverage/model_gather_sched``            296       111
   ``test/top_build_errors``                  272       190
   =========================================  ========  =============

The changes made after that run were measured alone, with their processor
times. The halo modules share the small build's model, which took 450 s
instead of 377 s and drops the 935 s of a model with every signal public. The
macro model took 446 s instead of 1,009 s. The halo coverage run took 190 s
instead of 273 s. The 41 mutant test runs killed their rows again in 259 s
instead of 925 s. The mutant proofs, which now run pdr alone and include the
rows drawn for release 1.5, take the 1,639 s of section 5 instead of 195 s
and the cut proof of M24. With these the run's jobs take about 11,400 s of
processor time. The jobs keep to the job limit, so that time spread over
eight idle cores gives about 24 minutes, and over two cores about 95 minutes.
The longest job, the proof of M24, is shorter than either. With the packages
and the Python environment that is about half an hour on eight cores and 1
hour 40 minutes on two (Known Issues, K16).

The runs of release 1.5 were made the same way on an idle eight-core machine,
with nothing else running, on the final RTL. The following table gives them.
The load average stayed at or below 9.2 in each. The first run failed on one
cover point of the new top-level checker, a group beat waiting on the store
path, which no test then reached. ``top_groups_store`` gained a case that
holds the memory's write data channel during STORE_GROUPS, and the next two
runs passed on that commit.

.. table:: Runs of release 1.5 on an idle eight-core machine

   ======  ========  ========  =============  ==================================================
   Run     Time (s)  Jobs (s)  Processor (s)  Result
   ======  ========  ========  =============  ==================================================
   first   1,817     1,790     13,479         one cover point not reached, everything else passed
   second  1,888     1,867     14,268         passed
   third   1,630     1,603     12,306         passed
   ======  ========  ========  =============  ==================================================

Each passing run ran 391 test cases (20 full-box cases skipped), reached
99.5% of lines, 99.0% of branches and 195 of 195 cover points, passed 38
proof tasks and accounted for all 54 mutant rows (44 killed, 10 proved
equivalent). Of the second run's processor time, 4,603 s went to test
modules, 2,965 s to coverage runs, 2,603 s to coverage models, 2,990 s to
mutant jobs and 1,538 s to proof tasks, by the jobs' own records. The same
jobs took 12,306 s in the third run, so the processor time varies by about
15% between runs of one commit. Spread over two cores, it takes 103 to 119
minutes, so a run on a two-core machine would take up to about two hours
with the packages and the Python environment, close to the limit rather than
well inside it (Known Issues, K16).
