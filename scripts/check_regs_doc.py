#!/usr/bin/env python3
"""Register tables of doc/interface.rst against sw/lth_cpr_regs.h."""

import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
DOC = os.path.join(ROOT, "doc/interface.rst")
HEADER = os.path.join(ROOT, "sw/lth_cpr_regs.h")
PREFIX = "LTH_CPR_"
ACCESS = ("RO", "RW", "W1C")

# Header names that do not follow REGISTER_FIELD. Each one names the register
# and field of the document whose mask it holds.
MASK_ALIASES = {
    "IRQ_MASK": "STATUS_ALL",
}

errors = []


def error(message):
    errors.append(message)


def parse_int(text):
    text = text.strip().rstrip("u").rstrip("U")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


# Document

def section(lines, title):
    """Lines of the section with this title, up to the next title of its level,
    as (index of its first line in the file, lines)."""
    for i in range(len(lines) - 1):
        if lines[i].strip() == title and re.fullmatch(r"-+", lines[i + 1].strip() or "x"):
            end = len(lines)
            for j in range(i + 2, len(lines) - 1):
                if re.fullmatch(r"-{3,}", lines[j + 1].strip()) and lines[j].strip():
                    end = j
                    break
            return i + 2, lines[i + 2:end]
    sys.exit(f"check_regs_doc: no section '{title}' in {DOC}")


def simple_tables(lines, first):
    """Every reStructuredText simple table: (header cells, rows of cells)."""
    tables = []
    i = 0
    while i < len(lines):
        if not re.fullmatch(r"=+( +=+)+", lines[i].rstrip()):
            i += 1
            continue
        border = lines[i].rstrip()
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
        borders = [i]
        j = i + 1
        while j < len(lines) and len(borders) < 3:
            if lines[j].rstrip() == border:
                borders.append(j)
            j += 1
        if len(borders) < 3:
            sys.exit(f"check_regs_doc: table at line {first + i + 1} of {DOC} has no closing border")

        def cells(line):
            out = []
            for k, (start, end) in enumerate(spans):
                stop = spans[k + 1][0] if k + 1 < len(spans) else len(line)
                out.append(line[start:stop].strip())
            return out, line[:spans[0][0]].strip()

        header = [c for c in cells(lines[borders[0] + 1])[0]]
        rows = []
        for k in range(borders[1] + 1, borders[2]):
            line = lines[k].rstrip()
            if not line:
                continue
            row, outside = cells(line)
            if outside:
                error(f"doc line {first + k + 1}: text left of the table")
            rows.append((first + k + 1, row))
        tables.append((header, rows))
        i = borders[2] + 1
    return tables


def find_table(tables, header):
    found = [rows for head, rows in tables if head == header]
    if len(found) != 1:
        sys.exit(f"check_regs_doc: expected one table headed {header}, found {len(found)}")
    return found[0]


def merge_rows(rows, key_column):
    """Joins continuation lines (empty key cell) onto the row above."""
    merged = []
    for number, row in rows:
        if row[key_column]:
            merged.append([number, list(row)])
        elif not merged:
            error(f"doc line {number}: continuation line before any row")
        else:
            for c, text in enumerate(row):
                if text:
                    merged[-1][1][c] = (merged[-1][1][c] + " " + text).strip()
    return merged


def parse_registers(rows):
    registers = []
    previous_offset = -1
    for number, (offset_text, name_text, access, fields_text) in merge_rows(rows, 1):
        reg = {"line": number, "fields": [], "value": None, "count": 1, "stride": 0}
        m = re.fullmatch(r"0x([0-9A-Fa-f]{3})", offset_text)
        if not m:
            error(f"doc line {number}: cannot read offset '{offset_text}'")
            continue
        reg["offset"] = int(m.group(1), 16)
        if reg["offset"] <= previous_offset:
            error(f"doc line {number}: offset 0x{reg['offset']:03X} is not ascending")
        previous_offset = reg["offset"]
        m = re.fullmatch(r"``([A-Z0-9_]+)(\[i\])?``", name_text)
        if not m:
            error(f"doc line {number}: cannot read register name '{name_text}'")
            continue
        reg["name"] = m.group(1)
        table = bool(m.group(2))
        if access not in ACCESS:
            error(f"doc line {number}: unknown access '{access}'")
        reg["access"] = access

        if table:
            m = re.search(r"``i = 0 \.\. (\d+)`` at ``0x([0-9A-Fa-f]+) \+ (\d+)\*i``", fields_text)
            if not m:
                error(f"doc line {number}: table register without its index range")
                continue
            reg["count"] = int(m.group(1)) + 1
            reg["stride"] = int(m.group(3))
            if int(m.group(2), 16) != reg["offset"]:
                error(f"doc line {number}: base 0x{m.group(2)} differs from the offset")
            fields_text = fields_text[:m.start()] + fields_text[m.end():]

        m = re.fullmatch(r"``0x([0-9A-Fa-f]{8})``", fields_text)
        if m:
            reg["value"] = int(m.group(1), 16)
            registers.append(reg)
            continue

        items = list(re.finditer(r"\[(\d+)(?::(\d+))?\]([^\[]*)", fields_text))
        if items and fields_text[:items[0].start()].strip():
            error(f"doc line {number}: text before the first field")
        for item in items:
            high = int(item.group(1))
            low = int(item.group(2)) if item.group(2) else high
            named = re.match(r"\s*``([A-Z0-9_]+)``", item.group(3))
            field = {
                "name": named.group(1) if named else None,
                "high": high,
                "low": low,
                "text": item.group(3),
            }
            value = re.search(r"``[A-Z0-9_]+`` \((\d+)\)", item.group(3))
            field["value"] = int(value.group(1)) if value else None
            if low > high or high > 31:
                error(f"doc line {number}: bad bit range [{high}:{low}]")
            reg["fields"].append(field)
        if not items:
            # A register without fields is one 32-bit value, which only a
            # read-only counter can be
            if access != "RO":
                error(f"doc line {number}: {reg['name']} has no fields and is not read-only")
            reg["fields"].append({"name": None, "high": 31, "low": 0, "text": fields_text,
                                  "value": None})
        used = 0
        for field in reg["fields"]:
            bits = ((1 << (field["high"] - field["low"] + 1)) - 1) << field["low"]
            if used & bits:
                error(f"doc line {number}: fields of {reg['name']} overlap")
            used |= bits
        registers.append(reg)
    return registers


def parse_field_table(rows, registers):
    """Attaches each row's reset value and legal range to its register field."""
    slots = []
    for reg in registers:
        for field in reg["fields"]:
            slots.append((reg, field))
    for number, (name_text, reset_text, meaning) in merge_rows(rows, 0):
        m = re.fullmatch(r"``([A-Z0-9_]+)(\[i\])?``", name_text)
        if not m:
            error(f"doc line {number}: cannot read field name '{name_text}'")
            continue
        name = m.group(1)
        m_reset = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)( \(\d\))?", reset_text)
        if not m_reset:
            error(f"doc line {number}: cannot read reset value '{reset_text}'")
            continue
        target = None
        for reg, field in slots:
            if "reset" in field:
                continue
            if field["name"] == name or (field["name"] is None and reg["name"] == name
                                         and len(reg["fields"]) == 1):
                target = field
                break
        if target is None:
            error(f"doc line {number}: field {name} is in no register of the map")
            continue
        target["reset"] = parse_int(m_reset.group(1))
        target["legal"] = meaning
        target["row"] = number
        width = target["high"] - target["low"] + 1
        if not -(1 << (width - 1)) <= target["reset"] < (1 << width):
            error(f"doc line {number}: reset {target['reset']} of {name} does not fit {width} bits")


def zero_reset_registers(lines, registers):
    """Registers that the sentence '... are 0 after reset.' names."""
    text = " ".join(line.strip() for line in lines)
    sentences = [s for s in re.split(r"(?<=\.)\s+", text) if "are 0 after reset" in s]
    if len(sentences) != 1:
        error("doc: expected one sentence that names the registers that are 0 after reset")
        return set()
    names = set(re.findall(r"``([A-Z0-9_]+)``", sentences[0]))
    known = {reg["name"] for reg in registers}
    found = set()
    for name in names:
        matches = {r for r in known if r == name or re.fullmatch(name + r"\d", r)}
        if not matches:
            error(f"doc: '{name}' in the reset sentence is not a register")
        found |= matches
    return found


# Header

def parse_header():
    text = open(HEADER, encoding="utf-8").read()
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    defines = {}
    for number, line in enumerate(text.split("\n"), 1):
        line = line.strip()
        if not line or line in ("#endif",) or line.startswith("#ifndef "):
            continue
        m = re.fullmatch(r"#define ([A-Z0-9_]+)(\((\w)\))? +(.+)", line)
        if not m and re.fullmatch(r"#define [A-Z0-9_]+_H", line):
            continue
        if not m:
            error(f"header line {number}: cannot read '{line}'")
            continue
        name, argument, body = m.group(1), m.group(3), m.group(4)
        if not name.startswith(PREFIX):
            error(f"header line {number}: {name} lacks the prefix {PREFIX}")
            continue
        name = name[len(PREFIX):]
        if argument:
            a = re.escape(argument)
            f = re.fullmatch(r"\((0x[0-9A-Fa-f]+)u \+ (0x[0-9A-Fa-f]+|\d+)u \* \(unsigned\)\("
                             + a + r"\)\)", body)
            if not f:
                error(f"header line {number}: cannot read macro {name}({argument})")
                continue
            defines[name] = {"line": number, "base": parse_int(f.group(1)),
                             "stride": parse_int(f.group(2))}
        else:
            v = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", body)
            if not v:
                error(f"header line {number}: cannot read value '{body}'")
                continue
            defines[name] = {"line": number, "value": parse_int(v.group(1))}
    return defines


# Comparison

def main():
    lines = open(DOC, encoding="utf-8").read().split("\n")
    first, regs_lines = section(lines, "Registers")
    tables = simple_tables(regs_lines, first)
    registers = parse_registers(find_table(tables, ["Offset", "Register", "Access", "Fields"]))
    parse_field_table(find_table(tables, ["Field", "Reset", "Legal values and meaning"]),
                      registers)
    zero = zero_reset_registers(regs_lines, registers)
    header = parse_header()
    used = set()

    def take(name, expected, what):
        if name not in header:
            error(f"header has no {PREFIX}{name} for {what}")
            return
        used.add(name)
        actual = header[name].get("value")
        if actual != expected:
            shown = "none" if actual is None else f"0x{actual:X}"
            error(f"{PREFIX}{name} is {shown}, the document gives 0x{expected:X} for {what}")

    by_name = {reg["name"]: reg for reg in registers}
    latency = re.search(r"``LATENCY`` is (\d+)", "\n".join(lines))
    if not latency:
        error("doc: no sentence '``LATENCY`` is N'")

    # Counters of both polarizations share one macro per name
    groups = {}
    for reg in registers:
        m = re.fullmatch(r"([A-Z_]+?)(\d)", reg["name"])
        if m:
            groups.setdefault(m.group(1), []).append((int(m.group(2)), reg))
    for base, members in groups.items():
        members.sort(key=lambda item: item[0])
        if [index for index, _ in members] != list(range(len(members))):
            error(f"doc: copies of {base} are not numbered from 0")
        macro = header.get(base)
        if not macro or "base" not in macro:
            error(f"header has no macro {PREFIX}{base}(p)")
            continue
        used.add(base)
        for index, reg in members:
            address = macro["base"] + index * macro["stride"]
            if address != reg["offset"]:
                error(f"{PREFIX}{base}({index}) is 0x{address:03X}, the document gives "
                      f"0x{reg['offset']:03X}")
    if groups:
        counts = {len(members) for members in groups.values()}
        if len(counts) != 1:
            error("doc: the per-polarization registers differ in number")
        else:
            take("POLS", counts.pop(), "the number of polarization copies")

    # Offsets, fields and reset values
    for reg in registers:
        name = reg["name"]
        grouped = any(reg is r for members in groups.values() for _, r in members)
        if reg["count"] > 1:
            macro = header.get(name)
            if not macro or "base" not in macro:
                error(f"header has no macro {PREFIX}{name}(i)")
            else:
                used.add(name)
                if (macro["base"], macro["stride"]) != (reg["offset"], reg["stride"]):
                    error(f"{PREFIX}{name}(i) is 0x{macro['base']:03X} + {macro['stride']}*i, "
                          f"the document gives 0x{reg['offset']:03X} + {reg['stride']}*i")
            count_name = {"WEIGHT": "WEIGHTS", "PILOT_SEQ": "PILOT_SEQ_LEN"}.get(name)
            if count_name is None:
                error(f"doc: no header count is known for table {name}")
            else:
                take(count_name, reg["count"], f"the entries of {name}")
        elif not grouped:
            take(name, reg["offset"], f"the offset of {name}")

        if reg["value"] is not None:
            take(name + "_VALUE", reg["value"], f"the value of {name}")
            continue

        reset = 0
        reset_known = True
        for field in reg["fields"]:
            width = field["high"] - field["low"] + 1
            mask = ((1 << width) - 1) << field["low"]
            if grouped:
                if mask != 0xFFFFFFFF:
                    error(f"doc: counter {name} is not one 32-bit field")
                continue
            if field["name"] is None or field["name"] == name:
                stem = MASK_ALIASES.get(name, name + "_VALUE")
            else:
                stem = f"{name}_{field['name']}"
            take(stem + "_MASK", mask, f"the mask of {name}.{field['name'] or 'value'}")
            if stem + "_SHIFT" in header:
                take(stem + "_SHIFT", field["low"], f"the shift of {name}.{field['name']}")
            elif field["low"] != 0 or (field["name"] and field["name"] != name):
                error(f"header has no {PREFIX}{stem}_SHIFT")
            if "reset" in field:
                reset |= (field["reset"] & ((1 << width) - 1)) << field["low"]
            else:
                reset_known = False
            # Limits the header gives for this field
            legal = field.get("legal", "")
            for suffix, pattern in (("_MIN", r"(\d+) to "), ("_MAX", r" to (\d+)")):
                for candidate in (stem + suffix, name + suffix):
                    if candidate in header and candidate not in used:
                        m = re.search(pattern, legal)
                        if not m:
                            error(f"doc: no range for {name}.{field['name']} behind "
                                  f"{PREFIX}{candidate}")
                        else:
                            take(candidate, int(m.group(1)), f"the limit of {name}")

        if name + "_RESET" in header or grouped:
            if reset_known and not grouped and name not in zero:
                take(name + "_RESET", reset, f"the reset value of {name}")
            elif name in zero:
                if any("reset" in f for f in reg["fields"]):
                    error(f"doc: {name} is in the field table and in the reset sentence")
                if grouped:
                    take("STATS_RESET", 0, f"the reset value of {name}")
                else:
                    take(name + "_RESET", 0, f"the reset value of {name}")
            else:
                error(f"doc gives no reset value of {name}")

    # Fixed values
    if "TIMING" in by_name and latency:
        fields = {f["name"]: f for f in by_name["TIMING"]["fields"]}
        if set(fields) != {"LATENCY", "D"} or fields["D"]["value"] is None:
            error("doc: TIMING must hold LATENCY and D with its value")
        else:
            value = (int(latency.group(1)) << fields["LATENCY"]["low"]) | (
                fields["D"]["value"] << fields["D"]["low"])
            take("TIMING_VALUE", value, "the value of TIMING")

    # Modulation codes
    mod = [f for f in by_name.get("MODE", {"fields": []})["fields"] if f["name"] == "MOD"]
    if mod and "legal" in mod[0]:
        for code, label in re.findall(r"(\d+) (\d+QAM)", mod[0]["legal"]):
            take(f"MOD_{label}", int(code), f"the code of {label}")

    # The loop shifts share one upper limit
    if "LOOP_SHIFT_MAX" in header:
        limits = set()
        for field in by_name.get("LOOP", {"fields": []})["fields"]:
            m = re.search(r" to (\d+)", field.get("legal", ""))
            if m:
                limits.add(int(m.group(1)))
        if len(limits) != 1:
            error("doc: KI and KP do not share one upper limit")
        else:
            take("LOOP_SHIFT_MAX", limits.pop(), "the upper limit of KI and KP")

    # STATUS_ALL_MASK covers every status bit
    if "STATUS" in by_name:
        mask = 0
        for field in by_name["STATUS"]["fields"]:
            mask |= ((1 << (field["high"] - field["low"] + 1)) - 1) << field["low"]
        take("STATUS_ALL_MASK", mask, "all STATUS bits")

    for name, define in sorted(header.items(), key=lambda item: item[1]["line"]):
        if name not in used:
            error(f"header line {define['line']}: {PREFIX}{name} has no counterpart in the document")

    for message in errors:
        print(f"check_regs_doc: {message}")
    if errors:
        print(f"check_regs_doc: {len(errors)} mismatch(es)")
        return 1
    print(f"check_regs_doc: {len(registers)} registers and {len(header)} header constants agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
