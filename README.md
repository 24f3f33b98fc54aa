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
- Per-queue linked lists with a prefetched successor, so one queue can be picked
  every 5 cycles or better.
- Three-level HDRR: port calendar, class-group DRR and queue DRR, with strict
  priority for network control and shadowed quanta.
- PFC with two lossless priorities per port, XOFF/XON hysteresis and a
  pause-storm watchdog.
- APB4 registers with per-queue drop, mark, storm and restore counters, and a
  C header (`include/rp_tm_regs.h`).

Multicast by reference is specified but not yet built in the copy unit, so a
packet with two or more admitted destinations stalls the enqueue path. The
reference counts, descriptors and release walker behind it are built and
tested at unit level. See the known issues below.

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
| syn/ | Timing constraints |
| include/ | C register header |
| tools/ | Commands of the team's simulator, synthesis and layout tools, and their versions |

## Running

The test command is:

```
make lint test elab
```

`make lint` runs Verilator and slang on each build and the Verible format and
style checks. `make test` runs every test in `dv/tests.txt` in the simulator
and ends with a line `N passed, N failed`. `make elab` checks the whole design
for latches, combinational loops and undriven or multiply driven nets. `make
synth` synthesizes build A for ASAP7. The tools behind each target are named in
`tools/README.rst`. CI runs `.ci/run`.

## Measured Results

The figures below were measured on build A unless a row says otherwise. Each
names the test (in `dv/tests.txt`, run by `make test`) or the target that
measured it.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Line rate, 64-byte unicast, every port | within 0.5% over 200,000 cycles | every port between 0.9999 and 1.0000 of line rate | `make test` (top_line_rate, top_b_line_rate) |
| Cells per cycle, all ports, unlimited MACs | 1 in, 1 out | 0.998 per cycle in and out (offered 0.998) | `make test` (top_full_rate) |
| One backlogged queue, 64-byte packets | one packet per 5 cycles | one per 4.04 cycles (A and B) | `make test` (top_single_queue, top_b_single_queue) |
| DRR fairness, unequal quanta, mixed sizes | within one quantum plus 9,216 bytes | worst 8,494 bytes inside the bound | `make test` (top_fairness) |
| Repeated short pauses | within one quantum plus 9,216 bytes | worst window 5,250 bytes from half share | `make test` (top_short_pauses) |
| Shared pool after minimum crossings and a minimum change | returns to 0 | 0, with every cell free | `make test` (top_min_crossing, top_min_change) |
| Clock, full build A at the slow corner | 2.6 ns, no negative slack | worst setup slack -216.7 ps (miss, see known issues) | `make synth` |
| Size, full build A | | 450,896 cells, 73,835 flops | `make synth` |

Synthesis of each unit alone, with 500 ps input and output delays on every
port, gave the worst setup slacks below (synthesis script `tools/synth.tcl`
run with the unit as top, build A parameters).

| Unit | Worst slack (ps) | Cells | Flops |
|---|---|---|---|
| rp_admit | -76.5 | 98,214 | 10,968 |
| rp_bufmgr | +165.7 | 13,803 | 2,650 |
| rp_qmgr | +225.7 | 117,567 | 19,328 |
| rp_deq | +145.9 | 20,823 | 5,038 |
| rp_sched | +44.5 | 48,485 | 8,529 |
| rp_pfcwd | +125.6 | 13,861 | 2,950 |
| rp_csr | +132.1 | 129,981 | 25,866 |
| rp_mcast | +1,191.3 | 421 | 60 |

## Mutants

`dv/mutants/mutants.tsv` holds 30 one-line faults drawn once with `shuf`
across the units. They are deliberate test bugs, applied one at a time to a
copy of the RTL by `make mutants`, never to the RTL itself. Mutants proved
equivalent carry an equivalence proof in `dv/mutants/equiv/`, run by
`dv/mutants/prove_equiv.py`. CI runs the rows of the units listed in
`dv/mutants/ci_units.txt`.

## Known Issues

The list below holds every missed target, feature not yet built and known
weakness. No test in `dv/tests.txt` is currently listed in
`dv/known_issues.txt`.

| Item | Reason |
|---|---|
| Multicast copies | rp_mcast passes unicast only. A packet admitted to two or more destinations is held at its input and stalls the enqueue path. The descriptor RAM, reference counts, walker copy handling and rp_deq's copy walk exist, but only the buffer manager's part has a committed test (unit_bufmgr_desc_a). |
| Build A clock | Full build A misses 2.6 ns at the slow corner by 216.7 ps after two attempts (`make synth`). The worst paths run through the scheduler's calendar search (`rp_sched_cal`), fed by queue and port status. rp_admit alone misses by 76.5 ps through its profile lookup. |
| Pause-storm watchdog | rp_pfcwd, the flush in rp_qmgr and the release walker are built, but no top-level test declares a storm, flushes a queue or restores it. Mutant M029 (time base reset) survives for that reason. |
| XOFF and headroom | Only top_pause_mid_round and top_nc_full_pool drive XOFF. No test yet fills headroom exactly on a jumbo frame's last cell at the top level, or checks zero lossless drops at full load with PFC active. |
| Power proxies | RAM enables and scheduler evaluations after draining, SRAM accesses per cell at 25% load and the slow watchdog scan are not yet measured. |
| Formal, coverage, place and route | `make formal`, `make coverage` and `make pnr` do not exist yet. |
| Mutants outside CI | rp_admit and rp_pfcwd are not in `dv/mutants/ci_units.txt`. In rp_admit, M010 and M019 survive because their lines are reached only by walker and copy releases, and M026 and M030 change values that are masked further on but have no equivalence proof (the partition-level proof could not see the masking). In rp_pfcwd, M029 survives. rp_mcast has no row. |
| Testbench under Verilator | `make tb-verilator` builds the top testbench, but back-to-back APB accesses fail there because of an ordering race in the APB driver (`dv/tb/rp_tb_apb.sv`), so register-writing tests run only in the simulator of `make test`. |
| Reference model | Admission is checked within bounds, and multicast, the copy pool and drop mode are not modelled. With reset mark levels nothing is marked, so ECN marking is checked only for stability. |
| Register block size | rp_csr is 130,000 cells, mostly the four 32-bit counters of each queue held in flops. |
| Calendar spacing | A port is not evaluated for 4 cycles after its pick, so a calendar slot of that port that comes up in this window is skipped. Slots of one port should be at least 4 apart. |
