Cahaba-GNSS design description
==============================

The block is one correlator shared by 64 channels that runs behind real time.
Samples are written once into a ring per stream, and the correlator reads
them back a block of 16 samples per cycle, visiting the channels in runs. All
time in the block is a 48-bit sample index kept by one counter in the sample
domain, and every command that changes a channel names the sample at which it
takes effect. doc/interface.rst specifies the ports and registers. This note
covers how the units are built.

.. code-block:: text

    smp_clk                 |  core_clk (400 MHz)
                            |
    pins --> chb_fe (sample path) --async FIFO--> chb_buf (rings, 16 banks/stream)
                            |                       |   corr read   ^ acq read
                            |      chb_sched --blk--> chb_corr <---> chb_code (code RAM)
                            |        ^  ^  pf        |  dumps  latches
                            |        |  +------------+-----+     |
                            |   commands, epochs   chb_host <---- chb_time (epochs, PPS, mark)
                            |                      AXI4-Lite slave, AXI4 record master
    chb_time (tick counter) |

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
     - State
   * - ``chb_fe``
     - Sample path, sample index, sample FIFO, restart sequence
     - Built
   * - ``chb_buf``
     - Rings, bank arbitration, overrun checks
     - Built
   * - ``chb_sched``
     - Channel states, command judge, run choice, issue
     - Built
   * - ``chb_code``
     - Code generators, code RAM, code windows and taps
     - Built
   * - ``chb_corr``
     - NCOs, wipe-off, correlators, dumps, measurement latches
     - Built
   * - ``chb_time``
     - Live time, measurement epochs, PPS, time mark
     - Built
   * - ``chb_host``
     - Registers, record formatting, memory rings, interrupts
     - Built
   * - ``chb_itf``
     - Pulse blanking and notch filters
     - Not built
   * - ``chb_acq``, ``chb_fft``, ``chb_det``
     - Acquisition
     - Not built
   * - ``chb_loop``
     - Tracking loops
     - Built

Units that are not built answer their register range with zeros through
``chb_reg_null``, and their ports into the built units are held idle in
``chb_top``.

Tracking pipeline
-----------------

The scheduler issues one block per cycle as a ``blk_t``. A block carries the
channel, the ring word and every event that falls inside it: a start with its
payload, a stop, up to two rate updates and a measurement latch, each with its
lane. The scheduler chooses the next run while the current one issues and
sends a prefetch to the correlator and the code generator at least
``PF_LEAD`` cycles ahead. Both keep the context of the running channel in
registers, load the prefetched context on the first block of a run and write
it back after the last. A channel is prefetched again only after both
write-backs have been reported.

The correlator computes the lane phases feed-forward from the block-start
phases, the rates and the event lanes. Only the block-to-block phase updates
are one-cycle recurrences, and each is a single add of a precomputed
increment (with a parallel add-minus-length and select for the code phase).
It reads the ring word and asks the code generator for the taps of all 16
lanes, both at fixed latencies (``BUF_RD_LAT``, ``CODE_LAT``), so nothing in
the pipeline stalls. Lane products are summed by adder trees per tap and
component, split at the prompt code epoch.

The code generator keeps per channel a window of 16 composite chips whose
element 3 is the prompt chip at block start. It shifts the window by the
chips the block consumed (at most four) and appends chips from the LFSR pair
(four steps a cycle) or from a memory-code word buffer. A start is prepared
off the throughput path by a prime engine that steps the LFSRs to the start
chip before the scheduler may run the channel.

Issue is credit-based. A run starts only when the host's dump queue has more
than ``CORR_PIPE_MAX + 4`` free entries, so it can finish without a gap: a
64-block run closes at most four dumps because the shortest code period is
256 samples at the top code rate. The dump queue holds 64 entries.

Fixed latencies in the tracking pipeline, counted from the block at the
correlator input:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Code request and ring read
     - 9
   * - Ring word back (``BUF_RD_LAT`` = 3)
     - 12
   * - Taps back (``CODE_LAT`` = 4)
     - 13
   * - Measurement latch and overrun report
     - 13
   * - Dump
     - 17
   * - Retire of a run
     - last block plus 18

A latch waits until the ring response of its block is known, so a latch in a
block lost to an overrun, or in a later block of that run, is sent with its
valid bit clear and the epoch record shows the channel as invalid. Every
block with a latch still sends one, because the time base completes an epoch
by counting them.

The correlator keeps six run contexts in flight, read one stage ahead of the
phase and accumulator recurrences. The carrier phase is added as two 32-bit
halves, with the carry of the fraction taken into the cycle count one block
later, and the code phase subtracts the code length one stage ahead, so each
recurrence is one add and a select.

Code generator
--------------

The configuration of each channel sits in flops and is captured with the
prefetch. The code context (281 bits) holds the window, the LFSR states, the
secondary bits of the current and next period and a 96-chip memory-code
buffer, which asks for a refill at 64 chips or fewer. The code RAM port
serves, in order, refills of the running and prefetched contexts, a host
access that has waited 32 cycles, the prime engine, the acquisition port and
the host. A Gold-code prime takes about a quarter of the start chip in cycles
(up to about 4,100 for a 16,383-chip code), a memory-code prime 20 to 30.

Commands
--------

The scheduler keeps, per channel in flops, the state, position, the
scheduled-through index, the control slot and the two-entry update queue.
Commands from the host, the acquisition handoff and the loop engine are
judged one at a time against the scheduled-through index, in a four-stage
judge. A run includes only commands armed before it was chosen, so a command
is applied exactly at its sample or refused. The candidate tree finds the
most-lagging runnable channel in two levels per stage. Distances between
44-bit word indices are split across two stages (a low difference with
negative and fits flags, then saturation), so no stage holds a wide subtract
in front of a compare. The progress minimum towards the time base holds back
freshly armed starts so that it never runs ahead of the latch counts.

Loop engine
-----------

``chb_loop`` takes the dumps of loop-owned channels into a queue of 64
entries in a two-port RAM and issues them into one fixed-latency pipeline,
at most one every 16 cycles. A dump is issued only when no earlier dump of
its channel is still inside the pipeline, which the scheduler's hold already
guarantees for every dump but the first of a new generation. Per-channel
state sits in two two-port RAMs, one read at issue and written back about
ten cycles later (prompt mean, C/N0 averages, FLL prompt, bit sync, sign
history) and one read and written around the loop filters (integrators,
lock counters, freewheel). The window of prompt values for the running mean
has a RAM of its own (16 slots per channel), and the coefficients are one
RAM of 512 words that the pipeline reads eight words at a time ahead of the
filters and the host reads between them.

The Costas and FLL vectors enter one pipelined CORDIC in consecutive cycles,
one iteration per stage, and the code discriminator goes through a restoring
divider of one quotient bit per stage beside it. The filters split every
64-bit sum into one add per stage. Finished updates wait in a four-entry
output buffer. The arm is sent from its head, the judge's outcome is
written back into the entry, and the loop record leaves once the outcome is
known. The issue counts the entries in flight, so the buffer never
overflows and the pipeline never stalls.

The tracking ring's record merge puts a loop record directly after its
dump's record. The host's dump queue keeps, with each dump, whether its
channel was loop-owned when it arrived (the engine takes the same
decision in the same cycle), and after the record of such a dump only the
loop record may follow. The secondary-code search reads a channel's sign
history through the state RAM's read port in a cycle without an issue,
then compares one offset per cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 
     - Core clock and synchronous reset
   * - ``i_reg``, ``o_reg``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register range 0x0800 to 0x1FFF; the answer comes one cycle after
       the request, or up to ten cycles for a coefficient read
   * - ``i_owner``
     - in
     - 64 bits
     - ``CH_CFG.owner`` of every channel
   * - ``i_dump_vld``, ``i_dump``
     - in
     - ``dump_t``
     - Correlator dumps; taken when ``i_owner`` of the dump's channel is 1
   * - ``o_dump_free``
     - out
     - 7 bits
     - Free queue entries, lower by one the cycle after each dump taken
   * - ``i_loop_delay``
     - in
     - 16 bits
     - ``LOOP_DELAY``
   * - ``o_arm_vld``, ``o_arm``
     - out
     - ``arm_t``
     - Update, held until ``i_arm_ready``
   * - ``i_arm_ready``
     - in
     - 
     - Arm taken
   * - ``i_arm_result``
     - in
     - ``arm_result_t``
     - Outcome of the taken arm, one per arm, in order, at any later cycle
   * - ``o_rec``, ``i_rec_ready``
     - out, in
     - ``rec_word_t``
     - Loop records, four words, each held until ready
   * - ``o_irq``
     - out
     - 
     - One-cycle ``IRQ_STATUS.loop`` event

Cycles after the issue of a dump:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Front results, early state written back, CORDIC and divider inputs
     - 7
   * - C/N0
     - 15
   * - Coefficient fetch starts
     - 18
   * - Code discriminator, Costas angle, FLL angle
     - 26, 27, 28
   * - Filters start, late state read the cycle before
     - 28
   * - Late state written back
     - 40
   * - Output entry written, arm offered the next cycle (``LOOP_LAT``)
     - 41

A testbench may offer a dump in any cycle while ``o_dump_free`` is nonzero.
It sees the arm ``LOOP_LAT`` cycles after the dump is issued (see the
package) and the record after the outcome. The issue of a dump waits 16
cycles after the previous issue, for an earlier dump of its channel to
leave the pipeline and for a free output entry, so with the scheduler's
hold in place the engine keeps up with one dump every 16 cycles.

Measurement epochs
------------------

An epoch opens when a slot is free and its sample is beyond the ring writer.
It completes when the writer has passed it, the progress minimum is past it
and the latches written equal the latches issued. The completed index the
scheduler uses for the start rule moves as soon as an epoch looks complete,
and the epoch is final only if that still holds six cycles later, which
covers a start judged against the older value. If it no longer holds, the
scheduler's index goes back to the last final epoch.

Front end restart
-----------------

A stream break runs an acknowledged stop: the core raises a stop request that
is held until the sample side answers, the sample side clears its index and
both FIFO sides are reset together, and only then is ``FE_STATUS.ready`` set.
The request synchronizer reads high while the sample side is in reset, and
the core waits for a toggle from the sample side after its own reset, so a
one-cycle reset of either domain still ends in a full restart at index 0.

Clock crossings
---------------

.. list-table::
   :header-rows: 1

   * - Crossing
     - Wrapper
   * - Sample words into the core
     - ``chb_async_fifo`` (gray pointers, 8 words)
   * - Stop request and acknowledge of the restart sequence
     - ``chb_sync_bit`` level handshake
   * - Front-end settings and histogram snapshots
     - ``chb_sync_data``
   * - Sample-domain reset state into the core
     - ``chb_sync_bit``
   * - Sample tick counter into the time base
     - gray code through ``chb_sync_bit``
   * - Time-mark input
     - ``chb_sync_bit``

Memories
--------

Every array over 4,096 bits sits behind ``chb_ram_sp`` or ``chb_ram_1r1w``,
which map onto the ASAP7 fakeram and fakeregfile macros in synthesis and are
behavioural in simulation.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
   * - Sample ring
     - 16 banks of 256 x 128 per stream
     - ``chb_ram_sp``
   * - Code RAM
     - 8,192 x 32
     - ``chb_ram_sp``
   * - Correlator context
     - 64 entries
     - ``chb_ram_sp``
   * - Code context
     - 64 entries
     - ``chb_ram_sp``
   * - Epoch slots
     - 2 x 64 entries
     - ``chb_ram_1r1w``

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Arithmetic
   * - Correlator occupancy at most 70%
     - 64 channels at 65.4704 Msps need 261.9 million blocks a second, 65.5%
       of 400 MHz. Runs are chosen and prefetched while the previous run
       issues, so a change of channel costs no cycle in steady state.
   * - Context RAM port
     - A caught-up channel runs only once it lags by the minimum run (8
       blocks), so each single-port context RAM sees one read and one write
       per run of at least 8 cycles.
   * - Timing at 2.5 ns
     - The one-cycle recurrences are a 64-bit carrier add, a 46-bit code add
       with a parallel modulo subtract, the window shift and the four-step
       LFSR.
