#!/usr/bin/env python3
"""Draws the mutant lines of the shipped units and writes dv/mutants/table.tsv."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WORK = ROOT / "build" / "mutants" / "draw"

BLOCK_UNITS = {
    "kfl": ["seq", "acq", "lia", "alu", "srv", "syn", "tod", "reg"],
    "dd": ["dd_cdc", "dd_hctl", "dd_tag", "dd_pd", "dd_mac", "dd_srv", "dd_reg"],
    "gnss": ["gnss_pps", "gnss_mac", "gnss_srv", "gnss_reg"],
}
UNITS = BLOCK_UNITS["kfl"]
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "class", "test", "waiver"]
TOTAL = 30
MIN_PER_UNIT = 2
SEED = "khojak-fll mutants"

HEADER = ("# deliberate test bugs: each row is a one-line fault applied by dv/mutants/run.py "
          "to a copy of rtl/ under build/mutants/, never to the product\n"
          "# rows written by dv/mutants/draw.py; only the test and waiver columns are filled in by hand\n")

TOKEN = re.compile(r"""
    (?P<ws>\s+)
  | (?P<str>"(?:\\.|[^"\\])*")
  | (?P<num>\d[\d_]*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+ | '[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+
           | '[01xXzZ] | \d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)
  | (?P<op>===|!==|<<<|>>>|\|->|\|=>|==|!=|<=|>=|&&|\|\||<<|>>|\+\+|--|\+:|-:|->
           |~&|~\||~\^|\^~|::|.)
""", re.X)

DECLARATION = re.compile(
    r"^(?:typedef|localparam|parameter|genvar|import|input|output|inout|wire|reg|logic|bit"
    r"|int|integer|byte|var|const)\b"
    r"|^[A-Za-z_]\w*(?:::\w+)?(?:\s+(?:signed|unsigned))?(?:\s*\[[^\]]*\])*\s+[A-Za-z_]\w*"
    r"(?:\s*\[[^\]]*\])*\s*(?:[,;=]|$)")
KEYWORDS = {"assign", "always", "always_ff", "always_comb", "always_latch", "if", "else", "case",
            "unique", "unique0", "priority", "casez", "casex", "for", "while", "return", "begin",
            "end", "endcase", "module", "endmodule", "function", "endfunction", "default"}
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(?:#\s*\(|[A-Za-z_]\w*\s*\()")
RESET_TEST = re.compile(r"^(?:end\s+else\s+)?if\s*\(\s*!\s*\w*rst_\w*ni\s*\)")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?(?:if|(?:unique0?\s+|priority\s+)?case[zx]?|for|while)\b")
LHS = re.compile(r"^(?:assign\s+)?([A-Za-z_]\w*)((?:\s*\[[^\]]*\]|\.\w+)*)\s*(<=|=)(?!=)")
CONTROL_WORDS = {
    "valid", "ready", "state", "phase", "count", "cnt", "busy", "done", "pend", "pending", "req",
    "ack", "grant", "first", "last", "start", "stop", "stopped", "fire", "step", "left", "remain",
    "age", "until", "tick", "ticks", "pc", "ptr", "enable", "en", "armed", "mode", "accept",
    "flush", "toggle", "listen", "expire", "missing", "miss", "apply", "running", "lock", "locked",
    "hold", "holdover", "capture", "eoc", "close", "slot", "discard", "live", "ending", "wait",
    "sel", "hit", "ok", "load", "strobe", "fault", "err", "error", "clear", "idle", "seen",
    "falls", "caps", "cnv", "sck", "sdi", "irq", "pps", "arm", "go", "run",
    "wr", "rd", "we", "re", "sweep", "cycle", "evt"}
SUFFIXES = {"q", "d", "o", "i", "n", "ni", "next", "cur", "r"}
LOGICAL = {"&&", "||", "==", "!=", "<", ">", ">=", "!"}


def tokenize(text):
    tokens = []
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        tokens.append([kind, match.group(), match.start()])
    return tokens


def code_lines(path):
    """Yields (number, text without comments, raw text) for lines outside assertion blocks."""
    in_block = False
    skip_depth = 0
    depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw
        out = ""
        while text:
            if in_block:
                end = text.find("*/")
                if end < 0:
                    text = ""
                else:
                    text = text[end + 2:]
                    in_block = False
            else:
                start = text.find("/*")
                line_comment = text.find("//")
                if line_comment >= 0 and (start < 0 or line_comment < start):
                    out += text[:line_comment]
                    text = ""
                elif start >= 0:
                    out += text[:start]
                    text = text[start + 2:]
                    in_block = True
                else:
                    out += text
                    text = ""
        stripped = out.strip()
        if stripped.startswith("`"):
            word = stripped.split()[0]
            if word in ("`ifdef", "`ifndef"):
                depth += 1
                if word == "`ifndef" and "SYNTHESIS" in stripped and not skip_depth:
                    skip_depth = depth
            elif word == "`else" and skip_depth == depth:
                skip_depth = 0
            elif word == "`endif":
                if skip_depth == depth:
                    skip_depth = 0
                depth -= 1
            continue
        if skip_depth:
            continue
        yield number, stripped, raw


def statement_lines(path):
    """Groups code lines into statements and marks the lines that are no logic."""
    skipping = None
    opened = False
    reset_depth = 0
    paren = 0
    statement_class = None
    continued = False
    for number, text, raw in code_lines(path):
        if not text:
            continue
        tokens = [t for t in tokenize(text) if t[0] != "ws"]
        opens = sum(1 for t in tokens if t[1] in "({")
        closes = sum(1 for t in tokens if t[1] in ")}")

        # module header, declarations, functions' headers and instances
        if skipping is None and not continued:
            first = tokens[0][1] if tokens else ""
            if first in ("module", "function", "task") or "genvar" in text:
                skipping = "header"
                opened = False
            elif first not in KEYWORDS and (DECLARATION.match(text) or INSTANCE.match(text)):
                skipping = "declaration"
            if skipping:
                paren = 0
        if skipping:
            paren += opens - closes
            opened = opened or opens > 0
            if skipping == "header" and "genvar" in text:
                skipping = None
                paren = 0
                continue
            if skipping == "header" and not opened:
                continue
            if paren <= 0 and text.endswith(";"):
                skipping = None
                paren = 0
            continue

        if not continued:
            statement_class = classify(text, tokens)
            match = None if CONDITION.match(text) else LHS.match(text)
            target = re.sub(r"\[[^\]]*\]|\s", "", match.group(1) + match.group(2)) if match else None
            paren = 0
        paren += opens - closes
        last = tokens[-1] if tokens else ["", ""]
        continued = paren > 0 or (last[0] == "op" and last[1] not in (";", ")", ":", "}"))
        if not continued:
            paren = 0

        # reset branches hold constants only and are not drawn
        if reset_depth:
            for token in tokens:
                if token[1] in ("begin", "case", "casez"):
                    reset_depth += 1
                elif token[1] in ("end", "endcase"):
                    reset_depth -= 1
                    if reset_depth == 0:
                        break
            if reset_depth:
                continue
        if RESET_TEST.match(text):
            reset_depth = 1 if text.endswith("begin") else 0
            continue
        if re.match(r"^(?:end\s+)?else\s+begin$", text):
            continue
        yield number, raw, statement_class, target


def classify(text, tokens):
    if CONDITION.match(text):
        return "control"
    match = LHS.match(text)
    if not match:
        return "data"
    words = set(re.split(r"[_.\[\]\s]+", (match.group(1) + match.group(2)).lower()))
    if "wr" in words or "rd" in words:
        words -= {"wr", "rd"} if words & {"data", "addr", "word"} else set()
    if (words - SUFFIXES) & CONTROL_WORDS:
        return "control"
    rhs = text[match.end():]
    rhs_ops = {t[1] for t in tokenize(rhs) if t[0] == "op"}
    if rhs_ops & LOGICAL and not rhs_ops & {"+", "-", "^", "<<", ">>", ">>>"}:
        return "control"
    return "data"


# operators

def operand_before(tokens, index):
    j = index - 1
    while j >= 0 and tokens[j][0] == "ws":
        j -= 1
    return j >= 0 and (tokens[j][0] in ("id", "num") or tokens[j][1] in (")", "]", "}"))


def next_code(tokens, index):
    j = index + 1
    while j < len(tokens) and tokens[j][0] == "ws":
        j += 1
    return tokens[j] if j < len(tokens) else ["", ""]


def contexts(tokens):
    """Per token: inside brackets, inside a width (cast or replication count), NBA arrow."""
    bracket = 0
    stack = []
    info = []
    width_groups = set()
    for i, token in enumerate(tokens):
        if token[1] == "(":
            stack.append(i)
        elif token[1] == ")" and stack:
            start = stack.pop()
            following = next_code(tokens, i)[1]
            if following in ("'", "{"):
                width_groups.add((start, i))
    stack_depth = 0
    nba_done = False
    for i, token in enumerate(tokens):
        if token[1] == "[":
            bracket += 1
        in_width = any(a < i < b for a, b in width_groups)
        nba = False
        if token[1] == "<=" and stack_depth == 0 and bracket == 0 and not nba_done:
            nba = True
            nba_done = True
        info.append({"bracket": bracket > 0, "width": in_width, "nba": nba})
        if token[1] == "]":
            bracket -= 1
        elif token[1] == "(":
            stack_depth += 1
        elif token[1] == ")":
            stack_depth -= 1
    return info


def swap(target, replacement, binary=False, relational=False):
    def find(tokens, info):
        spots = []
        for i, token in enumerate(tokens):
            if token[0] != "op" or token[1] != target:
                continue
            if info[i]["bracket"] or info[i]["width"]:
                continue
            if binary and not operand_before(tokens, i):
                continue
            if relational and info[i]["nba"]:
                continue
            spots.append((i, replacement))
        return spots
    return find


def literal(target, replacement):
    def find(tokens, info):
        return [(i, replacement) for i, t in enumerate(tokens)
                if t[0] == "num" and t[1] == target and not info[i]["bracket"]]
    return find


def remove_not(tokens, info):
    return [(i, "") for i, t in enumerate(tokens)
            if t[0] == "op" and t[1] in ("!", "~") and not info[i]["bracket"]]


def stuck(tokens, info):
    code = [t for t in tokens if t[0] != "ws"]
    if not code or code[-1][1] != ";":
        return []
    for i, token in enumerate(tokens):
        if info[i]["nba"]:
            target = "".join(t[1] for t in tokens[:i]).strip()
            if not re.fullmatch(r"[A-Za-z_]\w*(?:\[[^\]]*\]|\.\w+)*", target):
                return []
            value = "".join(t[1] for t in tokens[i + 1:]).strip().rstrip(";").strip()
            if value == target:
                return []
            return [("stuck", i, target)]
    return []


def parse_number(text):
    match = re.fullmatch(r"(\d+)?'([sS]?)([dDhHbBoO])([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1)) if match.group(1) else 32
        base = {"d": 10, "h": 16, "b": 2, "o": 8}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        return width, value, match
    if re.fullmatch(r"\d[\d_]*", text):
        return 32, int(text.replace("_", "")), None
    return None


def format_number(text, value):
    parsed = parse_number(text)
    match = parsed[2]
    if match is None:
        return str(value)
    base = match.group(3)
    digits = {"d": str(value), "h": format(value, "x"), "b": format(value, "b"),
              "o": format(value, "o")}[base.lower()]
    if base.lower() != "d":
        digits = digits.zfill(len(match.group(4).replace("_", "")))
    return f"{match.group(1) or ''}'{match.group(2)}{base}{digits}"


def constant(step):
    def find(tokens, info):
        spots = []
        for i, token in enumerate(tokens):
            if token[0] != "num" or info[i]["bracket"] or info[i]["width"]:
                continue
            if re.fullmatch(r"1'[bB][01]", token[1]) or next_code(tokens, i)[1] in ("'", "{"):
                continue
            parsed = parse_number(token[1])
            if parsed is None:
                continue
            width, value, _ = parsed
            new = value + step
            if new < 0 or new >= (1 << width):
                continue
            spots.append((i, format_number(token[1], new)))
        return spots
    return find


def bit_index(tokens, info):
    spots = []
    for i, token in enumerate(tokens):
        if token[1] != "[" or not operand_before(tokens, i):
            continue
        depth = 0
        for j in range(i, len(tokens)):
            if tokens[j][1] == "[":
                depth += 1
            elif tokens[j][1] == "]":
                depth -= 1
                if depth == 0:
                    break
        else:
            continue
        inner = tokens[i + 1:j]
        if any(t[1] in (":", "+:", "-:", "[") for t in inner):
            continue
        text = "".join(t[1] for t in inner).strip()
        if re.fullmatch(r"\d+", text):
            index = int(text)
            new = str(index - 1) if index > 0 else "1"
        else:
            new = text + "-1"
        spots.append(("index", i, j, new))
    return spots


OPERATORS = [
    ("eq", swap("==", "!=")),
    ("ne", swap("!=", "==")),
    ("lt", swap("<", "<=")),
    ("le", swap("<=", "<", relational=True)),
    ("gt", swap(">", ">=")),
    ("ge", swap(">=", ">")),
    ("land", swap("&&", "||")),
    ("lor", swap("||", "&&")),
    ("add", swap("+", "-", binary=True)),
    ("sub", swap("-", "+", binary=True)),
    ("and", swap("&", "|", binary=True)),
    ("or", swap("|", "&", binary=True)),
    ("one", literal("1'b1", "1'b0")),
    ("zero", literal("1'b0", "1'b1")),
    ("not", remove_not),
    ("stuck", stuck),
    ("inc", constant(+1)),
    ("dec", constant(-1)),
    ("index", bit_index),
]


def apply_spot(raw, tokens, spot):
    pieces = [t[1] for t in tokens]
    if spot[0] == "stuck":
        _, i, target = spot
        end = max(k for k, t in enumerate(tokens) if t[1] == ";")
        pieces[i + 1:end] = [" " + target]
    elif spot[0] == "index":
        _, i, j, new = spot
        pieces[i + 1:j] = [new]
    else:
        i, new = spot
        pieces[i] = new
    return "".join(pieces)


def mutations(raw):
    code = raw.split("//", 1)[0].rstrip()
    indent = len(code) - len(code.lstrip())
    code = code.strip()
    tokens = tokenize(code)
    info = contexts(tokens)
    found = []
    for name, finder in OPERATORS:
        spots = finder(tokens, info)
        found.append((name, [apply_spot(code, tokens, s) for s in spots]))
    return code, found, indent


def choose(raw, row):
    """Takes the first operator that applies, starting at a place set by the row number."""
    code, found, _ = mutations(raw)
    start = (row - 1) % len(OPERATORS)
    for k in range(len(OPERATORS)):
        name, results = found[(start + k) % len(OPERATORS)]
        results = [r for r in results if r != code]
        if results:
            return name, code, results[(row - 1) % len(results)]
    return None


def candidates():
    rows = []
    for unit in UNITS:
        path = ROOT / "rtl" / f"kfl_{unit}.sv"
        if not path.exists():
            sys.exit(f"missing {path.relative_to(ROOT)}")
        lines = list(statement_lines(path))

        # a register or net assigned as control anywhere is control on every line
        control_targets = {target for _, _, kind, target in lines if target and kind == "control"}
        for _, raw, _, target in lines:
            copy = re.match(r"^\s*(?:assign\s+)?[\w.]+\s*<?=\s*([\w.]+)\s*;", raw)
            if copy and copy.group(1) in control_targets:
                control_targets.add(target)
        for number, raw, statement_class, target in lines:
            if target in control_targets:
                statement_class = "control"
            _, found, _ = mutations(raw)
            if any(results for _, results in found):
                rows.append({"unit": unit, "file": f"rtl/kfl_{unit}.sv", "line": number,
                             "raw": raw, "class": statement_class})
    return rows


def quotas(sizes, total, minimum):
    """Largest-remainder shares of the total, each unit getting at least the minimum."""
    fixed = {}
    while True:
        free = {u: n for u, n in sizes.items() if u not in fixed}
        left = total - sum(fixed.values())
        weight = sum(free.values())
        share = {u: left * n / weight for u, n in free.items()}
        low = [u for u in free if share[u] < minimum]
        if not low:
            break
        for u in low:
            fixed[u] = minimum
    counts = {u: int(s) for u, s in share.items()}
    order = sorted(share, key=lambda u: (-(share[u] - counts[u]), UNITS.index(u)))
    for u in order[:left - sum(counts.values())]:
        counts[u] += 1
    counts.update(fixed)
    return counts


def split_classes(counts, pool, control_total):
    control = {u: counts[u] // 2 for u in counts}
    odd = [u for u in counts if counts[u] % 2]
    fraction = {u: len(pool[u]["control"]) / max(1, len(pool[u]["control"]) + len(pool[u]["data"]))
                for u in counts}
    odd.sort(key=lambda u: (-fraction[u], UNITS.index(u)))
    for u in odd[:max(0, control_total - sum(control.values()))]:
        control[u] += 1
    for u in counts:
        control[u] = min(control[u], len(pool[u]["control"]))
        if counts[u] - control[u] > len(pool[u]["data"]):
            control[u] = counts[u] - len(pool[u]["data"])
    if sum(control.values()) != control_total:
        sys.exit(f"cannot split {sum(counts.values())} rows into {control_total} control rows")
    return control


def random_source(seed):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random_source_{hashlib.sha256(seed.encode()).hexdigest()[:12]}"
    data = bytearray()
    counter = 0
    while len(data) < 1 << 20:
        data += hashlib.sha256(f"{seed}/{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(data))
    return path


def shuf(lines, count, source, name):
    listing = WORK / f"{name}.txt"
    listing.write_text("".join(f"{line}\n" for line in lines))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            check=True, stdout=subprocess.PIPE, text=True)
    picked = result.stdout.split()
    if len(picked) != count:
        sys.exit(f"shuf gave {len(picked)} lines for {name}, expected {count}")
    return picked


def draw(total, seed, taken):
    pool = {u: {"control": [], "data": []} for u in UNITS}
    by_key = {}
    for row in candidates():
        key = f"{row['file']}:{row['line']}"
        if (row["file"], row["raw"].strip()) in taken:
            continue
        pool[row["unit"]][row["class"]].append(key)
        by_key[key] = row
    sizes = {u: len(pool[u]["control"]) + len(pool[u]["data"]) for u in UNITS}
    minimum = MIN_PER_UNIT if total >= MIN_PER_UNIT * len(UNITS) else 0
    counts = quotas(sizes, total, minimum)
    control = split_classes(counts, pool, total // 2)

    source = random_source(seed)
    picked = []
    for unit in UNITS:
        for kind, count in (("control", control[unit]), ("data", counts[unit] - control[unit])):
            if count:
                picked += shuf(pool[unit][kind], count, source, f"{unit}_{kind}")
    rows = [by_key[k] for k in picked]
    rows.sort(key=lambda r: (UNITS.index(r["unit"]), r["line"]))
    return rows, sizes, counts, control


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def table_rows(rows, first_id):
    out = []
    for offset, row in enumerate(rows):
        number = first_id + offset
        picked = choose(row["raw"], number)
        _, _, new = picked
        out.append([f"M{number:02d}", row["unit"], row["file"], str(row["line"]),
                    row["raw"].strip(), new,
                    row["class"], "", ""])
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", type=int, metavar="N", help="append N new rows to the table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--block", choices=sorted(BLOCK_UNITS), default="kfl",
                        help="block whose units the lines are drawn from")
    opts = parser.parse_args()

    global UNITS
    UNITS = BLOCK_UNITS[opts.block]

    if opts.list:
        for row in candidates():
            print(f"{row['file']}:{row['line']}\t{row['class']}\t{row['raw'].strip()}")
        return

    if opts.add is None:
        if TABLE.exists():
            sys.exit(f"{TABLE.relative_to(ROOT)} exists; rows are only added (--add N)")
        rows, sizes, counts, control = draw(TOTAL, SEED, set())
        lines = [HEADER, "\t".join(COLUMNS) + "\n"]
        lines += ["\t".join(r) + "\n" for r in table_rows(rows, 1)]
        TABLE.write_text("".join(lines))
    else:
        if not TABLE.exists():
            sys.exit(f"{TABLE.relative_to(ROOT)} does not exist; draw it first")
        if opts.add < 1:
            sys.exit("--add needs a positive count")
        old = read_table()
        taken = {(r["file"], r["old_text"]) for r in old}
        first_id = max(int(r["id"].lstrip("M")) for r in old) + 1
        rows, sizes, counts, control = draw(opts.add, f"{SEED} {first_id}", taken)
        with TABLE.open("a") as handle:
            for r in table_rows(rows, first_id):
                handle.write("\t".join(r) + "\n")

    for unit in UNITS:
        print(f"{unit:6s} candidates {sizes[unit]:4d}  drawn {counts[unit]:2d} "
              f"({control[unit]} control, {counts[unit] - control[unit]} data)")
    print(f"wrote {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
