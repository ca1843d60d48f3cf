===========================================
Tayberry-NEXT Signal-Path Verification Plan
===========================================

1 Reference Model
=================

The transaction-level reference model replays a case file point by point. It
applies the register writes of the case with the response that the case
declares, runs the descriptor checks of the Interface Specification (section
8.2) on every submit, expands each accepted sweep into its points (section
8.3) and keeps the calibration banks and limit lines that the case loads. For
every point it predicts the header, the flags and the five channel values.
Because the order in which contexts are served and the moment of an abort
depend on timing, the model does not predict a global record order. It
predicts, for each context, the list of points between two aborts (a group),
and the checker decides whether the records of the context are a legal
outcome.

The channel values are predicted from the plant of the case. The model
evaluates the noise-free ADC signal of each channel over the capture window of
Interface Specification, section 4.3, using the undithered stimulus of its
section 4.2 with its ramps, the plant FIR taps and the difference between the
path delay and LAT, and demodulates it in double precision with the Kaiser
window. This gives the true accumulators, including window leakage of the
negative-frequency image. The channel pairs, the calibration interpolation and
the limit interpolation of Interface Specification, sections 5.1, 5.3 and 5.4,
are then applied exactly as written. A term with zero mantissas is zero
whatever its exponent, and a corrected pair whose interpolated terms make
its numerator or denominator exactly zero is predicted as the zero result.
Only the own pair's stimulus is modelled, so a plant impulse response must
fit within the settle time minus the ramp. Where another instance has a path
into a stream that a channel uses, the channel is still compared with the
truth while the own path is the stronger one, on the assumption that the
other tone is far outside the guard. A channel whose streams carry more of
another instance than of its own pair is not compared, and the zero flag of
a channel without an own path is then left open.

The global settings R, LAT, GUARD_MIN and GUARD_BINS are read when a point
is selected, not when its sweep is submitted. The model keeps every accepted
write of them as a new version, and each point carries the earliest and
latest version it may have played with. A write accepted with OKAY had no
point in flight, so it came before a point's selection exactly when it came
before that point's record response. Where a response falls between the reads
around a write, the checker tries each possible version when it places the
point in the DAC trace, and without a trace it takes the newer settings.

Every point of a sweep is corrected with one calibration bank, the bank that
was active in the cycle in which the sweep started (Interface Specification,
section 5.3). A sweep starts no earlier than the OKAY response of its submit
and no earlier than the end of the previous sweep of its context, which ends
when its last point is selected, by an abort or by an error. The model does
not know the start cycle, so it keeps for every sweep the banks that were
active from its submit until the case shows that the sweep has started. A
swap adds the newly active bank to every sweep whose start is still open. A
load changes only the inactive bank and adds none. The start is taken as
shown by the following commands:

- a ``waitrec`` of the context whose count exceeds the records that the
  earlier sweeps on the same ring can write (P per sweep, or the points
  before the failing entry of a list entry error),
- a read or poll of the context's STATUS that shows fewer queued descriptors
  than the model holds unstarted, in which case the oldest of them have
  started,
- an abort or an accepted ring base or size write of the context,
- a ``waitdac`` of a point of the context, which was selected before its
  first sample, so its sweep has started and every earlier sweep has ended,
  and its sweep has ended too when the point is its last,
- once every earlier sweep of the context is known to have ended, the next
  ``wait``, ``poll``, ``waitrec``, ``waitirq`` or ``waitdac`` (a ``wait 0``
  excepted).

The Interface Specification (section 8.3) bounds the start after a submit to
an idle context by 1,147 cycles after the submit's response, and section 14
of this plan gives the checks of that bound. The last rule still takes the
start as passed at the next command that waits on the design, which can be
shorter than that, so a swap that follows such a command within the bound is
judged against the banks from before it only. An earlier sweep is known to
have ended when a ``waitrec`` count covers every record it can write, when
STATUS shows it neither queued nor running, or at an abort or accepted ring
write of the context. A STATUS read that shows a sweep still queued restarts its list with
the bank active at that read, because the sweep can only start later.

A sweep is surely queued at the selection of the last point of the sweep
ahead of it when it was submitted before the first enable since the reset,
because no point is selected before that, or when a STATUS read after its
submit showed it still queued. Such a sweep starts at that selection
(Interface Specification, section 5.3), which the checks of sections 2.1,
2.5 and 12.1 use. ``topup`` submits are replayed from the STATUS reads in
``regs.log``, so the model of a case that uses it is built from the logs.

The model and checker are NumPy only. SciPy is not needed, because the truth
is evaluated directly on the capture samples rather than through freqz.

2 Record Checker
================

The checker is called by the testbench after every case as
``python3 dv/model/check_case.py <case.cmd> <output folder>``. It prints its
figures and the first failures, and its last line is ``PASS`` or
``FAIL <reason>``. A missing or unparsed log, a read that does not follow the
case, a missing reference run or a crash is a failure.

2.1 Invariants
--------------

The following invariants are checked on every case, for every instance and
context, from reset to reset.

===================== ========================================================
Invariant             Rule
===================== ========================================================
grouping              the records of a context are, group by group, a prefix
                      of the group's points. A group must complete unless it
                      was aborted, its ring can fill, a record or list read
                      can fail, or a reset or disable ends the case
aborted record        only as the last record of an aborted group, with
                      magnitude, phase and margin 0, the aborted and no-limit
                      flags, and no overrange or zero flag
sequence              0, 1, 2 ... per context after each reset, a gap only
                      before the first record on a ring written after a
                      halt, equal to the points of the context located in
                      the DAC trace after the halted ring's last record, or
                      without a DAC trace at most the smaller of 8 and the
                      points left on the halted ring
ring                  record h of a ring configuration at base + 64 x (h mod
                      size), a failed record and those after it included,
                      never more than size - 1 records while the tail is not
                      written
halt                  after the first record of a ring configuration that
                      received an error response, at most twelve records of
                      that ring, numbered on from it without a gap, and none
                      answered after the submit of a later sweep of the
                      context
halted bit            STATUS[4] of every STATUS read set once a record of the
                      ring configuration in force received an error response
                      32 cycles before the read, and clear while no record of
                      it has failed by the read
header                tuning word, point index, kind and standard exact, last
                      flag on the last point, header deferred and aborted
                      flags equal to every channel's
flags                 uncorrected, clamped, zero and no-limit exactly as
                      predicted, no deferral in a one-instance case
margin                limit - magnitude of the record for a corrected channel
                      of a limited sweep, otherwise 0
calibration bank      every record of a sweep fits the same bank, which is
                      one of the banks of its start window (section 1)
counters              POINTS_DONE, DEFERRALS, OVERFLOWS, WORST_MARGIN and
                      RING_HEAD of every logged read, against the records
                      completed before the read. RING_HEAD counts only the
                      OKAY records before the first failed record of its
                      ring, POINTS_DONE counts every OKAY record, and
                      WORST_MARGIN every non-aborted limited point, written
                      or not
sweep start           a STATUS read taken more than 1,147 cycles after the
                      response of a submit to an idle context no longer
                      counts that descriptor as queued (section 14)
queued start          a STATUS read counts no more queued descriptors than
                      the context accepted after its newest sweep that had
                      surely started by the last logged event before the
                      read. A sweep has started once one of its points is
                      on the DAC (trace or ``waitdac``), and a surely
                      queued sweep (section 1) once the last point of the
                      sweep ahead of it is
point timeline        with the DAC trace, the start rules of Interface
                      Specification, section 4.1, zero samples between
                      points and the ramp down of every cut point (section
                      2.5)
interrupt output      ``irq`` low around every IRQ_STATUS read that shows no
                      bit set in IRQ_ENABLE (section 2.6)
===================== ========================================================

The records of a sweep are compared with the prediction of every bank of its
start window, and the sweep is bound to the first bank that all of them fit.
When no single bank fits them all, the sweep is reported with the number of
records that each bank fits, followed by the failures of the bank that fits
the most. The NumPy comparison of section 2.3 and the calibration flow checks
use the bound bank.

A counted error (Tayberry-NEXT Testbench, section 3.2) lands on whichever
burst or list read comes Nth, so the model lets every group of the instance
be cut by it, and the checker keeps that cut only for a context that has a
failed record in the epoch. The others must complete. A list sweep submitted
under a counted read error ends before the first of its entries whose line
``errors.log`` shows answered with an error, with code 13, and it must
complete when no logged error beat lies in its list and no error window
overlaps it. DECERR and SLVERR have the same outcome in the Interface
Specification, so the model does not tell them apart.

The records after a failed one are those that the writer took before the
error response (Interface Specification, section 10.3). The specification
gives no bound on how long after the error response their write addresses
may be issued, and the record log holds only the response cycle, so the
halt rule bounds them by count, order and the next submit only.

Counter reads are compared with a window, because a record completes a few
cycles before its OKAY is counted. The lower bound counts records completed
32 cycles before the read, and the upper bound those completed by the read.
A counter clear is placed between the reads logged before and after it,
except a clear taken in a known cycle (section 2.7). A read paired with a
clear of its own counter (``wrrd``) may return either side of the clear and
is judged only by section 2.7.

WORST_MARGIN counts a point when its values are computed (Interface
Specification, section 7.3), so the margins of records answered with an
error count as well as those answered with OKAY. The values of a point are
computed after its submit and, where the DAC trace locates the point, after
its last dwell sample has been captured, and before its record is answered.
A point counts surely when that whole span lies between the clear and 32
cycles before the read, and possibly when any of it does. The read must lie
between the smallest margin of the possible points and that of the sure
points, or 0x7FFFF without any.

Records that reach the writer after a halt are dropped, and their points
follow the last record of the halted ring in the context's order. At most
eight of them can hold a pipeline credit, so up to eight are taken, with
their margins predicted by the model from the magnitude truth and its
tolerance. They count possibly from the last record of the halted ring on.
When the context writes a record on a later ring, its sequence gap gives
their number and its response bounds their values in time. Every one of them
but the last then counts surely, and the last possibly, because it may have
been cut.

2.2 Value Tolerances
--------------------

Each channel value is compared with the truth of section 1 in dB and degrees.
The tolerance is derived per point and channel, so that a weak channel is
checked no more tightly than its noise allows. The terms are listed in the
following table.

====================== =======================================================
Term                   Value
====================== =======================================================
random error           6 sigma, where sigma is the accumulator noise from ADC
                       rounding (1/12 LSB squared), the case noise and the DAC
                       rounding and dither through the path, propagated
                       through the channel's numerator and denominator
implementation budget  0.0105 dB and 0.053 degree (window and LO rounding,
                       block floating point, CORDIC and log, output rounding)
folded quantization    without noise (sigma below 0.5 LSB), 0.5 LSB of
                       amplitude per channel involved, because the rounding
                       error of a rational tone is periodic and folds onto
                       the fundamental
====================== =======================================================

A channel whose stream can clip, or whose overrange flag the ADC trace
confirms, is not compared with the truth, and neither are the ratio channels
of a point whose channel 0 overranged. The overrange flag is checked instead,
and the NumPy comparison of section 2.3 still applies.

2.3 Converter Traces
--------------------

When a case enables the DAC trace, every record is located in the trace in
play order by matching the first R + 48 samples of its predicted stimulus
(tolerance 3 LSB). Every complete point must then match the formula of
Interface Specification, section 4.2, within 2 LSB over all of its samples
(dither 1 LSB, rounding 0.5 LSB and the synthesizer's own error), which also
checks the phase reset to the start phase at sample 0. The samples after the
last ramp-down sample in the point's last cycle must be zero.

With T0 known, the abort window of Interface Specification, section 9, is
checked. The write response of an abort lies between the register reads logged
before and after it. A point that started before the abort and whose last
dwell sample leaves the DAC more than 16 cycles after the later read must be
aborted. A point cut by an abort issued after its last dwell sample must not
be. A point of the aborted group that starts after the later read must not
exist.

When a case enables the ADC trace as well, the captured samples of Interface
Specification, section 4.3, are demodulated in double precision with NumPy,
with the unrounded window and LO, and every channel must agree with the record
within 0.02 dB and 0.1 degree. Channels that carry more of another instance
than of their own pair are left out, because their value is then window
leakage of a tone off the point's frequency, which the accuracy target does
not cover. The overrange flag of each channel must equal the OR of the
stream's overrange bits over the capture cycles. An overrange bit only in a
first or last capture cycle that also holds samples outside the window may set
the flag or not.

2.4 Four-Instance Checks
------------------------

A case with four instances and the DAC trace is checked across instances as
well. Every record is located in its own instance's trace as in section 2.3,
which gives the cycles in which its point was on the DAC (for a cut point, up
to four zero cycles after its ramp down). Each point carries the tone of the
Interface Specification (section 6.1): the word F[47:16] and the guard from
its dwell and its instance's GUARD_MIN and GUARD_BINS at submission. Two
points of different instances whose tones conflict must never be on the DAC in
the same cycle. The active tone on the sideband starts earlier than the first
DAC sample, so this is a weaker form of the rule in Interface Specification,
section 6.2, which holds for the sideband outputs.

A DEFERRALS read is bounded from above as well as from below. It may not
exceed three for every deferred record of the context that started before
the read, three more while a point of the context is still waiting, and
three per abort of the context, because a point is passed over at most three
times and a withdrawn point leaves no record.

Directives in a case select further checks. They are listed in the following
table.

=========================================== ===================================================
Directive                                   Check
=========================================== ===================================================
``#@ tie A B CTX K``                        points K - 1 of instances A and B started in one
                                            cycle with equal lengths, so both claimed point K
                                            in one cycle, the lower index played point K first
                                            and the other started only after it ended, with the
                                            deferred flag
``#@ passover INST CTX N``                  at most N - 1 + 3 points of the instance between two
                                            points of the context (N contexts backlogged with
                                            equal weights), and at most three conflicting points
                                            of other instances started while a point waited
                                            from the ramp down of its instance's previous point
``#@ deferred INST CTX K FLAG``             the deferred flag of point K
``#@ isolation REF INST CTX CH LIMIT``      magnitude of channel CH against the same records of
                                            the run REF, at most LIMIT dB apart
``#@ claimguards INST``                     every claim of the instance carries the word of one
                                            of its points and the guard under the GUARD_MIN and
                                            GUARD_BINS in force when it rose, and every active
                                            tone keeps the guard of its claim. At least one
                                            accepted settings write must meet a claim that is
                                            up, and one claim must rise under changed settings
=========================================== ===================================================

The ``claimguards`` check reads the claims and active tones from
``sideband.log`` and fails without it. A write takes effect between the
register reads logged before and after it, so a claim that rises between
them may carry the guard of either setting. A refused write is left out.

The isolation check also reports the shift that the other instances' DAC
words would cause without the ADC. The plant paths are applied to the DAC
trace of every instance, unrounded, and the channel is demodulated once with
the own pair alone and once with all pairs.

2.5 Point Timeline
------------------

The checks of this section run in ``dv/model/timeline_checks.py`` on every
case with the DAC trace, per instance and reset, over the points located as
in section 2.3 in order of their first sample. The end of a point is the
cycle of its last sample, S + D + R - 1, or for a cut point the last sample
of its fitted ramp down. The rules are listed in the following table.

====================== =======================================================
Rule                   Check
====================== =======================================================
start gap              every point starts at least 64 cycles after the
                       previous one and after the end of the previous one
quiet samples          every sample between the end of a point and the first
                       sample of the next is zero
cut ramp down          a cut at full gain follows the ramp-down profile of
                       Interface Specification, section 4.2, over R samples
                       from the cut to within 2 LSB. A cut in the ramp up
                       must never rise, must stay within its gain at the cut
                       and within the ramp-down profile from the cut, and
                       must be zero R samples after the cut. The cut lies no
                       later than the end of the dwell
next start             on one instance, the next point starts within four
                       cycles of the end of the previous one when a point
                       surely takes part in the selection from the 15th
                       cycle before that end on
====================== =======================================================

The specification does not give the shape of a ramp down that starts in the
ramp up, so the cut ramp rule accepts any gain that ramps down from where
it stands and is silent R samples after the cut. Every cut from R samples
before the first sample that leaves the uncut waveform up to that sample is
tried, and the latest one that fits is taken, because an earlier cut would
make the quiet-sample rule stricter.

A context takes part in the selection from the 14th cycle of an unbroken run
of cycles in which it is backlogged (Interface Specification, section 6.3).
Its claim always wins at once on one instance. The checker counts a point as
taking part from the 15th cycle before the end of the previous point when
the tail of its ring was never written, its records up to that point fit in
size - 1 slots, and one of the following holds:

- It is the next point of a linear sweep whose point before it started no
  later than the previous point of the gap. The specification gives no time
  in which such a point becomes ready, so the checker takes it as ready from
  the first sample of the point before it, which was selected earlier, and as
  taking part 13 cycles later.
- It is the first point of a surely queued linear sweep (section 1), which
  starts at the selection of the last point of the sweep ahead of it, before
  that point's first sample. The first point then takes part within 23
  cycles of the start when its descriptor has been next for J = 1,051 cycles,
  and within 1,071 cycles otherwise.

For the second case the checker takes the J cycles to begin no later than the
later of the submit's response (the logged event after the submit) and the
first sample of the sweep ahead. It takes the start to come after the first
sample of the point played eight points before the last point ahead, because
a selection needs a free pipeline credit and a credit returns only after the
last write beat of its record, which follows the point's first sample. The 23
cycles are used where these two cycles are at least J apart, and the 1,071
cycles otherwise. The checker prints how many first points of queued sweeps
it counted under each bound.

A GUARD_MIN or GUARD_BINS write ends the backlog run of every context, so a
gap is left out where such a write may come in force from 19 cycles before
the end of the previous point up to the next start. List sweeps are left out,
because their reads may hold a point back. The first point of a sweep started
on an idle context is not counted either, because it may take part up to 73
cycles after a start that may itself come up to 1,147 cycles after the
submit's response. The next-start rule is also left out where the enable may
have been low (from a reset to the first point after the first write that sets
it, and between the reads around a write that clears it and those around the
next write that sets it), within 32 cycles after the reads around an abort
of any context, because an abort may withdraw a point that was already
claimed, and where eight points started by the end had not had their
records answered by the previous start, so no pipeline credit may have been
free. On four instances a claim may lose, and the rule is not checked.
After a record write halt, a dropped record leaves a played point without a
record, so nonzero samples between two located points are taken as such a
point and reported, not failed. The next-start rule then counts only the
gaps before the first of them and keeps one more credit free. The measured
gaps are printed per R and lane of the last sample, followed by the largest
gap with the cycles of its last sample and next start, the records on either
side and the context whose point took part. Of equal largest gaps the first
is printed.

2.6 Interrupt Output
--------------------

The bench writes ``irq.log`` with the level of ``irq`` in every case, and
``dv/model/irq_checks.py`` compares it with the IRQ_STATUS reads. A read
whose data has no bit set in IRQ_ENABLE, as written by the accepted writes
since the last reset, was taken after the logged event before it and at
least one cycle before its data was accepted. ``irq`` must then be low in
some cycle from the cycle after that event to the cycle after the data,
which allows one register stage on the output. When no record was answered
from 32 cycles before that span to its end, and neither an enabled error bit
with a list sweep nor an enabled load bit with a load was written since the
reset, no event can set a bit, and ``irq`` must be low in the cycle of the
data and the cycle after. A read after a clear of IRQ_STATUS or an
IRQ_ENABLE write therefore checks the fall of ``irq``. The bench checks the
other direction: ``irq`` high in the cycle after a read with an enabled bit
set. A case with such a read and no ``irq.log`` fails.

2.7 Counter Clears in Known Cycles
----------------------------------

A counter clear and an event of the same counter that meet in one cycle must
keep the event (Interface Specification, sections 7.3 and 12). The checks of
this section run in ``dv/model/counter_checks.py`` on the accesses of
``timed.log`` (Tayberry-NEXT Testbench, section 3.1). They use the cycles
listed in the following table, where the write response of the clear rises
in cycle B and the master takes the record's OKAY response in cycle Y.

=========================================== ===============================
Event                                       Cycle
=========================================== ===============================
clear of a counter acts                     B - 1
record response counts in POINTS_DONE       Y + 2
=========================================== ===============================

Both rows follow from Interface Specification, section 7.1, which accepts
a write two cycles before its response rises, lets a clear act one cycle
after its acceptance, and counts a record's response in POINTS_DONE two
cycles after the master takes it. A POINTS_DONE read after a clear made by ``bwr`` or ``dacwr`` counts
exactly the OKAY records with Y + 2 no earlier than B - 1, within the upper
bound of section 2.1.

The margin update of a point has no cycle at the ports, so the
``#@ worstmeet INST CTX`` directive finds it through the read path. Reads of
WORST_MARGIN taken a known number of cycles after the first DAC word of a
point (``dacrd``, after a clear while the context is idle) give the first
offset U at which the margin shows. Reads taken a known number of cycles
after the write response of a clear of it rose (``wrrd``, with the margin of
the previous point in place) give the first lead C at which the clear shows.
Each set must change once, between two adjacent offsets that were both
tried. Both reads go through the same read path, so a clear whose response
rises at DAC start + U - C acts in the cycle of the update. Clears made by
``dacwr`` must keep the margin exactly when their response rises at that
offset or earlier, and one of them must rise exactly there. Every trial runs
the same point alone, and its record is the first of the context after its
DAC start.

The count of a head point that waits on a full ring has no cycle at the
ports either, so the ``#@ overmeet INST CTX OTHER`` directive places it the
same way. Reads of OVERFLOWS taken a known number of cycles after the
submit's AW and W (``dacrd``) give the first offset U at which the count
shows. Reads taken a known number of cycles after the write response of a
clear of a counted point rose (``wrrd``) give the first lead C at which the
clear shows, and C must be -2, as the register timing of Interface
Specification, section 7.1, gives. Clears made by ``dacwr`` must keep the
count exactly when their response rises at submit + U - C or earlier, and a
clear of the other context must leave it alone. Every other clear carries a
read taken at lead C - 1, which returns the counter of the cycle in which
the clear acts and so tells within the trial whether the count came before
the clear. The count must survive exactly those clears whose read does not
show it yet. Both kinds of clear must be tried at every offset from -3 to +3
from the count.

The deferral of a head point has no cycle at the ports either, and the
``#@ defermeet INST CTX OTHER`` directive places it with the same reads and
judges the clears by the same rules, with DEFERRALS of context CTX as the
counter. Clears of DEFERRALS of context OTHER and of OVERFLOWS of context CTX
take the place of the other context's clears and must leave the count alone.
The context unit counts deferrals and overflows through one path, so the
second of them checks that a clear of one count in the cycle of the other
does not remove it. All three kinds of clear must be tried at every offset
from -3 to +3 from the count.

3 Top-Level Cases
=================

The cases are written by ``dv/model/gen_cases.py`` on fixed seeds and run by
``make test-<case>``. They run on one instance. The cases are listed in the
following table.

=========================== ==================================================
Case                        Checks
=========================== ==================================================
sig_rl_sweep                raw RL sweeps, ascending (33 points), descending
                            (33 points) and one point, against the truth
sig_next_sweep              raw NEXT sweeps over pairs 1 to 3, ascending and
                            descending, LAT 72
sig_ovr_settle_dwell        forced overrange during settle, during the dwell
                            and after the capture, and a stream that clips,
                            with both traces
sig_abort_dwell             an abort in the dwell of point 1 while points 2
                            to 5 and a second descriptor are queued, a new
                            descriptor after the abort, and a second abort
                            while context 1 runs
sig_dr4_aborts              13 aborts at offsets of 13 cycles over the
                            168-cycle period of two interleaved contexts, S
                            64, D 256, R 16, LAT 600, so an older point of the
                            context is always pending capture
sig_dr1_aborts              eight backlogged contexts of the shortest points
                            at LAT 1023, AWREADY low for 5,000 cycles, eight
                            aborts in a row, then every context again
sig_odd_lengths             D 4097, 1001 and 4099, S 67, 130 and 1025, LAT 66,
                            with both traces
sig_lat_edges               LAT 0, 1, 3 and 1023 with path delays of 8, 9, 11
                            and 1023 samples, three points of D 4097 and S 67
                            at each, noise 1 LSB, both traces
sig_demod_70dbfs            channel 0 at -1 dBFS, channels 1 to 4 at -70,
                            -60, -40 and -20 dBFS, D 4096, both traces
sig_demod_70dbfs_incident   channel 0 at -70 dBFS, D 4096, both traces
sig_ident_alone             context 3 alone, noise off, reference run
sig_ident_mix               the same context 3 with seven others under random
                            weights, two aborts, a ring of 16 that fills, W
                            and B backpressure
sig_random_mix1             three rounds of random descriptors of every kind
                            and standard, lists with a bad entry, P = 1,
                            descending sweeps, a limit line, a rejected
                            submit, backpressure on all five channels and
                            aborts
sig_random_mix2             the same with a loaded and swapped calibration
                            bank, so corrected channels carry margins
=========================== ==================================================

The bit-identity comparison needs two runs. The line
``#@ identical sig_ident_alone 0 3`` in sig_ident_mix tells the checker to
compare the records of instance 0, context 3 byte for byte with
``records.log`` of the sibling output folder ``sig_ident_alone``, so
test-sig_ident_alone must run first. A missing reference run fails the case.

sig_lat_edges is written by hand, not by the generator. It rewrites the
paths of pair 0 before each sweep, and the model keeps the plant as it
stands at each submit.

The control cases are also written by hand and run by ``make test-<case>``
on one instance, except ctl_four_inst and ctl_err_four_inst, which run on
the four-instance build. Besides the record checker, each compares its own
register reads with values written into the case from the Interface
Specification.
The control cases listed in the following table check the register map and
the rules of halts, aborts, interrupts, reset, ring room, the ramp length,
the submit checks, the table loads, the selection order, the sweep start,
the sweep arithmetic and the point timeline.

======================== ========================================================
Case                     Checks
======================== ========================================================
ctl_halt_submit          an error response on ring slot 2 of a ten-point sweep
                         with interrupt. RING_HEAD and POINTS_DONE stay at 2,
                         STATUS shows the halt with code 14 and IRQ_STATUS the
                         error bit without a done bit. Submits are refused with
                         code 14 and queue nothing while context 1 runs, also
                         after a RING_TAIL write, until a RING_SIZE write
                         restarts the ring at head and tail 0
ctl_halt_outstanding     the same error on slot 2 of twelve shortest points
                         whose record responses come 400 cycles late, so later
                         records are already taken when it arrives. The head
                         stays at 2, the records after the failed one must meet
                         the halt rule of section 2.1, and a ring base write
                         restarts the context from slot 0
ctl_reset_values         a reset of 8 cycles with changed settings, a loaded
                         limit line and calibration bank, two contexts running
                         and a 1,024-point calibration load under way. Every
                         global register and those of contexts 0, 3 and 7 read
                         their reset values, nothing runs afterwards, a
                         limited submit naming the line is refused with code
                         11, and new loads complete
ctl_host_overlap         register writes and reads presented in one cycle
                         (``rdwr``): IRQ_ENABLE, GUARD_MIN, CAL_ADDR_LO,
                         RING_TAIL and CTRL each written and read, then the
                         error code of a halted context cleared through STATUS
                         and POINTS_DONE cleared, each read in the same cycle.
                         A read taken with its write returns the old value
                         (Interface Specification, sections 7.3 and 12)
ctl_irq_rules            a done bit set while IRQ_ENABLE is 0 and ``irq`` rising
                         when the bit is enabled, write-1-to-clear of one bit at
                         a time, no bit for submits rejected with codes 2 and 7
                         or for a sweep aborted in its third point, the done
                         bit of a sweep whose last point an abort cut in its
                         dwell, and the done bit of a sweep that ends normally
ctl_irq_fall             ``irq`` raised by a done bit, a calibration load done
                         bit and a record write error bit, and its fall after
                         a write-1-to-clear of each and after an IRQ_ENABLE
                         write of 0, with IRQ_STATUS read before and after
                         every write and 40 cycles later (section 2.6)
ctl_addr_lowbits         register accesses with address bits [1:0] set, DESC7
                         kept after a submit rejected with code 4, CAL_CTRL and
                         LIM_CTRL writes without an action bit (OKAY, no load),
                         a load and swap in one write refused, and a list at
                         0x12_0020_0000 while the same low address holds
                         entries above 800 MHz, so the upper address bits must
                         reach the bus
ctl_tail_shrink          a ring of 16 made full by a tail of 1 before its first
                         point, so the context is never selected and OVERFLOWS
                         counts 1 while context 1 runs. The tail then moves to
                         the head (15 records) and behind the head across the
                         wrap (3 records, head 2), with RING_HEAD, POINTS_DONE
                         and OVERFLOWS read at each stop
ctl_back_to_back         six-point sweeps of one context back to back at R 16,
                         from D 256 and S 64 to D 4099 and S 1025 with lengths
                         that end inside a cycle, then at R 1024, with the DAC
                         trace, so every point is matched against its words
ctl_gap_r16_even         sweeps of one context back to back at R 16 with S + D
                         of 320, 4,196 and 1,088, so the last sample of every
                         point is in lane 3, against the next-start rule of
                         section 2.5
ctl_gap_r16_odd          the same with S + D of 321, 322, 323 and 5,123, so the
                         last sample is in lanes 0 to 2
ctl_gap_ramps            two sweeps of four points back to back at each R from
                         32 to 1,024, with S + D a multiple of 4 and not, then
                         two contexts of six points each taking turns at R 64
ctl_gap_sweep_start      60 back-to-back points of context 0 at R 16 with S + D
                         of 321, while 28 one-point sweeps are submitted to
                         contexts 1 to 7 by DESC7 writes 5 to 45 cycles apart,
                         so sweep starts fall at every phase of its points
ctl_gap_sweep_start_even the same with S + D of 320, so the last sample of
                         every point is in lane 3
ctl_gap_random_r16_a     40 linear sweeps of D 256 and S 64 at R 16, submitted
                         in turn to contexts 0 to 7 with a seeded wait of 0 to
                         150 cycles after each DESC7 response. Context c plays
                         one to three points (drawn once per case) from
                         f_start = 0x40000000000 x (c + 1) up by 2^32, with
                         start phase 0x2000 x c and weight 1, so sweep starts
                         fall at random phases of the points played
ctl_gap_random_r16_b     the same on another seed
ctl_gap_random_r16_c     the same on a third seed
ctl_gap_random_r16_d     the same on a fourth seed
ctl_gap_random_r16_e     the same on a fifth seed
ctl_gap_random_r32       the same at R 32
ctl_gap_random_r64       the same at R 64
ctl_gap_queued_r16       three rounds of five linear sweeps of one to three
                         points on context 0 at R 16, the first running and
                         four queued with the enable low, with S of 64 to 99,
                         D of 256 to 400 and the last sample in every lane. No
                         queued sweep is shown to have been next for J cycles,
                         so the next-start rule of section 2.5 judges only the
                         gaps within sweeps
ctl_gap_queued_r32       the same at R 32
ctl_gap_prepared_r16     five linear sweeps of 24 points on context 0 at R 16,
                         the first running and four queued with the enable low,
                         with S 64 and D of 256 to 260. Every queued sweep is
                         shown to have been next for J cycles, so the gap before
                         its first point counts in the next-start rule of
                         section 2.5
ctl_gap_prepared_r32     the same at R 32
ctl_queued_bind          banks 0 and 1 valid with E_T of 1 and 0.5. Context 0
                         runs two points of D 4,000 with an RL sweep queued
                         behind them, and contexts 1 to 7 submit open-standard
                         sweeps of two or three points about 250 cycles before
                         its last point is selected. 20 cycles after the first
                         sample of that point (``waitdac``) STATUS of context 0
                         is read and the banks are swapped. The read must show
                         none queued (queued start, section 2.1), and the
                         second sweep must keep the bank active at its submit
                         (``bound``)
ctl_queued_bind_alone    the same with contexts 1 to 7 idle
ctl_clear_points_meet    POINTS_DONE of contexts 0 and 5 cleared with its AW and
                         W taken 3, 2 and 1 cycles before the OKAY response of a
                         one-point sweep's record, in its cycle and one after
                         (``bwr``), three times more one cycle before and in
                         its cycle. The record must count after every clear
                         taken before the response (section 2.7)
ctl_clear_worst_meet     WORST_MARGIN of a limited point read 175 to 225 cycles
                         after its first DAC word and 2 cycles before to 6 after
                         a clear, then cleared 175 to 225 cycles after the DAC
                         word. The clears up to the one that meets the margin
                         update must keep the margin (``worstmeet``)
ctl_clear_overflows_meet context 2 with a full ring is submitted one cycle
                         after the first DAC word of a long point on context 0,
                         and its OVERFLOWS counter is read or cleared 1 to 120
                         cycles later. The reads place the count of the head
                         point, and reads after clears of a counted point place
                         the clear. A clear of context 2 must keep the count
                         when it acts in or before its cycle, and a clear of
                         context 3 must never touch it. A further 120 clears of
                         context 2, each with a read in its acting cycle, must
                         keep the count exactly when that read does not show it
                         (``overmeet``)
ctl_cut_ramp             two-point sweeps whose second point is aborted in its
                         ramp up, settle or dwell at R 1,024, in its settle or
                         dwell at R 64 and in its dwell at R 16, against the
                         cut ramp rule of section 2.5
ctl_ramp_rampdown        a RAMP write from R 512 to R 1,024 accepted once the
                         record of a point is answered and STATUS[0] is low,
                         while the point's ramp down still plays. The point
                         must keep R 512
ctl_list_first           a list sweep whose first entry is above 800 MHz (code
                         12) and one whose first line answers SLVERR (code 13),
                         each with interrupt and a linear sweep queued behind.
                         Neither list writes a record, the queued sweeps run,
                         and IRQ_STATUS shows the two error bits and no done bit
ctl_ramp_release         RAMP writes to R 128, accepted once a sweep of S 64 has
                         ended by a list entry error, a record write halt, its
                         last point or an abort, and after a rejected submit of
                         S 64. With the enable low a running sweep of S 100
                         refuses R 128 and accepts R 64 until it is aborted. At
                         R 128 a settle of 127 is refused with code 6 and one of
                         128 is accepted
ctl_sweep_edges          linear sweeps with f_start equal to f_stop, one LSB
                         down and one LSB up, seven points from 800 MHz down to
                         0, and 65,535 points over the whole band in both
                         directions, aborted after 40 records, so the header
                         tuning words test the step division
ctl_abort_full           two aborts of a context with a full ring of 16, a sweep
                         running and four descriptors queued. Four submits at
                         once after the first abort all queue, one more is
                         accepted and the next is refused with code 1, and ring
                         writes are refused while the new sweep waits on the full
                         ring. After the second abort a ring write is accepted at
                         once, and 20 points run on the restarted ring
ctl_abort_full_ring      an abort of a context stalled on a full ring of 16, with
                         room given by a tail write 20 cycles later, first alone
                         and then while context 1 runs and a new sweep is
                         submitted at once after the abort. With the DAC trace
                         on, no point of the aborted sweeps may play, and the
                         next sweep continues the ring and the sequence at the
                         stalled head
ctl_bresp_error          SLVERR on slot 3 of a 12-point sweep of context 0 halts
                         it with RING_HEAD and POINTS_DONE at 3, code 14 and
                         error bit 8 of IRQ_STATUS, while context 1 writes all 12
                         records. A ring base write and a STATUS clear then
                         restart context 0 for five more points
ctl_desc_checks          submits on context 5 that fail each check from code 2 to
                         code 11, the lowest failing check giving the code,
                         nothing queued by a refused submit, the code cleared by
                         a STATUS write and kept by an accepted submit, a list
                         sweep whose stop frequency is ignored, settles against
                         R, a full queue, an abort that empties queue and sweep,
                         and the largest dwell and settle at the band edge
ctl_desc_order2          submits with two failing checks at once, each refused
                         with the lower code, a halted ring that gives code 14
                         only when every lower check passes and that an abort
                         does not restart, a limit line whose load met a read
                         error (code 11 until a good load), and settles against R
                         of 1,024 and 512 for submits and RAMP writes
ctl_dr1_awstall          three contexts of 60 shortest points (S 64, D 256, R 16)
                         at LAT 1023 with AWREADY held low for 5,000 cycles once
                         records flow. Every record arrives after the stall, and
                         POINTS_DONE, RING_HEAD, OVERFLOWS and STATUS agree with
                         them
ctl_eight_abort          eight contexts of fixed random weights, each with a
                         sweep running and four queued, over four rounds under
                         AW, W and B backpressure. The heaviest is aborted and
                         refilled at once, two are aborted with the enable low,
                         the enable is toggled while claims are up, and all eight
                         are aborted back to back and refilled. One sweep per
                         context on rewritten rings must then end. DAC trace on
ctl_err_busy_others      DECERR on slot 5 of context 3 while contexts 0 to 2
                         each write 30 records under W and B backpressure and
                         memory latency of 20 to 80 cycles. Context 3 halts at
                         slot 5 with code 14 and its error bit, and the others
                         write every record with no error code or bit. Then
                         the 40th record burst counted from the command
                         answers SLVERR while all four run 20 points, and the
                         three contexts it misses must complete
ctl_err_last_beat        an error window on the last beat of the record in
                         slot 2, which halts the context at slot 2, DECERR on
                         the last beat of a 4-point calibration table, which
                         leaves bank 1 invalid with IRQ_STATUS[17], and SLVERR
                         on the last beat of limit line 5, which leaves the line
                         invalid with IRQ_STATUS[19] and LIM_STATUS[17] and
                         refuses a submit naming it with code 11. Both loads
                         then succeed, and line 5 limits a sweep
ctl_err_list_decerr      DECERR on the line of entries 4 and 5 of an 8-entry
                         list (four records, code 13), then DECERR on the third
                         and SLVERR on the first list read counted from the
                         command, each ending a list sweep of another context
                         with code 13 and its error bit, with the linear sweep
                         queued behind each running. The list then runs whole
ctl_err_deep_outstanding every response 1,500 cycles late, so that four record
                         bursts are outstanding and the record buffer is full
                         when DECERR answers the third record burst counted
                         from the command. The head stays at slot 2, the
                         records behind the failed one meet the halt rule of
                         section 2.1, and a ring write restarts the context
ctl_err_four_inst        the sweeps of ctl_four_inst on the four-instance build,
                         with DECERR on slot 4 of context 0 of instance 3 and on
                         the seventh record burst of instance 1 counted from
                         the command. Those two contexts halt, and every other
                         context of every instance writes all its records with
                         no error code or bit
ctl_err_list_full_ring   DECERR on the line of entries 18 and 19 of a 20-entry
                         list while a ring of 16 stops the sweep after 15
                         records. The sweep keeps running with no error code or
                         bit however early the line was read, plays entries 15
                         to 17 after a tail write and ends with code 13. The
                         second time the stopped sweep is aborted, which ends
                         it with no error code or bit
ctl_err_outstanding      responses 300 to 400 cycles late, so that DECERR on the
                         sixth record burst counted from the command reaches
                         the writer with later records taken. The head stays
                         at slot 5 and those records are written. A list of
                         seven entries whose last line, holding entry 6
                         alone, answers SLVERR while a calibration load runs
                         and reads are reordered ends after six records with
                         code 13, and an error on the record of the last point
                         of a sweep with interrupt sets the error bit without
                         the done bit
ctl_err_record_decerr    DECERR on slot 3 of a 12-point sweep, which halts the
                         context with RING_HEAD and POINTS_DONE at 3, code 14
                         and error bit 8 while context 1 writes all 12 records,
                         and refuses a submit with code 14. After ring
                         restarts, DECERR on the fifth record burst counted from
                         the command halts at slot 4 and SLVERR on the first at
                         slot 0, and a last restart runs three points with the
                         done bit
ctl_four_inst            the four-instance build. Each instance reads its ID and
                         its index in STATUS, sets GUARD_MIN and runs two
                         contexts of 12 and 10 points that overlap those of the
                         other instances, and every sweep completes
ctl_halt_abort_wrap      SLVERR on the last slot of a ring of 16, with the
                         records taken behind it wrapping to slots 0 and up, met
                         by an abort of the same context stepped one cycle at a
                         time across the error response, first beside a busy
                         context 1 and then alone. Every round must halt with the
                         head at 15, and the ring must restart and run again
ctl_halt_credits         SLVERR after 300 cycles on every record of context 7, so
                         six sweeps of shortest points halt with later points
                         taken, written or dropped, while context 0 plays 60
                         back-to-back points before the halts and 60 after them
                         with the DAC trace on. Every sweep must end
ctl_halt_two_ctx         record write errors on slots 14 and 15 of context 0 and
                         slots 0 and 1 of context 1, whose rings of 16 lie side
                         by side, under B and W backpressure and in later rounds
                         AWREADY low for 400 cycles. Context 1 is submitted 0, 60
                         or 120 cycles after 10 to 14 records of context 0. Both
                         halt at their first failed slot in every round, and
                         context 2 writes without loss
ctl_list_errors          a list sweep of context 0 ended by an entry above 800
                         MHz (code 12) and one of context 1 ended by SLVERR on
                         the line of entries 2 and 3 (code 13), each after two
                         points, with a linear sweep queued behind each that
                         runs. IRQ_STATUS shows both error bits
ctl_list_stale_error     list reads of an aborted sweep answered late with SLVERR
                         or an entry above 800 MHz while the context's next sweep
                         runs, which must end normally with no error code, no
                         error interrupt and every record. In the last rounds a
                         record write halt on slot 0 discards a list sweep whose
                         reads are held back on R, and the ring restarts
ctl_ramp_queued          RAMP and LATENCY changed while descriptors wait with the
                         enable low, with the DAC trace and a plant delay of 64.
                         Points play at the R and are captured at the LAT in
                         force when they play (submitted at R 16 and LAT 0,
                         played at R 256 and LAT 64, then submitted at R 256 and
                         played at R 32)
ctl_ramp_settle          RAMP writes with the enable low against two contexts
                         that each run one settle with another queued. R above a
                         running settle of 64 and, after an abort, above a queued
                         settle of 128 is refused. The sweeps then play at R 16,
                         and once idle R 128 is accepted and a settle of 128
                         plays at it
ctl_random_mix1          six contexts of fixed random weights, five NEXT sweeps
                         and a list of 24 entries, with backpressure of 25 % on
                         all five channels and memory latency of 0 to 30 cycles.
                         Some contexts are aborted while running and resubmitted
                         with the same staging words, and the untouched contexts
                         complete
ctl_random_mix2          the same with eight contexts of RL, NEXT and list sweeps
                         and backpressure of 10 to 50 %
ctl_read_reorder         read bursts of IDs 1 to 3 returned out of order across
                         IDs (``axireorder burst``) while a limit load, a
                         calibration load and list sweeps on two contexts run
                         at once, with memory latency of 0 to 300 cycles, then
                         beats of different IDs interleaved
                         (``axireorder beat``) under a second pair of loads.
                         Both banks and both lines load valid, and corrected
                         sweeps limited by each line run on each bank. The
                         bench fails the case if nothing was reordered or
                         interleaved
ctl_read_reorder_errors  beats of IDs 1 to 3 interleaved while a calibration
                         load meets DECERR on one beat in the middle of its
                         table and the fifth list read counted from the
                         command answers DECERR, with list sweeps of contexts 0
                         and 1 and a limit load running. The bank stays invalid
                         with the load error bit, the line loads, the list
                         sweep that the error hits ends at the entry of its
                         line, the other runs whole, and a good load then
                         corrects a limited list sweep
ctl_regs_access          the register map with nothing running. ID and the reset
                         values of every global register and of contexts 0 and 7,
                         write-only registers reading 0 with OKAY, read and write
                         of every field with reserved bits reading 0,
                         write-1-to-clear on empty status bits, RING_SIZE and
                         RING_TAIL out of range refused, a ring write that resets
                         the tail, RAMP out of range refused, writes to read-only
                         registers refused with SLVERR, clearable context
                         registers that accept any write, an abort of an idle
                         context, unmapped addresses, and calibration and limit
                         commands that are refused. No interrupt is raised by any
                         of it
ctl_regs_busy            RAMP, LATENCY, GUARD_MIN and GUARD_BINS writes refused
                         and kept while points of D 16,384 are in flight, CTRL
                         accepted at any time, ring base and size writes refused
                         on the busy context and accepted on an idle one,
                         RING_TAIL writes accepted, and every setting accepted
                         once the enable is cleared and nothing is in flight
ctl_reserved_bits        writes with bits set above the fields of RAMP,
                         RING_SIZE, CAL_CTRL, LIM_CTRL and RING_TAIL, each
                         accepted or refused on its field alone and read back as
                         the field, then five points on a ring of 256
ctl_reset_traffic        a reset of 20 cycles with records in flight under AW, W
                         and B backpressure, after which the global and context
                         registers read their reset values and a new sweep is
                         numbered from 0. Resets are then followed by a write, a
                         read and a submit of the reset staging words (code 4) in
                         the first cycle
ctl_ring_fill            a 40-point sweep on a ring of 16, which stops at 15
                         records (OVERFLOWS 1) while context 1 runs on. Tail
                         writes then drain the ring in three steps, with
                         RING_HEAD, POINTS_DONE and OVERFLOWS read at each, and
                         the counters are cleared
ctl_ring_max             a ring of 65,536 records 1 KB below the 4 GB line, made
                         full before its first point by a tail of 1 and then
                         worked at the edges of the 16-bit indices (tail on the
                         slot past the head, 0xFFFF and behind the head), and a
                         ring of 16 records 512 bytes below the 8 GB line whose
                         writes cross that line and wrap back below it
ctl_ring_resize          RING_SIZE writes of an idle context whose ring holds
                         records: a ring of 512 with head 63 made a ring of 16,
                         one of 128 with head 31 made a ring of 32, then 16
                         grown to 1,024 and 32 shrunk to 16 while the other
                         context runs. Each write restarts head and tail at 0,
                         and the records after it fill the new ring from slot 0
ctl_ring_wrap_blocks     rings of 32, 64, 256, 1,024 and 65,536 records with the
                         head in the last block of 16 and the tail in the first,
                         while memory answers after 300 cycles. Each tail write
                         lets the head run to the slot before the tail and no
                         further. Four rings cross a 4 GB line or end at the top
                         of the 40-bit address space, so record addresses carry
                         into RING_BASE_HI and wrap to the base
ctl_ring_write_inflight  ring base and size writes of an idle context whose
                         records still wait in the writer behind a stalled AW
                         channel, after a sweep's last selection, after an abort
                         that cut a point and after a record write halt. Each is
                         refused until the records land on the old ring, and
                         context 1 is never held up
ctl_select_order         eight contexts of weights 1 to 15, all backlogged at the
                         first selection, with point counts near their weighted
                         shares, so the sweeps end one after another
                         (``fairness``)
ctl_select_weights       four contexts that each run three sweeps of different
                         weights back to back, all submitted with the enable low,
                         so each stays backlogged across its sweep boundaries.
                         The case has no fairness directive, so the shares are
                         not measured
ctl_start_bound          the sweep start bound of section 14 on one instance.
                         Contexts 1 to 7 submit while a calibration reciprocal
                         holds the shared divider and loads run between the
                         starts, then context 0 submits. After 1,200 cycles the
                         STATUS reads of every context must show no sweep still
                         queued, and every context is then aborted
ctl_sweep_down           descending linear sweeps of context 1 (7 points from 700
                         to 100 MHz, and 6 points from exactly 800 MHz to a
                         tuning word of 0x1001) and 4 points with equal start and
                         stop
ctl_sweep_full           a linear sweep of 65,535 points from a tuning word of 1
                         up to 800 MHz, played to its end into a ring of 65,536
                         records, which it leaves full. One more point then
                         counts one overflow and runs after a tail write, with
                         the head wrapping to 0
ctl_sweep_list           list sweeps of context 3, six entries with upper bits
                         set, the band edge and zero, then three entries from a
                         line boundary that is not 32-byte aligned
ctl_sweep_up             ascending linear sweeps (RL of 9 points from 100 to 200
                         MHz with interrupt, one point at 150 MHz, and NEXT on
                         pairs 1 to 3 from 10 to 790 MHz), with the done bit read
                         and cleared
ctl_tables               limit and calibration loads with memory answering after
                         3,000 cycles. A second load is refused while one runs,
                         submits naming a loading line are refused with code 11,
                         a queued descriptor holds its line until an abort, and a
                         read error leaves line 4 invalid. A bank 1 load, a swap
                         and a bank 0 load into a read error follow, with
                         CAL_STATUS and IRQ_STATUS read
ctl_tail_answer          63 one-point sweeps to a ring of 16 records, each
                         followed by a RING_TAIL write onto the slot past the
                         head, stepped one cycle at a time across the response of
                         the record at the head in three passes, so that some
                         writes land in the cycle in which the head moves onto
                         that slot and the ring reads back empty (section 11.2)
ctl_worst_halt           eight short corrected and limited points of context 6,
                         whose ring lies in a record write error window with
                         memory answering after 60 to 80 cycles. Every record
                         receives SLVERR, and WORST_MARGIN must still take the
                         margins of the points whose records failed (section
                         17.1)
soak_ring_write_status   one RL point of D 256 and S 64 under B backpressure and
                         memory latency of 70 to 80 cycles. Once STATUS shows the
                         context idle and no point in flight, the record has its
                         OKAY, and a ring base write of the idle context and a
                         RAMP write must both be accepted
======================== ========================================================

ctl_clear_points_meet, ctl_clear_worst_meet and ctl_clear_overflows_meet are
written by ``dv/model/gen_meet_cases.py``.
The seven ctl_gap_random cases and the two ctl_gap_prepared cases are
written by ``dv/model/gen_gap_cases.py``, each on its own seed.

The next-start rule of section 2.5 checks the gap between a point's last
sample and the next start in every one-instance case with the DAC trace. The
directed cases of the rule are listed in the following table, with figures
from the point-gap lines of the record checker in ``make test-<case>``. The
Gaps column gives the number of gaps with a point that surely takes part
(section 2.5), and the Cycle column the cycle of the next start after the
largest gap. The Queued column gives the first points of queued sweeps
counted under the 23-cycle bound and under the 1,071-cycle bound.

======================== =========== ==== ======= ===== ====== ======
Case                     R           Gaps Largest Cycle Queued Result
======================== =========== ==== ======= ===== ====== ======
ctl_gap_r16_even         16          13   4       264   none   pass
ctl_gap_r16_odd          16          16   4       263   none   pass
ctl_gap_ramps            32 to 1,024 47   1       588   none   pass
ctl_gap_sweep_start      16          87   4       607   none   pass
ctl_gap_sweep_start_even 16          87   4       610   none   pass
ctl_gap_queued_r16       16          15   4       377   0, 12  pass
ctl_gap_queued_r32       32          15   1       391   0, 12  pass
ctl_gap_prepared_r16     16          119  4       420   4, 0   pass
ctl_gap_prepared_r32     32          119  1       429   4, 0   pass
ctl_back_to_back         16, 1,024   30   4       265   none   pass
sig_dr1_aborts           16          221  4       405   none   pass
sig_abort_burst          16          326  4       1,147 none   pass
sig_dr4_aborts           16          303  4       316   none   pass
======================== =========== ==== ======= ===== ====== ======

In every case of the table each gap at R 16 is 4 cycles and each gap at R 32
and above is 1 cycle. ctl_gap_sweep_start, ctl_gap_sweep_start_even,
sig_dr1_aborts and sig_abort_burst, where other contexts enter the backlog
shortly before the end of a point, meet the rule as well. The queued first
points of the ctl_gap_queued cases are not shown to have been next for J
cycles and are not judged. Only the ctl_gap_prepared cases judge a queued
first point. ctl_gap_queued_r16, ctl_gap_queued_r32, ctl_queued_bind and
ctl_queued_bind_alone check the start of a queued sweep in the cycle of the
last selection ahead of it (Tayberry-NEXT Design Review Results, section 4,
IR-14). In ctl_halt_credits only the gaps of context 0 before the first
dropped record count, so a credit lost after a halt still fails the case only
if it stops a sweep from ending.

The ctl_gap_random cases measure the gap where the sweep starts are placed by
a seed rather than by hand. Each case runs on one instance with no other
instance on the sideband. Their figures are taken in the same way and are
listed in the following table.

==================== ==== ==== ======= ======= ======
Case                 R    Gaps Largest Cycle   Result
==================== ==== ==== ======= ======= ======
ctl_gap_random_r16_a 16   61   4       688     pass
ctl_gap_random_r16_b 16   66   4       759     pass
ctl_gap_random_r16_c 16   97   4       689     pass
ctl_gap_random_r16_d 16   89   4       688     pass
ctl_gap_random_r16_e 16   71   4       889     pass
ctl_gap_random_r32   32   104  1       675     pass
ctl_gap_random_r64   64   80   1       690     pass
==================== ==== ==== ======= ======= ======

The seven cases pass. No worst case of the gap has been derived for the
current scheduler, so these seeds show only that the gaps they reach meet the
rule. The rule leaves out gaps with no point that surely takes part, such as
those where only the first point of a sweep started on an idle context waits,
so a longer gap of that kind is neither counted nor failed.

4 Four-Instance Cases
=====================

The cases are written by ``dv/model/gen_quad_cases.py`` on fixed seeds and
run on the four-instance build. Each enables the DAC trace, so the checks of
section 2.4 apply to all of them. They are listed in the following table.

======================== ========================================================
Case                     Checks
======================== ========================================================
quad_same_word           instance 2 holds 400 MHz with a 40 MHz guard while
                         instances 0 and 1 wait at 380 and 420 MHz, so both start
                         in one cycle when it ends. Both then claim 100 MHz in the
                         same cycle (``tie``). Both traces on
quad_guards              GUARD_BINS 8, 1, 4 and 16 and GUARD_MIN 2 MHz on
                         instance 2. Instance 1 claims a tone 3 bins from
                         instance 0's dwells, then all four sweep 300 to 310 MHz
                         with dwells of 256 to 16,384. Every point completes
quad_dr8_served          four contexts of weight 1, context 0 just served and its
                         next point on a 262,144-sample neighbour point
                         (``passover`` with N = 4, ``deferred``)
quad_dr8_continuous      one context 2 bins from a neighbour that plays 40 points
                         back to back (``passover`` on both instances)
quad_abort_race          an urgent claim held behind a 2,097,152-sample point is
                         aborted 24 times while a queued context of its instance
                         conflicts with a neighbour that claims every 84 cycles.
                         The abort offsets cover the neighbour's period in steps
                         of about 7 cycles. No deadlock, every point completes
quad_iso_base_steady     reference for quad_iso_steady with the neighbour disabled
quad_iso_steady          a -60 dB NEXT result of instance 0 (D 65,536) with a
                         steady -1.5 dBFS neighbour tone 8 bins away on the same
                         stream (``isolation``, 0.05 dB)
quad_iso_base_ramp       reference for quad_iso_ramp with the neighbour disabled
quad_iso_ramp            the same result with R 1024 and a neighbour exactly at
                         the guard minimum of section 5, ramping on and off about
                         ten times per capture (``isolation``, 0.05 dB)
quad_ident_alone         context 3 of instance 0 with instances 1 to 3 idle, noise
                         off
quad_ident_mix           the same with instances 1 to 3 running eight contexts
                         each between 720 and 800 MHz under random weights
                         (``identical`` against quad_ident_alone)
quad_guard_claims        three rounds in which instance 0 or 1 holds a point of
                         D 65,536 while the other waits 1 or 2 MHz away with an
                         urgent claim. The waiting instance's settings are
                         rewritten while its claim is up (GUARD_BINS 8 to 2,
                         GUARD_MIN 0 to about 5.3 MHz, then GUARD_BINS 8 to 1
                         and GUARD_MIN 0 to 1.3 MHz), each write bracketed by
                         reads, and a write to the holding instance must be
                         refused. Sideband trace on (``claimguards`` on
                         instances 0 and 1)
ctl_clear_deferrals_meet instance 1 holds 400 MHz with one point of S and D
                         1,048,576. On instance 0, context 2 plays two points of
                         D 1,024 at 100 and 110 MHz, and context 1 (weight 4,
                         405 MHz, D 512) is submitted one cycle after the first
                         DAC word of the first. At the next selection context 1
                         is the candidate, conflicts and is passed over once,
                         and it is aborted before the selection after that.
                         DEFERRALS of context 1 is read or cleared with its
                         access taken 226 to 306 cycles after the submit, and
                         DEFERRALS of context 2 and OVERFLOWS of context 1 are
                         cleared over the same span.
                         Nine clears of a counted deferral place the clear, and
                         81 more clears each carry a read in their acting cycle
                         (``defermeet``)
quad_enable_toggle       four instances with three contexts each in one 40 MHz
                         band, so nearly every claim conflicts and waits. Over 16
                         rounds each enable is cleared and set at random moments
                         and contexts are aborted and refilled at once. Every
                         instance must drain afterwards, and no two conflicting
                         tones may overlap on the DAC
======================== ========================================================

quad_enable_toggle is written by hand, not by the generator, and
ctl_clear_deferrals_meet by ``dv/model/gen_meet_cases.py``. Its spans were
centred on the count found by a first run of the case with coarser steps
outside make. In ``make test-ctl_clear_deferrals_meet`` the count is first
seen by a read taken 267 cycles after the submit of context 1, and the clears
of all four kinds fall from 39 cycles before the count to 41 after it.

The two-run cases need their reference run first: test-quad_iso_base_steady
before test-quad_iso_steady, test-quad_iso_base_ramp before test-quad_iso_ramp
and test-quad_ident_alone before test-quad_ident_mix. A missing reference run
fails the case.

The other instances in quad_ident_mix have paths only into their own incident
streams, which instance 0 does not capture. The case therefore checks that
scheduling, the sideband and the shared memory leave the records untouched.
Physical coupling of a neighbour tone is the subject of the isolation cases.

5 Isolation and Guard Minimum
=============================

5.1 Guard Table
---------------

``dv/model/guard_table.py`` computes the smallest guard minimum for each ramp
length at D = 4096. A neighbour tone at offset nu (cycles per sample) that
ramps on at sample n0 of the capture adds

  Y(n0, nu) = sum over k of w(k) g(k - n0) exp(j 2 pi nu k)

to the accumulator, where w is the window of the Interface Specification
(section 4.3) and g is its raised-cosine ramp (section 4.2) followed by the
steady tone. A ramp down is 1 - g, which adds the same steady part. The
largest abs(Y) over every n0 from -R + 1 to D - 1, for both edges, is
divided by the sum of w, the accumulator of a full-scale tone at the point's
own frequency. A full-scale neighbour must stay below 10^(-60/20) x (1 -
10^(-0.05/20)), or -104.8 dB, so that a -60 dB result moves by at most
0.05 dB in the worse direction. The guard minimum is the smallest offset
above which every offset up to fs/2 meets this limit. The offsets are
scanned in quarter bins and refined in sixteenths of a bin around the last
failure, so the guard is rounded up by at most 1/16 bin (27 kHz). The image
of the neighbour at -(2f + nu) is neglected, which holds for points more
than a few bins from 0 and fs/2. The second group of columns assumes that
the neighbour's ramp up and ramp down can both fall into one capture with
the worst phases, which halves the limit.

The results are listed in the following table. Bins are window bins at
D = 4096 (439.45 kHz).

====== ============ ======== ======= ============ ======== =======
R      GUARD_MIN    MHz      bins    two edges    MHz      bins
====== ============ ======== ======= ============ ======== =======
16     0x43310000   472.440  1075.1  0x53BB0000   588.730  1339.7
32     0x29A50000   292.813  666.3   0x386D0000   396.744  902.8
64     0x1C230000   197.836  450.2   0x20D70000   230.905  525.4
128    0x106B0000   115.439  262.7   0x16240000   155.676  354.3
256    0x0B0B0000   77.646   176.7   0x0D2F0000   92.697   210.9
512    0x06920000   46.198   105.1   0x08840000   59.875   136.3
1024   0x03C40000   26.477   60.3    0x048D0000   31.998   72.8
====== ============ ======== ======= ============ ======== =======

GUARD_MIN is in units of FCW[47:16], that is fs / 2^32 (0.419 Hz). The run
takes about four minutes (``python3 dv/model/guard_table.py``).

5.2 Isolation Measurement
-------------------------

Each isolation case runs twice, with the neighbour enabled and with the same
commands but the neighbour's enable left low, so that instance 0 plays the
same points in the same cycles and sees the same noise samples. The shift is
the difference of the -60 dB channel's magnitude between the two runs, point
by point. Noise of 0.5 LSB is on in both runs so that ADC rounding of the
weak channel is not periodic.

The dwell of the measured points is 65,536. A -60 dB path at this level is
about 2 LSB at the ADC, and a full-scale neighbour on the same stream changes
how those samples round. NumPy trials of that rounding alone, with the
neighbour's contribution removed, give a shift of up to 0.35 dB at D = 4096
without noise and 0.07 dB with 0.5 LSB of noise, against 0.03 dB at
D = 65,536. At D = 4096 the record shift therefore cannot resolve 0.05 dB
with a 12-bit converter, whatever the engine does. The ramping case keeps the
neighbour at the guard minimum computed for D = 4096, which is wider than the
D = 65,536 capture needs, and about twenty edges fall into each capture.

The measured shifts of the committed runs are listed in the following
table. They were taken by the record checker from runs of the cases that the
make targets named run.

==================== =============== ============= ==================== ======
Make target          Record shift    Mean shift    Without the ADC      Result
==================== =============== ============= ==================== ======
test-quad_iso_steady -0.0078 dB      -0.0044 dB    +0.0046 dB           PASS
test-quad_iso_ramp   -0.0381 dB      -0.0186 dB    -0.0173 dB           PASS
==================== =============== ============= ==================== ======

The Kaiser window of beta 16 brings the steady neighbour's own contribution
to 0.0046 dB, against 0.0115 dB with beta 14. The ramping neighbour's
contribution comes mostly from the splatter of its ramp edges, and it
changes little with the window. Section 5.3 shows that the record shift of a
single run moves by more than these contributions with the noise, so both
cases miss the target on a small share of noise draws. That miss is listed
among the known issues of the README.

5.3 Seed Study
--------------

``make iso-study`` runs both isolation pairs again outside CI and prints the
shift of every -60 dB result per pair, with the mean, standard deviation and
worst value over the seeds. The variant cases are written to
``build/iso/cases`` and run as ``make test-<case>`` runs a committed case,
two at a time (``JOBS``). The isolation directive is left out of the
variants, so the run verdicts cover the bench and the record checker only,
and the script compares each pair afterwards. A pair without a result fails
the target. A shift above 0.05 dB is counted and printed but does not fail
it. The variants are listed in the following table.

============= ================================================================
Variant       Change against the committed pair
============= ================================================================
committed     none
traced        ADC trace on, so that the captured samples can be demodulated
              in double precision
quiet         noise 0, unless ``ISO_QUIET=0``
n<seed>       a ``seed`` command after the last submit of instance 0, one per
              seed of ``ISO_SEEDS`` (1 to 10). Only the noise of the captures
              changes, and every write keeps its cycle
b<seed>       the case seed replaced, one per seed of ``ISO_BENCH_SEEDS``
              (none). The host's write skew changes as well, which moves the
              neighbour's phase at the captures
============= ================================================================

The script also repeats the conversion in NumPy on the DAC words of the
committed neighbour run, over ``ISO_TRIALS`` noise draws (200). It applies the
case's plant paths, adds the same Gaussian noise to both runs of a draw,
rounds and clips as the plant does and demodulates in double precision.
Without noise the trials give the record shifts of the quiet pairs to within
0.001 dB.

The study was run with ``make iso-study JOBS=3 ISO_TRIALS=2500
ISO_BENCH_SEEDS="1 2 3"`` on the RTL before the present counter clear and
first-point grant of the context unit. Both cases run one context per
instance and clear no counter, so neither change reaches them, which was
derived by reading the RTL. Its results are listed per result
in the following table, in dB. The results are points 0 to 3 of context 0 of
instance 0, channel 2. The seed columns are taken over the ten noise seeds,
and the trial columns over the 2,500 draws. The last column is the mean
error with which the run without the neighbour converts the -60 dB tone,
from the same draws.

====== ===== ========= ======= ====== ======= ======= ====== ======= =======
Case   Point Committed Seeds   Seeds  Seeds   Trials  Trials Without Run
                       mean    std    worst   mean    std    the ADC alone
====== ===== ========= ======= ====== ======= ======= ====== ======= =======
steady 0     -0.0068   +0.0023 0.0137 +0.0244 -0.0010 0.0162 +0.0046 +0.0047
steady 1     -0.0039   -0.0023 0.0159 -0.0332 -0.0060 0.0163 -0.0008 +0.0046
steady 2     +0.0010   -0.0045 0.0195 -0.0410 -0.0067 0.0161 -0.0023 +0.0044
steady 3     -0.0078   -0.0102 0.0130 -0.0342 -0.0093 0.0162 -0.0041 +0.0051
ramp   0     +0.0059   -0.0063 0.0215 -0.0479 -0.0048 0.0163 +0.0002 +0.0047
ramp   1     -0.0381   +0.0144 0.0126 +0.0322 +0.0115 0.0164 +0.0171 +0.0046
ramp   2     -0.0195   -0.0208 0.0155 -0.0410 -0.0214 0.0162 -0.0173 +0.0044
ramp   3     -0.0225   -0.0120 0.0169 -0.0381 -0.0051 0.0159 +0.0002 +0.0051
====== ===== ========= ======= ====== ======= ======= ====== ======= =======

How often a result or a run of four results misses the target is listed in
the following table.

====== =============== =========== =========== ============ ================ ==================
Case   Committed run   Noise seeds Bench seeds Trial runs   Trial results    Without noise
====== =============== =========== =========== ============ ================ ==================
steady -0.0078, passes 0 of 10     0 of 3      42 of 2,500  42 of 10,000     -0.507 to -0.527
ramp   -0.0381, passes 0 of 10     0 of 3      128 of 2,500 129 of 10,000    -0.508 to -0.516
====== =============== =========== =========== ============ ================ ==================

The worst single results of the trials are -0.0670 dB (steady) and
-0.0767 dB (ramp). The mean shift of every result is within 0.022 dB, less
than half the target, so the design meets the target on average with
margin. The mean is not zero. It is the neighbour's own contribution without
the ADC, at most 0.0046 dB with the steady neighbour and 0.0173 dB with the
ramping one, less the 0.004 to 0.005 dB by which the run without the
neighbour reads the -60 dB tone high, because 0.5 LSB of noise does not fully
linearize the rounding of a tone of about 2 LSB. With the neighbour present
its own swing does, and that run converts to within 0.0009 dB.

Noise spreads a single result by a standard deviation of 0.013 to 0.022 dB
over the seeds and 0.016 dB over the trials, about a third of the target.
The noise samples are the same in both runs of a pair, so the spread comes
from the rounding, which the neighbour's swing changes sample by sample. A
single result misses the target in 0.4 % (steady) and 1.3 % (ramp) of the
trials, and a run of four results in 1.7 % and 5.1 %. Ten noise seeds are
too few to show rates of this size, and they show none.

In the traced pairs the records differ from the double-precision
demodulation of the same ADC samples by at most 0.0014 dB, so the excess is
in the converted samples and not in the engine. The bench seeds move the
neighbour's phase at the captures. One of three reverses the sign of its
contribution in the ramping case, the steady contribution is unchanged, and
its size stays at 0.0046 dB (steady) and 0.0184 dB (ramp) or less. Without
noise the results shift by -0.51 to -0.53 dB, because the run without the
neighbour then rounds the weak tone without any dither. The quiet pairs
therefore measure the converter and not the neighbour.

6 Checker Self-Test
===================

The model and checker are exercised without the RTL by ``make
test-model-selftest``, which runs ``dv/model/selftest.py`` and keeps its logs
under ``$(BUILD)/model``. It plays every sig case with a point-level stand-in
for the design (``tnx_synth.py``), which follows the timing rules of the
specification, writes the same logs as the testbench and rounds the window and
LO to 18 bits. The stand-in applies each ``fir`` and ``noise`` command from
the cycle in which the command runs, so a case such as sig_lat_edges can
change the plant delay between sweeps. Every clean run must pass. It then
plants 26 faults in copies of those logs or in runs of the stand-in, for
example a lost record, a repeated sequence number, a record one slot off, a
magnitude 0.05 dB high, a phase 1 degree off, a tuning word one LSB off, a
margin one unit off, an abort that never cuts or cuts too late, a DAC start
phase 16/65536 turn off, a 0.03 dB error against the demodulation, a record
differing from the run alone and sig_lat_edges played with its last plant for
every sweep, and every one must be reported. Two four-instance cases without
conflicting tones (quad_ident_alone and quad_iso_base_steady) are played
clean. The stand-in has no sideband, so quad_dr8_continuous played by it puts
two conflicting tones on the DAC at once, which must be reported. The
isolation check is exercised with a -60 dB channel moved by 0.06 dB and the
deferral ceiling with a DEFERRALS read of 5 where no point was deferred.

The stand-in writes ``irq.log`` with its own interrupt level at every
IRQ_STATUS read, so the interrupt check of section 2.6 runs on the clean
runs. The stand-in starts a point with a ready context two cycles after the
last sample of the previous one. Two faults test the next-start rule of section 2.5 and
must be reported: every point of sig_odd_lengths started five cycles late,
and the first point of every queued sweep of ctl_gap_prepared_r16 held back
until 120 cycles after the first sample of the last point ahead of it. The
same hold-back in ctl_gap_queued_r16, whose queued sweeps are not shown to
have been next for J cycles, must pass. No other fault is planted for the
checks of section 2.5, and none for section 2.6.

7 Limits
========

The checker does not predict which point an abort cuts when no DAC trace is
enabled, so the random cases check only the prefix and single-aborted-record
rules. Other instances' stimuli are not part of the truth, so the value checks
of a four-instance case assume that their tones are far outside the guard
(section 1). The tone check of section 2.4 sees the DAC words only and cannot
tell in which cycle a claim rose, and quad_abort_race does not turn on the
sideband trace (Tayberry-NEXT Testbench, section 5). Whether the abort in
quad_abort_race met a neighbour's claim in the same cycle is therefore not
observed, only that nothing deadlocked and that no two conflicting tones
played together. The ``passover`` bound counts points between services and
holds only for equal weights with every context backlogged. The guard table
covers one neighbour. Three neighbours ramping in one capture can add their
splatter. A calibration swap while a sweep is queued may bind the sweep to
either bank, because the start of a sweep is not tied to a cycle, and the
checker accepts one bank of the start window for all records of the sweep.

The ``worstmeet`` check assumes that every trial's margin update falls at the
same offset from the point's first DAC word and that the read path has one
fixed latency. It finds the update only to within the offsets its case
tries, so a design whose update moves outside 175 to 225 cycles fails
ctl_clear_worst_meet rather than passing it. The ``overmeet`` check makes the
same assumption for the count of a head point in its clears made by
``dacwr``, but not in its clears with a read in the acting cycle, which judge
each trial by its own read. In a run of probe cases outside make, the first
head point after the rings fill counted earlier than those of later trials,
so the case opens with a read at a small offset, which does not see the
count either way.

The ``defermeet`` check makes the same assumption as ``overmeet``. Its case
times a clear only against the deferral of a candidate whose tone conflicts
with an active tone on the sideband, once per trial and on one context. A
context passed over while ranked behind the candidate, a deferral after a
lost claim and the second and third deferrals of one point are not timed
against a clear at the top. Two copies of the logs of a passing run were put
through the checker outside make, one with the final DEFERRALS read after the
clear that meets the count set to 0, one with that after the clear a cycle
later set to 1, and the check reported both.

The next-start rule of section 2.5 rests on one assumption. The
specification gives no time in which a point within a sweep becomes ready,
and the checker takes it as ready from the first sample of the point before
it. A queued sweep that was next for J cycles is judged only where the logs
show it, which needs eight points played before the last point of the sweep
ahead, and the first point of a sweep started on an idle context is never
judged. The bounds of Interface Specification, section 6.3, on when a first
point takes part (73, 20 to 23 and 1,071 cycles) are not checked on their
own. The deferral replay of section 12.1 ranks every backlogged context,
also one that does not yet take part in the selection, so it may count a
pass-over that the specification does not.

Every write of the engine carries AWID 0 (Interface Specification, section
10.3), so write responses are never reordered across IDs, and no case
reorders them. A logged list read error is given to the latest list sweep of
its instance submitted before it whose list holds the line, so the counted
read error cases give every list its own address.

8 Calibration, Limit and Abort-Burst Cases
==========================================

These cases are written by ``dv/model/gen_cal_cases.py`` on fixed seeds and
run on one instance by ``make test-<case>``. Calibration tables, limit lines
and frequency lists are preloaded with ``mem`` and ``mem64`` lines. The model
keeps the plant as it stands at each submit, so a case may change its
``fir`` paths between sweeps, as the calibration standards need. Because the
model loads a limit line at once, it accepts a refused submit that names the
line loaded last, which the design may still be loading.

8.1 Cases
---------

The cases are listed in the following table.

=================== ==========================================================
Case                Checks
=================== ==========================================================
cal_flow_rl         open, short and load (standards 1 to 3) measured on a
                    modelled bridge at 33 grid points from 10 to 790 MHz, the
                    error terms loaded into bank 1 and swapped in, then a
                    termination swept on the grid, half way between grid
                    points and at 16 random frequencies (``calflow rl``)
cal_flow_next       the through standard measured on pairs 1 to 3, the
                    through terms loaded, then NEXT sweeps of couplings near
                    -30, -40 and -50 dB on the same frequencies
                    (``calflow next``)
cal_grid_1024       1,024 grid points from 1 to 800 MHz whose neighbouring
                    terms differ by tens of percent, RL and NEXT between grid
                    points, on them, 41 steps across two intervals and below
                    f0, then a 1,024-point grid from 1 to 700 MHz in bank 0
                    with tuning words beyond its last point
cal_clamp_edge      tuning words from 0 to step/16 above the last grid point
cal_limits          lines 0, 3, 9 and 15 with steps of either sign, margins
                    that saturate both ways and junk above bit 19, tuning
                    words below 2^32, on breakpoints and between them,
                    WORST_MARGIN read, cleared and read again, LIM_INUSE
cal_load_page       the tables and sweeps of cal_limits with every table at
                    a 16-byte aligned address whose load crosses a 4 KB
                    page, so each load is split at the page boundary
cal_load_high       the same tables above the 4 GB line, loaded through
                    CAL_ADDR_HI and LIM_ADDR_HI
cal_load_edge       the same tables one beat below a 4 KB page, so every
                    load starts with a one-beat burst
cal_swap_alone      context 5 alone on bank 1, reference run
cal_swap_live       context 5 as in cal_swap_alone while context 2 runs three
                    sweeps, bank 0 loaded and swapped in while context 5
                    holds bank 1, a refused load of bank 1, bank 1 reloaded
                    after context 5 has ended (``identical``, ``bound``)
cal_bind_rampdown   at R 1024, a six-point sweep of context 2 on bank 1 waits
                    behind a point of context 3 with D 65,536. The banks are
                    swapped and a load of bank 1 is refused while point 0 of
                    context 2 is claimed and not yet active, with CAL_STATUS
                    read before and after. Sideband trace on (``bound``,
                    ``claimwindow``)
cal_dr5_release     bank release after a last point, an abort with points in
                    flight, an abort with none in flight (engine disabled), a
                    list entry error, a record write error and a list read
                    error, each shown by a refused load before and an
                    accepted load after. Swap, second load and load with swap
                    while a load runs, bad grids, a submit naming a loading
                    line (code 11), loads of lines in use (``bound``)
cal_halt_overflows  OVERFLOWS of a context halted by a record write error
                    while its ring has room
cal_load_errors     read errors on the last and on the first beat of
                    calibration loads and in the second burst of a limit
                    load, with IRQ_STATUS, CAL_STATUS, LIM_STATUS and ``irq``,
                    sweeps on the invalid bank (uncorrected), a submit naming
                    the invalid line (code 11), clean reloads (``bound``)
sig_abort_burst     R 16, LAT 0, seven contexts of S 64 and D 256, three
                    bursts of six aborts aimed at the playing context, each
                    abort bracketed by reads, with the DAC trace (``burst``)
cal_grid_tiny       bank 1 of 1,024 points one tuning-word LSB apart at
                    300 MHz and bank 0 of two points with a step of 2^47 + 1,
                    so every point of the band lies between them. Return loss
                    is corrected from lists below, on, between and beyond the
                    grid points, with the clamped flag checked on every record
cal_inuse_flight    a one-point sweep whose record is held back by a stalled
                    AW channel and a W channel that is never ready, so only
                    the point in flight holds bank 1 and line 3. Loads of
                    both, global settings and ring writes are refused until
                    the record is written, also after an abort, which must not
                    drop the record
cal_inuse_shared    sweeps of every context started with the enable low and
                    bound to bank 1, three naming line 3 with the limit on,
                    one with it off, and a submit naming line 4 refused with
                    code 10. The holders are aborted one at a time, and the
                    bank and line stay in use, with loads refused, until the
                    last holder has gone
cal_line_release    five lines, each held by one way a sweep can end (its last
                    point, a list entry above 800 MHz, a list read error, a
                    record write halt and an abort with points in flight).
                    Once the context is idle, LIM_INUSE reads 0 for the line
                    and a load of it is accepted
cal_terms_zero_e29  a six-point grid (f0 0x100000000000, step 0x10000000000)
                    whose point 4 holds every term as re = im = 0 with
                    exponent 29 between ordinary terms, RL and NEXT list
                    sweeps of D 1,024 and S 128 at 28 tuning words between
                    points 3 and 5, among them fractions 1/256 and 255/256
                    of both intervals and the first word at position 4,
                    whose corrected channels are the zero result
cal_terms_zero_e28  the same with exponent 28
cal_terms_zero_e1_5 the same in six rounds of new tables, with exponents 1
                    to 5 and one round of mixed exponents
cal_terms_short     the grid of six points with only points 0 to 3 written,
                    so points 4 and 5 read as zero words with exponent 0
cal_terms_unnorm    eight grid points whose terms have magnitudes 2^-6 to 2^3
                    with mantissas of 1 to 15 significant bits, N_1 of
                    (-32768 + 32767j) x 2^-22 at point 6 and (5 - 7j) x 2^-5
                    at point 7, swept at fraction 10/256 between them and
                    across every interval
cal_loads_together  a 1,024-point calibration load under read backpressure
                    beside three list sweeps and three limit loads, the second
                    of them into a read error that must fail only its line. A
                    later load of bank 0 into a read error beside a limit load
                    fails only the bank. Corrected and limited sweeps then
                    check the bank and line contents
=================== ==========================================================

test-cal_swap_alone must run before test-cal_swap_live.

cal_grid_tiny, cal_inuse_flight, cal_inuse_shared, cal_line_release and
cal_loads_together are written by hand, not by the generator. The five
cal_terms cases are written by ``dv/model/gen_term_cases.py``, which builds
every term word from its three fields as stored and asserts that the model
decodes it to (re + j im) x 2^exp. Their corrected channels are judged by
the value tolerance of section 2.2.

The vector unit's bench case vec-cal (``make test-vec-cal``) also
interpolates eleven term tables of these kinds at the unit and compares each
channel pair with the formula of Interface Specification, section 5.3. The
tables are listed below.

- Seven six-point tables whose point 4 holds every term as zero mantissas
  with exponent 29, 28, 1, 2, 3, 4 or 5 between ordinary terms.
- A 64-point table written for 40 points, so that the last points read as
  zero words with exponent 0.
- An eight-point table of terms from 2^-6 to 2^3 with 1 to 15 significant
  mantissa bits, with N_1 of (-32768 + 32767j) x 2^-22 at point 6 beside
  (5 - 7j) x 2^-5 at point 7.
- An eight-point table of the same kind whose neighbouring terms lie
  anywhere from 2^-16 to 2^8.
- An eight-point table whose neighbours nearly cancel nine exponents apart,
  swept at fractions 1/256, 2/256, 128/256, 254/256 and 255/256 of every
  interval.

An exact zero numerator or denominator is accepted where the formula gives
one, and the worst error of each table is reported.

cal_load_page, cal_load_high and cal_load_edge are copies of cal_limits, not
written by the generator. Only their table addresses and seeds differ, and
they are checked in the same way as cal_limits. The memory monitor of the
testbench fails a burst that crosses 4 KB and a read outside the window of
its load (Tayberry-NEXT Testbench, section 3.4).

8.2 Calibration Flow
--------------------

The bridge of cal_flow_rl has four FIR parts: the incident path and the
directivity E_D, source match E_S and tracking E_T. For a termination of
reflection G the reflected stream carries the incident path convolved with
E_D + E_T G (1 + E_S G + ... + (E_S G)^10), so the plant remains a FIR. The
remainder of the series is below 10^-9 for the standards and the
termination. The through paths of cal_flow_next are the incident path
convolved with the through response T_p, and the NEXT paths add the
coupling C_p.

A case file is fixed before the run, so the table cannot be computed from
the records of that run. It is solved instead from the model's prediction of
the standard records, rounded to 1/1024 dB and 1/65536 turn as a record is,
with the one-port solution for an ideal open (+1), short (-1) and load (0):

  E_D = M_L, E_S = (A + B) / (A - B), E_T = -2 A B / (A - B),
  with A = M_O - M_L and B = M_S - M_L.

Each term is stored with the exponent that puts its larger mantissa between
2^14 and 2^15 - 1. The through terms are the rounded predictions of the
through records, and the return-loss terms of that table are 0, 0 and 1.

The ``calflow`` directive makes two checks. In the closure check, the terms
solved from the standard records of the run must agree with the loaded
table, which shows that firmware would have loaded the same table. In the
truth check, every corrected channel of the termination or NEXT sweep is
compared with the response of the termination or coupling FIR at the
point's tuning word. Points with the clamped flag are left out of the truth
check.

The tolerances are first-order bounds with 10 % added for second-order
terms. They are listed in the following table.

====================== =======================================================
Term                   Bound
====================== =======================================================
record rounding rho    1.04e-4 relative, half a step of magnitude and of phase
image leakage          1e-5 relative, above the window leakage six bins from 0
                       and fs/2 (-129.7 dB, ``test-demod-window``)
stored term q          2^exp / sqrt(2), half an LSB on both mantissas
table term at k        sum over standards i of abs(dE/dM_i) (abs(M_i)
                       (rho + 1e-5) + series remainder) + q
interpolated term      worse table term of the two neighbours + dw^2 / 8 x
                       sum abs(e_n) n^2 + dw / 256 x sum abs(e_n) n, where dw
                       is the grid step in radians per sample and e_n are the
                       taps of the term
truth                  value tolerance of section 2.2 + 1.1 x (sum over terms
                       of abs(dG/dE) x interpolated term + abs(dG/dM) x
                       (abs(M) 1e-5 + remainder)) / abs(G), in dB and degrees
closure                1.1 x (sum over standards i of abs(dE/dM_i) abs(M_i)
                       (r_i + rho + 1e-5) + q), with r_i the record's own
                       value tolerance of section 2.2
====================== =======================================================

The model's own prediction must lie within the calibration share of the
truth tolerance, so an error in this derivation fails the case as well.

8.3 Directives
--------------

The directives of these cases are listed in the following table.

=============================== ==============================================
Directive                       Check
=============================== ==============================================
``#@ bridge PART TAP ...``      bridge part (incident, directivity, match or
                                tracking) as taps from sample 0
``#@ termination NAME TAP ...`` reflection of a termination
``#@ through PAIR TAP ...``     through response of a pair
``#@ coupling PAIR TAP ...``    NEXT coupling of a pair
``#@ calflow rl INST CTX NAME`` closure and truth checks of section 8.2 for
                                the standard records of the instance and the
                                termination records of CTX
``#@ calflow next INST CTX``    the same for the through records and the NEXT
                                records of CTX
``#@ bound INST CTX ...``       every record of the contexts fits the bank
                                that was active when its sweep was submitted
``#@ burst INST``               for each run of aborts separated only by
                                waits and reads, the spacing of the reads
                                after them and which aborts cut a point
``#@ claimwindow INST CTX K A`` every write to register A after the submit of
                                the sweep of point K falls after the claim of
                                point K rose and before its tone became active
=============================== ==============================================

The ``bound`` directive is stricter than the record check of section 2.2,
which accepts any one bank that was active between the submit and the
earliest start of the sweep. It holds in these cases
because every swap follows a record of the sweeps that must keep their bank.

The ``claimwindow`` directive finds the point's claim and active tone in
``sideband.log`` by its word and guard and places each write between the
register reads logged before and after it. The earlier read must follow the
rise of the claim, and the later read must precede the active tone. A write
without a read on both sides, a missing claim or tone and a missing
``sideband.log`` fail the case.

8.4 Abort Burst
---------------

A write of the host model takes about seven cycles with its random skews and
a read about five. Every abort in sig_abort_burst is followed by a read,
which brackets its write response for the abort-window check of section 2.3,
and by a wait of four cycles. The first abort of a burst is aimed at the
middle of a point of context 0, after zero, one and two rounds of seven
points of 88 cycles from the enable. Every head point is ready before the
enable, so the contexts start in index order.

A point starts no earlier than 64 cycles after the previous start (Interface
Specification, section 4.1). An abort can therefore cut a new point at most
every 64 cycles, and the aborts in between withdraw points that had been
selected but had not started. The ``burst`` directive reports the outcome
and requires none.

8.5 Results
-----------

The figures of the cases are listed in the following table. They were taken
from the record checker by the make targets named, on the RTL with the
memory reader's dropping of stray read beats.

========================== ====== ===========================================
Make target                Result Figures
========================== ====== ===========================================
test-cal_flow_rl           PASS   99 terms within 0.17 of the closure bound,
                                  81 corrected channels within 0.0048 dB and
                                  0.0346 degree of the true reflection
                                  (calibration share up to 0.0102 dB)
test-cal_flow_next         PASS   99 through terms within 0.05 of the bound,
                                  243 channels within 0.35 dB and 2.8 degrees
                                  of the true coupling, at most 0.45 of the
                                  tolerance
test-cal_grid_1024         PASS   625 channel values, at most 0.44 of the
                                  magnitude and 0.48 of the phase tolerance
test-cal_clamp_edge        PASS   6 records, 30 channel values, clamped flag
                                  as specified, at most 0.26 of the
                                  magnitude tolerance
test-cal_limits            PASS   905 channel values, every margin and
                                  WORST_MARGIN read exact
test-cal_swap_alone        PASS   30 records
test-cal_swap_live         PASS   30 records of context 5 identical to
                                  cal_swap_alone, 48 records on their bank
test-cal_bind_rampdown     PASS   claim of point 0 up in cycles 17,585 to
                                  17,841, tone active from 17,840, both
                                  writes between the reads of cycles 17,688
                                  and 17,705
test-cal_dr5_release       PASS   26 records on their bank, every refusal and
                                  release as specified
test-cal_halt_overflows    PASS   3 records, OVERFLOWS as specified after the
                                  halt
test-cal_load_errors       PASS   30 records on their bank
test-sig_abort_burst       PASS   aborts 16.6 to 17.2 cycles apart, two of
                                  six cut a point in each burst, no gap, no
                                  lost record
========================== ====== ===========================================

cal_load_page, cal_load_high, cal_load_edge, the five cases written by hand
and the five cal_terms cases were added after these runs and have no figures
in this table.

8.6 Planted Faults
------------------

``python3 dv/model/cal_faults.py <runs> <scratch>`` copies the output
folders of these cases from ``<runs>`` (``build/tb`` after the make targets),
plants one fault in each copy and runs the record checker, which must fail
every one. Value faults scale the corrected channels of every record by the
ratio of a faulty prediction to the correct one, and limit faults recompute
the margins, so the faults stay self-consistent within a record. The faults
are listed in the following table. The script is not part of ``make test``.

=============== ===================== ========================================
Fault           Case                  Change
=============== ===================== ========================================
grid_k0         cal_grid_1024         grid position stuck at point 0
fraction4       cal_grid_1024         interpolation fraction of 4 bits
fraction7       cal_grid_1024         interpolation fraction of 7 bits
reciprocal20    cal_grid_1024         step reciprocal mantissa of 20 bits
clamp_flag      cal_grid_1024         clamped flags missing on one record
match_tracking  cal_flow_rl           E_S and E_T exchanged
no_match        cal_flow_rl           E_S left out of the correction
rl_truth        cal_flow_rl           one corrected record 0.03 dB high
through_pair    cal_flow_next         through term of the neighbouring pair
limit_trunc     cal_limits            limit interpolation rounded toward zero
limit_segment   cal_limits            limit segment one breakpoint late
worst_margin    cal_limits            WORST_MARGIN read one unit high
swap_bank       cal_swap_live         one record of context 5 one code off
uncorrected     cal_load_errors       uncorrected flags missing
burst_drop      sig_abort_burst       a record of context 6 lost
=============== ===================== ========================================

8.7 Limits
----------

The standards are ideal, without offset delay or fringing, and the bridge
parts are short FIRs, so the error terms are smooth between grid points. The
table of the flow cases comes from the model's prediction of the standard
records, and the closure check ties it to the records of the run. The cycle
in which a bank or line is released is not measured, because the cases wait
50 to 2,500 cycles after a sweep ends before the load that must be accepted.
The burst case aims with fixed waits from the enable, so the contexts it
cuts depend on the start latency of the design, which the specification does
not bound.

cal_bind_rampdown also reaches its window with a fixed wait, 16,284 cycles
after the CAL_STATUS read that follows the submit. A change of scheduler or
register-port timing can move the window, and ``claimwindow`` then fails the
case rather than letting it pass without reaching the window. The earlier
form of the case, with a wait of 16,184 cycles and no read just ahead of the
swap, failed this check. The take of a point is not visible at the
ports, so the window that the check can see ends when the tone becomes
active, which is later than the take.

9 Code Coverage
===============

9.1 Measurement
---------------

The one- and four-instance builds of the testbench (``build/tb/obj_n1`` and
``build/tb/obj_n4``) are compiled with Verilator ``--coverage-line
--coverage-user``, and every run of a case writes its coverage data beside
its logs. ``make coverage`` merges the runs of every case of
``dv/tests/cases`` in which the testbench printed ``PASS``. It takes the runs
that ``make test`` left, and first runs any case whose run is missing or
older than its build, its case file or ``dv/tb/tb.mk``. It fails at once
when a testbench build fails, so runs of an older build are never merged.
The record checker is not part of this target. The figures are taken over
``rtl/`` only and grouped by the unit file lists. The target fails when the line or branch
figure of the whole RTL is below 90 %, when a cover point is not reached,
when a run did not pass and its case is not a known issue that the README
lists, or when the coverage tool, an exclusion or a line of the coverage data
cannot be used. A run that is not merged is named in the report in every
case. The summary and the missed points are written to
``build/coverage/coverage.txt`` and annotated sources to
``build/coverage/annotated``.

The measures are listed in the following table.

======= ======================================================================
Measure Definition
======= ======================================================================
line    statement blocks: every process body and branch body
branch  every outcome of an if (an absent else included), a case item and a
        conditional operator inside a process
cover   cover properties of ``tnx_cover``, bound into every ``tnx_top``
======= ======================================================================

A point counts as reached when any instance of its module reached it. The
unit benches are not part of the measurement.

9.2 Exclusions
--------------

``dv/coverage/exclusions.txt`` holds every exclusion with its reason and,
where one exists, the make target of its proof. The generated tables
``rtl/tnx_*_rom.v`` are excluded as constant tables, which are checked
against their generator and not by a proof. The other exclusions are listed
in the following table.

======================================= ========================================= ==========================
Lines                                   Exclusion                                 Proof
======================================= ========================================= ==========================
``tnx_ctx_engine.v`` 611                default of the queue engine state, codes  ``formal-ctx-states``
                                        0 to 6 and 8 to 10 used
``tnx_ctx_regs.v`` 310                  default of the register write state,      ``formal-ctx-states``
                                        codes 0 to 5 used
``tnx_db_limit.v`` 254-255              default of the limit load state, codes    ``formal-db-limit``
                                        0 to 2 used
``tnx_demod_ctrl.v`` 338-339            default of the capture state, codes 0 to  ``formal-demod-states``
                                        5 used
``tnx_sched.v`` 411-412                 default of the scheduler state, codes 0   ``formal-sched-issue``
                                        to 4 used
``tnx_dds_lane.v`` 85-86                clip of the DAC word, which the gain,     ``formal-dds-lane``
                                        cosine and dither stay within
``tnx_db_limit.v`` 238, else            limit load request held for a read        ``formal-db-limit``
                                        splitter that is not ready
``tnx_sched.v`` 390, else               issue state held by a withdraw or a low   ``formal-sched-issue`` and
                                        synthesizer ready                         ``formal-dds-ctrl``
``tnx_sched_select.v`` 337, else        deferral counted for a context whose      ``formal-sched-defer``,
                                        count is already three                    two contexts only
======================================= ========================================= ==========================

The proofs and the rules that they assume are described in section 11.3.
The scheduler issue proof assumes two rules of the synthesizer, which
``formal-dds-ctrl`` proves, and the limit proof assumes the AXI4 read rules
for the beats of open bursts, so those exclusions hold in the instance only
as far as the memory keeps those rules.

An exclusion names its lines by number and by text. The text key is the
source line with its indentation removed, or the first and last lines of a
range, and a whole-file exclusion has none. The report compares every key
with the source. When a keyed line no longer holds its text, the exclusion
is not applied and the target fails, naming the exclusion and the lines at
which the text is now found, so a line that has only moved needs a new
number. An exclusion that matches no coverage point also fails the target.

9.3 Coverage Cases
------------------

The cases written to reach code that the other cases miss are listed in the
following table.

=================== ==========================================================
Case                Stimulus
=================== ==========================================================
cov_abort_settle    aborts while the capture start waits behind LAT 1023
cov_list_abort      aborts of list sweeps with list reads outstanding
cov_wbuf_collide    record assembly meeting W reads under 95 % W backpressure
cov_issue_abort     aborts stepped one cycle at a time across claim and issue
cov_reg_races       submits and writes meeting record-write halts and sweep
                    starts
cov_deficit_clamp   a weight-15 context deferred behind a neighbour's long
                    point until its deficit is clamped
cov_halt_write      register writes stepped one cycle at a time across the
                    cycle in which a record-write halt is pending
cov_defer_saturate  a context with three deferrals that returns to the
                    backlog while another context's urgent claim waits, its
                    claims dropped and restored by RING_TAIL writes that take
                    away and give back its ring room
=================== ==========================================================

cov_deficit_clamp and cov_defer_saturate run on the four-instance build, and
the other coverage cases on one instance. Of the engine's 150 top-level
cases, 21 run on the four-instance build: ctl_four_inst, ctl_err_four_inst,
ctl_clear_deferrals_meet, the two coverage cases above, the three fair_defer
cases of section 12 and the 13 quad cases of section 4.

9.4 Results
-----------

``make coverage`` merges the 150 top-level cases of ``dv/tests/cases``. Its
figures on the committed RTL are given in the following table.

============ ======== ===========================
Measure      Target   Result
============ ======== ===========================
line         90 %     100.00 % (741 of 741)
branch       90 %     100.00 % (1023 of 1023)
cover points all      22 of 22
============ ======== ===========================

The excluded points are not counted above. The deferral count saturation
in ``tnx_sched_select`` was excluded on a reading of the scheduler. The ring
credit is no longer offered in the cycle after a tail write that removes the
room, and a context out of the backlog is no longer counted as deferred.
Since then a count reaches three only when the context becomes urgent, and an
urgent context is never passed over and holds no skip mark at an issue.
``formal-sched-defer`` now proves this with two contexts. The same proof at
eight and at four contexts was not decided (section 11.3).

``cov_defer_saturate`` now drives a context with three deferrals back into
the backlog while another context's urgent claim waits, so that it is not
passed over by that claim. Its results are listed in the following table.

============================================ ===================================
Run or read                                  Result
============================================ ===================================
``make test-cov_defer_saturate``             PASS in 69,006 cycles, record
                                             checker PASS
instance 0 DEFERRALS, contexts 0, 1 and 2    3, 1 and 0
instance 0 OVERFLOWS, contexts 0 and 1       1 and 1
============================================ ===================================

The bound DMA checker follows the ring rules of the interface specification,
which withhold the room from the first cycle in which RING_TAIL reads back
the new value, so the case passes with its assertions on and its run is
merged. Each of the two OVERFLOWS counts is the waiting point of a context
whose ring a tail write left full, which the record checker allows because
it follows the tail as written.

10 Mutation Testing
===================

Deliberate one-line faults check that the tests detect a wrong line of RTL.
The engine has 87 rows. Sixty were drawn at random, four of which have left
the table because their lines are gone, and 31 more (m61 to m66, m97 to
m110 and m112 to m122) were picked by hand on logic added after the second
draw. ``dv/mutants/draw.sh`` draws lines with ``shuf`` from
the hand-written RTL of the seven units and ``tnx_sincos.v``. Comments, blank
lines, declarations without logic, loop headers, port connections and
generated tables are left out. A line counts as control logic (state machines,
handshakes, counters, credits, pointers and enables) or as datapath. Each line
takes one fault, picked at random from the operators that apply to it. The
operators are listed in the following table.

===================== ======================================================
Operator              Fault
===================== ======================================================
negate-condition      the condition of an ``if`` is inverted
and-to-or, or-to-and  ``&&`` and ``||`` are exchanged
eq-to-ne, ne-to-eq    ``==`` and ``!=`` are exchanged
lt-to-le, le-to-lt,   a comparison bound moves by one
gt-to-ge, ge-to-gt
const-off-by-one      a constant is one higher, or one lower at its largest
                      value
wrong-index           the lowest bit of a constant index is flipped
drop-term             the right operand of a binary operator is removed
drop-negation         a ``!`` or ``~`` is removed
swap-sub-operands     the operands of a subtraction are exchanged
stuck-at-one          an enable, valid or start is driven by ``1'b1``
===================== ======================================================

The random source of ``shuf`` is an AES-256 counter-mode stream keyed from
the seed (``MUTANT_SEED``), so one seed always gives the same draw and every
line is equally likely. ``draw.sh N`` gives every unit a share of N in
proportion to its hand-written line count, rounded by largest remainder, and
draws half of the rows from control lines. A unit with an odd share gives
its spare row to control or datapath in a seeded order. The first thirty
rows (m01 to m30) came from an earlier script that fed ``shuf`` a constant
byte stream, so they fell on five units only: ctx 12, dds 12, demod 5, db 1
and dma 1. They are kept unchanged. The second draw (m31 to m60, seed
``tnx-2``) is split as in the following table.

====== ========== ======= ========
Unit   RTL lines  Control Datapath
====== ========== ======= ========
ctx    3065       4       3
sched  1512       2       2
dds    1129       2       1
demod  1216       1       2
vec    2608       3       3
db     1454       1       2
dma    1526       2       2
====== ========== ======= ========

``dv/mutants/mutants.tsv`` holds, for every mutant, the unit, file, line,
class, operator, old and new text, the test expected to catch it and the
last result. Its rows are deliberate test bugs and are applied only to
copies, never to the product RTL. The table is committed before its new rows
run. A row leaves the table only if it does not build or its line is gone,
and a later draw only adds rows. The test of each row is chosen for the
line. It is a unit-bench test where one reaches the line, because a unit
bench rebuilds far faster than the top-level bench, and a top-level case
otherwise.

``make mutants`` takes one snapshot of ``rtl/``, ``dv/`` and the Makefile,
runs every named test on an unmutated copy, then copies the snapshot once per
row to ``build/mutants/<id>``, replaces the line, lints the unit and runs the
named test there. A line that has moved is found by its text, with spacing
ignored. Each bench is compiled with the flags of its own make file, as in
``make test``, and through the compiler cache of the build folder (section
15), so the unmutated copy mostly reuses the objects of ``make test``.
Once a row's outcome is written, its copy of the sources and every file
of its build above 1 MB are deleted, and its logs, verdict and line diff are
kept. Without this the rows' builds took about 20 GB, and a CI run on a
machine with 14 GB free ended with 60 rows without an outcome.
``MUTANT_ROWS`` narrows a run to the rows that it names, for example ``make
mutants MUTANT_ROWS="m61 m62"``. The outcomes are listed in the following
table.

=============== ============================================================
Outcome         Meaning
=============== ============================================================
killed          the test reported FAIL, including by its cycle watchdog
survived        the test passed
equivalent      the test passed and the eqy or sby proof named in the
                table proved the mutant equivalent
no-build        the mutant or its bench did not compile, or no verdict
timeout         the wall-clock limit of the run or of the bench expired
stale           the old text is no longer in the file
no-baseline     the test fails on the unmutated copy
=============== ============================================================

A build error or a wall-clock time-out is never a kill. The target prints one
line, ``N killed, N proved equivalent, N waived, N survived``, and names every
survivor and every row without an outcome above it. It fails on a survivor, on
a row without an outcome and on more than two waived rows, so it passes only
when every row is killed, proved equivalent or waived with its reason. Only
the rows of the units in ``MUTANT_UNITS`` run, and every unit is in that list.

An eqy proof of a mutant is kept beside the table as ``<id>.eqy`` and is
named in the row's result. ``run.sh`` runs it in the mutant's copy, where
``gold/`` holds the original file, and the row counts as equivalent only when
eqy reports PASS. eqy proves each partition from any state, so it cannot show
that a changed reset value is never read.

A changed reset value is proved instead by a SymbiYosys miter,
``<id>.sby`` with ``<id>_miter.sv``. The script copies the product file,
applies the fault with ``sed`` in the sby work folder and stops with an error
unless exactly the module name and the mutated line differ. The miter holds
the original and the mutant side by side on the same inputs. Reset is
asserted in the first cycle and is free afterwards. Registers without a reset
start from independent values in the two copies. From the second cycle on,
every output must be equal, except outputs that the unit's own valid or
fresh bit marks as not meaningful, which are compared only while that bit is
set. Lemmas tie the state of the two copies together, so k-induction closes
at depth 3 with smtbmc and yices in prove mode. ``run.sh`` runs the
proof from the unmutated snapshot and counts the row as equivalent only when
sby leaves its PASS marker. A failure, an error or the time-out of
``MUTANT_PROOF_TIMEOUT`` (600 s by default) leaves the row a survivor.

Of the first thirty mutants, 27 are killed and two (m05 and m08) are proved
equivalent by sby miters. m07 survived its first run and is killed by the
divider assertion that a result only follows a busy step. m02 removed the bank
mark of a point in its take cycle. The mark went away when sweeps began to
bind their bank at the sweep start, so its line is gone and the row has left
the table.

Of the second thirty, 25 were killed on their first run. m51 survived
``test-ctx-regs``, which never clears the points counter, and its test is
now ``test-ctx-counters``. m57 lets a context whose claim has lost be claimed
again before the next selection. No existing case reached it, so the
scheduler case ``lost-claim`` was added. In it the winner's claim is
withdrawn by an abort so that the tone is free again, and the loser's other
context must play first. m56 is proved equivalent by ``m56.eqy``, because the
sentinel bit of the redundant-sign count always ends the group search by the
last group, so the default group index is never used.

m05, m08, m34 and m52 each change a reset value that is never used, and each
is proved equivalent by its sby miter. eqy could not prove them, because it
proves its partitions by induction from any state.

m05 and m08 change reset values in the synthesizer control ``tnx_dds_ctrl``.
m05 resets ``pend_age_reg`` to 1, which is read only together with
``pend_valid_reg``. That bit is low after reset, and the handshake that sets
it loads an age of 0. m08 resets ``play_end_lane_reg`` to 1, which is read
only while ``play_valid_reg`` is set. That bit is low after reset, and
``start_fire`` loads the end lane as it sets the bit. Both miters compare
every control and report output on every cycle and ``o_acc_init_low`` only
with ``o_acc_load``, the one cycle in which the phase accumulators take it.
The point fields (``o_cap_start_point``, ``o_cap_cut_slot``, ``o_play_fcw``,
``o_play_fcw3_high`` and ``o_play_phase``) and the withdraw slot and context
are compared from their first load after reset, because the registers behind
them have no reset. Run from the top of the repository with ``sby -f
dv/mutants/<id>.sby``, both passed, m05 in 6 s and m08 in 15 s of clock time.
Each miter was also run once against a change that is not equivalent. Prove
mode then ended undecided, and a bounded run failed at depth 14. A difference
in the point fields or the withdraw fields before their first load would not
be seen, and both proofs cover ``tnx_dds_ctrl`` alone.

m34 resets ``position_reg`` of the interpolator to 1. The register is counted
only while ``busy_reg`` is set, and every busy period begins with ``i_valid``,
which loads 0. The tag and value outputs carry the pipeline contents on every
cycle, so they can differ while ``o_valid`` is low, and the vector unit reads
them only with ``o_valid``. Each pipeline stage of the miter, the normalizer
included, is tied while its valid bit is set. The four slope products are
replaced by free values that agree whenever both copies multiply the same
operands, because the solver did not finish on two 25 by 9 bit multipliers
compared bit by bit. m52 resets bit 0 of ``cmp_clm_valid_reg`` of the scan to
1, which can change the conflict bit of context 0 that is written in the first
cycles after reset. The fresh bit of that context is low then, it is set only
in a compare that rewrites the conflict bit, and the scheduler uses a conflict
bit only while its fresh bit is set. The miter compares ``o_fresh`` on every
cycle and each bit of ``o_conflict`` while its fresh bit is set. The select
and compare stages are tied while their ready bits are set. An earlier eqy
proof from reset with ``abc pdr`` was stopped unfinished after about 20
minutes on both.

Rows m61 to m66 were picked by hand on the scheduler head information, the
guard settings write flag, the in-flight term of the register block and the
refusal of a RAMP write in a take cycle. They are listed in the following
table. All six were killed on their first run.

====== ==================== =============================== ==============================
Mutant File                 Change                          Test
====== ==================== =============================== ==============================
m61    ``tnx_sched_info.v`` guard product without the       ``test-sched-settings``
                            GUARD_BINS factor
m62    ``tnx_sched_info.v`` ``o_ready`` without             ``test-sched-settings``
                            ``live_d3_reg``, so a head is
                            ready one cycle early
m63    ``tnx_sched_info.v`` head history not restarted by   ``test-sched-settings``
                            ``i_guard_write``
m64    ``tnx_ctx_regs.v``   ``guard_write_reg`` not raised  ``test-ctx-guard``      
                            for a GUARD_BINS write
m65    ``tnx_ctx_regs.v``   ``point_in_flight`` taken from  ``test-soak_ring_write_status``
                            ``i_busy`` alone
m66    ``tnx_ctx_regs.v``   RAMP write not refused in the   ``test-ctx-regs``
                            cycle of a take
====== ==================== =============================== ==============================

m61 and m63 were reported by ``a_ready_guard`` and m62 by ``a_ready_word``
(section 13). m64 first ran against ``test-ctl_regs_access``, where
``a_settings_write`` killed it, and now runs against the context bench's
guard case, which reports a guard value change without the write flag in a
fifth of the time. In the last CI run m65 failed
``soak_ring_write_status`` with none of the one record it waits for, and m66
failed the context bench's check that no setting changes at the edge of a
take.

The register block was later split into ``tnx_ctx_regs`` and
``tnx_ctx_regmap``, which moved the lines of m30 and m45 into
``tnx_ctx_regmap.v``. m45 kept its text. The line of m30 now reads the port
``i_cal_addr_lo`` in place of the register ``cal_addr_lo_reg``, so its old
and new text name the port, and the fault is the same. The line number of
m43 was set to the reset assignment of ``wdone_reg``, because the split
moved the nearest copy of that text to the other assignment in the same
process.

The rows in the following table were moved to a test that kills them
sooner, or, for a row proved equivalent, to a shorter test that passes.
Each killed row was run against the cases of its bench, shortest first,
until one failed, and it failed its new test again in ``make mutants``.

====== ======================== ========================
Mutant Old test                 New test
====== ======================== ========================
m05    ``test-dds-random``      ``test-dds-ramp``
m08    ``test-dds-random``      ``test-dds-ramp``
m11    ``test-dds-random``      ``test-dds-abort``
m19    ``test-ctx-linear``      ``test-ctx-checks``
m32    ``test-ctx-linear``      ``test-ctx-checks``
m47    ``test-dma_random``      ``test-dma_rate``
m52    ``test-sched-random``    ``test-sched-same-freq``
m54    ``test-dds-random``      ``test-dds-ramp``
====== ======================== ========================

m30 and m65 still run against top-level cases, because no case of the
context bench kills them. Both were run against the eleven context cases
that the bench then had and survived each one. The twelfth,
``test-ctx-race``, was added later and has not been run against them. The bench never reads CAL_ADDR_LO back, and it never
writes a global setting or reads STATUS while a context has a point in
flight and ``i_busy`` is low.

Rows m97 to m109 were picked by hand on the record writer's credit fix for
a tail write at head + 1, the scheduler's guard edge and tie order, the
split context register block and the wider window of the demodulator. Three
of them use operators outside the draw list: relational-off-by-one (``<``
and ``<=`` exchanged), add-term (a term ORed in) and drop-reset (a reset
assignment removed). They are listed in the following table, in which every
test is a unit-bench test.

====== ========================== ==================================== ===========================
Mutant File                       Change                               Test
====== ========================== ==================================== ===========================
m97    ``tnx_dma_credit.v``       first slot of the tail span kept     ``test-dma_tail_answer``
                                  when the head steps in the compare
                                  cycle
m98    ``tnx_dma_credit.v``       span hit with ``<`` in place of      ``test-dma_shrink``
                                  ``<=``, so a tail at head + 1 plus
                                  the points in flight is not seen
m99    ``tnx_dma_credit.v``       next block of the span not masked    ``test-dma_shrink``
                                  to the ring size
m100   ``tnx_dma_credit.v``       head step taken from the delayed     ``test-dma_tail_answer``
                                  response, one cycle late
m101   ``tnx_dma_writer.v``       pipeline credit also returned at     ``test-dma_random``
                                  the last W beat
m102   ``tnx_sched_info.v``       ``o_ready`` from ``i_head_valid``,   ``test-sched-guard-edge``
                                  so a head is ready in the cycle of
                                  a guard settings write
m103   ``tnx_sched_tone_cmp.v``   tones conflict also at a distance    ``test-sched-settings``
                                  equal to the guard
m104   ``tnx_sched_claim.v``      negation of ``lower_index`` added,   ``test-sched-same-freq``
                                  so the higher instance index wins
                                  a tie
m105   ``tnx_ctx_regmap.v``       register decode from offset bits     ``test-ctx-regs``
                                  [5:3] in place of [4:2]
m106   ``tnx_ctx_regmap.v``       RING_TAIL reads return the ring      ``test-ctx-regs``
                                  head
m107   ``tnx_ctx_regmap.v``       reset of ``rd_stage_reg`` removed    ``test-ctx-reset``
m108   ``tnx_ctx_regs.v``         LATENCY, GUARD_MIN and GUARD_BINS    ``test-ctx-guard``
                                  writes not refused in the cycle of
                                  a take
m109   ``tnx_demod_lane.v``       window arch term taken one bit       ``test-demod-exact``
                                  higher from its product
====== ========================== ==================================== ===========================

Rows m110 and m112 to m118 were picked by hand on the start of a queued
sweep at the last selection ahead of it, the job order with its one pass
for running contexts, the held descriptor fields of a started sweep and the
list beats dropped at the end of a sweep. Rows m10, m19 and m32 left the
table with the sequencer lines they mutated, and m111, picked on a submit
hold that was then removed, left with its line. Every test of these rows is
a context unit bench test (``test-ctx-sweepstart``, ``test-ctx-checks``,
``test-ctx-list``).

Rows m119 to m122 were picked by hand on the grant classes of the point
generator in ``tnx_ctx_sweep.v`` (Tayberry-NEXT Engine Design Description,
section 3.7). They are listed in the following table.

====== ================== ===================================== =====================
Mutant Operator           Change                                Test
====== ================== ===================================== =====================
m119   stuck-at-zero      class 1 ignored, so a first point     ``test-ctx-grant``
                          after a late swap competes in class 2
m120   stuck-at-zero      class 2 ignored, so a linear first    ``test-ctx-grant``
                          point goes through the round robin
                          with every other point
m121   drop-negation      class 1 given to list sweeps after a  ``test-ctx-bounds``
                          late swap in place of linear ones
m122   drop-term          every request in class 1, so the      ``test-ctx-bounds``
                          grant is a plain round robin
====== ================== ===================================== =====================

All four first ran against ``test-ctx-bounds`` at its default seed. m121
and m122 were killed there, m121 by ``a_late_first_single`` and m122 by
``a_idle_first_bound``. m119 and m120 survived it and every other case of
the context bench, because no case made a first point meet a request that
the rotating pointer favoured. The case ``grant`` (section 19) was added for
them. It kills m119 with ``a_late_first_served`` in the cycle in which the
late first point of context 0 loses to the first point of context 2, and
m120 with a prepared first point 11 cycles after its start, in the one round
of the case whose list answers are released with the first take. The four
rows ran with ``make mutants MUTANT_ROWS="m119 m120 m121 m122"
MUTANT_UNITS=ctx MUTANT_JOBS=2`` on the shared project machine, outside CI.

The outcome of the 87 rows is given in the following table, from the result
column of ``dv/mutants/mutants.tsv``, the two-core CI run of section 15 and,
for m119 to m122, the run named above. No row is waived and none survived.

================ ====== ==================================================
Result           Rows   Mutants
================ ====== ==================================================
killed           82     every row not listed below
equivalent       5      m05, m08, m34, m52, m56
================ ====== ==================================================

11 Formal Proofs
================

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` and of the
distance-to-fault engine (section 16.3) and prints one summary line. The
engine's 27 entries are 22 proofs and five covers, and the distance-to-fault
engine adds three proofs and two covers. A cover shows that the harness of its
proof reaches the situation that the proof is about, so the proof is not
vacuous. An entry passes only when SymbiYosys reports PASS, so a failure, an
undecided engine, an unreached cover or a time-out fails the target. Each
property of the scheduler slot, claim and pair proofs, the queue proofs, the
ring proofs and the grant proofs is written as a one-expression assertion for the proof and
also as concurrent SVA in the bound checker of its unit, which every
simulation runs. The properties of the exclusion proofs (section 11.3) are
written for the proofs and are not all repeated in the bound checkers. The
proofs are listed in the following table.

====================== ================================================ =============== ==================
Proof                  Properties                                       Engine          Depth
====================== ================================================ =============== ==================
sched-slots            allocated minus freed equals held, in-order      k-induction     unbounded
                       window, oldest returns first, bank and line
                       busy from the slot table (full size)
sched-claim-safety     two claim units at SB_LAT 2: no two conflicting  abc pdr         unbounded
                       active tones, word and guard stable while up,
                       an ended claim low the next cycle
sched-claim-progress   an oldest unblocked claim wins within 8 cycles   abc pdr         unbounded
sched-claim-safety3    as sched-claim-safety at SB_LAT 3                abc pdr         unbounded
sched-claim-progress3  as sched-claim-progress at SB_LAT 3, 9 cycles    abc pdr         unbounded
sched-pair             two complete schedulers: no conflicting active   smtbmc yices    bounded, 40 cycles
                       tones, stable claims, starts only under a
                       claim, progress within 12 cycles, an urgent
                       point never passed over
dma-credit             every ring and pipeline credit returned once,    k-induction     unbounded
                       in-flight count exact, credit with room only
                       and always from the own ring
dma-order              records leave in arrival order per context,      k-induction     unbounded
                       sequence number equal to the arrival number
dma-drain              after the source stops, a record or credit       k-induction     unbounded
                       leaves within 24 cycles, then every ring with
                       room has credit
sched-defer            two contexts, every input free: a count of three abc pdr         unbounded
                       only while the context is urgent, no deferral
                       of an urgent context, a count of three never
                       counted again
sched-defer-reach      cover of a third deferral                        smtbmc yices    cover, 40 cycles
sched-issue            full size, synthesizer rules assumed: scheduler  abc pdr         unbounded
                       state codes 0 to 4, the issue state issues or
                       drops in every cycle
sched-issue-reach      cover of an issue and of a drop in the issue     smtbmc yices    cover, 40 cycles
                       state
dds-ctrl               synthesizer ready held until a point is taken,   abc pdr         unbounded
                       a withdraw only after a cycle with ready low
dds-lane               four lanes with their ramps and dither, any      k-induction     unbounded
                       18-bit cosine: DAC word within -8191 to 8191     (bitwuzla)
db-limit               limit store with ``tnx_dma_reader``, AXI4 read   k-induction     unbounded
                       rules assumed: limit load request taken in its   (bitwuzla)
                       first cycle, load state codes 0 to 2
db-limit-reach         cover of a limit beat taken and a limit burst    smtbmc yices    cover, 30 cycles
                       ended
ctx-states             full size, every input free: queue engine state  k-induction     unbounded
                       codes 0 to 10, register write state codes 0 to 5
demod-states           full size, every input free: capture state       abc pdr         unbounded
                       codes 0 to 5
ctx-prep               two contexts, every input free: preparations     k-induction     unbounded
                       end at least 29 cycles apart, a due descriptor
                       read waits at most 2 cycles
ctx-prep-reach         cover of preparations 29 cycles apart and of a   smtbmc yices    cover, 70 cycles
                       read that waited 2 cycles
ctx-late               sweep block at two contexts, engine rules        k-induction     unbounded
                       assumed: at most one late first point, a late
                       first point that asks is granted
ctx-late-reach         cover of late first points on both contexts and  smtbmc yices    cover, 70 cycles
                       of one meeting a first point of the other
====================== ================================================ =============== ==================

The ``abc pdr`` proofs run PDR without the anytime schedule that SymbiYosys
selects, and their engine line gives ``-l`` a second time to turn it off. That
schedule gives each property a time slice and starts a new pass when one runs
out, so its run time, and with it a verdict within the limit, depended on the
load of the machine. Without it PDR takes the same steps on every machine.
Every entry of ``make formal`` is stopped after 600 s (``FORMAL_TIMEOUT``),
which counts as a failure.

The claim and pair proofs run at a reduced size (6-bit tones and guards, two
contexts, four slots), and the claim proofs use four tones, two guard widths,
a synthesizer that starts within three cycles and tones of at most seven
cycles. The pair proof at 40 cycles does not reach the deferral rules, which
the scheduler bench checks in simulation.

11.1 Queue Proofs
-----------------

The queue proofs hold each queue against a shadow model in the formal
harness, and the capture controller proof holds the controller against a
shadow of its one held point. Every queue entry carries a sequence number
(modulo 16 in the start queue, modulo 8 in the result FIFO and the
descriptor queues), and the properties compare the head of the queue with
the number expected next. A wrong, lost or repeated entry breaks the order
property at once. The proofs are listed in the following table.

============ ============================ ============================================ =============== =============
Proof        Unit and size                Properties                                   Engine          Depth
============ ============================ ============================================ =============== =============
demod-queue  ``tnx_demod_queue``, 8       starts armed and retired in push order with  smtbmc          unbounded
             slots, 7-bit points, 4-bit   their start times, count and pending follow  bitwuzla        (k-induction)
             start times                  the handshakes, at most 8 held, a point
                                          reported aborted exactly when its own slot
                                          was cut between its start and the read
demod-ctrl   ``tnx_demod_ctrl`` at full   a point taken only when armed and while no   smtbmc          unbounded
             size                         other is held, every taken point ends once,  bitwuzla        (k-induction)
                                          an end reported aborted exactly when the
                                          point was armed aborted or its slot was cut
                                          while held, no capture lane enabled after a
                                          cut
demod-fifo   ``tnx_fifo`` at the depth    results leave in push order with their own   smtbmc          unbounded
             of the result FIFO (4),      aborted flag, count follows the handshakes,  bitwuzla        (k-induction)
             4-bit results                at most 4 held, ready exactly below 4
ctx-queue    ``tnx_ctx_engine`` with 2    first in, first out per context, count equal smtbmc          unbounded
             contexts of 4 descriptors,   to submitted less popped, at most 4 held, a  bitwuzla        (k-induction)
             queue RAM and divider        pop only from a queue that holds a
                                          descriptor, each descriptor load in pop
                                          order, an abort empties only its own queue
                                          and stops its own load in the same cycle, a
                                          preparation only for an unprepared head or a
                                          started sweep that waits for it, a job on
                                          held fields only for a started sweep whose
                                          descriptor was read last, used lines equal
                                          to those of the queued descriptors
============ ============================ ============================================ =============== =============

The harnesses assume the rules that the neighbouring units keep. A start takes
a free slot, a cut names a live slot other than the one starting, and the
capture controller arms only a pending start and retires only an armed one.
The controller proof leaves its inputs free. A submit finds room in its queue
and never meets an abort of its own context. The bound checkers assert the
same rules in simulation. A descriptor carries its number in the low three
bits of word 7, which the engine passes on without reading, and its other bits
are free. The ``POINT_W`` parameter of ``tnx_demod_queue`` exists for this
proof, and its default is the full point width.

The proofs also assert the pointers and stored words of each queue against
the shadow model, because k-induction needs them. These support assertions
are not repeated in simulation. The SVA versions of the properties are in
``tnx_demod_queue_checker`` (bound into ``tnx_demod_queue``, with a result
order check bound into ``tnx_demod``) and ``tnx_ctx_queue_checker`` (bound
into ``tnx_ctx_engine``). They compare whole points and descriptors against
their shadow queues at full size.

Run one at a time on the shared project machine, ``make formal-demod-queue``
took 40 s and ``make formal-ctx-queue``, ``make formal-demod-ctrl`` and
``make formal-demod-fifo`` took 4 s or less each, as SymbiYosys reports the
elapsed time.

Two limits remain. The result FIFO proof covers the FIFO alone. That the
demodulator never pushes a result into a full FIFO depends on the rate of
``tnx_vec`` and on the pipeline credits, which no proof covers, and it is
checked only by the demodulator checker in simulation. The control
pipeline and the result register between the controller, the queue and the
FIFO are left out of every proof, so the path of a point and its aborted
flag from retirement to the FIFO is checked only by the result order check
in simulation.

11.2 Result Rings and Credits
-----------------------------

The DMA proofs take the whole ``tnx_dma`` with two contexts, 5-bit ring
indices, 4-bit sequence numbers, four record slots (``REC_SLOTS``, 8 in the
product) and rings of 4 to 32 records. The harness plays the scheduler and
the memory. It holds five pipeline credits, takes a ring credit only while
one is offered, withdraws only points it holds, and hands a record over only
for a point it holds. A ring restarts only while its context is idle. The
tail advances over records in the ring, and on a ring of 16 or 32 records it
can also move back by any step, which takes room away. A step back onto a
slot that a point in flight or a point taken in the same cycle already holds
is an overrun. The write slave stalls at will and answers OKAY or SLVERR
until the harness stops, after which it is always ready and no point is
taken or handed over.

Each record is numbered by its arrival within its context and carries that
number in its point index. The properties of the following table are proved
for every context.

========================= ====================================================
Property                  Statement
========================= ====================================================
retire once               a discard or a write response of a context only for
                          a record of it still held
pipeline return once      a pipeline credit returned only for a record that
                          still holds one
in-flight count           the credit unit's count equals the points taken and
                          not yet withdrawn, discarded or answered
credit with room          a credit is offered only while the ring has room
                          beyond the points in flight, also in the cycle in
                          which a tail write takes that room away
credit from the own ring  a ring that had room and was running in the cycle
                          before, and still has room with the tail as it
                          reads back, is offered its credit, whatever the
                          other ring holds, except in a restart and in the
                          cycle after an overrun
record order              a record header leaves after every earlier record
                          of its context and only once
sequence number           the header's sequence number equals its arrival
                          number, so none is skipped or reused
drain progress            after the stop, a record or credit leaves at least
                          every 24 cycles while any is inside
drain offer               two cycles after the last record left, every ring
                          with room and not halted has its credit
========================= ====================================================

The proofs close by k-induction (smtbmc with yices) with invariants that
place every record in the writer: in assembly, in a slot, in the write
response queue, in the W FIFO or in the answer register. Further invariants
keep every ring size within the range of the harness and, until an overrun,
the points in flight within the room. The order proof answers every write
with OKAY, so no record is discarded in it. Ordering and numbering across
discards are checked in simulation only, by the checker's ``a_record_order``
and ``a_record_seq`` in the error cases. The drain progress bound covers the
reduced sizes only, and its SVA form counts only cycles in which the slave
does not stall and no point arrives.

Rings of 4 and 8 records lie below the sizes of the specification, and on
them the tail only advances. The credit unit finds a tail without room
within one block of 16 indices and the next, which is exact only for rings
of 16 records or more.

Two cases are left out of the credit from the own ring in the harness. In
the cycle of a restart the credit can be withheld, because the tail is
already 0 while the head still holds its old value. The context is idle
then, so no point waits for it. The cycle after an overrun is also left out.
An overrun onto the slot just past the head that reads back in the cycle in
which the record at the head is answered moves the head onto the new tail,
and the ring reads back empty (Interface Specification, section 10.3). The
credit unit measured the new tail from the old head and withheld the credit
for that one cycle. It drops the first slot of its registered span when
a response is reported, because the head moves onto that slot in the cycle
in which the span is compared. With that change both ``credit`` and
``drain`` passed unbounded on a copy of the harness with the overrun left
in the property (27 s and 156 s). On the earlier credit unit the same copy
failed. The base case of ``drain`` reached the withheld credit at step 22,
and ``credit`` ended undecided with a failed induction step. The committed
harness still leaves
the cycle out. A point already taken into an overrun slot still writes its
record there, which no credit rule can prevent.

The bound ``a_credit_own`` of ``tnx_dma_checker`` no longer leaves the
overrun out, so it checks that cycle in every build with the record writer.
The unit bench case ``dma_tail_answer`` (``make test-dma_tail_answer``,
seed 67, 100,000 cycles) drains one context at a time, leaves 0 to 3 records
unread, keeps 1 to 4 points in flight and writes the tail onto the slot past
the head, timed on the response report, so that it lands in the cycle in
which the head moves there. In that cycle the bench requires the credit and
compares every context's credit with its own room model, as ``dma_shrink``
does. The tail is given back a few cycles later and the records are read and
compared as usual. The results are listed in the following table.

================================ ====== =========================================
Run                              Result Figures
================================ ====== =========================================
``make test-dma_tail_answer``    PASS   626 tail writes met the head on the
                                        answered slot, 67 to 89 per context, no
                                        credit mismatch, 2,475 records checked
the same case on the earlier     FAIL   credit 0 in the first such cycle (cycle
credit unit                             213, context 4), then ``a_credit_own``
``make test-ctl_tail_answer``    PASS   63 rounds, 3 tail writes met the head on
                                        the answered slot, 17,613 cycles, record
                                        checker PASS
the same case on the earlier     FAIL   ``a_credit_own`` at the first such
credit unit                             cycle (6,467,131 ps)
================================ ====== =========================================

The top-level case ``ctl_tail_answer`` submits 63 one-point sweeps to a ring
of 16 records, one at a time. After each submit it reads ID and waits 230 to
250 cycles, one more each round in three passes, before it writes the tail
onto the slot past the head. The record is answered about 240 cycles after
that read, so the writes step across the answer, and the host's write skew
moves the landing cycle between passes. Writes that land before the answer
briefly overrun the ring, and ``a_no_overflow`` of ``tnx_dma_checker`` is not
checked while a tail written back onto slots that points in flight hold
leaves the ring overfull, until the head has caught up with it. The checker
prints each cycle in which a tail write met the head on the slot it moved to,
and the case relies on ``a_credit_own`` to check the credit there.

No cover reaches a withheld credit whose tail lies in the block after the
head's block, because the head must first advance close to the end of a
block of 16. That path is proved by the induction but not shown reachable.

The unit bench case ``dma_stray`` (``make test-dma_stray``, seed 71, 100,000
cycles) lets the memory model send read beats of IDs 1 to 3 with no burst of
that ID open: with nothing requested, while the read address channel is held
after a list read and two loads were taken, between the first and second
burst of a 40-beat calibration load and after every burst has returned, and
then at random under random traffic. The model holds ARREADY low while such
a beat waits, because a beat accepted after the address of its ID belongs to
that burst. Every such beat must be dropped and every load must return its
own data. The run passed with 397 such beats and 4,975 records checked. On a
copy of the reader and splitter before the fix, the same case stopped at its
first stray beat in ``a_r_routed`` of ``tnx_dma_checker``, and with the
checker's stop lifted the bench reported wrong calibration, limit and list
data from cycle 32.

11.3 Coverage Exclusions
------------------------

Each of these proofs supports one or more exclusions of section 9.2. Every
harness asserts reset in the first cycle only, and every input is free after
it unless an assumption is stated below.

The deferral proof ``sched-defer`` takes the whole scheduler at the reduced
size of the claim proofs (6-bit tones and guards, two contexts, four slots).
The same proof at eight contexts was not decided within 15 minutes, and at
four contexts within 6 minutes, so neither is part of ``make formal``. The
exclusion at eight contexts rests on the two-context proof and on the
reading of the scheduler given in section 9.4.

The issue proof ``sched-issue`` takes the scheduler at full size. Its
synthesizer ready and withdraw inputs follow two rules from the second cycle
after reset: a ready stays high until a point is taken, and a withdraw
follows only a cycle in which ready was low. ``dds-ctrl`` proves both rules
on ``tnx_dds_ctrl`` with its inputs free. The two proofs are joined by the
connection of the units, not within one proof.

``dds-lane`` holds the four lanes with the ramp and dither units as
``tnx_dds`` connects them. The cosine is any 18-bit value, wider than the
sine table gives, and the ramp controls are free, which covers every order
of the point timer. The induction closes at depth 8.

``db-limit`` holds ``tnx_db_limit`` with the read master that serves it
(``tnx_dma_reader`` with its splitters and FIFOs), wired as in
``tnx_top``. Limit loads and lookups start at any time, and list and
calibration reads run freely. The beats of the limit ID follow the AXI4 read
rules, so they come in request order, ARLEN + 1 beats to a burst with RLAST on
the last. A limit beat while no limit burst is open is free, and the proof
shows that it is dropped. Sixteen further assertions place
every beat that the splitter expects (not yet cut into a burst, in its
burst register, on the read address channel, owed by the memory or in the
read data FIFO) and bound the burst lengths and counts, so that the
induction closes at depth 3.

``ctx-states`` holds the queue engine and the register block at full size,
and ``demod-states`` the capture controller. The covers ``sched-defer-reach``,
``sched-issue-reach`` and ``db-limit-reach`` reach a third deferral of a
context that is not urgent, an issue and a drop in the issue state, and a
limit beat taken, a limit burst ended and a limit beat of no open burst
dropped.

A run of ``make -j2 formal`` on the shared project machine passed all 23
entries. The entries of this section are listed in the following table with
the clock and process times that SymbiYosys reported in that run.

======================== ====== ========== ============
Make target              Result Clock time Process time
======================== ====== ========== ============
formal-sched-defer       PASS   56 s       22 s
formal-sched-defer-reach PASS   27 s       11 s
formal-sched-issue       PASS   42 s       19 s
formal-sched-issue-reach PASS   16 s       11 s
formal-dds-ctrl          PASS   2 s        below 1 s
formal-dds-lane          PASS   48 s       25 s
formal-db-limit          PASS   53 s       25 s
formal-db-limit-reach    PASS   3 s        1 s
formal-ctx-states        PASS   13 s       6 s
formal-demod-states      PASS   below 1 s  below 1 s
======================== ====== ========== ============

11.4 Point Generator Grant
--------------------------

An idle start has its first point 60 cycles after its start only if the
first point after its late swap is granted the point generator in the cycle
in which it asks (Tayberry-NEXT Engine Design Description, section 3.7).
That rests on two rules of the queue engine. Preparations end at least 29
cycles apart, and the descriptor of a started sweep is read soon after its
start, so a late first point leaves class 1 long before another can enter
it. Two proofs at two contexts hold these rules.

``ctx-prep`` holds ``tnx_ctx_engine`` with every input free and reset
possible in any cycle. It proves that preparations end at least 29 cycles
apart and that a descriptor read, once due, waits at most 2 cycles, for one
read of the other context and one job read. Seven support assertions tie
the job state and the count of the window increment to the cycles since the
last preparation, so the induction closes at depth 4.

``ctx-late`` holds ``tnx_ctx_sweep`` alone. The harness keeps the engine's
rules as assumptions: preparations at least 29 cycles apart, a due
descriptor read within 8 cycles, which allows for eight contexts, one read
a cycle and only of a due descriptor, and the load in the next cycle unless
the context is aborted. Queue
counts, job loads, preparation results, takes, aborts and list buffers are
free. It proves that at most one context holds a first point after a late
swap (``late_first_single``) and that such a point, when it asks, is granted
(``late_first_served``). Twenty support assertions for each context place the descriptor
read, the generator pipeline and the late first point against the cycles
since the last preparation, so the induction closes at depth 3.

The covers ``ctx-prep-reach`` and ``ctx-late-reach`` show that both bounds
are reached and both properties are tested. The first reaches two
preparations exactly 29 cycles apart and a read that waited 2 cycles. The
second reaches late first points on both contexts one after the other, and a
late first point asking in the same cycle as a first point of the other
context.

The two proofs are joined by the rules, not within one harness. The spacing
that ``ctx-late`` assumes is what ``ctx-prep`` proves, and the read wait of 8
cycles is wider than the 2 proved at two contexts. At eight contexts the
rules rest on simulation, where the queue checker asserts the spacing
(``a_prep_spacing``) and a load within 10 cycles of the pop
(``a_load_bound``), and the sweep checker asserts both grant properties
(``a_late_first_single``, ``a_late_first_served``). The support assertions
are not repeated in simulation.

A first harness held the engine and the sweep block together with all three
properties and no support assertions. ``abc pdr`` left it undecided after
10 minutes, so it is not part of ``make formal``. On copies of the sweep
block with the faults of m119, m121 and m122 (section 10), the induction of
``ctx-late`` fails, m119 on ``late_first_served`` and the other two on
support assertions, and a bounded run of 70 cycles fails at step 4 for m121.
The same bounded run passes for m119, whose failing case needs more
preparations than 70 cycles hold. m120 passes, because neither property
concerns class 2.

Run one at a time on the shared project machine, the entries took the clock
times that SymbiYosys reported, listed in the following table. An earlier
run of ``formal-ctx-late-reach`` took 110 s.

======================== ====== ==========
Make target              Result Clock time
======================== ====== ==========
formal-ctx-prep          PASS   below 1 s
formal-ctx-prep-reach    PASS   11 s
formal-ctx-late          PASS   below 1 s
formal-ctx-late-reach    PASS   77 s
======================== ====== ==========

12 Fairness and Deferral
========================

12.1 Measurement
----------------

Both figures are taken from the order in which an instance's records are
written on its AXI4 master, which is the order in which their points were
selected (Interface Specification, sections 6.3 and 12). Two directives of
the record checker measure one instance each and fail the case when a target
is missed. They are listed in the following table.

=========================== ====================================================
Directive                   Check
=========================== ====================================================
``#@ fairness INST``        every context within two points of 256 x w / W in
                            every window of 256 points with every context
                            backlogged
``#@ deferral INST``        no point deferred for more than three points, and
                            the deferred flags described below
=========================== ====================================================

Both take every context as backlogged from the enable until its last point
is selected, which holds when its sweeps are queued before the enable or
each is surely queued (section 1) before the sweep ahead of it ends. The
deferral replay does not check this. Both require that no context is
aborted and that every context writes all of its points, and they fail
otherwise. The deferral check also fails without ``sideband.log``.

The share is measured over every window of 256 consecutive records that
ends no later than the first record of a context that is the last point of
a sweep with no linear sweep surely queued behind it, because every context
is backlogged up to that selection. A surely queued sweep starts at that
selection, and its first point is taken as ready then. In each window the
count of every context is compared with 256 x w / W. A case with fewer than
256 such records fails.

A point is deferred for N points when N other points of its instance were
selected in its place. The checker replays the deficits of Interface
Specification, section 6.3, along the observed order. The candidate is ranked
on the deficits as they stand, then the selection credits every backlogged
context and charges the selected one, and deficits are clamped to twice the
sum of the weights of the sweeps that still have a point to come after that
selection. A context is backlogged from the enable until its last point is
selected. At every selection the head point of the candidate, and of every
context with a larger deficit than the selected one, is passed over by the
selected point. The sideband trace (Tayberry-NEXT Testbench, section 5) adds
the claims that lost, that is a claim that fell without its word becoming the
active word at or before its fall. The point that started next in place of
such a claim passes over the point of that word. The deferral of a point is
the number of distinct points that passed it over, and it may not exceed
three.

The checker also requires the point starts on the sideband to follow the
record order word for word, and a point that lost a claim or was passed over
as the candidate to carry the deferred flag. It reports, for information, the
longest wait, which is the number of points from the first pass-over of a
point to its own start, and the points passed over only on a tie with a lower
index. The counted rule of Interface Specification, section 6.3, includes
those ties, but the replay above leaves them out, so the three-point bound is
checked without them. The worst deferral with the ties counted is printed
beside it and is not checked.

12.2 Cases
----------

The cases are written by ``dv/model/gen_fair_cases.py`` on fixed seeds. Every
point is of the shortest kind (S = 64, D = 256, R = 16), every ring holds
4,096 records, and each context of the measured instance sweeps its own band
of 88 MHz with 12 points more than its share of the measured span (1,024
points on one instance, 480 on four). Every case waits 2,000 cycles between
the last submit and the enable, longer than the start bound of Interface
Specification, section 8.3, and the first point bounds of its section 6.3
together, so every first sweep has its first point ready at the enable. The
cases are listed in the following table.

================== ===== ========================================================
Case               Inst  Stimulus
================== ===== ========================================================
fair_weights_a     1     weights 12 5 8 2 2 13 9 10
fair_weights_b     1     weights 13 13 13 2 3 1 15 13, W and B backpressure of
                         20 %, response latency 2 to 24 cycles
fair_weights_c     1     weights 1 and 15 alternating
fair_queued_topup  1     weights 14 10 6 12 12 10 5 14, each context repeating
                         one sweep of two to four points from a queue topped
                         up every 50 cycles
fair_defer_equal   4     instance 0 with eight contexts of weight 4 against three
                         neighbours, each of one context, sweeping across its
                         bands with points of D = 256, 1,024 and 4,096
fair_defer_weights 4     the same with weights 5 10 8 8 2 12 7 4
fair_defer_high    4     instance 3 with weights 7 11 5 6 8 11 7 11 against
                         instances 0 to 2
================== ===== ========================================================

Every point has a guard of eight bins at D = 256 (56.25 MHz), the larger of
any pair, so each neighbour blocks about 112 MHz of the 800 MHz band. The
four-instance cases turn on the DAC trace as well, so the checks of section
2.4 apply to them.

In fair_queued_topup every context has its sweep running and three or four
copies queued before the enable. ``topup 0xff 4`` then runs 1,300 times with
waits of 50 cycles, so each context is read about every 100 cycles and kept
at four queued, and its sweep boundaries fall inside the measured span.

12.3 Results
------------

The figures are listed in the following table. They were printed by the
record checker in runs of the make targets named.

========================== ====== ===========================================
Make target                Result Figures
========================== ====== ===========================================
test-fair_weights_a        PASS   1,083 points backlogged, 828 windows, worst
                                  deviation 1.36 points (context 0, 49
                                  points against 50.36)
test-fair_weights_b        PASS   1,085 points backlogged, 830 windows, worst
                                  deviation 1.01 points (context 3, 6
                                  points against 7.01)
test-fair_weights_c        PASS   1,073 points backlogged, 818 windows, worst
                                  deviation 0.00 points
test-fair_queued_topup     FAIL   1,473 points backlogged, 1,218 windows,
                                  worst deviation 3.18 points (context 7, 40
                                  points against 43.18). The deferral replay
                                  finds 1,130 points passed over and a worst
                                  deferral of 6 points
test-fair_defer_equal      PASS   instance 0 of 576 points, 117 passed over,
                                  worst deferral 3 points, longest wait 5
                                  points, 153 passed on a tie
test-fair_defer_weights    PASS   instance 0 of 579 points, 148 passed over,
                                  worst deferral 3 points, longest wait 10
                                  points, 6 passed on a tie
test-fair_defer_high       PASS   instance 3 of 578 points, 139 passed over,
                                  worst deferral 3 points, longest wait 9
                                  points, 32 passed on a tie
========================== ====== ===========================================

The figures of test-fair_queued_topup were taken before a queued sweep
started in the cycle of the last selection ahead of it (Tayberry-NEXT Design
Review Results, section 4, IR-14), and this plan gives none of a later run.

``python3 dv/model/fair_faults.py build/tb <scratch>`` copies the output
folders of fair_weights_a, fair_defer_equal and fair_defer_high, plants one
fault in each copy and requires the named check to report it. The faults are
listed in the following table. Each was reported by its check when the
script was run after the make targets of section 12.3. The script is not part
of ``make test``.

============= ================ ===============================================
Fault         Case             Change
============= ================ ===============================================
share_burst   fair_weights_a   every record of the heaviest context among 512
                               moved to the front of them
defer_later   fair_defer_equal the most deferred point exchanged with the
                               point after it, records and sideband words
flags_cleared fair_defer_high  deferred flags of instance 3 cleared
============= ================ ===============================================

12.4 Limits
-----------

The share is measured only while every context is backlogged, so the rule that
a context leaving the backlog has its deficit reset is exercised only by the
deferral replay at the end of each case. A claim that falls because of an
abort or a disable would count as lost, so the directives refuse aborted
contexts and the cases never disable an instance. Points passed over on a tie
are reported but not counted. The longest wait exceeds three points in the
four-instance cases, because a point that has been passed over still waits for
contexts with larger deficits, and those are not deferrals under Interface
Specification, section 6.3. The one-instance cases have no conflicts, so their
deferral figure is zero and shows only that the replayed round robin matches
the observed order.

13 Scheduler Head Information
=============================

13.1 Check
----------

Two bound assertions on ``tnx_sched_info`` check each ready head. In every
cycle in which ``o_ready[c]`` is high, ``a_ready_word`` requires ``o_word[c]``
to be F[47:16] of the head point presented in that cycle, and
``a_ready_guard`` requires ``o_guard[c]`` to be the guard of Interface
Specification, section 6.1, computed from that point's window increment and
the GUARD_MIN and GUARD_BINS values presented in that cycle. A third
assertion, ``a_settings_write``, requires that every
change of either setting outside reset comes with ``i_guard_write`` in the
first cycle of the new value. The checker is compiled into every build that
contains ``tnx_sched``, the scheduler bench and both top-level builds. In the
top-level builds ``a_settings_write`` checks the register block, and in the
scheduler bench it checks only the bench's own drive.

The scheduler bench case ``settings`` changes GUARD_MIN and GUARD_BINS of
each instance at random, but only while the instance holds no pipeline credit
and takes no point, because the register block refuses the write at other
times. Like the register block, the bench raises ``i_guard_write`` for the
first cycle of the new value on each write. The four instances share eight
tones, so claims are often up during a change. The bench checks every claim
against the word of its head and the guard under the settings of the cycle
before the claim rose, and every issued point against the guard of its
claim. The case fails when no change met a claim that was up, or when no
claim rose after a change.

The context bench checks ``o_guard_write`` of the register block in every
one of its cases. The flag must rise exactly in the first cycle of each
accepted GUARD_MIN or GUARD_BINS write, and the settings must not change
without it. An accepted write gives exactly one flag, and a refused write or
a write to any other register gives none. The case ``guard`` writes new,
unchanged and reserved-bit values, uses byte offsets within both registers,
writes them while a point is in flight, writes the other global registers
and context registers at the same low offsets, and races 112 guard writes
against takes at offsets of 0 to 13 cycles, so that some are accepted and
some refused. It ends with 24 accepted guard writes, a third of them without
any host delay, and requires the write flag, which comes with the new value,
exactly one cycle before the write response rises.

The scheduler bench case ``guard_edge`` places a guard write in the cycle in
which a claim is raised. One instance runs with a single head at a time, and
each round starts with no pipeline credit held. The bench waits for the claim
to rise on the sideband and takes the cycle before it as the acceptance
cycle, provided no credit was held and no point was taken in it. It then
presents the new value with ``i_guard_write`` from the cycle of the rise, as
the register block presents a write accepted in the cycle before. Every
write changes GUARD_MIN or GUARD_BINS so that the guard of the waiting head
changes, over dwells of 256 to 2,048. The claim must carry the guard under
the old settings in that cycle, and the claim check of the bench requires the
claim of the next round to carry the guard under the new ones. Together with
the response timing of ``guard`` this gives the outcome of Interface
Specification, section 6.1, at the ports. A claim that rises in the cycle
before the response of a guard write rises carries the old guard.

At the top level, ``quad_guard_claims`` (section 4) rewrites GUARD_MIN and
GUARD_BINS of an instance while its urgent claim waits behind a neighbour.
Its ``claimguards`` check (section 2.4) compares every claim and active tone
on the sideband with the settings in force when the claim rose.

13.2 Results
------------

The results are listed in the following table.

======================== ====== ==============================================
Make target              Result Figures
======================== ====== ==============================================
test-sched-settings      PASS   23,224 settings changes, 23,215 of them while
                                a claim was up, 1,102 claims that rose after
                                a change, issues per instance 461 421 398 485
test-ctx-guard           PASS   75 accepted and 83 refused guard writes, 75
                                flags, 66 changes of value, then 24 accepted
                                writes with the flag one cycle before the
                                response, 1,103 checks, no error
test-sched-guard-edge    PASS   300 claims raised in the cycle of an accepted
                                guard write (208 GUARD_MIN, 92 GUARD_BINS),
                                each with the old guard, and 299 claims of the
                                following rounds under the new settings
test-quad_guard_claims   PASS   61,055 cycles, 16 records. Instance 0: 10
                                claims and 10 tones checked, 2 writes met a
                                claim, 2 claims under changed settings.
                                Instance 1: 6, 6, 2 and 1
test-quad_guards         PASS   195,102 cycles, four instances
test-fair_defer_equal    PASS   84,214 cycles, four instances
test-ctl_regs_access     PASS   one instance, GUARD_MIN and GUARD_BINS
                                written and read back
test-sig_rl_sweep        PASS   one instance
======================== ====== ==============================================

Two bench cases check the selection by taking part (Interface
Specification, section 6.3). ``test-sched-newcomer`` lets a context enter
the backlog at every offset around the end of a point and requires the next
point within the bench's start bound when another context takes part, and
fails on the RTL that waited for every head's scan (a 14-cycle gap).
``test-sched-guard-pass`` accepts a guard write in every cycle in which a
free context's claim rises while a conflicting context ranks ahead of it,
and requires the passed-over context to count its deferrals across the write
and become urgent after three. On the RTL that dropped the pass-over at the
write it failed with the context passed over by 24 points in a row, and it
passes with runs of three. The bench counts a pass-over without testing that
the context still takes part at the issue, as the specification now says.

The other scheduler bench cases (``test-sched-fairness`` to
``test-sched-ring-drop`` and ``test-sched-sblat3``) pass with both
assertions compiled in, and so do ``formal-sched-pair`` (bounded, depth 40
cycles), ``test-ctx-regs`` and ``test-ctx-reset``.

A head is ready only after four consecutive cycles in which it is valid and
``i_guard_write`` is low, and the guard pipeline takes the settings of three
cycles earlier. A claim raised in the first cycle of new settings or later
therefore takes the guard under them. The stale guard that the case met
before the write flag was added, a claim rising two cycles after the accept
with the old guard, no longer occurs.

13.3 Planted Faults
-------------------

The check was tried against the deliberate test bugs listed in the following
table. Each was applied to a copy of the RTL outside the repository and run
with ``test-sched-settings`` and ``test-sched-random`` of that copy, on the
seed of ``make`` and at the simulator's default error limit, which ends the
run at the first failed assertion. They are not part of ``make test``.

================ ============================ =================================
Fault            Change                       Reported by
================ ============================ =================================
ready_early      ``o_ready`` after three      ``a_ready_word`` at 21 ns in
                 valid cycles                 both cases (instance 0,
                                              context 0)
no_restart       ``i_guard_write`` ignored,   ``a_ready_guard`` at 54 ns in
                 so a settings change does    ``settings`` (instance 0,
                 not restart the head history context 0)
================ ============================ =================================

The case ``random`` passes with no_restart, because it never changes the
settings. Neither fault is reported by ``a_settings_write``, because both
leave the write flag of the bench in place.

13.4 Limits
-----------

Almost every settings change in the case falls while a claim is up, so few
claims rise within a few cycles of a change, and the bench's own claim check
is weak there. Before the write flag was added, it met the stale guard once
in 1,082 claims that rose after a change. The assertion checks every ready
head in every cycle and carries the case.

``quad_guard_claims`` writes the settings while a claim is up only four
times, twice per waiting instance, and it checks the guard that a claim
carries, not the cycle in which the new settings reached the scheduler.
The tone check of section 2.4 takes a point's guard from the settings that
may have been in force when the point was selected, as described in section
1, so a rewrite between a submit and its points is judged with the new
guard.

A claim raised in the cycle in which the write is accepted rises one cycle
later with the guard under the old settings, which is the outcome that
Interface Specification, section 6.1, gives. ``guard_edge`` checks it at the
ports of the scheduler and ``guard`` checks the response timing at the ports
of the register block. No top-level case places a guard write in that cycle,
because the host model cannot time a write against a claim, and the write
acceptance is not logged.

14 Sweep Start After a Submit
=============================

14.1 Bound
----------

Interface Specification, section 8.3, lets a sweep submitted to an idle
context start at most 1,147 cycles after the cycle in which the response of
its DESC7 write rises, and its section 5.3 starts a queued sweep in the cycle
of the last selection of the sweep ahead of it. The design keeps two tighter
bounds, derived from the job lengths of the shared engine (Tayberry-NEXT
Engine Design Description, section 3.7). An idle context starts at most
1,120 cycles after the response, and a head that has been next for J = 1,051
cycles behind a prepared sweep is prepared when the last point of that sweep
is taken. The bound assertions check the design's bounds, and the record
checker the specification's.

14.2 Checks
-----------

``tnx_ctx_checker`` holds the bound assertions, compiled into the context
bench and both top-level builds. A queue write for a context with nothing
queued or running arms the start check, and the next rise of
``s_axil_bvalid`` starts the count. ``a_start_bound`` requires the pop within
1,120 cycles of that rise, and ``a_start_after_response`` forbids it before
the rise. An abort of the context ends the check. The checker prints every
start delay that is the longest of the run so far.

``a_start_at_last_take`` requires the take of a sweep's last point to pop
the next descriptor when one is queued, and ``a_pop_queued`` forbids a pop
from an empty queue. ``a_head_prepared`` requires a head that has been next
for 1,051 cycles to be prepared at its pop. Its count restarts at every pop
and abort of the context and while the sweep ahead waits for its own
preparation. ``tnx_ctx_queue_checker`` compares every descriptor load with a
shadow descriptor of its context and requires the load within 10 cycles of
the pop (``a_load_bound``).

The record checker sees no write cycles, so it checks the bound on STATUS
reads (section 2.1). A context is known to be idle after a reset, an accepted
abort or a STATUS read with bits [3:0] clear, until its next accepted submit.
A submit made while it is known to be idle is checked on the first STATUS
read of the context whose preceding logged event lies 1,147 cycles or more
after the first logged event behind the submit. The response lies before
that event and the read is taken after the one before it, so the read is
taken after the latest start. Its queued count must not exceed the accepted
submits to the context between the two.

The context bench case ``cal`` ends with a start after a submit to an idle
context behind a busy engine. With the enable low no sweep ever ends. A
calibration load occupies the divider while contexts 1 to 7 submit, then
context 0 submits, and a new calibration load is accepted as soon as the
last one is answered. The top-level case ``ctl_start_bound`` does the same on
one instance through the host model, with a calibration table of two points
at a memory latency of one cycle. It then waits 1,200 cycles, reads ID and
reads STATUS of every context, so that the record checker checks the bound
on those reads. The context bench case ``sweepstart`` (section 18.2) checks
the starts at the end of a sweep and the first points that follow.

14.3 Results
------------

The longest starts after a submit to an idle context are listed in the
following table.

=============================== ===============================================
Run                             Longest start after the submit response
=============================== ===============================================
``make test-ctx-cal``           840 cycles
``make test-ctl_start_bound``   841 cycles
=============================== ===============================================

The deliberate test bug of a reciprocal at 40 steps, applied to a copy of the
RTL outside the repository and not part of ``make test``, lengthens each
reciprocal by 16 cycles. It was run against the engine before the heads were
prepared ahead, where ``a_start_bound`` failed at its bound of 1,147 cycles,
and has not been run against the current engine and its bound of 1,120. The
record checker was also run on a copy of the logs of ``ctl_start_bound`` in
which the STATUS read of context 0 after the wait showed one descriptor
queued. It failed with the bound, and the checker without the rule passed
the same logs.

14.4 Limits
-----------

The bounds were derived by reading the RTL and are not proved formally. The
longest start seen in simulation is 841 cycles, so the worst case of 1,120
cycles has not been reached. No run reports how long a head waited for its
preparation, so how close the design comes to J is not known.

The record checker checks the bound only where a case reads STATUS late
enough, and with a margin of the cycles between the response and the next
logged event and between the last logged event and the read. A design that
passes the bound by a few cycles is found only by the assertion.

``a_start_at_last_take`` covers the start at the last take of the sweep
ahead, not the start after a list error, which only the ``sweepstart`` case
of the context bench checks. The record checker checks the
start of a queued sweep only on STATUS reads taken after the first DAC
sample of the last point ahead of it (queued start, section 2.1). The first
point bounds of Interface Specification, section 6.3, are asserted for a
prepared head (``a_head_prepared``) and for an idle start that is not a list
sweep (``a_idle_first_bound``, section 19). The bound of J + 7 cycles for a
sweep that starts unprepared is checked only by the ``sweepstart`` and
``bounds`` cases, on their own scenarios. The model's bank window after
a submit is described in section 1.

15 Continuous Integration
=========================

CI runs ``.ci/run``. It installs ccache, NumPy and SciPy where they are
missing, the Python packages in the user site where the system Python
refuses pip, fails when a tool is missing, and runs ``make lint elab test
coverage formal mutants`` with ``JOBS`` set to the number of cores and
``MUTANT_JOBS`` to three quarters of it, two at least. The targets run one
after another, and each spreads its own jobs over the cores.

``.ci/run`` was run on a clean clone of main at commit 60013d7, which holds
366 tests, 32 proofs and 126 mutant rows, with an empty HOME on two cores
(``taskset -c 0,1``), beside the layout of the distance-to-fault preparation
stage on the other cores. It took 4,699 s and ended with exit 0. It printed
366 passed and 0 failed in ``make test``, passed both coverage reports (the
engine 100.00 % of lines and branches with 22 of 22 cover points over 150
cases, the distance-to-fault engine 99.40 % of lines and 100.00 % of
branches with 27 of 27 over 127 cases) and 32 of 32 proofs, and killed
every mutant row or proved it equivalent, with m76 waived (118 killed, 7
proved equivalent). Lint, elab, test, coverage and formal had ended within
41 minutes, and the mutants took the remaining 37. Later commits change
documents only. An earlier two-core run at commit e270d30 took 5,318 s
under heavier load on the other cores.

``make test`` holds 366 tests: 89 unit-bench targets (62 of the engine, the
model self-test included, and 27 of the distance-to-fault engine) and 277
top-level cases (150 of the engine, of which 21 run on the four-instance
build, and 127 of the distance-to-fault engine). ``make formal`` holds 32
entries, and ``dv/mutants/mutants.tsv`` holds 126 rows, 90 of the engine and
36 of the distance-to-fault engine.

15.1 Shared Runs and Builds
---------------------------

Every top-level case of both blocks runs once. The testbench builds carry the
coverage instrumentation of section 9.1, ``make test`` runs each case and then
the record checker, and ``make coverage`` merges the same runs. A run is kept
in ``build/tb/<case>`` with its verdict in ``verdict.txt``. ``make test``
removes every verdict first and so runs each case afresh. ``make test-<case>``
and ``make coverage`` run a case again only when its build, its case file or
``dv/tb/tb.mk`` changed, and the record checker runs at every ``make
test-<case>``.

The Makefile exports ``OBJCACHE=ccache`` when ccache is installed and
``CCACHE_DIR=build/ccache``, so every C++ compile of a Verilator build goes
through the cache in the build folder. The mutant copies use the same cache
and the same compiler flags as ``make test``, so their unmutated copy takes
its objects from the cache, and a mutant recompiles only the files whose
compiler input changed. A fault that adds or removes a signal changes the
model's class header, which every file of the model includes, so such a
mutant recompiles its whole bench. Verilator's output split and grouping
are left at their defaults. A finer split was tried on the context bench,
and it made a build from an empty cache dearer by more than it saved when
one file changed.

The context bench compiles its model without optimization, because its
test program is a single coroutine that takes minutes to compile with
``-Os`` while every case runs in seconds. The other benches keep
Verilator's flags, under which their longer cases run several times faster.

15.2 Order of Jobs
------------------

Jobs that take longest start first, so that none of them is left running
alone at the end of a target. ``make test`` starts the top-level cases
before the unit benches, the four-instance cases first, because their
build and runs are the longest. ``make formal`` runs the proofs of both
blocks in one parallel run, starting with ``ctx-late-reach``,
``sched-defer`` and the other proofs that took longest. ``make mutants`` starts the rows whose test is a top-level
case, because each rebuilds the whole testbench.

15.3 Make Targets
-----------------

Every CI target covers both blocks. ``make lint`` runs Verilator ``-Wall``
and slang on the shipped builds of ``tnx_top`` and ``tnx_dtf`` and on their
synthesis builds with the SRAM macros. ``make elab`` reads the design into
Yosys and fails on a latch, a combinational loop, an undriven or a multiply
driven net. Both also take the four units with size parameters at their
layout sizes from ``syn/config.mk``, and check that one out-of-range value of
every size parameter stops elaboration (Tayberry-NEXT Engine Design
Description, section 6.2).

``make test`` runs every unit bench and top-level case and ends with one line
``N passed, N failed``. A failing test that is listed under known issues in
the README does not fail the run. The top-level cases of both blocks run on
coverage builds, and ``make coverage`` merges those runs (section 15.1).
``make coverage`` measures line and branch coverage of each block's RTL over
its top-level cases, and fails below 90 %, on an unreached cover point, or on
an exclusion whose line text has moved.

``make formal`` runs the SymbiYosys proofs of the scheduler, the record
writer, the demodulator queues, the descriptor queues, the preparation
spacing and first-point grant of the context unit, and of the
distance-to-fault engine's job queue and buffer ownership (sections 11 and
16.3). ``make mutants`` runs the deliberate faults of
``dv/mutants/mutants.tsv`` against their tests, ends with ``N killed, N
proved equivalent, N waived, N survived`` and fails on any survivor.

16 Distance-to-Fault Engine
===========================

The distance-to-fault engine has its own reference model, bench and cases
(Tayberry-NEXT Testbench, section 10), unit benches of the
transform, sample preparation, output conversion and register units, bound
checkers in ``dv/dtf/checkers/``, proofs in ``dv/dtf/formal/`` and coverage
in ``dv/dtf/coverage/``. Its targets join ``make test``, ``make coverage``,
``make formal`` and ``make mutants``.

16.1 Targets
------------

The accuracy limits of the specification (Tayberry-NEXT Engine Interface
Specification, section 14.4.3) are checked on every bin of every job of every
top-level case against the direct double-precision sum, which the model also
compares with SciPy's chirp-Z transform. The measured figures are listed at
the end of this section with the make target that measured each. The
throughput case (``test-dtf-throughput``) passes when the cycles from the
submit's response to the last write response at the ports or RESULT_CYCLES is
at most 100,000. RESULT_CYCLES is an upper bound on the cycles from the job's
start to its last write response, but the port figure is not, because a job
starts at least two cycles before the B transfer of its submit (Interface
Specification, section 14.6.2). A job a few cycles over the limit could
therefore pass on the port figure.

The transform unit's bench also checks the kernel and input transforms,
read from the buffers after their passes, against NumPy. Its limit for
them, 105 dB below full scale, belongs to the bench and not to the
specification, and so does its floor limit for the bins, 100 dB below P.
The worst transform value seen is 112.2 dB below full scale. Its case
``concentrated`` runs kernels with b of -1/2, 1/4, 0 and 2^-32, whose transforms hold a few large
bins and the rest 60 to 70 dB lower, with N = 2, N = 21 and an impulse
(Tayberry-NEXT Design Review Results, section 5, DTF-6).

The measured figures are listed in the following table. Its accuracy limits
are referred to P, the sum of w_k abs(G_k). A floor is the worst complex error
relative to P in the bins outside the band within 40 dB of P, which the
checker prints as ``outside_band`` in its ``figure`` line. The worst over all
bins, printed as ``error``, also takes the bins of the band.

+------------------------------+----------------+--------------------------+--------------------------------+
| Quantity                     | Limit          | Measured                 | Make target                    |
+==============================+================+==========================+================================+
| Cycles from start to the     | 100,000        | 76,554 (RESULT_CYCLES),  | ``test-dtf-throughput``        |
| last write response, N =     |                | 76,551 from the submit's |                                |
| 1,601, M = 2,048, reads      |                | response at the ports    |                                |
| answered after 64 cycles     |                |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Bins within 40 dB of P,      | 0.05 dB, 0.3   | 0.0047 dB, 0.0558 degree | ``test-dtf-budget_twiddle``,   |
| worst over the 403 jobs of   | degree         |                          | ``test-dtf-budget_search``     |
| the top-level cases other    |                |                          | (worst cases)                  |
| than the window edge cases   |                |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Complex error of every bin,  | 85 dB below P  | 0.573 of the limit, at a | ``test-dtf-floor_one_strong``  |
| worst share of the allowed   | plus output    | bin near P where the     | (worst case),                  |
| error, cases other than the  | rounding       | rounding of the output   | ``test-dtf-budget_kernel_bias``|
| window edge cases            |                | codes leads, and 0.072 in|                                |
|                              |                | budget_kernel_bias       |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Single reflections at -20,   | 85 dB          | 122.6 dB in the bins     | ``test-dtf-level_20db``,       |
| -40 and -60 dB, complex      |                | more than 40 dB below P  | ``test-dtf-level_40db``,       |
| error below P                |                | and 88.1 dB over all     | ``test-dtf-level_60db``        |
|                              |                | bins, at each level      |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| One entry kept alone at a    | 85 dB below P  | 0.555 of the limit, and  | ``test-dtf-il_lone_middle``    |
| window edge, at entry 10 and | plus output    | 0.0030 dB and 0.0158     | (worst case),                  |
| in the middle, extreme codes | rounding,      | degree in the band       | ``test-dtf-il_edge_codes``,    |
| at an edge, worst share of   | 0.05 dB, 0.3   |                          | ``test-dtf-il_lone_edge``,     |
| the allowed complex error    | degree         |                          | ``test-dtf-il_edge_alone``,    |
|                              |                |                          | ``test-dtf-il_edge_high``      |
+------------------------------+----------------+--------------------------+--------------------------------+
| Entries at -100 and -110 dB, | 85 dB below P  | 0.397 of the limit       | ``test-dtf-input_level_floor`` |
| a -80 dB reflection and the  | plus output    |                          |                                |
| most negative code, complex  | rounding       |                          |                                |
| error                        |                |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| -40 dB at bin 300 with -80   | 85 dB floor,   | 123.0 dB floor outside   | ``test-dtf-level_40_80db``     |
| dB at bin 900                | 0.05 dB, 0.3   | the band, band bins      |                                |
|                              | degree         | within 0.0006 dB and     |                                |
|                              |                | 0.0016 degree            |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Zoomed span, open end        | 85 dB floor,   | 123.1 dB floor           | ``test-dtf-zoom_open_end``     |
| outside it, faults at 0.001  | 0.05 dB, 0.3   |                          |                                |
| and 0.0003                   | degree         |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Reflection at half-bin       | 0.05 dB        | 0.0000 dB                | ``test-dtf-half_bin_window0``  |
| positions, peak against the  |                |                          | to                             |
| reference maximum, each      |                |                          | ``test-dtf-half_bin_window3``  |
| window                       |                |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Threshold flags of decided   | reference flag | 199, 70 and 76 bins, all | ``test-dtf-threshold_deep``    |
| bins more than 40 dB below   | of every       | with the reference flag  |                                |
| P, at three thresholds       | decided bin    |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+
| Transform unit against       | 100 dB, the    | 130.1 dB random, 109.1   | ``test-dtf-fft-random``,       |
| NumPy, worst floor below P   | bench's own    | tones, 117.7 growth,     | ``test-dtf-fft-tones``,        |
| of each unit case            | limit          | 110.5 extremes, 127.5    | ``test-dtf-fft-growth``,       |
|                              |                | stall, 118.2 abort,      | ``test-dtf-fft-extremes``,     |
|                              |                | 138.9 rate and 112.5     | ``test-dtf-fft-stall``,        |
|                              |                | concentrated             | ``test-dtf-fft-abort``,        |
|                              |                |                          | ``test-dtf-fft-rate``,         |
|                              |                |                          | ``test-dtf-fft-concentrated``  |
+------------------------------+----------------+--------------------------+--------------------------------+
| Reference model, direct sum  |                | within 1.1e-9 of P       | every ``test-dtf-*`` case      |
| against SciPy's chirp-Z      |                |                          |                                |
| transform                    |                |                          |                                |
+------------------------------+----------------+--------------------------+--------------------------------+


16.2 Cases
----------

The block has 127 top-level cases. Each is run by ``make test-dtf-<case>``
and judged by the bench's checker (Tayberry-NEXT Testbench, section 10.5),
and the sections named in the tables below are those of the Interface
Specification. Window codes 0 to 3 select the rectangular, Hann, Kaiser beta
6 and Kaiser beta 13 windows, and reflection positions are given in bins of
the output spacing.

The 101 cases listed in the following table are written by
``dv/dtf/model/gen_dtf_cases.py`` on fixed seeds.

======================= ==========================================================
Case                    Checks
======================= ==========================================================
reg_access              reset values of every readable register, the bits that
                        each staging field keeps, with the low address bits
                        ignored, SLVERR for writes to read-only registers and for
                        accesses to unmapped addresses, the three bits of
                        IRQ_ENABLE, an IRQ_STATUS clear, and an abort and an empty
                        CTRL write with no job, which change nothing (section
                        14.5)
submit_errors           staged fields that fail each check of codes 2 to 10, and
                        pairs of failing checks that give the lower code, each
                        refused while JOB_COUNT and STATUS stay 0. A ring of 2^16
                        entries with start 65,535 and a stride of 4,096 are then
                        accepted and run, and a refused submit after it leaves
                        JOB_COUNT at 1 (section 14.6.1)
single_on_bin           N 201, M 128, one reflection of 0.5 on bin 40, rectangular
                        window, output dumped
single_between          the same at 40.37 bins with the Hann window
double_on_bins          N 300, M 200, reflections of 0.4 and 0.1 on bins 30 and
                        150, Kaiser beta 6
double_between          N 300, M 200, reflections of 0.4 and 0.05 at 30.5 and
                        97.25 bins, Kaiser beta 13
open_end                N 401, M 256, an end of 0.7 at bin 180 behind a fault of
                        0.02 at 60.6 bins, Hann window, LOSS_START -512 and
                        LOSS_STEP 12
short_end               N 401, M 256, a short end of -0.8 at 200.25 bins and a
                        fault of 0.03 at bin 20, Kaiser beta 6, CHIRP_A offset by
                        16 bins
close_pair              N 128, M 96, two reflections of 0.5 one bin apart at the
                        bin spacing of N, rectangular window
random_window0          random coefficients from -40 to +6 dB with random phases,
                        chirp and phase words and ignored entry bits, N 150, M
                        200, window code 0
random_window1          the same with N 333, M 129, window code 1
random_window2          the same with N 517, M 300, window code 2
random_window3          the same with N 260, M 511, window code 3
half_bin_window0        N 401, M 512, one reflection of 0.5 at 300.5 bins, so bins
                        300 and 301 are equal in the reference and the peak bin
                        must lie within 0.05 dB of the reference maximum, window
                        code 0
half_bin_window1        the same with window code 1
half_bin_window2        the same with window code 2
half_bin_window3        the same with window code 3
zoom_open_end           N 1,601, M 2,048, Kaiser beta 13, an open end of 0.3 at
                        bin 3,000, outside the span, and faults of 0.001 and
                        0.0003 at bins 700 and 1,500.3 inside it
level_20db              N 1,601, M 2,048, Kaiser beta 6, one reflection at -20 dB
                        on bin 700, threshold 10 dB below it
level_40db              the same at -40 dB
level_60db              the same at -60 dB
level_40_80db           N 1,601, M 2,048, Kaiser beta 6, reflections at -40 dB on
                        bin 300 and -80 dB on bin 900
il_edge_alone           N 2,048, M 2,048, every entry substituted except entry 0
                        at code 0, once with the Hann window and once with Kaiser
                        beta 13, so the only entry sits at the smallest window
                        value
il_edge_high            N 2,048, M 2,048, Hann window, entry 0 at 0 dB and the
                        other 2,047 at -80 dB, then at -90 dB, with random phases
il_lone_edge            nine jobs with one entry kept and every other entry
                        masked (flags 0x01, 0x80 or 0x81 under mask 0x81, with
                        codes up to the largest). The kept entry is k = N - 1
                        with each window at N 2,048 or 2,047, entry 10 with each
                        window, and entry N - 11 with Kaiser beta 13 at N 1,500.
                        Two rectangular jobs are the control. The kept codes run
                        from -20 to +6 dB with one clipped, M is 1, 300 or 2,048,
                        and three jobs have random chirp and phase words
il_lone_middle          odd N of 3, 5, 1,025 and 2,047 with only the middle entry
                        kept, where every window is 1, with each window and codes
                        from -60 to +6 dB, one of them clipped, then entry 1,024
                        of N 2,048 alone with the Hann window
il_edge_codes           thirteen jobs of N 2,047 or 2,048 with two entries kept or
                        one. The largest code of the job sits at an edge while a
                        smaller code in the middle sets the windowed level, with
                        the Hann window and Kaiser beta 13, once at code 524,287,
                        which is clipped. In five jobs the windowed code of the
                        middle entry lies less than one code from that of the
                        other entry, above and below it with Kaiser beta 6 and
                        with Hann at the edges, and above it with Kaiser beta 13
                        at entry 10. The most negative code sits at an edge beside
                        a middle entry at -20 dB or an entry at -160 dB, then
                        alone, where every bin saturates low and must not be a
                        zero result, and alone with LOSS_START 524,287, which
                        lifts the bins to -172.8 dB (Hann) and -150.1 dB (Kaiser
                        beta 13)
input_rounding          N 2,048, M 2,048, rectangular window, chirp and phase
                        words 0. Entries 0 and 1 sit at code 0 with phases 0 and
                        32,768 and cancel, and entries 2 to 2,047 sit at code
                        -145,039 and phase 8,192, then at code -147,500.
                        THRESHOLD is the largest code, so no bin is flagged
                        (section 14.4.3)
threshold_floor         the first job of input_rounding with THRESHOLD -150,000,
                        then N 777, M 64, Hann window, CHIRP_B at the bin
                        spacing of 2N, the other chirp and phase words 0, phases
                        0 and THRESHOLD -204,800. Each code is -91,908 less the
                        window's attenuation in codes, rounded, so every
                        windowed code is equal and no entry is clipped
                        (section 14.4.3)
threshold_deep          N 662, M 201, Kaiser beta 6, random chirp and phase
                        words, reflections at -5 and -40 dB over a -140 dB
                        floor, so that 20 bins lie more than 100 dB below P.
                        THRESHOLD at the largest code, then 640 codes above the
                        reference code of bin 21, 110.2 dB below P, then at the
                        most negative code (section 14.4.3)
floor_sweep_shallow     the fields and entries of input_rounding in six jobs
                        whose entries 2 to 2,047 sit at -150,000, -146,000,
                        -144,871, -144,846, -142,000 and -138,000. The third
                        and fourth lie 12 codes either side of half a step of
                        the top 24 bits of a sample, so the rounding errors of
                        entries 2 to 2,047 add up in every bin (section
                        14.4.3)
floor_sweep_middle      the same with codes 12 either side of half a step of
                        the top 27, 26 and 25 bits, -163,366, -163,341,
                        -157,201, -157,176, -151,036 and -151,011
floor_sweep_deep        the same with codes -175,000, -170,667, -169,531,
                        -169,506, -166,333 and -162,000, the third and fourth
                        either side of half a step of a 28-bit sample
floor_chirp_shallow     N 2,048, M 2,048, rectangular window, five jobs with
                        random chirp and phase words and a random bin m0.
                        Every entry is phased so that its term at m0 has the
                        same phase, except a pair at code 0 that cancels
                        there, or in the fourth job an entry at code 0 and two
                        at -6,165. The other entries sit at -147,950, where
                        rounding the chirped samples to the top 24 bits loses
                        most at m0 in the model (section 14.4.3)
floor_chirp_deep        the same with the other entries at -172,625, chosen
                        for 28 bits, and CHIRP_B 0x80000000 in the last job,
                        where they sit at -169,525
floor_window_m1         M 1 with windows 1 to 3 and random chirp and phase
                        words. Every entry is phased to add up at bin 0, except
                        a pair in the middle that cancels (for odd N one entry
                        at code 0 in the middle, for N 2 entry 0 beside one
                        weak entry). Six jobs of N 2,048 have the other entries
                        near -172,600 or -147,950, chosen for 28 and 24 bits,
                        and six have N of 2, 3, 8, 17, 33 and 64 (section
                        14.4.3)
floor_one_strong        N 2,048, M 2,048, random chirp and phase words, one
                        entry at code 0 in the middle and the others phased to
                        add up behind it at a random bin, so that P lies close
                        to the largest windowed sample. The others sit at
                        -172,600 or -172,625 with each window, then at -141,800
                        with the rectangular window and the strong entry
                        clipped from code 9,000 (section 14.4.3)
acc_slow_chirp_end      N 2,048, M 2,048, CHIRP_B 0x300 and then -0x200, so the
                        kernel barely turns and its transform holds one peak
                        with inexact bins 70 dB or more below it. Two adjacent
                        entries cancel at every bin, at the end of the input and
                        then at its start with a loss ramp (section 14.4.3)
acc_slow_chirp_short    the same with CHIRP_B 1 at N 2,048 and M 1, and at N
                        1,025 and M 2,048, where the kernel has a gap
acc_half_turn_offset    CHIRP_B 0x80000100 and 0x7FFFFFF0, a kernel of two
                        lines, with two entries of one parity cancelling at bin
                        1 and two adjacent ones cancelling at bin 2,046
acc_eighth_turn         CHIRP_B 1/8 + 0x10 with entries 2,039 and 2,047
                        cancelling at bin 15, then CHIRP_B -1/4 + 0x10 with the
                        Hann window and entries 0 and 1 at codes 6,144 and
                        -6,186, whose windowed values tie, cancelling at bin
                        2,044
acc_const_kernel_rest   chirp words 0, a pair that nearly cancels, and the other
                        entries at one phase and at codes -154,000 or -161,000,
                        near two steps and one step of a 28-bit sample. The
                        pair is entries 0 and 3, then 2,044 and 2,047
acc_window_rest         the same with Kaiser beta 13 and the Hann window, a pair
                        in the middle and the other entries at 45 degrees, which
                        the window spreads over every level down to its smallest
                        value
acc_full_scale_45       two clipped entries at 45 and 225 degrees that cancel,
                        beside 2,046 entries at the most negative code without a
                        flag, then 2,048 clipped entries with CHIRP_B 1/4, so
                        that every sample lies on a multiple of 45 degrees, which
                        cancel at every fourth bin, with LOSS_START 494,287 and
                        LOSS_STEP -13
acc_tiny_lengths        N 2 with M 2,048 and CHIRP_B 8, the two entries
                        cancelling at bin 920, and N 2 with M 1 and Kaiser beta
                        13
acc_strong_end          random chirp and phase words, one clipped entry at k =
                        2,047 or at k = 0, and the other entries at code -155,000
                        adding up behind it at bin 0 or at bin 2,047, with the
                        rectangular window and then Kaiser beta 6
throughput              N 1,601, M 2,048, Hann window, reads answered after 64
                        cycles and no backpressure (section 14.9)
length_limits           six jobs with N and M of 2 and 1, 33 and 32, 33 and 33, 64
                        and 1, 2 and 63, and 40 and 25, so L is 64 or 128 with N +
                        M - 1 at and above 64, random words and coefficients,
                        outputs dumped one entry past M
max_size                N 2,048, M 2,047, L 4,096, random coefficients, Kaiser
                        beta 13
length_boundaries       six jobs whose N + M - 1 is 2,048, 2,049, 2,048, 2,049,
                        1,024 and 2,048, among them N 2,048 with M 1 and N 2 with
                        M 2,048
chirp_edges             six jobs of N 150 and M 140 with CHIRP_A and CHIRP_B at 0,
                        2^31 and all ones and mixed, and at 2^31 - 1 with 1
full_scale              N 2,048 at the +6 dB full scale: every entry in phase, so
                        all add up in bin 0, alternating signs with CHIRP_B at one
                        half turn, entries at 1.5 times full scale that are
                        clipped, and alternating entries with small phase offsets
                        at the band edge under Kaiser beta 13
chirp_half_n2           CHIRP_B 0x80000000 (b of minus one half), N 2, M 2,048 (L
                        4,096), Hann window, CHIRP_A 0, PHASE_G0 0xEA7449B6,
                        PHASE_G1 0x6399A254, LOSS_START -321 and two random
                        entries (sections 14.4.1 and 14.4.3)
chirp_half_n21          b of minus one half, N 21, M 1,501. A Hann job with a
                        reflection of 0.5 on bin 700 and one 86 dB below it on
                        bin 701, which leaves the odd bins 88 dB below P after
                        entry rounding, and a Kaiser beta 6 job of random
                        coefficients
chirp_half_windows      ten jobs of N 2 to 64 and M 63 to 2,048 with random
                        CHIRP_A, PHASE_G0 and PHASE_G1: every window at b of minus
                        one half, then CHIRP_B at 0x80000001 and 0x7FFFFFFF, with
                        random coefficients or two reflections on or between bins
ring_wrap               four rings of 2, 16, 64 and 256 entries that wrap at the
                        ring end, cross a 4 KB page and start in the upper half of
                        a 16-byte line (section 14.7.1)
strides                 N 70, M 50 at strides 16, 24, 64, 4,096 and 8, three of
                        the inputs starting in the upper half of a 16-byte line
address_high            an input above 4 GB that wraps at 2^40 to address 0, an
                        output at 0x7F_0000_0000, and a stride-40 input with an
                        output above 2^39
address_width_33        on the 33-bit build, IN_ADDR_HI 0xFE and OUT_ADDR_HI 0x81
                        read back while only the low 33 bits reach the bus, output
                        dumped (section 14.5.2)
subst_clip              N 200, M 150 with random flags on 30 % of the entries,
                        flag mask 0x85 and then 0, entries at exactly +6 dB and
                        one code above it, and ignored bits set
all_subst               every entry substituted, so every bin is a zero result,
                        RESULT_PEAK 0, RESULT_PEAK_MAG 0x80000, RESULT_FIRST none
                        and RESULT_SUBST 60
loss_threshold          N 256, M 300, Hann window, three jobs with loss ramps of
                        -3,000 by -40, 524,000 by 300 and -524,000 by -300, the
                        last two saturating high and low against thresholds at the
                        top and bottom codes
queue_second            a job submitted while another runs waits and then starts,
                        staging writes during the run change neither job, and
                        RESULT_WRITTEN reads 64 at the end
queue_full              with reads answered after 20 to 60 cycles, a third submit
                        while one job runs and one waits is refused with code 1,
                        and a submit after the first job has ended is accepted
queue_end_race          with a job running and one waiting, 300 back-to-back
                        submits of a third job across the end of the first,
                        refused as full until one is accepted, and JOB_COUNT 3 at
                        the end (section 14.8)
queue_length_swing      eleven jobs with random chirp and phase words and random
                        coefficients or two reflections. From the third job on,
                        each is staged while two jobs are queued and submitted
                        once the older of them has ended. L swings between 64,
                        128, 2,048 and 4,096, so consecutive jobs meet every
                        pair of parities of log2 L in the buffer roles, and the
                        window changes at every job. STATUS shows a running and
                        a waiting job after the second submit, and JOB_COUNT
                        reads 11 at the end (section 14.6.2)
queue_submit_transform  twelve jobs under read and write latency of 4 to 60
                        cycles and backpressure of 30 to 40 % on all five
                        channels. Each is staged and submitted while the job
                        before it is in pass 2 or 3, from the first cycle of
                        the pass to 0.999 of the way through. Behind each of
                        the six jobs of L 1,024 or more, STATUS shows a running
                        and a waiting job and a further submit is refused with
                        code 1, and behind a short job, which may have ended,
                        STATUS is logged only. Writes to OUT_COUNT, IN_COUNT,
                        CHIRP_B and JOB_CTRL and an IRQ_STATUS clear follow
                        each submit, and the staging writes belong to no job.
                        Jobs 0, 3, 6 and 9 set JOB_CTRL[8], and JOB_COUNT reads
                        12 at the end (section 14.8)
abort_pass1             an abort in pass 1 with a job waiting, reads answered
                        after 200 to 300 cycles. The running job ends aborted, the
                        waiting job is discarded, IRQ_STATUS shows the aborted
                        bit, and the next submit runs as job 2 (section 14.6.3)
abort_pass2             the same in pass 2
abort_pass3             the same in pass 3
abort_pass4             the same in pass 4, with M 1,800 and W backpressure of 60
                        %
abort_pass5             the same in pass 5, with responses held back 1,500 cycles
abort_error_race        16 aborts placed 96 to 156 cycles after the submit in
                        steps of 4, with a read error on the first input line
                        answered after 100 cycles. Each job ends aborted or with a
                        read error
abort_then_submit       a submit right after an abort, with responses held back
                        2,000 cycles, waits behind the aborted job, and a second
                        submit is refused with code 1 while the aborted job ends
abort_read_stream       40 aborts of a stride-24 job of N 2,000 while its
                        single-beat reads stream out, 12 at steps of 7 cycles and
                        28 at random times with read latency and AR and R
                        backpressure
abort_submit_same_write a CTRL write that sets submit and abort while a job runs,
                        refused with code 2, and the running job ends aborted
abort_transform_queued  30 rounds, each an abort of a running job in pass 1, 2 or
                        3 with the next job staged before the abort and
                        submitted right after it, so that the submit meets the
                        end of the aborted job just before or just after it.
                        Eighteen fixed rounds, each followed by a job of
                        another L, place the abort from the first cycle of the
                        pass to stage boundaries and into the last stage, and
                        in pass 1 in the kernel transform after the load has
                        ended. Twelve random rounds place it anywhere in the
                        pass. Each aborted job ends with the aborted code, the
                        next job ends done, IRQ_STATUS reads the aborted bit
                        alone before its clear, and JOB_COUNT reads 60 at the
                        end (sections 14.6.3 and 14.8)
read_error              a read error on the line of entry 333 ends job 0 with code
                        3 and RESULT_WRITTEN 0, sets the error bit and ``irq``,
                        and the waiting job then runs (section 14.7.1)
read_error_single       a read error on the last entry of a stride-24 job, read in
                        single beats
decode_errors           DECERR on an input read, which ends the job with code 3,
                        and on write burst 1, which ends the next with code 4
write_error             a write error on burst 9 of M 700 under B backpressure,
                        which stops new bursts and ends the job with code 4 and
                        the written entries counted, then a job that runs normally
                        (section 14.7.2)
write_error_last        a write error on the last burst, an odd one of M 95, with
                        RESULT_WRITTEN 64
reset_idle              resets alone with a read or a write in the first cycle
                        after each, the reset values read back, and a submit in
                        the first cycle after a reset that runs the reset staging
                        values (N 2, M 1, address 0) (section 14.2)
reset_mid_job           a reset in pass 3 with a job waiting and a reset with
                        write bursts outstanding, each followed by an access in
                        the first cycle, and then a full job
reset_every_pass        a one-cycle reset in each of the five passes, with a read
                        in the first cycle after it, and then a full job
interrupts              the done bit only for a job with JOB_CTRL[8] set, ``irq``
                        following IRQ_ENABLE, the aborted bit beside the done bit,
                        clears of one bit at a time, and ``irq`` rising at the end
                        of a job with its done bit enabled (section 14.6.4)
peak_below_band         N 100, M 64, Kaiser beta 13, one reflection at bin 110,
                        outside the span, so every bin lies far below P
random_jobs_61          five random jobs of N 2 to 700 and M 1 to 700, two queued
                        at a time, with random windows, strides, rings, flag
                        masks, loss ramps, thresholds, chirp and phase words,
                        random coefficients or two reflections, random read and
                        write latency and backpressure on all five channels
random_jobs_62          the same on seed 62
random_jobs_63          the same on seed 63
random_jobs_64          the same on seed 64
random_jobs_65          the same with three jobs of N and M from 1,000 to 2,048
random_jobs_66          the same on seed 66
random_aborts_81        eight random jobs, one at a time, each aborted at a random
                        time within its run, so each ends done or aborted
random_aborts_82        the same on seed 82
mem_latency_split       separate read and write latency ranges, one far longer
                        than the other in each direction, then single-beat reads
                        after exactly 200 cycles, and every job ends done
                        (section 14.7)
read_error_beat         a read error on a single beat inside a burst, on the
                        first beat of a job, on the last beat holding one entry
                        and after a ring wrap. Each job ends with a read error
                        and writes nothing, and the waiting and later jobs end
                        done (sections 14.6.2 and 14.7.1)
ignored_fields          one job run with default fields, with random BID, RID,
                        WSTRB, AWPROT and ARPROT, and with IDs of 15, WSTRB 0
                        and protection 7 gives the same entries and results
                        (sections 14.3 and 14.5.1)
lite_same_cycle         52 register writes and reads accepted in one cycle, each
                        read judged by the register values of its accept cycle
                        (sections 14.5.1 and 14.8)
reset_mid_traffic       resets with read beats outstanding, a read burst split,
                        a write burst split and write responses outstanding, each
                        followed by an access in the first cycle after it, and a
                        job after them that ends done (sections 14.2 and 14.8)
reset_cut_access        resets that cut register accesses accepted and
                        unanswered. No response of a cut access appears, and
                        later writes take neither its address nor its data
                        (sections 14.2 and 14.8)
======================= ==========================================================

input_rounding passes. Each component of entries 2 to 2,047 lies below half
a step of the top 24 bits of a sample, so a transform input of 24 bits would
lose these entries together, while the reference lies 81.4 dB below P in the
first job and 83.8 dB below P in the second. The worst complex errors are
0.295 and 0.615 of the limit (``test-dtf-input_rounding``). threshold_floor
passes. Its first job is that of input_rounding, and none of its bins is
decided (Interface Specification, section 14.4.3), because the reference
code of every bin lies 4.8 dB above THRESHOLD and the smallest magnitude
within the limit lies 9.5 dB below the reference. In its second job the even
bins from bin 2 on are nulls of the window response, filled only by the
rounding of the codes, 109 to 155 dB below P. The limits of these 31 bins
reach zero, so none of them is decided, and bin 0 and the 32 odd bins are
decided and carry the reference flag (``test-dtf-threshold_floor``).

threshold_deep passes. Its three jobs decide 201, 72 and 78 of the 201 bins.
With THRESHOLD at the largest code every bin is decided without the flag,
among them the 20 bins more than 100 dB below P. With THRESHOLD 640 codes
above bin 21 and at the most negative code, 70 and 76 bins outside the band
are decided and carry the flag. They all lie within 85 dB of P, because the
limit of a deeper bin reaches a zero result, which has no flag
(``test-dtf-threshold_deep``).

The seven floor cases pass. Their worst shares of the complex error limit,
each measured by ``make test-dtf-<case>``, are listed in the following table
with the job and bin where they occur.

======================= ========== ====== =====
Case                    Worst      Job    Bin
======================= ========== ====== =====
floor_sweep_shallow     0.013      3      0
floor_sweep_middle      0.012      0      0
floor_sweep_deep        0.016      0      0
floor_chirp_shallow     0.549      0      1,005
floor_chirp_deep        0.530      2      1,325
floor_window_m1         0.252      7      0
floor_one_strong        0.573      1      657
======================= ========== ====== =====

The nine ``acc_`` cases place a job's fixed-point errors where they can add
up at one bin while P stays small. The first four use kernels whose
transform holds a few peaks and many inexact bins far below them, and the
others use weak entries at one phase, clipped and most negative codes, the
shortest lengths and a strong entry at one end of the input. Their worst
shares of the complex error limit, each measured by ``make
test-dtf-<case>``, are listed in the following table with the bin where each
occurs, for each of the two jobs. All nine pass.

======================= ====== ===== ====== =====
Case                    Job 0  Bin   Job 1  Bin
======================= ====== ===== ====== =====
acc_slow_chirp_end      0.137  157   0.105  307
acc_slow_chirp_short    0.000  0     0.092  1,952
acc_half_turn_offset    0.118  734   0.154  2,047
acc_eighth_turn         0.090  1,326 0.471  809
acc_const_kernel_rest   0.076  1     0.070  0
acc_window_rest         0.031  0     0.003  0
acc_full_scale_45       0.012  1     0.006  5
acc_tiny_lengths        0.090  1,916 0.018  0
acc_strong_end          0.385  1,069 0.426  2,047
======================= ====== ===== ====== =====

The 26 cases listed in the following table cover the transfer bounds, the
accesses in the end cycle of a job, the address widths, the submit codes,
error responses beside a request that is ready to leave, aborts after an
error, stalls on every channel, the count, offset and loss limits, low input
levels and the error budget of the datapath (Tayberry-NEXT Engine Design
Description, section 7.13). budget_search is written by the search of the
budget model ``dv/dtf/model/dtf_fxp.py`` and the other 25 by hand. The
entries of the five other budget cases were chosen by working the
datapath's arithmetic in NumPy.

==================== ==========================================================
Case                 Checks
==================== ==========================================================
bounds_start_end     job 0 starts within 64 cycles of its submit's response.
                     With its write responses held in pass 5 and job 1
                     waiting, it ends within 64 cycles of the last response
                     and job 1 starts within 64 cycles of that end. An abort
                     of job 1 with its read beats held ends it within 64
                     cycles of the last beat (section 14.6.2)
abort_all_written    an abort after every entry of a job is written, with the
                     responses held, ends it aborted with RESULT_WRITTEN 40,
                     the peak fields 0 and RESULT_FIRST none. An abort with
                     no job changes nothing. A waiting job with interrupt on
                     done that an abort discards raises no bit and keeps its
                     number, so the next job is job 3 (sections 14.6.3 and
                     14.6.4)
submit_code_order    a CTRL write that sets abort and submit with N out of
                     range and no job gives code 2. With the queue full, N
                     out of range and a misaligned output give code 1, and
                     abort with submit is refused while its abort ends job 0
                     and discards job 1. The next submit runs as job 2
                     (sections 14.6.1 and 14.8)
reset_after_end      a reset after a done job, with its interrupt pending and
                     a refused submit (code 3). A RESULT_CODE read in the
                     first cycle after the reset and every register then
                     read their reset values, ``irq`` is low, and the next
                     job is job 0 again (sections 14.2 and 14.8)
zero_threshold       THRESHOLD at the most negative code. A job whose every
                     entry is substituted gives zero results without the
                     threshold flag and RESULT_FIRST none. A job with
                     LOSS_START at the most negative code and a negative
                     LOSS_STEP saturates and flags every bin. Both outputs
                     are dumped (section 14.4.2)
address_width_36     on the 36-bit build, a stride-8 input, then a stride-24
                     input and its output, that wrap past 2^36 to address 0.
                     IN_ADDR_HI and OUT_ADDR_HI hold bits above bit 35,
                     which read back but are not driven, and memory is
                     dumped on both sides of the wrap (sections 14.5.2 and
                     14.6.1)
address_width_48     the same on the 48-bit build with both HI registers at
                     0xFF, where the addresses carry into bit 40 instead of
                     wrapping (section 14.3)
end_cycle_read       RESULT_CODE reads placed in the end cycle of job 0,
                     which return the values before the end, and in the
                     cycle after the end of job 1, which show job 1 (section
                     14.8)
end_cycle_write      an IRQ_STATUS clear in the end cycle of a job, which
                     leaves the new done bit set, a submit to the full queue
                     in the end cycle, which is refused with code 1, and a
                     submit in the cycle after the end, which waits (section
                     14.8)
abort_end_cycle      with job 1 waiting and every interrupt enabled, an abort
                     in the cycle before the end of job 0 ends it aborted with
                     RESULT_WRITTEN 40 and discards job 1 (IRQ_STATUS 0x4).
                     An abort in the end cycle leaves job 0 done and discards
                     job 1 (IRQ_STATUS 0x1). An abort in the cycle after the
                     end ends job 1, which has started, aborted (IRQ_STATUS
                     0x5), and there the end of job 0 is seen only in
                     IRQ_STATUS (sections 14.6.3 and 14.8)
status_pass_at_end   STATUS polled through the end of a done job and read 40
                     times back to back through a job that ends on a read
                     error on its last input line, so the pass field is
                     checked in the last cycles of both (section 14.5.2)
job_count_wrap       65,536 submits in a ``repeat`` loop, each job ended by a
                     read error, so JOB_COUNT wraps to 0 and the next job
                     takes number 0 and ends done. A reset then returns
                     JOB_COUNT to 0 (section 14.6.1)
read_error_edge      a read error beat accepted in the cycle in which the next
                     stride-8 burst would move to the AR register. No AR
                     rises after that cycle, the job ends with a read error,
                     and the waiting job then runs (section 14.7.1)
write_error_edge     a write error response accepted in the cycle in which the
                     next AW would be loaded. No AW rises after that cycle,
                     and the job ends with a write error (section 14.7.2)
abort_after_error    an abort about 400 cycles after a read error on the first
                     single beat, with the other beats held back by latency,
                     ends job 0 with code 3, discards the waiting job and sets
                     only the error bit. An abort after a write error on
                     burst 0 of 64 ends with code 4 in the same way. A job
                     after each runs normally (section 14.8)
channel_stalls       N 1,601 and M 2,048 with 90 % backpressure on all five
                     channels, then R, W and B each held in its own pass, and
                     aborts with W held after an AW of the output pass and with
                     AR held in the load, each ending aborted. A job after the
                     stalls ends normally
count_limits         N and M of 2,048 with odd chirp words, a job with all
                     2,048 entries substituted and one with all clipped from
                     the largest code with the ignored bits set, so the counts
                     need all twelve bits, a ring of two entries read 2,048
                     times round from an upper half, and a ring of 65,536
                     entries that starts at its last entry
input_level_floor    entries far below full scale, two at -100 dB in phase, 64
                     at -110 dB with random phases, one reflection at -80 dB
                     with the Hann window, and 16 entries at the most negative
                     code, not masked
loss_ramp_limits     LOSS_START and LOSS_STEP at their limits. The largest pair
                     saturates every bin past bin 0 high, the smallest
                     saturates every bin low without a zero result, the mixed
                     pairs ramp through the whole code range both ways, and an
                     odd start takes a step of -1 (section 14.4.2)
offset_carry         start indices of 65,530, 65,535 and 65,000 without a ring,
                     whose sum with k passes 65,535, at strides 8 (inside a
                     burst), 4,096 (offsets up to 276 MB) and 24 with the input
                     wrapping at 2^40, and an output that wraps at 2^40 after
                     its first burst. Memory is dumped after each job
budget_twiddle       two full-scale entries that cancel at one bin, where the
                     errors of their twiddles add, every other entry
                     substituted, in two jobs (section 14.4.3)
budget_stage_loss    the first job of budget_twiddle with 2,046 entries near
                     -158 dB that add at the same bin, each below 1.5 steps of
                     the transform input after its first block shift
                     (section 14.4.3)
budget_stage_bias    two full-scale entries that cancel and 2,046 equal weak
                     entries whose samples tie in the rounding of the first
                     input stage, chirp words 0 (section 14.4.3)
budget_product_scale two entries that nearly cancel in the sum, chirp words 0,
                     so that Y x H lies far below full scale in the inverse
                     pass (section 14.4.3)
budget_kernel_bias   two entries that nearly cancel at bin 0 with chirp words
                     0, alone and then with 2,045 equal weak entries, so that
                     the rounding of the kernel pass, the product stage and
                     the first input stage err the same way at bin 0
                     (section 14.4.3)
budget_search        the two worst full-size jobs and a short one of the
                     search of the error budget (``make dtf-budget``), each
                     with two strong entries that cancel at one bin
                     (section 14.4.3)
==================== ==========================================================

end_cycle_read, end_cycle_write and abort_end_cycle reach their cycles by
fixed waits tuned to the job timing of the RTL, with memory answering after
exactly four cycles. read_error_edge and write_error_edge reach theirs by
their seed and memory latency, and the bound checkers of the read and write
sides hold the same rule in every case. The checker bounds the end of a job
only from the ports, so a change of timing that moves an access off its cycle
in the direction that keeps the expected values is not detected.

16.3 Proofs
-----------

The proofs are listed in the following table. Each property also stands as
concurrent SVA in ``dv/dtf/checkers/tnx_dtf_formal_props.sv``, which is bound
in the top-level bench.

=========================== ============= ========================= =========================================
Target                      Engine        Depth                     Scope
=========================== ============= ========================= =========================================
``formal-dtf-regs-queue``   smtbmc yices  k-induction, depth 4      job queue of the full register unit: one
                                                                    running and one waiting job, start order,
                                                                    abort discards the waiting job, every
                                                                    accepted submit starts or is discarded
``formal-dtf-regs-reach``   smtbmc cover  bounded, 100 cycles       four covers of the queue
``formal-dtf-fft-roles``    smtbmc yices  k-induction, depth 20     buffer ownership of the whole transform
                                                                    unit, L from 64 to 4,096: one access per
                                                                    bank per cycle, one role per buffer, H in
                                                                    buffer A until the product stage
``formal-dtf-fft-progress`` smtbmc yices  k-induction, depth 20     pass order and progress: a transform pass
                                                                    within log2 L x (L/2 + 32) of its own
                                                                    cycles, the output pass within M + 16
``formal-dtf-fft-reach``    smtbmc cover  bounded, 80 cycles        three covers at L of 64 and 128
=========================== ============= ========================= =========================================

The queue proof does not compare the addresses, chirp words, loss,
threshold or window step of the followed job, and the divider is not
proved. The transform proofs count words per stage, not their addresses,
and check no data values. The progress bound counts only the sequencer's
own cycles, so waits on the kernel stream, the samples, the bin room and
the read and write sides are left out, and the kernel rate of the
preparation unit is not proved. The two proofs each assume the start and
end behaviour that the other proves. A run of ``make formal-dtf`` on the
RTL of commit 6a3947b passed all five entries, and ``formal-dtf-fft-reach``
reached its last cover at step 57 of 80. The transform proofs read the
butterfly with its two multipliers in wrappers of their own since commit
846f6df. On that RTL all five entries passed again, the fft proofs by
induction to depth 20, and ``formal-dtf-fft-reach`` reached its last cover at
step 57 of 80. All 32 proofs of both blocks passed in the CI run at commit
60013d7 (section 15).

16.4 Coverage
-------------

``make coverage`` also measures the block's own RTL (``rtl/tnx_dtf*.v``) over
its top-level cases on a coverage build of its bench, with the generated
tables excluded. The engine cells that the block instantiates are reported in
a row of their own and not counted. The block's cases run once for both ``make
test`` and ``make coverage``, as the engine's do (section 15.1). The run of
``make coverage-dtf`` in CI at commit 60013d7 merged all 127 cases and
measured 99.40 % of lines (334 of 336) and 100.00 % of branches (436 of
436), with 27 of 27 cover points. The two lines not reached are the empty default of the staging
register write decode in ``tnx_dtf_regs.v`` and the positive clip of the
22-bit coefficients in ``tnx_dtf_bfly.v``. No top-level case has a kernel word
that rounds above the largest coefficient. The impulses and tones of
``test-dtf-fft-tones`` have such words, because mutant m130, which removes the
clip, fails that bench (section 16.5).

16.5 Mutants
------------

Rows m67 to m96 were drawn on the block's units with seed tnx-dtf, 15 in
control logic and 15 in the datapath, in proportion to the units' candidate
lines, and committed before any run. Row m79 left the table when the window
multiply of its line was replaced by the log-domain window, and row m126, a
datapath row in the transform's sequencer, was drawn in its place with seed
tnx-dtf-2. Row m75 left the table when the twiddle gain term of its line was
removed with the 22-bit twiddle table, and row m128, a datapath row in the
butterfly, was drawn in its place with seed tnx-dtf-3. A draw of one row
always gives a datapath row, because the control share is half the count
rounded down.

Row m127 was picked by hand on the preparation unit's sample register, and
rows m129 to m133 on the code of the 36-bit buffer components. They are
listed in the following table.

====== ==================== ============================================ ========================
Row    File                 Fault                                        Test
====== ==================== ============================================ ========================
m127   ``tnx_dtf_prep.v``   the four lowest bits of both sample          ``test-dtf-prep-random``
                            components cleared
m129   ``tnx_dtf_cmul.v``   second low partial product shifted           ``test-dtf-fft-random``
                            FLOOR_W bits too far
m130   ``tnx_dtf_bfly.v``   positive clip of the 22-bit coefficients     ``test-dtf-fft-tones``
                            removed
m131   ``tnx_dtf_bfly.v``   back shift of the first word's coefficient   ``test-dtf-fft-random``
                            product without the bit that H holds
                            above the twiddles
m132   ``tnx_dtf_prep.v``   sample shift not held at 63                  ``test-dtf-prep-edge``
m133   ``tnx_dtf_prep.v``   logical instead of arithmetic sample shift   ``test-dtf-prep-random``
                            of the real component
====== ==================== ============================================ ========================

Thirty-three rows are killed by the test in their row. Thirteen rows were
first run against top-level cases and then moved to the unit bench of their
unit, where each was run again and killed. Among them is m127. It moves a
36-bit sample component by up to 15 LSB, which is far inside the accuracy
limits, so ``test-dtf-input_rounding`` passes with it. The preparation bench
holds every sample to 2^-14.5 of its size plus one LSB and fails it. m130
passes ``test-dtf-fft-random`` and was moved to ``test-dtf-fft-tones``. m91 and m93 are proved
equivalent (``dv/dtf/formal/m91.sby``, which assumes the 8-byte alignment
that the submit checks keep, and ``dv/dtf/formal/m93.eqy``). m128 leaves the
first stage of the butterfly's write address delay unloaded, so the words
take the address left in that stage by the random initial state, and
``test-dtf-fft-random`` stops on the transform checker's saturation
assertion. m69 and m74 are killed by the transform bench's cycle watchdog.
m76 is waived: it resets the preparation unit's active flag to one, which
changes that unit's idle ready, and its stored flag where the N field reads
0, with no store read issued. The read side offers no entry before the
first job starts. These outcomes come from a run of ``make mutants
MUTANT_UNITS=dtf MUTANT_JOBS=2`` on the RTL of commit 6a3947b, which ended
with 33 killed, 2 proved equivalent, 1 waived and 0 survived. Commit 846f6df
moved rows m77, m86, m128, m130 and m131 to the new lines of their unchanged
text in ``tnx_dtf_bfly.v``, and put the multipliers of rows m81 and m129
inside the wrappers ``tnx_dtf_twiddle_mul`` and ``tnx_dtf_product_mul``. On
the RTL of commit 55c6a6e rows m77, m81, m86, m128, m129, m130 and m131 were
each killed again by their listed tests, and the CI run at commit 60013d7
ran every row with the results of the table (section 15).

16.6 Gate-Level Simulation
--------------------------

The gate-level checks of the release are made on the block's netlist by ``make
gate-case-dtf`` and ``make gate-reset-dtf`` outside CI (Tayberry-NEXT
Testbench, section 8.1). On the netlist from ``make synth-dtf`` on the RTL of
commit 6a3947b, ``make gate-case-dtf`` ran ``subst_clip`` on the netlist, its
checker passed, and its trace was identical to that of the same case on the
RTL. ``make gate-reset-dtf`` passed, with every control output of the
Interface Specification, section 14.2, known after reset and low during it.
On the netlist of the RTL of commit 55c6a6e, whose twiddle
padding is the same single register stage as now, written as a delay line
of one, ``make gate-reset-dtf`` passed in 286 cycles and ``make
gate-case-dtf`` passed with a trace identical to the RTL run. Both targets
simulate the netlist of whatever RTL was last synthesized, so a result holds
only for the RTL of its run.

17 Random Soak
==============

``make soak`` (Testbench, section 7) runs random cases of the whole
instance against the reference model, the record checker and the bound
checkers. It runs outside CI. The random content is listed in the
testbench description, and the results of its runs are given below.

17.1 Results
------------

The run of ``make soak JOBS=1 SOAK_SEEDS="1 2 ... 16"`` took 19 minutes on
a shared, heavily loaded machine. Fifteen seeds passed and seed 11 failed.
The seeds are listed in the following table.

====== ========= ========= ======= ======= ========================================
Seed   Instances Cycles    Records Aborted Verdict
====== ========= ========= ======= ======= ========================================
1      4         289,129   407     152     pass
2      1         633,643   430     84      pass
3      4         438,592   528     209     pass
4      4         298,916   368     74      pass
5      1         742,695   599     89      pass
6      1         781,968   616     92      pass
7      4         681,805   674     266     pass
8      4         359,511   380     140     pass
9      1         647,195   546     105     pass
10     1         684,759   531     69      pass
11     1         643,756   543     91      fail, WORST_MARGIN of a halted context
12     1         764,570   675     144     pass
13     4         317,729   243     124     pass
14     4         392,029   310     129     pass
15     1         780,963   609     101     pass
16     1         840,357   634     83      pass
====== ========= ========= ======= ======= ========================================

Over the sixteen cases the run made 55 bank holds and 33 line holds, each
with its refused load, and 40 rounds read no bank or line in use after
their holds and loaded the held ones again (a reset cut the other rounds
short). It made 20 calibration loads with a refused swap and second load,
9 failed line loads with the refused submit, and 28 resets during traffic,
7 of them during a calibration load and 15 during a limit load, 5 with a
read and 11 with a write in the first cycle after the reset. Four-instance
seeds aborted 74 to 266 records, and six of the seven reached 100. Why seed
4 aborted only 74 was not analysed.

Seed 11 failed because WORST_MARGIN of context 6 read 2,005 while no record
of the context had been written with OKAY since the reset. The context's
ring lay in a record write error window, and its first record, a corrected
point of a limited sweep with a margin of 2,005 on channel 1, received
SLVERR and halted the context. The engine took that margin into
WORST_MARGIN, while the record checker took the margins of OKAY records
only, and the specification did not say whether a record that receives an
error response counts. ``ctl_worst_halt`` reduces it to one context with
eight short limited points at a memory latency of 60 to 80 cycles, and
reads 21,675. The specification (section 7.3) now counts every limited
point that is not aborted, whatever the outcome of its record write, and
the record checker follows it, so the case passes.

Seeds 17 to 58 were then run one at a time, each as ``make soak JOBS=1
SOAK_SEEDS=<seed>``, on the same shared machine. Of the 42 seeds, 40
passed, and seeds 31 and 44 failed on the record checker, not on the design.
The seeds are listed in the following table with the wall time of each run.
The runs of seeds 17 and 18 include the builds for one and four instances.

====== ========= ========= ======= ======= ====== ==================================
Seed   Instances Cycles    Records Aborted Wall s Verdict
====== ========= ========= ======= ======= ====== ==================================
17     1         775,400   670     123     331    pass
18     4         497,740   566     214     689    pass
19     1         524,892   441     56      38     pass
20     1         385,020   344     47      31     pass
21     4         439,747   419     166     215    pass
22     1         686,369   584     71      47     pass
23     1         669,332   531     85      53     pass
24     1         858,846   657     81      54     pass
25     1         728,231   610     115     46     pass
26     1         873,102   720     116     60     pass
27     1         747,736   604     96      64     pass
28     4         333,404   416     120     159    pass
29     1         626,560   377     57      63     pass
30     1         790,928   430     89      67     pass
31     4         345,607   442     170     131    fail, cut point placed in silence
32     4         319,931   359     81      100    pass
33     1         761,129   633     109     42     pass
34     1         712,640   579     97      52     pass
35     1         468,182   407     56      25     pass
36     4         352,495   413     148     103    pass
37     1         732,549   568     123     48     pass
38     1         683,701   637     68      39     pass
39     4         288,175   292     79      115    pass
40     1         789,334   587     102     70     pass
41     1         659,906   518     97      40     pass
42     1         711,393   435     74      45     pass
43     4         474,943   384     175     197    pass
44     1         635,280   412     83      46     fail, dropped points after a halt
45     4         291,942   375     74      80     pass
46     1         651,371   617     86      29     pass
47     1         528,408   479     81      26     pass
48     1         689,981   584     87      49     pass
49     4         357,237   321     162     131    pass
50     1         737,664   738     77      82     pass
51     4         180,325   260     95      97     pass
52     1         736,468   467     49      57     pass
53     1         635,008   546     83      41     pass
54     1         858,541   761     103     78     pass
55     4         352,705   451     144     130    pass
56     1         555,625   417     65      56     pass
57     4         507,209   677     210     209    pass
58     1         876,587   572     82      55     pass
====== ========= ========= ======= ======= ====== ==================================

Seed 31 failed because the record checker placed a cut point of instance 2,
context 6 in cycle 274,230, in a silent stretch of the DAC trace before its
sweep was submitted, and then found it cut by an abort issued about 7,450
cycles after its last dwell sample. The point carries the deferred flag,
and the DAC of its instance stayed silent while it waited. It started in
cycle 284,323, two cycles after the write response of its own context's
abort, and was cut within its first five samples, which the specification
allows (Interface Specification, section 9). A prefix that short stays
within the locate tolerance of zero, so it fits silence as well. The checker
now takes the earliest fit of the shortest prefixes that holds a sample other
than zero, and a silent fit only where there is none, which places the point
in cycle 284,323.

Seed 44 failed on the sequence gap after a halt. Context 5 halted on its
record 10, and the first record on its new ring carried number 11, while the
checker counted five dropped points of the context in the DAC trace. Each of
the five was a near-zero prefix fitted to silence or to the ramp start of
another context's point, and the trace shows a point of context 1 straight
after the failed one. The search for dropped points no longer takes these
shortest prefixes. A point cut that early falls under the existing allowance
of one more point hidden in a short cut.

With both changes to the record checker, seeds 31, 44, 11, 34, 1 and 4 were
run again one at a time and passed with the counts of their first runs, and
seed 11 now passes under the WORST_MARGIN rule given above. The changed
checker was also run on the kept logs of seeds 17 to 50 other than 31, 34
and 44, and every one passed. Seeds from 51 on ran with it. A cut point that
leaves only zero samples on the DAC is still placed at its first silent fit,
which is a guess, so its abort window can be misjudged either way.

Trial runs at a third of the budget, ``make soak JOBS=1 SOAK_SCALE=0.3`` with
seeds 2 and 5, 8 and 14, and 3 and 18, passed every seed while the salvos and
holds were tuned. Seed 18 then aborted only 6 records, because a reset
early in its only round came before any salvo, and a salvo now precedes a
reset in a round that has had none.

Before the holds, failed loads, resets during loads and abort salvos were
added, the run of ``make soak JOBS=2 SOAK_SEEDS="1 2 ... 16"`` took 14
minutes. Seeds 1 to 6 and 9 to 16 passed, with 29 to 99 aborted records a
seed on one instance and 2 to 13 on four. Seeds 7 and 8 (four instances)
failed with a false conflict on the DAC: the record checker took a cut point
that was followed at once by its instance's next point as full length. The
checker now ends such a span before the next point, and ``make soak JOBS=2
SOAK_SEEDS="7 8 17 18 19 20"`` then passed every seed. An earlier run
failed five seeds because the checker matches a record to its sweep by
frequency, index, kind and standard, and gave records of two aborted sweeps
of one context that both started at 0 or 800 MHz to the wrong sweep. The
generator gives every sweep of a context its own start frequency, and the
checker keeps that limit.

17.2 Limits
-----------

The soak expects exactly one response to every write, so it leaves out every
load and submit whose outcome depends on timing (Testbench, section 7). To
take them in, the bench would need a write that accepts either response and
logs the one it received, and the reference model would need to replay that
response. On OKAY a load refills the bank or line from that command on, and
on SLVERR it leaves them unchanged. The record checker would then test the
logged outcome against the sweep start and end windows that the model
already keeps for bank binding, so that a load accepted while a sweep bound
to the bank could still run, or refused when none could, fails the case. A
swap within 1,147 cycles of a submit to an idle context would need the
model to keep both banks as candidates until a STATUS read shows the start,
as it already does for queued sweeps. Crosstalk between instances and
calibration loads that fail are not part of the soak either.

18 Unit Bench Races and Handshake Resets
========================================

18.1 Record Writer and Memory Reads
-----------------------------------

The unit bench case ``dma_storm`` (``make test-dma_storm``, seed 83, 300,000
cycles) gives each of the five AXI4 channels its own random stall windows of
20 to 420 cycles on top of random ready and valid gaps, so that AW, W, B, AR
and R stall both together and apart. Write responses fail on every context
and read beats fail by address, each with SLVERR or DECERR. Every ring holds
16 records, except the 65,536 of context 7, and straddles a 4 MB boundary,
so that record addresses carry from the ring offset into the upper base
bits. List reads and calibration and limit loads run beside the records, and
firmware pauses of up to 12,500 cycles fill the rings.

Three checks run in every case of the bench. A record that the writer took
after the error response of its context must never be written, and at most
twelve records beyond the failed one may be (Tayberry-NEXT Engine Interface
Specification, section 10.3). A calibration or limit read address must not be
issued while a list request waits with fewer than four list reads open,
because list reads go first (section 11). Every request must carry AWCACHE
and ARCACHE 0b0011 and AWPROT and ARPROT 0 (section 10.3).

The case ``dma_reset_hs`` (``make test-dma_reset_hs``, seed 89, 300,000
cycles) asserts reset in turn in each of 19 states: AW waiting and accepted,
W waiting in mid-burst and its last beat accepted, B accepted with an error
and with OKAY, AR waiting, R in mid-burst of a load, a list beat accepted, a
calibration beat waiting, a record waiting and accepted, a ring credit taken,
a point withdrawn, a pipeline credit returned, a record answered, a list
request waiting, a ring restart and a halted ring. The state is sampled after
the falling edge and reset is asserted there for one to three cycles. Six
cycles after every reset each ring must show head 0, no halt and a credit,
and the records that follow are checked as usual. ``dma_reset`` makes the
same check after its resets.

The results are listed in the following table.

========================== ====== ===============================================
Run                        Result Figures
========================== ====== ===============================================
``make test-dma_storm``    PASS   4,573 records, 4,474 checked, 34 halts, 43
                                  records written beyond a failed one (at most
                                  4), 2,692 records past a 4 MB boundary
``make test-dma_reset_hs`` PASS   144 resets, 7 or 8 in each state, 14,495
                                  records, 9,919 checked, 92 halts
========================== ====== ===============================================

Both cases also passed with seeds 1 to 5, and with seed 97 over 3,000,000
cycles, run from the bench binary. Two deliberate test bugs were applied to
copies of the RTL. With a writer that never discards a record of a halted
ring, ``dma_errors`` and ``dma_storm`` failed on records taken after the
error response. With a reader that takes calibration and limit bursts ahead
of a waiting list request, both failed on such read addresses.
The bench before these checks passed ``dma_random``, ``dma_errors``,
``dma_stall`` and ``dma_reset`` on both copies.

18.2 Context Unit
-----------------

The case ``race`` (``make test-ctx-race``) drives deferral, overflow, record
done, record error and margin events at random, half of them on the context
whose counter is cleared next. Meanwhile counters and IRQ_STATUS bits are
cleared and read, and a read is at times issued together with a clear on the
other channel. The clear of a counter is taken in the cycle in which it reaches the
counter, and that of an interrupt bit in the cycle in which it reaches the
status register. A points, margin or interrupt event in that cycle must be
counted after the clear and one in the cycle before must not (sections 7.3
and 12). Deferral and overflow pulses wait for one shared incrementer, so
their counts reach the register a varying number of cycles after the pulse.
A DEFERRALS or OVERFLOWS clear must remove exactly the pulses that the
counter shows in the clear cycle, which a read taken in that cycle returns,
and every later pulse counts after it. A read must hold no
event that came after its response and, between two clears, moves only one
way. After each of 16 rounds the events stop for 100 cycles, and every
counter and IRQ_STATUS must read the model's value exactly.

DEFERRALS and OVERFLOWS are then cleared against a single pulse with nothing
else waiting, which shows in its counter three cycles after the unit samples
it. The clear acts from two cycles before to five cycles after the pulse, on
context 2 first and on random contexts after that, and each offset must be
reached for both counters. A clear acting up to two cycles after the pulse
must keep the count, and a later one must remove it.

The case then places a calibration swap around the start of a sweep on
context 5. Sweeps of the seven other contexts are submitted first and delay
that start by several hundred cycles past its submit response. The sweep must bind the bank active before the swap when it starts in
the swap cycle or earlier, and the new bank when it starts later (section 12).
With the other sweeps aborted, a load written behind the swap must be refused
exactly when context 5 holds the bank that has become inactive. ``reset`` now
also asserts reset in each of six cycles of a register write, after which no
write response may follow and the register must read its reset value.

The case ``sweepstart`` (``make test-ctx-sweepstart``) checks the start of
queued sweeps (Interface Specification, sections 5.3 and 6.3). Every context
runs a two-point sweep with a prepared sweep queued behind it, and the last
points are taken in consecutive cycles, with the list sweep of context 7
ending on a bad entry instead and a calibration swap right after the ends.
Each queued sweep must leave its queue in the cycle of its end, bind the bank
active then, show in STATUS as running with one descriptor fewer queued, and
have its first point ready no later than a point within a sweep after its
take. The case then runs a sweep submitted just before an end, a submit into
the slot of a started sweep whose preparation waits, which must be answered
within 20 cycles, a submit to a full queue in its pop cycle, which must be
refused with code 1, and an idle start, whose first point must follow within
60 cycles. Last, a head waits behind a one-point sweep of context 0 while the
seven other contexts, idle, submit 16 cycles apart (Tayberry-NEXT Design
Review Results, section 7, ST-1). The case ``list`` also ends list sweeps on
a bad entry with list latency up to 90 cycles, so that beats are still on
their way at the end, and ``ramp`` holds descriptors with settles of 2^16
and 2^20 against RAMP writes.

The results are listed in the following table.

======================== ====== =================================================
Run                      Result Figures
======================== ====== =================================================
``make test-ctx-race``   PASS   401 counter clears, 68 with an event in the clear
                                cycle and 84 in the cycle before, 40 deferrals
                                and overflows kept by a clear after them,
                                1,234 interrupt bit clears with 11 and 8, 159
                                reads checked and 95 skipped, 96 clears against
                                a single pulse with each offset from -2 to +5
                                reached, 100 swaps: 8 in the start cycle, 46
                                after the start, 46 before it, 46 loads
                                accepted behind the swap
``make test-ctx-reset``  PASS   3,495 checks
======================== ====== =================================================

``sweepstart`` and the list-error and settle parts of ``list`` and ``ramp``
have no figures in this table. ``race`` also passed with seeds 1 to 3. On a
copy of the RTL with two deliberate test bugs, a deferral presented in the
clear cycle dropped and an interrupt clear winning over an event in its
cycle, ``race`` failed on both counts while ``counters`` passed. On a copy
whose counter clear drops the deferral and overflow pulses that still wait
for the incrementer, ``race`` failed 133 checks, among them each of the 15
single-pulse clears that acted one or two cycles after the pulse, while
``counters`` passed.

18.3 Limits
-----------

The clear cycles, the DEFERRALS and OVERFLOWS values that a clear meets and
the sweep start are read from inside the unit, not derived from its ports. A clear that acted one cycle later but consistently
would still pass. Reads are bounded from above only, because the
specification gives no latency from an event to its counter. The race drives
no calibration or limit load results and no list errors, so IRQ_STATUS bits
16 to 19 and list error bits are not raced, and a STATUS write that clears
the error code is not raced against a new error, so this case does not check
the rule of section 12 that the code of the error stays.

19 Sweep Start Bounds Under Load
================================

The context unit bench case ``bounds`` (``make test-ctx-bounds``) submits
linear and list sweeps to all eight contexts in random bursts, with queues
filled and drained, calibration loads and swaps between the submits, random
take rates and list read latency up to 60 cycles. It opens with a directed
case in which seven contexts want a preparation, context 1 runs one-point
sweeps that start before their preparation, and a calibration load is
accepted whenever the last one has ended, while context 0 submits to its
idle queue. The start is taken as the cycle of the queue pop. Every start and
first point is checked against the bounds of Tayberry-NEXT Engine Interface
Specification, sections 6.3 and 8.3. A run is bounded by the bench watchdog
of 2,000,000 cycles and by 600,000 cycles of random rounds.

The results of seeds 7, 11 and 23, and the worst of seeds 1 to 30, are
listed in the following table (``make test-ctx-bounds CTX_SEED=<seed>``).

=========================================== ======= ====== ======= ======= ==========
Quantity                                    Bound   Seed 7 Seed 11 Seed 23 Seeds 1-30
=========================================== ======= ====== ======= ======= ==========
idle submit response to start, worst        1,147   564    358     758     789
queued, first point after start (not J)     1,058   500    292     687     698
queued, next J cycles, first point          7 to 10 7      7       7       7
idle linear start to first point, worst     60      60     60      60      60
list sweep start to first point, worst      none    72     91      72      242
bound failures                              0       0      0       0       0
=========================================== ======= ====== ======= ======= ==========

The 30 seeds made 4,771 idle starts and 2,981 queued starts, 222 of them
with a head that had been next for J cycles. An idle linear sweep asks for
the point generator 54 cycles after its start, and the generator serves
first points of linear sweeps ahead of every other point (Tayberry-NEXT
Engine Design Description, section 3.7), so the worst idle first point was
60 cycles in every seed. The bench queues
the list flag of a submitted sweep before the write of its last descriptor
word, because the sweep ahead can end and pop the new descriptor while the
write response is still up. With the flag queued after the response, seed
26 took a list sweep for a linear one and failed it at 71 cycles. On a copy
of the RTL whose generator grant is a plain round robin, seeds 7, 11, 23 and
26 fail with idle first points of 61 cycles.

The bound checker of the sweep block asserts the 60-cycle bound for every
idle start whose preparation is not a list (``a_idle_first_bound``), that at
most one context waits in the first grant class (``a_late_first_single``),
and that a first point of that class is granted whenever it asks
(``a_late_first_served``). The queue checker asserts that preparations end
at least 29 cycles apart (``a_prep_spacing``). These run in the context unit
bench and in the engine's top-level bench, and the last three are also
proved at two contexts (section 11.4). The worst idle start seen (789 cycles) stays
below the design figure of 1,120 cycles, and the worst queued first point
(698 cycles) below the 1,058 of the design, so the case does not reach
either worst case. List sweeps are measured but not checked, because the
specification gives no bound from the first list entry to the first point.
The case drives no aborts, list errors or limit loads, and it observes the
start on the queue pop of ``tnx_ctx`` rather than on a STATUS read.

Random load seldom makes a first point meet a request that the rotating
pointer would serve first, so ``bounds`` passed on copies of the RTL with
class 1 or class 2 ignored (m119, m120, section 10). The case ``grant``
(``make test-ctx-grant``) makes both meetings on purpose. In the first,
context 1 runs a long sweep, and context 2 runs a one-point sweep with a
prepared sweep queued behind it whose descriptor has been next for more than
J cycles. Context 0 then starts idle. The bench takes the head of context 1
in the cycle in which the preparation of context 0 ends, and the last point
of context 2 in the next cycle. The first point of context 0 after its late
swap then asks in the same cycle as the first point of context 2, and the
grant to context 1 has moved the rotating pointer to context 2. Context 0
must have its first point at most 60 cycles after its start, and context 2
its own 7 to 10 cycles after its start.

In the second, list sweeps on contexts 0 to 3 wait for their first entries,
whose list answers the bench holds back. Contexts 4 to 6 run linear sweeps,
and context 7 runs a one-point sweep with a prepared sweep queued behind it
as above. The heads of contexts 4 to 6 and the last point of context 7 are
taken in four consecutive cycles, and the held answers are released in the
cycle of the first take or up to four cycles before or after it, one round
for each of the nine offsets. The first point of context 7 must come 7 to
10 cycles after its start in every round. In both meetings the case also
counts, from inside the unit, the cycles in which a plain round robin would
have served another request first, and it fails unless the first meeting
and the round at offset 0 each have such a cycle.

The results of ``make test-ctx-grant`` at its default seed 7 are listed in
the following table. Seeds 1 to 30, run from the bench binary, passed with
the same worst figures and contested-cycle counts.

======================================== ========== ========
Quantity                                 Required   Measured
======================================== ========== ========
idle first point after the late swap     at most 60 60
prepared first point, first meeting      7 to 10    9
prepared first point, each of 9 rounds   7 to 10    7
contested cycles, first meeting          at least 1 1
contested cycles, round at offset 0      at least 1 1
======================================== ========== ========

The prepared first point of the first meeting asks in the cycle in which
its descriptor is read. Having lost that cycle to the late first point, it
asks again only once the descriptor is loaded, two cycles later, so it comes
9 cycles after its start and not 8. Over the nine rounds of the second
meeting three cycles are contested, one each at offsets -4, -2 and 0, as a
copy of the bench that printed each round showed. With class 2 ignored the
prepared first point is late only in the round at offset 0, so the check
depends on the list answer timing of the bench's memory model and on the
order in which the list unit issues its reads.
