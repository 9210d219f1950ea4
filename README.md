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
| Objects marked per 1,000 cycles per instance, middle 80% of the 4 MiB benchmark heap, lowest instance | at least 60 | 70.5 | `make perf` (perf_bench4m) |
| Termination latency after the last work item retires, 4 MiB benchmark heap | at most 200 cycles | 50 cycles | `make perf` (perf_bench4m) |
| Termination latency, last object opens a new region, 400-cycle write responses | at most 200 cycles | 22 cycles | `make perf` (perf_last_new_region) |
| Standard cells of one instance, slow corner | below 100,000 | 91,999 (22,141 registers) | `make synth` |
| Clock, slow corner, synthesis estimate with wires | 1,739 ps (575 MHz) | met with 81 ps to spare | `make synth` |
| Setup and hold worst slack after routing, slow and fast corners | not negative | setup +164.7 ps, hold +6.2 ps (worst of both corners) | `make pnr` |
| Router DRC violations, nets without routing | none | 0 and 0 | `make pnr` |
| Routed netlist against the synthesis netlist | equal | proved, register by register | `make eq` (eq-routed) |
| RTL against the synthesis netlist | equal | no proof (see known issues) | `make eq` (eq-rtl) |
| SRAM macros | at most 16 KiB | 16 KiB | `make synth` (macro list in `doc/microarchitecture.rst`) |
| Line and branch coverage of the RTL | 90% | 98.6% of lines, 99.6% of branches; 54 of 56 cover points hit | `make coverage` |

The 64 MiB benchmark heap, which has no target, marks bit for bit at 18.1
objects per 1,000 cycles per instance with a termination latency of 42
cycles (`make perf`, perf_bench64m). The cell count of each unit against its
budget is in `doc/microarchitecture.rst`, section 6 (`make synth-units`).

`make check` runs 2 lint checks, 1 elaboration check, 154 simulation runs
(unit tests on fixed seeds, four-instance cases with random latency and
backpressure, mutation during the mark, read and write faults at every client,
aborts in every job phase, resets, and the model's self-tests), 28 proofs, 30
mutants, the Verilator runs, and every unit and top-level run again under
Verilator for line, branch and cover-point coverage. A run that fails under
Verilator fails the check like any other, unless the known-issues list names
it. The synthesis netlist passes the small four-instance case and leaves reset
from X with every control output known (`make gate`). The protocol models (`make model`) run outside CI.

## Known issues

Release 1.0 is not tagged, because of the first two issues below: the RTL is
not yet proved equal to its netlist, and an abort can complete later than the
specification's bound.

| Issue | Reason |
|---|---|
| The RTL is not proved equal to the synthesis netlist | Synthesis removes 758 register bits (constant, unread, loading only a constant, or twins), so `eq-rtl` cannot pair registers one to one, and the mode that relates them from reset gave no answer within 3,000 s. The other modes report a power-up difference at `m_axi_awaddr_o[4:0]` before the first write. The routed netlist is proved equal to the synthesis netlist, and the synthesis netlist passes the gate-level test and the reset check. |
| An abort record can be late when the next instance is busy | An aborting instance waits for its egress credits before its record. While the next instance is still marking, its ingress buffer frees slots only as fast as its mark-bit unit takes REFs, so the record has been written up to 361 cycles after the last response, against 256 in the interface specification (section 8.4). `vl_top_wfault_live_mark_random_regions_64` seed 1 fails under Verilator in the coverage stage for this reason (347 cycles) and is listed in `dv/lists/known_issues.txt`; seed 3, outside the list, gave 361. A slot of each ingress buffer kept for control messages would fix it and changes the link protocol. |
| Three units over their own budgets | The mark-bit unit (24,328 against 23,000), the memory unit (15,289 against 14,000) and the live-byte unit (6,916 against 5,000), from `make synth-units`. The instance is within its target. |
| The scanner has two slot lines it cannot use | It keeps 10 slot lines for 8 slot read ids, and an id is held until its line leaves storage. A split of 6 header, 2 list and 8 slot lines would use the whole line RAM. |
| `formal_markbit_no_lost_mark` with free requests is bounded at 24 cycles | A dirty eviction is reached at that depth, a dirty flush (cycle 29) and a refill after eviction (cycle 38) only in `formal_markbit_no_lost_mark_deep`, which fixes the request order and keeps memory always ready. |
| `formal_scanner_scanner` is bounded at 18 cycles | The first dispatch is reached at cycle 17. Slot extraction after it is checked by the scanner's unit testbench only. |
| Other bounded proofs | The depths are stated in each `.sby` and in `doc/verification.rst`, section 10. |
| Mutant 30 (live-byte `held_q` reset value) is proved harmless by a property proof, not by eqy | eqy gave no answer, because a response for an entry with no read outstanding, which the unit's ports never carry, exposes the value. `dv/mutants/eqy/m30.sby` proves that the value is never read before it is written (`make mutant-proofs`). Mutants 5 and 32 are waived with reasons in `dv/mutants/waivers.txt`, and mutant 29 is proved equivalent. |
| 2 of 56 cover points are not hit | `c_abort_flush` cannot be reached, because the job unit takes an abort cause only in the run state and ignores a CTRL abort in the flush (`top_abort_flush_repeat_64` writes one). `c_status_range_fault` is never expected and is kept as a check. |
| The memory unit's proof models only two-line clients | The response proof and the unit testbench give every client space for two lines, so the one-line clients (stack, scanner, mark-bit unit) meet the delivery rules only in the top-level runs, where each asserts its own side. |
| Only the last job block of a case can carry a mutator | The generator plans every block on the heap image before the first one. |
| Not run | Simulation of the routed netlist, timing-annotated simulation, and DRC and LVS outside the router. |
