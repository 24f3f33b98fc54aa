# Rockport-TM

Rockport-TM is a 210 Gb/s shared-buffer traffic manager for a campus
aggregation switch. It manages cell pointers and packet descriptors for a
4 MiB buffer of 16,384 cells of 256 bytes, and never touches payload. The
packet buffer, the MACs and the ingress pipeline sit outside the block.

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
  priority for network control and shadowed quanta. The calendar is searched
  from a registered eligibility summary, and a slot passed while its port waits
  out its pick window is kept as a claim.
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
| rtl/ | RTL (Verilog-2005) and the file lists `rp_tm.f`, `build_a.f`, `build_b.f`, `build_formal.f` |
| dv/ | Testbenches, reference model, bound checkers, test list, mutants |
| doc/ | Specification, interface and register map, design review |
| syn/ | Timing constraints and macro black boxes |
| include/ | C register header |
| tools/ | Commands of the team's simulator, synthesis and layout tools, and their versions |

## Running

The test command is:

```
make lint test elab
```

`make lint` runs Verilator and slang on each build and the Verible format and
style checks. `make test` runs every test in `dv/tests.txt` in the simulator,
runs the tests named on the list's `verilator:` lines again under Verilator,
and ends with a line `N passed, N failed`. `make test-verilator` runs the
whole list under Verilator. `make elab` checks the whole design for latches,
combinational loops and undriven or multiply driven nets. `make synth`
synthesizes build A for ASAP7, and `make mutants UNITS=...` runs the mutant
rows of the named units. The tools behind each target are named in
`tools/README.rst`. CI runs `.ci/run`.

## Measured Results

The figures below were measured on build A unless a row says otherwise. Each
names the test (in `dv/tests.txt`, run by `make test`) or the target that
measured it.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Line rate, 64-byte unicast, every port backlogged | within 0.5% over 200,000 cycles | every port 0.9999 to 1.0001 of line rate (A), 1.0000 (B), every port backlogged for the whole window | `make test` (top_line_rate_backlog, top_b_line_rate_backlog) |
| Line rate, 64-byte unicast, offered at line rate | within 0.5% over 200,000 cycles | every port 1.0000 to 1.0001 (A), 1.0000 (B) | `make test` (top_line_rate, top_b_line_rate) |
| No lossless drop with PFC active | zero | LOSSLESS_DROPS 0 and model 0 at 64-byte full load, 10 ports paused in bursts | `make test` (top_pfc_line_rate) |
| Cells per cycle, all ports, unlimited MACs | 1 in, 1 out | 0.998 per cycle in and out (offered 0.998) | `make test` (top_full_rate) |
| One backlogged queue, 64-byte packets | one packet per 5 cycles (5.16 for build B) | one per 4.000 cycles (A and B) | `make test` (top_single_queue, top_b_single_queue) |
| DRR fairness, unequal quanta, mixed sizes | within one quantum plus 9,216 bytes | every queue at least 4,929 bytes inside its bound | `make test` (top_fairness) |
| Repeated short pauses | within one quantum plus 9,216 bytes | worst window 5,250 bytes from half share | `make test` (top_short_pauses) |
| Storm detection | within the detection time plus two scan periods | every storm inside the window of the interface document, section 8.6, over 12 trials per run at random scan phases | `make test` (top_pfc_storm_1, top_pfc_storm_2, top_b_pfc_storm) |
| Headroom full on a jumbo frame's last cell | admitted, one cell more dropped | admitted; one cell more is a lossless drop | `make test` (top_pfc_headroom) |
| RAM enables and scheduler evaluations after draining | zero from 64 cycles after the last cell | 0 and 0 over 20,000 idle cycles | `make test` (top_pwr_idle) |
| SRAM accesses per cell at 25% load | at most 5 | 0.213 (64-byte frames), 2.099 (mixed lengths) | `make test` (top_pwr_quarter_load, top_pwr_quarter_mixed) |
| Watchdog scan rate with no lossless pause | one queue per 16 cycles | 288 moves in 4,608 cycles, one per cycle under a lossless pause | `make test` (top_pwr_scan) |
| Counter exactness at one drop per cycle | exact | 100,000 drops at 0.9953 per cycle, exact count, exact again after a reset in mid-traffic | `make test` (top_counter_drops, top_b_counter_drops) |
| Copies per cycle with a multicast packet waiting | one per cycle | 1.000 (1,200 appends in 1,200 cycles) | `make test` (top_mc_copy_rate) |
| Calendar with adjacent slots of one port | share of the slots, no hang | 0.1253 of picks against 0.125 | `make test` (top_calendar_adjacent) |
| Whole test list under Verilator | every test passes | 82 of 83 pass; top_random_init has no Verilator form (known issues) | `make test-verilator` |
| Clock, full build A at the slow corner | 2.6 ns, no negative slack | worst setup slack -140.6 ps (miss, see known issues) | `make synth` |
| Size, full build A | | 390,598 cells, 64,783 flops | `make synth` |

Synthesis of each unit alone, with 500 ps input and output delays on every
port, gave the worst setup slacks below (synthesis script `tools/synth.tcl`
run with the unit as top, build A parameters). Unit runs see no wires between
units, so the full build can be worse.

| Unit | Worst slack (ps) | Cells | Flops |
|---|---|---|---|
| rp_admit | +148.0 | 98,184 | 11,136 |
| rp_bufmgr | +421.2 | 13,978 | 2,693 |
| rp_qmgr | +339.7 | 119,070 | 19,351 |
| rp_deq | +145.9 | 20,823 | 5,038 |
| rp_sched | +28.8 | 46,355 | 9,309 |
| rp_pfcwd | +154.6 | 13,912 | 2,950 |
| rp_csr | +296.7 | 68,728 | 13,205 |
| rp_mcast | +551.2 | 5,693 | 1,102 |

## Mutants

`dv/mutants/mutants.tsv` holds one-line faults drawn with `shuf` across the
units. They are deliberate test bugs, applied one at a time to a copy of the
RTL by `make mutants`, never to the RTL itself. The first draw gave 30 rows.
M012 left the table because its line moved into the shared read stage
(`rtl/rp_bank_read.v`), and a later draw added M031 and M032 for the copy
unit. Mutants proved equivalent (M013, M022, M026, M030) carry a proof in
`dv/mutants/equiv/`, run by `dv/mutants/prove_equiv.py`. CI runs the rows of
every unit listed in `dv/mutants/ci_units.txt`, which now names all eight.

## Known Issues

The list below holds every missed target, feature not yet built and known
weakness. The tests listed in `dv/known_issues.txt` still run and are
reported, but do not fail `make test`.

| Item | Reason |
|---|---|
| Build A clock | Full build A misses 2.6 ns at the slow corner by 140.6 ps after two attempts at the scheduler and two at admission (`make synth`). The scheduler's deficit path now closes. The worst paths run inside rp_admit, from the dequeue-side ingress release (`ird_valid_reg`) through the release split to every group's `shared_used_reg`, with a 126-load select. rp_admit alone meets 2.6 ns with +148.0 ps. A further change that summed the two releases on arrival moved that path to +23.0 ps, but the full build then reported -222.6 ps on the request-stage alpha select (`pre_thr_reg`) and the watchdog's `g_queue` registers, so it was not taken. |
| Scheduler margin | rp_sched alone has its tightest path from the stage-1 calendar search to the stage-2 registers, which has +28.8 ps; it moved by up to 250 ps between synthesis runs of nearby RTL. |
| Formal, coverage, place and route | Every unit now runs at the top level, but `make formal`, `make coverage` and `make pnr` do not exist yet, so CI runs lint, test, elab and mutants only. |
| CI run time | A Verilator build of the top testbench takes several minutes per build, so the Verilator reruns of `make test` lengthen CI well past ten minutes (29 to 33 minutes for `.ci/run` on 8 cores while other runs shared the machine). |
| Verilator form of top_random_init | vl_top_random_init has no Verilator form, because Verilator sets a random start state for the whole model, testbench included. It is listed in `dv/known_issues.txt` and runs only in `make test-verilator`. |
| Copy bank conflict | While one copy bank has no free entry, a waiting packet, unicast included, can delay a copy read by one turn. |
| Single-destination multicast | top_mc_single_dest checks that a request left with one destination after the bits at and above NUM_PORTS are removed takes no copy entry and frees its cells one by one. A multicast packet left with one destination by its egress thresholds is not checked, and the test has no build B form. |
| Reference model | The model times walker releases at one cell every 8 cycles after a fixed delay of 32, the specification's slowest rate. Copies may join their queues up to about 35 cycles after their last grant, which is beyond the model's 16-cycle pick slack; top_mc_random_2 once reported a network-control priority error for this reason and passed in later runs. |
| Watchdog checker | The checker's bound on an early storm is tight only when the detection time is large against two scan periods, so a storm 20 ticks early at small settings was not caught. |
| Counter saturation | Saturation at 0xFFFFFFFF is not tested, because it needs about 4 x 10^9 events. The pending-count widths are argued in the interface document and asserted in simulation, not proved. |
| Write-buffer code | The copy link RAM (`rtl/rp_mcast_link.v`) and the link RAM (`rtl/rp_bufmgr_link.v`) repeat the slot, match and drain logic of their write buffers with different numbers of read ports, instead of sharing one module. |
