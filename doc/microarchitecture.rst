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
as one more source of accumulator updates (section 12). BUILD_LIST runs the
list builder alone, which reads a cell table, filters the candidate pairs of
every home atom through its own read port of the atom store and writes the
half neighbor list to memory through the DMA (section 13). SPREAD_CHARGES
runs the spread unit beside the other work. It reads atom records in the bank
cycles that the gather scheduler leaves free, computes each atom's grid
contributions and sends them on ``m_axis_grid`` (section 14).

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
   list builder                 ``vmd_list_builder``                                             walker, filter lanes, packer, write jobs
   spread unit                  ``vmd_spread``                                                   jobs, reader, spline datapath, grid stream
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
   ``vmd_desc_engine_jobs``    jobs, load-valid flags, built list, ``ATOM_COUNT``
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
pulses ``reduce_clear`` when ``clear`` is set. ``reduce_clear`` also zeroes the
pipelines' energy and virial partials, so it is raised only at the end of a
STORE_FORCES with ``clear`` and after an abort. A STORE_GROUPS shares the
store job and leaves the store's ``clear`` and trailer flags as the last
STORE_FORCES set them, so the end of a group job is kept out of the
``reduce_clear`` condition by the group job flag.

STORE_GROUPS is taken at global idle like STORE_FORCES. The scheduler's idle
follows its last issue by more than ``PIPE_LAT`` cycles, so the engine waits
a further ``max(PIPE_LAT, GROUP_LAT) - PIPE_LAT`` cycles, which is zero today,
before every earlier pair is in the group sums. It then pulses
``groups_start`` with ``groups_clear`` to the reduction unit, in the same
cycle as a store job of three beats at ``address`` to the DMA, and completes
once ``store_done`` has arrived and ``groups_busy`` is low. A write error names
the STORE_GROUPS as for any job.

3.4 Drain
---------

On an error or abort the engine raises ``drain``. The DMA drops queued jobs and
discards read data of reads already issued, completes write bursts already
addressed with strobes low and keeps counting responses. The streamer drops
its input and empties its FIFOs. The scheduler empties its windows and closes
every open list with a list-end bubble. The engine lowers ``drain`` when
``dma_idle``, ``stream_idle``, ``sched_idle`` and ``scatter_idle`` are all high
and ``groups_busy`` is low. A group read-out always reads every sum, and the
DMA takes and drops its beats while ``drain`` is high. An abort then runs the
clear sweep (``sweep_start``, wait for ``sweep_busy`` low) and pulses
``reduce_clear`` and ``groups_abort``. The same sweep runs after reset.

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

   ====  =============  ===========================  =================================================
   Code  Client         Request                      Delivery
   ====  =============  ===========================  =================================================
   0     descriptors    ``dfetch_req_*``, beats      ``desc_valid/ready/data``, whole beats
   1     list           ``list_req_*``, beats, tag   ``list_valid/ready/data``, whole beats
   2     atoms          ``aload_req_*``, atom count  ``atom_wr_*`` to the atom store, ``aload_done``
   3     table          ``tload_req_*``, slot        ``table_wr_*`` broadcast, ``tload_done``
   4     types          ``yload_req_*``, ntypes      ``type_wr_*`` broadcast, ``yload_done``
   5     store          ``store_req_*``, beats       ``sdata_*`` from the scatter unit, ``store_done``
   5     builder write  ``bwr_req_*``, beats         ``bwr_data_*`` from the list builder
   5     import index   ``hidx_req_*``, beats        ``hidx_valid/ready/data/err``, whole beats
   6     records        ``hrec_req_*``, beats        ``hrec_valid/ready/data/err``, whole beats
   7     builder read   ``brd_req_*``, beats         ``brd_valid/ready/data/err``, whole beats
   ====  =============  ===========================  =================================================

Code 5 names every write in ``dma_err_client``, of the store and of the list
builder alike, and the index stream inside the read path. The two never meet,
because the import streams and the builder's read stream report no errors on
``dma_err_*``.

Beats of one client are delivered in request order. Jobs are split into reads
of up to 16 beats that end on 1 KB boundaries. A read takes one of 16 landing
slots of 16 beats in a 256 x 512 1R1W landing RAM, and ARID is the slot number.
The landing RAM is read at one beat per cycle. List reads may use every free
slot. Descriptor, table, type, atom and import index reads are limited to four
slots each, import record reads to 14 (section 12.2) and builder reads to 15,
which leaves one for descriptor prefetch.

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

The list builder reads the banks through a port of its own. Bank b is read
for the builder when ``bld_rd_valid[b]`` is high, at ``bld_rd_row[b]``, and its
raw position fields appear on ``bank_pos`` in the next cycle, without the
crossbar. Builder reads never meet a gather or a load write, because a build
runs alone, and the checker asserts it. Should they meet, the write wins and
then the builder.

The spread unit reads the banks through a third port (``spr_rd_valid``,
``spr_rd_row``) and takes the whole records of every bank from ``bank_rec`` in
the next cycle. The unit raises ``spr_rd_valid[b]`` only in a cycle in which
``gather_valid[b]`` is low, so its reads never meet a gather. In the bank's
address select the spread comes last, after the write, the builder and the
gather.

8. Force pipeline
=================

8.1 Input
---------

A pipeline takes ``issue_valid``, ``issue_meta`` and ``atom_rec`` in the same
cycle. An i entry loads the i register selected by the list tag with the
record's position, type, charge and group and the atom index, and produces no
contribution. A j entry takes the position, type, charge, group and index of
the i register of its list tag into the first stage and carries them with it. The i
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
   33 to 35  group sums, low slices exact at stage 34 and high at stage 35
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

8.4 Group sums
--------------

Stage 1 forms the group pair index from the groups of the i register and of
the record. It travels down the pipeline with the pair's ``groups`` enable,
which is the run set's ``groups`` bit for a pair and zero for an i entry or a
bubble, and is decoded to one bit per group pair into a register of stage 33.
In that stage the lane sum's first energy registers hold the low halves of
the dispersion plus repulsion sum (modulo 2^64) and of the electrostatic lane
energy, and in stage 34 their high halves. The group path thus branches off
the lane sum and never delays the potential energy, the force or the
contributions.

``vmd_pipe_groups`` holds the twenty sums in flops, each as a low and a high
32-bit slice. Each energy has one adder per slice, shared by its ten sums, and
each of the four slice loops selects its operand from the ten sums with its
own one-hot decode. The low slice adds in the pair's cycle and registers its
carry, and the high slice of the same sum adds the high half and the carry one
cycle later, as in ``vmd_pipe_acc64``. Every loop thus holds one ten-way
selection and one 32-bit add. Two consecutive pairs of one group pair need no
forwarding, because each slice reads its own result of the cycle before. A
pair's energies are exact in the sums ``GROUP_LAT`` (35) cycles after its
input, nine cycles before its j contribution leaves the pipeline.

A clear zeroes what a sum held at the end of the cycle (``group_rd_clear`` the
sum named by ``group_sel``, ``group_clear`` all of them). An addend or a carry
that reaches the sum in the same cycle still lands on the cleared sum, so no
energy is lost, although the engine never lets the two meet. ``group_value``
registers the held value of ``group_sel`` before any clear of that cycle.
Reset zeroes every sum, carry and pending decode.

The sums, the high slices' decode, the carries and the read register take
1,356 flops, and the group bits of the i registers, the index and enable
carried from stage 1 and the stage 33 decode about 170 more. Synthesis of the
pipeline alone counted 1,529 more registers than without the group sums.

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

``groups_start`` reads the twenty group sums, sum s from every pipeline in
turn before sum s + 1. Each cycle ``group_sel`` names the sum, and with
``groups_clear`` one bit of ``group_rd_clear`` zeroes it in the pipeline being
read. The value returns one cycle later, is registered, and is added into one
running total, the low slice in one stage and the high slice with the carry
in the next. The finished sum goes to its slot of the beat being assembled,
and the last sum of a beat moves the beat to the output register, which
drives ``gdata_valid`` until ``gdata_ready`` takes it. The sums follow each
other without a gap. The last sum of a beat is read only when the output
register is free or being taken, so backpressure stalls the read-out at that
point and no beat is ever overwritten. ``groups_abort`` ends a read-out, drops
its beat and pulses ``group_clear``, which zeroes every group sum of every
pipeline. The following table gives the read-out's timing with
``gdata_ready`` high, counted from the cycle of ``groups_start``.

.. table:: Group read-out timing

   ====================================  ======================
   Event                                 Cycle
   ====================================  ======================
   first ``group_sel``                   2
   last ``group_sel``                    20 x NUM_PIPES + 1
   last beat taken                       20 x NUM_PIPES + 5
   ``groups_busy`` low                   20 x NUM_PIPES + 6
   ====================================  ======================

The top level drives the DMA's store data port from the scatter unit or from
the group beats, never both at once, with every strobe high for a group beat.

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
   import index buffer  32 x 512     1R1W     8 ``fakeregfile_64x64``, half used           1          8
   cell RAM             256 x 512    1R1W     16 ``fakeregfile_128x64``, 2 deep, 8 wide    1          16
   range tables         128 x 29     1R1W     none, in flops                               1          0
   list buffer          256 x 16     none     none, in flops                               2          0
   list output buffer   16 x 512     1R1W     8 ``fakeregfile_64x64``, a quarter used      1          8
   ===================  ===========  =======  ===========================================  =========  ======

The cell RAM holds the 4,096 cell entries of 32 bits as 16 entries per row,
one landed beat each, and is read one row per cycle. The list builder's
memories are the same in both builds, except that a list buffer has 32
columns of 8 words in the large build and 8 columns of 32 words in the small.
The list buffers are flop arrays inside the packer, not RAM wrapper instances
(section 13.5).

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
   list builder      cell RAM          entry register of the loader or the exclusion jobs
   list builder      range tables      range item FIFO
   list builder      atom bank         difference registers of every lane, next-i register
   list builder      output buffer     two-entry stage ahead of the write port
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

13. List builder
================

BUILD_LIST is executed by ``vmd_list_builder`` while no other descriptor runs.
The walker reads the cell table and the exclusion rows through the DMA, forms
the candidate ranges of each i atom in the order of interface section 8.5 and
reads up to ``NUM_BANKS`` candidates per cycle from the atom store. The filter
lanes test each candidate against its i atom with the arithmetic of interface
section 7.7, and the packer turns the passed lanes into lists and writes them
through the DMA. The sub-modules are given in the following table.

.. table:: List builder sub-modules

   ===========================  ============================================================
   Module                       Contents
   ===========================  ============================================================
   ``vmd_list_builder``         walker, filter and packer, count of chunks in the filter
   ``vmd_list_builder_walk``    job sampling, grid setup, read jobs, landed beats
   ``vmd_list_builder_cells``   cell RAM, table checks, exclusion entries, range tables
   ``vmd_list_builder_chunks``  range items, chunk plan, credits, atom store reads
   ``vmd_list_builder_filter``  box setup, i position, lanes, valid and tag delay
   ``vmd_list_builder_lane``    distance test of one lane
   ``vmd_list_builder_pack``    chunk and row queues, classes, compaction, list buffers
   ``vmd_list_builder_excl``    exclusion row checks and class match
   ``vmd_list_builder_out``     beat assembly, output buffer, write jobs
   ===========================  ============================================================

13.1 Chunks, credits and rows
-----------------------------

The walker issues at most one chunk per cycle. A chunk holds up to
``NUM_BANKS`` candidates of one i atom, and candidate atom a always sits in
lane ``a mod NUM_BANKS``, so lane b is fed by bank b and the builder needs no
record crossbar. The bank reads (``bld_rd_valid``, ``bld_rd_row``) go out one
cycle before the chunk (``ck_*``), so the chunk meets the records on
``bank_pos``. The filter passes every chunk on after exactly ``FILT_LAT``
cycles and never stalls, and the packer takes it into its chunk queue. The
chunk tag (``ck_tag``, ``LB_TAG_W`` bits) travels unchanged with it. Its fields
are given in the following table.

.. table:: Chunk tag

   =======  ======================  ==============================================
   Field    Position                Meaning
   =======  ======================  ==============================================
   i        ``LB_TAG_I_LSB``        i atom, zero in the end chunk
   first    ``LB_TAG_FIRST_BIT``    first candidate chunk of the i atom
   last     ``LB_TAG_LAST_BIT``     last chunk of the i atom
   end      ``LB_TAG_END_BIT``      end of the walk, no candidates
   a_start  ``LB_TAG_A_START_LSB``  first atom of range A
   a_len    ``LB_TAG_A_LEN_LSB``    candidates of range A, 0 to ``NUM_BANKS``
   b_start  ``LB_TAG_B_START_LSB``  first atom of range B
   b_len    ``LB_TAG_B_LEN_LSB``    candidates of range B, 0 when A fills the chunk
   =======  ======================  ==============================================

The candidates of a chunk are range A and then range B, each in increasing
atom order. A chunk may also carry the record read of the next i atom
(``ck_ipos_load``, ``ck_ipos_bank``) in a bank that none of its candidates
uses. A chunk with that read and no lanes is a record read of its own cycle.
``ck_i_first`` repeats the first bit for the filter. Every i atom has a chunk
with the first bit and one with the last bit, which may be the same chunk and
may hold no candidate, so the packer sees every i atom.

The walker holds ``LB_CREDITS`` credits. Every chunk it issues takes one, the
end chunk and the record reads of their own cycle included, and the packer
returns one on ``credit_return`` as it pops a chunk from its queue. The queue
holds ``LB_CREDITS`` chunks, so the filter output, which has no backpressure,
never meets a full queue. The credits are all back after the end chunk has
been popped, and a drain sets them back to ``LB_CREDITS``.

With ``excl`` set, the walker passes the exclusion row beats to the packer on
``row_*``, one beat per i atom in walk order, with the beat's read error on
``row_err``. It issues the first chunk of i atom k only after row k has been
accepted, counted by a row credit, and the packer takes the row from its
two-beat row queue together with that chunk. A cell table failure reaches the
packer on ``walk_err_valid`` before any chunk is issued.

13.2 Cell table and range tables
--------------------------------

At ``start`` the walker samples the job, the build registers and
``ATOM_COUNT``, and forms ``nx ny``, the cell count and the index of the first
home cell in three setup cycles, with at most one product on a path in each.
It then asks for the cell table as one read job of ``ceil(nx ny nz / 16)``
beats. Each landed beat is written into one row of the cell RAM, 16 entries
wide, and checked in the next cycle. A beat with a read error fails with
AXI_READ, and otherwise a beat fails with INDEX when one of its entries inside
the grid has ``first + count > ATOM_COUNT`` in 17 bits. The first failing beat
raises ``walk_err_valid``. The walker then takes and drops the beats of every
job already accepted and goes idle.

With ``excl`` set, the home cells are visited in walk order as soon as the beat
that holds their entry has passed its check, through the cell RAM read port in
cycles that the loader leaves free. Each non-empty home cell gives one read
job of ``count`` beats at ``excl + 64 first``. The low half of that address is
added in one cycle and its carry goes into the upper half in the next. The
first row jobs therefore go out while the table still lands, and one job is
offered at a time. Row beats land behind the table beats and are passed to the
packer only once the whole table has passed its checks.

Once the table has passed, the loader builds the range table of each home cell
that holds atoms. It sends one cell slot per cycle: the own cell alone first,
then, if it holds atoms, the cells dx = 1 to R of row 0 and the other rows in
the order of interface section 8.5, with a marker slot after every row. For
R = 2 a cell takes 76 slots. Each slot goes through four registered stages:

1. Wrap. A periodic axis adds or subtracts its cell count once, which is
   enough because it has at least 2R + 1 cells, and a cell beyond an open axis
   is marked absent.
2. The products ``y nx`` and ``z nx ny``.
3. The cell index and the cell RAM read.
4. The entry (first atom and count).

A merge stage then joins a non-empty cell to the open range when its first
atom equals the range's end, and writes a range (first atom and length) at
every break and every marker, so one range is written per cycle. Range 0 is
the own cell with the cells of row 0 that join it. A home cell without atoms
is skipped. The range RAM holds two tables of 64 ranges, and a cell has at
most 3 + 12 x 5 = 63. Beside each table are registers with the own cell's
first atom and count and the table's length. The loader fills one table while
the walk reads the other, and a table is released when the last i atom of its
cell has read it.

13.3 Chunk issue
----------------

The feeder reads the whole range table of the cell once for every i atom, one
range per cycle, into a four-entry range item FIFO. Range 0 becomes the own
range, from atom i + 1 to the end of range 0. It is dropped when it is empty,
unless it is the atom's only range, so every i atom sends at least one item.
When the loader has finished the last home cell and no table waits, the feeder
sends the end item.

The current range and the next range are held in registers that refill from
the item FIFO in order. In each cycle with a credit the walker plans one chunk
from them:

1. Range A takes the next ``min(NUM_BANKS, left)`` candidates of the current
   range.
2. The lanes that A leaves idle are the banks from the bank after A's last
   atom on. When the current range is not the atom's last, the next range
   starts in one of these banks at an offset o from A's end, and range B
   takes up to ``NUM_BANKS - a_len - o`` candidates of the next range from its
   start. When B takes the whole next range, the next range is consumed with
   the chunk.

A chunk thus carries one range and, where their banks are free, the first
candidates of the next range of the same i atom. A lane reads row
``a div NUM_BANKS`` of its bank for candidate a, and an atom in a bank below
the bank of its range's start lies one row further on. The lanes are gated by
the issue, so the unreset range registers never reach the bank enables.

The first chunk of an i atom waits until the atom's record has been read and,
with ``excl`` set, until its row has reached the packer. The record read rides
on the last chunk of the atom before when the next atom's first range is
already at hand and the record's bank carries no candidate of that chunk.
Otherwise it takes a cycle of its own, a chunk with no lanes. A bank that
carries no candidate is always addressed with the record's row, so the ride
decision only sets its enable. After the last i atom, or after the table for
an empty home window, the walker issues the end chunk and goes idle.

The plan is formed in one cycle from the current and next range registers,
the item FIFO head and the credit count. The issue registers drive
``bld_rd_valid`` and ``bld_rd_row``, and the chunk registers drive ``ck_*`` one
cycle later. A drain clears both stages and withdraws the bank reads in the
same cycle. The atom store read port is described in section 7.

13.4 Filter
-----------

The filter samples the six box registers and ``LIST_CUTOFF2`` at ``start``.
The setup registers then run freely from the samples, so each holds its final
value ``SETUP_LAT`` (5) cycles after ``start`` until the next one. The bound
checker asserts that no chunk enters earlier, and the first chunk of a build
always follows the cell table read. The setup stages are given in the following
table.

.. table:: Filter setup stages

   =====  =====================================================================
   Stage  Work
   =====  =====================================================================
   1      samples of the registers
   2      magnitudes (2^31 for an off-diagonal of -2^31) and signs
   3      OR of the magnitudes, shared shift ``sh``, leading zeros of the cutoff
   4      normalized 16-bit values, exponent ``2 sh - 8``, saturated left shift
          of the cutoff, cutoff plus the rounding term for a right shift
   5      threshold, and each lane's own copy of the normalized values and signs
   =====  =====================================================================

The left shift saturates to 2^32 - 1 when the cutoff's leading one would pass
bit 31. For ``sh`` below 4 the threshold is shifted right, and the term
``2^(8 - 2 sh) - 1`` added in stage 4 rounds it up.

A chunk with ``in_ipos_load`` loads the bank output of lane ``in_ipos_bank``
into the next-i register. The first chunk of the next atom moves it into the
current-i register and uses it, while the loading chunk still uses the old
position. The lanes' i position is selected by ``in_i_first`` alone, which
keeps the valid gating off the path into the subtractors, and an idle cycle is
masked at the output.

Each lane has a fixed latency of ``FILT_LAT`` (9) cycles and no reset, and the
valid bit, lane mask and tag are delayed beside the lanes. ``out_pass`` is the
lane mask ANDed with the lane results. The lane stages are given in the
following table.

.. table:: Filter lane stages

   =====  =====================================================================
   Stage  Work
   =====  =====================================================================
   1      modular differences both ways, 16-bit magnitude and sign per axis
   2      six product terms, each one 16x16 partial product shifted by 3
   3      x0, y0 and z0 from one's complement terms, two carry-save rows, one add
   4      compares with the half box along b, y and x shifted both ways
   5      selection along b, compares with the half box along a, x shifted
   6      selection along a, distances from x2, y1 and z0 saturated to 16 bits
   7      three squares, each one 16x16 partial product shifted by 2
   8      r2 from one carry-save row and one add
   9      compare with the threshold
   =====  =====================================================================

A lane thus holds nine 16x16 partial products, six in stage 2 and three in
stage 7, and no stage has more than one partial product or one 32-bit add on
a path. The negate bits of the one's complement terms fill the free low bits
of the two carry rows in stage 3. The compares of stages 4 and 5 test the
signs of ``Hb - y0`` and ``y0 + Hb``, and of ``Ha - x1`` and ``x1 + Ha``, so
a component exactly at the half box is not shifted. The x values along b add
and subtract the magnitude of ``bx``, and its sign picks one.

13.5 Packer
-----------

The chunk queue holds ``LB_CREDITS`` entries of pass mask and tag, and the row
queue two row beats with their read error flags. A chunk is popped when the
first stage advances and, if it is the first chunk of an i atom with ``excl``
set, its row is at the head of the row queue. The pop returns the chunk's
credit. The packer stages are given in the following table.

.. table:: Packer stages

   =====  =====================================================================
   Stage  Work
   =====  =====================================================================
   1      chunk and row registers, slot p holding candidate p of A and then B
          with the pass bit of its lane, row checks, a compare of every slot
          with every row word
   2      class of each slot from the lowest matching word of class 1 or 2,
          count of failed slots up to each slot by doubling spans
   3      compaction in ``log2(NUM_BANKS)`` levels, low shift bit first
   4      append to the open list, close, capacity and counts
   =====  =====================================================================

The row checks rank a read error first, then a word of class 3, then a
partner at or past ``ATOM_COUNT`` in a word of class 1 or 2, and only the first
chunk of an i atom carries its row's cause on. Each compaction level moves a
passed slot down by one bit of its shift. The shifts never decrease along the
candidate order, so the order is kept and no two slots meet.

Each of the two list buffers holds one list in ``NUM_BANKS`` columns of ``256
/ NUM_BANKS`` rows of 16-bit words in flops, with the header word (class 3 and
the i atom) and the count word in registers. Word w of a list sits in column
``w mod NUM_BANKS``. Columns 0 and 1 start one row down, because words 0 and 1
are the registers. Stage 4 writes all entries of a chunk in one cycle, rotated
to the fill position, each column at most once. A list closes when it reaches
256 entries or at the last chunk of its i atom, and a list without entries
never closes. When a chunk takes the list past 256 entries, the first 256
close it and the rest, at most ``NUM_BANKS - 1``, start the next list of the
same i atom in row 0 of the other buffer. Stage 4 holds every stage while the
buffers that a chunk's entries need are still closed.

A closing list is checked against the capacity. The words of the lists before
it, its two header words and its entries must not pass ``count``. The capacity
left is held as a 10-bit low part, which takes the list's words, and a high
part that only steps on a borrow, so that the compare and the update fit in
the cycle behind the list length add. The pair count is held the same way. A
list that does not fit is never marked closed and stops the build with
LIST_FULL.

Closed lists are copied out in the order they closed, one buffer row of up to
``NUM_BANKS`` words per cycle, into a copy register for the beat side. Row 0
takes the header and count words into its first two places. A buffer is free
again when its last row has been loaded into the copy register.

13.6 Output buffer and write jobs
---------------------------------

The beat side places the words of each copy at the fill position of a gather
register, and a full beat is written into the 16-beat output buffer. The
copy waits while the buffer is full. The lanes of a copy at or past its count
hold whatever the list buffers last held there, unknown after power-up, so
they enter the gather register as zero and every word of a beat is defined,
also where the flush sends it with its strobes low. At the end of a build the flush writes
the partial last beat and marks it, so that it goes out with the strobes of
its words only.

Write jobs are offered one at a time. A job covers every beat written and not
yet in a job, at most 16, and continues at the end of the job before it,
starting from the list address. The low half of the address is added at the
accept and its carry goes into the upper half in the next cycle, in which no
job is offered. The beats of accepted jobs are read ahead into a two-entry
stage in front of ``bwr_data_*``. During a drain the stage keeps going,
because the DMA needs every beat of a job it has taken, and the beats not yet
in a job are dropped.

The DMA takes the store's and the builder's write jobs on one write path, and
the write data from the owner of the job accepted last. The owner changes only
on an idle write path, and the two clients never have jobs at the same time.
A builder job that follows a builder job is accepted while the open job still
has beats to address and is joined to it, since the list is written back to
back, so its bursts overlap the responses of the bursts before it. A short
tail of a joined job is held while four or more bursts are outstanding,
because a packer that hands over one beat at a time would otherwise hold every
burst slot for a whole write latency with one beat each. Write errors of the
builder's bursts are reported on ``dma_err_*`` as writes.

13.7 Stops and drain
--------------------

The packer runs until its stage 4 takes the end chunk, a chunk whose row
failed, or a list that does not fit, or until the walker reports a cell table
failure. It then takes no more chunks, so the walker soon stops for lack of
credits. The packer copies the lists closed before the stop, flushes the last
partial beat, waits until every job has been offered and sent, and then waits
for ``wr_idle``. Only then does it pulse ``done`` (end chunk) or ``err_valid``
with the cause, so every write response of the build has arrived by then.

The engine takes ``lb_err_valid`` as an error of the executing descriptor and
drains at once. A write error response of a builder burst reaches the engine
on ``dma_err_*`` as AXI_WRITE of the same descriptor and also drains at once,
and the lists after it may be left unwritten. The builder reports its outcome
only after ``wr_idle``, so a write error never arrives later than that
outcome, and the error map takes the write error when both arrive in one
cycle.

On ``drain`` the walker and its chunk stages clear at once and the credits are
reset. The filter has no drain, so the wrapper counts the chunks inside it and
keeps ``idle`` low until they have left. The packer drops the chunks and rows
it receives and empties its queues, stages and list buffers, and the beat side
sends the rest of the accepted jobs' beats. ``idle`` is high when the walker
and packer are idle and no chunk is in the filter, and the engine's drain also
waits for it.

13.8 Engine and registers
-------------------------

The fetch unit decodes BUILD_LIST with the checks of interface section 5.4.
BUILD_LIST waits at the queue head for global idle, which includes the
builder's ``idle``, and its grid is then checked in three registered stages.
The first checks each axis and the reach and forms ``nx ny``, the second
multiplies by ``nz``, and the third compares the cell count with 4,096. The
descriptor is then refused with RANGE, or else with NOT_LOADED, or taken.
Taking it clears the built list and pulses ``lb_start`` with the list address,
capacity, cell and exclusion addresses and ``excl``, unless a drain starts in
that cycle.

After ``lb_done`` the jobs unit keeps the list address and the two counts,
forms the list length ``2 nlists + npairs`` in words and then in beats, and
sets the built list three cycles after ``lb_done``, when the job completes, so
a RUN_PAIRS of the built list never reads half-updated values. A drain or a
builder write error that comes before the built list is set stops these steps
for good, and the build then leaves no built list. The packer's ``done``
follows ``wr_idle`` by one cycle and the DMA reports a write error through two
registers, so an error on the last list beat can arrive in the cycle of
``lb_done`` itself. A RUN_PAIRS with ``built`` takes its two counts from the built list
at its start, and the list cursor reads the kept address with the kept beat
count. Without a built list it fails with NOT_LOADED at the head and reads
nothing. The list cursor holds while a build runs, because a later run may
read the list being written.

An error that does not stop the engine at once waits for a run start in
progress to finish. When such an error wins while the head run is being
started, the sequencer records it and enters the error wait only after the
start handshake. The hold covers every such error and not only the starting
run's own list read error, because an error that moved the sequencer into the
error wait during a start would leave ``run_valid`` high outside the start
state, and the streamer could then take a run that the engine never counted.

``vmd_regs`` holds the build registers of interface section 4.4 and drives
them as full 32-bit values with their reserved bits zero. ``LIST_NLISTS``,
``LIST_NPAIRS`` and ``LOADED`` bit 2 come from the engine's built list.

14. Spread unit
===============

SPREAD_CHARGES is executed by ``vmd_spread``. The engine checks the descriptor
and hands over its ``first``, ``count`` and sampled ``SPREAD_GRID`` as one job.
The reader fetches the atom records in order from the atom store, the
sequencer turns each record into four beats, one per x plane, and the datapath
computes the sixteen values of every beat with the arithmetic of interface
section 7.8. The output buffer presents the beats on ``m_axis_grid``. The
sub-modules are given in the following table.

.. table:: Spread unit sub-modules

   ========================  ====================================================================
   Module                    Contents
   ========================  ====================================================================
   ``vmd_spread``            two job slots, beat sequencer, ``done`` and ``idle``
   ``vmd_spread_read``       window of eight atoms, bank requests, reorder slots
   ``vmd_spread_calc``       input register, weight unit feed, held weight sets, product, delays
   ``vmd_spread_weights``    u = K f, T and A, cubes, the four weights, R, the four grid points
   ``vmd_spread_prod``       the three product levels of one plane, sign select
   ``vmd_spread_remainder``  a whole minus three parts, used by weights and products
   ``vmd_spread_out``        two-entry output buffer, stream rules, closing beat
   ========================  ====================================================================

14.1 Jobs
---------

The unit holds two job slots, written alternately at the hand-over and
released alternately when the ``tlast`` beat of a job is transferred. A job is
held from the cycle after its hand-over until its release. ``job_ready`` is
registered and low while both slots are held, and also from an abort until
its closing beat has gone, so no beat of a later job can pass the closing
beat. The reader walks the slot at its read pointer and moves to the other
slot after the job's last atom, so the atoms of a queued job follow those of
the job before it without a gap, except for three cycles where the two jobs
meet on one window slot. ``done`` pulses one cycle after the ``tlast`` beat of
a job is transferred and never for a closing beat. ``idle`` is high when no
slot is held, the reader and the datapath are empty and no beat or closing
beat is owed.

14.2 Reader
-----------

The window holds up to ``SPREAD_WINDOW`` (8) atoms, and atom a always takes
slot ``a mod 8``, so the atoms of the window lie in eight distinct banks in
both builds, also across the end of a job. One atom enters the window per
cycle while its slot is free. Entering sets a registered request for its bank
(``a mod NUM_BANKS``) at its row, and the request reads the bank in the first
cycle in which the scheduler's registered grant for that bank is low
(``rd_valid[b] = request[b] && !gather_valid[b]``). That AND is the only logic
between the grant and the bank, and nothing is added to the allocator. The
record arrives on ``bank_rec`` in the next cycle and is kept in its slot, and
the slots are delivered in atom order through a link from each slot to the
slot of the next atom. An atom in a bank that the run reads in every cycle
waits for a free cycle of that bank while up to seven later atoms are read,
and the window then stops until it is delivered.

14.3 Datapath
-------------

Every beat carries its atom's position and charge, its plane, its job's grid
and a last flag into ``vmd_spread_calc``, whose registers all move on
``advance`` and hold otherwise. The four planes of an atom enter in order, and
the datapath forms the atom's weights once. Plane 0 loads the atom's fields
into the input register, and one weight unit takes the x axis in that cycle
and the y and z axes in the next two advancing cycles, so the unit is busy in
three of every four cycles while beats flow. Planes 1 to 3 must carry the
fields of plane 0, which the sequencer ensures and the datapath checker
asserts. The datapath has a latency of 15 advancing cycles: one input
register, seven weight stages and seven product stages. No stage holds more
than one 16 x 16 partial product or one 32-bit add. The following table gives
the stages, with a beat's position counted from 1 in the input register.

.. table:: Spread datapath stages

   =======  ==============================================================
   Stages   Work
   =======  ==============================================================
   1        input register, charge magnitude and sign
   2 to 8   for one axis, in order: K x f in two partial products, their
            sum with g, T and A, the squares and the starts of the four
            points, the cube partial products and the wrapped points, the
            cubes, the explicit weights by a multiply with the reciprocal of
            6, the remainder weight
   9 to 15  in order: cx, the partial products along y, their sums, the
            remainder along y, the partial products along z, their sums, the
            remainder along z with both signs of every value and the sign
            select
   =======  ==============================================================

The products read the weights from sets that hold one atom's weights and
points. A set is loaded as plane 0 passes one position and read by the four
planes at the next, so the following atom's plane 0 can replace it only in
the cycle in which the last plane reads it, also when that atom follows at
once. The x axis needs all four weights, which the unit gives after seven
stages. The y and z axes need only the three explicit weights and R, which
the unit gives after six, so the y pass, one cycle behind x, is ready as
plane 0 reaches the products and the latency stays at 15. The following table
gives the sets.

.. table:: Weight sets of an atom

   =============  ====================================  ===========  ====================  ===========
   Set            Contents                              Loaded at    From                  Read at
   =============  ====================================  ===========  ====================  ===========
   x              ``Wx(1)`` to ``Wx(3)``, ``px(1)`` to  position 8   unit, seven stages    position 8
                  ``px(3)``
   y              explicit weights, ``Ry``, ``py(0)``   position 8   unit, six stages      position 9
   z, first copy  explicit weights, ``Rz``, ``pz(0)``   position 9   unit, six stages      position 11
   z              the first copy                        position 11  first copy            position 12
   =============  ====================================  ===========  ====================  ===========

Plane 0 takes ``Wx(0)`` and ``px(0)`` straight from the unit, because the x
set is loaded in its own cycle. A flush clears only the valid and start bits.
The sets and the unit keep stale values, which no later plane reads, because
an atom loads every set before its planes reach it.

Rounding to nearest divides by 6 without a divider. The outer weights are
``floor((x + 3) / 6)`` with ``x`` the cube shifted right by 32, formed as a
multiply by ``ceil(2^18 / 6)`` and a shift by 18, which is exact for every
``x`` below 2^17. The cube of A is 2^48 only for T = 0, which is carried as a
flag in bit 16. The middle weight adds a constant of ``floor(2^48 / 3)`` and
``2^32`` before its shift by 33. Both forms were checked against the exact
definition for every value of T.

The last stage forms every value and its negation and selects by the charge's
sign, so that the sign register, which fans out to every value, does not feed
an adder.

14.4 Output and abort
---------------------

The output buffer holds a presented beat (head) and one spare. ``advance`` is
registered and high while the spare is free, so ``tready`` never reaches the
datapath's enables in the same cycle. With ``tready`` high the buffer passes
one beat per cycle. A presented beat keeps its data, ``tuser`` and ``tlast``
until it is transferred, and the framing bits are reset.

An abort pulse clears the job slots, the reader's requests and slots, every
valid bit of the datapath and the spare, in one cycle. A read issued in that
cycle lands with no slot waiting for it. A presented beat stays until it is
transferred. The unit remembers whether a packet is open, that is, whether
the last beat transferred lacked ``tlast``, and when the presented beat has
gone and a packet is open it presents the closing beat of interface section
6.10. ``idle`` rises only after that beat has been transferred.

14.5 Engine and registers
-------------------------

The fetch unit decodes SPREAD_CHARGES with the checks of interface section
5.4. A spread at the queue head is taken by a small path beside the
sequencer, in three states, while the sequencer is idle or executes a job
other than LOAD_ATOMS or BUILD_LIST, and no error is pending. The first state
registers ``first >= ATOM_COUNT``, the room ``ATOM_COUNT - first``, the count,
the first atom and a sample of ``SPREAD_GRID``. The second registers RANGE for
a count of zero, a count above the room or a grid field outside 8 to 512, so
no ``first + count`` is formed. The third pops the descriptor while the unit
has room and presents ``spr_job_valid`` with the job in the next cycle. A
refused spread waits at the head until the sequencer is idle, and then stops
the ring with RANGE or, after it, NOT_LOADED. A spread takes about four
cycles from the queue head to the hand-over, and a second one is checked only
after the first has been handed over.

A spread take changes neither the executing index nor the run chain, so a
write error of a store still names the store, and a RUN_PAIRS after the spread
may overlap the RUN_PAIRS before it. The list cursor steps over spreads, so
the next run's list is read ahead as before. Spreads take list sequence
numbers like the other descriptors, and the cursor stops where a run still
reading its list would be 15 numbers behind, which needs more than about 13
spreads inside one run.

LOAD_ATOMS, BUILD_LIST and FENCE wait at the head until the unit is idle, no
job waits to be handed over and no ``spr_done`` arrives in that cycle. Each
``spr_done`` counts one completed descriptor for the next FENCE, and
``COMPLETED`` and the fence interrupt are updated one cycle after the FENCE is
taken. Every drain also waits for the unit to be idle, so an error is
reported only after the spreads taken before it have been sent, and the drain
signal never reaches the unit. ``spr_abort`` is the abort take, and no job is
offered in that cycle. ``STATUS.BUSY`` includes a held spread.

The fetch unit starts a ring read only when ``RING_TAIL`` differs from its
fetch index. Before release 1.4 it polled the ring in a loop of four states
while idle, so the first descriptor read followed a doorbell after three to
six cycles, depending on when the work before it had ended.

``vmd_regs`` holds ``SPREAD_GRID`` and drives it with its reserved bits zero,
and counts ``SPREAD_STALL`` from ``evt_spread_stall``, which the unit
registers from ``tvalid`` and ``tready``, through the same event and count
stages as the other counters.
