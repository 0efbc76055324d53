from .construction import Code, build_code, select_log2_n, select_rm_mode, subblock_pattern
from .crc import crc_bits, dci_crc_attach, uci_crc_attach, crc24c_row
from .encoder import (polar_encode, rate_match, channel_interleave, encode_dci, encode_pbch_bits, encode_uci,
                      uci_layout, uci_code_blocks)
from .frontend import (gold_sequence, pdcch_c_init, port_saturate, cce_sums, candidate_readout, descramble,
                       rate_recover, nonzero_count)
from .scl import Attempt, Outcome, decode, STATUS
from .float_scl import float_scl_decode
