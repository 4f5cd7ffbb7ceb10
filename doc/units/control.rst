Sequencer and registers
=======================

``hdp_regs`` is the APB4 slave of the block and ``hdp_seq`` runs the adaptation commands that firmware
pushes through it. The two meet at ``hdp_cmd_if``: pushes and completion pops go one way, live channel
status and snapshot pulses the other. Everything here is control logic. No sample passes through it.

Sequencer
---------

The sequencer is built from these parts.

================  ===================================================================================
Module            Function
================  ===================================================================================
hdp_seq_queue     16-entry command queue, kept packed with the oldest entry at index 0
hdp_seq_slot      one per channel: the running command and the adaptation state of the channel
hdp_seq_check     dispatch checks of a slot's command, in the order of the specification
hdp_seq_lease     capture buffer lease, its round-robin grant and timeout, and the buffer tag
hdp_seq_engine    one per engine (capture, alignment, solver): round-robin grant from request to done
hdp_seq_compl     completion FIFO and the order in which finished slots write it
hdp_seq_rr        round-robin pick shared by the lease and the engine grants
hdp_fifo          first-word-fall-through FIFO on the register-file wrapper
================  ===================================================================================

Dispatch
~~~~~~~~

Every cycle the queue marks each entry whose slot is free and takes the lowest marked index, so the
oldest eligible command leaves and the entries above it shift down. A push in the same cycle lands
behind the shifted entries. A command for a channel field at or above ``NUM_CHANNELS`` uses an extra
slot that only holds its BAD_CHANNEL record, so it needs no channel slot. The slot latches the command
and makes its checks in the next cycle.

Channel slot
~~~~~~~~~~~~

A slot moves through a short sequence of phases.

==========  ====================================================================================
Phase       Meaning
==========  ====================================================================================
CHECK       dispatch checks in the order of the specification
LEASE       waiting for the capture buffer
JOB         one engine job requested or running; VERIFY runs capture, alignment and EP in turn
ARM         one cycle: LATE check and the ``arm`` pulse
TAG         waiting for ``tag_issued``, with the WAIT_TIMEOUT count for a COMMIT
FLIP        waiting for ``lut_swapped`` and ``poly_swapped`` of every armed stage
DONE        holding the completion record until it is written
==========  ====================================================================================

The LATE check and the ``arm`` pulse fall in the same cycle and use the ``sample_index`` of that cycle,
so the next valid sample is exactly the one the check counted from. A rollback is an ``at = now`` arm
of the stage of the unverified commit and has no timeout. It starts from the JOB phase in two cases:
the EP job of VERIFY, SOLVE or LMS reports a rise, or the alignment job of VERIFY ends with ALIGN_RANGE
while the channel has an unverified commit. In the second case no EP job is issued and the live EP
keeps its value. ``disarm`` is driven in the cycle the timeout or a fault is decided, and only when
``tag_issued`` is low in that cycle. The ingress ignores a firing in a disarm cycle, so a tag seen with
the disarm is always followed to its flips.

The slot keeps the channel state: state, round, converged flag, shadow state of each stage (empty,
staged, previous), version number of each stage, the staged baseline EP, the unverified commit (stage,
baseline, state before it), the EP of the last kept version of each stage, the live EP, and the CAPTURE
and ALIGN settings that VERIFY reuses. A commit, a rollback and a verification update this state in
the cycle the last flip or the job result is seen. The round and the version numbers wrap modulo 256.

Capture buffer lease
~~~~~~~~~~~~~~~~~~~~

Only the lease owner runs buffer jobs, so the engines are in practice never contended. CAPTURE and
VERIFY always request the lease. A request from the current owner ends its lease first, so waiting
channels get their turn before a second capture. ALIGN and SOLVE on a valid capture of their own
channel take the lease again when it has ended in the meantime (after a SINGULAR SOLVE, say). A grant
to a capturing command invalidates the buffer tag at once, which is how a capture by another channel
invalidates the buffer for the old owner. The lease timeout counts down from LEASE_TIMEOUT while the
owner has no buffer command queued or running, and the lease ends when the count is zero and another
channel is waiting.

Engine jobs
~~~~~~~~~~~

Each engine grant is free, requesting or running. The job fields come from the owning slot and stay
stable from the request until ``done``.

=================  ===============================================================================
Signal             Rule
=================  ===============================================================================
``req``            high until ``ready``; never withdrawn, also when the channel faults meanwhile
``job``            stable from ``req`` to ``done``; ``len`` is the last CAPTURE length of the
                   channel, ``sweeps`` is argument B [7:0] for LMS and zero otherwise
``verify``         the channel has an unverified commit, so the rise test applies
``ep_base``        baseline of the unverified commit
``ep_prev``        EP of the last kept version of the unverified commit's own stage, valid with
                   ``ep_prev_valid`` when that version has one
``abort``          high while the job runs and its channel is in FAULT, until ``done``
``done``           one per accepted job; ``status`` with it, and ``ep``, ``ep_rose`` and
                   ``ep_close`` from the solver
=================  ===============================================================================

A SOLVE, LMS or EP job that ends with any status but FAULT has measured EP, which becomes the live EP.
With ``verify`` set, ``ep_rose`` starts the rollback, otherwise the commit counts as verified and its
EP is recorded for the convergence test of its stage. A verified polynomial commit sets the converged
flag from ``ep_close``, a verified table commit moves TABLE to TRACKING when ``ep_close`` is set and
TRACKING to TABLE when it is not. Either test needs an EP of the kept version before, and counts only
when the job ended with OK, because a SINGULAR fit ends before the solver's close test.

Table adaptation
~~~~~~~~~~~~~~~~

LMS runs like SOLVE on the other stage. The mu exponent is range checked with the other fields in
``hdp_seq_check``, so an exponent out of range completes with BAD_COMMAND ahead of the FAULT and
state checks. Once its checks pass the LMS takes the lease if needed and issues ``JOB_LMS`` with the mu
exponent and sweeps of the command. With an unverified commit the solver measures it first, and a
rise rolls that commit back and completes with ROLLED_BACK. An LMS that completes with OK stages the
table candidate with the job's EP as baseline.

The solver ends an LMS with SINGULAR when the adapted table is not finite or leaves the 18-bit range,
and it then writes nothing. The slot treats this as a SOLVE that ends SINGULAR:

* nothing is staged, and a table shadow that was previous stays previous,
* the EP is live and, with an unverified commit, verifies it and becomes the EP of the kept version,
* the convergence test of the stage is not applied, whatever ``ep_close`` says.

OK, SINGULAR and ROLLED_BACK all end the lease.

A COMMIT with the table candidate staged arms ``arm_lut`` alone, at ``now``, ``sample`` or
``next_tdd`` as for a polynomial. On the last flip the table version increments, POLY becomes TABLE,
and the commit is the unverified commit with stage LUT. The round counter counts polynomial commits
only. A rollback of a table commit arms ``arm_lut`` at ``now``, empties the table shadow, restores the
table version and restores the state the commit found, so the first table commit rolled back returns
the channel to POLY.

The kept EP of each stage is held in its own register, so ``ep_prev`` follows the stage of the
unverified commit. In TABLE and TRACKING that stage is always the table, because SOLVE is refused
there. An LMS in POLY that measures an unverified polynomial commit therefore tests it against the
polynomial history. The table register starts invalid after reset and CLEAR, so table version 0 never
has an EP and the first test compares the second kept table version with the first.

Cross-term pairing
~~~~~~~~~~~~~~~~~~

A slot takes the channel's PAIRING register when it is loaded, which is the dispatch cycle, and the
dispatch checks and the SOLVE job use only that copy. Terms at or above ``CROSS_TERMS`` are cleared
in the copy, so the job carries zero bytes for them. Disabled terms are copied as written. The
pairing checks belong to the field checks of SOLVE, so a bad pairing completes with BAD_COMMAND ahead
of FAULT, STATE and the capture checks.

``solve_pending[c]`` is the OR of two terms:

* a SOLVE of channel ``c`` sits in the queue,
* slot ``c`` holds a SOLVE, from its load up to and including the cycle its record is written.

The registers decode a write in its address phase and hand the CMD_WORD1 push on in the access phase
that follows, so the SOLVE is already in the queue when the next transfer starts. A PAIRING write can
therefore never fall between the push and the queue, and the registers need no copy of the push in
flight.

COMMIT, rollback and CLEAR move the pairing together with the polynomial tables in the actuator, so
they are unchanged here. The job's copy reaches the solver in ``hdp_job_t.pairing``.

Completions
~~~~~~~~~~~

Finished slots hold their records. An age matrix orders them by the cycle they finished in, lower
channel first within a cycle, and the oldest one is written when the FIFO has room. The FIFO accepts
no write in a cycle in which it is full, even with a pop.

Registers
---------

``hdp_regs_apb`` decodes a transfer in its address phase and registers ``prdata``, ``pready`` and
``pslverr``, so a register access completes in its access phase with no wait state. ``pready`` and
``pslverr`` are gated with ``rst_n``, so a reset that falls in a completion cycle does not complete
the transfer. A master that still holds the access phase after reset sees it complete with wait
states. Side effects (writes, the command push, the completion pop) are taken in the address
phase. The push and the pop reach the sequencer one cycle later, which no following transfer can
observe. A window read drives ``req`` of the capture or coefficient window until ``ack`` and then
completes, with PSLVERR and zero data when ``err`` is set. A window write completes at once with
PSLVERR. ``hdp_regs_irq`` sets IRQ_STATUS bits on these events.

=====  ========================================================================================
Bit    Set when
=====  ========================================================================================
0      a completion record is written into the FIFO
1      a push is refused because the queue is full
2      the state of any channel becomes FAULT
3      the completion count becomes 16, in the cycle after bit 0 of the record that makes it 16
=====  ========================================================================================

The PAIRING registers sit at 0x080 + 4c for the eight channel fields. A channel that is not built,
and every field in a build without cross terms, reads zero and ignores writes without PSLVERR. A write
to a built channel is refused with PSLVERR while ``solve_pending`` of that channel is high in the
address phase, and the register keeps its value. Only the bytes of terms below ``CROSS_TERMS`` are
stored, and bit 8j+7 is not stored at all. BUILD[22:20] reads ``CROSS_TERMS``.

Wide mode
---------

In a build with ``WIDE_MODE`` = 1 the registers hold one WIDE_MODE bit per pair and drive
``cfg.wide`` and ``cfg.flush`` for both channels of each pair. The sequencer serves a wide transmitter
from the slot of its even lane, and each lane's ingress counts and tags the transmitter's samples. In
a build with ``WIDE_MODE`` = 0, and in every one-channel build, the logic below is not generated and
the units are those of release 1.1.

Sample index
~~~~~~~~~~~~

While its pair is wide, a lane's ingress counts valid beats in steps of two from its own parity, so
the even lane reports 2t and the odd lane 2t+1 for valid beat t. The even lane's ``sample_index`` is
the transmitter's next sample index, and the slot of channel 2k makes its LATE check against it as in
narrow mode. Both lanes take ``tvalid`` and ``tdd_tx_on`` of the even lane, and the odd lane keeps
its own ``tdata``. These two qualifiers reach the odd lane through ``hdp_ingress_link_if`` straight
from the even lane's inputs. They are block inputs, so the path from input to register is the one the
even lane already has.

Commit tagging
~~~~~~~~~~~~~~

Both lanes' ingress take the ``arm*`` and ``disarm`` entries of channel 2k while the pair is wide, and
each reports its own ``armed``, ``tag_issued`` and ``sample_index``. For ``at = sample`` a lane compares
the beat index of its count (bits [31:1]) with that of T, so every lane fires on the beat that holds
T, whatever its parity.

=========================  ===================================  ===================================
Target                     Odd lane tags                        Even lane tags
=========================  ===================================  ===================================
``sample``, T even         valid beat T/2                       valid beat T/2
``sample``, T odd          valid beat (T-1)/2                   the next cycle, valid or gap
``now``                    the cycle after the arm              the cycle after the arm
``next_tdd``               first beat with the even lane's      the same beat
                           flag high after one with it low
=========================  ===================================  ===================================

For an odd T the even lane marks the beat and fires in the following cycle with nothing else to
wait for, so the two lanes never tag more than one cycle apart. The slot of channel 2k leaves TAG on
the first ``tag_issued`` of either lane, which stops WAIT_TIMEOUT at the tagged beat. A ``disarm`` can
only fall before that beat, and it reaches both lanes, because the slot drives it only while neither
lane has tagged. In FLIP the slot counts a stage as swapped once both lanes have reported its
``*_swapped``. Each lane's report is held in ``hdp_seq`` until the other arrives, and the held reports
are cleared by the next ``arm``. A rollback is a ``now`` arm, so both lanes act on one beat, and the
``clear`` of CLEAR goes out on channel 2k, which the odd lane's stages take while the pair is wide.
The equality test wraps with the 32-bit count, so T = 2^32 - 1 tags beat 2^31 - 1 in the odd lane,
and the even lane tags the next cycle, before its sample with index 0.

Mode change
~~~~~~~~~~~

The registers decode a WIDE_MODE write in its address phase (cycle A-1) and accept it when every pair
whose bit would change has both channels idle. A channel is idle when it is IDLE, its slot is free, no
command of its channel field is queued, and the refusal slot holds no record of it
(``cmd.chan_idle``). An armed COMMIT holds its slot, so it counts as running. A push can only reach the
queue in the access phase of a CMD_WORD1 write, so nothing can be queued between the decision and the
change.

=========  =========================================================================================
Cycle      Event
=========  =========================================================================================
A-1        address phase, the change decided, PSLVERR registered for a refused write
A          access phase, ``cmd.mode_change`` of both lanes: each slot clears its channel as CLEAR
           does and pulses ``bank.clear``, which ends the lease and invalidates the capture
A+1        new ``cfg.wide``, one-cycle ``cfg.flush`` on both lanes of each changed pair
=========  =========================================================================================

The slots clear in cycle A, a cycle ahead of the flush, so that a transfer whose address phase is
A+1 already reads the cleared STATUS. The clear writes no completion record and keeps the CAPTURE and
ALIGN settings remembered for VERIFY, as CLEAR does. On ``cfg.flush`` the ingress resets its count (to
the lane's parity in wide mode, to zero in narrow mode), the arm, the TDD history and its output
sideband, and drops the sample transferred in that cycle.

Register rules
~~~~~~~~~~~~~~

``hdp_regs_file`` keeps the WIDE_MODE bits and flags the odd lane of each wide pair. For that lane:

* A write to LOOP_DELAY, SETTLE, CFR_THRESHOLD, CFR_WINDOW, PULSE_ADDR, PULSE_DATA, PLIM_THRESHOLD or
  PLIM_CONFIG, or to its PAIRING, is blocked and completes with PSLVERR. PULSE_DATA then sends no
  pulse write. The stored values stay and read back.
* STATUS, EP, SNAP_STATUS, SNAP_EP, METER_IN, METER_OUT, SAT_COUNT and CFR_SKIPPED read zero.

Refused WIDE_MODE writes and these refusals leave the file on their own error output, which
``hdp_regs`` adds to the response. ``hdp_regs`` also places channel 2k's settings on
``cfg.chan[2k+1]`` while the pair is wide, so the odd lane's units keep reading their own channel's
entry. The sequencer sees the same mux, which only matters to the PAIRING copy of a command that is
refused anyway.

A command for channel 2k+1 while the pair is wide is refused at dispatch. The queue treats its field
as one out of range, so it waits only for the refusal slot and completes with BAD_CHANNEL. A SOLVE
refused this way stops holding ``solve_pending`` when it leaves the queue, and its PAIRING stays
blocked by the wide rule instead. In wide mode ``hdp_seq_check`` adds an odd len to the CAPTURE
field checks, so it completes with BAD_COMMAND in the check order of any other field error.

Decisions where the specification is silent
-------------------------------------------

We made these choices and ask for them to be folded into the interface specification.

* CFR_WINDOW fields outside 1 to 8 are stored as 1 (for 0) or 8 (above 8). ALIGN_CORR_LEN is stored
  clamped to 64 to 3960. A PULSE_ADDR tap of 63 is stored as 0. Reads return the stored values.
* The register map and the windows ignore address bits [1:0]. The coefficient window of a channel at or
  above ``NUM_CHANNELS`` reads zero without PSLVERR.
* A failed SOLVE clears the staged polynomial flag whatever its status (also STATE, FAULT and
  NO_CAPTURE). A failed COMMIT (NOTHING_STAGED, LATE, TIMEOUT, FAULT) keeps the candidate staged.
* A failed LMS clears the staged table flag whatever its status (also SINGULAR, which leaves the
  candidate in the shadow bank unwritten). A refused LMS does not verify an unverified commit and does
  not end the lease.
* An LMS in POLY that measures an unverified polynomial commit updates the converged flag from that
  test. When the flag falls, the LMS still completes with OK and its table candidate can be committed,
  because the checks were passed at dispatch. A later LMS in POLY then completes with NOT_CONVERGED.
* CAPTURE and ALIGN remember their settings for VERIFY once they pass their dispatch checks, whatever
  the result of their job. CLEAR keeps these settings.
* An ALIGN_RANGE result keeps the capture and the lease and clears the aligned flag. A VERIFY that
  rolls back on ALIGN_RANGE clears the aligned flag as well and ends the lease.
* CLEAR invalidates the capture of its channel, sets both version numbers to zero and sets the live EP
  to zero.
* A trip seen while a command runs ends it with FAULT, also in the cycle the command would complete
  and whatever status the engine returns with its ``done``. The job's result is then dropped (no
  capture, alignment, EP or staged candidate is recorded). A capture that had completed before the
  trip, a VERIFY's own included, stays valid, and only a capture that the trip aborts leaves none.
  Two commands are exempt. STATUS always completes with OK, and a COMMIT or rollback whose tag has
  entered completes with its own status (OK or ROLLED_BACK) once the stages have flipped.
* A CLEAR that meets a rising trip in its own cycle changes nothing, sends no ``clear`` to the sample
  path and completes with FAULT, so the trip is never released by that CLEAR. A CLEAR of a channel that
  is already in FAULT clears it as usual.
* The version that identity commits (version 0 after reset or CLEAR) never gets an EP, so the first
  convergence test compares the second and first kept polynomial versions.
* A later polynomial test (a fourth round in POLY, say) may clear the converged flag.
* The converged flag does not change in TABLE and TRACKING.
* A COMMIT tag must enter within WAIT_TIMEOUT cycles after the arm cycle, so a WAIT_TIMEOUT of zero
  times out every COMMIT.
* STATUS bit 20 (commit armed) is set from the arm cycle until the last flip, for COMMIT and rollback.
* The capture number of the buffer tag is kept by ``hdp_cap``. The sequencer does not use it.
* ALIGN_CORR_LEN is clamped to the longest capture of the build (3956 with cross terms, 3960
  without), so a correlation length never exceeds what a capture can hold.
* The SOLVE's pairing copy holds disabled terms as they were written. Terms at or above
  ``CROSS_TERMS`` are zero in the copy.
* A SOLVE locks PAIRING from its push to its record whatever its status, so one refused with
  BAD_COMMAND, STATE or NO_CAPTURE releases the register in the cycle after its record is written.
* Reads of PAIRING are never refused.
* A command for the odd lane of a wide pair that is still waiting for its BAD_CHANNEL record to be
  written keeps that channel busy for a WIDE_MODE change.
* A write to a read-only register of the odd lane of a wide pair (STATUS, say) is ignored without
  PSLVERR, as in narrow mode.

Verification
------------

The bound checkers ``hdp_seq_chk`` and ``hdp_regs_chk`` run in every simulation. They assert:

* the command queue and completion FIFO never overflow or underflow,
* a slot is loaded only when free, stays busy until its record is written, and that record carries
  the tag, opcode and channel of the command it was loaded with (one record per dispatched command),
* no younger queue entry of a channel is dispatched before an older one,
* at most one channel holds the lease, no other channel has a valid capture while it is held, and
  only the owner starts buffer jobs,
* a lease ends only on one of the events of the specification, is kept in FAULT while an engine still
  holds the channel's job, and ends after LEASE_TIMEOUT quiet cycles when another channel waits,
* the shadow state of each stage is empty, staged or previous, an unverified commit has the bank it
  replaced as its previous shadow, a commit swaps exactly the staged stage, and a rollback needs a
  commit since the last measurement, swaps back exactly that commit's stage and leaves the shadow
  empty with the versions from before the commit,
* an engine request holds its fields until accepted, and no solver job of a channel runs while its
  commit is armed,
* an LMS job carries a mu exponent inside its field range,
* a channel never holds two staged candidates, an LMS job starts only in POLY once converged, in
  TABLE or in TRACKING with no polynomial candidate staged, and a SOLVE job only in IDLE or POLY with
  no table candidate staged (either may also start after the channel entered FAULT),
* no ``clear`` goes out in the cycle a trip of its channel rises,
* ``solve_pending`` of a channel is high exactly while a SOLVE of it has been pushed and has no
  record, the channel's PAIRING does not change while it is high, and a SOLVE job carries the pairing
  of its push with the missing terms cleared,
* the APB rules (ready and error only in the access phase and never in reset, stable address and data
  while waiting), the window request handshake and the interrupt level,
* a PAIRING write completes with PSLVERR exactly when ``solve_pending`` of its channel was high in its
  address phase or the channel is the odd lane of a wide pair, and only an accepted write changes the
  register,
* a mode change comes only from a change accepted with both channels idle, a WIDE_MODE write that
  would change a pair with a busy channel completes with PSLVERR, both lanes of a pair agree, and
  ``cfg.flush`` is a single pulse in the first cycle of the new mode,
* the odd lane of a wide pair holds no command and sees the even lane's settings,
* the two lanes of a wide pair tag within one cycle of each other, the even lane never first.

``hdp_ingress_chk`` asserts that the output valid follows the beat's ``tvalid``, that the count
advances by one (narrow) or two (wide) per valid beat, and that a flush restarts the count and drops
the arm, the tag and the sideband.

Unit bench
~~~~~~~~~~

``dv/unit/control`` runs both units in ``hdp_control_tb`` against Python models of the three engines,
the ingress (one valid sample per cycle, tags and flips a fixed delay later, with the wide rules
above while a pair is wide) and the two windows. The
capture model ends its job with CAPTURE_ABORT when its channel trips, as the capture unit does. The
solver model returns the status and EP that the test gives it and decides ``ep_rose`` and
``ep_close`` as the solver does, from the job's baseline and history and from VERIFY_MARGIN,
VERIFY_FLOOR and CONV_THRESHOLD (softfloat arithmetic). A test can force either flag. The TDD flag of
the ingress model is low for the first 64 of every 256 samples. The channel count is set with
``CONTROL_CHANNELS`` (default 4), the cross-term count with ``CONTROL_CROSS_TERMS`` (default 2) and
wide mode with ``CONTROL_WIDE_MODE`` (default 1). Each build builds in its own folder. The bench keeps
``MEMORY_DEPTH`` at 3. Beside the sequencer and registers the testbench holds a pair of real ingress
lanes with their own flat ports, on which the ingress tests drive beats, gaps, arms and flushes.

.. code-block:: sh

   make test BENCHES=dv/unit/control
   make test BENCHES=dv/unit/control SIM=verilator CONTROL_CHANNELS=8
   make test BENCHES=dv/unit/control CONTROL_CHANNELS=1 CONTROL_CROSS_TERMS=0
   make test BENCHES=dv/unit/control CONTROL_WIDE_MODE=0

===================================  ========================================================================
Test                                 Checks
===================================  ========================================================================
test_registers                       reset values, read-only and unmapped addresses, clamps, VERIFY_FLOOR,
                                     pulse port
test_windows                         wait states, window writes and refused accesses with PSLVERR
test_bringup_and_rollback            lease, check order, VERIFY steps and baseline, rollback, STALE_CAPTURE
test_convergence                     three rounds, EP of the previous kept version, LMS job fields, CLEAR
test_solve_outcomes                  SINGULAR, rollback by SOLVE to IDLE, CAPTURE_ABORT, ALIGN_RANGE
test_errors_and_queue                BAD_CHANNEL, every BAD_COMMAND field, LATE, TIMEOUT, overflow, full FIFO
test_fault                           trip in a capture and in a commit, FAULT refusals, CLEAR
test_lease_interleave                every channel interleaved, lease timeout, queued command keeps the lease
test_same_cycle_records              two commits flipping in one cycle, lower channel first (two or more
                                     channels)
test_reset_midway                    reset with commands queued and running, nothing comes back
test_reset_in_access                 reset in the completion cycle of a read
test_table_flow                      LMS, table commits at next_tdd, sample and now, POLY to TABLE, rollback
                                     to POLY, table rounds to TRACKING and back, a table commit measured by
                                     LMS, LMS rollback, SOLVE refused in TABLE, TRACKING and with a table
                                     candidate, CLEAR in TRACKING
test_lms_refusals                    every LMS refusal in check order, STATE with a polynomial candidate,
                                     refusals keep the lease and verify nothing, table TIMEOUT, a failed LMS
                                     drops the table candidate
test_lms_verifies_polynomial         LMS that measures an unverified polynomial commit: converged flag,
                                     rollback; a trip in TABLE
test_lms_fault                       trip during LMS, lease held until the solver's ``done``, waiting channel
                                     served after it
test_verify_floor                    VERIFY_FLOOR in the rise test of VERIFY and SOLVE, EP exactly at the
                                     limit kept
test_lms_mu_range                    mu exponents 0 to 3 refused ahead of NOT_CONVERGED and FAULT, 4 accepted
test_verify_align_range              ALIGN_RANGE in VERIFY rolls back an unverified polynomial commit (to
                                     IDLE) and table commit (to POLY and to TRACKING), and is returned as
                                     such after the commit is verified
test_lms_singular                    SINGULAR LMS in POLY and TABLE: nothing staged, previous shadow kept,
                                     lease ended, the commit verified with its EP but no table test, a staged
                                     candidate dropped
test_pairing_registers               PAIRING reset, readback of every field, missing terms and channels
                                     read zero, BUILD[22:20], the bank pairings forwarded to the window
test_pairing_locked_by_solve         PSLVERR in the cycle after the push, with the SOLVE queued and while it
                                     runs, the register unchanged, writes to another channel accepted, the
                                     job's copy, the first accepted write one cycle after the record
test_pairing_copied_at_dispatch      three rounds with different pairings, each job carrying its own
test_pairing_checks                  every d and l of every term, enabled and disabled, equal terms and
                                     terms beyond the build: BAD_COMMAND or the next check (NO_CAPTURE)
test_wide_mode_register              WIDE_MODE and BUILD[24] in every build, bits of missing pairs, the mode
                                     from A+1, one flush pulse in A+1 on both lanes of each changed pair,
                                     both slots cleared, a write that changes nothing, no record, reset
test_wide_mode_refused_while_busy    PSLVERR and no change with either lane out of IDLE, running, queued or
                                     with an armed COMMIT, another pair's business ignored
test_wide_odd_lane_registers         refused writes to every writable register, PULSE_DATA and PAIRING of
                                     the odd lane, its status and counters reading zero, the settings mux,
                                     its own settings back in narrow mode
test_wide_odd_lane_bad_channel       BAD_CHANNEL for every opcode with no engine job or clear, without a
                                     slot while the even lane is busy, channel 2k and narrow pairs served
test_wide_capture_odd_len            odd len BAD_COMMAND in wide mode only, even lengths to the longest
test_wide_mode_change_clears         staged candidates, capture, lease, EP and state of both channels
                                     cleared from the next transfer, both directions
test_wide_commit_tags                LATE against twice the beats, odd and even T with the later lane's flip
                                     awaited, T = 2^32 - 1, TIMEOUT on both lanes
test_ingress_wide_stream             index 2t and 2t+1, valid, TDD flag and data of both lanes with gaps
                                     and the odd lane's own qualifiers as noise
test_ingress_narrow_lanes            independent lanes in narrow mode, the odd lane's own arm
test_ingress_wide_commit_at_sample   odd and even T, a gap longer than 200 cycles after the tagged beat,
                                     every output sample's bank against T
test_ingress_wide_last_index         T = 2^32 - 1 across the wrap of the count, from counters that the
                                     testbench presets after a reset
test_ingress_wide_now_and_tdd        ``now`` and ``next_tdd`` on one beat in both lanes
test_ingress_wide_disarm_and_flush   the odd lane's own arm ignored, a shared disarm, the flush of the
                                     count, arm and sideband, narrow restart
===================================  ========================================================================

With ``CONTROL_CHANNELS=1`` test_same_cycle_records is reported as skipped, because it needs two
channel slots, and with ``CONTROL_CROSS_TERMS=0`` so are test_pairing_locked_by_solve and
test_pairing_copied_at_dispatch. Without a pair (``CONTROL_CHANNELS=1`` or ``CONTROL_WIDE_MODE=0``)
the wide tests other than test_wide_mode_register are reported as skipped. The ingress tests run on
the testbench's own pair in every build. The table shadow state and the version numbers have no register, so
test_lms_singular and test_verify_align_range read them from the slot by hierarchical reference.

Proofs
~~~~~~

``formal/seq.sby`` proves the whole sequencer without a depth bound, at one, two, four and eight
channels, the values of ``NUM_CHANNELS``. The engines, the sample path and the solver's flags are free inputs, so every order and
timing of ``ready``, ``done``, status, ``tag_issued`` and the swaps is included, also those the real
units never produce. The queue and the completion FIFO keep their 16 entries, because both depths are
package constants. Argument B, the sample indices, the EP and both timeouts take any 32-bit value.
WAIT_TIMEOUT and LEASE_TIMEOUT are taken in reset and then held, as firmware sets them before it
pushes commands. The wrapper holds the PAIRING registers (``CROSS_TERMS`` = 2, ``MEMORY_DEPTH`` = 3)
and takes a free write of any value unless ``solve_pending`` of the channel is high. A write never
falls in a push cycle, because the registers pass the push on in the access phase of the CMD_WORD1
write. Every command's tag is its push number among the commands of its slot (the slot
follows from the channel field), so a lost, repeated or reordered command shows in the tags. Eight
bits are enough for the 17 commands a slot can have in flight.

The properties are immediate assertions in ``formal/seq_wrap.sv`` (bound into ``hdp_seq``) and
``formal/seq_slot_props.sv`` (bound into each slot), and those of the pairing in
``formal/seq_pairing.sv``. The same rules are concurrent assertions in
``hdp_seq_chk``, where the lease timeout is left unchecked for a run of quiet cycles in which
LEASE_TIMEOUT was written.

============  ============================================================================================
Group         Properties
============  ============================================================================================
Queue order   Each slot's commands are dispatched in push order with no gap and no repeat, only to a free
              slot, and the queue holds at most 16.
Records       A slot is busy exactly while its command has no record, so every dispatched command gets one
              record. The record carries that command's tag. Each slot's records are written in push
              order. At most one record is taken a cycle and none into a full FIFO. The FIFO holds at
              most 16 and its count, head and pointers agree.
Lease         There is at most one holder. No other channel has a valid capture while a lease is held. Capture,
              alignment and solver jobs start only for the holder. A lease ends only after a SOLVE or LMS
              that ends it, a failed capture, a VERIFY that rolls back, CLEAR, a new CAPTURE or VERIFY of
              the holder, FAULT with no engine holding the channel's job, or the timeout. In FAULT the
              lease is kept while an engine holds the job. With another channel waiting it ends after
              exactly LEASE_TIMEOUT quiet cycles.
Banks         Per channel and stage the shadow is empty, staged or previous, with at most one stage
              staged. An unverified commit has the replaced bank as previous shadow and nothing staged. A
              commit swaps exactly the staged stage, after which the shadow is previous and the version
              one higher. A rollback (VERIFY, SOLVE or LMS) starts only with a commit since the last
              measurement, swaps back exactly that commit's stage, and leaves the shadow empty, no commit
              unverified and the versions as before the commit.
Pairing       ``solve_pending`` of a channel is high exactly while it has a SOLVE that was pushed and has
              no record. A SOLVE job carries the PAIRING value of its push with the terms at or above
              ``CROSS_TERMS`` cleared, and it never has two equal enabled terms or an enabled field out
              of range.
============  ============================================================================================

The proof is 1-inductive once these invariants are added (all asserted, none assumed):

* the queue contents are described completely: each entry's number is its slot's dispatch number
  plus the count of older entries of that slot, and the push number of a slot is its dispatch number
  plus its queued entries,
* a slot's dispatch number is its written number plus one while its command is outstanding, and an
  outstanding slot's record already carries the dispatched tag,
* while a lease is held the buffer tag, if valid, names the holder, and the idle count equals
  LEASE_TIMEOUT less the quiet cycles,
* an engine in use holds exactly one slot, whose job kind is routed to it, and that slot is in its JOB
  phase, which holds the lease,
* a slot waiting for the lease without a capture does not hold it, and a waiting slot's job kind
  matches its opcode (a SOLVE never with a table candidate staged, an LMS never with a polynomial one),
* an armed commit comes from COMMIT and an armed rollback from VERIFY, SOLVE or LMS, each stage waits
  for a flip only when it swaps, and the commit timer never exceeds WAIT_TIMEOUT.
* the count of a channel's pending SOLVEs equals its queued SOLVEs plus one while its slot holds a
  SOLVE, and a slot that holds a SOLVE keeps a copy equal to the register.

The register side of the pairing lock is proved on ``hdp_regs_file`` alone, with the access, address,
data and ``solve_pending`` free. A PAIRING write completes with an error exactly when the channel is
built and its ``solve_pending`` is high, an accepted write stores the bytes of the built terms, nothing
else changes the register, the bytes of missing terms stay zero, and a read returns the register.

Two cover tasks at two channels show that the states the properties are about are reached under the
same environment. ``cover_verify`` adds two assumptions (commands for channel 0 only, no trip) so
that the solver gets to the 38 cycles a VERIFY after a commit needs. A state reached under these
assumptions is reached without them as well.

================  ================  =============  =============================================================
Task              Method            Engine         Result
================  ================  =============  =============================================================
``system1`` to    k-induction,      smtbmc         every property above proved, at one, two, four and eight
``system8``       depth 1           bitwuzla       channels, the pairing at one, two and four
``cover``         BMC, 28 cycles    smtbmc yices   reached: BAD_CHANNEL record (cycle 3), lease handed over and
                                                   lease kept in FAULT while an engine runs (7), lease timeout
                                                   (10), queue full (18), FIFO full with a finished slot
                                                   waiting (20), a commit on each channel (25)
``cover_verify``  BMC, 40 cycles    smtbmc yices   reached: VERIFY that keeps a commit and VERIFY that rolls it
                                                   back (38)
``queue``         k-induction,      smtbmc         queue alone with free slot availability, as in the system
                  depth 1           bitwuzla       tasks
``compl``         k-induction,      smtbmc         completion path alone with slots that hold their records
                  depth 1           bitwuzla
``regs2``,        k-induction,      smtbmc         PAIRING lock of the register file at two channels with two
``regs8``,        depth 1           bitwuzla       cross terms, eight channels with four, and two channels
``regs_none``                                      without cross terms
================  ================  =============  =============================================================

What is not proved:

* Progress in these tasks. Every property here is a safety property, so a command that never
  completes (an engine that never returns ``done``) is allowed. ``formal/seq_progress.sby`` proves
  progress within a bound at one, two, four and eight channels, with engines, sample path and
  completion reader that answer within bounds (test plan, sequencer progress). At more than one
  channel it assumes that firmware pushes buffer commands for one channel at a time, because the lease
  owner keeps the buffer while it has a buffer command queued or running, so a channel that waits for
  the buffer can otherwise wait without end.
* Covers at sizes other than two channels.
* The pairing properties at eight channels. Their induction ran for 30 minutes on a loaded machine
  without an answer, so ``system8`` is built without ``formal/seq_pairing.sv``. The pairing logic is
  the same in every channel slot.
* The order in which the FIFO hands records out, the converged flag, the channel states and the EP
  tests. The unit bench checks these.
