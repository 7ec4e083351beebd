#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import hashlib
import re
import shutil
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from table import (COLUMNS, DEFAULT_TABLE, HEADER, KINDS, ROOT, UNITS, Row, TableError,
                   format_row, read_table, unit_files)

OPERATORS_FILE = Path(__file__).resolve().parent / "operators"
DEFAULT_SEED = "kalsilite-llc mutants 1"
RANDOM_BYTES = 1 << 20

# Tokens of one line of SystemVerilog
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>(?:\d[\d_]*\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+
              | '[01xXzZ](?![\w'])
              | \d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$][\w$]*(?:::[A-Za-z_$][\w$]*)*)
  | (?P<macro>`\w+)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<<=|>>=|<->|->|==|!=|<=|>=|&&|\|\||<<|>>
         |\*\*|~&|~\||~\^|\^~|\+:|-:|\+\+|--|'\{|'\(|.)
""", re.X)

OPENERS = {"(", "[", "{", "'{", "'("}
CLOSERS = {")", "]", "}"}
KEYWORDS = {
    "assign", "automatic", "begin", "bit", "byte", "case", "casex", "casez", "const", "default",
    "do", "else", "end", "enum", "for", "foreach", "genvar", "if", "inout", "input", "int",
    "integer", "localparam", "logic", "longint", "output", "parameter", "priority", "real", "reg",
    "return", "shortint", "signed", "static", "string", "struct", "time", "type", "typedef",
    "union", "unique", "unique0", "unsigned", "var", "while", "wire",
}
SKIP_MACROS = {"SYNTHESIS", "FORMAL", "VERILATOR", "SIMULATION"}
SKIP_NAMES = {
    "assert", "assume", "cover", "restrict", "property", "sequence", "expect", "$error", "$fatal",
    "$warning", "$info", "$display", "$write", "$finish", "$stop", "$strobe", "$monitor",
}
BLOCK_OPEN = {"module": "module", "interface": "module", "package": "package",
              "function": "function", "task": "function", "class": "skip", "property": "skip",
              "sequence": "skip", "covergroup": "skip", "clocking": "skip"}
BLOCK_CLOSE = {"endmodule", "endinterface", "endpackage", "endfunction", "endtask", "endclass",
               "endproperty", "endsequence", "endgroup", "endclocking"}
QUALIFIERS = {"automatic", "default", "extern", "local", "protected", "pure", "static", "virtual"}
PROCEDURES = {"always": "proc", "always_comb": "proc", "always_ff": "proc",
              "always_latch": "proc", "initial": "skip", "final": "skip"}

# Name parts that mark control state and handshakes
CONTROL_WORDS = {
    "ack", "active", "balance", "boost", "budget", "busy", "cnt", "count", "counter", "credit",
    "credits", "deficit", "done", "empty", "en", "ena", "enable", "err", "error", "fire", "first",
    "flush", "found", "fresh", "full", "gnt", "grant", "head", "hit", "hold", "idle", "kill",
    "last", "lock", "locked", "lru", "match", "miss", "next", "overflow", "pending", "plru",
    "pointer", "pop", "ptr", "push", "rdy", "ready", "req", "request", "retry", "round", "sel",
    "select", "stall", "start", "state", "stop", "tail", "timer", "underflow", "valid", "victim",
    "vld", "wait", "we", "win", "winner",
}
DATA_WORDS = {
    "addr", "address", "check", "data", "ecc", "echo", "id", "image", "line", "mask", "op",
    "opcode", "owner", "payload", "poison", "rdata", "sharers", "strb", "strobe", "syndrome",
    "tag", "txn", "value", "wdata", "word",
}
NAME_SUFFIXES = {"d", "i", "n", "ni", "no", "o", "q"}
STUCK_WORDS = {"ack", "en", "ena", "enable", "fire", "gnt", "grant", "pop", "push", "rdy", "ready",
               "req", "request", "start", "valid", "vld", "we"}
BOOLEAN_OPS = {"==", "!=", "===", "!==", "<", "<=", ">", ">=", "&&", "||", "!"}
BIT_SWAP = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}


@dataclass
class Token:
    kind: str
    text: str


@dataclass
class Site:
    """One statement line and the part of it that operators may change."""
    file: str
    line: int
    raw: str
    code: str
    form: str
    start: int
    stop: int
    tokens: list
    lhs_names: list = field(default_factory=list)
    in_reset: bool = False
    kind: str = ""
    enum_target: bool = False

    def noun(self):
        return noun_of(self.lhs_names[-1]) if self.lhs_names else ""

    def region(self):
        return self.tokens[self.start:self.stop]

    def rebuild(self, region_text):
        before = "".join(token.text for token in self.tokens[:self.start])
        after = "".join(token.text for token in self.tokens[self.stop:])
        return before + region_text + after + self.raw[len(self.code):]


def tokenize(code):
    tokens = [Token(match.lastgroup, match.group()) for match in TOKEN.finditer(code)]
    if "".join(token.text for token in tokens) != code:
        raise ValueError(f"tokenizer lost text in: {code}")
    return tokens


def text_of(tokens):
    return "".join(token.text for token in tokens)


def significant(tokens):
    return [index for index, token in enumerate(tokens) if token.kind != "space"]


def depths(tokens):
    """Bracket depth before each token."""
    result = []
    depth = 0
    for token in tokens:
        if token.kind == "op" and token.text in CLOSERS:
            depth -= 1
        result.append(depth)
        if token.kind == "op" and token.text in OPENERS:
            depth += 1
    return result


def matching(tokens, index):
    """Index of the closer that matches the opener at index, or None."""
    depth = 0
    for position in range(index, len(tokens)):
        token = tokens[position]
        if token.kind == "op" and token.text in OPENERS:
            depth += 1
        elif token.kind == "op" and token.text in CLOSERS:
            depth -= 1
            if depth == 0:
                return position
    return None


def previous_significant(tokens, index):
    for position in range(index - 1, -1, -1):
        if tokens[position].kind != "space":
            return tokens[position]
    return None


def is_binary(tokens, index):
    before = previous_significant(tokens, index)
    if before is None:
        return False
    return before.kind in ("name", "number", "string") or before.text in CLOSERS


def is_constant(tokens):
    """Literal values, parameters and types only (parameters are CamelCase by house style)."""
    for index, token in enumerate(tokens):
        if token.kind == "name":
            before = previous_significant(tokens, index)
            if before is not None and before.text == ".":
                continue
            if token.text == "default" or token.text.endswith("_t") or token.text[:1].isupper():
                continue
            if "::" in token.text and token.text.split("::")[-1][:1].isupper():
                continue
            if token.text in ("$bits", "$clog2"):
                continue
            return False
        if token.kind == "macro":
            return False
    return True


def range_members(tokens):
    """Indices of tokens that set a part select's width: all of [7:0], the width of [base+:4]."""
    members = set()
    token_depths = depths(tokens)
    for index, token in enumerate(tokens):
        if token.text != "[":
            continue
        close = matching(tokens, index)
        if close is None:
            continue
        for position in range(index + 1, close):
            if token_depths[position] != token_depths[index] + 1:
                continue
            if tokens[position].text == ":":
                members.update(range(index + 1, close))
                break
            if tokens[position].text in ("+:", "-:"):
                members.update(range(position + 1, close))
                break
    return members


def bump_literal(text):
    """Add one to a literal, or subtract one at its maximum; None for x, z or reals."""
    compact = text.replace("_", "").replace(" ", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", compact)
    if match:
        width, sign, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits, radix)
        limit = (1 << int(width)) - 1 if width else None
        value = value - 1 if limit is not None and value >= limit else value + 1
        if value < 0:
            return None
        spelled = {2: "b", 8: "o", 10: "d", 16: "x"}[radix]
        new_digits = format(value, spelled)
        if radix == 16 and digits.isupper():
            new_digits = new_digits.upper()
        new_digits = new_digits.zfill(len(digits))
        return f"{width}'{sign}{base}{new_digits}"
    if re.fullmatch(r"\d+", compact):
        return str(int(compact) + 1)
    return None


# Operators, each taking a site and returning the new region text or None
def op_eq_ne(site):
    swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
    return replace_first(site.region(), lambda tokens, index: swap.get(tokens[index].text)
                         if tokens[index].kind == "op" else None)


def op_lt_le(site):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(site.region(), lambda tokens, index: swap.get(tokens[index].text)
                         if tokens[index].kind == "op" else None)


def op_and_or(site):
    return replace_first(site.region(), lambda tokens, index: "||"
                         if tokens[index].text == "&&" else None)


def op_or_drop(site):
    tokens = site.region()
    found = [index for index, token in enumerate(tokens) if token.text == "||"]
    operator = "||"
    if not found:
        found = [index for index, token in enumerate(tokens)
                 if token.text == "|" and is_binary(tokens, index)]
        operator = "|"
    if not found:
        return None
    first = found[0]
    token_depths = depths(tokens)
    level = token_depths[first]
    stops = {"||", "?", ":", ",", ";"} | ({"|", "&&"} if operator == "|" else set())
    end = len(tokens)
    for position in range(first + 1, len(tokens)):
        token = tokens[position]
        if token_depths[position] < level or (token.text in CLOSERS
                                              and token_depths[position] == level - 1):
            end = position
            break
        if token_depths[position] == level and token.text in stops:
            end = position
            break
    operand = [position for position in range(first + 1, end) if tokens[position].kind != "space"]
    if not operand:
        return None
    start = first
    while start > 0 and tokens[start - 1].kind == "space":
        start -= 1
    return text_of(tokens[:start]) + text_of(tokens[operand[-1] + 1:])


def op_ternary_swap(site):
    tokens = site.region()
    token_depths = depths(tokens)
    marks = [index for index, token in enumerate(tokens) if token.text == "?"]
    if not marks:
        return None
    mark = marks[0]
    level = token_depths[mark]
    nested = 0
    colon = None
    for position in range(mark + 1, len(tokens)):
        if token_depths[position] < level:
            return None
        if token_depths[position] == level and tokens[position].text == "?":
            nested += 1
        elif token_depths[position] == level and tokens[position].text == ":":
            if nested == 0:
                colon = position
                break
            nested -= 1
    if colon is None:
        return None
    end = len(tokens)
    for position in range(colon + 1, len(tokens)):
        if token_depths[position] < level or (token_depths[position] == level
                                              and tokens[position].text in (",", ";")):
            end = position
            break
    then_text = text_of(tokens[mark + 1:colon])
    else_text = text_of(tokens[colon + 1:end])
    if then_text.strip() == else_text.strip() or not then_text.strip() or not else_text.strip():
        return None

    def swapped(old, new):
        lead = old[:len(old) - len(old.lstrip())]
        trail = old[len(old.rstrip()):]
        return lead + new.strip() + trail

    return (text_of(tokens[:mark + 1]) + swapped(then_text, else_text) + ":"
            + swapped(else_text, then_text) + text_of(tokens[end:]))


def op_reset_value(site):
    tokens = site.region()
    if not site.in_reset or site.form != "assign" or not is_constant(tokens):
        return None
    for index, token in enumerate(tokens):
        if token.kind == "number":
            new = BIT_SWAP.get(token.text) or bump_literal(token.text)
            if new is None:
                return None
            return text_of(tokens[:index]) + new + text_of(tokens[index + 1:])
    return None


def op_bit_swap(site):
    return replace_first(site.region(), lambda tokens, index: BIT_SWAP.get(tokens[index].text)
                         if tokens[index].kind == "number" else None)


def op_invert_condition(site):
    if site.form != "if":
        return None
    text = text_of(site.region())
    lead = text[:len(text) - len(text.lstrip())]
    trail = text[len(text.rstrip()):]
    return f"{lead}!({text.strip()}){trail}"


def op_const_off_by_one(site):
    tokens = site.region()
    inside_range = range_members(tokens)

    def bump(tokens, index):
        token = tokens[index]
        if token.kind != "number" or index in inside_range or token.text in BIT_SWAP:
            return None
        if index + 1 < len(tokens) and tokens[index + 1].text in ("'(", "'"):
            return None
        return bump_literal(token.text)

    return replace_first(tokens, bump)


def op_drop_not(site):
    tokens = site.region()
    for index, token in enumerate(tokens):
        if token.text in ("!", "~") and not is_binary(tokens, index):
            rest = index + 1
            while rest < len(tokens) and tokens[rest].kind == "space":
                rest += 1
            if rest == len(tokens):
                return None
            return text_of(tokens[:index]) + text_of(tokens[rest:])
    return None


def op_add_sub(site):
    swap = {"+": "-", "-": "+"}
    tokens = site.region()
    inside_range = range_members(tokens)
    return replace_first(tokens, lambda tokens, index: swap.get(tokens[index].text)
                         if tokens[index].kind == "op" and is_binary(tokens, index)
                         and index not in inside_range else None)


def op_and_xor_to_or(site):
    return replace_first(site.region(), lambda tokens, index: "|"
                         if tokens[index].text in ("&", "^") and is_binary(tokens, index)
                         else None)


def op_stuck_at_zero(site):
    tokens = site.region()
    if site.form != "assign" or site.kind != "control" or site.noun() not in STUCK_WORDS:
        return None
    if site.enum_target:
        return None
    if is_constant(tokens):
        return None
    text = text_of(tokens)
    return text[:len(text) - len(text.lstrip())] + "1'b0"


def op_invert_data(site):
    tokens = site.region()
    if site.form not in ("assign", "return") or site.kind != "data" or is_constant(tokens):
        return None

    # Keep enum values out, since an inverted enum does not build
    if site.enum_target or re.search(r"_e\s*'\(", text_of(tokens)):
        return None
    text = text_of(tokens)
    return f"{text[:len(text) - len(text.lstrip())]}~({text.strip()})"


def replace_first(tokens, change):
    for index in range(len(tokens)):
        new = change(tokens, index)
        if new is not None and new != tokens[index].text:
            return text_of(tokens[:index]) + new + text_of(tokens[index + 1:])
    return None


OPERATORS = {
    "eq_ne": op_eq_ne,
    "lt_le": op_lt_le,
    "and_or": op_and_or,
    "or_drop": op_or_drop,
    "ternary_swap": op_ternary_swap,
    "reset_value": op_reset_value,
    "bit_swap": op_bit_swap,
    "invert_condition": op_invert_condition,
    "const_off_by_one": op_const_off_by_one,
    "drop_not": op_drop_not,
    "add_sub": op_add_sub,
    "and_xor_to_or": op_and_xor_to_or,
    "stuck_at_zero": op_stuck_at_zero,
    "invert_data": op_invert_data,
}


def read_operators(path=OPERATORS_FILE):
    names = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        name = text.split("\t")[0].strip()
        if name not in OPERATORS:
            raise TableError(f"{path}:{number}: no operator named '{name}'")
        names.append(name)
    return names


# Source scanning
def split_comments(lines):
    """Yield each line's code, and whether that code is whole (no block comment inside it)."""
    in_block = False
    for raw in lines:
        whole = not in_block
        code = []
        position = 0
        in_string = False
        cut = None
        while position < len(raw):
            pair = raw[position:position + 2]
            if in_block:
                if pair == "*/":
                    in_block = False
                    position += 2
                    code.append(" ")
                    continue
                position += 1
                continue
            char = raw[position]
            if in_string:
                code.append(char)
                if char == "\\":
                    code.append(raw[position + 1:position + 2])
                    position += 2
                    continue
                if char == '"':
                    in_string = False
                position += 1
                continue
            if pair == "//":
                cut = position if cut is None else cut
                break
            if pair == "/*":
                cut = position if cut is None else cut
                in_block = True
                position += 2
                continue
            if char == '"':
                in_string = True
            code.append(char)
            position += 1
        text = "".join(code).rstrip()
        if cut is not None and raw[:cut].rstrip() != text:
            whole = False
        yield text, whole


def one_bit_names(code_lines):
    names = set()
    declaration = re.compile(r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(?:logic|wire|reg|bit)"
                             r"\s+(?:signed\s+|unsigned\s+)?([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)")
    for code in code_lines:
        match = declaration.match(code)
        if match:
            names.update(name.strip() for name in match.group(1).split(","))
    return names


def lvalue_end(tokens, index):
    """Index after an lvalue starting at index, or None."""
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text == "{":
        close = matching(tokens, index)
        return None if close is None else close + 1
    if token.kind != "name" or token.text in KEYWORDS or token.text.startswith("$"):
        return None
    position = index + 1
    while position < len(tokens):
        if tokens[position].text == "[":
            close = matching(tokens, position)
            if close is None:
                return None
            position = close + 1
        elif (tokens[position].text == "." and position + 1 < len(tokens)
              and tokens[position + 1].kind == "name"):
            position += 2
        else:
            break
    return position


def lvalue_names(tokens):
    """Names of an lvalue outside its selects, in order (a.b[i].c gives a, b, c)."""
    names = []
    inside = 0
    for token in tokens:
        if token.text == "[":
            inside += 1
        elif token.text == "]":
            inside -= 1
        elif token.kind == "name" and inside == 0:
            names.append(token.text)
    return names


def name_words(name):
    words = [word for word in name.lower().split("_") if word]
    while len(words) > 1 and words[-1] in NAME_SUFFIXES:
        words.pop()
    return words


def noun_of(name):
    words = name_words(name)
    return words[-1] if words else ""


def parse_assignment(tokens, start, procedural):
    """Return (region start, region stop, lhs tokens) for 'lhs = rhs;' from start, or None."""
    marks = significant(tokens)
    marks = [index for index in marks if index >= start]
    if not marks or tokens[marks[-1]].text != ";":
        return None
    first = marks[0]
    if tokens[first].text == "assign":
        if procedural:
            return None
        first = next((index for index in marks if index > first), None)
        if first is None:
            return None
    elif not procedural:
        return None
    end = lvalue_end(tokens, first)
    if end is None:
        return None
    after = next((index for index in marks if index >= end), None)
    if after is None or tokens[after].text not in ("=", "<=") or (
            tokens[after].text == "<=" and not procedural):
        return None
    region_start = after + 1
    region_stop = marks[-1]
    if region_stop <= region_start or not text_of(tokens[region_start:region_stop]).strip():
        return None
    token_depths = depths(tokens)
    if any(token_depths[index] == 0 and tokens[index].text == ";"
           for index in marks[:-1] if index > after):
        return None
    return region_start, region_stop, tokens[first:end]


def starts_statement(tokens, marks):
    if not marks:
        return False
    if tokens[marks[0]].text in ("assign", "return"):
        return True
    end = lvalue_end(tokens, marks[0])
    after = next((index for index in marks if end is not None and index >= end), None)
    return after is not None and tokens[after].text in ("=", "<=")


def classify(site, bits):
    form = site.form
    region = site.region()
    if form in ("if", "case"):
        return "control"
    noun = site.noun()
    if noun in CONTROL_WORDS:
        return "control"
    if noun in DATA_WORDS:
        return "data"

    # Count a register that updates from itself by an addition as a counter
    if site.lhs_names and any(token.kind == "name" and token.text == site.lhs_names[0]
                              for token in region) and any(
            token.text in ("+", "-") and is_binary(region, index)
            for index, token in enumerate(region)):
        return "control"
    last = site.lhs_names[-1] if site.lhs_names else ""
    if set(name_words(last)) & CONTROL_WORDS or last in bits:
        return "control"
    token_depths = depths(region)
    if any(token.text == "?" and token_depths[index] == 0 for index, token in enumerate(region)):
        return "data"
    if any(token.kind == "op" and token.text in BOOLEAN_OPS for token in region):
        return "control"
    return "data"


def is_reset_condition(region):
    text = re.sub(r"\s+", "", text_of(region))
    return bool(re.fullmatch(r"[!~]\w*(rst|reset)\w*|\w*(rst|reset)\w*==(1'b0|'0)", text))


def opens_declaration(tokens, marks, index):
    """Whether a keyword such as property starts a declaration, not an 'assert property'."""
    for position in marks:
        if position == index:
            return True
        if tokens[position].text not in QUALIFIERS:
            return False
    return False


def enum_names(root):
    """Names declared with an enum type (type names end in _e by house style) anywhere in rtl/."""
    names = set()
    pattern = re.compile(r"\b\w+_e\s+([A-Za-z_]\w*)")
    for path in sorted((root / "rtl").rglob("*.sv*")):
        for code, _ in split_comments(path.read_text().splitlines()):
            names.update(pattern.findall(code))
    return names


def scan_file(root, path, enums):
    """Return the candidate sites of one file and any structure warnings."""
    raw_lines = (root / path).read_text().splitlines()
    split = list(split_comments(raw_lines))
    bits = one_bit_names(code for code, _ in split)
    sites = []
    warnings = []
    stack = []
    pending = None
    pending_line = 0
    depth = 0
    open_statement = False
    conditionals = []

    for number, (raw, (code, whole)) in enumerate(zip(raw_lines, split), start=1):
        stripped = code.strip()

        # Follow conditional compilation
        if stripped.startswith("`"):
            directive = stripped.split()
            keyword = directive[0]
            if keyword in ("`ifdef", "`ifndef"):
                name = directive[1] if len(directive) > 1 else ""
                outer = bool(conditionals) and conditionals[-1]
                conditionals.append(outer or name in SKIP_MACROS)
            elif keyword == "`endif" and conditionals:
                conditionals.pop()
            continue
        if conditionals and conditionals[-1]:
            continue
        if not stripped:
            continue

        tokens = tokenize(code)
        marks = significant(tokens)
        start_depth = depth
        for token in tokens:
            if token.kind == "op" and token.text in OPENERS:
                depth += 1
            elif token.kind == "op" and token.text in CLOSERS:
                depth -= 1
        continued = start_depth != 0 or open_statement

        # Close blocks that the line starts with
        cursor = 0
        while cursor < len(marks) and tokens[marks[cursor]].text in ("end", "endcase", "join",
                                                                      "join_any", "join_none"):
            if stack:
                stack.pop()
            else:
                warnings.append(f"{path}:{number}: unbalanced {tokens[marks[cursor]].text}")
            cursor += 1
        while cursor < len(marks) and tokens[marks[cursor]].text == "else":
            cursor += 1

        # Find the statement and its region
        in_skip = "skip" in stack or "package" in stack or pending == "skip"
        procedural = (any(kind in ("proc", "reset", "function") for kind in stack)
                      or pending == "proc")
        site = None
        reset_if = False
        names = {tokens[index].text for index in marks}
        usable = (whole and not continued and depth == 0 and not in_skip and "\t" not in raw
                  and not names & SKIP_NAMES
                  and not any(tokens[index].kind == "macro" for index in marks))
        rest = marks[cursor:]
        if rest:
            head = rest[0]
            if tokens[head].text in ("unique", "unique0", "priority") and len(rest) > 1:
                head = rest[1]
            head_text = tokens[head].text
            if head_text == "if" and procedural:
                opener = next((index for index in rest if index > head), None)
                if opener is not None and tokens[opener].text == "(":
                    close = matching(tokens, opener)
                    tail = [tokens[index].text for index in rest if close and index > close]
                    if close is not None and (tail == [] or tail[0] == "begin"):
                        region = tokens[opener + 1:close]
                        reset_if = is_reset_condition(region)
                        if not reset_if:
                            site = Site(path, number, raw, code, "if", opener + 1, close, tokens)
            elif head_text in ("case", "casez", "casex") and procedural:
                opener = next((index for index in rest if index > head), None)
                if opener is not None and tokens[opener].text == "(":
                    close = matching(tokens, opener)
                    tail = [tokens[index].text for index in rest if close and index > close]
                    if close is not None and tail in ([], ["inside"]):
                        site = Site(path, number, raw, code, "case", opener + 1, close, tokens)
            elif head_text == "return" and procedural and tokens[rest[-1]].text == ";":
                site = Site(path, number, raw, code, "return", head + 1, rest[-1], tokens)
            elif head_text not in BLOCK_OPEN and head_text not in PROCEDURES:
                statement = rest[0]
                token_depths = depths(tokens)
                if stack and stack[-1] == "case":
                    colon = next((index for index in rest if token_depths[index] == 0
                                  and tokens[index].text in (":", "=", "<=", "?")), None)
                    if colon is not None and tokens[colon].text == ":":
                        statement = next((index for index in rest if index > colon), None)
                if statement is not None:
                    parsed = parse_assignment(tokens, statement, procedural)
                    if parsed:
                        region_start, region_stop, lhs = parsed
                        site = Site(path, number, raw, code, "assign", region_start, region_stop,
                                    tokens, lvalue_names(lhs), "reset" in stack)

        if site and usable:
            site.kind = classify(site, bits)
            site.enum_target = bool(set(site.lhs_names) & enums)
            sites.append(site)

        # Track blocks opened or closed later in the line
        for index in marks[cursor:]:
            text = tokens[index].text
            if tokens[index].kind != "name":
                continue
            if text == "begin":
                if "skip" in stack or pending == "skip":
                    stack.append("skip")
                elif reset_if:
                    stack.append("reset")
                elif procedural or pending == "proc":
                    stack.append("proc")
                else:
                    stack.append("gen")
                pending = None
            elif text in ("end", "endcase", "join", "join_any", "join_none"):
                if stack:
                    stack.pop()
                else:
                    warnings.append(f"{path}:{number}: unbalanced {text}")
            elif text in ("case", "casez", "casex", "fork"):
                stack.append("case" if text != "fork" else "proc")
            elif text in BLOCK_OPEN and opens_declaration(tokens, marks[cursor:], index):
                stack.append(BLOCK_OPEN[text])
            elif text in BLOCK_CLOSE:
                if stack:
                    stack.pop()
                else:
                    warnings.append(f"{path}:{number}: unbalanced {text}")
            elif text in PROCEDURES:
                pending = PROCEDURES[text]
                pending_line = number

        # A procedure without begin ends with its first statement
        ends_statement = bool(marks) and tokens[marks[-1]].text == ";" and depth == 0
        if pending and pending_line != number and ends_statement:
            pending = None

        # Remember statements that continue on the next line
        if marks and not continued:
            open_statement = starts_statement(tokens, marks[cursor:]) and not ends_statement
        elif marks and ends_statement:
            open_statement = False

    if stack:
        warnings.append(f"{path}: blocks left open at the end: {stack}")
    return sites, warnings


@dataclass
class Candidate:
    unit: str
    file: str
    line: int
    kind: str
    operator: str
    old: str
    new: str

    def key(self):
        return f"{self.file}:{self.line}"


def find_candidates(root, units, operators):
    candidates = []
    warnings = []
    enums = enum_names(root)
    for unit in units:
        for path in unit_files(unit, root):
            sites, file_warnings = scan_file(root, path, enums)
            warnings += file_warnings
            for site in sites:
                for name in operators:
                    region = OPERATORS[name](site)
                    if region is None:
                        continue
                    new = site.rebuild(region).strip()
                    if new != site.raw.strip():
                        candidates.append(Candidate(unit, path, site.line, site.kind, name,
                                                    site.raw.strip(), new))
                        break
    return candidates, warnings


# Draw
def random_source(seed, directory):
    """Write a fixed byte stream for shuf, derived from the seed by SHA-256 in counter mode."""
    directory.mkdir(parents=True, exist_ok=True)
    name = re.sub(r"[^\w.-]+", "-", seed).strip("-") or "seed"
    path = directory / f"random-{name}.bin"
    blocks = []
    for counter in range(RANDOM_BYTES // 32):
        blocks.append(hashlib.sha256(f"{seed}\n{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def quotas(count, available, unit_order):
    """Share count among units in proportion to their candidates, one each first if possible."""
    eligible = [unit for unit in unit_order if available.get(unit, 0) > 0]
    if sum(available[unit] for unit in eligible) < count:
        raise TableError(f"only {sum(available[unit] for unit in eligible)} candidates for "
                         f"{count} rows")
    share = {unit: 0 for unit in eligible}
    if count >= len(eligible):
        for unit in eligible:
            share[unit] = 1
    while sum(share.values()) < count:
        open_units = [unit for unit in eligible if share[unit] < available[unit]]
        best = max(open_units, key=lambda unit: (available[unit] / (share[unit] + 1),
                                                 -unit_order.index(unit)))
        share[best] += 1
    return share


def shuffle(keys, source):
    shuf = shutil.which("shuf")
    if shuf is None:
        raise TableError("shuf is not installed")
    result = subprocess.run([shuf, f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise TableError(f"shuf failed: {result.stderr.strip()}")
    shuffled = result.stdout.splitlines()
    if sorted(shuffled) != sorted(keys):
        raise TableError("shuf returned a different set of lines")
    return shuffled


def shuf_version():
    result = subprocess.run(["shuf", "--version"], capture_output=True, text=True, check=False)
    return result.stdout.splitlines()[0] if result.returncode == 0 and result.stdout else "unknown"


def source_state(root):
    """The commit the draw was made on, if the tree is a clean checkout."""
    if root.resolve() != ROOT:
        return f"source tree {root}"
    try:
        head = subprocess.run(["git", "-C", str(root), "rev-parse", "--short=12", "HEAD"],
                              capture_output=True, text=True, check=True).stdout.strip()
        dirty = subprocess.run(["git", "-C", str(root), "status", "--porcelain", "--", "rtl"],
                               capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "not a git checkout"
    return f"commit {head}" + (" with uncommitted rtl changes" if dirty else "")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and append them to the table.")
    parser.add_argument("--table", type=Path, default=DEFAULT_TABLE)
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--control", type=int, default=15, help="control rows to draw")
    parser.add_argument("--data", type=int, default=15, help="data rows to draw")
    parser.add_argument("--units", default=" ".join(UNITS),
                        help="units to draw from, separated by spaces or commas")
    parser.add_argument("--root", type=Path, default=ROOT, help="source tree to read")
    parser.add_argument("--candidates", type=Path, default=ROOT / "build" / "mutants" /
                        "candidates.tsv", help="where to list every candidate line")
    args = parser.parse_args()

    units = [unit for unit in re.split(r"[\s,]+", args.units) if unit]
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        print(f"error: unknown units {unknown}")
        return 1
    try:
        operators = read_operators()

        # Read the table so far
        rows = []
        if args.table.exists():
            _, rows = read_table(args.table)
            print(f"table {args.table} holds {len(rows)} rows, new rows are appended")
        taken = {f"{row.file}:{row.line}" for row in rows} | {(row.file, row.old) for row in rows}
        draws = 0
        if args.table.exists():
            draws = sum(1 for text in args.table.read_text().splitlines()
                        if text.startswith("# draw "))

        # Collect candidate lines
        print(f"scanning {len(units)} units with {len(operators)} operators")
        candidates, warnings = find_candidates(args.root, units, operators)
        for warning in warnings:
            print(f"warning: {warning}")
        args.candidates.parent.mkdir(parents=True, exist_ok=True)
        with args.candidates.open("w") as handle:
            handle.write("unit\tfile\tline\tkind\toperator\told\tnew\n")
            for candidate in candidates:
                handle.write("\t".join([candidate.unit, candidate.file, str(candidate.line),
                                        candidate.kind, candidate.operator, candidate.old,
                                        candidate.new]) + "\n")
        free = [candidate for candidate in candidates if candidate.key() not in taken
                and (candidate.file, candidate.old) not in taken]
        for unit in units:
            counts = [sum(1 for candidate in free if candidate.unit == unit
                          and candidate.kind == kind) for kind in KINDS]
            print(f"  {unit:<11} {counts[0]:4} control {counts[1]:4} data")
        print(f"{len(free)} candidate lines not yet in the table, listed in {args.candidates}")

        # Share the rows among units
        wanted = {"control": args.control, "data": args.data}
        share = {}
        for kind in KINDS:
            available = {unit: sum(1 for candidate in free if candidate.unit == unit
                                   and candidate.kind == kind) for unit in units}
            share[kind] = quotas(wanted[kind], available, units) if wanted[kind] else {}

        # Draw once over every candidate
        source = random_source(args.seed, ROOT / "build" / "mutants")
        by_key = {candidate.key(): candidate for candidate in free}
        chosen = []
        for key in shuffle([candidate.key() for candidate in free], source):
            candidate = by_key[key]
            if share[candidate.kind].get(candidate.unit, 0) > 0:
                share[candidate.kind][candidate.unit] -= 1
                chosen.append(candidate)
        if len(chosen) != sum(wanted.values()):
            raise TableError(f"drew {len(chosen)} rows, expected {sum(wanted.values())}")

        # Append the new rows
        unit_rank = {unit: index for index, unit in enumerate(UNITS)}
        chosen.sort(key=lambda candidate: (unit_rank[candidate.unit], candidate.file,
                                           candidate.line))
        numbers = [int(row.id[1:]) for row in rows if re.fullmatch(r"M\d+", row.id)]
        next_number = max(numbers, default=0) + 1
        width = max(2, len(str(next_number + len(chosen) - 1)))
        new_rows = []
        for offset, candidate in enumerate(chosen):
            new_rows.append(Row(f"M{next_number + offset:0{width}d}", candidate.unit,
                                candidate.file, candidate.line, candidate.kind,
                                candidate.operator, candidate.old, candidate.new))
        lines = [format_row(row) for row in new_rows]
        note = (f"# draw {draws + 1}: seed \"{args.seed}\", {source_state(args.root)}, "
                f"{shuf_version()}, {args.control} control and {args.data} data rows, "
                f"{new_rows[0].id} to {new_rows[-1].id}")
        args.table.parent.mkdir(parents=True, exist_ok=True)
        if not args.table.exists():
            args.table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
        with args.table.open("a") as handle:
            handle.write(note + "\n" + "\n".join(lines) + "\n")
        _, check = read_table(args.table)
        if len(check) != len(rows) + len(new_rows):
            raise TableError("the table does not read back with the new rows")
    except (TableError, ValueError, OSError) as error:
        print(f"error: {error}")
        return 1

    for row in new_rows:
        print(f"{row.id} {row.unit:<11} {row.kind:<7} {row.file}:{row.line} {row.operator}")
    print(f"appended {len(new_rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
