#!/usr/bin/env python3
"""Register header check: sw/include/cor_regs.h against the register package,
the register map, candidate words and plan fault rules of doc/interface.rst,
and a C compiler."""

import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "cor_regs_pkg.sv"
TYPES = ROOT / "rtl" / "cor_pkg.sv"
TREE_TYPES = ROOT / "rtl" / "cor_tree_pkg.sv"
HEADER = ROOT / "sw" / "include" / "cor_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Candidate word fields of the specification and the macro of each
CAND_FIELDS = {
    ("HEAD1", 15, 0): "CAND_HEAD1_TIME",
    ("HEAD2", 10, 0): "CAND_HEAD2_DM",
    ("HEAD2", 13, 11): "CAND_HEAD2_WIDTH",
    ("HEAD2", 31, 16): "CAND_HEAD2_SNR",
    ("HEAD3", 15, 0): "CAND_HEAD3_PEAKS",
    ("HEAD3", 31, 16): "CAND_HEAD3_EXTENT",
}

# Tree register fields of the specification and the macro of each
TREE_FIELDS = {
    ("TREE_MODE", 0, 0): "TREE_MODE_ENABLE",
    ("TREE_MODE", 28, 16): "TREE_MODE_CHANS",
    ("TREE_ENTRIES", 16, 0): "TREE_ENTRIES_COUNT",
    ("TREE_PLAN", 31, 6): "TREE_PLAN_OFFSET",
    ("TREE_STATE", 31, 12): "TREE_STATE_OFFSET",
    ("TREE_FAULT", 16, 0): "TREE_FAULT_ENTRY",
    ("TREE_FAULT", 26, 24): "TREE_FAULT_RULE",
}

ENUMS = ("cor_mode_e", "cor_inst_state_e", "cor_fault_e", "cor_commit_e", "cor_trig_refuse_e")
TREE_ENUMS = ("cor_plan_rule_e",)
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


def parse_enums(path, enums):
    """Members of the enums software sees, from a type package."""
    text = path.read_text()
    values = {}
    for enum in enums:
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


def parse_spec(path):
    """Register offsets, candidate word and tree register fields, and plan fault rules of the specification."""
    registers = {}
    fields = {}
    rules = set()
    section = None
    tree_register = None
    in_rules = False
    row = re.compile(r"(0x[0-9A-Fa-f]+)\s+([A-Z0-9_./]+)\s+(RO|RW|WO|W1C)\b")
    word = re.compile(r"(HEAD[0-3])\s+\[(\d+):(\d+)\]\s+(\S.*)")
    bits = re.compile(r"\[(\d+)(?::(\d+))?\]")
    for line in path.read_text().splitlines():
        if line.startswith("Global registers:"):
            section = "COR_REG_"
        elif line.startswith("Instance registers, at "):
            section = "COR_INST_"
        elif re.match(r"[A-Z][a-z]", line) and not line.startswith("Offset"):
            section = None

        # Rule numbers of the plan fault table
        if line.startswith("Rule  The entry or job faults when"):
            in_rules = True
        elif in_rules and re.match(r"[A-Z][a-z]", line):
            in_rules = False
        rule = re.match(r"(\d+)\s+\S", line)
        if in_rules and rule:
            rules.add(int(rule.group(1)))

        # Fields of a tree register row and its continuation lines
        match = row.match(line)
        if match:
            tree_register = match.group(2) if section == "COR_INST_" and match.group(2).startswith("TREE_") else None
        elif not line.startswith(" "):
            tree_register = None
        if tree_register:
            for found in bits.finditer(line):
                msb = int(found.group(1))
                lsb = int(found.group(2)) if found.group(2) else msb
                key = (tree_register, msb, lsb)
                if key not in TREE_FIELDS:
                    raise ParseError(f"{path.name}: {tree_register} field [{msb}:{lsb}] has no macro name")
                fields[TREE_FIELDS[key]] = key
        if match and section:
            offset = int(match.group(1), 16)
            name = match.group(2)
            if name.endswith("_LO/HI"):
                stem = name[: -len("_LO/HI")]
                names = [(stem + "_LO", offset), (stem + "_HI", offset + 4)]
            elif name.endswith("0..3"):
                stem = name[: -len("0..3")]
                names = [(f"{stem}{k}", offset + 4 * k) for k in range(4)]
            else:
                names = [(name, offset)]
            for entry, address in names:
                key = section + entry
                if key in registers:
                    raise ParseError(f"{path.name}: register {key} listed twice")
                registers[key] = address
        match = word.match(line)
        if match and "zero" not in match.group(4):
            key = (match.group(1), int(match.group(2)), int(match.group(3)))
            if key in CAND_FIELDS:
                fields[CAND_FIELDS[key]] = key
    return registers, fields, rules


def spec_errors(spec_registers, spec_fields, spec_rules, rule_values, header):
    """Differences between the specification and the header."""
    errors = []
    if len(spec_registers) < 60:
        errors.append(f"only {len(spec_registers)} registers found in the specification")
    for name, address in sorted(spec_registers.items()):
        if name not in header:
            errors.append(f"specification register {name} missing in header")
        elif header[name] != address:
            errors.append(f"{name}: header {header[name]:#x}, specification {address:#x}")
    for field in sorted(set(CAND_FIELDS.values()) - set(spec_fields)):
        errors.append(f"candidate field {field} not found in the specification")
    for field in sorted(set(TREE_FIELDS.values()) - set(spec_fields)):
        errors.append(f"tree register field {field} not found in the specification")
    rule_codes = {value for value in rule_values.values() if value}
    if not spec_rules:
        errors.append("no plan fault rule found in the specification")
    elif spec_rules != rule_codes:
        errors.append(f"plan fault rules {sorted(spec_rules)} of the specification, "
                      f"{sorted(rule_codes)} in the tree package")
    for field, (_, msb, lsb) in sorted(spec_fields.items()):
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        if header.get(f"COR_{field}_SHIFT") != lsb or header.get(f"COR_{field}_MASK") != mask:
            errors.append(f"{field}: header does not place it at [{msb}:{lsb}]")
    return errors


def compile_errors(header):
    """Compile the header as C and check a few values with static assertions."""
    compiler = shutil.which(os.environ.get("CC", "cc")) or shutil.which("gcc")
    if not compiler:
        return ["no C compiler found, the header cannot be compiled"]
    probes = [
        ("COR_INST_REG(3, COR_INST_CAND_POP)", header["COR_INST_BASE"] + 3 * header["COR_INST_STRIDE"] +
         header["COR_INST_CAND_POP"]),
        ("COR_INST_REG(0, COR_INST_CAND_HEAD3)", header["COR_INST_BASE"] + header["COR_INST_CAND_HEAD3"]),
        ("COR_CAND_HEAD2_SNR_MASK >> COR_CAND_HEAD2_SNR_SHIFT", 0xFFFF),
    ]
    source = ['#include "cor_regs.h"']
    for number, (expression, value) in enumerate(probes):
        source.append(f'_Static_assert(({expression}) == {value:#x}u, "probe {number}");')
    source.append("int main(void) { return (int)(COR_ID_VALUE == 0u); }")
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / "probe.c"
        path.write_text("\n".join(source) + "\n")
        command = [compiler, "-std=c11", "-Wall", "-Wextra", "-Werror", "-pedantic", "-fsyntax-only",
                   f"-I{HEADER.parent}", str(path)]
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return [f"C compile failed: {line}" for line in (result.stderr or result.stdout).splitlines()[:5]] or \
            ["C compile failed"]
    return []


def main():
    print(f"reading {PACKAGE.relative_to(ROOT)}, {TYPES.relative_to(ROOT)} and {TREE_TYPES.relative_to(ROOT)}")
    try:
        package = parse_package(PACKAGE)
        enums = parse_enums(TYPES, ENUMS)
        rule_values = parse_enums(TREE_TYPES, TREE_ENUMS)
        if set(enums) & set(rule_values):
            raise ParseError(f"enum members defined twice: {sorted(set(enums) & set(rule_values))}")
        expected = expected_macros(package, {**enums, **rule_values})
        print(f"reading {HEADER.relative_to(ROOT)}")
        header = parse_header(HEADER)
        print(f"reading {SPEC.relative_to(ROOT)}")
        spec_registers, spec_fields, spec_rules = parse_spec(SPEC)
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

    print(f"{len(spec_registers)} registers, {len(spec_fields)} candidate and tree register fields and "
          f"{len(spec_rules)} plan fault rules in the specification")
    errors += spec_errors(spec_registers, spec_fields, spec_rules, rule_values, header)
    print("compiling the header as C")
    errors += compile_errors(header)

    for error in errors:
        print(f"error: {error}")
    if errors:
        print(f"TEST FAILED ({len(errors)} mismatches)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
