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
   * - Layout of the whole design
     - ``make pnr`` lays the design out unit by unit at ``LAYOUT_SIZES``,
       and every one of the eleven units passes it (README, table of layout
       results, and Layout runs below). The whole design is never laid out
       as one, because detailed routing took 11 to 19 GB for units of
       12,000 to 51,000 cells. So the paths between units are timed only
       before placement, by ``make synth`` of the stitched design.
   * - Paths between units under 375 ps
     - ``make synth`` at full size meets 2.5 ns before placement with
       +137.0 ps and no negative endpoint. One chain between units still
       has less than 375 ps (15% of the cycle) to spare: from the commit
       DTLB answer (``tlb_lsu_commit_resp_c4``) through the commit port,
       verify's filter and the stamp table read into the registered hold of
       verify, +373.3 ps (depth 36). A register on it would move the hold a
       cycle later, which was not tried. Inside one unit, the predictor's
       macro enables (+137.0 ps and +207.5 ps), the load pipe's replay
       output (+309.3 ps) and the commit pipeline's commit count output
       (+371.8 ps) are also under 375 ps. The reduced-size stitched run
       (+73.5 ps) is from an earlier tree and has not been repeated.
   * - Reset release
     - The synchronized reset runs from ``obl_reset_sync`` to the reset pins
       of 58,985 flops at full size. No layout run holds that net, so it is
       timed only before placement, by ``make synth`` with the net taken as
       ideal. Recovery passes there (+2,370.1 ps at WC) and is gated.
       Removal is not timed in any run: on the ideal net the release leaves
       the synchronizer 38.7 ps after the clock edge at BC, which gives
       -32.7 ps of removal slack at BC and -2.4 ps at WC, and the buffer
       tree that would add the missing delay does not exist before
       placement. The budget that an integrator's reset tree must meet is
       the one the unit layouts assume: the release reaches every unit's
       ``rst_ni`` pin between 50 ps and 500 ps after the clock edge at that
       unit's registers, at WC and at BC (README, Placement and routing).
   * - Synthesis crossing report
     - ``synth crossings`` reads a sub-instance of a unit (the predictor's
       RAM wrappers, the sharing counters, the delayed buffer) as a unit of
       its own, so chains inside one unit are listed with the chains between
       units. The README's table says which chains really cross units.
   * - Gate-level checks
     - ``make gatesim PNR_DESIGN=<module>`` runs for every laid-out unit:
       its Icarus reset check (``dv/gatesim/``) on the netlist, and
       ``top/smoke`` seed 1 with the unit taken from the netlist at the
       laid-out sizes. Every unit has a reset check, and the netlists of all
       eleven ``make pnr`` runs pass both checks (README, Gate-level
       checks). The netlists are synthesized ones, simulated with
       zero delay, so the buffers and resized cells of the layout and any
       timing are not simulated. In the gate-level build the unit's bound
       checkers have nothing to bind to, so only the top testbench's
       reference model and interface checker check the unit's results.
       Verilator runs a rebuild of the netlist from the cells' Liberty
       functions, because the flops of the platform's cell models race in
       Verilator, so only Icarus runs the cell models themselves.
       Only the reset checks of ``obl_verify`` and ``obl_svw`` can tell at
       which sizes a netlist was synthesized, because they compare the
       widths of the SSBF and store address log index ports with
       ``LAYOUT_SIZES``. The other checks would also accept a full-size
       netlist. The whole top is not simulated at gate level. At
       ``LAYOUT_SIZES`` it had 287,837 cells in the reduced-size
       ``make synth SYNTH_SIZES="<LAYOUT_SIZES>"`` run of an earlier tree,
       and Verilator was still elaborating its netlist after 25 minutes.

Layout runs
-----------

Every unit was run with ``make pnr PNR_DESIGN=<module>`` at the sizes of the
README, with the present ``syn/config.mk`` and ``syn/constraints.sdc``
for the passing runs. The figures of a run that did not finish are from the flow's
reports of the last step it finished, the worse of the two corners. The
runs shared an 8-core machine with the test builds and with each other, so
their times say little.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Runs and best figures
   * - ``obl_reset_sync``
     - Passed. A first run before the present constraints passed too.
   * - ``obl_ssn_alloc``
     - Passed on the second run. The first, with the port delays on a
       virtual clock of fixed latency, stopped in clock tree synthesis when
       hold repair on its outputs reached the flow's buffer limit.
   * - ``obl_evt_mark``
     - Passed on the second run. The first, with the virtual clock, had
       -9.8 ps of hold slack at BC on an output.
   * - ``obl_csr``
     - Passed on the first run with the present constraints.
   * - ``obl_load_pipe``
     - Passed again with the deferred loads, on the first run of that RTL
       (18,166 cells), with 4,250 router violations after the first pass
       and none after the fourth, in 24 minutes at up to 8.0 GB. Before
       that, passed on the second run. The first, globally routed with +47.1 ps
       of setup and +10.0 ps of hold slack, was ended by a kill signal 50%
       into the first pass of detailed routing while the machine was short
       of memory.
   * - ``obl_verify``
     - Passed on the second run, which routed the placement of the first
       again. The first was stopped 30% into its second pass of detailed
       routing (4,769 violations so far) to leave memory to the test runs.
   * - ``obl_store_buffer``
     - Passed on the second run, the first with a free site beside every
       cell. Its detailed routing went from 12,634 violations after the
       first pass to none, in 34 minutes on six threads and at up to
       14 GB. An earlier start of that step,
       beside the predictor's run, was killed at 12 GB in its first pass
       when the machine ran out of memory. The first run, at a fixed
       placement density of 0.40, was stopped at 9 GB, 30% into its first
       pass with 3,249 violations so far.
   * - ``obl_bypass_pred``
     - Passed on the sixth run, with hold repaired to 20 ps, at +1.8 ps of
       hold slack at BC. The run before it, with the present floorplan and
       hold repaired to 10 ps, had no router violation but failed hold at
       BC by 1.5 ps at a macro's write data input (``wd_in[14]``), which
       came out 11.6 ps faster after detailed routing than after global
       routing. A margin of 30 ps stopped clock tree synthesis at the
       flow's limit on hold buffers, and 20 ps took 3,838 of them. The
       earlier runs: with a 2 um macro halo, clock tree synthesis could not
       place one clock-tree load between two macros. With a 7 um halo on a
       239 um die at 25% utilization, detailed routing was stopped at
       15 GB. With the present macro array and the macros of a column
       abutted, the router kept 24 M4 spacing violations at the read data
       pin in the bottom corner of each macro, against the macro below, for
       13 passes, so the macros are now 0.48 um apart.
   * - ``obl_svw``
     - Passed on the second run, the first with a free site beside every
       cell. Its detailed routing went from 18,097 violations after the
       first pass to none in six passes, in 50 minutes on six threads and
       at up to 19 GB. The first run, at a
       fixed placement density of 0.40, was globally routed with +351.4 ps
       of setup and +10.5 ps of hold slack and stopped early in its first
       pass of detailed routing.
   * - ``obl_bypass_rename``
     - Passed on the second run, the first with a free site beside every
       cell, once its detailed routing was run to the end. That step went
       from 12,816 violations after the first pass to none in eight passes,
       in 31 minutes on eight threads and at up to 18.9 GB. The first run, at a fixed placement density of
       0.40, was globally routed with +39.4 ps of setup and +9.7 ps of hold
       slack and stopped early in its first pass of detailed routing.
   * - ``obl_commit_pipe``
     - Passed again with the loads performed at commit, on the first run of
       that RTL (51,860 cells, 42.0% utilization), with 13,285 router
       violations after the first pass and none after the fourth, in
       44 minutes on eight threads at up to 20.6 GB. Before that, passed on
       the third run, the first on a 140 um die with a pin on
       every track (41.3% utilization). Its detailed routing went from
       14,509 violations after the first pass to none in eight passes, in
       37 minutes on eight threads and at up to 19.2 GB. The two runs
       before it, on a 210 um die at two tracks a pin (18.3% utilization),
       did not reach detailed routing: the second was globally routed with
       +54.3 ps of setup and +10.0 ps of hold slack, and the first was
       stopped after clock tree synthesis with +19.1 ps of setup and
       +10.0 ps of hold slack. At 50,869 cells it is the one run above
       40,000 cells.

Earlier runs of ``obl_bypass_rename`` at 54,575 cells, with a virtual clock
for the port delays, did not finish detailed routing either: the best, at
46% utilization, had 2,215 router violations left after two passes at
17 GB. A virtual clock with a fixed latency made outputs driven straight
from a flop fail hold at BC in the small units, which is why the port delays
now refer to the clock arrival at one of the unit's registers.

Failing runs and missed targets
-------------------------------

The figures below were measured by ``make test`` (top-level list, after
``make kernels``). The targets are those of the specification: under 30
bypass misspeculations per 10,000 committed loads and at most 5% of loads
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
       a cycle, because they share the one commit port. The eviction that
       stamps each marked load's line sends other loads to re-execution as
       well, so 8.7% of the loads retired in the measured window re-executed
       (commit-port reads counted by the testbench), not 5%. The rate at
       exactly 5% has not been measured. The specified target, on a
       hit-only stream, is met by ``commit_throughput`` (2.000 and 2.000,
       with 2.1% of its loads re-executed).

The kernel figures depend on two choices of the testbench that the
specification does not fix: an L1 model of 512 lines that evicts the line
filled longest ago, and a one-bit branch predictor per PC that decides which
branches are mispredicted.

Coverage
--------

``make coverage`` passes in ``.ci/run``, with 2,472 of 2,472 lines,
6,262 of 6,280 branches and 88 of 89 cover points
(``verification.rst``, section Coverage). The lowest file is
``obl_commit_port.sv`` with 185 of its 190 branches. Verilator keeps
one record per point and per testbench hierarchy, so a branch that one
testbench reaches and another does not counts once as missed.

Cover points that no run reaches are waived in
``dv/coverage/cover_waivers.txt``, one line each with its reason, and
``make coverage`` accepts an unhit point only when it is listed there. A
listed point that is hit, or that is not a cover point in the data, fails
the target. The file waives one point, ``c_log_sweep_behind``, which traffic
that follows the interface cannot reach.

CI time
-------

The specification aims at half an hour for CI with coverage, formal and
mutants. One whole ``.ci/run`` on this tree, in a clean clone with an empty
``HOME``, on all 8 cores of a machine that was also building a gate-level
model, took about 24 minutes: 106 s (lint), 64 s (elab) and 287 s (formal)
beside 595 s for ``make test``, then 802 s for ``make mutants`` beside the
coverage merge. Its CPU time was not recorded. An earlier whole run on all
8 cores of a more loaded machine took 6,057 s of CPU time, about 51 minutes
on 2 cores if both stay busy, so on a 2-core machine CI would miss the
half-hour aim. Nothing was run on a 2-core machine. The SVW suite is
built at ``-Os`` also for the mutant copies, because its table selects loop
over every entry and a run took 330 s at ``-O0`` against 71 s at ``-Os``.

The parts below were measured on an earlier tree, one at a time with one or
two jobs on the shared machine (load average 13 to 18), so the CPU times
are somewhat longer than on a quiet one.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Part
     - CPU time
     - How it was measured
   * - Top model build, coverage, ``-Os``, split
     - 1,063 s
     - ``make -j2 build/sim/top/built``
   * - The 59 top runs
     - 560 s
     - ``make test-runs SUITES=top``, three runs known failing, and
       ``top/ssn_wrap`` alone took 432 s of wall-clock time
   * - Unit builds
     - 820 s
     - each suite's ``built`` target as CI now builds it, apart from
       ``rename``, which is the 284 s of an earlier build
   * - Unit runs
     - 350 s
     - ``make test-runs SUITES=<suite>`` for each suite, every run passing
   * - 37 mutant copies, built and run
     - about 2,880 s
     - one unmutated copy per table test, timed as ``run_mutants.sh`` runs
       it, times the number of copies of that test (a killed copy can take
       longer, mutant 17 took 132 s against 104 s)
   * - Lint, elaboration, proofs and proof simulations
     - 354 s
     - earlier measurement, unchanged since
   * - Coverage merge
     - under 5 s
     - ``verilator_coverage`` on the top data files

Most of the time now goes to the top build, ``top/ssn_wrap`` and the mutant
copies of ``commit_pipe``, ``rename``, ``svw`` and ``verify`` (90 s to 210 s
each, ``svw`` with 92 s of it in Verilator itself). The changes that got here
were measured as follows.

- Unit models are compiled as one C++ file. At ``-O0`` the C++ compile of
  ``store_buffer`` took 50 s against 95 s, and the whole ``load_pipe``
  build 28 s against 97 s. At ``-Os`` the one file of ``rename`` took
  441 s against 284 s split, so ``rename`` and the top model stay split
  there.
- ccache (``SIM_OBJCACHE`` in the Makefile) keeps the runtime objects. The
  C++ compile of a second ``commit_pipe`` mutant copy took 77 s against
  93 s without it.
- ``bypass_pred``, ``store_buffer``, ``svw``, ``csr`` and ``reset_sync``
  are now built at ``-O0`` like ``commit_pipe`` and ``verify``. Their runs
  take seconds, apart from ``store_buffer`` (about 50 s at ``-O0`` against
  10 s) and ``svw`` (54 s). ``store_buffer`` took 85 s in all, one file at ``-O0``,
  against 216 s split at ``-Os``. ``load_pipe`` (97 s against 187 s) and
  ``rename`` (its ``ssn_wrap`` run ran past 220 s at ``-O0`` against 60 s)
  keep ``-Os``.
- ``-O1`` for the top model took 1,058 s to build against 1,063 s at
  ``-Os``, so it was dropped and its runs were not timed.
- The mutant copies run one per core with one build job each, and start
  beside the coverage merge. The four longest runs start first.

No run was shortened. ``top/ssn_wrap`` needs more than 2^17 stores to wrap
the SSN twice (it now commits 134,000, about twice as many as when the parts
above were timed), ``rename/ssn_wrap`` does not check that the SSN
crossed its wrap twice, so it cannot be cut safely until it does, and the
kernel runs measure the targets of the specification. The four proof simulation models
match no suite model, so there is nothing to share with them.

``top/ssn_wrap`` is near the wall-clock limit of a run (``TEST_TIMEOUT``,
600 s). With two wraps ``make run-one RUN=top/ssn_wrap:1`` took 127 s of
wall-clock time, but 430 s once on a more loaded machine, and on 2 cores
beside the proofs it may pass that limit and fail.

Weaknesses found by review and by the tests
-------------------------------------------

- The refetch id stays set when the op at its ``rob_id`` never reaches a
  load pipe. The rename rules make a refetched load normal or delayed, so
  this needs an instruction stream that changes between the flush and the
  refetch. A later load that is given the same ``rob_id`` after the ROB ids
  wrap is then performed at commit, which costs a serialization but no
  wrong value. A full flush of any cause clears the id.
- A load performed at commit serializes the commit pipeline. This happens
  once per misspeculation or re-execution miss and for a load whose
  out-of-order access faulted, and the kernel runs do not report how many
  cycles it costs.
- Requirement 6 has the SSBF take the current SSN on invalidations and
  evictions. The design gives them their own event count, which loads
  capture in LD1, and a tagged stamp table by line instead (design review
  R6), so that a stream of evictions without stores does not send every
  load to re-execution. Load-load ordering across cores is enforced by the
  stamp check in the same place as the SSBF check.
- The 12-cycle misspeculation target is measured by ``misspec_latency`` with
  L1 and DTLB hits only. An oldest load whose re-execution misses L1 waits
  for the fill before it is compared, and one whose commit DTLB lookup
  misses waits for the walk, so either can reach the front end later than
  12 cycles after it became the ROB head.
- The unit testbenches are not independent of the RTL. Their expected
  values come from models written from the specification, but only the
  top-level testbench is independent of the RTL.
- A tag orphaned by a squash or flush is returned only through a free entry
  whose release input was idle, at most two per cycle. If all 8 release
  entries were valid every cycle, it would wait without bound.
- A commit DTLB miss waits for the walk only when the op is the first of its
  C4 group and C5 to C8 are empty. Any other miss flushes, even when the op
  would become the oldest a few cycles later.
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
- A load of either granule of a split store is trained against it, but the
  bypass check fails on every split store. A load that the predictor then
  sends to bypass from such a store re-executes each time it meets it, even
  when its value is right. No test measures how often this happens.
- ``REEXEC_MISS`` counts only re-execution misses that flush, and
  ``LOADS_REEXEC`` does not count the repeated reads of an oldest load that
  waits for a fill.
- Because the log sweep cannot fall behind, no test sees its ``behind``
  lower ``lsu_l1_event_ready``. That path is the same OR that the stamp
  sweep drives, which ``event_sweep_falls_behind`` does test.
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
- The kernel test takes the split of re-executions by filter term only from
  ``REEXEC_SSBF``, ``REEXEC_STAMP``, ``REEXEC_BYPASS`` and ``REEXEC_AGED``
  and checks only their sum against ``LOADS_REEXEC``. The testbench cannot tell which load a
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
- The delayed-load buffer checks cannot always name the load due to leave.
  When both LD1 slots hold a low half and no load leaves, any parked load
  that may have been ready by the SSN_drained values the checker accepts,
  and is not younger than one that was surely ready, can be the one left
  aside. When a squash removes the leaving load before its LD1, any load
  squashed then can be, and until the result of a leaving load names it,
  so can a younger parked load of the same address. In the cycle after such
  a departure, those loads are not counted as younger parked loads. A load
  named by its result is checked again against the loads parked when it
  left, and a departure that another one may yet turn out to have been is
  checked once both are named.
- A pipe's ready is low in the cycle after a departure both when the leaving
  load crosses a granule and when the next departure goes to the same pipe,
  which happens while the other pipe's LD1 holds a low half. When parked
  loads of both kinds share the leaving load's address, the checker decides
  a cycle later, by the next LD1 address or the LD2 result. No run of the
  list reaches that case (``random_corner`` seeds 1, 3, 4, 7, 8, 12, 20 and
  21 and ``delayed_load`` seed 1 were counted), so that decision is not
  exercised. Seed 7 has one departure whose low ready came from the next
  departure, with no crossing load of that address parked.
- ``delayed_load`` seed 1 passes on a copy of the RTL with a deliberate
  fault that lets the youngest ready entry of the delayed-load buffer leave
  instead of the oldest. ``random`` seed 1 and ``random_corner`` seeds 1 and
  7 fail on that copy with the order check, and the load pipe unit runs
  ``delayed`` and ``mixed`` seed 1 fail on ``a_pick_oldest``.
- In ``delayed_load`` seed 1, ``random_corner`` seed 1 and ``kernel`` seed 1
  the delayed-load buffer saw 176, 583 and 359 push-outs and 2,562, 9,558 and
  2,332 replays on a full buffer, and in none of them was the load leaving
  in that cycle younger than the pushed-out or replaying load. The rule that
  sets the leaving load aside is therefore not exercised by these runs.
- The litmus tests model the second core as a sequentially consistent agent
  that writes through the event port and reads the reference memory
  directly. They check the outcomes that RVWMO forbids with fences, and they
  print the others without requiring the relaxed ones, which this engine
  never produces for loads because every load is verified at its commit.
- ``aq`` is checked only through the loads behind an LR or AMO, which must
  read memory no older than the op. ``rl`` has no check of its own, because
  every LR, SC and AMO must find all older stores drained anyway.
- The reference memory settles a store that the last drain write may have
  carried through merging only at the next drain write or LR, SC or AMO. A
  reset before then discards the SB, and the load bytes noted against that
  store are then never checked. A run whose last drain write leaves such a
  store open never counts as drained, so it ends at the cycle limit.
  ``merge_remote_write`` ends with a store to another granule for this
  reason.
- ``atomics``, ``prediction_at_atomic``, ``misaligned_split``,
  ``misaligned_random``, ``random_corner`` and ``ssn_wrap`` were shown to
  fail on an RTL without LR, SC, AMO, split accesses and the wrap sweep.
  ``invalidate_after_execute``, ``fence_litmus``, ``litmus_sb`` and
  ``litmus_mp`` were shown to fail with a copy of the testbench whose L1
  model hides remote writes from the engine. No planted RTL fault was run
  against them. ``stamp_set_pressure`` was shown to fail with a copy whose
  L1 model sends the report of the load's line to another set in the rounds
  where exactly four other lines follow it, which is what a stamp table that
  ignored its floor would show those loads. No RTL fault was run against it.
- ``stamp_set_pressure`` checks its loads against a model of one stamp set
  with the specified 32 sets and tag fold. At another number of sets only the
  rule that a load whose own line was reported between its L1 read and its
  C4 must re-execute, the values and the counters are checked, and the
  floor-only cases are not counted.
- The performance targets of the specification hold for the full sizes, so
  at reduced sizes ``commit_throughput`` and its two variants and ``kernel``
  print their figures without checking them (``verification.rst``, section
  Layout sizes). At ``LAYOUT_SIZES`` the histogram kernel misspeculates 34.0
  times per 10,000 committed loads, above the full-size target of 30, and
  23 of its 29 misspeculations come from normal loads at one PC that read L1
  before their store drained. Why more of those loads are renamed normal at
  these sizes has not been analysed. ``commit_throughput_reexec_5pct``,
  which misses its target at full size, passes at the layout sizes because
  its rate is not checked there, so ``make test-layout`` asks for its
  removal from the known-failing list, which holds for full size only.
- In ``make formal`` the store-buffer ordering proof runs on 4 SB entries,
  the SSBF and verify proof on 4 SSBF entries, and the sharing-counter proof
  on 4 tags with 2 of the 8 checkpoints. Only the store-buffer properties
  also run at the full size, and only in simulation.
- The SSBF and verify proof holds the SSBF wrap sweep idle. The sweep is
  checked only in simulation, by the SVW checker's window assertion.
- The sharing-counter proof shows that a tag whose last reference is gone is
  returned in the next cycle or waits in the pending vector, but not how long
  it waits there.
- The mutant table has one waived survivor (mutant 9), which changes only
  how fast orphaned tags return.
- ``.ci/run`` builds the mutant copies with ``SIM_CXX_OPT=-O0``, which now
  gives way to a suite's own setting, so the SVW copies are built at
  ``-Os``. Their C++ compile takes longer than at ``-O0``.
- ``make lint`` also lints the top and its checkers at ``LAYOUT_SIZES``, and
  that build waives nothing beyond the waivers of the full-size builds. It
  is clean. The tag, index and checkpoint types keep their full widths, and
  the units that index a reduced table with them cast the index to the
  table's own width.
- The predictor keeps its 512 sets at the layout sizes, because its rows
  are the RAM macros.
- ``STAMP_SETS`` above 32 is refused only by the SVW checker
  (``obl_svw_chk``). The RTL takes the width of the stamp set index from the
  package, so a build without the checkers, such as synthesis, accepts
  ``STAMP_SETS=64``. Verilator lints ``obl_top`` at that size with
  ``-Wall`` and no message. Sets 32 to 63 are then never written or read,
  their sweep steps are wasted, and the tag leaves out PA[11], so two lines
  that differ only in PA[11] share one stamp. That costs re-executions and
  never a wrong value.
- The SVW and rename unit suites run at the full sizes only.
  ``obl_svw_tb`` can be built at another ``STAMP_SETS``, but its model
  takes ``SSBF_ENTRIES`` and ``SAL_ENTRIES`` from the package, so the SVW
  at ``LAYOUT_SIZES`` (128 SSBF entries, 16 log entries, 4 stamp sets) is
  checked only through ``make test-layout``, where ``stamp_set_pressure``
  does not use its stamp model. One build of the SVW suite at
  ``STAMP_SETS=4`` with the full SSBF and log
  (``make test-runs SUITES=svw svw_SOURCES="-GSTAMP_SETS=4
  dv/unit/svw/obl_svw_tb.sv"`` in a build folder of its own) passed seeds 1
  to 3. It is not in any run list, because a suite cannot pass a parameter
  to its testbench. The rename unit at 96 tags, 2 checkpoints and 16 SRQ
  entries has no unit run either.
- The directed tests of ``obl_tb_tests_bypass.svh`` (``bypass_direct_zero_cycle``,
  ``r1_narrow_bypass``, ``r3_extract_overwrite``, ``bypass_squashed_store``,
  ``delayed_load``, ``prediction_at_atomic``, ``path_sensitive_bypass`` and
  ``share_limit``) run with ``REEXEC_ALL`` set, because the configuration
  sets it by default and their base class does not clear it. Every bypassing load in them
  re-executes, so their values do not depend on the bypass check at C4.
  That check is exercised by the random tests, ``ssn_wrap``,
  ``split_store_log``, ``bypass_younger_overlap`` and
  ``narrow_store_wide_load``.
- In ``delayed_fanout`` twelve loads wait on one store, and while drains are
  refused the loads that find the delayed-load buffer full replay again and
  again: seed 1 at full size saw 5,940 replays with ``OBL_REPLAY_DLB_FULL``
  for 576 retired loads. The specification allows this, and the test checks
  values and the buffer rules, not the issue slots that the replays take.
- Some back-pressure and hazard rules are checked only by the unit
  testbenches, and no top-level test aims at them or counts them. The top
  runs of ``make test`` do not reach the two sweep holds at all (cover
  points ``c_ssbf_sweep_behind`` and ``c_stamp_sweep_behind`` read 0 over
  the top data files alone). Whether they reach the SB span hold is not
  known, because it has no cover point:

  * the rename rows for a load and store in different register files, an
    FP load narrower than 8 bytes and an offset that is not a multiple of
    the size (``rename`` unit), which ``random`` can reach but does not
    count;
  * a full training queue (``bypass_pred`` unit ``full`` and ``squeeze``);
  * the store hold when the SSBF sweep falls behind and the event hold when
    the stamp sweep falls behind (``svw`` unit ``store_sweep_falls_behind``
    and ``event_sweep_falls_behind``);
  * the store hold while the SB spans 2^12 SSNs (``svw`` unit
    ``drain_span_hold``);
  * a bypassing load that re-executes because its line's stamp is newer
    than the event count logged with its store (``verify`` unit
    ``bypass_check_cases`` and the Murphi model).
- The predictor's layout passes hold at BC with +1.8 ps, after hold was
  repaired to 20 ps on the estimated parasitics. Its macro write data
  inputs come out about 18 ps faster after detailed routing, so a small
  change of placement can make that path fail again.
- ``recovery_pressure`` and ``recovery_back_to_back`` set no minimum for
  re-execution-miss and commit DTLB-miss flushes at a resource limit. Both
  need an eviction at the right moment, and in seed 1 at full size they came
  1 or 2 and 13 or 18 times. At full size their free list runs empty only in
  the periods and the free-list passes in which the core model keeps back
  all but 96 tags, because a 256-entry ROB cannot use up 320 free tags.
- In those two tests the SRQ check at take and the check that every op
  retires once have been shown to fail on copies with a deliberate test bug,
  but the value check of bypasses renamed after a recovery has not. It is
  the reference model's load check, and no copy with a wrong value in only
  those bypasses has been run against them.
- ``make pnr`` does not check the maximum slew, capacitance and fanout of
  the final report. The ``obl_svw`` run lists one maximum-slew violation
  there, 333.8 ps against the 320 ps limit at the input of a placement
  buffer in its store address log.
- The port-delay check of ``scripts/pnr_check.sh`` is newer than the
  ``obl_bypass_pred``, ``obl_svw``, ``obl_store_buffer``,
  ``obl_bypass_rename`` and ``obl_commit_pipe`` runs in the README. Their
  reports were checked again with it (``make pnr-check``) and pass. The
  other six units were laid out again with it and pass with the same
  figures.
- ``make pnr-table`` reads the check result left in each unit's build folder
  and cannot tell which tree or which version of the check produced it.
- ``register_header`` checks only the macros that ``dv/tb/obl_tb_regs.cpp``
  lists. A macro added to ``sw/obl_regs.h`` without a row there is not
  checked, and one removed from it stops the top build, so every top run
  fails. The header is compiled as C++ only, never by a C compiler.
- The gate-level reset checks drive idle inputs only. The register read tags
  and the SVW table indices have no valid bit and are not checked for known
  values. The rename unit's reset check does not look at its outputs while
  reset is held.
