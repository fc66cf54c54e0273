Daisen-FEC interface specification
==================================

Daisen-FEC sits between a coherent DSP and a 100G-class client. On transmit it
takes a gapped 512-bit client stream, builds frames, encodes them with a
rate-239/255 staircase code or with RS(255,239), scrambles them and hands one
512-bit word to the DSP in every cycle the DSP is ready. On receive it finds
the frame in the DSP's hard-decision words, descrambles, decodes over a
five-block window and delivers the client words at a latency that is constant
in cycles. Everything runs on one clock.

The receive line comes either as one 512-bit word or, in four-lane mode, as
four lanes of 128 bits, each with its own valid and skewed against the others.
In four-lane mode a deskew unit aligns every lane on its own marks and joins
the lanes into frame-aligned words before the receive aligner sees them.

This document specifies what is seen at the ports and registers. The model and
the tests are written from it. Where it leaves an order or a choice free, it
says so.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 320 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low. Assertion is asynchronous. Release is synchronized
       inside the block, which leaves reset at the second rising edge of
       ``clk`` after ``rst_n`` rises.
   * - ``test_mode_i``
     - in
     - 1
     - Holds every internal clock gate open. Tie low in operation.
   * - ``rx_line_valid_i``
     - in
     - 4
     - Receive line valid. There is no ready: the line cannot stall. In
       one-lane mode bit 0 qualifies the whole word and bits 3:1 are
       ignored. In four-lane mode bit *k* qualifies lane *k*.
   * - ``rx_line_data_i``
     - in
     - 512
     - Receive line word, hard decisions. In four-lane mode lane *k* is
       ``rx_line_data_i[128k+127:128k]``.
   * - ``rx_client_tvalid_o``
     - out
     - 1
     - Receive client word valid. There is no ready.
   * - ``rx_client_tdata_o``
     - out
     - 512
     - Receive client word
   * - ``rx_client_tlast_o``
     - out
     - 1
     - Last client word of a frame. Low while ``rx_client_tvalid_o`` is low.
   * - ``rx_client_tuser_o``
     - out
     - 4
     - Flags of the client word, see `Receive client flags`_. All zero while
       ``rx_client_tvalid_o`` is low.
   * - ``tx_client_tvalid_i``
     - in
     - 1
     - Transmit client word valid
   * - ``tx_client_tready_o``
     - out
     - 1
     - Transmit client ready. A word is taken in every cycle with both high.
   * - ``tx_client_tdata_i``
     - in
     - 512
     - Transmit client word
   * - ``tx_line_ready_i``
     - in
     - 1
     - The DSP takes a transmit line word in this cycle
   * - ``tx_line_valid_o``
     - out
     - 1
     - Transmit line word valid
   * - ``tx_line_data_o``
     - out
     - 512
     - Transmit line word
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, asserted for an address outside the register map
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high

Bit and byte order
~~~~~~~~~~~~~~~~~~

Frame bit *n*, counted from 0 at the first bit of the frame on the line, is bit
*n* mod 512 of line word *n* div 512 of the frame. Frame byte *j* holds frame
bits 8\ *j* to 8\ *j* + 7, and bit 8\ *j* is the least significant bit of the
byte value. Byte *b* of any 512-bit word is ``data[8b+7:8b]``. A frame is
exactly 255 line words, so the first bit of every frame sits at the same bit
offset of a line word.

Frame
-----

A frame has 4 rows of 4,080 bytes, which is 130,560 bits or 255 words. Row *r*
starts at frame byte 4,080\ *r*. Every row has the same layout.

.. list-table::
   :header-rows: 1

   * - Row bytes
     - Content
   * - 0 to 15
     - Overhead
   * - 16 to 3,823
     - Payload, 3,808 bytes
   * - 3,824 to 4,079
     - Parity, 256 bytes

Bytes 0 to 3,823 of a row are its information region (30,592 bits) and bytes
3,824 to 4,079 its parity region (2,048 bits).

Overhead
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Bytes
     - Content
   * - 0
     - 0 to 5
     - Frame alignment word (FAS): ``F6 F6 F6 28 28 28``
   * - 0
     - 6
     - Multiframe counter (MFAS), 0 to 254, one more than in the previous
       frame and 0 after 254
   * - 0
     - 7
     - Announced FEC mode: ``00`` staircase, ``FF`` RS
   * - 0
     - 8
     - Payload count *N* of this frame, 0 to 238
   * - 0
     - 9 to 15
     - Reserved, sent as ``00``
   * - 1 to 3
     - 0 to 5
     - Lane alignment word of the row, see `Lane marks`_
   * - 1 to 3
     - 6
     - Copy of the MFAS of row 0 of the same frame
   * - 1 to 3
     - 7 to 15
     - Reserved, sent as ``00``

These bytes are sent in both FEC modes, so there is one frame format. A
receiver ignores the reserved bytes. The overhead lies in the information
region, so it is protected by the code, but the receiver reads FAS, MFAS and
the mode byte before decoding. The payload count is read after decoding.

Payload
~~~~~~~

The payload bytes of a frame are the row bytes 16 to 3,823 of rows 0 to 3 in
that order, 15,232 bytes or exactly 238 words of 64 bytes. Payload word *i*
(0 to 237) holds payload bytes 64\ *i* to 64\ *i* + 63, and payload byte
64\ *i* + *b* is byte *b* of the word. The first *N* payload words of a frame
carry client words in the order the client gave them. Payload words *N* to
237 are fill and every fill byte is ``00``. The receiver delivers only the
first *N* payload words of each frame.

Scrambler
~~~~~~~~~

The scrambler is additive and frame synchronous. Its sequence is

   z(n) = 1 for n = 0 to 22, and z(n) = z(n - 23) xor z(n - 18) for n >= 23,

which is the sequence of x^23 + x^18 + 1 started from all ones at the first
bit of every frame. Line bit *n* of a frame is frame bit *n* xor z(*n*) for
every *n* from 48 on. The 48 FAS bits are sent unscrambled. The transmitter
encodes and then scrambles, and the receiver descrambles and then decodes.

Lane marks
~~~~~~~~~~

The overhead of every row lies in exactly one lane of one line word, a
different lane for each row, and starts at a lane word boundary. Row *r*
starts at frame bit 32,640\ *r*, which is bit 0 of lane (4 - *r*) mod 4 of
line word 0, 63, 127 or 191. The first 48 bits of each row's overhead are the
row's mark, and a lane recognizes its logical lane number by the mark it
carries.

Because the scrambler restarts every frame, each mark has a fixed line image,
the mark xor z(32,640\ *r* + *i*) for *i* = 0 to 47 (for row 0 the FAS itself,
which is sent in clear). The words of rows 1 to 3 were derived from images
chosen first by a seeded search (``dv/scripts/lane_images.py``). In the tables,
bit *i* of a 48-bit value is bit *i* of the mark, so the lowest byte is
overhead byte 0.

.. list-table::
   :header-rows: 1

   * - Row
     - Logical lane
     - Lane word
     - Mark (bytes 0 to 5 before scrambling)
     - Line image
     - Scrambler over byte 6
   * - 0
     - 0
     - 0
     - ``0x282828F6F6F6`` (FAS)
     - ``0x282828F6F6F6``
     - ``0x00``
   * - 1
     - 3
     - 63
     - ``0x821EF2D7A778``
     - ``0xB7D2D3B73BDF``
     - ``0x20``
   * - 2
     - 2
     - 127
     - ``0x5E4D39B48CA6``
     - ``0x9BB5FA23C77F``
     - ``0x82``
   * - 3
     - 1
     - 191
     - ``0x53944006A481``
     - ``0x4563A9607D9B``
     - ``0x2B``

The images were chosen so that a lane cannot take one mark for another or a
shifted mark for a true one. Any two of the four images differ in at least 22
bits. A 48-bit window that starts 1 to 47 bits after a mark start, and so lies
in the fixed part of the overhead, differs from every image in at least 11
known bits (the MFAS byte counts as unknown), apart from the FAS against its
own shifts, where the repeated bytes leave 6. A window that overlaps a mark
and the bits before it matches an image only if at least 40 bits that the mark
does not fix agree by chance. The largest aperiodic correlation among the
images is 16 of 48, leaving out the FAS against itself (28). A lane that
carries only fill has no 48-bit window within 7 bits of an image.

The marks are scrambled like the rest of the overhead because the one-lane
receiver descrambles every bit from 48 on. A mark sent in clear would reach
the decoder with about half its bits wrong in every frame, and those fixed
errors would keep rows flagged in every block.

Staircase code
--------------

Row slots and blocks
~~~~~~~~~~~~~~~~~~~~

Each frame row carries 64 row slots. Slot *s* (0 to 63) of frame row *r*
has index 64\ *r* + *s* in the frame. Its 478 information bits are row bits
478\ *s* to 478\ *s* + 477 of the information region, and its 32 parity bits
are row bits 30,592 + 32\ *s* to 30,592 + 32\ *s* + 31, where row bit *q* is
bit *q* mod 8 of row byte *q* div 8. So bit *i* of a slot (0 to 509) is
information for *i* < 478 and parity for *i* >= 478, and the overhead bytes
are the first 128 information bits of slot 0 of every row.

A staircase block *B* is 510 rows of 510 bits, and each row is one slot.
Blocks follow each other with no fill. Within a multiframe of 255 frames the
slot with frame index σ in frame *f* (the frame whose MFAS is *f*) is slot
256\ *f* + σ of the multiframe, which is row (256\ *f* + σ) mod 510 of block
(256\ *f* + σ) div 510. A multiframe holds exactly 128 blocks and block row 0
of block 0 is the first slot of frame 0. ``B[r][i]`` denotes bit *i* of row
*r* of block *B*.

Component code
~~~~~~~~~~~~~~

Blocks are numbered *B*\ :sub:`k`. Set *k* holds 510 components, which pair
*B*\ :sub:`k-1` with *B*\ :sub:`k`. Component *c* of set *k* is a 1,020-bit
word whose position *p* holds ``B_(k-1)[p][c]`` for *p* < 510 (the column
half) and ``B_k[c][p-510]`` for *p* >= 510 (the row half). Components of one
set share no bit.

The field is GF(2^10) with primitive polynomial x^10 + x^3 + 1. α is a root,
and bit *i* of an element is the coefficient of α^\ *i*. Positions 0 to 1,017
form a shortened BCH codeword and position *p* is the coefficient of
x^(1017 - *p*). The code is generated by g(x) = lcm(m1, m3, m5), the product
of the minimal polynomials of α, α^3 and α^5, of degree 30. That is the
(1023, 993) triple-error-correcting code shortened by 5. Positions 0 to 987
are information and positions 988 to 1,017 (row bits 478 to 507) are the
remainder of the information polynomial times x^30 modulo g(x).

The two check bits are position 1,018 (row bit 508), the XOR of positions 0
to 509, and position 1,019 (row bit 509), the XOR of positions 510 to 1,017.

Every component of every set is a codeword. The transmitter computes the 32
parity bits of row *c* of *B*\ :sub:`k` from column *c* of *B*\ :sub:`k-1`
and the 478 information bits of row *c*.

A chain starts after a transmit reset and at a switch to staircase mode. The
first block of a chain pairs with a block of zeros that is never sent.

Component state and decoding rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver keeps 32 bits of state for each component.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Value
   * - 9:0
     - S1
     - Sum of α^(1017 - p) over the set bits at positions p <= 1,017
   * - 19:10
     - S3
     - Same with α^(3(1017 - p))
   * - 29:20
     - S5
     - Same with α^(5(1017 - p))
   * - 30
     - P0
     - XOR of positions 0 to 509 and 1,018
   * - 31
     - P1
     - XOR of positions 510 to 1,017 and 1,019

A codeword has zero state, and a flip at position *p* changes the state by the
state of the word that has only bit *p* set.

Decoding a state gives one of five results and at most three flips.

1. Find the unique set *E* of at most three exponents in 0 to 1,022 whose
   syndromes are (S1, S3, S5). *E* is empty when all three are zero. If no
   such set exists the result is *locator failure*.
2. If an exponent in *E* is above 1,017 the result is *range failure*.
3. The flips are the positions 1,017 - *e* for *e* in *E*. Let r0 be P0
   xor the parity of the number of flips below 510, and r1 be P1 xor the
   parity of the number of flips from 510 to 1,017. If \|\ *E*\ \| + r0 + r1
   <= 3, position 1,018 is added when r0 is set and position 1,019 when r1
   is set, and the result is *corrected* (or *zero* for an all-zero state).
   Otherwise the result is *check failure*.

Only a corrected result proposes flips. A 4-error pattern that the BCH part
would correct with three flips always ends in check failure, because the
seven bits form an odd-weight codeword.

Crossing
~~~~~~~~

A flip found by component *c* of set *k* at position *p* < 510 lands in
``B_(k-1)[p][c]`` and also changes component *p* of set *k* - 1 at position
510 + *c*. A flip at *p* >= 510 lands in ``B_k[c][p-510]`` and changes
component *p* - 510 of set *k* + 1 at position *c*.

RS mode
-------

In RS mode the frame, overhead, payload and scrambler are the same. Row byte
*j* (0 to 4,079) of a frame row is symbol *j* div 16 of codeword *j* mod 16,
so every row carries 16 byte-interleaved RS(255,239) codewords. Symbol *n* is
the coefficient of x^(254 - *n*), so symbols 239 to 254 (the parity region)
are parity. The field is GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1 and α = 2,
and the generator is the product of (x - α^\ *i*) for *i* = 0 to 15. The
receiver corrects the unique pattern of at most 8 symbol errors with the
syndromes r(α^\ *i*), *i* = 0 to 15. When there is none, the codeword is left
as received and marked uncorrectable.

Transmit path
-------------

Client side
~~~~~~~~~~~

The client FIFO holds 256 words. ``tx_client_tready_o`` is high when the FIFO
has room and the transmit datapath is out of reset. When the framer starts a
frame it takes *N* = min(238, words in the FIFO) and writes *N* into the
overhead. Those words become payload words 0 to *N* - 1 and the rest is fill.
The exact cycle of that decision is the design's, so a test can only rely on
two rules: *N* never exceeds the words given and not yet sent, and *N* = 238
whenever the client has kept ``tx_client_tvalid_i`` high for the whole
previous frame. Every fill word is counted.

Line side
~~~~~~~~~

Frames follow each other with no gap in the word stream, so the transmit line
carries exactly 255 words a frame. ``tx_line_valid_o`` is high in every cycle
once the datapath has been out of reset for a few cycles, and a word is taken
in every cycle where ``tx_line_valid_o`` and ``tx_line_ready_i`` are both high.
``tx_line_data_o`` holds until it is taken.

After reset the first frame has MFAS 0 and the first block is a chain start.

Error inserter
~~~~~~~~~~~~~~

The error inserter is a build option. When enabled, it inverts each bit of a
transmit line word independently with probability RATE / 65,536 (register
``ERRINS``), from an internal pseudo-random source that is not specified bit
for bit. Over 10^6 bits the measured rate must lie within 10% of the
programmed one for RATE of 64 or more. It acts on the word at
``tx_line_data_o``, so the errors are visible on the line and in loopback.

Loopback
~~~~~~~~

When ``CTRL.LOOPBACK`` is set, the receiver takes every transmit line word
that is taken by the DSP, in the same cycle as the DSP, in place of
``rx_line_*``. The ``rx_line_*`` inputs are then ignored. In four-lane mode
all four lanes take their quarter of that word in that cycle, with no skew.

Receive path
------------

Four-lane line
~~~~~~~~~~~~~~

``LANE_MODE.FOUR_LANE`` selects the lane mode, and it is taken when the
receive datapath leaves reset, after ``rst_n`` or ``CTRL.RX_RESET``.
``LANE_MODE`` bit 8 shows the mode in use. In one-lane mode the receive path
is exactly as described in the rest of this section, and the deskew unit is
idle. In four-lane mode the receive aligner takes its words from the deskew
unit instead of the line.

In four-lane mode each lane is a bit stream of its own. The lane words that
lane *k* takes (``rx_line_valid_i[k]`` high) follow each other with no gap in
the stream, and lane bit 128\ *w* + *i* is bit 128\ *k* + *i* of the lane's
*w*-th valid word. The DSP may deliver the four logical lanes on the physical
lanes in any order and with any skew up to the limit below. A lane frame is
255 lane words (32,640 lane bits), and the lane word at position *p* (0 to
254) of logical lane *L* holds line bits 512\ *p* + 128\ *L* to 512\ *p* +
128\ *L* + 127 of a frame.

**Lane alignment.** Every physical lane has its own lane aligner, with the
rules of the receive aligner counted in lane words.

* Out of frame the lane aligner looks for the four line images of `Lane
  marks`_, exactly, at every bit offset of its stream. It follows one
  candidate at a time, the match that starts earliest in the stream, and
  ignores other matches until that candidate is confirmed or fails. The
  candidate is confirmed when the same image is found exactly one lane frame
  (32,640 lane bits) later. Otherwise the search goes on from the lane word
  where the confirmation failed.
* A confirmed image puts the lane in frame and gives its logical lane (the
  FAS 0, row 3's image 1, row 2's image 2, row 1's image 3) and the position
  of the word that starts with it (0, 191, 127 or 63).
* In frame, the mark at its expected place is good when it has at most 3 bit
  errors against the lane's own image. After 5 bad marks in a row the lane
  goes out of frame (OOF) but keeps its position and keeps delivering with it
  while it searches. A search that confirms the image and the bit place that
  the held position predicts ends OOF. A search that confirms anything else
  is a slip: the lane takes the new position and logical lane.
* LOF of a lane is raised when its OOF has lasted 16 lane frame times (16 ×
  255 valid lane words). It is cleared at the mark that ends the 16th lane
  frame in frame, 16 × 255 valid lane words after the confirming mark. A lane
  leaves reset out of frame with LOF set.
* A lane goes in frame 5 cycles after the cycle in which it takes the lane
  word that holds the last bit of the word that starts with its confirming
  mark. A bad or good mark changes the OOF count, and the LOF count in
  frame, 7 cycles after the lane word that holds the last bit of the word
  that starts with that mark.
* The lane aligner delivers its stream cut into lane words that start at a
  mark, each with its position in the lane frame. The MFAS copy of a lane is
  byte 6 of its mark word xor the scrambler byte of `Lane marks`_.

**Deskew.** The deskew unit joins the four lanes in these steps.

1. Start. The unit waits for the first cycle in which the four lanes are in
   frame with four different logical lanes and physical lane 0 has delivered
   a word since it went in frame. It takes the position *p0* of the last word
   that physical lane 0 delivered up to and including that cycle, and sets
   the start position *P* = (*p0* + 65) mod 255. A lane delivers each word 5
   cycles after the cycle in which it takes the lane word that holds the
   word's last bit. After a drop the same rule
   applies from the cycle of the drop on. Each
   lane keeps its words from the first one at position *P* on, in a FIFO of
   its own. From the first cycle in which all four FIFOs hold a word, the unit
   reads one word of every lane in each cycle in which all four hold one, and
   joins them in logical lane order into a 512-bit word. The word read at
   position *p* is frame-aligned word *p* of a frame.
2. Lock. A frame's four MFAS copies are compared when its word 191 is read,
   if its words 0, 63, 127 and 191 were all read since the start. The unit
   locks at the first frame whose four copies agree, and the first word that
   it passes to the receive aligner is word 192 of that frame. Words read
   before it are dropped. Before the lock, five frames in a row whose copies
   disagree raise the MFAS cause and start again from step 1.
3. Locked. The unit keeps the multiframe number *m* of the frames it reads,
   taken from the agreeing copies at the lock and counted on by one a frame
   (254 is followed by 0). A lane whose copy differs from *m* in five frames
   in a row drops the lock with the MFAS cause. Copies are compared lane by
   lane, because at a pre-FEC BER of 4.5 × 10\ :sup:`-3` a set of four copies
   holds an error in about one frame in eight. Each copy is compared when the
   word that carries it is read (word 0, 63, 127 or 191 for logical lane 0,
   3, 2 or 1), and *m* moves on after word 254 is read. The fifth wrong copy
   in a row of a lane drops the lock in the cycle that reads it, and neither
   that word nor the rest of its frame reaches the receive aligner.

The skew is the number of words that the fullest lane FIFO holds beyond the
emptiest one. Because the four FIFOs start at the same position and are read
together, that is the difference in words received since the start, with
every gap of the valids included. The skew limit is 64 lane words (8,192
bits). ``DESKEW_SKEW`` follows the skew from step 1 on and reads 0 before.

The lock drops on any of these causes, and from then on no word reaches the
receive aligner until the unit locks again. Each cause has its bit in
``DESKEW_STATUS``.

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - Lane OOF
     - A lane goes out of frame after step 1
   * - Slip
     - A lane confirms a position other than the one it held, or the words
       read together carry different positions
   * - Lane map
     - The four lanes are in frame and two of them carry the same logical
       lane (and so one is missing). Raised also before step 1.
   * - MFAS
     - The rules of steps 2 and 3
   * - Skew
     - The skew exceeds the limit (65 lane words or more). It is raised before
       any FIFO overflows.

After a drop the unit stops its output at once, empties its FIFOs, raises
``IRQ_STATUS.DESKEW_LOST`` and starts again from step 1. A lane that lags by
65 to 190 words shows as a skew beyond the limit. A lane that lags by 191 to
254 words, or by a whole lane frame, pairs its words with words of another
frame at a skew within the limit, and the MFAS copies catch it. A lane that
slips is out of frame after five lane frames, before any block that it has
corrupted freezes, and the line stop that follows the drop leaves every such
block unprotected (see `Unprotected words`_).

**Receive aligner in four-lane mode.** The aligner finds the FAS at a fixed
bit offset and keeps all its rules. When the deskew unit drops its lock, it
forces the aligner out of frame at once, and it holds the force until it
locks again. The aligner forgets its frame
position, so that the next confirmed position flushes the window, and a word
that entered the aligner in the three cycles before the force, or later, is
not delivered. The force counts as an entry into OOF when the aligner was in
frame. Multiframe lock and the receive mode are kept until the flush. The
aligner's LOF counts the words that the deskew unit delivers, so it does not
advance while the deskew unit is not locked.

**Positions that do not decode, four lanes.** An image of a mark can be placed
in a lane just as an image of the FAS in one-lane mode, and the receive aligner
cannot move off it, because it finds the FAS at a fixed bit offset of the words
that the deskew unit joins. The receive aligner therefore keeps the count of
`Alignment`_ as in one-lane mode, but when the count reaches 4 it sends the
lanes away instead of leaving by itself. It does the same when its watchdog
reaches its 1,024th word 0. Every lane aligner that is in frame goes out of
frame at the first mark of its held position that completes after the fourth
failure has been counted, or after that word 0 has arrived, as after a fifth
bad mark, and its search starts with the first bit after that mark. The deskew
unit drops its lock with the lane OOF cause and raises ``DESKEW_LOST``, and
that forces the receive aligner out of frame, which counts in ``OOF_EVENTS``. A
lane that held its true mark confirms the same position one lane frame later,
and a lane that held an image slips to the true mark, which follows within one
lane frame. The deskew unit then starts again from step 1.

For example, when the four lanes are in frame at a skew of 10 words and the
last word of physical lane 0 is at position 40, the start position is 105. Word 0 of the next frame is
read 150 words later, the copies of that frame are compared at its word 191,
and word 192 is the first word delivered. The aligner confirms the FAS of the
next frame but one and goes in frame there.

Alignment
~~~~~~~~~

The aligner treats the valid line words as one bit stream. Out of frame it
looks for the 48-bit FAS, exactly, at every bit offset. It follows one
candidate at a time, the match that starts earliest in the stream, and
ignores other matches until that candidate is confirmed or fails. A candidate
is confirmed when the FAS is found again exactly one frame (130,560 bits)
later. Otherwise the search goes on from the line word where the
confirmation failed.
A confirmed candidate puts the aligner in frame. If the confirmed position
differs from the position the receiver last held, or the receiver held none,
the window is flushed.

In frame, the FAS at the expected place is good when it has at most 3 bit
errors. After 5 bad FAS in a row the aligner goes out of frame (OOF) but keeps
its position and keeps delivering with it while it searches. The search takes
up no candidate that starts before bit 1 of the last line word taken by the
third cycle after the arrival (see below) of word 0 of the frame with the
fifth bad FAS. At one word a cycle that is bit 1 of the third line word after
the one that completes word 0, 2,001 − *q* bits after the last bit of that
FAS, where word 0 ends at bit *q* of its line word. A search that
confirms the same position ends OOF with no flush. LOF is raised when OOF has
lasted 16 frame times (16 × 255 valid words). It is cleared at the FAS that
ends the 16th frame in frame, 16 × 255 valid words after the confirming FAS.

The multiframe is locked when two frames in a row, in frame, carry MFAS values
*m* and *m* + 1 mod 255 (descrambled, before decoding). When locked, each frame
is expected to carry one more than the previous one, and a frame in lock takes
its place in the multiframe from the expected value, also when it carries
another. After 5 mismatches in a
row the lock is lost, the window is flushed and the lock is sought again, even
if the frame position has not changed. This catches a far-end restart whose
new frame start falls on the old position. The frame that brings the fifth
mismatch is not in lock and is not delivered.

For example, when a clean stream starts at a frame boundary, the FAS of frame
0 is the candidate and the FAS of frame 1 confirms it, so frame 1 is the first
frame in frame. Frames 1 and 2 complete the lock, and frame 2 is the first
frame that arrives in lock. LOF, set from reset, is cleared at the FAS of
frame 17.

A frame-aligned word is complete when the line word that holds its last bit
has been taken. Call that cycle the word's arrival. All receive timing below
counts from arrivals. In four-lane mode the arrival is D_DESKEW = 7 cycles
after the cycle in which the last lane word that holds any bit of the word
has been taken, over all four lanes. D_DESKEW is readable in
``LANE_MODE.DELAY``.

**Positions that do not decode.** The scrambler is additive and frame
synchronous, so a client can choose payload words that carry an exact image of
the FAS at a fixed place in every frame, followed by a byte that counts like
the MFAS. An aligner in frame on such an image never sees a bad FAS. We
therefore also leave a position whose frames do not decode, by counting the
results of the decoding.

* A decoded staircase block gives a result only when the block before it is
  decoded too or is the known-zero block of a chain start. It then fails when
  448 or more of the 510 components of its row set are nonzero when it
  freezes, whether it is protected or not, and passes otherwise.
* An RS frame fails when all four of its rows were decoded and all 64 of
  their codewords are uncorrectable. It passes when all four rows were
  decoded and at least one codeword is not uncorrectable.
* Blocks that are not decoded, decoded blocks that follow a block that is not
  decoded, and frames with a row that was not decoded neither fail nor pass.

For example, when the line stops long enough inside every other block that
those blocks are not complete F_LEAD cycles before their first words depart,
they are not decoded, and the decoded blocks between them give no result.

The aligner counts failures in a row, and a pass sets the count back to 0. The
count is 0 while the aligner is out of frame, and every flush sets it back to
0. When the count reaches 4, the aligner goes out of frame at the next FAS of
the position it holds. This is an entry into OOF like the one after a fifth
bad FAS: it is counted in ``OOF_EVENTS`` and raises ``IRQ_STATUS`` bit 0, the
aligner keeps the position and keeps delivering with it, and LOF is raised if
OOF lasts 16 frame times. The search, however, starts with the first bit after
that FAS, so the next candidate is the first exact FAS that follows it. The
true FAS lies within one frame of bits after the image, so it is found next
and confirmed one frame later, and the new position flushes the window. If the
search confirms the held position again instead, OOF ends with no flush and
the count starts again.

A position can also decode nothing at all, for example an image whose MFAS
byte never completes the multiframe lock, or whose mode byte ties the vote at
every boundary. The aligner therefore also counts, in a watchdog, the word 0s
of the held position that arrive in frame after the confirming FAS. Every
decoded staircase block sets this count back to 0, whether it passes, fails
or gives no result, and so does every RS frame whose four rows were all
decoded. The count is 0 while the aligner is out of frame, so a receive
reset or a new position starts it again from the confirming FAS. A flush by a
lost multiframe lock keeps the position and does not set it back, because an
image whose MFAS byte misses five times before every boundary would otherwise
hold the receiver. When the 1,024th such word 0 arrives, the aligner goes out
of frame at that word 0, exactly as after the fourth failure, and the failure
count and this count both start again.

The result of a block is counted at most 32 cycles after the block freezes, and
the result of an RS frame at most 600 cycles after the arrival of the last word
of its row 3. The aligner goes out of frame at the first word 0 of the held
position that arrives after the fourth failure has been counted. A word 0 that
arrives within these bounds may or may not be the one, so a model can place the
frame start only that far. In the same way a decoded block or frame may set the
watchdog back before or after a word 0 that arrives within the bound of its
result, which applies also to a block that gives no result. In four-lane mode
the aligner does not leave by itself, and the lane aligners act instead (see
`Four-lane line`_).

We chose 4 with the reference model at a pre-FEC BER of 4.5 × 10\ :sup:`-3`.
There a block freezes with almost every component of its row set zero once the
decoding has caught up. The first decoded block after a lock or a flush would
fail, because the column half of its components holds the errors of a block
that is never decoded, and so would a decoded block after a block that a line
stop left undecoded (455 to 481 nonzero components). Such a block gives no
result, and the next block is far below 448. On bits that are not the far
end's frames, random decodes still bring a few percent of the row components
to zero, which is why a block fails at 448 and not only when every row is
nonzero. The RS code is weaker, and at the operating point about half the
codewords of true data can be uncorrectable, so an RS frame fails only when
all 64 are. A codeword of random bytes is uncorrectable with a probability
close to 1. Note that nothing is decoded while the receive mode is unknown
(see `Modes`_), so after a lock by vote on an image the count starts at the
first multiframe boundary.

We chose 1,024 frames for the watchdog because it must exceed the longest time
without a decoded block or frame on true data. After the confirming FAS (frame
1) the multiframe lock completes in frame 2, or a frame or two later for every
MFAS byte that an error changes (about one frame in 28 at the operating point).
The mode becomes known at most 255 frames after the frame that completes the
lock, the longest case being a lock completed in a frame with MFAS 0, which
ties with no votes and waits for the next boundary. In staircase mode block 2
of the multiframe is decoded at the latest. It starts in frame 3 and freezes
within 2,560 words of its first word, so it sets the watchdog back before word
0 of frame 15. In RS mode the first frame does. A lost multiframe lock adds the
5 frames of its mismatches, because its flush does not restart the watchdog.
That makes 2 + 255 + 15 + 5 = 277 frames, under 300 with a few MFAS errors, and
1,024 leaves more than three times that. A line that stops inside every other
block (as in the example above) gives no result at all, but its decoded blocks
keep the watchdog from leaving the position. Note that an image on such a line
is held too, because neither count then moves.

Modes
~~~~~

The transmit mode register ``TX_MODE.MODE`` is shadowed in two stages. When
the framer starts a multiframe *M* (a frame with MFAS 0), the register value
becomes the announced mode, which every frame of *M* carries in overhead byte
7. When it starts multiframe *M* + 1, the announced mode of *M* becomes the
applied mode, which decides the encoding of every frame of *M* + 1. A write
late in a multiframe therefore takes effect one multiframe later than a write
early in it, but both ends always agree.

The receiver counts the announcements of the frames of *M* that it receives
in multiframe lock. An announcement byte with four or more bits set votes RS,
otherwise staircase. At the start of *M* + 1 the receiver applies RS if more
frames voted RS than staircase, staircase if fewer, and keeps its mode on a
tie. ``RX_MODE.FORCE`` overrides the vote at the same boundary.

After a flush or a receive reset the receive mode is unknown, and nothing is
decoded in either mode until it is known. It becomes known at the first
multiframe boundary in lock, where the vote of the frames received since the
lock decides, or ``RX_MODE.FORCE`` if it is 2 or 3. If ``RX_MODE.FORCE`` is 2
or 3 in the frame that completes the lock, the mode is known from that frame
on. ``RX_MODE.FORCE`` is sampled 6 cycles after the arrival of word 0 of that
frame, and at a boundary 6 cycles after the arrival of word 0 of the first
frame of the multiframe.
A tie leaves the mode unknown until the next boundary. Frames that arrive
in lock while the mode is unknown are delivered undecoded, every client word
of them with ``tuser[1]`` set and ``tuser[2]`` clear, and ``STATUS`` bit 4 and
``RX_MODE`` bit 8 read 0 meanwhile. So a receiver that locks by vote onto a
running stream delivers the rest of that multiframe undecoded, up to 255
frames. In staircase mode the first block of the next multiframe is not
decoded either, because the block before it is not whole, and protection
returns as after a flush (see `The staircase window`_). A mode that becomes
known starts no chain.

A switch to staircase starts a chain. On receive, the first staircase block
pairs with a known-zero block, so its set vetoes any flip in the older half.
After a switch away from staircase the last staircase blocks are still
decoded through the sets that they have, and no set that holds RS data is
decoded.

The staircase window
~~~~~~~~~~~~~~~~~~~~

Departure is timed. A frame-aligned word that arrives in cycle *t* leaves the
window memory in cycle *t* + *L*, whatever arrives in between, so the latency
is constant in cycles. *L* is ``LATENCY.L``, taken when the receive datapath
leaves reset.

The window memory holds 2,560 frame-aligned words, so a word can stay only
until the 2,560th word after it arrives. A word that is still stored then
leaves early, in the arrival cycle of that word. It departs unprotected and
is counted in ``EARLY_DEP``. A word that arrives in cycle *t* therefore
leaves in cycle min(*t* + *L*, *a*), where *a* is the arrival cycle of the
2,560th word after it, and it counts as early only when *a* is below *t* +
*L*. Both terms grow with every word, so words still leave in order and at
most one a cycle. For example, at one word a cycle with *L* = 4,000, every
word leaves 2,560 cycles after its arrival, and its client words are
presented 2,560 + D_RX cycles after the arrival of the word that holds their
last byte. At two valid words in three, the 2,560th word after a word arrives
3,840 cycles after it, so *L* up to 3,840 causes no early departure, and at
*L* = 3,841 every word leaves one cycle early.

A period starts at the arrival of the word that holds bit 0 of row 0 of a
new block. In the period in which *B*\ :sub:`k+1` arrives, set *k* + 1 is
being built and set *k* - *d* is at offset *d*. The block *B*\ :sub:`k` is
complete at the arrival of the word that holds the last parity bit of its
row 509.

**Freezing.** Block *B*\ :sub:`j` is frozen from period start *s* on if its
first word departs before *s* + T_SCHED, or if *j* <= *k* - 4. It is also
frozen from F_LEAD cycles before its first word departs, because its row flags
are taken then. A frozen block is never changed again. The second rule
changes no decode, because every flip of a period lands by *s* + T_SCHED -
F_LEAD. It only decides what a flush finds frozen.

**Live sets.** Set *k* - *d* is live in the period for *d* = 0, 1, 2, 3 when
*B*\ :sub:`k-d` is decoded and not frozen. Set *k* (*d* = 0) is live only
if *B*\ :sub:`k` is complete by *s* + C_WAIT.

A block is whole when all its words arrived in multiframe lock while the
receive mode was staircase. A block is decoded when it is whole, it is
complete earlier than F_LEAD cycles before its first word departs, and the
block before it is whole or is the known-zero block of a chain start. A flush
takes the decoding from every block that is not frozen at that moment. So the
first whole block after a flush is not decoded, and no decode changes its
bits, because flips into it are vetoed. The block after it is decoded.

Decoding alone does not make a block's row flags trustworthy. The first
decoded block after a flush pairs with a block that no row set has corrected,
so some of its row components can only reach zero through a wrong decode, and
the next blocks inherit part of that weakness until the decoding has caught
up. A block is therefore protected only once the chain behind it has settled.

* A decoded block is protected when the block before it is the known-zero
  block of a chain start or is settled. This is decided when the block's row
  flags are taken (see *Row flags* below).
* A block is settled when it is protected, or when it is decoded and every
  component of its row set is zero when it freezes.
* A decoded block is not protected, whatever the block before it, if the line
  was stopped at any time between the arrival of its first word and the
  taking of its row flags.
* A decoded block *B*\ :sub:`j` is not protected, whatever the block before
  it, unless set *j* has been live in four periods, at *d* = 0, 1, 2 and 3,
  when its row flags are taken.

The line is stopped from the T_STOP-th cycle in a row in which no
frame-aligned word arrives until the next frame-aligned word arrives. A stop
cuts the decoding short, because no period starts while no block arrives:
the blocks in the window keep the periods they have had, and their words
still depart *L* cycles after they arrived. Such a block can leave a
miscorrected row with zero state that a later period would have corrected
through its column set, so its row flags cannot be trusted. A stop that
begins after a block's row flags are taken does not touch that block.

A block misses one of its four periods in two ways. It can complete after
*s* + C_WAIT of the period in which it is at *d* = 0, so that set *j* is not
live in that period. Or it can be frozen at the start of the period in which
it is at *d* = 3, because the periods ran long. The span from the arrival of
*B*\ :sub:`j` (the start of the period in which it arrives) to the start of
the period in which it is at *d* = 3 covers four periods, and it may last at
most *L* - T_SCHED cycles (2,045 at the default *L*), or the first word of
*B*\ :sub:`j` departs before *s* + T_SCHED of that period. At one word a
cycle the span is 2,028 to 2,033 cycles, so every block keeps its four
periods when *L* is at least 2,529, and the default *L* leaves a margin of
12 to 17 idle cycles. A line that leaves more idle cycles than that within
one span takes the fourth period from the blocks whose span holds them,
which are up to four blocks: the one in mid-arrival and those that arrived
before it. A block that loses its fourth period is last decoded in a
period where its row set runs before its column set, and like a block cut
short by a stop it can leave a miscorrected row with zero state.

A chain start protects its first block at once, if it keeps its four
periods. After a lock, and after a flush or a line stop, protection starts
with the block after the first decoded block that freezes clean, if that
block keeps its four periods. For example, after a lock at a
pre-FEC BER of 10⁻⁴ the partial block and the first whole block *W* are not
decoded. *W* + 1 is decoded, but its rows whose column half holds an error of
*W* keep a nonzero state, so it does not settle. *W* + 2 has its column half
corrected by two sets and usually freezes clean, and then *W* + 3 is the first
protected block. At the operating point the decoding needs many more blocks
to catch up, and the words of all of them are flagged.

**Sequence.** The period runs P passes (``DEC_CFG.PASSES``, taken at the
period start). When P is 3 or more, the period runs P - 1 passes instead if
fewer than four sets are live in it, or if set *k* is live but *B*\ :sub:`k`
completes after *s* + C_LATE. Whether set *k* is live is known by *s* +
C_WAIT at the latest, so a *B*\ :sub:`k` that is not complete by then also
shortens the period. Each pass decodes the live sets in the order *d* = 2, 0,
3, 1.
A set is decoded as one step: every component is decoded from the state it
has at the start of the step, and all accepted flips are applied at the end
of it. Within a set the components are taken in groups of 16 (component *c*
is in group *c* div 16, and group 31 has 14). A group counts when at least
one of its components has nonzero state at the start of the step. Once
G_MAX groups have counted in a period, no further group is decoded in it.
Groups that do not count, sets with no such group and passes after all live
states are zero change nothing, and the design may skip them. A group whose
nonzero components all failed to decode and have not changed since also
changes nothing, because decoding depends on the state alone. It can be
skipped too, but it still counts.

In a block's last period its row set (*d* = 3) runs after its column set
(*d* = 2), so the row set decides the bits that the two sets dispute. Sets
*k* and *k* - 3, and sets *k* and *k* - 2, share no component and no update
target that either reads, so a design may decode set *k* later within the
first pass, while it waits for the newest block, as long as the result is the
same, also when the G_MAX count runs out.

**Vetoes.** A corrected result is vetoed whole, and proposes nothing, when any
of its flips:

* lands in a frozen block, a block that is not decoded or a known-zero
  block, or
* has a crossing component in set *k* - 1, *k* - 2 or *k* - 3, or in set *k*
  from pass 2 on, whose state was zero at the start of the pass, and the pass
  is one of the first V passes of the period. V is ``DEC_CFG.VETO_PASSES``,
  taken at the period start, but at most 2 and at most P - 1. A period that
  runs P - 1 passes takes V as at most P - 2. So the last pass of a period is
  never vetoed this way, nor is pass 3, which the G_MAX count always lets
  run in full (two passes count at most 256 groups), and either can undo a
  miscorrection of set *k* in pass 1.

The pass-start states used by the second rule are taken after every flip of
the previous pass has been applied. Crossings into set *k* + 1, into a set
that is not live or into set *k* during pass 1 are never vetoed this way.

**Applying a decode.** An accepted decode of component *c* of set *j* clears
its own state, changes the crossing components of sets *j* - 1 and *j* + 1 as
in `Crossing`_ (also when they are not live, including set *k* + 1), and
inverts the data bits. Flips to the same bit from different decodes add
modulo 2.

**Overrun.** The design issues no decode after *s* + T_ISSUE. If the
sequence is not finished by then, the rest of it is abandoned, the overrun is
counted and ``IRQ_STATUS.OVERRUN`` is raised. This is the only case in which
the design may differ from this description, and at the operating point no
overrun may occur while ``DEC_CFG.PASSES`` is 4 or less.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - T_SCHED
     - 496 cycles
     - Every flip of a period has landed by then
   * - T_ISSUE
     - 456 cycles
     - Last cycle of a period in which a decode may be issued
   * - C_WAIT
     - 96 cycles
     - Latest completion of the newest block for set *k* to be live
   * - C_LATE
     - 64 cycles
     - Completion of the newest block after which the period runs one pass
       fewer
   * - F_LEAD
     - 6 cycles
     - Row flags of a block are taken this long before its first word
       departs
   * - T_STOP
     - 256 cycles
     - Cycles in a row without a frame-aligned word after which the line is
       stopped
   * - G_MAX
     - 384
     - Counted groups per period, three passes over four sets
   * - Default *L*
     - 2,541 cycles
     - At one word a cycle, four decode periods for every block

At one word a cycle a period lasts 504, 508 or 509 cycles and the default *L*
gives each block four periods through its row set. At a gapped line rate
the same *L* leaves fewer periods, so the blocks that lose one are not
protected, and the latency stays at *L* + D_RX. At two valid words in three,
spread evenly, *L* = 3,561 restores four periods. A burst pattern of the
same rate can still make a newest block complete after *s* + C_WAIT, and
that block is not protected whatever *L* is.

**Row flags.** When *B*\ :sub:`j` freezes, row *r* is flagged uncorrectable
if component *r* of set *j* has nonzero state. No decode changes set *j*
after the last period in which *B*\ :sub:`j` is decoded, so the flags apply
to every word of *B*\ :sub:`j`, including words that depart before the period
start at which it freezes. Column sets never flag data. A block that is not
protected has no row flags. The flagged rows of a block are counted in
``UNCORR_ROWS`` once, when it freezes or when its first word departs,
whichever comes first, with the protection that the block has by the chain
rule, by its four periods and by the line stops seen up to then. A block
that has lost a period by then is not protected and adds nothing. A block that freezes at a period
start and loses its protection to a line stop before its row flags are taken
keeps its rows in the count, although its words depart without row flags.
When the first word of a block leaves early, the row flags are still taken
F_LEAD cycles before the cycle *t* + *L* in which that word would have
departed, where *t* is its arrival.

RS decoding
~~~~~~~~~~~

In RS mode each frame row is decoded when its last word has arrived and its
corrections are written to the window memory before any of its words departs.
A frame row is decoded only if all its words arrived in multiframe lock while
the receive mode was RS. A build without the RS codec still takes the receive
mode RS by vote or by ``RX_MODE.FORCE`` = 3, but decodes no row, so every
client word of such a frame is flagged unprotected, and its frames give the
aligner no decode result.

Receive client words
~~~~~~~~~~~~~~~~~~~~

Frames that arrived in multiframe lock are delivered. The payload count *N*
is read from overhead byte 8 of row 0 after decoding. A value above 238 is
taken as 238 and every word of that frame is flagged uncorrectable. Payload
words 0 to *N* - 1 are delivered in order. Word 0 has ``tuser[3]`` set and
word *N* - 1 has ``tlast`` set. A frame with *N* = 0 delivers nothing.
At a new frame position, word 0 of the new frame takes the place of the old
position's frame-aligned word that would complete in the same line word, and
that old word is not delivered. A frame that a realignment cuts off before
its payload word *N* - 1 ends without ``tlast``.

A client word is presented exactly D_RX cycles after the frame-aligned word
that holds its last byte departs from the window memory, which is *L* + D_RX
cycles after that word's arrival unless it leaves early. D_RX is a constant
of the design and is readable in ``BUILD.D_RX``. At the default *L* the total, which the
requirements bound by 2,940 cycles, must hold. In four-lane mode the latency
measured from the latest lane is *L* + D_RX + D_DESKEW (2,560 cycles at the
default *L*), and larger by its skew when measured from an earlier lane.

Unprotected words
~~~~~~~~~~~~~~~~~

A client word without the unprotected flag (``tuser[1]``) has had all the
decoding that this specification gives its data. One rule sets the flag,
whatever cut the decoding short. A client word is flagged when

* a frame-aligned word that holds one of its bytes leaves early or arrived
  while the receive mode was unknown,
* in staircase mode, a bit of it lies in a block that is not protected, or
* in RS mode, a byte of it lies in a frame row that was not decoded.

The flag goes by the bytes of the client word alone, not by the rest of the
frame-aligned words that hold them. For example, after a lock the last
payload word of a row shares a frame-aligned word with parity of the
previous block, which is not protected, but its own bits lie in a protected
block, so it leaves unflagged. The cases below show the rule at the default
*L*.

* Flush. A new frame position, the loss of multiframe lock after a far-end
  restart at the same position, and a far-end reset all flush the window.
  Blocks that are frozen at the flush have had all their decoding, so they
  keep their protection and row flags, and their words that are still in the
  window leave unflagged. Every other block loses its decoding and its
  protection, so its words that depart after the flush are flagged. Words
  that departed before the flush keep the flags they had. A loss of lock in
  the middle of a decode therefore leaves no word unflagged that had less
  than its full decoding.

  A flush that comes before *s* + T_SCHED - F_LEAD cuts the period that
  started at *s* short. The flips of that period that have landed stay and
  the rest are dropped. The data of the words of every block that the flush
  releases is then free within one rule, stated against the state that this
  description gives at the start of the cut period. A bit that the period
  does not flip keeps its start value, and a bit that it flips at least once
  may hold either value, so a bit that is flipped and flipped back within
  the period may be seen inverted. The payload count of a frame in such a
  block is free under the same rule, and the frame can deliver more or fewer
  client words, with ``tlast`` and the bad-count flag to match. The next
  frame starts as usual. The flip queues keep the order of the flips to one
  bit, so ``CORR_ONES`` and ``CORR_ZEROS`` lie between the counts without the
  flips of the cut period and with them. A flush that comes while the period
  still waits for the newest block cuts a period in which set *k* is not
  live, because *B*\ :sub:`k` then never completes.
* Mode lock. The frames that arrive while the mode is unknown are flagged
  whole (see `Modes`_).
* Line stop. T_STOP cycles after the last frame-aligned word arrived, the
  line is stopped (see `The staircase window`_). Every block whose row flags
  are taken from then on, until the first block that arrives after the stop,
  is not protected, so its words depart flagged and without row flags. Blocks
  whose row flags were taken before keep them, and their words leave
  unflagged. When ``rx_line_valid_i`` stays low for a few thousand cycles,
  the block in mid-arrival starts to depart before it is complete. It is not
  decoded, so every word of it is flagged, also the words that arrive after
  the stop. The block after it is decoded, and protection returns as after a
  flush. A stop short enough for the block in mid-arrival to complete in
  time leaves that block decoded; the blocks before it are still not
  protected, and protection returns once a block freezes clean and the
  block after it keeps its four periods.
* Short decoding. A block that completes after *s* + C_WAIT of the period
  in which it is at *d* = 0, or that is frozen at the start of its fourth
  period because idle cycles made its periods longer or *L* is below 2,529,
  is not protected (see `The staircase window`_). Its words depart flagged
  and without row flags. Protection returns with the first block that keeps
  its four periods and follows a settled block.
* RS mode. A frame row that was decoded before a flush keeps its corrections
  and flags.

Receive client flags
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - uncorrectable
     - Staircase: a bit of the word lies in a flagged row. RS: a byte of the
       word lies in a frame row with an uncorrectable codeword. Also for a
       bad payload count.
   * - 1
     - unprotected
     - Staircase: a bit of the word lies in a block that is not protected.
       RS: a byte of the word lies in a frame row that was not decoded. Also
       when a frame-aligned word that holds a byte of it left early or
       arrived while the receive mode was unknown. See `Unprotected words`_.
   * - 2
     - RS mode
     - The frame arrived while the receive mode was RS, whether or not its
       rows were decoded
   * - 3
     - frame start
     - First client word of a frame

Resets
------

``rst_n`` resets the whole block, registers included. ``CTRL.TX_RESET`` and
``CTRL.RX_RESET`` are soft resets that hold one datapath in reset while the
bit is 1.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it resets
     - What keeps running
   * - ``rst_n``
     - Everything
     - Nothing
   * - ``CTRL.TX_RESET``
     - Client FIFO (its words are lost), framer, encoders, scrambler, error
       inserter, transmit mode shadows (announced and applied take the
       register value)
     - Registers, counters, receive path
   * - ``CTRL.RX_RESET``
     - Deskew unit, aligner, window memory contents and timing, decode core,
       RS decoder, deframer, receive mode. *L* and ``LANE_MODE.FOUR_LANE``
       are taken again on release.
     - Registers, counters, transmit path

No port accepts a transfer while the logic behind it is in reset.
``tx_client_tready_o`` and ``tx_line_valid_o`` are low while the transmit
datapath is in reset. Receive line words are ignored and
``rx_client_tvalid_o`` is low while the receive datapath is in reset.
``pready_o`` is low while the block is in reset. After ``rst_n`` the first
APB access may start in the cycle after the block leaves reset. After a soft
reset the transmitter starts with MFAS 0 and a chain start, and the receiver
starts out of frame. A receive reset leaves every lane out of frame with LOF
set, empties the lane FIFOs and clears the deskew lock without raising
``DESKEW_LOST``. The causes in ``DESKEW_STATUS`` read 0 while
``CTRL.RX_RESET`` is 1. A receive reset raises none of the causes OOF
entered, LOF raised, Multiframe lock lost and Receive mode changed, and it is
not counted in ``OOF_EVENTS``, although ``STATUS`` bits 0 to 2 and 4 take
their reset values.

Registers
---------

Registers are 32 bits wide at word addresses. Reserved bits read 0 and
ignore writes. Every access completes with ``pready_o`` high in its access
phase, so there are no wait states. A read returns the value that the
register holds in the cycle of its setup phase, and a write changes the
register from the cycle after its access phase on. ``pstrb_i`` masks writes by byte. An
address outside the map completes with ``pslverr_o`` set and changes
nothing.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0xD5EC0100
     - [31:16] block identifier 0xD5EC, [15:8] major version, [7:0] minor
       version (1.0 for this release)
   * - 0x004
     - BUILD
     - RO
     - see fields
     - [0] RS codec built, [1] error inserter built, [15:8] decoders (16),
       [31:16] D_RX
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] TX_RESET, [1] RX_RESET, [2] LOOPBACK
   * - 0x00C
     - TX_MODE
     - RW
     - 0
     - [0] MODE (0 staircase, 1 RS). RO: [8] announced mode, [9] applied
       mode. MODE reads 0 and ignores writes when the RS codec is not built.
   * - 0x010
     - RX_MODE
     - RW
     - 0
     - [1:0] FORCE (0 or 1 vote, 2 staircase, 3 RS). RO: [8] current mode
   * - 0x014
     - DEC_CFG
     - RW
     - 0x24
     - [3:0] PASSES (1 to 8, 0 acts as 1 and 9 to 15 act as 8), [7:4]
       VETO_PASSES (0 to 8, acts as at most 2 and at most PASSES - 1, see
       Vetoes). Taken at each period start. Reads back as written.
   * - 0x018
     - LATENCY
     - RW
     - 2541
     - [12:0] L (values below 1,024 act as 1,024). Taken when the receive
       datapath leaves reset. RO: [28:16] L in use.
   * - 0x01C
     - SD_THRESHOLD
     - RW
     - 1024
     - [19:0] ``FRAME_CORR`` value above which a frame start counts as
       degraded. Taken at a frame start.
   * - 0x020
     - SD_FRAMES
     - RW
     - 8
     - [7:0] degraded frame starts in a row that raise signal degrade, and
       good frame starts in a row that clear it (0 acts as 1). Taken at a
       frame start.
   * - 0x024
     - ERRINS
     - RW
     - 0
     - [15:0] RATE, [31] ENABLE. Reads 0 and ignores writes when the error
       inserter is not built.
   * - 0x028
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes, see below
   * - 0x02C
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per cause
   * - 0x030
     - STATUS
     - RO
     - 0x2
     - [0] in frame, [1] LOF, [2] multiframe locked, [3] signal degrade,
       [4] receive mode RS, [5] transmit applied mode RS
   * - 0x034
     - LANE_MODE
     - RW
     - 0
     - [0] FOUR_LANE (0 one-lane, 1 four-lane), taken when the receive
       datapath leaves reset. RO: [8] mode in use, [23:16] DELAY, D_DESKEW
       (7)
   * - 0x038
     - DESKEW_STATUS
     - RO
     - 0
     - [0] locked, [7:4] in frame of physical lanes 3 to 0, [11:8] LOF of
       physical lanes 3 to 0. Causes: [16] lane OOF, [17] slip, [18] lane
       map, [19] MFAS, [20] skew.
   * - 0x03C
     - LANE_MAP
     - RO
     - 0
     - [2k+1:2k] logical lane of physical lane *k*, [8+k] that lane is in
       frame
   * - 0x040
     - CORR_ONES
     - RC
     - 0
     - Corrected bits that held 1 before the correction, see below
   * - 0x044
     - CORR_ZEROS
     - RC
     - 0
     - Corrected bits that held 0 before the correction
   * - 0x048
     - UNCORR_ROWS
     - RC
     - 0
     - Rows flagged uncorrectable at freeze
   * - 0x04C
     - UNCORR_CW
     - RC
     - 0
     - RS codewords found uncorrectable
   * - 0x050
     - FRAME_CORR
     - RO
     - 0
     - Corrected bits per frame, the pre-FEC BER estimate, see `Corrected
       bits per frame`_
   * - 0x054
     - OVERRUNS
     - RC
     - 0
     - Periods whose sequence was abandoned
   * - 0x058
     - EARLY_DEP
     - RC
     - 0
     - Frame-aligned words that left the window early, also words of frames
       that are not delivered
   * - 0x05C
     - TX_FILL
     - RC
     - 0
     - Fill words placed in frames
   * - 0x060
     - OOF_EVENTS
     - RC
     - 0
     - Entries into OOF
   * - 0x064
     - DEC_ACTIVE
     - RC
     - 0
     - Cycles in which the decoder clocks were enabled
   * - 0x068
     - CYCLES
     - RC
     - 0
     - Cycles since the last clear, to scale DEC_ACTIVE
   * - 0x06C
     - DESKEW_SKEW
     - RO
     - 0
     - [7:0] skew in lane words, see `Four-lane line`_

The transmitter starts building frames as soon as it leaves reset, so
``TX_FILL`` and ``IRQ_STATUS`` bit 7 start counting fill words in the first
frame unless the client has supplied data. Fill words are counted when the
framer places them, which is up to 32 words ahead of the words that the DSP
has taken, also while ``tx_line_ready_i`` is low. The receiver leaves reset out of
frame with LOF set.

``DESKEW_STATUS``, ``LANE_MAP`` and ``DESKEW_SKEW`` read 0 in one-lane mode.
A cause bit of ``DESKEW_STATUS`` is set when its cause occurs and holds until
the deskew unit locks again, so after a drop it tells why.

Counters (RC) are 32 bits and saturate. A read returns the count and leaves
it. A write of any value to a counter clears it, whatever ``pstrb_i`` holds.
A frame time is the interval
between the arrivals of two consecutive frame starts at the window.

``CORR_ONES`` and ``CORR_ZEROS`` count every flip of an accepted staircase
decode and every bit that an RS correction changes, by the value that the bit
held just before it. Bits in overhead, parity and fill count like payload
bits. Two flips of one bit are two counts, also when they land in one period
and add modulo 2, so a bit that a decode sets wrong and a later decode sets
right again counts once in each counter. A staircase flip reaches the
counters at most 16 cycles after it lands and never earlier than 16 cycles
after the start of its period. Periods are at least 504 cycles apart, so at
*s* + T_SCHED + 16 the counters hold every flip of the period that starts at
*s* and none of the next one. An RS correction is counted before any word of
its frame row departs.

The 16 component decoders take one group a cycle, so every group that a
period decodes (see *Sequence* above) keeps the decoder clocks enabled for at
least one cycle. ``DEC_ACTIVE`` is therefore at least the number of counted
groups that held a state not yet failed, since the last clear, and never
more than ``CYCLES``.

Interrupt causes, bits of IRQ_STATUS and IRQ_ENABLE:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - OOF entered
   * - 1
     - LOF raised
   * - 2
     - Multiframe lock lost after five MFAS mismatches in a row. A new frame
       position, which also ends the lock, does not raise it.
   * - 3
     - A row or codeword found uncorrectable
   * - 4
     - Signal degrade raised
   * - 5
     - Overrun
   * - 6
     - Early departure
   * - 7
     - Transmit fill word placed
   * - 8
     - Receive mode changed (``STATUS`` bit 4 changes), except by a receive
       reset
   * - 9
     - DESKEW_LOST, the deskew lock dropped

``irq_o`` is high when any bit is set in both IRQ_STATUS and IRQ_ENABLE. It is
registered, so it follows the registers by one cycle.

Corrected bits per frame
~~~~~~~~~~~~~~~~~~~~~~~~

``FRAME_CORR`` estimates how many bits of one frame the decoding corrects, so
that a steady pre-FEC BER reads as a steady value. It is the sum of a
staircase part and an RS part. Outside a switch between the modes at most
one of them is nonzero.

The staircase part is taken once a period. A decode period spans about two
frame times, and its flips land in its first few hundred cycles, so a count
per frame time would alternate between most of the flips and almost none.
For the period that starts at *s*, the staircase part becomes half the
number of its flips, rounded down, and ``FRAME_CORR`` shows the new value
from cycle *s* + T_SCHED + 16 on. That is the cycle from which the counters
hold every flip of the period and none of the next one. The flips of a
period are counted as in ``CORR_ONES`` and ``CORR_ZEROS``, so two flips of
one bit count twice. A period with no live set, for instance every period in
RS mode once the last staircase blocks are frozen, sets the staircase part
to 0. For example, at one word a cycle and a BER of 1.5 × 10\ :sup:`-3`, a
block holds about 390 errors and ``FRAME_CORR`` reads about 195 once the
decoding has caught up.

The RS part is taken at each frame start. It becomes the number of bits
that RS corrections changed in the frame time that ends there. A correction
falls into the frame time in which the RS decoder hands it to the window
memory, after the last word of its frame row has arrived and before any word
of that row departs. The exact cycle of that hand-off is the design's, so a
row that is decoded near a frame start can fall into either frame time, and
a model can check the RS part only within these bounds. In staircase mode no
RS row is decoded and the RS part is 0.

Every other change of ``FRAME_CORR`` follows from these rules:

* While no period starts (a line stop, out of multiframe lock), the
  staircase part keeps its last value. A line stop brings no frame start
  either, so signal degrade is not judged until the line resumes.
* A flush sets the staircase part to 0, and no period that started before
  the flush updates it, because the flush may have cut that period short.
* A switch between the modes needs no rule of its own. The staircase blocks
  that remain after a switch to RS are still decoded, so for a few periods
  both parts can be nonzero.
* While ``CTRL.RX_RESET`` is 1 both parts are 0, and no period that started
  before the receive reset updates the staircase part. ``FRAME_CORR`` reads 0
  from the second cycle after the access phase of the write that sets the
  bit.

A frame start or a flush that is carried by a word arriving in cycle *a*
changes ``FRAME_CORR`` from cycle *a* + 9 on, and a flush applies before
the frame start that it travels with.

Signal degrade is judged at every frame start, which is the arrival of every
frame-aligned word with word index 0, in frame or out of frame and in lock
or not. The judgement uses the value that ``FRAME_CORR`` holds from cycle
*a* + 9 on, including a period update that takes effect in that same cycle.
The frame start is degraded when that value is above ``SD_THRESHOLD``.
Signal degrade is raised at the ``SD_FRAMES``-th degraded frame start in a
row and cleared at the ``SD_FRAMES``-th good frame start in a row, and
``STATUS.SD`` and the interrupt cause change from cycle *a* + 9 on. The
judgement uses ``SD_THRESHOLD`` and ``SD_FRAMES`` as they hold in cycle *a*
+ 8, which is when they are taken, so a write whose access phase falls in
that cycle applies from the next frame start on. For example, with
``SD_FRAMES`` at 8 and a steady BER whose ``FRAME_CORR`` lies above
``SD_THRESHOLD``, signal degrade is raised at the eighth frame start after the
decoding has caught up.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A write-one-to-clear of an IRQ_STATUS bit in the cycle the cause sets
       it
     - The bit stays set
   * - A counter clear in the cycle the counter counts
     - The counter holds that cycle's count
   * - A register write in the cycle its shadow is taken
     - The shadow takes the old value and the new one waits for the next
       boundary
   * - Two flips of one data bit in one period
     - They add modulo 2 in the data, and both are counted
   * - Syndrome updates to one component in one cycle
     - They add modulo 2, in any order
   * - Arrival write and departure read on one memory bank
     - Both happen, the order inside the design is free
   * - A flip and the departure of the same word
     - Cannot happen: the freeze rule lands every flip before the departure
   * - ``TX_RESET`` and ``RX_RESET`` written together
     - Both datapaths are reset
   * - The frame start at which the aligner leaves a position that does not
       decode (by the failures or by the watchdog) brings the fifth bad FAS
     - One entry into OOF, and the search starts with the first bit after
       that FAS
   * - The fourth failure and the watchdog's 1,024th word 0 at one frame
       start
     - One entry into OOF
   * - A decoded block or frame and the watchdog's 1,024th word 0 near one
       frame start
     - Free within the bound of the block's or frame's result. Counted first,
       the decoded block or frame keeps the aligner in frame.
   * - Results of a staircase block and an RS frame counted in one cycle,
       which can happen only around a mode switch
     - They count as one result, which fails only when both fail

Formal-size configuration
-------------------------

The decode core is also built at a small size for the formal proofs. It is
the same RTL, elaborated with the configuration ``DSN_CFG_FORMAL`` of
``dsn_cfg_t`` instead of ``DSN_CFG``. Every size, layout figure and schedule
constant of the core is a function of that one struct in ``dsn_fec_pkg``, so
the full size keeps exactly the values given in the sections above. The
small size has no frame overhead, scrambler or RS mode and is never seen at
the ports of ``dsn_fec``.

.. list-table::
   :header-rows: 1

   * - Field
     - Full size
     - Formal size
     - Meaning
   * - ``block_size``
     - 510
     - 16
     - Rows and columns of a block
   * - ``field_degree``
     - 10
     - 5
     - m of the component field GF(2^m)
   * - ``t``
     - 3
     - 2
     - Errors a component decode corrects
   * - ``lanes``
     - 16
     - 4
     - Component decoders and store lanes
   * - ``word_width``
     - 512
     - 16
     - Bits of a line word
   * - ``frame_rows``
     - 4
     - 16
     - Rows of a frame
   * - ``row_slots``
     - 64
     - 1
     - Row slots in a frame row, a power of two
   * - ``mf_frames``
     - 255
     - 8
     - Frames of a multiframe
   * - ``word_gap``
     - 1
     - 8
     - Fewest cycles from one frame-aligned word to the next
   * - ``line_lanes``
     - 4
     - 4
     - Receive line lanes in four-lane mode
   * - ``skew_limit``
     - 64
     - 4
     - Skew limit of the deskew unit, in lane words

Small code
~~~~~~~~~~

A component has 32 positions, 16 of the column half and 16 of the row half,
numbered as in `Component code`_. The field is GF(2^5) with primitive
polynomial x^5 + x^2 + 1. Positions 0 to 29 form the (31, 21) double-error
correcting BCH code generated by lcm(m1, m3), shortened by one, and position
*p* is the coefficient of x^(29 - *p*). Position 30 (row bit 14) is the XOR
of positions 0 to 15, and position 31 (row bit 15) the XOR of positions 16 to
29. A row therefore has 4 information bits (row bits 0 to 3, positions 16 to
19) and 12 parity bits.

The state of a component is 12 bits: S1 in bits 4:0, S3 in bits 9:5, P0 in
bit 10 and P1 in bit 11, with the sums of `Component state and decoding
rule`_ taken over positions up to 29. Decoding follows the same rule with at
most two exponents in step 1, exponents above 29 giving a range failure, and
at most two flips in all in step 3. A set has 16 components in 4 groups of 4.

Small layout
~~~~~~~~~~~~

Row slots are placed as in `Row slots and blocks`_, with the sizes of the
configuration. Slot *s* of a frame sits in frame row *s* div ``row_slots``.
Its information bits come first in the row, at row bits
``row_slots`` × *i* ... of the information region, and its parity bits after
the information of every slot of the row. One package function
(``slot_bit_place``) gives the frame bit of bit *i* of slot *s* from these
rules, and every unit that places block bits in words uses it, at both sizes.
At full size it gives exactly the layout of `Row slots and blocks`_.

At the formal size each frame row is one slot of 16 bits, so every word
holds exactly one block row: bits 0 to 3 carry its information and bits 4 to
15 its parity. A frame is 16 words and holds one block, row *r* in word *r*,
and a multiframe is 8 frames, block *b* in frame *b*. There is no overhead,
alignment word or fill. Frame-aligned words come at most once every 8
cycles, so a block period is at least 128 cycles.

Derived figures
~~~~~~~~~~~~~~~

The schedule constants are written as functions of the configuration. The
shortest period is the fewest words between the first words of two
consecutive blocks in the layout, times ``word_gap``. The decoder and router
pipelines do not scale with the block, so T_SCHED and T_ISSUE keep the same
margins in cycles at both sizes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Rule
     - Full size
     - Formal size
   * - Words of a frame
     - frame_rows × row_slots × block_size / word_width
     - 255
     - 16
   * - Blocks of a multiframe
     - mf_frames × frame_rows × row_slots / block_size
     - 128
     - 8
   * - Shortest period
     - from the layout, in cycles
     - 504
     - 128
   * - T_SCHED
     - shortest period - 8
     - 496
     - 120
   * - T_ISSUE
     - T_SCHED - 40
     - 456
     - 80
   * - C_WAIT
     - 3 × groups of a set
     - 96
     - 12
   * - C_LATE
     - 2 × groups of a set
     - 64
     - 8
   * - G_MAX
     - 12 × groups of a set
     - 384
     - 48
   * - F_LEAD
     - 6
     - 6
     - 6
   * - T_STOP
     - shortest period / 2, rounded up to a power of two
     - 256
     - 64
   * - Default *L*
     - 5 × block_size² / word_width × word_gap + 1
     - 2,541
     - 641
   * - Smallest *L*
     - 2 × shortest period, rounded up to a power of two
     - 1,024
     - 256
   * - ``LATENCY.L`` width
     - bits of the default *L*, plus one
     - 13
     - 11
   * - Window memory rows a bank
     - 2 × block words, at most 256
     - 256
     - 32
   * - Window memory words
     - 5 block words rounded up to whole banks
     - 2,560
     - 96
   * - Router ports a lane, groups outstanding
     - fixed
     - 4, 32
     - 4, 32
   * - Store queue depths (near set, arriving set)
     - 16, and 32 if a set has more than 16 groups, else 16
     - 16 and 32
     - 16 and 16

The arriving queue of a lane keeps 32 entries at full size, one for each
entry of the lane in the arriving set. At the formal size a lane has 4
entries of a set, and the queue takes 16, the least that it accepts with 4
ports and a margin of three cycles (the router's two, and one for the
store's input register). That is enough for the traffic of this size. A group
has 8 flips there, so it sends a lane at most 8 updates in two waves, and a
queue is ready only up to 4 entries, which leaves room for 4 updates in each
of the four cycles that its margin covers. The queue never drops an update at
any depth, because the router sends only within the margin of a ready lane.
``dsn_store_queue`` asserts it (``no_overflow_a``), and the store proof checks
that every push comes within the margin of the queue's own room.

At the formal size the scheduler keeps the first-word address of all 8
frames of the multiframe, where the full size keeps 16. The row flags count
the rows in pairs instead of 16 chunks. The component decoder's request and
response keep their full-size fields at both sizes, and the third flip of a
response is never valid at t = 2.
The arrival unit keeps its 16 row-state outputs at both sizes, and at the
formal size only the first carries a row, because a word holds exactly one
block row. The window memory has 3 banks of 32 rows there, and a flip group holds 8
flips, t = 2 from each of the 4 decoders.
