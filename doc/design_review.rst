..
   ============================================================================
   design_review.rst : review findings, fixes and their coverage
   ============================================================================

=============================
Melun-DCLS Design Review
=============================

1  Scope
========

The architecture plan was reviewed against the requirements before design
work started. The reviewers had no part in the plan. They worked concrete
cases through it (operations that meet on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. Every fault they
found was shown with its failing case, and the plan was changed before the
RTL was written. A second review of the changed plan added six cases (S1 to
S6). A later review of the built pair units and token bucket reproduced eight
faults on the RTL (P1 to P8), which were fixed in the RTL and in the
specification.

The tests, proofs (``.sby``) and protocol models (``.m``) named in the last
column are those of the test plan. A test marked *planned* does not exist yet,
and one marked *known issue* fails today for the reason given in the test
plan.

2  First Review
===============

The table below lists the findings of the first review.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
R1    A mismatch on instruction I is flagged, and in  high      The first mismatch latches. Nothing compared    ``pair_r1_clean_store``,
      the next cycle the younger store J compares               after it is accepted until the pair is back in  ``pair_lockstep_cmp``,
      clean while the pair is still in RUN. J is                RUN, and the core ports stop accepting in the   ``top_r1_clean_store_after_mismatch``,
      released and committed, the restore point                 cycle of the mismatch.                          ``message.m``
      moves past I, and I is lost.
R2    A verified device load waits behind a store's   high      At the fence, unissued device loads are         ``pair_r2_load_behind_store``,
      write response when a fence arrives. It may               dropped and fill slots without a granted read   ``pair_store_buffer``, ``icache_fence``,
      leave only in RUN, DRAIN waits for it, and the            are freed. DRAIN waits only for issued reads,   ``pair_fence.sby``, ``store_buffer.sby``,
      pair hangs. A fill slot waiting for its grant             issued stores, verified stores and the commit   ``message.m``, ``pipeline.m``,
      and verified stores not yet on AW hang the                queue. Verified stores keep issuing in DRAIN.   ``top_r2_fence_device_load``,
      same way.                                                                                                 ``top_r2_fence_fill_waiting``
R3    A device load returns SLVERR, and a rollback    medium    The replay slot keeps the response status and   ``message.m``,
      replays it from the replay slot without the               replays it.                                     ``top_r3_device_load_slverr``,
      error flag, so the re-execution takes another                                                             ``top_rbreview_r3_replay_slverr``
      path.
R4    A trap sends four records. Records 1 and 2      medium    The verified retire output is driven from the   ``pair_r4_cut_record``,
      compare clean and leave on the verified                   commit queue, so an instruction's records       ``pair_commit_queue``,
      output, record 3 mismatches, and after the                leave only after its final record is            ``top_rbreview_r4_third_record``
      rollback the output reads 1, 2, 1, 2, 3, 4.               compared.
R5    A restore is cut off after 40 words by a        medium    The restore port has a final flag. A core       ``top_rbreview_r5_golden_double``,
      golden double-bit error (HELD). After a                   applies restored words only on the final word,  ``top_rbreview_r5_golden_double_full``
      software pair reset the cores start at the                and otherwise takes a full reset.
      restored PC with half their registers
      restored.
R6    In the pair 0 error storm, pair 0 keeps two     high      A pair is demoted as soon as its bucket is      ``arbiter_storm``, ``top_r6_storm``,
      fills at normal priority for eight refetches              below its depth, keeps one read in flight       ``top_target_storm``
      and a failed fill takes no token. A victim's              while demoted, and a fill error response takes
      prefetch ends eighth on R, near cycle 52                  a token. The worst case becomes about 47
      against 48.                                               cycles. With L1 (section 5) no pair prefetches
                                                                before a clean fill, so the eight-slot burst
                                                                of this case no longer occurs at cold start.
                                                                ``top_r6_storm`` now checks that no unproven
                                                                pair prefetches and that every victim fill
                                                                ends within 48 cycles.
R7    Weights 4, 1, 1, 1. Pair 0 takes three grants   high      Earliest-deadline override on per-pair wait     ``arbiter_r7``, ``arbiter_random``,
      while pairs 1 to 3 start waiting together.                counts. The weighted choice stands only while   ``arbiter.sby`` (induction)
      All three reach the limit at once, and two of             it keeps every waiting pair within the bound.
      them wait five and six grants.
R8    The retire count is a SECDED word updated       high      A SECDED base word plus a small coded delta,    ``golden_burst``, ``golden_count_carry``,
      every cycle. Correct, increment and encode in             folded into the base by a pipelined step every  ``golden_flips``,
      one cycle take about 2.4 ns against 1.739 ns.             four commits. A restore waits for the fold.     ``top_rbreview_r8_retire_count``,
                                                                                                                ``top_rbreview_r8_retire_count_full``
R9    With the fetch port busy every cycle, a forced  medium    A fill slot buffers one row, so the forced      ``icache_forced_scrub``, ``scrubber_busy``,
      scrub cycle that meets a fill row write costs             scrub cycle always wins. The bound becomes      ``top_scrub_sweep_busy``,
      N + 2 cycles, so the sweep bound is wrong. A              256 x (N + 1) + 81 plus pipeline depth, and     ``top_scrub_sweep_busy_full``,
      golden scan that competes with the restore                the golden scan pauses during RESTORE.          ``top_scrub_restart_120``
      stretches the restart to about 160 cycles.
====  ==============================================  ========  ==============================================  ============================================

3  Second Review
================

The table below lists the findings of the second review.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
S1    A store waits for a full store buffer while     high      A store and the final record of its             ``pipeline.m``, pair checker assertion in
      its retire record has already been compared               instruction are presented together. The record  the ``mln_pair_tb`` tests,
      and committed. A rollback then restores past              is valid only in the cycle in which the store   ``pair_store_full_stall`` and
      the store, which is never written.                        is accepted, and a checker asserts it.          ``top_store_buffer_full``
S2    Fills and prefetches are not verified, so a     high      Every fill and prefetch address is compared     ``icache_device``, ``icache_device_parity``,
      fetch or prefetch near the device region                  with the device region before a read is         ``top_program_device_regs``,
      reads device registers.                                   requested. A demand fetch there is answered     ``top_s2_device_prefetch``
                                                                with the error flag, and a prefetch there is
                                                                dropped.
S3    A rollback soon after a block or pair reset     medium    The golden file is written with defined reset   ``golden_init``, ``golden_reset``,
      restores stale or undefined golden state.                 values after every reset, and the pair stays    ``top_rbreview_s3_reset_state``
                                                                in reset until that is done.
S4    A trap after a rollback commits at the device   high      The slot is freed only by a committed record    ``message.m``,
      load's PC and frees the replay slot, so the               with the load's PC. The core defers interrupts  ``top_rbreview_s4_replay_slot``,
      load is read again.                                       until the replayed load retires, and a fetch    ``top_rbreview_s4_trap_at_load``
                                                                error that commits at that PC first ends in
                                                                HELD.
S5    Failed prefetches take tokens, so a healthy     medium    A failed prefetch raises its event only. It     ``icache_fill_errors``,
      pair near a faulty region can be demoted and              takes no token.                                 ``top_s5_failed_prefetch_no_token``
      fenced.
S6    The refetch after a tag parity invalidation     medium    That miss is an error refetch and takes one     ``icache_tag_other_way``,
      is an ordinary miss, so tag errors bypass the             token.                                          ``top_s6_tag_parity_token``,
      token bucket.                                                                                             ``top_tag_parity_other_way_hits``
====  ==============================================  ========  ==============================================  ============================================

4  Review of the Built Pair Units
=================================

The table below lists the faults that the review of the pair units and the
token bucket reproduced on the RTL. The first test named in each row fails on
the RTL as it was before the fix.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
P1    A mismatch drain waits for a demand fill, and   high      The drain also waits until the cache signals    ``pair_drain_last_beat``,
      the bucket is empty. The fill ends with an                no token take, so the overdraw is seen in       ``pair_fence.sby``
      error on its last beat. The drain ended in the            DRAIN and the pair ends in FENCED.
      cycle after that beat, and the pair clear
      refilled the bucket before the overdraw
      arrived. The pair returned to RUN instead of
      FENCED.
P2    A software pair reset is written while a        medium    A drain that a software pair reset started or   ``pair_sw_reset_drain``
      demand fill is out and the bucket is empty.               joined ends in RESET and then RUN. An overdraw
      The fill fails during the drain, and its                  in it is ignored for the state, because the
      overdraw ended the drain in FENCED, so the                pair clear refills the bucket.
      software reset did not restart the pair.
P3    A software pair reset, a mismatch and an        low       The first overdraw of each fence, in RUN or     ``pair_sw_reset_same_cycle``
      overdraw fall in one cycle. Only                          DRAIN, raises ``EVT_TOKEN_FENCE`` one cycle
      ``EVT_MISMATCH`` was raised, and neither the              after it, or two cycles after it when
      records nor the counters showed the overdraw.             ``EVT_MISMATCH`` holds the control source.
                                                                Entry into FENCED raises nothing.
P4    An overdraw in RUN fences the pair. The step    low       There is no pair clear on entry to FENCED.      ``pair_fenced_clear``, ``pair_fence.sby``
      into FENCED applied the pair clear, so the                Only the step from DRAIN to RESET clears the
      fenced pair read a full bucket and no                     pair.
      demotion in ``PAIR_STATUS``.
P5    A mismatch latches in the cycle in which a      medium    Fill and device load requests are withdrawn in  ``pair_load_in_mismatch_cycle``,
      verified device load requests its read. The               the cycle in which the mismatch latches (t+3),  ``store_buffer.sby``
      pair was still in RUN, so the load was granted            through a flop in the comparator.
      and read on the bus after the fault had been
      found.
P6    A fill waits for its grant when a mismatch      low       As for P5.                                      ``pair_fill_in_mismatch_cycle``
      latches. It was granted in the latch cycle,
      and the fenced pair issued a read that the
      drain then had to wait for.
P7    A device load is answered with EXOKAY. The      low       Only SLVERR and DECERR are errors, as for       ``pair_load_resp``, ``pair_store_buffer``
      core received the error flag and                          stores and fills.
      ``EVT_LOAD_ERROR`` was raised.
P8    A bucket of depth 8 has three tokens spent,     low       The bucket keeps its spent count when the       ``token_bucket_depth``,
      and software lowers the depth to 2 and raises             depth changes. An overdraw sets the spent       ``token_bucket_random``
      it back. The bucket clipped its spent count to            count to the larger of the depth and the
      the lower depth and then showed six tokens                count.
      instead of five. At depth 2 one refill gave a
      token, and the next take did not overdraw.
====  ==============================================  ========  ==============================================  ============================================

5  Reviews of Later Changes
===========================

Changes of the architecture made after the built units were reviewed are
listed here. Rule L1 was given, with the requirements and the changed
sections of the specification, to a reviewer who had no part in it. Rows L2
to L6 are that reviewer's findings, each fixed in the RTL or the
specification. The table below gives the failing case that led to each
change, the change and its tests.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
L1    The four pairs leave the block reset together   high      A pair is proven by its first fill that ends    ``arbiter_proven``, ``arbiter_random``,
      in the pair 0 storm, and all eight fill slots             with no error beat, and loses the proof at      ``arbiter.sby`` (induction),
      request within three cycles, before pair 0                the block reset and at its pair clear. An       ``axi_master_traffic``, ``top_r6_storm``,
      has seen an error. Eight fills of four beats              unproven pair makes no next-line prefetch.      ``top_target_storm``
      share one R channel behind a 20-cycle read                While some pair is proven, an unproven pair is
      latency, and the last victim fill ends after              granted only with no read in flight, is then
      up to 53 cycles against 48.                               not waiting, and the four-grant bound covers
                                                                only waiting pairs (interface sections 4.2,
                                                                7.1 and 7.3). The cold-start burst holds the
                                                                four demand fills only, and pair 0 keeps one
                                                                read and no prefetch after each software
                                                                reset. Reviewed, with the findings in rows L2
                                                                to L6.
L2    The round-robin turn reaches an unproven pair   high      The RTL already left held requests, and         ``arbiter_held_turn``, ``arbiter_random``,
      that is held and still requests, while three              demoted requests with a read in flight, out of  ``arbiter.sby`` (induction),
      proven pairs request. If the turn stays with              the choice and out of the demotion rule.        ``a_work_conserving`` in the arbiter checker
      the held pair, no read is granted until its               Sections 7.1 and 7.2 now say that the turn and
      read in flight ends, and the other pairs'                 the choice are made only among the pairs that
      fills end up to 56 cycles after their request.            may be granted in the cycle. A read is granted
      The four-grant property holds throughout,                 in every cycle in which AR is free and some
      because no pair is granted.                               pair may be granted.
L3    A healthy pair is unproven after every pair     medium    Only an unproven pair that has had an SLVERR    ``arbiter_healthy_after_clear``,
      clear until its first fill ends. A second fill            or DECERR beat on a fill since its block or     ``arbiter_proven``, ``arbiter_r7``,
      requested while the first one is in flight is             pair reset is held. The AXI master reports      ``arbiter.sby``, ``axi_master_traffic``
      held, and it then waits through four or more              such beats to the arbiter, which keeps one
      grants to other pairs.                                    flag per pair. The no-prefetch rule still
                                                                covers every unproven pair (section 7.3).
L4    A fill answered EXOKAY is written and used      low       A fill that ends with no SLVERR or DECERR beat  ``axi_master_traffic`` (EXOKAY beats),
      (section 4.5) but did not prove the pair,                 proves the pair, and EXOKAY beats count as      ``arbiter.sby``
      which then lost its prefetch and stayed held              OKAY.
      with no event.
L5    The cycle in which a pair becomes proven and    low       Section 7.3 gives both cycles as built. A pair  ``arbiter_proven``, ``arbiter_random``
      whether the cycle of a read's last beat counts            is proven from the cycle after the last beat    against the model
      as in flight were not given, so the grant                 of its clean fill, and a read is in flight up
      order could not be modelled to the cycle.                 to and including the cycle of its last beat.
L6    Section 7.3 said that a pair reset into an      low       The sentence now holds only while another pair  documentation only
      error storm keeps at most one read. After a               is proven, and the case with no proven pair is
      block reset or a reset of every pair no pair              stated.
      is proven and the hold does not act.
====  ==============================================  ========  ==============================================  ============================================

5.1  Registered Cache Updates, Golden Write-Backs and the Restart Rule
-----------------------------------------------------------------------

A later release changed four parts of the design: the cache writes every
invalidation and every completed fill into its valid bits one cycle after the
decision and bypasses the pending updates into the set reads, the golden file
writes corrected words back during a restore and holds a register write-back
that loses the write port, and the restart figure of section 14 leaves out
the drain cycles of verified stores waiting for the write channel. These
changes were reviewed by a reviewer who had no part in them, with the
requirements and the changed RTL and specification.

For the cache, the cases worked through were a pending invalidation with a
fill of the same set ending one cycle before, in or after the decision, two
invalidations in successive cycles, a scrubber finding and a fetch or probe
error on the same set, a pair clear and a reset with updates pending, and
lookups in F1, F2 and F3 around each of them. For the golden file they were a
held write-back across a mismatch, DRAIN, RESTORE, an initialisation and a
commit to its own register, and a restore write-back against a level drop, a
double-error cut and a pair reset, two flips in the base of the retire count
one to eight cycles after the count that starts a fold, and a scrub read
acknowledged in the cycle in which the restore level drops. The count is then
either restored with its true value, reported once as corrected, or stops the
stream as uncorrectable, and the acknowledge follows section 6.6.4. The table
below gives the faults that were shown.

The timing changes of the pair controller (a copy of its RUN flop for the
read requests and the store buffer), the store buffer, commit queue, AXI
master, arbiter and APB registers were not in main at this review. They were
read on their own branch. An APB read whose access phase a requester holds
through a block reset returned zero there instead of the reset value of
section 12.4. It was fixed on that branch, and ``regs_reset_held_read``
covers it. No other fault was found in those changes.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
M1    Single errors in three register words A, C      low       A register write-back that still waits when a   ``golden_restore_held``
      and D are scrubbed in cycles a to a+2, and a              restore stream starts lands in the stream's
      record for register B is written in a+2. The              first cycle, which reads the PC word, before
      write-back of A is held, and those of C and D             any register is read. The stream no longer
      take the port in a+3 and a+4. The level rises             waits for it (section 6.6.4).
      in a+3 (r). The held write lands in r+2 and
      the first restore word comes in r+5, where
      section 6.6.1 gives r+4 at the latest. The
      scrubber reads the golden file in DRAIN, so
      this can happen at the top.
M2    Set S holds line L0 with a bad tag, and L1 is   low       A tag finding clears every way of the set but   ``icache_scrub_tag_fill_end``
      filled into another way of S. A forced                    those that a fill slot holds. A held way is
      scrubber read of S is taken in the cycle of               still filling, so already invalid, or was
      L1's last beat, or one cycle later. L1's last             filled after the read, since a slot holds its
      row is written in the read's F2 cycle, and                way until the cycle after its last row write.
      the tag finding clears every way of S one                 The cache model of the test keeps such a line
      cycle after F3, L1 included. The next fetch               too. The window existed before the updates
      of L1 misses and fills again, where section               were registered.
      9.2 skips a way filled after the read.
M3    Under the random backpressure of the program    medium    None. The reading of section 14 stands,         ``top_target_restart_120_stores``,
      tests (seed 32, full build), pair 0 takes 206             because the requirements' AXI drain is read     ``top_target_restart_120_stores_full``
      cycles from the mismatch to the shadow                    to hold these waits in this release. The two    (known issues, recording the figure)
      release, with 60 DRAIN cycles of reads or                 tests stay as known failures that record the
      issued stores and 55 in which verified                    figure with the waits counted in, and the
      stores wait for AW behind other pairs. The                known issues list it as a weakness. The drain
      figure is 91 by the rule of section 14 and                could stop waiting for verified stores that
      146 with those waits counted (145 on seed 19,             have not reached AW, since they keep their
      rollback build). The rule was widened after               order in the store buffer.
      a result of 139 cycles, and the wait comes
      from the drain rule and the other pairs'
      writes, not from an AXI transfer of the pair.
====  ==============================================  ========  ==============================================  ============================================

5.2  AR Register and Setup Repair Margin
----------------------------------------

A later change closed the two unit layouts that missed setup. The AR register
of the AXI master now holds the arbiter's read as issued, and the burst
attributes (``len``, ``size``, ``burst``, ``cache``, ``prot``) are decoded
after it from the registered kind. The layout repairs setup with a margin. A
reviewer with no part in the change read the requirements, sections 12.3 and
12.4 of the specification, the constraints, the layout settings and scripts,
the report check and the diff. The reviewer ran lint, elaboration and a
formal comparison of the old and new AXI master, which proved every AR field
equal whenever AR valid is high and the whole AR output equal from the first
clock edge after reset. A control run that also demanded equal AR fields
during reset failed, as expected, because the fields other than valid now
show the decode of a fill while reset is asserted. Section 12.3 fixes only
valid there, so that is no fault. No simulation, synthesis or layout was run
in the review. The table below lists the findings.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
A1    The report check passes a unit run of any       low       The check fails a routed unit of more than      ``make pnr-check``
      size, while the layout notes state that                   40,000 cells.
      every run stays under the 40,000 cells of a
      unit run. The setup margin adds cells.
A2    The hold repair of the post-CTS hook runs       medium    The hook was given the setup margin in a        ``make pnr`` (AXI master hold at BC +1.6 ps,
      with no setup margin and can spend what the               trial, and the AXI master then missed hold at   setup at WC +10.9 ps)
      flow's repair built. With a 30 ps margin the              BC by 4.5 ps on its R beat outputs. The hook
      AXI master missed setup at WC by 2.1 ps on                was left as it was, and the margin is 20 ps,
      its R beat outputs, whose port budgets leave              which fits the window beside the 15 ps hold
      a window of 40 ps at BC to 159 ps at WC.                  margin.
A3    The settings table of the layout notes had no   low       Rows for the setup margin, the aspect ratio     documentation only
      row for the setup margin, and the comment of              and the core margin were added. The 30 ps
      the margin gave a figure that no run                      figure comes from the cache run of
      recorded.                                                 ``make pnr`` before the change, whose grant
                                                                path showed +20.9 ps at the global route
                                                                repair and -7.6 ps after routing.
====  ==============================================  ========  ==============================================  ============================================

The new top-level checks of every AR field (``top_ar_fields`` and its
full-build twin) and the unit checks of AR latency and of the first cycle
after reset (``axi_master_traffic``, ``axi_master_reset``) were added with
this change. ``make test`` at commit ``b94f8a9``, which held the RTL of that
change, passed 270 of 272 tests, and the two that failed are the known
failures of the known issues. The unit checks were added after that run, and
the three AXI master unit tests pass with them.

5.3  Timing Restructure of the Registers, Records, Cache and Comparator
------------------------------------------------------------------------

A later change restructured five units for timing and was meant to leave
every port as specified. The APB4 register block decodes reads from the
flop that drives PREADY and takes the address, the access checks and the
error in the setup phase. The record queue writes its entries from landing
registers, keeps its tail one-hot and splits each event counter into low and
high bits with a registered carry. The fill slots of the instruction cache
take a registered grant, the valid and PLRU bits take the pair clear from one
flop per eight sets, and the scrubber picks the syndrome and tag of each
finding from that finding's own flops. The skew stages and the result
register of the lockstep comparator clear only their control and valid bits.

A reviewer with no part in the change read the requirements, sections 10.2,
10.3, 11 and 12 of the specification, the diff of the five units and their
checkers against the released state (commit ``f308763``), and the consumers
of the comparator's retire output. The AMBA APB protocol specification was
not at hand, so its rules were taken as known in the field: PADDR, PWRITE,
PWDATA and PSTRB are driven in the setup phase and stay stable to the end of
the access phase, wait states included, and PSLVERR is sampled only in the
last cycle of the access phase. The new sentence of section 11 follows these
rules, so taking the write data in the setup phase is allowed.

Each changed unit was compared with its released version by a formal
comparison, both copies driven by the same free inputs from a reset, in
scratch harnesses that were not kept. The results are given in the table
below.

==================  ====================================================  ===============================================
Unit                Outputs compared, relaxation                          Result
==================  ====================================================  ===============================================
Record queue        head record, count and interrupt, none                equal in every cycle to a depth of 14 (bounded)
Record counters     lost count and the 15 event counters, none            equal to a depth of 20 with the counters cut to
                                                                          6 bits and the lost count to 4 bits, so that
                                                                          saturation is reached (bounded)
Register block      every output, with the reset synchronizer in front    equal to a depth of 16 (bounded). Induction of
                    and the APB4 rules above as assumptions               depth 6 did not close, so it is no proof. A
                                                                          control run without the stability rule failed
                                                                          at step 3, as expected.
Comparator          every output, the retire payload only while its       proved by induction of depth 8
                    valid bit is set
Fill slot           every output with the old state codes mapped to the   equal in the first 10 cycles (bounded)
                    Gray code, the beat count not compared in IDLE and
                    the row write payload only while valid
==================  ====================================================  ===============================================

The full-width counters were not compared, because that run had not passed
step 14 after 20 minutes and was stopped. The cache top and the scrubber were
read but not compared formally. The 55 register, cache and comparator unit
tests and the top-level tests ``top_apb_reset``, ``top_compare_clear_fence``,
``top_record_edges`` and ``top_record_saturation`` were run and passed. The
whole test list, the proofs of the repository, lint, elaboration, coverage,
mutants, synthesis and layout were not run.

The review found no fault. The table below lists the cases that were worked
through and what covers them.

====  ==============================================  ========  ==============================================  ============================================
Row   Failing case                                    Severity  Fix                                             Covered by
====  ==============================================  ========  ==============================================  ============================================
C1    An APB4 write whose PWDATA holds an illegal     none      None needed. The setup-phase decision equals    register block comparison,
      weight, and back-to-back transfers. The                   the access-phase one of the released block      ``regs_errors``, ``regs_random_3``
      check is made from PWDATA of the setup phase              under the APB4 rules. The setup flops load
      and the write from PWDATA of the access                   only in a setup cycle, so an access always
      phase. A second setup directly after an                   decodes its own setup, and PSLVERR is still
      access phase must not change the first                    driven only with PSEL, PENABLE and PREADY
      access.                                                   high.
C2    A setup phase in the last reset cycle, an       none      None needed. The ready flop follows the         ``top_apb_reset`` and its three build twins,
      access held through a reset, and a read in                synchronized reset cycle for cycle, because     ``regs_reset_held_read``, register block
      the first cycle after reset (section 12.4).               both load the first stage under the same        comparison
      The decode now takes the ready flop in place              reset, and the setup flops take no reset.
      of the synchronized reset.
C3    A counter read through APB while its carry is   none      None needed. The register view adds the carry   counter comparison, ``top_record_saturation``,
      pending, a clear acting with a hit or with a              still held. A clear loads the hits of its own   ``regs_storm``
      pending carry, and five hits of one type at               cycle and drops the carry. The full flag is
      0xFFFE.                                                   set exactly when the sum passes 0xFFFF and
                                                                then holds the counter.
C4    Events that find the queue full in the cycle    none      None needed. The drops are registered and the   counter comparison, ``top_record_edges``,
      of a clear, and drops past 255. The lost                  view shows their saturated sum in the cycle     ``top_record_storm``
      count now adds the drops one cycle late.                  after the event, as section 10.2 requires.
C5    Five sources report in one cycle with one       none      None needed. The landing map places events in   queue comparison, ``top_record_edges``,
      free place and a pop acting, and software                 source order from the one-hot tail, and the     ``regs_records``
      reads ``RECORD_W0`` in the next cycle, when               head read takes the landing register while
      the pushed record is still in the landing                 its entry is being written.
      register.
C6    A fetch of a set in the cycle after the pair    none      None needed. Every copy of the clear flop       ``icache_fence``, ``icache_reset``,
      clear, before the valid bits are written. The             loads in the same cycle, so every set clears    ``icache_invalidate_next``
      clear now runs from 16 flops.                             at the same edge as before, one cycle after
                                                                the clear. The clear cycle kills the lookup
                                                                and the set reads of the next cycle see no
                                                                valid way.
C7    A grant that meets a flush, a clear or an       none      None needed. The slot reads as FILL in the      fill slot comparison, ``icache_fence``,
      allocation in the next cycle. The slot takes              cycle after a grant met it in REQ without a     ``icache_pressure``
      the grant one cycle late.                                 clear, as the released slot did, so a flushed
                                                                slot still takes its beats, a cleared slot
                                                                goes idle and no allocation is taken.
C8    A second flagged way of one scrub finding is    none      None needed. The queued entry already holds     ``icache_scrub_two_ways``,
      raised from the queue. The syndrome and tag               only the ways still to be raised, so its        ``icache_error_ways``
      are picked by the first way of the entry.                 first way is the head way.
C9    A fence or pair clear while the skew stages     none      None needed. Each payload moves with its valid  comparator comparison,
      hold valid records, and a compare or commit               bit in the same stage, and no stage has an      ``top_compare_clear_fence``,
      in the cycles after it. The payload is no                 enable, so a valid bit set after a clear        ``top_compare_idle_payload``
      longer cleared.                                           carries the payload of its own cycle. The
                                                                commit queue, store buffer and golden file
                                                                read the retire record only with its valid
                                                                bit.
C10   A write whose PWDATA changes between its    medium    The register block registers PWDATA in the      ``top_apb_access_change`` and its three
      setup and access phases, found by the                     setup phase with the address and stores that    build twins
      black-box APB tests after the review. The                 value, so a write always stores the value it
      field check judged the setup-phase value and              was judged by.
      the write stored the access-phase one, so an
      ``ARB_WEIGHT`` holding a weight of 0 was
      stored without PSLVERR. APB4 forbids the
      change, but a register that steers the
      arbiter must never hold an illegal value.
====  ==============================================  ========  ==============================================  ============================================

Row C10 was found after the review and changes the register block again. The
comparison of the register block in the table above was made before that
change and was not repeated. The register unit tests and every ``top_apb``
test pass on the changed block, and its layout and netlist proofs are those of
the release figures.

5.4  Timing Restructure of the Read Issue Path and the Store Buffer
-------------------------------------------------------------------

A later change moved logic off late paths without changing the ports. The
read issue of the fill arbiter now carries the offer of every pair beside
a one-hot choice, and the AR register of the AXI master holds all of them.
The chosen read's ID, address and size are selected after the register, and
its burst attributes are decoded from its kind. The arbiter keeps the order
of its weighted choice in flops, and the master builds its AW and W registers
from two copies each. The store buffer drives its write request, its
device-load request and its events from flops.

A reviewer with no part in the change read the diff from the released state
(commit ``f308763``) of the package, the fill arbiter, the AXI master, the
store buffer, their checkers, their unit testbenches and the changed proofs.
The reviewer also read sections 3.3, 5, 7, 8 and 12 of the specification and
the requirements on the store buffer and the AXI master. The released and the changed units were then compared by
formal equivalence in Yosys and SymbiYosys, with both units fed the same
inputs.

* The fill arbiter and the AXI master were compared together, with every
  output port required equal in every cycle after the first reset, also
  while reset is asserted. No input was constrained. The comparison was
  proven by k-induction at depth 3, with the internal state of the two
  versions linked.
* The store buffer was compared alone, in the base and rollback builds, with
  every output required equal in every cycle after the first reset, also
  while reset is asserted. The only relaxation is the payload of the write
  request while its valid is low. The master takes that payload into its AW
  and W registers with their valid low, so a difference can show only while
  AWVALID and WVALID are low, where AXI4 gives the payload no meaning. The
  inputs keep the contract of the store buffer proof. A data request and a
  verify come only in RUN, a fence, clear or restore only outside it, a clear
  or restore only while the buffer is not busy, and a data request only while
  ``data_ready`` is high. The core also keeps rule 3 of section 3.3. Both
  builds were proven by k-induction at depth 3.

The comparisons were checked on planted faults in copies of the RTL. Eight
faults were caught (the select of the wait counts, the last-granted pair, the
AW cache select, the AR kind select, the busy mask and the held slot of the
load offer, the base step of the store flag and the event address gate). A
ninth, which assigned the AR pair number instead of ORing it, is equivalent
under the one-hot choice and showed no difference in a bounded run of depth
20. With neither the pair contract nor rule 3 the store buffer comparison
fails at step 4, on a data request and a verify presented outside RUN, which
the contract excludes. With the pair contract and without rule 3 a bounded run
found no difference in the 14 cycles after the reset cycle in either build.
It was stopped after 32 minutes while it checked the 15th, so longer
sequences are not covered without rule 3.

The changed proofs were read for weakening. The arbiter proof lost the lemmas
of the turn and slack order flops, which no longer exist, and its burst lemma
now constrains the weighted order flops. The pair lemma on the load request
flop now holds only while no load is out, because the flop stays set in the
cycle after its grant and the busy flag masks it there. New lemmas tie the
load offer flop to the request flop and the store flag to the entries. The
store buffer proof gained a check of the write request against its entry in
both directions. No assumption was added, no property on a port was removed,
and no proof mode or depth changed.

No fault was found in the change, so this subsection has no rows of findings.
The table below lists the checks that were run on the changed RTL.

==============================================  ==========================================  ===========================
Check                                           Scope                                       Result
==============================================  ==========================================  ===========================
Equivalence with the released state             fill arbiter and AXI master together,       proven (induction, depth 3)
                                                every port, no assumption
Equivalence with the released state             store buffer, base and rollback builds,     proven (induction, depth 3)
                                                with the contract given above
Equivalence without rule 3 of section 3.3       store buffer, base and rollback builds      no difference in 14 cycles
``arbiter.sby``, ``pair_held.sby``,             unchanged modes and depths                  all seven pass
``pair_ctrl.sby``, ``pair_fence.sby``,
``pair_fence_rollback.sby``,
``store_buffer.sby``,
``store_buffer_rollback.sby``
Unit tests of the arbiter, AXI master and       17 tests of the test list                   all pass
store buffer
Top and pair tests of device loads, store       14 tests of the test list                   all pass
buffer and AR contention
==============================================  ==========================================  ===========================

Synthesis, layout, coverage and the full test list were not run. The changes
of the same release to the APB registers, the fault records, the cache with
its fill and scrub units, and the comparator were not part of this review.
