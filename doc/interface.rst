Cahaba-GNSS interface specification
===================================

This note specifies what is seen at the ports and registers of ``chb_top``.
It is written so that a reference model and tests can be built from it alone.
Where two requests can meet on one address or resource, the outcome is given,
or the order is stated to be free.

All multi-bit fields are little-endian. Signed values are two's complement.
"Sample index" always means the 48-bit index defined in `Sample index`_.
``>>>`` is an arithmetic shift right, ``floor`` rounds towards minus infinity.


Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default build
     - Minimal build
     - Meaning
   * - ``NUM_STREAMS``
     - 2
     - 1
     - Antenna streams (rings, front-end paths)
   * - ``HAS_WIDE``
     - 1
     - 0
     - Wide second-band stream (see `Wide stream`_)
   * - ``HAS_ITF``
     - 1
     - 0
     - Pulse blanking and notch filters
   * - ``HAS_LOOP``
     - 1
     - 0
     - Hardware tracking loops and vector tracking (see `Vector tracking`_)

Registers of an absent unit read as zero and ignore writes. The ``BUILD``
register reports the options.


Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``i_core_clk``
     - in
     - 1
     - 
     - Core clock, 400 MHz
   * - ``i_core_rst_n``
     - in
     - 1
     - core
     - Synchronous active-low core reset
   * - ``i_smp_clk``
     - in
     - 1
     - 
     - Sample clock, up to 65.4704 MHz, asynchronous to the core clock
   * - ``i_smp_rst_n``
     - in
     - 1
     - smp
     - Synchronous active-low sample-domain reset
   * - ``i_smp_i``
     - in
     - ``NUM_STREAMS`` x 8
     - smp
     - Per stream: I sample (complex mode) or first real sample (real-IF mode), signed
   * - ``i_smp_q``
     - in
     - ``NUM_STREAMS`` x 8
     - smp
     - Per stream: Q sample (complex mode) or second real sample (real-IF mode), signed
   * - ``i_wide_i``
     - in
     - 2 x 8
     - smp
     - Wide stream I samples, signed. Element 0 is wide sample ``2n``, element
       1 is ``2n+1`` (see `Wide stream`_). Ignored without ``HAS_WIDE``
   * - ``i_wide_q``
     - in
     - 2 x 8
     - smp
     - Wide stream Q samples, in the same order
   * - ``o_smp_run``
     - out
     - 1
     - smp
     - High while the front end takes samples (see `Sample index`_)
   * - ``i_time_mark``
     - in
     - 1
     - async
     - Time-mark input, rising edge is timestamped
   * - ``o_pps``
     - out
     - 1
     - core
     - Pulse-per-second output
   * - ``o_irq``
     - out
     - 1
     - core
     - Level interrupt
   * - ``i_axil_*`` / ``o_axil_*``
     - 
     - 
     - core
     - AXI4-Lite slave: 17-bit byte address, 32-bit data
   * - ``o_axi_*`` / ``i_axi_*``
     - 
     - 
     - core
     - AXI4 write-only master: 40-bit address, 64-bit data

The AXI4-Lite slave has the channels AW (``awvalid``, ``awready``,
``awaddr[16:0]``, ``awprot[2:0]``), W (``wvalid``, ``wready``,
``wdata[31:0]``, ``wstrb[3:0]``), B (``bvalid``, ``bready``, ``bresp[1:0]``),
AR (``arvalid``, ``arready``, ``araddr[16:0]``, ``arprot[2:0]``) and R
(``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``). Inputs are named
``i_axil_<signal>`` and outputs ``o_axil_<signal>``.

The AXI4 master has the channels AW (``awvalid``, ``awready``, ``awid[3:0]``,
``awaddr[39:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``,
``awcache[3:0]``, ``awprot[2:0]``), W (``wvalid``, ``wready``,
``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``) and B (``bvalid``, ``bready``,
``bid[3:0]``, ``bresp[1:0]``), named ``o_axi_<signal>`` and
``i_axi_<signal>`` by direction. It has no read channels. ``awid`` is always
zero, ``awsize`` is 3, ``awburst`` is INCR, ``awcache`` is 0011 and
``awprot`` is 000. Every ``wstrb`` is all ones.


Clocks and resets
-----------------

Each clock domain has its own synchronous reset, which acts only on edges of
its own clock, so at power-up both resets must be applied with their clocks
running. Until the sample-domain reset has acted, ``STATUS.time_valid``,
``TIME_NOW`` and ``FE_STATUS`` are undefined. No port accepts a transfer while
the logic behind it is in reset.

* Core reset (``i_core_rst_n`` low). The AXI4-Lite slave holds ``awready``,
  ``wready`` and ``arready`` low and ``bvalid`` and ``rvalid`` low. The AXI4
  master holds ``awvalid``, ``wvalid`` and ``bready`` low. These outputs are
  flops with no path from any input in the same cycle, so they are low from
  the first clock edge that samples the reset, not before it. Every register returns to its
  reset value (the loop coefficients ``LOOP_K`` and the geometry table
  ``VEC_GEOM`` excepted, see `Loop engine (0x0800, default build)`_), so the
  front end is disabled, every channel is idle and the time base is invalid.
  Every vector set is freed and a sweep stops (`Retirement and clearing`_).
  A transfer in flight on either AXI port is abandoned.
  The integrator must quiesce the block before a core reset (see
  `Quiesce and idle`_) and reset the interconnect port with the core.
* Every core reset is a stream break, so ``IRQ_STATUS.stream_break`` is set
  after power-on, and ``FE_STATUS.ready`` rises about eight sample clocks
  after the reset ends.
* First access after core reset. The slave accepts an AXI4-Lite request in
  the first cycle after ``i_core_rst_n`` is sampled high, and answers it as it
  would any other.
* Sample-domain reset alone (``i_smp_rst_n`` low while the core runs). The
  front end ignores its sample inputs and ``o_smp_run`` is low. The core sees
  a stream break (see `Stream break and restart`_) within 16 core cycles after
  the reset is sampled, and the front end stays out of service until
  ``FE_STATUS.ready`` is set again. The break aborts a sweep and clears the
  vector sets, and the vector tables keep their contents (`Retirement and
  clearing`_).

Stream break and restart
~~~~~~~~~~~~~~~~~~~~~~~~

A stream break happens when ``FE_CTRL.enable`` is cleared while running, when
a sample-domain reset is seen, or when the core is reset (which clears the
enable). On a break the core:

* stops every channel (state idle) and sets ``CH_STATUS.break`` on each
  channel that was armed or active, with no dump for the open integration;
* aborts an acquisition in progress with the stream-break error;
* drops the loop updates of dumps already taken by the loop engine (see
  `Updates, records and refusals`_), clears the vector sets and aborts a
  sweep (see `Retirement and clearing`_);
* marks the time base invalid (``STATUS.time_valid`` = 0, ``TIME_NOW`` reads
  0), closes open measurement epochs without a record and clears
  ``TIME_CTRL.pps_en``, so the host arms the PPS again;
* sets ``IRQ_STATUS.stream_break``.

The front end then runs an acknowledged stop sequence. The core requests a
stop of the sample side, the sample side stops writing, clears its sample
index and both sides of the sample FIFO are reset together, and the sample
side acknowledges. Only then is ``FE_STATUS.ready`` set. ``FE_CTRL.enable``
is a level: while it is 1 and ``FE_STATUS.ready`` is 1 the front end starts,
so a host that clears and sets the enable within a few cycles gets a full
break and restart, never a missed one. A new run always starts at sample
index 0.


Sample index
------------

The sample index counts front-end output samples since the front end last
started. Sample ``n`` is the one taken at the ``n``-th rising edge of
``i_smp_clk`` (counting from 0) that samples ``o_smp_run`` high (the first is
the edge after the one at which ``o_smp_run`` rises). ``o_smp_run`` stays
high until the next stream break, so sample ``n`` is taken ``n`` clock
periods after sample 0. In real-IF mode that edge takes two input samples and
yields one output sample (see `Front end`_). The instant of sample ``n`` is
that rising edge.

Both streams share the index. Ring word ``w`` of either stream holds samples
``16w`` to ``16w+15``. Every internal latency is compensated so that the
ring, the correlator, the measurement epochs and the PPS use the same index.

The index is 48 bits wide and wraps to 0 after ``2^48 - 1`` (49.8 days at
65.4704 Msps), and word indices wrap after ``2^44 - 1``. A wrap is not an
event. Every comparison of two indices in this document is taken modulo
``2^48`` over a half-range window, and every sum or difference of indices
(epoch steps, the PPS advance, ``X + D`` of a loop-owned channel, the handoff
sample) is taken modulo ``2^48``. For indices ``a`` and ``b`` with
``d = (a - b) mod 2^48``:

* ``a`` is later than ``b`` when ``1 <= d <= 2^47 - 1``;
* ``a`` equals ``b`` when ``d = 0``;
* ``a`` is earlier than ``b`` otherwise, so ``d = 2^47`` counts as earlier.

"At or after" means not earlier, and "at or before" means not later. Word
indices compare in the same way modulo ``2^44``, with ``2^43`` in place of
``2^47``. A relation written with ``<``, ``<=``, ``>`` or ``>=`` between
indices in the sections below reads as earlier, at or before, later and at
or after. An index that lies more than ``2^47`` samples ahead of the live
index therefore lies behind it, so a command, epoch, PPS time or capture
start placed that far ahead is taken as in the past.

Channel progress, measurement epochs and vector sets are compared in wide
samples, where main sample ``n`` counts as ``2n`` modulo 2^48 (see `Wide
stream`_). Four rules therefore use a window of ``2^45`` samples in place of
``2^47``, in every build: a start that far ahead of its ring writer is
refused as ``start_old`` (see `Commands`_), a vector commit that far ahead of
``TIME_NOW + LOOP_DELAY`` is refused as ``late`` (see `Commit`_), an epoch
that far ahead of ``RING_WR_WORD`` waits before it opens (see `Measurement
epochs`_), and the ``start_epoch`` rule no longer applies once the last
completed epoch lies that far behind ``RING_WR_WORD``.


Front end
---------

Per stream the front end produces one complex 4-bit sample per index.

Input modes (``FE_CTRL.mode``, changed only while ``FE_STATUS.running`` is 0;
a write while running is ignored):

* Complex (0). ``u_I = 128 * i_smp_i``, ``u_Q = 128 * i_smp_q``.
* Real IF (1). Input samples ``x[2m] = i_smp_i`` and ``x[2m+1] = i_smp_q`` of
  edge ``m``. The IF NCO phase ``phi`` (32 bits, 0 at start) advances by
  ``FE_IF_STEP`` after every input sample, so ``x[k]`` uses
  ``phi[k] = k * FE_IF_STEP mod 2^32``. With ``t = phi[k][31:28]``,
  ``z[k] = (x[k] * C[t], -x[k] * S[t])`` where
  ``C[t] = round(127 * cos(2 pi (t + 0.5) / 16))`` and
  ``S[t] = round(127 * sin(2 pi (t + 0.5) / 16))`` (round half away from
  zero). The half-band filter and 2:1 decimation give
  ``u[m] = (sum_{i=0..6} h[i] * z[2m+1-i] + 16) >>> 5`` per component, with
  ``h = [-1, 0, 9, 16, 9, 0, -1]`` and ``z[k] = 0`` for ``k < 0``.

DC removal, per component, with ``k = FE_DC_SHIFT`` (0 to 15) and a 32-bit
signed accumulator ``a`` reset to 0 at start:
``d = u - (a >>> 16)``; then, if ``k > 0``, ``a = a + ((d * 2^16) >>> k)``.
With ``k = 0`` the accumulator holds its value (0 from a start, so
``d = u``). The product ``d * 2^16`` is formed at full width and the
accumulator wraps at 32 bits.

Gain and requantization, per component, with ``g = FE_GAIN`` (12-bit
unsigned): ``p = d * g``, ``q = clamp((p + 2^19) >>> 20, -8, 7)``. In complex mode
``g = 512`` divides the 8-bit input by 16 with rounding.

The ring sample is ``{q_Q[3:0], q_I[3:0]}``: byte ``j`` of a 128-bit ring word
(bits ``8j+7:8j``) is sample ``16w+j`` with I in the low nibble.

AGC histogram, per stream. Over each window of ``2^FE_HIST_CFG.log2_window``
samples (10 to 20), aligned to multiples of the window in the sample index,
eight counters count the components (I and Q both) with magnitude
``min(|q|, 7)`` equal to 0 to 7. At the end of each window the counts are
copied to ``FE_HIST[s][0..7]`` and ``FE_HIST_SEQ`` increments; the copy is
consistent (all eight counters of one window), and ``IRQ_STATUS.hist``
is set.

On-the-fly settings. ``FE_GAIN``, ``FE_DC_SHIFT`` and ``FE_HIST_CFG`` are
shadow registers, and so are ``ITF_CTRL``, ``ITF_BLANK`` and ``ITF_NOTCH_MU``
in the default build (see `Interference mitigation`_). Writing 1 to
``FE_APPLY`` while ``FE_STATUS.running`` is 1 copies all shadows into the
sample domain. With ``R`` the sample taken when
they arrive there, they take effect at sample ``16 * ceil((R + 64) / 16)``,
a multiple of 16 at least 64 samples after the write (in practice at most
about 84 samples after the ring write index at the time of the write, 87 in
the default build).
``FE_STATUS.apply_pending`` is 1 from the write until the settings have taken
effect. ``FE_APPLIED_IDX`` then holds the first sample index processed with
the new settings and ``IRQ_STATUS.fe_applied`` is set. A write to
``FE_APPLY`` while a previous apply is pending, or while the front end is not
running, is ignored, and a break cancels a pending apply. The DC accumulator
is not cleared by an apply. A new histogram window size applied mid-window
lets counting continue, and the window closes at the next multiple of the new
size (a window ends after sample ``n`` when ``n + 1`` is a multiple of
``2^L`` for the ``L`` in force at ``n``). ``FE_HIST_SEQ`` is cleared at
each start; ``FE_HIST*`` and ``FE_APPLIED_IDX`` keep their values across
stops. At every start the sample path returns to gain 512, DC shift 8 and a
2^16 window, with every interference function disabled, whatever the
shadow registers hold, so the host writes ``FE_APPLY`` after the start to use
its own settings. ``FE_CTRL.mode`` and
``FE_IF_STEP`` are taken at the start of a run. In the one-stream build
``FE_GAIN1``, ``FE_HIST1`` and ``FE_DC_SHIFT`` bits 7:4 read 0.

While running the front end never drops a sample. The sample FIFO into the
core domain holds 8 words, which is sufficient because the ring writer is
never stalled for more than two core cycles (four with the wide ring).


Interference mitigation
-----------------------

The default build has an interference unit in each stream's sample path. It
sits between DC removal and the gain: it takes the DC-free sample ``d`` of
`Front end`_ and hands its output ``e`` to the gain stage in place of ``d``,
so ``p = e * g``. Requantization and the histogram then see the cleaned
samples. The DC accumulator is updated from ``d`` before the unit, so a strong
pulse still moves the DC estimate; a host that expects pulses should keep
``FE_DC_SHIFT`` large. The minimal build has no unit and ``e = d``.

Each stream's unit applies, in this order, a pulse blanker and two adaptive
complex notch filters (notch 0, then notch 1 on the output of notch 0). With
every function disabled ``e = d`` bit for bit. The input
``x[n] = (d_I[n], d_Q[n])`` has 17-bit signed components. Below, ``n`` is the
sample index, ``|v|_1 = |v_I| + |v_Q|``, ``>>`` is an arithmetic shift right,
``sat_W`` clamps a value to the signed range of ``W`` bits, and
``round`` rounds half away from zero. Every product and sum is formed at full
width before the shift or clamp that is given.

Settings in force for sample ``n`` are those of the last apply at or before
``n``, or the start values (every function disabled) before the first apply of
the run. Every state below is cleared at each start.

Pulse blanker
~~~~~~~~~~~~~

With ``T`` = ``ITF_BLANK.threshold`` and ``H`` = ``ITF_BLANK.hold``, and a
hold count ``h`` (0 at the start):

* blanker disabled: ``b[n] = x[n]`` and ``h = 0``;
* else if ``|x[n]|_1 > 128 * T``: ``b[n] = (0, 0)`` and ``h = H``;
* else if ``h > 0``: ``b[n] = (0, 0)`` and ``h = h - 1``;
* else ``b[n] = x[n]``.

So the ``H`` samples after the last sample over the threshold are blanked as
well, and ``T = 0`` blanks every sample that is not zero. ``T`` is in units of
the 8-bit input LSB in complex mode, where ``d`` carries 128 times the input.
Every blanked sample increments the stream's blank count, which is cleared at
start and saturates at 2^32 - 1.

Notch filters
~~~~~~~~~~~~~

Notch ``j`` of a stream takes ``v[n]`` (``b[n]`` for notch 0, the output of
notch 0 for notch 1) and gives ``y[n]``. Its pole shift ``k`` (2 to 10) sets
the pole radius ``1 - 2^-k``, and its step shift ``m`` (0 to 15) the
adaptation step ``2^m``. It keeps a complex state ``s`` with 28-bit
components and a 32-bit frequency estimate ``F`` in cycles per sample times
2^32 (unsigned, modulo 2^32, so ``F >= 2^31`` is a negative frequency).
At the start ``s = (0, 0)`` and ``F = 0``.

The notch factor of ``F`` uses the coarse angle ``a = F[31:24]`` and the fine
angle ``c = F[23:16]`` (``F[15:0]`` only accumulates steps):

* ``A_re[a] = round(2^14 cos(2 pi a / 256))``, ``A_im[a] = round(2^14 sin(2 pi a / 256))``;
* ``B_re[c] = round(2^14 cos(2 pi c / 65536))``, ``B_im[c] = round(2^14 sin(2 pi c / 65536))``;
* ``z_re = (A_re * B_re - A_im * B_im + 2^13) >> 14``,
  ``z_im = (A_re * B_im + A_im * B_re + 2^13) >> 14``.

For sample ``n`` with the notch enabled, with ``z`` from ``F[n]`` and the state
``s`` left by sample ``n - 1``:

* ``w_re = (z_re * s_re - z_im * s_im + 2^13) >> 14``,
  ``w_im = (z_re * s_im + z_im * s_re + 2^13) >> 14``;
* ``q = (w + 2^(k-1)) >> k``, per component;
* ``s = sat_28(v[n] + w - q)``, per component;
* ``y[n] = sat_17(v[n] - q)``, per component;
* ``g[n] = y_re[n] * q_im - y_im[n] * q_re``, the sign of the phase error.

This is the notch ``(1 - z Z^-1) / (1 - (1 - 2^-k) z Z^-1)``, with its zero at
``F``. With the notch disabled at ``n``, ``y[n] = v[n]``, ``s = (0, 0)`` and
``g[n] = 0``.

The frequency estimate follows a sign LMS with a delay of three samples:
``F[n+1] = F[n] - 2^m[n-3] * sign(g[n-3])`` modulo 2^32, where ``m[i]`` is the
step shift in force at sample ``i``, ``sign(0) = 0``, and ``g[i] = 0`` for
``i < 0``. The step of sample ``n`` is therefore first used by sample ``n + 4``.
A disabled sample has ``g = 0``, so ``F`` holds from the fourth sample after
a notch is disabled, and a notch enabled again resumes at its last estimate,
with its state ``s`` cleared.

Snapshots and lock
~~~~~~~~~~~~~~~~~~

Window ``q`` (``q >= 1``) holds samples ``4096 (q - 1)`` to
``4096 q - 1``. At its end the unit takes one snapshot of both streams, with
``N = 4096 q - 1``:

* ``ITF_SEQ`` = ``q`` modulo 2^32;
* ``ITF_NOTCH_FREQ0`` and ``ITF_NOTCH_FREQ1`` of a stream are ``F[N + 1]`` of
  its notches;
* ``ITF_BLANKED`` of a stream is its blank count over samples 0 to ``N``;
* ``ITF_LOCK`` bit ``j`` of a stream is 1 when
  ``4 * sum |y[i]|_1 < 3 * sum |v[i]|_1`` for notch ``j``, both sums over the
  4,096 samples of the window. A notch disabled over the whole window is
  therefore never locked.

The snapshot crosses to the core in one transfer, so all its registers belong
to one window. It is readable no later than 16 sample periods plus 8 core
cycles after sample ``N`` is taken at the pins. A snapshot that arrives while
``FE_STATUS.running`` is 0 is dropped, and a run that stops within a window
gives no snapshot for it. The registers keep their values across stops, and
a core reset clears them.

Latency and settings
~~~~~~~~~~~~~~~~~~~~

The unit adds three sample clocks to the path of the default build, with any
function enabled or none. The sample index is counted at the pins (see
`Sample index`_), so the latency only delays when a word reaches the ring and
changes no index, timestamp, PPS edge or time mark. The minimal build has no
such stages.

``ITF_CTRL``, ``ITF_BLANK`` and ``ITF_NOTCH_MU`` are shadow registers taken by
``FE_APPLY`` together with the front-end settings, and take effect at the same
sample ``FE_APPLIED_IDX``. The blanker and the notches of both streams switch
at that sample, as described above. No setting needs a stream break.


Sample ring
-----------

Per main stream a ring of 4,096 words (the wide ring is in `Wide ring`_).
Word ``w`` is stored at ring address
``w mod 4096``. ``RING_WR_WORD`` (read-only) counts the words written since
the front end started, modulo ``2^44``. Word ``w`` is held while it was
written in the current run, is at or after ``RING_WR_WORD - 4096`` and is
earlier than ``RING_WR_WORD`` (modulo ``2^44``). A reader that reads word ``w``
after word ``w + 4096`` was written, a word not yet written, or a stream
absent from the build gets an overrun, never stale data.
``RING_OVERRUNS`` counts the failed reads of both readers (2 when both fail in
one cycle) and is cleared by a core reset only. A channel that the scheduler
stops for lagging before it reads a lost word is reported by
``CH_STATUS.overrun`` and ``IRQ_STATUS.chan_overrun`` and is not counted here.
Blocks already issued for it can still fail their reads, and each of those is
counted.

A stream break ends the run, but reads of it that were issued before the break
still reach the ring for a few cycles. Every read is therefore tagged with the
run it belongs to (the correlator's with the run in which the scheduler issued
its block, the acquisition reader's with the run of its capture), and the ring
advances its run at every break. A read presented in a break cycle, or tagged
with an ended run, gets an overrun even if the new run has written its word
again, and is counted in ``RING_OVERRUNS`` like every other failed read.


Wide stream
-----------

The default build has a third stream, stream 2, for a second, wider band
(GPS L5, Galileo E5a, BeiDou B2a) on the main antenna. It takes two complex
samples per sample clock, so 130.9408 Msps at a 65.4704 MHz sample clock. It
has no real-IF mode. Streams 0 and 1 are called the main streams below.
Everything stated for the main streams holds for the wide stream unless this
section says otherwise. Without ``HAS_WIDE`` the wide pins are ignored, the
wide registers and ``FE_DC_SHIFT`` bits 11:8 read 0 and ignore writes, and
stream 2 is absent (a command or search naming it is refused as ``stream``).

Wide index
~~~~~~~~~~

The wide stream has its own 48-bit sample index, derived from the main index.
At the edge at which main sample ``n`` is taken (complex mode) or produced
(real-IF mode), the front end takes ``i_wide_i[0]``, ``i_wide_q[0]`` as wide
sample ``2n`` and ``i_wide_i[1]``, ``i_wide_q[1]`` as wide sample ``2n + 1``,
both modulo ``2^48``. The instant of wide sample ``2n`` is that of main sample
``n``, and wide sample ``2n + 1`` is taken half a main sample later by the
source. Wide ring word ``v`` holds wide samples ``16v`` to ``16v + 15``, so
main word ``w`` and wide words ``2w`` and ``2w + 1`` cover the same time.

Every index that concerns a wide channel or a wide search is a wide index:
the start, stop and update samples, the scheduled-through index ``T``, the
dump's epoch sample, the loop engine's update sample ``X + D``, the capture
start ``C0``, the handoff sample and the ring word counts of the wide ring.
Wide indices compare modulo ``2^48`` and wide word indices modulo ``2^44``, as
in `Sample index`_. Measurement epochs, the PPS, the time mark and
``FE_APPLIED_IDX`` stay in the main index. Main index ``E`` corresponds to
wide index ``2E`` modulo ``2^48``.

Wide front end
~~~~~~~~~~~~~~

The wide samples take the complex path of `Front end`_ one after another in
index order (``2n`` before ``2n + 1``), with ``u = 128 * i_wide``. DC removal
uses ``k = FE_DC_SHIFT[11:8]`` and its own accumulators, so each accumulator
takes two steps per sample clock. The gain is ``g = FE_GAIN2``. At every
start the wide path returns to gain 512 and DC shift 8, like the main paths.

The histogram window of ``2^L`` main samples covers the ``2^(L+1)`` wide
samples of the same time (wide samples ``2a`` to ``2b + 1`` for main
samples ``a`` to ``b``). ``FE_HIST2[0..7]`` counts the wide components in
the same way and is copied at the same window end as ``FE_HIST0``, with the
same ``FE_HIST_SEQ``. An apply that takes effect at main sample ``A``
(``FE_APPLIED_IDX``) takes effect at wide sample ``2A`` on the wide stream.

The sample FIFO entry carries main word ``w`` of each main stream and wide
words ``2w`` and ``2w + 1``, so one word index and one stream-break rule serve
all three streams. The wide path's latency is fixed, with or without the
interference unit and in either main-stream mode, and changes no index.

Wide interference path
~~~~~~~~~~~~~~~~~~~~~~

The default build has a blanker and two notch filters on the wide stream,
placed as on the main streams and enabled by ``ITF_CTRL`` bits 10:8.
``ITF_BLANK`` and ``ITF_NOTCH_MU`` are shared with the main streams, and on
the wide stream the hold ``H`` counts wide samples. The blanker rule and the
notch rules for ``w``, ``q``, ``s``, ``y`` and ``g`` of `Interference
mitigation`_ apply to every wide sample in index order, so the state ``s``
left by sample ``2p`` is the one used by sample ``2p + 1``.

The frequency estimate of a wide notch is held per pair ``p`` of wide
samples ``2p`` and ``2p + 1``. Both samples of pair ``p`` use ``z`` from
``F_p``, and
``F_(p+1) = F_p - 2^m * sign(g[2p - 6] + g[2p - 5])`` modulo 2^32,
where ``m`` is the step shift in force at wide sample ``2p - 6``, the sum is
formed at full width, ``sign(0) = 0`` and ``g[i] = 0`` for ``i < 0``.
``F_0 = 0`` at the start. A disabled sample has ``g = 0``, so ``F`` holds
from the fourth pair after a notch is disabled.

Window ``q`` of a snapshot (`Snapshots and lock`_) covers wide samples
``8192 (q - 1)`` to ``8192 q - 1``. The wide stream's status in the snapshot
is ``F_(4096 q)`` of each notch, the blank count over wide samples 0 to
``8192 q - 1``, and the lock bits from sums over the 8,192 wide samples of
the window. It is part of the same snapshot as the main streams' status.

Wide ring
~~~~~~~~~

The wide ring has 8,192 words, so it holds 1.0 ms at 130.9408 Msps like the
main rings. Word ``v`` is stored at address ``v mod 8192`` in bank
``v mod 16``. ``RING2_WR_WORD`` counts the wide words written since the front
end started, modulo ``2^44``. Word ``v`` is held while it was written in the
current run, is at or after ``RING2_WR_WORD - 8192`` and is earlier than
``RING2_WR_WORD``. The readers, their priorities, the run tag and the
overrun rules are those of `Sample ring`_, and ``RING_OVERRUNS`` counts the
failed reads of every ring.

The ring limits of `Commands`_ and `Start`_ keep the same time on the wide
stream. Where a main-stream rule names ``RING_WR_WORD - 4096 + 72`` words, a
wide channel or search uses ``RING2_WR_WORD - 8192 + 144`` wide words.

Load
~~~~

A block of a wide channel is 16 wide samples, so a wide channel uses the
correlator twice as often as a main-stream channel. The scheduler compares
lag in time, counting a main word as two wide words. The block serves any mix
whose blocks per second stay under the occupancy limit, for example 32
channels on stream 0 and 16 on the wide stream at a 65.4704 MHz sample clock
(65.5% of the correlator). A heavier mix is a usage error: channels fall
behind and are stopped with ``CH_STATUS.overrun``, never silently.


Channels
--------

The block has 64 channels. Each processes one stream (``CMD_CODE.stream``
of its start) and has a code
generator, a carrier NCO, a code NCO and six complex correlators.

Channel states are idle, armed (a start is pending) and active. A channel's
code configuration (``CH_CFG`` to ``CH_SPACING``) may be written only while
it is idle; a write while armed or active is ignored and sets
``CH_STATUS.cfg_ignored``.

Per-sample recurrences
~~~~~~~~~~~~~~~~~~~~~~

A channel started at sample ``S`` processes samples ``S, S+1, ...`` until a
stop. For each processed sample ``n`` it holds:

* carrier phase ``c[n]``, 64 bits: the upper 32 bits are the signed cycle
  count, the lower 32 bits the fraction of a cycle. ``c[S]`` = start phase
  (fraction) with cycle count 0. ``c[n+1] = c[n] + sext64(R_c[n])`` modulo
  2^64, with ``R_c`` the signed 32-bit carrier rate in cycles per sample times
  2^32.
* code phase ``p[n]``, 46 bits (14 integer, 32 fraction chips), with
  ``0 <= p[n] < L * 2^32`` for code length ``L``. ``p[S]`` = start code phase.
  ``p[n+1] = p[n] + R_p[n]``, and if that reaches ``L * 2^32`` it wraps by
  subtracting ``L * 2^32``. ``R_p`` is the unsigned code rate in chips per
  sample times 2^32, at most ``2^30`` (0.25 chip per sample).
* a code epoch at sample ``n+1`` whenever ``p`` wraps between ``n`` and
  ``n+1``. The code-period count ``K`` increments there. ``K[S] = 0``.
* secondary index ``j``: set from the start command, and at each code epoch
  ``j = (j + 1) mod SL`` for secondary length ``SL``.

A rate update at sample ``U`` changes ``R_c[n]`` and ``R_p[n]`` for
``n >= U``. Phases are therefore exactly the initial phase plus the sum of
the rates in force over the elapsed samples.

Codes
~~~~~

Chip value bit 0 stands for +1 and bit 1 for -1. The channel's composite chip
stream ``b[i]``, for the unwrapped chip count ``i`` since the code phase 0 of
the start period, is the primary chip XOR the secondary bit of its period.

* Gold code (``CH_CFG.mode`` = 0). Two 14-bit Fibonacci LFSRs ``G1`` and
  ``G2``. For each chip, with state ``s``: the output is
  ``parity(s & OUT)``, then ``s = {s[12:0], parity(s & FB)}``. ``G2``
  reloads its ``INIT`` state at chip 0 of every period. ``G1`` reloads its
  ``INIT`` state at chip 0 of every period and again after every ``SC``
  chips of the period, where ``SC`` is the short cycle (``CH_CFG.short``).
  Chip ``x`` of the period (``0 <= x < L``) therefore uses ``G1``'s
  ``INIT`` stepped ``x mod SC`` times and ``G2``'s ``INIT`` stepped ``x``
  times. ``SC = 0`` or ``SC >= L`` means no short cycle, and ``G1`` is then
  stepped ``x`` times like ``G2``. The primary chip is ``out1 XOR out2``.
  For GPS C/A PRN ``k``: ``G1``: FB = 0x204 (stages 3 and 10, stage ``x``
  at bit ``x-1``), OUT = 0x200, INIT = 0x3FF; ``G2``: FB = 0x3A6 (stages 2,
  3, 6, 8, 9, 10), OUT = the two phase-selector stages of PRN ``k``,
  INIT = 0x3FF; ``L`` = 1023; ``SC`` = 0. For GPS L5 the XA register is
  ``G1`` with FB = 0x1B00 (stages 9, 10, 12 and 13), OUT = 0x1000,
  INIT = 0x1FFF and ``SC`` = 8,190, and ``L`` = 10,230.
* Memory code (``CH_CFG.mode`` = 1). Chip ``x`` of the period is bit
  ``x mod 32`` of code-RAM word ``(CH_MEM.base + floor(x / 32)) mod 8,192``.
* Secondary code (``CH_CFG.sec_en``). Bit ``j`` is bit ``j mod 32`` of
  code-RAM word ``(CH_SEC.base + floor(j / 32)) mod 8,192``. The secondary
  length ``SL`` (1 to 1,024) is a start parameter (``CMD_CODE``), like ``L``,
  so ``j`` counts modulo ``SL`` with or without ``sec_en``. Without
  ``sec_en`` the secondary bit is 0.

Legal code lengths ``L`` are 64 to 16,383. The code RAM holds 8,192 words of
32 bits.

Replicas and taps
~~~~~~~~~~~~~~~~~

For lane sample ``n`` let ``P = floor(p_u[n] / 2^17)`` be the code phase in
units of 2^-15 chip, where ``p_u`` is the code phase unwrapped into the chip
count ``i`` of `Codes`_. With spacing ``s = CH_SPACING`` (2^-15 chip, clamped
to 1,638 to 32,768 on write) the five taps ``k = -2..2`` (VE, E, P, L, VL)
are at ``T_k = P + k * s``. Tap ``k`` uses chip ``b[floor(T_k / 2^15)]`` and
the half-chip bit ``h_k = T_k[14]``. Its replica bit is
``b[floor(T_k / 2^15)] XOR (CH_CFG.boc_en AND h_k)``, so the BOC(1,1)
subcarrier is +1 in the first half of every chip and -1 in the second.

The noise tap uses the noise bit of the prompt chip ``floor(T_0 / 2^15)``,
without the BOC subcarrier.
The noise sequence comes from a 15-bit LFSR per channel, loaded at start with
``15'h7FFF XOR ch`` for the state of chip ``floor(p[S] / 2^32) - 3``, and
stepped once per chip in chip order, never reloaded. For state ``r`` the
noise bit of that chip is ``r[14]`` and the next state is
``{r[13:0], r[14] XOR r[13]}``.

Carrier replica, from the top three bits ``f = c[n][31:29]`` of the phase
fraction:

.. list-table::
   :header-rows: 1

   * - ``f``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

The carrier wipe-off of ring sample ``(q_I, q_Q)`` is
``I' = q_I * cos + q_Q * sin`` and ``Q' = q_Q * cos - q_I * sin``. Tap ``k``
adds ``+-I'`` and ``+-Q'`` (minus where the replica bit is 1) to its I and Q
accumulators.

Correlators and dumps
~~~~~~~~~~~~~~~~~~~~~

Twelve 32-bit signed accumulators per channel (VE, E, P, L, VL and noise, I
and Q). They cannot overflow within the legal settings (at most 32 per sample
and fewer than 2^26 samples). Every processed sample belongs to the
integration that contains it by the prompt code epoch. An integration closes
at the ``N``-th code epoch after it began, where ``N`` (1 to 20,
``int_len``) comes from the start command or the last update that set it.
The dump record carries the accumulators and the epoch sample that closed it
(the first sample of the next integration).

The first integration after a start begins at the start sample and is marked
``first``. A stop discards the open integration and produces no dump, so
dumps match code epochs one to one. A stop at an epoch sample ``E`` also
produces no dump for the integration that ``E`` would close, because the
channel is not active at ``E``.

The dump carries the rates in force for its epoch sample, so an update at
that sample is included. An update with ``set_int`` at an epoch sample
applies to the integration that starts there, and the closing integration
keeps its length. If ``set_int`` makes ``int_len`` no larger than the epochs
already counted, the integration closes at the next code epoch. A restart
before the first dump gives a dump with both ``first`` and ``restarted``. An update with ``restart`` set discards
the open integration at its sample, clears the accumulators there and starts
counting ``N`` code epochs afresh from it; the next dump has the
``restarted`` flag.

Measurement latch
~~~~~~~~~~~~~~~~~

For a measurement epoch at sample ``E``, every channel active at ``E``
(started at or before ``E`` and not stopped at or before ``E``) latches
``p[E]``, ``K[E]``, ``j[E]``, ``c[E]`` as defined above (the values used for
sample ``E``). A wide channel is latched at wide sample ``E' = 2E`` modulo
``2^48`` in the same way, with ``E'`` in place of ``E``.


Commands
--------

Every command that changes a channel names a sample index. A command is
applied exactly at its sample, or refused with a reason. It is never applied
at another sample.

The host arms a command by writing the payload registers ``CMD_*`` and then
``CMD_ISSUE`` with the channel and the operation. The AXI4-Lite write
response of ``CMD_ISSUE`` is returned after the command has been judged, and
``CMD_RESULT`` then holds the outcome. The acquisition handoff arms starts
and the loop engine arms updates through internal ports that follow the same
rules.

.. list-table::
   :header-rows: 1

   * - Op
     - Code
     - Payload used
   * - start
     - 1
     - ``CMD_IDX``, ``CMD_CARR_PHASE``, ``CMD_CARR_RATE``, ``CMD_CODE_PHASE``,
       ``CMD_CODE_RATE``, ``CMD_CODE``, ``CMD_INT``
   * - stop
     - 2
     - ``CMD_IDX``
   * - update
     - 3
     - ``CMD_IDX``, ``CMD_CARR_RATE``, ``CMD_CODE_RATE``, ``CMD_INT``
   * - cancel
     - 4
     - none

Each channel has a control slot for start and stop, and an update queue of two
entries. The owner of a channel (``CH_CFG.owner``: 0 host, 1 loop engine) is
chosen while the channel is idle. The control slot is written by the host or
the acquisition handoff whatever the owner. The update queue is written by the
owner only.

The scheduled-through index ``T`` of a channel is the last sample of the last
block already chosen for a run, or, while no block has been chosen since the
start was armed, the start sample minus one. Commands are judged against
``T`` at arm time. A run applies only commands that were armed before it was
chosen, so any command accepted is applied at its sample.

A command is judged by the first rule that fails, in this order:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Condition for acceptance
   * - 9
     - ``stream``
     - The front end is running and the time base is valid, and the channel's
       stream exists in this build.
   * - 11
     - ``range``
     - Code rate at most ``2^30``, code phase below ``L * 2^32``, ``L`` from
       64 to 16,383, start secondary index below ``SL``, and ``int_len``
       from 1 to 20 on a start or an update with ``set_int``.
   * - 6
     - ``owner``
     - Update: the writer is the channel's owner.
   * - 10
     - ``stale``
     - Update from the loop engine: its generation equals the channel's.
   * - 7
     - ``state``
     - Start: the channel is idle. Stop and update: the channel is armed or
       active. Cancel: the control slot holds a command not yet in a chosen
       run.
   * - 4
     - ``slot_full``
     - Start and stop: the control slot is empty.
   * - 5
     - ``queue_full``
     - Update: the queue has a free entry.
   * - 8
     - ``order``
     - Update: later than every queued update, later than a pending start,
       and earlier than a pending stop.
   * - 1
     - ``late``
     - Stop and update: the sample is later than ``T``.
   * - 2
     - ``start_old``
     - Start: ``CMD_IDX`` is at or after ``16 * (RING_WR_WORD - 4096 + 72)``
       and earlier than ``16 * (RING_WR_WORD + 2^41)`` modulo ``2^48``, or on
       the wide stream at or after ``16 * (RING2_WR_WORD - 8192 + 144)`` and
       earlier than ``16 * (RING2_WR_WORD + 2^41)``. A start ``2^45``
       samples or more ahead of its ring writer is taken as in the past.
   * - 3
     - ``start_epoch``
     - Start: ``CMD_IDX`` is later than the last completed measurement epoch
       ``E``, or on the wide stream later than ``2E`` (no limit while
       ``TIME_STATUS.no_epoch`` is set, or once the word of ``E`` lies
       ``2^41`` words or more before ``RING_WR_WORD``).

Outcome code 0 is ``accepted``. The control slot is free again once the
run that contains its command's sample has been chosen (a start's first run
waits for ``SCHED_MIN_RUN`` blocks like any run of a caught-up channel), so a
stop armed while a start is still pending is refused as ``slot_full``, and
one armed after the start's run has been chosen is judged by the later rules.
``T`` never passes the last sample written to the ring. A refusal sets the
matching bit of ``CH_STATUS.refused`` and ``IRQ_STATUS.cmd_refused``.

Once the run that contains a stop has been chosen, the channel is stopping
until the stop is applied, and a stopping channel is judged as idle. A further
stop or an update is refused as ``state``, and a start follows the rules of an
idle channel. An accepted start takes the channel over. The chosen run still
ends at the stop's sample, and the new start's first run follows it. The start's
sample is normally after the stop's. It can also lie before it, back to the
``start_old`` limit, and then the samples between the two are run again in the
new generation, as for a start into the past on an idle channel.

The ``start_old`` limit keeps 8 words for the ring reader and 64 words for the
code prime of the start, because the first run of a start is chosen only
after its prime. A Gold-code prime takes about a quarter of the start chip in
core cycles, up to about 4,100 cycles (42 words at 65.4704 Msps) for a
16,383-chip code. Primes run one at a time, so several Gold-code starts armed
together far in the past wait for each other's primes. A start whose first run
is still unchosen when its sample is more than 4,088 words behind the ring
writer is stopped with ``CH_STATUS.overrun``. This is a usage limit: the host
must place the ``k``-th of several pending Gold-code starts at least
``42 * k`` words inside the ``start_old`` limit, or arm them one at a time.
On the wide stream, where a word arrives every 49 core cycles at the top
rate, the same limits are in wide words: a start still unchosen when its
sample is more than 8,176 wide words behind the wide writer is stopped with
``CH_STATUS.overrun``, and the ``k``-th of several pending Gold-code wide
starts must lie at least ``84 * k`` wide words inside the ``start_old``
limit (``53 * k`` for codes of at most 10,230 chips). Starts armed ahead of
the writer are not affected.

* Two updates in one block are both applied at their own samples.
* A stop wins over pending updates. When a stop is accepted, queued updates at
  or after its sample are removed, their number is reported in
  ``CMD_RESULT.discarded`` and added to ``CH_STATUS.discarded``. When a stop
  is applied the queue is emptied.
* Cancel removes a pending start or stop from the control slot if it is not
  yet in a chosen run. A cancelled start leaves the channel idle and empties
  its update queue, and the emptied updates are counted in
  ``CMD_RESULT.discarded`` and ``CH_STATUS.discarded``, as a stop's are.
  ``CMD_RESULT`` reports accepted (cancelled) or ``state`` (nothing to
  cancel, or too late).
* Each accepted start increments the channel's 4-bit generation, which dumps
  carry. An update from the loop engine carries the generation of the dump it
  was computed from and is refused as ``stale`` if that differs.
* An update at the same sample as a code epoch takes effect for that sample.
  A start, a stop, two updates, a code epoch and a measurement latch can all
  fall in one block, on any lane including lane 15.

Arms from the host, the acquisition handoff and the loop engine in the same
cycle are judged one after another in a free order, each against the state
left by the one before. A stream break or an overrun stop that meets a command
still being judged comes first, and the command is judged against the state
after it. It is refused as ``stream`` after a break. After an overrun stop of
its channel a stop, update or cancel is refused as ``state``, and a start is
judged as on an idle channel.

Loop-owned channels
~~~~~~~~~~~~~~~~~~~

With ``LOOP_DELAY`` = ``D`` samples of the channel's stream (wide samples on
the wide stream), the loop engine arms the update computed from a dump closed
at sample ``X`` for sample ``X + D`` (modulo ``2^48``). ``D`` must be at least
128 (a smaller write is taken as 128) and shorter than the channel's
integration, checked when either is written (a start or update whose
``int_len`` periods are not longer than ``D`` samples on a loop-owned channel
is refused as ``range``). The scheduler
never runs a loop-owned channel past ``X + D - 1`` before that update is
armed, and it limits each run of a loop-owned channel to ``D / 16`` blocks,
so the update is never late.

``D`` is fixed while the engine tracks. A write to ``LOOP_DELAY`` is ignored
while any channel with ``CH_CFG.owner`` = 1 is armed or active
(``CH_STATUS.state`` 1 or 2), and it sets ``LOOP_DELAY.ignored``. A write
taken clears ``ignored``. The hold, the update sample and the ``range``
check therefore always use the same ``D``. To change it, the host stops the
loop-owned channels, writes ``LOOP_DELAY`` and starts them again.


Loop engine
~~~~~~~~~~~

The loop engine (default build) closes the carrier and code loops of every
loop-owned channel. It takes the dumps of those channels in arrival order,
one every 16 core cycles at most, and turns each into one rate update and
one loop record. A dump whose channel has ``CH_CFG.owner`` = 1 in the cycle
it leaves the correlator belongs to the engine. Dumps wait in a queue of 64
entries, and the engine's free entries join the dump credit of the
scheduler, so the correlator is held back and no dump is lost.

All arithmetic below is exact integer arithmetic on the widths given, and a
result is only clamped or wrapped where stated. ``clamp(v, lo, hi)`` limits
``v`` to the range, ``sign(v)`` is -1 for ``v < 0`` and +1 otherwise, and
``n`` counts the dumps of a channel since its last dump with ``first`` set
(the first one has ``n = 1``).

Inputs and prescaling
^^^^^^^^^^^^^^^^^^^^^

The engine uses the dump's channel, generation, ``first``, epoch sample
``X``, ``int_len`` (``N``), secondary index, carrier rate ``Rc``, code rate
``Rp``, stream and the I and Q sums of E, P, L and noise. VE and VL are not
used.
Each of the eight sums ``v`` is prescaled with ``PS = LOOP_CFG.prescale``:

* ``r = v`` if ``PS = 0``, else ``r = (v + 2^(PS-1)) >>> PS`` (round half up,
  formed without overflow);
* ``v' = clamp(r, -32768, 32767)``, and the dump is marked clipped if any
  ``r`` was outside that range.

Below, ``IE``, ``QE``, ``IP``, ``QP``, ``IL``, ``QL``, ``IN``, ``QN`` are
the prescaled values. ``PS`` should make the noise of one prompt sum about
2^6 to 2^8 (the noise sums measure it), so that the strongest signal does
not clip. Squares and products below are exact 32-bit or 33-bit values:
``PE = IE^2 + QE^2``, ``PL``, ``PP`` and ``PN`` likewise (each at most 2^31).

Arctangent
^^^^^^^^^^

The Costas and FLL discriminators run through one vectoring CORDIC on an
integer pair ``(x, y)``:

1. Normalize. With ``b`` the smallest integer ``>= 0`` for which both ``x``
   and ``y`` lie in ``[-2^b, 2^b)``: if ``b <= 16`` both are multiplied by
   ``2^(16-b)``, else both are shifted ``>>> (b - 16)``. Both then lie in
   ``[-2^16, 2^16)``. If ``x = y = 0`` the result is 0.
2. Pre-rotate. Two-quadrant (Costas): if ``x < 0`` then ``(x, y) = (-x, -y)``,
   and ``z = 0``. Four-quadrant (FLL): if ``x < 0`` and ``y >= 0`` then
   ``(x, y) = (y, -x)`` and ``z = 2^18``; if ``x < 0`` and ``y < 0`` then
   ``(x, y) = (-y, x)`` and ``z = -2^18``; otherwise ``z = 0``.
3. Iterate for ``i = 0 .. 15``: if ``y >= 0`` then ``x = x + (y >>> i)``,
   ``y = y - (x_old >>> i)``, ``z = z + A[i]``; else ``x = x - (y >>> i)``,
   ``y = y + (x_old >>> i)``, ``z = z - A[i]``. ``x`` and ``y`` on the right
   are the values before the iteration. No value overflows 20 bits.
4. Output ``e = clamp((z + 8) >>> 4, -32768, 32767)`` in 2^-16 cycle, and
   the dump is marked clipped if the clamp acts.

The angle table is ``A[i] = round(2^20 * atan(2^-i) / (2 pi))`` in 2^-20
cycle, rounded to nearest (no value is a tie): 131072, 77376, 40884, 20753,
10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5.

* Carrier phase discriminator ``ePh`` = two-quadrant angle of
  ``(x, y) = (IP, QP)``. A signal whose carrier phase leads the replica by
  ``a`` cycles (``|a| < 1/4``) gives ``ePh`` close to ``a * 2^16``.
* Frequency discriminator ``eF`` = four-quadrant angle of
  ``(x, y) = (dot, cross)`` with ``cross = IP0 * QP - QP0 * IP`` and
  ``dot = IP0 * IP + QP0 * QP``, where ``(IP0, QP0)`` are the prescaled
  prompt sums of the channel's previous dump. ``eF`` is the phase advance
  over one integration in 2^-16 cycle. It is 0 when ``LOOP_CFG.fll`` is 0
  and on a dump with ``first`` set.

Code discriminator
^^^^^^^^^^^^^^^^^^

* Coherent (``LOOP_CFG.coherent`` = 1): ``num = sign(IP) * (IE - IL)`` and
  the prompt value ``u = |IP|``.
* Non-coherent: ``num = PE - PL`` and ``u = PP``.

``S`` is the sum of ``u`` over the channel's last ``c = min(n, K)`` dumps,
this one included, where ``K`` is ``LOOP_CFG.mean_len`` (0 is taken as 1)
latched at the dump with ``first`` set. The discriminator is
``q = min(floor(|num| * c * 2^12 / S), 32767)`` and ``eC = sign(num) * q``
(``eC = 0`` if ``S = 0``), a quotient truncated towards zero in 2^-12. The
dump is marked clipped if the ``min`` acts. ``eC`` is the discriminator over
the running mean of ``u``, so it does not depend on the signal amplitude or
on the data bit.

With the prompt replica ``d`` chips behind the signal's code phase
(``d`` = signal code phase minus ``p``), a triangular correlation and
``|d| < s`` for the spacing ``s`` in chips, the coherent discriminator is
close to ``-2 d / (1 - |d|) * 2^12`` and the non-coherent one to
``-4 d (1 - s) / (1 - |d|)^2 * 2^12`` (E is the tap at ``P - s``). Code
loop coefficients are therefore negative.

Loop filters
^^^^^^^^^^^^

Each channel has three 64-bit integrators, two's complement with the binary
point at bit 32, in units of the rate registers (2^-32 cycle or chip per
sample): the carrier frequency ``F``, the carrier frequency rate ``G3`` and
the code rate ``H``. A dump with ``first`` set loads ``F = Rc * 2^32``,
``G3 = 0``, ``H = Rp * 2^32`` and the aiding reference ``Rc0 = Rc`` before
its own filter step.

Coefficient ``k`` (``LOOP_K`` word ``k``) is a signed 16-bit mantissa ``m``
and a shift ``s`` (0 to 63). Its term for a discriminator ``e`` is

``t(e, k) = floor(e * m * 2^32 / 2^s)``,

exact in 64 bits, so the coefficient is worth ``m * 2^-s`` rate LSB per
discriminator LSB. All integrator and output sums below wrap modulo 2^64.

* Carrier, third order (``LOOP_CFG.carr_order`` = 3):
  ``G3 = G3 + t(ePh, C2) + t(eF, F1)``, then
  ``F = F + G3 + t(ePh, C1) + t(eF, F0)`` with the new ``G3``.
* Carrier, second order (any other value): ``G3`` is not used and keeps its
  value, and ``F = F + t(ePh, C1) + t(eF, F0)``.
* Carrier output: ``oc = F + t(ePh, C0)`` and the new carrier rate
  ``Rc' = min((oc + 2^31) >>> 32, 2^31 - 1)`` (round half up), formed in 65
  bits.
* Carrier aiding: ``aid`` = the low 64 bits of
  ``floor((Rc' - Rc0) * mA * 2^32 / 2^sA)``, with the difference and the
  product formed exactly (coefficient ``A``). It does not wrap for
  ``sA >= 18``.
* Code, second order (``LOOP_CFG.code_order2`` = 1): ``H = H + t(eC, D1)``.
  First order: ``H`` keeps its loaded value.
* Code output: ``op = H + t(eC, D0) + aid`` and the new code rate
  ``Rp' = clamp((op + 2^31) >>> 32, 0, 2^30)``.

For a sample rate ``fs``, integration ``T``, natural frequency ``wn`` and
the usual analog loop constants, the carrier terms are
``C0 = b * wn * 2^16 / fs``, ``C1 = a * wn^2 * T * 2^16 / fs`` and
``C2 = wn^3 * T^2 * 2^16 / fs`` (``a = 1.1``, ``b = 2.4`` for the third
order, and ``C0 = 2 zeta wn * 2^16 / fs``, ``C1 = wn^2 * T * 2^16 / fs`` for
the second). A 10 Hz third-order PLL at 10 ms and 65.4704 Msps has ``C0``
about 0.0306 (``m`` 32111, ``s`` 20). ``A`` is the code-to-carrier frequency
ratio (1/1540 for GPS L1 C/A, ``m`` 21789, ``s`` 25). A first-order code
loop updated every ``T`` has the noise bandwidth ``Bn`` with
``D0 = 4 Bn / (1 + 2 Bn T) * 2^32 / (fs * g)``, where ``g`` is the
discriminator slope in 2^-12 per chip (negative, -8,192 for the coherent
discriminator), and ``D1`` 0. The factor ``1 / (1 + 2 Bn T)`` is the
correction of the discrete loop, 9% at 5 Hz and 10 ms.

A vector channel with a usable set changes these steps as given in `Loops of
a vector channel`_.

Lock detectors and C/N0
^^^^^^^^^^^^^^^^^^^^^^^

C/N0. Two averages in 2^-8 units, ``aP`` of ``PP`` and ``aN`` of ``PN``,
are loaded with ``aP = PP * 256`` and ``aN = PN * 256`` by a dump with
``first`` set, and otherwise step as
``a = a + ((x * 256 - a) >>> k)`` with ``k = LOOP_CN0_CFG.shift``. With
``lg(v) = 256 * e + LG[f]`` for an integer ``v >= 1``, where
``e = floor(log2 v)`` and ``f`` the 8 bits below the leading one
(``floor(v * 2^(8-e)) - 256``, zeros filled in for ``e < 8``), and
``LG[f] = round(256 * log2(1 + f / 256))`` (round half up, 0 to 255), the
estimate from the averages after this dump's step is:

* if ``aP <= aN`` or ``aN = 0``, ``CN0 = 0``;
* else ``L = lg(aP - aN) - lg(aN) - lg(N)`` and
  ``CN0 = clamp(((L * 771) >>> 8) + LOOP_CN0_OFS, 0, 65535)`` in 2^-8 dB-Hz.

771 is ``round(2560 * log10(2))``. ``LOOP_CN0_OFS`` is ``-10 log10`` of the
code period in seconds, in 2^-8 dB-Hz (7,680 for 1 ms).

Lock detectors. The phase test passes when ``|ePh| <= LOOP_LOCK.phase_thr``
and the code test when ``CN0 >= LOOP_CN0_CFG.lock_thr``. Each has a counter
``cnt`` and a flag, both cleared by a dump with ``first`` set before its own
test. A pass sets ``cnt = min(cnt + 1, M)``, a fail
``cnt = max(cnt - 1, 0)``, with ``M`` the detector's count in ``LOOP_LOCK``
(0 is taken as 1). The flag is set when ``cnt`` becomes ``M`` and cleared
when it becomes 0.

Lock loss. A dump whose code lock flag goes from 1 to 0 while the channel
is not in freewheel is a lock loss: it
sets ``LOOP_STATUS.lock_lost``, raises ``IRQ_STATUS.lock_lost`` and puts the
channel in freewheel until its next dump with ``first`` set. In freewheel,
from the losing dump on, the filters and ``Rc0`` hold their values and every
update carries the dump's own rates ``Rc`` and ``Rp``, which are the rates of
the last update, so the channel keeps running on them. A vector channel with
a usable set keeps its prediction instead (`Loops of a vector channel`_).
The detectors, C/N0, bit sync and sign history go on.

Bit and secondary-code sync
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Bit sync. ``P = LOOP_CFG.bit_period + 1`` (1 to 32) is the data-bit period
in dumps (20 for GPS C/A with 1 ms dumps). The sign of a dump is 1 if
``IP < 0``. A dump with ``first`` set clears the 32 histogram bins (8-bit
counts), sets the phase ``ph = 0``, ``best = 0``, ``bcnt = 0``,
``second = 0``, the valid flag to 0 and takes its sign as the previous one.
Every later dump, while the flag is 0:

* ``ph = 0`` if ``ph + 1 >= P``, else ``ph = ph + 1``;
* if its sign differs from the previous dump's, ``h = min(bin[ph] + 1, 255)``
  is written to ``bin[ph]``; then if ``ph = best``, ``bcnt = h``; else if
  ``h > bcnt``, ``second = bcnt``, ``best = ph`` and ``bcnt = h``; else if
  ``h > second``, ``second = h``;
* the flag is set when ``bcnt >= LOOP_BSYNC.thr`` and ``2 * second <= bcnt``.

Once the flag is set the histogram and ``ph`` stop, and the offset ``best``
is held: data-bit edges fall at the start of every dump whose number
``n - 1`` is ``best`` modulo ``P``.

Sign history. Each channel keeps the signs of its last 1,024 dumps, a count
``hc`` of the signs kept (at most 1,024) and the secondary index of its newest
dump. ``Hs[i]`` is the sign of the ``i``-th dump before the newest one
(``Hs[0]`` the newest). A dump with ``first`` set restarts the history with
its own sign and ``hc = 1``, so signs of an earlier generation are never
used. A core reset empties the history of every channel (``hc = 0``,
secondary index 0). The engine clears one channel a cycle in the 64 core
cycles after the reset ends. Dumps that arrive during this sweep are not
lost. They wait in the engine's queue and are processed after it. A search
start written during the sweep is accepted (``busy`` set), and its snapshot
waits until the sweep is over.

Secondary-code sync runs on request, for one channel at a time. Writing
``LOOP_SS_CTRL`` with ``start`` set while no search runs starts a search of
the named channel for a code of length ``SL = LOOP_SS_CTRL.len + 1`` (1 to
1,024). The code is the channel's own secondary code in the code RAM, with
chip ``j`` the secondary bit ``j`` of `Codes`_ and 1 standing for -1. ``SL``
should equal the secondary length of the channel's start. The search takes a
snapshot of the history (``Hs``, ``hc`` and the secondary index) at a dump
boundary, reads the code, and then correlates the newest
``W = min(hc, SL)`` signs against every offset of the code, one offset per
cycle:

``M(k) = sum over i = 0 .. W-1 of (Hs[i] = code[(k - i) mod SL] ? +1 : -1)``
for ``k = 0 .. SL - 1``.

The result is the ``k`` with the largest ``|M(k)|`` (the lowest ``k`` on a
tie), which is the secondary chip of the newest dump's code period, and
``M(k)``, whose sign is the data polarity. The result is ambiguous when
another offset reaches the same ``|M(k)|``, and ``LOOP_SS_STATUS.tie`` is
then set. It is valid (``LOOP_SS_STATUS.valid``) when ``hc >= SL`` and it is
not ambiguous. A search started while ``hc < SL`` still runs over the
``W = hc`` signs kept and reports its result, with ``valid`` 0. A channel
with no dump since the core reset has ``W = 0``, so ``M(k) = 0`` for every
``k``, and its search reports ``k = 0``, ``M = 0``, ``valid`` 0, ``hc`` 0
and secondary index 0, with ``tie`` set when ``SL > 1``. The search assumes
one code period per dump.

Once a search starts, its result depends only on the snapshot and the code
words, so the channel's later dumps do not change it. The snapshot is taken
within 20 cycles of the start write, and the search is done at most
``SL + 128`` cycles after the start write when the code RAM is not held by
correlator refills and host accesses (1,152 cycles for a 1,024-chip code).
For a start written during the sweep, both times count from the end of the
sweep, and the snapshot comes before any dump of the channel that arrived
meanwhile.
The code must not be written while a search reads it. Dumps of the searched
channel wait in the engine's queue while the history is read (at most 70
cycles), which the queue and the dump credit absorb.

Updates, records and refusals
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every dump of a loop-owned channel gives exactly one update, because the
scheduler holds the channel until it arrives: op update, sample
``X + LOOP_DELAY`` (modulo 2^48), carrier rate ``Rc'``, code rate ``Rp'``,
``set_int`` and ``restart`` 0, and the dump's generation. The update is
judged like any other (a stale one is refused). Its loop record follows the
dump's own record directly in the tracking ring, with the outcome. A refused
loop update sets ``LOOP_STATUS.refused`` and ``IRQ_STATUS.loop_refused``,
besides the usual ``CH_STATUS.refused`` bit and ``IRQ_STATUS.cmd_refused``.
Updates that were computed from dumps of a generation the host has stopped
are refused as ``state`` or ``stale``, so a host stop followed by a restart
can raise ``loop_refused``.

A dump with ``first`` set clears the channel's history (prompt mean, lock
counters and flags, freewheel, C/N0 averages, FLL prompt, bit sync and sign
history) and loads the integrators from its rates, so nothing carries over
from the previous generation. ``LOOP_CFG`` and the coefficients are read
when a dump is processed and should be written while the channel is idle.

Stream breaks and overrun stops. A stream break stops every channel, and an
overrun stop stops one (see `Commands`_). Neither produces a dump for the
open integration. Dumps of the stopped channels that left the correlator
before the event, or in the same cycle, are still in the engine, and they
are treated as follows:

* Each is processed as usual. It steps the loop state (filters, detectors,
  C/N0, bit sync, sign history), updates the fields of ``LOOP_STATUS`` and
  can raise a lock loss.
* Its update is dropped unless the judge has already ruled on it. An update
  the judge has not yet taken is not armed. An update the judge has taken
  but not yet ruled on keeps an ``accepted`` outcome, and a refusal of it is
  reported as dropped. A dropped update sets neither ``LOOP_STATUS.refused``
  nor ``IRQ_STATUS.loop_refused``. (The judge's refusal of an update that the
  break or stop met still sets ``CH_STATUS.refused`` and
  ``IRQ_STATUS.cmd_refused``, as any refusal does.)
* Its loop record is written as usual, with header bit 63 ``dropped`` set,
  bit 60 ``update refused`` clear and the rates it computed.

The loop state of the channel stays as the last of these dumps left it until
the channel's next dump with ``first`` set. A restart of the channel right
after the event is judged as for an idle channel. Its dumps are taken after
the event, so they are never dropped, and its first dump clears the history,
so the new generation sees neither the old updates nor the old loop state.
Its first update is judged against the new generation only, and the
scheduler's hold of the new generation is released by its own updates alone.
A host stop is not such an event, and updates of a host-stopped generation
are judged and refused as above.

Vector tracking
~~~~~~~~~~~~~~~

In the default build the loop engine can drive loop-owned channels from a
common receiver state. The host's navigation filter writes a geometry row per
channel and a common state, and commits them for a main sample index ``S``. A
sweep turns them into a set, which holds for every channel a carrier rate and
slope and a code rate and slope at ``S``. At each dump of a vector channel the
engine predicts the channel's rates for the update sample from the newest set
that applies. A channel whose signal is blocked keeps following the
receiver's motion. The scheduler, the correlator and the hold are unchanged,
and every dump still gives one update armed at ``X + LOOP_DELAY`` and one loop
record.

Below, a rate unit is the LSB of the rate registers, 2^-32 cycles (or chips)
per sample of the channel's own stream. A prediction unit is 2^-64 cycles
per sample, the LSB of the 64-bit integrators of `Loop filters`_, and a slope
unit is 2^-64 cycles per sample per sample. A wide channel is one whose start
named stream 2. Every product and sum is formed exactly before the shift,
clamp or wrap that is given, and a value wrapped to 64 bits is taken as
64-bit two's complement.

Modes
^^^^^

.. list-table::
   :header-rows: 1

   * - ``CH_CFG.vec``
     - Mode
     - Carrier rate
     - Code rate
   * - 0
     - off
     - scalar loops
     - scalar loops
   * - 1
     - code
     - scalar loops
     - prediction
   * - 2
     - code and carrier
     - prediction plus the channel's own PLL
     - prediction
   * - 3
     - reserved, acts as 0
     - scalar loops
     - scalar loops

The engine reads ``CH_CFG.vec`` of the dump's channel when it processes the
dump, and the field has no effect on a host-owned channel. Like the rest of
``CH_CFG`` it is written while the channel is idle, and a write while the
channel is armed or active is ignored and sets ``CH_STATUS.cfg_ignored``. A
channel in mode 1 or 2 is a vector channel, and it runs its scalar loops
whenever it has no usable set.

Geometry and common state
^^^^^^^^^^^^^^^^^^^^^^^^^

The geometry table has one row of eight words per channel (``VEC_GEOM``).
The base rates and slopes are those of the row's satellite at ``S`` in the
channel's own samples, and the gains carry the line of sight, the band and the
channel's sample rate.

.. list-table::
   :header-rows: 1

   * - Word
     - Term
     - Format
   * - 0
     - ``BC``
     - carrier base rate, signed, rate units
   * - 1
     - ``BP``
     - code base rate, unsigned, rate units, at most 2^30
   * - 2
     - ``SC``
     - carrier base slope, signed, slope units
   * - 3
     - ``SP``
     - code base slope, signed, slope units
   * - 4 to 7
     - ``G0`` to ``G3``
     - gains, signed

The common state has twelve signed 32-bit terms, for ``i`` = 0 to 3:

.. list-table::
   :header-rows: 1

   * - Register
     - Term
     - Meaning and unit
   * - ``VEC_RATE[i]``
     - ``V_i``
     - rate terms (velocity and clock drift). ``G_i * V_i`` is in
       prediction units.
   * - ``VEC_SLOPE[i]``
     - ``W_i``
     - their rates of change per main sample, with 32 more fraction bits
       than ``V_i``
   * - ``VEC_CODE[i]``
     - ``Q_i``
     - code-only terms (position and clock-bias correction) in the unit of
       ``V_i``, applied to the code rate only

For example, with the velocity and clock drift in 2^-16 m/s, a gain is
``round(e * f / (c * fs) * 2^48)`` for a line-of-sight component ``e``, the
carrier frequency ``f`` and the channel's sample rate ``fs``, and ``W_i`` is
then in 2^-48 m/s per main sample. Writing the tables never changes a set
that is held. The geometry table is a RAM that a reset does not clear.
Firmware must write the row of every channel it puts in vector mode.

Commit
^^^^^^

The host writes ``S`` to ``VEC_COMMIT_LO`` and ``VEC_COMMIT_HI``, and the
write of ``VEC_COMMIT_HI`` commits. The commit is judged in one cycle, its
AXI4-Lite write response is returned after the judgment, and
``VEC_STATUS.result`` then holds the outcome. A commit is refused by the first
rule that fails, in this order, and a refusal sets ``IRQ_STATUS.vec_refused``
and changes no set:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Condition for acceptance
   * - 2
     - ``stream``
     - The time base is valid (``STATUS.time_valid``) and no set cleared by
       a stream break is still held.
   * - 4
     - ``busy``
     - No sweep runs.
   * - 3
     - ``full``
     - Fewer than four sets are held.
   * - 1
     - ``late``
     - ``S`` is later than ``TIME_NOW + LOOP_DELAY`` and less than ``2^45``
       samples after it (modulo 2^48, with both taken in the cycle that the
       ``VEC_COMMIT_HI`` write reaches the loop engine, one cycle before the
       judgment), and later than the ``S`` of every held set.

Outcome code 0 is ``accepted``. ``S`` equal to ``TIME_NOW + LOOP_DELAY`` is
late, and so is an ``S`` that lies ``2^45`` or more samples ahead of it,
which is taken as in the past because a wide channel compares ``2S``
(`Sample index`_). The compare is the modular one of every
index, so a commit across the wrap of the index is an ordinary one. The rule
keeps the new set away from every update computed before the commit, whose
``Y`` is at or before ``TIME_NOW + LOOP_DELAY``, and earlier than ``2S`` on
the wide stream. A set freed in the cycle of the judgment still counts as
held. A stream break in that cycle comes first, and the commit is refused as
``stream``.

An accepted commit, in its own cycle:

* copies the twelve terms of the common state into a shadow;
* latches every channel's generation (``CH_STATUS`` bits 5:2) and the stream
  of the start that gave it that generation;
* takes the next set slot in the order 0, 1, 2, 3, 0, and so on (slot 0 is
  the first after a core reset), and increments ``VEC_STATUS.held``;
* sets ``VEC_STATUS.busy`` and starts the sweep.

Sets are retired oldest first, which leaves the next slot free whenever fewer
than four sets are held.

Sweep
^^^^^

The sweep forms the set's row of each of the 64 channels from its geometry
row, the shadow and the channel's coefficient ``A`` (``LOOP_K`` word 7, with
mantissa ``mA`` and shift ``sA``), with ``w = 1`` for a row whose latched
stream is the wide stream and ``w = 0`` otherwise:

* ``dC = sum(i = 0 .. 3) G_i * V_i``, wrapped to 64 bits;
* ``dQ = sum(i = 0 .. 3) G_i * Q_i``, wrapped to 64 bits;
* ``dA = clamp(floor(sum(i = 0 .. 3) G_i * W_i / 2^(32 + w)), -2^31, 2^31 - 1)``;
* carrier rate ``R0c = BC * 2^32 + dC``, wrapped to 64 bits, in prediction
  units;
* carrier slope ``R1c = clamp(SC + dA, -2^31, 2^31 - 1)`` in slope units;
* code rate ``R0p = BP * 2^32 + k``, wrapped to 64 bits, where ``k`` is the
  low 64 bits of ``floor(x * mA / 2^sA)`` and ``x`` is ``dC + dQ`` wrapped
  to 64 bits;
* code slope ``R1p = clamp(SP + floor(dA * mA / 2^sA), -2^31, 2^31 - 1)``.

Each row also holds the channel's latched generation. The slope terms are per
main sample, so ``w`` halves their products for a wide channel, whose
samples are half as long. A row is formed for every channel, and a row whose
channel is later started again is never used, because its generation no
longer matches.

``VEC_STATUS.busy`` is 1 from the commit until the last row is written, at
most 1,100 core cycles, and the set is usable from then on.
``VEC_STATUS.held`` counts the set from its commit, through the sweep, until
it is freed (`Retirement and clearing`_). A host write into the geometry
table during a sweep is held until the sweep ends and then written, and a set
is therefore exactly the tables at its commit. Its write response comes after
the sweep. The slave serves one request at a time (`Register map`_), and no
other register access is answered meanwhile. A read of
the geometry table is answered during a sweep. The common state may be
written at any time, and a write after the commit goes to the next commit.
``LOOP_K`` is written while the channel is idle (`Updates, records and
refusals`_). A write to the ``A`` of an armed or active channel during a
sweep gives its row the old or the new ``A``.

The host order for a vector channel is:

1. While the channel is idle, write ``CH_CFG`` (``owner`` 1 and ``vec``),
   ``LOOP_CFG`` and ``LOOP_K``.
2. Write its geometry row.
3. Start the channel, or let the acquisition handoff start it, and learn the
   outcome (``CMD_RESULT`` or the result record).
4. Write the common state and commit, with ``S`` a few milliseconds ahead and
   later than the last commit's ``S``.

Rows and state for the next commit may be written as soon as the commit's
response has returned. A start accepted in the cycle of a commit may be
latched with its old or its new generation, and the host therefore commits
only after it knows the outcome of the start. The generation has four bits.
A row latched for generation ``g`` also matches ``g + 16``, and a vector
channel must not be started 16 times during the life of one held set.

Prediction
^^^^^^^^^^

A dump of a vector channel with epoch sample ``X`` gives the update at
``Y = X + LOOP_DELAY`` (modulo 2^48) with the ``LOOP_DELAY`` in force when the
dump is processed, in the channel's own index. A set committed at ``S`` is
at ``S' = S`` for a main-stream channel and ``S' = 2S`` (modulo 2^48) for a
wide channel. The engine takes the newest held set (the one committed last)
whose ``S'`` is at or before ``Y``:

* If that set is still being swept, the dump waits until the sweep ends, and
  the dumps behind it in the engine's queue wait as well. The scheduler's
  hold keeps the channel from running past ``Y``, and the update is never
  late.
* The channel has a usable set when such a set exists, its sweep was not
  aborted and its row holds the dump's generation. Otherwise it has no usable
  set and runs its scalar loops.

With a usable set, ``t = (Y - S') mod 2^48``, the age limit is
``L = VEC_AGE`` for a main-stream channel and ``L = 2 * VEC_AGE`` for a wide
channel, the update is stale when ``t > L``, and ``t' = min(t, L)``. The
predictions, in prediction units, are

* carrier ``Pc = R0c + R1c * t'``, wrapped to 64 bits;
* code ``Pp = R0p + R1p * t'``, wrapped to 64 bits.

The engine reads ``VEC_AGE`` when it processes the dump. The loop record
gives the mode, whether a set was used, its slot and the stale flag (`Memory
rings and records`_). A stale update sets ``IRQ_STATUS.vec_stale``.
Vector tracking does not slow the engine. It takes one dump every 16 core
cycles with all 64 channels in vector mode while a sweep runs, except for
the dumps that wait for a sweep as above.

Loops of a vector channel
^^^^^^^^^^^^^^^^^^^^^^^^^

Beside the integrators of `Loop filters`_ each channel has a flag ``r``, set
while ``F`` holds only the residual of the carrier rate, and ``Pl``, the
carrier prediction of its last update with ``r`` set. A dump with ``first``
set clears ``r`` after loading the integrators. With ``cv`` true for mode 2
with a usable set and ``pv`` true for mode 1 or 2 with a usable set, a dump
then does the following, in this order:

1. Rebase. If ``cv`` and not ``r``: ``F = F - Pc`` and ``r = 1``. If ``r``
   and not ``cv``: ``F = F + Pl`` and ``r = 0``. If ``cv``: ``Pl = Pc``. Both
   sums are wrapped to 64 bits, and this step applies in freewheel too.
2. Filter steps of `Loop filters`_ for ``G3`` and ``F``, unless the channel
   is in freewheel (from the dump that loses lock on).
3. Carrier output. If ``cv``: ``oc = F + t(ePh, C0) + Pc``, or ``F + Pc`` in
   freewheel, wrapped to 64 bits, and ``Rc'`` is formed from ``oc`` as in
   `Loop filters`_. Otherwise as in `Loop filters`_, with the dump's own
   ``Rc`` in freewheel.
4. Code output. If ``pv``: ``Rp' = clamp((Pp + 2^31) >>> 32, 0, 2^30)``,
   formed in 65 bits, in freewheel too, and outside freewheel ``H = Pp`` and
   ``Rc0 = Rc'``. The code filter step, the code proportional term and the
   aiding are not used. Otherwise as in `Loop filters`_, with the dump's own
   ``Rp`` in freewheel.

Because the rebase comes before the filter step, the first update with a set
gives exactly the carrier rate of the scalar loop, and the rate does not jump
when a set is lost. ``H`` and ``Rc0`` follow the prediction, and a code loop
that loses its set continues from the last predicted code rate.

Retirement and clearing
^^^^^^^^^^^^^^^^^^^^^^^

A held set retires once the set committed after it is held and every
channel has passed that later set's ``S``, by the rule with which a
measurement epoch completes: the channel has processed ``S`` (a wide channel
``2S``), or it is idle or armed for a later start and every run chosen before
that start has been issued. The newest set stays held until
a later commit, and sets retire in the order of their commits.

A retired set still counts as held. It is freed, and ``VEC_STATUS.held``
decreases, once the loop engine has finished every dump that left the
correlator before the retirement. A dump therefore always finds the set it
needs, and a queued dump of a stopped channel still computes its rates from
it. How long the freeing takes depends on the engine's backlog, and a host
that needs a free slot reads ``VEC_STATUS.held``.

A stream break clears every set in the same way. It aborts a running sweep
and clears ``VEC_STATUS.busy`` at once. Dumps that left the correlator before
the break, or in its cycle, still use the sets, except that a set whose
sweep was aborted is not usable, which also ends the wait of a dump waiting
for it. Every set is freed once those dumps have been finished, and until
then commits are refused as ``stream``. After a break the host waits for
``VEC_STATUS.held`` to read 0 before it commits again. Dumps of a start
after the break never match a row of an earlier set.

A core reset frees every set and stops a sweep at once. ``VEC_STATUS`` reads
0, the next commit takes slot 0, the common state reads 0, ``VEC_AGE`` and
``CH_CFG`` return to their reset values, and the flag ``r`` of every channel
is cleared by its next dump with ``first`` set like the rest of its loop
state. The geometry table keeps its contents. A sample-domain reset alone is a
stream break as above, and it leaves the geometry table, the common state,
``VEC_AGE`` and ``CH_CFG.vec`` as they were.

Acquisition
-----------

The acquisition engine searches one code over a grid of Doppler bins and
start phases, confirms a detection on fresh samples, and can hand the signal
to a tracking channel. One search runs at a time. The host writes the request
registers (`Acquisition (0x0700)`_) and then ``ACQ_CTRL.start``. The request
is copied at the start, so the registers can be rewritten for the next search
while one runs. Acquisition is present in both builds.

Notation. ``B`` is the number of bins per code period (1,024, 2,048 or 4,096,
``ACQ_CODE.size``), ``N_B = log2(B)``, ``L`` the code length in chips, ``C``
the coherent periods, ``K`` the non-coherent blocks, ``ND`` the Doppler count,
``NP`` the number of start phases and ``C0`` the capture's first sample
(``ACQ_CAP_IDX``). ``W`` is the write word count of the searched stream's
ring at the cycle named, ``RING_WR_WORD`` or, on the wide stream,
``RING2_WR_WORD``. On the wide stream every ``W - 4096 + 72`` below reads
``W - 8192 + 144`` (`Wide ring`_), and ``C0``, ``S_h`` and the capture are in
the wide index.

Start
~~~~~

A start is refused, with the reason in ``ACQ_STATUS.refusal``, no record and
``IRQ_STATUS.acq_error``, by the first rule that fails:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Condition for acceptance
   * - 1
     - ``busy``
     - No search is running. The running search is not disturbed.
   * - 6
     - ``stream``
     - The front end is running, the time base is valid and the stream exists
       in this build.
   * - 3
     - ``range``
     - ``1 <= ND <= 64``, ``1 <= C <= 10``, ``K >= 1``, ``64 <= L <= 4B``,
       with ``boc_en`` also ``2L <= B``, ``ACQ_DEC_STEP`` nonzero,
       ``ACQ_QUANT`` nonzero, and with ``N > 0`` also ``1 <= M <= N``.
   * - 8
     - ``grid``
     - ``ACQ_HANDOFF.enable`` is clear, or ``L <= B * NP``.
   * - 7
     - ``step``
     - ``ACQ_DEC_STEP >= 2^12``.
   * - 2
     - ``size``
     - ``4 * B * C * K + 3 <= 81,920`` (the capture).
   * - 4
     - ``old``
     - ``C0`` is at or after ``16 * (W - 4096 + 72)`` modulo ``2^48``.
   * - 5
     - ``ahead``
     - ``C0`` is at or before ``16 * W + 2^24`` modulo ``2^48``.

An accepted start sets ``ACQ_STATUS.busy``, clears ``done``, ``error`` and
``detected``, sets ``refusal`` to 0, and restarts ``ACQ_CYCLES``.

Capture
~~~~~~~

Input samples ``x[n] = (q_I, q_Q)`` are the 4-bit ring samples of the
requested stream. With ``DS = ACQ_DEC_STEP`` the decimated index of input
sample ``n`` at or after ``C0`` is ``m(n) = floor(((n - C0) mod 2^48) * DS / 2^32)``, and decimated
sample ``d[m]`` is the sum, per component, of every ``x[n]`` with
``m(n) = m``. Each decimated component ``v`` is requantized to the level
``e = s * (|v| >= T ? 3 : 1)`` with ``s = -1`` for ``v < 0`` and ``+1``
otherwise, and ``T = ACQ_QUANT``. The host sets ``DS`` to ``4 * B`` decimated
samples per code period.

A capture holds the ``4 * B * C * K + 3`` decimated samples from a start index
``M_cap``. The search capture has ``M_cap = 0``. The words of the ring are read
from the word that holds ``C0``, the stored part at up to one word every
four cycles, and the rest as the writer provides it. A word is read only after
it has been written. Each stream's ring has 16 banks, and word ``w`` is in
bank ``w mod 16``. In every cycle the correlator's read takes its bank, the
writer takes its bank when the correlator leaves it free, and the capture
reads its word when neither uses that bank. Load on the correlator therefore
delays the capture by a few cycles at most, and the capture falls behind
only where the writer provides words faster than one every four cycles.

Search
~~~~~~

Rows are processed in the order Doppler bin ``i = 0 .. ND-1``, phase
``p = 0 .. NP-1``, block ``c = 0 .. K-1``. Doppler bin ``i`` has the rate
``f_i = ACQ_DOPP_START + i * ACQ_DOPP_STEP`` (signed 32-bit, modulo 2^32) in
cycles per decimated sample times 2^32.

Wipe-off. Decimated sample ``m`` (a global index counted from ``C0``) is
multiplied by the carrier replica at phase ``theta = (m * f_i) mod 2^32``,
with ``cos`` and ``sin`` from the table of `Replicas and taps`_ at
``theta[31:29]``: ``w_I = e_I * cos + e_Q * sin`` and
``w_Q = e_Q * cos - e_I * sin``.

Compression and folding. Bin ``k`` (0 to ``B-1``) of row ``(i, p, c)`` is

``b[k] = sum(r = 0 .. C-1) sum(j = 0 .. 3) w[M_cap + (c * C + r) * 4B + 4k + p + j]``

per component (at most 360 in magnitude, so 10 bits signed).

Normalization. With ``mx`` the largest ``|b_I[k]|`` or ``|b_Q[k]|`` of the
row, the frame exponent ``s0`` is the largest ``s`` from 0 to 15 with
``mx * 2^s < 2^16`` (15 when ``mx = 0``), and the transform input is
``x[k] = b[k] * 2^s0``. Within the legal settings ``s0`` is at least 7.

Product gain. With the row energy ``E = sum(k) (b_I[k]^2 + b_Q[k]^2)``, the
gain ``g`` of a data row is the largest ``g`` from 0 to 3 with
``E * 4^(s0 + g) < 2^(33 + N_B)``, that is, a mean power of ``x`` below
``2^(33 - 2g)``. Since every ``|x|^2 < 2^33``, ``g = 0`` always qualifies. A
code row has no gain.

Transform
~~~~~~~~~

The transform is block floating point with two exponents per frame, both
taken from the row before it enters: the ``s0`` of the normalization and the
product gain ``g``. The forward transform halves every stage, the product
drops ``15 - g`` bits, and the inverse transform never scales. The choice of
``s0`` and ``g`` keeps every value of any row the engine can form within the
18-bit range at any legal setting (the bound below), and ``g`` keeps the
product of a row of noise well above its rounding.

Both transforms have ``N_B`` radix-2 stages on 18-bit signed components.
Twiddle ``t`` of size ``B`` is ``Wq[t] = (c, s)`` with
``c = sat16(round(2^15 * cos(2 pi t / B)))`` and
``s = sat16(round(-2^15 * sin(2 pi t / B)))``, ``round`` to nearest with
halves away from zero and ``sat16`` to -32,768 to 32,767. A multiplication
``y = a * W`` is exact, ``(re, im) = (a_re * c - a_im * s, a_re * s + a_im * c)``,
followed by ``(v + 2^14) >>> 15`` on each component, except for ``t = 0``
(``y = a``) and ``t = B/4`` (``y = (a_im, -a_re)`` forward, ``(-a_im, a_re)``
inverse), which are exact.

Forward, decimation in frequency, natural-order input. Stage ``st`` has
``h = B / 2^(st+1)``. For every group start ``grp`` that is a multiple of
``2h`` and ``j = 0 .. h-1``, with ``a = x[grp+j]`` and ``b = x[grp+j+h]``:
``x[grp+j] = H(a + b)`` and ``x[grp+j+h] = H(a - b) * Wq[j * 2^st]``, where
``H(v) = (v + 1) >>> 1`` on each component. Every stage is scaled this way.
The output is ``X`` in bit-reversed order, ``X_out[u] = x[u]`` after the last
stage, emitted for ``u = 0 .. B-1``. It equals ``DFT(x) / B`` up to rounding.

Product. The code spectrum ``S_out`` is the forward output of the code row,
kept in the same order.
``Y[u] = ((X_out[u] * conj(S_out[u])) + 2^(14 - g)) >>> (15 - g)`` on each
component, with ``re = Xr * Sr + Xi * Si`` and ``im = Xi * Sr - Xr * Si``
formed exactly, except that ``Y[0] = 0``. Point ``u = 0`` is the DC bin of
both spectra, and dropping it keeps the DC of a row, which the capture's
rounding gives every row near 0 Hz, and the DC of an unbalanced memory code
from putting a pedestal under every lag.

Inverse, decimation in time, bit-reversed input ``y[u] = Y[u]``. Stage
``st`` has ``h = 2^st``. For every group start ``grp`` that is a multiple of
``2h`` and ``j = 0 .. h-1``, with ``a = y[grp+j]`` and
``t = y[grp+j+h] * conj(Wq[j * B / (2h)])``: ``y[grp+j] = a + t`` and
``y[grp+j+h] = a - t``, unscaled. The output ``z[k] = y[k]`` is in natural
order. Up to rounding, ``z[k] = 2^(s0 + g + sc - 15) * r[k] / B``, where
``sc`` is the code row's exponent and ``r[k]`` is the circular correlation
of the data row ``b`` with the code row ``c`` at a lag of ``k`` bins, less
its mean: ``r[k] = sum(n) b[n + k] * c[n] - (sum(n) b[n]) * (sum(n) c[n]) / B``.

Code row. Replica sample ``u`` (0 to ``4B - 1``) uses chip
``floor(u * L / 4B)`` of the primary code (`Codes`_, code phase 0 at
``u = 0``, no secondary code) and, with ``boc_en``, the subcarrier bit
``floor(u * 2L / 4B) mod 2``. Its value is +1 for a replica bit of 0 and -1
for 1. Bin ``k`` of the code row, ``c[k]``, is the sum of samples ``4k`` to
``4k + 3`` (-4 to 4, imaginary part 0). With ``mx`` the largest ``|c[k]|``,
the code exponent ``sc`` is the largest ``s`` from 0 to 15 with
``mx * 2^s <= 2^15`` (15 when ``mx = 0``), and the transform input is
``c[k] * 2^sc``. The code settings come from ``ACQ_CODE``, ``ACQ_G1`` to
``ACQ_MEM`` and ``ACQ_SHORT``, with the same encoding and the same short
cycle rule as the channel registers.

Range. No value leaves the 18-bit range, so no saturation is specified. The
bound follows from three facts. A scaled butterfly and a rotation never
increase the largest magnitude by more than their rounding. The sum of
``|X[u]| * |S[u]|`` is at most the product of the two spectra's energies
(square roots of the sums of ``|X[u]|^2`` and ``|S[u]|^2``, by
Cauchy-Schwarz), and the gain rule bounds the energy of ``X`` by
``2^(16.5 - g)``. Every inverse value is a partial sum of ``Y`` rotated by
twiddles, so it is at most the sum of ``|Y[u]|``. Rounding adds at most 4 to
a magnitude per forward stage (half an LSB per component in the butterfly
and in the product, and the twiddle's gain of at most ``1 + 2^-15.5``), and
at most ``4.85 * sqrt(B)`` to the energy of a forward output, because each
later stage halves the energy of an earlier stage's rounding. Magnitudes are
of complex values, so each component is within them. The figures are for
``B = 4,096``, the worst size.

.. list-table::
   :header-rows: 1

   * - Point
     - Bound on the magnitude
   * - Data row input ``x``
     - ``sqrt(2) * (2^16 - 1) < 92,682``
   * - Code row input
     - ``2^15``
   * - Forward stage ``st`` output, data row
     - ``92,682 + 4 * (st + 1) <= 92,730``
   * - Forward stage ``st`` output, code row
     - ``32,768 + 4 * (st + 1) <= 32,816``
   * - Energy of ``X_out``
     - ``2^(16.5 - g) * (1 + 2^-11) + 4.85 * sqrt(B) <= 92,728 / 2^g + 310``
   * - Energy of ``S_out``
     - ``2^15 * (1 + 2^-11) + 4.85 * sqrt(B) <= 33,094``
   * - Product ``Y[u]``, and ``sum |Y[u]|``
     - ``(92,728 + 310 * 2^g) * 33,094 / 2^15 + 0.71 * B <= 99,063``
   * - Inverse stage ``st`` output
     - ``99,063 * (1 + 2^-15.5)^(st + 1) + 0.71 * 2^(st + 1) <= 102,000``

Every bound is below ``2^17 - 1 = 131,071``. The table holds for every row
of 1,024 to 4,096 bins, 1 to 10 coherent periods, any code length that the
start accepts, BOC on or off, including a noise-free satellite and a CW tone
that fills the capture, because it depends only on the normalization and the
gain rule. A row of noise has ``g = 2`` in most cases and stays well above
the rounding: at 4,096 bins its forward output has a standard deviation of
about 2^8 per component, its product of about 12 and its correlation of
about 800.

Loss. The rounding of the transform and of the power adds noise. For
searches of noise rows, with or without satellites, at any legal setting,
the peak-to-mean ratio ``peak * B * ND * NP / T`` of a search (`Detection`_)
must be within 0.5 dB of the same ratio computed from the same rows ``b``
and code row ``c`` in double precision, with cells
``sum(c = 0 .. K-1) |r[k]|^2``. For a row of noise, the power of
``z[k] - 2^(s0 + g + sc - 15) * r[k] / B`` must be at most 2% of the power of
``z[k]``. It is about 0.1% at 4,096 bins and 0.01% at 1,024 bins, so the
ratio stays within 0.1 dB.

Detection
~~~~~~~~~

Power. With the frame's exponent ``e = s0 + g`` (7 to 18),
``q[k] = floor((z_I[k]^2 + z_Q[k]^2) * 2^(22 - 2 * e))``: a left shift by
``22 - 2 * e`` when ``e <= 11`` and a right shift by ``2 * e - 22``
otherwise. Up to rounding ``q[k]`` is ``|r[k]|^2 * 2^(2 * sc - 8) / B^2``, so
cells of rows with different exponents are on one scale within a search.
``q[k] < 2^41``: at ``e = 7`` a row has ``|z| <= 72,000`` by the same bound
with ``|x| <= 2^7 * 360 * sqrt(2)``, and from ``e = 8`` the transform bound
applies. Non-coherent sum. The cell of row ``(i, p)`` at bin ``k`` is
``Q[k] = sum(c = 0 .. K-1) q[k]``, below 2^46 since the capture allows
``K <= 19``, in 48 bits. The sum ``T`` of every cell of a search has at most
``256 * 20,479 < 2^22.4`` terms ``q``, so it stays below 2^64.

Peak and second peak. The cells of every row of the search are visited in
row order and bin order. The circular distance of two bins is
``min(|k1 - k2|, B - |k1 - k2|)``. The exclusion half-width is
``X = max(ACQ_EXCL, floor(B / L))`` bins, so a second peak is always at least
one chip or one bin from the peak, whichever is wider (``floor(B / L)`` is 0
for ``L > B``). ``X`` is fixed for the whole search. Starting from a peak
and second peak of 0 (at bin 0, Doppler 0, phase 0), each cell of value ``v``
at bin ``k`` does the first that applies:

* ``v > peak``: if the distance of ``k`` from the peak's bin is over ``X``,
  the old peak becomes the second peak. The cell becomes the peak (value, bin,
  Doppler bin and phase).
* ``v > second`` and the distance of ``k`` from the peak's bin is over ``X``:
  ``v`` becomes the second peak.

Mean. ``T`` is the sum of every cell of the search, and the mean sum is
``T >> N_B``. The search is above threshold when
``peak * ND * NP * 256 > ACQ_THRESH.thresh * (T >> N_B)``.

Confirmation
~~~~~~~~~~~~

With ``N = 0`` the result is the search's threshold test. With ``N > 0`` and
a search above threshold, dwells ``g = 1, 2, ...`` follow at the peak's
Doppler bin and phase. Dwell ``g`` captures anew, with ``M_cap = 4B * P_g``
on the decimation grid of ``C0`` (so its bins line up with the search's),
where ``P_0 = 0`` and

``P_g = max(P_(g-1) + C * K, floor(m(n_s) / 4B) + 1)``, ``n_s = 16 * (W - 4096 + 72)``

with ``W`` read when the dwell's capture begins (``m(n_s) = 0`` when
``n_s`` is earlier than ``C0``). A dwell is one row of ``K`` blocks. Its peak is the first bin
``k_d`` with the largest cell, and it is above threshold when
``peak_d * 256 > thresh * (T_d >> N_B)`` with ``T_d`` the sum of its cells.
It passes when it is above threshold and ``k_d`` lies within one bin of the
search peak's bin (circular distance at most 1). Dwells stop as soon as ``M``
have passed (confirmed) or ``N - M + 1`` have failed (rejected). The
detection is confirmed when ``M`` passed.

Handoff
~~~~~~~

With ``ACQ_HANDOFF.enable`` and a detection, the engine arms a start on
``ACQ_HANDOFF.channel``, judged exactly like a host start (`Commands`_). The
host must have written the channel's code configuration to match. With
``W`` read when the handoff is computed, the start has:

* sample ``S_h = 16 * (W + ACQ_HANDOFF.lead)`` modulo ``2^48``;
* code phase at ``C0``: ``phi0 = ((4B - 4 * k_pk - p_pk) mod 4B) * L * 2^32 / 4B``,
  with ``k_pk`` and ``p_pk`` the search peak's bin and phase (exact, since
  ``4B`` is a power of two);
* carrier rate ``R_c = (f_pk * DS) >>> 32`` with ``f_pk`` the peak's Doppler
  rate, carrier phase 0;
* code rate ``R_p = ACQ_CHIP_RATE + (((R_c - ACQ_CARR_CENTER) * ACQ_AID) >>> 32)``,
  formed in signed 66-bit arithmetic and taken modulo 2^32;
* code phase ``phi_h = (phi0 + R_p * ((S_h - C0) mod 2^48)) mod (L * 2^32)``;
* code length ``L``, secondary length 1, secondary index 0, ``int_len`` from
  ``ACQ_HANDOFF.int_len``, the search's stream.

A search visits ``B * NP`` code phases a period, on average one every
``L / (B * NP)`` chips. A handoff needs that grid to be one chip or finer, so
a start with ``ACQ_HANDOFF.enable`` and a coarser grid is refused (``grid``,
`Start`_). At ``L = 10,230`` and ``B = 4,096`` this takes ``NP = 3`` or 4.

The judge's outcome is in the result record. A refused handoff (for example
``state`` for a busy channel) leaves the detection standing.

Spectrum cache
~~~~~~~~~~~~~~

Eight slots hold code spectra, tagged by every field of the code settings
(mode, BOC, ``L``, ``B``, the LFSR settings, the short cycle ``SC`` and the
memory base). A spectrum cached for another ``SC`` therefore misses, even
where both values mean no short cycle. A search
looks its code up at the start. A hit needs a valid slot with an equal tag,
and the slot becomes most recently used. On a miss the least recently used
slot is invalidated, takes the new tag and becomes most recently used, even
when another slot is invalid, and the code row is transformed into it during
the capture. After reset slot 0 is the least recently used and slot 7 the
most recently used, and a flush leaves the order as it is. The slot becomes
valid when the code row has been written, unless the search is aborted first,
the cache is flushed or a write into its region arrived meanwhile. A host write into the code RAM words
``base`` to ``base + ceil(L / 32) - 1`` (modulo 8,192) of a valid or filling
memory-code slot invalidates that slot before the write is acknowledged. The
running search keeps the spectrum it has. ``ACQ_CTRL.flush`` invalidates every
slot. ``ACQ_CACHE`` shows the valid slots.

Ends of a search
~~~~~~~~~~~~~~~~

A search ends in one of these ways, each writing one result record to the
measurement ring, setting ``ACQ_STATUS.done`` and clearing ``busy``:

.. list-table::
   :header-rows: 1

   * - End
     - Error code
     - Interrupt
   * - Result (detected or not)
     - 0
     - ``acq_done``
   * - A ring read of the capture failed (the writer overtook it)
     - 2 ``overrun``
     - ``acq_error``
   * - Stream break (front end disabled or sample-domain reset)
     - 3 ``break``
     - ``acq_error``
   * - ``ACQ_CTRL.abort``
     - 4 ``aborted``
     - ``acq_error``
   * - A dwell whose ``P_g`` would pass 65,535
     - 5 ``period``
     - ``acq_error``

An error ends the search at once, with no handoff. Its record keeps the
fields found so far and leaves the others at zero, so a decision reached before
the error stands, and ``ACQ_STATUS.detected`` follows it. An error is taken until the handoff start
has been taken by the judge, or, without a handoff, until the result record is
formed, two core cycles before it is offered. One that comes later is ignored, and the search ends with its result
and error code 0. ``ACQ_STATUS.error`` and the interrupt follow the error code
of the record. A failed capture read also counts in
``RING_OVERRUNS`` and never disturbs tracking. The ``period`` end is
taken when a dwell's ``P_g`` is computed, before its capture reads the ring.
It cannot be refused at the start, because ``P_g`` depends on how far the
writer has gone by then. That dwell is not run and has no word in the
record. Abort while idle is ignored. A
core reset ends a search with no record. ``ACQ_CYCLES`` counts core cycles
from the cycle after the accepted start to the end of the search, which is
when the last word of the result record has been taken for the ring.


Measurement epochs
------------------

With ``TIME_CTRL.epoch_en`` set, epoch ``k`` falls on sample
``E_k = (EPOCH_FIRST + k * EPOCH_PER_INT + floor(k * EPOCH_PER_NUM / EPOCH_PER_DEN)) mod 2^48``.
The hardware steps a remainder ``r`` (0 at ``k = 0``): ``r = r + NUM``, and
if ``r >= DEN`` then ``r = r - DEN`` and the step is ``INT + 1``. After a
stream break, and each time ``epoch_en`` is set from 0, the numbering restarts
at ``k = 0`` from ``EPOCH_FIRST``. Legal settings are ``NUM < DEN``,
``DEN >= 1`` and a period of 1 to 1,000 ms worth of samples (``INT`` from 16
to 2^26). The settings are written while ``epoch_en`` is 0.

At most two epochs are open. An epoch opens when a slot is free and its
word is at or after ``RING_WR_WORD`` and earlier than
``RING_WR_WORD + 2^41``. An epoch ``2^45`` samples or more ahead waits,
unopened and without an overrun, until the ring writer comes within that
distance, so that ``2E`` on the wide stream lies ahead of the wide writer
when it opens. An epoch completes when the ring writer has written the word
that holds ``E``, every channel has passed it and every latch for it has been
written. A channel has passed ``E`` when it has processed ``E``, or when it is
idle or armed for a later start and every run chosen before that start has
been issued: a start that takes over a stopping channel leaves the stopping
run's latch at ``E`` to come first. A wide channel passes the epoch at wide sample
``2E``. Until the writer passes ``E`` a start before ``E``
can still be armed, so an epoch never completes ahead of the samples. A complete epoch produces one
measurement record in the measurement ring, in epoch order. An epoch that
cannot open because both slots are busy when the ring writer reaches it is
lost: ``TIME_STATUS.meas_overruns`` increments (saturating at 0xFFFF) and
``IRQ_STATUS.epoch_lost`` is set. Epochs that are already behind the ring
writer when ``epoch_en`` is set, or after a restart, are skipped without an
overrun until the first epoch opens.

An epoch opens only when it falls in a later 16-sample block than every
epoch of the current run that is still open, so setting ``epoch_en`` again
never opens an epoch twice or out of order, and no block holds two open
epochs. Epochs at or before an open epoch, or in its block, are skipped
without an overrun, like those behind the ring writer. A slot that still holds an epoch of a run
before the last stream break does not count here, but it stays busy until its
record is written, and that record is written first. Clearing ``epoch_en`` opens no further epoch, and epochs already open
complete with their records. ``TIME_EPOCH_DONE`` holds the sample of the last
completed epoch, which is valid while ``TIME_STATUS.no_epoch`` is clear.


Time base, PPS and time mark
----------------------------

``TIME_NOW`` reads the live sample index. Reading ``TIME_NOW_LO`` latches
``TIME_NOW_HI`` and ``TIME_FRAC``. ``TIME_FRAC`` is the sub-sample phase in
2^-16 samples, derived from ``TIME_SUB_STEP`` (core period over sample period
times 2^32) with the synchronizer latency compensated. ``STATUS.time_valid``
is 1 from the first sample after a start until the next stream break.

PPS. With ``TIME_CTRL.pps_en``, ``o_pps`` rises on a core clock edge within
one core cycle of the instant of receiver time ``PPS_NEXT`` (the edge nearest
the time base's estimate of it) and stays high for ``PPS_WIDTH`` core cycles.
``PPS_NEXT`` is a sample index plus ``PPS_NEXT_FRAC`` 2^-16 samples. After
each edge ``PPS_NEXT`` advances by ``PPS_PERIOD_INT`` samples plus
``PPS_PERIOD_FRAC`` 2^-16 samples, modulo ``2^48`` samples, and
``IRQ_STATUS.pps`` is set. Receiver times compare by their indices modulo
``2^48`` and, for equal indices, by their fractions. A
``PPS_NEXT`` already in the past when ``pps_en`` is set, or when
``PPS_NEXT`` is written while ``pps_en`` is set, raises no edge until the next
period that lies in the future. ``PPS_WIDTH`` = 0 gives a one-cycle pulse.

``PPS_NEXT`` is written as ``PPS_NEXT_LO`` and then ``PPS_NEXT_HI``. The lower
word is held until the write to ``PPS_NEXT_HI``, which sets both words at once,
so the target never holds half of a new value. A write to ``PPS_NEXT_HI``
alone keeps the lower word of the current target.

Time mark. A rising edge of ``i_time_mark`` (high and low each for at least
three core cycles) is timestamped with the sample index and 2^-16 fraction of
the instant of the edge, within two core cycles. Marks are ignored while the
time base is invalid. The stamp goes to
``TMARK_IDX`` and ``TMARK_FRAC``, a time-mark record is written to the
measurement ring, and ``IRQ_STATUS.time_mark`` is set. A second edge before
the host reads ``TMARK_IDX_LO`` leaves the registers with the first stamp,
sets ``TMARK_STATUS.overflow`` and is still recorded in the ring, with
header bit 48 set. Up to eight time-mark records wait for the ring, and a
record waits until the master has taken its last word. A mark that finds
eight waiting has no record: ``TMARK_LOST`` increments (saturating at
0xFFFF), the sticky ``TMARK_STATUS.lost`` is set and
``IRQ_STATUS.tmark_lost`` is set. Its stamp still goes to the registers and
sets ``IRQ_STATUS.time_mark``.

``PPS_NEXT``, ``TMARK_IDX`` and ``TIME_EPOCH_DONE`` are read lower word first.
As for ``TIME_NOW``, reading the lower word latches the upper one, so the two
reads give one value even if the hardware changes it in between.


Memory rings and records
------------------------

The AXI4 master writes records into two rings in memory: the tracking ring
(dump and loop records) and the measurement ring (epoch, acquisition result
and time-mark records). Each ring has ``BASE`` (8-byte aligned), ``SIZE_LOG2``
(12 to 24 bytes, so 4 KiB to 16 MiB), a hardware write offset ``WR`` and a
host read offset ``RD``, both byte offsets and multiples of 8.

* A record is written at ``WR``, wrapping at the end of the ring. Its bursts
  never cross a 4 KiB boundary or the ring end, and are at most 16 beats.
* ``WR`` advances by the record length only after every burst of the record
  has returned OKAY. The host sees whole records only.
* A record is dropped if ``(WR - RD) mod SIZE + pending + length > SIZE - 8``,
  where ``pending`` is the length of records already taken for the ring but
  not yet published. Dropped
  records are counted in ``DROPS`` and set the sticky ``STATUS.dropped`` and
  ``IRQ_STATUS.ring_drop``. Ring sequence numbers (16 bits per ring) count
  every record produced, so drops show as gaps.
* On an error response (SLVERR or DECERR) to any burst of a record, the
  header is written again, as a lost-record marker of the same length, once
  every burst of the record has its response. If that write returns OKAY,
  ``WR`` advances over the marker. If it fails, the ring freezes: ``WR`` stays,
  ``STATUS.fatal`` is set, and later records for the ring are dropped and
  counted until the ring is disabled and enabled again. Records already
  taken for the ring behind the failed one are not published either, and
  each is counted as a drop when its last response returns. The failed
  record itself is not counted, because ``STATUS.fatal`` reports it. Every
  error response sets ``STATUS.axi_error`` and ``IRQ_STATUS.axi_error``.
* ``RING_CTRL.enable`` 0 to 1 clears ``WR`` and the sequence number. Records
  for a disabled ring are dropped and counted. Records in flight when a ring
  is disabled are neither published nor counted, and no marker is written
  for a disabled or frozen ring. Their bursts still go to the ring's old
  memory. ``STATUS.idle`` is 1 once every burst of the records taken for the
  ring has its response and no marker is due, so the memory of a disabled
  ring can be reused when it reads 1.
* ``BASE`` and ``SIZE_LOG2`` take writes only while the ring is disabled. A
  write to them while the ring is enabled is ignored, and the ``RING_CTRL``
  write that sets ``enable`` takes its ``SIZE_LOG2`` field as well. A record
  keeps the base and size it was taken with, so a record still in flight
  when its ring is disabled and moved is written inside the old ring.
* A watermark interrupt (``IRQ_STATUS.trk_wm`` or ``meas_wm``) is set when,
  after ``WR`` advances, the used space ``(WR - RD) mod SIZE`` is at least
  ``WATERMARK``.

When both rings have a record ready the master alternates between them,
record by record. Within the measurement ring, records produced in one cycle
are written in the order epoch, time mark, acquisition result.

Record header (first 64-bit word of every record):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - type: 0x01 dump, 0x02 epoch, 0x03 acquisition result, 0x04 time
       mark, 0x05 loop, 0xFF lost-record marker
   * - 19:8
     - length in 64-bit words, header included
   * - 31:20
     - reserved, 0
   * - 47:32
     - ring sequence number
   * - 63:48
     - type-specific (for a marker, 7:0 of it is the lost record's type)

Dump record (type 0x01, 10 words):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 53:48
     - channel
   * - 0
     - 57:54
     - generation
   * - 0
     - 58
     - first (first integration after a start)
   * - 0
     - 59
     - restarted
   * - 0
     - 61:60
     - stream
   * - 1
     - 47:0
     - epoch sample that closed the integration
   * - 1
     - 63:48
     - channel dump sequence number, reset at start
   * - 2
     - 31:0
     - code-period count ``K`` at the closing epoch
   * - 2
     - 41:32
     - secondary index ``j`` at the closing epoch
   * - 2
     - 46:42
     - ``int_len`` of this integration
   * - 3
     - 31:0
     - carrier rate in force at the closing epoch
   * - 3
     - 63:32
     - code rate in force at the closing epoch
   * - 4 to 9
     - 31:0, 63:32
     - I, Q of VE, E, P, L, VL, noise (word 4 VE to word 9 noise)

Epoch record (type 0x02, 2 + 3 x 64 = 194 words). Header bits 63:48 hold the
number of valid entries. A channel that latches ``E`` twice (stopped and
started again before ``E``) has one entry, its last latch, and a latch lost to
a ring overrun leaves its entry invalid, so neither is counted. Word 1: bits
47:0 the epoch sample ``E``, bits
63:48 the epoch number ``k`` modulo 2^16. Then an entry of three words per
channel, in channel order:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 45:0
     - code phase ``p[E]``
   * - 0
     - 46
     - valid (channel active at ``E``)
   * - 0
     - 47
     - stream bit 0
   * - 0
     - 51:48
     - generation
   * - 0
     - 63:54
     - secondary index ``j[E]``
   * - 1
     - 31:0
     - code-period count ``K[E]``
   * - 1
     - 63:32
     - carrier cycle count ``c[E][63:32]``
   * - 2
     - 31:0
     - carrier phase fraction ``c[E][31:0]``
   * - 2
     - 32
     - stream bit 1 (wide stream)
   * - 2
     - 63:33
     - reserved, 0

An invalid entry is all zero. The entry of a wide channel holds its state at
wide sample ``2E``.

Time-mark record (type 0x04, 2 words): header bit 48 is the overflow flag;
word 1 bits 47:0 the sample index, 63:48 the fraction.

Acquisition result record (type 0x03, ``10 + D`` words for ``D`` dwells run):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 53:48
     - handoff channel
   * - 0
     - 54
     - handoff armed (accepted by the judge)
   * - 0
     - 55
     - detected
   * - 0
     - 59:56
     - error code (`Ends of a search`_)
   * - 0
     - 63:60
     - judge outcome code of the handoff (0 when none was armed)
   * - 1
     - 47:0
     - ``C0``
   * - 1
     - 49:48
     - stream of the search, ``ACQ_CODE.stream`` of the request
   * - 2
     - 45:0
     - code phase ``phi0`` at ``C0``, 14.32 chips
   * - 2
     - 47:46
     - peak phase ``p_pk``
   * - 2
     - 59:48
     - peak bin ``k_pk``
   * - 3
     - 31:0
     - peak Doppler rate ``f_pk``
   * - 3
     - 37:32
     - peak Doppler bin
   * - 3
     - 38
     - search above threshold
   * - 3
     - 43:40
     - dwells passed
   * - 3
     - 47:44
     - dwells run ``D``
   * - 4
     - 47:0
     - peak cell
   * - 5
     - 47:0
     - second peak cell
   * - 5
     - 59:48
     - second peak bin
   * - 6
     - 63:0
     - mean sum ``T >> N_B``
   * - 7
     - 47:0
     - handoff sample ``S_h``
   * - 8
     - 31:0
     - handoff carrier rate ``R_c``
   * - 8
     - 63:32
     - handoff code rate ``R_p``
   * - 9
     - 45:0
     - handoff code phase ``phi_h``
   * - 10 + g - 1
     - 15:0
     - dwell ``g``: ``P_g``
   * - 10 + g - 1
     - 27:16
     - dwell ``g``: peak bin ``k_d``
   * - 10 + g - 1
     - 28
     - dwell ``g``: above threshold
   * - 10 + g - 1
     - 29
     - dwell ``g``: passed
   * - 10 + g - 1
     - 63:32
     - dwell ``g``: peak cell, saturated to 2^32 - 1

The handoff channel and the judge's outcome are those of a handoff start that
the judge has taken, and are zero when none was offered. Words 7 to 9 are
zero unless the judge accepted the start. The search fields (word 2 to 6 and
word 3 bits 38:0) are set once the search's verdict is reached, a dwell word
and the dwell counts once that dwell's verdict is reached, and ``detected``
once the detection is decided. Fields a search did not reach before an error
are zero. Word 1 (``C0`` and the stream) is taken from the request at the
start, so it is filled in every record, whatever the end of the search or the
judge's outcome of the handoff. The sequence number is filled in by the ring
writer, so word 0 of ``ACQ_RESULT`` reads it as 0.

Loop record (type 0x05, 4 words), written directly after the dump record it
was computed from: header bits 53:48 channel, 57:54 generation, 58 phase
lock, 59 code lock, 60 update refused, 61 freewheel, 62 first, 63 update
dropped (see `Updates, records and refusals`_). Word 1: the
dump sample ``X`` (47:0), ``eF`` (63:48). Word 2: new carrier rate (31:0),
new code rate (63:32). Word 3: C/N0 in 2^-8 dB-Hz (15:0), bit-sync offset
(20:16), bit sync valid (21), clipped (22), vector mode ``CH_CFG.vec`` as
read for the dump (24:23), set used (25), slot of the set used (27:26),
stale (28), ``ePh`` (47:32), ``eC`` (63:48). Bits 28:25 are 0 when no set
was used (see `Vector tracking`_). Bits not named are 0.

Lost-record marker (type 0xFF): the lost record's length and sequence number,
with bits 55:48 holding the lost record's type and bits 63:56 zero.


Quiesce and idle
----------------

``CTRL.quiesce`` = 1 stops new records from entering the master (records
produced meanwhile are dropped and counted), lets the master finish every
burst it has started and collect every write response. ``STATUS.idle`` is 1
when quiesce is set and the master has nothing outstanding.


Interrupts
----------

``o_irq`` is registered and equals ``|(IRQ_STATUS & IRQ_ENABLE)`` one cycle
later. ``IRQ_STATUS`` bits are set by events and cleared by writing 1. An event in the same cycle as the clearing write
leaves its bit set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - ``cmd_refused``
     - A command was refused
   * - 1
     - ``chan_overrun``
     - A channel was stopped by a ring overrun
   * - 2
     - ``trk_wm``
     - Tracking ring at its watermark
   * - 3
     - ``meas_wm``
     - Measurement ring at its watermark
   * - 4
     - ``ring_drop``
     - A record was dropped
   * - 5
     - ``axi_error``
     - An error response
   * - 6
     - ``ring_fatal``
     - A ring froze
   * - 7
     - ``epoch_lost``
     - A measurement epoch was lost
   * - 8
     - ``stream_break``
     - A stream break
   * - 9
     - ``fe_applied``
     - Front-end settings took effect
   * - 10
     - ``hist``
     - A histogram window completed
   * - 11
     - ``time_mark``
     - A time mark was stamped
   * - 12
     - ``pps``
     - A PPS edge
   * - 13
     - ``acq_done``
     - An acquisition finished
   * - 14
     - ``acq_error``
     - An acquisition was refused or ended with an error code other than 0
   * - 15
     - ``lock_lost``
     - A loop-owned channel lost lock
   * - 16
     - ``tmark_lost``
     - A time-mark record was lost
   * - 17
     - ``loop_refused``
     - A loop update was refused (not counting dropped updates)
   * - 18
     - ``vec_refused``
     - A vector commit was refused
   * - 19
     - ``vec_stale``
     - A loop update used a set older than ``VEC_AGE``

Bits 31:20 of ``IRQ_STATUS`` and ``IRQ_ENABLE`` read 0 and ignore writes.
Without the loop engine, bits 15, 17, 18 and 19 are never set.


Shared resources
----------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests that meet
     - Outcome
   * - Code RAM
     - correlator refill, secondary-code search, code prime, acquisition
       replica, host access
     - Fixed priority in that order, except that a host access waiting 32
       cycles goes ahead of all but the refill; a host read or write is
       answered 2 cycles after its grant
   * - Code RAM word
     - host write to a secondary code a search is reading
     - The search reads the old or the new word; write codes before the
       search starts
   * - Code RAM word
     - host write to a code a running channel uses
     - Takes effect whenever the channel next reads that word; the outcome is
       not defined, so write only codes of idle channels
   * - Code RAM word
     - host write into a memory code held in the spectrum cache
     - The cache slot is invalidated before the write is acknowledged
   * - Channel update queue
     - host and loop engine
     - Only the owner is accepted; the other is refused as ``owner``
   * - Loop update
     - stream break or overrun stop of its channel before it is judged
     - Dropped, not reported as refused (see `Updates, records and
       refusals`_)
   * - Sign history of a channel
     - secondary-code search and a dump of that channel
     - The search takes its snapshot between two dumps, and the dump waits
       until the history is read
   * - ``LOOP_DELAY``
     - write while a loop-owned channel is armed or active
     - Ignored, ``LOOP_DELAY.ignored``
   * - Vector sweep
     - ``VEC_COMMIT_HI`` write while a sweep runs
     - Refused as ``busy``; the running sweep is not disturbed
   * - Geometry table
     - host write and a sweep
     - The write is held until the sweep ends; reads are answered
   * - Common state
     - host write during a sweep
     - Goes to the next commit; the sweep uses the shadow
   * - ``LOOP_K`` word 7
     - write during a sweep
     - The row of that channel uses the old or the new ``A``; write only
       idle channels
   * - Vector commit
     - stream break in the same cycle
     - The break comes first and the commit is refused as ``stream``
   * - Vector commit
     - start of a channel in the same cycle
     - The row latches the old or the new generation; commit once the start's
       outcome is known
   * - Vector set
     - set freed in the cycle of a commit
     - The commit counts it as held
   * - Loop engine queue
     - dump of a vector channel whose ``Y`` is at or after ``S'`` of the set
       being swept
     - The dump, and every dump behind it, waits until the sweep ends
   * - Control slot
     - host and acquisition handoff in one cycle
     - Judged one after the other in a free order; the second finds the slot
       full
   * - Run already chosen
     - command armed for a sample inside it
     - Refused as ``late`` (its sample is not later than ``T``)
   * - Measurement ring
     - epoch, time-mark and acquisition result records in one cycle
     - Written in that order
   * - Master
     - both rings ready
     - Record-by-record alternation
   * - Ring enable
     - a record taken for the ring around the ``RING_CTRL`` write that sets
       ``enable``
     - Dropped as for a disabled ring or written, in a free order. A dropped
       record is counted before the enable clears ``DROPS``, or in the new
       ``DROPS`` with its sequence number used
   * - ``IRQ_STATUS`` bit
     - event and clearing write in one cycle
     - Bit stays set
   * - ``CH_CFG`` and friends
     - write while the channel is armed or active
     - Ignored, ``CH_STATUS.cfg_ignored`` (``CH_CFG.vec`` included)


Register map
------------

Byte addresses. Registers are 32 bits, accessed as whole words (``wstrb``
other than all ones is treated as all ones, address bits 1:0 are ignored).
The slave holds one write and one read request and serves them one at a
time, alternating when both wait. Unlisted addresses read 0 and
ignore writes, with an OKAY response. Reset values are 0 unless given.
Access: RW read-write, RO read-only, W1C write 1 to clear, WO write-only
(reads 0).

Global (0x0000)
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43484247
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``BUILD``
     - RO
     - 1:0 ``NUM_STREAMS``, 2 ``HAS_ITF``, 3 ``HAS_LOOP``, 4 acquisition
       present, 5 ``HAS_WIDE``, 6 vector tracking present (with
       ``HAS_LOOP``), 15:8 number of channels (64)
   * - 0x00C
     - ``CTRL``
     - RW
     - 0 ``quiesce``
   * - 0x010
     - ``STATUS``
     - RO
     - 0 ``idle``, 1 ``time_valid``, 2 ``fe_running``, 3 ``fe_ready``
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - see `Interrupts`_
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - as ``IRQ_STATUS``
   * - 0x030
     - ``REFUSED_LO``
     - RO
     - channels 31:0 with a refusal bit set in ``CH_STATUS``
   * - 0x034
     - ``REFUSED_HI``
     - RO
     - channels 63:32

Front end (0x0100)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x100
     - ``FE_CTRL``
     - RW
     - 0 ``enable``, 1 ``mode``
   * - 0x104
     - ``FE_STATUS``
     - RO
     - 0 ``running``, 1 ``ready``, 2 ``apply_pending``
   * - 0x108
     - ``FE_IF_STEP``
     - RW
     - 31:0 IF NCO step per input sample
   * - 0x10C
     - ``FE_APPLY``
     - WO
     - 0 apply the shadow settings
   * - 0x110
     - ``FE_GAIN0``
     - RW
     - 11:0 gain of stream 0, reset 512
   * - 0x114
     - ``FE_GAIN1``
     - RW
     - 11:0 gain of stream 1, reset 512
   * - 0x118
     - ``FE_DC_SHIFT``
     - RW
     - 3:0 stream 0, 7:4 stream 1, 11:8 wide stream, reset 0x888
   * - 0x11C
     - ``FE_HIST_CFG``
     - RW
     - 4:0 ``log2_window`` (10 to 20, clamped on write), reset 16
   * - 0x120
     - ``FE_APPLIED_IDX_LO``
     - RO
     - 31:0 of the sample index of the last apply
   * - 0x124
     - ``FE_APPLIED_IDX_HI``
     - RO
     - 15:0, bits 47:32
   * - 0x128
     - ``FE_HIST_SEQ``
     - RO
     - windows completed since start
   * - 0x12C
     - ``RING_WR_WORD_LO``
     - RO
     - 31:0 of the ring write word count
   * - 0x130
     - ``RING_WR_WORD_HI``
     - RO
     - 11:0, bits 43:32
   * - 0x134
     - ``RING_OVERRUNS``
     - RO
     - failed reads of the correlator and acquisition readers, saturating
   * - 0x138
     - ``FE_GAIN2``
     - RW
     - 11:0 gain of the wide stream, reset 512
   * - 0x140
     - ``FE_HIST0[0..7]``
     - RO
     - 0x140 + 4b: stream 0 count of magnitude ``b``
   * - 0x160
     - ``FE_HIST1[0..7]``
     - RO
     - 0x160 + 4b: stream 1
   * - 0x180
     - ``FE_HIST2[0..7]``
     - RO
     - 0x180 + 4b: wide stream
   * - 0x1A0
     - ``RING2_WR_WORD_LO``
     - RO
     - 31:0 of the wide ring's write word count
   * - 0x1A4
     - ``RING2_WR_WORD_HI``
     - RO
     - 11:0, bits 43:32

Interference (0x0200, default build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first three are shadow registers taken by ``FE_APPLY``. Main stream ``s``
has its status at 0x210 + 0x10 * ``s`` and the wide stream at 0x240, from the
last snapshot (see `Snapshots and lock`_ and `Wide interference path`_).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x200
     - ``ITF_CTRL``
     - RW
     - stream ``s`` (2 for the wide stream) at bits ``4s + 2 : 4s``: ``4s``
       blanking enable, ``4s + 1`` notch 0 enable, ``4s + 2`` notch 1 enable
   * - 0x204
     - ``ITF_BLANK``
     - RW
     - 7:0 ``threshold``, 23:8 ``hold`` in samples
   * - 0x208
     - ``ITF_NOTCH_MU``
     - RW
     - 3:0 step shift of notch 0, 7:4 of notch 1, 11:8 pole shift of notch
       0, 15:12 of notch 1 (2 to 10, clamped on write), reset 0x66AA
   * - 0x210
     - ``ITF_NOTCH_FREQ0``
     - RO
     - frequency estimate ``F`` of notch 0
   * - 0x214
     - ``ITF_NOTCH_FREQ1``
     - RO
     - frequency estimate ``F`` of notch 1
   * - 0x218
     - ``ITF_BLANKED``
     - RO
     - blanked samples since start, saturating
   * - 0x21C
     - ``ITF_LOCK``
     - RO
     - 0 notch 0 locked, 1 notch 1 locked
   * - 0x230
     - ``ITF_SEQ``
     - RO
     - window number ``q`` of the snapshot

Time (0x0300)
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x300
     - ``TIME_CTRL``
     - RW
     - 0 ``epoch_en``, 1 ``pps_en``
   * - 0x304
     - ``TIME_STATUS``
     - RO
     - 15:0 ``meas_overruns``, 17:16 open epochs (an epoch counts until its
       record is written), 18 ``no_epoch`` (1 from
       reset and from each stream break until an epoch completes)
   * - 0x308
     - ``EPOCH_FIRST_LO``
     - RW
     - 31:0 of ``EPOCH_FIRST``
   * - 0x30C
     - ``EPOCH_FIRST_HI``
     - RW
     - 15:0
   * - 0x310
     - ``EPOCH_PER_INT``
     - RW
     - 31:0, reset 65470
   * - 0x314
     - ``EPOCH_PER_FRAC``
     - RW
     - 15:0 ``NUM``, 31:16 ``DEN``, reset ``DEN`` 5, ``NUM`` 2
   * - 0x318
     - ``TIME_EPOCH_DONE_LO``
     - RO
     - 31:0 of the last completed epoch sample
   * - 0x31C
     - ``TIME_EPOCH_DONE_HI``
     - RO
     - 15:0, latched by a read of ``TIME_EPOCH_DONE_LO``
   * - 0x320
     - ``TIME_NOW_LO``
     - RO
     - live sample index 31:0, latches the next two
   * - 0x324
     - ``TIME_NOW_HI``
     - RO
     - 15:0
   * - 0x328
     - ``TIME_FRAC``
     - RO
     - 15:0 sub-sample phase
   * - 0x32C
     - ``TIME_SUB_STEP``
     - RW
     - core period over sample period times 2^32, reset 0x29E6A76A
       (65.4703 MHz over 400 MHz)
   * - 0x330
     - ``PPS_NEXT_LO``
     - RW
     - 31:0, takes effect at the next ``PPS_NEXT_HI`` write, a read latches
       ``PPS_NEXT_HI``
   * - 0x334
     - ``PPS_NEXT_HI``
     - RW
     - 15:0 bits 47:32, 31:16 ``PPS_NEXT_FRAC``, a write sets ``PPS_NEXT``
   * - 0x338
     - ``PPS_PERIOD_INT``
     - RW
     - 31:0, reset 65470400
   * - 0x33C
     - ``PPS_PERIOD_FRAC``
     - RW
     - 15:0
   * - 0x340
     - ``PPS_WIDTH``
     - RW
     - 25:0 core cycles, reset 40000000
   * - 0x344
     - ``TMARK_IDX_LO``
     - RO
     - 31:0, a read clears ``TMARK_STATUS.valid`` and latches ``TMARK_IDX_HI``
   * - 0x348
     - ``TMARK_IDX_HI``
     - RO
     - 15:0 bits 47:32, 31:16 fraction
   * - 0x34C
     - ``TMARK_STATUS``
     - RO/W1C
     - 0 ``valid``, 1 ``overflow`` (RO, cleared by reading ``TMARK_IDX_LO``),
       2 ``lost`` (W1C)
   * - 0x350
     - ``TMARK_LOST``
     - RO
     - 15:0 time-mark records lost, saturating

Rings and master (0x0400)
~~~~~~~~~~~~~~~~~~~~~~~~~

Tracking ring at 0x400, measurement ring at 0x440, same layout:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - ``RING_CTRL``
     - RW
     - 0 ``enable``, 12:8 ``SIZE_LOG2`` (12 to 24, clamped on write, reset
       12, so the register resets to 0x00000C00)
   * - +0x04
     - ``RING_BASE_LO``
     - RW
     - 31:3 (2:0 read 0)
   * - +0x08
     - ``RING_BASE_HI``
     - RW
     - 7:0, address bits 39:32
   * - +0x0C
     - ``RING_WR``
     - RO
     - write offset
   * - +0x10
     - ``RING_RD``
     - RW
     - read offset (bits 2:0 ignored)
   * - +0x14
     - ``RING_WATERMARK``
     - RW
     - bytes
   * - +0x18
     - ``RING_DROPS``
     - RO
     - records dropped, saturating, cleared by enable 0 to 1
   * - +0x1C
     - ``RING_STATUS``
     - RO/W1C
     - 0 ``dropped``, 1 ``axi_error``, 2 ``fatal`` (RO, cleared by enable
       0 to 1), 3 ``idle`` (RO)

Scheduler statistics (0x0500)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x500
     - ``SCHED_MIN_RUN``
     - RW
     - 6:0 minimum run in blocks for a caught-up channel, a start's first
       run included, reset 8
   * - 0x504
     - ``STAT_CTRL``
     - WO
     - 0 clear the statistics
   * - 0x508
     - ``STAT_CYCLES``
     - RO
     - core cycles since clear (saturating)
   * - 0x50C
     - ``STAT_BUSY``
     - RO
     - cycles in which a block issued
   * - 0x510
     - ``STAT_RUNS``
     - RO
     - runs started
   * - 0x520
     - ``STAT_RUN_HIST[0..6]``
     - RO
     - 0x520 + 4b: runs of length in bin ``b``: 1, 2-3, 4-7, 8-15, 16-31,
       32-63, 64
   * - 0x540
     - ``LOOP_DELAY``
     - RW
     - 15:0 samples, reset 1024 (loop engine, reads 0 without it); 16
       ``ignored`` (RO, the last write was ignored because a loop-owned
       channel was armed or active)

Commands (0x0600)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x600
     - ``CMD_IDX_LO``
     - RW
     - sample index 31:0
   * - 0x604
     - ``CMD_IDX_HI``
     - RW
     - 15:0
   * - 0x608
     - ``CMD_CARR_PHASE``
     - RW
     - start carrier phase fraction
   * - 0x60C
     - ``CMD_CARR_RATE``
     - RW
     - signed carrier rate
   * - 0x610
     - ``CMD_CODE_PHASE_FRAC``
     - RW
     - start code phase fraction
   * - 0x614
     - ``CMD_CODE_PHASE_INT``
     - RW
     - 13:0 start code phase integer chips, 25:16 start secondary index
   * - 0x618
     - ``CMD_CODE_RATE``
     - RW
     - code rate
   * - 0x61C
     - ``CMD_CODE``
     - RW
     - 13:0 code length ``L``, 17:16 stream (2 the wide stream), 29:20
       secondary length ``SL`` minus 1
   * - 0x620
     - ``CMD_INT``
     - RW
     - 4:0 ``int_len``, 8 ``set_int`` (update: take ``int_len``), 9
       ``restart`` (update)
   * - 0x624
     - ``CMD_ISSUE``
     - WO
     - 5:0 channel, 10:8 op
   * - 0x628
     - ``CMD_RESULT``
     - RO
     - 3:0 outcome code, 5:4 discarded updates, 13:8 channel, 18:16 op,
       31 valid

Acquisition (0x0700)
~~~~~~~~~~~~~~~~~~~~

Request registers are read-write at any time and are taken at the next start.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x700
     - ``ACQ_CTRL``
     - WO
     - 0 ``start``, 1 ``abort``, 2 ``flush`` (spectrum cache)
   * - 0x704
     - ``ACQ_STATUS``
     - RO
     - 0 ``busy``, 1 ``done``, 7:4 ``error`` of the last search, 8
       ``detected``, 15:12 ``refusal`` of the last start
   * - 0x708
     - ``ACQ_CAP_IDX_LO``
     - RW
     - ``C0`` 31:0
   * - 0x70C
     - ``ACQ_CAP_IDX_HI``
     - RW
     - 15:0, bits 47:32
   * - 0x710
     - ``ACQ_CODE``
     - RW
     - 0 ``mode`` (0 Gold, 1 memory), 1 ``boc_en``, 3:2 ``stream``, 5:4
       ``size`` (0 1,024, 1 2,048, 2 4,096 bins, 3 is refused as
       ``range``), 29:16 ``L``
   * - 0x714
     - ``ACQ_G1``
     - RW
     - 13:0 FB, 29:16 INIT
   * - 0x718
     - ``ACQ_G2``
     - RW
     - 13:0 FB, 29:16 INIT
   * - 0x71C
     - ``ACQ_GOUT``
     - RW
     - 13:0 OUT of G1, 29:16 OUT of G2
   * - 0x720
     - ``ACQ_MEM``
     - RW
     - 12:0 ``base`` word of a memory code
   * - 0x724
     - ``ACQ_DEC_STEP``
     - RW
     - ``DS``, decimated samples per input sample times 2^32
   * - 0x728
     - ``ACQ_QUANT``
     - RW
     - 11:0 requantization threshold ``T``, reset 8
   * - 0x72C
     - ``ACQ_DOPP_START``
     - RW
     - signed rate of Doppler bin 0, cycles per decimated sample times 2^32
   * - 0x730
     - ``ACQ_DOPP_STEP``
     - RW
     - signed step between Doppler bins, same unit
   * - 0x734
     - ``ACQ_SEARCH``
     - RW
     - 6:0 ``ND`` (1 to 64), 9:8 ``NP`` minus 1, 15:12 ``C`` (1 to 10),
       20:16 ``K``, reset ``ND`` 1, ``C`` 1, ``K`` 1
   * - 0x738
     - ``ACQ_THRESH``
     - RW
     - 15:0 ``thresh`` over the mean in 2^-8, 19:16 ``M``, 23:20 ``N``,
       reset ``M`` 3, ``N`` 5
   * - 0x73C
     - ``ACQ_CHIP_RATE``
     - RW
     - code rate with no Doppler, chips per input sample times 2^32
   * - 0x740
     - ``ACQ_CARR_CENTER``
     - RW
     - signed carrier rate with no Doppler, cycles per input sample times 2^32
   * - 0x744
     - ``ACQ_AID``
     - RW
     - code Doppler per carrier Doppler times 2^32 (2^32 / 1540 for GPS L1
       C/A)
   * - 0x748
     - ``ACQ_HANDOFF``
     - RW
     - 5:0 ``channel``, 8 ``enable``, 13:9 ``int_len``, 31:16 ``lead`` in
       ring words
   * - 0x74C
     - ``ACQ_EXCL``
     - RW
     - 11:0 least second-peak exclusion half-width in bins, reset 1
       (``X`` of `Detection`_)
   * - 0x750
     - ``ACQ_CYCLES``
     - RO
     - core cycles of the last search, saturating
   * - 0x754
     - ``ACQ_CACHE``
     - RO
     - 7:0 valid spectrum slots
   * - 0x758
     - ``ACQ_SHORT``
     - RW
     - 13:0 short cycle ``SC`` of ``G1`` (`Codes`_), reset 0
   * - 0x780
     - ``ACQ_RESULT[0..19]``
     - RO
     - 0x780 + 4b: 32-bit half ``b mod 2`` of word ``b / 2`` of the last
       result record (words 0 to 9)

Loop engine (0x0800, default build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per channel ``ch`` at 0x0800 + 0x10 * ``ch``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x0
     - ``LOOP_CFG``
     - RW
     - 1:0 ``carr_order`` (3 third order, else second), 2 ``fll``, 3
       ``coherent``, 4 ``code_order2``, 11:8 ``mean_len`` ``K``, 15:12
       ``prescale``, 20:16 ``bit_period`` (minus 1); reset 0x00130A02
   * - +0x4
     - ``LOOP_CN0_OFS``
     - RW
     - 15:0 unsigned C/N0 offset in 2^-8 dB-Hz, reset 7680
   * - +0x8
     - ``LOOP_STATUS``
     - RO/W1C
     - 0 phase lock, 1 code lock, 2 freewheel, 3 bit sync valid, 8:4
       bit-sync offset, 31:16 C/N0 (all of the last dump); W1C sticky: 9
       ``lock_lost``, 10 ``refused``
   * - +0xC
     - 
     - 
     - reserved, reads 0

Engine (0x0C00):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0xC00
     - ``LOOP_LOCK``
     - RW
     - 15:0 ``phase_thr`` in 2^-16 cycle, 23:16 phase count, 31:24 code
       count; reset 0x10101000
   * - 0xC04
     - ``LOOP_CN0_CFG``
     - RW
     - 15:0 ``lock_thr`` in 2^-8 dB-Hz, 19:16 ``shift``; reset 0x00051A00
   * - 0xC08
     - ``LOOP_BSYNC``
     - RW
     - 7:0 ``thr``, reset 16
   * - 0xC10
     - ``LOOP_LOST_LO``
     - RO
     - ``LOOP_STATUS.lock_lost`` of channels 31:0
   * - 0xC14
     - ``LOOP_LOST_HI``
     - RO
     - channels 63:32
   * - 0xC20
     - ``LOOP_SS_CTRL``
     - RW
     - 5:0 channel, 17:8 ``len`` (``SL`` minus 1), 31 ``start`` (WO, reads
       0)
   * - 0xC2C
     - ``LOOP_SS_STATUS``
     - RO
     - 0 busy, 1 done, 2 valid, 3 ``tie``, 17:8 offset ``k``, 31:20
       ``M(k)`` (signed)
   * - 0xC30
     - ``LOOP_SS_INFO``
     - RO
     - 9:0 secondary index of the newest dump, 26:16 ``hc`` (both of the
       snapshot)
   * - 0xC40
     - ``VEC_STATUS``
     - RO
     - 2:0 ``held`` (sets held, 0 to 4), 3 ``busy`` (a sweep runs), 7:4
       ``result`` of the last commit (`Commit`_)
   * - 0xC44
     - ``VEC_AGE``
     - RW
     - 23:0 age limit in main samples, reset 2,618,816 (40 ms at
       65.4704 Msps)
   * - 0xC48
     - ``VEC_COMMIT_LO``
     - RW
     - ``S`` 31:0, taken by the next ``VEC_COMMIT_HI`` write
   * - 0xC4C
     - ``VEC_COMMIT_HI``
     - WO
     - 15:0 ``S`` 47:32; the write commits
   * - 0xC50
     - ``VEC_RATE[0..3]``
     - RW
     - 0xC50 + 4i: rate term ``V_i``, signed
   * - 0xC60
     - ``VEC_SLOPE[0..3]``
     - RW
     - 0xC60 + 4i: slope term ``W_i``, signed
   * - 0xC70
     - ``VEC_CODE[0..3]``
     - RW
     - 0xC70 + 4i: code-only term ``Q_i``, signed

Coefficients at 0x1000 + 0x20 * ``ch`` + 4 * ``k``, ``LOOP_K`` (RW, held in a
RAM that a reset does not clear, so firmware writes every word of a channel
before it gives the channel to the loop engine):
15:0 mantissa ``m`` (signed), 21:16 shift ``s``. ``k`` = 0 ``C0`` (carrier
proportional), 1 ``C1`` (carrier frequency), 2 ``C2`` (carrier frequency
rate), 3 ``F0`` (FLL into frequency), 4 ``F1`` (FLL into frequency rate), 5
``D0`` (code proportional), 6 ``D1`` (code integral), 7 ``A`` (carrier
aiding).

Geometry table at 0x1800 + 0x20 * ``ch`` + 4 * ``k``, ``VEC_GEOM`` (RW, 32
bits, word ``k`` of the row of channel ``ch`` as in `Geometry and common
state`_, held in a RAM that a reset does not clear). A write during a sweep
is answered after the sweep.

A search start clears ``done``, ``valid`` and ``tie`` and sets ``busy``,
which clears with ``done`` set when the result is in ``LOOP_SS_STATUS`` and
``LOOP_SS_INFO``. A start while ``busy`` is ignored. 0xC24 and 0xC28 are
reserved and read 0.

Channels (0x2000)
~~~~~~~~~~~~~~~~~

Per channel ``ch`` at 0x2000 + 0x20 * ``ch``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - ``CH_CFG``
     - RW
     - 0 ``mode`` (0 Gold, 1 memory), 1 ``sec_en``, 2 ``boc_en``, 3
       ``owner`` (reads 0 without the loop engine), 5:4 ``vec``, the vector
       mode (`Modes`_, reads 0 without the loop engine), 29:16 ``short``,
       the short cycle ``SC`` of ``G1`` (`Codes`_), reset 0
   * - +0x04
     - ``CH_G1``
     - RW
     - 13:0 FB, 29:16 INIT
   * - +0x08
     - ``CH_G2``
     - RW
     - 13:0 FB, 29:16 INIT
   * - +0x0C
     - ``CH_GOUT``
     - RW
     - 13:0 OUT of G1, 29:16 OUT of G2
   * - +0x10
     - ``CH_MEM``
     - RW
     - 12:0 ``base`` word of a memory code
   * - +0x14
     - ``CH_SEC``
     - RW
     - 12:0 ``base`` word of a secondary code
   * - +0x18
     - ``CH_SPACING``
     - RW
     - 15:0 spacing in 2^-15 chip, reset 16384
   * - +0x1C
     - ``CH_STATUS``
     - RO/W1C
     - 1:0 state (0 idle, 1 armed, 2 active), 5:2 generation (RO); W1C
       sticky: 18:8 ``refused``, one bit per reason code 1 to 11 (bit 7 + code),
       24 ``overrun``, 25 ``break``, 26 ``cfg_ignored``, 29:27
       ``discarded`` (saturating count)

Code RAM window (0x10000)
~~~~~~~~~~~~~~~~~~~~~~~~~

0x10000 to 0x17FFF maps the 8,192 words of the code RAM. Reads and writes
complete after the arbitration in `Shared resources`_.
