# Shannonbridge-GC

Shannonbridge-GC is a near-memory heap-marking engine for a CXL-class
pooled-memory device. Four identical instances sit on the device's memory
fabric, joined by a credited ring, and trace a managed heap of up to 1 TiB
together. They leave the mark bitmap and per-region live-byte counts in memory
and write one completion record each. This repository holds the SystemVerilog
RTL of one instance, its proofs, models and testbenches.

## Block diagram

```
                 AXI4-Lite                                    ring in   ring out
                    |                                            |         ^
               +----v-----+     +-----------+               +----v---------+----+
  irq <--------| sbg_job  |---->|sbg_ingest |               |     sbg_ring      |
               +----+-----+     +-----+-----+               +--+------^------+--+
                    | context         | roots, SATB            |REF   |REF   |ctl
                    v                 v                        |      |      v
               +---------+      +-----------+   local     +----v----+ |  +--------+
               | sbg_mem |      | sbg_filter|------------>|  sbg_   | |  |sbg_term|
               | AXI4    |      +-----^-----+   remote ---|-markbit-|-+  +--------+
               | master  |            | slots             +----+----+
               +----^----+      +-----+------+   pop      +----v----+
                    |           | sbg_scanner|<-----------|sbg_stack|<-- spill/fill
       all units' --+           +-----+------+ continue-->+---------+
       reads and writes               | size
                                +-----v--------+
                                | sbg_livebytes|
                                +--------------+
```

## Features

- AXI4 master with 48-bit addresses, 256-bit data, 32 read tags returned out
  of order, 8 writes outstanding, a per-class range guard and a poison bit.
  Read data waits in a buffer until its client has room, so one client never
  holds up another.
- AXI4-Lite register port with job, completion and SATB rings, abort and an
  interrupt.
- 64-bit and compressed 32-bit references, one mark bit per 16-byte granule,
  live-byte counts per 1 MiB region.
- Write-back bitmap cache of 128 lines with 8 MSHRs, a 512-entry mark stack
  that spills to memory, a 64-entry descriptor cache, 16 live-byte entries.
- An object scanner that works on line reads, with read kinds ranked so that
  it cannot deadlock on itself.
- Credited 72-bit ring between four instances with token-based termination.
- Every unit's input ready comes from a flop.

The specification is in `doc/interface.rst`, the design in
`doc/microarchitecture.rst` and its unit documents, the review of the plan in
`doc/design_review.rst`, the testbench in `doc/testbench.rst` and the test plan
in `doc/verification.rst`. The C register header is `sw/include/sbg_regs.h`.

## Running the checks

The test command is:

```
make check
```

It runs `lint`, `elab`, `test` (simulator), `formal` (proofs), `mutants`,
`verilate` (the unit testbenches and small cases under Verilator) and
`coverage` (every unit and top-level test under Verilator, with line, branch
and cover-point figures), and ends with a count of passed and failed checks.
Other targets are `make model` (protocol models), `make perf` (throughput and
termination latency), `make synth` and `make synth-units` (synthesis and
timing), `make pnr` (layout of the whole instance at both corners), `make eq`
(equivalence of the routed netlist), `make gate` (synthesis netlist in the
simulator) and `make mutant-proofs`. The commands of the team's simulation,
synthesis, layout and equivalence tools are kept in `tools/`, whose README
gives their versions.

## Measured results

The figures below were measured on the design as it stands. Each names the
make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Objects marked per 1,000 cycles per instance, middle 80% of the 4 MiB benchmark heap, lowest instance | at least 60 | 69.4 | `make perf` (perf_bench4m) |
| Termination latency after the last work item retires, 4 MiB benchmark heap | at most 200 cycles | 52 cycles | `make perf` (perf_bench4m) |
| Termination latency, last object opens a new region, 400-cycle write responses | at most 200 cycles | 30 cycles | `make perf` (perf_last_new_region) |
| Standard cells of one instance, slow corner | below 100,000 | 106,603 (missed) | `make synth` |
| Clock, slow corner, synthesis estimate with wires | 1,739 ps (575 MHz) | met with 24 ps to spare | `make synth` |
| Setup and hold worst slack after routing, slow and fast corners | not negative | setup +106.7 ps, hold +4.6 ps (worst of both corners) | `make pnr` |
| Router DRC violations, nets without routing | none | 0 and 0 | `make pnr` |
| SRAM macros | at most 16 KiB | 16 KiB | `make synth` (macro list in `doc/microarchitecture.rst`) |
| Line and branch coverage of the RTL | 90% | 98.4% of lines, 99.4% of branches; 38 of 56 cover points hit | `make coverage` |

The 64 MiB benchmark heap, which has no target, marks bit for bit at 18.1
objects per 1,000 cycles per instance with a termination latency of 74
cycles (`make perf`, perf_bench64m). The cell count of each unit against its
budget is in `doc/microarchitecture.rst`, section 6 (`make synth-units`).

`make check` runs 2 lint checks, 1 elaboration check, 119 simulation runs
(unit tests on fixed seeds, four-instance cases with random latency and
backpressure, mutation during the mark, faults, write errors, aborts and
resets, and the model's self-tests), 24 proofs, 30 mutants, the Verilator runs
and the coverage measurement. The synthesis netlist passes the small
four-instance case and leaves reset from X with every control output known
(`make gate`). The protocol models (`make model`) run outside CI.

## Known issues

| Issue | Reason |
|---|---|
| 106,603 cells against 100,000 | Five units are over their budget: the scanner (30,672 against 24,000), the mark-bit unit (27,037 against 23,000), the memory unit (16,949 against 14,000), the live-byte unit (8,835 against 5,000) and the ring port (5,443 against 3,500). Read data arrives at 256 bits a cycle, so the scanner keeps a 13-beat write queue (about 1,750 flop bits) in front of its 128-bit line RAM and the mark-bit unit holds two fill lines. The memory unit keeps the address of each of its 32 tags in flops (about 5,000 cells) for fault reports, and the ring's buffers take about 4,400 cells. Delivering beats at most every other cycle would remove most of the first two. |
| Routed-netlist equivalence gives no answer | `make eq` ran out of its 3,000 s budget (exit 2) on the routed netlist and on the synthesis netlist of an earlier version of the design, and has not been run on this one. The gate-level test and the reset check pass. |
| `formal_markbit_no_lost_mark` is bounded at 24 cycles | At that depth a dirty eviction of the watched line is reached (cycle 23, `formal_markbit_reach_evict`), but the refill of that line (cycle 31) and a dirty flush (cycle 29) are not. An unbounded run with abc pdr proved 2 of its 8 properties in the time tried. |
| `formal_scanner_scanner` is bounded at 16 cycles | The first dispatch of a header line is reached only at cycle 18, so the proof covers reads, ids and the work count up to dispatch. The scanner's unit testbench checks the rest. |
| Other bounded proofs | The depths are stated in each `.sby` and in `doc/verification.rst`. |
| Mutant 30 (live-byte `held_q` reset value) is proved harmless by a property proof, not by eqy | eqy gave no answer, because a response for an entry with no read outstanding, which the unit's ports never carry, exposes the value. `dv/mutants/eqy/m30.sby` proves that the value is never read before it is written (`make mutant-proofs`). Mutants 5 and 32 are waived with reasons in `dv/mutants/waivers.txt`, and mutant 29 is proved equivalent. |
| 18 of 56 cover points are not hit | Listed in `doc/verification.rst`, section 8.3: read faults on ranges no case injects, a CTRL abort in the fetch, check, flush and record phases, a bad SATB buffer, a full spill area, and termination rounds past three. |
| `top_wfault_live_mark_random_regions_64` seed 1 fails under Verilator | In the coverage run, instance 2 writes its completion record 1,149 cycles after its abort settled, against the specification's bound of 256. The same row passes in the simulator, whose random stream differs. The cause has not been found; the coverage stage counts the figure, not the runs, so CI does not fail on it. |
| The mark stack can stop one entry short of full | Spill and refill move entry pairs, so the deque holds 511 or 512 entries before it spills. |
| The mark stack relies on the memory unit's delivery timing | The stack raises room for one fill line at a time, which holds because the memory unit starts a line one cycle before its first beat and never starts two at once. |
| `unit_ring` with seed 22 | The case with two instances aborting at once can finish its work before the abort at cycle 100 and is then declared terminated. Seeds 1 to 3 pass. |
| Only the last job block of a case can carry a mutator | The generator plans every block on the heap image before the first one. |
| Some RTL reads can index past the end of an array in simulation | The memory unit's range table (9 ranges, 4-bit index) and write tracker (9 entries) give X in simulation and any value in the netlist for an index no client sends. |
| Not run | Simulation of the routed netlist, timing-annotated simulation, and DRC and LVS outside the router. |
