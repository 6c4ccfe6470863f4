#!/usr/bin/env python3
"""Compare sw/hfh_regs.h with the register tables of doc/interface.rst."""
import re
import sys

DOC = "doc/interface.rst"
HEADER = "sw/hfh_regs.h"

# Rows that name a group of registers instead of one register
GROUP_MACROS = {
    "line counters": "LINE_COUNTER",
    "block counters": "BLOCK_COUNTER",
    "FEC, hold, gap and request counters": "FX_COUNTER",
}
# Counter tables and the row whose field text lists the FEC, hold, gap and request counters
COUNTER_TABLES = ("Receiver counters", "Block counters")
FX_ROW = "FEC, hold, gap and request counters"
SAMPLES = (0, 1, 3, 7)


def fail(problems, text):
    problems.append(text)


def read_tables(path):
    """Every list-table as (title, rows), each row a list of cell texts."""
    tables = []
    lines = open(path).read().splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        title = match.group(1).strip()
        if not title:
            for back in range(i - 1, 0, -1):
                if re.match(r"^[-=~]{3,}$", lines[back]) and back > 0:
                    title = lines[back - 1].strip()
                    break
        rows = []
        i += 1
        while i < len(lines) and (lines[i].startswith("   ") or not lines[i].strip()):
            line = lines[i]
            row_start = re.match(r"^   \* - (.*)$", line)
            cell_start = re.match(r"^     - (.*)$", line)
            if row_start:
                rows.append([row_start.group(1).strip()])
            elif cell_start and rows:
                rows[-1].append(cell_start.group(1).strip())
            elif line.strip() and rows and not line.strip().startswith(":"):
                rows[-1][-1] += " " + line.strip()
            i += 1
        tables.append((title, rows))
    return tables


def read_header(path):
    """Plain defines as integers and function-like defines as (params, expression)."""
    values = {}
    macros = {}
    sections = {}
    section = ""
    for line in open(path):
        heading = re.match(r"/\* (.*) \*/", line.strip())
        if heading:
            section = heading.group(1)
            continue
        match = re.match(r"#define\s+(HFH_\w+)\(([^)]*)\)\s+(.*)$", line)
        if match:
            params = [p.strip() for p in match.group(2).split(",")]
            macros[match.group(1)] = (params, match.group(3).strip())
            sections[match.group(1)] = section
            continue
        match = re.match(r"#define\s+(HFH_\w+)\s+(.+?)\s*(/\*.*)?$", line)
        if match:
            text = re.sub(r"(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", match.group(2))
            try:
                values[match.group(1)] = int(eval(text, {"__builtins__": {}}))
            except (SyntaxError, NameError, TypeError):
                continue
            sections[match.group(1)] = section
    return values, macros, sections


def doc_address(text):
    """'0x0400 + 0x20 p' as (base, [(coefficient, variable), ...])."""
    terms = [t.strip() for t in text.split("+")]
    base = int(terms[0], 16)
    scaled = []
    for term in terms[1:]:
        match = re.match(r"^(0x[0-9A-Fa-f]+|\d+)\s+(\w+)$", term)
        if not match:
            raise ValueError("address term %r" % term)
        scaled.append((int(match.group(1), 0), match.group(2)))
    return base, scaled


def macro_value(macro, args):
    params, expression = macro
    text = re.sub(r"(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
    return int(eval(text, {"__builtins__": {}}, dict(zip(params, args))))


def field_prefix(name):
    if name.startswith("PROF_"):
        return "PROF"
    if name.startswith("IRQ_"):
        return "IRQ"
    return name


def check(problems):
    tables = read_tables(DOC)
    values, macros, sections = read_header(HEADER)
    maps = [rows for title, rows in tables if title in ("Register map", "Registers of the hold, gap, FEC and request units")]
    if len(maps) != 2:
        fail(problems, "%s: expected the tables 'Register map' and 'Registers of later "
             "units', found %d" % (DOC, len(maps)))
        return
    documented = set()
    fx_names = None

    for rows in maps:
        header_row = rows[0]
        if header_row[:2] != ["Address", "Name"]:
            fail(problems, "register table header %r not parsed" % header_row)
            continue
        for row in rows[1:]:
            if len(row) < 5:
                fail(problems, "register row %r not parsed" % row)
                continue
            address, name, access, reset, fields = row[:5]
            if " to " in address:
                continue
            names = re.findall(r"``(\w+)``", name)
            if not names:
                group = GROUP_MACROS.get(name)
                if group is None:
                    fail(problems, "register row %r has no name" % name)
                    continue
                names = [group]
                if name == FX_ROW:
                    fx_names = re.findall(r"``(\w+)``", fields)
            addresses = [a.strip() for a in address.split(",")]
            if len(addresses) != len(names):
                fail(problems, "row %r: %d addresses for %d names" % (name, len(addresses),
                                                                     len(names)))
                continue
            for text, reg in zip(addresses, names):
                documented.add("HFH_" + reg)
                try:
                    base, scaled = doc_address(text)
                except ValueError as error:
                    fail(problems, "%s: %s" % (reg, error))
                    continue
                key = "HFH_" + reg
                if not scaled:
                    if values.get(key) != base:
                        fail(problems, "%s: header %s, register map 0x%04X" % (
                            key, hex(values[key]) if key in values else "missing", base))
                elif key not in macros:
                    fail(problems, "%s: array macro missing in the header" % key)
                elif len(macros[key][0]) != len(scaled):
                    fail(problems, "%s: %d macro parameters, register map has %d" % (
                        key, len(macros[key][0]), len(scaled)))
                else:
                    for sample in SAMPLES:
                        args = [sample + k for k in range(len(scaled))]
                        expect = base + sum(c * a for (c, _), a in zip(scaled, args))
                        got = macro_value(macros[key], args)
                        if got != expect:
                            fail(problems, "%s%s: header 0x%04X, register map 0x%04X" % (
                                key, tuple(args), got, expect))

                # Reset value, where the register map gives a number
                if re.match(r"^0x[0-9A-Fa-f]+$", reset) and int(reset, 16) != 0:
                    expect = int(reset, 16)
                    for suffix in ("_RESET", "_VALUE"):
                        if key + suffix in values:
                            if values[key + suffix] != expect:
                                fail(problems, "%s%s: header 0x%08X, register map 0x%08X" % (
                                    key, suffix, values[key + suffix], expect))
                            break
                    else:
                        fail(problems, "%s: reset value 0x%08X missing in the header" % (
                            key, expect))

                # Single-bit fields
                for bit, field in re.findall(r"(?<![:\d])(\d+) ``(\w+)``", fields):
                    field_key = "HFH_%s_%s" % (field_prefix(reg), field)
                    if values.get(field_key) != 1 << int(bit):
                        fail(problems, "%s: header %s, register map bit %s" % (
                            field_key, values.get(field_key, "missing"), bit))

    # Every address in the header's register sections is in the register map
    for key, section in sections.items():
        if section in ("REGISTERS", "REGISTER ARRAYS") and key not in documented:
            fail(problems, "%s: in the header but not in the register map" % key)

    # Counter indexes
    counter_lists = []
    for title, rows in tables:
        if title in COUNTER_TABLES:
            counter_lists.append((title, [re.findall(r"``(\w+)``", r[1])[0] for r in rows[1:]
                                          if re.findall(r"``(\w+)``", r[1])]))
    if len(counter_lists) != len(COUNTER_TABLES):
        fail(problems, "counter tables %s not all found" % (COUNTER_TABLES,))
    if fx_names is None:
        fail(problems, "row %r not found" % FX_ROW)
    else:
        counter_lists.append((FX_ROW, fx_names))
    totals = {"Receiver counters": "HFH_LINE_COUNTERS", "Block counters": "HFH_BLOCK_COUNTERS",
              FX_ROW: "HFH_FX_COUNTERS"}
    for title, names in counter_lists:
        for index, name in enumerate(names):
            if values.get("HFH_CNT_" + name) != index:
                fail(problems, "HFH_CNT_%s: header %s, %s index %d" % (
                    name, values.get("HFH_CNT_" + name, "missing"), title, index))
        if values.get(totals[title]) != len(names):
            fail(problems, "%s: header %s, %s lists %d" % (
                totals[title], values.get(totals[title], "missing"), title, len(names)))
    listed = {"HFH_CNT_" + n for _, names in counter_lists for n in names}
    for key in values:
        if key.startswith("HFH_CNT_") and key not in listed:
            fail(problems, "%s: in the header but in no counter table" % key)


def main():
    problems = []
    try:
        check(problems)
    except (OSError, ValueError, IndexError) as error:
        problems.append(str(error))
    for text in problems:
        print("check_regs: " + text)
    if problems:
        print("check_regs: FAIL (%d mismatches)" % len(problems))
        return 1
    print("check_regs: PASS (%s matches %s)" % (HEADER, DOC))
    return 0


if __name__ == "__main__":
    sys.exit(main())
