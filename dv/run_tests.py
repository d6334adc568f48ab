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
SHORT = ROOT / "dv" / "tests" / "short.txt"
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".vlt")

# runs of about a minute that dv/tests/short.txt leaves at full length, because
# they run until lock
LONG_RUNS = {"dd_pull_in_16_fast", "dd_pull_in_16_slow", "dd_pull_in_16_beyond"}


def list_block(path):
    # the DDMTD block's lists are named dd_*.list, the GNSS block's gnss_*.list,
    # every other list is Khojak-FLL's
    for block in ("dd", "gnss"):
        if path.name.startswith(block + "_"):
            return block
    return "kfl"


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


def filelist_sources(path, seen=None):
    # follows -F (relative to the list) and -f (relative to the working folder)
    seen = seen if seen is not None else set()
    sources = []
    path = path.resolve()
    if path in seen:
        return sources
    seen.add(path)
    words = shlex.split(path.read_text(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-F", "-f") and index + 1 < len(words):
            base = path.parent if word == "-F" else ROOT
            sources += filelist_sources(base / words[index + 1], seen)
            index += 2
            continue
        if not word.startswith("-") and not word.startswith("+"):
            sources.append((path.parent / word).resolve())
        index += 1
    return sources


def read_shortened(path, tests):
    # 'name +ARG=VALUE... reason' a line, for dv/tests/short.txt and the coverage overrides
    entries = {}
    by_name = {test["name"]: test for test in tests}
    lines = path.read_text().splitlines() if path.exists() else []
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\w+)((?:\s+\+\S+)+)\s+([^+\s].*)", line)
        if not match:
            sys.exit(f"{path.name}:{number}: expected 'name +ARG=VALUE... reason'")
        name, args = match[1], match[2].split()
        if name in entries:
            sys.exit(f"{path.name}:{number}: {name} is listed twice")
        if name not in by_name:
            sys.exit(f"{path.name}:{number}: {name} is in no test list")

        # a plusarg that the testbench never reads would leave the run at full length
        text = "".join(source.read_text() for source in
                       filelist_sources(ROOT / by_name[name]["filelist"])
                       if source.suffix in SOURCE_SUFFIXES and source.is_file())
        for word in args:
            key = word[1:].split("=", 1)[0]
            if f'"{key}=' not in text and f'"{key}"' not in text:
                sys.exit(f"{path.name}:{number}: {name}: no plusarg {key} in its testbench")
        entries[name] = args
    return entries


def with_args(args, extra):
    # a plusarg given again replaces the list's own, because $value$plusargs
    # takes the first match on the command line
    result = list(args)
    for word in extra:
        key = word.split("=", 1)[0]
        same = [index for index, old in enumerate(result) if old.split("=", 1)[0] == key]
        if same:
            result[same[0]] = word
        else:
            result.append(word)
    return result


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
    parser.add_argument("--block", choices=["kfl", "dd", "gnss"], help="only this block's lists")
    parser.add_argument("--full", action="store_true", help="ignore dv/tests/short.txt")
    parser.add_argument("--accept", action="store_true",
                        help="only the tests of dv/tests/short.txt, at full length")
    opts = parser.parse_args()

    sim_cmd = os.environ.get("SIM_CMD")
    randinit = os.environ.get("SIM_RANDINIT", "")
    if not sim_cmd:
        sys.exit("SIM_CMD is not set (the make include in tools/ sets it)")
    tests = read_lists(set(opts.names), opts.block)
    short = read_shortened(SHORT, read_lists(set()))
    if opts.accept:
        tests = [test for test in tests if test["name"] in short]
    if not tests:
        sys.exit("no test selected")
    wanting = [test["name"] for test in tests if any(w.startswith("randinit") for w in test["args"])]
    if wanting and not randinit:
        sys.exit(f"SIM_RANDINIT is not set, and {wanting[0]} needs a random initial state")
    if not (opts.full or opts.accept):
        for test in tests:
            if test["name"] in short:
                test["args"] = with_args(test["args"], short[test["name"]])
                print(f"shortened: {test['name']} {' '.join(short[test['name']])}")

    # longest first, so that the workers finish together
    order = {name: index for index, name in enumerate(short)}
    tests.sort(key=lambda test: -1 if test["name"] in LONG_RUNS
               else order.get(test["name"], len(order)))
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
