#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import hashlib
import pathlib
import random
import re
import subprocess
import tempfile

TEST_BY_UNIT = {
    "rdma": "tb_bmb_rdma_kvbuf",
    "kvbuf": "tb_bmb_rdma_kvbuf",
    "sched": "tb_bmb_sched",
    "bwalk": "tb_bmb_sched",
    "mac": "tb_bmb_mac",
    "smax": "tb_bmb_smax",
    "norm": "tb_bmb_smax",
    "quant": "tb_bmb_quant",
    "qload": "tb_bmb_quant",
    "kvapp": "tb_bmb_quant",
    "wdma": "tb_bmb_wdma",
    "kvdec": "tb_bmb_mac",
}
DEFAULT_TEST = "mixed_dims"
SKIPPED_FILES = {"bmb_pkg.sv", "bmb_tables_pkg.sv", "bmb_top.sv"}
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]

ROOT = pathlib.Path(__file__).resolve().parents[2]

STRUCTURAL = re.compile(
    r"^(end|begin|else|end else|end else begin|endcase|endmodule|endfunction|endpackage|"
    r"endgenerate|default\s*:\s*;?|default\s*:\s*begin)\b[\w\s:]*$")
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|import|"
    r"module|package|function|task|genvar|for|case|unique|priority|always_ff|always_comb|"
    r"`\w+)\b")
TYPED_NAME = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]?$")
UPPER_ITEM = re.compile(r"^\.?[A-Z][A-Z0-9_]*\s*(=|\()")
CONDITION = re.compile(r"^(end\s+else\s+)?(if|else if|case)\b")
CONTROL_WORDS = re.compile(
    r"(state|valid|ready|count|cnt|ptr|full|empty|busy|done|hold|fire|grant|request|req|free|"
    r"last|first|alloc|release|pop|push|accept|stall|pend|hit|clear|error|idle|enable|wait|"
    r"users|expected|take|issue|step|phase|retire|abort|start|seen|owner|select|sel|mask|want|"
    r"need|cancel|active|found|older|known)")


def code_part(text):
    """Line without its comment and string literals, same length, so offsets still apply."""
    code = re.sub(r'"[^"]*"', lambda m: " " * len(m.group(0)), text)
    cut = code.find("//")
    if cut >= 0:
        code = code[:cut] + " " * (len(code) - cut)
    return code


def bracket_depths(code):
    """Nesting inside [] and inside the width of a cast, where a fault would change a width."""
    masked = [0] * len(code)
    for m in re.finditer(r"\([^()]*\)'|\w+'\(?", code):
        for i in range(m.start(), m.end()):
            masked[i] = 1
    depths = []
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        depths.append(depth + masked[i])
        if ch == "]":
            depth = max(depth - 1, 0)
    return depths


def is_assignment(code, index):
    """True when the ' <= ' at index is a nonblocking assignment rather than a compare."""
    at = len(code[:index].rstrip())
    depth = 0
    while at > 0 and (depth or code[at - 1] in "]." or code[at - 1].isalnum() or code[at - 1] == "_"):
        depth += {"]": 1, "[": -1}.get(code[at - 1], 0)
        at -= 1
    prefix = code[:at].rstrip()
    return prefix == "" or prefix.endswith((")", "else", "begin", ":"))


def find_operator(code, token):
    depths = bracket_depths(code)
    for m in re.finditer(re.escape(token), code):
        if depths[m.start()] != 0:
            continue
        if token == " <= " and is_assignment(code, m.start()):
            continue
        return m.start()
    return -1


def swap(token, replacement):
    def apply(text, code):
        at = find_operator(code, token)
        if at < 0:
            return None
        return text[:at] + replacement + text[at + len(token):]
    return apply


def matching_paren(code, open_at):
    depth = 0
    for i in range(open_at, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def invert_condition(text, code):
    m = re.search(r"\bif\s*\(", code)
    if not m:
        return None
    open_at = m.end() - 1
    close_at = matching_paren(code, open_at)
    if close_at < 0:
        return None
    return text[:open_at + 1] + "!(" + text[open_at + 1:close_at] + ")" + text[close_at:]


def flip_constant(text, code):
    m = re.search(r"1'b[01]|(?<![\w'])'[01](?![\w'])", code)
    if not m:
        return None
    old = m.group(0)
    new = old[:-1] + ("1" if old[-1] == "0" else "0")
    return text[:m.start()] + new + text[m.end():]


def off_by_one(text, code):
    compare = r"(?:==|!=|<=|>=|<|>)\s*"
    for m in re.finditer(compare + r"(?:(\d+)'d)?(\d+)\b(?!')", code):
        if is_compare_position(code, m.start()):
            width, value = m.group(1), int(m.group(2))
            new_value = value + 1
            if width and new_value >= (1 << int(width)):
                new_value = value - 1
            return text[:m.start(2)] + str(new_value) + text[m.end(2):]
    for m in re.finditer(compare + r"(?:\w+'\()?([A-Z][A-Z0-9_]*)\b(?!')", code):
        if is_compare_position(code, m.start()):
            return text[:m.start(1)] + "(" + m.group(1) + " + 1)" + text[m.end(1):]
    return None


def is_compare_position(code, index):
    if bracket_depths(code)[index] != 0:
        return False
    if code.startswith("<=", index) and is_assignment(code, index - 1):
        return False
    return index > 0 and code[index - 1] == " "


TERM = r"!?(?:\w+(?:'\([^()]*\))?(?:\[[^\]]*\])*(?:\.\w+)*|\([^()]*\))"


def drop_term(text, code):
    depths = bracket_depths(code)
    for op in (" && ", " || ", " & ", " | ", " + "):
        pattern = re.escape(op) + TERM + r"(?=\s*(?:\)(?!')|[;,?]|&&|\|\||$))"
        for m in re.finditer(pattern, code):
            if depths[m.start()] == 0:
                return text[:m.start()] + text[m.end():]
    return None


OPERATORS = [
    ("eq_to_ne", swap(" == ", " != ")),
    ("ne_to_eq", swap(" != ", " == ")),
    ("lt_to_le", swap(" < ", " <= ")),
    ("le_to_lt", swap(" <= ", " < ")),
    ("gt_to_ge", swap(" > ", " >= ")),
    ("ge_to_gt", swap(" >= ", " > ")),
    ("add_to_sub", swap(" + ", " - ")),
    ("sub_to_add", swap(" - ", " + ")),
    ("land_to_lor", swap(" && ", " || ")),
    ("lor_to_land", swap(" || ", " && ")),
    ("and_to_or", swap(" & ", " | ")),
    ("or_to_and", swap(" | ", " & ")),
    ("invert_condition", invert_condition),
    ("flip_constant", flip_constant),
    ("off_by_one", off_by_one),
    ("drop_term", drop_term),
]


def unit_files(rtl):
    return sorted(p for p in rtl.glob("bmb_*.sv") if p.name not in SKIPPED_FILES)


def candidate_lines(path):
    """Line numbers that can take a fault, outside the assertion blocks."""
    lines = path.read_text().splitlines()
    skip_depth = 0
    reset_depth = 0
    result = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if skip_depth:
            if stripped.startswith(("`ifdef", "`ifndef")):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip_depth = 1
            continue

        # Reset branches are left alone
        words = re.findall(r"\b(begin|end)\b", code_part(text))
        if reset_depth:
            for word in words:
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            continue
        if re.match(r"^if\s*\(\s*!\s*i_rst_n\s*\)", stripped):
            reset_depth = words.count("begin")
            continue

        code = code_part(text).strip()
        if not code or "\t" in text or code.startswith(("/*", "*")):
            continue
        if STRUCTURAL.match(code) or DECLARATION.match(code) or TYPED_NAME.match(code):
            continue
        if UPPER_ITEM.match(code) or "assert" in code or "$" in code:
            continue
        if any(apply(text, code_part(text)) for _, apply in OPERATORS):
            result.append(number)
    return result


def classify(text):
    code = code_part(text).strip()
    if CONDITION.match(code):
        return "control"
    m = re.match(r"^(?:assign\s+)?\.?([\w\.]+)", code)
    head = m.group(1) if m else code
    return "control" if CONTROL_WORDS.search(head.lower()) else "data"


def changed_lines(root, name, since):
    """Line numbers of name that are new or changed since the commit since."""
    diff = subprocess.run(["git", "-C", str(root), "diff", "-U0", since, "--", name],
                          check=True, capture_output=True, text=True).stdout
    lines = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(m.group(1)), int(m.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def test_for(path):
    unit = path.stem.split("_")[1]
    return TEST_BY_UNIT.get(unit, DEFAULT_TEST)


def pick_fault(seed, file_name, number, text):
    order = list(OPERATORS)
    random.Random(f"{seed}:{file_name}:{number}").shuffle(order)
    code = code_part(text)
    for _, apply in order:
        new = apply(text, code)
        if new is not None and new != text:
            return new
    return None


def shuffled(entries, seed):
    """shuf over the candidate list, fed by a random-source file made from the seed."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(f"bmb-mutants-{seed}".encode()).digest(1 << 20))
        source.flush()
        out = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(entries) + "\n",
                             capture_output=True, text=True, check=True)
    return out.stdout.split()


def read_table(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", type=pathlib.Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--root", type=pathlib.Path, default=ROOT)
    parser.add_argument("--since", help="draw only over lines new or changed since this commit")
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)

    entries = []
    for path in unit_files(args.root / "rtl"):
        name = path.relative_to(args.root).as_posix()
        lines = candidate_lines(path)
        if args.since:
            changed = changed_lines(args.root, name, args.since)
            lines = [n for n in lines if n in changed]
        entries += [f"{name}:{n}" for n in lines if (name, str(n)) not in taken]

    # Half control, half data
    quota = {"control": args.count - args.count // 2, "data": args.count // 2}
    new_rows = []
    for entry in shuffled(entries, args.seed):
        if not any(quota.values()):
            break
        name, number = entry.rsplit(":", 1)
        text = (args.root / name).read_text().splitlines()[int(number) - 1]
        kind = classify(text)
        if quota[kind] == 0:
            continue
        new = pick_fault(args.seed, name, number, text)
        if new is None:
            continue
        quota[kind] -= 1
        new_rows.append({"id": f"m{next_id:03d}", "file": name, "line": number, "kind": kind,
                         "old": text, "new": new, "test": test_for(pathlib.Path(name))})
        next_id += 1

    if any(quota.values()):
        raise SystemExit(f"draw_mutants: too few candidate lines, short by {quota}")

    if not args.table.exists():
        args.table.parent.mkdir(parents=True, exist_ok=True)
        args.table.write_text("\t".join(COLUMNS) + "\n")
    with args.table.open("a") as f:
        for row in new_rows:
            f.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['test']}")
    print(f"draw_mutants: {len(new_rows)} rows added to {args.table.name}")


if __name__ == "__main__":
    main()
