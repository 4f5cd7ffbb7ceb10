#!/usr/bin/env python3
"""Write rtl/hdp_cfr_rsqrt_rom.sv, the seed ROM of the CFR reciprocal square root."""

import argparse
import math
from pathlib import Path

FIRST = 64
LAST = 255
ENTRY_W = 18


def entries():
    for j in range(FIRST, LAST + 1):
        u = (j + 0.5) / 256.0
        a = math.floor(1.5 * 65536.0 / math.sqrt(u) + 0.5)
        b = math.floor(0.5 * 65536.0 / (u * math.sqrt(u)) + 0.5)
        assert a < (1 << ENTRY_W) and b < (1 << ENTRY_W)
        yield j, a, b


def render():
    lines = [
        "// Seed ROM of the CFR reciprocal square root, written by scripts/gen_rsqrt_rom.py.",
        "module hdp_cfr_rsqrt_rom (",
        "    input  logic [ 7:0] index,",
        f"    output logic [{ENTRY_W - 1}:0] seed_a,  // 1.5 y0, one = 2^16",
        f"    output logic [{ENTRY_W - 1}:0] seed_b   // 0.5 y0^3, one = 2^16",
        ");",
        "",
        "  always_comb begin",
        "    case (index)",
    ]
    for j, a, b in entries():
        lines.append(f"      8'd{j}: begin")
        lines.append(f"        seed_a = {ENTRY_W}'d{a};")
        lines.append(f"        seed_b = {ENTRY_W}'d{b};")
        lines.append("      end")
    lines += [
        "      default: begin",
        f"        seed_a = '0;",
        f"        seed_b = '0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = Path(__file__).resolve().parent.parent
    parser.add_argument("--out", type=Path, default=root / "rtl" / "hdp_cfr_rsqrt_rom.sv")
    args = parser.parse_args()
    args.out.write_text(render())


if __name__ == "__main__":
    main()
