#!/usr/bin/env python3
# =============================================================================
# mutate.py : pick the fault for one drawn line and print its table row
# =============================================================================
import re
import sys

path, line_no, ident = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split("\n")[line_no - 1]
code = text.split("//")[0]

for spec in open("dv/mutants/operators.txt"):
    if spec.startswith("#") or not spec.strip():
        continue
    name, pattern, repl = spec.rstrip("\n").split("\t")
    if re.search(pattern, code):
        new = re.sub(pattern, repl, code, count=1) + text[len(code):]
        if new != text:
            break
else:
    sys.exit(1)

unit = re.sub(r"^rtl/cou_|\.sv$", "", path).split("_")[0]
print("\t".join([ident, path, str(line_no), unit, text.strip(), new.strip(), "tbd"]))
