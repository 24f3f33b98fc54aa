# Rockport-TM

Rockport-TM is a 210 Gb/s shared-buffer traffic manager for a campus
aggregation switch. It manages cell pointers and packet descriptors for a
4 MiB buffer of 16,384 cells of 256 bytes, and never touches payload. The
packet buffer, the MACs and the ingress pipeline sit outside the block.

The repository also holds the route and ACL lookup block (`rp_lkp`), a
companion block for the ingress pipeline of the same switch that is usable
alone, with its own top, file list, testbench, documents and make targets. Its
section follows the traffic manager's.

```
              s_enq                                   m_grant
 ingress ───────────► rp_admit ──► rp_bufmgr ─────────────────► ingress writer
                        ▲   │        │  ▲ free list, link RAM,
        releases ───────┘   │        │  │ descriptors, walker
                      xoff_tx        ▼  │
                                   rp_mcast ──► rp_qmgr ◄── rp_pfcwd ◄── pause_rx
                                   copy pool    queue lists     watchdog
                                                 │   ▲
                                      pick       │   │ status
                                   rp_sched ─────┘   │
                                   HDRR              │
                                                 rp_deq ──────────────► m_deq
                                                 contexts, credits ◄─── credit_return
 APB4 ──► rp_csr ──► configuration of every unit, event counters
```

## Release 1.0

This is release 1.0 of Rockport-TM. It has every feature of the
requirements listed below. Both builds meet the 2.6 ns clock after synthesis,
every layout run of `make pnr` is routed with no DRC violation and no negative
setup or hold slack, every routed netlist is proved equal to its RTL, and the
build A netlist passes its gate-level tests. No test, proof or check of this
release shows data corruption or a hang. The known issues at the end list the
thin margins and the cases that the checks do not reach.

Since the release, the queue manager's prefetch request leaves a register, the
admission path was shortened, the layout runs time their minimum port delays
from a launching flop and lay out the register files, and the testbench
compares every multicast packet's appends with the model. A network-control
queue whose head packet is being walked now holds its port from DRR picks, a
port keeps a claim for every calendar slot passed in its window until the next
calendar load, the register block's counter drain starts from flops, and the
reset input is timed like the data inputs in synthesis and layout. The queue
manager's prefetch round robin starts from a per-queue flag and forms its pick
with one prefix, and the service bound has a term for calendar claims. The
figures below are those of the current RTL unless a row says otherwise.

## Features

- 18 ports and 144 egress queues (build A), or 4 ports and 64 queues (build B),
  from one source.
- One cell enqueued and one dequeued per cycle at 384 MHz.
- Minimum, shared and headroom accounting per ingress port and priority, with
  dynamic thresholds per egress queue and ECN marking.
- Multicast by reference to up to 18 ports: a copy pool of 4,096 entries in
  two banks, one copy per cycle, reference counts in the descriptor RAM, and
  copy-pool flow control with a reserve and copy XOFF and XON levels.
- Per-queue linked lists with a prefetched successor, so one queue can be picked
  every 5 cycles or better.
- Three-level HDRR: port calendar, class-group DRR and queue DRR, with strict
  priority for network control, held while its head packet is walked, and
  shadowed quanta. The calendar is searched from a registered eligibility
  summary, and a slot passed while its port waits out its pick window is kept
  as a claim, up to 16 claims a port, until the next calendar load.
- PFC with two lossless priorities per port, XOFF/XON hysteresis, headroom and
  a pause-storm watchdog that flushes a stormed queue and restores it.
- APB4 registers with per-queue drop, mark, storm and restore counters held in
  register files behind narrow pending counts, and a C header
  (`include/rp_tm_regs.h`).

## Builds

| Build | Ports | Queues/port | Class groups | Parameters |
|---|---|---|---|---|
| A | 16 at 10 GbE, 2 at 25 GbE | 8 | 4 | defaults of `rp_tm` |
| B | 4 at 50 GbE | 16 | 4 | `rtl/build_b.f` |
| Formal | 4 | 2 | 1 | `rtl/build_formal.f` (32 cells) |

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL (Verilog-2005) and the file lists `rp_tm.f`, `build_a.f`, `build_b.f`, `build_formal.f`, and the lookup block's `rp_lkp*.v`, `rp_lkp.f` and `lkp_default.f` |
| dv/ | Testbenches, reference model, bound checkers with shared channel properties (`dv/checkers/rp_chk_pkg.sv`) and cover points, test list, formal harness (`dv/formal`), gate-level tests (`dv/gls`), mutants; the lookup block's testbench in `dv/lkp` |
| doc/ | Specification, interface and register map, verification plan, design review, and the lookup block's `lkp_*.rst` |
| syn/ | Timing constraints, macro black boxes, layout configuration and constraints (`syn/pnr`) |
| include/ | C register headers of both blocks |
| tools/ | Commands of the team's simulator, synthesis, layout and equivalence tools, and their versions |

## Running

The test command is `bash .ci/run`, which CI runs on a clean clone. It runs
these targets for both blocks, with the formal proofs beside the other legs:

```
make lint
make test SKIP_RERUNS=1
make coverage
make elab
make formal
make mutants UNITS="<units of dv/mutants/ci_units.txt>" BASELINES="build/tests/*/results.tsv"
```

In CI the tests on the `verilator:` lines run only in the coverage leg, which
judges them under Verilator, and the mutant baselines reuse the tests that
passed in the simulator leg, so no test runs twice to the same end. Outside CI
`make test` runs every line of both lists in the simulator.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, Verible format and style checks |
| `make test` | Every test of `dv/tests.txt` and `dv/lkp/tests.txt` in the simulator, in parallel by core count, ending with `N passed, N failed` and the processor time |
| `make coverage` | For each block, the tests on its list's `verilator:` lines under Verilator with line, branch and cover-point coverage; the traffic manager's merged over builds A and B against `rtl/`, the lookup block's against `rtl/rp_lkp*`; fails below 90% lines or branches, on an exclusion without a reason or that no longer matches, and on a cover point of the block's `cover_points.txt` that is missing or unhit |
| `make elab` | The whole design of each build checked for latches, combinational loops and undriven or multiply driven nets |
| `make formal` | The SymbiYosys proofs of `dv/formal/rp_tm.sby` on the formal build of the traffic manager |
| `make mutants UNITS=...` | The mutant rows of the named units, each against its test |
| `make test-verilator` | The whole test list under Verilator (outside CI) |
| `make synth` | Builds A and B synthesized and timed at the slow ASAP7 corner |
| `make synth-units` | Each unit alone with build A parameters (or `UNITS=...`) |
| `make pnr` | Layout of the formal build whole and of rp_mcast, rp_bufmgr, rp_pfcwd, rp_deq, rp_sched and rp_csr at build A sizes (outside CI) |
| `make equiv` | Each routed netlist of `make pnr` against its RTL (outside CI) |
| `make gls` | The build A netlist of `make synth` in the simulator: the smoke test, and reset from an unknown start with every control output checked (outside CI) |

The tools behind each target are named in `tools/README.rst`. Full build A,
at about 423,000 cells, is too large for one layout run, so `make pnr` lays
out the formal build (every unit at small size, 55,000 cells) and the units
that fit at build A sizes. The rp_csr run places the register files of the
event counters (two of 128 x 64 and two of 64 x 64 bits), the only
register-file macros of the design, which the formal build holds in flops.
rp_admit and rp_qmgr are laid out only in the formal build.

## Measured Results

The figures below were measured on build A unless a row says otherwise. Each
names the test (in `dv/tests.txt`) or the target that measured it.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Line rate, 64-byte unicast, every port backlogged | within 0.5% over 200,000 cycles | every port 0.9999 to 1.0001 of line rate (A), 1.0000 (B) | `make test` (top_line_rate_backlog, top_b_line_rate_backlog) |
| Line rate, 64-byte unicast, offered at line rate | within 0.5% over 200,000 cycles | every port 0.9999 to 1.0001 (A), 1.0000 (B) | `make test` (top_line_rate, top_b_line_rate) |
| No lossless drop with PFC active | zero | LOSSLESS_DROPS 0 and model 0 at 64-byte full load, 10 ports paused in bursts | `make test` (top_pfc_line_rate) |
| Cells per cycle, all ports, unlimited MACs | 1 in, 1 out | 0.998 per cycle in and out (offered 0.998) | `make test` (top_full_rate) |
| Cells per cycle, 9,216-byte packets on every port, unlimited MACs | 1 in, 1 out | 0.9989 granted and 0.9989 dequeued per cycle with 101 cells held (A); 0.9940 granted and 0.9468 dequeued with the cells held still growing (B, missed, see the known issues) | `make test` (top_full_rate_jumbo, top_b_full_rate_jumbo) |
| Network control behind a walked 8-cell packet, DRR queue backlogged | strict priority: no DRR packet started beyond those already picked | 95 network-control and 1 DRR packet started in 60,000 cycles at 0.9992 of line rate (A); build B passes the same check | `make test` (top_nc_strict, top_b_nc_strict) |
| Calendar with five adjacent slots of one port in 24 | 5 / 24 = 0.2083 of the picks | 0.2082 of 4,000 picks (A); 0.2500 for each port of build B, whose only such calendar puts every port at its limit | `make test` (top_calendar_adjacent5) |
| Resets of one cycle in mid-traffic | every check holds, packets after each reset as the model predicts | 8 resets per run, 2,290 (A) and 1,164 (B) packets admitted, every assertion and model check holding, under Verilator | `make test` (top_reset_one_cycle, top_b_reset_one_cycle) |
| Port without a calendar slot, and a quantum of 256 bytes behind a 4,096-byte packet | legal input passes every assertion | the slotless port sent no cell while 38 (A) and 193 (B) of its packets waited, and all left once the calendar was restored; the single cell left 85 (A) and 63 (B) cycles after the long packet; no assertion fired | `make test` (top_calendar_slotless, top_small_quanta_wait and their build B forms) |
| Calendar loads while ports hold claims | every wait within the bound of section 12.5 for the calendar in force, a wait from a load within the bound without claims (78 cycles for the probe) | probe waits from each of 16 loads 34 to 48 cycles against 78; in the random loads the longest wait 65 cycles against 154 and the longest from a load 58 against 88 (A), 11 against 84 and 9 against 47 (B) | `make test` (top_calendar_claims_load, top_calendar_claims_rewrite, top_calendar_claims_rewrite_2, top_b_calendar_claims_rewrite) |
| One calendar held for many rounds, with runs of up to 17 adjacent slots | every wait within the bound of section 12.5 | largest wait 82 cycles against 156 (four claim holders), 70 against 132 (runs of 4) and 52 against 156 (runs of 17) in build A; 12 cycles in every build B calendar | `make test` (top_calendar_claims_static, top_b_calendar_claims_static) |
| One backlogged queue, 64-byte packets | one packet per 5 cycles (5.16 for build B) | one per 4.000 cycles (A and B) | `make test` (top_single_queue, top_b_single_queue) |
| DRR fairness, unequal quanta, mixed sizes | within one quantum plus 9,216 bytes | every queue at least 4,929 bytes inside its bound | `make test` (top_fairness) |
| Repeated short pauses | within one quantum plus 9,216 bytes | worst window 5,250 bytes from half share | `make test` (top_short_pauses) |
| Storm detection | within the detection time plus two scan periods | every storm inside the window of the interface document, section 8.6, over 12 trials per run at random scan phases, and 48 (A) and 22 (B) trials with picks and pause gaps around the watched queue's visit | `make test` (top_pfc_storm_1, top_pfc_storm_2, top_b_pfc_storm, top_wd_phase, top_b_wd_phase) |
| Headroom full on a jumbo frame's last cell | admitted, one cell more dropped | admitted; one cell more is a lossless drop | `make test` (top_pfc_headroom) |
| RAM enables and scheduler evaluations after draining | zero from 64 cycles after the last cell | 0 and 0 over 20,000 idle cycles | `make test` (top_pwr_idle) |
| SRAM accesses per cell at 25% load | at most 5 | 0.213 (64-byte frames), 2.099 (mixed lengths) | `make test` (top_pwr_quarter_load, top_pwr_quarter_mixed) |
| Watchdog scan rate with no lossless pause | one queue per 16 cycles | 288 moves in 4,608 cycles, one per cycle under a lossless pause | `make test` (top_pwr_scan) |
| Counter exactness at one drop per cycle | exact | 100,000 drops at 0.9999 per cycle, exact count, exact again after a reset in mid-traffic | `make test` (top_counter_drops, top_b_counter_drops) |
| Counter saturation | holds at 0xFFFFFFFF, read, clear and event as in the interface document, section 8.4 | a drop counter loaded at 0xFFFFFFF0 reads 0xFFFFFFFF and holds; 207 reads and 3 clears met a drop in their access cycle, all exact | `make test` (top_counter_saturation) |
| Multicast left with one destination by egress thresholds | a unicast entry, as the model predicts | 20 of 20 appended once with no copy or descriptor (A and B) | `make test` (top_mc_single_threshold, top_b_mc_single_threshold) |
| Copies per cycle with a multicast packet waiting | one per cycle | 1.000 (1,200 appends in 1,200 cycles) | `make test` (top_mc_copy_rate) |
| Calendar with adjacent slots of one port | share of the slots, no hang | 0.1253 of picks against 0.125 | `make test` (top_calendar_adjacent) |
| Calendar rewritten with every port backlogged | shares follow the new calendar, no hang | every port within 0.0004 of its share before and after | `make test` (top_calendar_rewrite) |
| Register decode under bus noise | every read and write exact | 4,000 transfers per run with PADDR, PWRITE, PWDATA, PSTRB and PPROT changed in every idle cycle, 0 mismatches, whole map exact afterwards (A and B) | `make test` (top_apb_decode_1, top_apb_decode_2, top_b_apb_decode) |
| Credit overflow against a read and a clearing write | as in the interface document, section 8.4 | a clearing write kept the flag exactly when the read missed the overflow, pulses from 12 cycles before to 3 after the access (A and B) | `make test` (top_credit_meet, top_b_credit_meet, top_b_credit_overflow) |
| Storms at small watchdog settings | inside the window of the interface document, section 8.6 | 15 storms per build, all inside the window and the scan-visit bounds | `make test` (top_storm_small, top_b_storm_small) |
| Release behind a charge of its own group, another group committing next | reached, counts exact | 6,244 packets admitted and all left, 1,217 hits of cp_release_behind_charge, group counts checked by rp_admit_grp_chk | `make test` (top_admit_release_behind) |
| Whole test list | every test passes | 126 of 127 pass on the current RTL, 69 in the simulator and the 58 of the `verilator:` lines under Verilator; top_b_full_rate_jumbo fails as listed in `dv/known_issues.txt` | `.ci/run` (`make test SKIP_RERUNS=1`, `make coverage`) |
| Line and branch coverage of the traffic manager's RTL, builds A and B | at least 90% each | lines 100.0% (1,561 of 1,561), branches 99.9% (1,226 of 1,227), 5 exclusions with reasons in `dv/coverage_exclusions.txt` | `make coverage` |
| Test-plan cover points | every point hit | 89 of 89 hit | `make coverage` |
| Formal proofs, formal build | each property proved, a bounded proof past a packet's longest trip | cells conserved, no packet lost or duplicated and FIFO order proved to depth 24 (single-cell requests; longest trip proved at 22 cycles), service within 18 cycles to depth 30, no XOFF from a drop-mode queue by k-induction, all on the current RTL; the safety proof took 1,386 s beside the other CI legs | `make formal` |
| Mutants | every row killed or proved equivalent | 32 rows: 28 killed, 4 proved equivalent (M013, M022, M026, M030), on the current RTL. The lines of the four proofs are unchanged since `dv/mutants/prove_equiv.py` last passed them | `make mutants` |
| Clock, full build A, slow corner | 2.6 ns, no negative slack, reset release included | worst setup slack +59.9 ps, inside admission from `u_admit.pre_sel_reg` to `u_admit.dec_admit_reg`; the queue manager's worst path +81.3 ps; worst path from `rst_n` +466.6 ps; 426,037 cells, 67,228 flops | `make synth` |
| Clock, full build B, slow corner | 2.6 ns, no negative slack, reset release included | worst setup slack +205.4 ps, from the buffer manager's walker through the link RAM's ready to a queue's `pf_discard_reg`; worst path from `rst_n` +558.4 ps; 170,586 cells, 27,943 flops | `make synth` |
| Build A netlist, smoke test | passes | passes, 10 packets and 82 cells checked against the model, on the netlist of the current RTL | `make gls` (gls_smoke) |
| Build A netlist from an unknown start, control outputs after reset | every bit known | 0 unknown of 365,274 control-output bits over 2,000 idle cycles and one register read, on the netlist of the current RTL | `make gls` (gls_reset_x) |
| Layout at 2.6 ns, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | seven of seven runs pass, the register block's with its four register files (worst setup +626.0 ps, rp_sched at the slow corner; worst hold +18.7 ps, rp_mcast at the fast corner; no DRC violation, no unrouted net) | `make pnr` |
| Routed netlists against their RTL | proved, with every x of the reference free | seven of seven proved, the rp_csr run with its register files compared at their pins, in 57 s or less each | `make equiv` |

Synthesis of each unit alone, with 500 ps input and output delays on every
port, `rst_n` included, and build A parameters, gave the worst setup slacks
below (`make synth-units`). The aim for each is at least 260 ps, a tenth of the
period. Unit runs see no wires between units, and the full builds above are the
figures that count for the clock.

| Unit | Worst slack (ps) | Worst from `rst_n` (ps) | Cells | Flops |
|---|---|---|---|---|
| rp_admit | +321.1 | +1277.4 | 98,215 | 12,349 |
| rp_bufmgr | +209.9 | +1471.4 | 13,948 | 2,693 |
| rp_qmgr | +257.0 | +650.3 | 121,497 | 19,800 |
| rp_deq | +498.0 | +1419.8 | 21,039 | 5,069 |
| rp_sched | +378.7 | +1000.0 | 48,447 | 9,745 |
| rp_pfcwd | +406.2 | +1504.2 | 14,194 | 3,259 |
| rp_csr | +264.3 | +727.1 | 66,972 | 13,476 |
| rp_mcast | +534.0 | +1716.1 | 5,709 | 1,102 |

Each layout run of `make pnr` gave the figures below at 2,600 ps on the
current RTL. Cells are counted after synthesis and after layout (tap cells
included, fill left out). Every run ended with no unrouted net and no router
DRC violation. Synthesis for layout times `rst_n` like the data inputs, and
the layout itself times it from global placement on. The minimum
input and output delays count from the clock's arrival at a flop of the run
(`syn/pnr/rp_pnr.sdc`), since the flops on the other side of each port sit on
the same clock tree. Timed from the ideal edge, as in release 1.0, they cost
the rp_sched run 35,267 hold buffers.

| Run | Cells | Setup WNS slow / fast (ps) | Worst hold slow / fast (ps) | Routed nets |
|---|---|---|---|---|
| build_formal | 55,743 / 59,795 | +826.9 / +1320.8 | +52.5 / +28.4 | 58,575 |
| rp_mcast (8 macros) | 5,709 / 17,293 | +1000.0 / +1305.6 | +50.0 / +18.7 | 8,007 |
| rp_bufmgr (20 macros) | 13,948 / 49,312 | +704.5 / +1289.2 | +47.2 / +24.5 | 26,510 |
| rp_pfcwd | 14,194 / 16,758 | +863.8 / +1359.7 | +75.7 / +34.5 | 16,578 |
| rp_deq | 21,039 / 23,236 | +878.3 / +1550.7 | +50.5 / +32.0 | 22,361 |
| rp_sched | 48,447 / 63,117 | +626.0 / +1223.0 | +49.1 / +28.9 | 67,305 |
| rp_csr (4 register files) | 66,972 / 88,973 | +1022.3 / +1590.2 | +68.1 / +35.8 | 84,440 |

## Tests in each leg

Each test runs in the legs below. The tests of one testbench and build share
one Verilator model, so the coverage leg pays for two top-level compiles and
five unit ones. Its tests are chosen so that every cover point of
`dv/cover_points.txt` is hit there.

| Leg | Target | Tests |
|---|---|---|
| Simulator | `make test` | all 127 lines of `dv/tests.txt`; in CI (`SKIP_RERUNS=1`) the 69 that are not on `verilator:` lines |
| Verilator with coverage | `make coverage` (CI) | the 58 tests on the `verilator:` lines of `dv/tests.txt`: 37 of build A, 15 of build B and 6 unit tests |
| Verilator, whole list | `make test-verilator` (outside CI, for its run time) | all 127 |
| Lookup, simulator | `make test`, `make lkp-test` | all 33 lines of `dv/lkp/tests.txt`; in CI the 5 that are not on `verilator:` lines |
| Lookup, Verilator with coverage | `make coverage`, `make lkp-coverage` (CI) | the 28 tests on the `verilator:` lines of `dv/lkp/tests.txt` |

## Mutants

`dv/mutants/mutants.tsv` holds one-line faults drawn with `shuf` across the
units. They are deliberate test bugs, applied one at a time to a copy of the
RTL by `make mutants`, never to the RTL itself. The first draw gave 30 rows.
M012 left the table because its line moved into the shared read stage
(`rtl/rp_bank_read.v`), and a later draw added M031 and M032 for the copy
unit. Rows follow their lines when a file is split: M011 and M032 now lie in
the write buffer shared by the link and copy link RAMs (`rtl/rp_wbuf.v`), and
M021's line became the decision read of the group counters, which now also
serves the charge. The prefetch request of the queue manager is now always
presented from its register, so M009 moved from the request valid formed
beside the register to the line that loads the register's valid, and M020
and M023 take the rewritten lines of the prefetch pick and the append outcome
that hold the same operators. M063 is not drawn: it was written for the line that
makes claims lapse at a calendar load, which no draw covers. Mutants
proved equivalent (M013, M022, M026, M030) carry a proof in
`dv/mutants/equiv/`, run by `dv/mutants/prove_equiv.py` outside CI.

A second draw of 30 rows (M033 to M062) covers the seven units of the lookup
block. The first run left nine rows alive under the tests of the draw. Three
are caught by the test that reaches their line (M033 and M051 by lkp_pslverr,
M059 by lkp_registers), M050 is caught by the result join checker's rule that
a result qualifier comes only with a result event, three are proved
equivalent (M044, M048, M052 at the default build's sizes), and two
are waived with their reasons in the table (M035, M036): each changes a value
that the rest of the block never observes, and a proof would need the whole
block with its RAMs. CI runs the rows of every unit listed in
`dv/mutants/ci_units.txt`, which names the eight traffic-manager units and the
seven lookup units.

## Known Issues

The list below holds every missed target, feature not yet finished and known
weakness. The tests listed in `dv/known_issues.txt` still run and are
reported, but do not fail `make test`.

| Item | Reason |
|---|---|
| Build B cell rate with jumbo frames | With 9,216-byte frames on every port and unlimited MACs, build B grants 0.9940 cells per cycle but dequeues only 0.9468 (`make test`, top_b_full_rate_jumbo, listed in `dv/known_issues.txt`), because each context of a port requests the link read of its next cell one cycle after the answer that names it, so a port walks a packet at one cell every 4 cycles and four ports cannot reach one cell per cycle. Build A, with 18 ports, dequeues 0.9989. |
| Full-build margin | Full build A meets 2.6 ns with +59.9 ps (`make synth`), in admission, and its worst queue manager path has +81.3 ps. Synthesis results move by 100 to 300 ps between runs of nearby RTL, so each figure is a single run. |
| Units alone below the aim | With `rst_n` timed like the data inputs, two units alone come out below the 260 ps aimed at (`make synth-units`): rp_bufmgr +209.9 ps, from the descriptor pipeline into the release walker, and rp_qmgr +257.0 ps, from the prefetch round robin's port flags to the held read address. |
| Reset release in the full builds | `make synth`, `make synth-units` and `make lkp-synth` time `rst_n` with a 500 ps input budget through the buffer trees that synthesis builds, and the layout runs time it from global placement on. The full builds are not laid out, so their reset trees are timed only with the synthesis estimate. |
| Channels between units without a flop | The unit ports of `rtl/rp_tm.v` were traced one by one. Three requests still pass logic of their source unit after an input from another unit. The tail and copy link writes of rp_qmgr are formed from the append of rp_mcast through the queue's tail lookup, the pick of rp_sched is qualified in its own cycle by the status of rp_qmgr, rp_deq and rp_pfcwd, and the cell free of rp_deq follows the `m_deq` handshake. A registered link write needs its word forwarded to every read that can meet it and the head held until it is written, and a registered pick or cell free moves the status reads of section 6.3 of the interface document, or its release and grant rule of section 5, by one cycle, so none of the three was changed. Every other request and status between units leaves a flop or a FIFO, at most through a gate that splits or decodes registered values. The readies depend on their valid as section 4 of the interface document allows. |
| Layout scope | rp_admit and rp_qmgr are laid out only in the formal build. The register files are laid out only in the rp_csr run, where the macro placer's mirrored placements are turned back to R0 by a hook (`syn/pnr/macro_orient.tcl`), because mirrored macros left 438 router DRC violations at their pins. The hook snaps the turned macro to the track grid, since a run that kept its exact place left 418 macro pins without an access point. |
| Port hold basis | The minimum port delays of a layout run count from one flop's clock pin, so the skew between that leaf and the flops of the neighbouring units is not modelled. The maximum delays still count from the ideal edge, so an input path of a run gains the tree's insertion delay and an output path loses it. |
| Gate-level tests | Only the smoke test and the reset test run on the netlist, because the other top-level tests read nets inside the block. The reset test checks control outputs, not data outputs. |
| Formal environment | Requests are one cell only, so multi-cell packets and the link words between their cells are checked in simulation only. APB stays quiet. The safety proof is bounded at depth 24 and only the drop-mode property closes by induction. At 32 cells the free list cannot run empty within depth 24, so the hand-over of a released cell to an allocation in the same cycle was first met by the simulation form of the cell check, whose grant rule was then corrected in both forms. |
| Service bound | The proved bound of 18 cycles assumes no request to the port's network-control queue and has no term for the turns of other DRR queues. The simulation form takes its bound from the calendar in force, leaves out ports without a slot and DRR queues from an APPLY of quanta below 9,216 bytes until the next reset, and stops counting after the first multicast or flushed multi-cell packet. Its bounds (113 cycles for the reset calendar of build A and 66 for build B, and without the claims term for a wait that starts with a new calendar) are derived, not proved. The claims term is 64 cycles for build A, while the largest wait seen past the bound without it was 91 against 68 (a reduced form of top_calendar_claims_static), so the bound is loose for such calendars. |
| Network-control hold while paused | A network-control queue holds its port's DRR picks while it is in flight and neither paused nor in drop mode. If it is paused when its port's step runs and the pause ends two cycles later, one DRR pick can still go through. The scheduler checker allows the same slip for a network-control queue that becomes eligible late. |
| Calendar shares near the limit | Where several ports are at or near one evaluation in 4 cycles, their claims meet and the lowest port goes first, so such a port gets a little less than k / L (a port with 12 of 49 slots got 0.2296 against 0.2449 in a run of the calendar alone, with an unbounded claim count as well). The claim count saturates at 16, and no run checked that the saturation never changes a share against an unbounded count. top_b_calendar_adjacent5 cannot show a lost claim, because the only build B calendar with five adjacent slots that keeps every port within its limit puts every port at the limit. The lost claim is tested in build A only. Every claim lapses at a calendar load, and each CAL_SLOT write is a load, so a port with adjacent slots can lose evaluations while software rewrites the calendar slot by slot. |
| Claim tests' reach | Without the claim lapse, top_calendar_claims_load waits 79 to 81 cycles against its bound of 78 in 8 of 16 rounds, so a small timing change in the scheduler could hide that fault from it. `a_claims_lapse_at_load` in rp_sched_cal_chk checks the lapse itself in every test. The build B claim tests saw no wait past the bound without claims (12 cycles at most), so they cannot show claims delaying a wait. No run reached the four claim holders of 16 claims each that the bound allows for. |
| Admission comparison | Under release meetings most decisions lie between the reference model's bounds, so top_admit_meet checks them, and LOSSLESS_DROPS, only within those bounds. Only its quiet probes are exact. |
| Watchdog visit | top_wd_visit_pick opens the pause gap 1 to 16 cycles before the watched queue's visit, so picks land in the write cycle of a visit that read the queue as watched (cp_pick_in_visit_write). rp_pfcwd_chk asserts the outcome in every test. The watchdog's path from the time base through the storm compare to the queue flops is its thinnest in the full build. |
| Counter forwarding branches | unit_csr_small counts every counter of one queue in every cycle with no other queue pending, then past 0xFFFFFFFF. This reaches the drain's forwards from the wrote stage and the saturation of a drain (cp_counter_drain_forward, cp_counter_drain_saturated). The forwards need a counter of 16 queues or fewer, because with more segments the drain head takes at least three cycles to come back to a queue, so the counters of builds A and B never forward. The two forwards from the write stage cannot be reached, because the head always moves past the queue it has just drained, and are excluded with that reason. |
| Prefetch race | The qmgr unit tests reach a tail link write of a word whose prefetch was taken in that cycle or the one before (cp_prefetch_meets_tail_write), in a phase that grants the cells of a picked head again while its prefetch is still held. No top-level test reaches it, because the prefetch would have to stay refused until the picked packet has left and its cells have been granted again. |
| Descriptor buffer at its limit | A decrement enters only while three entries beyond those in flight are free, so decrements hold at most 5 of the 7 entries and never every entry but one. unit_bufmgr_desc_a reaches a descriptor write with 5 entries held by decrements and none by a descriptor (cp_descriptor_buffer_full). The formal-size unit tests cannot, because 32 cells give a bank too few packets. rp_bufmgr_chk asserts that a free entry is always kept. |
| Link-read refusal | No test holds a link read refused for more than two cycles while the dequeue read slice holds the next read. A full write buffer refuses a read for at most two cycles in a row (four buffered writes of the read's bank), so a third cycle needs the walker's urgent turn on the same bank just before or after. No testbench holds rp_deq's read slice and the link RAM together under directed stimulus, and a scratch cover point on it was not hit by any multicast test. |
| Credit overflow timing | The interface document gives no delay from a credit_return pulse to CREDIT_OVERFLOW and no rule for a read in the cycle of an overflow. top_credit_meet checks that a read and a clearing write see complementary sides of each overflow. |
| RAM wrapper read flag | The read-hold flag and held word of rp_ram_sp's macro form have no reset, because the wrapper has no reset port. Its output is used only after a read, and `make gls` found every control output known after reset. |
| Descriptor write buffer | rp_bufmgr_desc keeps a write buffer of its own with a write-back path, which repeats part of the logic of rp_wbuf. |
| Checker hold checks | The hold checks of the m_pkt channel cover id, last and dest only, and those of s_dsc cover id only. |
| Copy bank conflict | While one copy bank has no free entry, a waiting packet, unicast included, can delay a copy read by one turn. |
| Reference model | The model times walker releases at one cell every 8 cycles after a fixed delay of 32, the specification's slowest rate. It lists each copy one cycle behind the copies ahead of it, and two cycles while half the copy pool or more may be in use, for the bank turns of the specification. The testbench checks the appends of every packet against the model's list, by queue and order, so a copy that the block appends later than that estimate takes its real append cycle. The block appends most copies later than the estimate (2,331 of 2,644 in top_mc_subsets), by at most 2 cycles on top_mc_random seed 1, because the estimate starts from the last grant and leaves out the way to the copy unit. Copies that the model leaves undecided between its admission bounds are settled as drops. |
| Watchdog checker | rp_pfcwd_chk's bound on an early storm is tight only when the detection time is large against two scan periods. top_storm_small and top_b_storm_small check the tighter scan-visit bounds at small settings from the top level. |
| Verilator form of top_random_init | vl_top_random_init has no Verilator form, because Verilator sets a random start state for the whole model, testbench included. It is listed in `dv/known_issues.txt` and runs only in `make test-verilator`. |
| Verilator assertion control | In the Verilator run of top_counter_saturation no cover point counted after an `$assertoff` of one named assertion, so no test uses `$assertoff`. |
| CI run time | A clean-clone `.ci/run` with an empty HOME on 8 cores gave 247 passed, 0 failed in 33.3 minutes with 225.7 processor-minutes (user plus system, measured with `time`). The formal safety proof alone took 1,386 s on one core beside the other legs, so it sets the run's length, and its limit per task is an hour. A 2-core machine would need about 113 minutes from the processor time, near the 120-minute limit; it was not measured there. If `.ci/run` is interrupted, the formal proofs started in the background are not stopped. |

# Route and ACL Lookup Block

The lookup block (`rp_lkp`) serves the ingress pipeline of the same switch and
is usable alone: it shares no port with `rp_tm`. For each key of header fields
it returns the longest-prefix-match route of the destination address in the
key's VRF and family, and the highest-priority ACL rule that matches the key,
at one key per cycle with a fixed latency of 38 cycles. Both searches are
algorithmic. Routes sit in a tree-bitmap trie of stride 6 per VRF and family,
and rules in buckets of four slots at the leaves of a decision tree of bit
cuts per family, with every trie and tree level in a single-port RAM of its
own. Software writes the tables through APB while lookups run. Its commands
travel down the pipeline as bubbles in order with the keys, so every lookup
sees a whole table, old or new, and the update sequence on each result names
the table state it saw.

```
         s_key                                                             m_result
 ingress ─────► rp_lkp_head ─► rp_lkp_trie: trie levels 0..10 ─► result RAM ─┐  ▲
                key register,                                                ▼  │
                roots in 2    ─► rp_lkp_acl: ACL levels 0..7 ─► delay ─► rp_lkp_rule ─► rp_lkp_out
                banks, slot                                     4 slot RAMs,     join, FIFO
                arbiter,                                        compare             │
                credits ◄──── command bubbles ──┐                                   │ completions
 APB4 ──► rp_lkp_csr ──► rp_lkp_upd: staging buffer, command queue ◄────────────────┘
```

## Lookup Features

- One lookup accepted per cycle, latency fixed at 38 cycles for every family
  and walk depth, results in key order.
- Routes: 16 VRFs by default, IPv4 /0 to /32 and IPv6 /0 to /64, tree bitmap
  of stride 6 whose nodes hold the /24 and /48 of the level above, 11 trie
  levels and a route result RAM, the /0 in the root entry.
- ACL: decision tree of up to 8 levels of cuts of 1 to 6 key bits at any offset,
  buckets of four slots compared in parallel (prefixes, port ranges, masked
  protocol, DSCP, TCP flags and ingress port, L4 required), lowest priority
  then lowest rule ID, default action per family in the root entry.
- Hitless update: command queue of four entries with their data, a staging
  buffer that keeps its contents, bubbles in the head slots that keys leave
  free or, after 15 keys in a row, one forced slot; two root banks flipped by a
  commit, and a live bit per bank in every rule slot.
- Structure errors (address past a RAM, walk past its family's last level,
  cut at the last ACL level or a malformed node) end the walk without a read,
  flag the result and are counted, with the first one captured.
- APB4 registers with counters, read capture and error capture, and a C header
  (`include/rp_lkp_regs.h`).
- No RAM enable for a slot that does not read it, and none once the pipeline
  has drained.

## Lookup Build and Layout

The default build is the top's defaults (`rtl/lkp_default.f`). Its RAM sizes
come from the capacity study of the lookup specification, section 6, and hold
5,873,152 bits (5.60 Mbit) of tables.

| Item | Files |
|---|---|
| RTL | `rtl/rp_lkp*.v`, `rtl/rp_lkp_defs.vh`, file list `rtl/rp_lkp.f`; shares `rtl/rp_ram_sp.v` |
| Testbench | `dv/lkp/tb` (top testbench), `dv/lkp/tlm` (reference model, table managers, generators, capacity study), `dv/lkp/checkers`, `dv/lkp/unit`, test list `dv/lkp/tests.txt` |
| Documents | `doc/lkp_interface.rst`, `doc/lkp_specification.rst`, `doc/lkp_verification_plan.rst`, section 5 of `doc/design_review.rst` |

## Lookup Targets

`make lint`, `make test`, `make coverage` and `make elab` cover the lookup
block with the traffic manager. The targets below take it alone.

| Target | What it runs |
|---|---|
| `make lkp-lint` | Verilator `-Wall` and slang on the default build, Verible format and style checks |
| `make lkp-test` | Every test of `dv/lkp/tests.txt` in the simulator |
| `make lkp-coverage` | The tests on the list's `verilator:` lines under Verilator with line, branch and cover-point coverage of `rtl/rp_lkp*` |
| `make lkp-test-verilator` | The whole lookup list under Verilator (outside CI) |
| `make lkp-elab` | The default build checked for latches, loops and undriven or multiply driven nets |
| `make lkp-capacity` | The capacity study: default tables from the generators, words per RAM |
| `make lkp-synth` | The default build synthesized and timed at the slow corner |
| `make lkp-synth-units` | Each lookup unit alone with the default parameters |

## Lookup Measured Results

Each figure names the test (in `dv/lkp/tests.txt`) or the target that measured
it.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Lookup rate with no command pending | one per cycle | 5,000 keys in 5,000 cycles | `make lkp-test` (lkp_full_rate) |
| Latency | fixed, at most 48 cycles | 38 cycles for every result | `make lkp-test` (lkp_full_rate; every test checks it) |
| Lookup rate with commands pending every cycle | at least 15 of 16 slots | 0.9375 per cycle, 15.00 of 16 | `make lkp-test` (lkp_cmd_pending) |
| Capacity | 16,384 IPv4 and 4,096 IPv6 prefixes over 16 VRFs and 1,024 rules, every one looked up correctly | all loaded through APB in 2.86 M cycles, 21,504 lookups equal to the model | `make lkp-test` (lkp_capacity) |
| Table RAM of the default build | within 6 Mbit | 5,873,152 bits (5.60 Mbit); peaks of 40,000 route and 4,000 ACL changes fit | `make lkp-capacity` |
| Update rate with keys every cycle | 100,000 route and 10,000 ACL changes a second together, every result equal to the model | both rates met (2.0% of the window spent on changes; the mix runs at 33 times the target back to back), 0.998 lookups per cycle meanwhile, every result equal to the model at its update sequence | `make lkp-test` (lkp_update_rate) |
| Idle | zero RAM enables within 16 cycles of draining | last enable 3 cycles before draining after keys, at least 6 before after a READ | `make lkp-test` (lkp_idle, lkp_l4_idle_drain) |
| Review findings L1 to L5 | fixed as in the design review | a wide rule in 64 buckets changed by one commit with no mixed result (L1); commands overlap APB in 3,237 of 3,483 cycles (L2); 1,518 results kept the old default until the commit (L3); a lone key's last enable at +35 of 38 (L4); ties always to the lower rule ID (L5) | `make lkp-test` (lkp_l1_many_buckets to lkp_l5_priority_ties) |
| Resets of one cycle with lookups in flight | every check holds, results after each reset as the model predicts | 6 resets, each with lookups in the pipeline and a key in the first cycle after it; 1,147 results, each equal to the model | `make lkp-test` (lkp_reset_one_cycle) |
| Structure errors and register errors | each flagged, counted and captured; every PSLVERR case | 15 structure-error cases and 100 PSLVERR cases as the interface document says | `make lkp-test` (lkp_errors, lkp_pslverr) |
| Clock, default build, slow corner | 2.6 ns, no negative slack, reset release included | worst setup slack +319.8 ps, from `u_csr.word_reg` to `u_csr.prdata_reg` in the register block; worst path from `rst_n` +459.2 ps; 146,787 cells, 42,562 flops, 160 RAM macros | `make lkp-synth` |

Each unit alone, with 500 ps input and output delays on every port, `rst_n`
included, and the default parameters, gave the slacks below (`make
lkp-synth-units`), against the 260 ps aimed at for a unit alone.

| Unit | Worst slack (ps) | Worst from `rst_n` (ps) | Cells | Flops |
|---|---|---|---|---|
| rp_lkp_head | +757.5 | +839.8 | 16,234 | 3,377 |
| rp_lkp_trie | +513.9 | +2045.5 | 48,720 | 12,629 |
| rp_lkp_acl | +851.4 | +2045.8 | 58,306 | 17,790 |
| rp_lkp_rule | +735.3 | +2045.6 | 12,120 | 2,352 |
| rp_lkp_upd | +812.7 | +1905.7 | 10,006 | 2,776 |
| rp_lkp_out | +1123.9 | +1572.2 | 12,192 | 3,382 |
| rp_lkp_csr | +923.9 | +1096.7 | 1,705 | 316 |

The lookup block's checks of `.ci/run` on a clean clone of the final tree
gave the figures below.

| Check | Target | Measured | Measured by |
|---|---|---|---|
| Tests | every test passes | 33 of 33: 28 under Verilator in the coverage leg and 5 in the simulator | `.ci/run`, `make lkp-test` |
| Line and branch coverage of `rtl/rp_lkp*` | at least 90% each | lines 100.0% (563 of 563), branches 100.0% (326 of 326), no exclusion | `make coverage` |
| Test-plan cover points | every point hit | 18 of 18 | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 25 killed, 3 proved equivalent (M044, M048, M052), 2 waived (M035, M036) | `make mutants` |
| Lint and elaboration | clean | Verilator, slang, Verible and the elaboration check pass on the default build | `make lint`, `make elab` |

## Lookup Known Issues

The list below holds the checks not yet run and every known weakness of the
lookup block. The tests listed in `dv/lkp/known_issues.txt` still run and are
reported, but do not fail `make test`.

| Item | Reason |
|---|---|
| Closure not yet run | The lookup block has no formal build or proofs, no layout, no equivalence check and no gate-level run yet. Only `make lkp-synth` times it. |
| RAM macros | The RAM wrapper maps every array over 4,096 bits to 2,048 x 39 macros, so the default build's 5.60 Mbit of tables take 160 macros (12.8 Mbit of macro bits). A slot RAM of 1,024 words fills half of each of its 12 macros, and trie level 0 of 64 words takes 6. |
| RAM wrapper row select | The wrapper's row select of the last read is wider than its row count where that count is not a power of two (the route result RAM has 14 rows, trie level 5 four), so synthesis warns of a read past the end of the row vector. Those rows are never addressed. |
| Flops carried by bubbles | A bubble carries its whole write data down both walks, 222 bits through every trie stage and 438 through every ACL stage, which costs about 12,600 flops in the trie and most of the ACL walk's 17,800. |
| Decision tree under churn | The ACL table manager never merges a subtree back into a leaf when rules leave, so the live buckets grow from 356 at load to about 730 after 4,000 random changes, and a long churn needs a periodic rebuild of a family's tree. A rebuild of an ancestor holds the old and new subtrees until the commit. Rules loaded in small changes leave a deeper tree, which is why ACL level 7 has 2,560 words. |
| Table manager limits | The ACL manager chooses cuts greedily and is refused rule sets whose overlap is larger than the generator's (duplicate match sets, many full wildcards), and it has no rollback when a RAM runs out in the middle of a change. The rule generator gives each kind of rule its own server nets and unique match sets, which keeps the overlap low. The route generator puts every VRF under 10.0.0.0/8 and one IPv6 /32, so trie levels 0 to 2 stay small. |
| Two READs at once | RDATA is undefined when two READs reach their RAMs in one cycle, so software keeps one READ in flight. Two ACL levels read together are ORed. |
| Same rule ID twice in a bucket | Two slots of one bucket with the same rule ID and priority but different actions resolve by slot position. Software never writes this. |
| Checker bounds | The port checker derives the cycles in which a forced slot may hold `s_key_ready` low from the CMD writes it sees, with three cycles of slack, and brackets the credit return between one and three cycles instead of checking exactly two. Exact latency is checked when the FIFO is empty, and at least 38 cycles otherwise. |
| Untested meeting rules | No test checks a counter at 0xFFFFFFFF through the top level or the same-cycle rules of interface section 10 (a clearing write with an increment, an ERR_INFO clear with a flagged result, a read with an increment). The counters' saturation was simulated only in a review bench that is not kept. |
| Cover points from the ports | Four cover points are inferred from the ports rather than the internal timing: the commit with the FIFO full, the switching write between two levels, and the two priority-tie points. |
| Random start state | lkp_random_init has no Verilator form and runs in the simulator only. |
| Capacity load without traffic | lkp_capacity loads the default tables with no keys flowing, to keep it short. Loading under traffic is tested by lkp_update_rate on a smaller table, whose changes are small. Wide-rule ACL changes are tested only by lkp_l1_many_buckets, with 64 buckets. |
| Mutants waived | M035 and M036 are waived with their reasons in `dv/mutants/mutants.tsv`, because each changes a value that nothing past the join observes and a proof would need the whole block. M052 is equivalent only with eight ACL levels. |
