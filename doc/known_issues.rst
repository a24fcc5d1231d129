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

Each test below fails today and stays in ``dv/tests.list``. The runner reads
``dv/known_fail.list``, reports these tests as known issues and does not fail
the run on them. The table gives each failing test and the reason seen in it.

=============================  ==============================================================
Test                           Reason
=============================  ==============================================================
``top_r6_storm``               Victim fills of the cold-start burst take up to 53 cycles
                               against 48 over four seeds. All eight fill slots request
                               before any pair has proven itself or pair 0 has seen an
                               error, so no arbitration rule can single out pair 0. Fills
                               after pair 0's first error response take at most 44 cycles.
``top_target_storm``           Victim fills of the cold-start burst take up to 53 cycles
                               against 48 over four seeds, also in the run without errors.
                               Fills after pair 0's first error response take at most 45
                               cycles. Throughput meets its target (99.4% or more).
=============================  ==============================================================

3  Missed targets
=================

The table lists each target of the requirements that a test measures and
misses, with the best figure and the make target that measured it.

=======================================  ===========  ========================================  =========================
Target                                   Requirement  Best figure                               Measured by
=======================================  ===========  ========================================  =========================
Victim fill latency in the pair 0 storm  48 cycles    49 to 53 cycles at cold start, 45 cycles  ``make test``
                                                      once pair 0 has seen an error             (``top_target_storm``)
=======================================  ===========  ========================================  =========================

The cold-start figure is set by eight line fills of four beats that share one
R channel with a 20-cycle latency. The 32 beats end at least 52 cycles after
the first demand request, so a victim fill that ends last misses the target.
Pair 0 can be told apart only by its first error response, which arrives
after every fill of the burst has been issued. The demotion of pair 0 at its
first token and the hold of unproven pairs (section 7.3 of the specification)
act only after that point. Holding a second read of every pair until it has
proven itself was tried and made the burst worse (64 cycles), because the
victims' prefetches then wait for their own demand fills.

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
