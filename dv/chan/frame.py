import numpy as np

SF_LEN = 65536
HDR_LEN = 128
PILOT_PERIOD = 64
SEEDS = (0x6E01, 0x5EED)
LFSR_MASK = 0x7FFF


def symbol_class():
    s = np.arange(SF_LEN)
    header = s < HDR_LEN
    pilot = (s >= HDR_LEN) & (s % PILOT_PERIOD == PILOT_PERIOD - 1)
    payload = ~(header | pilot)
    return header, pilot, payload


HEADER_MASK, PILOT_MASK, PAYLOAD_MASK = symbol_class()
KNOWN_MASK = HEADER_MASK | PILOT_MASK
PAYLOAD_INDEX = np.flatnonzero(PAYLOAD_MASK)
PAYLOAD_PER_SF = PAYLOAD_INDEX.size
KNOWN_PER_SF = int(KNOWN_MASK.sum())


def lfsr_bits(seed, count):
    state = seed & LFSR_MASK
    bits = np.empty(count, dtype=np.uint8)
    for i in range(count):
        bits[i] = (state >> 14) & 1
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) & LFSR_MASK) | feedback
    return bits


def known_bits(pol):
    """Bits (b0, b1) of the header and pilot symbols of one polarization, in s order."""
    bits = lfsr_bits(SEEDS[pol], 2 * KNOWN_PER_SF)
    return bits[0::2], bits[1::2]


def map_qpsk(b0, b1):
    return ((1 - 2 * b0.astype(np.float64)) + 1j * (1 - 2 * b1.astype(np.float64))) / np.sqrt(2)


def superframe_symbols(payload_b0, payload_b1, pol):
    """Unit-power symbols of whole superframes. Payload arrays are (superframes, 64386)."""
    count = payload_b0.shape[0]
    b0 = np.zeros((count, SF_LEN), dtype=np.uint8)
    b1 = np.zeros((count, SF_LEN), dtype=np.uint8)
    k0, k1 = known_bits(pol)
    b0[:, KNOWN_MASK] = k0
    b1[:, KNOWN_MASK] = k1
    b0[:, PAYLOAD_MASK] = payload_b0
    b1[:, PAYLOAD_MASK] = payload_b1
    return map_qpsk(b0, b1).reshape(-1), b0.reshape(-1), b1.reshape(-1)


def pilot_interval(s):
    """Index of the pilot interval holding superframe symbol s, -1 in the header."""
    s = np.asarray(s)
    return np.where(s < HDR_LEN, -1, (s - HDR_LEN) // PILOT_PERIOD)
