#!/usr/bin/env python3
"""Profile tables of the code format, built from quadratic permutation polynomials."""

import argparse
import dataclasses
import functools
import itertools
import math
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

BUILDS = {"full": (144, 6, 64), "layout": (48, 3, 32)}
KSEL = {6: 0, 12: 1, 18: 2, 24: 3}
ROWS = 3
SPACING = 12
BANKS = 4
WORDS = 32
DELAY_BYTE = 4
ROTATION_WORD = 19
ENTRIES = 24
ABSENT = 31
MAX_SHIFT = 4

# Frame-end rule: every single information bit, and every pair of bits in one
# slot and column, in the last 2M data slots must give a codeword of at least
# this weight.
FRAME_END_MINIMUM = 6
FRAME_END_PREFERRED = 10

# A thinned row leaves most columns with degree 2, and those profiles exist
# for the hardware tests, so they need only this weight.
FRAME_END_THINNED = 4

OUT_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases" / "profiles"
COMMAND = "python3 dv/profiles/hv_profiles.py"


@dataclass(frozen=True)
class Spec:
    name: str
    build: str
    K: int
    M: int
    offset: int
    source: str
    mother: int = 67
    seed: int = 1
    base: str = ""
    row_degree: int = 0
    absent: int = 0


def irregular(name, base, **thinning):
    """An irregular spec that leaves entries out of the table of a regular one."""
    spec = next(spec for spec in SPECS if spec.name == base)
    return dataclasses.replace(spec, name=name, base=base, **thinning)


SPECS = [
    Spec("k06_m64", "full", 6, 64, 1, "qpp"),
    Spec("k06_m28", "full", 6, 28, 1, "qpp"),
    Spec("k06_paper", "full", 6, 45, 1, "paper", mother=84),
    Spec("k12_m64", "full", 12, 64, 1, "qpp"),
    Spec("k12_m28", "full", 12, 28, 1, "qpp", mother=97),
    Spec("k18_m64", "full", 18, 64, 2, "qpp"),
    Spec("k18_m36", "full", 18, 36, 2, "qpp", mother=71),
    Spec("k24_m64", "full", 24, 64, 2, "qpp"),
    Spec("k24_m44", "full", 24, 44, 2, "qpp", mother=73),
    Spec("layout_k06_m29", "layout", 6, 29, 1, "qpp", mother=73),
    Spec("layout_k12_m32", "layout", 12, 32, 1, "qpp", mother=97),
    Spec("layout_k24_m30", "layout", 24, 30, 2, "qpp", mother=89),
]

# Corner cases thin one row down to row_degree present columns. The 5/6 profile
# for decoding leaves out a few entries instead.
SPECS += [
    irregular("k12_m28_irr", "k12_m28", row_degree=2),
    irregular("k18_m36_irr", "k18_m36", row_degree=3),
    irregular("k24_m44_irr", "k24_m44", row_degree=3),
    irregular("k18_m64_irr", "k18_m64", absent=3),
    irregular("layout_k24_m30_irr", "layout_k24_m30", row_degree=3),
]


# Code format

class Table:
    """One profile: K, M, offset and the 3 x K mother delays and rotations (ABSENT for no edge)."""

    def __init__(self, build, K, M, offset, mother, rotation, shift=0):
        self.build = build
        self.K = K
        self.M = M
        self.offset = offset
        self.shift = shift
        self.mother = np.asarray(mother, dtype=np.int64)
        self.rotation = np.asarray(rotation, dtype=np.int64)
        self.present = self.rotation != ABSENT
        self.Z, self.groups, self.max_modulus = BUILDS[build]
        self.delta = self.Z // K
        self.delay = self.mother % M
        self.parity = [self.K // self.groups * (self.groups - 2 + i) - 1 for i in range(ROWS)]
        self.info_columns = [k for k in range(K) if k not in self.parity]
        self.k_slot = self.Z - ROWS * self.delta

    def words(self):
        words = [0] * WORDS
        words[0] = 1 | KSEL[self.K] << 4 | self.M << 8 | self.offset << 16 | self.shift << 20
        image = bytearray(4 * WORDS)
        for j, k in itertools.product(range(ROWS), range(self.K)):
            image[DELAY_BYTE + j * ENTRIES + k] = int(self.mother[j, k])
        for i in range(1, 19):
            words[i] = int.from_bytes(image[4 * i:4 * i + 4], "little")
        for j, k in itertools.product(range(ROWS), range(self.K)):
            entry = j * ENTRIES + k
            words[ROTATION_WORD + entry // 6] |= int(self.rotation[j, k]) << 5 * (entry % 6)
        return words

    def without(self, entries):
        """The same table with the entries (j, k) left out."""
        rotation = self.rotation.copy()
        for j, k in entries:
            rotation[j, k] = ABSENT
        return Table(self.build, self.K, self.M, self.offset, self.mother, rotation, self.shift)

    def absent_entries(self):
        return [(int(j), int(k)) for j, k in zip(*np.nonzero(~self.present))]

    def column_degrees(self):
        return self.present.sum(axis=0)

    def row_degrees(self):
        return self.present.sum(axis=1)

    def hex_text(self):
        return "".join(f"{word:08x}\n" for word in self.words())

    @classmethod
    def from_words(cls, words, build):
        K = {ksel: K for K, ksel in KSEL.items()}[words[0] >> 4 & 3]
        M = words[0] >> 8 & 0x7F
        offset = words[0] >> 16 & 7
        shift = words[0] >> 20 & 7
        image = b"".join(word.to_bytes(4, "little") for word in words)
        mother = [[image[DELAY_BYTE + j * ENTRIES + k] for k in range(K)] for j in range(ROWS)]
        rotation = [[words[ROTATION_WORD + (j * ENTRIES + k) // 6] >> 5 * ((j * ENTRIES + k) % 6) & 31
                     for k in range(K)] for j in range(ROWS)]
        table = cls(build, K, M, offset, mother, rotation, shift)
        table.enable = words[0] & 1
        return table

    @classmethod
    def from_hex(cls, path, build):
        words = [int(line, 16) for line in Path(path).read_text().split()]
        if len(words) != WORDS:
            raise ValueError(f"{path}: {len(words)} words, expected {WORDS}")
        return cls.from_words(words, build)


def column_legal(e):
    """Spacing and banking for delay triples along axis 0 (any trailing shape)."""
    residue = e % BANKS
    distinct = (residue[0] != residue[1]) & (residue[0] != residue[2]) & (residue[1] != residue[2])
    ok = distinct & ~((e > 0) & ((residue == 0) | (e < SPACING))).any(axis=0)
    for a, b in ((0, 1), (0, 2), (1, 2)):
        ok &= (e[a] == 0) | (e[b] == 0) | (np.abs(e[a] - e[b]) >= SPACING)
    return ok


def rule_failures(table):
    """Rule numbers that the table breaks, checked as the hardware does."""
    failures = []
    K, M = table.K, table.M
    if (K not in KSEL or (table.build == "layout" and K == 18) or not 2 <= M <= table.max_modulus
            or table.shift > MAX_SHIFT or ((table.rotation >= table.delta) & table.present).any()):
        failures.append(1)
        return failures
    e = table.delay
    for i, p in enumerate(table.parity):
        if e[i, p] != 0 or any(e[j, p] == 0 for j in range(ROWS) if j != i):
            failures.append(2)
            break
    spacing = True
    for k in range(K):
        nonzero = sorted(int(x) for x in e[:, k] if x)
        if any(x < SPACING for x in nonzero) or any(b - a < SPACING for a, b in zip(nonzero, nonzero[1:])):
            spacing = False
    if not spacing:
        failures.append(3)
    residue = e % BANKS
    banking = all(len(set(residue[:, k])) == ROWS for k in range(K))
    if not banking or ((e > 0) & (residue == 0)).any():
        failures.append(4)
    if not all(table.present[i, p] for i, p in enumerate(table.parity)):
        failures.append(5)
    if (table.column_degrees() < 2).any():
        failures.append(6)
    if (table.row_degrees() < 2).any():
        failures.append(7)
    return failures


# Quadratic permutation polynomials

@functools.lru_cache(maxsize=None)
def prime_factors(n):
    factors, p = {}, 2
    while p * p <= n:
        while n % p == 0:
            factors[p] = factors.get(p, 0) + 1
            n //= p
        p += 1
    if n > 1:
        factors[n] = factors.get(n, 0) + 1
    return factors


def is_permutation(L, a, b):
    for p, power in prime_factors(L).items():
        if p == 2 and power == 1:
            if (a + b) % 2 == 0:
                return False
        elif a % p == 0 or b % p:
            return False
    return True


def qpp_array(L, a, b, rho, beta):
    """Circulant array of the (3, rho) code whose edge x joins variable x // 3 to check f(x) // rho.

    The shift x -> x + 3*beta moves every variable by beta and is an automorphism
    when 2*b*3*beta is a multiple of L. Entry [j][k] lists the shifts s of
    block (j, k): the variable at position t meets the check at position t - s.
    """
    f = lambda x: (a * x + b * x * x) % L
    step = 3 * beta
    if not is_permutation(L, a, b) or 2 * b * step % L or (a * step + b * step * step) % L % rho:
        return None
    checks = L // rho
    move = (a * step + b * step * step) % L // rho
    classes = math.gcd(move, checks)
    size = checks // classes
    inverse = pow(move // classes, -1, size)
    array = [[[] for _ in range(beta)] for _ in range(classes)]
    for x in range(step):
        check = f(x) // rho
        j = check % classes
        array[j][x // 3].append(-(check // classes) * inverse % size)
    return array, size


def qpp_mother(spec, delta, a, b):
    """3 x K shifts of a QPP over Z_L with L = 3 K delta m, or None if a block is not a single shift."""
    Sc = delta * spec.mother
    result = qpp_array(3 * spec.K * Sc, a, b, spec.K, spec.K)
    if result is None or len(result[0]) != ROWS:
        return None
    array = result[0]
    if any(len(array[j][k]) != 1 for j in range(ROWS) for k in range(spec.K)):
        return None
    return np.array([[array[j][k][0] for k in range(spec.K)] for j in range(ROWS)])


def paper_mother():
    """The paper's f(x) = 29x + 42x^2 over Z_3024, folded and repaired into three single-shift rows."""
    L, a, b = 3024, 29, 42
    full, size = qpp_array(L, a, b, 6, 12)
    assert len(full) == 6 and size == 84
    # Variables i and i + L/6 share their checks up to a move of L/12 checks, so
    # the beta = 12 array is a double cover of the same polynomial over Z_{L/2}.
    assert all((a * (x + L // 2) + b * (x + L // 2) ** 2 - a * x - b * x * x) % L == L // 2 for x in range(3 * 12))
    half, size = qpp_array(L // 2, a, b, 6, 6)
    assert len(half) == ROWS and size == 84
    variants = []
    for moves in itertools.product((0, 1), repeat=3):
        shifts = [[list(half[j][k]) for k in range(6)] for j in range(ROWS)]
        doubles = [(j, k) for j in range(ROWS) for k in range(6) if len(shifts[j][k]) == 2]
        for (j, k), move in zip(doubles, moves):
            empty = next(row for row in range(ROWS) if not shifts[row][k])
            shifts[empty][k].append(shifts[j][k].pop(move))
        variants.append(np.array([[shifts[j][k][0] for k in range(6)] for j in range(ROWS)]))
    return variants


def rotation_clashes(rotation, delta):
    """Pairs of columns whose rotations differ by the same amount in some pair of rows."""
    clashes = 0
    for a, b in ((0, 1), (0, 2), (1, 2)):
        counts = np.bincount((rotation[a] - rotation[b]) % delta)
        clashes += int((counts * (counts - 1) // 2).sum())
    return clashes


def mothers(spec, delta):
    """Mother arrays as (source, shifts, circulant size), the most promising first."""
    if spec.source == "paper":
        for shifts in paper_mother():
            yield "29x+42x^2 mod 3024", shifts, 84
        return
    size = delta * spec.mother
    L = 3 * spec.K * size
    rng = np.random.default_rng(spec.seed)
    found = []
    while len(found) < QPP_TRIES:
        b = size // 2 * int(rng.integers(1, 2 * L // size))
        a = int(rng.integers(1, L))
        shifts = qpp_mother(spec, delta, a, b)
        if shifts is not None:
            found.append((rotation_clashes(shifts * delta // size, delta), len(found), f"{a}x+{b}x^2 mod {L}", shifts))
    for _, _, source, shifts in sorted(found, key=lambda x: x[:2]):
        yield source, shifts, size


# Encoder and checks

def encode(table, N, S, info):
    """Codewords of frames packed along the last axis (one bit per frame in uint64 words).

    info has shape (B, W); the result has shape (N, K, delta, W).
    """
    K, delta, e, r = table.K, table.delta, table.delay, table.rotation
    D = max(N - (table.M - 1), 0)
    B = D * table.k_slot - S
    words = info.shape[1]
    v = np.zeros((N, K, delta, words), dtype=np.uint64)
    data = np.zeros((D * table.k_slot, words), dtype=np.uint64)
    data[:B] = info[:B]
    v[:D, table.info_columns] = data.reshape(D, len(table.info_columns), delta, words)
    lanes = np.arange(delta)
    for t in range(N):
        for i, p in enumerate(table.parity):
            columns = [k for k in range(K) if k != p and table.present[i, k] and t - e[i, k] >= 0]
            if columns:
                gathered = v[t - e[i, columns][:, None], np.array(columns)[:, None],
                             (lanes[None, :] + r[i, columns][:, None]) % delta]
                v[t, p, (lanes + r[i, p]) % delta] = np.bitwise_xor.reduce(gathered, axis=0)
    return v


def check_positions(table, N):
    """Symbol indices (slot * Z + symbol) of every check at slots 0..N-1.

    -1 marks an absent entry or a symbol before slot 0.
    """
    K, delta = table.K, table.delta
    t, j, d, k = np.meshgrid(np.arange(N), np.arange(ROWS), np.arange(delta), np.arange(K), indexing="ij")
    slot = t - table.delay[j, k]
    symbol = k * delta + (d + table.rotation[j, k]) % delta
    return np.where((slot >= 0) & table.present[j, k], slot * table.Z + symbol, -1).reshape(-1, K)


def frame_weights(code, frames):
    """Weight of each frame packed in code (N, K, delta, W)."""
    weight = np.zeros(frames, dtype=np.int64)
    for start in range(0, len(code), 32):
        bits = np.unpackbits(code[start:start + 32].view(np.uint8), axis=-1, bitorder="little")[..., :frames]
        weight += bits.reshape(-1, frames).sum(axis=0, dtype=np.int64)
    return weight


def unit_info(positions, length):
    """Packed information words with bit n of frame n set at positions[n]."""
    frames = np.arange(len(positions))
    info = np.zeros((length, (len(positions) + 63) // 64), dtype=np.uint64)
    np.bitwise_or.at(info, (np.asarray(positions, dtype=np.int64), frames // 64),
                     np.left_shift(np.uint64(1), (frames % 64).astype(np.uint64)))
    return info


def impulse_response(table, horizon):
    """Codewords of one information bit at slot 0, lane 0 of each information column, up to the horizon.

    The frame continues past the horizon with its data slots, so this is the
    mid-frame codeword cut at that distance.
    """
    columns = len(table.info_columns)
    info = unit_info([n * table.delta for n in range(columns)], horizon * table.k_slot)
    code = encode(table, horizon + table.M - 1, 0, info)[:horizon, :, :, 0]
    bits = (code[..., None] >> np.arange(columns, dtype=np.uint64)) & np.uint64(1)
    return np.moveaxis(bits.astype(np.uint8), -1, 0)


def frame_end_figures(table):
    """Codeword weights from bits in the last 2M data slots of a terminated frame.

    Returns the lowest single-bit weight, the lowest weight of two bits in one
    slot and column, the lowest single-bit weight 2M - 1 slots before the last
    data slot, and whether every single-bit weight equals the mid-frame
    codeword cut at the same distance from the end. Pairs come from the
    mid-frame response, which is exact because the encoder is causal and the
    code is invariant under rotating every column by one lane.
    """
    M, delta = table.M, table.delta
    columns = len(table.info_columns)
    N = 4 * M
    D = N - (M - 1)
    last = np.arange(D - 2 * M, D)
    positions = [t * table.k_slot + n * delta for n in range(columns) for t in last]
    code = encode(table, N, 0, unit_info(positions, D * table.k_slot))
    end = frame_weights(code, len(positions)).reshape(columns, 2 * M)

    response = impulse_response(table, N - last[0])
    cut = (N - 1 - last)[None, :]
    flat = response.reshape(columns, response.shape[1], -1).sum(axis=2).cumsum(axis=1)
    mid = flat[np.arange(columns)[:, None], cut]
    pair = []
    for shift in range(1, delta):
        overlap = (response & np.roll(response, shift, axis=3)).reshape(columns, response.shape[1], -1)
        pair.append(2 * mid - 2 * overlap.sum(axis=2).cumsum(axis=1)[np.arange(columns)[:, None], cut])
    return {"single": int(end.min()), "pair": int(np.min(pair)), "early": int(end[:, 0].min()),
            "mid_equal": bool((end == mid).all())}


def cycle_counts(table):
    """4-cycles and 6-cycles per slot of the unwrapped graph."""
    e, r, delta, present = table.delay, table.rotation, table.delta, table.present
    four = 0
    for a, b in ((0, 1), (0, 2), (1, 2)):
        both = present[a] & present[b]
        _, counts = np.unique(np.stack([e[a, both] - e[b, both], (r[a, both] - r[b, both]) % delta]), axis=1,
                              return_counts=True)
        four += int((counts * (counts - 1) // 2).sum())
    k = np.array(list(itertools.permutations(range(table.K), 3))).T
    six = 0
    for j in itertools.permutations(range(ROWS)):
        sums = [x[j[0], k[0]] - x[j[0], k[1]] + x[j[1], k[1]] - x[j[1], k[2]] + x[j[2], k[2]] - x[j[2], k[0]]
                for x in (e, r)]
        edges = (present[j[0], k[0]] & present[j[0], k[1]] & present[j[1], k[1]] & present[j[1], k[2]]
                 & present[j[2], k[2]] & present[j[2], k[0]])
        six += int(((sums[0] == 0) & (sums[1] % delta == 0) & edges).sum())
    return four * delta, six // 6 * delta


# Equivalence search

MOTHERS = 2
QPP_TRIES = 40
CANDIDATES = 48
PARITY_OPTIONS = 3
PARITY_TRIES = 2
RESTARTS = 6


def column_candidates(M, m, classes):
    """Legal reduced triples of one mother column, with their mother delays, smallest delays first.

    A column time shift w moves the three classes together, and each entry may
    take any lift class + n*m below 256, which unwraps the same mother code.
    """
    lifts = np.arange(256 // m + 1) * m
    values = (classes[:, None] + np.arange(m)[None, :]) % m
    combos = np.array(list(itertools.product(range(len(lifts)), repeat=ROWS)))
    mother = np.stack([values[j][:, None] + lifts[combos[:, j]][None, :] for j in range(ROWS)]).reshape(ROWS, -1)
    mother = mother[:, (mother < 256).all(axis=0)]
    reduced = mother % M
    keep = column_legal(reduced)
    reduced, mother = reduced[:, keep].T, mother[:, keep].T
    _, first = np.unique(reduced, axis=0, return_index=True)
    order = sorted(first, key=lambda n: (int(reduced[n].max()), int(reduced[n].sum()), int(mother[n].sum())))
    order = order[:CANDIDATES]
    return reduced[order], mother[order]


def parity_responses(delay, rotation, delta, horizon):
    """Parity columns' response to a one in check lane 0 of row j at slot 0, for j = 0, 1, 2.

    delay[j][i] and rotation[j][i] belong to row j and parity column i.
    Result: (injected row, slot, parity column, lane).
    """
    response = np.zeros((ROWS, horizon, ROWS, delta), dtype=np.uint8)
    lanes = np.arange(delta)
    for t in range(horizon):
        for i in range(ROWS):
            check = np.zeros((ROWS, delta), dtype=np.uint8)
            if t == 0:
                check[i, 0] = 1
            for other in range(ROWS):
                source = t - delay[i][other]
                if other != i and source >= 0:
                    check ^= response[:, source, other, (lanes + rotation[i][other]) % delta]
            response[:, t, i, (lanes + rotation[i][i]) % delta] = check
    return response


def column_weights(response, delays, rotation, horizon):
    """Frame-end weight of one bit, and the lowest of a same-column pair, for n delay triples of one column."""
    n, delta = len(delays), response.shape[-1]
    slots = np.arange(horizon)
    lanes = np.arange(delta)
    total = np.zeros((n, horizon, ROWS, delta), dtype=np.uint8)
    for j in range(ROWS):
        rotated = response[j][..., (lanes + rotation[j]) % delta]
        source = slots[None, :] - delays[:, j, None]
        part = rotated[np.maximum(source, 0)]
        part[source < 0] = 0
        total ^= part
    flat = total.reshape(n, -1, delta).astype(np.float32)
    weight = flat.sum(axis=(1, 2))
    overlap = np.matmul(flat.transpose(0, 2, 1), flat)
    lag = (lanes[None, :] - lanes[:, None]) % delta
    pair = np.min([2 * weight - 2 * overlap[:, lag == shift].sum(axis=1) for shift in range(1, delta)], axis=0)
    return (1 + weight).astype(np.int64), (2 + pair).astype(np.int64)


def signatures(delays, rotations, delta):
    return [(int(delays[a] - delays[b]), int(rotations[a] - rotations[b]) % delta) for a, b in ((0, 1), (0, 2), (1, 2))]


def choose_columns(candidates, rotation, delta, fixed, weights, rng):
    """One triple per information column, avoiding repeated signatures (4-cycles), heaviest first."""
    best = None
    free = [k for k in range(len(candidates)) if k not in fixed]
    for attempt in range(RESTARTS):
        order = sorted(free, key=lambda k: len(candidates[k][0])) if attempt == 0 else rng.permutation(free).tolist()
        taken = [set() for _ in range(ROWS)]
        chosen, clashes = dict(fixed), 0
        for k in list(fixed) + order:
            reduced = candidates[k][0]
            if k in fixed:
                ranking = [fixed[k]]
            else:
                ranking = sorted(range(len(reduced)), key=lambda n: (-weights[k][0][n], -weights[k][1][n], n))
            pick = None
            for n in ranking:
                count = sum(sig in taken[x] for x, sig in enumerate(signatures(reduced[n], rotation[:, k], delta)))
                if pick is None or count < pick[0]:
                    pick = (count, n)
                if count == 0:
                    break
            chosen[k] = pick[1]
            clashes += pick[0]
            for x, sig in enumerate(signatures(reduced[pick[1]], rotation[:, k], delta)):
                taken[x].add(sig)
        if best is None or clashes < best[0]:
            best = (clashes, chosen)
        if clashes == 0:
            break
    return best[1]


def assign(spec, delta, candidates, rotation, rng):
    """Tables for one row order: parity columns by smallest delays, then every information column."""
    K, M = spec.K, spec.M
    options = []
    for i in range(ROWS):
        row = []
        for k in range(K):
            hits = np.nonzero(candidates[k][0][:, i] == 0)[0]
            if len(hits):
                row.append((int(candidates[k][0][hits[0]].max()), k, int(hits[0])))
        options.append(sorted(row)[:PARITY_OPTIONS])
    triples = sorted((sum(o[0] for o in c), c) for c in itertools.product(*options) if len({o[1] for o in c}) == ROWS)
    tables = []
    for _, triple in triples[:PARITY_TRIES]:
        parity_source = [o[1] for o in triple]
        fixed = {o[1]: o[2] for o in triple}
        par_delay = [[int(candidates[k][0][fixed[k]][j]) for k in parity_source] for j in range(ROWS)]
        par_rotation = [[int(rotation[j, k]) for k in parity_source] for j in range(ROWS)]
        response = parity_responses(par_delay, par_rotation, delta, M)
        weights = {k: column_weights(response, candidates[k][0], rotation[:, k], M)
                   for k in range(K) if k not in fixed}
        chosen = choose_columns(candidates, rotation, delta, fixed, weights, rng)
        Z, groups, _ = BUILDS[spec.build]
        format_parity = [K // groups * (groups - 2 + i) - 1 for i in range(ROWS)]
        source = [0] * K
        for i, p in enumerate(format_parity):
            source[p] = parity_source[i]
        info = [k for k in range(K) if k not in parity_source]
        for p, k in zip([c for c in range(K) if c not in format_parity], info):
            source[p] = k
        mother = np.stack([candidates[k][1][chosen[k]] for k in source], axis=1)
        single = min(int(weights[k][0][chosen[k]]) for k in weights)
        pair = min(int(weights[k][1][chosen[k]]) for k in weights)
        tables.append((Table(spec.build, K, M, spec.offset, mother, rotation[:, source]), single, pair))
    return tables


def score(four, six, single, pair):
    return (-four, min(single, pair, FRAME_END_PREFERRED), -six, single, pair)


def search(spec):
    """Best table over mothers, row orders and parity choices; deterministic for a spec."""
    delta = BUILDS[spec.build][0] // spec.K
    rng = np.random.default_rng(spec.seed)
    best = None
    tried = 0
    for source, shifts, size in mothers(spec, delta):
        period = size // delta if size % delta == 0 else size
        classes = (-shifts) % period
        rotation = shifts * delta // size
        base = [column_candidates(spec.M, period, classes[:, k]) for k in range(spec.K)]
        if any(len(c[0]) == 0 for c in base):
            continue
        for order in itertools.permutations(range(ROWS)):
            candidates = [(reduced[:, order], mother[:, order]) for reduced, mother in base]
            for table, single, pair in assign(spec, delta, candidates, rotation[list(order)], rng):
                if rule_failures(table):
                    continue
                key = score(*cycle_counts(table), single, pair)
                if best is None or key > best[0]:
                    best = (key, table, source)
        tried += 1
        if tried == MOTHERS:
            break
    return best


# Irregular profiles

THIN_TRIES = 24
THIN_SHORTLIST = 8


def thinning_score(table):
    end = frame_end_figures(table)
    _, six = cycle_counts(table)
    return min(end["single"], end["pair"], FRAME_END_PREFERRED), -six, end["single"], end["pair"]


def thinned(table):
    """Whether some row keeps three present columns or fewer."""
    return bool((table.row_degrees() <= 3).any())


def frame_end_minimum(table):
    return FRAME_END_THINNED if thinned(table) else FRAME_END_MINIMUM


def thin_row(table, degree, rng):
    """Leave every column of one row out except its parity column and degree - 1 others.

    The kept columns never include both other parity columns, so at least one
    parity column ends with degree 2.
    """
    best = None
    for j in range(ROWS):
        others = [k for k in range(table.K) if k != table.parity[j]]
        other_parity = set(table.parity) - {table.parity[j]}
        combinations = [kept for kept in itertools.combinations(others, degree - 1) if not other_parity <= set(kept)]
        for n in sorted(rng.permutation(len(combinations))[:THIN_TRIES]):
            kept = {table.parity[j], *combinations[n]}
            candidate = table.without([(j, k) for k in range(table.K) if k not in kept])
            key = thinning_score(candidate)
            if best is None or key > best[0]:
                best = (key, candidate)
    return best[1]


def thin_entries(table, count):
    """Leave out count entries one at a time, evenly over the rows and at most one per column.

    The first one comes from a parity column, which then has degree 2. Each step
    scores the few entries whose removal leaves the fewest 6-cycles.
    """
    per_row = -(-count // ROWS)
    for step in range(count):
        columns, rows = table.column_degrees(), table.row_degrees()
        shortlist = []
        for j, k in itertools.product(range(ROWS), range(table.K)):
            if (k == table.parity[j] or not table.present[j, k] or columns[k] < 3 or rows[j] <= table.K - per_row
                    or (step == 0 and k not in table.parity)):
                continue
            shortlist.append((cycle_counts(table.without([(j, k)]))[1], j, k))
        best = None
        for _, j, k in sorted(shortlist)[:THIN_SHORTLIST]:
            candidate = table.without([(j, k)])
            key = thinning_score(candidate)
            if best is None or key > best[0]:
                best = (key, candidate)
        table = best[1]
    return table


# Output

def rate(K):
    return {6: "1/2", 12: "3/4", 18: "5/6", 24: "7/8"}[K]


def build(spec):
    """Search a spec and check its table; raises when no table meets the rules and the frame-end rule."""
    found = search(next(base for base in SPECS if base.name == spec.base) if spec.base else spec)
    if found is None:
        raise RuntimeError(f"{spec.name}: no table meets the rules")
    _, table, source = found
    if spec.row_degree:
        table = thin_row(table, spec.row_degree, np.random.default_rng(spec.seed))
    elif spec.absent:
        table = thin_entries(table, spec.absent)
    if rule_failures(table):
        raise RuntimeError(f"{spec.name}: fails rules {rule_failures(table)}")
    four, six = cycle_counts(table)
    end = frame_end_figures(table)
    if min(end["single"], end["pair"]) < frame_end_minimum(table) or not end["mid_equal"]:
        raise RuntimeError(f"{spec.name}: frame-end weights {end} below {frame_end_minimum(table)}")
    beta = 12 if spec.source == "paper" else spec.K
    return table, source, beta, {"cycles4": four, "cycles6": six, **end}


def manifest_text(rows):
    lines = [f"# Generated by {COMMAND}; do not edit", "name\tbuild\tK\tM\toffset\tsource\tbeta\trate\tabsent"]
    for spec, (table, source, beta, _) in rows:
        lines.append(f"{spec.name}\t{spec.build}\t{spec.K}\t{spec.M}\t{spec.offset}\t{source}\t{beta}\t{rate(spec.K)}"
                     f"\t{len(table.absent_entries())}")
    return "\n".join(lines) + "\n"


def read_manifest(path=OUT_DIR / "manifest.tsv"):
    rows = [line.split("\t") for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    header = rows[0]
    return [dict(zip(header, row)) for row in rows[1:]]


def build_all(out_dir, names=None):
    rows = []
    print("name                K   M  offset  absent  end single  end pair  early single  4-cycles  6-cycles")
    for spec in SPECS:
        if names and spec.name not in names:
            continue
        result = build(spec)
        rows.append((spec, result))
        fig = result[3]
        absent = len(result[0].absent_entries())
        print(f"{spec.name:<18}  {spec.K:>2}  {spec.M:>2}  {spec.offset:>6}  {absent:>6}  {fig['single']:>10}  {fig['pair']:>8}"
              f"  {fig['early']:>12}  {fig['cycles4']:>8}  {fig['cycles6']:>8}", flush=True)
    out_dir.mkdir(parents=True, exist_ok=True)
    for spec, (table, _, _, _) in rows:
        (out_dir / f"{spec.name}.hex").write_text(table.hex_text())
    if not names:
        (out_dir / "manifest.tsv").write_text(manifest_text(rows))
    return rows


def hex_bits(text, length):
    """Bits of a hex string with bit 0 at the right."""
    value = int(text or "0", 16)
    return np.array([value >> n & 1 for n in range(length)], dtype=np.uint8)


def bits_hex(bits):
    value = 0
    for n in np.nonzero(bits)[0]:
        value |= 1 << int(n)
    return f"{value:0{(len(bits) + 3) // 4}x}"


def encode_command(profile, N, S, Z):
    """Encoder protocol: one frame of information bits per stdin line, N slot lines out per frame."""
    table = Table.from_hex(profile, next(name for name, build in BUILDS.items() if build[0] == Z))
    D = max(N - (table.M - 1), 0)
    B = D * table.k_slot - S
    for line in sys.stdin:
        info = hex_bits(line.strip(), B)
        code = encode(table, N, S, info[:, None].astype(np.uint64))[..., 0]
        for slot in code.reshape(N, -1).astype(np.uint8):
            print(bits_hex(slot))


def scan(K, build_name, moduli, mother_sizes):
    """Smallest M and mother size with a legal table free of 4-cycles."""
    for M in moduli:
        for size in mother_sizes:
            spec = Spec("scan", build_name, K, M, 1, "qpp", mother=size)
            found = search(spec)
            if found and found[0][0] == 0:
                print(f"K={K} M={M} mother={size} score={found[0]}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command")
    write = commands.add_parser("build", help="write the tables and the manifest (default)")
    write.add_argument("--out", type=Path, default=OUT_DIR)
    write.add_argument("names", nargs="*")
    run = commands.add_parser("encode", help="encode frames read from stdin")
    run.add_argument("profile")
    run.add_argument("N", type=int)
    run.add_argument("S", type=int)
    run.add_argument("Z", type=int, choices=[build[0] for build in BUILDS.values()])
    find = commands.add_parser("scan", help="look for small memories")
    find.add_argument("K", type=int)
    find.add_argument("--build", default="full", choices=BUILDS)
    find.add_argument("--moduli", type=int, nargs=2, default=(27, 45))
    args = parser.parse_args()
    if args.command == "encode":
        encode_command(args.profile, args.N, args.S, args.Z)
    elif args.command == "scan":
        scan(args.K, args.build, range(*args.moduli), (67, 71, 73, 79, 83, 89, 97, 101, 103, 107, 109, 113))
    else:
        build_all(getattr(args, "out", OUT_DIR), getattr(args, "names", None))


if __name__ == "__main__":
    main()
