#!/usr/bin/env python3
# Mutant line draw

import hashlib
import os
import re
import subprocess
import sys
import tempfile
from glob import glob

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.tsv")
UNITS = os.path.join(HERE, "units.txt")
SEED = os.path.join(HERE, "seed.txt")

USAGE = """usage: draw.py list [UNIT...]        candidate lines, class and operators
       draw.py draw LABEL COUNT [UNIT...]  append COUNT rows, half control
       draw.py apply ID COPY_DIR       plant row ID in a copy of the tree"""

COLUMNS = ["id", "draw", "unit", "file", "line", "class", "operator", "old", "new", "test",
           "waiver"]
TABLE_HEAD = ("# Deliberate test bugs. Each row is one planted RTL fault, applied by\n"
              "# dv/mutants/run.sh to a copy under build/mutants/ and never to the product.\n"
              "# Rows are only appended. A row leaves only when it does not build or its\n"
              "# line is gone. The waiver column holds a reason, for at most two rows.\n")

CONTROL_WORDS = {
    "valid", "ready", "enable", "en", "ptr", "pointer", "count", "counter", "cnt",
    "credit", "credits", "grant", "req", "request", "sel", "select", "head", "tail", "full",
    "empty", "last", "first", "start", "done", "busy", "stall", "flush", "timer", "lock",
    "locked", "phase", "ack", "nak", "seq", "push", "pop", "we", "wr", "rd", "fresh",
    "restart", "retrain", "reinit", "rewind", "trigger", "fail", "failed", "error", "errors",
    "mode", "open", "idle", "hold", "pending", "resync", "frontier", "top", "match", "good",
    "bad", "drop", "outstanding", "expired", "lost", "run", "take", "accept", "issue", "fire",
    "occupancy", "limit", "room", "space", "win", "winner", "turn", "kill", "go", "ok",
    "active", "wait", "lane", "level", "beats", "have", "events", "window", "retry", "replay",
    "reverse", "second", "wptr", "rptr", "used", "free", "alloc", "release", "stop",
    "pause", "blocked", "deliver", "delivering", "watchdog", "armed", "index",
}

# Fixed operator list, in the order the draw offers them
OPERATORS = [
    "invert_condition", "swap_eq", "swap_relational", "and_or", "drop_term",
    "const_off_by_one", "swap_index_bit", "stuck_at_zero", "swap_ternary", "plus_minus",
    "drop_not", "swap_operands",
]

SKIP_FIRST = {
    "logic", "wire", "reg", "bit", "int", "integer", "localparam", "parameter", "typedef",
    "input", "output", "inout", "genvar", "import", "module", "endmodule", "function",
    "endfunction", "task", "endtask", "package", "endpackage", "struct", "enum", "always_ff",
    "always_comb", "always_latch", "always", "for", "end", "endcase", "endgenerate",
    "generate", "begin", "assert", "assume", "cover", "property", "endproperty", "sequence",
    "endsequence", "default", "unique", "priority", "case", "else", "initial", "return",
}

ASSIGN_RE = re.compile(
    r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.\w+)*)\s*(<=|[\^|&+\-]?=)(?!=)")
IF_RE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(?:begin)?\s*(?::\s*\w+)?\s*$")
CASE_RE = re.compile(r"^\s*(?:unique\s+|priority\s+)?case\s*\((.*)\)\s*$")
ITEM_RE = re.compile(r"^\s*((?:[\w']+(?:::\w+)?)(?:\s*,\s*[\w']+(?:::\w+)?)*)\s*:\s*(.*)$")
DECL_RE = re.compile(
    r"^\s*[A-Za-z_]\w*(?:::\w+)?\s+(?:\[[^\]]*\]\s*)*[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
    r"\s*(?:,\s*[A-Za-z_]\w*\s*)*[;,]\s*$")
ENABLE_WORDS = {"valid", "ready", "enable", "en", "push", "pop", "we", "wr", "rd", "req",
                "start", "fire", "take", "accept", "issue", "go", "ok", "active", "good"}


def words(name):
    return {w for w in re.split(r"[^A-Za-z]+", re.sub(r"\[[^\]]*\]", "", name).lower()) if w}


def depth_map(text):
    """Bracket depth before each character."""
    depth = 0
    out = []
    for ch in text:
        if ch in ")]}":
            depth -= 1
        out.append(depth)
        if ch in "([{":
            depth += 1
    return out


def balance(text):
    return sum(text.count(ch) for ch in "([{") - sum(text.count(ch) for ch in ")]}")


# Source scan
class Candidate:

    def __init__(self, path, number, text, kind, expr_start, lhs, cls):
        self.path = path
        self.number = number
        self.text = text
        self.kind = kind
        self.expr_start = expr_start
        self.lhs = lhs
        self.cls = cls


def strip_comment(line, in_block):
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
        out.append(line[i])
        i += 1
    return "".join(out), in_block


def declared_kinds(lines):
    """Map each declared signal to bit, enum or vector."""
    kinds = {}
    enums = set()
    text = "\n".join(lines)
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text):
        enums.add(match.group(1))
    pattern = re.compile(r"^\s*(?:input|output|inout)?\s*(logic|bit|wire|reg|[A-Za-z_]\w*(?:::\w+)?)"
                         r"((?:\s*\[[^\]]*\])*)\s+([A-Za-z_][\w\s,\[\]:\-+*()$']*?)\s*[;,)=]")
    for line in lines:
        match = pattern.match(line)
        if not match:
            continue
        base, packed, names = match.group(1), match.group(2).strip(), match.group(3)
        if base in ("logic", "bit", "wire", "reg"):
            kind = "vector" if packed else "bit"
        elif base.endswith("_e") or base in enums:
            kind = "enum"
        else:
            kind = "vector"
        for name in re.findall(r"(?:^|,)\s*([A-Za-z_]\w*)", names):
            kinds.setdefault(name, kind)
    return kinds


# A line is control when it is a condition (if, else if, case selector or case
# item), when its target is one bit wide, of an enum type (an FSM state) or
# has a control word in its name, or when it continues such a statement.
# Every other line is datapath (data, CRC, GF and arithmetic). Reset branches
# are not drawn, because every test starts from random state.
def classify(lhs, kinds):
    base = re.match(r"[A-Za-z_]\w*", lhs).group(0)
    if "." not in lhs and kinds.get(base) in ("bit", "enum"):
        return "control"
    return "control" if words(lhs) & CONTROL_WORDS else "datapath"


def scan_file(path):
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    kinds = declared_kinds(lines)
    result = []
    in_block = False
    skip_depth = 0
    macro_stack = []
    open_cls = None
    open_parens = 0
    in_instance = False
    reset_depth = 0
    for index, raw in enumerate(lines):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if stripped.startswith("`"):
            token = stripped.split()[0]
            if token in ("`ifdef", "`ifndef"):
                skipped = token == "`ifndef" and stripped.split()[1] == "SYNTHESIS"
                macro_stack.append(skipped)
                if skipped:
                    skip_depth += 1
            elif token == "`endif" and macro_stack:
                if macro_stack.pop():
                    skip_depth -= 1
            continue
        if skip_depth or not stripped:
            continue

        # Continuation of an open statement
        if open_cls is not None:
            cls = open_cls
            if stripped.endswith(";") or (open_parens + stripped.count("(") -
                                          stripped.count(")") <= 0 and open_parens > 0):
                open_cls = None
                open_parens = 0
            else:
                open_parens += stripped.count("(") - stripped.count(")")
            result.append(Candidate(path, index + 1, raw, "cont", len(raw) - len(raw.lstrip()),
                                    "", cls))
            continue

        # Module instances and port connections are wiring, not logic
        if in_instance:
            if stripped.endswith(");"):
                in_instance = False
            continue

        first = re.split(r"[^\w`$]", stripped)[0]
        # Skip reset branches, from if (!rst_n) or if (!presetn) to its matching end
        if reset_depth:
            for token in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            if reset_depth:
                continue
        if re.match(r"^\s*if\s*\(\s*!\s*(?:rst_n|presetn)\s*\)", code):
            reset_depth = len(re.findall(r"\bbegin\b", code))
            continue
        match_if = IF_RE.match(code)
        if match_if and match_if.group(1).count("(") == match_if.group(1).count(")"):
            start = code.index("(") + 1
            result.append(Candidate(path, index + 1, raw, "if", start, "", "control"))
            continue
        if re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", code):
            open_cls = "control"
            open_parens = code.count("(") - code.count(")")
            start = code.index("(") + 1
            result.append(Candidate(path, index + 1, raw, "if", start, "", "control"))
            continue
        if CASE_RE.match(code):
            result.append(Candidate(path, index + 1, raw, "case", code.index("(") + 1, "",
                                    "control"))
            continue
        if first == "return":
            start = code.index("return") + len("return")
            result.append(Candidate(path, index + 1, raw, "return", start, "", "datapath"))
            if not stripped.endswith(";"):
                open_cls = "datapath"
            continue

        # Case items with a statement on the same line
        match_item = ITEM_RE.match(code)
        if match_item and not ASSIGN_RE.match(code) and (first == "default" or
                                                          first not in SKIP_FIRST):
            rest = match_item.group(2)
            match_assign = ASSIGN_RE.match(rest)
            if match_assign:
                start = len(code) - len(rest) + match_assign.end()
                result.append(Candidate(path, index + 1, raw, "item", start,
                                        match_assign.group(1), "control"))
            continue

        if first in SKIP_FIRST or first.startswith("$") or DECL_RE.match(code):
            continue
        if re.match(r"^[A-Za-z_]\w*\s*(#\s*\()?$", stripped) or \
                re.match(r"^[A-Za-z_]\w*\s+#\s*\(", stripped) or \
                re.match(r"^[A-Za-z_]\w*\s+\w+\s*\($", stripped):
            in_instance = not stripped.endswith(");")
            continue
        if stripped.startswith(".") or stripped.startswith(")"):
            if stripped.startswith(")") and stripped.endswith("("):
                in_instance = True
            continue

        match_assign = ASSIGN_RE.match(code)
        if match_assign and re.match(r"^\s*assign\s", code) and re.fullmatch(
                r"\s*(?:'[01]|\d+'[bdh][0-9a-fA-F_]+|[A-Z]\w*)\s*;\s*", code[match_assign.end():]):
            continue
        if match_assign:
            lhs = match_assign.group(1)
            cls = classify(lhs, kinds)
            result.append(Candidate(path, index + 1, raw, "assign", match_assign.end(), lhs, cls))
            if not stripped.endswith(";"):
                open_cls = cls
                open_parens = 0
            continue
    return result


# Mutation operators. Each returns the new line or None.
def is_binary_at(text, pos):
    before = text[:pos].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def operand_end(text, pos):
    """End of the operand that starts at or after pos."""
    depths = depth_map(text)
    i = pos
    while i < len(text) and text[i] == " ":
        i += 1
    if i >= len(text):
        return i
    base = depths[i]
    while i < len(text):
        if depths[i] < base or (depths[i] == base and text[i] in " ;,"):
            break
        i += 1
    return i


def operand_start(text, end):
    """Start of the operand that ends at or before end."""
    depths = depth_map(text)
    i = end
    while i > 0 and text[i - 1] == " ":
        i -= 1
    if i == 0:
        return 0
    base = depths[i - 1]
    while i > 0:
        if depths[i - 1] < base or (depths[i - 1] == base and text[i - 1] in " ;,"):
            break
        i -= 1
    return i


def op_invert_condition(c):
    if c.kind != "if":
        return None
    match = IF_RE.match(c.text)
    if not match:
        return None
    cond = match.group(1)
    start = c.text.index("(") + 1
    return c.text[:start] + "!(" + cond + ")" + c.text[start + len(cond):]


def op_swap_eq(c):
    text = c.text
    for i in range(c.expr_start, len(text) - 1):
        pair = text[i:i + 2]
        if pair in ("==", "!=") and text[i + 2:i + 3] != "=" and text[i - 1:i] not in "=!<>":
            return text[:i] + ("!=" if pair == "==" else "==") + text[i + 2:]
    return None


def relational_positions(c):
    text = c.text
    hits = []
    for i in range(c.expr_start, len(text)):
        ch = text[i]
        if ch not in "<>":
            continue
        prev = text[i - 1] if i else ""
        nxt = text[i + 1] if i + 1 < len(text) else ""
        if prev in "<>-=|" or nxt in "<>":
            continue
        if text[i - 1:i] == " " and (nxt == " " or (nxt == "=" and text[i + 2:i + 3] == " ")):
            hits.append((i, ch + ("=" if nxt == "=" else "")))
    return hits


def op_swap_relational(c):
    hits = relational_positions(c)
    if not hits:
        return None
    i, sym = hits[0]
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[sym]
    return c.text[:i] + swap + c.text[i + len(sym):]


def op_and_or(c):
    text = c.text
    for i in range(c.expr_start, len(text) - 1):
        pair = text[i:i + 2]
        if pair in ("&&", "||"):
            return text[:i] + ("||" if pair == "&&" else "&&") + text[i + 2:]
    return None


def op_drop_term(c):
    text = c.text
    for i in range(c.expr_start, len(text)):
        ch = text[i]
        if ch not in "^|":
            continue
        nxt = text[i + 1] if i + 1 < len(text) else ""
        prev = text[i - 1] if i else ""
        if nxt in "|=~-" or prev in "|~":
            continue
        if not is_binary_at(text, i) or text[i + 1:i + 2] != " ":
            continue
        end = operand_end(text, i + 2)
        left = text[:i].rstrip()
        new = left + text[end:]
        if new.strip() and new != text:
            return new
    return None


def op_const_off_by_one(c):
    text = c.text
    head, body = text[:c.expr_start], text[c.expr_start:]
    match = re.search(r"1'b[01]", body)
    if match:
        flip = "1'b1" if match.group(0) == "1'b0" else "1'b0"
        return head + body[:match.start()] + flip + body[match.end():]
    match = re.search(r"(?<![\w'])'([01])(?![\w(])", body)
    if match:
        flip = "'1" if match.group(1) == "0" else "'0"
        return head + body[:match.start()] + flip + body[match.end():]
    match = re.search(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", body)
    if match:
        width = int(match.group(1))
        base = 10 if match.group(2) == "d" else 16
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = str(value) if base == 10 else format(value, "X")
        new = f"{width}'{match.group(2)}{digits}"
        return head + body[:match.start()] + new + body[match.end():]
    for match in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", body):
        inside_index = "[" in body[:match.start()] and body.rfind("[", 0, match.start()) > \
            body.rfind("]", 0, match.start())
        if inside_index:
            continue
        value = int(match.group(1)) + 1
        return head + body[:match.start()] + str(value) + body[match.end():]
    return None


def op_swap_index_bit(c):
    text = c.text
    for match in re.finditer(r"\[(\d+)\]", text[c.expr_start:]):
        value = int(match.group(1)) ^ 1
        start = c.expr_start + match.start()
        return text[:start] + f"[{value}]" + text[start + len(match.group(0)):]
    return None


def op_stuck_at_zero(c):
    if c.cls != "control":
        return None
    text = c.text
    if c.kind == "if":
        match = IF_RE.match(text)
        cond = match.group(1).strip() if match else ""
        if re.fullmatch(r"[A-Za-z_][\w.]*(\[\w+\])?", cond) and words(cond) & ENABLE_WORDS:
            start = text.index("(") + 1
            return text[:start] + "1'b0" + text[start + len(match.group(1)):]
        return None
    if c.kind in ("assign", "item") and c.lhs and words(c.lhs) & ENABLE_WORDS:
        rhs = text[c.expr_start:]
        if not rhs.rstrip().endswith(";"):
            return None
        value = rhs.strip().rstrip(";").strip()
        if value in ("1'b0", "'0", "0"):
            return None
        return text[:c.expr_start] + " 1'b0;"
    return None


def op_swap_ternary(c):
    text = c.text
    depths = depth_map(text)
    for q in range(c.expr_start, len(text)):
        if text[q] != "?":
            continue
        level = depths[q]
        colon = None
        for i in range(q + 1, len(text)):
            if depths[i] < level:
                break
            if depths[i] == level and text[i] == "?":
                break
            if depths[i] == level and text[i] == ":":
                colon = i
                break
        if colon is None:
            continue
        end = colon + 1
        while end < len(text):
            if depths[end] < level or (depths[end] == level and text[end] in ";,"):
                break
            end += 1
        if end >= len(text):
            continue
        true_part = text[q + 1:colon].strip()
        false_part = text[colon + 1:end].strip()
        if not true_part or not false_part or true_part == false_part:
            continue
        return text[:q + 1] + " " + false_part + " : " + true_part + text[end:]
    return None


def op_plus_minus(c):
    text = c.text
    for i in range(c.expr_start, len(text) - 1):
        if text[i] in "+-" and text[i - 1] == " " and text[i + 1] == " ":
            return text[:i] + ("-" if text[i] == "+" else "+") + text[i + 1:]
    return None


def op_drop_not(c):
    text = c.text
    for i in range(c.expr_start, len(text)):
        if text[i] == "!" and text[i + 1:i + 2] != "=":
            return text[:i] + text[i + 1:]
        if text[i] == "~" and text[i + 1:i + 2] not in ("^", "&", "|") and \
                text[i - 1:i] not in ("^",):
            return text[:i] + text[i + 1:]
    return None


def op_swap_operands(c):
    text = c.text
    symbols = [(i, s) for i, s in relational_positions(c)]
    for i in range(c.expr_start, len(text) - 1):
        if text[i] == "-" and text[i - 1] == " " and text[i + 1] == " ":
            symbols.append((i, "-"))
    symbols.sort()
    for i, sym in symbols:
        left_end = i - 1
        left_start = operand_start(text, left_end)
        right_start = i + len(sym) + 1
        right_end = operand_end(text, right_start)
        left = text[left_start:left_end]
        right = text[right_start:right_end]
        if not left or not right or left == right or left.startswith("="):
            continue
        if balance(left) or balance(right):
            continue
        before = text[:left_start].rstrip()
        after = text[right_end:].lstrip()
        if not (before.endswith(("(", "=", "?", "&&", "||")) or left_start <= c.expr_start + 1):
            continue
        if not (after[:1] in ("", ")", ";", "?", ":") or after.startswith(("&&", "||"))):
            continue
        return text[:left_start] + right + " " + sym + " " + left + text[right_end:]
    return None


APPLY = {
    "invert_condition": op_invert_condition, "swap_eq": op_swap_eq,
    "swap_relational": op_swap_relational, "and_or": op_and_or, "drop_term": op_drop_term,
    "const_off_by_one": op_const_off_by_one, "swap_index_bit": op_swap_index_bit,
    "stuck_at_zero": op_stuck_at_zero, "swap_ternary": op_swap_ternary,
    "plus_minus": op_plus_minus, "drop_not": op_drop_not, "swap_operands": op_swap_operands,
}


def mutations(c):
    out = []
    for name in OPERATORS:
        new = APPLY[name](c)
        if new is not None and new.strip() != c.text.strip():
            out.append((name, new))
    return out


# Table and units
def read_units():
    units = {}
    for line in open(UNITS):
        if line.strip() and not line.startswith("#"):
            fields = line.split()
            files = []
            for pattern in fields[1:]:
                files += sorted(os.path.relpath(p, ROOT) for p in glob(os.path.join(ROOT, pattern)))
            units[fields[0]] = files
    return units


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    for line in open(TABLE):
        line = line.rstrip("\n")
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def random_source(tag):
    """Fixed byte stream for shuf, expanded from the seed file and a tag."""
    seed = open(SEED, "rb").read().strip()
    handle = tempfile.NamedTemporaryFile(delete=False, prefix="lmg_mutant_rand_")
    for counter in range(4096):
        handle.write(hashlib.sha256(seed + b"/" + tag.encode() + b"/" +
                                    str(counter).encode()).digest())
    handle.close()
    return handle.name


def shuffled(items, tag):
    if not items:
        return []
    source = random_source(tag)
    try:
        out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                             capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source)
    return [line for line in out.split("\n") if line]


def candidates_of(files):
    out = []
    for path in files:
        for c in scan_file(path):
            if mutations(c):
                out.append(c)
    return out


def command_list(names):
    units = read_units()
    for unit in names or units:
        cands = candidates_of(units[unit])
        control = sum(c.cls == "control" for c in cands)
        print(f"{unit}: {len(cands)} candidate lines, {control} control")
        for c in cands:
            ops = ",".join(name for name, _ in mutations(c))
            print(f"  {c.path}:{c.number} {c.cls:8} {ops:40} {c.text.strip()}")


def quotas(sizes, count, floor_each):
    """Share count over units by size, at least floor_each each, largest remainder."""
    names = sorted(sizes)
    share = {u: floor_each for u in names}
    rest = count - floor_each * len(names)
    total = sum(sizes.values())
    exact = {u: rest * sizes[u] / total for u in names}
    for u in names:
        share[u] += int(exact[u])
    left = count - sum(share.values())
    for u in sorted(names, key=lambda u: (-(exact[u] - int(exact[u])), u))[:left]:
        share[u] += 1
    return share


def command_draw(label, count, names):
    units = read_units()
    names = names or sorted(units)
    rows = read_table()
    if any(r["draw"] == label for r in rows):
        sys.exit(f"draw.py: draw {label} is already in the table")
    taken = {(r["file"], r["old"]) for r in rows}

    # Candidates not yet in the table, by unit and class
    pool = {}
    for unit in names:
        for c in candidates_of(units[unit]):
            if (c.path, c.text.strip()) in taken:
                continue
            pool.setdefault(unit, {"control": [], "datapath": []})[c.cls].append(c)
    sizes = {u: len(p["control"]) + len(p["datapath"]) for u, p in pool.items()}
    floor_each = 2 if count >= 2 * len(sizes) else 0
    share = quotas(sizes, count, floor_each)

    # Half of every draw is control, split over the units
    control_share = {u: share[u] // 2 for u in share}
    need = count // 2 - sum(control_share.values())
    for u in sorted(share, key=lambda u: (-(share[u] % 2), -len(pool[u]["control"]), u)):
        if need <= 0:
            break
        if share[u] % 2:
            control_share[u] += 1
            need -= 1
    for u in share:
        control_share[u] = min(control_share[u], len(pool[u]["control"]))
        if share[u] - control_share[u] > len(pool[u]["datapath"]):
            control_share[u] = share[u] - len(pool[u]["datapath"])

    next_id = len(rows) + 1
    new_rows = []
    for unit in sorted(share):
        for cls, want in (("control", control_share[unit]),
                          ("datapath", share[unit] - control_share[unit])):
            by_key = {f"{c.path}:{c.number}": c for c in pool[unit][cls]}
            order = shuffled(sorted(by_key, key=lambda k: (k.split(":")[0],
                                                           int(k.split(":")[1]))),
                             f"{label}/{unit}/{cls}")
            seen = set()
            for key in order:
                if want == 0:
                    break
                c = by_key[key]
                if (c.path, c.text.strip()) in seen:
                    continue
                seen.add((c.path, c.text.strip()))
                options = dict(mutations(c))
                pick = shuffled(list(options), f"{label}/{key}/operator")[0]
                new_rows.append({
                    "id": f"M{next_id:03d}", "draw": label, "unit": unit, "file": c.path,
                    "line": str(c.number), "class": cls, "operator": pick,
                    "old": c.text.strip(), "new": options[pick].strip(),
                    "test": f"tb_{unit}", "waiver": "",
                })
                next_id += 1
                want -= 1
            if want:
                sys.exit(f"draw.py: {unit} has too few {cls} lines")

    fresh = not os.path.exists(TABLE)
    with open(TABLE, "a") as out:
        if fresh:
            out.write(TABLE_HEAD)
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")
    control = sum(r["class"] == "control" for r in new_rows)
    print(f"draw {label}: {len(new_rows)} rows appended, {control} control, "
          f"{len(new_rows) - control} datapath")
    for row in new_rows:
        print(f"  {row['id']} {row['unit']:10} {row['file']}:{row['line']} {row['class']:8} "
              f"{row['operator']}")


def command_apply(ident, copy_dir):
    rows = {r["id"]: r for r in read_table()}
    if ident not in rows:
        sys.exit(f"draw.py: no row {ident}")
    row = rows[ident]
    path = os.path.join(copy_dir, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        hit = number
    else:
        hits = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(hits) != 1:
            print(f"{ident}: line gone from {row['file']}: {row['old']}")
            sys.exit(3)
        hit = hits[0]
        print(f"{ident}: line moved from {number} to {hit}")
    indent = lines[hit - 1][:len(lines[hit - 1]) - len(lines[hit - 1].lstrip())]
    lines[hit - 1] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    print(f"{ident}: {row['file']}:{hit} {row['operator']}")


def main():
    args = sys.argv[1:]
    if not args:
        sys.exit(USAGE)
    if args[0] == "list":
        command_list(args[1:])
    elif args[0] == "draw" and len(args) >= 3:
        command_draw(args[1], int(args[2]), args[3:])
    elif args[0] == "apply" and len(args) == 3:
        command_apply(args[1], args[2])
    else:
        sys.exit(USAGE)


if __name__ == "__main__":
    main()
