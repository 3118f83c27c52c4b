Oberlin-LSU verification
========================

The block is verified at three levels. Each unit that carries real control
has a self-checking unit testbench. The top level has one class-based,
constrained-random testbench with one transaction-level reference model,
written from ``interface.rst`` without reading the RTL. The ordering protocol
was model-checked in Murphi before the SVW and verify RTL was written. Every
run starts from random register contents with assertions on, including the
bound checker modules in ``rtl/obl_chk.f``.

``make test`` builds every testbench and runs the lists in
``dv/tests/cases/<suite>_tests.txt`` on fixed seeds. A run passes only with
exit status 0, a ``PASS`` line, and no ``FAIL``, ``%Error`` or ``%Fatal``. A
run that cannot build, crashes or passes the wall-clock limit fails. Runs in
``dv/tests/cases/known_failing.txt`` are reported but not counted, and each
has its line in ``known_issues.rst``.

Unit testbenches
----------------

The unit testbenches were written by the designers of each unit. Their
expected values come from small models written from the specification, not
from the RTL, but they are not independent of the unit's author, which the
top-level testbench is.

===================  ============================================================
Suite                What it checks
===================  ============================================================
``rename``           Every output of the SSN allocator and bypass rename each
                     cycle, with random groups, squashes, flushes, resets and
                     driven predictions that reach every row of the decision
                     table, the SRQ full, SSN wrap and the sharing limit
``load_pipe``        Every port every cycle against a cycle model: timing,
                     alignment, extension, NaN-boxing, replays, faults, kills
                     and the delayed-load buffer
``commit_pipe``      Admission, lanes, read ports, DTLB retry, verdict use, the
                     C7 write gate, interrupts, fences, retire and flush
``store_buffer``     Coalescing, drain order under backpressure, search, SSN
                     order, resets in traffic, against a model and two memory
                     images
``svw``, ``verify``  Table writes and reads, forwarding, port sharing, retry
                     and hold, merge order and verdicts against an in-order
                     pass over the program
``csr``              Register map, write and event collisions, reset values
``reset_sync``       Assertion and release of the synchronizer
``bypass_pred``      Reset sweep, training rules, replacement, slots, queue
                     full and flush against a model of the tables
===================  ============================================================

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The top-level testbench drives ``obl_top`` from models of every neighbour and
checks what comes back against one transaction-level reference model. It is
written from ``doc/interface.rst`` alone, in plain SystemVerilog classes that
Verilator 5.052 runs (no UVM, no ``randomize()``). Every random choice comes
from a seeded xorshift generator, so a test name and a seed give one run.
Every run starts from random register contents (``--x-initial unique`` and
``+verilator+rand+reset+2``) and has assertions on, including the bound unit
checkers of ``rtl/obl_chk.f``.

Structure
^^^^^^^^^

``obl_tb_top`` holds the clock, the DUT with its ports connected by name to an
interface, and a cycle watchdog that fails a run which stops retiring while it
still has work. The environment runs one loop per cycle. It drives every input
at the falling clock edge, lets the combinational outputs settle, samples
every output and then updates the models. Reads of the PRF and of memory are
taken before the writes of the same cycle, which gives the "old value" outcome
that the specification asks for.

=========================  ==================================================
Class or file              Role
=========================  ==================================================
``obl_tb_core``            Program, front end, rename map and free list (384
                           tags, 8 checkpoints), reference counts of shared
                           registers, ROB (256 entries), branch squash and
                           full-flush recovery, retire and tag checks
``obl_tb_sched``           Scheduler and load-pipe checker: issue when the
                           base (or an extract op's source) is ready, reissue
                           after a replay with a random delay, LD1 to LD3
                           timing and values, and the delayed-load buffer as
                           seen from the ports
``obl_tb_prf``             Register values and the read ports
``obl_tb_tlb``             Page table with normal, page-fault, access-fault and
                           read-only pages, misses that fill after a delay
``obl_tb_l1``              Line residency, fills with random latency, ppn
                           mismatches, drain backpressure, evictions and
                           remote writes reported on ``l1_lsu_event``, and an
                           optional capacity with evictions of the oldest line
``obl_tb_refmem``          Reference model (below)
``obl_tb_stream``          Reads a kernel stream written by
                           ``scripts/kernel_trace.py`` into a program
``obl_tb_csr``             Register port driver
``obl_tb_env``             Builds the models, applies reset, runs the loop
``obl_tb_tests*``          One class per test, ``obl_tb_factory`` maps names
``obl_tb_if_chk``          Port assertions, bound into ``obl_top``
=========================  ==================================================

The program is a deterministic stream indexed by sequence number, so a flush
refetches from the flushed op. A mispredicted branch makes the front end fetch
wrong-path loads, stores, branches and ALU ops until the branch resolves and
the core squashes them. ALU results are written into the PRF by the testbench
at random times after rename. Addresses come from base registers that point
into a few pages, and most accesses go to two hot lines and two granules, so
stores and loads collide often.

The bypass predictor learns by PC, so ``random`` and ``long_random`` repeat a
loop body of 48 ops with fixed PCs and branch history. Later passes keep each
op's kind, registers and address. Positions 5 and 6 of every 16 ops hold a
store and a load of one granule (same size and address, a word inside a
doubleword, a byte under a doubleword), so every body trains direct, extract
and delayed outcomes. An exception op comes back in half the passes and any
other ALU op raises one in a single pass with ``pct_exc``, because an
exception in every pass would flush each bypassing load behind it before it
could retire.

The L1 model follows the rules of the specification for remote writes. A
remote write becomes visible to reads in the cycle after its report was taken,
and it is not visible before. An evicted line is not refilled while its
eviction report waits, and an eviction report queued ahead of a remote write
is taken first.

Bypass outcomes
^^^^^^^^^^^^^^^

The core model applies each RN2 result before it maps a younger op. An op that
reads or overwrites the destination of a load whose outcome has not arrived
is held in the front end, as the specification requires.

=========================  ==================================================
Outcome                    What the testbench does and checks
=========================  ==================================================
``OBL_OUTCOME_NORMAL``     Issue as before. Bypass fields must be 0.
``OBL_OUTCOME_DELAYED``    Issue with ``delayed`` and ``pred_ssn``
``OBL_OUTCOME_DIRECT``     Map the destination onto the store's data tag,
                           return the op's own tag to the free list, never
                           issue, and present the load to the ROB at once.
                           The payload ``dest_tag`` must equal that data tag,
                           ``bypass_shift`` and ``extract_valid`` must be 0.
``OBL_OUTCOME_EXTRACT``    Issue an extract op with ``src_tag`` =
                           ``bypass_tag`` and ``extract_shift`` =
                           ``bypass_shift``. It must make no DTLB or L1
                           request and write the shifted, extended value.
                           ``extract_tag`` must equal the source.
=========================  ==================================================

For a bypass the source must be the data tag of the store with SSN
``pred_ssn`` (or of the store in ``bypass_slot`` of the same group), and
``bypass_tag`` must name it in both cases. The retired value of a bypassing
load is read from the tag that holds it, so the reference model checks
direct and extract loads like any other load.

A delayed load whose store has not drained must make no request in LD1 and
park. SSN_drained is known to the testbench only to within the values that
the ``ref_ssn`` check accepts, so a park or a request is accepted when one of
those values allows it. A load that leaves the buffer is matched by its
address when a pipe's issue ready was low in the cycle before. It must be
ready by SSN_drained two cycles before its LD1 (ready in the cycle after the
store drained, leaving one cycle later), and no older parked load may be
ready by every accepted value at that time.

Tags and references
^^^^^^^^^^^^^^^^^^^

Every tag carries a count of retired mappings, live bypass references and
live ownership by its own op. A retire releases, in free entry j, the
previous tag of the op in position j, and in entries 6 and 7 the extract
source of load lane 0 and 1. When a release removes the last reference, that
entry must return the tag one cycle later, and when several entries release
one tag the highest must return it. An entry whose release was valid must
otherwise stay empty.

A tag whose last reference goes with a discarded bypass must come back later
in an entry whose release was idle, at most two per cycle. When a flush in
the retire cycle removes the other references of a released tag, the tag may
instead come back in its release entry. The drain at the end of a run waits
until every such tag has come back, and then every tag must be free or
mapped, with no bypass reference left. The port assertion
``a_free_after_retire`` allows at most two valid free entries that no retire
of the previous cycle can explain.

Rename ready
^^^^^^^^^^^^

The ready may be low in reset, in the 513 cycles after the port quiet time
(below), in a squash or flush cycle (when the core presents nothing), when the
SRQ cannot take the group, and while the bypass predictor stalls rename. The
SRQ is taken to have room when the stores renamed and not retired, plus those
of the group and those that retired in the previous cycle, fit in its 96
entries.

A refusal with room in the SRQ is accepted in the 12 cycles after a flush,
because the predictor writes the training requests queued before the flush
in that time. Any other refusal with room is put down to a full training
queue. The testbench cannot see those queues, so it bounds them instead: a
group refused with room must be taken within 16 cycles unless a squash, a
flush, a reset or a refusal with a full SRQ comes first. The bound is the
testbench's own, since the specification gives none. A longer run fails the
test. Every run prints the predictor stalls within 12 cycles of a flush and
elsewhere, each with its longest run.

Reset
^^^^^

``rst_ni`` starts high and falls just after time 0, so the asynchronous reset
sees a falling edge. It rises between edges in the release cycle R, and the
synchronizer keeps every port quiet in R and R + 1. In the cycles of a reset
only the port assertions look at the outputs. They check that every ready and
valid output is low in reset and in the two quiet cycles, from the first clock
edge of every reset except the very first edge of the run. With random initial
state the synchronized reset inside the block can start low, sees no falling
edge, and acts only at that first clock edge. A reset later in a run is
checked from its first edge.

After the quiet cycles, rename ready stays low for the first cycle after the
synchronized release (R + 2) and for the 512 cycles of the predictor sweep
(R + 3 to R + 514), so the reset tests expect it to rise exactly in cycle
R + 515. The register port and the event port are open from R + 2, and the
issue ready of each pipe must rise in R + 3. ``STATUS`` read in the first
rename-ready cycle must hold SSN_commit and SSN_drained 0 and the number of
event reports taken before that cycle.

Reference model
^^^^^^^^^^^^^^^

Memory is kept as a history of values per byte, each stamped with the first
cycle it is visible. Drain writes and remote writes add versions at the edge
where they transfer. The committed stores are kept in program order from
their C1 entry until they drain.

Every drain write must be the merge of the next committed stores in program
order, all to its granule, with their bytes. A store may not drain before the
cycle after its C7 write, a store that is later flushed must never drain, and
every committed store must have drained at the end of a run.

Every retired load is checked per byte. When the youngest older own store to
the byte has not drained by the retire, the load returns that store's byte.
Otherwise it returns a version of memory that was visible at some time between
the load's first issue and its retire, no older than the drain of its youngest
older own store and no older than the version an older load returned for the
byte. Behind a fence with writes in its predecessor set and reads in its
successor set, the window starts after the stores ahead of the fence have
drained. The upper bytes must be sign-extended, zero-extended or, for FP
loads narrower than 8 bytes, NaN-boxed.

The core model checks the rest of the ports: program order of retires, that
wrong-path and flushed ops never retire, that exceptions are raised exactly
for the faulting op with its cause and address, the flush rules for each
cause, the C1 entry limits (a granule-crossing access takes one lane, because
it traps instead of splitting), rename results and payloads two cycles after
the group was taken (including SSNs), and the free rules above. The last step
of every test reads all registers and compares them with the counts the
testbench kept. ``BYPASS_DIRECT``, ``BYPASS_EXTRACT`` and ``DELAYED`` must lie
between the outcomes seen outside flush cycles and that number plus those
seen in a flush cycle, whose results may or may not count.

Tests
^^^^^

The list with fixed seeds is ``dv/tests/cases/top_tests.txt``. Every test
runs all the checks above, and it fails when its own scenario did not occur
often enough.

==================================  ==============================================
Test                                Checks and measures
==================================  ==============================================
``smoke``                           A short stream with hits only, and register
                                    writes in a cycle a load retires
``random``, ``long_random``         Mixed traffic with squashes, misses, faults,
                                    interrupts, remote writes, evictions and drain
                                    backpressure over a repeated loop body, with
                                    at least 10 retired loads of each bypass
                                    outcome. ``long_random`` runs 20,000 ops.
``reset_idle``                      Three resets (1, 3 and 9 cycles) with no
                                    traffic, rename ready in R + 515, every
                                    register at its reset value in that cycle,
                                    traffic again after
``reset_mid_traffic``               Two resets in traffic, the SB discarded,
                                    rename ready in R + 515, a rename group and
                                    register reads in the first ready cycle
``first_cycle_access``              After each of two resets: register reads
                                    sent in R + 2 and answered, the event report
                                    taken in the first event-ready cycle, issue
                                    ready in R + 3, rename ready in R + 515 with
                                    the group taken in that cycle, the first
                                    load issue and the first commit group taken
                                    in the first cycle they are offered
``r1_narrow_values``                Narrow stores and loads that need truncation
                                    and extension
``r2_same_group_spill_fill``        Store and load to one granule in every pair of
                                    slots of one commit group, the load read early
                                    with a stale value
``r5_store_behind_flush``           Misspeculation, fault and interrupt, each with
                                    a store one group behind that must drain
                                    exactly once
``r8_reexec_miss``                  The load's line is evicted as it enters C1, so
                                    its re-execution misses L1: the oldest load
                                    holds, a younger one flushes (10 of each)
``misaligned_exception``            Granule-crossing accesses raise
                                    address-misaligned, misaligned accesses inside
                                    a granule complete
``fence_litmus``                    Store buffering against a second core
                                    modelled by a remote write, with and without
                                    ``fence rw,rw``
``fence_same_address_race``         ``ld x; fence rw,rw; ld x`` with a remote
                                    write of x at a delay that walks across the
                                    fence
``eviction_then_remote_write``      As above with an eviction of x's line
                                    reported ahead of the remote write
``fence_store_in_pipe``             ``sd x; fence rw,rw; ld y`` with an empty SB
``invalidate_after_execute``        A load reads x early and a remote write of x
                                    is taken before it commits
``hit_latency``                     Load-to-use on a hit, target 4 cycles
``commit_throughput``               Retired stores and loads per cycle over 1,500
                                    cycles of a hit-only stream of two loads and
                                    two stores per group, target 2 and 2. The
                                    window starts 400 cycles after rename ready
                                    first rises.
``commit_throughput_reexec_5pct``   The same stream with one load in twenty
                                    made to re-execute, target 2 and 2
``commit_throughput_reexec_all``    The same stream with ``REEXEC_ALL`` set,
                                    check 1 and 1
``misspec_latency``                 Cycles from C1 entry and from the ROB head to
                                    ``lsu_core_flush_c8`` for a value mismatch
``kernel``                          Replays one kernel stream (``+STREAM``)
``bypass_direct_zero_cycle``        A trained 8-byte store and load pair. The
                                    load's consumer must issue in the cycle after
                                    the store's data producer is done.
``r1_narrow_bypass``                ``sb``/``lbu``, ``sw``/``lwu`` and ``sb``/``lb``
                                    pairs after training, each bypassed at least
                                    10 times with the right truncation and
                                    extension
``r3_extract_overwrite``            The store's data register is overwritten
                                    and the overwrite retires before the extract
                                    op issues (the testbench holds extract ops
                                    until every older op has retired). The
                                    extract op must still read the store's value.
``bypass_squashed_store``           A wrong-path load bypasses from a wrong-path
                                    store with the same PCs. The refetched load
                                    must not use the squashed store's value.
``delayed_load``                    A word store with a doubleword load and a
                                    byte store with a halfword load come out
                                    delayed, park and leave the buffer
==================================  ==============================================

The bypass tests repeat a small loop body with fixed PCs and check their
counts only after the predictor has trained, so each one needs between 60
and 80 passes.

Kernel streams
^^^^^^^^^^^^^^

Each kernel in ``dv/tests/cases/kernels`` is built with
gcc-riscv64-unknown-elf and run on Spike with ``--log-commits``, and
``scripts/kernel_trace.py`` turns the commit log into a stream of loads,
stores, ALU ops, branches and fences (``make kernels``). The ``kernel`` test
replays the stream as its program. Each op keeps its PC and branch history,
registers start at zero as in Spike, and memory starts as the kernel found
it. A one-bit predictor per PC decides which conditional branches are
mispredicted, so wrong-path work and squashes appear. The L1 model holds 512
lines and evicts the line filled longest ago, with an eviction report for
each.

Every retired load is checked against the reference model and against the
value Spike loaded. At the end the test prints the committed loads, the
retired loads per outcome, the misspeculation flushes per 10,000 committed
loads, the fraction of committed loads that re-executed (a commit-port read
of the load's granule while it was in C5 to C7), the engine's
``LOADS_REEXEC`` and ``MISSPEC`` registers for comparison, and every
misspeculating load by PC with its count. The run fails at 30 or more
misspeculations per 10,000 committed loads or above 5% re-executed.

Results
^^^^^^^

The figures below come from ``make test SUITES=top`` after ``make kernels``.
All 36 runs of the list completed. 28 pass and 8 fail, and the failing ones
are listed in ``dv/tests/cases/known_failing.txt``.

==================================  ==============================================
Run                                 Result
==================================  ==============================================
The three reset tests               Rename ready rises 514 cycles after every
                                    release, one cycle before R + 515. Every
                                    other first-cycle access is taken.
``commit_throughput_reexec_5pct``   1.984 stores and 1.984 loads per cycle
                                    (target 2 and 2)
``kernel`` stack_spill              192.6 misspeculations per 10,000 of 4,622
                                    committed loads (target under 30), 3.79%
                                    re-executed
``kernel`` struct_copy              22.6 per 10,000 of 6,631, 0.41% (passes)
``kernel`` pointer_chase            0 misspeculations, 9.26% of 8,193
                                    re-executed (target at most 5%)
``kernel`` histogram                326.7 per 10,000 of 8,539, 11.64%
                                    re-executed
==================================  ==============================================

No run exceeded the 16-cycle bound on predictor stalls. The longest stall
within 12 cycles of a flush was 11 cycles (``random`` seed 1,
``misaligned_exception``, ``reset_mid_traffic`` and ``kernel`` histogram),
and the longest one elsewhere was 4 cycles (``kernel`` stack_spill, 749
cycles in 454 runs).

Protocol models
---------------

We checked the memory-ordering protocol with two Murphi models before the SVW
and verify RTL was written. Both are in ``model/`` and ``make model`` runs
them with rumur (Debian package ``rumur``), compiling the generated C with
``-O2 -mcx16``. They are not part of CI.

``obl_order_msg.m`` is the message model. One core runs the engine: loads
execute out of order (reading L1 with their ref and evt, or bypassing from a
store at rename), commit verifies them one at a time against the SSBF, the
coherence stamp and the store address log, re-executes through L1 and the
store buffer, and squashes on a mismatch. Stores coalesce and drain in order.
A second core writes through a directory, which invalidates our L1 line. The
L1 reports every invalidation and eviction to the engine. Any message that
arrives in a state that does not expect it is an error.

``obl_commit_pipe.m`` is the commit pipeline, cycle by cycle from C1 to C8,
with the SSBF and its wrap sweep, the stamp, the log, the store buffer and its
drain. It has the C4 forwarding from older stores of the own group and in C5
to C7, the C6 merge, the flush gate on C7 writes, the store-lane and sweep
stalls and the wait of an oldest re-execution that misses.

Both check the same properties. Every retired load returns its youngest older
store if that has not drained, or a value memory held between its issue and
its retire. Same-address loads never go back in coherence order. A load after
a fence or an LR.aqrl returns a value that memory still held when every older
store had drained. Every committed store drains exactly once and in order.
Every reachable state can still finish its program (deadlock and livelock).

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time
   * - ``obl_order_msg``
     - 3 ops on core 0 (216 programs, every bypass prediction), 1 or 2 writes
       on core 1, 2 granules in one line, 1 SSBF row, 2 SB entries, SSN 0 to 3,
       1 eviction
     - 4.5 million
     - 69 s
   * - ``obl_commit_pipe``
     - 7 programs of 2 to 4 ops, groups of up to 2, 2 granules in one line,
       2 SSBF rows, 5-bit SSNs wrapping during the run, 2 SB entries,
       1 eviction, 2 external writes
     - 0.33 million
     - 44 s

The models leave out byte masks, sizes and misaligned splits (every access is
one whole granule), AMO and SC (LR stands for them), delayed loads, branch
squash, exceptions and interrupts, the predictor and register sharing. The
pipeline model keeps groups to two ops, gives the commit port two reads per
cycle instead of offsetting the second re-execution by a cycle, and does not
wrap the event count. The second core is a sequentially consistent writer.

With the plan's rules as first written, the models found three faults, and
both models pass with the fixed rules the specification states: a bypassing
load ignored invalidations after its store committed, a fence released
younger loads while an older store was still in C1 to C7, and an LR read
before older stores drained. They also showed that an invalidation or an
eviction must reach the stamp table before the other core's write can
complete. The fence case and the two reporting cases are the directed tests
``fence_store_in_pipe``, ``fence_same_address_race`` and
``eviction_then_remote_write``. The bypassing-load case and the LR case become
tests when bypass outcomes and LR are built. The figures above were measured
with ``make model``.

Formal proofs
-------------

The formal proofs run SymbiYosys on the real RTL of the units, at the sizes
set in ``obl_pkg``, with small harnesses in ``formal/``. Each harness drives
its unit from free inputs and keeps only the rules that the specification
gives its neighbours. Yosys reads every property as a clocked
``assert property`` of one expression. The same source is also compiled by
Verilator, where each harness runs under a random driver
(``formal/obl_<unit>_formal_sim.sv``) with the properties as concurrent
assertions. ``make formal`` runs both, and it fails on any task that does not
end in PASS, including a time-out or an induction that stays undecided.

Store buffer
~~~~~~~~~~~~

We check that every committed store drains exactly once, in program order.
Two bytes are watched, and every write to a watched byte carries its write
count there as data. The byte value seen on a drain port then tells which
write left. The buffer only moves data, so labelled data stands for any data.
Bytes nobody watches are written as zero, which no label can be, so a byte
taken from the wrong lane still shows up.

========================  ====================================================
Property                  Statement
========================  ====================================================
``a_port*_in_order``      A watched byte leaves with a label above every label
                          that left before it, so no write leaves twice or out
                          of order.
``a_port*_was_written``   A label that leaves has been written.
``a_none_lost``           When the buffer is empty, the youngest write of each
                          watched byte has left.
``a_older_left_first``    When a tracked write to the second byte leaves, every
                          older write to the first byte has left (or left in the
                          same transfer).
``a_occupancy``           Free entries never exceed 16.
``a_reset_quiet``         While ``rst_ni`` is low the buffer is empty and no
                          drain port is valid.
``a_queue_shape``         Count, pointers and valid bits agree, and the merge
                          target register names the youngest entry.
========================  ====================================================

The environment keeps ``l1_lsu_drain_ready[1]`` low unless
``l1_lsu_drain_ready[0]`` is high, and writes no more stores than there are
free entries, as commit admission guarantees. The watched granules are pinned
to 0 and to 0 or 1, which loses no case because the buffer only compares
granules and copies them. A watched byte takes at most 254 writes between
resets, because labels are one byte.

The queue task is proved without a depth bound by k-induction. The ordering
task is a bounded proof of 6 cycles from reset (reset plus five cycles of
traffic). That depth does not reach a full buffer or a pointer wrap, so the
ordering properties are not proved there. Deeper runs took more than five
minutes per extra cycle, and an induction with label invariants did not
finish in ten minutes.

Verify
~~~~~~

We check that no load commits unverified while the SVW says that it may be
stale. A cache-reading load is stale when the SSBF entry of its granule, after
every older store still in C4 to C7 is applied, is newer than its
``ref_ssn``, or when its line stamp is newer than its ``ref_evt``. A
bypassing load is stale when that entry no longer holds its ``pred_ssn``, or
the log entry of that store is missing, split, of another granule, or older
than the line stamp. The harness computes this itself, picking the youngest
older store by age alone. For a stale load that leaves C4 without a flush,
``a_read_issued`` requires a commit port read of its granule while it is in
C5 to C7, and ``a_reexecuted`` requires a valid verdict with ``reexecuted``
set in the cycle it leaves C7.

The commit pipe is modelled from its rules. C4 to C7 advance together unless
verify holds, a held C4 keeps its group, and a flush empties C5 to C7. C4 is
younger than everything in C5 to C7, lane 0 is older than lane 1, store SSNs
follow program order, and an oldest load has nothing older in the pipe. The
SVW read data are free inputs, which stands for every table content, so the
SSBF, stamp table and log themselves are not part of this proof.

Results
~~~~~~~

Times are wall-clock times of one ``make formal`` run on a shared machine.
The simulation forms ran in the same target for 20,000 cycles each on seed 1
and passed, and both also stopped on the planted faults below.

==================  ======  ================  ============================  ======  ======
Proof               Task    Engine            Depth                         Result  Time
==================  ======  ================  ============================  ======  ======
Store buffer        queue   smtbmc yices      unbounded (k-induction, k=5)  PASS    7 s
Store buffer        order   smtbmc bitwuzla   bounded, 6 cycles             PASS    63 s
Store buffer        cover   smtbmc yices      cover, 8 cycles               PASS    5 s
Verify              prove   smtbmc bitwuzla   unbounded (k-induction, k=4)  PASS    38 s
Verify              cover   smtbmc yices      cover, 10 cycles              PASS    10 s
==================  ======  ================  ============================  ======  ======

The reference count proof of the sharing counters (``obl_share_counters``) is
not written yet and is listed in the known issues.

Each proof was shown able to fail on a copy of the RTL with one planted
fault. These are deliberate test bugs and are not in the design.

=============================  ==========================================  ===========================
Planted fault                  Change                                      Result
=============================  ==========================================  ===========================
Merge into a leaving entry     ``youngest_mergeable`` without              order FAIL at step 4,
(``obl_store_buffer.sv``)      ``!youngest_leaving``                       ``a_none_lost``
Count kept on a drain          ``if (alloc_first) begin`` for the count    queue FAIL at step 4,
(``obl_store_buffer.sv``)      update                                      ``a_queue_shape``
Stamp ignored                  view ``stamp`` taken from the load's        FAIL at step 3 on the
(``obl_verify.sv``)            ``ref_evt``                                 helper ``a_track_state``,
                                                                           and at step 5 on
                                                                           ``a_reexecuted`` with the
                                                                           helper removed
=============================  ==========================================  ===========================

Test plan and cover points
--------------------------

Each top-level test counts its own scenario and fails when it did not occur
often enough, so a test cannot pass by not exercising what it names. The
cover points that the requirements and the design review ask for map to tests
as follows.

=======================================================  =========================================
Cover point                                              Test
=======================================================  =========================================
Store and load of one granule in one commit group (R2)   ``r2_same_group_spill_fill``
Store one group behind a misspeculation, fault or        ``r5_store_behind_flush``
interrupt (R5)
Re-execution miss of the oldest and a younger load (R8)  ``r8_reexec_miss``
Fence with stores still in the commit pipeline (S3)      ``fence_store_in_pipe``, ``fence_litmus``
Invalidation between a load's execute and its commit     ``invalidate_after_execute``
Remote write racing two same-address loads               ``fence_same_address_race``
Eviction reported before a remote write                  ``eviction_then_remote_write``
Reset alone, in traffic, access in the first cycle       ``reset_idle``, ``reset_mid_traffic``,
                                                         ``first_cycle_access``
Correct 8-byte bypass adds zero cycles                   ``bypass_direct_zero_cycle``
Narrow bypass values truncated and extended (R1)         ``r1_narrow_bypass``
Extract source overwritten before the extract (R3)       ``r3_extract_overwrite``
Bypass to a store that is later squashed                 ``bypass_squashed_store``
Delayed loads park and wake on their store's drain       ``delayed_load``
Bypassing load behind a remote write (S1)                ``verify`` unit test ``bypass_check_cases``
Every tag returned to the free list exactly once         every test, at the end of the run
Each committed store drains exactly once, in order       every test, and ``obl_store_buffer_chk``
=======================================================  =========================================

These cover points are in the plan but have no test yet, because the parts
they need are not built: SSN wrap with loads in flight, a misaligned store
split across granules, lines and pages, a prediction that points at an AMO
or SC, and the LR, SC and AMO rules of review cases S2, S4 and S5.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each,
drawn with ``shuf`` over the logic lines of the seven units in proportion to
their size (``scripts/draw_mutants.sh``). ``make mutants`` applies each to its
own copy of the tree and runs the unit test named in its row. Only a failing
test counts as a kill. A build error or a wall-clock time-out does not.
Mutant 9 is waived, with its reason in the table: it drains orphaned tags
one per cycle instead of two, which the specification allows.
