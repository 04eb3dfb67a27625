#!/usr/bin/env python3
# ============================================================================
# make_mutant.py : model copy with one deliberate fault, and its file list
# ============================================================================
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
MODEL = HERE.parent / "vfw_parser_model.svh"


def main():
    name, out = sys.argv[1], Path(sys.argv[2])
    text = MODEL.read_text()
    if name != "none":
        rows = [line.split("\t") for line in (HERE / "mutants.tsv").read_text().splitlines()
                if line and not line.startswith("#")]
        match = [row for row in rows if row[0] == name]
        if len(match) != 1:
            sys.exit(f"no mutant {name}")
        _, old, new = match[0]
        if old not in text:
            sys.exit(f"mutant {name}: text not found in the model")
        text = text.replace(old, new, 1)
    out.mkdir(parents=True, exist_ok=True)
    (out / "vfw_parser_model_mut.svh").write_text(text)
    (out / "files.f").write_text("\n".join([
        "rtl/vfw_pkg.sv",
        f"+incdir+{out}",
        "+incdir+dv/unit/parser",
        "dv/unit/parser/tb_check/vfw_parser_mut_pkg.sv",
        "dv/unit/parser/tb_check/vfw_parser_stub.sv",
        "dv/unit/parser/vfw_parser_tb_pkg.sv",
        "dv/unit/parser/vfw_parser_if.sv",
        "dv/unit/parser/vfw_parser_tb.sv",
    ]) + "\n")


if __name__ == "__main__":
    main()
