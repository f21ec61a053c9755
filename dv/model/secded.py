from dataclasses import dataclass
from enum import Enum


class EccState(Enum):
    CLEAN = "clean"
    SINGLE = "single"
    DOUBLE = "double"
    UNCORRECTABLE = "uncorrectable"


@dataclass(frozen=True)
class Decoded:
    state: EccState
    data: int
    position: int = -1


def _columns(count):
    columns = []
    value = 3
    while len(columns) < count:
        if value & (value - 1):
            columns.append(value)
        value += 1
    return columns


class Secded:
    """Extended Hamming code with the data in the low bits of the codeword."""

    def __init__(self, data_width):
        self.k = data_width
        r = 1
        while (1 << r) < data_width + r + 1:
            r += 1
        self.r = r
        self.width = data_width + r + 1
        self.columns = _columns(data_width)
        self.check_masks = [
            sum(1 << j for j, column in enumerate(self.columns) if column >> i & 1) for i in range(r)
        ]
        self.column_bit = {column: j for j, column in enumerate(self.columns)}

    def check_bits(self, data):
        check = 0
        for i, mask in enumerate(self.check_masks):
            check |= ((data & mask).bit_count() & 1) << i
        parity = (data.bit_count() + check.bit_count()) & 1
        return check | (parity << self.r)

    def encode(self, data):
        if data >> self.k:
            raise ValueError(f"data wider than {self.k} bits")
        return data | (self.check_bits(data) << self.k)

    def syndrome(self, codeword):
        data = codeword & ((1 << self.k) - 1)
        stored = (codeword >> self.k) & ((1 << self.r) - 1)
        recomputed = self.check_bits(data) & ((1 << self.r) - 1)
        return recomputed ^ stored, codeword.bit_count() & 1

    def is_clean(self, codeword):
        syndrome, parity = self.syndrome(codeword)
        return syndrome == 0 and parity == 0

    def decode(self, codeword):
        data = codeword & ((1 << self.k) - 1)
        syndrome, parity = self.syndrome(codeword)
        if syndrome == 0 and parity == 0:
            return Decoded(EccState.CLEAN, data)
        if parity == 0:
            return Decoded(EccState.DOUBLE, data)
        if syndrome == 0:
            return Decoded(EccState.SINGLE, data, self.k + self.r)
        if syndrome in self.column_bit:
            bit = self.column_bit[syndrome]
            return Decoded(EccState.SINGLE, data ^ (1 << bit), bit)
        if syndrome & (syndrome - 1) == 0:
            return Decoded(EccState.SINGLE, data, self.k + syndrome.bit_length() - 1)
        return Decoded(EccState.UNCORRECTABLE, data)

    def inject(self, codeword, positions):
        for position in positions:
            if not 0 <= position < self.width:
                raise ValueError(f"injection position {position} outside {self.width}-bit codeword")
            codeword ^= 1 << position
        return codeword


NODE_CODE = Secded(49)
RULE_CODE = Secded(395)
OVF_CODE = Secded(691)

assert (NODE_CODE.width, RULE_CODE.width, OVF_CODE.width) == (56, 405, 702)
