..
   ============================================================================
   test_plan.rst : tests, cover points and the cases they must reach
   ============================================================================

==========================
Melun-DCLS Test Plan
==========================

1  Method
=========

Every test is self-checking and runs in the simulator from ``make test``. Its
expected values come from a reference model written from the Interface
Specification, or from an independent implementation, never from the design.
A test prints ``PASS`` as its last line or ends with an error, and a cycle
watchdog fails it when it hangs. Tests run with assertions on, on fixed seeds,
with backpressure and errors, and some from a random initial state. A test
that fails stays in the suite and is listed with its reason in the
known-issues list.

Unit tests cover the hardest units on their own. Top-level tests run the
test programs on the cores' commit logs and compare the verified retire
stream, the AXI traffic and the fault records with the reference model. Proofs
run from ``make formal`` and the protocol models from ``make model``.

Status *exists* means the test is written. Status *planned* means it is still
to be written, and *rollback* or *scrubber* marks a test of a build that does
not exist yet.

2  Unit Tests
=============

The table below lists the unit tests.

==============================  ===========================================================  ========
Test                            Checks                                                       Status
==============================  ===========================================================  ========
``secded``                      encoder and decoder against a bit-serial reference, every    exists
                                single and double flip, tag parity
``ram``, ``ram_random_init``    wrapper ports, read latency and the simulation backdoor      exists
``icache_stream``               random fetch streams over a random image, set conflicts      exists
``icache_fill_errors``          SLVERR and DECERR on demand fills, refetches and             exists
                                prefetches, with their tokens
``icache_flips``                single, double and tag flips while streams run               exists
``icache_pressure``             both fill slots busy, replay queue full                      exists
``icache_mixed``                streams with flips and fill errors together                  exists
``icache_tag_other_way``        tag parity error in one way while another way hits           exists
``icache_filling_error``        error in a line still filling while a second fetch arrives   exists
                                for the same set
``icache_refetch_slverr``       a refetch that returns SLVERR                                exists
``icache_refetch_bad_again``    a refetch whose row goes bad again                           exists
``icache_fill_vs_fetch``        fill row writes meeting fetch reads                          exists
``icache_device``               device-region fetch, prefetch at the region edge             exists
``icache_fence``                fence with a fill waiting for its grant and a granted fill   exists
``icache_reset``                reset in mid-traffic, fetch in the first cycle after it      exists
``icache_latency``              hit latency and single-bit error to corrected word           exists
``icache_scrub``                scrub port: sweep, errors, forced read and fetch on one set  exists
``pair_lockstep_cmp``           compare delay, channel mask and latch                        exists
``pair_commit_queue``           record order, instruction cut by a mismatch, drain           exists
``pair_store_buffer``           order, full buffer, write errors, loads behind stores,       exists
                                fences
``pair_ctrl``                   state sequence and timing of section 6.3                     exists
``pair_random``                 random programs on two core models and a bus model           exists
``pair_r1``, ``pair_r2``,       review rows R1, R2 and R4 and the mismatch sequence timing   exists
``pair_r4``, ``pair_timing``
``pair_fenced``                 overdraw fence and software pair reset                       exists
``pair_store_full_stall``       three back-to-back stores into a full buffer, fault while    planned
                                the third waits (model counterexample 6)
``pair_replay_slot_pc``         two-record instruction whose final record goes with a        planned
                                device load, slot PC equals the load's (counterexample 5)
``arbiter_random``              random requests, weights and takes against a model           exists
``arbiter_r7``                  weights 4, 1, 1, 1 with three pairs starting together        exists
``arbiter_storm``               all eight slots requested within three cycles, pair 0        exists
                                demoted
``arbiter_refill``              refill timing                                                exists
``arbiter_reset``               reset in mid-traffic                                         exists
``axi_master_traffic``          AXI forms, interleaved R beats, write order, backpressure    exists
``axi_master_rate``             one AR per cycle, request to AR in one cycle                 exists
``axi_master_reset``            reset in mid-traffic                                         exists
``regs_*``                      reset values, map, PSLVERR cases, records, interrupts,       exists
                                storm isolation, random traffic, C header
``golden_fold``                 back-to-back commits across folds, flips in base and delta   rollback
==============================  ===========================================================  ========

3  Top-Level Tests
==================

The table below lists the top-level tests.

========================================  =====================================================  ========
Test                                      Checks                                                 Status
========================================  =====================================================  ========
``top_program_pair0``                     each program alone on pair 0                           exists
``top_program_all``                       the four programs on the four pairs at once            exists
``top_bitflip``                           programs while data and tag bits are flipped           exists
``top_reset_block``                       block reset in mid-traffic, then a rerun               exists
``top_reset_pair``                        pair 2 reset in mid-traffic, pairs 0, 1 and 3 run on   exists
``top_mismatch``                          forced shadow mismatches on a record and a store       exists
``top_first_cycle_after_reset``           an access on every port in the first cycle after       planned
                                          each reset
``top_random_init``                       programs from a random initial state                   planned
``top_tag_parity_other_way_hits``         corner case 1 at the top                               planned
``top_fill_error_second_fetch``           corner case 2 at the top                               planned
``top_mismatch_write_burst``              corner case 3                                          planned
``top_second_error_drain``                corner case 4 in the base build                        planned
``top_refetch_slverr``                    corner case 5, SLVERR                                  planned
``top_refetch_bad_again``                 corner case 5, bad data again                          planned
``top_r1_clean_store_after_mismatch``     R1, counterexample 1                                   planned
``top_r2_fence_device_load``              R2, counterexample 2                                   planned
``top_r2_fence_fill_waiting``             R2, fill slot waiting behind other pairs               planned
``top_r4_third_record_mismatch``          R4                                                     planned
``top_r6_storm``                          R6, all eight slots requested within three cycles      planned
``top_store_buffer_full``                 S1, counterexample 6                                   planned
``top_mismatch_restart_clean``            counterexample 7                                       planned
``top_target_corrected_32``               target of 32 cycles                                    planned
``top_target_storm_victims``              targets of 90% and 48 cycles                           planned
``top_r3_device_load_slverr``             R3, counterexample 3                                   rollback
``top_r5_golden_double_restore``          R5                                                     rollback
``top_rollback_after_reset``              S3                                                     rollback
``top_replay_trap_at_load``               S4, counterexample 4                                   rollback
``top_replay_after_multi_record``         counterexample 5                                       rollback
``top_second_error_rollback``             corner case 4 in the rollback build                    rollback
``top_target_restart_120``                target of 120 cycles                                   rollback
``top_scrub_same_set``                    corner case 6 at the top                               scrubber
``top_scrub_sweep_busy``                  R9, sweep time with the fetch port busy                scrubber
========================================  =====================================================  ========

4  Proofs and Models
====================

The table below lists the proofs and protocol models.

=================================  ==========================================================  ======
Run                                Checks                                                      Status
=================================  ==========================================================  ======
SECDED and parity proofs           every single and double flip flagged, trees equal a         exists
                                   bit-serial reference
instruction cache proof            no response from a line with a detected error is good       exists
store buffer proof                 no unverified store on the write port                       exists
pair fence proof                   a fenced pair requests no new read                          exists
arbiter proof                      four-grant bound, no grant outside RUN, store order         exists
``message.m``                      replay, store release and ordering, message level           exists
``pipeline.m``                     compare, commit and store pipeline, cycle level             exists
=================================  ==========================================================  ======

5  Corner Cases
===============

The table below maps the corner cases of the requirements to their tests.

===  ==========================================================  ==============================================
No.  Corner case                                                 Tests
===  ==========================================================  ==============================================
1    tag parity error in one way while another way hits          ``icache_tag_other_way``,
                                                                 ``top_tag_parity_other_way_hits``
2    error in a line still filling while a second fetch          ``icache_filling_error``,
     arrives for the same set                                    ``top_fill_error_second_fetch``
3    mismatch in the middle of a write burst                     ``top_mismatch_write_burst``: stores held on
                                                                 AW and W by backpressure when the mismatch
                                                                 latches, each verified store written once
4    second error during rollback                                ``top_second_error_drain``,
                                                                 ``top_second_error_rollback``, ``message.m``
5    refetch that returns SLVERR or bad data again               ``icache_refetch_slverr``,
                                                                 ``icache_refetch_bad_again``,
                                                                 ``top_refetch_slverr``, ``top_refetch_bad_again``
6    scrubber and fetch on the same set in the same cycle        ``icache_scrub``, ``top_scrub_same_set``
===  ==========================================================  ==============================================

6  Review Rows
==============

The table below maps each row of the design review to its tests.

=====  ==============================================================================
Row    Tests
=====  ==============================================================================
R1     ``pair_r1``, ``pair_lockstep_cmp``, ``top_r1_clean_store_after_mismatch``,
       ``message.m``
R2     ``pair_r2``, ``pair_store_buffer``, ``icache_fence``, pair fence proof,
       ``top_r2_fence_device_load``, ``top_r2_fence_fill_waiting``, both models
R3     ``top_r3_device_load_slverr``, ``message.m``
R4     ``pair_r4``, ``pair_commit_queue``, ``top_r4_third_record_mismatch``
R5     ``top_r5_golden_double_restore``
R6     ``arbiter_storm``, ``top_r6_storm``, ``top_target_storm_victims``
R7     ``arbiter_r7``, arbiter proof
R8     synthesis timing of the golden file, ``golden_fold``
R9     ``top_scrub_sweep_busy``
S1     ``pair_store_full_stall``, ``top_store_buffer_full``, ``pipeline.m``
S2     ``icache_device``, ``top_program_pair0`` (device-register program)
S3     ``top_rollback_after_reset``
S4     ``top_replay_trap_at_load``, ``message.m``
S5     ``icache_fill_errors``, ``top_r6_storm``
S6     ``icache_tag_other_way``, ``top_tag_parity_other_way_hits``
=====  ==============================================================================

7  Model Counterexamples
========================

Each counterexample that the protocol models produced becomes a test. The
table below gives the stimulus and the expected result.

===  ====================================  =======================================================  ==================================
No.  Counterexample                        Stimulus and expected result                             Test
===  ====================================  =======================================================  ==================================
1    clean compare after a mismatch        shadow fault on a record, the next instruction compares  ``top_r1_clean_store_after_mismatch``
     commits a younger instruction         clean, the retire stream still equals the log
2    drain waits for a device load that    the L2 holds a store's write response, the device load   ``top_r2_fence_device_load``
     needs RUN                             behind it is verified, then a shadow fault on the fetch
                                           channel; the pair drains, restarts and reads the device
                                           once per run
3    replay without the error status       device load answered with SLVERR, mismatch before its    ``top_r3_device_load_slverr``
                                           record commits, the replayed load is flagged and not
                                           read again
4    trap at the load's PC frees the       device load issued, mismatch on its record, fetch error  ``top_replay_trap_at_load``
     slot                                  at the load's PC after the restore; the pair ends in
                                           HELD with one bus read
5    slot records a stale PC               two-record instruction whose final record goes with a    ``pair_replay_slot_pc``,
                                           device load, older stores answered at once; the slot     ``top_replay_after_multi_record``
                                           holds the load's PC, and a mismatch before the load's
                                           record commits gives one bus read
6    store waiting for a full buffer is    three back-to-back stores, the L2 holds the first write  ``pair_store_full_stall``,
     never written                         response, shadow fault while the third waits; every      ``top_store_buffer_full``
                                           store is written exactly once
7    stale shadow outputs after a short    forced mismatch with nothing to drain; exactly one       ``top_mismatch_restart_clean``
     reset                                 ``EVT_MISMATCH`` per injected fault, and the pair runs
                                           on
===  ====================================  =======================================================  ==================================

8  Cover Points
===============

The coverage run must reach every cover point below, in unit or top-level
tests.

====  ==================================================================================
No.   Cover point
====  ==================================================================================
C1    fetch hits accepted in consecutive cycles, and ``fetch_ready`` low for each reason
      of section 4.1
C2    tag parity error in each way, with and without a hit in another way
C3    single and double data error in each way
C4    fill error on each beat position, for a demand fill, an error refetch and a
      prefetch
C5    demand fetch and prefetch into the device region
C6    both fill slots busy with a third miss waiting, and two misses to one line
C7    store buffer full with a store waiting, and a device load waiting for an older
      store's write response
C8    mismatch on each channel alone and on two or more channels at once
C9    fence with a fill waiting for its grant, a granted fill, an issued device load,
      an unissued device load and a verified store
C10   every transition of the pair state table that the build has
C11   overdraw to FENCED, two token takes in one cycle, demotion and promotion
C12   arbiter override taken, and every weight from 1 to 4
C13   record queue full with lost records, five events of one pair in one cycle, a pop
      and a push in one cycle, a counter at saturation
C14   every PSLVERR cause of section 11
C15   R beats of different IDs interleaved, AWREADY and WREADY in different cycles
C16   block reset and pair reset in mid-traffic, and an access in the first cycle after
      each
====  ==================================================================================
