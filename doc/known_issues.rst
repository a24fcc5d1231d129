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
Layout                                 ``make pnr`` does not exist yet. Routing of the block at
                                       575 MHz at the slow and fast corners, with no DRC
                                       violation and no negative setup or hold slack, is
                                       unchecked.
Routed-netlist equivalence             not run, since there is no routed netlist
Gate-level test from X                 the synthesized netlist has not been simulated
Formal proof of the golden file and    the golden file and the scrubber are checked by
the scrubber                           concurrent assertions in simulation only
=====================================  ============================================================

2  Failing Tests
================

The tests below fail today and are listed in ``dv/known_fail.list``. The
runner reports them as known issues and does not fail the run on them.

=================================  ========================================================
Test                               Reason
=================================  ========================================================
``top_golden_writeback``,          A restore corrects golden words on their way to the
``top_golden_writeback_full``      cores but does not write them back, so a single-bit
                                   error is reported again by every restore, and in the
                                   full build by later sweeps of the scrubber.
``top_scrub_reset_restore``        In the full build, a software pair reset written in
                                   RESTORE lets the golden file acknowledge a scrub read
                                   during the restore level or the initialisation that
                                   follows, which section 6.6.4 forbids. A scrub
                                   write-back that lands after the initialisation could
                                   put an old value back into the reset state, which no
                                   test has shown yet.
=================================  ========================================================

3  Missed Targets
=================

The table lists each target of the requirements that is missed, with the best
figure and the make target that measured it.

=======================================  ===========  ========================================  ===============
Target                                   Requirement  Best figure                               Measured by
=======================================  ===========  ========================================  ===============
Clock of the full build at the slow      575 MHz      worst setup slack -28.5 ps on this        ``make synth``
corner                                                release, -14.7 ps one change before it
=======================================  ===========  ========================================  ===============

Two rounds of RTL changes were made for the clock (section 5 of the synthesis
notes in ``syn/README.rst``): the arbiter's choice is worked out ahead of the
requests, the cache takes its out-of-reset term from a flop instead of the
reset net, the golden file's scrub write-back and read stage were shortened,
the replay slot payload left the grant path, and the APB read data is one
table lookup. The full build still misses the clock, and several thousand
endpoints hold less than 10% of the period, which the layout would lose. The
base build meets 575 MHz in synthesis.

4  Weaknesses
=============

The points below were found by a review, a verifier or a probe. They are not
reproduced as a failing test, or they concern figures that meet their target
with little margin. The table introduces each with its detail.

=========================================  ================================================================
Point                                      Detail
=========================================  ================================================================
Victim fill latency margin                 In the pair 0 storm the fills after pair 0's first error take
                                           up to 48 cycles on two of six seeds, exactly the requirement's
                                           figure. Any added fill cycle breaks the target.
Restart under backpressure                 The restart figure of section 14 leaves out the drain cycles in
                                           which verified stores wait for AW or W behind other pairs'
                                           writes, as part of the AXI drain. Under the random backpressure
                                           of the program tests the figure is at most 93 cycles
                                           (``top_target_restart_120_busy``). With those waits counted in,
                                           a restart took up to 116 cycles in that test and 139 in an
                                           earlier program test, so the time a pair is out of service
                                           depends on the write traffic of the other pairs.
Golden errors without the scrubber         In the rollback build a single-bit error in a golden register
                                           word stays until a commit rewrites the word, and every restore
                                           reports it again.
Golden register words under commits        In the full build a scrub write-back to a golden register word
                                           is dropped when a commit writes the register file two cycles
                                           after the read. A core that writes a register in nearly every
                                           cycle keeps such a word uncorrected, and each sweep reports it
                                           again (``top_golden_writeback_full`` saw four reports of one
                                           f register word).
Golden double errors with the scrubber     A golden word with a double-bit error raises
                                           ``EVT_GOLDEN_DOUBLE`` once per sweep until a reset.
Scrub sweep bound                          The bound's allowance of one cycle for each cache scrub event
                                           holds because the cache refuses a scrub read only while one of
                                           its findings is queued. This is a property of the cache, not a
                                           rule at its scrub port.
Synthesis variation                        Worst setup slack moves by more than 100 ps between runs of
                                           nearly the same RTL.
Synthesis endpoint report                  The synthesis script reports at most 500 endpoints, so the
                                           count of endpoints below a slack bound was taken from a longer
                                           report run outside the repository.
Run time of ``make ci``                    A clean run took 38 minutes on an eight-core machine, above the
                                           half hour the requirements aim at. Coverage takes 20 of them,
                                           mostly to build the four top-level models in Verilator.
Calibrated corner tests                    ``top_scrub_same_set`` (tag-error meeting) and
                                           ``top_scrub_golden_race`` find their meeting cycle at run time.
                                           A change of pipeline timing can stop them reaching their case.
                                           They then fail, they do not pass silently.
                                           ``top_rollback_pair_reset_drain`` relies on its seed for a
                                           drain that outlasts its status read, and fails on seed 114
                                           because that drain ended first.
=========================================  ================================================================
