# Shannonbridge-GC

Shannonbridge-GC is a near-memory heap-marking engine for a CXL-class
pooled-memory device. Four identical instances sit on the device's memory
fabric, joined by a credited ring, and trace managed heaps of up to 1 TiB
together. Each instance has two job slots, so two hosts can mark their own
heaps at the same time. A job leaves the mark bitmap and per-region live-byte
counts in memory and writes one completion record per instance. A job may
also discover weak and soft references: each instance then lists the
reference objects it scans whose referents the host is to process, instead of
tracing those referents. This
repository holds the SystemVerilog RTL of one instance, its proofs, models and
testbenches.

## Block diagram

```
                 AXI4-Lite                                    ring in   ring out
                    |                                            |         ^
               +----v-----+     +-----------+               +----v---------+----+
  irq[1:0] <---| sbg_job  |---->|sbg_ingest |               |     sbg_ring      |
               +----+-----+     +-----+-----+               +--+------^------+--+
                    | contexts        | roots, SATB            |REF   |REF   |ctl
                    v                 v                        |      |      v
               +---------+      +-----------+   local     +----v----+ |  +--------+
               | sbg_mem |      | sbg_filter|------------>|  sbg_   | |  |sbg_term|
               | AXI4    |      +-----^-----+   remote ---|-markbit-|-+  +--------+
               | master  |            | slots             +----+----+
               +----^----+      +-----+------+   pop      +----v----+
                    |           | sbg_scanner|<-----------|sbg_stack|<-- spill/fill
       all units' --+           +-----+------+ continue-->+---------+
       reads and writes               | size
                                +-----v--------+          +-------------+
                                | sbg_livebytes|          | sbg_reflist |<-- list
                                +--------------+          +-------------+    entries
                                                           list and header   from
                                                           writes            sbg_filter
```

## Features

- Two job slots per instance, one per host, each with its own register page,
  interrupt, job, completion and SATB rings, termination and abort. A
  management page holds a memory window per slot, and every range of a slot's
  job must lie in its window, so one host's job never touches the other's
  memory. A fault or abort of one slot leaves the other job's results exact.
- While both slots mark, the bitmap cache, descriptor cache, live-byte entries
  and mark stack are split between them, and a lone job uses all of each.
- AXI4 master with 48-bit addresses, 256-bit data, 32 read tags returned out
  of order, 8 writes outstanding with one kept for completion records, a range
  guard per slot and class, and a poison bit. Read data waits in a buffer
  until its client has room, so one client never holds up another.
- 64-bit and compressed 32-bit references, one mark bit per 16-byte granule,
  live-byte counts per 1 MiB region.
- Write-back bitmap cache of 128 lines with 8 MSHRs, a 512-entry mark stack
  shared by two stacks that spill to memory, a 64-entry descriptor cache, 16
  live-byte entries.
- An object scanner that works on line reads, with read kinds ranked so that
  it cannot deadlock on itself.
- Weak and soft reference discovery, asked for by a descriptor bit. A type
  descriptor names an instance's reference type and referent granule. The
  referent of a weak reference, and of a soft reference whose timestamp is
  below the slot's soft clock, is not traced while its list has room, and
  the reference object's host-virtual address is written to the instance's
  soft or weak list in device memory instead. A header block gives each list's
  entries and overflows. A full list traces its further referents as ordinary
  slots and counts them. A job that does not discover marks as before.
- Credited 72-bit ring between four instances with a channel per slot on every
  link and token-based termination per slot. Channels keep their order, one
  credit of each channel is kept for ABORT, an ABORT takes effect as it enters
  the receiver's buffer, and a link that goes down aborts the jobs of both
  slots.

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
`verilate` (the two-slot rows of the Verilator list, whose unit and small
one-slot rows the coverage stage already runs with the same binary and seed)
and `coverage` (every unit row but the scanner's, and every one-slot top-level row, of `dv/lists/test.list`
and `dv/lists/regress.list`, and the rows of `dv/lists/coverage.list`, under
Verilator, with line, branch and cover-point figures), and ends with a count
of passed and failed checks. The coverage check fails below 90% of lines or
branches and on any missed cover point that `dv/lists/known_issues.txt` does
not name.

In the simulator, `make check` runs the rows of `dv/lists/test.list`: every
unit test, the first seed of every one-slot top-level case, and a few rows of
each two-slot group, among them every two-slot row that the design review
names. The two-slot corner cases (spill, long arrays, cycles, SATB close and
wrap) have no row there, and three of them run under Verilator in
`dv/lists/coverage.list`. The full regression is:

```
make regress
```

It runs all of `make check` and, in the same pool, the rows of
`dv/lists/regress.list`: the later seeds of the one-slot cases and the other
two-slot rows and seeds. A row moves between the two lists without other
changes, and each list's comments say which rows it holds.

Other targets are `make model` (protocol models), `make perf` (throughput and
termination latency, in the simulator except the 64 MiB heap, which runs under
Verilator with the design's C++ at -O2), `make synth` and `make synth-units` (synthesis and
timing), `make pnr` (layout of the whole instance at both corners), `make eq`
(the RTL against the synthesis netlist, and that against the routed netlist),
`make gate` (synthesis netlist in the
simulator) and `make mutant-proofs`. The commands of the team's simulation,
synthesis, layout and equivalence tools are kept in `tools/`, whose README
gives their versions.

## Measured results

The figures below were measured on the design as it stands, with reference
discovery, the repairs of the kept ABORT tags, the SATB drain, the read lanes
and the aborted record's drain, the reset taken at clock edges, and the port enable of the AXI4 and register ports. Each names the make target that measured it. Synthesis inserts the
library's clock gates (see `tools/`), and the cell counts include them.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Objects marked per 1,000 cycles per instance, middle 80% of the 4 MiB benchmark heap, lowest instance, lone job in slot 0 | at least 60 | 64.8 | `make perf` (perf_bench4m) |
| The same, lone job in slot 1 | at least 60 | 64.7 | `make perf` (perf_slot1_bench4m) |
| The same in slot 0, while slot 1 holds a job that never reaches its go | at least 60 | 64.8 | `make perf` (perf_bench4m_go_never) |
| The same in slot 0, while slot 1's record waits on a full completion ring | at least 60 | 64.8 | `make perf` (perf_bench4m_held_record) |
| A discovering job on the benchmark heap with one object in eight a weak or soft reference, lowest instance | no target | 66.2 (termination 50 cycles) | `make perf` (perf_disc_bench4m) |
| Two jobs at once on two benchmark heaps, lowest instance of each | no target | 14.4 and 14.3 (sum 28.7) | `make perf` (perf_two_bench4m) |
| The 64 MiB benchmark heap, lone job in slot 0 | no target | 16.7 (18,432,714 cycles, termination 38 cycles, 35 minutes of run time on a loaded machine) | `make perf` (perf_bench64m, under Verilator, in the same `make perf` run as the rows above) |
| Termination latency after the last work item retires, lone job | at most 200 cycles | 50 cycles (slot 0), 38 cycles (slot 1) | `make perf` (perf_bench4m, perf_slot1_bench4m) |
| Termination latency of one slot's job while the other slot runs a benchmark job | at most 200 cycles | 49 cycles (slot 0), 33 cycles (slot 1) | `make perf` (perf_term_slot0, perf_term_slot1) |
| Termination latency, last object opens a new region, 400-cycle write responses | at most 200 cycles | 22 cycles | `make perf` (perf_last_new_region) |
| Abort latency of one slot with the other busy, abort during spill writes | no target | 14 cycles (slot 0), 18 cycles (slot 1) | `make perf` (perf_abort_slot0, perf_abort_slot1) |
| Abort record after the later of the last response and the completion ring having room, every abort, fault and reset case of either slot | at most 256 cycles | 77 cycles at most (77 in slot 0, in `top_disc_wfault_header`, and 35 in slot 1) over the 112 aborted jobs of the test list | `make check` (`MEASURE abort_latency` of each run of `make test`) |
| Standard cells of one instance, slow corner | below 100,000 | 93,651 (26,431 registers, 1,642 clock gates) | `make synth` |
| Clock, slow corner, synthesis estimate with wires | 1,739 ps (575 MHz) | met with 72 ps to spare | `make synth` |
| SRAM macros | at most 16 KiB | 16 KiB | `make synth` (macro list in `doc/microarchitecture.rst`) |
| Setup and hold worst slack after routing, slow (WC) and fast (BC) corners | not negative | setup +75.2 ps (WC), +665.6 ps (BC); hold +20.9 ps (WC), +13.7 ps (BC) | `make pnr` |
| Clock gate enables after routing, both corners | every gate timed, not negative | 1,642 of 1,642 timed, setup +106.2 ps, hold +34.1 ps, no register without a clock | `make pnr` |
| Reset paths after routing, both corners: outputs that change only at an edge (ring links, interrupts, activity outputs, 85 ports), and the ten valids and readies of the AXI4 and register ports | no path through a clear pin to an edge port, every reset path met, `rst_ni` reaching the ten handshake ports only through the port enable | no path through a clear pin to an edge port at either corner; the reset to the 13 flops that drive them met (setup +422.6 ps, hold +71.1 ps); recovery and removal at 6,245 clear pins met (recovery +1,066.8 ps, removal +40.4 ps); `rst_ni` reaches exactly the ten handshake ports, through the port enable, met with +229.8 ps; no path from the internal reset through a clear pin to them with the port enable low | `make pnr` (`check_layout.py`, report `6_reset.txt`) |
| Router DRC violations, nets without routing | none | 0 and 0 | `make pnr` |
| Standard cells after routing, with hold and clock buffers, taps and ties | no target | 134,545 at 57.7% utilization (without fill cells and macros) | `make pnr` |
| Equivalence of each unit's RTL with the synthesis netlist, and of the routed netlist with it | every job proved | 14 of 14 jobs proved (the eleven units, the reset synchronizer and the top-level glue against the synthesis netlist, the glue in mode replace because it holds the interrupt and activity flops, and the routed netlist against it) | `make eq` |
| Synthesis netlist: one four-instance case, and reset from X with every control output known and the port valids and readies low at every edge in reset | passes | passes | `make gate` |
| Line and branch coverage of the RTL, cover points | 90%, every cover point | 97.6% of 1,024 lines, 99.0% of 1,612 branches, 73 of 73 cover points | `make coverage` (in `make check`) |
| Full regression | passes | every row passes but the two Verilator rows that the known-issues list names: `.ci/run` (the rows of `make check`) 638 checks passed and 0 failed, and the 131 rows of `dv/lists/regress.list`, run afterwards in the same clone by the same runner, passed | `make regress` (as two runs: `.ci/run`, then the runner on `dv/lists/regress.list`) |

Two jobs at once mark about a quarter as fast as one job alone on the
benchmark heap, because each job's share of the bitmap cache is then half of
the cache while its share of the bitmap fills the whole cache, so most mark
requests miss, as on the 64 MiB heap of the first release. The requirements
set no target for this case. The cell count of each unit against its budget is
in `doc/microarchitecture.rst`, section 6 (`make synth-units`).

`make check` runs 2 lint checks, 1 elaboration check, 219 runs of the test list (the model's self-tests, unit tests on fixed seeds, and four-instance cases with random latency and backpressure: the release-1.0 cases in slot 0 on their first seed, the reference discovery cases on their first seed, and of the two-slot cases two jobs at once, a lone job in slot 1, faults and aborts in one slot while the other runs, a new job right after an abort, windows, a go that never comes, a reset, cross-slot write-backs and the late faults of the design review, and the cases of the faults found in the built instance), 52 proofs, 33 mutants, the Verilator runs, and the unit and one-slot top-level runs again under Verilator for line, branch and cover-point coverage. A discovering run is checked after it ends by `dv/model/sbg_disc_check.py`, which reads the bitmap, live-byte table and discovery area that the testbench dumped. `make regress` adds 131 simulation runs. Every check runs in one pool of `dv/run_tests.py`, longest first by the time it took last (kept in `build/row_times.txt`), so the long proofs and the Verilator builds start at once and the short rows fill the gaps. A run with no recorded time is placed by its time limit. The simulator keeps each top's compiled design between runs and uses one thread a run, except for the mutants, each of which is compiled once. A run that fails under Verilator fails the check
like any other, unless the known-issues list names it. The testbench runs two
hosts, one per slot, with their own heaps, rings, SATB logs and mutators in
disjoint memory, and checks every access of a slot against its window and its
job's ranges, every ring channel at the ports (credits of each message kind,
order, one ABORT per tag) and the abort bound of every aborted job. The
protocol models (`make model`) run outside CI.

## Known issues

Reference discovery is built with every feature of its change, and the faults
of the built instance listed in the design review (section 12) are repaired.
The requirements' targets for area, clock, throughput and termination were met
in the runs above. The design is not named a release, because two rows of
the check fail for the reasons listed below (a wrong test case and a
precondition that Verilator does not reach), and the time of the check on two
cores is above the 100 minutes aimed at. No data corruption, hang, isolation
breach or missed bound is known.

| Issue | Reason |
|---|---|
| The 64 MiB heap takes most of an hour | `perf_bench64m` runs under Verilator, because the simulator restarted it after internal faults. Verilator inlines every host task at every call, so each host's initial block is one function of about 164,000 lines. The performance build therefore compiles each file on its own, the design at -O2 and the host at -O0 (`doc/verification.rst`, section 7), and took about 5 minutes beside other runs in the last `make perf`. The run then took 35 minutes (2,113 s). The job is limited by the 8 MSHRs, busy 7.8 on average with 3.0 bitmap misses per object, as expected of a heap far larger than the bitmap cache. |
| CI time | `.ci/run` on a fresh clone of this revision took 36 minutes on eight cores (`make check` 36 min 8 s) and passed 638 checks, with the two listed Verilator rows counted as known issues. Its rows took about 258 minutes in all (the sum of their run times, without the Verilator builds), so two cores would take over two hours, above the 100 minutes aimed at. An earlier `.ci/run` of this revision's RTL failed `vl_unit_common`: under Verilator the clocking event of the synchronizer cases fired at time 0, where the port enable still held its random start value, and the check compared it. The check now starts after time 0. |
| A CTRL abort with list writes in flight run only in the simulator | `top_disc_abort_busy_ctrl` waits for the next instance's ingress buffer to fill with REFs before its abort, and no discovery heap of the testbench is built to fill it. Since the memory model draws its readies at random in reset, the simulator's run of seed 1 reaches the fill and passes, but the same row under Verilator (`vl_top_disc_abort_busy_ctrl`) does not and fails, so the case still depends on its draws. Both stay in the check and are named in `dv/lists/known_issues.txt`. An abort by a write fault with list beats in flight (`top_disc_wfault_mark`) and a CTRL abort in the flush (`top_disc_abort_flush`) pass. |
| Cover points reached by construction in one place each | `sbg_cover_inst.c_tag_pool_full` is hit only by the memory unit's own testbench (`unit_mem_tags`), and no top-level case is shown to fill the tag pool. `sbg_cover_slots.c_clear_meets_victim` counts a victim choice while the other slot's abort clear is pending (`cov_two_clear_victim`). The flush half of that point cannot be met, because a victim choice and a flush clear both use stage 2 of the mark-bit pipeline (`doc/verification.rst`). |
| List entries share the filter's output queue | A list entry that waits for its list's beat to be taken by the memory unit holds the references behind it in the filter, the other slot's included, for as long as one write waits. A list takes no entry from the cycle a beat's fourth entry is accepted until that beat is handed to the memory unit. Both cost throughput only. |
| The list check accepts some outcomes the design cannot produce | The check after a discovering run takes the lists as a set, so it accepts, for example, a chained holder listed while its parent overflowed in a list that was empty. The lists of an instance that fails after DONE are not checked, and the case must then have one outcome for the other instances. The overflow counts' saturation at 0xFFFFFFFF is reached by no run. |
| A slot's flush and next fetch can wait for the other slot's writes | The record write has its own kept write, so the abort bound holds, but the writes of a DONE flush share the other seven writes, and the mark-bit unit's stage 2 and write-back buffer, with the other slot. A flush, and the record behind it, can therefore wait for the other slot's write responses, as can a slot's next descriptor fetch after an abort, while the aborted job's MSHRs retire. The interface specification (section 10) states this. No run measured how long. |
| A faulted bitmap fill joined by a later request is tested in the unit only | `unit_markbit_slots` joins a request to a faulted fill. `top_rfault_bitmap_packed_lines` and `top_rpoison_bitmap_packed_lines` fault the first or second bitmap fill while mark requests merge on packed lines, but no run of them was shown to reach the join. |
| A failed descriptor's record waits for the whole abort drain | The record of a failed descriptor or window check waits until its ABORT has left, through the same drained level as an abort, which also waits for a quiet egress link. Only the ABORT's departure is needed, so under ring traffic the completion can come later than it must. Not measured. |
| The work idle bound after a record is the testbench's | Every top-level run checks that `obs_work_idle_o` is high within 8 cycles of each completion interrupt. The interface specification gives no number. |
| A join to a faulted fill not reached under Verilator | `unit_markbit_slots` joins a request to a faulted bitmap fill in the simulator, but under Verilator seed 2 no request arrives in time to join, so the case fails its own precondition. `vl_unit_markbit_slots` is named in `dv/lists/known_issues.txt`. |
| Read faults reported two cycles after the first beat | The scanner adds its fault address in two stages, so the memory unit reports every read fault one cycle later than before and takes the scanner's address in that cycle. |
| Ready signals that follow a request's slot | The memory unit's request readys, the filter's input readys and the scanner's pop ready are raised for an item of an aborting slot, so each ready follows the slot field of the request within the cycle (a select between flops, not a path through a second unit). The scanner's pop ready also follows the entry's kind and slot through the object bound. |
| A read refused by the range guard is freed without a response | Its MSHR or scanner read id then waits until the job's abort, which the range fault causes. No client sends such a read, and no test has shown a leak. The read unit's response check then keeps that key's open count one high, which can hide a later stray response on it. |
| Read id reuse across slots tested by proof only | The memory unit's testbench never gives an aborted read's id to the other slot while the read is outstanding. `formal_mem_responses` and `top_two_s0_late_rfault_live_tag_pool` cover the case. |
| Mark-bit misses take one more cycle | The slot's bitmap base is selected into a register of its own ahead of the address adders. |
| Proof depths | `formal_job_job_requests` is bounded at 20 cycles and `formal_ring_ring_order` at 33, so that CI finishes them within their 3,000 s limit beside the simulations. The job proof stops before a job's load (about cycle 38), so the storing of a job's ranges at load is checked in simulation only. `formal_markbit_two_slots` is bounded at 22 cycles and does not reach a dirty eviction of the watched line. `formal_markbit_no_lost_mark` with free requests is bounded at 26 cycles. The scanner's proof with free inputs ends at the first dispatch and checks a referent's tag only there, and its deep model, which checks the tags and holders past dispatch, runs one object in slot 0. The list writer's proofs are bounded at 12 (`once`), 14 (`area`) and 24 (`header`) cycles with fixed bases and lists under 16 blocks, and do not reach a second beat of one list. The filter's list proof holds both contexts constant. The scanner's object bound and the live-byte unit's later split are checked by assertions in simulation only. `formal_ring_reset` runs two ports with free resets and no REF or ABORT traffic to 30 cycles. The termination proofs check the kept tags on one non-leader slot with free inputs to 32 cycles, and the job proof's property that STATUS bit 1 is clear after a record sees only rejected jobs within its 20 cycles, so an aborted job's record is checked in `unit_job` only. Other depths are in `doc/verification.rst`, section 10. |
| Protocol models cut down | The ring model carries one REF per job and one job per slot, resets only instance 1 while both jobs run, and has no liveness pass. The mark-bit model has one set of two ways and leaves out clears, stack backpressure, loads, resets, read errors and an abort of slot 1 (`doc/verification.rst`, section 11). Alone on two threads the ring model took 141 s and the mark-bit model 169 s. On a fully loaded machine the mark-bit model reached 830,000 of its 977,197 states in the 300 s limit of `make model`, and the ring model did not finish compiling. `make model` was not run for reference discovery, which changes neither protocol. The tag model runs one slot at three instances with a two-bit tag, a token of one round and no REFs, links going down or resets, and took 85 s alone on two threads. It assumes, as the interface specification (section 7.3) does, that a message of a job has left the ring before the job two later is loaded, which holds by the time a record write and a descriptor fetch take, not by construction. `make model` was not run as a whole on this revision. |
| The last 4 KiB below 2^48 lies in no window | The window limit holds address bits 47:12. |
| Ring messages with high body bits set | A ring ingress buffer keeps body bits 35:0 of a message. A REF that breaks the message format with any of body bits 54:36 set is forwarded with them cleared, and a TOKEN body is forwarded sign-extended from bit 35, instead of either being refused. Every instance sends these bits as the format requires. |
| REF and token counts checked at 7 bits in simulation only | The termination proofs run with a work width of 6, so their REF and token counts are 6 bits wide. The 7-bit counts of the design, bound by at most 44 REFs in flight per slot, are checked only by simulation. |
| Mutants | Mutant 30 (live-byte `held_q` reset value) is proved harmless by a property proof, not by eqy: `dv/mutants/eqy/m30.sby` proves that the value is never read before it is written (`make mutant-proofs`). Mutants 5 and 32 are waived with reasons in `dv/mutants/waivers.txt`, and mutant 29 is proved equivalent. Mutant 54, which raises the mark-bit unit's room with no read open, is caught only by the unit's throughput check. Mutants 55 to 58, drawn for the list writer and the filter, are killed by `unit_reflist` and `unit_filter`. Mutant 50's line went with the ring's separate link reset, so the table holds 33 rows. |
| Units over their budgets and long files | The job unit (16,392 cells) is over its two-slot budget of 13,870, by its second page and context, while every unit stayed inside its share of the discovery change (`doc/microarchitecture.rst`, section 6). `rtl/sbg_scanner_store.sv` holds about 1,050 lines, past the 600 lines at which a module is split. |
| Cells of the layout outside the dont-use list | The layout flow applies its dont-use list from global placement on, after the floorplan's timing repair, so the routed netlist holds xp33 and xp67 cells that synthesis never uses. The clock tree's skew also brings about 30,000 timing repair buffers, most of them for hold. Neither affects a target. |
| Simulator restarts under load | On a machine loaded several times over, the simulator restarts some runs after an internal fault (`tools/README.rst`), and a two-slot row can then reach its time limit. |
| Only the last job block of a case can carry a mutator | The generator plans every block on the heap image before the first one. |
| Fabric levels sampled while the instance runs into reset | For two edges after `rst_ni` falls the core still samples the levels of the memory fabric and the register interconnect. The valids and readies of both ports are low then, so no transfer takes place, but a unit can count a handshake that the port did not make, and the internal reset, asserted just after the second edge, clears it. After a low of `rst_ni` shorter than a cycle, a far side that has left reset can already hold a valid high at those edges, for a transfer that then waits for the release. A level sampled at the first or second edge reaches the ring link flops only through at least one other flop, so it can decide at most the last message that the instance sends, at the second edge. Whether one can is not measured. |
| A low late in a release gives one cycle out of reset | A new fall of `rst_ni` between the third and fourth edges after a rise cannot stop the release of the internal reset, which is then released for one cycle and asserted again, while the AXI4 and register ports stay disabled (interface specification, section 3). In that cycle the ring link flops load their first levels, and the next instance samples `ring_out_up_o` high at one edge between the two resets. `top_reset_late_low_1` and `_2` place the new fall there in mid-job and check that both links go down and come back and that every job ends as in the other reset tests. In those runs the neighbours were already aborting for the first link-down, so a one-edge link-up against a job still marking, and a one-edge `ring_in_link_up_o` at the previous instance, are not exercised. |
| Not run | Simulation of the routed netlist, timing-annotated simulation, and DRC and LVS outside the router. |
