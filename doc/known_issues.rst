Known issues
============

Every feature that is not built yet, every failing test, every missed target
and every weakness found by review is listed here with its reason. A failing
run named here is also in ``dv/tests/cases/known_failing.txt``, so
``make test`` reports it without counting it.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Coverage target
     - ``make coverage`` does not exist, so line and branch coverage are not
       measured.
   * - Placement and routing
     - Not passed yet. The full design, and the whole top even at the
       reduced sizes of the README (287,837 cells), are too large for one
       flow run on the layout machines, so layout is unit by unit at those
       sizes, starting with ``obl_bypass_rename`` (53,175 cells). Its runs
       are listed below. ``obl_svw`` (87,789 cells at the reduced sizes,
       4,032 flops of them in the stamp table) and ``obl_commit_pipe``
       (56,521 cells, no size parameter) are too large for one run, and the
       smaller units have not been laid out. A unit run does not time paths
       between units, so the worst path of the stitched design (store-buffer
       head pointer to the sharing counters, +107.9 ps at full size and
       +73.5 ps at the reduced sizes) is timed only before placement.
   * - Gate-level smoke test
     - Not finished. Verilator was still elaborating the 287,837-cell
       netlist with the cell models after 25 minutes, so ``top/smoke`` has
       not yet run on the netlist (``make gatesim``). The reset check of the
       same target passes in Icarus.
   * - Register-sharing proof
     - ``make formal`` proves the store-buffer queue shape and the verify
       filter without a bound, but the store-buffer ordering proof is bounded
       at 6 cycles from reset (it never reaches a full buffer or a pointer
       wrap), and the reference-count conservation proof of
       ``obl_share_counters`` is not written.

Layout runs
-----------

These are the ``make pnr PNR_DESIGN=obl_bypass_rename`` runs so far, with
the figures from the flow's reports of the last step each one finished.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Run
     - Result
   * - 1
     - 128 registers, 4 checkpoints and 32 SRQ entries: 70,500 cells after
       synthesis, too many for one run, so it was stopped there and the
       sizes were cut to those of the README.
   * - 2
     - Stopped in clock tree synthesis with RSZ-0060 (maximum buffer count).
       After detailed placement it had 60,362 instances at 41.9%
       utilization, a worst setup slack of +57.4 ps and a worst hold slack
       of -10.9 ps, with ideal clocks. After the clock tree 6,355 endpoints
       failed hold by up to 120 ps, and 12,179 hold buffers did not repair
       them. They are the flops fed straight from input ports, whose minimum
       input delay of 50 ps referred to the ideal clock edge while the
       flops' clock now came through the tree. Peak memory was 1.0 GB. The
       constraints now give port delays against a virtual clock whose
       source latency stands for the neighbours' branch of the tree (150 ps,
       an estimate of our insertion delay at WC), which resolves this miss
       if the estimate holds.
   * - 3
     - The same sizes with the virtual-clock constraints. It was in global
       placement, at under 1 GB of memory, when this list was last written,
       so it has no final report yet.

Failing runs and missed targets
-------------------------------

The figures below were measured by ``make test`` (top-level list, after
``make kernels``). The targets are the customer's: under 30 bypass
misspeculations per 10,000 committed loads and at most 5% of loads
re-executed per kernel, and 2 stores and 2 verified loads per cycle on a
hit-only stream.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Figure and reason
   * - ``top/commit_throughput_reexec_5pct``
     - 1.984 stores and 1.984 loads per cycle when one load in twenty is made
       to re-execute. A group with two re-executing loads holds the pipeline
       a cycle, because they share the one commit port.

The kernel figures depend on two choices of the testbench that the
specification does not fix: an L1 model of 512 lines that evicts the line
filled longest ago, and a one-bit branch predictor per PC that decides which
branches are mispredicted.

Weaknesses found by review and by the tests
-------------------------------------------

- The unit testbenches were written by the designers of their units. Their
  expected values come from models written from the specification, but they
  are not independent of the RTL's author. The top-level testbench is.
- A tag orphaned by a squash or flush is returned only through a free entry
  whose release input was idle, at most two per cycle. If all 8 release
  entries were valid every cycle, it would wait without bound.
- A commit DTLB miss of an op that is not the first of its C4 group always
  flushes, even when the op would become the oldest a few cycles later.
- The RN1 timing of ``obl_bypass_rename`` is not measured. ``make synth-unit
  UNIT=obl_bypass_rename`` did not finish within 3,600 s, still in technology
  mapping of ``obl_share_counters``. The predictor alone meets 2.5 ns with
  137 ps to spare and hands its RN1 results to rename 944 ps after the edge.
- A predictor entry that has bypassed wrongly stays delay-only until it is
  replaced, so a load whose store later becomes stable never bypasses again.
  This costs time, never a misspeculation.
- A training request that finds its queue full is dropped (apart from the
  request of a misspeculating load), and a lookup that loses its RAM port to
  training is delayed on the youngest older store. Neither stalls rename. A
  lost lookup cannot cause a misspeculation, but a dropped request can let a
  load misspeculate once where its training would have delayed it. The
  kernel figures do not say how often either happens.
- The verify unit testbench models an invalidation as a stamp update and
  never changes memory under a load. Its S1 cases check the re-execution
  decision, and the top-level tests check values.
- The store address log entry of a split store will show only its high
  granule, so ``train_logged`` would stay low for a load of the low granule.
  Split stores are not built yet.
- ``REEXEC_MISS`` counts only re-execution misses that flush, and
  ``LOADS_REEXEC`` does not count the repeated reads of an oldest load that
  waits for a fill.
- A cache-reading load's ``ref_evt`` is compared exactly only while the load
  reaches C4 within 2^15 event reports of its L1 read. The wrap sweeps bound
  every value in the SVW tables, but nothing bounds how long a load waits, so
  a load held that long while reports keep arriving could keep a stale value.
  No test reaches that case.
- The store-address-log sweep marks entries unused once their ``evt`` is
  more than two blocks of 2^13 reports old. A load trained against such a
  store sees ``train_logged`` low and is not trained as a dependence.
- Only the oldest load's progress through the delayed-load buffer is
  bounded. A younger delayed load can be pushed out and replayed any number
  of times while older loads keep arriving at a full buffer.
- A load that crosses a granule lowers its pipe's issue ready in its LD1
  cycle even when it parks or is squashed there, so that issue slot is lost.
- ``rename_throughput_warm`` puts two stores in every six ops, so its
  256-entry ROB never holds more than 86 stores and the SRQ never fills. Its
  allowance for a refusal with a full SRQ is therefore never exercised.
- The kernel test classes a misspeculating normal load as stale whenever an
  older store wrote one of its bytes. It does not check that the load read
  L1 before that store drained, so a wrong value from another cause would be
  counted in that class instead of failing as not explained.
- The kernel test takes the split of re-executions by filter term only from
  ``REEXEC_SSBF``, ``REEXEC_STAMP`` and ``REEXEC_BYPASS`` and checks only
  their sum against ``LOADS_REEXEC``. The testbench cannot tell which load a
  commit-port read belongs to when loads of one granule are in C5 to C7
  together.
- A load that crosses a granule and has a destination is not filtered by
  the SVW. It waits in C4 until it is the oldest op and the SB is empty, and
  then reads both granules on the commit port and compares them with its
  value, because verify compares one granule per load. Each such load costs
  the pipeline a drain of everything older, and its two reads are not
  counted in ``LOADS_REEXEC`` or the cause counters.
- The C1 admission count depends combinationally on the C2 register read
  data, through the low three address bits that decide a group cut.
- The commit-pipeline unit testbench cannot see in which stage an op is, so
  it accepts an admission count of 0 while a split access or a store with
  little SB room may be in C2, and a count between the two ways of counting
  split stores ahead.
- The top-level testbench sees a load leave the delayed-load buffer only in
  the cycle after it leaves. Its push-out checks therefore accept one
  younger parked load more than the rule allows, and skip a replay on a full
  buffer when the other pipe replays on it in the same cycle.
- The testbench's L1 never fails an SC spuriously and never clears a
  reservation on a drain write of this core, which the specification leaves
  to the L1. Those two cases are not exercised.
- The litmus tests model the second core as a sequentially consistent agent
  that writes through the event port and reads the reference memory
  directly. They check the outcomes that RVWMO forbids with fences, and they
  print the others without requiring the relaxed ones, which this engine
  never produces for loads because every load is verified at its commit.
- ``aq`` is checked only through the loads behind an LR or AMO, which must
  read memory no older than the op. ``rl`` has no check of its own, because
  every LR, SC and AMO must find all older stores drained anyway.
- ``random_corner`` repeats a 480-op loop body, so each seed runs a fixed set
  of LR, SC, AMO and split accesses. More seeds give more variety.
- ``atomics``, ``prediction_at_atomic``, ``misaligned_split``,
  ``misaligned_random``, ``random_corner`` and ``ssn_wrap`` were shown to
  fail on an RTL without LR, SC, AMO, split accesses and the wrap sweep.
  ``invalidate_after_execute``, ``fence_litmus``, ``litmus_sb`` and
  ``litmus_mp`` were shown to fail with a copy of the testbench whose L1
  model hides remote writes from the engine. No planted RTL fault was run
  against them.
- The mutant table has one waived survivor (mutant 9), which changes only
  how fast orphaned tags return.
- Lint runs at the full sizes only. At the reduced sizes the tag, index and
  checkpoint types keep their full widths, so Verilator reports index width
  warnings where such a value indexes a smaller array, and the SSN allocator
  checker still bounds the stores in flight by the full SRQ size.
- The stamp table cannot be reduced, because its set and tag functions in
  ``obl_svw_pkg`` are fixed to 32 sets. The predictor keeps its 512 sets
  because its rows are the RAM macros.
