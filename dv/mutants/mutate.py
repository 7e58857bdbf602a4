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

# Unit testbench that must catch a fault in each file
UNIT_OF = [
    ("cou_axi_port", "axi_port"),
    ("cou_addr_map", "axi_port"),
    ("cou_qos", "qos_arb"),
    ("cou_regs", "regs"),
    ("cou_apb_cdc", "regs"),
    ("cou_col_sched", "col_sched"),
    ("cou_timing", "timing"),
    ("cou_cmd_arb", "timing"),
    ("cou_phy_if", "timing"),
    ("cou_wbuf", "datapath"),
    ("cou_rdpath", "datapath"),
    ("cou_secded", "datapath"),
    ("cou_refresh", "refresh"),
    ("cou_row_gen", "row_gen"),
    ("cou_train", "maint"),
    ("cou_drift", "maint"),
    ("cou_maint", "maint"),
]
name = path.split("/")[-1]
unit = next(u for prefix, u in UNIT_OF if name.startswith(prefix))
print("\t".join([ident, path, str(line_no), unit, text.strip(), new.strip(), "unit:" + unit]))
