#!/usr/bin/env python3
import csv
import glob
import io
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ASSIGN = re.compile(r"<=|(?<![=!<>])=(?!=)")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|(?<![<])<(?![<])|(?<![->])>(?![>])|state", re.I)
TABLE_HEAD = """Mutants
=======

Every row below is a deliberate test bug: a one-line fault in the RTL that
``make mutants`` applies to a copy of the tree, never to the product source.
The named test must fail on the mutated copy. Rows are drawn once and only
added to later, and a row leaves the table only if it does not build or its
line is gone.

.. csv-table:: Deliberate RTL faults
   :header: "id", "unit", "file", "line", "old text", "new text", "test"

"""


def operators():
    with open(os.path.join(HERE, "operators.txt")) as f:
        return [line.rstrip("\n").split("\t") for line in f if line.strip()]


def code(text):
    return text.split("//")[0].rstrip()


def region(text):
    """Start of the part of a statement that a fault may touch."""
    body = code(text)
    if re.match(r"\s*(end\s+)?(else\s+)?(if|unique\s+case|case|priority\s+case)\b", body):
        return 0
    depth = 0
    for index, char in enumerate(body):
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and ASSIGN.match(body, index):
            return index + (2 if body.startswith("<=", index) else 1)
    return 0


def mutations(text):
    """Each operator's fault at its first match, outside brackets unless it is an index fault."""
    start, body = region(text), code(text)
    depth, inside = 0, []
    for char in body:
        depth += (char == "[") - (char == "]")
        inside.append(depth > 0 or char == "]")
    for name, pattern, replacement in operators():
        for match in re.compile(pattern).finditer(body, start):
            if inside[match.start()] and not name.startswith("index"):
                continue
            new = body[: match.start()] + match.expand(replacement) + body[match.end():]
            if new != body:
                yield name, new + text[len(body):]
            break


def logic_lines(path):
    """Line numbers inside always blocks and assign statements, outside assertions."""
    in_assertions = in_assign = False
    depth = 0
    with open(path) as f:
        for number, text in enumerate(f, 1):
            body = code(text)
            if re.match(r"\s*`ifndef\s+SYNTHESIS", body):
                in_assertions = True
            if in_assertions:
                in_assertions = not re.match(r"\s*`endif", body)
                continue
            words = re.findall(r"\b(begin|end|case|endcase)\b", body)
            opened = words.count("begin") + words.count("case")
            closed = words.count("end") + words.count("endcase")
            if re.match(r"\s*always(_ff|_comb|_latch)?\b", body):
                depth = opened - closed
                if depth <= 0:
                    yield number
                continue
            if depth > 0:
                depth += opened - closed
                yield number
                continue
            if re.match(r"\s*assign\b", body) or in_assign:
                in_assign = not body.endswith(";")
                yield number


def candidates(units):
    for unit in units:
        for path in sorted(glob.glob(f"rtl/{unit}/*.sv")):
            lines = open(path).read().split("\n")
            for number in logic_lines(path):
                text = lines[number - 1]
                if any(mutations(text)):
                    kind = "control" if CONTROL.search(code(text)[region(text):] or code(text)) else "datapath"
                    if re.match(r"\s*(end\s+)?(else\s+)?if\b|\s*(unique\s+)?case\b", text):
                        kind = "control"
                    print(f"{kind}\t{path}\t{number}")


def read_rows(table):
    if not os.path.exists(table):
        return []
    lines = open(table).read().split("\n")
    start = next(i for i, line in enumerate(lines) if line.startswith(".. csv-table::"))
    body = [line[3:] for line in lines[start + 1:] if line.startswith("   ") and not line.startswith("   :")]
    return list(csv.reader(io.StringIO("\n".join(body)), skipinitialspace=True))


def main(command, *args):
    if command == "candidates":
        candidates(args)
    elif command == "operators":
        text = open(args[0]).read().split("\n")[int(args[1]) - 1]
        print("\n".join(name for name, _ in mutations(text)))
    elif command == "mutate":
        text = open(args[0]).read().split("\n")[int(args[1]) - 1]
        print(dict(mutations(text))[args[2]].strip())
    elif command == "rows":
        for row in read_rows(args[0]):
            print("\t".join(row))
    elif command == "append":
        if not os.path.exists(args[0]):
            with open(args[0], "w") as f:
                f.write(TABLE_HEAD)
        with open(args[0], "a") as f:
            for line in sys.stdin:
                out = io.StringIO()
                csv.writer(out, quoting=csv.QUOTE_ALL, lineterminator="").writerow(line.rstrip("\n").split("\t"))
                f.write("   " + out.getvalue() + "\n")
    elif command == "apply":
        root, path, number, old, new = args
        target = os.path.join(root, path)
        lines = open(target).read().split("\n")
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        index = int(number) - 1
        if index >= len(lines) or lines[index].strip() != old:
            if len(matches) != 1:
                sys.exit(f"{path}:{number}: line gone")
            index = matches[0]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new
        open(target, "w").write("\n".join(lines))
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main(*sys.argv[1:])
