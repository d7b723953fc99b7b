.. ============================================================================
.. trk_interface.rst : ports, registers and commands of ga_trk
.. ============================================================================

=========================================
Geirrod tracking bank interface datasheet
=========================================

1 Overview
==========

ga_trk is a bank of 48 GPS L1 C/A tracking channels. It takes the same
2-bit sample bus as the acquisition engine, and each channel has a carrier
NCO, a code NCO with its own C/A generator, early, prompt and late
correlators, a third-order PLL with a second-order FLL assist and a
carrier-aided second-order DLL. Software starts a channel from an
acquisition result, reads one prompt report per integration and reads a
measurement set of every channel at a programmed sample count (the TIC).
Number formats and algorithms are given in the tracking design
specification (trk_design.rst).

2 Ports
=======

2.1 Port list
-------------

The block has one clock and one reset. Every port is synchronous to
``clk``.

=============  =====  =====  ================================================
port           dir    width  description
=============  =====  =====  ================================================
clk            in     1      65.472 MHz clock
rst_n          in     1      asynchronous reset, active low
fe_valid       in     1      sample strobe, at most one sample per cycle
fe_i           in     2      I sample, bit 1 sign, bit 0 magnitude
fe_q           in     2      Q sample, bit 1 sign, bit 0 magnitude
fe_count       in     48     receiver sample counter of the sample
paddr          in     14     APB3 byte address
psel           in     1      APB3 select
penable        in     1      APB3 enable
pwrite         in     1      APB3 write
pwdata         in     32     APB3 write data
prdata         out    32     APB3 read data
pready         out    1      APB3 ready
pslverr        out    1      APB3 error
irq            out    1      interrupt, active high level
=============  =====  =====  ================================================

2.2 Sample port
---------------

A sample is transferred on every rising edge of ``clk`` with ``fe_valid``
high, and its value is (sign ? -1 : +1) x (magnitude ? 3 : 1). There is no
backpressure. The nominal rate is 16.368 Msps, one sample in four cycles,
and any pattern up to one sample per cycle is accepted. Samples are taken
only while ``CTRL.ENABLE`` is set and the bank is not halted by an overrun.
``fe_count`` must step by one from each accepted sample to the next.
Sample counts are compared as unsigned 48-bit numbers without wrap. A
command or a TIC written before ``fe_count`` wraps (about 199 days at
16.368 Msps) for a count after the wrap is therefore judged too late or
behind.

Accepted samples are grouped into blocks of 2,048. Block 0 starts with the
first sample accepted after ``CTRL.ENABLE`` is set, and the start count of
a block is the ``fe_count`` of its first sample. A sample count therefore
maps to one block and, within it, to one word of 16 samples and one lane.

2.3 APB3 port
-------------

The APB3 port follows the AMBA APB protocol specification (APB3). Every
access completes with ``pready`` high in its first access cycle, except
the accesses below.

* A read of ``RPT_LO``, ``RPT_HI`` or the measurement window can insert up
  to 6 wait states.
* A read of ``COEF`` inserts at least 2 wait states. A write of ``COEF``
  completes at once unless an earlier ``COEF`` write has not yet been
  applied. Either access then waits until the loop engine has applied it,
  because the loop engine applies a ``COEF`` write only between two of its
  updates or commands. A ``COEF`` access inserts at most 210 wait states.

``pslverr`` is valid with ``pready``. Accesses must be
32-bit and word aligned, and an address with ``paddr[1:0] != 0`` is
unmapped. An access to an unmapped address completes with ``pslverr``, and
a read of it returns zero.

A write takes effect on the clock edge that ends its last access cycle,
and that cycle is the cycle of the write in section 5. A read returns the
state at the start of the cycle in which it completes.

2.4 Reset
---------

``rst_n`` is asynchronous on assertion. Its release is synchronized inside
the block and takes effect 2 cycles after ``rst_n`` rises. While the block
is in reset ``pready`` is low, ``irq`` is low and ``fe_valid`` is ignored,
so no port accepts a transfer. Reset clears every register to its reset
value, puts every channel in IDLE with no command outstanding, empties the
report FIFO and the integration queue, disarms the TIC and clears the
measurement sequence and written vector. RAM contents are not cleared and
are never used before they are written again. An APB access whose setup
phase falls on the first cycle after the release completes without wait
states. A sample on that cycle is ignored, because reset clears
``CTRL.ENABLE``.

3 Registers
===========

3.1 Register map
----------------

The registers are listed below. Offsets are byte addresses. Bits not
listed read as zero and ignore writes. A write to a read-only register is
ignored without an error, and CMD reads as zero without an error.

=======  ================  ====  ===========  ================================
offset   name              type  reset        description
=======  ================  ====  ===========  ================================
0x000    ID                RO    0x47540104   block identifier and version
0x004    CTRL              RW    0            bank enable
0x008    STATUS            RO    0            bank, command and FIFO state
0x00C    IF_WORD           RW    0            carrier IF word
0x010    TIC_LO            RW    0            TIC sample count, bits 31:0
0x014    TIC_HI            RW    0            TIC sample count, bits 47:32, arm
0x018    TIC_PERIOD        RW    0            TIC period in samples
0x01C    SEQ               RO    0            measurement sequence
0x020    IRQ_STATUS        W1C   0            sticky interrupt causes
0x024    IRQ_ENABLE        RW    0            interrupt enables
0x028    CMD_ERR           W1C   0            sticky command errors
0x02C    DROP_COUNT        RW    0            dropped reports, write clears
0x030    RPT_LO            RO    0            head report, bits 31:0
0x034    RPT_HI            RO    0            head report, bits 63:32, pop
0x038    RPT_EN_LO         RW    0xFFFFFFFF   report enables, channels 31:0
0x03C    RPT_EN_HI         RW    0x0000FFFF   report enables, channels 47:32
0x040    WRITTEN_LO        RO    0            written vector, channels 31:0
0x044    WRITTEN_HI        RO    0            written vector, channels 47:32
0x048    LOAD              RW    0            worst block and update cycles
0x080    CMD_SAMPLE_LO     RW    0            staging: sample count 31:0
0x084    CMD_SAMPLE_HI     RW    0            staging: sample count 47:32
0x088    CMD_CARR          RW    0            staging: carrier word
0x08C    CMD_CODE          RW    0x10000000   staging: code word
0x090    CMD_FRAC          RW    0            staging: code fraction
0x094    CMD_PARAM         RW    0            staging: G2, length, sets
0x098    CMD               WO    -            issue the staged command
0x100    COEF              RW    0            4 coefficient sets of 8 words
0x200    CHAN_STATUS       RO    0            48 channel status words
0x1000   MEAS              RO    -            measurement window
=======  ================  ====  ===========  ================================

``COEF`` occupies 0x100 to 0x17F, set s at 0x100 + 32 s and word w of the
set at 4 w. ``CHAN_STATUS`` occupies 0x200 to 0x2BF, one word per channel
at 0x200 + 4 c. ``MEAS`` occupies 0x1000 to 0x15FF, 8 words per channel at
0x1000 + 32 c + 4 w. Every other address is unmapped.

3.2 Fields
----------

The register fields are listed below.

=============  =======  ============  =========================================
register       bits     field         meaning
=============  =======  ============  =========================================
ID             31:16    BLOCK         0x4754
ID             15:0     VERSION       major in 15:8, minor in 7:0
CTRL           0        ENABLE        bank enable, see 5.6
STATUS         0        ENABLED       CTRL.ENABLE
STATUS         1        HALTED        bank stopped by an overrun
STATUS         2        CMD_BUSY      a command is still with the loop engine
STATUS         14:8     RPT_COUNT     reports in the FIFO, 0 to 64
IF_WORD        31:0     IF            carrier word of the IF, signed
TIC_PERIOD     31:0     PERIOD        0 for a single TIC, else 2,048 or more
IRQ_STATUS     0        RPT           a report was pushed
IRQ_STATUS     1        SET           a measurement set is complete
IRQ_STATUS     2        STATE         a report with CHANGE set was made
IRQ_STATUS     3        CMDERR        a command error was recorded
IRQ_STATUS     4        OVF           a report was dropped
IRQ_STATUS     5        OVR           block buffer overrun
IRQ_ENABLE     5:0      (as above)    enable of each cause
CMD_ERR        0        REJECT        command not taken, see 5.3
CMD_ERR        1        OUTSTANDING   previous command of the channel pending
CMD_ERR        2        STATE         START of a running channel, or CONFIG
                                      of a channel that is not running
CMD_ERR        3        LATE          command too late for its sample count
CMD_ERR        13:8     CHANNEL       channel of the last error, read only
DROP_COUNT     15:0     COUNT         dropped reports, saturating
LOAD           15:0     BLOCK         worst correlator cycles of one block
LOAD           23:16    UPDATE        worst loop engine cycles of one update
CMD_SAMPLE_HI  15:0     SAMPLE        bits 47:32 of the sample count
CMD_PARAM      9:0      G2            G2 initial state (START)
CMD_PARAM      14:12    LEN           integration length code
CMD_PARAM      20:16    BIT_PHASE     bit phase in ms, 0 to 19
CMD_PARAM      25:24    PULL_SET      coefficient set for PULL_IN
CMD_PARAM      29:28    TRACK_SET     coefficient set for TRACK
CMD            1:0      OP            1 START, 2 STOP, 3 CONFIG
CMD            13:8     CHANNEL       channel 0 to 47
CHAN_STATUS    2:0      STATE         0 IDLE, 1 WAIT, 2 PULL_IN, 3 TRACK,
                                      4 LOST
CHAN_STATUS    5:4      REASON        0 none, 1 WEAK, 2 LATE, 3 OVERRUN
CHAN_STATUS    8        OUTSTANDING   a command of the channel has not acted
=============  =======  ============  =========================================

The integration length codes 0 to 5 select 1, 2, 4, 5, 10 and 20 ms. A
write of ones to ``IRQ_STATUS`` or ``CMD_ERR`` clears those bits, and
CMD_ERR.CHANNEL keeps the channel of the last error. Any write
to ``LOAD`` clears both of its fields. ``TIC_HI`` arms the TIC when it is
written while CTRL.ENABLE is set, with the count in ``TIC_LO`` and
``TIC_HI``. A write while the bank is disabled does not arm it.

3.3 Coefficient sets
--------------------

A coefficient set holds the loop gains, the FLL discriminator mode, the
correlator spacing and the lock detector settings. Its words are listed
below. Gains are unsigned, and each gain has a right shift, so a gain term
is (gain x discriminator) / 2^shift with rounding (trk_design.rst, 4.3).

=====  =======  ==========  ===================================================
word   bits     field       meaning
=====  =======  ==========  ===================================================
0      15:0     K1          PLL proportional gain
0      31:16    K2          PLL first integrator gain
1      15:0     K3          PLL second integrator gain
1      31:16    F1          FLL gain into the frequency integrator
2      15:0     F2          FLL gain into the rate integrator
2      31:16    D1          DLL proportional gain
3      15:0     D2          DLL integrator gain
3      20:16    SPACING     early-late spacing in 1/16 chip, 2 to 16
3      24       FLL_2Q      1 for the two-quadrant FLL discriminator
3      30:28    LOCK_SHIFT  lock filter shift, 0 to 7
4      4:0      S1          shift of K1
4      9:5      S2          shift of K2
4      14:10    S3          shift of K3
4      19:15    SF1         shift of F1
4      24:20    SF2         shift of F2
4      29:25    SD1         shift of D1
5      4:0      SD2         shift of D2
5      15:8     COS_THR     phase lock threshold, unsigned, 1/256
5      23:16    LOCK_N      integrations for a lock change
5      31:24    LOST_N      weak integrations before LOST, 0 never
6      15:0     PWR_THR     weak signal threshold of the filtered power / 16
7      31:0     (none)      reads as zero
=====  =======  ==========  ===================================================

A ``COEF`` write is applied by the loop engine between two of its updates
or commands, so an update uses one value of every word of a set, either
the value before the write or the value after it.

3.4 Writes while channels run
-----------------------------

The correlator processes a block while the next one arrives, and the loop
engine updates a channel after the correlator has passed the end of its
integration, so ``IF_WORD``, ``COEF``, ``RPT_EN_LO``, ``RPT_EN_HI`` and
``TIC_HI`` can be written while updates of earlier blocks are still being
made. An update belongs to the block in which its integration ends, and
updates and their prompt reports are made in block order and in channel
order within a block (6.2). The point from which such a write takes
effect is given below in terms of a, the ``fe_count`` of the last sample
accepted before the cycle of the write (5.5), and block n, the block that
holds sample a + 1. The table gives, for each register, the blocks whose
updates (``IF_WORD``, ``COEF``), prompt reports (``RPT_EN``) or TIC checks
(``TIC_HI``) use the value before the write, either value, or the value
after it.

===============  ====================  ========================  ============
register         old value             either value              new value
===============  ====================  ========================  ============
IF_WORD          blocks before n - 2   blocks n - 2 and n - 1    block n on
COEF, each word  blocks before n - 2   blocks n - 2 and n - 1,   later blocks
                                       and block n if it ends
                                       at sample a + 256 or
                                       earlier
RPT_EN_LO, _HI   blocks before n - 2   blocks n - 2 and n - 1    block n on
TIC_HI           blocks ending before  the block ending at       block n on
                 sample a - 1          sample a - 1 or a
===============  ====================  ========================  ============

Where either value is allowed, the updates or prompt reports in that range
are split at one point. Every one before it uses the old value and every
one from it on uses the new value. The block allowed either TIC checks the
TIC armed before the write or the one armed by it. A pending TIC that the
write replaces makes a set only if a block holding it checked it first.

A ``COEF`` write is applied up to 200 cycles after it completes (2.3),
which is why block n can be affected. Each word is applied on its own, so
an update made between two word writes of one set uses the first word new
and the second old. A set in use is therefore not rewritten in place. It
is written while no channel uses it and then selected by CONFIG, which
acts exactly at the integration boundary of 5.4.

A START takes ``IF_WORD`` and the spacing of its pull-in set when the loop
engine takes the command, within 200 cycles of its CMD write (5.1). An
``IF_WORD`` or ``COEF`` write that completes within 200 cycles before or
after the CMD write may or may not be seen by the START. State reports
and prompt reports with CHANGE set are pushed whatever ``RPT_EN`` holds.

4 Channels
==========

4.1 States
----------

Each channel is in one of the states below. A channel in WAIT, PULL_IN or
TRACK is live, and a channel in PULL_IN or TRACK is running, so its
correlator and loops are active.

========  =====  ==============================================================
state     code   meaning
========  =====  ==============================================================
IDLE      0      not started, or stopped by STOP
WAIT      1      START taken, its sample not yet reached
PULL_IN   2      running with the pull-in coefficient set
TRACK     3      running with the tracking coefficient set
LOST      4      stopped by the bank, with the reason in CHAN_STATUS
========  =====  ==============================================================

A channel enters PULL_IN at its start sample. It enters TRACK once the
phase lock test has passed on LOCK_N consecutive integrations of the
pull-in set, and returns to PULL_IN once the test has failed on LOCK_N
consecutive integrations of the tracking set. It becomes LOST with reason
WEAK once the power test has failed on LOST_N consecutive integrations,
with reason LATE when one of its commands is too late, and with reason
OVERRUN on a block buffer overrun. A LOST channel keeps its last NCO words
and is not processed. The tests are given in trk_design.rst, 4.6.

4.2 Starting from an acquisition result
---------------------------------------

A START gives the sample count s at which chip 0 of the code begins, the
code phase at that sample within chip 0 (CMD_FRAC, in 2^-32 chip), the
carrier word and the code word. Software propagates the code phase of the
acquisition result to the next code epoch with the measured Doppler, and
picks s and the fraction so that the fraction is below the code word.
The carrier phase of the channel is zero at sample s.

Both words are unsigned fractions of a cycle or a chip per sample times
2^32, the carrier word taken as signed. The nominal code word is 2^28. The
carrier word includes the IF, so a signal at IF + Doppler has the carrier
word round((IF + Doppler) / 16.368 MHz x 2^32).

4.3 Loss of signal
------------------

When the signal of a running channel stops, its filtered power fp (design
specification, 4.6) decays toward the noise power, and the channel enters
LOST with reason WEAK once LOST_N consecutive integrations have failed the
power test. The weak counter is kept across a change between PULL_IN and
TRACK, so the larger LOST_N of the channel's two sets applies. A channel
whose signal stops enters LOST within

   (D + LOST_N + 1) x L ms

of the stop sample, with L the integration length in ms. D is the smallest
n for which

   (Ps - Pn) x (1 - 2^-k)^n <= (16 x PWR_THR - Pn) / 2,

with k = LOCK_SHIFT. Pn = 83.5 L is the mean of nbp with noise alone, for
noise whose standard deviation equals the magnitude threshold of the 2-bit
samples, and Ps - Pn = 7,244 L^2 is the part of nbp due to a signal of
50 dB-Hz. D therefore lets the expected power fall halfway from the
threshold to the noise power, and the added integration is the one in
progress at the stop. The bounds of the example sets (design
specification, section 7) are given below for signals of up to 50 dB-Hz,
with the larger LOST_N of each pair.

===========  ===  ===  =======  ===  ======  ======
sets         L    k    PWR_THR  D    LOST_N  bound
===========  ===  ===  =======  ===  ======  ======
1 ms pair    1    3    11       38   200     239 ms
20 ms pair   20   2    625      23   20      880 ms
===========  ===  ===  =======  ===  ======  ======

5 Commands
==========

5.1 Issue
---------

A command is staged in the CMD_* registers and issued by a write to CMD.
The fields used by each command are listed below. The staging registers
keep their values, so a command can be repeated with one write.

=======  ==================================================================
command  fields
=======  ==================================================================
START    sample, carrier word, code word, code fraction, G2, LEN, BIT_PHASE,
         PULL_SET, TRACK_SET
STOP     sample
CONFIG   sample, LEN, BIT_PHASE, PULL_SET, TRACK_SET
=======  ==================================================================

An issued command goes to the loop engine, which takes it within 200
cycles. STATUS.CMD_BUSY is set from the write until it is taken.

5.2 Refused at the write
------------------------

A write to CMD ends with ``pslverr``, the command is not taken and
CMD_ERR.REJECT is set in the cases below.

* STATUS.CMD_BUSY is set.
* CTRL.ENABLE is clear or the bank is halted.
* OP is 0, CHANNEL is above 47, LEN is above 5 or BIT_PHASE is above 19.
* START with a code word outside 2^28 - 2^24 to 2^28 + 2^24, or with a
  code fraction not below the code word.

A write to COEF word 3 with SPACING outside 2 to 16 and a write to
TIC_PERIOD of 1 to 2,047 end with ``pslverr`` and change nothing. They set
no error bit.

5.3 Taken by the loop engine
----------------------------

The loop engine checks the command against the channel when it starts on
it, with the outcomes below, in this order. A refused command sets its
CMD_ERR bit and CMD_ERR.CHANNEL and changes nothing else.

===============================================  ==============================
condition                                        outcome
===============================================  ==============================
a command of the channel is outstanding          refused, OUTSTANDING
START of a channel not IDLE or LOST              refused, STATE
STOP of an IDLE or LOST channel                  IDLE at once, reason cleared
CONFIG of a channel not PULL_IN or TRACK         refused, STATE
START                                            WAIT, outstanding
STOP or CONFIG of a running channel              outstanding
===============================================  ==============================

A STOP that puts a LOST channel in IDLE at once sends a state report.

5.4 Acting
----------

An outstanding command acts at its sample count s, and its outstanding
bit is cleared when it does.

* START: chip 0 of the code begins at sample s with the given fraction,
  and the channel enters PULL_IN with a state report. Samples before s are
  not used.
* STOP: the channel stops before sample s and enters IDLE with a state
  report. The integration in progress is discarded.
* CONFIG: the integration that ends at the first integration boundary at
  or after sample s is the last one with the old settings. The integration
  length, bit phase and coefficient sets of the command apply from the
  next integration on.

A channel that goes LOST drops its outstanding command without an error.
The dropped command has no later effect. A START of the channel taken
after it went LOST is handled as any other START (5.3, 5.5), whatever the
sample count of the dropped command.

5.5 Time windows
----------------

The outcome of a command depends on its sample count s and on a, the
``fe_count`` of the last sample accepted before the cycle of its CMD write.

=====================================  ======================================
sample count                           outcome
=====================================  ======================================
s >= a + 4096                          in time, acts at s
a - 4096 <= s < a + 4096               either in time or too late
s < a - 4096                           too late
=====================================  ======================================

The windows hold while the bank is enabled and not halted, at any sample
rate allowed by 2.2. A command issued before any sample has been accepted
since the bank was enabled is in time if s is at or after the start count
of block 0.

A command that is too late sets CMD_ERR.LATE, unless its channel has
dropped it (5.4). A running channel then enters LOST with reason LATE. A
channel in WAIT returns to IDLE with reason LATE, so the START is
refused. Both send a state report.

5.6 Enable and halt
-------------------

Setting CTRL.ENABLE starts block 0 with the next accepted sample. Clearing
it stops the bank at once: every channel enters IDLE with its reason and
outstanding bit cleared and no report, the integration queue is emptied,
the TIC is disarmed and a halt is cleared. The report FIFO, SEQ, the
measurement area, the written vector, the coefficient sets and the sticky
registers are kept.

A block buffer overrun halts the bank. Every live channel enters LOST with
reason OVERRUN and a state report, in channel order, the overrun is
recorded in IRQ_STATUS.OVR and no further sample is taken. Software clears
and sets CTRL.ENABLE to restart the bank.

6 Reports
=========

6.1 Format
----------

A report is 64 bits and is read as RPT_LO and RPT_HI. Its fields are
listed below.

=======  ==========  ==========================================================
bits     field       meaning
=======  ==========  ==========================================================
15:0     IP          prompt in-phase sum >>> 8, signed
31:16    QP          prompt quadrature sum >>> 8, signed
50:32    EPOCH       bits 18:0 of the epoch count at the integration end
51       CHANGE      the channel changed state with this report
52       PROMPT      1 for a prompt report, 0 for a state report
55:53    STATE       channel state after the report
57:56    REASON      channel reason after the report
63:58    CHANNEL     channel
=======  ==========  ==========================================================

A prompt report is made for every integration of a running channel. A
state report is made when a command acts or is too late, on an overrun
and on a STOP of a LOST channel. Its IP, QP and EPOCH are zero. A state
change made by an integration (TRACK, back to PULL_IN, LOST with reason
WEAK) is carried by that integration's prompt report with CHANGE set.

6.2 FIFO
--------

Reports enter a 64-entry FIFO in the order in which the loop engine makes
them, which is channel order within a block. A prompt report without
CHANGE is pushed only if the channel's bit in RPT_EN is set. If the FIFO
is full, the report is dropped, DROP_COUNT counts it and IRQ_STATUS.OVF is
set, and the channel's loops go on unchanged.

RPT_LO and RPT_HI read the head report, and the read of RPT_HI pops it.
With the FIFO empty both read zero and nothing is popped. Software reads
RPT_LO first. The channel's state is always available in CHAN_STATUS, so
a dropped state report loses no state.

7 Measurements
==============

7.1 TIC
-------

The TIC is a sample count. In the block that holds it, every channel that
is running at the TIC sample sends a snapshot of its state at that sample,
and the set is complete once the last slot of the block has been
processed. With a nonzero TIC_PERIOD the TIC then steps by the period,
and with a zero period it is disarmed. A TIC that lies in a block already
processed when it is armed is skipped: at the next block it steps once by
the period, or is disarmed, and no set is made for it. A periodic TIC that
lies further behind steps once per block until it catches up, and with a
period of one block (2,048) it never does, so software arms the TIC ahead
of the current count.

7.2 Channel words
-----------------

The measurement window holds 8 words per channel. Their contents are
listed below.

=====  =======  ============  =================================================
word   bits     field         meaning
=====  =======  ============  =================================================
0      31:0     EPOCH         code periods since the start sample
1      9:0      CHIP          chip index, 0 to 1022
1      18:16    STATE         channel state when the loop engine processes
                              the snapshot, after the other entries of its
                              slot
2      31:0     CODE_FRAC     code phase within the chip, 2^-32 chip
3      31:0     CODE_WORD     code word in use at the TIC
4      31:0     CARR_PHASE    carrier phase, 2^-32 cycle
5      31:0     CARR_CYCLES   whole carrier cycles, signed
6      31:0     CARR_WORD     carrier word in use at the TIC
7      31:0     (none)        zero
=====  =======  ============  =================================================

At the TIC sample the replica code phase is EPOCH x 1023 + CHIP +
CODE_FRAC / 2^32 chips and the replica carrier phase is CARR_CYCLES +
CARR_PHASE / 2^32 cycles, both counted from the start sample and both
without the code dither of trk_design.rst, 3.5. A channel whose bit in the
written vector is clear reads as zero, except STATE, which then gives the
channel's current state.

7.3 Sequence register
---------------------

SEQ guards the measurement set as a sequence lock. When the first snapshot
of a set is written, the written vector is cleared and SEQ steps to an
odd value. When the set is complete SEQ steps to the next even value and
IRQ_STATUS.SET is set. A set with no snapshot clears the written vector
and steps SEQ at once to the next even value above it. Software accepts
the words it read only if SEQ read the same even value before and after
them.

A set cut short by an overrun or by clearing CTRL.ENABLE is never
completed. SEQ stays odd, IRQ_STATUS.SET is not set, and the written
vector shows the snapshots written before the cut. The first snapshot of
the next set clears the written vector and steps SEQ by two to the next
odd value.

8 Interrupt
===========

``irq`` is high while any bit of IRQ_STATUS is set with its bit in
IRQ_ENABLE set. Each cause is sticky and is cleared by writing a one to
it.

9 Errors and limits
===================

The outcome of each error and limit is listed below.

===============================================  ==============================
condition                                        outcome
===============================================  ==============================
CMD field out of range, CMD while CMD_BUSY,      ``pslverr``, not taken,
CMD while disabled or halted                     REJECT
command of a channel with one outstanding        refused, OUTSTANDING
START of a live channel, CONFIG of a channel     refused, STATE
not running
command too late for its sample count            running channel LOST (LATE),
                                                 WAIT channel IDLE (LATE), LATE
block buffer overrun                             live channels LOST (OVERRUN),
                                                 bank halted, OVR
report FIFO full                                 report dropped and counted,
                                                 OVF
accumulator overflow                             saturation, no error
unmapped address                                 ``pslverr``, read returns 0
COEF SPACING or TIC_PERIOD out of range          ``pslverr``, not written
===============================================  ==============================

10 Requests that meet
=====================

The outcome where two requests meet on one register, channel or RAM is
listed below.

====================================================  ==========================
requests                                              outcome
====================================================  ==========================
W1C write and a new cause or error in one cycle       the bit stays set
DROP_COUNT write and a drop in one cycle              the count reads 1
LOAD write and a new worst case in one cycle          both fields read 0
report push and RPT_HI pop in one cycle               both happen
second command for a channel before the first acts    refused, OUTSTANDING
command for a channel and its update by the loop      the command waits for the
engine                                                update
integration of a channel ends while its STOP is       the integration is made
outstanding and before the STOP sample                and reported
channel goes LOST with a command outstanding          the command is dropped
START taken after LOST dropped a command              the START acts at its own
                                                      sample, whatever the
                                                      sample of the dropped
                                                      command
COEF write while a channel uses the set               every update uses the old
                                                      or the new value of the
                                                      word, split as in 3.4
TIC_HI write while a TIC block is being processed     the new TIC applies from
                                                      the next block
TIC and an epoch in the same sample                   the snapshot counts the
                                                      epoch (EPOCH, CHIP 0)
measurement read while a set is written               the read returns old or
                                                      new words, SEQ tells
CTRL.ENABLE cleared while a command is with the       the command is dropped
loop engine
====================================================  ==========================
