import re
import sys
from pathlib import Path

IMPLICATION = re.compile(r"^(\s*)assert property \(@\((posedge \w+)\) (.+) \|-> (.+)\);$")
SIMPLE = re.compile(r"^(\s*)assert property \(@\((posedge \w+)\) (.+)\);$")


def convert(line):
    if match := IMPLICATION.match(line):
        indent, event, condition, check = match.groups()
        return f"{indent}always @({event}) if ({condition}) assert ({check});"
    if match := SIMPLE.match(line):
        indent, event, check = match.groups()
        return f"{indent}always @({event}) assert ({check});"
    if "assert property" in line:
        raise SystemExit(f"cannot rewrite for Icarus: {line.strip()}")
    return line


def convert_models(out_dir, *models):
    """Writes each model with its assertions rewritten into out_dir, and returns the written paths."""
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    written = []
    for model in map(Path, models):
        lines = [convert(line) for line in model.read_text().splitlines()]
        (out / model.name).write_text("\n".join(lines) + "\n")
        written.append(out / model.name)
    return written


if __name__ == "__main__":
    convert_models(*sys.argv[1:])
