#!/usr/bin/env python3
"""Writes rtl/cnm_lbist_pkg.sv, the phase shifter taps of the logic BIST PRPG."""

import argparse
import sys
from pathlib import Path

WIDTH = 32
POLY = 0x80200003  # LBIST_POLY, x^32 + x^22 + x^2 + x + 1
PATHS = 32
TAPS_PER_PATH = 3
MAX_FANOUT = 4  # paths fed by one PRPG bit
MIN_SEPARATION = 1 << 24
PERIOD = (1 << WIDTH) - 1
PERIOD_FACTORS = (3, 5, 17, 257, 65537)
CHECK_STEPS = 4096
CHECK_SEED = 0x00000001


class TapError(Exception):
    pass


# Arithmetic in GF(2)[x] modulo the characteristic polynomial

def poly_mulmod(a, b, modulus):
    degree = modulus.bit_length() - 1
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if (a >> degree) & 1:
            a ^= modulus
    return product


def poly_powmod(base, exponent, modulus):
    result = 1
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, modulus)
        base = poly_mulmod(base, base, modulus)
        exponent >>= 1
    return result


def characteristic(poly):
    # Bit 0 of the state obeys s(t+1) = XOR of s(t-j) over the set bits j of
    # the polynomial, so its characteristic polynomial is the reciprocal
    # x^32 + sum of x^(31-j).
    char = 1 << WIDTH
    for bit in range(WIDTH):
        if (poly >> bit) & 1:
            char ^= 1 << (WIDTH - 1 - bit)
    return char


def is_primitive(char):
    # x has order exactly 2^32 - 1, which also rules out a reducible modulus
    x = 0b10
    if poly_powmod(x, PERIOD, char) != 1:
        return False
    return all(poly_powmod(x, PERIOD // p, char) != 1 for p in PERIOD_FACTORS)


def subgroup_log(value, generator, order, char):
    # Baby-step giant-step in the subgroup of the given prime order
    steps = int(order ** 0.5) + 1
    baby = {}
    power = 1
    for exponent in range(steps):
        baby.setdefault(power, exponent)
        power = poly_mulmod(power, generator, char)
    giant = poly_powmod(generator, order - steps, char)
    for block in range(steps + 1):
        if value in baby:
            return (block * steps + baby[value]) % order
        value = poly_mulmod(value, giant, char)
    raise TapError("no discrete logarithm, the polynomial is not primitive")


def discrete_log(target, char):
    # Pohlig-Hellman over the prime factors of 2^32 - 1
    x = 0b10
    phase = 0
    for prime in PERIOD_FACTORS:
        cofactor = PERIOD // prime
        generator = poly_powmod(x, cofactor, char)
        value = poly_powmod(target, cofactor, char)
        residue = subgroup_log(value, generator, prime, char)
        phase += residue * cofactor * pow(cofactor, -1, prime)
    phase %= PERIOD
    if poly_powmod(x, phase, char) != target:
        raise TapError("discrete logarithm does not check")
    return phase


def tap_phase(taps, char):
    # State bit i is bit 0 delayed by i steps, x^-i in the shift algebra
    inverse_x = poly_powmod(0b10, PERIOD - 1, char)
    element = 0
    for tap in taps:
        element ^= poly_powmod(inverse_x, tap, char)
    if element == 0:
        raise TapError(f"taps {taps} cancel")
    return discrete_log(element, char)


def circular_distance(a, b):
    difference = (a - b) % PERIOD
    return min(difference, PERIOD - difference)


def choose_taps(char):
    # First triple in lexicographic order that keeps every PRPG bit at or
    # below its fanout and every stream far enough from the ones taken
    fanout = [0] * WIDTH
    chosen = []
    phases = []
    triples = [(a, b, c) for a in range(WIDTH) for b in range(a + 1, WIDTH)
               for c in range(b + 1, WIDTH)]
    for path in range(PATHS):
        for triple in triples:
            if any(fanout[bit] >= MAX_FANOUT for bit in triple):
                continue
            if triple in chosen:
                continue
            phase = tap_phase(triple, char)
            if all(circular_distance(phase, other) >= MIN_SEPARATION for other in phases):
                break
        else:
            raise TapError(f"no triple left for path {path}")
        chosen.append(triple)
        phases.append(phase)
        for bit in triple:
            fanout[bit] += 1
    return chosen, phases


# Numerical check by stepping the PRPG itself

def lfsr_step(state):
    feedback = bin(state & POLY).count("1") & 1
    return ((state << 1) & PERIOD) | feedback


def lfsr_jump(state, steps):
    # Steps by squaring the one-step matrix, columns as images of each bit
    columns = [lfsr_step(1 << bit) for bit in range(WIDTH)]

    def apply(matrix, vector):
        result = 0
        for bit in range(WIDTH):
            if (vector >> bit) & 1:
                result ^= matrix[bit]
        return result

    while steps:
        if steps & 1:
            state = apply(columns, state)
        columns = [apply(columns, column) for column in columns]
        steps >>= 1
    return state


def check_by_stepping(taps, phases):
    early = CHECK_SEED
    late = [lfsr_jump(CHECK_SEED, phase) for phase in phases]
    for _ in range(CHECK_STEPS):
        for path, triple in enumerate(taps):
            stream = 0
            for bit in triple:
                stream ^= (early >> bit) & 1
            if stream != late[path] & 1:
                raise TapError(f"path {path} stream does not match its phase {phases[path]}")
        early = lfsr_step(early)
        late = [lfsr_step(state) for state in late]


def package_text(taps, separation):
    lines = [
        "// Generated by scripts/gen_lbist_taps.py, do not edit",
        "package cnm_lbist_pkg;",
        "",
        "  // Phase shifter, the three PRPG bits of each scan path",
        "  localparam logic [31:0][2:0][4:0] LBIST_PS_TAPS = '{",
    ]
    for path in reversed(range(PATHS)):
        a, b, c = taps[path]
        comma = "," if path else ""
        lines.append(f"      {path}: '{{2: 5'd{c}, 1: 5'd{b}, 0: 5'd{a}}}{comma}")
    lines += [
        "  };",
        "",
        "  // Smallest distance between two path streams in the PRPG sequence",
        f"  localparam longint unsigned LBIST_PS_MIN_SEPARATION = {separation};",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent.parent /
                                              "rtl" / "cnm_lbist_pkg.sv"))
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    try:
        char = characteristic(POLY)
        if not is_primitive(char):
            raise TapError(f"polynomial {POLY:#010x} is not primitive")
        taps, phases = choose_taps(char)
        check_by_stepping(taps, phases)
        separation = min(circular_distance(a, b) for i, a in enumerate(phases)
                         for b in phases[i + 1:])
        if separation < MIN_SEPARATION:
            raise TapError(f"streams only {separation} steps apart")
    except TapError as error:
        print(f"gen_lbist_taps: {error}", file=sys.stderr)
        return 1

    if args.verbose:
        for path, (triple, phase) in enumerate(zip(taps, phases)):
            print(f"path {path:2}: taps {triple} phase {phase}")
    print(f"gen_lbist_taps: smallest separation {separation} ({separation / (1 << 24):.2f} x 2^24)")
    Path(args.out).write_text(package_text(taps, separation))
    return 0


if __name__ == "__main__":
    sys.exit(main())
