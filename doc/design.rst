Cahaba-GNSS design description
==============================

The block is one correlator shared by 64 channels that runs behind real time.
Samples are written once into a ring per stream, and the correlator reads
them back a block of 16 samples per cycle, visiting the channels in runs. All
time in the block is a 48-bit sample index kept by one counter in the sample
domain, and every command that changes a channel names the sample at which it
takes effect. doc/interface.rst specifies the ports and registers. This note
covers how the units are built.

The index wraps after 2^48 samples (49.8 days at 65.4704 Msps) and the word
index after 2^44 words, and we treat a wrap as no event. Every compare of two
sample or word indices goes through the package's helpers (``sidx_later``,
``sidx_earlier``, ``widx_later``, ``widx_earlier``), which subtract modulo
the width and read the top bit of the difference, with an equality test
beside it for "later". Such a compare costs a subtract of the same width, as
the plain compare did. No unit uses the largest index as "never": an idle
channel's progress, an empty leaf of the progress tree and an empty ring
carry a flag of their own. Until the ring is full its held window starts at
the first word written in the run, so a read from before the start fails
however the two indices compare.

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
     - Pulse blanking and notch filters (default build)
     - Built
   * - ``chb_acq``, ``chb_fft``, ``chb_det``
     - Acquisition: capture, rows, transforms, spectrum cache, detection,
       handoff
     - Built
   * - ``chb_loop``
     - Tracking loops (default build)
     - Built

A unit left out of a build (``chb_itf`` and ``chb_loop`` in the minimal
build) answers its register range with zeros through ``chb_reg_null``, and its
ports into the other units are held idle in ``chb_top``.

``chb_top`` passes ``HAS_WIDE`` to the front end, the rings, the acquisition
unit, the interference registers and the host, and the scheduler gets it as
an input. The wide sample pins exist in both builds. Without the wide stream
the front end ignores them, the wide ring is not built and its write count
is held at zero, so every unit sees stream 2 as absent.

Sample rings
------------

``chb_buf`` holds one ring of 4,096 words per main stream and, with
``HAS_WIDE``, a wide ring of 8,192 words. Every ring is 16 single-port banks
interleaved by word address, so word ``w`` is in bank ``w mod 16``. A main
bank is one 256 x 128 macro, and a wide bank of 512 words is two of them
stacked by ``chb_ram_sp``.

A FIFO entry from the front end carries main word ``w`` of each main stream
and wide words ``2w`` and ``2w + 1``. The entry passes a staging FIFO of four
and is written to every ring in one cycle: bank ``w mod 16`` of the main
rings and the bank pair ``2w mod 16``, ``2w mod 16 + 1`` of the wide ring,
both at the same row. The writer waits while the correlator reads one of its
banks in the same ring. A correlator run reads a wide bank pair in two
cycles, so the writer can wait up to four cycles where it waits two on the
main rings. Both write counts move together, ``RING2_WR_WORD`` being twice
``RING_WR_WORD``, so the wide held window is the main window doubled and
needs no counter of its own.

The acquisition reader also waits for the banks of a staged entry while the
correlator holds the write off. It loses a few cycles in rare cases, and its
ready depends on the correlator's request through one bank compare only.

A read names its stream with two bits. The run tag, the stream and the break
are checked in the request cycle, and the held window in the access cycle
against the counts of that cycle, so the compares start from registers and
not from the readers' ports. The two cycles agree, because the write granted
with the request moves the window only at words in its own banks, which no
read of that cycle touches, and an assertion checks it. The window of a wide
word ``v`` is checked as ``v / 2`` against the main window modulo 2^43, so
no doubled bound is kept. A read of an absent stream fails. The answer
leaves through a one-hot pick per ring with the check folded in, so the read
data of all three rings meets a single AND-OR in front of the response
register and ``BUF_RD_LAT`` stays 3. The wide path adds the row select of
the stacked macros in front of it.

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
256 samples at the top code rate. The dump queue holds 64 entries in
``chb_ram_queue``, the same queue that the loop engine uses (see `Loop
engine`_).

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
     - 18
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
recurrence is one add and a select. The 32-bit sums are accumulated as two
16-bit halves a cycle apart. The upper half takes the carry of the lower one
and the sign of the block sum in the next stage, where the upper half of the
previous block has just been written, so the context write-back and the dump
follow the lower half by one cycle.

Code generator
--------------

The configuration of each channel sits in flops and is captured with the
prefetch. The code context (299 bits) holds the window, the LFSR states, the
secondary bits of the current and next period and a 96-chip memory-code
buffer, which asks for a refill at 64 chips or fewer. The code RAM port
serves, in order, refills of the running and prefetched contexts, a host
access that has waited 32 cycles, the loop engine's secondary-code search
(at most 32 words a search), the prime engine, the acquisition port and the
host. A Gold-code prime takes about a quarter of the start chip in cycles
(up to about 4,100 for a 16,383-chip code), a memory-code prime 20 to 30.

The short cycle of ``G1`` adds two fields to the context: the chips left to
``G1``'s next short reload (``g1_left``, 1 to ``SC``) and four flags that say
after which step of the next block ``G1`` reloads (``g1_reload``), for the
period end or the short cycle. The flags are registered with the block
before, so the four-step chain of ``G1`` selects on flops, while ``G2``
keeps its compare of ``rem``. We form them from an eight-chip
look-ahead of the current ``rem`` and ``g1_left`` (``g1_reloads``), and the
advance only picks four of the eight, so no add sits in front of their
compares. A short cycle of 1 to 3 chips reloads more than once in a block.
The look-ahead takes this from the divisors of counts up to 7, and the
count update reduces at most 3 chips past a reload in the same way, so no
divider is needed. ``SC = 0`` gates the short reloads off, and ``SC >= L``
needs no gate, because ``g1_left`` then never falls below ``rem``.

The prime engine steps ``G1`` through the fast-forward with the same flags.
No period ends inside the fast-forward, so the flags are formed there as if
the period were endless. One more cycle at the anchor (``P_FLAGS``) forms
them again with the anchor's ``rem``, so a start may fall at any chip, also
past ``SC``.

Commands
--------

The scheduler keeps, per channel in flops, the state, position, the
scheduled-through index, the control slot and the two-entry update queue.
Commands from the host, the acquisition handoff and the loop engine are
judged one at a time against the scheduled-through index, in a four-stage
judge. A run includes only commands armed before it was chosen, so a command
is applied exactly at its sample or refused. The candidate tree finds the
most-lagging runnable channel in two levels per stage. Distances between
44-bit word indices are split across two stages (a low difference with the
sign and a fits flag of the whole difference modulo 2^44, then saturation),
so no stage holds a wide subtract in front of a compare. The progress minimum
towards the time base compares modulo 2^48 in each stage of its tree and
carries a valid bit beside each index, so idle channels and padding leaves
never win. It holds back freshly armed starts so that it never runs ahead of
the latch counts.

A start accepted on a stopping channel takes the channel over while the
stopping run may still wait to issue, and that run latches every epoch before
its stop. The channel keeps a flag until the run's stop block applies. While
the flag is set, its progress holds the earlier of the old progress and the
new start (written one cycle after the judge, from one compare behind a mux on
the judge's channel), and a cancel of the new start leaves it valid. The stop
block then moves the progress to the new start, or clears it if the start was
cancelled. The vector set retirement reads the same minimum, so it waits for
the stopping run too.
A dump of the stopping run that arrives in the cycle of the judge's write of
the start sets no loop hold, because only an update of the new generation
could release it.

The run builder takes a snapshot of one channel and commits its run three or
more cycles later, so nothing may empty that channel's update queue in
between. The judge and the builder lock each other out per channel, the
issue stage applies events only to a busy channel, and a stream break drops
the run being built. An overrun stop comes either from the builder itself,
for a channel more than ``OVERRUN_LAG`` words behind, or from the
correlator's report of an overwritten ring word (``i_overrun``). The
correlator reports an overrun with the block's ring response and retires the
run at least five cycles later (see the fixed latencies under `Tracking
pipeline`_), so a report always names a channel whose run was chosen and is
not yet retired by the correlator. The builder takes only a channel that
both the correlator and the code generator have retired, so an overrun
report never meets a run being built for its channel. The scheduler asserts
this rule (``overrun_only_running``), and its formal wrapper reports
overruns only while a run of the channel is in the correlator.

An armed channel is runnable only once its prime is done. A cancel, a stop or
a new start drops a prime that is still pending but leaves one already taken
running, so the scheduler counts each channel's primes taken and not yet
done, and the channel counts as primed only at a count of zero. Primes finish
in the order they were taken, so the newest start's code context is written
last. No more than ``PRIME_QUEUE_DEPTH + 2`` primes are in flight at once
(the scheduler's hold register, the prime engine's queue of two and the one
being built), and the count is sized for that bound, which the scheduler
asserts (``prime_count_bounded``).

Each channel keeps the stream of its start, and its position, slot, queue and
hold are indices of that stream. The candidate tree and the run builder read
the write count of the channel's own ring (``i_wr_word``, or ``i_wr_word2``
for the wide stream), so a run, the minimum run, the 64-block limit, the
loop-owned limit of ``LOOP_DELAY / 16`` blocks and the overrun limit are all
counted in the channel's own words. The overrun limit is 4,088 words on a main
stream and 8,176 words on the wide stream. The judge reads the wide count for
the ``start_old`` limit of a wide start (``RING2_WR_WORD - 8048`` words) and
compares a wide start with ``2E`` of the last completed epoch.

A start ``2^41`` words or more ahead of its own ring writer is refused as
``start_old`` as well, because a main start that far ahead would count as
earlier than every other channel in the progress minimum. Stage 1 of the judge
registers the start word less the writer word beside the old limit, and stage
2 reads the top bits of that difference.

The ``start_epoch`` rule ends once the word of the epoch lies ``2^41`` words
or more behind ``i_wr_word``. The judge takes that difference from the flops
that hold the epoch, not from its port, whose hold buffers leave no time for
the subtract, and sets a flag from it a cycle later. The flag holds until the
epoch or its valid changes, because the difference wraps at ``2^44`` words.

The tree compares lag in time. The key of a wide channel is its lag in wide
words, and the key of a main channel is twice its lag in main words. A main
key saturates at the 14-bit key width from a lag of 8,192 words, which is far
past the overrun limit, so the keys and the compares of the tree stay as wide
as before and the doubling costs only a shift and a select in the saturation
stage.

The progress towards the time base is in wide samples: a main channel's
progress ``p`` counts as ``2p`` modulo 2^48, and a wide channel's as its own
index. The time base compares it with ``2E``, so one minimum serves both kinds
of channel. The issue stage latches a wide channel at wide sample ``2E``,
always an even lane.

The scheduler and every sub-module that indexes channels take the channel count as a
parameter (``CHANNELS``, the package's 64 by default), so the proofs can run
at a few channels. Inside the scheduler a channel index is
``$clog2(CHANNELS)`` bits wide. The judge's write-back, the commit, the
applied events and the chosen run carry their channel beside the record at
that width, the candidate tree pads its leaves to a power of four and the
progress tree to a power of two. The ports to the rest of the chip keep the
package's 6-bit channel fields, which must then name a channel below
``CHANNELS``, and a channel status address past the last channel reads as
zero. Sample and word indices keep the package's widths, and at 64 channels
every width equals the package's.

Loop engine
-----------

``chb_loop`` takes the dumps of loop-owned channels into a queue of 64
entries and issues them into one fixed-latency pipeline,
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
64-bit sum into one add per stage. Synthesis builds a plain wide sum as one
long carry chain, so the 64-bit filter sums, the 40-bit C/N0 averages and
the 36-bit prompt mean are written as two halves, with the upper half formed
for both carries. Finished updates wait in a four-entry
output buffer. The arm is sent from its head, the judge's outcome is
written back into the entry, and the loop record leaves once the outcome is
known. One arm is outstanding at a time, which the judge's few cycles per
ruling allow at one dump every 16 cycles. The issue counts the entries in
flight, so the buffer never overflows and the pipeline never stalls.

Stream breaks and overrun stops drop the updates of the dumps already
taken. The engine counts, per channel, the dumps between the take and the
output buffer. A stop of the channel (a break stops all of them) copies
that count into a cut count, and as many of the channel's next dumps to
reach the buffer are marked. The buffer also marks its own entries of the
channel. A marked entry that has not been armed is skipped with the outcome
dropped, and a refusal of a marked entry that was already armed is
reported as dropped. Both the stop and the take are counted a cycle late,
which keeps the cut exact and keeps the 64-channel stop vector off the arm
path.

Both dump queues, the engine's and the host's, are ``chb_ram_queue``
(rtl/common). Its entries sit in a two-port RAM, and a head register in
front holds the oldest one. The free count drops in the cycle after a take
and rises in the cycle after an issue, so an entry in the head or on its way
out of the RAM is still counted. The head is refilled from the RAM in the
cycle it is issued, so a full queue can issue every cycle, and an entry
taken into an empty queue is in the head three cycles later.

The tracking ring's record merge puts a loop record directly after its
dump's record. The host's dump queue keeps, with each dump, whether its
channel was loop-owned when it arrived (the engine takes the same
decision in the same cycle), and after the record of such a dump only the
loop record may follow.

Vector tracking
~~~~~~~~~~~~~~~

``chb_loop_vec`` holds the vector registers, the common state and its shadow,
the commit judge and four set slots in commit order. The request cycle of a
``VEC_COMMIT_HI`` write forms ``S``, ``S - LOOP_DELAY`` and the compare with
every held ``S``, and the judge rules in the next cycle against ``TIME_NOW``
of the request cycle, so no 48-bit sum sits in front of the judgment. The
judge takes the difference ``d = S - LOOP_DELAY - TIME_NOW`` modulo 2^48 and
accepts only ``1 <= d < 2^45``. Wide channels compare ``2S``, which the
window keeps less than 2^46 samples (plus twice ``LOOP_DELAY``) ahead of the
wide index. An
accepted commit copies the common state, every channel's generation and its
wide flag, takes slot ``oldest + held`` and starts the sweep.

``chb_loop_vec_sweep`` forms one row every 16 cycles. In the frame of row
``r`` it reads the four gains and then the four base words of the channel
from the geometry table (512 x 32, one port), asks for the channel's ``A``
on the coefficient RAM's read port below the fetch and the host, and issues
the twelve gain products on one 33 x 33 multiplier. The products of one
kind arrive every third cycle, so each of the three sums has a cycle to
itself. In the next frame a second multiplier forms ``x * mA`` in two halves
and ``dA * mA``, and the row is written in phase 13, so a sweep takes 65
frames, 1,040 cycles from the commit. The host reads the table in the eight
phases the sweep leaves free, and its writes wait for the end of the sweep.

``chb_loop_vec_mul`` cuts its operands into digits of at most 17 x 9 bits,
since a 16 x 16 product did not fit a cycle elsewhere in the engine, and
adds them in three more stages (five cycles).

A dump of a vector channel waits at the queue head while the newest set is
being swept and its ``S'`` is at or before the dump's ``Y``. The test is
formed over two cycles from the head, which costs a dump that finds the
queue empty two cycles and costs nothing at full load, where the next head
is ready long before the 16 cycles have passed. ``chb_loop_vec_pred``
compares ``Y`` with every held ``S'`` at the issue, picks the newest set
that applies, reads the channel's row from that set's bank and forms both
products on its own multiplier. The prediction is in the token slot 11
cycles after the issue, well before the filters take it at cycle 28. Each
set has its own single-port bank of 64 x 196 bits. The sweep writes only
the bank of the set it forms and a dump never reads a set being swept, so
the two never meet on one port.

The filters take the rebase operand (the negated prediction or the last
one) at stage 0 and add it at stage 1, add the carrier prediction to the C0
term at stage 4 and take the code prediction in place of the code sum at
stage 11, so ``LOOP_LAT`` stays 41. The late state gains the residual flag
and the last prediction.

A set retires when a later set is held and the scheduler's progress has
passed that set's ``S``, compared in wide samples as ``2S``. The commit
window keeps that compare within half the index range. A channel's progress moves when a run is issued to
the correlator, so a run still inside it can hold a dump that needs the
retiring set (a stopped channel's last run, for example). The retirement
therefore waits until every channel that was busy in the correlator has
been idle once, and then marks the set with the count of dumps taken. The
set is freed when the engine has finished that many dumps. A stream break
marks every held set in the same way.

Secondary-code search
~~~~~~~~~~~~~~~~~~~~~

The sign history of a channel is a partial word of up to 31 signs in the
early state and 32 ring slots of 32 signs in a RAM of its own (2,048 words
of 32 bits). A slot is written once its word is full, so the RAM and the
partial word together always hold at least the newest ``min(hc, 1024)``
signs. The search (``chb_loop_ss``) runs in these steps:

* Snapshot. It reads the early state of the channel through the state
  RAM's read port in a cycle with no issue and no dump in the front, so the
  snapshot lies between two dumps. From then until every history slot is
  read, dumps of that channel wait at the head of the queue.
* Load. It reads the 32 slots oldest first, starting at the slot of the
  partial word, and then takes the partial word, shifting each word into a
  register of 1,056 bits. Beside it, it reads ``ceil(SL / 32)`` code words
  at ``CH_SEC.base`` through the code RAM's arbiter, where it ranks below
  the correlator refill and an urgent host access only.
* Align. Both registers shift by one bit a cycle, up to 32 cycles, until
  bit ``i`` of the history is the ``i``-th newest sign and bit ``i`` of the
  code is chip ``SL - 1 - i``. The window mask and the wrap tap at bit
  ``SL - 1`` are set here.
* Run. Every cycle the low ``SL`` bits of the code register rotate up by
  one with the wrap tap, which gives the next offset's pattern. The 1,024
  agreement bits are counted in three pipelined stages (groups of eight,
  sums of eight groups, the total), and the largest magnitude with its tie
  flag is kept.

A 1,024-chip search is done about 1,100 cycles after its start write
(1,100 in the loop harness, where the code RAM grants three requests in
four).

The history RAM holds whatever a reset left in it, so a reset empties the
histories through the early state instead. For 64 cycles after the reset
the front writes zero into the early state of one channel a cycle, on the
write-back port, which has nothing else to do then. Until the sweep ends the
issue is held and no snapshot is granted, so dumps wait in the queue and a
search that was started waits in its snapshot step. A count of zero sets no
bit of the window mask, so the stale slots in the RAM never reach the sum,
and the search of a cleared channel ends at offset 0 with a metric of 0.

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
     - ``LOOP_DELAY``, taken a cycle late
   * - ``i_break``, ``i_overrun_stop``
     - in
     - 1, 64 bits
     - Stream break and overrun stops, in the cycle the scheduler applies them
   * - ``o_ss_chan``, ``i_sec_base``
     - out, in
     - 
     - Channel of the search and its ``CH_SEC.base``
   * - ``o_code_rd``, ``o_code_addr``, ``i_code_gnt``
     - out, in
     - 
     - Code RAM read request, held until granted
   * - ``i_code_rvld``, ``i_code_data``
     - in
     - 
     - Code word, the cycle after its grant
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
   * - ``o_irq_lost``, ``o_irq_refused``
     - out
     - 
     - One-cycle ``IRQ_STATUS.lock_lost`` and ``loop_refused`` events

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

An epoch opens when a slot is free, its word is at or after the ring writer's
and less than 2^41 words ahead of it, and its block is later than the block
of every open epoch of the run. An epoch farther ahead waits in the
generator without an overrun, so that ``2E`` still lies ahead of the wide
writer when the epoch opens. The far compare comes from bits 43:41 of the
word difference and is registered a cycle ahead on the index the generator
takes next. The writer only moves towards the epoch, so a flag one cycle old
can delay an open by a cycle and never lets a far epoch open. The
scheduler's issue stage takes one latch a channel in a block, so two open
epochs must never share one. Setting the enable starts the generator again
from ``EPOCH_FIRST``, so epochs up to the block of the latest open one are
skipped there without an overrun. Epoch ``E`` falls on wide sample ``2E``,
so epochs in different main blocks also lie in different wide blocks. A break keeps only the slot whose record is
already on its way. That slot holds an index of the old run, so it is left out
of the comparison and stays the older slot until its record is written.
An epoch completes when the writer has passed it, the progress minimum is past
it (or no channel is busy, which the progress tree flags) and the latches written
equal the latches issued. The scheduler reports its progress in the wide
index, a main channel's progress ``p`` as ``2p``, so the time base compares
it with ``2E`` modulo 2^48. The epoch generator steps modulo 2^48. The completed index the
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

Wide sample path
----------------

The wide stream has a ``chb_fe_path`` of its own beside the main paths in
``chb_fe_smp``, built with ``SAMPLES = 2``. It takes both wide samples of an
edge together and spends the stages that the main paths use on mixing and
decimation as plain delays, so a pair leaves the path with the main sample of
the same edge in either mode. From DC removal on, the path is the main
paths' logic, repeated for each sample of the clock. The DC accumulators take
both steps in one sample clock, two subtract-and-add steps in series, which
the 15.3 ns period allows. With the interference unit the pair passes a
``chb_itf`` of two samples a clock, three stages like the main streams'.

The pair then shares the main paths' histogram window, word count and
packing. Sixteen clocks fill one word per main stream and a 256-bit register
whose halves are wide words ``2w`` and ``2w + 1``, and one FIFO entry takes
them all with the index ``w``. No counter of the wide index exists in the
front end, so the testbench start of the index (``dv/sim``) needs nothing new
there.

Acquisition pipeline
--------------------

Three units form one pipeline with no backpressure past the bin buffer:

* ``chb_acq`` owns the registers and the sequence of a search. It checks the
  request, reads the capture from the ring and decimates it into the capture
  RAM, generates the code row, and produces rows (wipe-off, compression,
  coherent fold, normalization and product gain) into a double-buffered bin
  buffer. Rows leave
  it as frames of ``fft_pt_t``, one point per cycle within a frame.
* ``chb_fft`` holds the forward and inverse pipelines, the product with the
  cached code spectrum, and the spectrum cache with its tags. A code-row
  frame ends in its cache slot, and a data frame leaves the inverse pipeline
  as ``fft_cell_t`` cells in natural bin order, with the frame's tag and
  exponent.
* ``chb_det`` squares and accumulates the cells, tracks the peaks and the mean,
  decides the search and each dwell (``verdict_t`` back to ``chb_acq``),
  computes and arms the handoff, and writes the result record.

The types are in ``chb_acq_pkg``. The ports between the units:

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``acq_rd``, ``acq_rd_ready``, ``acq_rsp``
     - ``chb_acq``
     - ``chb_buf``
     - Capture reads of the ring (``ring_rd_t``, ready, response after
       ``BUF_RD_LAT`` cycles)
   * - ``wr_word``, ``wr_word2``
     - ``chb_buf``
     - ``chb_acq``, ``chb_det``
     - Write counts of the main and wide rings. Each unit registers both at
       its edge and takes the searched stream's count a cycle later
   * - ``acq_cram_*``
     - ``chb_acq``
     - ``chb_code``
     - Code RAM reads for a memory code row
   * - ``acq_req`` (``acq_req_t``)
     - ``chb_acq``
     - ``chb_fft``, ``chb_det``
     - The request of the running search, held from start to end
   * - ``acq_start``, ``acq_abort`` (``acq_abort_t``)
     - ``chb_acq``
     - ``chb_fft``, ``chb_det``
     - Start pulse; end of the search with an error, which empties every
       pipeline. ``chb_det`` takes an abort until its handoff start is taken
       or, without a handoff, until it forms the record, and ignores a later
       one
   * - ``cache_req`` / ``cache_rsp``
     - ``chb_acq`` / ``chb_fft``
     - ``chb_fft`` / ``chb_acq``
     - Spectrum lookup at the start. A miss reserves the least recently used
       slot
   * - ``cache_flush``
     - ``chb_acq``
     - ``chb_fft``
     - ``ACQ_CTRL.flush``
   * - ``cram_wr_vld``, ``cram_wr_addr``
     - ``chb_code``
     - ``chb_fft``
     - Host writes into the code RAM, for invalidation
   * - ``fft_in`` (``fft_pt_t``)
     - ``chb_acq``
     - ``chb_fft``
     - Code rows and data rows, always accepted
   * - ``fft_out`` (``fft_cell_t``)
     - ``chb_fft``
     - ``chb_det``
     - Correlation cells, always accepted
   * - ``dwell_start`` (``dwell_start_t``)
     - ``chb_acq``
     - ``chb_det``
     - ``P_g`` of each dwell as its capture begins
   * - ``verdict`` (``verdict_t``)
     - ``chb_det``
     - ``chb_acq``
     - After the search and each dwell: run a dwell, or finish
   * - ``det_done``
     - ``chb_det``
     - ``chb_acq``
     - The result record has been offered; the search is over
   * - ``hand_*``
     - ``chb_det``
     - ``chb_sched``
     - Handoff start (``arm_t``) and the judge's result
   * - ``acq_rec``
     - ``chb_det``
     - ``chb_host``
     - Result record words
   * - ``result_words``
     - ``chb_det``
     - ``chb_acq``
     - Words 0 to 9 of the last record, for ``ACQ_RESULT``. The error code
       and ``detected`` of word 0 are the only source of ``ACQ_STATUS`` and
       the two interrupts at the end of a search

Every memory that is read and written in one cycle (the coherent fold, the
non-coherent row, the long delay lines of the transforms) is split into two
single-port banks by address parity, so the read and the write of one cycle
always go to different banks.

Row producer
~~~~~~~~~~~~

``chb_acq`` reads one ring word at most every four cycles and decimates it
four samples a cycle. Each lane adds ``j * DS`` to the 32-bit phase, so the
carries give the decimated index of every lane, and up to four finished
samples leave the integrate-and-dump per cycle. A sample goes to slot
``m mod 4`` of capture word ``m / 4``. The capture RAM is split by word
parity, so a cycle that finishes one word and the last part-word of a capture
writes both. Samples before ``C0`` fall on negative indices and are dropped,
because the grid starts at the word that holds ``C0`` with the phase
``-(C0 mod 16) * DS``. A dwell starts the grid at ``n_s`` from the product
``(n_s - C0) * DS``, then skips sixteen or one whole words, without reading
them, until the next word reaches ``M_cap``.

A data row reads words ``w`` and ``w + 1`` in one cycle, one from each
parity bank, and takes the four samples at phase ``p``. The carrier phase of
the row's first sample comes from a serial 16x16 multiplier while the previous
row runs, and the four lane phases are three adds per cycle. The fold adds
each bin into one of two bin buffers (a read at bin ``k``, the write three
bins later, so always the other parity bank). The last write of a row starts
its read-out two cycles later. A row may start into the buffer still being
read out when the read-out's bin and the new row's first write fall into
different parity banks, which holds every time for rows that follow each
other directly, so with ``C = 1`` frames leave back to back.

The fold offers a start only into a buffer that is neither busy nor full,
and into the buffer still being read out only when the new row's first
write lands behind the read-out and in the other bank. Within a search these
guards never hold a data row back. Every row in the fold has the search's
size of at least 1,024 bins, because the code row and the first data row
start only into an idle fold, and a row starts at the earliest in the cycle
of the last issue of the row before. The row two starts back, which owns
the buffer, therefore issued its last bin at least ``B * C`` cycles earlier.
Its last write comes 6 cycles after that issue, the buffer is full for one
cycle and its read-out starts in that cycle, so the buffer is free before
any start that can come. A start into that read-out comes at the earliest
``B`` cycles after the last issue, where the read-out is at bin ``B - 8``.
That bin is even, so the parity test passes while the distance test (the
read-out ends before the first write) fails by one cycle. Without the
parity test every second row with ``C = 1`` would wait a cycle. We keep
both guards. Only rows of 4 bins and one period, which the unit never runs,
can find the buffer full, and a start in that cycle would clear the row's
energy before its gain is taken.

The code row takes one bin a cycle. A code of up to ``4B`` chips puts the
four samples of a bin on at most four consecutive chips, and the next bin
starts at most four chips on. The builder keeps the LFSR states of the chip
of the bin's first sample and forms the three chips after it through a chain
of four LFSR steps. The advance of zero to four chips then picks the next
bin's states from the same chain. ``G1`` takes its reloads from flags
registered a bin ahead, formed like those of the code generator but with no
period end, since the row is one period. A memory code is read from a 64-bit
window of two code RAM words. A bin never moves past the second word, so at
most one word is used up per bin, and the row waits for the next word after
each one (a few cycles every 8 to 32 bins).

The start checks judge the grid rule beside the range rule, from
``NP << N_B``, in the first of their stages, so a start takes no longer.

The last coherent period of a row also tracks the row's largest component and
its energy, the sum of ``b_I^2 + b_Q^2`` in 31 bits. The exponent ``s0`` is
taken in the cycle after the last bin's write, from that bin's magnitude and
the maximum so far, and the gain ``g`` a cycle later, once the last square is
in the energy. Both are written per buffer, before a new row can claim the
buffer, and the gain is ready just as the read-out's first point is formed.
The gain needs the bit length of the energy and two small adds, so it costs
two 10-bit squarers, a 31-bit accumulator per buffer and no cycle.

.. list-table::
   :header-rows: 1

   * - Timing
     - Cycles
   * - Row start to the write of its bin 0
     - 7
   * - Last write of a row to its first point at ``fft_in``
     - 4
   * - Search of 64 x 4 rows, ``B = 1,024``, ``C = K = 1``, ``C0`` 3,900 words behind: start to the last point at ``fft_in``
     - 283,743 (262,144 of them rows)

Transform
~~~~~~~~~

The transform is block floating point with both exponents chosen before a
frame enters, from the row in the bin buffer. We considered per-stage block
exponents, but a single-path delay feedback stage starts its butterflies
after half a frame, long before the frame's largest value at that stage is
known, so each stage would need a frame buffer (about 150 kbit per stage at
4,096 points) or a second pass of any frame that overflowed, and a second
pass does not fit the 310,000-cycle search. Instead we scale against the
worst growth that the normalization allows:

* The normalization ``s0`` bounds every input component below 2^16, so a
  forward transform that halves every stage can never leave 18 bits.
* The gain ``g`` comes from the row's energy. By Cauchy-Schwarz the sum of
  the product's magnitudes is at most the product of the two spectra's
  energies, so a row with a quarter of the worst energy can keep one more
  bit of the product. Noise rows get ``g = 2``, which keeps the product about
  12 LSB deep at 4,096 bins instead of 3, and the rounding noise of the
  whole path near 0.1% of the row's noise.
* The inverse never scales, because every inverse value is a partial sum of
  the product and that sum is bounded.

The specification's range table gives the bound stage by stage. The scheme
costs no cycle and no memory. The saturation of the butterflies, the
rotators and the product is gone, each output only being cut to its width,
with assertions that nothing is lost. The gain adds a 2-bit
field to the frame queues, the variable shift of the product (four
positions) and the power exponent ``s0 + g`` in ``chb_det``, whose power
shift now runs both ways (left up to 8, right up to 14 bits) into 41 bits.

``chb_fft`` has two single-path delay feedback pipelines of twelve radix-2
stages, sized for 4,096 points, one point a cycle. Stage ``p`` of either
pipeline has the delay of the 4,096-point transform (``2^(11-p)`` forward,
``2^p`` inverse). A frame of 1,024 or 2,048 points passes the first forward
stages and the last inverse stages as a plain delay of the same length, so
every size has the same latency and frames of any size may follow each other
with no gap. The pipelines advance every cycle whether or not a point enters,
which also pushes the last frame of a search out. The delay lines stop
(no RAM access, no shift) 16,383 cycles after the last input point, when every
entry holds an empty point, and restart with the next point. After a reset or
an abort they run that long first to empty themselves. Every point carries its
valid, start and size bits through the delay lines, and the tag, exponent
and gain wait in a queue of eight frames beside each pipeline.

Each stage is a butterfly with its delay line, followed (forward) or preceded
(inverse) by a rotator. The rotator takes the twiddle from a generated table
of the first octant (513 entries of the rounded, unsaturated values), folds it
by symmetry and saturates it to 16 bits, then forms the products, the sums
with the rounding constant, and the rounded result in separate register
steps. Each 18x16 product is formed as two halves split at the twiddle's low
byte, and the halves are joined inside the sums, so no register step holds a
whole multiplication. The product with the code spectrum works the same way
with halves of 9 bits: half products, whole products, then the sums, the
rounding constant and the shift by ``15 - g``. The quarter turn and the zero
index bypass the multipliers. Delay lines of 32 points and more use two banks of
``chb_ram_sp``: each cycle writes entry ``n`` in bank ``n[0]`` and reads entry
``n + 1`` from the other bank. After a reset or an abort, a stage ignores the
valid bits of its delay line until every entry has been rewritten.

The cache tag is the whole ``acq_code_t``, which carries ``SC``, so the
short cycle is compared like every other field of the code.

The forward output of a code row is written into its cache slot at bin
``u``, and a data frame reads the same address, so the row is in the slot
before the first data frame that follows it reaches the product. No gap is
needed between a code row and its data frames. The slot becomes valid the
cycle after its last bin is written.

.. list-table::
   :header-rows: 1

   * - Timing
     - Cycles
   * - First point of a data frame at ``fft_in`` to its first cell at ``fft_out``
     - 8,310, every size
   * - Last point of a code row at ``fft_in`` to its slot shown valid
     - 4,154
   * - ``cache_req`` to ``cache_rsp``
     - 2

Timing at 400 MHz shaped these choices in the acquisition units:

* Product with the code spectrum: three register steps as before (half
  products of 18x9 bits, whole products, sums with rounding), so no latency
  was added.
* Rotators: the 18x16 products are split in the same step, and the halves
  are joined inside the sums of the next one. No latency was added.
* Cache lookup: the region of a memory-code slot is compared against its end
  address, formed from the tag, and the recency update works on one-hot
  matches, so the code RAM write address meets two compares and no encoder.
  The lookup is registered where it enters ``chb_fft``, which adds one cycle
  to each search, so the tag compare starts from a register.
* Ring write word: ``chb_acq`` registers it at its input before the capture,
  the sequencer and the start checks compare against it. The copy lags the
  ring by one cycle, which only holds a read back by that cycle.
* Capture seek and peak rate: the wide adds (66 and 32 bits) form their upper
  half for both carries.
* Sequencer: the serial multiplier rotates its operands by a digit, so the
  16x16 product has no select in front of it, and a dwell's ``n_s - C0`` is
  registered before it enters the multiplier, which adds one cycle to each
  dwell. Each 16x16 partial product is formed as two registered 16x8 halves
  and joined a cycle later, so a multiplication takes one cycle more.

In ``chb_det`` the read and the write of a row cell are five cycles apart, so
they fall into different banks within a frame. Across frames this holds only
after an even gap, and a frame that follows its predecessor after an odd gap
is taken one cycle later. The second-peak exclusion ``X`` is the larger of
``ACQ_EXCL`` and ``floor(B / L)``. The quotient takes seven cycles of shift
and subtract after the start, one per quotient bit from 64 down, and ``X`` is
then held in a register for the search, thousands of cycles before the first
cell. The distance compares of the peak therefore start from registers. The
peak rule needs the outcome of the previous cell, so each cell is compared one
cycle ahead with the peaks as they stood two cells earlier and with the cell
before it, and the decision only selects among those results. The threshold
products are formed over the 16 multiplier bits in carry-save form and added
over 20-bit chunks. The power shift is taken from ``s0 + g`` in the first of
the seven power steps and applied in the last. The peak rate, ``phi0`` and the
handoff start share one serial multiplier, and ``phi_h`` is reduced modulo
``L`` one bit a cycle. A search with a handoff spends about 300 cycles in
these steps after its last cell. Neither depends on ``L <= B``: ``phi0`` is a
product of two 14-bit factors, and the remainder of the modulo stays below
``2L`` in 15 bits for every code length up to 16,383.

Interference unit
-----------------

In the default build each sample path holds a ``chb_itf`` between DC removal
and the gain: a blanker stage and two ``chb_itf_notch`` stages, three sample
clocks in all, present whether or not a function is enabled. The minimal
build wires DC removal straight to the gain. The settings travel with the
front-end apply, so the sample that carries the apply flag switches every
stage as it passes.

Each notch closes one recurrence per sample, the state update through a
complex multiply of the 28-bit state by the 16-bit rotation, a rounding
shift by the pole shift and a saturating add. The rotation is looked up and
multiplied from the frequency estimate over two stages off that loop, and
the sign-LMS step lands one stage after the filter, which is where the
three-sample delay in the estimate's update comes from. The rotation tables
are a generated constant table (``rtl/gen/chb_itf_table.py``). Each stream's
unit collects its snapshot at the end of every 4,096-sample window, and
``chb_fe`` sends both streams' snapshots to ``chb_itf_regs`` in one transfer.

The wide stream's unit is the same ``chb_itf`` with ``SAMPLES = 2``, and
its notches are ``chb_itf_notch`` with the same parameter. It takes a pair a
clock, and the blanker's hold count runs through both samples in order. A
wide notch holds its rotation for the pair and hands the state of the first
sample to the second within the clock, so its recurrence has two complex
multiplies in series, which fits the sample clock only. The sign-LMS step
takes the sign of the pair's summed errors, and the snapshot is taken at the
same points of the pipeline, so the wide status joins the main streams'
transfer. The blanker and the lock test share one magnitude function
(``itf_magnitude`` in ``chb_itf_pkg``).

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
   * - Front-end and interference settings, histogram and interference
       snapshots
     - ``chb_sync_data``
   * - Sample-domain reset state into the core
     - ``chb_sync_bit``
   * - Sample tick counter into the time base
     - gray code through ``chb_sync_bit``
   * - Time-mark input
     - ``chb_sync_bit``

The clock-gate wrapper ``chb_clock_gate`` gives
``o_clk = i_clk AND (i_en OR i_test_en)``, with the enable latched while
``i_clk`` is low. Synthesis maps it onto ``ICGx1_ASAP7_75t_R``. Neither build
instantiates it.

Memories
--------

Every array over 4,096 bits sits behind ``chb_ram_sp`` or ``chb_ram_1r1w``,
which map onto the ASAP7 fakeram and fakeregfile macros in synthesis and are
behavioural in simulation. The sample FIFO is the exception. With the wide
stream its eight entries of 556 bits hold 4,448 bits, and they stay in flops
because the FIFO crosses clocks.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
   * - Sample ring
     - 16 banks of 256 x 128 per main stream
     - ``chb_ram_sp``
   * - Wide sample ring
     - 16 banks of 512 x 128, each two macros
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
   * - Acquisition capture
     - 2 banks of 10,240 x 16
     - ``chb_ram_sp``
   * - Acquisition bin buffers
     - 2 x 2 banks of 2,048 x 20
     - ``chb_ram_sp``
   * - Transform delay lines
     - Two banks for each delay line of 32 to 2,048 points, 40 bits wide
     - ``chb_ram_sp``
   * - Spectrum cache
     - 32,768 x 36
     - ``chb_ram_sp``
   * - Geometry table
     - 512 x 32
     - ``chb_ram_sp``
   * - Vector set banks
     - 4 x 64 x 196
     - ``chb_ram_sp``

Timing closure
--------------

Synthesis aims every path at 0.9 of its period, so the estimate keeps a tenth
of the period (250 ps of the core clock) for placement and routing. It also
builds the buffer trees of signals that reach eight or more register or macro
data pins, because timing with ideal clocks would otherwise see those loads
on one gate. ``make synth`` synthesizes the default and the minimal build in
turn and fails on a missing report or a negative setup slack with ideal
clocks.

``make synth-chb_code`` synthesizes the code generator alone under
``syn/chb_code.sdc``. With the short cycle it meets the core clock with
493 ps of setup slack with ideal clocks (442 ps before) and 288 ps in the
layout estimate (270 ps before). Its worst path is the prime engine's start
point in both, and the worst path into the code context kept 715 ps (651 ps
before).

Registers added for timing:

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Latency
   * - ``chb_time_base``
     - The sub-sample step is taken one cycle late (``step_r``), and the carry
       of the next fraction is formed a cycle ahead for each value the
       fraction can take (``carry_r``), so the index increment and its 96
       selects start at a flop
     - None at the ports. A write of ``TIME_SUB_STEP`` reaches the phase one
       core cycle later
   * - ``chb_loop_front``
     - The previous prompt is copied out of the held early state at stage 2,
       once for the cross products (loaded with the dump) and once for the dot
       products (``cross_i3_r``, ``cross_q3_r``, ``dot_i3_r``, ``dot_q3_r``).
       The cross copy has its own load enable, so synthesis keeps the two apart
     - None. The state is held for the whole dump
   * - ``chb_loop_filt``
     - The frequency error is registered from the CORDIC output
       (``e_freq1_r``). Every filter product is formed as two registered
       16x8 halves that are joined in front of the shift a stage later. The
       C0, D0, F0 and F1 products take registered copies of their errors a
       stage late, since their terms are first used at stage 3. The aiding
       product is split into four slices, each with its own copy of the gain,
       and summed at stage 9. The output sums (``oc6_r``, ``op12_r``) add in
       three carry-select parts
     - None. Every filter stage and output keeps its cycle
   * - ``chb_loop_div``
     - Each quotient step forms the upper half of its trial subtraction for
       both borrows of the lower half
     - None
   * - ``chb_code_gen``
     - ``G1``'s reload flags of the next block are kept in the code context
       (``g1_reload``) and picked by the advance from an eight-chip
       look-ahead, so the compares of the short cycle stay out of the
       four-step LFSR chain
     - None at the ports. A prime takes one cycle more (``P_FLAGS``)
   * - ``chb_fft_rot``
     - Each of the four products reads its own copy of the point component
       and of the twiddle, kept apart in synthesis, so a flop drives the rows
       of one multiplier only. The twiddle table is read a point ahead from a
       registered entry (``ahead_entry_r``) and its output is registered
       (``table_cos_r``, ``table_sin_r``), so only the octant fold and the
       saturation lie in front of the four copies
     - None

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
   * - Interference unit at 15.27 ns
     - One stream's ``chb_itf`` synthesized alone (``make synth-chb_itf``) at
       the slow corner: 17,068 cells, 2,316 um^2, and an estimated 9.2 ns to
       spare on the notch 0 step from its output to its frequency estimate.
   * - Wide stream at 15.27 ns
     - Synthesized alone at the slow corner with ``UNIT_PARAMS=SAMPLES=2``
       (``make synth-chb_itf`` and ``synth-chb_fe_path``): the unit 27,711
       cells, 3,847 um^2, 3.9 ns to spare on the two filter steps of notch 1
       from its rotation to its state; the path without the unit 2,922 cells,
       411 um^2, 8.0 ns to spare on the two DC steps from the applied shift to
       the accumulator.
   * - Acquisition units at 2.5 ns
     - Each unit synthesized alone at the slow corner, aiming at 0.9 of the
       period: ``chb_fft`` 159,112 cells, 255 ps to spare; ``chb_acq``
       18,690 cells, 252 ps; ``chb_det`` 20,134 cells, 325 ps. Aimed at the
       whole period, synthesis recovers area until each path just meets the
       clock, and the same units showed 11, 55 and 76 ps.
   * - Timing at 2.5 ns
     - The one-cycle recurrences are a 64-bit carrier add, a 46-bit code add
       with a parallel modulo subtract, the window shift and the four-step
       LFSR.
