Verification
=====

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
base, the host and the asynchronous FIFO, each under Verilator and again in the simulator, with
random initial state and assertions on.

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
shifted copy of the code row must peak at its shift. The cache is checked
against a list model of the recency order.

dv/mutants/mutants.tsv lists 30 deliberate test bugs, one line each, drawn
once across the units with half in control logic. Each is applied to a copy
of the tree and run against the unit test named in its row.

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

