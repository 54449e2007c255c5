Verification
============

Testbenches
-----------

The reference model in dv/model is a C++ transaction-level model written
from doc/interface.rst. The top-level harness in dv/tb drives ``chb_top`` in
both clock domains under Verilator. It has an AXI4-Lite driver, a memory model
with random backpressure on every channel and injected SLVERR and DECERR,
checkers that compare every record in memory with the model, and a cycle
watchdog. The signal generator in dv/gen makes GPS C/A and memory-code
satellites with Doppler, Doppler rate, data bits and noise at a set C/N0.
Every top-level test has a fixed seed named beside it in dv/tb/tests_*.cpp,
and ``--seed`` runs it on another.

The unit testbenches in dv/unit check the scheduler, the code generator with
the correlator, the front end, the interference unit, the ring, the time
base, the host, the asynchronous FIFO and the three acquisition units, each
under Verilator and again in the simulator, with random initial state and
assertions on. The testbenches of the interference unit, ``chb_acq`` and
``chb_det`` compare against models of the interface note written inside the
testbench, and the transform testbench against a double-precision transform.

The scheduler testbench (tb_sched) runs wide channels beside main ones. Its
model judges wide commands in wide samples against the wide write count, and
checks every block's latch at ``2E`` and the progress in wide samples. The
directed cases put a main and a wide channel against each other at lags of 80
and 77 or 83 wide words of time, start wide channels one sample either side of
the ``start_old`` limit and 8,176 and 8,177 wide words behind a held writer,
and run 32 main and 16 wide channels together (65.5% occupancy). A
loop-owned wide channel crosses the wrap of the wide index, where the main
index is near 2^47. A main and a wide channel then run across main sample
2^47, where a main channel's progress wraps in wide samples while its own
index does not, and the minimum is checked against the writer modulo 2^48.

The time base testbench (tb_time) clears and sets ``epoch_en`` while the
newer of two epochs is open, once with the same settings and once with a
schedule that has epochs exactly at both open epochs and one between them.
After each, the first epoch to open must be the first one later than the open
epoch. Eight further cases write the new ``EPOCH_FIRST`` inside the block of
the newer open epoch and after it, two of them on lane 15 of that block and
on lane 0 of the next. That epoch must be skipped without an overrun, and the
next epoch of the new schedule in a later block must open. It also breaks the
stream while a completed epoch's record waits for a held ring. The new run must open ``EPOCH_FIRST`` beside the kept slot, and the
kept record must come first.

At the top level, ``epoch_settings_same_block`` drives the same case with
four active channels and checks every record against the model, and
``epoch_settings_random`` rewrites the settings 16 times at random instants,
with three main and two wide channels active. Its new first epochs fall in
the block of an open epoch, at or before one, after both or behind the ring
writer, and it sets ``epoch_en`` again at once, with one epoch still open or
after both completed.

A start that takes over a stopping channel is tested at both levels. In
tb_sched the dump credit is held so that the stopping run waits, and a start
is taken over after the stop, between an epoch and the stop, behind the
progress and far ahead, once with a cancel and a second start while the run
still waits. The progress minimum must not pass an epoch before the stopping
run's block that holds it has issued, and must move on to the new start once
the run has issued. A further case writes a dump of the old run in the cycle
of the takeover start on a loop-owned channel, whose new start must still
run. At the top level, ``takeover_latch`` stops channel 13 at 12,571 with the
memory held and lets it go for a few cycles between tries of the takeover
start, which is accepted while the memory holds, and the record of epoch
12,546 must carry the channel's latch. ``takeover_random`` stops channels on
every stream just after an epoch and starts them again after the stop,
before it or 6 to 20 epoch periods ahead, some of the starts cancelled, with
the memory held at random. Epochs must complete on time while a start far
ahead is armed.

The 2^45-sample windows of the interface note are tested at their edges.
``start_window`` and tb_sched judge starts 2^45 - 16 and 2^45 samples past
the ring writer on a main and on the wide stream. tb_time sets
``EPOCH_FIRST`` 2^45 - 16, 2^45, 2^45 + 9 and 2^47 - 16 samples ahead of the
writer it drives, and ``epoch_far_ahead`` sets it 2^45 - 64 to just under
2^47 samples ahead with 2 to 30 wide channels active, some with ``2E`` 32
to 640 wide samples behind the wide writer. A far epoch must wait unopened
without an overrun, and in tb_time it must open once its writer comes within
2^45 samples. ``vector_commit_far`` and the loop harness case ``vector_random``
commit at 2^45 - 1, 2^45 and 2^46 + 10 samples after ``TIME_NOW +
LOOP_DELAY``. tb_sched moves the writer 2^41 - 1, 2^41, 2^42 + 64 and 2^43 +
2^16 words past the last completed epoch and judges a main and a wide start
at each step against the ``start_epoch`` rule.

The acquisition model (dv/model/chb_acq.cpp) follows the capture, rows,
block floating-point transforms, detection, confirmation, handoff and spectrum
cache of the interface note in integer arithmetic. It keeps every transform
value whole and counts those that leave the 18-bit range, which the
specification rules out. The design's record gives it two values that depend
on the writer's position, each dwell's ``P_g`` and the handoff sample
``S_h``, and the model checks both against the bounds their formulas allow for
the writer positions read before the start and after the record. A
``period`` end is accepted only when the next dwell's ``P_g`` can pass 65,535
within those bounds and the confirmation is still open.

The model's self-test (``make run-acq-model``) runs searches on generated
skies at 1,024, 2,048 and 4,096 bins: GPS C/A satellites from 44 to 60 dB-Hz,
noise alone, a 2,000-chip and two 64-chip memory codes (one with as many ones
as zeros), a strong CW tone beside a satellite, 10 coherent periods, and BOC
codes of 511, 512 and 2,000 chips. The 64-chip codes run with the DC
removal at its slowest shift, because at the usual shift of 8 it is a
high-pass near 40 kHz that takes most of their power. For each search the
self-test correlates the same folded rows and code row again in double
precision and measures the rounding against the specification's two limits:
the loss in peak-to-mean ratio, at most 0.5 dB, and the row error, the power
of ``z - 2^(s0 + sc - 15) * r / B`` over that of ``z``, at most 2%. It also
draws 200 rows of noise per size for the row error, runs full-scale rows
through every size for the range, transforms the code rows of GPS PRNs 1 to
32 and of a random memory code of every legal length at every size, with and
without BOC, and builds the widest threshold product.

.. list-table::
   :header-rows: 1

   * - Bins
     - Worst loss, searches (dB)
     - Worst row error, searches
     - Row error of noise rows, mean and worst of 200
   * - 1,024
     - 0.04
     - 0.04%
     - 0.013%, 0.016%
   * - 2,048
     - 0.03
     - 0.03%
     - 0.043%, 0.049%
   * - 4,096
     - 0.08
     - 0.27%
     - 0.15%, 0.17%

The worst row at 4,096 bins is that of Q5 at 49 dB-Hz, and before it that of
the BOC code of 2,000 chips, whose code bins mostly straddle a half-chip edge.
At 1,024 bins it is the 4,000-chip memory code. The largest inverse component of the
full-scale rows is 50,195 at 1,024 bins, 57,455 at 2,048 and 61,087 at 4,096. The widest threshold product found
puts a tone an eighth of the decimated rate above the wipe-off on a code of
alternating chips at ``L = B``, whose spectrum lies all on the Nyquist bin,
at 10 coherent periods, 64 Doppler bins of step 0 and four phases. It brings
``thresh * (T >> N_B)`` to 2^61.72 with ``ACQ_THRESH.thresh`` at its
largest, so the comparison needs at least 62 unsigned bits. The product's DC
bin is dropped, so the flat surface of a DC tone on an all-zero code, which
reached 2^63.14 before, is now zero.

``make acq-numpy`` repeats the check of every surface with NumPy's FFT
(dv/model/check_acq_numpy.py). For each case it recomputes the cells from the
model's inverse output by the power rule, with the row's ``s0 + g``, and
requires them exactly. It
requires a row error of at most 2% on every row and a peak-to-mean ratio
within 0.5 dB of the double-precision cells, and the model's peak must lie on
the double-precision peak cell or on a cell within four standard deviations
of the rounding noise that the 2% limit allows. These tolerances are the
specification's own limits, because the rounding of the product and the
inverse transform is set by the specification and a floating-point reference
can only bound it. Every case passes.

The acquisition tests (``acq_*``) compare every result record word by word
and every dump of a handed-off channel with the model. The block
floating-point tests find a satellite at 45 dB-Hz with four blocks summed,
find one at 60 dB-Hz at 4,096 bins, put a strong CW tone on one Doppler bin
of a 4-period search so that its row takes a lower exponent than the rest,
refuse starts with a small ``ACQ_DEC_STEP`` in the order of the rules, and
hand off a satellite whose code phase puts the peak on bin 0. ``make
acq-coherent10`` runs the 10-period coherent searches, which read 10 ms of
samples per capture, outside CI, and with them the widest threshold product
at the top level. The ``period`` end needs a dwell more than 65,535 code
periods, at least 2.7e8 samples, after the capture start, so it is checked in
the model only.

The transform testbench (tb_fft) checks each data frame against a
double-precision circular correlation of the row with its code row, scaled by
``2^-(2 * floor(N_B / 2) + 19)``. The tolerance is a bound on the L2 norm of
the error over the frame, built up stage by stage: each scaled sum and each
rotation adds at most 1/2 on every component, the twiddle is off by at most
``0.71 * 2^-15``, and unscaled stages grow earlier errors by ``sqrt(2)`` while
scaled ones shrink them by as much. The stimulus keeps every stage clear of
saturation. A zero row must give zero cells exactly, and a row that is a
shifted copy of the code row must peak at its shift. Every cell of every
data frame must also equal the integer transform of the interface
specification exactly. The testbench computes it with twiddles from their
formula and with each stage's rounding, scaling and saturation, the product
and the inverse. It fails unless frames of all three sizes were checked this
way and every twiddle index of each size met a nonzero operand in both
directions. The cache is checked against a list model of the recency order.

dv/mutants/mutants.tsv lists deliberate test bugs, one line each, drawn
with shuf across the units with half in control logic: 30 in the tracking
path and four more in each of ``chb_acq``, ``chb_fft``, ``chb_det``,
``chb_itf`` and ``chb_loop``. Each is applied to a copy of the tree and run
against the test named in its row, which is the unit's testbench, or for the
loop engine the random case of the loop harness. A unit testbench's row runs
in the simulator, which compiles the copy in seconds. Run that way, all 45
unit rows have the outcomes that release 1.0 recorded on Verilator rebuilds of
the copies: M03 and M45 survive and are proved equivalent, M18 survives and
is waived, and every other row is killed.

A second draw took rows M51 to M62 from the lines that the wide stream added
or changed since main (``draw.py --since main --per-unit 2`` with the seed
name ``cahaba-mutant-draw-wide``), one control and one data row in each of
the front end, interference, ring, scheduler, time and acquisition units.
The draw skips the lint sinks (``unused_*``), which nothing reads. Ten rows
were killed by their unit testbenches as they stood. M54 let the wide
blanker take a sample exactly at ``128 * T`` and survived, because no wide
sample met the threshold exactly, so tb_itf now feeds such a sample on both
stream types, which kills it. M60 runs the loop of ``slot_time`` in
``chb_time_epoch`` once past the end of the array and is proved equivalent.
The proof reads a constant index past an array's end as the simulator does,
with a warning, and took 11 minutes over 795 partitions.

The wide front end and interference unit were later merged into the main
units, which now take the samples per clock as a parameter. M51, M53 and M54
moved with their lines and keep their faults. M52 left the table, because
its line became the line of M04 with the same fault. M45 now sits in
``chb_itf_pkg`` and its proof runs through both modules that call the
function.

The three proofs run in every CI run. With a solver run per partition (eqy's
``sby`` strategy with bitwuzla) they took 1,142, 1,338 and 933 CPU seconds
(M03, M45, M60), about 3,400 s together, most of it spent starting a process
for each of the 967 partitions of ``chb_fe_core`` and as many of the other
modules. They now use eqy's ``sat`` strategy at the same depth, which took
116, 315 and 93 CPU seconds on a machine shared with other work, and all
three are proved. As a check that the strategy is not vacuous, M02, a fault
that ``tb_fe`` kills, was run through the same script and was reported not
equivalent at ``o_apply_vld``.

L5 codes
--------

The generator builds GPS L5 signals from the two registers of the L5
interface specification (Interface Specification, Navstar GPS Space
Segment/User Segment L5 Interfaces, the section on the L5 codes and its table
of code phase assignments). XA has 13 stages with the polynomial 1 + x^9 + x^10 + x^12 + x^13,
starts at all ones and is reset to all ones after 8,190 chips. XB has 13
stages with the polynomial 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13
and starts at the initial state of its PRN. Both restart every 10,230 chips.
I5 carries the 10-bit Neuman-Hofman code and data bits of 10 periods, and
Q5 the 20-bit code. The initial XB states of PRN 1 to 4 of I5 and Q5 are
typed in from the table, as are the two Neuman-Hofman codes, and any other
L5 PRN is left out. These figures were taken from public copies of the table
that agree with each other, and the model's self-test checks that stepping
XB from all ones by each PRN's code advance reaches its initial state.

In the block's convention XA is ``G1`` and XB is ``G2``, stage ``x`` at bit
``x - 1``. ``ChannelConfig::set_gps_l5`` and ``AcqCode::set_gps_l5`` in the
model write these values, and the tests take them from there.

.. list-table::
   :header-rows: 1

   * - Register
     - FB
     - OUT
     - INIT
   * - ``G1`` (XA)
     - 0x1B00
     - 0x1000
     - 0x1FFF
   * - ``G2`` (XB)
     - 0x18ED
     - 0x1000
     - the PRN's initial XB state

``CH_CFG.short`` and ``ACQ_SHORT`` are 8,190 and ``L`` is 10,230.

The model's self-test checks the generator against the table in two ways.
XB stepped from all ones by the table's code advance (266, 365, 804 and
1,138 chips for I5 of PRN 1 to 4, and 1,701, 323, 5,292 and 2,020 for Q5)
must reach the table's initial state, and the first 13 chips must be the
initial state read from stage 13 back to stage 1 and inverted, since XA
starts at all ones. These first chips are derived from the table's initial
states rather than typed in. The self-test
then requires the model's Gold code with the mapping above, which is
written independently of the generator, to give the generator's 10,230
chips for all eight codes. It also checks the short cycle of ``G1`` on a
C/A pair for ``SC`` of 1, 2, 7, 100 and 1,022 chip by chip against ``G1``
stepped ``x mod SC`` times, and that ``SC`` of ``L`` or more changes nothing.

The model applies the short cycle in one place, the chips of a period, which
serve the channel replica at any start chip and the acquisition code row.
``ACQ_SHORT`` is part of the spectrum cache tag as a raw value. A search
takes codes of up to ``4B`` chips, refuses a handoff request with
``L > B * NP`` as ``grid``, after ``range`` and before ``step``, and keeps
the second peak more than ``max(ACQ_EXCL, floor(B / L))`` bins from the
peak. The acquisition self-test adds Q5 of PRN 1 at 49 dB-Hz with four
coherent periods and the threshold of ``l5_acq``, the same search on noise
alone, I5 of PRN 2 at 60 dB-Hz and a 4,000-chip memory code at 1,024 bins,
each against the double-precision correlation, and the surfaces go through
``make acq-numpy`` like the others.

The new exclusion rule changes expected results of existing tests, which
take them from the model. At 2,048 bins a C/A search has ``X = 2`` and at
4,096 bins ``X = 4`` whenever ``ACQ_EXCL`` is smaller, so ``acq_sizes`` and
``acq_strong_4096`` (``ACQ_EXCL = 2``) expect ``X = 4`` at 4,096 bins. A code
of 1,025 chips at 1,024 bins is now legal, so ``acq_refusals`` and the
model's ``judge_length`` take 4,097 chips for the ``range`` case.

The top-level tests run on stream 0 at 65.4704 Msps, where 10.23 Mcps is
0.156 chip per sample. Each compares every dump, epoch record and
acquisition record with the model word by word, and each runs in both
builds.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``l5_track``
     - Channels on I5 of PRN 1 with NH10 and data, Q5 of PRN 2 with NH20, a
       random 10,230-chip memory code and I5 of PRN 4 without its secondary
       code. Starts and stops fall on odd samples, and rate updates are
       placed at random, half of them on lane 15.
   * - ``l5_short_cycle``
     - Starts at chip 8,189, at the last step before chip 8,190, at chip
       8,190 itself, at chips 8,191 and 9,876 past the reload, at chip
       10,229 and at chip 0, each where the sky passes that chip, then
       several periods of tracking. Generic pairs with ``SC`` of 1 and 100,
       ``SC = L`` and ``SC > L``, and a 16,383-chip code without a short
       cycle. The channel at chip 8,190 is stopped 1,000 samples after one
       of its code epochs and started again just before chip 8,190 ahead of
       that epoch, as soon as the run that holds the stop is chosen, so the
       samples between run again in the new generation. An idle channel
       takes the same start, and the new generation's dumps must equal the
       idle channel's in every word but the header and the noise tap. The
       overlap lies between two measurement epochs, because a start before a
       completed epoch is refused. ``CH_CFG`` reads back with its
       ``short`` field. A search of a C/A pair whose ``G1`` restarts every
       600 chips, followed by searches with ``SC`` of 0, 1,023 and 0 again,
       checks the code row and the cache tag: the second of these misses
       although both values mean no short cycle, and the third hits.
   * - ``l5_acq``
     - Handoff requests with one and two phases are refused as ``grid``.
       Q5 of PRN 2 at 49 dB-Hz is searched at 4,096 bins, four phases,
       three Doppler bins of 125 Hz and four coherent periods that lie in
       the zeros of its NH20, with a threshold of 14 over the mean cell. The
       peak must lie in the satellite's own Doppler bin and within three
       quarter-bins of its code offset, and the search hands off to a
       channel that must give a dump. A one-phase search of I5 of PRN 3 at
       55 dB-Hz, with the capture start chosen so that the code lies halfway
       between two bins and the capture within one code period, must keep
       its second peak more than one bin from the peak.

The threshold and C/N0 of ``l5_acq`` come from the model's searches of
exactly its setting (see `Threshold of the L5 search`_). A threshold of 14
gives a false alarm of 2.5%, and at 49 dB-Hz the model finds the satellite
with its peak in its own Doppler bin in 99.6% of its searches, so the pass
of the test's one seed does not rest on a lucky draw. At 45 dB-Hz the same
search finds it in only 44%, because the folding of 2.5 chips into a bin
costs about 4 dB against a C/A code at the same size.

The L5 period of 1 ms sets the length of these tests. In the default build
``l5_track`` simulates 4.6 ms and ``l5_short_cycle`` 5.1 ms, and each took
four to seven minutes on a machine shared with other runs. ``l5_acq``
simulates 5.6 ms, of which the four-period capture takes 4 ms, in 223 to
234 CPU seconds over three runs on the default build's harness without
counters, built without the profile. Its capture starts at sample 19,203, and the handed-off channel
is checked after the second search, which runs while it tracks.

Acquisition sensitivity
-----------------------

``make acq-sensitivity`` runs the model on generated skies over fixed seeds
and compares the detection and false-alarm rates with those of a
non-coherent square-law detector. Its first part, described here, takes
about five minutes, and the whole target runs outside CI. Each search has
1,024 bins, 8 Doppler bins spaced ``1 / T`` apart (1 kHz at 1 ms, 100 Hz at
10 ms) and one phase, 8,192 cells in all, so that the cells hold nearly
independent noise. The satellite (GPS PRN 5) sits
on a Doppler bin centre and on a bin edge of its code, so that its power
falls in one cell. The threshold factor ``thresh / 256`` is the one whose
false-alarm probability is 5% by the theory below. Each row of the table is
200 searches with signal and 200 of noise alone, on seeds counted up from
the named constants ``seed_sens_*`` in dv/model/test_acq.cpp.

The theory takes a cell in units of the noise power of one block. A noise
cell of ``K`` blocks is then a sum of ``K`` unit exponentials, ``Gamma(K,
1)``, and a cell with signal is a Poisson(``K rho``) mixture of ``Gamma(K +
n, 1)`` (non-central chi-square with ``2K`` degrees of freedom), where
``rho`` is the signal power of one block over its noise power. A search is
above threshold when its peak exceeds ``gamma`` times the mean cell, which
is ``K`` to within 1/8,192. With ``N`` cells and ``Q`` the regularized upper
incomplete gamma function:

* false alarm, a search of noise alone above threshold:
  ``P_fa = 1 - (1 - Q(K, gamma K))^N``;
* detection, the signal cell above ``gamma K`` and above every noise cell:
  ``P_d`` is the integral over ``x > gamma K`` of the signal cell's density
  times ``(1 - Q(K, x))^(N - 1)``.

``rho`` is measured from the same searches, as the mean of the signal cell
over the mean cell, less one. Its shortfall against ``C/N0 * T`` is the loss
of the whole path, about 6 dB: the 4-bit front end at its default gain (a
noise of half an LSB), the 2-bit requantization, the 3-bit carrier table and
1,023 chips spread over 1,024 bins. A detection counts only with the peak in
the satellite's Doppler bin and within one bin of its code offset.

.. list-table::
   :header-rows: 1

   * - Coherent, blocks
     - C/N0 (dB-Hz)
     - ``thresh``
     - ``rho``
     - Loss (dB)
     - ``P_d`` measured
     - ``P_d`` theory
     - ``P_fa`` measured
     - ``P_fa`` theory
   * - 1 ms, K = 1
     - 45.0
     - 3,067
     - 7.88
     - 6.04
     - 0.215
     - 0.206
     - 0.050
     - 0.050
   * - 1 ms, K = 1
     - 47.0
     - 3,067
     - 12.11
     - 6.17
     - 0.560
     - 0.548
     - 0.050
     - 0.050
   * - 1 ms, K = 10
     - 37.5
     - 773
     - 1.34
     - 6.23
     - 0.155
     - 0.132
     - 0.045
     - 0.049
   * - 1 ms, K = 10
     - 39.5
     - 773
     - 2.09
     - 6.30
     - 0.460
     - 0.509
     - 0.045
     - 0.049
   * - 10 ms, K = 1
     - 35.0
     - 3,067
     - 7.65
     - 6.17
     - 0.195
     - 0.190
     - 0.055
     - 0.050
   * - 10 ms, K = 1
     - 37.0
     - 3,067
     - 12.79
     - 5.93
     - 0.600
     - 0.600
     - 0.055
     - 0.050

With 200 searches a rate has a standard deviation of at most 0.035, and every
measured rate lies within 1.5 of them of its theory. The false-alarm rates
come from the same noise-alone searches for both C/N0 values of a row pair.

Threshold of the L5 search
~~~~~~~~~~~~~~~~~~~~~~~~~~

The second part of ``make acq-sensitivity`` repeats the search of ``l5_acq``
at the harness's sample period of 15,274 ps: Q5 of PRN 2 at 4,096 bins, four
phases, three Doppler bins of 125 Hz centred on the satellite's Doppler of
1,125 Hz, four coherent periods and ``K = 1``, 49,152 cells. The satellite is
placed as in the test, 300 chips into the first period of the zeros of its
NH20 at ``C0``, with I5 of PRN 3 at 55 dB-Hz beside it, and only the noise,
the carrier phases and ``C0`` change from search to search. It runs 2,000
searches of noise alone and 2,000 at each C/N0, on seeds counted up from
``seed_sens_l5``, and takes about 12 minutes of two cores.

Doppler bins 125 Hz apart overlap at 4 ms coherent, so the cells are not
independent and the theory above overstates the false alarm. We therefore
take the threshold from the noise searches. Each search gives the ratio
``peak * ND * NP * 256 / (T >> N_B)``, and exactly the thresholds below it
are passed, so one set of searches gives the false alarm of every
threshold. The 5% point of the 2,000 ratios is 13.18 over the mean cell
(13.02 to 13.50 as a 95% interval of its rank), against 13.77 for 49,152
independent cells. The test takes 14.

A detection counts with the peak in one of the three Doppler bins and within
three quarter-bins of the code offset, as the test requires. The last column
counts those in the satellite's own Doppler bin, which the test also
requires. Bounds are one-sided 95% Wilson bounds.

.. list-table::
   :header-rows: 1

   * - ``thresh``
     - False alarm (bound)
     - Theory, independent cells
     - ``P_d`` 45 dB-Hz
     - ``P_d`` 47 dB-Hz
     - ``P_d`` 49 dB-Hz (bound)
     - Own Doppler bin, 49 dB-Hz
   * - 2,816 (11)
     - 0.436 (0.454)
     - 0.560
     - 0.650
     - 0.932
     - 1.000 (0.998)
     - 0.999
   * - 3,584 (14)
     - 0.025 (0.031)
     - 0.040
     - 0.441
     - 0.852
     - 0.997 (0.994)
     - 0.996

The standard deviation is 0.003 for the false alarm at 14 and at most 0.011
for any rate of the table. The peak over the mean cell has a median of 13.5,
20.3 and 31.3 at 45, 47 and 49 dB-Hz. The run fails if the false-alarm bound
at 14 exceeds 5% or the detection bound at 49 dB-Hz falls below 0.95.

The same run measures the search of ``wide_acq`` on noise alone (one
Doppler bin, four phases, four coherent periods at 4,096 bins of the wide
stream, 16,384 cells), which keeps a threshold of 11. Of 2,000 searches, 16.2%
pass it (standard deviation 0.008), and its 5% point is 12.21 (12.09 to
12.43), so that test shows a detection rather than a usable false-alarm rate.

Loop engine
-----------

The reference model holds the loop engine of doc/interface.rst in integer
arithmetic. It takes the dumps of loop-owned channels as it closes them, arms
each update for ``X + LOOP_DELAY`` and predicts the loop record, which the
top-level harness compares word by word with the record in memory. The
scheduler holds a loop-owned channel until its update is armed, so the model
judges the update from the channel's own commands: an update at or after the
channel's host stop is refused, and any other is accepted.

A stream break or an overrun stop drops the update that the judge has not
ruled on yet. Because the scheduler holds the channel before
``X + LOOP_DELAY`` until the update of the dump at ``X`` is armed, and the
next dump closes more than ``LOOP_DELAY`` after ``X``, only the last dump of
a generation can still wait for the judge when the event comes. Whether it
does is a matter of core cycles that the interface specification does not
give: it bounds neither the engine's latency from a dump to the ruling on
its update nor the cycle at which a break stops the channels, and the
instant a dump leaves the correlator is not tied to the sample index at the
pins. The model therefore gives that update the ruling it would get without
the event, and the harness takes a record with the ``dropped`` bit in its
place, with ``refused`` clear and every other field equal. A drop must be
the last loop record of its generation, and a stream break or an overrun
stop that the test reports must end that generation. Any other drop fails
the test, and the tests check that drops never set ``LOOP_STATUS.refused``
or ``IRQ_STATUS.loop_refused``.

The model keeps every prompt sign and secondary index since a channel's
dump with ``first`` set, so a secondary-code search can be replayed at any
dump boundary. The harness finds the snapshot of a search from
``LOOP_SS_INFO``: it is the one dump, between the dumps seen before the start
write and those seen a few dumps after ``done``, whose count and secondary
index match. The code is read from the model's image of the code RAM at the
channel's ``CH_SEC.base``.

The top-level tests of loop-owned channels run in the default build only.
They cover phase lock of a GPS C/A channel through a Doppler rate, data-bit
edges inside integrations, negative Doppler through a carrier-phase wrap,
bit sync at the generator's edges, the secondary-code search on a memory
code, all 64 channels at 65.4704 Msps, a restart on another satellite, 4.092
Msps with a ``LOOP_DELAY`` of 65,535, the coherent rule at two amplitudes
and under data bits, a lock loss, eight channels that differ in every loop
setting, and 64 channels on 64-chip codes at the shortest ``LOOP_DELAY``
(128). Each also checks that a loop record directly follows its dump, and
compares ``LOOP_STATUS`` with the model after the closing stops.

Three more tests follow the loop engine through its special cases:

* ``loop_secondary_sync`` runs three channels at once with secondary codes of
  1,024 random chips, the 25-chip Galileo E1-C code and the 20-chip
  Neumann-Hoffman code, one data bit in seven or eight flipped, and zero
  loop coefficients, so that every update keeps the start's rates. It
  searches each channel while its history is shorter than the code, again
  when it is longer, and after the stop. Each result is compared with the
  model at its snapshot and with the same search over the generator's
  noise-free signs. A full-length result without a tie must name the newest
  dump's chip where the data holds over the window, or for the long code
  where the true offset's ``|M|`` is at least half the window. A data flip
  inside a short code's window can lift a sidelobe over the true offset,
  which the search of the interface specification does not guard against.
* ``loop_break_overrun`` runs four loop-owned channels through a stream
  break and then an overrun stop, and starts the same channels again right
  after each. The memory port is held for a dump interval before the break,
  and until the ring passes the channels for the overrun, so that dumps wait
  in the engine, and at least one update must be dropped. Every dump and
  loop record is compared with the model, and the first record after each
  restart must have ``first`` set and no drop.
* ``loop_delay_fixed`` writes ``LOOP_DELAY`` while a loop-owned channel is
  armed and then 30 times under traffic. Each write must read back the old
  delay with ``ignored``, and the records must keep matching the model at
  the old delay. A write with host-owned channels alone, and one after the
  loop-owned channels stopped, are taken, and the next run uses the new
  delay.

Five more tests cover the corners of these features:

* ``loop_ss_bounds`` searches codes of 1, 2 and 1,024 chips and the 25-chip
  code over dumps of four periods. Two chips tie at every offset, so the
  result must be offset 0 with ``tie`` set and ``valid`` clear. The 1,024-chip
  code runs under steady data, so a full window must give ``|M(k)|`` of
  1,024 at the newest dump's chip. The 25-chip code is searched right after
  its first dump, where one sign ties every offset, and after its third. A
  second start written while a 1,024-chip search is busy must be ignored.
  After the closing stops, when nothing else reads the code RAM, searches
  of 1,024 chips and of one chip must be done within ``SL + 128`` cycles of
  the start write. Every result is compared with the model at the snapshot
  that ``LOOP_SS_INFO`` names.
* ``loop_drop_last`` runs eight loop-owned channels on 64-chip codes, a
  dump every 4,096 samples, through six stream breaks at random points of
  the dump interval, every other one with the memory port held for 4,000 to
  24,000 cycles first. The correlator is held back while dumps wait, so at
  such a break a channel may trail the pins by up to 8,192 samples, and the
  model's dumps past the channel's last are not expected. Each channel may
  drop at most one update per break, at least one update must be dropped in
  all, ``CH_STATUS.break`` must be set and ``LOOP_STATUS.refused`` and
  ``IRQ_STATUS.loop_refused`` must stay clear. The channels start again at
  once after each break.
* ``loop_delay_stop_edge`` writes ``LOOP_DELAY`` back to back, with a read
  of it and of both channels' state after each write, while the last of two
  loop-owned channels reaches its host stop, and again right after a stream
  break. Every write must read back as taken or as ignored with the delay in
  force, a write after a read that saw both channels idle must be taken, a
  write followed by a read that saw one busy must be ignored, and no write
  may be ignored after one was taken. The next run must track with the delay
  that was taken.
* ``loop_irq_causes`` sets ``loop_refused`` with a host stop half a loop
  delay after a dump, ``epoch_lost`` and ``tmark_lost`` in one hold of the
  memory port, and ``lock_lost`` by raising the code-lock threshold. With
  the four set together, and ``cmd_refused`` and ``time_mark`` beside them,
  each is cleared by writing its own bit alone in a random order. Writing 0
  must clear nothing, the others must stay set, and ``o_irq`` must follow
  the one enabled bit. Clearing ``LOOP_STATUS.lock_lost`` and ``refused``
  must leave ``IRQ_STATUS`` and the other flag as they are.
* ``loop_ss_after_reset`` gives one loop-owned channel a history of about
  40 dumps, searches it, and then resets the core with the channel stopped.
  The first access after the reset starts a search of that channel, which
  must be accepted inside the 64-cycle sweep, read as busy, and end with the
  result of an empty history. Searches of the same channel at 1,024 chips and
  at one chip, and of a channel that never had a dump, follow. Each result
  is compared with the model rebuilt at the reset and with the rule for an
  empty history.

Every interrupt cause has its own bit. ``meas_overrun`` checks
``epoch_lost`` without ``tmark_lost``, ``time_mark_lost`` the reverse,
``loop_lock_loss`` checks ``lock_lost`` without ``loop_refused``,
``loop_phase_lock`` checks ``loop_refused`` against the refused records of
its closing stop, and ``irq_w1c`` checks that bits 31:18 read 0 and, in the
minimal build, that ``lock_lost`` and ``loop_refused`` stay clear. A loop
register written while a channel runs is handed to the model at a sample
between two of its dumps.

The jitter harness in dv/loop runs ``chb_loop`` alone under Verilator, with
64 channels closed through the rates the engine arms. For each integration it
draws the E, P, L, VE, VL and noise sums of a channel from the statistics of
the correlators for the code and carrier errors of that integration. With
the replica ``tau`` chips ahead of the signal, mean carrier phase error
``phi``, spacing ``s`` and a triangular chip correlation ``R``, tap ``k``
(``-2`` to ``2``) has the mean ``A R(tau + k s) (cos phi, sin phi)``, scaled
by the loss of the carrier drift over the integration and by the data bit.
The noise has the standard deviation ``sigma`` per component and is
correlated between taps by ``R`` of their offset, and the noise tap holds no
signal. ``A / sigma = sqrt(2 (C/N0) T)``, so the C/N0 is taken after the
wipe-off and quantization losses. The NCOs follow the interface's integer
arithmetic, with the old rates for ``LOOP_DELAY`` samples into each
integration. The satellites have constant Doppler and data bits of 20 ms.

Every arm and record of the engine is compared with the model as well. The
code jitter is the standard deviation of ``tau`` about each channel's mean,
pooled over the channels after the first second. It is compared with thermal
noise theory for the discriminator in use, from Kaplan and Hegarty,
Understanding GPS: Principles and Applications, 2nd edition, Section 5.6.3
(C/A and P(Y) code tracking loop measurement errors), for an infinite
front-end bandwidth:

* non-coherent early-minus-late power:
  ``sigma^2 = Bn D / (2 C/N0) * (1 + 2 / (T C/N0 (2 - D)))`` chips^2;
* coherent early-minus-late: the same with the bracketed squaring loss equal
  to one, as the text gives for a coherent discriminator,
  ``sigma^2 = Bn D / (2 C/N0)`` chips^2.

``D`` is the early-to-late spacing (twice ``CH_SPACING``), ``Bn`` the code
loop noise bandwidth and ``T`` the integration. The eight cases are 30 and
36 dB-Hz, ``D`` of 0.2 and 1 chip, and the coherent and non-coherent
discriminators, each at 10 ms with a third-order 10 Hz PLL and a first-order
5 Hz DLL aided by the carrier. The DLL gain is ``4 Bn / (1 + 2 Bn T)`` over
the discriminator slope, so that the discrete loop has the noise bandwidth
``Bn``. For the non-coherent discriminator the slope is scaled by
``(C/N0) T / (1 + (C/N0) T)``, because its prompt mean holds the noise
power. A case passes within 15% of its formula.

.. list-table::
   :header-rows: 1

   * - C/N0 (dB-Hz)
     - D (chip)
     - Discriminator
     - Theory (chip)
     - Measured (chip)
   * - 30
     - 0.2
     - coherent
     - 0.02236
     - 0.02275
   * - 30
     - 1
     - coherent
     - 0.05000
     - 0.05149
   * - 36
     - 0.2
     - coherent
     - 0.01121
     - 0.01123
   * - 36
     - 1
     - coherent
     - 0.02506
     - 0.02532
   * - 30
     - 0.2
     - non-coherent
     - 0.02357
     - 0.02387
   * - 30
     - 1
     - non-coherent
     - 0.05477
     - 0.05738
   * - 36
     - 0.2
     - non-coherent
     - 0.01136
     - 0.01147
   * - 36
     - 1
     - non-coherent
     - 0.02568
     - 0.02622

Each case runs 3,000 dumps on each of the 64 channels and takes about 30
seconds. A ninth run of the same harness draws every register field, sums
up to full scale, first dumps, refusals and lock losses at random, and
compares each arm, record and ``LOOP_STATUS`` with the model.

The ``reset_search`` case of the harness searches after a core reset. Two
channels first get a history and one of them is searched, then the engine is
reset and a search of that channel is written in the first cycles of the
64-cycle sweep. Searches of the other channel and of a channel that never had
a dump follow. Another reset takes dumps of the searched channel and of a
third one while a search waits in the sweep, and seven more place the start
write on each cycle from 61 to 67 after the reset. Each result is compared with
the model, rebuilt at every reset, and with the rule for an empty history, and
every arm and record with the model. Each search must be done within ``SL +
128`` cycles of its start write or of the end of the sweep, except the one
behind the dumps, which is polled only after them. Without the sweep the case
fails with 22 mismatches.

Vector tracking
~~~~~~~~~~~~~~~

The model forms each set when its commit is accepted, from the geometry
table, the common state and each channel's ``A`` at that moment, with
128-bit products and sums before every shift, clamp and wrap. It cannot see
when a sweep ends or when a retired set is freed, so its commit judge returns
every outcome those times allow. The caller narrows them by telling the model
what it has seen: that ``VEC_STATUS.busy`` read 0, which sets retired, and the
``held`` count it read. A set cleared by a stream break stays in the model
until it is freed, because a dump of a later start never holds its
generation. A dump that waits for a sweep that a break aborts is therefore
processed after the model is told of the break.

``make run-model`` checks rows worked out by hand: sums of four products that
wrap past 64 bits, ``dA`` and both slopes at their clamps, floors of negative
values where truncation would differ, ``x * mA`` past 64 bits, a wide row
that halves only the slope sum, ``t`` at the age limit and one sample past it
on both streams, the refusal order where two rules fail, and ``S`` at
``TIME_NOW + LOOP_DELAY`` and half the index ahead. We also compared 20,000
random rows, half of their words within three of a 32-bit limit, with the
same formulas in Python integers, and found no difference (this check is not
part of the tree).

The loop harness has two vector cases. They drive the channel modes,
generations, streams, ``TIME_NOW`` and the progress minimum at the engine's
ports, with ``i_chan_busy`` held at 0.

* ``vector_random`` runs 160 rounds of 32 to 64 dumps, each round covering
  40,000 main samples, with the main index wrapping halfway. Between rounds
  it restarts channels in random modes and streams, rewrites rows and the
  common state, and commits. It also makes the refusals at their edges
  (``S`` at ``TIME_NOW + LOOP_DELAY``, at the newest held ``S`` and half the
  index ahead, an invalid time base, a busy sweep and four held sets). Dumps
  are placed so that ``t`` is 0, the age limit or one past it. Channels are
  restarted between a commit and its ``S``, and a few change mode within a
  generation, which exercises the add-back. Four channels get rows on the
  rounding half-point of the code rate, where each floor of the sweep moves
  the rate by one unit. The common state is written during a sweep, and a
  geometry write during a sweep must be answered after it. A core reset is
  made once with a sweep running, and a stream break twice while dumps wait
  for a sweep.
* ``vector_wide_slope`` (row 24 of the design review) runs 30 rounds with
  half the channels on the wide stream and slopes large enough that the
  halving moves the rates. It requires that at least a quarter of the wide
  updates with a set would differ without the halving, and on its seed about
  half do.

Every arm, record, commit outcome and ``VEC_STATUS`` read, and the counts of
both interrupt pulses, are compared with the model. The outcomes that the specification leaves to
timing are handled as follows:

* Before every commit whose outcome is to be exact, the harness polls
  ``VEC_STATUS`` until ``busy`` is 0 and ``held`` equals the model's count
  with its retired sets freed.
* The commit right behind an accepted one may be refused as ``busy`` or
  judged by the next rule. A ``busy`` outcome must be followed by a read of
  ``busy`` as 1.
* Full is reached by holding the progress minimum, so no set can retire.
* The progress minimum is never placed within four wide samples of ``2S``,
  so the retirement does not depend on how the progress compare treats its
  boundary.
* The stream break is made only if ``VEC_STATUS``, read after the waiting
  dumps went in, still shows the sweep. Then every one of them waits, none
  of their updates has reached the judge, and all are dropped. A window of
  a few cycles between that read and the break is left, because the
  specification bounds the sweep only from above.
* A commit right after the break, with the record port held, may be refused
  as ``stream`` or accepted, since the time to free the cleared sets is not
  specified. A commit with the time base invalid must be refused as
  ``stream``.
* ``A``, ``i_gen`` and the modes never change while a sweep may run or a
  commit is judged.

With the loop engine of tree ``093fbbd``, both cases pass, and
``vector_random`` passes on 13 seeds. Each of twelve deliberate errors in a
copy of the model (the stale test at ``t >= L``, no halving, ``full`` before
``busy``, no rebase, no add-back, ``S`` equal to ``TIME_NOW + LOOP_DELAY``
accepted, no generation check, each of the three floors truncated, an
aborted sweep left usable, and the main age limit on the wide stream) makes
``vector_random`` fail against that engine. In three runs each on a machine
loaded with other work, ``vector_random`` took 3.3 to 6.9 s of CPU time and
``vector_wide_slope`` 1.4 to 1.6 s (``build/loop/vector_random.result`` and
``build/loop/vector_wide_slope.result``).

The top-level harness writes ``CH_CFG.vec`` with the rest of a channel's
configuration, and the vector registers and the geometry table through the
loop engine's write path, so the model sees each write. It judges a commit
with ``TIME_NOW`` read on either side of the commit write and
``STATUS.time_valid`` read before it, and reads ``VEC_STATUS`` before and
after. When ``held`` reads fewer sets than the model holds, the harness lets
the model process every sample the pins have taken, marks the oldest sets
retired and frees them down to the count. A ``busy`` of 0 ends the model's
sweep. A core reset rebuilds the model with ``LOOP_K`` and the geometry table
carried over. The vector channels run a 256-chip memory code at 10.23 Mcps on
the L1 carrier, which dumps every 25 us, so a millisecond holds about 40
updates per channel. The gains and common-state terms are drawn so that
``dC`` and ``dQ`` reach a few hundred rate units. With terms a thousand times
smaller, a harness whose model took every rate term with its lowest bit
flipped still passed ``vector_mode_entry``, because the rounding of the rates
hid the error. With the present terms, a model whose rate terms were off by
2^12 made ``vector_commit_rules`` fail with 92 mismatched words.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What it checks
     - CPU time
   * - ``vector_commit_rules``
     - ``late`` at a held ``S`` and with ``S`` walked up one sample at a
       time from ``TIME_NOW + LOOP_DELAY`` as read until a commit is
       accepted, ``busy`` during a sweep, ``full`` with four sets held, ``stream`` with the time
       base invalid, each with ``VEC_STATUS.result`` and
       ``IRQ_STATUS.vec_refused``. The common state and a geometry row are
       written during a sweep, and the geometry write must be answered after
       it. ``held`` falls to 1 once every ``S`` has passed.
     - 61 s
   * - ``vector_commit_wrap``
     - The same with the index starting at 2^48 - 40,000, so the four held
       sets lie on both sides of the wrap
     - 57 s
   * - ``vector_mode_entry``
     - Code-and-carrier channels started before a commit, between a commit
       and its ``S`` and after ``S``. The first update with a set moves the
       carrier rate by less than 100 Hz, and a start after a commit uses no
       row of it.
     - 40 s
   * - ``vector_restart``
     - A vector channel restarted on another satellite between a commit and
       its ``S``, once with the older set held and once after it was freed.
       Its updates carry the mode and use no set until one of its new
       generation applies.
     - 62 s
   * - ``vector_stop_queued``
     - Sixteen channels stopped just after a common epoch whose updates need
       the set that retires with the stops, with a commit at once behind
       them, and a stream break just after an epoch while a sweep runs
     - 55 s
   * - ``vector_wide``
     - Two wide vector channels in both modes beside a main one, three
       commits with ``S' = 2S``, and stale updates with the age limit doubled
     - 67 s
   * - ``vector_reset``
     - A sample reset alone (sets freed, tables and ``CH_CFG.vec`` kept) and
       a core reset during a sweep (``VEC_STATUS``, the common state,
       ``VEC_AGE`` and ``CH_CFG`` at reset, the geometry kept, the next commit
       in slot 0)
     - 56 s
   * - ``vector_loaded``
     - The load of ``throughput_loaded_short`` (1 ms at 65.4704 Msps with
       back-to-back searches, epochs every millisecond and the interference
       unit) with all 64 channels loop-owned in code-and-carrier mode. Commits
       with new geometry rows and common state take the place of the host's
       rate updates, which loop-owned channels do not take. At least three
       commits must be accepted and one loop record must use a set, the
       correlator occupancy must stay at or below 70% and no channel or ring
       may overrun.
     - 136 s
   * - ``vector_handoff_entry``
     - Acquisition handoffs of GPS C/A with 1 ms updates into two loop-owned
       code-and-carrier channels, one before the commit whose set its updates
       take and one after that set's ``S``, which a second commit latches.
       The first update with a set moves the carrier rate by less than
       100 Hz, and the later handoff uses no set before the second ``S``.
     - 230 s
   * - ``vector_absent``
     - In the minimal build, ``BUILD`` bit 6 reads 0, and the vector
       registers, the geometry table and ``CH_CFG.vec`` read 0 after writes
     - 0.05 s

Each time is the user and system CPU time of one run on the harness without
coverage counters (build/tb/default-plain/tb_top, build/tb/minimal-plain for
``vector_absent``) on a machine loaded with other work. Under ``make test``
the default-build runs use the harness with counters, which is about 2.7
times slower, and those runs were not timed. Every loop record, bits 28:23 of
word 3 included, is compared with the model. The tests cannot see the
engine's queue or the cycle in which a sweep ends, so whether a stop or a
break met a queued dump is not checked, and at the ``late`` edge every
outcome that the reads of ``TIME_NOW`` allow is taken, so the walk shows
that the edge is crossed but not on which sample.

The signal side of vector tracking rests on one receiver state. dv/gen/sky.h
holds a receiver with a position, a velocity, a horizontal acceleration that
turns with it, and a clock bias, drift and drift rate, and satellites on
circular orbits through a given azimuth and elevation. The pseudorange of a
satellite is the geometric range plus the clock bias, with both ends taken at
the receive time and no light time. The Doppler is minus its rate over the
wavelength and the code phase is ``f_chip t - rho / lambda_chip``, so the code
rate follows the carrier. A satellite can be blocked for a stated interval, in
which it has no signal. The generator takes the phases, Doppler and rate of a
satellite from the sky when ``Satellite::sky`` is set. A turn may be entered
over a ramp, and the position is then integrated by Gauss-Legendre
quadrature, which matches the closed form of a turn to 1e-9 m.

``make run-geometry`` (in ``make test``) checks the sky against central
differences over 1 ms: positions against velocities, velocities against
accelerations, the pseudorange against its rate and acceleration, and the
generator's carrier and code phases against its Doppler, on L1 and on the
wide stream. The Doppler must equal minus the differenced range rate over the
wavelength within 1 mHz, and the code rate ``f_chip (1 + f_D / f)`` within
1e-5 chip/s. A millisecond of noise-free samples correlated at the truth must
give the amplitude within 0.5 LSB and the phase within 0.002 cycle, and nothing
inside a blockage. It takes 0.2 s of CPU time.

In the loop harness a channel on a satellite of the sky uses the NCO
arithmetic of the jitter cases. The errors are formed against the
pseudorange in pieces of 1 ms, and the sums are drawn from the same
statistics, with the signal scaled by the share of the integration that is
not blocked.

The navigation filter of the host (dv/loop/loop_nav) reads each dump's sums
and its loop record. A channel is used while its C/N0, estimated from the
prompt power of its last four dumps over the noise power of its last 16, is
at least 23 dB-Hz. Each dump then gives two measurements:

* the replica's pseudorange error, from ``eC`` through the inverse of the
  coherent discriminator ``eC = -2 d / (1 - |d|) 2^12``;
* the Doppler, from the mean NCO rate of two dumps plus ``eF`` over the
  integration, with ``eF`` folded to a quarter cycle so that a data-bit edge
  between the dumps drops out.

Every 20 ms the filter solves by weighted least squares with rows
``(-e, 1)`` for the line of sight ``e``, leaving out residuals beyond 5 sigma.
The velocity and clock drift then step as a second-order loop with a natural
frequency of 3 Hz, which gave the smallest prediction error in
``vector_track`` (0.34 Hz RMS, against 0.52 Hz at 2 Hz and 0.36 Hz at 4 Hz).
A slower filter lags the entry into the turn. A share of 0.15 of the replicas' common code error
is taken out per set through ``VEC_CODE``, and a share of 0.05 of each
channel's own residual through its ``BP``. The rows and the common state are
formed for ``S``, 3 ms after the newest dump, with the velocity in 2^-16 m/s,
the acceleration in 2^-48 m/s per main sample and the gains
``round(e f / (c fs) 2^48)`` for ``e = (e_x, e_y, e_z, -1)``. The base rates
and slopes carry the satellite's own motion and the turn of the line of
sight.

The three cases track GPS C/A signals with 10 ms integrations, 20 ms data
bits, a tap spacing of 0.25 chip, the coherent discriminator and a
``LOOP_DELAY`` of 1,024. Eight satellites are placed between 15 and 75
degrees of elevation. For 0.5 s the receiver drives straight at 60 m/s while
every channel tracks with its scalar loops. Then the first set is committed
and the receiver enters a level turn whose acceleration rises to 2 g over
0.3 s and stays there for the remaining 1.7 s. The clock drift is 45 m/s
and rises by 0.4 m/s^2. The scalar loops must pull in on the straight,
because a first dump loads no frequency rate and a 10 Hz PLL slipped cycles
on a 100 Hz/s Doppler ramp.

* Vector channels run in code-and-carrier mode with a second-order 10 Hz PLL,
  because the prediction carries the dynamics. With the third-order loop of
  the scalar channels, phase lock came back 7 to 33 dumps after the blockage
  over eleven seeds (once not at all), because its frequency-rate integrator
  also walks on the noise, and with the filter at 2 Hz or slower the vector
  channels of ``vector_track`` lost phase lock for 12 to 106 dumps.
* Scalar channels have a third-order 10 Hz PLL and a first-order 2 Hz DLL
  aided by the carrier.
* The FLL is on for its discriminator alone, with ``F0`` and ``F1`` at 0.
  Phase lock needs 8 passes within 1/16 cycle, and code lock 20 dB-Hz.

The loop closes through the design's loop engine, driven at its ports as in
the jitter cases. The vector channels are in mode 2 with generation 1, the
progress minimum is twice the oldest epoch sample of the last round of dumps,
and ``TIME_NOW`` is 0.5 ms past the newest dump at each commit. Every arm and
loop record is compared word for word with the model, and the channel's NCOs
take the rates that the design armed. After each commit and each round the
host polls ``VEC_STATUS`` until the sweep has ended and ``held`` equals the
model's count with its retired sets freed, so the model takes each set at the
same point of the dump stream as the design.

Every commit must be accepted, every vector dump after the first commit must
use a set, no arm or record may differ from the model, and the model's
prediction from each new set, 100,000 samples into it, must equal the host's
own sweep and prediction bit for bit. The limits are those of the
requirements. All figures below are from ``make test``
(``build/loop/<case>.result``) with the default seed. Each case runs about
175,000 engine cycles, and in four runs on a machine loaded with other work
each took 2.5 to 5.8 s of CPU time. With ``--model`` the model's engine closes
the loop instead and gives the same figures.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Limit
     - Measured
   * - ``vector_track``
     - code error of every channel, 40 to 45 dB-Hz
     - 0.05 chip
     - 0.0161 chip
   * - ``vector_track``
     - dumps without phase lock
     - 0
     - 0
   * - ``vector_blockage``
     - code error of the blocked channel through 300 ms
     - 0.1 chip
     - 0.0087 chip (scalar 0.0916 chip)
   * - ``vector_blockage``
     - dumps until phase lock after the blockage
     - 20
     - 14 (scalar 36)
   * - ``vector_weak``
     - code error RMS of the 27 dB-Hz channel
     - none
     - 0.0127 chip (scalar 0.0302 chip)

The navigation filter's velocity error was 0.16 to 0.24 m/s RMS, and the
predicted carrier rate was within 1.8 Hz of the Doppler at every update
sample. Runs on the design with ``--seed`` 1 to 10 gave no arm or record
unlike the model, code errors of at most 0.019 chip with no dump out of phase
lock in ``vector_track``, and 0.013 to 0.036 chip RMS in vector mode against
0.022 to 0.039 chip in scalar mode in ``vector_weak``. In ``vector_blockage``
phase lock came back after 9 to 21 dumps, so three of those ten seeds (8, 9
and 10) missed the limit by one dump. The margin is thin. The blocked
channel's PLL integrates noise for 30 dumps and its frequency walks by a few
hertz.

With a third-order PLL, code-and-carrier mode counts the Doppler rate twice
at the entry. The rebase moves ``F`` to the residual but leaves ``G3`` at the
scalar loop's frequency rate, and the prediction's slope carries the same
rate. The cases enter vector tracking on the straight, where the Doppler rate
is 2 to 3 Hz/s, and there a third-order loop showed no transient. We also
entered at 2 g with the third-order loop (turn from 0.25 s, first set at
1.0 s, default seed, not part of the tree). The phase error then peaked at
0.04 to 0.49 cycle within 0.4 s of the entry, in step with each satellite's
Doppler rate of 12 to 94 Hz/s, and the vector channels were out of phase lock
for 368 dumps over the run. With ``G3`` cleared at the entry (by marking that
dump ``first``) the peaks stayed at 0.02 to 0.08 cycle, as before the entry.
Clearing ``G3`` in the rebase would be a change to the specification, and
until then vector channels are given a second-order PLL.

Throughput and acquisition load
-------------------------------

Correlator occupancy is read from the scheduler statistics before the closing
stops: ``STAT_BUSY`` over ``STAT_CYCLES``, the share of core cycles in which a
block issued. A ring word of 16 samples arrives every 97.75 core cycles at 400
MHz and 65.4704 Msps, and 64 channels on one stream need one block each per
word, so the floor is 64 / 97.75 = 65.47%.

``throughput`` starts 64 GPS C/A channels on stream 0 with integrations of 1
or 2 ms and issues four rate updates at random samples every 2,000 to 8,000
cycles. ``throughput_loaded`` runs the same load with every other unit at
work on the same stream:

* back-to-back searches of 64 Doppler bins and four phases over 1,024 bins
  with 1 ms coherent integration, each from 3,900 words behind the writer,
  for a 52 dB-Hz satellite;
* measurement epochs every millisecond;
* in the default build, channels 48 to 63 owned by the loop engine (third-order
  15 Hz PLL, 1 Hz DLL) and the interference unit with its blanker and both
  notches enabled (pole shift 10).

Host updates go to the host-owned channels only. Every dump, loop record, epoch
record and search record is compared with the model word by word, and every
search must find the satellite within three quarter-chips and one Doppler bin.
A test fails on an occupancy above 70%, a channel overrun or a failed ring
read. ``make test`` runs both tests for 1 ms (``throughput_short`` and
``throughput_loaded_short``). ``make throughput-full`` runs
``throughput_loaded`` for 20 ms in each build, 6 to 14 minutes a build
depending on the machine's load, and keeps the logs in
build/top/<build>.throughput_full.log. The table gives its figures.

.. list-table::
   :header-rows: 1

   * - Run
     - Occupancy
     - Runs
     - Host updates
     - Records checked
     - Searches
   * - ``throughput``, default, 1 ms
     - 65.47% (249,363 of 380,902 cycles)
     - 31,170
     - 262
     - 47 dumps
     - none
   * - ``throughput_loaded``, default, 20 ms
     - 65.47% (5,238,125 of 8,000,719 cycles)
     - 654,766
     - 5,552
     - 996 dumps, 22 epochs, 238 loop records
     - 28, all detected, 292,474 to 292,755 cycles
   * - ``throughput_loaded``, minimal, 20 ms
     - 65.47% (5,239,609 of 8,002,911 cycles)
     - 654,952
     - 5,671
     - 996 dumps, 22 epochs
     - 28, all detected, 292,436 to 292,744 cycles

The acquisition target is measured with the same 64 channels tracking on the
searched stream (``acq_target_loaded``), once cold and once with the spectrum
in the cache. The harness counts core cycles from the AXI4-Lite write of
``ACQ_CTRL.start`` to the burst that brings the last word of the result record
into memory, as the memory model sees it, and the test fails above 310,000.
The idle figures come from ``acq_target``, which stops at ``ACQ_STATUS.busy``.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - ``ACQ_CYCLES`` cold, warm
     - To the record in memory, cold, warm
   * - ``acq_target`` (idle)
     - default
     - 292,162, 292,159
     - not measured
   * - ``acq_target`` (idle)
     - minimal
     - 292,160, 292,159
     - not measured
   * - ``acq_target_loaded`` (65.47%)
     - default
     - 292,554, 292,578
     - 292,561, 292,585
   * - ``acq_target_loaded`` (65.46%)
     - minimal
     - 292,546, 292,556
     - 292,552, 292,560

Tracking adds about 400 cycles to a search, and the record reaches memory 6 to
7 cycles after ``ACQ_CYCLES`` stops, so the target holds with a margin of
17,400 cycles.

Acquisition-reader overrun
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ring of each stream is kept in 16 banks, word ``w`` in bank ``w mod 16``.
In every cycle the correlator's read wins its bank, the writer takes its bank
when the correlator leaves it free, and the acquisition reader takes the bank
of its next word when neither uses it, at most one word every four cycles.
Correlator load therefore cannot starve the reader, and the writer can
overtake a capture only through the reader's own rate.

``acq_reader_overrun`` runs the core clock at 81,000 ps (``--core-ps 81000``),
so a ring word of 16 samples (244.4 ns at 65.4704 Msps) is written every 3.017
core cycles. While the reader takes one word in four cycles the writer stores
4 / 3.017 = 1.326 words, so a capture loses 0.326 words of its lead for every
word read. The test starts the capture near the oldest word the start rule
allows. Read around the start, the writer leaves it 72 to 77 words inside the
ring, so a reader at its full rate is overtaken after at most 77 / 0.326 = 236
words, or 945 cycles. A reader that starts later or reads more slowly fails
earlier. The stored part of the capture is about 4,020 words, so the search
must end with an overrun. The exact cycle depends on the bank arbitration and
on the reader's start, which the specification leaves open, so the model does
not predict it. The test checks what the specification fixes:

* the result record, compared word by word with the model's record for an
  overrun end (error code 2, every search field zero);
* ``ACQ_STATUS`` with ``error`` 2 and ``done``, and ``IRQ_STATUS.acq_error``
  without ``acq_done``;
* ``RING_OVERRUNS`` of at least 1 (the driver allows 1 to 8);
* ``ACQ_CYCLES`` no lower than the 214 cycles the writer needs to reach the
  capture, and lower than four cycles per stored word.

Channels 0 and 1 track satellites on the same stream throughout, with
measurement epochs every millisecond. Each needs one block per word, 2 / 3.017
= 66.3% of the cycles. A second search then starts 300 words behind the writer,
about 3,800 words inside the ring. That lead lasts for the whole capture
unless the reader falls below one word in 5.8 cycles, so the search must end
with its result and find the satellite. The channels track
for 4 ms more with random rate updates, and every dump and epoch record is
compared with the model. A channel overrun or a further failed read fails the
test.

``acq_reader_load`` keeps the correlator fully loaded instead. It runs the core
clock at 66 cycles per word (``--core-ps 3700``) and starts 64 channels in the
past, spread from 3,600 to 72 words behind the writer, so that a block issues
in every cycle while they catch up. A search of 64 Doppler bins and four
phases from 3 words inside the oldest allowed word must end with its result
and find the satellite.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - End
     - ``ACQ_CYCLES``
     - Occupancy
     - Records checked
     - Wall time
   * - ``acq_reader_overrun``
     - default
     - overrun, ``RING_OVERRUNS`` 1
     - 533
     - 66.29%
     - 22 dumps, 12 epochs
     - 9 s
   * - ``acq_reader_overrun``
     - minimal
     - overrun, ``RING_OVERRUNS`` 1
     - 530
     - 66.29%
     - 22 dumps, 12 epochs
     - 10 s
   * - ``acq_reader_load``
     - default
     - detected, no failed read
     - 292,164
     - 100.00%
     - 109 dumps
     - 30 s
   * - ``acq_reader_load``
     - minimal
     - detected, no failed read
     - 292,172
     - 100.00%
     - 109 dumps
     - 31 s

The overrun came after 530 to 533 cycles, well inside the 945-cycle bound.
In the default build ``acq_reader_overrun`` also passes at core periods of
70,000, 76,000, 86,000 and 90,000 ps (3.49 to 2.72 cycles per word, the
overrun after 824 to 421 cycles) and at 81,000 ps on seeds 1 to 3 (543 to 563
cycles). Wall times come from runs beside other jobs on a shared machine, and
``acq_reader_load`` took up to 72 seconds under heavier load.

Interference unit
-----------------

The model applies the blanker and both notches of doc/interface.rst to the
DC-free samples of each stream, and the top-level harness compares the
histograms, snapshots and every dump with it. Three tests aim at the unit's
limits and at its place in the sample path, each on an input the test writes
sample by sample:

* ``itf_notch_clamp`` builds the state of notch 0 under a constant input at
  pole shift 10 and then applies pole shift 2, which drives ``y`` into its
  17-bit clamp for about ten samples, at each sign. With a gain of 64 the
  clamped values requantize to magnitude 4 and anything wider to 8, so the
  histogram of that window must show magnitude 4 and no 7.
* ``itf_blank_index`` places pulses on the last and first samples of
  snapshot windows, with and without a hold, at and one LSB over the
  threshold, and at threshold 0. Every snapshot's ``ITF_BLANKED`` must equal
  the count that the blanker rules give for those pulses, so a blanked sample
  off by one index moves a count from one window to the next.
* ``itf_latency`` runs the same sky twice from sample 0, once with the
  blanker enabled at a threshold no sample reaches and once with every
  function disabled, and compares all dump, epoch and time-mark records of
  the two runs bit for bit. A time mark's fraction is excluded, because the
  core clock meets the sample clock at another phase in each run, and is
  checked against the two-core-cycle bound instead. The test prints a digest
  of the records, which must be equal in the default and minimal builds.

The state clamp ``sat_28`` cannot be reached from the pins, so no test drives
it. The notch input is clamped to 17 bits, so ``|v| <= 2^16 sqrt(2)``, and
the largest ``|z|`` of the factor tables is 1.0001, so the state stays below
``|v| / (1 - (1 - 2^-10) |z|)``, about 1.05 x 10^8, under the clamp at
2^27 for every pole shift and every input.

The blank count saturates after 2^32 blanked samples, which no top-level
test reaches. ``make itf-blank-saturation`` runs ``chb_itf`` alone under
Verilator, clocked from C++, with every sample blanked from sample 0, and
checks the count of every window up to two windows past saturation. It takes
about 36 minutes (2 million cycles a second) and runs outside CI.

Wide stream
-----------

The model counts wide samples from the front-end start, two per sample
clock, so wide sample ``m`` of a run has the wide index ``2N + m`` for a
first index ``N``. Every value of a wide channel or a wide search (command
samples, dumps, loop records, ``C0`` and ``S_h``) is kept in these counts,
and the records add ``2N`` where the main streams add ``N``. Epochs stay in
main samples, and a wide channel latches epoch ``E`` at wide sample ``2E``.
The wide front end and interference unit are the main ones stepped once per
wide sample, with their histogram and snapshot windows aligned to the main
index, so a wide window ends with wide sample ``2n + 1`` of the main window's
last sample ``n``.

The self-tests check the new arithmetic against separate computations:

* the wide path's ring bytes and histograms equal those of a main complex
  front end fed the same samples one per clock, with the gain and DC shift
  applied at ``2A``;
* the wide blanker and notches equal a per-sample evaluation of the rules
  with whole histories of ``g``, the step shift and ``F`` per pair, over
  40,000 samples with two tones, pulses, a change of step shift and a notch
  disabled for a while;
* the two-bit stream fields of ``CMD_CODE``, ``ACQ_CODE``, the dump record,
  the epoch entry and the acquisition result record (word 1, with every
  error code and on a search ended before its verdict), the ``stream`` refusal with and without ``HAS_WIDE``,
  the wide ``start_old`` and ``start_epoch`` limits and the wide ``old``
  limit of a search;
* a wide channel on a tone latches at ``2E``, a loop-owned wide channel arms
  its updates ``LOOP_DELAY`` wide samples after each dump, and an L5 search
  of the wide ring at 130.9408 Msps finds I5 at 56 dB-Hz and hands off on
  stream 2.

The pair update of a wide notch runs every pair, and a disabled sample adds
``g = 0`` to its pair's sum, as the specification states for both notches.

The harness drives ``i_wide_i`` and ``i_wide_q`` only when the top has them
(dv/tb/tb.mk looks for the port), and passes ``HAS_WIDE`` of the build to
both the design and the model. A test adds the wide sky through the bench
(``add_l5``, ``add_wide``) and starts wide channels with ``stream`` 2, in
wide samples. The bench's header lists the calls.

The top-level tests of the wide stream are in dv/tb/tests_wide.cpp, with
``wide_itf_wrap`` in dv/tb/tests_wide_wrap.cpp. They run in the default build
at a 65.4704 MHz sample clock (130.9408 Msps on the wide stream). Each
compares every record with the model word by word.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``wide_track``
     - I5 with NH10 and data, Q5 with NH20 and a 10,230-chip memory code on
       wide channels beside a C/A channel on each antenna. Rate updates step
       through all 16 lanes of a wide block, and stops and restarts fall on
       odd wide samples.
   * - ``wide_epoch``, ``wide_epoch_real_if``
     - Epochs latching channels of all three streams, with the main streams
       in complex and in real-IF mode. At one epoch ``E`` a wide code epoch
       falls at ``2E``, with updates at ``2E`` and ``2E + 1``, a start at
       ``2E`` (valid entry), a start at ``2E + 1`` (invalid) and a stop at
       ``2E + 1`` (valid). The model's entries are also checked against
       phases computed from the commands alone.
   * - ``wide_index_wrap``
     - Run twice, from ``2^48 - 30000`` (both indices wrap together) and
       from ``2^47 - 30000`` (the wide index wraps alone). Commands around
       the wrap (lane 15, order, discard, late), ``start_epoch`` against
       ``2E = 0``, an epoch at the wrap, and a search whose capture straddles
       the wrap with its handoff after it.
   * - ``wide_short_cycle``
     - Starts on both sides of chip 8,190, past it and at chip 10,229, at a
       quarter chip per sample over several periods, and a start in the past.
   * - ``wide_acq``
     - Q5 at 45 dB-Hz found at 4,096 bins, four phases and four coherent
       periods on one Doppler bin, handed off and tracked. A one-phase
       handoff request refused as ``grid``, and a signal on a bin edge whose
       second peak lies more than one bin away.
   * - ``wide_starts_ahead``
     - Sixteen wide starts armed 1 ms ahead, one on each lane, all start at
       their sample. The usage limit at its edge: ``53 k`` words for
       10,230-chip codes and ``84 k`` for 16,383 chips, with the start chip
       near the end of the code.
   * - ``wide_loop``
     - A loop-owned Q5 channel in closed loop. Loop records match the model
       and the carrier phase error stays under 0.08 cycle.
   * - ``wide_itf``
     - Pulse pairs 12 us apart and a notched CW tone on the wide stream.
       The status at 0x240 to 0x24C and the histograms of all three streams
       match the model, and the dumps are bit-exact.
   * - ``wide_smp_reset``, ``wide_rate_refused``
     - A sample-domain reset stops every channel of the three streams with
       the break flag and restarts the wide write count. Code rates of
       2^30 + 1 and the largest word refused as ``range`` on a start and an
       update, and 2^30 accepted.
   * - ``wide_mixed_load``, ``wide_overload``
     - 32 channels on stream 0 and 16 wide channels with random updates, at
       most 70% and no overrun. 56 wide channels started just inside the
       ``start_old`` limit beside 8 main channels: every channel that stops
       shows ``CH_STATUS.overrun`` and the interrupt, and every record before
       the closing break is bit-exact.
   * - ``wide_itf_wrap``
     - Run from ``2^48 - 16000``. Both wide notches and the wide blanker
       across the wrap, with a second apply that takes effect on the wrap
       or a word either side of it, and pulses whose hold crosses the wrap
       and the next window end. Every window's ``ITF_SEQ`` (0 for the window
       that ends on the wrap) and the status of all three streams match the
       model, and the wide ``ITF_BLANKED`` equals the blanker rule counted
       on the wide pins. The histograms and ``RING2_WR_WORD`` follow the
       wrap, and the dumps and epoch records are bit-exact.
   * - ``wide_absent``
     - In both builds. The minimal build refuses streams 1, 2 and 3 as
       ``stream`` for a start and a search and reads the wide registers as
       0. The default build refuses stream 3 and reports ``HAS_WIDE``.

Each test runs one seed. ``wide_acq`` needs four coherent periods for a
detection at 45 dB-Hz, and with one Doppler bin it simulates 5.2 ms in about
four minutes with coverage counters.

We also ran ``wide_itf_wrap``, ``wide_index_wrap`` from both starts and
``wide_itf`` on seeds 1 to 4 (``--seed``) and on their own seeds, on the
harness with counters. ``wide_index_wrap`` first failed on seed 2 from both
starts, because its main C/A channel gave no dump. That satellite's code
phase was drawn from the seed, and on seed 2 its first code epoch fell at
main sample 64,239, after the run ends at 55,489. The test now places that
code epoch shortly after the channel's start, as the other wide tests do,
and ``wide_index_wrap`` passes from both starts on seeds 1 to 4 and its own.

Index wrap
----------

The sample index wraps to 0 after ``2^48 - 1``, which a run from index 0 meets
only after 49.8 days. The simulation hook in dv/sim starts every run at the
index given by ``+chb_index_start=N`` (decimal, a multiple of 16), and the
harness reads the same plusarg. The harness and the model count samples from
the front-end start, as before, and convert at the design's edge: a sample
``n`` is written to ``CMD_IDX``, ``EPOCH_FIRST``, ``PPS_NEXT`` and
``ACQ_CAP_IDX`` as ``N + n`` modulo 2^48, and every index read back from a
register or a record is taken as the sample within 2^47 of the samples taken.
Ring words follow modulo 2^44. The model writes the records it expects with
the index, so dump, epoch, loop and acquisition records are still compared
word by word. Its judge compares command samples over the half-range window
of the interface note, which differs from a plain compare only for samples
2^47 apart, and the model's self-test checks that case, the ring window
across 2^44 and the histogram windows on the index. With ``N = 0`` nothing
changes, and every other test runs so.

Four tests set ``N`` through ``TOP_ARGS``, so that the index wraps within
the first millisecond:

* ``index_wrap_track`` (both builds, wrap at sample 30,000) starts two GPS C/A
  channels before the wrap, with measurement epochs 16,000 samples apart of
  which epoch 1 falls on index 0. Rate updates land 8,000 samples before the
  wrap, on index ``2^48 - 1`` (lane 15), on indices 0 and 1, on lane 15 after
  the wrap and after it. An update for index ``2^48 - 5`` behind one queued
  for index 0 is refused as ``order``, a stop for index 3,000 and a start for
  index 2,000 are armed before the wrap, and a stop for index ``2^48 - 10``
  must discard the update queued for index 5. Updates for ``2^48 - 1`` and 1
  are refused as ``late`` once the channel has run past them. With the epoch
  on index 0 complete, starts on index 0 and ``2^48 - 1`` are refused as
  ``start_epoch`` and one on index 1 runs from the ring. A PPS programmed for
  an index after the wrap while the live index is below it must rise at its
  time and the two periods after, and a ``PPS_NEXT`` before the wrap, set
  after it, must give its first edge at the first future period. Front-end
  settings are applied a few samples before the wrap, so that their sample
  ``16 * ceil((R + 64) / 16)`` lies just after it, and a time mark after the
  wrap must be stamped within two core cycles in the register and the record.
  The code epochs of the satellites are placed so that a dump closes just
  after the wrap on an integration that began before it. At the end the
  first histogram window must have closed on the wrap, and ``ITF_SEQ`` must
  name the last 4,096-sample window of the index.
* ``index_wrap_acq`` (both builds, wrap at sample 40,000) captures from just
  behind the writer through the wrap, with a handoff whose start falls after
  the wrap. A host channel is started meanwhile at a sample before the wrap
  and catches up through it from the ring. Once the ``start_old`` limit lies
  after the wrap, a channel start and a capture at index ``2^48 - 16`` are
  refused as ``start_old`` and ``old``, and a capture past the ``ahead``
  limit is refused. The handed-off channel runs to its first dump.
* ``index_wrap_loop`` (default build, wrap at sample 20,000) runs a
  loop-owned channel whose first dump closes 400 samples before the wrap,
  so the update of that dump is armed for a sample after it and the
  scheduler's hold at ``X + D - 1`` lies across the wrap. Every loop record is
  compared with the model, and none may be refused before the closing stop or
  dropped.
* ``index_wrap_loop_catch_up`` (default build, same sky) adds a second
  loop-owned channel, started 6,000 samples after the wrap at a sample 3,000
  before it, which catches up through the wrap under the engine's hold.
  ``loop_catch_up`` runs the same two channels from index 0, with no wrap,
  as the control.

Results on the merged design, with wall times from runs beside other jobs
on a shared machine (load average 20 to 30 on eight cores):

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Outcome
     - Simulated
     - Wall
   * - ``index_wrap_track``
     - default
     - pass
     - 0.96 ms
     - 83 s
   * - ``index_wrap_track``
     - minimal
     - pass
     - 0.96 ms
     - 68 s
   * - ``index_wrap_acq``
     - default
     - pass
     - 1.80 ms
     - 118 s
   * - ``index_wrap_acq``
     - minimal
     - pass
     - 1.80 ms
     - 101 s
   * - ``index_wrap_loop``
     - default
     - pass
     - 1.47 ms
     - 106 s
   * - ``index_wrap_loop_catch_up``
     - default
     - fails at 398 us
     - 
     - 50 s
   * - ``loop_catch_up``
     - default
     - pass
     - 1.47 ms
     - 183 s

``index_wrap_loop_catch_up`` stops on the scheduler's assertion
``run_within_written`` right after the start of the catching-up channel is
accepted. The same start passes without a wrap (``loop_catch_up``), from a
sample after the wrap, and on a host-owned channel (``index_wrap_acq``), so
the failure needs a loop-owned channel whose catch-up begins before the wrap.
It is a design fault and the test stays in the suite.

Gate-level simulation
---------------------

``make gate-test`` runs the netlist of the default build, written by
``make synth-build-default`` to build/synth/default/chb_top.v, in two
testbenches. The RAM macros run on their models in syn/models.

* The reset and register test of dv/gate runs in four states from unknown
  values on the kit's cell models without timing. Once both resets have
  ended, it checks at every core edge that every control output is known
  (``o_smp_run``, ``o_pps``, ``o_irq``, the AXI4-Lite handshakes and
  responses, and the AXI write handshakes). It then reads the identity and
  reset values of six registers and writes one back. A two-state run cannot
  show an unknown value, so this test carries the check that the design
  leaves reset with every control output known.
* The top-level harness of dv/tb is built once on the netlist in place of
  the RTL and runs each test of ``GATE_TOP_TEST`` (``watermark_irq`` and
  ``wide_rate_refused``), each with its own result line. Yosys writes the
  cell models from the Liberty functions of the slow corner, one assignment
  or register a cell. Every
  register and memory starts from a seeded random value, as in the RTL runs,
  and every record in memory is compared word by word with the model. The
  cover points of dv/cover and the synchronizer model of dv/sim bind to RTL
  modules, so the gate-level build leaves them out (``TB_NETLIST`` in
  dv/tb/tb.mk).

``watermark_irq`` brings the chip up, starts two channels on 64-chip codes,
one on each stream, and asks for a measurement epoch every 700 samples, so
each channel closes a dump every 256 samples. It then lets both rings fill
with reading paused until their watermark interrupts rise, and checks
``o_irq`` against ``IRQ_STATUS`` and ``IRQ_ENABLE`` over three passes. The
tests on GPS C/A codes need a millisecond of samples or more for each dump,
which is three to ten times as many cycles. ``wide_rate_refused`` is the
shortest test that runs wide channels. Its code rates of 2^30 + 1 and the
largest word are refused as ``range`` on a wide start and update, and 2^30
is accepted and tracks an L5 signal. ``wide_itf_wrap`` is
shorter but needs the index-start hook of dv/sim, which binds to RTL.

Verilator itself did not take the netlist. With the kit's cell models it
had not finished verilating after 28 minutes at 8.8 GB, and with the Liberty
models after 20 minutes at 9.2 GB, both on a shared machine. Flattening the
netlist in Yosys first ran out of memory at 14.6 GB. The simulator's
Verilator front end builds the same harness from the same options instead.

The figures below were measured on the netlist of commit cf50def, on six
cores while ``.ci/run`` held the other two, with ``make synth`` and then
``make gate-test``. The harness was built in an empty folder. The CPU time
of synthesis and of the reset test was not recorded on this run.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Result
   * - Synthesis of both builds
     - ``make synth``
     - 831,620 and 543,959 cells, about 2 minutes wall
   * - Harness build on the netlist
     - ``make gate-test``
     - 191 s CPU, 1.4 minutes wall, 8.7 GB peak
   * - ``watermark_irq`` on the netlist
     - ``make gate-test``
     - PASS, 102 dumps and 16 epoch records, 345.8 us simulated
       (138,325 core cycles), 286 s CPU, 42 MB peak
   * - ``wide_rate_refused`` on the netlist
     - ``make gate-test``
     - PASS, 3 dumps, 619.1 us simulated, 436 s CPU, 42 MB peak
   * - Reset and register test, from X
     - ``make gate-test``
     - PASS

Release 1.0's netlist also passed ``quiesce_resume`` (eight channels, 685
dumps, 20 epoch records and 469 drops as in RTL, 702.7 us simulated, 729 s
CPU), run by hand as ``build/gate/top/tb_top --test quiesce_resume`` after
``make gate-test``. It was not run on this tree's netlist.

Formal proofs
-------------

``make formal`` checks three wrappers of rtl/common, the ring writer, the
spectrum cache, the frame queues of the acquisition pipeline, the scheduler
(its channel state alone, its candidate tree alone and the whole unit), the
dump queue of the loop engine and the host, and the sample rings' writer and
readers with SymbiYosys, each
through a formal wrapper in dv/formal that counts what goes in and out,
follows one freely chosen word or record, or keeps a model of the unit's
state. ``make ci`` runs it, and a proof that ends undecided fails.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Properties
     - Result
   * - ``chb_async_fifo``
     - 4 entries of 6 bits in the front end's layout (a 2-bit word index, two
       main words and two wide words of one bit each), two free clocks
     - Entries leave in order and once each with every field intact, no read
       when empty, no write when full, each gray pointer changes by at most
       one bit per edge, a written entry is offered within 2 read-clock edges,
       and freed space is seen within 2 write-clock edges
     - Proved
   * - ``chb_fifo``
     - 3 and 4 words of 2 bits
     - Words leave in order and once each, and count, valid and ready are
       exact
     - Proved
   * - ``chb_sync_data``
     - 2 bits, 2 stages, two free clocks
     - Each accepted transfer is delivered exactly once with its data, within
       3 destination-clock edges
     - Proved
   * - ``chb_host_master``
     - 2 records and 8 bursts in flight, records of 1 to 4 words, one 4 KiB
       ring, checked once on the tracking ring and once on the measurement
       ring
     - Records are published in order and once each, only after every word
       is written and every burst answered, only if every answer or the
       lost-record marker's answer was OKAY, and at the offset after their own
       length. A ring freezes only after a failed marker, and the other ring
       publishes nothing.
     - Bounded, 20 cycles
   * - ``chb_fft_cache``
     - 8 slots, four codes (two Gold, two memory codes, one of them wrapping
       at the end of the code RAM), any code RAM write address
     - Every lookup answers hit or miss and the slot as a model of the
       interface note's tags, recency order and invalidation does, the valid
       slots equal the model's, and a slot being filled is never valid and
       never hit
     - Proved
   * - ``chb_acq_fold``
     - Rows of 4, 8 and 16 bins, one or two coherent periods, data rows back
       to back and code rows with gaps
     - Every bin is written once per period into its own bank and buffer, no
       other row writes a row's buffer until its read-out has begun and then
       only behind the read-out, the read-out starts 2 cycles after the last
       write, and every row leaves as one frame of its own length with its
       own tag, slot and kind, in the order the rows started. A data row of
       8 or 16 bins is never held back by the start guards.
     - Bounded, 44 cycles. Start guards proved
   * - ``chb_fft``
     - Frames of 2, 4 and 8 points, queues of 4 frames, both pipelines
       replaced by fixed delays of 4 and 2 cycles
     - Every point keeps the fixed latency, every code row ends in exactly one
       fill of its own slot and leaves no cell, a data frame reads the
       spectrum of its own slot at each point's position, and every data row
       leaves as exactly one frame of cells with its own tag and exponents, in
       order, also with the inverse queue full
     - Bounded, 40 cycles
   * - ``chb_det_power``
     - Frames of 2, 4 and 8 cells with any gaps
     - Every cell leaves 8 cycles after it entered or one cycle later, the
       same for all cells of a frame, a frame leaves whole and in order with
       its own tag and bin positions, no frame leaves that did not enter, and
       frames leave at even gaps
     - Bounded, 50 cycles
   * - ``chb_sched_ctx``
     - 2, 3 and 4 channels, commands at samples 0 to 7
     - A queued rate update keeps its entry and sample until it is applied
       or discarded, the queue head is the oldest update, an applied update
       leaves the queue and cannot be chosen again, and a channel's control
       slot holds exactly the one start or stop that took it until that
       command is chosen, cancelled or swept away by a break or overrun stop
     - Proved
   * - ``chb_sched``
     - 2 and 4 channels, commands at samples 0 to 255 (words 0 to 15)
     - Every accepted rate update is applied once, in the block and lane of
       its own sample, and never after it was refused or discarded. An
       update is never passed over by a block of its channel, and a second
       update of a channel is not applied while the first is still queued.
       A start or stop is accepted only into a free control slot, a run
       chooses only a command that holds the slot, and a chosen start or stop
       is applied once at its sample. Blocks stay below the ring writer.
     - Bounded, 28 and 26 cycles
   * - ``chb_sched_tree``
     - 2, 3, 4 and 8 channels, free channel views, write counts, minimum run
       and loop cap
     - The candidate is the runnable channel with the largest lag in time,
       the lowest channel among equals, and there is a candidate exactly when
       a channel is runnable
     - Proved (k-induction, 6 steps)
   * - ``chb_sched_tree`` under a model of the run builder
     - 2, 3 and 4 channels on any mix of streams, lags up to 63 words
     - Once a runnable channel ``c`` lags at least as much in time as every
       other channel, at most ``c`` runs of other channels are chosen from
       later views before ``c`` is chosen (so at most ``N - 1`` for ``N``
       channels), and each of them goes to a lower channel
     - Proved (k-induction, 8 steps)
   * - ``chb_ram_queue``
     - 3 and 4 entries of 2 bits
     - One issue per accepted entry, in order and unchanged, the free count
       exact, and the head refilled within two cycles of an issue
     - Proved
   * - ``chb_buf``
     - Rings of 8 words in 4 banks with two streams and of 4 words in 2
       banks with one stream. One stream with a wide ring, at 8 words in 4
       banks (wide ring of 16 words). Index widths of the package, one free data bit per word
     - Every read of either reader is answered 3 cycles later. A read fails
       when it is tagged with an ended run, presented in a break, of an
       absent stream, of a word not yet offered, or of a word whose
       overwriting word is counted in ``RING_WR_WORD``. A read in the current
       run of a word counted in ``RING_WR_WORD`` passes while the word that
       would overwrite it has not been offered. A failed read returns zeros,
       a passed read of the tracked word returns exactly that word, and
       ``RING_OVERRUNS`` counts every failed read. The same rules hold for
       the wide ring on entry ``v / 2`` of wide word ``v``.
     - Proved (k-induction, 6 steps), the wide ring included

We timed ``make -j2 formal SBY="sby -j 1"`` on the shared machine while
other jobs held its load between 11 and 17 on eight cores. Make runs two
proof files at a time and shares its two job slots with sby. Every task
passed, and the simulator passed on seeds 1, 2 and 3 in 9 to 12 s each. The
run took 2,165 s wall and 3,139 s CPU.

.. list-table::
   :header-rows: 1

   * - Proof file
     - Tasks
     - Wall time (s)
   * - acq_fold
     - 3
     - 830
   * - async_fifo
     - 1
     - 368
   * - det_power
     - 2
     - 16
   * - fft_cache
     - 2
     - 135
   * - fft_frames
     - 2
     - 35
   * - fifo
     - 2
     - 28
   * - host_master
     - 4
     - 232
   * - ram_queue
     - 2
     - 30
   * - ring_read
     - 2
     - 529
   * - ring_wide
     - 2
     - 923
   * - sched
     - 7
     - 431
   * - sched_choice
     - 8
     - 397
   * - sync_data
     - 1
     - 15

The task ``starve5`` took 319 s of the 397 s of sched_choice. It has left
the file since, with ``whole3`` of sched and ``wide4`` of ring_wide, to keep
``make ci`` within its time on two cores (`CI time`_). Each passed in this
run and in every ``make ci`` before it. The 16 banks of the ring make
``wide8`` the nearer layout, because ``wide4`` is the case in which every
entry writes both banks, which the design never has.

The unbounded proofs use IC3 (the abc pdr engine), all but those of the
spectrum cache, the sample rings and the candidate tree, which are by
k-induction (smtbmc with yices). k-induction does
not converge on the three wrappers of rtl/common, which see the units only at
their ports. The
two clocks of a crossing are free inputs under Yosys's multiclock mode, so
their edges fall in any order, ties included. Each side of a crossing is held
in reset for its first two edges and runs once both sides have had them, so a
reset of one side alone is not covered. The synchronous FIFO may be reset in
any cycle. The proof script brings the gray pointers out to the wrapper as
ports.

The front end's sample FIFO holds 8 entries of 556 bits: the 44-bit word
index, the two main words and the two wide words of 128 bits, packed in that
order. Its proof runs the FIFO at 4 entries of 6 bits in the same layout,
with one bit for each word and two for the index. No control of the FIFO
reads its data, and every bit of an entry is written and read under the same
address and enable, so the width of a field does not enter the argument. For
the same reason only the tracked entry carries data and every other entry is
zero, since a lost, repeated or reordered entry then puts zeros where a
nonzero tracked entry is due. The tracked entry is compared whole, which
covers every field. The simulator runs the same wrapper at the front end's
own widths and 8 entries, beside the two 6-bit wrappers.

The ring writer's check is bounded at 20 cycles (abc bmc3), because IC3 had
not converged after several minutes and each further cycle roughly doubles the
time. Its memory slave answers bursts in order, each only after its address
and last beat, with any response code and any handshake delays. Covers in the
same file show that a record published over its marker, a frozen ring and a
second published record are reached within the depth on each ring.

The spectrum cache is checked with its memory replaced by one that reads
zero, because the memory holds no control state. One search runs at a time,
so the wrapper offers a lookup only while no fill is pending and never in
reset. A row end names the slot being filled, or any slot once the fill was
cancelled, and aborts, flushes and code RAM writes come at any time. IC3 had
not converged after 15 minutes, so the proof is by k-induction at depth 3
(smtbmc with Yices, 54 seconds), with the slot state brought out to the
wrapper as ports and four invariants: the unit's ranks, fills and the tags
of its valid or filling slots equal the model's, the model's ranks are a
permutation, valid or filling slots hold different codes, and at most one
slot fills. A planted fault that leaves a reserved slot valid fails the
induction. Covers show an invalidation by a code RAM write, a hit and a slot
reserved a second time at cycles 5, 6 and 19.

The fold's two bin buffers are the first frame queue of the acquisition
pipeline. Their proof runs ``chb_acq_fold`` with its smallest frame at 4
bins (the ``MIN_FRAME_W`` parameter) and buffer memories that read zero,
because the bin data is not under proof. The proof script brings the memory
ports and the read-out state out to the wrapper. The wrapper plays both row
producers. A data row issues one bin a cycle for one or two periods and
reaches the fold 3 cycles after its issue, and the next row may start in the
cycle of its last issue. The code row starts only into an idle fold, issues
with any gaps, and no data row starts until it has left the fold. Rows keep
the size of the first row after an idle fold, as within a search, and
flushes come at any time. The wrapper follows one freely chosen row from its
start to its last point, and counts rows in and frames out. The bin data
path (sums, exponent and gain) is not under proof. The depth of 44 cycles
(abc bmc3) takes a row of 16 bins and one period, or of 8 bins and two
periods, from its start to its last point, while a row of 16 bins and two
periods reaches its read-out but not its end. The check took 343 seconds on
the loaded machine, each further cycle costs about a fifth more, and IC3 had
not converged after 20 minutes. Covers reach a row started into the buffer
still being read out, a code row's last point and a two-period row's last
point. A planted fault that gives the read-out the tag of the buffer being
filled fails at cycle 15.

Planted faults that drop the start guard on a full buffer, or the guard on
a start behind the read-out, passed within the depth. To show whether either
guard can matter, the task ``guards`` of the same file proves with IC3 (abc
pdr) that a data row of 8 or 16 bins that may start is never held back by
the fold (``row_never_held``). The other properties are removed from that
task, because IC3 had not converged on them after 20 minutes. The proof
took 170 s of CPU time (377 s wall on the loaded machine). It follows that
every guard is true whenever a row may start, so dropping the full-buffer
guard or the whole read-out guard changes no start. doc/design.rst gives the
arithmetic that carries this to the unit's rows of 1,024 bins and more. We keep both guards. The parity test inside the read-out guard is
needed: a fault that drops it fails the proof at frame 19 (12 s), because a
row that follows its predecessor directly then waits a cycle. On the faulty
copies, the proof passed with the read-out guard dropped (226 s wall), and
was undecided after 900 s wall with the full-buffer guard dropped. A cover
(``short_row_held_by_full_buffer``) reaches a row of 4 bins and one period
that finds its buffer full at cycle 14, the only case where that guard
holds a row back. A start in that cycle would clear the energy of the row whose
read-out begins, before its gain is taken, so the guard matters only below
the unit's sizes.

``tb_acq`` checks the same rule at full size: every data frame of a search
leaves exactly ``B * C`` cycles after the one before, from the rows' issue of
one bin a cycle. It passes on the unit, and on copies with the full-buffer
guard or the whole read-out guard dropped. With the parity test dropped it
fails with 128 errors, every second row of ``C = 1`` leaving 1,025 cycles
after the one before instead of 1,024 (and 2,049 instead of 2,048 at 2,048
bins). The row source's own assertion ``row_never_held`` (chb_acq_rows)
states the rule in every simulation of the unit.

The transform's frame queues hold each frame's tag, exponents, kind and slot
beside the pipelines. Their proof runs ``chb_fft`` at frames of 2 to 8
points and queues of 4 frames (the ``MIN_FRAME_W`` and ``FRAMES``
parameters), with both pipelines replaced by fixed delays of their valid,
start and size bits (dv/formal/chb_fft_pipe_delay.sv) and a spectrum memory
that reads zero. A data frame takes the slot and size of the last code row,
as within a search. The real pipelines have the same latency for every size,
which the proof takes as given. The inverse queue holds up to 4 frames at
these delays, so the proof also runs it full. Frames arrive with any gaps,
and aborts and resets come at any time. A followed frame reaches its last
cell 21 cycles after its first point, and the inverse queue is first full at
cycle 18, so the depth of 40 cycles (abc bmc3, 38 seconds) takes a frame
through a full queue. IC3 had not converged after 15 minutes with delays of
11 and 10 cycles and 8-frame queues, nor after 2 minutes at this size.
Planted faults that take the held tag instead of the queue head, or shrink
the queues to 3 frames, fail at cycles 9 and 25. At full size the forward
and inverse pipelines each hold about 4,150 cycles, at most five frames of
1,024 points, and the unit's own assertions check in simulation that the
8-frame queues always have room. The simulator runs the same wrapper with
the same stand-in pipelines, where those assertions are live too.

The detector takes each frame of cells on time or one cycle late, so that
frames follow each other at even gaps for its row banks. The proof runs
``chb_det_power`` at frames of 2 to 8 cells with zero cell values, because
the power data path is not under proof, and with one tag for each frame, as
the transform sends them. Frames arrive with any gaps, and flushes and resets
come at any time. The depth of 50 cycles (abc bmc3, 18 seconds) takes several
frames through the realignment, since a followed frame has left 16 cycles
after its first cell. IC3 had not converged after 10 minutes. A planted fault
that never takes a frame late fails at cycle 14.

The channel-state proof (tasks ``queue2`` to ``queue4`` of
dv/formal/sched.sby) takes the channel-state unit at a few channels (its
``CHANNELS`` parameter) and drives its write-back ports from a wrapper that
plays the judge, the run builder and the issue stage by their rules. The judge
takes a start or stop only into a free slot, queues an update only behind
older samples, before a stop in the slot and never behind a chosen stop, and
removes only unchosen updates. The builder chooses a run only for a retired
channel, takes queued updates oldest first and every one of them with a stop.
The issue stage applies chosen updates oldest first and the stop after them,
and a run retires once everything it chose was applied. The proof therefore
covers the queue and slot bookkeeping, not the judge, builder or issue logic,
which the whole-scheduler proof below takes in. The sample indices are 48 bits
wide with only the low 3 free.

The four channel-state tasks take about 15 seconds together. Planted faults that keep the
head in place, overwrite a queued sample, free the slot only for a chosen
start, or keep an applied update valid were each found within 10 seconds at
two channels. Covers reach an update applied behind an older one and a stop
chosen with two updates at cycle 8. The simulator runs the same wrapper at
three channels, where the unit's own concurrent assertions on the queue and
slot are live too.

The whole-scheduler proof (tasks ``whole2`` to ``whole4``) takes
``chb_sched`` with its judge, candidate tree, run builder, issue stage,
channel state and payload RAMs at 2, 3 and 4 channels, and drives every port
within the interface's rules:

* The host makes one register access at a time. It writes the command
  registers with legal start values and a free sample, issues any operation
  on any channel, writes ``SCHED_MIN_RUN`` and ``LOOP_DELAY`` and reads
  ``CMD_RESULT``.
* The handoff arms starts and the loop engine arms updates, each with any
  channel and sample, the loop engine with any generation. An arm may be
  withdrawn before the judge takes it.
* The front end and the time base come and go, breaks come at any time, the
  ring writer advances by at most one word a cycle and the dump credit is
  free.
* The correlator and the code generator retire a run only after its last
  block, a dump closes and an overrun is reported only while a run of its
  channel is in the correlator, and a prime is reported done only after it
  was sent.
* Whether the loop engine exists and which channels it owns are chosen in
  reset and held.

Updates are followed by a tag in the two low bits of their carrier rate.
One update carries tag A and one update judged after it carries tag B, and a
refused update gives its tag back. The wrapper follows each tagged update
from the judge's take to its application and discards it by the
specification's rules: an accepted stop at or before its sample, an accepted
cancel of a pending start, or a break. After an overrun stop a run that was
already chosen may still apply it once. A block of the channel past its
sample, or a stop applied before it, counts as a lost update, except for
blocks of a run left behind by a break, an overrun stop or a start that took
a stopping channel over. The wrapper reads four signals inside the unit: the
judge's take of the host arm and the judge's result, which the host sees
only through ``CMD_RESULT``, the builder's commit, which is the choice of a
run that frees the control slot, and the issue stage's break flag, which
tells the closing block of a break from a stop.

The properties are checked with bounded model checking (abc bmc3) to 28
and 26 cycles from reset at 2 and 4 channels. The first block of a run,
with a tagged update applied in it, leaves the scheduler at cycle 25 at the
earliest (found with a temporary assertion that no tagged update is applied),
so the depth covers the first run of a channel and its updates, but not a
second run or a second generation. The run length limits (64 blocks, and
``LOOP_DELAY / 16`` on a loop-owned channel) and the hold of a loop-owned
channel lie beyond this depth and are left to the scheduler's testbench. Each
further cycle takes about three times as long as the one before. Alone on a
shared machine the three tasks took about 4, 4.5 and 2 minutes, and the seven
tasks of the file took 10 minutes together under a heavy load. Flops without a
reset (judge and builder snapshots, run payloads and the payload RAMs) start
at zero in this proof, which cut the solver's variables to a quarter, so a
fault that needs an unknown start value of such a flop is not found here. The
sample indices are 48 bits wide with the low 8 free. IC3 (abc pdr) on the
whole unit at two channels had reached frame 18 without converging after 8
minutes, so these properties are not proved unbounded. Two planted faults,
each on a copy of the unit, were found at two channels: an update applied one
block early (the sample check, at cycle 25, in under a minute) and a stop
accepted while a start holds the slot (the slot check, at cycle 11).

The handoff may name any stream (0 to 3), the wide stream exists or not as
chosen in reset, and the wide ring writes both wide words of a main word with
it. One more property covers the choice across streams. The wrapper forms the
lag of every channel in time from the positions and write counts the
candidate tree read three cycles earlier (a main word counting two wide
words), and every channel that was eligible then must lag no more than the
candidate. It holds to the same depths. With a planted fault that drops the
doubling of the main lag, the wrapper at two channels fails it at cycle 19.
The candidate tree's own proofs below state the rule unbounded, with a
bound on the wait of a channel.

The proof reads the unit with its own concurrent assertions left out (they
sit under ``SYNTHESIS``), but the payload RAMs' checks of the address range
and of a read of the word written in the same cycle stay in and are checked
from the third cycle, since the RAMs have no reset. The simulator runs the
same wrapper at three channels with one channel loop-owned or two, where the
unit's own assertions are live as well.

The choice proof (tasks ``choice2`` to ``choice8`` of
dv/formal/sched_choice.sby) takes ``chb_sched_tree`` alone at 2, 3, 4 and 8
channels. Up to four channels fill one level of four leaves and eight
channels two levels of sixteen, all but four with padding leaves. Every
input is free in every cycle: each channel's state, busy and primed flags,
stream (any of the four codes, of which only 2 is wide), position, control
slot, hold and loop owner, both write counts (the wide one need not be
twice the main one), the minimum run and the loop cap. The wrapper forms
its own choice from the same inputs, with distances taken at full width
modulo 2^44:

* A channel is runnable when it is active, or armed and primed, and not
  busy, and either lags more than its overrun limit (4,088 main or 8,176
  wide words) or has a nonzero run and lags at least the minimum run or has
  a stop within its lag. Its run is the lag cut to 64 words, to the loop cap
  on a loop-owned channel, to the hold, and to one word past a stop.
* Its lag in time is its lag in wide words, or twice its lag in main words,
  and all lags of 16,383 wide words or more count as equal. Every such
  channel is past its overrun limit and is stopped when chosen.
* The choice is the runnable channel with the largest lag in time, and the
  lowest channel among equals.

The candidate must be this choice, and must be absent exactly when no
channel is runnable. It is compared with the views of ``2 + L`` cycles
earlier for a tree of ``L`` levels (3 cycles up to four channels, 4 at
eight) and with the minimum run and loop cap one cycle later, as the tree
reads them. The one helper invariant says that the padding leaves stay
empty, because only a reset clears them. The tree is read without its own
assertion (under ``SYNTHESIS``).

The wait proof (tasks ``starve2`` to ``starve4``) drives the same tree at 2
to 4 channels from a model of the channels and the run builder:

* Every channel is active and primed, with no control slot, hold or loop
  owner. Its stream (0, 1 or wide), the minimum run and the tracked channel
  are chosen in reset and held.
* The model keeps each channel's lag in its own words and places the
  position that far behind the write count of its ring. The main write
  count is free in every cycle and the wide one is twice it. A writer step
  adds one word to every main lag and two to every wide lag, so all lags
  grow alike in time. Lags stay below 64 words, because no step is taken
  while one is at 62 or more, so no channel reaches its overrun limit.
* Like the builder, the model takes a candidate only when it is not busy
  and no take came in the three cycles before. The channel then moves on by
  a run of 1 to 64 words within its lag and stays busy until a free retire.
  That retire comes no sooner than ``3 + L`` cycles after the take, so the
  channel is still busy when the last candidate formed on its old lag comes
  out. An earlier retire would let that candidate choose the channel a
  second time. Up to four channels the three free cycles after a take keep
  that candidate out, but at five channels without this rule a bounded
  check chooses channel 0 twice on one lag and fails ``wait_bounded`` at
  cycle 13. The unit retires a run 18 cycles after its last block at the
  earliest.
* The model may also leave any candidate untaken, which stands for a run
  that the builder drops before its commit.

The watch of a channel ``c`` opens when ``c`` is runnable and no channel,
busy or not, lags more in time, and it closes when ``c`` is chosen. A
choice is a take of the model (a committed run), and it counts once its
candidate was formed from views taken inside the watch. The proof shows
that every counted choice of another channel goes to a lower channel, and
that at most ``c`` of them are made, so a channel waits for at most
``N - 1`` counted choices of others at ``N`` channels. A choice made in the
first ``2 + L`` cycles of the watch comes from a candidate formed before it
and is not counted. The rule gives the bound: unchosen lags grow alike, a
chosen channel falls below ``c`` and stays there, and only a lower channel
wins a tie. Helper invariants keep ``c`` leading through the watch and count
the lower channels still tied with it. The bound is tight. A bounded check
at three channels reaches two counted choices of others at cycle 12 (a
temporary cover, which finds no third within 16 cycles), and the simulator
reaches three at four channels on seeds 2 and 3.

The bound counts choices, not cycles, because the cycles between choices
depend on the builder and the issue stage, which the model leaves free. The
model has no starts, stops, holds, control slots, loop owners or overrun
stops. A channel that becomes runnable with a larger lag than ``c`` (a
start, or a released hold) can still pass it, and the whole-scheduler proof
covers the tree inside the unit only to its bounded depths.

Planted faults were found by bounded checks of both wrappers. A tree that
drops the doubling of the main lag fails ``choice_most_lagging_first`` at
cycle 6 and ``other_choice_lower`` and ``wait_bounded`` at cycle 8, at two
channels. A tree that prefers the higher channel in a tie fails
``choice_most_lagging_first`` at cycle 6 and ``other_choice_lower`` and
``wait_bounded`` at cycle 8, at three channels. Both faults also fail the
two wrappers in the simulator on seed 1.

In the simulator each tree wrapper runs at four channels on the wide ring's
clock. Their inputs come from a generator of the testbench's own, drawn in
the wide ring's process, because a process of their own or any further
draw from the simulator's generator changed the stimulus of every other
wrapper. With it the other wrappers see exactly the stimulus they saw
before on every seed. On each of seeds 1 to 100 (``make formal-sim``), the
choice wrapper sees 19,456 to 19,815
candidates, 7,734 to 8,065 of them with a main and a wide channel both
runnable. The wait wrapper sees 316 to 651 watched channels chosen, 6 to
37 of them after choices of others, and the longest wait is three choices
on 67 seeds.

The loop engine's and the host's dump queues are one module,
``chb_ram_queue``, so its proof covers both. The wrapper offers an entry
only while the free count is nonzero and issues only a valid head, which
both users keep to: the dump credit guards every take, the engine issues
only a valid head, and the host issues its head with the last word of the
record. Both users run the queue at 64 entries, and the proof runs at 3 and
4 entries, so it covers a pointer wrap at a power of two and one that is
not. The module's own concurrent assertions state the same properties and
run in its unit testbench (tb_loop_queue) under Verilator and the
simulator, and in tb_host and the top-level harness with both users.

The ring proof takes ``chb_buf`` at a small depth (its ``DEPTH`` and
``BANKS`` parameters, the package's 4,096 words in 16 banks by default)
with every reader's check in it. The capture only passes the response flag
on, and the correlator's overrun comes from the same flag, so the proof
covers the checks of both readers but not what they do with a failed
read. The wrapper plays the writer and both readers by the port's rules:

* Words are offered in order from word 0 after every reset and break, and
  the index never wraps.
* A word is offered only while fewer than 4 words (the stage depth) are
  ahead of ``RING_WR_WORD``, so the writer's stage never overflows.
* The correlator reads any word, stream (0 to 3) and run in any cycle, but
  never holds off the entry waiting to be written for more than two cycles
  running, or four with the wide ring, because the unit expects its writer
  to wait no longer.
* The capture reads any word, stream and run, and holds a refused request
  unchanged until it is taken.
* Resets and breaks come in any cycle.

A word of either stream may be picked as it is offered, and every read of
it in its run is checked against it, which covers every word of every
stream. A read near either end of the window may go either way: the unit
checks against the writes granted up to the read, which can be one ahead of
``RING_WR_WORD``, and a word already offered may be granted in any later
cycle. Such a read still never returns another word than its own.
IC3 (abc pdr) had not converged after several minutes on the 44-bit word
counters, so the proof uses k-induction (smtbmc with yices). Helper
invariants tie the wrapper's count of offered words to the unit's write
count, stage and held-window registers, and the picked word to its stage
entry or ring word. The script renames these registers and the RAM words
and brings them out as ports. Before the data cut below, a planted fault
that lets the capture pass the word just below the window failed the
induction within a minute, and a bounded check of the same fault found a
stale word returned as data at cycle 12. The same wrapper runs in the
simulator at 8 words with two streams (dv/formal/tb_fv.sv), where the unit's
own concurrent assertions are live too.

Only the lowest bit of every offered word is free in the proofs (the
wrapper's ``DATA_BITS`` parameter), and the other 127 bits are zero. No
control of the unit reads data, and every bit of a word is written and read
under the same bank, row and enable, so the width does not enter the
argument. The script then starts every flop without a reset at zero and
lets Yosys drop the flops that can only hold zero, which leaves one data bit
in each RAM word and stage entry. A read that returns another word than the
picked one is still found, because the solver gives the picked word and the
other word different bits. Note that an unwritten RAM word now reads zero,
so a failed read that returned an unwritten word instead of zeros would go
unseen here. The simulator runs the wrapper at full width, where it would
show. With the cut, the solvers of the two-stream task ran for 266 s in the
timed run above, on the loaded machine.

The wide ring has its own file, dv/formal/ring_wide.sby, so that ``make
formal`` runs it beside the main rings. Its task takes a one-stream
build with the wide ring at 8 words in 4 banks (``wide8``, a wide ring of 16
words). Every offered entry brings main word ``w``
and wide words ``2w`` and ``2w + 1``, which go to a pair of banks in the
wide ring. A read of wide word ``v`` is judged by the rules above on entry
``v / 2``, since the wide window is the main one doubled, and
``RING2_WR_WORD`` must be twice ``RING_WR_WORD``. Either wide word of an
entry may be picked as well as the main word. Entries stop below 2^43,
because the wide word index doubles the entry index. The task is proved
by k-induction at 6 steps with the invariants of the main rings, and so the
writer's order, the held window, overwritten words and the lower edge of
the wide window are covered for every run length. Before the data cut,
k-induction had not converged on the wide ring after 20 minutes, and the
task was a bounded check to 10 cycles. Two planted faults fail the bounded
check of the same file (``mode bmc``): one that swaps the two wide words of
every entry fails ``pick_kept_in_ring`` at cycle 6 (8 words), and one that
moves the held window up by one word fails ``held_window_follows`` at cycle
9 (4 words). The swap also fails ``corr_word_exact`` and ``acq_word_exact``
in the simulator on seed 1. There the same wrapper runs with two main
streams and the wide ring, beside the two-stream wrapper without it.

The Verilog reader of the proofs takes no implication, so the units are read
without their own assertions and each property is written as a clocked
assertion of one expression. The same assertions then run as concurrent
assertions in the simulator, on the wrappers under random clocks and stimulus
(dv/formal/tb_fv.sv). The run ends with counts that show each case was
reached (for example two tracked rate updates applied in turn on one channel,
and a stop applied), and it fails when one of them is zero. ``make formal``
runs it on seeds 1, 2 and 3, each with its own result
(``build/formal/sim.<seed>.result``), and each must pass.

On seed 3 the whole-scheduler wrapper applied no two tracked updates of one
channel in turn. The loop engine's tag B update mostly went to another
channel than tag A, and a reset or break came before the two met on one
channel (seeds 3, 12, 26, 80 and 99 of 1 to 100 failed so). The random loop
engine now sends tag B to the channel of tag A while A is taken, queued or
applied. Seeds 1 to 10 pass, with 1 to 7 updates applied in turn, and every
seed from 1 to 100 applies at least one such pair.

Four seeds of 1 to 100 then still failed. On seeds 14, 85 and 98 the channel
state's assertion ``chosen_update_leaves_by_issue`` fired in the
whole-scheduler wrapper. An overrun report emptied the update queue of a
channel whose run the builder was building (channel 1 on seed 14, with the
builder in stage B2), and the builder then committed a run that chose an
emptied entry. In all three the channel was not busy and had no run in the
correlator. The wrapper sent overrun reports for any channel at any time,
and the correlator sends one only while a run of the channel is in it (see
the design description, section Commands). The wrapper now takes an overrun
report only for a channel with a run in the correlator, and the scheduler
asserts the rule itself (``overrun_only_running``). With the old stimulus
that assertion fails on all three seeds, and it holds in tb_sched and in the
top-level tests ``overrun_lagging``, ``loop_break_overrun`` and
``acq_reader_overrun``.

Seed 100 applied no stop. The wrapper's ring writer stops at its last word
and waits there for the next reset, and no run passes that word. The writer
stood there for two thirds of the cycles on seed 100 and about half on seeds
1 and 2. Of the 14 stops accepted on seed 100, 12 were armed on the last word
and never chosen, and the two below it were cancelled or cut by a break
first. The random stimulus now resets at about one cycle in 100 while the
writer stands at its last word (one in 800 otherwise), which cuts that time
to about a tenth. It sends overrun reports at about one cycle in 150 to the
first channel with a run in the correlator, and the run fails when no
overrun stop was seen.

Seeds 34 and 65 still failed. On those two the wide ring's wrapper passed
no read of its tracked wide word (about 3,000 wide reads passed and 1,850
of overwritten words failed), so the run failed its count, and seeds 1, 2
and 3 passed only 2 or 3 such reads. The wrapper tracks one word per reset
(about one in 400 cycles), and a wide word leaves the window once eight
more entries are written, so the tracked wide word is seldom in the band
that the wide reads are drawn from (25 words below ``RING2_WR_WORD`` to 6
above it). While it lies in that band, a quarter of the wide reads are now
aimed at it. That choice is drawn from a generator of the testbench's own,
as the tree inputs are, so every other input keeps its draws. On seeds 1,
2 and 3 every count but the wide ring's is unchanged, and they pass 27 to
29 reads of the tracked wide word. The check and its floor (at least one
such read) are as before.

We ran seeds 1 to 100 two at a time (``make -j2 formal-sim
FORMAL_SIM_SEEDS="1 2 ... 100"``) on the final stimulus, and every seed
passed. The runs had these extremes:

.. list-table::
   :header-rows: 1

   * - Count in the run's summary
     - Fewest
     - Most
   * - Passed reads of the wide ring's tracked wide word
     - 18
     - 56
   * - Passed reads of the main ring's tracked word
     - 6
     - 40
   * - Stops applied
     - 2
     - 14
   * - Overrun stops
     - 9
     - 32
   * - Pairs of tracked updates applied in turn
     - 2
     - 15

A seed took 8.05 s of CPU on average in that run (4.9 to 12.6 s) on the
shared machine. Ten runs of the old stimulus (seeds 1, 2, 3, 34 and 65,
twice each) averaged 8.18 s, and the same ten of the new one 8.34 s, each
run beside its pair. The aimed reads cost no time that the machine's
spread would show.

Layout
------

We lay out each unit of the default build alone on ASAP7, from its own
synthesized netlist, with one flow configuration (syn/config.mk) and one set
of constraints (syn/pnr.sdc). ``make pnr UNIT=<unit>`` runs one unit and
``make pnr`` runs all thirteen in turn. The front end is laid out without its
interference filters, and ``chb_itf`` is laid out in both of its forms in the
default build: one sample a clock as on each main stream (``chb_itf``) and
two as on the wide stream (``chb_itf_wide``, with ``SAMPLES = 2``). The
transform is laid out at its full size of 4,096 points, and arrays over
4,096 bits are RAM macros behind the wrappers of rtl/common.

The constraints carry the timing intent of ``make synth``: 400 MHz for the
core clock, 65.4704 MHz for the sample clock and 50 ps of uncertainty. Every
port has a maximum delay of 40% of its clock's period, and a minimum delay
of 5% on inputs and 0 on outputs. The paths between the two clocks are held
under one core period and have no hold check, because each of them is a
synchronizer, a gray pointer or a setting held steady while it crosses. The
time mark enters through a synchronizer and is not timed.

The sample clock takes the ports that the port table of the interface
specification (Ports) puts in the sample domain, the wide stream's
``i_wide_i`` and ``i_wide_q`` among them, and the core clock takes every
other data port. The two ``chb_itf`` units run on the sample clock inside
the sample paths, so their clock and all of their ports are on the sample
clock (``PNR_SAMPLE_UNIT`` in the Makefile). The wide unit's notch recurrence
has two complex multiplies in series and does not fit the core clock.

Timing is repaired and signed off at the slow corner (WC) and the fast corner
(BC) together, on the wires extracted after routing. The routed netlist is
then proved equal to the unit's RTL, with the RAM macros compared at their
pins. syn/pnr_check.py reads the reports of every unit and fails on a missing
report, an unrouted net, a router DRC violation, a negative setup or hold
slack at either corner, or an equivalence that did not end proved.

Two rules came out of the runs:

* An input that feeds a long compare is registered at the unit's edge (the
  ring write word in ``chb_acq``, the spectrum lookup in ``chb_fft``). The
  minimum input delay is taken against an ideal port clock while the
  registers see 340 to 420 ps of clock tree, so the layout pads every input
  path for hold, and behind the port that padding left no room for logic.
* Hold is repaired 30 ps above zero. Detailed routing took back up to
  24.9 ps of the hold slack estimated after global routing, most of it at
  the data pins of RAM macros. A 40 ps margin ran the correlator's register
  chains out of buffers.

The table gives the last run of each unit. Tree is the commit the run was
made on, and a unit whose RTL changed after that commit is named below.
Every run in the table routed every net.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tree
     - Hold margin (ps)
     - Cells
     - Area (um2)
     - WC setup WNS / TNS (ps)
     - BC hold WNS / TNS (ps)
     - Nets routed
     - DRC
     - Equivalence
     - Run time (s)
   * - ``chb_fe``
     - 005a767
     - 30
     - 72,387
     - 9,054
     - 697.3 / 0
     - 23.9 / 0
     - 72,592
     - 0
     - Proved
     - 220
   * - ``chb_time``
     - 5bf04c4
     - 30
     - 20,146
     - 3,182
     - 44.1 / 0
     - 27.5 / 0
     - 19,853
     - 0
     - Proved
     - 76
   * - ``chb_code``
     - 84fda6e
     - 30
     - 112,525
     - 28,196
     - 30.3 / 0
     - 24.3 / 0
     - 107,726
     - 0
     - Proved
     - 464
   * - ``chb_itf``
     - 4ebd287
     - 30
     - 20,804
     - 2,563
     - 7,391.2 / 0
     - 27.6 / 0
     - 23,648
     - 0
     - Proved
     - 150
   * - ``chb_itf_wide``
     - 4ebd287
     - 30
     - 33,694
     - 4,242
     - 5,650.2 / 0
     - 27.7 / 0
     - 39,697
     - 0
     - Proved
     - 312
   * - ``chb_det``
     - 4ebd287
     - 30
     - 44,040
     - 16,104
     - 253.0 / 0
     - 21.0 / 0
     - 43,073
     - 0
     - Proved
     - 168
   * - ``chb_acq``
     - 84fda6e
     - 30
     - 51,292
     - 32,464
     - 174.6 / 0
     - 14.6 / 0
     - 42,056
     - 0
     - Proved
     - 209
   * - ``chb_fft``
     - c76f8c6
     - 30
     - 288,216
     - 102,176
     - 276.3 / 0
     - 11.0 / 0
     - 280,934
     - 0
     - Proved
     - 986
   * - ``chb_corr``
     - a036e03
     - 30
     - 150,850
     - 22,647
     - 339.2 / 0
     - 21.0 / 0
     - 155,192
     - 0
     - Proved
     - 531
   * - ``chb_sched``
     - cf50def
     - 30
     - 285,671
     - 35,377
     - 26.8 / 0
     - 25.0 / 0
     - 283,400
     - 0
     - Proved
     - 528
   * - ``chb_buf``
     - a036e03
     - 30
     - 83,729
     - 96,656
     - 5.8 / 0
     - 12.8 / 0
     - 65,941
     - 0
     - Proved
     - 672
   * - ``chb_loop``
     - 71b39ad
     - 30
     - 256,177
     - 48,502
     - 63.7 / 0
     - 12.7 / 0
     - 257,796
     - 0
     - Proved
     - 352
   * - ``chb_host``
     - 4ebd287
     - 30
     - 26,234
     - 4,844
     - 133.4 / 0
     - 25.2 / 0
     - 26,693
     - 0
     - Proved
     - 103

Notes on the runs:

* The runs on a036e03 and c76f8c6 were made on two cores, those on
  005a767, 4ebd287 and 84fda6e on three, and those on 5bf04c4, cf50def and
  71b39ad on eight, beside other jobs. The RTL of each of those
  three units is the same on its tree and on this one.
  Since a036e03 and c76f8c6 the
  package ``chb_pkg`` has gained the vector mode type, two interrupt bits
  and the depth of the prime queue, which ``chb_buf``, ``chb_corr`` and
  ``chb_fft`` do not use, so their rows hold for the RTL of this tree. The
  type of the acquisition result record is now declared in ``chb_acq_pkg``
  with the same fields, so the row of ``chb_det`` holds as well. The
  constraints that syn/pnr.sdc writes for ``chb_fe`` are the same on
  005a767 and 4ebd287.
* The 32 wide pins of ``chb_fe`` (``i_wide_i``, ``i_wide_q``) go straight
  into sample-clock registers. Their worst setup slack is 9,220.8 ps at WC
  and 9,180.0 ps at BC, and their worst hold slack 545.8 ps at WC and
  610.8 ps at BC.
* The equivalence checks of ``chb_acq`` and ``chb_code`` first ended without
  an answer (after 300 s and 1,109 s). A step read of the code generators
  could pass the end of its array for advances that never occur, and the
  check left those bits open in the RTL. Both reads are now clamped to the
  last step, which changes nothing for a legal advance, and both units then
  proved equal in 29 and 59 s.
* ``chb_buf`` holds the two main rings and the wide ring, 64 RAM macros in
  all, placed by the same flow as the others. The worst macro pin keeps
  12.8 ps of hold at the fast corner (a wide bank) and 559.6 ps of setup at
  the slow corner. The worst setup path runs from input ``i_word_vld`` into
  the staging register, 5.8 ps to spare.
* The worst setup paths of ``chb_code`` (input ``i_ss_chan`` to output
  ``o_ss_sec_base``, 30.3 ps) and ``chb_host`` (input ``i_acq_rec`` to
  output ``o_acq_rec_ready``, 133.4 ps) run from port to port without a
  register, so the port delays take 80% of the period.
* The worst setup path of ``chb_sched`` runs from input ``i_break`` into
  ``u_issue.blk_r``, 26.8 ps to spare. Two earlier layouts of its takeover
  and start rules missed setup, by 67.0 ps from input ``i_epoch_done``
  through the hold buffers of that port into the epoch age difference, and
  by 13.1 ps from input ``i_dump_evt`` into the enable of ``hold_word_r``.
  The difference now starts at the epoch's flops, and the enable no longer
  carries the start and stop terms.
* The worst setup path of ``chb_loop`` runs inside the vector unit, from
  ``u_vec.now_r`` to ``u_vec.gen_r``, 63.7 ps to spare, and its worst hold
  path at the fast corner, 12.7 ps, between two registers of the C/N0
  estimator (``u_cn0.value0_r`` to ``u_cn0.exp1_r``). Its clock tree puts
  about 475 ps of latency in front of the registers that its inputs reach,
  so hold at those inputs takes tens of thousands of buffers. The layout of
  tree 4ccd6fb, run again here, met as recorded before (245,543 cells). With
  the vector commit window the repair stopped short twice, with 24,838 ends failing
  hold by up to 441 ps, because the buffers would have cost more than 5% of
  the period in setup slack. syn/pnr_hold.tcl lets the hold repair of this
  unit alone take setup slack (``PNR_HOLD_TAKES_SETUP`` in the Makefile),
  and the setup repair after it won that back.
* ``chb_fft`` has 288,216 cells against 355,394 in release 1.0, nearly all
  of the difference in hold buffers. The earlier build was not kept, so the
  cause was not found.
* The worst setup path of ``chb_acq`` runs from input ``i_reg`` into the
  response register ``u_regs.rsp_r``, 174.6 ps to spare. Its worst hold
  path at the fast corner, 14.6 ps, runs between two registers of the row
  stage (``u_rows.phase_r`` to ``u_rows.s1_phase_r``).
* ``chb_time`` is checked on both clocks. Its worst core clock path runs
  from input ``i_progress_min`` into ``u_epoch.past_r`` with 44.1 ps to
  spare. Its worst hold path at the fast corner, 27.5 ps, runs from a bit of
  ``u_mark.back_frac_r`` back into itself. Its
  equivalence and that of ``chb_fe`` run without the control rule, so
  glitches and crossings are not checked there.

Coverage
--------

The unit testbenches, the loop harness and one top-level harness of each
build count line and branch coverage (``--coverage-line``) and cover points
(``--coverage-user``), so ``make test`` writes the data of ``make coverage``
and each run writes its own beside its result. The counters
make a top-level run 2.7 times as slow (101 against 38 CPU seconds for
``refused_reasons``), so only the runs that reach a point which the other
runs miss keep them. The rest run on a second harness of their build without
counters (``PLAIN_TOPS`` in the Makefile) and write no coverage data.

The counting runs (``COUNTING_TOPS`` in the Makefile) are six, chosen with
dv/coverage/choose_runs.py from the data of the 19 runs that counted in a
complete ``make ci`` of tree f7abba6 (see `Cuts for two cores`_). It takes
the points that the unit and loop harness runs leave unreached, covers them
by a greedy choice of the runs that reach the most of them per second of run
time, and then drops every chosen run whose points the others reach as well.
Every other top-level test, a new one included, runs plain until it is added
to ``COUNTING_TOPS``. After a change to the RTL or to the cover points, the
choice can be made again with ``make test COUNT_ALL=1`` and
``make choose-coverage-runs COUNT_ALL=1``. The minimal build runs 28 tests
(the README says which and why).

``make coverage`` reads those files and merges them over the files in rtl/
for each build. A top-level run counts for its own build, and a unit or loop
harness run counts for both, on the points that the build's harness holds. A
line counts as covered when every coverage point attached to it was reached,
as in the annotation summary of verilator_coverage. Branches are the points
that Verilator's line coverage marks as branch, the two arms of every if and
of every ?: operator. Later arms of an else-if chain and case items are line
points in Verilator, so they count in the line figure only. Each build must
reach 90% of its lines and of its branches. Every exclusion is listed with
its reason in dv/coverage/exclusions.tsv, an exclusion that matches no point
fails, and the annotated sources are written to build/coverage/annotated.

The cover points of the test plan are SVA cover properties in checker
modules bound into ``chb_top`` and its units (dv/cover/chb_cover.sv). The
RTL files are not touched. ``make coverage`` fails if a point is not hit in a
build, and names it. The wide stream's points cannot be reached in the
minimal build, so the Makefile lists them as absent there
(``COVER_ABSENT_minimal``), and the report shows their hits without
requiring any.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bound into
     - Hit when
   * - ``rate_update_last_sample``
     - ``chb_corr_nco``
     - a rate update takes effect at lane 15, the last sample of a block
   * - ``code_epoch_last_sample``
     - ``chb_corr_nco``
     - a code epoch falls on lane 15
   * - ``epoch_during_handoff``
     - ``chb_sched``
     - an acquisition handoff is offered to the scheduler while a
       measurement epoch is open
   * - ``acq_overrun_tracking_kept_up``
     - ``chb_buf``
     - an acquisition read is flagged as overwritten while no correlator
       read has been flagged since reset
   * - ``multi_period_dump``
     - ``chb_corr``
     - a dump closes an integration of more than one code period
   * - ``negative_doppler_wrap``
     - ``chb_corr_nco``
     - a negative carrier rate takes the carrier cycle count from zero or
       above to below zero within a block
   * - ``core_reset_mid_traffic``
     - ``chb_top``
     - the core reset falls alone while samples run or an AXI transfer is
       offered, and an AXI4-Lite request is offered in the first core cycle
       after it ends
   * - ``smp_reset_mid_traffic``
     - ``chb_top``
     - the sample reset falls alone while samples run, and an AXI4-Lite
       request is offered in the first core cycle after it ends
   * - ``wide_command_last_lane``
     - ``chb_sched``
     - a block of a wide channel carries a start, stop or rate update at
       lane 15
   * - ``wide_epoch_first_run``
     - ``chb_sched``
     - a measurement epoch is latched in a block of a wide channel's first
       run, the run that begins with its start
   * - ``wide_overrun_main_kept_up``
     - ``chb_sched``
     - a wide channel is stopped for overrun (lag or a failed read of the
       wide ring) while no main-stream channel has been stopped for overrun
       since reset
   * - ``sched_main_word_wrap``
     - ``chb_sched``
     - the scheduler's copy of ``RING_WR_WORD`` wraps from 2^44 - 1 to 0
   * - ``sched_wide_word_wrap``
     - ``chb_sched``
     - the scheduler's copy of ``RING2_WR_WORD`` wraps to 0
   * - ``time_index_wrap``
     - ``chb_time_base``
     - the live sample index wraps past 2^48 while it stays valid
   * - ``acq_refused_grid``
     - ``chb_acq_regs``
     - an acquisition start is refused as ``grid`` (refusal 8)

The first cycle after a reset is the one that follows the first core edge
that sees the reset high, as the reset tests count it. A request already
offered at that edge counts as well.

A data bit belongs to the stimulus and is not visible in the RTL, so
``multi_period_dump`` only shows that integrations over several periods,
which such an edge can fall inside, were closed. The tests
``data_bit_edge`` and ``loop_data_bit_edge`` place the edges and check the
dumps against the model.

CI time
-------

The top-level harness is the largest part of a ``make ci``. Its 140 runs and
four builds take about half of the run's CPU time, and the builds of the 13
unit testbenches took another 1,650 CPU seconds in a complete ``make ci`` on
a loaded machine. The figures below are CPU seconds (user plus system) on the
eight-core machine shared with other jobs, where a single run can vary by 20%
or more from one start to the next, so two harnesses were compared by running
them side by side on the same test.

Where the CPU time of make ci goes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make -j8 ci`` on tree f40f3d7 in a fresh clone with an empty HOME,
with every recipe line wrapped in ``/usr/bin/time``, and summed the CPU
time (user plus system) of the top-level recipes by step. The machine ran
other builds and tests beside it for the whole run (a load of 16 to 26 on
eight cores), which raised every figure: the run took 22,185 CPU seconds
by its recipes and 2 h 25 min of wall time, where a run of the same tree
held to two cores on a quiet machine had taken 11,142 CPU seconds. The
shares are the useful part.

.. list-table::
   :header-rows: 1

   * - Step
     - Recipes
     - CPU seconds
   * - Top-level runs, default-plain
     - 105
     - 5,977
   * - Mutant equivalence proofs
     - 3
     - 3,413
   * - Formal proofs
     - 14
     - 2,724
   * - Top-level runs, default
     - 12
     - 1,880
   * - Unit testbench builds (Verilator)
     - 13
     - 1,650
   * - Harness build, default plain
     - 1
     - 1,270
   * - Top-level runs, minimal-plain
     - 17
     - 1,135
   * - Mutant rows
     - 59
     - 773
   * - Top-level runs, minimal
     - 6
     - 693
   * - Harness build, default counting
     - 1
     - 657
   * - Harness build, minimal counting
     - 1
     - 586
   * - Loop harness cases
     - 12
     - 445
   * - Harness build, minimal plain
     - 1
     - 385
   * - Unit testbench runs (Verilator)
     - 13
     - 207
   * - Unit testbench runs (simulator)
     - 13
     - 134
   * - Loop harness build
     - 1
     - 112
   * - Model and generator self-tests
     - 3
     - 70
   * - Lint
     - 1
     - 41
   * - Formal wrappers in the simulator
     - 3
     - 22
   * - Elab
     - 1
     - 4
   * - Total
     - 
     - 22,185

The top-level runs took 43% and the harness and unit testbench builds 21%.
The equivalence proofs of the three surviving mutant rows took 15% and the
proofs of dv/formal 12%. Nearly all of a top-level run is the Verilated
design (below), so the cuts were the equivalence proofs, the builds and the
length of the costliest tests:

* the equivalence proofs use eqy's SAT strategy at the same depth (see the
  mutant rows under `Testbenches`_), about 3,400 CPU seconds less at this load;
* the profile build compiles only the design's fast code and the runtime
  twice, and the unit testbenches share one compiled runtime (`Changes`_),
  about 470 CPU seconds less;
* 17 tests were shortened where they still check the same cases (`Test
  lengths`_), about 1,100 CPU seconds less at this load, estimated from
  their paired runs.

A run of tree 10ecd9c held to two cores (``taskset -c 0,1 .ci/run`` in a
fresh clone with an empty HOME) had not ended when these notes were
written. Other runs used the machine's other six cores for most of its
time. After 86 minutes it had finished these steps, in CPU seconds: the
four top-level harness builds 2,533 and the loop harness build 137, the 14
proofs 2,379 (all pass), the three equivalence proofs 520 (all proved), lint
38, elab 3, and the 33 longest top-level runs 4,466 (all pass). The same 33
runs took 0.92 times their CPU time in the loaded eight-job run of
f40f3d7. Scaled the same way, the 117 top-level runs left need about 4,900
CPU seconds, and the unit testbenches, loop harness cases, mutant rows and
model self-tests about 2,800 more, so the run needs about 150 minutes on
this machine. That is over the 100 minutes held to two cores, and over the
120 minutes that CI allows a run.

Cuts for two cores
~~~~~~~~~~~~~~~~~~

We ran ``make -j6 ci`` on tree f7abba6 in a fresh clone with an empty HOME,
every recipe line under GNU time, while other jobs kept the load of the
eight-core machine between 10 and 14. The run passed in 67 minutes, and its
recipes took 16,693 CPU seconds:

.. list-table::
   :header-rows: 1

   * - Step
     - Recipes
     - CPU seconds
   * - Top-level runs, default build without counters
     - 113
     - 5,945
   * - Proofs
     - 14
     - 2,091
   * - Harness builds (four top-level, one loop)
     - 5
     - 2,467
   * - Top-level runs, default build with counters
     - 13
     - 1,455
   * - Unit testbench builds and shared runtime
     - 14
     - 1,244
   * - Top-level runs, minimal build without counters
     - 18
     - 825
   * - Loop harness cases
     - 20
     - 564
   * - Mutant rows
     - 59
     - 633
   * - Equivalence proofs of the surviving mutant rows
     - 3
     - 598
   * - Top-level runs, minimal build with counters
     - 6
     - 518
   * - Unit testbench runs, model self-tests, lint, elab and the rest
     - 
     - 353

The cuts since, each with the same checks:

* Six top-level runs keep the coverage counters in place of 19
  (``COUNTING_TOPS``). From the coverage data of this run, the six with the
  unit testbenches and the loop harness reach every cover point of both
  builds and miss 17 lines and branches of the default build and 8 of the
  minimal that the other 13 reached. The 13 runs cost about 1,430 CPU
  seconds with the counters and would cost about 400 without.
* Three proof tasks that repeat a case at another size left the proofs:
  ``whole3`` of the whole scheduler (256 CPU seconds in this run), ``starve5``
  of the candidate tree's wait (229) and ``wide4`` of the wide ring (472).
* tb_fft, tb_det, tb_host and tb_code compile their own C++ at -O0, which
  saves about 200 CPU seconds of build for 30 more of runs.
* 30 top-level runs simulate less time at the same checks (`Test lengths`_).

Summed from the figures of the f7abba6 run and the before and after runs of
`Test lengths`_, the cuts take about 3,700 CPU seconds off, so a run of this
tree needs about 13,000, or 108 minutes held to two cores. ``.ci/run`` of tree
2fd7005 in a fresh clone with an empty HOME passed in 58 minutes held to six
cores (``taskset -c 2-7``), beside the two-core run below and a layout on the
same cores, so that time says little. ``taskset -c 0,1 .ci/run`` of tree
0f33825, which has every cut but the shorter tests, ran beside those. After
119 minutes it had written all 154 top-level results, every one passing,
with the unit testbenches and mutant rows still to run, so that tree needs
more than 120 minutes on two cores. Its top-level runs took about the CPU time per run of the f7abba6 run, also in
the minutes when it had the machine to itself, so the machine gives a
two-core run no more than the figures above.

``taskset -c 0,1 .ci/run`` of tree d17ea40, in a fresh clone with an empty
HOME, passed in 57 minutes (3,415 s, 204 test results, 6 of 6 steps), about
half the estimate. The other six cores of the machine were nearly idle, and
each core runs one thread. That run's CPU time per recipe was not recorded,
so the gap between the estimate and the run was not traced.

The same command on tree 71b39ad passed in 66 minutes (3,933 s, 213 test
results, 6 of 6 steps, 127 minutes of user CPU time), while the layouts of
two units, synthesis, the gate-level tests and harness builds ran on the
other six cores for most of those minutes.

Where a run's time goes
~~~~~~~~~~~~~~~~~~~~~~~

We profiled two long tests on the default build's harness without counters
and one on the harness with counters, each built alone by dv/tb/tb.mk without
a profile, with ``perf record -F 499``. The samples were sorted by symbol into
the Verilated design (``Vchb_top*``), the Verilator runtime, the harness
(``tb::``), the reference model (``chb::``), the signal generator
(``chb::gen``) and the rest (the C library and the kernel). The counters are
the difference between the design's time in the two runs of
loop_delay_fixed, which simulate the same cycles.

.. list-table::
   :header-rows: 1

   * - Part
     - loop_delay_fixed, plain
     - loop_delay_fixed, counting
     - acq_handoff, plain
   * - Verilated design
     - 176.2 s (93.8%)
     - 176.2 s (43.5%)
     - 282.6 s (94.1%)
   * - Coverage counters
     - none
     - 195.0 s (48.1%)
     - none
   * - Verilator runtime
     - 7.6 s (4.0%)
     - 27.7 s (6.8%)
     - 11.5 s (3.8%)
   * - Harness
     - 2.3 s (1.2%)
     - 3.3 s (0.8%)
     - 3.7 s (1.2%)
   * - Reference model
     - 0.23 s (0.12%)
     - 0.20 s (0.05%)
     - 0.24 s (0.08%)
   * - Signal generator
     - 0.11 s (0.06%)
     - 0.12 s (0.03%)
     - 0.15 s (0.05%)
   * - Rest
     - 1.5 s (0.8%)
     - 2.8 s (0.7%)
     - 2.1 s (0.7%)
   * - Total
     - 187.9 s
     - 405.2 s
     - 300.2 s

The model, the generator and the harness take under 1.5% together, so their
C++ was left as it is. Nearly all of the runtime's part is
``VerilatedContext::assertCtlGet``, which the design's code calls for every
assertion it evaluates (3.5% of the plain runs and 6.3% of the counting run).
The design's time is spread over a few dozen large functions, and the
hottest of them holds the scheduler tree's loop over its 64 channel views.

The counting run made 21.2 billion counter increments, about 12,500 per core
cycle, 53% of them on branch points. Most come from loops inside clocked
blocks, where a line or branch point counts once per iteration. The bit count
of ``chb_loop_ss`` (line 263) alone makes 8% of them, and the sum stage of
``chb_corr_acc`` 18%. None of these can be dropped without losing points of the
report. The counters on the files of dv/ (the synchronizer and index models
of dv/sim and the checkers of dv/cover), which the report does not read, made
2.2% of the increments, and 5.6% in tb_sched, whose testbench holds its own
model. Leaving them out (``coverage_off`` for dv/) gained less than the
spread of our runs of tb_sched, so it was not kept.

Profile build
~~~~~~~~~~~~~

The default build's harness without counters is built in two steps
(``TB_PROFILE=1`` in dv/tb/tb.mk). It is first compiled with GCC's profiling
and runs a few short tests, and is then compiled again from their profile. A
failed profile run is printed in the harness's build output
(build/tb/default-plain/harness.out) and does not stop the build, because
the same test also runs on its own. Only the design's fast code and the
Verilator runtime take the profile flags (dv/tb/fast.mk). The harness, model
and generator, the slow code and the verilation are done once, and the
second step runs the Verilator makefile again on the same objects.

The runtime must stay in the profile. Built without it, the runtime took 6.4%
of loop_all64 against 2.9% with it, nearly all in ``assertCtlGet``. The harness, model and generator
gain under 0.5% from a profile, less than their compile costs.

We ran five of its tests on it and on the same harness built once, both at
the same time on a busy shared machine, each as ``tb_top --test <name>``.
Every result line was the same, as was the records digest of itf_latency,
and the CPU time fell by 23 to 30%:

.. list-table::
   :header-rows: 1

   * - Test
     - CPU seconds, built once
     - CPU seconds, from the profile
     - Less
   * - acq_target
     - 98.3
     - 68.9
     - 30%
   * - itf_apply_traffic
     - 49.6
     - 35.2
     - 29%
   * - loop_all64
     - 94.5
     - 69.5
     - 26%
   * - itf_latency
     - 88.3
     - 65.9
     - 25%
   * - wide_mixed_load
     - 44.9
     - 34.6
     - 23%

A second pair of runs, on the harness rebuilt from a fresh profile, took 29%
off itf_latency (92.5 to 65.5 CPU seconds) and 24% off wide_mixed_load (43.0
to 32.7).

The profile build now takes 919 CPU seconds and 462 s of wall time with two
jobs (``make -j2 build/tb/default-plain/harness.status``). The old flow took
1,223 CPU seconds measured the same way, and 1,270 in a complete ``make ci``
on a loaded machine. The files that the second step no longer compiles took
196 CPU seconds in a build with two jobs: 151 for the harness, model and
generator, 25 for the slow code and its header, and 21 for the verilation.
We ran the old and the new harness side by side on three tests, as
``tb_top --test <name>``. The result lines and the records digest of
itf_latency were the same, and the CPU times differed by less than the spread
of the runs:

.. list-table::
   :header-rows: 1

   * - Test
     - CPU seconds, old flow
     - CPU seconds, new flow
   * - itf_latency
     - 69.7
     - 66.8
   * - acq_target
     - 64.2
     - 64.8
   * - loop_all64, three pairs
     - 42.2, 36.7, 68.1
     - 50.9, 43.7, 41.6

A harness built once takes 408 CPU seconds (387 for the compile with two jobs
and 21 for the verilation), so the profile costs about 511 more. The 105 runs
on this harness take most of the 3,800 CPU seconds that the 123 runs without
counters took in a complete ``make ci`` on this tree. At 23 to 30% the profile
saves 1,000 CPU seconds or more, so it repays itself about twice over and
would still repay runs half as long. The minimal build's harness without
counters, with 17 runs, is built once.

The profile must cover every path that the tests take. Without
ca_one_channel among the profile runs (acq_noise_only, loop_min_delay_all64
at 0.7 ms and itf_cw_track), ca_one_channel itself ran in 84.4 CPU seconds
against 44.3 on the harness from all four runs, side by side, while
acq_target and loop_all64 ran 22% and 10% faster. Shorter runs of the same
four tests fail their own checks (at 0.6 ms ca_one_channel has fewer than two
epoch records and itf_cw_track misses its notch check), so the four profile
runs stay as they are.

Unit testbench builds
~~~~~~~~~~~~~~~~~~~~~

The 13 unit testbenches are built with the same Verilator options, so the
five files of the Verilator runtime were compiled 13 times with the same
flags, about 23 CPU seconds each time in tb_sched's build. They are now
compiled once into build/unit-runtime, from the makefile of an empty
testbench verilated with the same options and one delay, because without a
delay Verilator leaves the timing runtime out and compiles the rest with
other flags. Each testbench links those objects in place of its own
(``make build/unit-runtime/runtime.status`` took 18.2 CPU seconds). The
compile lines of the runtime are the same as in a unit build, and tb_sched
passed and wrote the same coverage data before and after.

We built tb_sched from clean in 233 CPU seconds before and 206 after, and the
runtime costs 22.8 CPU seconds in each build that compiles it, so a complete
``make ci`` saves about 13 × 22.8 - 18.2 = 278 CPU seconds. The coverage
data of tb_itf, tb_async_fifo and tb_loop_queue after the change are the
same, byte for byte, as those of a complete ``make ci`` before it.

Changes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Change
     - Applies to
     - CPU seconds saved in a complete ``make ci``
   * - Profile build compiles only the design's fast code and the runtime
       twice
     - the default build's harness without counters
     - 196
   * - Verilator runtime of the unit testbenches compiled once
     - 13 unit builds
     - 278

These save about 470 CPU seconds of a complete ``make ci``. The runs
themselves were not made cheaper, because more than 90% of their time is the
Verilated design's own. Other compiler and Verilator options for the design's
code (optimization levels, ``--output-split`` sizes) were not tried.

Test lengths
------------

The top-level runs take most of the CPU time of ``make ci``, and the CPU time
of a run grows with its simulated time. We shortened the costliest tests
where they still assert the same things on the same cases. No run was cut
below the records or epochs its checks count, and a short code replaced a
1,023-chip code only where the test needs many code periods and the code
length is not what it checks.

Each test ran before and after its change as ``tb_top --test <name>`` (with
``TOP_ARGS_<name>``) on the harness of its build without counters, compiled
once without the profile. The two runs of a test went side by side on the
shared machine, so the old one had the machine to itself after the new one
ended and its figure is somewhat low. Every run passed, with every record
compared with the model word by word. A run marked counting kept its
coverage counters when it was measured. Of those, only ``wide_overload`` and
the minimal build's ``core_reset_quiesce`` and ``smp_reset_mid_traffic``
still count (``COUNTING_TOPS`` in the Makefile, see `CI time`_).

.. list-table::
   :header-rows: 1

   * - Test
     - CPU seconds before
     - CPU seconds after
     - Simulated ms before and after
     - Change
   * - ``loop_coherent_rule``
     - 396
     - 102
     - 9.15 and 2.65
     - 256-chip code at 71 dB-Hz, 2.5 ms
   * - ``loop_phase_lock``
     - 351
     - 94
     - 8.14 and 2.34
     - 256-chip memory code, 2.2 ms
   * - ``acq_handoff``
     - 344
     - 235
     - 7.45 and 5.95
     - first dump awaited for 2.5 ms
   * - ``l5_track``
     - 284
     - 250
     - 6.90 and 4.61
     - 2 ms of updates, 2.2 ms after the restart
   * - ``loop_secondary_sync``
     - 228
     - 134
     - 5.53 and 4.22
     - dumps every 256 samples, the long code searched after 1,040
   * - ``loop_break_overrun``
     - 208
     - 91
     - 6.18 and 2.97
     - 64-chip memory code, restarts 0.375 ms, overrun hold of 1.5 rings
   * - ``loop_irq_causes``
     - 200
     - 130
     - 4.13 and 2.63
     - 0.75 ms before the stop, 1.25 ms to the lock loss
   * - ``loop_delay_fixed``
     - 186
     - 133
     - 4.24 and 3.49
     - start 6,000 samples ahead, 1.75 ms under traffic, 1.3 ms after the
       restart
   * - ``start_stop_every_lane``
     - 178
     - 38
     - 3.99 and 0.91
     - 64-chip Gold code, stops 600 and 800 blocks after the starts
   * - ``loop_ss_bounds``
     - 173
     - 134
     - 5.48 and 4.22
     - dumps every 256 samples, the full search after 1,040
   * - ``acq_handoff_wrap``
     - 171
     - 146
     - 4.82 and 3.32
     - first dump awaited for 1.5 ms
   * - ``loop_drop_last``
     - 168
     - 155
     - 4.41 and 3.49
     - 12,000 to 16,096 samples before each break
   * - ``loop_bit_sync``
     - 165
     - 80
     - 5.14 and 2.64
     - 64-chip memory code, 2.5 ms
   * - ``two_updates_one_block`` (minimal)
     - 135
     - 32
     - 3.65 and 0.84
     - 64-chip Gold code, pairs 4,096 samples apart
   * - ``loop_configs``
     - 129
     - 47
     - 3.16 and 1.66
     - 128-chip memory code, 1.5 ms
   * - ``loop_negative_doppler``
     - 129
     - 26
     - 3.14 and 0.89
     - 64-chip memory code, 0.75 ms
   * - ``two_updates_one_block``
     - 119
     - 28
     - 3.65 and 0.84
     - 64-chip Gold code, pairs 4,096 samples apart
   * - ``loop_delay_stop_edge``
     - 113
     - 50
     - 2.74 and 1.85
     - three runs of 0.5 ms
   * - ``start_stop_every_lane`` (minimal)
     - 101
     - 24
     - 3.99 and 0.91
     - 64-chip Gold code, stops 600 and 800 blocks after the starts
   * - ``loop_all64``
     - 97
     - 26
     - 2.48 and 0.88
     - C/A codes cut at 256 chips, 0.6 ms
   * - ``acq_confirm``
     - 152
     - 92
     - 7.28 and 1.94
     - fast C/A code
   * - ``acq_handoff``
     - 126
     - 45
     - 5.95 and 1.64
     - fast C/A code, four Doppler bins, waits of 2.5 and 2 periods
   * - ``acq_handoff_epoch``
     - 156
     - 76
     - 5.54 and 1.73
     - fast C/A code, epochs once a period
   * - ``acq_handoff_epoch`` (minimal)
     - 121
     - 32
     - 5.54 and 1.73
     - fast C/A code, epochs once a period
   * - ``vector_handoff_entry``
     - 112
     - 70
     - 5.51 and 1.58
     - fast C/A code, four Doppler bins
   * - ``acq_core_reset`` (counting)
     - 150
     - 104
     - 2.40 and 1.59
     - fast C/A code after the restart
   * - ``l5_short_cycle``
     - 114
     - 83
     - 5.05 and 2.52
     - codes placed at chip 8,000 near the starts, waits that end on dumps
   * - ``wide_overload`` (counting)
     - 127
     - 101
     - 2.07 and 1.67
     - 0.4 ms of overload

The last eight rows were measured differently. Their old runs used the
harnesses that ``make ci`` had built for the unchanged tree, which for the
default build without counters is compiled from a profile, and their new runs
a harness compiled without it, so those rows understate the saving. Both
runs of each pair shared a loaded machine with other work. ``acq_handoff``
appears twice because it was shortened twice. The two counting runs
(``acq_core_reset`` and ``wide_overload``) wrote their coverage data before
and after, and the new runs reach every point that the old ones reached among
the points of both builds. The old harness was built from RTL whose line
numbers differ in four files, so 291 of its 7,272 points have no counterpart.

Of the runs in this table, only ``wide_overload`` still keeps its coverage
counters in CI.

The eight loop engine tests that run without counters (``loop_break_overrun``,
``loop_secondary_sync``, ``loop_ss_bounds``, ``loop_bit_sync``,
``loop_configs``, ``loop_delay_stop_edge``, ``loop_negative_doppler`` and
``loop_all64``) were measured the same way on a later tree, the old and the
new test on harnesses compiled from the same objects, except that the two
runs of a test did not go side by side. They took 1,242 CPU seconds before
and 588 after. The machine was shared, and the CPU time per simulated
millisecond varied by up to a third between runs, so the simulated times are
the firmer comparison. The three loop engine tests that counted when they
were measured keep their lengths. Shortened versions of them passed, but
each missed points that its old run reaches on the same RTL. They no longer
count in CI (``COUNTING_TOPS``), so those of the points below that no unit
testbench, loop harness case or counting run reaches count as missed in the
report:

* ``loop_drop_last`` with four breaks instead of six, and with six breaks
  but 4,000 samples less before each, missed the correlator's branch for a
  channel that a ring overwrite has stopped (``chb_corr``) and the branch of
  ``chb_cover_buf`` that flags a failed correlator read.
* ``loop_delay_fixed`` on a 64-chip code missed the cover point
  ``rate_update_last_sample`` of ``chb_cover_nco`` and four read cases of the
  global loop registers (``chb_loop_regs``).
* ``loop_irq_causes`` on a 64-chip code missed ``rate_update_last_sample`` and
  ``code_epoch_last_sample``, the shadow refill of a memory code
  (``chb_code``), and the split and the wrap of a record burst at the ring
  end (``chb_host_master``).

The checks still hold for these reasons:

* ``loop_coherent_rule`` compares the code discriminators of the first eight
  dumps at the two amplitudes and counts negative prompts. The discriminator
  is taken over the prompt mean, so the code length does not enter it, and
  71 dB-Hz over 256 chips gives each dump the SNR that 65 dB-Hz gave over
  1,023. The data bits still change every two periods. Each channel has 10
  loop records (8 are needed), and the largest difference was 150 against a
  bound of 310.
* ``loop_phase_lock`` needs six loop records and four phase-test passes for
  the lock flag, and has nine. Note that the Doppler rate of 400 Hz/s adds
  0.001 cycle of phase over 2.2 ms and added 0.013 cycle over 8 ms, both far
  inside the limit of 0.08 cycle, so the rate did not decide the phase check
  before either.
* ``loop_delay_fixed`` still writes ``LOOP_DELAY`` while A is armed, 24 times
  under traffic, and once after the stop. B runs 1.75 ms, seven periods of
  0.25 ms (six loop records are needed), and A runs 1.3 ms after the
  restart, five periods (more than four are needed).
* ``loop_drop_last`` keeps its six breaks and their holds. A generation runs
  at least 17,900 samples before its break, four dumps of 4,092 samples
  (three are needed), and the check of 20 loop records per channel passes.
  Three updates were dropped, all after a hold.
* In ``loop_irq_causes``, A has reached its code-lock count of 4, as the test
  checks, when the threshold is raised after 0.75 ms of tracking, the
  refused stop and the hold of the memory port. The fourth failing dump,
  which clears the lock and raises ``lock_lost``, closes 65,536 samples after
  the change, inside the 1.25 ms that follow it.
* ``loop_break_overrun`` runs on a 64-chip memory code, a dump every 4,096
  samples. The hold before the break, 4,500 samples, is still about a dump
  interval. The channels start within 2,192 samples, so 0.375 ms gives each
  at least four loop records after a restart (more than three are needed).
  The overrun hold is one ring of 65,536 samples and eight dump intervals,
  and all four channels were still stopped by overrun, each with one
  dropped update.
* In ``acq_handoff`` and ``acq_handoff_wrap``, the first dump of the
  handed-off channel closes at the ``int_len``-th code epoch after ``S_h``,
  which lies 200 and 150 words ahead of the writer. The waits are 2.5 ms for
  two periods and 1.5 ms for one.
* ``l5_track`` accepted 90 updates, 44 on lane 15 (8 and 2 are needed), and
  the channels that integrate over two periods still close two dumps.
* ``two_updates_one_block`` and ``start_stop_every_lane`` truncate the C/A
  code of their channels at 64 chips, as the command rules tests do. At the
  block-aligned rate or the satellite's, a period is 4,096 samples, so each
  update pair meets a code epoch on lane 6 (the test now checks that), and
  every channel dumps before its stop (61 dumps against 44).
* ``loop_secondary_sync`` and ``loop_ss_bounds`` close a dump every 256
  samples instead of 320. Their chip rate lies 10^-5 below a quarter of the
  sample rate, so the aided code rate of the channel at +1,500 Hz stays
  within the limit of 2^30. A full history of 1,024 signs needs 1,024
  dumps, and the long code is searched after 1,040 dumps instead of 1,100
  and 1,090, so neither run can be much shorter. In
  ``loop_secondary_sync`` six of the nine searches were checked against the
  newest dump's chip (two are needed).
* ``loop_bit_sync`` runs on a 64-chip code, so 2.5 ms still closes 40 dumps
  (30 are needed) over bits of five periods.
* ``loop_negative_doppler`` runs on a 64-chip code, so 0.75 ms still closes
  13 dumps (eight are needed). The carrier phase starts just above zero as
  before.
* ``loop_configs`` runs on a 128-chip code, a period of 8,192 samples, so
  every channel still has the four loop records it needs after 1.5 ms, and
  the weakest channel (44 dB-Hz) integrates for 125 µs.
* ``loop_all64`` cuts the C/A codes of its channels at 256 chips, and the
  generator sends the same 256 chips of each Gold code. A dump closes every
  0.25 ms, so 0.6 ms gives every channel two loop records, and the
  occupancy was 65.48% against 65.47% with the full codes (at most 70% is
  allowed).
* ``loop_delay_stop_edge`` runs 0.5 ms after each of its three starts
  instead of 0.8 ms. Its two channels had 47 loop records, and each must
  have 20, so the runs cannot be much shorter.

``data_bit_edge`` placed no data edge inside a dumped integration. Its bits
were counted from one period before the code phase, so on its seed the two
dumped integrations covered periods 0 and 1 and then 2 and 3, and the only
edge among them fell on the boundary at period 2. Its bits now start at
period 0, the edge at period 3 lies inside the second integration, and the
test counts the edges inside its dumped integrations against the generator
and fails without one.

The tests below were measured another way. The old version of each was linked
into the harness of the new one, built without the profile, with counters for
the runs marked counting, which keep them in CI. The runs went one after the
other on the loaded machine, so two runs of the same simulated length can
differ by a third in CPU time, and the simulated time is the better measure.
Every run passed, and each counting run reached every line, branch and cover
point that its old version reached. Except for ``code_ram_in_use``, which has
a 256-chip memory code, and ``stop_discards_updates``, which already had a
64-chip code, every channel of these tests starts on the C/A code truncated
at 64 chips.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU seconds before
     - CPU seconds after
     - Simulated ms before and after
     - Change
   * - ``core_reset_quiesce`` (minimal, counting)
     - 203
     - 72
     - 3.30 and 1.50
     - quiesce of 60,000 cycles, 12,000 samples after the restart
   * - ``code_epoch_lane15``
     - 141
     - 66
     - 4.71 and 1.56
     - epochs 16,384 samples apart, 0.3 ms after the
       lagging start
   * - ``smp_reset_mid_traffic`` (minimal, counting)
     - 141
     - 72
     - 2.35 and 1.40
     - 12,000 samples after the restart
   * - ``ring_fill``
     - 138
     - 18
     - 4.44 and 0.57
     - reader paused for 8,200 samples
   * - ``multi_channel``
     - 137
     - 47
     - 4.40 and 1.40
     - 1 ms, epochs 16,370 samples apart
   * - ``gain_dc_under_traffic``
     - 131
     - 55
     - 4.27 and 1.71
     - 1.2 ms of applies
   * - ``data_bit_edge``
     - 129
     - 32
     - 4.21 and 0.96
     - the satellite on the same 64 chips, 0.75 ms
   * - ``code_ram_in_use``
     - 122
     - 37
     - 4.10 and 1.06
     - 256-chip memory code, restart 4,800 samples
       after the stop
   * - ``all64_random_updates``
     - 118
     - 62
     - 3.33 and 1.33
     - 1 ms of updates, epochs 16,370 samples apart
   * - ``core_reset_quiesce``
     - 118
     - 53
     - 3.30 and 1.50
     - quiesce of 60,000 cycles, 12,000 samples after the restart
   * - ``negative_doppler_wrap``
     - 115
     - 59
     - 3.30 and 1.30
     - 1 ms
   * - ``stop_discards_updates`` (counting)
     - 103
     - 76
     - 1.82 and 1.17
     - each stop 4,500 samples ahead, run to sample 70,000
   * - ``real_if_track``
     - 94
     - 30
     - 3.17 and 0.92
     - 0.75 ms
   * - ``smp_reset_mid_traffic``
     - 83
     - 46
     - 2.35 and 1.40
     - 12,000 samples after the restart

The 14 runs took 1,773 CPU seconds before and 724 after.

The checks still hold for these reasons:

* At the nominal rate a 64-chip period is 4,096 samples, so the shorter runs
  close more dumps than the old ones (69 against 14 in ``multi_channel``,
  where 8 are needed). In ``multi_channel`` and ``all64_random_updates`` the
  measurement epochs come every 16,370 samples with the fraction 2/5, and
  four epoch records were checked in each.
* ``all64_random_updates`` accepted 121 updates, 47 of them on lane 15 (more
  than 20 and 3 are needed).
* ``negative_doppler_wrap`` checked five epoch records (four are needed).
* ``gain_dc_under_traffic`` applies new front-end settings at least four
  times in 1.2 ms, and its six channels dump every 4,096 samples between them.
* In ``code_epoch_lane15``, a 64-chip period at the block-aligned rate is 256
  blocks and the measurement epochs are 1,024 blocks apart, so both stay on
  lane 15. The lagging channel starts about 11,500 samples behind the pins and
  catches up across the wrap of the sample ring. Every dump of the lone
  channel was on lane 15, and four epoch records were checked (three are
  needed).
* ``data_bit_edge`` gives the satellite the channel's 64 chips, so bits of
  three periods and integrations of two keep their arrangement, and one data
  edge fell inside a dumped integration, as in the old run.
* In ``ring_fill``, two periods unread give the 32 channels 64 records against
  the 51 slots of the ring, and 17 were dropped.
* ``code_ram_in_use`` reads eight code RAM words per period, and each pass
  still writes every word while the channels read them. Its memory-code
  channels close three dumps or more, and 11 dumps were checked, as before.
* ``core_reset_quiesce`` and ``smp_reset_mid_traffic`` still run to sample
  70,000 before the quiesce or the reset, so the sample ring is full and the
  first histogram window has closed, as in the old runs. The quiesce of
  60,000 cycles (9,800 samples) spans two periods of every channel, whose
  records are dropped, and 12,000 samples give each channel two dumps after
  the restart.
* ``stop_discards_updates`` keeps its six rounds and their counts with the
  updates 1,000 to 4,000 samples from the stop. Its earliest update (3,000
  samples before the stop) and the model's hold (3,500) are still ahead of
  the writer in every round. The run to sample 70,000 at the end reaches the
  full sample ring and the histogram window, which the counting run of the
  old test reached.

Fast C/A code
~~~~~~~~~~~~~

Several acquisition tests search the GPS C/A code at four times its chip
rate (4.092 Mcps), a period of 0.25 ms. The decimation step, the Doppler
bins (2,000 / C Hz), ``ACQ_CHIP_RATE`` and ``ACQ_AID`` are scaled with it, so
a search keeps its 1,024 bins, four phases and four decimated samples a chip,
and captures, dwells and dumps come four times as often. The C/N0 is 6 dB
higher than the figure the test names, so that a period holds the SNR that
1 ms held. At the named C/N0 the detections were marginal: repeated searches
at 54 dB-Hz gave a peak 15 to 21 times the mean cell against a threshold of
13, and two of six were missed.

* ``acq_confirm`` keeps its 3 of 5 cases. The satellite that passes is
  confirmed by three passing dwells, and the one 2,000 ppm fast moves two
  bins a period, so its three dwells fail.
* ``acq_handoff``, ``acq_handoff_epoch`` and ``vector_handoff_entry`` keep
  their handoffs, refusals and latch checks. The epochs of the first two come
  once a period, so the long lead of ``acq_handoff_epoch`` (one epoch period
  and 300 words) still puts an epoch between the arm word and ``S_h``. The
  loops of ``vector_handoff_entry`` are set for an update period of 0.25 ms
  and a code aid of 4.092 Mcps. ``acq_handoff`` and ``vector_handoff_entry``
  search four Doppler bins in place of eight, with the satellite on bin 2.
* In ``acq_core_reset`` only the search after the restart takes the fast
  code, and the sky holds the satellite at both rates. The search that the reset ends keeps the 1 ms code and its 4,200
  words of ring, because with the fast code there the run missed the
  realignment of an FFT frame after an odd gap (``chb_det_power``), which the
  1 ms search reaches before the reset.

``wide_overload`` had the same 8 channels stopped by overrun and 56 still
running after 0.4 ms of overload as after 0.8 ms. The 1.05 ms that fill the
wide ring, so that the channels can start at its depth, are unchanged.

In ``l5_short_cycle`` both L5 codes are placed at chip 8,000 on sample 13,000,
so every Gold-code case starts within 0.2 ms of the others. Channel 6 stops
at the code epoch after its first dump, the searches run once the restarted
and the idle channel have closed their dumps at X, and the run ends when
every case has two dumps. The case that starts on chip 0 sets the length.

These tests were left as they are:

* ``acq_exponents_apart`` keeps the 1 ms code. With the fast code its tone
  row took the same exponent as the others, whether the tone kept its power
  or had four times it, and most of its 4.26 ms is the four periods of its
  capture.
* ``l5_acq`` and ``wide_acq`` search at the C/N0, threshold and coherent
  length whose detection rates were measured. The four periods of 1 ms that
  they capture, and the dump after the handoff, are most of their runs.
* ``l5_track`` was shortened before, and its channels that integrate over
  two periods need the 4 ms that give them two dumps.
