#!/usr/bin/env python3
"""Expected RS(255,239) results for the RS unit testbench, from reedsolo and galois."""

import argparse
import random
import sys

import galois
import numpy as np
import reedsolo

N = 255
K = 239
PARITY = N - K
T = PARITY // 2
CODEWORDS_PER_ROW = 16
ROWS_PER_FRAME = 4


def error_counts(rng, frames):
    """Per-row error counts. Most rows stay within t, some go past it, some are all t."""
    rows = []
    for row in range(frames * ROWS_PER_FRAME):
        kind = row % 8
        if kind == 5:
            counts = [rng.randint(0, 12) for _ in range(CODEWORDS_PER_ROW)]
        elif kind == 6:
            counts = [rng.randint(T + 1, 12) for _ in range(CODEWORDS_PER_ROW)]
        elif kind == 7:
            counts = [T] * CODEWORDS_PER_ROW
        else:
            counts = [rng.randint(0, T) for _ in range(CODEWORDS_PER_ROW)]
        rows.append(counts)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=24)
    parser.add_argument("output")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codec = reedsolo.RSCodec(PARITY, nsize=N, fcr=0, prim=0x11D, generator=2)
    field_rs = galois.ReedSolomon(N, K, c=0)

    messages = []
    codewords = []
    received = []
    patterns = []
    for row, counts in enumerate(error_counts(rng, args.frames)):
        for lane, count in enumerate(counts):
            message = bytes(rng.randrange(256) for _ in range(K))
            codeword = bytes(codec.encode(message))
            word = bytearray(codeword)
            if count > T and lane < 2 and row % 8 == 6:
                # Planted miscorrection. A message with one nonzero symbol encodes to a
                # weight-17 codeword, and an error equal to it on `count` of those places
                # lies within t of the sum, so a bounded-distance decoder returns the sum.
                unit = bytearray(K)
                unit[rng.randrange(K)] = rng.randrange(1, 256)
                neighbour = bytes(codec.encode(bytes(unit)))
                support = [n for n in range(N) if neighbour[n]]
                assert len(support) == 2 * T + 1
                positions = sorted(rng.sample(support, count))
                pattern = [(p, neighbour[p]) for p in positions]
            else:
                pattern = [(p, rng.randrange(1, 256)) for p in sorted(rng.sample(range(N), count))]
            for position, value in pattern:
                word[position] ^= value
            messages.append(message)
            codewords.append(codeword)
            received.append(bytes(word))
            patterns.append(pattern)

    # galois side, one batch
    field = field_rs.field
    galois_parity = field_rs.encode(field(np.frombuffer(b"".join(messages), dtype=np.uint8)
                                          .reshape(-1, K)), output="parity")
    galois_decoded, galois_errors = field_rs.decode(
        field(np.frombuffer(b"".join(received), dtype=np.uint8).reshape(-1, N)),
        output="codeword", errors=True)

    disagreements = 0
    lines = [f"codewords {len(codewords)}"]
    for index, (codeword, word, pattern) in enumerate(zip(codewords, received, patterns)):
        try:
            decoded = bytes(codec.decode(word)[1])
            status = "mis" if decoded != codeword else "ok"
        except reedsolo.ReedSolomonError:
            decoded = word
            status = "fail"
        if len(pattern) <= T and status != "ok":
            disagreements += 1
        if bytes(np.array(galois_parity[index], dtype=np.uint8)) != codeword[K:]:
            disagreements += 1
        if status == "fail":
            if galois_errors[index] != -1:
                disagreements += 1
        elif galois_errors[index] == -1 or bytes(
                np.array(galois_decoded[index], dtype=np.uint8)) != decoded:
            disagreements += 1
        errors = ",".join(f"{p}:{v:02x}" for p, v in pattern) or "-"
        lines.append(f"cw {codeword.hex()} {len(pattern)} {errors} {status} {decoded.hex()}")

    with open(args.output, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    miscorrected = sum(1 for line in lines if " mis " in line)
    print(f"gen_rs_vectors: {len(codewords)} codewords, {miscorrected} miscorrected, "
          f"{disagreements} reedsolo/galois disagreements")
    return 1 if disagreements else 0


if __name__ == "__main__":
    sys.exit(main())
