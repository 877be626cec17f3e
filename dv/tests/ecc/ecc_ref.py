# =============================================================================
# ecc_ref.py
# Hsiao (39,32) code written from the interface specification
# =============================================================================

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = 39

CLEAN, CORRECTED, UNCORRECTABLE = "clean", "corrected", "uncorrectable"

# Data column i is the i-th 7-bit value of weight three, ascending
COLUMNS = [value for value in range(1 << CHECK_BITS) if bin(value).count("1") == 3][:DATA_BITS]


def check_bits(data):
    """Check bit j is the XOR of the data bits whose column has bit j set."""
    check = 0
    for j in range(CHECK_BITS):
        parity = 0
        for i, column in enumerate(COLUMNS):
            if column >> j & 1:
                parity ^= data >> i & 1
        check |= parity << j
    return check


def encode(data):
    return data | check_bits(data) << DATA_BITS


def decode(stored):
    """(data, outcome, syndrome) of one 39-bit codeword."""
    data = stored & ((1 << DATA_BITS) - 1)
    syndrome = (stored >> DATA_BITS) ^ check_bits(data)
    if syndrome == 0:
        return data, CLEAN, syndrome
    if syndrome in COLUMNS:
        return data ^ 1 << COLUMNS.index(syndrome), CORRECTED, syndrome
    if bin(syndrome).count("1") == 1:
        return data, CORRECTED, syndrome
    return data, UNCORRECTABLE, syndrome


# -----------------------------------------------------------------------------
# Stored words of several codewords
# -----------------------------------------------------------------------------
def encode_word(data, codes):
    stored = 0
    for g in range(codes):
        group = data >> (DATA_BITS * g) & ((1 << DATA_BITS) - 1)
        stored |= encode(group) << (CODE_BITS * g)
    return stored


def decode_word(stored, codes):
    """Per codeword (data, outcome, syndrome), codeword 0 first."""
    return [decode(stored >> (CODE_BITS * g) & ((1 << CODE_BITS) - 1)) for g in range(codes)]
