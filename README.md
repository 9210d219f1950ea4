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
  Links keep their order, one credit of each link is kept for ABORT, an ABORT
  takes effect as it enters the receiver's buffer, and a link that goes down
  during a job aborts it.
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
(the RTL against the synthesis netlist, and that against the routed netlist),
`make gate` (synthesis netlist in the
simulator) and `make mutant-proofs`. The commands of the team's simulation,
synthesis, layout and equivalence tools are kept in `tools/`, whose README
gives their versions.

## Measured results

The figures below were measured on the design as it stands. Each names the
make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Objects marked per 1,000 cycles per instance, middle 80% of the 4 MiB benchmark heap, lowest instance | at least 60 | 70.2 | `make perf` (perf_bench4m) |
| Termination latency after the last work item retires, 4 MiB benchmark heap | at most 200 cycles | 48 cycles | `make perf` (perf_bench4m) |
| Termination latency, last object opens a new region, 400-cycle write responses | at most 200 cycles | 22 cycles | `make perf` (perf_last_new_region) |
| Abort record after the later of the last response and the completion ring having room, every abort, fault and reset case | at most 256 cycles | 63 cycles at most | `make test` (`MEASURE abort_latency` of each run) |
| Standard cells of one instance, slow corner | below 100,000 | 96,177 (22,163 registers) | `make synth` |
| Clock, slow corner, synthesis estimate with wires | 1,739 ps (575 MHz) | met with 38 ps to spare | `make synth` |
| Setup and hold worst slack after routing, slow and fast corners | not negative | setup +85.3 ps, hold +4.4 ps (worst of both corners) | `make pnr` |
| Router DRC violations, nets without routing | none | 0 and 0 | `make pnr` |
| RTL against the synthesis netlist | equal | proved, each of the ten units and the reset synchronizer from reset, and the top-level glue register by register | `make eq` (eq-rtl) |
| Routed netlist against the synthesis netlist | equal | proved, register by register | `make eq` (eq-routed) |
| SRAM macros | at most 16 KiB | 16 KiB | `make synth` (macro list in `doc/microarchitecture.rst`) |
| Line and branch coverage of the RTL | 90% | 98.0% of lines, 99.6% of branches; 55 of 55 cover points hit | `make coverage` |

The 64 MiB benchmark heap, which has no target, marks bit for bit at
18.1 objects per 1,000 cycles per instance with a termination latency of 54
cycles (`make perf`, perf_bench64m). Its limit is the bitmap cache: each
instance's share of the bitmap is 16 times the cache, about 3.1 of its 3.3
test-and-sets per object miss, and all 8 MSHRs are busy in 79% of the cycles
(`doc/microarchitecture.rst`, section 7). The cell count of each unit against its
budget is in `doc/microarchitecture.rst`, section 6 (`make synth-units`).

`make check` runs 2 lint checks, 1 elaboration check, 169 simulation runs
(unit tests on fixed seeds, four-instance cases with random latency and
backpressure, mutation during the mark, read and write faults at every client,
aborts in every job phase and against a busy next instance, resets of one
instance, and the model's self-tests), 31 proofs, 30 mutants, 30 Verilator
runs, and every unit and top-level run again under Verilator for line, branch
and cover-point coverage (171 runs and 2 coverage figures), 436 checks in all.
A run that fails under Verilator fails the check like any other, unless the
known-issues list names it, and none is listed. The testbench checks every
ring link at the ports (credits of each message kind, order, one ABORT per
tag) and times the abort bound in every run with an aborted job. The synthesis
netlist passes the small four-instance case and leaves reset from X with every
control output known (`make gate`). The protocol models (`make model`) run
outside CI.

## Known issues

This is release 1.0. It has every feature of the requirements and meets
every target of the requirements, and no data corruption, hang or missed bound
is known. The issues below remain.

| Issue | Reason |
|---|---|
| Four units over their own budgets | The mark-bit unit (24,426 against 23,000), the memory unit (15,550 against 14,000), the live-byte unit (6,904 against 5,000) and the ingest unit (6,010 against 6,000), from `make synth-units`. The budgets are the plan's, and the instance is within its target. The memory unit keeps the address of each read tag in flops, because every macro of the 16 KiB allowed is in use. |
| `formal_markbit_no_lost_mark` with free requests is bounded at 24 cycles | A dirty eviction is reached at that depth. Under free requests a dirty flush is reached at cycle 29 (`formal_markbit_reach_flush_free`) and a refill after eviction at cycle 38, past the bound, and `formal_markbit_no_lost_mark_deep` proves both with the requests in a fixed order and memory always ready. Deeper bounds, k-induction at depths 6 and 12 and a property-directed proof did not decide the property within 20 minutes, because an induction needs invariants that tie the tags, MSHRs, pool, fill buffer, pipeline and write-back buffer to the watched bit. |
| The scanner's proof reaches slot extraction only on a constrained model | `formal_scanner_scanner` leaves every input free and is bounded at 18 cycles, which ends at the first dispatch. `formal_scanner_scanner_deep` checks the id, line and work count properties to 33 cycles with one object entry, every ready high, the fastest memory, fixed descriptor contents and a free descriptor cache hit, past the first slot of a header line (cycle 21) and of a slot line (cycle 31). Induction did not converge in two attempts (16 minutes, 18 of 67 properties proved). |
| Other bounded proofs | The depths are stated in each `.sby` and in `doc/verification.rst`, section 10. |
| The unit proofs of `eq-rtl` relate registers through outputs | Each unit is proved from reset in the mode that relates registers through their outputs, in which every power-up state of the netlist must act as some power-up state of the RTL, and x in the RTL is taken as don't-care. The whole instance in one proof gave no answer within 3,000 s on an earlier build. The top-level glue and `eq-routed` are proved register by register. |
| Hold slack after routing is small | The fast corner has +4.4 ps of hold slack (`make pnr`), with a hold repair after clock tree synthesis in `syn/layout/cts_hold.tcl`. |
| Mutant 30 (live-byte `held_q` reset value) is proved harmless by a property proof, not by eqy | eqy gave no answer, because a response for an entry with no read outstanding, which the unit's ports never carry, exposes the value. `dv/mutants/eqy/m30.sby` proves that the value is never read before it is written (`make mutant-proofs`). Mutants 5 and 32 are waived with reasons in `dv/mutants/waivers.txt`, and mutant 29 is proved equivalent. |
| The ring protocol model carries one REF per job | With two REFs the model reached 2.3 million states and its liveness pass did not end within five minutes, so it was cut to one REF, one work item and a one-entry REF queue (`doc/verification.rst`). |
| Only the last job block of a case can carry a mutator | The generator plans every block on the heap image before the first one. |
| Not run | Simulation of the routed netlist, timing-annotated simulation, and DRC and LVS outside the router. |
