"""SECDED code of the model store: codeword {check, data[k-1:0]}."""

CHECK_W = 7


def hamming_bits(width):
    """Hamming bits for a data width: 6 for 32, 46 and 57 bits, 8 for 192."""
    bits = 1
    while (1 << bits) < width + bits + 1:
        bits += 1
    return bits


def check_width(width):
    return hamming_bits(width) + 1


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
_SYNDROMES = {}


def _masks(width):
    if width not in _MASKS:
        positions = data_positions(width)
        _MASKS[width] = [sum(1 << i for i, p in enumerate(positions) if p >> j & 1)
                         for j in range(hamming_bits(width))]
        _SYNDROMES[width] = {p: i for i, p in enumerate(positions)}
    return _MASKS[width]


def encode(data, width):
    """Check bits for a data word: 7 for 32, 46 and 57 bits, 9 for 192."""
    data &= (1 << width) - 1
    check = 0
    masks = _masks(width)
    for j, mask in enumerate(masks):
        check |= ((data & mask).bit_count() & 1) << j
    overall = (data.bit_count() + check.bit_count()) & 1
    return check | (overall << len(masks))


def decode(data, check, width):
    """Returns (corrected data, status) with status 0 clean, 1 corrected, 2 uncorrectable."""
    data &= (1 << width) - 1
    hamming = len(_masks(width))
    syndrome = (encode(data, width) ^ check) & ((1 << hamming) - 1)
    parity = (data.bit_count() + check.bit_count()) & 1
    if syndrome == 0:
        return data, (1 if parity else 0)
    if not parity:
        return data, 2
    index = _SYNDROMES[width].get(syndrome)
    if index is not None:
        return data ^ (1 << index), 1
    if syndrome & (syndrome - 1) == 0:
        return data, 1
    return data, 2
