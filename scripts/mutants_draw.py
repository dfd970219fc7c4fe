#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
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
SHARED = re.compile(r"^dn_(pkg|top|recip|recip_seed|rsqrt_seed|ram_1p|ram_1r1w|rtl)$|_if$")

# Sub-modules whose unit is not their name prefix
UNIT_OF = {"dn_mul2": "dn_inv", "dn_add2": "dn_inv", "dn_inv2": "dn_inv", "dn_rsqrt": "dn_cinv"}

# Test that a new row of each unit runs against, by its name in scripts/run_tests.py
DEFAULT_TEST = {
    "dn_cfg": "dn_cfg/tb_dn_cfg_small",
    "dn_slot": "dn_cfg/tb_dn_cfg_small",
    "dn_seq": "dn_cfg/tb_dn_cfg_small",
    "dn_hin": "dn_hin/tb_dn_hin",
    "dn_cinv": "dn_cinv/tb_dn_cinv_n8",
    "dn_wht": "dn_wht/tb_dn_wht",
    "dn_gram": "dn_gram/tb_dn_gram",
    "dn_inv": "dn_inv/tb_dn_inv_psize8",
    "dn_filt": "dn_filt/tb_filt",
    "dn_wbank": "dn_wbank/tb_wbank",
    "dn_rx": "dn_rx/tb_dn_rx",
    "dn_eq": "dn_eq/tb_dn_eq_half",
    "dn_out": "dn_out/tb_dn_out",
    "top": "top/carrier_l2/layout",
}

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


def candidates(patterns=None):
    control, datapath = [], []
    for path in sorted((ROOT / "rtl").glob("dn_*.sv")):
        if SHARED.search(path.stem):
            continue
        if patterns and not any(fnmatch.fnmatch(f"rtl/{path.name}", p) for p in patterns):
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


def read_rows(path):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    return [dict(zip(COLUMNS, l.split("\t"))) for l in lines[1:]]


def make_row(number, entry, kind):
    file, line = entry.rsplit(":", 1)
    text = (ROOT / file).read_text().splitlines()[int(line) - 1]
    applicable = [(name, op(text)) for name, op in OPERATORS if op(text)]
    name, new = applicable[number % len(applicable)]
    unit = unit_of(pathlib.Path(file))
    test = DEFAULT_TEST.get(unit, DEFAULT_TEST["top"])
    print(f"M{number:02d} {kind:8} {file}:{line} {name} -> {test}")
    return [f"M{number:02d}", file, line, text.strip(), new.strip(), unit, test]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="add rows to bring the table back to --count")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--files", action="append", metavar="GLOB",
                        help="draw only from RTL files that match, such as rtl/dn_wht*.sv")
    args = parser.parse_args()
    table = args.table.resolve()

    if table.exists() and not args.add:
        print(f"{table.name} exists, and the draw is made once (use --add to top it up)", file=sys.stderr)
        return 1
    if args.add and not table.exists():
        print(f"{table.name} does not exist, so there is nothing to add to", file=sys.stderr)
        return 1
    if not SOURCE.is_file():
        write_source()
        print(f"wrote {SOURCE.relative_to(ROOT)}")

    # Count the rows kept and leave their lines out of the draw
    rows = read_rows(table) if args.add else []
    table_text = table.read_text() if args.add else ""
    taken = {(r["file"], r["old"]) for r in rows}
    kept_control = sum(1 for r in rows if CONTROL.search(r["old"]))
    need = args.count - len(rows)
    if need <= 0:
        print(f"{table.name} holds {len(rows)} rows, none to add")
        return 0
    need_control = min(need, max(0, args.count // 2 - kept_control))
    print(f"kept: {kept_control} control and {len(rows) - kept_control} datapath rows, "
          f"adding {need_control} control and {need - need_control} datapath rows")

    # Draw the lines from control logic and the datapath
    control, datapath = candidates(args.files)
    line_text = lambda e: (ROOT / e.rsplit(":", 1)[0]).read_text().splitlines()[int(e.rsplit(":", 1)[1]) - 1]
    control = [e for e in control if (e.rsplit(":", 1)[0], line_text(e).strip()) not in taken]
    datapath = [e for e in datapath if (e.rsplit(":", 1)[0], line_text(e).strip()) not in taken]
    print(f"candidates: {len(control)} control lines, {len(datapath)} datapath lines")
    drawn = [(e, "control") for e in shuf(control, need_control)]
    drawn += [(e, "datapath") for e in shuf(datapath, need - need_control)]

    # Number new rows after every id drawn before, including rows that have left
    drawn_before = [int(m) for m in re.findall(r"^# Highest id drawn: M(\d+)", table_text, re.MULTILINE)]
    first = max([int(r["id"][1:]) for r in rows] + drawn_before + [args.count if args.add else 0]) + 1
    added = [make_row(number, entry, kind) for number, (entry, kind) in enumerate(drawn, start=first)]

    # Write the table with a generated-file header
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w") as out:
        out.write("# Generated by scripts/mutants_draw.py. The test column names the test run against each row.\n")
        out.write(f"# Highest id drawn: M{first + len(added) - 1:02d}\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")
        for row in added:
            out.write("\t".join(row) + "\n")
    print(f"wrote {table.name} with {len(rows) + len(added)} rows, {len(added)} of them new")
    return 0


if __name__ == "__main__":
    sys.exit(main())
