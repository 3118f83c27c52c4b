Oberlin-LSU interface specification
===================================

Oberlin-LSU orders the memory operations of one out-of-order RV64 core
without a store queue or a load queue. Loads are renamed in three stages
(RN0 to RN2), read the data cache out of order in two load pipes (LD0 to
LD3), and are verified before they retire. Stores never execute out of order.
Every op passes the in-order commit pipeline (C1 to C8), where stores compute
their addresses and enter the committed-store buffer (SB), and where loads are
checked against the store vulnerability window (SVW) tables or re-executed.

This page is what the neighbours see: ports, cycle timing, registers, errors
and the outcome wherever two requests meet. The parameters and every struct
named here are defined in ``rtl/obl_pkg.sv``. All ports are synchronous to
``clk_i``. A struct's ``valid`` field qualifies the rest of it.

Conventions
-----------

Cycle numbers are relative. "In cycle t" means the value is on the port
between the rising edge that starts cycle t and the one that ends it. A
handshake transfers when ``valid`` and the matching ready are both high at the
edge that ends the cycle. ``valid`` never depends on the ready of the same
port.

ROB ids are 9 bits: the 8-bit ROB index and a wrap bit. Op ``a`` is older than
op ``b`` when ``(b - a) mod 512`` is between 1 and 255 (``obl_rob_older``).
Sequence numbers (SSNs) and event counts are 16 bits and compared by the sign
of their difference (``obl_ssn_newer``).

Sizes are encoded as log2 of the byte count (``OBL_SIZE_B`` = 1 byte to
``OBL_SIZE_D`` = 8 bytes). A granule is 8 aligned bytes and a line is 64.

Parameters
----------

=========================  =======  ==========================================
Name                       Value    Meaning
=========================  =======  ==========================================
``RENAME_WIDTH``           6        Ops per rename group, at most 3 loads
                                    (LR counts) and 2 stores (SC, AMO count)
``COMMIT_WIDTH``           6        Ops entering C1 per cycle
``COMMIT_LOAD_LANES``      2        Granule accesses of loads per commit group
``COMMIT_STORE_LANES``     2        Granule accesses of stores per commit group
``LOAD_PIPES``             2        Out-of-order load pipes
``ROB_ENTRIES``            256      Window
``PREG_COUNT``             384      Physical registers, integer and FP
``CKPT_COUNT``             8        Branch checkpoints
``SSN_W``                  16       Store sequence number width
``SRQ_ENTRIES``            96       In-flight stores between rename and retire
``SB_ENTRIES``             16       Committed-store buffer entries
``SSBF_ENTRIES``           1024     SSBF entries
``STAMP_SETS``             32       Coherence stamp sets
``STAMP_WAYS``             4        Lines held in each stamp set
``STAMP_TAG_W``            10       Stamp tag bits
``SWEEP_PERIOD_W``         13       A wrap sweep starts every 2^13 SSNs or
                                    reports
``SWEEP_LIMIT_W``          12       Stores or reports a sweep may let pass
                                    before it holds them
``SAL_ENTRIES``            128      Store address log entries
``PA_W``                   56       Physical address width
=========================  =======  ==========================================

``SSBF_ENTRIES``, ``SAL_ENTRIES`` and ``STAMP_SETS`` are also parameters of
``obl_top``, so the SVW tables can be built smaller, each a power of two no
larger than the value above. Their indexes and wrap sweeps follow the sizes,
and the rest of this page quotes them at the values above:

=======================  ===========================  =========  ===============
Field                    Bits                         Default    Sweep steps
=======================  ===========================  =========  ===============
SSBF index               PA[2+log2 SSBF_ENTRIES:3]    PA[12:3]   SSBF_ENTRIES/8
Store address log index  SSN[log2 SAL_ENTRIES-1:0]    SSN[6:0]   SAL_ENTRIES
Stamp set                PA[5+log2 STAMP_SETS:6]      PA[10:6]   STAMP_SETS
Stamp tag                PA[55:6+log2 STAMP_SETS]     PA[55:11]
                         folded by XOR into 10 bits
=======================  ===========================  =========  ===============

The tag is always folded from the line bits above the set, so at
``STAMP_SETS`` = 4 it is PA[55:8] folded, not PA[55:11].

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

=====================  ===  ===================================================
Port                   Dir  Meaning
=====================  ===  ===================================================
``clk_i``              in   Core clock, 400 MHz
``rst_ni``             in   Asynchronous reset, active low. Release is
                            synchronized inside the block by two flops.
=====================  ===  ===================================================

Rename
~~~~~~

====================================  ===  ===================================
Port                                  Dir  Meaning
====================================  ===  ===================================
``core_lsu_rename_valid_rn0``         in   A rename group is presented
``core_lsu_rename_group_rn0``         in   ``obl_rename_op_t`` x 6, in program
                                           order, valid ops first
``lsu_core_rename_ready_rn0``         out  The engine takes the group
``lsu_core_rename_result_rn2``        out  ``obl_rename_result_t`` x 6, two
                                           cycles after the group was taken
``lsu_core_free``                     out  ``obl_free_t`` x 8, tags returned
                                           to the free list
====================================  ===  ===================================

A group taken in cycle t (RN0) returns its results in cycle t + 2 (RN2), one
result per op slot, with ``valid`` equal to the op's ``valid``. The result
holds the ROB payload (``obl_rob_payload_t``) that the ROB stores for the op
and presents back at commit, and the load outcome:

=========================  ===================================================
Outcome                    Meaning for the rename map and scheduler
=========================  ===================================================
``OBL_OUTCOME_NORMAL``     The load is issued to a load pipe and reads L1
``OBL_OUTCOME_DELAYED``    Issued with ``delayed`` set and ``pred_ssn``. It
                           reads L1 once store ``pred_ssn`` has drained.
``OBL_OUTCOME_DIRECT``     The destination is mapped to ``bypass_tag`` (or to
                           the data tag of the store in slot ``bypass_slot``
                           of the same group when ``bypass_in_group``). No new
                           tag is used and the load is not issued. The load's
                           consumers wake with the store's data producer.
``OBL_OUTCOME_EXTRACT``    An extract op is issued with ``src_tag`` =
                           ``bypass_tag``, ``extract_shift`` =
                           ``payload.bypass_shift``, and the load's size and
                           sign. It writes the load's own new destination tag.
=========================  ===================================================

Loads are predicted by the bypass predictor (see "Bypass predictor" below).
A load without a prediction, an LR, a load without a destination register,
and every load while ``PRED_ENABLE`` is clear take ``OBL_OUTCOME_NORMAL``.

The payload fields filled by the engine are:

==================  ===========================================================
Field               Value
==================  ===========================================================
``ssn``             For a store, SC or AMO: its SSN. For any other op: the SSN
                    of the youngest older store (``SSN_at_load``).
``outcome``         As above. ``OBL_OUTCOME_NORMAL`` for ops that are not loads.
``pred_ssn``        Predicted forwarding store, ``SSN_at_load - distance``
``bypass_shift``    The load's byte offset minus the store's
``extract_valid``   An extract bypass holds a counted reference to
``extract_tag``     ``extract_tag``, released when the load retires
==================  ===========================================================

For a direct bypass, ``dest_tag`` holds the store's data tag (``bypass_tag``),
because that register now holds the load's value. The rename op's own
``dest_tag`` is not used, and the core returns it to its own free list. The
other payload fields are copied from the rename op. ``pred_ssn`` is 0 for a
load without a prediction, an LR, a load without a destination register and
every load while ``PRED_ENABLE`` is clear, and ``bypass_shift``,
``bypass_in_group``, ``bypass_slot`` and ``bypass_tag`` are 0 unless the
outcome is a bypass. ``bypass_tag`` is valid also when ``bypass_in_group`` is
set.

The rename map applies the RN2 results of a group before it maps the sources
and previous tags of any younger op. An op that reads or overwrites the
destination register of a load whose outcome has not arrived waits in the
rename map until it has. LR is never predicted, and a bypass is declined
(the load is delayed) when the store's data register would be held by more
than 7 references.

SSNs are given in order: the first store after reset gets SSN 1, and each
store, SC or AMO of a group gets the next number in slot order. A branch op
(``ckpt_valid``) saves the SSN state and the SRQ tail as they stand after every
op of its own slot and of older slots in the group.

The ready is low in reset, during the predictor's reset sweep (the 512 cycles
that start with the synchronized release, so that rename ready is first high
514 cycles after the cycle in which ``rst_ni`` rises), in a cycle with a
branch squash or a full flush, when the SRQ cannot hold
the stores of the group together with the stores of the groups in RN1 and
RN2, and while the predictor stalls rename. The predictor stalls rename only
after a flush, until the training requests queued before it are written (at
most 24 cycles), so that a refetched load sees its own training. An op slot
that is not valid is ignored. A group is either taken whole or not at all.

A register can be shared: a direct bypass maps the load's destination onto
the store's data register, and an extract bypass holds the store's data
register as its source until the load retires. A tag is returned on
``lsu_core_free`` exactly once, when its last reference is gone. When that
happens at a retire, entry j of ``lsu_core_free`` in cycle t + 1 returns the
tag of entry j of the retire's releases in cycle t (the previous tag of the
op in position j, or for j of 6 and 7 the extract source of load lane j - 6),
and when several entries release one tag in a cycle, the highest returns it.
The commit pipeline also reports each retiring direct-bypass load, so its
reference counts as committed. A tag whose last reference is removed by a
squash or a flush (a discarded bypass) is returned later, at most two per
cycle, in entries whose release was not valid in the previous cycle. When a
retire and a flush in the same cycle remove the last references of a tag, it
is returned in the next cycle as a release, on the highest entry that
released it.

``lsu_core_free`` carries only released tags and the tags of discarded
bypasses. The destination tags that the core allocated to ops that a squash
or a flush discards are returned by the core itself.

Bypass predictor
~~~~~~~~~~~~~~~~

The predictor looks up the first three loads of every presented rename group
in two 2,048-entry, 4-way tables. The path-insensitive table uses set
PC[10:2] and tag {PC[21:11], PC[1]}. The path-sensitive table uses set
PC[10:2] XOR H[8:0] XOR H[15:9] and the same tag XOR H[15:4], where H is the
op's 16-bit history. A hit gives a store distance and a confidence. When both
tables hit, the path-sensitive hit is used if its confidence is 3 or its
distance is smaller, and the path-insensitive hit otherwise. Rename bypasses
only with a confidence of 3, so every other prediction of an in-flight store
makes the load delayed.

The outcome of a predicted load is the first row that applies, where
``pred_ssn`` is ``SSN_at_load - distance`` and offsets are the low three bits
of the immediates:

==========================================================  ===================
Case                                                        Outcome
==========================================================  ===================
``pred_ssn`` not newer than SSN_drained                     Normal
``pred_ssn`` not newer than SSN_commit (not drained)        Delayed
Confidence below 3                                          Delayed
The store is an SC or AMO                                   Delayed
Load and store use different register files                 Delayed
Load or store offset not a multiple of its size             Delayed
Load bytes not inside the store's bytes                     Delayed
FP load narrower than 8 bytes                               Delayed
Store's data register already held by 7 references          Delayed
8-byte load                                                 Direct
Narrower load                                               Extract
==========================================================  ===================

SSN_drained in the first row is the value of the cycle before RN2, while
SSN_commit is that of the RN2 cycle. A load whose store drained in the cycle
before RN2 is therefore delayed, not normal. A narrow store with a wider load
always falls in the row of bytes outside the store. The reference count
includes the mapping of the store's data register itself and the earlier
loads of the same group that take the register.

The commit pipeline sends a training request for every load (not LR) with a
destination register that retires, and for a load flushed with
``OBL_FLUSH_MISSPEC``, in its C8 cycle. Its distance is the load's
``SSN_at_load`` minus the SSBF value of its granule seen in C4, and it counts
as a dependence when the store address log shows that store writing a byte
of the load in the load's granule (either half of a split store) and the
distance is at most 127. A load that crosses a granule trains from its low
granule: the distance takes the SSBF value of the low granule, and only the
load's bytes in that granule count for the dependence. A correct bypass is a
bypassed load whose verdict is not a mismatch, and a wrong bypass is one
whose verdict is a mismatch. Both tables are trained the same way:

==================================================  ===========================
Case (first match)                                  Update
==================================================  ===========================
Correct bypass                                      None
Dependence and no entry                             Entry allocated with the
                                                    distance, confidence 0
Dependence with a smaller distance than the entry   Distance replaced,
                                                    confidence set to 0
Wrong bypass and an entry                           Confidence set to 0, entry
                                                    made delay-only
Dependence with a larger distance than the entry    Confidence set to 0
Dependence with the same distance                   Confidence raised by one,
                                                    up to 3
==================================================  ===========================

A wrong bypass whose dependence has a smaller distance also makes the entry
delay-only. A delay-only entry reports confidence 0, so it keeps delaying its
load but never bypasses again. Entries are never invalidated by training. A
new entry takes the lowest invalid way, otherwise the way named by the set's
round-robin pointer, which only an allocation into a full set advances.

Requests wait in an 8-entry queue per table. A request that finds its queue
full is dropped, except the request of a misspeculating load, which is always
kept. A request needs a read and, when the set changes, a write of all three
RAM copies, and it takes RAM ports that lookups do not use. When lookups keep
those ports busy for 4 cycles, it takes them anyway, and a lookup that loses
its port returns a hit with distance 0 and confidence 0, so its load is
delayed on the youngest older store. A lookup of the set being written in the
same cycle sees the new entry.

Each queue applies its requests in program order, one at a time. A request
waits at most 4 cycles for its read and 4 for its write, so it is applied at
most 11 cycles after the request ahead of it, or after its C8 cycle when the
queue was empty. At most 7 requests are ahead of it, so every queued request
is applied within 88 cycles of its C8 cycle.

Branch squash, flush and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ===  ==============================================
Port                       Dir  Meaning
=========================  ===  ==============================================
``core_lsu_squash``        in   ``obl_squash_t``: branch ``rob_id`` resolved
                                wrong, restore checkpoint ``ckpt_id``
``core_lsu_irq``           in   Interrupt request, level
``lsu_core_flush_c8``      out  ``obl_flush_t``: full flush from ``rob_id``
=========================  ===  ==============================================

A branch squash is valid for one cycle. Every op younger than ``rob_id`` is
discarded: groups in RN0 to RN2 produce no result, loads and extract ops in
the load pipes produce no DTLB or L1 request, wake-up, write, replay or completion from
the squash cycle on, and the SSN state and SRQ are restored from the checkpoint. A squash
never reaches the commit pipeline, whose ops are all older than any
unresolved branch. The core must not present a rename group in the squash
cycle. The squashed branch must already have its rename result, because parts
of its checkpoint are written after RN0 (the SSN state in RN1 and the sharing
counters in RN2).

A full flush is raised by the engine at C8, valid for one cycle. The op
``rob_id`` and everything younger is discarded everywhere, including the
engine's own RN, LD and C1 to C7 stages. The core must discard the same ops,
refetch from ``redirect_pc``, and present no rename group and no commit ops in
the flush cycle. The SB keeps its entries. SSN_rename is set to SSN_commit as
it stands after the ops that retire in the flush cycle.

==========================  ==================================================
Cause                       When
==========================  ==================================================
``OBL_FLUSH_MISSPEC``       A verified load's re-executed value differs.
                            ``redirect_pc`` is the load's PC. The refetched
                            load is performed at commit.
``OBL_FLUSH_REEXEC``        A re-execution missed L1 and the load was not the
                            oldest op in the commit pipeline. The refetched
                            load is performed at commit.
``OBL_FLUSH_TLB_MISS``      A commit DTLB lookup missed and the op was not the
                            oldest op in the commit pipeline
``OBL_FLUSH_EXCEPTION``     Fault of the op ``rob_id`` (``exc_cause``,
                            ``exc_tval`` = faulting virtual address, or the
                            op's own ``exc_cause`` from the ROB)
``OBL_FLUSH_INTERRUPT``     ``core_lsu_irq`` was taken before op ``rob_id``
==========================  ==================================================

An interrupt is taken between C7 and C8. When ``core_lsu_irq`` is high, the
group in C7 performs no store-buffer, SSBF or log write, and in the next cycle
it is flushed from its first op with ``OBL_FLUSH_INTERRUPT``. The interrupt is
not taken while C7 is empty or holds an LR, SC, AMO or a load with
``deferred``, in a held cycle, or in a cycle in which C8 flushes.

Scheduler
~~~~~~~~~

=============================  ===  ==========================================
Port                           Dir  Meaning
=============================  ===  ==========================================
``core_lsu_issue_ld0``         in   ``obl_issue_t`` per pipe
``lsu_core_issue_ready_ld0``   out  The pipe takes an issue this cycle
``lsu_core_wakeup_ld2``        out  Destination tag readable two cycles later
``lsu_core_replay_ld2``        out  The op must be issued again later
``lsu_core_complete_ld3``      out  ``obl_complete_t`` for the ROB
=============================  ===  ==========================================

An op issued in cycle t passes LD1 in t + 1, LD2 in t + 2 and LD3 in t + 3.
On an L1 hit it writes its register in t + 3, and its wake-up in t + 2 lets a
dependent op issue in t + 4. This is the 4-cycle load-to-use latency. An
extract op reads its source register instead of L1 and has the same timing.
A load that crosses a granule takes one cycle more (see Split loads). A load
without a destination register is issued like any load and writes its
``dest_tag``, so the core gives it a tag that nothing reads.

In LD2 a load either wakes up its destination, replays, or faults:

===============  =============================================================
Result           Condition
===============  =============================================================
Hit              DTLB hit without fault, L1 hit and L1 ``ppn`` equal to the
                 DTLB ``ppn``. Wake-up in LD2, register write and completion
                 in LD3.
Replay           DTLB miss (``OBL_REPLAY_TLB_MISS``) or L1 miss or ``ppn``
                 mismatch (``OBL_REPLAY_L1_MISS``). No write, no completion.
                 The scheduler issues the load again later.
Fault            Page or access fault. Completion in LD3 with ``fault``,
                 ``deferred`` and ``cause``, no write and no wake-up. The
                 fault is taken only at C8 when the commit lookup finds it
                 again. Otherwise the load is performed at commit.
Refetched        Load issued with the refetch id (below). No request, no
                 wake-up, completion in LD3 with ``deferred``.
===============  =============================================================

A completion with ``deferred`` set means the load wrote no register and woke
nothing, so its consumers wake only from its commit write (see "Loads
performed at commit"). A faulting load and a refetched load (below) complete
that way, and every other completion has ``deferred`` clear.

The completion records ``ref_ssn`` (SSN_drained) and ``ref_evt`` (the
coherence event count) as they were in LD1, the cycle the L1 read was issued.
The ROB stores them and ``deferred`` and presents them back at commit.

Refetched loads
~~~~~~~~~~~~~~~

A load flushed for a value mismatch or a re-execution miss is refetched, and
the refetched load is performed at commit instead of reading L1 again, so a
remote write between its L1 read and its commit cannot flush it a second
time. In the cycle after a full flush with ``OBL_FLUSH_MISSPEC`` or
``OBL_FLUSH_REEXEC``, the load pipes hold that flush's ``rob_id`` as the
refetch id. The ROB gives its ids out again from the flush point, so the
refetched load is issued with that id. A full flush of any other cause clears
the refetch id, a new ``OBL_FLUSH_MISSPEC`` or ``OBL_FLUSH_REEXEC`` flush
replaces it, and the completion of the load it names clears it.

A load issued with the refetch id makes no DTLB or L1 request, never parks,
replays or faults, and completes in LD3 with ``deferred`` set and ``fault``
clear, without a wake-up or a register write. It keeps the timing of a hit,
so a load that crosses a granule still takes its two LD1 passes and
completes one cycle later. An extract op issued with the refetch id
completes as usual, and any completion with that id clears it. A branch
squash leaves the refetch id as it is, and reset clears it. ``ref_ssn`` and
``ref_evt`` of a refetched load's completion carry no meaning.

A DTLB miss replays first, a page fault takes precedence over an access
fault, and an L1 miss or ``ppn`` mismatch replays. ``cause`` is meaningful
only with ``fault``.

The loaded value is the ``size`` bytes starting at the access offset, zero or
sign extended by ``is_unsigned``. An FP load narrower than 8 bytes is
NaN-boxed (every bit above its size is one). An extract op applies the same
rule to its source value shifted right by ``extract_shift`` bytes. It never
faults, replays or splits, whatever its shift and size.

Split loads
~~~~~~~~~~~

A load crosses a granule when its offset in the granule plus its size is more
than 8 bytes. Every load that crosses a line or a page crosses a granule. Such
a load passes LD1 of its pipe twice, in consecutive cycles, and each pass
makes its own DTLB lookup and L1 read:

=============  ============  ==================================================
Pass           LD1 cycle     Address sent to the DTLB and L1
=============  ============  ==================================================
Low half       t + 1         The load's address
High half      t + 2         The load's address rounded down to a multiple of
                             8, plus 8
=============  ============  ==================================================

Here t is the cycle the load was issued or left the delayed-load buffer. The
issue ready of the pipe is low in t + 1, so the high half has LD1 to itself.
The low half produces nothing in LD2. The load gives one result, in the LD2
cycle of the high half (t + 3), by the first row that matches:

====  ==============================================  =========================
Row   Condition                                       Result
====  ==============================================  =========================
1     Low half DTLB miss                              Replay,
                                                      ``OBL_REPLAY_TLB_MISS``
2     Low half page or access fault                   Fault with the low half's
                                                      cause
3     High half DTLB miss                             Replay,
                                                      ``OBL_REPLAY_TLB_MISS``
4     High half page or access fault                  Fault with the high
                                                      half's cause
5     L1 miss or ``ppn`` mismatch in either half      Replay,
                                                      ``OBL_REPLAY_L1_MISS``
6     Otherwise                                       Hit
====  ==============================================  =========================

Each half compares its L1 ``ppn`` with its own DTLB ``ppn``, so the halves
may lie on different pages. A hit wakes the destination in t + 3 and writes
the register and completes in t + 4, so a dependent op can issue in t + 5. A
fault completes in t + 4. The value is formed from the upper 8 - offset bytes
of the low granule followed by the lowest bytes of the high granule, then
extended or NaN-boxed like any other load. For example, an ``lw`` at offset 6
takes bytes 6 and 7 of the low granule as its bits 15:0 and bytes 0 and 1 of
the high granule as its bits 31:16.

The completion of a split load records the older of the two passes' SSN_drained
values as ``ref_ssn`` and the older of their event counts as ``ref_evt``, so
the SVW filter sees the earlier of the two L1 reads. The completion carries
no sign that the load was split.

The ready of a pipe is low in cycle t + 1 whenever it took in cycle t, by
issue or from the delayed-load buffer, a load that crosses a granule and that
no squash or flush dropped in cycle t. This holds even when that load parks
in t + 1 or a squash or flush removes it in t + 1, in which case there is no
high-half pass. Loads that do not cross a granule keep the 4-cycle timing and
the full issue rate.

Delayed loads
~~~~~~~~~~~~~

A load issued with ``delayed`` whose ``pred_ssn`` is newer than SSN_drained in
its LD1 cycle makes no DTLB or L1 request and parks in the 8-entry
delayed-load buffer in its LD2 cycle, with its address. A load that crosses a
granule parks once, with its own address, and splits when it comes back.

The buffer is full when all 8 entries are occupied at the start of the
cycle. An entry that leaves or is removed in that cycle still counts as
occupied. A parking load is placed by the first rule that applies:

#. It takes a free entry. Pipe 0 is served first, so when both pipes park
   into the last free entry, pipe 0 gets it.
#. It pushes out the youngest parked load, leaving aside the oldest ready
   one (the load due to leave in that cycle, whether it leaves or not), when
   it is older than that load, and takes its entry. At most one load is
   pushed out per cycle, and when both pipes could push out, only the older
   parking load does.
#. It replays with ``OBL_REPLAY_DLB_FULL``.

A pushed-out load is reported on ``lsu_core_replay_ld2`` of the pipe whose
load took its entry, in the same cycle, with its own ``rob_id`` and
``OBL_REPLAY_DLB_FULL``, and the scheduler issues it again later. When a
squash removes the pushed-out load in that cycle, nothing is reported. Under
these rules the oldest load that has not completed always finds an entry,
because every parked load is younger than it, and once parked it is never
pushed out.

A parked load is ready in the cycle after SSN_drained is no longer older than
its ``pred_ssn``. A load whose store drains in the cycle it parks is ready in
the next cycle. In every cycle with a ready parked load, the oldest ready one
by ROB id leaves, at most one per cycle. It goes to the pipe that did not take
the previous departure since reset (pipe 0 first), unless that pipe's LD1
holds the low half of a split load in that cycle, in which case it goes to
the other pipe. When both pipes hold a low half in LD1, no load leaves in that
cycle. The issue ready of the receiving pipe is low in the departure cycle,
and the load is in that pipe's LD1 in the next cycle. From there it behaves
like a new issue with its saved address and records ``ref_ssn`` and
``ref_evt`` in that LD1 cycle.

A branch squash removes the parked loads younger than its ``rob_id``, and a
full flush removes all of them, in the squash or flush cycle. A removed load
produces nothing afterwards. A load leaving in that cycle that the squash
covers is dropped, and the receiving pipe's ready is still low.

The ready of a pipe is low in reset, for one cycle after the synchronized
reset is released, in any cycle the pipe needs its LD1 slot for a load
leaving the delayed-load buffer, and in the cycle after it took a load that
crosses a granule.

Physical register file
~~~~~~~~~~~~~~~~~~~~~~

=================================  ===  ======================================
Port                               Dir  Meaning
=================================  ===  ======================================
``lsu_prf_load_read_tag_ld0``      out  Source tag of the op in LD0
``prf_lsu_load_read_data_ld1``     in   Its value, one cycle later
``lsu_prf_load_write_ld3``         out  Result write of each pipe
``lsu_prf_commit_read_tag_c1``     out  8 in-order read ports
``prf_lsu_commit_read_data_c2``    in   Their values, one cycle later
``lsu_prf_commit_write``           out  Result of LR, SC, AMO and a load
                                        performed at commit, in the cycle
                                        after the L1 answer that hit
=================================  ===  ======================================

A read returns the value written at or before the edge that starts the read
cycle. Commit read ports are assigned by lane: store lane s reads its base on
port 2s and its data on port 2s + 1, and load lane l reads its base on port
4 + 2l and its own destination register (the value it produced out of order)
on port 5 + 2l. The scheduler treats a commit write as a wake-up of its tag.

ROB
~~~

==============================  ===  =========================================
Port                            Dir  Meaning
==============================  ===  =========================================
``rob_lsu_commit_c1``           in   Up to 6 oldest ops ready to commit, in
                                     order, valid ops first
``lsu_rob_commit_count_c1``     out  How many of them enter C1 this cycle
``lsu_rob_retire_c8``           out  Retire mask and ROB id of the first op
==============================  ===  =========================================

The ROB presents an op once it is ready to commit: a load once it has
completed (or, for a direct bypass, at once), a store at once, any other op
once it has executed. ``exc_valid`` marks an op that faulted outside the
engine. ``deferred`` is that of the load's completion, and 0 for every other
op, a direct bypass included. The valid ops of ``rob_lsu_commit_c1`` carry
consecutive ROB ids, the oldest first, because they are the head of the ROB. The commit pipeline
keeps only the id of the first op of each group and adds the position, and
its checker asserts that the ids are consecutive. The count is computed in the same cycle from the presented ops, and
the ops it covers enter C1 in that cycle. An op that has entered C1 leaves the
ROB only at its retire or at a flush.

Ops enter C1 in order while these hold:

- at most 2 loads (LR included) and 2 stores (SC and AMO included) are in the
  group;
- no serializing op (LR, SC, AMO, a load with ``deferred``, or a FENCE with
  writes in its predecessor set and reads in its successor set) is in C1 to
  C8, and a serializing op enters alone;
- ``sb_cmt_free_count`` is at least the number of store granule accesses in
  C3 to C7, plus the stores in C2, plus the stores of the group (SC and AMO
  included, though they take no entry, and no credit is given for
  coalescing);
- no store, SC or AMO enters while the SVW holds stores for its SSN wrap
  sweep or for the SB span (see SSN and event count wrap), but the ops ahead
  of the first store still may;
- C2 keeps no remainder of a cut group (below);
- no verify hold, C4 stall, flush or reset is in progress.

LR, SC and AMO are presented at once, like stores, and are never issued to
the load pipes.

C1 counts one lane for every load and store, because addresses are only
known in C2. A load or store crosses a granule when its offset in the
granule plus its size is more than 8 bytes, and every access that crosses a
line or a page crosses a granule. In C2 such an access is split into its low
and its high granule, and it takes both lanes of its kind, two DTLB lookups
and, for a store, two SB entries. When the accesses of a group then need
more than 2 load lanes, more than 2 store lanes, or more SB entries than
``sb_cmt_free_count`` minus the store granule accesses in C3 to C7, C2 cuts
the group before the first load or store that does not fit. The ops ahead of
the cut go on to C3. The rest stays in C2 for at least one more cycle (until
its first store fits, when that was the reason) and then goes on as a group
of its own, which may be cut again. A load or store with ``exc_valid`` keeps
the one lane that C1 gave it. It is never split and causes no cut, and a
store with ``exc_valid`` counts as one store granule access against
``sb_cmt_free_count``. Each part retires as a group of its own, in order,
so a retire mask stays contiguous from bit 0 and ``rob_id`` names the first
op of the part.

A load that crosses a granule and has a destination must also be the first
op of its group, so C2 cuts the group before such a load when it is not.

For example, the group ``sd a2,0(s2)``, ``ld a0,8(s0)``, ``sd a3,5(s3)``
(crosses a granule), ``addi``, ``addi`` enters C1 in cycle 0 with enough SB
room. The first store takes store lane 0 and the split store needs two more
store lanes, so C2 cuts the group before the split store in cycle 1. The
first two ops retire in cycle 7, and the other three in cycle 8. No op enters
C1 in cycle 1.

A group that enters C1 in cycle t retires in cycle t + 7 (C8) unless a verify
hold, a C4 stall or a C2 cut ahead of it adds cycles, or a flush discards it.
The retire mask is contiguous from bit 0, and ``rob_id`` is the id of the op
in bit 0.

``fence_pred`` and ``fence_succ`` hold the FENCE sets in instruction bit
order (bit 3 I, bit 2 O, bit 1 R, bit 0 W). O counts as a write and I as a
read. After a serializing FENCE retires, no op enters C1 until a cycle in
which the SB is empty. The count is 0 in the first cycle after the
synchronized reset is released.

An op in C4 is the oldest in the commit pipeline when it is the first op of
its group and C5 to C8 hold no op. C1 to C4 hold while the oldest op waits
for a DTLB hit (see Data TLB) and while an LR, SC, AMO, split load or load
with ``deferred`` waits in C4 (see Fences and atomics and Ordering rules).

For every flush cause ``redirect_pc`` is the PC of op ``rob_id``. For an op's
own ``exc_valid`` the ROB's ``exc_cause`` is copied and ``exc_tval`` is 0.
For causes other than ``OBL_FLUSH_EXCEPTION`` both are 0. For one op the
order is: its own exception, misaligned, DTLB miss, page fault, access fault,
value mismatch, re-execution miss. An interrupt comes before all of them. An
op with ``exc_valid`` makes no DTLB lookup and writes nothing. The two halves
of a split access are ranked together by this order, with the low half first
when both have the same reason. ``exc_tval`` is then the address of the half
that faulted: the op's own address for the low half, and the start of the
high granule (the op's address rounded down to a multiple of 8, plus 8) for
the high half. A value mismatch or re-execution miss of either half counts
as the op's.

Data TLB
~~~~~~~~

==============================  ===  =========================================
Port                            Dir  Meaning
==============================  ===  =========================================
``lsu_tlb_load_req_ld1``        out  Lookup of each load pipe in LD1
``tlb_lsu_load_resp_ld2``       in   Response in the next cycle
``lsu_tlb_commit_req_c3``       out  Lookups of the commit lanes in C3
                                     (ports 0 and 1 load lanes, 2 and 3
                                     store lanes)
``tlb_lsu_commit_resp_c4``      in   Response in the next cycle
==============================  ===  =========================================

The DTLB answers every load-pipe lookup in the next cycle with ``valid``
high. A response with ``hit`` low is a miss: the DTLB walks on its own, and the
request is repeated later. ``page_fault`` and ``access_fault`` are valid only
with ``hit``. A split access makes one lookup per half, on the two ports of
its kind (low half on port 0 or 2, high half on port 1 or 3).

A commit lookup that misses flushes from its op (``OBL_FLUSH_TLB_MISS``) unless
the op is the oldest in the commit pipeline. While the oldest op waits, C1 to
C4 hold. In the cycle after each cycle in which C4 holds (for the oldest op's
DTLB wait, or for an LR, SC, AMO, split load with a destination or load
performed at commit), every lookup of the C4 group that missed in it is
repeated. C1 to C3 hold in each cycle that carries such a repeat, also when C4
moves on, so that C3 makes its own lookup before it enters C4. Another op of
the group is flushed with ``OBL_FLUSH_TLB_MISS`` only when the last answer to
its lookup before the group leaves C4 is a miss. An LR, SC, AMO, split load
with a destination or load with ``deferred`` is never flushed for a miss. It
waits in C4 and its lookup is repeated in every cycle until it hits.

L1 data cache
~~~~~~~~~~~~~

===========================  ===  ============================================
Port                         Dir  Meaning
===========================  ===  ============================================
``lsu_l1_load_req_ld1``      out  Read of each load pipe, virtual address
``l1_lsu_load_resp_ld2``     in   Hit, physical page of the hit line, and the
                                  8-byte granule containing the address
``lsu_l1_commit_req_c5``     out  Commit port: re-execution read, LR, SC, AMO
``l1_lsu_commit_resp_c6``    in   Response in the next cycle
``lsu_l1_drain``             out  Two store-buffer drain writes
``l1_lsu_drain_ready``       in   The L1 takes each drain write
``l1_lsu_event``             in   Invalidation or eviction of one line
``lsu_l1_event_ready``       out  The engine takes the report
===========================  ===  ============================================

The L1 is virtually indexed and physically tagged. It answers every load read
in the next cycle with ``valid`` high, the granule of the hit line and that
line's physical page, which the engine compares with the DTLB. A miss starts
a fill.

The commit port answers every request in the next cycle. ``hit`` low means the
access was not performed and a fill was started. A re-execution read is
``OBL_L1_OP_READ`` with ``OBL_SIZE_D``, ``wdata`` 0 and the granule's address
in ``paddr`` (bits [2:0] clear), and it returns that granule. LR, SC and AMO
requests and what the L1 does for them are described under Fences and atomics.

The engine repeats a commit-port request that missed until it hits (an
oldest load's re-execution, an LR, SC or AMO, a split load's check and a
load performed at commit), and a repeated read of a granule follows the
previous read of that granule by at most three cycles. The L1 must let the
repeated request find its line. When a line filled after a commit-port miss
becomes readable, the L1 holds back every invalidation and eviction of that
line until it has answered a commit-port request to it, or for three
cycles, whichever ends first. Without this rule another core that takes the
line back right after each fill would keep the oldest op from retiring.

While a drain write waits for ready, a younger store can merge into it, so its
mask and data can grow. The L1 performs what is presented at the edge where
it transfers. Data bytes outside the mask of a drain write carry no meaning.

Drain writes are in program order, port 0 older. Port 1 is valid only with
port 0 valid, and ``l1_lsu_drain_ready[1]`` may be high only with
``l1_lsu_drain_ready[0]``. A write is performed at the edge where it
transfers. A read and a drain write of the same bytes in the same cycle: the
read returns the old bytes.

An invalidation (another core writes the line) or an eviction (the line
leaves L1) is reported once. Data changed by another core becomes visible to
reads no earlier than the cycle after its report transferred. While
``lsu_l1_event_ready`` is low, the L1 holds the report and the write behind
it. Two rules bind the L1 and its coherence agent, because the ordering check
relies on every remote write being stamped before it can complete:

- The L1 acknowledges an invalidation to the other core only after the
  engine has taken its report.
- An evicted line stays a sharer, so it still receives invalidations, until
  the engine has taken the eviction report. The L1 does not refill that line
  while its eviction report is pending.

Without the first rule a load that read the old value before the report and
a younger load that reads the new value could retire in the wrong order
across a fence.

``lsu_l1_event_ready`` is low in reset, in the first cycle after the
synchronized reset is released, and while the event-count wrap sweep is
behind (see "SSN and event count wrap").

Registers
~~~~~~~~~

==================  ===  =====================================================
Port                Dir  Meaning
==================  ===  =====================================================
``csr_lsu_req``     in   Read or write of one 64-bit register, byte address
``lsu_csr_resp``    out  Read data in the cycle after every request
==================  ===  =====================================================

The register port always accepts a request outside reset. The address bits
[2:0] are ignored. A write to a read-only or unmapped address is ignored and
an unmapped read returns 0. The register map is in the next section.

Register map
------------

The C header ``sw/obl_regs.h`` has the same map.

=======  =====================  ======  =======================================
Offset   Name                   Access  Contents
=======  =====================  ======  =======================================
0x00     ``CTRL``               RW      bit 0 ``REEXEC_ALL`` (reset 0),
                                        bit 1 ``PRED_ENABLE`` (reset 1),
                                        bit 2 ``COUNT_ENABLE`` (reset 1)
0x08     ``STATUS``             RO      [15:0] SSN_commit, [31:16]
                                        SSN_drained, [47:32] event count
0x10     ``LOADS_RETIRED``      RW      Loads retired (LR included)
0x18     ``STORES_RETIRED``     RW      Stores retired (SC and AMO included)
0x20     ``LOADS_REEXEC``       RW      Loads re-executed at commit
0x28     ``MISSPEC``            RW      Misspeculation flushes
0x30     ``REEXEC_MISS``        RW      Re-executions that missed L1
0x38     ``FLUSHES``            RW      Full flushes of any cause
0x40     ``SB_FULL_CYCLES``     RW      Cycles with all 16 SB entries in use
0x48     ``LOAD_REPLAYS``       RW      Load-pipe replays of every cause
0x50     ``BYPASS_DIRECT``      RW      Loads renamed as direct bypasses
0x58     ``BYPASS_EXTRACT``     RW      Loads renamed as extract bypasses
0x60     ``DELAYED``            RW      Loads renamed as delayed
0x68     ``RENAME_STALLS``      RW      Cycles a valid group was not taken
0x70     ``REEXEC_SSBF``        RW      Cache-reading loads re-executed
                                        because the SSBF entry was newer
                                        than ``ref_ssn``
0x78     ``REEXEC_STAMP``       RW      Cache-reading loads re-executed only
                                        because the stamp was newer than
                                        ``ref_evt``
0x80     ``REEXEC_BYPASS``      RW      Bypassing loads re-executed because
                                        the bypass check failed
0x88     ``REEXEC_AGED``        RW      Cache-reading loads re-executed
                                        because they were renamed two event
                                        blocks before their C4, and not for
                                        the SSBF
=======  =====================  ======  =======================================

Counters are 64 bits, count only while ``COUNT_ENABLE`` is set, and take the
written value on a write. A write and an event in the same cycle: the write
wins. A read returns the value from before any write or event in the same
cycle, and the response to a write carries ``rdata`` 0. A write to ``CTRL``
takes effect from the next cycle, so events in the write cycle count under
the old ``COUNT_ENABLE``. A load takes ``REEXEC_ALL`` as it is in the load's
last cycle in C4, so the new value reaches the loads that enter C5 from the
second cycle after the write, and a load already in C5 keeps its decision.
Unused bits read 0.

``REEXEC_ALL`` makes every load re-execute at commit instead of only those the
SVW filter selects. While ``PRED_ENABLE`` is clear, the bypass predictor
makes no lookups and takes no training, so every load is renamed normal.
``LOADS_REEXEC`` counts re-execution reads started, one per load.
Repeated reads after a miss and a read started in a flush cycle are not
counted. The four cause counters split the same events while
``REEXEC_ALL`` is clear: a load is counted once, under SSBF when the SSBF
term fires, under age when the load is aged and the SSBF term does not fire,
under stamp when only the stamp term fires, and under bypass when a bypassing
load fails its check. While ``REEXEC_ALL`` is set they do
not count.

Commit pipeline timing
----------------------

A group entering C1 in cycle 0 moves one stage a cycle:

=====  =====================================================================
Stage  Work
=====  =====================================================================
C1     Lane assignment, register read tags
C2     Register values, address generation, alignment checks, granule
       split and group cut
C3     DTLB lookup
C4     Translation and faults. Loads read the SSBF, stamp and store address
       log, with forwarding from older stores of the group and in C5 to C7.
       A store with its own exception or a fault is not forwarded.
       LR, SC, AMO, split loads and loads with ``deferred`` wait here and
       use the L1 commit port.
C5     Filter decision. A re-executing load reads the L1 commit port and
       searches the SB, and notes the older stores then in C5 to C7.
C6     Byte merge: L1, then SB, then the noted stores, youngest last
C7     Value compare. Stores write the SB, SSBF and store address log.
C8     Retire or flush. SSN_commit advances past retiring stores.
=====  =====================================================================

A store writes in C7 only when no older op in C7 requests a flush, no op in C8
flushes in that cycle, and no interrupt is taken. Two loads of one group that
both re-execute share the commit port: the younger reads it one cycle later,
and the whole pipeline holds for that cycle. A misspeculating load entering C1
in cycle 0 raises its flush in cycle 7, or in cycle 8 when both loads of its
group re-execute, because the group then spends two cycles in C5.

A re-execution that misses L1 raises ``OBL_FLUSH_REEXEC`` from the load,
unless the load was the oldest op in the commit pipeline when it was in C4
(the first op of its group, with C5 to C8 empty). That load holds the pipeline
from the cycle after the missing answer until a repeated read hits, and each
missing answer adds two held cycles. In the cycles between the repeated reads,
a re-executing load in C5 reads the commit port. A load that only becomes the
oldest after C4 is flushed and refetched, and the refetched load is the oldest
in C4, so it always makes progress.

Stages C4 to C8 advance together in every cycle in which verify does not
hold. When both loads of a group re-execute, the hold is raised in the
group's first C5 cycle. A verdict is used by the commit pipeline only in the
cycle its load leaves C7. A load without a destination register
(``dest_valid`` low) is translated and checked for faults but never
re-executed, because its value is not visible.

Ordering rules
--------------

Every load is performed at its commit. A load that read L1 out of order keeps
its value only when the SVW shows that nothing could have changed its bytes
between the read and the commit, and otherwise it is re-executed through the
commit port and the SB and the values are compared.

A cache-reading load re-executes when ``REEXEC_ALL`` is set, or when
``SSBF[granule]`` is newer than its ``ref_ssn``, or when it was renamed two
event blocks before its C4 (see SSN and event count wrap), or when the stamp
of its line is newer than its ``ref_evt``. Each accepted invalidation or
eviction advances the event count and records the new count as the stamp of
its line (see "Coherence stamps"), so a report in the same cycle as a load's
LD1 makes that load re-execute. A committing store writes its SSN into the
SSBF entry of its granule at C7 and logs its granule, byte mask and split
flag in the store address log at index SSN[6:0]. A split store writes its SSN into
the SSBF entries of both of its granules in the same cycle, and its one log
entry is marked split and holds both halves: the low granule and its byte
mask, and the page number and byte mask of the high half. The high granule's
page offset is one past the low granule's, modulo the page.

A split load with a destination is not filtered. It is always the first op
of its group (C2 cuts the group before it otherwise), and it waits in C4,
holding C1 to C4, until C5 to C8 are empty, the SB is empty and both of its
translations are known without a fault. It then reads its low granule and,
in the next cycle, its high granule on the commit port (``OBL_L1_OP_READ``,
``OBL_SIZE_D``, ``paddr`` of each granule with bits [2:0] clear, ``wdata`` 0).
When both answers hit, the op leaves C4 in the cycle after the second
answer, and if its bytes in the two granules, extended like a load result,
differ from its out-of-order value, it is flushed at C8 with
``OBL_FLUSH_MISSPEC`` and trains the predictor like any misspeculating load.
When an answer misses, only the granule that missed is read again, from the
cycle after the last answer, and the bytes of a granule that hit are kept.
A split load without a destination takes no reads.

A bypassing load (direct or extract) passes without re-execution only when
all of the following hold in the view taken at the end of its C4:

- ``SSBF[granule]`` equals its ``pred_ssn``.
- The store address log entry at ``pred_ssn[6:0]`` is valid and not split,
  shows the load's granule, and has a byte mask that covers every byte of the
  load.
- ``bypass_shift`` equals the load's offset minus the lowest byte offset in
  that mask.
- A direct bypass loads all 8 bytes.
- The stamp of the load's line is not newer than the entry's ``evt``.

An entry forwarded from a store still in C4 to C7 takes the load's own stamp
as its ``evt``. While ``REEXEC_ALL`` is set every bypassing load re-executes,
and a load that fails the check is re-executed and compared like any other.
Without the stamp check, a bypassing load could return an older value than an
older load of the same address that read a newer value written by another
core (design review case S1).

A store merges into the youngest SB entry when it has the same granule, its
``no_merge`` is clear, that entry is not transferring on a drain port in that
cycle, and no FENCE with writes in its predecessor set has retired since the
entry was written. A store has ``no_merge`` set when it is written while an
older FENCE with W or O in its predecessor set has not yet retired (the
fence is in the store's own C7 group or in C8). Lane 1 can merge into the
entry lane 0 wrote or merged into in the same cycle. Otherwise the store
takes a new entry.

Stores perform when they drain, in program order. SSN_drained equals
SSN_commit while the SB is empty, and otherwise one less than the first SSN
of the oldest SB entry. A split store takes two SB entries with its SSN, the
low granule first, which follow the merge rule above each on its own lane.
They may drain in one cycle or in two, and SSN_drained reaches the store only
when both have drained.

Coherence stamps
~~~~~~~~~~~~~~~~

The stamps live in a table of 32 sets of 4 ways, and each way holds a tag
and a stamp. A line's set is PA[10:6]. Its tag is PA[55:11] folded into 10
bits by XOR, so that bit i of PA[55:11] goes into tag bit i mod 10. Every set
also has a floor and a pointer to one of its ways. An accepted report for a
line does one of two things:

- When a way of the line's set is in use and holds the line's tag, the new
  count is written into that way.
- Otherwise the way named by the pointer takes the line's tag and the new
  count, and the pointer moves to the next way. If the replaced way was in
  use and its stamp is newer than the floor, that stamp becomes the floor.

The stamp of a line is the stamp of the way of its set that is in use and
holds its tag, or the set's floor when there is none. Reset clears every way,
floor and pointer, so every stamp is 0.

A line's stamp is never older than the count of its own last report. It is
newer when another line with the same set and tag was reported since, or when
the line's way was replaced by lines of its set. For example, take lines A to
E of one set, each with its own tag, reported with counts 1 to 5 from reset.
After the fourth report A reads 1 and any other line of the set reads 0. The
fifth report (E) replaces A, so A and every line that was never reported read
the floor, 1. A report of B with count 6 updates B in place. A report of A
with count 7 then replaces the way of B, B and every absent line read the
floor 6, and A reads 7.

SSN and event count wrap
~~~~~~~~~~~~~~~~~~~~~~~~

A compare by the sign of a 16-bit difference is exact only for values less
than 2^15 apart. Three wrap sweeps keep every value held in the SVW tables
within 2^14 + 2^12 of its live count: the SSBF against SSN_commit, the
stamps and floors against the event count, and the ``evt`` fields of the
store address log against the event count.

A sweep starts whenever bits 15:13 of its count change, and we call the new
value of those bits the block k. It walks its table from the first step, one
step per cycle:

===============  =======  ====================================================
Sweep            Steps    Work on a step
===============  =======  ====================================================
SSBF             128      The 8 entries of one row (PA[12:6]). A stale value
                          is raised to (k - 1) x 2^13.
Stamps           32       The 4 ways and the floor of one set. A stale stamp
                          is raised to (k - 1) x 2^13.
Store address    128      One entry. An entry in use with a stale ``evt`` is
log                       marked unused.
===============  =======  ====================================================

A value is stale when its bits 15:13 are none of k - 1, k and k + 1 (mod 8).
A sweep stays on its step in a cycle in which that step is written for
another reason: a store lane writes that SSBF row or log entry, or an
accepted report goes to that stamp set. A new block before a sweep ends
starts it again from the first step.

While the SSBF sweep has not ended and bit 12 of SSN_commit is set (2^12
stores into the block), the SVW holds stores (``svw_cmt_store_hold``, from
the SVW unit to the commit pipeline), and no store, SC or AMO enters C1.
While the stamp or log sweep has not ended and bit 12 of the event count is
set, ``lsu_l1_event_ready`` is low. Both come from the state at the start of
the cycle. Neither is seen unless the same SSBF row or stamp set is written
in nearly every cycle, because a sweep needs at most 128 steps, while 2^12
stores take at least 2,048 cycles and 2^12 reports at least 4,096.

Raising a value can only make a load re-execute, never let it keep a stale
value, and the raised value is older than every reference taken less than
2^13 counts ago. The bypass check needs no other guard across a wrap. A
check passes only when ``SSBF[granule]`` equals ``pred_ssn``, and because
SSBF values stay within 2^14 + 2^12 of SSN_commit, that value was written by
store ``pred_ssn`` itself in the current lap, never by a store 2^16 earlier
and never by the sweep. The log entry at ``pred_ssn[6:0]`` then belongs to
that store or to a younger store with the same low bits, and a younger store
that shows the load's granule would have replaced the SSBF value. The log
sweep keeps each ``evt`` exact, by dropping entries whose count has aged out.

The SVW also holds stores in every cycle after one in which SSN_commit minus
SSN_drained is 2^12 or more. Stores can merge into an SB entry that waits for
the drain port without limit, and this hold keeps every ``ref_ssn`` within
2^12 + 272 of SSN_commit. It is only seen when the L1 refuses drains for
thousands of cycles. Note that a store can drain in the cycle after C7,
before C8 counts it in SSN_commit, so SSN_drained can lead SSN_commit by up
to two stores. Such a lead never holds stores.

A cache-reading load is checked exactly however long it waits between its L1
read and C4. In every cycle in which bits 15:13 of the event count change, the
engine notes the youngest op renamed before that cycle, so a group renamed in
that cycle is not included. A cache-reading load re-executes at commit when it
is no younger than the note taken at the second-to-last such change before its
C4 cycle, and it is then counted under ``REEXEC_AGED``. So a load with fewer than 2^13
accepted reports between its rename and its C4 never re-executes for this
reason, and a load with 2^14 or more reports between its rename and the cycle
before its C4 always does. A note is dropped when its op retires or a flush
empties the ROB, and a branch squash pulls it back to the branch, so a long
pause in reports makes no load re-execute.

Fences and atomics
------------------

A FENCE whose predecessor set includes writes and whose successor set
includes reads is serializing: nothing younger enters C1 until every store
older than the fence has left the commit pipeline and the SB is empty. It is
not enough to wait for an empty SB, because an older store may still be in C1
to C7. Any FENCE with writes in its predecessor set stops later stores from
merging into SB entries written before it. FENCE.TSO orders everything except
an older store against a younger load.

LR, SC and AMO are serializing. One enters C1 alone, only while no
serializing op is in C1 to C8, and nothing enters behind it until it has
retired. It waits in C4, holding C1 to C4, until every older op has retired
(C5 to C8 are empty), the SB is empty and its own translation is known
without a fault. Only then does it send its one request on the commit port,
so an AMO or SC is performed only as the oldest unretired op with no fault or
flush pending for it:

==========  ==================================================================
Field       Value
==========  ==================================================================
``op``      ``OBL_L1_OP_LR``, ``OBL_L1_OP_SC`` or ``OBL_L1_OP_AMO``
``amo_op``  The operation of an AMO, 0 for LR and SC
``size``    ``OBL_SIZE_W`` or ``OBL_SIZE_D``, as in the instruction
``paddr``   The translated address of the op
``wdata``   For SC and AMO the data register moved onto the byte lanes of
            ``paddr`` in its granule, other bytes 0 (as in a drain write). 0
            for LR.
==========  ==================================================================

The L1 answers in the next cycle. With ``hit`` low nothing was performed, and
the op sends the same request again two cycles after the last one, until it
hits. With ``hit`` high the L1 has performed the op at the edge that ended the
request cycle:

- LR reads, and the L1 sets its reservation on the line of ``paddr``.
  ``data`` is the granule containing ``paddr``.
- SC writes ``wdata`` under its byte mask only while the reservation is set
  on its line, and answers ``sc_fail`` high when it did not write. Every SC
  clears the reservation.
- AMO reads the ``size`` bytes at ``paddr``, combines them with the same bytes
  of ``wdata`` by ``amo_op`` (MIN and MAX signed, MINU and MAXU unsigned, on
  32 or 64 bits), and writes the result. ``data`` is the granule containing
  ``paddr`` as it was before the write.

An invalidation or eviction of the reserved line, or a write to it by another
core, clears the reservation. Whether a drain write of this core to that line
clears it is up to the L1. There is never a drain write waiting while an LR,
SC or AMO is on the commit port, because the SB is empty.

In the cycle after the answer that hit, the op writes its result on
``lsu_prf_commit_write`` (when ``dest_valid``, to ``dest_tag``) and leaves C4:

=====  =================================================================
Op     Result
=====  =================================================================
LR     The ``size`` bytes at ``paddr`` in ``data``, sign extended to 64 bits
SC     0 when it wrote, 1 when ``sc_fail`` was high
AMO    The ``size`` bytes at ``paddr`` in ``data`` (the old value), sign
       extended to 64 bits
=====  =================================================================

The op then retires 4 cycles after its commit write, and the ops behind it
enter C1 from the cycle after its retire, so they read the result from the
register file. For example, an AMO that sends its request in cycle t writes
its result in t + 2 and retires in t + 6, and a younger op can enter C1 in
t + 7.

The request goes out in the first cycle in which C5 to C8 and the SB are
empty, the op's translations have hit without a fault, and no DTLB answer for
the op arrives. The first answer arrives in the op's first C4 cycle, so the
request goes out in its second C4 cycle at the earliest. After a DTLB wait,
the lookup repeated in the cycle of the first answer that hits is answered in
the next cycle, so the request goes out two cycles after that first hit at the
earliest. The first read of a split load and of a load performed at commit
follows the same rule.

From its request until it retires the op is the oldest op in the pipeline,
and the interrupt is not taken while C7 holds an LR, SC or AMO, so a
performed op is never flushed. ``aq`` and ``rl`` need no action of their own:
the op waits for every older store to drain and every younger load is
verified at its own commit, after the op has retired.

An LR, SC or AMO that is not naturally aligned raises the address-misaligned
exception at C8 (``OBL_EXC_LOAD_MISALIGNED`` for LR,
``OBL_EXC_STORE_MISALIGNED`` for SC and AMO). It makes no DTLB lookup. An own
exception, a misaligned address, a page fault or an access fault sends no
request, and the op is flushed at C8 with that exception. A DTLB miss keeps it
waiting in C4 (see Data TLB).

SC and AMO never enter the SB. At C7 they write the SSBF and the store address
log like a store, except that a failed SC writes neither. SSN_commit moves
past them at their retire, and since the SB is empty then, SSN_drained moves
past them in the same cycle, a failed SC included.

LR is never predicted. It always gets a new destination tag, and its
consumers wake only from the commit write. An LR that hits in L1 performs at
its request, not at its retire, and a younger load is still verified at its
own commit. A prediction that points at an AMO or SC makes the load delayed.

Loads performed at commit
~~~~~~~~~~~~~~~~~~~~~~~~~

A load presented with ``deferred`` has no out-of-order value, so it takes its
value from the commit port, as an LR does, and is never compared. It is
serializing like an LR: it enters C1 alone, nothing enters behind it until it
has retired, and it waits in C4, holding C1 to C4, until C5 to C8 are empty,
the SB is empty and its translations are known without a fault. A DTLB miss
keeps it waiting, and it is never flushed for one. Its own exception or a
page or access fault found by the commit lookup sends no request, and the
load is flushed at C8 with that exception.

It then reads its granule on the commit port (``OBL_L1_OP_READ``,
``OBL_SIZE_D``, ``paddr`` with bits [2:0] clear, ``wdata`` 0). A load that
crosses a granule reads its low granule and, in the next cycle, its high
granule, as a split load does. When an answer misses, only the granule that
missed is read again, from the cycle after the last answer, and the bytes of
a granule that hit are kept, so each granule needs one fill at most. In the
cycle after the answer that completes its value, the load writes its bytes,
extended like any load result, on ``lsu_prf_commit_write`` (when ``dest_valid``, to ``dest_tag``) and leaves C4.
It retires 4 cycles after that write, with the timing of an LR, and the ops
behind it read its value from the register file. Counting from the first
C4 cycle in which the load is the oldest op, the SB is empty and its
translations are known without a fault (cycle 0, which is its second C4
cycle at the earliest), the reads and the write are:

==========================  =========================  =======  ======
Case                        Reads in cycle             Write    Retire
==========================  =========================  =======  ======
One granule                 0                          2        6
One granule, one miss       0, 2                       4        8
Two granules                low 0, high 1              3        7
Low granule misses once     low 0, high 1, low 3       5        9
High granule misses once    low 0, high 1, high 3      5        9
Both miss once              low 0, high 1, low 3,      6        10
                            high 4
==========================  =========================  =======  ======

Each further round adds 2 cycles when it reads one granule and 3 when it
reads both. A split load's check has the same reads, and its compare takes
the place of the write. A load with ``deferred`` and without a destination
sends no read. It leaves C4 in cycle 1 and retires in cycle 5. A load
performed at commit sets no reservation, and it trains the predictor like
any retiring load.

A load performed at commit counts as verified, because its value is read in
order with nothing older in flight. Verify neither filters nor re-executes
it, and its reads are not counted in ``LOADS_REEXEC`` or the cause counters,
as for LR and split loads.

For example, a load completes with a page fault, and the page is then made
valid. The ROB presents it with ``deferred``, the commit lookup hits without
a fault, and the load reads L1 as the oldest op with the SB empty and writes
the value that memory then holds. A load flushed with ``OBL_FLUSH_MISSPEC``
because another core keeps writing its granule is refetched, completes
deferred and retires with the value it reads at commit, after one flush.

Where requests meet
-------------------

=============================================  ===============================
Case                                           Outcome
=============================================  ===============================
The two halves of a split store                Two SB entries and two SSBF
                                               entries with one SSN, low
                                               granule on lane 0, and one log
                                               entry that holds both halves
Two stores of one group to one granule         The younger SSN is written to
                                               the SSBF. Both bytes merge in
                                               the SB, younger bytes win.
Store in C5 to C7 and a re-executing load of   The store's bytes win over L1
the same bytes                                 and the SB in the C6 merge
Older store of the same commit group as a      The load's C4 check sees the
load, same granule                             store's SSN (forwarded)
Load read and drain write of the same bytes    The read sees the old bytes,
in one cycle                                   and the load's ``ref_ssn`` is
                                               older than the drained store
SB search and a drain in the same C5 cycle     The search sees the draining
                                               entry
Invalidation report and a load's LD1 in the    The stamp is newer than the
same cycle                                     load's ``ref_evt``
Invalidation report and a load's C4 in the     The stamp read returns the old
same cycle                                     stamp. The report is later
                                               than the load's L1 read.
Store write and the SSBF or log sweep on the   The store writes. The sweep
same row or entry                              takes the step in a later cycle.
Report and the stamp sweep on the same set     The report writes. The sweep
                                               takes the set in a later cycle.
A store's C7 cycle and an invalidation         The log entry records the event
report in one cycle                            count before the report
Two SSBF writes and a read of one entry in     The read sees the old value.
one cycle                                      Forwarding covers the stores.
Branch squash and retire in one cycle          Independent: retiring ops are
                                               older than any branch
Branch squash and issue in one cycle           An issued op younger than the
                                               branch is dropped
Full flush and retire in one cycle             Ops older than ``rob_id``
                                               retire
Register write and read of the same tag in     Order free for the engine: the
one cycle (PRF)                                read returns the old value
Event report held off and an external write    The L1 holds both
=============================================  ===============================

Errors
------

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
SRQ full                                        Rename ready low
SB full                                         Stores wait before C1
Page fault, access fault                        Recorded out of order as a
                                                deferred completion, taken at
                                                C8 when regenerated. Without a
                                                fault at commit the load is
                                                performed at commit.
Load crossing a granule in a load pipe          Split into two accesses (see
                                                Split loads), no fault of its
                                                own
Load or store that crosses a granule, a line    Split into two granule
or a page                                       accesses, no exception
LR, SC or AMO not naturally aligned             Address-misaligned exception
                                                at C8
Delayed-load buffer full                        The parking load replays, or
                                                pushes out a younger parked
                                                load, which replays
L1 miss at re-execution                         Flush from the load, or hold
                                                when it is the oldest op
DTLB miss at commit                             Flush from the op, or hold
                                                when it is the oldest op
==============================================  ==============================

Reset
-----

The block has one clock domain and one reset. While ``rst_ni`` is low and for
the two cycles its release takes to pass the synchronizer, every ready and
every valid output is low and no port accepts a transfer. Reset clears every
SSN to 0, the SSBF, stamps, store address log and event count to 0, stops
the wrap sweeps, empties
the SB (its entries are discarded, not drained), the SRQ, the load pipes and
the commit pipeline, and sets the registers to their reset values. The first
store after reset gets SSN 1. From the synchronized release, the predictor
clears its valid bits in a sweep of 512 cycles, and rename ready stays low
until the sweep is done, so no op enters the engine before it. Rename ready
is first high 514 cycles after the cycle in which ``rst_ni`` rises. The event-report port
and the register port accept transfers during the sweep. A port may be used
in the first cycle its ready is high.

Reference model
---------------

The testbench checks every retired load against an in-order architectural
memory. For each byte, a retired load must return the youngest older store of
this core to that byte when that store has not drained by the load's retire.
Otherwise it must return a value memory held at some time between the load's
issue and its retire, no older than the drain of its youngest older own store
to that byte, and no older than the value an older load of this core returned
for that byte. Every committed store drains exactly once, in program order.
