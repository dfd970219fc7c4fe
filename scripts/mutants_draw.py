#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
SOURCE = ROOT / "dv/mutants/random_source.txt"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]

# Shared files are not unit RTL and take no mutants
SHARED = re.compile(r"^dn_(pkg|top|recip|recip_seed|ram_1p|ram_1r1w|rtl)$|_if$")

# Sub-modules whose unit is not their name prefix
UNIT_OF = {"dn_mul2": "dn_inv", "dn_add2": "dn_inv", "dn_inv2": "dn_inv"}

# Units whose unit tests live with another unit
TESTED_IN = {"dn_slot": "dn_cfg", "dn_seq": "dn_cfg"}

CONTROL = re.compile(
    r"state|valid|ready|busy|enable|_en\b|\ben\b|count|cnt|acquire|release|done|start|"
    r"last|pending|commit|epoch|owner|phase|req\b|ack\b|grant|lock|full|empty|ptr|head|tail|"
    r"abort|late|flush|close",
    re.IGNORECASE,
)
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import|module|endmodule|parameter|localparam|input|output|logic|wire|"
    r"typedef|function|endfunction|task|endtask|assert|assume|cover|property|endproperty|"
    r"generate|endgenerate|genvar|for\s*\(|\$)"
    r"|\$(error|fatal|display|clog2)|\bassert\b|\brst_n\b"
)
ENABLE = re.compile(r"^(\s*(?:assign\s+)?)(\w*(?:_en|_valid|_ready|_we|enable|_req)\w*)(\s*(?:<=|=)\s*)(.+);(.*)$")


# Fault operators, in a fixed order; each returns the mutated line or None
def invert_condition(text):
    match = re.search(r"\b(if|while)\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match:
        return None
    return text[: match.start(2)] + "!(" + match.group(2) + ")" + text[match.end(2) :]


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match or "===" in text or "!==" in text:
        return None
    swapped = "!=" if match.group(0) == "==" else "=="
    return text[: match.start()] + swapped + text[match.end() :]


def constant_off_by_one(text):
    code = text.split("//")[0]
    for match in re.finditer(r"(\d+'[dh])([0-9a-fA-F]+)\b|(?<![\w'.])(\d+)(?![\w'.])", code):
        if match.group(1):
            base = 16 if match.group(1)[-1] in "hH" else 10
            value = int(match.group(2), base) + 1
            new = match.group(1) + (format(value, "x") if base == 16 else str(value))
        else:
            if "[" in code[: match.start()] and "]" in code[match.end() :]:
                continue
            new = str(int(match.group(3)) + 1)
        return text[: match.start()] + new + text[match.end() :]
    return None


def swap_and_or(text):
    match = re.search(r"&&|\|\||(?<![&|'])[&|](?![&|=])", text)
    if not match:
        return None
    swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
    return text[: match.start()] + swapped + text[match.end() :]


def drop_term(text):
    # Remove the last operand of a binary +, -, ^, && or || at its own nesting level
    code = text.split("//")[0]
    for match in reversed(list(re.finditer(r" (\+|-|\^|&&|\|\|) ", code))):
        depth = 0
        end = match.end()
        while end < len(code):
            char = code[end]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif char in ";,?:" and depth == 0:
                break
            end += 1
        if end > match.end():
            return text[: match.start()] + text[end:]
    return None


def stuck_enable(text):
    match = ENABLE.match(text)
    if not match or "<=" in match.group(4) or "==" in match.group(4):
        return None
    value = "'0" if match.group(4).strip() not in ("'0", "1'b0", "0") else "'1"
    return match.group(1) + match.group(2) + match.group(3) + value + ";" + match.group(5)


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap == and !=", swap_equality),
    ("constant off by one", constant_off_by_one),
    ("swap & and |", swap_and_or),
    ("drop a term", drop_term),
    ("stuck enable", stuck_enable),
]


def unit_of(path):
    stem = path.stem
    if stem in UNIT_OF:
        return UNIT_OF[stem]
    parts = stem.split("_")
    return "_".join(parts[:2])


def candidates():
    control, datapath = [], []
    for path in sorted((ROOT / "rtl").glob("dn_*.sv")):
        if SHARED.search(path.stem):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.search(text):
                continue
            if not any(operator(text) for _, operator in OPERATORS):
                continue
            entry = f"rtl/{path.name}:{number}"
            (control if CONTROL.search(text) else datapath).append(entry)
    return control, datapath


def shuf(entries, count):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={SOURCE}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def write_source():
    # Hex digits of a SHA-256 chain from a fixed seed, so the file can be rebuilt exactly
    digest = b"Dunite-MMSE mutants"
    lines = ["Generated by scripts/mutants_draw.py as the shuf random source."]
    for _ in range(1024):
        digest = hashlib.sha256(digest).digest()
        lines.append(digest.hex())
    SOURCE.parent.mkdir(parents=True, exist_ok=True)
    SOURCE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()

    if TABLE.exists():
        print(f"{TABLE.relative_to(ROOT)} exists, and the draw is made once", file=sys.stderr)
        return 1
    if not SOURCE.is_file():
        write_source()
        print(f"wrote {SOURCE.relative_to(ROOT)}")

    # Draw half the lines from control logic and half from the datapath
    control, datapath = candidates()
    print(f"candidates: {len(control)} control lines, {len(datapath)} datapath lines")
    drawn = shuf(control, args.count // 2) + shuf(datapath, args.count - args.count // 2)

    rows = []
    for index, entry in enumerate(drawn, start=1):
        file, number = entry.rsplit(":", 1)
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        applicable = [(name, op(text)) for name, op in OPERATORS if op(text)]
        name, new = applicable[index % len(applicable)]
        unit = unit_of(pathlib.Path(file))
        test = f"test-{TESTED_IN.get(unit, unit)}"
        if not (ROOT / "dv/unit" / TESTED_IN.get(unit, unit)).is_dir():
            test = "test-top"
        kind = "control" if entry in control else "datapath"
        rows.append([f"M{index:02d}", file, number, text.strip(), new.strip(), unit, test])
        print(f"M{index:02d} {kind:8} {file}:{number} {name} -> {test}")

    # Write the table with a generated-file header
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as table:
        table.write("# Generated by scripts/mutants_draw.py. Rows are only ever added.\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"wrote {TABLE.relative_to(ROOT)} with {len(rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
