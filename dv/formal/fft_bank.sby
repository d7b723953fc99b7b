# =============================================================================
# fft_bank.sby : FFT bank exclusivity proof and reachability covers
# =============================================================================

# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
# prove_nN is the k-induction proof at N points. corr_nN and code_nN cover
# every pass of one program from reset, stream_nN covers gaps and an abort.
[tasks]
prove_n8     prove n8
prove_n16    prove n16
prove_n32    prove n32
prove_n2048  prove n2048
corr_n8      cover n8 corr program_n8
corr_n16     cover n16 corr program_n16
corr_n32     cover n32 corr program_n32
code_n8      cover n8 code program_n8
code_n16     cover n16 code program_n16
code_n32     cover n32 code program_n32
stream_n8    cover n8 stream
stream_n16   cover n16 stream
stream_n32   cover n32 stream

[options]
prove: mode prove
prove: depth 4
cover: mode cover
program_n8: depth 120
program_n16: depth 200
program_n32: depth 320
stream: depth 60
timeout 300

[engines]
smtbmc yices

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
[script]
--pycode-begin--
log2n   = {"n8": 3, "n16": 4, "n32": 5, "n2048": 11}
size    = [log2n[tag] for tag in sorted(tags) if tag in log2n][0]
defines = "".join(" -D GA_COVER_" + tag.upper() for tag in ("corr", "code", "stream") if tag in tags)
sources = ("ga_sram_1p.v ga_fft_twiddle.v ga_fft_tw.v ga_fft_cmul.v ga_fft_bfp.v ga_fft_dp.v "
           "ga_fft.v ga_fft_bank_prop.sv ga_fft_formal.sv")
output(f"read_slang -I . -G LOG2N={size}{defines} --top ga_fft_formal {sources}")
--pycode-end--
prep -top ga_fft_formal
flatten
opt_clean

[files]
../../rtl/include/ga_defs.vh
../../rtl/lib/ga_sram_1p.v
../../rtl/fft/ga_fft_twiddle.v
../../rtl/fft/ga_fft_tw.v
../../rtl/fft/ga_fft_cmul.v
../../rtl/fft/ga_fft_bfp.v
../../rtl/fft/ga_fft_dp.v
../../rtl/fft/ga_fft.v
ga_fft_bank_prop.sv
ga_fft_formal.sv
