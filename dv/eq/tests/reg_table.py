#!/usr/bin/env python3
"""Restate the register and clamp tables of the interface specification as C++."""

import re
import sys


def list_tables(lines):
    """Yield (heading, rows) for every list-table, each row a list of cell texts."""
    heading = ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"[-~=^]{3,}", lines[i + 1].strip()) and line.strip():
            heading = line.strip()
        if line.strip().startswith(".. list-table::"):
            rows = []
            i += 1
            while i < len(lines) and (not lines[i].strip() or lines[i].startswith(" ")):
                text = lines[i]
                stripped = text.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                i += 1
            yield heading, rows
            continue
        i += 1


def c_string(s):
    return '"' + s.replace("\\", "\\\\").replace('"', '\\"') + '"'


def parse_address(text):
    text = text.replace("``", "").strip()
    m = re.fullmatch(r"(0x[0-9A-Fa-f]+)", text)
    if m:
        return int(m.group(1), 16), 0, 0
    m = re.fullmatch(r"(0x[0-9A-Fa-f]+)\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\s*p\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\s*c", text)
    if m:
        return int(m.group(1), 16), int(m.group(2), 0), int(m.group(3), 0)
    raise ValueError("address not understood: " + text)


def parse_fields(text):
    """Named fields with numeric bounds: [(name, msb, lsb)]."""
    out = []
    for m in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*([A-Z_][A-Z0-9_]*)?", text.replace("``", "")):
        msb = int(m.group(1))
        lsb = int(m.group(2)) if m.group(2) is not None else msb
        out.append((m.group(3) or "", msb, lsb))
    return out


def main():
    src, dst = sys.argv[1], sys.argv[2]
    regs = []
    clamps = []
    error = ""
    try:
        with open(src, encoding="utf-8") as f:
            lines = f.read().splitlines()
        for heading, rows in list_tables(lines):
            if not rows:
                continue
            header = [c.strip().lower() for c in rows[0]]
            if heading == "Registers" and header[:4] == ["address", "name", "field", "access"]:
                for row in rows[1:]:
                    if len(row) < 5:
                        raise ValueError("short register row: " + " | ".join(row))
                    base, pstride, cstride = parse_address(row[0])
                    name = re.sub(r"\[.*", "", row[1].replace("``", "")).strip()
                    regs.append((name, base, pstride, cstride, row[2].strip(), row[3].strip(),
                                 row[4].strip(), parse_fields(row[2])))
            if heading == "Coefficients" and header[:3] == ["order", "meaning", "clamp"]:
                for row in rows[1:]:
                    orders = re.findall(r"\d+", row[0].replace("``P``", ""))
                    value = int(re.sub(r"[^0-9]", "", row[2]))
                    clamps.append((int(orders[0]), row[1].strip(), value))
        if not regs:
            error = "no register table found under the Registers heading"
        elif not clamps:
            error = "no clamp table found under the Coefficients heading"
    except (OSError, ValueError, IndexError) as e:
        error = str(e)

    out = ["#ifndef EQ_SPEC_REGS_H", "#define EQ_SPEC_REGS_H", "", "#include <cstdint>", ""]
    out.append("struct SpecField {\n  const char* name;\n  int msb;\n  int lsb;\n};")
    out.append("struct SpecReg {\n  const char* name;\n  uint32_t base;\n  uint32_t order_stride;\n"
               "  uint32_t channel_stride;\n  const char* field;\n  const char* access;\n"
               "  const char* reset;\n  int field_count;\n  SpecField fields[8];\n};")
    out.append("struct SpecClamp {\n  int first_order;\n  const char* meaning;\n  int32_t clamp;\n};")
    out.append("constexpr const char* kSpecError = %s;" % c_string(error))
    out.append("constexpr SpecReg kSpecRegs[] = {")
    for name, base, ps, cs, field, access, reset, fields in regs:
        fl = ", ".join("{%s, %d, %d}" % (c_string(n), a, b) for n, a, b in fields[:8]) or "{nullptr, 0, 0}"
        out.append("    {%s, 0x%03Xu, 0x%Xu, 0x%Xu, %s, %s, %s, %d, {%s}}," %
                   (c_string(name), base, ps, cs, c_string(field), c_string(access),
                    c_string(reset), min(len(fields), 8), fl))
    if not regs:
        out.append('    {"", 0, 0, 0, "", "", "", 0, {{nullptr, 0, 0}}},')
    out.append("};")
    out.append("constexpr int kSpecRegCount = %d;" % len(regs))
    out.append("constexpr SpecClamp kSpecClamps[] = {")
    for order, meaning, value in clamps:
        out.append("    {%d, %s, %d}," % (order, c_string(meaning), value))
    if not clamps:
        out.append('    {0, "", 0},')
    out.append("};")
    out.append("constexpr int kSpecClampCount = %d;" % len(clamps))
    out.append("")
    out.append("#endif")
    text = "\n".join(out) + "\n"
    try:
        with open(dst, encoding="utf-8") as f:
            if f.read() == text:
                return 0
    except OSError:
        pass
    with open(dst, "w", encoding="utf-8") as f:
        f.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
