# =============================================================================
# ga_fft_equiv.sby : k-induction proof that a mutated ga_fft equals the product
# =============================================================================

# dv/mutants/prove_equiv fills gold/ with the product sources, gate/ with the
# mutated ga_fft.v renamed ga_fft_gate, and proof/ with the files below. The
# bank invariants bound into the product make its state space inductive, and
# they hold the stage position below the word width.
[options]
mode prove
depth 4
timeout 600

# yices did not finish the induction step in a minute, bitwuzla takes seconds.
[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ga_fft_equiv ga_sram_1p_free.sv ga_fft_cmul_free.sv ga_fft_twiddle.v ga_fft_tw.v ga_fft_bfp.v ga_fft_dp.v ga_fft.v ga_fft_gate.v ga_fft_bank_prop.sv ga_fft_equiv.sv
prep -top ga_fft_equiv
flatten
# The twiddle table becomes logic, because a ROM left as a memory would have
# free contents in the induction step.
memory_map -rom-only
opt_clean

[files]
gold/include/ga_defs.vh
gold/fft/ga_fft_twiddle.v
gold/fft/ga_fft_tw.v
gold/fft/ga_fft_bfp.v
gold/fft/ga_fft_dp.v
gold/fft/ga_fft.v
gate/ga_fft_gate.v
proof/ga_fft_bank_prop.sv
proof/ga_sram_1p_free.sv
proof/ga_fft_cmul_free.sv
proof/ga_fft_equiv.sv
