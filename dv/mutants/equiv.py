#!/usr/bin/env python3
"""Proves a mutation row equivalent at a unit's outputs with a miter in SymbiYosys."""

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import locate, read_table  # noqa: E402

# units whose rows are proved here: sources, inputs and outputs of the miter.
# Outputs in 'valid' are compared only while the named valid bit is high.
UNITS = {
    "kfl_gnss_srv": {
        "sources": ["kfl_tod_pkg.sv", "kfl_gnss_pkg.sv"],
        "inputs": [("kfl_gnss_srv_cfg_t", "cfg_i"), ("logic", "pulse_valid_i"),
                   ("kfl_gnss_pulse_t", "pulse_i"), ("logic", "close_valid_i"),
                   ("kfl_gnss_close_t", "close_i"), ("logic", "outlier_i"), ("logic", "los_i"),
                   ("kfl_gnss_learn_wr_t", "learn_wr_i"),
                   ("logic [NumMacReq-1:0]", "mac_req_ready_i"),
                   ("logic [NumMacReq-1:0]", "mac_rsp_valid_i"),
                   ("kfl_gnss_mac_rsp_t", "mac_rsp_i")],
        "outputs": [("logic", "win_en_o"), ("logic", "jam_valid_o"), ("kfl_gnss_jam_t", "jam_o"),
                    ("logic [YW-1:0]", "freq_word_o"), ("logic", "freq_load_o"),
                    ("logic", "inc_load_o"), ("logic [YW-1:0]", "inc_word_o"),
                    ("logic", "slew_load_o"), ("logic [YW-1:0]", "slew_word_o"),
                    ("logic [NumMacReq-1:0]", "mac_req_valid_o"),
                    ("kfl_gnss_srv_evt_t", "evt_o"), ("kfl_gnss_srv_stat_t", "stat_o")],
        "arrays": [("kfl_gnss_mac_req_t", "mac_req_o", "mac_req_valid_o")],
    },
    "kfl_gnss_mac": {
        "sources": ["kfl_tod_pkg.sv", "kfl_gnss_pkg.sv", "kfl_arb.sv", "kfl_mul.sv"],
        "inputs": [("logic [NumMacReq-1:0]", "req_valid_i")],
        "input_arrays": [("kfl_gnss_mac_req_t", "req_i")],
        "outputs": [("logic [NumMacReq-1:0]", "req_ready_o"),
                    ("logic [NumMacReq-1:0]", "rsp_valid_o"), ("kfl_gnss_mac_rsp_t", "rsp_o")],
        "arrays": [],
    },
}


def miter(module, spec):
    ports = ["input logic clk_i"] + [f"input {kind} {name}" for kind, name in spec["inputs"]]
    ports += [f"input {kind} {name} [NumMacReq]" for kind, name in spec.get("input_arrays", [])]
    lines = [f"module miter\n  import kfl_gnss_pkg::*;\n(\n    " + ",\n    ".join(ports) + "\n);",
             "  // reset in the first step only",
             "  logic first = 1'b1;",
             "  always_ff @(posedge clk_i) first <= 1'b0;"]
    for kind, name in spec["outputs"]:
        lines.append(f"  {kind} gold_{name}, mut_{name};")
    for kind, name, _ in spec["arrays"]:
        lines.append(f"  {kind} gold_{name}[NumMacReq], mut_{name}[NumMacReq];")
    for side, name in (("gold", module), ("mut", module + "_mut")):
        conns = [".clk_i(clk_i)", ".rst_ni(!first)"]
        conns += [f".{n}({n})" for _, n in spec["inputs"] + spec.get("input_arrays", [])]
        conns += [f".{n}({side}_{n})" for _, n in spec["outputs"]]
        conns += [f".{n}({side}_{n})" for _, n, _ in spec["arrays"]]
        lines.append(f"  {name} u_{side} (\n      " + ",\n      ".join(conns) + "\n  );")
    same = [f"gold_{n} == mut_{n}" for _, n in spec["outputs"]]
    for _, name, valid in spec["arrays"]:
        same += [f"(!gold_{valid}[{k}] || gold_{name}[{k}] == mut_{name}[{k}])" for k in range(2)]
    lines.append("  always_ff @(posedge clk_i) if (!first) assert (\n      "
                 + "\n      && ".join(same) + ");")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id of dv/mutants/table.tsv")
    parser.add_argument("--out", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=1200)
    opts = parser.parse_args()

    rows = [r for r in read_table() if r["id"] == opts.row]
    if not rows:
        sys.exit(f"no such row: {opts.row}")
    row = rows[0]
    path = ROOT / row["file"]
    module = path.stem
    if module not in UNITS:
        sys.exit(f"{opts.row}: no miter for {module}")
    spec = UNITS[module]

    lines = path.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        sys.exit(f"{opts.row}: line gone")
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new_text"] + "\n"
    mutated = "".join(lines).replace(f"module {module}", f"module {module}_mut", 1)

    work = (ROOT / opts.out / opts.row).resolve()
    work.mkdir(parents=True, exist_ok=True)
    (work / f"{module}_mut.sv").write_text(mutated)
    (work / "miter.sv").write_text(miter(module, spec))
    sources = spec["sources"] + [f"{module}.sv"]
    # Registers without a reset start at zero in both copies, so that only the
    # fault can tell them apart; undriven bits are zero too.
    (work / "equiv.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
        f"read_slang -DSYNTHESIS {' '.join(sources)} {module}_mut.sv miter.sv --top miter\n"
        "prep -top miter\nsetundef -zero\nsetundef -init -zero\n\n[files]\n"
        + "".join(f"{ROOT / 'rtl' / s}\n" for s in sources)
        + f"{module}_mut.sv\nmiter.sv\n")
    try:
        proc = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=opts.timeout)
    except subprocess.TimeoutExpired:
        sys.exit(f"{opts.row}: not decided within {opts.timeout} s")
    (work / "sby.log").write_text(proc.stdout)
    verdict = "equivalent" if proc.returncode == 0 else "not proved (see sby.log)"
    print(f"{opts.row}: {verdict}")
    sys.exit(proc.returncode)


if __name__ == "__main__":
    main()
