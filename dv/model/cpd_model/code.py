# ==============================================================================
# code.py : burst format, encoder chain and code tables
# ==============================================================================

import numpy as np

# ------------------------------------------------------------------------------
# Modes and sizes
# ------------------------------------------------------------------------------
CW_BITS        = 16800
ENGINES        = 16
SEG_BITS       = 1050
WIN_LEN        = 32
CRC_POLY       = 0x04C11DB7
CRC_INIT       = 0xFFFFFFFF
PN_INIT        = 0x7FFF
PI_A           = 11
PI_B           = 210
DEC_WORDS      = 175

PREAMBLE_SYMS  = 512
SYNC_SYMS      = 32
HEADER_BITS    = 16
HEADER_REPEAT  = 8
PAD_SYMS       = 8
FRAME_M        = 16
FRAME_SLOTS    = 20
HDR_ONE_SLOT   = 8

M_OF_CODE      = (16, 32, 64, 128)
K_OF_RATE      = (5566, 8366, 11166)
STEPS_OF_RATE  = tuple(k + 34 for k in K_OF_RATE)
OUTER_SEG      = tuple(s // ENGINES for s in STEPS_OF_RATE)
RATE_NAMES     = ("1/3", "1/2", "2/3")

SYNC_TABLE = (10, 15,  9,  3,  6,  2,  5,  9, 14, 15, 15, 12,  5,  4,  7, 13,
              11,  7, 14,  3, 11,  7, 12, 13,  4, 10,  5, 14, 15,  3,  9,  3)


def m_of(m_code):
    """PPM order M of an order code 0..3."""
    return M_OF_CODE[m_code]


def bits_per_symbol(m_code):
    """log2(M) of an order code."""
    return 4 + m_code


def symbols_per_cw(m_code):
    """PPM symbols in one codeword."""
    return CW_BITS // bits_per_symbol(m_code)


def k_of(rate_code):
    """User data length K of a rate code."""
    return K_OF_RATE[rate_code]


def steps_of(rate_code):
    """Trellis steps L = K + 34 of a rate code."""
    return STEPS_OF_RATE[rate_code]


def data_words(rate_code):
    """64-bit words holding K user bits."""
    return (k_of(rate_code) + 63) // 64


# ------------------------------------------------------------------------------
# CRC-32
# ------------------------------------------------------------------------------
def crc32_bits(bits, init=CRC_INIT):
    """Bit-serial CRC-32/MPEG-2 register after the given bits."""
    reg = init
    for bit in np.asarray(bits, dtype=np.uint8).tolist():
        feedback = ((reg >> 31) & 1) ^ bit
        reg = (reg << 1) & 0xFFFFFFFF
        if feedback:
            reg ^= CRC_POLY
    return reg


_crc_gen_cache = {}


def _crc_generator(length):
    """Per-bit contributions to the final register, and that of the initial value."""
    if length not in _crc_gen_cache:
        def clock(reg):
            return ((reg << 1) & 0xFFFFFFFF) ^ (CRC_POLY if reg >> 31 else 0)
        contrib = np.zeros((length, 32), dtype=np.float32)
        reg = CRC_POLY
        for n in range(length - 1, -1, -1):
            contrib[n] = [(reg >> (31 - j)) & 1 for j in range(32)]
            reg = clock(reg)
        init = CRC_INIT
        for _ in range(length):
            init = clock(init)
        _crc_gen_cache[length] = (contrib, init)
    return _crc_gen_cache[length]


def crc32_bits_batch(bits):
    """CRC register over each row of a (B, N) bit array."""
    bits = np.asarray(bits, dtype=np.float32)
    contrib, init = _crc_generator(bits.shape[1])
    parity = (bits @ contrib).astype(np.int64) & 1
    weights = np.int64(1) << np.arange(31, -1, -1, dtype=np.int64)
    return (parity * weights).sum(axis=1) ^ init


def bytes_to_bits(data):
    """Bytes as bits, each byte most significant bit first."""
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))


def crc_append(user_bits):
    """Block b = u followed by its CRC, most significant bit first."""
    user_bits = np.asarray(user_bits, dtype=np.uint8)
    reg = crc32_bits(user_bits)
    crc = np.array([(reg >> (31 - n)) & 1 for n in range(32)], dtype=np.uint8)
    return np.concatenate([user_bits, crc])


# ------------------------------------------------------------------------------
# PRBS15 scrambler
# ------------------------------------------------------------------------------
_prbs_cache = {}


def prbs15(length):
    """Scrambler sequence s[0..length-1] from Q = 0x7FFF."""
    if length not in _prbs_cache:
        reg = PN_INIT
        seq = np.zeros(length, dtype=np.uint8)
        for k in range(length):
            bit = ((reg >> 14) ^ (reg >> 13)) & 1
            reg = ((reg << 1) | bit) & 0x7FFF
            seq[k] = bit
        _prbs_cache[length] = seq
    return _prbs_cache[length].copy()


# ------------------------------------------------------------------------------
# Header Hamming (16,11)
# ------------------------------------------------------------------------------
HDR_INFO_POS  = (3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15)
HDR_PARITY    = (1, 2, 4, 8)
HDR_OK        = "ok"
HDR_CORRECTED = "corrected"
HDR_UNCORR    = "uncorrectable"


def header_info(m_code, rate_code, count):
    """11 information bits as an integer from the mode and codeword count."""
    return (m_code & 3) | ((rate_code & 3) << 2) | (((count - 1) & 0x7F) << 4)


def header_encode(info):
    """16 header bits, position 0 first, from 11 information bits."""
    word = [0] * 16
    for n, pos in enumerate(HDR_INFO_POS):
        word[pos] = (info >> n) & 1
    for k in HDR_PARITY:
        word[k] = 0
        for pos in range(1, 16):
            if pos != k and (pos & k):
                word[k] ^= word[pos]
    word[0] = 0
    for pos in range(1, 16):
        word[0] ^= word[pos]
    return np.array(word, dtype=np.uint8)


def header_decode(word):
    """Decode 16 header bits to (outcome, info, corrected bits)."""
    word = np.array(word, dtype=np.uint8).copy()
    syndrome = 0
    for pos in range(1, 16):
        if word[pos]:
            syndrome ^= pos
    parity = int(np.bitwise_xor.reduce(word))
    if parity == 0 and syndrome == 0:
        outcome = HDR_OK
    elif parity == 1:
        word[syndrome] ^= 1
        outcome = HDR_CORRECTED
    else:
        outcome = HDR_UNCORR
    info = 0
    for n, pos in enumerate(HDR_INFO_POS):
        info |= int(word[pos]) << n
    return outcome, info, word


def header_fields(info):
    """(m_code, rate_code, count) of 11 information bits."""
    return info & 3, (info >> 2) & 3, ((info >> 4) & 0x7F) + 1


def header_valid(outcome, info, max_m=128):
    """True when a decoded header is usable in a build with MAX_M."""
    m_code, rate_code, _ = header_fields(info)
    return outcome != HDR_UNCORR and rate_code != 3 and M_OF_CODE[m_code] <= max_m


def header_decide(z0, z1):
    """Header bits from the summed slot 0 and slot 8 counts."""
    return (np.asarray(z1) > np.asarray(z0)).astype(np.uint8)


# ------------------------------------------------------------------------------
# Convolutional code and puncturing
# ------------------------------------------------------------------------------
def next_state(state, u):
    """Outer trellis state after input u from state (w[t-1], w[t-2])."""
    return 2 * u + (state >> 1)


def trans_bits(state, u):
    """Coded bits (p0, p1, p2) of an outer transition."""
    w1 = state >> 1
    w2 = state & 1
    p0 = u ^ w2
    p1 = u ^ w1 ^ w2
    return p0, p1, p1


def kept_mask(rate_code, step):
    """Kept flags of (p0, p1, p2) at a trellis step."""
    if rate_code == 0:
        return (1, 1, 1)
    if rate_code == 1:
        return (1, 1, 0)
    return (1, 1, 0) if step % 2 == 0 else (0, 1, 0)


def conv_encode(w):
    """Unpunctured (L, 3) coded bits of the trellis input w."""
    w = np.asarray(w, dtype=np.uint8)
    w1 = np.concatenate([[0], w[:-1]]).astype(np.uint8)
    w2 = np.concatenate([[0, 0], w[:-2]]).astype(np.uint8)
    p0 = w ^ w2
    p1 = w ^ w1 ^ w2
    return np.stack([p0, p1, p1], axis=1)


_punct_cache = {}


def puncture_map(rate_code):
    """(step, bit) of every coded bit c[x], x = 0..16799, as two arrays."""
    if rate_code not in _punct_cache:
        steps = []
        bits = []
        for t in range(steps_of(rate_code)):
            for j, keep in enumerate(kept_mask(rate_code, t)):
                if keep:
                    steps.append(t)
                    bits.append(j)
        assert len(steps) == CW_BITS
        _punct_cache[rate_code] = (np.array(steps), np.array(bits))
    step_idx, bit_idx = _punct_cache[rate_code]
    return step_idx.copy(), bit_idx.copy()


def puncture(coded, rate_code):
    """Coded sequence c[0..16799] from the (L, 3) encoder output."""
    step_idx, bit_idx = puncture_map(rate_code)
    return np.asarray(coded)[..., step_idx, bit_idx]


# ------------------------------------------------------------------------------
# Interleaver, accumulator and PPM mapping
# ------------------------------------------------------------------------------
def pi_of(x, size=CW_BITS, a=PI_A, b=PI_B):
    """Interleaver address pi(x) = (a*x + b*x^2) mod size."""
    x = np.asarray(x, dtype=np.int64)
    return (a * x + b * ((x * x) % size)) % size


_PI = pi_of(np.arange(CW_BITS))


def pi_table():
    """pi(x) for x = 0..16799."""
    return _PI.copy()


def interleave(c):
    """d with d[pi(x)] = c[x]."""
    c = np.asarray(c)
    d = np.empty_like(c)
    d[..., _PI] = c
    return d


def deinterleave(d):
    """c with c[x] = d[pi(x)]."""
    return np.asarray(d)[..., _PI]


def accumulate(d):
    """Accumulator output a[j] = a[j-1] XOR d[j], a[-1] = 0."""
    return (np.cumsum(np.asarray(d, dtype=np.int64), axis=-1) & 1).astype(np.uint8)


def ppm_map(a, m_code):
    """Symbol values from accumulator bits, first bit most significant."""
    m = bits_per_symbol(m_code)
    groups = np.asarray(a, dtype=np.int64).reshape(*np.shape(a)[:-1], -1, m)
    weights = 1 << np.arange(m - 1, -1, -1)
    return (groups * weights).sum(axis=-1)


def symbol_bits(values, m_code):
    """Accumulator bits of symbol values, first bit most significant."""
    m = bits_per_symbol(m_code)
    values = np.asarray(values, dtype=np.int64)
    shifts = np.arange(m - 1, -1, -1)
    bits = (values[..., None] >> shifts) & 1
    return bits.reshape(*values.shape[:-1], -1).astype(np.uint8)


# ------------------------------------------------------------------------------
# Codeword encoder
# ------------------------------------------------------------------------------
def trellis_input(user_bits):
    """Trellis input w (scrambled block and two tail bits)."""
    block = crc_append(user_bits)
    w = block ^ prbs15(len(block))
    return np.concatenate([w, np.zeros(2, dtype=np.uint8)])


def encode_codeword(user_bits, m_code, rate_code, intermediates=False):
    """Symbol values of one codeword, and a dict of intermediates on request."""
    user_bits = np.asarray(user_bits, dtype=np.uint8)
    assert len(user_bits) == k_of(rate_code)
    block = crc_append(user_bits)
    scrambled = block ^ prbs15(len(block))
    w = np.concatenate([scrambled, np.zeros(2, dtype=np.uint8)])
    coded = conv_encode(w)
    c = puncture(coded, rate_code)
    d = interleave(c)
    a = accumulate(d)
    values = ppm_map(a, m_code)
    if not intermediates:
        return values
    return values, {"b": block, "w": w, "coded": coded, "c": c, "d": d, "a": a}


def random_user_bits(rng, rate_code, batch=None):
    """Uniform random user data for one codeword or a batch."""
    shape = (k_of(rate_code),) if batch is None else (batch, k_of(rate_code))
    return rng.integers(0, 2, size=shape, dtype=np.uint8)


# ------------------------------------------------------------------------------
# Burst builder
# ------------------------------------------------------------------------------
NO_PULSE = -1


def burst_symbols(m_code, rate_code, codewords, header_word=None, count=None):
    """Burst as (pulse slot or -1, symbol length in slots) per symbol.

    codewords is a list of symbol value arrays. The header carries the mode
    and the codeword count unless header_word gives its 16 bits directly.
    """
    if header_word is None:
        count = len(codewords) if count is None else count
        header_word = header_encode(header_info(m_code, rate_code, count))
    pulses = [np.zeros(PREAMBLE_SYMS, dtype=np.int64),
              np.array(SYNC_TABLE, dtype=np.int64),
              np.repeat(np.where(np.asarray(header_word) == 1, HDR_ONE_SLOT, 0),
                        HEADER_REPEAT).astype(np.int64),
              np.full(PAD_SYMS, NO_PULSE, dtype=np.int64)]
    frame_syms = sum(len(p) for p in pulses)
    lengths = [np.full(frame_syms, FRAME_SLOTS, dtype=np.int64)]
    payload_len = m_of(m_code) * 5 // 4
    for values in codewords:
        pulses.append(np.asarray(values, dtype=np.int64))
        lengths.append(np.full(len(values), payload_len, dtype=np.int64))
    return np.concatenate(pulses), np.concatenate(lengths)


def burst_fields(m_code, codeword_count):
    """Field code per burst symbol (1 preamble .. 5 payload)."""
    sizes = (PREAMBLE_SYMS, SYNC_SYMS, HEADER_BITS * HEADER_REPEAT, PAD_SYMS)
    fields = [np.full(n, code, dtype=np.int64) for code, n in zip((1, 2, 3, 4), sizes)]
    fields.append(np.full(codeword_count * symbols_per_cw(m_code), 5, dtype=np.int64))
    return np.concatenate(fields)


# ------------------------------------------------------------------------------
# Segments and schedule tables
# ------------------------------------------------------------------------------
def outer_seg_steps(rate_code):
    """Trellis steps per outer engine."""
    return OUTER_SEG[rate_code]


def inner_seg(m_code):
    """(first symbol, symbol count) of each inner engine."""
    if m_code == 0:
        firsts = [(e // 2) * 525 + (e % 2) * 263 for e in range(ENGINES)]
        counts = [263 if e % 2 == 0 else 262 for e in range(ENGINES)]
    else:
        per = SEG_BITS // bits_per_symbol(m_code)
        firsts = [e * per for e in range(ENGINES)]
        counts = [per] * ENGINES
    return np.array(firsts), np.array(counts)


def windows(steps):
    """Window count W = ceil(S / 32)."""
    return (int(steps) + WIN_LEN - 1) // WIN_LEN


def inner_windows(m_code):
    """Window count of the inner SISO."""
    return windows(inner_seg(m_code)[1].max())


def outer_windows(rate_code):
    """Window count of the outer SISO."""
    return windows(outer_seg_steps(rate_code))


def cycles_per_step_inner(m_code):
    """Cycles per inner step, q = M / 16."""
    return m_of(m_code) // 16
