#!/usr/bin/python3
# ============================================================================
# pa_gen_recip_rom.py : writes the seed table rtl/pa_recip_rom.sv
# ============================================================================
"""Writes the reciprocal seed table of pa_recip.

Entry i holds round(4096 / m) for the midpoint m = 1 + (i + 0.5) / 512 of the
mantissa interval selected by the nine bits below the leading one.
"""

import sys

INDEX_BITS = 9
VALUE_BITS = 12


def main() -> None:
    path = sys.argv[1] if len(sys.argv) > 1 else "rtl/pa_recip_rom.sv"
    entries = 1 << INDEX_BITS
    half = entries // 2
    lines = [
        "// " + "=" * 76,
        "// pa_recip_rom.sv : reciprocal seed table, written by pa_gen_recip_rom.py",
        "// " + "=" * 76,
        "",
        "module pa_recip_rom (",
        f"    input  logic [ {INDEX_BITS - 1}:0] index,",
        f"    output logic [{VALUE_BITS - 1}:0] value",
        ");",
        "",
        "  // The table is written as two halves, so that synthesis sees two small",
        "  // ROMs below the flow's memory limit rather than one large one.",
        f"  logic [{VALUE_BITS - 1}:0] value_low;",
        f"  logic [{VALUE_BITS - 1}:0] value_high;",
        "",
    ]
    for name, base in (("value_low", 0), ("value_high", half)):
        lines += [
            "  always_comb begin",
            f"    unique case (index[{INDEX_BITS - 2}:0])",
        ]
        for i in range(half):
            midpoint = 1.0 + (base + i + 0.5) / entries
            value = round((1 << VALUE_BITS) / midpoint)
            assert (1 << (VALUE_BITS - 1)) <= value < (1 << VALUE_BITS)
            label = f"{INDEX_BITS - 1}'d{i}:"
            lines.append(f"      {label:<8}{name} = {VALUE_BITS}'d{value};")
        lines += [
            "    endcase",
            "  end",
            "",
        ]
    lines += [
        f"  assign value = index[{INDEX_BITS - 1}] ? value_high : value_low;",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
