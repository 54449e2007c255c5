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
     - 0.02
     - 0.02%
     - 0.013%, 0.016%
   * - 2,048
     - 0.03
     - 0.03%
     - 0.043%, 0.049%
   * - 4,096
     - 0.08
     - 0.20%
     - 0.15%, 0.17%

The worst row at 4,096 bins is that of the BOC code of 2,000 chips, whose code
bins mostly straddle a half-chip edge. The largest inverse component of the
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
loop engine the random case of the loop harness.

Acquisition sensitivity
-----------------------

``make acq-sensitivity`` runs the model on generated skies over fixed seeds
and compares the detection and false-alarm rates with those of a
non-coherent square-law detector. It takes about five minutes, so it runs
outside CI. Each search has 1,024 bins, 8 Doppler bins spaced ``1 / T``
apart (1 kHz at 1 ms, 100 Hz at 10 ms) and one phase, 8,192 cells in all, so
that the cells hold nearly independent noise. The satellite (GPS PRN 5) sits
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

Loop engine
-----------

The reference model holds the loop engine of doc/interface.rst in integer
arithmetic. It takes the dumps of loop-owned channels as it closes them, arms
each update for ``X + LOOP_DELAY`` and predicts the loop record, which the
top-level harness compares word by word with the record in memory. The
scheduler holds a loop-owned channel until its update is armed, so the model
judges the update from the channel's own commands: an update at or after the
channel's stop is refused, and any other is accepted.

The top-level tests of loop-owned channels run in the default build only.
They cover phase lock of a GPS C/A channel through a Doppler rate, data-bit
edges inside integrations, negative Doppler through a carrier-phase wrap,
bit sync at the generator's edges, the secondary-code search on a memory
code, all 64 channels at 65.4704 Msps, a restart on another satellite, 4.092
Msps with a ``LOOP_DELAY`` of 65,535, the coherent rule at two amplitudes
and under data bits, a lock loss, eight channels that differ in every loop
setting, and 64 channels on 64-chip codes at the shortest ``LOOP_DELAY``
(128). Each also checks that a loop record directly follows its dump, and
compares ``LOOP_STATUS`` with the model after the closing stops. A loop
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

Formal proofs
-------------

``make formal`` checks four wrappers of rtl/common and the ring writer with
SymbiYosys, each through a formal wrapper in dv/formal that counts what goes
in and out and follows one freely chosen word or record.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Properties
     - Result
   * - ``chb_async_fifo``
     - 4 words of 2 bits, two free clocks
     - Words leave in order and once each, no read when empty, no write when
       full, each gray pointer changes by at most one bit per edge, a written
       word is offered within 2 read-clock edges, and freed space is seen
       within 2 write-clock edges
     - Proved
   * - ``chb_fifo``
     - 3 and 4 words of 2 bits
     - Words leave in order and once each, and count, valid and ready are
       exact
     - Proved
   * - ``chb_sync_pulse``
     - 2 stages, two free clocks
     - Each pulse offered while not busy gives exactly one destination pulse,
       within 3 destination-clock edges, and the source is free again within
       2 of its own edges after that
     - Proved
   * - ``chb_sync_data``
     - 2 bits, 2 stages, two free clocks
     - Each accepted transfer is delivered exactly once with its data, within
       3 destination-clock edges
     - Proved
   * - ``chb_host_master``
     - 2 records and 8 bursts in flight, records of 1 to 4 words, one 4 KiB
       ring
     - Records are published in order and once each, only after every word
       is written and every burst answered, only if every answer or the
       lost-record marker's answer was OKAY, and at the offset after their own
       length. A ring freezes only after a failed marker.
     - Bounded, 20 cycles

The four proofs are unbounded, by IC3 (the abc pdr engine). k-induction does
not converge on these wrappers, which see the units only at their ports. The
two clocks of a crossing are free inputs under Yosys's multiclock mode, so
their edges fall in any order, ties included. Each side of a crossing is held
in reset for its first two edges and runs once both sides have had them, so a
reset of one side alone is not covered. The synchronous FIFO may be reset in
any cycle. The proof script brings the gray pointers out to the wrapper as
ports.

The ring writer's check is bounded at 20 cycles (abc bmc3), because IC3 had
not converged after several minutes and each further cycle roughly doubles the
time. Its memory slave answers bursts in order, each only after its address
and last beat, with any response code and any handshake delays. Covers in the
same file show that a record published over its marker, a frozen ring and a
second published record are reached within the depth (at cycles 15, 15 and
17).

The Verilog reader of the proofs takes no implication, so the units are read
without their own assertions and each property is written as a clocked
assertion of one expression. The same assertions then run as concurrent
assertions in the simulator, on the wrappers under random clocks and stimulus
(dv/formal/tb_fv.sv).

Coverage
--------

``make coverage`` builds the unit testbenches and both harnesses again with
Verilator's line coverage, runs the tests of ``make test`` with the same seeds
and arguments, and merges the results over the files in rtl/ for each build.
A line counts as covered when every coverage point attached to it was
reached, as in the annotation summary of verilator_coverage. Branches are the
points that Verilator's line coverage marks as branch, the two arms of every
if and of every ?: operator. Later arms of an else-if chain and case items
are line points in Verilator, so they count in the line figure only. Every
exclusion is listed with its reason in dv/coverage/exclusions.tsv, and the
annotated sources are written to build/coverage/annotated.

