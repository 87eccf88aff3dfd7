#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

UNITS = [
    ("rtl/port/", "ports"),
    ("rtl/xbar/", "crossbar"),
    ("rtl/idf/", "idf"),
    ("rtl/slice/ctrl/", "slice-control"),
    ("rtl/slice/data/", "data-pipeline"),
    ("rtl/regs/", "registers"),
    ("rtl/top/", "top"),
    ("rtl/slice/bslc_slice.v", "top"),
    ("rtl/common/", "common"),
]

DECL = re.compile(
    r"^\s*(?:input|output|inout|reg|wire)\b(?:\s+(?:reg|wire))?(?:\s+signed)?\s*"
    r"(\[[^\]]*\])?\s*(.*?)[;,]?\s*$"
)
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
ASSIGN = re.compile(r"^(?:assign\s+)?(\{[^}]*\}|[A-Za-z_][\w]*(?:\[[^\]]*\])*)\s*(<=|=)\s*(.+);$")
WIRE_INIT = re.compile(r"^wire\b(?:\s+signed)?(\s*\[[^\]]*\])?\s+([A-Za-z_]\w*)\s*=\s*(.+);$")
COND = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
CASE = re.compile(r"^(?:unique\s+|priority\s+)?case[zx]?\s*\(")
CASE_ITEM = re.compile(r"^([^:?;\"]+?)\s*:\s*(begin\b.*|[^=]*<?=.*;)$")
SKIP = re.compile(
    r"^(?:`|localparam\b|parameter\b|integer\b|genvar\b|for\s*\(|\.|#\(|module\b|endmodule\b|"
    r"function\b|endfunction\b|generate\b|endgenerate\b|always\b|initial\b|begin\b|end\b(?!\s+else)|"
    r"default\b|endcase\b|input\b|output\b|inout\b|reg\b|\$)"
)
RESET = re.compile(r"!\s*rst_n\b|\brst_n\s*==\s*1'b0")


def unit_of(path):
    for prefix, unit in UNITS:
        if path.startswith(prefix):
            return unit
    return None


def strip_comments(lines):
    out = []
    in_block = False
    for line in lines:
        text = ""
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = end + 2
            elif line.startswith("/*", i):
                in_block = True
                i += 2
            elif line.startswith("//", i):
                break
            else:
                text += line[i]
                i += 1
        out.append(text.strip())
    return out


def declarations(code):
    widths = {}
    for line in code:
        m = DECL.match(line)
        if not m:
            continue
        packed = m.group(1)
        for item in m.group(2).split(","):
            item = item.split("=")[0].strip()
            name = IDENT.match(item)
            if not name:
                continue
            memory = "[" in item[name.end():]
            widths[name.group(0)] = (packed is not None and packed != "[0:0]", memory)
    return widths


def balanced(text):
    depth = 0
    for ch in text:
        depth += ch == "("
        depth -= ch == ")"
        if depth < 0:
            return False
    return depth == 0


def constant(expr):
    # localparams are upper case in this code base, signals lower case
    for word in IDENT.findall(re.sub(r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+", "", expr)):
        if not word.isupper() and not word.startswith("$"):
            return False
    return True


def bare(expr):
    # a plain copy of one signal carries no logic to change
    return re.fullmatch(r"[A-Za-z_]\w*", expr.strip()) is not None


def single_bit(lhs, widths):
    if lhs.startswith("{"):
        return False
    name = IDENT.match(lhs).group(0)
    selects = re.findall(r"\[([^\]]*)\]", lhs)
    wide, memory = widths.get(name, (True, False))
    if any(":" in s for s in selects):
        return bool(re.search(r"\+:\s*1\s*$|-:\s*1\s*$", selects[-1]))
    if memory:
        return len(selects) >= 2 or (len(selects) == 1 and not wide)
    return not wide or len(selects) == 1


def classify(line, widths):
    if RESET.search(line):
        return None
    if COND.match(line) or CASE.match(line):
        head = line[line.index("("):]
        close = 0
        depth = 0
        for i, ch in enumerate(head):
            depth += ch == "("
            depth -= ch == ")"
            if depth == 0:
                close = i
                break
        return "control" if close and balanced(head[: close + 1]) else None
    m = WIRE_INIT.match(line)
    if m:
        if constant(m.group(3)) or bare(m.group(3)):
            return None
        return "datapath" if m.group(1) else "control"
    if SKIP.match(line):
        return None
    m = ASSIGN.match(line)
    if m:
        if constant(m.group(3)) or bare(m.group(3)) or not balanced(m.group(3)):
            return None
        return "control" if single_bit(m.group(1), widths) else "datapath"
    m = CASE_ITEM.match(line)
    if m and not line.startswith("default"):
        return "control"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    rows = []
    for name in sorted(set(args.files)):
        unit = unit_of(name)
        if unit is None:
            sys.exit(f"{name}: no unit for this path")
        raw = pathlib.Path(name).read_text().splitlines()
        whole = "\n".join(raw)
        code = strip_comments(raw)
        widths = declarations(code)
        for number, (original, line) in enumerate(zip(raw, code), start=1):
            if not line:
                continue
            kind = classify(line, widths)
            if kind is None:
                continue
            text = original.strip()
            if "//" in text or whole.count(text) != 1:
                continue
            rows.append(f"{unit}\t{kind}\t{name}\t{number}\t{text}")
    print("\n".join(rows))


if __name__ == "__main__":
    main()
