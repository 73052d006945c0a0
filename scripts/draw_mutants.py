#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw mutant lines and pick their faults
# ============================================================================

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

HEADER = [
    "# Deliberate test bugs. Every row plants one fault in a copy of the RTL",
    "# to show that the named test catches it. No row is ever applied to the",
    "# product sources.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# ----------------------------------------------------------------------------
# Line classification
# ----------------------------------------------------------------------------

DECLARATION = {
    "module", "endmodule", "input", "output", "inout", "parameter", "localparam",
    "genvar", "function", "endfunction", "task", "endtask", "generate",
    "endgenerate", "integer", "wire", "reg", "signed", "default_nettype",
}
CONTROL_PARTS = {
    "state", "valid", "tvalid", "ready", "tready", "en", "enable", "count", "cnt",
    "armed", "pending", "busy", "flag", "done", "start", "req", "ack", "sel",
    "rst", "reset", "adv", "commit", "swap", "drain", "full", "empty", "ptr",
    "wr", "rd", "last", "first", "stall", "hold", "active", "blocked", "ev",
}
CONTROL_SUBSTRINGS = ("state", "valid", "ready", "count", "enable", "pending", "armed", "busy", "flag")
IDENT = re.compile(r"\b[A-Za-z_][A-Za-z0-9_$]*\b")
KEYWORDS = {"if", "else", "case", "casez", "endcase", "begin", "end", "assign", "always",
            "posedge", "negedge", "or", "for", "default"}


def is_control(code):
    for name in IDENT.findall(code):
        if name in KEYWORDS:
            continue
        lower = name.lower()
        if any(word in lower for word in CONTROL_SUBSTRINGS):
            return True
        if any(part in CONTROL_PARTS for part in lower.split("_")):
            return True
    return False


def masked_lines(text):
    """Blank comments and preprocessor-excluded code, keeping columns."""
    lines = text.split("\n")
    result = []
    in_block = False
    stack = []
    for line in lines:
        chars = list(line)
        i = 0
        while i < len(chars):
            pair = "".join(chars[i:i + 2])
            if in_block:
                if pair == "*/":
                    chars[i] = chars[i + 1] = " "
                    in_block = False
                    i += 2
                    continue
                chars[i] = " "
            elif pair == "/*":
                chars[i] = chars[i + 1] = " "
                in_block = True
                i += 2
                continue
            elif pair == "//":
                for j in range(i, len(chars)):
                    chars[j] = " "
                break
            i += 1
        code = "".join(chars)

        # Only the branch seen by the behavioural build is mutated, because
        # the testbenches never compile the macro branch or other options.
        words = code.split()
        if words and words[0] in ("`ifdef", "`ifndef"):
            macro = words[1] if len(words) > 1 else ""
            kept = (macro == "HLD_ASAP7_MACROS") == (words[0] == "`ifndef")
            stack.append([macro, kept])
            result.append("")
            continue
        if words and words[0] in ("`else", "`elsif") and stack:
            stack[-1][1] = stack[-1][0] == "HLD_ASAP7_MACROS" and not stack[-1][1]
            result.append("")
            continue
        if words and words[0] == "`endif" and stack:
            stack.pop()
            result.append("")
            continue
        if stack and not all(kept for _, kept in stack):
            result.append("")
            continue
        result.append(code)
    return result


def is_candidate(code, raw):
    stripped = code.strip()
    if not stripped or "\t" in raw:
        return False
    first = re.match(r"[`$]?[A-Za-z_]+", stripped)
    if stripped[0] in "`$":
        return False
    if first and first.group(0) in DECLARATION:
        return stripped.startswith(("wire", "reg")) and "=" in stripped
    return True

# ----------------------------------------------------------------------------
# Fault operators, in their fixed order
# ----------------------------------------------------------------------------


def depth_at(code, pos, open_char, close_char):
    return code[:pos].count(open_char) - code[:pos].count(close_char)


def in_range_select(code, pos):
    start = code.rfind("[", 0, pos)
    if start < 0 or code.rfind("]", 0, pos) > start:
        return False
    end = code.find("]", pos)
    return ":" in code[start:end if end >= 0 else len(code)]


def op_eq(code):
    for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        return m.start(), m.end(), "!=" if m.group(1) == "==" else "=="


def op_relational(code):
    for m in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        text = m.group(1)
        if text == "<=" and depth_at(code, m.start(), "(", ")") == 0:
            continue
        swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
        return m.start(), m.end(), swap[text]


def op_add_sub(code):
    for m in re.finditer(r"(?<![+\-'])([+\-])(?![+\-:=])", code):
        if in_range_select(code, m.start()):
            continue
        return m.start(), m.end(), "-" if m.group(1) == "+" else "+"


def op_and_or(code):
    for m in re.finditer(r"(?<![&|~])([&|])(?![&|])", code):
        return m.start(), m.end(), "|" if m.group(1) == "&" else "&"


def op_logic(code):
    for m in re.finditer(r"(&&|\|\|)", code):
        return m.start(), m.end(), "||" if m.group(1) == "&&" else "&&"


def op_not(code):
    for m in re.finditer(r"~(?![&|^])|!(?!=)", code):
        return m.start(), m.end(), ""


LITERAL = re.compile(r"(?<![\w$.#'])(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)\b|(?<![\w$.#'])(\d+)\b(?!')")


def op_constant(code):
    bases = {"b": 2, "d": 10, "h": 16, "o": 8}
    for m in LITERAL.finditer(code):
        if in_range_select(code, m.start()):
            continue
        if m.group(5) is not None:
            return m.start(), m.end(), str(int(m.group(5)) + 1)
        width, sign, base, digits = m.group(1), m.group(2), m.group(3), m.group(4)
        radix = bases[base.lower()]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
        text = {2: format(value, "b"), 10: str(value), 16: format(value, "x"), 8: format(value, "o")}[radix]
        return m.start(), m.end(), f"{width}'{sign}{base}{text}"


def matching(code, start, open_char, close_char):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == open_char:
            depth += 1
        elif code[i] == close_char:
            depth -= 1
            if depth == 0:
                return i
    return -1


def op_condition(code):
    m = re.search(r"\bif\s*\(", code)
    if m:
        open_pos = m.end() - 1
        close_pos = matching(code, open_pos, "(", ")")
        if close_pos > 0:
            inner = code[open_pos + 1:close_pos]
            return open_pos, close_pos + 1, f"(!({inner}))"


def op_ternary(code):
    question = code.find("?")
    if question < 0:
        return None
    depth = 0
    colon = -1
    for i in range(question + 1, len(code)):
        if code[i] in "([{":
            depth += 1
        elif code[i] in ")]}":
            depth -= 1
        elif code[i] == "?" and depth == 0:
            return None
        elif code[i] == ":" and depth == 0:
            colon = i
            break
    if colon < 0:
        return None
    depth = 0
    end = len(code)
    for i in range(colon + 1, len(code)):
        if code[i] in "([{":
            depth += 1
        elif code[i] in ")]}":
            if depth == 0:
                end = i
                break
            depth -= 1
        elif code[i] in ";,?" and depth == 0:
            end = i
            break
    first = code[question + 1:colon].strip()
    second = code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return question, end, f"? {second} : {first}"


OPERATORS = [
    ("eq-ne", op_eq),
    ("relational", op_relational),
    ("add-sub", op_add_sub),
    ("and-or", op_and_or),
    ("logic-and-or", op_logic),
    ("not-removal", op_not),
    ("constant-plus-one", op_constant),
    ("invert-condition", op_condition),
    ("swap-ternary", op_ternary),
]


def faults(code):
    found = []
    for name, operator in OPERATORS:
        site = operator(code)
        if site:
            found.append((name, site))
    return found

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------


def unit_files(lists):
    units = []
    for flist in lists:
        unit = pathlib.Path(flist).stem
        for line in pathlib.Path(flist).read_text().split("\n"):
            word = line.strip()
            if word.endswith(".v") and not word.startswith(("//", "#")):
                # Generated constant tables hold no hand-written logic
                head = pathlib.Path(word).read_text().split("\n")[:10]
                if any("Generated by" in text for text in head):
                    continue
                units.append((unit, word))
    return units


def test_for(unit, source):
    module = re.search(r"^\s*module\s+(\w+)", pathlib.Path(source).read_text(), re.M)
    for top in sorted(pathlib.Path("dv/unit").glob("*/top.txt")):
        if module and top.read_text().strip() == module.group(1):
            return f"unit/{top.parent.name}"
    if pathlib.Path(f"dv/unit/{unit}/tb.cpp").exists():
        return f"unit/{unit}"
    return "hld_tb --all"


def random_source(seed, path):
    with open(path, "wb") as out:
        for block in range(1 << 15):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines from the RTL units.")
    parser.add_argument("--lists", nargs="+", default=sorted(str(p) for p in pathlib.Path("rtl").glob("*/*.f")))
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--seed", default="headland-dfe")
    parser.add_argument("--add", action="store_true", help="append a later draw to an existing table")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    existing = []
    if out.exists():
        if not args.add:
            sys.exit(f"draw_mutants.py: {out} exists, a later draw needs --add and only adds rows")
        existing = [line.split("\t") for line in out.read_text().split("\n")
                    if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in existing}

    # candidate lines
    candidates = {}
    for unit, source in unit_files(args.lists):
        raw_lines = pathlib.Path(source).read_text().split("\n")
        for number, (code, raw) in enumerate(zip(masked_lines("\n".join(raw_lines)), raw_lines), 1):
            if (source, str(number)) in taken or not is_candidate(code, raw):
                continue
            found = faults(code)
            if found:
                kind = "control" if is_control(code) else "data"
                candidates[f"{source}:{number}"] = (unit, source, number, kind, raw.rstrip(), found)
    if not candidates:
        sys.exit("draw_mutants.py: no candidate line in the RTL units")

    # one shuffle of every candidate, fixed random source
    with tempfile.TemporaryDirectory() as scratch:
        pool = pathlib.Path(scratch, "pool")
        source = pathlib.Path(scratch, "random")
        pool.write_text("\n".join(sorted(candidates)) + "\n")
        random_source(args.seed, source)
        order = subprocess.run(["shuf", f"--random-source={source}", str(pool)],
                               check=True, capture_output=True, text=True).stdout.split()

    wanted = {"control": args.control, "data": args.data}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    rows = []
    for key in order:
        unit, source, number, kind, raw, found = candidates[key]
        if wanted[kind] == 0:
            continue
        name, (start, end, text) = found[(next_id + len(rows)) % len(found)]
        new = raw[:start] + text + raw[end:]
        rows.append([f"m{next_id + len(rows):02d}", unit, source, str(number), kind, name,
                     raw, new, test_for(unit, source)])
        wanted[kind] -= 1
    short = {kind: count for kind, count in wanted.items() if count}
    if short:
        print(f"draw_mutants.py: too few candidates, missing {short}", file=sys.stderr)

    with open(out, "a" if existing else "w") as table:
        if not existing:
            table.write("\n".join(HEADER) + "\n")
            table.write("# Drawn with shuf, random source seeded with \"" + args.seed + "\".\n")
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"draw_mutants.py: {len(rows)} rows from {len(candidates)} candidate lines into {out}")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
