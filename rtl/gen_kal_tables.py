#!/usr/bin/env python3
"""Write rtl/kal_tables_pkg.sv, the constant tables of 3GPP TS 38.212 and TS 38.211."""

import argparse
import sys
from pathlib import Path

import numpy as np

# TS 38.212 TABLE 5.3.1.2-1, Q_0 .. Q_1023 IN INCREASING RELIABILITY
RELIABILITY = [
    0, 1, 2, 4, 8, 16, 32, 3, 5, 64, 9, 6, 17, 10, 18, 128,
    12, 33, 65, 20, 256, 34, 24, 36, 7, 129, 66, 512, 11, 40, 68, 130,
    19, 13, 48, 14, 72, 257, 21, 132, 35, 258, 26, 513, 80, 37, 25, 22,
    136, 260, 264, 38, 514, 96, 67, 41, 144, 28, 69, 42, 516, 49, 74, 272,
    160, 520, 288, 528, 192, 544, 70, 44, 131, 81, 50, 73, 15, 320, 133, 52,
    23, 134, 384, 76, 137, 82, 56, 27, 97, 39, 259, 84, 138, 145, 261, 29,
    43, 98, 515, 88, 140, 30, 146, 71, 262, 265, 161, 576, 45, 100, 640, 51,
    148, 46, 75, 266, 273, 517, 104, 162, 53, 193, 152, 77, 164, 768, 268, 274,
    518, 54, 83, 57, 521, 112, 135, 78, 289, 194, 85, 276, 522, 58, 168, 139,
    99, 86, 60, 280, 89, 290, 529, 524, 196, 141, 101, 147, 176, 142, 530, 321,
    31, 200, 90, 545, 292, 322, 532, 263, 149, 102, 105, 304, 296, 163, 92, 47,
    267, 385, 546, 324, 208, 386, 150, 153, 165, 106, 55, 328, 536, 577, 548, 113,
    154, 79, 269, 108, 578, 224, 166, 519, 552, 195, 270, 641, 523, 275, 580, 291,
    59, 169, 560, 114, 277, 156, 87, 197, 116, 170, 61, 531, 525, 642, 281, 278,
    526, 177, 293, 388, 91, 584, 769, 198, 172, 120, 201, 336, 62, 282, 143, 103,
    178, 294, 93, 644, 202, 592, 323, 392, 297, 770, 107, 180, 151, 209, 284, 648,
    94, 204, 298, 400, 608, 352, 325, 533, 155, 210, 305, 547, 300, 109, 184, 534,
    537, 115, 167, 225, 326, 306, 772, 157, 656, 329, 110, 117, 212, 171, 776, 330,
    226, 549, 538, 387, 308, 216, 416, 271, 279, 158, 337, 550, 672, 118, 332, 579,
    540, 389, 173, 121, 553, 199, 784, 179, 228, 338, 312, 704, 390, 174, 554, 581,
    393, 283, 122, 448, 353, 561, 203, 63, 340, 394, 527, 582, 556, 181, 295, 285,
    232, 124, 205, 182, 643, 562, 286, 585, 299, 354, 211, 401, 185, 396, 344, 586,
    645, 593, 535, 240, 206, 95, 327, 564, 800, 402, 356, 307, 301, 417, 213, 568,
    832, 588, 186, 646, 404, 227, 896, 594, 418, 302, 649, 771, 360, 539, 111, 331,
    214, 309, 188, 449, 217, 408, 609, 596, 551, 650, 229, 159, 420, 310, 541, 773,
    610, 657, 333, 119, 600, 339, 218, 368, 652, 230, 391, 313, 450, 542, 334, 233,
    555, 774, 175, 123, 658, 612, 341, 777, 220, 314, 424, 395, 673, 583, 355, 287,
    183, 234, 125, 557, 660, 616, 342, 316, 241, 778, 563, 345, 452, 397, 403, 207,
    674, 558, 785, 432, 357, 187, 236, 664, 624, 587, 780, 705, 126, 242, 565, 398,
    346, 456, 358, 405, 303, 569, 244, 595, 189, 566, 676, 361, 706, 589, 215, 786,
    647, 348, 419, 406, 464, 680, 801, 362, 590, 409, 570, 788, 597, 572, 219, 311,
    708, 598, 601, 651, 421, 792, 802, 611, 602, 410, 231, 688, 653, 248, 369, 190,
    364, 654, 659, 335, 480, 315, 221, 370, 613, 422, 425, 451, 614, 543, 235, 412,
    343, 372, 775, 317, 222, 426, 453, 237, 559, 833, 804, 712, 834, 661, 808, 779,
    617, 604, 433, 720, 816, 836, 347, 897, 243, 662, 454, 318, 675, 618, 898, 781,
    376, 428, 665, 736, 567, 840, 625, 238, 359, 457, 399, 787, 591, 678, 434, 677,
    349, 245, 458, 666, 620, 363, 127, 191, 782, 407, 436, 626, 571, 465, 681, 246,
    707, 350, 599, 668, 790, 460, 249, 682, 573, 411, 803, 789, 709, 365, 440, 628,
    689, 374, 423, 466, 793, 250, 371, 481, 574, 413, 603, 366, 468, 655, 900, 805,
    615, 684, 710, 429, 794, 252, 373, 605, 848, 690, 713, 632, 482, 806, 427, 904,
    414, 223, 663, 692, 835, 619, 472, 455, 796, 809, 714, 721, 837, 716, 864, 810,
    606, 912, 722, 696, 377, 435, 817, 319, 621, 812, 484, 430, 838, 667, 488, 239,
    378, 459, 622, 627, 437, 380, 818, 461, 496, 669, 679, 724, 841, 629, 351, 467,
    438, 737, 251, 462, 442, 441, 469, 247, 683, 842, 738, 899, 670, 783, 849, 820,
    728, 928, 791, 367, 901, 630, 685, 844, 633, 711, 253, 691, 824, 902, 686, 740,
    850, 375, 444, 470, 483, 415, 485, 905, 795, 473, 634, 744, 852, 960, 865, 693,
    797, 906, 715, 807, 474, 636, 694, 254, 717, 575, 913, 798, 811, 379, 697, 431,
    607, 489, 866, 723, 486, 908, 718, 813, 476, 856, 839, 725, 698, 914, 752, 868,
    819, 814, 439, 929, 490, 623, 671, 739, 916, 463, 843, 381, 497, 930, 821, 726,
    961, 872, 492, 631, 729, 700, 443, 741, 845, 920, 382, 822, 851, 730, 498, 880,
    742, 445, 471, 635, 932, 687, 903, 825, 500, 846, 745, 826, 732, 446, 962, 936,
    475, 853, 867, 637, 907, 487, 695, 746, 828, 753, 854, 857, 504, 799, 255, 964,
    909, 719, 477, 915, 638, 748, 944, 869, 491, 699, 754, 858, 478, 968, 383, 910,
    815, 976, 870, 917, 727, 493, 873, 701, 931, 756, 860, 499, 731, 823, 922, 874,
    918, 502, 933, 743, 760, 881, 494, 702, 921, 501, 876, 847, 992, 447, 733, 827,
    934, 882, 937, 963, 747, 505, 855, 924, 734, 829, 965, 938, 884, 506, 749, 945,
    966, 755, 859, 940, 830, 911, 871, 639, 888, 479, 946, 750, 969, 508, 861, 757,
    970, 919, 875, 862, 758, 948, 977, 923, 972, 761, 877, 952, 495, 703, 935, 978,
    883, 762, 503, 925, 878, 735, 993, 885, 939, 994, 980, 926, 764, 941, 967, 886,
    831, 947, 507, 889, 984, 751, 942, 996, 971, 890, 509, 949, 973, 1000, 892, 950,
    863, 759, 1008, 510, 979, 953, 763, 974, 954, 879, 981, 982, 927, 995, 765, 956,
    887, 985, 997, 986, 943, 891, 998, 766, 511, 988, 1001, 951, 1002, 893, 975, 894,
    1009, 955, 1004, 1010, 957, 983, 958, 987, 1012, 999, 1016, 767, 989, 1003, 990, 1005,
    959, 1011, 1013, 895, 1006, 1014, 1017, 1018, 991, 1020, 1007, 1015, 1019, 1021, 1022, 1023,
]

# TS 38.212 TABLE 5.3.1.1-1, PI_IL_MAX(0) .. PI_IL_MAX(163)
CRC_INTERLEAVER = [
    0, 2, 4, 7, 9, 14, 19, 20, 24, 25, 26, 28, 31, 34, 42, 45,
    49, 50, 51, 53, 54, 56, 58, 59, 61, 62, 65, 66, 67, 69, 70, 71,
    72, 76, 77, 81, 82, 83, 87, 88, 89, 91, 93, 95, 98, 101, 104, 106,
    108, 110, 111, 113, 115, 118, 119, 120, 122, 123, 126, 127, 129, 132, 134, 138,
    139, 140, 1, 3, 5, 8, 10, 15, 21, 27, 29, 32, 35, 43, 46, 52,
    55, 57, 60, 63, 68, 73, 78, 84, 90, 92, 94, 96, 99, 102, 105, 107,
    109, 112, 114, 116, 121, 124, 128, 130, 133, 135, 141, 6, 11, 16, 22, 30,
    33, 36, 44, 47, 64, 74, 79, 85, 97, 100, 103, 117, 125, 131, 136, 142,
    12, 17, 23, 37, 48, 75, 80, 86, 137, 143, 13, 18, 38, 144, 39, 145,
    40, 146, 41, 147, 148, 149, 150, 151, 152, 153, 154, 155, 156, 157, 158, 159,
    160, 161, 162, 163,
]

# TS 38.212 TABLE 5.4.1.1-1, P(0) .. P(31)
SUBBLOCK_PATTERN = [
    0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31,
]

# TS 38.212 TABLE 7.1.1-1, G(0) .. G(31)
PBCH_PAYLOAD_PATTERN = [
    16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
    9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31,
]

# TS 38.212 CLAUSE 5.1 GENERATOR POLYNOMIALS, EXPONENTS
CRC24C_TERMS = [24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0]
CRC11_TERMS = [11, 10, 9, 5, 0]
CRC6_TERMS = [6, 5, 0]

CRC24_LEN = 24
CRC_ROWS = 164
GOLD_NC = 1600
GOLD_LEN = 31
PBCH_DESCRAMBLE_STEP = 864
PBCH_PAYLOAD_STEPS = (29, 26)  # A - 3 for L_max 4 or 8, A - 6 for L_max 64
RECIP_LEN = 64
RECIP_SHIFT = 21
RECIP_W = 15


def poly_low_bits(terms):
    """Polynomial without its leading term, bit i for x^i."""
    degree = max(terms)
    return sum(1 << t for t in terms if t != degree)


def crc24c_rows():
    """ROW(d) = x^(d + 24) mod g_CRC24C(x), bit 23 holding x^23."""
    poly = poly_low_bits(CRC24C_TERMS)
    top = 1 << (CRC24_LEN - 1)
    mask = (1 << CRC24_LEN) - 1
    rows = []
    state = poly  # x^24 mod g
    for _ in range(CRC_ROWS):
        rows.append(state)
        state = ((state << 1) & mask) ^ (poly if state & top else 0)
    return rows


def gold_offsets():
    offsets = [v * PBCH_DESCRAMBLE_STEP for v in range(8)]
    for step in PBCH_PAYLOAD_STEPS:
        offsets += [v * step for v in range(4)]
    return offsets


def lfsr_step_matrix(taps):
    """One-step transition of the state (x(n), .., x(n+30)) over GF(2)."""
    step = np.zeros((GOLD_LEN, GOLD_LEN), dtype=np.uint8)
    for i in range(GOLD_LEN - 1):
        step[i, i + 1] = 1
    for tap in taps:
        step[GOLD_LEN - 1, tap] = 1
    return step


def matrix_power(matrix, exponent):
    result = np.eye(GOLD_LEN, dtype=np.uint8)
    base = matrix.copy()
    while exponent:
        if exponent & 1:
            result = (result.astype(np.int64) @ base) % 2
        base = (base.astype(np.int64) @ base) % 2
        exponent >>= 1
    return result.astype(np.uint8)


def bits_to_int(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


def gold_tables():
    """x1 state words and x2 jump rows at n = Nc + offset, bit i of a state is x(n + i)."""
    x1_step = lfsr_step_matrix([0, 3])
    x2_step = lfsr_step_matrix([0, 1, 2, 3])
    x1_init = np.zeros(GOLD_LEN, dtype=np.uint8)
    x1_init[0] = 1
    x1_states = []
    x2_jumps = []
    for offset in gold_offsets():
        x1_state = (matrix_power(x1_step, GOLD_NC + offset).astype(np.int64) @ x1_init) % 2
        x1_states.append(bits_to_int(x1_state))
        jump = matrix_power(x2_step, GOLD_NC + offset)
        x2_jumps.append([bits_to_int(jump[i]) for i in range(GOLD_LEN)])
    return x1_states, x2_jumps


def reciprocals():
    """round(2^21 / (129 + 2f)), half up."""
    return [((1 << (RECIP_SHIFT + 1)) + divisor) // (2 * divisor) for divisor in (129 + 2 * f for f in range(RECIP_LEN))]


def table_data():
    x1_states, x2_jumps = gold_tables()
    return {
        "RELIABILITY_Q": RELIABILITY,
        "SUBBLOCK_P": SUBBLOCK_PATTERN,
        "CRC_IL_PI_MAX": CRC_INTERLEAVER,
        "CRC24C_ROW": crc24c_rows(),
        "CRC24C_POLY": poly_low_bits(CRC24C_TERMS),
        "CRC11_POLY": poly_low_bits(CRC11_TERMS),
        "CRC6_POLY": poly_low_bits(CRC6_TERMS),
        "GOLD_OFFSET": gold_offsets(),
        "GOLD_X1_STATE": x1_states,
        "GOLD_X2_JUMP": x2_jumps,
        "PBCH_PAYLOAD_G": PBCH_PAYLOAD_PATTERN,
        "RECIP": reciprocals(),
    }


def check_tables(data):
    assert sorted(data["RELIABILITY_Q"]) == list(range(1024))
    assert sorted(data["CRC_IL_PI_MAX"]) == list(range(CRC_ROWS))
    assert sorted(data["SUBBLOCK_P"]) == list(range(32))
    assert sorted(data["PBCH_PAYLOAD_G"]) == list(range(32))
    assert data["RECIP"][0] == 16257 and data["RECIP"][-1] == 8224
    assert max(data["RECIP"]) < (1 << RECIP_W)


def literal(width, value, digits=None):
    if digits is None:
        return f"{width}'d{value}"
    return f"{width}'h{value:0{digits}x}"


def array_lines(values, width, per_line, hexadecimal=False):
    """Concatenation body, highest index first as SystemVerilog packs it."""
    digits = (width + 3) // 4 if hexadecimal else None
    items = [literal(width, v, digits) for v in reversed(values)]
    lines = []
    for start in range(0, len(items), per_line):
        chunk = ", ".join(items[start:start + per_line])
        last = start + per_line >= len(items)
        lines.append(f"    {chunk}{'' if last else ','}")
    return lines


def packed_param(name, dims, values, width, per_line, hexadecimal=False):
    ranges = "".join(f"[{d}-1:0]" for d in dims)
    lines = ["  // verilog_format: off", f"  localparam logic {ranges}[{width_name(name)}-1:0] {name} = {{"]
    lines += array_lines(values, width, per_line, hexadecimal)
    lines += ["  };", "  // verilog_format: on"]
    return lines


WIDTH_NAMES = {
    "RELIABILITY_Q": "RELIABILITY_W",
    "SUBBLOCK_P": "SUBBLOCK_W",
    "CRC_IL_PI_MAX": "CRC_IL_W",
    "CRC24C_ROW": "CRC24_W",
    "GOLD_X1_STATE": "GOLD_W",
    "GOLD_X2_JUMP": "GOLD_W",
    "GOLD_OFFSET": "GOLD_OFFSET_W",
    "PBCH_PAYLOAD_G": "PBCH_PAYLOAD_W",
    "RECIP": "RECIP_W",
}


def width_name(name):
    return WIDTH_NAMES[name]


def render(data):
    offsets = data["GOLD_OFFSET"]
    out = [
        "// Generated by rtl/gen_kal_tables.py from the 3GPP TS 38.212 and TS 38.211 tables, not to be edited by hand.",
        "package kal_tables_pkg;",
        "",
        "  // Every table lists its entries from the highest index down, as a concatenation packs them.",
        "",
        "  // POLAR CONSTRUCTION, TS 38.212 CLAUSE 5.3.1.2",
        "  localparam int unsigned RELIABILITY_LEN = 1024;",
        "  localparam int unsigned RELIABILITY_W = 10;",
        "",
        "  // Q_i at index i, Q_0 least reliable",
    ]
    out += packed_param("RELIABILITY_Q", ["RELIABILITY_LEN"], data["RELIABILITY_Q"], 10, 10)
    out += [
        "",
        "  // SUB-BLOCK INTERLEAVER, TS 38.212 CLAUSE 5.4.1.1",
        "  localparam int unsigned SUBBLOCK_LEN = 32;",
        "  localparam int unsigned SUBBLOCK_W = 5;",
    ]
    out += packed_param("SUBBLOCK_P", ["SUBBLOCK_LEN"], data["SUBBLOCK_P"], 5, 16)
    out += [
        "",
        "  // CRC INTERLEAVER, TS 38.212 CLAUSE 5.3.1.1",
        "  localparam int unsigned CRC_IL_LEN = 164;",
        "  localparam int unsigned CRC_IL_W = 8;",
    ]
    out += packed_param("CRC_IL_PI_MAX", ["CRC_IL_LEN"], data["CRC_IL_PI_MAX"], 8, 12)
    out += [
        "",
        "  // CRC POLYNOMIALS, TS 38.212 CLAUSE 5.1",
        "  localparam int unsigned CRC24_W = 24;",
        "  localparam int unsigned CRC11_W = 11;",
        "  localparam int unsigned CRC6_W = 6;",
        "",
        "  // Generator polynomials without their leading term, bit i for x^i",
        f"  localparam logic [CRC24_W-1:0] CRC24C_POLY = {literal(24, data['CRC24C_POLY'], 6)};",
        f"  localparam logic [CRC11_W-1:0] CRC11_POLY = {literal(11, data['CRC11_POLY'], 3)};",
        f"  localparam logic [CRC6_W-1:0] CRC6_POLY = {literal(6, data['CRC6_POLY'], 2)};",
        "",
        "  // CRC24C ROWS",
        "  localparam int unsigned CRC24C_ROWS = 164;",
        "",
        "  // ROW(d) = x^(d+24) mod g_CRC24C(x), bit 23 is the first CRC bit (k = 0)",
    ]
    out += packed_param("CRC24C_ROW", ["CRC24C_ROWS"], data["CRC24C_ROW"], 24, 8, hexadecimal=True)
    out += [
        "",
        "  // GOLD SEQUENCE, TS 38.211 CLAUSE 5.2.1",
        "  localparam int unsigned GOLD_W = 31;",
        "  localparam int unsigned GOLD_NC = 1600;",
        "  localparam int unsigned GOLD_OFFSETS = 16;",
        "  localparam int unsigned GOLD_OFFSET_W = 13;",
        "  localparam int unsigned GOLD_PBCH_DESCRAMBLE = 0;  // index v, offset v * 864, v = 0..7",
        "  localparam int unsigned GOLD_PBCH_PAYLOAD_M29 = 8;  // index 8 + v, offset v * 29, L_max 4 or 8",
        "  localparam int unsigned GOLD_PBCH_PAYLOAD_M26 = 12;  // index 12 + v, offset v * 26, L_max 64",
        "",
        "  // Index o starts the sequence at c(GOLD_OFFSET[o]), so the states below are taken at",
        "  // n = GOLD_NC + GOLD_OFFSET[o]. Bit i of a state is x(n + i).",
        "  // " + ", ".join(f"{i}: {offset}" for i, offset in enumerate(offsets[:8])),
        "  // " + ", ".join(f"{i + 8}: {offset}" for i, offset in enumerate(offsets[8:])),
    ]
    out += packed_param("GOLD_OFFSET", ["GOLD_OFFSETS"], offsets, 13, 8)
    out += ["", "  // x1 state at n, the x1 start is fixed by the standard"]
    out += packed_param("GOLD_X1_STATE", ["GOLD_OFFSETS"], data["GOLD_X1_STATE"], 31, 4, hexadecimal=True)
    out += [
        "",
        "  // x2 state at n from the start state c_init: x2(n + i) = ^(GOLD_X2_JUMP[o][i] & c_init)",
    ]
    flat = [row for rows in data["GOLD_X2_JUMP"] for row in rows]
    out += packed_param("GOLD_X2_JUMP", ["GOLD_OFFSETS", "GOLD_W"], flat, 31, 4, hexadecimal=True)
    out += [
        "",
        "  // PBCH PAYLOAD INTERLEAVER, TS 38.212 CLAUSE 7.1.1",
        "  localparam int unsigned PBCH_PAYLOAD_LEN = 32;",
        "  localparam int unsigned PBCH_PAYLOAD_W = 5;",
    ]
    out += packed_param("PBCH_PAYLOAD_G", ["PBCH_PAYLOAD_LEN"], data["PBCH_PAYLOAD_G"], 5, 16)
    out += [
        "",
        "  // NORMALIZATION RECIPROCALS",
        "  localparam int unsigned RECIP_LEN = 64;",
        "  localparam int unsigned RECIP_W = 15;",
        "",
        "  // RECIP[f] = round(2^21 / (129 + 2f)), half up",
    ]
    out += packed_param("RECIP", ["RECIP_LEN"], data["RECIP"], 15, 8)
    out += ["", "endpackage", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", type=Path, default=Path(__file__).with_name("kal_tables_pkg.sv"))
    parser.add_argument("--stdout", action="store_true", help="write to standard output")
    args = parser.parse_args()

    data = table_data()
    check_tables(data)
    text = render(data)
    if args.stdout:
        sys.stdout.write(text)
    else:
        args.output.write_text(text)


if __name__ == "__main__":
    main()
