#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys

ACCESS = {"RO", "RW", "W1C", "WC"}
ARRAY_SIZE = 16


def read_register_map(path):
    """Rows of the list-table under the Register map heading."""
    with open(path, encoding="utf-8") as f:
        lines = f.read().splitlines()
    start = None
    for i, line in enumerate(lines):
        if line.strip() == "Register map" and i + 1 < len(lines) and set(lines[i + 1]) == {"~"}:
            start = i + 2
            break
    if start is None:
        sys.exit("no Register map section in " + path)

    rows = []
    cells = None
    in_table = False
    for line in lines[start:]:
        if line.startswith(".. list-table"):
            in_table = True
            continue
        if not in_table:
            continue
        if line and not line.startswith(" "):
            break
        text = line.strip()
        if text.startswith("* - "):
            if cells:
                rows.append(cells)
            cells = [text[4:]]
        elif text.startswith("- ") and cells is not None:
            cells.append(text[2:])
        elif text == "-" and cells is not None:
            cells.append("")
        elif text and cells is not None and not text.startswith(":"):
            cells[-1] += " " + text
    if cells:
        rows.append(cells)
    if not rows or rows[0][:4] != ["Offset", "Name", "Access", "Reset"]:
        sys.exit("the Register map table has no Offset, Name, Access and Reset columns")
    return rows[1:]


def parse_rows(rows):
    """Registers as (name, base, stride, count, access, reset or None)."""
    regs = []
    for cells in rows:
        offset, name, access, reset = (c.strip() for c in cells[:4])
        m = re.fullmatch(r"``(\w+)(\[p\])?``", name)
        if not m:
            sys.exit("cannot read the register name " + name)
        name = m.group(1)
        m_off = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\s*\+\s*(\d+)p)?", offset)
        if not m_off:
            sys.exit("cannot read the offset %s of %s" % (offset, name))
        base = int(m_off.group(1), 16)
        stride = int(m_off.group(2)) if m_off.group(2) else 0
        count = ARRAY_SIZE if stride else 1
        if access not in ACCESS:
            sys.exit("unknown access type %s of %s" % (access, name))
        if re.fullmatch(r"0x[0-9A-Fa-f]+", reset):
            value = int(reset, 16)
        elif re.fullmatch(r"\d+", reset):
            value = int(reset)
        else:
            value = None
        regs.append((name, base, stride, count, access, value))
    return regs


def header_registers(path):
    """Register names that the header gives an offset for."""
    with open(path, encoding="utf-8") as f:
        text = f.read()
    names = set(re.findall(r"^#define BSLC_REG_(\w+?)(?:\(|\s)", text, re.M))
    return {n for n in names if not n.endswith("_COUNT")}


def c_program(regs, header):
    out = [
        "#include <stdio.h>",
        '#include "%s"' % os.path.basename(header),
        "",
        "static int mismatches;",
        "static int checks;",
        "",
        "static void check(const char *what, unsigned long header, unsigned long spec)",
        "{",
        "  checks++;",
        "  if (header != spec) {",
        '    printf("%s: header 0x%lX, specification 0x%lX\\n", what, header, spec);',
        "    mismatches++;",
        "  }",
        "}",
        "",
        "int main(void)",
        "{",
    ]
    for name, base, stride, count, access, reset in regs:
        if stride:
            out.append("  for (unsigned n = 0; n < %du; n++) {" % count)
            out.append("    char what[64];")
            out.append('    snprintf(what, sizeof what, "%s[%%u] offset", n);' % name)
            out.append("    check(what, BSLC_REG_%s(n), 0x%Xul + 0x%Xul * n);" % (name, base, stride))
            out.append("  }")
            out.append('  check("%s count", BSLC_REG_%s_COUNT, %du);' % (name, name, count))
        else:
            out.append('  check("%s offset", BSLC_REG_%s, 0x%Xul);' % (name, name, base))
        out.append('  check("%s access", BSLC_%s_ACCESS, BSLC_ACCESS_%s);' % (name, name, access))
        if reset is not None:
            out.append('  check("%s reset", BSLC_%s_RESET, 0x%Xul);' % (name, name, reset))
    out += [
        '  printf("%d checks, %d mismatches\\n", checks, mismatches);',
        "  return mismatches != 0;",
        "}",
        "",
    ]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--out", required=True, help="build folder")
    parser.add_argument("--cc", default="cc")
    args = parser.parse_args()

    regs = parse_rows(read_register_map(args.spec))
    failed = False

    # every register of the header must be in the map
    spec_names = {r[0] for r in regs}
    for name in sorted(header_registers(args.header) - spec_names):
        print("header register %s is not in the register map" % name)
        failed = True

    os.makedirs(args.out, exist_ok=True)
    source = os.path.join(args.out, "regs_header_check.c")
    program = os.path.join(args.out, "regs_header_check")
    with open(source, "w", encoding="utf-8") as f:
        f.write(c_program(regs, args.header))
    compile_cmd = [args.cc, "-O2", "-std=c99", "-Wall", "-Werror",
                   "-I", os.path.dirname(os.path.abspath(args.header)), "-o", program, source]
    if subprocess.run(compile_cmd).returncode != 0:
        print("the check program does not compile against %s" % args.header)
        return 1
    if subprocess.run([program]).returncode != 0:
        failed = True
    skipped = [r[0] for r in regs if r[5] is None]
    print("%d registers in the map, reset values given by fields not compared: %s"
          % (len(regs), ", ".join(skipped)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
