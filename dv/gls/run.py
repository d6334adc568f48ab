#!/usr/bin/env python3
"""Runs top-level tests and the reset check on a gate-level netlist."""

import argparse
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
GLS = ROOT / "dv" / "gls"


def find_test(name):
    for path in sorted((ROOT / "dv" / "tests").glob("*.list")):
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if words and words[0] == name:
                return words
    sys.exit(f"gls: test {name} is not in dv/tests/*.list")


def netlist_run(name, top, filelist, seed, args):
    # the netlist starts from unknown state, so a random start state has no meaning here
    if any(word.startswith("randinit") for word in args):
        sys.exit(f"gls: test {name} asks for a random start state")
    netlist_list = GLS / pathlib.Path(filelist).name
    if not netlist_list.exists():
        sys.exit(f"gls: no netlist file list {netlist_list.relative_to(ROOT)} for {name}")
    return {"name": name, "top": top, "filelist": netlist_list, "seed": seed, "args": args}


def run(test, sim_cmd, netlist, cells, out_dir, timeout):
    cmd = (shlex.split(sim_cmd) + ["-F", str(test["filelist"]), str(netlist)] + cells
           + ["--top", test["top"], "--seed", test["seed"]] + test["args"])
    log = out_dir / f"{test['name']}.log"
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        text, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        text = expired.stdout if isinstance(expired.stdout, str) else ""
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(" ".join(cmd) + "\n" + text)
    passed = (code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
              and re.search(r"^TEST FAILED", text, re.M) is None)
    return passed, code, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--reset-check", required=True,
                        help="testbench in this folder that starts the netlist from unknown state")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    opts = parser.parse_args()

    sim_cmd = os.environ.get("GLS_CMD")
    if not sim_cmd:
        sys.exit("gls: GLS_CMD is not set (the make include in tools/ sets it)")
    netlist = pathlib.Path(opts.netlist).resolve()
    cells = [str(pathlib.Path(c).resolve()) for c in opts.cells]
    for path in [netlist] + [pathlib.Path(c) for c in cells]:
        if not path.exists():
            sys.exit(f"gls: {path} is missing")
    out_dir = pathlib.Path(opts.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    tests = []
    for name in opts.tests:
        words = find_test(name)
        tests.append(netlist_run(name, words[1], words[2], words[3], words[4:]))
    reset_list = GLS / f"{opts.reset_check}.f"
    if not reset_list.exists():
        sys.exit(f"gls: no file list {reset_list.relative_to(ROOT)} for the reset check")
    tests.append({"name": "reset_from_x", "top": opts.reset_check, "filelist": reset_list,
                  "seed": "1", "args": []})

    failed = []
    for test in tests:
        passed, code, seconds = run(test, sim_cmd, netlist, cells, out_dir, opts.timeout)
        print(f"{'pass' if passed else 'FAIL':5s} {test['name']:20s} {seconds:7.1f} s  exit {code}")
        if not passed:
            failed.append(test["name"])
    print(f"netlist tests: {len(tests) - len(failed)} passed, {len(failed)} failed (logs in {opts.out})")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
