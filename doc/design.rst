.. ============================================================================
.. design.rst : number formats, algorithms and unit interfaces
.. ============================================================================

=================================
Geirrod-ACQ design specification
=================================

1 Signal chain
==============

Geirrod-ACQ captures up to 8 ms of baseband at 2.048 Msps and searches it
for one C/A code per job. Each (Doppler bin, millisecond) cell is one
forward 2,048-point transform of the wiped-off millisecond, a point-wise
multiply by the conjugate code spectrum, and one inverse transform whose
magnitudes are accumulated per bin. The search follows the parallel
code-phase identity of *FPGA Prototyping of GPS L1 Signal Acquisition Using
HDL Coder* (section on parallel code phase search): circular correlation is
the inverse transform of the data spectrum times the conjugate code
spectrum.

Every rule below is followed exactly by the bit-exact mode of the reference
model. Arithmetic shifts of signed values are written ``>>`` and round
toward minus infinity. ``rnd(x, s)`` is ``x / 2^s`` rounded to the nearest
integer with ties to even, that is
``(x + 2^(s-1) - 1 + ((x >> s) & 1)) >> s`` for ``s > 0``, and ``x`` for
``s = 0``. Ties to even are used because a rule that rounds every tie up
adds the same bias in every pass, and the bias collects at output point 0. ``bits(m)`` is the number of bits needed for the
unsigned value ``m`` (``bits(0) = 0``, ``bits(8191) = 13``).

2 Front end
===========

2.1 Port samples
----------------

A port sample has two bits per component, ``fe_i[1]`` and ``fe_q[1]`` the
sign and ``fe_i[0]`` and ``fe_q[0]`` the magnitude. Its value is
``(sign ? -1 : +1) * (mag ? 3 : 1)``.

2.2 Mixer
---------

The IF oscillator is a 32-bit phase accumulator. Its step is
``FE_IF + FE_OFFSET`` modulo 2^32. The front end registers are latched
with the first accepted sample of a capture. Sample ``k`` of a capture (``k = 0`` for the first accepted
sample) uses phase ``phi_k = k * step mod 2^32`` and table index
``t = phi_k[31:28]``. The mixer tables hold the values below.

=====  ==========================================================
table  entries for t = 0 .. 15
=====  ==========================================================
MC     7 6 5 3 0 -3 -5 -6 -7 -6 -5 -3 0 3 5 6
MS     0 3 5 6 7 6 5 3 0 -3 -5 -6 -7 -6 -5 -3
=====  ==========================================================

They are ``round(7 cos(2 pi t / 16))`` and ``round(7 sin(2 pi t / 16))``.
The mixed sample is ``mi = I*MC + Q*MS`` and ``mq = Q*MC - I*MS``, so a
signal at ``+f_IF`` is moved to zero frequency.

2.3 Decimation and requantization
---------------------------------

The decimation NCO is a 32-bit accumulator that starts at zero with the
capture and adds ``FE_DEC`` on every accepted sample. Two 11-bit signed
sums start at zero. On each accepted sample the mixed values are added to
the sums. When the NCO addition carries out of bit 31, the sums including
that sample are requantized into one captured sample and cleared. The
reset value of ``FE_DEC`` gives windows of 7 or 8 port samples and a mean
output rate of 2.048 Msps at 16.368 Msps input. Steps that give windows
longer than 24 samples are outside the specification, because the sums
could then overflow.

A sum ``x`` is requantized to a sign bit ``x < 0`` and a magnitude bit
``|x| >= FE_QUANT``. The reset threshold of 37 is about one standard
deviation of a window sum for a noise-dominated input quantized at its own
standard deviation.

2.4 Captured sample format
--------------------------

A captured sample is a 4-bit nibble ``{i_sign, i_mag, q_sign, q_mag}``,
bit 3 first, with the value rule of 2.1. Captured sample ``s`` (``s = 0`` is
the first output of the capture) is held in capture word ``s >> 2`` at bits
``4*(s mod 4) + 3`` down to ``4*(s mod 4)``. Sample ``n`` of millisecond
``m`` is captured sample ``2048*m + n``.

2.5 Time tag
------------

The time tag of a capture is ``fe_count`` on the cycle of the first accepted
port sample of the capture, that is the sample with ``k = 0``. A captured
sample is the sum over its window, so a code epoch at port sample ``e``
appears near code phase ``(e - tag) * 2.048 / 16.368 - 0.5``.

3 Replay and wipe-off
=====================

A cell of carrier word ``f`` replays millisecond ``m``. Sample ``n`` uses
carrier phase ``theta_n = n * f mod 2^32`` (the carrier NCO restarts at zero
on every replayed millisecond) and table index ``u = theta_n[31:22]``. The
wipe-off tables are ``WC[u] = round(2047 cos(2 pi u / 1024))`` and
``WS[u] = round(2047 sin(2 pi u / 1024))``, rounded half away from zero.
The replayed point is

``x_n = (I*WC + Q*WS) + j (Q*WC - I*WS)``

whose components stay within +/-8685. Bin ``k`` of a job with bin count
``B`` and centre ``c`` uses ``f = c + (k - floor(B/2)) * 2^20 mod 2^32``.
The step 2^20 is 500 Hz at 2.048 Msps.

4 Transform
===========

4.1 Points, words and banks
---------------------------

A point holds a 16-bit signed real part and a 16-bit signed imaginary part.
Word ``j`` (0 to 1023) holds points ``2j`` (bits 31:0) and ``2j+1``
(bits 63:32), each as ``{im[15:0], re[15:0]}``. Word ``j`` is stored in bank
``parity(j)`` (the XOR of its ten bits) at row ``j[9:1]``.

4.2 Twiddles
------------

``TR[k] = round(16384 cos(2 pi k / 2048))`` and
``TI[k] = round(16384 sin(2 pi k / 2048))`` for ``k = 0 .. 1023``, rounded
half away from zero. A forward stage multiplies by ``TR - j TI`` and an
inverse stage by ``TR + j TI``. The complex product of ``d`` and ``w`` is

``re = rnd(d.re*w.re - d.im*w.im, 14)``, ``im = rnd(d.re*w.im + d.im*w.re, 14)``

taken on the exact integer sums.

4.3 Stages
----------

Forward stage ``s`` (1 to 11) is decimation in frequency with span
``h = 2^(11-s)``. For each ``x`` with bit ``11-s`` clear it takes ``a`` at
``x`` and ``b`` at ``x+h``, writes ``a + b`` to ``x`` and ``(a - b) * W`` to
``x+h`` with twiddle index ``k = (x mod h) * 2^(s-1)``. After stage 11,
position ``p`` holds spectrum bin ``bitrev11(p)``.

Inverse stage ``s`` (1 to 11) is decimation in time with span
``h = 2^(s-1)``. For each ``x`` with bit ``s-1`` clear it forms
``t = b * conj(W)`` with ``k = (x mod h) * 2^(11-s)``, and writes ``a + t``
to ``x`` and ``a - t`` to ``x+h``. With bit-reversed input the output is in
natural order and is the unscaled inverse transform.

Twiddle index 0 is the exact value 16384, so a multiply by it returns its
input unchanged and the span-1 stages need no multiplier.

4.4 Block floating point
------------------------

Each pass shifts every input component by ``rnd(v, sh)`` before any other
arithmetic. ``sh`` is chosen at the start of the pass from ``M``, the
largest ``|component|`` written by the previous pass (``|-32768| = 32768``),
by the rules below.

================  =======================================  =============
pass              rule for ``sh``                          growth bound
================  =======================================  =============
P0, code load     0                                        x2.83
plain stage, P20  ``min(2, max(0, bits(M) - 13))``         x2.83
P10               ``min(3, max(0, bits(M) - 12))``         x8
code stage 11     ``min(6, max(0, bits(M) - 10))``         x2, clipped
================  =======================================  =============

A plain stage takes inputs of at most 8192 to outputs of at most 23173, so
no plain pass can overflow. P10 takes inputs of at most 4096, forms two
sums of at most 8192, two code products of at most 16378 and two sums of
at most 32756. Replayed points of at most 8685 leave P0 below 24576.

The exponent of a correlation program is
``E_m = E_c + sh(P0) + ... + sh(P20)``, with ``E_c`` the code exponent of
section 5. It fits 7 bits (at most 67).

4.5 Correlation program
-----------------------

A correlation program is the sequence of passes below.

=======  ================================================================
pass     work
=======  ================================================================
P0       forward stage 1 on replayed points, no bank reads
P1-P9    forward stages 2 to 10
P10      forward stage 11, spectral multiply, inverse stage 1
P11-P19  inverse stages 2 to 10
P20      inverse stage 11, outputs streamed, no bank writes
=======  ================================================================

P10 works on word ``j``, whose points ``2j`` and ``2j+1`` form one butterfly
of span 1. It forms ``u = a + b`` and ``v = a - b`` from the shifted inputs,
then ``U = rnd(u * C[2j], 11)`` and ``V = rnd(v * C[2j+1], 11)`` as plain
complex products (no conjugation at this step), and writes ``U + V`` to
``2j`` and ``U - V`` to ``2j+1``. ``C[p]`` is the stored conjugate code
spectrum at position ``p``.

P20 outputs points ``x`` and ``x + 1024`` of the inverse transform for
``x = 0 .. 1023``. Natural index ``n`` of the output is the correlation at
code phase ``n``.

4.6 Error bound
---------------

A forward transform followed by an inverse transform, with every stored
code spectrum point equal to ``(2047, 0)``, returns
``y_n = x_n * 2048 * 2047/2048 * 2^-E`` up to rounding, where ``E`` is the
sum of the pass shifts P0 to P20. Scaled back, every component satisfies
``|y_n * 2^E / 2047 - x_n| <= 2 + M_in / 128`` where ``M_in`` is the largest
input component. The 22 rounded passes keep about 13 bits of each pass's
full scale, and the bound leaves a margin of 1.6 over the worst case of the
bit-exact model on random, corner, tone and impulse inputs. The FFT
testbench checks this bound on random and extreme inputs.

5 Code spectrum
===============

5.1 Gold code
-------------

G1 and G2 are ten-stage registers with stages numbered 1 to 10. At chip 0,
G1 holds all ones and G2 stage ``i`` holds bit ``i-1`` of ``G2_INIT``. The
chip is ``G1[10] xor G2[10]``. Each step shifts stage ``i-1`` into stage
``i`` and feeds stage 1 with ``G1[3] xor G1[10]`` and
``G2[2] xor G2[3] xor G2[6] xor G2[8] xor G2[9] xor G2[10]``. A PRN with
G2 delay ``d`` is obtained by clocking G2 from all ones ``1023 - d`` times
and loading the result. The delays and the first ten chips are those of
*IS-GPS-200*, table 3-Ia (PRN 1 uses delay 5 and starts with octal 1440).

5.2 Code samples
----------------

Sample ``n`` (0 to 2047) of the code is chip ``floor(n * 1023 / 2048)``. The
code NCO is an 11-bit accumulator that adds 1023 per sample, and the chip
advances on each carry. Chip bit 0 gives the value +8191 and bit 1 gives
-8191, with zero imaginary part.

5.3 Code program
----------------

The load pass writes the 2,048 code samples in natural order (``M = 8191``
for the next pass). Forward stages 1 to 10 follow as plain passes. Forward
stage 11 uses the code stage 11 rule of 4.4, clips each component of
``a + b`` and ``a - b`` to [-2047, 2047] and stores the conjugate. Position
``p`` of the stored spectrum is therefore ``conj(Code[bitrev11(p)])`` to
12 bits. ``E_c`` is the sum of the shifts of the code passes.

The code RAM row ``j`` holds position ``2j`` in bits 23:0 and ``2j+1`` in
bits 47:24, each as ``{im[11:0], re[11:0]}``.

6 Magnitude and accumulation
============================

6.1 Magnitude
-------------

For an output point ``z``, with ``hi = max(|z.re|, |z.im|)`` and
``lo = min(|z.re|, |z.im|)``,

``mag = (30*hi + 15*lo) >> 6``

which is alpha-max-plus-beta-min with alpha = 15/16 and beta = 15/32,
halved. It is at most 23040 and fits 15 bits.

6.2 Accumulation
----------------

The accumulator holds 2,048 words of 18 bits for the bin in progress and
one exponent ``E_acc``. Row ``r`` holds words ``4r`` to ``4r+3``, word
``4r+i`` at bits ``18i+17`` down to ``18i``. On the first millisecond of a
bin each word is written with ``mag`` and ``E_acc = E_m``. On a later
millisecond, with ``E = max(E_acc, E_m)``, each word becomes
``(old >> (E - E_acc)) + (mag >> (E - E_m))`` and ``E_acc = E``. A shift of
18 or more gives zero. Eight values of at most 23040 cannot overflow.

7 Peak search and detection
===========================

The scan of a finished bin takes ``peak1``, the largest word, the lowest
index winning a tie, and ``phase1``, its index. It then takes ``peak2``, the
largest word whose circular distance from ``phase1`` is more than 2. Index
0 therefore excludes 2046, 2047, 0, 1 and 2.

The best bin is the one with the largest ``peak1 * 2^E_acc``, compared
exactly. A tie keeps the earlier bin. The result reports the best bin's
index, ``phase1``, ``peak1``, ``peak2`` and ``E_acc``.

A result is a detection when its status is OK, ``peak1`` is not zero and
``16 * peak1 >= THRESH * peak2``, with ``THRESH`` unsigned Q4.4.

8 Cycle schedule
================

The pass controller starts a pass only when the previous pass has written
its last word, so a pass reads complete data and the shift rule sees the
complete maximum. A pass never stalls once started.

=============================  ==========  ==========================
item                           cycles      note
=============================  ==========  ==========================
P0                             1,024       one butterfly per cycle
P1 to P9, P11 to P19           1,024 each  one butterfly per cycle
P10                            2,048       one code product per cycle
P20                            1,024       two outputs per cycle
drains                         at most 16  per pass
=============================  ==========  ==========================

A cell therefore takes about 22,900 cycles. The code program takes about
13,000 cycles once per job.

9 Unit interfaces
=================

The units exchange single-cycle pulses, level parameters and streams
without backpressure. A parameter level must be stable from the start
pulse that uses it until the matching done pulse. Every RAM has a read
latency of one cycle, and every unit registers the RAM output before use,
so a read port of another unit returns data two cycles after the request.

9.1 Sequencer to engine
-----------------------

=====================  ======  ============================================
signal                 width   meaning
=====================  ======  ============================================
seq_fft_start          1       pulse, start a program
seq_fft_code           1       level, 1 for the code program
seq_abort              1       pulse, every unit returns to idle
seq_p20_grant          1       level, P20 may start
fft_done               1       pulse, program complete
fft_busy               1       level
fft_pass_done          1       pulse after the last write of a pass
fft_pass_id            6       pass of ``fft_pass_done`` (P0 = 0, code
                               load = 32, code stage s = 32 + s)
=====================  ======  ============================================

``fft_done`` of a correlation program comes after the last P20 output
beat. ``fft_pass_done`` pulses once for every pass, P20 and code stage 11
included, after its last bank write, output beat or code RAM write.
``fft_busy`` is high from the cycle after ``seq_fft_start`` until
``fft_done``. A pulse of ``seq_abort`` stops every unit within 4 cycles. It
leaves no pulse pending and makes the contents of the FFT banks, the code
RAM and the accumulator undefined.

9.2 Replay stream
-----------------

``fft_rep_start`` (pulse, from ga_fft) starts the replay of millisecond
``seq_cell_ms`` at carrier word ``seq_cell_freq``. ga_capture then returns
1,024 beats on ``cap_rep_valid`` in order ``n = 0 .. 1023``, each beat
carrying ``x_n`` (``cap_rep_a_re``, ``cap_rep_a_im``) and ``x_{n+1024}``
(``cap_rep_b_re``, ``cap_rep_b_im``). Beats may have gaps. ga_fft issues
``fft_rep_start`` only for a millisecond inside the valid capture.

9.3 Code stream, spectrum write and operand read
------------------------------------------------

``fft_code_start`` (pulse) restarts the code generator with
``seq_g2_init``. ga_code returns 1,024 beats on ``code_smp_valid`` in order
``j = 0 .. 1023``. ``code_smp[0]`` is the chip bit of sample ``2j`` and
``code_smp[1]`` that of ``2j+1``. Beats may have gaps.

In the last code pass ga_fft writes the code RAM through
``fft_code_wr_en``, ``fft_code_wr_addr`` and ``fft_code_wr_data`` in the row
format of 5.3, and pulses ``fft_code_exp_valid`` with ``fft_code_exp``
(``E_c``) at the end. ga_code holds ``code_exp`` until the next code
program.

In P10 ga_fft reads row ``fft_code_rd_addr`` with ``fft_code_rd_en`` and
receives ``code_rd_data`` two cycles later. Reads and writes of the code
RAM never fall in one program.

9.4 Output stream
-----------------

``fft_p20_start`` (pulse) precedes the first output beat by at least one
cycle and carries ``fft_cell_exp`` (``E_m``), which is held until the next
pulse. ga_fft then drives ``fft_out_valid`` for exactly 1,024 consecutive
cycles with ``fft_out_idx = x`` in order, ``fft_out_a_*`` the point ``x``
and ``fft_out_b_*`` the point ``x + 1024``.

9.5 Accumulator
---------------

ga_corr_acc samples ``seq_acc_first`` on ``fft_p20_start`` and pulses
``acc_p20_done`` after its last write, about 1,029 cycles after the first
output beat. A P20 accumulation lasts until ``acc_p20_done``, so the next
``fft_p20_start`` and any scan read must wait for it. ``acc_exp`` is
``E_acc`` and takes its new value on ``fft_p20_start``.

ga_peak reads row ``peak_rd_addr`` with ``peak_rd_en`` while
``seq_peak_grant`` is high and receives ``acc_rd_data`` two cycles later.
The sequencer raises ``seq_peak_grant`` only while no P20 runs, holds it
from ``seq_scan_start`` until ``peak_done``, and holds ``seq_p20_grant``
low while the grant is given.

9.6 Peak search
---------------

``seq_scan_start`` (pulse) scans the bin in the accumulator as bin
``seq_scan_bin`` with exponent ``acc_exp``. ``seq_scan_first`` set on the
same pulse discards the best bin held from earlier scans. ``peak_done``
pulses when the best bin registers are updated, about 1,035 cycles after
the start. ``peak_detect`` applies ``seq_thresh`` to the best bin held and
is valid two cycles after ``peak_done``.

9.7 Front end and capture
-------------------------

``seq_cap_start`` (pulse) begins a capture of ``seq_cap_len`` ms.
ga_capture clears ``cap_valid``, raises ``cap_fe_run`` and stores the
captured samples that ga_fe delivers on ``fe_smp_valid``. When
``2048 * seq_cap_len`` samples are stored it lowers ``cap_fe_run``, sets
``cap_valid`` and ``cap_len`` and pulses ``cap_done``. ga_fe restarts its
state and latches ``fe_tag`` on the first accepted port sample after
``cap_fe_run`` rises. A ``seq_abort`` during a capture leaves
``cap_valid`` clear.

Every input of the capture RAM is driven by a flop of ga_capture, so a
word is written one cycle after its last sample arrives and a replay read
reaches the RAM one cycle after its address is formed. The flops are
placed beside the macro in the layout, because the front end sits at the
far side of the block.

9.8 Job queue and results
-------------------------

ga_regs presents the head job on ``job_valid`` and the ``job_*`` fields.
ga_seq removes it with a ``seq_job_pop`` pulse. ga_seq offers a result on
``seq_res_valid`` with the ``seq_res_*`` fields held until
``regs_res_ready`` is high on the same cycle. ``reg_abort`` (pulse) starts
an abort. ga_seq holds ``seq_abort_busy`` until the last ABORTED result is
accepted, then pulses ``seq_abort_done``. ``reg_abort`` follows the CTRL
write by one cycle. A result that ga_seq first offers on that cycle belongs
to a job that was still running at the write, so ``seq_res_valid`` stays
low for the cycle and the result is offered as ABORTED from the next.

The queue depth, the result FIFO depth and the credit are parameters of
ga_regs (``QUEUE_DEPTH``, ``RESULT_DEPTH`` and ``CREDIT``). ga_acq sets them
to the product sizes of ga_defs.vh, and only the formal proof uses smaller
values. The depths must be powers of two from 2, the queue no deeper than
the FIFO and the FIFO at most 16 deep, and the credit above the queue depth
and at most the FIFO depth, or elaboration stops.

10 Acceptance figures
=====================

The double-precision search of the reference model runs the algorithm of
sections 3 to 7 without rounding, truncation, tables or scaling. It keeps
the 2-bit port samples, the 2-bit requantization, the integer NCO phases
and the magnitude formula of 6.1, with exact sine and cosine of the NCO
phase.

Agreement is measured on the captured 2-bit samples of the block itself. A
trial agrees when the code phase is within one sample (circularly) and the
bin equals that of the double-precision search on the same samples. When
the true Doppler lies exactly between two bins, either neighbour is a
correct bin against the signal's truth, and the hardware reports the one
with the larger exponent-aligned first peak.

Loss is measured on identical port samples through both whole chains. In
each capture the true cell is the injected code phase in the bin nearest
the injected Doppler. Its detection statistic is the true cell's value
minus the mean of the bin's values outside the exclusion range, divided by
their standard deviation. The statistic is averaged over the captures of
each chain. The loss is the ratio of the double chain's mean to the
fixed-point chain's, given in dB as 20 log10 of that ratio and reported
with its standard error.
