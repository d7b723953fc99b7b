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

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, registers, jobs, results, errors, meeting rules |
| doc/design.rst | number formats, roundings, transform schedule, unit interfaces |
| doc/design_review.rst | review findings and the tests that cover them |
| sw/include/ga_acq_regs.h | register header for software |

## Use

| command | what it does |
|---|---|
| `make ci` | the per-landing checks: lint, elab, test and the enabled mutants |
| `make lint` | Verilator -Wall and slang on the shipped RTL |
| `make elab` | Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets |
| `make test` | every registered unit, model and top-level test on fixed seeds |
| `make mutants` | the enabled rows of dv/mutants/mutants.tsv, each on a copy of the RTL |
| `make synth` | OpenROAD flow synthesis on IHP SG13G2 and slow-corner timing of the netlist |

The test command of this repository is `make ci`. It needs Verilator 5,
Yosys with read_slang, slang, gcc and python3 with NumPy.
