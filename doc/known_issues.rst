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
   * - Misaligned accesses
     - Split accesses are not built. A load or store that crosses an 8-byte
       granule raises the address-misaligned exception at C8, which RISC-V
       allows but the requirements do not.
   * - LR, SC and AMO
     - Not built. They enter C1 alone as serializing ops and raise an access
       fault at C8 (``OBL_EXC_LOAD_ACCESS`` for LR, ``OBL_EXC_STORE_ACCESS``
       for SC and AMO). ``lsu_prf_commit_write`` is never valid. Their rules
       are in the specification (Fences and atomics), and design review cases
       S2, S4 and S5 apply to them. A prediction that points at an AMO or SC
       cannot arise yet, because none is ever renamed as a store target.
   * - SSN and stamp wrap sweep
     - Not built. SSBF values and stamps are never clamped and
       ``lsu_l1_event_ready`` never goes low. The filter for cache-reading
       loads stays safe without it, because a wrapped compare can only make a
       load re-execute when it need not. The bypass check compares for
       equality and needs the sweep: a store address log entry left 2^16
       stores behind can match a new ``pred_ssn``. The random tests stay far
       below 2^15 stores, and there is no test of SSN wrap with loads in
       flight.
   * - Coverage target
     - ``make coverage`` does not exist, so line and branch coverage are not
       measured.
   * - Synthesis and timing
     - ``make synth`` has not finished on the full design. A run on this
       machine was still in technology mapping after more than an hour, so
       there is no area or timing figure, and the 2.5 ns timing of RN1, RN2,
       the C4 table reads, the C5 bypass check and the C7 write gate is
       unmeasured. A pre-placement estimate of the SVW unit with the C4
       forwarding missed 2.5 ns by 374 ps on high-fanout index decode nets.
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
   * - ``top/kernel`` seed 1 (stack_spill)
     - 192.6 misspeculations per 10,000 of 4,622 committed loads, 3.79%
       re-executed. Most come from spill and fill pairs whose distance
       changes with the call path.
   * - ``top/kernel`` seed 3 (pointer_chase)
     - 9.26% of 8,193 committed loads re-executed, no misspeculation. The
       list is larger than the testbench's 512-line L1, so every miss evicts
       a line, and each eviction stamps one of only 128 stamp rows, which
       makes loads to other lines of that row re-execute (review case R6 is
       only partly solved by the stamp table).
   * - ``top/kernel`` seed 4 (histogram)
     - 326.7 misspeculations per 10,000 of 8,539 committed loads, 11.64%
       re-executed. The bin a load reads depends on data, so its distance
       to the last store of that bin changes from one load to the next.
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
- The top-level testbench cannot see the predictor's training queues. It
  accepts a rename refusal with room in the SRQ for up to 16 cycles outside
  the 12 cycles after a flush, a bound of its own.
- A tag orphaned by a squash or flush is returned only through a free entry
  whose release input was idle, at most two per cycle. If all 8 release
  entries were valid every cycle, it would wait without bound.
- A commit DTLB miss of an op that is not the first of its C4 group always
  flushes, even when the op would become the oldest a few cycles later.
- The bypass predictor's directed unit tests do not cover a load that hits
  in both tables with different distances, so an inverted preference is
  caught only by the random unit test.
- The verify unit testbench models an invalidation as a stamp update and
  never changes memory under a load. Its S1 cases check the re-execution
  decision, and the top-level tests check values.
- The store address log entry of a split store will show only its high
  granule, so ``train_logged`` would stay low for a load of the low granule.
  Split stores are not built yet.
- ``REEXEC_MISS`` counts only re-execution misses that flush, and
  ``LOADS_REEXEC`` does not count the repeated reads of an oldest load that
  waits for a fill.
- The mutant table has one waived survivor (mutant 9), which changes only
  how fast orphaned tags return.
