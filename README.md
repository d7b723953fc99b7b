# Geirrod-ACQ

Geirrod-ACQ is a GPS L1 C/A acquisition engine. It captures up to 8 ms of
2-bit baseband from a 16.368 Msps sample bus, resamples it to 2.048 Msps, and
searches the capture for one C/A code per job with 2,048-point transforms on
one shared FFT engine: up to 41 Doppler bins of 500 Hz and 1 to 8 ms of
non-coherent integration. Each job returns code phase, Doppler bin, both
peaks and a 48-bit time tag through an APB3 register interface. The block is
written in Verilog-2005 for IHP SG13G2 at 65.472 MHz, and four instances are
meant to share one sample bus.

## Block diagram

```
 sample bus     +--------+    +--------------+   replay, wipe-off
 2b I/Q ------->| ga_fe  |--->| ga_capture   |---------------------+
 fe_count       +--------+    | 4096x16 RAM  |                     v
                              +--------------+          +--------------------+
                +---------------------+  code samples   | ga_fft             |
                | ga_code             |---------------->| butterfly, twiddle |
                | G1/G2, code NCO     |<-- spectrum ----| 2 x 512x64 banks   |
                | 1024x48 RAM         |--- operand ---->|                    |
                +---------------------+                 +--------------------+
                                                                  | P20 outputs
                                                                  v
 APB3 <--> +------------------------+  commands  +----------------------------+
 irq  <--- | ga_regs, ga_seq        |----------->| ga_corr_acc   | ga_peak    |
           | queue 8, results 16    |<-----------| 512x72 RAM    | two passes |
           | 64x64 result RAM       |   result   +----------------------------+
           +------------------------+
```

## Features

- Capture of 1 to 8 ms from a 2-bit I/Q bus at 16.368 Msps, with a programmable IF and oscillator offset, a 16-phase mixer, a fractional decimation NCO to 2.048 Msps and a 2-bit requantizer. The receiver's 48-bit sample count of the first sample is kept as the time tag.
- Replay of any captured millisecond with carrier wipe-off from a 32-bit NCO and a 1,024-phase table of 12-bit amplitude.
- One radix-2 FFT engine for 2,048 points over two parity-mapped single-port banks, forward and inverse in place, with per-pass block floating point and a three-multiplier complex product shared with the spectral multiply.
- C/A code generation from the G2 initial state of each job, and its conjugate spectrum stored once per job to 12 bits.
- Up to 41 bins of 500 Hz and 1 to 8 ms of non-coherent integration into 2,048 words of 18 bits with exponent alignment.
- Peak search with a circular exclusion of two samples, exact exponent-aligned choice of the best bin, and a divider-free Q4.4 ratio test.
- APB3 registers, an 8-entry job queue, a 16-entry result FIFO, abort and a level interrupt.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, registers, jobs, results, errors, meeting rules |
| doc/design.rst | number formats, roundings, transform schedule, unit interfaces, acceptance figures |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/test_plan.rst | tests, cover points and what they check |
| sw/include/ga_acq_regs.h | register header for software |

## Use

| command | what it does |
|---|---|
| `make ci` | the per-landing checks: lint, elab, test, coverage, formal and mutants |
| `make lint` | Verilator -Wall and slang on the shipped RTL, waivers in rtl/lint_waivers.vlt, and Verible formatting with the options of rtl/verible_format.flags |
| `make elab` | Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets |
| `make test` | every registered model, unit and top-level test on fixed seeds, assertions on, random initial state |
| `make test-long` | long runs outside CI (the four-instance cold-start sweep) |
| `make accept-agree` | 200 trials at 45 dB-Hz against the double-precision search, in 8 processes |
| `make accept-loss` | 2,560 captures at 30 dB-Hz through both whole chains, in 8 processes |
| `make accept-sweep` | model-level disagreement of coarser replay tables and code spectra |
| `make coverage` | line and branch coverage of the RTL over the top-level tests, and the cover points |
| `make formal` | SymbiYosys proofs at reduced transform size |
| `make mutants` | the rows of dv/mutants/mutants.tsv, deliberate test bugs each planted in a copy of the RTL |
| `make synth` | OpenROAD flow synthesis on IHP SG13G2, cells per unit and slow-corner timing of the netlist |

The test command of this repository is `make ci`, run by `.ci/run`. It needs Verilator 5, Yosys with read_slang, SymbiYosys, slang, Verible, gcc and python3 with NumPy.

## Measured results

Each figure below was measured by the make target named with it. The requirement it answers is given beside it.

| figure | measured | requirement | target |
|---|---|---|---|
| cycles per (PRN, bin, ms) cell, 8 jobs of 41 bins at 1 ms, capture included | 23,336 | at most 24,576 | `make test-top_sweep4_ci` (one instance), `make test-long` (four instances, same figure) |
| correlation program, start to done | 22,803 cycles | | `make test-fft_cycles` |
| code program, start to done | 12,435 cycles | | `make test-fft_cycles` |
| standard cells per instance, SRAM macros excluded | 29,245 | under 30,000 | `make synth` |
| worst slow-corner setup slack at 65.472 MHz, netlist before placement | +4.20 ns | no negative slack | `make synth` |
| abort to ABORT_DONE, one job running and seven queued | 27 cycles | at most 256 (specification) | `make test-top_abort` |
| forward then inverse transform error | within 2 + M/128 | specification bound | `make test-fft_inverse` |
| code phase and bin agreeing with the double-precision search, 200 captures at 45 dB-Hz, 41 bins | 200 of 200 (100%) | at least 99% | `make accept-agree` |
| implementation loss at 30 dB-Hz, 8 ms, three bins, 2,560 captures | 0.064 dB, standard error 0.075 dB | at most 0.5 dB, standard error below 0.1 dB | `make accept-loss` |
| disagreement added by the replay table (32, 256, 1,024 phases) and the code spectrum (8, 12 bits), 1,000 trials each | 7.0%, 0.8%, 0.1%; 1.1%, 0% | | `make accept-sweep` |
| RTL line and branch coverage over the top-level tests, after listed exclusions | 100% and 100% (99.4% and 99.8% before) | 90% | `make coverage` |
| FFT bank exclusivity | proved by k-induction at 8, 16, 32 and 2,048 points | SymbiYosys proof at reduced size | `make formal` |
| deliberate test bugs (mutants) | 26 of 30 killed, 1 proved equivalent by eqy, 2 waived, 1 open | every row killed or proved, at most two waived | `make mutants` |

The cells per unit from `make synth` are: transform engine 13,094, capture 3,687, accumulator 3,667, peak search 3,089, registers 2,243, front end 2,099, sequencer 943, code unit 420.

## Known issues

Each line names an open item and its reason.

- The agreement, loss and sweep runs are outside CI (about 4, 15 and 1 minutes on 8 cores). CI runs their subsets `top_agree_ci` and `top_loss_ci`, which check bit-exactness but do not judge the figures.
- The loss run drives one port sample per cycle instead of one in four to halve its simulation time. The port samples, and so both chains' inputs, are the same as at the nominal rate.
- The RTL check of the noiseless correlation peak against the direct time-domain sum uses a bound carried over from the transform error bound by argument, not by proof, and about 100 times the error seen.
- The layout run (`make pnr`) and the gate-level test of the synthesized netlist are not built yet. The timing above is of the netlist before placement, without wire load, clock tree or hold analysis.
- The four-instance cold-start sweep takes about 90 s and runs only in `make test-long`. CI runs the same eight jobs on one instance.
- A detection at THRESH 255 (ratio 15.94) is never reached with C/A signals, whose first-to-second peak ratio stays below about 16, so only its negative side is tested.
- The P10 shift of 3 and the clipping of the code spectrum are never reached in the tests. No G2 state produces the clip, and the P10 case needs two inputs at the limit in one butterfly.
- Mutant M13 survives every test and is listed in dv/mutants/open.txt. By reasoning it cannot change any output (the bit it sets is masked or shifted out wherever it could matter), but eqy cannot prove it, and the two waivers allowed are taken by M03 and M06, so the mutant rule is not met.
- The SymbiYosys proof of job order through the queue and the result FIFO at reduced depths is not built. The rule is checked by the scoreboard of every top-level test and by SVA in simulation only.
- Verilator counts 624 line points in the RTL, 389 of them in the two generated tables, so the line figure weighs the tables heavily. Coverage exclusions are matched by line number and must be checked after every RTL edit (a stale one fails the target).
- The invariants that close the bank proof encode the current pipeline schedule of the transform engine, so a retimed engine makes the proof undecided (a failure) until they are updated.
- RES_* reads reach the 4-wait-state limit of the specification when they meet a result write and a job take, which leaves no margin.
