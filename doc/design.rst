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
encoders never stall. The buffer lets the framer run only as far ahead of the
line as the pipeline needs (13 words in the full build, 9 in the lite build),
also after a line stall. The payload count of a frame is fixed two words
before the frame starts, so a longer lead would leave a client that was valid
through the previous frame on the line with fewer than 238 words in the FIFO. Both encoders pass words of the other mode through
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

Flips reach the window memory in groups of 48. The flip input splits each
group over the 20 macros, 16 lanes a cycle, and every macro keeps its own
queue of 64 flips. A flip spends one cycle in the queue's intake register
before it is written, so the write position is computed from registered
lanes. The queue is held as 16 columns of four entries, and the flip at
position p goes to column p mod 16. Each entry is then written from one column
only, and the four entries at the head always lie in different columns. Flips
at the head that hit the same macro row are XOR-merged into one mask, up to
four a cycle, and the mask is applied by a read and a write in cycles where
arrival and departure leave the macro free.

Positions that do not decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The aligner counts decode results to leave a position whose frames do not
decode. ``dsn_sched_flags`` already counts the nonzero row components of
every block whose flags it takes, so it gives a result for each first request
of a decoded block one stage after the count, failed at 448 rows or more.
It keeps a decoded bit for each tag beside the settled bit, and a block gives
no result unless the tag before it holds the previous block number with that
bit set, or the block starts a chain. Beside the result it sends a decoded
pulse for every first request of a decoded block, which the scheduler and the
decode core carry to the top on their own output.
``dsn_rx_rs_stage`` follows the row flags of each frame and gives a result
after row 3 when rows 0 to 3 of that frame were all decoded. The top joins
the two, and the aligner takes them into flops and counts failures while it
is in frame. At four it waits for the window that holds the held FAS, which
is the cycle in which word 0 is numbered, and goes out of frame there. In the
same cycle it takes the earliest match above the held offset as its
candidate, from a mask of the offsets above the position that is registered
apart, so the search starts exactly one bit after the FAS start. In
four-lane mode the aligner instead sends a pulse to the four lane aligners,
which do the same at their next mark, and the deskew unit's drop on the lane
OOF brings the aligner out of frame.

Beside the failures the aligner counts the word 0s of the held position in an
11-bit watchdog. The top ORs the staircase decoded pulse with the RS result,
which comes only for a frame whose four rows were decoded, and the aligner
takes that into a flop beside the results. The flop and every cycle out of
frame clear the watchdog, but a lost multiframe lock does not. A registered
bit marks the count of 1,023, so the 1,024th word 0 only adds one flop term
to the leave condition. The count
stops at 1,024, which sends the lanes away once in four-lane mode.

Lane aligner
~~~~~~~~~~~~

In four-lane mode each physical lane has its own ``dsn_rx_lane_align`` in
front of the deskew unit. It keeps the last two valid lane words as a 256-bit
window and compares every offset against the four mark images in one stage,
so 512 match bits are registered. The next stage reduces them to the earliest
match and its mark, and also picks the one match bit of the current
candidate, so the frame state only sees a handful of registered bits. The
word at offset *j* is window bits *j* + 1 to *j* + 128. Its last bit is
always in the newer word, which keeps the delay from the lane word that
completes a shifted word at five cycles whatever the offset. The in-frame
check counts the errors of the first 48 bits of the word at the mark's
position one stage after the shifter, as the receive aligner does for the FAS.
Alone, the unit synthesizes to about 10,700 cells with about 760 ps of slack
at 320 MHz, where the worst path picks the earliest match after the held
offset for a leave (``make synth-unit-dsn_rx_lane_align``).

The transmit side needs no lane logic. ``dsn_tx_overhead`` gives the
overhead of the row that starts in the current word, and the gearbox puts it
into that word's quarter (quarter 0 of word 0, 3 of word 63, 2 of word 127
and 1 of word 191), where the row layout leaves 16 zero bytes.

Lane FIFOs and reassembly
~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane FIFO (``dsn_rx_lane_fifo``) keeps its words in one
fakeram7_64x256, two lane words a row. The macro has one port, so it takes
writes and reads on alternate cycles. A tail queue of four words in flops
pairs the incoming words for the macro, and a head queue of four words in
flops is what the reassembly reads. While the macro and the tail are empty a
word goes straight into the head. The oldest word that a FIFO holds is then
readable one cycle after its push, whatever the fill, and the last lane,
whose FIFO is nearly empty, always sees the same two-cycle delay through the
FIFO and the read register. The tail moves into the head while nothing waits
in the macro, and goes to the macro on a write slot once it holds three
words. A read slot fetches a row when the head has room for the pair,
counting a pop in the same cycle, because the pair lands a cycle later. The
first versions of these rules let the head run dry behind a word in the
macro, and the tail overflow when pops came on every other cycle. The FIFO
proof found both. A FIFO holds 136 words (128 in the macro and 8 in flops).

The reassembly (``dsn_rx_lane_reassembly``) follows the steps of the
specification. It keeps the start position ready as the position of lane 0's
last word plus 65, so that the start cycle itself can write a lane that leads
lane 0 by exactly the limit. It reads in every cycle in which all four heads
are valid and puts the words in logical order in the same cycle, from a map
taken at the start, so the read register is the unit's output. The MFAS
copies are taken from the words read, which compares them at matching
positions. The skew comes from the FIFO levels through three register
stages. A FIFO reaches 65 words when the skew first exceeds the limit, and
about 70 by the time the lock drops, well short of its 136.

In one-lane mode the unit's clock is gated off and its outputs keep their
reset values. The lane mode is taken while the receive datapath is in reset,
so the first cycle after that reset already runs in the new mode. Alone, the
unit with its four lane aligners synthesizes to 79,035 cells and four macros,
with 216 ps of slack at 320 MHz on a path from the ``enable_i`` input and
737 ps between registers (``make synth-unit-dsn_rx_deskew``).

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

Whether a block is decoded is decided in ``dsn_sched_period``. A block
becomes decoded when its last word arrives, but not if its flags were already
taken for its departure (F_LEAD cycles before its first word leaves), since a
block that starts to depart before it is complete never gets its row set
decoded. Taking the flags also freezes the block. A flush clears the decoding
of every block that is not frozen. Frozen blocks have had their flags sent,
and their remaining words leave with those flags.

Protection is decided later, in ``dsn_sched_flags``, when the flags are taken.
A decoded block is protected after a chain start or after a settled block, and
it settles itself when it is protected or its row set is all zero. The unit
keeps one settled bit and block number per tag. The period module sends flag
requests in block order (a block waits while the block before it is pending),
so the bit of the previous block is always written before it is read, even
when several blocks freeze at one period start.

A line stop also takes the protection away, because no period starts during
it and the blocks in the window lose decoding. The period module sees every
arriving word, so it counts the quiet cycles there and needs no extra wiring.
The count saturates one short of T_STOP, and every further quiet cycle is a
stopped cycle. Each block record has a stop bit, which is cleared when its
first word arrives and set in any stopped cycle until its flags are taken for
the departure. The flag request carries the bit, and ``dsn_sched_flags`` does
not protect a block that has it. Such a block still settles when its row set
is zero, so protection returns as after a flush. For example, when the line
goes quiet at the end of a burst, the last blocks in the window take their
flags during the stop and all leave flagged unprotected.

The flags of a block can go out before that cycle, when it freezes at a
period start or its slot is given to a new block. If the line stops between
then and the departure, the period module sends a second request for the
block in the departure cycle, and the flags unit answers it with no
protection and no rows. The deframer keeps the later flags. The flags unit
keeps a clean bit per tag, so the block stays settled only if its row set was
zero. Rows counted in ``UNCORR_ROWS`` at the first request stay counted.

A decoded block is protected only when its set has been live in four periods,
at *d* = 0, 1, 2 and 3. We keep two bits per block record for this in
``dsn_sched_period``. The first is set when the sequencer decides in pass 1
that set *k* is live, which it reports with the tag of set *k*. The second is
set at the period start where the block is at *d* = 3, if the block is not
frozen then. The period module takes that bit itself and not from the
sequencer, because a sequence that runs on past a period start delays the
next one. A set that was live at *d* = 0 and is still open at *d* = 3 was also
live in between, because a block that loses its decoding to a flush is not
protected anyway, so the two bits are enough. The flag request carries both,
and ``dsn_sched_flags`` does not protect a block that misses one. The settled
rule does not change, so a short block whose row set is zero still lets the
next block with four periods be protected. For example, at the default *L* a
line with a few idle cycles in every period makes the first word of a block
depart before *s* + T_SCHED of its fourth period. The block freezes at that
period start, its second bit stays clear, and its words leave flagged. A
sequence abandoned in an overrun before it decided on set *k* leaves the
first bit clear, which errs on the side of no protection.

Both bits are cleared in the cycle after a new record for the tag, and a
flush clears them for every block that is not frozen. The clears are taken
from the registered period start, partial record and flush, to add no logic
to the paths from the incoming word. A set that lands in the same cycle can
only be for the block that had the tag before, so the clear wins.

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
marks every mapping stale, and a stale mapping is never reused. A block that
completes in the last words before the flush is a trap here, because its
column load comes out of the arrival pipeline a few cycles after the flush.
The scheduler drops that load, since the block's own mapping is already
stale. Mapping a slot from it would look fresh to the block with the same tag
and number after the relock, which would then add its rows to the old column
half. It would also take a turn of the slot rotation, so that a later block
evicts a set that is still live.

The same restart can give a new block the tag of a block whose words are
still in the window and whose flags were not sent yet. The scheduler then
sends flags for the old block first, as an orphan with no protection and no
rows, which is what the flush left it with.

The deframer keeps one set of row flags per tag, so the reverse matters too:
flags of a new block must not land while words of an older block with the
same tag are still to leave. Within one lock that cannot happen, because the
block eight numbers back left long before. After a flush it can. For
example, when the lock comes back in mid-block, the partial block gets a
record but no slot, and its tag may still own the stale slot of a frozen old
block. The next allocation evicts that slot and sends the partial block's
flags (no protection) while the old block is still departing, so its last
words would leave flagged although it kept its protection. A slow line
before a flush and a fast one after it can do the same through a freeze by
age.

``dsn_sched_period`` therefore holds back the flags of every unprotected
block recorded since a flush, unless the block itself departs, until every
word from before the flush has left. That is *L* cycles after the flush, or
earlier once 2,560 words have arrived since, because then the window has
pushed the last old word out. A later flush starts the wait again and keeps
the blocks already held. The held flags carry no rows, so an eviction in the
wait drops nothing, and a block recorded before the flush never waits for a
held block with the previous number. Decoded blocks of the new lock freeze
only after the wait (the first is at least 510 words behind the lock), so
decode results and the watchdog do not move. A protected block recorded
after a flush is at least three blocks into the new lock and sends its flags
at least five blocks later, by which time the window has turned over.
Orphans are not held. After two flushes close together, the orphan of a
block recorded after the first one can still land on the last words of a
frozen block from before it, which the known issues of the README describe.

The RS decoder finishes every row whose last word arrived before a flush.
Only the row in mid-arrival is dropped, because its words after the flush
belong to another stream.

The deframer keeps the RS results of the last 16 frames and finds them by a
frame tag, not by the MFAS. The RS decoder counts the frame starts that
arrive, and the deframer counts those that depart. Every stored word departs
once and in order, so both counts give a frame the same tag. With the MFAS as
the key, a new stream after a flush could give a decoded frame the place of an
older frame that is still departing. For example, a decoded frame of the new
stream with MFAS 36 would take the place of an old frame with MFAS 100 (both
are 4 mod 16), and the old frame's words would leave without their
uncorrectable flags.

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

Arrival row syndromes are mapped to their slots as they come in and land in
the store one cycle later. The decode core passes the block completion to
the scheduler one cycle late as well, so a set is never issued before its
last row is in. The column half of the next set reaches the store one cycle
after the completion, because the scheduler maps it to a slot from the
completion, which it registers on the way in (see Unit borders). Inside a
lane, the updates of one cycle that hit the same entry are merged first, so
that every entry takes at most one of them and an OR replaces the XOR of
each source. Each set of a lane has its own clock
gate, opened only in a cycle that writes the set, and each queue gates the
clock of its array in cycles without input. The state of a set that takes no
write therefore holds without clock edges, and the result is the same as
without the gates.

The scheduler walks the passes in the order ``d = 2, 0, 3, 1``. It issues a
set only when nothing can still be on its way to that set, because decoding
a set must see every flip of the sets before it in the sequence. Pass
boundaries drain everything, and the nonzero flags of every live set are
captured there for the crossing veto. Groups whose 16 states are zero are
skipped in the issue logic, so a quiet window costs a few cycles a pass.
Decoders are clocked through ``dsn_clock_gate`` and run only while groups are
in flight.

In an overrun the sequencer stops issuing at *s* + T_ISSUE, but the crossing
updates already on their way are never dropped. A flood on one store lane
drains at one update a cycle, so the sequencer can still be waiting for a set
at the next period start. That start then abandons the sequence and counts the
overrun, and the next sequence begins once the queues are empty. Data flips do
not wait behind the store queues, and a set stops taking updates once its
block is frozen, so neither the departing words nor the row flags see the late
updates. The assertions ``flips_sent_a``, ``flips_landed_a`` and
``frozen_drained_a`` check this, while ``updates_landed_a`` asks for empty
queues at T_SCHED only after a sequence that ended in time.

Crossing updates go back to the store through a router (``dsn_sched_route``).
On the way in, every flip of a decoded group gets its target lane and entry
and its rank among the flips that the decoders offer for the same lane. The
rank is a popcount of pairwise lane compares, so no count runs through the 48
flips in order. A flip's wave is its rank divided by four and its port is the
rank modulo four. Each lane sends its next wave in every cycle in which its
queue is ready, and the group is done once every lane has sent its last wave,
so a group with at most four flips in each lane leaves in one cycle. The
vetoes come late in the cycle and only clear valid bits, so a vetoed flip
leaves its port empty for one wave.

When the router is idle, an arriving group is picked in the cycle it arrives.
Otherwise it waits in a buffer of ``OUTSTANDING`` entries and then in a pick
register, and its crossing deltas are looked up on the way into that
register. The updates and the done pulse leave from registers. Picking at
once keeps the drain before a dependent set as short as it was with
unregistered updates, which the four-pass schedule needs at the operating
point (the last issue of a busy period comes within a few cycles of
T_ISSUE).

The router samples each lane's ready a cycle before the pick, so an update
can reach the store two cycles after the ready it was sent on. The store
therefore drives ``lane_ready_o`` straight from a register, and when it is
high in cycle t the lane takes four updates in each of the cycles t, t + 1
and t + 2. A queue of depth D is ready only up to a level of D − 9, because
it grows by at most three entries a cycle (four in, one out). Every queue
asserts that it never drops an update, and no combinational path runs from
the store through the router and back.

The component decoder is a pipeline of ``BCH_LATENCY`` stages with one
request a cycle. It solves the error locator in closed form and finds roots
from constant tables after moving the polynomial to a normal form, so there
is no Chien sweep. At the formal size it takes the t = 2 locator
``dsn_bch_locator_t2``, which reads S1 from ``syndrome_i[0]`` and S3 from
``syndrome_i[1]``, gives in ``root_o`` the locators α\ :sup:`e` of up to two
errors in any order with 0 for a missing one, raises ``locator_ok_o`` when a
set of at most two exponents in 0 to 30 gives those syndromes, and runs in
six stages, stage *j* loading when ``stage_valid_i[j]`` is high.

Unit borders
------------

The aligner, the arrival unit, the scheduler, the store, the component
decoders and the window memory are each synthesized and laid out alone, so a
signal between two of them should leave a register and meet little logic on
the far side before its next one. The borders below are registered that way.

.. list-table::
   :header-rows: 1

   * - Border
     - Signals
     - Driver side
     - Receiving side
   * - Aligner to scheduler
     - ``word_i`` framing fields (valid, flush, address, word and frame
       index, lock, mode)
     - Output registers of the aligner
     - Input register ``word_q`` of the scheduler
   * - Arrival unit to scheduler
     - Column event (valid and block tag of a column load)
     - ``complete_o`` registers of the arrival unit
     - Decode core register ``complete_q`` and the scheduler's input
       register ``col_event_q``
   * - Arrival unit to store
     - ``col_load_o`` column states
     - Accumulator and a buffer select registered a cycle after the
       completion
     - Slot write of the column load

The scheduler takes the framing fields of the word a cycle late, so all its
period and block times run one cycle behind the line. Every comparison it
makes is between two of its own times, so freezing, row flags and
protection come out as the specification gives them. The one fixed time is
the end of issue at *s* + T_ISSUE, which the sequencer reaches
``WORD_DELAY`` cycles earlier by its own count, so every flip still lands by
*s* + T_SCHED. Against the window memory's departures, though, the row
flags of a block now go out F_LEAD − 1 cycles ahead of its first word, one
cycle later than before. The column states are delayed in the arrival unit rather than
in the store, where the accumulator holds them anyway until its next block
starts.

The other borders of the decode core still carry logic on both sides in one
cycle. The crossing updates go from the router's registers straight into
the store's merges, and the decoders' responses straight into the vetoes and
the router's pick. An input register on either adds a cycle to every drain
between dependent sets. Both were tried, the update register alone and
with the response register, and either way the core bench's directed
overrun case failed: the period after the held one still issued at *s* +
T_ISSUE and overran, where the design without them recovers in that period.
The issue decision of the sequencer selects the store's read entry, and the
read state passes through the scheduler into the decoders' input registers.
The nonzero flags of the store reach the sequencer's budget and skip logic
through an OR over the lanes. The column slot, the slot clear and the
column valid leave the scheduler's period logic unregistered. Cutting these
changes the issue timing of every group and is not done yet.

Pass order
----------

The staircase literature decodes the window from the newest block to the
oldest. We keep ``d = 2, 0, 3, 1`` because it never decodes neighbouring
sets back to back and, in a block's last period, runs its row set after its
column set. We compared it with ``d = 0, 2, 1, 3``, which starts with the
newest set and also ends with the row set, on the model at the register
defaults (P = 4, ``VETO_PASSES`` = 2) and with G_MAX = 384. The figures are post-FEC payload bit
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

Invariants and how they are proved
----------------------------------

The requirements rest the decoder's correctness on three invariants:

1. Every stored syndrome equals the syndrome recomputed from the stored bits.
2. Every flip comes from a decoder result that leaves its component's
   syndrome zero.
3. Output order and latency never vary.

A proof of the whole receive decode path in one wrapper would have to reach
a block period plus a latency (128 + 256 cycles at the formal size), which
the solvers cannot do. We therefore prove each unit on its own at the formal
size (``DSN_CFG_FORMAL``) against the units around it, and join the results
by assume-guarantee. Every property that one link assumes at a border is, in
the same file, a property that the link on the other side of the border
asserts. These shared checkers are in ``dv/formal/links``.

.. list-table::
   :header-rows: 1

   * - Link
     - Guarantee
   * - 1, arrival unit
     - The row states and column loads that it sends for a component add up
       to the syndrome of the bits of the words it took in, which are the
       words that the window memory stores
   * - 2, scheduler, router and vetoes
     - Every flip sent to the window memory comes from a corrected, not
       vetoed decoder response, and the own and crossing deltas sent to the
       store are the position states of exactly those flips, each once, to
       the right set and component
   * - 3, syndrome store
     - Each component holds the XOR of what was sent to it
   * - 4, window memory
     - Each arriving word is stored as it came, each flip is applied exactly
       once, and words depart in arrival order at arrival + *L*
   * - 5, component decoder
     - A corrected result's flips add up to the request state, so they leave
       the component zero

The invariants follow from the guarantees like this:

* Invariant 1. By link 3 a component holds the XOR of what it was sent. By
  links 1 and 2 that is the syndrome of the words that arrived plus the
  states of the flips that were sent to the window memory. By link 4 the
  stored bits are exactly those words with those flips applied, once each.
* Invariant 2. By link 2 every flip belongs to a corrected response that no
  veto touched, and by link 5 such a response leaves the state that was
  decoded at zero. Invariant 1 makes that state the state of the stored
  bits.
* Invariant 3. Link 4 alone, since departure is timed from arrival and the
  decoding never holds a word back.

Each border has one checker module in ``dv/formal/links``. Its properties
are asserted in the proof of the link that drives the border and assumed in
the proof of the link that takes it, and the path simulation asserts all of
them.

.. list-table::
   :header-rows: 1

   * - Border
     - Properties
     - Asserted by
     - Assumed by
   * - Aligner to arrival unit and window memory
       (``dsn_border_arrival_window``)
     - ``addr_next``, ``word_gap``, ``valid_ahead``
     - Simulation only, because the aligner is not part of the path
     - Link 1
   * - Arrival unit to store (``dsn_border_arrival_store``)
     - ``rows_used``, ``rows_fit``, ``load_with_complete``
     - Link 1
     - Link 3
   * - Scheduler to store (``dsn_border_sched_store``)
     - ``upd_in_margin``, ``slots_legal``, ``clear_idle``
     - Link 2, for the router's crossing updates only
     - Link 3
   * - Decoder to scheduler (``dsn_border_decoder_sched``)
     - ``order_valid``, ``order_tag``, ``shape``, ``explains``
     - Link 5
     - Link 2
   * - Scheduler to window memory (``dsn_border_sched_window``)
     - ``flip_hold``, ``flip_shape``
     - Simulation only
     - Link 4

The data flow has one loop: the scheduler reads a state from the store,
the decoder decodes it, and the scheduler sends the deltas back to the
store. The chain is still not circular, because no property on that loop
says anything about the values that the store holds. The decoder's
guarantee holds for any request state, the scheduler's holds for any state
it reads and any response that explains its request, and the store's holds
for any values sent to it. The border properties on the loop are about
slots, margins, clears and the shape of responses, and each is proved on
its driving side with the other side left free (the router proves the
ready margin for any lane ready sequence, for example). Invariant 1, the
only statement about stored values, is a conclusion of the chain and is
assumed by no link.

Not every link is proved yet, so the chain has gaps, and we list them here.
The arrival unit (1), the store (3) and the decoder (5) are proved
unbounded. Of link 2, the result stage is proved unbounded (only corrected, not
vetoed results pass their flips on, and each own clear carries the states of
its flips), and so is the router for its crossing deltas, with a buffer of
four groups. The core builds the router with 32, and the proof at 32 was
undecided when stopped. The flip addresses (``dsn_sched_addr``), the
column-load and clear slots and the pipe that carries the stored state from
the store to the decoder and the result stage have no proof, so
``clear_idle`` and the scheduler to window memory border are checked in
simulation only.
Of link 4, the flip queue of a macro (``window_rmw``) and the departure
timing (``window_departure``) are proved unbounded, but only at reduced
sizes (a queue of 4 over 2 rows of 8 bits, and a 7-bit time with *L* of 64,
100 and 127), and the order of words through the banks is proved from reset
to step 19 with the timing cut and no flips (``window_memory``). A full window, the early departure on
overwrite, a flush and flips through the whole memory are not proved. The
scheduler's choice of which decodes to issue, and whether the decoding
converges, play no part in the three invariants and are not proved.
``dv/formal/README.rst`` gives each proof with its engine, depth and time.

The whole path is also run in simulation at the formal size
(``make test-rxpath``, ``dv/unit/rxpath``). The testbench sends random
staircase blocks with random bit errors and short bursts through
``dv/formal/dsn_rx_decode_path_formal.sv``, with gaps, a line stop, an RS
multiframe and the switch back, a flush with a restart at another frame
position and resets under traffic, at the default, the smallest and a long
*L*. It keeps its own copy of the window bits, written from the interface
specification (the small code and layout), and applies every flip that the
window memory takes. It checks invariant 1 for every component of every set
whose two blocks it holds whole, in every cycle in which the store queues
are empty and no decode or flip has been in flight for 16 cycles, invariant
2 at every flip group, and invariant 3 with the stored data and frame fields
at every departure. It also checks two links on their own: every row state
and column load that the arrival unit sends must be the state of the words
it took in (link 1), and every store component, once its slot has been quiet
for four cycles, must hold the XOR of what was sent to it since the slot was
cleared (link 3). The border checkers are bound in with every property
asserted. It runs in Verilator and in the project's simulator.

To see that the testbench can fail, ``make rxpath-faults`` runs it on copies
of the tree under ``build/rxpath-faults``, each with one line of the RTL
changed as listed in ``dv/unit/rxpath/faults.tsv``. These are deliberate
test bugs, never applied to the product. A fault counts as caught only when
its copy builds and a check of the testbench or an assertion fails.

.. list-table::
   :header-rows: 1

   * - Fault
     - Unit
     - Testbench checks that fail
     - First failure in Verilator
   * - Every word departs one cycle late
     - ``dsn_window_departure``
     - Invariant 3
     - ``a_lookup_tracks`` of the unit
   * - A crossing delta into the older set goes to the newer one
     - ``dsn_sched_route``
     - Invariant 1
     - Invariant 1
   * - The flips of a run are applied twice
     - ``dsn_window_rmw``
     - Invariant 3 (stored data at departure)
     - ``a_cancelled_pairs`` of the unit
   * - A vetoed result is applied
     - ``dsn_sched_veto``
     - Invariants 1, 2 and 3, and flips into words that have left
     - ``frozen_drained_a`` of the scheduler
   * - An arrival row state goes to the next component
     - ``dsn_sc_arrival``
     - Arrival row states (link 1), invariants 1 and 2
     - Arrival row states
   * - A flip is sent to the neighbouring bit of its word
     - ``dsn_sched_addr``
     - Invariants 1 and 2
     - Invariant 2
   * - A corrected result names the neighbouring position
     - ``dsn_bch_decoder``
     - Invariants 1 and 2, and ``explains`` of the decoder border
     - ``flips_explain_state_a`` of the unit
   * - The store lane drops every column load
     - ``dsn_store_lane``
     - Store inputs (link 3), invariants 1 and 2
     - Store inputs

Verilator stops at the first failed assertion, while the project's
simulator goes on, so the third column is read from the latter, whose log
sums the failures by check. Both simulators failed on every fault.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Shortest period at one word a cycle
     - 504 cycles
   * - Last issue cycle of a period (T_ISSUE)
     - 456
   * - Every flip landed (T_SCHED)
     - 496
   * - Counted groups per period (G_MAX)
     - 384, three passes over four sets
   * - Decodes per period, four passes, nothing skipped
     - 8,160 against 16 × 456 lane slots, so four passes rely on skipping
   * - Default L
     - 2,541 cycles
   * - Window memory
     - 2,560 words, 20 fakeram7_256x256 macros
   * - Syndrome store
     - 5 × 510 × 32 bits in flops

The requirements ask for three passes over the window's 2,040 components in
every block period, which is 384 groups of 16, and G_MAX is set to exactly
that. Since a group that counts must also be issued unless it only holds
states that already failed, the sequence of a busy period needs about 384
cycles of issue plus its waits, and T_ISSUE at 456 leaves room for them.

The sequence of a period starts 4 to 7 cycles after *s*, behind the
scheduler's input register and the period logic. A group takes one cycle.
Before a set whose inputs the previous set updates, and at every pass start,
the sequencer waits until the crossing updates have landed. That is 12
cycles after the last group when the store queues are short (the ten decoder
stages, the result stage, the router and the store queue), and up to about
22 when the flips of set *k* have filled the queues of set *k* - 1. With
four live sets a pass waits once, at its start. In the periods after a lock
set *k* - 3 is often not live, sets *k* and *k* - 1 then follow each other,
and a pass waits twice. These cycle counts were read from a simulation with
a temporary trace of the sequencer, which is not part of the testbench.

Three cases set the constants. After a lock, the first periods have a
nonzero state in nearly every group, so they count G_MAX groups and lose the
most cycles to waits. In ``overrun_lock_4.5e-3`` the longest of them issued
its last group at *s* + 446. It had three live sets, so the budget ran for
four passes, with 328 groups issued and 56 more counted but skipped as
failed. In steady state at the operating point the periods of ``post_fec_4.5e-3``
count 164 to 323 groups (256 in the median period) and issue their last
group by *s* + 402, so a budget of 320 could end one of them early.
The newest block also completes after *s* in 124 of the 128 periods of a
multiframe, because the parity of its last row comes at the end of a frame
row in which the next block has already started. At one word a cycle this is
at most 58 cycles after *s*, and the sequencer decodes set *k* - 2 while it
waits. When line gaps push the completion towards C_WAIT, the rest of the
period no longer fits, so a period whose newest block completes after C_LATE
runs one pass fewer when P is 3 or more, and vetoes at most P - 2 passes so
that its last pass stays free of the veto. A newest block that is not
complete by C_WAIT costs the same wait without adding a set, and with three
live sets four passes after it do not fit, so such a period also runs one
pass fewer. The core bench's cases with the newest block at *s* + C_WAIT and
one cycle later, after a lock, issue their last group by *s* + 440 and *s* +
373. With P of 1 or 2 the period is short enough to keep every pass. That
never happens at one word a cycle. At two valid words in three blocks
complete by about *s* + 88, which C_WAIT = 96 still takes, and the late ones
lose a pass.

T_ISSUE leaves 40 cycles before T_SCHED for the decoder pipeline and the
flip queues of the window memory. In the same runs the window memory had
taken the last data flip of a period at most 27 cycles after the last issue,
and the core bench's directed overrun case, which floods the flip queues up
to T_ISSUE, checks that every flip lands by T_SCHED.

With G_MAX at 320, two passes and a half, the budget also cut steady-state
periods short. ``make model-ber-streams`` runs the model at 4.5 × 10⁻³ and
the register defaults on named streams of about 5.2 × 10⁷ payload bits each,
counted after a warm-up of 60 frames, and fails on any payload bit error.
On 48 streams G_MAX 320 left 2 wrong bits in one flagged row of stream s30,
and 384 left none. On 200 streams (``MODEL_BER_STREAMS=200``) 320 ended a
period early in 179 streams and left 22 wrong bits in six of them, while 384
ended none early and left 6 wrong bits in three flagged rows of stream s122,
which no budget causes (see the known issues in the README).

Earlier runs of the model (``make model-ber``, three seeds of about 1.0 ×
10⁸ payload bits, P = 4) gave the post-FEC payload bit errors below, summed
over the seeds, at one word a cycle unless the row says otherwise. They were
made before ``VETO_PASSES`` was capped at 2, which now makes 3 act as 2, and
with the earlier T_ISSUE, which the model does not use.

.. list-table::
   :header-rows: 1

   * - Setting
     - ``VETO_PASSES`` 0, 1, 2, 3
   * - G_MAX 384, 352, 336 or 320
     - 0, 0, 0, 0
   * - G_MAX 304
     - 2, 0, 0, 54
   * - G_MAX 288
     - 2, 2, 0, 1,101 (63 rows unflagged)
   * - Two words in three, G_MAX 320, C_WAIT 96, one pass fewer after 64
     - not run, not run, 0, not run
   * - Two words in three, G_MAX 320, C_WAIT 64
     - not run, not run, 7,994 (23 rows unflagged), not run

The runs at two words in three used a variant of the model's operating-point
program with a gapped line and are not a make target.

Test plan
---------

The design is checked at two levels. The unit benches take the hardest units
alone: the component decoder against an independent decoder
(``dv/unit/bch``), the RS codec against vectors from the galois and reedsolo
packages (``dv/unit/rs``) and the decode core against the window model
(``dv/unit/core``). The top-level harness (``dv/tb``) drives the DSP, client
and APB ports of both builds and compares every transmit word and every
client word with the reference model in ``dv/model``. ``make test`` runs the
unit benches and the CI set of top-level tests on the full and the lite
build. Those start from random register values. It also starts the RTL of
both builds from unknown values in the simulator and runs reset and a short
stretch of traffic with every assertion on (``test-xstart``, described with
the gate-level simulation in ``doc/implementation.rst``).
``test-rxpath`` runs the receive decode path at the formal size in both
simulators, with the checks of the three invariants described above.

Coverage
~~~~~~~~

The unit benches and the top-level binaries of ``make test`` are built with
Verilator's line, branch and user coverage, so the CI run leaves coverage
data behind. ``make coverage`` merges those data, runs only a bench whose data
are older than its binary, and fails when fewer than 90% of the RTL's lines
or of its branches are hit over all runs, or when a cover point below has no
hit. The figures are Verilator's own (``verilator_coverage --write-info``);
the tables by file are left in ``build/coverage``.

Exclusions are made in one place, ``dv/cover/coverage.vlt``, with their
reasons. They are the simulation models of the SRAM macros in
``rtl/macros``, the generated constant tables (``dsn_gf_tables_pkg`` and
``dsn_rs_tables_pkg``), and the assertion-only code
between ```ifndef SYNTHESIS`` and its ```endif``, whose line ranges the build
writes from the RTL. A line that no test reaches gets a test, not an
exclusion, unless it cannot be reached.

Cover points
~~~~~~~~~~~~

Cover points are SVA ``cover property`` statements in ``dv/cover``, bound to
the RTL modules by name, so no RTL file carries them. Each must be hit at
least once over the merged data.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Hit by
   * - ``c_rst_n_traffic``
     - rst_n asserted while both directions carry traffic
     - ``reset_rst_n_traffic``
   * - ``c_tx_reset_traffic``
     - CTRL.TX_RESET taking hold under transmit traffic
     - ``mf_jump``, ``regs_first_access``, ``reset_soft_both``, ``reset_tx_traffic``
   * - ``c_rx_reset_traffic``
     - CTRL.RX_RESET taking hold under receive traffic
     - ``reset_rx_traffic``, ``reset_soft_both``
   * - ``c_apb_read_error``
     - A read outside the map answered with pslverr_o
     - ``regs_pslverr``
   * - ``c_apb_write_error``
     - A write outside the map answered with pslverr_o
     - ``regs_pslverr``
   * - ``c_early_departure``
     - A word leaves the window early
     - ``early_departure``
   * - ``c_overrun``
     - A period's sequence abandoned (event to the monitor)
     - ``overrun_one_lane``
   * - ``c_underrun_fill``
     - A fill word placed after the client has sent data
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``
   * - ``c_irq_oof``
     - Interrupt cause 0, OOF entered
     - ``oof_lof_relock``, ``reset_tx_traffic``
   * - ``c_irq_lof``
     - Interrupt cause 1, LOF raised
     - ``oof_lof_relock``
   * - ``c_irq_mf_lost``
     - Interrupt cause 2, multiframe lock lost
     - ``mf_jump``, ``oof_lof_relock``, ``reset_tx_traffic``
   * - ``c_irq_uncorrectable``
     - Interrupt cause 3, row or codeword uncorrectable
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``
   * - ``c_irq_signal_degrade``
     - Interrupt cause 4, signal degrade raised
     - ``signal_degrade``
   * - ``c_irq_overrun``
     - Interrupt cause 5, overrun
     - ``overrun_one_lane``
   * - ``c_irq_early_departure``
     - Interrupt cause 6, early departure
     - ``early_departure``
   * - ``c_irq_tx_fill``
     - Interrupt cause 7, transmit fill word
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``
   * - ``c_irq_rx_mode``
     - Interrupt cause 8, receive mode changed
     - ``rs_8_errors``
   * - ``c_irq_clear_meets_cause``
     - A write-one-to-clear in the cycle its cause sets the bit
     - ``regs_irq_w1c``
   * - ``c_oof``
     - Out of frame after five bad alignment words
     - ``oof_lof_relock``, ``reset_tx_traffic``
   * - ``c_lof``
     - LOF raised after 16 frame times out of frame
     - ``oof_lof_relock``
   * - ``c_lof_cleared``
     - LOF cleared after 16 frames in frame
     - ``burst_1000``, ``burst_1000_parity``, ``clock_gating_1e-4``
   * - ``c_relock_same``
     - In frame again at the old position
     - ``oof_lof_relock``
   * - ``c_relock_new``
     - In frame again at a new position
     - ``reset_tx_traffic``
   * - ``c_mf_jump``
     - An MFAS that does not follow the last one while locked
     - ``fas_errors_operating_point``, ``loop_ber4.5e-3_full``, ``loop_ber4.5e-3_gapped``
   * - ``c_mf_lost``
     - Multiframe lock lost
     - ``mf_jump``, ``oof_lof_relock``, ``reset_tx_traffic``
   * - ``c_rx_mode_change``
     - Receive mode changed
     - ``rs_8_errors``
   * - ``c_group_skip_zero``
     - A set loaded with zero groups left out
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``, core bench
   * - ``c_group_skip_failed``
     - A counted set loaded with failed groups left out
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``, core bench
   * - ``c_early_stop``
     - Sequence ended at a pass start with every live set zero
     - ``burst_1000``, ``burst_1000_parity``, ``clock_gating_1e-4``, core bench
   * - ``c_quiet_period``
     - Nothing to decode at the first pass start
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``, core bench
   * - ``c_group_budget_reached``
     - G_MAX groups counted, sequence ended
     - ``fas_errors_operating_point``, ``loop_ber4.5e-3_full``, ``loop_ber4.5e-3_gapped``, core bench
   * - ``c_overrun_issue_end``
     - Issue stopped at T_ISSUE with groups left
     - ``overrun_one_lane``, core bench
   * - ``c_short_not_live``
     - One pass fewer in a period whose set *k* turned out not live
     - core bench
   * - ``c_overrun_period_start``
     - Sequence still running at the next period start
     - ``one_lane_clean``
   * - ``c_veto_block_column``
     - Flip into a block that may not change, column side
     - ``align_offsets``, ``burst_1000``, ``clock_gating_1e-4``, core bench
   * - ``c_veto_block_row``
     - Flip into a block that may not change, row side
     - none
   * - ``c_veto_crossing_prev``
     - Crossing veto into set j-1
     - ``fas_errors_operating_point``, ``loop_ber4.5e-3_full``, ``loop_ber4.5e-3_gapped``, core bench
   * - ``c_veto_crossing_next``
     - Crossing veto into set j+1
     - ``fas_errors_operating_point``, ``loop_ber4.5e-3_full``, ``loop_ber4.5e-3_gapped``, core bench
   * - ``c_veto_check_bits``
     - Miscorrection caught by the two extra check bits
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``, core bench
   * - ``c_fifo_full``
     - Client FIFO full
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``
   * - ``c_fifo_full_refused``
     - Client word refused with the FIFO full
     - ``align_offsets``, ``burst_1000``, ``burst_1000_parity``
   * - ``c_fifo_empty``
     - Client FIFO drained empty
     - ``tx_client_stop``
   * - ``c_mode_switch_first_frame``
     - TX_MODE written in the first frame of a multiframe
     - ``regs_read_write``, ``tx_mode_positions``
   * - ``c_mode_switch_middle``
     - TX_MODE written in a middle frame
     - ``tx_mode_positions``
   * - ``c_mode_switch_last_frame``
     - TX_MODE written in the last frame
     - ``tx_mode_positions``
   * - ``c_mode_announced``
     - New transmit mode announced at a multiframe start
     - ``tx_mode_positions``
   * - ``c_mode_applied``
     - Announced transmit mode applied at a multiframe start
     - ``tx_mode_positions``

``make coverage`` measured 93.9% of lines and 98.6% of branches over all runs
(full build 93.6% and 95.4%, lite build 94.4% and 95.8%, unit benches 99.8%
and 100%), with 42 of the 46 cover points hit. That run predates the overrun
tests. ``overrun_one_lane`` has since reached ``c_overrun``,
``c_irq_overrun`` and ``c_overrun_issue_end`` in its own run on the full
build, and ``make coverage`` has not been run again.

The overrun tests put three errors into every second or third row of one
block, all in columns that are multiples of 16. Every row component is then
corrected with flips whose crossing updates all go to lane 0 of the next set,
so one store lane takes a few hundred updates while the rest of the sequence
waits. At BER 2e-3 with every second row this leaves groups to issue at
T_ISSUE, and the period is abandoned. On a clean line with every third row
(``one_lane_clean``) the sequencer is still waiting for the next set at the
next period start, which abandons the sequence and reaches
``c_overrun_period_start``. ``c_veto_block_row`` can never be reached: the
sequencer issues only groups of a set whose row side is open, which is proved
unbounded at both sizes (``sched_issue.row_formal`` and ``row_full`` in
``make formal``). The veto stays as a safety check, with an assertion, and
``dv/cover/known_gaps.txt`` lists the point with the proof as its reason.
