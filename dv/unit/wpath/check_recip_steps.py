import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cm_int as ci  # noqa: E402


def rhu(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def main():
    table = np.array(ci.TR, dtype=np.int64)
    fn = np.arange(1 << 23, 1 << 24, dtype=np.int64)

    # NUMERICS
    y0 = table[(fn >> 15) & 0xFF]
    u = rhu((1 << 36) - (fn >> 5) * y0, 17)
    y1 = np.minimum(rhu(y0 * u, 18), 1 << 17)
    y = np.minimum(rhu(y1 * ((1 << 41) - fn * y1), 34), 1 << 23)

    # STAGE ORDER
    t = (fn >> 5) * y0
    borrow = ((t & 0x1FFFF) > (1 << 16)).astype(np.int64)
    first = (y0 << 19) - y0 * (t >> 17) - borrow * y0 + (1 << 17)
    stage_y1 = np.minimum(first >> 18, 1 << 17)
    high = (fn >> 12) * stage_y1
    low = (fn & 0xFFF) * stage_y1
    second = ((stage_y1 << 41) + (1 << 33) - ((stage_y1 * (high & 0x1FFFF)) << 12) -
              ((stage_y1 * (high >> 17)) << 29) - stage_y1 * (low & 0x1FFFF) - ((stage_y1 * (low >> 17)) << 17))
    stage_y = np.minimum(second >> 34, 1 << 23)

    checks = {
        "first sum in range": bool(((first >= 0) & (first < (1 << 39))).all()),
        "bands below 2^30": bool(((high < (1 << 30)) & (low < (1 << 30))).all()),
        "second sum in range": bool(((second >= 0) & (second < (1 << 60))).all()),
        "y1": bool((stage_y1 == y1).all()),
        "y": bool((stage_y == y).all()),
    }
    for name, good in checks.items():
        print(f"{'PASS' if good else 'FAIL'} {name}")
    return 0 if all(checks.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
