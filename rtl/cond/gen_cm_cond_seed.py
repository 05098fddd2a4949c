#!/usr/bin/env python3
"""Write cm_cond_seed.v, the reciprocal-square-root seed table of the noise whitening.

Entry i (16 to 63) covers normalized noise mantissas 32 i to 32 i + 31 and holds
round(2^20 / sqrt(32 i + 16)). Run from this folder; the output is committed.
"""

import math

FIRST, LAST = 16, 63


def seed(index):
    return int(math.floor(2 ** 20 / math.sqrt(32 * index + 16) + 0.5))


def main():
    lines = [
        "// Reciprocal-square-root seeds of the noise whitening, written by gen_cm_cond_seed.py.",
        "module cm_cond_seed (",
        "    input  wire [ 5:0] index,",
        "    output reg  [15:0] value",
        ");",
        "",
        "  always @(*) begin",
        "    case (index)",
    ]
    for index in range(FIRST, LAST + 1):
        lines.append(f"      6'd{index}: value = 16'd{seed(index)};")
    lines += [
        "      default: value = 16'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open("cm_cond_seed.v", "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
