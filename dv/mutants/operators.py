import re

IDENT = r"[A-Za-z_][A-Za-z0-9_$.]*(?:\[[^\]]*\])*"
CONTROL_WORDS = re.compile(
    r"\b\w*(valid|ready|en|enable|state|next|pop|push|commit|rollback|credit|done|last|full|empty|"
    r"stall|busy|start|abort|hit|miss|error|err|kind)\w*\b|\bif\b|\bcase\b|\?",
    re.IGNORECASE,
)
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|package\b|endpackage|import\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|typedef\b|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|function\b|"
    r"endfunction|task\b|endtask|assert\b|assume\b|cover\b|property\b|endproperty|sequence\b|"
    r"endsequence|default\s+(clocking|disable)|always_ff\b|always_comb\b|always_latch\b|always\b|"
    r"initial\b|final\b|generate\b|endgenerate|endcase\b|\)\s*;|\$)"
    r"|^\s*(end|begin|else|default)\b\s*(:\s*\w+)?\s*(begin)?\s*(:\s*\w+)?\s*$"
)
ENABLE_WORDS = re.compile(
    r"\b\w*(valid|ready|_en|enable|push|pop|we|write|commit|rollback|done|start|abort|hit|stall)\w*\b",
    re.IGNORECASE,
)
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+property\b|\$(error|fatal|warning|info|display)")
CASE_LABEL = r"(?:[A-Za-z_]\w*(?:::[A-Za-z_]\w*)*\s*:(?!:)\s*)?"
ASSIGNMENT = re.compile(r"^\s*" + CASE_LABEL + r"(?:assign\s+)?" + IDENT + r"\s*(?:<=|=)(?!=)")
# statements that run over several lines and are never mutated
DECLARATION = re.compile(r"^\s*(?:\w+\s*:\s*)?(localparam|parameter|typedef|assert|assume|cover|property|sequence)\b")
NOT_SYNTHESIZED = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")


def _operand_end(text, start):
    """End index of the operand that starts at `start` (skipping blanks and unary !/~)."""
    index = start
    while index < len(text) and text[index] in " \t!~":
        index += 1
    if index < len(text) and text[index] == "(":
        depth = 0
        while index < len(text):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            index += 1
            if depth == 0:
                return index
        return None
    match = re.compile(IDENT + r"|\d+'[sS]?[bBhHdDoO][0-9a-fA-F_xXzZ]+|\d+").match(text, index)
    return match.end() if match else None


def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    open_at = match.end() - 1
    close_at = _operand_end(line, open_at)
    if close_at is None:
        return None
    return line[:open_at] + "(!" + line[open_at:close_at] + ")" + line[close_at:]


def swap_equality(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return line[:match.start()] + swapped + line[match.end():]


def _drop_term(line, operator):
    index = line.find(operator)
    if index < 0:
        return None
    end = _operand_end(line, index + len(operator))
    if end is None:
        return None
    start = index
    while start > 0 and line[start - 1] in " \t":
        start -= 1
    return line[:start] + line[end:]


def drop_and_term(line):
    return _drop_term(line, "&&")


def drop_or_term(line):
    return _drop_term(line, "||")


def stuck_enable(line):
    match = re.match(r"^(\s*(?:assign\s+)?" + IDENT + r"\s*(?:<=|=)\s*)([^;]+);(.*)$", line)
    if not match or not ENABLE_WORDS.search(match.group(1)):
        return None
    if match.group(2).strip() in ("1'b0", "'0", "0"):
        return match.group(1) + "1'b1;" + match.group(3)
    return match.group(1) + "1'b0;" + match.group(3)


def _body_start(line):
    """Index just past the assignment operator of an assignment line, a case label allowed before it."""
    assignment = ASSIGNMENT.match(line)
    return assignment.end() if assignment else 0


def swap_relational(line):
    body_start = _body_start(line)
    pattern = re.compile(r"(?<![<>=!|\-])(<=|>=|<|>)(?![<>=])")
    for match in pattern.finditer(line, body_start):
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return line[:match.start()] + swapped + line[match.end():]
    return None


def off_by_one(line):
    body_start = _body_start(line)
    pattern = re.compile(r"(?<![\w'.])(\d+)'([sS]?)([dD])(\d+)\b|(?<![\w'.\[:])(\d+)(?![\w':\]])")
    for match in pattern.finditer(line, body_start):
        if match.group(5) is not None:
            value = int(match.group(5))
            return line[:match.start()] + str(value + 1 if value == 0 else value - 1) + line[match.end():]
        width, signed, base, value = match.group(1), match.group(2), match.group(3), int(match.group(4))
        value = value + 1 if value == 0 else value - 1
        return line[:match.start()] + f"{width}'{signed}{base}{value}" + line[match.end():]
    return None


def swap_arithmetic(line):
    match = re.search(r"(?<=[\w)\]\s])\s(\+|-)\s(?=[\w(])", line)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return line[:match.start(1)] + swapped + line[match.end(1):]


def swap_bitwise(line):
    match = re.search(r"(?<![&|^~])\s(&|\||\^)\s(?![&|^])", line)
    if not match:
        return None
    swapped = {"&": "|", "|": "&", "^": "|"}[match.group(1)]
    return line[:match.start(1)] + swapped + line[match.end(1):]


# fixed operator lists; a drawn line takes one applicable operator of its class
CONTROL_OPERATORS = (
    ("invert-condition", invert_condition),
    ("swap-equality", swap_equality),
    ("drop-and-term", drop_and_term),
    ("drop-or-term", drop_or_term),
    ("stuck-enable", stuck_enable),
    ("swap-relational", swap_relational),
)
DATA_OPERATORS = (
    ("off-by-one", off_by_one),
    ("swap-arithmetic", swap_arithmetic),
    ("swap-bitwise", swap_bitwise),
    ("swap-equality", swap_equality),
    ("swap-relational", swap_relational),
)


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def is_candidate(line):
    code = strip_comment(line)
    if "\t" in line:
        return False
    return bool(code.strip()) and not SKIP.match(code) and not ASSERTION.search(code)


def candidate_lines(text):
    """(number, line) of every line that may be mutated, outside assertions and multi-line declarations."""
    out = []
    conditional = []
    skip_until = None
    for number, line in enumerate(text.splitlines(), 1):
        code = strip_comment(line)
        if re.match(r"^\s*`if(n)?def\b", code):
            conditional.append(bool(NOT_SYNTHESIZED.match(code)))
            continue
        if re.match(r"^\s*`endif\b", code):
            if conditional:
                conditional.pop()
            continue
        if any(conditional):
            continue
        if skip_until is not None:
            if re.search(skip_until, code):
                skip_until = None
            continue
        declaration = DECLARATION.match(code)
        if declaration or ASSERTION.search(code):
            ends = r"\bend" + declaration.group(1) + r"\b" if declaration and declaration.group(1) in (
                "property", "sequence") else r";\s*$"
            if not re.search(ends, code):
                skip_until = ends
            continue
        if is_candidate(line):
            out.append((number, line))
    return out


def line_class(line):
    return "control" if CONTROL_WORDS.search(strip_comment(line)) else "data"


def applicable(line, kind):
    code = strip_comment(line)
    comment = line[len(code):]
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    out = []
    for name, operator in operators:
        new = operator(code)
        if new is not None and new != code:
            out.append((name, new + comment))
    return out
