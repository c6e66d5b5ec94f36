# ============================================================================
# azr_bch_check.py : GF(2^16) and BCH decoding checked with galois
# ============================================================================

import sys

import galois
import numpy as np

LAST_EXP = 33023
INFO_BITS = 33024
USER_BITS = 32992
PARITY_BITS = 32
COSET = 0x9E3779B9


def main(path):
    gf = galois.GF(2**16, irreducible_poly="x^16 + x^12 + x^3 + x + 1")
    alpha = gf(2)
    failures = []

    def check(ok, what):
        if not ok:
            failures.append(what)
            print(f"FAIL  {what}")

    check(int(alpha.multiplicative_order()) == 65535, "alpha = x is primitive")

    rows = {"mul": [], "inv": [], "log": [], "trace": [], "coset": [], "word": [], "enc": []}
    with open(path) as vectors:
        for line in vectors:
            words = line.split()
            if not words:
                continue
            if words[0] not in rows:
                check(False, f"unparsed vector line: {line.strip()}")
                continue
            rows[words[0]].append(words[1:])
    for kind, found in rows.items():
        check(len(found) > 0, f"no {kind} vectors")

    # Field arithmetic
    mul = np.array(rows["mul"], dtype=np.int64)
    product = gf(mul[:, 0]) * gf(mul[:, 1])
    bad = np.nonzero(np.array(product, dtype=np.int64) != mul[:, 2])[0]
    check(bad.size == 0, f"{bad.size} of {len(mul)} products differ, first {mul[bad[:1]].tolist()}")

    inv = np.array(rows["inv"], dtype=np.int64)
    got = np.array(gf(inv[:, 0]) ** -1, dtype=np.int64)
    bad = np.nonzero(got != inv[:, 1])[0]
    check(bad.size == 0, f"{bad.size} of {len(inv)} inverses differ")

    log = np.array(rows["log"], dtype=np.int64)
    got = np.array(gf(log[:, 0]).log(alpha), dtype=np.int64)
    bad = np.nonzero(got != log[:, 1])[0]
    check(bad.size == 0, f"{bad.size} of {len(log)} logarithms differ")

    trace = np.array(rows["trace"], dtype=np.int64)
    got = np.array(gf(trace[:, 0]).field_trace(), dtype=np.int64)
    bad = np.nonzero(got != trace[:, 1])[0]
    check(bad.size == 0, f"{bad.size} of {len(trace)} traces differ")

    def syndromes(positions):
        if len(positions) == 0:
            return gf(0), gf(0)
        exponents = LAST_EXP - np.asarray(positions, dtype=np.int64)
        x = gf(np.full(exponents.size, 2, dtype=np.int64)) ** exponents
        return np.add.reduce(x), np.add.reduce(x**3)

    def hex_bits(digits):
        return [(int(d, 16) >> s) & 1 for d in digits for s in (3, 2, 1, 0)]

    # Coset word, bit i on x^i, which is information position 33,023 - i
    coset_positions = [LAST_EXP - i for i in range(PARITY_BITS) if (COSET >> i) & 1]
    coset_s1, coset_s3 = syndromes(coset_positions)
    print(f"coset word {COSET:08x}: galois s1 {int(coset_s1):04x}, s3 {int(coset_s3):04x}")
    for fields in rows["coset"]:
        values = [int(v) for v in fields]
        check(values == [COSET, int(coset_s1), int(coset_s3)], f"coset line {values}")

    # Stored words with 0 to 2 errors: syndromes of the word minus the coset
    # word, and positions from the error locator
    # sigma(z) = 1 + s1 z + (s3 + s1^3) / s1 z^2, its roots by galois
    decoded = 0
    for fields in rows["word"]:
        s1_model, s3_model = int(fields[0]), int(fields[1])
        bits = hex_bits(fields[2])
        check(len(bits) == INFO_BITS, "stored word length")
        values = [int(v) for v in fields[3:]]
        weight = values[0]
        errors = values[1:1 + weight]
        model_dec = values[2 + weight:]
        s1, s3 = syndromes([j for j, b in enumerate(bits) if b])
        s1 -= coset_s1
        s3 -= coset_s3
        check(int(s1) == s1_model and int(s3) == s3_model, f"syndromes of the word with errors {errors}")
        if s1 == 0 and s3 == 0:
            found = []
        elif s3 == s1**3:
            found = [LAST_EXP - int(s1.log(alpha))]
        else:
            sigma = galois.Poly([(s3 + s1**3) / s1, s1, gf(1)], field=gf)
            roots = sigma.roots()
            found = sorted(LAST_EXP - int((r**-1).log(alpha)) for r in roots)
        ok = found == sorted(errors) and model_dec == sorted(errors)
        decoded += ok
        check(ok, f"word {errors}: galois {found}, model {model_dec}")
    print(f"galois decodes {decoded} of {len(rows['word'])} stored words with 0 to 2 errors as the model does")

    # Encoder: remainder of info(x) x^32 modulo m1(x) m3(x), plus the coset word
    generator = alpha.minimal_poly() * (alpha**3).minimal_poly()
    check(generator.degree == PARITY_BITS, "generator degree 32")
    for fields in rows["enc"]:
        bits = np.array(hex_bits(fields[0]), dtype=np.int64)
        check(bits.size == USER_BITS, "encoder vector length")
        message = galois.Poly(galois.GF2(np.concatenate([bits, np.zeros(PARITY_BITS, dtype=np.int64)])))
        remainder = message % generator
        parity = 0
        for c in remainder.coefficients(PARITY_BITS):
            parity = (parity << 1) | int(c)
        parity ^= COSET
        check(parity == int(fields[1]), f"BCH parity {parity:08x} against model {int(fields[1]):08x}")

    print(f"{sum(len(v) for v in rows.values())} vectors, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("usage: azr_bch_check.py VECTORS")
        sys.exit(2)
    sys.exit(main(sys.argv[1]))
