#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the test lists, in Verilator."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import (SOURCE_SUFFIXES, filelist_sources, read_known, read_lists,
                       read_shortened, with_args)
# per block: cover points, the top whose builds bind them, the list of cover
# points no test reaches, and the file list whose sources are measured
BLOCKS = {
    "kfl": {"cover": "kfl_cover.sv", "top": "kfl_top.sv", "unhit": "known_unhit.txt",
            "rtl": "rtl/kfl.f"},
    "dd": {"cover": "kfl_dd_cover.sv", "top": "kfl_dd_top.sv", "unhit": "dd_known_unhit.txt",
           "rtl": "rtl/kfl_dd.f"},
    "gnss": {"cover": "kfl_gnss_cover.sv", "top": "kfl_gnss_top.sv",
             "unhit": "gnss_known_unhit.txt", "rtl": "rtl/kfl_gnss.f"},
}
COVER_FILE = ROOT / "dv" / "cov" / BLOCKS["kfl"]["cover"]
COVER_TOP = BLOCKS["kfl"]["top"]
KNOWN_UNHIT = ROOT / "dv" / "cov" / BLOCKS["kfl"]["unhit"]
EXCLUSIONS = ROOT / "dv" / "cov" / "exclusions.txt"
OVERRIDES = ROOT / "dv" / "cov" / "overrides.txt"
OMITTED = ROOT / "dv" / "cov" / "omitted.txt"
TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0
RUNTIME_LOCK = threading.Lock()


def read_reasoned(path, pattern, usage):
    entries = {}
    if not path.exists():
        return entries
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(pattern, line)
        if not match:
            sys.exit(f"{path.name}:{number}: expected '{usage}'")
        if match[1] in entries:
            sys.exit(f"{path.name}:{number}: {match[1]} is listed twice")
        entries[match[1]] = match.groups()[1:]
    return entries


def read_omitted(tests):
    entries = read_reasoned(OMITTED, r"(\w+)\s+(\S.*)", "name reason")
    names = {test["name"] for test in tests}
    for name in entries:
        if name not in names:
            sys.exit(f"{OMITTED.name}: {name} is in no test list")
    return {name: reason for name, (reason,) in entries.items()}


def read_known_unhit(names):
    entries = read_reasoned(KNOWN_UNHIT, r"(cp_\w+)\s+(\S.*)", "cp_NAME reason")
    for name in entries:
        if name not in names:
            sys.exit(f"{KNOWN_UNHIT.name}: {name} is not a cover point of {relative(COVER_FILE)}")
    return {name: reason for name, (reason,) in entries.items()}


def read_exclusions():
    exclusions = {}
    if not EXCLUSIONS.exists():
        return exclusions
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/[\w.]+):(\d+)\s+(\S.*)", line)
        if not match:
            sys.exit(f"exclusions.txt:{number}: expected 'rtl/FILE:LINE reason'")
        exclusions[(match[1], int(match[2]))] = match[3]
    return exclusions


def out_of_line_copy(source, folder):
    # verilator inlines a task at every call, and every inlined nonblocking
    # assignment adds a flag that is tested at each edge. The thousands of apb
    # calls made the loop testbench 18 times slower, and the DDMTD control tests
    # inlined into one coroutine of 60 MB that took up to an hour to compile, so
    # testbench tasks are compiled once, from a copy marked no_inline_task.
    text = source.read_text()
    start = r"^[ \t]*(?:(?:virtual|static|protected|local)\s+)*task\b"
    tasks = len(re.findall(start, text, re.M))
    if not tasks:
        return source
    header = start + r"\s+(?:(?:automatic|static)\s+)?\w+\s*(?:\([^;]*\))?\s*;"
    mark = "/*verilator no_inline_task*/"
    marked, count = re.subn(f"({header})(?!\\s*{re.escape(mark)})", f"\\1\n    {mark}", text,
                            flags=re.M)
    found = len(re.findall(f"{header}\\s*{re.escape(mark)}", marked, re.M))
    if found != tasks:
        raise RuntimeError(f"{relative(source)}: {found} of {tasks} task headers recognised")
    if not count:
        return source

    # verilator reports a task kept out of line that uses module variables
    # (IMPURE), and a variable written by such a task and by a nonblocking
    # assignment elsewhere (BLKANDNBLK), which it accepts from an initial block.
    # Both are errors by default, and both are waived in the copy alone.
    waiver = "// verilator lint_off IMPURE\n// verilator lint_off BLKANDNBLK\n"
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / source.name
    copy.write_text(waiver + marked)
    return copy


def build_filelist(path, folder):
    # the list again with absolute paths, and the marked copies in place of their sources
    words = shlex.split(path.read_text(), comments=True)
    result = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-F", "-f") and index + 1 < len(words):
            base = path.parent if word == "-F" else ROOT
            nested = (base / words[index + 1]).resolve()
            result += ["-F", str(build_filelist(nested, folder))]
            index += 2
            continue
        candidate = (path.parent / word).resolve()
        if word.endswith(SOURCE_SUFFIXES) and candidate.is_file():
            if not relative(str(candidate)).startswith("rtl/"):
                candidate = out_of_line_copy(candidate, folder)
            word = str(candidate)
        result.append(word)
        index += 1
    folder.mkdir(parents=True, exist_ok=True)
    listing = folder / path.name
    listing.write_text("\n".join(result) + "\n")
    return listing


def shared_runtime(step, make, obj, top, folder):
    # every top links the same verilator run-time objects, so the first build
    # compiles them and the others take copies, newer than their makefiles
    classes = (obj / f"V{top}_classes.mk").read_text()
    objects = [f"{name}.o" for name in re.findall(r"^\s+(verilated\w*) \\$", classes, re.M)]
    with RUNTIME_LOCK:
        if all((folder / name).exists() for name in objects):
            for name in objects:
                shutil.copy(folder / name, obj / name)
            return True
        if not step(make + objects):
            return False
        folder.mkdir(parents=True, exist_ok=True)
        for name in objects:
            shutil.copy(obj / name, folder / name)
        return True


def split_defines(args):
    # a row's +define+ words are compile options, so they pick a build of their own
    defines = tuple(word for word in args if word.startswith("+define+"))
    return defines, [word for word in args if not word.startswith("+define+")]


def build_key(top, defines):
    names = [word[len("+define+"):].split("=", 1)[0].lower() for word in defines]
    return "__".join([top] + names)


def build(key, top, defines, filelist, out, jobs, reuse):
    sources = filelist_sources(ROOT / filelist)
    extra = [str(COVER_FILE)] if any(s.name == COVER_TOP for s in sources) else []
    obj = out / "obj"
    if reuse and (obj / "sim").exists():
        return key, True, 0.0, bool(extra)
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    start = time.monotonic()
    try:
        listing = build_filelist(ROOT / filelist, out / "src")
    except (RuntimeError, OSError) as error:
        log.write_text(f"{error}\n")
        return key, False, time.monotonic() - start, bool(extra)
    verilate = ["verilator", "--main", "--exe", "--timing", "--assert", "--coverage-line",
                "--coverage-user", "-Wno-fatal", "--x-initial", "unique",
                "-F", str(listing)] + list(defines) + extra + [
                    "--top-module", top, "-Mdir", str(obj), "-o", "sim"]
    make = ["make", "-C", str(obj), "-f", f"V{top}.mk", "-j", str(jobs),
            "OPT_FAST=-O1", "OPT_SLOW=-O0"]
    text = []

    def step(cmd):
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        text.append(" ".join(cmd) + "\n" + proc.stdout)
        return proc.returncode == 0

    ok = (step(verilate) and shared_runtime(step, make, obj, top, out.parent / "runtime")
          and step(make))
    log.write_text("\n".join(text))
    ok = ok and (obj / "sim").exists()
    return key, ok, time.monotonic() - start, bool(extra)


def run(test, binary, out, timeout):
    args = []
    for word in test["args"]:
        if word.startswith("randinit"):
            args.append("+verilator+rand+reset+2")
        else:
            args.append(word)
    data = out / f"{test['name']}.dat"
    data.unlink(missing_ok=True)
    # an error does not stop the run, so that a failing test still writes its
    # data, and every error line in the log fails the run instead
    cmd = [str(binary), f"+verilator+seed+{test['seed']}", "+verilator+error+limit+1000000",
           f"+verilator+coverage+file+{data}"] + args
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        text, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        text = expired.stdout.decode(errors="replace") if expired.stdout else ""
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    (out / f"{test['name']}.log").write_text(" ".join(cmd) + "\n" + text)
    passed = (code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
              and re.search(r"^TEST FAILED", text, re.M) is None
              and re.search(r"%Error", text) is None)
    return test["name"], passed, code, time.monotonic() - start, data if data.exists() else None


def parse_points(path):
    # each record is C '<\1key\2value...>' count
    points = []
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            if raw.startswith("#") or not raw.strip():
                continue
            sys.exit(f"{path}: unparsed line: {raw[:80]}")
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            sys.exit(f"{path}: unparsed line: {raw[:80]}")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        points.append((fields, int(match[2])))
    return points


def relative(name):
    path = pathlib.Path(os.path.normpath(name))
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def cover_names():
    names = re.findall(r"^\s*(cp_\w+)\s*:\s*$", COVER_FILE.read_text(), re.M)
    if not names:
        sys.exit(f"no cover points found in {relative(COVER_FILE)}")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--block", choices=sorted(BLOCKS), required=True)
    parser.add_argument("--reuse-builds", action="store_true",
                        help="run the simulators already built under --out")
    parser.add_argument("--report-only", action="store_true",
                        help="report again from the merged data of the last run")
    opts = parser.parse_args()

    global COVER_FILE, COVER_TOP, KNOWN_UNHIT
    block = BLOCKS[opts.block]
    COVER_FILE = ROOT / "dv" / "cov" / block["cover"]
    COVER_TOP = block["top"]
    KNOWN_UNHIT = ROOT / "dv" / "cov" / block["unhit"]
    measured = {relative(str(path)) for path in filelist_sources(ROOT / block["rtl"])}

    out = ROOT / opts.out
    tests = read_lists(set(), opts.block)
    if not tests:
        sys.exit(f"no test lists of block {opts.block} in dv/tests")
    known = read_known()
    exclusions = {key: reason for key, reason in read_exclusions().items() if key[0] in measured}
    overrides = {name: args for name, args in read_shortened(OVERRIDES, read_lists(set())).items()
                 if name in {test["name"] for test in tests}}
    omitted = {name: reason for name, reason in read_omitted(read_lists(set())).items()
               if name in {test["name"] for test in tests}}
    both = sorted(set(overrides) & set(omitted))
    if both:
        sys.exit(f"{' '.join(both)}: both shortened and left out of coverage")
    tests = [test for test in tests if test["name"] not in omitted]
    for test in tests:
        if test["name"] in overrides:
            test["args"] = with_args(test["args"], overrides[test["name"]])
    names = cover_names()
    known_unhit = read_known_unhit(names)
    failures = []
    wall_start = time.monotonic()

    merged = out / "merged.dat"
    merged_known = []
    merged_runs = []
    if opts.report_only:
        if not merged.exists():
            sys.exit(f"error: {relative(merged)} is missing, run without --report-only first")
        print(f"report from {relative(merged)} of the last run, "
              "whose build and run results are not checked again here")
    else:
        # builds, one per testbench top and set of defines
        tops = {}
        filelists = {}
        for test in tests:
            defines, test["args"] = split_defines(test["args"])
            test["build"] = build_key(test["top"], defines)
            tops[test["build"]] = (test["top"], defines, test["filelist"])
            if filelists.setdefault(test["top"], test["filelist"]) != test["filelist"]:
                sys.exit(f"{test['name']}: top {test['top']} is listed with two file lists")
        built = {}
        per_build = opts.jobs
        if not opts.reuse_builds:
            shutil.rmtree(out / "runtime", ignore_errors=True)

        def finish_run(future):
            name, passed, code, seconds, data = future.result()
            if passed and data:
                state = "pass"
                merged_runs.append(data)
            elif name in known:
                # a listed failure still counts where it ran to its end
                state = "known failure"
                if data:
                    merged_runs.append(data)
                    merged_known.append(name)
            else:
                state = "FAIL"
                failures.append(f"run of {name} failed (exit {code})")
            if passed and not data:
                failures.append(f"run of {name} wrote no coverage data")
            print(f"{state:13s} {name:28s} {seconds:7.1f} s  exit {code}", flush=True)

        # each top's runs start as soon as its build is done
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as runs, \
                concurrent.futures.ThreadPoolExecutor(max_workers=len(tops)) as builds:
            futures = [builds.submit(build, key, top, defines, filelist, out / key, per_build,
                                      opts.reuse_builds)
                       for key, (top, defines, filelist) in tops.items()]
            pending = []
            for future in concurrent.futures.as_completed(futures):
                key, ok, seconds, bound = future.result()
                note = ", cover points bound" if bound else ""
                print(f"build {'ok' if ok else 'FAILED':6s} {key:16s} {seconds:7.1f} s{note}",
                      flush=True)
                if not ok:
                    failures.append(f"build of {key} failed, see {opts.out}/{key}/build.log")
                    continue
                built[key] = out / key / "obj" / "sim"
                for test in tests:
                    if test["build"] == key:
                        pending.append(runs.submit(run, test, built[key], out / key, opts.timeout))
            for future in concurrent.futures.as_completed(pending):
                finish_run(future)
        for test in tests:
            if test["build"] not in built:
                failures.append(f"run of {test['name']} not started, its build failed")

        if not merged_runs:
            for item in failures:
                print(f"error: {item}")
            sys.exit("error: no run wrote coverage data, so nothing was measured")

        # merge and annotate with the stock tool
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in merged_runs],
                       cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        "--annotate-min", "1", str(merged)],
                       cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # points of rtl/ files, summed over instances and tests
    counts = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for fields, count in parse_points(merged):
        page = fields.get("page", "")
        if page.startswith("v_user"):
            user[fields.get("o", "")] += count
            continue
        name = relative(fields.get("f", ""))
        if name not in measured:
            continue
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            sys.exit(f"unknown point type '{kind}' at {name}:{fields.get('l')}")
        key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        counts[key] += count
    if not counts:
        sys.exit(f"no points of {block['rtl']} in the merged data")

    used_exclusions = set()
    totals = {kind: collections.Counter() for kind in ("line", "branch")}
    missed = collections.defaultdict(list)
    unhit_lines = {(name, line) for (name, line, *_), count in counts.items() if count == 0}
    for key, count in sorted(counts.items()):
        name, line, _, kind, comment = key
        excluded = (name, line) in exclusions
        if excluded:
            used_exclusions.add((name, line))
        if count > 0:
            totals[kind]["hit"] += 1
            totals[kind]["all"] += 1
        elif excluded:
            totals[kind]["excluded"] += 1
        else:
            totals[kind]["all"] += 1
            missed[name].append((line, kind, comment))
    # an exclusion whose every point was hit is reported, so that it can be removed
    excluded_hit = [f"{name}:{line}" for name, line in sorted(used_exclusions)
                    if (name, line) not in unhit_lines]
    stale = sorted(set(exclusions) - used_exclusions)
    for name, line in stale:
        failures.append(f"exclusion {name}:{line} matches no coverage point")

    def percent(kind):
        total = totals[kind]["all"]
        return 100.0 * totals[kind]["hit"] / total if total else 0.0

    # report
    sources = {}
    report = []
    if not opts.report_only:
        report.append(f"runs merged: {len(merged_runs)} of {len(tests)}")
        for name, args in sorted(overrides.items()):
            report.append(f"shortened: {name} {' '.join(args)}")
    for name, reason in sorted(omitted.items()):
        report.append(f"left out of coverage: {name} ({reason})")
    if merged_known:
        report.append(f"known failures merged: {' '.join(sorted(merged_known))}")
    for kind in ("line", "branch"):
        report.append(f"{kind} points: {totals[kind]['hit']} hit of {totals[kind]['all']}, "
                      f"{totals[kind]['excluded']} excluded, {percent(kind):.1f}%")
    report.append("")
    report.append("uncovered points (file:line type comment, source):")
    for name in sorted(missed):
        if name not in sources:
            sources[name] = (ROOT / name).read_text().splitlines()
        report.append(f"  {name} ({len(missed[name])})")
        for line, kind, comment in missed[name]:
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            report.append(f"    {line:5d} {kind:6s} {comment:9s} {text[:70]}")
    for item in excluded_hit:
        report.append(f"excluded but hit, counted as covered: {item}")

    hit = [n for n in names if user.get(n, 0) > 0]
    report.append("")
    report.append("cover points:")
    for name in names:
        state = f"{user[name]:10d}" if name in user else "   no data"
        if name in known_unhit:
            state += "  known unhit, now hit" if name in hit else "  known unhit"
        report.append(f"  {name:28s} {state}")
    unhit_known = [n for n in names if n not in hit and n in known_unhit]
    unhit_new = [n for n in names if n not in hit and n not in known_unhit]
    if unhit_known:
        report.append("")
        report.append("known unhit cover points, not counted as failures:")
        for name in unhit_known:
            report.append(f"  {name}: {known_unhit[name]}")
    for name in names:
        if name in hit and name in known_unhit:
            report.append(f"listed in {KNOWN_UNHIT.name} but hit, remove it from the list: {name}")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    lines_pct, branches_pct = percent("line"), percent("branch")
    if lines_pct < TARGET_LINES:
        failures.append(f"line coverage {lines_pct:.1f}% is under {TARGET_LINES:.0f}%")
    if branches_pct < TARGET_BRANCHES:
        failures.append(f"branch coverage {branches_pct:.1f}% is under {TARGET_BRANCHES:.0f}%")
    for name in unhit_new:
        failures.append(f"cover point {name} not hit and not in {KNOWN_UNHIT.name}")
    for item in failures:
        print(f"error: {item}")
    print(f"METRIC coverage_lines={lines_pct:.1f} coverage_branches={branches_pct:.1f} "
          f"cover_points_hit={len(hit)}/{len(names)} cover_points_known_unhit={len(unhit_known)}")
    if not opts.report_only:
        print(f"wall time {time.monotonic() - wall_start:.0f} s")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
