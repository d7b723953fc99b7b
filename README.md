# Geirrod-ACQ

Geirrod-ACQ is a GPS L1 C/A acquisition engine. It captures up to 8 ms of
2-bit baseband from a 16.368 Msps sample bus, resamples it to 2.048 Msps, and
searches the capture for one C/A code per job with 2,048-point transforms on
one shared FFT engine: up to 41 Doppler bins of 500 Hz and 1 to 8 ms of
non-coherent integration. Each job returns code phase, Doppler bin, both
peaks and a 48-bit time tag through an APB3 register interface. The block is
written in Verilog-2005 for IHP SG13G2 at 65.472 MHz, and four instances are
meant to share one sample bus.

This is release 1.4. It holds the acquisition engine, whose RTL is unchanged since release 1.0, and the first companion block, a 48-channel tracking correlator bank (ga_trk, section "Tracking correlator bank" below), whose RTL was reworked for area in this release with its behaviour at the ports unchanged bit for bit, so its ID stays 0x47540104. Every feature of both blocks is built and their per-landing checks pass. The bank now synthesizes to 29,590 cells against its limit of 30,000, with integrated clock gates inserted by its synthesis script. The bank misses two of its five performance figures, which the known issues list together with the layout runs that were and were not repeated after the rework. The measured results below are those of the release RTL unless a row says otherwise.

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
| doc/trk_interface.rst | tracking bank ports, registers, commands, reports, measurements, errors, meeting rules |
| doc/trk_design.rst | tracking bank number formats, algorithms, schedule, unit interfaces, example coefficient sets |
| sw/include/ga_trk_regs.h | tracking bank register header for software |

## Use

| command | what it does |
|---|---|
| `make ci` | the per-landing checks: lint, elab, test, coverage, formal and the tracking bank's mutants (`make mutants-acq` runs outside CI, see the known issues) |
| `make lint` | Verilator -Wall and slang on the shipped RTL of both blocks, waivers in rtl/lint_waivers.vlt, and Verible formatting with the options of rtl/verible_format.flags |
| `make elab` | Yosys reads each block whole and rejects latches, loops, undriven and multiply driven nets |
| `make test` | every registered model, unit and top-level test on fixed seeds, assertions on, random initial state, side by side on all cores (TEST_JOBS sets the number) once their shared binaries are built |
| `make test-long` | long runs outside CI (the four-instance cold-start sweep) |
| `make accept-agree` | 200 trials at 45 dB-Hz against the double-precision search, in 8 processes |
| `make accept-loss` | 2,560 captures at 30 dB-Hz through both whole chains, in 8 processes |
| `make accept-sweep` | model-level disagreement of coarser replay tables and code spectra |
| `make accept-trk` | the five performance runs of the tracking bank model in turn (`accept-trk-pullin`, `accept-trk-steady`, `accept-trk-loss`, `accept-trk-dyn`, `accept-trk-lost`), each in 3 processes |
| `make coverage` | line and branch coverage of each block's RTL over its top-level tests, and the cover points (`make coverage-acq`, `make coverage-trk`) |
| `make formal` | SymbiYosys proofs of the acquisition engine (FFT bank exclusivity at reduced transform sizes, and job order, counts and abort bound of the registers and sequencer at reduced queue and FIFO depths) and of the tracking bank (`make formal-trk-buf`: block buffer halves and one user per RAM port; `make formal-trk-flow`: one report per integration, the drop of command entries out of their command's state, and the update rule) |
| `make mutants` | the rows of dv/mutants/mutants.tsv (`make mutants-acq`) and dv/mutants/mutants_trk.tsv (`make mutants-trk`), deliberate test bugs each planted in a copy of the RTL, run against their tests or proved equivalent (eqy, or a SymbiYosys miter) |
| `make synth` | OpenROAD flow synthesis on IHP SG13G2 of both blocks (`make synth-acq`, `make synth-trk`), cells per unit against the limit of 30,000 and slow-corner timing of each netlist. The bank's synthesis (syn/trk/synth_gate.tcl) runs the flow's own script and puts one integrated clock gate (sg13g2_lgcp_1) in place of the enable multiplexers of each group of four or more flops that share an enable |
| `make pnr` | OpenROAD flow layout of each whole block on IHP SG13G2 (`make pnr-acq` with syn/config.mk, `make pnr-trk` with syn/trk/config.mk, both under 40,000 cells, so neither is split), then syn/check_pnr on the final reports (routing, router DRC, and setup and hold slack at the slow and fast corners, with the count of hold repair cells), the cell limit of the layout's own synthesis (syn/report_cells), and the gate-level tests of `make gl` on that same netlist. Each failure fails the target |
| `make gl` | gate-level tests of each block's synthesized netlist in Icarus with the PDK's cell and SRAM models (`make gl-acq`: reset from X and the single-bin job against the model; `make gl-trk`: reset from X and one channel against the model), synthesizing first if needed |

The test command of this repository is `make ci`, run by `.ci/run`. It needs Verilator 5, Yosys with read_slang, SymbiYosys with eqy, yices and bitwuzla, slang, Verible, gcc and python3 with NumPy. `make synth`, `make pnr` and `make gl` also need the OpenROAD flow scripts (FLOW_HOME), the IHP SG13G2 PDK (PDK_ROOT) and Icarus Verilog 13.

## Measured results

Each figure below was measured by the make target named with it. The requirement it answers is given beside it.

| figure | measured | requirement | target |
|---|---|---|---|
| cycles per (PRN, bin, ms) cell, 8 jobs of 41 bins at 1 ms, capture included | 23,337 | at most 24,576 | `make test-top_sweep4_ci` (one instance), `make test-long` (four instances, same figure) |
| correlation program, start to done | 22,803 cycles | | `make test-fft_cycles` |
| code program, start to done | 12,435 cycles | | `make test-fft_cycles` |
| standard cells per instance, SRAM macros excluded | 29,355 | under 30,000 | `make synth-acq` |
| worst slow-corner setup slack at 65.472 MHz, netlist before placement | +4.20 ns | no negative slack | `make synth-acq` |
| layout: die and core area per instance | 2.271 mm2 (2,390 x 950 um) and 2.132 mm2 | | `make pnr` |
| layout: utilization, cells and macros over core | 72.7% | | `make pnr` |
| layout: standard cells after layout, macros, fill and decap apart | 40,362 | | `make pnr` |
| layout: hold repair cells among them | 6,976 | | `make pnr` |
| layout: nets routed, router DRC violations | 40,673 of 40,673, 0 | every net routed, no violation | `make pnr` |
| layout: worst setup slack, slow and fast corner, clock uncertainty 0.3 ns | +0.224 ns, +3.535 ns | no negative slack | `make pnr` |
| layout: worst hold slack, slow and fast corner, clock uncertainty 0.3 ns | +0.543 ns, +0.061 ns | no negative slack | `make pnr` |
| abort to ABORT_DONE, one job running and seven queued | 27 cycles | at most 256 (specification) | `make test-top_abort` |
| abort bound for any state, registers and sequencer | at most 8 x (queue depth + 2) = 80 cycles, proved | at most 256 (specification) | `make formal` |
| forward then inverse transform error | within 2 + M/128 | specification bound | `make test-fft_inverse` |
| code phase and bin agreeing with the double-precision search, 200 captures at 45 dB-Hz, 41 bins | 200 of 200 (100%) | at least 99% | `make accept-agree` |
| implementation loss at 30 dB-Hz, 8 ms, three bins, 2,560 captures | 0.064 dB, standard error 0.075 dB | at most 0.5 dB, standard error below 0.1 dB | `make accept-loss` |
| disagreement added by the replay table (32, 256, 1,024 phases) and the code spectrum (8, 12 bits), 1,000 trials each | 7.0%, 0.8%, 0.1%; 1.1%, 0% | | `make accept-sweep` |
| RTL line and branch coverage over the top-level tests, after listed exclusions | 100% and 100% (99.4% and 99.5% before) | 90% | `make coverage` |
| FFT bank exclusivity | proved by k-induction at 8, 16, 32 and 2,048 points | SymbiYosys proof at reduced size | `make formal` |
| every accepted job yields exactly one result, in order, with exact counts and credit | proved by k-induction (depth 10) at queue and FIFO depths 2 and 4, 4 and 8, and 8 and 16 | SymbiYosys proof at reduced size | `make formal` |
| deliberate test bugs (mutants) | 26 of 30 killed, 2 proved equivalent (M18 by eqy, M13 by a SymbiYosys miter at 2,048 points), 2 waived, none open | every row killed or proved, at most two waived | `make mutants` |
| synthesized netlist of 29,355 cells, the job of top_single_bin at seed 101 | every result register equal to the model | the netlist passes one top-level test | `make test-gl_single_bin` |
| synthesized netlist started from X | pready and irq low in reset, pready, pslverr and irq known in every cycle after the release, first read known, an access in the first cycle out of reset | every control output known after reset | `make test-gl_reset_x` |

The cells per unit from `make synth-acq` are: transform engine 13,093, capture 3,762, accumulator 3,667, peak search 3,116, registers 2,243, front end 2,099, sequencer 952, code unit 420, reset synchronizer 3.

## Layout

The layout places the eight SRAM macros in two rows along the upper and lower core edges with the logic between them (syn/macro_place.tcl). The capture RAM stays at the far end of the lower row, away from the front end. Instead, ga_capture drives every input of the capture RAM from a flop, and syn/macro_inputs.tcl moves every cell that drives exactly one SRAM input to the macro edge in front of its pin before detailed placement. Each SRAM input is then reached over a short net, whose routed load matches its placement estimate, and syn/cts_hold.tcl repairs hold at the SRAM inputs once more with 0.4 ns of extra margin. The SDC (syn/constraint.sdc) gives setup and hold the same clock uncertainty of 0.3 ns and sets no derate. The final timing is taken after clock tree synthesis with propagated clocks, so skew is computed and the 0.3 ns is the whole allowance for on-chip variation between the launch and capture clock paths. The hold repair for it adds 6,976 cells, and the worst hold slack is +0.061 ns at the fast corner, on the transform engine's datapath.

## Tracking correlator bank (ga_trk)

ga_trk is the first companion block: 48 GPS L1 C/A tracking channels on the same sample bus and clock as the acquisition engine. Samples are written into a double-buffered block buffer of 2,048 samples, and while one block arrives the correlator runs the 48 channel slots one after the other over the previous one, 16 samples per cycle, with each channel's state in RAM between its turns and in one set of registers during its turn. Integrations go to one shared loop engine, which computes the discriminators and filters and writes the NCO words that the correlator uses from the next block on. Its interface and design are specified in doc/trk_interface.rst and doc/trk_design.rst, and its register header is sw/include/ga_trk_regs.h. The bank is part of release 1.4, and its ID register reads 0x47540104 (version 1.4).

```
 sample bus      +------------+ 16 samples  +---------------------+
 2b I/Q, valid ->| ga_trk_buf |------------>| ga_trk_corr         |
 48b count       | 256x64 RAM |  per cycle  | 16 lanes, E/P/L     |
                 +------------+             | channel state RAM   |
                                            +---------------------+
                            control rows  ^          | integrations,
                            (words, cmd)  |          v snapshots
 APB3 <--> +-----------------+ commands  +---------------------+
 irq  <--- | ga_trk_regs     |---------->| ga_trk_loop         |
           | report FIFO,    |<----------| CORDIC, divider,    |
           | measurements    | reports,  | multiplier, states  |
           | 256x64 RAM      | snapshots | 2 x 256x64 RAM,     |
           +-----------------+           | coefficient sets    |
                                         +---------------------+
```

Features:

- 48 channels, each with a 32-bit carrier NCO and phase count, a 32-bit code NCO with its own C/A generator, and early, prompt and late correlators with a spacing of 2/16 to 16/16 chip and a replica code dither against the zero-Doppler staircase.
- Integrations of 1, 2, 4, 5, 10 or 20 ms aligned to a programmed bit phase, with 24-bit saturating sums.
- A third-order PLL with a second-order FLL assist (four- or two-quadrant) and a carrier-aided second-order DLL on one microprogrammed loop engine with a 15-iteration CORDIC within 2 LSB of atan2, a shift-subtract divider and one shared multiplier, four coefficient sets held in the loop state RAM, phase and power lock detectors and the states IDLE, WAIT, PULL_IN, TRACK and LOST.
- START, STOP and CONFIG acting at their sample count, with one outstanding command per channel and lateness judged where the correlator reads the channel's control rows, which it reads as one against every command.
- A 64-entry report FIFO with drop counting, and measurement sets at a programmed TIC guarded by a sequence lock and a written vector.

Measured results of the bank, each with the make target that measured it:

| figure | measured | target | make target |
|---|---|---|---|
| reports, NCO word pairs and measurement sets equal to the bit-exact model | every one, 0 mismatches in trk_single (180,073 checks), trk_multi (169,818), trk_edges (106,828), trk_regs (19,885), trk_late (7,188) and trk_traffic (36,535) | the RTL matches the model exactly | `make test-trk_single`, `make test-trk_multi`, `make test-trk_edges`, `make test-trk_regs`, `make test-trk_late`, `make test-trk_traffic` |
| the same in the error, limit and reset tests | every one, 0 mismatches in trk_err_cmd (28,944 checks), trk_err_window (25,800), trk_err_overrun (12,404), trk_err_fifo (33,300), trk_err_sat (191,821), trk_err_seq (16,726) and trk_err_reset (21,194) | the RTL matches the model exactly | `make test-trk_err_cmd` and the other six |
| the same in the tests of the cases the other tests leave open and the coverage tests | every one, 0 mismatches in trk_gap_ovr_snap, trk_gap_tic_lanes, trk_gap_win_cmd, trk_gap_tic_limits, trk_gap_drop, trk_gap_coef_wait, trk_gap_lost_cmd, trk_gap_stale_cmd, trk_gap_ovr_write, trk_gap_held_cmd, trk_gap_held_tic, trk_cov_limits, trk_cov_tic, trk_cov_interlock and trk_cov_ovr_read | the RTL matches the model exactly | `make test-trk_gap_ovr_snap` and the other fourteen |
| the same in the short runs of the performance scenarios, one sample per cycle | every one, 0 mismatches in trk_perf_pullin (85,457 checks, 300 ms), trk_perf_steady (85,617, 300 ms), trk_perf_fxp (84,957, 300 ms), trk_perf_dyn (85,107, 300 ms) and trk_perf_lost (67,601, 240 ms) | the RTL matches the model exactly | `make test-trk_perf_pullin` and the other four |
| 48 channels on 32 signals, every channel in TRACK | all 48 in TRACK by 100 ms in the model, the RTL equal to the model throughout (eased lock test, see the known issues) | | `make test-trk_multi` |
| worst correlator cycles of one block (LOAD.BLOCK), 48 running channels | 7,680 with every epoch and a TIC in one block, 7,679 and 7,716 with every epoch in one block and the TIC in lane 14 and in lane 15 | under 8,192 | `make test-trk_err_seq`, `make test-trk_gap_tic_lanes` |
| worst loop engine cycles of one update (LOAD.UPDATE) | 99 | at most 128 | `make test-trk_multi` |
| CORDIC against atan2 at full scale, 65,536 angles | within 2 LSB (worst 0.63 LSB) | 2 LSB | `make test-trk_cordic_2lsb` |
| one channel at 45 dB-Hz with 100 Hz and 0.2 chip handover errors, example 1 ms sets | TRACK reached (model at 160 ms), the RTL equal to the model throughout | | `make test-trk_single` |
| pull-in at 40 dB-Hz from handover errors within 250 Hz and 0.5 chip, 100 trials (seeds 7101 to 7200), model | 95 of 100 in TRACK within 500 ms with the carrier within 25 Hz of the truth, median 157 ms, worst 387 ms. The other 5 entered TRACK more than 25 Hz off the truth. | at least 95% | `make accept-trk-pullin` |
| steady state at 35 dB-Hz over 2 s after the first TRACK, 24 trials (seeds 7201 to 7224), 8 of them at zero Doppler, model | RMS code error 0.0633 chip (0.0513 at zero Doppler, worst trial 0.1405), RMS carrier phase error 18.85 deg (18.54 deg, worst trial 36.70 deg), 3 trials not in TRACK within 1.5 s | at most 0.05 chip and 10 deg | `make accept-trk-steady` |
| fixed-point loss, bit-exact against double-precision model on the same samples, steady-state scenario, 24 trials (seeds 7301 to 7324) | RMS code error ratio 0.809 (0.0473 against 0.0585 chip), RMS carrier phase error ratio 0.724 (8.84 against 12.21 deg), over the 19 trials with both models in TRACK within 3 s | at most 1.10 | `make accept-trk-loss` |
| dynamics at 40 dB-Hz and 1 g (51.53 Hz/s), 20 trials (seeds 7401 to 7420), model | TRACK held for 3 s after the first TRACK in 15 of 20 trials. In the other 5 the channel left TRACK. | every trial | `make accept-trk-dyn` |
| loss of signal, 35 to 50 dB-Hz, signal off 300 ms after the first TRACK, 20 trials (seeds 7501 to 7520), model | LOST (WEAK) in every trial, at most 136.1 ms after the stop, none before it | within 239 ms (interface datasheet, 4.3) | `make accept-trk-lost` |
| LOST while a 35 dB-Hz signal is present, steady-state trials, model | 0 of 24 | never | `make accept-trk-steady` |
| double-precision correlator sums against NumPy, 13 integrations | largest difference 1.5e-7 | | `make test-trk_numpy` |
| standard cells of the bank, SRAM macros excluded, with 136 integrated clock gates | 29,590 | under 30,000 | `make synth-trk` |
| worst slow-corner setup slack at 65.472 MHz, netlist before placement | +4.29 ns | no negative slack | `make synth-trk` |
| deliberate test bugs (mutants) of the bank | 32 of 34 killed, 2 proved equivalent (T18 by eqy, T31 by a SymbiYosys miter of the loop sequencer), none waived, none open | every row killed or proved, at most two waived | `make mutants-trk` |
| RTL line and branch coverage over the 33 top-level tests, after listed exclusions | 100% (472 of 472) and 100% (692 of 692), 99.2% and 99.4% before | 90% | `make coverage-trk` |
| cover points of the bank | 46 of 46 hit | every point hit | `make coverage-trk` |
| block buffer never writes the half being read, and flags an overrun instead | proved by k-induction (depth 4) at 4 channels with blocks of 1 and 4 words and at 48 channels and 128 words, whole bank with free ports | SymbiYosys proof at reduced size | `make formal-trk-buf` |
| one user of each of the five RAM ports in any cycle | proved by k-induction (depth 4) at the same sizes | SymbiYosys proof at reduced size | `make formal-trk-buf` |
| every integration handed to the loop engine yields exactly one report, in order, or a counted drop | proved by k-induction (depth 10) at 4 channels and report FIFO depths 4 and 64, loop engine and registers with a free correlator | SymbiYosys proof at reduced size | `make formal-trk-flow` |
| a START_DONE, STOP_DONE or LATE whose channel is not in its command's state is dropped at once, with no status change, report or error | proved by k-induction (depth 10) at 4 channels and report FIFO depths 4 and 64, loop engine and registers with a free correlator | SymbiYosys proof at reduced size | `make formal-trk-flow` |
| update rule: no control row read of a channel with an integration offered or under update | proved by k-induction (depth 8) at 4 channels, loop engine with free neighbours | SymbiYosys proof at reduced size | `make formal-trk-flow` |
| control rows read as one: no command of a channel taken in the cycle of a row grant of that channel or between its row 0 and row 2 grants | proved by k-induction (depth 8) at 4 channels, loop engine with free neighbours | SymbiYosys proof at reduced size | `make formal-trk-flow` |
| a slot held at the interlock while its channel is stopped reads nothing, and no snapshot goes to a channel that is not running at the TIC | 0 mismatches in trk_gap_held_cmd (166,991 checks) and trk_gap_held_tic (81,999) | interface datasheet 7.1, design specification 3.1 | `make test-trk_gap_held_cmd`, `make test-trk_gap_held_tic` |
| layout of the reworked bank (commit 7a51d2c, see the known issues): die and core area | 1.984 mm2 (2,480 x 800 um) and 1.845 mm2 | | `make pnr-trk` |
| the same layout: utilization, cells and macros over core | 56.0% | | `make pnr-trk` |
| the same layout: standard cells after layout, macros, fill and decap apart, and hold repair cells among them | 39,329 and 5,908 | | `make pnr-trk` |
| the same layout: cells of its own synthesis | 29,590 | under 30,000 | `make pnr-trk` |
| the same layout: nets routed, router DRC violations | 39,589 of 39,589, 0 | every net routed, no violation | `make pnr-trk` |
| the same layout: worst setup slack, slow and fast corner, clock uncertainty 0.3 ns | +0.494 ns, +4.349 ns | no negative slack | `make pnr-trk` |
| the same layout: worst hold slack, slow and fast corner, clock uncertainty 0.3 ns | +0.575 ns, +0.061 ns | no negative slack | `make pnr-trk` |
| synthesized netlist of that layout started from X | pready and irq low in reset, pready, pslverr and irq known in every cycle after the release, ID read in the first cycle allowed, every register at its header reset value (4,919 checks) | every control output known after reset | `make pnr-trk` (`make test-gl_trk_reset_x`) |
| synthesized netlist of that layout, one channel at 45 dB-Hz from START over 13 ms, seed 101 | 13 reports, 5 measurement sets and all CHAN_STATUS and CMD_ERR words equal to the model (1,947 checks, 374 s in Icarus) | the netlist passes one top-level test | `make pnr-trk` (`make test-gl_trk_single`) |

The performance figures are those of the bit-exact model. They carry over to the RTL as far as the short runs above, in which the RTL matched the model bit for bit.

The cells per unit from `make synth-trk` are listed below: before and after the second area rework, in release 1.4 before this rework, with the clock gates of the synthesis script alone on that RTL, and now. The coefficient sets moved from the registers unit into rows of the loop state RAM in the second rework. In this rework the loop engine's multiplier runs over four cycles on a 17 x 5 array and its CORDIC on one shifter and adder over two cycles, which makes an update 99 cycles, and the registers unit became one module.

| unit | before | after | 1.4 | clock gates | now |
|---|---|---|---|---|---|
| correlator slot control, TIC, snapshot, queue and code generators (ga_trk_corr and its modules outside the lanes) | 12,474 | 7,794 | 8,175 | 6,038 | 5,410 |
| correlator lanes (ga_trk_corr_lanes and ga_trk_lane_*) | 15,947 | 13,493 | 12,146 | 11,852 | 10,175 |
| loop engine (ga_trk_loop and its modules) | 14,836 | 13,975 | 13,929 | 12,586 | 10,886 |
| registers (ga_trk_regs) | 8,744 | 4,340 | 4,314 | 3,125 | 2,810 |
| block buffer, reset synchronizer, RAM wrappers | 674 | 674 | 674 | 309 | 309 |
| total | 52,675 | 40,276 | 39,238 | 33,910 | 29,590 |

The first complete RTL of the bank synthesized to 80,373 cells.

The bank's layout (syn/trk/config.mk, syn/trk/constraint.sdc, syn/trk/macro_rows.tcl) uses the floorplan, power grid and SRAM input placement of the acquisition engine. The block buffer, channel state and control row RAMs form the upper macro row, and the loop state and report RAMs the lower row, which ends at the right core edge. Placement puts the APB pins on the right edge, so the report RAM, whose read data reach prdata in the cycle of the read, sits near them. The SDC (syn/trk/constraint.sdc) and the hold repair are those of the acquisition engine, with the same 0.3 ns of clock uncertainty for setup and hold.

## Known issues

Each line names an open item and its reason.

- The agreement, loss and sweep runs are outside CI (about 4, 15 and 1 minutes on 8 cores). CI runs their subsets `top_agree_ci` and `top_loss_ci`, which check bit-exactness but do not judge the figures.
- The loss run drives one port sample per cycle instead of one in four to halve its simulation time. The port samples, and so both chains' inputs, are the same as at the nominal rate.
- The RTL check of the noiseless correlation peak against the direct time-domain sum uses a bound carried over from the transform error bound by argument, not by proof, and about 100 times the error seen.
- The flow's KLayout DRC and LVS were not run on the acquisition engine's layout.
- `make pnr` does not judge antennas. After the flow's antenna repair loop the router's antenna check reports no violation in either layout of this release.
- The acquisition engine's layout holds 40,362 standard cells against 29,355 at synthesis, of which 6,976 are hold repair cells and most of the rest are buffers and tie cells. The limit of 30,000 is judged on the synthesized netlist (`make synth-acq`).
- The acquisition engine's APB path from paddr to pslverr has the least setup slack after layout (+0.224 ns at the slow corner). It runs through five hold delay cells (3.2 ns), which the hold repair put on paddr and the register decode for the hold paths from paddr into the register flops. Registering prdata and pslverr would add a wait state that the interface does not allow on most reads.
- The cells that syn/macro_inputs.tcl moves must drive one SRAM pin and nothing else. The enable flops of the capture RAM also drive the read and write enable gates of the wrapper, so they stay where placement puts them, and so does a flop behind a buffer that placement inserted (the capture RAM address). Their nets are the long ones left at the macro.
- The four-instance cold-start sweep takes about 90 s and runs only in `make test-long`. CI runs the same eight jobs on one instance.
- A detection at THRESH 255 (ratio 15.94) is reached only with accumulator words written through the backdoor (`make test-top_thresh_edge`), because no C/A signal in the tests gives a first-to-second peak ratio that large.
- The code spectrum clip cannot be reached through a job. The bit-exact code program of all 1,024 G2 states never clips, and its largest stored component is 1,711 of 2,047 (`make test-model_code_clip`). It is reached only in the transform testbench with chip sequences driven on the code stream (`make test-fft_code_clip`), on real components only.
- The P10 shift of 3 is reached only in the transform testbench with crafted replay points (`make test-fft_p10_shift`). Whether any capture and carrier word gives it at the top level was not searched.
- The job order proof tracks one job by its PRN label and checks the status of each result. The other job and result fields, the interrupt and a reset in mid-traffic are checked in simulation only. Its covers run at queue depth 2 and FIFO depth 4 only, because a full FIFO at product size needs 16 jobs from reset.
- The job order invariants name internal registers of ga_regs and ga_seq, so an RTL change there leaves the proof failing until they are updated.
- A result first offered on the cycle an abort acts is simulated only for a NO_CAPTURE job (`make test-top_abort_take`). The same case with an OK result is covered by the formal proof only.
- The mutant miter of the transform engine covers changes in ga_fft.v only, and it replaces the bank SRAMs and the complex multiplier by free outputs shared by both copies. That cut rests on a written argument, not on a proof.
- The gate-level tests run without the specify blocks of the cell and macro models, so they check function and reset from X, not timing. The single-bin job takes about 7 minutes in Icarus, so `make gl` is outside CI. Its job does not detect at 45 dB-Hz and 1 ms, so it checks bit-exactness against the model, not acquisition. The assertions of the Verilator testbench do not run on the netlist.
- Verilator counts 627 line points in the RTL, 389 of them in the two generated tables, so the line figure weighs the tables heavily. Coverage exclusions are matched by line number and must be checked after every RTL edit (a stale one fails the target).
- The invariants that close the bank proof encode the current pipeline schedule of the transform engine, so a retimed engine makes the proof undecided (a failure) until they are updated.
- The specification says a job without a usable capture ends at once with NO_CAPTURE but gives no cycle figure. `make test-top_abort_units` sees the result written 4 cycles after the push, and the tests allow up to 1,000 cycles.
- RES_* reads reach the 4-wait-state limit of the specification when they meet a result write and a job take, which leaves no margin.
- The bank meets its limit of 30,000 cells with 410 to spare (29,590, `make synth-trk`). Of the 9,648 cells removed since release 1.4, 5,328 come from the clock gates that syn/trk/synth_gate.tcl has the synthesis insert, and the rest from the RTL rework. The clock gates exist only in the netlist: the Verilator tests, proofs and mutants run the RTL with its enables, the gate-level tests of `make gl-trk` are the only simulation of the gated netlist, and they run without timing, so the enable timing of the gates is judged by the layout's timing checks alone. The script wraps the flow's flop mapping and depends on the flow calling dfflibmap once, which the flow version in use does.
- The layout of the reworked bank was made from commit 7a51d2c, whose correlator front differs from this release only in the comparison that ends a block (all ones against the count of the last word), which is the same logic at 128 words per block. It passed every criterion of `make pnr-trk` and the cell limit of its own synthesis. Its gate-level tests on the layout's own netlist passed (gl_trk_reset_x with 4,919 checks, gl_trk_single with 1,947 checks in 374 s). The flow's KLayout DRC and LVS were not run. The least hold slack is +0.061 ns at the fast corner.
- `make pnr` now also judges the cell limit of each layout's own synthesis and runs the gate-level tests on that netlist. `make pnr-acq` was not run again after that change. The acquisition engine's RTL, configuration and SDC are unchanged since its last layout, whose figures are given above, and `make synth-acq` gives 29,355 cells.
- The registers unit was merged into one module of 1,077 lines in rtl/trk/ga_trk_regs.v, over the house limit of about 600 lines of logic per file. Kept as five modules it synthesizes to 311 cells more, because the flow synthesizes each module on its own, and that would leave 99 cells of margin.
- An update of the loop engine now takes up to 99 cycles (LOAD.UPDATE, `make test-trk_multi`), against 75 before the rework and at most 128 allowed. A command can wait behind an update that long, and the earlier probe of the 200-cycle take bound of interface datasheet 5.1 (worst take 64 cycles) was not repeated on this RTL.
- The performance runs of the tracking bank miss two of their five figures with the example sets (`make accept-trk`): the steady-state carrier phase error is 18.85 deg against 10 deg and the code error 0.0633 chip against 0.05 chip, with 3 of 24 trials not in TRACK within 1.5 s, and TRACK is left in 5 of 20 dynamics trials. The pull-in (95 of 100), fixed-point loss and loss-of-signal figures are met.
- The 1 ms sets were retuned twice within the loop design formulas of doc/trk_design.rst section 7. The first sets had a four-quadrant FLL, which the navigation bit edges kick by about 13 Hz, and a third-order PLL and second-order FLL in PULL_IN, whose rate integrator winds up during pull-in and makes the tracking PLL slip after TRACK is entered. With them 79 of 100 pull-in trials reached TRACK within 500 ms (`make accept-trk-pullin` before its false-lock check) and the steady-state carrier error was 38.1 deg (`make accept-trk-steady`). The first retune made the FLL two-quadrant and varied the PLL and FLL bandwidths, on copies of the harness with the sets overridden. It brought pull-in to about 95% but left the steady-state carrier error near 38 deg, so it was not kept. The sets of section 7 are the second retune. The 20 ms sets were not changed and are not measured.
- The 5 pull-in trials that fail are false locks about 500 Hz off the truth from handover errors above 210 Hz, where the two-quadrant FLL of 1 ms integrations has its limit of 250 Hz. The steady-state and dynamics misses come mostly from channels that leave TRACK for PULL_IN. At 35 dB-Hz and 1 ms the phase lock ratio of the lock detector is estimated at about 0.78 against COS_THR of 0.6, so noise or a transient after TRACK is entered can fail 50 consecutive tests, and the lock detector settings were not retuned.
- The performance runs use the 1 ms sets only, one channel and one signal per trial, noise at the quantizer threshold and a Doppler rate constant from the first sample. The fixed-point loss figure is taken over the trials in which both models reach TRACK within 3 s (19 of 24), because the double-precision model's pull-in differs. The short top-level runs of the scenarios check bit-exactness for 240 ms to 300 ms and do not judge the figures, so the figures carry over to the RTL only as far as those runs.
- In the error tests a CMD refused with pslverr is counted as a CMD_BUSY refusal from its timing alone, and for channel 47 no command is written between a block handover and the read of its rows with its sample in the block just handed over, because the model always judges it against the later block. The comparison of trk_err_overrun is exact only when every entry pending at the overrun is an integration, which is how that test is built, and trk_gap_ovr_write gives the model the entries that the bank took instead. The saturated accumulator case uses a noiseless 95 dB-Hz signal, because constant input cannot reach the limit.
- trk_gap_ovr_write reaches an entry withdrawn by an overrun at 33 planned points, but only for the entries of one block pattern and one seed. The drop of a START_DONE, STOP_DONE or LATE out of its command's state is checked by ga_trk_loop_seq_sva in simulation, where trk_gap_lost_cmd and trk_gap_stale_cmd reach it (27 hits, 13 of them in WAIT, `make coverage-trk`), and proved by the report flow harness at 4 channels (`make formal-trk-flow`).
- trk_gap_stale_cmd gives the model the START after the block of the old command's entry, because the model processes a block at once. The drop of that entry in WAIT is therefore judged at the top level by the test's own checks (CHAN_STATUS after the take, one PULL_IN report at the START's sample, no IDLE report, no CMD_ERR bit) and in the model by its unit test (`make test-trk_model`). Its third case, a STOP or CONFIG too late whose next slot is held by the INT, counts STARTs taken before the held slot gave up, but on this RTL none is, because a START can only be taken once the update has made the channel LOST. The write placements of trk_gap_stale_cmd and trk_gap_lost_cmd are fixed offsets, and those of trk_gap_held_cmd and trk_cov_interlock are measured on the run's own seed, so a retimed RTL makes these tests fail on their placement counts until the offsets are updated.
- A slot reads its three control rows as one against commands, which ga_trk_loop_sva and the update rule proof check. For a START this is also ensured by the slot's live test, because a START is taken only for a stopped channel, whose slot asks for no row. A STOP or CONFIG of a running channel writes only rows 1 and 2, and one that is in time has no effect in the block whose slot reads the rows, so reports and NCO words do not change if the rows are read around its take. trk_cov_interlock sweeps a STOP and a CONFIG over the row reads of a running channel, and a fault there is caught by the checkers alone, not by the comparison with the model. Mutants T61 and T62 are killed by those checkers. That rows 1 and 2 follow row 0 in the next two cycles is checked in simulation only, because the update rule proof leaves the correlator free.
- trk_gap_held_cmd reaches the in-time outcome only with its control write, whose sample lies in the block after the held one. Every START with its sample in the held block comes out too late, because it can only be taken once the update has made the channel LOST, when the held slot has already given up. The model replays each such START both ways, so either outcome would be judged.
- A probe outside the suite swept STOP and CONFIG over the row reads of running channels, STARTs around the end of a held slot's update and CONFIGs of 48 running channels against the 200-cycle take bound (worst take 64 cycles), and found no fault. Its 48-channel run was not compared with the model, because its own placement put commands where either outcome is allowed, and an overrun or a CTRL.ENABLE clear between the row 0 and row 2 grants was not run.
- A command still waiting for the loop engine at an overrun is taken after the LOST sweep, in the halted bank. A START then leaves its channel in WAIT with the command outstanding until CTRL.ENABLE is cleared, and a STOP turns a LOST (OVERRUN) channel IDLE. Interface datasheet 5.6 does not say what becomes of such a command. This was found by reading the RTL and was not simulated.
- The update of the reworked loop engine is longer, so the first dropped prompt report of the long report flow cover comes at step 201 instead of 163. The task now checks steps 190 to 210 only, with a limit of 1,800 s. In a run beside a layout it reached its last cover at step 201 after 27 minutes, close to that limit, so this task sets the time of `make formal-trk-flow` and of CI. The buffer proof covers of the fast and early tasks leave the samples after their start to the solver, because their fixed sample pattern no longer met the reworked correlator schedule.
- trk_multi eases the phase lock test (COS_THR 100 and a pull-in LOCK_N of 5) so that all 48 channels reach TRACK in its run time, and its second channels on the same signals use 1 ms integrations only. With the example sets several channels took up to 600 ms or did not reach TRACK, in line with the steady-state miss above.
- trk_traffic checks each register write under traffic against every placement that interface datasheet 3.4 allows, and trk_gap_win_cmd issues commands inside IF_WORD windows and a START within 200 cycles of an IF_WORD or SPACING write, which the model replays with either value. The bank took the value in write order every time, so the other outcome that the datasheet allows was never exercised. Commands inside RPT_EN and TIC_HI windows are not issued, a TIC arm and a COEF write to an unused set are applied where the model puts them, and the update-rule check is paused inside a window.
- The correlator's snapshot is exact for code words below 2^30 and the lanes need the upper half of the code word at or below 4,369. The code word range of the interface datasheet keeps both. The correlator's checker reads internal signals of the lanes, so a rework of the lanes must update its bind.
- LOAD.BLOCK with every epoch and the TIC in one block exceeds the design estimate of 7,664 cycles (doc/trk_design.rst section 8), which leaves out the snapshot accesses: 7,645 in `make test-trk_gap_tic_lanes` and up to 7,765 on eleven further seeds of the same test run outside the suite. Every figure is under the 8,192 of one block.
- The tracking bank proofs leave parts to simulation. The buffer and RAM port proof models the whole bank with free ports but applies reset in the first cycle only, and its covers run on fixed APB and sample traces at 4 channels and one word per block, because a free search did not reach them. The report proof replaces the correlator by free inputs, so the order in which the correlator makes its entries rests on ga_trk_corr_sva in simulation, and it cuts the RAM read data, so the report words read over RPT_LO and RPT_HI rest on ga_trk_regs_sva. The update rule is proved for integrations, and for START_DONE, STOP_DONE, LATE and commands it is checked in simulation only. Both flow proofs run at 4 channels, their covers in a narrowed environment, and DROP_COUNT saturation is never covered. The invariants of all three name internal registers, so an RTL change in those units leaves a proof failing until they are updated.
- For the buffer and control RAMs, whose ports are shared through an arbiter, the proof shows that one request is served in a cycle. Both units do request in one cycle there, as the covers show. The other three RAMs never see two requests in one cycle.
- Several cover points of the bank are thin: c_reset_running has 1 hit, c_cmd_state 2, c_cmd_take_at_row0 3 (trk_cov_interlock and trk_gap_stale_cmd), and c_tic_arm_at_copy and c_tic_skipped rest on timing sweeps of trk_cov_tic alone, so a retimed RTL can lose them (the target then fails). The checker cover c_saturate of the lane accumulators (the early in-phase sum at its limit) is never hit, because it needs the early replica held on the code edge, and it is listed but not judged. Two coverage exclusions rest on reasoning, not proof: the two LOAD counters held at their maximum.
- The gate-level test of the bank keeps its channel in PULL_IN over 13 ms at one sample per cycle. TRACK, LOST, commands other than START, windows, writes under traffic, overrun and a full FIFO are not run on the netlist. The netlist it simulates holds the clock gates of the synthesis script, and the run shows that no zero-delay race between gated and ungated flops changes a result in that test.
- The tracking model prints a warning when a sample and a CMD write land in the same cycle, because the testbench passes the count of the last sample before that cycle (interface datasheet 5.5) while the model has already taken that cycle's sample. The results are unaffected.
- `.ci/run` on a clean clone with an empty HOME (commit 33cdb3e, only documents changed after it) passed in 83 minutes on 8 cores beside a layout run: lint, elab, all 79 registered tests, coverage and formal of both blocks, and the tracking bank's mutants (32 of 34 killed, 2 proved). That is well over the half hour that CI aims at, and the long report flow cover alone takes about 26 minutes of it. Run alone it is expected to be shorter, which was not measured. The acquisition engine's mutant rows run outside CI (`make mutants-acq`), because the engine's RTL has not changed since release 1.0, and they were not run for this release.
- The tracking mutant rows T60 to T63 were written by hand, while the requirements have mutant lines drawn by a script. They put back the old drop rule of the loop engine and the three parts of the interlock change. dv/mutants/run_one counts a row as killed on any FAIL line of its test, so a simulator crash would count as a kill, and it has no wall-clock limit. Every KILLED log of the tracking rows was read after a run of this release and holds a TB FAIL line or an assertion message.
