Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it, working concrete cases through it. A second reading of the plan
against the requirements added cases R1 to R6. R7 and R8 are faults found
in the design itself, and the formal runs added V1 to V3, whose fixes are in
the verification. Each row gives the failing case, its severity, the fix that
is now in the specification, the design or the verification, and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A measurement epoch on lane 15 of the last channel to reach it. The
       channel's position passes the epoch at issue, the epoch is declared
       complete, and the latch still in the pipeline lands in a freed slot.
     - high
     - An epoch completes only when every progress index is past it and the
       latches written equal the latches issued for its slot.
     - ``tb_time`` (completion waits for the written count); top-level
       ``code_epoch_lane15`` (one channel alone, then channel 0 lagging,
       measurement epochs on lane 15)
   * - 2
     - An update armed for a sample inside a run already chosen is accepted
       against the position, never applied, and jams the queue.
     - high
     - Commands are judged against the scheduled-through index, and a run
       applies only commands armed before it was chosen.
     - ``tb_sched`` (arming at every offset from the scheduled-through
       index, inside the issuing run)
   * - 3
     - A loop-owned channel cannot be handed off to or stopped, and a stop
       meets a full mailbox.
     - high
     - A control slot for start and stop written by host or handoff, a
       two-entry update queue for the owner, stop wins over pending updates.
     - ``tb_sched`` (stop meets pending updates, owner refusal); top-level
       ``refused_reasons``, ``acq_handoff`` (handoff to a busy channel refused
       as ``state``) and ``loop_restart``
   * - 4
     - A reused channel's first loop update runs from the previous
       satellite's state.
     - high
     - Dumps carry the rates in force and a first-after-start flag, and the
       loop clears its history on that flag.
     - ``tb_corr_code`` checks the flag and rates in every dump; top-level
       ``loop_restart`` (stop, then a start on another satellite: the first
       update follows the new Doppler, every loop record checked against
       the model)
   * - 5
     - Disabling the front end to change gain drops samples, so ring index,
       tick counter and PPS drift apart.
     - high
     - One sample counter in the sample domain carried with each word,
       gain and DC shift changed on the fly at a word boundary, disable is a
       stream break.
     - ``tb_fe`` (apply at the reported index, bit-exact); top-level
       ``gain_dc_under_traffic`` and ``smp_reset_mid_traffic``
   * - 6
     - A rewritten memory code or a changed FFT size hits the spectrum cache
       on an old tag.
     - high
     - Tags include code settings and FFT size, host writes into a cached
       code invalidate the slot, and a flush command.
     - ``tb_fft`` (invalidation of valid and filling slots, flush); top-level
       ``acq_cache`` (code A rewritten as code B, B found)
   * - 7
     - An error response on the second burst of a record publishes a valid
       header over a stale body.
     - high
     - Whole-record publish after every response is OKAY, lost-record
       marker on error, ring freeze if the marker fails.
     - ``tb_host`` (error on every beat position); top-level
       ``axi_errors``
   * - 8
     - A core reset with an AXI access half done hangs the host or sends
       stale beats to a new address.
     - high
     - Quiesce bit and idle status, quiesce before a core reset, the
       interconnect port reset with the core.
     - ``tb_host`` (quiesce, first access after reset); top-level
       ``core_reset``
   * - 9
     - At low sample rates the loop delay exceeds the dump period and every
       second update is refused.
     - medium
     - The scheduler holds a loop-owned channel at its last dump plus the
       delay until the update is armed, and the delay must be shorter than
       the integration.
     - ``tb_sched`` (loop stand-in, hold); ``make loop-lowest-rate`` (4.092
       Msps, ``LOOP_DELAY`` 65,535, no update refused), outside CI because it
       takes about 11 minutes
   * - 10
     - M-of-N dwells on new captures start at arbitrary samples, so the code
       bin moves between dwells.
     - high
     - New captures start a whole number of code periods after the first,
       with the decimator phase carried over, and oversize requests are
       refused.
     - ``tb_det`` and ``tb_acq`` (dwell period index); top-level
       ``acq_confirm`` and ``acq_refusals`` (size); ``make acq-coherent10``
       (coherent 10 periods with 3 of 5 on new captures, outside CI, about
       13 minutes)
   * - 11
     - With every channel caught up, one-block runs need two context
       accesses a cycle and the correlator saturates.
     - high
     - A minimum run before a caught-up channel is runnable, and channels in
       flight masked at the minimum tree.
     - ``tb_sched`` (64 caught-up channels); top-level
       ``throughput_short`` in CI and ``make throughput-full``
   * - 12
     - The acquisition budget left out the capture time.
     - high
     - The capture starts behind the writer and reads the stored part at
       ring speed; the cold spectrum is built during the capture.
     - Top-level ``acq_target`` (64 Doppler bins, four phases, 1,024 bins,
       cold and warm cache, at most 310,000 cycles)
   * - 13
     - Read-modify-write memories of the acquisition path need two accesses
       a cycle on one port.
     - medium
     - Each such memory is split into two single-port banks.
     - ``tb_acq`` (C and K of 2); top-level ``acq_noncoherent2`` at full
       rate against the model
   * - 14
     - A window held only ahead of the prompt has lost the chips the late
       taps need at 1-chip spacing.
     - high
     - The window is anchored three chips behind the prompt chip.
     - ``tb_code`` and ``tb_corr_code`` at 1-chip spacing, every tap
   * - R1
     - The coherent code discriminator divided by mean prompt power has a
       gain that changes with signal level, and a data bit reverses it.
     - high
     - Coherent mode takes ``sign(I_P) * (I_E - I_L)`` over the running
       mean of ``|I_P|``, non-coherent mode ``|E|^2 - |L|^2`` over the
       running mean of ``|P|^2``.
     - Top-level ``loop_coherent_rule`` (same code error at two amplitudes
       and under a data bit of -1); the loop harness's jitter cases
   * - R2
     - A loop-owned channel with a backlog runs past a new dump's update
       sample, the update is refused as late, and the hold never releases.
     - high
     - Runs of a loop-owned channel are at most ``LOOP_DELAY / 16`` blocks,
       and the channel is chosen again only after the run's dumps are known.
     - ``tb_sched`` (loop-owned channel started 100 blocks in the past);
       top-level ``loop_all64`` and ``loop_min_delay_all64``
   * - R3
     - A loop result for a stopped satellite is applied to the next start on
       the same channel.
     - high
     - A 4-bit generation per start, carried by dumps and loop updates; a
       loop update of another generation is refused as stale, and a stop
       empties the queue.
     - ``tb_sched`` (stale update refused); top-level ``loop_restart``
   * - R4
     - A short enable low time or a one-cycle core reset is missed by the
       sample domain, and the FIFO pointers disagree after a reset of one
       side.
     - high
     - An acknowledged stop sequence resets both FIFO sides and the index
       before ``FE_STATUS.ready`` allows a new start.
     - ``tb_fe`` (short enable pulse, one-cycle core reset, sample reset
       alone); top-level ``smp_reset_mid_traffic``
   * - R5
     - Two accepted updates in one block, of which the correlator applies
       one.
     - high
     - A block carries two updates, each applied at its own lane with three
       rate segments.
     - ``tb_corr_code``, ``tb_sched`` and top-level
       ``two_updates_one_block``
   * - R6
     - A start armed for a far-future sample fills the slot and cannot be
       withdrawn.
     - medium
     - A cancel command removes a pending start or stop not yet in a chosen
       run.
     - ``tb_sched`` (cancel)
   * - R7
     - A secondary-code search of a channel that has had no dump since a
       core reset reads the history count, position and partial word that the
       reset left in the early state, and reports an undefined result.
     - medium
     - The engine clears the early state of every channel in a sweep of 64
       cycles after the reset, holding issues and snapshots until it ends.
       An empty history gives ``k = 0``, ``M = 0``, ``valid`` 0 and ``tie``
       when ``SL > 1``.
     - Loop harness case ``reset_search`` (starts inside the sweep, on the
       cycles around its end, and with dumps taken during it); top-level
       ``loop_ss_after_reset`` (start as the first access after the reset)
   * - R8
     - The main index misbehaves after 2^48 samples (49.8 days at
       65.4704 Msps). Plain compares take the wrapped index for one far in
       the past, so commands are refused as late, the ring fails its reads
       and epochs and the PPS stop.
     - medium
     - Every compare of sample and word indices is taken modulo 2^48 (2^44
       for words) over a half-range window, and an idle channel's progress
       is a flag rather than the largest index.
     - Top-level ``index_wrap_track``, ``index_wrap_acq`` and
       ``index_wrap_loop`` (the index started near 2^48 by the testbench);
       wrap cases of ``tb_time`` and ``tb_buf``. The wrap cases of
       ``tb_sched`` restart the writer just before and just after the wrap
       and run a loop-owned channel started before it up to its loop hold
       after the wrap and on, with the run builder's bounds on the written
       words and the hold asserted modulo 2^44.
   * - V1
     - The simulator run of the formal wrappers on seed 3 applied no two
       tracked rate updates of one channel in turn, so its own count check
       failed, and CI ran seed 1 alone. The loop engine's tag B update mostly
       went to another channel than tag A, and a reset or break came first.
     - low
     - The random loop engine sends tag B to the channel of tag A while A is
       taken, queued or applied, and CI runs three seeds.
     - ``make formal`` (``build/formal/sim.1.result`` to ``sim.3.result``);
       seeds 1 to 10 pass
   * - V2
     - Planted faults that drop the fold's start guard on a full buffer or
       its guard on a start behind the read-out pass the fold proof of 44
       cycles, so neither guard was shown to matter.
     - low
     - None in the design. Rows of one search have one size of at least
       1,024 bins, so neither guard ever holds a row back, and the parity
       test of the read-out guard is what lets a row start in the cycle of
       the last issue before it. We keep both guards.
     - Task ``guards`` of ``acq_fold.sby`` (IC3, ``row_never_held``);
       ``tb_acq`` (frames of a search back to back); ``row_never_held`` in
       ``chb_acq_rows``
   * - V3
     - The simulator run of the formal wrappers failed
       ``chosen_update_leaves_by_issue`` on seeds 14, 85 and 98. An overrun
       report emptied the update queue of a channel whose run was being
       built, and the builder then committed a run that chose an emptied
       entry. The wrapper reported overruns for any channel at any time, and
       the correlator reports one only while a run of the channel is in it,
       which the builder never holds. Seed 100 applied no stop, because the
       wrapper's ring writer stood at its last word for two thirds of the run.
     - low
     - None in the design. The wrapper reports an overrun only while a run of
       its channel is in the correlator, and the scheduler asserts that an
       overrun report names a busy channel (``overrun_only_running``). The
       random stimulus resets sooner while the writer stands at its last
       word, and the run fails when no overrun stop was seen.
     - ``make formal-sim`` on seeds 1 to 100 (at least 2 stops and 5 overrun
       stops each); ``overrun_only_running`` in ``tb_sched`` and the
       top-level ``overrun_lagging``, ``loop_break_overrun`` and
       ``acq_reader_overrun``

The block floating-point transform of the acquisition engine was reviewed in
the same way from the interface specification and the reference model alone,
by working its normalization, transform, product, power, threshold and
handoff through concrete cases. Rows B1 to B4 are the faults found, each
fixed in the specification: a product gain taken from the row's energy, a
limit on BOC codes, and a product without its DC bin. The largest legal rows,
a CW tone filling the capture, rows of one search with different exponents, a
handoff from the last bin and the widest threshold product showed none.
Row B5 is the case of a code longer than the bin count, found when codes of
10.23 Mcps were added.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Rows of noise at 4,096 bins with the product shifted by a fixed 15
       bits. Its rounding adds 1/12 per component to every one of the B
       values, while ``|Y|`` falls with ``B``. A row whose largest bin lies
       just above a power of two had a row error of 2.26%, over the
       specification's 2% limit (mean 0.86% over 200 rows).
     - low
     - A product gain ``g`` of 0 to 3 per data row from its energy, so that
       the product keeps the row's mean power near full scale. The worst of
       the 200 rows is now 0.17%.
     - Model self-test ``noise_row_error_4096``
   * - B2
     - A BOC memory code of 2,000 chips at 4,096 bins, 52 dB-Hz. Most
       4-sample code bins straddle a half-chip edge and sum to 0 or 2, while
       ``sc`` follows the few bins of 4, so the code spectrum holds about 3/8
       of the energy the bound assumes. The peak-to-mean ratio lost 0.83 dB
       against double precision, over the 0.5 dB limit, with a row error of
       2.9%, and the search fell below a threshold that the double-precision
       surface passed.
     - medium
     - The product gain of B1. The loss is now 0.04 dB and the row error
       0.2%.
     - Model self-test ``loss_boc_4096`` and ``row_error_boc_4096``;
       ``make acq-numpy`` case ``boc_4096``
   * - B3
     - BOC with ``L = B``: every code bin summed two opposite half-chips, the
       code row was zero, every cell 0, and no satellite could be found. Any
       ``2L > B`` cancelled most bins (1,023 chips at 1,024 bins: peak-to-mean
       ratio 8.5 at 52 dB-Hz).
     - low
     - A start with ``boc_en`` and ``2L > B`` is refused as ``range``.
     - Model self-test ``judge_boc_over_half``; top-level
       ``acq_start_step``
   * - B4
     - A random 64-chip memory code with 20 zeros and 44 ones at 4,096 bins,
       55 dB-Hz at 700 Hz. The decimated sums carry a positive DC (ties
       rounded up, ``v = 0`` requantized to +1), which stays at ``X[0]`` in
       the rows near 0 Hz, and ``S[0]`` of this code is 24 times the rms of
       its spectrum. ``Y[0]`` laid a flat pedestal on every lag, and the peak
       fell in the Doppler bin at 200 Hz with a peak-to-mean ratio of 2.6
       (10.9 and the right bin for a balanced code).
     - medium
     - The product's DC bin is set to 0, so each lag is the correlation less
       its mean. The peak is now in the right bin with a ratio of 6.9.
     - Model self-test ``search_mem64_4096``; ``make acq-numpy`` cases
       ``mem64_4096`` and ``mem64_balanced_4096``
   * - B5
     - A code of 10,230 chips at 4,096 bins and one start phase. A bin spans
       2.5 chips, so the handoff's code phase can be 1.25 chips off, beyond
       the one-chip half-width of the correlation peak, and a second-peak
       exclusion of one chip would be 0.4 bin. A C/A code at 2,048 or 4,096
       bins shows the opposite fault: one bin of exclusion leaves the second
       peak on the flank of the first.
     - high
     - Codes up to ``4B`` chips are accepted, and the code row takes up to
       four chips a bin. A start with a handoff and ``L > B * NP`` is refused
       as ``grid``. The exclusion is ``max(ACQ_EXCL, floor(B / L))`` bins.
     - ``tb_acq`` (grid refusal at ``L = B * NP`` and one chip more, with and
       without a handoff, code rows of 1,024 to 16,383 chips); ``tb_det``
       (exclusion for several ``B``, ``L`` and ``ACQ_EXCL``, handoff at
       ``L = 10,230``); top-level tests on the l5-dv branch

The plan's section on the wide second-band stream was reviewed in the same way
before its design work, by a reviewer who had no part in it. Rows 15 to 17
came from that review. Row 18 follows from the usage limit on code primes
that the specification already stated for the main streams.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - Main streams in real-IF mode. If a main sample took two sample clocks,
       wide sample ``2S`` would lie half the epoch away from main sample
       ``S``, the epoch would latch wide channels early and a FIFO entry
       would need four wide words.
     - high, withdrawn
     - None needed. The front end takes two real samples per clock in
       real-IF mode and yields one complex sample per clock, so the ratio of
       two holds in both modes. The specification says so under
       `Wide index`.
     - Top-level ``wide_epoch_real_if`` (one epoch latching channels of all
       three streams with the main streams in real-IF mode)
   * - 16
     - The wide index passes 2^48 after 24.9 days at 130.9408 Msps. An epoch
       at ``S = 2^47 + 10`` latches at ``2S mod 2^48 = 20``. A wide channel
       1,000 samples behind has progress ``2^48 - 980``, a plain compare
       calls the epoch complete, and the record carries a stale entry. The
       main index has the same hazard after 49.8 days.
     - medium
     - Every compare of sample indices is taken modulo 2^48 over a
       half-range window, for both indices (row R8 for the main index).
     - Top-level ``wide_index_wrap`` (the count started near 2^48 by the
       testbench), with commands, dumps and epochs across the wrap
   * - 17
     - A 10,230-chip code at 4,096 bins and one start phase. The code-phase
       grid is 2.5 chips, so the handoff phase can be 1.25 chips off, the
       prompt sees only noise and the normalized code loop may not pull in.
       A second-peak exclusion of one chip is 0.4 bin, so a peak split
       across two bins reports its own neighbour as the second peak.
     - medium
     - A handoff request whose grid is coarser than one chip is refused at
       the start (``grid``), and the second-peak exclusion is one chip or
       one bin, whichever is wider (row B5).
     - Top-level ``l5_acq`` on stream 0 and ``wide_acq`` on the wide stream
   * - 18
     - Sixteen wide channels with 10,230-chip Gold codes armed together far
       in the past. Each prime takes about 2,560 cycles, 52 wide words, so
       the later starts pass the ring limit and are stopped with overrun.
     - low
     - The usage limit on starts armed together in the past is restated in
       wide words. Starts armed ahead of the writer are not affected.
     - Top-level ``wide_starts_ahead`` (sixteen wide starts armed together
       1 ms ahead, and the limit at its edge)

The plan's section on vector tracking was reviewed in the same way before any
of its design work, by a reviewer who had no part in it and had the
requirements and the whole plan. Rows 19 to 24 came from that review, and
each fix is in the interface specification under `Vector tracking`. The
last column names the tests that cover each row. Each top-level test compares
every dump and loop record with the model, and every commit outcome with the
outcomes the model allows after it has been told what ``VEC_STATUS`` showed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A satellite at +2,000 Hz is handed off into a code-and-carrier
       channel. The first dump loads the carrier integrator with the whole
       rate and the prediction is added on top, so the rate doubles to about
       4 kHz and a 10 Hz PLL loses the signal. A fallback that ran a channel
       without a set as in freewheel kept the whole rate in the integrator
       too.
     - high
     - A vector channel with no usable set runs its scalar loops, and its
       loop record says so. At its first use of a set the carrier integrator
       is rebased to the residual (rate minus prediction) before the filter
       step, and a channel that loses its set gets the last prediction added
       back.
     - Top-level ``vector_mode_entry`` (starts into code-and-carrier
       channels before a commit, between a commit and its ``S`` and after
       it, the first update with a set moving the rate by less than 100 Hz),
       and ``vector_handoff_entry`` (two acquisition handoffs into
       code-and-carrier channels, one before a commit and one after, with
       the same check)
   * - 20
     - Channel 12 tracked PRN 5 and is stopped. Its geometry row is
       rewritten for PRN 22, a set is committed 3 ms ahead and the channel
       is started 1 ms ahead. Its updates before the new ``S`` use the older
       set's row for PRN 5, kilohertz off, with nothing flagged.
     - high
     - Each row of a set carries the channel's generation latched at the
       commit, and an update uses a row only with its dump's generation. The
       host writes the row, starts the channel and then commits.
     - Top-level ``vector_restart`` (a vector channel restarted on another
       satellite between a commit and its ``S`` runs scalar, with its mode in
       the record and no set used, until a set of its new generation
       applies)
   * - 21
     - With epochs every second, the last set before ``S_k`` retires, and
       the host then starts a vector channel 30,000 samples before ``S_k``,
       which is legal. Its first update wants the retired set, and whether it
       finds one depends on scheduling that the host cannot see.
     - medium
     - The generation tag of row 20. A channel started after a commit never
       uses that commit's rows, so the outcome does not depend on when a set
       retires.
     - Top-level ``vector_restart``, with one restart while the older set
       is held and one after it was freed
   * - 22
     - A vector channel dumps at ``X`` with ``Y = X + 200`` and is stopped.
       Its progress becomes infinite while the dump waits in the engine's
       queue, the set before ``S_k`` retires and a new sweep overwrites its
       slot, so the record of the refused update carries rates from a set
       that may be gone. A stream break's clearing of the sets meets queued
       dumps in the same way.
     - high
     - Retirement and a break's clearing pass down the dump path behind
       every block already issued, and a set is freed only when that marker
       leaves the engine. A break also aborts a running sweep, and commits
       are refused until the cleared sets are freed.
     - Top-level ``vector_stop_queued`` (sixteen channels stopped just after
       a common epoch whose updates need the set that retires with the
       stops, a commit at once behind them, and a stream break just after an
       epoch with a sweep running). The test cannot see the engine's queue,
       so that the dumps were still queued is not checked
   * - 23
     - Two sets are committed back to back. The host writes the common state
       for the second while the first sweep is at row 30, so rows 30 to 63
       of the first set use the new state.
     - medium
     - The commit copies the common state into a shadow in its own cycle,
       and geometry writes during a sweep are held until it ends.
     - Top-level ``vector_commit_rules`` and ``vector_commit_wrap`` (common
       state and geometry written during a sweep, each set equal to the
       tables at its commit, and the refusals ``late``, ``stream``, ``full``
       and ``busy``), and ``vector_reset``
   * - 24
     - The four gains multiply the rate terms and the slope terms of the
       common state alike, but a slope per sample squared needs one more
       factor of the sample rate. A wide channel's slope is off by exactly
       two, about 0.9 Hz at 10 m/s^2 over a 23 ms set.
     - low
     - The common slope terms are per main sample, and the sweep halves
       their products for a wide channel's row.
     - Loop-harness case ``vector_wide_slope`` (a wide row with a nonzero
       slope, every update against the model) and top-level
       ``vector_wide``
