# =============================================================================
# job_order.sby : job order, counts and abort bound proof with covers
# =============================================================================

# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
# prove_qQrR is the k-induction proof with a queue of Q jobs and a result FIFO
# of R results, cover_qQrR reaches the full, abort and read states from reset.
[tasks]
prove_q2r4   prove q2r4
prove_q4r8   prove q4r8
prove_q8r16  prove q8r16
cover_q2r4   cover q2r4

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 30
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
[script]
--pycode-begin--
sizes   = {"q2r4": (2, 4, 4), "q4r8": (4, 8, 8), "q8r16": (8, 16, 16)}
queue, result, credit = [sizes[tag] for tag in sorted(tags) if tag in sizes][0]
sources = "ga_sram_1p.v ga_regs.v ga_seq.v ga_job_order_prop.sv ga_seq_formal.sv"
output(f"read_slang -I . -G QUEUE_DEPTH={queue} -G RESULT_DEPTH={result} -G CREDIT={credit} "
       f"--top ga_seq_formal {sources}")
--pycode-end--
prep -top ga_seq_formal
flatten
opt_clean

[files]
../../rtl/include/ga_defs.vh
../../rtl/lib/ga_sram_1p.v
../../rtl/seq/ga_regs.v
../../rtl/seq/ga_seq.v
ga_job_order_prop.sv
ga_seq_formal.sv
