Test plan
=========

The block is verified at the top level with cocotb against a transaction-level Python model written
from the specification (``dv/model/``, imported as the package ``model``). Expected values come from
that model or from an independent calculation in the test itself, never from the design. Every test
runs on the simulator and under Verilator with a fixed seed, assertions on and the design starting
from a random state.

Sample path
-----------

Testbench
~~~~~~~~~

The sample-path tests use the top ``hdp_tb_sample`` (``dv/tb/hdp_tb_sample.sv``). It contains
``hdp_top`` unchanged and has the same ports, plus inputs that stand in for three units:

* the solver, whose shadow-table writes on ``tbl_wr`` are forced from the test, cross tables
  (``cross``) and the pairing of the polynomial shadow bank (``pairing_wr``, ``pairing``) included,
* the sequencer, whose commit arming on ``bank`` (``arm``, ``arm_at``, ``arm_sample``, ``arm_lut``,
  ``arm_poly``, ``disarm``, ``clear``) is forced from the test,
* the registers, whose per-channel configuration ``cfg.chan`` and pulse writes ``pulse_wr`` can be
  forced instead of written over APB.

The stand-ins use SystemVerilog ``force`` and ``release`` on the interface instances of ``hdp_top``.
The solver and sequencer stand-ins are active only while the input ``tb_standin`` holds the key
``0x53544E44``, so other tests on the same top, which leave it undriven, see the real units. The
register stand-in is chosen for a whole run by the plusarg ``+hdp_cfg_force`` (environment variable
``HDP_CFG_ROUTE=force`` for the test). Without it, CFR thresholds, windows and pulse taps go through
``CFR_THRESHOLD``, ``CFR_WINDOW``, ``PULSE_ADDR`` and ``PULSE_DATA`` with cocotbext-apb, which is the
default once the registers are in place. Both routes must pass. ``make test`` runs every test over APB,
and also runs ``test_sample_cfr.cfr_clustered_peaks`` and ``test_sample_path.reset_mid_traffic`` on the
stand-in in the checked build, as ``<test>@force``. Between them they set thresholds, windows and the
pulse taps of both stages, and reset the design with CFR active, where the two routes differ: the
registers clear the settings at reset and the stand-in keeps them. ``make test ONLY=<tests>
CFG_ROUTE=force`` runs any other selection on the stand-in.

The bench drives inputs at the falling edge of ``clk`` and reads the outputs after they have settled,
so every record is indexed by the cycle in which a sample is presented. A stimulus is a set of
per-cycle arrays (``rst_n``, and per channel ``tvalid``, I, Q and ``tdd_tx_on``) with events at given
cycles (table writes of a whole bank, one node per cycle, arms, disarms and CFR settings). The same
stimulus goes to the bench and to the model.

Model
~~~~~

The model follows the interface specification and the unit notes for CFR and the actuator, bit for
bit. A bank leaves identity only once every node of every tap has been written since the last reset
or CLEAR, so a partly written bank reads as identity. It processes the stream between reset edges, so that every sample in flight at a reset edge is
lost and the samples after it see zero history, identity banks with bank select 0, a restarted
sample index and (with the register route) CFR disabled. For every cycle it predicts ``tready``,
``tx_out_valid`` and ``tx_out_data`` of every channel, the cycles of ``tag_issued``, ``lut_swapped``
and ``poly_swapped``, and the saturation and skipped-peak counts.

The polynomial bank of the model holds the M memory taps, then the C cross tables, and a pairing word.
A table event of M + C taps writes all of them, one of M taps leaves the cross tables and the identity
record as they were, and a pairing event writes the pairing of the shadow bank. The latency, the read
cycle of the polynomial tables and the capture limits come from the build (``model.build``), so the
same tests run at every build. ``python -m model.check_model`` (with ``dv`` on the path) checks the
cross terms against a sample-by-sample evaluation of the interface formula at every (d, l), the
pairing fields and rules, the budgets of each build and the pairing per bank of the control model.

Checks made by every test
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``tready``, ``tx_out_valid`` and ``tx_out_data`` of every channel equal the model in every cycle
  from the first reset on, including gaps, which must leave as zero. Mismatches are counted by kind
  (ready, valid, sample data, gap data) in the log.
* No output bit is unknown.
* Where the test has no reset, the output valid pattern equals the accepted input pattern shifted by
  exactly the latency of the build (127 cycles by default, 126 without cross terms) and by no other
  shift within 20 cycles of it.
* Where the test swaps, the swap pulses are in the cycles the model gives, the bank that every valid
  sample reads in each stage (the select monitor XOR its tag, in its read cycle) equals the model, and
  the first output that departs from a run of the model without that swap is the tagged sample.
* Each test module writes the cover points it reached to ``coverage_sample.xml`` beside its results,
  and each test fails when its own cover points are not all reached.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Cover points
   * - ``test_sample_path.random_traffic_identity``
     - Identity tables and CFR disabled: every accepted sample, each with a unique value, leaves
       unchanged exactly the latency of the build later on all channels, under five gap patterns.
     - gap patterns none, random 20 %, bursts, alternate, sparse 70 %
   * - ``test_sample_path.random_traffic``
     - Both CFR stages (sinc pulse in stage 1, identity pulse in stage 2), random gain and polynomial
       tables committed at a sample index, then one stage swapped back, under gaps on every channel.
       Saturation and skipped-peak counters equal the model.
     - swap of both stages, of the table alone, of the polynomial alone; saturated samples; skipped
       peaks; gaps inside pulses
   * - ``test_sample_path.full_scale_last_node``
     - Samples at and above full scale, including (−32768, 0), (0, −32768) and (−32768, −32768),
       give exactly x times node N−1 of the gain table, then of polynomial tap 0, checked without
       the model to within one LSB, and equal the model.
     - fraction 4096 in the gain table and in the polynomial stage
   * - ``test_sample_path.tdd_gating``
     - Samples that entered with ``tdd_tx_on`` low leave as zero with their valid bit, at the same
       latency, for off periods of one cycle upwards.
     - one-cycle off period; off period over gaps
   * - ``test_sample_path.reset_handshake``
     - ``tready`` is low in every reset cycle and in the cycle after the last one, and no sample
       presented while it is low comes out. Resets of four, one and two cycles under full traffic.
     - reset of one cycle; reset of several cycles
   * - ``test_sample_path.reset_mid_traffic``
     - A one-cycle and a three-cycle reset with CFR and committed tables active, a sample offered in
       the cycle that must refuse it and a transfer in the first cycle that accepts one, new tables
       committed at a sample index counted from the reset.
       After each reset the outputs are invalid zeros, the tables pass through and both bank selects
       read 0.
     - transfer in the first accepting cycle; index restart
   * - ``test_sample_swap.swap_at_sample``
     - Commits at a valid-sample index for both stages, the table alone, the polynomial alone into a
       rewritten bank, and both again. Every output sample comes from one bank per stage, with the
       polynomial boundary rule (the tagged output uses the new tables on older samples), and the
       latency does not change.
     - all three stage combinations; first write into a previously active bank
   * - ``test_sample_swap.swap_next_tdd``
     - The tag goes on the first cycle with ``tdd_tx_on`` high after a low one, counted from the arm:
       armed while on, armed in a low cycle followed by a high one, a rising edge on a gap, and a low
       period only before the arm.
     - next_tdd with the arm cycle as the low cycle; tag on a gap
   * - ``test_sample_swap.swap_now_and_disarm``
     - ``now`` tags the next cycle, valid or not. A disarm drops a pending arm, and an arm after it
       counts. An arm while armed is left to the unit bench, because the sequencer never issues one.
     - now on a gap; disarm
   * - ``test_sample_swap.reset_during_swap``
     - Reset in the arm cycle, in the tagged cycle, with the tag in the CFR, at the gain-table read,
       between the stages, at the polynomial read, at the output, and after the swap. Afterwards the
       output passes through, both selects read 0 and no late swap pulse appears.
     - eight reset positions relative to the tag
   * - ``test_sample_swap.reset_with_commit_armed``
     - Reset while every channel waits for the sample of its commit. The commit is dropped, so the
       output passes through with both selects 0 and no tag or swap pulse follows, also once the
       restarted sample counter has passed the index the commit waited for.
     - reset with a commit armed
   * - ``test_sample_swap.clear_restores_identity``
     - ``clear`` puts both stages of a channel with committed tables back to pass-through and keeps
       the bank select, and a later write and commit take effect. The outputs of samples that read
       their tables within about 20 cycles of the clear are not compared, because the cycle in which
       it acts is not specified at the ports.
     - clear with tables active
   * - ``test_cross_terms.every_pairing_swaps``
     - Every legal (d, l) of the build, the lead l = −1 included, enabled in some channel and round.
       Each round writes new memory taps, cross tables and pairing into the shadow bank of every
       channel and commits them at a sample index under gaps, and a last swap returns the previous
       bank as a rollback does. Every output is bit-exact, the first output off the old bank is the
       tagged one (DR-12), and the latency is the build's.
     - 
   * - ``test_cross_terms.lead_term_gaps``
     - Terms at l = −1 looking ahead onto single gaps, a 40-cycle gap and a burst of gaps.
     - 
   * - ``test_cross_terms.pairing_only_swap``
     - The shadow bank gets the tables of the active bank and another pairing, so only the cross
       terms tell the banks apart, and the first output off the old bank is the tagged one.
     - 
   * - ``test_cross_terms.clear_with_cross_terms``
     - ``clear`` with enabled terms active. Around it every output equals the model with the old
       bank or the model after the clear, with one change from the first to the second, and a pairing
       written into the cleared shadow and swapped in leaves the channel passing through.
     - 
   * - ``test_cross_terms.reset_during_cross_swap``
     - Reset with the tag of a bank with enabled terms in the tagged cycle, at the polynomial read,
       one cycle behind the look-ahead and at the output. Afterwards the output passes through.
     - 
   * - ``test_table_storage.reset_during_stage_swap``
     - A swap of the gain table alone, then of the polynomial alone, with reset one cycle before the
       stage reads its table, in that cycle, one cycle after the select flipped and with the tag half
       way through the stage. A sample and an APB read of ID are made in the first cycle that accepts
       them, both selects read 0, and a swap of both stages with no write after the reset passes
       every sample through.
     - 
   * - ``test_table_storage.shadow_writes_under_full_traffic``
     - Every channel carries a sample in every cycle while whole shadow banks of both stages are
       written on the solver's write port and the active banks, which hold tables, are read. Four
       rounds of writes, each swapped at a sample index (both stages twice, then each alone).
     - 
   * - ``test_table_storage.partial_bank_stays_identity``
     - A shadow bank written all but its last word reads as identity in both stages once swapped in.
       Its last word written later from the shadow puts the whole table in use. After CLEAR one word
       written into a bank that still holds a table leaves it identity.
     - 
   * - ``test_table_storage.last_node_gaps_and_swaps``
     - Envelopes at and above full scale, 30 % of the samples, among ordinary samples and gaps while
       both stages swap between two banks whose last nodes differ, each stage alone and both
       together. After the writes, both banks of both stages are read at node N−1.
     - fraction 4096 in both banks of both stages
   * - ``test_sample_cfr.cfr_isolated_peaks``
     - With the identity pulse, a lone peak leaves stage 1 with magnitude T ± 3 LSB and its phase,
       checked without the model, and all other samples are unchanged. Peaks just above T, at full
       scale and beyond it.
     - peak one LSB above T; peak at (−32768, −32768)
   * - ``test_sample_cfr.cfr_clustered_peaks``
     - Clusters of five to nine peaks within one pulse length, spaced 4 to 63 samples: peaks beyond
       four generators are skipped in stage 1, treated by stage 2 and counted.
     - generator free again after 63 samples; skip in stage 1
   * - ``test_sample_cfr.cfr_window_edges``
     - Neighbours W − 1, W, W + 1 and W + 2 apart for W of 1, 4 and 8 and the codes 0 (reads as 1) and
       9 and 15 (read as 8), equal maxima, peaks on the first and last sample of a burst.
     - every window code class; equal maxima
   * - ``test_sample_cfr.cfr_disabled_stages``
     - Thresholds 0x8000 and above disable a stage. Both disabled gives exact pass-through; each stage
       alone equals the model.
     - T = 0x8000, 0x8001, 0xFFFF
   * - ``test_sample_cfr.cfr_papr_nr_full_load``
     - The crest-factor requirement on fully loaded NR carriers, four runs of four channels with
       sixteen seeds, below. CFR_SKIPPED equals the model.
     - 
   * - ``test_sample_cfr.cfr_papr_target``
     - A stress case beyond the requirement: the same carriers from the start of a slot (input
       PAPR at least 10 dB), below.
     - 
   * - ``test_sample_cfr.cfr_papr_qam_carriers``
     - The earlier multicarrier 16-QAM case, below.
     - 

Crest-factor target
~~~~~~~~~~~~~~~~~~~

The requirement is a PAPR at 0.1 % CCDF of 8.0 dB or less on 16,384 samples of a multicarrier QAM
signal, with 2.5 % added EVM at most. We measure it on the downlink that an NR radio unit feeds the
block, generated in the testbench by ``dv/top/tb_ofdm.py``. Each channel gets 16,384 samples at
368.64 Msps:

* three 25 MHz carriers with 30 kHz subcarriers and 65 PRBs each, centred 834 subcarriers apart
  (−25.02, 0 and +25.02 MHz), so 73.4 MHz of the 75 MHz band is occupied,
* an FFT of 12,288 points and a normal cyclic prefix of 864 samples (960 for symbol 0, the first of
  a half subframe),
* equal energy in every resource element, 256-QAM PDSCH on every PRB of every symbol,
* −15 dBFS rms, rounded to 16 bits.

A stretch of fully loaded carriers this long is close to complex Gaussian, whose PAPR at 0.1 % CCDF
is about 8.4 dB. ``cfr_papr_nr_full_load`` is the case of the requirement. It runs four times in one
simulation, with channel c of run r drawn from seed 4r + c, so every channel sees four seeds and the
run covers sixteen. Every channel of every run must meet both limits.

The pulse is a Kaiser-windowed (beta 6) lowpass whose edge is the occupied edge (36.72 MHz, 0.0996 of
the sample rate), scaled so that tap 31 is one (16,384). Both stages use it with W = 4. The
thresholds are 7.7 dB (stage 1) and 7.8 dB (stage 2) above the rms of the channel's input. Thresholds,
windows and all 63 taps of both stages are written over APB, as firmware would.

PAPR is read at 0.1 % of the CCDF of ``|y|²`` and the added EVM is ``sqrt(Σ|y − x|² / Σ|x|²)``,
both on ``tx_out`` with identity tables. The output equals the model sample by sample on every
channel, and CFR_SKIPPED of every channel, which counts from reset, equals the model's count summed
over the runs. We also log, without a check, the PAPR after stage 1 from the model and the power of
``y − x`` beyond ±37.5 MHz relative to the power of ``x`` (Welch, 1,024-point segments).

Two more cases run the same way, once each:

* ``cfr_papr_target`` is a stress case beyond the requirement. It starts each channel at a slot
  boundary (seed c mod 4), with QPSK PDCCH in a 24-PRB CORESET of each carrier in symbol 0. Symbol 0
  is quieter than the PDSCH symbols, which lifts the input PAPR to 10.1 to 10.5 dB, and the test
  requires at least 10 dB in.
* ``cfr_papr_qam_carriers`` is the earlier case: 16 carriers of 16-QAM, each at 1/96 of the sample
  rate with raised-cosine roll-off 0.22, spaced by 0.012 of the sample rate, −12 dBFS rms, the same
  signal on every channel (seed 0), with a Kaiser sinc of cut-off 0.12.

Results of ``cfr_papr_nr_full_load`` (``make test``):

=======  ====  ============  =============  =============
Channel  Seed  PAPR in (dB)  PAPR out (dB)  Added EVM (%)
=======  ====  ============  =============  =============
0        0     8.00          7.69           1.63
0        4     8.13          7.72           1.50
0        8     8.21          7.73           2.12
0        12    8.60          7.73           2.33
1        1     7.95          7.71           1.51
1        5     8.16          7.69           1.63
1        9     8.12          7.72           1.55
1        13    7.91          7.63           1.01
2        2     8.27          7.72           1.63
2        6     8.00          7.71           1.17
2        10    8.31          7.72           1.71
2        14    8.53          7.74           2.53
3        3     8.56          7.71           2.25
3        7     8.39          7.73           2.09
3        11    8.39          7.72           1.82
3        15    8.26          7.73           1.94
=======  ====  ============  =============  =============

Seed 14 on channel 2 misses the EVM limit by 0.03 %, with the output equal to the model, so the test
is listed as failing. The other fifteen meet both limits. The out-of-band power added was −52.0 to
−59.7 dBc and CFR_SKIPPED stayed zero.

.. list-table::
   :header-rows: 1

   * - Case
     - PAPR in (dB)
     - After stage 1, model (dB)
     - PAPR out (dB)
     - Added EVM (%)
     - Beyond ±37.5 MHz (dBc)
     - CFR_SKIPPED
   * - ``cfr_papr_target``, channels 0 to 3
     - 10.51, 10.10, 10.45, 10.19
     - 7.89, 7.86, 7.92, 7.89
     - 7.89, 7.86, 7.92, 7.87
     - 7.87, 6.54, 8.10, 6.67
     - −43.4, −45.0, −43.1, −44.0
     - 0, 1, 0, 2
   * - ``cfr_papr_qam_carriers``, every channel
     - 8.63
     - 7.73
     - 7.73
     - 2.09
     - −43.4
     - 0

The stress case misses the EVM limit, and no CFR could meet it on this signal. The smallest change
that brings the PAPR to 8.0 dB is to clip every sample except the 16 largest to one level, and that
alone adds 3.2, 2.49, 3.8 and 3.0 % EVM on channels 0 to 3, with no limit on the spectrum. The 10 to
11 dB often quoted for OFDM holds at 0.01 %, or for the CCDF of the peak of each symbol.

Thresholds as firmware sets them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfr_papr_nr_full_load`` sets its thresholds from the measured rms of each input and lands 0.26 dB
or more below the target. Firmware instead programs one pair of thresholds for the nominal carrier
level and aims at 8.0 dB. ``test_sample_cfr_firmware.cfr_papr_nr_firmware_setting`` does the same.

We chose the pair once with ``dv/top/cfr_firmware_setting.py``, from the bit-exact CFR model on the
fully loaded NR signal of seeds 1000 to 1063, which no test uses. The rule is:

* both thresholds are set in dB above the nominal rms of −15 dBFS (5,827 in Q15 units), on a 0.05 dB
  grid of 7.80 to 8.60 dB for stage 1 and 7.80 to 8.00 dB for stage 2,
* a pair qualifies when its highest PAPR out over the 64 training seeds is at most 7.95 dB, which
  leaves 0.05 dB for other seeds,
* of these, the pair with the lowest worst-case added EVM is taken, then the lowest mean.

The result is 7.95 dB for stage 1 and 7.90 dB for stage 2 (14,552 and 14,469), with W = 4 and the
pulse of ``cfr_papr_nr_full_load``. On the training seeds it gives a PAPR out of 7.64 to 7.94 dB and
0.60 to 3.29 % added EVM, and 5 of the 64 seeds exceed 2.5 %. The lower of the two thresholds sets both
the PAPR and the worst EVM, so no pair on the grid meets 2.5 % on every training seed below 7.95 dB.

The case runs four times in one simulation with channel c of run r drawn from seed 16 + 4r + c, so it
covers seeds 16 to 31, and it makes the checks of ``cfr_papr_nr_full_load`` on every channel.

Results of ``cfr_papr_nr_firmware_setting`` (``make test``, on the design before the cross terms):

=======  ====  ============  =============  =============
Channel  Seed  PAPR in (dB)  PAPR out (dB)  Added EVM (%)
=======  ====  ============  =============  =============
0        16    8.38          7.90           1.62
0        20    8.32          7.92           1.75
0        24    8.36          7.85           1.47
0        28    8.27          7.89           1.19
1        17    8.38          7.92           1.80
1        21    8.16          7.87           1.96
1        25    8.47          7.86           1.96
1        29    8.16          7.83           1.40
2        18    8.29          7.92           2.26
2        22    8.22          7.91           1.16
2        26    8.13          7.87           1.11
2        30    8.33          7.92           1.56
3        19    8.52          7.93           2.15
3        23    8.40          7.92           1.50
3        27    8.31          7.78           1.52
3        31    8.74          7.93           2.45
=======  ====  ============  =============  =============

Every seed meets both limits, with 0.07 dB or more to spare on PAPR and 0.05 % or more on EVM. The
output equals the model, CFR_SKIPPED stayed zero and the power added beyond ±37.5 MHz was −52.7 to
−58.9 dBc. None of these seeds falls in the EVM tail that the training seeds showed, so a seed outside
both sets can still miss 2.5 % at this setting.

Points the specification leaves open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Invalid samples after reset. The interface specification has every pipeline register hold an
  invalid zero sample after reset, and gaps leave with ``tx_out_data`` zero. The actuator note leaves
  the sample registers unreset, so the samples in flight can show on ``tx_out_data`` with
  ``tx_out_valid`` low for a few cycles after a reset edge. The model follows the interface
  specification.
* Cross terms. The model follows the cross taps of the actuator note, including its rule that an
  enabled term with a field out of range contributes nothing. The note does not say what the shadow
  window shows after a rollback. The model keeps the rejected bank in the shadow, so its window
  shows the rejected pairing. This is checked in the control model only, because a deliberately
  worse bank at the top level needs the closed loop. The swap back itself is checked on the sample
  path.
* The actuator note lets the polynomial taps of the first M − 1 samples after a reset reach back to
  whatever the pipeline held. Because reset also sets the identity flags and a bank leaves identity
  only once all 64·M of its nodes are written, no polynomial can be in use within M − 1 samples of a
  reset, so this never shows at the ports.

Build parameters
----------------

Five top-level benches under ``dv/params/`` build ``hdp_top`` at other parameters, so that every value
of the interface specification is simulated at least once: (NUM_CHANNELS, POLY_ORDER, MEMORY_DEPTH,
LUT_NODES, CROSS_TERMS) = (1, 7, 3, 64, 2), (1, 7, 4, 64, 4), (2, 6, 2, 16, 0), (8, 3, 1, 32, 2) and
(1, 4, 4, 16, 1), beside the default (4, 5, 3, 32, 2) of ``dv/top``. The build without cross terms
must behave as release 1.0, so it runs the release tests unchanged at 126 cycles.

The closed loop drives every channel with independent samples whose envelope is uniform up to 0.97
of full scale, because that keeps the equilibrated basis of every order and depth well conditioned.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Builds
   * - ``build_latency``
     - Identity traffic under gaps leaves every channel at the specified latency of the build: 126
       cycles without cross terms and 127 with them.
     - all five
   * - ``random_traffic``
     - The test of the same name on 1,500 random cycles: bit-exact against the model under gaps, both
       stages committed at a sample index and one swapped back, at the latency of the build.
     - all five
   * - ``every_pairing_swaps``
     - The test of the same name: every legal (d, l) of the build, bit-exact, with the boundary
       output of every swap checked.
     - the four with cross terms
   * - ``reset_during_cross_swap``
     - The test of the same name.
     - the four with cross terms
   * - ``swap_at_sample``
     - The test of the same name: swaps of both stages and of each alone, each on its tagged sample.
     - all five
   * - ``full_scale_last_node``
     - The test of the same name: envelopes at and above full scale use node N-1 exactly.
     - all five
   * - ``reset_during_stage_swap``
     - The test of the same name: reset with the swap tag of one stage at that stage, a transfer in
       the first cycle after it, and identity in both banks afterwards.
     - all five
   * - ``last_node_gaps_and_swaps``
     - The test of the same name: node N-1 of both banks of both stages read under gaps and swaps.
     - all five
   * - ``ila_round``
     - BUILD reads the build. CAPTURE (512), ALIGN, SOLVE, COMMIT and VERIFY of the highest channel.
       Both capture memories are read through the window and aligned with the observation model, and
       the basis is fitted with ``numpy.linalg.lstsq`` on the equilibrated columns with the same lambda.
       The staged coefficients match within 1e-3 relative error, the equilibrated condition number is
       at most 1e3, EP matches the lane sums within 1e-4, and the active copy after COMMIT is the
       staged one.
     - all five
   * - ``lms_round``
     - Polynomial rounds until the channel has converged, then CAPTURE (256), ALIGN, LMS (mu 2^-9,
       two sweeps). The staged table equals a softfloat reference of the update loop bit for bit,
       differs from the start table, becomes active on COMMIT and puts the channel in TABLE.
     - all five
   * - ``all_channels_adapt``
     - A round of all eight channels queued at once, each on a memoryless PA of its own drive. Every
       command completes with OK in channel order, ``orx_sel`` stays below NUM_CHANNELS, every capture
       runs inside one grant of its channel long enough for its window, loop delay and settling, every
       grant serves a capture of its channel, and each fit lies within 0.01 of the floating-point
       fit on its own captured rows and at least twice as far from every other channel's.
     - (8, 3, 1, 32)

Eight channels and the own-fit reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``all_channels_adapt`` the reference of each channel is the floating-point postdistorter fit of its
own PA on the source rows of its own capture, with lambda 2^-20, the first round of the float model of
``dv/model/lsq.py``. The PA output is normalised by the least-squares gain of the L analysis rows,
because the gain pass of ALIGN normalises over the capture length. The fit is taken at zero delay,
because this loop adds no fraction of a sample and its PAs have no memory. Its white samples also fill
the whole band, where the model's ideal delay and the four-tap Farrow filter differ. With the model's
own search of the fraction, channel 7 was fitted at −1/256, which moved its reference by 1.40e-3 from
the block's fit, against 8.8e-5 at zero delay, and left the other channels unchanged. An earlier reference normalised by the gain of the whole 8,192-sample record. On a compressive
PA the gain of 512 rows moves with their envelopes, and with the model alone such a window missed 0.01
in up to 20% of the windows on channel 7, so a pass depended on where the captures landed.

The capture is located by the specified timing and never from the design's fit:

* Every CAPTURE and VERIFY of this test switches the observation receiver. With trigger ``now`` the
  window starts SETTLE cycles after the first cycle in which ``orx_en`` is high with ``orx_sel`` at the
  channel, and the test finds that cycle in the loop records between the channel's previous record
  and its own.
* Analysis row n is the reference word A0 + n, so its source row follows from the window start and the
  latency to the reference tap.
* The capture memories cannot be read while an ALIGN or SOLVE of the owner runs, and in this test one
  always follows the CAPTURE. The test therefore reads back the last capture, of the VERIFY of channel
  7, placing it by 16 reference words and confirming 25 words of each memory. Its start must equal the
  one the timing gives.

``make bench-run BENCH=dv/params/c8_k3_m1_n32 MODULE=test_c8_k3_m1_n32
TEST_FILTER=all_channels_adapt`` passed in three runs with the same figures, of 6 to 9 minutes of wall
time each. The VERIFY of channel 7 was read back from loop cycle 96373, where the timing puts it.

The window start is the loop cycle of reference word 0. Own fit and nearest other are relative
distances of the staged coefficients from the reference of the channel and from the nearest
reference of another channel. The source repeats every 8,192 rows, so the rows of channels 5 and 6
wrap. Every channel lies well inside 0.01. Channel 5 is the largest at 1.3e-3, and we did not trace
why.

=======  =================  ============  ============  =============
Channel  Window start       Source rows   Own fit       Nearest other
=======  =================  ============  ============  =============
0        2175               2157 to 2668  3.8e-5        0.0168
1        9930               1720 to 2231  3.6e-5        0.0169
2        17692              1290 to 1801  6.1e-5        0.0224
3        25433              839 to 1350   6.0e-5        0.0338
4        33181              395 to 906    9.3e-5        0.0351
5        40929              8143 to 462   1.3e-3        0.0452
6        48677              7699 to 18    1.5e-4        0.0560
7        56432              7262 to 7773  8.8e-5        0.0877
=======  =================  ============  ============  =============

Commands, registers and the observation loop
--------------------------------------------

These tests drive ``hdp_top`` only through its ports: APB (cocotbext-apb), the transmit streams and
the observation input. Expected results come from the transaction-level model in
``dv/model/control.py`` (dispatch checks, channel states, staged flags, version numbers, EP rules, the
lease and the register map with its reset values) and from the floating-point model of the adaptation
in ``dv/model/lsq.py``. The control model does not count cycles. It is told what the stimulus makes
the engines do (a trigger that never comes, an injected gap, a worse PA) and takes EP values from the
channel's EP register, so that the rollback and convergence rules are checked against the values the
block itself measured.

Closed loop
~~~~~~~~~~~

The testbench closes the loop from ``tx_out`` to ``s_axis_obs`` with the models of ``dv/model/pa.py``.

=======================  ==========================================================================
Model                    Behaviour
=======================  ==========================================================================
PA                       TWT AM/AM 2r/(1+r^2), AM/PM 2r^2/(1+r^2) times pi/6, then the memory
                         filter 1, 0.12-0.06j, 0.04+0.03j
Backoff                  drive set so that the peak output power (0.1% CCDF) without
                         predistortion is 2 dB below saturation (mean backoff 6.3 dB)
Loop delay               160 cycles from ``tx_out`` plus a windowed-sinc fractional delay of
                         8 cycles plus the fraction, so LOOP_DELAY = 36 + 168 = 204 for lag 0
RF switch                samples tagged with ``orx_sel`` while ``orx_en`` is high, noise for
                         96 cycles after every switch (SETTLE is programmed to 128)
ADC                      14 bits, full scale 2^13, PA output scaled by 0.7 (8.0 for the linear
                         loop of the alignment tests)
Signal                   16-QAM, raised cosine with roll-off 0.5, 8 samples per symbol, RMS 0.2
                         of full scale, its own seed on every channel, 16,384 samples shaped by
                         circular convolution and repeated without a seam
=======================  ==========================================================================

We take the backoff at the peak because at a mean backoff of 2 dB the 16-QAM peaks (PAPR 5.4 dB)
would sit beyond saturation, where no predistorter can reach. ACLR is the worse of the two adjacent
channels (width and spacing 0.1875 of the sample rate, Welch with 1,024-point Hann segments) measured
on the floating-point PA output over 8,192 samples.

Tests
~~~~~

====================================================  ======================================================================
Test                                                  Checks
====================================================  ======================================================================
test_regs: id_build_and_reset_values                  ID, BUILD and the reset value of every register of eight channel
                                                      blocks (absent channels read zero), an empty COMPLETION
test_regs: read_write_behaviour                       RW fields read back, RO and W1C ignore writes, unmapped addresses
                                                      read zero without PSLVERR and disturb nothing
test_regs: pulse_indirect_port                        PULSE_DATA advances the tap, 62 wraps to 0, the stage bit is kept
test_regs: interrupt                                  IRQ_STATUS set with the enable clear, ``irq`` follows
                                                      IRQ_STATUS and IRQ_ENABLE, W1C with zero and one
test_regs: access_in_and_after_reset                  no ready and no register change in reset, a write and a read in
                                                      the first cycle after reset complete with no wait state
test_regs: reset_in_traffic                           reset with a capture waiting and commands queued leaves empty
                                                      queues, reset registers, the switch off and no late record
test_pairing: pairing_registers                       BUILD[22:20], PAIRING of eight channels (absent channels and
                                                      bytes of absent terms read zero, bit 7 of each byte reads zero),
                                                      pairing and cross coefficients of both copies zero after reset
test_pairing: pairing_bad_command                     SOLVE with two equal enabled terms, d from M to 7, l of 0, −2,
                                                      −3, −4 completes BAD_COMMAND; equal terms with one disabled and
                                                      out-of-range fields of a disabled term pass to NO_CAPTURE
test_pairing: pairing_held_for_solve                  DR-11: a PAIRING write with the SOLVE of its channel queued behind
                                                      another channel's round, and one while it runs, complete with
                                                      PSLVERR and change nothing; a write to another channel completes.
                                                      The staged pairing (0x804) is the pushed one, memory and cross
                                                      coefficients match lstsq on the specified basis of that pairing
                                                      within 1e-3, the lock ends with the record, COMMIT makes the
                                                      pairing active and CLEAR zeroes both copies but not the register
test_pairing: pairing_zero_at_dr11_condition          DR-11 at equal conditioning: PAIRING 0 on channel 2 with the
                                                      envelope of the stimulus up to 0.88, recaptured until the memory
                                                      columns reach condition 311 to 700; the staged coefficients match
                                                      lstsq on the specified basis within 1e-3
test_pairing: pairing_pushed_at_dr11_condition        the same check with the pushed pairing of pairing_held_for_solve
                                                      on its own stimulus
test_pairing: pairing_well_scaled                     the same check with one term at d = 1, l = +3
test_commands: dispatch_errors                        BAD_COMMAND for every opcode and field range, BAD_CHANNEL with the
                                                      low channel bits, STATE, NOT_CONVERGED, NO_CAPTURE,
                                                      NOTHING_STAGED, STATUS snapshots, CLEAR
test_commands: queue_overflow                         sixteen queued, the seventeenth gets PSLVERR, the sticky flag and
                                                      IRQ_OVERFLOW, one record per accepted command
test_commands: completion_fifo_full                   sixteen records, IRQ_COMPL_FULL, slots hold their results and
                                                      complete in slot order after the pops
test_commands: busy_channel_does_not_block            a capture waiting for TDD blocks only its own channel, TIMEOUT
                                                      after WAIT_TIMEOUT, per-channel order
test_commands: capture_states                         NOT_ALIGNED, STATUS and its snapshot with a valid capture, CLEAR
test_commands: fault                                  power-limit trip, IRQ_FAULT, FAULT for every command but STATUS
                                                      and CLEAR, BAD_CHANNEL and BAD_COMMAND checked first
test_commands: commit_late_and_timeout                LATE behind and beyond 2^24, TIMEOUT keeps the candidate,
                                                      next_tdd without an edge times out, a commit that lands
test_capture: capture_each_channel                    both memories of every channel read back word for word against
                                                      the reference tap and the observation input at LOOP_DELAY
test_capture: capture_tdd_trigger                     the window starts at the first TDD-high reference sample
test_capture: capture_aborts                          TDD off, a gap, a wrong tag (also on the last word) and a gap on
                                                      the first word abort, a gap just before the window does not
test_capture: window_access_during_jobs               PSLVERR and zero during a capture and an ALIGN, normal reads with
                                                      only the lease held, PSLVERR on window writes
test_capture: alignment_lags                          lags 0, +-64 and inside align, +-65 and beyond give ALIGN_RANGE,
                                                      also with win 8 and 1
test_capture: alignment_fraction_gain_phase           fractions 0.1 to 0.5 with complex loop gains
test_capture: alignment_zero_capture                  a zero capture gives ALIGN_RANGE and SOLVE then NOT_ALIGNED
test_capture: alignment_every_sample_left_out         EP_PEAK 0 leaves every sample out of the gain sums, so ALIGN
                                                      gives ALIGN_RANGE as the model does, SOLVE then NOT_ALIGNED, and
                                                      the same capture aligns at the reset EP_PEAK
test_short_reset: one_cycle_reset_at_power_up         ``rst_n`` low for the first edge alone with the checkers on, then
                                                      every register and port at its reset value, every coefficient copy
                                                      identity and a round whose ALIGN and EP equal the model's
test_short_reset: one_cycle_resets_in_align           resets of one cycle at nine points in the last 1,500 cycles of an
                                                      ALIGN 8 of a 256-sample capture, in and between the gain passes,
                                                      with the checkers on: reset state as above, samples passing
                                                      straight through, then a CAPTURE and ALIGN with the model's lag,
                                                      fraction and gain, and a SOLVE with the model's EP
test_short_reset: two_cycle_resets_in_align           the same with resets of two cycles
test_adapt: three_rounds                              three kept bring-up rounds with default registers and the model's
                                                      status after every command, a rolled-back round repeated at most
                                                      twice, CAPTURE to commit-ready under 60,000 cycles, ACLR after the
                                                      third kept round at least 20 dB better than without predistortion
                                                      and within 1.5 dB of the model fitted on the rows of the kept
                                                      rounds, on the same output window
test_adapt: four_channels_interleaved                 sixteen commands of four channels in one queue all complete OK in
                                                      channel order and each channel's ACLR improves on its own PA
test_adapt: lease_timeout                             the waiting channel gets the buffer after LEASE_TIMEOUT, the old
                                                      owner then sees NO_CAPTURE
test_adapt: longest_capture                           the longest capture of the build (3956 with cross terms, 3960
                                                      without) aligns and solves with the delay at +64 and -64, one
                                                      sample more gives BAD_COMMAND
test_adapt: rollback_rules                            VERIFY rolls back on a worse PA, SOLVE then gives STALE_CAPTURE,
                                                      two later VERIFYs leave the active bank alone, no convergence from a
                                                      rolled-back round, SOLVE after COMMIT rolls back a commit on a worse
                                                      PA and decides a refit as its long-run EP says (see below)
test_adapt: commit_tag_in_flight_at_timeout           a tag that enters before WAIT_TIMEOUT completes OK after it, a later
                                                      one times out
test_adapt: fault_during_solve                        a trip ends the SOLVE with FAULT and the waiting CAPTURE of another
                                                      channel then runs
test_singular_solve: singular_after_verified_commit   R3-3 with SINGULAR_THRESHOLD 2.0 and CONV_THRESHOLD 1.0: a SOLVE that
                                                      keeps an unverified commit ends SINGULAR, records that commit's EP
                                                      without the convergence test and leaves both polynomial copies, and
                                                      the VERIFY after it neither rolls back nor tests. With VERIFY_MARGIN
                                                      -0.99 the next SOLVE rolls its commit back instead
test_singular_capture: single_tone_and_zero_capture   default registers but EP_PEAK 0x8000, channel 1: a tone of constant
                                                      envelope gives ALIGN_RANGE, then SOLVE NOT_ALIGNED and COMMIT
                                                      NOTHING_STAGED. The tone switched on inside the capture aligns,
                                                      SOLVE gives SINGULAR as the pivots computed in the test predict,
                                                      and COMMIT NOTHING_STAGED. A zero capture on channel 3 gives
                                                      ALIGN_RANGE, NOT_ALIGNED and NOTHING_STAGED. STATUS after every
                                                      command equals the model, every copy stays identity, the output
                                                      equals the input and no round counts
test_singular_capture: singular_flag_per_channel      the same cases on channels 3 and 0 while channel 2 fits and commits
                                                      a QAM capture. The SOLVE of the tone and the CAPTURE of channel 2 are
                                                      queued together, and so are both COMMITs. EP_PEAK is 0x8000 up to
                                                      those two records and then back at its reset value for the ALIGN and
                                                      SOLVE of channel 2. Channel 2 ends in POLY with round 1, the other
                                                      two stay IDLE with round 0
====================================================  ======================================================================

The last step of ``rollback_rules`` commits a refit of the kept bank on the good PA and lets the next
SOLVE measure it. A refit from one 1,024-sample capture at lambda 2^-20 is at times about three times
worse than the bank it replaces by the long-run EP, and the rule then rolls it back as it should, so the
step cannot assume a keep. The test takes the long-run EP of the refit and of the kept bank from the
loop model, expects a rollback when their ratio is above 1.25 times the threshold of the rule and a keep
when it is below 0.75 times, and accepts either outcome in between (see VERIFY statistics).

The alignment tests run a nearly linear loop (drive 0.05, memory filter 1, 0, 0), on which an aligned
capture gives an EP below 1e-3 after SOLVE (the model gives about 1e-6), while an error of one sample
gives more than 1e-2. The staged postdistorter must then have a gain, summed over its taps, within 0.01
of one for envelopes up to 0.3. The taps alone need not be identity, because the memory taps can take
up a residual fraction of a sample.

The floating-point model fits on the source rows that the block captured, found by locating the
start of each capture through the capture window, because the ACLR of the model itself spreads by
3 dB over output windows of 8,192 samples.

A single complex tone never reaches SOLVE at the top level. The delay search correlates squared
envelopes, and the envelope of a tone is constant, so V is zero or holds only the rounding of I and Q.
We set the tone to 0.494 of full scale, where (xi² + xq²)/2^16 in Q15 units lies halfway between two
integers, so that ex is the same on every sample, V is exactly zero and ALIGN gives ALIGN_RANGE.
Whatever its frequency or period, a tone of constant envelope leaves the search only the rounding of I
and Q to correlate, so it has no true peak to find. To reach SOLVE we switch the same tone on at
analysis sample 100, inside the correlation length. The source holds TDD low and then 168 zero rows
ahead of the tone, and a ``tdd_on`` capture pushed while TDD is low starts on the first zero row. The
search aligns this capture at lag 0.

The basis of the switched-on tone is still nearly singular, because the orders of one memory tap are
the same tone scaled by q_k of one envelope, except on the two samples where the PA's memory filter
ramps up. The test builds R from the aligned capture with the fixed-point basis of the correlator,
equilibrates it with a diagonal of 1 + 2^-20 and takes the Cholesky pivots in double precision. The
least pivot is 1.24e-6 against a SINGULAR_THRESHOLD of 1.53e-5, and the QAM capture of channel 2
gives about 1.9e-4. The same computation decides the expected status of every SOLVE in the module.

The tone lies above the reset EP_PEAK (0x2E00, 0.36 of full scale) on every sample. At that setting
ALIGN would leave every sample out of its gain sums and end with ALIGN_RANGE, and SOLVE would never
run. Firmware sets EP_PEAK to the 0.1 % CCDF amplitude of the channel's signal, which for a tone is the
tone itself, so the module writes 0x8000 (no sample left out) before the tone's commands and gives the
model the same value. The QAM channel of ``singular_flag_per_channel`` runs at the reset value, written
back once the tone's SOLVE has completed.

Command scripts
~~~~~~~~~~~~~~~

A command sequence that the requirements write out is kept as a script in ``dv/tests/cases/`` and
parsed by ``tb_control.read_script``. Each line is a command name, ``ch=`` and the fields of that
command in the notation of the requirements (``len=1024``, ``trig=tdd_on``, ``lambda=2^-20``,
``at=sample:0x3A000``), and each field is encoded as the command table of the interface
specification gives it. A missing, unknown or repeated field fails the test. ``STATUS ... ->``
names what the test reads back from SNAP_STATUS and SNAP_EP: state, round, error power and fault.
``bringup_ch2.txt`` holds the bring-up of transmitter 2.

Table adaptation
~~~~~~~~~~~~~~~~

The table tests run the same closed loop. The models check every status, both table copies bit for
bit (the model runs the LMS of ``units/lms.rst`` with softfloat on the block's aligned capture) and EP
within 1e-5. The directed tests of ``test_lms`` raise CONV_THRESHOLD to 1.0 and VERIFY_MARGIN to 1024,
so that two 256-sample rounds converge and no round rolls back, and use mu = 2^-4 after raising the PA
drive by 1.15, so that the adapted table moves far enough from unity to tell the banks apart.

========================================  ======================================================================
Test                                      Checks
========================================  ======================================================================
test_table_adapt: lms_model               the model's binary32 LMS against float64 with the update delay of 6
                                          (and 100 times farther with 0, 5 or 7), the update count, the 18-bit
                                          conversion, the control model's check order, table states, table
                                          rollback, mu range, ALIGN_RANGE rollback, SINGULAR and trips
test_table_adapt: table_rounds            polynomial rounds of 512 samples to convergence, LMS refused before,
                                          LMS rounds of 256 samples with COMMIT at next_tdd and VERIFY until
                                          TRACKING, SOLVE refused in TABLE, both table copies bit for bit
test_table_adapt_long: table_aclr         three kept polynomial rounds, a rolled-back round repeated at most
                                          twice as firmware does, then table rounds until TRACKING with default
                                          registers: ACLR at least 20 dB better than without predistortion and
                                          within 1.5 dB of the model after table adaptation; LMS cycles logged
test_bringup: bring_up                    the eight commands of the requirements on channel 2, read from
                                          their script, every status and the STATUS read-back against the
                                          model, the swap on sample 0x3A000
test_table_adapt_long: tracking_rounds    DR-6: ten rounds of LMS, COMMIT and VERIFY on a steady PA with no FAULT
                                          nor IRQ_FAULT, then a table commit on a changed PA rolled back by
                                          VERIFY, with the active table and ``tx_out`` restored
test_lms: refusals                        every LMS refusal in check order: BAD_COMMAND for stage, mu 0 to 3 and
                                          above 31 and sweeps 0, NOT_CONVERGED in IDLE and in POLY before
                                          convergence, STATE with a polynomial candidate staged, NO_CAPTURE,
                                          NOT_ALIGNED, STALE_CAPTURE, FAULT, and NOT_CONVERGED after CLEAR
test_lms: table_readback                  both table copies against the model after LMS, a refused SOLVE and
                                          COMMIT; a COMMIT at a sample index swaps on that sample; ``tx_out``
                                          with random gaps equals the sample-path model with the converted
                                          read-back table; CLEAR gives identity in all four copies
test_lms: full_scale_last_node            runs beyond full scale: node N-1 is adapted and read, bit-exact
test_lms: tracking_and_clear              two table rounds reach TRACKING as the model says, SOLVE gets STATE,
                                          CLEAR gives IDLE, round 0, EP 0, identity copies and pass-through
test_lms: reset_during_table_swap         a 2-cycle reset with the tag inside the gain table after its select
                                          flipped; an access in the first cycle after reset, selects 0, empty
                                          queues, identity copies and pass-through
test_lms: lms_meets_commands              window accesses during LMS get PSLVERR, another channel's CAPTURE
                                          waits for the lease, a trip during LMS gives FAULT and the waiting
                                          CAPTURE then completes with its own data
test_table_abort: lms_trip_in_table...    on every channel an LMS committed, so that the shadow is the bank that
                                          reset left identity, then the same LMS with the limit enabled 16, 40,
                                          64 and 96 cycles before an undisturbed one completes (timed on the
                                          completion interrupt). The shadow table copy must read identity or
                                          the whole result of the model's LMS, never a part of it, and CLEAR
                                          gives identity in every copy
========================================  ======================================================================

Adaptation results
~~~~~~~~~~~~~~~~~~

The float model of both tests is the closed loop of ``dv/model/lsq.py`` (``IlaLoop`` for
``three_rounds``, ``JointLoop`` with the gain table for ``table_aclr``) on the channel's signal and PA.
Every round fits over the source rows of a kept block round, with the basis built on the whole record
so that every row reads real samples before it, as the correlator does. Before every fit and every LMS
round the model delays the reference by the fraction of a sample, in steps of 1/256, that leaves the
least error after the gain normalization, because ALIGN delays the reference in the same way before
SOLVE and LMS. The model's output is the PA output of the source repeated without a seam, as the loop
plays it. The block's ACLR is taken on 8,192 output samples once the loop has processed all of them.

Measured on channel 2 of the default build, on the simulator, with default registers, both in the
fast build of the bench, on the design as it lands (the ALIGN gain over the samples that EP sums).
``test_adapt.three_rounds`` runs in ``make test`` and ``test_table_adapt_long.table_aclr`` in ``make
test-long``. Both ran in one ``make test-long`` call with the other long tests.

========================================================  ==============  ===================================
Result                                                    Target          Measured
========================================================  ==============  ===================================
CAPTURE to commit-ready (1,024 samples, 15 coefficients)  under 60,000    56,692 cycles at most
ACLR without predistortion (three_rounds, table_aclr)                     35.6, 35.2 dB (model 35.6, 35.2 dB)
ACLR after three polynomial rounds (three_rounds)         20 dB better    59.4 dB, 23.8 dB better (model 59.2 dB)
ACLR after table adaptation (table_aclr)                  20 dB better    58.3 dB, 23.1 dB better
Difference from the floating-point model after table      1.5 dB or less  0.1 dB below the model (58.4 dB)
adaptation
The same over 64 window starts (table_aclr)                               0.10 dB below to 0.03 dB above the
                                                                          model
LMS, 1,024 samples, 4 sweeps, 32 nodes                                    79,548 cycles from push to record
========================================================  ==============  ===================================

In ``three_rounds`` VERIFY rolled back the first attempt of round 2, and the repeated round 2 was kept
(rollback in the three-round test, below). The model found a fraction of 42/256 in every round, and
ALIGN 46/256 or 47/256.

``table_aclr`` follows the same firmware rule. VERIFY rolled back the first attempt at round 3, whose
SOLVE capture measured 2.533e-6 and whose VERIFY capture 8.083e-6, above the limit of 4.85e-6. The
repeated round 3 (baseline 3.461e-6, VERIFY 2.540e-6) was kept and the channel converged. The three
kept rounds gave 60.5 dB (model 60.4 dB), and two table rounds, both kept, reached TRACKING. The model
found 45/256 in all five rounds, and ALIGN 53/256 in every capture. On the design before the gain
change this test rolled back the same attempt (2.511e-6 against 7.896e-6) and gave 59.8 dB after the
polynomial rounds (model 59.9 dB) and 58.3 dB after the table rounds.

Window starts
^^^^^^^^^^^^^

ACLR over 8,192 samples of the 16-QAM record varies by about 4 dB with the start of the window, in the
block and in the model alike, because one peak (amplitude 0.406) lies above the envelope of every
capture and the polynomial extrapolates there. After TRACKING, ``table_aclr`` therefore also measures the final
banks over 64 windows, one every 256 samples over one source period, and logs the range. Only the
first of them, the window of the table above, is asserted. The test saves its records as
``table_aclr.pickle`` in the run folder, and ``dv/top/table_aclr_replay.py`` refits the model on the
same rows with and without the fractional delay.

===============================  ==============  ================  =========================
ACLR (dB)                        Test's window   64 window starts  Block minus model
===============================  ==============  ================  =========================
Block                            58.3            57.6 to 61.5
Aligned model (the test's)       58.4            57.7 to 61.6      −0.10 to +0.03, mean −0.05
Zero-delay model, same rows      58.1            57.4 to 60.7      +0.15 to +0.89, mean +0.52
===============================  ==============  ================  =========================

The first two rows come from ``make test-long`` (``test_table_adapt_long.test_table_aclr``) on the
design as it lands, and the replay gives the aligned model's figures again exactly. The same window one
sample short gives 58.2 dB on these banks. On the design before the gain change the block gave 57.4 to
61.7 dB over the 64 starts, 0.18 to 0.04 dB below its model.

Before that, the block ended 1.4 dB above its model (59.4 against 58.0 dB) in this test. A run with
the same captures, rolled-back attempt and EPs as that run explained the gap:

* The block's window was cut short. The test took the 8,192 samples that end on the present loop
  cycle, but the PA output of the loop trails that cycle by up to TB_DELAY and a block of 32. With even
  one sample missing, the Welch estimate loses its last 1,024-sample segment, and on these banks that
  segment holds four times the adjacent-channel power of an average one. That window gives 58.3 dB
  when complete and 59.4 dB one sample short, so this accounts for 1.2 dB. The same fault put the
  earlier polynomial figure at 59.7 dB, where the complete window gives 59.9 dB.
* The model fitted at zero delay, while ALIGN delays the reference by 52/256 or 53/256 of a sample
  here. A zero-delay fit follows that delay with its causal memory taps only in part and lands 0.4 dB
  below the aligned model on the test's window, which itself lies 0.2 dB above the block.

The tests now take the latest window that the loop has processed in full, or wait for it
(``last_window`` and ``output_window`` in ``dv/top/tb_loop.py``). They do not wait where the window
would end on the present cycle, because a wait of even a block moves every later command and capture.

A third fault did not touch the test's window but did touch the window starts. The model's output
started from a zero history on row 0 of the record, which put a transient of up to 0.08 into the
first samples. With the memory taps of the aligned model it lowered the 32 windows that hold row 0 by
1.0 dB on average, and by up to 2.0 dB. The model now takes the middle of three copies of the record.

``test_table_adapt_long.tracking_rounds`` (DR-6) passed on the design as it lands, in the fast build
(``make test-long``, 2 min 29 s). All ten tracking rounds (256 samples, mu 2^-9, one sweep) were kept
in TRACKING with EPs of 5.17e-6 to 1.13e-5, every LMS completed 5,820 cycles after its push, and no
FAULT or IRQ_FAULT was seen. The last table (mu 2^-4, four sweeps, 20,418 cycles) had a baseline of
8.640e-6 and a rise limit of 1.630e-5, the float model put its EP on the changed PA at 4.817e-3, and
VERIFY rolled it back. On the design before the gain change the ten EPs were 5.36e-6 to 9.18e-6 and
the last baseline 6.969e-6.

Cross terms in adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~

The float model of the structure (``dv/model/gmp.py``) builds the memory columns of ``dv/model/lsq.py``
and, for every enabled term j, the columns ``s(n−d_j) q_k(|s(n−d_j−l_j)|)`` for k = 2 to K. It runs the
closed loop of ``dv/model/lsq.py`` on these columns, so its rounds, fractional delay and output are
those of the adaptation results above. A round fits over the rows of the block's capture with the basis
taken on the whole record, so every row reads real samples before and after it, as the correlator
does. The zero-delay fit is still available (``fractional`` off), and only ``all_channels_adapt`` of
``dv/params`` uses it. The solver check uses the model's
integer basis instead, with the envelope, Horner, order shifts of the cross columns and rounding of
``units/observation.rst``, so that lstsq solves the problem the solver is given.

The linearization runs use the pairing term 0 at d = 0, l = +1 and term 1 at d = 0, l = −1 (PAIRING
0x00007111). Channel 2 runs with that pairing and channel 3 with PAIRING 0 on the same 16-QAM signal
and PA, so the two differ only by the structure, and each has its own float model fitted on the source
rows of its kept rounds. The second PA puts the filter 1, 0.3+0.15j, −0.1+0.08j ahead of the TWT and
keeps the usual filter behind it, with the drive again set for 2 dB peak backoff.

On these two PAs the cross terms gain little. After the table rounds the block gained 0.7 and 1.2 dB and
the zero-delay float model 1.6 and 3.0 dB, which is close to the 1.5 dB tolerance of the gain
comparison. A block whose cross terms added nothing could pass there, so those runs also read the active
banks. The small gains are a property of the two PAs, whose memory the memory columns already follow,
and not a pass of the feature.

Supply-line PA
^^^^^^^^^^^^^^

To show that the terms linearize we use a PA with the envelope memory they model
(``SupplyLineAmplifier`` in ``dv/model/pa.py``). The TWT of the requirements is fed from a supply line
whose droop follows the change of the drive envelope around each sample:

* ``b(n) = 0.6 |v(n+1)| − 0.4 |v(n−1)| − 0.2 |v(n−2)|``, where v is the drive into the TWT.
* The TWT output is scaled by (1 − 0.5 b(n)) e^(j b(n)), with the phase in radians. The taps of b sum
  to zero, so the static AM/AM and AM/PM stay those of the TWT.
* The usual three-tap memory filter follows, and the drive is set for 2 dB peak output backoff of this
  PA on the channel's own signal.

The line reads one sample ahead, so the streaming PA of the loop answers one sample late and ALIGN finds
lag 1. The pairing 0x00007111 matches the lead and the first lag of the line. The tap at n−2 has no
term and is left in the residual.

The constants were chosen on the float model alone, before the design ran on the PA. With channel 2's
16-QAM (raised cosine 0.5), three ILA rounds at lambda 2^-20 with PAIRING 0 and then three more with
0x00007111, the cross model starting from the memory coefficients of the first stage, five sets of
random capture rows gave the zero-delay column below. The model that the test uses aligns every capture
by its best fraction of a sample before the fit, as ALIGN does. This PA delays its output by about 0.2
of a sample, which the causal memory taps of a zero-delay fit follow only in part. The aligned column
comes from the same five row sets.

=====================================  =============  =============
Float model, supply-line PA (dB)       Zero delay     Aligned
=====================================  =============  =============
No predistortion                       31.5           31.5
Three rounds, no term                  42.4 to 43.2   44.1 to 45.2
Three more rounds, two terms           51.5 to 53.6   52.8 to 54.7
Gain from the terms                    9.0 to 10.7    8.2 to 10.2
=====================================  =============  =============

``test_xterm_memory_long.test_xterm_memory_aclr`` runs the same sequence on channel 2 of the block,
with COMMIT now and VERIFY after every round, and fits each stage's float model on the source rows of
the rounds that the block kept. It fails when the model's own gain on those rows is below 5 dB, so
that the gain check can always tell a fitted cross term from an empty one.

Solver captures
^^^^^^^^^^^^^^^

The lstsq captures need an envelope spread over the whole range of the orthogonal set. On the loop's
16-QAM the equilibrated R of the default pairing has a condition number above 1e4, so these tests send
a white signal uniform on the disc of full-scale radius through the PA at drive 0.15, with the ADC
scale raised to 1.4. The condition number is steep in the peak of y~: with the disc radius at 0.95 it
reached 2,400 at K = 7, M = 4. Two captures of the model's loop gave 25 to 67 for the pairings of the
default build and 34 to 202 at K = 7, M = 4 with four terms. The test fails as a wrong stimulus
when a capture exceeds 1e3.

Tests
^^^^^

==========================================================  ======================================================================
Test                                                        Checks
==========================================================  ======================================================================
test_xterm_adapt: xterm_model                               the float structure recovers a record that is exactly a structure
                                                            (1e-8), its Cholesky equals lstsq (1e-9), the disc stimulus stays
                                                            within condition 1e3, cross tables equal their polynomials, the
                                                            integer Horner lies within 1e-3 of the float polynomials, a q_1
                                                            cross column is a memory column, and the PAIRING encoding and the
                                                            SOLVE pairing checks
test_xterm_adapt: solve_matches_lstsq                       one capture of channel 0, then a SOLVE for each of: the
                                                            linearization pairing, the lead and lag 3 at d = M−1, one term in
                                                            the last slot alone, and with four terms every term enabled. The
                                                            shadow copy (memory and cross coefficients) within 1e-3 relative of
                                                            lstsq on the integer basis, cross coefficients of disabled terms
                                                            zero, and the shadow pairing equal to the one written
test_xterm_adapt: round_cycles                              CAPTURE to commit-ready on the loop: PAIRING 0 under 60,000 cycles,
                                                            the linearization pairing (n = 23) under 120,000
test_solve_pairing_change: ila_after_cross_bank             a bank with term 1 (d = 0, l = +1) committed and verified, then a
                                                            capture of 256 and SOLVE ila with PAIRING 0: the staged copy within
                                                            1e-3 of lstsq of the target that the active bank regenerates, its
                                                            cross term included (condition number at most 1e3), no staged cross
                                                            coefficient and a zero staged pairing; also at (1,7,4,64,4) and at
                                                            (1,4,4,16,1) with term 0
test_solve_pairing_change: two_pass_after_cross_bank        the same with two_pass, the second fit on x_al against the replica
                                                            of the first
test_solve_pairing_change: round_cycles_after_cross_bank    PAIRING 0 after a committed bank with the linearization pairing,
                                                            whose cross tables the replica load converts: CAPTURE to
                                                            commit-ready under 60,000 cycles
test_xterm_adapt: xterm_three_rounds                        three kept polynomial rounds on each channel, a rolled-back round
                                                            repeated at most twice on its own channel as firmware does: ACLR with
                                                            cross terms at least 20 dB better than without predistortion and
                                                            within 1.5 dB of its model, its gain over channel 3 within 1.5 dB of
                                                            the models', and the active bank of each channel holding its own
                                                            pairing with cross coefficients on exactly its enabled terms
test_xterm_adapt_long: xterm_table_aclr                     as xterm_three_rounds, then table rounds (mu 2^-9, 4 sweeps, COMMIT
                                                            now) until both channels reach TRACKING, with the targets taken
                                                            after table adaptation
test_xterm_adapt_long: xterm_table_aclr_prefilter           the same on the PA with a filter on each side of the TWT
test_xterm_memory_long: xterm_memory_aclr                   the supply-line PA on one channel, three kept rounds in each stage
                                                            under the same repeat rule: ACLR with the two terms within 1.5 dB of
                                                            its model, and the gain over the same channel's figure with no term
                                                            within 1.5 dB of the model's gain, which must be at least 5 dB. The
                                                            active bank holds the pairing written, with cross coefficients on
                                                            exactly its enabled terms
==========================================================  ======================================================================

Linearization results
^^^^^^^^^^^^^^^^^^^^^

Measured on the simulator at the default build, in the fast build of the bench, by one ``make
test-long`` on the design as it lands, whose ALIGN gain leaves out the samples that EP leaves out. All
four run in ``make test-long``: ``xterm_memory_aclr`` in ``test_xterm_memory_long``, ``xterm_three_rounds``
in ``test_xterm_adapt`` and the two table runs in ``test_xterm_adapt_long``. Every figure is an ACLR in
dB, the block's with its aligned float model's in parentheses. The supply-line run gives both stages of
channel 2, the others channel 3 without terms and channel 2 with them, after three rounds or after the
table rounds. Each channel counts its own polynomial rounds and repeats a rolled-back one at most twice,
as firmware does (``interface.rst``). In these runs every VERIFY kept its round at the first attempt,
on every channel, and all four pass.

==========================  ===================  ============  ============  ============  ===========
Test                        PA                   No DPD        No term       Two terms     Gain
==========================  ===================  ============  ============  ============  ===========
xterm_memory_aclr           supply line          30.8 (30.8)   44.5 (44.6)   53.4 (53.6)   +8.8 (+9.0)
xterm_three_rounds          requirements'        34.8 (34.8)   59.5 (59.3)   60.5 (60.6)   +1.0 (+1.3)
xterm_table_aclr            requirements'        34.8 (34.8)   59.6 (59.5)   60.5 (60.7)   +0.9 (+1.2)
xterm_table_aclr_prefilter  filter on each side  34.4 (34.4)   59.1 (58.9)   60.4 (60.4)   +1.3 (+1.5)
==========================  ===================  ============  ============  ============  ===========

With the terms the block lies within 0.2 dB of its model in every run, and its gain within 0.3 dB of the
model's, against 1.5 dB for both. After the polynomial rounds the active banks held the pairing written,
with cross coefficients on exactly the enabled terms. Both channels reached TRACKING after two table
rounds in both table runs, each table round kept at its first attempt.

The block's figures are now taken on the latest 8,192-sample window that the loop has processed in
full (``last_window`` and ``output_window`` in ``dv/top/tb_loop.py``), as in the adaptation results.
The comparisons used to take the 8,192 samples that end on the present loop cycle, which the PA output
trails, so a window could miss its last Welch segment. The wait before the measurement is unchanged
and the window is read without a further wait, so the measurement moves no later command or capture.
Every round was kept at its first attempt, as in the earlier runs. On the design before the gain
change and with the old window, the block gave 30.7, 44.6 and 53.6 dB (+9.0 dB) on the supply-line
PA, and gains of +0.7 to +1.2 dB (model +0.9 to +1.4 dB) on the other two PAs. We did not separate the
share of the gain change from that of the window.

The four comparisons ran in one ``make test-long`` call with the other long tests, four at a time at
a load of 17 to 26. The runner gave 6 min 45 s of wall time for ``xterm_memory_aclr``, 8 min 20 s for
``xterm_three_rounds``, and 14 min 35 s and 14 min 53 s for the two table runs. Earlier runs of the
three comparisons on the requirements' and prefilter PAs took 50 to 68 minutes on a loaded machine in
the checked build of the bench.

The first runs, on the design before the gain change, fitted the float models at zero delay, which gave
the figures below. The block's figures were those of the aligned runs on that design, because the model
only judges the block. ALIGN found fractions of
48/256 to 58/256 on the supply-line PA, 41/256 to 47/256 on the requirements' PA and 75/256 to 80/256 on
the prefilter PA. A fit at zero delay has to follow that delay with causal memory taps. On the
requirements' and prefilter PAs the aligned model gained 1.2 to 2.6 dB on the channel without terms and
0.6 to 0.9 dB on the one with them. The larger delay of the prefilter PA widened the gap, so its gain
check failed (+1.2 dB against the model's +3.0 dB), and the supply-line run failed its ACLR check.

==========================  ============  ============  ===========
Zero-delay model            No term       Two terms     Gain
==========================  ============  ============  ===========
xterm_memory_aclr           43.0          52.0          +9.0
xterm_three_rounds          58.2          60.0          +1.7
xterm_table_aclr            58.4          60.0          +1.6
xterm_table_aclr_prefilter  56.5          59.5          +3.0
==========================  ============  ============  ===========

Solver and round time
^^^^^^^^^^^^^^^^^^^^^

Measured on the simulator at the default build by ``test_xterm_adapt`` and ``test_solve_pairing_change`` in ``make test``:

===================================================  ==============  ========================================
Result                                               Target          Measured
===================================================  ==============  ========================================
CAPTURE to commit-ready, PAIRING 0 (n = 15)          under 60,000    56,696 cycles (round_cycles)
CAPTURE to commit-ready, two terms enabled (n = 23)  under 120,000   108,878 cycles (round_cycles)
PAIRING 0 after a committed bank with two terms      under 60,000    58,658 cycles
                                                                     (round_cycles_after_cross_bank)
Solver against lstsq, three pairings                 1e-3 relative   2.2e-7, 8.3e-8 and 8.7e-8 for
                                                                     0x00007111, 0x00007535 and 0x00002300
                                                                     at condition 22, 53 and 26
                                                                     (solve_matches_lstsq)
===================================================  ==============  ========================================

Both rounds of ``round_cycles`` staged the pairing that was written. The round with the two terms read
cross coefficients up to 0.195 in magnitude on both, and the round with PAIRING 0 read none.

``test_xterm_lstsq`` (``make test-long``) makes the lstsq check on the largest build, (1,7,4,64,4), with
every cross term enabled (PAIRING 0x27133771, n = 52). On the design as it lands the staged
coefficients lay 2.47e-7 from lstsq on the integer basis at condition number 56, and the test passes.
They lie 3.43e-3 from lstsq on the float basis, which the test logs and does not check.

DR-11 fit check at equal conditioning
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DR-11 checks compare the staged coefficients with lstsq on the specified basis. Its memory columns
are those of the correlator, and its cross columns are the products ``s(n−d) q_k(|s(n−d−l)|)``
themselves, neither rounded nor saturated, which are the sums the solver is specified to see once the
order shifts are undone. We ran the check with the same capture length, lambda, PA and white stimulus on
captures whose condition number lies within a factor 1.5 of that of ``pairing_held_for_solve``: with
PAIRING 0 (the envelope reaching only 0.88, so that the memory columns alone are as badly conditioned),
with the pushed pairing alone and with one term at d = 1, l = +3.

An earlier form of the check built its cross columns at Q15 without the order shift and saturated them
to 18 bits, a basis that the specification does not define. With independent neighbours ``|q_4|`` and
``|q_5|`` reach 10 and 15 where the neighbour envelope is small, so those values were clamped, and that
reference lay 3.1e-3 to 5.2e-3 from lstsq on the specified basis. It was replaced by the specified basis
with the same stimulus and the same 1e-3 limit.

Each row is one ``make test BENCHES=dv/top ONLY=test_pairing.<test>`` run of the named test on the
design as it lands. The condition number is that of the reference's basis.

=================================  ==========  ==  =========  ===================
Test                               PAIRING     n   Condition  Relative error
=================================  ==========  ==  =========  ===================
pairing_held_for_solve             0x00007111  23  484        3.6e-5 (passes)
pairing_pushed_at_dr11_condition   0x00007111  23  632        5.3e-5 (passes)
pairing_well_scaled                0x00000033  19  511        4.4e-5 (passes)
=================================  ==========  ==  =========  ===================

With the order shifts of the correlator the cross-term fits lie about ten times further from lstsq
than a memory-only fit at the same conditioning, still twenty times inside the 1e-3 of the requirement.

Error power and VERIFY
~~~~~~~~~~~~~~~~~~~~~~

``test_ep_accuracy.ep_spread_steady_bank`` (``make test-long``) measures what limits one EP. After two
rounds on the closed-loop PA it runs 20 VERIFYs of the held bank at random intervals and 10 with the
PA drive raised by 3.5 %, reads each capture through the window and computes EP independently in
floating point with the loop's exact delay, gain and phase. Every SOLVE and VERIFY EP must equal the
model's within 1e-4, lie within 25 % of the best EP of its capture and align at lag 0, and the worse
PA must reach three times the steady long-run EP. The shares of delay, Farrow filter, gain, lane
rounding and converter are logged, and the figures are in ``units/observation.rst``.

The test passes. Measured with ``make test-long ONLY=test_ep_accuracy`` in the fast build (3.5
minutes at a load of about 22), and again in the ``make test-long`` call of the VERIFY statistics,
which gave every figure of the table and of the shares below once more:

=========================================  ================  ==========================================
Result                                     Required          Measured
=========================================  ================  ==========================================
SOLVE and VERIFY EP against the model      within 1e-4       equal to four digits in all 32
Lag                                        0                 0 in every capture, mu 50 to 51
Steady bank, 20 VERIFYs                                      2.17e-6 to 5.08e-6 (median 2.82e-6)
Block EP over the best EP of the capture   at most 1.25      0.99 to 1.16 (mean 1.01) in the steady
                                                             bank, 1.00 to 1.03 with the worse PA
Worse PA over the steady long-run EP       at least 3        4.39 (7.13 without the peaks)
=========================================  ================  ==========================================

The gain pass of ALIGN now leaves out the samples that EP leaves out (``units/observation.rst``,
complex gain). The gain share fell to 3.6e-8 on average (1.4 % of the best EP) and 8.5e-8 at most.
The largest ratio, 1.16 in VERIFY 17, comes from the delay, because mu is 50 there against a best
delay of 50.79/256 (a share of 3.6e-7).

Before that change the gain pass summed every sample of the capture, and two VERIFYs of the steady
bank read 1.30 and 1.25 times the best EP of their capture. Their gain shares were 1.09e-6 and
6.95e-7, while the shares of delay, Farrow filter, lane rounding and converter lay within 5e-8 each.
The gain then minimised the error over samples that EP does not sum, where the PA compresses.

The first run on this design failed on every EP as well, by up to 6.9 %. The test's observation model
read the build as one without cross terms, so it summed a window three samples ahead of the block's.
The test now gives that model the cross terms of the build under test.

VERIFY statistics
~~~~~~~~~~~~~~~~~

These tests run the closed loop on channel 1 with default registers. Rounds of CAPTURE (1,024 samples,
tdd_on), ALIGN (window 64), SOLVE (ila, lambda 2^-20), COMMIT (now) and VERIFY first bring the channel
to convergence. Every status is checked against the control model, and the log gives the baseline and
the VERIFY EP of every trial. The modules named ``_long`` run in ``make test-long`` and the short ones
in ``make test``.

Unchanged bank
^^^^^^^^^^^^^^

Firmware can stage a candidate equal to the active bank only through the gain table. A SOLVE result
is a new fit, the coefficient window is read-only and CLEAR returns the channel to IDLE, where VERIFY
is refused. An LMS with mu 2^-31 and one sweep of 1,024 samples moves a node by at most 1,024 · 2^-31
times the largest product of the reference and error magnitudes. With both below 2 in full-scale units
this is under 2e-6, well inside half a step of the 18-bit table (2^-16), so the staged table converts
to exactly the active one. A trial is CAPTURE, ALIGN, that LMS, COMMIT and VERIFY on the converged
polynomial:

* both table copies are read through the coefficient window, and the staged copy must convert to the
  active one node for node, so that the candidate is the active bank,
* the staged table must equal the model's LMS bit for bit, and every EP the model's within 1e-5,
* the LMS EP is the baseline and the VERIFY recapture measures the same bank again, which is exactly
  the pair of EPs that the sequencer compares in service,
* the test applies the rise test to this pair itself, in binary32 with VERIFY_MARGIN and VERIFY_FLOOR
  read back from the registers, and the design must decide the same.

Refits and decision accuracy
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A refit trial is one more round on the unchanged PA. After its COMMIT the test reads the active
coefficients through the window, and the floating-point loop model gives their long-run EP over the
whole 16,384-sample source, with the best fractional delay and the peaks left out as the block leaves
them out. The ratio of this EP to that of the bank the refit replaced (the last kept bank) is compared
with the threshold of the rule at the replaced bank's long-run EP, (1 + VERIFY_MARGIN) + VERIFY_FLOOR /
EP, which is 1.90 on this loop. A VERIFY agrees when it rolls back a refit above the threshold or keeps
one at or below it. A refit whose ratio lies within 25 % of the threshold agrees either way, because
two captures of one bank give EPs up to 1.8 times apart, so one VERIFY cannot place a bank that close
to the threshold.

The same runs at lambda 2^-16 and with the longest capture measure the rollback rate that firmware can
expect from tracking refits. The channel converges on 1,024-sample rounds at lambda 2^-20 first,
except in one run at lambda 2^-16 that converges at 2^-16 as well. The longest capture is 3,956
samples in the default build (the CAPTURE range), so a 4,096-sample capture cannot be asked for, and
a round on it takes three times as long, so that run has ten refits and allows one disagreement as
the twenty-refit rule does.

Worse bank
^^^^^^^^^^

The SOLVE uses lambda 2^-8, which shrinks the equilibrated fit. The loop model must give the committed
bank a long-run EP at least three times that of the converged bank, and VERIFY must roll it back.

Results
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 52 8 20 20

   * - Test
     - Trials
     - Required
     - Last run
   * - ``test_verify_unchanged.verify_keeps_unchanged_bank``
     - 4
     - no rollback
     - 0 of 4
   * - ``test_verify_unchanged_long.verify_keeps_unchanged_bank_20``
     - 20
     - at most one rollback
     - 0 of 20, on the design as it lands
   * - ``test_verify_accuracy.verify_decision_accuracy``
     - 3
     - 3 agree
     - 3 agree, 2 rolled back
   * - ``test_verify_accuracy_long.verify_decision_accuracy_20``
     - 20
     - at least 19 agree
     - 18 agree, 7 rolled back, on the design as it lands, listed as failing
   * - ``test_verify_accuracy_long.verify_refits_tracking_lambda_20`` (lambda 2^-16 after bring-up at 2^-20)
     - 20
     - at least 19 agree
     - 19 agree, 1 rolled back, on the design as it lands
   * - ``test_verify_accuracy_long.verify_refits_tracking_lambda_from_bring_up_20`` (lambda 2^-16 throughout)
     - 20
     - at least 19 agree
     - 19 agree, 1 rolled back, on the design as it lands
   * - ``test_verify_accuracy_long.verify_refits_longest_capture_10`` (3,956 samples)
     - 10
     - at least 9 agree
     - 10 agree, none rolled back, on the design as it lands
   * - ``test_verify_stats.verify_keeps_good_bank`` (refits)
     - 3
     - no rollback
     - 2 of 3, on the design as it lands, listed as failing
   * - ``test_verify_stats.verify_rolls_back_worse_bank``
     - 3
     - three rollbacks
     - 3 of 3
   * - ``test_verify_stats_long.verify_keeps_good_bank_20`` (refits)
     - 20
     - at most one rollback
     - 7 of 20, on the design as it lands, listed as failing
   * - ``test_verify_stats_long.verify_rolls_back_worse_bank_20``
     - 20
     - at least 19 rollbacks
     - 20 of 20, on the design as it lands

The long runs were measured on the design as it lands, whose ALIGN gain leaves out the samples that
EP leaves out, in one ``make test-long`` call, and ``verify_keeps_good_bank`` and
``verify_decision_accuracy`` in one ``make test`` call. The short runs of the unchanged and the worse
bank were not rerun on this design.

The refit tests of ``test_verify_stats`` keep the target of an unchanged bank, although a refit is not
an unchanged bank. ``verify_keeps_good_bank_20`` rolled back refits 2, 3, 8, 9, 15, 19 and 20. Five of
them are 2.49 to 3.13 times worse than the bank they replaced by the long-run EP, so the rule is right
to roll them back. Refits 8 and 9 are good refits rolled back. Their long-run EPs are 1.10 and 1.37
times the bank they replaced, but their baselines measured 2.06e-6 and 2.18e-6 and their VERIFYs 2.81
and 2.79 times that. Refits 10 and 17 (1.82 and 1.58) were kept in the band where either decision
agrees. ``verify_keeps_good_bank`` runs the first three of these refits and rolls back two.

``verify_decision_accuracy_20`` runs the same refits from the same seed and made the same twenty
decisions, so 18 of 20 agree with the long-run EP against the 19 it requires, and it fails. It is
listed as failing with refits 8 and 9 as the two disagreements. A second ``make test-long`` of both
tests made the same twenty decisions at the same ratios, and the runner reported both as listed
failures.

We traced both captures of every refit of this run in a copy of the test that hands a trace list to
``refit_trials``, as the run from bring-up does. The copy made the same twenty decisions at the same
EPs. In all 40 captures the analysis window started on the row the test reads back, with no sample
of TDD low or of a wrong tag, and the block's lag, coarse fraction, fraction, gain and EP equalled the
model's on the same buffers. ``dv/top/verify_trace_replay.py`` puts all four captures of refits 8 and
9 at the fraction of least EP (mu 45). The two disagreements therefore come from the rise test on two
windows of the source, as the float EPs of the traced rows show:

=============================================  ===========  ===========
Float EP on the traced rows                    Refit 8      Refit 9
=============================================  ===========  ===========
Kept bank, SOLVE rows                          2.03e-6      2.68e-6
Kept bank, VERIFY rows                         5.24e-6      2.39e-6
Refit, VERIFY rows                             5.80e-6      6.04e-6
Block VERIFY EP over baseline                  2.81         2.79
Refit over kept bank, long run                 1.10         1.37
=============================================  ===========  ===========

Refit 8 is 1.11 times the kept bank on its VERIFY rows, but the kept bank reads 2.59 times higher on
those rows than on its SOLVE rows. Refit 9 is 2.53 times the kept bank on its VERIFY rows and only 1.37
times over the whole record, so that one window judges it far worse than the long run does. Neither
is a fault of the block.

On the design before the gain change the same run rolled back refits 3, 4, 9, 10 and 16, and 19 of
20 agreed. The gain change moves the aligned observation and so every fitted bank, and the two runs
cannot be compared refit by refit. The floating-point model with the same procedure rolled back 1 to
10 of 20 such refits (median 5.5) before the gain change, and was not rerun.

At lambda 2^-16 after bring-up at 2^-20, 1 of 20 refits was rolled back and 19 of 20 decisions agree
with the long-run EP. Refit 7 is the one disagreement (VERIFY 2.11 times its baseline, long-run EP
1.31 times the bank it replaced), and refit 6 (1.57) was kept in the band where either decision
agrees. The nineteen kept refits lie at 0.62 to 1.57. On the design before the gain change this run
rolled back 2 of 20, also with 19 agreeing.

With lambda 2^-16 from bring-up, 1 of 20 refits was rolled back and 19 of 20 decisions agree. Refit 9
is the one disagreement. Its VERIFY measured 2.16 times the baseline, while its long-run EP is 1.29
times the bank it replaced. Refits 8 (1.43) and 19 (1.59) were kept in the band where either decision
agrees, and the nineteen kept refits lie at 0.63 to 1.59. On the design before the gain change this
run rolled back 2 of 20, with 19 agreeing, and on the design before the register-file storage and the
repeated probe rounds it gave 17 of 20, with VERIFYs at 2.40, 11.2 and 2.00 times the baseline of
refits that the long-run EP puts at 0.91, 0.89 and 1.24.

The worse banks of ``verify_rolls_back_worse_bank_20`` were all rolled back. The model puts their
long-run EP at 23.7 to 41.3 times that of the converged bank (6.80e-6), and VERIFY measured 19.9 to
42.2 times the baseline (median 27.8). On the design before the gain change the figures were 16.9 to
28.0 times a converged bank of 9.44e-6, and 15.5 to 29.0 (median 20.2).

Rollbacks from a misaligned capture
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A factor of 11 is well outside what two captures of one bank give. We found its cause in the model of
the alignment, which the block matches bit for bit (every capture of ``test_ep_accuracy`` and of the
directed test below is checked for it).

The probes can move the fraction at most 32/256 of a sample away from the coarse fraction of the
envelope parabola. On this loop the coarse fraction of a 1,024-sample capture misses the best delay by
up to 78/256, and where it misses by more than 32/256 the fraction keeps the rest of the error. The EP
of such a capture is 9 to 82 times the least EP of the same capture, so the VERIFY of a good refit rolls
it back, and a SOLVE on such a capture fits from a misaligned baseline.

``dv/top/verify_refit_model.py`` runs the procedure of the refit tests on the loop model: captures
quantised as the block captures them, the bit-exact alignment and EP, fits in floating point. With
seed 1, six bring-up rounds and 60 refits at lambda 2^-16, VERIFY over baseline was 0.46 to 37.4
(median 0.96). Three refits were rolled back. Two had long-run ratios of 2.00 and 1.84, close to the
threshold of 1.90. The third had a long-run ratio of 1.12 and measured 37.4 times its baseline,
because its VERIFY capture had a coarse fraction of 56 and was aligned at mu 24, where the best delay is
at 0. With seed 2 no capture of the 60 refits was misaligned, VERIFY over baseline was 0.34 to 2.48
(median 0.97), and the two rollbacks had long-run ratios of 1.49, inside the band where either
decision agrees.

We scanned every 32nd window of the source with the bank after six model rounds at lambda 2^-16. Six
of 512 windows give an EP over five times the least EP of their capture:

=============  ===============  ==========  ==================  ========================
Window start   Coarse fraction  mu          EP over least EP    mu with repeated probes
=============  ===============  ==========  ==================  ========================
3200           53               21          25.3                0 (1.00)
4736           −59              −27         37.5                0 (1.00)
4928           48               16          13.2                0 (1.00)
6400           78               46          81.6                1 (1.00)
8768           −44              −12         9.3                 0 (1.00)
14336          61               29          36.2                1 (1.02)
=============  ===============  ==========  ==================  ========================

The window start is the source row at capture address 0 of channel 1, and the best delay is at
fraction 0 on this loop. The last column repeats the probe round, centred on the last fraction, for
as long as the vertex offset is clamped at 32 (at most four more rounds, so that -160 .. 160 is
covered), and gives the EP over the least EP in parentheses. This change to the alignment and its
model removes the misaligned captures. It adds three probe passes, about 1,000 cycles, to each
repeated round, and the alignment now makes it (``units/observation.rst``, repeated rounds).

``test_verify_trace.verify_alignment_at_traced_windows`` is the directed case, with the stimulus of the
refit tests. After one bring-up round at lambda 2^-16 it places four VERIFYs with the TDD flag, so that
their analysis windows start at source rows 6468, 4804, 3268 and 1092 (the first three are windows of
the table above, the last one aligns well). For each it checks the window's rows and tags, the block's
lag, coarse fraction, fraction and EP against the model on the same buffers, and an EP within 25 % of
the least EP of the capture, as ``test_ep_accuracy`` requires.

Its run on the design before the cross terms placed every window on the intended row with no wrong
tag, and the block's lag, coarse fraction, fraction and EP equalled the model's on all four. After the
block's own bring-up round the best delay of this loop lies at 46/256, not at 0 as in the model's
bank, so the coarse misses differ from the table above but have the same source. The test fails on
the first three windows:

==========  ===============  ==========  ===========  ================  ===============
Row         Coarse fraction  mu          EP           Least EP (mu)     Over least EP
==========  ===============  ==========  ===========  ================  ===============
6468        118              86          1.077e-3     5.23e-5 (46)      20.6
4804        −9               23          3.483e-4     3.92e-5 (46)      8.9
3268        95               63          2.104e-4     2.67e-5 (46)      7.9
1092        49               46          2.289e-5     2.29e-5 (46)      1.00
==========  ===============  ==========  ===========  ================  ===============

With the repeated probe rounds, on the design with the cross terms built, the test passes. The
windows at rows 6468, 4804 and 3268 align at mu 46, 45 and 46 from coarse fractions 116, −10 and 94,
with EPs of 5.23e-5, 3.92e-5 and 2.71e-5, at most 1.00 times the least EP of each capture, and equal
to the model's. Before that change the block did what the alignment note then specified. A VERIFY capture like the first three rolls
back a good refit, and a SOLVE capture like them gives a baseline too high, so a worse refit can be
kept. The factor of 11.2 in the twenty-refit run fits such a capture. The factors of 2.40 and 2.00 fit
either a capture aligned a few 1/256 off or the spread of the windows, since the model's refits reached
2.48 over their baseline with every capture aligned, and only a trace of that run can tell them apart.

The twenty-refit run traces both captures of every refit without reading a register, so its
decisions stay those of an untraced run. Each refit is saved as ``refit_NN.pickle`` in the run's
folder, and ``dv/top/verify_trace_replay.py`` repeats the trace and searches the best fraction of each
capture without the simulator. The search steps by 1/256, because the EP of a capture can rise by a
third one step away from its least.

On the design as it lands the run had no misaligned capture. In all 40 captures the block's lag,
coarse fraction, fraction, gain and EP equalled the model's, and every capture was aligned at mu 45.
Both captures of refit 9, the one rollback, lie at the fraction of least EP. The rollback comes from
the spread of the windows, as the float EPs of the traced rows show:

=============================================  ===========
Float EP on the traced rows                    Refit 9
=============================================  ===========
Kept bank, SOLVE rows                          1.10e-5
Kept bank, VERIFY rows                         1.77e-5
Refit, VERIFY rows                             2.39e-5
Block VERIFY EP over baseline                  2.16
=============================================  ===========

On the VERIFY rows refit 9 is 1.35 times the kept bank, and the kept bank is 1.61 times worse on
those rows than on its SOLVE rows, so the two together cross the limit. On the design before the gain
change the same run rolled back refits 9 and 17 for the same reason (1.42 and 1.64 for refit 9).

On the design as it lands no 3,956-sample refit was rolled back. All ten were kept at 0.41 to 1.34
times the bank they replaced by the long-run EP, with VERIFY at 0.41 to 1.45 times the baseline, and
every decision agrees. On the design before the gain change the ten were kept at 0.40 to 1.15, with
VERIFY at 0.38 to 1.24. On the design before the register-file storage the first five 3,960-sample
refits were 2.10 to 2.39 times worse than the bank from bring-up and were rolled back, and the sixth
(1.86) was kept.

We ran the tests below in one ``make test-long`` call with ``ONLY`` and four jobs, in the fast build
of the bench, with ``test_adapt.test_three_rounds`` of ``make test`` among them, on the shared machine
at a load of 17 to 26. The call took 47.2 minutes, and the runner gave these wall and CPU times per
test:

==================================================================================  ============  ============
Test                                                                                Wall          CPU
==================================================================================  ============  ============
``test_verify_accuracy_long.verify_refits_longest_capture_10``                      19 min 39 s   7 min 44 s
``test_verify_stats_long.verify_keeps_good_bank_20``                                14 min 58 s   5 min 57 s
``test_xterm_adapt_long.test_xterm_table_aclr_prefilter``                           14 min 53 s   5 min 56 s
``test_xterm_adapt_long.test_xterm_table_aclr``                                     14 min 35 s   5 min 39 s
``test_verify_stats_long.verify_rolls_back_worse_bank_20``                          14 min 9 s    5 min 52 s
``test_verify_accuracy_long.verify_refits_tracking_lambda_from_bring_up_20``        14 min 3 s    6 min 32 s
``test_verify_accuracy_long.verify_refits_tracking_lambda_20``                      13 min 43 s   5 min 41 s
``test_verify_unchanged_long.verify_keeps_unchanged_bank_20``                       11 min 17 s   4 min 4 s
``test_verify_accuracy_long.verify_decision_accuracy_20``                           9 min 17 s    6 min 23 s
``test_xterm_adapt.test_xterm_three_rounds``                                        8 min 20 s    3 min 6 s
``test_xterm_memory_long.test_xterm_memory_aclr``                                   6 min 45 s    2 min 28 s
``test_fault_recovery.test_trip_sweep_over_solve`` (both parts)                     6 min 8 s     2 min 50 s
``test_table_adapt_long.test_table_aclr``                                           5 min 2 s     2 min 53 s
``test_recovery.test_ten_rounds_no_fault``                                          4 min 28 s    1 min 57 s
``test_adapt.test_three_rounds``                                                    3 min 43 s    1 min 29 s
``test_ep_accuracy.ep_spread_steady_bank``                                          3 min 29 s    1 min 55 s
``test_xterm_lstsq.test_solve_matches_lstsq``                                       3 min 15 s    1 min 12 s
==================================================================================  ============  ============

``test_table_adapt_long.test_tracking_rounds`` ran in a call of its own beside the last of them (2 min
29 s wall, 1 min 15 s CPU). The simulator ran 4,040 to 8,060 ns of simulated time a second of wall
time. A round on the longest capture takes about three times the simulated time of a round on 1,024
samples.

Earlier sets of these runs in the fast build, four at a time, logged the same APB accesses, statuses
and EPs at the same simulated times before and after the delay lines were given a single writer, and
the checked build gave that log for ``verify_keeps_good_bank`` as well, so the fast build makes the
same decisions. In the checked build ``verify_keeps_good_bank`` ran at 1,409 ns a second and took 11
min 14 s.

Rollback in the three-round test
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

VERIFY rolls back round 2 of ``test_adapt.test_three_rounds`` on the design with the cross terms
built. We traced one run (``make bench-run BENCH=dv/top MODULE=test_adapt
TEST_FILTER=test_three_rounds``) through both captures of every round, while the test still ran
exactly three rounds. The trace reads no register, so the run kept the command timing of an untraced
one, and it gave the figures of the earlier runs again: a VERIFY EP of 5.301e-6 in round 2 and 59.9 dB
of ACLR after round 3. The test saves
its loop records as ``three_rounds.pickle`` in the run folder, and ``dv/top/three_rounds_replay.py
--windows`` repeats the analysis below without the simulator.

The capture path did what the interface specification asks in all six captures. Every analysis window
started on the source row that the test reads back through the window, and none of its samples had
the TDD flag low or a wrong tag. The block's lag, coarse fraction, fraction, gain and EP equalled the
model's on the same buffers. Every capture of rounds 2 and 3 was aligned at mu 47, which is the
fraction of least EP of that capture, and the captures of round 1 measured within 6 % of their least
EP. The analysis start, the capture margin, the repeated probe rounds and the EP of VERIFY are
therefore not the cause.

The rise test of round 2 compares two windows that lie far apart in the source:

=====================================  ===============  ===============
Round 2                                SOLVE capture    VERIFY capture
=====================================  ===============  ===============
First source row                       5548             146
Bank on air                            round 1          round 2
Block EP                               2.672e-6         5.301e-6
Float EP of the bank on air            2.61e-6          5.45e-6
Float EP of the round 1 bank           2.61e-6          8.46e-6
=====================================  ===============  ===============

The limit is 2.672e-6 · 1.875 + 1e-7 = 5.11e-6, so VERIFY followed the rule. The refit itself is
better. On the VERIFY rows it gives 0.64 times the EP of the round 1 bank. We recovered both banks
from tx_out by least squares (1.1e-4 rms residual), and their long-run EPs are 5.78e-6 for round 1
and 3.67e-6 for round 2, a ratio of 0.64 against the rule's threshold of 1.89. The model's round 2,
fitted from the model's round 1 bank on the same captured rows, gives 0.63. The model would roll it
back as well, since its baseline on the SOLVE rows is 2.60e-6 and its EP on the VERIFY rows 5.37e-6.
The banks recovered from tx_out lie 0.07 to 0.14 (relative) from the model's refits, against 0.34 to
0.35 for a model fitted at zero delay, which gives 0.71, 2.38e-6 and 6.06e-6 here.

The cause is the window spread of a bank that is one round old. VERIFY_MARGIN was set from a
converged bank, whose 1,024-sample windows range from 2.7e-6 to 5.0e-6 (``units/observation.rst``,
error power accuracy). Over the 256 windows that start on every 64th row, the round 1 bank ranges
from 2.16e-6 to 1.38e-5, and two of its windows lie up to 6.4 times apart (2.33 at the 95th
percentile). Only 3.1 % of its windows lie below the baseline window of round 2, and only 11.3 % of
the refit's windows lie above its VERIFY window. Over all pairs of windows, the rise test rolls this
refit back in 1.6 % of them, and the model's pair of banks in 1.6 % as well (3.8 % at zero delay).
The three captures of the round 1 bank in this run measured 6.53e-6, 2.67e-6 and 1.24e-5. Round 3
refitted from that bank again and was kept, at 0.56 by the long-run EP. On 3,956-sample windows the round 1 bank ranges from 3.8e-6 to
8.4e-6, at most 2.2 times apart, and no pair of windows rolls the refit back.

The test runs on fixed seeds, and the traced run repeated the listed figures exactly. Each capture
starts at the first TDD on-time after its CAPTURE is dispatched, so a change in round timing can
move the windows to other rows. A pass on an earlier design therefore says nothing about the rule on
this one.

The interface specification now has firmware repeat a rolled-back round, at most twice, and the
test does the same. It fails when one round rolls back three times in a row, and it still requires
three kept rounds and the ACLR of the third. In its run on the design as it lands, whose ALIGN gain
leaves out the samples that EP leaves out, the first attempt of round 2 rolled back again, fitted on
the same SOLVE capture (source row 5548). Its baseline was again 2.672e-6 and its VERIFY EP 5.162e-6,
1 % over the limit of 5.11e-6. The repeated round 2 (baseline 1.339e-5, VERIFY EP 3.030e-6) was kept
with 60.0 dB of ACLR, and round 3 (baseline 3.220e-6, VERIFY EP 4.937e-6) was kept as well, 0.6 dB
below round 2 in the block and in the model. On the design before the gain change the repeated round 2 had measured
1.236e-5 and 3.018e-6 and given 59.8 dB, and round 3 had given 59.3 dB.

=================================  =============  =============  =============  =============
Attempt                            Round 1        Round 2, 1st   Round 2, 2nd   Round 3
=================================  =============  =============  =============  =============
VERIFY                             OK             ROLLED_BACK    OK             OK
CAPTURE to commit-ready (cycles)   56,692         56,556         56,556         56,590
ACLR after the attempt (dB)        56.6           56.2           60.0           59.4
Model ACLR (dB)                    56.8           56.4           59.8           59.2
=================================  =============  =============  =============  =============

The model figures of this section come from the model that delays the reference as ALIGN does, and
the ACLR figures from complete output windows (adaptation results). The table comes from the run on the
design as it lands, in the fast build.

Protection and review cases
---------------------------

These tests run on ``hdp_tb_sample`` with the registers, the sequencer and the solver of the design.
The stand-ins are used only to write and commit tables where a test needs them. Firmware runs as a
coroutine beside the cycle-by-cycle stimulus, so that register reads and commands fall at known
cycles of the record. Expected outputs come from the sample-path model, with the power limiter of
``dv/model/prot.py`` on top of it for the limited channel.

The limiter model follows the actuator note: a power reaches the limiter two cycles after its sample
is on ``tx_out``, ``plim_trip`` rises six cycles after the last power of a block, and the output of
cycle s is scaled by the gain level of cycle s − 4. Two instants are not visible at the ports, the
cycle in which a CLEAR command reaches the limiter and the phase of the blocks once b > 0. The test
tries every candidate in a short range and requires one of them to give every output sample of the
record.

The meters are checked with stimuli that repeat a pattern of exactly one window, so that the latched
value of any window is known whatever the phase of the windows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_protection.power_limit_trip_and_clear``
     - With b = 0 and the limit at T, a signal whose every sample has power exactly T never trips,
       and one sample of power T + 1 trips. The output equals the model sample by sample, reaches
       zero 16 samples after the first reduced one and stays there when the limiter is disabled.
       STATUS, the STATUS snapshot, IRQ_STATUS bit 2 and ``irq`` show FAULT. CAPTURE, ALIGN, SOLVE,
       LMS, COMMIT and VERIFY complete with FAULT. CLEAR ramps the gain back up exactly as the model
       says, leaves FAULT and keeps the interrupt bit until it is written.
   * - ``test_protection.power_limit_block_size``
     - With b = 3 on a noisy signal with gaps, a TDD-off period and a burst, the trip and the ramp
       equal the model for one block phase.
   * - ``test_protection.saturation_count``
     - Gain and polynomial tables well above unity clip loud samples in either stage or both, also
       with TDD off. SAT_COUNT equals the model on every channel, and CLEAR of one channel zeroes
       its count alone.
   * - ``test_protection.meters``
     - METER_IN and METER_OUT for p = 2, 0 and 1 on every channel, with gaps, a TDD-off period and
       a committed polynomial whose delayed taps give gaps a tail. METER_IN counts TDD-off samples
       and METER_OUT does not.
   * - ``test_protection.cfr_skipped_register``
     - CFR_SKIPPED over APB equals the model for clusters of five to ten peaks within one pulse.
   * - ``test_review_cases.verify_after_pa_drift``
     - Review case R2-1. Two rounds are kept at a low EP, then the PA drive rises by 1.3 and a third
       round is fitted and committed. Its VERIFY measures more than the last kept EP plus the margin
       and must still complete with OK, because its baseline is the EP of its own capture. The
       SOLVE of the second round must also measure the first version within a factor of four of
       what its VERIFY measured. The two EPs come from different captures through the same
       arithmetic, so the factor covers capture content only. The last run gave 1.1.
   * - ``test_review_cases.poly_commit_after_reset``
     - A polynomial with strong delayed taps committed on the first or the second valid sample
       after a one-cycle reset, under full traffic. Every output equals the model, whose tap
       history after a reset is zero, so no sample lost in the reset shows in the delayed taps.

Fault recovery
--------------

These tests check from the ports that a power-limit trip during a job of one channel ends that job
with FAULT, hands the capture buffer to a channel that waits for it and leaves the shared engines
ready for the next job. They run the closed loop of the adaptation tests on four channels. A channel
is tripped by writing PLIM_THRESHOLD = 1 and enabling the limit with a block of one sample, so that
the limiter trips a few cycles after the write. The tripped command is pushed first and the CAPTURE,
ALIGN and SOLVE of the waiting channel are queued right behind it. The trip delay is counted from
the push of the tripped command, because the instant of dispatch is not visible at the ports.

After every trip we check the following:

* the tripped command completes with FAULT and the commands of the waiting channel complete as the
  control model says (OK), each with exactly one record,
* STATUS of the tripped channel shows FAULT with no lease and nothing staged, and IRQ_STATUS has its
  fault bit set,
* the waiting channel's SOLVE completes within 60,000 cycles of the FAULT record, which bounds its
  CAPTURE, ALIGN and SOLVE by the round budget,
* both capture memories hold the waiting channel's data word for word: a run of its reference tap and
  its observation input at LOOP_DELAY, every observation word tagged with that channel,
* CLEAR after disabling the limiter returns the tripped channel to IDLE without the fault.

A round of the tripped channel (CAPTURE, ALIGN, SOLVE, COMMIT, all OK) closes every test except the
sweep, where the next trip of that channel plays the same part.

============================================  ==========================================================================
Test                                          Checks
============================================  ==========================================================================
test_fault_recovery: trip_during_solve        trips 2,000, 3,517 and 5,203 cycles into a SOLVE of channel 0 on a
                                              1,024-sample capture, channel 1 capturing 1,024 samples behind it
test_fault_recovery: trip_during_verify       trips while VERIFY of channel 0 measures EP, at 30 % and 70 % of the
                                              part of VERIFY after its capture and alignment (timed on an undisturbed
                                              VERIFY just before)
test_fault_recovery: trip_during_align        trips 700, 2,411 and 4,180 cycles into an ALIGN of channel 0 with a
                                              window of 64
test_fault_recovery: trip_sweep_over_solve    20 trips spread evenly over an undisturbed SOLVE of a 64-sample capture,
                                              the tripped channel rotating over the four, each followed by a SOLVE of
                                              the next channel that must complete
============================================  ==========================================================================

The sweep looks for a race between the abort and a pass result without looking inside. Its step
of about 810 cycles is not a multiple of the pass length, so the trips fall at different phases of a
pass, including the cycles in which a pass is accepted or returns. An abort that loses a pass result
or leaves the solver busy shows as a SOLVE of the next channel that never completes or completes
wrongly.

On the design as it lands the sweep passed in ``make test-long``. The undisturbed SOLVE of 64 samples
took 15,854 cycles, every one of the 20 trips (100 to 15,554 cycles into the SOLVE) ended the SOLVE
with FAULT, and the round of the next channel completed in 17,412 to 18,222 cycles.

Requests that meet and recovery
-------------------------------

These tests take the rows of the table of requests that meet in the interface specification that a
single APB master and the testbench can produce, and the review cases DR-4 and DR-6. They drive
``hdp_top`` only at its ports, with the closed loop of the adaptation tests where a channel needs a
staged candidate. Where the instant of an internal event is not visible at the ports, the test
sweeps the stimulus one cycle at a time across it, so that one run of the sweep meets the event in
the same cycle.

An identity channel passes every sample through unchanged, so the first output that differs from
its input marks the first sample read from a committed bank. The tests use this to place a swap
without looking inside.

=======================================  ========================================================================
Test                                     Checks
=======================================  ========================================================================
test_meet: irq_event_meets_w1c           the sixteenth record sets IRQ_COMPLETION and IRQ_COMPL_FULL at a known
                                         cycle (a CAPTURE that times out), and a W1C of one bit is swept over
                                         it. Every run shows the event on ``irq``, the bit is kept for every
                                         write up to the event and cleared for every later one
test_meet: slots_finish_together         COMMIT at one sample index on every channel, pushed in the order
                                         3, 1, 2, 0: all OK, the records in channel order, and every channel
                                         on its new bank from that sample
test_meet: clear_behind_armed_commit     CLEAR pushed behind a next_tdd COMMIT waits (armed, one command
                                         queued), then the COMMIT completes with TIMEOUT and CLEAR with OK.
                                         Again with a TDD edge: COMMIT OK with the swap on the first TDD-high
                                         sample, then CLEAR, identity in both polynomial copies and on tx_out
test_meet: trip_with_tag_in_flight       the limiter trips 30 samples after the tagged sample entered, and
                                         tx_out is zero before that sample reaches the gain table. COMMIT
                                         completes with OK, STATUS shows FAULT with round 1, and the active
                                         copy is the candidate read from the shadow copy before the commit
test_meet: trip_in_clear_cycle           a tripped channel with 16-sample blocks and a window still above
                                         the threshold is cleared at 16 consecutive cycles, with the input
                                         silent. The CLEAR that meets the comparison at a block end must
                                         leave the channel in FAULT, and so may those up to six cycles
                                         before it, while a trip is on its way. The others leave it IDLE
test_meet: window_access_with_lease      after CAPTURE and after ALIGN the lease is held, and both capture
                                         memories and the coefficient window read without PSLVERR, word for
                                         word against the reference tap and the observation input
test_meet: full_fifo_finish_order        with sixteen records waiting, STATUS of channels 3, 2 and 1 finish
                                         500 cycles apart and a CAPTURE of channel 0 times out last. After the
                                         pops the records come out in that order, and a STATUS queued behind a
                                         held slot follows them
test_recovery: clear_after_convergence   three rounds and convergence, CLEAR, STATUS back to IDLE with EP
                                         zero, every word of both polynomial and both table copies identity,
                                         tx_out equal to the input, then a round from identity whose output
                                         equals the polynomial model and whose VERIFY EP is within a factor of
                                         four of the first round's (DR-4)
test_recovery: reset_during_solve        the same with a reset 6,000 cycles into a SOLVE of the converged
                                         channel: no record, STATUS zero, identity copies and tx_out (DR-4)
test_recovery: ten_rounds_no_fault       ten rounds of CAPTURE (512 samples), ALIGN, SOLVE, COMMIT and VERIFY
                                         on a steady PA, every status as the control model says, never FAULT
                                         nor IRQ_FAULT, the round counter equal to the kept rounds (DR-6)
=======================================  ========================================================================

On the design as it lands ``ten_rounds_no_fault`` passed in ``make test-long``. VERIFY rolled back
rounds 5, 8 and 10, the other seven were kept, and the round counter read 7 with no FAULT and no
IRQ_FAULT. The EP after each round lay between 2.61e-6 and 1.62e-5. On the design before the gain
change two of the ten rounds were rolled back.

The output after a commit is compared with a polynomial model built from the coefficients read back
from the window: tap gains at the 64 node envelopes rounded to 18 bits, linear interpolation and
rounding to 16 bits. We allow 16 LSB at most and 4 LSB rms for the rounding of the solver's table
conversion and of the envelope, far below the hundreds of LSB that a wrong bank gives.

The run of the first round after a CLEAR or a reset is compared with the first round after reset,
because both start from identity on the same PA. A replica that kept the converged polynomial fits
the wrong target, and on this PA the floating-point model then gives an EP near 6e-3 instead of 9e-6.

Formal proofs
-------------

``make formal`` runs every job in ``formal/`` and passes only when each task ends with PASS. The
sequencer job is described with its properties and invariants in the control unit note (Proofs).
Its tasks are these.

======================  ======================================  ===========================================
Task                    Method and size                         Shows
======================  ======================================  ===========================================
``seq_system1`` to      k-induction (depth 1), 1, 2, 4 and 8    queue order, one record per command in push
``seq_system8``         channels, 16-entry queue and FIFO, any  order, FIFO bounds, lease exclusivity and
                        timeout                                 ending, commit and rollback bank state
``seq_cover``           BMC, 28 cycles, two channels            queue full, FIFO full with a slot waiting,
                                                                lease timeout and hand-over, lease kept in
                                                                FAULT, BAD_CHANNEL record, commits
``seq_cover_verify``    BMC, 40 cycles, channel 0, no trip      VERIFY that keeps and VERIFY that rolls
                                                                back a commit
``seq_queue``           k-induction (depth 1)                   queue order with free slot availability
``seq_compl``           k-induction (depth 1)                   FIFO bounds with slots that hold records
======================  ======================================  ===========================================

Sequencer progress
~~~~~~~~~~~~~~~~~~

The tasks above prove safety only. ``formal/seq_progress.sby`` proves progress within a bound at one,
two, four and eight channels (``seq_progress_wrap``, whose ``CHANNELS`` is the sequencer's
``NUM_CHANNELS``), with the engines, the sample path and the completion reader abstracted as answering
within fixed bounds. Everything else is free as in ``seq.sby``: opcodes, fields, statuses, EP flags,
trips and pushes.

==================================================  ==========================
Environment bound                                   Cycles
==================================================  ==========================
an engine accepts a request                         2
an engine answers an accepted job, any status       6
``tag_issued`` after the arm of a commit            4
both swaps after the tag                            4
the record at the head of the completion FIFO       2
WAIT_TIMEOUT and LEASE_TIMEOUT, taken in reset      at most 4
==================================================  ==========================

With more than one channel the pushes follow one more rule. Firmware pushes a buffer command (CAPTURE,
ALIGN, SOLVE, LMS or VERIFY) for a channel only while no other channel has a buffer command queued or
running, that is, from the cycle after the record of the other channel's last buffer command is
written. Firmware that waits until it has read those records keeps to the rule. The rule is needed
because the lease owner keeps the capture buffer for as long as it has a buffer command queued or
running (interface specification, capture buffer lease). A channel that waits for the buffer therefore
waits without end while firmware keeps feeding the owner, for instance with ALIGN commands, and no
bound holds. ``seq_progress_starve2`` shows such a wait of 30 cycles at two channels without the rule,
which with the rule is bounded by LEASE_TIMEOUT (4).

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Task
     - Method
     - Shows
   * - ``seq_progress_prove``, ``seq_progress_prove2``, ``seq_progress_prove4``, ``seq_progress_prove8``
     - k-induction (depth 1), 1, 2, 4 and 8 channels
     - for all time after reset, no channel slot holds one command for ``S + 1`` cycles or more
       (checker ``seq_progress_slot``, one per slot), and every accepted push of every channel, and of
       a refused channel field, has its record at the head of the completion FIFO within
       ``(a + 1) (S + 1) + b + 15 (POP_MAX + 1) + 2`` cycles of the push (checker
       ``seq_progress_e2e``, ``S``, ``a`` and ``b`` as below)
   * - ``seq_progress_cover``
     - BMC, 60 cycles, 1 channel
     - a followed command reaches the head of the completion FIFO 24 cycles or more after its push, and
       a channel command pushed behind another of its slot reaches the head with a record written ahead
       of it, so the bounds leave commands room to run and the followed command of the proof is reached
   * - ``seq_progress_cover2``
     - BMC, 40 cycles, 2 channels
     - the same, for a command of channel 1, and a lease that the timeout hands from an idle channel 0
       to channel 1 after channel 1 has waited for it
   * - ``seq_progress_starve2``
     - BMC, 50 cycles, 2 channels, without the push rule
     - channel 1 waits 30 cycles for the lease

All tasks pass. Each was run alone by the command that ``make formal`` gives the job, twice, on the
shared machine at a load of 20 to 30. The proofs took 62 to 108 s, 35 to 107 s, 41 to 114 s and 91 to
117 s of wall-clock time at one, two, four and eight channels. ``seq_progress_cover`` reached its
statements at steps 10 and 28 in 76 to 96 s, ``seq_progress_cover2`` at steps 10, 14 and 27 in 106 to
205 s, and ``seq_progress_starve2`` reached the wait of 30 cycles at step 36 in 79 to 114 s. A whole
``make formal`` with these tasks was not run, so the CI time in the README was measured without the
five tasks added for several channels.

The proofs need no depth bound and show all that a BMC from reset would, so the job has no BMC task.

Slot bound
^^^^^^^^^^

The invariants that close the proof are assertions of ``seq_progress_inv``
(``formal/seq_progress_inv.sv``), which only the proof tasks read. Each is proved together with the
bound and none is assumed. They cut a command's time in the slot into stages, a stage being one phase of
the slot and, in ``PH_JOB``, one job kind. The checker counts the cycles since the stage began and
asserts that the slot age is at most the largest age at which that stage can begin plus that count. The
largest age at the start of a stage is the one its longest predecessor leaves. C is the number of
channels.

==========================================  ======================  =========================================
Stage                                       Cycles at most          Slot age on its first cycle, at most
                                                                    (one channel, more channels)
==========================================  ======================  =========================================
``PH_CHECK``                                1                       0
``PH_LEASE``                                1, LEASE_TIMEOUT + 1    1
                                            (5) for C > 1
``PH_JOB``, capture, SOLVE or LMS job       11                      2, 6
``PH_JOB``, alignment job                   11                      13, 17
``PH_JOB``, EP job                          11                      24, 28
``PH_ARM``                                  1                       35, 39
``PH_TAG``                                  5                       36, 40
``PH_FLIP``                                 5                       41, 45
``PH_DONE``                                 (C + 1) (POP_MAX + 1)   46, 50
                                            + 1 (7, 10, 16, 28)
==========================================  ======================  =========================================

A slot therefore holds one command for 53, 60, 66 and 78 cycles at most at one, two, four and eight
channels, which is the slot bound ``S``. The longest path is a VERIFY whose three jobs take their full
time and end in a rollback. We have not shown that this path can be reached with every stage at its
longest, so ``S`` is an upper bound only. The stage lengths rest on these invariants:

* only the lease owner runs a job. A slot in ``PH_JOB`` holds the lease, and an engine that is not free
  is held by that slot for the matching job kind. The round-robin grants of the engines therefore never
  see two requests, and other channels cost a job nothing,
* the engine of a job is free only on the job's first cycle. A request has waited one cycle more than
  the wrapper's ready counter, and a running job at most ``READY_MAX + 2`` cycles more than its done
  counter. The wrapper's running flag is set exactly while its engine runs,
* at most one channel has buffer commands queued or running, and a slot in ``PH_LEASE`` or ``PH_JOB``
  has one. A lease held by another channel therefore has an idle owner, whose timeout counter plus the
  cycles spent in ``PH_LEASE`` stays within LEASE_TIMEOUT, so the timeout hands the lease over. A free
  lease, and one that the slot's own channel holds, is granted in the cycle of the request. At one
  channel ``PH_LEASE`` lasts one cycle,
* the sample path is armed exactly while the slot is in ``PH_TAG``, whose cycles equal the tag counter.
  In ``PH_FLIP`` the swap counter is at least the cycles spent there,
* in ``PH_DONE`` the cycles spent plus the wait still possible are at most ``(C + 1) (POP_MAX + 1)``. A
  record waits for each older record of another slot and for a pop when the FIFO is full. With ``k``
  such reasons, up to ``k (POP_MAX + 1)`` cycles less the reader's wait counter remain. The completion
  age order of the waiting records is total and transitive, so the oldest one is written first,
* ``PH_CHECK`` and ``PH_ARM`` last one cycle. The wait counters of the wrapper are 0 outside their state
  and within their bounds, the timeouts taken in reset stay within theirs, and the FIFO holds 16
  records at most.

In any state that meets the invariants the environment can meet its assumptions, because an engine is
never asked to accept and to finish a job in the same state, and the push rule only forbids pushes. The
proof can therefore not pass on an environment that has no legal move.

End-to-end bound
^^^^^^^^^^^^^^^^

``seq_progress_e2e`` (``formal/seq_progress_e2e.sv``) follows one accepted push, chosen freely, from the
queue through its slot into the FIFO by position: its queue index, the records ahead of it in the FIFO
and the pops. In the push cycle, ``a`` is taken as the commands of its slot that are queued or hold the
slot, and ``b`` as the queued commands of the other slots. ``S`` is the slot bound for a channel command
and ``(C + 1) (POP_MAX + 1) + 1`` (7, 10, 16 and 28) for a refused one, whose slot holds it until its
record is written. The checker asserts that the cycles since the push plus an upper bound on the cycles
left never exceed the stated bound. The bound left is the sum of

* the rest of the hold time of the command in its slot, from the slot age,
* ``S + 1`` for each command of its slot ahead of it, the extra cycle being the free cycle after a
  write, in which the next command of the slot is dispatched,
* one cycle for each older command of another slot that is still queued. The dispatcher takes the
  oldest command whose slot is free, so such a command can take the dispatch cycle once, and a command
  pushed later never can. What other channels do in their own slots costs the command nothing beyond
  the waits of the slot bound,
* ``15 (POP_MAX + 1) + 1`` for the records ahead of it in the FIFO, less the reader's wait counter once
  it is there.

A refused record waits as a channel record does in ``PH_DONE``, which the checker proves as well. That
the record written while the command holds its slot is the command's own, and that the FIFO keeps the
order of its writes, is shown by ``seq_system1`` to ``seq_system8`` and ``seq_compl``. The wrapper's
rule for its cover, that no push takes the tag of the command it follows, also holds in the proof. Tags
only go into the records, so the rule removes no control behaviour.

=========  ===========================  ==============================================
Channels   Slot bound ``S`` (cycles)    Bound with 16 commands of its slot ahead (cycles)
=========  ===========================  ==============================================
1          53                           965
2          60                           1,084
4          66                           1,186
8          78                           1,390
=========  ===========================  ==============================================

A command with nothing ahead gets its record at the FIFO head within ``S + 48`` cycles (101, 108, 114
and 126). The covers reach records 24 cycles or more after their push, so a bound that leaves commands
no room to run would show there, but we have not shown how close to the bound the longest reachable
wait comes. The lease stage is loose by three cycles at least: the owner's timeout already runs while
the waiting command is pushed, dispatched and checked, so ``seq_progress_cover2`` reaches a wait of one
cycle where the table allows LEASE_TIMEOUT.

We checked that the proofs are not vacuous on copies of the RTL with a planted fault, a round-robin pick
in ``hdp_seq_rr`` that never counts a request of the last channel, so that the lease and the engines
skip it. BMC from reset (``abc bmc3``, the wrapper's checkers alone) finds the slot bound broken at one
channel in step 57 and at two channels in step 64, a CAPTURE of the last channel never leaving
``PH_LEASE``. At four and eight channels BMC with the invariants finds the ``PH_LEASE`` invariant broken
in step 5, the free lease not granted to the last channel. BMC of the slot bound alone (yices, the
assertion left unchecked in the first 60 steps) finds it broken at four channels too, in step 70 after
17 minutes. Of the faults planted for the one-channel proof before it was generalized, the queue that
dispatches a refused command only while the channel slot is free was run again at one channel against
the end-to-end bound alone. BMC (yices, the assertion left unchecked in the first 50 steps) finds that
bound broken in step 64 after 12 minutes. The other two (a slot that keeps one tag in ``PH_DONE`` after
its write, and a lease that is never granted at one LEASE_TIMEOUT) were not run again. These runs are
not part of ``make formal``.

The simulated bound of ``test_progress.test_every_record_within_bound`` still stands for the bench's
own engines, which are slower than the formal environment. It pushes 400 commands on channel 0
(bring-up rounds with LMS, COMMIT, VERIFY, STATUS, CLEAR and refused channel fields mixed in) whenever
the queue has room, with every engine job taking 1 to 40 cycles, WAIT_TIMEOUT at 300 and the swaps 20
cycles after the tag, and pops the FIFO at least every 8 cycles. With ``S = WAIT_TIMEOUT + 3 (40 + 8) +
20 + 16 = 480`` every record must arrive within ``(a + 1) (480 + 16) + 128`` cycles of its push. In its
run on the design with the cross terms the longest waits were 39 cycles with none ahead and 1,011 cycles
with 16 ahead, against bounds of 624 and 8,560. The progress properties have no concurrent-assertion
twin in ``hdp_seq_chk``, because they hold only for the abstracted engines and the push rule.

The proofs hold for the environment bounds of the table, and at more than one channel for firmware that
keeps to the push rule.

Coverage
--------

``make coverage`` runs the selection of ``make test`` under Verilator with the design instrumented for
line and branch coverage, merges the data of every run with ``verilator_coverage`` and judges each unit
on its own. The statistical runs of ``make test-long`` are left out. ``lint/coverage.vlt`` leaves the
bound checkers, the macro models and the bench harnesses uninstrumented, as well as the two generated
constant tables (``hdp_cfr_rsqrt_rom`` and ``hdp_solve_rom``). Their entries are data, and
instrumenting the CFR seed ROM stops Verilator from building it as a table, which made the compile of
the top-level bench take more than half an hour.

Every bench is built before the first test starts, all builds sharing the ``JOBS`` slots of one make
job server, because an instrumented top-level build takes tens of CPU minutes and, compiled on one
core, held back every test of its bench. The tests then run on ``JOBS`` single-core workers, longest
first by the last run's times.

Python reads only a few signals inside the design (the coverage monitor, the traced VERIFY runs and
some unit benches). ``lint/public.vlt`` makes exactly those public, together with every signal of the
bench tops, so that Verilator can inline and fold the rest. Every Verilator build of a bench uses
it, with ``-O3`` and the model compiled at ``-O2``.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

A line is a source line inside a statement block that Verilator counts. A branch is one arm of an
``if``, of a ``?:`` or one ``case`` item. A point counts as covered when any instance of its module
reached it in any run. Units are named by file (``hdp_<unit>_*.sv``). The FMA files count with the
solver, and the RAM wrappers and the FIFO count as ``common``. Every unit must reach 90 % of its lines
and 90 % of its branches after waivers.

``dv/coverage/waivers.txt`` lists the points that no test can reach, one entry per line: the file and
line or line range, the points it takes (``all``, ``line`` or one branch kind), the kind of waiver
and the reason. The kinds are:

* ``defensive``, a default that no legal state reaches,
* ``build``, unreachable at the parameters of every simulated build,
* ``unreachable``, excluded by the logic around it,
* ``reset``, a reset branch that no bench can reach,
* ``elaboration``, a constant function, which only runs while the design elaborates,
* ``limit``, the limit of a counter that takes more events than any simulation gives,
* ``return``, an ``if`` whose body is a ``return``. Verilator places the counter of such a branch after
  the return, so it reads zero however often the branch is taken (a small module with a clamp function
  driven over every input value shows it). The calls of the function less the count of its ``else``
  give the hits, and the waiver quotes them with the test that takes the branch.

A waived point is left out of both counts and is never counted as covered. The report fails when a
waiver meets a covered point or no point at all, when a run of the test summary left no data file,
and when a unit is below the minimum. It is written to ``build/coverage/report.txt`` with every
uncovered point that is not waived, and ``build/coverage/annotated/`` holds the annotated sources.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The coverage run adds the plusarg ``+hdp_functional_coverage``. Both benches of ``dv/top`` then start
the monitor of ``dv/top/coverage_model.py``, which samples cocotb-coverage points from inside
``hdp_top`` without driving anything. Each run writes them to ``coverage_control.xml``. The report
sums the hits of every bin over the runs, together with the sample-path points above, and lists every
bin that no run reached as a hole in ``build/coverage/functional.txt``.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Cover point
     - Bins
     - Sampled
   * - ``control.command``
     - every command by the channel state at dispatch by its completion status, for the statuses that
       the dispatch checks and the engines can give in that state (152 bins). The other 488 cells of
       the cross are excluded in ``excluded()``, each with the rule of ``interface.rst`` that rules it
       out, and a run that samples one of them fails
     - state of the channel slot at dispatch, status as the record enters the completion FIFO
   * - ``control.bad_channel``
     - every command with a channel that is not built
     - record of the refusing slot
   * - ``control.lms_refusal``
     - BAD_COMMAND, NOT_CONVERGED in IDLE and in POLY, STATE, NO_CAPTURE, NOT_ALIGNED,
       STALE_CAPTURE, FAULT
     - LMS records
   * - ``corner.tdd_off_mid_capture``
     - TDD off inside the capture window, a wrong tag, a gap
     - rising window fault of the capture control
   * - ``corner.delay_at_window_edge``
     - lag at −win and at +win aligned, beyond either edge with ALIGN_RANGE
     - done of the alignment job, with its lag and window
   * - ``corner.singular``
     - SOLVE and LMS ending SINGULAR, a COMMIT after a SINGULAR refused with NOTHING_STAGED
     - records
   * - ``corner.reset_during_swap``
     - reset with a commit armed, reset within 125 cycles of a tag
     - falling ``rst_n``
   * - ``cfr.generators``
     - all four generators busy and a skipped peak, in each stage
     - busy flags and skip pulse of every CFR stage
   * - ``sample.swap.gap_pattern``
     - a swap under each gap pattern (none, random, bursts, alternate, sparse)
     - sample-path runs, the pattern told from the channel's valid flags

An envelope at full scale on the last node is the point ``sample.last_node`` of the sample-path tests.

The excluded cells fall into a few rules. STATUS and CLEAR complete with OK in every state, VERIFY has
no fields, and in FAULT every other command completes with FAULT or BAD_COMMAND. A status that is not
one of the command's own (Status codes) is excluded, and so is any status but the dispatch refusal
for VERIFY in IDLE, LMS in IDLE and SOLVE in TABLE and TRACKING. VERIFY outside IDLE always has a
CAPTURE and an ALIGN behind it, because a channel leaves IDLE only by committing a SOLVE of an aligned
capture and CLEAR keeps both settings. IDLE has no unverified commit, so nothing rolls back there.
TABLE and TRACKING follow a converged polynomial stage, so NOT_CONVERGED is excluded there. LMS gives
STATE only with a polynomial candidate staged, which SOLVE cannot stage in TABLE and TRACKING and no
table commit leaves behind, and SOLVE gives STATE in IDLE only with a table candidate, which no LMS
stages in IDLE. A BAD_CHANNEL command has no channel state and is sampled by ``control.bad_channel``.
``coverage_model.py`` checks at import that every one of the 640 cells is either a bin or excluded.

Holes
~~~~~

The table below lists, for every point, the tests that sample its bins. It was drawn from the bins of
``coverage_model.py`` and ``tb_cover_sample.py`` and from what each test drives, before the new tests
of this section were written. The bins marked new were holes until then.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point (bins)
     - Tests that reach the bins
   * - ``control.command`` (152)
     - ``test_cover_states`` for POLY, TABLE, TRACKING and FAULT. New: ``test_cover_outcomes`` for the
       28 cells of IDLE, ROLLED_BACK and SINGULAR in POLY, TABLE and TRACKING, the LMS refusals in POLY
       and CLEAR in POLY, TABLE and TRACKING
   * - ``control.bad_channel`` (8)
     - ``test_cover_commands.bad_channel_every_command``
   * - ``control.lms_refusal`` (8)
     - ``test_cover_states``. New: NOT_CONVERGED in IDLE and in POLY by ``test_cover_outcomes``
   * - ``corner.tdd_off_mid_capture`` (3)
     - ``test_capture.test_capture_aborts``
   * - ``corner.delay_at_window_edge`` (4)
     - ``test_capture.test_alignment_lags`` (lags of ±64 and ±65 with win 64)
   * - ``corner.singular`` (3)
     - New: ``test_cover_outcomes`` (SOLVE and LMS, each followed by a COMMIT). SOLVE also in
       ``test_singular_capture``
   * - ``corner.reset_during_swap`` (2)
     - ``test_sample_swap.reset_during_swap`` (a tag in the pipeline). New: a commit armed by
       ``test_sample_swap.reset_with_commit_armed``, since the coverage run found no reset of
       ``reset_during_swap`` with the armed flag set
   * - ``cfr.generators`` (4)
     - stage 1 by ``test_sample_cfr.cfr_clustered_peaks``. New: stage 2 by
       ``test_cover_cfr.stage_two_generators``, since in the clustered test stage 2 only gets the
       peaks that stage 1 skipped
   * - ``sample.gap_pattern`` (5)
     - ``test_sample_path.random_traffic_identity`` gives each channel the pattern of its number modulo
       five, so the four channels of the default build never get the sparse one. New: sparse by
       ``test_cover_gaps.swap_under_sparse_gaps``, named from its valid flags
   * - ``sample.swap.gap_pattern`` (5)
     - ``test_sample_swap``, and sparse by ``test_cover_gaps.swap_under_sparse_gaps``
   * - other ``sample.*`` points (27)
     - the sample-path tests that assert them covered: ``test_sample_path`` (saturation, skipped peak,
       last node, TDD off length, reset length), ``test_sample_swap`` (stages, mode, swap on a gap,
       reset position) and ``test_sample_cfr`` (window code, disabled threshold)

Saturation and clamps
~~~~~~~~~~~~~~~~~~~~~

Each saturating function ends its clamps in a ``return``, whose branch Verilator never counts, so
every clamp is waived, as ``return`` with the test that takes it or as ``unreachable`` with the
arithmetic that rules it out. The counts below were traced on a copy of the design in which each
clamp assigns its result instead of returning it, so that Verilator counts the branch, under the
coverage build of the top-level bench. Each test ran once from the random initial state that every
bench uses and once from an all-zero state (``+verilator+rand+reset+0``).

.. list-table::
   :header-rows: 1
   :widths: 30 26 12 12 20

   * - Clamp
     - Test
     - Random start (high, low)
     - Zero start (high, low)
     - Waiver
   * - CFR stage output, 16 bits
     - ``test_cover_saturation.cfr_output_saturates``
     - 28, 24
     - 28, 24
     - ``return``
   * - x_al and r_al in the Farrow filters, 18 bits
     - ``test_cover_saturation.full_scale_observation``
     - 454, 28,449
     - 0, 0
     - ``unreachable``
   * - y~ in the aligned stream, 18 bits
     - ``test_cover_saturation.full_scale_observation``
     - 2,244, 1,997
     - 0, 0
     -
   * - y~ in the aligned stream, 18 bits
     - ``test_cover_clamps.aligned_observation_clamps``
     -
     - 68, 68
     - ``return``
   * - basis psi and cross columns, 18 bits
     - both tests above
     - 58, 60
     - 0, 0
     - ``unreachable``
   * - basis signal ahead of ``hdp_mag``, 16 bits
     - ``test_cover_clamps.aligned_observation_clamps``
     -
     - 68, 68
     - ``return``
   * - x_al ahead of the LMS ``hdp_mag``, 16 bits
     - ``test_cover_saturation.full_scale_observation``
     - 940, 15,220
     - 105, 156
     - ``return``

The filters and the stream run in every cycle on datapath registers that are not reset (the Farrow
weights, the gain, the pipeline stages), so from the random start they clamp values that no job
reads. Every hit of the Farrow, stream and basis clamps in ``full_scale_observation`` came from those
values. The earlier waivers, which quoted them as hits of that test, were wrong on this point.

* The Farrow clamps cannot be reached by any alignment. The weights of every fraction from -128 to
  128 sum to at most 20,482 / 2^14 (1.2501) in magnitude, so from 16-bit reference and replica words
  ``|x_al|`` and ``|r_al|`` stay below 40,965, far inside the 18-bit range.
* The y~ clamp is reachable, because the gain reaches 2^17 - 1 (about 128) and the ADC word 8,191.
  ``test_cover_clamps.aligned_observation_clamps`` takes it: channel 0 carries 16-QAM at 0.5 of full
  scale RMS with the ADC at 0.1 of its usual scale, so the gain comes to about 40, and four outliers
  of 4,500 ADC counts on the axes sit 1,000 to 1,450 rows into a 2,048-sample capture, behind the
  samples that the delay search reads. In the model each outlier puts one component of y~ on a rail,
  both rails of both components are taken, and the block's SOLVE EP, with EP_PEAK above full scale,
  matches the model's. Without the clamp the model's EP would be 0.337 instead of 0.230, so the check
  depends on it. The same outliers take the 16-bit saturation of the basis signal ahead of
  ``hdp_mag``.
* The basis clamp of psi and of the cross columns cannot be reached, because every psi_k is bounded
  by ``|s|`` and the order shift t_k keeps every cross column within ``|s|`` (observation note, Envelope
  and polynomials, Cross columns), and s is itself an 18-bit value.
* The register field clamps are taken by ``test_field_limits.test_clamped_fields`` in the control
  bench, at and beyond both ends of each range, with the read-back value from the control model. In
  the traced copy from the zero start, CFR_WINDOW was clamped on 40 writes of 0 and 80 above its
  maximum, and ALIGN_CORR_LEN on 3 writes below 64 and 4 above the longest capture. The PULSE_ADDR
  clamp is a ``?:``, which Verilator counts directly.

Points of logic that runs free on registers without reset can be counted from their start-up values
alone, and the line and branch figures cannot tell such hits from those of a test. Only the clamps
above were traced.

Tests written for coverage are named ``test_cover_*``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``test_cover_commands.bad_channel_every_command``
     - Every opcode, NOP included, with valid fields and every channel field from NUM_CHANNELS to 15
       completes with the model's status (BAD_CHANNEL), one record each in order, and the built
       channels still answer STATUS afterwards.
   * - ``test_cover_states.poly_outcomes``, ``table_outcomes``, ``tracking_outcomes``
     - Channel 0 is taken to the state, then gets every refusal of its fields (BAD_COMMAND for each
       opcode), NOTHING_STAGED, ALIGN_RANGE from ALIGN and VERIFY with ALIGN_MIN_PEAK at 1.0,
       NOT_ALIGNED, TIMEOUT of CAPTURE and VERIFY with TDD held low past WAIT_TIMEOUT, NO_CAPTURE
       after it, CAPTURE_ABORT of CAPTURE and VERIFY with TDD low inside the window, and a staged
       candidate committed LATE, with TIMEOUT and with OK, followed by STALE_CAPTURE. In POLY the
       staged candidates also give STATE for LMS and SOLVE, and in TABLE and TRACKING SOLVE is refused
       with STATE. A trip during a capture ends with FAULT, and every command is then refused with
       FAULT but STATUS. Every status comes from the control model, the live STATUS word is compared
       with the model after each group, and the state must not change within a group.
   * - ``test_cover_gaps.swap_under_sparse_gaps``
     - Both stages swap at a sample index on every channel of the default build while fewer than a third
       of the cycles carry a sample, bit-exact with the channel model (the sparse bins of
       ``sample.swap.gap_pattern`` and ``sample.gap_pattern``).
   * - ``test_cover_cfr.stage_two_generators``
     - Stage 1 is disabled and stage 2 gets three clusters of six peaks ten samples apart. The output is
       bit-exact with the channel model, and the skipped count equals the model's, at least one a
       cluster.
   * - ``test_cover_outcomes.idle_outcomes``
     - The IDLE cells on channel 0: STATUS, BAD_COMMAND for each opcode, NOTHING_STAGED, STATE of
       VERIFY, NO_CAPTURE of ALIGN and SOLVE, NOT_CONVERGED, ALIGN_RANGE and NOT_ALIGNED with
       ALIGN_MIN_PEAK at 1.0, TIMEOUT and CAPTURE_ABORT of CAPTURE, a candidate committed LATE, with
       TIMEOUT and with OK, CLEAR in POLY, and SINGULAR from the tone described below. A trip during
       CAPTURE, ALIGN, SOLVE and a waiting COMMIT of channel 1, each followed by CLEAR.
   * - ``test_cover_outcomes.poly_outcomes``
     - NOT_CONVERGED of LMS after one round, ROLLED_BACK of VERIFY (back to IDLE, after which SOLVE
       finds the capture stale) and of SOLVE, then two kept rounds. Once converged, LMS gives NO_CAPTURE
       after another channel's capture, NOT_ALIGNED, STALE_CAPTURE after a commit and ROLLED_BACK.
       SINGULAR of SOLVE followed by a COMMIT with nothing staged, and a trip during LMS.
   * - ``test_cover_outcomes.poly_lms_singular``
     - Two kept rounds, then an LMS that leaves the table range (SINGULAR), a COMMIT with nothing
       staged and CLEAR in POLY.
   * - ``test_cover_outcomes.table_outcomes``, ``tracking_outcomes``
     - In the state, a table commit rolled back by the next LMS and another by VERIFY, LMS rounds on
       the spike segment until one leaves the table range (SINGULAR) with a COMMIT after it, and CLEAR.
   * - ``test_cover_clamps.aligned_observation_clamps``
     - Four outliers in a weak observation take y~ to both rails of both components in a SOLVE
       (Saturation and clamps). The SOLVE EP equals the model's, and the model's EP without the clamp
       differs from it.

``test_cover_outcomes`` runs channel 0 on a source of its own. Rows 0 to 11263 are the QAM of the other
tests. Rows 11264 to 13311 hold a white signal of amplitude 0.5 to 0.8 with a full-scale corner every
256 rows, rows 13312 to 14335 have TDD low, and a tone is switched on 171 rows later. Each CAPTURE and
VERIFY is pushed when the presented row keeps its window inside one segment. The stimulus of each cell
is as follows.

* ROLLED_BACK: the PA drive is doubled after the commit, and VERIFY_MARGIN is at its reset value for
  that command only (1024 elsewhere, so that no other commit rolls back).
* SOLVE SINGULAR: a 1,024-sample ``tdd_on`` capture pushed while TDD is low starts on the zeros, so the
  tone comes on at analysis sample 100. The expected status comes from the equilibrated pivots of the
  captured memories, as in ``test_singular_capture``.
* LMS SINGULAR: while the corners pass, the observation of each corner is inverted and scaled by 8,
  and the ADC scale is lowered from 0.7 to 0.1 to hold it. The corners carry too little energy to turn
  the gain normalisation, so their aligned observation is a fraction of x_al and inverted, and the LMS
  target at the last node lies outside the table range. In POLY one LMS must do it, since a kept table
  commit leaves POLY. A 1,024-sample capture with mu 2^-4 and twelve sweeps takes the node to 4.32 in
  ``poly_lms_singular``. With a scale of 10 it reached 4.06 on an earlier design, and only 3.955 once
  ALIGN took twelve cycles longer and moved the capture, so the scale was lowered to 8 (6.5 gave 4.23).
  In TABLE and
  TRACKING each round has four sweeps and is committed while it stays in range, and the second round
  ends SINGULAR. ALIGN_MIN_PEAK is 0 for these ALIGNs. The expected status is the model's LMS of the
  aligned capture. A top-level LMS cannot diverge, because x_al stays below about 1.5 while the
  loop diverges only above about 2.1 at mu 2^-4 (``units/lms.rst``), so only a target outside the
  range can end it SINGULAR.
* EP_PEAK: the tone and the white part of the spike segment lie above the reset EP_PEAK (0.36 of full
  scale) on every sample, which would leave ALIGN no samples for its gain and end it with ALIGN_RANGE.
  Firmware sets EP_PEAK to the 0.1 % CCDF amplitude of the signal, which is the tone itself or the
  corners beyond full scale, so these commands run with EP_PEAK 0x8000 (no sample left out) and the
  model aligns and measures EP with the same value. It is back at its reset value before the next
  QAM capture.

   * - ``test_cover_states.poly_trips``, ``table_trips_in_jobs``, ``table_trips_in_waits``,
       ``tracking_trips_in_jobs``, ``tracking_trips_in_waits``
     - A trip during ALIGN, during the fit (SOLVE in POLY, LMS in TABLE and TRACKING), during a COMMIT
       that waits for a sample index and during the capture of VERIFY, each on a channel taken to the
       state again after a CLEAR. Every one ends with FAULT as the model gives it.

Results
~~~~~~~

``make coverage JOBS=4`` was run on the design as it lands (every delay line with a single writer),
on the 8-core machine at a load of 10 to 17 from other jobs. Building the 19 instrumented benches took
45 min 25 s, most of it the five top-level builds of ``dv/params`` and ``dv/top``, whose largest
files compile on one core each. The tests then ran for 39 minutes and were stopped unfinished,
because of the time available, so the run wrote no report of its own. From 16 minutes into the tests
two more workers ran top-level tests from the end of the list with the same ``make bench-run`` calls.
Together they finished every unit and parameter test (175) and 40 of the 123 top-level tests, 215
of the 298 tests of the selection. All passed but ``test_solve_km28.two_pass_matches_numpy``, which
is listed as failing. The top-level tests from ``test_cross_terms`` to ``test_verify_accuracy`` in
name order did not run, nor did the four trip tests of ``test_cover_states`` finish. The data of
these runs, merged and judged with ``scripts/coverage_report.py`` and the waivers, gives the figures
below, which stand for those runs only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Lines, raw
     - Branches, raw
   * - align
     - 349 of 369 (94.6 %)
     - 293 of 299 (98.0 %)
     - 94.1 %
     - 96.1 %
   * - cap
     - 48 of 52 (92.3 %)
     - 53 of 56 (94.6 %)
     - 88.9 %
     - 91.4 %
   * - cfr
     - 166 of 166 (100.0 %)
     - 76 of 78 (97.4 %)
     - 99.4 %
     - 95.0 %
   * - common
     - 5 of 5 (100.0 %)
     - 20 of 20 (100.0 %)
     - 15.2 %
     - 55.6 %
   * - corr
     - 195 of 199 (98.0 %)
     - 94 of 96 (97.9 %)
     - 98.0 %
     - 91.3 %
   * - ingress
     - 24 of 24 (100.0 %)
     - 16 of 16 (100.0 %)
     - 100.0 %
     - 100.0 %
   * - lut
     - 73 of 73 (100.0 %)
     - 8 of 8 (100.0 %)
     - 100.0 %
     - 100.0 %
   * - mag
     - 41 of 42 (97.6 %)
     - 14 of 15 (93.3 %)
     - 80.4 %
     - 66.7 %
   * - mpoly
     - 96 of 96 (100.0 %)
     - 38 of 38 (100.0 %)
     - 100.0 %
     - 100.0 %
   * - prot
     - 57 of 61 (93.4 %)
     - 41 of 42 (97.6 %)
     - 93.4 %
     - 97.6 %
   * - regs
     - 132 of 133 (99.2 %)
     - 123 of 124 (99.2 %)
     - 99.2 %
     - 96.1 %
   * - replica
     - 0 of 0
     - 2 of 2 (100.0 %)
     - 100.0 %
     - 100.0 %
   * - seq
     - 204 of 211 (96.7 %)
     - 222 of 223 (99.6 %)
     - 95.8 %
     - 98.7 %
   * - solve
     - 1,024 of 1,094 (93.6 %)
     - 677 of 747 (90.6 %)
     - 93.0 %
     - 90.0 %

The design as a whole reaches 95.6 % of its lines and 95.1 % of its branches after waivers (93.7 %
and 92.4 % raw). The waiver file holds 25 entries for 51 lines and 50 branches: 10 state machine
defaults, 4 constant functions (the storage choice of ``hdp_ram_1r1w`` among them, which made
``common`` read 15.2 % raw), 1 counter limit, 3 unreachable points and 7 clamps that end in a
``return``. No waiver met a covered point. Most of the solver's uncovered points are entries of the
microcode table (``hdp_solve_ucode``) that no test of the run executed.

The functional report of the same runs hits 194 of the 223 bins, and 144 of the 152 command cells.
The eight cells left (ALIGN, LMS, COMMIT and VERIFY ending FAULT in TABLE and in TRACKING) are those
of the trip tests of ``test_cover_states`` that did not finish, and the other 21 holes are
sample-path points of ``test_sample_path``, ``test_sample_swap`` and ``test_sample_cfr``, which did
not run. No excluded cell was sampled. ``make coverage`` on the whole selection was not completed on
this design, so whether it passes is not known.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the sources and runs the test its
row names, as ``dv/mutants.rst`` describes. A row whose mutant changes nothing observable is proved
equivalent instead, and such a proof counts only when the same job, run on a control mutant of the same
file that is not equivalent, finds the difference. The controls are listed in
``formal/mutants/proofs.tsv``. The script refuses an eqy job that uses the sat strategy, because its
induction from an undefined state passed a mutant that is not equivalent.

The proofs run in ``make mutant-proofs``, outside CI, and record their verdicts in the proof table.
``make mutants`` in CI accepts a proved row only while its line and its control's line still hold their
old text at their line numbers and its recorded verdict is ``proved``.

The proofs were rerun on the design before the cross terms, each with its control, by ``make mutants``
with ``MUTANT_IDS`` and a time-out of 900 s for the equivalence checker and 2,400 s to 3,000 s for eqy,
on the shared 8-core machine at a load of 30 to 40. On the design with the cross terms ``make
mutant-proofs`` has proved M01, M03, M04, M28 and M46, and then M17, M27, M42 and M51, each with its
control refused, and M06 with a third control. M42's eqy job now leaves the cross-term core's tap decode and written-node index out
of the matching, because eqy cut its partitions at those signals by name and saw writes to taps out of
range that the design never makes.

Twelve rows (M54 to M65) were drawn from the lines that the cross terms added or changed and run with
``make mutants MUTANT_IDS=...`` and ``JOBS=4``. All twelve are killed, M57 by a solver test added for
it (``test_solve.replica_loads_cross_bank_after_gap``) and M63 by the ILA round of the eight-channel
build, where the node block that the mutant moves lands on the coefficient row. M66 and M67 were drawn
by hand for the linearization (``dv/mutants.rst``). M67 is killed by ``test_cross_terms.lead_term_gaps``
and M66 by ``test_xterm_memory_long.test_xterm_memory_aclr``, whose verdict ``make mutants-long``
records in ``dv/mutants_long.tsv``, because that test takes about twelve minutes in the fast build.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Proof
     - Result
   * - M01
     - eqy, ``pdr``
     - passed in 629 s with the control refused (the checker found no answer in 900 s)
   * - M03
     - eqy, ``pdr``
     - passed in 914 s with the control refused (no answer from the checker in 900 s)
   * - M04
     - equivalence check, ``cfma_valid_top``
     - passed in 29 s with the control refused
   * - M06
     - eqy, ``pdr``
     - passed in 3,113 s (mutant and control) with the LMS-end control of line 208 refused, after the
       job left the LMS envelope CORDIC out of the matching, where the first two controls had stopped
       eqy's partition step
   * - M17
     - eqy, ``pdr``
     - passed in 1,170 s (mutant and control) on the design with the cross terms, the control refused in
       the ``c_re_abs`` partition
   * - M27
     - eqy, ``pdr``
     - passed in 3,025 s (mutant and control) on the design with the cross terms, the control refused in
       the ``x_q`` partitions
   * - M28
     - equivalence check
     - passed in 136 s with the control refused
   * - M42
     - eqy, ``pdr``
     - passed in 2,524 s (mutant and control) on the design with the cross terms, the control refused in
       12 partitions
   * - M46
     - equivalence check
     - passed in 28 s with the control refused
   * - M51
     - eqy, ``pdr``
     - passed in 4,516 s (mutant and control) on the design with the cross terms, the control refused in
       57 partitions

Wide mode: sample path and control
----------------------------------

The wide model (``dv/model/wide.py``) interleaves the two lanes of a pair into the combined sequence
and runs the narrow units on it, two entries per beat. Events of channel 2k act on the pair from the
beat they fall in, and a flush restarts both lanes from reset state with the register settings kept.
The power limit is checked on the position axis of ``units/actuator.rst``. Tests that use the
stand-ins run in the checked build.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Cover points
   * - ``test_wide_sample.wide_random_traffic``
     - Pair 0 wide beside narrow pairs with both CFR stages, random tables swapped at an odd and at
       an even T and random gap beats. Every lane against its model, the bank each sample reads, the
       swap pulses of each lane, latency 97 (96 without cross terms) in wide and 127 (126) in narrow,
       SAT_COUNT and CFR_SKIPPED of channel 0 against the combined model, and zeros on channel 1.
     - odd and even T; gap beats; skipped peaks; saturated samples
   * - ``test_wide_sample.wide_latency_per_mode``
     - Unique samples on every lane: each wide sample leaves on its own lane exactly at the wide
       latency and each narrow sample at the narrow one, found without the model, and
       ``tx_out_valid`` of both lanes is ``tvalid`` of lane 2k delayed.
     - both modes in one run
   * - ``test_wide_sample.wide_peaks_across_lanes``
     - Peaks crafted at even and odd samples: the review case of three peaks on successive even
       samples, peaks on alternating lanes, a window of three across lanes, five peaks inside one
       pulse span with the fifth skipped, and equal neighbours, in both stages.
     - excess path of each stage at one request per beat; skipped peak
   * - ``test_wide_sample.wide_reset_on_air``
     - Reset of a wide pair on air with both lanes driven equal. Between reset and the WIDE_MODE
       write every lane passes its input through at the narrow latency (checked without the model),
       then the pair runs wide from zero history with new settings and tables.
     - reset under wide traffic; mode change after reset
   * - ``test_wide_sample.wide_pairs_side_by_side``
     - Every pair of the build wide at once, each with its own settings, tables and odd T.
     - all pairs wide
   * - ``test_wide_swap.wide_swap_even_odd``
     - Swaps at an even T, at an odd T on the last beat before a gap of 300 beats, of the polynomial
       alone at an odd T, a rollback at the next beat (a gap), CLEAR, a swap at the next TDD edge and
       a dropped arm. Outputs, the bank read by every sample of both lanes and the swap pulses.
     - odd T before a gap; rollback on a gap; CLEAR; next_tdd
   * - ``test_wide_swap.wide_swap_odd_then_gap_each_stage``
     - Odd T for both stages and for each alone, with the next beat a gap or a beat with the TDD flag
       low, so that the even lane follows on a cycle without a valid sample.
     - even lane flips on a gap; on a gated beat
   * - ``test_wide_swap.wide_swap_last_index``
     - Arms for T = 2^32 − 1 and 2^32 − 2 never tag within the run on either lane, and a later arm
       for a near odd T still lands on its beat.
     - T at the top of the index range
   * - ``test_wide_swap.wide_reset_during_swap``
     - Reset with an odd-T tag in the arm cycle, on the tagged beat, in the cycle the even lane
       follows, in the CFR, at the gain-table read, at the polynomial read and at the output. Both
       lanes return to narrow pass-through with bank select 0 and no late swap pulse.
     - seven reset positions relative to the tag
   * - ``test_wide_control.wide_mode_register``
     - BUILD[24] is set and the other fields are those of the build. WIDE_MODE resets to zero, keeps
       only the bits of built pairs and ignores a write that changes nothing.
     - WIDE_MODE bits of pairs not built
   * - ``test_wide_control.wide_mode_refused_while_busy``
     - A change of pair 0 while channel 1 waits for its CAPTURE trigger completes with PSLVERR and
       changes no bit, no STATUS and no output sample. A write that changes nothing, and one that
       changes only an idle pair, are taken. After the CAPTURE has timed out the change is accepted.
       Every lane against the model with the accepted changes as flushes.
     - refusal with another pair idle; no-change write while busy
   * - ``test_wide_control.wide_mode_flush``
     - Pair 0 goes wide and back to narrow under traffic with peaks and pulses in flight, channel 1
       holding other CFR settings. Samples up to cycle A+1 are dropped, both lanes give invalid
       zero samples until the first new sample leaves, the new stream is exact from zero history,
       channel 0's settings govern the wide transmitter and the other pairs are undisturbed.
     - flush into wide; flush into narrow
   * - ``test_wide_control.wide_odd_channel_refusals``
     - While pair 0 is wide, STATUS, CLEAR, CAPTURE, COMMIT, ALIGN and SOLVE of channel 1 complete with
       BAD_CHANNEL, writes to its registers, pulse port and PAIRING with PSLVERR and no change, and its
       status, EP, snapshots, meters and counters read zero under traffic. Back in narrow mode the
       channel takes writes and commands again.
     - every writable register of channel 2k+1
   * - ``test_wide_control.wide_commit_odd_t_long_gap``
     - A round of CAPTURE, ALIGN and SOLVE on channel 0 with the observation looped back from the
       pair's own output. COMMIT at T = 2^32 − 1 completes with LATE and keeps the candidate. COMMIT
       at an odd T on the last valid beat before a gap longer than WAIT_TIMEOUT completes with OK,
       the odd lane swaps on the tagged beat and the even lane one cycle later, and the channel is in
       POLY with round 1.
     - COMMIT at odd T across a gap; LATE at the top of the index range
   * - ``test_wide_prot.wide_power_limit_trip_and_ramp``
     - A wide transmitter exactly at the limit never trips, one odd sample one LSB² above trips at
       position e + 11, both lanes ramp to zero within 16 positions, channel 0 enters FAULT, channel 1
       reads zero, and CLEAR ramps back. Both lanes against the limiter model with the clear fitted.
     - trip on an odd sample; ramp over both lanes
   * - ``test_wide_prot.wide_power_limit_block_size``
     - Blocks of 8 positions over both lanes on noise with gap beats and TDD off, for the one block
       phase that fits.
     - block of several beats
   * - ``test_wide_prot.wide_meters``
     - METER_IN and METER_OUT of channel 0 over 2^(p+8) samples of both lanes for p = 1 and 0, and
       zero on channel 1.
     - two meter windows
   * - ``test_wide_prot.wide_saturation_and_skipped``
     - SAT_COUNT of channel 0 counts clipped samples of both lanes, CFR_SKIPPED the skipped peaks of
       both lanes and stages, and channel 1 reads zero.
     - saturation in both lanes
   * - ``wide_random_traffic``, ``wide_latency_per_mode``, ``wide_swap_even_odd`` in
       ``c2_k6_m2_n16`` and ``c8_k3_m1_n32``
     - The same tests at two and eight channels, with and without cross terms.
     - wide pair in every build that has one

Wide mode: observation and adaptation
-------------------------------------

==============================================  ==================================================================
Test                                            Checks
==============================================  ==================================================================
test_wide_capture: wide_capture_even_start      pair 0 wide with an even LOOP_DELAY: captures with ``trig = now``,
                                                with ``tdd_on`` (window on the first TDD-high beat at the tap) and
                                                of the longest length. Reference word a against sample 2 c0 + a of
                                                the pair's tap and observation word a against sample 2 c0 + a + D
                                                of the receiver, every word (every fifth of the longest)
test_wide_capture: wide_capture_odd_start       odd LOOP_DELAY, so the window starts on the high half of a beat:
                                                captures of 256 and 1,024 samples word for word, then ALIGN
                                                completes with OK
test_wide_capture: wide_capture_aborts          odd LOOP_DELAY: a foreign tag mid-window and on the first
                                                (high-half) beat, a gap mid-window and on the last (low-half)
                                                beat, and TDD low on the reference give CAPTURE_ABORT and no valid
                                                capture. A tag on the beat before and a gap on the beat after give
                                                OK. An odd len gives BAD_COMMAND on the wide transmitter and OK on
                                                a narrow channel
test_wide_capture: wide_narrow_alternating      DR-16. Pair 0 wide, pair 1 narrow, captures of channels 0, 2, 0,
                                                0, 3 and 0. Each capture that changes the position or rate sees
                                                ``orx_en`` low after its push, then ``orx_sel`` and ``orx_wide``
                                                of the capture, at least SETTLE cycles before the window and
                                                unchanged until its end. The repeated capture of channel 0 does
                                                not switch. Every capture is checked against the model, the narrow
                                                ones against the low half
test_wide_capture: capture_after_mode_change    DR-16. Captures of channel 0 narrow, after the change to wide,
                                                after the change back, and after a change to wide and straight
                                                back, each with the switch and samples as above. A change of pair
                                                1 and back is followed by a capture of channel 0 without a switch
test_wide_adapt: wide_ila_lstsq                 white disc stimulus on the combined sequence. CAPTURE, ALIGN and
                                                SOLVE of channel 0 pushed together, under 60,000 cycles from
                                                CAPTURE to the SOLVE record without cross terms and under 120,000
                                                with two. The staged memory and cross coefficients of both SOLVEs
                                                within 1e-3 of ``numpy.linalg.lstsq`` on the correlator's basis of
                                                the capture read back and aligned by the model, at condition
                                                number 1e3 or less. At seed 1 the rounds took 57,092 and 109,274
                                                cycles, and the fits lay 7.0e-8 and 1.2e-7 from lstsq at condition
                                                numbers 6 and 14
test_wide_adapt: wide_bring_up                  the eight commands of ``bringup_ch0_wide.txt`` on channel 0 of a
                                                wide pair with 16-QAM at six samples per symbol: every status, EP
                                                and STATUS read-back against the model, and the first output of
                                                the combined sequence off the identity bank at sample 0x3A000
test_wide_aclr_long: wide_aclr                  ``make test-long``. 16-QAM with roll-off 0.5 at six samples per
                                                symbol, the requirements' PA on the combined sequence at 2 dB
                                                output backoff: three polynomial rounds and table rounds to
                                                TRACKING, ACLR at least 20 dB above no predistortion and within
                                                1.5 dB of the float model of the same structure. At seed 1 ACLR
                                                was 35.2 dB without predistortion, 57.2 dB after the polynomial
                                                rounds (float model 57.5 dB) and 60.0 dB in TRACKING after two
                                                table rounds (float model 60.3 dB)
==============================================  ==================================================================

Wide mode: CFR
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Cover points and results
   * - ``test_wide_cfr.wide_cfr_windows_across_lanes``
     - Both pairs wide, each with noise of its own. For W = 1 to 8 in stage 1 and 9 − W in stage 2,
       peaks at even and odd samples with a neighbour W − 1 to W + 2 samples away, larger before and
       larger after, equal maxima that far apart, equal maxima on the two lanes of one beat and of
       adjacent beats, and peaks on the first and the last sample of a run. Kaiser sinc pulses of
       cut-off 0.15 and 0.12, so every pulse spans both lanes. Both lanes of every beat equal the
       narrow model run on the combined sequence with channel 2k's settings, at 97 cycles. CFR_SKIPPED
       of channel 2k equals the model and channel 2k+1 reads zero. In this and every test below,
       channel 2k+1 keeps thresholds 9,000 and 9,500 and windows 7 and 1 from narrow mode, which the
       wide transmitter must not use.
     - W = 1 to 8 in both stages; peaks on either lane; equal maxima within and across beats
   * - ``test_wide_cfr.wide_cfr_overlapping_pulses``
     - Threshold 15,000 in both stages, W = 2, Kaiser sinc of cut-off 0.13. Each cluster starts from
       an even and from an odd first peak q: four overlapping pulses with a fifth peak at q + 62
       (skipped) or at q + 63 (taken by generator 0), six peaks 4 apart (two skipped), and peaks at
       q + 63 and q + 66 that each find a generator in the sample it comes free. The stimulus is checked to give 8 skipped
       peaks in stage 1 of each pair, and stage 2 treats them. Outputs and CFR_SKIPPED as above.
     - four generator pairs busy; skip at q + 62; start at q + 63; both parities of q
   * - ``test_wide_cfr.wide_cfr_successive_even_peaks``
     - DR-14. Threshold 16,384 (one half) and W = 1 in both stages, with a pulse whose only tap is 0.5
       at the centre, so that stage 1 leaves every peak above the threshold and stage 2 finds the same
       peaks (checked on the model). Four times from an even and from an odd sample: 0.9, 0.5, 0.8,
       0.3, 0.7, 0.2 of full scale (peaks on three successive beats of one lane), seven peaks on
       successive beats of one lane (three skipped in each stage), and peaks on alternating lanes at
       samples 0, 3, 6, 9 and 0, 2, 5, 7 of a pattern. Outputs and CFR_SKIPPED as above. In the checked
       build the bound checker's excess-path assertions run as well.
     - one request per beat in each stage; peaks on alternating lanes; skipped peaks in both stages
   * - ``test_wide_cfr.wide_cfr_random_traffic``
     - Pair 0 wide beside narrow channels 2 and 3. Three runs of 3,000 beats of 12 carriers of
       16-QAM at −13 to −10 dBFS, thresholds drawn 4 to 7 dB above the rms, W drawn from 1 to 8 per
       stage, new Kaiser pulses in the first two runs, and gap beats (15 % at random, or bursts of
       1 to 39 beats). Channels 2 and 3 carry Gaussian traffic with gaps and settings of their own.
       Every lane against its model and CFR_SKIPPED of every channel against the model, which skips
       5 peaks on pair 0.
     - gap beats inside pulses; skipped peaks; wide pair beside a narrow pair
   * - ``test_wide_cfr_firmware.wide_cfr_papr_nr_firmware_setting``
     - The crest-factor target at 200 MHz. Both pairs wide, each fed 16,384 samples (8,192 beats) of
       two adjacent fully loaded 100 MHz NR carriers at 737.28 Msps: 273 PRBs of 30 kHz subcarriers
       each, centred 1,667 subcarriers either side of the centre (198.3 MHz occupied), an FFT of 24,576
       points, cyclic prefix 1,728 samples (1,920 for symbol 0), 256-QAM on every resource element,
       −15 dBFS rms, rounded to 16 bits. The pulse is the Kaiser (beta 6) lowpass with its edge at the
       occupied edge (99.15 MHz, 0.1345 of the rate) and tap 31 at one, in both stages with W = 4.
       The thresholds are those firmware programs, 14,721 and 14,469 (8.05 and 7.90 dB above the
       nominal rms). ``dv/top/cfr_wide_firmware_setting.py`` chose them with the narrow-mode rule on
       seeds 2000 to 2063, which no test uses: a 0.05 dB grid, the worst training PAPR at most
       7.95 dB, then the lowest worst and mean added EVM. On the training seeds the setting gives
       7.78 to 7.94 dB and 0.93 to 3.06 % added EVM, 4 of 64 above 2.5 %. The test runs four times
       with pair p of run r drawn from seed 100 + 2r + p. Every transmitter must reach 8.0 dB or less
       at 0.1 % CCDF of ``|y|²`` with at most 2.5 % added EVM on ``tx_out``, both lanes equal the model
       and CFR_SKIPPED equals the model.
     - Seeds 100 to 107 (``make test``): PAPR in 8.05 to 8.66 dB, out 7.84 to 7.93 dB, added EVM
       1.18 to 2.15 %, no skipped peaks. Seed 107 gives 8.66, 7.93 dB and 2.15 %, seed 103 gives
       8.48, 7.93 dB and 2.14 %.
