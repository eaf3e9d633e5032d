#!/usr/bin/env python3
"""Draw RTL lines with shuf and append one mutant per line to the mutant table.

Half of the lines (the odd one included) are drawn from control lines, which
hold a condition, a logical operator or a comparison, and half from the other
lines. The fault of a line is one of OPERATORS that applies to it, chosen by a
generator seeded from the seed and the line, so a draw repeats on the same RTL.
"""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys

COLUMNS = ["id", "file", "line", "class", "operator", "old text", "new text", "test", "state"]
OPERATORS = ("eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and", "bitand_to_bitor",
             "bitor_to_bitand", "plus_to_minus", "minus_to_plus", "off_by_one",
             "constant_flip", "swap_ternary", "negate_condition", "drop_enable")

# lines that declare, instantiate, assert or reset rather than compute
SKIP_RE = re.compile(
    r"^\s*(?:(?:input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter|localparam|"
    r"typedef|import|module|endmodule|function|endfunction|generate|endgenerate|for|"
    r"end(?!\s+else)|endcase|default|always_ff|always_comb|initial|return)\b|[`.)]"
    r"|[A-Za-z_]\w*\s*(?:#\s*\(|[A-Za-z_]\w*\s*\(\s*$))"
    r"|\b(?:assert|assume|cover|property|bind|\$error|\$display)\b|\brst\w*|\breset\w*"
    r"|begin\s*:", re.IGNORECASE)
CONTROL_RE = re.compile(r"\b(?:if|case)\b|\?|&&|\|\||==|!=|!|(?<![<>=])[<>]")
CONTROL_WORDS = re.compile(r"valid|ready|enable|state|grant|request|busy|done|stall|full|empty|"
                           r"start|last|commit|abort|drain|flush|pending|active|error|sweep|"
                           r"rollback|open|timer|hit|miss|push|pop|accept", re.IGNORECASE)
OPENING_RE = re.compile(r"^\s*(?:input|output|logic|parameter|localparam|typedef|enum|struct|"
                        r"module|package|function)\b")
LITERAL_RE = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)\b")


def depth_before(code):
    level, depths = 0, []
    for char in code:
        level -= char in ")]}"
        depths.append(level)
        level += char in "([{"
    return depths


def innermost(code):
    """The bracket that is open at the end of code."""
    stack = []
    for char in code:
        if char in "([{":
            stack.append(char)
        elif char in ")]}" and stack:
            stack.pop()
    return stack[-1] if stack else ""


def assignment(code):
    """Index just past the assignment operator at depth 0, or 0."""
    depths = depth_before(code)
    for match in re.finditer(r"(?<![=!<>])(<=|=)(?!=)", code):
        if depths[match.start()] == 0:
            return match.end()
    return 0


def sites(code, name, pattern, replacement, in_index=True):
    """(name, mutated code) for each match of pattern past the assignment."""
    start = assignment(code)
    found = []
    for match in re.finditer(pattern, code):
        if match.start() < start:
            continue
        if not in_index and innermost(code[:match.start()]) == "[":
            continue
        found.append((name, code[:match.start()] + replacement + code[match.end():]))
    return found


def mutations(code, in_flop):
    operand = r"(?<=[\w)\]}'])\s*"
    found = (sites(code, "eq_to_ne", r"(?<![=!<>])==(?!=)", "!=")
             + sites(code, "ne_to_eq", r"!=(?!=)", "==")
             + sites(code, "and_to_or", r"&&", "||")
             + sites(code, "or_to_and", r"\|\|", "&&")
             + sites(code, "bitand_to_bitor", operand + r"&(?![&=])", " |")
             + sites(code, "bitor_to_bitand", operand + r"\|(?![|=\-])", " &")
             + sites(code, "plus_to_minus", operand + r"\+(?![+:])", " -", in_index=False)
             + sites(code, "minus_to_plus", operand + r"-(?![-:>])", " +", in_index=False)
             + sites(code, "off_by_one", r"(?<![<>=!])<(?![<=])", "<=")
             + sites(code, "off_by_one", r"(?<![<>=!-])>(?![>=])", ">=")
             + sites(code, "off_by_one", r"(?<![<>=!])<=", "<")
             + sites(code, "off_by_one", r"(?<![<>=!])>=", ">"))
    for match in LITERAL_RE.finditer(code):
        width, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base]
        try:
            value = int(digits.replace("_", ""), radix) ^ 1
        except ValueError:
            continue
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        found.append(("constant_flip", code[:match.start()] + f"{width}'{base}{text}"
                      + code[match.end():]))
    for match in re.finditer(r"'([01])(?![\w'])", code):
        found.append(("constant_flip", code[:match.start()] + ("'1" if match.group(1) == "0"
                                                              else "'0") + code[match.end():]))
    ternary = re.fullmatch(r"(.*?(?:<=|=)\s*)([^?:;]+?)\s*\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)(\s*;.*)",
                           code)
    if ternary:
        lead, condition, first, second, tail = ternary.groups()
        found.append(("swap_ternary", f"{lead}{condition} ? {second} : {first}{tail}"))
        found.append(("negate_condition", f"{lead}!({condition}) ? {first} : {second}{tail}"))
    condition = re.search(r"\bif\s*\((.*)\)\s*begin\b", code)
    if condition:
        start, end = condition.span(1)
        found.append(("negate_condition", f"{code[:start]}!({code[start:end]}){code[end:]}"))
        if in_flop:
            found.append(("drop_enable", f"{code[:start]}1'b1{code[end:]}"))
    return found


def read_filelist(path):
    files = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            words = text.split("//")[0].split()
            if words[:1] in (["-f"], ["-F"]):
                files += read_filelist(words[1])
            elif words and not words[0].startswith(("-", "+")) and words[0] not in files:
                files.append(words[0])
    return files


def candidates(path, taken):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    in_flop = False
    declaring = False
    reset_until = None
    found = []
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0].rstrip()
        if re.search(r"\balways_ff\b", code):
            in_flop = True
        elif re.search(r"\b(?:always_comb|assign|function)\b", code):
            in_flop = False

        # the reset branch of a flop runs up to its "end else"
        indent = len(text) - len(text.lstrip())
        if reset_until is not None:
            if indent <= reset_until and re.match(r"\s*end\b", code):
                reset_until = None
            continue
        if re.search(r"\bif\s*\(\s*!?\s*rst\w*", code):
            reset_until = indent
            continue

        # declarations may run over several lines
        if declaring or OPENING_RE.match(code):
            declaring = ";" not in code
            continue
        if not code.strip() or "/*" in code or SKIP_RE.search(code) or \
                (path, text.strip()) in taken:
            continue
        options = mutations(code, in_flop)
        if options:
            split = assignment(code)
            control = CONTROL_RE.search(code[split:]) or re.match(r"\s*(?:end\s+else\s+)?if\b", code) \
                or CONTROL_WORDS.search(code[:split])
            kind = "control" if control else "datapath"
            found.append({"file": path, "line": number, "class": kind, "text": text,
                          "code": code, "options": options})
    return found


def random_source(path, seed, label):
    with open(path, "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("count", type=int, help="lines to draw")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--filelist", default="rtl/dmt.f")
    parser.add_argument("--files", nargs="*", default=[], help="only these files of the list")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default=os.path.join(os.environ.get("BUILD_DIR", "build"),
                                                       "mutants", "draw"))
    args = parser.parse_args()

    files = read_filelist(args.filelist)
    missing = sorted(set(args.files) - set(files))
    if missing:
        sys.exit(f"draw: not in {args.filelist}: {' '.join(missing)}")
    files = [path for path in files if not args.files or path in args.files]
    files = [path for path in files
             if not path.endswith(("_pkg.sv", "_checker.sv")) and "/checkers/" not in path]

    with open(args.table, encoding="utf-8") as handle:
        rows = [dict(zip(COLUMNS, text.rstrip("\n").split("\t"))) for text in handle
                if text.strip() and not text.startswith(("#", "id\t"))]
    taken = {(row["file"], row["old text"]) for row in rows}
    pool = [line for path in files for line in candidates(path, taken)]

    # one shuf per class
    os.makedirs(args.work, exist_ok=True)
    drawn = []
    for kind, wanted in (("control", (args.count + 1) // 2), ("datapath", args.count // 2)):
        lines = [line for line in pool if line["class"] == kind]
        if len(lines) < wanted:
            sys.exit(f"draw: {len(lines)} {kind} lines to draw from, {wanted} wanted")
        listing = os.path.join(args.work, f"{kind}.txt")
        source = os.path.join(args.work, f"{kind}.random")
        with open(listing, "w", encoding="utf-8") as handle:
            handle.writelines(f"{index}\n" for index in range(len(lines)))
        random_source(source, args.seed, kind)
        picked = subprocess.run(["shuf", "-n", str(wanted), f"--random-source={source}", listing],
                                check=True, capture_output=True, text=True).stdout.split()
        drawn += [lines[int(index)] for index in picked]

    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_id = max(numbers, default=0) + 1
    with open(args.table, "a", encoding="utf-8") as handle:
        handle.write(f"# draw of {args.count} lines, seed {args.seed}, from {' '.join(files)}\n")
        for line in drawn:
            chooser = random.Random(f"{args.seed}:{line['file']}:{line['line']}")
            operator = chooser.choice([name for name in OPERATORS
                                       if any(name == option for option, _ in line["options"])])
            new_code = chooser.choice([code for name, code in line["options"] if name == operator])
            new_text = (new_code + line["text"][len(line["code"]):]).strip()
            row = [f"M{next_id:03d}", line["file"], str(line["line"]), line["class"], operator,
                   line["text"].strip(), new_text, "", "drawn"]
            handle.write("\t".join(row) + "\n")
            print(" ".join(row[:5]) + "  " + new_text)
            next_id += 1


if __name__ == "__main__":
    main()
