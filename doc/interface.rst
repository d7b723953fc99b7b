.. ============================================================================
.. interface.rst : ports, registers, jobs and results of ga_acq
.. ============================================================================

================================
Geirrod-ACQ interface datasheet
================================

1 Overview
==========

ga_acq is one acquisition engine. It captures GPS L1 C/A baseband from a
2-bit sample bus, searches the capture for one C/A code per job over a grid
of Doppler bins, and returns one result per job through an APB3 register
interface. Several instances can share one sample bus. The number formats
and algorithms are given in the design specification (design.rst).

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
paddr          in     12     APB3 byte address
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
high. There is no backpressure. The nominal rate is 16.368 Msps, one sample
in four cycles, and any pattern up to one sample per cycle is accepted.
Samples are used only while a capture is in progress and are ignored at
other times. ``fe_count`` is taken only with the first sample of a capture.

2.3 APB3 port
-------------

The APB3 port follows the AMBA APB protocol specification (APB3). Every
access completes with ``pready`` high in its first access cycle, except a
read of a ``RES_*`` register, which can insert up to 4 wait states.
``pslverr`` is valid with ``pready`` and is set for the cases in 4.3.
Accesses must be 32-bit and word aligned. An address with
``paddr[1:0] != 0`` is treated as unmapped.

A write takes effect on the clock edge that ends its last access cycle,
and that cycle is the cycle of the write in sections 4.4 to 4.6. A read
returns the state at the start of the cycle in which it completes, so an
event or a result write on that same cycle is seen by the next read.

2.4 Reset
---------

``rst_n`` is asynchronous on assertion. Its release is synchronized inside
the block and takes effect 2 cycles after ``rst_n`` rises. While the block
is in reset ``pready`` is low, ``irq`` is low and ``fe_valid`` is ignored,
so no port accepts a transfer. Reset clears every register to its reset
value, empties the job queue and the result FIFO, stops any job and marks
the capture invalid. RAM contents are not cleared and are never used
before they are written again. An APB access whose setup phase falls on
the first cycle after the release completes without wait states. A sample
on that cycle is ignored like any sample outside a capture, because reset
leaves no job to run. An access whose access phase is under way when
``rst_n`` falls is held with ``pready`` low and completes against the
registers as reset in the second cycle after the release, with the wait
states of 2.3 for a ``RES_*`` read.

3 Registers
===========

3.1 Register map
----------------

The registers are listed below. Offsets are byte addresses. Bits not
listed read as zero and ignore writes. The write-only registers read as
zero without an error.

=======  ==============  ====  ===========  ==================================
offset   name            type  reset        description
=======  ==============  ====  ===========  ==================================
0x000    ID              RO    0x47410100   block identifier and version
0x004    CTRL            WO    0            abort request
0x008    STATUS          RO    0            engine, queue and capture state
0x00C    IRQ_STATUS      W1C   0            sticky interrupt causes
0x010    IRQ_ENABLE      RW    0            interrupt enables
0x020    FE_IF           RW    0            IF oscillator step
0x024    FE_OFFSET       RW    0            oscillator offset step
0x028    FE_DEC          RW    0x20080201   decimation NCO step
0x02C    FE_QUANT        RW    37           requantizer threshold
0x040    JOB_CODE        RW    0            staging: PRN label, G2 state
0x044    JOB_DOPP        RW    0            staging: Doppler centre
0x048    JOB_SEARCH      RW    0            staging: bins, length, threshold
0x04C    JOB_PUSH        WO    -            push the staged job
0x080    RES_INFO        RO    0            head result: status and bin
0x084    RES_PHASE       RO    0            head result: code phase
0x088    RES_PEAK1       RO    0            head result: first peak
0x08C    RES_PEAK2       RO    0            head result: second peak
0x090    RES_TAG_LO      RO    0            head result: time tag 31:0
0x094    RES_TAG_HI      RO    0            head result: time tag 47:32
0x098    RES_POP         WO    -            remove the head result
=======  ==============  ====  ===========  ==================================

3.2 Fields
----------

The fields of the registers are given below.

==========  =======  ===========  ============================================
register    bits     field        description
==========  =======  ===========  ============================================
ID          31:16    BLOCK        block code, 0x4741
ID          15:8     MAJOR        major version, 1
ID          7:0      MINOR        minor version, 0
CTRL        0        ABORT        1 requests an abort, 0 has no effect
STATUS      0        BUSY         a job has been taken and its result is not
                                  yet in the FIFO
STATUS      1        ABORT_BUSY   an abort is in progress
STATUS      2        CAP_VALID    a valid capture is held
STATUS      6:3      CAP_LEN      length of the valid capture in ms, or 0
STATUS      11:8     QUEUED       jobs in the queue, 0 to 8
STATUS      16:12    RESULTS      results in the FIFO, 0 to 16
IRQ_*       0        RESULT       a result was written to the FIFO
IRQ_*       1        JOB_ERR      a push was refused
IRQ_*       2        ABORT_DONE   an abort has finished
FE_IF       31:0     STEP         IF per sample, 2^32 units of 16.368 MHz
FE_OFFSET   31:0     STEP         oscillator offset, same units, added
FE_DEC      31:0     STEP         output rate, 2^32 units of 16.368 MHz
FE_QUANT    9:0      THRESH       magnitude threshold of a window sum
JOB_CODE    7:0      PRN          label copied into the result
JOB_CODE    25:16    G2_INIT      G2 register at chip 0, bit i-1 = stage i
JOB_DOPP    31:0     CENTRE       carrier word of the centre bin, signed
JOB_SEARCH  5:0      BINS         bin count, 1 to 41
JOB_SEARCH  11:8     LEN          integration length in ms, 1 to 8
JOB_SEARCH  23:16    THRESH       ratio threshold, unsigned Q4.4
JOB_SEARCH  24       CAPTURE      1 captures LEN ms, 0 reuses the capture
RES_INFO    1:0      STATUS       0 OK, 1 NO_CAPTURE, 2 ABORTED
RES_INFO    2        DETECT       detection
RES_INFO    15:8     PRN          PRN label of the job
RES_INFO    21:16    BIN          best bin index, 0 to BINS-1
RES_INFO    30:24    EXP          accumulator exponent of the best bin
RES_PHASE   10:0     PHASE        code phase of the first peak, samples
RES_PEAK1   17:0     PEAK1        first peak of the best bin
RES_PEAK2   17:0     PEAK2        second peak of the best bin
RES_TAG_LO  31:0     TAG          time tag bits 31:0
RES_TAG_HI  15:0     TAG          time tag bits 47:32
==========  =======  ===========  ============================================

The carrier word of Doppler ``f`` Hz is ``f * 2^32 / 2.048e6``, so one bin
of 500 Hz is 2^20. The front end registers are latched with the first
sample of a capture, and writing them later in the capture affects the
next capture. ``CAP_LEN`` reads 0 while ``CAP_VALID`` is clear. In every
read of ``STATUS``, ``QUEUED + BUSY + RESULTS`` equals the jobs accepted
since reset less the results popped.

4 Operation
===========

4.1 Jobs
--------

Software writes ``JOB_CODE``, ``JOB_DOPP`` and ``JOB_SEARCH`` and then
writes any value to ``JOB_PUSH``. The staging registers keep their values,
so a series of similar jobs needs only the changed fields. A push is
accepted when all of the conditions below hold.

* ``BINS`` is 1 to 41 and ``LEN`` is 1 to 8. Every other field may take
  any value.
* The queue holds fewer than 8 jobs at the start of the cycle of the push.
* Queued jobs, the running job and stored results number fewer than 16.
* No abort is in progress, that is ``STATUS.ABORT_BUSY`` would read low on
  the cycle of the push.

A refused push ends with ``pslverr`` high, changes nothing else and sets
``IRQ_STATUS.JOB_ERR``. Every accepted job holds a result slot, so the
engine never waits on a full result FIFO.

The engine takes the head job when it is idle and runs it as follows.

1. With ``CAPTURE`` set, the capture is invalidated and ``LEN`` ms are
   captured from the sample port. The capture starts with the first sample
   transferred 3 or more cycles after the cycle in which the job is taken,
   and the time tag names that sample (4.2). Capture waits for samples with
   no time-out.
2. With ``CAPTURE`` clear and no valid capture of at least ``LEN`` ms, the
   job ends at once with status NO_CAPTURE.
3. The code spectrum of ``G2_INIT`` is computed.
4. Bins ``k = 0 .. BINS-1`` are searched in ascending order at carrier
   word ``CENTRE + (k - floor(BINS/2)) * 2^20``, each over milliseconds 0 to
   ``LEN-1`` of the capture.
5. One result is written to the FIFO. The next job is taken only after
   this write, so results leave in job order.

4.2 Results
-----------

The head result of the FIFO is read through ``RES_INFO`` to ``RES_TAG_HI``
in any order and any number of times. A write to ``RES_POP`` removes it.
Reads of the result registers return zero while the FIFO is empty. The
fields of an OK result are defined in the design specification
(sections 6 and 7). The time tag is the ``fe_count`` of the first sample of
the capture that the job searched, also when the job reused it. Results
with status NO_CAPTURE or ABORTED carry the job's PRN, ``DETECT`` clear and
zero in every other field.

4.3 Errors
----------

The outcomes of refused accesses are listed below.

=============================================  ==========================
access                                         outcome
=============================================  ==========================
push with a field out of range                 pslverr, JOB_ERR set
push with the queue or the credit full         pslverr, JOB_ERR set
push during an abort                           pslverr, JOB_ERR set
write of RES_POP with the FIFO empty           pslverr, no effect
write of a read-only register                  pslverr, no effect
access to an unmapped address                  pslverr, reads return 0
=============================================  ==========================

4.4 Abort
---------

Writing 1 to ``CTRL.ABORT`` stops the running job and ends it with an
ABORTED result, then takes every job that was queued at the time of the
write and ends each with an ABORTED result, in order.
``STATUS.ABORT_BUSY`` is high from the cycle after the write until the
last of these results is in the FIFO and every unit is idle, and
``IRQ_STATUS.ABORT_DONE`` is set at that point. This takes at most 256
cycles from the write. An abort during a capture
leaves no valid capture. An abort at any other time keeps the capture.
An abort with no job running and an empty queue only sets ``ABORT_DONE``.

The abort acts on the cycle after the write, the first cycle of
``ABORT_BUSY``. A job taken before that cycle is the running job, and a
job that would be taken on it stays queued and ends ABORTED. The running
job keeps its computed result only when the engine offered that result to
the FIFO on or before the cycle of the write. Such a result is written as
computed even when its FIFO write begins later, and it is counted by
``STATUS.RESULTS`` by the second cycle after the one the abort acts on.
Every other result of the abort is ABORTED. A job that ends at once with
NO_CAPTURE offers its result on the cycle after it is taken, so it keeps
NO_CAPTURE when taken before the cycle of the write and ends ABORTED when
taken on it.

A write to ``CTRL.ABORT`` whose abort would act while ``ABORT_BUSY`` is
high has no further effect. A write on the last cycle of ``ABORT_BUSY``
acts after the abort has ended and starts a new one.

4.5 Interrupt
-------------

``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set,
from the cycle after the event or the register write.
Each cause bit is set by its event and cleared by writing 1 to it. When
an event and a clearing write meet in one cycle the bit stays set.

4.6 Meeting requests
--------------------

The outcome wherever two requests can meet on one cycle or one resource is
given below.

================================================  ==========================
meeting                                           outcome
================================================  ==========================
push on the cycle the engine takes a job          both take effect and the
                                                  credit counts stay exact,
                                                  but a full queue is
                                                  counted before the take,
                                                  so that push is refused
CTRL write on the cycle the engine takes a job    the taken job ends
                                                  ABORTED, see 4.4
abort while a result is being written             that result is kept as
                                                  computed, later jobs are
                                                  ABORTED, see 4.4
abort written during an abort                     no further effect,
                                                  see 4.4
push during an abort                              refused, see 4.3
result write and a ``RES_*`` read                 the write goes first, the
                                                  read waits and returns the
                                                  head as it stood at the
                                                  start of its last cycle
``RES_POP`` and a result write on one cycle       both take effect if
                                                  the FIFO held a result,
                                                  else the pop is refused
``IRQ_STATUS`` clear and its event on one cycle   the bit stays set
front end register write during a capture         used by the next capture,
                                                  also when written on the
                                                  cycle of its first sample
abort acting on the cycle a job would be taken    the job stays queued and
                                                  ends ABORTED
================================================  ==========================
