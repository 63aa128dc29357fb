POLY = 0xEDB88320


def _table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ POLY if value & 1 else value >> 1
        table.append(value)
    return table


TABLE = _table()


def crc32_update(state, word):
    """Advance the raw (uninverted) state by one 64-bit word, bits 7:0 first."""
    for shift in range(0, 64, 8):
        state = TABLE[(state ^ (word >> shift)) & 0xFF] ^ (state >> 8)
    return state


def crc32_words(words):
    state = 0xFFFFFFFF
    for word in words:
        state = crc32_update(state, word)
    return state ^ 0xFFFFFFFF


class Crc32:
    def __init__(self):
        self.state = 0xFFFFFFFF

    def add(self, word):
        self.state = crc32_update(self.state, word)

    @property
    def value(self):
        return self.state ^ 0xFFFFFFFF
