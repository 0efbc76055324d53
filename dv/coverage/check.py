import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
BIND_DIR = REPO / "dv" / "coverage" / "bind"
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

# Decision arms among Verilator's line points; the others are straight-line blocks.
ARM_COMMENTS = {"if", "else", "elsif", "case"}


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def repo_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(REPO))
        except ValueError:
            return name
    return name


def read_points(merged):
    """Points keyed without the hierarchy, so every instance, configuration and test adds to one count."""
    points = defaultdict(int)
    for line in merged.read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = parse_point(match.group(1))
        key = (repo_path(fields["f"]), int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields["o"],
               fields.get("S", ""))
        points[key] += int(match.group(2))
    return points


def read_exclusions(problems):
    exclusions = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r'(\S+)\s+((\d+)(?:-(\d+))?)\s+"([^"]+)"\s+(\S.*)', text)
        if not match:
            problems.append(f"exclusions.txt:{number}: needs a file, a line or range, the quoted text of its first "
                            "line, and a reason")
            continue
        path, span, first, last, anchor, reason = match.groups()
        first, last = int(first), int(last or first)

        # Anchor on the first line
        source = REPO / path
        lines = source.read_text().splitlines() if source.is_file() else []
        if not 1 <= first <= last <= len(lines):
            problems.append(f"exclusions.txt:{number}: {path} {span} is not a range of lines of an existing file")
            continue
        if lines[first - 1].strip() != anchor:
            problems.append(f'exclusions.txt:{number}: {path} {span} should start with "{anchor}" but line {first} '
                            f'holds "{lines[first - 1].strip()}"')
            continue
        exclusions.append(dict(file=path, first=first, last=last, reason=reason, line=number, used=False))
    return exclusions


def excluded(exclusions, path, lines):
    for entry in exclusions:
        if entry["file"] == path and any(entry["first"] <= line <= entry["last"] for line in lines):
            entry["used"] = True
            return True
    return False


def cover_names():
    names = []
    for source in sorted(BIND_DIR.glob("*_cover.sv")):
        names += re.findall(r"(\w+)\s*:\s*cover\s+property", source.read_text())
    return names


def rtl_modules():
    """RTL files of the whole design that hold a process or a conditional, so Verilator gives them points."""
    modules = []
    for line in (REPO / "rtl" / "kal_top.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.endswith(".sv") and re.search(r"\balways|\?", (REPO / line).read_text()):
            modules.append(line)
    return modules


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point check of merged Verilator coverage")
    parser.add_argument("merged", type=Path)
    parser.add_argument("--report", type=Path)
    args = parser.parse_args()

    problems = []
    if not args.merged.exists():
        print(f"{args.merged} is missing, so coverage cannot be checked")
        return 1
    points = read_points(args.merged)
    exclusions = read_exclusions(problems)

    # LINES AND BRANCHES PER RTL FILE
    line_counts = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(lambda: [0, 0])
    for (path, line, column, kind, comment, span), count in points.items():
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        lines = span_lines(span) or {line}
        if excluded(exclusions, path, lines | {line}):
            continue
        for number in lines:
            line_counts[path][number].append(count)
        if kind == "branch" or comment in ARM_COMMENTS:
            branches[path][1] += 1
            branches[path][0] += count > 0

    rows = []
    totals = [0, 0, 0, 0]
    uncovered = {}
    for path in sorted(set(line_counts) | set(branches)):
        lines = line_counts[path]
        line_hit = sum(min(counts) > 0 for counts in lines.values())
        branch_hit, branch_total = branches[path]
        rows.append((path, line_hit, len(lines), branch_hit, branch_total))
        totals = [totals[0] + line_hit, totals[1] + len(lines), totals[2] + branch_hit, totals[3] + branch_total]
        uncovered[path] = sorted(number for number, counts in lines.items() if min(counts) == 0)

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = [f"{'file':32} {'lines':>16} {'branches':>16}"]
    for path, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{path:32} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                      f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':32} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}% "
                  f"{totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    # UNCOVERED LINES
    report.append("")
    for path, numbers in uncovered.items():
        if numbers:
            report.append(f"uncovered {path}: {compress(numbers)}")

    # COVER POINTS
    report.append("")
    user_counts = defaultdict(int)
    for (path, line, column, kind, comment, span), count in points.items():
        if kind == "user":
            user_counts[comment] += count
    for name in cover_names():
        count = user_counts.get(name)
        state = "not built" if count is None else str(count)
        report.append(f"cover {name:32} {state}")
        if not count:
            problems.append(f"cover point {name} is {'not built' if count is None else 'never hit'}")

    # CHECKS
    simulated = {row[0] for row in rows}
    for module in rtl_modules():
        if module not in simulated:
            problems.append(f"{module} has no coverage data")
    if line_percent < LINE_GOAL:
        problems.append(f"line coverage {line_percent:.1f}% is below {LINE_GOAL}%")
    if branch_percent < BRANCH_GOAL:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_GOAL}%")
    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"exclusions.txt:{entry['line']}: matches no coverage point")

    text = "\n".join(report + [""] + problems) + "\n"
    print(text, end="")
    if args.report:
        args.report.write_text(text)
    return 1 if problems else 0


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
