"""SECDED code of the model store: codeword {check[6:0], data[k-1:0]}."""

CHECK_W = 7


def data_positions(width):
    """Hamming positions of the data bits (skipping powers of two)."""
    positions = []
    position = 1
    while len(positions) < width:
        position += 1
        if position & (position - 1):
            positions.append(position)
    return positions


_MASKS = {}


def _masks(width):
    if width not in _MASKS:
        positions = data_positions(width)
        _MASKS[width] = [sum(1 << i for i, p in enumerate(positions) if p >> j & 1)
                         for j in range(6)]
    return _MASKS[width]


def encode(data, width):
    """Seven check bits for a data word of 32 or 46 bits."""
    data &= (1 << width) - 1
    check = 0
    for j, mask in enumerate(_masks(width)):
        check |= ((data & mask).bit_count() & 1) << j
    overall = (data.bit_count() + check.bit_count()) & 1
    return check | (overall << 6)


def decode(data, check, width):
    """Returns (corrected data, status) with status 0 clean, 1 corrected, 2 uncorrectable."""
    data &= (1 << width) - 1
    syndrome = (encode(data, width) ^ check) & 0x3F
    parity = (data.bit_count() + check.bit_count()) & 1
    if syndrome == 0:
        return data, (1 if parity else 0)
    if not parity:
        return data, 2
    positions = data_positions(width)
    if syndrome in positions:
        return data ^ (1 << positions.index(syndrome)), 1
    if syndrome & (syndrome - 1) == 0:
        return data, 1
    return data, 2
