========================================
Tayberry-NEXT Engine Design Description
========================================

1 Design
========

One instance is a single point pipeline. The context unit (``tnx_ctx``)
holds the head point of each of the eight contexts. The scheduler
(``tnx_sched``) selects one, claims its tone on the sideband and hands it to
the synthesizer (``tnx_dds``), which plays it on the DAC. The demodulator
(``tnx_demod``) captures the dwell LAT samples later and passes ten 56-bit
accumulators to the vector unit (``tnx_vec``), which forms numerator and
denominator pairs in block floating point. The dB unit (``tnx_db``) turns
them into magnitude, phase and margin, and the record writer (``tnx_dma``)
writes one 64-byte record into the context's ring.

The context unit is built from the modules of ``rtl/tnx_ctx.f`` listed in
the following table, one module per file.

==================== ==========================================================
Module               Function
==================== ==========================================================
``tnx_ctx``          unit top
``tnx_ctx_axil``     AXI4-Lite slave channels
``tnx_ctx_regs``     register file, write execution and refusals, global
                     settings, table loads, staging, rings and abort issue
``tnx_ctx_regmap``   address decode, read mux and interrupt status, inside
                     ``tnx_ctx_regs``
``tnx_ctx_check``    descriptor checks at submit, inside ``tnx_ctx_regs``
``tnx_ctx_engine``   descriptor queues, sweep start and divider jobs
``tnx_ctx_div``      shared radix-2 divider, inside ``tnx_ctx_engine``
``tnx_ctx_sweep``    running sweeps, point generation and head points
``tnx_ctx_list``     frequency list prefetch and per-context entry buffers
``tnx_ctx_counters`` per-context status counters and worst margin
==================== ==========================================================

The register identifiers that ``tnx_ctx_regs`` and ``tnx_ctx_regmap`` share
are in ``rtl/tnx_ctx_regs.vh``, which is included inside both modules.

Every unit runs on ``clk`` and resets synchronously on ``rst_n``. The shared
widths, field positions and codes are in ``rtl/tnx_defs.vh``. The instance
top ``tnx_top`` connects the units by name, and its wires fix the unit ports
listed below.

2 Point Bundle
==============

A point travels from ``tnx_ctx`` to ``tnx_dma`` as one bundle of
``TNX_PT_W`` bits with the fields ``TNX_PT_*``. The context unit fills all
fields except the slot, the guard and the deferred flag, which the scheduler
fills when it issues the point. Downstream units pass the bundle on unchanged.

The following table lists the bundle fields.

============ ===== ==========================================================
Field        Bits  Meaning
============ ===== ==========================================================
CTX          3     context index
SLOT         3     pipeline credit slot, allocated in issue order
FCW          48    tuning word of the point
PHASE        16    start phase, turn / 65536
DWELL        21    dwell D in samples
SETTLE       21    settle S in samples
INC          25    window increment floor(2^32 / D)
GUARD        32    guard of the tone, sideband units
KIND         2     RL or NEXT
STD          3     calibration standard
MASK         4     receive pairs
LIM_EN       1     limit line enabled
LINE         4     limit line
INDEX        16    point index within the sweep
DEFERRED     1     the point was deferred at least once
LAST         1     last point of its sweep
IRQ          1     the sweep asks for a completion interrupt
BANK         1     calibration bank bound to the sweep
BANK_VALID   1     the bound bank held a valid table when bound
============ ===== ==========================================================

3 Unit Contracts
================

3.1 Head Points and Selection
-----------------------------

``tnx_ctx`` presents ``o_head_valid[c]``, ``o_head_point[c]`` and
``o_head_weight[c]`` for each context. A one-cycle ``i_take[c]`` consumes the
head point. ``o_head_valid[c]`` is low in the cycle after a take and rises
again when the next point is ready, so the scheduler never sees a stale head.

The BANK and BANK_VALID fields are set when the sweep leaves the queue
(section 3.7) and never change while it runs, so the scheduler may copy the
bundle when its claim rises, any number of cycles before the take. A running
sweep marks its bank and line in use up to the take of its last point, and
``i_bank_busy`` and ``i_line_busy`` must cover a taken point from the cycle
after its take. The mark of a starting sweep reaches the load check three
cycles after the sweep leaves the queue. The register port accepts at most
one write in five cycles, so a swap in or after the start cycle is always
followed by a load that sees the mark.

An abort is a one-cycle ``o_abort_valid`` with ``o_abort_ctx``, never high
in two consecutive cycles. It reaches
``tnx_sched`` and ``tnx_dds`` in the same cycle. ``o_head_valid`` of the
aborted context is low from the next cycle. The scheduler never issues (and
never takes) a point of the aborted context in the abort cycle, and drops any
claim it holds for that context.

``i_defer_inc[c]`` and ``i_ovf_inc[c]`` are one-cycle count pulses for the
deferral and ring overflow counters, one cycle after their event. The
scheduler samples the backlog at each issue, so a context's deficit is reset
only when it is out of the backlog at an issue, and the one-cycle head gap
after a take never clears it. A context that leaves the backlog loses the mark
that a claim set when it passed the context over, while its urgency and
deferral count stay with the head point. ``o_head_weight[c]`` is 0 while
context c has no sweep running. The deficit clamp is twice the sum of
``i_head_weight`` as it stands in the cycle after the issue, which leaves out
a sweep whose last point was just taken. When that take starts the next
sweep of the context, the weight of the new sweep counts instead.

The scan compares the head tone of one context per cycle with the sideband,
so a head that enters the backlog is marked fresh 6 to 13 cycles later,
depending on where the scan stands (derived by reading the RTL). The
scheduler therefore counts the cycles that each context has spent in the
backlog (``backlog_age_reg``) and lets it join the choices in its 14th
cycle, the latest in which the scan can have reached it. A cycle with
``i_guard_write`` restarts the count, because the guard of the head is then
formed and scanned again. A fixed count keeps the selection order
independent of the scan position, so the scheduler bench can predict it.
The bound assertion ``a_joined_scanned`` and the proof ``formal-sched-issue``
check that a joined head is always ready and fresh. A choice is made in the
cycle before the claim rises, from the contexts that had joined two cycles
earlier, and does not wait for a head that is still counting in. Only a
promotion to an urgent claim waits until every backlogged head has joined in
each of the three cycles before the claim rises, because an urgent claim
holds the DAC idle while a newcomer may be free. A backlogged context that
has not yet joined is still credited its weight at an issue.

The skip mark that a claim sets on a context it passes over is kept while
the context stays in the backlog, and the deferral is counted at the issue
whether the context has joined in that cycle or not. A guard write between
the claim and its issue restarts the backlog count of every head, and the
deferral of a passed-over context must not be lost to it, since repeated
writes would otherwise keep that context from ever turning urgent. The
scheduler bench case ``test-sched-guard-pass`` covers this.

With a choice in cycle c at SB_LAT = 2, the claim rises in cycle c + 1 and
the first sample of the point is on ``m_dac_data`` in cycle c + 17 when the
claim wins at once and the previous point has ended. The synthesizer is
ready from the last dwell cycle, R / 4 + 9 cycles before the previous
point's last sample on ``m_dac_data`` (cycle L). A head that has joined by
cycle L - 15 is therefore chosen in time for a start in cycle L + 4 at
R = 16. These relations were traced at R = 16 and R = 32, and at SB_LAT = 3,
in which the start comes one cycle later, on a copy of the top-level
testbench with a probe on the scheduler that is not part of the repository
and has no make target.

``i_busy`` is high while any pipeline credit is held. ``i_bank_busy[b]`` and
``i_line_busy[l]`` are high while a held credit belongs to a point bound to a
valid bank ``b`` (BANK_VALID set) or limited by line ``l`` (LIM_EN set).
Together with its own count of descriptors and bound sweeps, the context unit
uses them to refuse table loads and global-setting writes. Because ``i_busy``
rises only in the cycle after a take, a global-setting write is also refused
in a cycle in which ``i_take`` is set. For RAMP writes it keeps the settle of
every queued slot in registers, as the largest ramp log2 that the settle
covers, and compares the settle of every running sweep, so the check reads no
queue RAM. Both give one bit per ramp length, set while some descriptor would
be too short for it, and the register block registers their union once. A
descriptor enters the queue summary in the cycle after its submit and moves to
the running summary in the cycle in which it leaves the queue, so no RAMP
write can miss it.

GUARD_MIN and GUARD_BINS reach the scheduler on ``o_guard_min`` and
``o_guard_bins`` from the cycle after the write is accepted. The register
block raises ``o_guard_write`` in that cycle alone, for each accepted write
to either register, including one that leaves the value unchanged. The
scheduler forms the word and guard of each head through three register
stages, and a head is ready after four consecutive cycles in which it is
valid and ``i_guard_write`` is low. A claim that rises in the first cycle of
the new settings or later therefore takes the guard under them (Interface
Specification, section 6.1). The scheduler does not compare the settings
with their registered copies, so a settings change outside reset must come
with ``i_guard_write``. The bound assertion ``a_settings_write`` checks this
in each build that contains the scheduler.

The ``CONTEXTS`` parameter of ``tnx_ctx`` (default eight) sets the number of
contexts built, for layout at a reduced size, while the ports keep their
eight-context widths. The outputs of a context at or above ``CONTEXTS`` are
held at zero, and its registers decode as absent (SLVERR, read as zero).

3.2 Issue and Start
-------------------

The scheduler issues a point over the valid/ready pair ``m_point_*`` to
``tnx_dds``. The handshake cycle is the issue: in that cycle the scheduler
also pulses ``o_take[c]`` and ``o_ring_take_valid`` with the context, and
allocates the next slot. ``s_point_ready`` of ``tnx_dds`` rises when its
pending register is empty and the playing point, if any, has reached its last
dwell cycle, from which no abort can cut it. Once high it stays high until the
handshake. Raising it in the last dwell cycle rather than at the start of the
ramp down lets the next point start four cycles after the last sample of a
16-sample ramp down at SB_LAT = 2.

A point takes the ramp length from ``i_ramp_log2`` at its handshake, while it
is in flight, and keeps it for its whole ramp up and ramp down. The timer
carries it beside the point, and every lane stage reads it with the samples it
belongs to, so a RAMP write accepted after the point's record response cannot
reach a ramp down that is still playing.

``o_point_start`` pulses in the cycle in which ``m_tone_active_*`` first
shows the started point. The scheduler lowers its claim from the next cycle.
A pending point starts at lane 0, no earlier than the cycle after the previous
point's last ramp-down sample and no earlier than ``TNX_MIN_START_GAP``
cycles after the previous start. The gap bounds the rate of results after a
burst of cut points, so the four-entry result FIFO behind the demodulator
never overflows.

An abort that finds the pending point of its context removes it and pulses
``o_withdraw_valid`` with its slot and context in the next cycle. An abort in
the cycle in which the pending point would have started stops the start and
withdraws the point. ``s_point_ready`` is low in reset and in the first cycle
after it. The withdrawn slot is always
the youngest one. The scheduler then returns the pipeline credit and pulses
``o_ring_return_valid`` so that ``tnx_dma`` returns the ring credit.

3.3 Capture
-----------

``o_cap_start_valid`` pulses in the cycle T0 in which ``m_dac_data`` lane 0
carries sample 0 of the point, with the bundle on ``o_cap_start_point``. T0 is
nine cycles after ``o_point_start``, and thirteen cycles after the issue
handshake when the synthesizer is idle. The demodulator captures ADC samples
at absolute sample times 4 T0 + LAT + n for n from S to S + D - 1, where
absolute sample time is 4 x cycle + lane at the ports. An abort in cycle a
cuts the playing point of its context when generation cycle a + 1 still holds
a dwell sample. The ramp down then starts at lane 0 of generation cycle a + 1
and lasts exactly R samples. A point cut during its ramp up holds its level
until the ramp-down curve falls below it, so the level never jumps.
``o_cap_cut_valid`` pulses with the slot at max(a + 1, T0 + 1). The
demodulator skips or abandons that capture and emits a zero result with
``m_res_aborted`` in its place in the order. A cut may arrive at any time
until the point's result leaves the demodulator. A cut point that is still
queued reports at its scheduled capture start, and one being captured reports
at the cut.

The demodulator starts its LO 16 cycles after the delayed point start with the
phase advanced to match, which relies on a settle of at least 64 samples. An
overrange bit counts for every cycle that holds a captured lane. The result
appears 7 cycles after the last captured sample is at ``s_adc_data``.

3.4 Back End
------------

The result path ``m_res_*`` is valid/ready into ``tnx_vec``. The demodulator
cannot stall, so its output FIFO has four entries and an assertion checks
that it never overflows. ``tnx_vec`` and ``tnx_db`` each accept one point
every 32 cycles or faster. ``tnx_dma`` holds eight records, one per pipeline
credit, so a point never waits for buffer space. ``s_db_ready`` is low for
at least four cycles after each accepted record while the record is written
into the buffer, whose single port gives W reads priority.

``tnx_vec`` passes per channel a numerator and a denominator in block
floating point (``TNX_BFP_*``), the channel flags it knows (overrange,
deferred, aborted, clamped, uncorrected), the channels whose values are
corrected and therefore get a limit margin (``m_vec_limit_ch``), and the
point flags. ``tnx_db`` completes the channel entries (``TNX_CH_*``), sets the
no-limit and zero flags, completes the point flags and reports the smallest
margin of each limited point on ``o_margin_*``.

The block floating point conversion in ``tnx_vec`` gives each channel's I/Q
pair a shared left shift equal to the smaller count of redundant sign bits,
takes bits [55:32] of the shifted values as mantissas (truncation toward minus
infinity) and sets the exponent to 32 minus the shift. An all-zero pair has
mantissas 0 and exponent 0. ``tnx_db`` renormalizes its inputs, so an
unnormalized mantissa keeps full accuracy.

``tnx_vec`` holds up to three points, each from acceptance until ``tnx_db``
takes it. A point's grid position takes ten pipeline stages, its
interpolation one shared interpolator and its correction a twelve-stage
complex multiply-add. The interpolator normalizes both terms of a pair by
their redundant sign bits before it aligns them, and a zero term never sets
the common exponent, so a stored term needs no normalized mantissa. The
smaller term is then shifted with twelve guard bits. A point read of entries
k and k + 1 takes the seven
calibration RAMs for two cycles, during which ``s_rd_ready`` is low. A load
ends on its beat count rather than on ``s_rd_last``, its done or error pulse
follows the last beat by one cycle, and a load start while a load runs is
ignored. The grid inputs of a bank must stay stable while points bound to it
are in flight, which ``tnx_ctx`` guarantees by refusing loads into a bank in
use. The number of point slots is the parameter ``SLOTS`` of ``tnx_vec``
(3 by default). A reduced layout with ``SLOTS=1`` holds one point at a time.

3.5 Records and Credits
-----------------------

``tnx_dma`` assigns the sequence number when it assembles a record, writes it
as one four-beat burst, pulses ``o_credit_return`` in the cycle after the last
W beat is accepted, and pulses ``o_rec_done_valid`` when its B response
arrives, with the context, the last and interrupt flags of the point, and
``err`` for an error response. The ring head advances on OKAY, in order. After
an error response the context's ring is halted. The head stays at the failed
record, ``o_ring_credit`` of the context is low, and records of that context
that arrive later are discarded without a write, each with an
``o_credit_return`` pulse. A write of the ring base or size (``i_ring_reset``)
restarts the ring.

``o_ring_credit[c]`` is high while the ring has a free slot beyond the records
in flight, where a ring of size N holds at most N - 1 records between tail and
head. ``o_ctx_inflight[c]`` is high while any point of the context holds a
ring credit. A take shows in the credit from the next cycle, and the credit
falls in the same cycle as ``o_ring_halted`` rises. ``o_rec_done`` follows the
B handshake by one cycle and the head moves one cycle later. A discarded
record gives no ``o_rec_done`` pulse, so the context unit ends a halted
context's sweep from ``o_ring_halted``.

The credit is registered and is computed with the tail of the cycle before, so
a tail write that removes the room would leave it high for one cycle. The
tails that leave no slot beyond the points in flight form a span from head + 1
to head + 1 + in flight, modulo the size. Because at most 15 points are in
flight and a ring has at least 16 slots, the span lies within one block of 16
tails and the next. The block numbers of both and a 16-bit hit vector for each
are registered with the credit. The credit is held low while the current
``i_ring_tail`` falls in the span, which takes a 12-bit compare and a 16-way
select after the tail register. With an unchanged tail this agrees with the
registered credit, so only a tail write that removes the room changes the
output. A tail write that adds room shows from the next cycle.

3.6 Memory Reads
----------------

List responses of one context return in request order, and every accepted
list request is answered exactly once, also after an abort, so the context
unit can drop the beats of a discarded sweep by count. ``tnx_dma`` serves
three read clients: the frequency list prefetch of
``tnx_ctx`` (one 16-byte beat per request, answered on ``m_list_rsp_*``
without backpressure), the calibration load of ``tnx_vec`` and the limit load
of ``tnx_db``. A load client requests a start address and a beat count, and
``tnx_dma`` splits it into INCR bursts of at most 16 beats that never cross a
4 KB boundary, then returns every beat in order over a valid/ready pair. List
requests go first. A load is 16-byte aligned with at least one beat, and each
client has one load in progress at a time. Read data passes a two-entry FIFO,
so RREADY never depends on a client's ready combinationally. At most four list
reads and four bursts per load client are outstanding.

A read burst is open from its handshake on the read address channel to the
handshake of its RLAST beat, and a list read ends with its only beat. Each
beat is classed when it is accepted on the read data channel. A beat whose ID
has a burst open is routed to its client, and every other beat is accepted
and dropped. The last beat of a load is counted from the load's beat count,
so a dropped beat never ends a load or reports a load error. A beat that
arrives while a burst of its ID is open cannot be told from that burst's
data and is taken as such.

3.7 Sweep Start and Preparation
-------------------------------

``tnx_ctx_engine`` prepares the queue head of every context while the sweep
ahead of it runs. A preparation job reads the head descriptor from the queue
RAM and forms the linear step abs(f_stop - f_start) / (P - 1) in 48 steps of
the shared divider ``tnx_ctx_div``. Beside it, a small divider of the engine
forms the window increment floor(2^32 / D) in 25 steps from a remainder of
128, which is enough because the submit check keeps D at 256 or more. A list
sweep or a one-point sweep needs only the increment. ``tnx_ctx_sweep`` holds
the results of each context until its next sweep starts, in about 114
flip-flops a context. The shared divider also forms the grid reciprocal m of
each accepted calibration load (Interface Specification, section 5.3), and a
pending reciprocal goes ahead of every preparation.

A sweep ends in the cycle t in which its last point is taken, or in which the
generator writes back a list error in place of a point. A list error ends the
sweep in the cycle in which the failing entry would have become the head, and
the error is reported one cycle later. In cycle t the next descriptor of the
context leaves the queue (the pop) and binds the calibration bank active in
t. At the clock edge that ends t, STATUS[3:1] drops, STATUS[0] stays set, and
the limit line, settle summary and weight move from the queue slot to the
running sweep. The new weight is on ``o_head_weight`` from t + 1, so it
counts in the deficit clamp of the take in t (section 3.1), and the queue and
running settle summaries of the RAMP check change at the same edge. A swap
accepted in t is in force only after that edge, so the sweep keeps the old
bank. Record responses take no part in the start.

A prepared head is swapped in at the pop. The fields that travel with each
point (kind, standard, mask, phase, start word, dwell and settle) come from a
descriptor read of the queue RAM, which takes turns over the contexts and
comes at most 10 cycles after the pop. The first point may be granted to the
generator in the cycle of that read. It is ready 7 cycles after t, or up to
10 when several contexts end together. A head whose preparation has not
finished at t still pops and binds in t, and its sweep runs without points
until the job ends. The result is swapped in the cycle after the job ends,
and this is called a late swap. When the job ends in cycle d, the first
point is ready in cycle d + 8.

An idle context starts its head in the LOAD cycle of the preparation job for
it, two cycles after the job is picked and at the earliest one cycle after
the submit's write response. Its sweep then waits for the job like a late
swap. The first point of a linear sweep of more than one point asks for the
generator 54 cycles after that start and is ready 60 cycles after it, and
that of a one-point sweep is ready about 34 cycles after it. The list reads
of a list sweep begin two cycles after the start, so its first point also
waits for its first entry.

The point generator of ``tnx_ctx_sweep`` is granted to one context a cycle
and forms the point in five pipeline stages. Requests are served in the
three classes of the following table, the highest class with a request
first. Within that class a rotating pointer takes the first requesting
context after the one served last, and every grant moves the pointer.

===== ====================================================== ================
Class Request                                                Bound
===== ====================================================== ================
1     first point of a linear sweep after a late swap        60 (idle), 1,058
2     first point of any other started linear sweep          7 to 10
3     every other point, and the first point of a list sweep none
===== ====================================================== ================

The bounds are those of Interface Specification, section 6.3, in cycles
from the start. The idle bound leaves no cycle to spare, so the first point
after a late swap must be granted in the cycle it asks. Such a point waits
only for the descriptor read of its start, so it leaves class 1 at most 10
cycles after its swap, and preparations end at least 29 cycles apart. At
most one context is therefore in class 1 at any time (``late_first_reg``),
and it is never delayed. A point of class 3 is held back by one cycle for
each first point granted ahead of it, and each sweep start has one first
point. The class mask and select sit ahead of the rotating grant, whose
result is registered in the first pipeline stage.

A context wants a job while it has a queued descriptor and no prepared head,
or while its running sweep waits for its preparation. Jobs are served in the
order in which the contexts began to want them, and among contexts that
began in the same cycle the lower index goes first. A context whose sweep is
running may go ahead of the waiting idle contexts once. When the oldest
waiting context is idle and has not been passed yet, the oldest running
context is served first, and that pass marks every waiting idle context,
which no running context passes again. A running context is never passed.
The job of a started sweep takes the stop word, point count and list flag
held from the descriptor read at its start, and the start word and dwell
from the sweep's own registers, because its queue slot may already hold a
new submit. No submit is therefore held back, and no register write waits
on a preparation. The queue RAM port serves the job read first, then the
descriptor read of a started sweep, then a submit.

The submit check samples the queue count two cycles before it decides. A
submit whose sample falls in the pop cycle of a full queue is therefore
refused with code 1 (queue full).

At a list-error end or an abort, ``tnx_ctx_list`` flushes the entry buffer of
the context and counts the list beats still on their way as drops, which it
discards on arrival. The count is exact because list reads use one ARID and
return in order. A list request of the context is issued only while its live
and dropped beats number fewer than two, so the prefetch of the next sweep
never takes a beat of the sweep before it.

The job lengths, from the cycle in which the engine picks a job to the cycle
in which it can pick the next, are listed in the following table. A job cut
short by an abort of its context is shorter.

============================== ====== ==========================================
Job                            Cycles Steps
============================== ====== ==========================================
preparation of a linear sweep  55     pick, queue read, load, span in two
of more than one point                halves, linear step (48 steps) beside the
                                      window increment (25 steps), result
preparation of a list sweep or 29     the same without the linear step
a one-point sweep
calibration reciprocal         68     pick, normalize, 32 steps of two cycles
============================== ====== ==========================================

The bounds of the following table follow from these lengths and the job
order. They were derived by reading the RTL and are not proved. The bound
assertions of ``tnx_ctx_checker`` check (a) and (b) (Tayberry-NEXT
Signal-Path Verification Plan, section 14).

=== ============================================ ====== ==========================
Id  Bound                                        Cycles Sum
=== ============================================ ====== ==========================
(a) submit response of an idle context to its    1,120  -1 + 67 + 8 x 55 + 9 x 68
    start                                               + 2
(b) J, from the first cycle in which a head      1,051  67 + 7 x 55 + 8 x 68 + 55
    behind a prepared sweep wants a job to its
    results
(c) start of a sweep not prepared at its start   1,058  J + 7
    to its first point
=== ============================================ ====== ==========================

For (a), the context wants a job from the cycle after its queue write, one
cycle before the write response. Ahead of its own job come the rest of the
job under way (at most 67 cycles), one preparation of each of the seven
other contexts and the one pass of a running context, and a reciprocal ahead
of each of these eight jobs and of its own. The start follows its own pick by
two cycles. The bound lies within the 1,147 cycles of Interface
Specification, section 8.3. The longest start of an idle context seen is 841
cycles after the response in ``make test-ctl_start_bound`` and 840 in
``make test-ctx-cal``.

For (b), only the seven other contexts can be served ahead of a running
context, each once, and its results are in place 55 cycles after its own
pick. A head that has been next for J cycles behind a prepared sweep is
therefore prepared when the last point of that sweep is taken.

For (c), the context of a started sweep that waits for its preparation has
wanted that job since before the start, so the job ends within J - 1 cycles
of the start and the first point follows eight cycles after the end of the
job. The first point comes earlier by the time the sweep was already next
before its start. A head behind an unprepared sweep rejoins the order as the
youngest once the sweep ahead of it is prepared, so its own preparation can
take up to about 2 J.

4 Memories and Tables
=====================

RAMs sit behind ``tnx_ram_sp`` (single port, one-cycle read). For synthesis
``TNX_SYNTH_MACROS`` maps every array above 4,096 bits to an ASAP7 SRAM macro
through ``tnx_ram_macro``. Constant tables are generated by the scripts in
``rtl/gen`` and committed with them.

The shared generator ``tnx_sincos`` turns the top 24 bits of a phase into
round((2^17 - 1) cos) and the sine likewise, within one LSB, exactly
``TNX_SC_LAT`` cycles later. It reads a 512-entry quarter-wave table and
applies a first-order Taylor correction. The synthesizer has one per lane and
the demodulator one per lane for its LO.

The DAC amplitude is A = 131071 x 262082 / 2^22 (8190.00001). The dither is
(u1 - u2) / 1024 LSB, where u1 and u2 are 10-bit fields of a 127-bit LFSR
(x^127 + x + 1) that advances 80 bits per cycle and is loaded from a fixed
seed at every point start.

Each demodulator lane reads the rising half of the Kaiser window (beta 16)
from its own ``tnx_window_rom``, 256 segments of 50 bits. An entry holds the
window at the start of its segment on the scale 2 (2^22 - 1) with one added
for rounding (23 bits), the difference to the next entry (17 bits) and a
curve term, twice the rounded amount by which the chord midpoint exceeds the
window (10 bits, signed). The lane folds the 32-bit window phase, takes the
segment from the top 8 bits and the fraction t from the next 16, and forms

  base + round(slope x t / 2^16) - round(curve x arch / 2^9)

where arch = floor(u (1023 - u) / 2^10), about 2^8 x 4t(1 - t), is taken
from the top 10 bits u of t. Dropping the last bit gives the 22-bit window
value with 1.0 = 2^22 - 1. The stages are the table read beside the arch
product, the slope and curve products, and two adds, so the window reaches
the LO product in the same cycle as the LO. That product (18 x 23 bits) is
rounded to the 18-bit coefficient of the channel multipliers.

``test-demod-window`` evaluates this datapath at every segment and fraction
and measures the leakage of the window samples, at eight bins and beyond, for
every dwell from 256 to 8,192 and for 66 dwells up to 1,048,576. The results
are listed in the following table.

=============================================== ==========================
Quantity                                        Value
=============================================== ==========================
worst leakage, every dwell 256 to 8,192         -133.03 dB (D = 261)
worst leakage, 66 dwells 8,193 to 1,048,576     -134.54 dB (D = 12,288)
bound for every dwell above 8,192               -133.17 dB
exact Kaiser window (beta 16)                   -135.06 dB
largest window error over the table             1.63 LSB (0.48 LSB rms)
=============================================== ==========================

The bound adds to the exact window the largest transform of the error of
the unrounded quadratic (-154.7 dB) and six standard deviations of the
rounding (-152.2 dB at D = 8,193). Leakage is highest at the shortest dwells,
where the rounding of the window value counts most. Over every dwell from 256
to 2,048, a window value one bit narrower leaks -131.42 dB, two bits narrower
-129.10 dB, a table of 128 segments -128.92 dB and the linear interpolation
of 1,024 segments used with the beta 14 window -125.27 dB, from the same
target. A 21-bit value, no guard bit or an arch from 8 fraction bits would
each still meet the limit, with 1.4, 2.0 and 2.6 dB to spare, and the lane
keeps all three, for 3.0 dB.

The leakage limit covers the window and not the LO. The 18-bit LO and its
18-bit product with the window leave rounding spurs that the same target
gives at up to -114.00 dB (D = 1,000) and -116.53 dB (D = 65,536), both for
an LO at fs/10 and a tone 0.4 fs away. It computes them with an LO rounded
to 18 bits and without the first-order correction error of ``tnx_sincos``.
A neighbour at such an offset from such an LO frequency leaks at that level
whatever the window.

5 Area
======

``make synth`` keeps the unit hierarchy and reports cells and area per unit
and per instance one level below it. The instance comes to 499,579 cells,
of which 55,197 are flip-flops. The following table gives the units of the
run on the committed RTL, with the largest parts from an earlier run.

========== ======== ========== ================================================
Unit       Cells    Area um2   Largest parts
========== ======== ========== ================================================
tnx_demod  180,507  22,605     five channels of eight 12 x 18 multipliers and
                               two 56-bit accumulators (14,500 each), four LO
                               lanes (16,200 each), result FIFO (16,000), start
                               queue (12,400)
tnx_vec    70,033   33,161     seven calibration macros (23,500 um2), complex
                               multiply-accumulate (20,400), grid position
tnx_ctx    72,501   11,576     registers and staging (22,800), sweep state,
                               list buffers, descriptor queue macro
tnx_dds    53,931   6,502      four lanes (12,100 each): sine generator, ramp
                               table, amplitude multiply and dither
tnx_db     46,210   9,718      CORDIC (19,100), output FIFOs, limit macro
tnx_dma    41,063   5,767      record writer (32,200) with its buffer of
                               32 x 128 bits in flip-flops, credits
tnx_sched  35,118   4,926      per-context deficits and head information,
                               tone comparators
========== ======== ========== ================================================

The tables in logic take about 48,000 cells, a tenth of the instance: eight
sine generators with two reads each of the 512 x 19 quarter-wave table
(26,500), four ramp tables of 1,024 x 18 (9,400) and four window tables, then
of 1,024 x 27 (11,900). Every lane evaluates its own sample in every cycle,
four samples a cycle, so one copy per lane is needed for throughput, and no
table or datapath was found that is copied without that need. The ramp indices
of neighbouring lanes are 8 to 64 table entries apart and their window
segments up to two at D = 256, so two lanes cannot share a read. The ramp
table is symmetric about its middle, which would allow a half table at the
cost of an inverter and an adder per lane (about 4,700 cells in all). This was
not done, because the saving is 1 % of the instance.

The unit figures above include the window table of section 4, which
replaced the linear interpolation of 1,024 x 27 entries by a quadratic one of
256 x 50, and the table figures of the previous paragraph predate it. At the
demodulator's layout size
(one lane and one channel), ``make pnr-synth-demod`` gives 34,390 cells and
4,425 um2 with the new table against 33,210 cells and 4,229 um2 before. Each
lane thus grows by about 1,200 cells and 200 um2 (about 7 % of its cells and
10 % of its area), or about 4,700 cells for the four lanes of the instance.

The per-module figures of the hierarchical run are somewhat above those of a
flat synthesis, because logic behind an unused output of a kept module (the
cosine path of the synthesizer's sine generators) is not removed across the
boundary. The record buffer is exactly 4,096 bits, at the limit below which
arrays stay in flip-flops.

6 Synthesis and Layout
======================

6.1 Flow Setup
--------------

Synthesis and layout use the stock OpenROAD flow on ASAP7, driven by one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). ``make synth`` synthesizes the full instance
``tnx_top`` with the units kept as hierarchy, for an area breakdown by module,
after the distance-to-fault engine (section 7.10). The full instance is far
above 40,000 cells, so ``make pnr`` lays it out unit by unit. The flow
variable ``UNIT`` selects a unit (``UNIT=dma``), which is synthesized flat
from its own file list with ``tnx_fifo``, ``tnx_ram_sp`` and
``tnx_ram_macro``, and with only the SRAM macros that unit contains. The
demodulator's list is extended with the sine generator that it shares with the
synthesizer.

A unit that stays above 40,000 cells at its layout size is laid out around
blocks of its own. Each block is one of its submodules, laid out first as a
unit of its own (``UNIT=vec_cmac``) with signals on M2 to M5 and power pins on
M5, so that the parent's straps on M6 can cross it, at 30 % utilization. The
parent synthesizes its blocks as black boxes, with their parameters removed
from the instances (``syn/pnr_block.tcl``) because a block's timing model has
none, and places them as hard blocks from the abstract views that the blocks'
layouts write (a LEF and a timing model per corner). Every block has registers
at its ports, or only short logic behind them, and the same ports as its
instance. ``UNIT_BLOCKS_<unit>`` in ``syn/config.mk`` names the blocks of each
parent, which are listed in the following table.

============ ================================================ ============================
Parent       Blocks                                           Power grid of the parent
============ ================================================ ============================
``vec``      ``tnx_vec_cmac``                                 ``syn/pnr_pdn_vec.tcl``
``dtf_prep`` ``tnx_dtf_kernel``, ``tnx_dtf_window_log``       ``syn/pnr_pdn_blocks.tcl``
``dtf_fft``  ``tnx_dtf_twiddle_mul``, ``tnx_dtf_product_mul`` ``syn/pnr_pdn_blocks.tcl``
============ ================================================ ============================

The platform's block strategy connects every macro on M5 and M6 only, which
leaves the M4 power pins of the SRAM macros unconnected, so each parent has a
grid script of its own. ``syn/pnr_pdn_vec.tcl`` names the vector unit's
block. ``syn/pnr_pdn_blocks.tcl`` takes the blocks of the distance-to-fault
parents from the black boxes of their synthesis, connects them on M5 and M6,
and connects every other macro, an SRAM, on M4 and M5. A parent keeps a core
margin of 4 um for its power ring on M5 and M6, and ``make pnr-<parent>``
refuses to start unless the layouts of its blocks passed from the current
sources.

The constraints apply to the instance and to every unit alike. They are
listed in the following table.

================= ========== ==============================================
Constraint        Value      Applies to
================= ========== ==============================================
Clock period      2,222 ps   ``clk`` (450 MHz)
Input delay, max  666.6 ps   every input except ``clk``, ``rst_n`` included
Input delay, min  111.1 ps   every input except ``clk``, ``rst_n`` included
Output delay, max 666.6 ps   every output
Output delay, min 111.1 ps   every output
Delay reference   clock pin  of the first register of the design
Corners           WC, BC     setup and hold, each at both corners
================= ========== ==============================================

The port delays are taken from the clock at one register rather than from
the ideal clock, because in the instance every unit port meets a register of
a neighbouring unit on the same clock tree. With an ideal reference, the
inputs that are registered directly fail hold by close to the clock insertion
delay once the tree is built (-198 ps worst hold slack in the first run of
``make pnr-sched``).

The layouts carry no timing exception. Only the timing of ``make synth`` and
``make synth-dtf`` declares ``rst_n`` a false path, because before placement
the reset tree is unbuffered.

``make pnr-<unit>`` runs one unit to the finished layout. The flow's own
makefile makes some results as side effects of other steps and fails under
parallel make, so every unit's flow is started with ``-j1`` and without
``-k``, whatever options the layout targets run with, and stops at its first
failure. ``make pnr`` lays out the units of both blocks and ``make pnr-dtf``
those of the distance-to-fault engine alone. Each runs its units two at a
time, each on half the cores, with every block ahead of its parent, and then
the units with the largest detailed routes (``db``, ``vec``, ``dtf_prep``
and ``dtf_fft``) one at a time on all cores, because each of these held 14
to 19 GB, and two of them do not fit in 24 GB (sections 6.3 and 7.12). A unit whose flow fails lets the
others run. Both targets end with ``syn/pnr_report.py``. The script
reads the flow's reports of every unit and prints cells, area, the worst setup
and hold slack at each corner, the router's DRC count and the number of
unrouted nets. A unit passes with every net routed, no DRC violation and no
negative slack. A missing report or section fails the unit, and any failing
unit makes the script exit non-zero.

Every layout run of a unit starts from an empty work folder. It writes the
commit and a checksum of every file the layout reads (``source.txt``, which
for a parent includes the ``source.txt`` of each of its blocks) and the flow's
exit status (``flow.status``) beside the reports. The script fails a unit
whose flow failed or did not finish, or one of whose sources has changed since
the run, and prints the commit of every unit. ``make pnr`` fails when any unit
flow or the script fails.

6.2 Unit Sizes
--------------

A unit above about 40,000 cells is laid out at a reduced size, set by
parameters of its top module whose defaults build the instance. The
following table gives the cells of every unit after flat synthesis at full
size and at its layout size, both from ``make pnr-synth-<unit>``. A full-size
figure is obtained with an empty parameter list, for example
``make pnr-synth-ctx UNIT_PARAMETERS_ctx=``.

===== ========= ============================================ ====== ======================
Unit  Full size Layout size                                  Cells  SRAM macros
===== ========= ============================================ ====== ======================
ctx   62,101    ``CONTEXTS=2``                               26,340 one fakeram7_64x256
sched 30,746    full                                         30,746 none
dds   50,322    ``LANES=2``                                  26,193 none
demod 163,844   ``CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2`` 34,390 none
vec   67,139    ``SLOTS=1``, ``tnx_vec_cmac`` as a block     34,641 seven fakeram7_2048x39
db    38,002    full                                         38,002 one fakeram7_2048x39
dma   32,868    full                                         32,868 none
===== ========= ============================================ ====== ======================

The full-size figures of ``tnx_ctx``, ``tnx_demod``, ``tnx_db`` and
``tnx_dma`` were taken before the size parameters were added, and that of
``tnx_demod`` also before the window table of section 4. The layout-size
figure of ``tnx_dds`` predates the synthesizer's per-point ramp length. That
of ``tnx_ctx`` includes the heads prepared ahead (section 3.7) but predates
the job order by wait age and the held descriptor fields, which add about
600 flip-flops, and the present counter clear and grant classes. The layout
of section 6.3 gives its size on the committed RTL. The vector unit's figure, from the synthesis step of ``make
pnr-synth-vec``, leaves out its multiply-add block (section 6.1), which is
laid out on its own and placed as a hard block. The cells after placement of
every unit laid out are given in section 6.3.

What each reduced size leaves out is given below.

- ``tnx_ctx`` builds contexts 0 and 1 (``CONTEXTS``, default eight). The
  state of contexts 2 to 7 repeats theirs. The layout does not show the full
  width of the context read mux, of the round robins and of the job wait
  order, which select among two contexts here and eight in the instance. The descriptor queue macro
  keeps the slots of all eight contexts.
- ``tnx_dds`` builds lanes 0 and 1 (``LANES``, default four). Lanes 2 and 3
  and their phase offsets are left out, and the control outputs drive two
  lanes instead of four.
- ``tnx_demod`` keeps the incident channel, lane 0 and two start queue
  entries (``CHANNELS``, ``BUILT_LANES`` and ``QUEUE_ENTRIES``, a power of
  two). A lane that is not built gives zero coefficients, so synthesis also
  removes its products and the channel's lane-sum adders, and the reduced
  unit does not measure correctly. The layout shows every channel and lane
  path except those adders, and the shared LO coefficients drive one
  channel instead of five.
- ``tnx_vec`` keeps one of its three point slots (``SLOTS``), and its
  complex multiply-accumulate is laid out as a block of its own. With the
  block inside, one slot is still above 40,000 cells, because the
  multiply-accumulate, the grid position and the interpolation are built
  once and cannot be reduced without changing the arithmetic. The slot
  operand selection chooses among 16 entries instead of 48, so its timing
  looks better than at full size.

The size parameters and their ranges are listed in the following table.
A value outside its range instantiates a module that does not exist, named
``tnx_<unit>_<parameter>_out_of_range`` (``tnx_demod_queue_entries_out_of_range``,
for example), so elaboration stops in every tool and the missing module names
the parameter. The queue depth of ``tnx_demod`` is a power of two, because
its pointers wrap by overflow.

===== ================= ======= =========
Unit  Parameter         Default Range
===== ================= ======= =========
ctx   ``CONTEXTS``      8       1 to 8
dds   ``LANES``         4       1 to 4
demod ``CHANNELS``      5       1 to 5
demod ``BUILT_LANES``   4       1 to 4
demod ``QUEUE_ENTRIES`` 8       2, 4 or 8
vec   ``SLOTS``         3       1 to 8
===== ================= ======= =========

A reduced unit is built for layout only and is never simulated. ``make
lint`` and ``make elab`` check the four units at their layout sizes, read
with the file lists from ``syn/config.mk``, besides the instance. The checks
are listed in the following table.

============= =============================================================
Target        Checks at the layout sizes
============= =============================================================
``make lint`` Verilator ``-Wall`` with the waivers of
              ``rtl/lint/tnx_reduced.vlt`` and slang ``-Wextra`` on each
              unit. Verilator and slang must both stop on ``CONTEXTS=9``,
              ``LANES=0``, ``CHANNELS=6``, ``BUILT_LANES=0``,
              ``QUEUE_ENTRIES=3`` and ``SLOTS=9``, and each log must name
              the parameter's check
``make elab`` the structural checks of the instance (``syn/elab_checks.ys``:
              no latch, loop, undriven or multiply driven net) on each unit,
              and a Yosys stop with the check named for each of the six
              values above
============= =============================================================

The reduced waivers cover context numbers that keep their full width while
the per-context arrays shrink, and bus bits of contexts and lanes that are
not built. The shipped build has one waiver, in ``rtl/lint/tnx_waivers.vlt``.
It covers the upper bits of the context unit's ring mask, which is built at
the 32-bit register width while only the bits of the head width are compared
with a tail write. The range checks add no logic. A Yosys run of ``hierarchy``,
``proc``, ``flatten``, ``opt`` and ``stat`` on each unit at its default size,
made outside the make targets, gave the same cell counts on the RTL before
and after the checks were added (ctx 5,365, dds 638, demod 922 and vec 1,278
cells at that level).

6.3 Layout Results
------------------

Every unit has passed ``make pnr-<unit>`` on the engine's committed RTL,
configuration and SDC. The results are given in the following table, with
the figures printed by ``syn/pnr_report.py``, slack in ps, the run time in
minutes and the commit that each run was made from. No unit of the table was
laid out again after commits 846f6df and 55c6a6e, which lay out the
distance-to-fault engine's preparation stage and transform around blocks and
run every unit's flow serially. That change leaves the sources of these
units and the digest of their flow configuration that ``syn/pnr_report.py``
checks as they were.

============ ============================================ ====== ======== ======== ======= ======== ======= === ======== ======= =======
Unit         Layout size                                  Cells  Area     WC setup WC hold BC setup BC hold DRC Unrouted Minutes Commit
============ ============================================ ====== ======== ======== ======= ======== ======= === ======== ======= =======
sched        full                                         33,770 4,806.1  +263.7   +48.5   +611.4   +20.0   0   0        32.9    62a683d
dds          ``LANES=2``                                  26,447 3,213.8  +668.5   +65.1   +1,215.9 +30.7   0   0        27.6    ab3c92e
dma          full                                         37,417 5,600.1  +401.7   +87.1   +671.0   +42.5   0   0        37.2    ab3c92e
db           full                                         40,911 9,081.6  +466.8   +44.9   +693.2   +18.9   0   0        38.9    47eb949
demod        ``CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2`` 34,877 4,501.5  +586.9   +49.9   +1,107.2 +23.2   0   0        31.3    47eb949
ctx          ``CONTEXTS=2``                               29,803 5,619.6  +511.9   +78.9   +670.2   +20.7   0   0        37.7    23f1409
vec_cmac     block of ``tnx_vec``                         21,403 2,850.4  +47.2    +53.7   +822.0   +20.4   0   0        26.9    adb5cdb
vec          ``SLOTS=1``, around its block                44,557 38,821.6 +202.6   +57.0   +656.8   +30.2   0   0        124.0   304d4ac
============ ============================================ ====== ======== ======== ======= ======== ======= === ======== ======= =======

The flow repairs setup to a margin of 20 ps and hold to 10 ps before
routing, and hold to 40 ps in the context and vector units
(``syn/config.mk``), because the first context layout at 10 ps missed hold
at BC by 1.4 ps after detailed routing on register-to-SRAM paths. Each run
of the table ran in one piece, the vector unit's with six threads and the
others with four. The vector unit's area includes its seven SRAM macros and
the block, and its power grid is that of section 6.1. A run of the
record writer at 30 % utilization left 8,262 violations after its first
routing iteration, more than the 6,358 of a run at 40 %, and was stopped,
so the unit stays at 40 %.

The first run of ``tnx_sched`` took its port delays from the ideal clock.
Its hold repair after clock tree synthesis stopped at the buffer limit with
-27 ps worst slack left, from -198 ps at the start. The failing endpoints
were the first tone stages of ``tnx_sched_claim``, loaded straight from the
sideband ports. With the delays taken from a register's clock, the second
run had no hold violation after clock tree synthesis, and after global
routing one setup path failed at WC by 3.77 ps: ``i_head_point`` into a
product register of ``tnx_sched_info``, a multiply fed straight from the
port with 30 % of the period as input delay. The increment and the guard
settings are now registered ahead of that multiply, so a head is ready
after four valid cycles instead of three, and the layout of the table above
meets setup.

The first ``tnx_db`` run stopped at floorplan, because the 2048 x 39 limit
macro is 166.6 um tall and the core at 40 % utilization was 148 um wide, so
that unit now uses 30 %.

A detailed route held 8.8 to 16.3 GB with four threads (10.7 GB for the
context unit) and 18.9 GB with six, so no more than two run beside each
other on 24 GB, and then with four threads each. ``make pnr`` therefore
lays out the dB and vector units alone, and with them the preparation stage
and transform of the distance-to-fault engine, which held 19.3 and 18.4 GiB
(sections 6.1 and 7.12).

6.4 Instance Synthesis
----------------------

``make synth`` runs the flow's Yosys synthesis with the slang front end on
the full instance. Every RAM array above 4,096 bits is mapped to an ASAP7
SRAM macro, and the unit hierarchy is kept. OpenSTA then times the netlist
before placement at 450 MHz on the slow-corner libraries, with data pins
only, and the run ends with a breakdown of cells and area by unit and
submodule. Any negative setup slack fails the target. ``make synth`` first
runs ``make synth-dtf`` (section 7.10), so a failure of the
distance-to-fault engine stops it before the instance is synthesized.

The run on the committed RTL of the instance was made before ``make synth``
took in the distance-to-fault engine and failed on negative slack, and the
instance's sources and configuration are unchanged since. It gave 499,579
cells, of which 55,197 are flip-flops, with eight ``fakeram7_2048x39`` and one
``fakeram7_64x256``. The area is 94,288 um2, of which 28,320 um2 are macros.
No path fails. The worst setup slack before placement is +601.0 ps, from the
demodulator's result FIFO into the vector unit's grid position. The hierarchy
keeps logic behind an unused output of a kept module, such as the
synthesizer's cosine path, so the unit figures are somewhat above those of a
flat synthesis (section 5).

The cells and area of each unit are given in section 5. The worst setup
slack of each unit before placement is listed in the following table.

=========== ================================
Unit        Worst setup slack (ps)
=========== ================================
tnx_demod   673.6
tnx_vec     601.0
tnx_ctx     694.5
tnx_dds     986.7
tnx_db      1,057.7
tnx_dma     881.4
tnx_sched   978.5
ports       1,224.4
=========== ================================

The five largest submodules are listed in the following table. The
per-lane and per-channel copies in the demodulator and the synthesizer are
needed for throughput, because every lane evaluates its own sample in every
cycle (section 5).

=================================== ====== ======== ===========================
Submodule                           Cells  Area um2 Content
=================================== ====== ======== ===========================
``u_dma.u_writer``                  32,183 4,555    record assembly and the
                                                    32 x 128 record buffer,
                                                    which at 4,096 bits stays
                                                    in flip-flops
``u_ctx.u_regs``                    22,869 3,007    registers, staging areas
                                                    and checks of the eight
                                                    contexts
``u_vec.u_cmac``                    20,646 2,784    complex multiply-accumulate
                                                    of the correction
``u_db.u_cordic``                   20,886 2,699    pipelined CORDIC, 18 steps
``u_demod.gen_lane[0]`` to ``[3]``  17,913 2,140    LO phase, sine generator,
                                    each   each     window table and LO-window
                                                    products of one lane
=================================== ====== ======== ===========================

7 Distance-to-Fault Engine
==========================

The distance-to-fault engine ``tnx_dtf`` is a block of its own (Tayberry-NEXT
Engine Interface Specification, section 14). It evaluates the inverse
chirp-Z transform of a job by Bluestein's method. The input samples
y_k = w_k G_k exp(j 2 pi (a k + b k^2 / 2)) are convolved with the chirp
h_n = exp(-j 2 pi b n^2 / 2) through transforms of length L, and the output
chirp g0 + g1 m + b m^2 / 2 is added to the angle of each bin after the
CORDIC. The shared widths, codes and register offsets are in
``rtl/tnx_dtf_defs.vh``. Every unit runs on ``clk`` and resets synchronously
on ``rst_n``. The top ``tnx_dtf`` connects the units listed in the following
table by name.

================== ==========================================================
Unit               Function
================== ==========================================================
``tnx_dtf_regs``   register port, submit checks, two-slot job queue
                   (``tnx_dtf_regs_queue``), window step divide, results and
                   interrupt
``tnx_dtf_fetch``  AXI4 reads, strided gather with ring wrap, read errors
``tnx_dtf_prep``   entry store and input level, log window
                   (``tnx_dtf_window_log``), entries to samples, window
                   sum (``tnx_dtf_window``), substitution and clip counts,
                   chirp kernel pairs (``tnx_dtf_kernel``)
``tnx_dtf_fft``    pass sequencer and job end (``tnx_dtf_seq``), butterfly
                   (``tnx_dtf_bfly``) with its multipliers
                   (``tnx_dtf_twiddle_mul``, ``tnx_dtf_product_mul``, each
                   around a ``tnx_dtf_cmul``), twiddles (``tnx_dtf_twiddle``),
                   buffers (``tnx_dtf_buffer``)
``tnx_dtf_post``   output chirp, magnitude and angle, log, normalization,
                   input level and loss, threshold, peak and entry packing
``tnx_dtf_wr``     AXI4 writes, 256-byte bursts, responses, write errors
================== ==========================================================

The units are connected as shown below.

::

   AXI4-Lite          +---------------+  job fields, start, abort, end, results
   ------------------>| tnx_dtf_regs  |--------------------------------------+
                      +---------------+                                      |
                                                                             v
   AXI4 AR/R  +---------------+ entries +---------------+ kernel, samples +---------------+
   <--------->| tnx_dtf_fetch |-------->| tnx_dtf_prep  |---------------->| tnx_dtf_fft   |
              +---------------+         | entry store,  |                 | 3 buffers,    |
                                        | 1 macro       |                 | 12 macros     |
                                        +---------------+                 +---------------+
                                                | window sum,                     |
                                                | level shift                     |
                                                v                                 |
   AXI4 AW/W/B +---------------+ entries +---------------+     bins (BFP)         |
   <---------->| tnx_dtf_wr    |<--------| tnx_dtf_post  |<-----------------------+
               +---------------+         +---------------+

7.1 Unit Contracts
------------------

Every stream between the units is a valid/ready pair. The streams are listed
in the following table.

========== ============ ==== ==================================================
Stream     From, to     Bits Content, in order
========== ============ ==== ==================================================
entry      fetch, prep  64   input entries, k = 0 to N - 1
sample     prep, fft    72   y_k as {im, re}, 1.0 at 2^34, k = 0 to N - 1
kernel     prep, fft    96   h at position i (low word) and i + L/2 (high
                             word), i = 0 to L/2 - 1
bin        fft, post    56   V_m in block floating point, m = 0 to M - 1
profile    post, wr     64   output entries in bin order
========== ============ ==== ==================================================

Position p of the kernel holds h_n with n = p for p below M, n = L - p for p
above L - N, and zero between. The two ranges never meet, because L is at
least N + M - 1. The FFT unit takes kernel pairs only in the first stage of
the kernel pass, one per cycle, and a missing pair stalls that stage. It
takes samples from the cycle after the job start until N have arrived. Both
readies are low while no job runs and after a stop.

A job begins with the one-cycle pulse ``o_job_start`` of ``tnx_dtf_regs``.
In that cycle every unit discards the state and the valid bits left by an
earlier job, which may have been aborted or failed. The job fields come from
a register copy that changes only at a start, so they stay stable through the
end of the job and until the next start. They are not reset. The fields
mirror the staging registers (Interface Specification, section 14.5.2), and
the two derived ones are listed in the following table.

===================== ==== ====================================================
Field                 Bits Value
===================== ==== ====================================================
``o_job_log2_len``    4    log2 L from 6 to 12, where L is 2 to the bit length
                           of N + M - 2, and at least 64
``o_job_window_step`` 32   floor(2^32 / (N + 1))
===================== ==== ====================================================

The engine's divider ``tnx_ctx_div`` forms the window step in 33 steps
between the acceptance of the submit write and its OKAY response, 36 cycles
later. The job enters the queue with its step and length 34 cycles after the
acceptance, which is its start when no job runs. The sequencer sees the start
on ``o_job_start`` in the cycle after it is queued or in the cycle after the
end of the job before.

A register write takes effect in the cycle in which the later of its AW and
W transfers is accepted. The half accepted first waits in a holding
register and the other is taken from the port, so the submit checks, the
abort and an IRQ_STATUS clear all see the queue and interrupt state of the
accept cycle. In the end cycle of a job the queue registers still hold the
job as running, so a submit to a full queue in that cycle is refused with
code 1, an abort in that cycle discards the waiting job while the ending job
keeps its own end code, and a clear in that cycle leaves the new IRQ_STATUS
bit set. The ready outputs depend only on the holding registers. The checks
of the staged fields are formed from registers ahead of the write, so the
logic between the port and the register enables is the address decode and
the select of the holding register.

An abort accepted in the cycle before the end of a job reaches the
sequencer as ``o_job_abort`` in the end cycle, where it can no longer stop
the job. The register block then records a job that would end done as
aborted, with the aborted interrupt bit, so an abort accepted before the end
cycle never leaves a done result.

STATUS[6:4] follows the pass of the sequencer, which reads 0 in the cycle of
``o_job_start`` and again in the end cycle of a job, while the queue holds the
job as running in both. STATUS gives pass 1 in the cycle of ``o_job_start``
and pass 5 in the end cycle instead, so it shows a pass exactly while
STATUS[0] is set.

7.2 Passes and Buffers
----------------------

The sequencer ``tnx_dtf_seq`` owns the three buffers A, B and C and runs the
passes listed in the following table. A pass starts after the previous one
has written its last word, and the load pass runs beside the kernel pass.

======= ====================== ====================== =========================
Pass    Reads                  Writes                 Work
======= ====================== ====================== =========================
kernel  kernel stream, then A  A and B alternately,   forward transform of h
        and B                  ending in A
load    sample stream          C at address k         y_k for k below N
input   C, then B and C        B and C alternately    forward transform, words
                                                      at N and above read as 0
inverse Y's buffer and A, then the other of B and C,  product Y x H, then the
        B and C                then alternately,      inverse transform
                               ending in C
output  C                      bin queue              bins 0 to M - 1
======= ====================== ====================== =========================

Stage s of the kernel pass writes A when log2 L - s is even and B otherwise,
so H always ends in A. Stage s of the input pass writes B for odd s and C for
even s, so Y ends in B for odd log2 L and in C for even log2 L. Stage s of
the inverse pass writes the buffer that does not hold Y for odd s and Y's
buffer for even s, so the profile ends in C for either parity. C is never
cleared, because the first input stage reads every address from N up as
zero.

The forward transforms are decimation in frequency, natural order in and
bit-reversed order out. The inverse transform is decimation in time,
bit-reversed in and natural out, so the product is formed in bit-reversed
order and no reordering pass is needed. Forward stage s has the span
2^(log2 L - s) and inverse stage s the span 2^(s - 1). A stage takes three
setup cycles (roles, normalization and block shift), L/2 cycles of issue at
one butterfly per cycle, and a drain until its last write and its largest
output are known. In every cycle each buffer has at most one role: a
butterfly read, an output read, a butterfly write or a sample write. The
bound checker of the FFT unit asserts this, and that no stage reads the
buffer it writes.

7.3 Buffer Banks and Macros
---------------------------

A buffer holds L complex words in two banks of 2,048 words. Word x (12-bit
address) is placed in the bank given by the parity of x (the XOR of its
bits), at bank address x[10:0]. The two words of a butterfly differ in one
address bit, so they always lie in different banks, and a butterfly reads
both banks of its source and writes both banks of its destination in the
same cycle. The sample load and the output pass use one bank per cycle.

Each bank holds its real and imaginary parts in two ``tnx_ram_sp`` of
2,048 x 36 bits, in which a write takes the port. A component holds a 24-bit
kernel value in its top bits and twelve bits below it. Kernel words are
written with those twelve bits zero, and sample words, which have the same
format, are written whole. The bins carry the top 24 bits, with the bits
below floored away. With ``TNX_SYNTH_MACROS`` the wrapper maps each
RAM to one ``fakeram7_2048x39``, of which 36 bits are used. Three buffers of
two banks and two components give twelve macros. The
prep unit's entry store (section 7.5) is a ``tnx_ram_sp`` of 2,048 x 37
bits and maps to a thirteenth ``fakeram7_2048x39``. Every FIFO of the block
stays below 4,096 bits and is built from flip-flops.

7.4 Butterfly and Block Floating Point
--------------------------------------

``tnx_dtf_bfly`` has ten pipeline stages after the buffer read. A forward
butterfly forms a + b and (a - b) x conj(W), and an inverse one forms a + b W
and a - b W. For the butterfly at offset j within its group, in a stage of
span 2^k, W is exp(j 2 pi j / 2^(k+1)). Because L is at most 4,096, every
twiddle lies at a whole multiple a / 4,096 of a turn.

``tnx_dtf_twiddle`` reads W from ``tnx_dtf_twiddle_rom``, a generated
quarter-wave table of cos(2 pi a / 4,096) for a from 0 to 1,023 in units of
2^-20. It reads the table at a and at 1,024 - a, takes zero for the second
read at a = 0, and sets both signs from the quadrant. The cosine and sine are
22 bits signed with 1.0 exactly at 2^20, so no gain correction follows the
multiplier. One delay stage brings the twiddle out four cycles after the
index, one cycle ahead of the latency of the sine generator, because the
butterfly's multiplier registers it a stage before it multiplies. The largest
component error over all 4,096 phases is 4.76e-7 (2^-21), checked by ``make
test-dtf-prep-tables``.

The butterfly holds two complex multipliers, and each is wrapped in a
module of its own that is laid out as a block (section 7.12).
``tnx_dtf_twiddle_mul`` multiplies the difference word of a forward
butterfly, or b of an inverse one, by the twiddle, or by H of the second
word in the product stage. ``tnx_dtf_product_mul`` multiplies the top 24
bits of Y by H of the first word. Each registers its operands at its ports
in stage 3, the twiddle multiplier after its select between the twiddle and
H, so the butterfly hands them its stage 2 values, the twiddle arrives two
cycles after the read words, and the 22-bit rounding of H ahead of those
registers stays in the butterfly. Stages 4 to 6 are those of the
``tnx_dtf_cmul`` inside each wrapper.

The complex multiplier ``tnx_dtf_cmul`` splits each operand into unsigned
low parts of 14 bits and a signed top part of at most 15 bits, so every
partial product is at most 15 x 22 bits whatever the operand width. It forms
the partial products in its first stage, the four real products in its
second and the complex sums in its third. Each real product is floored once,
because only the lowest partial product is floored before the add, and the
butterfly's products keep two fraction bits below the component LSB. The
butterfly multiplier splits its 37-bit operand into a 9-bit top part and two
low parts, so its second stage adds three terms. The adders of the
butterfly are listed in the following table.

===== ========================================= ===== =====
Stage Adder                                     Terms Bits
===== ========================================= ===== =====
2     sum and difference of the inputs          2     37
3     coefficient rounding                      2     24
5     real products, butterfly multiplier       3     45
5     real products, second multiplier          2     41
6     complex sums, both multipliers            2     41
7     coefficient scale plus one                2     5
8     butterfly sums                            2     42
9     rounding offset                           2     43
===== ========================================= ===== =====

The first stage of the inverse pass is the product stage. Its twiddles are
1, the second multiplier forms Y x H for the first word and the butterfly
multiplier takes H for the second through its twiddle port, giving
Y0 H0 + Y1 H1 and Y0 H0 - Y1 H1. The second multiplier takes only the top
24 bits of Y, as 11 x 22 and 15 x 22-bit partial products. Each H word is
shifted left by a scale of its own, 0 to 14, from the leading zeros of its
two components, then rounded half up to 22 bits and clipped to
+/-2,097,151. A word whose components fit in 22 bits takes the scale 14,
and its coefficient holds every bit of it. A larger word is rounded at its
own scale, so its coefficient keeps 21 bits below the sign. The kernel transform of a chirp that repeats every few entries holds
a few large bins and the rest 60 to 70 dB below them, and the scale keeps
the precision of those small bins (Tayberry-NEXT Design Review Results,
section 5, DTF-6). In units of the coefficient the product stage divides
Y x H by 2^21, one bit more than the 2^20 of a twiddle, so stage 7 shifts
both products back by the scale of their word plus one.

Every stage shifts its outputs right by s bits, s from 0 to 2, rounds them
half up and clips them to 36 bits. It takes s from the largest ones'
complement magnitude of the top 24 bits of its inputs, compared with
(2^23 - 512) x 2^s / g.
The growth g is 2 sqrt 2 for a forward stage and 1 + sqrt 2 for an inverse
one (Tayberry-NEXT Design Review Results, section 5, DTF-4), so no stage can
overflow whatever the data. The 512 steps cover the twiddle magnitude error
and the rounding. The limits are listed in the following table, and a
larger magnitude takes s = 2.

======== ============== ==============
Stage    s = 0 below    s = 1 below
======== ============== ==============
forward  2,965,639      5,931,279
inverse  3,474,463      6,948,926
======== ============== ==============

A clipped output raises ``o_saturated``, which the bound checker asserts
never happens. Two stages take s = 2 without a measurement. The first
kernel stage reads the stream, whose largest value is not known ahead, and
the product stage reads Y and H after each has been shifted left by the
headroom of the last stage of its pass. The first input stage shifts the
samples left by the headroom of the largest sample component, measured
during the load on the top 24 bits of each component, as every stage
measures its outputs.

The headroom of a magnitude is the left shift that brings its leading one
to bit 22, the top one of the 23 magnitude bits. A zero magnitude takes a
headroom of 22, like a magnitude of 1, because the twelve bits below the top
24 can still hold up to one step of them. The first input stage shifts the
load's magnitude by its headroom and fills the vacated bits with ones, so
the measure stays an upper bound once the bits below the top 24 rise into
it. Samples with a kept entry always have a
component of 2^22 or more in the top 24 bits (section 7.5), so their
headroom is 0.

The sequencer carries the exponent. The kernel pass starts at -22, because
kernel and sample words carry 1.0 at 2^22 in the top 24 bits of a
component, and the input pass at -22 less the sample headroom. Every stage
adds its shift. The product stage sums the kernel and input exponents less
their headrooms and adds 23, because in units of the top 24 bits of a
component it divides Y x H by 2^23. Exponents and headrooms
count the top 24 bits throughout. The bin exponent is the final exponent
less log2 L, which applies the 1/L of the inverse transform.

The bin stream carries the engine's block floating point word
(``TNX_BFP_*``) with the real mantissa in [23:0], the imaginary one in
[47:24] and the signed exponent in [55:48]. Unlike the sample stream it
counts 1.0 as 1, so

V_m = (re + j im) x 2^exp = sum over k of (y_k / 2^34) exp(-j 2 pi b
(m - k)^2 / 2).

The exponent lies within about -100 to +50 and fits in eight bits. A bin
that is exactly zero has zero mantissas and an arbitrary exponent, so the
post unit detects the zero result from the mantissas alone.

7.5 Prep Arithmetic
-------------------

``tnx_dtf_prep`` accepts one entry per cycle and writes it to its entry
store, a single-port RAM of 2,048 words, at address k. An entry with a
masked flag is counted and stored with a substitution bit, and gives a zero
sample. Otherwise a magnitude code above 6,144 is counted and stored as
6,144. Each word holds the substitution bit, the phase code and the
magnitude code (37 bits).

The window is applied in the log domain by ``tnx_dtf_window_log``. Its
position is s = 1 - t = 2 j / (N + 1) with j = min(k + 1, N - k), held as
j x floor(2^32 / (N + 1)) in units of 2^-31. An accumulator adds, keeps or
subtracts the step as j rises to the middle of the job and falls again, so
the position is counted from the nearer edge and the rounding of the step
stays below 2^-21 of s at both ends (derived by reading the RTL). Counted
from k = 0 alone, the rounding would grow with k and spoil the window's
relative precision at the far edge. The leading one of s selects one of
eleven octaves, from [1/2, 1) down to [2^-11, 2^-10), and the next five bits
one of 32 segments. The table holds -log2 w at the start of the segment in
units of 2^-20 (25 bits), the drop to its end (18 bits) and a signed
curvature term (13 bits). The value w_log is the quadratic through the ends
and the middle of the segment, interpolated with 16 fraction bits as
base - drop x f - curvature x f (1 - f), and is 0 for the rectangular
window. The unit has five stages and no enable. The position reaches s = 1
only at the middle entry of a job with N + 1 a power of two (N = 3, 7 and so
on up to 2,047), where j = (N + 1) / 2 gives exactly 2^31. That value is
held at 2^31 - 1, the last step of the top octave, to avoid wrapping the
31-bit position to zero. Every window is flat at its centre, so the hold
changes w by far less than the table error, and ``make
test-dtf-prep-tables`` applies the same hold at every N and k.

The input level is the largest windowed code of the job. Each entry that is
not substituted has the windowed code c_k - a_k, its own code less its own
window attenuation a_k, and the level is the largest of these. While the
entries are written, the log window runs at the write positions and its
value becomes the attenuation in 1/1024 dB,
floor(floor(w_log / 2^4) x 6,165 / 2^16). The factor 6,165 lies 0.094 below
20,480 / log2(10) = 6,165.094, so the attenuation is at most 2.80 codes
under its exact value and 0.009 code over it. The largest attenuation is
115,275 codes, at the edges of the Hann window with N = 2,048. These figures
come from ``make test-dtf-prep-tables`` and hold for the committed table.
The windowed code of the last entry is compared seven cycles after its
accept, and the level is final in the next cycle. At the end of that cycle
the level shift, 6,144 less the level, is registered and the window position
starts again for the reads. The first read is issued in the next cycle, nine
cycles after the last accept (derived by reading the RTL). The shift is 0 to
645,707 with any entry kept, which fits its 21 bits, and in the post unit
the loss terms less the shift stay within the 28 bits of its subtractor
(derived by reading the RTL). Where every entry is substituted the level
stays at -1,048,576, the shift is 1,054,720, and every sample and bin is
zero. Every write of a job comes before its first read, so the port never
sees both in one cycle, and the bound checker asserts this.

From the next cycle the store is read back in order at one word per cycle,
and every magnitude code is raised by the level shift. The raised code c of
a kept entry lies between -524,288 and 121,419 (derived by reading the RTL).
Its exponent c log2(10) / 20480 less w_log goes to the conversion, so the
largest windowed sample of the job converts at most 2.80 codes below full
scale (+6 dB), and the error floor of the transform follows P. The shift is
held until the next start, and the post unit subtracts it from the output
code (section 7.6).

A substituted entry takes no part in the level, so its raised code can lie
above that range, and the 21-bit sum then wraps (a code of 524,287 with a
shift of 645,707 gives 1,169,994). The wrap is harmless, because the
substitution bit follows the entry to the last stage and sets its sample to
zero, and the bound checker's assertion on the exponent skips substituted
entries (derived by reading the RTL).

The store delays the first sample until all N entries have arrived and the
level is known. In the throughput case of section 7.8 that delay stays
hidden under the kernel pass. The window position, the input chirp and the
window sum follow the reads.

The input chirp a k + b k^2 / 2 is held exactly as 2 A k + B k^2 in 1/2^33
turn by a second-order accumulator, added to the entry phase and rounded to
the 24-bit phase of ``tnx_sincos``. The exponent of the raised code,
c log2(10) / 20480, has 24 fraction bits and is formed as
c x 11,146,541 / 2^36 from two products, by 2,721 and by 1,325 / 2^12.
The next stage subtracts w_log, aligned to the same 24 fraction bits. The
fraction of the difference selects one of 256 segments of a table of 2^f
with a 21-bit base and a 13-bit slope, and 16 more fraction bits
interpolate. The result is the 18-bit mantissa with 1.0 at 2^17, held at
all ones where the top segment rounds up to 2^18. The integer part I is 0
or below, because no windowed sample of a kept entry lies above the
largest, and the bound checker asserts this. It sets a right shift
of -I in a 6-bit field, which is held at 63 for I of -64 or less. I
reaches -104 at a raised code of -524,288 with the largest attenuation
(derived by reading the RTL).

The window for the sum keeps its linear form. Its position is
(k + 1) x floor(2^32 / (N + 1)) in units of 2^-32, folded to
t = abs(2 x - 1). Hann and both Kaiser windows have tables of 512 segments
over t, with a 20-bit base that includes two guard bits and a 13-bit signed
slope, interpolated with 16 fraction bits to an 18-bit value with 1.0 at
2^17. The rectangular window is the constant 2^17. The window sum (29 bits)
adds every window value, substituted entries included.

The products of the mantissa with the 18-bit cosine and sine have 1.0 at
2^34, the scale of the sample, and stay below 2^35 in magnitude. A zero is
appended below each product, which is then shifted right by -I, and the
appended bit is rounded half up, so the total shift is -I. The sample has 36
bits per component with 1.0 at 2^34, the format of a buffer component, so
its top 24 bits carry 1.0 at 2^22. It is saturated to +/-(2^35 - 1), which a
product below 2^35 cannot reach, and the bound checker asserts that no
sample of a kept entry is saturated. At a raised code of 6,144 with the
rectangular window, phase 0 and the cosine at 2^17 - 1, the mantissa is
261,523 and the sample 34,278,081,133 (1.995 x 2^34), which ``make
test-dtf-prep-window`` produces. From a shift of 36 (I of -36 or less) the
shifted product is 0 or -1 and rounds to a zero sample, so the hold at 63
changes no sample. The word holds at least 17 significant bits for every
sample down to 114 dB below the largest windowed sample of its job, so above
that level the mantissa and the sine set the precision of the conversion
(Tayberry-NEXT Design Review Results, section 5, DTF-2).

Every sample component is rounded to the 36-bit word with an error of up to
half an LSB, 2^-12 of a step of the top 24 bits. Where many entries give
equal samples at the same phase, their errors add, and N of them reach
N x 0.707 LSB, which at N = 2,048 is 147.5 dB below a full-scale sample.
P is never below the largest windowed sample, which converts at most 2.80
codes below full scale, so this rounding alone stays about 62 dB within
the error limit of 85 dB below P (Tayberry-NEXT Engine Interface
Specification, section 14.4.3) for every job. ``make
test-dtf-input_rounding`` runs such a job (Tayberry-NEXT Design Review
Results, section 6, IL-5).

``tnx_dtf_kernel`` follows b n^2 / 2 as B n^2 in 1/2^33 turn with four
second-order accumulators, one for each direction of each word (the low
word with n = i and n = L - i, the high word with n = L/2 + i and
n = L/2 - i). It negates and rounds the phase to 24 bits and reads two
``tnx_sincos``, whose peak of 2^17 - 1 puts 1.0 at 2^22 - 32. It offers
one pair per cycle.

The window, log window and 2^f tables are generated by
``rtl/gen/gen_dtf_tables.py`` and committed with it.
``make test-dtf-prep-tables`` compares them with a fresh run and measures
their errors over every N from 2 to 2,048, every k and every magnitude
code, against a limit of 2^-17 (7.63e-6) for each, absolute for the linear
windows and relative for the log windows and the mantissa. Its results are
listed in the following table.

============================== ==========================
Quantity                       Worst error
============================== ==========================
Hann window                    6.14e-6 (2^-17.31)
Kaiser window, beta 6          6.06e-6 (2^-17.33)
Kaiser window, beta 13         7.61e-6 (2^-17.00)
rectangular window             0
Hann log window                3.83e-6 (2^-17.99)
Kaiser beta 6 log window       3.11e-6 (2^-18.29)
Kaiser beta 13 log window      5.25e-6 (2^-17.54)
dB to linear, relative         4.97e-6 (4.31e-5 dB)
============================== ==========================

7.6 Post Arithmetic
-------------------

``tnx_dtf_post`` turns one bin per cycle into an output entry. It reuses the
engine's ``tnx_db_cordic`` (29-bit magnitude, 24-bit angle) and ``tnx_db_log``
(log2 with 18 fraction bits). Once per job, ahead of the first bin, the window
sum W passes through both as a denominator, and a sum of 2^23 or more is
passed as round(W / 64) x 2^6. No bin is accepted before the log of W is
known.

The magnitude code is log2 abs(V_m) less (log2 W - 17), times
20 log10(2) x 1024. That factor is held as 1,578,264 / 2^8 and applied as
two products, by 770 x 2^11 and by 1,304. The code keeps six fraction bits
and rounds half up. LOSS_START + m x LOSS_STEP comes from an accumulator,
the prep unit's level shift (section 7.5) is subtracted from it, and the
result is added to the code. The sum saturates to +/-524,287. A bin with
zero mantissas gives the zero result (-524,288, phase 0, zero flag) and
never the threshold flag.

The output chirp g0 + g1 m + b m^2 / 2 is held exactly in 1/2^33 turn by a
second-order accumulator that starts at g0 plus half an LSB of the phase
code. The CORDIC angle is added, and the top 16 bits are the rounded phase
code.

The peak and the first bin are tracked over the entries handed to the write
side. A later bin replaces the peak only with a larger code, so the lowest
bin wins among equal codes (Tayberry-NEXT Design Review Results, section 5,
DTF-5). The CORDIC and log pipelines cannot be cleared, so a new job waits
28 cycles, until every value of the earlier job has left them.

7.7 Stop and End
----------------

The sequencer decides the end of a job. The status signals that it uses,
and the results that ``tnx_dtf_regs`` samples in the end cycle, are listed
in the following table.

================================== ===== ====================================
Signal                             From  Meaning
================================== ===== ====================================
``o_fetch_error``                  fetch a read beat had SLVERR or DECERR
``o_fetch_idle``                   fetch no beat outstanding, no AR waiting
``o_wr_error``                     wr    a response had SLVERR or DECERR
``o_wr_idle``                      wr    no AW waiting or unanswered, no
                                         beat pending or buffered
``o_wr_done``                      wr    every burst answered OKAY
``o_written_count``                wr    entries in bursts answered OKAY
``o_subst_count``                  prep  substituted entries so far
``o_clip_count``                   prep  clipped entries so far
``o_peak_bin``, ``o_peak_mag``     post  peak over the entries handed on
``o_first_bin``, ``o_first_none``  post  first bin over the entries handed on
``o_end_code``, ``o_pass``         fft   end code and STATUS pass
================================== ===== ====================================

The error flags and ``o_wr_done`` hold until the next start. A job without
an abort or an error ends one cycle after the first cycle with
``o_wr_done``. Pass 4 ends when the post unit has taken the last bin, so
STATUS shows pass 5 while the post pipeline drains and the last responses
arrive.

An abort reaches the sequencer as ``o_job_abort`` one cycle after its write
is accepted, and only while a job runs and does not end in that cycle. The
error flags are also set one cycle after their response, so an abort
accepted in the cycle of an error response arrives with the error and wins.
Aborts and errors are ignored in the start cycle, so an error flag of the
previous job that is still high then never stops the new job. The first
cause sets the end code and raises ``o_job_stop``. The read side stops
requesting already in the cycle in which an abort write or an error beat is
accepted, and the write side in the cycle in which an abort write or an error
response is accepted, so no AR or AW rises after that cycle. From then on
neither side issues a new AR or AW, the write side sends the W beats of every
accepted AW, and both accept and drop every outstanding response. A word
already offered by the fetch beat buffer or the bin queue stays valid until
it is taken or the next start clears it. The job ends one cycle after the
first cycle with both ``o_fetch_idle`` and ``o_wr_idle``.

The write side buffers 20 beats and issues an AW only once every beat of its
burst is buffered, with at most four bursts unanswered, so the W beats of an
accepted AW never wait for the post unit. The read side keeps at most 16
beats requested and passes entries through a buffer of two beats.

7.8 Latency and Throughput
--------------------------

The latencies of the datapath are listed in the following table.

======================================== =================
Path                                     Cycles
======================================== =================
kernel generator, start to first pair    11
prep, last entry accepted to first read  9
prep, store read to sample offered       13
window sum, last store read to valid     8
butterfly, issue to write                12
transform stage                          L/2 + 18
post, bin accepted to entry offered      34
======================================== =================

The two prep latencies were derived by reading the RTL. Of the nine cycles
between the last entry and the first read, seven carry the entry through
the level pipeline of section 7.5, one makes the level final and registers
the shift, and in the ninth the read is issued.

The throughput case of the Interface Specification, section 14.9, has
N = 1,601, M = 2,048 and L = 4,096, with reads answered after 64 cycles.
``make test-dtf-fft-rate`` runs it on the FFT unit alone with a
write-response stand-in of 41 cycles, and ``make test-dtf-throughput`` on
the block against the memory model. Their cycle counts are listed in the
following table.

======================================== ======== ===========================
Part                                     Cycles   Target
======================================== ======== ===========================
kernel pass, load hidden                 24,794   ``test-dtf-fft-rate``
input pass                               24,792   ``test-dtf-fft-rate``
inverse pass                             24,792   ``test-dtf-fft-rate``
output pass                              2,052    ``test-dtf-fft-rate``
start to end, FFT unit                   76,471   ``test-dtf-fft-rate``
RESULT_CYCLES, block                     76,554   ``test-dtf-throughput``
submit response to last write response   76,551   ``test-dtf-throughput``
======================================== ======== ===========================

The limit is 100,000 cycles. Each transform pass is twelve stages of
2,048 + 18 cycles. The block takes 83 cycles more than the FFT unit alone,
so the load of 1,601 entries from memory stays hidden under the kernel pass.

7.9 Reused Cells
----------------

The block instantiates these cells of the engine: ``tnx_fifo`` (the FIFOs
and the bin queue), ``tnx_ram_sp`` (the bank RAMs), ``tnx_ctx_div`` (the
window step), ``tnx_sincos`` with ``tnx_sincos_rom`` (sample rotation and
the two kernel words), ``tnx_db_cordic`` with
``tnx_db_atan_rom``, and ``tnx_db_log`` with ``tnx_db_log2_rom``. Its file
list ``rtl/tnx_dtf.f`` names them beside its own modules, so the block
builds without the engine's list and copies none of them. The synthesis
build adds ``tnx_ram_macro`` and the macro model and defines
``TNX_SYNTH_MACROS``.

7.10 Synthesis
--------------

``make synth-dtf`` synthesizes the block with its units kept as hierarchy and
times it before placement at 450 MHz on the slow-corner libraries, with data
pins only. Any negative setup slack fails the target, and ``make synth``
runs it ahead of the instance (section 6.4). Every ``tnx_dtf_cmul`` in the
butterfly forms 15 x 22-bit partial products in one stage (section 7.4),
which is above the stage rule of Distance-to-Fault Engine Architecture,
section 6, of one multiply of the 16x16 class per stage. The units of the
run on the committed RTL (commit ebc7925) are listed in the following
table. A unit's slack is that of the worst path that ends in it.

================= ======= ========= =======================================
Unit              Cells   Area um2  Worst setup slack before placement (ps)
================= ======= ========= =======================================
``tnx_dtf_prep``  70,022  11,916.0  791.7
``tnx_dtf_fft``   66,228  48,531.4  552.6
``tnx_dtf_post``  34,294  4,678.0   917.0
``tnx_dtf_wr``    14,308  2,087.2   712.1
``tnx_dtf_regs``  7,876   1,189.2   830.7
``tnx_dtf_fetch`` 4,760   626.3     705.4
ports                               1,065.6
================= ======= ========= =======================================

The run gave 197,426 cells and 69,028.0 um2, of which 18,459 cells are
flip-flops, with the same thirteen ``fakeram7_2048x39`` macros. No path
fails. The worst setup slack before placement is +552.6 ps, in the product
stage's multiplier, from a real product to the complex sum of its third
stage. In the FFT unit the butterfly takes 53,916 cells and the twiddle
generator 6,570.

The figures below come from the last run before the butterfly's
multipliers became blocks of their own, on the RTL of commit 6a3947b. It
gave 197,621 cells and 69,046.7 um2, of which 18,502 cells are
flip-flops. Its thirteen ``fakeram7_2048x39`` macros are the twelve buffer
macros and the entry store of the prep unit (section 7.5), one above the
twelve of Distance-to-Fault Engine Architecture, section 6. No path failed.
The worst setup slack before placement was +536.2 ps, in the FFT unit, on a
path from the product select of the sequencer through the factor select of
the butterfly's twiddle multiplier into a partial product of that
multiplier's first stage. The twiddle multiplier now registers that select
at its port. The units of that run are listed in the following table.

================= ======= ========= =======================================
Unit              Cells   Area um2  Worst setup slack before placement (ps)
================= ======= ========= =======================================
``tnx_dtf_prep``  70,022  11,916.0  791.7
``tnx_dtf_fft``   66,460  48,551.9  536.2
``tnx_dtf_post``  34,300  4,678.1   917.0
``tnx_dtf_wr``    14,308  2,087.2   710.0
``tnx_dtf_regs``  7,876   1,189.2   830.7
``tnx_dtf_fetch`` 4,717   624.3     729.0
ports                               1,065.6
================= ======= ========= =======================================

The FFT unit's area includes its twelve macros and the prep unit's the
entry store macro (3,353.9 um2 each). In the FFT unit the butterfly takes
54,051 cells, of which 24,782 are its twiddle multiplier and 15,168 the
multiplier of the product stage, and the twiddle generator 6,667. The
largest submodules outside the butterfly are the kernel generator (24,484
cells, with two sine generators for one pair per cycle), the CORDIC
(20,296), the write side's beat buffer (12,926, 20 beats of 129 bits in
flip-flops), the log window of the prep unit (11,398) and the linear window
of the window sum (7,770). The log window table is written as one ROM per
window, because a single case over window, octave and segment is inferred
as a memory of 112,640 bits, above the limit of 69,632 bits that the
synthesis configuration sets for the block.

The post, write, register and fetch units have the same RTL as at commit
e270d30, where this target gave 33,835, 14,308, 7,876 and 4,738 cells and
slacks of 927.2, 715.2, 830.7 and 674.8 ps. Each of the four elaborates in
Yosys to the same netlist at both commits, and the target run again at
commit e270d30 gave its figures exactly, so the changes in the post and
fetch units come from the synthesis of the block as a whole. Their slacks
and that of the write unit change also because paths from the FFT unit end
in them.

7.11 Known Limits
-----------------

The following limits are known and were left in the design.

- Area. ``make synth-dtf`` gives 197,426 cells on the committed RTL
  (section 7.10), and the block is far above the 40,000 cells up to which a
  layout takes a whole block. It is laid out unit by unit, and the preparation
  stage and the transform, each above 40,000 cells, are laid out around blocks
  of their own (section 7.12). The larger reductions would cost rate or change
  the engine's cells. One multiplier for both words of the product stage would
  add about 2,050 cycles a job, and one sine generator for the kernel would
  halve the kernel rate. The CORDIC and the sine generators are the engine's
  cells at the engine's widths, and the FIFOs of the block sit in flip-flops.
- Accuracy budget. The error budget of section 7.13 closes only on searched
  figures, so the limit of 85 dB below P (Interface Specification, section
  14.4.3) is not shown for every legal job. The bounds of every step but
  the twiddles sum to 1.68 times the limit, because the bounds of the
  twiddles, the H coefficients and the Y words of the product stage grow
  with the norm of the kernel transform. With the largest errors found for
  these three steps the budget takes 0.72 of the limit, and the worst job
  found takes 0.261 of the allowed error where its strong entries cancel
  (``make dtf-budget``).
- Table errors. The largest steps of the budget are the tables of the
  sample path and the kernel: the 18-bit words of the sine generator in the
  samples (7.45e-6 P) and in the kernel (7.63e-6 P), the 2^f table
  (5.27e-6 P) and the log window (5.25e-6 P). Together they are bounded at
  2.6e-5 P, against 9.1e-6 P for the rounding of the transform passes and
  bin words, so wider buffer components would not lower the budget.
- Output rounding near P. Over the top-level cases the worst share of the
  allowed error is 0.573, at a bin near P in ``make
  test-dtf-floor_one_strong``, where the rounding of the output codes and
  the post unit's own error take up to 8.5e-5 abs(X_m). In ``make
  test-dtf-level_20db``, ``test-dtf-level_40db`` and ``test-dtf-level_60db``
  the worst complex error is -88.1 dB relative to P in each, at bins within
  40 dB of P, and the bins more than 40 dB below P stay at -122.6 dB.
- Window margin. The Kaiser beta 13 table of the window sum meets its limit
  of 2^-17 by 0.3 % (``make test-dtf-prep-tables``), so any change to it or
  to its interpolation must be measured again.
- First kernel stage. Its fixed shift of 2 costs H about one bit, because
  the largest kernel value is not measured ahead.
- Amplitude. The sample rotation and the kernel use ``tnx_sincos`` at its
  peak of 2^17 - 1 without correction, which lowers every bin by
  1.3e-4 dB. With the window sum the gain of every bin lies between
  -2.10e-5 and -1.05e-5, and with the rounding of the output codes it
  exceeds the 1.05e-4 abs(X_m) term of the limit by 1.0e-6 abs(X_m)
  (section 7.13.1).

7.12 Layout
-----------

The block is far above 40,000 cells, so it is laid out unit by unit with
the configuration and constraint file of the engine (section 6.1). The flow
variable ``UNIT=dtf_<unit>`` selects one unit (``UNIT=dtf_post`` builds
``tnx_dtf_post``), which is synthesized flat from its file list
``UNIT_FILES_dtf_<unit>`` in ``syn/config.mk`` together with ``tnx_fifo``,
``tnx_ram_sp`` and ``tnx_ram_macro``. The lists of the register unit, the
post-processor, the preparation stage, the transform and the blocks below
also name the engine's cells that these reuse (section 7.9). Every unit is
built at its default parameters, which are those of the block, and with
only the SRAM macros it contains.

The preparation stage and the transform are above 40,000 cells at full
size, so each is laid out around two blocks of its own (section 6.1). The
preparation stage places its kernel generator (``UNIT=dtf_kernel``) and its
log window (``UNIT=dtf_window_log``) as they are. The transform places the
butterfly's two multipliers (``UNIT=dtf_twiddle_mul`` and
``UNIT=dtf_product_mul``), whose wrappers register their operands at their
ports (section 7.4). Each block is laid out on four layers at 30 %
utilization, the preparation stage at 40 % and the transform at 55 %,
because its twelve SRAM macros and two blocks take two thirds of its area
and at 40 % its core would be 390 um wide. Both parents repair hold to 40 ps
like the engine's units with SRAM macros. ``make pnr-dtf`` lays out the ten
units and blocks in the order of section 6.1 and then prints their summary
with ``syn/pnr_report.py``, and ``make pnr`` does the same for the units of
the engine and of the block together. ``make pnr-dtf-report`` prints the
block's summary alone.

The layouts of the block's other units are listed in the following table,
with the figures printed by ``syn/pnr_report.py`` after ``make
pnr-dtf_<unit>``, slack in ps and the run time in minutes. The peak memory
is the largest resident set of the run, taken with ``/usr/bin/time -v``
around the make target.

========= =========== ====== ======== ======== ======= ======== ======= === ======== ======= ========
Unit      Layout size Cells  Area um2 WC setup WC hold BC setup BC hold DRC Unrouted Minutes Peak GiB
========= =========== ====== ======== ======== ======= ======== ======= === ======== ======= ========
dtf_fetch full        5,263  662.6    +453.6   +91.2   +808.5   +46.7   0   0        10.9    3.4
dtf_regs  full        6,619  1,022.4  +418.6   +102.0  +667.9   +50.2   0   0        18.9    3.0
dtf_wr    full        16,082 2,208.9  +666.9   +102.1  +802.5   +50.6   0   0        18.3    6.8
dtf_post  full        28,104 4,023.5  +265.7   +54.8   +740.5   +23.0   0   0        60.5    9.2
========= =========== ====== ======== ======== ======= ======== ======= === ======== ======= ========

Each of the four ran at the flow's 40 % utilization and with the repair
margins of the engine's units (20 ps for setup and 10 ps for hold). The post
unit ran from commit eee6ffb with four threads beside other work on the
machine, and was not laid out again after commits 846f6df and 55c6a6e,
which added the blocks and run every unit's flow serially. The fetch and
register units ran again from commit 6e86830 with three threads each, side
by side from ``make -k -j2``, and the write unit from commit 222a2e3 alone
with eight. Each gave the same cells, area and slack as from commit
eee6ffb, and their peaks are those of the flow's step logs. That change leaves the sources of the four units and the
digest of their flow configuration that ``syn/pnr_report.py`` checks as
they were.

The layouts of the four blocks and of the two units around them on the
committed RTL are listed in the following table, in the same form. Their
peak memory is the largest that the logs of the flow's steps give. The
cells of a parent count each block as one cell, and its area includes the
blocks and the SRAM macros.

================== ==================== ====== ======== ======== ======= ======== ======= === ======== ======= ========
Unit               Layout size          Cells  Area um2 WC setup WC hold BC setup BC hold DRC Unrouted Minutes Peak GiB
================== ==================== ====== ======== ======== ======= ======== ======= === ======== ======= ========
dtf_kernel         block of dtf_prep    21,928 2,720.2  +159.4   +51.0   +904.9   +22.2   0   0        50.4    8.0
dtf_window_log     block of dtf_prep    11,701 1,291.7  +62.3    +51.8   +817.4   +26.3   0   0        47.3    5.2
dtf_prep           full, around blocks  37,175 21,708.3 +85.2    +74.7   +561.0   +37.6   0   0        174.3   19.3
dtf_twiddle_mul    block of dtf_fft     25,498 3,017.4  +389.4   +73.0   +1,365.2 +37.0   0   0        40.1    7.9
dtf_product_mul    block of dtf_fft     15,903 1,929.2  +539.5   +54.6   +1,431.8 +23.0   0   0        21.8    5.6
dtf_fft            full, around blocks  36,248 61,677.9 +476.1   +72.8   +702.6   +35.8   0   0        140.9   18.4
================== ==================== ====== ======== ======== ======= ======== ======= === ======== ======= ========

The blocks ran with four threads, two at a time, from ``make -k -j2`` as
``make pnr`` starts them, the kernel generator and twiddle multiplier from
commit 55c6a6e and the other two from commit 387c8e9. The two parents ran
from commit 9153b46 with four threads beside each other. The first run of
the preparation stage was ended by the kernel's out-of-memory killer, with
its detailed route at 14.5 GB beside that of the transform, and was started
again. In the second run its detailed route was held stopped for 71 of its
174.3 minutes until that of the transform had ended, so the unit alone takes
about 103 minutes. ``syn/pnr_report.py`` accepts all six against the
committed tree. The smallest worst setup slack at WC is that of the log window
block (+62.3 ps), and the transform, whose worst path before placement ran
through the twiddle multiplier before it registered its operands (section
7.10), keeps +476.1 ps.

The split was chosen from the flat syntheses on the RTL of commit 6a3947b
that are listed in the following table. The full units come from ``make
pnr-synth-dtf_prep`` and ``make pnr-synth-dtf_fft`` before either had
blocks. The other rows come from the flow's synthesis step called directly
with ``UNIT`` and its file list, or with ``SYNTH_BLACKBOXES``, set on the
command line, and no make target of the repository runs them in that form.
The multiplier of the twiddles is ``tnx_dtf_cmul`` at its default
parameters, and that of the product stage is built with ``X_W=25
DROP_W=6`` in ``UNIT_PARAMETERS_dtf_cmul``. That RTL had no wrappers
around the two multipliers. The cell counts and areas include the SRAM
macros, of 3,350 um2 each. A black box counts as one cell of no area.

======================================== ====== ======== =======================
Netlist                                  Cells  Area um2 SRAM macros
======================================== ====== ======== =======================
``tnx_dtf_prep``                         66,731 11,428.2 one fakeram7_2048x39
``tnx_dtf_kernel`` alone                 21,855 2,712.0  none
``tnx_dtf_prep``, kernel black box       44,863 8,720.3  one fakeram7_2048x39
``tnx_dtf_prep``, two black boxes        34,112 7,513.0  one fakeram7_2048x39
``tnx_dtf_fft``                          62,968 48,206.1 twelve fakeram7_2048x39
``tnx_dtf_bfly`` alone                   51,177 6,579.1  none
``tnx_dtf_fft``, butterfly black box     12,059 41,675.4 twelve fakeram7_2048x39
``tnx_dtf_bfly``, two black boxes        13,770 1,978.9  none
``tnx_dtf_cmul`` of the twiddles alone   24,782 2,957.4  none
``tnx_dtf_cmul`` of the product alone    15,564 1,909.9  none
======================================== ====== ======== =======================

The prep unit's row with two black boxes takes both the kernel generator and
the log window as black boxes, and the butterfly's its two complex
multipliers. These black-box runs ended in an error of the flow after Yosys
had written its statistics, because OpenROAD could not read the parameters
that the black box instance kept, and the figures are taken from those
statistics. The layout flow removes those parameters (section 6.1). With the
kernel generator alone as a block the prep unit stays above 40,000 cells, so
its log window is a block as well. The butterfly alone is above 40,000 cells,
so its two multipliers are the blocks, and with both the transform keeps about
25,800 cells, the sum of the rows of the transform and of the butterfly with
black boxes.

7.13 Error Budget
-----------------

The Interface Specification, section 14.4.3, allows every bin a complex
error of 10^(-85/20) P = 5.62e-5 P plus 1.05e-4 abs(X_m). The errors of the
datapath are split into two parts. A gain common to every bin scales X_m
and is held against the second term, together with the rounding of the
output codes. Every other error is held against the first term, in units of
P. The figures of this section are those of the 36-bit buffer components
and the 22-bit H coefficients of sections 7.3 and 7.4, and ``make
dtf-budget`` prints every one of them.

The model ``dv/dtf/model/dtf_fxp.py`` computes the datapath bit for bit
from the input entries to the bin words and reads the generated tables
through their generators. ``make dtf-budget-rtl`` compares it with the
bench of the transform unit (the bin words of five cases) and with that of
the prep unit (samples, kernel pairs, window sum, counts and level shift of
four cases), and every word agrees. The post unit is modelled in double
precision with the rounding of its codes. In ``make
test-dtf-budget_search``, ``test-dtf-budget_kernel_bias`` and
``test-dtf-budget_twiddle`` the block's output codes lie within 0.56 code
of the model's unrounded codes, the rounding and the post unit's own error
of section 7.6, and the shares of the allowed error at the bins the jobs
aim at agree with the model's to 0.001. Any rounding step of the model can
be made exact while the block shifts, headrooms and coefficient scales of
the bit-exact run are kept. The error of a step is the run in which only
that step rounds less the run in which none does, with the amplitude of the
sine generator kept in both so that repeated kernel words keep their
values. Over the jobs of the budget cases and the searched jobs, these
errors add up to the bit-exact error within 3.0e-6 P.

7.13.1 Gain
~~~~~~~~~~~

The gains are listed in the following table as parts of abs(X_m).

================================================ ======================
Gain                                             Range
================================================ ======================
sample and kernel amplitudes, 2^17 - 1 and       -1.53e-5
2^22 - 32
window sum over every N and window, with the     -5.74e-6 to +4.80e-6
post unit's rounding of sums from 2^23
every bin                                        -2.10e-5 to -1.05e-5
================================================ ======================

With the rounding of the codes and the post unit's own error, which leave a
rebuilt value at most 8.5e-5 abs(X_m) from the unrounded one (``make
test-dtf-post-random``), the second term carries at most 1.06e-4 abs(X_m).
That is 1.0e-6 abs(X_m) more than it allows, and the first term takes this
excess, at most 1.0e-6 P.

7.13.2 Steps
~~~~~~~~~~~~

The steps are listed in the following table with their error at one bin in
units of P. The bound holds for every legal job to first order in the
errors and is given at its worst legal job. The figure found is the
largest error of the step alone over the searched jobs and the jobs of the
budget cases.

======================= ========= ========= ===================================
Step                    Bound     Found     Job of the figure found
======================= ========= ========= ===================================
dB to linear            5.27e-6   2.11e-6   step search
log window              5.25e-6   1.70e-6   ``test-dtf-budget_search``, job 0
input chirp phase       1.9e-7    1.0e-7    ``test-dtf-budget_twiddle``, job 0
sample sine and cosine  7.45e-6   5.89e-6   ``test-dtf-budget_twiddle``, job 0
sample rounding         4.2e-8    2.0e-8    ``test-dtf-budget_kernel_bias``
kernel values           7.63e-6   6.27e-6   step search
twiddles                1.39e-3   3.52e-6   step search
first input stage       5.1e-7    5.0e-8    ``test-dtf-budget_kernel_bias``
kernel pass             1.91e-6   9.0e-8    step search
later input stages      1.59e-6   4.0e-8    step search
H coefficients          4.33e-5   6.0e-7    step search
Y to 24 bits            1.53e-5   2.1e-7    step search
product stage           1.01e-6   7.0e-8    ``test-dtf-budget_kernel_bias``
later inverse stages    1.35e-6   8.0e-8    searched job, b = 0
bins to 24 bits         2.70e-6   6.7e-7    step search
======================= ========= ========= ===================================

The bounds of every step but the twiddles sum to 9.35e-5 P, and with the
1.0e-6 P of the gain to 1.68 times the limit, so the bounds do not show the
limit for every legal job. The twiddles have no bound below the limit. The
H coefficients and the Y words are bounded only through the norms of the
kernel transform, which grow as the square root of N + M - 1. With the
figures found for these three steps in place of their bounds, the sum is
4.0e-5 P, 0.72 of the limit. These three steps therefore stay search
figures, and the budget closes only on them.

The largest step errors come from the tables of the sample path and the
kernel, which the entries can steer, not from the transform. The rounding
of the three transform passes and of the bin words is bounded at 9.1e-6 P
in all.

7.13.3 Bounds
~~~~~~~~~~~~~

The bounds use the following facts. The samples y, in units in which the
largest windowed sample lies at most 2.80 codes below full scale, and the
kernel h, with K = N + M - 1 words of magnitude at most 1, give the
circular convolution V = y * h of length L. P is the sum of abs(y_k) and at
least 1.995 in these units, abs(V_n) and abs(Y_j) are at most P, abs(H_j)
is at most K, and (1/L) sum abs(Y_j) abs(H_j) is at most P sqrt(K).

A relative error of at most e on every sample reaches any bin as at most
e P, and so does one of at most e on every kernel word. This gives the
rows of the dB conversion, log window, chirp phase, sine and cosine and
kernel values. The 2^f table is measured at every 24-bit fraction and the
exponent constant over every raised code, the log window over every N and
k, the sine generator over every 24-bit phase against its own peak, and the
rounding of a phase to 24 bits is 2 pi 2^-25. A sample rounds by at most
half a step of its 36-bit word in each component, which N = 2,048 samples
turn into 4.2e-8 P.

A butterfly stage that shifts by s of 1 or 2 has seen an input component
of at least (2^23 - 512) 2^(s - 1) / g steps of its top 24 bits, and the
largest output of a butterfly is at least its largest input, so the stage's
step is at most 2 g / (2^23 - 512) times its largest output (6.74e-7 for a
forward stage, 5.76e-7 for an inverse one). A stage without a shift keeps
the step before it, and the first kernel stage has the step 2^-20. A stage
rounds each output component within (1 + 2^-s) / 2 of a step of its 36-bit
word, from the half-up rounding and two floored products.

An error vector r left by kernel stage t equals the transform of a vector
u no larger than r, because every earlier butterfly undone averages two
words, and it reaches bin m as the convolution of y with u, at most P max
abs(r). The outputs of kernel stage t are at most min(2^t, K). An error
left by input stage t reaches bin m as the convolution of u with h, at most
min(K max abs(u), sqrt(K) 2^(-t/2) sqrt(L) max abs(r)), and the outputs of
an input stage are at most P. The product stage takes Y and H with their
largest component at the top bit, so its step is at most 2^-19 K P, it
rounds within 3/4 of a 36-bit step, and the inverse stages after it pass
half of that to a bin. Inverse stage t reaches a bin with the weight
2^(log2 L - t) / L, its outputs are at most min(L, 2^t K) P, and the bin
words keep the top 24 bits of the last stage, whose step over L is at most
2^-19 P.

Each H word, scaled to its own 22 bits, errs by at most sqrt(2) / 2 2^-20 of
its magnitude, which reaches a bin as at most sqrt(2) / 2 2^-20 (1/L) sum
abs(Y_j) abs(H_j), 4.3e-5 P. The first word of each product pair loses up
to one step of its top 24 bits, 2^-22 P, weighted by (1/L) sum of abs(H_j)
over half the words, at most sqrt(K / 2). The twiddle table errs by at most
6.60e-7 per word. A stage's twiddle errors have at most that fraction of the
norm of its outputs and reach a bin as at most 6.60e-7 sqrt(K) P, over the
33 stages with twiddles other than 1.

7.13.4 Search
~~~~~~~~~~~~~

The search of ``make dtf-budget`` draws jobs in six families, each with two
strong entries that cancel at one bin. The other entries are substituted or
kept weak at one code and phase, so that their rounding ties. The families
are every shape, chirp word 0 at random shapes, chirp words with short
periods (1/2, 1/4, -1/4, 1/8, 1/16 and 1/3 of a turn, and +/-2^-32), short
jobs up to L = 64, N = M = 2,048 at chirp word 0, and weak entries at every
shape, over all four windows. The two strong entries are placed at the pair
of entries whose kernel words and log window err most apart at the bin,
and their phases and codes are chosen over every entry phase and over 161
codes so that the errors of their sine and cosine and dB conversion add to
these. Each family takes 40 random jobs and a local search of 400 steps
from the best of them, and each step of the table but the chirp phase and
the sample rounding takes 18 random jobs and 60 steps on its own error. Every step error of these jobs and of the budget
cases is held against its bound, 1,254 figures in all, and none lies above
it.

The worst jobs found are listed in the following table with their share of
the allowed error at their worst bin, with exact output codes in the model
and with the rounding of the codes on the block. The first three are the
jobs of ``make test-dtf-budget_search``.

============================================ =========== =========================
Job                                          Model       Block, worst bin
============================================ =========== =========================
N = M = 2,048, Kaiser beta 13, b 0x000E245A  0.261       0.543 at bin 257
N = 1,213, M = 1,783, Hann, b 0xFFE4E4F8,    0.238       0.508 at bin 1,003
1,211 weak entries
N = 24, M = 11, Hann, b 0x0D054C60           0.210       0.319 at bin 10
N = 300, M = 250, Kaiser beta 13, b 1/16     0.218       not run
N = 1,406, M = 218, Kaiser beta 6, b 0,      0.157       not run
1,404 weak entries
============================================ =========== =========================

On the block these jobs take 0.258, 0.238 and 0.209 at the bins where
their strong entries cancel. Their worst bins lie within 2.1 dB of P, where
the rounding of the output codes leads. The earlier budget cases take
0.072 on the block (``make test-dtf-budget_kernel_bias``), 0.044 (``make
test-dtf-budget_product_scale``) and 0.009 (``make
test-dtf-budget_stage_bias``).

The search does not cover three strong entries or more, rings and strides,
which do not change the arithmetic, or loss compensation, which only shifts
the codes.
