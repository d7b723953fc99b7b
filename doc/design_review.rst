.. ============================================================================
.. design_review.rst : findings against the plan and their cover
.. ============================================================================

============================
Geirrod-ACQ design review
============================

1 Findings
==========

The plan of the block was reviewed from the requirements and the plan
alone, by working concrete cases through it. Each finding that could be
shown is listed below with its severity, the fix now in the design, and the
test or run that covers it. The last column says whether that test or run
has been run on the current design, and with what outcome.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - id
     - failing case
     - severity
     - fix
     - cover
     - status
   * - R1
     - A double-precision model with its own front end requantizes about 14%
       of captured samples differently from a 16-phase mixer, so about 15% of
       45 dB-Hz trials disagree with the hardware.
     - high
     - The agreement figure compares the hardware with the double-precision
       search on the same captured 2-bit samples. The loss figure compares
       whole chains on identical port samples.
     - ``make accept-agree``, ``make accept-loss``
     - run: 200 of 200 agree; loss 0.064 dB, standard error 0.075 dB
   * - R2
     - A 32-phase replay table gives 4.5% to 5.2% disagreement on identical
       captures, an 8-bit code spectrum about 0.4%, and an exact magnitude in
       the double model about 4.5%.
     - high
     - 1,024-phase replay table of 12-bit amplitude, 12-bit code spectrum
       components, the same alpha-max-plus-beta-min in both model modes.
     - ``make accept-agree``, ``make accept-sweep``
     - run: 32 phases 7.0%, 256 phases 0.8%, 1,024 phases 0.1%, 8-bit spectrum 1.1%, 12-bit 0%
   * - R3
     - P10 reads a word every second cycle. With an even read-to-write
       latency a write and a read meet on one bank.
     - medium
     - Every pass has an odd read-to-write latency, P10 included.
     - bank assertions in every simulation, ``make test-fft_corr``,
       ``make formal`` (k-induction at 8 to 2,048 points)
     - run, passes
   * - R4
     - A scan of one value per cycle takes 4,096 cycles against the 1,200
       counted in the budget.
     - low
     - The scan reads one 72-bit row per cycle, about 1,035 cycles.
     - ``make test-top_sweep4_ci`` (23,337 cycles per cell)
     - run, passes
   * - R5
     - With both peaks zero the ratio rule reads 0 >= 0 and flags a
       detection, also on NO_CAPTURE and ABORTED results.
     - low
     - A detection needs a non-zero first peak and status OK.
     - ``top_no_capture``, ``top_corner_levels``, ``top_abort``,
       ``top_peak_ties``, ``top_thresh_edge`` (both sides of THRESH 255
       and THRESH 0, and all-zero words)
     - run, passes
   * - R6
     - The rule that no logic reads a word not written by the current job
       is false for a reused capture and for result rows.
     - low
     - No word is read unless written since reset and since the last event
       that invalidates it.
     - capture, code and accumulator assertions, ``top_no_capture``,
       ``top_sweep4_ci``, ``top_abort``
     - run, passes
   * - R7
     - The spectral product rounding was given to the accumulator unit while
       the multiply sits inside the transform pipeline, and the peak search
       drove the accumulator RAM directly.
     - low
     - The spectral multiply is in the P10 path of the transform engine. The
       peak search reads through a port of the accumulator unit under a
       grant.
     - grant assertions, every bit-exact top-level test
     - run, passes
   * - R8
     - P20 uses every cycle of the accumulator port, so any stall or other
       access during P20 corrupts a row.
     - note
     - A pass never stalls once started, and nothing else requests the
       accumulator during P20.
     - accumulator assertions, ``top_acc_words`` (every word after every
       millisecond)
     - run, passes
   * - R9
     - A 30 dB-Hz loss run over 41 bins and 50 captures needs about
       400 million cycles.
     - note
     - The loss run searches three bins around the true Doppler and runs
       outside the per-landing checks.
     - ``make accept-loss``
     - run: 0.064 dB, standard error 0.075 dB, 2,560 captures
   * - R10
     - The loss measured as first peak over noise mean picks a noise cell in
       most 30 dB-Hz captures, so a chain that loses 3 dB of signal still
       meets 0.5 dB.
     - high
     - The loss is measured at the injected code phase and Doppler bin, as
       the true cell's value minus the noise mean over the noise deviation,
       averaged over captures before conversion to dB.
     - ``make accept-loss``
     - run: 0.064 dB, standard error 0.075 dB, 2,560 captures
   * - R11
     - A push written while an abort is finishing could be aborted or could
       run, depending on how the sequencer drains the queue.
     - medium
     - An abort covers only jobs accepted before it. Pushes are refused
       until the abort is done, and STATUS.ABORT_BUSY shows it.
     - ``top_abort_push``, ``make formal`` (job order proof, abort_no_push
       and abort_flushed)
     - run, passes
   * - R12
     - A CTRL abort written on the cycle the engine takes a job, or on the
       cycle a search ends, meets the result as it is first offered. The
       result was kept as computed (NO_CAPTURE or OK) although the job was
       still running at the write. Found by the job order proof, not by the
       plan review.
     - medium
     - A result first offered on the cycle the abort acts is held for that
       cycle and written as ABORTED. The rule is stated in the interface
       specification, section 4.4.
     - ``make formal`` (job order proof), ``top_abort_take``,
       ``top_abort_units``
     - run, passes
   * - R13
     - The layout of the previous design missed hold at the fast corner by
       0.022 ns at A_DIN[13] of the capture RAM, driven straight from the
       front end at the far side of the block. After routing that net had
       0.26 to 0.44 ns less hold slack than the placement estimate on which
       hold was repaired. Found by ``make pnr``, not by the plan
       review.
     - medium
     - ga_capture drives every input of the capture RAM from a flop, one
       cycle more of write and read latency that the replay pipeline takes
       up. The layout moves every cell that drives one SRAM input alone to
       the macro edge before detailed placement. A write that reaches the RAM
       on the cycle after a capture start or abort belongs to the old
       capture, and the capture assertions count it so. The SDC keeps a
       clock uncertainty of 0.3 ns for hold as for setup. Timing after
       clock tree synthesis uses propagated clocks, so skew is computed and
       the uncertainty is the whole allowance for on-chip variation between
       the launch and capture clock paths, which no derate models.
     - ``make pnr``, ``top_capture_edges``, every top-level test
     - run, passes: worst fast-corner hold slack +0.061 ns with 0.3 ns
       of hold uncertainty (``make pnr-acq``)

2 Tracking bank
===============

The plan of the tracking bank was reviewed in the same way, from the
requirements and the plan alone. Its findings are listed below with the
fix now in the tracking specifications and the test or run that covers
each one. A test name is a target ``make test-<name>``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - id
     - failing case
     - severity
     - fix
     - cover
     - status
   * - DR-T1
     - The control rows held one command per channel, marked done once the
       loop engine had taken it. A CONFIG written after a START of the same
       channel, but before the START's sample, replaced the START, and the
       channel stayed in WAIT with no error. A STOP after a START was lost
       in the same way.
     - high
     - A channel holds at most one command that has not acted, shown by
       CHAN_STATUS.OUTSTANDING. A further command for the channel is
       refused with CMD_ERR.OUTSTANDING.
     - ``trk_err_cmd``: START then CONFIG, START then STOP and CONFIG then
       STOP or START, each refused with CMD_ERR.OUTSTANDING, then the first
       command acting at its sample (the START's code position at a TIC
       equals the one counted from its sample)
     - run, passes
   * - DR-T2
     - Lateness was judged against the block being processed, while channel
       0's control rows for the next block were read during the last slot
       of the previous one. A START for channel 0 in that block, written
       after the read, was judged in time and then missed its sample.
     - medium
     - A command with its sample in block m is too late once the channel's
       rows for block m have been read, and the read of a channel's rows
       waits while a command for the channel is being written.
     - ``trk_err_window``: commands for channels 0 and 47 at a + 4,096 and
       a - 4,097, at a - 4,096 and a + 4,095, at the first sample of the
       block being filled and the sample before it, and for channel 0 just
       after a handover with the sample in the block handed over
     - run, passes
   * - DR-T3
     - The measurement set was rewritten channel by channel over about
       6,700 cycles while SEQ stepped only at the end, so a read across the
       rewrite mixed two sets under one SEQ value. With 48 epochs and a TIC
       in one block, SEQ could step before channel 47's snapshot was
       written.
     - medium
     - SEQ is a sequence lock, odd while a set is written and even when it
       is complete, and the set-complete marker follows the last snapshot
       on the integration queue.
     - ``trk_err_seq``: a read of SEQ, the whole window and SEQ across the
       rewrite, then SEQ and WRITTEN_HI polled until SEQ is even, with every
       epoch of the 48 channels and the TIC in one block
     - run, passes
   * - DR-T4
     - Only running channels send snapshots, so a channel that was never
       started read RAM never written, and a channel gone LOST between two
       TICs kept its old words with state TRACK under the new SEQ, while
       its state report could be dropped by a full FIFO.
     - medium
     - A written vector, cleared when a set starts, marks the channels with
       a snapshot. A channel without one reads zero except its current
       state. CHAN_STATUS gives every channel's state at any time.
     - ``trk_err_fifo``: a channel gone LOST (WEAK) between TICs with its
       state report dropped by the full FIFO, idle channels, every set and
       report against the model
     - run, passes
   * - DR-T5
     - At 16 samples per chip and near zero code Doppler every replica
       sample depends only on the code phase rounded to the sample grid, so
       the mean early-minus-late output is a staircase with flat steps one
       sample wide and the DLL wanders across them.
     - medium
     - The lane code positions are dithered by a pseudo-random offset,
       uniform over plus or minus half a sample and new in every slot,
       from an LFSR that the bit-exact model reproduces. The NCO state,
       epochs and snapshots are not dithered.
     - ``make accept-trk-steady`` (steady-state run with channels at zero
       code Doppler among its trials), and the bit-exact comparison of
       every report with the dither on in every tracking top-level test
     - steady-state run made (``make accept-trk-steady``): RMS code error
       0.0513 chip over the zero-Doppler trials and 0.0633 chip over all,
       against 0.05 chip (a known issue); bit-exact comparison run, passes
   * - DR-T6
     - An INT that made its channel LOST (WEAK) could have a STOP_DONE of
       the same slot behind it, or a LATE of the next block. The loop
       engine processed both. The STOP_DONE made the LOST channel IDLE with
       a state report, and the LATE set CMD_ERR.LATE and sent a state
       report with reason LATE. Found in a top-level simulation, not by the
       plan review.
     - medium
     - A START_DONE, STOP_DONE or LATE of a channel that is IDLE or LOST
       when the loop engine reaches it is dropped without a report or an
       error, like an INT of a channel that is not running (design
       specification 4.7).
     - ``trk_gap_lost_cmd``: a STOP in time a few samples after the epoch
       that makes the channel LOST, each STOP_DONE seen in the queue, and
       a STOP and a CONFIG too late, whose next slot is held by that INT
       and then reads nothing (DR-T10), so no LATE follows it.
       a_stale_entry_dropped in ga_trk_loop_seq_sva, which holds the
       wider rule of DR-T8
     - run, passes
   * - DR-T7
     - An overrun withdrew a START_DONE, STOP_DONE or LATE while the loop
       engine wrote its control rows. One row write went out in the cycle
       the entry vanished, outside the interlock, and a_ctl_write_pending
       fired. An overrun on the cycle of the last row write let the engine
       complete the withdrawn entry with its state report (a STOP_DONE left
       the channel IDLE instead of LOST (OVERRUN)), and a LATE set
       CMD_ERR.LATE as soon as the engine took it up, so a withdrawn LATE
       left its error. Found by the bound assertion and an overrun sweep in
       simulation, not by the plan review.
     - medium
     - In the cycle an entry vanishes, none of its row writes, outputs,
       status writes or its take goes out, and the engine returns to idle.
       A LATE sets its error with its state report.
     - ``trk_gap_ovr_write``: 33 overruns at planned points of the loop
       engine's work on a START_DONE, STOP_DONE, LATE or INT, the cut given
       the entries the bank took, every report and status against the
       model. a_ctl_write_pending in ga_trk_loop_sva
     - run, passes
   * - DR-T8
     - The DR-T6 rule dropped a START_DONE, STOP_DONE or LATE only when its
       channel was IDLE or LOST. A channel made LOST (WEAK) by an INT with a
       STOP or CONFIG outstanding could still have that command's STOP_DONE
       or LATE behind the INT in the queue, or still to be queued by its
       slot, and a START of the channel taken in between put it in WAIT.
       The entry then acted on the WAIT channel. It set the channel IDLE,
       wrote control rows 1 and 2 over the START's command, cleared the
       outstanding bit and sent an IDLE state report, so the START never
       acted.
     - medium
     - A START_DONE, STOP_DONE or LATE acts only if its channel is in the
       state that its command left it in, WAIT for a START and PULL_IN or
       TRACK for a STOP or CONFIG. Any other such entry is dropped without
       a report, an error or a control row write. The correlator places the
       command's OP in every START_DONE, STOP_DONE and LATE, so a LATE
       tells which command it belongs to (design specification 3.11 and
       4.7). A command from the registers is still taken before the next
       entry, within the 200 cycles of interface datasheet 5.1.
     - ``trk_gap_stale_cmd``: channel 24 made LOST (WEAK) with a STOP or
       CONFIG outstanding and a START of the channel written at points
       swept over the INT and the STOP_DONE behind it (INT late in the
       block with the STOP three samples after its epoch, INT early in the
       block with the STOP sample late in it), and a STOP and a CONFIG too
       late, whose next slot is held by the INT and reads nothing. Each
       START taken after the INT in WAIT (CHAN_STATUS 0x101), then acting
       at its sample with a PULL_IN report and no CMD_ERR bit, at least one
       taken between the INT and the STOP_DONE in the first two cases, and
       no LATE in the third. a_stale_entry_dropped and a_cmd_entry_in_state
       in ga_trk_loop_seq_sva
     - run, passes
   * - DR-T9
     - The interlock held a channel's control row read while the loop
       engine had a command of that channel, but its flag was set one cycle
       after the take, and nothing held a command while a slot read the
       rows. A START taken in the cycle of the row 0 grant of a slot that
       had waited at the interlock while an INT made the channel LOST let
       the slot read the old carrier and code words from row 0 and the
       START's rows 1 and 2. The channel then ran from the START's sample
       on the old words.
     - high
     - The take of a command of channel c holds the correlator's request
       of c's rows in that cycle, and a command of c waits while rows 1 and
       2 of c are asked for, with the idle engine waiting for it, so a slot
       reads its three rows as one (design specification 4.1). The command
       waits at most two cycles and is still taken before the next entry.
     - ``trk_gap_held_cmd``: slot 30 held at the interlock while the
       update makes channel 30 LOST, and a START with its sample in the
       held block written at 13 points around the end of the update, each
       judged against the model replayed in time and too late.
       ``trk_cov_interlock``: STOP and CONFIG of a running channel swept
       over its slot's row reads. a_gnt_not_cmd_take,
       a_cmd_take_rows_closed and a_held_cmd_quiet in ga_trk_loop_sva,
       cmd_rows_closed, cmd_no_read and cmd_slot_clear proved in the update
       rule harness (``make formal-trk-flow``)
     - run, passes
   * - DR-T10
     - A slot decided to run its channel from the live bit at its start.
       A slot held at the interlock while an INT made its channel LOST
       still ran the block. Its INT and command entries were dropped, but
       in a TIC block its SNAP gave measurement words and a written bit to
       a channel that was not running at the TIC (interface datasheet 7.1).
     - medium
     - Row 0 is asked for only while the channel is live, and a slot whose
       channel is no longer live ends with nothing read or queued (design
       specification 3.1).
     - ``trk_gap_held_tic``: slots 30, 20 and 38 held while their channel
       goes LOST, with a TIC at the start, inside and at the end of the
       held block, WRITTEN 0 and SEQ stepped by 2 against the model.
       a_ctl_row0_live and a_slot_stopped_quiet in ga_trk_corr_slot_sva
     - run, passes
