"""Reference SECDED code for the link entries.

The codeword is a Hamming code over positions 1..n, with the check bits at
the power-of-two positions and the data bits, lowest first, at the other
positions, plus one overall parity bit. The stored word is {check, data}:
check bit i is the Hamming bit at position 2**i and the top check bit is the
overall parity of the data and the Hamming bits.
"""


def hamming_bits(data_w):
    bits = 1
    while (1 << bits) < data_w + bits + 1:
        bits += 1
    return bits


def check_width(data_w):
    return hamming_bits(data_w) + 1


def data_positions(data_w):
    positions = []
    position = 1
    while len(positions) < data_w:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def codeword_bits(data, data_w):
    """Map of codeword position to bit value, position 0 being overall parity."""
    hamming = hamming_bits(data_w)
    word = {}
    for bit, position in enumerate(data_positions(data_w)):
        word[position] = (data >> bit) & 1
    for index in range(hamming):
        mask = 1 << index
        word[mask] = sum(value for position, value in word.items() if position & mask and position != mask) & 1
    word[0] = sum(word.values()) & 1
    return word


def encode(data, data_w):
    """Return the check bits of data."""
    word = codeword_bits(data, data_w)
    hamming = hamming_bits(data_w)
    check = 0
    for index in range(hamming):
        check |= word[1 << index] << index
    check |= word[0] << hamming
    return check


def decode(data, check, data_w):
    """Return (data, corrected, uncorrectable) for a stored {check, data} word."""
    hamming = hamming_bits(data_w)
    positions = data_positions(data_w)
    word = {0: (check >> hamming) & 1}
    for index in range(hamming):
        word[1 << index] = (check >> index) & 1
    for bit, position in enumerate(positions):
        word[position] = (data >> bit) & 1
    syndrome = 0
    for position, value in word.items():
        if position and value:
            syndrome ^= position
    parity = sum(word.values()) & 1
    last = data_w + hamming
    if syndrome == 0 and parity == 0:
        return data, False, False
    if parity == 0:
        return data, False, True
    if syndrome > last:
        return data, False, True
    if syndrome in positions:
        data ^= 1 << positions.index(syndrome)
    return data, True, False
