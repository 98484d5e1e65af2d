"""Sizes of the block, as in the shared package."""

from dataclasses import dataclass


@dataclass(frozen=True)
class Params:
    row_len: int
    sub_len: int
    lanes: int
    angles: int
    queue_depth: int
    peaks: int = 4
    channels: int = 16

    @property
    def snapshots(self):
        return self.row_len - self.sub_len + 1

    @property
    def elems(self):
        return self.sub_len * (self.sub_len + 1) // 2

    @property
    def sub_log2(self):
        return (self.sub_len - 1).bit_length()

    @property
    def chains(self):
        return self.angles // self.lanes

    @property
    def steer_words(self):
        return self.angles * self.sub_len

    @property
    def row_beats(self):
        return self.row_len // 4

    @property
    def burst_beats(self):
        return min(self.row_beats, 4)

    @property
    def row_bursts(self):
        return self.row_beats // self.burst_beats

    def elem_index(self, m, n):
        return m * self.sub_len - m * (m - 1) // 2 + n - m


PRODUCTION = Params(row_len=48, sub_len=16, lanes=8, angles=128, queue_depth=32)
PROOF = Params(row_len=8, sub_len=4, lanes=2, angles=8, queue_depth=4)

NO_ANGLE = 0xFFFF
RECORD_BYTES = 32
ROW_ALIGN = 64
