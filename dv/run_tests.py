#!/usr/bin/env python3
"""Runs the simulation tests listed in dv/tests/*.list."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def list_block(path):
    # the DDMTD block's lists are named dd_*.list, every other list is Khojak-FLL's
    return "dd" if path.name.startswith("dd_") else "kfl"


def read_lists(names, block=None):
    tests = []
    for path in sorted((ROOT / "dv" / "tests").glob("*.list")):
        if block and list_block(path) != block:
            continue
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4 or not words[3].isdigit():
                sys.exit(f"{path.name}:{number}: expected 'name top filelist seed [args]'")
            name, top, filelist, seed = words[:4]
            if names and name not in names:
                continue
            tests.append({"name": name, "top": top, "filelist": filelist,
                          "seed": seed, "args": words[4:], "list": path.name})
    return tests


def read_known():
    known = {}
    path = ROOT / "dv" / "tests" / "known_fail.txt"
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run(test, sim_cmd, randinit, out_dir, timeout):
    args = []
    for word in test["args"]:
        if word.startswith("randinit"):
            module = word.partition("=")[2]
            if not module:
                raise ValueError(f"{test['name']}: randinit needs the module, as randinit=NAME")
            args += shlex.split(randinit.replace("$seed", test["seed"]).replace("$module", module))
        else:
            args.append(word)
    cmd = shlex.split(sim_cmd) + ["-F", test["filelist"], "--top", test["top"],
                                  "--seed", test["seed"]] + args
    log = out_dir / f"{test['name']}.log"
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        text, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(" ".join(cmd) + "\n" + text)
    passed = (code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
              and re.search(r"^TEST FAILED", text, re.M) is None)
    metrics = re.findall(r"^METRIC .*$", text, re.M)
    return test["name"], passed, code, time.monotonic() - start, metrics


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--block", choices=["kfl", "dd"], help="only this block's lists")
    opts = parser.parse_args()

    sim_cmd = os.environ.get("SIM_CMD")
    randinit = os.environ.get("SIM_RANDINIT", "")
    if not sim_cmd:
        sys.exit("SIM_CMD is not set (the make include in tools/ sets it)")
    tests = read_lists(set(opts.names), opts.block)
    if not tests:
        sys.exit("no test selected")
    known = read_known()
    out_dir = ROOT / opts.out
    out_dir.mkdir(parents=True, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run, t, sim_cmd, randinit, out_dir, opts.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, code, seconds, metrics = future.result()
            state = "pass" if passed else ("known failure" if name in known else "FAIL")
            print(f"{state:13s} {name:28s} {seconds:7.1f} s  exit {code}", flush=True)
            for metric in metrics:
                print(f"{'':13s} {metric}", flush=True)
            results.append((name, passed))

    failed = [n for n, p in results if not p and n not in known]
    known_failed = [n for n, p in results if not p and n in known]
    fixed = [n for n, p in results if p and n in known]
    passed = [n for n, p in results if p]
    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in fixed:
        print(f"listed as a known failure but passed: {name}")
    print(f"known failures: {len(known_failed)} (listed in dv/tests/known_fail.txt, logs in {opts.out})")
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
