# =============================================================================
# ga_trk_loop_seq_equiv.sby : k-induction proof that a mutated sequencer matches
# =============================================================================

# dv/mutants/prove_equiv fills gold/ with the product sources, gate/ with the
# mutated ga_trk_loop_seq.v renamed ga_trk_loop_seq_gate, and proof/ with the
# miter. Equal state at every register is inductive on its own.
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ga_trk_loop_seq_equiv ga_trk_loop_seq.v ga_trk_loop_seq_gate.v ga_trk_loop_seq_equiv.sv
prep -top ga_trk_loop_seq_equiv
flatten
opt_clean

[files]
gold/include/ga_trk_defs.vh
gold/trk/ga_trk_loop_seq.v
gate/ga_trk_loop_seq_gate.v
proof/ga_trk_loop_seq_equiv.sv
