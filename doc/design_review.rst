Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each fault below was shown with a concrete
case and the plan was changed. A second review of the plan later added cases
S1 to S5. The last column names the test, assertion or run that covers the
case, or says that the part is not built yet. Test names refer to the
top-level list in ``dv/tests/cases/top_tests.txt``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A byte counter at 255 is incremented in a register (0x100) and stored
       with ``sb``. A later ``lbu`` that maps directly onto the store's data
       register reads 0x100 instead of 0. Verify passes it, because SSBF,
       granule, mask and shift all match.
     - Critical
     - Only 8-byte pairs map directly. Narrower integer pairs use an extract
       op that shifts, truncates and extends. Narrower FP pairs are delayed.
     - ``r1_narrow_bypass``, ``r1_narrow_values``
   * - R2
     - ``sd a0,8(sp)`` and ``ld a1,8(sp)`` in one commit group, the load
       executed early with a stale value. Its C4 check saw only stores in C5
       to C7, and its re-execution missed the store's bytes.
     - Critical
     - C4 forwarding covers older stores of the same group. Re-execution
       merges every older store still in C5 to C7 over L1 and the SB at C6.
       Coalescing is decided at C7.
     - ``r2_same_group_spill_fill``
   * - R3
     - An extract bypass reads a store's data register. Counted, nothing
       releases the reference and tags leak. Uncounted, a retiring overwrite
       frees the register and the extract reads a reused tag.
     - Critical
     - The extract source is a counted reference carried in the ROB payload
       and released at the load's retire.
     - ``r3_extract_overwrite``, tag conservation in every test and in
       ``long_random``
   * - R4
     - Store buffering with ``fence rw,rw`` on two cores. The younger load
       passes its C4 check while the fence waits for the older store to
       drain, so both cores read 0.
     - Critical
     - A FENCE with writes before and reads after is serializing until the SB
       is empty (extended by S3).
     - ``fence_litmus``
   * - R5
     - A load misspeculates and flushes from C8 while a store of the next
       group is in C7. The wrong-path store drains, and its refetched copy
       drains again.
     - Critical
     - A store writes in C7 only when no older op in C7 requests a flush and
       no op in C8 flushes. Interrupts are taken between C7 and C8.
     - ``r5_store_behind_flush``, store-buffer drain assertion
   * - R6
     - Pointer chasing over a list larger than L1 commits no stores. Evictions
       written into the SSBF as SSN_commit + 1 are never caught up, so almost
       every load re-executes.
     - Major
     - Invalidations and evictions advance their own event count and stamp a
       128-row table by line. Loads capture the count in LD1.
     - ``kernel`` with the pointer-chasing stream (0.00% re-executed once
       the stamp table became tagged, 32 sets of 4 ways with a floor per
       set)
   * - R7
     - Predictor read, tag select, subtract, SRQ read, forwarding, counter
       read and decision in one rename stage come to about 4.4 ns.
     - Major
     - Rename is split into RN1 and RN2. SSN_drained reaches RN2 through a
       register, so the SB head pointer no longer times into the sharing
       counters in one cycle.
     - ``make synth`` before placement at the slow corner: the design meets
       2.5 ns with +137.0 ps. In RN1 the predictor's macro enables have
       +137.0 ps from the rename group input. In RN2 the rename result has
       +457.0 ps, and the worst ``renamed`` counter has +215.6 ps, on the loop
       from the RN2 probe register through the sharing counters and back
       inside ``obl_bypass_rename``. No path runs from the store buffer
       to the counters in one cycle. In the stitched run before the last
       cuts between units, the SB head pointer reached the SSN_drained
       register with +1,539.3 ps, and that register reached the counters
       with +685.4 ps (the direct path had +107.9 ps before the register).
       Those two points were not queried again in the latest run, where
       neither unit on them changed. The stale value is covered by
       ``rename/pred_drain_edge``. The chains between units that still have
       less than 375 ps are listed in the README and in the known issues.
   * - R8
     - Waiting in C5 for older stores freezes C1 to C5 for two to three
       cycles per re-executing load, and a re-execution that misses L1 takes
       longer than 12 cycles to reach the front end.
     - Major
     - Older stores are merged at C6. Two re-executions of one group share
       the port one cycle apart. A re-execution miss flushes from the load
       unless it is the oldest op, which waits for the fill.
     - ``r8_reexec_miss``, ``misspec_latency``, ``commit_throughput``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A load misses for a long time, and a younger load of the same address
       reads a new value written by another core. An even younger load that
       bypassed from an older store of this core passes at C4 on SSBF and
       store address log alone and retires the older value. Same-address
       loads go back in time.
     - Critical
     - The store address log records the event count when the store commits.
       A bypassing load re-executes when its line's stamp is newer than that
       count.
     - ``verify`` unit test ``bypass_check_cases`` (stamp newer than the
       log's event count forces re-execution), Murphi model ``obl_order_msg``
   * - S2
     - An AMO or SC writes L1 and is then flushed by an interrupt taken
       before C8. It runs again after the handler, adding twice, or an SC
       fails on a lock it already holds.
     - Critical
     - An AMO or SC is sent to L1 only as the oldest op with no fault or
       flush pending, and interrupts are held off until it retires.
     - ``top/atomics`` (interrupts around AMO and SC, a performed op is
       never flushed), ``commit_pipe`` unit test ``atomic``
   * - S3
     - ``sd x; fence rw,rw; ld y`` on two cores with empty store buffers. The
       fence's wait for an empty SB is already met while the store is still
       in C1 to C7, so the load passes its check before the store is
       visible.
     - Critical
     - Younger ops wait until every store older than the fence has left the
       commit pipeline and the SB is empty. AMO, SC and LR use the same
       condition.
     - ``fence_litmus``
   * - S4
     - LR is predicted as a direct bypass, shares the store's data register,
       and its commit write then overwrites that register with a newer value
       from another core.
     - Critical
     - LR is never predicted, always gets a new tag, and its consumers wake
       from the commit write only.
     - LR is excluded from prediction (``bypass_pred`` unit test ``slots``),
       ``top/atomics`` checks the LR commit write
   * - S5
     - ``sd x=1; lr.d.aqrl t0,(y)`` on two cores. LR reads L1 while the older
       store still waits in the SB, so both cores read 0, which the release
       bit forbids.
     - Critical
     - LR waits, as AMO and SC do, until every older store has drained.
     - ``top/atomics`` and ``top/random_corner`` (an LR request with an
       older store not yet drained is an error)

Changes after the reviews
-------------------------

These cases were found once the RTL was running, from the known-issues
list and from re-checking the design, and changed what the architecture
keeps.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A load reads L1 and then waits behind an older op held at the ROB
       head, while another core's traffic is reported every cycle. After
       2^15 reports its 16-bit ``ref_evt`` looks newer than the stamp of its
       own line, an invalidation of that line looks older than the read, and
       the load commits a stale value without re-execution. The same holds
       for ``ref_ssn`` when stores keep merging into an SB entry that the L1
       does not drain.
     - Critical
     - At each block start of the event count the rename side marks the
       youngest op renamed, and every cache-reading load no younger than the
       mark of the block start before last re-executes at C4 (cause
       ``OBL_REEXEC_AGED``). The marks follow squashes, retires and flushes.
       Stores are held while the SB spans 2^12 SSNs.
     - ``evt_wrap_wait``, ``rename`` unit tests (marks against a model),
       ``verify`` unit test ``random_event_marks``, ``svw`` unit test
       ``drain_span_hold``
   * - K1
     - ``sd a0,5(a1)`` crosses from granule G into G + 1, and both halves
       share one store address log entry, which the high half wrote last. A
       later ``lw`` of G that misspeculates on this store finds its SSN in
       the SSBF, but the log shows G + 1, so the load is never trained as
       dependent and misspeculates again each time.
     - Minor
     - The log entry of a split store holds the low granule and mask, and
       the high half's page number and mask. A load of either granule is
       trained against it, and the bypass check still fails on the split
       flag.
     - ``svw`` and ``verify`` unit tests ``split_store_loads`` (within a
       line, across a line and across a page), ``a_split_pair`` and
       ``a_split_next_granule`` in ``obl_svw_chk``

Loads performed at commit
-------------------------

An audit of the known-issues list and of the RTL found the first two cases.
Their fix, loads performed at commit, changed the architecture, so it was
reviewed like the plan, by a reviewer who had only the requirements, the
plan and the change, and who found the other four. The Murphi model of the
commit pipeline was extended with the change (``verification.rst``,
Protocol models).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - ``ld x20, 0x100(x4)`` gets a page fault from the load-pipe DTLB, so
       it completes with ``fault`` and writes no register. Another hart then
       makes the page valid, the commit lookup hits without a fault, the
       SVW filter keeps the out-of-order value that was never written, and
       the load retires with the register's old contents. Its consumers
       were never woken either.
     - Critical
     - A faulting load completes ``deferred``, and a deferred load whose
       commit lookup has no fault is performed at commit like an LR and
       writes its value through the commit write port.
     - ``fault_cleared_at_commit`` (page fault, access fault, either half
       of a load across a page), ``load_pipe`` unit runs ``fault``,
       ``commit_pipe`` unit runs ``deferred_fault`` and ``deferred_value``
   * - D2
     - Another core increments a counter that our core reads in a loop. The
       oldest load reads L1, the invalidation stamps its line before its C4,
       the re-execution returns the new value, and the load is flushed. The
       refetched load reads L1 out of order again, the next write lands in
       the same window, and the load never retires.
     - Critical
     - The load pipes keep the ``rob_id`` of the last mismatch or
       re-execution-miss flush, and the refetched load completes deferred
       without reading L1, so it is performed at commit after one flush.
     - ``oldest_load_progress`` seeds 1 to 3, the progress assertion of the
       pipeline model, ``load_pipe`` unit runs ``refetch_*``,
       ``commit_pipe`` unit run ``r5``
   * - D3
     - A deferred load misses on the commit port, the fill lands, and
       another core's invalidation of the line is taken before the repeated
       read. Each repeat misses again, so the load never retires. The same
       holds for an LR, SC, AMO and an oldest re-execution.
     - Major
     - The L1 keeps a line filled for a commit-port miss until it has
       answered a commit-port request to it, or for three cycles, and the
       engine repeats a read of a granule within three cycles.
     - ``oldest_op_take_back`` (an L1 model that takes every such line back
       at the earliest cycle the rule allows), the L1 model's own check of
       the hold in every run
   * - D4
     - A deferred load crosses from line A into line B, and two other cores
       write A and B. The low read hits, the high read misses, A is taken
       back while B fills, both granules are read again, and the pattern
       repeats every six cycles.
     - Major
     - A granule that hit keeps its bytes, and only a granule that missed
       is read again, for deferred loads and for the split-load check.
     - ``commit_pipe`` unit run ``split_miss``, assertion
       ``port_kept_not_read``
   * - D5
     - A faulting load records ``ref_ssn`` 40, an older store writes
       SSBF 41 for its granule, and the load retires from its commit read
       without a check. The specification did not say whether such a load
       is verified or whether its read counts in ``LOADS_REEXEC``.
     - Minor
     - A load performed at commit counts as verified. Verify neither
       filters nor re-executes it, and its reads are not counted in
       ``LOADS_REEXEC`` or the cause counters.
     - Top testbench register checks of ``LOADS_REEXEC`` in every run
   * - D6
     - ``lw x0, 6(a0)`` crosses a granule and faults out of order, and the
       page is then made valid. One rule said a split load without a
       destination reads nothing, another that a deferred load reads both
       granules.
     - Minor
     - A deferred load without a destination sends no read.
     - ``commit_pipe`` unit run ``deferred_nodest``, assertion
       ``deferred_no_dest_silent``
