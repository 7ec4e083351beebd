#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from table import DEFAULT_TABLE, ROOT, UNITS, Row, TableError, format_row, read_table, unit_files

# Kind rule, statement forms and operator patterns
CONTROL = r"(^|_)(valid|ready|en|enable|req|state|count|cnt|ptr|grant|ack|busy|done|full|empty|" \
          r"credits?|pending|push|pop|load|we)(_[qdio])?$"
HANDSHAKE = r"(^|_)(valid|ready|en|enable|req)(_[qdio])?$"
LOGIC = r"&&|\|\||[=!]=|(?<![<>])[<>]=?(?![<>])|^!"
SIGNAL = r"(?<![\w:'])[a-z]\w*\b(?!::|')"
FORMS = {"if": r"((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?)",
         "assign": r"((?:assign\s+)?(?:[\w:]+:\s+)?(?:[\w.]|\[[^\]]*\])+\s*<?=\s*)(?!=)(.*)(;)"}
SWAPS = {"==": "!=", "!=": "==", "===": "!==", "!==": "===", "<": "<=", "<=": "<", ">": ">=",
         ">=": ">", "'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0", "+": "-", "-": "+"}
BIT = r"1'b[01]|(?<!\w)'[01](?![\w'])"
NUMBER = r"(?:(\d+)'[dD](\d+)|(?<![\w'$.])(\d+)(?![\w'.]))(?![^\[]*\])"
BINARY = r"(?:(?<=[\w)\]])|(?<=[\w)\]] ))"
TERM = r"\s*[!~]?(?:::|[\w.']|\[[^\]]*\]|\([^()]*\))+"
ARM = r"(?:::|[^?:()\[\]]|\[[^\]]*\]|\([^()]*\))+"
END = r"(?=\s*(?:\)|$))"
OR_TERM = r"^((?:(?!\|\|).)*?)\s*\|\|" + TERM + r"(?=\s*(?:\|\||[?:)]|$))"
BAR_TERM = r"^([^|]*?)" + BINARY + r"\s*\|" + TERM + r"(?=\s*(?:\||&&|[?:)]|$))"


def swap(match):
    return SWAPS[match.group()]


def off_by_one(match):
    width, value = int(match.group(1) or 0), int(match.group(2) or match.group(3))
    step = -1 if width and value == (1 << width) - 1 else 1
    return f"{width}'d{value + step}" if width else str(value + step)


OPERATIONS = {
    "eq_ne": lambda text: re.sub(r"===|!==|==|!=", swap, text, 1),
    "lt_le": lambda text: re.sub(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", swap, text, 1),
    "and_or": lambda text: text.replace("&&", "||", 1),
    "or_drop": lambda text: re.sub(OR_TERM if "||" in text else BAR_TERM, r"\1", text, 1),
    "ternary_swap": lambda text: re.sub(rf"\?\s*({ARM})\s*:(?!:)\s*({ARM}){END}", lambda match:
                                        f"? {match[2].strip()} : {match[1].strip()}", text, 1),
    "reset_value": lambda text: re.sub(BIT, swap, text, 1) if re.search(BIT, text)
    else re.sub(NUMBER, off_by_one, text, 1),
    "bit_swap": lambda text: re.sub(BIT, swap, text, 1),
    "invert_condition": lambda text: f"!({text})",
    "const_off_by_one": lambda text: re.sub(NUMBER, off_by_one, text, 1),
    "drop_not": lambda text: re.sub(r"!(?!=)|~(?![&|^])", "", text, 1),
    "add_sub": lambda text: re.sub(BINARY + r"[+-](?![+:=-])(?![^\[]*\])", swap, text, 1),
    "and_xor_to_or": lambda text: re.sub(BINARY + r"(&(?!&)|\^(?!~))", "|", text, 1),
    "stuck_at_zero": lambda text: "1'b0",
    "invert_data": lambda text: f"~({text})",
}
NEEDS = {"reset_value": "reset", "invert_condition": "if", "stuck_at_zero": "handshake",
         "invert_data": "signal"}
OPERATORS = [line.split("\t")[0] for line in (Path(__file__).parent / "operators").open()
             if line.strip() and not line.startswith("#")]


def candidates(path):
    skip, reset, previous = 0, False, ";"
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        text = text.strip()
        guard = re.match(r"`if(n)?def\s+(SYNTHESIS|FORMAL|VERILATOR|SIMULATION)\b", text)
        skip += bool(guard or skip and re.match(r"`if(n)?def", text))
        skip -= bool(skip and text.startswith("`endif"))
        continued = re.search(r"[-+*/&|^?:(,=<>!~]$", previous)
        previous = text if text and not text.startswith("//") else previous
        reset = bool(re.match(r"if\s*\(\s*!\s*rst_n", text)) or reset and not text.startswith("end")
        form = next((form for form in FORMS if re.fullmatch(FORMS[form], text)), None)
        if skip or continued or not form or re.search(r"//|'\{|\$|rst_n", text):
            continue
        head, expression, tail = re.fullmatch(FORMS[form], text).groups()
        target = re.findall(r"\w+", re.sub(r"\[.*?\]", "", head))[-1] if form == "assign" else ""
        control = form == "if" or re.search(CONTROL, target) or re.search(LOGIC, expression)
        site = {"reset": reset, "if": form == "if", "handshake": re.search(HANDSHAKE, target),
                "signal": not control and target and re.search(SIGNAL, expression)}
        for name in OPERATORS if expression.count("(") == expression.count(")") else []:
            new = OPERATIONS[name](expression)
            if new != expression and site.get(NEEDS.get(name), True):
                yield number, "control" if control else "data", name, text, head + new + tail
                break


def run(*command, stdin=None):
    return subprocess.run(command, input=stdin, capture_output=True, text=True, check=True).stdout


parser = argparse.ArgumentParser(description="Draw mutant lines and append them to the table.")
parser.add_argument("--seed", required=True)
parser.add_argument("--control", type=int, default=15, help="control rows to draw")
parser.add_argument("--data", type=int, default=15, help="data rows to draw")
parser.add_argument("--table", type=Path, default=DEFAULT_TABLE)
parser.add_argument("--units", default="", help="draw only from these units, separated by spaces "
                    "or commas (all units by default)")
parser.add_argument("--files", default="", help="draw only from these files of the units, "
                    "separated by spaces or commas (every file by default)")
parser.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
args = parser.parse_args()
units = [unit for unit in re.split(r"[\s,]+", args.units) if unit]
files = [path for path in re.split(r"[\s,]+", args.files) if path]
try:
    if [unit for unit in units if unit not in UNITS]:
        raise TableError(f"unknown units {[unit for unit in units if unit not in UNITS]}")
    known = {path for unit in units or UNITS for path in unit_files(unit)}
    if [path for path in files if path not in known]:
        raise TableError(f"files outside the units {[path for path in files if path not in known]}")

    # Collect the lines that the table does not hold yet
    _, rows = read_table(args.table)
    taken = {(row.file, row.old) for row in rows}
    pool = ["\t".join([unit, path, str(number), *rest]) for unit in units or UNITS
            for path in unit_files(unit) if not path.endswith("_pkg.sv")
            and (not files or path in files)
            for number, *rest in candidates(path) if (path, rest[2]) not in taken]
    print(f"draw: {len(pool)} candidate lines", file=sys.stderr)

    # Shuffle with bytes made from the seed and take the first lines of each kind
    source = ROOT / "build" / "mutants" / ("random-" + re.sub(r"\W+", "-", args.seed) + ".bin")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{args.seed}\n{counter}".encode()).digest()
                                for counter in range((1 << 20) // 32)))
    shuffled = [line.split("\t") for line in run("shuf", f"--random-source={source}",
                                                 stdin="\n".join(pool) + "\n").splitlines()]
    chosen = [cells for kind in ("control", "data")
              for cells in [cells for cells in shuffled if cells[3] == kind][:getattr(args, kind)]]
    if len(chosen) < args.control + args.data:
        raise TableError(f"{len(chosen)} candidate lines for {args.control + args.data} rows")

    # Number the rows after the last id and note the draw above them
    chosen.sort(key=lambda cells: (list(UNITS).index(cells[0]), cells[1], int(cells[2])))
    start = max(int(row.id[1:]) for row in rows) + 1
    lines = [format_row(Row(f"M{start + index:02d}", *cells)) for index, cells in enumerate(chosen)]
    head = run("git", "-C", str(ROOT), "rev-parse", "--short=12", "HEAD").strip()
    dirty = run("git", "-C", str(ROOT), "status", "--porcelain", "--", "rtl").strip()
    lines.insert(0, f"# draw {args.table.read_text().count('# draw ') + 1}: seed \"{args.seed}\", "
                 f"commit {head}{' with uncommitted rtl changes' if dirty else ''}, "
                 f"{run('shuf', '--version').splitlines()[0]}, {args.control} control and "
                 f"{args.data} data rows{' of units ' + ' '.join(units) if units else ''}"
                 f"{' in ' + ' '.join(files) if files else ''}, "
                 f"M{start:02d} to M{start + len(chosen) - 1:02d}")
    if not args.dry_run:
        with args.table.open("a") as handle:
            handle.write("\n".join(lines) + "\n")
    print("\n".join(lines) if args.dry_run else f"draw: appended {len(chosen)} rows to {args.table}",
          flush=True)
except (TableError, subprocess.CalledProcessError, OSError) as error:
    sys.exit(f"error: {error}")
