"""Draw the mutant table: one-line RTL faults on lines drawn with shuf, half control and half datapath.

Candidate lines come from the unit RTL files rtl/kal_*.sv, leaving out the packages, kal_top.sv (wiring only)
and the memory wrappers. A line is a candidate only when it holds one whole statement or condition:

- an assignment (assign, blocking or nonblocking, optionally behind if, else, for or a case label), a return,
  or an if or else-if condition line
- with balanced brackets, after a line that ends a statement, so continuation lines are never drawn
- outside comments, declarations, generate conditions, reset branches and the assertion section
  (`ifndef SYNTHESIS), and not assigning an unused_* collector
- with text that occurs once in its file (the run finds it by exact match) and at least one operator site

A line is control when it carries an if condition, or when the signal it assigns is named as state, handshake,
counter or enable (a name word from CONTROL_WORDS below). Every other line is datapath. The faults of a control
line go into its condition, or into its right-hand side when the assigned signal is control. A datapath fault goes
into the right-hand side. Bit selects, part selects, widths of casts, loop headers and case labels are never
mutated, so a fault keeps every width.

Each class list is ordered by shuf with a random source made from the seed text, and lines are taken in that
order with at most two per class and unit. A line's fault is picked from OPERATORS by the CRC-32 of its file and
text: first the operator among those that apply, then the site among that operator's sites.

The table is drawn once. A later draw passes a new seed with --add, which appends rows after the last id and
never draws a line already in the table. A later draw for new logic can add --changed-since with a commit, which
keeps only the lines added since that commit (git diff -w, so a line that only moved its spaces is not new).
"""

import argparse
import csv
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.csv"
TABLE_NOTE = ("# Deliberate test bugs. Each row is a one-line RTL fault that dv/mutants/run.py applies to a copy under "
              "build/mutants, never to rtl/.\n")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
SEED = "kalmia-scl mutants draw 1"
PER_CLASS = 15
PER_UNIT_CLASS = 2

EXCLUDED = {"kal_top.sv", "kal_tables_pkg.sv", "kal_ram_1p.sv", "kal_ram_2p.sv", "kal_regarray.sv"}

TESTS = {
    "kal_axi_rd": "dv/tests/test_jobq.py::test_jobq",
    "kal_jobq": "dv/tests/test_jobq.py::test_jobq",
    "kal_jobq_desc": "dv/tests/test_jobq.py::test_jobq",
    "kal_jobq_engine": "dv/tests/test_jobq.py::test_jobq",
    "kal_jobq_fetch": "dv/tests/test_jobq.py::test_jobq",
    "kal_jobq_wr": "dv/tests/test_jobq.py::test_jobq",
    "kal_regs": "dv/tests/test_regs.py::test_kal_regs",
    "kal_llr_bank": "dv/tests/test_llr_in.py::test_llr_in",
    "kal_llr_norm": "dv/tests/test_llr_in.py::test_llr_in",
    "kal_llr_in": "dv/tests/test_llr_in.py::test_llr_in",
    "kal_gold": "dv/tests/test_rrec.py::test_rrec",
    "kal_rrec": "dv/tests/test_rrec.py::test_rrec",
    "kal_cons": "dv/tests/test_cons.py::test_cons",
    "kal_fg": "dv/tests/test_tree.py::test_kal_tree",
    "kal_tree_row": "dv/tests/test_tree.py::test_kal_tree",
    "kal_tree": "dv/tests/test_tree.py::test_kal_tree",
    "kal_leaf": "dv/tests/test_leaf.py::test_leaf",
    "kal_sort": "dv/tests/test_sort.py::test_sort",
    "kal_crc": "dv/tests/test_list.py::test_list",
    "kal_psum": "dv/tests/test_list.py::test_list",
    "kal_list": "dv/tests/test_list.py::test_list",
    "kal_dec": "dv/tests/test_core.py::test_core",
    "kal_core": "dv/tests/test_core.py::test_core",
    "kal_pbch_payload": "dv/tests/test_srch.py::test_srch",
    "kal_srch_issue": "dv/tests/test_srch.py::test_srch",
    "kal_srch_rec": "dv/tests/test_srch.py::test_srch",
    "kal_srch_hits": "dv/tests/test_srch.py::test_srch",
    "kal_srch": "dv/tests/test_srch.py::test_srch",
    "kal_enc_crc": "dv/tests/test_enc.py::test_enc",
    "kal_enc_polar": "dv/tests/test_enc.py::test_enc",
    "kal_enc_rm": "dv/tests/test_enc.py::test_enc",
    "kal_enc_out": "dv/tests/test_enc.py::test_enc",
    "kal_enc": "dv/tests/test_enc.py::test_enc",
}

CONTROL_WORDS = {
    "state", "phase", "mode", "valid", "ready", "req", "request", "ack", "grant", "fire", "accept", "issue",
    "done", "busy", "idle", "start", "stop", "finish", "retire", "abort", "flush", "clear", "kill", "hold",
    "stall", "wait", "pending", "lock", "locked", "active", "run", "running", "go", "en", "enable", "load",
    "count", "cnt", "left", "ptr", "step", "timer", "tick", "ticks", "cycle", "cycles", "watchdog", "full",
    "empty", "last", "first", "next", "sel", "select", "inc", "dec",
}

DECLARATION = re.compile(
    r"^\s*(localparam|parameter|typedef|genvar|input|output|inout|import|module|endmodule|function|endfunction|"
    r"task|endtask|logic|wire|reg|bit|int|integer|struct|enum|always_ff|always_comb|always|initial|final|case|"
    r"unique|priority|endcase)\b")
LHS = re.compile(r"(\{[^{}]*\}|[A-Za-z_]\w*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*)\s*(<=|=)(?!=)\s*")
LABEL = re.compile(r"([\w']+(\s*,\s*[\w']+)*|default)\s*:(?!:)\s*")
STATEMENT_END = re.compile(r"(;|\bbegin|\bend|\belse|\bendcase|\bendfunction|\bendgenerate)(\s*:\s*\w+)?$")
CONSTANT = re.compile(r"'[01]|\d+'[bdh][0-9a-fA-F_]+|\d+")
HEADER = re.compile(r"^(end\s+)?(else\s+)?(if|for)\s*\(.*\)$")


# LINE SCANNING


def closing_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def balanced(text):
    return all(text.count(a) == text.count(b) for a, b in ("()", "[]", "{}"))


def code_of(line):
    return line.split("//")[0].rstrip()


def parse_statement(code):
    """Split a candidate line into (conditions, lhs name, rhs span), or None.

    conditions and the rhs span are (start, end) offsets into code. The lhs name is None for a return or a
    condition-only line.
    """
    text = code
    pos = len(text) - len(text.lstrip())
    conditions = []
    while True:
        rest = text[pos:]
        m = re.match(r"(end|else)\b\s*", rest)
        if m:
            pos += m.end()
            continue
        m = re.match(r"(if|for)\s*\(", rest)
        if m:
            open_at = pos + m.end() - 1
            close_at = closing_paren(text, open_at)
            if close_at < 0:
                return None
            if m.group(1) == "if":
                conditions.append((open_at + 1, close_at))
            pos = close_at + 1
            pos += len(text[pos:]) - len(text[pos:].lstrip())
            continue
        break

    rest = text[pos:]
    if re.fullmatch(r"begin\s*", rest) or rest == "":
        return (conditions, None, None) if conditions else None
    if rest.startswith("begin"):
        return None

    m = re.match(r"assign\s+", rest)
    if m:
        pos += m.end()
    elif not conditions:
        m = LABEL.match(rest)
        if m and not rest.startswith("return"):
            pos += m.end()
    rest = text[pos:]

    m = re.match(r"return\s+", rest)
    if m:
        if not rest.endswith(";"):
            return None
        return conditions, None, (pos + m.end(), len(text) - 1)
    m = LHS.match(rest)
    if not m or not rest.endswith(";"):
        return None
    name = re.match(r"\{?\s*([A-Za-z_]\w*)", m.group(1)).group(1)
    return conditions, name, (pos + m.end(), len(text) - 1)


def is_control_name(name):
    words = set(name.lower().split("_"))
    return bool(words & CONTROL_WORDS)


def candidate_lines(path):
    """Yield (line number, code, conditions, lhs name, rhs span) of every candidate line of one file."""
    lines = path.read_text().splitlines()
    in_block_comment = False
    in_assertions = False
    in_assertion = False
    reset_depth = 0
    prelude = False
    previous = ";"
    for number, raw in enumerate(lines, start=1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            in_block_comment = False
            line = line.split("*/", 1)[1]
        if "/*" in line:
            in_block_comment = "*/" not in line.split("/*", 1)[1]
            line = line.split("/*", 1)[0]
        code = code_of(line)
        stripped = code.strip()
        if not stripped:
            continue

        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            previous = ";"
            continue
        if re.search(r"\b(assert|assume|cover)\b", stripped):
            in_assertion = not stripped.endswith(";")
            previous = ";"
            continue
        if in_assertion:
            in_assertion = not stripped.endswith(";")
            previous = ";"
            continue

        after_statement = bool(STATEMENT_END.search(previous)) or bool(HEADER.match(previous)) or \
            previous.endswith(":") or previous.endswith(");")
        previous = stripped

        # Reset branches, by begin/end depth
        if reset_depth:
            reset_depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            if reset_depth <= 0:
                reset_depth = 0
            else:
                continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\b", stripped):
            if stripped.endswith("begin"):
                reset_depth = 1
            continue

        # Defaults ahead of the first branch of a block
        if re.match(r"always_comb\s+begin\b|function\b", stripped):
            prelude = True
            continue
        if prelude and DECLARATION.match(stripped):
            continue

        if not after_statement or not balanced(stripped):
            continue
        if DECLARATION.match(stripped) or re.search(r"\bbegin\s*:", stripped) or "$" in stripped:
            continue
        parsed = parse_statement(code)
        if prelude and (parsed is None or parsed[0] or parsed[1] is None):
            prelude = False
        if parsed is None:
            continue
        conditions, name, rhs = parsed
        if name is not None and name.startswith("unused"):
            continue
        if prelude and CONSTANT.fullmatch(code[rhs[0]:rhs[1]].strip()):
            continue
        yield number, code, conditions, name, rhs


# OPERATORS


def site_mask(code, spans):
    """Offsets open to mutation: inside the spans, outside brackets and cast widths."""
    mask = [False] * len(code)
    for start, end in spans:
        for i in range(start, end):
            mask[i] = True
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        if depth:
            mask[i] = False
        if ch == "]":
            depth -= 1
    for m in re.finditer(r"(\w+|\([^()]*\))'\(", code):
        for i in range(m.start(), m.end()):
            mask[i] = False
    return mask


OPERAND_END = re.compile(r"[\w)\]}']\s*$")


def binary_at(code, start):
    return bool(OPERAND_END.search(code[:start]))


def sites_eq_ne(code, mask, conditions):
    for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        yield m.start(), m.end(), "!=" if m.group(1) == "==" else "=="


def sites_relational(code, mask, conditions):
    for m in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code):
        op = m.group(1)
        yield m.start(), m.end(), {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[op]


def sites_logical(code, mask, conditions):
    for m in re.finditer(r"&&|\|\|", code):
        yield m.start(), m.end(), "||" if m.group(0) == "&&" else "&&"


def sites_bitwise(code, mask, conditions):
    for m in re.finditer(r"(?<![&|~^])([&|])(?![&|~^])", code):
        if binary_at(code, m.start()):
            yield m.start(), m.end(), "|" if m.group(1) == "&" else "&"


def sites_xor(code, mask, conditions):
    for m in re.finditer(r"(?<![~^])\^(?![~^])", code):
        if binary_at(code, m.start()):
            yield m.start(), m.end(), "|"


def sites_add_sub(code, mask, conditions):
    for m in re.finditer(r"(?<![+\-])([+\-])(?![+\-:>=])", code):
        if binary_at(code, m.start()):
            yield m.start(), m.end(), "-" if m.group(1) == "+" else "+"


def sites_shift(code, mask, conditions):
    for m in re.finditer(r"(?<![<>])(<<|>>)(?![<>=])", code):
        yield m.start(), m.end(), ">>" if m.group(1) == "<<" else "<<"


def sites_drop_not(code, mask, conditions):
    for m in re.finditer(r"[!~](?![=^&|])(?=\s*[\w(])", code):
        yield m.start(), m.end(), ""


def sites_invert_condition(code, mask, conditions):
    for start, end in conditions:
        yield start, end, "!(" + code[start:end] + ")"


def sites_constant_swap(code, mask, conditions):
    for m in re.finditer(r"1'b([01])\b", code):
        yield m.start(), m.end(), "1'b" + ("1" if m.group(1) == "0" else "0")
    for m in re.finditer(r"(?<![\w'])'([01])\b", code):
        yield m.start(), m.end(), "'" + ("1" if m.group(1) == "0" else "0")


def sites_off_by_one(code, mask, conditions):
    for m in re.finditer(r"(?<![\w'])(\d+)'([dh])([0-9a-fA-F_]+)\b", code):
        width, base = int(m.group(1)), m.group(2)
        value = int(m.group(3).replace("_", ""), 10 if base == "d" else 16)
        if width == 1:
            continue
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = str(value) if base == "d" else format(value, "x")
        yield m.start(), m.end(), f"{width}'{base}{digits}"
    for m in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", code):
        yield m.start(), m.end(), str(int(m.group(1)) + 1)


def sites_drop_term(code, mask, conditions):
    term = r"!?\s*[A-Za-z_][\w.]*(\s*\[[^\]]*\])*"
    for m in re.finditer(r"\s*(&&|\|\|)\s*" + term + r"(?=\s*(\)|;|&&|\|\||\?|$))", code):
        yield m.start(), m.end(), ""


OPERATORS = [
    ("eq_ne", sites_eq_ne),
    ("relational", sites_relational),
    ("and_or_logical", sites_logical),
    ("and_or_bitwise", sites_bitwise),
    ("xor_to_or", sites_xor),
    ("add_sub", sites_add_sub),
    ("shift_direction", sites_shift),
    ("drop_negation", sites_drop_not),
    ("invert_condition", sites_invert_condition),
    ("swap_constant", sites_constant_swap),
    ("off_by_one", sites_off_by_one),
    ("drop_term", sites_drop_term),
]


def applicable(code, spans, conditions):
    mask = site_mask(code, spans)
    found = []
    for name, finder in OPERATORS:
        sites = [(s, e, r) for s, e, r in finder(code, mask, conditions)
                 if (name == "invert_condition" or all(mask[s:e])) and code[s:e] != r]
        if sites:
            found.append((name, sites))
    return found


def mutate(file_name, code, spans, conditions):
    options = applicable(code, spans, conditions)
    if not options:
        return None
    key = zlib.crc32(f"{file_name}:{code.strip()}".encode())
    name, sites = options[key % len(options)]
    start, end, replacement = sites[(key // len(options)) % len(sites)]
    new = code[:start] + replacement + code[end:]
    return name, new.strip()


# CANDIDATES


def unit_files():
    return [p for p in sorted((REPO / "rtl").glob("kal_*.sv")) if p.name not in EXCLUDED and not p.stem.endswith("_pkg")]


def candidates():
    """Every drawable line as a dict, by class."""
    pools = {"control": [], "datapath": []}
    for path in unit_files():
        unit = path.stem
        if unit not in TESTS:
            sys.exit(f"draw: no test named for {unit}")
        texts = [line.strip() for line in path.read_text().splitlines()]
        for number, code, conditions, name, rhs in candidate_lines(path):
            old = texts[number - 1]
            if texts.count(old) != 1:
                continue
            control_lhs = name is not None and is_control_name(name)
            if conditions or control_lhs:
                kind = "control"
                spans = list(conditions) + ([rhs] if control_lhs and rhs else [])
            else:
                kind = "datapath"
                spans = [rhs] if rhs else []
            if not spans:
                continue
            picked = mutate(path.name, code, spans, conditions)
            if picked is None:
                continue
            operator, new_code = picked
            comment = old[len(code.strip()):]
            pools[kind].append({
                "unit": unit.removeprefix("kal_"),
                "file": f"rtl/{path.name}",
                "line": number,
                "class": kind,
                "operator": operator,
                "old": old,
                "new": new_code + comment,
                "test": TESTS[unit],
                "status": "",
            })
    return pools


def changed_lines(commit):
    """(file, line number) of every RTL line added since commit, leaving out whitespace-only changes."""
    diff = subprocess.run(["git", "diff", "-w", "-U0", "--no-color", "--no-ext-diff", commit, "--", "rtl"], cwd=REPO,
                          capture_output=True, text=True, check=True).stdout
    added = set()
    file = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = line[len("+++ b/"):] if line.startswith("+++ b/") else None
            continue
        m = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if m and file:
            first = int(m.group(1))
            count = int(m.group(2)) if m.group(2) is not None else 1
            added.update((file, number) for number in range(first, first + count))
    return added


def shuffled(rows, seed):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as handle:
        for index in range(len(rows)):
            handle.write(f"{rows[index]['file']}:{rows[index]['line']}\n")
        handle.flush()
        order = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1") "$2"', "shuf", seed, handle.name],
                               capture_output=True, text=True, check=True).stdout.split()
    by_key = {f"{row['file']}:{row['line']}": row for row in rows}
    return [by_key[key] for key in order]


# DRAW


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--add", action="store_true", help="append a later draw to the committed table")
    parser.add_argument("--per-class", type=int, default=PER_CLASS)
    parser.add_argument("--list", action="store_true", help="print the candidate counts and stop")
    parser.add_argument("--changed-since", metavar="COMMIT", help="draw only lines added since this commit")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        if not args.add:
            sys.exit("draw: the table exists and is drawn once; a later draw uses --add with a new seed")
        with open(TABLE, newline="") as handle:
            existing = list(csv.DictReader(line for line in handle if not line.startswith("#")))
        if args.seed == SEED:
            sys.exit("draw: a later draw needs a new seed")

    pools = candidates()
    if args.changed_since:
        added = changed_lines(args.changed_since)
        pools = {kind: [row for row in rows if (row["file"], row["line"]) in added] for kind, rows in pools.items()}
    if args.list:
        for kind, rows in pools.items():
            units = {}
            for row in rows:
                units[row["unit"]] = units.get(row["unit"], 0) + 1
            print(kind, len(rows), units)
        return

    taken_lines = {(row["file"], row["old"]) for row in existing}
    drawn = []
    for kind in ("control", "datapath"):
        per_unit = {}
        count = 0
        for row in shuffled(pools[kind], args.seed):
            if count == args.per_class:
                break
            if (row["file"], row["old"]) in taken_lines or per_unit.get(row["unit"], 0) >= PER_UNIT_CLASS:
                continue
            per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
            drawn.append(row)
            count += 1
        if count < args.per_class:
            sys.exit(f"draw: only {count} {kind} lines could be drawn")

    next_id = max((int(row["id"]) for row in existing), default=0) + 1
    for offset, row in enumerate(drawn):
        row["id"] = next_id + offset

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if not existing:
            handle.write(TABLE_NOTE)
            writer.writeheader()
        for row in drawn:
            writer.writerow({column: row[column] for column in COLUMNS})
    print(f"draw: {len(drawn)} rows written to {TABLE.relative_to(REPO)}")


if __name__ == "__main__":
    main()
