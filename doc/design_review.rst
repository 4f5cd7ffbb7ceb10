Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. Table adaptation, which changed the architecture, was reviewed the same way
before its design by one reviewer who read only the requirements and the specification (rows R3). The
register-file tables, the CFR register files and the CFR excess path shared by the two stages were
reviewed the same way after their design, by one reviewer who read only the requirements, the
specification and the unit notes (rows R4). The cross terms (DR-11 to DR-13) and the 200 MHz wide
mode (DR-14 to DR-18), which changed the architecture, were each reviewed before their design by one
reviewer who read the requirements, the whole plan and the specification. Each
finding below was shown with a failing case, the plan was fixed, and the last column names the test or
run that covers it. A finding whose covering test has not landed or does not pass is marked open.

=====  ==================================================  ========  ==========================================  ===========================
Id     Failing case                                        Severity  Fix                                         Covered by
=====  ==================================================  ========  ==========================================  ===========================
DR-1   CAPTURE 0, CAPTURE 1, ALIGN 0, ... lets channel 1   high      buffer lease until SOLVE, CLEAR, FAULT, a   see below
       overwrite channel 0's buffer before its SOLVE,                new capture or LEASE_TIMEOUT; dispatch of
       and a busy slot blocks the queue                              the oldest command with a free slot
DR-2   after a rollback the next round repeats the old     high      one EP per kept version from its first      see below
       EP and falsely declares convergence                           capture, rolled-back versions never count
DR-3   a routine VERIFY after a rollback swaps the         high      a rollback empties the shadow, VERIFY       see below
       rejected bank back in                                         swaps only after a commit since the last
DR-4   CLEAR or reset leaves old float copies in the       high      identity flags on the solver copies too,    see below
       solver, so the replica target is wrong                        honoured by replica load and readback
DR-5   a capture near 4096 samples wraps the capture       high      fixed margin of 136 words, len at most      see below
       RAM and fits overwritten data                                 3960, else BAD_COMMAND
DR-6   VERIFY noise rolls back good rounds and two         high      relative VERIFY_MARGIN, rollbacks never     see below
       rollbacks meant FAULT                                         cause FAULT
DR-7   SOLVE reuses a VERIFY capture taken with a          high      versions recorded with the capture,         see below
       rolled-back bank, and SOLVE then LMS staged two               STALE_CAPTURE; never two stages staged
       candidates fitted against each other
DR-8   convergence compared EP of the identity bank with   medium    as DR-2; the one-round bring-up completes   see below
       EP after the first round                                      LMS with NOT_CONVERGED
DR-9   binary32 normal equations in plain powers miss the  high      orthogonal basis, equilibration, lambda on  see below
       1e-3 lstsq requirement                                        the unit diagonal
DR-10  three float copies per stage waste a third of the   medium    two copies mirroring the banks with a       see below
       coefficient store                                             shadow state
R2-1   after PA drift VERIFY compares a fresh EP with an   high      each candidate carries the EP of its own    see below
       old one and rejects a better commit                           capture as its baseline
R2-2   COMMIT times out while its tag is in flight, then   high      no timeout once the tag has entered, the    see below
       the swap happens and SOLVE writes the live bank               commit completes when every stage flipped
R2-3   a true delay far outside the window gives a chance  high      mean-removed normalised correlation and a   see below
       peak inside it and ALIGN returns OK                           minimum peak (ALIGN_MIN_PEAK)
R2-4   a SOLVE between COMMIT and VERIFY overwrites the    high      SOLVE and LMS test the unverified commit    see below
       bank that VERIFY must return to                               first and roll back instead of staging
R2-5   FAULT ends the lease while the channel's SOLVE      high      abort the job, end the lease only after     see below
       still replays the buffer                                      every engine has stopped
R3-1   LMS with mu = 2^-1 on a capture at full scale       medium    mu exponent at least 4 (BAD_COMMAND         see below
       diverges through the update delay, overflows and              below); LMS ends with SINGULAR and writes
       stages an all-zero table                                      nothing when the adapted table is not
                                                                     finite or leaves the 18-bit range
R3-2   a committed table whose output cannot be aligned    medium    VERIFY rolls an unverified commit back      see below
       makes VERIFY end with ALIGN_RANGE and stays on air            when its recapture ends with ALIGN_RANGE
R3-3   a SINGULAR SOLVE is and is not a convergence test,  low       SINGULAR records the EP of the active       see below
       depending on the note read                                    version and never runs the test
R3-4   the convergence test has no binary32 formula, so a  low       d = fma(EP(v-1), -1, EP(v)), \|d\| below    see below
       near-threshold difference is undefined                        CONV_THRESHOLD
R3-5   the VERIFY paragraph leaves out VERIFY_FLOOR        low       VERIFY refers to the one rise rule          see below
R3-6   an LMS aborted in its table writes changes the      low       the exception is stated with what the       see below
       shadow, against "a failed command changes no                  shadow window reads until CLEAR
       coefficients"
R4-1   a CFR stage in traffic gets its first PULSE_DATA    medium    each stage keeps a record of its 63 taps;   see below
       write after reset; the flag clears and the next               the identity flag clears three cycles
       peak is shaped by taps never written since                    after the write that completes it, and
       power-up                                                      reset empties it
R4-2   the CFR and actuator notes give the 64 x 64         low       the CFR note names both figures: library    see below
       register file two different areas                             area 229.3 um², footprint 234.1 um²
DR-11  pairing B written while the SOLVE of pairing A      high      the SOLVE copies the pairing at dispatch    see below
       waits or runs: R mixes the columns of both and A's            and uses only the copy; PAIRING writes
       coefficients are staged under B                               with a SOLVE of the channel queued or
                                                                     running complete with PSLVERR
DR-12  with l = −1 the bank flips when the tag reaches     medium    bank and pairing taken at the output        see below
       the look-ahead head, so u(T − 1) already uses the             sample, one behind the look-ahead; u(T)
       new bank                                                      is the first new output in every build
DR-13  the cross-term structure was attributed to the      medium    the specification defines the structure as  open, see below
       reference documents, which treat neither memory               the block's own and cites the generalized
       nor cross terms, and the plan held that the                   memory polynomial paper by its title. The
       requirements' PA needs no cross terms, although               cross terms are measured on the
       the predistorter fits its inverse and so puts the             requirements' PA, on one with a filter
       filter ahead of the nonlinearity                              on each side of the TWT and on one whose
                                                                     supply line gives it envelope memory
DR-14  wide pair, W = 1, samples 0.9, 0.5, 0.8, 0.3,       high      in wide mode the pair's two excess paths    see below
       0.7, 0.2: peaks at 0, 2 and 4 all ask the even                are assigned by stage (lane 2k to stage 1,
       lane's shared excess path on successive beats,                lane 2k+1 to stage 2), each serving one
       so a peak loses its excess                                    request per beat from either lane
DR-15  wide pair, COMMIT at=sample:1001 then a gap         high      the tag goes on the beat T/2 rounded down;  see below
       longer than WAIT_TIMEOUT: the COMMIT hangs, or                for odd T the even lane swaps in the next
       times out with the odd lane already swapped                   cycle, valid or gap, and the timeout stops
                                                                     at the tagged beat
DR-16  CAPTURE of a wide pair then of a narrow channel:    medium    new output orx_wide; a change of orx_sel,   see below
       nothing tells the receiver to change rate, and                of orx_wide or a mode change of the
       after a mode change the same orx_sel skips the                selected pair is a switch with orx_en low
       settling                                                      for a cycle, then the settling time
DR-17  a mode change keeps CFR detector and generator      medium    an accepted change returns both lanes'      see below
       state, so the first wide samples are compared                 sample path to the state reset leaves; the
       with the old lane's history                                   combined sequence starts from zero history
DR-18  a reset of a wide pair on air with lane 2k+1's      low       the interface requires lane 2k+1's tvalid   see below
       tvalid tied low zeroes every odd output until                 and tdd_tx_on to equal lane 2k's while a
       firmware rewrites WIDE_MODE                                   wide carrier runs, so a reset pair passes
                                                                     the combined stream through
=====  ==================================================  ========  ==========================================  ===========================

Covering tests
--------------

The test names are those of ``dv/top`` unless a bench is named. Results of the last run are in the
README.

* DR-1: test_adapt.test_four_channels_interleaved, test_adapt.test_lease_timeout, test_commands.test_busy_channel_does_not_block.
* DR-2: test_adapt.test_rollback_rules, control bench test_convergence.
* DR-3: test_adapt.test_rollback_rules, control bench test_bringup_and_rollback.
* DR-4: test_sample_swap.clear_restores_identity, solve bench window identity; CLEAR and re-bring-up in test_recovery.
* DR-5: test_adapt.test_longest_capture.
* DR-6: test_table_adapt_long.test_tracking_rounds (ten tracking rounds of LMS, COMMIT and VERIFY with no FAULT, then a
  worse table rolled back at the next sample), control bench test_table_flow; polynomial rounds in test_recovery.
* DR-7: test_adapt.test_rollback_rules (STALE_CAPTURE), control bench test_bringup_and_rollback.
* DR-8: test_adapt.test_three_rounds, control bench test_convergence.
* DR-9: solve bench ila_matches_lstsq and single_tone_is_singular at K M = 15 and 28.
* DR-10: make synth area report (coefficient store macro).
* R2-1: test_review_cases.verify_after_pa_drift.
* R2-2: test_adapt.test_commit_tag_in_flight_at_timeout.
* R2-3: test_capture.test_alignment_lags, obs bench delay far outside the window.
* R2-4: test_adapt.test_rollback_rules (the SOLVE gate).
* R2-5: test_fault_recovery (all four tests), solve bench abort tests, test_adapt.test_fault_during_solve.
* R3-1: control bench test_lms_mu_range, test_lms.test_refusals (mu exponents 0 to 3), solve bench
  lms_divergence_is_singular and lms_range_edges, control bench test_lms_singular.
* R3-2: control bench test_verify_align_range.
* R3-3: control bench test_lms_singular (an LMS that ends SINGULAR in POLY, TABLE and TRACKING);
  test_singular_solve.singular_after_verified_commit (a SOLVE that ends SINGULAR after verifying a commit).
* R3-4: control bench test_convergence (its solver model applies the binary32 formula).
* R3-5: control bench test_verify_floor, solve bench rise tests with VERIFY_FLOOR.
* R3-6: solve bench abort in the table writes; test_lms.test_lms_meets_commands (trip during LMS);
  test_table_abort.lms_trip_in_table_writes (trips in the table writes and in the store writes).
* R4-1: CFR bench test_pulse_written_under_traffic, with the checker assertions on the written-tap record.
* R4-2: make synth-units area report of hdp_cfr against the macro footprint.
* DR-11: test_pairing.pairing_held_for_solve, test_pairing.pairing_bad_command, and the fit check at
  equal conditioning in test_pairing.pairing_zero_at_dr11_condition, pairing_pushed_at_dr11_condition
  and pairing_well_scaled.
* DR-12: test_cross_terms.every_pairing_swaps, pairing_only_swap, clear_with_cross_terms and
  reset_during_cross_swap, with every_pairing_swaps, reset_during_cross_swap and build_latency in the
  benches of ``dv/params`` up to (1, 7, 4, 64, 4). The bank-swap proof ``bank_swap`` task ``mpoly_cross``
  (k-induction at M = 2, C = 2) states atomicity on the output sample with tables and pairing.
* DR-13: test_xterm_memory_long.test_xterm_memory_aclr (the supply-line PA, whose envelope memory the
  two terms model), test_xterm_adapt_long.test_xterm_table_aclr and test_xterm_table_aclr_prefilter (ACLR
  with and without cross terms against the float model of the same structure),
  test_xterm_adapt.test_xterm_three_rounds (the same after three polynomial rounds),
  test_xterm_adapt.test_solve_matches_lstsq (lstsq with cross terms enabled). All five pass. On the
  requirements' and prefilter PAs the terms gain 0.9 to 1.3 dB (1.2 to 1.5 dB in the model), inside the 1.5 dB tolerance, so only the
  supply-line comparison tells a fitted cross term from an empty one by its ACLR.
* DR-14: CFR bench test_cfr_wide.test_wide_successive_even_peaks (both stages at once, with the
  checker's one-request-per-beat assertion), test_wide_cfr.wide_cfr_successive_even_peaks at the top.
* DR-15: test_wide_control.wide_commit_odd_t_long_gap (COMMIT at an odd T through APB, then a gap
  longer than WAIT_TIMEOUT), test_wide_swap.wide_swap_even_odd, wide_swap_odd_then_gap_each_stage and
  wide_swap_last_index (T = 2^32 − 1), wide_reset_during_swap; control bench test_ingress_wide and
  test_wide.test_wide_commit_tags; the bank-swap proof of a wide transmitter (``bank_swap_wide``).
* DR-16: test_wide_capture.wide_narrow_alternating and capture_after_mode_change; cap bench
  test_switch_rule.
* DR-17: test_wide_control.wide_mode_flush and wide_mode_change_zero_history; CFR bench
  test_cfr_wide.test_wide_flush; pair bench flush_restarts_pair.
* DR-18: test_wide_sample.wide_reset_on_air.
