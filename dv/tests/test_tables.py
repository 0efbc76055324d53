import re
import subprocess
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrBCH import nrBCH
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

REPO = Path(__file__).resolve().parents[2]
PACKAGE = REPO / "rtl" / "kal_tables_pkg.sv"
GENERATOR = REPO / "rtl" / "gen_kal_tables.py"

GOLD_NC = 1600
GOLD_W = 31
GOLD_OFFSETS = [v * 864 for v in range(8)] + [v * 29 for v in range(4)] + [v * 26 for v in range(4)]


# PACKAGE PARSER


def parse_package(text):
    """Integer parameters and packed tables of the package, tables as lists indexed from 0."""
    integers = {}
    for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", text):
        integers[name] = int(value)

    def dimension(expression):
        name, minus_one = re.fullmatch(r"(\w+)(-1)?", expression).groups()
        size = integers[name] if name in integers else int(name)
        return size if minus_one else size + 1

    tables = {}
    pattern = r"localparam logic ((?:\[[^\]]+:0\])+) (\w+) = (\{[^;]*\}|[0-9]+'[hd][0-9a-fA-F]+);"
    for ranges, name, body in re.findall(pattern, text):
        dims = [dimension(r) for r in re.findall(r"\[([^:\]]+):0\]", ranges)]
        element_width = dims[-1]
        literals = re.findall(r"(\d+)'([hd])([0-9a-fA-F]+)", body)
        assert all(int(width) == element_width for width, _, _ in literals), f"{name}: literal width"
        values = [int(digits, 16 if base == "h" else 10) for _, base, digits in literals]
        count = int(np.prod(dims[:-1])) if len(dims) > 1 else 1
        assert len(values) == count, f"{name}: {len(values)} literals for {count} entries"
        values.reverse()  # a concatenation lists the highest index first
        assert all(v < (1 << element_width) for v in values), f"{name}: value too wide"
        tables[name] = values if len(dims) > 1 else values[0]
    return integers, tables


@pytest.fixture(scope="module")
def package():
    return parse_package(PACKAGE.read_text())


def test_package_is_fresh_generator_output():
    fresh = subprocess.run([sys.executable, str(GENERATOR), "--stdout"], capture_output=True, text=True,
                           check=True).stdout
    assert PACKAGE.read_text() == fresh, "rtl/kal_tables_pkg.sv differs from a fresh run of rtl/gen_kal_tables.py"


def test_first_line_names_generator():
    first = PACKAGE.read_text().splitlines()[0]
    assert "gen_kal_tables.py" in first and "not to be edited" in first


# POLAR CONSTRUCTION, PEER py3gpp


def test_reliability_sequence(package):
    """Peer: py3gpp helper.frozen_pos_table, and the information sets of generate_5g_ranking."""
    _, tables = package
    q = tables["RELIABILITY_Q"]
    assert len(q) == 1024
    for i, expected in enumerate(frozen_pos_table):
        assert q[i] == int(expected), f"Q_{i}"

    for k, n in ((56, 512), (164, 512), (25, 32), (700, 1024)):
        ordered = [x for x in q if x < n]
        frozen, info = generate_5g_ranking(k, n)
        assert sorted(ordered[n - k:]) == list(info), f"information set K={k} N={n}"
        assert sorted(ordered[:n - k]) == list(frozen), f"frozen set K={k} N={n}"


def test_subblock_pattern(package):
    """Peer: py3gpp nrRateMatchPolar.subblock_interleaving, whose output at N=32 is u[P(n)]."""
    _, tables = package
    expected = subblock_interleaving(np.arange(32))
    assert len(tables["SUBBLOCK_P"]) == 32
    for n in range(32):
        assert tables["SUBBLOCK_P"][n] == int(expected[n]), f"P({n})"


def test_crc_interleaver(package):
    """Peer: py3gpp helper.polar_precode_interleave(164)."""
    _, tables = package
    expected = polar_precode_interleave(164)
    assert len(tables["CRC_IL_PI_MAX"]) == 164
    for m in range(164):
        assert tables["CRC_IL_PI_MAX"][m] == int(expected[m]), f"PI_IL_MAX({m})"


# CRC, PEER py3gpp nrCRCEncode


def crc_of(bits, poly):
    out = nrCRCEncode(np.array(bits, dtype=int), poly)[len(bits):, 0]
    return [int(b) for b in out]


def test_crc24c_rows(package):
    """Peer: py3gpp nrCRCEncode with "24C" on unit vectors, a_i = 1 giving ROW(A - 1 - i)."""
    _, tables = package
    rows = tables["CRC24C_ROW"]
    payload_bits = 164
    assert len(rows) == 164
    for d in range(164):
        bits = [0] * payload_bits
        bits[payload_bits - 1 - d] = 1
        crc = crc_of(bits, "24C")
        for k in range(24):
            assert (rows[d] >> (23 - k)) & 1 == crc[k], f"ROW({d}) CRC bit {k}"


@pytest.mark.parametrize("name, poly, width", [("CRC24C_POLY", "24C", 24), ("CRC11_POLY", "11", 11),
                                               ("CRC6_POLY", "6", 6)])
def test_crc_polynomials(package, name, poly, width):
    """Peer: py3gpp nrCRCEncode of a single 1, whose CRC is x^L mod g, the polynomial without its leading term."""
    _, tables = package
    crc = crc_of([1], poly)
    expected = sum(bit << (width - 1 - k) for k, bit in enumerate(crc))
    assert tables[name] == expected


# GOLD SEQUENCE, PEERS py3gpp nrPRBS AND A BIT-BY-BIT LFSR


def lfsr_states(start, taps, steps):
    """x(n + 31) = XOR of x(n + tap), run bit by bit, state bit i = x(n + i)."""
    x = [(start >> i) & 1 for i in range(GOLD_W)]
    for n in range(steps):
        x.append(sum(x[n + t] for t in taps) & 1)
    return x


def test_gold_offsets(package):
    """Peer: the offsets v x 864, v x 29 and v x 26 written out here."""
    _, tables = package
    assert tables["GOLD_OFFSET"] == GOLD_OFFSETS


def test_gold_states_against_lfsr(package):
    """Peer: a direct run of x1 and x2 of TS 38.211 clause 5.2.1 from every unit start state."""
    _, tables = package
    steps = GOLD_NC + max(GOLD_OFFSETS)
    x1 = lfsr_states(1, [0, 3], steps)
    x2_columns = [lfsr_states(1 << j, [0, 1, 2, 3], steps) for j in range(GOLD_W)]
    for o, offset in enumerate(GOLD_OFFSETS):
        n = GOLD_NC + offset
        x1_state = sum(x1[n + i] << i for i in range(GOLD_W))
        assert tables["GOLD_X1_STATE"][o] == x1_state, f"x1 state, index {o}"
        for i in range(GOLD_W):
            row = sum(x2_columns[j][n + i] << j for j in range(GOLD_W))
            assert tables["GOLD_X2_JUMP"][o * GOLD_W + i] == row, f"x2 jump, index {o} row {i}"


def test_gold_sequence_against_py3gpp(package):
    """Peer: py3gpp nrPRBS. c_init = 0 gives the x1 part, c_init = 2^j adds column j of the x2 jump."""
    _, tables = package
    length = max(GOLD_OFFSETS) + GOLD_W
    base = nrPRBS(0, length).astype(int)
    columns = [nrPRBS(1 << j, length).astype(int) ^ base for j in range(GOLD_W)]
    for o, offset in enumerate(GOLD_OFFSETS):
        x1_state = tables["GOLD_X1_STATE"][o]
        for i in range(GOLD_W):
            # x2 is all zero for c_init = 0, so c(offset + i) is x1 alone.
            assert (x1_state >> i) & 1 == base[offset + i], f"x1 bit {i}, index {o}"
            row = tables["GOLD_X2_JUMP"][o * GOLD_W + i]
            for j in range(GOLD_W):
                assert (row >> j) & 1 == columns[j][offset + i], f"x2 jump, index {o} row {i} column {j}"


# PBCH PAYLOAD INTERLEAVER, PEER py3gpp nrBCH


def test_pbch_payload_pattern(package):
    """Peer: the G table held as a constant inside py3gpp nrBCH (read from its code object)."""
    _, tables = package
    candidates = [c for c in nrBCH.__code__.co_consts
                  if isinstance(c, tuple) and len(c) == 32 and sorted(c) == list(range(32))]
    assert len(candidates) == 1, "py3gpp nrBCH no longer holds the G table as one constant"
    expected = candidates[0]
    for j in range(32):
        assert tables["PBCH_PAYLOAD_G"][j] == expected[j], f"G({j})"


# NORMALIZATION RECIPROCALS, PEER EXACT FRACTIONS


def test_reciprocals(package):
    """Peer: round(2^21 / (129 + 2f)) with half up, in exact fractions."""
    _, tables = package
    recip = tables["RECIP"]
    assert len(recip) == 64
    for f in range(64):
        exact = Fraction(1 << 21, 129 + 2 * f)
        expected = int(exact + Fraction(1, 2))
        assert recip[f] == expected, f"RECIP[{f}]"
    assert recip[0] == 16257 and recip[63] == 8224
