..
   ============================================================================
   test_plan.rst : tests, cover points and the cases they must reach
   ============================================================================

==========================
Melun-DCLS Test Plan
==========================

1  Method
=========

Every test is self-checking and runs in the simulator. Its expected values
come from a reference model written from the Interface Specification, or from
an independent implementation, never from the design. A test prints ``PASS``
as its last line or ends with an error, and a cycle watchdog fails it when it
hangs. Tests run with assertions on, on fixed seeds, with backpressure and
errors, and some from a random initial state.

Unit tests cover the hardest units on their own. Top-level tests run the
test programs on the cores' commit logs and compare the verified retire
stream, the AXI traffic and the fault records with the reference model.
``make test`` runs every test of ``dv/tests.list``. Proofs run from ``make formal`` and the
protocol models from ``make model``. The design review names the tests that
cover each of its rows.

A test is marked *exists* when it is written, *known issue* when it is
written and fails today (section 7), and *planned* when it is still to be
written. *Rollback* and *scrubber* mark a test of a build that does not exist
yet.

2  Unit Tests
=============

The table below lists the unit tests.

==================================  =========================================================  ===========
Test                                Checks                                                     Status
==================================  =========================================================  ===========
``secded``                          encoder and decoder against a bit-serial reference, every  exists
                                    single and double flip, tag parity
``ram``, ``ram_random_init``        wrapper ports, read latency and the simulation backdoor    exists
``icache_smoke``,                   bring-up of the cache, the second run from a random        exists
``icache_smoke_2``                  initial state
``icache_stream``,                  random fetch streams over a random image with set          exists
``icache_stream_random_init``       conflicts, also from a random initial state
``icache_stream_foreign``           the same with device-load beats on R, which the cache      exists
                                    must ignore
``icache_fill_errors``              SLVERR and DECERR on demand fills, refetches and           exists
                                    prefetches, with their tokens
``icache_flips``,                   single, double and tag flips while streams run             exists
``icache_flips_random_init``
``icache_flips_filling``,           flips while streams run, also in lines that are still      exists
``icache_flips_filling_2``,         filling
``icache_flips_filling_init``
``icache_pressure``                 both fill slots busy, replay queue full                    exists
``icache_mixed``                    streams with flips and fill errors together                exists
``icache_tag_other_way``            tag parity error in one way while another way hits         exists
``icache_filling_error``            error in a line still filling while a second fetch         exists
                                    arrives for the same set
``icache_parity_inflight``          tag parity error in a set whose other line is still        exists
                                    filling, found by a younger fetch of the filling line
``icache_refetch_slverr``           a refetch that returns SLVERR                              exists
``icache_refetch_bad_again``        a refetch whose row goes bad again                         exists
``icache_same_way``                 data error refetch into the way that the other slot is     exists
                                    filling in another set
``icache_fill_vs_fetch``            fill row writes meeting fetch reads                        exists
``icache_ready_wait``               the oldest fetch waits for its fill while the next one is  exists
                                    presented
``icache_device``                   device-region fetch, prefetch at the region edge           exists
``icache_device_parity``            device-region fetch whose set holds a bad tag              exists
``icache_fence``                    fence with a fill waiting for its grant and a granted      exists
                                    fill
``icache_reset``                    reset in mid-traffic, fetch in the first cycle after it    exists
``icache_latency``                  hit latency and single-bit error to corrected word         exists
``icache_scrub``                    scrubber port: sweep, errors, forced read and fetch on     exists
                                    one set
``icache_scrub_stream``,            forced and unforced scrubber reads among fetch streams     exists
``icache_scrub_stream_2``,          and flips
``icache_scrub_stream_init``
``icache_forced_scrub``             forced scrubber reads placed across the row writes of a    exists
                                    demand fill and its prefetch
``icache_scrub_then_fetch_tag``,    a tag or data fault found by the scrubber and a fetch of   exists
``icache_scrub_then_fetch_data``    the same word close to it, reported once, refetched only
                                    when the fetch reports it
``icache_scrub_two_ways``           bad words in two ways of one row, one scrubber read        exists
``icache_invalidate_next``,         data and tag parity errors found by a fetch or by a        exists
``icache_invalidate_next_2``        forced scrubber read, each followed up to six cycles
                                    later by a fetch of the same word, of the other half line
                                    or of another line of the set, or by a forced scrubber
                                    read of the row, also while a prefetch into the set
                                    lands. A fetch accepted after the invalidating read is
                                    answered only from a refill that started after it, with
                                    the memory word. The fault is reported once, also by
                                    fetches of the set's lines made afterwards.
``icache_scrub_tag_fill_end``       a forced scrubber read finding a bad tag, in the cycle of  exists
                                    one of the beats of a fill to another way of the set or
                                    one cycle after the last, and a fetch of the new line
``scrubber_interval_1``,            row and golden order, forced reads, sweep bound and event  exists
``scrubber_interval_64``,           merge against models of the cache and golden file, in
``scrubber_interval_large``         both builds, at N = 1, 64 and 65535
``scrubber_busy``                   sweep time with the fetch port busy in every cycle equals  exists
                                    the bound of section 9.1, at N = 1 and 64
``scrubber_findings``               findings at both ends of the rows and of the golden        exists
                                    words, none lost or merged into one cycle
``scrubber_clear``,                 pair clear in the rows, the cache drain and the golden     exists
``scrubber_pause``,                 scan, pauses in the golden scan, block reset with a read
``scrubber_reset``                  acknowledged in the first cycle after it
``scrubber_random``,                random interval, load, findings, clears, pauses and        exists
``scrubber_random_2``,              resets on three seeds
``scrubber_random_3``
``pair_lockstep_cmp``               compare delay, channel mask and latch                      exists
``pair_commit_queue``               record order, instruction cut by a mismatch, drain         exists
``pair_store_buffer``,              order, full buffer, write errors, loads behind stores and  exists
``pair_store_buffer_init``          fences, a dropped device load with verified stores behind
                                    it, EXOKAY load answers, also from a random initial state
``pair_ctrl``                       state sequence and timing against a model of the pair      exists
                                    controller
``pair_store_buffer_rollback``,     rollback build: restarted loads answered from the replay   exists
``pair_store_buffer_rollback_2``    slot with data and error flag, diverging loads, commits
                                    at the slot's PC before the answer, ``irq_defer``
``pair_ctrl_rollback``,             rollback build against a golden file stub: restore of the  exists
``pair_ctrl_rollback_2``            reset state, rollback timing, retry limit and window
                                    (K = 0 included), golden single and double errors, event
                                    order, HELD, software reset in RESTORE, status pulses
``pair_mismatch_timing``            the cycles of section 6.3 of the specification with        exists
                                    nothing to drain
``pair_r1_clean_store``             review row R1, a clean store in the cycle after a          exists
                                    mismatching record
``pair_r2_load_behind_store``       review row R2, a fetch mismatch while a device load waits  exists
                                    for a store's write response
``pair_r4_cut_record``              review row R4, a four-record instruction cut at its third  exists
                                    record
``pair_fenced``                     overdraw to FENCED, no request while fenced, software      exists
                                    pair reset with HOLD, release
``pair_drain_last_beat``            review row P1, a mismatch drain whose last fill fails on   exists
                                    its last beat with the bucket empty ends in FENCED, one
                                    ``EVT_TOKEN_FENCE`` in the cycle after the overdraw
``pair_sw_reset_drain``             review row P2, an overdraw in the drain of a software      exists
                                    pair reset, the pair ends in RUN with a full bucket
``pair_sw_reset_same_cycle``        review row P3, software pair reset, mismatch and overdraw  exists
                                    in one cycle, ``EVT_TOKEN_FENCE`` one cycle behind
                                    ``EVT_MISMATCH``, the pair ends in RUN
``pair_fenced_clear``               review row P4, overdraw in RUN, FENCED without a pair      exists
                                    clear, the bucket stays empty until the software pair
                                    reset
``pair_load_in_mismatch_cycle``     review row P5, a mismatch latched in each cycle around a   exists
                                    device load's request, no read granted from the latch
                                    cycle, the device read once per run
``pair_fill_in_mismatch_cycle``     review row P6, a fill waiting for its grant when the       exists
                                    mismatch latches, no grant from the latch cycle
``pair_load_resp``                  review row P7, device loads answered OKAY, EXOKAY, SLVERR  exists
                                    and DECERR, only the last two with the error flag and
                                    ``EVT_LOAD_ERROR``
``pair_random``,                    random programs on two core models and a bus model with    exists
``pair_random_2``,                  two faults of random kind, on three seeds and from a
``pair_random_3``,                  random initial state
``pair_random_init``
``pair_store_full_stall``           counterexample 6 at the pair: twelve back-to-back stores   exists
                                    behind held write responses, eight taken and the ninth
                                    waiting with its record held back, a shadow fault on the
                                    waiting store, the eight written once in the first run
``pair_load_beside_record``         a device load presented beside the final record of the     exists
                                    instruction before it while eight verified stores fill
                                    the buffer behind held write responses (rule 3 of section
                                    3.3 of the specification). The load waits unchanged with
                                    no record beside it, is accepted only after a write
                                    response frees an entry and is read once after the
                                    eighth. Its response reaches each core once, the shadow
                                    core two cycles after the main, and the trace and writes
                                    equal the program
``pair_random_beside``              ``pair_random`` with device loads beside the final record  exists
                                    of the instruction before them, 3 % loads and write
                                    responses up to 600 cycles late, so that some of these
                                    loads wait for a full buffer
``arbiter_random``                  random requests, weights and takes against a model, from   exists
                                    a random initial state
``arbiter_r7``                      weights 4, 1, 1, 1 with three pairs starting together      exists
``arbiter_storm``                   all eight slots requested within three cycles, pair 0      exists
                                    demoted
``arbiter_refill``                  refill timing, no refill from an overdraw to the pair      exists
                                    clear
``arbiter_reset``                   reset in mid-traffic                                       exists
``arbiter_proven``                  rule L1, one read in flight for a failed unproven pair     exists
                                    while another is proven, proof and failure lost at the
                                    pair clear
``arbiter_held_turn``               review row L2, a held pair at the round-robin turn while   exists
                                    three pairs request, another pair granted in that cycle
``arbiter_healthy_after_clear``     review row L3, a healthy pair after its pair clear asks    exists
                                    for a second fill while its first is in flight, at most
                                    three grants to others
``token_bucket_depth``              review row P8, depth lowered below the spent count and     exists
                                    raised back, against a spent-count model
``token_bucket_random``             the same model with random takes, clears, refill periods   exists
                                    and depth changes that do not go below the spent count
``axi_master_traffic``              AR of each fill slot and device load size of every pair,   exists
                                    in the cycle after its issue, interleaved R beats, write
                                    order, backpressure, clean fills with EXOKAY beats, from
                                    a random initial state
``axi_master_rate``                 one store per cycle                                        exists
``axi_master_reset``                reset in mid-traffic, the first with an AR waiting, no AR  exists
                                    and no read taken in the first cycle after reset
``regs_reset_values``               reset value of every register                              exists
``regs_map``                        read and write paths of every register                     exists
``regs_errors``                     every PSLVERR cause                                        exists
``regs_records``                    record order, pops, lost count and counters                exists
``regs_interrupts``                 interrupt levels and their timing                          exists
``regs_reset_traffic``              reset in mid-traffic                                       exists
``regs_reset_held_read``            a read whose access phase a requester holds through a      exists
                                    block reset reads the reset value when PREADY rises
``regs_storm``                      event storm on pair 0, the other pairs' records and        exists
                                    counters kept
``regs_random_1``,                  random APB and event traffic against a model, the first    exists
``regs_random_2``,                  two from a random initial state, the third with 20000
``regs_random_3``                   transfers
``regs_header``                     C register header against the register map                 exists
``golden_init``                     values after the block reset and after each                exists
                                    initialisation pulse, 64 cycles, unusable flag cleared,
                                    no scrub acknowledge meanwhile
``golden_burst``,                   commits on consecutive cycles across many folds, restore   exists
``golden_burst_2``                  with writes, a fold or a scrub write-back in flight,
                                    first word within four cycles
``golden_count_carry``              retire count across the carries between 16-bit chunks      exists
                                    and across 2^64
``golden_count_flips``              flips in the base and the delta while records arrive on    exists
                                    every cycle, corrected by folds and counts and reported
                                    once
``golden_flips``                    single and double flips in a register, a CSR, the PC, the  exists
                                    base and the delta, corrected words and reports, stream
                                    stopped at a double error, a single error reported by one
                                    restore and written back so the next restore finds the
                                    word clean
``golden_scrub_single``             scrub write-back of single errors in every kind of word,   exists
                                    and a walk of all 81 words one per cycle
``golden_scrub_cancel``             commits to the scrubbed word from one cycle before to two  exists
                                    cycles after the acknowledge
``golden_scrub_port``               register write-back that meets one to six commits to       exists
                                    other registers waits and lands, or is cancelled by a
                                    commit to its own register
``golden_restore_held``             a held register write-back and scrub write-backs in the    exists
                                    two cycles after the rise of the restore level, and the
                                    first restore word by r+4
``golden_count_fold_double``        two flips in the base one to eight cycles after the count  exists
                                    that starts a fold, the count restored with its true
                                    value or the stream stopped as uncorrectable
``golden_scrub_double``             double errors found by the scrubber, unusable until the    exists
                                    next initialisation
``golden_cut``                      restore cut by the level at a random word, then streamed   exists
                                    again from target 0, with single errors in the last word
                                    sent and the two behind it, reported and written back
                                    only when sent
``golden_reset``                    block reset in mid-restore and mid-initialisation, with    exists
                                    restore, scrub and initialisation requests in the first
                                    cycle after it
``golden_random``,                  random commits, scrubs, restores and initialisations,      exists
``golden_random_init``              the second from a random initial state
==================================  =========================================================  ===========

3  Top-Level Tests
==================

The table below lists the top-level tests. The scoreboard checks every run
against the commit logs, the reset and lockstep rules and the ready signals in
the first cycle of RUN, and each read address against the fetch or device load
it serves, in addition to the checks named.

========================================  ========================================================  ========
Test                                      Checks                                                    Status
========================================  ========================================================  ========
``top_program_detector_seq``,             each program alone on pair 0, reset register values, no   exists
``top_program_compress``,                 event on any pair
``top_program_cache_thrash``,
``top_program_device_regs``
``top_program_all``                       the four programs on the four pairs at once               exists
``top_program_all_quiet``                 the same with the plain L2 latency and no backpressure    exists
``top_random_init``                       ``top_program_all`` from a random initial state           exists
``top_bitflip_pair0``                     one program on pair 0 while data and tag bits are         exists
                                          flipped in the lines being fetched
``top_bitflip``                           the same with the four programs                           exists
``top_reset_block``                       block reset in mid-traffic, APB access in the first       exists
                                          cycle after it, then a rerun
``top_reset_pair``                        software reset of pair 2 in mid-program while pairs 0, 1  exists
                                          and 3 run on
``top_random_init_reset_pair``            ``top_reset_pair`` from a random initial state            exists
``top_mismatch``                          forced shadow mismatches on a record and a store, one     exists
                                          event each, clean rerun
``top_fill_error``                        first demand fill of pair 0 fails on its critical beat,   exists
                                          the fetch is answered with the error flag, a software
                                          pair reset reruns the program
``top_tag_parity_other_way_hits``         corner case 1                                             exists
``top_fill_error_second_fetch``           corner case 2                                             exists
``top_mismatch_write_burst``              corner case 3                                             exists
``top_refetch_slverr``                    corner case 5, SLVERR                                     exists
``top_refetch_bad_again``                 corner case 5, bad data again                             exists
``top_r1_clean_store_after_mismatch``     R1, counterexample 1                                      exists
``top_r2_fence_device_load``              R2, counterexample 2                                      exists
``top_r2_fence_fill_waiting``             R2, fill slot waiting behind other pairs                  exists
``top_r3_device_load_slverr``             R3 as far as the base build goes, the load read once and  exists
                                          answered with the error flag, no token. The replay from
                                          the slot (counterexample 3) is added in the rollback
                                          build.
``top_r6_storm``,                         R6 under rule L1: no pair prefetches before one of its    exists
``top_r6_storm_full``                     own fills ended clean, and every victim fill within 48
                                          cycles. The original premise, eight slots within three
                                          cycles, cannot occur at cold start since L1.
``top_s2_device_prefetch``                S2, code in the last line below the device region. A      exists
                                          loop in an unrelated line proves the pair first, because
                                          an unproven pair makes no prefetch since L1.
``top_s5_failed_prefetch_no_token``       S5, failed prefetches far beyond the bucket depth         exists
``top_s6_tag_parity_token``               S6, one error refetch and one token per invalidated set   exists
``top_target_hit_latency``                target of 3 cycles at one fetch per cycle                 exists
``top_target_corrected_32``               target of 32 cycles                                       exists
``top_target_storm``,                     targets of 90% and 48 cycles, in the base, full and       exists
``top_target_storm_full``,                rollback builds
``top_target_storm_rollback``
``top_first_cycle_after_reset``,          in each build, a block reset, a software pair reset and   exists
``top_first_cycle_after_reset_rollback``  a mismatch of one pair. The first cycle out of block
``top_first_cycle_after_reset_scrubber``  reset takes an APB access with no wait state and has
``top_first_cycle_after_reset_full``      RREADY and BREADY high. The first cycle of every RUN
                                          takes the main core's fetch with ``data_ready`` high,
                                          and an APB access starts in it.
``top_second_error_drain``,               corner case 4 in the base build: a second mismatch, or a  exists
``top_second_error_drain_fill``           fill that fails on its first beat, while the pair drains
                                          after a mismatch. One ``EVT_MISMATCH``, one restart, the
                                          failed fill ends inside the drain with its event, and
                                          the bucket is full after the pair clear.
``top_mismatch_restart_clean``,           counterexample 7: six mismatches of a resident loop with  exists
``top_mismatch_restart_clean_rollback``   nothing to drain. Each restart has the shortest timing
                                          of sections 6.3 and 6.5, and one ``EVT_MISMATCH`` is
                                          counted for each fault.
``top_rbreview_r3_replay_slverr``         R3, counterexample 3: a device load answered SLVERR and   exists
                                          a fetch mismatch while it is on the bus. The replay is
                                          answered from the slot with the error flag, with one bus
                                          read and one ``EVT_LOAD_ERROR`` in all.
``top_rbreview_r4_third_record``          R4, a mismatch on the third record of a four-record       exists
                                          trap. The trap's records reach the verified stream once
                                          and in order after the restart, and the CSR slots are
                                          restored.
``top_rbreview_r5_golden_double``,        R5, a double-bit flip in a CSR slot word as the restore   exists
``top_rbreview_r5_golden_double_full``    starts. The stream stops before that word and the pair
                                          ends in HELD with ``EVT_GOLDEN_DOUBLE`` and
                                          ``EVT_HELD``. After a pair reset both cores start at
                                          the boot address with the reset state.
``top_rbreview_r8_retire_count``,         R8, four rollbacks after back-to-back commits, one in     exists
``top_rbreview_r8_retire_count_full``     each phase of the fold. The restored count equals the
                                          records committed, and single flips in the base word
                                          and the delta are corrected with one
                                          ``EVT_GOLDEN_SINGLE`` each.
``top_rbreview_s3_reset_state``           S3, a mismatch on the first record after a block reset    exists
                                          and after a pair reset with a new boot address restores
                                          the reset state, and one a few records later the logged
                                          state.
``top_rbreview_s4_replay_slot``           S4, two rollbacks to one device load. Both replays are    exists
                                          answered from the slot, which only the load's commit
                                          frees. ``irq_defer`` is low in the first run, high in
                                          each replay and low from t+4 after the load's record.
``top_rbreview_s4_trap_at_load``          S4, counterexample 4: after a rollback to a device load   exists
                                          its fetch fails and the core traps at its PC. The pair
                                          ends in HELD with one bus read.
``top_rbreview_replay_multi_record``      counterexample 5, a device load issued while the four     exists
                                          records before it still leave the commit queue, one bus
                                          read after a rollback
``top_rbreview_replay_diverge``           replayed device loads with a new address and with a new   exists
                                          size. ``EVT_REPLAY_DIVERGE`` carries the new address,
                                          and each new load is read once.
``top_rbreview_write_burst``              corner case 3 in the rollback build: stores before the    exists
                                          faulty one written once before the restart, none after
                                          it before its re-execution, then each once
``top_rbreview_second_<kind>_<state>``    corner case 4 in the rollback build, a second mismatch,   exists
                                          golden single or double flip or fill error in DRAIN or
                                          RESTORE. One ``EVT_MISMATCH``, a corrected word with its
                                          event, HELD for a double flip, and a failed fill that
                                          ends inside the drain. The golden flips in DRAIN also
                                          run in the full build (``_full``).
``top_store_buffer_full``,                S1, counterexample 6: twelve stores back to back while    exists
``top_store_buffer_full_base``            the L2 holds every write response, the ninth waits for
                                          the full buffer and its shadow copy differs. The eight
                                          buffered stores are written once before the restart,
                                          and the rollback restores the state before the waiting
                                          store, which is then written once. The base build reruns
                                          the program and writes every store once more.
``top_load_beside_record_base``,          rule 3 of section 3.3 of the Interface Specification:     exists
``top_load_beside_record_full``,          the core presents each device load of ``device_regs``
``top_load_beside_record_rollback``,      beside the final record of the instruction before it.
``top_load_beside_record_busy``,          The L2 lets one write response through per core stall,
``top_load_beside_record_busy_full``      so the status load of each of the 12 rounds waits beside
                                          its record with ``data_ready`` low. No assertion fires,
                                          the streams equal the log, and at least 12 loads wait
                                          and 12 are taken beside a record. ``_busy`` adds random
                                          backpressure.
``top_ar_fields``                         AR channel of section 8 of the Interface Specification.   exists
                                          Each pair runs its own code, entering 32 fresh lines in
                                          either half and ending each round with a device load of
                                          1, 2, 4 or 8 bytes in a lane of its own. ARREADY is high
                                          in 25% to 75% of the cycles. Every pair must issue fills
                                          with both fill IDs, fills from the upper half line,
                                          device reads of every size and one read per device load,
                                          and wait for ARREADY on fills and device reads.
``top_ar_fields_full``                    the same in the full build                                exists
``top_ar_contention``,                    AR grants of sections 7 and 8 of the Interface            exists
``top_ar_contention_rollback``,           Specification while four pairs fill and read the device
``top_ar_contention_scrubber``,           with ARREADY held for long stretches, refused in the
``top_ar_contention_full``                first cycle of many offers, and R beats delayed. A read
                                          follows every cycle in which the AR register was free
                                          and a read was known to wait, the round-robin order at
                                          weight 1, the four-grant bound, at most two grants in a
                                          row against three waiting pairs, weight 4 acting, device
                                          load before fill, a demoted pair only with no read in
                                          flight and no pair waiting, and every fetched line read
                                          once clean. After each block reset AR stays low until
                                          pair 0's read four cycles after its release, and a read
                                          held on AR drops at the reset assertion.
``top_ar_fence_<build>``                  A pair fenced by a software reset or a mismatch from one  exists
                                          cycle before the expected grant of its waiting read to
                                          three after, with ARREADY held so that its next read
                                          waits on AR across the fence. No read of a pair leaves
                                          outside RUN, and every AR of the other pairs carries its
                                          own ID, address and attributes.
``top_ar_backpressure_<build>``           Every AR field checked against a model of each pair's     exists
                                          waiting reads while ARREADY is refused at random and held
                                          long enough that all four pairs miss at once, with device
                                          loads, fills and prefetches mixed and every R beat routed
                                          to its own pair.
``top_ar_storm_<build>``                  Every read of pair 0 fails on its first beat and its      exists
                                          shadow faults at random, while pairs 1 to 3 run their
                                          programs. Every fill of the other pairs from a fresh miss
                                          is granted within the four-grant bound.
``top_apb_reset``,                        APB accesses set up in the cycles before and after the    exists
``top_apb_reset_rollback``,               block leaves reset and back to back after them, against
``top_apb_reset_scrubber``,               a register model with every PSLVERR cause. PREADY is low
``top_apb_reset_full``                    exactly in reset, PRDATA is zero outside a read access
                                          phase, ``PAIR_CTRL.HOLD`` written in RESET holds the
                                          pair and its clear releases it in the specified cycle,
                                          and block resets asserted in the access phase of a read
                                          and a write give the reset value and let the write act.
``top_apb_back_to_back_<build>``          back-to-back transfers with no idle cycle, each write     exists
                                          of a global or pair register followed by a read of it,
                                          ``PAIR_CTRL`` resets, holds and clears with
                                          ``PAIR_STATUS`` read right after, checked against an own
                                          model of the register map and the idle pair states
``top_apb_strobes_<build>``               every address of the map read and written with every      exists
                                          PSTRB pattern, misaligned addresses, the unmapped gaps
                                          and everything from 0x200 up, and illegal field values,
                                          with PSLVERR and PRDATA checked in every access
``top_apb_access_change_<build>``         PADDR, PWDATA, PSTRB or PWRITE changed in the access      exists
                                          phase of a transfer, which must act as its setup phase
                                          says. The register block's hold assertions are off in
                                          this test.
``top_apb_fault_traffic_<build>``         status, record and counter reads back to back across      exists
                                          mismatch events of idle pairs, pops and clears with a
                                          read right after, refused pops, restores, HELD and its
                                          pair reset. Every cycle of ``irq_error_o`` and
                                          ``irq_fatal_o`` equals the model.
``top_mismatch_storm``,                   a mismatch storm in pair 0, a few records after every     exists
``top_mismatch_storm_full``,              release, so that the pair reaches HELD every fourth
``top_mismatch_storm_busy``,              mismatch and is reset by software, while pairs 1 to 3
``top_mismatch_storm_busy_full``,         run programs. On plain L2 timing each victim keeps 90%
``top_mismatch_storm_busy_device``,       of its throughput and every fill within 48 cycles.
``top_mismatch_storm_busy_stores_full``   Under random backpressure the victims run their programs
                                          to the end against their commit logs, with no event.
                                          The last two run the storm on the device and store
                                          programs (``+STORM_PROGRAM``), with faults on every
                                          channel.
``top_scrub_reset_restore``               full build at N = 1: 24 rollbacks, each cut by a          known issue
                                          software pair reset at a random word of its restore. No
                                          scrub read is acknowledged by the golden file during a
                                          restore or an initialisation (its bound checker), and
                                          every reset ends in RUN.
``top_scrub_reset_drain``                 the same with each pair reset written up to six cycles    exists
                                          after the fence, in DRAIN (``+CUT_DRAIN``)
``top_golden_flip_storm``,                single flips in x register words every 50 to 300 cycles   exists
``top_golden_flip_storm_full``            while every record writes an x register, and a rollback
                                          every 150 to 300 records, at N = 1 in the full build.
                                          Every restore holds the logged state, each flip is
                                          reported at most once and none as a double error.
``top_golden_reset_writeback``            full build at N = 1: a loop that writes x1 to x4 in       exists
                                          every record, single flips in the other x register
                                          words, each followed by a software pair reset up to 700
                                          cycles later, while scrub write-backs wait for the write
                                          port. Every restore after a reset holds the reset state.
``top_golden_writeback``,                 single flips in an f register word and a CSR slot word    exists
``top_golden_writeback_full``             that no commit rewrites, then two rollbacks. The first
                                          restore reports each word once, the second restores
                                          both with their logged value and no event. In the full
                                          build the flips are made as the first restore starts,
                                          and the later sweeps find nothing.
``top_rollback_programs_1``,              the four programs with eight shadow faults per pair on    exists
``top_rollback_programs_2``,              the fetch, data and retire channels, the first one of
``top_rollback_programs_quiet``,          a program with device loads on a load record. Each
``top_rollback_programs_full``            fault gives one mismatch event, one rollback and one
                                          restart figure, and RECOVERY counts them. The verified
                                          stream, the stores and the device reads continue across
                                          each rollback, every store written and every device
                                          load read exactly once.
``top_rollback_programs_bitflip``,        the same while cache data and tag bits are flipped        exists
``top_rollback_programs_bitflip_full``
``top_target_restart_120``,               target of 120 cycles: fourteen faults per pair on the     exists
``top_target_restart_120_full``           plain L2 timing, with and without bus traffic in the
                                          drain, ``restart worst N cycles`` in the log
``top_target_restart_120_busy``,          the same target under the random backpressure of the      exists
``top_target_restart_120_busy_full``      program tests, with verified stores waiting for AW or W
                                          in some drains, counted as AXI drain
``top_target_restart_120_stores``,        the busy runs of seeds 19 and 32 with the drain waits     fails
``top_target_restart_120_stores_full``    of verified stores counted in the figure
``top_rollback_retry_limit``              four faults on one instruction: retry count 1 to 3,       exists
                                          then HELD with ``irq_fatal_o`` and ``EVT_HELD``, the
                                          other pairs run on, and a pair reset reruns the program
``top_rollback_retry_window``             K = 8: faults K records apart keep the retry count at     exists
                                          1, faults K - 1 apart reach HELD
``top_rollback_block_reset_drain``,       block or pair reset of one pair in DRAIN, RESTORE or      exists
``top_rollback_block_reset_restore``,     HELD while the others run, an APB access and a fetch
``top_rollback_block_reset_held``,        in the first cycle after, reruns from the start
``top_rollback_pair_reset_drain``,
``top_rollback_pair_reset_restore``,
``top_rollback_pair_reset_held``
``top_rollback_csr_restore``              instructions of one to four CSR records, faults on        exists
                                          every record part, CSR slots checked at each restore
``top_scrub_sweep_busy``,                 R9, sweep time with the fetch port busy in every cycle    exists
``top_scrub_sweep_busy_full``             and with fills in flight, at N = 64 and 1, against the
                                          times of the specification, and at most N fetches
                                          accepted back to back outside the golden scan
``top_scrub_same_set``,                   corner case 6 at the top: a forced read against a fetch   exists
``top_scrub_same_set_full``               of the same set, for a clean set, a data error and a tag
                                          error, each with and without a refill of the set in
                                          flight, one report each and no token for a scrub finding
``top_scrub_findings``,                   flips in lines that no fetch touches, also in two ways    exists
``top_scrub_findings_full``               of one row: found within one sweep, record fields, the
                                          line or set invalidated and fetched again, no token
``top_scrub_reset``,                      block reset and six pair resets in mid-sweep at N = 1,    exists
``top_scrub_reset_full``                  an access in the first cycle after each, the sweep count
                                          kept by a pair reset and the next sweep within its time
``top_scrub_golden_single``               golden single flips corrected by the scrubber, no second  exists
                                          report and the logged state at the rollback after each
``top_scrub_golden_double``               golden double flip: unusable, ``irq_fatal_o``, HELD at    exists
                                          the next mismatch, usable again after a pair reset
``top_scrub_golden_race``                 commits to a scrubbed golden word at chosen distances     exists
                                          from its read, the commit wins and the restore holds it
``top_scrub_restart_120``                 rollbacks at every phase of the sweep at N = 1, restart   exists
                                          within 120 cycles while the golden scan pauses
``top_compare_idle_payload``,             the four programs while both cores of every pair put      exists
``top_compare_idle_payload_rollback``     different random values on every field of a channel
                                          whose valid is low, in RUN and in reset, with planned
                                          faults and a software pair reset. Only the planned
                                          faults mismatch, and each fences in its cycle.
``top_compare_clear_fence``,              a fetch mismatch on the shadow's first output after a     exists
``top_compare_clear_fence_rollback``,     block reset, a restart or rollback and a pair reset
``top_compare_clear_fence_full``          latches in the third RUN cycle and fences in the fourth.
                                          Of mismatches latched from a-1 to a+3 around a pair
                                          reset written in access phase a, only those up to a+1
                                          raise an event. Several channels in one compare give one
                                          mask, and later differences are not compared.
``top_record_edges``,                     pops and counter clears one cycle before, in and after a  exists
``top_record_edges_rollback``             mismatch event with a full queue, register reads in the
                                          event cycle and the next, commands on one pair in
                                          another pair's event cycle, records and counts kept over
                                          a pair reset, and a data error refetch that overdraws in
                                          cycle o with a mismatch latched in o-1, o or o+1.
``top_record_storm``,                     store errors, failed prefetches, data and tag errors      exists
``top_record_storm_rollback``             and, in the rollback build, mismatches of one pair, some
                                          placed in one cycle, while pops, reads and clears run.
                                          Every record, status and counter read and every cycle of
                                          ``irq_error_o`` equal a reference of the record queues
                                          and counters.
``top_record_saturation``                 65,541 failing stores: the store error counter reads      exists
                                          65,534, stays at 65,535, clears and counts again. The
                                          lost count stops at 255 and the first four records stay.
``top_record_carry_sweep_<build>``        failing stores of one pair take the store error counter   exists
                                          from zero across every power of two up to 32,768 and on
                                          to 65,535, and the lost count across every power of two
                                          up to 128 and on to 255. The register is read in every
                                          cycle from two before to three after each crossing
                                          shows. Every read and every cycle of ``irq_error_o``
                                          equal a separate model of the fault unit.
``top_record_clear_meets_<build>``        counter clears acting one cycle before, in, and one and   exists
                                          two cycles after the cycle in which a pair's store error
                                          count reaches each power of two up to 32,768, on every
                                          pair, and clears and pops in the cycle of a record push,
                                          a lost event and a pop on a full queue. Every command
                                          must meet its event in the planned cycle, and the reads
                                          around it equal the same model.
``top_record_storm_all_<build>``          all four pairs raise store errors and failed prefetches   exists
                                          with full queues while random reads, pops and clears run
                                          on every pair. At 40 points a fetch mismatch is placed
                                          on every running pair in one cycle, with one pair's
                                          store error in that cycle and, on half of them, a pop or
                                          a clear of that pair acting there. Reads and both
                                          interrupt lines equal the same model in every cycle.
``top_program_all_<build>``,              four-build matrix: the program, random initial state,     exists
``top_program_all_quiet_<build>``,        pair reset, fill error, bit-flip, tag parity and target
``top_random_init_<build>``,              tests rerun with build rollback, scrubber and full. The
``top_reset_pair_<build>``,               scrubber builds run ``scrub_bitflip`` and
``top_fill_error_<build>``,               ``scrub_hit_latency``, which accept a finding by the
``top_bitflip_<build>``,                  scrubber and the one-cycle gap of a forced read.
``top_target_hit_latency_<build>``,       ``top_s6_tag_parity_token`` runs in the rollback build
``top_target_corrected_32_<build>``,      only, since the scrubber may find its flips first.
``top_tag_parity_other_way_<build>``,
``top_s6_tag_parity_token_rollback``
========================================  ========================================================  ========

4  Proofs and Models
====================

Every proof runs in SymbiYosys by k-induction, so it holds at any depth,
except the two golden file proofs, which are bounded. The table below lists
the proofs with the depth of their base case or bound, and the protocol
models, which search every reachable state.

======================  ==========================================================  =============  ======
Run                     Checks                                                      Method, depth  Status
======================  ==========================================================  =============  ======
``secded.sby``          SECDED decoder flags every single and double flip, encoder  induction, 2   exists
                        and decoder equal a bit-serial reference
``parity.sby``          tag parity tree equals a bit-serial reference               induction, 1   exists
``icache.sby``          no word read with a nonzero syndrome is answered as good,   induction, 6   exists
                        a line completed by a fill is valid in the next cycle
``store_buffer.sby``    no unverified store on the write port, a device load is     induction, 4   exists
                        requested only in RUN and never once a mismatch has
                        latched, a verified load at the head is dropped in one
                        cycle outside RUN
``pair_fence.sby``      a pair out of RUN, fenced ones included, requests no read   induction, 24  exists
                        and holds its cores in reset, shadow inputs equal the main
                        inputs two cycles late, no drain ends with a token take in
                        flight, the pair clear comes only with RESET
``store_buffer_``       the rules of ``store_buffer.sby`` in the rollback build,    induction, 4   exists
``rollback.sby``        and no device read while the replay slot holds a load or
                        answers one
``pair_fence_``         the rules of ``pair_fence.sby`` in the rollback build,      induction, 24  exists
``rollback.sby``        with the golden file's outputs left free
``arbiter.sby``         four-grant bound for any legal weights, no grant outside    induction, 6   exists
                        RUN, a demoted pair granted only with no read in flight,
                        store order and write lanes
``replay.sby``          rollback build: once a device load is read on AR, no        induction, 8   exists
                        device load is read, itself included, until its
                        instruction commits, a restarted load that differs raises
                        its event, or the pair is cleared. After a rollback the
                        commit counts only once the slot has answered.
``replay_cover.sby``    the replay proof is not vacuous: the slot answers after     cover, 24      exists
                        one and after two rollbacks, the load's instruction
                        commits, and a restarted load that differs is read
``golden_stream.sby``   golden file with 4 register rows and 2 CSR slots, up to     bounded, 20    exists
                        two flipped bits in every word written: restore targets
                        leave in order from 0, each once, ``last`` only on the
                        count, a double error is reported for the next target
                        in order and no word follows it, and with the level
                        held a stream ends at most 4 cycles plus one cycle per
                        word after the rise
``golden_value.sby``    golden file with 2 register rows and 1 CSR slot, one        bounded, 11    exists
                        upset of one bit in the trace: every register file write
                        and every PC or CSR write-back carries the last
                        committed value of its word, every restored word, the
                        count included, equals the last committed value of its
                        target, and the rules of ``golden_stream.sby`` hold
``pair_ctrl.sby``       rollback build controller with its inputs free, but the     induction, 8   exists
                        golden stream, which ends by cycle 84 of RESTORE: a
                        mismatch drain ends in HELD exactly at the fourth mismatch
                        with fewer than K commits in RUN between them (against a
                        reference count), or with the golden state unusable or a
                        replay slot fault, and every other drain end follows the
                        transition table, a golden double error in RESTORE ends it
                        in HELD, HELD and FENCED release and command nothing and
                        are left only by a software pair reset, RESTORE lasts at
                        most 85 cycles and ends in RUN or HELD unless a software
                        pair reset cuts it
``pair_held.sby``       rollback build pair with the outputs of the cache and the   induction, 12  exists
                        golden file free: in HELD and FENCED no read request, no
                        write, both cores in reset with closed ports, no restore
                        word to the main core
``scrubber.sby``        full build scrubber at 4 rows and 3 golden words: a sweep   induction, 8   exists
                        ends within 4 x (N + 1) + 3 + 5 cycles plus its delay
                        cycles (section 9.1) for any N from 1, any fetch traffic,
                        clears, pauses and golden acknowledges, and the golden
                        request rises exactly when the scan opens. The cache is
                        assumed to refuse a forced read only with a scrub event in
                        the next cycle, which the scrubber checker asserts.
``scrubber_rows.sby``   the same in the scrubber build, with the bound 4 x (N + 1)  induction, 8   exists
``message.m``           replay, store release and ordering at message level         full search    exists
``pipeline.m``          compare, commit and store pipeline, cycle by cycle          full search    exists
======================  ==========================================================  =============  ======

The golden file proofs hold the register file in flops and use an encoder that
flips the chosen bits of every word it produces, which stands for an upset of
the stored word after its write. The flip pattern is shared by the words
written in one cycle. Committed values and the reset vector are one of two
constants that differ in every bit, because free 64-bit data made each step
take minutes in the solver. The retire count, the flip positions and every
control input stay free. Each property is also a concurrent assertion of
``rtl/mln_golden_file_checker.sv``, at full size, in every test that has a
golden file.

The replay proof runs on the store buffer alone. It assumes only what the
specification gives at the buffer's inputs: the pair states of section 6.2
(RUN entered from RESTORE and left with a fence, a restore or pair clear only
after the drain), the core rules of section 3.3 (requests only when ready, one
device load at a time) and an L2 that answers only reads and writes it was
given. The cover run must reach each of its traces within 24 cycles.
``mln_store_buffer_checker`` asserts the same two rules in every simulation of
the rollback build (``a_device_load_once`` and ``a_device_load_held``).

5  Corner Cases
===============

The table below maps the corner cases of the requirements to their tests.

===  ======================================  ==========================================================
No.  Corner case                             Tests
===  ======================================  ==========================================================
1    tag parity error in one way while       ``icache_tag_other_way``,
     another way hits                        ``top_tag_parity_other_way_hits``
2    error in a line still filling while a   ``icache_filling_error``, ``icache_flips_filling``,
     second fetch arrives for the same set   ``icache_parity_inflight``,
                                             ``top_fill_error_second_fetch``
3    mismatch in the middle of a write       ``top_mismatch_write_burst``, with verified stores held on
     burst                                   AW and W by backpressure when the mismatch latches, each
                                             written once, ``top_rbreview_write_burst``
4    second error during rollback            ``message.m``, ``top_second_error_drain``,
                                             ``top_rbreview_second_<kind>_<state>``
5    refetch that returns SLVERR or bad      ``icache_refetch_slverr``, ``icache_refetch_bad_again``,
     data again                              ``top_refetch_slverr``, ``top_refetch_bad_again``
6    scrubber and fetch on the same set in   ``icache_scrub`` and ``icache_scrub_then_fetch_tag``,
     the same cycle                          ``top_scrub_same_set``, ``top_scrub_same_set_full``
===  ======================================  ==========================================================

6  Model Counterexamples
========================

Each counterexample that the protocol models produced becomes a test. The
table below gives the stimulus and the expected result.

===  ==============================  ================================================  ========================================
No.  Counterexample                  Stimulus and expected result                      Tests
===  ==============================  ================================================  ========================================
1    clean compare after a mismatch  shadow fault on a record, the next instruction    ``pair_r1_clean_store``,
     commits a younger instruction   compares clean, the retire stream still equals    ``top_r1_clean_store_after_mismatch``
                                     the log
2    drain waits for a device load   the L2 holds a store's write response, the        ``pair_r2_load_behind_store``,
     that needs RUN                  device load behind it is verified, then a shadow  ``top_r2_fence_device_load``
                                     fault on the fetch channel. The pair drains,
                                     restarts and reads the device once per run.
3    replay without the error        device load answered with SLVERR, mismatch        ``top_r3_device_load_slverr``,
     status                          before its record commits, the replayed load is   ``top_rbreview_r3_replay_slverr``
                                     flagged and not read again
4    trap at the load's PC frees     device load issued, mismatch on its record,       ``top_rbreview_s4_trap_at_load``
     the slot                        fetch error at the load's PC after the restore.
                                     The pair ends in HELD with one bus read.
5    slot records a stale PC         two-record instruction whose final record goes    ``top_rbreview_replay_multi_record``
                                     with a device load, older stores answered at
                                     once. The slot holds the load's PC, and a
                                     mismatch before the load's record commits gives
                                     one bus read.
6    store waiting for a full        three back-to-back stores, the L2 holds the       ``pair_store_full_stall``,
     buffer is never written         first write response, shadow fault while the      ``top_store_buffer_full``
                                     third waits. Every store is written exactly
                                     once.
7    stale shadow outputs after a    forced mismatch with nothing to drain. Exactly    ``pair_random``, ``top_mismatch``,
     short reset                     one ``EVT_MISMATCH`` per injected fault, and the  ``top_mismatch_restart_clean``
                                     pair runs on.
===  ==============================  ================================================  ========================================

Counterexample 5 is a fault in how the pair feeds the compared record to the
replay slot. The pair testbench is built without the golden file and cannot
roll back, so the case is tested at the top only.

7  Known Issues
===============

A test listed in ``dv/known_fail.list`` stays in the suite, and ``make test``
reports it without failing. The table below lists it.

=========================================  =====================================================
Test                                       Reason
=========================================  =====================================================
``top_target_restart_120_stores``,         the restart figure with the drain cycles counted in
``top_target_restart_120_stores_full``     which verified stores wait for AW or W behind other
                                           pairs' writes, which section 14 of the specification
                                           leaves out as AXI drain (145 and 146 cycles)
``top_apb_back_to_back``,                  pass in the simulator and fail in the Verilator
``top_apb_strobes``,                       coverage build on the requester rule that PENABLE is
``top_apb_access_change``,                 high only with PSEL, 25 ns after the start, for a
``top_apb_fault_traffic`` and their        cause not yet diagnosed
rollback, scrubber and full twins
=========================================  =====================================================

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
C17   overdraw in RUN, in the drain of a mismatch and in the drain of a software pair
      reset, and a software pair reset, a mismatch and an overdraw in one cycle
C18   bucket depth lowered to the spent count or below and raised back, and a take while
      the lowered depth leaves no token
C19   a restore cut by a golden double error
C20   a mismatch drain that ends in HELD with the retry count at its limit
C21   a retry count cleared in RUN by the retry window
C22   a device load answered from the replay slot
C23   a golden scrub write-back cancelled by a commit to its word
C24   a golden double error found by a sweep
====  ==================================================================================

9  Netlist Tests and Equivalence
================================

The equivalence checker proves each routed netlist of the unit-by-unit layout
and the synthesized netlist of the full top equal to the RTL. The reference
is read from ``rtl/mln_dcls_top.f`` with the macro define and the parameters
of the synthesis run, and the macros are compared at their pins. Only a
completed proof passes. A difference, no answer within the budget of 1800 s,
or a missing netlist fails the target.

The synthesized netlist of the full top (default parameters) also runs three
top-level tests in the simulator with the PDK's cell models, without timing.
Every flop and memory starts at x, since the simulation is four-state and no
random start state is set. The fake SRAM and register-file macros are
simulated by the models in ``dv/gate/``, which hold the read data while the
macro is idle or writes, as the RAM wrappers expect. The testbench of
``dv/top`` is reused with ``MLN_TB_NO_BACKDOOR`` and without the bound
checkers, so the tests drive and observe the ports only, and check the retire
stream, the AXI traffic and the registers against the reference model as in
the RTL runs. A check of the wrapper in ``dv/gate/`` fails a run when a
control output is unknown in any cycle after the block reset ends. It covers
``rst_n``, ``fetch_ready``, ``data_ready``, ``irq_defer`` and the response and
restore valids of every core, the trace valids, AW, W and AR valid, B and R
ready, PREADY, PSLVERR, ``irq_error_o`` and ``irq_fatal_o``.

The table below lists the runs.

=============================  ======================================================  ===============  ======
Run                            Checks                                                  Target           Status
=============================  ======================================================  ===============  ======
equivalence of each routed     routed netlist of each layout run equals its RTL unit   ``make equiv``   exists
unit
equivalence of the top         synthesized netlist of the full top equals the RTL,     ``make           exists
                               with the control rule off, and every clock and clear    equiv-top``
                               pin is reached through buffers and inverters only
netlist ``program_all``        the four programs on the four pairs (seed 5), and the   ``make gate``    exists
                               x check
netlist ``rollback_programs``  the four programs with shadow faults and rollbacks      ``make gate``    exists
                               (seed 44), and the x check
netlist ``reset_pair``         a software reset of pair 2 in mid-program (seed 10),    ``make gate``    exists
                               and the x check
netlist without reset          the netlist's reset is held released from time zero,    ``make gate``    exists
                               and the x check must report unknown outputs, so the
                               check can fail
=============================  ======================================================  ===============  ======

9.1  Results
------------

The table below gives the results of this release. Every run was made in a
clean clone of commit ``97e252c``, which holds the RTL and the synthesis and
layout inputs of this release. Run times are wall-clock times on the shared
eight-core machine under load, with two threads for each proof, and vary by
a factor of two between runs.

=============================  =======================  ==============  ========  =====================================
Run                            Netlist                  Cells           Run time  Result
=============================  =======================  ==============  ========  =====================================
equivalence of the top         full top, synthesized    197,073 and 72  184 s     proved, control rule off, every clock
                                                        macros                    and clear pin traced
equivalence, routed            ``mln_icache``           34,098          9 s       proved
                                                        and 16 macros
equivalence, routed            ``mln_golden_file``      15,385          5 s       proved
                                                        and 2 macros
equivalence, routed            ``mln_fault_unit``       31,041          14 s      proved
equivalence, routed            ``mln_store_buffer``     9,966           7 s       proved
equivalence, routed            ``mln_lockstep_cmp``     8,765           2 s       proved
equivalence, routed            ``mln_commit_queue``     7,043           4 s       proved
equivalence, routed            ``mln_axi_master``       6,316           3 s       proved
equivalence, routed            ``mln_fill_arbiter``     2,407           2 s       proved
equivalence, routed            ``mln_pair_ctrl``        735             2 s       proved
equivalence, routed            ``mln_scrubber``         575             2 s       proved
netlist ``program_all``        full top, synthesized    197,145 and 72  21 s      passed, 42,096 cycles, 42,230 checked
                                                        macros                    for unknown outputs
netlist ``rollback_programs``  as above                 as above        22 s      passed, 33 rollbacks, 43,796 cycles
                                                                                  checked
netlist ``reset_pair``         as above                 as above        32 s      passed, 60,604 cycles checked
netlist without reset          as above                 as above        5 s       passed, unknown outputs reported in
                                                                                  all 1,993 cycles checked
=============================  =======================  ==============  ========  =====================================

The routed netlists are those of the ten layout runs of this release
(``make pnr``), proved by ``make equiv`` one at a time.
The logic of ``mln_pair`` and of the top outside these units (the shadow delay
lines, the port gating and the reset synchronizer) is in no layout run, and
only the proof of the synthesized top covers it.

The full top's proof runs with the control rule off. Its reset synchronizer
keeps three equal copies of the last stage (``mln_reset_sync``), and the
checker finds no partner of its own for the flop that drives the clears, so it
stops with no answer when the rule is on. Pulses on the clears of the top are
therefore not checked by that proof. In their place, ``make equiv-top`` traces
every clock and clear pin of the netlist back through buffers and inverters
(``scripts/netlist_controls.py``) and fails unless each clock pin reaches
``clk_i`` and each clear pin reaches ``rst_ni``, a constant, or a flop that
only ``rst_ni`` clears. On this release all 45,451 clock pins reach ``clk_i``,
22,196 clear pins reach ``u_reset_sync.last_q``, 4 reach ``rst_ni`` and the
rest are tied. The unit proofs keep the rule, since no unit holds the
synchronizer.

Two probes showed that these checks can fail. An inverter at a trace output
of the top's netlist replaced by a buffer made ``program_all`` fail on its
first verified record, and an AND gate of the routed ``mln_scrubber`` replaced
by an OR gate made its proof end with exit 1 (not equivalent). The probes were
run by hand and are not part of the targets.

``make gate`` takes about five minutes with the synthesis run of the top, so
it is not part of ``make ci``. ``make equiv`` and ``make equiv-top`` are not
part of it either.
