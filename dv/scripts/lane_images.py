#!/usr/bin/env python3
"""Choose the line images of the lane alignment words of frame rows 1 to 3.

Each lane of the four-lane line carries one of four 48-bit marks once a lane frame: the
FAS of row 0, sent in clear, and the lane alignment words of rows 1 to 3, which are
scrambled like the rest of the overhead. We pick the three line images (word xor
scrambler at its place) by a seeded random search, derive the words from them, and print
both with the figures they were chosen on. The script is deterministic, so running it
again prints the same values.
"""

import argparse
import random
import sys

ROW_BITS = 4080 * 8
FRAME_BITS = 4 * ROW_BITS
WORD_W = 512
LANE_W = 128
LANES = 4
MARK_BITS = 48
FAS = 0x282828F6F6F6
LFSR_W = 23
LFSR_TAP = 18

# Overhead bytes of a row and which of them a window may see as fixed line bits
MFAS_BYTE = 6
MODE_BYTE = 7
COUNT_BYTE = 8
OH_BITS = 128

SEED = 20261221
CANDIDATES = 3000


def scrambler(length):
    """z(n) = 1 for n < 23, z(n - 23) xor z(n - 18) after, as a list of bits."""
    z = [1] * LFSR_W
    for n in range(LFSR_W, length):
        z.append(z[n - LFSR_W] ^ z[n - LFSR_TAP])
    return z


def bits_value(bits):
    value = 0
    for i, bit in enumerate(bits):
        value |= bit << i
    return value


def popcount(value):
    return bin(value).count("1")


class Mark:
    """One row's overhead on the line: the image, and which of the 128 bits are fixed."""

    def __init__(self, row, image, z):
        self.row = row
        start = ROW_BITS * row
        self.key = bits_value(z[start:start + OH_BITS])
        if row == 0:
            self.key &= ~((1 << MARK_BITS) - 1)  # FAS in clear
        wild = {MFAS_BYTE}
        if row == 0:
            wild |= {MODE_BYTE, COUNT_BYTE}
        self.known = 0
        for byte in range(OH_BITS // 8):
            if byte not in wild:
                self.known |= 0xFF << (8 * byte)
        self.set_image(image)

    def set_image(self, image):
        self.image = image
        # Reserved bytes are 00, so the line shows the key there
        self.line = (self.key & ~((1 << MARK_BITS) - 1)) | image

    def window(self, shift):
        """Line bits shift .. shift + 47 around the mark, with a mask of the known ones.

        Bits before the mark (negative shift) are the lane's previous word, which carries
        parity and is taken as unknown."""
        mask48 = (1 << MARK_BITS) - 1
        if shift >= 0:
            return (self.line >> shift) & mask48, (self.known >> shift) & mask48
        lead = -shift
        return (self.line << lead) & mask48, (self.known << lead) & mask48


def false_match_bits(image, mark, shift):
    """Unknown bits a window must match by chance, or None if a known bit differs."""
    value, known = mark.window(shift)
    if (value ^ image) & known:
        return None
    return MARK_BITS - popcount(known)


def mark_figures(marks, skip_fas=False):
    """Smallest pairwise distance, smallest known mismatch over positive shifts, and the
    fewest chance bits that any false match near a mark needs. The FAS against its own
    mark can be left out."""
    images = [m.image for m in marks]
    distance = min(popcount(a ^ b) for i, a in enumerate(images) for b in images[i + 1:])
    positive = MARK_BITS
    chance = MARK_BITS
    for index, image in enumerate(images):
        for mark in marks:
            if skip_fas and index == 0 and mark.row == 0:
                continue
            for shift in range(-(MARK_BITS - 1), MARK_BITS):
                if shift == 0 and image == mark.image:
                    continue
                value, known = mark.window(shift)
                if shift > 0:
                    positive = min(positive, popcount((value ^ image) & known))
                needed = false_match_bits(image, mark, shift)
                if needed is not None:
                    chance = min(chance, needed)
    return distance, positive, chance


def correlation(images, skip_fas=False):
    """Largest aperiodic correlation, in +-1 form, of any image with itself at a nonzero
    shift or with another image at any shift. The FAS with itself can be left out,
    because it is given."""
    worst = 0
    for i, a in enumerate(images):
        for j, b in enumerate(images):
            if skip_fas and i == 0 and j == 0:
                continue
            for shift in range(-(MARK_BITS - 1), MARK_BITS):
                if i == j and shift == 0:
                    continue
                length = MARK_BITS - abs(shift)
                mask = (1 << length) - 1
                if shift >= 0:
                    x, y = (a >> shift) & mask, b & mask
                else:
                    x, y = a & mask, (b >> -shift) & mask
                worst = max(worst, abs(length - 2 * popcount(x ^ y)))
    return worst


def lane_streams(z):
    """Each lane's bit stream over one frame of all-zero content (fill words only)."""
    streams = []
    for lane in range(LANES):
        bits = []
        for word in range(FRAME_BITS // WORD_W):
            base = word * WORD_W + lane * LANE_W
            bits.extend(z[base:base + LANE_W])
        streams.append(bits)
    return streams


def fill_distance(images, streams):
    """Fewest bit differences between an image and any 48-bit window of a lane's stream
    when every frame bit is 0 before scrambling, as in fill."""
    best = MARK_BITS
    mask = (1 << MARK_BITS) - 1
    for stream in streams:
        # The stream wraps into the next frame, which starts the scrambler again
        doubled = bits_value(stream + stream[:MARK_BITS])
        for start in range(len(stream)):
            window = (doubled >> start) & mask
            for image in images:
                best = min(best, popcount(window ^ image))
    return best


def choose(z, candidates, seed):
    rng = random.Random(seed)
    marks = [Mark(0, FAS, z)]
    for row in range(1, 4):
        best = None
        for _ in range(candidates):
            image = rng.getrandbits(MARK_BITS)
            trial = marks + [Mark(row, image, z)]
            distance, positive, chance = mark_figures(trial, skip_fas=True)
            score = (min(chance, 40), positive, distance,
                     -correlation([m.image for m in trial], skip_fas=True))
            if best is None or score > best[0]:
                best = (score, image)
        marks.append(Mark(row, best[1], z))
    return marks


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--candidates", type=int, default=CANDIDATES)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--skip-fill", action="store_true",
                        help="leave out the slow check against the fill stream")
    args = parser.parse_args()

    z = scrambler(FRAME_BITS + MARK_BITS)
    marks = choose(z, args.candidates, args.seed)
    images = [m.image for m in marks]

    # Rows 1 to 3 go to logical lanes 3, 2 and 1, at lane words 63, 127 and 191
    print("row  lane  lane word  line image     word           byte 6 key")
    for mark in marks:
        start = ROW_BITS * mark.row
        lane_word = start // WORD_W
        logical = (LANES - mark.row) % LANES
        key48 = mark.key & ((1 << MARK_BITS) - 1)
        word = mark.image ^ key48
        mfas_key = bits_value(z[start + 8 * MFAS_BYTE:start + 8 * MFAS_BYTE + 8])
        print(f"{mark.row:3d}  {logical:4d}  {lane_word:9d}  {mark.image:012X}  "
              f"{word:012X}  {mfas_key:02X}")
        words = " ".join(f"{(word >> (8 * b)) & 0xFF:02X}" for b in range(MARK_BITS // 8))
        print(f"     word bytes 0 to 5: {words}")

    distance, positive, chance = mark_figures(marks, skip_fas=True)
    fas_positive = mark_figures(marks)[1]
    print(f"smallest distance between two images: {distance} bits")
    print(f"smallest known mismatch, window after a mark start: {positive} bits "
          f"({fas_positive} with the FAS against itself)")
    print(f"fewest chance bits of a false match within 47 bits of a mark: {chance}")
    print(f"largest aperiodic correlation (+-1 form, 48 at best match): "
          f"{correlation(images, skip_fas=True)} "
          f"({correlation(images)} with the FAS against itself)")
    if not args.skip_fill:
        print(f"smallest distance to a window of a fill stream: "
              f"{fill_distance(images, lane_streams(z))} bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
