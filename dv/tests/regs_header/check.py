#!/usr/bin/env python3
"""Register header check: sw/include/cor_regs.h against the register package."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "cor_regs_pkg.sv"
TYPES = ROOT / "rtl" / "cor_pkg.sv"
HEADER = ROOT / "sw" / "include" / "cor_regs.h"

ENUMS = ("cor_mode_e", "cor_inst_state_e", "cor_fault_e", "cor_commit_e")
HELPERS = {"COR_INST_REG": "(i, offset)"}


class ParseError(Exception):
    pass


def sv_number(text):
    """Value of an integer or sized SystemVerilog literal."""
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ParseError(f"not a literal: {text}")


def parse_package(path):
    """Every localparam of the register package, keyed by name."""
    values = {}
    in_package = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("//"):
            continue
        if text == "package cor_regs_pkg;":
            in_package = True
            continue
        if text == "endpackage":
            in_package = False
            continue
        match = re.fullmatch(r"localparam\s+(int|logic\s*\[[\w+\-]+:0\])\s+(\w+)\s*=\s*([^;]+);", text)
        if not match or not in_package:
            raise ParseError(f"{path.name}:{number}: cannot parse: {text}")
        name = match.group(2)
        if name in values:
            raise ParseError(f"{path.name}:{number}: {name} defined twice")
        try:
            values[name] = sv_number(match.group(3))
        except ParseError as error:
            raise ParseError(f"{path.name}:{number}: {error}") from None
    return values


def parse_enums(path):
    """Members of the enums software sees, from the shared type package."""
    text = path.read_text()
    values = {}
    for enum in ENUMS:
        match = re.search(r"typedef\s+enum\s+logic\s*\[\d+:0\]\s*\{([^}]*)\}\s*" + enum + r"\s*;", text)
        if not match:
            raise ParseError(f"{path.name}: enum {enum} not found")
        for item in match.group(1).split(","):
            item = item.strip()
            member = re.fullmatch(r"(\w+)\s*=\s*(\S+)", item)
            if not member:
                raise ParseError(f"{path.name}: {enum}: cannot parse member: {item}")
            values[member.group(1)] = sv_number(member.group(2))
    return values


def expected_macros(package, enums):
    """Header macros implied by the packages."""
    macros = {}
    for name, value in package.items():
        if name.endswith("_LSB"):
            field = name[: -len("_LSB")]
            width_name = field + "_W"
            if width_name not in package:
                raise ParseError(f"{name} has no {width_name}")
            width = package[width_name]
            macros[f"COR_{field}_SHIFT"] = value
            macros[f"COR_{field}_MASK"] = ((1 << width) - 1) << value
        elif name.endswith("_W") and name[: -len("_W")] + "_LSB" in package:
            continue
        else:
            macros[f"COR_{name}"] = value
    for name, value in enums.items():
        if f"COR_{name}" in macros:
            raise ParseError(f"enum member {name} clashes with a register name")
        macros[f"COR_{name}"] = value
    return macros


def parse_header(path):
    """Object-like macros of the header, keyed by name."""
    macros = {}
    in_comment = False
    guard = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text or text.startswith("//"):
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if text in ("#ifndef COR_REGS_H", "#define COR_REGS_H", "#endif"):
            guard.append(text)
            continue
        if text in ("#include <stdint.h>",):
            continue
        helper = re.fullmatch(r"#define\s+(\w+)(\([^)]*\))\s+\S.*", text)
        if helper:
            if HELPERS.get(helper.group(1)) != helper.group(2).replace(" ", "").replace(",", ", "):
                raise ParseError(f"{path.name}:{number}: unknown helper macro: {text}")
            continue
        match = re.fullmatch(r"#define\s+(COR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)[uU]", text)
        if not match:
            raise ParseError(f"{path.name}:{number}: cannot parse: {text}")
        name = match.group(1)
        if name in macros:
            raise ParseError(f"{path.name}:{number}: {name} defined twice")
        macros[name] = int(match.group(2), 0)
    if guard != ["#ifndef COR_REGS_H", "#define COR_REGS_H", "#endif"]:
        raise ParseError(f"{path.name}: include guard incomplete: {guard}")
    return macros


def main():
    print(f"reading {PACKAGE.relative_to(ROOT)} and {TYPES.relative_to(ROOT)}")
    try:
        package = parse_package(PACKAGE)
        enums = parse_enums(TYPES)
        expected = expected_macros(package, enums)
        print(f"reading {HEADER.relative_to(ROOT)}")
        header = parse_header(HEADER)
    except (OSError, ParseError) as error:
        print(f"error: {error}")
        print("TEST FAILED")
        return 1

    print(f"{len(expected)} macros expected, {len(header)} found")
    errors = []
    for name in sorted(set(expected) - set(header)):
        errors.append(f"missing in header: {name} = {expected[name]:#x}")
    for name in sorted(set(header) - set(expected)):
        errors.append(f"not in the packages: {name} = {header[name]:#x}")
    for name in sorted(set(expected) & set(header)):
        if expected[name] != header[name]:
            errors.append(f"{name}: header {header[name]:#x}, package {expected[name]:#x}")
    if len(expected) < 100:
        errors.append(f"only {len(expected)} macros expected, the package looks truncated")

    for error in errors:
        print(f"error: {error}")
    if errors:
        print(f"TEST FAILED ({len(errors)} mismatches)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
