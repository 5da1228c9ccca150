#!/usr/bin/env python3
"""Check the C reference line codec against galois and an independent SEC-DED matrix."""

import argparse
import ctypes
import pathlib
import random
import subprocess
import sys
import time

import galois
import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
MODEL = REPO / "dv" / "model"
CASES = REPO / "tests" / "cases"

CELLS = 292
DATA_CELLS = 256
ODD_N = 275
ODD_K = 265
FLAG_CELL = 256
FMT_CELL = 264
BCH_N = {0: 274, 1: 292}
BCH_T = {0: 2, 1: 4}
BCH_GEN = {0: 0x495C9, 1: 0x1CC2B989A1}
MINIMAL = {1: 0x211, 3: 0x259, 5: 0x331, 7: 0x299}
CLEAN, CORR, UNCORR = 0, 1, 2
SEED = 20261220


class DecodeResult(ctypes.Structure):
    _fields_ = [
        ("data", ctypes.c_uint8 * 64),
        ("odd_status", ctypes.c_int),
        ("even_status", ctypes.c_int),
        ("odd_bits", ctypes.c_int),
        ("even_bits", ctypes.c_int),
        ("fmt", ctypes.c_int),
        ("flags", ctypes.c_uint8),
    ]


class Codec:
    """ctypes view of lzf_codec.c."""

    def __init__(self, build):
        build.mkdir(parents=True, exist_ok=True)
        library = build / "liblzf_codec.so"
        subprocess.run(
            ["gcc", "-std=c99", "-O2", "-Wall", "-fPIC", "-shared", "-o", str(library),
             str(MODEL / "lzf_codec.c")],
            check=True)
        self.lib = ctypes.CDLL(str(library))
        self.cells = ctypes.c_uint8 * CELLS
        self.lib.lzf_odd_decode.restype = ctypes.c_int
        self.lib.lzf_even_decode.restype = ctypes.c_int

    def encode(self, data, flags, fmt):
        levels = self.cells()
        self.lib.lzf_encode((ctypes.c_uint8 * 64)(*data), ctypes.c_uint8(flags), fmt, levels)
        return np.frombuffer(bytes(levels), dtype=np.uint8).copy()

    def decode(self, levels, region_fmt):
        result = DecodeResult()
        self.lib.lzf_decode(self.cells(*levels.tolist()), region_fmt, ctypes.byref(result))
        return result

    def odd_decode(self, odd):
        buffer = self.cells(*odd.tolist())
        bits = ctypes.c_int()
        status = self.lib.lzf_odd_decode(buffer, ctypes.byref(bits))
        return status, bits.value, np.frombuffer(bytes(buffer), dtype=np.uint8).copy()

    def even_decode(self, even, fmt):
        buffer = self.cells(*even.tolist())
        bits = ctypes.c_int()
        status = self.lib.lzf_even_decode(buffer, fmt, ctypes.byref(bits))
        return status, bits.value, np.frombuffer(bytes(buffer), dtype=np.uint8).copy()


# Line format written out from its definition
def split(levels):
    odd = (levels >> 1) & 1
    even = odd ^ (levels & 1)
    return odd.astype(np.uint8), even.astype(np.uint8)


def join(odd, even):
    return ((odd << 1) | (odd ^ even)).astype(np.uint8)


def user_bits(data):
    return np.unpackbits(np.array(data, dtype=np.uint8), bitorder="little")


def hsiao_matrix():
    weight3 = [v for v in range(1024) if bin(v).count("1") == 3]
    weight5 = [v for v in range(1024) if bin(v).count("1") == 5]
    columns = (weight3 + weight5)[:ODD_K] + [1 << k for k in range(10)]
    return np.array([[(c >> k) & 1 for c in columns] for k in range(10)], dtype=np.uint8)


class Checker:
    def __init__(self, codec, rng):
        self.codec = codec
        self.rng = rng
        self.failures = 0
        self.counts = {}
        self.field = galois.GF(2**9, irreducible_poly=0x211)
        self.bch = {fmt: galois.BCH(511, d=2 * BCH_T[fmt] + 1, extension_field=self.field)
                    for fmt in (0, 1)}
        self.hsiao = hsiao_matrix()

    def fail(self, message):
        if self.failures < 20:
            print("FAIL", message)
        self.failures += 1

    def count(self, key, amount=1):
        self.counts[key] = self.counts.get(key, 0) + amount

    def random_line(self):
        return [self.rng.randrange(256) for _ in range(64)], self.rng.randrange(256)

    def edge_lines(self):
        lines = [([0] * 64, 0), ([255] * 64, 0), ([0] * 64, 0xFF), ([255] * 64, 0xFF),
                 ([0x55] * 64, 0xAA), ([0xAA] * 64, 0x55)]
        for bit in (0, 1, 62, 63, 255, 256, 510, 511):
            data = [0] * 64
            data[bit // 8] = 1 << (bit % 8)
            lines.append((data, 0x01 << (bit // 64)))
        return lines

    def galois_vector(self, even, fmt):
        # galois lists coefficients from the highest degree down
        return galois.GF2(even[:BCH_N[fmt]][::-1].copy())

    # Field and generators
    def check_parameters(self):
        if int(self.field.irreducible_poly) != 0x211 or int(self.field.primitive_element) != 2:
            self.fail("galois field is not GF(2^9) with p = 0x211 and alpha = x")
        alpha = self.field.primitive_element
        for power, expected in MINIMAL.items():
            if int((alpha**power).minimal_poly()) != expected:
                self.fail(f"minimal polynomial m{power} differs from {expected:#x}")
        for fmt in (0, 1):
            code = self.bch[fmt]
            generator = int(code.generator_poly)
            if generator != BCH_GEN[fmt] or code.t != BCH_T[fmt]:
                self.fail(f"galois generator {generator:#x} t={code.t} differs from "
                          f"{BCH_GEN[fmt]:#x} t={BCH_T[fmt]}")
            self.count(f"generator t={BCH_T[fmt]} equal")

    # Encoder against the definition and against galois
    def check_encoder(self, randoms):
        for fmt in (0, 1):
            lines = self.edge_lines() + [self.random_line() for _ in range(randoms)]
            vectors = []
            for data, flags in lines:
                levels = self.codec.encode(data, flags, fmt)
                odd, even = split(levels)
                bits = user_bits(data)
                flips = np.repeat([(flags >> j) & 1 for j in range(8)], 32).astype(np.uint8)
                expected_odd = np.ones(CELLS, dtype=np.uint8)
                expected_odd[:DATA_CELLS] = bits[1::2]
                expected_odd[FLAG_CELL:FLAG_CELL + 8] = [(flags >> j) & 1 for j in range(8)]
                expected_odd[FMT_CELL] = fmt
                if not np.array_equal(odd[:ODD_K], expected_odd[:ODD_K]) or \
                        not np.all(odd[ODD_N:] == 1):
                    self.fail(f"odd bits or odd pad wrong, t={BCH_T[fmt]}")
                if (self.hsiao.astype(int) @ odd[:ODD_N] % 2).any():
                    self.fail(f"odd half is not a SEC-DED codeword, t={BCH_T[fmt]}")
                if not np.array_equal(even[:DATA_CELLS], bits[0::2] ^ flips) or \
                        not np.all(even[BCH_N[fmt]:] == 0):
                    self.fail(f"even data or even pad wrong, t={BCH_T[fmt]}")
                vectors.append(self.galois_vector(even, fmt))
            detected = self.bch[fmt].detect(galois.GF2(np.array(vectors)))
            if np.any(detected):
                self.fail(f"{int(np.sum(detected))} encoded even halves are not galois codewords "
                          f"at t={BCH_T[fmt]}")
            # Check bits from galois polynomials: p(x) = d(x) x^255 mod g(x)
            generator = self.bch[fmt].generator_poly
            shift = galois.Poly.Degrees([255])
            for vector in vectors[:64]:
                stored = np.array(vector)[::-1]
                message = galois.Poly(galois.GF2(stored[:DATA_CELLS][::-1].copy()))
                parity = (message * shift) % generator
                expected = np.zeros(BCH_N[fmt] - DATA_CELLS, dtype=np.uint8)
                coefficients = np.array(parity.coeffs)[::-1]
                expected[:coefficients.size] = coefficients
                if not np.array_equal(stored[DATA_CELLS:], expected):
                    self.fail(f"check bits differ from d(x) x^255 mod g(x) at t={BCH_T[fmt]}")
            self.count(f"encoded lines t={BCH_T[fmt]}", len(lines))

    # Even half: every pattern of up to t errors is corrected
    def even_patterns(self, fmt, trials):
        n = BCH_N[fmt]
        t = BCH_T[fmt]
        check = list(range(DATA_CELLS, n))
        patterns = []
        for weight in range(1, t + 1):
            patterns.append(check[:weight])
            patterns.append(check[-weight:])
            patterns.append(list(range(n - weight, n)))
            patterns.append(list(range(weight)))
            patterns.append([0, n - 1][:weight] + check[1:weight - 1])
        for _ in range(trials):
            weight = self.rng.randint(1, t)
            pool = check if self.rng.random() < 0.3 else range(n)
            patterns.append(self.rng.sample(pool, weight))
        return patterns

    def check_even_correction(self, trials):
        for fmt in (0, 1):
            n = BCH_N[fmt]
            for pattern in self.even_patterns(fmt, trials):
                data, flags = self.random_line()
                levels = self.codec.encode(data, flags, fmt)
                odd, even = split(levels)
                even[pattern] ^= 1
                # Pad positions take extra errors that must be ignored
                pad = [p for p in range(n, CELLS) if self.rng.random() < 0.3]
                even[pad] ^= 1
                odd[ODD_N:] ^= np.array([self.rng.randrange(2) for _ in range(CELLS - ODD_N)],
                                        dtype=np.uint8)
                result = self.codec.decode(join(odd, even), 1 - fmt)
                if (result.odd_status, result.even_status, result.even_bits) != \
                        (CLEAN, CORR, len(pattern)) or bytes(result.data) != bytes(data) or \
                        result.flags != flags or result.fmt != fmt:
                    self.fail(f"even errors {sorted(pattern)} pad {pad} at t={BCH_T[fmt]}: "
                              f"status {result.odd_status}/{result.even_status}/"
                              f"{result.even_bits}")
                self.count(f"even patterns <= t corrected, t={BCH_T[fmt]}")

            if fmt == 0:
                # Only pad errors at t=2: clean
                for cell in range(n, CELLS):
                    data, flags = self.random_line()
                    odd, even = split(self.codec.encode(data, flags, fmt))
                    even[cell] ^= 1
                    result = self.codec.decode(join(odd, even), 1)
                    if result.even_status != CLEAN or bytes(result.data) != bytes(data):
                        self.fail(f"pad error at cell {cell} not ignored at t=2")
                    self.count("pad-only errors ignored at t=2")

    # Odd half: every single error corrected, every double error flagged
    def check_secded(self):
        data, flags = self.random_line()
        odd, _ = split(self.codec.encode(data, flags, 0))
        for position in range(CELLS):
            received = odd.copy()
            received[position] ^= 1
            status, bits, corrected = self.codec.odd_decode(received)
            expected = (CORR, 1) if position < ODD_N else (CLEAN, 0)
            if (status, bits) != expected or not np.array_equal(corrected[:ODD_N], odd[:ODD_N]):
                self.fail(f"odd single error at {position}: status {status}")
            self.count("odd single errors")
        for first in range(ODD_N):
            for second in range(first + 1, ODD_N):
                received = odd.copy()
                received[[first, second]] ^= 1
                status, _, _ = self.codec.odd_decode(received)
                if status != UNCORR:
                    self.fail(f"odd double error {first},{second} not flagged")
                self.count("odd double errors flagged")

    # Beyond t: compare decisions with galois. The C decoder sorts many random
    # patterns first, and galois (slow in pure Python) gets a sample with up to
    # `trials` miscorrected and `trials` uncorrectable words of each kind.
    def compare_beyond_t(self, patterns, trials):
        summary = []
        for fmt in (0, 1):
            n = BCH_N[fmt]
            t = BCH_T[fmt]
            for weight in (t + 1, t + 2):
                picked = {CORR: [], UNCORR: []}
                decided = {CLEAN: 0, CORR: 0, UNCORR: 0}
                for _ in range(patterns):
                    data, flags = self.random_line()
                    _, even = split(self.codec.encode(data, flags, fmt))
                    even[self.rng.sample(range(n), weight)] ^= 1
                    status, bits, corrected = self.codec.even_decode(even, fmt)
                    decided[status] += 1
                    if status == CLEAN:
                        self.fail(f"{weight} even errors decoded clean at t={t}")
                        continue
                    # A C correction always lands on a codeword within t of the received word
                    if status == CORR:
                        distance = int(np.sum(corrected[:n] != even[:n]))
                        if distance != bits or distance > t:
                            self.fail(f"C correction at t={t} moved {distance} bits, reported {bits}")
                    if len(picked[status]) < trials:
                        picked[status].append((even, status, bits, corrected))

                sample = picked[CORR] + picked[UNCORR]
                vectors = galois.GF2(np.array([self.galois_vector(e[0], fmt) for e in sample]))
                decoded, galois_errors = self.bch[fmt].decode(vectors, output="codeword",
                                                              errors=True)
                corrected_words = galois.GF2(np.array([self.galois_vector(e[3], fmt)
                                                       for e in sample if e[1] == CORR]))
                if corrected_words.size and np.any(self.bch[fmt].detect(corrected_words)):
                    self.fail(f"a C correction at t={t} is not a galois codeword")

                tally = {"both uncorrectable": 0, "both corrected alike": 0,
                         "C only corrected": 0, "galois only corrected": 0,
                         "corrected differently": 0}
                for index, (_, status, bits, corrected) in enumerate(sample):
                    galois_ok = galois_errors[index] >= 0
                    if status == UNCORR and not galois_ok:
                        tally["both uncorrectable"] += 1
                    elif status == CORR and galois_ok:
                        mine = np.array(self.galois_vector(corrected, fmt))
                        if np.array_equal(mine, np.array(decoded[index])) and \
                                bits == galois_errors[index]:
                            tally["both corrected alike"] += 1
                        else:
                            tally["corrected differently"] += 1
                    elif status == CORR:
                        tally["C only corrected"] += 1
                    else:
                        tally["galois only corrected"] += 1
                agree = tally["both uncorrectable"] + tally["both corrected alike"]
                summary.append((t, weight, patterns, decided, len(sample), agree, tally))
                # No explanation for a difference is known, so every one fails
                if agree != len(sample):
                    self.fail(f"decisions differ from galois for {weight} errors at t={t}: "
                              f"{tally}")
        return summary

    # Fixed vectors for the RTL testbenches
    def vector_rows(self, fmt):
        rows = []
        rng = random.Random(SEED + fmt)
        n = BCH_N[fmt]
        t = BCH_T[fmt]
        lines = self.edge_lines() + [([rng.randrange(256) for _ in range(64)], rng.randrange(256))
                                     for _ in range(10)]
        for index, (data, flags) in enumerate(lines):
            levels = self.codec.encode(data, flags, fmt)
            cases = [("clean", [], [])]
            if index >= len(self.edge_lines()):
                cases += [
                    ("odd single", [rng.randrange(ODD_N)], []),
                    ("odd double", rng.sample(range(ODD_N), 2), []),
                    ("even up to t", [], rng.sample(range(n), rng.randint(1, t))),
                    ("even check cells", [], rng.sample(range(DATA_CELLS, n), t)),
                    ("even t+1", [], rng.sample(range(n), t + 1)),
                    ("pads", list(range(ODD_N, CELLS)), list(range(n, CELLS))),
                ]
            for label, odd_errors, even_errors in cases:
                odd, even = split(levels)
                odd[odd_errors] ^= 1
                even[even_errors] ^= 1
                stored = join(odd, even)
                region_fmt = rng.randrange(2)
                result = self.codec.decode(stored, region_fmt)
                rows.append((data, flags, fmt, stored, region_fmt, result, label))
        return rows

    @staticmethod
    def format_row(row):
        data, flags, fmt, stored, region_fmt, result, _ = row
        data_hex = bytes(reversed(bytes(data))).hex()
        level_value = 0
        for cell in range(CELLS):
            level_value |= int(stored[cell]) << (2 * cell)
        decoded_hex = bytes(reversed(bytes(result.data))).hex()
        return (f"{data_hex} {flags:02x} {fmt} {level_value:0146x} {region_fmt} "
                f"{result.odd_status} {result.even_status} {result.even_bits} {result.fmt} "
                f"{result.flags:02x} {decoded_hex}")

    def vector_text(self, fmt):
        header = [
            f"# Line codec vectors at t={BCH_T[fmt]}, generated by dv/py/check_codec_galois.py "
            "--write-vectors from dv/model/lzf_codec.c",
            "# data[511:0] flags[7:0] fmt levels[583:0] region_fmt odd_status even_status "
            "even_bits dec_fmt dec_flags[7:0] dec_data[511:0]",
            "# hex for vectors, decimal for the rest; status 0 clean, 1 corrected, 2 uncorrectable",
        ]
        return "\n".join(header + [self.format_row(r) for r in self.vector_rows(fmt)]) + "\n"

    def check_vectors(self, write):
        for fmt in (0, 1):
            path = CASES / f"codec_vectors_t{BCH_T[fmt]}.txt"
            text = self.vector_text(fmt)
            if write:
                path.write_text(text)
                print(f"wrote {path.relative_to(REPO)}")
            elif not path.exists() or path.read_text() != text:
                self.fail(f"{path.relative_to(REPO)} is missing or differs from the C model")
            self.count(f"vector rows t={BCH_T[fmt]}", text.count("\n") - 3)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=REPO / "build" / "refcodec")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--patterns", type=int, default=6000)
    parser.add_argument("--galois-trials", type=int, default=120)
    parser.add_argument("--write-vectors", action="store_true")
    args = parser.parse_args()

    start = time.time()
    checker = Checker(Codec(args.build), random.Random(args.seed))
    checker.check_parameters()
    checker.check_encoder(args.trials // 4)
    checker.check_even_correction(args.trials)
    checker.check_secded()
    summary = checker.compare_beyond_t(args.patterns, args.galois_trials)
    checker.check_vectors(args.write_vectors)

    for key, value in checker.counts.items():
        print(f"{key:45s} {value}")
    for t, weight, patterns, decided, sampled, agree, tally in summary:
        print(f"t={t}, {weight} errors: C decoder on {patterns} patterns: "
              f"{decided[UNCORR]} uncorrectable, {decided[CORR]} miscorrected, "
              f"{decided[CLEAN]} clean")
        detail = ", ".join(f"{k} {v}" for k, v in tally.items())
        print(f"t={t}, {weight} errors: {agree}/{sampled} decisions agree with galois ({detail})")
    # Reported only: the work is bounded by the pattern counts above, never by the clock
    print(f"run time {time.time() - start:.1f} s")
    if checker.failures:
        print(f"FAIL check_codec_galois: {checker.failures} failures")
        return 1
    print("PASS check_codec_galois")
    return 0


if __name__ == "__main__":
    sys.exit(main())
