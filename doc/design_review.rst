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
      600 cycles. The record path fills and            issue and returned at the last W     ``test-sig_dr1_aborts``
      the demodulator, which cannot stall,             beat or at a withdrawal. The         (fails on the point gap, a known
      drops a result. Eight aborts in one LAT          pending-start queue and the record   issue), ``test-dma_stall``,
      window overflow a four-entry queue the           buffer hold eight each               ``test-demod-cut``
      same way
DR-2  A 1,024-point grid from 1 to 800 MHz    high     The load registers take f0 and the   ``test-vec-cal``,
      has a step near 2^36.8. Its reciprocal           step, and the shared divider gives a ``test-cal_grid_1024``
      as a 32-bit fraction is 0, so every              normalized 32-bit mantissa and a
      point uses k = 0                                 shift. The fraction has 8 bits
DR-3  An exact sine rounded to 14 bits gives  high     Triangular dither of one LSB from    ``test-dds-sfdr``
      spurs near -82 dBc at fs/6 and fs/8              LFSRs restarted at every point start
DR-4  An abort applied in DAC time to a       high     The synthesizer marks the cut        ``test-sig_dr4_aborts``,
      demodulator running LAT behind aborts a          point's slot, and the demodulator    ``test-demod-cut``,
      finished point or records silence                emits a zero result with the flag in ``test-dds-abort``
      without the flag                                 order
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
table. IR-20 to IR-27 come from a review of the joining count of IR-19 by a
reviewer who had no part in it and read the requirements, the plan, the
changed sections of the specification and the design description, the
change itself and IR-19.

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
IR-12 A POINTS_DONE or WORST_MARGIN clear     medium   A points or margin event in the      ``test-ctl_clear_points_meet``,
      whose AW and W are taken in cycle                cycle of its clear counts after the  ``test-ctl_clear_worst_meet``,
      Y - 1, where Y is the cycle of a                 clear                                ``test-ctx-race``
      record's OKAY response. The clear had
      priority in the registered cycle, so
      the count was lost (read 0, expected 1)
IR-13 Calibration terms that are not          high     Both terms are normalized by their   ``test-vec-cal``,
      normalized. The interpolator aligned             redundant sign bits before they are  ``test-cal_terms_zero_e29``,
      t(k) and t(k + 1) by their stored                aligned, a zero term never sets the  ``test-cal_terms_zero_e28``,
      exponents with 8 guard bits. A zero              exponent, and the smaller term is    ``test-cal_terms_zero_e1_5``,
      term with exponent 29 beside ordinary            shifted with 12 guard bits. The      ``test-cal_terms_short``,
      terms gave -119.71 dB where the formula          latency stays at 10 cycles           ``test-cal_terms_unnorm``
      gives -9.01 dB. Exponents 1 to 5 gave
      errors of 0.09 to 0.4 dB, a short table
      0.017 dB and mantissas of 1 to 15 bits
      0.35 dB
IR-14 A queued sweep left its queue only      high     The queue head of every context is   ``test-ctl_queued_bind``,
      after the last take of the sweep ahead,          prepared while the sweep ahead runs, ``test-ctl_queued_bind_alone``,
      through one sequencer that served one            and the next descriptor leaves the   ``test-ctl_gap_queued_r16``,
      context at a time with two divisions in          queue and binds the active bank in   ``test-ctl_gap_queued_r32``,
      a row. STATUS[3:1] stayed up for up to           the cycle of the last take           ``test-fair_queued_topup``,
      462 cycles after the last selection,             (Tayberry-NEXT Engine Design         ``test-ctx-sweepstart``
      and a swap written 20 cycles after the           Description, section 3.7)
      first sample of the last point was
      bound by the next sweep (-7.999 dB
      against -10.556 dB). The first point of
      a queued sweep started 11 to 29 cycles
      after the last sample ahead of it, and
      with queued sweeps topped up a context
      of weight 15 was 5.4 points off its
      share
IR-15 A legal RING_SIZE write (63 records in  low      Checker fault. The assertion leaves  ``test-ctl_ring_resize``
      a ring of 512 slots, then size 4) fired          out the ring restart cycle only
      ``a_credit_room`` of the record
      writer's checker, because the
      assertion's settle count was armed
      through a register
IR-16 ``make pnr`` passed on the reports of   medium   Every unit layout starts from an     ``make pnr``, outside CI
      an earlier run. The unit flows ran with          empty work folder and records its
      their failures ignored, and the reports          commit, a checksum of every file it
      of an earlier run were read whenever             reads and its flow status. The
      the layout size had not changed                  report fails a unit whose flow
                                                       failed or whose sources changed, and
                                                       ``make pnr`` fails on any failure
IR-17 An OVERFLOWS or DEFERRALS clear acting  medium   A clear removes only the count that  ``test-ctl_clear_overflows_meet``,
      one or two cycles after the count pulse          the register shows. Pulses that are  ``test-ctl_clear_deferrals_meet``,
      reached the context unit. The pulse              pending or in the update stage count ``test-ctx-race``
      still waited for the shared                      after the clear
      incrementer, the clear emptied its
      pending count, and the count was lost
      (read 0, expected 1)
IR-18 An idle linear sweep had its first      medium   Linear first points are served ahead ``test-ctx-bounds``,
      point ready 61 cycles after its start,           of the point generator's round       ``a_idle_first_bound``
      against 60, when another context's               robin, the first point after a late
      point was taken in the cycle its                 preparation swap ahead of all
      preparation result was swapped in and
      the round robin served that context
      first
IR-19 In ``test-ctl_gap_sweep_start_even``    medium   A context joins the choices in its   ``test-sched-newcomer``,
      context 2 entered the backlog 9 cycles           14th cycle in the backlog, counted   ``test-ctl_gap_sweep_start``,
      before the synthesizer was ready at              again after a guard write (Interface ``test-ctl_gap_sweep_start_even``,
      R = 16. No choice was made until its             Specification, section 6.3). A       ``test-sig_dr1_aborts``,
      head had been scanned, so the next               choice does not wait for a head that ``test-sig_abort_burst``,
      point started 8 cycles after the last            has not joined. Only a promotion to  ``a_joined_scanned``,
      sample against 4. One entering head              an urgent claim waits for every      ``formal-sched-issue``
      could hold the choice back by 15                 backlogged head
      cycles, and heads entering one after
      another by more
IR-20 Interface Specification, section 4.1    medium   Specification text. Section 4.1      Traces at R = 16 and 32,
      promised a start within four cycles of           counts on ``m_dac_data``. A claim    SB_LAT = 2 and 3, on a probe
      the last sample (cycle L) when a                 that wins in cycle w starts in       copy of the top-level testbench
      context takes part from L - 6. At                w + 14, the first claim can rise     outside make.
      R = 16 and SB_LAT = 2 with nothing else          from L - R / 4 - 8, and a context    ``test-ctl_gap_sweep_start``,
      backlogged, such a context starts in             that takes part from L - 15 starts   ``test-sched-newcomer``
      L + 13, because the choice uses the              by L + 4 at SB_LAT = 2 (L + 5 at
      contexts that took part two cycles               SB_LAT = 3), after a point that
      before it and its claim reaches                  played its dwell and started by
      ``m_dac_data`` 16 cycles after it                L - 60
      rises. After a point cut in its ramp up
      the 64-cycle spacing also gave a later
      start
IR-21 A guard write in force in cycle g could low      Specification text. Cycle g belongs  The scheduler bench models the
      be read as the last cycle of the old             to no run, so a context takes part   count this way. No case checks
      run, the first of the new one or                 again from g + 14 and a claim rises  the first claim after a write
      neither, so the earliest claim could be          from g + 17, as the RTL does
      g + 1, g + 16 or g + 17
IR-22 A guard write between the claim of a    low      A marked context counts its deferral ``test-sched-guard-pass``, which
      free context and its issue made the              at the issue while it stays in the   fails on the earlier RTL,
      passed-over candidate count in again,            backlog, whether it takes part in    ``formal-sched-defer``,
      so its deferral was lost. With such a            that cycle or not (Interface         ``formal-sched-pair``
      write at every claim the candidate               Specification, section 6.3)
      never turned urgent. The bench
      reproduces this with record responses
      one or two cycles after a point ends.
      The engine's record path is longer, and
      no top-level case was tried
IR-23 Section 6.3 said that every context     low      Specification text. The statement    ``test-sched-ring-drop`` for the
      ranked ahead of the one claimed is               covers the contexts that take part   unchanged behaviour
      blocked and not yet urgent. An urgent
      context whose ring room is taken and
      given back counts in for 13 cycles, and
      a free context with a smaller deficit
      can be claimed meanwhile
IR-24 The first-point bounds of section 6.3   low      Specification text. The bounds name  Derived by reading the RTL, no
      (13, 73, 20 to 23 and 1,071 cycles)              both conditions and apply to linear  make target
      hold only with ring room and no guard            sweeps, and a list sweep adds the
      write in force meanwhile, and the 1,071          wait for its first entry
      bound left out the wait for the first
      entry of a list sweep
IR-25 At R = 1,024 a context ready 280 cycles low      Specification text. Section 4.1      Derived by reading the RTL, and
      before the last sample is claimed                gives the earliest claim after a     the traces of IR-20
      before a context that has taken part             point, and section 12 lists the
      for long, and one ready a cycle later            order as free with both outcomes
      is not. The specification gave neither
      the cycle of the choice nor a free
      order
IR-26 A context that is urgent after three    low      No change. The urgent claim is what  ``test-sched-dr8b``,
      deferrals is claimed and holds the DAC           bounds every point to three          ``test-sched-deferral``
      idle until the neighbour's point ends,           deferrals, and it waits only for
      while a free context is still counting           older claims and active tones, which
      in. Before IR-19 the choice waited for           end (section 6.2). Waiting for every
      the free context, which was claimed              newcomer would bring back the gap of
      first when its deficit was larger                IR-19
IR-27 GUARD_MIN or GUARD_BINS writes that     low      No change. Such writes are refused   None
      come in force 13 or fewer cycles apart           while points are in flight, so they
      keep every context out of the selection          hold back only an idle instance.
                                                       Section 6.3 states it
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
in the following table. The plan carries the fixes of DTF-1 to DTF-5, and
DTF-6 was found after the block was built.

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
DTF-6 CHIRP_B 0x80000000 (b = -1/2), N = 2,   high     Buffer components of 36 bits (36 of  ``test-dtf-fft-concentrated``
      M = 2,048, Hann window. The kernel               the 39 bits of each macro), 37-bit   (floor -112.5 dB),
      repeats every two entries, so H has two          butterfly operands split so that no  ``test-dtf-chirp_half_n2``,
      peaks near L/2 and the rest lies 60 to           partial product exceeds 15 x 22      ``test-dtf-chirp_half_n21``,
      70 dB lower. H rounded to 18 bits                bits, the top 24 bits of Y into the  ``test-dtf-chirp_half_windows``
      against the block exponent, and H and            product multiplier, and each H word
      Y x H held in 24-bit components, left a          shifted by its own scale (0 to 14)
      floor of -59 to -84 dB relative to P             before it is rounded to 22 bits,
      against -85 dB (complex error 1.623e-4           with the products shifted back in
      against 1.008e-4), and b of 0, 1 and             stage 7. Latency and cycle counts
      1/4 did the same. The transform unit's           are unchanged
      concentrated case gave -59.2 dB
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
the phase code and the 20-bit magnitude code. At N = 2 the store holds the
samples for the nine cycles from the last accept to the first read, and the
load still ends within the kernel pass of L = 64. A job with every entry
substituted keeps the level at -1,048,576, takes a shift of 1,054,720 and
gives zero results. A clipped entry counts as 6,144 less its own window
attenuation, so with the rectangular window clipped entries set the level to
6,144 and the shift to 0. The largest shift with an entry kept is 645,707,
where the only kept entries lie at the most negative code on the edges of the
Hann window with N = 2,048. With the loss terms at their limits, the loss less
the shift then stays within 68.3 million in magnitude, and within 68.7 million
with the shift of a job whose entries are all substituted, so it fits the 28
bits of the post unit's subtractor. These figures of the present RTL were
derived by reading it. A read error or an abort while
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

The log-domain window and the windowed level that fix IL-1 and IL-2 were
reviewed again in the same way. One reviewer who had no part in them was
given the requirements, the plan of the block, section 14 of the
specification, section 7 of the design description and this section, and
worked cases with NumPy. IL-5 to IL-10 come from that review, and IL-5 and
IL-6 concern limits that predate the change.

The faults are listed in the following table. IL-1 and IL-2 are fixed in
the prep unit, IL-5 in the prep unit and the load path of the transform
unit, and IL-3 is accepted. IL-4 and IL-7 to IL-9 are fixed in the text of
the design description, and IL-6 in the specification. IL-10 is not a
fault.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
IL-1  N = 2,048, M = 2,048, Hann window,      high     Fixed. The level is taken from the   ``test-dtf-il_edge_alone``
      CHIRP_B 2^21, every entry substituted            largest windowed code, the code less passes. The complex error uses
      except entry 0, which has code 0. The            its window attenuation in 1/1024 dB, 0.145 (Hann) and 0.437 (Kaiser
      level raises entry 0 to full scale, but          and the window is subtracted from    beta 13) of the allowed error,
      its window value of 2.35e-6 is 0.31 of           the exponent before the conversion.  and every bin is within
      the 2^-17 step of the window and the             The log window has a relative error  0.0006 dB of P.
      amplitude, so it becomes 0 or 2^-17.             of at most 2^-17.54 (Tayberry-NEXT   ``test-dtf-prep-window`` checks
      Every bin is then a zero result or               Engine Design Description, section   lone entries at both window
      about 10 dB high, where each should              7.5)                                 edges
      equal P within 0.05 dB. With Kaiser
      beta 13 the floor is 26.8 dB below P
      and the bins are 0.39 dB off
IL-2  N = 2,048, M = 2,048, Hann window, no   high     Fixed with IL-1. The largest         ``test-dtf-il_edge_high``
      entry substituted, entry 0 at 0 dB and           windowed sample of the job converts  passes. The complex error is
      the other 2,047 at -80 dB with random            at most 2.80 codes below full scale  107.3 dB below P at -80 dB and
      phases. The level is set by entry 0,             (``make test-dtf-prep-tables``)      105.4 dB at -90 dB, and the bins
      whose window value is small, so the                                                   within 40 dB of P are within
      other samples lie 74 dB or more below                                                 0.0008 dB and 0.0049 degree
      the full scale of the 24-bit sample
      word, and its rounding sets the floor.
      The floor is 80.9 dB below P, and 71.8
      dB with the others at -90 dB, against
      85 dB
IL-3  The plan budgets twelve 2,048 x 39      low      Accepted. The plan's twelve macros   ``make synth-dtf``, thirteen
      macros. The entry store makes thirteen,          are a guide figure, and the budget   macros (Tayberry-NEXT Engine
      one macro of about 3,354 um2 more                is exceeded by one macro. The codes  Design Description, section
                                                       must be held until the level is      7.10)
                                                       known. Buffer C is not used for
                                                       them, because the load writes each
                                                       sample to C's single-port banks a
                                                       few cycles after its code would be
                                                       read from them, so the two would
                                                       collide and stall the load
IL-4  The conversion as written, with raised  low      Fixed in the text. It now gives the  ``test-dtf-level_20db``,
      code 6,144, the rectangular window and           shift, the rounding of the bit below ``test-dtf-input_level_floor``
      phase 0. The mantissa is 261,523, its            the sample's LSB, the hold at 63 and
      product with the cosine has 1.0 at               the zero sample as the RTL forms
      2^34, and a right shift of 11 - I = 11           them (Tayberry-NEXT Engine Design
      gives 16.7 million, which saturates at           Description, section 7.5)
      2^23 - 1, while the sample stream needs
      1.995 x 2^22 = 8.37 million. For a
      raised code of -524,288, I is -86 and
      11 - I is 97, not at most 63 as stated
IL-5  N = M = 2,048, rectangular window,      medium   Fixed. The sample word carries 36    ``test-dtf-input_rounding``
      CHIRP_A, CHIRP_B and the phase words 0.          bits per component with 1.0 at 2^34, passes at 0.004 and 0.012 of the
      Entries 0 and 1 at code 0 with phases 0          and the load pass writes it to       allowed error.
      and 32,768 cancel, and entries 2 to              buffer C whole. The summed rounding  ``test-dtf-prep-window`` runs
      2,047 at code -145,039 and phase 8,192           of N samples is then at most N x     the same entries and checks the
      give sample components of 0.49 LSB,              0.707 x 2^-12 of a step of the top   summed error of their weak
      which round to zero. In the review's             24 bits, 147.5 dB below a full-scale samples
      model every bin is a zero result, where          sample at N = 2,048 (Tayberry-NEXT
      the reference is 81.4 dB below P, 1.51           Engine Design Description, section
      of the allowed error, and with                   7.5)
      THRESHOLD at -150,000 the reference
      flags every bin and the design none. At
      0.35 LSB per component the error is
      still 84.4 dB below P
IL-6  The threshold rule of the Interface     low      Fixed in the specification. A bin's  ``test-dtf-threshold_floor``,
      Specification, section 14.4.3, asks for          flag is demanded only where its code ``test-dtf-threshold_deep``
      the reference's flag at every bin more           stays on one side of THRESHOLD for
      than 51 codes from THRESHOLD and has no          every value within its complex
      floor condition, unlike the peak rule.           error limit, and the first bin only
      A bin 100 dB below P may read 86 dB              where every bin up to the lower of
      below P within the error limit, so a             the two first bins is so decided
      THRESHOLD between the two asks for a
      flag that the limit does not guarantee
IL-7  N + 1 a power of two (N = 3, 7 and so   low      Fixed in the text. The log window    ``test-dtf-prep-tables`` applies
      on up to 2,047). The middle entry has            unit holds the position at 2^31 - 1, the same hold at every N and k,
      j = (N + 1) / 2 and the position 2^31,           in the top octave, and the design    within 2^-17
      s = 1, which lies above the eleven               description now says so
      octaves from [1/2, 1) down, and a
      31-bit position would wrap it to zero.
      The design description did not say how
      s = 1 is handled
IL-8  The design description gave             low      Fixed in the text, here and in IL-4. ``test-dtf-prep-tables``
      20,480 / log2(10) as 6,165.15, where it          The committed 2^f table gives        (4.97e-6 over the codes -524,288
      is 6,165.094, so 6,165 lies 0.094 below          261,523 and the sample 8,368,672, so to 6,144). The mantissa at 6,144
      it. It gave the mantissa at a raised             the figure was wrong and the table   was derived from the RTL's
      code of 6,144 as 261,521, which lies             is right. The conclusion of IL-4 is  arithmetic and the committed
      7.7e-6 from 2^17 x 10^0.3 = 261,523.02           unchanged                            table
      and so beyond the worst dB-to-linear
      error of 4.97e-6. IL-4 used the same
      figure
IL-9  Text of the change. The level was       low      Fixed in the text. The level is the  Derived by reading the RTL
      described as the largest code less its           largest, over the kept entries, of
      attenuation, which can be read as the            the code less its own attenuation,
      largest code less that entry's                   the first read is issued nine cycles
      attenuation. The first read was implied          after the last accept, and the text
      eight cycles after the last accept,              above gives the figures of the
      where the latency table gives nine. The          present RTL
      text above this table gave figures from
      before the log window: a level of
      -524,288 with every entry substituted,
      a largest shift of 530,432, a level of
      6,144 set by clipped entries and five
      cycles of store delay at N = 2
IL-10 N = 2,048, Hann window, one kept entry  low      Not a fault. The substitution bit    Derived by reading the RTL.
      at -524,288 on the edge and a                    travels with the entry and zeroes    ``test-dtf-prep-edge`` has two
      substituted entry at 524,287. The shift          its sample in the last stage, and    jobs with every entry
      is 645,707, so the substituted entry's           the assertion that I is 0 or below   substituted, whose codes wrap
      raised code is 1,169,994 and wraps in            skips substituted entries. The       and whose samples are all zero.
      21 bits, and with every entry                    design description now says so       No case has a wrapped code
      substituted it reaches 1,579,007.                                                     beside a kept entry
      Substituted entries are neither clipped
      nor covered by the range of raised
      codes
===== ======================================= ======== ==================================== ================================

7 Sweep Start Change Review
===========================

The plan of the change that starts a queued sweep in the cycle of the last
take ahead of it, with its queue head prepared in advance (Tayberry-NEXT
Engine Design Description, section 3.7), was reviewed in the same way, by one
reviewer who had no part in it. The reviewer worked cases through the plan
with its job lengths, at R = 16, S = 64 and D = 256, so that a point takes 84
cycles. The review found these sound: the bank
binding in the cycle of the last take, the move of the line, settle and
weight accounting at one clock edge, many sweeps ending together, the
preparation rate (about 35 % of the sequencer's time without calibration
loads), the bound after a submit to an idle context, the widths of the
increment divider, the requests that meet in one cycle, and aborts.

The findings are listed in the following table. ST-3 and ST-5 needed no
change to the RTL, and ST-4 was a fault of the checker.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
ST-1  Context 0 runs a two-point sweep with a medium   Jobs are served in wait order, and a ``test-ctx-sweepstart``, the
      prepared one-point sweep and a                   running context may pass the waiting review's case, with the first
      three-point sweep queued behind it,              idle contexts once                   point 7 cycles after the end
      while idle contexts 1 to 7 each submit
      a three-point sweep, 16 cycles apart.
      The job round robin served the seven
      first, so the head behind the one-point
      sweep was prepared about 175 cycles
      late and the DAC idled. The context
      could leave the backlog and lose its
      deficit
ST-2  A submit into the slot of a started     medium   The job of a started sweep uses      ``test-ctx-sweepstart``, a
      sweep whose descriptor its job had not           fields held from its descriptor      submit into the started slot
      yet read was held until the job read             read, so no submit is held           answered within 20 cycles
      it, up to about 929 cycles. The
      register port takes one write at a
      time, so the writes of other clients
      waited as well
ST-3  A list sweep of 16 entries whose entry  medium   No change. The entry buffer is       ``test-ctx-list``, list errors
      6 is above 800 MHz, list latency above           flushed at the end, beats on their   with latency up to 90 cycles,
      10 cycles and a prepared list sweep              way are counted and dropped on       ``test-ctl_list_stale_error``
      queued. Beats still outstanding at the           arrival (one ARID, in order), and
      list-error end could reach the next              the next prefetch waits for the
      sweep, which now starts a few cycles             drops
      later under the same ARID
ST-4  The queue checker expected the          low      Checker fault. The checker compares  ``test-ctx-sweepstart``, eight
      descriptor load two cycles after the             each load with a shadow descriptor   ends in consecutive cycles
      pop. With the last take of one context           per context and asserts the load
      and the list-error end of another in             within 10 cycles of its pop
      one cycle and a job read in the next, a
      load comes later, and the checker
      failed a correct design
ST-5  A settle log2 of four bits would        low      No change. The stored value is       ``test-ctx-ramp``, settles of
      truncate S = 2^16, so every RAMP write           capped at 10                         2^16 and 2^20
      would be refused while that descriptor
      is held
ST-6  The specification gave no outcome for a low      Specification text. The submit is    ``test-ctx-sweepstart``, a
      submit to a full queue in its pop cycle          refused with code 1 (Interface       submit to a full queue in the
      or for a held submit answered late, and          Specification, section 12), a held   pop cycle
      Interface Specification, section 8.3             submit no longer occurs, and section
      counted the start of a sweep on each of          8.3 counts one preparation of each
      the seven other contexts                         context and the single pass
===== ======================================= ======== ==================================== ================================

8 Error Budget Review
=====================

The datapath of the distance-to-fault engine was checked step by step
against the complex error limit of the Tayberry-NEXT Engine Interface
Specification, section 14.4.3. Each fixed-point step was bounded from the
RTL's arithmetic, and where the errors of many elements can add at one bin,
jobs were built and searched that make them add. The findings IL-11 to
IL-15 were made with the 28-bit sample word, and the budget was then worked
again with the 36-bit buffer components and 22-bit H coefficients of the
Tayberry-NEXT Engine Design Description, sections 7.3 to 7.5. The model of
the datapath, ``dv/dtf/model/dtf_fxp.py``, gives the bin words of the
transform unit's bench and the samples of the prep unit's bench bit for
bit, and ``make dtf-budget`` prints its bounds, searched jobs and figures.
The budget is in section 7.13 of the same description.

At 36 bits the bounds of every step but the twiddles sum to 1.68 times the
limit of 5.62e-5 P, because the bounds of the twiddles, the H coefficients
and the Y words grow with the norm of the kernel transform. With the largest
errors found for these three steps in place of their bounds the budget
takes 0.72 of the limit, and the worst job found takes 0.261 of the allowed
error at the bin where its strong entries cancel. The limit is therefore
shown for the searched jobs and the budget cases, not for every legal job.

The findings are listed in the following table. IL-11 and IL-12 are fixed by
the twiddle table, and IL-13 to IL-15 by the 36-bit components and 22-bit H
coefficients.

===== ======================================= ======== ==================================== ================================
Id    Failing case                            Severity Fix                                  Test or run
===== ======================================= ======== ==================================== ================================
IL-11 N = 2,048, M = 1,993, rectangular       medium   Fixed. The twiddles come from a      ``test-dtf-budget_twiddle``
      window, CHIRP_B 0xE55C9B2E, the other            22-bit quarter-wave table with 1.0   passes with 0.144 at bin 1,098
      words 0. Entries 977 and 1,573 at full           exact (Tayberry-NEXT Engine Design   and 0.170 at bin 1,109 in a
      scale cancel at bin 1,098, and every             Description, section 7.4), and they  second job (N = M = 2,048,
      other entry is substituted. The errors           carry 6.1e-7 P at bin 1,098          CHIRP_B 0x005CCCCC). Its worst
      that 18-bit twiddles gave the two                                                     bins, 0.539 and 0.536,
      entries there differed by 9e-5 of their                                               lie near P, where the rounding
      size, so they added while the signals                                                 of the output codes leads
      cancelled, and the sample sine and
      cosine added to them. The error was
      5.23e-5 P, 0.929 of the allowed error
IL-12 The job of IL-11 with the other 2,046   high     Fixed by the table of IL-11. The     ``test-dtf-budget_stage_loss``
      entries kept near -158 dB, each with             first input stage still rounds the   passes with 0.148 at bin 1,098,
      both sample components below 1.5 steps           weak entries to zero, and that       and with 0.540 at a bin near P
      of the 28-bit word and a phase that              stage carries 1.9e-8 P at bin 1,098
      adds at bin 1,098. The largest sample            with 36-bit components
      lies at full scale, so the first input
      stage shifts by 2 and rounds all of
      them to zero. With 18-bit twiddles the
      error was 6.50e-5 P, 1.155 of the
      allowed error
IL-13 N = M = 2,048, rectangular window,      low      Fixed by the 36-bit buffer           ``test-dtf-budget_stage_bias``
      chirp words 0. Entries 0 and 1 at full           components, whose first input stage  passes with 0.009
      scale cancel, and entries 2 to 2,047             rounds at 2^-12 of a step of the top
      have equal samples of 1.55 (1 + j)               24 bits
      steps of the 28-bit word, which the
      sample rounding raises to 2 and the
      first input stage (shift 2) rounds half
      up to 4. Every one errs the same way at
      every bin (2.1e-5 P), and the rounding
      of the kernel pass at b = 0 leaves
      entry 0 an error of its own at bin 0
      (3.1e-5 P). The error at bin 0 is
      3.86e-5 P, 0.687 of the allowed error
IL-14 N = 2,048, M = 1,500, chirp words 0.    low      Fixed by the 36-bit buffer           ``test-dtf-budget_product_scale``
      Entries 0 and 4 at codes -4 and -9               components and the 22-bit H          passes with 0.044
      nearly cancel in the sum, and the                coefficients, which round Y x H 2^8
      others are substituted. The rounding of          times finer in the product stage
      the kernel pass at b = 0 leaves entry 0
      an error at bin 0 that the cancellation
      does not remove (2.2e-5 P), and Y x H
      lies far below the full scale of the
      product stage's exponent, which rounds
      it at a coarse step. The error at bin 0
      is 2.42e-5 P, 0.430 of the allowed
      error
IL-15 N = M = 2,048, rectangular window,      high     Fixed by the 36-bit buffer           ``test-dtf-budget_kernel_bias``
      chirp words 0. Entries 0 and 3 at codes          components and the 22-bit H          passes with 0.072, and its first
      -4 and -22 and phase codes 5,136 and             coefficients. The kernel pass, the   job, without the weak entries,
      37,900 nearly cancel at bin 0, entry 1           product stage and the first input    with 0.072
      is substituted, and the other 2,045              stage carry at most 7e-8 P at bin 0
      entries at code -159,556 and phase code
      8,378 tie in the first input stage as
      in IL-13. At bin 0 the kernel pass
      (4.3e-5 P), the product stage
      (3.9e-5 P) and the first input stage
      (2.2e-5 P) err the same way, and the
      error is 7.41e-5 P, 1.315 of the
      allowed error
===== ======================================= ======== ==================================== ================================
