..
   ============================================================================
   known_issues.rst : failing tests, missed targets and parts not built
   ============================================================================

========================
Melun-DCLS Known Issues
========================

1  Parts not built
==================

The block ships the build without rollback and scrubber. The parts below are
specified in the interface specification but have no RTL yet. The table lists
them with the requirement they leave open.

=====================================  ============================================================
Part                                   Open requirement
=====================================  ============================================================
Golden register file and rollback      restore of both cores to the last compared retire, retry
controller                             limit of three and HELD, golden file initialisation after
                                       every reset, replay of device loads from the replay slot;
                                       the restart target of 120 cycles is not measured
Background scrubber                    sweep of the cache arrays and the golden file; the sweep
                                       bound is not measured
Build parameters                       ``ROLLBACK_EN`` and ``SCRUBBER_EN`` do not exist yet, so only
                                       one build is linted, elaborated and tested
Layout and sign-off                    ``make pnr``, equivalence of the routed netlist and the
                                       gate-level test from X have not been run
Coverage in CI                         ``make coverage`` passes but is not run by ``make ci`` until
                                       the golden file and the scrubber run at the top level
=====================================  ============================================================

2  Failing tests
================

No test of ``dv/tests.list`` fails today, and ``dv/known_fail.list`` is
empty. The runner reads that file, reports the tests listed in it as known
issues and does not fail the run on them.

3  Missed targets
=================

Every target of the requirements that a test measures is met. The victim fill
latency in the pair 0 storm was the last one missed. It is met since rule L1
of the design review, which keeps unproven pairs from prefetching (section
7.3 of the specification). Over six seeds the cold-start fills take at most
37 cycles and the fills after pair 0's first error at most 48, with victim
throughput of 99.0% or more.

4  Weaknesses found by review
=============================

The points below were found by reading the RTL or the synthesis reports. They
were not reproduced as a failing test, or concern the layout, which was not
run. The table introduces each with its detail.

=========================================  ================================================================
Point                                      Detail
=========================================  ================================================================
Scrub port timing                          The cache's scrub port is tied off in this build, so synthesis
                                           removes its logic. Synthesized alone with the top-level port
                                           budget, the cache misses 575 MHz by about 150 ps on the path from
                                           the scrub request input. The scrubber must drive it from a flop.
Synthesis variation                        Worst setup slack moves by up to 100 ps between runs of nearly
                                           the same RTL. Several paths hold less than 50 ps.
=========================================  ================================================================
