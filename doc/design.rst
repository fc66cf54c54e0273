Daisen-FEC design notes
=======================

These notes explain how the block is built inside. What is seen at the
ports and registers is specified in ``interface.rst``, and that document
decides wherever the two seem to differ.

Clock, resets and configuration
-------------------------------

There is one clock. ``rst_n`` goes through ``dsn_reset_sync`` and gives the
system reset, which feeds two more synchronizers for the transmit and receive
soft resets. Every unit takes its reset from one of these three.

The build is chosen by one configuration struct, ``dsn_cfg_t`` in
``dsn_fec_pkg``. ``DSN_CFG_FULL`` has the RS codec and the error inserter,
``DSN_CFG_LITE`` leaves both out, and ``DSN_CFG_FORMAL`` is the small staircase
core (16 × 16 blocks, t = 2 over GF(2^5)) that the formal proofs use. The
file lists ``rtl/dsn_fec.f`` and ``rtl/dsn_fec_lite.f`` pick the build, the
second by defining ``DSN_LITE``.

Transmit path
-------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``dsn_tx_framer``
     - Client FIFO, payload count, overhead, gearbox, mode shadows,
       scrambler and the line output buffer
   * - ``dsn_sc_encoder``
     - Staircase parity of every slot from the column state of the previous
       block and the row's own information syndrome
   * - ``dsn_tx_rs_stage``
     - RS(255,239) parity of the 16 interleaved codewords of each row (build
       option)
   * - ``dsn_err_inserter``
     - Random bit errors at a programmed rate on the line output (build
       option)

The framer pushes frame words into the encoders as a valid-only stream and
only when its output buffer has room for every word in flight, so the
encoders never stall. Both encoders pass words of the other mode through
unchanged, so they are simply chained.

Receive path
------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``dsn_rx_aligner``
     - FAS search at all 512 bit offsets, frame and multiframe state,
       descrambler, mode vote, window address of every word
   * - ``dsn_sc_arrival``
     - Row syndromes of complete slots, the column half of the next set, and
       the completion of each block
   * - ``dsn_window_memory``
     - 2,560 words in 20 macros, timed departure, flip queues with
       write-combining and read-modify-write
   * - ``dsn_sc_decode_core``
     - Syndrome store, window scheduler and 16 component decoders
   * - ``dsn_rx_rs_stage``
     - RS syndromes, Berlekamp-Massey, Chien search and Forney, with the
       corrections sent as flips (build option)
   * - ``dsn_rx_deframer``
     - Client words, fill removal and flags

Every receive unit sees the aligned word (``rx_word_t``) in the same cycle,
which is the word's arrival. The aligner numbers the valid words, and that
number modulo 2,560 is the word's window address, so every unit can turn a
(block, row, bit) into a memory address without asking the memory.

Receive mode and protection
---------------------------

The aligner keeps a mode-known bit beside the receive mode. A flush or a
receive reset clears it, and it is set at the first multiframe boundary in
lock that has a force or a vote that is not a tie, or in the frame that
completes the lock when ``RX_MODE.FORCE`` is 2 or 3. While it is clear the
mode reads staircase and every word carries ``mode_unknown``. No other unit
needs a mode of its own for this. The RS decoder takes a row only in RS mode,
and RS mode is always known. The scheduler counts an unknown word like a word
out of lock, so its block is not whole and neither it nor the block after it
is protected. The window memory stores the bit with each word's frame
fields, and the deframer flags a client word with ``tuser[1]`` when any
of its frame words had it, the same way as an early departure.

Protection is decided in ``dsn_sched_period``. A block becomes protected when
its last word arrives, but not if its flags were already taken for its
departure (F_LEAD cycles before its first word leaves), since a block that
starts to depart before it is complete is never decoded. Taking the flags
also freezes the block. A flush clears the protection of every block that is
not frozen. Frozen blocks have had their flags sent, and their remaining words
leave with those flags.

Two cases need care after a flush. When the lock comes back in the middle of
a block, that block's start word arrived out of lock and made no record. The
first word in lock then makes a record for the block it lies in (the first
word of frame *f* > 0 is in block *f* div 2, and frame 0 holds only overhead
ahead of its start word), which is never whole. Without it no
flags would be sent for the block, and the deframer would use the flags it
still holds for an older block with the same 3-bit tag. The second case is the
syndrome store. A new block normally reuses the slot that a column load has
already mapped to it, but after a flush the same tag and block number can
come back (for instance after a far-end restart at MFAS 0). A flush therefore
marks every mapping stale, and a stale mapping is never reused.

The same restart can give a new block the tag of a block whose words are
still in the window and whose flags were not sent yet. The scheduler then
sends flags for the old block first, as an orphan with no protection and no
rows, which is what the flush left it with.

The RS decoder finishes every row whose last word arrived before a flush.
Only the row in mid-arrival is dropped, because its words after the flush
belong to another stream.

Flip landing
------------

The staircase and RS flips share the window memory's group FIFO, split stage
and macro queues. Each group carries a bit that says which decoder sent it,
and each macro queue counts its staircase entries, so the memory can report
when no staircase flip is pending while RS corrections are still on their way.
The scheduler's landing check (every flip of a period has landed by
*s* + T_SCHED) reads that report, so RS traffic neither hides nor fakes a late
staircase flip.

The decode core
---------------

The store keeps 32 bits of state per component for five sets: the arriving
one and the four that can be live. Each set is 16 lanes (component mod 16)
of 32 entries, so a group of 16 components is one entry of every lane and a
whole group is read in one cycle. Updates come from three sources: arrival
row syndromes and column loads, the own delta of a decoded component, and
crossing updates. Lane queues take up to four updates a cycle and drain one,
and updates to the same entry are XOR-merged on the way.

The scheduler walks the passes in the order ``d = 2, 0, 3, 1``. It issues a
set only when nothing can still be on its way to that set, because decoding
a set must see every flip of the sets before it in the sequence. Pass
boundaries drain everything, and the nonzero flags of every live set are
captured there for the crossing veto. Groups whose 16 states are zero are
skipped in the issue logic, so a quiet window costs a few cycles a pass.
Decoders are clocked through ``dsn_clock_gate`` and run only while groups are
in flight.

The component decoder is a pipeline of ``BCH_LATENCY`` stages with one
request a cycle. It solves the error locator in closed form and finds roots
from constant tables after moving the polynomial to a normal form, so there
is no Chien sweep.

Pass order
----------

The staircase literature decodes the window from the newest block to the
oldest. We keep ``d = 2, 0, 3, 1`` because it never decodes neighbouring
sets back to back and, in a block's last period, runs its row set after its
column set. We compared it with ``d = 0, 2, 1, 3``, which starts with the
newest set and also ends with the row set, on the model at the register
defaults (P = 4, ``VETO_PASSES`` = 2). The figures are post-FEC payload bit
errors per seed (``ber-a``, ``ber-b``, ``ber-c``) after the first 40
delivered frames, from ``make model-ber`` with ``MODEL_BER_ARGS`` set to the
BER, the bit count and ``--order``.

.. list-table::
   :header-rows: 1

   * - Pre-FEC BER
     - Payload bits a seed
     - ``d = 2, 0, 3, 1``
     - ``d = 0, 2, 1, 3``
   * - 4.5e-3, P = 3
     - 1.0e8
     - 0, 5, 0
     - 0, 5, 0
   * - 4.5e-3, P = 4
     - 1.0e8
     - 0, 0, 0
     - 0, 0, 0
   * - 4.55e-3
     - 5.1e7
     - 0, 1, 7
     - 0, 1, 7
   * - 4.6e-3
     - 5.1e7
     - 0, 41, 0
     - 4, 119, 0
   * - 4.65e-3
     - 5.1e7
     - 22,389, 41,046, 190
     - 31,200, 42,447, 334
   * - 4.7e-3 (two seeds)
     - 2.1e7
     - 40,062, 35,932
     - 40,060, 35,941
   * - 5e-3, 5.5e-3 and 6e-3 (two seeds)
     - 2.1e7
     - 64,701, 63,766 / 91,710, 91,729 / 110,562, 111,349
     - the same figures

The two orders agree at the operating point and far above it, where the
G_MAX budget runs out in most periods and decides the result. Between 4.6e-3
and 4.65e-3, where the decoder starts to fail, ``d = 2, 0, 3, 1`` leaves
fewer errors on every seed that has any, so it stays. For reference, the
older order ``d = 1, 3, 0, 2`` left 11 errors on ``ber-b`` at 4.5e-3 and
P = 4.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Shortest period at one word a cycle
     - 504 cycles
   * - Last issue cycle of a period (T_ISSUE)
     - 432
   * - Every flip landed (T_SCHED)
     - 496
   * - Counted groups per period (G_MAX)
     - 384
   * - Decodes per period, four passes, nothing skipped
     - 8,160 against 16 × 432 lane slots, so four passes rely on skipping
   * - Default L
     - 2,541 cycles
   * - Window memory
     - 2,560 words, 20 fakeram7_256x256 macros
   * - Syndrome store
     - 5 × 510 × 32 bits in flops
