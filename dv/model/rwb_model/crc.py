import numpy as np

CRC24C_POLY = 0x1B2B117  # D^24 + D^23 + D^21 + D^20 + D^17 + D^15 + D^13 + D^12 + D^8 + D^4 + D^2 + D + 1
CRC_BITS = 24


def crc24c_register(bits, preset_ones=False):
    """Shift register after the bits; register bit 23 is p_0, the coefficient of D^23."""
    register = 0
    stream = list(bits)
    if preset_ones:
        stream = [1] * CRC_BITS + stream
    for bit in stream:
        feedback = ((register >> 23) & 1) ^ (int(bit) & 1)
        register = (register << 1) & 0xFFFFFF
        if feedback:
            register ^= CRC24C_POLY & 0xFFFFFF
    return register


def register_to_word(register):
    """Register value to the 24-bit word with p_t at bit t."""
    word = 0
    for t in range(CRC_BITS):
        word |= ((register >> (23 - t)) & 1) << t
    return word


def crc_word(bits, preset_ones=False):
    return register_to_word(crc24c_register(bits, preset_ones))


def word_to_bits(word):
    return np.array([(word >> t) & 1 for t in range(CRC_BITS)], dtype=np.uint8)


def rnti_mask_word(rnti):
    """mask_r: bit t holds RNTI bit 23 - t for t = 8 to 23."""
    word = 0
    for t in range(8, CRC_BITS):
        word |= ((rnti >> (23 - t)) & 1) << t
    return word


def dci_crc_bits(padded_payload, rnti):
    """The 24 scrambled CRC bits c_(A') .. c_(A'+23) of TS 38.212 section 7.3.2."""
    word = crc_word(padded_payload, preset_ones=True) ^ rnti_mask_word(rnti)
    return word_to_bits(word)
