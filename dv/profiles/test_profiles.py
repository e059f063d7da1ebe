#!/usr/bin/env python3
"""Checks of the committed profile tables."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
from pathlib import Path

import galois
import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import hv_profiles as hp  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
REGEN_DIR = ROOT / "build" / "profiles" / "regen"
GF2 = galois.GF2
outcomes = []


def check(name, passed, detail=""):
    outcomes.append(passed)
    print(f"{'PASS' if passed else 'FAIL'}  {name}{'  ' + detail if detail else ''}", flush=True)


def load_tables():
    rows = hp.read_manifest()
    tables = []
    for row in rows:
        table = hp.Table.from_hex(hp.OUT_DIR / f"{row['name']}.hex", row["build"])
        tables.append((row, table))
    return tables


def check_table(row, table):
    name = row["name"]
    fields = (table.enable, table.K, table.M, table.offset)
    expected = (1, int(row["K"]), int(row["M"]), int(row["offset"]))
    check(f"{name} fields", fields == expected, f"enable, K, M, offset = {fields}")
    failures = hp.rule_failures(table)
    check(f"{name} rules", not failures, f"failing rules {failures}" if failures else "")
    check(f"{name} image", table.hex_text() == (hp.OUT_DIR / f"{name}.hex").read_text(), "words are canonical")


def external_encode(command, path, table, N, S, B):
    """Run an encoder command on the B unit vectors and pack its slots like hp.encode."""
    lines = "".join(hp.bits_hex(np.eye(1, B, b, dtype=np.uint8)[0]) + "\n" for b in range(B))
    result = subprocess.run(shlex.split(command) + [str(path), str(N), str(S), str(table.Z)],
                            input=lines, capture_output=True, text=True, check=True)
    slots = result.stdout.split()
    if len(slots) != B * N:
        raise ValueError(f"encoder printed {len(slots)} slots, expected {B * N}")
    bits = np.array([hp.hex_bits(text, table.Z) for text in slots], dtype=np.uint8).reshape(B, N, table.Z)
    code = np.zeros((N * table.Z, (B + 63) // 64), dtype=np.uint64)
    for b in range(B):
        code[:, b // 64] |= bits[b].reshape(-1).astype(np.uint64) << np.uint64(b % 64)
    return code


def info_positions(table, D):
    """Symbol index (slot * Z + symbol) of every information bit of the D data slots."""
    symbols = [k * table.delta + lane for k in table.info_columns for lane in range(table.delta)]
    return np.array([t * table.Z + s for t in range(D) for s in symbols])


def unpack(code, rows):
    """Generator rows as a dense bit matrix from packed columns."""
    words = np.arange(rows[0] // 64, rows[-1] // 64 + 1)
    bits = np.unpackbits(np.ascontiguousarray(code[:, words]).view(np.uint8), axis=-1, bitorder="little")
    return bits[:, rows - 64 * words[0]].T


def check_generator(row, table, N, S, encoder):
    name = f"{row['name']} N={N} S={S}"
    D = max(N - (table.M - 1), 0)
    B = D * table.k_slot - S
    if encoder:
        try:
            code = external_encode(encoder, hp.OUT_DIR / f"{row['name']}.hex", table, N, S, B)
        except (OSError, ValueError, subprocess.CalledProcessError) as error:
            check(f"{name} encoder", False, str(error))
            return
    else:
        code = hp.encode(table, N, S, hp.unit_info(range(B), B)).reshape(N * table.Z, -1)

    # Every check at slots 0..N-1 on every generator row, packed 64 rows to a word
    positions = hp.check_positions(table, N)
    padded = np.vstack([code, np.zeros((1, code.shape[1]), dtype=np.uint64)])
    syndrome = np.bitwise_xor.reduce(padded[positions], axis=1)
    check(f"{name} orthogonal", not syndrome.any(), f"{len(positions)} checks x {B} rows")

    # Information positions carry the identity, forced positions zero
    expected = hp.unit_info(range(B), D * table.k_slot)
    carried = code[info_positions(table, D)]
    check(f"{name} systematic", np.array_equal(carried, expected), f"rank {B} = B")

    # The same product and the rank in galois for the last k_slot information bits
    rows = np.arange(max(B - table.k_slot, 0), B)
    generator = GF2(unpack(code, rows))
    padded = np.hstack([generator, GF2.Zeros((len(rows), 1))])
    product = padded[:, positions].sum(axis=-1)
    rank = np.linalg.matrix_rank(generator[:, info_positions(table, D)[rows[0]:]])
    check(f"{name} galois", not product.any() and rank == len(rows), f"H G^T over {len(rows)} rows, rank {rank}")


def parity_check_matrix(table, N):
    """Dense H of the checks at slots 0..N-1, one row per check (slot, row, lane), built entry by entry."""
    H = np.zeros((N * hp.ROWS * table.delta, N * table.Z), dtype=np.uint8)
    for x, j, d in np.ndindex(N, hp.ROWS, table.delta):
        check_index = (x * hp.ROWS + j) * table.delta + d
        for k in range(table.K):
            y = x - table.delay[j, k]
            if table.rotation[j, k] != hp.ABSENT and y >= 0:
                H[check_index, y * table.Z + k * table.delta + (d + table.rotation[j, k]) % table.delta] = 1
    return GF2(H)


def check_irregular(row, table):
    name = row["name"]
    absent = table.absent_entries()
    check(f"{name} absent", len(absent) == int(row["absent"]) > 0, f"{len(absent)} entries {absent}")

    # Degrees the test profiles must show
    columns, rows = table.column_degrees(), table.row_degrees()
    short_parity = [p for p in table.parity if columns[p] == 2]
    check(f"{name} parity degree", short_parity and all(table.present[i, p] for i, p in enumerate(table.parity)),
          f"parity columns of degree 2: {short_parity}")
    check(f"{name} degrees", columns.min() >= 2 and rows.min() >= 2,
          f"columns {''.join(str(x) for x in columns)}, rows {' '.join(str(x) for x in rows)}")

    # The code of an independent dense H in galois, over every generator row of a short frame
    N = table.M + 8
    D = N - (table.M - 1)
    B = D * table.k_slot
    H = parity_check_matrix(table, N)
    code = hp.encode(table, N, 0, hp.unit_info(range(B), B)).reshape(N * table.Z, -1)
    generator = GF2(unpack(code, np.arange(B)))
    product = generator @ H.T
    parity = np.array([t * table.Z + p * table.delta + lane for t in range(N) for p in table.parity
                       for lane in range(table.delta)])
    rank = np.linalg.matrix_rank(H[:, parity])
    check(f"{name} N={N} galois H", not product.any() and rank == H.shape[0],
          f"H G^T over all {B} rows, parity part of H has rank {rank} of {H.shape[0]}")

    # Degrees of H itself, away from the frame's start and end
    memory = int(table.delay.max())
    weights = np.asarray(H, dtype=np.int64)
    check_weights = weights.sum(axis=1).reshape(N, hp.ROWS, table.delta)[memory:]
    symbol_weights = weights.sum(axis=0).reshape(N, table.K, table.delta)[:N - memory]
    check(f"{name} H degrees", (check_weights == rows[None, :, None]).all()
          and (symbol_weights == columns[None, :, None]).all(), "row and column weights of H match the table")


def check_rule_numbers(row, table):
    """Rules 1 and 5 to 7 are reported alone for a table broken on purpose."""
    whole = hp.Table(table.build, table.K, table.M, table.offset, table.mother,
                     np.where(table.present, table.rotation, 0), table.shift)
    j = 1
    k = next(k for k in range(table.K) if k not in table.parity)
    broken = {
        1: whole.without([]),
        5: whole.without([(0, table.parity[0])]),
        6: whole.without([(0, k), (2, k)]),
        7: whole.without([(j, column) for column in range(table.K) if column != table.parity[j]]),
    }
    broken[1].rotation[j, k] = table.delta
    found = {number: hp.rule_failures(copy) for number, copy in broken.items()}
    check(f"{row['name']} rule numbers", all(found[number] == [number] for number in found), f"{found}")


def check_coverage(tables):
    """Irregular profiles of the builds: a thinned row at each K, and one 5/6 profile for decoding."""
    thinned = {(row["build"], table.K) for row, table in tables if hp.thinned(table)}
    wanted = {("full", 12), ("full", 18), ("full", 24)}
    layout = {K for build, K in thinned if build == "layout"}
    check("thinned rows", wanted <= thinned and bool(layout),
          f"full K {sorted(K for build, K in thinned if build == 'full')}, layout K {sorted(layout)}")
    decoding = [row["name"] for row, table in tables
                if row["build"] == "full" and table.K == 18 and table.absent_entries() and not hp.thinned(table)]
    check("irregular 5/6", bool(decoding), " ".join(decoding))


def check_frame_end(row, table):
    end = hp.frame_end_figures(table)
    four, six = hp.cycle_counts(table)
    name = row["name"]
    minimum = hp.frame_end_minimum(table)
    check(f"{name} frame end", min(end["single"], end["pair"]) >= minimum,
          f"single {end['single']}, pair {end['pair']}, minimum {minimum}")
    check(f"{name} mid-frame", end["mid_equal"], "frame-end weights equal the mid-frame codeword cut at the same distance")
    print(f"      {name}: 4-cycles {four}, 6-cycles {six} per slot")


def regenerate():
    names = [spec.name for spec in hp.SPECS]
    with concurrent.futures.ProcessPoolExecutor(max_workers=min(len(names), os.cpu_count() or 1)) as pool:
        results = list(pool.map(hp.build, hp.SPECS))
    REGEN_DIR.mkdir(parents=True, exist_ok=True)
    for spec, (table, _, _, _) in zip(hp.SPECS, results):
        fresh = table.hex_text()
        (REGEN_DIR / f"{spec.name}.hex").write_text(fresh)
        check(f"{spec.name} regenerated", fresh == (hp.OUT_DIR / f"{spec.name}.hex").read_text())
    manifest = hp.manifest_text(list(zip(hp.SPECS, results)))
    check("manifest regenerated", manifest == (hp.OUT_DIR / "manifest.tsv").read_text())
    committed = sorted(path.stem for path in hp.OUT_DIR.glob("*.hex"))
    check("no stray tables", committed == sorted(names), " ".join(sorted(set(committed) ^ set(names))))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--encoder", help="external encoder command (see README)")
    parser.add_argument("--profiles", nargs="+", help="check only these profiles, without regenerating")
    parser.add_argument("--no-regenerate", action="store_true", help="leave out the regeneration check")
    args = parser.parse_args()

    try:
        tables = load_tables()
    except (OSError, ValueError, KeyError, IndexError) as error:
        check("load tables", False, str(error))
        tables = []
    if args.profiles:
        missing = set(args.profiles) - {row["name"] for row, _ in tables}
        check("selected profiles exist", not missing, " ".join(sorted(missing)))
        tables = [(row, table) for row, table in tables if row["name"] in args.profiles]
    for row, table in tables:
        check_table(row, table)
        check_frame_end(row, table)
        check_rule_numbers(row, table)
        if int(row["absent"]):
            check_irregular(row, table)
        for S in (0, table.k_slot + 5):
            check_generator(row, table, 2 * table.M + 8, S, args.encoder)
    if not args.profiles:
        check_coverage(tables)
    if not args.no_regenerate and not args.profiles:
        regenerate()

    failed = outcomes.count(False)
    print(f"{len(outcomes) - failed} passed, {failed} failed")
    return 1 if failed or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
