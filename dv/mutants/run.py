#!/usr/bin/env python3
"""Applies rows of dv/mutants/table.tsv to copies of the design and runs each row's test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "class", "test", "waiver"]

# a compile error names file and line; a run-time error or failed assertion also gives the time
BUILD_ERROR = re.compile(r"^\S+:\d+: error:", re.M)
RUN_ERROR = re.compile(r"^ERROR: .*\n\s+Time: \d+", re.M)


def read_table():
    if not TABLE.exists():
        sys.exit(f"missing {TABLE.relative_to(ROOT)}")
    rows = []
    for number, raw in enumerate(TABLE.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < 7 or len(fields) > len(COLUMNS):
            sys.exit(f"table.tsv:{number}: cannot parse the row")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def locate(lines, row):
    """Finds the drawn line, at its number or, if it has moved, nearest to it."""
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old_text"]:
        return number
    hits = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old_text"]]
    if not hits:
        return None
    return min(hits, key=lambda n: abs(n - number))


def unit_block(unit):
    # units of the DDMTD and GNSS blocks carry the block's prefix
    for block in ("dd", "gnss"):
        if unit.startswith(block + "_"):
            return block
    return "kfl"


def prepare(row, out):
    work = out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, work / folder)
    # expected loop responses written by make loop-tf
    for name in ("loop_tf", "dd_loop_tf", "gnss_loop_tf"):
        if (ROOT / "build" / name).exists():
            shutil.copytree(ROOT / "build" / name, work / "build" / name)

    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        return work, None
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[number - 1] = indent + row["new_text"] + ending
    path.write_text("".join(lines))
    return work, number


def judge(work, row, timeout):
    log_dir = work / "log"
    try:
        proc = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", "1", "--timeout",
                               str(timeout), "--out", "log", row["test"]],
                              cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return "time-out", "the test runner did not return"
    summary = proc.stdout
    if "no test selected" in summary:
        return "no such test", f"{row['test']} is in no dv/tests/*.list"
    test_log = log_dir / f"{row['test']}.log"
    text = test_log.read_text(errors="replace") if test_log.exists() else ""
    if proc.returncode == 0 and re.search(r"^TEST PASSED", text, re.M):
        return "survived", "the test passed"
    if proc.returncode == 0:
        return "known failure", "the test is listed in dv/tests/known_fail.txt and proves nothing"
    if "wall-clock time-out" in text:
        return "time-out", "wall-clock limit reached"
    if BUILD_ERROR.search(text) and not RUN_ERROR.search(text):
        return "does not build", "see " + str(test_log.relative_to(ROOT))
    if re.search(r"^TEST FAILED", text, re.M) or RUN_ERROR.search(text):
        return "killed", "check or assertion failed"
    if re.search(r"watchdog", text, re.I):
        return "killed", "cycle watchdog"
    return "unclear", "the test failed with no check, assertion or watchdog message"


def evaluate(row, out, opts):
    waiver = row["waiver"].strip()
    if waiver.startswith("equivalent"):
        return "proved equivalent", waiver
    if not row["test"].strip():
        return "no test yet", "test column empty"
    work, number = prepare(row, out)
    if number is None:
        return "line gone", f"{row['file']} has no line '{row['old_text']}'"
    state, note = judge(work, row, opts.timeout)
    if number != int(row["line"]):
        note += f" (line moved to {number})"
    if state == "survived" and waiver:
        return "waived", waiver
    return state, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+", help="row ids, or all")
    parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per row (s)")
    parser.add_argument("--allow-untested", action="store_true",
                        help="do not fail on rows whose test column is still empty")
    opts = parser.parse_args()

    if not os.environ.get("SIM_CMD"):
        sys.exit("SIM_CMD is not set (the make include in tools/ sets it)")
    table = read_table()
    rows = table
    if opts.ids != ["all"]:
        wanted = set(opts.ids)
        unknown = wanted - {r["id"] for r in rows}
        if unknown:
            sys.exit("no such row: " + " ".join(sorted(unknown)))
        rows = [r for r in rows if r["id"] in wanted]
    if opts.units:
        units = set(opts.units.split(","))
        rows = [r for r in rows if r["unit"] in units]
    if not rows:
        sys.exit("no mutant selected")
    out = (ROOT / opts.out).resolve()

    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda r: evaluate(r, out, opts), rows))

    counts = {"run": 0, "killed": 0, "survived": 0, "does not build": 0, "equivalent": 0,
              "waived": 0}
    failing = []
    for row, (state, note) in zip(rows, results):
        if state == "proved equivalent":
            counts["equivalent"] += 1
        elif state == "no test yet":
            if not opts.allow_untested:
                failing.append(row["id"])
        elif state == "line gone":
            failing.append(row["id"])
        else:
            counts["run"] += 1
            if state == "killed":
                counts["killed"] += 1
            elif state == "waived":
                counts["waived"] += 1
            elif state == "survived":
                counts["survived"] += 1
                failing.append(row["id"])
            elif state == "does not build":
                counts["does not build"] += 1
                failing.append(row["id"])
            else:
                failing.append(row["id"])
        print(f"{row['id']:5s} {row['unit']:4s} {state:17s} {row['test'] or '-':24s} {note}",
              flush=True)

    # at most two waivers in each block's rows, judged on the whole table
    for block in ("kfl", "dd", "gnss"):
        waived = [r["id"] for r in table if r["waiver"].strip()
                  and not r["waiver"].strip().startswith("equivalent")
                  and unit_block(r["unit"]) == block]
        if len(waived) > 2:
            print(f"{block}: {len(waived)} waived rows ({' '.join(waived)}), at most two are allowed")
            failing += waived

    print(f"mutants: {counts['run']} run, {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['does not build']} did not build, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
