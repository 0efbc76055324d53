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


def parse_exclusions(problems):
    """Entries of exclusions.txt, each with the lines it pins. An entry whose pins do not fit its range is left out."""
    entries = []
    entry = None
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if text.startswith("|"):
            if entry is None:
                problems.append(f"exclusions.txt:{number}: pinned line without an entry above it")
            elif text != "|" and not text.startswith("| "):
                problems.append(f'exclusions.txt:{number}: a pinned line must start with "| " or be a bare "|"')
                entry["broken"] = True
            else:
                entry["pins"].append(text[2:].rstrip())
            continue
        entry = None
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+((\d+)(?:-(\d+))?)\s+([^|\s].*)", text)
        if not match:
            problems.append(f"exclusions.txt:{number}: needs a file, a line or range and a reason")
            continue
        path, span, first, last, reason = match.groups()
        entry = dict(file=path, span=span, first=int(first), last=int(last or first), reason=reason, line=number,
                     pins=[], broken=False, points=0)
        entries.append(entry)

    kept = []
    for entry in entries:
        length = entry["last"] - entry["first"] + 1
        if entry["broken"]:
            continue
        if entry["first"] < 1 or length < 1:
            problems.append(f"exclusions.txt:{entry['line']}: {entry['file']} {entry['span']} is not a range")
        elif len(entry["pins"]) != length:
            problems.append(f"exclusions.txt:{entry['line']}: {entry['file']} {entry['span']} has {length} "
                            f"line{'s' * (length != 1)} but the entry pins {len(entry['pins'])}")
        else:
            kept.append(entry)
    return kept


def holds(lines, start, pins):
    return [line.rstrip() for line in lines[start - 1:start - 1 + len(pins)]] == pins


def read_exclusions(problems, notes):
    """Entries placed on the lines that hold their pinned text now, which may have moved from the lines they name."""
    exclusions = []
    for entry in parse_exclusions(problems):
        where = f"exclusions.txt:{entry['line']}: {entry['file']} {entry['span']}"
        source = REPO / entry["file"]
        if not source.is_file():
            problems.append(f"{where} names no file")
            continue
        lines = source.read_text().splitlines()
        pins = entry["pins"]
        if entry["last"] <= len(lines) and holds(lines, entry["first"], pins):
            exclusions.append(entry)
            continue

        # Moved range
        starts = [start for start in range(1, len(lines) - len(pins) + 2) if holds(lines, start, pins)]
        if len(starts) == 1:
            entry["first"], entry["last"] = starts[0], starts[0] + len(pins) - 1
            notes.append(f"{where} is now at {compress(range(entry['first'], entry['last'] + 1))}")
            exclusions.append(entry)
            continue
        if starts:
            found = ", ".join(compress(range(start, start + len(pins))) for start in starts)
            problems.append(f"{where} is not in place and its pinned text is found at lines {found}, so the entry "
                            "must name one of them")
            continue

        # Edited range
        message = f"{where} no longer holds its {len(pins)} pinned lines"
        for offset, pin in enumerate(pins):
            number = entry["first"] + offset
            actual = lines[number - 1].rstrip() if number <= len(lines) else None
            if actual != pin:
                if actual is None:
                    held = "is past the end of the file"
                elif actual.strip() == pin.strip():
                    held = "is indented differently"
                else:
                    held = f'holds "{actual.strip()}"'
                message += f': line {number} should hold "{pin.strip()}" but {held}'
                break
        firsts = [number for number, line in enumerate(lines, 1) if line.rstrip() == pins[0]]
        lasts = [number for number, line in enumerate(lines, 1) if line.rstrip() == pins[-1]]
        if len(firsts) == 1 and len(lasts) == 1 and 1 <= lasts[0] - firsts[0] + 1 != len(pins):
            message += (f", and its first and last pinned lines are now at {firsts[0]} and {lasts[0]}, a range of "
                        f"{lasts[0] - firsts[0] + 1} lines")
        problems.append(message)
    return exclusions


def excluded(exclusions, path, lines):
    for entry in exclusions:
        if entry["file"] == path and any(entry["first"] <= line <= entry["last"] for line in lines):
            entry["points"] += 1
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
    parser.add_argument("--exclusions-only", action="store_true",
                        help="check the exclusions against the merged data and leave out the goals and cover points")
    args = parser.parse_args()

    problems = []
    notes = []
    if not args.merged.exists():
        print(f"{args.merged} is missing, so coverage cannot be checked")
        return 1
    points = read_points(args.merged)
    exclusions = read_exclusions(problems, notes)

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

    # EXCLUSIONS
    counted = {path for (path, line, column, kind, comment, span) in points if kind in ("line", "branch")}
    exclusion_report = [f"exclude {entry['file']} {compress(range(entry['first'], entry['last'] + 1))}, "
                        f"{entry['points']} point{'s' * (entry['points'] != 1)}" for entry in exclusions]
    exclusion_report += [f"moved {note}" for note in notes]
    for entry in exclusions:
        if not entry["points"]:
            problems.append(f"exclusions.txt:{entry['line']}: matches no coverage point"
                            + ("" if entry["file"] in counted else f", and {entry['file']} has none in the merge"))
    if args.exclusions_only:
        return finish(exclusion_report, problems, args.report)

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
    return finish(report + [""] + exclusion_report, problems, args.report)


def finish(report, problems, path):
    text = "\n".join(report + [""] + problems) + "\n"
    print(text, end="")
    if path:
        path.write_text(text)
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
