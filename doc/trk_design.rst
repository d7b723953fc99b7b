.. ============================================================================
.. trk_design.rst : number formats, algorithms and units of ga_trk
.. ============================================================================

==========================================
Geirrod tracking bank design specification
==========================================

1 Structure
===========

The 48 channels of ga_trk share one correlator datapath and one loop
engine. Accepted samples are written into a double-buffered block buffer.
While one block of 2,048 samples is being written, the correlator runs the
48 channel slots in order over the previous block, 16 samples per cycle.
Each integration goes to the loop engine, which computes the
discriminators and filters and writes the NCO words that the correlator
uses from the next block on.

::

   sample bus      +------------+ 16 samples  +---------------------+
   fe_valid, fe_i, | ga_trk_buf |------------>| ga_trk_corr         |
   fe_q, fe_count  | block RAM  |  per cycle  | 16 lanes, E/P/L     |
                   +------------+             | channel state RAM   |
                                              +---------------------+
                              control rows  ^          | integrations,
                              (words, cmd)  |          v snapshots
   APB3  <-> +-----------------+ commands  +---------------------+
   irq   <-- | ga_trk_regs     |---------->| ga_trk_loop         |
             | reports and     |<----------| CORDIC, divider,    |
             | measurements    | reports,  | multiplier, states  |
             +-----------------+ snapshots | control, loop RAMs  |
                                           +---------------------+

The units and the state each one owns are listed below.

===========  =================================================================
unit         owns
===========  =================================================================
ga_trk_buf   sample packing, block buffer RAM, block start counts, overrun
ga_trk_corr  slot schedule, channel state RAM, lanes, code generators,
             accumulators, epochs, command sampling, TIC snapshots, dither
ga_trk_loop  integration queue, control RAM, loop state RAM, channel
             states, discriminators, filters, lock detectors, commands,
             coefficient sets
ga_trk_regs  APB3 slave, configuration, coefficient buffer, command staging,
             report and measurement RAM, sequence lock, interrupt
===========  =================================================================

Every memory is one instance of the project's single-port RAM wrapper.
Read data appears on the cycle after the address and holds until the next
read, and no content is reset or read before it is written. Each memory
has exactly one writer, as listed below.

=========================  ===========  =======  ==============================
memory                     writer       size     contents
=========================  ===========  =======  ==============================
block buffer               ga_trk_buf   256x64   two blocks of 128 words
channel state              ga_trk_corr  256x64   5 rows per channel, and
                                                 2 rows at 5 x CHANNELS that
                                                 hold the TIC state
control                    ga_trk_loop  256x64   4 rows per channel, 3 used
loop state                 ga_trk_loop  256x64   4 rows per channel, and the
                                                 coefficient sets from row 192
reports and measurements   ga_trk_regs  256x64   64 reports, 4 rows per channel
=========================  ===========  =======  ==============================

The correlator reads the control RAM through a port of the loop engine,
with priority over the loop engine's own accesses. Row r of channel c is
at address 5 c + r in the channel state RAM and at 4 c + r in the control
and loop state RAMs. Word w of coefficient set s is held in bits 31:0 of
row 192 + 8 s + w of the loop state RAM, and bits 63:32 of the row are
zero. The loop engine writes zero into these 32 rows in the 32 cycles
after reset, so every set reads as zero until it is written, and it
serves every COEF access from them (9.1).

2 Block buffer
==============

A sample is packed as 4 bits {I sign, I magnitude, Q sign, Q magnitude},
and sample k of a word (k = 0 to 15) takes bits 4 k + 3 to 4 k. A word is
written once 16 samples have been packed, one cycle after its last sample
arrives. Block n occupies half n mod 2 of the RAM, word w at address
128 (n mod 2) + w.

When the last word of a block has been written, the block is handed to
the correlator with its half and its start count. If the correlator is
still busy with the previous block in that cycle, the block is an
overrun: it is not handed over, the bank is halted and the overrun is
reported to the loop engine and the registers. A halted bank takes no
samples until CTRL.ENABLE is cleared.

A buffer write takes the RAM port in its cycle. A correlator read in that
cycle is not granted and is retried. Clearing CTRL.ENABLE empties the
packer and restarts the block count.

3 Correlator
============

3.1 Slot schedule
-----------------

The correlator processes block n once the buffer hands it over. It runs
slots 0 to 47 in order. The slot of a channel that is not live (IDLE or
LOST in the loop engine) reads nothing and takes at most 2 cycles. The
slot of a live channel reads the channel's three control rows and, if the
channel has started, its channel state rows, processes the words of the
block that the channel uses and writes its state back. The rows of the
next channel are read once the previous slot has written its state back,
and its control rows are read only once the loop engine has no
integration or command of that channel pending (the interlock of 4.1).
The live test is repeated until row 0 is granted, so a slot that waits
at the interlock while the loop engine stops its channel reads nothing
and queues nothing. Rows 1 and 2 are granted in the two cycles after
row 0.
The set-complete marker follows slot 47 of a block that holds a TIC.

The correlator is busy from the handover of a block until its last slot
has been written back and its last queue entry sent.

3.2 Channel state
-----------------

The state of a running channel is listed below, as seen at lane 0 of the
next cycle to process.

===========  =====  ===========================================================
field        bits   meaning
===========  =====  ===========================================================
carr_phase   32     carrier phase, 2^-32 cycle
carr_cycles  32     whole carrier cycles, signed, with carr_phase a 64-bit
                    phase
code_frac    32     code phase within the chip, 2^-32 chip
code_chip    11     chip index, 0 to 1024, wrapped lazily (3.4)
g1, g2       10+10  generator states of chip code_chip - 1
epoch        32     epochs since the start, signed, -1 before the first
ms20         5      epoch mod 20
len, bp      3+5    integration length code and bit phase in use
cfg_armed    1      a CONFIG has been armed (3.9)
ie .. ql     6x24   accumulators IE, QE, IP, QP, IL, QL
===========  =====  ===========================================================

The NCO words and the spacing are read from the control rows for every
block and are not part of this state.

3.3 Carrier mixing
------------------

The sample of lane k has the value s = si + j sq, each component
(sign ? -1 : +1) x (magnitude ? 3 : 1). Its table index is formed from the
top 16 bits of the phase and of the word:

   idx_k = ((carr_phase[31:16] + k x carr_word[31:16] + 2048) mod 2^16) >> 12

and c = T[idx_k], s_n = T[(idx_k - 4) mod 16], with T the 16-entry table
7, 6, 5, 3, 0, -3, -5, -6, -7, -6, -5, -3, 0, 3, 5, 6. The mixed sample is

   mi = si x c + sq x s_n,   mq = sq x c - si x s_n.

After a full cycle the 64-bit phase {carr_cycles, carr_phase} steps by 16
times the sign-extended carrier word.

3.4 Code NCO and lane positions
-------------------------------

The prompt position of lane k is counted in 2^-16 chip from the start of
chip code_chip. With F = code_frac[31:16] and W = code_word[31:16], the
lane positions are

   P_k = F + k x W,   k = 0 to 15.

Because 15 x W is less than one chip, the chip of the lanes changes at
most once within a word, and the lanes find the last lane before that
change instead of forming every P_k. F and W are truncated, so P_k never runs ahead of the exact code
phase of its sample and trails it by less than 16 x 2^-16 chip. After a
full cycle, {code_chip, code_frac} steps by 16 x code_word (a 36-bit sum
whose carry adds 0, 1 or 2 to code_chip), and code_chip is reduced by 1023
if an epoch was found in the cycle.

The unwrapped chip of lane k is U_k = code_chip + (P_k >> 16). An epoch is
at the first lane k of the cycle with U_k >= 1023. Because the positions
trail, an epoch (the start epoch included) can be found one sample after
its exact sample, and a crossing that the lanes of a cycle miss is found
at lane 0 of the next cycle, with code_chip above 1022 for that cycle. The
exact snapshot of 3.10 counts an epoch from its exact sample, so the two
can differ by one epoch on that one sample. The chip bit of a lane offset o (o = -1 to 2) is bit
(code_chip + o) mod 1023 of the code, where chip 0 is G1 = all ones and
G2 = the START's G2 state, and the chip value is +1 for bit 0 and -1 for
bit 1.

3.5 Dither
----------

A 32-bit Galois LFSR with the mask 0x80200003 is set to 0xACE12468 when
the bank is cleared. One step is
state = (state >> 1) ^ (bit 0 of state ? 0x80200003 : 0).
At the start of every slot, live or not, it steps 12 times, and the dither
of the slot is d = (state mod 4096) - 2048, in 2^-16 chip, which is
uniform over plus or minus half a sample.

3.6 Early, prompt and late chips
--------------------------------

With h = SPACING x 2048 from the control rows, the offsets of lane k are

   o_E = floor((P_k + d + h) / 2^16)
   o_P = floor((P_k + d) / 2^16)
   o_L = floor((P_k + d - h) / 2^16)

and the chips cE, cP and cL are the chip values at those offsets. The
epoch of 3.4 and every NCO quantity use the undithered position P_k.

3.7 Accumulators
----------------

Each lane that is not masked adds mi x cE to IE, mq x cE to QE, mi x cP to
IP, mq x cP to QP, mi x cL to IL and mq x cL to QL. The 16 lane terms of
one accumulator are summed first, then added to the 24-bit accumulator
with saturation to -2^23 and 2^23 - 1, once per cycle. A cycle that holds
an epoch makes two such additions: the lanes before the epoch lane into
the old sums, then the lanes from the epoch lane on into the new sums.

3.8 Epochs and integrations
---------------------------

At an epoch, epoch steps by one and ms20 by one modulo 20. With L the
length in ms of the length code in use, the epoch ends an integration if

   ((ms20 - bp) mod 20) mod L = 0,

evaluated with the new ms20. The old sums and the new epoch count then go
on the queue as an integration, and the sums restart at zero. The epoch
that takes epoch from -1 to 0 is the start epoch: it never ends an
integration, and the sums restart at zero there.

3.9 Commands at their sample
----------------------------

The control rows carry the channel's outstanding command. When the rows of
channel c are read for block n with start count B, a command with sample
count s is handled as below. A sample in the block is at word
w = (s - B) >> 4 and lane k0 = (s - B) mod 16.

* START, B <= s < B + 2048: the channel starts. Its state is set as it
  would be at lane 0 of word w:
  {carr_cycles, carr_phase} = -k0 x carrier word (64-bit),
  {code_chip, code_frac} = 1023 x 2^32 + code fraction - k0 x code word,
  epoch = -1, ms20 = 19, the sums zero, and G1 and G2 those of chip
  code_chip - 1. Lanes before k0 of word w are masked, and words before w
  are skipped. A START_DONE entry is queued.
* STOP, B <= s < B + 2048: the channel runs up to lane k0 of word w,
  masking that lane and every later one, and stops. The sums are dropped,
  and a STOP_DONE entry is queued.
* CONFIG, s < B + 2048, not armed: the command is armed. The first epoch
  in or after this block that ends an integration under the old settings
  and lies at sample s or later applies it: that integration goes on the
  queue with its CONFIG flag set, and the new length code and bit phase
  apply from the next epoch. The arm is cleared.
* Any command with s < B, except an armed CONFIG: too late. A LATE entry
  is queued and the channel is not processed in this block.
* Any command with s >= B + 2048: the channel waits (START) or runs on
  with its old settings.

A channel in WAIT (live, not started) has no channel state read or
written.

3.10 TIC snapshot
-----------------

At the start of each block the TIC is checked. If it is armed and lies
before the block start B, it steps by TIC_PERIOD, or is disarmed if the
period is zero. If it then lies in the block, the block is a TIC block.

In a TIC block, a channel that is running at the TIC sample t sends a
snapshot of its state at t. With the cycle's lane-0 state and k the lane
of t, the snapshot is computed exactly:

   x = {code_chip, code_frac} + k x code_word        (chips and fraction)
   if x's chip part >= 1023: subtract 1023, epoch_s = epoch + 1
   {cycles, phase} = {carr_cycles, carr_phase} + k x carrier word

where epoch is the count at lane 0 of the cycle, before any epoch found
in it. After the last slot of a TIC block, a SET_DONE entry is queued and
the TIC steps by the period or is disarmed.

3.11 Queue entries
------------------

The correlator sends entries to the loop engine on a valid and ready
handshake and stalls while the queue is full. The entries of one slot are
queued in the order of their samples, and the slot's SNAP comes after
every other entry of the slot. The entry types are listed below.

==========  ====  =============================================================
type        code  payload
==========  ====  =============================================================
INT         0     channel, CONFIG flag, epoch, IE, QE, IP, QP, IL, QL
START_DONE  1     channel, OP of the command
STOP_DONE   2     channel, OP of the command
LATE        3     channel, OP of the command
SNAP        4     channel, epoch_s, chip, code_frac, cycles, phase, carrier
                  word, code word
SET_DONE    5     none
==========  ====  =============================================================

A START_DONE, STOP_DONE or LATE carries the op field of the control rows
that its slot read (section 5) in data bits 1:0. The loop engine needs it
for a LATE, which acts in a different channel state for a START than for
a STOP or CONFIG (4.7).

4 Loop engine
=============

4.1 Queue, update rule and interlock
------------------------------------

The loop engine takes queue entries in arrival order. A command from the
registers is taken before the next entry, even when entries of its
channel are still in the queue or still to be queued by the channel's
slot. A START_DONE, STOP_DONE or LATE among them acts only if the channel
is still in the state that the entry's command left it in (4.7), so an
entry of a command that the channel has dropped does not act on a command
taken after it. The queue is the correlator's output entry. The loop
engine works on the offered entry in place and takes it once it no longer
needs its payload. It takes an INT at step 2 of its update, once the
CORDIC and the magnitudes have their inputs and the engine holds the
prompts, epoch and CONFIG flag, and any other entry at the end of its
processing. The correlator's read of the control rows of channel c waits
while the queue holds, or the engine is processing, an entry of type INT,
START_DONE, STOP_DONE or LATE of c or a command for c, because each of
them can write c's control rows. A command for c is not taken in the
cycle in which the correlator is granted row 0 of c, nor while it reads
rows 1 and 2, so a slot reads its three rows as one. Such a command waits
at most two cycles, and the idle engine waits with it, so it is still
taken before the next entry. An update takes at most 128 cycles from
the start of its processing to the write of the control rows.

An integration that ends in block n therefore sets the NCO words that the
correlator uses for the whole of block n + 1 and later blocks.

4.2 Discriminators
------------------

Angles are signed 16-bit values in 2^-16 cycle. The CORDIC takes the
24-bit IP and QP of an integration and carries its angle z with 4 guard
bits, in 2^-20 cycle. It first rotates into the right half plane: if
IP < 0 and QP >= 0, (x, y, z) = (QP, -IP, 2^18); if IP < 0 and QP < 0,
(x, y, z) = (-QP, IP, -2^18); else (x, y, z) = (IP, QP, 0). It then runs
15 iterations i = 0 to 14 on 26-bit signed x and y:

   if y >= 0: x, y, z = x + (y >>> i), y - (x >>> i), z + A_i
   else:      x, y, z = x - (y >>> i), y + (x >>> i), z - A_i

with A_i = round(2^20 x atan(2^-i) / 2 pi) (131072, 77376, 40884, 20753,
10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10). The result is
rounded to 16 bits, theta = ((z + 8) >>> 4) modulo 2^16. Its error
against atan2 is bounded by the sum of the table rounding (at most
0.47 LSB), the residual angle after the last iteration (0.64 LSB), the
final rounding (0.5 LSB) and the shift truncation of x and y
(30 / r x 2^16 / 2 pi LSB at a radius r), which is below 2 LSB at full
scale (r = 2^23 - 1).

The fold of an angle a into the half cycle is a - 32768 for a >= 16384,
a + 32768 for a < -16384, else a. The discriminators are

   phi = fold(theta)                                        (PLL, Costas)
   f   = (theta - theta_prev) mod 2^16, signed              (FLL)
   f   = fold(f)                               if FLL_2Q is set

and f is zero on the first integration after a start. theta_prev is then
set to theta. This FLL discriminator is the arctangent of cross over dot
of the two prompts, four- or two-quadrant.

The magnitude of an early or late pair is (30 hi + 15 lo) >> 6 of the
larger and smaller absolute value, as in the acquisition engine. With
mE and mL the early and late magnitudes, n = mE - mL and s = mE + mL, the
DLL discriminator is

   e = 0                                   if s = 0
   e = sign(n) x min(32767, floor(abs(n) x 2^15 / s))   otherwise,

formed by a shift-subtract divider of 16 steps.

4.3 Gain terms
--------------

A gain term of gain g (unsigned 16 bits), shift S and discriminator x
(signed 16 bits) is

   term(g, S, x) = (g x x + (S > 0 ? 2^(S-1) : 0)) >>> S,

from a 32-bit signed product, with the sum taken exactly. Integrators
are 48-bit signed in 2^-48 cycle or chip per sample and saturate at -2^47
and 2^47 - 1 on every write.

4.4 Carrier filter
------------------

With cr the rate integrator and cf the frequency integrator, an
integration makes

   cr' = sat(cr + term(K3, S3, phi) + term(F2, SF2, f))
   cf' = sat(cf + ((cr + cr') >>> 1) + term(K2, S2, phi) + term(F1, SF1, f))
   v   = ((cf + cf') >>> 1) + term(K1, S1, phi)
   carrier word = bits 47:16 of v

and cr and cf take the new values. The sums are formed without
intermediate saturation, in 50 bits.

4.5 Code filter
---------------

The carrier aiding is a = floor(dc x 2788937 / 2^32), with dc the carrier
word made by this update (4.4) minus IF_WORD as a signed 32-bit
difference, since 2788937 is 2^32 / 1540 rounded. With cd the code
integrator,

   cd' = sat(cd + term(D2, SD2, e))
   w   = ((cd + cd') >>> 1) + term(D1, SD1, e)
   code word = clamp(2^28 + a + (w >>> 16), 2^28 - 2^24, 2^28 + 2^24)

and cd takes the new value.

4.6 Lock detectors and states
-----------------------------

With ps = sat16(IP >>> 8) and qs = sat16(QP >>> 8), the narrow-band
difference and power are nbd = ps^2 - qs^2 and nbp = ps^2 + qs^2. With
k = LOCK_SHIFT, the filters are 36-bit signed:

   fd' = fd + ((nbd - fd) >>> k),   fp' = fp + ((nbp - fp) >>> k)

The phase lock test passes if 256 x fd' >= COS_THR x fp'. The power test
fails if fp' < 16 x PWR_THR.

The set in use is the pull-in set in PULL_IN and the tracking set in
TRACK. Its LOCK_N and LOST_N apply, and the counters count as below.

* weak = weak + 1 (saturating at 255) if the power test fails, else 0.
  With LOST_N > 0 and weak >= LOST_N, the channel enters LOST (WEAK).
* Otherwise, in PULL_IN, lock = lock + 1 (saturating) if the phase test
  passes, else 0, and lock >= LOCK_N enters TRACK. In TRACK,
  lock = lock + 1 if the test fails, else 0, and lock >= LOCK_N enters
  PULL_IN. The lock counter restarts at zero on a change.

On LOST the control rows keep the previous NCO words and the channel is
no longer live.

4.7 Update order
----------------

An INT entry of channel c is processed in the order: read the loop state,
CORDIC, magnitudes and divider, carrier filter, code filter, lock
detectors and state, loop state write, control row write, report. The
control rows get the new words and the spacing of the set in use after
the state change. If the entry's CONFIG flag is set, the new sets become
the channel's sets after this update, the outstanding bit is cleared and
the spacing written is that of the new set for the new state.

The OP of a START_DONE, STOP_DONE or LATE gives its command, and the
entry acts only if the channel is still in the state that the command
left it in. That state is WAIT for a START and PULL_IN or TRACK for a STOP
or CONFIG. A START_DONE then makes the channel PULL_IN, a STOP_DONE makes
it IDLE, and a LATE makes a WAIT channel IDLE (LATE) and a running channel
LOST (LATE). Each clears the command in the control rows and the
outstanding bit and sends a state report. A SNAP adds the channel's state
at the time it is processed, after every other entry of its slot, and
goes to the registers as 4 measurement rows. A SET_DONE goes to the
registers.

A START_DONE, STOP_DONE or LATE whose channel is in any other state when
it is processed is dropped without a report, an error or a control row
write, and an INT of a channel that is not running is dropped without a
report. Such a command entry belongs to a STOP or CONFIG that the channel
dropped when an INT made it LOST (4.6). It can still be in the queue
behind that INT, or still to be queued by the slot, when a START of the
channel is taken and puts the channel in WAIT. It then finds WAIT and is
dropped, while every entry of the new START comes from a later read of
the control rows and is queued behind it. An outstanding START cannot be
dropped in this way, because an INT of a WAIT channel is dropped, and an
overrun or a bank clear that drops commands also empties the queue.

4.8 Commands
------------

A taken command is checked as in the interface datasheet. A START then
sets the loop state

   cr = 0, cf = carrier word << 16 (signed), theta_prev = 0, first = 1,
   cd = (code word - 2^28 - a) << 16, with a the aiding of the carrier word,
   fd = fp = 0, lock = weak = 0,

the channel's sets, and the control rows with the words, the spacing of
the pull-in set and the command. STOP and CONFIG write the command into
the control rows and keep the words. The channel's pending bit holds the
correlator's read while the rows are written.

4.9 Overrun
-----------

On an overrun the loop engine empties the queue, and every live channel
enters LOST (OVERRUN) with a state report, in channel order.

5 Control rows
==============

The control rows of a channel are listed below.

====  =======  ===========  ===================================================
row   bits     field        meaning
====  =======  ===========  ===================================================
0     31:0     carr_word    carrier word
0     63:32    code_word    code word
1     31:0     frac         START code fraction
1     41:32    g2           START G2 state
1     44:42    len          START or CONFIG length code
1     49:45    bp           START or CONFIG bit phase
1     54:50    spacing      spacing in 1/16 chip
1     56:55    op           0 none, 1 START, 2 STOP, 3 CONFIG
2     47:0     sample       command sample count
====  =======  ===========  ===================================================

Row 0 is written by a START and by every integration update that does not
end in LOST, and by nothing else, so its writes are the sequence of NCO
word pairs of the bank. Rows 1 and 2 are written by every taken command
and by every entry that clears a command.

6 Registers unit
================

6.1 Module
----------

ga_trk_regs is one module in ga_trk_regs.v. Its sections hold the address
decode and access phase, the bank configuration and interrupt registers,
the command staging and issue, the coefficient buffer, and the report FIFO,
measurement rows and RAM port. It is kept as one module because the flow
synthesizes each module on its own, and one module lets the decode and the
read data merge be shared.

6.2 Decode and read data
------------------------

The page and word index of paddr are registered in every cycle. APB holds
paddr and pwdata from the setup phase to the end of the access, so in every
access phase these flops hold the decode of the address on the bus, and the
register selects, the read data and regs_st_chan are timed from flops. Each
group of registers forms its own read word, which is zero unless one of its
registers is selected, and the words are merged by OR.

The checks that decide pslverr are registered one cycle ahead in the same
way: the OP and CHANNEL fields of a CMD write, the TIC_PERIOD range and the
COEF SPACING range from the bus in the setup phase, and the LEN, BIT_PHASE,
code word and code fraction checks from the staging registers, which
settle at least one cycle before any CMD write.

6.3 Report and measurement RAM
------------------------------

The report and measurement RAM holds the report FIFO at rows 0 to 63 and
the measurement rows of channel c at rows 64 + 4 c to 64 + 4 c + 3. The
measurement rows pack words 0 and 1, 2 and 3, 4 and 5, and 6 and 7 of the
channel's window, the lower word in bits 31:0. An APB read of a report or
measurement word takes the RAM port in its third access cycle and
completes in its fourth. The loop engine's writes wait in that third
cycle, so the FIFO and the written vector cannot change between it and
the completion, and the half of the RAM word to return, or the STATE of an
unwritten channel, is chosen there and kept in flops.

6.4 Commands and coefficients
-----------------------------

The staging registers and the report enables are flops. The report
enables reset to ones and are held inverted, because the flops of the
library reset to zero. An issued command is copied out of the staging
registers and held until the loop engine takes it, so software can stage
the next command meanwhile.

The coefficient sets are held in rows of the loop state RAM (section 1),
and every COEF access goes over the coefficient port of 9.1. A COEF write
is placed in a one-word buffer and completes at once, unless the buffer still holds an
earlier write, in which case it waits until the loop engine has taken that
one. A COEF read waits until the buffer is empty, is then sent, and
completes in the cycle after its grant with the word. While the buffer is
empty its request fields follow the bus, and they hold from the request
to the grant.

6.5 Load
--------

Each LOAD field keeps a run counter, the worst case and a flag for a run
below the worst case. With the flag clear the worst case follows the run
one cycle later. With it set the worst case holds, and the flag clears one
cycle after the run equals the worst case, where both hold the same value.

7 Example coefficient sets
==========================

The example sets were computed from the loop bandwidths Bn in the units
of 4.3. With T the integration length, C = 2^32 / 16.368 MHz and
d = SPACING / 16 chip, the gains are listed below.

==================  ==========================================================
loop                gains
==================  ==========================================================
PLL, third order    omega0 = Bn / 0.7845, K1 = 2.4 omega0 C,
                    K2 = 1.1 omega0^2 T C, K3 = omega0^3 T^2 C
PLL, second order   omega0 = Bn / 0.53, K1 = 1.414 omega0 C,
                    K2 = omega0^2 T C, K3 = 0
FLL, second order   omega0 = Bn / 0.53, F1 = 1.414 omega0 C,
                    F2 = omega0^2 T C
FLL, first order    F1 = 4 Bn C, F2 = 0
DLL, second order   omega0 = Bn / 0.53, with Cd = C (2 - d),
                    D1 = 1.414 omega0 Cd, D2 = omega0^2 T Cd
==================  ==========================================================

The 1 ms pull-in set has a second-order PLL and a first-order FLL, so
neither writes the rate integrator cr in PULL_IN. With a third-order PLL or
a second-order FLL in the pull-in set, cr winds up while the frequency is
pulled in and still holds that rate when TRACK is entered, and the
tracking set's PLL then slips cycles while it removes it. The FLL is
two-quadrant, because the four-quadrant discriminator reads every
navigation bit edge as a half-cycle step and kicks the frequency by about
13 Hz at 10 Hz of FLL bandwidth. The DLL bandwidths of the 1 ms sets were
raised from 2 Hz and 1 Hz, at which a handover code error of 0.5 chip takes
over a second to decay. The 20 ms sets keep their first design (a
third-order PLL and a second-order FLL) and are not measured by the
performance runs.

The sets are listed below, each gain as gain and shift.

===============  ==============  ==============  ==============  ==============
field            pull-in 1 ms    track 1 ms      pull-in 20 ms   track 20 ms
===============  ==============  ==============  ==============  ==============
PLL Bn           18 Hz, 2nd      15 Hz, 3rd      8 Hz, 3rd       5 Hz, 3rd
FLL Bn           10 Hz, 1st      off             4 Hz, 2nd       off
DLL Bn           5 Hz            2 Hz            1 Hz            0.5 Hz
K1, S1           50405, 2        48165, 2        51376, 3        64220, 4
K2, S2           38741, 7        54029, 9        38420, 6        60032, 8
K3, S3           0, 0            60105, 15       56988, 9        55653, 11
F1, SF1          41984, 2        0, 0            44804, 4        0, 0
F2, SF2          0, 0            0, 0            38262, 7        0, 0
D1, SD1          56005, 4        33603, 4        44804, 6        33603, 6
D2, SD2          47828, 11       45915, 13       38262, 11       57394, 13
SPACING          16              8               16              8
FLL_2Q           1               0               1               0
LOCK_SHIFT       3               3               2               2
COS_THR          154             154             154             154
LOCK_N           20              50              5               10
LOST_N           100             200             10              20
PWR_THR          11              11              625             625
===============  ==============  ==============  ==============  ==============

8 Budgets
=========

The correlator cycles of one block at the nominal rate are estimated
below. Slots run one after the other, because a slot's state is held in
one set of registers, so the slot change includes the write-back of the
previous slot and the reads of the next. A block with a TIC also holds
the snapshot reads and writes of the state RAM, which the estimate leaves
out. The LOAD register gives the measured worst case.

==================================================  ==========
item                                                cycles
==================================================  ==========
48 slots of 128 word cycles                         6,144
buffer writes taking the RAM port                   128
epoch cycles run twice, one per channel at most     48
slot change, write-back and reads, 28 per slot      1,344
total, against 8,192                                7,664
==================================================  ==========

9 Unit interfaces
=================

9.1 Handshakes
--------------

The units are connected as in ga_trk.v, and every output of a unit carries
the unit's prefix. The handshakes between them are listed below.

==================  ===========================================================
interface           rule
==================  ===========================================================
block handover      buf_blk_valid is a one-cycle pulse with buf_blk_half and
                    buf_blk_start. It is only made while corr_busy is low.
                    corr_busy rises on the next cycle and falls once the
                    block's last queue entry has been taken.
block read          corr_rd_req and corr_rd_addr in cycle t. buf_rd_gnt in
                    the same cycle says whether the read was made, and a
                    granted read returns buf_rd_data in cycle t + 1.
                    buf_rd_gnt depends only on flops of ga_trk_buf.
control read        corr_ctl_req and corr_ctl_addr in cycle t. loop_ctl_gnt
                    in the same cycle says whether the read was made, and a
                    granted read returns loop_ctl_rdata in cycle t + 1.
queue               corr_q_valid with its fields, held until loop_q_ready,
                    an overrun (buf_ovr) or a bank clear, which withdraw
                    it. An entry moves in a cycle with both high. loop_q_ready
                    does not depend on corr_q_valid. The loop engine reads
                    the fields of the offered entry until it takes it.
command             regs_cmd_valid with its fields, held until a cycle with
                    loop_cmd_ready high, in which the command is taken. The
                    loop engine checks a command when it starts it. A
                    refused command, and one that only changes the channel
                    status, is taken at once. A START, STOP or CONFIG that
                    writes control rows is taken in the cycle of its last
                    row write, and the loop engine reads its fields until
                    then.
command error       loop_err_valid is a one-cycle pulse with loop_err_code
                    and loop_err_chan.
coefficients        regs_cf_req with regs_cf_we, regs_cf_addr (set in bits
                    4:3, word in bits 2:0) and regs_cf_wdata in cycle t,
                    held until a cycle with loop_cf_gnt high, in which the
                    access is made. A granted read returns loop_cf_rdata in
                    cycle t + 1. A read is granted in any cycle in which
                    the loop engine does not use the loop state RAM. A
                    write is granted only while the loop engine is between
                    two entries or commands, so an update or command never
                    sees two values of one word. No request is granted
                    while the coefficient rows are cleared after reset. A
                    request is granted within 200 cycles.
channel status      regs_st_chan selects a channel, and loop_st_data returns
                    its status word (CHAN_STATUS bits 8:0) in the same cycle.
loop output         loop_out_valid with its fields, held until
                    regs_out_ready. A report has its 64 bits in
                    loop_out_data, a measurement row has its channel, row
                    and data, and a set-complete marker has no payload.
overrun             buf_ovr is a one-cycle pulse. buf_halted stays high until
                    regs_enable falls.
bank clear          regs_enable low holds ga_trk_buf, ga_trk_corr and
                    ga_trk_loop in their cleared state (interface datasheet,
                    5.6) and resets the dither LFSR.
TIC                 regs_tic_arm is a one-cycle pulse with regs_tic.
                    regs_tic_period is a level.
load                loop_busy is high from the start of an INT's processing
                    to its control row write, and LOAD.UPDATE counts its
                    longest run. LOAD.BLOCK counts the longest run of
                    corr_busy.
==================  ===========================================================

9.2 Parameters
--------------

ga_trk and its units take CHANNELS (48) and BLOCK_WORDS (128) as
parameters, and ga_trk_regs takes FIFO_DEPTH (64, a power of two), so
that formal proofs can run at reduced sizes. The register
map and the RAM layouts keep their full-size addresses at every size.
