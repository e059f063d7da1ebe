#!/usr/bin/env python3
"""Frame error rate of the model with stage gating on and off, the loss at FER 1e-2, and the stages
that gating saves, for the regular 5/6 profile."""

import argparse
import os
import shlex
import subprocess
import sys
import textwrap
import time

from model_accuracy import ROOT, TARGET_FER, crossing, default_profile, parse_points

ALLOWED_LOSS_DB = 0.05


def fill(text):
    return textwrap.fill(text, width=100, break_on_hyphens=False)


def run_gating(args, points, frames):
    """One row per Eb/N0 point from hv_harness gating, with the histogram of settling stages."""
    command = [args.harness, "gating", "--profile", args.profile, "--length", str(args.length), "--shorten",
               str(args.shorten), "--seed", str(args.seed), "--ebn0", ",".join(f"{p:.3f}" for p in points),
               "--frames", str(frames), "--threads", str(args.jobs)]
    output = subprocess.run(command, stdout=subprocess.PIPE, check=True, text=True).stdout
    rows = []
    for line in output.splitlines():
        fields = line.split()
        if line.startswith("# settled"):
            rows[-1]["settled_in"] = [int(value) for value in line.split(":")[1].split()]
        elif fields and not line.startswith("#") and fields[0] != "ebn0_db":
            if len(fields) != 11:
                raise ValueError(f"unparsed line from hv_harness gating: {line}")
            rows.append({"ebn0": float(fields[0]), "frames": int(fields[1]), "errors_off": int(fields[2]),
                         "errors_on": int(fields[4]), "mean_stages": float(fields[6]), "skipped": float(fields[7]),
                         "settled": int(fields[8]), "gated": int(fields[9]), "differ": int(fields[10])})
    if len(rows) != len(points) or any("settled_in" not in row for row in rows):
        raise ValueError("hv_harness gating did not report every point")
    return rows


def sweep_table(rows):
    lines = ["========  ======  ==========  =========  ==========  =========  ===========",
             "Eb/N0     frames  errors off  FER off    errors on   FER on     frames that",
             "                                                                differ",
             "========  ======  ==========  =========  ==========  =========  ==========="]
    for row in rows:
        lines.append(f"{row['ebn0']:.3f} dB  {row['frames']:<6d}  {row['errors_off']:<10d}  "
                     f"{row['errors_off'] / row['frames']:<9.2e}  {row['errors_on']:<10d}  "
                     f"{row['errors_on'] / row['frames']:<9.2e}  {row['differ']}")
    lines.append(lines[0])
    return lines


def stage_table(rows):
    lines = ["========  ======  ===========  ==============  ===========  ==================================",
             "Eb/N0     frames  mean stages  stage-slots     frames       frames settled in stage 0 .. 11,",
             "                  run          skipped         skipped      then never",
             "========  ======  ===========  ==============  ===========  =================================="]
    for row in rows:
        settled_in = " ".join(str(count) for count in row["settled_in"])
        skipped = f"{100 * row['skipped']:.2f}%"
        lines.append(f"{row['ebn0']:.3f} dB  {row['frames']:<6d}  {row['mean_stages']:<11.3f}  "
                     f"{skipped:<14}  {row['gated']:<11d}  {settled_in}")
    lines.append(lines[0])
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--harness", default=os.path.join(ROOT, "build/model/hv_harness"))
    parser.add_argument("--profile", default=default_profile())
    parser.add_argument("--length", type=int, default=256)
    parser.add_argument("--shorten", type=int, default=0)
    parser.add_argument("--ebn0", default="3.15:3.35:0.05", help="FIRST:LAST:STEP or E1,E2,... in dB")
    parser.add_argument("--frames", type=int, default=5000)
    parser.add_argument("--working-ebn0", type=float, default=3.5, help="second point of the stage figures")
    parser.add_argument("--stage-frames", type=int, default=2000, help="frames at each point of the stage figures")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--report", default=os.path.join(ROOT, "build/model/gating_figures.rst"))
    args = parser.parse_args()
    start = time.monotonic()

    points = parse_points(args.ebn0)
    sweep = run_gating(args, points, args.frames)
    off = crossing(points, [row["errors_off"] for row in sweep], args.frames)
    on = crossing(points, [row["errors_on"] for row in sweep], args.frames)
    if off is None or on is None:
        print(f"FER {TARGET_FER:g} is not crossed inside the Eb/N0 points with gating on and off: move --ebn0")
        return 1
    loss = on - off
    passed = abs(loss) <= ALLOWED_LOSS_DB

    # Stage figures at the FER 1e-2 point of gating off and at the working point
    stage_points = [round(off, 2), args.working_ebn0]
    stages = run_gating(args, stage_points, args.stage_frames)
    elapsed = time.monotonic() - start

    command = "python3 " + " ".join(shlex.quote(os.path.relpath(part, ROOT) if os.path.isabs(part) else part)
                       for part in [os.path.relpath(sys.argv[0], ROOT), *sys.argv[1:]])
    title = f"Frame error rates, {args.frames} frames per point"
    lines = ["Stage gating figures", "====================", "",
             fill(f"These figures were made by ``{command}`` in {elapsed:.0f} s with {args.jobs} threads. "
                  f"``make gating-figures`` runs the script with its defaults, and the script runs "
                  f"``hv_harness gating``."), "",
             fill(f"Profile ``{os.path.relpath(args.profile, ROOT)}``, N = {args.length}, S = {args.shorten}, "
                  f"seed {args.seed}. Every frame is decoded with GATE clear (off) and set (on), so both see the "
                  f"same channel samples. A frame is in error when any decoded information bit differs."), "",
             title, "-" * len(title), ""]
    lines += sweep_table(sweep)
    lines += ["", "=============================  ==========",
              "figure                         result", "=============================  ==========",
              f"Eb/N0 at FER 1e-2, gating off  {off:.3f} dB", f"Eb/N0 at FER 1e-2, gating on   {on:.3f} dB",
              f"loss (limit {ALLOWED_LOSS_DB} dB)           {loss:+.3f} dB", "=============================  ==========",
              "", fill("The crossing is interpolated linearly in log(FER) between the two points around it, "
                       "with a point without errors counted as half an error."), ""]
    title = f"Stages, {args.stage_frames} frames per point"
    lines += [title, "-" * len(title), "",
              fill(f"The first point is the FER 1e-2 point of gating off, rounded to {stage_points[0]:.2f} dB, "
                   f"and the second a working point. Mean stages and skipped stage-slots are those with gating "
                   f"on. The settling stages are those of gating off, where every stage judges the frame."), ""]
    lines += stage_table(stages)
    report = "\n".join(lines) + "\n"

    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(report)
    print(report)
    print(f"loss {loss:+.3f} dB, limit {ALLOWED_LOSS_DB} dB: {'PASS' if passed else 'FAIL'}")
    print(f"report written to {args.report}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
