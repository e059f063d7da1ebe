"""Code structure of a Helvellyn-FEC profile, read from its 32-word table image."""

from dataclasses import dataclass

import numpy as np

ROWS = 3
MAX_COLUMNS = 24
ABSENT = 31


@dataclass(frozen=True)
class Build:
    symbols: int = 144
    lane_groups: int = 6


FULL = Build(144, 6)
LAYOUT = Build(48, 3)


def read_words(path):
    words = []
    with open(path) as lines:
        for line in lines:
            text = line.split("#")[0].split("//")[0].strip()
            if text:
                words.append(int(text, 16))
    if len(words) != 32:
        raise ValueError(f"{path}: expected 32 words, found {len(words)}")
    return words


class Code:
    def __init__(self, words, build=FULL):
        config = words[0]
        self.symbols = build.symbols
        self.columns = 6 * (((config >> 4) & 3) + 1)
        self.modulus = (config >> 8) & 0x7F
        self.offset = (config >> 16) & 7
        self.memory = self.modulus - 1
        self.delta = self.symbols // self.columns
        self.info_per_slot = self.symbols - ROWS * self.delta

        image = b"".join(word.to_bytes(4, "little") for word in words)
        self.delay = np.zeros((ROWS, self.columns), dtype=np.int64)
        self.rotation = np.zeros((ROWS, self.columns), dtype=np.int64)
        for j in range(ROWS):
            for k in range(self.columns):
                entry = MAX_COLUMNS * j + k
                self.delay[j, k] = image[4 + entry] % self.modulus
                self.rotation[j, k] = (words[19 + entry // 6] >> (5 * (entry % 6))) & 0x1F

        self.present = self.rotation != ABSENT
        self.rotation[~self.present] = 0

        groups = build.lane_groups
        self.parity = [self.columns // groups * (groups - 2 + i) - 1 for i in range(ROWS)]
        parity_symbol = np.zeros(self.symbols, dtype=bool)
        for column in self.parity:
            parity_symbol[column * self.delta:(column + 1) * self.delta] = True
        self.info_symbol = np.flatnonzero(~parity_symbol)

        # Edges in check order: row j, lane d, column k
        j, d, k = np.meshgrid(np.arange(ROWS), np.arange(self.delta), np.arange(self.columns), indexing="ij")
        self.edge_delay = self.delay[j, k].ravel()
        self.edge_symbol = (k * self.delta + (d + self.rotation[j, k]) % self.delta).ravel()
        self.edge_present = self.present[j, k].ravel()
        self.checks_per_slot = ROWS * self.delta

    def user_bits(self, length, shorten):
        return max(length - self.memory, 0) * self.info_per_slot - shorten

    def forced(self, length, shorten):
        """Forced flags of every symbol of the frame, shape (N, Z)."""
        user = self.user_bits(length, shorten)
        forced = np.zeros((length, self.symbols), dtype=bool)
        bit = np.arange(length)[:, None] * self.info_per_slot + np.arange(self.info_per_slot)[None, :]
        forced[:, self.info_symbol] = bit >= user
        return forced
