#!/usr/bin/env python3
"""Write the constant tables of the staircase syndrome logic as a SystemVerilog package."""

import argparse
import pathlib
import sys

DEGREE = 10
PRIMITIVE = 0x409  # x^10 + x^3 + 1
ORDER = (1 << DEGREE) - 1
BLOCK = 510
BCH_LEN = 2 * BLOCK - 2
PARITY = 30
SLOT_INFO = 478
SLOT_PARITY = 32
WORD = 512
LANES = WORD // SLOT_PARITY
ROW_BITS = 4080 * 8
INFO_BITS = 3824 * 8
FRAME_ROWS = 4
FRAME_WORDS = FRAME_ROWS * ROW_BITS // WORD
SLOTS_ROW = 64
SLOTS_FRAME = SLOTS_ROW * FRAME_ROWS
MF_FRAMES = 255
SEGMENTS = 3
ROW_MARGIN = 15  # rows below 0 that a lane base can point at
SHIFT_BIAS = SLOT_INFO - 1
COLUMN_TABLE = 1024
POWERS = (1, 3, 5)


def field():
    exp = [0] * ORDER
    value = 1
    for power in range(ORDER):
        exp[power] = value
        value <<= 1
        if value >> DEGREE:
            value ^= PRIMITIVE
    return exp


EXP = field()


def alpha(e):
    return EXP[e % ORDER]


def weight(e):
    """S1, S3, S5 of a single bit at exponent e, packed from S1 up."""
    return alpha(e) | (alpha(3 * e) << DEGREE) | (alpha(5 * e) << (2 * DEGREE))


def gf_mul(a, b):
    product = 0
    for bit in range(DEGREE):
        if (b >> bit) & 1:
            product ^= a << bit
    for bit in range(2 * DEGREE - 2, DEGREE - 1, -1):
        if (product >> bit) & 1:
            product ^= PRIMITIVE << (bit - DEGREE)
    return product


def row_weights():
    # Row bit i sits at component position 510 + i
    table = []
    for i in range(BLOCK):
        table.append(weight(BCH_LEN - 1 - BLOCK - i) if i < BLOCK - 2 else 0)
    return table


def column_weights():
    # Entry u + ROW_MARGIN is the weight of column-half position u, padded to a power of two
    used = [weight(BCH_LEN - 1 - (index - ROW_MARGIN)) for index in range(BLOCK + ROW_MARGIN)]
    return used + [0] * (COLUMN_TABLE - len(used))


def step_matrices():
    # Multiplication by alpha^(j (510 wrap - i)), one column per input bit
    table = []
    for step in range(LANES):
        for wrap in range(2):
            for power in POWERS:
                factor = alpha(power * (BLOCK * wrap - step))
                table.append([gf_mul(factor, 1 << bit) for bit in range(DEGREE)])
    return table


def parity_map():
    # Columns of the syndrome matrix of the 30 BCH parity bits, then its inverse
    columns = [weight(PARITY - 1 - t) for t in range(PARITY)]
    rows = []
    for syn_bit in range(PARITY):
        row = 0
        for t in range(PARITY):
            if (columns[t] >> syn_bit) & 1:
                row |= 1 << t
        rows.append(row | (1 << (PARITY + syn_bit)))
    for col in range(PARITY):
        pivot = next((r for r in range(col, PARITY) if (rows[r] >> col) & 1), None)
        if pivot is None:
            sys.exit("parity matrix is singular")
        rows[col], rows[pivot] = rows[pivot], rows[col]
        for r in range(PARITY):
            if r != col and (rows[r] >> col) & 1:
                rows[r] ^= rows[col]
    inverse_rows = [row >> PARITY for row in rows]
    # map[b] = parity bits produced by syndrome bit b
    result = []
    for syn_bit in range(PARITY):
        value = 0
        for t in range(PARITY):
            if (inverse_rows[t] >> syn_bit) & 1:
                value |= 1 << t
        result.append(value)
    for syn_bit in range(PARITY):
        check = 0
        for t in range(PARITY):
            if (result[syn_bit] >> t) & 1:
                check ^= columns[t]
        if check != 1 << syn_bit:
            sys.exit("parity map check failed")
    return result


def frame_bit_owner(n):
    row, q = divmod(n, ROW_BITS)
    if q < INFO_BITS:
        slot, column = divmod(q, SLOT_INFO)
        return ("info", SLOTS_ROW * row + slot, column)
    slot, column = divmod(q - INFO_BITS, SLOT_PARITY)
    return ("parity", SLOTS_ROW * row + slot, SLOT_INFO + column)


def word_tables():
    entries = []
    for w in range(FRAME_WORDS):
        lane_mask = 0
        lane_slots = {}
        segments = {}
        for b in range(WORD):
            kind, slot, column = frame_bit_owner(WORD * w + b)
            if kind == "parity":
                lane = b // SLOT_PARITY
                lane_mask |= 1 << lane
                lane_slots.setdefault(lane, slot)
                if lane_slots[lane] != slot or column - SLOT_INFO != b % SLOT_PARITY:
                    sys.exit(f"word {w}: lane {lane} is not one slot")
            else:
                segments.setdefault(slot, []).append((b, column))
        lanes = sorted(lane_slots)
        base = lane_slots[lanes[0]] - lanes[0] if lanes else 0
        for lane in lanes:
            if lane_slots[lane] != base + lane:
                sys.exit(f"word {w}: lane slots are not consecutive")
            if lane_slots[lane] // SLOTS_ROW != lane_slots[lanes[0]] // SLOTS_ROW:
                sys.exit(f"word {w}: lanes of two frame rows")
        slots = sorted(segments)
        if len(slots) > SEGMENTS:
            sys.exit(f"word {w}: more than three segments")
        first = slots[0] if slots else 0
        shift = 0
        valid = start = end = 0
        for k, slot in enumerate(slots):
            if slot != first + k or slot // SLOTS_ROW != first // SLOTS_ROW:
                sys.exit(f"word {w}: segments are not consecutive")
            bits = segments[slot]
            offset = bits[0][0] - bits[0][1]
            if any(b - c != offset for b, c in bits):
                sys.exit(f"word {w}: segment is not contiguous")
            if k == 0:
                shift = offset + SHIFT_BIAS
            elif offset != shift - SHIFT_BIAS + SLOT_INFO * k:
                sys.exit(f"word {w}: segment offsets do not follow")
            valid |= 1 << k
            if bits[0][1] == 0:
                start |= 1 << k
            if bits[-1][1] == SLOT_INFO - 1:
                end |= 1 << k
        entries.append(
            {
                "lane_mask": lane_mask,
                "lane_base": base & 0x3FF,
                "seg_valid": valid,
                "seg_start": start,
                "seg_end": end,
                "seg_slot": first,
                "shift": shift,
            }
        )
    return entries


def packed(name, width, values, per_line, comment):
    digits = (width + 3) // 4
    out = [f"  // {comment}"]
    out.append(f"  localparam logic [{len(values) - 1}:0][{width - 1}:0] {name} = {{")
    items = [f"{width}'h{v:0{digits}X}" for v in reversed(values)]
    for start in range(0, len(items), per_line):
        tail = "," if start + per_line < len(items) else ""
        out.append("      " + ", ".join(items[start:start + per_line]) + tail)
    out.append("  };")
    out.append("")
    return out


def render():
    words = word_tables()
    steps = step_matrices()
    flat_steps = []
    for matrix in steps:
        value = 0
        for bit, column in enumerate(matrix):
            value |= column << (DEGREE * bit)
        flat_steps.append(value)
    out = [
        "// Generated by rtl/gen/gen_sc_tables.py, do not edit",
        "package dsn_sc_tables_pkg;",
        "",
        "  // The encoder and the arrival unit each use only some of the tables",
        "  // verilator lint_off UNUSEDPARAM",
        "  // verilog_format: off",
        "",
        "  localparam int unsigned SC_ROW_MARGIN = %d;" % ROW_MARGIN,
        "  localparam int unsigned SC_SHIFT_BIAS = %d;" % SHIFT_BIAS,
        "",
    ]
    out += packed("SC_ROW_WEIGHT", PARITY, row_weights(), 6,
                  "S1, S3, S5 of row bit i at position 510 + i")
    out += packed("SC_COLUMN_WEIGHT", PARITY, column_weights(), 6,
                  "S1, S3, S5 of column-half position u, entry u + SC_ROW_MARGIN, zero past the block")
    out += packed("SC_STEP", DEGREE * DEGREE, flat_steps, 2,
                  "Times alpha^(j (510 wrap - i)), entry 6 i + 3 wrap + (j - 1) / 2")
    out += packed("SC_PARITY_MAP", PARITY, parity_map(), 6,
                  "BCH parity bits for each syndrome bit")
    out += packed("SC_WORD_LANE_MASK", LANES, [e["lane_mask"] for e in words], 8,
                  "Parity lanes of each frame word")
    out += packed("SC_WORD_LANE_BASE", 10, [e["lane_base"] for e in words], 8,
                  "Frame slot of lane 0, two's complement")
    out += packed("SC_WORD_SEG_VALID", SEGMENTS, [e["seg_valid"] for e in words], 12,
                  "Information segments present")
    out += packed("SC_WORD_SEG_START", SEGMENTS, [e["seg_start"] for e in words], 12,
                  "Segments holding column 0")
    out += packed("SC_WORD_SEG_END", SEGMENTS, [e["seg_end"] for e in words], 12,
                  "Segments holding column 477")
    out += packed("SC_WORD_SEG_SLOT", 8, [e["seg_slot"] for e in words], 12,
                  "Frame slot of segment 0")
    out += packed("SC_WORD_SHIFT", 10, [e["shift"] for e in words], 8,
                  "Word bit of column 0 of segment 0, plus SC_SHIFT_BIAS")
    out += packed("SC_FRAME_ROW", 9, [(SLOTS_FRAME * f) % BLOCK for f in range(MF_FRAMES)], 8,
                  "Block row of the first slot of each frame")
    out += packed("SC_FRAME_BLOCK", 7, [(SLOTS_FRAME * f) // BLOCK for f in range(MF_FRAMES)], 8,
                  "Block number of the first slot of each frame")
    out.append("  // verilog_format: on")
    out.append("  // verilator lint_on UNUSEDPARAM")
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()
    text = render()
    if args.check:
        if args.output.read_text() != text:
            sys.exit(f"{args.output} is out of date")
        return
    args.output.write_text(text)


if __name__ == "__main__":
    main()
