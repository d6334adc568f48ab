#!/usr/bin/env python3
"""Summarizes a synthesis run and checks it against the area and multiplier targets."""

import argparse
import gzip
import pathlib
import re
import sys

MULTIPLIERS = 1


def read(path):
    if path.suffix == ".gz":
        return gzip.open(path, "rt").read()
    return path.read_text()


def need(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        sys.exit(f"synthesis report: no {what} found")
    return match


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--area-target", type=float, required=True, help="um2")
    parser.add_argument("--crossing", action="append", default=[], metavar="FROM:TO",
                        help="clocks whose crossing paths must be timed and met")
    opts = parser.parse_args()
    out = pathlib.Path(opts.out)
    area_target = opts.area_target
    area = float(need(r"([0-9.]+)", (out / "area.rpt").read_text(), "design area").group(1))
    setup = float(need(r"(-?[0-9.]+)", (out / "wns.rpt").read_text(), "worst setup slack").group(1))
    hold_text = (out / "whs.rpt").read_text()
    if re.search(r"hold is not timed", hold_text):
        hold = "not timed before layout"
    else:
        hold = f'{float(need(r"(-?[0-9.]+)", hold_text, "worst hold slack").group(1)):.1f} ps'
    words = [p for p in (out / "stages").glob("words.v*")]
    if not words:
        sys.exit("synthesis report: no word-level stage of the run to count multipliers in")
    multipliers = len(re.findall(r"^\s*\\\$mul\s", read(words[0]), re.M))

    print(f"standard-cell area  {area:10.1f} um2   target < {area_target:.0f}")
    print(f"multipliers         {multipliers:10d}       target = {MULTIPLIERS}")
    print(f"worst setup slack   {setup:10.1f} ps    target >= 0")
    print(f"worst hold slack    {hold}")
    misses = []
    for pair in opts.crossing:
        source, _, target = pair.partition(":")
        path = out / f"crossing_{source}_{target}.rpt"
        if not path.exists():
            sys.exit(f"synthesis report: {path} is missing")
        match = re.search(r"^Endpoint (\S+), slack (-?[0-9.]+)", path.read_text(), re.M)
        if not match:
            print(f"crossing {source} to {target}   no timed path")
            misses.append(f"crossing {source} to {target}")
            continue
        slack = float(match.group(2))
        print(f"crossing {source} to {target} worst slack {slack:.1f} ps    target >= 0")
        print(f"  at {match.group(1)}")
        if slack < 0:
            misses.append(f"crossing {source} to {target}")
    if area >= area_target:
        misses.append("area")
    if multipliers != MULTIPLIERS:
        misses.append("multiplier count")
    if setup < 0:
        misses.append("setup slack")
    if misses:
        print("missed: " + ", ".join(misses))
        sys.exit(1)


if __name__ == "__main__":
    main()
