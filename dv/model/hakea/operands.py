"""Random binary16 and binary32 operands drawn by class."""

F16_SPECIAL = [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x8400, 0x3C00,
               0xBC00, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7D00, 0x7C01]
F32_SPECIAL = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
               0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
               0xFF800000, 0x7FC00000, 0xFFC00000, 0x7FA00000, 0x7F800001]


def f16_by_class(rng, weights=None):
    """A binary16 code: zero, subnormal, normal, wide normal, special or NaN."""
    kind = rng.choice(6, p=weights or [0.06, 0.14, 0.5, 0.2, 0.07, 0.03])
    sign = int(rng.integers(2)) << 15
    if kind == 0:
        return sign
    if kind == 1:
        return sign | int(rng.integers(1, 0x400))
    if kind == 2:
        return sign | (int(rng.integers(8, 23)) << 10) | int(rng.integers(0x400))
    if kind == 3:
        return sign | (int(rng.integers(1, 31)) << 10) | int(rng.integers(0x400))
    if kind == 4:
        return int(F16_SPECIAL[int(rng.integers(len(F16_SPECIAL)))])
    return sign | 0x7C00 | int(rng.integers(1, 0x400))


def f16_finite(rng):
    while True:
        h = f16_by_class(rng, [0.06, 0.14, 0.5, 0.3, 0.0, 0.0])
        if (h & 0x7C00) != 0x7C00:
            return h


def f32_by_class(rng, weights=None):
    """A binary32 code: zero, subnormal, normal near the product range, wide, special, NaN."""
    kind = rng.choice(6, p=weights or [0.06, 0.08, 0.56, 0.2, 0.07, 0.03])
    sign = int(rng.integers(2)) << 31
    if kind == 0:
        return sign
    if kind == 1:
        return sign | int(rng.integers(1, 0x800000))
    if kind == 2:
        return sign | (int(rng.integers(79, 160)) << 23) | int(rng.integers(0x800000))
    if kind == 3:
        return sign | (int(rng.integers(1, 255)) << 23) | int(rng.integers(0x800000))
    if kind == 4:
        return int(F32_SPECIAL[int(rng.integers(len(F32_SPECIAL)))])
    return sign | 0x7F800000 | int(rng.integers(1, 0x800000))
