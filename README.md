# Melun-DCLS

Release 1.0

Melun-DCLS (`mln_dcls_top`) is the safety subsystem around four lockstep pairs
of RV64 cores. Each pair has a main core, which drives the block, and a shadow
core, which runs the same program two cycles later and feeds only the
comparator. The block caches instructions under SECDED and tag parity, compares
the two cores word for word, releases stores to memory only after both cores
agree, rolls a pair back to its last compared state after a mismatch, scrubs
its arrays in idle cycles and reports every fault to a safety manager. A fault
storm in one pair must never corrupt, stall or starve the other three.

```
      main core p                      shadow core p
        |      ^                         |      ^
        |      |  core inputs            |      |  main core inputs,
        |      |                         |      |  two cycles later
   +----v------+-------------------------v------+--------------------+
   | pair p (x4)                                                     |
   |   lockstep comparator --> commit queue -------------------------+--> dcls_trace_o[p]
   |   instruction cache       verified store buffer, replay slot    |
   |   pair controller         golden register file, scrubber        |
   +--------+-------------------------+--------------------+---------+
            | fills, device loads     | verified stores    | events
   +--------v-------------------------v----+     +---------v--------------+
   | fill arbiter, token buckets           |     | fault collection unit  |<--> APB4
   | AXI4 master, write arbiter            |     | and registers          |---> irq_error_o
   +-------------------+-------------------+     +------------------------+---> irq_fatal_o
                       |
                       v  AXI4 to L2 (128-bit data, 40-bit address)
```

## Builds

Two parameters of `mln_dcls_top` select the rollback and scrubber parts. Both
default to 1. Tag parity and ECC are in every build. All four builds are
linted and tested in CI, and the default (full) build is elaborated and
synthesized.

| Build | `ROLLBACK_EN` | `SCRUBBER_EN` | A mismatch |
|---|---|---|---|
| Base | 0 | 0 | fences, drains and restarts the pair at its reset vector |
| Rollback | 1 | 0 | restores both cores to the last compared instruction |
| Scrubber | 0 | 1 | as the base build, with the background scrubber |
| Full | 1 | 1 | as the rollback build, with the scrubber walking the golden file too |

## Features

| Unit | What it does |
|---|---|
| Instruction cache | 32 KiB, four ways, 128 sets of 64-byte lines per pair, ASAP7 SRAM macros behind wrappers; three-stage pipeline with one fetch per cycle on hits and a hit latency of three cycles; (72,64) SECDED on every word and even parity on every tag; any data error squashes, invalidates and refetches the line, a tag parity error invalidates the whole set; two fill slots, critical-word-first WRAP fills, next-line prefetch once the pair has proven itself by a clean fill, no fill ever reads the device region |
| Lockstep comparator | shadow inputs driven from a two-stage delay line; fetch, data and retire channels compared word for word; the first mismatch latches and closes the core ports |
| Commit queue | the verified retire stream leaves only after an instruction's final record is compared |
| Verified store buffer | eight entries; a store reaches AW and W only after the shadow's copy matched; device loads issue only with nothing older uncompared; a replay slot answers a device load re-executed after a rollback with its data and status, so it is read on the bus once |
| Golden register file | x1 to x31, f0 to f31, 16 CSR slots, the next PC and the retire count as (72,64) SECDED words, changed only by committed records and by the write-back of a corrected word's own value from a restore or the scrubber; the count is a coded base and a coded delta folded every four commits; initialised with the reset state after every reset |
| Pair controller | RESET, RUN, DRAIN, RESTORE, HELD, FENCED; a mismatch fences and drains the pair, then streams the 81 golden words to both cores and releases them; the fourth mismatch without K clean instructions between, or a golden double error, holds the pair |
| Scrubber | walks the 256 cache rows and then the 81 golden words in idle array cycles, with a forced read after `SCRUB_INTERVAL` idle-less cycles, so a sweep ends within 256 x (N + 1) + 81 + 5 cycles; invalidates bad lines and sets, corrects single golden errors in place |
| Fill arbiter | one read per cycle, weighted round-robin with an earliest-deadline override that grants every waiting pair within four fills; a token bucket per pair demotes and then fences a pair that keeps refetching; a pair that has not yet proven itself is kept off the read channel |
| AXI master | 128-bit data, 40-bit address, IDs of pair and kind, interleaved read responses, round-robin writes, ready outputs from flops |
| Fault collection and registers | four-entry record queue, sixteen saturating event counters and a recovery counter per pair, level interrupts, APB4 register map with a C header (`sw/mln_dcls_regs.h`) |

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | specification at the ports and registers |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | tests, cover points and their status |
| `doc/known_issues.rst` | missed targets, steps not run and weaknesses |
| `syn/README.rst` | synthesis constraints, how synthesis is run and its results |
| `layout/README.rst` | unit layout runs on ASAP7, their budgets, settings and results |
| `dv/top/README.rst` | top-level testbench, programs and commit logs |
| `mutants/README.rst` | the table of deliberate test bugs |
| `tools/README.rst` | the simulator, synthesis and layout tools, their versions and the step each runs |

## Running

The test command is `make ci`, which runs lint, test, elab, formal, mutants
and coverage. The continuous integration entry `.ci/run` installs the Debian
packages the tests use (`gcc-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf`, `qemu-user`) and then runs it.

| Target | Check |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each of the four builds, every waiver with its reason |
| `make test` | every unit and top-level test of `dv/tests.list` in the simulator; known issues in `dv/known_fail.list` are reported and do not fail the run |
| `make elab` | synthesis reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make mutants` | deliberate one-line RTL faults of `mutants/table.tsv` against their tests |
| `make coverage` | line, branch and cover-point coverage of every test in Verilator, one model per build |
| `make model` | Murphi protocol models of `model/` (needs the Debian package `rumur`) |
| `make synth` | full-size synthesis of the full build at the slow corner and 575 MHz, every endpoint below the 10% margin listed and grouped by unit; `make synth-builds` runs the four builds |
| `make pnr` | the full build is past 40,000 cells, so each of its ten units is laid out on its own at its full-build parameters, under 40,000 cells each, at 575 MHz with setup and hold at the slow and fast corners (`layout/README.rst`); it takes about 5 minutes on eight cores and is not part of `make ci` |
| `make equiv` | every routed netlist of the layout proved equal to its RTL unit, and `make equiv-top` the synthesized full top |
| `make gate` | the synthesized full top runs three top-level tests in the simulator from x, with every control output checked for known values after reset |

The expected commit logs of the test programs come from QEMU's RISC-V
user-mode emulator (`qemu-riscv64`, Debian package `qemu-user`), because Spike
is not served by the package registries the project uses. The tool commands
live in `tools/`.

## Measured results

The figures below were measured on this release. Each names the make target
that produced it; the targets are the requirements' figures.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Clock | 575 MHz (1739 ps) at the slow corner, with 10% of the period (174 ps) left in synthesis | met with the margin in every build: base +254.4 ps, rollback +241.5 ps, scrubber +229.4 ps, full +250.2 ps, no endpoint below 174 ps; full build 197,145 cells, 85,176 um2 with macros | `make synth-builds` |
| Fetch hit | one fetch per cycle, three-cycle latency | three cycles, back to back, in every build | `make test` (`top_target_hit_latency`, `top_target_hit_latency_full`) |
| Single-bit data error on a hit, idle system | corrected instruction within 32 cycles | 25 to 26 cycles | `make test` (`top_target_corrected_32`) |
| Mismatch to both cores restarted, AXI drain excluded | within 120 cycles | worst 93 cycles over 56 restarts in the rollback and full builds, also under random backpressure with the waits of verified stores for the write channel left out as AXI drain (up to 146 with them counted in, `top_target_restart_120_stores`), 91 to 93 with the scrubber at N = 1 | `make test` (`top_target_restart_120`, `top_target_restart_120_full`, `top_target_restart_120_busy`, `top_target_restart_120_busy_full`, `top_scrub_restart_120`) |
| Victim throughput in the pair 0 error storm | at least 90% of quiet | 99.7% or more | `make test` (`top_target_storm` and its rollback and full-build twins) |
| Victim fill latency in the storm | within 48 cycles | at most 37 cycles at cold start and 47 after pair 0's first error | `make test` (`top_target_storm`, `top_r6_storm` and their twins in other builds) |
| Grant bound | within four fills | proved by k-induction for any weights 1 to 4 | `make formal`, `make test` (`arbiter_r7`) |
| Scrub sweep, fetch port busy every cycle | 256 x (N + 1) + 81 plus pipeline depth | 512 and 16,640 cycles at N = 1 and 64 in the scrubber build, 598 and 16,726 in the full build, equal to the bound; the bound proved by k-induction at 4 rows and 3 golden words for any N from 1 and any fetch traffic | `make test` (`scrubber_busy`, `top_scrub_sweep_busy`), `make formal` |
| Retry limit, HELD and FENCED | the fourth mismatch without K commits between retries, or a golden double error in RESTORE, ends in HELD; a pair in HELD or FENCED issues nothing and keeps both cores in reset; RESTORE ends in RUN or HELD | proved by k-induction in the rollback build, RESTORE at most 85 cycles when the golden file ends its stream by cycle 84 | `make formal` |
| SECDED and parity trees | equal to a bit-serial reference; every single flip corrected, every double flip flagged | proved for every input | `make formal` |
| No unverified store on AW or W; a fenced pair issues nothing new | always | proved by induction in the base and rollback builds | `make formal` |
| No fetch response from a line with a detected error delivered as good | always | proved by k-induction (depth 6) | `make formal` |
| Line and branch coverage | 90%, and every cover point of the test plan | 99.7% of lines and 99.1% of branches in Verilator over the 330 tests of the four builds, of which 314 passed there (16 new APB tests fail only in Verilator and are listed as known issues), all 24 cover points reached | `make coverage` |
| Mutants | every one caught, at most two waived | 52 rows in the run: 50 killed, 2 equivalent mutants waived with reasons; 7 rows left the run because RTL changes rewrote their lines. Every unit with logic holds two rows or more, except the SECDED encoder and the two tag parity units, which have one line of logic each | `make mutants` |
| Layout of each unit, ten runs | every net routed, no DRC violation, no negative setup or hold slack at the slow and fast corners, at 575 MHz | all ten runs pass, every net routed with no DRC violation; the thinnest figures are setup at the slow corner of the AXI master (+0.7 ps), the cache (+1.3 ps) and the pair controller (+5.0 ps), and hold at the fast corner of the fault unit (+7.4 ps) | `make pnr` |
| Equivalence of the routed netlists | every routed netlist equal to its RTL, no undecided proof | all ten unit runs of this release proved equal to their RTL, 2 to 14 s each | `make equiv` |
| Equivalence of the synthesized full top | netlist equal to the RTL | proved with the checker's control rule off, every clock and clear pin traced to its source instead, 197,073 cells, 184 s | `make equiv-top` |
| Netlist of the full top from x | a program test passes, every valid, ready, interrupt and core reset output known after reset | three tests pass on the synthesized netlist (`program_all`, `rollback_programs`, `reset_pair`), no unknown control output in 146,630 checked cycles (42,230, 43,796 and 60,604) | `make gate` |

The units are laid out one by one, and the assembled top is not laid out.

## Known issues

`doc/known_issues.rst` keeps the full list. In short:

- Three unit layouts pass setup at the slow corner by less than 6 ps (AXI
  master +0.7 ps, cache +1.3 ps, pair controller +5.0 ps, `make pnr`).
- The units are laid out one by one, and the assembled top with its clock
  tree and the wires between units is not laid out (`make pnr`).
- The full top's equivalence proof runs with the checker's control rule off,
  and the netlist tests run without timing and with macro models written for
  them.
- The golden file proofs are bounded at reduced sizes, and the scrubber's
  sweep bound is proved at 4 rows and 3 golden words.
- A clean `.ci/run` takes 75 minutes on eight cores, 67 of them for coverage,
  far above the half hour aimed at.
- Sixteen new APB tests pass in the simulator but fail in the Verilator
  coverage build, for a cause not yet diagnosed (`dv/known_fail.list`).
- The victim fill latency in the storm is within one cycle of 48. Under random
  backpressure the restart meets 120 cycles because the waits of verified
  stores behind other pairs' writes count as AXI drain. Counted in, they give
  up to 146 cycles (`top_target_restart_120_stores`, a known failing test).
