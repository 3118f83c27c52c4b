Oberlin-LSU design
==================

Oberlin-LSU replaces the store queue and the load queue of a 6-wide RV64 core.
Stores never execute out of order. They leave the ROB into an 8-stage commit
pipeline, where they read their operands, translate, and enter a 16-entry
committed-store buffer (SB) that drains in order to L1. Loads read L1 out of
order in two load pipes and record two references when they do: the SSN of
the youngest store that had drained, and the count of invalidations and
evictions seen so far. Before a load retires, the commit pipeline compares
those references against the store vulnerability window (SVW) tables. A load
that may have read stale bytes re-executes through the L1 commit port and the
SB, and a mismatch flushes the core from the load.

The plan follows NoSQ: Store-Load Communication without a Store Queue (Sha,
Martin and Roth, MICRO 2006), slides "NoSQ 1" to "NoSQ 3" and "Store
Vulnerability Window (SVW)". Ports, timing and rules are in
``interface.rst``. This page explains how the units do it.

.. code-block:: text

     rename group (6 ops)                                   ROB head (6 ops)
           |                                                      |
     +-----v------+   RN1   +-------------+            +----------v-----------+
     | SSN alloc  |-------->| bypass      |  payload   | commit pipe C1..C8   |
     | RN0        |         | rename RN2  |--> ROB     | lanes, AGU, DTLB,    |
     +------------+         | SRQ, shares |            | retire, flush        |
     | predictor  |-------->|             |            +--+-------+-------+---+
     | RN0..RN1   |<--------+------+------+ training      |C4..C7 |C7     |C7
     +------------+                | free tags            v       v       v
                                   v                 +--------+ +----+ +------+
     scheduler --> +-----------+                     | verify | |SVW | |  SB  |
                   | load pipe |--> PRF write,       | C4..C7 |-|SSBF| | 16   |
                   | LD0..LD3  |    wake-up, replay  +---+----+ |log | |entry |
                   | DLB       |                         |      |stmp| +--+---+
                   +-----+-----+                         |      +-^--+    |
                         | L1 load ports                 | commit | events| drain
                         v                               v port   |       v
                   +------------------------------------------------------------+
                   |                       L1 data cache                         |
                   +------------------------------------------------------------+

Units
-----

======================  =======================================================
Module                  Job
======================  =======================================================
``obl_ssn_alloc``       SSN_rename and SSN_commit, per-slot SSNs at RN0, eight
                        checkpoints
``obl_bypass_rename``   RN0 to RN2, the 96-entry store register queue (SRQ),
                        the RN2 decision table and register sharing counters
``obl_bypass_pred``     Two 2,048-entry 4-way tables, their training queues
                        and the reset sweep
``obl_load_pipe``       Two LD0 to LD3 pipes and the 8-entry delayed-load
                        buffer
``obl_commit_pipe``     C1 to C8: lanes, operand reads, address generation,
                        DTLB, store writes, retire and flush
``obl_verify``          C4 to C7 of the load lanes: SVW reads with forwarding,
                        the filter decision, re-execution, merge and compare
``obl_svw``             SSBF, store address log, coherence stamps, event count
``obl_store_buffer``    Coalescing at C7, in-order drain, byte-wise search
``obl_csr``             Control bits and event counters
======================  =======================================================

Rename
------

Rename takes three stages. In RN0 ``obl_ssn_alloc`` numbers the stores of the
group in slot order (SSN_rename plus the store's rank plus one) and gives every
other op the SSN of the youngest store older than it, which is what a load
records as ``SSN_at_load``. A branch op saves SSN_rename as it stands after its
own slot, so a squash restores it exactly. The SRQ entry of each store (data
tag, size, byte offset, kind and register file) is written at the end of RN0,
so an RN1 read already sees the load's own group and every older group. For
this reason the forwarding from the two previous groups that the plan
describes is not needed. The SRQ slot follows the SSN with a wrap at 96 done
by compare and subtract.

RN1 computes ``SSN_pred = SSN_at_load - distance`` and the SRQ slot for each
load with a prediction and reads the SRQ. RN2 compares ``SSN_pred`` with
SSN_commit and SSN_drained, checks sizes, offsets, kinds and the sharing count
of the store's data register, and picks the outcome by the decision table of
the specification. A load without a destination register is never
bypassed, because no mapping of it would ever release a shared reference.

Register sharing keeps three 3-bit counters per register: renamed, committed
and released. A bypass adds a renamed reference, a retire releases mappings,
and the live count is ``1 + renamed - released``. Only renamed is saved in the
eight checkpoints. A squash restores it, and a full flush sets it to
committed. After a restore, every register whose live count dropped to zero is
set in a pending-free vector, which drains into ``lsu_core_free`` through
entries whose release input was idle.

Load pipe
---------

Each load pipe is four stages. LD0 takes the issue and drives the register
read. LD1 adds base and immediate (the 64-bit add has the stage to itself),
sends the DTLB and L1 requests, and records ``ref_ssn`` and ``ref_evt``. LD2
compares the L1 line's physical page with the DTLB's and decides hit, replay
or fault, and a hit wakes the destination. LD3 selects and extends the bytes,
writes the register and completes the load to the ROB. A dependent op issues
four cycles after the load.

A squash or flush kills an op in the same cycle, so a killed op never sends a
request or a result. A delayed load whose predicted store has not drained
parks in the 8-entry delayed-load buffer with its address. The oldest ready
entry re-enters LD1 when SSN_drained reaches its ``pred_ssn``, and the issue
ready of one pipe drops for that cycle.

Commit pipeline
---------------

The commit pipeline (``obl_commit_pipe``) is where stores execute and where
every op leaves the engine. It takes up to six ops a cycle from the ROB head,
in order, and runs them down eight stages on two load lanes and two store
lanes. Ops that are neither loads nor stores ride along in their group without
a lane, so that the group retires together. A group that enters C1 in cycle 0
retires in cycle 7 unless verify holds the pipeline or a flush discards it.

The unit is split into four modules:

=======================  ======================================================
Module                   Job
=======================  ======================================================
``obl_commit_pipe``      Stage registers, stall control, DTLB ports, verify and
                         store-buffer outputs
``obl_commit_admit``     C1 admission count, lane assignment, register read tags
``obl_commit_addr``      C2 address, byte offset, byte mask and alignment check
                         of one lane
``obl_commit_retire``    C7 store gate and interrupt, C8 retire, flush selection
                         and releases
=======================  ======================================================

Normal operation
~~~~~~~~~~~~~~~~

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
C1     Admission and lane assignment, register read tags (combinational)
C2     Register values arrive. 64-bit address add, byte offset, byte mask,
       granule check, store data moved onto its granule byte lanes
C3     DTLB lookups (ports 0 and 1 for the load lanes, 2 and 3 for the store
       lanes)
C4     Translation, faults, loads and stores shown to verify
C5-C6  Stores shown to verify for forwarding and the C6 merge
C7     Verdicts of the load lanes, store-buffer and SVW write, interrupt
C8     Retire or flush, releases, store retire count, fence pulse
=====  ==========================================================================

In C1 we take the longest prefix of the presented ops that needs at most two
load lanes and two store lanes and that the store buffer can hold. The room
check is ``sb_cmt_free_count >= stores in C2..C7 + stores taken``, with no
credit for coalescing, because a store's merge target is only known at C7. The
first load of the group takes load lane 0 and the second load lane 1, and the
same goes for stores, so lane 0 is always the older one. The count only
depends on small prefix counts over the six ops, and the lane payloads and read
tags come from one-hot lane selects that do not wait for the count. Read ports
follow the lane: store lane ``s`` reads its base on port ``2s`` and its data on
``2s+1``, load lane ``l`` its base on ``4+2l`` and its own destination on
``5+2l``.

C2 has the AGU add to itself. The offset, mask and granule check come from the
low three address bits, which settle early, so the store data shift runs in
parallel with the upper half of the add. An access that leaves its granule
(for example ``lw`` at offset 6) is marked misaligned and takes no lookup.

C8 retires every op of its group up to the first op that requests a flush. If
no op requests one, the whole group retires. A retiring op with
``dest_valid`` releases its previous tag on entry ``i`` of
``cmt_ren_release_c8`` (``i`` is its position in the group), and a retiring
load with ``extract_valid`` releases its extract source on entry ``6+l`` for
load lane ``l``.

Flushes
~~~~~~~

Each op can request a flush for one of these reasons, listed in the order in
which they are taken for a single op:

==========================================  ============================  =============================
Reason                                      Cause                         ``exc_cause`` / ``exc_tval``
==========================================  ============================  =============================
``exc_valid`` from the ROB                  ``OBL_FLUSH_EXCEPTION``       the op's own cause / 0
Access leaves its granule                   ``OBL_FLUSH_EXCEPTION``       load or store misaligned / VA
DTLB miss, op not the oldest                ``OBL_FLUSH_TLB_MISS``        0 / 0
Page fault                                  ``OBL_FLUSH_EXCEPTION``       load or store page / VA
Access fault, or LR, SC, AMO                ``OBL_FLUSH_EXCEPTION``       load or store access / VA
Verdict ``mismatch``                        ``OBL_FLUSH_MISSPEC``         0 / 0
Verdict ``l1_miss``                         ``OBL_FLUSH_REEXEC``          0 / 0
==========================================  ============================  =============================

The flush is raised from the oldest requesting op of the C8 group, with
``redirect_pc`` set to that op's PC. An interrupt comes before all of them: it
is taken when ``core_lsu_irq`` is high while a group leaves C7, and the group
is then flushed from its first op with ``OBL_FLUSH_INTERRUPT`` and retires
nothing. A flush empties C1 to C7 at its edge.

A C7 store is written (``cmt_sb_write_c7``) only when no op at or before it in
C7 requests a flush, C8 does not flush in that cycle, no interrupt is taken and
verify does not hold. Because every flush reason is known by C7, a written
store always retires in the next C8 cycle, and ``cmt_all_store_retire_c8``
equals the writes of the previous non-held cycle. For example, take a group
with a load that misspeculates and a group behind it with two stores. The load
is in C7 in cycle 6 and flushes from C8 in cycle 7, when the stores are in C7.
The stores see the C8 flush and do not write, and they are written once after
the refetch.

Stalls
~~~~~~

``ver_cmt_hold`` freezes every stage. Nothing enters, retires, flushes or is
written in a held cycle, and a verdict presented while C7 is held is kept until
the group leaves C7. The register values are on the read ports only in the
first cycle of C2, and the DTLB answer only in the first cycle of C4, so both
are captured in case the stage is held.

A DTLB miss of the oldest op freezes C1 to C4 while C5 takes bubbles. The
oldest op is the first op of the C4 group when C5 to C8 are empty, which is
also what ``cmt_ver_load_c4.oldest`` reports. During the stall the lookup
ports carry the missed C4 lanes every cycle. When the answer hits, C4 moves on
and C1 to C3 wait one more cycle, so that C3 gets its own lookup before it
enters C4. While C4 is stalled, ``cmt_ver_load_c4`` and ``cmt_ver_store_c4``
show nothing, so verify sees the bubbles that enter C5.

Serializing ops and fences
~~~~~~~~~~~~~~~~~~~~~~~~~~

LR, SC, AMO and a FENCE with W or O in its predecessor set and R or I in its
successor set are serializing. Such an op enters C1 alone and only when no
serializing op is in C2 to C8, and nothing enters behind it until it has left
C8. After a serializing FENCE retires, nothing enters until ``sb_empty`` is
high, so every older store has drained before a younger load is checked.
Every FENCE with W or O in its predecessor set, FENCE.TSO included, raises
``cmt_sb_fence`` when it retires. A store written while such a fence is older
and has not yet retired (in its own C7 group or in C8) is written with
``no_merge``. FENCE.TSO is never serializing.

Reset
~~~~~

Reset empties every stage. The admission count stays 0 in reset and in the
first cycle after it, because it is gated by a flop that is set on the first
clock edge out of reset.

Results
~~~~~~~

The unit testbench (``dv/unit/commit_pipe/tb_commit_pipe.sv``) drives the ROB
head, register file, DTLB, verify and the store buffer, and checks the unit
against a model of these rules. The throughput test measured 6.00 ops per cycle
(2 loads and 2 stores per cycle) over 300 groups, with every group retiring 7
cycles after it entered.

SVW tables and load verification
--------------------------------

Every load is checked in the commit pipeline before it retires. The SVW unit
(``obl_svw``) keeps three small tables that say which granules and lines may
have changed since a load read the cache. The verify unit (``obl_verify``)
reads them in C4, re-executes the load through the L1 commit port and the
store buffer when it has to, rebuilds the bytes the load should have seen,
and tells the commit pipeline in C7 whether the load's value was right.

A cache-reading load keeps its out-of-order value when the SVW view taken at
the end of C4 shows that nothing can have changed its bytes since it read
them: ``SSBF[granule]`` is not newer than its ``ref_ssn`` and the stamp of its
line is not newer than its ``ref_evt``. Every other load re-executes, and so
does every load while ``REEXEC_ALL`` is set.

A bypassing load keeps its value only when the SSBF entry of its granule
still holds the SSN of the store it bypassed from, and that store's log
entry shows the same granule, a mask covering every byte of the load, no
split, the byte shift rename assumed, and an event count not older than the
stamp of the load's line. The last condition catches a line written by
another core after the store drained (review case S1), which the SSBF alone
would miss.

SVW tables
~~~~~~~~~~

All three tables are flip-flops, because they take two reads and up to two
writes in a cycle. Reset clears every entry and the event count to 0.

=====================  ===================  ==============  ===================
Table                  Size                 Index           Written
=====================  ===================  ==============  ===================
SSBF                   1,024 x 16-bit SSN,  PA[12:3]        C7, SSN of each
                       8 banks by PA[5:3],                  store lane
                       128 rows
Store address log      128 entries          SSN[6:0]        C7, granule, mask,
                                                            split flag and the
                                                            event count
Coherence stamps       128 x 16 bits        PA[12:6]        Accepted report,
                                                            the new event count
=====================  ===================  ==============  ===================

The C7 write is ``cmt_sb_write_c7``, the same gated write the store buffer
takes. When both store lanes write one SSBF entry, lane 1 wins, because it is
the younger store. Both halves of a split store carry one SSN, so they land on
one log entry, and the high half (lane 1) owns it. The split flag makes that
entry fail any bypass check, so the missing low half does no harm.

Each report on ``l1_lsu_event`` that is taken (valid and
``lsu_l1_event_ready``) advances ``svw_event_count`` by one and writes the new
count into the stamp row of its line. Invalidations and evictions are treated
alike. The log entry of a store records the count as it stands in the store's
C7 cycle, before a report in that same cycle is counted.

The six read ports (SSBF, stamp and log for each load lane) are combinational
from the flops. A read sees the table as it was at the start of the cycle, so
a C7 write or a report in the same cycle is not visible until the next one.
Verify covers the store writes by forwarding. A report that arrives in a
load's C4 cycle is later than the load's L1 read, so missing it is harmless.

``lsu_l1_event_ready`` comes from a flop that rises in the first cycle after
reset and stays high. The stamp wrap sweep will hold it low when the sweep
falls behind.

Verify pipeline
~~~~~~~~~~~~~~~

Verify keeps its own copy of C5 to C7 for both load lanes. The copy moves
with the commit pipeline, so it holds when ``ver_cmt_hold`` is high and is
cleared by ``cmt_all_flush_c8``.

=====  ========================================================================
Stage  Work
=====  ========================================================================
C4     Drive the SSBF index (PA[12:3]), stamp row (PA[12:6]) and log index
       (``pred_ssn[6:0]``). Forward older stores onto the SSBF and log values
       and register the view with the load's references.
C5     Decide whether the load re-executes. Issue the granule read on
       ``lsu_l1_commit_req_c5`` and the search on ``ver_sb_search_c5`` in the
       same cycle, and note the bytes of every older store in C5 to C7.
C6     Merge the granule: L1 data, then the SB bytes, then the noted stores
       from oldest to youngest, so the youngest store wins each byte.
C7     Extract the load's bytes by offset and size, extend them, compare all
       64 bits with the out-of-order value and present the verdict.
=====  ========================================================================

The C4 forwarding covers the stores that have not written the tables yet:
older stores of the load's own group (by ``rob_id``) and every store in C5,
C6 and C7. The SSBF candidates are matched on PA[12:3] and the log candidates
on SSN[6:0], which are the indices the stores will write, so the registered
view is exactly what the tables will hold once those stores are in. The
youngest match wins. A forwarded log entry gets the load's own stamp as its
``evt``. The store has not drained yet, so no report can lie between it and
the load, and that choice keeps a stamp compare against it false.

The C5 notes are what makes a re-execution correct without waiting for older
stores. Those stores have not written the SB when the search runs, so their
bytes come from the pipeline. For example, take ``sd a0,8(sp)`` and
``ld a1,8(sp)`` in one group. The load's read in C5 misses the store in the
SB, but the store sits in C5 beside it, is older by ``rob_id`` and is noted,
so the merged granule holds ``a0``.

Commit port and hold
^^^^^^^^^^^^^^^^^^^^

There is one commit port and one SB search, so at most one re-execution read
leaves per cycle. A retry of the oldest load goes first, then C5 lane 0,
then C5 lane 1. ``ver_cmt_hold`` is high in any cycle where a C5 load that
must re-execute is left without the port, and while a retry is pending or in
flight. The hold is computed from flops only, so it has no path from the L1
or SB answers.

When both loads of a group re-execute, the group spends two cycles in C5:

=====  ======================  ======================  ======================
Cycle  Group                   Lane 0                  Lane 1
=====  ======================  ======================  ======================
t      C5, hold high           Read and search         Waits
t+1    C5                      Answer, merged          Read and search
t+2    C6                                              Answer, merged
t+3    C7                      Verdict                 Verdict
=====  ======================  ======================  ======================

A read answer is written into the stage where its load will be after the
edge, so it lands correctly whether the pipeline advances or not. On a
hit-only stream a group with two re-executing loads costs exactly one extra
cycle and a group with one costs none (make test, verify unit testbench,
tests ``port_sharing_two_loads`` and ``one_load_per_group_no_hold``).

Re-execution miss
^^^^^^^^^^^^^^^^^

An answer with ``hit`` low means the L1 has started a fill. A load that is not
the oldest in the commit pipeline reports ``l1_miss`` and the commit pipeline
flushes from it. The oldest load (``oldest`` set in C4) cannot be flushed for
this, or it would never make progress, so verify marks a retry instead. In
the next cycle the retry takes the port and the hold goes high. It stays high
until an answer hits, which is merged in place. A retry notes the older stores
again, although an oldest load has none. Each answer that misses adds two held
cycles, one for the retry read and one for its answer.

Verdict
^^^^^^^

``ver_cmt_verdict_c7[l]`` is valid for exactly one cycle per load lane: the
cycle the load leaves C7, with the hold low.

==============  ==============================================================
Field           Meaning
==============  ==============================================================
``valid``       The load in lane ``l`` leaves C7 this cycle
``reexecuted``  The load was re-executed (low for a load with ``fault``)
``mismatch``    The rebuilt value differs from the out-of-order value
``l1_miss``     The re-execution missed L1 and the load is not the oldest.
                Never set together with ``mismatch``.
==============  ==============================================================

``ver_csr_loads_reexec`` counts the re-execution reads started in a cycle
(0 or 1). Retries are not counted, nor a read started in a flush cycle.

Flush and reset
^^^^^^^^^^^^^^^

Every load that verify holds is younger than any flush point, so
``cmt_all_flush_c8`` clears the whole copy, the pending retry and the read in
flight. An answer that arrives in the cycle after a flush is ignored. In reset
the hold, the requests, the search and the verdicts are low.

Not built in this release
~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ===============================================
Item                           Effect
=============================  ===============================================
Filter decision                Every load without a fault re-executes, and
                               ``REEXEC_ALL`` has no effect
SSN and stamp wrap sweep       Values are never clamped. 16-bit compares are
                               exact only while no value lags more than 2^15
                               behind the counter it is compared with.
Split loads                    Verify compares one granule per load. Loads
                               that cross a granule must fault.
NaN boxing of 4-byte FP loads  The compare extends every load as an integer
=============================  ===============================================

Verification
~~~~~~~~~~~~

Both units have a self-checking testbench under ``dv/unit`` with assertions
from the bound checkers (``obl_svw_chk``, ``obl_verify_chk``) on.

The SVW testbench keeps the three tables and the count as arrays and checks
every read port in every cycle. It covers reset values over every entry, two
writes to one entry, split stores, a read beside a write, a report beside a
read, SSN and count wrap, and a reset in mid-traffic followed by a write and a
report in the first cycle after it.

The verify testbench runs a program of loads and stores through a model of C4
to C8, an L1 with misses and fills, an SB that drains at random and the SVW
tables. The correct value of every load comes from one in-order pass over the
program, so a verdict is right only if verify rebuilt memory from L1, the SB
and the older stores in flight. Flushes refetch from the load as the commit
pipeline does, and interrupts and faults stop younger stores in C7.

Store buffer
------------

The SB is a circular queue of 16 granule entries, each with data, byte mask,
physical granule and the first and last SSN it holds. A store from C7 merges
into the youngest entry when the granule matches, that entry is not being
drained in the cycle and no fence with writes before it has retired since the
entry was written. The two store lanes of one cycle can also merge with each
other. Only the youngest entry can take a merge, so its granule and an "open"
bit are kept in a register beside the queue, which keeps a 16-way compare out
of the C7 path.

Entries drain in order, two per cycle at most, on the two L1 write ports.
``sb_drained_ssn`` is SSN_commit while the SB is empty and one less than the
oldest entry's first SSN otherwise. The search for re-execution is a 16-way
byte-wise priority (youngest wins, with entries below the head pointer counted
as the youngest) registered from C5 into C6.

Bypass predictor
----------------

Each table is three single-port copies of 512 sets, one copy per load slot,
behind ``obl_ram_sp``. A RAM word holds a whole set: four ways of valid, tag,
distance and confidence plus a round-robin victim pointer. The path-sensitive
table XORs the set index with folded history bits and the tag with history
bits. A lookup reads in RN0 and compares tags in RN1, and a path-sensitive
hit wins. Training requests queue four deep per table and are written as a
read-modify-write in cycles without a lookup, because the fakeram macros have
no write mask. A reset sweep clears the valid bits in 512 cycles.

Training requests come from C8. The commit pipeline forms each request in
C7 from the verdict, which carries the SSBF value of the load's granule seen
in C4 and whether the store address log (read with that SSN in C5) shows the
store writing the granule. The distance is the load's ``SSN_at_load`` minus
that SSBF value, and only distances up to 127 count as a dependence. The
predictor stalls rename while a training queue is full and for up to 12
cycles after a flush, so that a refetched load already sees the training of
the load that misspeculated.

Registers
---------

``obl_csr`` holds ``CTRL`` and twelve 64-bit event counters, which software
sees through ``sw/obl_regs.h``. Counters add the per-cycle event counts of
the units while ``COUNT_ENABLE`` is set.
