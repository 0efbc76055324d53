import numpy as np

POLYS = {
    "6": (6, (6, 5, 0)),
    "11": (11, (11, 10, 9, 5, 0)),
    "24C": (24, (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0)),
}


def poly_value(name):
    length, taps = POLYS[name]
    return length, sum(1 << t for t in taps)


def crc_register(bits, name):
    length, poly = poly_value(name)
    reg = 0
    for bit in bits:
        reg <<= 1
        if ((reg >> length) & 1) ^ int(bit):
            reg ^= poly
        reg &= (1 << (length + 1)) - 1
        reg &= ~(1 << length)
    return reg


def crc_bits(bits, name):
    length, _ = POLYS[name]
    reg = crc_register(bits, name)
    return np.array([(reg >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.int64)


def crc24c_row(degree):
    """x^(degree + 24) mod g_CRC24C as a 24-bit value, bit b holding x^b."""
    _, poly = poly_value("24C")
    reg = 1
    for _ in range(degree + 24):
        reg <<= 1
        if reg >> 24:
            reg ^= poly
    return reg


def rnti_bits(rnti):
    return np.array([(rnti >> (15 - i)) & 1 for i in range(16)], dtype=np.int64)


def dci_crc_attach(payload, rnti):
    """c = a followed by CRC-24C over 24 ones and a, RNTI on the last 16 CRC bits."""
    payload = np.asarray(payload, dtype=np.int64)
    parity = crc_bits(np.concatenate([np.ones(24, dtype=np.int64), payload]), "24C")
    parity[8:] ^= rnti_bits(rnti)
    return np.concatenate([payload, parity])


def pbch_crc_attach(payload):
    payload = np.asarray(payload, dtype=np.int64)
    return np.concatenate([payload, crc_bits(payload, "24C")])


def uci_crc_attach(payload):
    payload = np.asarray(payload, dtype=np.int64)
    name = "6" if len(payload) <= 19 else "11"
    return np.concatenate([payload, crc_bits(payload, name)])


def syndrome_seed(a, ones_prefix):
    seed = 0
    if ones_prefix:
        for degree in range(a, a + 24):
            seed ^= crc24c_row(degree)
    return seed
