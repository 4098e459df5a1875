#!/usr/bin/env python3
"""Compare every constant of sw/erd_regs.h with the same name in rtl/erd_pkg.sv."""
import re
import sys

def sv_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d*)'([hHdDbB])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2).lower()])
    return int(text, 0)

package = open("rtl/erd_pkg.sv").read()
values = {}
for name, value in re.findall(r"\b([A-Z][A-Z0-9_]+)\s*=\s*([0-9]*'?[hHdDbB]?[0-9a-fA-F_]+)\s*[;,\n]", package):
    try:
        values[name] = sv_value(value)
    except ValueError:
        pass

checked = failed = 0
for name, value in re.findall(r"#define ERD_([A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", open("sw/erd_regs.h").read()):
    checked += 1
    if name not in values:
        print(f"FAIL ERD_{name}: no constant {name} in erd_pkg")
        failed += 1
    elif values[name] != int(value, 0):
        print(f"FAIL ERD_{name}: header {value}, package {values[name]}")
        failed += 1
print(f"header: {checked - failed} passed, {failed} failed")
sys.exit(1 if failed or checked == 0 else 0)
