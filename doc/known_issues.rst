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
     - Not run. ``make synth`` meets 2.5 ns at the slow corner before
       placement with +107.9 ps on this tree, and the worst path is 51 gates
       deep (from the SB head pointer to the sharing counters), so wire load
       after placement can take that margin. The whole design in one flow run
       (``make synth-unit UNIT=obl_top``) did not finish technology mapping
       in its one-hour limit, which is why ``make synth`` maps the units
       separately and stitches them.
   * - Register-sharing proof
     - ``make formal`` proves the store-buffer queue shape and the verify
       filter without a bound, but the store-buffer ordering proof is bounded
       at 6 cycles from reset (it never reaches a full buffer or a pointer
       wrap), and the reference-count conservation proof of
       ``obl_share_counters`` is not written.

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
   * - ``top/random_corner`` seed 5
     - No misaligned atomic is seen, and the test needs at least one. The
       generator makes an atomic misaligned with a chance of one in ten, and
       none of the 25 LR, SC and AMO ops in this seed's 480-op loop body is,
       so no pass has one. The three atomics of the body that raise an
       exception do so for a page or access fault, with the cause the
       testbench expects, so the engine is not at fault. The test passes on
       every seed only once the generator places a misaligned atomic in the
       loop body.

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
  of LR, SC, AMO and split accesses. More seeds give more variety. The body
  also depends on ``+REEXEC_ALL``, so a seed with and without it runs two
  different bodies, and the run list can hold only one of them per seed.
- When an external write reaches the granule of the last drain write, the
  reference memory forgets the stores that this write may have carried
  through coalescing, and a following drain would then be reported out of
  order. LR, SC and AMO settle those stores before they write, but an
  external write cannot, because such a store may still be in the SB as an
  entry of its own. No run has shown it.
- ``atomics``, ``prediction_at_atomic``, ``misaligned_split``,
  ``misaligned_random``, ``random_corner`` and ``ssn_wrap`` were shown to
  fail on an RTL without LR, SC, AMO, split accesses and the wrap sweep.
  ``invalidate_after_execute``, ``fence_litmus``, ``litmus_sb`` and
  ``litmus_mp`` were shown to fail with a copy of the testbench whose L1
  model hides remote writes from the engine. No planted RTL fault was run
  against them.
- The mutant table has one waived survivor (mutant 9), which changes only
  how fast orphaned tags return.
