Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who reported only faults they could show with a
failing case. A second reading of the plan against the requirements added the
cases R1 to R6. Each fault below changed the plan as stated, and the last column
names the test or run that covers it. Tests are named as ``make test
TEST=<name>``. Every named test passes at seed 1 in the builds its row names,
or in the small build where none is named, unless it is listed as failing
among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A pipelined max tree of 2 or 3 cycles still names a period-2 channel two
       cycles after its grant, so it is masked and the lane idles. An admitted
       R = 2 channel is served at 133 MS/s against 200 MS/s arriving and its
       elastic buffer overflows.
     - high
     - The tree ranks entries, each channel's head and the entries behind it,
       and a final select replaces granted entries by the next one before it
       applies the holdoff. The arbiter is work-conserving.
     - sched_r2_alone (both builds, no elastic growth over 10,000 cycles),
       sched_commit_w; rates_bpsk_40m_r2hb1, rates_qpsk_40m_r2hb1,
       rates_8psk_40m_r2hb1, rates_bpsk_mix, rates_qpsk_mix and rates_8psk_mix
       at the top level; make formal (delivery, order and holdoff proved by
       k-induction, the wait bound and work conservation bounded to depth 12,
       a listed miss)
   * - 2
     - A hitless step added to the carrier loop at the token is about 12
       symbols early on the bring-up channel, because the symbols behind the
       token are still made of older samples. 8PSK turns about 40 degrees and
       slips.
     - high
     - mcd_car adds the converted step G symbols after the token, G being the
       group delay from the mixer to the derotator, computed at commit.
     - superseded by A3; hitless_step (a 0.5% step, bit-exact) and
       hitless_steps (+1% and -1% of Rs on locked 8PSK at 20 dB and five 1%
       steps at roll-off 0.05, with LOCK held, no slip and bit-exact output)
   * - 3
     - Nothing band-limits the signal before the interpolator's change to
       2 sps. An equal-power neighbour 10 MHz above the bring-up channel folds
       into band at 5 to 18 dB signal-to-interference.
     - high
     - A non-decimating anti-alias low-pass ends mcd_chflt, with a constant
       coefficient set picked at commit from the samples per symbol.
     - chflt_aa_response (every coefficient set), chflt_hb_response;
       band_edge_neighbour and band_edge_offset at the top level, each at 2.5
       and 5 samples per symbol, and band_edge_sps4 at 4 samples per symbol
       (the case of band_edge_offset, and 8PSK beside a neighbour of equal
       power 1.6 Rs above), and band_edge_neighbour_wide.
   * - 4
     - The timing loop as first budgeted applies the error of symbol k before
       strobe k+2, two symbols where one is allowed, and a Horner Farrow with
       Gardner and PI in series is about 12 stages.
     - high
     - The error of symbol k corrects strobe k+1 within 8 cycles, with the mu
       products in parallel and the Gardner difference folded into the
       interpolator adder tree.
     - the mcd_tim checker in every test (the loop closes in 8 cycles and
       every correction lands before an input that can host the next on-time
       strobe); tim_lock_40msym (two 40 Msym/s channels at +500 and
       -500 ppm), tim_lock_sps2p1, tim_lock_sps2p5, tim_lock_sps4 and
       tim_lock_sps5
   * - 5
     - An eighth-power estimator at 1 sps aliases from 6.25% of Rs, so 8PSK at
       +8% locks on a residual that maps the constellation onto itself.
     - high
     - The estimator runs on the 2-sps matched-filter stream. LOCK also needs
       agreement with a modulation-independent estimate and the sync word,
       and a total frequency within 11.7% of Rs, below the Rs/8 at which the
       8PSK estimate becomes ambiguous.
     - car_pullin_8psk (+8% and -8%), car_8psk_false_lock (12.5%, 15% and
       20% of Rs and their negatives, sync word off and on, no LOCK),
       car_8psk_low_snr; lock_8psk (+7.8% and -7.8%) and no_false_lock_8psk
       (15% and 20%, sync word off and on, no LOCK) at the top level;
       lock_sweep_8psk_12db_9p5 and lock_sweep_8psk_12db_10 on the model
       (+9.5% and +10% of Rs and their negatives, 160 acquisitions each).
       pullin_8psk_9p5 (+9.5% and -9.5%, 5 and 2.5 samples per symbol) at the
       top level. lock_sweep_8psk_12db_10_sps2p5 misses the pull-in at 2.5
       samples per symbol and is listed.
   * - 6
     - A shadow write while a token is in flight leaks into the new epoch,
       because stages would load from the shadow as the token passes.
     - high
     - A committed set is latched at acceptance and the token delivers it.
     - ctl_shadow; shadow_in_flight at the top level (every shadow register
       of the channel rewritten before, at and after the commit point while
       its token is in flight, both epochs bit-exact)
   * - 7
     - Realigning the token to the next on-time strobe inside mcd_tim mixes
       epochs on about 3 commits in 4.
     - high
     - A flushing token restarts the interpolator at the token item. A hitless
       token switches the input side at the token and the output side at the
       next on-time strobe.
     - the epoch assertions of every unit checker in every test;
       tim_flush_phases and tim_hitless_phases (flushing and hitless tokens
       at every phase of the strobe pattern)
   * - 8
     - A flush returns the matched-filter bank select to its reset value, which
       may name a bank never written. A lane move reads never-written RAM.
     - high
     - The bank select is kept outside the flushed context and flips on every
       token. Every accepted commit loads the idle bank of the target lane
       before the token is placed.
     - mf_bank_sequence (roll-off change, commit without change, lane move,
       each bit-exact); the mcd_mf checker in every test, which fails a read
       of a coefficient, delay-line, context or estimate word not written
       since reset, in place of X-propagation, which the two-state simulator
       lacks
   * - 9
     - A token meets the drop-and-reacquire gate and is lost, so STATUS never
       advances and every later commit is refused as busy.
     - high
     - A commit that meets the gate, or a token the gate swallows, is merged
       into the restart, which carries the committed set and epoch.
     - ctl_restart (a commit merged into a drop restart and a token
       swallowed by the gate, each ending with the committed epoch in
       STATUS); at the top level drop_restart (bit-exact across a restart
       without a commit), drop_commit_merge (a flushing and a hitless commit
       accepted while the output FIFO is full and the channel gated, each
       merged into its restart, with the restart point in CMT_IDX, the new
       epoch in STATUS and bit-exact output), drop_commit_merge_off (a
       MODE.OFF commit merged in the same way, with the restart point in
       RST_IDX) and drop_token_in_cic (a flushing commit of an R = 64
       channel placed less than one CIC output before its full FIFO gates
       it, completed at its own commit point with the new epoch in STATUS and
       bit-exact output). A token swallowed by the gate is provoked in
       ctl_restart only.
   * - 10
     - The small build is about twice its first cell budget.
     - high
     - The budget is restated at 120,000 to 130,000 cells. Widths come from the
       MER budget, complex products use three multipliers and filters fold.
     - make synth BUILD=small (368,003 cells on 80709da, a listed miss) and
       BUILD=large; make pnr BUILD=small, unit by unit, because the whole
       build is not laid out (a listed miss, with what was routed and its
       peak memory in the README)
   * - 11
     - Samples per symbol between 2(1+d) and 2/(1-d) give w = 1, and an
       admitted mix then falls one entry behind every 18 cycles forever.
     - medium
     - Admission requires sps of at least 2/(1-d), so w is 2 or more. The lag
       bound is proved.
     - sched_fault11 (every phase of the R = 4 and R = 8 channels against
       the R = 2 one, within the wait bound) and sched_worst_align; make
       formal task mix11, bounded to depth 20 (a listed weakness); ctl_admit
       and admission_bounds (samples per symbol at the admission limit and
       one step below it)
   * - 12
     - The stages of mcd_chflt can all be busy in one cycle, so one context RAM
       would need four reads and four writes per cycle.
     - medium
     - One 1R1W context bank per stage.
     - make lint, make elab; chflt_hb4_b2b
   * - R1
     - The matched filter runs before any carrier frequency correction. 8PSK at
       roll-off 0.05 and 5% offset loses about 2 dB at BER 1e-3.
     - high
     - mcd_mf starts with a coarse derotator loaded once per acquisition from
       the estimate of mcd_car, reviewed as rows A1 to A5.
     - mf_crot_mer, mf_est_load; ber_8psk at roll-off 0.20 and 0.05
   * - R2
     - The eighth-power lines of 8PSK at 2 sps differ by under 1 dB, so the
       estimate is ambiguous by Rs/8 in about 30% of attempts.
     - high
     - The estimate is a set of candidates Rs/8 apart, chosen by an unbiased
       coarse estimate before the PLL starts.
     - car_pullin_8psk; lock_8psk
   * - R3
     - The lag-one autocorrelation after the matched filter reads half the true
       offset, so a false 8PSK lock at 7.5% passes the check.
     - high
     - The estimate is doubled and corrected for noise bias before it is
       compared with the loop frequency.
     - car_8psk_false_lock; no_false_lock_8psk
   * - R4
     - The Gardner error scales with carrier power, and the AGC comes after
       mcd_tim, so two carriers 26 dB apart see loop gains 400 times apart.
     - high
     - mcd_tim normalizes the error with a per-channel power estimate held in
       its context.
     - tim_power
   * - R5
     - A second hitless commit can arrive while the first step is still
       pending in mcd_car and overwrite it.
     - high
     - The channel stays busy until the pending step has been added.
     - ctl_hitless (busy until the step); hitless_step at the top level (a
       second COMMIT while the step is pending, refused as busy)
   * - R6
     - Output after an overflow restart depends on when the gate closed, which
       is not recorded, so the model cannot be bit-exact.
     - high
     - Every flush resets the NCO phase, CIC state and decimation phase at the
       recorded point, whether R changed or not.
     - ddc_cic_r2, ddc_cic_r8, ddc_cic_r64, ddc_cic_rand; drop_restart
   * - R7
     - A flushing token that reaches mcd_tim just after an on-time strobe of
       its channel becomes the first strobe of the new epoch, so two on-time
       items of the channel reach mcd_eq, mcd_car and mcd_demap fewer than 8
       cycles apart.
     - medium
     - Every unit replaces what it reads for a flush item by reset values and
       writes in pipeline order, so the old symbol's late write never reaches
       the new epoch. The spacing checks exempt flush items and nothing else.
     - car_flush_short (flushing commits 2 cycles after an on-time item),
       tim_flush_phases; the spacing assertions of the mcd_eq and mcd_car
       checkers, which exempt flush items alone, in every test

The frequency-correction amendment (coarse derotator, estimate feedback and the
lock rule) was reviewed in the same way and gave these rows.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - An estimate sent before a flush lands after it. QPSK acquiring at +8%
       is retuned by 5%, and the new epoch starts with a word 3% wrong.
     - high
     - Every update sent up the lane carries the restart count, and the
       receiver drops a mismatch. A flush discards a pending load.
     - mf_est_tag, mf_est_flush (a flushing commit and a restart between the
       send and the load), car_tags, eq_fb_tag; at the top level
       commit_while_acquiring (a flushing commit and a drop restart, each
       between the send and the load) and lane_move_estimate in the large
       build (a move to lane 1 and one back to lane 0, each gating the
       channel between the send and the load), both with LOCK within
       4,000 symbols of every acquisition and bit-exact output
   * - A2
     - Comparing the coarse estimate with the total frequency passes whatever
       8PSK candidate was picked, so a wrong candidate locks.
     - high
     - LOCK compares the lag-one estimate taken after the coarse derotator with
       the PLL integrator alone, and is held low outside the stated pull-in
       range. An 8PSK hit needs the symbol within about 11.3 degrees of its
       decision, so a turning constellation at low Es/N0 cannot hold tracking.
     - car_8psk_false_lock, car_8psk_low_snr; no_false_lock_8psk (15% and
       20% of Rs with the sync word off and on, and 8PSK at 5 dB with the
       first estimate on the wrong candidate, none locked)
   * - A3
     - Hitless steps bypassed the coarse derotator, so five 1% steps at
       roll-off 0.05 leave the matched filter 5% off the carrier.
     - high
     - Steps go to the coarse derotator's word G items after the token reaches
       mcd_mf.
     - mf_step; hitless_steps
   * - A4
     - The anti-alias stopband stayed at 1.325 Rs while the passband grew to
       0.775 Rs, so anything above 1.225 Rs folds onto a +10% carrier.
     - medium
     - Sets resized to pass 0.775 Rs and stop from 1.225 Rs, halfband stages
       likewise.
     - chflt_aa_response (every coefficient set), chflt_hb_response;
       band_edge_offset (+10% at roll-off 0.35 beside a neighbour 10 dB
       stronger 1.4 Rs above)
   * - A5
     - 130,000 cells is about twice what routes in 24 GB.
     - high
     - The whole-build route is attempted when the build fits, and otherwise
       the blocks are routed unit by unit from one config and SDC.
     - make synth BUILD=small and BUILD=large; make pnr BUILD=small and
       BUILD=large8, unit by unit, because neither whole build is laid out
       (listed misses, with what was routed and its peak memory in the
       README)

Review of the lock amendment
----------------------------

The amendment that makes LOCK mean a phase lock (gear shift on a settled
integrator, a coherent lock measure, loss of lock, slips counted on the turn of
the constellation, and updates matched on the restart count) was reviewed in
the same way and gave these rows.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - LOCK cannot drop when the carrier disappears. QPSK is locked at 10 dB
       and the terminal stops. The coherent measure falls within a window but
       only gates setting LOCK, and the slip rule first fires on noise after
       about 30,000 symbols.
     - high
     - LOCK drops and the channel restarts when the magnitude of the coherent
       measure stays below 64 of 256 for two windows, so within 767 symbols.
     - car_gear; carrier_off (LOCK low within 767 symbols of the carrier
       switched off, never set while it is off, and set again within
       4,000 symbols of its return)
   * - L2
     - A hitless commit during acquisition loses the coarse estimate. The
       token passes mcd_mf between the estimate's send and its load, the epoch
       tag no longer matches, and QPSK at +8% pulls in the full offset over
       about 13,600 symbols. Written over the word, the estimate also discards
       the step.
     - high
     - Updates are matched on the restart count, which hitless commits leave
       unchanged, and the estimate is added to the coarse word.
     - car_tags, mf_est_tag; hitless_during_estimate (the token of a 1%
       step reaches mcd_mf between the estimate's send and its load, the
       estimate lands, LOCK within 4,000 symbols, bit-exact)
   * - L3
     - The 4,000-symbol QPSK lock at 6 dB holds only if the estimator is good
       enough for the settle rule and the stages fit in the time.
     - medium
     - The unit specification gives the time table of the acquisition stages
       with an estimate 3 standard deviations off (section "Gear shift").
     - car_lock_qpsk_6db; lock_sweep_qpsk_6db (160 QPSK acquisitions at
       6 dB, every one locked by symbol 4,000), lock_sweep_bpsk and
       lock_sweep_8psk_12db on the model; lock_qpsk_6db at the top level
       (seeds 1 to 4)
   * - L4
     - The range check contradicts hitless steps. QPSK locked at +9.5% takes a
       +1% step, the total reads 10.5% and LOCK would go low while the loops
       keep their state.
     - medium
     - Frequency agreement and range are conditions for setting LOCK, never
       for holding it.
     - car_hitless; hitless_steps (QPSK locked at +9.5% taken to +12.5% by
       three 1% steps, LOCK held)
   * - L5
     - Random slips make LOCK flap. 8PSK at 20 dB with 7 degrees rms of phase
       noise slips about once per 4,000 symbols, and a rule of 3 slips in
       4,096 drops LOCK about every 50,000 symbols for a reacquisition that
       cannot cure the noise.
     - medium
     - Slips are counted with their sign. Only four slips of one sign within
       1,984 symbols of each other, or the loss-of-lock rule, drop LOCK.
       Isolated slips keep it, and the sync word re-resolves the phase.
     - car_slip, car_slip_sync; slip_detect, phase_noise_8psk (8PSK at
       20 dB with phase noise, slips counted, LOCK held)

Review of the lock-target amendment
-----------------------------------

The amendment that doubles the estimator lag at every step and gives the
sync-word correlator a match threshold T, with LOCK taken from the carrier
lock and a found word, was reviewed in the same way and gave these rows.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A lag-2 step alone only halves the missed lock targets. The step from
       lag 4 to lag 16 has the same margin as the step from lag 1 to lag 4,
       about 2.8 standard deviations at QPSK Es/N0 6 dB, so about one
       acquisition in 180 keeps a coarse word 1.56% of Rs off, 15 times what
       the tracking loop holds.
     - high
     - The lag doubles at every step (1, 2, 4, 8 and 16), which raises the
       margin of every step by a factor of 1.84. The time table of the
       acquisition is restated for the new counts.
     - lock_sweep_qpsk_6db; make lock-sweep (1,600 acquisitions, seeds 1 to
       160)
   * - S2
     - With the word in LOCK the lock time follows the frame period, which no
       T bounds. With a word every 4,096 symbols LOCK comes after 4,096
       symbols at any T, and three failed lock checks restart an acquisition
       whose carrier is locked.
     - high
     - A missing word never fails a lock check or restarts acquisition.
       STATUS[13] reports the carrier lock alone, and with MODE.SYNC_EN set
       LOCK is the carrier lock and a found word. The lock time with the
       word is the carrier lock time plus the frames needed at T, stated as
       LOCK by symbol 10,144 at QPSK 6 dB, T = 30 and a frame of 256 symbols.
     - lock_sweep_qpsk_6db_sync; lock_qpsk_6db at seeds 1 to 4
   * - S3
     - A false find inverts a locked BPSK channel. Random BPSK data matches
       the word under the inverted rotation with a probability of 2^-32 per
       symbol at T = 32 and 1.2e-7 at T = 30. Each such find would turn every
       LLR by pi and count a slip until the next word turned the channel back.
     - high
     - Two finds of one rotation give a tentative frame period, and only a
       find where that period places the next word turns the channel or sets
       LOCK. In frame lock only that window is compared. After the frame lock
       is lost with LOCK set, two finds exactly the confirmed period apart
       restore it. The rate of false turns that remain is given per
       modulation, T and frame length in the mcd_car specification, section
       "False finds on random data".
     - sync_false_find, sync_frame_planted, sync_frame_early; car_sync_period
   * - S4
     - The word overlaps itself and is found early. With 0x0F0F0F0F at
       T = 28, all 28 word entries of the window four symbols before the end
       of the word match under the rotation by M/2, so most frames are found
       early under a wrong rotation.
     - high
     - Admission refuses a word and T whose overlap with itself at some shift
       reaches T (refusal reason 5). The mcd_car specification gives the
       early-find probability per frame of the reset word.
     - sync_overlap; ctl_overlap, ctl_overlap_order
