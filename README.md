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
- AXI4-Lite register port with job, completion and SATB rings, abort and an
  interrupt.
- 64-bit and compressed 32-bit references, one mark bit per 16-byte granule,
  live-byte counts per 1 MiB region.
- Write-back bitmap cache of 128 lines with 8 MSHRs, a 512-entry mark stack
  that spills to memory, a 64-entry descriptor cache, 16 live-byte entries.
- Credited 72-bit ring between four instances with token-based termination.

The specification is in `doc/interface.rst`, the design in
`doc/microarchitecture.rst`, and the review of the plan in
`doc/design_review.rst`. The C register header is `sw/include/sbg_regs.h`.

## Running the checks

The test command is:

```
make check
```

It runs `lint`, `elab`, `test` and `mutants` and ends with a count of
passed and failed checks. Other targets are `make model` (protocol models),
`make formal` (proofs), `make perf` (throughput and termination latency) and
`make synth` (synthesis and timing). The commands of the team's simulator and
synthesis tools are kept in `tools/`, whose README gives their versions.

## Measured results

The figures below were measured on the design as it stands. Each names the
make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Objects marked per 1,000 cycles per instance, middle 80% of the 4 MiB benchmark heap, lowest instance | at least 60 | 54.2 (missed) | `make perf` (perf_bench4m) |
| Termination latency after the last work item retires, 4 MiB benchmark heap | at most 200 cycles | 58 cycles | `make perf` (perf_bench4m) |
| Standard cells of one instance, slow corner | below 100,000 | 132,437 (missed) | `make synth` |
| Clock, slow corner, synthesis estimate with wires | 1,739 ps (575 MHz) | missed by 271 ps | `make synth` |
| SRAM macros | at most 16 KiB | 16 KiB | `make synth` (macro list in `doc/microarchitecture.rst`) |

The 64 MiB benchmark heap, which has no target, marks bit for bit at 18.1
objects per 1,000 cycles per instance with a termination latency of 64 cycles
(`make perf`, perf_bench64m).

`make check` runs 2 lint checks, 1 elaboration check, 71 simulation runs (unit
tests on fixed seeds, four-instance cases with random latency and
backpressure, faults, aborts and resets, and the model's self-tests) and the 30
mutants. The proofs (`make formal`) and protocol models (`make model`) run
outside it. Place and route, equivalence of the routed netlist, the gate-level
test and line and branch coverage have not been run.

## Known issues

| Issue | Reason |
|---|---|
| Throughput is 54.2 objects per 1,000 cycles against 60 | The scanner keeps 16 header lines in its two register-file macros; a version with 24 lines reached 82.8 but held an array above the 4,096-bit limit in flops, and the 24-line setting of the present scanner hangs in its own testbench. |
| 132,437 cells against 100,000 | The scanner (about 54,000 cells in a unit synthesis estimate) and the mark-bit unit (about 26,000) are the largest. The mark-bit tags went back to flops to keep the SRAM at 16 KiB. |
| Clock missed by 271 ps in the whole-instance estimate | The filter's 32-bit translation halves meet at the unit level but not with the wire estimate of the whole instance. Two attempts were made (unit area passes, a local context copy in the filter). |
| Mutant 30 (live-byte `held_q` clear value) survives `unit_livebytes` | It appears equivalent, because an entry's `held_q` is written at allocation before any read, but no proof was written. Mutants 5 and 32 are waived with reasons in `dv/mutants/waivers.txt`, and mutants 25 and 29 are proved equivalent (`make mutant-proofs`). |
| The scanner's line buffer keeps a flop extension for more than 16 lines | The scanner never configures it, so the logic is unused, and the 24-line setting hangs in the scanner testbench. |
| Stack proof `formal_stack_multiset` did not finish at depth 30 after the stack's area pass | The new spill path made it harder; the testbench's multiset scoreboard covers it. |
| Several proofs are bounded (depths stated in each `.sby`) | Unbounded runs did not converge in the time available. |
| Line and branch coverage, place and route, routed-netlist equivalence and the gate-level test | Not yet run. |
