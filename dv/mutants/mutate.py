#!/usr/bin/env python3
"""One-line RTL faults: candidate lines, the fixed operator list, and applying a table row."""
import re
import sys

# Lines that are never mutated: comments, declarations, assertions, simulation-only code
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|package\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|typedef\b|function\b|endfunction\b|task\b|genvar\b|initial\b|"
    r"\$)")
ASSERTION = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|disable\s+iff)\b|\$error|\$fatal|"
    r"\$display|\|->|\|=>|##")
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
# Control logic: conditions, loops, and assignments to handshake, state, pointer or select signals
CONTROL_FLOW = re.compile(r"\b(if|else|case|unique|priority|for)\b")
CONTROL_NAME = re.compile(
    r"valid|ready|state|enable|_en\b|_we\b|flush|kill|squash|stall|full|empty|count|ptr|pointer|"
    r"head|tail|busy|drop|hit|miss|pending|fire|grant|req|ack|sweep|wait|stale|halt|commit|alloc|"
    r"sel|run|live|active|hold|take|fits|read|write|issue|remove|keep|done|first|last|offer|accept")
TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*)\s*(?:<=|=(?!=))")

SIZED_DECIMAL = re.compile(r"(\d+)'d(\d+)")
PLAIN_INTEGER = re.compile(r"(?<![\w'\[:.$])(\d+)(?![\w'\]:.])")
TERM = r"!?[A-Za-z_][\w.]*(?:\[[^\]]*\])?(?=\s*(?:&&|\|\||\)|;|$))"
RESET_CONSTANT = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}


def code_part(line):
    """The line without a trailing comment."""
    return line.split("//", 1)[0]


def negate_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                inner = line[match.end():index]
                return line[:match.end()] + "!(" + inner + ")" + line[index:]
    return None


def swap_and_or(line):
    match = re.search(r"&&|\|\|", line)
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "&&"
    return line[:match.start()] + other + line[match.end():]


def swap_equality(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    other = "!=" if match.group(0) == "==" else "=="
    return line[:match.start()] + other + line[match.end():]


def constant_off_by_one(line):
    code = code_part(line)
    match = SIZED_DECIMAL.search(code)
    if match:
        # Step down at the top of the range, so that the constant still fits its width
        width, value = int(match.group(1)), int(match.group(2))
        value = value + 1 if value + 1 < (1 << width) else value - 1
        return line[:match.start(2)] + str(value) + line[match.end(2):]
    assignment = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
    if not assignment:
        return None
    match = PLAIN_INTEGER.search(code, assignment.end())
    if not match:
        return None
    return line[:match.start()] + str(int(match.group(1)) + 1) + line[match.end():]


def drop_term(line):
    match = re.search(r"\s*(&&|\|\|)\s*" + TERM, line)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def invert_reset_value(line):
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", line)
    if not match:
        return None
    constant = match.group(1)
    return line[:match.start(1)] + RESET_CONSTANT[constant] + line[match.end(1):]


def swap_ternary(line):
    match = re.search(r"\?\s*([^?:;\[\]]+?)\s*:\s*([^?:;\[\]]+?)\s*;", line)
    if not match or match.group(1).strip() == match.group(2).strip():
        return None
    return (line[:match.start()] + "? " + match.group(2) + " : " + match.group(1) + ";" +
            line[match.end():])


def stuck_at_zero(line):
    code = code_part(line)
    match = re.match(r"^(\s*(?:assign\s+)?[A-Za-z_][\w.]*(?:\[[^\]]*\])*\s*=)(?!=)\s*(.+?);\s*$",
                     code)
    if not match or re.fullmatch(r"'0|'1|\d+'[bdh]\w+|\d+", match.group(2).strip()):
        return None
    return match.group(1) + " '0;" + line[len(code.rstrip()):]


def remove_negation(line):
    match = re.search(r"!(?!=)|~(?![\^&|])", code_part(line))
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


OPERATORS = {
    "negate_condition": negate_condition,
    "swap_and_or": swap_and_or,
    "swap_equality": swap_equality,
    "constant_off_by_one": constant_off_by_one,
    "drop_term": drop_term,
    "invert_reset_value": invert_reset_value,
    "swap_ternary": swap_ternary,
    "stuck_at_zero": stuck_at_zero,
    "remove_negation": remove_negation,
}


def is_control(code):
    """Control flow, or an assignment whose target is a control signal (by its name)."""
    if CONTROL_FLOW.search(code):
        return True
    target = TARGET.match(code)
    return bool(CONTROL_NAME.search(target.group(1) if target else code))


def operators_for(line):
    if SKIP.match(line) or ASSERTION.search(line) or RESET_TEST.search(line) or "\t" in line:
        return []
    return [name for name, rewrite in OPERATORS.items() if rewrite(line) not in (None, line)]


def candidates(paths):
    """One row per mutable line: file, line number, class, operators, text."""
    for path in paths:
        in_property = False
        in_assertion = False
        simulation_depth = 0
        in_type = False
        with open(path, encoding="utf-8") as source:
            for number, raw in enumerate(source, start=1):
                line = raw.rstrip("\n")

                # Simulation-only code between `ifndef SYNTHESIS and its `endif
                if simulation_depth or re.match(r"\s*`ifndef\s+SYNTHESIS\b", line):
                    if re.match(r"\s*`if", line):
                        simulation_depth += 1
                    elif re.match(r"\s*`endif\b", line):
                        simulation_depth -= 1
                    continue

                # Members of enum and struct types over several lines
                if in_type:
                    in_type = "}" not in code_part(line)
                    continue
                if re.search(r"\b(enum|struct|union)\b[^}]*\{[^}]*$", code_part(line)):
                    in_type = True
                    continue

                # Property bodies and assertion statements over several lines
                if re.search(r"\bproperty\b", line):
                    in_property = not re.search(r"\bendproperty\b", line)
                if re.search(r"\b(assert|assume|cover)\b", code_part(line)):
                    in_assertion = True
                if in_property or in_assertion or re.search(r"\bendproperty\b", line):
                    if in_assertion and ";" in code_part(line):
                        in_assertion = False
                    continue
                names = operators_for(line)
                if names:
                    kind = "control" if is_control(code_part(line)) else "datapath"
                    print("\t".join([path, str(number), kind, ",".join(names), line.strip()]))


def apply_row(path, number, old, new):
    """Put the new text in place of the old line; the nearest exact match if the line moved."""
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")
    matches = [index for index, line in enumerate(lines) if line.strip() == old]
    if not matches:
        return "gone"
    index = min(matches, key=lambda candidate: abs(candidate + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(path, "w", encoding="utf-8") as target:
        target.write("\n".join(lines))
    return "applied" if index + 1 == number else "moved"


def main(argv):
    if len(argv) >= 2 and argv[1] == "candidates":
        candidates(argv[2:])
    elif len(argv) == 4 and argv[1] == "rewrite":
        print(OPERATORS[argv[2]](argv[3]).strip())
    elif len(argv) == 6 and argv[1] == "apply":
        print(apply_row(argv[2], int(argv[3]), argv[4], argv[5]))
    else:
        sys.exit("usage: mutate.py candidates FILE... | rewrite OPERATOR TEXT | "
                 "apply FILE LINE OLD NEW")


if __name__ == "__main__":
    main(sys.argv)
