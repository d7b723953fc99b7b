# =============================================================================
# report_flow.sby : reports of integrations through the loop engine and FIFO
# =============================================================================

# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
# prove_cCfF is the k-induction proof at C channels and a report FIFO of F
# entries. cover_short reaches entries dropped at handover, cover_long whole
# updates and a full FIFO.
[tasks]
prove_c4f4        prove c4f4
prove_c4f64       prove c4f64
cover_short_c4f4  cover short c4f4
cover_long_c4f4   cover long c4f4

[options]
prove: mode prove
prove: depth 10
cover: mode cover
short: depth 40
long: depth 210
# Long runs check from step 190 only, because the checks below it take
# most of the time and the first prompt report is dropped at step 201.
long: skip 190
~long: timeout 300
long: timeout 1800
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
sizes = {"c4f4": (4, 4), "c4f64": (4, 64)}
channels, fifo = [sizes[tag] for tag in sorted(tags) if tag in sizes][0]
sources = " ".join(["ga_trk_loop_status.v", "ga_trk_loop_seq.v", "ga_trk_loop_ctl.v",
                    "ga_trk_loop_disc.v", "ga_trk_loop_cordic.v", "ga_trk_loop_div.v",
                    "ga_trk_loop_mac.v", "ga_trk_loop_ucode.v", "ga_trk_loop_path.v",
                    "ga_trk_loop_coef.v", "ga_trk_loop.v",
                    "ga_trk_regs.v",
                    "report_flow_prop.sv", "report_flow_formal.sv"])
defines = ""
if "cover" in tags:
    defines += " -D REPORT_COVER_QUIET"
if "long" in tags:
    defines += " -D REPORT_COVER_LONG"
output(f"read_slang -I .{defines} -G CHANNELS={channels} -G FIFO_DEPTH={fifo} "
       f"--top report_flow_formal {sources}")
--pycode-end--
prep -top report_flow_formal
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
../../../rtl/trk/ga_trk_regs.v
report_flow_prop.sv
report_flow_formal.sv
