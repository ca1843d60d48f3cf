===================================
Tayberry-NEXT Design Review Results
===================================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it (operations meeting on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. The clock and per-stage
logic, the 56-bit accumulator width, the macro shapes, the AXI bandwidth
(about 5 %), the accuracy at -70 dBFS and the fairness bound
without conflicts (worst 1.67 points over 3,000 random weight sets) were found
sound. A second reading of the plan against the requirements added the cases
of section 3. Every finding that held is listed with its fix and the test or
run that covers it. A test whose name begins with ``formal-`` is a proof of
``make formal``, and a name beginning with ``a_`` is a concurrent assertion of
a bound checker.

2 Plan Review
=============

The findings of the first review are listed in the following table.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
DR-1  Shortest points with AWREADY low for    high     Eight pipeline credits, taken at     ``test-ctl_dr1_awstall``,
      600 cycles. The record path fills and            issue and returned at the last W     ``test-sig_dr1_aborts`` (fails on
      the demodulator, which cannot stall,             beat or at a withdrawal. The         the point gap, a known issue),
      drops a result. Eight aborts in one LAT          pending-start queue and the record   ``test-dma_stall``,
      window overflow a four-entry queue the           buffer hold eight each               ``test-demod-cut``
      same way
DR-2  A 1,024-point grid from 1 to 800 MHz    high     The load registers take f0 and the   ``test-vec-cal``,
      has a step near 2^36.8. Its reciprocal           step, and the shared divider gives a ``test-cal_grid_1024``
      as a 32-bit fraction is 0, so every              normalized 32-bit mantissa and a
      point uses k = 0                                 shift. The fraction has 8 bits
DR-3  An exact sine rounded to 14 bits gives  high     Triangular dither of one LSB from    ``test-dds-sfdr``
      spurs near -82 dBc at fs/6 and fs/8              LFSRs restarted at every point start
DR-4  An abort applied in DAC time to a       high     The synthesizer marks the cut        ``test-sig_dr4_aborts`` (fails on
      demodulator running LAT behind aborts a          point's slot, and the demodulator    the point gap, a known issue),
      finished point or records silence                emits a zero result with the flag in ``test-demod-cut``,
      without the flag                                 order                                ``test-dds-abort``
DR-5  A bank bound to an aborted sweep with   high     Banks and lines count bound sweeps   ``test-cal_dr5_release``,
      no point in flight is never released. A          and points in flight and are         ``test-cal_swap_live``,
      swap during a load binds a half-loaded           released at any sweep end. A swap    ``test-ctl_tables``,
      bank, and a submit names a loading               during a load and a submit naming a  ``test-ctx-cal``,
      limit line                                       loading line are refused             ``test-ctx-limit``
DR-6  Instances with different guards or      high     Each tone carries its guard, and two ``test-sched-dr6``,
      dwells disagree on a conflict, so one            tones conflict below the larger      ``test-quad_guards``,
      plays a tone inside another's capture            guard                                ``a_no_conflicting_active`` in
                                                                                            every scheduler build
DR-7  A neighbour ramping on 8 bins away      high     The guard minimum covers the ramp    ``test-quad_iso_steady``,
      during a dwell leaks -24 to -52 dB               splatter, and the specification      ``test-quad_iso_ramp`` (fails, a
                                                       gives the smallest guard minimum per known issue of the README)
                                                       ramp length
DR-8  A conflicting context that is never the high     Conflicting contexts stay credited   ``test-sched-dr8a``,
      candidate is never counted as deferred           and the candidate is the largest     ``test-sched-dr8b``,
      and never becomes urgent. A                      deficit. A context becomes urgent    ``test-quad_dr8_served``,
      single-context instance never claims             after three deferrals, or at once    ``test-quad_dr8_continuous``
      against a continuous neighbour                   when nothing else can run
DR-9  A claim replaced while up lets two      high     Every ending claim falls for at      ``test-sched-dr9``,
      urgent claims each record the other as           least one cycle, and word and guard  ``test-quad_abort_race``,
      ahead, so both wait forever                      never change while it is up          ``formal-sched-claim-safety``,
                                                                                            ``formal-sched-claim-safety3``,
                                                                                            ``a_claim_gap``,
                                                                                            ``a_claim_stable``
DR-10 A descending linear sweep passes the    medium   The step is formed on the magnitude  ``test-ctl_sweep_down``,
      checks and the unsigned divide puts              with the sign applied, and the last  ``test-ctx-linear``
      point 1 near 800.6 MHz                           point is exact
===== ======================================= ======== ==================================== ================================

3 Second Reading
================

The cases of the second reading are listed in the following table.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
SR-1  Aborting the playing context every 16   high     Starts are at least 64 cycles apart. ``test-sig_abort_burst``,
      cycles makes zero results arrive faster          The result FIFO holds four entries,  ``test-demod-cut``
      than the back end takes them, and a              and an assertion checks that it
      later capture loses its result                   never overflows
SR-2  A limit line is reloaded while a point  high     A line stays in use while a point    ``test-ctx-limit``
      of an aborted sweep that uses it is              limited by it holds a pipeline
      still in the pipeline                            credit
SR-3  Only the candidate's deferrals count,   high     Every backlogged context passed over ``test-sched-deferral``
      so a second conflicting context waits            for a conflict while ranked ahead of
      seven points                                     the one served is counted
SR-4  A bad list entry ends the sweep when    medium   The error travels with its entry and ``test-ctl_list_errors``,
      fetched, so the record count depends on          ends the sweep when it would become  ``test-ctx-list``
      memory timing                                    the head point
===== ======================================= ======== ==================================== ================================

4 Found in Implementation
=========================

The cases found while the units were built are listed in the following
table.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
IR-1  Several contexts that conflict at once  high     Urgent contexts and contexts with    ``test-sched-deferral``,
      reach three deferrals at the same issue          free tones are ranked together by    ``test-sched-dr6``,
      and are then served in the order they            deficit, and an urgent context is    ``test-sched-staggered``,
      became urgent, so the last one is                never passed over                    ``test-sched-sblat3``
      passed over six times
IR-2  A RING_TAIL write leaves no free slot,  high     The credit is also held low while    ``test-dma_shrink``
      but the registered ring credit is                the current tail lies in the
      offered for one more cycle. A point              registered span of tails that leave
      taken in it overfills the ring, which            no room
      firmware then reads as empty
IR-3  R = 16, a descriptor with S = 64 is     high     A RAMP write is refused with SLVERR  ``test-ctx-ramp``,
      queued, and RAMP is then written to              while a queued or running descriptor ``test-ctl_ramp_settle``
      1,024 with no point in flight. The               has S below the new R. Per-slot
      write is accepted and every point of             settle summaries are held in
      that sweep ramps up into its dwell               registers, so no queue RAM is
                                                       searched
IR-4  An urgent context whose ring room is    high     The skip mark is cleared while a     ``test-sched-ring-drop``
      taken away keeps a skip mark from                context is out of the backlog, and a
      before its promotion. It returns while           context that returns while a claim
      another claim waits, and that claim's            is up is not passed over by it
      issue counts a fourth deferral
IR-5  At R = 1,024 a queued sweep's first     high     A sweep binds to the active bank     ``test-ctx-cal``,
      point is claimed, and its bundle                 when it starts, so its head bundle   ``test-cal_bind_rampdown``
      copied, during the previous point's              carries that bank before any claim,
      ramp-down. A swap and a load of the old          and a load into it is refused from
      bank follow before the take. The first           the start
      point plays on the bank being reloaded
      and the rest of the sweep on the other
      bank
IR-6  LATENCY, GUARD_MIN or GUARD_BINS is     medium   The write is also refused in a cycle ``test-ctx-regs``
      written in the cycle of a take, one              with a take. A guard write while a
      cycle before the point is reported in            claim is up applies to the next
      flight. The write is accepted, and the           claim
      point plays with the old guard of its
      claim beside the new settings
IR-7  A sweep ends while others run on. The   low      The specification clamps to twice    ``test-sched-sweep-end``,
      specification clamped deficits to twice          the weights of the sweeps still      ``test-fair_defer_weights``
      the sum of all weights, which a checker          running after the selection, as the
      read as the weights of every context             scheduler does
      and the scheduler as those of running
      sweeps, so the two disagreed on the
      order after the end
IR-8  A record waits for its write response   medium   A point stays in flight until its    ``test-soak_ring_write_status``
      after its last W beat has returned the           record's write response, so
      scheduler's credit. STATUS[0] read low           STATUS[0] and the global settings
      in that gap while a ring register write          also follow the DMA unit's points in
      was still refused, and a RAMP write was          flight per context
      accepted before the record was written
IR-9  A RAMP write in the cycle of a take was medium   RAMP is refused in a take cycle as   ``test-ctx-regs``
      accepted, unlike LATENCY and the guards          well
      (IR-6)
IR-10 A guard settings write reached the      medium   The register block flags a guard     ``test-sched-settings``,
      scheduler one cycle before the change            write in the cycle the new value     ``test-sched-guard-edge``
      was noticed, so a claim raised in that           appears, and the head history
      cycle took the guard of the old                  restarts in that cycle
      settings
IR-11 A RING_TAIL write onto the slot just    low      The credit unit drops the first slot ``test-dma_tail_answer``,
      past the head reads back in the cycle            of its registered span when a        ``test-ctl_tail_answer``,
      in which the head record is answered.            response is reported, because the    ``a_credit_own``
      The credit unit measured the new tail            head moves onto that slot in that
      from the old head and withheld the               cycle
      ring's credit for that cycle
===== ======================================= ======== ==================================== ================================

5 Distance-to-Fault Engine Plan Review
======================================

The plan of the distance-to-fault engine was reviewed in the same way, by one
reviewer who had no part in it and was given only the requirements and the
plan. The reviewer worked cases through it with a double-precision model of
the stated widths. The review found these sound: the Bluestein terms and the
kernel layout, the transform orders without a reordering pass, the buffer
alternation for odd and even log2 L, the bank parity scheme for every L from
64 to 4,096, about 76,300 cycles for the throughput case against 100,000,
the read bandwidth (about 6,500 cycles for 1,601 entries, hidden under the
kernel pass), twelve 2,048 x 39 macros, and errors of 0.0007 dB and 0.003
degree with a floor 113 dB down in ordinary cases. The findings are listed
in the following table, and the plan carries each fix.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
DTF-1 An output address ending in 0xFC0 with  high     The output address must be 256-byte  ``test-dtf-submit_errors``,
      M = 2,048. The first 256-byte burst              aligned, and a submit with any other ``test-dtf-regs-checks``,
      runs to 0x10BF and crosses a 4 KB page,          is refused. The last burst is        the page assertions of the AXI4
      and so does one burst on every later             shorter when M is not a multiple of  checkers in every ``test-dtf-*``
      page                                             32                                   case
DTF-2 N = 1,601, M = 2,048, reflections at    high     The dB-to-linear conversion makes an ``test-dtf-level_20db``,
      -40 dB (bin 300) and -80 dB (bin 900).           18-bit mantissa from the fraction of ``test-dtf-level_40db``,
      An 18-bit fixed-point dB-to-linear               the exponent and shifts it by the    ``test-dtf-level_60db``,
      result gives spurs 81.7 dB below the             integer part into the 24-bit word    ``test-dtf-level_40_80db``,
      peak against 85 dB, and 0.044 dB and                                                  ``test-dtf-prep-tables``
      0.17 degree at bin 900. A single -60 dB
      reflection leaves a floor only 56 dB
      down
DTF-3 N = 1,601, M = 2,048, Kaiser beta 13, a high     The targets are referred to P, the   ``test-dtf-zoom_open_end``
      span over the first half of the range,           sum of w_k abs(G_k) and the largest
      an open end (r = 0.3) outside it and a           value any bin can take
      fault (r = 0.001) inside. The open end
      sets the block exponents, so the floor
      is only 68 dB below the largest
      evaluated bin and the fault's phase is
      0.38 degree off (0.51 dB and 3.7 degree
      at r = 0.0003)
DTF-4 Largest input component 0.40 of full    medium   Shift limits from a growth of 2 sqrt ``test-dtf-fft-growth``,
      scale, a = 0.4 (1 + j), b = -a and W =           2 in forward stages and 1 + sqrt 2   ``test-dtf-fft-extremes``,
      exp(-j pi / 4). A forward butterfly              in inverse ones, so no stage can     ``a_no_saturation`` in every FFT
      forms (a - b) W = 1.131 and overflows,           overflow whatever the data           unit and top-level run
      while a 1 + sqrt 2 rule takes no shift
DTF-5 r = 0.5 at 300.5 bins. With a symmetric medium   The peak is the lowest bin among     ``test-dtf-half_bin_window0`` to
      window bins 300 and 301 are equal, and           equal codes, and the target accepts  ``test-dtf-half_bin_window3``,
      the design and reference break the tie           a peak whose reference code is       ``test-dtf-single_between``,
      differently in 16 of 20 cases                    within 0.05 dB of the largest        ``test-dtf-double_between``
                                                       reference code
===== ======================================= ======== ==================================== ================================

The plan also checked that N + M - 1 is at most 4,096. With N and M at most
2,048 the sum is at most 4,095, so the check could never fire and was
removed.

6 Input Level Change Review
===========================

The change that holds the input entries as codes in an entry store and
converts them with the input level of their job (Tayberry-NEXT Engine Design
Description, section 7.5) was reviewed in the same way. One reviewer who had
no part in it was given the requirements, the plan of the block, its
specification (Tayberry-NEXT Engine Interface Specification, section 14) and
the design description of the change. The cases were worked through the
stated widths by hand, and the accuracy cases also through a double-precision
model of the sample path (level, 18-bit mantissa, 18-bit window value and
amplitude, 18-bit cosine and sine, 24-bit sample with 1.0 at 2^22) followed
by an exact transform. The model leaves out the interpolation error of the
window table and the error of the transform itself, and its floors are the
worst complex errors over the M bins, referred to P.

These cases held. N = 2 and N = 2,048 fit the store, because the specification
allows at most 2,048 entries, and a 37-bit word holds the substitution bit,
the phase code and the 20-bit magnitude code. At N = 2 the store adds five
cycles to a load that ends within the kernel pass of L = 64. A job with every
entry substituted keeps the level at -524,288 and gives zero results, and
clipped entries set the level to 6,144 and the shift to 0. With the largest
shift of 530,432 (every kept entry at the most negative code) and the loss
terms at their limits, the sum before saturation stays within 69.2 million and
fits the 28 bits of the post unit's subtractor. A read error or an abort while
the store is written ends the job before the read-back starts, so nothing is
converted or written, and the counts are those of the entries stored. An
abort, a read error or a reset during the read-back is followed by a start,
which discards the state of the earlier job in every unit. Two queued jobs
never meet on the single port, because the first job's read-back ends in its
pass 1, the second starts only after the first has ended, and its first entry
arrives at least two cycles after its start. In the throughput case,
single-beat reads of 1,601 entries take about 6,500 cycles and the read-back
1,618 more, within a kernel pass of 24,792 cycles, and
``make test-dtf-throughput`` gives 76,554 cycles on the changed RTL against
100,000. With N = 2,048 and M = 1 (L = 2,048) the reads and the read-back take
about 10,400 cycles against a kernel pass of 11,462.
``make test-dtf-level_20db`` and ``make test-dtf-input_level_floor`` also
passed on the changed RTL.

The faults are listed in the following table. IL-1 and IL-2 are open, and
their cases are listed as known issues. IL-3 is accepted and IL-4 is fixed
in the text of the design description.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
IL-1  N = 2,048, M = 2,048, Hann window,      high     Open. The level is taken from the    ``test-dtf-il_edge_alone``,
      CHIRP_B 2^21, every entry substituted            largest windowed magnitude (the code fails (a known issue). Hann
      except entry 0, which has code 0. The            plus the window in 1/1024 dB), and   gives zero results in every bin,
      level raises entry 0 to full scale, but          the window is applied with relative  Kaiser beta 13 a floor 26.7 dB
      its window value of 2.35e-6 is 0.31 of           precision, for example in the log    below P and 0.394 dB
      the 2^-17 step of the window and the             domain before the conversion. In the
      amplitude, so it becomes 0 or 2^-17.             model this keeps entry 0 or entry 10
      Every bin is then a zero result or               kept alone, with either window,
      about 10 dB high, where each should              within 0.4 of the allowed error
      equal P within 0.05 dB. With Kaiser
      beta 13 the floor is 26.8 dB below P
      and the bins are 0.39 dB off
IL-2  N = 2,048, M = 2,048, Hann window, no   high     Open. The fix of IL-1, which in the  ``test-dtf-il_edge_high``, fails
      entry substituted, entry 0 at 0 dB and           model gives a floor of 112 dB in     (a known issue). The floor is
      the other 2,047 at -80 dB with random            both cases                           82.4 dB below P at -80 dB and
      phases. The level is set by entry 0,                                                  72.3 dB at -90 dB
      whose window value is small, so the
      other samples lie 74 dB or more below
      the full scale of the 24-bit sample
      word, and its rounding sets the floor.
      The floor is 80.9 dB below P, and 71.8
      dB with the others at -90 dB, against
      85 dB
IL-3  The plan budgets twelve 2,048 x 39      low      Accepted. The plan's twelve macros   ``make synth-dtf``, not run
      macros. The entry store makes thirteen,          are a guide figure, and the budget   since the change
      about 43,600 um2 of macros against               is exceeded by one macro (about
      40,247, and about 65,160 um2 for the             3,354 um2). The codes must be held
      block against 61,804, at the 3,354 um2           until the level is known. Buffer C
      a macro of the last synthesis run                is not used for them, because the
      (Tayberry-NEXT Engine Design                     load writes each sample to C's
      Description, section 7.10)                       single-port banks a few cycles after
                                                       its code would be read from them, so
                                                       the two would collide and stall the
                                                       load. The design description gives
                                                       thirteen macros and says that the
                                                       block was not synthesized since the
                                                       change
IL-4  The conversion as written, with raised  low      Fixed in the text. It now gives the  ``test-dtf-level_20db``,
      code 6,144, the rectangular window and           right shift of 11 - I and the        ``test-dtf-input_level_floor``
      phase 0. The mantissa is 261,521, its            rounding of the bit below the
      product with the cosine has 1.0 at               sample's LSB, for a total shift of
      2^34, and a right shift of 11 - I = 11           12 - I, the hold at 63 for I of -53
      gives 16.7 million, which saturates at           or less, and the zero sample from a
      2^23 - 1, while the sample stream needs          shift of 35 up
      1.995 x 2^22 = 8.37 million. For a
      raised code of -524,288, I is -86 and
      11 - I is 97, not at most 63 as stated
===== ======================================= ======== ==================================== ================================
