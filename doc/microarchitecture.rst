.. ============================================================================
.. microarchitecture.rst : units, internal interfaces and timing
.. ============================================================================

#############################
Villena-MDA Microarchitecture
#############################

1. Design
=========

The block is one clock domain. The descriptor engine takes descriptors from
the ring through the memory DMA and drives every other unit through job
interfaces. A RUN_PAIRS list is read by the DMA into landing slots and parsed
by the list streamer, which deals whole i-lists into per-pipeline j FIFOs. The
gather scheduler moves FIFO heads into 8-entry windows, grants at most one atom
store read per bank each cycle and issues at most one entry per pipeline. The
atom store delivers the records two cycles after the grant, together with the
issue metadata that the scheduler delays to match. Each force pipeline has a
fixed latency of ``PIPE_LAT`` cycles and never stalls. Its j contributions go
straight to the scatter unit, and its i totals wait in a four-entry FIFO. The
scatter unit adds both into banked accumulators. The reduction unit collects
the pipelines' energy and virial sums for STORE_FORCES. For halo exchange,
EXPORT_FORCES reuses the store path on a range of atoms, and the halo import
unit pairs index words with force records and feeds them to the scatter unit
as one more source of accumulator updates (section 12).

Shared widths and fields are localparams in ``vmd_defs.vh``. Arrays of per-pipe
or per-bank signals are flattened, element k at bits ``k*W +: W``.

2. Units
========

The units and their modules are given in the following table.

.. table:: Units

   ===========================  ===============================================================  =============================================
   Unit                         Module                                                           Contents
   ===========================  ===============================================================  =============================================
   control and registers        ``vmd_regs``                                                     AXI4-Lite slave, register file, counters, irq
   descriptor engine            ``vmd_desc_engine``                                              fetch, decode, checks, ordering, drain, sweep
   memory DMA                   ``vmd_dma``                                                      AXI4 master, landing slots, loaders, writes
   list streamer                ``vmd_list_streamer``                                            parser, index checks, dealer, j FIFOs
   gather scheduler             ``vmd_gather_sched``                                             windows, bank allocator, credits, list ends
   atom store                   ``vmd_atom_store``                                               banks, load writes, read crossbar
   force pipeline               ``vmd_force_pipe``                                               geometry, lanes, products, local sums
   kernel lane                  ``vmd_kernel_lane``                                              slot RAM and Horner evaluator
   scatter and accumulation     ``vmd_scatter``, ``vmd_accum_bank``                              crossbar, queues, read-modify-write, store
   halo import                  ``vmd_halo_import``                                              index and record reads, in-order checks, adds
   energy and virial reduction  ``vmd_reduce``                                                   totals and trailer
   primitives                   ``vmd_ram_1rw``, ``vmd_ram_1r1w``, ``vmd_fifo``, ``vmd_rr_arb``  RAM wrappers, FIFO, arbiter
   ===========================  ===============================================================  =============================================

3. Descriptor engine
====================

The engine is ``vmd_desc_engine``, which only connects the sub-modules given
in the following table.

.. table:: Descriptor engine sub-modules

   ==========================  =================================================================
   Module                      Contents
   ==========================  =================================================================
   ``vmd_desc_engine_fetch``   ring fetch, decode and checks, descriptor queue
   ``vmd_desc_engine_seq``     descriptor order, fences, error stop, drain, abort, clear sweep
   ``vmd_desc_engine_runs``    list cursor, list jobs and their tags, runs in flight
   ``vmd_desc_engine_jobs``    load and store jobs, load-valid flags, ``ATOM_COUNT``
   ``vmd_desc_engine_runset``  run register sets
   ``vmd_desc_engine_errmap``  failing descriptor and rank of an error report
   ==========================  =================================================================

3.1 Registers and status
------------------------

The engine reads the ring registers from ``vmd_regs`` and returns
``ring_head``. ``ring_tail_write`` pulses on every write of ``RING_TAIL`` and
``abort_req`` on a write of 1 to ``CTRL.ABORT``. The registers block resets
``RING_TAIL`` itself on ``abort_req``, and the engine resets its head. The
engine owns ``COMPLETED``, ``RUNS_STARTED``, ``LOADED`` and ``ATOM_COUNT`` and
drives them as levels. ``err_set`` pulses once per error stop, with
``err_cause`` and ``err_addr`` valid in that cycle, and ``vmd_regs`` captures
them and sets ``IRQ_STATUS`` bit 1. ``err_clear`` clears them at the end of an
abort. ``irq_fence_set`` and ``irq_abort_set`` pulse to set bits 0 and 2.
``evt_run_active`` is high in cycles with a run active (interface section
8.4), and ``evt_gap_reset`` pulses when ``CNT_GAP_MAX`` must stop measuring
(``STATUS.BUSY`` low or a descriptor other than RUN_PAIRS taking effect).

3.2 Run register sets
---------------------

``run_set0`` and ``run_set1`` are registers in the engine with the fields
``RUN_*`` of ``vmd_defs.vh``. When a RUN_PAIRS starts with tag t, set t is
loaded from the six box registers, the cutoff, floor and class-map registers,
the descriptor's energy and virial flags and the loaded ntypes. The engine computes
``RUN_TOP = bitlength(CUTOFF2 - 1)`` and the effective floor
``max(min(FLOOR2, 2^RUN_TOP - 1), 2^(RUN_TOP - 8))`` when it samples, from
register values taken three cycles before the start. A set is held until its tag
is free (``tag_busy[t]`` low), and runs alternate tags.

The off-diagonal registers ``BOX_BX``, ``BOX_CX`` and ``BOX_CY`` fill the top
of the set, above the ntypes field, at ``RUN_BOX_BX_LSB``, ``RUN_BOX_CX_LSB``
and ``RUN_BOX_CY_LSB``. The three words are contiguous, and the force pipeline
reads them as one 96-bit field from ``RUN_TILT_LSB``.

3.3 Ordering
------------

Descriptors are fetched ahead, two per beat, into a small queue. RUN_PAIRS
with tag t starts when its predecessor is a RUN_PAIRS that has started, or
when everything is idle, and ``tag_busy[t]`` is low. Starting means sampling
the run set, sending ``run_valid`` with the tag and counts to the streamer and
counting ``RUNS_STARTED``. The list read job is issued in ring order as soon as
the previous list job has been accepted, even before the run starts, so
landing slots fill ahead of a following run. Every RUN_PAIRS that the list
cursor passes takes the next list sequence number, modulo 16 and counted from
0 after reset and after an abort. The job carries it on ``list_req_tag``
(``LIST_TAG_W`` bits), and a run with an empty list takes a number but issues
no job. Every other descriptor waits for global idle: ``stream_idle``,
``sched_idle``, ``scatter_idle``, no load busy, and for STORE_FORCES and FENCE
also ``dma_wr_idle``.

STORE_FORCES runs ``reduce_collect`` (wait for ``reduce_busy`` low), then
``store_start`` to the scatter unit and a store job of
``ceil(ATOM_COUNT / 2) + 1`` beats to the DMA, waits for ``store_done``, and
pulses ``reduce_clear`` when ``clear`` is set.

3.4 Drain
---------

On an error or abort the engine raises ``drain``. The DMA drops queued jobs and
discards read data of reads already issued, completes write bursts already
addressed with strobes low and keeps counting responses. The streamer drops
its input and empties its FIFOs. The scheduler empties its windows and closes
every open list with a list-end bubble. The engine lowers ``drain`` when
``dma_idle``, ``stream_idle``, ``sched_idle`` and ``scatter_idle`` are all high.
An abort then runs the clear sweep (``sweep_start``, wait for ``sweep_busy``
low) and ``reduce_clear``. The same sweep runs after reset.

3.5 Error attribution
---------------------

An error report names the earliest failing descriptor, and the error map ranks
each new error by the descriptor it names. A pending error gives way only to
one of a lower rank. The ranks are given in the following table.

.. table:: Error ranks

   ====  ========================  ==================================================
   Rank  Descriptor                Drain starts
   ====  ========================  ==================================================
   0     older run in flight       at once
   1     younger run in flight     when the older run has issued every entry
   2     queue head                when every earlier descriptor has taken effect
   ====  ========================  ==================================================

A list read error carries the sequence number of its job on ``dma_err_tag``.
The queue entries behind the list cursor hold the ``list_offset`` numbers
before the next one, oldest at the head, and each run in flight keeps the
number of its own list. At most two runs and eight queue entries hold a
number, so no two jobs with reads outstanding share one. A number held by a
run in flight that has not issued every entry names that run. A number held by
a queue entry marks the entry with AXI_READ, and the error is raised at rank 2
when the entry reaches the head. When that entry is the head run and is being
started in the same cycle, the start is completed first, and the error takes
rank 0 or 1 as the run it has become. A number of a queue entry that arrives
while the engine already stops for an earlier descriptor is dropped.

4. DMA
======

4.1 Jobs
--------

Every job request is a valid/ready handshake. Addresses are 64-byte aligned.
The clients are given in the following table, with their client codes for
``dma_err_client``.

.. table:: DMA clients

   ====  ============  ===========================  =================================================
   Code  Client        Request                      Delivery
   ====  ============  ===========================  =================================================
   0     descriptors   ``dfetch_req_*``, beats      ``desc_valid/ready/data``, whole beats
   1     list          ``list_req_*``, beats, tag   ``list_valid/ready/data``, whole beats
   2     atoms         ``aload_req_*``, atom count  ``atom_wr_*`` to the atom store, ``aload_done``
   3     table         ``tload_req_*``, slot        ``table_wr_*`` broadcast, ``tload_done``
   4     types         ``yload_req_*``, ntypes      ``type_wr_*`` broadcast, ``yload_done``
   5     store         ``store_req_*``, beats       ``sdata_*`` from the scatter unit, ``store_done``
   5     import index  ``hidx_req_*``, beats        ``hidx_valid/ready/data/err``, whole beats
   6     records       ``hrec_req_*``, beats        ``hrec_valid/ready/data/err``, whole beats
   ====  ============  ===========================  =================================================

Code 5 names the store in ``dma_err_client`` and the index stream inside the
read path. The two never meet, because the import streams report no errors on
``dma_err_*``.

Beats of one client are delivered in request order. Jobs are split into reads
of up to 16 beats that end on 1 KB boundaries. A read takes one of 16 landing
slots of 16 beats in a 256 x 512 1R1W landing RAM, and ARID is the slot number.
The landing RAM is read at one beat per cycle. List reads may use every free
slot. Descriptor, table, type, atom and import index reads are limited to four
slots each, and import record reads to 14 (section 12.2).

``atom_wr_valid`` writes up to four records (``atom_wr_mask``) of one beat,
``atom_wr_index`` being the index of the first, a multiple of four.
``table_wr_valid`` writes one 256-bit segment per cycle, two per beat, and
``type_wr_valid`` one 64-bit entry per cycle, eight per beat. These have no
ready: the receivers take one write every cycle. ``aload_done``,
``tload_done`` and ``yload_done`` pulse after the last write. ``store_done``
pulses when every write response of the store job has arrived, whatever its
response.

4.2 Errors and drain
--------------------

``dma_err_valid`` pulses once for each read burst, at its first beat with
SLVERR or DECERR, and once for each write response with SLVERR or DECERR, with
``dma_err_write``, ``dma_err_client`` and, for list reads, ``dma_err_tag`` (the
tag of the list job, zero for other clients). Beats are delivered as they
land, so beats of a read that landed before its first errored beat may have
been delivered. From that beat on, the client receives nothing until the
drain.

While ``drain`` is high the DMA takes and drops job requests and store data,
delivers nothing (a beat offered in the cycle before ``drain`` rose is
withdrawn without a handshake), and reports no error of a transfer it
discards. Write bursts whose address was accepted are finished with WSTRB zero
on every beat not yet offered. ``dma_idle`` is high when no job is queued or
active and no AXI transaction is outstanding. ``dma_wr_idle`` is high when no
store job is active and no write response is outstanding.

Descriptor and list jobs are taken again as soon as every burst address of
the current job has been issued, so a following list job fills slots while the
previous one still streams. The loaders take one job at a time, and a store
job is taken only when no write response is outstanding.

5. List streamer
================

The streamer takes runs from ``run_valid/ready`` in order and parses each
run's list from ``list_data``, 32 words a beat, one beat per cycle. For every
run it consumes exactly ``ceil((2 nlists + npairs) / 32)`` beats.
``run_accept[t]`` pulses when a run with tag t is taken.

It moves one segment of up to 32 entries of the current i-list per cycle into
the j FIFO of the pipeline the list was dealt to. A non-empty list is dealt to
the pipeline with the fewest entries held or being written at the start of the
cycle, lowest index on a tie, so the header decode never feeds the comparison
in the same cycle. Its i entry is written first with ``ENT_IS_I_BIT`` set, and
the final j entry of the list has ``ENT_LAST_BIT`` set. The first list dealt to
a pipeline after reset or drain has list tag 0, and ``ENT_LTAG_BIT`` alternates
per list dealt to it. ``ENT_RTAG_BIT`` is the run tag. Empty lists are dropped.
A segment waits until its FIFO holds at most ``JFIFO_DEPTH - JFIFO_WR_MAX``
entries.

The dealer compares every pair of claims at once and chooses the pipeline that
wins all its compares. The choice thus takes one 9-bit compare and one wide
AND, where a tree of compares and selects would not fit the cycle with 16
pipelines.

The checks run in word order. For a header they are the class, the i index
(also of an empty list) and the count against the pairs left, and for a j word
the class before the index. The first failing word gives the cause. Segments
before the failing one are written and issue normally until the drain, so up
to 31 entries before the failing word may have been written.

``fifo_count`` is the number of entries held, and ``fifo_head`` gives the
oldest eight, oldest at element 0 (entries past ``fifo_count`` are don't
care). ``fifo_pop`` removes that many (0 to 8) at the end of the cycle.
``fifo_count`` and ``fifo_head`` are registers. ``fifo_pop`` arrives late from
the scheduler, so the claims and FIFO counts are formed with the pop
subtracted, with and without the segment being written, and the pop is the
last select of the registered head entries.
``tag_written`` holds, per tag, the number of entries written for the current
run of that tag (32 bits each, tag 1 in the upper half), and
``tag_stream_done[t]`` is high once that run's list is fully parsed and
written, both cleared when a run with that tag is accepted.

``list_err_valid`` pulses for an index at or past ``atom_count``, a bad header,
a j entry of class 3 or a count mismatch, with the cause and the run's tag. The
streamer then stops until ``drain``. ``stream_idle`` is high when no run is
active or queued and every FIFO is empty.

6. Gather scheduler
===================

6.1 Window and allocation
-------------------------

Each pipeline has a window of its next 8 FIFO entries, refilled by up to 8
entries per cycle. An entry's bank (``atom mod NUM_BANKS``) is decoded to a
one-hot vector when it enters the window. Each cycle, in one registered pass,
every bank grants one requesting pipeline in round-robin order, taking first
the pipelines whose oldest eligible entry is for that bank, and every pipeline
accepts the oldest of its granted entries. A bank pointer moves only when its
grant is accepted. The priority for oldest entries matters for the rate. Without
it, banks whose grants are refused keep granting the same pipeline, and the
cycle model gives 82.9% instead of 90.6% in the large build. A granted oldest
entry is always accepted, so an eligible oldest entry is granted within
``NUM_PIPES`` cycles.

``fifo_pop`` is the number of free window places at the start of the cycle,
limited by ``fifo_count``. The free places are also held one-hot in a register
that drives nothing else, so the pop is a short compare and select from two
registers, and the path from ``fifo_count`` through ``fifo_pop`` into the
streamer has a few gates on each side of the unit boundary. A place freed by
an issue is refilled one cycle later. Only the oldest unissued i entry of a
pipeline can hold a credit reservation, so lists start in order on each
pipeline.

An i entry is eligible only when its pipeline holds a credit reservation for
the bank of i, has fewer than four lists open or waiting in its i-total FIFO,
and every entry of the previous list with the same list tag on that pipeline
has issued. A j entry is eligible once the i entry of its list has issued.
Credits are reserved per bank by a separate round-robin pointer over the
pipelines whose oldest unissued i entry waits for that bank, so a waiting i
read gets a credit within a bound. The pair whose issue leaves its list with no
unissued entry, once the list's last entry has entered the window, carries
``META_LIST_END_BIT``.

The allocation is one cycle of logic from the window registers to the grant,
credit and window registers. Three choices keep it short. A window's bank and
credit requests do not depend on ``drain``, which comes from far away. A drain
instead masks the grants that the windows take and stops the credit pointers,
so in a drain no grant is taken, no bank is read and no pointer moves, and a
credit reservation given in a drain is ignored. A pipeline moves every slot at
and above its accepted entry down by one, and these are the slots at and above
any granted entry, so the move does not wait for the pick of the oldest. Each
slot's next contents are formed from registered state and the pop both for an
issue at or below it and for none, and the move only selects between the two.

6.2 Outputs
-----------

``gather_valid[b]``, ``gather_row[b]`` (``atom div NUM_BANKS``) and
``gather_pipe[b]`` are registered grant outputs. ``issue_valid[p]`` and
``issue_meta[p]`` appear ``GATHER_LAT`` cycles later, in the cycle the atom
store presents the record. During ``drain`` the scheduler sends one bubble
(``META_BUBBLE_BIT`` and ``META_LIST_END_BIT`` set, no bank read) for each open
list, in list order per pipeline, with the list tag of that list.

Each bank has ``CREDITS`` credits. An issued i entry takes one of the bank of
i, and ``credit_return[b]`` returns one. ``itot_pop[p]`` counts one i total
leaving pipeline p's FIFO. ``tag_issue_done[t]`` is high when the run of tag t
has been fully written by the streamer and all its entries have issued.
``tag_busy[t]`` is high from ``run_accept[t]`` until ``PIPE_LAT + 4`` cycles
after ``tag_issue_done[t]`` rises. A drain ends both runs. ``tag_issue_done``
is forced high from the first drain cycle until the next ``run_accept``, and
``tag_busy`` stays high while ``drain`` is high and for ``PIPE_LAT + 4`` cycles
after it falls. A bubble carries the list and run tags of its list and the i
atom index, with ``ENT_IS_I_BIT`` clear and class 0. ``sched_idle`` is high when the windows are
empty, no list is open, every credit is home and no issue happened in the last
``PIPE_LAT + 4`` cycles. The ``evt_*`` outputs flag, per pipeline and cycle, an
issued pair (j entries only), a pipeline with an eligible entry but no grant,
a pipeline with an empty window while a run is active, and a pipeline whose
oldest entry is an i entry waiting for a credit.

7. Atom store
=============

Atom a lives in bank ``a mod NUM_BANKS`` at row ``a div NUM_BANKS``. Each bank
is a 512 x 128 single-port RAM. A load write puts up to four records into four
banks in one cycle. A granted read addresses the bank in the grant cycle, the
RAM returns the record the next cycle, and a registered crossbar delivers it on
``pipe_rec[p]`` one cycle after that. A load write and a gather never occur in
the same cycle.

8. Force pipeline
=================

8.1 Input
---------

A pipeline takes ``issue_valid``, ``issue_meta`` and ``atom_rec`` in the same
cycle. An i entry loads the i register selected by the list tag with the
record's position, type and charge and the atom index, and produces no
contribution. A j entry takes the position, type, charge and index of the i
register of its list tag into the first stage and carries them with it. The i
register is selected from ``issue_meta`` as the entry is registered, and an i
entry of the same tag that is still in the first stage is forwarded from its
record. A bubble produces no j contribution and closes the list of its tag.

8.2 Stages
----------

The arithmetic of interface section 7 is split so that no stage holds more
than one 16x16 partial product or one 32-bit add on its path. Wider products are
built from parallel 16x16 partial products summed over the following stages.
The kernel lanes read their slot RAMs with the segment index and the type
table with ``(min, max)`` of the two types. The latency from input to
``j_valid`` is exactly ``PIPE_LAT`` cycles for every entry, which is 44.

Stage k holds what its registers captured k cycles after the input cycle. The
stages are given in the following table.

.. table:: Force pipeline stages

   ========  ===============================================================
   Stages    Work
   ========  ===============================================================
   1         input registers, i register of the list tag, run register set
   2         modular difference, magnitudes of the off-diagonal registers
   3 to 6    six product terms, signed at stage 6
   7         sums x0, y0 and z0
   8         compares and shifted values of the shift along b
   9         selection along b, compares and shifted values along a
   10        selection along a, distances and signs at stage 10
   11 to 15  squares and the r-squared sum
   16, 17    cutoff and floor compares, segment and Horner variable
   18, 19    slot RAM read
   20 to 28  three Horner steps of three stages in each lane
   24 to 28  type table read, from ``(min, max)`` of the types
   27, 28    ``qi x qj``
   29 to 32  lane products with C6, C12 and ``qi x qj``, shifted and limited
   33 to 36  lane sums, force scalar at stage 35 and energy at stage 36
   36 to 41  force components at stage 39, negated j force at stage 41
   40 to 43  virial products
   43, 44    local i sums, i total pushed at stage 44
   ========  ===============================================================

Each product term is formed like the orthorhombic scaling of release 1.0. Four
16x16 partial products take the one's complement of a negative difference, and
the missing +1 returns as one register magnitude added into the low column.
The off-diagonal registers are signed, so their magnitudes (2^31 for -2^31) are
formed in stage 2 beside the difference. Stage 5 adds the upper word of the
product and a rounding term of up to 4 from the bits below 2^31. Stage 6 applies
the sign as the complement of the upper word plus one minus the rounding term,
so a negative term takes no second add.

Each shift forms both of its compares and both shifted values beside each
other from registered operands, and the next stage selects. The compares test
the signs of ``y0 - by - 1``, ``y0 + by``, ``x1 - ax - 1`` and ``x1 + ax``. Sums
wider than 32 bits add a 32-bit slice and choose their top bits by its carry,
as the lane sums do, and x0 is first reduced from its three terms to carry-save
form. Stage 10 takes the magnitude of each component as its complement plus one
and keeps the magnitude shifted right by one, which truncates toward zero. The
far test reads bits 32 to 28 of the distance, and only the low 28 bits go on.

The widths of the geometry values are given in the following table. They hold
every value of the registers, including the boxes outside the skew limits, in
half units of 2^-25 nm, except the distance, which is in 2^-24 nm.

.. table:: Geometry widths

   ============================  ==========  ===============
   Value                         Bits        Magnitude
   ============================  ==========  ===============
   register magnitude            32          below 2^32
   product term                  33 signed   below 2^32
   x0, y0 and y1                 34 signed   below 2^33
   z0                            33 signed   below 2^32
   x1, x2 and the four compares  35 signed   below 2^34
   distance before the far test  33          below 3 x 2^31
   ============================  ==========  ===============

A shifted value that is not selected can exceed these widths and is kept
modulo 2^34 for y and 2^35 for x, because only a selected value is used and
every selected value fits.

A Horner step forms the two 16x16 partial products of ``h x t`` beside the
coefficient in its first stage. Its second stage adds the lower halves of the
three terms, keeping a carry of up to 2, and the upper halves without that
carry, and its third stage adds the carry into the upper half, so no stage of
the step holds a 32-bit add. In a lane product the two sign corrections of the
signed operands are registered apart and subtracted from the upper partial
product in the second stage. The lane sum registers the force scalar beside its
lower bits inverted for a negative scalar, so the force products start from a
register and not from the fan-out of the sign.

The overflow test of a local i sum depends on the carry out of the 32-bit low
slice. Both outcomes are registered, and the registered carry picks one in the
next cycle, where it joins the sticky flag. The i total reads the flag together
with that pending term, so the flags of a pushed sum still cover its last
contribution.

8.3 Outputs
-----------

``j_valid`` and ``j_con`` carry the j atom and the negated force with the
saturation flags, for every j entry, including pairs outside the cutoff.
When a list-end entry or bubble leaves the last stage, the local i sum of its
list tag and its overflow flags go into the i-total FIFO (``ITOT_DEPTH``
entries) as ``itot_con`` and the sum restarts at zero. The scheduler's open-list
limit keeps that FIFO from overflowing. ``part_energy`` and ``part_virial`` are
the local 64-bit sums, held in slices of at most 32 bits with registered
carries, and they are exact once the pipeline has been empty for four cycles.
``part_clear`` zeroes them. ``flag_clamp`` and ``flag_sat`` pulse for a clamped
lookup and a saturated force.

Table and type writes (``table_wr_*``, ``type_wr_*``) arrive only while the
pipeline is empty. Slots 0 and 4 go to the dispersion lane, 1 and 5 to the
repulsion lane, and 2, 3, 6 and 7 to the electrostatic lane.

9. Scatter and accumulation
===========================

All pipelines have the same latency and the scheduler grants each bank at most
once per cycle, so each bank receives at most one j contribution per cycle and
the crossbar is a one-hot selection per bank. Each bank has a queue of
``SCATTER_QDEPTH`` entries and an accumulator of 512 rows of ``ACC_W`` bits in
a 1R1W RAM. A per-bank round-robin arbiter over the pipelines whose i-total
FIFO head belongs to that bank takes at most one i total per cycle, and i
totals take the accumulator port ahead of queued j contributions.
Each pipeline's i-total head is first taken into a one-entry hold register in
the scatter unit. ``itot_ready[p]`` is high when that register is empty or is
granted in the cycle, so it never depends on ``itot_valid`` or ``itot_con`` of
the same cycle, which keeps the bank decode and arbiter off the path back into
the pipeline. ``credit_return[b]`` pulses in the cycle the RAM write of an i
total into bank b is issued. A j contribution enters its bank queue at the
edge after ``j_valid`` and can be served from the next cycle, so a queue holds
at most ``CREDITS + 1`` entries, one fewer than its depth.

The read-modify-write pipeline takes one update per bank per cycle. The RAM
read data is registered, and the 48-bit add is split into two staggered 24-bit
halves. An update to a row still in the add or write stages is combined with
the in-flight sum and forwarded, never replayed or stalled.

``store_start`` reads the accumulators of atoms ``store_first`` to
``store_first + store_count - 1`` in order, two records per beat, clearing
each row read when ``store_clear`` is set, and streams the beats on
``sdata_*``. With ``store_trailer`` set (STORE_FORCES, from atom 0) the
trailer beat from ``trailer`` follows, and ``store_busy`` is high until it has
been taken. Without it (EXPORT_FORCES) ``store_busy`` drops once the last
record beat has been taken. Beat k holds atom ``a = store_first + 2k`` and
atom ``a + 1``, which always lie in two different banks. The lower bank is a
registered one-hot select that turns by two banks each beat, and the upper
bank is the same select turned by one, each with its own row register, so
atom ``a + 1`` may sit in bank 0 at the next row and any first atom keeps one
beat per cycle.
``sweep_start`` clears all 512 rows of every bank in 512 cycles.
``scatter_idle`` is high when every queue and read-modify-write pipeline is
empty and no store or sweep runs.

10. Reduction
=============

``reduce_collect`` reads each pipeline's ``part_energy`` and ``part_virial``,
one pipeline per cycle, adds them into the 64-bit totals with carries resolved
in slices, and then pulses ``part_clear``. ``reduce_busy`` is high until the
totals include every pipeline. ``trailer`` holds the totals in the trailer
layout of interface section 6.5, and ``energy_total`` feeds the energy
registers. ``reduce_clear`` zeroes the totals and pulses ``part_clear``.

11. Memories
============

11.1 Wrappers and mapping
-------------------------

Every RAM is an instance of ``vmd_ram_1rw`` (one port that reads or writes) or
``vmd_ram_1r1w`` (one read port and one write port). An array of at most 4,096
bits is built in flops. With ``VMD_USE_MACROS`` defined, a larger array is
tiled onto the ASAP7 macros, ``fakeram`` for the single-port wrapper and
``fakeregfile`` for the other. The wrapper takes the macro that needs the
fewest instances, then the fewest macro bits, and keeps the rows past the last
full tile in flops when they hold at most 4,096 bits. Both wrappers take the
macro shapes and this choice from ``vmd_ram_macros.vh``. The simulation models
of the macros are in ``rtl/macros``.

The memories of the large build are given in the following table. The small
build has a quarter of the pipeline and bank memories.

.. table:: Memories of the large build

   ===================  ===========  =======  ===========================================  =========  ======
   Memory               Shape        Wrapper  Macros per instance                          Instances  Macros
   ===================  ===========  =======  ===========================================  =========  ======
   atom bank            512 x 128    1RW      2 ``fakeram_256x128``                        32         64
   accumulator bank     512 x 147    1R1W     12 ``fakeregfile_128x64``, 4 deep, 3 wide    32         384
   dispersion slots     512 x 256    1RW      2 ``fakeram7_256x256``                       16         32
   repulsion slots      512 x 256    1RW      2 ``fakeram7_256x256``                       16         32
   electrostatic slots  1,024 x 256  1RW      4 ``fakeram7_256x256``                       16         64
   type table           2,080 x 64   1RW      2 ``fakeram7_2048x39``, 32 rows in flops     16         32
   landing RAM          256 x 512    1R1W     16 ``fakeregfile_128x64``, 2 deep, 8 wide    1          16
   import index buffer  32 x 512     1R1W     8 ``fakeregfile_64x64``, half used              1          8
   ===================  ===========  =======  ===========================================  =========  ======

11.2 Read data
--------------

Read data is valid in the cycle after a read and undefined in every later
cycle, in both mappings. The wrappers keep no copy of it. In simulation they
drive it unknown in every cycle that does not follow a read, as the macro
models do, so a unit that samples it late fails its tests in either build. A
write cycle of the single-port wrapper reads nothing. A read and a write of one
row in the same cycle of the 1R1W wrapper return the old word. The bound
checkers assert that read data is known in the cycle after a read of a row
that has been written.

Each unit takes the word in that cycle, as given in the following table.

.. table:: Read data users

   ================  ================  =====================================================
   Unit              Memory            Register that takes the word
   ================  ================  =====================================================
   atom store        atom bank         crossbar output, for the granted pipeline
   kernel lane       kernel slots      segment register, zero for an unused lane
   type table        type table        entry register, zero for a type not loaded
   accumulator bank  accumulator bank  base register of stage B, also the store read-out
   DMA               landing RAM       client buffer or loader register of the beat's client
   halo import       index buffer      two-entry stage ahead of the word stage
   ================  ================  =====================================================

The DMA reads a landing beat only when its client can take it in the next
cycle (``client_take``), so a beat never waits on a stalled client and needs
no skid register. The table and type loaders hold a beat in their own register
while they write it out over two and eight cycles.

12. Halo import and export
==========================

12.1 Export
-----------

EXPORT_FORCES is a store job without the reduction and the trailer. The engine
checks the range in two registered stages when it takes the descriptor: the
first computes ``first >= ATOM_COUNT`` and ``ATOM_COUNT - first``, and the
second compares ``count`` with that difference, so no 33-bit sum is ever
formed. It then starts the scatter read-out with ``store_first = first``,
``store_count = count``, ``store_trailer`` low and ``store_clear = clear``, and
gives the DMA a store job of ``ceil(count / 2)`` beats. The read-out leaves the
upper strobes low on the last beat when ``count`` is odd. The export completes
on ``store_done`` with ``store_busy`` low, and neither ``reduce_collect`` nor
``reduce_clear`` is raised.

12.2 Import reads
-----------------

The import unit ``vmd_halo_import`` issues its own read jobs on two DMA
clients, the index list on ``hidx_req_*`` and the records on ``hrec_req_*``.
Each job covers at most 16 beats and ends at a 1 KB boundary, so it is one
AXI burst and one landing slot. The two streams share the read slots and the
landing RAM, and the unit needs index word k and record k together, so four
rules keep both streams moving:

1. Each stream has its own three-beat client buffer in the DMA, filled from
   the landing RAM only with room for the beat in flight, and its own valid
   on the unit's side. The unit pulls beats by stream and never waits behind
   a beat of the other stream.
2. An index job is requested only when the unit's index buffer has room
   reserved for all of its beats.
3. A record job for positions k and up is requested only after the index job
   that covers k has been accepted.
4. The record client holds at most 14 of the 16 read slots, which leaves one
   for the index stream and one for descriptor prefetch, which has one job
   outstanding at a time.

Index beats therefore always leave their slots, and the oldest record beat
always finds its index word in the buffer or on its way, so neither stream
can block the other. The list read-ahead of a following RUN_PAIRS could take
every free slot and would then wait for the import that its run waits for, so
the engine holds its list cursor while an import runs, as it does during
loads.

A beat of either import stream whose burst returned SLVERR or DECERR is still
delivered. ``hidx_err`` or ``hrec_err`` is set on that beat and on every later
beat of the same burst, and the DMA raises no ``dma_err_valid`` for these
clients. The unit then reports the error at the position of the first failing
record.

12.3 Import unit
----------------

The index buffer holds 32 beats: a 32 x 512 1R1W RAM with the read response
of each beat in a flop beside it, and a two-entry flop stage that takes the
RAM's read data ahead of the word stage. The 32 beats count the beats in
both. Space is taken when an index job is issued and given back when the word
stage takes the last word of a beat. Record beats go into a two-entry buffer
that keeps, for each of the two records, the low 48 bits of each component and
the overflow bits, and the read response.

The word stage takes one index word per position and registers its atom
index, the LIST_FORMAT check (bits 15:14 not zero), the INDEX check against
the ``ATOM_COUNT`` sampled at the start, the beat's read response and whether
the position is the last. The join stage fires when the next word and its
record are both present and the add register is free. A position that passes
loads the add register (atom, three forces, overflow bits in the contribution
layout) and is presented on ``add_valid`` until ``add_ready``. The first
position that fails raises ``err_valid`` with its cause (AXI_READ when either
beat carries an error, then LIST_FORMAT, then INDEX), presents no add and
leaves the unit stopped until ``drain``. A position waits for both of its
beats before it is judged, so the failing position and its cause do not depend
on which stream lands first. ``done`` pulses when the add of the last position
has been accepted, and ``idle`` is high when no job runs.

The unit takes one position per cycle while its word and record have landed
and ``add_ready`` is high. The 32-beat index buffer holds 1,024 positions,
which covers the memory latency at that rate.

12.4 Import adds
----------------

The scatter unit takes an import add into one hold register, which is one more
requester of every bank's i-total arbiter beside the pipelines' held i totals.
``imp_ready`` depends only on that register and the grant, so an add that meets
no other requester is taken every cycle. An import update carries its three
overflow bits like an i total. The add stage ORs them with the flags of the
base word, which is the forwarded sum when the row is still in flight, so a
clean record combined behind a flagged one keeps the flag. An import update
takes no credit and returns none: ``credit_return`` pulses for pipeline i
totals only.

Import adds take the bank port ahead of queued j contributions and hold no
credit, so the bank queue bound of section 9 holds only while no pair is in
flight. The engine guarantees it: an import is taken from global idle, and
while it runs no run is in flight, no run start is requested and no list read
is requested. The import completes only when ``imp_done`` has been seen and
``scatter_idle`` is high, so a following RUN_PAIRS starts after the last add
has been written. The property is proved on the engine, asserted in its
checker and in the scatter unit's checker (no j contribution, i total or held
i total while ``imp_valid`` is high), and assumed by the scatter unit's
queue proof.

12.5 Errors, abort and reset
----------------------------

``imp_err_valid`` is an error of the descriptor being executed, handled like
a write error of a store: the engine drains at once and reports the cause with
the IMPORT_FORCES descriptor's address. The drain also waits for ``imp_idle``,
and the import unit, the DMA and the scatter unit drop their import state on
``drain``. An abort in mid-import drains the same way and then clears the
accumulators with the sweep. ``imp_start`` is never raised while ``drain`` is
high. Reset clears every control flop of the import unit.
