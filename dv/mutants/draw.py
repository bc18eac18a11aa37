#!/usr/bin/env python3
# Mutant line draw

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.rst")
SEED = "azurite-gnss mutants"

# Share of each unit: RTL files, rows, control rows among them, default catching test
UNITS = {
    "az_corr": (["rtl/az_corr*.sv"], 5, 2, "corr_2x2 test_az_corr"),
    "az_codeng": (["rtl/az_codeng*.sv"], 3, 1, "codeng test_az_codeng"),
    "az_dma": (["rtl/az_dma*.sv"], 3, 2, "dma test_az_dma"),
    "az_regs": (["rtl/az_regs*.sv", "rtl/az_dispatch*.sv"], 3, 2, "host test_regs"),
    "az_fe": (["rtl/az_fe.sv"], 1, 0, "fe_phase_mid (testbench)"),
    "az_time": (["rtl/az_time.sv"], 1, 1, "fe_phase0 (testbench)"),
    "az_weil": (["rtl/az_weil*.sv"], 2, 1, "weil test_az_weil"),
    "az_acqfft": (["rtl/az_acqfft*.sv", "rtl/az_saturate.sv"], 3, 1, "acqfft_forward test_az_acqfft"),
    "az_acq": (["rtl/az_acq.sv", "rtl/az_acq_*.sv"], 3, 2, "acq_directed test_acq_directed"),
    "az_loop": (["rtl/az_loop*.sv", "rtl/az_cordic.sv"], 3, 1, "loop_model test_loop_model"),
    "az_bsync": (["rtl/az_bsync*.sv"], 3, 2, "bsync_directed test_bsync_directed"),
}

# Groups of the third band's draw: unit, RTL files, the signals that a line must name, default
# catching test. A line qualifies when the diff from the revision before the third band adds or
# changes it, or when it names a signal that such a line declares, and it names one of the
# group's signals: the per-context band and the band-indexed sample in the correlator, the DC and
# AGC registers and estimates in the front end.
THIRD_BAND = {
    "band select": ("az_corr", ["rtl/az_corr_slice.sv", "rtl/az_corr_control.sv"],
                    r"\bband(_q|_o|_sample)?\b", "corr_full test_az_corr_full"),
    "band statistics": ("az_fe", ["rtl/az_fe.sv"],
                        r"\b(dc_acc_[qd]|dc_estimate|agc_\w+_q)\b", "fe_agc test_mutant_agc"),
}
THIRD_BAND_ROWS = 2
THIRD_BAND_SEED = SEED + "/third band"

COLUMNS = ["id", "unit", "file:line", "class", "old text", "new text", "catching test", "result"]

HEAD = """\
Planted faults
==============

Every row of this table is a deliberate test bug. The script dv/mutants/run.py applies each one to
a copy of the RTL under build/mutants/, never to the product, and runs the row's catching test
against that copy. A fault is killed when the test fails, and a failure from the testbench's own
cycle watchdog counts, but a build error or a wall-clock time-out is not a kill. The lines were
drawn with shuf by dv/mutants/draw.py, which also picked each fault as the first operator of its
fixed list that applies to the line. A row leaves the table only if it does not build or its line
is gone, and later draws only add rows.

The result column holds the last recorded run (killed, survived, build error, time-out or line
gone). A survivor that is proved equivalent reads "equivalent" followed by the proof, and at most
two rows read "waived" followed by the reason.

The shares of az_weil, az_acqfft, az_acq, az_loop and az_bsync (14 rows) were drawn when each
unit's own tests first passed.

Rows M41 to M44 cover the third band. They were drawn with ``draw.py --third-band 45d1c9a`` from
the lines that the third band added or changed since commit 45d1c9a, the release before it. A line
qualifies when that diff adds or changes it, or when it names a signal that such a line declares,
and when it also names a signal of one of two groups. The band select group holds the per-context
band and the band-indexed sample of the correlator (rtl/az_corr_slice.sv and
rtl/az_corr_control.sv). The band statistics group holds the DC and AGC registers and estimates of
the front end (rtl/az_fe.sv). The script shuffles each group's lines with shuf and takes the first
two, with no share of control lines, and each fault is the first operator of the same list that
applies. Note that the operators apply to only two lines of the band select group, and both act
only for a band or a context that the build lacks. The front end's lines serve every band through
its band loop, so no fault of the band statistics group acts on band 2 alone.

"""

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<cast>\d+'\()
  | (?P<number>(\d+)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|\d+(?!['\w]))
  | (?P<fill>'[01xXzZ](?!\w))
  | (?P<name>[A-Za-z_$][\w$]*(::[A-Za-z_]\w*)?)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\+\+|--|\+=|-=|\|->|\|=>|~\^|\^~|'\{|.)
""", re.VERBOSE)

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|real|string|localparam|parameter|"
    r"typedef|input|output|inout|genvar|import|export|module|endmodule|function|endfunction|task|"
    r"endtask|package|endpackage|interface|modport|initial|final|var|struct|enum|always_ff|"
    r"always_comb|always_latch|always|for|return\s*$)\b")
USER_TYPE = re.compile(r"^(?!return\b|else\b|begin\b|end\b|assign\b)[A-Za-z_]\w*(::\w+)?\s+"
                       r"(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(,\s*[A-Za-z_]\w*\s*)*;$")
CHECKS = re.compile(r"`|unused|\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display|warning|"
                    r"info|stop|finish)\b|rst_n")
CONTROL_NAME = re.compile(r"valid|ready|enable|_en\b|state|busy|pending|full|empty|last|start|done|"
                          r"flag|error|req|ack|armed|match|load|take|accept|issue|grant|stall|hold|"
                          r"wait|push|pop|apply|fire|irq|active|running|open|lock|sticky")
DECLARED = re.compile(r"^(?:(?:input|output|inout)\s+)?(?:logic|wire|reg|bit|[A-Za-z_]\w*_t)\b.*?"
                      r"([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*[;,]$")
KEYWORDS = {"return", "begin", "end", "else", "if", "case", "assign", "default"}
OPERAND_END = {"&", "|", "^", "~^", "^~", "&&", "||", "?", ":", ",", ";", ")", "]", "}"}


def tokens(code):
    found = []
    for match in TOKEN.finditer(code):
        if match.lastgroup != "space":
            found.append((match.lastgroup, match.group(), match.start(), match.end()))
    return found


def depths(toks):
    """Bracket and parenthesis depth before each token."""
    result = []
    square = 0
    paren = 0
    for kind, text, _, _ in toks:
        if text in ("]", ")", "}"):
            square -= text == "]"
            paren -= text != "]"
        result.append((square, paren))
        if text == "[":
            square += 1
        elif text in ("(", "{", "'{"):
            paren += 1
    return result


def assignment(toks):
    """Index of the assignment operator and of the first token of its target, or None."""
    for index, (kind, text, _, _) in enumerate(toks):
        if text == "=" or (text == "<=" and nonblocking(toks, index)):
            start = index
            depth = 0
            while start > 0:
                previous = toks[start - 1][1]
                if previous in ("]", "}"):
                    depth += 1
                elif previous in ("[", "{"):
                    if depth == 0:
                        break
                    depth -= 1
                elif depth == 0 and not (toks[start - 1][0] == "name" or previous == "."):
                    break
                start -= 1
            return index, start
    return None


def nonblocking(toks, index):
    """A <= is an assignment when an lvalue alone stands before it in its statement."""
    start = index
    depth = 0
    while start > 0:
        previous = toks[start - 1][1]
        if previous in ("]", "}"):
            depth += 1
        elif previous in ("[", "{"):
            depth -= 1
        elif depth == 0 and not (toks[start - 1][0] == "name" or previous == "."):
            break
        start -= 1
    if start == index:
        return False
    before = toks[start - 1][1] if start else None
    return before in (None, "begin", "else", ")", ":", ";") and toks[start][1] not in ("if", "case")


def operand_end(toks, index):
    """Index after the operand that starts at toks[index]."""
    depth = 0
    while index < len(toks):
        text = toks[index][1]
        if depth == 0 and text in OPERAND_END and index > 0:
            return index
        if text in ("(", "[", "{", "'{") or toks[index][0] == "cast":
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        index += 1
    return index


def bump(literal):
    """Add one to a numeric literal, keeping its width and base."""
    match = re.fullmatch(r"(\d+)?'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", literal)
    if not match:
        return str(int(literal) + 1) if literal.isdigit() else None
    width, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if width:
        value %= 1 << int(width)
    text = {"b": format(value, "b"), "o": format(value, "o"), "d": str(value),
            "h": format(value, "x")}[base.lower()]
    if base.lower() != "d":
        text = text.zfill(len(digits.replace("_", "")))
    return f"{width or ''}'{signed}{base}{text}"


def mutate(code):
    """Return (operator, new code) for the first operator of the list that applies, or None."""
    toks = tokens(code)
    if not toks:
        return None
    level = depths(toks)
    target = assignment(toks)
    masked = set(range(target[1], target[0] + 1)) if target else set()
    skip = masked | {i for i, t in enumerate(toks) if t[1] in ("+:", "-:")}

    # Leave cast widths alone, as in (WIDTH + 1)'(value)
    for index in range(1, len(toks) - 1):
        if toks[index][1] == ")" and toks[index + 1][1] == "'" and toks[index + 1][3] == toks[index + 2][2]:
            depth = 0
            for start in range(index, -1, -1):
                depth += {")": 1, "(": -1}.get(toks[start][1], 0)
                skip.add(start)
                if depth == 0:
                    break

    def operand_before(index):
        return index > 0 and ((toks[index - 1][0] in ("name", "number", "fill")
                               and toks[index - 1][1] not in KEYWORDS)
                              or toks[index - 1][1] in (")", "]", "}"))

    def replace(index, new, end=None):
        stop = toks[index][3] if end is None else end
        return code[:toks[index][2]] + new + code[stop:]

    def swap_token(table, outside_brackets=False, binary=False):
        for index, (kind, text, _, _) in enumerate(toks):
            if index in skip or text not in table:
                continue
            if outside_brackets and level[index][0] > 0:
                continue
            if binary and not operand_before(index):
                continue
            if text == "<=" and target and index == target[0]:
                continue
            return replace(index, table[text])
        return None

    def constant():
        for index, (kind, text, _, _) in enumerate(toks):
            if index in skip or kind != "number" or re.search(r"[xXzZ?]", text.split("'")[-1][1:]):
                continue
            if index + 1 < len(toks) and toks[index + 1][1] == "{":
                continue
            if level[index][0] > 0 and not (toks[index - 1][1] == "[" and toks[index + 1][1] == "]"):
                continue
            new = bump(text)
            if new:
                return replace(index, new)
        return None

    def inverted():
        for index, (kind, text, _, _) in enumerate(toks):
            if text == "if" and index + 1 < len(toks) and toks[index + 1][1] == "(":
                close = operand_end(toks, index + 1)
                if close < len(toks) and toks[close][1] == ")":
                    inner = code[toks[index + 2][2]:toks[close][2]]
                    return code[:toks[index + 1][2]] + f"(!({inner}))" + code[toks[close][3]:]
        for index, (kind, text, _, _) in enumerate(toks):
            if text == "?" and index not in skip:
                start = index
                depth = 0
                while start > 0:
                    previous = toks[start - 1][1]
                    if previous in (")", "]", "}"):
                        depth += 1
                    elif previous in ("(", "[", "{", "'{"):
                        if depth == 0:
                            break
                        depth -= 1
                    elif depth == 0 and (previous in (",", "?", ":", "=", "return")
                                         or (target and start - 1 == target[0])):
                        break
                    start -= 1
                if start < index:
                    inner = code[toks[start][2]:toks[index - 1][3]]
                    return code[:toks[start][2]] + f"!({inner}) " + code[toks[index][2]:]
        for index, (kind, text, _, _) in enumerate(toks):
            if text in ("!", "~") and index not in skip and not operand_before(index):
                return replace(index, "")
        return None

    def dropped():
        for index, (kind, text, _, _) in enumerate(toks):
            if text in ("&", "|", "^") and index not in skip and operand_before(index):
                end = operand_end(toks, index + 1)
                stop = toks[end][2] if end < len(toks) else len(code)
                rest = code[stop:]
                return code[:toks[index - 1][3]] + (" " if rest[:1] in "&|^?:" and rest else "") + rest
        return None

    def swapped():
        indices = []
        for index, (kind, text, _, _) in enumerate(toks):
            if text == "[" and index not in skip:
                close = operand_end(toks, index + 1)
                if close < len(toks) and toks[close][1] == "]" and not any(
                        t[1] in (":", "+:", "-:") for t in toks[index + 1:close]):
                    indices.append((toks[index][3], toks[close][2]))
        for first in range(len(indices)):
            for second in range(first + 1, len(indices)):
                a, b = indices[first], indices[second]
                if a[1] <= b[0] and code[a[0]:a[1]].strip() != code[b[0]:b[1]].strip():
                    return (code[:a[0]] + code[b[0]:b[1]] + code[a[1]:b[0]] + code[a[0]:a[1]]
                            + code[b[1]:])
        return None

    operators = [
        ("== to !=", lambda: swap_token({"==": "!="})),
        ("!= to ==", lambda: swap_token({"!=": "=="})),
        ("< to <=", lambda: swap_token({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
        ("+ to -", lambda: swap_token({"+": "-"}, outside_brackets=True, binary=True)),
        ("- to +", lambda: swap_token({"-": "+"}, outside_brackets=True, binary=True)),
        ("&& to ||", lambda: swap_token({"&&": "||"})),
        ("|| to &&", lambda: swap_token({"||": "&&"})),
        ("constant +1", constant),
        ("inverted condition", inverted),
        ("dropped term", dropped),
        ("swapped index", swapped),
        ("reset value changed", lambda: swap_token({"'0": "'1", "'1": "'0"})),
    ]
    for name, operator in operators:
        new = operator()
        if new is not None and new != code:
            return name, new
    return None


def classify(code):
    """Control for conditions, comparisons, case items and handshake or state updates."""
    toks = tokens(code)
    texts = [t[1] for t in toks]
    if set(texts) & {"if", "case", "unique", "priority", "default", "==", "!=", "<", ">", ">=",
                     "&&", "||", "!", "?"}:
        return "control"
    label = ":" in texts and not code.endswith(",") and all(
        t[0] in ("name", "number", "fill") or t[1] == "," for t in toks[:texts.index(":")])
    if label:
        return "control"
    target = assignment(toks)
    if target is None:
        return "data"
    if any(t == "<=" for i, t in enumerate(texts) if i != target[0]):
        return "control"
    lhs = " ".join(texts[target[1]:target[0]])
    return "control" if CONTROL_NAME.search(lhs) else "data"


def code_lines(path):
    """Yield (line number, full line, code part) for lines that may carry a fault."""
    comment = False
    region = 0
    macro = 0
    header = False
    typedef = False
    with open(path) as source:
        for number, line in enumerate(source, 1):
            code = line
            if comment:
                if "*/" not in code:
                    continue
                code = code.split("*/", 1)[1]
                comment = False
            code = re.sub(r"/\*.*?\*/", "", code)
            if "/*" in code:
                code, comment = code.split("/*", 1)[0], True
            code = code.split("//", 1)[0].strip()
            if not code:
                continue

            # Leave out simulation-only regions and multi-line macro calls
            if re.match(r"`(ifdef|ifndef)\b", code):
                region += region > 0 or "SYNTHESIS" in code
                continue
            if code.startswith("`endif"):
                region = max(region - 1, 0)
                continue
            if region:
                continue
            if macro or code.startswith("`"):
                macro += code.count("(") - code.count(")")
                continue

            # Leave out headers, type definitions and declarations
            if header:
                header = not code.endswith(");")
                continue
            if typedef:
                typedef = "}" not in code
                continue
            if re.match(r"(module|function|task)\b", code):
                header = not code.endswith(";")
                continue
            if code.startswith("typedef") and "{" in code and "}" not in code:
                typedef = True
                continue
            if DECLARATION.match(code) or USER_TYPE.match(code) or code.startswith(".") \
                    or CHECKS.search(code):
                continue
            yield number, line.strip(), code


def fault_line(path, number, full, code):
    """The line's fault as a dict with class and new text, or None."""
    fault = mutate(code)
    if not fault:
        return None
    return {"where": f"{os.path.relpath(path, ROOT)}:{number}", "class": classify(code),
            "old": full, "new": (fault[1] + full[len(code):]).strip(), "operator": fault[0]}


def candidates(unit):
    """Every line of the unit's RTL that carries a fault, as dicts with class and new text."""
    files = sorted({f for pattern in UNITS[unit][0] for f in glob.glob(os.path.join(ROOT, pattern))})
    found = [fault_line(path, *line) for path in files for line in code_lines(path)]
    return [c for c in found if c]


def changed_lines(relative, revision):
    """Numbers of the lines that the diff from the revision adds or changes in the file."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", relative], cwd=ROOT, text=True,
                          capture_output=True)
    if diff.returncode:
        sys.exit(f"git diff {revision} -- {relative}: {diff.stderr.strip()}")
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        start = int(hunk.group(1))
        count = 1 if hunk.group(2) is None else int(hunk.group(2))
        numbers.update(range(start, start + count))
    return numbers


def declared(line):
    """The signal or port that a declaration line declares, or None."""
    code = line.split("//", 1)[0].strip()
    found = DECLARED.match(code)
    return found.group(1) if found else None


def third_band_pool(group, revision):
    """Fault candidates on the group's lines of the third band (the rule above THIRD_BAND)."""
    _, files, names, _ = THIRD_BAND[group]
    pattern = re.compile(names)
    found = []
    for relative in files:
        path = os.path.join(ROOT, relative)
        changed = changed_lines(relative, revision)
        with open(path) as source:
            text = source.read().split("\n")
        signals = {declared(text[n - 1]) for n in changed if n <= len(text)}
        signals = {name for name in signals if name and pattern.search(name)}
        for number, full, code in code_lines(path):
            if not pattern.search(code):
                continue
            if number not in changed and not set(re.findall(r"[A-Za-z_]\w*", code)) & signals:
                continue
            line = fault_line(path, number, full, code)
            if line:
                found.append(line)
    return found


def random_source(seed, path, size=1 << 16):
    """Write a file of bytes that depends only on the seed, for shuf's --random-source."""
    with open(path, "wb") as out:
        counter = 0
        while counter * 32 < size:
            out.write(hashlib.sha256(f"{seed}/{counter}".encode()).digest())
            counter += 1


def shuffle(pool, seed, work):
    """Shuffle the candidates' file:line names with shuf and a seeded random source."""
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, "random-source")
    random_source(seed, source)
    by_where = {c["where"]: c for c in pool}
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(by_where) + "\n",
                           text=True, capture_output=True, check=True).stdout.split()
    return [by_where[where] for where in order]


def read_table(path=TABLE):
    """Return the rows (dicts by column), the removed-row lines and the third band's draw lines of
    the table."""
    rows = []
    removed = []
    drawn = []
    if not os.path.exists(path):
        return rows, removed, drawn
    cells = None
    with open(path) as table:
        for line in table:
            if line.startswith("   * - "):
                cells = [line[7:].rstrip("\n")]
                rows.append(cells)
            elif line.startswith("     - ") or line.rstrip("\n") == "     -":
                cells.append(line[7:].rstrip("\n"))
            elif line.startswith("* ") and re.match(r"\* M\d+ ", line):
                removed.append(line[2:].strip())
            elif line.startswith("* ") and line[2:].split(":")[0] in THIRD_BAND:
                drawn.append(line[2:].strip())
    header = rows.pop(0) if rows else None
    if header and header != COLUMNS:
        sys.exit(f"{path}: unexpected columns {header}")
    result = []
    for cells in rows:
        row = dict(zip(COLUMNS, cells))
        for column in ("old text", "new text"):
            row[column] = row[column][2:-2] if row[column].startswith("``") else row[column]
        result.append(row)
    return result, removed, drawn


def write_table(rows, removed, drawn=(), path=TABLE):
    with open(path, "w") as table:
        table.write(HEAD)
        table.write(".. list-table::\n   :header-rows: 1\n\n")
        for row in [dict(zip(COLUMNS, COLUMNS))] + rows:
            cells = [row[c] for c in COLUMNS]
            if row["id"] != "id":
                cells[4] = f"``{row['old text']}``"
                cells[5] = f"``{row['new text']}``"
            table.write(f"   * - {cells[0]}\n")
            for cell in cells[1:]:
                table.write(f"     - {cell}".rstrip() + "\n")
        if removed:
            table.write("\nThese rows left the table:\n\n")
            for line in removed:
                table.write(f"* {line}\n")
        if drawn:
            table.write("\nThese rows were drawn from the third band's lines:\n\n")
            for line in drawn:
                table.write(f"* {line}\n")


def next_id(rows, removed):
    numbers = [int(r["id"][1:]) for r in rows] + [int(line.split()[0][1:]) for line in removed]
    return f"M{max(numbers, default=0) + 1:02d}"


def locate(row, root=ROOT):
    """Current line number of the row's old text: its own line, else its only copy in the file."""
    path, number = row["file:line"].rsplit(":", 1)
    try:
        with open(os.path.join(root, path)) as source:
            lines = [line.strip() for line in source]
    except FileNotFoundError:
        return None
    if int(number) <= len(lines) and lines[int(number) - 1] == row["old text"]:
        return int(number)
    found = [index + 1 for index, line in enumerate(lines) if line == row["old text"]]
    return found[0] if len(found) == 1 else None


def draw(unit, controls, datas, seed, used, work):
    pool = [c for c in candidates(unit) if c["where"] not in used]
    if not pool:
        sys.exit(f"{unit}: no RTL lines to draw from")
    picked = []
    for candidate in shuffle(pool, seed, work):
        wanted = controls if candidate["class"] == "control" else datas
        if sum(1 for p in picked if p["class"] == candidate["class"]) < wanted:
            picked.append(candidate)
    if len(picked) < controls + datas:
        sys.exit(f"{unit}: too few candidate lines of each class")
    return picked


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant rows of units and add them to the table.")
    parser.add_argument("units", nargs="*", help="units whose share to draw")
    parser.add_argument("--replace", metavar="ID", help="replace a row whose line is gone or that does not build")
    parser.add_argument("--list", metavar="UNIT", help="print the unit's candidate lines and exit")
    parser.add_argument("--relocate", action="store_true",
                        help="move each row's file:line to where its old text now stands")
    parser.add_argument("--third-band", metavar="REVISION",
                        help="draw the rows of each THIRD_BAND group from the lines that the third "
                             "band added or changed since REVISION")
    parser.add_argument("--show", action="store_true", help="with --third-band, print the pools and exit")
    args = parser.parse_args()
    work = os.path.join(ROOT, "build", "mutants")

    if args.list:
        for c in candidates(args.list):
            print(f"{c['class']:7} {c['where']:34} {c['operator']:20} {c['old']}  ->  {c['new']}")
        return 0

    rows, removed, drawn = read_table()
    used = {r["file:line"] for r in rows}

    # Draw the third band's rows once, from each group's own pool
    if args.third_band:
        revision = subprocess.run(["git", "rev-parse", "--short", args.third_band], cwd=ROOT,
                                  text=True, capture_output=True).stdout.strip()
        if not revision:
            sys.exit(f"no revision {args.third_band}")
        for group, (unit, _, _, test) in THIRD_BAND.items():
            pool = [c for c in third_band_pool(group, revision) if c["where"] not in used]
            print(f"{group} ({unit}): {len(pool)} candidate lines since {revision}")
            if args.show:
                for c in pool:
                    print(f"  {c['class']:7} {c['where']:30} {c['operator']:20} {c['old']}")
                continue
            if any(line.split(":")[0] == group for line in drawn):
                sys.exit(f"{group}: already drawn; only --replace adds rows for it")
            if len(pool) < THIRD_BAND_ROWS:
                sys.exit(f"{group}: only {len(pool)} candidate lines")
            ids = []
            for picked in shuffle(pool, f"{THIRD_BAND_SEED}/{group}", work)[:THIRD_BAND_ROWS]:
                ids.append(next_id(rows, removed))
                rows.append(new_row(ids[-1], unit, picked, test))
                used.add(picked["where"])
                print(f"{ids[-1]} {unit} {picked['where']} {picked['class']} ({picked['operator']})")
            drawn.append(f"{group}: {' '.join(ids)}, from the diff from {revision}")
        if not args.show:
            write_table(rows, removed, drawn)
        return 0

    # Follow rows whose text moved, and name those whose line is gone
    if args.relocate:
        for row in rows:
            number = locate(row)
            path, old = row["file:line"].rsplit(":", 1)
            if number is None:
                print(f"{row['id']} {row['file:line']}: line gone")
            elif str(number) != old:
                row["file:line"] = f"{path}:{number}"
                print(f"{row['id']} moved from line {old} to {row['file:line']}")
        write_table(rows, removed, drawn)
        return 0

    # Replace one row that left the table
    if args.replace:
        row = next((r for r in rows if r["id"] == args.replace), None)
        if row is None:
            sys.exit(f"no row {args.replace}")
        reason = "line gone" if locate(row) is None else "build error" if row["result"] == "build error" else None
        if reason is None:
            sys.exit(f"{args.replace}: its line is still there and it builds, so it stays")
        new_id = next_id(rows, removed)
        controls = row["class"] == "control"
        group = next((line for line in drawn if args.replace in line.split(",")[0].split()), None)
        if group:
            # Replace a row of the third band's draw from its own group's pool
            name = group.split(":")[0]
            pool = [c for c in third_band_pool(name, group.split()[-1]) if c["where"] not in used]
            if not pool:
                sys.exit(f"{name}: no candidate lines left")
            picked = shuffle(pool, f"{THIRD_BAND_SEED}/{name}/{new_id}", work)[0]
            drawn[drawn.index(group)] = group.replace(f" {args.replace}", f" {new_id}", 1)
        else:
            picked = draw(row["unit"], int(controls), int(not controls),
                          f"{SEED}/{row['unit']}/{new_id}", used, work)[0]
        rows.remove(row)
        removed.append(f"{row['id']} {row['unit']} {row['file:line']} ({reason}), replaced by {new_id}")
        rows.append(new_row(new_id, row["unit"], picked, row["catching test"] if group else None))
        print(f"{row['id']} left the table ({reason}); {new_id} drawn at {picked['where']}")
        write_table(rows, removed, drawn)
        return 0

    # Draw each unit's share once
    for unit in args.units:
        if unit not in UNITS:
            sys.exit(f"unknown unit {unit}; units are {', '.join(UNITS)}")
        if any(r["unit"] == unit for r in rows) or any(line.split()[1] == unit for line in removed):
            sys.exit(f"{unit}: its share is already drawn; only --replace adds rows for it")
        _, share, controls, _ = UNITS[unit]
        picked = draw(unit, controls, share - controls, f"{SEED}/{unit}", used, work)
        for candidate in picked:
            new_id = next_id(rows, removed)
            rows.append(new_row(new_id, unit, candidate))
            used.add(candidate["where"])
            print(f"{new_id} {unit} {candidate['where']} {candidate['class']} ({candidate['operator']})")
    write_table(rows, removed, drawn)
    return 0


def new_row(new_id, unit, picked, test=None):
    return {"id": new_id, "unit": unit, "file:line": picked["where"], "class": picked["class"],
            "old text": picked["old"], "new text": picked["new"],
            "catching test": test or UNITS[unit][3], "result": ""}


if __name__ == "__main__":
    sys.exit(main())
