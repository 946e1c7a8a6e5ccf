#!/usr/bin/env python3
"""Candidate lines, faults and the table of RTL mutants."""

import csv
import re
import sys

HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test"]
TABLE_NOTE = ("# Deliberate test bugs. Each row is applied only to a copy of the RTL in "
              "build/mutants/<id> and never to the product.")

# Fault operators, in a fixed order: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("and_to_or", r" & ", " | "),
    ("or_to_and", r" \| ", " & "),
    ("land_to_lor", r" && ", " || "),
    ("lor_to_land", r" \|\| ", " && "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"~(?=[\w(])", ""),
    ("drop_lnot", r"!(?=[\w(])", ""),
]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|localparam|parameter|typedef|"
    r"input|output|inout|module|endmodule|import|export|function|endfunction|task|endtask|"
    r"genvar|struct|enum|union|package|endpackage|interface|endinterface|modport|return|"
    r"for|foreach|`|\.|\)|\}|[A-Za-z_]\w*_t\b|gfr_\w+\s*(#|\w))")
BLOCK_ONLY = re.compile(r"^(begin|end|else|endcase|endgenerate|generate|default\s*:|"
                        r"end\s+else(\s+begin)?|begin\s*:\s*\w+|end\s*:\s*\w+)\s*;?$")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|"
                       r"endsequence)\b|\$(error|fatal|display|warning|info)")
ALWAYS = re.compile(r"^always(_ff|_comb|_latch)?\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case|casez)\b|\?")
ASSIGN_FF = re.compile(r"^(\w+)(?:\[.*\]|\.\w+)*\s*<=")
ASSIGN_COMB = re.compile(r"^(\w+)(?:\[.*\]|\.\w+)*\s*=[^=]")
CONTROL_NAME = re.compile(r"valid|ready|_en\b|enable|state|ptr|count|busy|pending|done|avail|"
                          r"full|empty|gnt|grant|sel|req|head|tail|take|push|pop|stall|flush|"
                          r"credit|deficit|quota|used|armed|active|free|last|first|hit|match|"
                          r"_we\b|_re\b|^we$|^re$", re.IGNORECASE)
DATA_NAME = re.compile(r"data|payload|word|lanes|carry|residue|hdr|_din|_dout|^din|^dout",
                       re.IGNORECASE)


def code_of(text):
    """Line text without its trailing comment."""
    return re.sub(r"//.*$", "", text).strip()


def invert_condition(code):
    """Invert the condition of an if or else if line."""
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[start + 1:index]
                return code[:start] + "(!(" + inner + "))" + code[index + 1:]
    return None


def apply_operator(text, name):
    """The line with one fault applied at the first place it fits, or None."""
    code = code_of(text)
    if name == "invert_condition":
        new_code = invert_condition(code)
        return None if new_code is None else text.replace(code, new_code, 1)
    for op_name, pattern, replacement in OPERATORS:
        if op_name != name:
            continue
        # A nonblocking assignment's own <= is no comparison
        offset = 0
        assign = ASSIGN_FF.match(code)
        if assign:
            offset = assign.end()
        found = re.compile(pattern).search(code, offset)
        if not found:
            return None
        new_code = code[:found.start()] + replacement + code[found.end():]
        return text.replace(code, new_code, 1)
    raise SystemExit(f"unknown operator {name}")


def operators_for(text):
    """Names of the operators that apply to a line."""
    names = [name for name, _, _ in OPERATORS if apply_operator(text, name) is not None]
    if invert_condition(code_of(text)) is not None:
        names.append("invert_condition")
    return names


def candidates(path):
    """Yield (line number, class, operators, text) for each line that can take a fault."""
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")
    in_assertions = False
    in_condition = False
    always_kind = None
    depth = 0
    for number, raw in enumerate(lines, start=1):
        text = raw.strip()
        code = code_of(raw)
        if re.match(r"^`ifndef\s+SYNTHESIS", code):
            in_assertions = True
            continue
        if in_assertions:
            if re.match(r"^`endif", code):
                in_assertions = False
            continue

        # Follow always blocks by their begin and end
        opened = len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if ALWAYS.match(code):
            always_kind = "ff" if code.startswith("always_ff") else "comb"
            depth = opened
            continue
        in_always = always_kind is not None
        always_kind_now = always_kind
        if always_kind is not None:
            depth += opened
            if depth <= 0:
                always_kind = None

        if not code or code.startswith("/*") or code.startswith("*"):
            continue
        continues_condition = in_condition
        in_condition = bool(re.match(r"^(end\s+)?(else\s+)?if\b", code) or continues_condition) \
            and not re.search(r"(\bbegin|;)$", code)
        if DECLARATION.match(code) or BLOCK_ONLY.match(code) or ASSERTION.search(code):
            continue

        # Reset branches take no fault, since every reset test would catch it at once
        if "rst_n" in code:
            continue
        names = operators_for(text)
        if not names:
            continue

        # Class the line
        kind = "data"
        if CONDITION.search(code) or continues_condition:
            kind = "control"
        elif in_always:
            target = ASSIGN_FF.match(code) or ASSIGN_COMB.match(code)
            if target:
                name = target.group(1)
                if CONTROL_NAME.search(name):
                    kind = "control"
                elif always_kind_now == "ff" and not DATA_NAME.search(name):
                    kind = "control"
        yield number, kind, names, text


def read_table(path):
    with open(path, encoding="utf-8", newline="") as table:
        rows = [line for line in table if not line.startswith("#")]
    return list(csv.DictReader(rows))


def command_candidates(files):
    for path in files:
        for number, kind, names, text in candidates(path):
            print("\t".join([path, str(number), kind, ",".join(names), text]))


def command_row(table, row_id, unit, path, number, kind, operator):
    with open(path, encoding="utf-8") as source:
        text = source.read().split("\n")[int(number) - 1].strip()
    new_text = apply_operator(text, operator)
    if new_text is None:
        raise SystemExit(f"{path}:{number}: {operator} does not apply")
    new_file = False
    try:
        open(table, encoding="utf-8").close()
    except FileNotFoundError:
        new_file = True
    with open(table, "a", encoding="utf-8", newline="") as out:
        if new_file:
            out.write(TABLE_NOTE + "\n")
            out.write(",".join(HEADER) + "\n")
        csv.writer(out, lineterminator="\n").writerow(
            [row_id, unit, path, number, kind, text, new_text, ""])


def command_get(table, row_id, field):
    for row in read_table(table):
        if row["id"] == row_id:
            print(row[field])
            return
    raise SystemExit(f"no mutant {row_id} in {table}")


def command_list(table, units_file):
    units = set()
    with open(units_file, encoding="utf-8") as listing:
        for line in listing:
            line = line.split("#", 1)[0].strip()
            if line:
                units.add(line)
    for row in read_table(table):
        if not units_file or row["unit"] in units:
            print(row["id"])


def command_apply(table, row_id, copy_path):
    for row in read_table(table):
        if row["id"] != row_id:
            continue
        with open(copy_path, encoding="utf-8") as source:
            lines = source.read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            raise SystemExit(f"{row_id}: line {row['line']} of {row['file']} is not the old text")
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(copy_path, "w", encoding="utf-8") as out:
            out.write("\n".join(lines))
        return
    raise SystemExit(f"no mutant {row_id} in {table}")


def command_follow(table):
    """Move each row to the line that now holds its old text, and list rows whose line is gone."""
    with open(table, encoding="utf-8", newline="") as source:
        raw = source.read().split("\n")
    comments = [line for line in raw if line.startswith("#")]
    rows = read_table(table)
    gone = 0
    for row in rows:
        with open(row["file"], encoding="utf-8") as source:
            lines = [line.strip() for line in source.read().split("\n")]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if not matches:
            print(f"{row['id']}: old text gone from {row['file']}")
            gone += 1
            continue
        nearest = min(matches, key=lambda found: abs(found - number))
        print(f"{row['id']}: {row['file']} line {number} moved to {nearest}"
              + (f" (nearest of {len(matches)})" if len(matches) > 1 else ""))
        row["line"] = str(nearest)
    with open(table, "w", encoding="utf-8", newline="") as out:
        for line in comments:
            out.write(line + "\n")
        writer = csv.DictWriter(out, fieldnames=HEADER, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    if gone:
        raise SystemExit(f"{gone} rows lost their line")


def main():
    if len(sys.argv) < 2:
        raise SystemExit("usage: mutate.py candidates|row|get|list|apply|follow ...")
    command, args = sys.argv[1], sys.argv[2:]
    if command == "candidates":
        command_candidates(args)
    elif command == "row":
        command_row(*args)
    elif command == "get":
        command_get(*args)
    elif command == "list":
        command_list(*args)
    elif command == "apply":
        command_apply(*args)
    elif command == "follow":
        command_follow(*args)
    else:
        raise SystemExit(f"unknown command {command}")


if __name__ == "__main__":
    main()
