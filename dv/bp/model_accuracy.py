#!/usr/bin/env python3
"""Eb/N0 gap at FER 1e-2 between the fixed-point model and floating-point belief propagation, for the
regular and the irregular 5/6 profile."""

import argparse
import glob
import math
import os
import subprocess
import sys
from multiprocessing import Pool

import numpy as np

from hv_bp import Decoder
from hv_code import Code, read_words

TARGET_FER = 1e-2
REFERENCE_FER = 1e-1
ALLOWED_GAP_DB = 0.3
IRREGULAR_POINTS = "2.5:3.3:0.1"
ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def largest_k18(fallback, irregular):
    """The enabled K = 18 image with the largest memory, regular or irregular without a thinned row."""
    best, best_modulus = fallback, 0
    for path in sorted(glob.glob(os.path.join(ROOT, "dv/tests/cases/profiles/*.hex"))):
        words = read_words(path)
        config = words[0]
        modulus = (config >> 8) & 0x7F
        if not config & 1 or (config >> 4) & 3 != 2 or modulus <= best_modulus:
            continue
        present = Code(words).present
        if present.all() != irregular and present.sum(axis=1).min() > 3:
            best, best_modulus = path, modulus
    return best


def default_profile():
    """The regular one, or our own when there is none."""
    return largest_k18(os.path.join(ROOT, "dv/tests/cases/model/k18.hex"), irregular=False)


def default_irregular():
    return largest_k18(None, irregular=True)


def parse_points(text):
    if ":" in text:
        first, last, step = (float(value) for value in text.split(":"))
        count = int(round((last - first) / step)) + 1
        return [round(first + n * step, 3) for n in range(count)]
    return [float(value) for value in text.split(",")]


def frame_arguments(args):
    return ["--profile", args.profile, "--length", str(args.length), "--shorten", str(args.shorten),
            "--seed", str(args.seed)]


def model_errors(args, points):
    command = [args.harness, "fer", *frame_arguments(args), "--ebn0", ",".join(f"{p:.3f}" for p in points),
               "--frames", str(args.frames), "--threads", str(args.jobs)]
    output = subprocess.run(command, stdout=subprocess.PIPE, check=True, text=True).stdout
    errors = {}
    for line in output.splitlines():
        fields = line.split()
        if fields and not line.startswith("#") and fields[0] != "ebn0_db":
            errors[round(float(fields[0]), 3)] = int(fields[2])
    return [errors[round(p, 3)] for p in points]


# Worker state, built once per process
worker = {}


def start_worker(args):
    code = Code(read_words(args.profile))
    decoder = Decoder(code, args.length, args.shorten)
    info = np.zeros((args.length, code.symbols), dtype=bool)
    info[:, code.info_symbol] = True
    worker.update(args=args, code=code, decoder=decoder, checked=info & ~decoder.forced)


def bp_batch(task):
    ebn0, first, count = task
    args, code = worker["args"], worker["code"]
    command = [args.harness, "channel", *frame_arguments(args), "--ebn0", f"{ebn0:.3f}", "--frames", str(count),
               "--first", str(first)]
    data = subprocess.run(command, stdout=subprocess.PIPE, check=True).stdout
    symbols = args.length * code.symbols
    data = np.frombuffer(data, dtype=np.uint8).reshape(count, 5 * symbols)
    sent = data[:, :symbols].reshape(count, args.length, code.symbols).astype(bool)
    llr = data[:, symbols:].copy().view("<f4").reshape(count, args.length, code.symbols)

    decided = worker["decoder"].decode(llr)
    wrong = (decided != sent) & worker["checked"]
    return ebn0, int(wrong.reshape(count, -1).any(axis=1).sum())


def bp_errors(args, points):
    tasks = [(p, first, min(args.batch, args.frames - first)) for p in points
             for first in range(0, args.frames, args.batch)]
    errors = dict.fromkeys(points, 0)
    with Pool(args.jobs, initializer=start_worker, initargs=(args,)) as pool:
        for ebn0, count in pool.imap_unordered(bp_batch, tasks):
            errors[ebn0] += count
    return [errors[p] for p in points]


def crossing(points, errors, frames, target=TARGET_FER):
    """Eb/N0 where the FER first falls through the target, interpolated in log(FER)."""
    for n in range(len(points) - 1):
        high, low = errors[n] / frames, errors[n + 1] / frames
        if high >= target > low:
            # No error at the lower point counts as half an error
            low = max(low, 0.5 / frames)
            if low >= high:
                return points[n + 1]
            fraction = (math.log10(high) - math.log10(target)) / (math.log10(high) - math.log10(low))
            return points[n] + fraction * (points[n + 1] - points[n])
    return None


def measure(args, profile, points):
    """Error counts of both decoders on one profile and the crossings of FER 1e-2."""
    args = argparse.Namespace(**{**vars(args), "profile": profile})
    code = Code(read_words(args.profile))
    print(f"profile {os.path.relpath(args.profile, ROOT)}: K {code.columns}, M {code.modulus}, "
          f"offset {code.offset}, N {args.length}, S {args.shorten}, {args.frames} frames per point, "
          f"seed {args.seed}")

    model = model_errors(args, points)
    bp = bp_errors(args, points)

    print(f"{'ebn0_db':>8} {'model_errors':>13} {'model_fer':>10} {'bp_errors':>10} {'bp_fer':>10}")
    for point, model_count, bp_count in zip(points, model, bp):
        print(f"{point:8.3f} {model_count:13d} {model_count / args.frames:10.3e} {bp_count:10d} "
              f"{bp_count / args.frames:10.3e}")

    result = {"points": points, "model": model, "bp": bp, "model_point": crossing(points, model, args.frames),
              "bp_point": crossing(points, bp, args.frames), "passed": False}
    if result["model_point"] is None or result["bp_point"] is None:
        print(f"FER {TARGET_FER:g} is not crossed inside the Eb/N0 points for both decoders: move --ebn0")
        return result

    # The waterfall at FER 1e-1 is printed for reference only
    model_reference = crossing(points, model, args.frames, REFERENCE_FER)
    bp_reference = crossing(points, bp, args.frames, REFERENCE_FER)
    if model_reference is not None and bp_reference is not None:
        print(f"Eb/N0 at FER {REFERENCE_FER:g}: model {model_reference:.3f} dB, belief propagation "
              f"{bp_reference:.3f} dB, gap {model_reference - bp_reference:.3f} dB")

    gap = result["model_point"] - result["bp_point"]
    result["passed"] = gap <= ALLOWED_GAP_DB
    print(f"Eb/N0 at FER {TARGET_FER:g}: model {result['model_point']:.3f} dB, belief propagation "
          f"{result['bp_point']:.3f} dB")
    print(f"gap {gap:.3f} dB, limit {ALLOWED_GAP_DB} dB: {'PASS' if result['passed'] else 'FAIL'}")
    return result


def compare(regular, irregular, frames):
    """FER of the irregular profile against the regular one, with no target."""
    print("irregular against regular profile")
    print(f"{'ebn0_db':>8} {'model_fer':>10} {'irr_model':>10} {'bp_fer':>10} {'irr_bp':>10}")
    for point in sorted(set(regular["points"]) | set(irregular["points"])):
        figures = []
        for decoder in ("model", "bp"):
            for result in (regular, irregular):
                if point in result["points"]:
                    figures.append(f"{result[decoder][result['points'].index(point)] / frames:10.3e}")
                else:
                    figures.append(f"{'-':>10}")
        print(f"{point:8.3f} {' '.join(figures)}")
    for decoder, name in (("model", "model"), ("bp", "belief propagation")):
        if regular[f"{decoder}_point"] is not None and irregular[f"{decoder}_point"] is not None:
            loss = irregular[f"{decoder}_point"] - regular[f"{decoder}_point"]
            print(f"Eb/N0 at FER {TARGET_FER:g}, {name}: irregular {irregular[f'{decoder}_point']:.3f} dB, "
                  f"regular {regular[f'{decoder}_point']:.3f} dB, difference {loss:+.3f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--harness", default=os.path.join(ROOT, "build/model/hv_harness"))
    parser.add_argument("--profile", default=default_profile())
    parser.add_argument("--irregular", default=default_irregular(), help="irregular 5/6 profile")
    parser.add_argument("--length", type=int, default=128)
    parser.add_argument("--shorten", type=int, default=0)
    parser.add_argument("--ebn0", default="2.3:2.9:0.1", help="FIRST:LAST:STEP or E1,E2,... in dB")
    parser.add_argument("--irregular-ebn0", default=IRREGULAR_POINTS, help="the same for the irregular profile")
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--batch", type=int, default=250)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.irregular is None:
        print("no irregular K = 18 profile in dv/tests/cases/profiles: give --irregular")
        return 1

    regular = measure(args, args.profile, parse_points(args.ebn0))
    print()
    irregular = measure(args, args.irregular, parse_points(args.irregular_ebn0))
    print()
    compare(regular, irregular, args.frames)
    return 0 if regular["passed"] and irregular["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
