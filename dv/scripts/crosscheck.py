#!/usr/bin/env python3
"""Cross-check of the model's BCH and RS codecs against galois and reedsolo."""

import argparse
import os
import random
import subprocess
import sys

# The JIT and BLAS thread pools thrash on a shared machine
for _name in ("NUMBA_NUM_THREADS", "OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

try:
    import galois  # noqa: E402
    import reedsolo  # noqa: E402
except ImportError as err:  # a check that cannot run fails
    print(f"cannot import {err.name}")
    print("0 passed, 1 failed")
    sys.exit(1)

STATUS_NAMES = ["ZERO", "CORRECTED", "FAIL_LOCATOR", "FAIL_RANGE", "FAIL_CHECK"]


class Model:
    def __init__(self, path):
        self.proc = subprocess.Popen([path], stdin=subprocess.PIPE, stdout=subprocess.PIPE, text=True)

    def ask(self, lines):
        out = self.proc.communicate("\n".join(lines) + "\n")[0].splitlines()
        if len(out) != len(lines):
            raise RuntimeError(f"model answered {len(out)} lines for {len(lines)} requests")
        return out


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.shown < 20:
                print(f"FAIL {what}")
                self.shown += 1


# Component code ---------------------------------------------------------------------------------


class Component:
    """Independent reference of the component rule, built on galois."""

    def __init__(self, degree, poly, t, half):
        self.field = galois.GF(2**degree, irreducible_poly=poly)
        self.degree = degree
        self.t = t
        self.half = half
        self.n_full = 2**degree - 1
        self.bch_len = 2 * half - 2
        self.shorten = self.n_full - self.bch_len
        k_full = self.n_full - degree * t
        self.code = galois.BCH(self.n_full, k_full, extension_field=self.field, alpha=self.field(2))
        assert self.code.t == t
        alpha = self.field(2)
        # Syndrome bits of each exponent, for states built from words
        self.exp_state = []
        for e in range(self.n_full):
            s = 0
            for j in range(t):
                s |= int(alpha ** ((2 * j + 1) * e)) << (j * degree)
            self.exp_state.append(s)

    def state(self, bits):
        s, p0, p1 = 0, 0, 0
        for p in range(self.bch_len):
            if bits[p]:
                s ^= self.exp_state[self.bch_len - 1 - p]
                if p < self.half:
                    p0 ^= 1
                else:
                    p1 ^= 1
        p0 ^= bits[self.bch_len]
        p1 ^= bits[self.bch_len + 1]
        return s | (p0 << (self.t * self.degree)) | (p1 << (self.t * self.degree + 1))

    def carrier(self, syndromes):
        """A full-length word whose syndromes are `syndromes`, from the lowest exponents."""
        r = self.degree * self.t
        basis = galois.GF2(np.array([[(self.exp_state[e] >> b) & 1 for e in range(r)] for b in range(r)]))
        target = galois.GF2(np.array([(syndromes >> b) & 1 for b in range(r)]))
        x = np.linalg.solve(basis, target)
        word = np.zeros(self.n_full, dtype=int)
        for e in range(r):
            word[self.n_full - 1 - e] = int(x[e])
        return word

    def decode_words(self, words, states):
        """Reference results for full-length carrier words and their states."""
        received = galois.GF2(np.array(words))
        decoded, counts = self.code.decode(received, output="codeword", errors=True)
        results = []
        r = self.degree * self.t
        for i, state in enumerate(states):
            syn = state & ((1 << r) - 1)
            p0 = (state >> r) & 1
            p1 = (state >> (r + 1)) & 1
            if state == 0:
                results.append(("ZERO", []))
                continue
            if counts[i] < 0:
                results.append(("FAIL_LOCATOR", []))
                continue
            diff = np.nonzero(np.array(decoded[i]) != np.array(received[i]))[0]
            exps = [self.n_full - 1 - int(d) for d in diff]
            # the decoder's pattern must reproduce the syndromes
            check = 0
            for e in exps:
                check ^= self.exp_state[e]
            if check != syn or len(exps) != counts[i] or len(exps) > self.t:
                results.append(("FAIL_LOCATOR", []))
                continue
            if any(e > self.bch_len - 1 for e in exps):
                results.append(("FAIL_RANGE", []))
                continue
            flips = [self.bch_len - 1 - e for e in exps]
            r0 = p0 ^ (sum(1 for p in flips if p < self.half) & 1)
            r1 = p1 ^ (sum(1 for p in flips if p >= self.half) & 1)
            if len(flips) + r0 + r1 > self.t:
                results.append(("FAIL_CHECK", []))
                continue
            if r0:
                flips.append(self.bch_len)
            if r1:
                flips.append(self.bch_len + 1)
            results.append(("CORRECTED", sorted(flips)))
        return results

    def encode_info(self, info):
        """Component word: info bits, BCH parity from galois, check bits."""
        message = galois.GF2(np.concatenate([np.zeros(self.shorten, dtype=int), np.array(info)]))
        codeword = np.array(self.code.encode(message))[self.shorten:]
        bits = [int(b) for b in codeword]
        bits.append(sum(bits[: self.half]) & 1)
        bits.append(sum(bits[self.half : self.bch_len]) & 1)
        return bits


def component_cases(comp, rng, words, states):
    """Word cases (codeword plus errors) and raw-state cases."""
    length = 2 * comp.half
    info_len = comp.bch_len - comp.degree * comp.t
    cases = []
    edges = [0, comp.half - 1, comp.half, comp.bch_len - comp.degree * comp.t - 1, comp.bch_len - 1, length - 2, length - 1]
    for i in range(words):
        info = [rng.randrange(2) for _ in range(info_len)]
        bits = comp.encode_info(info)
        kind = i % 6
        if kind == 0:
            weight = rng.randrange(comp.t + 1)
            positions = rng.sample(range(length), weight)
        elif kind == 1:
            weight = rng.randrange(1, comp.t + 1)
            positions = rng.sample(edges, min(weight, len(edges)))
        elif kind == 2:
            # t + 1 errors in one half: the check bits must refuse a BCH miscorrection
            half = rng.randrange(2)
            span = range(0, comp.half) if half == 0 else range(comp.half, comp.bch_len)
            positions = rng.sample(span, comp.t + 1)
        elif kind == 3:
            positions = rng.sample(range(length), comp.t + 1)
        else:
            positions = rng.sample(range(length), rng.randrange(comp.t + 2, 2 * comp.t + 3))
        for p in positions:
            bits[p] ^= 1
        cases.append(("word", bits))
    for i in range(states):
        top = comp.degree * comp.t + 2
        if i % 3 == 0:
            state = rng.getrandbits(top)
        else:
            # near the decoding spheres, often with exponents past the shortened length
            exps = rng.sample(range(comp.n_full), rng.randrange(1, comp.t + 1))
            if i % 3 == 1:
                exps[0] = rng.randrange(comp.bch_len, comp.n_full)
            syn = 0
            for e in exps:
                syn ^= comp.exp_state[e]
            state = syn | (rng.getrandbits(2) << (comp.degree * comp.t))
        cases.append(("state", state))
    return cases


def run_component(model_path, comp, name, rng, words, states, tally):
    cases = component_cases(comp, rng, words, states)
    requests, ref_states, carriers = [], [], []
    for kind, value in cases:
        if kind == "word":
            requests.append(f"{name} " + "".join(str(b) for b in value))
            st = comp.state(value)
        else:
            requests.append(f"state{name[-1]} {value:x}")
            st = value
        ref_states.append(st)
        carriers.append(comp.carrier(st & ((1 << (comp.degree * comp.t)) - 1)))
    answers = Model(model_path).ask(requests)
    expected = comp.decode_words(carriers, ref_states)
    seen = {}
    for (kind, value), answer, st, (status, flips) in zip(cases, answers, ref_states, expected):
        fields = answer.split()
        if kind == "word":
            tally.check(int(fields[0], 16) == st, f"{name} state {fields[0]} != {st:08x}")
            fields = fields[1:]
        seen[status] = seen.get(status, 0) + 1
        got = (fields[0], [int(x) for x in fields[1:]])
        tally.check(got == (status, flips), f"{name} {kind} state {st:08x}: model {got}, reference {(status, flips)}")
    print(f"  {name}: {len(cases)} cases, reference results {dict(sorted(seen.items()))}")
    # every status must have been exercised
    for status in STATUS_NAMES:
        tally.check(seen.get(status, 0) > 0, f"{name}: no case gave {status}")


# RS ---------------------------------------------------------------------------------------------


def run_rs(model_path, rng, count, tally):
    field = galois.GF(2**8, irreducible_poly=0x11D)
    code = galois.ReedSolomon(255, 239, field=field, alpha=field(2), c=0)
    rsc = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)

    messages, received, kinds = [], [], []
    for i in range(count):
        msg = bytes(rng.randrange(256) for _ in range(239))
        messages.append(msg)
        kind = i % 8
        if kind <= 3:
            nerr = rng.randrange(0, 9)
            positions = rng.sample(range(255), nerr)
        elif kind == 4:
            start = rng.choice([0, 247, 239, rng.randrange(248)])
            positions = list(range(start, start + 8))
        elif kind == 5:
            positions = rng.sample([0, 1, 238, 239, 253, 254] + list(range(240, 253)), 8)
        else:
            positions = rng.sample(range(255), rng.randrange(9, 17))
        kinds.append(len(positions))
        received.append((msg, positions))

    # encoders agree
    enc_answers = Model(model_path).ask([f"rsenc {m.hex()}" for m in messages])
    codewords = []
    for msg, answer in zip(messages, enc_answers):
        ref = bytes(rsc.encode(msg))
        gal = bytes(int(x) for x in code.encode(field(list(msg))))
        tally.check(answer == ref.hex() and ref == gal, "RS encode differs from reedsolo or galois")
        codewords.append(ref)

    noisy = []
    for cw, (msg, positions) in zip(codewords, received):
        b = bytearray(cw)
        for p in positions:
            b[p] ^= rng.choice([1, 0x80, 0xFF, rng.randrange(1, 256)])
        noisy.append(bytes(b))
    dec_answers = Model(model_path).ask([f"rsdec {r.hex()}" for r in noisy])
    gal_dec, gal_n = code.decode(field(np.array([list(r) for r in noisy])), output="codeword", errors=True)

    outcomes = {"fixed": 0, "refused": 0, "other codeword": 0}
    for i, (cw, r, answer) in enumerate(zip(codewords, noisy, dec_answers)):
        status, n, data = answer.split()
        data = bytes.fromhex(data)
        # galois
        if gal_n[i] < 0:
            gal = ("fail", r)
        else:
            gal = ("ok", bytes(int(x) for x in gal_dec[i]))
        # reedsolo
        try:
            _, full, _ = rsc.decode(r)
            rso = ("ok", bytes(full))
        except reedsolo.ReedSolomonError:
            rso = ("fail", r)
        mine = (status, data)
        tally.check(mine == gal, f"RS case {i} ({kinds[i]} errors): model {status} differs from galois {gal[0]}")
        tally.check(mine == rso, f"RS case {i} ({kinds[i]} errors): model {status} differs from reedsolo {rso[0]}")
        if kinds[i] <= 8:
            tally.check(status == "ok" and data == cw, f"RS case {i}: {kinds[i]} errors not corrected")
        if status == "fail":
            outcomes["refused"] += 1
        elif data == cw:
            outcomes["fixed"] += 1
        else:
            outcomes["other codeword"] += 1
    print(f"  RS: {count} cases, {outcomes}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="model_cli executable")
    parser.add_argument("--seed", default="crosscheck")
    parser.add_argument("--bch3-words", type=int, default=400)
    parser.add_argument("--bch3-states", type=int, default=200)
    parser.add_argument("--bch2-words", type=int, default=600)
    parser.add_argument("--bch2-states", type=int, default=600)
    parser.add_argument("--rs", type=int, default=300)
    args = parser.parse_args()

    tally = Tally()
    rng = random.Random(args.seed)
    try:
        print("component code t = 2 over GF(2^5)")
        run_component(args.model, Component(5, 0x25, 2, 16), "bch2", rng, args.bch2_words, args.bch2_states, tally)
        print("component code t = 3 over GF(2^10)")
        run_component(args.model, Component(10, 0x409, 3, 510), "bch3", rng, args.bch3_words, args.bch3_states, tally)
        print("RS(255,239)")
        run_rs(args.model, rng, args.rs, tally)
    except Exception as err:  # a crash is a failure, never a skip
        print(f"FAIL crosscheck stopped: {err!r}")
        tally.failed += 1
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
