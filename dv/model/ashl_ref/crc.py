"""CRC-16-CCITT of link frames."""

POLY = 0x1021
INIT = 0xFFFF


def crc16_bits(value, width, crc=INIT):
    """Feed the low width bits of value, most significant first."""
    for bit in range(width - 1, -1, -1):
        feedback = ((crc >> 15) ^ (value >> bit)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= POLY
    return crc


def crc16_bytes(data, crc=INIT):
    for byte in data:
        crc = crc16_bits(byte, 8, crc)
    return crc


def frame_words(lane, xid, objects, crc_error=False):
    """Eleven 64-bit frame words from eleven 48-bit object fields."""
    words = [((lane & 0xF) << 60) | ((xid & 0xFFF) << 48) | (objects[0] & (2**48 - 1))]
    for index in range(1, 10):
        words.append(((lane & 0xF) << 60) | (objects[index] & (2**48 - 1)))
    last = objects[10] & (2**48 - 1)
    crc = INIT
    for word in words + [last]:
        crc = crc16_bits(word, 64, crc)
    if crc_error:
        crc ^= 1
    words.append((crc << 48) | last)
    return words
