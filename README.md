# Melun-DCLS

Melun-DCLS (`mln_dcls_top`) is the safety subsystem around four lockstep pairs
of RV64 cores. Each pair has a main core, which drives the block, and a shadow
core, which runs the same program two cycles later and feeds only the
comparator. The block caches instructions under SECDED and tag parity, compares
the two cores word for word, releases stores to memory only after both cores
agree, and reports every fault to a safety manager. A fault storm in one pair
must never corrupt, stall or starve the other three.

```
      main core p                      shadow core p
        |      ^                         |      ^
        |      |  core inputs            |      |  main core inputs,
        |      |                         |      |  two cycles later
   +----v------+-------------------------v------+--------------------+
   | pair p (x4)                                                     |
   |   lockstep comparator --> commit queue -------------------------+--> dcls_trace_o[p]
   |   instruction cache       verified store buffer, replay slot    |
   |   pair controller                                               |
   +--------+-------------------------+--------------------+---------+
            | fills, device loads     | verified stores    | events
   +--------v-------------------------v----+     +---------v--------------+
   | fill arbiter, token buckets           |     | fault collection unit  |<--> APB4
   | AXI4 master, write arbiter            |     | and registers          |---> irq_error_o
   +-------------------+-------------------+     +------------------------+---> irq_fatal_o
                       |
                       v  AXI4 to L2 (128-bit data, 40-bit address)
```

## Features

This release is the build without rollback and scrubber, which the
specification names as a shipped configuration.

| Unit | What it does |
|---|---|
| Instruction cache | 32 KiB, four ways, 128 sets of 64-byte lines per pair, ASAP7 SRAM macros behind wrappers; three-stage pipeline with one fetch per cycle on hits and a hit latency of three cycles; (72,64) SECDED on every word and even parity on every tag; any data error squashes, invalidates and refetches the line, a tag parity error invalidates the whole set; two fill slots, critical-word-first WRAP fills, next-line prefetch, no fill ever reads the device region |
| Lockstep comparator | shadow inputs driven from a two-stage delay line; fetch, data and retire channels compared word for word; the first mismatch latches and closes the core ports |
| Commit queue | the verified retire stream leaves only after an instruction's final record is compared |
| Verified store buffer | eight entries; a store reaches AW and W only after the shadow's copy matched; device loads issue only with nothing older uncompared; replay slot for the rollback build |
| Pair controller | RESET, RUN, DRAIN, FENCED; without rollback a mismatch fences, drains, clears the pair and restarts both cores from their reset vector |
| Fill arbiter | one read per cycle, weighted round-robin with an earliest-deadline override that grants every requesting pair within four fills; a token bucket per pair demotes and then fences a pair that keeps refetching |
| AXI4 master | 128-bit data, 40-bit address, IDs of pair and kind, interleaved read responses, round-robin writes |
| Fault collection and registers | four-entry record queue and sixteen saturating counters per pair, level interrupts, APB4 register map with a C header (`sw/mln_dcls_regs.h`) |

The golden register file with rollback and the background scrubber are
specified in `doc/interface.rst` but not built yet (see Known issues).

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | specification at the ports and registers |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | tests, cover points and their status |
| `doc/known_issues.rst` | failing tests, missed targets and parts not built |
| `syn/README.rst` | synthesis constraints and how synthesis is run |
| `dv/top/README.rst` | top-level testbench, programs and commit logs |
| `mutants/README.rst` | the table of deliberate test bugs |
| `tools/README.rst` | the simulator, synthesis and layout tools, their versions and the step each runs |

## Running

The test command is `make ci`, which runs lint, test, elab, formal and mutants. The
continuous integration entry `.ci/run` installs the Debian packages the tests
use (`gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`, `qemu-user`)
and then runs it.

| Target | Check |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, every waiver with its reason |
| `make test` | every unit and top-level test of `dv/tests.list` in the simulator; known issues in `dv/known_fail.list` are reported and do not fail the run |
| `make elab` | synthesis reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make coverage` | line, branch and cover-point coverage of every test in Verilator (about 8 minutes) |
| `make mutants` | deliberate one-line RTL faults of `mutants/table.tsv` against their tests |
| `make model` | Murphi protocol models of `model/` (needs the Debian package `rumur`) |
| `make synth` | full-size synthesis at the slow corner and 575 MHz |

The expected commit logs of the test programs come from QEMU's RISC-V
user-mode emulator (`qemu-riscv64`, Debian package `qemu-user`), because Spike
is not served by the package registries the project uses. The tool commands
live in `tools/`.

## Measured results

The figures below were measured on this release. Each names the make target
that produced it; the targets are the requirements' figures.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Clock | 575 MHz (1739 ps) at the slow corner | worst setup slack +18.6 ps, 116,337 cells, 70,178 um2 with macros, synthesis only | `make synth` |
| Fetch hit | one fetch per cycle, three-cycle latency | 416 hits at 3 cycles, 415 of them back to back | `make test` (`top_target_hit_latency`) |
| Single-bit data error on a hit, idle system | corrected instruction within 32 cycles | 25 to 26 cycles over six trials | `make test` (`top_target_corrected_32`) |
| Victim throughput in the pair 0 error storm | at least 90% of quiet | 99.4% to 100% | `make test` (`top_target_storm`) |
| Victim fill latency in the storm | within 48 cycles | 43 cycles once pair 0 has seen an error, 53 cycles in the cold-start burst (missed, see Known issues) | `make test` (`top_target_storm`) |
| Grant bound | within four fills | proved by k-induction (depth 6) for any weights 1 to 4; worst wait 4 grants in the weights 4,1,1,1 case | `make formal`, `make test` (`arbiter_r7`) |
| SECDED and parity trees | equal to a bit-serial reference; every single flip corrected, every double flip flagged | proved for every input | `make formal` |
| No unverified store on AW or W; a fenced pair issues nothing new | always | proved by induction | `make formal` |
| No fetch response from a line with a detected error delivered as good | always | proved by k-induction (depth 6) | `make formal` |
| Line and branch coverage | 90%, and every cover point of the test plan | 99.8% of lines and 98.8% of branches over 113 tests in Verilator; all 18 cover points reached | `make coverage` |
| Mutants | every one caught, at most two waived | 28 of 30 caught, two equivalent mutants waived with reasons | `make mutants` |

Restart within 120 cycles after a mismatch and the scrubber's sweep bound
belong to parts not built yet and were not measured. Layout (`make pnr`),
equivalence of a routed netlist and a gate-level test from X were not run.

## Known issues

`doc/known_issues.rst` keeps the full list. In short:

- The golden register file with rollback, the scrubber and the build
  parameters that select them are not built.
- The victim fill latency target of 48 cycles is missed in the cold-start
  burst (53 cycles); `top_r6_storm` and `top_target_storm` fail on it and are
  listed in `dv/known_fail.list`.
- `make coverage` passes but is not yet part of `make ci`; it joins CI when
  the golden file and the scrubber run at the top level.
- Layout, routed-netlist equivalence and the gate-level test have not been run.
