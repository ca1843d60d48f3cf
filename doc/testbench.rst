==========================
Tayberry-NEXT Testbench
==========================

1 Design
========

The top-level testbench ``tnx_tb_top`` holds one or four ``tnx_top``
instances (parameter ``NINST``) with ``i_instance_id`` 0 to ``NINST`` - 1.
Every instance has its own AXI4-Lite host model and its own AXI4 slave port,
and all ports share one sparse memory. The instances share the eight ADC
streams, which a plant model forms from the DAC words of every instance, and
each instance's sideband inputs carry the outputs of all instances (zero for
an absent one). A command interpreter runs a case file, and monitors check
both bus protocols, the records and the reset state. The bench is
module-based SystemVerilog with tasks.

The components are listed in the following table.

=========================== ==================================================
File                        Content
=========================== ==================================================
``tnx_tb_pkg.sv``           shared state, random source, memory, ring tracking
``tnx_tb_top.sv``           clock, reset, instance slots, watchdog, verdict,
                            interrupt trace
``tnx_tb_commands.svh``     case file parser and command execution
``tnx_tb_axil_master.sv``   AXI4-Lite host model with access tasks
``tnx_tb_axil_monitor.sv``  AXI4-Lite slave response monitor
``tnx_tb_axi_mem.sv``       AXI4 slave port onto the shared memory
``tnx_tb_axi_monitor.sv``   AXI4 master protocol monitor
``tnx_tb_plant.sv``         FIR paths, ADC quantization, noise, overrange
``tb.mk``                   builds and case targets
=========================== ==================================================

2 Clock, Reset and Time
=======================

The clock period is 2.222 ns (450 MHz). Cycle c is the clock period that
begins at the c-th rising edge, and every log line names the cycle in which
the logged transfer or word was present at the port. The DAC word seen in
cycle c carries samples t = 4c + l and the ADC word driven in cycle c carries
samples t = 4c + l, lane l = 0 first in time, so a plant path of DELAY samples
is matched by a LATENCY register value of DELAY.

``rst_n`` is shared by all instances and is held low for the first 16 cycles,
which is logged as ``X 0 reset``. The ``reset`` commands drive it low from the
cycle after the command and log the first low cycle. The memory ports and
monitors are reset with the engine, so transactions in flight are dropped.

3 Components
============

3.1 Host Model
--------------

The host model issues one register access at a time, except for ``rdwr``
below. In 30 % of the writes, drawn from the case seed, AWVALID leads or
trails WVALID by one to three cycles, and in 30 % of the accesses BREADY or
RREADY rises one to three cycles after the response is due. A write of ``resetwr`` and a read of ``resetrd``
are presented without skew in the first cycle in which ``rst_n`` is high.
Every read is logged in ``regs.log``.

The timed commands ``bwr``, ``dacwr``, ``dacrd`` and ``wrrd`` present
their access without skew in a planned cycle and fail the case when it is
not taken in exactly that cycle, for a write by both AW and W. ``bwr`` arms
the memory model to hold the next record response of the named context
once it is due. With the response held, the bench plans the cycle in which
the response goes out (BVALID high, taken by the master in that cycle) and
the cycle OFFSET later in which the write is taken, and the case fails when
the master takes the response in any other cycle. ``dacwr`` and ``dacrd``
count OFFSET from the first cycle after the command starts in which the
instance's DAC word is nonzero, which is the first sample of a point that
starts from silence with its start phase near 0. ``wrrd`` takes a write and
then a read whose AR is taken LEAD cycles after the write, or before it for
a negative LEAD. Every timed access is logged in ``timed.log`` and in
``sim.log``, and a timed read also in ``regs.log``.

``rdwr`` drives AW, W and AR into one cycle without skew and raises BREADY
and RREADY in the cycle after each address is taken. A read whose address is
taken in or before the cycle of the later of the write's AW and W transfers
must return the old value, one whose address is taken in or after the first
cycle of the write response the new value, and one in between either value.
The bench prints the cycles of every such access and fails the case when no
read address was taken in the cycle of its write's later transfer.

3.2 Memory Model
----------------

Memory is an associative array of 16-byte lines, zero where never written.
Each port accepts up to eight write and eight read requests and, by default
(``axireorder keep``), answers in request order with the request's ID. The
response latency is drawn uniformly from the ``axilat`` range and counts from
the last W beat of a write or from the AR transfer of a read, and no response
overtakes an earlier one unless reordering is asked for below. An OKAY
write updates memory, under WSTRB, when its B response is taken, and every
write burst is logged at that cycle.

With ``axireorder burst`` each read draws its latency alone, and in every
cycle in which a new read burst can start, one is drawn at random among the
oldest due burst of each ID, so bursts of different IDs overtake one another
while every ID keeps its order. With ``axireorder beat`` the draw is made for
every beat, so beats of different IDs interleave. The engine issues every
write with AWID 0, so write responses are always returned in order.

A write burst that touches the write error window receives the error
response and does not change memory. Every beat of a read burst that touches
the read error window carries the error response, or with ``axierr rdbeat``
only the beats whose line lies in the window. ``axierrcount`` fails the Nth
write burst, or the Nth read with ARID 1 (a list read), that the current
instance's port takes after the command, counted whatever its address. The
error response is SLVERR, or DECERR after ``axierrresp decerr``. Every read
beat answered with an error is logged in ``errors.log``.

The bench fails the case when a counted error has not been reached at its
end, when ``axireorder burst`` or ``beat`` was given but no read burst
overtook an older one, and when ``axireorder beat`` was given but no beat
went out while another burst was open. It prints both counts.

Backpressure is set per channel in percent. For AW, W and AR it is the share
of cycles in which the ready is low. For B and R it is the share of cycles in
which a due response is held back, and a response once valid is held until it
is taken. ``awstall`` forces AWREADY low from the second cycle after the
command for the given number of cycles, on every instance. A response held
for ``bwr`` goes out in its planned cycle whatever the B backpressure, and
the responses behind it wait for it.

3.3 Plant
---------

For every pair i (the DAC of instance i) and stream s a path holds real taps
h[i][s][k] and an integer delay DELAY of at least 8 samples. The ADC code is

  adc_s(t) = clip(floor(0.25 x sum over i, k of h[i][s][k] x dac_i(t - DELAY - k) + n + 0.5), -2048, 2047)

so that a tap of 1.0 maps DAC full scale (8192) to ADC full scale (2048). The
noise n is Gaussian with sigma in ADC LSB, from a generator seeded by the case
seed, and zero when sigma is 0. The overrange bit of a stream is set in a
cycle in which any of its four lanes clipped. A forced overrange window
(``ovr``) starts in the second cycle after the command, sets the stream's bit
and drives every sample of the stream to full scale (2047, or -2048 where the
unclipped value is negative). DAC history is kept for 4,096 samples, so DELAY
plus the number of taps may not exceed 4,080. Paths that are never set are
zero.

3.4 Monitors
------------

The checks made on every cycle are listed in the following table. A failed
check is logged with its cycle and fails the case.

================ ============================================================
Monitor          Check
================ ============================================================
AXI4 master      AWVALID, WVALID and ARVALID are held, and their payloads
                 stable, until ready. Bursts are INCR of 16-byte beats, at
                 most 16 beats, with no 4 KB crossing. AWCACHE and ARCACHE
                 are 0b0011, AWPROT and ARPROT 0 and AWID 0. WLAST is set on
                 exactly the last beat. Every read lies inside a read window
                 and carries the ARID of that window, with single beats for
                 ARID 1. The valids, BREADY and RREADY are low in reset
AXI4-Lite slave  BVALID and RVALID are held, and BRESP, RRESP and RDATA
                 stable, until ready. Responses are OKAY or SLVERR and come
                 only after their request. The ready and valid outputs are
                 low in reset
Records          every write burst is a 4-beat record with AWID 0 at a
                 64-byte aligned address inside its context's ring, at the
                 ring index the bench expects. Sequence numbers run from 0
                 per context after reset without gaps or repeats
Converters       DAC words zero, sideband valid bits and ``irq`` low in
                 reset
================ ============================================================

Reset checks start one edge into a reset, because registered outputs of a
synchronous reset clear at its first edge.

The AXI4 monitor keeps a read window per instance for every client read
that the host started since reset. The windows are listed in the following
table, with the address registers and descriptor words taken from the writes
that received OKAY. A window opens when the starting write is presented, so
a refused write leaves a window that is never read.

================================= ======================================= ====
Starting write                    Window                                  ARID
================================= ======================================= ====
DESC7 of a list descriptor        list address to the end of its last     1
                                  entry, in whole 16-byte beats
CAL_CTRL with bit 0 set           CAL_ADDR to CAL_ADDR + 64 x CAL_POINTS  2
LIM_CTRL with bit 8 set           LIM_ADDR to LIM_ADDR + 512              3
================================= ======================================= ====

The record monitor learns each ring from the RING_BASE_LO, RING_BASE_HI and
RING_SIZE writes that received OKAY. The ring index restarts at 0 on such a
write and on reset and advances on every OKAY record. After an error response
the context's index is no longer checked until its ring is written again,
and sequence numbers are checked across the error but restart freely after
that ring write, because records assembled after the halt are dropped with
their numbers.

4 Command Format
================

A case file holds one command per line. ``#`` starts a comment and numbers
are decimal or 0x hexadecimal. Commands run in order, and each completes
before the next starts unless it is marked as background. The commands are
listed in the following table.

=============================================== ==============================================
Command                                         Action
=============================================== ==============================================
``ninst N``                                     first line of a case that needs four instances
``seed N``                                      seed for latency, backpressure, skew and noise
``timeout CYCLES``                              watchdog for the whole case (2,000,000)
``inst K``                                      later register commands go to instance K
``reset [CYCLES]``                              ``rst_n`` low for CYCLES (16)
``resetwr CYCLES ADDR DATA [okay|slverr]``      reset, then a write in the first cycle after it
``resetrd CYCLES ADDR EXP [MASK]``              reset, then a read in the first cycle after it
``wr ADDR DATA [okay|slverr]``                  write, response compared (okay)
``rd ADDR EXP [MASK] [okay|slverr]``            read, (data & MASK) and response compared
``rdlog ADDR``                                  read, logged only
``rdwr WADDR WDATA RADDR OLD NEW [MASK]``       write and read in one cycle (section 3.1), both
                                                OKAY
``poll ADDR EXP MASK TIMEOUT``                  read until (data & MASK) = EXP with OKAY
``wait CYCLES``                                 idle cycles
``mem ADDR DATA128``                            preload a 16-byte line, WDATA order
``mem64 ADDR DATA64``                           preload 8 bytes at an 8-byte aligned address
``fir PAIR STREAM DELAY TAP0 [TAP1 ...]``       set a plant path (up to 256 taps)
``noise SIGMA``                                 noise sigma in ADC LSB, 0 for none
``ovr STREAM CYCLES``                           forced overrange, background
``axibp aw|w|b|ar|r PERCENT``                   backpressure of one channel
``axilat MIN MAX``                              response latency range in cycles
``axierr wr|rd LO HI``, ``axierr off``          error for bursts touching [LO, HI), off also
                                                ends the counts
``axierr rdbeat LO HI``                         error for read beats inside [LO, HI)
``axierrcount wr|rd N``                         error for the Nth write burst or list read
``axierrresp slverr|decerr``                    response of later errors (slverr)
``axireorder keep|burst|beat``                  read order across IDs (keep)
``awstall CYCLES``                              AWREADY low, background
``bwr CTX OFFSET ADDR DATA [okay|slverr]``      write taken OFFSET cycles (-16 to 16) after the
                                                cycle in which the next record response of CTX
                                                is taken (section 3.1)
``dacwr OFFSET ADDR DATA [okay|slverr]``        write taken OFFSET cycles (at least 1) after the
                                                first nonzero DAC word
``dacrd OFFSET ADDR``                           read taken OFFSET cycles after the first nonzero
                                                DAC word, logged only
``wrrd LEAD WADDR WDATA RADDR``                 write, OKAY, and a read taken LEAD cycles (-16 to
                                                16) after it, logged only
``waitrec INST CTX N TIMEOUT``                  wait for N OKAY records in the ring
``waitirq INST TIMEOUT``                        wait for ``irq`` high
``waitdac INST F P DELAY TIMEOUT``              wait for a point of tuning word F and start
                                                phase P to start on the DAC, and return DELAY
                                                cycles after its first sample
``topup MASK LEVEL``                            read STATUS of every context in MASK and submit
                                                its staged descriptor where the context is not
                                                halted and has fewer than LEVEL queued
``trace dac|adc|sideband on|off``               DAC, ADC or sideband trace
``end``                                         optional end of the commands
=============================================== ==============================================

Values in parentheses are the defaults. A new ``axierr`` window replaces the
earlier one of its kind, and ``rdbeat`` is of the read kind. A new
``axierrcount`` replaces the earlier count of its kind on the current
instance, and a count runs on across resets. ``waitrec`` counts the OKAY
records seen since the ring was last written or reset. ``poll``,
``waitrec``, ``waitirq`` and ``waitdac`` fail when TIMEOUT cycles pass. The
whole file is parsed before the first cycle, and an unknown command, a wrong
number of arguments or an unparsable value fails the case at once. A case
ends 1,000 cycles after its last command.

``waitdac`` compares the DAC words of the instance, for every start cycle
from the command on, with the first R + 48 samples of the point's stimulus
(Interface Specification, section 4.2, without dither) to within 3 LSB, as
the record checker places points. R is that of the last RAMP write answered
OKAY. A start is taken once its samples lie two cycles back, so the command
returns no earlier than R / 4 + 14 cycles after the first sample, and it
writes the first sample cycle and the return cycle into ``points.log``.

``topup`` makes one STATUS read per context, logged as a ``rd`` is, and a
submit by DESC7 with the staged word. Only the host submits, so a queue read
below LEVEL can only drain before the write, and the submit must be answered
OKAY. LEVEL is 1 to 4.

5 Logs
======

Every case writes its logs into the folder given by ``+out``. The files and
their line formats are listed in the following table. Addresses and data are
hexadecimal without prefix, cycles and samples decimal, and responses are the
2-bit code in decimal (0 OKAY, 2 SLVERR, 3 DECERR).

================ ================================================================
File             Line
================ ================================================================
``records.log``  ``W <inst> <cycle> <addr> <beats> <bresp> <beat0> <beat1> ...``
                 per write burst at its B transfer, each beat as 32 digits in
                 WDATA order, and ``X <cycle> reset`` at every reset
``regs.log``     ``R <inst> <cycle> <addr> <data> <resp>`` per register read
``dac.log``      ``<cycle> <inst> s0 s1 s2 s3`` while the DAC trace is on
``adc.log``      ``<cycle> <32 samples> <ovr>`` while the ADC trace is on,
                 samples stream-major and lane-minor, ovr as two digits
``sideband.log`` ``<cycle> <inst> <cv> <cword> <cguard> <av> <aword> <aguard>``
                 while the sideband trace is on, for every instance whose
                 claim or active tone outputs changed in the cycle, and for
                 every instance in the cycle the trace is turned on
``errors.log``   ``R <inst> <cycle> <id> <addr> <resp>`` per read beat answered
                 with an error, at its transfer, with the address of the beat
``irq.log``      ``<cycle> <inst> <level>`` for every instance in cycle 0 and
                 in every cycle in which its ``irq`` changed, for the whole
                 case
``points.log``   ``P <inst> <first> <cycle> <F> <P>`` per point found by
                 ``waitdac``, with the cycle of its first sample and the cycle
                 in which the command returned
``timed.log``    ``<kind> <inst> <reference> <taken> <rise> <addr> <data>
                 <resp>`` per timed access, where kind is ``BW``, ``DW``,
                 ``DR`` or ``PR`` for ``bwr``, ``dacwr``, ``dacrd`` and
                 ``wrrd``. The reference is the cycle of the record
                 response, of the first nonzero DAC word or, for ``wrrd``,
                 of the rise of the write response. Taken and rise are the
                 cycles in which the access (for ``wrrd`` the read) was
                 taken and its response rose, and data is the read data or
                 the written value
``sim.log``      simulator output, closing with the verdict
``check.log``    output of the record checker, where it exists
================ ================================================================

In ``sideband.log`` the valid bits are 0 or 1, and words and guards are eight
hexadecimal digits. A word or guard may change while its valid bit is low.

6 Running
=========

``make test-<case>`` runs ``dv/tests/cases/<case>.cmd`` on the build for its
instance count (``build/tb/obj_n1`` or ``build/tb/obj_n4``), which compiles
the RTL, every bound checker in ``dv/checkers`` and the bench with assertions
on, random initial state, coverage instrumentation and the case's seed as the
simulator seed. It then runs ``dv/model/check_case.py`` on the logs where that
checker exists. The run is kept for ``make coverage``, and ``make
test-<case>`` runs the case again only when the build, the case file or
``dv/tb/tb.mk`` changed (Verification Plan, section 15.1). The
case passes only if the bench printed ``PASS`` and exited with 0 and the
checker passed. The first line of ``build/results/<case>.txt`` is ``PASS`` or
``FAIL``, followed by the reason and the run's cycle and transfer counts.

The simulator option ``+axi_requests`` prints every AW and AR request of the
engine with its cycle, ID, address and length.

The bench prints ``PASS`` or ``FAIL <first error>`` as its last line and exits
non-zero on failure. A failing concurrent assertion stops the simulator at
once, so the case result then quotes the first assertion message instead.
The watchdog fails the case when the cycle count reaches the ``timeout``
value.

7 Random Soak
=============

``make soak SOAK_SEEDS="1 2 3"`` writes one random case per seed with
``dv/tests/soak.py`` into ``build/soak/cases`` and runs each as
``make test-<case>`` runs a committed case, on the same builds and with the
same verdict, two at a time (``JOBS``). It prints one line per seed with its
verdict, instance count, cycles, records, aborted records and first failure,
then the totals, and it fails when any seed fails. A seed without a result (a
generator or build failure, a crash or a wall-clock time-out) counts as
failed. ``SOAK_SCALE`` (default 1) scales the busy-cycle budget of every
seed, so ``SOAK_SCALE=0.3`` gives a short trial run. The target is not part
of ``make test``, and its results are given in the Verification Plan,
section 17.

A seed picks one instance (65 %) or four, and every choice below is drawn
from it. The plant is that of the random mix cases, with noise of 0.5 LSB,
and four instances have only their own pair's paths. The DAC trace is on for
every four-instance case and for 40 % of the others. The case is cut into
rounds until the points of the busiest instance add up to about 1,000,000
cycles (one instance) or 180,000 cycles (four), at most twelve rounds. Half
of the waits of an abort salvo count towards this budget. The random content
of a case is listed in the following table.

==================== =========================================================
Item                 Choice
==================== =========================================================
settings             R from 16 to 1024, LAT from 8 to 1023 with the plant
                     delay equal to it, any GUARD_BINS, GUARD_MIN of 0, of
                     the specification's table for R or up to 30 MHz (four
                     instances) or any value (one), any IRQ_ENABLE
loads                limit lines 2 and 9, a calibration table of 2 to 200
                     grid points with an optional swap, between rounds a new
                     setting, table or line
descriptors          0 to 4 per context and round, RL or NEXT with a legal
                     mask, any standard, dwell from 256 to 65,536 including
                     values that are not multiples of four, settle from
                     max(64, R), any weight and phase, a limit line in 35 %
sweeps               linear of 1 to 59 points up or down, including 0 and
                     800 MHz, or a list of 1 to 16 entries, some with an
                     entry above 800 MHz or a read error (one read error
                     window per round). Every sweep of a context starts at
                     its own frequency
abort volleys        1 to 3 per round (2 to 5 with four instances), each an
                     abort followed by 6 to 14 short sweeps of long dwell and
                     high weight, each aborted after a random wait
abort salvos         one per round on one instance with 4 to 9 steps, two
                     on four instances with 24 to 34 steps, and one before a
                     reset in a round that has had none. A salvo takes one
                     context of every instance. Each step submits a sweep
                     of 1 to 3 points with D from 8,192 to 23,999 and weight
                     8 to 15 to each of them, waits from a quarter to one
                     and a quarter of the point length and aborts them all
rejected submits     one of the checks of codes 2 to 10, with SLVERR
events in a round    6 to 17 of: aborts (45 %), enable cleared for up to
                     3,000 cycles, a bank swap while sweeps run, counter and
                     STATUS reads, counter clears (POINTS_DONE, DEFERRALS,
                     OVERFLOWS, WORST_MARGIN) and STATUS writes, a
                     calibration load into the inactive bank before any swap
                     of the round, a limit load of a line that no descriptor
                     of the round names
loads during a load  a calibration load of 64 or more points written in a
                     round is followed at once by a swap, a second load and,
                     in half the cases, a write that sets both bits, each
                     with SLVERR, and CAL_STATUS must show the load running
                     and the old active bank
holds                one or two in 80 % of the rounds on one instance, each
                     a bank or a line hold, and one of each in every round
                     on four
bank hold            a context is aborted, polled until idle and left for
                     1,200 cycles, then given a sweep of 2 to 5 points with
                     D from 4,096 to 16,383, and its STATUS is polled until
                     the sweep runs. The banks are swapped and a load is
                     written at once, with SLVERR, and CAL_STATUS must show
                     the held bank in use
line hold            a sweep of 1 to 5 points with D from 4,096 to 16,383
                     names a valid line that no other descriptor of the
                     round names (loaded first when there is none), and a
                     load of that line receives SLVERR with its LIM_INUSE
                     bit set. The sweep of either hold is aborted in half
                     the cases. After the round, CAL_STATUS[5:3] and
                     LIM_INUSE must read 0, and the held bank and line are
                     loaded again with OKAY
failed line load     in 30 % of the rounds whose read error window is free,
                     a line that no descriptor names is loaded from a read
                     error window. LIM_STATUS must show it invalid with
                     bit 17 set, and a submit naming it is refused with
                     code 11
resets               up to 3 per seed, in 25 % of the rounds, and at least
                     one, at the end of the first round on four instances
                     and of the second on one. ``rst_n`` is low for 1 to 200
                     cycles. A calibration load of 200 points (40 %, when
                     no swap has been made in the round, with STATUS[1]
                     read high) or a limit load (40 %, within 16 cycles of
                     its response) is running when the reset comes. The
                     reset is a ``resetrd`` of STATUS (30 %), a ``resetwr``
                     of GUARD_BINS (30 %) or a plain ``reset``. The reset
                     values of the global registers and of one context are
                     read after it, then every setting, ring, line and
                     table is written again
ADC trace            in one of the first three rounds of a seed with the DAC
                     trace, and the captures checked against NumPy
rings                2^10 to 2^12 records, some rewritten between rounds. One
                     context per instance has 16 or 32 records and is
                     drained by RING_TAIL writes after ``waitrec``
record write error   in 25 % of the rounds, every record of one context's
                     ring answered with SLVERR. The context must halt and
                     refuse a submit with code 14, and its ring is written
                     again after the round. It takes part in no abort,
                     salvo or hold
memory port          any ``axilat`` range within 1 to 80 cycles, and 0 to
                     90 % backpressure on each channel
==================== =========================================================

Every round ends with a poll of every context until idle and of STATUS[0]
until no point is in flight, so a hang fails the poll. A wait of 2,000
cycles follows before any ring or setting is written, because STATUS[0]
falls before the write response of the last record and a ring write is
refused until that response (``soak_ring_write_status``). Waits on the
design take the case's watchdog limit, which is four times the estimated
busy cycles plus 400,000.

Every response the soak expects follows from the order of its commands and
the lengths of the points and loads, whatever the memory timing. A hold
sweep starts on a context that has been idle for 1,200 cycles, more than the
submit-to-start bound, so the reference model binds it to the bank before
the swap, and its first point plays for more than 1,000 cycles, far longer
than the swap and load writes that follow its start. A calibration load of
64 points reads at least 256 beats, and a limit load reads 32.

A failing seed is reduced by hand to a short case and kept as
``dv/tests/cases/soak_<what>.cmd``, or under the prefix of the unit or
check that it concerns.

The soak leaves out crosstalk between instances and every stimulus whose
expected response depends on timing: a load shortly after a swap while
sweeps of other contexts may still hold the bank, a load of a line whose
last descriptor may be ending, a submit naming a line whose load may still
run, and a swap within 1,147 cycles of a submit to an idle context. The
bench compares every write with one expected response and does not log
write responses, so the reference model cannot follow either outcome. The
soak also makes no calibration load that fails.

8 Gate-Level Simulation
=======================

The synthesized netlist of the instance, as ``make synth`` writes it, is
simulated in place of the RTL. The make variable ``GATE_NETLIST`` names the
netlist and defaults to ``build/syn/results/asap7/tnx_top/base/1_2_yosys.v``.
Both targets stop with a message when it or a PDK file is missing. A copy of
the netlist with its top module renamed is placed in ``build/gate``, and
``dv/gate/tnx_gate_shell.v`` takes the name ``tnx_top`` with both
parameters, so the testbench instantiates it unchanged. The netlist holds the
default parameters only, and the shell stops elaboration for any other value.
The cells have zero delay, so timing is not simulated.

The two targets model the cells in different ways, as listed in the
following table. The PDK files are read from ``$(FLOW_HOME)/platforms/asap7``.

=================== ==================================== ====================
Target              Standard cells                       SRAM macros
=================== ==================================== ====================
``make gate-case``  functions of the RVT slow-corner     ``dv/gate/``
                    Liberty files, converted by Yosys    ``tnx_gate_macros.v``
                    to assignments and flip-flops
``make gate-reset`` Verilog models of the PDK            ``dv/gate/``
                    (``verilog/stdcell``, RVT typical),  ``tnx_gate_macros.v``
                    specify blocks ignored
=================== ==================================== ====================

Verilator did not finish translating the full netlist with the PDK's Verilog
models, tried on the netlist of an earlier synthesis run with 475,264 cell
instances, so ``gate-case`` does not use them.
Before the Verilator build, the netlist is cut at module ends into eight
parts (``GATE_PARTS``), and one Yosys run per part reads the Liberty files
without ``-lib``, so each cell becomes the logic of its ``function`` and
``ff`` groups. The cells are then flattened into their modules, and every
module is written as plain Verilog. The units stay separate modules and the
SRAM macros stay instances. A run on one part peaks at about 0.6 GB, while
a single run on the whole netlist passed 8 GB. Two parts are converted at a
time (``GATE_YOSYS_JOBS``). The build fails when the number of modules
changes or when a cell has no Liberty function, as the clock gates (``ICG``)
have none.

``DFFHQx4``, the only flip-flop type of the netlist, has the ``ff`` group
``clocked_on`` ``CLK`` and ``next_state`` ``D``, with ``Q`` taken from
``IQ``. It is imported as a positive-edge flip-flop, so the converted
netlist holds one ``always @(posedge clk)`` block per flip-flop. The blocks
were counted on the earlier netlist, whose 52,016 blocks matched its 52,016
flip-flops, and not on the netlist of the results below. The 71
combinational cell types of the earlier netlist were compared with the PDK's
Verilog models in Yosys (``equiv_simple``), outside the make targets, and
every one was equivalent.

The gate-level targets are listed in the following table. Neither runs in CI.

===================== ========== ==============================================
Target                Simulator  Check
===================== ========== ==============================================
``make gate-case``    Verilator  the case ``GATE_CASE`` (``sig_rl_sweep``) on
                                 the testbench of section 1 with one netlist
                                 instance, judged as ``make test-<case>``
                                 judges it
``make gate-reset``   Icarus     reset from unknown state and register access,
                                 fails on any unknown control output
===================== ========== ==============================================

The bound checkers of ``dv/checkers`` are left out of the gate-level build,
because they bind to RTL submodules and signals that the netlist does not
have. Only the sideband checker, which the harness instantiates itself, is
compiled. The monitors of section 3.4 and ``dv/model/check_case.py`` run as
on the RTL. Verilator simulates the netlist in two-state logic, and the
flip-flops and macro words start from random values (the seed of the case),
so ``gate-case`` cannot see unknowns. Cases that need
four instances are refused.

The SRAM macros are simulated by ``dv/gate/tnx_gate_macros.v``, which behaves
as the behavioral model in ``tnx_ram_sp``. The PDK model of
``fakeram7_2048x39`` ORs every write into the old word and reads unknown data
while ``ce_in`` is low, and the PDK model of ``fakeram7_64x256`` is an empty
black box, so neither is used.

``gate-reset`` (``dv/gate/tnx_gate_reset_tb.v``) starts with every cell and
macro word unknown and every input known. It holds ``rst_n`` low for 16
cycles, reads ``ID`` in the first cycle after reset, writes and reads back
``LATENCY``, reads ``STATUS`` and then idles for 256 cycles. From the second
clock edge of the reset to the end, the outputs below must be 0 or 1 at every
falling edge, and they must be 0 while ``rst_n`` is low. ``m_axi_wlast`` must
be known whenever ``m_axi_wvalid`` is high. Unknown bits of the data outputs
are counted per output group and printed but do not fail the test.

The control outputs checked by ``gate-reset`` are listed in the following
table.

=================== ========================================================
Group               Outputs
=================== ========================================================
AXI4-Lite           ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
                    ``s_axil_arready``, ``s_axil_rvalid``
AXI4                ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
                    ``m_axi_arvalid``, ``m_axi_rready``
Sideband            ``m_tone_active_valid``, ``m_tone_claim_valid``
Interrupt           ``irq``
=================== ========================================================

The results on the netlist of the full instance from ``make synth`` on the
committed RTL (499,579 standard cells, of which 55,197 are flip-flops, and
nine SRAM macros) are listed in the following table. Times are wall-clock
times on a shared machine.

=================== ============================ ======= ======================
Target              Result                       Cycles  Time
=================== ============================ ======= ======================
``make gate-reset`` pass, no unknown control     297     simulation 40 s
                    output, all low in reset
``make gate-case``  ``sig_rl_sweep`` pass, 67    61,015  conversion 43 s,
                    records, checker pass                build 701 s,
                                                         simulation 24 s
=================== ============================ ======= ======================

The records and register reads of the case, with their cycle numbers, were
identical to those of ``make test-sig_rl_sweep`` on the RTL in the same
commit (``records.log`` and ``regs.log`` compared byte for byte). The
Verilator build uses the flags of the testbench with ``GATE_JOBS`` C++ jobs
(two in this run) and allocates about 7 GB. The conversion was run with two
Yosys jobs.

After the reset, the DAC words and ``s_axil_rdata`` are known. Of the data
outputs that go with a valid bit, 64 of the 128 bits of the tone words and
guards, 34 bits of ``m_axi_awaddr`` and every bit of ``m_axi_araddr`` and
``m_axi_wdata`` stay unknown while that valid bit is low.

8.1 Distance-to-Fault Engine
----------------------------

The netlist of ``tnx_dtf`` that ``make synth-dtf`` writes is simulated by
``make gate-case-dtf`` and ``make gate-reset-dtf``, with the cell and macro
models of the table above and the same conversion for Verilator. The make
variable ``GATE_DTF_NETLIST`` names the netlist and defaults to
``build/syn-dtf/results/asap7/tnx_dtf/base/1_2_yosys.v``. Its copy in
``build/gate-dtf`` keeps the name ``tnx_dtf`` and gets the parameter
``AXI_ADDR_W`` back at 40, the value it was synthesized with, so the bench of
section 10 and its port checker set it as they do on the RTL. Yosys drops a
parameter that no logic uses, so the converted netlist receives the same
edit. A case
that names another address width is refused. The netlist is converted in
four parts (``GATE_DTF_PARTS``). Neither target runs in CI.

``gate-case-dtf`` builds the bench of section 10 on the converted netlist.
Of the checkers in ``dv/dtf/checkers`` only ``tnx_dtf_axi_checker`` is
compiled, because it alone binds to the ports of ``tnx_dtf``, and the cover
points are left out. The case ``GATE_DTF_CASE`` runs with its own seed and is
judged by ``check_dtf.py`` as ``make test-dtf-<case>`` judges it. The same
case is also run on the RTL, as ``make test-dtf-<case>`` runs it, and the
target fails unless the two ``trace.log`` files are identical, cycle numbers
included. The trace holds every register read with its data and every write
beat, so the written entries and the register reads are compared in full.
The interrupt level traced at cycle 0 comes from the random initial state,
which the two builds draw for different variables, so each trace is
compared with the level after the first reset edge in its place.

The default case is ``subst_clip``, because it is short and its data pass
through every unit. Its two jobs of N = 200 and M = 150 (L = 512) fetch by
16-byte bursts, substitute masked entries, clip codes above +6 dB, apply the
Hann and then the rectangular window, run every transform pass, convert
every bin with threshold flags and peak, and write their entries in bursts.
It holds no Kaiser window, loss ramp, error response or reset, so further
cases were run with ``GATE_DTF_CASE`` set (see the results below).

``gate-reset-dtf`` builds the bench of ``gate-reset`` with ``TNX_GATE_DTF``
defined, which puts ``tnx_dtf`` in place of the instance on the same
register and memory ports. Its check, register accesses and port ties are
those of ``gate-reset``. After 16 cycles of reset it reads ID in the first
cycle after reset, reads IN_STRIDE, writes IRQ_ENABLE and reads it back,
reads STATUS and RESULT_CODE, and then idles for 256 cycles. The control
outputs that it judges are those that the Interface Specification, section
14.2, holds low in reset. They are listed in the following table.

=================== ========================================================
Group               Outputs
=================== ========================================================
AXI4-Lite           ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
                    ``s_axil_arready``, ``s_axil_rvalid``
AXI4                ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
                    ``m_axi_arvalid``, ``m_axi_rready``
Interrupt           ``irq``
=================== ========================================================

The results on the netlist from ``make synth-dtf`` on the RTL of commit
6a3947b (197,621 cells, of which 18,502 are flip-flops and 13 are
``fakeram7_2048x39`` macros) are listed in the following table. Times are
wall-clock times on a shared machine.

======================= ============================ ======= ==================
Target                  Result                       Cycles  Time
======================= ============================ ======= ==================
``make gate-reset-dtf`` pass, no unknown control     286     simulation 24 s
                        output, all low in reset
``make gate-case-dtf``  ``subst_clip`` pass, checker 15,668  conversion 39 s,
                        pass, trace identical to the         build 594 s,
                        RTL run (6,746 lines)                simulation 3 s
======================= ============================ ======= ==================

The converted netlist holds 18,502 ``always @(posedge clk)`` blocks, one per
flip-flop, counted on this netlist. The largest single process of ``make
gate-case-dtf`` on it held 2.9 GB, as ``/usr/bin/time -v`` gives it. On the
netlist before the log-domain window of the prep unit (171,663 cells) each
Yosys run of the conversion peaked at 0.56 GB, and the Verilator build peaked
at about 4.4 GB, summed over its processes and sampled every three seconds.

The comparison with the RTL run was tried once outside the make targets on
a deliberate test fault, applied to a copy of the netlist: the flip-flop of
bit 0 of the post unit's ``mag_reg`` held its value. ``subst_clip`` on that
copy passed ``check_dtf.py``, because the fault stays within the accuracy
limits, and ``gate-case-dtf`` failed with 212 trace lines that differ.

The cases in the following table were also run with ``GATE_DTF_CASE`` set,
on the same netlist and bench. Each passed its checker, and its trace was
identical to that of its RTL run. Each took as many cycles as on the
netlist of commit e270d30.

===================== ============================================== =======
Case                  Adds                                           Cycles
===================== ============================================== =======
``open_end``          loss ramp                                      16,568
``short_end``         Kaiser beta 6 window                           16,568
``ring_wrap``         ring wrap, a 4 KB crossing                     15,577
``read_error_beat``   read errors on single beats                    9,697
``write_error``       a write error under B backpressure             18,671
``reset_mid_traffic`` resets with memory traffic open                153,353
``reset_cut_access``  resets that cut register accesses              6,633
``lite_same_cycle``   register writes and reads in one cycle         9,667
``random_jobs_61``    five random jobs, random latency and           82,018
                      backpressure
``throughput``        N = 1,601, M = 2,048 (L = 4,096)               76,890
``length_boundaries`` six jobs with N + M - 1 at and above 1,024 and 275,117
                      2,048
===================== ============================================== =======

After the reset, ``s_axil_rdata`` is known. While their valid bits are low,
32 bits of ``m_axi_awaddr``, 37 of ``m_axi_araddr``, 11 of the other 48
request field bits, all 128 of ``m_axi_wdata`` and 8 of ``m_axi_wstrb`` stay
unknown. That the bench sees the unknown start was confirmed once outside
the make target, on a copy of the bench that printed the control outputs.
At 1 ps, 8 of the 11 were unknown, and after the first clock edge of the
reset all 11 were 0.

9 Limitations
=============

The memory model reorders read responses of different IDs only where a case
asks for it (``axireorder``), and write responses never, because every record
write carries AWID 0. The record monitor
checks placement and numbering only, and leaves frequencies, flags and channel
values to the record checker. Register side effects are known to the bench
only for the ring registers and the addresses of the read windows.

10 Distance-to-Fault Engine Bench
=================================

10.1 Design
-----------

The bench ``tnx_dtf_tb_top`` holds one ``tnx_dtf`` with the engine's
AXI4-Lite host model, a register bus switch and the engine bench's AXI4
memory model (section 3.2). The host model has a 16-bit address, of which the
engine takes the low 12 bits, and the command layer refuses a register
address of 0x1000 or above. The memory model works on the engine bench's
memory and settings in ``tnx_tb_pkg``, and the package setting ``error_resp``
(SLVERR or DECERR for the error windows) keeps its default there. A port
trace records every transfer at both buses, and a Python checker compares it
with the reference model after the run. Clock, reset, watchdog and verdict
follow sections 2 and 6.

The bench turns off the package's record tracking and sets ``latency_split``.
The memory model accepts up to eight write and eight read requests and
answers in request order, as the engine's single ID requires. The latency of
a read counts from its AR transfer and that of a write from its last W beat,
each drawn uniformly from its own range, and no response overtakes an
earlier one. Backpressure follows section 3.2. A write burst that touches the
write error window receives the error response and leaves memory unchanged.
A read that touches the read error window carries the error on every beat,
or in beat mode only on the beats whose own bytes touch it (the 8 bytes of a
single beat, the 16-byte line of a burst beat). BID and RID are the request's
ID by default, or a fixed value, or a value from 1 to 15 drawn for every
response from the case seed.

The bus switch passes the host model through. For a paired access it takes
the register port while the host model is idle, presents AW and W in one
cycle and AR a given number of cycles later or earlier, holds each valid
until it is accepted, takes both responses, and hands the port back one idle
cycle later. WSTRB, AWPROT and ARPROT, which the engine ignores, are the host
model's (0xF and 0), a fixed value, or a value drawn from the case seed again
after every transfer of their channel.

The files are listed in the following table.

============================================ ==================================
File                                         Content
============================================ ==================================
``dv/dtf/tb/tnx_dtf_tb_top.sv``              clock, reset, engine, host,
                                             memory, trace
``dv/tb/tnx_tb_axi_mem.sv``                  AXI4 memory model of both benches
``dv/dtf/tb/tnx_dtf_tb_lite.sv``             register bus switch, paired
                                             accesses, ignored fields
``dv/dtf/tb/tnx_dtf_tb_commands.svh``        case file parser and commands
``dv/dtf/tb/tnx_dtf_tb_trace.sv``            port trace for the checker
``dv/dtf/tb/tb.mk``                          builds and case targets
``dv/dtf/checkers/tnx_dtf_axi_checker.sv``   port assertions, bound to
                                             ``tnx_dtf``
``dv/dtf/model/dtf_model.py``                reference model and accuracy
                                             checks
``dv/dtf/model/check_dtf.py``                trace checker
``dv/dtf/model/gen_dtf_cases.py``            generator of the committed cases
``dv/tests/cases/dtf/*.cmd``                 case files
============================================ ==================================

10.2 Reference Model
--------------------

The model works job by job from the staging registers copied at an accepted
submit and from the memory seen at that time. It computes every input address
(ring, stride and the wrap at 2^AXI_ADDR_W), decodes the entries, substitutes
masked entries, clips codes above 6,144, forms the window from its formula
(``numpy.i0`` for the Kaiser windows) and evaluates X_m of the Interface
Specification, section 14.4.1, as a direct double-precision sum. The phase
word of every term, (CHIRP_A k + CHIRP_B k m) mod 2^32, is formed in integers,
so the direct sum carries no phase rounding beyond the final conversion. A
second evaluation uses ``scipy.signal.czt``, and a job whose two evaluations
differ by more than 1e-8 P fails. The largest difference over the 124 cases
is 1.1e-9 P (``make test-dtf-il_edge_codes``).

From X_m the model derives the reference codes, flags, peak bin and first bin
of Interface Specification, section 14.4.2, the substitution and clip counts,
the read requests of its section 14.7.1 and the burst layout of its section
14.7.2. The checks of its section 14.4.3 are made on every written entry as
listed in the following table.

======================== ======================================================
Check                    Limit
======================== ======================================================
band                     where \|X_m\| >= P / 100: magnitude code within 51
                         codes of the saturated reference code, phase within
                         0.3 degree
complex error            \|X'_m - X_m\| <= 10^(-85/20) P + 1.05e-4 \|X_m\|, with
                         X'_m rebuilt from the output codes
saturated codes          a code of +524,287 or -524,287 must be reachable by a
                         value within the complex error limit of X_m
peak                     RESULT_PEAK is the lowest largest written code, and
                         the reference value there (loss and saturation
                         included) is within 0.05 dB of the reference maximum
threshold                the flag of every decided bin equals the reference
                         flag, and every flag equals (code >= THRESHOLD) of its
                         own code. A bin is decided when its reference code is
                         more than 51 codes from THRESHOLD and the flags at
                         \|X_m\| - e and \|X_m\| + e agree, where e is the
                         complex error limit and a magnitude at or below zero
                         is a zero result without the flag
first bin                RESULT_FIRST is the lowest flagged written bin, and it
                         is the reference's first bin when every bin up to the
                         lower of the two is decided
zero result              exactly where every entry is substituted
entry fields             bits [55:36] and flags [63:58] zero
======================== ======================================================

10.3 Commands
-------------

The case commands are listed in the following table. Numbers, defaults,
``seed``, ``timeout``, ``reset``, ``wr``, ``rd``, ``rdlog``, ``poll``,
``wait``, ``mem``, ``mem64``, ``axibp``, ``axilat MIN MAX`` and ``axierr``
behave as in section 4, and the commands of the plant and of several
instances do not exist here. Neither do ``axierrcount``, ``axireorder`` and
``rdwr``, so the memory model answers in order.

============================================ ==================================================
Command                                      Action
============================================ ==================================================
``addrw 33``                                 the case runs on the build with a 33-bit address
``wr ADDR DATA any``                         write whose response is not compared
``resetwr CYCLES ADDR DATA [okay|slverr]``   reset, then a write presented in the first cycle
``resetrd CYCLES ADDR EXP [MASK]``           reset, then a read presented in the first cycle
``resetcut CYCLES MODE ADDR RADDR EXP``      present a register access at ADDR as MODE says
                                             (``write``, ``aw``, ``w``, ``read`` or
                                             ``both``), reset from the edge after its
                                             first accept with the valids held to the
                                             first reset edge and no response taken, then
                                             read RADDR in the first cycle
``waitend JOB TIMEOUT``                      read RESULT_CODE until it names JOB with an end
                                             code, then every result register and
                                             IRQ_STATUS
``waitpass PASS TIMEOUT``                    read STATUS until its pass field is PASS
``waitidle TIMEOUT``                         read STATUS until no job runs or waits
``waitirq TIMEOUT``                          wait for ``irq`` high
``irq LEVEL``                                compare ``irq`` now
``dump ADDR BYTES``                          write memory lines into the trace
``axierrresp slverr|decerr``                 response of later error windows (slverr)
``axilat rd|wr MIN MAX``                     latency range of reads or of writes alone
``axierr rdbeat LO HI``                      read error on the beats that touch [LO, HI)
                                             only
``axirespid BID RID``                        response IDs, each ``echo``, 0 to 15 or
                                             ``random`` (echo)
``litestrb host|random|MASK``                WSTRB of later register writes (host)
``liteprot host|random|VALUE``               AWPROT and ARPROT of later register accesses
                                             (host)
``pair WADDR WDATA RADDR [LEAD]``            a write and a read presented together, the
                                             read LEAD cycles later, negative for earlier
                                             (0)
``trigger readwait|rburst|wburst|bwait T``   wait until read beats are outstanding, a read
                                             or write burst is split by a transfer that is
                                             not its last, or a write response is
                                             outstanding, at most T cycles
``expect end JOB CODE``                      for the checker: the job's end code
``expect either JOB CODE CODE``              for the checker: either end code is accepted
``expect discard JOB``                       for the checker: the waiting job is discarded
``expect throughput``                        for the checker: measure and check Interface
                                             Specification, section 14.9
``expect meets COUNT``                       for the checker: at least COUNT register reads
                                             and writes accepted in one cycle
``expect busy read|rburst|wburst|write``     for the checker: the next reset cuts that
                                             traffic
``expect same JOB JOB``                      for the checker: both jobs write the same
                                             entries and give the same results
``repeat COUNT`` ... ``endrepeat``           run the lines between them COUNT times
============================================ ==================================================

Loops may nest, and the ``end`` of a case must lie outside every loop. The
bench runs a loop from its own lines, and the checker unrolls it, so a reset
inside a loop counts once per pass. Job numbers in ``expect`` lines count
from the last reset command before them. The default watchdog is 400,000
cycles. ``trigger`` returns in the cycle after the edge that showed its
traffic, so a ``reset``, ``resetwr`` or ``resetrd`` that follows it takes
``rst_n`` low at the next edge.

10.4 Trace
----------

``trace.log`` holds one line per event with a tag and the cycle of the edge
that took it. The lines are listed in the following table. A request line
carries the address, AxLEN, AxSIZE, AxBURST, AxID, AxCACHE, AxPROT and the
cycle in which its valid rose.

============================================================= ======================================
Line                                                          Event
============================================================= ======================================
``X <cycle> <rst_n>``                                         reset level at the start and on change
``I <cycle> <irq>``                                           interrupt level at the start and on
                                                              change
``LW <cycle> <addr> <data> <resp> <accept> <wstrb> <awprot>`` register write at its B transfer, with
                                                              the later of its AW and W transfers
``LR <cycle> <addr> <data> <resp> <accept> <arprot>``         register read at its R transfer
``AR <cycle> <addr> <fields> <rise>``                         read request
``R <cycle> <resp> <last> <rid>``                             read beat
``AW <cycle> <addr> <fields> <rise>``                         write request
``W <cycle> <data> <strb> <last>``                            write beat
``B <cycle> <resp> <bid>``                                    write response
``M <cycle> <addr> <data64>``                                 memory preload by the case
``E <cycle> <job>``                                           start of the results of ``waitend``
``D <cycle> <addr> <data128>``                                memory dump
``F <cycle> <errors>``                                        end of the run
============================================================= ======================================

10.5 Checker
------------

``check_dtf.py`` replays the register writes to know the staging registers,
the JOB_COUNT value and the IRQ_ENABLE value, and checks every register read
against them, the response of every write against the access rules, and
reads of unmapped addresses. A read is judged by the register values of the
cycle in which its address was accepted, so a write or submit accepted in
that same cycle is not yet seen (Interface Specification, section 14.5.1).
The staging registers, IRQ_ENABLE and JOB_COUNT are compared after the whole
trace is read, because the response of a write can follow that of a read
accepted after it. Writes are judged as whole words whatever their WSTRB. STATUS must keep its field rules and never fall
back to an earlier pass except to 0 or 1, and every RESULT_CODE read must
show 0 or the end of a reported job. The results that ``waitend`` reads
belong to the latest job of their number accepted before them, which holds
across the wrap of JOB_COUNT because at most two jobs are queued.

The checker gives every read request and write burst to a job in submit order.
A job's requests stop at its cut, which is the cycle in which the abort that
ended it or its first error response was accepted, or a reset. A request whose
valid rose after the cut fails the case when it rose before the next submit
and belongs to the next job otherwise. A request already valid in the cut
cycle is kept, because AXI4 does not allow it to be withdrawn. Read requests
must follow Interface Specification, section 14.7.1. With stride 8 they are
bursts that cover exactly the 16-byte lines of each run between ring ends, in
order, within one 4 KB page, and with any other stride one 8-byte read per
entry. Write bursts must follow its section 14.7.2 (address, length, WSTRB,
odd tail, WLAST, ID, cache and protection).

For every reported job the checker compares the end code with the ``expect``
lines or with the error responses in the trace, RESULT_WRITTEN with the
entries of bursts answered OKAY, the peak fields after any end other than
done, the counts (exact for done and write error, no more than the full counts
otherwise), the accuracy checks of section 10.2 on every written entry, and
RESULT_CYCLES against the port view. The job must start between its submit and
64 cycles after the later of the submit's response and the end of the previous
job, and end between its last response and 64 cycles after the later of that
and the abort. A submitted job that neither reports an end nor is named as
discarded, and a trace without its closing line, fail the case. Memory dumps
are compared with the memory that the trace implies.

The end cycle of a job is bounded from the ports. A job ends no earlier than
its last response, and no earlier than the abort when it ends aborted. It
ends within 64 cycles of the later of its last response and the cause of its
end, and before the first request of the next job. A RESULT_CODE read that
shows the job places its end before the read, and one that shows an earlier
end places it at or after the read. A job with no end that fits these bounds
fails the case.

IRQ_STATUS is modelled from these end windows. The end of a job sets the
done bit when it ends done and its submit had JOB_CTRL[8] set, the error bit
for a read or write error and the aborted bit for an abort. A write of one
clears a bit that an end set before the write was accepted, and an end in the
cycle of the clear keeps its bit. Inside the end window of a job its bit may
read either way. Every read of IRQ_STATUS is compared with the model, and
``irq`` with the model AND IRQ_ENABLE in every cycle (checked wherever either
side can change) and with the value read in the cycle of each read. ``irq``
must be low from the first cycle of a reset until it ends.

The job queue is modelled from the same windows, with a discarded job held
until its abort. A submit answered OKAY fails when two earlier jobs are still
queued for sure. A refused submit fails when a place is free for sure and no
check of Interface Specification, section 14.6.1, applies, and SUBMIT_ERR must
then read a code that fits: 1 only when the queue may be full, and the lowest
failing check only when the queue may have room.

For a job that ends with a read error, RESULT_SUBST and RESULT_CLIP may
count only the entries of the read beats up to and including its first error
beat, because the later beats are dropped (Interface Specification, section
14.7.1). ``expect same`` compares the written entries of two jobs and their
RESULT_PEAK, RESULT_PEAK_MAG, RESULT_FIRST, RESULT_SUBST, RESULT_CLIP and
RESULT_WRITTEN.

At every reset the checker finds from the trace the memory traffic that the
reset cuts, and an ``expect busy`` line fails the case when the named kind
is absent. The kinds are listed in the following table.

======== ==================================================================
Kind     Traffic at the first edge of the reset
======== ==================================================================
read     read beats requested and not yet received
rburst   the oldest open read burst has received some but not all beats
wburst   the open write burst has sent some but not all W beats
write    write bursts with every W beat sent and no response yet
======== ==================================================================

The checker prints one ``figure`` line per job with the worst band errors,
the worst complex error relative to P (over all bins and outside the band),
the largest share of the complex error limit used, the peak error, the
number of threshold flags left undecided (``flags_undecided``), the number
of decided flags in bins more than 40 dB below P
(``flags_decided_outside_band``), the disagreement of the two model
evaluations and RESULT_CYCLES. It also prints
one line per reset with the traffic of the table above, the number of
register reads and writes accepted in one cycle where a case has any, and
the number of transfers that carried a WSTRB other than 0xF, a nonzero
AWPROT or ARPROT, or a nonzero BID or RID where a case drove any.

10.6 Port Assertions
--------------------

``tnx_dtf_axi_checker`` is bound to ``tnx_dtf`` and asserts the rules listed
in the following table.

=============== ===============================================================
Group           Rule
=============== ===============================================================
reset           the outputs of Interface Specification, section 14.2, are low
                in every cycle in which ``rst_n`` stays low after an edge
                that took it low
AXI4-Lite       BVALID and RVALID are held with stable response and data. A
                response, OKAY or SLVERR, comes only after its request, and at
                most one write and one read are in progress
AXI4 requests   valid is held and the payload stable until ready. Requests
                carry ID 0, INCR, cache 0b0011 and protection 0. Write bursts
                are of 16-byte beats, at most 16 beats and 256-byte aligned,
                and reads are 16-byte bursts of at most 16 beats or single
                8-byte beats. No request crosses 4 KB
AXI4 flow       at most 16 read beats and four write bursts are outstanding.
                W follows its AW, WLAST is set on the last beat of its burst,
                and WSTRB is all ones, or 0x00FF with zero upper data on a
                last beat
=============== ===============================================================

10.7 Cases and Running
----------------------

``make test-dtf-<case>`` builds ``build/dtf_tb/obj_a40`` (or ``obj_a33``)
from ``rtl/tnx_dtf.f``, every checker in ``dv/dtf/checkers``, the cover
points of ``dv/dtf/coverage/tnx_dtf_cover.sv`` and the bench, with the
coverage instrumentation of the engine's bench. It runs
``dv/tests/cases/dtf/<case>.cmd`` and then the checker, and writes
``build/results/dtf-<case>.txt`` with ``PASS`` or ``FAIL`` on its first line
followed by the reason and the ``figure`` lines. ``make test-dtf`` runs every
case.

Each case runs once for ``make test`` and ``make coverage``, as the engine's
cases do (section 6). The run is kept in ``build/dtf_tb/<case>`` with its
coverage data, and its verdict, ``PASS`` or ``FAIL`` with the reason, is kept
in ``verdict.txt``. ``make test`` removes every verdict first and so runs each
case afresh, and ``make coverage`` merges the runs whose verdict is ``PASS``.
``make test-dtf-<case>`` and ``make coverage`` run a case again only when its
build, its case file or ``dv/dtf/tb/tb.mk`` changed. The checker runs at
every ``make test-dtf-<case>``, also after a failed run, because its errors
go into the result file. A run is stopped after one hour of wall-clock time
and then fails.

The 127 cases are listed in the Tayberry-NEXT Signal-Path Verification Plan,
section 16.2. Of them, 101 are written by ``gen_dtf_cases.py``, one
(``budget_search``) by the search of the budget model ``dtf_fxp.py``, and 25
by hand, among them the end-cycle, address-width, JOB_COUNT wrap and error budget cases.

The generated cases of the memory and register ports and of resets in
mid-traffic are listed in the following table. The sections named are those
of the Interface Specification.

================== ===========================================================
Case               Checks
================== ===========================================================
mem_latency_split  reads answered after 80 to 140 cycles and writes after 0
                   to 2, then reads after 0 to 2 and writes after 150 to 260
                   with a waiting job, then single-beat reads after exactly
                   200 cycles. Every job ends done (section 14.7)
read_error_beat    a read error on one beat: inside a burst with masked
                   entries after it and a waiting job, on the first beat of a
                   job, on the last beat holding one entry, and after a ring
                   wrap. Each job ends with a read error and writes nothing,
                   RESULT_SUBST counts no entry after the error beat, and the
                   waiting job and a later one end done (sections 14.6.2 and
                   14.7.1)
ignored_fields     one job run with response ID 0, whole strobes and
                   protection 0, then with random BID, RID, WSTRB, AWPROT and
                   ARPROT, then with IDs of 15, WSTRB 0 and protection 7. The
                   three give the same entries and results (``expect same``).
                   A read error and a write error with random IDs end with
                   their codes (sections 14.3 and 14.5.1)
lite_same_cycle    52 register writes and reads accepted in one cycle: every
                   staging register, IRQ_ENABLE, ID and JOB_COUNT (refused),
                   an unmapped address, refused and accepted submits against
                   SUBMIT_ERR, JOB_COUNT, STATUS and OUT_COUNT, aborts
                   against STATUS and RESULT_CODE, and an IRQ_STATUS clear.
                   Each read returns the values before the write, and a
                   sweep of the read from two cycles before to two after the
                   write shows the new value only when the read is accepted
                   later (sections 14.5.1 and 14.8)
reset_mid_traffic  resets with read beats outstanding, with a read burst
                   split, with a write burst split and with write responses
                   outstanding (``expect busy``), each followed by a read or
                   write in the first cycle after it, and a job after them
                   that ends done (sections 14.2 and 14.8)
reset_cut_access   resets that cut a register write and read accepted and
                   unanswered, an AW alone, a W alone, a read alone and a
                   CTRL write, the last pair while a job runs. The first
                   cycle after each reset reads a reset value, no response
                   of a cut access appears, and later writes take neither
                   the cut address nor the cut data (sections 14.2 and 14.8)
================== ===========================================================

``test-dtf-throughput`` runs N = 1,601 and M = 2,048 with reads answered
after 64 cycles and no backpressure. It fails when both the cycles from the
submit's B transfer to the last write response and RESULT_CYCLES exceed
100,000. Only RESULT_CYCLES is an upper bound on the cycles from the job's
start to its last write response, because a job starts at least two cycles
before the B transfer of its submit.

10.8 Limitations
----------------

A submit, an abort, an IRQ_STATUS clear and a result read are put into the
cycles around a job's end only by waits tuned to the RTL (``end_cycle_read``,
``end_cycle_write`` and ``abort_end_cycle``) and by submits repeated across
the end (``queue_end_race``), so a change of job timing moves the first three
off those cycles. An error beat or response lands beside a request that is
ready to leave only through the seed and memory latency of
``read_error_edge`` and ``write_error_edge``, which a change of timing moves
in the same way. STATUS is compared only where a case reads it, and
IRQ_STATUS, ``irq`` and the queue only to within the end window of each job.
Discards are taken from the ``expect discard`` lines and not derived. An
``expect`` line names a job by its number, so after a JOB_COUNT wrap it
applies to every job of that number. The pass at which an abort lands is known
from STATUS a few cycles earlier, not from the ports. The start of a job and
the end latency are bounded from the ports only to within 64 cycles each. The
memory model answers in request order, which the engine's single ID
requires, and a write error fails a whole burst, which has one response. A
paired access is one write and one read, taken only while the host model is
idle. ``resetcut`` ensures that an access was accepted before its reset, but
the trace does not log an accept without its response, so the checker does
not see the cut access.
