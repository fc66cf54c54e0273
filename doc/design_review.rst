Design review
=============

The architecture was reviewed twice before design work, and its four-lane
line side once more before that was designed, each time by reviewers who had
only the requirements and the plan and who worked concrete cases through it.
Four later changes were reviewed in the same way, with the requirements and
the specification: the shortened period with its veto cap, the frame recovery
rules of the aligner, and RS mode in the lite build (rows 22 to 31), and the
budget of three passes with the four-period protection rule (rows 32 to 37). The table
keeps every fault that held, what was changed, and the test or run that covers
it. "None yet" means that no committed test shows the case today. Test names
are those of ``make test`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Departure tied to the arrival of later words made the latency vary
       with every gap and never released the last words of a stopped line.
     - high
     - Timed departure at arrival + *L*. Freezing is decided at period
       starts from the departure times.
     - ``latency_full``, ``latency_periodic``, ``latency_random`` and ``latency_line_stop`` in ``make test``
   * - 2
     - Flagging a whole block from its column set marked about one block in
       six with no residual error.
     - high
     - Rows are flagged only from the row set, which is final at freeze.
     - ``stall_pattern`` and the flag check of every loopback test in ``make test``, which fails a flagged word with no residual error in its row
   * - 3
     - A decode with one flip in the frozen block and one in the live block
       cleared the syndrome but wrote only one bit.
     - medium-high
     - A decode with any flip in a frozen block is vetoed whole.
     - Core bench case "decode with flips in a frozen and a live block" (``make test-core``)
   * - 4
     - After skipped groups, a set was read before the crossing updates of
       the previous set had landed, and so were its skip flags.
     - high
     - A set is issued only when no update to it is pending, and every pass
       boundary drains. The newest set also waits for its last parity.
     - Core bench case "skipped d=3, last group of d=0 into an early group of d=1" (``make test-core``)
   * - 5
     - The passes register taken at a frame boundary cut a pass depending on
       stalls that the model cannot see.
     - medium
     - PASSES is taken at a period start.
     - ``passes_write`` in ``make test``
   * - 6
     - The first pass over the newest set at the operating point makes about
       600 flips in 32 cycles, which short flip queues turned into an
       overrun.
     - high
     - Deep per-macro flip queues, decoupled from issue.
     - Core bench cases at BER 4.5e-3 with peak queue depths (``make test-core``), and ``post_fec_4.5e-3`` in ``make test``, which reports the peak level of every queue and sees no overrun in 1.018e8 payload bits
   * - 7
     - A transmit mode write late in a multiframe was applied while the far
       end followed the old announcement.
     - high
     - Two-stage shadow: announced for a whole multiframe, applied at the
       next.
     - ``mode_switch_start``, ``mode_switch_middle`` and ``mode_switch_last`` in ``make test`` on the full build, each in both directions. The lite build has no RS mode and skips them.
   * - 8
     - A 1,000-bit burst sent hundreds of flips to a few half-words and
       hundreds of crossing updates to three entries.
     - high
     - Write-combining in the flip queues and XOR merging of crossing
       updates.
     - ``burst_1000`` and ``burst_1000_parity`` in ``make test``
   * - 9
     - Three passes left payload errors at the operating point.
     - high
     - Four passes by default, the crossing veto and a per-period group
       budget that the model applies too.
     - ``make model-ber`` (model only, three seeds of 1.0e8 bits), and ``post_fec_4.5e-3`` in ``make test`` on the RTL (1.018e8 payload bits, no post-FEC error)
   * - 10
     - Limits were set against 508 cycles, but a period can be 504.
     - medium
     - Every schedule limit uses 504.
     - ``loop_ber4.5e-3_full`` runs 72 frames so that a 504-cycle period occurs, and ``post_fec_4.5e-3`` runs many such periods with no overrun
   * - 11
     - Nine crossing updates a cycle to random lanes stalled a queue that
       took one a cycle.
     - medium
     - Lane queues take four a cycle.
     - Core bench case "four updates a cycle into one lane" (``make test-core``)
   * - 12
     - A component that miscorrected to zero made every crossing decode that
       would undo it a vetoed decode, so its errors became permanent.
     - high
     - The crossing veto applies only in the first passes of a period
       (``VETO_PASSES``, at most 2 and at most ``PASSES`` - 1), so the later
       passes can undo a miscorrection.
     - ``make model-ber`` over every ``VETO_PASSES`` value, and the model's crossing-veto self-tests (``make test-model``)
   * - 13
     - Fill words sent on a client underrun were delivered to the far client
       as data.
     - high
     - Each frame carries its payload count and the deframer drops the fill.
     - ``tx_underrun`` and every loopback test in ``make test`` (the client sees only the first *N* words of a frame)
   * - 14
     - A far-end restart whose new frame start fell on the old position kept
       the old block count, and decoding failed until a software reset.
     - high
     - Multiframe lock is lost after five mismatches, which flushes the
       window.
     - ``mf_jump`` and ``mf_lock_loss`` in ``make test``
   * - 15
     - At a gapped line rate, a third of a block left before the period start
       at which its row flags were taken.
     - high
     - The row flags are final after the last period that decodes the block
       and are delivered by the departure of its first word.
     - ``row_flags_gapped`` and ``row_flags_gapped_l3561`` in ``make test`` (two words in three, stall pattern and other uncorrectable rows)
   * - 16
     - The overrun cut-off at T_SCHED minus the pipeline left queued flips to
       land after the block had started to leave.
     - high
     - Issue stops at T_ISSUE, which now leaves 40 cycles (T_ISSUE = 456)
       for the pipeline and the flip queues before T_SCHED.
     - Core bench case "directed overrun" (``make test-core``), which checks that every flip lands by T_SCHED
   * - 17
     - The lane alignment words of rows 1 to 3 were planned unscrambled, but
       the one-lane receiver descrambles every bit from 48 on, so 21, 27 and
       27 of their 48 bits arrived inverted in every frame and about 32 rows
       a block stayed flagged.
     - high
     - The lane words are scrambled like the rest of the overhead, and only
       the FAS is sent in clear. Lane aligners search for the fixed line
       images (word xor scrambler at its place), see `Lane marks` in the
       interface specification.
     - ``lanes_loopback`` (four-lane loopback at BER 0, no wrong or flagged
       word) and ``loop_ber0_full`` in one-lane mode in ``make test``, with
       every transmit frame compared bit for bit with the model
   * - 18
     - A one-bit slip of one lane in mid-traffic: the lane went out of frame,
       kept its old offset and relocked one bit away a frame later, while
       deskew lock, frame and multiframe lock all held. Blocks decoded with a
       quarter of each word wrong left protected. A lane carrying noise was
       caught only at its LOF, after blocks had frozen.
     - high
     - Deskew lock drops when any lane goes out of frame or confirms another
       position. Output stops, the receive aligner is forced out of frame,
       and the line stop leaves every affected block unprotected.
     - ``lanes_slip_bit``, ``lanes_slip_word`` and ``lanes_noise`` in
       ``make test``, each checking that no wrong word leaves unflagged
   * - 19
     - A lane lagging by a whole lane frame (255 words), or by 191 to 254
       words, looked like a skew within the limit, so quarters of different
       frames were joined while FAS, MFAS and the payload count, all in lane
       0, kept everything locked.
     - high
     - Byte 6 of rows 1 to 3 repeats the MFAS. The deskew unit locks only on
       four agreeing copies and drops the lock when a lane's copy misses the
       multiframe count five frames in a row.
     - ``lanes_lag_255`` and ``lanes_lag_200`` in ``make test``, expecting
       a skew or MFAS cause and no deskew lock
   * - 20
     - The flush rule allowed only the received bit or the bit after the
       cut period's flip. A bit corrected in an earlier period, a bit
       flipped and flipped back within the period, and a payload count
       changed by a dropped flip all fail it on a correct design.
     - high
     - The rule is stated against the state at the start of the cut period.
       A bit that the period does not flip keeps its start value, and a bit
       that it flips at least once may hold either value. The payload count
       of such a frame is free, and the testbench takes up the client stream
       again at the next frame start.
     - ``mf_jump_seed23`` and ``lof_half_decoded_window_seed41`` in ``make test-top-long``, ``reset_tx_traffic_seed41`` in ``make test``, the flush-rule cases of ``make tb-selftest``, and the deliberate checker faults of ``make tb-flush-faults``, which must each make ``reset_tx_traffic_seed41`` fail
   * - 21
     - A lane finds its mark once a lane frame (32,640 lane bits), not once a
       frame, so checking once every four frames made OOF take about 5,100
       cycles, after the affected blocks froze. A lane FIFO of 64 words
       overflowed at exactly the skew limit, and no ASAP7 macro has two
       ports.
     - medium
     - In-frame check once a lane frame. Each lane FIFO is at least the
       limit plus three plus the valid jitter deep, and the skew cause is
       raised from the FIFO levels before any can overflow. A macro FIFO
       holds two lane words a row and alternates writes and reads, or the
       FIFO is in flops.
     - ``lanes_skew_limit`` (exactly 64 lane words, lanes on a gapped valid
       of two in three) and ``lanes_skew_past_limit`` (65) in ``make test``
   * - 22
     - With a large ``VETO_PASSES`` a period could reach the G_MAX budget
       before its first pass free of the crossing veto, so a miscorrection of
       set *k* in pass 1 was never undone.
     - high
     - ``VETO_PASSES`` acts as at most 2 and at most ``PASSES`` - 1 (the
       ``DEC_CFG`` row of the specification), so pass 3, which the G_MAX
       count always lets run in full, is free of the veto.
     - ``veto_passes_cap`` (``DEC_CFG`` 0x44) and ``veto_cap_stall``
       (``DEC_CFG`` 0x34 under stall patterns)
   * - 23
     - The tightest period, with set *k* complete at *s* + C_WAIT after a
       lock and the G_MAX count run out, ends issue with no cycle of margin to
       T_ISSUE.
     - medium
     - Not adopted as a change. Since G_MAX is 384 and T_ISSUE 456 (row 32),
       such a period runs three passes, which the budget never ends early, and
       in the core cases below its last decode is issued at *s* + 440 at the
       latest.
     - Core bench cases "newest block at s + C_WAIT after a lock" and "newest
       block at s + C_WAIT + 1 after a lock" at ``DEC_CFG`` 0x24, 0x14 and 0x34
       (``make test-core``), each with no overrun
   * - 24
     - The ``DEC_CFG`` text did not say when a write takes effect relative to
       the period start.
     - low
     - Text fixed. ``DEC_CFG`` is taken at each period start, and a write
       whose access phase falls in that cycle applies from the next period.
     - ``dec_cfg_write_offsets`` (writes with their access phase from *s* - 3
       to *s* + 14)
   * - 25
     - An image of the FAS in the payload whose MFAS byte does not count
       never completes the multiframe lock, so nothing is decoded, no block
       fails, and the aligner stayed on it for good.
     - high
     - A watchdog leaves a position after 1,024 frames with nothing decoded.
       Every decoded block and every fully decoded RS frame restarts it
       (Alignment in the specification).
     - ``fas_image_constant_mfas`` in ``make test-top-long``.
       ``fas_image_payload`` has an image whose MFAS counts, which leaves by
       the failure count
   * - 26
     - In four-lane mode an image of a mark in one lane can keep the deskew
       unit from locking (lane map or MFAS cause). Nothing then reaches the
       receive aligner, so neither its failure count nor its watchdog moves,
       and the lanes are never sent away.
     - high
     - Not fixed, a known issue.
     - None yet
   * - 27
     - True data on a gapped line left its position, because the decoded
       blocks after a block that the line stop left undecoded failed.
     - high
     - A decoded block whose predecessor was not decoded gives no result,
       and every decoded block restarts the watchdog.
     - ``leave_held_line``
   * - 28
     - The specification did not say what the lite build does with frames
       received in RS mode.
     - medium
     - Stated: no row is decoded, every word leaves flagged unprotected, and
       the frames give the aligner no result.
     - ``rx_rs_without_codec`` (lite build)
   * - 29
     - Two bounds of frame recovery are unclear. An RS frame's result comes
       at most 600 cycles after its row 3, a bound not related to the frame
       time into which the RS part of ``FRAME_CORR`` counts. Several images
       of the FAS in a frame take a round each to leave, where the text says
       the true FAS is found next.
     - low
     - Not done yet, a known issue.
     - None yet
   * - 30
     - A mode switch makes ``FRAME_CORR`` read about double or zero for a
       period, so with a small ``SD_FRAMES`` signal degrade can be raised or
       cleared spuriously.
     - medium
     - Not fixed, a known issue.
     - None yet
   * - 31
     - A flush sets the staircase part of ``FRAME_CORR`` to 0, which ends a
       run of degraded frame starts even under a steady BER.
     - low
     - Not fixed, a known issue.
     - None yet

   * - 32
     - With G_MAX at 320 counted groups a period, fewer than the three passes
       over the window that the requirements ask, the budget ended steady-state
       periods at BER 4.5e-3 early and left 2 wrong bits in a flagged row of one
       stream in 48.
     - high
     - G_MAX is 384, three passes over four sets, and T_ISSUE moves to
       T_SCHED - 40 = 456 so that the longer sequence fits.
     - ``make model-ber-streams`` (outside CI, fails at ``G_MAX=320``) and
       ``operating_point_stream_s30`` (long set)
   * - 33
     - After twelve periods whose newest block completed at *s* + 65, *s* + 96
       or *s* + 98, wrong words left without a flag. The longer periods froze
       their blocks after three periods, and a block decoded in three periods
       was still protected once its predecessor had settled.
     - high
     - A decoded block is protected only if its set was live in four periods,
       at *d* = 0, 1, 2 and 3.
     - ``newest_at_s65``, ``newest_at_s96``, ``newest_at_s98`` (CI, full
       build) and their ``_more_seeds`` forms (long set)
   * - 34
     - With G_MAX at 384, a period after a lock whose newest block completed
       after C_WAIT ran four passes over three sets and overran, and the
       first period after a switch to RS had the same budget.
     - high
     - A period runs P - 1 passes whenever fewer than four sets are live, as
       well as when a live set *k* completes after C_LATE.
     - Core bench cases "newest block at s + C_WAIT + 1 after a lock"
       (``make test-core``)
   * - 35
     - The text claimed that *L* = 3,561 keeps four periods at two valid words
       in three, but a burst pattern of that rate can make a newest block
       complete after C_WAIT, which costs its protection at any *L*.
     - medium
     - The claim is limited to an even pattern, and the burst case is stated.
     - None yet
   * - 36
     - It was not stated whether ``UNCORR_ROWS`` counts the rows of a block
       that has lost one of its four periods, and the paragraph on long
       periods named neither the margin nor the blocks that lose a period.
     - medium
     - Such a block adds nothing to the count. The span of four periods (2,028
       to 2,033 cycles at one word a cycle), the margin of 12 to 17 idle
       cycles at the default *L* and the affected blocks are given.
     - ``row_flags_gapped``, ``line_stop_below_t_stop``
   * - 37
     - The specification states no bound on the cycles between dependent sets,
       so the budget of a full period cannot be checked from it.
     - low
     - Not adopted as a specification change. The design notes give the waits
       that were measured (Budgets), and the tests at the operating point check
       that no overrun occurs.
     - ``post_fec_4.5e-3``, ``overrun_c_wait``, ``newest_after_c_wait``

Not adopted: growing the window by a block. Six blocks need about 3,049
words of departure lag, which is past both the latency budget and the
memory.
