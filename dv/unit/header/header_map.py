#!/usr/bin/env python3
"""Pair every define of the C register header with a constant of the RTL register package.

Only names are read here. The C compiler evaluates the defines and the SV testbench the constants.
"""

import argparse
import pathlib
import re
import sys

GUARD = "LRS_REGS_H"
DEFINE = re.compile(r"^#define\s+(?P<name>LRS_\w+)\s+(?P<value>\S+)(?:\s+/\*.*\*/)?\s*$")
LOCALPARAM = re.compile(r"^\s*localparam\s+(?P<type>[^=]*?)\s*\b(?P<name>[A-Za-z]\w*)\s*=")


def squash(name):
    return name.replace("_", "").upper()


def read_header(path):
    names = []
    in_comment = False
    for line_no, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text or (text.startswith("/*") and text.endswith("*/")):
            continue
        if text.startswith("/*"):
            in_comment = True
            continue
        if text in (f"#ifndef {GUARD}", f"#define {GUARD}", "#endif"):
            continue
        match = DEFINE.match(text)
        if not match:
            sys.exit(f"{path}:{line_no}: line not understood: {text}")
        names.append(match.group("name"))
    if len(set(names)) != len(names):
        sys.exit(f"{path}: a define is repeated")
    if not names:
        sys.exit(f"{path}: no define found")
    return names


def read_package(path):
    params = {}
    for line_no, line in enumerate(path.read_text().splitlines(), 1):
        if not re.match(r"^\s*localparam\b", line):
            continue
        match = LOCALPARAM.match(line)
        if not match:
            sys.exit(f"{path}:{line_no}: localparam not understood")
        params[match.group("name")] = re.sub(r"\s+", " ", match.group("type"))
    by_key = {}
    for name in params:
        if squash(name) in by_key:
            sys.exit(f"{path}: {name} and {by_key[squash(name)]} differ only in case or underscores")
        by_key[squash(name)] = name
    return params, by_key


def pair(defines, params, by_key, package):
    checks = []
    used = set()
    for define in defines:
        stem = define[len("LRS_"):]
        candidates = []
        if squash(stem) in by_key and params[by_key[squash(stem)]] != "bit_pos_t":
            candidates.append((by_key[squash(stem)], "value"))
        for suffix, kind in (("_POS", "pos"), ("_MASK", "mask")):
            base = by_key.get(squash(stem[: -len(suffix)])) if stem.endswith(suffix) else None
            if base and params[base] == "bit_pos_t":
                candidates.append((base, kind))
        if len(candidates) != 1:
            sys.exit(f"{define}: {'no' if not candidates else 'more than one'} package constant "
                     "matches it")
        name, kind = candidates[0]
        if kind == "value":
            expression = f"{package}::{name}"
        elif kind == "pos":
            expression = f"{package}::{name}"
        else:
            width = f"{package}::{name}W" if f"{name}W" in params else "1"
            expression = f"field_mask({package}::{name}, {width})"
        checks.append((define, expression))
        used.add((name, kind))

    missing = []
    for name, kind in params.items():
        wanted = ["pos", "mask"] if kind == "bit_pos_t" else ["value"]
        missing += [f"{name} ({what})" for what in wanted if (name, what) not in used]
    if missing:
        sys.exit("package constants missing from the header: " + ", ".join(missing))
    return checks


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--header", default="sw/lrs_regs.h")
    parser.add_argument("--package", default="rtl/pkg/lrs_regs_pkg.sv")
    parser.add_argument("--out", required=True, help="folder for the table and the include")
    args = parser.parse_args()

    header = pathlib.Path(args.header)
    package = pathlib.Path(args.package)
    defines = read_header(header)
    params, by_key = read_package(package)
    module = re.search(r"^\s*package\s+(\w+)\s*;", package.read_text(), re.M)
    if not module:
        sys.exit(f"{package}: no package declaration")
    checks = pair(defines, params, by_key, module.group(1))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    table = [
        "#include <stdint.h>",
        "#include <string.h>",
        f'#include "{header.resolve()}"',
        "",
        "#ifdef __cplusplus",
        'extern "C" {',
        "#endif",
        "",
        "static const struct {",
        "  const char *name;",
        "  uint64_t value;",
        "} header_defines[] = {",
    ]
    table += [f'    {{"{define}", (uint64_t)({define})}},' for define in defines]
    table += [
        "};",
        "",
        "int lrs_header_count(void) {",
        "  return (int)(sizeof header_defines / sizeof header_defines[0]);",
        "}",
        "",
        "int lrs_header_find(const char *name) {",
        "  for (int i = 0; i < lrs_header_count(); i++)",
        "    if (strcmp(header_defines[i].name, name) == 0) return i;",
        "  return -1;",
        "}",
        "",
        "uint64_t lrs_header_value(int index) {",
        "  return header_defines[index].value;",
        "}",
        "",
        "#ifdef __cplusplus",
        "}",
        "#endif",
        "",
    ]
    (out / "header_table.c").write_text("\n".join(table))
    include = [f'check("{define}", 64\'({expression}));' for define, expression in checks]
    (out / "header_checks.svh").write_text("\n".join(include) + "\n")
    (out / "header.f").write_text(
        f"-f dv/unit/header/header.f\n+incdir+{out}\n{out / 'header_table.c'}\n")


if __name__ == "__main__":
    main()
