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

The design follows NoSQ: Store-Load Communication without a Store Queue (Sha,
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
``obl_evt_mark``        ROB positions at the last two event block starts
``obl_store_buffer``    Coalescing at C7, in-order drain, byte-wise search
``obl_csr``             Control bits and event counters
======================  =======================================================

Every module, package and file name starts with ``obl_``. A signal between
units is named source, destination and meaning, with the pipeline stage as a
suffix where it belongs to one stage, so ``cmt_sb_write_c7`` goes from the
commit pipeline to the store buffer in C7 and ``lsu_core_replay_ld2`` from
the engine to the core in LD2. Registers end in ``_q``. Payloads travel as
packed structs from ``obl_pkg`` and the unit packages. Control state (valid
bits, pointers, counters) has the active-low asynchronous reset ``rst_ni``,
and payload flops have no reset and load only under an explicit enable,
usually the valid of their stage. Assertions sit in checker modules
(``*_chk.sv``) that are bound into the units.

Rename
------

Rename takes three stages. In RN0 ``obl_ssn_alloc`` numbers the stores of the
group in slot order (SSN_rename plus the store's rank plus one) and gives every
other op the SSN of the youngest store older than it, which is what a load
records as ``SSN_at_load``. A branch op saves SSN_rename as it stands after its
own slot, so a squash restores it exactly. The checkpoint is written in the
cycle after the group fires, from a register per slot, so that the fire
decision of ``obl_bypass_rename`` only reaches flop enables in
``obl_ssn_alloc``. A squash names a branch that already has its rename
result, so it never finds its SSN still in a slot register, and the checker
asserts this (``a_squash_not_staged``). The SRQ entry of
each store (data tag, size, byte offset, kind and register file) is written
at the end of RN0. An RN1 read therefore already sees the load's own group
and every older group, and needs no forwarding from the two previous groups.
The SRQ slot follows the SSN with a wrap at 96 done
by compare and subtract.

RN1 computes ``SSN_pred = SSN_at_load - distance`` and the SRQ slot for each
load with a prediction and reads the SRQ. RN2 compares ``SSN_pred`` with
SSN_commit and with SSN_drained of the previous cycle, checks sizes, offsets, kinds and the sharing count
of the store's data register, and picks the outcome by the decision table of
the specification. A load without a destination register is never
bypassed, because no mapping of it would ever release a shared reference.
SSN_drained is registered on its way into rename, because the path from the
SB head pointer through the decision into the sharing counters was the
longest in the design. It only moves forward, so the stale value can turn a
normal load into a delayed one and never the reverse.

Register sharing keeps three 3-bit counters per register: renamed, committed
and released. A bypass adds a renamed reference, a retire releases mappings,
and the live count is ``1 + renamed - released``. Only renamed is saved in the
eight checkpoints. A squash restores it, and a full flush sets it to
committed. After a restore, every register whose live count dropped to zero is
set in a pending-free vector, which drains into ``lsu_core_free`` through
entries whose release input was idle.

The counters sit in groups of 32 registers. Each tag that reaches them
(allocations, bypass references, restore lanes, releases and direct-bypass
retires) is decoded once into a group select and a 32-bit member one-hot,
and every group reads the same one-hots. When one tag shows up on several
lanes of a kind in one cycle, only its last lane carries a count, the number
of lanes with that tag. So a register takes its count for each kind as an OR
over the lanes rather than an adder over them. The live count read for the
RN2 decision and the zero test of a release go through the same one-hots, so
no 96:1 or 384:1 multiplexer sits on the RN2 loop. The counters load every
cycle, because with no event the next value is the current one.

The SVW tables are read and written the same way. Each port decodes its
index once and ORs the selected entries, and the stamp table reads each set
row once per port and takes the hit, the victim and the floor from that row.

Load pipe
---------

Each load pipe is four stages. LD0 takes the issue and drives the register
read. LD1 adds base and immediate (the 64-bit add has the stage to itself),
sends the DTLB and L1 requests, and records ``ref_ssn`` and ``ref_evt``. LD2
compares the L1 line's physical page with the DTLB's and decides hit, replay
or fault, and a hit wakes the destination. LD3 selects and extends the bytes,
writes the register and completes the load to the ROB. A dependent op issues
four cycles after the load. A squash or flush kills an op in the same cycle,
so a killed op never sends a request or a result.

Split loads
~~~~~~~~~~~

A load that crosses a granule reads both granules through the LD1 of its own
pipe, the low half in the cycle after issue and the high half in the cycle
after that. We chose a second pass over a second request port because the
DTLB and L1 have one load port per pipe, and a split is rare enough that one
lost issue slot does not matter. The pipe learns about the split in LD1, from
the low three bits of base plus immediate and the size. That is a 3-bit add
and a compare, so the issue ready that depends on it leaves LD1 early in the
cycle and stays clear of the 64-bit add. The ready drops whenever LD1 holds a
crossing load, even one that parks or is squashed in that cycle. Leaving the
park and kill terms out keeps the SSN and squash compares off the ready path.

In the high-half cycle the op simply stays in LD1 with ``split_high`` set.
Its address comes from the same adder, with the low half's address (which
sits in LD2 at that moment) rounded down to the granule as the base and 8 as
the operand. A separate incrementer with a mux behind the adder was tried
first and left 302 ps of slack on the DTLB request path, against 848 ps with
the shared adder (both from ``make synth-unit UNIT=obl_load_pipe``). Both
passes make their own DTLB lookup, so a split
across a page needs nothing special, and each half checks its L1 ``ppn``
against its own translation.

The low half's LD2 produces no result. It saves its DTLB and L1 status and its
granule in a holding register (``low_half_q``), and the high half's LD2
decides for both, using the priority of the specification: low translation,
low fault, high translation, high fault, then an L1 miss of either half. The
holding register is safe without a valid bit, because a squash that kills the
low half in LD2 kills the high half in LD1 in the same cycle (both carry the
same ROB id). LD3 receives the two granules and shifts the 128-bit pair right
by the offset, so the one aligner serves aligned loads, split loads and
extract ops. For aligned loads the high granule is zero, which keeps their
result exactly as before. The shift, the zero or sign extension and the
NaN-boxing are one function (``obl_load_extract`` in ``obl_pkg``), which the
commit port and verify call as well, so every load result is formed the
same way.

The high half keeps the older of the two LD1 references. SSN_drained and the
event count only move forward, so this is the low half's value, but taking
the older of the two costs one 16-bit compare and holds whatever the
neighbours do. The SVW filter therefore compares against the earlier of the
two L1 reads, which covers any store that drained or line that was stamped
between them.

A split load wakes its destination one cycle later than an aligned load (5
cycles load-to-use) and costs its pipe one issue slot. Aligned loads keep the
4-cycle latency and the full issue rate, because nothing in their path
changed except the zero high granule in LD3.

The completion does not say that a load was split, and it could not serve
the commit pipeline on its own anyway. A bypassing load never passes a load
pipe, and its base register can still be misaligned, so the commit pipeline
has to detect splits from the address it generates in C2.

Delayed-load buffer
~~~~~~~~~~~~~~~~~~~

A delayed load whose predicted store has not drained parks in the 8-entry
buffer from LD2, with its address. A crossing load parks before it splits, so
it parks once and takes both passes when it comes back. Each entry keeps a
ready bit, computed from the entry's ``pred_ssn`` and SSN_drained and
registered, so the 16-bit compare stays off the issue ready path. An entry
written in a cycle in which its store drains is ready in the next cycle, like
any other.

In each cycle the oldest ready entry leaves. It goes to the pipe that did not
take the previous departure, unless that pipe's LD1 holds a low half, which
needs the slot for its high half. In that case it goes to the other pipe, and
if both pipes are busy it waits one cycle. A pipe is never busy two cycles in
a row, because a high half never splits again, so a departure is held back at
most one cycle at a time. The checkers assert both (``a_split_not_twice``,
``a_blocked_once``).

When the buffer is full, the parking load may take the entry of the youngest
parked load if it is older than that load. The victim is replayed through the
replay port of the pipe that took its entry, which has nothing else to report
in that cycle since its own load parked. The oldest ready entry is never a
victim, whether or not it leaves, so the departure and the push-out never
pick the same entry and the pipe-choice logic stays out of the victim path.
Only one victim is pushed out per cycle, and the older of two parking loads
gets it.

Without the push-out, the buffer can deadlock. Take eight younger loads
waiting on stores that sit behind the oldest load in the ROB: none of those
stores can commit, so none of them can drain, and the oldest load replays
with ``OBL_REPLAY_DLB_FULL`` forever. With the push-out, the oldest load that
has not completed always gets an entry, because every parked load is younger
than it and so is the other pipe's parking load (the buffer checker asserts
``a_oldest_parks``). Nothing pushes it out afterwards, because a victim is
always younger than the load that takes its entry. Its predicted store is
older than it, so that store commits and drains without waiting for any
younger op. If SSN_drained reaches its ``pred_ssn`` in cycle d, the load is
ready in d + 1, leaves in d + 1 or d + 2, and completes by d + 6 when its
reads hit (d + 4 when it is aligned and no split blocks its pipe). The ``starve`` unit test builds
this case and checks the bound.

The age compares in the buffer are done on the ROB ids of all eight entries
every cycle, one 8 by 8 matrix shared by the departure pick and the victim
choice. The longest path of the unit runs from the squash port through the
LD2 kill, the grant and push-out choice and out on the replay port. In the
``make synth`` run of the README (Synthesis), at 2.5 ns at the slow corner,
the unit's own run has a worst slack of +362.4 ps with the port delays of
``syn/constraints.sdc``, and this path has +367.7 ps in the stitched
design. The slack of the issue ready, which depends on the split check, was
not reported in that run.

Refetched and faulting loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some loads have no value that the commit pipeline could verify, and they
complete ``deferred``: no register write, no wake-up, and their consumers
wait for the commit write (see "Loads performed at commit" below). A load
whose DTLB answer faulted is one of them. Its fault is only taken at C8 if
the commit lookup finds it again, and when another hart has made the page
valid in between, the load takes its value at commit instead of retiring
with a register it never wrote.

The other is a refetched load. ``obl_load_pipe`` keeps one refetch id for
both pipes, the ``rob_id`` of the last full flush with ``OBL_FLUSH_MISSPEC``
or ``OBL_FLUSH_REEXEC``. The ROB hands ids out again from the flush point,
so the first op renamed after the flush, the load itself, gets that id. The
lane compares the id in LD0 and carries the result as a flag, so the LD1
request path sees no compare. A flagged load makes no DTLB or L1 request,
never parks, and completes deferred in LD3, with its split passes kept so
that the issue ready logic is unchanged. Any other full flush clears the id,
and so does the completion of the load it names.

This is what bounds a load that another core keeps writing. Without it, a
refetched load read L1 out of order again, and a remote write between that
read and its commit made the stamp check send it to re-execution, where it
saw a newer value and was flushed once more, without end. A refetched load
cannot bypass: the flush sets SSN_rename to SSN_commit, so its predicted
store is at or older than SSN_commit, and the first two rows of the outcome
table make it normal or delayed. It always reaches a load pipe, and it is
flushed for its value at most once.

Commit pipeline
---------------

The commit pipeline (``obl_commit_pipe``) is where stores execute and where
every op leaves the engine. It takes up to six ops a cycle from the ROB head,
in order, and runs them down eight stages on two load lanes and two store
lanes. Ops that are neither loads nor stores ride along in their group without
a lane, so that the group retires together. A group that enters C1 in cycle 0
retires in cycle 7 unless verify holds the pipeline or a flush discards it.

The unit is split into seven modules:

=======================  ======================================================
Module                   Job
=======================  ======================================================
``obl_commit_pipe``      Stage registers, stall control, DTLB ports, verify and
                         store-buffer outputs
``obl_commit_admit``     C1 admission count, lane assignment, register read tags
``obl_commit_split``     C2 granule lanes of a group and the group cut
``obl_commit_addr``      C2 address of both granules, byte offset, byte masks
                         and alignment check of one lane
``obl_commit_port``      C4 wait and commit-port requests of LR, SC, AMO and
                         split loads, commit write, split-load compare
``obl_commit_retire``    C7 store gate and interrupt, C8 retire, flush selection
                         and releases
``obl_commit_release``   C8 retire mask registered from C7, releases and
                         direct-bypass retires sent to rename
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
(for example ``lw`` at offset 6) is split, as described below.

C8 retires every op of its group up to the first op that requests a flush. If
no op requests one, the whole group retires. A retiring op with
``dest_valid`` releases its previous tag on entry ``i`` of
``cmt_ren_release_c8`` (``i`` is its position in the group), and a retiring
load with ``extract_valid`` releases its extract source on entry ``6+l`` for
load lane ``l``.

The releases and direct-bypass retires that go to rename do not wait for the
C8 flush search. ``obl_commit_release`` applies the same flush rules to the
C7 group as it enters C8 and registers the resulting retire mask beside the
C8 stage, so in C8 each release valid is an AND of registers and the
inverted verify hold. The path from the C8 load lanes into the sharing
counters is then short. The mask register is loaded, held and cleared like the C8 valids, and the bound
checker asserts every cycle that it equals the retire report when verify does
not hold, and that the releases and direct-bypass retires equal those that
the retire report calls for (``early_mask_matches_retire``,
``early_release_matches_retire``, ``early_bypass_retire_matches_retire``).
The retire stage and the early mask take their flush requests and mask from
the same functions of ``obl_commit_pipe_pkg``. The
releases still leave in the retire cycle, so the counters and the free list
see them exactly as before. Sending them a cycle later was not done,
because a load that retires in a flush cycle would then reach the committed
counter after the flush had copied committed into renamed, and rename has no
input that adds it back.

Flushes
~~~~~~~

Each op can request a flush for one of these reasons, listed in the order in
which they are taken for a single op:

==========================================  ============================  =============================
Reason                                      Cause                         ``exc_cause`` / ``exc_tval``
==========================================  ============================  =============================
``exc_valid`` from the ROB                  ``OBL_FLUSH_EXCEPTION``       the op's own cause / 0
LR, SC or AMO not naturally aligned         ``OBL_FLUSH_EXCEPTION``       load or store misaligned / VA
DTLB miss, op not the oldest                ``OBL_FLUSH_TLB_MISS``        0 / 0
Page fault                                  ``OBL_FLUSH_EXCEPTION``       load or store page / VA
Access fault                                ``OBL_FLUSH_EXCEPTION``       load or store access / VA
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

A DTLB miss of the oldest op, or an op waiting on the commit port, freezes C1
to C4 while C5 takes bubbles. The oldest op is the first op of the C4 group
when C5 to C8 are empty, which is also what ``cmt_ver_load_c4.oldest`` reports.
In the cycle after each stalled C4 cycle the lookup ports carry the C4 lanes
that missed in it. C1 to C3 hold in each cycle that carries such a repeat, also
when C4 moves on, so that C3 gets its own lookup before it enters C4. While C4
is stalled, ``cmt_ver_load_c4`` and ``cmt_ver_store_c4`` show nothing, so
verify sees the bubbles that enter C5.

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

Split accesses
~~~~~~~~~~~~~~

C1 has to count lanes before any address is known, so it counts one per load
and per store. In C2 the address add of each lane has a second adder beside
it for the address plus 8, so the high granule's page number is ready for the
C3 lookup without an increment after the add. A load or store that crosses a
granule (LR, SC and AMO never do, they trap instead) takes both lanes of its
kind from C3 on: lane 0 carries the low granule and lane 1 the high one, with
the same position in the group. Both carry ``split``, the high one also
``split_high``, and the store data of both halves comes from one 128-bit
shift. Each half has its own DTLB lookup, so a store that crosses a page
writes two physical granules that need not be neighbours.

When the granule lanes do not fit, ``obl_commit_split`` cuts the group. The
second load is cut when either load is split, and a store is cut when the
store lanes up to and including it exceed two or the SB room
(``sb_cmt_free_count`` minus the store lanes already in C3 to C7, which C1
only counted as one per store). The cut position is the smaller of the two.
The part ahead of the cut moves to C3 with its positions unchanged. The rest
is shifted down to position 0 and lane 0 in place, together with its saved
register values, and C1 stays closed while it does. The cut only depends on
the low three bits of each address and on small counts, so it is settled
well before the end of C2, but it does reach the admission count
combinationally, from the register read data. With two loads and two stores
per group there are at most two cuts.

At C4 the two halves are translated separately and then share one fault,
picked by the flush order (DTLB miss, page fault, access fault, low half on
a tie), together with the virtual address of the half it came from. Only the
low half trains the predictor, releases an extract source or reports a
direct-bypass retire, and the op counts once in the retire counts. A split
store writes two SB entries and two SSBF entries with one SSN, and both
halves are always written or not written together, because they share the
position the C7 gate looks at.

Verify re-executes and compares one granule per load, and its compare
extends the bytes it extracts from that granule, so it cannot check half a
load. We therefore check split loads in the commit pipeline. A split load
with a destination is cut to the front of its group in C2, and in C4 it
waits, like an atomic op, until it is the oldest op and the SB is empty.
``obl_commit_port`` then reads the low and the high granule on the commit
port in two consecutive cycles, and when both answers hit it extends the
load's bytes from the two registered granules and compares them with the
out-of-order value. The result travels with the load lanes to C8, where a
mismatch flushes like a verdict mismatch. Because nothing older is left and
the SB is empty, L1 alone holds the right bytes, so no SB search and no merge
of older stores is needed. Verify sees both lanes with ``fault`` set, so it
neither checks nor re-executes them. The price is that every split load
waits for the pipeline ahead of it and the SB to drain, which is listed in
the known issues.

LR, SC and AMO
~~~~~~~~~~~~~~

An atomic op is serializing, so when it reaches C4 nothing younger is in the
pipeline and one record of its kind, AMO operation, size and destination is
enough. It is captured at C1. In C4 the op stalls C1 to C4 (the same stall a
DTLB miss of the oldest op uses, so C5 takes bubbles) until the op has
performed, unless it has a fault to take at C8. It sends its request when
C5 to C8 are empty, ``sb_empty`` is high, its translation comes from the
saved copy and has no fault, and no request of its own is in flight. The
commit port is shared with verify by a plain multiplexer in
``obl_commit_port``, because verify never needs the port then: its loads
are all younger than the atomic op, and a re-execution retry only exists for
an oldest load. An assertion checks this.

The answer is registered, so neither the stall nor the commit write has a
path from an L1 input. A hit releases the stall and drives
``lsu_prf_commit_write`` from the registered granule, shifted and sign
extended, or from ``sc_fail`` for an SC. A miss sends the request again two
cycles after the last one. SC and AMO keep their store lane and write only the SVW at C7
(``cmt_svw_write_c7``), never the SB (``cmt_sb_write_c7``), and a failed SC
drops out of the SVW write as well. LR is shown to verify with ``fault`` set,
so it is neither checked nor re-executed. The C7 interrupt gate skips a group
that starts with an atomic op.

Loads performed at commit
~~~~~~~~~~~~~~~~~~~~~~~~~

A load presented with ``deferred`` has no out-of-order value, because its
DTLB answer faulted or it was refetched after a value mismatch or a
re-execution miss. ``obl_commit_admit`` makes it serializing like an LR,
from the kind and the ROB's bit alone, so the admission count gets one more
input into an OR it already has. From C2 on the op carries ``deferred`` in
its slot record, and every later decision reads it from a register.

In C4 it waits for the same conditions as an atomic op and then reuses the
split-load read sequence of ``obl_commit_port``: one granule read, or the
low and then the high granule for a load that crosses a granule. A granule
that hit keeps its bytes, and only a granule that missed is read again. When
both have hit, the port extends the load's bytes as ``obl_load_extract``
does for any load and writes them on ``lsu_prf_commit_write``, which is also
the wake-up of its consumers. A deferred load without a destination reads
nothing. Verify sees the load's lanes with ``fault`` set, so it neither
filters nor re-executes it, and the C7 interrupt gate skips it like an
atomic op, so a load that has written its register always retires.

The value needs no compare. Nothing older is in the pipeline and the SB is
empty, so L1 holds every older store's bytes, and the read is the load's
point of performance. A load that another core keeps writing is therefore
flushed at most once: its refetched copy completes deferred and takes
whatever the granule holds when it reaches the commit port. Reading only the
missed granule again matters for the same reason. With both granules read
again after any miss, two other cores that each take back one of the two
lines between our reads could keep a crossing load from ever finishing. The
L1 data cache section of the interface has the L1 keep a line it filled for
a commit-port miss until the next commit-port request to it has been
answered, so each granule needs one fill at most.

The SVW can hold stores while its wrap sweep catches up or while the SB spans
2^12 SSNs (``svw_cmt_store_hold``). C1 then takes ops only up to the first store, SC or
AMO, like a group that meets a full SB.

Reset
~~~~~

Reset empties every stage. The admission count stays 0 in reset and in the
first cycle after it, because it is gated by a flop that is set on the first
clock edge out of reset.

Results
~~~~~~~

The unit testbench (``dv/unit/commit_pipe/tb_commit_pipe.sv``) drives the ROB
head, register file, DTLB, verify, the L1 commit port and the store buffer,
and checks the unit against a model of these rules. Directed tests cover
split accesses (``split``: alone, cut groups, a page crossing, a fault on the
high page only, a mismatch of the high half only), LR, SC and every AMO
operation (``atomic``: waiting for the SB, L1 misses, a misaligned AMO and an
interrupt held off by a performed AMO), and the random tests mix all of them
with the store hold (``hold``). The throughput test (``commit_pipe``
``throughput`` seed 1 of ``make test``) measured 6.00 ops per cycle (2 loads
and 2 stores per cycle) over 300 groups, with every group retiring 7 cycles
after it entered.

The cells and worst slack of ``make synth-unit UNIT=obl_commit_pipe`` on
this tree are in the README (Synthesis). In that run the C7 store gate
(verdict to ``cmt_sb_write_c7``) has +1,061.3 ps. In the stitched
``make synth`` of the earlier tree, the unit's worst path ran from the C2
register read data through the cut decision to ``lsu_rob_commit_count_c1``.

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
them: ``SSBF[granule]`` is not newer than its ``ref_ssn``, the stamp of its
line is not newer than its ``ref_evt``, and it was renamed after the older
event mark (see Event age marks). Every other load re-executes, and so does
every load while ``REEXEC_ALL`` is set.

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
                                                            split flag, high
                                                            half's page and
                                                            mask, and the event
                                                            count
Coherence stamps       32 sets x 4 ways of  Set PA[10:6],   Accepted report,
                       10-bit tag and       tag PA[55:11]   the new event count
                       16-bit stamp, and a  folded to 10
                       16-bit floor per     bits
                       set
=====================  ===================  ==============  ===================

The C7 write is ``cmt_sb_write_c7``, the same gated write the store buffer
takes. When both store lanes write one SSBF entry, lane 1 wins, because it is
the younger store.

Both halves of a split store carry one SSN, so they share one log entry, and
the entry has to describe both. Lane 0 writes it: the low half goes into
``granule`` and ``mask`` as for any store, and the high half is kept as its
page number (``high_ppn``) and byte mask (``high_mask``). The high granule
needs no more than that, because its page offset is always one past the low
granule's, modulo the page. Within a page the two granules are neighbours,
and across a page the high half is granule 0 of a page that translation may
have put anywhere. Lane 1 writes no entry of its own. For example,
``sd a0,5(a1)`` with the low half in granule G at page offset 0x1ff writes
bytes 5 to 7 of G (mask 0xe0) and bytes 0 to 4 of granule 0 of its second
page P (mask 0x1f), and the entry holds G, 0xe0, P and 0x1f. A load of G + 1
finds that index in the SSBF too, if P and G + 1 share PA[12], but its page
is not P, so the entry does not claim it.

The training view asks whether the store wrote a byte of the load in the
load's granule (``obl_sal_wrote`` in ``obl_pkg``). It is true when the load's
granule is the low one and the masks overlap, or, for a split store, when
the load's granule is on page ``high_ppn`` at the page offset one past the
low granule's and its mask overlaps ``high_mask``. A load of either granule
of a split store is therefore trained against it. The bypass check still
fails on the split flag, as the interface specification requires (Ordering
rules), so a load that bypasses from a split store re-executes. That costs
time and never a wrong value. The two extra fields add 52 flops to each
entry, 6,656 in the log.

Each report on ``l1_lsu_event`` that is taken (valid and
``lsu_l1_event_ready``) advances ``svw_event_count`` by one and records the
new count for its line. Invalidations and evictions are treated alike. The
log entry of a store records the count as it stands in the store's C7 cycle,
before a report in that same cycle is counted.

Note that the reports never write the SSBF, although the specification has
L1 invalidations and evictions write the current SSN there. A stream that
commits no stores, such as pointer chasing over a list larger than L1, would
leave every reported granule's entry one SSN ahead of SSN_commit until the
next store, so almost every load would re-execute (design review, R6). The
event count and the stamp table keep the load-load ordering across cores
that the SSBF write was for, and a load compares its ``ref_evt`` with the
stamp of its line instead.

The six read ports (SSBF, stamp and log for each load lane) are combinational
from the flops. A read sees the table as it was at the start of the cycle, so
a C7 write or a report in the same cycle is not visible until the next one.
Verify covers the store writes by forwarding. A report that arrives in a
load's C4 cycle is later than the load's L1 read, so missing it is harmless.

Coherence stamps
^^^^^^^^^^^^^^^^

The first stamp table had 128 rows indexed by PA[12:6], and every line of a
row shared one stamp. That was too coarse for code that streams through more
lines than L1 holds. In ``pointer_chase`` every miss evicts a line, each
eviction stamped a row shared by about 16 of the list's 2,050 lines, and
9.26% of the loads re-executed although none of their own lines had been
touched (``top/kernel`` seed 3 of ``make test`` on that tree). What a load
needs to know is whether its own line was reported between its L1 read and
its C4, and only a few reports arrive in that time. So we now keep the recent reports by line in a small tagged table and let
everything older collapse into one floor per set.

The table has 32 sets of 4 ways. A report that finds its tag in its set
updates that way in place. Otherwise it replaces the way under the set's
round-robin pointer, and the replaced stamp moves into the set's floor when
it is newer. A read returns the stamp of the way holding its tag, or the
floor. The exact rule, with an example, is in the specification (Coherence
stamps).

The table is safe because a read is never older than the last report of its
line. Take a line L with set S and tag T. Ways only ever become valid, and a
report allocates a way only when no valid way of S holds its tag, so each tag
appears at most once in a set. If a valid way of S holds T, it was written by
the last report of any line with set S and tag T, which is no older than L's
last report. If none does, every report with set S and tag T was pushed out,
and the floor keeps the newest stamp ever pushed out of S. The sweep only
raises stamps and floors. Aliasing (two lines with one set and tag) and the
floor can only make a read newer than it has to be, which costs a
re-execution and never a wrong value. Tags fold PA[55:11] by XOR, so the
lines of one set in up to 512 neighbouring pages get distinct tags.

A load can re-execute needlessly only when at least five reports that miss
in its set arrive between its read and its C4 (the fifth pushes out the way
the first of them took, so the floor passes the load's ``ref_evt``), or when
a report arrives for another line with the same set and tag. With this table
``pointer_chase`` re-executes none of its 8,193 committed loads (run
``top/kernel`` seed 3 of ``make test``, after ``make kernels``).

=========================  ===================  ==============================
Item                       Old rows             Tagged table
=========================  ===================  ==============================
Flops                      2,048                4,032 (3,456 in ways, 512 in
                                                floors, 64 in pointers)
C4 read, per load lane     128:1 mux of 16      32:1 mux of 124 bits from
                           bits, select from    registered page-offset bits,
                           PA[12:6]             then a 10-bit tag compare per
                                                way and an AND-OR of 4 stamps
                                                and the floor
Report write               Row decode           Set decode, 32:1 mux of 4
                                                tags, 4 tag compares, a 16-bit
                                                compare of the victim with the
                                                floor
=========================  ===================  ==============================

The set index uses only page-offset bits, which verify has from a C3
register, so the 124-bit set read starts at the clock edge. Only the tag
(PA[55:12] comes from the DTLB answer in C4) waits for the translation: 3
levels of XOR, a 10-bit compare and the final select, in parallel with the
SSBF read. The old table took PA[12] from the DTLB answer into its row
select. The report write is a
path from the ``l1_lsu_event`` port to the way and floor flops through the
set read, the tag compares and the floor compare.

Synthesized alone (``make synth-unit UNIT=obl_svw``, 2.5 ns at the slow
corner, 500 ps input and output delays from ``syn/constraints.sdc``), the SVW
unit had 37,233 flops and a worst setup slack of +629.0 ps in the last
``make synth`` (the table in the README). That run came before the selects
were rewritten and the stamp table and log were reduced, and since then the
SVW has been synthesized only at the laid-out sizes (README, Synthesis). An
earlier unit run put its worst path, with +621 ps, on the stamp read from
``ver_svw_stamp_line_c4`` to ``svw_ver_stamp_c4``. The verify unit
(``make synth-unit UNIT=obl_verify``, with the age term) has 1,792 flops in
the same ``make synth`` run, and its worst path is the C4 filter and
next-hold path given under Commit port and hold below. A path that crosses
from one unit to the other, such as the DTLB answer through the SSBF read
and the C4 forwarding into the view register, is only split at the port
delays here and is timed in full only by a run of the whole design.

Wrap sweeps
^^^^^^^^^^^

SSNs and event counts are 16 bits and compared by the sign of their
difference, so every value in the tables has to stay within 2^15 of the
count it is compared with. Three sweeps, one per table, do this. A sweep
starts when bits 15:13 of its count change (block k), walks its table one
step per cycle, and raises every value whose block is not k - 1, k or k + 1
to (k - 1) x 2^13. The log sweep marks such entries unused instead, because a
newer ``evt`` would let a bypass check pass that should fail. The
sequencer (``obl_svw_sweep``) is the same for all three.

The stale test only looks at bits 15:13 of a value, so each step reads 3 bits
per entry: 24 bits of an SSBF row, 15 bits of a stamp set. The sweep does not
need a full read port, and the step pointer is a register, so its mux is off
the critical paths. A raised value is a constant of the current block.

A step waits in a cycle in which a store writes its SSBF row or log entry, or
a report writes its stamp set. The write makes those values fresh anyway,
and waiting keeps each entry to one writer per cycle. The SSBF sweep needs
128 cycles, against at least 2,048 cycles for the 2^12 stores after which it
holds stores (``svw_cmt_store_hold``), so it only falls behind when stores hit
the row under it almost every cycle. The unit testbench drives exactly that
case. The event sweeps hold reports off through ``lsu_l1_event_ready`` in the
same way.

The sweeps keep SSBF values no more than 2^14 + 2^12 behind SSN_commit: the
sweep of block k ends before SSN_commit reaches k x 2^13 + 2^12, leaving
values from (k - 1) x 2^13 on, and the next sweep starts at (k + 1) x 2^13.
The same holds for stamps, floors and log ``evt`` against the event count.

The sweeps bound what the tables hold, but not the references a load brings
to C4. Those are bounded by the two mechanisms below.

Event age marks
^^^^^^^^^^^^^^^

A load's ``ref_evt`` is the event count of its L1 read, and the load can then
wait any time before it reaches C4. In a large server a load can sit behind a
page walk or an uncached access at the ROB head while another core's traffic
invalidates a line every cycle. After 2^15 reports its ``ref_evt`` looks newer
than the stamp of its own line, and without a guard the load would keep a
stale value.

We do not try to tell how old ``ref_evt`` is. Instead ``obl_evt_mark`` notes
where the ROB stood at each block start of the event count, and verify
re-executes every cache-reading load that was renamed before the
second-to-last block start. A load renamed after that start read L1 after the
count reached (k - 1) x 2^13, where k is the block of the count at its C4, so
its ``ref_evt`` is less than 2 x 2^13 behind and the stamp compare is exact.

The unit keeps three ROB positions, each with a valid bit:

===============  ==========================================================
Register         Holds
===============  ==========================================================
``youngest_q``   The youngest op renamed before this cycle that is still in
                 the ROB
``mark_q[0]``    ``youngest_q`` as it stood at the latest block start, with
                 the group fired in the cycle before it and without the
                 group fired in that cycle
``mark_q[1]``    The same for the block start before it. This is
                 ``mark_ver_aged``, which verify compares in C4.
===============  ==========================================================

A fired group reaches ``youngest_q`` through a register
(``group_youngest_rn1_q``), a cycle after it fires, which keeps the fire
decision of ``obl_bypass_rename`` off the marks. A group fired in a block
start cycle is therefore not in that start's mark. None of its loads can
have read L1 yet, so the start still covers every load that read L1 before
it. A squash or flush in the cycle the group joins acts on it the same way as
on ``youngest_q``.

A block start is a cycle in which bits 15:13 of the event count differ from
the registered copy, the same test the sweeps use. The two marks shift on a
block start. All three registers follow the ROB, so they always name a live op
or are invalid:

- A branch squash pulls a register that is younger than the branch back to
  the branch. Every op it covered that survives the squash is no younger than
  the branch.
- A retire that reaches a register's op clears it, because every op it
  covered has then retired. The test is made after the pull-back, since a
  branch can retire in its squash cycle.
- A full flush clears all three, because the ROB is then empty.

Because a mark always names a live op, the 9-bit ROB id compare with a C4
load is exact, and a mark never outlives the ops it covers. When reports stop
for a long time, the marks simply retire with their ops and no load is
re-executed because of them. After reset the marks are invalid and the count
is 0, so no load is aged until two block starts have passed.

Take a load renamed in cycle 100 with the count at 8,000 (block 0), behind an
op that waits at the ROB head while one report arrives per cycle. The count
reaches 8,192 in cycle 292, and ``mark_q[0]`` takes the youngest op, which is
no older than the load. It reaches 16,384 in cycle 8,484, the mark moves to
``mark_q[1]``, and from cycle 8,485 the load is aged. When the head op
finally completes, the load re-executes at C4 whatever its stamp says, with
``OBL_REEXEC_AGED`` as its cause. A load renamed in cycle 300 instead is
covered only by the mark of cycle 8,484, and stays unaged until the count
reaches 24,576.

A load that read L1 just before a block start is covered by that start's mark,
and re-executes only if its C4 comes after the following start, at least 2^13
reports later. A delayed load and a split load are renamed before their L1
reads like any other, so the rule covers them as well (a split load with a
destination always re-reads at C4 anyway). Loads are only made aged by the age
of their rename, so a stream with one report per cycle re-executes only loads
that take more than 2^13 cycles from rename to C4.

Verify reads ``mark_ver_aged`` from a register and compares it with the
registered ROB id of the C4 load, so the term adds one 9-bit subtract in
parallel with the table reads. The mark used in C4 is one cycle behind the
count, which widens the bound below from 2 x 2^13 to 3 x 2^13 reports.

SB span hold
^^^^^^^^^^^^

A load's ``ref_ssn`` is SSN_drained in its LD1 cycle. Every store that
commits between that cycle and the load's C4 is older than the load, so there
are fewer than 256 of them, but SSN_drained itself can be far behind
SSN_commit. Stores can merge into the youngest SB entry while the L1 refuses
the drain, with no limit on their number. The SVW unit therefore also raises
``svw_cmt_store_hold`` in the cycle after one in which SSN_commit minus
SSN_drained is 2^12 or more. The hold is registered, which keeps the SB head
mux off the C1 admission path. The span can then still grow by the stores in
C1 to C8 (16 at most), so it never exceeds 2^12 + 17, and the checker
asserts a limit of 2^12 + 64. This cannot deadlock, because the drain
needs nothing from the stores that wait.

Compare bounds
^^^^^^^^^^^^^^

Every sign compare of 16-bit counts in the engine is exact while its operands
are less than 2^15 apart. These are all of them, with the largest distance
the design allows. C is SSN_commit, D is SSN_drained and E is the event count.

=============================  ====================  =============================
Compare                        Where                 Largest distance
=============================  ====================  =============================
SSBF value newer than          C4 filter             2^14 + 2^12 + 10. SSBF values
``ref_ssn``                                          lie in C - 2^14 - 2^12 to C +
                                                     10 (the stores in C4 to C8),
                                                     and ``ref_ssn`` is no more
                                                     than 2^12 + 17 + 255 behind
                                                     C.
Stamp newer than ``ref_evt``   C4 filter, loads      3 x 2^13. Stamps lie in E -
                               that are not aged     2^14 - 2^12 to E, and
                                                     ``ref_evt`` of a load that is
                                                     not aged is less than 3 x
                                                     2^13 behind E.
Stamp newer than log ``evt``   C4 bypass check       2^14 + 2^12. Both lie in the
                                                     sweep window of E, and a
                                                     forwarded entry takes the
                                                     stamp itself.
SSBF value equal to            C4 bypass check       An equality. ``pred_ssn`` is
``pred_ssn``                                         within 127 of the load's SSN,
                                                     so an equal value is the
                                                     store itself (see above).
Victim stamp newer than floor  Stamp table, report   2^14 + 2^12, both in the
                                                     sweep window of E
Older of two halves'           LD2 of a split load   1 SSN and 1 report, the
SSN_drained and event counts                         halves read one cycle apart
``pred_ssn`` newer than D or   RN2, LD1 park, DLB    2^12 + 17 + 256. D is within
C                              ready                 2^12 + 17 of C, and
                                                     ``pred_ssn`` lies between 127
                                                     below the load's SSN and
                                                     SSN_rename, at most 256 ahead
                                                     of C.
Load SSN minus ``train_ssn``   C7 training distance  2^14 + 2^12 + 10, an unsigned
                                                     distance
=============================  ====================  =============================

ROB ids are 9 bits with a wrap bit, and every ROB id compare (forwarding, the
age marks) is between ops that are in the ROB together, fewer than 256 apart.

Verify pipeline
~~~~~~~~~~~~~~~

Verify keeps its own copy of C5 to C7 for both load lanes. The copy moves
with the commit pipeline, so it holds when ``ver_cmt_hold`` is high and is
cleared by ``cmt_all_flush_c8``.

=====  ========================================================================
Stage  Work
=====  ========================================================================
C4     Drive the SSBF index (PA[12:3]), stamp line (PA[55:6]) and log index
       (``pred_ssn[6:0]``). Forward older stores onto the SSBF and log values,
       run the filter on that view, add REEXEC_ALL, and register the view, the
       filter's cause and the re-execute decision with the load's references.
C5     The registered decision says whether the load re-executes. Issue the
       granule read on ``lsu_l1_commit_req_c5`` and the search on
       ``ver_sb_search_c5`` in the same cycle, and note the bytes of every
       older store in C5 to C7.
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
youngest match wins. For a split store in flight that is the high half,
so the view shows the high granule where the log will show the low one, and
no high fields. Only the bypass check reads this view, and it fails on the
split flag either way. A forwarded log entry gets the load's own stamp as its
``evt``. The store has not drained yet, so no report can lie between it and
the load, and that choice keeps a stamp compare against it false.

The C5 training view needs the same search once more, over the stores in C5
to C7 and keyed by the low SSN bits the SSBF showed. There the high half of
a split store is picked, as the younger lane, and its compare is ORed with
the low half's, so a load of either granule is trained as it will be from
the log. All three searches use
one module (``obl_verify_forward``), which turns the live candidates and
their keys into a one-hot pick of the youngest match. The caller applies the
pick with an AND-OR, so a compare against the load (the training view's
granule and mask check) is made per candidate before the select rather than
after it.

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
flight. The hold comes straight from a register, so it has no path from the
L1 or SB answers, nor from the register block.

The hold must settle early, because in the same cycle it gates the C7 store
writes into the SB and the SSBF, the C8 flush and the releases of
``obl_commit_release``, and those reach the rename counters before the edge.
So we run the filter in C4 on the view being registered, add REEXEC_ALL there,
and keep the cause and the decision beside the view (``filter_cause_c5_q``,
``reexec_all_c5_q`` and ``need_c5_q``). A load keeps the REEXEC_ALL value of
its last C4 cycle while it waits in C5, so a write to ``CTRL`` never changes
the decision of a load already in C5 (``verify`` unit test
``random_reexec_all_switching``). The view and the decision are written
on the same edges, so the decision equals the one C5 would make from its own
view, and the checker asserts this on every cycle (``a_cause_registered``,
``a_need_registered``, ``a_mode_kept``).

The port then works out the next cycle's hold from the C4 decisions, the C5
loads still waiting and the read state, and registers it twice. One register
drives ``ver_cmt_hold`` alone, and the other drives verify's own stages. The
checker compares both with the rule above on every cycle
(``a_hold_has_reason``, ``a_hold_reason_held``, ``a_hold_copy``). The filter
compare and the next-hold logic sit on the C4 path from the table reads and
the forwarding, which is the worst path of ``make synth-unit UNIT=obl_verify``
with +746.9 ps.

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
``cause``       Which term made it re-execute: ``OBL_REEXEC_SSBF``,
                ``OBL_REEXEC_AGED`` (renamed before the older event mark),
                ``OBL_REEXEC_STAMP`` (only the stamp term), ``OBL_REEXEC_BYPASS``
                or ``OBL_REEXEC_FORCED`` (``REEXEC_ALL``), and
                ``OBL_REEXEC_NONE`` when it was not re-executed
``mismatch``    The rebuilt value differs from the out-of-order value
``l1_miss``     The re-execution missed L1 and the load is not the oldest.
                Never set together with ``mismatch``.
==============  ==============================================================

``ver_csr_loads_reexec`` counts the re-execution reads started in a cycle
(0 or 1). Retries are not counted, nor a read started in a flush cycle.
``ver_csr_reexec_ssbf``, ``ver_csr_reexec_stamp``, ``ver_csr_reexec_bypass``
and ``ver_csr_reexec_aged`` split the same reads by the cause of the load that
started them, for the ``REEXEC_SSBF``, ``REEXEC_STAMP``, ``REEXEC_BYPASS`` and
``REEXEC_AGED`` counters. A forced re-execution is counted by none of
them.

Flush and reset
^^^^^^^^^^^^^^^

Every load that verify holds is younger than any flush point, so
``cmt_all_flush_c8`` clears the whole copy, the pending retry and the read in
flight. An answer that arrives in the cycle after a flush is ignored. In reset
the hold, the requests, the search and the verdicts are low.

Verification
~~~~~~~~~~~~

Both units have a self-checking testbench under ``dv/unit`` with assertions
from the bound checkers (``obl_svw_chk``, ``obl_verify_chk``) on.

The SVW testbench keeps the SSBF, the log, the tagged stamp table and the
three sweeps in a model written from the specification and checks every read
port, the event ready and the store hold in every cycle. For every training
read it also asks ``obl_sal_wrote`` about each half of the store, its
neighbouring granules and an SSBF alias, and compares the answer with the
halves it recorded for that SSN. Test ``drain_span_hold`` keeps the drain
stuck while stores commit, and checks that the hold rises once the SB spans
2^12 SSNs and falls after the drain. It covers reset values over every entry,
two writes to one entry, split stores within a page and across one, a read beside
a write, a report beside a read, hand-computed stamps for ways, floor and
in-place updates, 70,000 cycles of two stores a cycle (over 2^17 stores, so
SSN_commit wraps twice) and of one report a cycle, a sweep that falls behind
under stores to its row and one that falls behind under reports to its set,
stores that stop the log sweep on every step they can (it still ends within
256 cycles, so it never falls behind), and a reset in mid-traffic followed
by a write and a report in the first cycle after it. ``split_store_loads`` takes an 8-byte store at offset 5
within a line, across a line and across a page, and checks by hand the
training and bypass decisions of loads of each granule, before and after a
whole store to the high granule and after another store takes the entry 128
SSNs on.

The verify testbench runs a program of loads and stores through a model of C4
to C8, an L1 with misses and fills, an SB that drains at random and the SVW
tables. The correct value of every load comes from one in-order pass over the
program, so a verdict is right only if verify rebuilt memory from L1, the SB
and the older stores in flight. Flushes refetch from the load as the commit
pipeline does, and interrupts and faults stop younger stores in C7. Split
stores take both store lanes with their two granules, and the expected
training view comes from the halves each store wrote. Its
``split_store_loads`` program runs loads of either granule behind a split
store within a line, across a line and across a page, bypassing and reading
the cache, with the store still in flight or already in the tables and with
the SSN count wrapping. In ``random_event_marks`` the testbench places the
older event mark next to the loads in C4 in 40% of the cycles and checks that
exactly the cache-reading loads at or before it re-execute with
``OBL_REEXEC_AGED``.

The rename testbench runs ``obl_evt_mark`` beside the rename units, at the
product block size and at blocks of 2^6 and 2^2 reports, against a model that counts
the block starts before each op's rename. In every cycle it checks, for every
op in the ROB, that the op is aged exactly when two block starts have been
registered since the cycle it was renamed in, through squashes, flushes,
retires and a reset in mid-traffic.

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
distance, confidence and a delay-only bit, plus a round-robin victim pointer.
That is 94 bits, which still fits the three 32-bit macro columns the 90 bits
without the delay-only bits already needed, so the extra bits cost no RAM. The
path-sensitive table XORs the set index with folded history bits and the tag
with history bits. A lookup reads in RN0 and compares tags in RN1. A reset
sweep clears the valid bits in 512 cycles.

Training requests come from C8. The commit pipeline forms each request in C7
from the verdict, which carries the SSBF value of the load's granule seen in
C4 and whether the store address log (read with that SSN in C5) shows the
store writing the granule. The distance is the load's ``SSN_at_load`` minus
that SSBF value, and only distances up to 127 count as a dependence.

The specification trains with SSN_commit minus SSBF[address], and this is
the same number. At the point where the load commits in program order,
every older store has committed and no younger one has, so SSN_commit then
equals the SSN of the youngest older store, which is exactly what
``SSN_at_load`` records at rename. The C4 view already includes the older
stores of the group and those in C5 to C7 through forwarding, so its SSBF
value is the entry as it stands once every older store has written it. We
use ``SSN_at_load`` because it travels with the load, while the SSN_commit
register lags the stores that retire in the load's own group.

Training and delay
~~~~~~~~~~~~~~~~~~

The job of an entry is to keep a load that has been caught waiting long
enough, and to let it bypass only when its store never moves. We use these
rules, in both tables alike:

* When distances disagree, the entry keeps the smaller one. A delayed load
  then waits for the youngest store that has ever conflicted with it. Stores
  drain in order, so every older store has drained too, and the load can
  neither misspeculate on a farther store nor be re-executed for one (its
  SSBF entry is not newer than the ``ref_ssn`` it records after the wait).
* A dependence at the entry's distance raises the confidence, and anything
  else sets it to 0. Rename bypasses only at 3, after three confirmations in a
  row. Below that, a prediction of an in-flight store delays the load.
* A wrong bypass sets the delay-only bit. The entry keeps its distance and
  delays its load from then on, but never bypasses again. A correct bypass
  sends no request, because it can only confirm a saturated entry.
* An entry is never dropped by training. Only an allocation into a full set
  replaces one.

The reason for each rule is a load whose forwarding store moves. In
``histogram`` the load of a bin reads the store of the previous iteration
(distance 3) during a run of equal samples and a far store otherwise, and in
``stack_spill`` the fill of ``ra`` in ``tree`` reads its own spill at
distance 0 after a leaf and at 10, 30 or 70 after one, two or three levels of
calls. With the previous rules (replace the distance, clear the confidence,
drop the entry after a wrong bypass at 0) such a load went from normal to
delayed to bypass and misspeculated again on every turn. A run of six equal
samples still saturates the confidence of the histogram loads, and the
seventh sample bypasses from the wrong bin once, which is why a wrong bypass
ends the bypassing of that entry for good. In ``struct_copy`` the narrow
loads of a union read other bytes of the doubleword stored just before them,
which rename cannot see from the immediates, and the same bit stops them after
one misspeculation instead of one in every four passes.

Path-sensitive table
~~~~~~~~~~~~~~~~~~~~

The 16 history bits are the taken and not-taken outcomes of the last 16
conditional branches, as the core gives them with each op. Jumps, calls and
returns do not enter. When both tables hit, the path-sensitive hit is used if
its confidence is 3 or its distance is smaller, and the path-insensitive hit
otherwise. The path-insensitive entry holds the nearest store seen on any
path, so an unsaturated path-sensitive entry with a farther store must not
override it. A saturated one has seen its distance three times in a row on
its own path, which is what lets a load bypass on one call path and delay on
another.

History cannot separate every path. In ``tree`` the only conditional branch
is the depth test, so the fill of ``ra`` in the second leaf below a node and
the fill in that node itself follow the same 16 outcomes: the leaf's own
``beqz`` is the last branch before both. Of the 29 histories seen at that
fill, 14 lead to more than one distance, and no hash of the history bits can
tell them apart. For those the path-insensitive entry keeps the load delayed
on distance 0, which is safe. A first leaf is reached after its parent's
``beqz`` falls through and its own is taken, so its histories end in a
different pair of bits and can saturate on distance 0 in their own entries.
We kept the hash, because the collisions come from the history itself.

RAM ports
~~~~~~~~~

Rename never waits for the tables. A training request is a read-modify-write
of one set, because the fakeram macros have no write mask. The queue head
reads its set, the next cycle computes the new row, and a changed row is
written to all three copies in one cycle, so the copies never differ. One
request is in flight at a time, so a read always sees every earlier write.

The read takes a copy that no lookup uses, or rides on a lookup of the same
set. The write goes ahead when every lookup of its cycle reads the same set,
and those lookups get the new row, which stays in its register for that
cycle. When lookups keep the ports busy for 4 cycles (``PRED_STEAL_WAIT``),
the read takes copy 2 and the write takes all three copies anyway. Each
lookup that loses its copy returns a hit with distance 0 and confidence 0, so
its load is delayed on the youngest older store, which can cost time but
never a misspeculation. A request is therefore done within 11 cycles of
reaching the head and costs at most 4 lookups per table.

Loop code keeps loads of the trained set in flight, so most reads ride on a
lookup and most writes find a cycle with no other set. In the 3-load groups
of ``rename_throughput_warm`` the loads bypass correctly and send no request
at all, apart from the one delayed load in twelve.

Requests queue eight deep per table. A full queue drops the new request
instead of stalling rename, except the request of a misspeculating load,
which replaces the youngest queued one. Four entries were not enough. With
them, each table dropped about 340 requests during the bursts of fills in
stack_spill, which misspeculated 12 times, and with eight it dropped about 100
and misspeculated 7 times. The misspeculations are those of the kernel report
(``top/kernel`` seed 1) of an earlier tree. The drops were counted there by
temporary counters that this tree does not have, so no make target
measures them now. The four
extra entries cost 240 flops over both tables. After a
flush, rename stalls until both queues are empty (at most 24 cycles, because
no lookup competes then), so a refetched load sees the training of the load
that misspeculated.

The load pipe needed no change for these rules. A delayed load already waits
until ``SSN_drained`` reaches its ``pred_ssn`` and records ``ref_ssn`` after
the wait, which is exactly what the nearest-store rule relies on.

Results
~~~~~~~

The kernel figures come from ``make test SUITES=top`` after ``make kernels``
(runs ``top/kernel`` seeds 1 to 4). The targets are under 30 misspeculations
per 10,000 committed loads and at most 5% of loads re-executed.

==============  ==============  ================  ============  =============
Kernel          Loads           Misspeculations   Per 10,000    Re-executed
==============  ==============  ================  ============  =============
stack_spill     4,622           9                 19.5          0.54%
struct_copy     6,631           11                16.6          0.45%
pointer_chase   8,193           0                 0.0           0.00%
histogram       8,539           12                14.1          0.47%
==============  ==============  ================  ============  =============

The re-executed column counts every load that read the commit port, so it
includes the loads performed at commit after each misspeculation. Before
refetched loads were performed at commit, stack_spill had 7
misspeculations and the columns read 0.22%, 0.26% and 0.27%.

With the previous rules the same runs gave 192.6 per 10,000 for stack_spill
and 326.7 per 10,000 with 11.64% re-executed for histogram. Most of that
re-execution was ours: a histogram load read the cache while the store to
its bin had not drained, so the SSBF term sent it to re-execution. Delayed
until that store has drained, it is no longer re-executed. Most of the
misspeculations that remain are the first instance of each load with a store
in flight, which no predictor can see coming, and one wrong bypass for each
entry that becomes delay-only.

In ``rename_throughput_warm`` (``make test``) rename took all 3,000 groups
of 3 loads and 2 stores that were offered, with no refusal, and every measured load retired
with a prediction.

Timing after synthesis (``make synth-unit UNIT=obl_bypass_pred``, slow
corner, 2.5 ns) gave a worst slack of 137 ps, on the RN0 path from the
group's op kinds through the load slot select and the set compare to the RAM
enable. The RN1 results leave the predictor 944 ps after the clock edge, so
rename has about 1.5 ns for the SRQ index, the SRQ read and ``pred_ssn``
before RN2. ``make synth`` times that path in the stitched design (see
Synthesis and timing).

Registers
---------

``obl_csr`` holds ``CTRL``, a read-only ``STATUS`` (SSN_commit,
SSN_drained and the event count) and sixteen 64-bit event counters, which
software sees through ``sw/obl_regs.h``. Counters add the per-cycle event
counts of the units while ``COUNT_ENABLE`` is set.

Synthesis and timing
--------------------

We synthesize for ASAP7 with the OpenROAD flow scripts and time the netlist
before placement at the slow corner (WC) against the 2.5 ns clock. The
settings are in ``syn/config.mk`` and the timing script is
``syn/timing.tcl``. Setup is timed at register data pins, macro inputs and
outputs. The asynchronous reset is one unbuffered net before placement, so
the script then takes every reset net as ideal (its load set to zero, since
OpenSTA ignores ``set_ideal_network``) and times recovery at every reset pin.
Removal is printed but not gated, because the ideal net leaves out the delay
of the buffer tree that layout builds, which is what removal needs.

===================================  ===========================================
Target                               Result
===================================  ===========================================
``make synth``                       The units side by side, then the top with
                                     every unit left empty, and the stitched
                                     netlist timed as a whole
``make synth-unit UNIT=obl_svw``     One module as top (``UNIT=obl_top`` runs
                                     the whole design through the flow at once)
===================================  ===========================================

Both print cells, flops, area and worst slack, the ten worst endpoints with
their logic depth, and the worst endpoint of each instance and of the 30
worst register families. ``RTL_ROOT`` names a folder whose ``rtl/`` is
synthesized instead of the working tree's, for example a snapshot taken with
``git archive``. A unit run keeps the port constraints of the top, so every
input arrives 500 ps after the clock edge and every output is needed 500 ps
before the next one. A unit's slack at its ports is therefore an estimate,
and only ``make synth`` times the paths that cross units.

Technology mapping with ABC's speed script is the slow step, and its run time
grows faster than the netlist. One flow run over the whole design, with every
large module mapped on its own (``SYNTH_HIERARCHICAL``), was still mapping
``obl_share_counters`` when it reached the one-hour limit. So ``make synth``
maps each unit in a run of its own, four at a time, and the longest of them
sets the wall time.

Two modules dominate the mapping. The SSBF gives ``obl_svw`` 16,384 of its
28,561 flops and makes it the largest unit, mapped in one ABC run of 19 CPU
minutes. The sharing counters gave ABC 168,563 gates in one run, which was
stopped unfinished after 10 CPU minutes. We changed the counters in two
steps, with the same behaviour at the ports:

* A checkpoint saves ``renamed`` as it stood before the rename group, and
  beside it the tags of the group's bypasses that are older than its branch.
  A restore adds those back. Before, each of the 3,072 checkpoint counters
  had its own adder. ABC's input went down to 127,631 gates, still in one run.
* The counters sit in twelve groups of 32 registers (``obl_share_group``).
  Each group is mapped on its own, and the unit now takes 24 minutes on the
  loaded machine (703 s of CPU time).

The figures below come from ``make synth-unit`` on the RTL of an earlier
tree, with the sharing counters in ``obl_bypass_rename`` taken from the
working tree of that time, already grouped as above. The wall times were taken with the machine shared
by other jobs, so the CPU time in parentheses is the better guide. All units
but ``obl_bypass_rename`` and ``obl_share_counters`` were mapped flat, before
``SYNTH_HIERARCHICAL`` was set.

==================  =======  ======  ==========  ===========  ===============
Unit                Cells    Flops   Area (um2)  Worst slack  Synthesis (CPU)
==================  =======  ======  ==========  ===========  ===============
obl_ssn_alloc         2,602     160         303    +847.8 ps  160 s (37 s)
obl_bypass_pred       8,430     561      13,386    +482.7 ps  134 s (54 s)
obl_bypass_rename   206,545  17,418      25,171    +229.9 ps  1,087 s (930 s)
obl_share_counters  171,857  13,376      20,695    +474.5 ps  1,454 s (703 s)
obl_load_pipe        15,448   1,582       1,950    +616.5 ps  245 s (84 s)
obl_commit_pipe      39,969   9,283       6,147    +888.5 ps  353 s (141 s)
obl_store_buffer     31,840   2,411       3,739  +1,083.7 ps  794 s (218 s)
obl_svw             279,326  28,561      33,670    +821.7 ps  3,209 s (1,138 s)
obl_verify           18,396   2,061       2,425    +565.9 ps  354 s (103 s)
obl_csr               6,694     836         907  +1,486.1 ps  76 s (57 s)
obl_top (stitched)  609,255  62,911      87,957    -398.7 ps  from the units
top, C4 filter      611,877  62,695      88,039    +186.3 ps  from the units
==================  =======  ======  ==========  ===========  ===============

The last row is the stitched run with the verify filter moved to C4,
described below. For it ``obl_verify`` (19,031 cells, 1,771 flops,
+766.1 ps) and ``obl_commit_pipe`` (41,956 cells, 9,357 flops, +723.5 ps)
were synthesized again with ``SYNTH_HIERARCHICAL`` set. The RTL of the
commit pipeline is the same as in its row above, which was mapped flat.

The area of ``obl_bypass_pred`` includes its ``fakeram7_256x32`` macros.
``obl_share_counters`` is also counted inside ``obl_bypass_rename``, and its
own row was measured before the zero test below, which the rename row has.

The first run of ``obl_bypass_rename`` missed by 230.7 ps, 60 gates deep, from
the RN2 decision (``rn2_probe_q``) through the counter read
(``query_live``), the allocation valids, the ``released`` copy of each
register and its zero test to ``free_tag``. The zero test that decides a
release and an orphan now leaves out this cycle's allocations. An allocated
register is never released in the same cycle (``a_alloc_not_released`` in
the checker), so the outcome is the same.

In the stitched design of that tree, 11 endpoints missed, and every one of
them started at verify's C5 view (``view_c5_q``). The worst was
``u_share_counters/free_tag`` at -398.7 ps, 59 gates deep, and
``u_ssn_alloc/ckpt_ssn_q`` followed at -59.9 ps. The path went through the
filter and the C5 wait and grant logic of ``obl_verify_port`` into
``ver_cmt_hold`` (about 1,000 ps, 19 gates), then through
``obl_commit_retire``, where the hold gates the C8 flush and the releases
without a flop (``flush_now = flush_raw && !ver_cmt_hold``). So
``cmt_all_flush_c8`` and ``cmt_ren_release_c8`` reached rename 1,400 ps into
the cycle, where a unit run assumes 500 ps.

The filter now runs in C4 (see the verify pipeline above). We measured that
change on the same tree, with ``obl_verify`` and ``obl_commit_pipe``
synthesized again and every other unit netlist reused from the run above
(``make synth SYNTH_REUSE=1`` with ``RTL_ROOT`` naming the snapshot). The
stitched design then has no failing endpoint and a worst slack of +186.3 ps
(611,877 cells, 62,695 flops, 88,039 um2). The worst path now runs from the
SB head pointer (``u_store_buffer/head_q``) to the ``renamed`` counters of
``obl_share_group``, 49 gates deep. The endpoints that were long before have
these margins:

==================================  ================================  =========
Endpoint                            Worst start                       Slack
==================================  ================================  =========
``renamed_q`` (sharing counters)    ``u_store_buffer/head_q``         +186.3 ps
``free_tag``                        ``filter_need_c5_q`` (verify)     +320.7 ps
``lsu_core_rename_result_rn2``      ``u_store_buffer/head_q``         +368.4 ps
``u_store_buffer/entry_q``          ``u_verify/load_q``               +379.6 ps
``u_ssn_alloc/ckpt_ssn_q``          ``core_lsu_rename_group_rn0``     +445.6 ps
``ce_in`` of a predictor macro      ``core_lsu_rename_group_rn0``     +482.7 ps
``u_srq/entry_q``                   ``core_lsu_rename_group_rn0``     +572.1 ps
``u_verify``, every endpoint        ``tlb_lsu_commit_resp_c4``        +617.1 ps
``u_ssbf.ssn_q``                    ``u_verify/load_q``               +660.6 ps
==================================  ================================  =========

The report lists the 30 worst register families only, and neither
``rn1_slot_q`` of the predictor nor ``rn1_load_slot_q`` of rename is among
them, so both have more than +607.1 ps. The snapshot has no re-execution
cause yet, so its register holds the filter's need bit
(``filter_need_c5_q``) where this tree keeps the cause. The run did not
include the RTL changes made to other units since that tree.

A later full ``make synth``, still of an earlier tree than this one and with
all nine units synthesized again, had no failing endpoint and a worst slack
of +107.9 ps (680,569 cells, 65,780 flops, 96,059 um2). Its worst path still
ran from the SB head pointer to the ``renamed`` counters, then 51 gates deep,
and its other long endpoints had the margins below. The two chains from the
``u_csr`` control bits have been cut since. The latest ``make synth`` run,
with the chains that are still short, is given in the README (Synthesis).

==================================  ================================  =========
Endpoint                            Worst start                       Slack
==================================  ================================  =========
``ce_in`` of a predictor macro      ``core_lsu_rename_group_rn0``     +137.0 ps
``u_store_buffer/entry_q``          ``u_csr`` control bits            +248.8 ps
``lsu_core_rename_result_rn2``      ``u_store_buffer/head_q``         +263.1 ps
``free_tag``                        ``u_commit_pipe/load_tail_q``     +302.3 ps
``u_ssbf.ssn_q``                    ``u_csr`` control bits            +364.3 ps
``filter_cause_c5_q`` (verify)      ``tlb_lsu_commit_resp_c4``        +400.7 ps
``u_ssn_alloc/ckpt_ssn_q``          ``core_lsu_rename_group_rn0``     +464.4 ps
``u_srq/entry_q``                   ``core_lsu_rename_group_rn0``     +587.2 ps
==================================  ================================  =========
