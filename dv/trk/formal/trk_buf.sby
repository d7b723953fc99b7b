# =============================================================================
# trk_buf.sby : tracking bank buffer halves and RAM port proofs with covers
# =============================================================================

# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
# prove_cCwW is the k-induction proof with C channels and blocks of W words.
# The cover tasks run the fixed traces of ga_trk_buf_formal.sv at 4 channels
# and one word per block.
[tasks]
prove_c4w1       prove c4w1
prove_c4w4       prove c4w4
prove_c48w128    prove c48w128
cover_fast_c4w1  cover fast c4w1
cover_early_c4w1 cover early c4w1
cover_paced_c4w1 cover paced c4w1

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: vcd off
fast: depth 110
early: depth 100
paced: depth 130
~early: timeout 300
early: timeout 900

[engines]
smtbmc yices

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
[script]
--pycode-begin--
sizes   = {"c4w1": (4, 1), "c4w4": (4, 4), "c48w128": (48, 128)}
scripts = {"fast": 1, "paced": 2, "early": 3}
channels, words = [sizes[tag] for tag in sorted(tags) if tag in sizes][0]
script  = ([scripts[tag] for tag in sorted(tags) if tag in scripts] + [0])[0]
rtl     = [line.split("/")[-1] for line in open("../../../rtl/ga_trk.f").read().split()
           if line.endswith(".v")]
sources = " ".join(rtl) + " ga_trk_buf_prop.sv ga_trk_ram_prop.sv ga_trk_buf_formal.sv"
output(f"read_slang -I . -G CHANNELS={channels} -G BLOCK_WORDS={words} -G SCRIPT={script} "
       f"--top ga_trk_buf_formal {sources}")
--pycode-end--
prep -top ga_trk_buf_formal
flatten
opt_clean

[files]
../../../rtl/include/ga_trk_defs.vh
--pycode-begin--
for line in open("../../../rtl/ga_trk.f").read().split():
    if line.endswith(".v"):
        output("../../../" + line)
--pycode-end--
ga_trk_buf_prop.sv
ga_trk_ram_prop.sv
ga_trk_buf_formal.sv
