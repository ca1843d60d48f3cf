============================================
Tayberry-NEXT Engine Interface Specification
============================================

1 Design
========

A Tayberry-NEXT instance drives one cable pair with a swept sine and measures
the response on five coherent receive channels. Firmware submits sweep
descriptors to eight independent contexts over AXI4-Lite. For every point of
a sweep the instance plays a tone on its DAC, demodulates the dwell on its
receive channels, corrects and converts the result, and writes one 64-byte
record into the context's result ring over its AXI4 master. Four instances
share a chip, watch the same eight ADC streams and coordinate their tones
over a sideband so that no instance measures while another plays a tone
close to its own.

This document specifies what is seen at the ports and in the registers. The
shared widths, register offsets, field positions and codes are collected in
``rtl/tnx_defs.vh`` and, for software, in ``sw/tnx_regs.h``.

2 Clock, Reset and Rates
========================

The instance has one clock, ``clk``, nominally 450 MHz, which is the
converters' parallel clock. Every converter stream moves four samples per
cycle, so the sample rate fs is 1.8 GS/s. Absolute sample time at a port is
t = 4 x cycle + lane, with lane 0 first in time.

Reset is ``rst_n``, synchronous and active low, and covers the whole instance.
There is no other clock domain. From the first clock edge at which ``rst_n``
is low until it rises, no port accepts a transfer: ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, and every valid output
(``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``, the sideband valid bits) is low. ``m_axi_bready`` and
``m_axi_rready`` are low. ``m_dac_data`` is zero, and ``irq`` is low. Reset
discards every point, descriptor and transaction in flight, so the AXI4
interconnect must be reset with the instance. After reset every register holds
its reset value, the queues are empty, the counters and sequence numbers are
zero and every ring has head and tail at 0. The first transfer may be
presented in the first cycle after ``rst_n`` rises.

3 Ports
=======

The port groups of ``tnx_top`` are listed in the following table. The AXI4
address width is the parameter ``AXI_ADDR_W`` (default 40). ``SB_LAT``
(default 2) is the sideband latency described in section 6.

============================== ====== ======================================
Port                           Dir    Description
============================== ====== ======================================
clk                            in     clock
rst_n                          in     synchronous reset, active low
i_instance_id[1:0]             in     static strap, instance index 0 to 3
s_axil_*                       slave  AXI4-Lite, 16-bit address, 32-bit data
m_axi_*                        master AXI4, 128-bit data, 4-bit ID
s_adc_data[383:0]              in     eight streams of four 12-bit samples
s_adc_ovr[7:0]                 in     overrange, one bit per stream per cycle
m_dac_data[55:0]               out    four 14-bit samples per cycle
m_tone_active_valid/word/guard out    own active tone
m_tone_claim_valid/word/guard  out    own claim tone
s_tone_active_*[4]             in     the four instances' active tones
s_tone_claim_*[4]              in     the four instances' claim tones
irq                            out    level interrupt
============================== ====== ======================================

Stream s, lane l of ``s_adc_data`` is bits [(4s + l) x 12 +: 12], two's
complement. Stream 2p is the incident port of pair p and stream 2p + 1 is its
reflected port. Lane l of ``m_dac_data`` is bits [14l +: 14], two's
complement. The converter ports have no handshake. ``s_adc_ovr[s]`` is high
in a cycle in which any of the four samples of stream s was out of range.

The sideband inputs are indexed by instance: bit i of a valid bus and bits
[32i +: 32] of a word or guard bus carry instance i's outputs. An instance
ignores its own slot. ``AWPROT``, ``ARPROT`` and ``WSTRB`` of the AXI4-Lite
port are ignored, so every register write is a whole-word write.

4 Stimulus and Capture
======================

4.1 Point Timeline
------------------

A point has a tuning word F (48 bits, f = F x fs / 2^48), a start phase P
(16 bits of turn), a settle S, a dwell D and the global ramp length R. With n
counting DAC samples from the first sample of the point, the stimulus
phases are the following.

================== ===========================
Samples            Stimulus
================== ===========================
0 to R - 1         ramp up
R to S - 1         steady, plant settling
S to S + D - 1     steady, dwell
S + D to S+D+R-1   ramp down
================== ===========================

A point always starts at lane 0 and occupies ceil((S + D + R) / 4) cycles.
The next point starts no earlier than the cycle after the last ramp-down
sample and no earlier than 64 cycles after the previous point's start.
Samples outside a point are zero.

All cycles below are counted on ``m_dac_data``, where L is the cycle of the
previous point's last sample. A claim that wins in cycle w (section 6.2) has
the first sample of its point in cycle w + 14, or later where one of the two
rules above requires it. A claim that rises on ``m_tone_claim_valid`` in cycle
t and wins at once therefore starts its point in cycle t + 14 + SB_LAT at the
earliest. After a point that is not cut by an abort, the first claim for the
next point can rise from cycle L - R / 4 - 8 on. At SB_LAT = 2 the next point
starts no later than L + 4 when the following conditions hold:

* a context takes part in the selection (section 6.3) from cycle L - 15 on,
* a pipeline credit is free and no claim loses from that cycle on,
* the claim for the next point wins at once,
* the previous point plays to the end of its dwell and started no later
  than L - 60.

At R = 16 that start is exactly L + 4, and at R = 32 it lies from L + 1 to
L + 4. At SB_LAT = 3 the same conditions give a start no later than L + 5.

4.2 DAC Words
-------------

The phase of sample n is phi(n) = (P x 2^32 + n x F) mod 2^48, in units of
2^-48 turn, so the phase is reset to the programmed start phase at sample 0
of every point. The DAC word is

  dac(n) = clip14(round(A x ramp(n) x cos(2 pi phi(n) / 2^48) + dither(n)))

with A = 8190. ramp(n) = 0.5 - 0.5 cos(pi (n + 0.5) / R) for the ramp-up
samples, 1 in settle and dwell, and ramp(S + D + R - 1 - n) over the ramp-down
samples. dither(n) is triangular with a peak of one LSB, from generators
restarted from a fixed seed at every point start, so a point's DAC words never
depend on what ran before. Each word lies within 1.75 LSB of A x ramp(n) x
cos(2 pi phi(n) / 2^48), the dither included. The spurious-free dynamic range
of the words in a dwell is at least 84 dBc.

4.3 Capture
-----------

Let T0 be the cycle in which ``m_dac_data`` lane 0 carries sample 0 of a
point. The demodulator captures the ADC samples at absolute sample times
4 T0 + LAT + n for n from S to S + D - 1, where LAT is the LATENCY register
(0 to 1023 samples, the stimulus-to-ADC latency measured between the DAC and
ADC ports). Channel 0 is stream 2i, the incident port of the instance's own
pair i, and channel 1 + p is stream 2p + 1, the reflected port of pair p.

For each channel with samples x(k), k = 0 to D - 1 in the dwell, the
demodulator forms

  y = sum over k of x(k) x w(k) x L x exp(-j 2 pi phi(S + k) / 2^48)

where L = 2^17 - 1 and w(k) = W((k + 0.5) / D) is a Kaiser window with
beta = 16, W(x) = I0(16 sqrt(1 - (2x - 1)^2)) / I0(16). The window is formed
to 22 bits, and its product with the LO is rounded to 18 bits per sample, so
y is exact within that rounding. At every dwell the window samples leak at
most -130 dB, relative to the response at their own frequency, for tones
eight or more bins (bin = fs / D) away. The 18-bit rounding of the LO and of
its product with the window is not part of this limit. A tone
A_x cos(2 pi phi / 2^48 + theta) at the ADC gives y close to
A_x L CG D / 2 x exp(j theta), where CG = 0.31081 is the window's coherent
gain. The real and imaginary parts are held in 56-bit accumulators,
which never overflow at D = 1,048,576 with full-scale input.

An overrange bit of a channel's stream in any cycle that holds at least one
captured sample sets the channel's overrange flag. Overrange during ramp up or
settle is ignored.

5 Measurement
=============

5.1 Channel Values
------------------

Each channel leaves the vector unit as a numerator and a denominator. With a
the channel 0 value, b the channel's value and E_D, E_S, E_T and N_p the
interpolated calibration terms (section 5.3), the pairs are listed in the
following table.

======================================== =========== =======================
Channel case                             Numerator   Denominator
======================================== =========== =======================
channel 0                                a           D x KFS
RL, own pair, standard NONE              b - E_D a   E_S (b - E_D a) + E_T a
NEXT, pair p in the mask, standard NONE  b           a x N_p
any other channel, or a standard sweep   b           a
======================================== =========== =======================

KFS = 41,695,364 = round(2047 x 131071 x CG / 2), so a full-scale tone on
channel 0 reads about 0 dB. The first two corrected rows apply only when the
sweep's bound calibration bank was valid. Without a valid bank those channels
are reported as b / a with the uncorrected flag. Corrected channels are the
only ones that receive a limit margin.

Numerators and denominators are carried in block floating point, two 24-bit
signed mantissas with a shared exponent.

5.2 Magnitude, Phase and Margin
-------------------------------

The magnitude is 20 log10(abs(num) / abs(den)) in units of 1/1024 dB, rounded
to nearest and saturated to a 20-bit signed value. The phase is arg(num) -
arg(den) in units of 1/65536 turn, modulo 2^16. If the numerator or
denominator is zero, the magnitude is -524,288, the phase is 0 and the zero
flag is set. Against a double-precision computation on the same accumulator
values the conversion is within 0.004 dB and 0.02 degree.

The limit of a point comes from its limit line (section 5.4). The margin is
limit - magnitude, saturated to 20 bits, for each corrected channel of a
sweep whose limit is enabled. Every other channel has margin 0 and the
no-limit flag.

5.3 Calibration
---------------

The calibration store holds two banks. Each bank holds up to 1,024 points of
seven complex terms on a uniform grid f_k = f0 + k x step: term 0 is the
directivity E_D, term 1 the source match E_S, term 2 the reflection tracking
E_T and term 3 + p the through term N_p of pair p. A term is stored as a
16-bit real and a 16-bit imaginary mantissa with a 6-bit signed exponent, and
its value is (re + j im) x 2^exp.

A sweep binds to the bank that is active in the cycle in which it starts, and
every point of the sweep uses that bank, whatever swaps follow. A sweep starts
when its descriptor leaves the queue. A descriptor queued behind a running
sweep leaves it in the cycle in which the last point of that sweep is
selected, or, when a list error ends that sweep, in the cycle in which the
failing entry would have become its next point (section 8.3). A descriptor
submitted to an idle context leaves it within the bound of section 8.3 after
the submit's OKAY response. Record responses have no effect on the start.
STATUS[3:1] of the context still counts the descriptor in the start cycle, so
a STATUS read taken in that cycle shows it queued and one taken in any later
cycle does not. STATUS[0] stays set when a queued sweep follows the one ahead
of it. A CAL_CTRL swap accepted in the start cycle is in force only from the
next cycle (section 7.1), so it does not reach the sweep. Firmware that needs
a new table for a sweep must therefore swap before it submits the sweep.
For a point of tuning word F, with e the bit length of step and m =
floor((2^(e+31) - 1) / step), the grid position is x = ((F - f0) x m) >> (e +
23), so k = x >> 8 and the fraction is x[7:0] / 256. A point below f0 uses k =
0 with fraction 0 and sets the clamped flag. A point whose position reaches
the last grid point (k >= points - 1) uses the last point with fraction 0, and
sets the clamped flag unless its position is exactly k = points - 1 with
fraction 0. The flag is decided from the computed position, so a tuning word
less than 1/256 of a step beyond the last grid point is not flagged. Each term
is interpolated as t(k) + (t(k + 1) - t(k)) x fraction. Because m is
truncated, a tuning word exactly on grid point k can give position k - 1 with
fraction 255/256, which interpolates to within 1/256 of a step of the grid
point.

5.4 Limit Lines
---------------

The limit store holds sixteen lines of 128 breakpoints. Breakpoint g sits at
the tuning word 2^(32 + floor(g / 8)) x (1 + (g mod 8) / 8). For F below 2^32
the limit is L[0]. Otherwise, with p the position of the leading one of F,
g = 8 (p - 32) + F[p-1:p-3] and the fraction is the eight bits F[p-4:p-11].
The limit is L[g] + floor((L[g+1] - L[g]) x fraction / 256) for g below 127
and L[127] for g = 127. Limits and margins are in 1/1024 dB.

6 Sideband and Scheduling
=========================

6.1 Tones
---------

Each instance drives an active tone and a claim tone. Each is a valid bit, a
word and a guard. The word is F[47:16] of the point. The guard of a point is
max(GUARD_MIN, GUARD_BINS x floor(2^32 / D)), saturated to 32 bits, computed
from the settings in force in the cycle before the point's claim rises on
``m_tone_claim_valid``. A GUARD_MIN or GUARD_BINS write is in force from the
cycle after the one in which it is accepted, which is the cycle before its
write response (``s_axil_bvalid``) rises. A claim that rises in that first
cycle of the new value was raised in the cycle in which the write was
accepted, and it carries the guard of the old settings. A claim that rises in
any later cycle carries the guard of the new settings until the next write.
A write accepted while a claim is up applies to the next claim, so a point
keeps the guard of its claim on the sideband until its last sample. Each
GUARD_MIN or GUARD_BINS write holds back the next claim by up to 16 cycles
after it is in force, while the guards of the head points are formed again. A
claim that nothing else holds back rises at most 17 cycles after the cycle in
which the write is in force. Two tones conflict when the absolute difference
of their words is below the larger of their two guards. The active tone is
valid from the cycle in which the point's first sample enters the synthesizer
pipeline until its last ramp-down sample has left ``m_dac_data``. The active
word switches to the next point in the cycle in which that point's first
sample enters the synthesizer pipeline, nine cycles before it reaches
``m_dac_data``, so up to the last nine cycles of the previous point, which at
R = 16 include the end of its dwell, leave the DAC under the new word. A
neighbour cannot bring a conflicting tone to its own DAC in that time, because
its claim wins no earlier than SB_LAT cycles after the switch and its pipeline
adds nine more.

Every instance sees the others' outputs SB_LAT cycles late. The sideband
inputs are wired straight to the other instances' outputs. SB_LAT, which is 2
or more, counts the sending instance's output register and SB_LAT - 1 input
registers of the receiving instance, and no register may sit between
instances. A register on the wires with SB_LAT raised to match would make an
instance judge its claims a cycle early, so it could play a tone whose claim
lost.

6.2 Claim Rules
---------------

An instance claims a tone before it plays it. The rules are the following.

1. An instance raises its claim in cycle t with the candidate's word and
   guard, and evaluates it in cycle t + SB_LAT from the others' outputs as of
   cycle t.
2. The claim loses if another instance was active with a conflicting tone at
   t, or had a conflicting claim up at both t - 1 and t, or raised a
   conflicting claim at t and has the lower index.
3. A winning claim stays up until its tone is active, or until a RING_TAIL
   write takes its context's room. The active word rises in the same cycle as
   the claim falls, or earlier.
4. A claim that ends for any reason (lost and not urgent, withdrawn by an
   abort, withdrawn when a RING_TAIL write takes its context's room, dropped
   when the enable clears, or replaced by another context's claim) falls and
   stays low for at least one cycle before a new claim. The word and guard
   never change while the claim is up.
5. An urgent claim stays up. It records which conflicting claims were ahead
   of it at evaluation and wins once none of those is still up without
   interruption and no conflicting active tone is visible. A claim that falls
   and rises again is a new claim and is never ahead.

Claims are thus ordered by rise cycle and instance index, and a claim waits
only for older claims and for active tones, which always end. Two conflicting
tones are never active at once, and deferral never forms a cycle. When two
instances claim the same word in the same cycle, the lower index plays first.

The guard minimum must cover the spectral splatter of the ramps, because a
neighbour's tone just outside the guard can start or stop during a capture.
The following table gives, for each ramp length, the smallest GUARD_MIN at
which a full-scale neighbour that ramps on or off once anywhere in a capture
of D = 4,096 moves a -60 dB result by at most 0.05 dB (its leakage stays
below -104.8 dB). Both ramp edges in one capture need the larger value of
the last column.

======= ============ ========== ====================
R       GUARD_MIN    MHz        GUARD_MIN, two edges
======= ============ ========== ====================
16      0x43310000   472.4      0x53BB0000
32      0x29A50000   292.8      0x386D0000
64      0x1C230000   197.8      0x20D70000
128     0x106B0000   115.4      0x16240000
256     0x0B0B0000   77.6       0x0D2F0000
512     0x06920000   46.2       0x08840000
1024    0x03C40000   26.5       0x048D0000
======= ============ ========== ====================

GUARD_MIN resets to 0, so firmware must set it from this table before two
instances play at once.

6.3 Selection
-------------

A point may be selected only while the instance holds one of its eight
pipeline credits. A credit is taken when the point is handed to the
synthesizer and returned in the cycle after its record's last W beat is
accepted, or when the point is withdrawn by an abort. A context is backlogged
when it has a point ready, its ring has room for one more record beyond those
in flight, and it is not being aborted.

The next sweep of every context is prepared ahead of its start while the
sweep ahead of it runs, one preparation at a time over all contexts. A queued
sweep whose descriptor has been next in its queue for at least J = 1,051
cycles has its first point ready 7 to 10 cycles after its start. The J cycles
count from the later of the cycle in which the descriptor became next and the
first cycle in which the sweep ahead of it had a point ready. Any other sweep
has its first point ready at most J + 7 = 1,058 cycles after its start, and a
sweep started on an idle context at most 60 cycles after its start. The first
point of a list sweep also waits for its first list entry (section 11).

A context takes part in the selection from the 14th cycle of an unbroken run
of cycles in which it is backlogged, so that the tone of its point has been
compared with the sideband. The cycle in which a GUARD_MIN or GUARD_BINS
write comes in force (section 6.1) belongs to no run. A context that is
backlogged throughout therefore takes part again from 14 cycles after that
cycle, and writes that come in force 13 or fewer cycles apart keep every
context out of the selection. A claim that rises on ``m_tone_claim_valid`` in
cycle t is chosen from the contexts that take part in cycle t - 3, and its
context still takes part in cycle t - 1. A context that does not yet take
part is not passed over by a choice and holds it back only where the choice
would make a context urgent at once (below).

A first point takes part 13 cycles after it is ready, provided that its ring
has room and no guard write comes in force in between. For a linear sweep
this is at most 73 cycles after its start on an idle context, 20 to 23
cycles after the start of a queued sweep that meets the J condition, and at
most 1,071 cycles after the start of any other linear sweep. A list sweep
adds the wait for its first entry.

Selection is a smooth deficit-weighted round robin with a cost of one per
point. At each selection every backlogged context is credited its weight,
whether it takes part or not, and the selected context is charged the sum of
those weights. The candidate is the context with the largest deficit among
those that take part, the lowest index winning ties. A context that is not
backlogged when a point is handed to the synthesizer has its deficit reset to
zero. After the credit and the charge, deficits are clamped to plus or minus
twice the sum of the weights of the contexts that still have a sweep running
(STATUS[0] set) after the selection, backlogged or not. A sweep whose last
point is the one just selected therefore no longer counts. When the next sweep
of its context starts with that selection, the weight of the new sweep counts
instead. With all contexts backlogged and no conflicts, any window of 256
points serves each context within two points of 256 x w / W, where W is the
sum of the weights.

If the candidate's tone conflicts with a tone on the sideband, or its claim
loses, it is deferred and the next context that takes part and does not
conflict is claimed instead. A deferral is counted for the candidate and for
every other context that was passed over for a conflict while ranked ahead
of the selected one (a larger deficit, or an equal one and a lower index).
A context, the candidate included, is passed over only by a claim chosen
while it takes part, and only if it is backlogged in every cycle from the one
before that claim rises to the one before its point is handed to the
synthesizer. It need not take part at the handover, so a guard write in
between does not cancel the deferral. A context that returns to the backlog
while a claim is up, urgent or not, is therefore not passed over by that
claim. The point carries the deferred flag in its record.
A context becomes urgent after its head point has been deferred three times,
or at once when it is the candidate, conflicts, no other context that takes
part can run, and every backlogged context takes part in the three cycles
before the claim rises. The last condition keeps an urgent claim, which holds
the DAC idle, from being raised while a context that may be free has just
entered the backlog. The urgency and the deferral count belong to the head
point and are kept while the context is out of the backlog. An urgent context
is never passed over. Until it takes part again after a return to the
backlog, points of other contexts may be selected without passing it over.
The scheduler claims for the context with the largest deficit among the
urgent contexts and the contexts whose tones are free and whose claims have
not lost since the last selection, all of them taking part, and holds an
urgent claim until it wins. Every context that takes part and is ranked ahead
of the one claimed is therefore blocked and not yet urgent, so no point is
passed over for its conflict by more than three other points.

7 Registers
===========

7.1 Access Rules
----------------

Registers are 32 bits wide at 16-bit byte addresses. The slave handles one
write and one read at a time, and its write and read channels are
independent. AW and W may arrive in either order or in the same cycle. Writes
take effect in the order in which they are accepted. A write that receives
SLVERR has no effect at all. A write to an unmapped address or to a read-only
register receives SLVERR. A read of an unmapped address returns 0 with
SLVERR, and a read of a write-only register returns 0 with OKAY. Reserved
bits read 0 and are ignored on write, and so are address bits [1:0]. A write
to CAL_CTRL or LIM_CTRL that sets no action bit receives OKAY and has no
effect.

At the ports, the register block takes a read two cycles after the cycle in
which the slave has taken the read address. A write other than a submit or an
abort is accepted two cycles before its write response (``s_axil_bvalid``)
rises and is in force from the cycle after its acceptance. A counter clear
acts one cycle after its acceptance. A record's write response taken by the
master (``m_axi_bvalid`` and ``m_axi_bready`` high) in cycle Y moves
RING_HEAD and sets its interrupt bit and its error code in cycle Y + 1, and
counts in POINTS_DONE in cycle Y + 2. Every rule of this document that names
the cycle of an access or an event uses these cycles.

7.2 Global Registers
--------------------

The global registers are listed in the following table. Access RW* marks the
global settings, which can be written only while no point is in flight
(STATUS[0] low). A write to them at other times receives SLVERR. A point is
in flight from the cycle in which it is selected, so a write accepted in that
cycle receives SLVERR as well. It stays in flight until its record's write
response has been received, or until its record is dropped after a halt of
its ring. The registers see the end of a point's flight up to three cycles
after that response, so a write accepted in those three cycles may receive
either response.

======= ============ ====== ============ =====================================
Offset  Name         Access Reset        Fields
======= ============ ====== ============ =====================================
0x0000  ID           RO     0x544E5801   block identifier
0x0004  CTRL         RW     0            [0] enable
0x0008  STATUS       RO     0            [0] point in flight, [1] calibration
                                         load running, [2] limit load running,
                                         [5:4] instance index
0x000C  RAMP         RW*    4            [3:0] log2 R, 4 to 10, at most
                                         log2 of every accepted settle
0x0010  LATENCY      RW*    0            [9:0] LAT in samples
0x0014  GUARD_MIN    RW*    0            [31:0] guard minimum
0x0018  GUARD_BINS   RW*    8            [7:0] guard in window bins
0x0020  IRQ_STATUS   W1C    0            [7:0] done, [15:8] error, [16]
                                         calibration load done, [17]
                                         calibration load error, [18] limit
                                         load done, [19] limit load error
0x0024  IRQ_ENABLE   RW     0            same bits as IRQ_STATUS
0x0040  CAL_ADDR_LO  RW     0            [31:4] table address, 16-byte aligned
0x0044  CAL_ADDR_HI  RW     0            address bits above 31
0x0048  CAL_F0_LO    RW     0            f0 [31:0]
0x004C  CAL_F0_HI    RW     0            [15:0] f0 [47:32]
0x0050  CAL_STEP_LO  RW     0            step [31:0]
0x0054  CAL_STEP_HI  RW     0            [15:0] step [47:32]
0x0058  CAL_POINTS   RW     0            [10:0] grid points, 2 to 1024
0x005C  CAL_CTRL     WO     0            [0] load, [1] swap
0x0060  CAL_STATUS   RO     0            [0] active bank, [2:1] bank valid,
                                         [3] load running, [5:4] bank in use
0x0080  LIM_ADDR_LO  RW     0            [31:4] line address, 16-byte aligned
0x0084  LIM_ADDR_HI  RW     0            address bits above 31
0x0088  LIM_CTRL     WO     0            [3:0] line, [8] load
0x008C  LIM_STATUS   RO     0            [15:0] line valid, [16] load running,
                                         [17] last load failed
0x0090  LIM_INUSE    RO     0            [15:0] line in use
======= ============ ====== ============ =====================================

CTRL[0] can be written at any time. While it is low no new point is
selected, a claim that has not won falls, and points already handed to the
synthesizer complete. The enable does not hold back descriptors, and a context
without a running sweep starts its oldest queued descriptor (STATUS[0] rises)
whether or not the enable is set. A RAMP write whose field [3:0] is outside 4
to 10 receives SLVERR.

A RAMP write is also refused with SLVERR while any accepted descriptor, queued
or running, in any context has a settle S below the new R. A descriptor
counts from the OKAY response of its submit until its sweep ends by the
selection of its last point, an abort or an error. A selected point is in
flight, so every RAMP write is refused until its record is written. The
submit check of section 8.2 compares S with R as it
is at the submit. Together the two rules ensure that no point is ever played
with S below R. Lowering R is refused only while a point is in flight.

A GUARD_MIN or GUARD_BINS write is in force from the cycle before its write
response rises. A claim raised in the cycle in which the write is accepted
still carries the guard of the old settings (section 6.1).

The interrupt output is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. IRQ_STATUS bits are cleared by writing 1. An event in the same
cycle as the clear of its bit leaves the bit set. Done bit c is set when a
sweep of context c with its interrupt bit ends normally, that is when its last
record receives OKAY, also when an abort cut that last point. An abort that
withdraws the last point of a sweep sets no done bit. Error bit c is set by a
list entry error, a list read error or a record write error of context c. A
rejected submit does not raise it.

7.3 Context Registers
---------------------

The registers of context c sit at 0x1000 + 0x100 x c plus the offsets listed
in the following table.

======= ============== ====== ========== ====================================
Offset  Name           Access Reset      Fields
======= ============== ====== ========== ====================================
0x00    DESC0 to DESC7 RW     0          descriptor staging, DESC7 submits
0x20    RING_BASE_LO   RW     0          [31:6] ring base, 64-byte aligned
0x24    RING_BASE_HI   RW     0          base bits above 31
0x28    RING_SIZE      RW     4          [4:0] log2 ring size, 4 to 16
0x2C    RING_HEAD      RO     0          [15:0] next record index written
0x30    RING_TAIL      RW     0          [15:0] next record index read
0x34    CTRL           WO     0          [0] abort
0x38    STATUS         RO/W   0          [0] sweep running, [3:1] queued
                                         descriptors, [4] halted, [15:8]
                                         last error code
0x40    POINTS_DONE    RO/W   0          records written with OKAY
0x44    DEFERRALS      RO/W   0          deferral events
0x48    OVERFLOWS      RO/W   0          head points without ring room
0x4C    WORST_MARGIN   RO/W   0x7FFFF    smallest margin, sign-extended
======= ============== ====== ========== ====================================

WORST_MARGIN takes the smallest channel margin of every limited point of
the context that is not aborted, when the point's values are computed and
before its record is written. A record that later receives an error
response, or is not written after a halt, therefore still counts.

A write to RING_BASE_LO, RING_BASE_HI or RING_SIZE is accepted only while
the context is idle, with no descriptor queued, no sweep running and no point
of the context in flight. At other times it receives SLVERR. An accepted write
to any of the three sets head and tail to 0 and clears the halted state. A
RING_SIZE value outside 4 to 16 receives SLVERR, and so does a RING_TAIL value
not below the ring size.

A write of any value to STATUS clears the error code. A write of any value to
a counter clears it, to 0 for the counters and to 0x7FFFF for WORST_MARGIN.
An event in the same cycle as the clear is counted after the clear, so no
event is lost. Counters wrap at 2^32. A read returns the register as it was
in the cycle in which the read was taken, and an update in that same cycle
appears in the next read.

Writing 1 to CTRL[0] aborts the context (section 9). An abort of an idle
context has no effect and receives OKAY.

7.4 Calibration and Limit Loads
-------------------------------

Writing CAL_CTRL[0] starts a load of the table at CAL_ADDR into the inactive
bank, with the grid of CAL_F0, CAL_STEP and CAL_POINTS. The load is refused
with SLVERR while a calibration load is running, while the inactive bank is in
use (a running sweep is bound to it from its start, or a point bound to it
while it was valid holds its pipeline credit), when CAL_POINTS is outside 2 to
1024, or when the step is zero. At load start the bank becomes invalid. When
the last beat has been read the bank becomes valid and IRQ_STATUS[16] is set.
A read error leaves the bank invalid and sets IRQ_STATUS[17]. Writing
CAL_CTRL[1] makes the inactive bank the active one. A swap is refused with
SLVERR while a load is running, and a write that sets both bits is refused. A
swap never changes a sweep that has started.

Writing LIM_CTRL[8] loads line LIM_CTRL[3:0] from LIM_ADDR. The load is
refused with SLVERR while a limit load is running or while the line is in use.
A line is in use while an accepted descriptor, queued or running, names it
with its limit enabled, or while a point limited by it holds its pipeline
credit. A line becomes invalid at its load start and valid when the load
completes (IRQ_STATUS[18]), at most 18 cycles after its last beat is taken. A
read error leaves it invalid and sets IRQ_STATUS[19] and LIM_STATUS[17].

8 Descriptors
=============

8.1 Layout
----------

A descriptor is eight words written to DESC0 to DESC7 of a context. The write
to DESC7 stores its word and submits all eight, also when the submit is then
rejected. The staging words keep their values after a submit. The fields are
listed in the following table.

====== ======= ================================================================
Word   Bits    Field
====== ======= ================================================================
DESC0  [1:0]   kind: 0 RL, 1 NEXT
DESC0  [4:2]   standard: 0 none, 1 open, 2 short, 3 load, 4 through
DESC0  [11:8]  receive mask, one bit per pair
DESC0  [12]    list mode
DESC0  [13]    interrupt on completion
DESC0  [14]    limit enable
DESC0  [19:16] limit line
DESC0  [27:24] weight, 1 to 15
DESC1  [15:0]  start phase, 1/65536 turn
DESC1  [31:16] points (linear) or list entries (list mode)
DESC2  [31:0]  f_start [31:0], or list address [31:0] in list mode
DESC3  [15:0]  f_start [47:32], or list address bits above 31 (AXI_ADDR_W - 32 bits)
DESC4  [31:0]  f_stop [31:0]
DESC5  [15:0]  f_stop [47:32]
DESC6  [20:0]  dwell D, 256 to 1,048,576 samples
DESC7  [20:0]  settle S, max(64, R) to 1,048,576 samples
====== ======= ================================================================

In list mode the bits of DESC3 above the list address are ignored.

8.2 Checks
----------

A submit is checked in the order of the following table, and the first
failing check gives the error code. A rejected submit receives SLVERR, leaves
its code in STATUS[15:8] and queues nothing. An accepted submit receives OKAY
and enters the context's queue, which holds four descriptors besides the
running sweep.

==== ==================== ===================================================
Code Name                 Condition
==== ==================== ===================================================
1    queue full           four descriptors already queued
2    kind                 kind above 1
3    standard             standard above 4
4    points               points or list entries equal to 0
5    dwell                D outside 256 to 1,048,576
6    settle               S outside max(64, R) to 1,048,576
7    weight               weight equal to 0
8    frequency            linear mode, f_start or f_stop above 800 MHz
9    list alignment       list mode, list address not 16-byte aligned
10   mask                 RL with a mask other than the own pair, or NEXT with
                          an empty mask or one that includes the own pair
11   limit line           limit enabled and the line loading or not valid
12   list entry           a list entry above 800 MHz (at run time)
13   list read            a read error on the list (at run time)
14   record write         an error response on a record write (at run time),
                          or a submit while the ring is halted
==== ==================== ===================================================

800 MHz is the tuning word 0x71C71C71C71C, floor(2^48 x 800 / 1800).

8.3 Sweeps
----------

A linear sweep of P points has the tuning words
f_i = f_start + s x floor(i x abs(f_stop - f_start) / (P - 1)) for i from 0 to
P - 1, where s is the sign of f_stop - f_start, so the last point is exactly
f_stop. A sweep with P = 1 has one point at f_start. A sweep may descend.

A list sweep reads P 64-bit entries from the list address, with the tuning
word in bits [47:0] of each little-endian entry and bits [63:48] ignored. An
entry above 800 MHz or a read error ends the sweep when that entry would
become the next point, after every earlier entry has been selected, so the
number of records never depends on memory timing. The next queued descriptor
starts in the cycle in which that entry would have become the next point
(section 5.3), and the error code is then set and the error interrupt raised.

A context runs its descriptors in submission order. A descriptor submitted to
an idle context (STATUS[3:0] = 0) starts, that is leaves the queue and binds
its calibration bank (section 5.3), 1 to 1,147 cycles after the cycle in
which the write response of its DESC7 write rises. The bound holds for linear
and list sweeps and while calibration and limit loads run. It covers one
preparation (section 6.3) of each of the seven other contexts, one
preparation of a context with a running sweep that is served ahead of it, and
the grid reciprocal m (section 5.3) of one accepted calibration load ahead of
each of these and of its own preparation. A list sweep reads its first
entries after its start, so list reads delay its first point but not its
start.

The point index counts from 0 within each sweep. The last flag marks the
record of point P - 1 of a sweep, also when that point is cut by an abort. A
sweep ended early by an abort or an error has no other record with the last
flag.

9 Abort
=======

Writing CTRL[0] of context c discards every queued descriptor of c and its
running sweep. A point of c that has been claimed but not handed to the
synthesizer, or handed over but not started, is withdrawn. It produces no
record, consumes no sequence number and returns its credits. A point of c
that is playing and whose dwell has not finished at the DAC is cut short. It
ramps down over R samples from where it stands and still produces a record
with the aborted flag and zero channel values. Points of c whose dwell had
finished at the DAC complete normally, even while their capture is still up
to LAT behind. Descriptors submitted after the abort are queued normally,
unless the context is halted (section 10.3).
Other contexts are not touched.

An abort whose write response arrives more than 16 cycles before a point's
first sample leaves the DAC withdraws that point. Closer to the start, the
point may be cut instead, and it then writes an aborted record. An abort whose
write response arrives more than 16 cycles before the point's last dwell
sample leaves the DAC cuts a playing point. One whose response arrives after
that sample has left the DAC never cuts it. In between, either outcome is
allowed.

10 Records and Rings
====================

10.1 Record Layout
------------------

Each point produces one 64-byte record, written as one INCR burst of four
16-byte beats (AWLEN 3, AWSIZE 4). Byte 0 of the record is WDATA[7:0] of the
first beat. The header occupies bytes 0 to 15, as listed in the following
table.

======== ====== ==============================================================
Bytes    Bits   Field
======== ====== ==============================================================
0 to 3   32     sequence number
4 to 9   48     tuning word F
10 to 11 16     point index within the sweep
12       [2:0]  context
13       [1:0]  kind
13       [6:4]  standard
14 to 15 16     point flags
======== ====== ==============================================================

Bytes 16 + 8 x ch to 23 + 8 x ch hold the entry of channel ch, for ch from 0
to 4. Bytes 56 to 63 and every header bit not listed are zero. A channel entry
is a 64-bit little-endian word with the fields listed in the following table.

======= ===========================================================
Bits    Field
======= ===========================================================
[19:0]  magnitude, signed, 1/1024 dB
[35:20] phase, unsigned, 1/65536 turn
[55:36] margin, signed, 1/1024 dB
[63:56] channel flags
======= ===========================================================

The channel flags are listed in the following table.

=== ============= ==========================================================
Bit Flag          Meaning
=== ============= ==========================================================
0   overrange     ADC overrange on the channel's stream during the capture
1   deferred      the point was deferred at least once
2   aborted       the point was cut by an abort
3   no limit      the channel has no margin
4   clamped       the channel is corrected and its calibration grid position
                  was clamped
5   uncorrected   a channel to be corrected had no valid calibration bank
6   zero          numerator or denominator was zero
=== ============= ==========================================================

The point flags in the header are listed in the following table.

=== ============= ==========================================================
Bit Flag          Meaning
=== ============= ==========================================================
0   deferred      the point was deferred at least once
1   aborted       the point was cut by an abort
2   last          the last point of its sweep
3   clamped       a corrected channel of the point was clamped
4   uncorrected   some channel of the point is uncorrected
=== ============= ==========================================================

An aborted point has magnitude, phase and margin 0 on every channel, and of
the channel flags only aborted, no-limit and deferred, and of the point flags
only deferred, aborted and last.

10.2 Sequence Numbers
---------------------

Each context numbers its records from 0 after reset, without gaps or repeats.
A number is assigned when the record is assembled, so withdrawn points never
consume one. Points of a context are written in selection order, so its
records appear in sequence order.

10.3 Rings
----------

A ring of 2^RING_SIZE records starts at its 64-byte aligned base. The
record of ring index h is written at base + 64 h. RING_HEAD is the index of
the next record the hardware will complete and advances by one, modulo the
size, on every OKAY response, in order. RING_TAIL is written by firmware with
the index of the next record it will read. The ring is full when
(head + 1) mod size = tail, so it holds at most size - 1 records. A context
whose ring has no room for another point beyond those in flight is not
selected, and every other context keeps running. A RING_TAIL write may move
the tail either way. A write that leaves less room applies to the selection
from the first cycle in which RING_TAIL reads back the new value, so no
context is selected in that cycle on the room of the old tail. Room that a
write adds can be used from the cycle after. A write that puts the tail on
the slot just past the head, and reads back in the cycle in which the head
moves onto that slot because the record at the head is answered, leaves the
ring empty in that cycle. It takes no room away, and the room of the old tail
stays offered in that cycle. Each head point that is ready while CTRL[0] is
set and its ring has no room for it beyond the points in flight is counted
once in OVERFLOWS, whether or not it would have been selected. A halted ring
counts none.

An error response on a record write halts the context: STATUS[4] is set, the
head stays at the failed record, the error code is 14, the error interrupt is
raised, the queue and running sweep are discarded as by an abort, and
records of the context that reach the writer afterwards are not written,
although each still consumes its sequence number. Records that the writer
took before the error response, at most twelve beyond the failed one, are
still written in sequence order. Their OKAY responses count in POINTS_DONE
and leave the head at the failed record. A write of the ring base or
size restarts the ring. Until then a submit to the context is rejected with
code 14.

Up to four record bursts are outstanding. All record writes use AWID 0, with
WSTRB all ones. Every request of the master has AWCACHE and ARCACHE 0b0011
and AWPROT and ARPROT 0.

11 Memory Reads
===============

The master reads frequency lists, calibration tables and limit lines. List
reads are single 16-byte beats (ARLEN 0) with ARID 1 and go first.
Calibration loads (ARID 2) and limit loads (ARID 3) use INCR bursts of at
most 16 beats that never cross a 4 KB boundary. Read beats with an ID that
has no request outstanding are accepted and dropped.

A calibration table holds 64 bytes per grid point, point k at
CAL_ADDR + 64 k. Term t of a point is bits [64t +: 38] of its 512 bits, with
the real mantissa in bits [15:0], the imaginary mantissa in [31:16] and the
exponent in [37:32]. A limit line is 128 little-endian 32-bit words at
LIM_ADDR, breakpoint g in word g, value in bits [19:0] as a signed number of
1/1024 dB.

12 Where Requests Meet
======================

The outcome wherever two requests can meet on one address or resource is
listed in the following table.

========================================= =====================================
Requests                                  Outcome
========================================= =====================================
abort and submit on one context           serialized by the register port in
                                          acceptance order
tail write and head update                both take effect. Room that the
                                          tail write removes is withheld from
                                          the first cycle in which RING_TAIL
                                          reads back the new value, and room
                                          it adds is offered from the cycle
                                          after (section 10.3)
status or counter read and an update      the read returns the earlier value
counter clear and an event                the event is counted after the clear
error code clear (STATUS write) and an    the code of the error stays
error of the context
interrupt clear and an event              the bit stays set
global-setting write while points fly     SLVERR, no effect
RAMP write and a submit                   serialized by the register port in
                                          acceptance order. A later submit is
                                          checked against the new R, a later
                                          RAMP write against the new settle
RAMP write and a sweep start              no effect on the outcome, because the
                                          descriptor counts while queued and
                                          while running
submit to a full queue in the cycle in    refused with code 1
which that queue's next sweep starts
RAMP write and an abort                   serialized. After the abort's
                                          response the discarded descriptors
                                          no longer count
calibration swap and a running load       SLVERR, no effect
calibration load and a bank in use        SLVERR, no effect
calibration swap and a sweep start in     the sweep binds to the bank active
one cycle, also a queued sweep that       before the swap, which applies
starts at the last selection ahead of it  from the next cycle
calibration load and a sweep start        both proceed. The load fills the
                                          inactive bank, and the sweep binds
                                          to the active one
swap, then load, while a started sweep    the load receives SLVERR, and the
waits for its first point                 sweep keeps the bank it started
                                          with
global-setting write and a selection in   SLVERR, no effect
one cycle
guard setting write and a claim raised    the claim carries the guard of the
in the cycle the write is accepted        old settings (section 6.1)
limit load and a submit naming the line   the first accepted wins. The submit
                                          is then rejected with code 11, or the
                                          load with SLVERR
ring base or size write and a busy        SLVERR, no effect
context
abort and the end of a point's dwell      section 9
list, calibration and limit reads         list reads first
a context that starts to take part in     the order is free. A context that
the selection near the choice of the      takes part in cycle t - 3 is ranked
next claim (section 6.3)                  for the claim that rises in cycle t.
                                          A context that starts to take part
                                          later is ranked from the next choice
                                          on, and the claim in cycle t may go
                                          to a context of lower rank
points of different contexts              written in the order played
claims of two instances in one cycle      the lower instance index wins
========================================= =====================================

13 Performance
==============

The figures the design must meet are listed in the following table. The
README gives the measured figures and the make targets that measured them.

=================== ===========================================================
Quantity            Requirement
=================== ===========================================================
accuracy            0.02 dB and 0.1 degree against a double-precision
                    demodulation of the same ADC samples, tones down to
                    -70 dBFS, D = 4,096
synthesizer SFDR    84 dBc at 16 frequencies across the sweep
isolation           a tone of another instance eight bins away moves a -60 dB
                    result by at most 0.05 dB
bit identity        a context's records are identical alone or interleaved
                    with seven others, given a plant impulse response shorter
                    than the settle time
fairness            within two points of the weighted share over any 256
                    points with all contexts backlogged
deferral            no point deferred for more than three points
back end            one point every 64 cycles
=================== ===========================================================

14 Distance-to-Fault Engine
===========================

14.1 Design
-----------

The distance-to-fault engine ``tnx_dtf`` turns one swept return-loss
measurement into a reflection profile along the cable. It reads N complex
reflection coefficients taken at uniformly spaced frequencies from memory,
applies a window, evaluates the inverse chirp-Z transform at M distance bins
of any start and spacing, and writes one entry per bin back to memory. It is
a block of its own. It needs no measurement engine instance and shares no
port or state with one, but its input entry is the channel entry of the
engine's record (section 10.1), so firmware can point it at one channel of a
result ring.

Firmware stages a job in registers and submits it. Jobs run one at a time in
submit order, and one more can wait behind the running job. The engine needs
no knowledge of distance, because firmware derives the four chirp words of
section 14.4 from the velocity factor, the frequency grid and the distance span.

14.2 Clock and Reset
--------------------

The engine has one clock, ``clk``, nominally 450 MHz, and one synchronous
active-low reset ``rst_n`` covering the whole block. There is no other clock
domain. From the first clock edge at which ``rst_n`` is low until it rises,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready`` and ``irq`` are low.
Reset discards the running and the waiting job and every outstanding AXI4
transaction, so the interconnect must be reset with the engine. After reset
every register holds its reset value, no job runs or waits, and the result
registers read as after reset (end code 0). The first transfer may be
presented in the first cycle after ``rst_n`` rises.

14.3 Ports
----------

The ports of ``tnx_dtf`` are listed in the following table. The AXI4 address
width is the parameter ``AXI_ADDR_W`` (default 40, at least 33). The base
address registers hold 40 bits, so with ``AXI_ADDR_W`` above 40 the address
bits above 39 are reached only through the carry of an entry's offset.

=============================== ====== =====================================
Port                            Dir    Description
=============================== ====== =====================================
clk                             in     clock
rst_n                           in     synchronous reset, active low
s_axil_aw/w/b/ar/r              slave  AXI4-Lite, 12-bit address, 32-bit data
m_axi_aw/w/b/ar/r               master AXI4, 128-bit data, 4-bit ID
irq                             out    level interrupt
=============================== ====== =====================================

The AXI4-Lite port has the signals of the engine's port (section 3) with a
12-bit ``s_axil_awaddr`` and ``s_axil_araddr``. ``AWPROT``, ``ARPROT`` and
``WSTRB`` are ignored, so every register write is a whole-word write. The
AXI4 master has ``awvalid``, ``awready``, ``awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awcache``, ``awprot``, ``wvalid``, ``wready``,
``wdata``, ``wstrb``, ``wlast``, ``bvalid``, ``bready``, ``bid``, ``bresp``,
``arvalid``, ``arready``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arcache``, ``arprot``, ``rvalid``, ``rready``, ``rid``,
``rdata``, ``rresp`` and ``rlast``, with the widths of the engine's master.
Every request carries ID 0, INCR bursts, cache 0b0011 and protection 0b000.
``bid`` and ``rid`` are ignored.

14.4 Transform
--------------

14.4.1 Definition
~~~~~~~~~~~~~~~~~

The job reads input entries E_k for k = 0 to N - 1 (section 14.6.1). Each
entry is the engine's 64-bit channel entry: a signed magnitude code c_k in
[19:0] in 1/1024 dB, an unsigned phase code p_k in [35:20] in 1/65536 turn
and flags in [63:56]. Bits [55:36] are ignored. The reflection coefficient is

G_k = 10^(c_k / 20480) x exp(j 2 pi p_k / 65536)

with two exceptions. An entry with any flag set in the job's flag mask is
substituted. Its G_k is 0, and it counts in RESULT_SUBST. An entry that is
not substituted and has c_k above 6144 (+6 dB, full scale of the transform
input) is clipped. Its c_k is taken as 6144, and it counts in RESULT_CLIP.

The window w_k is evaluated at u_k = 2 (k + 1) / (N + 1) - 1, which runs
symmetrically inside (-1, 1), so no window value is zero and a window is
defined for every N from 2. The windows are listed in the following table,
where I0 is the modified Bessel function of the first kind of order zero.

====== ================== ==========================================
Code   Window             w_k
====== ================== ==========================================
0      rectangular        1
1      Hann               cos^2(pi u_k / 2)
2      Kaiser, beta 6     I0(6 sqrt(1 - u_k^2)) / I0(6)
3      Kaiser, beta 13    I0(13 sqrt(1 - u_k^2)) / I0(13)
====== ================== ==========================================

The chirp words are fractions of a turn: a = CHIRP_A / 2^32, g0 = PHASE_G0 /
2^32 and g1 = PHASE_G1 / 2^32 are unsigned, and b = CHIRP_B / 2^32 is signed
two's complement, so b lies in [-1/2, 1/2). The sign of b matters because
b k^2 / 2 is not periodic in b with period 1. The profile bin m, for m = 0 to
M - 1, is

X_m = exp(j 2 pi (g0 + g1 m)) x sum over k of w_k G_k exp(j 2 pi (a k + b k m))

With f_k = f0 + k df the frequency of entry k and tau_m = tau0 + m dtau the
round-trip delay of bin m, firmware sets a = df tau0, b = df dtau, g0 = f0
tau0 and g1 = f0 dtau, each reduced to the word's range, and X_m is then the
inverse transform of the windowed coefficients at delay tau_m.

The window sum is W = sum over k of w_k, over every entry including the
substituted ones.

14.4.2 Output Values
~~~~~~~~~~~~~~~~~~~~

Bin m is a zero result when the engine's value of X_m is exactly zero, as it
is when every entry is substituted. For any other bin the magnitude code is

mag_m = sat(round(1024 x 20 log10(abs(X_m) / W)) + LOSS_START + m x LOSS_STEP)

where sat limits the sum to [-524287, 524287], and the phase code is
round(65536 x arg(X_m) / (2 pi)) mod 65536. A zero result has magnitude code
-524288, phase code 0, the zero flag, and never the threshold flag. A single
lossless reflection of magnitude r that falls exactly on a bin reads 20 log10
r there.

The threshold flag of a bin is set when the bin is not a zero result and
mag_m is at least THRESHOLD (signed compare). The peak bin is the bin with the
largest mag_m, the lowest such bin where several share the largest code, and
zero results take part with -524288. The first bin is the lowest bin with the
threshold flag, or none.

14.4.3 Accuracy
~~~~~~~~~~~~~~~

The engine computes the transform in fixed point with block floating point,
so its codes differ from the exact values of section 14.4.2 within the
following limits. They are set against a double-precision evaluation of
section 14.4.1 from the same entries with the window from its formula. The
reference level is P = sum over k of w_k abs(G_k), the largest value that any
abs(X_m) can take.

- Every bin with abs(X_m) at least P / 100 (within 40 dB of P) has mag_m within
  0.05 dB (51 codes) and its phase within 0.3 degree of the reference.
- Every bin has a complex error abs(X'_m - X_m) of at most 10^(-85/20) P +
  1.05e-4 abs(X_m), where X'_m is rebuilt from the output codes as W x
  10^((mag_m - loss_m) / 20480) x exp(j 2 pi phase_m / 65536) and loss_m =
  LOSS_START + m x LOSS_STEP. The second term is the rounding of the output
  codes themselves (half a code in magnitude and in phase).
- When the largest reference magnitude over the M bins is within 40 dB of P,
  the reference code (section 14.4.2, before rounding, with the loss
  compensation) at the reported peak bin is within 0.05 dB of the largest
  reference code.
  Below that band the bins are bounded only by the error floor above, and
  the peak may be any bin whose code is the largest.
- A bin is decided when its reference code, taken before rounding and
  saturated to [-524287, 524287], is more than 51 codes from THRESHOLD, and
  every value v within its complex error limit (abs(v - X_m) at most
  10^(-85/20) P + 1.05e-4 abs(X_m)) gets the same threshold flag. The flag of
  a value is that of section 14.4.2 with abs(v) in place of abs(X_m), after
  the rounding, loss compensation and saturation of mag_m, and a value of
  zero is a zero result and never has the flag. The code rises with abs(v),
  so the values of the smallest and the largest magnitude within the limit
  decide. A bin whose limit reaches zero, as that of every bin more than 85
  dB below P does, is therefore decided only when no value within the limit
  has the flag. A decided bin has the threshold flag of the reference. The
  reported first bin is the first bin of the reference when every bin up to
  the lower of the two is decided, with a first bin of none counted as M.

14.5 Registers
--------------

14.5.1 Access Rules
~~~~~~~~~~~~~~~~~~~

Registers are 32 bits wide at 12-bit byte addresses. The slave handles one
write and one read at a time, and its write and read channels are
independent. AW and W may arrive in either order or in the same cycle, and
writes take effect in the order in which they are accepted. A read returns
the register values of the cycle in which its address is accepted. A write
that receives SLVERR has no effect, except that a refused submit sets
SUBMIT_ERR and that the abort of a CTRL write that also submits takes effect
(section 14.8). A write to an unmapped address or to a read-only register
receives SLVERR. A read of an unmapped address returns 0 with SLVERR, and a
read of CTRL returns 0 with OKAY. Bits outside a register's fields read 0
and are ignored on write, and so are address bits [1:0]. Signed fields read
as stored, with zeros above the field.

14.5.2 Register Map
~~~~~~~~~~~~~~~~~~~

The registers are listed in the following table. The staging registers
(0x040 to 0x084) can be written at any time, also while a job runs. A submit
copies them, so later writes never change a submitted job.

======= =============== ====== =========== ===================================
Offset  Name            Access Reset       Fields
======= =============== ====== =========== ===================================
0x000   ID              RO     0x54444601  block identifier
0x004   CTRL            WO     0           [0] submit, [1] abort
0x008   STATUS          RO     0           [0] running, [1] waiting, [6:4]
                                           pass of the running job
0x00C   SUBMIT_ERR      RO     0           [3:0] code of the last submit
0x010   IRQ_STATUS      W1C    0           [0] done, [1] error, [2] aborted
0x014   IRQ_ENABLE      RW     0           same bits as IRQ_STATUS
0x018   JOB_COUNT       RO     0           [15:0] submits accepted, mod 2^16
0x040   IN_ADDR_LO      RW     0           [31:0] input address bits 31:0
0x044   IN_ADDR_HI      RW     0           [7:0] input address bits 39:32
0x048   IN_STRIDE       RW     8           [12:0] entry stride in bytes
0x04C   IN_RING         RW     0           [4:0] log2 ring size in entries,
                                           0 for no wrap
0x050   IN_START        RW     0           [15:0] start index
0x054   IN_COUNT        RW     2           [11:0] N
0x058   IN_MASK         RW     0           [7:0] flag mask
0x05C   JOB_CTRL        RW     0           [2:0] window, [8] interrupt on
                                           done
0x060   CHIRP_A         RW     0           [31:0] a
0x064   CHIRP_B         RW     0           [31:0] b, signed
0x068   PHASE_G0        RW     0           [31:0] g0
0x06C   PHASE_G1        RW     0           [31:0] g1
0x070   OUT_ADDR_LO     RW     0           [31:0] output address bits 31:0
0x074   OUT_ADDR_HI     RW     0           [7:0] output address bits 39:32
0x078   OUT_COUNT       RW     1           [11:0] M
0x07C   LOSS_START      RW     0           [19:0] signed, 1/1024 dB
0x080   LOSS_STEP       RW     0           [15:0] signed, 1/1024 dB per bin
0x084   THRESHOLD       RW     0           [19:0] signed, 1/1024 dB
0x0C0   RESULT_CODE     RO     0           [2:0] end code, [31:16] job number
0x0C4   RESULT_PEAK     RO     0           [10:0] peak bin
0x0C8   RESULT_PEAK_MAG RO     0           [19:0] peak magnitude code, signed
0x0CC   RESULT_FIRST    RO     0           [10:0] first bin, [31] none
0x0D0   RESULT_SUBST    RO     0           [11:0] entries substituted
0x0D4   RESULT_CLIP     RO     0           [11:0] entries clipped
0x0D8   RESULT_WRITTEN  RO     0           [11:0] entries written
0x0DC   RESULT_CYCLES   RO     0           [31:0] cycles between start and end
======= =============== ====== =========== ===================================

Address bits above ``AXI_ADDR_W`` - 1 in
IN_ADDR_HI and OUT_ADDR_HI are stored and read back but not driven.

STATUS[6:4] gives the pass of the running job as listed in the following
table. It reads 0 while no job runs.

==== ====================================================================
Pass Meaning
==== ====================================================================
0    no job running
1    kernel transform and input load, until both have finished
2    forward transform of the input
3    product and inverse transform
4    output, until the last bin has been read from its buffer
5    ending: after the output pass the write side issues its remaining
     bursts and waits for their responses, and after an error or an abort
     the job waits for its outstanding responses
==== ====================================================================

Passes run in the order of the table and may be skipped by an abort or an
error, which go to pass 5 at once.

14.6 Jobs
---------

14.6.1 Staged Fields and Checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job reads its N entries from the input address. With IN_RING = r from 1 to
16 the input is a ring of R = 2^r entries, and entry k is read at

IN_ADDR + ((IN_START + k) mod R) x IN_STRIDE

With IN_RING = 0 there is no wrap and entry k is read at IN_ADDR + (IN_START +
k) x IN_STRIDE. Addresses are taken modulo 2^AXI_ADDR_W. Output entry m is
written at OUT_ADDR + 8 m. The output entry layout is that of the input entry:
the magnitude code in [19:0], the phase code in [35:20], zero in [55:36], and
flags in [63:56], with bit 56 the threshold flag and bit 57 the zero flag.

A write to CTRL with bit 0 set submits the staged job. The submit is checked
in the cycle in which its write is accepted, and it is refused with SLVERR
when any check of the following table fails. SUBMIT_ERR takes the lowest code
that applies, or 0 for an accepted submit. A refused submit queues nothing and
does not change JOB_COUNT.

==== =========================== ===============================================
Code Check                       Refused when
==== =========================== ===============================================
1    queue full                  a job runs and another waits
2    abort                       the same write sets CTRL[1]
3    N                           IN_COUNT outside 2 to 2,048
4    M                           OUT_COUNT outside 1 to 2,048
5    input alignment             IN_ADDR_LO[2:0] not zero
6    output alignment            OUT_ADDR_LO[7:0] not zero
7    stride                      IN_STRIDE outside 8 to 4,096 or not a
                                 multiple of 8
8    ring size                   IN_RING above 16
9    start index                 IN_RING not zero and IN_START at least 2^IN_RING
10   window                      JOB_CTRL[2:0] above 3
==== =========================== ===============================================

An accepted submit takes job number JOB_COUNT, after which JOB_COUNT
increments. The transform length is L, the smallest power of two at least N +
M - 1 and at least 64, so L runs from 64 to 4,096.

14.6.2 Start, End and Results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An accepted submit while no job runs starts its job, which then shows in
STATUS[0]. A job submitted while none runs starts 34 cycles after the cycle
in which the slave has taken the address and data of its submit. A submit
while a job runs makes its job wait (STATUS[1]), and the waiting job starts
when the running one ends. A job starts at most 64 cycles after the OKAY
response of its submit, or after the end of the job before it.

A job ends in one of the codes listed in the following table.

==== =========== =============================================================
Code End         Cause
==== =========== =============================================================
0    none        no job has ended since reset
1    done        every output entry was written with an OKAY response
2    aborted     an abort ended the job
3    read error  an input read received SLVERR or DECERR
4    write error an output write received SLVERR or DECERR
==== =========== =============================================================

In the cycle in which a job ends, STATUS[0] falls (unless the waiting job
starts in the same cycle, in which case STATUS[1] falls), the result
registers take the ended job's values, and IRQ_STATUS sets the bit of the end.
The results are then held until the next job ends. A job ends at most 64
cycles after the later of its last write response, its last read response and
the cause of its end.

The result registers are listed in section 14.5.2. RESULT_CODE holds the end
code and the job number. RESULT_WRITTEN counts the entries of the job's bursts
that received OKAY, so it is M for a done job. RESULT_CYCLES counts the cycles
after the job's start cycle and before its end cycle. For a done job
RESULT_PEAK, RESULT_PEAK_MAG and RESULT_FIRST give the peak bin, its magnitude
code and the first bin (section 14.4.2), and RESULT_SUBST and RESULT_CLIP the
counts of section 14.4.1. For any other end the peak fields read 0 and
RESULT_FIRST reads none (bit 31 set, bin 0). For a write error RESULT_SUBST
and RESULT_CLIP hold the full counts. For an abort or a read error they hold
the counts of the entries prepared before the end, which depend on timing and
never exceed the full counts.

14.6.3 Abort
~~~~~~~~~~~~

A write to CTRL with bit 1 set aborts. The running job issues no new AXI4
request, sends the W beats of bursts whose AW was accepted, waits for every
outstanding response, and ends with the aborted code. The waiting job is
discarded. It never starts, produces no result and raises no interrupt, but
its job number stays used. An abort accepted before the running job ends
always ends it with the aborted code, even when every entry has already been
written. A waiting job runs from the cycle in which the job before it ends,
so an abort after that cycle ends it. An abort while no job runs has no
effect. An abort
is answered OKAY. A submit accepted after the abort is queued normally, behind
the aborted job if that has not ended yet.

14.6.4 Interrupt
~~~~~~~~~~~~~~~~

IRQ_STATUS[0] sets when a job with JOB_CTRL[8] set in its submit ends done.
IRQ_STATUS[1] sets when a job ends with a read or write error, and
IRQ_STATUS[2] when a job ends aborted. A write of one to an IRQ_STATUS bit
clears it. ``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

14.7 Memory Transactions
------------------------

14.7.1 Reads
~~~~~~~~~~~~

Entries are read in order of k. With IN_STRIDE = 8 the entries between ring
ends are contiguous and are read as INCR bursts of 16-byte beats (ARSIZE 4,
ARLEN at most 15) at 16-byte aligned addresses. An entry at an address with
bit 3 set is the upper half of its beat. No burst crosses a 4 KB boundary or
continues past the ring's last entry, and no burst covers a 16-byte word that
holds no entry of the job. With any other stride every entry is read as a
single 8-byte beat (ARSIZE 3, ARLEN 0) at the entry's address, and its data
is RDATA[63:0] for an address with bit 3 clear and RDATA[127:64] otherwise.

At most 16 read beats are requested and not yet received at any time.
``m_axi_rready`` may be held low while the engine cannot take an entry. A read
beat with RRESP SLVERR or DECERR is a read error. After a read error, or an
abort, no new read is requested, every outstanding beat is accepted and
dropped, and nothing is written.

14.7.2 Writes
~~~~~~~~~~~~~

Output entries are written in bin order as INCR bursts of 16-byte beats
(AWSIZE 4). Burst j starts at OUT_ADDR + 256 j and holds entries 32 j to 32 j
+ 31, 16 beats, except that the last burst of a job holds the remaining
entries in ceil(remaining / 2) beats. Beat i of a burst carries entry 2i of the
burst in WDATA[63:0] and entry 2i + 1 in WDATA[127:64], and WSTRB is all ones,
except that the last beat of a job with odd M has WSTRB 0x00FF and zero in
WDATA[127:64]. Because OUT_ADDR is 256-byte aligned, no burst crosses a 4 KB
boundary.

The W beats of a burst are presented only after its AW has been accepted, in
burst order. At most four bursts have their AW accepted and their response
not yet received. A response with BRESP SLVERR or DECERR is a write error.
After a write error, or an abort, no new AW is issued, the W beats of every
accepted AW are still sent, and the job ends once every response has
arrived.

14.8 Where Requests Meet
------------------------

The cases in which two requests or events meet on one register or resource
are listed in the following table with their outcome.

====================================== =========================================
Case                                   Outcome
====================================== =========================================
Submit and abort in one CTRL write     the abort takes effect, the submit is
                                       refused with the lowest code that
                                       applies, which is 2 unless the queue
                                       is full (code 1)
Staging write and submit               writes are accepted one at a time, so a
                                       staging write accepted before the submit
                                       belongs to the job and one accepted after
                                       it does not
Submit while a job runs and one waits  refused with code 1
Submit in the cycle a job ends         the queue before the end decides, so a
                                       full queue refuses the submit
Abort in the cycle a job ends          the ending job keeps its own end code,
                                       and the waiting job is discarded
Abort and an error response            the earlier sets the end code, and
                                       when they meet within the end bound of
                                       section 14.6.2 either code is allowed
IRQ_STATUS clear and a new bit         the new bit stays set
Result read in the cycle a job ends    returns the values before the end
Register access in the first cycle     accepted, with the reset values of
after reset                            section 14.5.2
====================================== =========================================

The end of a job is not seen at the ports closer than the bound of section
14.6.2, so a test that submits to a full queue, or aborts near an error
response, within 64 cycles of a job's last response must accept either
outcome.

14.9 Performance
----------------

With N = 1,601 and M = 2,048 (L = 4,096) and memory answering reads after 64
cycles without backpressure, a job takes at most 100,000 cycles from its start
to its last write response, so its RESULT_CYCLES, which also counts the few
cycles to the end, is at most 100,000.
The output values meet the accuracy limits of section 14.4.3 for every N, M,
window and chirp word.
