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
transforms, detection, confirmation, handoff and spectrum cache of the
interface note in fixed point. The design's record gives it two values that
depend on the writer's position, each dwell's ``P_g`` and the handoff sample
``S_h``, and the model checks both against the bounds their formulas allow for
the writer positions read before the start and after the record. Its
self-test writes the correlation surfaces of a few searches, and
dv/model/check_acq_numpy.py correlates the same folded rows again with
NumPy's floating-point FFT. The two surfaces, each normalized to its largest
cell, must share the peak cell and agree within 0.05 of the peak at every
size. The self-test also transforms the code rows of GPS C/A PRNs 1 to 32 at
1,024, 2,048 and 4,096 bins and of a few random memory codes, and no
component of their spectra may saturate. The acquisition tests (``acq_*``) compare every result record word by word and
every dump of a handed-off channel with the model. ``make acq-coherent10``
runs the 10-period coherent searches, which read 10 ms of samples per
capture, outside CI.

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

Loop engine
-----------

The reference model holds the loop engine of doc/interface.rst in integer
arithmetic. It takes the dumps of loop-owned channels as it closes them, arms
each update for ``X + LOOP_DELAY`` and predicts the loop record, which the
top-level harness compares word by word with the record in memory. The
scheduler holds a loop-owned channel until its update is armed, so the model
judges the update from the channel's own commands: an update at or after the
channel's host stop is refused, and any other is accepted. A stream break or
an overrun stop drops the updates the judge has not ruled on yet, which
depends on timing, so the harness takes a record with the ``dropped`` bit in
place of the model's, with ``refused`` clear and every other field equal. The
tests check that drops fall only on the last dumps before the event and
never set ``LOOP_STATUS.refused`` or ``IRQ_STATUS.loop_refused``.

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

