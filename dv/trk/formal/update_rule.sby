# =============================================================================
# update_rule.sby : control row interlock of the loop engine
# =============================================================================

# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
# prove_c4 is the k-induction proof at 4 channels, cover_c4 reaches a held
# read, a whole update and the read that follows it, a command held by a
# slot's rows and a command taken as its slot asks for row 0.
[tasks]
prove_c4   prove c4
cover_c4   cover c4

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 170
cover: skip 100
timeout 300
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
# lost and flip, the outcome of the lock test, are free in every cycle, so
# the loop arithmetic drops out of the model.
[script]
--pycode-begin--
channels = 4
sources = " ".join(["ga_trk_loop_status.v", "ga_trk_loop_seq.v", "ga_trk_loop_ctl.v",
                    "ga_trk_loop_disc.v", "ga_trk_loop_cordic.v", "ga_trk_loop_div.v",
                    "ga_trk_loop_mac.v", "ga_trk_loop_ucode.v", "ga_trk_loop_path.v",
                    "ga_trk_loop_coef.v", "ga_trk_loop.v",
                    "update_rule_prop.sv", "update_rule_formal.sv"])
quiet = " -D UPDATE_COVER_QUIET" if "cover" in tags else ""
output(f"read_slang -I .{quiet} -G CHANNELS={channels} --top update_rule_formal {sources}")
--pycode-end--
prep -top update_rule_formal
flatten
cutpoint w:u_loop.u_path.lost_q w:u_loop.u_path.flip_q
opt_clean

[files]
../../../rtl/include/ga_trk_defs.vh
../../../rtl/trk/ga_trk_loop_status.v
../../../rtl/trk/ga_trk_loop_seq.v
../../../rtl/trk/ga_trk_loop_ctl.v
../../../rtl/trk/ga_trk_loop_disc.v
../../../rtl/trk/ga_trk_loop_cordic.v
../../../rtl/trk/ga_trk_loop_div.v
../../../rtl/trk/ga_trk_loop_mac.v
../../../rtl/trk/ga_trk_loop_ucode.v
../../../rtl/trk/ga_trk_loop_path.v
../../../rtl/trk/ga_trk_loop_coef.v
../../../rtl/trk/ga_trk_loop.v
update_rule_prop.sv
update_rule_formal.sv
