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
``tb_trk_env.svh`` and the ``tb_trk_tests*.svh`` files of the tests) and
its own transaction-level reference model (``dv/trk/model``). The
testbench drives the sample port from the model's signal generator at one
sample in four cycles and the APB3 port from a requester with random idle
cycles, and it hands every APB write and every sample to the model over
DPI in cycle order. Every report popped through RPT_LO and RPT_HI, every
measurement set read through the window and SEQ, and every write of
control row 0 (the NCO word pairs, seen by a monitor on the control RAM's
write port) is compared with the model's, and so are CHAN_STATUS and
CMD_ERR at checkpoints and ``pslverr`` of every write. Reports dropped by
a full FIFO are accounted against DROP_COUNT. A cycle watchdog ends every
test.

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
                         channel and block, entry order, accumulator range,
                         row 0 asked for only for a live channel and rows 1
                         and 2 granted in the next two cycles, nothing read
                         or queued by a slot whose channel stopped
ga_trk_loop_sva          no control read of a channel with pending work (the
                         update rule), no command taken in the cycle of a row
                         grant of its channel or while its rows 1 and 2 are
                         asked for, the idle engine quiet while it holds such
                         a command, one writer per RAM port, update and
                         command time bounds, output handshake, live vector
ga_trk_regs_sva          APB and ``pslverr`` rules, FIFO bounds, no report lost
                         except counted drops, SEQ parity, one RAM writer
ga_trk_buf_prop          the buffer properties proved in 8.5
ga_trk_ram_prop          the RAM port properties proved in 8.5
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
trk_gap_ovr_snap      48 channels with a TIC in the block that overruns, the
                      last sample of the next block held until a SNAP waits
                      in the queue, in at least two overruns. SEQ, the
                      written vector and the window of the cut set,
                      IRQ_STATUS, the state reports and the NCO words against
                      the model, then the next set after the restart
trk_gap_tic_lanes     the first integrations of 48 channels in one block and
                      the second in another, with the TIC in lane 14 of the
                      first and in lane 15 of the second, in a word that up
                      to 16 epochs share, one epoch on each TIC sample, and
                      LOAD.BLOCK of both blocks under 8,192
trk_gap_win_cmd       a START within 200 cycles before and after an IF_WORD
                      write and a write of the SPACING of its own pull-in
                      set, each window run until the started channel's first
                      update, and a CONFIG, a STOP and a START issued in the
                      lead and the tail of an IF_WORD window
trk_gap_tic_limits    a TIC written with the bank disabled (no set),
                      TIC_PERIOD 2,048 with 48 channels (a set in every
                      block, LOAD.BLOCK under 8,192), a one-shot TIC and a
                      TIC of period 2,048 armed in processed blocks (no
                      set), a longer period that catches up and makes sets,
                      and a set with no snapshot (SEQ steps by two)
trk_gap_drop          a CONFIG and a STOP outstanding when their channels go
                      LOST (WEAK), dropped without an error, then three
                      clears of CTRL.ENABLE while a CONFIG waits behind an
                      update. The updates finished before the clear against
                      the model, every channel IDLE without a report, no
                      command taken after the enable and no set at the TIC
                      that the clear disarmed
trk_gap_coef_wait     COEF writes and reads of a set that no channel uses,
                      with no idle cycle, while the loop engine works through
                      48 integrations and a TIC of one block. Every word
                      read back and the wait states of every COEF access
                      within 210
trk_gap_lost_cmd      set 3 with LOST_N 3 and PWR_THR 65,535, so the third
                      integration makes a channel LOST (WEAK). A STOP in time
                      three samples after that epoch on channel 30, then one
                      sample after it and further off on other channels,
                      placed from a TIC snapshot (INT, then STOP_DONE in one
                      slot), and on the epoch (no INT, IDLE). A STOP and a
                      CONFIG before a - 4,096 written just after the channel's
                      rows are read for the block of that INT, with the next
                      block handed over as the INT is taken, so the next slot
                      asks for row 0 while the update runs and reads nothing
                      once the channel is LOST (no LATE). The model holds that
                      block and takes the command first. Each round:
                      CHAN_STATUS LOST (WEAK), no state report, CMD_ERR clear,
                      every report against the model. Fails unless each
                      STOP_DONE is seen behind its INT and all 4 late rounds
                      show the held request and no LATE. Seed 8808
trk_gap_stale_cmd     set 3 of trk_gap_lost_cmd on channel 24, so its third
                      integration makes it LOST (WEAK) with a STOP or CONFIG
                      outstanding, and a staged START of the channel written
                      at 12 points (9 for a late command) swept over the INT
                      and what follows it. The STOP three samples after the
                      third epoch (INT late in the block, STOP_DONE right
                      behind it), the epoch in the first 20 words and the STOP
                      in the last 10 (STOP_DONE queued at the end of the
                      slot), and a STOP and a CONFIG too late, whose next slot
                      is held by the INT and then reads nothing. A START taken
                      before the INT refused (OUTSTANDING). One taken after it
                      in WAIT (CHAN_STATUS 0x101), then acting at its sample
                      with one state report (PULL_IN) and no CMD_ERR bit.
                      Fails unless the first two cases take a START between
                      the INT and the STOP_DONE and reach both sides, and the
                      third takes one before the INT and one after the held
                      slot gave up, with no LATE in any round. Seed 8809
trk_gap_held_cmd      channels 0 to 30 on set 3 LOST (WEAK) in the last word
                      of block n, block n + 1 at one sample per cycle with its
                      last sample held until block n is done, so slot 30
                      waits at the interlock during the update. A START of
                      channel 30, 2.5 kHz above its first carrier word, with
                      its sample in block n + 1, written at 13 points from
                      40 cycles before the channel leaves the live set to
                      105 cycles after it, and once with its sample in block
                      n + 2. The model replays the START before and after
                      block n + 1, and one replay must match every NCO word
                      pair, report, CHAN_STATUS and CMD_ERR. Fails unless the
                      slot is held in every round, and takes fall before its
                      row 0 request, in the cycle the channel leaves the live
                      set, in each of the two cycles after it and later, and
                      one START is in time. Seed 8810
trk_gap_held_tic      the set-up of trk_gap_held_cmd with no START and a
                      one-shot TIC in block n + 1, in 5 rounds: channel 30
                      held with the TIC at samples 0, 1,439 and 2,047 of the
                      block, and channels 20 and 38 held with a random TIC.
                      The set against the model: no snapshot, WRITTEN 0, SEQ
                      stepped by 2, window words, CHAN_STATUS LOST (WEAK).
                      Seed 8811
trk_gap_ovr_write     46 to 48 channels, five of them (35 among them)
                      started in one block that also holds a STOP, a STOP
                      too late and a TIC, the next block at one sample per
                      cycle after a gap, its last sample held until a
                      START_DONE, an INT, a STOP_DONE or a LATE meets the
                      idle loop engine and then for a planned delay, in 33
                      overruns. The entries the bank took against the
                      model's, then the reports, CHAN_STATUS, CMD_ERR, the
                      window and the NCO words, and the restart. Fails
                      unless overruns meet a START_DONE, a STOP_DONE and a
                      LATE with a control row left, a command entry after
                      its last row write and an INT in its row writes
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
                      each command checked. Then, at one sample per cycle
                      with channel 0 stopped, running channel 1 gets a STOP
                      (each followed by a new START) and a CONFIG to the
                      other sets and back, each written at every cycle from
                      14 before to 7 after the first row 0 request of its
                      slot, every command in time. CHAN_STATUS and CMD_ERR
                      after each command and every report and NCO word pair
                      against the model. Fails unless, for both commands, a
                      take falls in a cycle with row 0 requested, a write
                      while rows 1 or 2 are requested, and takes before and
                      after the row reads. Seed 8803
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

trk_traffic and trk_gap_win_cmd check each write under test in a window.
The model is saved at a quiet point, the bank's NCO word pairs are
collected instead of compared and no report or set is read until the next
quiet point. Every placement of the write that interface datasheet 3.4
allows is then replayed from the saved state, and the bank must match one
of them in every word pair, report, CHAN_STATUS, CMD_ERR and measurement
set. A command in the window takes IF_WORD and the COEF words in the order
of its own write and the write under test, except a START within 200
cycles of that write, which is replayed with either value. trk_traffic
checks writes of sets that no channel uses as ordinary writes.
trk_gap_held_cmd checks its START write in the same way, placed like a
TIC_HI write, so the model takes it before or after the block that has
just ended, in time or too late (interface datasheet 5.5).

8.3 Errors, limits and reset
----------------------------

The tests below cover every row of the error table of the interface
datasheet (section 9), the reset rules of section 2.4 and the findings
DR-T1 to DR-T4 of the plan review (``doc/design_review.rst``, section 2).
Each one compares every report, NCO word pair and measurement set with
the model, as the tests of 8.2 do, and checks its own outcome as listed.
Each runs in ``make test-<name>`` on the seed given and takes between 3 s
and 70 s of wall time.

================  ====  ====================================================
test              seed  checks
================  ====  ====================================================
trk_err_cmd       6601  CMD with the bank disabled, every CMD field out of
                        range and both code word limits (``pslverr``,
                        REJECT), pairs of CMD writes with no gap while the
                        loop engine works through 40 integrations (CMD_BUSY,
                        ``pslverr``, REJECT), START of a running channel and
                        CONFIG of an idle one (STATE), DR-T1 (a second
                        command refused with OUTSTANDING, the first acting
                        at its sample), COEF SPACING and TIC_PERIOD out of
                        range (``pslverr``, nothing written, no error bit),
                        the unmapped words at every range edge with the bank
                        running
trk_err_window    6602  DR-T2 and lateness, for channel 0 and channel 47
                        with 46 channels running between them: samples at
                        a + 4,096 (in time), a - 4,097 (too late), a - 4,096
                        and a + 4,095, the first sample of the block being
                        filled and the one before it (either outcome), a
                        START and a CONFIG too late on an idle and on a
                        running channel, and for channel 0 a write just
                        after a handover with the sample in the block handed
                        over. Each outcome is checked against the windows,
                        and the window where either outcome is allowed must
                        give both.
trk_err_overrun   6603  48 channels with their integrations in one block,
                        the next block driven at one sample per cycle:
                        overrun with queue entries pending, the processed
                        entries and the dropped ones, every channel LOST
                        (OVERRUN) with its report in channel order,
                        STATUS.HALTED, IRQ_STATUS.OVR and ``irq``, CMD
                        refused while halted, then a restart
trk_err_fifo      6604  the report FIFO left unread for 30 ms (RPT_COUNT 64,
                        DROP_COUNT, OVF), DR-T4: a channel gone LOST (WEAK)
                        between TICs with its state report dropped, read
                        as unwritten with state LOST, idle channels read as
                        zero
trk_err_sat       6605  an all-zero bus (every sample code 0) on 1 ms and
                        20 ms channels with no saturated sum, then one
                        noiseless signal at 95 dB-Hz whose samples all have
                        the magnitude bit set: saturated sums in 20 ms
                        integrations aligned to the navigation bits, and a
                        bit edge in the middle of every integration of a
                        channel whose bit phase is 10 ms off
trk_err_seq       6606  DR-T3 and real time: 48 channels at the nominal rate
                        with every first epoch and a TIC in one block, a read
                        of SEQ, the whole window and SEQ across the rewrite
                        (SEQ odd or changed), SEQ and WRITTEN_HI polled
                        until SEQ is even (WRITTEN_HI bit 15 set by then),
                        LOAD.BLOCK from 6,144 to 8,191, LOAD.UPDATE at most
                        128, no halt
trk_err_reset     6607  ``rst_n`` asserted alone between clock edges with 48
                        channels running, 47 reports pending and the bus
                        running: ``pready`` and ``irq`` low for 40 cycles
                        with an access held open, then a write and a sample
                        in the first cycle after the release (the write with
                        no wait state, the sample ignored), every register,
                        the FIFO and the window at their reset values, and
                        48 channels run again against a fresh model
================  ====  ====================================================

The environment of every tracking bank test gained two checks with these
tests. The first states the update rule from the ports and the model. Each
NCO word pair the model makes for the integrations of a block must be
written by the bank before the model completes the block after next,
because the next block cannot be processed until it is written and the
block after it would otherwise be an overrun. The second accepts a CMD
write refused with ``pslverr`` as a CMD_BUSY refusal only within 200
cycles after the last CMD that was taken (interface datasheet, 5.1), and
hands it to the model as a command the model also refuses.

The model decides a block when its last sample arrives, while the bank
processes it during the next block. An overrun therefore needs the model
to hold the queue entries of the block before it (``trk_model_overrun_hold``)
and to process only as many of them as the bank did
(``trk_model_overrun_cut``). trk_err_overrun counts the bank's control row
writes of that block and gives the count to the model, which is exact when
every held entry is an integration that writes its row, as in that test.

For the window tests the write is placed so that the bank and the model
judge the command against the same block. The write falls about 150
samples before the end of a block, after the last slot of the previous
block has read its rows, or for channel 0 just after a handover. A write
between a handover and the read of channel 47's rows, with a sample in
the block handed over, can be judged against either block by the bank but
against the later one by the model, so it is not issued.

These tests have the limits below.

* A CMD refusal is taken as CMD_BUSY from its timing alone. STATUS.CMD_BUSY
  is read as set in trk_err_cmd, but not on the cycle of each refusal.
* A sample in reset or in the first cycle after it is ignored by the
  specification whatever the bank does, because reset clears CTRL.ENABLE.
  trk_err_reset would see such a sample only if it survived into block 0
  after the enable.
* trk_err_overrun counts the overrun cut from control row writes, which is
  exact only while the overrun block holds no command entry and no
  integration that ends in LOST, and the test has none. trk_gap_ovr_write
  gives the cut the entries the bank took, and trk_gap_ovr_snap covers a
  snapshot withdrawn by an overrun (section 8.2).
* The write for channel 47 between a handover and the read of its rows,
  with the sample in the block handed over, is not issued (see above).

The outcomes below are counted by the tests themselves. A test fails when
its point is not reached, with the point's name in the error.

==========================  ===============  ==================================
point                       test             reached when
==========================  ===============  ==================================
c_trk_cmd_busy              trk_err_cmd      a CMD write refused while the
                                             previous command is with the loop
                                             engine, and STATUS.CMD_BUSY read
                                             as set
c_trk_either_in_time        trk_err_window   a command in the window where
                                             either outcome is allowed acts
c_trk_either_late           trk_err_window   a command in that window is too
                                             late
c_trk_overrun_pending       trk_err_overrun  an overrun with at least one
                                             queue entry dropped
c_trk_state_report_dropped  trk_err_fifo     a LOST report beyond the 64th
                                             kept report
c_trk_acc_saturated         trk_err_sat      an integration with a sum at
                                             -2^23 or 2^23 - 1
c_trk_bit_edge_inside       trk_err_sat      a skewed 20 ms integration with
                                             under a quarter of the largest
                                             aligned prompt power
c_trk_seq_odd               trk_err_seq      SEQ read odd during a set
==========================  ===============  ==================================

The deliberate test bugs of the bank are the rows of
``dv/mutants/mutants_trk.tsv``, run by ``make mutants-trk`` against
trk_edges, trk_late, trk_regs, trk_multi and trk_single in that order,
with their proofs in ``dv/mutants/equivalent.txt``, their waivers in
``dv/mutants/waivers.txt`` and the open rows in ``dv/mutants/open.txt``.
The table was refilled after the lanes lost their second accumulator bank.
T46 and T50 left it with their lines, and T58 and T59 were drawn in their
place. T60 to T63 were written by hand. T60 puts back the drop rule of the
loop engine before entries carried their OP (a START_DONE, STOP_DONE or
LATE dropped only for an IDLE or LOST channel) and runs against
trk_gap_stale_cmd and trk_gap_lost_cmd. T61 drops the take term from the
interlock's pending expression, T62 takes a command while rows 1 and 2 of
its channel are asked for, and T63 lets a slot that waited at row 0 run a
channel that stopped meanwhile. trk_cov_interlock kills T61 and T62
through ga_trk_loop_sva (a_gnt_not_cmd_take and a_held_cmd_quiet), and
trk_gap_held_tic kills T63 through a_ctl_row0_live, and without that
checker through the set's written vector. ``make mutants-trk`` kills 32 of
the 34 rows and proves the other two equivalent, as listed below. No row
is waived or open.

====  =============  =====================================================
row   verdict        reason
====  =============  =====================================================
T18   EQUIV, eqy     The wider sign extension is cut back to the register
                     width on assignment.
T31   EQUIV, sby     The next-state fields of the loop sequencer default
                     to their own registers and change only in branches
                     that also set ``nx_load``, so a load in every other
                     cycle writes back the value held.
====  =============  =====================================================

The miter ``dv/mutants/equiv/ga_trk_loop_seq_equiv.sby`` instantiates
ga_trk_loop_seq and its mutated copy with every input free and shared by
both. One assertion compares every output and every register. Equal
registers are inductive without further invariants, so the proof closes
at the first induction step in about a second. It serves only rows whose
change is in ``rtl/trk/ga_trk_loop_seq.v``. eqy does not prove T31,
because it matches the internal net ``nx_load`` by name, and that net
differs in the mutated copy.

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

8.5 Formal proofs of the buffer and the RAM ports
-------------------------------------------------

Two properties of the bank are proved with SymbiYosys by
``make formal-trk-buf``, which ``make formal`` runs. The block buffer never
writes the half that the correlator is reading and flags an overrun
instead, and each RAM port serves one user in a cycle. The model
(``dv/trk/formal/ga_trk_buf_formal.sv``) instantiates the whole of ga_trk
with the sample port and the APB port free, applies reset in the first
cycle only and assumes nothing else, so no APB rule and no sample count
order is relied on, and CTRL.ENABLE can be set and cleared in any cycle.
Reset after the first cycle is not modelled. The RAMs are the behavioural
model of ga_sram_1p, and their contents are free at the start.

Each property is a one-expression assertion in
``dv/trk/formal/ga_trk_buf_prop.sv`` or ``dv/trk/formal/ga_trk_ram_prop.sv``.
Both files bind into ga_trk, in the proof and in every tracking bank test
(8.1). The half under read is the ``buf_blk_half`` of the last handover, and
the halt is rebuilt from ``buf_ovr`` and CTRL.ENABLE. The properties are
listed below.

==================  ===========================================================
property            statement
==================  ===========================================================
a_read_half_kept    no buffer write goes to the half under read while
                    ``corr_busy`` is high
a_read_in_half      a granted correlator read is made while ``corr_busy`` is
                    high and in the half under read
a_block_end         a handover or an overrun is made exactly in the write cycle
                    of the last word of a block with CTRL.ENABLE set
a_handover_idle,    a handover only while the correlator is idle, an overrun
a_overrun_busy      only while it is busy
a_halt_flag,        ``buf_halted`` is set by an overrun until CTRL.ENABLE is
a_halt_no_write     cleared, and no buffer write is made meanwhile
a_buf_one_user      no buffer write in a cycle in which a correlator read is
                    granted
a_state_one_user    at most one of a slot row read, a slot row write, a
                    snapshot row read and a snapshot write uses the channel
                    state RAM
a_ctl_read_owns     a granted correlator read of the control RAM is a read of
                    its own row
a_ctl_write_engine  every control RAM write is a loop engine access that the
                    correlator has not taken the port from
a_loop_one_user     at most one of the loop engine, the coefficient port of the
                    registers unit and the coefficient clear uses the loop
                    state RAM
a_rpt_one_user      at most one of an APB read, a report push and a
                    measurement row write uses the report and measurement RAM
==================  ===========================================================

Every RAM port of ga_trk.v is driven by one unit, so another unit reaches
a RAM only through a multiplexer of the unit that owns it. The block buffer
and control RAM multiplexers are arbitrated. There both units can request
the port in one cycle by design (design specification, sections 1 and 2),
the loser waits, and the properties state that the port serves one of them
only. The covers c_read_refused and c_ctl_both_request reach such a cycle.
The loop state RAM grants the coefficient port only in a cycle that the
loop engine leaves free, and its users are proved never to meet, which
includes the engine and the coefficient clear after reset. The channel
state and report RAM multiplexers are not arbitrated, and their requests
are proved never to meet.

The invariants that make the properties inductive are assertions in the
model and are proved with them. They tie the buffer's write address and
half to its word count and block end, the correlator's busy flag and half
to the block state and to the ghost half, the slot state to the block
state, the front pipeline and the second snapshot write to the RUN slot
state, and the loop engine to its IDLE or overrun states during the
coefficient clear. They name registers of ga_trk_buf, ga_trk_corr_tic,
ga_trk_corr_slot, ga_trk_corr_front, ga_trk_corr_snap, ga_trk_loop_seq and
ga_trk_loop_coef, so a change there can leave the proof failing until they
are updated.

The tasks of ``dv/trk/formal/trk_buf.sby`` are listed below. Each uses
``smtbmc yices`` and has a limit of 300 s, except cover_early_c4w1 with
900 s.

=================  ======  ====================================================
task               mode    content
=================  ======  ====================================================
prove_c4w1,        prove   k-induction of depth 4, 4 channels, blocks of 1 and
prove_c4w4                 4 words
prove_c48w128      prove   k-induction of depth 4, 48 channels, blocks of 128
                           words
cover_fast_c4w1    cover   depth 110, samples free from the end of the
                           coefficient clear
cover_early_c4w1   cover   depth 100, samples free from the CTRL write
cover_paced_c4w1   cover   depth 130, samples held while the correlator is busy
=================  ======  ====================================================

A free trace at the depth of the covers is too slow to search, so the
cover tasks drive fixed APB accesses at 4 channels and one word per block.
CTRL.ENABLE is set, channel 0 is started at sample 0, word 0 of set 0 is
written, a TIC is armed and RPT_HI is read. The paced task also fixes the
sample pattern. The fast and early tasks leave each sample after their
start to the solver, because a buffer write meets a correlator request, or
both units request the control RAM, only at one phase of the correlator
schedule. The steps at which the covers are reached (``make
formal-trk-buf``, ``build/formal_trk_buf/covers.txt``) are listed below.

====================  =====  ====  =============================================
cover                 task   step  state
====================  =====  ====  =============================================
c_loop_clear_write    paced  4     coefficient row cleared after reset
c_rpt_read            paced  23    APB read holding the report RAM port
c_loop_coef_write     paced  36    COEF word written to the loop state RAM
c_handover_half1      early  40    block handed over from half 1
c_loop_engine_write   paced  40    loop state row written by the START
c_write_half0,        fast   53    last word of half 0 written and handed over
c_handover_half0
c_ctl_write           paced  61    control row written by the loop engine
c_ctl_both_request    early  61    correlator and loop engine both requesting
                                   the control RAM
c_write_half1,        fast   69    write into half 1 while half 0 is read and
c_write_while_read,                the overrun at its block end
c_overrun
c_halted              fast   70    sample offered to the halted bank
c_state_snap_write    paced  72    snapshot phase written to a spare state row
c_read_refused        fast   76    correlator read refused for a buffer write
c_state_row_write     paced  79    channel state row written back
c_rpt_report_write    paced  87    report pushed into the FIFO rows
c_rpt_meas_write      paced  89    measurement row written
====================  =====  ====  =============================================

Every task passes. In a run beside a layout the early task took about
3 minutes and the paced task about 2 minutes.
Six one-line faults planted in copies of the RTL each kept prove_c4w4
from passing: a writer that stays in one half, a snapshot row read in a
state row write cycle, a coefficient read granted while the engine uses
the loop state RAM, a loop output taken while an APB read holds the
report RAM port, a control RAM write while the correlator's read is
granted, and an overrun that does not halt. With the invariants removed,
a bounded run of the first fault at 4 channels and one word per block
fails a_read_half_kept at step 38. In simulation, the report RAM fault
fails a_rpt_one_user in trk_regs, once the two checkers of the registers
unit that stop the test on it earlier are removed from the copy.

8.6 Formal proofs of reports and the update rule
------------------------------------------------

Two properties of the bank are proved with SymbiYosys by k-induction in
``make formal-trk-flow``, which ``make formal`` runs. The files are in
``dv/trk/formal``.

* Report flow. Every integration that the correlator hands to the loop
  engine yields exactly one prompt report, in handover order, and that
  report is written into the report FIFO at its tail unless the FIFO is
  full, in which case DROP_COUNT counts it.
* Update rule. The correlator is never granted a read of a channel's
  control rows while an INT of that channel is offered on the queue or
  under update, and an update that leaves the channel running has written
  control row 0 before its report.

The exceptions that the interface datasheet allows are encoded as listed
below, and no other integration may go without a report.

======================================  =====================================
case                                    outcome allowed
======================================  =====================================
CTRL.ENABLE cleared (5.6)               offered entries and the update in
                                        progress are dropped without a report
block buffer overrun (4.9 of the        an offered entry is cleared before
design specification)                   its handover, or is taken and
                                        dropped by the halted engine
channel not live at handover (4.7 of    the INT is dropped without a report
the design specification)
prompt report without CHANGE, channel   the report is neither written nor
bit of RPT_EN clear (6.2)               counted
report FIFO full (6.2, 10)              the report is not written,
                                        DROP_COUNT steps and saturates at
                                        0xFFFF, and a DROP_COUNT write in
                                        the same cycle leaves it at 1
======================================  =====================================

An INT under update when an overrun occurs is still reported, and the
proof requires it.

8.6.1 Models
~~~~~~~~~~~~

The report flow model (``report_flow_formal.sv``) holds ga_trk_loop and
ga_trk_regs. The update rule model (``update_rule_formal.sv``) holds
ga_trk_loop alone. Both run at 4 channels. ga_trk_regs takes the depth of
the report FIFO as the parameter FIFO_DEPTH (64 by default), and the report
flow is proved at depths 4 and 64. Reset is applied in the first cycle
only. Every input listed below is free in every cycle, subject to the
assumptions given with it.

===========================  =================================================
input                        assumptions and reason
===========================  =================================================
correlator queue             an entry is held with its fields until taken,
                             and is gone in the cycle after CTRL.ENABLE is
                             low or an overrun (9.1 of the design
                             specification, ``ga_trk_corr_queue.v``). Its
                             channel is below CHANNELS and its type is a
                             defined code. The report flow model also
                             assumes no INT of a channel in WAIT, because
                             the correlator reads no state of a channel
                             that has not started.
correlator control reads     request and address free, channel below
                             CHANNELS
block buffer                 ``buf_ovr`` only while CTRL.ENABLE is set,
                             ``buf_halted`` and ``corr_busy`` free
APB3 (report flow)           no transfer in reset, and an access phase
                             follows every setup phase and holds the
                             address, direction and data until ``pready``
registers (update rule)      a command and a COEF request are held until
                             taken, a command only while CTRL.ENABLE is
                             set and for a channel below CHANNELS,
                             ``regs_out_ready`` free
===========================  =================================================

The queue rules are checked in every tracking bank test by
``ga_trk_corr_sva`` and ``ga_trk_loop_sva``. An INT of a channel in WAIT
would fail report_drop_cause in simulation, where the real correlator
drives the queue.

Two cuts remove data that neither property depends on. The read data of
the control, loop state and report RAMs are free inputs, because no
property reads stored data and the engine branches on RAM contents only
through its lock test. The lock test outputs ``lost`` and ``flip`` of
ga_trk_loop_path are free in every cycle (Yosys ``cutpoint``), so every
outcome of the loop filters and lock detectors is covered and the
multiplier, CORDIC and divider datapaths drop out. The CORDIC and divider
done timing is kept. The read-back of report words over RPT_LO and RPT_HI
is therefore not proved and is checked in simulation by
``ga_trk_regs_sva``.

8.6.2 Properties
~~~~~~~~~~~~~~~~

The properties are one-expression immediate assertions in
``report_flow_prop.sv`` and ``update_rule_prop.sv``. They are listed
below.

=====================  ========================================================
property               statement
=====================  ========================================================
report_drop_cause      an INT handed over while ``loop_busy`` is low belongs
                       to a channel that is not live, or the bank has had an
                       overrun since CTRL.ENABLE was set
report_one_open        no INT is handed over for update while an earlier one
                       still owes its report
report_of_open         a prompt report leaves the engine only for the INT
                       that owes it, with its channel and epoch bits 18:0
report_not_lost        the engine stays busy while an INT owes its report
report_fifo_write      a report row is written exactly when a report passes
                       RPT_EN and the FIFO is not full
report_fifo_tail       that write goes to the FIFO tail with the report word
report_drop_count      DROP_COUNT reads the count of dropped reports
update_no_read         no control row read of the channel is granted while an
                       INT of the channel is offered or under update
update_words_written   a prompt report that leaves the channel running comes
                       after the write of control row 0 by its update
update_report_owed     a prompt report of the channel follows an INT handed
                       over for update
cmd_rows_closed        no command of the channel is taken while its row 1 or
                       row 2 is asked for
cmd_no_read            no control row of the channel is granted in the cycle
                       in which a command of the channel is taken
cmd_slot_clear         no command of the channel is taken or under way from
                       the grant of its row 0 to the grant of its row 2
=====================  ========================================================

The FIFO count, tail, report enables and DROP_COUNT are rebuilt from the
APB transfers and the loop output alone. The update rule is stated for one
channel picked by the solver and held for the whole trace, so it holds for
every channel. The report flow follows every integration at once, because
the engine owes at most one report at a time.

The report flow harness (``report_flow_formal.sv``) also proves the drop
rule of design specification 4.7. An offered START_DONE, STOP_DONE or LATE
whose channel is not in its command's state is taken at once by the idle
engine when no command waits (stale_dropped), and in the next cycle the
engine is idle (stale_idle), sets no error (stale_no_error) and no status
code has changed (stale_no_status). A command held while its channel's
rows are read keeps such an entry in the queue (stale_held). Such an entry
that is worked on finds its command's state (cmd_entry_in_state).

Both property files also run in every tracking bank test.
``report_flow_bind.sv`` binds report_flow_prop into ga_trk at the full
FIFO depth, and ``update_rule_bind.sv`` binds one update_rule_prop per
channel into ga_trk_loop. The interlock for START_DONE, STOP_DONE and
LATE is not proved and is checked in simulation by ``ga_trk_loop_sva``.
The update rule model leaves the correlator free, so that rows 1 and 2
follow row 0 in the next two cycles is checked in simulation only
(``ga_trk_corr_slot_sva``).

8.6.3 Invariants and covers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The invariants in the two model files tie the ghost state to the loop
sequencer (legal state and kind, the entry worked on in place until its
pop at step 2, ``loop_busy`` exactly during an update, the channel and
epoch of the update), to the status codes of ga_trk_loop_status and to the
FIFO pointers, DROP_COUNT and report enables of ga_trk_regs. They are
proved with the properties, and several of them name internal registers,
so a change of the sequencer or the registers unit can make the proof fail
until they are updated.

The cover tasks narrow the environment so that the solver reaches whole
updates within the depth. The update rule cover drives the tracked channel
alone, started by a START command and its START_DONE entry, with no other
command, COEF access, overrun or output stall. The report flow covers use
CTRL, RPT_EN_LO, DROP_COUNT, RPT_HI, CMD_CODE and CMD alone, with START and
STOP as the only commands and INT, START_DONE and LATE entries only. A
START_DONE acts only on a channel that a START has put in WAIT, so a
started channel gives at most three reports without an INT (its
START_DONE, a LATE or an overrun that makes it LOST, and a STOP), and the
FIFO of four is full only after two STARTs. The first 32 cycles after
reset clear the coefficient rows, a START takes 24 microcode steps and
three row writes, and an update takes 88 microcode steps before its row
writes, so the first prompt report comes about 159 cycles after reset and
a dropped prompt report at step 201. The long report cover checks from step
190 on and the update rule cover from step 100 on, which spares the solver
the shorter depths.

8.6.4 Tasks and results
~~~~~~~~~~~~~~~~~~~~~~~

The tasks are listed below. Each has a limit of 300 s, except
cover_long_c4f4 with 1,800 s, and a task counts only with its PASS file.

=============================  ======  ================================================
task                           mode    content
=============================  ======  ================================================
report_flow prove_c4f4         prove   k-induction, depth 10, FIFO depth 4
report_flow prove_c4f64        prove   k-induction, depth 10, FIFO depth 64
report_flow cover_short_c4f4   cover   depth 40, FIFO depth 4
report_flow cover_long_c4f4    cover   steps 190 to 210, FIFO depth 4
update_rule prove_c4           prove   k-induction, depth 8
update_rule cover_c4           cover   steps 100 to 170
=============================  ======  ================================================

Every task uses ``smtbmc bitwuzla`` and passes. Induction closes at depth
5 for the update rule and at depth 8 for the report flow, which fails
induction at depth 7 (report_drop_cause) and is run at depth 10. The two
runs go side by side. ``make formal-trk-flow`` took 3 min 50 s of wall
time in one run beside a layout on the shared 8-core machine. The solver
took 229 s for cover_long_c4f4, 52 s for update_rule cover_c4 and under 5
s for each proof. The steps at which the covers are reached (``make
formal-trk-flow``, ``build/formal_trk_flow/covers.txt``) are listed below.

==========================  ====  ==================================================
cover                       step  state
==========================  ====  ==================================================
report_overrun_withdrawn    10    an entry taken and dropped by the halted engine
report_int_dropped          34    an INT of a channel that is not live dropped
report_stale_dropped        34    a START_DONE or LATE out of its command's state
                                  dropped
update_read_held_back       100   a control read of the channel held back during
                                  its update
update_cmd_held             100   a command of the channel held while its row 1 or
                                  row 2 is asked for
update_cmd_take_row0        100   a command of the channel taken in the cycle its
                                  row 0 is asked for
update_report_running       132   a prompt report that leaves the channel running
update_read_after           133   a control read granted after the update wrote
                                  row 0
report_drop_counted         160   the first report dropped by a full FIFO counted
report_prompt_written       160   a prompt report written into the FIFO
report_disabled             160   a prompt report without CHANGE held back by a
                                  clear RPT_EN bit
report_prompt_dropped       163   a prompt report dropped by a full FIFO
==========================  ====  ==================================================

Steps of 100 in the update rule and of 160 in the report flow are bounded
below by the start of checking, so those covers can be reached earlier than
listed. The proofs found no
disagreement with the specification. Two one-line faults planted in copies
of the RTL each kept prove_c4f4 from passing: an engine that drops the INT
of a channel in PULL_IN (report_drop_cause) and a report FIFO that ignores
RPT_EN (report_fifo_write). A copy of ga_trk_loop_ctl.v whose interlock
lets a channel go during the control row writes of its update kept
update_rule prove_c4 from passing (update_no_read). All three fail in the
induction step, because their base-case traces are longer than the depth.
A loop engine whose command take holds the row request but does not wait
for open rows, and one that takes a command without regard to the rows,
each fail cmd_rows_closed and cmd_slot_clear with a trace of 34 steps.

8.7 Gate-level tests
--------------------

The netlist of ``make synth-trk`` (39,238 standard cells and five
RM_IHPSG13_1P_256x64_c2_bm_bist macros) is simulated in Icarus Verilog 13
with the standard-cell and SRAM macro models of the PDK. As for ga_acq
(3.7), the models are read without their specify blocks, so the tests
check function and reset from X, not timing. The testbench
``dv/gl/tb_gl_trk.sv`` drives the ports itself, every flop and RAM word
starts at X and no value is forced. Its register offsets and reset values
are taken from ``sw/include/ga_trk_regs.h`` when it is built. ``make
gl-trk`` synthesizes the netlist when it is missing or older than the RTL
and runs the two tests below in ``build/gl_trk``, and ``make gl`` runs them
after those of ga_acq. ``make synth-trk`` fails on its cell limit after it
has written the netlist, and the gate-level build accepts that failure and
no other. A test fails on a mismatch, an unknown output, a missing input
file, a missing cell or macro model or its cycle watchdog, and passes when
it prints its ``GL PASS`` line.

=================  ===========================================================
test               checks
=================  ===========================================================
gl_trk_reset_x     power-on reset from X with an access phase held through
                   it, pready and irq low in reset, pready, pslverr and irq
                   known in every cycle after the release, a read of ID in
                   the first cycle the interface allows (interface
                   datasheet, 2.4) and, after a second reset, a write of
                   IRQ_ENABLE there, then the reset values of all registers,
                   COEF words, CHAN_STATUS words and measurement words with
                   the RAMs still X
gl_trk_single      one channel on a 45 dB-Hz signal of the model's generator,
                   started from handover errors of 100 Hz and 0.2 chip with
                   1 ms integrations and the example sets 0 and 1, a TIC
                   every 2 ms and 104 blocks (13 ms) of samples at one sample
                   per cycle. The reports popped through RPT_LO and RPT_HI
                   and the measurement sets of the channel are compared with
                   the model, and at the end CHAN_STATUS of all 48 channels
                   and CMD_ERR, with STATUS, DROP_COUNT, the LOAD bounds and
                   the interrupt level
=================  ===========================================================

The datasheet gives ``pslverr`` no value while the block is in reset, so it
is checked only from the release on. The expected values of gl_trk_single
are written by ``dv/gl/gl_trk_expect.c``, which is built on the bank model
and its signal generator. It draws the channel, PRN, Doppler, handover
errors, bit offset and sample counter from the seed (101, ``GL_TRK_SEED``),
runs the model on the register writes and the samples, and writes both
with the model's reports, sets and final CHAN_STATUS to hex files that the
testbench reads. The testbench makes the same writes before the first
sample, so the START is in time and the bank must match the model exactly.
It fails unless it has read all of the model's reports and sets.

The results are listed below. The run times are wall times of Icarus on
an otherwise idle 8-core machine.

=================  =======  ======  ========================  ========
test               cycles   checks  compared with the model   run time
=================  =======  ======  ========================  ========
gl_trk_reset_x     5,407    4,919   none (reset values)       3 s
gl_trk_single      218,705  1,939   13 reports (12 prompt),   236 s
                                    5 sets, 48 CHAN_STATUS
=================  =======  ======  ========================  ========

The figures were measured with ``make gl-trk``, which took about 4
minutes 30 seconds with the synthesis and the build of the testbench. The
channel stays in PULL_IN over the 13 ms, so TRACK, LOST, commands other
than START, overrun and a full report FIFO are not run on the netlist. The assertions of the Verilator testbench do not run
on it either.

8.8 Cover points
----------------

The cover points of the bank are ``cover property`` statements of one
boolean expression each in ``dv/coverage/trk_cover_points.sv``. Most of
them use the ports and the unit interconnect of ga_trk and are bound into
it. The running channels are read from the status codes of
ga_trk_loop_status. A condition that reaches no unit port is taken from
the module that forms it, with a checker bound into ga_trk_regs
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
c_enter_pull_in           state report of a START that     33 tests
                          acts
c_enter_track             report of a channel entering     9 tests
                          TRACK
c_back_to_pull_in         prompt report of a return from   trk_multi,
                          TRACK to PULL_IN                 trk_perf_dyn
c_lost_weak               report of LOST (WEAK)            7 tests
c_lost_late               report of a running channel      trk_err_window,
                          LOST (LATE)                      trk_gap_ovr_write,
                                                           trk_late
c_wait_late               report of a WAIT channel back    trk_err_window,
                          to IDLE (LATE)                   trk_gap_held_cmd,
                                                           trk_late
c_lost_overrun            report of LOST (OVERRUN)         trk_cov_ovr_read,
                                                           trk_err_overrun,
                                                           trk_gap_ovr_snap,
                                                           trk_gap_ovr_write
c_stop_idle               state report of IDLE with no     12 tests
                          reason
c_stop_acts               STOP_DONE entry taken            11 tests
c_config_acts             integration taken with its       5 tests
                          CONFIG flag
c_cmd_busy                CMD write refused with CMD_BUSY  trk_err_cmd
                          set
c_cmd_disabled            CMD write refused while          trk_err_cmd,
                          disabled or halted               trk_err_overrun,
                                                           trk_regs
c_cmd_outstanding         command refused, OUTSTANDING     trk_err_cmd,
                                                           trk_gap_stale_cmd,
                                                           trk_regs
c_cmd_state               command refused, STATE           trk_err_cmd
c_cmd_late                command judged too late          trk_err_window,
                                                           trk_gap_held_cmd,
                                                           trk_gap_ovr_write,
                                                           trk_late
c_len_1ms                 integration of 1 ms ends         33 tests
c_len_2ms                 integration of 2 ms ends         trk_cov_interlock,
                                                           trk_cov_limits,
                                                           trk_err_cmd,
                                                           trk_gap_win_cmd
c_len_4ms                 integration of 4 ms ends         trk_cov_limits
c_len_5ms                 integration of 5 ms ends         trk_cov_limits,
                                                           trk_edges
c_len_10ms                integration of 10 ms ends        trk_cov_limits
c_len_20ms                integration of 20 ms ends        trk_edges,
                                                           trk_err_sat
c_fll_4q                  FLL term of an update with the   16 tests
                          four-quadrant discriminator
c_fll_2q                  FLL term of an update with the   29 tests
                          two-quadrant discriminator
c_epoch_lane_0            epoch found in lane 0            24 tests
c_epoch_lane_15           epoch found in lane 15 alone     24 tests
c_tic_lane_0              snapshot of a TIC in lane 0      5 tests
c_tic_lane_15             snapshot of a TIC in lane 15     9 tests
c_snap_chip_0             snapshot in chip 0               7 tests
c_tic_skipped             TIC stepped at a block start,    trk_cov_tic,
                          because it lies before the       trk_gap_tic_limits
                          block
c_tic_arm_at_copy         TIC armed on the cycle a block   trk_cov_tic
                          copies the TIC
c_set_empty               measurement set with no          7 tests
                          snapshot
c_seq_read_odd            SEQ read while odd               22 tests
c_meas_read_seq_odd       measurement word read while SEQ  trk_err_seq,
                          is odd                           trk_gap_ovr_snap,
                                                           trk_gap_ovr_write
c_meas_read_unwritten     measurement word read of a       21 tests
                          channel outside the written
                          vector
c_fifo_drop               report dropped at a full FIFO    trk_err_fifo,
                                                           trk_regs
c_push_meets_pop          report push and RPT_HI pop in    13 tests
                          one cycle
c_report_disabled         prompt report withheld by        6 tests
                          RPT_EN
c_coef_write_running      COEF write applied while a       5 tests
                          channel runs
c_coef_write_waits        COEF write in wait states        32 tests
                          behind an earlier one
c_all_running_block       block handed over with all 48    10 tests
                          channels running
c_overrun                 overrun with live channels       trk_cov_ovr_read,
                                                           trk_err_overrun,
                                                           trk_gap_ovr_snap,
                                                           trk_gap_ovr_write
c_acc_saturated           accumulator sum beyond the       trk_err_sat
                          24-bit range
c_reset_running           reset in the cycle after a       trk_err_reset
                          channel ran
c_cmd_held                command held while the rows 1    trk_cov_interlock,
                          and 2 of its channel are read    trk_gap_lost_cmd,
                                                           trk_gap_stale_cmd
c_cmd_take_at_row0        command taken in a cycle in      trk_cov_interlock
                          which row 0 of its channel is
                          asked for
c_slot_stopped_held       slot that waited at row 0 and    trk_gap_held_cmd,
                          found its channel stopped        trk_gap_held_tic,
                                                           trk_gap_lost_cmd,
                                                           trk_gap_stale_cmd
========================  ===============================  ====================

A report is counted when the registers unit takes it from the loop engine,
whether it is then pushed or dropped. The report prints the hit count of
every point and the tests behind it.

The cover statements of the checkers in ``dv/trk/sva`` are printed with
their counts under a heading of their own and do not decide the target.
One of them has no hit. c_saturate of
ga_trk_lane_acc_sva records the IE accumulator at its limit. A 20 ms
integration of a noiseless signal at full amplitude brings the prompt
sum to about 8.7 million against the limit of 8,388,607, and the early sum
with the smallest spacing stays about 6 % lower, so IE saturates only with
the early replica on the code edge, which no test holds. c_acc_saturated records the saturation of any
of the six sums.

8.9 Code coverage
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
``ga_trk_regs.v`` zero status      ``regs_st_exists`` is the constant 1 with
                                   48 channels
``ga_trk_loop_seq.v`` OP test      a CMD write with OP 0 is refused at the
                                   write
``ga_trk_regs.v`` LOAD             a block and an update end well within the
counters held at their maximum     65,535 and 255 cycles of the counters
=================================  ==========================================

The figures per unit are given below, as measured by ``make coverage-trk``
on the 33 top-level tests of 8.2 to 8.4 that run on ``tb_ga_trk``.

=====================  ====================  ====================
unit                   line                  branch
=====================  ====================  ====================
ga_trk_buf             100.0 % (9/9)         100.0 % (16/16)
ga_trk_corr*           100.0 % (90/90)       100.0 % (222/222)
ga_trk_lane*           100.0 % (66/66)       100.0 % (38/38)
ga_trk_loop*           100.0 % (238/238)     99.6 % (272/273)
ga_trk_regs*           100.0 % (27/27)       100.0 % (97/97)
lib                    100.0 % (2/2)         100.0 % (6/6)
total                  100.0 % (432/432)     99.8 % (651/652)
=====================  ====================  ====================

Without the exclusions the totals are 99.1 % (432/436) and 99.2 %
(651/656). Every cover point of ``trk_cover_points.sv`` is hit.

The branch not reached is listed below. It is reachable and is left in
the figures.

===============================  ============================================
point                            reason not reached
===============================  ============================================
``ga_trk_loop_div.v`` zero       needs the early and late magnitudes of an
divisor                          integration both zero, so all four early
                                 and late sums within 2 of zero over at
                                 least 16,368 samples, which no sample
                                 stream of the tests gives
===============================  ============================================

``make coverage`` took 10.6 minutes of wall time from an empty
``build/coverage/`` on 8 cores that other jobs shared at a load average
of about 15. Of these, ga_acq took 4.2 minutes and ga_trk 6.4 minutes,
0.7 minutes of which were its testbench build. The tests of ga_trk used
955 s of CPU time, the longest 153 s (trk_err_sat) and 143 s
(trk_single). On idle cores these two set the length of the tracking
part. The time on idle cores was not measured.
