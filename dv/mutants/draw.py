#!/usr/bin/env python3
"""Draw the lines of the mutant table and pick one fault for each.

The candidate lines of the unit RTL are read from a commit (HEAD by default), shuffled
once by shuf with a seeded random source, and taken in that order until each class has
its share. The fault of each line comes from a fixed list of operators, chosen by a hash
of the seed and the line, so a draw is repeated exactly by the same seed and commit.
An existing table is never rewritten: with --add, new rows are appended after it.
"""

import argparse
import csv
import hashlib
import io
import pathlib
import re
import subprocess
import sys
import tempfile

UNIT_TESTS = {
    "fk_csr": "test-csr",
    "fk_cmdq": "test-cmdq",
    "fk_rtree": "test-rtree",
    "fk_pgm": "test-pgm",
    "fk_lru": "test-pgm",
    "fk_sched": "test-sched",
    "fk_btc": "test-sched",
    "fk_kvdma": "test-kvdma",
    "fk_qk": "test-array",
    "fk_smx": "test-array",
    "fk_pv": "test-array",
}

# an identifier is split at underscores; a line is control when any part is in this set
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "count", "cnt", "ptr", "pointer", "head",
    "tail", "full", "empty", "busy", "done", "flag", "pending", "credit", "credits",
    "grant", "stall", "fire", "start", "active", "used", "free", "push", "pop", "ack",
    "last", "first", "occupancy", "level",
}

# fixed operator list, in this order
OPERATORS = [
    ("eq_ne", "swap == and !="),
    ("rel", "swap < and <=, or > and >="),
    ("add_sub", "swap binary + and -"),
    ("and_or", "swap binary & and |"),
    ("land_lor", "swap && and ||"),
    ("drop_not", "remove a ! or ~"),
    ("invert_if", "invert the condition of an if"),
    ("drop_term", "drop one term of an if condition joined by && or ||"),
    ("const_bit", "swap 1'b0 and 1'b1, or '0 and '1"),
    ("const_step", "add one to a decimal constant (subtract one where it would overflow)"),
]

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "input",
    "output", "inout", "parameter", "localparam", "typedef", "import", "export", "module",
    "endmodule", "package", "endpackage", "genvar", "function", "endfunction", "task",
    "endtask", "struct", "enum", "union", "const", "var", "automatic", "static", "interface",
    "endinterface", "modport", "string", "real", "time", "assert", "assume", "cover",
    "property", "endproperty", "sequence", "endsequence", "initial", "final", "signed",
    "unsigned",
}
STATEMENT_WORDS = {
    "assign", "if", "else", "case", "casez", "casex", "unique", "unique0", "priority",
    "return", "begin", "end", "default", "for", "always_ff", "always_comb", "always",
    "endcase", "endgenerate", "generate",
}

OPERATOR_TOKENS = sorted([
    "<<<=", ">>>=", "<<<", ">>>", "===", "!==", "==?", "!=?", "|->", "|=>", "<->", "->",
    "<<=", ">>=", "<=", ">=", "==", "!=", "&&", "||", "<<", ">>", "**", "+:", "-:", "++",
    "--", "+=", "-=", "&=", "|=", "^=", "~&", "~|", "~^", "^~", "::", "'{", "'(", "##",
], key=len, reverse=True)

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*|\\\S+)
  | (?P<directive>`\w+)
  | (?P<op>""" + "|".join(re.escape(t) for t in OPERATOR_TOKENS) + r"""|[^\w\s])
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.depth = 0          # nesting of (), [] and {}
        self.in_select = False  # inside [] that holds a range or width
        self.zone = True        # may be mutated (right of the assignment)


def tokenize(code):
    tokens = []
    pos = 0
    while pos < len(code):
        match = TOKEN_RE.match(code, pos)
        if not match:
            raise ValueError(f"cannot tokenize at {pos}: {code!r}")
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), pos))
        pos = match.end()
    return tokens


def strip_comment(line, in_block):
    """Return the code of a line without comments, and whether a block comment stays open."""
    out = []
    i = 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                return "".join(out), True
            i = end + 2
            in_block = False
            continue
        if line.startswith("//", i):
            break
        if line.startswith("/*", i):
            in_block = True
            i += 2
            continue
        if line[i] == '"':
            end = i + 1
            while end < len(line) and line[end] != '"':
                end += 2 if line[end] == "\\" else 1
            out.append(line[i:end + 1])
            i = end + 1
            continue
        out.append(line[i])
        i += 1
    return "".join(out), in_block


def annotate(tokens):
    """Set nesting depth, range selects and the mutable zone of each token."""
    stack = []
    for tok in tokens:
        if tok.text in (")", "]", "}") and stack:
            stack.pop()
        tok.depth = len(stack)
        tok.in_select = any(kind == "select" for kind in stack)
        if tok.text in ("(", "'(", "'{", "{"):
            stack.append("paren")
        elif tok.text == "[":
            stack.append("bracket")
    # a bracket holding a ':' or '+:' or '-:' at its own level is a range select or width
    open_brackets = []
    for index, tok in enumerate(tokens):
        if tok.text == "[":
            open_brackets.append((index, tok.depth))
        elif tok.text == "]" and open_brackets:
            start, depth = open_brackets.pop()
            inner = tokens[start + 1:index]
            if any(t.text in (":", "+:", "-:") and t.depth == depth + 1 for t in inner):
                for t in inner:
                    t.in_select = True
    # a parenthesised cast width, as in (2 * W)'(x), is a width too
    open_parens = []
    for index, tok in enumerate(tokens):
        if tok.text == "(":
            open_parens.append(index)
        elif tok.text == "'(":
            open_parens.append(None)
        elif tok.text == ")" and open_parens:
            start = open_parens.pop()
            if start is not None and index + 1 < len(tokens) and tokens[index + 1].text == "'(":
                for t in tokens[start + 1:index]:
                    t.in_select = True
    # the first assignment at depth 0 and its target are left alone; an if condition or a
    # case label before the target stays mutable
    for index, tok in enumerate(tokens):
        if tok.depth == 0 and tok.text in ("=", "<="):
            start = index
            while start > 0:
                prev = tokens[start - 1]
                if prev.depth == 0 and (prev.text in (")", ":") or prev.text in STATEMENT_WORDS):
                    break
                start -= 1
            for t in tokens[start:index + 1]:
                t.zone = False
            break


def operand_end(tok):
    return tok is not None and (tok.kind in ("ident", "number") or tok.text in (")", "]", "}"))


def if_condition(tokens):
    """Index range (open, close) of the parentheses of an if on this line, or None."""
    for index, tok in enumerate(tokens):
        if tok.kind == "ident" and tok.text == "if" and index + 1 < len(tokens) \
                and tokens[index + 1].text == "(":
            open_index = index + 1
            depth = tokens[open_index].depth
            for close in range(open_index + 1, len(tokens)):
                if tokens[close].text == ")" and tokens[close].depth == depth:
                    return open_index, close
            return None
    return None


def sites(code, tokens):
    """Every (operator, start, end, replacement) that applies to the line."""
    found = {name: [] for name, _ in OPERATORS}
    for index, tok in enumerate(tokens):
        prev = tokens[index - 1] if index > 0 else None
        nxt = tokens[index + 1] if index + 1 < len(tokens) else None
        if not tok.zone:
            continue
        text = tok.text
        if text in ("==", "!="):
            found["eq_ne"].append((tok.start, tok.end, "!=" if text == "==" else "=="))
        elif text in ("<", "<=", ">", ">=") and operand_end(prev):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
            found["rel"].append((tok.start, tok.end, swap))
        elif text in ("+", "-") and operand_end(prev) and not tok.in_select:
            found["add_sub"].append((tok.start, tok.end, "-" if text == "+" else "+"))
        elif text in ("&", "|") and operand_end(prev):
            found["and_or"].append((tok.start, tok.end, "|" if text == "&" else "&"))
        elif text in ("&&", "||"):
            found["land_lor"].append((tok.start, tok.end, "||" if text == "&&" else "&&"))
        elif text in ("!", "~") and not operand_end(prev):
            found["drop_not"].append((tok.start, tok.end, ""))
        elif tok.kind == "number" and not tok.in_select:
            literal = text.replace(" ", "")
            if literal in ("1'b0", "1'b1"):
                found["const_bit"].append((tok.start, tok.end, "1'b1" if literal == "1'b0" else "1'b0"))
            elif literal in ("'0", "'1"):
                found["const_bit"].append((tok.start, tok.end, "'1" if literal == "'0" else "'0"))
            elif nxt is not None and nxt.text in ("'(", "{"):
                pass  # a cast width or a replication count
            else:
                step = const_step(literal)
                if step is not None:
                    found["const_step"].append((tok.start, tok.end, step))
    condition = if_condition(tokens)
    if condition is not None:
        open_index, close_index = condition
        if tokens[open_index].zone:
            start = tokens[open_index].end
            end = tokens[close_index].start
            inner = code[start:end].strip()
            found["invert_if"].append((start, end, f"!({inner})"))
            depth = tokens[open_index].depth + 1
            joins = [t for t in tokens[open_index + 1:close_index] if t.depth == depth and t.text in ("&&", "||")]
            if joins and len({t.text for t in joins}) == 1:
                bounds = [tokens[open_index].end] + [t for j in joins for t in (j.start, j.end)] + [tokens[close_index].start]
                terms = []
                for k in range(len(joins) + 1):
                    left, right = bounds[2 * k], bounds[2 * k + 1]
                    while left < right and code[left].isspace():
                        left += 1
                    while right > left and code[right - 1].isspace():
                        right -= 1
                    terms.append((left, right))
                for k in range(len(terms)):
                    if k == 0:
                        cut_start, cut_end = terms[0][0], terms[1][0]
                    else:
                        cut_start, cut_end = terms[k - 1][1], terms[k][1]
                    found["drop_term"].append((cut_start, cut_end, ""))
    return {name: entries for name, entries in found.items() if entries}


def const_step(literal):
    """Text of a decimal constant plus one, or minus one where plus one does not fit."""
    match = re.fullmatch(r"(\d[\d_]*)?'([sS]?)[dD]([\d_]+)", literal)
    if match:
        width = int(match.group(1).replace("_", "")) if match.group(1) else 32
        value = int(match.group(3).replace("_", ""))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return f"{match.group(1) or ''}'{match.group(2)}d{new}"
    if re.fullmatch(r"\d[\d_]*", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def is_declaration(tokens):
    first = tokens[0]
    if first.kind == "ident" and first.text in DECL_WORDS:
        return True
    if first.kind != "ident" or first.text in STATEMENT_WORDS:
        return False
    # a type name, an optional packed range, then a name
    index = 1
    if index < len(tokens) and tokens[index].text == "::":
        index += 2
    while index < len(tokens) and tokens[index].text == "[":
        depth = tokens[index].depth
        index += 1
        while index < len(tokens) and not (tokens[index].text == "]" and tokens[index].depth == depth):
            index += 1
        index += 1
    return index < len(tokens) and tokens[index].kind == "ident" and tokens[index].text not in STATEMENT_WORDS


def is_reset_test(tokens):
    texts = [t.text for t in tokens]
    return texts[:5] == ["if", "(", "!", "rst_ni", ")"] or texts[:7] == ["end", "else", "if", "(", "!", "rst_ni", ")"]


def is_parameter_override(tokens):
    """A parameter of an instance, .Name(value): parameters are capitalised, ports are not."""
    return len(tokens) > 2 and tokens[0].text == "." and tokens[1].kind == "ident" and tokens[1].text[0].isupper()


def is_table_row(tokens):
    """A case item of a constant table: literal label, name, '=', literal value."""
    texts = [t.text for t in tokens]
    return (len(tokens) == 6 and tokens[0].kind == "number" and texts[1] == ":" and tokens[2].kind == "ident"
            and texts[3] == "=" and tokens[4].kind == "number" and texts[5] == ";")


def line_class(tokens):
    for tok in tokens:
        if tok.kind == "ident":
            parts = tok.text.lower().split("_")
            if any(part in CONTROL_WORDS for part in parts):
                return "control"
    return "datapath"


def candidates(path, text):
    """Yield (line number, class, operator sites) of every line that may be mutated."""
    in_block = False
    skip_depth = 0      # open `ifndef SYNTHESIS regions, which hold only checks
    if_stack = []
    header = False      # inside a module or function header
    header_depth = 0
    check = False       # inside a multi-line assertion
    check_depth = 0
    reset_level = 0     # open begin blocks of a reset branch
    reset_next = False  # a reset test without begin covers the next statement
    for number, raw in enumerate(text.splitlines(), start=1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        try:
            tokens = tokenize(stripped)
        except ValueError:
            continue
        annotate(tokens)
        balance = sum(1 for t in tokens if t.text in ("(", "'(")) - sum(1 for t in tokens if t.text == ")")
        first = tokens[0]
        if first.kind == "directive":
            word = first.text
            if word in ("`ifdef", "`ifndef"):
                synthesis = len(tokens) > 1 and tokens[1].text == "SYNTHESIS" and word == "`ifndef"
                if_stack.append(synthesis)
                skip_depth += synthesis
            elif word == "`else" and if_stack:
                if if_stack[-1]:
                    skip_depth -= 1
                    if_stack[-1] = False
            elif word == "`endif" and if_stack:
                skip_depth -= if_stack.pop()
            elif word.startswith("`FK_ASSERT") and balance > 0:
                check, check_depth = True, balance
            continue
        if check:
            check_depth += balance
            check = check_depth > 0
            continue
        if header:
            header_depth += balance
            if header_depth <= 0 and stripped.endswith(";"):
                header = False
            continue
        if skip_depth:
            continue
        if first.kind == "ident" and first.text in ("module", "function", "task"):
            header_depth = balance
            header = not (header_depth <= 0 and stripped.endswith(";"))
            continue
        if first.kind == "ident" and first.text in ("assert", "assume", "cover", "property", "sequence"):
            if balance > 0 or not stripped.endswith(";"):
                check, check_depth = True, max(balance, 1)
            continue
        in_reset = reset_level > 0 or reset_next
        reset_next = False
        if reset_level > 0:
            for tok in tokens:
                if tok.text == "begin":
                    reset_level += 1
                elif tok.text == "end":
                    reset_level -= 1
                    if reset_level == 0:
                        break
        if is_reset_test(tokens):
            opened = sum(1 for t in tokens if t.text == "begin") - sum(1 for t in tokens if t.text == "end")
            reset_level = max(opened, 0)
            reset_next = opened <= 0 and not stripped.endswith(";")
            continue
        if is_declaration(tokens) or is_table_row(tokens) or is_parameter_override(tokens):
            continue
        if first.text == "for" or any(t.kind == "ident" and t.text.startswith("$") and t.text in
                                      ("$display", "$error", "$fatal", "$warning", "$info") for t in tokens):
            continue
        found = sites(stripped, tokens)
        klass = line_class(tokens)
        if in_reset and klass == "datapath":
            continue
        if found and raw.strip().startswith(stripped):
            yield number, klass, found


def pick(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).hexdigest()
    return int(digest, 16) % count


def mutate(raw, found, seed, key):
    """Old text, new text and operator of the fault chosen for a line."""
    names = [name for name, _ in OPERATORS if name in found]
    name = names[pick(seed, key + ":operator", len(names))]
    entries = found[name]
    start, end, replacement = entries[pick(seed, key + ":site", len(entries))]
    indent = len(raw) - len(raw.lstrip())
    body = raw.strip()
    code, _ = strip_comment(body, False)
    code = code.strip()
    new_body = code[:start] + replacement + code[end:] + body[len(code):]
    return name, body, new_body, indent


def random_source(seed, size=1 << 20):
    """Bytes for shuf: SHA-256 of "SEED:N" for N = 0, 1, 2 and so on, concatenated.

    The output of yes repeats every few bytes, which leaves shuf's order far from uniform.
    """
    blocks = (hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(size // 32))
    return b"".join(blocks)


def git_show(rev, path):
    return subprocess.run(["git", "show", f"{rev}:{path}"], check=True, capture_output=True, text=True).stdout


def unit_files(rev):
    listing = subprocess.run(["git", "ls-tree", "--name-only", rev, "rtl/"], check=True,
                             capture_output=True, text=True).stdout.split()
    files = []
    for path in sorted(listing):
        name = pathlib.PurePosixPath(path).name
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        stem = name[:-3]
        for unit in UNIT_TESTS:
            if stem == unit or stem.startswith(unit + "_"):
                files.append((unit, path))
    return files


HEADER = """\
# Mutant table: deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py plants
# in a copy of the RTL under build/mutants/ before it runs the named test; no row is a switch or
# option of the design, and the RTL itself is never changed.
# Generated by dv/mutants/draw.py --seed {seed} from commit {commit} ({candidates} candidate lines).
# Rows leave the table only when they do not build or their line is gone; later draws only add rows.
# Lines are drawn once by shuf over the candidates, sorted by file and line, with a random source of
# SHA-256("{seed}:N") for N = 0, 1, 2 and so on, and taken in order until each class has its share.
# A candidate is a line of rtl/fk_UNIT.sv or rtl/fk_UNIT_*.sv (packages excluded) where an operator
# below applies and that is not blank, a comment, a directive, a declaration, a module or function
# header, a for header, an instance's parameter override, an assertion, a reset test, a row of a
# constant table, or a datapath line in a reset branch (data registers are qualified by a valid bit,
# so their reset value is not observed).
# Class: control when an identifier on the line, split at underscores, has a part in
# {{{control}}}; otherwise datapath.
# Operators, picked per line by a hash of the seed and the line: {operators}.
# Waiver: a note that starts with "waived:" and gives the reason; at most two rows in all.
"""

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "note"]


def read_table(path):
    rows = []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(io.StringIO("".join(lines))):
        rows.append(row)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", default="4217")
    parser.add_argument("--rev", default="HEAD")
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half of each class")
    parser.add_argument("--out", default="dv/mutants/table.csv")
    parser.add_argument("--add", action="store_true", help="append new rows to an existing table")
    parser.add_argument("--list", help="also write the candidate lines to this file")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    existing = []
    if out.exists():
        if not args.add:
            print(f"draw: {out} exists; the table is drawn once, use --add for more rows", file=sys.stderr)
            return 1
        existing = read_table(out)
    taken = {(row["file"], row["old"]) for row in existing}

    commit = subprocess.run(["git", "rev-parse", "--short=12", args.rev], check=True,
                            capture_output=True, text=True).stdout.strip()
    pool = {}
    for unit, path in unit_files(args.rev):
        text = git_show(args.rev, path)
        raw_lines = text.splitlines()
        for number, klass, found in candidates(path, text):
            if (path, raw_lines[number - 1].strip()) in taken:
                continue
            pool[f"{path}:{number}"] = (unit, path, number, klass, found, raw_lines[number - 1])
    if not pool:
        print("draw: no candidate lines", file=sys.stderr)
        return 1

    with tempfile.TemporaryDirectory() as folder:
        listing = pathlib.Path(folder) / "candidates.txt"
        listing.write_text("".join(f"{key}\n" for key in sorted(pool, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))))
        if args.list:
            pathlib.Path(args.list).write_text(listing.read_text())
        source = pathlib.Path(folder) / "random_source"
        source.write_bytes(random_source(args.seed))
        shuffled = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                                  check=True, capture_output=True, text=True).stdout.split()

    share = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    rows = []
    for key in shuffled:
        unit, path, number, klass, found, raw = pool[key]
        if share[klass] == 0:
            continue
        share[klass] -= 1
        name, old, new, _ = mutate(raw, found, args.seed, key)
        rows.append({"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": number, "class": klass,
                     "operator": name, "old": old, "new": new, "test": UNIT_TESTS[unit], "note": ""})
        next_id += 1
        if not any(share.values()):
            break
    if any(share.values()):
        print(f"draw: too few candidates, short by {share}", file=sys.stderr)
        return 1

    if existing:
        with open(out, "a", newline="") as handle:
            csv.DictWriter(handle, FIELDS, lineterminator="\n").writerows(rows)
    else:
        header = HEADER.format(seed=args.seed, commit=commit, candidates=len(pool),
                               control=", ".join(sorted(CONTROL_WORDS)),
                               operators="; ".join(f"{name} ({text})" for name, text in OPERATORS))
        with open(out, "w", newline="") as handle:
            handle.write(header)
            writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)
    print(f"draw: {len(rows)} rows written to {out} from {len(pool)} candidates at {commit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
