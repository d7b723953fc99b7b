// =============================================================================
// ga_trk_model_dpi.svh : tracking model and signal generator imports
// =============================================================================

// Model of the bank at transaction level; exact = 1 bit-exact, 0 double precision
import "DPI-C" function chandle trk_model_new(input int exact);
import "DPI-C" function void    trk_model_free(input chandle m);
// An APB write that completed in the DUT. last_count is the fe_count of the
// last sample accepted before the cycle of the write, or -1 if none since
// the bank was enabled. Returns the expected pslverr (0 or 1).
import "DPI-C" function int     trk_model_write(input chandle m, input int addr,
                                                input int unsigned data,
                                                input longint last_count);
// A sample driven with fe_valid high; the model decides whether it is accepted
// (enabled and not halted), exactly as the DUT does.
import "DPI-C" function void    trk_model_sample(input chandle m, input int fe_i,
                                                 input int fe_q,
                                                 input longint unsigned count);
// Force a block buffer overrun at the next block completion (overrun tests only)
import "DPI-C" function void    trk_model_overrun(input chandle m);
// Overrun with queue entries pending: the next block to complete is processed
// with its loop engine entries held, and the block after it halts the bank.
// trk_model_overrun_cut then processes the first done held entries, drops the
// rest and makes the live channels LOST. Returns the number held, or -1 if no
// overrun is waiting for its cut.
import "DPI-C" function void    trk_model_overrun_hold(input chandle m);
import "DPI-C" function int     trk_model_overrun_cut(input chandle m, input int done);
// The entries held by trk_model_overrun_hold cut by a bank clear instead:
// the first done are processed, the rest dropped, and no overrun follows.
// Returns the number held, or -1 if none are held.
import "DPI-C" function int     trk_model_hold_cut(input chandle m, input int done);
// Held entries the DUT processed, from the INT updates it made and the
// snapshots it wrote: the prefix length for trk_model_overrun_cut and the
// type of the entry after it (-1 none), or -1 if no prefix fits.
import "DPI-C" function int     trk_model_overrun_prefix(input chandle m, input int ints,
                                                         input longint unsigned snaps,
                                                         output int next_type);
// Held entry i (0 first) while entries are held or wait for their cut: its
// queue entry type (trk_design.rst, 3.11) and channel (-1 for SET_DONE).
// 1 if there is such an entry.
import "DPI-C" function int     trk_model_held_entry(input chandle m, input int i,
                                                     output int entry_type,
                                                     output int chan);
// Next report made by the loop engine, in order, after RPT_EN and before the
// FIFO (the testbench applies the FIFO). 1 if there was one.
import "DPI-C" function int     trk_model_report_pop(input chandle m,
                                                     output longint unsigned report);
// Next control row 0 write (START or integration update): channel and words.
import "DPI-C" function int     trk_model_words_pop(input chandle m, output int chan,
                                                    output int unsigned carr,
                                                    output int unsigned code);
// Register writes while channels run. trk_model_save at a quiet point starts
// a record, trk_model_mark marks the next IF_WORD, RPT_EN, COEF or TIC_HI
// write as the one under test, and by the next quiet point the DUT's NCO
// word pairs, reports, CHAN_STATUS (channel -1 for CMD_ERR) and measurement
// set are handed over. trk_model_resolve replays every placement of the
// marked write that the interface datasheet allows, keeps the first that
// matches, and returns the number of matches.
import "DPI-C" function void    trk_model_save(input chandle m);
import "DPI-C" function void    trk_model_mark(input chandle m);
// The next CMD write is the one under test instead. It is placed at the write
// and, if at most one sample of the next block came before it, also before
// the last complete block, so a START with its sample there is in time or too late.
import "DPI-C" function void    trk_model_mark_cmd(input chandle m);
// The next CMD write is within 200 cycles of the marked write, so a START it
// issues may see the marked IF_WORD or COEF value or the one before it.
import "DPI-C" function void    trk_model_near(input chandle m);
import "DPI-C" function void    trk_model_seen_words(input chandle m, input int chan,
                                                     input int unsigned carr,
                                                     input int unsigned code);
import "DPI-C" function void    trk_model_seen_report(input chandle m,
                                                      input longint unsigned report);
import "DPI-C" function void    trk_model_seen_status(input chandle m, input int chan,
                                                      input int unsigned value);
import "DPI-C" function void    trk_model_seen_set(input chandle m, input int unsigned seq,
                                                   input longint unsigned written);
import "DPI-C" function void    trk_model_seen_set_word(input chandle m, input int chan,
                                                        input int word,
                                                        input int unsigned value);
import "DPI-C" function int     trk_model_resolve(input chandle m, output int tried,
                                                  output int matched);
import "DPI-C" function string  trk_model_timing_note(input chandle m);
// Next complete measurement set: SEQ after it (even) and the written vector.
// The set's window words stay readable with trk_model_set_word until the next pop.
import "DPI-C" function int     trk_model_set_pop(input chandle m, output int unsigned seq,
                                                  output longint unsigned written);
// Word w (0..7) of channel c of the last popped set, as an APB read of the
// window returns it right after the set completed (unwritten channels: zero
// except word 1 bits 18:16 = the channel's state at that time).
import "DPI-C" function int unsigned trk_model_set_word(input chandle m, input int chan,
                                                        input int word);
// CHAN_STATUS of a channel now (bits 8:0), CMD_ERR now, blocks processed so far.
import "DPI-C" function int unsigned trk_model_status(input chandle m, input int chan);
import "DPI-C" function int unsigned trk_model_cmd_err(input chandle m);
import "DPI-C" function int     trk_model_blocks(input chandle m);
// IRQ_STATUS causes the model keeps (SET, STATE, CMDERR, OVR; RPT and OVF
// depend on the FIFO, which the testbench applies)
import "DPI-C" function int unsigned trk_model_irq_status(input chandle m);
// Measurement state now, complete set or not: SEQ, written vector, and word w
// of channel c as a read of the window returns it
import "DPI-C" function int unsigned trk_model_seq(input chandle m);
import "DPI-C" function longint unsigned trk_model_written(input chandle m);
import "DPI-C" function int unsigned trk_model_window(input chandle m, input int chan,
                                                      input int word);
// GA_TRK_ID_VALUE of sw/include/ga_trk_regs.h
import "DPI-C" function int unsigned trk_sw_id();
// Next integration made (any mode), for cross-checks: channel, epoch and the six sums
// IE QE IP QP IL QL as reals (integers in the bit-exact mode).
import "DPI-C" function int     trk_model_int_pop(input chandle m, output int chan,
                                                  output int epoch, output real ie,
                                                  output real qe, output real ip,
                                                  output real qp, output real il,
                                                  output real ql);

// Signal generator: several signals at once, each with its own PRN, C/N0,
// Doppler, Doppler rate, code phase, carrier phase and navigation bits.
// Generator sample n = 0, 1, 2, ... is what trk_sig_next returns in turn; the
// testbench drives it with fe_count = count0 + n.
import "DPI-C" function chandle trk_sig_new(input longint unsigned seed, input real if_hz);
import "DPI-C" function void    trk_sig_free(input chandle g);
// Returns the signal index. code_chips is the code phase (chips, 0 to 1023) at
// sample 0, carr_cycles the carrier phase at sample 0, nav = 1 for 50 bit/s
// random navigation bits whose first edge is at bit_offset_ms ms after sample 0.
import "DPI-C" function int     trk_sig_add(input chandle g, input int prn, input real cn0_dbhz,
                                            input real doppler_hz, input real doppler_rate_hz_s,
                                            input real code_chips, input real carr_cycles,
                                            input int nav, input int bit_offset_ms);
// Noise on (default) or off, for noiseless tests; amplitude of a noiseless signal.
import "DPI-C" function void    trk_sig_noise(input chandle g, input int on);
import "DPI-C" function void    trk_sig_next(input chandle g, output int fe_i, output int fe_q);
import "DPI-C" function void    trk_sig_off(input chandle g, input int k);
// START parameters for signal k as an acquisition handover would give them:
// the first code epoch of the replica at or after generator sample n_min,
// with the replica's code phase off by code_err_chips and its carrier off by
// dopp_err_hz. Returns the start sample as a generator sample index, the code
// fraction, the carrier word (IF included) and the code word (carrier aided,
// with the same error), and the G2 state of the PRN.
import "DPI-C" function void    trk_sig_start(input chandle g, input int k,
                                              input longint unsigned n_min,
                                              input real dopp_err_hz, input real code_err_chips,
                                              output longint unsigned n_start,
                                              output int unsigned frac,
                                              output int unsigned carr_word,
                                              output int unsigned code_word,
                                              output int g2);
// Truth of signal k at generator sample n: code phase in chips since its own
// code period 0 (unwrapped), carrier phase in cycles (unwrapped, IF excluded
// or included as stated in the C header), Doppler in Hz.
import "DPI-C" function void    trk_sig_truth(input chandle g, input int k,
                                              input longint unsigned n,
                                              output real code_chips,
                                              output real carr_cycles,
                                              output real doppler_hz);
