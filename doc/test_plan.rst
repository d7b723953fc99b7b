.. ============================================================================
.. test_plan.rst : tests, cover points and coverage of ga_acq
.. ============================================================================

=======================
Geirrod-ACQ test plan
=======================

1 Verification environment
==========================

1.1 Top-level testbench
-----------------------

ga_acq is verified in simulation with Verilator 5.052. The top-level
testbench (``dv/tb/tb_ga_acq.sv``, with the four-instance top
``dv/tb/tb_ga_acq4.sv`` and their shared ``dv/tb/tb_top_common.svh``)
drives the sample port from the signal
generator of the C reference model (``dv/model``) and the APB3 port from a
requester of its own. Every result read from the block is compared with
the model's result for the same job and the same captured samples, which
the model takes over DPI. Tests are class methods in ``tb_tests.svh``,
``tb_tests_search.svh``, ``tb_tests_control.svh``, ``tb_tests_agree.svh``
and ``tb_tests_loss.svh``.

The checkers below run in every top-level test.

======================  ====================================================
checker                 contents
======================  ====================================================
``tb_port_sva.sv``      APB3 requester and completer rules of
                        ``tb_apb_sva.sv`` (shared with the tracking bank),
                        wait-state bound of ``RES_*`` reads, port state in
                        reset, sample counter steps
``dv/sva/*_sva.sv``     interface and internal rules of each unit, bound
                        into the unit, and the job order, count and abort
                        properties of the formal proof, bound into ga_acq
scoreboard              every result field against the model and the job,
                        result order, STATUS and IRQ_STATUS where a test
                        reads them
watchdog                a cycle limit per test, which fails a hung test
======================  ====================================================

A test passes when its binary exits cleanly, prints its ``TB PASS`` line
and has made at least one check. ``tb_ga_acq4.sv`` places four instances
of ga_acq on one sample bus and shares the tests of
``tb_tests_search.svh``.

1.2 Transform testbench
-----------------------

``dv/fft/tb_ga_fft.sv`` drives ga_fft alone. It supplies the replay and code
streams, models the code RAM, and compares the banks and the output stream
with the model after every program, together with the pass order, the
handshakes and the cycle budgets.

1.3 Reference model
-------------------

The model is checked on its own by a C self-test and by a NumPy
cross-check of its transform, correlation, front end and job results.

2 Running the tests
===================

Each test is registered in ``TESTS`` by a fragment ``dv/*/*.mk`` and has a
target ``test-<name>`` with a fixed test seed and simulator seed, set in
that fragment. The make targets are listed below.

=====================  =====================================================
target                 action
=====================  =====================================================
``make test``          every test in ``TESTS`` through ``dv/run_tests``,
                       tests in ``TESTS_XFAIL`` reported as XFAIL or XPASS
``make test-<name>``   one test
``make test-long``     the tests in ``TESTS_LONG``, outside the per-landing
                       checks
``make coverage``      the top-level tests on a coverage build, and the
                       engine cover points of fft_p10_shift and
                       fft_code_clip, section 5
``make formal``        SymbiYosys proofs of FFT bank exclusivity and of
                       job order and the abort bound, section 3.7, not in
                       ``TESTS``
``make mutants``       deliberate test bugs applied to copies of the tree,
                       each run against its tests or proved equivalent,
                       section 6, not in ``TESTS``
``make gl``            gate-level tests of the synthesized netlist, section
                       3.7, not in ``TESTS``
=====================  =====================================================

3 Tests
=======

3.1 Reference model
-------------------

The model tests are listed below.

====================  ========================================================
test                  checks
====================  ========================================================
model_selftest        tables, Gold codes, transform round trip, code
                      program, noiseless correlation, front end,
                      accumulation and the generator end to end
model_fft_bound       transform round trip with the error held to its
                      bound
model_numpy           codes, correlation, front end, transform and whole
                      jobs against NumPy
model_code_clip       code program of all 1,024 G2 states, each without a
                      clip and equal to the code program run on its chip
                      sequence, and the clip of the chip sequences of
                      fft_code_clip
====================  ========================================================

3.2 Transform engine
--------------------

The ga_fft tests are listed below.

====================  ========================================================
test                  checks
====================  ========================================================
fft_corr              correlation programs on random, constant, impulse,
                      alternating, small and replayed inputs, with late and
                      toggling grants
fft_code              code programs of PRN 1, 2, 17, 31 and 32 and
                      correlations against the stored code spectrum
fft_inverse           inverse transform of extreme and random inputs
fft_cycles            cycle budgets of the code and correlation programs
fft_abort             abort at the start, in passes 0, 6, 10, 19 and 20 and
                      while waiting for the grant, each followed by a
                      correct program
fft_p10_shift         period-8 inputs whose stage 9 outputs at points 5 and
                      7 are 16,383, so that P10 shifts by 3, at four
                      offsets and signs against code, random and unit
                      spectra, the model's P10 shift checked to be 3
fft_code_clip         code programs of constant and alternating chip
                      sequences, each clipping one real component at code
                      stage 11 in the model, each followed by a correlation
                      against the clipped spectrum the engine stored
====================  ========================================================

3.3 Registers, queues and interrupts
------------------------------------

These top-level tests are listed below.

====================  ========================================================
test                  checks
====================  ========================================================
top_regs              reset values, read-write masks, unmapped, unaligned and
                      read-only accesses, result reads with an empty FIFO,
                      every refused push, interrupt enables and clears,
                      credit and queue limits, access on the first cycle
                      out of reset, reset during an access
top_regs_header       every constant of ``sw/include/ga_acq_regs.h`` against
                      ``ga_defs.vh`` and the tables of interface.rst, then
                      reset values, the ID fields (block code and version),
                      fields, interrupt causes, STATUS fields and a search
                      decoded through the header
top_queue             eight jobs queued behind a waiting capture, credit
                      refusal with results left unread, back-to-back pushes
                      and pops, result order, head reads while results are
                      written, each RES_INFO read and each pop of an empty
                      FIFO judged against the cycle of the result write, a
                      push swept across the take out of a full queue,
                      RESULT cleared around the result write
top_meetings          result write against RES_INFO reads and against
                      RES_POP, pushes against the engine taking a job,
                      credit of exactly 16
top_apb_random        600,000 cycles of random pushes, pops, reads, writes,
                      clears, unmapped accesses and aborts against a
                      shadow of every register and count
top_apb_random_2      top_apb_random on a second seed
====================  ========================================================

3.4 Abort and reset
-------------------

These top-level tests are listed below.

====================  ========================================================
test                  checks
====================  ========================================================
top_abort             abort when idle, during a capture, in the code
                      program, in a correlation, in a scan and with a result
                      on offer, each with queued jobs, the ABORTED results,
                      the abort bound and a clean job afterwards, the pass
                      of each abort checked from the unit handshakes
top_abort_push        pushes and a second abort during an abort, judged
                      cycle by cycle
top_abort_units       abort in a capture, the code load pass, code stages
                      1, 6 and 11, P0, P1, P5, P9, P10, P11, P15, P19, P20,
                      a peak scan and the second bin, each told from the
                      unit handshakes of section 9 of the design
                      specification, then the abort swept across a result
                      write and across the take of a job, every outcome
                      against the rule of interface.rst section 4.4
top_abort_take        a CTRL abort one cycle before, on and up to seven
                      cycles after the cycle the engine takes a job, found
                      from STATUS.QUEUED: the job ABORTED in the first two
                      cases, and no ABORTED result after a kept one
top_reset             reset at random points inside a cycle, during a
                      capture, a transform, an abort and with queued jobs
                      and irq high, samples on every cycle through a reset
                      and its release, then a restart
top_reset_midjob      reset during a capture and during a search, then jobs
                      that must see no capture and compute from fresh data
top_capture_edges     seq_abort aimed at single cycles: a capture write, the
                      cycle that write reaches the capture RAM, the cycles
                      around the last take (dropped up to it, kept from the
                      cycle after it), the two cycles before the replay,
                      replay cycles 0 to 4, 514 to 517 and 1019 to 1027,
                      and rst_n falling on a write request and on the
                      cycle after it, each followed by a search of the kept
                      or a new capture against the model
====================  ========================================================

3.5 Acquisition
---------------

These top-level tests are listed below. Each compares every result with
the model, and tests with a known satellite also check the bin and code
phase against the truth of the signal.

====================  ========================================================
test                  checks
====================  ========================================================
top_single_bin        one bin, 1 ms, latency, repeated head reads, pop and
                      RESULT clear
top_no_capture        a NO_CAPTURE job, reuse of a capture with 1 to 3 bins,
                      and DETECT on both sides of the threshold boundary
top_two_prn           two satellites, 2 ms and 8 ms captures, each searched
                      for both
top_sample_rates      one sample per cycle, random gaps, FE_OFFSET, front end
                      writes during a capture, longest decimation window,
                      both ends of the requantizer threshold
top_full_grid         41 bins of 8 ms with a satellite, then noise alone
                      with bins wrapping through 2^31
top_bins_1ms          bin counts at both ends of the range, even and odd,
                      at 1 ms
top_bins_8ms          as top_bins_1ms at 8 ms
top_corner_signal     code phase at both ends, navigation bit flip in 8 ms,
                      Doppler between bins, the circular exclusion at the
                      wrap
top_corner_levels     all-zero input, saturated noise and signal, the
                      longest decimation window, a zero code spectrum
top_acc_words         accumulator RAM and exponent against the model after
                      every P20 pass
top_sweep4_ci         eight jobs of 41 bins at 1 ms on one instance, the
                      cycles per cell from a cold start
top_four_same         four instances running the same jobs on one capture,
                      results identical (``tb_ga_acq4``)
top_peak_ties         accumulator contents written through the backdoor
                      before each scan, with exact ties inside rows, across
                      rows, at the exclusion wrap and between bins, against
                      the peak rules computed in the test
top_thresh_edge       accumulator contents written through the backdoor as
                      in top_peak_ties, with PEAK1 on, one above and one
                      below the boundary 16 PEAK1 = 255 PEAK2 at THRESH 255,
                      at both ends of the word range and over 1 to 3 bins,
                      PEAK2 zero, all words zero, and three cases at
                      THRESH 0, against the model's peak search on the same
                      words and exponents
top_noiseless         the noiseless correlation peak against the direct
                      time-domain sum, exactly in the model and within a
                      derived bound in the block
top_codes             the code stream of all 32 PRNs taken from the block,
                      balance and cross-correlations of -1, -65 and 63 only
top_agree_ci          eight trials of the agreement run, bit-exact against
                      the model, agreement reported
top_loss_ci           two captures of the loss run, the true bin's
                      accumulator against the model word by word
====================  ========================================================

``top_sweep4`` runs the sweep on four instances and is kept in
``TESTS_LONG``, which ``make test-long`` runs.

3.6 Acceptance runs
-------------------

The acceptance runs below measure the requirements' figures outside the
per-landing checks, in eight parallel processes of the top-level testbench.

====================  ========================================================
target                measures
====================  ========================================================
accept-agree          200 trials at 45 dB-Hz, 41 bins at 1 ms, the block
                      against the double-precision search on its own capture
accept-loss           2,560 captures at 30 dB-Hz, 8 ms and three bins, the
                      loss of the true cell's statistic and its standard error
accept-sweep          1,000 model trials per setting of the replay table and
                      the code spectrum width
====================  ========================================================

3.7 Gate-level tests
--------------------

The netlist of ``make synth`` is simulated in Icarus Verilog 13 with the
standard-cell and SRAM macro models of the PDK, read without their specify
blocks. The testbench ``dv/gl/tb_gl.sv`` drives the ports itself. Every flop
and RAM word starts at X and no value is forced. ``make gl`` synthesizes
the netlist when it is missing or older than the RTL, then runs the tests
below. A test fails on a mismatch, an unknown output, a missing input file
or its cycle watchdog, and passes when it prints its ``GL PASS`` line.

====================  ========================================================
test                  contents
====================  ========================================================
gl_reset_x            power-on reset from X with an access phase held through
                      it, pready and irq low in reset, pready, pslverr and
                      irq known in every cycle after the release, a read of
                      ID and after a second reset a write of IRQ_ENABLE in
                      the first cycle out of reset, and the reset value of
                      every readable register with the result RAM still X
gl_single_bin         the job of top_single_bin at seed 101 with the same
                      satellite, port samples and sample counter, the time
                      tag against the push, every result register against
                      the model, STATUS and IRQ_STATUS before and after the
                      pop
====================  ========================================================

The expected results are written by ``dv/gl/gl_expect.c``, which is built
on the reference model. It writes the port samples and the model's result
for each of the first 256 samples as the capture start, and the test takes
the entry of the time tag that the block reports.

3.8 Formal proofs
-----------------

The proofs run by ``make formal`` are listed below. Their models,
assumptions and results are given in ``dv/formal/README.rst``.

====================  ========================================================
proof                 checks
====================  ========================================================
fft_bank              no read and write of one FFT bank in a cycle, by
                      k-induction at 8, 16, 32 and 2,048 points, with covers
                      of every pass
job_order             ga_regs and ga_seq with free APB and units: every
                      accepted job taken, finished and read once and in
                      order, exact counts and credit, pushes refused and the
                      queue flushed during an abort, ABORTED status, units
                      idle and the abort ended within 256 cycles, by
                      k-induction with queue and FIFO depths of 2 and 4, 4
                      and 8, and 8 and 16, with covers of full queue, full
                      FIFO and aborts with jobs queued at depths 2 and 4
====================  ========================================================

4 Cover points
==============

The cover points are ``cover property`` statements of one boolean
expression each in ``dv/coverage/cover_points.sv``, bound into ga_acq.
They use the top-level ports and the unit ports of ga_acq only. The staged
BINS and LEN, the queued job count, the running job, its THRESH and the
result count are rebuilt inside the checker from APB accesses and unit
handshakes, and an assertion holds the counts against every STATUS read.
A point counts once per cycle its expression is true.

Two points are bound into ga_fft_dp and use its ports, because the
corners they record reach no port of ga_acq. c_p10_shift_3 is the P10
mode with a pass shift of 3. For c_code_clip the checker takes every bank
word read in code stage 11, which holds one stage 11 butterfly, forms the
shifted sums and differences of its two points and records a component
beyond 2047.

The cover points and the tests that hit them are listed below, as
measured by ``make coverage``.

==========================  =============================  =====================
cover point                 condition                      tests
==========================  =============================  =====================
c_abort_capture             abort during a capture         top_abort,
                                                           top_abort_units,
                                                           top_regs_header
c_abort_code                abort during the code program  6 tests
c_abort_corr                abort during a correlation     top_abort,
                                                           top_abort_units,
                                                           top_apb_random,
                                                           top_apb_random_2
c_abort_scan                abort during a scan            top_abort,
                                                           top_abort_units
c_abort_idle                abort with no job and an       7 tests
                            empty queue
c_abort_flush               queued job taken as ABORTED    8 tests
c_abort_meets_take          CTRL abort write on the cycle  top_abort,
                            a job is taken                 top_abort_units,
                                                           top_abort_take,
                                                           top_apb_random
c_abort_blocks_take         abort on a cycle a job would   top_abort,
                            be taken                       top_abort_units,
                                                           top_abort_take
c_abort_meets_result        abort with an OK result on     top_abort,
                            offer                          top_abort_units
c_abort_in_abort            CTRL abort write during an     top_abort_push
                            abort
c_refuse_bins               push refused, BINS 0 or above  top_apb_random,
                            41                             top_apb_random_2,
                                                           top_regs,
                                                           top_regs_header
c_refuse_len                push refused, LEN 0 or above   top_apb_random,
                            8                              top_apb_random_2,
                                                           top_regs,
                                                           top_regs_header
c_refuse_queue              push refused, queue full       top_apb_random,
                                                           top_apb_random_2,
                                                           top_queue, top_regs
c_refuse_credit             push refused, credit used up   5 tests
c_refuse_abort              push refused during an abort   top_abort_push,
                                                           top_apb_random,
                                                           top_apb_random_2
c_queue_full                8 jobs queued                  5 tests
c_credit_full               16 credits in use              5 tests
c_res_read_meets_write      RES_* read in its access       11 tests
                            phase during a result write
c_pop_meets_write           accepted RES_POP on the cycle  top_meetings,
                            a result is written            top_queue
c_push_meets_take           accepted push on the cycle a   top_meetings,
                            job is taken                   top_queue
c_irq_clear_meets_result    RESULT clear on the cycle a    top_apb_random,
                            result is written              top_apb_random_2,
                                                           top_no_capture,
                                                           top_queue
c_fe_write_in_capture       front end register write       top_sample_rates
                            during a capture
c_reuse_capture             job taken that reuses a valid  19 tests
                            capture
c_no_capture                NO_CAPTURE result written      13 tests
c_aborted                   ABORTED result written         8 tests
c_detect                    OK result with DETECT          19 tests
c_no_detect                 OK result without DETECT       13 tests
c_bins_1                    searched job with BINS 1       18 tests
c_bins_41                   searched job with BINS 41      6 tests
c_len_1                     searched job with LEN 1        20 tests
c_len_8                     searched job with LEN 8        top_two_prn,
                                                           top_full_grid,
                                                           top_bins_8ms,
                                                           top_corner_signal,
                                                           top_corner_levels
c_thresh_max_detect         OK result with DETECT at       top_thresh_edge
                            THRESH 255
c_thresh_max_no_detect      OK result without DETECT at    top_corner_levels,
                            THRESH 255                     top_thresh_edge
c_thresh_max_equal          OK result at THRESH 255 with   top_thresh_edge
                            16 PEAK1 = 255 PEAK2, PEAK1
                            not zero
c_thresh_max_one_above      as c_thresh_max_equal with     top_thresh_edge
                            PEAK1 one higher
c_thresh_max_one_below      as c_thresh_max_equal with     top_thresh_edge
                            PEAK1 one lower
c_thresh_zero_detect        OK result with DETECT at       top_corner_levels,
                            THRESH 0                       top_thresh_edge
c_thresh_zero_no_detect     OK result without DETECT at    top_corner_levels,
                            THRESH 0                       top_peak_ties,
                                                           top_thresh_edge
c_p10_shift_3               P10 running with a pass shift  fft_p10_shift
                            of 3
c_code_clip                 code stage 11 butterfly with   fft_code_clip
                            a component beyond 2047
==========================  =============================  =====================

A searched job is one taken outside an abort with CAPTURE set or with a
valid capture of at least LEN ms. ``make coverage`` prints the hit count of
every point and the tests behind it.

5 Code coverage
===============

5.1 Measurement
---------------

``make coverage`` builds the top-level testbench a second time into
``build/coverage/`` with the same sources and flags as ``dv/tb/tb.mk``, with
``cover_points.sv`` added and ``--coverage-line --coverage-user``. It then
runs every registered test whose target depends on the testbench binary.
Each test runs through its own make target, with its seeds and pass check,
and ``dv/coverage/cov_launch`` stands in for the binary to give each test
its own data file. The data files are merged with ``verilator_coverage``
and totalled by ``dv/coverage/cov_report``. Only files under ``rtl/`` are
counted. fft_p10_shift and fft_code_clip then run on a build of the
transform testbench with ``cover_points.sv`` and ``--coverage-user`` alone,
so their data adds to the cover points and not to the line and branch
figures. The report is written to ``build/coverage/report.txt``, the
uncovered points to ``build/coverage/uncovered.txt`` and the annotated
sources to ``build/coverage/annotate/``. The target takes about 3 minutes
on 8 cores from a clean tree, most of it in top_full_grid.

Verilator places two kinds of points, which are reported as line and branch
figures.

==========  ================================================================
kind        points
==========  ================================================================
line        the entry of each always or initial block, each case item
            including default, and each arm of an if-else-if chain
branch      taken and not taken of each if statement outside an
            if-else-if chain, the not-taken side counting also with no
            else, and both outcomes of each ``?:`` operator, procedural or
            continuous
==========  ================================================================

Continuous assignments without ``?:`` and wires carry no point, so
``ga_acq.v`` has none. Points of every instance of a module are merged by
source position, and a point is hit when any instance hits it. Toggle,
expression and FSM coverage are not measured. The generated twiddle and
wipe-off tables hold 389 of the 624 counted line points, nearly one per
table entry.

The target fails when the line or the branch total is below 90 %, when a
cover point has no hit, when a test fails on the coverage build, or when
any input is missing or cannot be parsed. A test in ``TESTS_XFAIL`` that
fails is reported and its data is left out.

5.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt`` by file and line, or
by file, line and column for one point, each with its reason. They are
points that cannot be reached by design. An entry that matches no point
fails the target, and the report prints the source line of each entry, so
an entry left behind by an RTL change is seen. The exclusions are listed
below.

=================================  ==========================================
point                              reason
=================================  ==========================================
``ga_acq.v``                       instances and wires only, no point
``ga_fft.v`` default arm           ``ctl_state`` is only loaded with its five
                                   ST_* codes
``ga_fft_twiddle.v`` default arm   the octant fold of ga_fft_tw limits
                                   ``tw_idx`` to 0 to 256
``ga_peak.v`` default arm          ``peak_state`` is only loaded with its six
                                   ST_* codes
``ga_seq.v`` default arm           ``seq_state`` is only loaded with its
                                   seven ST_* codes
``ga_seq.v`` implicit else         abort arm for ST_FLUSH, which is held
                                   only with ``seq_aborting_q`` set, and
                                   that blocks ``seq_abort_new``
``ga_seq.v`` implicit else         late-result arm: a result already on
                                   offer when the abort arrives is accepted
                                   on that cycle (kept_accepted of the job
                                   order proof)
=================================  ==========================================

5.3 Figures
-----------

The figures per unit are given below, as measured by ``make coverage``
on the top-level tests of section 3 that run on ``tb_ga_acq``.

============  ====================  ====================
unit          line                  branch
============  ====================  ====================
capture       100.0 % (157/157)     100.0 % (36/36)
code          100.0 % (9/9)         100.0 % (14/14)
corr_acc      100.0 % (20/20)       100.0 % (38/38)
fe            100.0 % (24/24)       100.0 % (38/38)
fft           100.0 % (336/336)     100.0 % (118/118)
lib           100.0 % (2/2)         100.0 % (6/6)
peak          100.0 % (20/20)       100.0 % (48/48)
seq           100.0 % (59/59)       100.0 % (124/124)
total         100.0 % (627/627)     100.0 % (422/422)
============  ====================  ====================

Without the exclusions the totals are 99.4 % (627/631) and 99.5 %
(422/424). Every cover point is hit.

6 Deliberate test bugs
======================

6.1 Runs
--------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs, each a
change to one line of the RTL. ``make mutants`` copies the tree for every
row, plants the change with ``dv/mutants/apply_mutant`` and runs the tests
named in the row. A row is killed when one of them reports a mismatch, an
assertion or the watchdog. A build error or a crash without a verdict is
not a kill. A row whose line no longer matches is reported as GONE and
fails the target.

A row listed in ``dv/mutants/equivalent.txt`` is not run against tests.
``dv/mutants/prove_equiv`` plants it in the same way and proves the
mutated copy equal to the design with the method the row names. A failed,
undecided or timed-out proof is reported as NOPROOF and fails the target.
At most two rows may be waived in ``dv/mutants/waivers.txt``, each with its
reason. The methods are listed below.

======  ===============================================================
method  proof
======  ===============================================================
eqy     eqy of the named module against its mutated copy, partitioned,
        SAT to depth 5
sby     the SymbiYosys miter ``dv/mutants/equiv/<module>_equiv.sby`` of
        the named module against its mutated copy, k-induction
======  ===============================================================

6.2 Transform engine miter
--------------------------

``ga_fft_equiv.sby`` instantiates ga_fft and its mutated copy, renamed
ga_fft_gate, at 2,048 points. Both leave reset in the first cycle, share
every input and start from one state. One assertion compares every output,
the requests to both banks, the operands of the complex multiplier and
every register outside the banks and the multiplier. ga_fft_bank_prop of the bank exclusivity
proof (``dv/formal``) is bound into the product, and its invariants are
proved in the same run. They make the state space inductive and hold the
stage position ``md_pos`` below 10.

The two bank SRAMs and the complex multiplier are left out of the model.
Each copy takes one free read word per bank and one free product, and both
copies take the same ones. This is sound because the modules are the same
in both copies, their outputs are registered, and the assertion holds
their requests and operands equal. The twiddle table is mapped to logic.
The proof runs in smtbmc with bitwuzla to depth 4 and closes at induction
step 2, in 5 s to 6 s of wall time in ``make mutants``. With the
multiplier in the model the induction step did not finish in 3 minutes.

The miter compares ga_fft as a whole, so it serves only rows whose change
is in ``rtl/fft/ga_fft.v``.

6.3 Verdicts
------------

``make mutants`` kills 26 of the 30 rows. The others are listed below with
their verdicts.

====  =============  =====================================================
row   verdict        reason
====  =============  =====================================================
M03   SURVIVED,      The nibble shifted into the replay sample register
      waived         reaches lane 0 only after the last word of a replay,
                     when no beat is valid.
M06   SURVIVED,      The value this swap flag takes on a pipeline clear
      waived         is overwritten from stage 7 before any valid token
                     reaches stage 8, because the clear also empties the
                     tokens.
M13   EQUIV, sby     The bit set in the widened word of ``low_word``
                     survives only at a stage position of 10 or more, and
                     the bank invariants hold ``md_pos`` below 10.
M18   EQUIV, eqy     At exactly the clip value the clipped and the
                     unclipped component are equal.
====  =============  =====================================================

7 Not yet covered
=================

The items below are outside the measurement or thinly covered.

* top_four_same and top_sweep4 run on ``tb_ga_acq4`` and are not part of the
  coverage run. The FFT testbench adds only the cover points of
  fft_p10_shift and fft_code_clip, and the model tests are not part of it.
  ga_fft reaches every reachable point from the top level, so the FFT
  testbench would not raise the line and branch figures.
* The clip of the code spectrum cannot be reached through a job. The input
  of a code program is set by G2_INIT alone, and model_code_clip runs the
  bit-exact code program for all 1,024 values. None clips, and the largest
  stored component is 1,711 against the limit of 2,047. fft_code_clip
  reaches the clip with chip sequences driven on the code stream of
  ga_fft, on real components only. No test clips an imaginary component.
* The P10 shift of 3 is reached only in fft_p10_shift, with crafted replay
  points. Stage 10 only adds, subtracts and turns by a quarter, and after
  the P9 shift no component exceeds 8,192. The shift therefore needs two
  stage 9 outputs of exactly 16,383 in magnitude in one stage 10
  butterfly, with no stage 9 output above 16,383. No top-level test
  produces this, and whether any capture and carrier word can was not
  searched.
* A detection at THRESH 255 is reached only with accumulator words written
  through the backdoor (top_thresh_edge), because no C/A signal of the
  tests gives a first-to-second peak ratio of 15.94.
* c_abort_in_abort is hit on one cycle of top_abort_push and
  c_fe_write_in_capture on two cycles of top_sample_rates. Each rests on
  one test, so a change to that test can lose it.
* No cover point records a reset during a job. top_reset and
  top_reset_midjob apply one, which the tests check but no point counts.
* Line and branch coverage say that code ran, not that its result was
  checked. The result check rests on the scoreboard and the assertions.

8 Tracking bank
===============

8.1 Environment
---------------

ga_trk has its own top-level testbench (``dv/trk/tb/tb_ga_trk.sv``, with
``tb_trk_env.svh``, ``tb_trk_tests.svh``, ``tb_trk_tests_err.svh`` and
``tb_trk_tests_traffic.svh``) and its own transaction-level
reference model (``dv/trk/model``). The testbench drives the sample port
from the model's signal generator at one sample in four cycles and the
APB3 port from a requester with random idle cycles, and it hands every
APB write and every sample to the model over DPI in cycle order. Every
report popped through RPT_LO and RPT_HI, every measurement set read
through the window and SEQ, and every write of control row 0 (the NCO
word pairs, seen by a monitor on the control RAM's write port) is compared
with the model's, and so are CHAN_STATUS and CMD_ERR at checkpoints and
``pslverr`` of every write. Reports dropped by a full FIFO are accounted
against DROP_COUNT. A cycle watchdog ends every test.

The checkers below run in every tracking bank test.

=======================  ======================================================
checker                  contents
=======================  ======================================================
tb_trk_port_sva          APB3 requester and completer rules of
                         ``tb_apb_sva.sv`` (shared with ga_acq), wait-state
                         bounds of report, measurement and COEF accesses,
                         ``pready`` low in reset, ``irq`` known, sample
                         counter steps
ga_trk_buf_sva           packing, handover only while the correlator is idle,
                         overrun instead of a write into the half being read
ga_trk_corr_sva          queue handshake, reads only while busy, one SNAP per
                         channel and block, entry order, accumulator range
ga_trk_loop_sva          no control read of a channel with pending work (the
                         update rule), one writer per RAM port, update and
                         command time bounds, output handshake, live vector
ga_trk_regs_sva          APB and ``pslverr`` rules, FIFO bounds, no report lost
                         except counted drops, SEQ parity, one RAM writer
=======================  ======================================================

8.2 Tests
---------

The tracking bank tests are listed below.

====================  ========================================================
test                  checks
====================  ========================================================
trk_model             model self-checks: Gold codes, CORDIC, divider, NCO
                      stepping, lane positions and epoch count, commands,
                      snapshots, loop arithmetic against a second coding of
                      the formulas, a noiseless run reaching TRACK
trk_numpy             double-precision correlator sums of 13 integrations
                      against NumPy on the same samples
trk_cordic_2lsb       CORDIC angle within 2 LSB of atan2 (expected to fail,
                      known issue)
trk_single            one channel at 45 dB-Hz with handover errors from
                      START through PULL_IN to TRACK with the example sets,
                      periodic TIC, every report, word pair and set
trk_multi             32 signals at 47 to 51 dB-Hz, 48 channels on them (16
                      as second channels with spacings 12 and 4), every
                      channel to TRACK with an eased lock test, then all 48
                      first integrations and a TIC in one block, LOAD.BLOCK
                      and LOAD.UPDATE
trk_edges             epochs in lane 0 and lane 15, START in the first and
                      last lane of a block, TIC on an epoch sample, CONFIG
                      of the length, bit phase and sets, STOP and restart
trk_regs              reset values, random register traffic with read-only,
                      W1C and unmapped addresses, the unmapped words at the
                      edge of every range, COEF and TIC_PERIOD range checks,
                      CMD field checks and refusals, the report FIFO left to
                      fill with drops counted
trk_late              a CONFIG too late for a running channel (LOST, LATE),
                      a STOP of the LOST channel (IDLE at once) and a START
                      too late (back to IDLE, LATE), with CMD_ERR and the
                      state reports
trk_traffic           48 channels running while IF_WORD is moved and moved
                      back, two words of the pull-in set in use (K1 and K2,
                      COS_THR and LOCK_N) are written, RPT_EN
                      is cleared for eight channels and set again 2 ms
                      later, an unused set is rewritten and selected by
                      CONFIG at a sample count, and a TIC is armed over a
                      pending one-shot and a pending periodic TIC
trk_cov_limits        six channels on noise with full loop gains, no gain
                      shifts and LOST_N 0, started with the carrier word
                      next to the top and the bottom of its range and the
                      code word at both ends of its range, so the frequency
                      integrator saturates both ways and the code word is
                      clamped, on 1, 2, 4, 5 and 10 ms integrations with
                      both FLL discriminators, every channel still running
                      at the end
trk_cov_tic           a single TIC in a processed block (no set, SEQ
                      unchanged), a periodic TIC from a processed block
                      stepping until it makes sets, a TIC in lane 0 and one
                      in lane 15 of a word, and one TIC armed again in
                      back-to-back TIC_HI writes over eight block handovers
trk_cov_interlock     channel 0 stopped and started 24 times, each CMD write
                      swept over the cycles around a block handover, where
                      slot 0 reads the control rows, with the state after
                      each command checked
trk_cov_ovr_read      an overrun with 48 channels running while measurement
                      words are read back to back, every EPOCH word read as
                      zero (no TIC was armed) and every channel LOST
                      (OVERRUN) afterwards
====================  ========================================================

Every command of these tests is issued at least 4,096 samples ahead of
its sample count, or at least 4,096 samples too late, so the model and the
bank must agree exactly. Commands in the window where either outcome is
allowed, overrun and reset in mid-traffic are tested in 8.3, and the
performance runs are given in 8.4.

trk_traffic checks each write under test in a window. The model is saved
at a quiet point, the bank's NCO word pairs are collected instead of
compared and no report or set is read until the next quiet point. Every
placement of the write that interface datasheet 3.4 allows is then
replayed from the saved state, and the bank must match one of them in
every word pair, report, CHAN_STATUS, CMD_ERR and measurement set. Writes
of sets that no channel uses are checked as ordinary writes.

8.3 Errors, limits and reset
----------------------------

The tests below cover every row of the error table of the interface
datasheet (section 9), the reset rules of section 2.4 and the findings
DR-T1 to DR-T4 of the plan review (``doc/design_review.rst``, section 2).
Each one compares every report, NCO word pair and measurement set with
the model, as the tests of 8.2 do, and checks its own outcome as listed.
Each runs in ``make test-<name>`` on the seed given and takes between 3 s
and 70 s of wall time.

================  ====  =============================================
The deliberate test bugs of the bank are the rows of
``dv/mutants/mutants_trk.tsv``, run by ``make mutants-trk`` against
trk_edges, trk_late, trk_regs, trk_multi and trk_single in that order,
with their proofs in ``dv/mutants/equivalent.txt``, their waivers in
``dv/mutants/waivers.txt`` and the open rows in ``dv/mutants/open.txt``.

8.4 Performance runs
--------------------

The performance runs measure the tracking figures of the requirements on
the bit-exact model, outside the per-landing checks. The harness
``dv/trk/accept/trk_perf.c`` is linked with the model and its signal
generator and runs every trial on its own bank model with one signal and
one channel, started from handover words that trk_gen_start makes with the
trial's Doppler and code errors. The channel uses 1 ms integrations with
the example sets 0 (pull-in) and 1 (tracking) of the design specification,
section 7, and a TIC every 1 ms. The errors are taken at every TIC from the
snapshot words against the generator's truth at the TIC sample, the
carrier error modulo half a cycle. Each trial has the seed of its run plus
its index, which sets the PRN, the Doppler, the handover errors, the code
and carrier phase at sample 0, the bit offset and the noise. Three
processes share the trials, and a run with a missing trial fails. The runs
are listed below.

=====================  ======  ===========  ===================================
target                 trials  seeds        scenario and figure
=====================  ======  ===========  ===================================
accept-trk-pullin      100     7101-7200    40 dB-Hz, Doppler within 4.5 kHz,
                                            handover errors uniform within
                                            250 Hz and 0.5 chip. Share of
                                            trials in TRACK within 500 ms of
                                            the start with the carrier within
                                            25 Hz of the truth
accept-trk-steady      24      7201-7224    35 dB-Hz, handover errors as
                                            above, every third trial at zero
                                            Doppler. RMS code and carrier
                                            errors over the 2 s after the
                                            first TRACK, over all trials and
                                            over the zero-Doppler trials, and
                                            any LOST while the signal is on
accept-trk-loss        24      7301-7324    the steady-state scenario on the
                                            bit-exact and the double-precision
                                            model fed the same samples. Ratio
                                            of their RMS errors over the 2 s
                                            after both are in TRACK, over the
                                            trials in which both reach TRACK
                                            within 3 s, which must be at least
                                            two thirds of them
accept-trk-dyn         20      7401-7420    40 dB-Hz, a Doppler rate of
                                            +51.53 or -51.53 Hz/s (1 g) from
                                            sample 0, handover errors within
                                            50 Hz and 0.1 chip. TRACK held
                                            for 3 s after the first TRACK
accept-trk-lost        20      7501-7520    35, 40, 45 and 50 dB-Hz in turn,
                                            handover errors within 50 Hz and
                                            0.1 chip, the signal off 300 ms
                                            after the first TRACK. LOST
                                            (WEAK) within the bound of the
                                            interface datasheet, 4.3, and no
                                            LOST before the stop
accept-trk             all     as above     the five runs in turn
=====================  ======  ===========  ===================================

The harness sees a state change at the end of the block in which it was
made, so the loss-of-signal delay is taken to the end of that block and
one block (0.125 ms) is allowed on top of the bound. A trial whose channel
is not in TRACK by 0.5 s (pull-in), 1.5 s (steady state), 1 s (dynamics)
or 3 s (fixed-point loss and loss of signal) after its start has no window.
Such a trial fails the pull-in, steady-state, dynamics and loss-of-signal
figures.

Each run has a short top-level test in ``dv/trk/tb/tb_trk_tests_perf.svh``
that runs its scenario with the bank against the model, every report, NCO
word pair and measurement set compared as in the other tests. The bank
takes one sample per cycle in these tests. The tests decide by the
comparison alone and do not judge the figures. They are listed below.

===================  ==========================================================
test                 scenario
===================  ==========================================================
trk_perf_pullin      40 dB-Hz, handover errors within 250 Hz and 0.5 chip,
                     300 ms
trk_perf_steady      35 dB-Hz at zero Doppler, handover errors as above,
                     300 ms
trk_perf_fxp         35 dB-Hz at a random Doppler, handover errors as above,
                     300 ms
trk_perf_dyn         40 dB-Hz at 1 g, handover errors within 50 Hz and
                     0.1 chip, 300 ms
trk_perf_lost        45 dB-Hz, the signal off 40 ms after the start and the
                     channel LOST (WEAK) from PULL_IN within 200 ms, checked
                     against the model's state
===================  ==========================================================

8.5 Cover points
----------------

The cover points of the bank are ``cover property`` statements of one
boolean expression each in ``dv/coverage/trk_cover_points.sv``. Most of
them use the ports and the unit interconnect of ga_trk and are bound into
it. The running channels are read from the status codes of
ga_trk_loop_status. A condition that reaches no unit port is taken from
the module that forms it, with a checker bound into ga_trk_regs_store
(report FIFO, SEQ and measurement reads), ga_trk_corr_front (epochs and
integration lengths), ga_trk_corr (TIC lanes), ga_trk_corr_tic (TIC
steps), ga_trk_lane_acc (saturation) or ga_trk_loop_path (FLL modes).
A point counts once per cycle its expression is true. c_reset_running
uses a flop without reset that records whether a channel ran in the
cycle before.

The cover points and the tests that hit them are listed below, as
measured by ``make coverage``.

========================  ===============================  ====================
cover point               condition                        tests
========================  ===============================  ====================
c_enter_pull_in           state report of a START that     22 tests
                          acts
c_enter_track             report of a channel entering     9 tests
                          TRACK
c_back_to_pull_in         prompt report of a return from   trk_multi,
                          TRACK to PULL_IN                 trk_perf_dyn
c_lost_weak               report of LOST (WEAK)            trk_err_fifo,
                                                           trk_perf_lost
c_lost_late               report of a running channel      trk_err_window,
                          LOST (LATE)                      trk_late
c_wait_late               report of a WAIT channel back    trk_err_window,
                          to IDLE (LATE)                   trk_late
c_lost_overrun            report of LOST (OVERRUN)         trk_cov_ovr_read,
                                                           trk_err_overrun
c_stop_idle               state report of IDLE with no     7 tests
                          reason
c_stop_acts               STOP_DONE entry taken            6 tests
c_config_acts             integration taken with its       trk_edges,
                          CONFIG flag                      trk_err_cmd,
                                                           trk_traffic
c_cmd_busy                CMD write refused with CMD_BUSY  trk_err_cmd
                          set
c_cmd_disabled            CMD write refused while          trk_err_cmd,
                          disabled or halted               trk_err_overrun,
                                                           trk_regs
c_cmd_outstanding         command refused, OUTSTANDING     trk_err_cmd,
                                                           trk_regs
c_cmd_state               command refused, STATE           trk_err_cmd
c_cmd_late                command judged too late          trk_err_window,
                                                           trk_late
c_len_1ms                 integration of 1 ms ends         22 tests
c_len_2ms                 integration of 2 ms ends         trk_cov_limits,
                                                           trk_err_cmd
c_len_4ms                 integration of 4 ms ends         trk_cov_limits
c_len_5ms                 integration of 5 ms ends         trk_cov_limits,
                                                           trk_edges
c_len_10ms                integration of 10 ms ends        trk_cov_limits
c_len_20ms                integration of 20 ms ends        trk_edges,
                                                           trk_err_sat
c_fll_4q                  FLL term of an update with the   10 tests
                          four-quadrant discriminator
c_fll_2q                  FLL term of an update with the   22 tests
                          two-quadrant discriminator
c_epoch_lane_0            epoch found in lane 0            13 tests
c_epoch_lane_15           epoch found in lane 15 alone     14 tests
c_tic_lane_0              snapshot of a TIC in lane 0      trk_cov_tic,
                                                           trk_edges,
                                                           trk_err_fifo,
                                                           trk_perf_fxp
c_tic_lane_15             snapshot of a TIC in lane 15     trk_cov_tic,
                                                           trk_edges,
                                                           trk_err_reset,
                                                           trk_traffic
c_snap_chip_0             snapshot in chip 0               trk_cov_limits,
                                                           trk_edges,
                                                           trk_traffic
c_tic_skipped             TIC stepped at a block start,    trk_cov_tic
                          because it lies before the
                          block
c_tic_arm_at_copy         TIC armed on the cycle a block   trk_cov_tic
                          copies the TIC
c_set_empty               measurement set with no          4 tests
                          snapshot
c_seq_read_odd            SEQ read while odd               17 tests
c_meas_read_seq_odd       measurement word read while SEQ  trk_err_seq
                          is odd
c_meas_read_unwritten     measurement word read of a       16 tests
                          channel outside the written
                          vector
c_fifo_drop               report dropped at a full FIFO    trk_err_fifo,
                                                           trk_regs
c_push_meets_pop          report push and RPT_HI pop in    7 tests
                          one cycle
c_report_disabled         prompt report withheld by        trk_cov_ovr_read,
                          RPT_EN                           trk_err_overrun,
                                                           trk_regs,
                                                           trk_traffic
c_coef_write_running      COEF write applied while a       trk_edges,
                          channel runs                     trk_regs,
                                                           trk_traffic
c_coef_write_waits        COEF write in wait states        21 tests
                          behind an earlier one
c_all_running_block       block handed over with all 48    6 tests
                          channels running
c_overrun                 overrun with live channels       trk_cov_ovr_read,
                                                           trk_err_overrun
c_acc_saturated           accumulator sum beyond the       trk_err_sat
                          24-bit range
c_reset_running           reset in the cycle after a       trk_err_reset
                          channel ran
========================  ===============================  ====================

A report is counted when the registers unit takes it from the loop engine,
whether it is then pushed or dropped. The report prints the hit count of
every point and the tests behind it.

The cover statements of the checkers in ``dv/trk/sva`` are printed with
their counts under a heading of their own and do not decide the target.
One of them has no hit: c_saturate of ga_trk_lane_acc_sva, which records
the IE accumulator at its limit. A 20 ms integration of a noiseless signal
at full amplitude brings the prompt sum to about 8.7 million against the
limit of 8,388,607, and the early sum with the smallest spacing stays
about 6 % lower, so IE saturates only with the early replica on the code
edge, which no test holds. c_acc_saturated records the saturation of any
of the six sums.

8.6 Code coverage
-----------------

``make coverage`` measures ga_trk after ga_acq, and ``make coverage-acq``
and ``make coverage-trk`` run one block each. The tracking testbench is
built a second time into ``build/coverage/trk/`` with the sources and flags
of ``dv/trk/trk_tb.mk``, with ``trk_cover_points.sv`` added and the
coverage flags of 5.1. Every registered test whose target depends on the
tracking testbench binary then runs on it with its own seeds, eight at a
time, each through ``cov_launch`` into its own data file. No such test is
left out. The data files are merged and totalled by ``cov_report`` over
the files of ``rtl/ga_trk.f``, so the library files count as ga_trk
instantiates them, and the files are grouped into units by the prefix of
their name. The report is written to ``build/coverage/trk/report.txt``.
The target fails under the conditions of 5.1, and its exclusions follow
the rules of 5.2 in ``dv/coverage/trk_exclusions.txt``. They are listed
below.

=================================  ==========================================
point                              reason
=================================  ==========================================
``ga_trk.v``, ``ga_trk_corr.v``,   instances and wires only, no point
``ga_trk_loop.v``,
``ga_trk_regs.v``
``ga_trk_corr_slot.v`` default     SL_DECIDE is entered only for a START, for
arm of ``act_next``                which ``act_next`` is ACT_START, ACT_LATE
                                   or ACT_SKIP
``ga_trk_corr_slot.v`` default     ``sl_state`` is only loaded with its 13
arm of ``sl_state``                SL_* codes
``ga_trk_corr_tic.v`` default arm  the 8 BK_* codes fill the 3 bits of
                                   ``bk_state``
``ga_trk_lane_mix.v`` default arm  all 32 keys of ``row_value`` are listed
``ga_trk_lane_acc.v`` bank 1 read  ga_trk_corr ties ``lane_acc_rd_bank`` to 0
``ga_trk_regs_apb.v`` zero status  ``regs_st_exists`` is the constant 1 with
                                   48 channels
``ga_trk_loop_seq.v`` OP test      a CMD write with OP 0 is refused at the
                                   write
``ga_trk_loop_seq.v`` LATE entry   a LATE is queued only for a live channel
of a stopped channel               with an outstanding command, and nothing
                                   else changes its state before the entry
                                   is processed
``ga_trk_regs_config.v`` LOAD      a block and an update end well within the
counters held at their maximum     65,535 and 255 cycles of the counters
=================================  ==========================================

The figures per unit are given below, as measured by ``make coverage``
on the 22 top-level tests of 8.2 to 8.4 that run on ``tb_ga_trk``.

=====================  ====================  ====================
unit                   line                  branch
=====================  ====================  ====================
ga_trk_buf             100.0 % (9/9)         100.0 % (16/16)
ga_trk_corr*           100.0 % (89/89)       100.0 % (218/218)
ga_trk_lane*           100.0 % (66/66)       100.0 % (41/41)
ga_trk_loop*           100.0 % (239/239)     99.3 % (270/272)
ga_trk_regs*           100.0 % (27/27)       100.0 % (97/97)
lib                    100.0 % (2/2)         100.0 % (6/6)
total                  100.0 % (432/432)     99.7 % (648/650)
=====================  ====================  ====================

Without the exclusions the totals are 99.1 % (432/436) and 98.8 %
(648/656). Every cover point of ``trk_cover_points.sv`` is hit.

The branches not reached are listed below. They are reachable and are
left in the figures.

===============================  ============================================
point                            reason not reached
===============================  ============================================
``ga_trk_loop_div.v`` zero       needs the early and late magnitudes of an
divisor                          integration both zero, so all four early
                                 and late sums within 2 of zero over at
                                 least 16,368 samples, which no sample
                                 stream of the tests gives
``ga_trk_loop_seq.v`` entry      needs an overrun while the loop engine
dropped at an overrun            works on an entry it has not yet taken.
                                 The model's overrun cut is exact only when
                                 every pending entry is an integration
                                 (8.3), so no test places one there.
===============================  ============================================

``make coverage`` took 10.6 minutes of wall time from an empty
``build/coverage/`` on 8 cores that other jobs shared at a load average
of about 15. Of these, ga_acq took 4.2 minutes and ga_trk 6.4 minutes,
0.7 minutes of which were its testbench build. The tests of ga_trk used
955 s of CPU time, the longest 153 s (trk_err_sat) and 143 s
(trk_single). On idle cores these two set the length of the tracking
part. The time on idle cores was not measured.
