import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "include" / "kal_regs.h"
REGS_PKG = REPO / "rtl" / "kal_regs_pkg.sv"
PKG = REPO / "rtl" / "kal_pkg.sv"
INTERFACE = REPO / "doc" / "interface.rst"

# Header masks of whole registers and the package widths that set them
REGISTER_MASKS = {
    "TICKS_MASK": lambda p: (1 << p["TICKS_W"]) - 1,
    "METRIC_THR_MASK": lambda p: (1 << p["METRIC_FIELD_W"]) - 1,
    "ERASE_THR_MASK": lambda p: (1 << p["ERASE_THR_W"]) - 1,
    "NORM_TARGET_MASK": lambda p: (1 << p["NORM_TARGET_W"]) - 1,
    "SHADOW_MARGIN_MASK": lambda p: (1 << p["SHADOW_MARGIN_W"]) - 1,
    "SIZE_MASK": lambda p: (1 << p["SIZE_W"]) - 1,
    "INDEX_MASK": lambda p: (1 << p["RING_IDX_W"]) - 1,
    "BASE_LO_MASK": lambda p: (0xFFFFFFFF << p["BASE_LSB"]) & 0xFFFFFFFF,
    "ADDR_HI_MASK": lambda p: (1 << p["ADDR_HI_W"]) - 1,
    "ERR_COUNT_MASK": lambda p: (1 << p["ERR_COUNT_W"]) - 1,
    "CYCLES16_MASK": lambda p: (1 << p["ATT_CYCLES_W"]) - 1,
    "IRQ_ALL": lambda p: p["IRQ_ALL"],
}
RESET_AND_RANGES = ["ID_VALUE", "VERSION_VALUE", "DEADLINE_TICKS_RESET", "WAIT_TICKS_RESET", "METRIC_THR_RESET",
                    "ERASE_THR_RESET", "NORM_TARGET_RESET", "SHADOW_MARGIN_RESET", "RING_SIZE_RESET", "RING_SIZE_MIN",
                    "RING_SIZE_MAX", "TICKS_MIN", "TICKS_MAX", "NORM_TARGET_MIN", "NORM_TARGET_MAX"]
COUNTER_CAUSES = {"FETCH": "FETCH_ERROR", "AXI": "AXI_ERROR", "RESULT": "RESULT_ERROR", "OVERFLOW": "OVERFLOW",
                  "WATCHDOG": "WATCHDOG", "MALFORMED": "MALFORMED", "STALE_SLOT": "STALE_SLOT",
                  "DEADLINE": "DEADLINE"}


# PARSERS


def sv_literal(match):
    base, digits = match.group(2).lower(), match.group(3).replace("_", "")
    return str(int(digits, {"h": 16, "d": 10, "b": 2, "o": 8}[base]))


def sv_expression(text, known):
    text = re.sub(r"(\d*)'([hdbo])([0-9a-fA-F_]+)", sv_literal, text)
    text = re.sub(r"\b(\d[\d_]*)\b", lambda m: m.group(1).replace("_", ""), text)
    text = text.replace("/", "//")
    return eval(text, {"__builtins__": {}}, dict(known))


def parse_sv_package(path, known=None):
    """Localparams and enum members of a package, evaluated in order."""
    values = dict(known or {})
    source = re.sub(r"//[^\n]*", "", path.read_text())
    for statement in source.split(";"):
        param = re.search(r"localparam\s+(?:[\w\s]*?(?:\[[^\]]*\])?\s*)(\w+)\s*=\s*(.+)$", statement, re.S)
        if param:
            values[param.group(1)] = sv_expression(param.group(2).strip(), values)
            continue
        enum = re.search(r"typedef\s+enum[^{]*\{([^}]*)\}\s*(\w+)", statement, re.S)
        if enum:
            members = {}
            for item in enum.group(1).split(","):
                name, value = [part.strip() for part in item.split("=")]
                members[name] = sv_expression(value, values)
            values.update(members)
            values[f"enum:{enum.group(2)}"] = members
    return values


def parse_header(path):
    """Object-like macros of the header and the section each one sits in."""
    defines, sections = {}, {}
    section = None
    for line in path.read_text().splitlines():
        heading = re.match(r"/\*\s*([A-Z][A-Z ]+?)\s*\*/", line.strip())
        if heading:
            section = heading.group(1)
            continue
        macro = re.match(r"#define\s+(\w+)\s+(.+)$", line)
        if not macro or "(" in macro.group(1):
            continue
        name, text = macro.group(1), macro.group(2).split("/*")[0].strip()
        if name.endswith("_H"):
            continue
        text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)
        defines[name] = eval(text, {"__builtins__": {}}, dict(defines))
        sections[name] = section
    return defines, sections


def parse_interface_offsets(path):
    """Register names and single offsets from the register map table of the specification."""
    text = path.read_text()
    table = text[text.index(".. list-table:: Register map"):text.index("CTRL and STATUS")]
    rows = re.findall(r"\* - (0x[0-9A-Fa-f]{3})\s*\n\s*- (\w+)\s*\n", table)
    return {name: int(offset, 16) for offset, name in rows}


def parse_list_table(path, title):
    """Body rows of a list-table of the specification, each a list of its cells with their lines joined."""
    lines = path.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.strip() == f".. list-table:: {title}")
    rows = []
    for line in lines[start + 1:]:
        if line and not line[0].isspace():
            break
        text = line.strip()
        if text.startswith("* -"):
            rows.append([text[3:].strip()])
        elif text.startswith("-") and rows:
            rows[-1].append(text[1:].strip())
        elif text and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {text}"
    return rows[1:]


def parse_struct(path, name):
    """Member names of a struct of the header, in order."""
    body = re.search(rf"struct {name} \{{(.*?)\n\}};", path.read_text(), re.S).group(1)
    return re.findall(r"^\s*\w+\s+(\w+)(?:\[[^\]]*\])?;", body, re.M)


@pytest.fixture(scope="module")
def maps():
    pkg = parse_sv_package(PKG)
    regs = parse_sv_package(REGS_PKG, {k: v for k, v in pkg.items() if not k.startswith("enum:")})
    header, sections = parse_header(HEADER)
    return pkg, regs, header, sections


# CHECKS


def test_offsets_match(maps):
    _, regs, header, sections = maps
    rtl_offsets = {name[4:]: value for name, value in regs.items() if name.startswith("REG_") and
                   name not in ("REG_ADDR_W", "REG_DATA_W", "REG_STRB_W")}
    header_offsets = {name[4:]: value for name, value in header.items() if sections[name] == "REGISTER OFFSETS" and
                      name != "KAL_RING_STRIDE"}
    assert len(rtl_offsets) > 40
    assert set(rtl_offsets) == set(header_offsets), set(rtl_offsets) ^ set(header_offsets)
    for name, offset in rtl_offsets.items():
        assert header_offsets[name] == offset, f"{name}: header {header_offsets[name]:#x}, RTL {offset:#x}"
        assert offset % 4 == 0 and offset < 1 << regs["REG_ADDR_W"]
    assert len(set(rtl_offsets.values())) == len(rtl_offsets), "two registers share an offset"
    assert header["KAL_RING_STRIDE"] == regs["RING_STRIDE"]
    for name in ("BASE_LO", "BASE_HI", "SIZE", "PRODUCER", "CONSUMER"):
        assert rtl_offsets[f"LOW_{name}"] - rtl_offsets[f"HIGH_{name}"] == regs["RING_STRIDE"]


def test_offsets_match_specification(maps):
    _, regs, _, _ = maps
    documented = parse_interface_offsets(INTERFACE)
    assert len(documented) > 25
    for name, offset in documented.items():
        assert regs[f"REG_{name}"] == offset, f"{name}: RTL {regs[f'REG_{name}']:#x}, specification {offset:#x}"


def test_fields_match(maps):
    _, regs, header, _ = maps
    bits = {name[:-4]: value for name, value in regs.items() if name.endswith("_BIT")}
    assert len(bits) >= 21
    for name, position in bits.items():
        assert header[f"KAL_{name}"] == 1 << position, f"{name}: header {header[f'KAL_{name}']:#x}, bit {position}"

    fields = {name[:-4] for name in regs if name.endswith("_LSB") and f"{name[:-4]}_W" in regs}
    assert len(fields) >= 7
    for name in fields:
        lsb, width = regs[f"{name}_LSB"], regs[f"{name}_W"]
        assert header[f"KAL_{name}_SHIFT"] == lsb, name
        assert header[f"KAL_{name}_MASK"] == ((1 << width) - 1) << lsb, name

    for name, mask in REGISTER_MASKS.items():
        assert header[f"KAL_{name}"] == mask(regs), name
    for name in RESET_AND_RANGES:
        assert header[f"KAL_{name}"] == regs[name], f"{name}: header {header[f'KAL_{name}']}, RTL {regs[name]}"


def test_counters_follow_causes(maps):
    _, regs, header, _ = maps
    for counter, cause in COUNTER_CAUSES.items():
        bit = regs[f"IRQ_{cause}_BIT"]
        expected = regs["REG_ERR_COUNT_FETCH"] + 4 * (bit - regs["ERR_FIRST_CAUSE"])
        assert regs[f"REG_ERR_COUNT_{counter}"] == expected, counter
        assert header[f"KAL_ERR_COUNT_{counter}"] == header["KAL_ERR_COUNT_FETCH"] + 4 * (bit - 2), counter
    assert regs["ERR_COUNTERS"] == len(COUNTER_CAUSES)


def test_causes_match_specification(maps):
    _, regs, header, sections = maps
    rows = parse_list_table(INTERFACE, "Interrupt causes")
    assert [int(row[0]) for row in rows] == list(range(regs["IRQ_CAUSES"]))
    named = {row[1]: int(row[0]) for row in rows if row[1]}
    reserved = [int(row[0]) for row in rows if not row[1]]
    assert len(named) >= 11 and reserved, "the cause table has no reserved bit to check"
    for name, bit in named.items():
        assert regs[f"IRQ_{name}_BIT"] == bit, f"{name}: RTL bit {regs[f'IRQ_{name}_BIT']}, specification {bit}"
        assert header[f"KAL_IRQ_{name}"] == 1 << bit, f"{name}: header {header[f'KAL_IRQ_{name}']:#x}, bit {bit}"
    header_causes = {n[8:] for n in header if n.startswith("KAL_IRQ_") and n != "KAL_IRQ_ALL" and
                     sections[n] == "FIELDS"}
    rtl_causes = {n[4:-4] for n in regs if n.startswith("IRQ_") and n.endswith("_BIT")}
    assert header_causes == set(named), header_causes ^ set(named)
    assert rtl_causes == set(named), rtl_causes ^ set(named)
    cause_mask = sum(1 << bit for bit in named.values())
    assert header["KAL_IRQ_ALL"] == cause_mask, f"header IRQ_ALL {header['KAL_IRQ_ALL']:#x}, causes {cause_mask:#x}"
    assert regs["IRQ_ALL"] == cause_mask, f"RTL IRQ_ALL {regs['IRQ_ALL']:#x}, causes {cause_mask:#x}"

    counters = {row[1]: int(row[2], 16) for row in rows if row[2]}
    assert all(name in named for name in counters)
    counter_names = {cause: counter for counter, cause in COUNTER_CAUSES.items()}
    assert set(counters) == set(counter_names), set(counters) ^ set(counter_names)
    for cause, offset in counters.items():
        name = f"ERR_COUNT_{counter_names[cause]}"
        assert header[f"KAL_{name}"] == offset, f"{name}: header {header[f'KAL_{name}']:#x}, specification {offset:#x}"
        assert regs[f"REG_{name}"] == offset, f"{name}: RTL {regs[f'REG_{name}']:#x}, specification {offset:#x}"
    header_offsets = {value for n, value in header.items() if sections[n] == "REGISTER OFFSETS"}
    rtl_offsets = {value for n, value in regs.items() if n.startswith("REG_") and n not in
                   ("REG_ADDR_W", "REG_DATA_W", "REG_STRB_W")}
    for bit in reserved:
        offset = header["KAL_ERR_COUNT_FETCH"] + 4 * (bit - 2)
        if bit >= 2:
            assert offset not in header_offsets, f"reserved bit {bit}: header names offset {offset:#x}"
            assert offset not in rtl_offsets, f"reserved bit {bit}: RTL names offset {offset:#x}"


def test_status_codes_match_specification(maps):
    pkg, _, header, sections = maps
    for title, enum, prefix in (("Job status", "job_status_e", "JOB_"), ("Attempt status", "att_status_e", "ATT_")):
        rows = parse_list_table(INTERFACE, title)
        named = {f"{prefix}{row[1]}": int(row[0]) for row in rows if row[1]}
        assert len(named) >= 5, title
        assert pkg[f"enum:{enum}"] == named, f"{title}: RTL {pkg[f'enum:{enum}']}, specification {named}"
        codes = {n[4:]: value for n, value in header.items() if sections[n] == "MODES AND STATUS CODES" and
                 n.startswith(f"KAL_{prefix}") and n != "KAL_ATT_STATUS_COUNT"}
        assert codes == named, f"{title}: header {codes}, specification {named}"
        for row in rows:
            if not row[1]:
                assert int(row[0]) not in codes.values(), f"{title}: reserved code {row[0]} is named in the header"
    assert header["KAL_ATT_STATUS_COUNT"] == len(parse_list_table(INTERFACE, "Attempt status"))


def test_result_header_matches_specification(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to lay out the header's result header"
    members = parse_struct(HEADER, "kal_result_header")
    lines = "".join(f'  printf("{m} %zu %zu\\n", offsetof(struct kal_result_header, {m}), '
                    f'sizeof(((struct kal_result_header *)0)->{m}));\n' for m in members)
    source = tmp_path / "layout.c"
    source.write_text('#include <stdio.h>\n#include "kal_regs.h"\nint main(void) {\n' + lines +
                      '  printf("size %zu 0\\n", sizeof(struct kal_result_header));\n  return 0;\n}\n')
    subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", f"-I{HEADER.parent}", str(source), "-o",
                    str(tmp_path / "layout")], check=True)
    output = subprocess.run([str(tmp_path / "layout")], capture_output=True, text=True, check=True).stdout
    layout = {name: (int(offset), int(size)) for name, offset, size in (line.split() for line in output.splitlines())}

    rows = parse_list_table(INTERFACE, "Result header")
    specified = [None] * sum(int(row[1]) for row in rows)
    for offset, size, field, _ in rows:
        for byte in range(int(offset), int(offset) + int(size)):
            assert specified[byte] is None, f"byte {byte} is in two fields of the specification"
            specified[byte] = re.sub(r"\[.*\]", "", field).lower() or None
    assert len(specified) == 32
    assert {"blocks", "k", "e", "n"} <= set(specified)
    assert layout.pop("size")[0] == len(specified)
    placed = [None] * len(specified)
    for name, (offset, size) in layout.items():
        for byte in range(offset, offset + size):
            placed[byte] = name
    for byte, (want, got) in enumerate(zip(specified, placed)):
        if want:
            assert got == want, f"byte {byte}: header member {got}, specification field {want.upper()}"
        else:
            assert got and got.startswith("reserved"), f"byte {byte}: header member {got} in a reserved byte"
    assert {name for name in members if not name.startswith("reserved")} == set(specified) - {None}


def test_codes_match(maps):
    pkg, regs, header, sections = maps
    checked = 0
    for enum, prefix in (("job_mode_e", "MODE_"), ("job_status_e", "JOB_"), ("att_status_e", "ATT_")):
        members = pkg[f"enum:{enum}"]
        for name, value in members.items():
            assert header[f"KAL_{name}"] == value, f"{name}: header {header[f'KAL_{name}']}, RTL {value}"
            checked += 1
        extra = {n for n in header if sections[n] == "MODES AND STATUS CODES" and n.startswith(f"KAL_{prefix}") and
                 n[4:] not in members}
        assert extra <= {"KAL_ATT_STATUS_COUNT"}, f"header codes missing in the RTL: {extra}"
    assert header["KAL_ATT_STATUS_COUNT"] == len(pkg["enum:att_status_e"])
    for name, value in pkg["enum:bank_state_e"].items():
        assert header[f"KAL_{name}"] == value, name
        checked += 1
    assert checked == 3 + 5 + 11 + 4
    assert header["KAL_CAND_MAX"] == pkg["CAND_MAX"]
    assert header["KAL_RNTI_MAX"] == pkg["RNTI_MAX"]
    assert header["KAL_SCRAMBLE_IDS"] == pkg["SCRAMBLE_IDS"]


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check the header's static assertions"
    source = tmp_path / "check.c"
    source.write_text('#include "kal_regs.h"\nint main(void) { return 0; }\n')
    subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror", "-pedantic", f"-I{HEADER.parent}", "-c",
                    str(source), "-o", str(tmp_path / "check.o")], check=True)
