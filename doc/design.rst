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

The BANK and BANK_VALID fields are set when the sweep is loaded from the
queue and never change while it runs, so the scheduler may copy the bundle
when its claim rises, any number of cycles before the take. A running sweep
marks its bank and line in use up to the take of its last point, and
``i_bank_busy`` and ``i_line_busy`` must cover a taken point from the cycle
after its take. The mark of a starting sweep reaches the load check three
cycles after the load from the queue. The register port accepts at most one
write in five cycles, so a swap in or after the start cycle is always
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
after a take never clears it. A context that leaves the backlog loses the
mark that a claim set when it passed the context over, while its urgency and
deferral count stay with the head point. ``o_head_weight[c]`` is 0 while context c has
no sweep running. The deficit clamp is twice the sum of ``i_head_weight`` as
it stands in the cycle after the issue, which leaves out a sweep whose last
point was just taken. The scheduler decides once every backlogged
head has been scanned against the sideband, one context per cycle. ``i_busy`` is high while any pipeline
credit is held. ``i_bank_busy[b]`` and ``i_line_busy[l]`` are high while a
held credit belongs to a point bound to a valid bank ``b`` (BANK_VALID set) or
limited by line ``l`` (LIM_EN set).
Together with its own count of descriptors and bound sweeps, the context unit
uses them to refuse table loads and global-setting writes. Because
``i_busy`` rises only in the cycle after a take, a global-setting write is
also refused in a cycle in which ``i_take`` is set. For RAMP writes
it keeps the settle of every queued slot in registers, as the largest ramp
log2 that the settle covers, and compares the settle of every running sweep,
so the check reads no queue RAM. Both give one bit per ramp length, set
while some descriptor would be too short for it, and the register block
registers their union once. A descriptor enters the queue summary in the
cycle after its submit and moves to the running summary in the cycle in
which it leaves the queue, so no RAMP write can miss it.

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
pending register is empty and the playing point, if any, has reached its ramp
down. Once high it stays high until the handshake.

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
carries sample 0 of the point, with the bundle on ``o_cap_start_point``. T0
is nine cycles after ``o_point_start``, and thirteen cycles after the issue
handshake when the synthesizer is idle. The
demodulator captures ADC samples at absolute sample times 4 T0 + LAT + n for
n from S to S + D - 1, where absolute sample time is 4 x cycle + lane at the
ports. An abort in cycle a cuts the playing point of its context when generation
cycle a + 1 still holds a dwell sample. The ramp down then starts at lane 0
of generation cycle a + 1 and lasts exactly R samples. A point cut during its
ramp up holds its level until the ramp-down curve falls below it, so the
level never jumps. ``o_cap_cut_valid`` pulses with the slot at
max(a + 1, T0 + 1). The demodulator skips or abandons that
capture and emits a zero result with ``m_res_aborted`` in its place in the
order. A cut may arrive at any time until the point's result leaves the
demodulator. A cut point that is still queued reports at its scheduled capture
start, and one being captured reports at the cut.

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
complex multiply-add. A point read of entries k and k + 1 takes the seven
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
as one four-beat burst, pulses ``o_credit_return`` when the last W beat is
accepted, and pulses ``o_rec_done_valid`` when its B response arrives, with
the context, the last and interrupt flags of the point, and ``err`` for an
error response. The ring head advances on OKAY, in order. After an error
response the context's ring is halted: the head stays at the failed record,
``o_ring_credit`` of the context is low, and records of that context that
arrive later are discarded without a write, each with an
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

5 Area
======

``make synth`` keeps the unit hierarchy and reports cells and area per unit
and per instance one level below it. The instance comes to about 480,000
cells, of which 53,100 are flip-flops, and the plan's estimate of 100,000
cells was low by a factor of four to five. The following table gives the
units of one run.

========== ======== ========== ================================================
Unit       Cells    Area um2   Largest parts
========== ======== ========== ================================================
tnx_demod  174,416  21,734     five channels of eight 12 x 18 multipliers and
                               two 56-bit accumulators (14,500 each), four LO
                               lanes (16,200 each), result FIFO (16,000), start
                               queue (12,400)
tnx_vec    69,109   33,050     seven calibration macros (23,500 um2), complex
                               multiply-accumulate (20,400), grid position
tnx_ctx    62,758   10,206     registers and staging (22,800), sweep state,
                               list buffers, descriptor queue macro
tnx_dds    53,801   6,456      four lanes (12,100 each): sine generator, ramp
                               table, amplitude multiply and dither
tnx_db     43,737   9,482      CORDIC (19,100), output FIFOs, limit macro
tnx_dma    41,069   5,760      record writer (32,200) with its buffer of
                               32 x 128 bits in flip-flops, credits
tnx_sched  35,325   4,938      per-context deficits and head information,
                               tone comparators
========== ======== ========== ================================================

The tables in logic take about 48,000 cells, a tenth of the instance: eight
sine generators with two reads each of the 512 x 19 quarter-wave table (26,500),
four ramp tables of 1,024 x 18 (9,400) and four window tables of 1,024 x 27
(11,900). Every lane evaluates its own sample in every cycle, four samples a
cycle, so one copy per lane is needed for throughput, and no table or
datapath was found that is copied without that need. The window and ramp
indices of neighbouring lanes are 8 to 64 table entries apart, so two lanes
cannot share a read. The ramp table is symmetric about its middle, which
would allow a half table at the cost of an inverter and an adder per lane
(about 4,700 cells in all). This was not done, because the saving is 1 % of
the instance.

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
``tnx_top`` with the units kept as hierarchy, for an area breakdown by
module. The full instance is far above 40,000 cells, so ``make pnr`` lays it
out unit by unit. The flow variable ``UNIT`` selects a unit (``UNIT=dma``),
which is synthesized flat from its own file list with ``tnx_fifo``, ``tnx_ram_sp``
and ``tnx_ram_macro``, and with only the SRAM macros that unit contains.
The demodulator's list is extended with the sine generator that it shares
with the synthesizer.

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

The layouts carry no timing exception. ``make synth`` alone declares
``rst_n`` a false path, because before placement the reset tree is
unbuffered.

``make pnr-<unit>`` runs one unit to the finished layout. ``make pnr`` runs
the units two at a time, each on half the cores, because a detailed route
holds 8 to 12 GB whatever its thread count, and then ``syn/pnr_report.py``.
The script reads the flow's reports of every unit and prints cells, area, the
worst setup and hold slack at each corner, the router's DRC count and the
number of unrouted nets. A unit passes with every net routed, no DRC violation and no
negative slack. A missing report or section fails the unit, and any failing
unit makes the script exit non-zero.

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
ctx   62,101    ``CONTEXTS=2``                               24,608 one fakeram7_64x256
sched 30,746    full                                         30,746 none
dds   50,322    ``LANES=2``                                  26,193 none
demod 163,844   ``CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2`` 33,210 none
vec   67,139    ``SLOTS=1``                                  53,115 seven fakeram7_2048x39
db    38,002    full                                         38,002 one fakeram7_2048x39
dma   32,868    full                                         32,868 none
===== ========= ============================================ ====== ======================

The full-size figures of ``tnx_ctx``, ``tnx_demod``, ``tnx_db`` and
``tnx_dma`` were taken before the size parameters were added.

What each reduced size leaves out is given below.

- ``tnx_ctx`` builds contexts 0 and 1 (``CONTEXTS``, default eight). The
  state of contexts 2 to 7 repeats theirs. The layout does not show the full
  width of the context read mux and of the round robins, which select among
  two contexts here and eight in the instance. The descriptor queue macro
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
- ``tnx_vec`` keeps one of its three point slots (``SLOTS``). It is still
  above 40,000 cells, because the complex multiply-accumulate, the grid
  position and the interpolation are built once and cannot be reduced
  without changing the arithmetic. The slot operand selection chooses among
  16 entries instead of 48, so its timing looks better than at full size.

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
not built. The range checks add no logic. A Yosys run of ``hierarchy``,
``proc``, ``flatten``, ``opt`` and ``stat`` on each unit at its default size,
made outside the make targets, gave the same cell counts on the RTL before
and after the checks were added (ctx 5,365, dds 638, demod 922 and vec 1,278
cells at that level).

6.3 Layout Results
------------------

Three units passed ``make pnr-<unit>``. Their figures, printed by
``syn/pnr_report.py``, are given in the following table, with slack in ps.

===== ============================================ ====== ======= ======== ======= ======== ======= === ========
Unit  Layout size                                  Cells  Area    WC setup WC hold BC setup BC hold DRC Unrouted
===== ============================================ ====== ======= ======== ======= ======== ======= === ========
dma   full                                         37,176 5,583.2 +416.2   +89.2   +675.8   +42.1   0   0
dds   ``LANES=2``                                  26,218 3,177.2 +687.9   +59.7   +1,179.1 +27.8   0   0
demod ``CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2`` 33,590 4,293.4 +552.2   +60.5   +1,141.3 +26.6   0   0
===== ============================================ ====== ======= ======== ======= ======== ======= === ========

The record writer's layout continues its third run from global routing, on a
tree with the committed record-writer RTL and SDC whose configuration lacked
the repair margins of 20 and 10 ps. The demodulator's layout comes from a tree
with the committed demodulator RTL, configuration and SDC. Synthesis at the
layout size on the committed RTL (``make pnr-synth-<unit>``) gives the same
netlists as the layouts of the synthesizer, demodulator, context and vector
units, apart from source-line attributes.

No detailed route of the other four units has finished, so ``make pnr`` has
not passed. The following table gives each unit's worst slack after global
routing, taken from the flow's global-route report (setup at WC, hold at BC,
worst over both corners), and the state of its last run.

======== ======== ======== ===================================================
Unit     Setup ps Hold ps  State
======== ======== ======== ===================================================
sched    +291.3   +26.1    fourth run, committed RTL, stopped in detailed
                           routing
db       +415.7   +16.1    third run, held before its detailed route resumed
ctx      +414.1   +15.4    second run, committed RTL, held in detailed routing
vec      +93.9    +10.1    second run, held at the start of detailed routing
======== ======== ======== ===================================================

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
after four valid cycles instead of three, and the third run met setup by
267.9 ps after global routing.

The first ``tnx_db`` run stopped at floorplan, because the 2048 x 39 limit
macro is 166.6 um tall and the core at 40 % utilization was 148 um wide, so
that unit now uses 30 %.

A detailed route held 8.3 GB (synthesizer), 9.9 GB (demodulator) and 12.1 GB
(record writer) at its peak and took 113, 136 and 166 minutes on a shared
machine, so no more than two run beside each other on 24 GB.

Once layouts finish, ``make pnr-report`` prints for each unit its size,
cells, area, the worst setup and hold slack at WC and BC in picoseconds, the
DRC count, the unrouted nets and the run time.
