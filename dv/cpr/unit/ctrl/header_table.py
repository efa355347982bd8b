#!/usr/bin/env python3
"""Reads the carrier recovery's register header and writes its registers, fields and field values as SystemVerilog functions."""

import argparse
import re
import sys

PREFIX = "CYB_CPR_"
ACCESS_CODES = {"RO": 0, "RW": 1, "WO": 2, "W1C": 3}
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\([^)]*\))?\s*(.*?)\s*$")
NUMBER = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|[0-9]+)[uU]?\s*\)?$")
# Macros that describe no register: the include guard and the count that
# software uses with the offset helpers.
HELPERS = {"CYB_CPR_REGS_H", "CYB_CPR_CNT_COUNT"}


def fail(message):
    print(f"header_table: {message}", file=sys.stderr)
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def read_defines(path):
    text = strip_comments(open(path, encoding="ascii").read())
    text = text.replace("\\\n", " ")
    defines = {}
    for line in text.splitlines():
        match = DEFINE.match(line)
        if not match:
            continue
        name, params, value = match.groups()
        if params is not None:
            continue
        if name in defines:
            fail(f"{name} is defined twice")
        defines[name] = value
    return defines


def number(name, value):
    match = NUMBER.match(value)
    if not match:
        fail(f"{name} = '{value}' is not a number")
    return int(match.group(1), 0)


def parse(path):
    defines = read_defines(path)
    used = set(HELPERS)
    access_names = {}
    for code in ACCESS_CODES:
        macro = f"{PREFIX}ACCESS_{code}"
        if macro not in defines:
            fail(f"{macro} is missing")
        access_names[macro] = code
        used.add(macro)

    registers = []
    for name, value in defines.items():
        if name.startswith(PREFIX) and name.endswith("_OFFSET"):
            registers.append((number(name, value), name[len(PREFIX):-len("_OFFSET")]))
            used.add(name)
    registers.sort()
    names = [name for _, name in registers]

    table = []
    for offset, reg in registers:
        access_macro = f"{PREFIX}{reg}_ACCESS"
        reset_macro = f"{PREFIX}{reg}_RESET"
        for macro in (access_macro, reset_macro):
            if macro not in defines:
                fail(f"{macro} is missing")
            used.add(macro)
        access = defines[access_macro]
        if access not in access_names:
            fail(f"{access_macro} = '{access}' is no access type")
        entry = {
            "name": reg,
            "offset": offset,
            "access": ACCESS_CODES[access_names[access]],
            "reset": number(reset_macro, defines[reset_macro]),
            "fields": [],
        }
        # A longer register name that starts with this one owns its own macros.
        longer = [other for other in names if other != reg and other.startswith(reg + "_")]
        prefix = f"{PREFIX}{reg}_"
        for macro in defines:
            if not (macro.startswith(prefix) and macro.endswith("_SHIFT")):
                continue
            if any(macro.startswith(f"{PREFIX}{other}_") for other in longer):
                continue
            field = macro[len(prefix):-len("_SHIFT")]
            mask_macro = f"{prefix}{field}_MASK"
            if mask_macro not in defines:
                fail(f"{mask_macro} is missing")
            used.update((macro, mask_macro))
            entry["fields"].append(
                (field, number(macro, defines[macro]), number(mask_macro, defines[mask_macro])))
        if not entry["fields"]:
            fail(f"register {reg} has no field")
        table.append(entry)

    # Named values of a field, such as the pilot periods of EST.PSEL, are
    # the remaining macros that start with a field's name.
    values = []
    for index, entry in enumerate(table):
        for field, shift, mask in entry["fields"]:
            prefix = f"{PREFIX}{entry['name']}_{field}_"
            for macro in defines:
                if macro in used or not macro.startswith(prefix):
                    continue
                value = number(macro, defines[macro])
                if (value << shift) & ~mask:
                    fail(f"{macro} = {value} does not fit its field")
                used.add(macro)
                values.append((index, field, macro[len(prefix):], value))

    stray = sorted(set(defines) - used)
    if stray:
        fail("macros that belong to no register: " + ", ".join(stray))
    return table, values


def emit(table, values, source, out):
    fields = [(index, field) for index, entry in enumerate(table) for field in entry["fields"]]
    lines = [f"// Registers and fields of {source}, written by header_table.py", ""]
    lines.append(f"localparam int HDR_NUM_REGS = {len(table)};")
    lines.append(f"localparam int HDR_NUM_FIELDS = {len(fields)};")
    lines.append(f"localparam int HDR_NUM_VALUES = {len(values)};")
    lines.append("")

    def function(kind, name, items):
        lines.append(f"function automatic {kind} {name}(input int index);")
        lines.append("  case (index)")
        for index, value in enumerate(items):
            lines.append(f"    {index}: return {value};")
        empty = '""' if kind == "string" else "0"
        lines.append(f"    default: return {empty};")
        lines.append("  endcase")
        lines.append("endfunction")
        lines.append("")

    function("string", "hdr_reg_name", [f'"{e["name"]}"' for e in table])
    function("bit [31:0]", "hdr_reg_offset", [f"32'h{e['offset']:08X}" for e in table])
    function("bit [31:0]", "hdr_reg_reset", [f"32'h{e['reset']:08X}" for e in table])
    function("int", "hdr_reg_access", [str(e["access"]) for e in table])
    function("int", "hdr_field_reg", [str(index) for index, _ in fields])
    function("string", "hdr_field_name", [f'"{field[0]}"' for _, field in fields])
    function("int", "hdr_field_shift", [str(field[1]) for _, field in fields])
    function("bit [31:0]", "hdr_field_mask", [f"32'h{field[2]:08X}" for _, field in fields])
    function("int", "hdr_value_reg", [str(v[0]) for v in values])
    function("string", "hdr_value_field", [f'"{v[1]}"' for v in values])
    function("string", "hdr_value_name", [f'"{v[2]}"' for v in values])
    function("bit [31:0]", "hdr_value", [f"32'h{v[3]:08X}" for v in values])
    out.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("header")
    parser.add_argument("output")
    args = parser.parse_args()
    table, values = parse(args.header)
    with open(args.output, "w", encoding="ascii") as out:
        emit(table, values, args.header, out)
    print(f"header_table: {len(table)} registers, "
          f"{sum(len(e['fields']) for e in table)} fields, {len(values)} field values")


if __name__ == "__main__":
    main()
