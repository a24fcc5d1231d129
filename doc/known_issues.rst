..
   ============================================================================
   known_issues.rst : missed targets, steps not run and weaknesses
   ============================================================================

========================
Melun-DCLS Known Issues
========================

1  Steps Not Run
================

Every part of the specification is built, in all four builds. The release
steps below were not run, so the block is not ready for tape-out. The table
lists them with the requirement they leave open.

=====================================  ============================================================
Step                                   Open requirement
=====================================  ============================================================
Layout of the assembled top            ``make pnr`` lays out the ten units one by one. The top's
                                       clock tree, the wires between units and the glue of
                                       ``mln_pair`` and the top (1,672 flops of the shadow delay
                                       lines, port gating and the reset synchronizer) are in no
                                       layout run.
Comparison of the timing restructure   Sections 5.3 and 5.4 of the design review compare each
                                       changed unit with its released version. The register block
                                       was compared to a depth of 16 cycles before its write data
                                       moved to the setup phase and not after, the record counters
                                       only at reduced width, and the cache top and the scrubber
                                       were read but not compared.
Scrubber proof at the shipped size     the sweep bound is proved at 4 rows and 3 golden words,
                                       not at 256 rows and 81 words. The scrubber uses its size
                                       only in the compares for the last row and target.
=====================================  ============================================================

2  Failing Tests
================

The tests below fail today and are listed in ``dv/known_fail.list``. The
runner reports them as known issues and does not fail the run on them.

=========================================  ================================================================
Test                                       Reason
=========================================  ================================================================
``top_target_restart_120_stores``,         They count the drain cycles in which verified stores wait for
``top_target_restart_120_stores_full``     AW or W behind other pairs, which section 14 leaves out as AXI
                                           drain, and record restarts of 145 and 146 cycles (section 4).
``top_apb_back_to_back``,                  These 16 tests pass in the simulator (``make test``) and fail
``top_apb_strobes``,                       in the Verilator build of ``make coverage``, where the register
``top_apb_access_change``,                 checker's rule that PENABLE is high only with PSEL fails 25 ns
``top_apb_fault_traffic`` and their        after the start, before any transfer. The cause, in the APB
rollback, scrubber and full twins          requester or in how Verilator starts it, is not yet diagnosed.
                                           Their coverage is not counted.
=========================================  ================================================================

3  Missed Targets
=================

No target of the requirements is missed. Every build holds 10% of the period
on every endpoint in synthesis (``make synth-builds``), and every unit layout
passes (``make pnr``).

4  Weaknesses
=============

The points below were found by a review, a verifier or a probe. They are not
reproduced as a failing test, or they concern figures that meet their target
with little margin. The table introduces each with its detail.

=========================================  ================================================================
Point                                      Detail
=========================================  ================================================================
Victim fill latency margin                 In the pair 0 storm the fills after pair 0's first error take
                                           up to 47 or 48 cycles depending on the seed, against the
                                           requirement's 48. Any added fill cycle breaks the target.
Restart under backpressure                 The restart figure of section 14 leaves out the drain cycles in
                                           which verified stores wait for AW or W behind other pairs'
                                           writes, as part of the AXI drain. Under the random backpressure
                                           of the program tests the figure is at most 93 cycles
                                           (``top_target_restart_120_busy``). With those waits counted in,
                                           a restart takes 145 cycles on seed 19 (rollback build) and 146
                                           on seed 32 (full build) of the same run (``make test``,
                                           ``top_target_restart_120_stores`` and its full-build twin), and
                                           took 139 in an earlier program test, so the time a pair is out
                                           of service depends on the write traffic of the other pairs.
Golden double errors with the scrubber     A golden word with a double-bit error raises
                                           ``EVT_GOLDEN_DOUBLE`` once per sweep until a reset.
Bounded golden file proofs                 ``golden_stream.sby`` and ``golden_value.sby`` are bounded at
                                           depths 20 and 11 at reduced sizes, with two-valued data, and
                                           the value proof allows one upset in a trace. K-induction was
                                           not tried with helper invariants. A fault that needs a longer
                                           trace, such as a fold of the count followed by a restore, is
                                           found only by the simulation checker.
Golden register write-back slot            One register write-back can wait for the register file's write
                                           port at a time. A second one that loses the port while the
                                           first waits is dropped, and the next scrub read of its word
                                           reports the error again. A core that writes a register in every
                                           cycle keeps a waiting write-back from landing until it stops.
Scrub sweep bound                          The bound's allowance of one cycle for each cache scrub event
                                           holds because the cache refuses a forced read only with a scrub
                                           event in the next cycle. The proof of the bound assumes this,
                                           and the scrubber checker asserts it in simulation, but it is not
                                           proved on the cache.
Restore length in the controller proof     ``pair_ctrl.sby`` assumes that the golden file sends its final
                                           word or a double error by cycle 84 of the restore level, as
                                           section 6.6.1 gives. The controller checker asserts this in
                                           simulation only.
Synthesis variation                        Worst setup slack moves by more than 100 ps between runs of
                                           nearly the same RTL.
Run time of ``make ci``                    A clean run of ``.ci/run`` with an empty HOME took 75 minutes on
                                           an eight-core machine, far above the half hour aimed at.
                                           Coverage takes 67 of them. Verilator needs 16 to 20 minutes to
                                           convert each of the four top-level models, which run side by
                                           side, and the 330 tests then run without optimization. The
                                           installs, lint, the tests in the simulator, elaboration, the
                                           proofs and the mutants take about 10 minutes together.
Calibrated corner tests                    ``top_scrub_same_set`` (tag-error meeting) and
                                           ``top_scrub_golden_race`` find their meeting cycle at run time.
                                           A change of pipeline timing can stop them reaching their case.
                                           They then fail, they do not pass silently.
                                           ``top_rollback_pair_reset_drain`` relies on its seed for a
                                           drain that outlasts its status read, and fails on seed 114
                                           because that drain ended first.
Reset pulses in the top's proof            The full top is proved equal to its RTL with the checker's
                                           control rule off, because the three equal copies of the reset
                                           synchronizer's last stage leave the flop that drives the clears
                                           without a partner of its own. The proof does not look for pulses
                                           on the clears. A trace of the synthesized netlist shows every
                                           clear pin driven from ``rst_ni``, the synchronizer or a constant
                                           through buffers and inverters only. The unit proofs of the routed
                                           netlists keep the rule.
Macro models of the netlist test           The fake SRAM and register-file macros have no behavioral
                                           description in the PDK, and its shipped models OR a write into
                                           the old word. The netlist test uses models of ``dv/gate`` that
                                           hold the read data while a macro is idle or writes, which is
                                           what the RAM wrappers assume. A macro that behaves otherwise is
                                           not covered.
Unit layout budgets                        The port budgets of the unit runs come from unit synthesis
                                           with the top's 0.30 port budgets, and each run's port delays
                                           are moved by a clock tree latency measured in an earlier
                                           layout of the unit. The trees of the release runs differ from
                                           these by a few tens of picoseconds, and the top's own tree is
                                           not built, so timing across unit boundaries is checked only
                                           against these budgets.
Hold buffers of the unit runs              Hold repair adds many buffers on registered inputs and outputs.
                                           The cache has 38,674 cells routed, close to the 40,000 cells
                                           allowed for one run, and the fault unit 32,062, most of the
                                           added ones on the landing registers of its record queues, which
                                           its ports feed directly (make pnr).
Unit layouts with little slack             The AXI master passes setup at WC by 0.7 ps, the cache by 1.3 ps
                                           and the pair controller by 5.0 ps. The fault unit passes hold at
                                           BC by 7.4 ps. The R beats cross the AXI master unregistered,
                                           within a window of 40 ps at BC to 159 ps at WC between its port
                                           budgets, so any change to that path or to the repair settings
                                           can tip it (make pnr).
Scope of the netlist test                  Three tests (``program_all``, ``rollback_programs`` and
                                           ``reset_pair``) run on the synthesized netlist, without timing
                                           and without array or golden flips, since the backdoor needs the
                                           RTL hierarchy. The routed netlists are not simulated.
Read grant path timing                     A read is requested, chosen and granted in one cycle. The AR
                                           register takes the offer of every pair beside the one-hot choice
                                           and selects the chosen read after the register, so the choice
                                           reaches only the pair bits. Synthesis leaves 14 nets that drive
                                           16 or more register data or enable pins unbuffered, against 1
                                           before these changes, and its slack figures do not count their
                                           load. Its estimate of the layout counts those buffers as built
                                           and leaves 21 ps to spare in the base build, 38 ps in the
                                           rollback build, 46 ps in the scrubber build and 9 ps in the
                                           full build (make synth-builds).
Record queue timing                        Each event source of a pair lands in a register before its
                                           record is written, and the head read takes a record still in
                                           that register, so a record is visible in the cycle after its
                                           event as before. The counters add a pending carry in the
                                           register view. Both hold in the unit tests, the top tests and
                                           the netlist proofs, and add about 1,200 flops over the four
                                           pairs.
Record order of a fill and a store error   No top-level test places a failed fill and a store error of one
                                           pair in the same cycle, because the L2 model cannot hold a read
                                           response for that. A planted fault that swaps their record order
                                           was caught by ``top_record_storm_all`` on two of its four seeds
                                           and missed on the other two and by ``top_record_storm``.
APB read word                              The setup phase chooses the register, the write target, the
                                           write verdict and the error flag, so PADDR, PWRITE, PWDATA and
                                           PSTRB are taken in the setup phase. An access phase whose
                                           transfer signals differ from its setup phase, which APB4 forbids
                                           and the register checker asserts, acts on the values of the
                                           setup phase.
Scope of the replay proof                  ``replay.sby`` proves the rule on the store buffer alone, with
                                           the pair states and the core rules assumed at its inputs. A
                                           restarted load with another address or size counts as a new
                                           load, so a core that re-executes the instruction with another
                                           address reads both addresses, after ``EVT_REPLAY_DIVERGE``.
Pair unit tests and the rollback paths     The pair unit testbenches build ``mln_pair`` in the base build
                                           only. A probe of one-line faults in ``mln_pair`` found faults
                                           on the restore last flag, the restore word select, the commit
                                           flag to the pair controller and the fetch ready and accept
                                           terms that pass every pair unit test. They were not run
                                           against the top-level tests, and no row of the mutant table
                                           holds these lines.
Device region moved under traffic          ``top_s2_device_prefetch`` writes the device region registers
                                           while its pair and the other pairs are in RUN, which section 4.6
                                           of the specification does not allow software to do. It passes
                                           because no store waits for AW at that time. The test was not
                                           changed to reset the pairs first, so it exercises a case outside
                                           the specified use.
Core rules in the pair checker             The pair checker asserts rule 1 of section 3.3, the part of
                                           rule 3 that keeps records and data requests back while a device
                                           load is unanswered, and rule 4, on the main core's port. It does
                                           not assert that a device load comes only after every older
                                           instruction has retired, nor rule 7 on ``irq_defer``, and it
                                           accepts the load's own record in the cycle of its response. The
                                           testbench core models keep these rules by construction.
Burst of pair 3 after reset                The arbiter leaves pair 3 at the turn with its burst used up
                                           after a reset, so that the order starts at pair 0. When pair 3
                                           gets the first grant after a reset, that grant does not start a
                                           burst, and pair 3 keeps the turn for one grant instead of up to
                                           its weight. The testbench model does the same, so no test
                                           shows it.
=========================================  ================================================================
