# Oberlin-LSU

Oberlin-LSU is the memory-ordering engine of a 6-wide out-of-order RV64 core.
It has no store queue and no load queue. Stores execute in order in an
8-stage commit pipeline and drain from a 16-entry committed-store buffer.
Loads read the data cache out of order and are verified before they retire
against a store vulnerability window (SVW), which re-executes only the loads
whose bytes may have changed. The design follows NoSQ (Sha, Martin and Roth,
MICRO 2006) and is written in SystemVerilog for one 400 MHz clock on ASAP7.

```
 rename group (6 ops)                                    ROB head (6 ops)
       |                                                       |
 +-----v------+  RN1  +--------------+                +--------v-------------+
 | SSN alloc  |------>| bypass rename|--> payload     | commit pipe C1..C8   |
 | predictor  |------>| SRQ, sharing |    to ROB      | lanes, AGU, DTLB,    |
 +------------+       +------+-------+                | retire, flush        |
                             | free tags              +--+-------+-------+---+
                             v                           |C4..C7 |C7     |C7
 scheduler --> +-----------+                       +-----v--+ +--v---+ +-v----+
               | load pipe |--> PRF write,         | verify | | SVW  | |  SB  |
               | LD0..LD3  |    wake-up, replay    | filter,| | SSBF | | 16   |
               | delayed   |                       | re-exec| | log  | |entry |
               +-----+-----+                       +---+----+ |stamp | +--+---+
                     | 2 load ports                    | commit +--^---+    | 2 drain
                     v                                 v port      | events | ports
               +----------------------------------------------------------------+
               |                         L1 data cache                           |
               +----------------------------------------------------------------+
```

## Features

- Rename in three stages (RN0 to RN2) for groups of up to 6 ops with 3 loads
  and 2 stores: 16-bit store sequence numbers, eight branch checkpoints, a
  96-entry store register queue, the bypass decision table and register
  sharing counters with checkpoint recovery.
- Two out-of-order load pipes with a 4-cycle load-to-use latency on an L1
  hit, replay on DTLB and L1 misses, loads that cross a granule, line or page
  split into two accesses, and an 8-entry delayed-load buffer in which an
  older load can push out a younger one, so the oldest load always gets in.
- An 8-stage in-order commit pipeline for 6 ops a cycle on 2 load and 2
  store lanes, with in-order operand reads, address regeneration, DTLB,
  accesses split across granules, lines and pages, precise exceptions,
  interrupts, fences, LR, SC and every RV64A AMO through the L1 commit port,
  and the flush gate on store writes.
- A 16-entry coalescing committed-store buffer that drains 2 entries a cycle
  in order and is searched only by commit-stage re-execution.
- SVW filtering with a 1,024-entry SSBF, a store address log and a tagged
  coherence stamp table (32 sets of 4 ways with a floor per set) fed by L1
  invalidation and eviction reports, and bounded wrap sweeps that keep every
  16-bit compare exact across SSN and event-count wrap. Age marks taken at
  each block of 2^13 event reports send a load that has waited two blocks
  since rename to re-execution, and stores are held while the store buffer
  spans 2^12 SSNs, so every compare stays exact however long a load waits.
- Re-execution through the L1 commit port and the store buffer, with older
  in-flight stores merged in, value compare, and squash and redirect on a
  mismatch.
- A distance-based bypass predictor of two 2,048-entry 4-way tables
  (path-insensitive and path-sensitive), trained at commit. An entry keeps
  the nearest store that ever conflicted, bypasses only at full confidence
  and turns delay-only after a wrong bypass. Predicted loads take the store's
  data register at rename (8-byte pairs), use an extract op (narrower integer
  pairs), or wait in the delayed-load buffer.
- A register block with control bits and event counters, including
  re-executions by cause, described for software in `sw/obl_regs.h`.

Every feature of the first release is in RTL. Every feature is tested at
the top level, and `doc/known_issues.rst` lists the rules that only unit
testbenches check and the one requirement that the design meets in another
way (the SSBF rule for invalidations). Every unit passes placement and
routing and the gate-level checks. A load whose out-of-order access faulted,
and a load refetched after a value mismatch or a re-execution miss, is
performed at commit, so the oldest load retires after at most one such flush
whatever another core writes. The known-issues list holds no known data
corruption or hang, so this tree is release 1.0.

CI (`.ci/run`) runs lint, elab, formal, test, coverage and mutants. One
whole run on this tree took about 24 minutes on 8 cores (206 runs passed, 1
known failing, 29 of 30 mutants killed and 1 waived). An earlier whole run
took 6,057 s of CPU time, about 51 minutes on 2 cores, over the half-hour
aim of the specification (`doc/known_issues.rst`, CI time).

## Measured results

Every figure comes from a test in `make test` (top-level list
`dv/tests/cases/top_tests.txt`) and fails that test when it is missed.

| Target | Measured | Test |
|---|---|---|
| Non-bypassing L1 hit delivers in 4 cycles | 4 cycles | `top/hit_latency` |
| 2 stores and 2 verified loads per cycle on a hit-only stream | 2.000 and 2.000 | `top/commit_throughput` |
| The same stream with one load in twenty marked to re-execute, 2 and 2 | 1.984 and 1.984, with 8.7% of the loads re-executed (known failing, the rate at exactly 5% was not measured) | `top/commit_throughput_reexec_5pct` |
| Misspeculation reaches the front end within 12 cycles of the ROB head | 8 cycles at worst from the ROB head (7 from C1 entry, 8 when both loads of the group re-execute) | `top/misspec_latency` seed 1 |
| A correct 8-byte bypass adds zero cycles | 0 cycles | `top/bypass_direct_zero_cycle` |
| 3 loads and 2 stores predicted per rename group without stalls, on a warm predictor | 3,000 groups, each taken in the cycle it was offered, 0 refusals | `top/rename_throughput_warm` |
| Kernel stack_spill: under 30 misspeculations per 10,000 loads, at most 5% re-executed | 19.5 and 0.54% | `top/kernel` seed 1 |
| Kernel struct_copy, same targets | 16.6 and 0.45% | `top/kernel` seed 2 |
| Kernel pointer_chase, same targets | 0 and 0.00% | `top/kernel` seed 3 |
| Kernel histogram, same targets | 14.1 and 0.47% | `top/kernel` seed 4 |

The re-executed share counts every load that read the commit port, so it
includes the loads performed at commit after a misspeculation. The kernel
report also splits each kernel's misspeculations by class and its
re-executions by cause (`REEXEC_SSBF`, `REEXEC_STAMP`, `REEXEC_BYPASS` and
`REEXEC_AGED`).

The Murphi models pass with `make model` (4.5 million states in 33 s and
0.43 million states in 45 s). `make formal` proves the three invariants of
the specification by k-induction, without a bound, at small sizes: no load
leaves verify unverified while its SSBF entry is newer than its reference
(4 SSBF entries with the verify unit), the reference counts of the sharing
counters are conserved (4 tags, 2 checkpoints), and every committed store
drains exactly once and in order (4 SB entries, with a cover trace through a
full buffer and both pointer wraps). The two proofs of verify, one with free
SVW reads and one with the SSBF in the loop, share one model of the commit
pipe and of the rules it obeys (`formal/obl_verify_env_formal.sv`), and
one set of invariants for verify's registered decision and hold
(`formal/obl_verify_regs_formal.sv`). Each
property also runs as concurrent SVA under Verilator. `make mutants` kills 29
of the 30 mutants, and the last is waived with its reason.

## Synthesis

Synthesis for ASAP7 with the OpenROAD flow, timed before placement at the
slow corner against 2.5 ns on register data pins and outputs. Each unit is
synthesized on its own by `make synth-unit UNIT=<module>`, whose port timing
is an estimate (every input arrives and every output is needed 500 ps from a
clock edge). `make synth` synthesizes the units side by side and times the
stitched design as a whole, and it also times the recovery of the
synchronized reset at every reset pin (see Placement and routing for the
reset budget). Synthesis is not part of CI.

| Block | Cells | Flops | Area (um2) | Worst slack |
|---|---|---|---|---|
| obl_ssn_alloc | 2,922 | 280 | 357 | +893.8 ps |
| obl_bypass_pred (with its RAM macros) | 12,160 | 869 | 14,087 | +137.0 ps |
| obl_bypass_rename (with the sharing counters) | 151,555 | 17,437 | 20,054 | +259.8 ps |
| obl_load_pipe | 18,166 | 1,850 | 2,358 | +309.7 ps |
| obl_commit_pipe | 51,860 | 8,328 | 6,991 | +371.8 ps |
| obl_store_buffer | 31,840 | 2,411 | 3,739 | +1,083.7 ps |
| obl_svw | 301,997 | 37,233 | 41,680 | +646.2 ps |
| obl_verify | 19,439 | 1,792 | 2,399 | +746.9 ps |
| obl_csr | 8,369 | 1,092 | 1,150 | +1,486.9 ps |
| obl_top, stitched (`make synth`) | 599,124 | 71,337 | 92,913 | +137.0 ps |

All rows come from `make synth` on this tree, with no endpoint at negative
setup slack. The unit rows are its unit runs, the same as `make
synth-unit`. The load pipe and the commit pipeline were synthesized again
after their last change, and the other seven unit netlists, whose RTL that
change did not touch, were kept from the run before it (`SYNTH_REUSE=1`).
Mapping `obl_svw` took 1,128 s and `obl_bypass_rename` 408 s, and the
stitched timing about 3 minutes. The worst slack of a unit is the worst over
both clocks, so it includes paths that end at an output. In the stitched
design the reset recovery check times all 58,985 reset pins, with
+2,370.1 ps at WC.

`make synth` also prints the ten worst endpoints of each path group of the
stitched design (`synth paths`), each with its start and end point and the
units the path passes through, read off the hierarchical instance names. It
then prints the worst path of every chain of units with less than 375 ps
(15% of the cycle) to spare (`synth crossings`). Only the worst path into
each endpoint is considered there.

The worst endpoints of the stitched design all start at a core input, which
is timed against the 500 ps input delay:

| Slack | Depth | Endpoint | Units crossed |
|---|---|---|---|
| +137.0 ps (6 endpoints) | 23 | Chip enables of the `u_sensitive` predictor macros, from the rename group | `obl_bypass_pred` |
| +172.0 ps (2 endpoints) | 23 | Row read register of the `u_sensitive` RAM wrapper | `obl_bypass_pred` |
| +183.8 ps (2 endpoints) | 22 | Chip enables of the second row of macros | `obl_bypass_pred` |

These chains have less than 375 ps to spare. Only the last one crosses from
one unit into another:

| Chain | Slack | Depth | From | To |
|---|---|---|---|---|
| `obl_bypass_pred` | +137.0 ps, +207.5 ps | 23, 22 | `core_lsu_rename_group_rn0` | Macro enables of the two tables |
| `obl_load_pipe` and its delayed buffer | +309.3 ps | 28 | `core_lsu_squash` | `lsu_core_replay_ld2` |
| `obl_commit_pipe` (split and admit) | +371.8 ps | 28 | PRF read data | `lsu_rob_commit_count_c1` |
| `obl_commit_pipe`, `obl_verify`, the stamp table of `obl_svw` | +373.3 ps | 36 | `tlb_lsu_commit_resp_c4` | The registered hold of verify (`u_port/advance_q`) |

The chain from verify's C7 load register through the commit pipeline's
retire stage into the store buffer entries is no longer under 375 ps. The
load pipe's replay output lost 58.4 ps against the run before the deferred
loads (+367.7 ps), and the commit count output gained 3.7 ps.

## Placement and routing

The full design does not fit one flow run on the layout machines (24 GiB,
where about 20,000 cells take 8 to 40 minutes in up to 9 GB and 60,000 cells
take 18 GB), and neither does the whole top at reduced sizes. So we lay it
out unit by unit: every module that `obl_top` instantiates is a run of its
own, with the one `syn/config.mk` and `syn/constraints.sdc`, at the table
sizes of `LAYOUT_SIZES` in the Makefile. `make pnr PNR_DESIGN=<module>`
runs one unit and `make pnr-all` runs every unit in turn. Both end in
`scripts/pnr_check.sh`, which reads the final reports and passes only when
every net is routed, the router reports no DRC violation, neither setup
nor hold slack is negative at WC or at BC, and the final SDC gives every
port of the final netlist but the clock a minimum and a maximum delay. A
missing report or a line it cannot parse fails it. `make pnr-table` prints one line per unit from the
runs in the build folder.

The constraints are 2.5 ns on `clk_i` with 50 ps of uncertainty, and on
every other port a maximum delay of 500 ps and a minimum of 50 ps. The port
delays refer to the clock arrival at one of the unit's own registers, so
after clock tree synthesis they carry the unit's insertion delay at the
corner being timed, as the neighbours' launching and capturing flops would.

Each unit receives the synchronized reset (`rst_sync_no` of
`obl_reset_sync`) on its `rst_ni` pin and times it like any other input:
the flow's timer checks recovery and removal by default, so a unit's setup
and hold figures include them (the final report of `obl_load_pipe` has
removal at +18.6 ps at BC and recovery at +1,743.0 ps at WC, both from
`rst_ni`). The unit layouts therefore assume that the
release of reset reaches every unit's `rst_ni` pin between 50 ps and 500 ps
after the clock edge reaches that unit's registers, at WC and at BC. The
integrator's reset tree from the synchronizer to the units must keep every
release inside that window. `make synth` times recovery of the stitched
design with the reset net taken as ideal, because before placement it is one
unbuffered net to 58,985 reset pins, and passes with +2,370.1 ps at WC.
Removal is reported but not gated there, like data hold: on the ideal net the
release leaves the synchronizer 38.7 ps after the edge at BC and 89.1 ps at
WC, so the tree must add at least 11.3 ps at BC (removal -32.7 ps on the
ideal net) and at most 410.9 ps at WC, both shifted by the clock skew from
the synchronizer to the unit (`doc/known_issues.rst`, Reset release).

The settings that depend on the unit are in `syn/config.mk`:

| Setting | Units | Why |
|---|---|---|
| Core utilization 40%, placement density 0.55 | Load pipes, CSR block | Default |
| Core utilization 25% | Rename, SVW, store buffer, commit pipeline | Table units route densely. The rename unit did not finish detailed routing at 46% |
| One free site beside every cell (two in global placement), density 0.10 above the lower bound | Rename, SVW, store buffer, commit pipeline | At a fixed density the placer packed these cells into clusters, and M2 line ends at the pins of abutting cells made most of the first-pass routing violations |
| Die of 20, 46, 50 and 110 um square | Reset synchronizer, event marks, SSN allocator, verify | Limited by their ports, about ten pins per um of die edge |
| Die of 140 um square, a pin on every track | Commit pipeline | Its 5,778 port bits would need a 210 um die at two tracks a pin, and the router's memory grows with the die |
| Macros placed in a fixed array (`syn/pred_macros.tcl`) on a 192 by 150 um die, pins on the top and bottom edges | Predictor | Each pair of macro columns faces the other across a 14 um channel, narrower channels got rows without tap cells where a clock-tree load could not be placed. On a die sized for 25% utilization (239 um square) the router passed 15 GB, because its memory grows with the power-rail vias of every row |
| Hold repaired to 10 ps, 20 ps in the predictor | All | The detailed routes come out a little faster than the estimates, by up to 18 ps at the predictor's macro write data inputs |

The reduced sizes are parameters of `obl_top` and of the units that hold
the table, with the full size as default. Rename widths, lane counts, the
SSN and event widths, the tag widths, every data width, the 16-entry store
buffer and the predictor's 512 sets (its rows are the macros) keep their
full size.

| Parameter | Full size | Laid out | Why this value |
|---|---|---|---|
| `SSBF_ENTRIES` | 1,024 | 128 | 8 banks of 16 rows, the bank split stays |
| `SAL_ENTRIES` | 128 | 16 | Equal to `SRQ_ENTRIES`, the fewest that still hold every store a load can be predicted to bypass from. |
| `SRQ_ENTRIES` | 96 | 16 | |
| `PREG_COUNT` | 384 | 96 | A multiple of the 32-register sharing group, with 32 registers free beside the 64 architectural ones of the testbench |
| `CKPT_COUNT` | 8 | 2 | |
| `STAMP_SETS` | 32 | 4 | A line that leaves its set is still covered by the set's floor, so fewer sets only add re-executions. |

Cells after synthesis at these sizes, from `make synth-unit
UNIT=<module> SYNTH_SIZES="<LAYOUT_SIZES>"` or the synthesis step of
`make pnr`, stay under 40,000 for every unit but the commit pipeline. The
rename unit came down from 54,575 to 38,138 cells and the SVW from 107,909
to 38,243 when their read and write selects were rewritten to decode each
index once and OR the selected entries, and the stamp table and the store
address log were reduced. The commit pipeline came down from 56,066 to
50,869 cells (51,860 with the loads performed at commit), with the fault address and exception cause kept once per stage
instead of once per op, and one ROB id per group. Most of what is left is
its pipeline registers, among them the 64-bit PC of every op in every stage,
which the redirect and the training need. We lay it out whole, on a
140 um die with its pins on every track, where its detailed routing took
44 minutes on eight threads and up to 20.6 GB. Taking its
sub-modules as units would leave about 34,000 cells of pipeline registers in
one run and put its worst path, from the register read data through split
and admit to the commit count, between units.

Every figure below was measured by `make pnr PNR_DESIGN=<module>`, and
`make pnr-table` prints them. The load pipe and the commit pipeline were
laid out on this tree. The other nine units were laid out on the tree before
the loads performed at commit, whose RTL, `syn/config.mk` and
`syn/constraints.sdc` are the same for them. Slack is in ps, and the router
DRC count is that of the last pass. The commit pipeline is the one run above
40,000 cells.

| Unit | Reduced sizes | Cells after synthesis | Utilization | WC setup | WC hold | BC setup | BC hold | Router DRC | Result |
|---|---|---|---|---|---|---|---|---|---|
| `obl_reset_sync` | none | 5 | 2.1% | +1,812.0 | +31.7 | +1,887.7 | +13.3 | 0 | Pass |
| `obl_ssn_alloc` | SRQ 16, CKPT 2 | 1,317 | 10.9% | +723.3 | +24.3 | +1,121.6 | +5.1 | 0 | Pass |
| `obl_evt_mark` | none | 849 | 6.9% | +1,043.7 | +23.7 | +1,538.5 | +7.4 | 0 | Pass |
| `obl_bypass_pred` | none | 12,160 | 53.7% | +278.0 | +75.1 | +1,147.5 | +1.8 | 0 | Pass |
| `obl_bypass_rename` | SRQ 16, PREG 96, CKPT 2 | 38,138 | 30.4% | +50.5 | +29.5 | +838.7 | +3.4 | 0 | Pass |
| `obl_load_pipe` | none | 18,166 | 42.2% | +68.8 | +28.6 | +828.3 | +7.6 | 0 | Pass |
| `obl_commit_pipe` | none | 51,860 | 42.0% | +137.5 | +21.1 | +862.1 | +4.5 | 0 | Pass |
| `obl_verify` | SSBF 128, SAL 16 | 19,062 | 24.4% | +204.6 | +30.9 | +1,154.9 | +3.1 | 0 | Pass |
| `obl_svw` | SSBF 128, SAL 16, STAMP 4 | 38,243 | 27.1% | +346.2 | +49.7 | +913.5 | +6.8 | 0 | Pass |
| `obl_store_buffer` | none | 31,840 | 26.5% | +317.0 | +26.7 | +1,176.2 | +7.3 | 0 | Pass |
| `obl_csr` | none | 8,369 | 43.4% | +1,136.4 | +25.7 | +1,534.7 | +6.8 | 0 | Pass |

A unit run times its own paths and its ports against the port delays only.
A path between units, such as the verdict of verify through the commit
pipeline's retire stage into the store buffer, is timed only before
placement, by `make synth` of the stitched full design, and the chains with
less than 375 ps to spare are listed in the synthesis section above and in
`doc/known_issues.rst`. The reset net between the synchronizer and the units
is timed there for recovery only, against the budget above.

`make test-layout` runs the top-level list on a testbench built at
`LAYOUT_SIZES`. On this tree all 85 runs of the list pass there (`make
test-layout SIM_COVERAGE=0`), `commit_throughput_reexec_5pct` included,
whose rate is not checked at those sizes. The performance targets of the specification hold for
the full sizes, so at the laid-out sizes the throughput and kernel runs print
their figures without checking them (`doc/verification.rst`).

### Gate-level checks

`make gatesim PNR_DESIGN=<module>` checks the synthesized netlist of one
laid-out unit, the flow's `1_2_yosys.v` in `PNR_DIR` or the file that
`GATESIM_NETLIST` names. It works for every unit that `make pnr` lays out.
The netlist must come from a run at `LAYOUT_SIZES`, because the top
testbench is built at those sizes and the netlist has its sizes built in. A
netlist of `make synth-unit UNIT=<module> SYNTH_SIZES="<LAYOUT_SIZES>"`
serves as well. The target is not part of CI, and it makes two checks.

Icarus runs `dv/gatesim/<module>_reset_tb.sv` on the netlist alone, with the
platform's RVT cell models and our macro model. Every flop and RAM word
starts unknown and every input is idle. Reset is held for 8 cycles, and the
outputs below are checked on every falling clock edge in reset and in the
64 cycles after it. Any unknown or high-impedance bit fails. The expected
values are the reset values of the specification. Cycle 0 is the first
cycle with `rst_ni` high at the unit, which for every unit but
`obl_reset_sync` is the synchronized reset.

| Unit | Output | Required |
|---|---|---|
| `obl_reset_sync` | `rst_sync_no` | Low in reset and in cycles 0 and 1, high from cycle 2. After a second assertion in mid-cycle it must be low 1 ns later, without a clock edge, and it must rise again two cycles after the second release |
| `obl_ssn_alloc` | `ssn_rename_ssn`, `ssn_commit_ssn`, `ssn_ren_slot_ssn_rn0[5:0]` | 0 |
| `obl_evt_mark` | `mark_ver_aged.valid` | 0 |
| `obl_bypass_pred` | `pred_ren_busy` | High in reset and in cycles 0 to 511 (the reset sweep), low from cycle 512 |
| | `pred_ren_stall` | Low |
| | `pred_ren_result_rn1[5:0].hit` | Known in every cycle, 0 from cycle 512 on. After 64 idle cycles past the sweep, 64 groups of three loads at random PCs and histories are looked up, and every slot must miss in RN1. This shows that the sweep has cleared both tables in the macros |
| `obl_bypass_rename` | `lsu_core_rename_ready_rn0` | Known, set within 16 cycles of reset and never cleared after that (after reset only) |
| | `lsu_core_rename_result_rn2[5:0].valid`, `ren_ssn_fire_rn0`, `lsu_core_free[9:0].valid`, `ren_csr_stall` | 0 (after reset only) |
| | `ren_csr_bypass_direct`, `ren_csr_bypass_extract`, `ren_csr_delayed` (2-bit counts) | 0 (after reset only) |
| `obl_load_pipe` | `lsu_core_issue_ready_ld0[1:0]` | Low in reset and in cycle 0, high from cycle 1 |
| | `valid` of `lsu_core_wakeup_ld2`, `lsu_core_replay_ld2`, `lsu_core_complete_ld3`, `lsu_prf_load_write_ld3`, `lsu_tlb_load_req_ld1` and `lsu_l1_load_req_ld1`, both pipes | 0 |
| | `ld_csr_replays` | 0 |
| `obl_csr` | `csr_all_ctrl` | `REEXEC_ALL` 0, `PRED_ENABLE` 1, `COUNT_ENABLE` 1 |
| | `lsu_csr_resp.valid` | 0 without a request |
| | Reads of all 32 addresses after the idle cycles | A response in the next cycle. `CTRL` reads 0x6 and every other address reads 0: `STATUS`, whose sources are 0, every counter and the unmapped addresses |

The counters of `obl_csr` leave the unit only through the register port, so
its check reads them there. The predictor is watched through its sweep,
because the sweep is longer than the 64 cycles.

Verilator runs `GATESIM_RUNS` (`top/smoke` seed 1 unless told otherwise) on
the top testbench at `LAYOUT_SIZES`, with the unit taken from the netlist and
every other unit from RTL. The target writes two file lists into the unit's
own build folder, `build/gatesim/<module>`, so that the builds of two units
never overwrite each other. The first is the shipped list with
`rtl/<module>.sv` replaced by the netlist and the macro model. The second is
the checker list without the checkers bound inside the unit, whose
assertions read signals that the netlist no longer has:

| Unit | Checkers left out |
|---|---|
| `obl_reset_sync` | None |
| `obl_ssn_alloc` | `obl_ssn_alloc_chk` |
| `obl_evt_mark` | `obl_evt_mark_chk` |
| `obl_bypass_pred` | `obl_bypass_pred_chk`, `obl_pred_table_chk` |
| `obl_bypass_rename` | `obl_bypass_rename_chk`, `obl_share_counters_chk` |
| `obl_load_pipe` | `obl_load_pipe_chk`, `obl_load_lane_chk`, `obl_delayed_buffer_chk` |
| `obl_commit_pipe`, `obl_verify`, `obl_svw`, `obl_store_buffer`, `obl_csr` | The unit's own `_chk` module |

The netlist keeps the RTL port names, with every struct flattened to a
vector of the same width, so it connects to `obl_top` unchanged. It has no
parameters, so the build passes `-Wno-PINNOTFOUND` and `obl_top` keeps its
parameter overrides. Nothing in `rtl/` or `dv/tb/` changes for this build.
Icarus 13 cannot parse the named assignment pattern in `obl_sal_entry`, so
the reset check reads a copy of `obl_pkg` without that function.

Verilator does not run the platform's cell models faithfully. Their flops
are UDPs whose outputs change in the active region of the clock edge, so a
flop can take the value that the flop before it takes at the same edge, and
RTL beside the unit can see the unit's outputs change at the edge. With the
`obl_reset_sync` netlist on the cell models, the two-flop synchronizer
released after one cycle and `top/smoke` failed on the reset assertion of
`obl_csr_chk`. So for the Verilator build Yosys first rebuilds the netlist
from the cells' Liberty functions (the TT RVT files) as one flat module, in
which every flop is an always block with nonblocking assignments, and checks
that no net is left undriven. The RAM macros stay instances of our model.
Icarus keeps the cell models, because their UDPs spread unknown values the
way the cells do.

The top model is compiled at `-O0`, as one file (`GATESIM_CXX_OPT`). We
measured both settings on the `obl_reset_sync` netlist, where the model is
nearly the RTL top. The whole target took 99 s of processor time at `-O0`
(133 s on the wall clock), and 455 s at Verilator's default `-Os` with the
model split for two jobs (1,040 s on the wall clock, under a heavier load).
At `-O0` the model runs `top/smoke` seed 1 in 4 s or less, so the build is
nearly all of the cost.

`dv/models/fakeram7_256x32.sv` models the predictor's RAM macro. It has the
pins of the macro's Liberty and LEF views: `clk`, `ce_in`, `we_in`,
`addr_in[7:0]`, `wd_in[31:0]` and `rd_out[31:0]`, and the supply pins `VDD`
and `VSS`, which the netlist does not connect. The Liberty view gives one
port, read data launched by the rising clock edge, and a write of the whole
word at the same edge, without a mask. A write returns the old word on
`rd_out`, as the behavioural RAM of `obl_ram_sp` does. The read data are
given only for the cycle after an enabled access. After a cycle without
`ce_in` they are unknown, as in the platform's own model, so a design that
relied on the macro holding them would fail. An unknown `ce_in`, `we_in` or
`addr_in` makes every word it may have written unknown. The platform's model
ORs the write data into the old word, which the Liberty's write does not
describe, so ours writes the word.

The store buffer, verify, the SVW unit and the commit pipeline have reset
checks of the same kind. Each holds reset for 8
cycles and checks its outputs in the last 6 cycles of reset and in the 64
cycles after it. Every write, request and report input is idle, and every
neighbour is idle too: the L1 takes drain writes, the store buffer is empty
with 16 entries free, and `CTRL` has its reset value. An unknown or
high-impedance bit fails, and so does any value other than the one below.
The verify and SVW checks also fail when the netlist's index ports do not
have the widths of `SSBF_ENTRIES` and `SAL_ENTRIES` in `LAYOUT_SIZES`, which
the target hands to Icarus as defines, because Icarus only warns about a
port width mismatch.

| `obl_store_buffer` output | Required in every checked cycle |
|---|---|
| `lsu_l1_drain[1:0].valid`, `sb_csr_full` | Known and zero, also in reset |
| `sb_cmt_free_count` | Known and 16 |
| `sb_empty` | Known and set |
| `sb_drained_ssn` | Known and equal to `ssn_commit_ssn`, which is held at 0 |
| `sb_ver_search_c6.mask` | Known and zero, because an empty buffer supplies no byte |

| `obl_verify` output | Required in every checked cycle |
|---|---|
| `ver_cmt_hold` | Known and zero, also in reset |
| `ver_cmt_verdict_c7[1:0].valid` | Known and zero, also in reset |
| `ver_sb_search_c5.valid`, `lsu_l1_commit_req_c5.valid` | Known and zero, also in reset |
| `ver_csr_loads_reexec` (2-bit count), `ver_csr_reexec_ssbf`, `ver_csr_reexec_stamp`, `ver_csr_reexec_bypass`, `ver_csr_reexec_aged` | Known and zero, also in reset |

The SVW read ports have no side effect, so its check steps the read index
of each load lane by two entries a cycle. Every SSBF entry, store address
log entry and stamp set of the laid-out sizes is then read at least once.

| `obl_svw` output | Required in every checked cycle |
|---|---|
| `lsu_l1_event_ready` | Low in reset, known after it, set within 4 cycles of reset and never cleared after that |
| `svw_event_count`, `svw_cmt_store_hold` | Known and zero, also in reset |
| `svw_ver_ssbf_ssn_c4[1:0]` | Known and zero for the entry being read, also in reset |
| `svw_ver_stamp_c4[1:0]` | Known and zero for the line being read, also in reset |
| `svw_ver_sal_c4[1:0].valid`, `svw_ver_train_sal_c5[1:0].valid` | Known and zero, also in reset |

The ROB presents no op to the commit pipeline, so its admission count shows
only that it is known, not when C1 opens after reset.

| `obl_commit_pipe` output | Required in every checked cycle |
|---|---|
| `lsu_rob_commit_count_c1`, `lsu_rob_retire_c8.valid` | Known and zero, also in reset |
| `lsu_prf_commit_write.valid`, `lsu_tlb_commit_req_c3[3:0].valid`, `lsu_l1_commit_req_c5.valid` | Known and zero, also in reset |
| `lsu_core_flush_c8.valid`, `cmt_all_flush_c8.valid` | Known and zero, also in reset |
| `cmt_ren_release_c8[7:0].valid`, `cmt_ren_bypass_retire_c8[1:0].valid`, `cmt_pred_train_c8[1:0].valid`, `cmt_all_store_retire_c8` | Known and zero, also in reset |
| `cmt_ver_load_c4[1:0].valid`, `cmt_ver_store_c4[1:0].valid` to `cmt_ver_store_c7[1:0].valid` | Known and zero, also in reset |
| `cmt_sb_write_c7[1:0].valid`, `cmt_svw_write_c7[1:0].valid`, `cmt_sb_fence` | Known and zero, also in reset |
| `cmt_csr_loads_retired`, `cmt_csr_stores_retired` (2-bit counts), `cmt_csr_flush`, `cmt_csr_misspec`, `cmt_csr_reexec_miss` | Known and zero, also in reset |

Every unit's netlist passes both checks. The table gives the results of
`make gatesim PNR_DESIGN=<module> PNR_DIR=<layout run>`, each on the
synthesized netlist (`1_2_yosys.v`) of that unit's `make pnr` run at
`LAYOUT_SIZES`. The load pipe and the commit pipeline were run on this
tree. The other nine rows are from the tree before the deferred loads, whose
RTL of those units is the same, and their `top/smoke` runs took 825 cycles
with 47 loads checked. On this tree's testbench `top/smoke` takes 819 cycles
with 51 loads checked, and the netlists of the load pipe and the commit
pipeline also pass `top/fault_cleared_at_commit` seed 3 and
`top/oldest_load_progress` seed 1.
Build times are wall-clock times on a shared machine and include Yosys and
Verilator.

| Unit | Layout passed | Netlist | Reset check | Verilator build | `top/smoke` seed 1 |
|---|---|---|---|---|---|
| `obl_reset_sync` | Yes | 5 cells, 2 flops | Pass | 59 s | Pass |
| `obl_ssn_alloc` | Yes | 1,317 cells, 172 flops | Pass | 78 s | Pass |
| `obl_evt_mark` | Yes | 849 cells, 43 flops | Pass | 64 s | Pass |
| `obl_bypass_pred` | Yes | 12,124 cells, 833 flops, 36 macros | Pass | 108 s | Pass |
| `obl_bypass_rename` | Yes | 38,138 cells, 4,210 flops | Pass, ready 1 cycle after reset | 177 s | Pass |
| `obl_load_pipe` | Yes | 18,166 cells, 1,850 flops | Pass | 144 s | Pass |
| `obl_commit_pipe` | Yes | 51,860 cells, 8,328 flops | Pass | 186 s | Pass |
| `obl_verify` | Yes | 19,062 cells, 1,792 flops | Pass | 123 s | Pass |
| `obl_svw` | Yes | 38,243 cells, 4,688 flops | Pass, event ready 1 cycle after reset | 492 s | Pass |
| `obl_store_buffer` | Yes | 31,840 cells, 2,411 flops | Pass | 154 s | Pass |
| `obl_csr` | Yes | 8,369 cells, 1,092 flops | Pass | 105 s | Pass |

To make sure that the checks depend on the netlist's cells, they were run
on scratch copies of `make synth-unit` netlists of an earlier tree, each
with one cell changed. These are deliberate test faults, not kept, and each
copy failed. In `obl_csr` the inverter that drives `lsu_csr_resp.valid` was
made a buffer: the reset check failed from the first cycle of reset, and
`top/smoke` seed 1 failed from cycle 1 on the interface assertion that no
valid output is set in reset or in the two cycles after it. In the
store buffer the OR2 that drives the valid of drain port 0 was made a NOR2,
and the check failed on that valid being set in reset. In verify the
inverter that drives `ver_cmt_hold` was made a buffer, and the check failed
on the hold. In the commit pipeline the OR3 that drives `cmt_sb_fence` was
made a NOR3, and the check failed on the fence pulse. In the SVW one flop of
the floor of stamp set 25 was replaced by a flop without reset, and the check
failed on an unknown bit in the stamp read of every line of that set.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, bound checker modules (`*_chk.sv`), file lists `obl_rtl.f` and `obl_chk.f` |
| `dv/tb/` | Class-based top-level testbench and reference model |
| `dv/unit/` | Unit testbenches |
| `dv/gatesim/` | Reset checks of the laid-out units' netlists |
| `dv/models/` | Simulation model of the predictor's RAM macro |
| `dv/coverage/` | Bound cover modules and the coverage exclusions |
| `dv/tests/cases/` | Run lists with fixed seeds, RV64 kernels, mutant random source |
| `dv/mutants/` | Mutant table (deliberate test bugs) |
| `model/` | Murphi models of the ordering protocol |
| `formal/` | SymbiYosys proofs, their harnesses and simulation drivers |
| `doc/` | Interface specification, design, verification, review and known issues |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | Register header |
| `scripts/` | Kernel tracing, mutant, coverage, synthesis and layout report scripts |

## Running

The test command is `make test`. It builds every testbench with Verilator
5.052 and runs the fixed-seed lists, and ends with a line `N passed, N failed`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with checkers, with the RAM macros, and with checkers at `LAYOUT_SIZES` |
| `make elab` | Yosys with read_slang: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit and top-level tests, assertions on, random initial state |
| `make coverage` | Line, branch and cover point figures over the runs of `make test` |
| `make kernels` | Builds the RV64 kernels and traces them on Spike (also done by `make test`) |
| `make model` | Murphi models with rumur, outside CI |
| `make formal` | SymbiYosys proofs and their simulation drivers |
| `make mutants` | Applies each mutant to a copy and runs its test |
| `make synth` | Synthesis and slow-corner timing with the OpenROAD flow in `$FLOW_HOME` |
| `make test-layout` | The top-level list on a testbench built at `LAYOUT_SIZES`, outside CI |
| `make pnr` | Placement and routing of one unit (`PNR_DESIGN`) at the laid-out sizes, and the report check, outside CI |
| `make pnr-all` | `make pnr` of every unit in turn, then `make pnr-table`, outside CI |
| `make pnr-table` | One line of figures per unit from the layout runs in the build folder |
| `make gatesim` | Reset check of one laid-out unit's netlist, and `top/smoke` with that unit from the netlist, outside CI |

CI installs only Debian packages and Spike. Verilator 5.052, slang, Yosys
with the read_slang plug-in, SymbiYosys and its solvers (yices-smt2 and
bitwuzla) are not installed by `.ci/run` and must be on the machine, and the
script stops when one is missing. The Debian archive that CI uses has
Verilator 5.032 and a Yosys without read_slang, and no package of slang,
SymbiYosys or the solvers.

The kernels are built with Debian's gcc-riscv64-unknown-elf and run on
Spike with `--log-commits`. Spike is not a Debian package, so CI installs the
PyPI package `spike`, which ships the upstream simulator binary. Debian's
qemu-user was considered first, but it is built without TCG plug-ins and
cannot log memory accesses. Spike needs Debian's device-tree-compiler.
