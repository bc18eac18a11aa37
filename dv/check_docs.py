#!/usr/bin/env python3
# Reference documents against the RTL, the register header and the tests

import argparse
import ast
import glob
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

INTERFACE = "doc/interface.rst"
TEST_PLAN = "doc/test_plan.rst"
DESIGN_REVIEW = "doc/design_review.rst"
HEADER = "sw/azurite_regs.h"
PACKAGE = "rtl/az_pkg.sv"
REGS = "rtl/az_regs.sv"
REGS_CHAN = "rtl/az_regs_chan.sv"
BITS = re.compile(r"(?<![\w\]`'])\[(\d+)(?::(\d+))?\]")
ACCESS_TYPES = ("RO", "RW", "W1C", "WO", "RC")
CAMEL_CASE = r"[A-Z][a-z0-9]+(?:[A-Z][a-z0-9]+)+"

# Index ranges of the register families and the header's macros: the per-band registers of bands
# 0 and 1 (b), bands of a header macro, rings, channels and argument words
INDEX_RANGES = {"b": 2, "band": 3, "r": 4, "ring": 4, "c": 104, "channel": 104, "n": 8}

# Header macro prefixes that hold each register's fields
REGISTER_FIELDS = {
    "CONFIG": "AZ_CONFIG_", "FE_CTRL": "AZ_FE_CTRL_", "STATUS": "AZ_STATUS_",
    "IRQ_STATUS": "AZ_IRQ_", "IRQ_ENABLE": "AZ_IRQ_", "ERR_STATUS": "AZ_ERR_",
    "CMD_OPCODE": "AZ_CMD_OPCODE_", "CMD_STATUS": "AZ_CMD_STATUS_",
    "TIME_MARK_PHASE": "AZ_TIME_MARK_PHASE_", "CODE_REFILL_MAX": "AZ_CODE_REFILL_MAX_",
    "FE_DC": "AZ_FE_DC_", "RING_CTRL": "AZ_RING_CTRL_", "RING_COALESCE": "AZ_RING_COALESCE_",
    "CHAN_STATUS": "AZ_CHAN_STATUS_", "CHAN_LOSS": "AZ_CHAN_LOSS_",
}

# Header macros that hold the fields of each event's word 1
EVENT_FIELDS = {
    "CMD_REJECTED": ["OPCODE", "CAUSE", "COMMAND"],
    "LATE_START": ["GEN", "COMMAND"],
    "CMD_DONE": ["OPCODE", "COMMAND"],
    "ACQ_DONE": ["ACQ_JOB", "ACQ_STATUS", "ACQ_SEQ"],
    "SAMPLE_DISCONTINUITY": ["DISC_FE_RESET", "DISC_FIFO_EMPTY", "DISC_FIFO_FULL"],
    "DUMP_LOST": ["GEN"],
    "DUMP_COPY_LOST": ["GEN"],
    "RING_FULL": ["RING"],
    "RING_ERROR": ["RING", "RING_DECERR"],
    "RING_DISABLED": ["RING", "RING_DROPPED"],
    "LOCK": ["LOCK_PHASE", "LOCK_CODE", "LOCK_GEN"],
    "BITSYNC": ["BSYNC_STATUS", "BSYNC_EDGE", "BSYNC_FIRST"],
    "SECONDARY": ["SEC_PHASE", "SEC_APPLIED", "SEC_STATUS", "SEC_MAGNITUDE"],
    "EPOCH": ["EPOCH_NUMBER"],
    "TIME_MARK": ["TIME_MARK_PHASE"],
}

# Records: header struct, RTL packing function, header macros of word 0 and of other words
RECORDS = {
    "Dump record": ("az_dump_record", "pack_dump", ["AZ_REC_SEQUENCE", "AZ_REC_TYPE", "AZ_REC_CHANNEL"],
                    {1: ["AZ_DUMP_GEN", "AZ_DUMP_SHORT", "AZ_DUMP_LONG", "AZ_DUMP_LOST_BEFORE",
                         "AZ_DUMP_TAG", "AZ_DUMP_PERIODS"]}),
    "Measurement record": ("az_meas_record", "pack_meas",
                           ["AZ_REC_SEQUENCE", "AZ_REC_TYPE", "AZ_REC_CHANNEL"],
                           {1: ["AZ_MEAS_GEN", "AZ_MEAS_EPOCH"],
                            2: ["AZ_MEAS_CHIP", "AZ_MEAS_PERIODS"]}),
    "Acquisition record": ("az_acq_record", "pack_acq",
                           ["AZ_REC_SEQUENCE", "AZ_REC_TYPE", "AZ_ACQ_REC_JOB"],
                           {6: ["AZ_ACQ_PEAK_POINT", "AZ_ACQ_PEAK_BIN"],
                            13: ["AZ_ACQ_SATURATED"]}),
}
RECORD_TYPES = {"Dump record": "DUMP", "Measurement record": "MEAS", "Acquisition record": "ACQ"}


class Checker:
    def __init__(self):
        self.problems = []
        self.checked = 0

    def fail(self, where, text):
        self.problems.append(f"{where}: {text}")

    def expect(self, where, what, got, want):
        self.checked += 1
        if got != want:
            self.fail(where, f"{what}: {show(got)} against {show(want)}")


def show(value):
    if isinstance(value, (set, frozenset, list, tuple)) and all(
            isinstance(v, tuple) for v in value):
        return ", ".join(f"[{m}:{l}]" if m != l else f"[{l}]" for l, m in sorted(value)) or "none"
    if isinstance(value, int):
        return hex(value)
    return str(value)


def read(path):
    with open(os.path.join(ROOT, path)) as source:
        return source.read()


def number(text):
    return int(text.replace("_", "").replace(",", ""), 0)


# Read the list tables of an RST page, each with the section it sits in
class Table:
    def __init__(self, path, line, section, title, rows):
        self.path, self.line, self.section, self.title, self.rows = path, line, section, title, rows
        self.where = f"{path}:{line}"


HEADING = re.compile(r"([=*#\-~^])\1{3,}")


def rst_tables(check, path):
    lines = read(path).split("\n")
    tables = []
    section = None
    i = 0
    while i < len(lines):
        line = lines[i]
        if line.strip() and i + 1 < len(lines) and HEADING.fullmatch(lines[i + 1]) \
                and not HEADING.fullmatch(line):
            section = line.strip()
        if not line.startswith(".. list-table::"):
            i += 1
            continue
        start = i + 1
        title = line[len(".. list-table::"):].strip()
        i += 1
        while i < len(lines) and re.match(r"   :[\w-]+:", lines[i]):
            i += 1
        rows = []
        while i < len(lines):
            line = lines[i]
            if not line.strip():
                following = i + 1
                while following < len(lines) and not lines[following].strip():
                    following += 1
                if following < len(lines) and lines[following].startswith("   "):
                    i = following
                    continue
                break
            if re.fullmatch(r"   \* -( .*)?", line):
                rows.append([line[6:].strip()])
            elif re.fullmatch(r"     -( .*)?", line) and rows:
                rows[-1].append(line[6:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            elif not line.startswith(" "):
                if rows and rows[-1]:
                    check.fail(f"{path}:{i + 1}", f"unindented line inside a table: {line!r}")
                    i += 1
                    continue
                break
            else:
                check.fail(f"{path}:{i + 1}", f"line not parsed in a table: {line!r}")
            i += 1
        widths = {len(row) for row in rows}
        if len(widths) != 1:
            check.fail(f"{path}:{start}", f"table rows have {sorted(widths)} cells")
        tables.append(Table(path, start, section, title, rows))
    return tables


def bit_ranges(text, split_families=True):
    """Field ranges named in a cell, as (lsb, msb), without the reserved ones."""
    fields = set()
    for match in BITS.finditer(text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        after = text[match.end():match.end() + 40]
        if text[:match.start()].endswith("bits "):
            continue
        if after.lstrip().startswith("reserved"):
            continue
        if split_families and re.match(r"[^,;]*\(bit per ", after):
            fields.update((bit, bit) for bit in range(low, high + 1))
        else:
            fields.add((low, high))
    return fields


def bits_of(fields):
    return {bit for low, high in fields for bit in range(low, high + 1)}


def bit_spans(bits):
    spans = []
    for bit in sorted(bits):
        if spans and spans[-1][1] == bit - 1:
            spans[-1] = (spans[-1][0], bit)
        else:
            spans.append((bit, bit))
    return set(spans)


# Read the register header
class Header:
    def __init__(self, check):
        self.check = check
        self.defines = {}
        self.params = {}
        self.structs = {}
        text = read(HEADER)
        text = re.sub(r"/\*.*?\*/", lambda m: m.group(0) if "\n" not in m.group(0) else "", text,
                      flags=re.S)
        struct = None
        for number_, line in enumerate(text.split("\n"), 1):
            where = f"{HEADER}:{number_}"
            code = re.sub(r"/\*.*?\*/", "", line).strip()
            comment = " ".join(re.findall(r"/\*(.*?)\*/", line))
            if struct is not None:
                if code == "};":
                    struct = None
                    continue
                match = re.fullmatch(r"(u?int32_t|struct (\w+)) (\w+)(?:\[(\d+)\])?;", code)
                if not match:
                    check.fail(where, f"struct member not parsed: {line!r}")
                    continue
                count = int(match.group(4) or 1)
                words = 1 if match.group(2) is None else self.struct_words(match.group(2), where)
                struct.append((match.group(3), words * count, comment, match.group(2), count))
                continue
            if not code or code in ("#endif",) or code.startswith(("#ifndef", "#include")):
                continue
            match = re.fullmatch(r"struct (\w+) \{", code)
            if match:
                struct = self.structs[match.group(1)] = []
                continue
            match = re.fullmatch(r"#define (\w+)(?:\(([\w, ]+)\))?(?:\s+(.*))?", code)
            if not match:
                check.fail(where, f"line not parsed: {line!r}")
                continue
            name, params, body = match.groups()
            if body is None:
                continue
            self.defines[name] = body
            if params:
                self.params[name] = [p.strip() for p in params.split(",")]

    def struct_words(self, name, where):
        if name not in self.structs:
            self.check.fail(where, f"struct {name} used before it is defined")
            return 1
        return sum(words for _, words, _, _, _ in self.structs[name])

    def value(self, name, **arguments):
        body = self.defines[name]
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body).replace("(uint32_t)", "")
        names = {n: self.value(n) for n in re.findall(r"\b(AZ_\w+)\b", body)
                 if n in self.defines and n not in self.params}
        names.update(arguments)
        return eval(compile(ast.parse(body, mode="eval"), HEADER, "eval"), {"__builtins__": {}},
                    names)

    def fields(self, names, where):
        """Bit fields of the named macros: NAME_SHIFT with NAME_MASK, a mask alone, a bit, or a
        macro of one index that gives a bit per index."""
        fields = set()
        for name in names:
            found = False
            if name + "_SHIFT" in self.defines:
                shift = self.value(name + "_SHIFT")
                mask_name = name + "_MASK"
                if mask_name not in self.defines:
                    mask_name = name.rsplit("_", 1)[0] + "_MASK"
                mask = self.value(mask_name) if mask_name in self.defines else \
                    (1 << (32 - shift)) - 1
                fields.add(mask_range(mask, shift, where, self.check, name))
                found = True
            elif name + "_MASK" in self.defines:
                fields.add(mask_range(self.value(name + "_MASK"), 0, where, self.check, name))
                found = True
            elif name in self.defines and name in self.params:
                (param,) = self.params[name]
                for index in range(INDEX_RANGES[param]):
                    bit = self.value(name, **{param: index})
                    fields.add(mask_range(bit, 0, where, self.check, name))
                found = True
            elif name in self.defines and "<<" in self.defines[name]:
                fields.add(mask_range(self.value(name), 0, where, self.check, name))
                found = True
            if not found:
                self.check.fail(where, f"the header has no field {name}")
        return fields

    def prefix_fields(self, prefix, where):
        stems = set()
        for name, body in self.defines.items():
            if not name.startswith(prefix):
                continue
            if name.endswith("_SHIFT"):
                stems.add(name[:-6])
            elif name.endswith("_MASK"):
                stem = name[:-5]
                if stem + "_SHIFT" not in self.defines and not any(
                        other.startswith(stem + "_") and other.endswith("_SHIFT")
                        for other in self.defines):
                    stems.add(stem)
            elif "<<" in body:
                stems.add(name)
        return self.fields(sorted(stems), where)


def mask_range(mask, shift, where, check, name):
    if mask <= 0 or (mask >> ((mask & -mask).bit_length() - 1)) & ((mask >> ((mask & -mask).bit_length() - 1)) + 1):
        check.fail(where, f"{name} is not a contiguous field mask ({mask:#x})")
        return (0, 0)
    low = shift + (mask & -mask).bit_length() - 1
    return (low, shift + mask.bit_length() - 1)


# Read the RTL: package constants by pattern and layouts from the elaborated design
class Rtl:
    def __init__(self, check, build):
        self.check = check
        self.package = read(PACKAGE)
        self.regs = read(REGS)
        self.regs_chan = read(REGS_CHAN)
        self.params = self.localparams(self.package)
        self.enums = {}
        self.enum_widths = {}
        packages = "".join(read(os.path.relpath(path, ROOT)) for path in
                           sorted(glob.glob(os.path.join(ROOT, "rtl", "*_pkg.sv"))))
        for match in re.finditer(r"typedef enum (?:logic \[(\d+):0\]|int unsigned) \{(.*?)\} (\w+);",
                                 packages, re.S):
            values = {}
            for name, value in re.findall(r"(\w+)\s*=\s*([^,\n]+)", match.group(2)):
                values[name] = sv_number(value.strip())
            self.enums[match.group(3)] = values
            self.enum_widths[match.group(3)] = int(match.group(1)) + 1 if match.group(1) else 32
        self.ast = self.elaborate(build)

    def localparams(self, text):
        params = {}
        for name, value in re.findall(r"localparam (?:int unsigned|logic \[[^\]]+\]) (\w+) = ([^;]+);",
                                      text):
            expression = value.strip()
            try:
                params[name] = sv_number(expression)
            except ValueError:
                try:
                    params[name] = eval(expression, {"__builtins__": {}}, dict(params))
                except (NameError, SyntaxError, TypeError):
                    continue
        return params

    def elaborate(self, build):
        os.makedirs(build, exist_ok=True)
        out = os.path.join(build, "ast.json")
        scopes = ["u_regs", "u_dma", "u_fe", "u_time", "gen_loop.u_loop", "u_bsync", "u_corr",
                  "u_acq", "u_dispatch"]
        command = ["slang", "--top", "az_top", "-f", "rtl/az_macros_sim.f", "-f", "rtl/az_top.f",
                   "--ast-json", out, "-q"]
        for scope in scopes:
            command += ["--ast-json-scope", f"az_top.{scope}"]
        print("elaborating the register file, the ring writer and the event sources with slang",
              flush=True)
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            self.check.fail("slang", f"elaboration failed: {result.stdout}{result.stderr}")
            return []
        with open(out) as dump:
            return json.loads("[" + dump.read() + "]")

    def width(self, type_name, where):
        if isinstance(type_name, dict):
            type_name = type_name.get("name", "")
        match = re.fullmatch(r"(?:logic|bit|reg)(?: signed)?\[(\d+):(\d+)\]", type_name)
        if match:
            return abs(int(match.group(1)) - int(match.group(2))) + 1
        if type_name in ("logic", "bit", "reg", "logic signed", "bit signed"):
            return 1
        if type_name in ("int", "int unsigned", "integer"):
            return 32
        match = re.fullmatch(r"\d+ \w+::(\w+)", type_name)
        if match and match.group(1) in self.enum_widths:
            return self.enum_widths[match.group(1)]
        self.check.fail(where, f"width of type {type_name!r} not known")
        return 0

    def constant(self, node, variables, where):
        kind = node["kind"]
        if kind == "IntegerLiteral":
            return sv_number(node["value"])
        if kind == "NamedValue":
            name = node["symbol"].split()[-1]
            if name in variables:
                return variables[name]
            if "constant" in node:
                return sv_number(node["constant"])
            if name in self.params:
                return self.params[name]
        if kind == "Conversion":
            return self.constant(node["operand"], variables, where)
        if kind == "BinaryOp":
            left = self.constant(node["left"], variables, where)
            right = self.constant(node["right"], variables, where)
            operations = {"Add": left + right, "Subtract": left - right, "Multiply": left * right}
            if node["op"] in operations:
                return operations[node["op"]]
        raise ValueError(f"{where}: constant {kind} not evaluated")

    def layout(self, node, where):
        """Fields of an expression as (lsb, msb), leaving out constant zeros."""
        width = self.width(node["type"], where)
        kind = node["kind"]
        if kind == "Concatenation":
            fields, position = set(), 0
            for operand in reversed(node["operands"]):
                fields |= {(low + position, high + position)
                           for low, high in self.layout(operand, where)}
                position += self.width(operand["type"], where)
            return fields
        if kind == "Conversion":
            inner = node["operand"]
            if self.width(inner["type"], where) <= width:
                return self.layout(inner, where)
            return {(0, width - 1)}
        if kind in ("IntegerLiteral", "UnbasedUnsizedIntegerLiteral"):
            return set() if sv_number(node["value"]) == 0 else {(0, width - 1)}
        return {(0, width - 1)}

    def bits(self, node, word=False):
        """Bits that an expression can set. A field narrower than its word leaves the word's upper
        bits at zero, and a field inside a concatenation counts at its own width."""
        width = self.width(node["type"], "event word")
        kind = node["kind"]
        value = node.get("constant") or (node["value"] if "Literal" in kind else None)
        if value is not None:
            value = sv_number(value)
            return {bit for bit in range(width) if value >> bit & 1}
        if kind == "Concatenation":
            bits, position = set(), 0
            for operand in reversed(node["operands"]):
                bits |= {bit + position for bit in self.bits(operand)}
                position += self.width(operand["type"], "event word")
            return bits
        if kind == "Conversion" and word:
            return {bit for bit in self.bits(node["operand"], True) if bit < width}
        return set(range(width))

    def words(self, statements, target, where, variables=None):
        """Word fields written by a list of statements into an array of words."""
        variables = dict(variables or {})
        words = {}
        for statement in statements:
            kind = statement["kind"]
            if kind in ("VariableDeclaration", "Return", "Empty"):
                continue
            if kind in ("Block", "List"):
                inner = statement["body"] if kind == "Block" else statement
                inner = inner["list"] if inner["kind"] == "List" else [inner]
                words.update(self.words(inner, target, where, variables))
                continue
            if kind == "ForLoop":
                counter = statement["stopExpr"]["left"]
                while counter["kind"] == "Conversion":
                    counter = counter["operand"]
                name = counter["symbol"].split()[-1]
                stop = self.constant(statement["stopExpr"]["right"], variables, where)
                if statement["stopExpr"]["op"] != "LessThan":
                    raise ValueError(f"{where}: loop condition {statement['stopExpr']['op']}")
                body = statement["body"]["body"]
                body = body["list"] if body["kind"] == "List" else [body]
                for index in range(stop):
                    for word, fields in self.words(body, target, where,
                                                   {**variables, name: index}).items():
                        words[word] = fields
                continue
            if kind != "ExpressionStatement" or statement["expr"]["kind"] != "Assignment":
                raise ValueError(f"{where}: statement {kind} not read")
            left = statement["expr"]["left"]
            if left["kind"] != "ElementSelect" or left["value"]["symbol"].split()[-1] != target:
                raise ValueError(f"{where}: assignment to {left['kind']} not read")
            word = self.constant(left["selector"], variables, where)
            words[word] = self.layout(statement["expr"]["right"], where)
        return words

    def function_words(self, name):
        where = f"az_dma.{name}"
        for function in find(self.ast, lambda n: n.get("kind") == "Subroutine"
                             and n.get("name") == name):
            body = function["body"]
            statements = body["list"] if body["kind"] == "List" else [body]
            return self.words(statements, "words", where)
        self.check.fail(where, "function not found in the elaborated design")
        return {}

    def parameter_layout(self, name):
        for parameter in find(self.ast, lambda n: n.get("kind") == "Parameter"
                              and n.get("name") == name):
            return self.layout(parameter["initializer"], name)
        self.check.fail(REGS, f"parameter {name} not found in the elaborated design")
        return set()

    def read_mux_layouts(self):
        """Fields of the registers that the read multiplexer composes from bits or a concatenation."""
        layouts = {}
        for case in find(self.ast, lambda n: n.get("kind") == "Case"):
            for item in case["items"]:
                labels = [(e.get("symbol") or "?").split()[-1] for e in item["expressions"]]
                if len(labels) != 1 or not labels[0].startswith("REG_"):
                    continue
                statement = item["stmt"]
                statements = statement["body"]["list"] if statement["kind"] == "Block" else [statement]
                fields = set()
                for line in statements:
                    for node in self.unroll(line, {}):
                        assignment, variables = node
                        left, right = assignment["left"], assignment["right"]
                        if left["kind"] == "NamedValue":
                            if right["kind"] in ("Concatenation", "IntegerLiteral"):
                                fields |= self.layout(right, labels[0])
                            else:
                                fields = None
                                break
                        elif left["kind"] == "ElementSelect":
                            bit = self.constant(left["selector"], variables, labels[0])
                            fields.add((bit, bit))
                        elif left["kind"] == "RangeSelect":
                            high = self.constant(left["left"], variables, labels[0])
                            low = self.constant(left["right"], variables, labels[0])
                            fields.add((low, high))
                    if fields is None:
                        break
                if fields is not None:
                    layouts[labels[0][4:]] = fields
        return layouts

    def unroll(self, statement, variables):
        if statement["kind"] == "ExpressionStatement":
            return [(statement["expr"], variables)]
        if statement["kind"] in ("VariableDeclaration", "Empty"):
            return []
        if statement["kind"] == "Block":
            return self.unroll(statement["body"], variables)
        if statement["kind"] == "List":
            return [pair for line in statement["list"] for pair in self.unroll(line, variables)]
        if statement["kind"] == "ForLoop":
            counter = statement["stopExpr"]["left"]
            while counter["kind"] == "Conversion":
                counter = counter["operand"]
            name = counter["symbol"].split()[-1]
            stop = self.constant(statement["stopExpr"]["right"], variables, "read multiplexer")
            body = statement["body"]["body"]
            body = body["list"] if body["kind"] == "List" else [body]
            return [pair for index in range(stop) for line in body
                    for pair in self.unroll(line, {**variables, name: index})]
        raise ValueError(f"read multiplexer: statement {statement['kind']} not read")

    def channel_layouts(self):
        """Fields of CHAN_STATUS and CHAN_LOSS from the channel block's read word."""
        layouts = {}
        for conditional in find(self.ast, lambda n: n.get("kind") == "Conditional"):
            for condition in conditional["conditions"]:
                name = (condition["expr"].get("symbol") or "?").split()[-1]
                if name not in ("status_hit", "loss_hit"):
                    continue
                statement = conditional["ifTrue"]
                if statement["kind"] == "Block":
                    statement = statement["body"]
                assignment = statement["expr"]
                if (assignment["left"].get("symbol") or "?").split()[-1] != "value_o":
                    continue
                register = "CHAN_STATUS" if name == "status_hit" else "CHAN_LOSS"
                layouts[register] = self.layout(assignment["right"], REGS_CHAN)
        return layouts


def symbol_name(node):
    return (node.get("symbol") or "?").split()[-1]


def event_sources(rtl):
    """Bits of word 1 that each event type can set, over every place in the RTL that raises it."""
    found = {}

    def add(event, bits):
        found.setdefault(event, set()).update(bits)

    for pattern in find(rtl.ast, lambda n: n.get("kind") == "StructuredAssignmentPattern"):
        setters = {m["member"].split()[-1]: m["expr"] for m in pattern.get("memberSetters", [])}
        if "event_type" in setters and "word1" in setters:
            add(symbol_name(setters["event_type"]), rtl.bits(setters["word1"], True))
    for statements in find(rtl.ast, lambda n: n.get("kind") == "List"):
        types = {}
        for statement in statements["list"]:
            expr = statement.get("expr", {})
            left = expr.get("left", {})
            if expr.get("kind") == "Assignment" and left.get("kind") == "MemberAccess" \
                    and left["member"].split()[-1] == "event_type":
                types[left["value"].get("symbol")] = symbol_name(expr["right"])
        for variable, event in types.items():
            for assignment in find(statements, lambda n: n.get("kind") == "Assignment"):
                left, select = assignment["left"], None
                if left["kind"] in ("RangeSelect", "ElementSelect"):
                    left, select = left["value"], left
                if left.get("kind") != "MemberAccess" or left["member"].split()[-1] != "word1" \
                        or left["value"].get("symbol") != variable:
                    continue
                if select is None:
                    add(event, rtl.bits(assignment["right"], True))
                elif select["kind"] == "ElementSelect":
                    add(event, {rtl.constant(select["selector"], {}, event)})
                else:
                    high = rtl.constant(select["left"], {}, event)
                    low = rtl.constant(select["right"], {}, event)
                    add(event, set(range(low, high + 1)))
    return found


def find(node, predicate):
    found = []
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if predicate(item):
                found.append(item)
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)
    return found


def sv_number(text):
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d*)'([sS]?)([bdhBDH])([0-9a-fA-FxXzZ]+)", text)
    if match:
        return int(match.group(4), {"b": 2, "d": 10, "h": 16}[match.group(3).lower()])
    if re.fullmatch(r"'[01]", text):
        return int(text[1])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"not a number: {text}")


# Registers of the interface specification
class Register:
    def __init__(self, name, addresses, access, reset, fields, where, family=None):
        self.name, self.addresses, self.access, self.reset = name, addresses, access, reset
        self.text, self.where, self.family = fields, where, family


def literal(text):
    match = re.fullmatch(r"``(\w+)``", text.strip())
    return match.group(1) if match else None


def doc_registers(check, tables, text):
    registers = []
    ring_base = re.search(r"has eight registers at\s+(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) x r\.", text)
    if not ring_base:
        check.fail(INTERFACE, "the ring register block's base address is not stated")
        return registers
    for table in tables:
        if table.section not in ("Global registers", "Ring registers", "Channel registers"):
            continue
        if table.rows[0][:4] not in (["Address", "Name", "Access", "Reset"],
                                     ["Offset", "Name", "Access", "Reset"]):
            check.fail(table.where, f"register table header not parsed: {table.rows[0]}")
            continue
        for row in table.rows[1:]:
            address, name, access, reset, fields = row
            where = f"{table.where} ({name})"
            if access not in ACCESS_TYPES:
                check.fail(where, f"access type {access!r} not known")
            if not re.fullmatch(r"0x[0-9A-Fa-f_]+|0|build|\\-", reset):
                check.fail(where, f"reset value {reset!r} not parsed")
            single = re.fullmatch(r"(0x[0-9A-Fa-f]+)", address)
            span = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", address)
            family = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)([a-z])", address)
            named = literal(name)
            named_family = re.fullmatch(r"``(\w+)`` \((\w+) ([a-z])(?:, .*)?\)", name)
            named_span = re.fullmatch(r"``(\w+?)(\d+)`` to ``(\w+?)(\d+)``", name)
            if table.section == "Ring registers" and single and named:
                offset = number(single.group(1))
                addresses = {r: number(ring_base.group(1)) + number(ring_base.group(2)) * r + offset
                             for r in range(INDEX_RANGES["r"])}
                registers.append(Register(named, addresses, access, reset, fields, where, "r"))
            elif single and named:
                registers.append(Register(named, {None: number(single.group(1))}, access, reset,
                                          fields, where))
            elif span and named_span and named_span.group(1) == named_span.group(3):
                first, last = int(named_span.group(2)), int(named_span.group(4))
                start = number(span.group(1))
                if start + 4 * (last - first) != number(span.group(2)):
                    check.fail(where, "address span does not match the register count")
                for k in range(first, last + 1):
                    registers.append(Register(f"{named_span.group(1)}{k}",
                                              {None: start + 4 * (k - first)}, access, reset,
                                              fields, where))
            elif family and named_family and family.group(3) == named_family.group(3):
                letter = family.group(3)
                addresses = {i: number(family.group(1)) + int(family.group(2)) * i
                             for i in range(INDEX_RANGES[letter])}
                registers.append(Register(named_family.group(1), addresses, access, reset, fields,
                                          where, letter))
            else:
                check.fail(where, f"register address {address!r} or name {name!r} not parsed")
    return registers


class RtlRegisters:
    """Addresses, access types and reset values of the register file, read from its source."""

    def __init__(self, check, rtl):
        self.check = check
        regs = rtl.regs
        package = rtl.params
        self.addresses = {}
        self.access = {}
        self.source = {}
        self.masks = {}
        local = rtl.localparams(regs)

        # Single registers and their read sources
        read_mux = re.search(r"case \(\{\s*raddr, 2'b00\s*\}\)(.*?)endcase", regs, re.S)
        if not read_mux:
            check.fail(REGS, "read multiplexer not found")
        labels = re.findall(r"^\s*REG_(\w+):", read_mux.group(1) if read_mux else "", re.M)
        readable = {label: None for label in labels}
        readable.update(re.findall(r"\bREG_(\w+): read_value = ([^;]+);", regs))
        written = set(re.findall(r"is_word\(waddr, REG_(\w+)\)", regs))
        clear_on_write = set()
        for signal, register in re.findall(r"assign (\w+) = do_write && is_word\(waddr, REG_(\w+)\);",
                                           regs):
            if re.search(rf"\b{signal} \? \w+'\(apply_strobes\('0", regs):
                clear_on_write.add(register)
        read_clear = set(re.findall(r"assign \w+ = do_read && is_word\(raddr, REG_(\w+)", regs))
        for name, value in package.items():
            if name.startswith("REG_") and name[4:] in set(readable) | written:
                self.addresses[name[4:]] = {None: value}
                self.source[name[4:]] = readable.get(name[4:])
                self.access[name[4:]] = self.kind(name[4:] in written, name[4:] in readable,
                                                  name[4:] in clear_on_write, name[4:] in read_clear)

        # Argument words
        arg_write = re.search(r"assign write_args = do_write && \{waddr\[WORD_ADDR_W-1:3\], 5'd0\} == "
                              r"REG_CMD_ARG0;", regs)
        arg_read = re.search(r"== REG_CMD_ARG0\) begin\s+read_value = (cmd_args_q)\[raddr\[2:0\]\];",
                             regs)
        if not (arg_write and arg_read):
            check.fail(REGS, "decode of the argument words not found")
        for k in range(8):
            self.addresses[f"CMD_ARG{k}"] = {None: package["REG_CMD_ARG0"] + 4 * k}
            self.access[f"CMD_ARG{k}"] = "RW"
            self.source[f"CMD_ARG{k}"] = "cmd_args_q"

        # Front-end words of each band
        band_bit = re.search(r"assign fe_band\s*= raddr\[(\d+)\];", regs)
        fe_read = re.search(r"== REG_FE_BAND0\) begin\s+read_value = fe_word\(", regs)
        selects = re.findall(r"2'd(\d): return (?:32'\()?(mag|sat|dc)\[band\]", regs)
        if not (band_bit and fe_read and len(selects) == 3):
            check.fail(REGS, "decode of the front-end words not found")
        else:
            for index, kind in selects:
                name = {"mag": "FE_AGC_MAG", "sat": "FE_AGC_SAT", "dc": "FE_DC"}[kind]
                self.addresses[name] = {b: package["REG_FE_BAND0"] + (4 << int(band_bit.group(1))) * b
                                        + 4 * int(index) for b in range(INDEX_RANGES["b"])}
                self.access[name] = "RO"
                self.source[name] = None

        # Drop counts of the rings
        drop = re.search(r"assign read_drop\[r\]\s+= do_read && is_word\(raddr, REG_RING_DROP0 \+ "
                         r"AXIL_ADDR_W'\((\d+) \* r\)\);", regs)
        drop_read = re.search(r"== REG_RING_DROP0\) begin\s+read_value = (ring_drop_count_q)\[", regs)
        if not (drop and drop_read):
            check.fail(REGS, "decode of the ring drop counts not found")
        else:
            self.addresses["RING_DROP_COUNT"] = {r: package["REG_RING_DROP0"] + int(drop.group(1)) * r
                                                 for r in range(INDEX_RANGES["r"])}
            self.access["RING_DROP_COUNT"] = "RC"
            self.source["RING_DROP_COUNT"] = "ring_drop_count_q"

        # Ring blocks
        ring_bits = re.search(r"assign read_ring = raddr\[(\d+):(\d+)\];", regs)
        write_case = re.search(r"case \(waddr\[2:0\]\)(.*?)endcase", regs, re.S)
        read_case = re.search(r"case \(raddr\[2:0\]\)(.*?)endcase", regs, re.S)
        offsets = {name: sv_number(value) for name, value in
                   re.findall(r"localparam logic \[2:0\] RING_(\w+) = (3'd\d);", regs)}
        if not (ring_bits and write_case and read_case):
            check.fail(REGS, "decode of the ring registers not found")
        else:
            stride = 4 << int(ring_bits.group(2))
            ring_written = set(re.findall(r"RING_(\w+):", write_case.group(1)))
            ring_readable = dict(re.findall(r"RING_(\w+): read_value = ([^;]+);", read_case.group(1)))
            default = re.search(r"default: read_value = ring_status_i\[read_ring\]\.(\w+);",
                                read_case.group(1))
            unused = sorted(set(range(8)) - set(offsets.values()))
            if default and default.group(1) == "last_fail" and len(unused) == 1:
                offsets["LAST_FAIL"] = unused[0]
                ring_readable["LAST_FAIL"] = "ring_status_i"
            else:
                check.fail(REGS, "the ring block's last register is not the default read")
            for name, index in offsets.items():
                key = f"RING_{name}"
                self.addresses[key] = {r: package["REG_RING0"] + stride * r + 4 * index
                                       for r in range(INDEX_RANGES["r"])}
                self.access[key] = self.kind(name in ring_written, name in ring_readable, False, False)
                self.source[key] = ring_readable.get(name)

        # Channel blocks
        chan = rtl.regs_chan
        loss_clear = re.search(r"assign read_loss = read_i && loss_hit;", chan)
        for name, hit in (("CHAN_STATUS", "status_hit"), ("CHAN_LOSS", "loss_hit")):
            if not re.search(rf"assign {hit} = channel_in_range\s+&& .*== REG_{name}0;", chan):
                check.fail(REGS_CHAN, f"decode of {name} not found")
                continue
            self.addresses[name] = {c: package[f"REG_{name}0"] + 4 * c
                                    for c in range(INDEX_RANGES["c"])}
            self.access[name] = "RC" if name == "CHAN_LOSS" and loss_clear else "RO"
            self.source[name] = None

        # Writable fields
        self.masks["FE_CTRL"] = local.get("FE_CTRL_MASK")
        self.masks["RING_CTRL"] = local.get("RING_CTRL_MASK")
        if "IRQ_BITS" in local and re.search(r"irq_enable_q <= IRQ_BITS'\(apply_strobes", regs):
            self.masks["IRQ_ENABLE"] = (1 << local["IRQ_BITS"]) - 1
        for name, mask in self.masks.items():
            if mask is None:
                check.fail(REGS, f"write mask of {name} not found")
        self.local = local

    @staticmethod
    def kind(written, readable, clear_on_write, read_clear):
        if clear_on_write:
            return "W1C"
        if read_clear:
            return "RC"
        if written:
            return "RW" if readable else "WO"
        return "RO" if readable else None

    def reset_value(self, name, rtl):
        """Reset value of a register held in the register file, or None when another unit drives it."""
        source = self.source.get(name)
        if source is None:
            return None
        source = re.sub(r"^32'\((.*)\)$", r"\1", source.strip())
        if source in rtl.params:
            return rtl.params[source]
        if source in ("CONFIG_VALUE",):
            return "build"
        match = re.fullmatch(r"(\w+_q)(?:\[\w+\])?", source)
        if not match:
            return None
        signal = match.group(1)
        for block in re.findall(r"if \(!core_rst_ni\) begin(.*?)end else", rtl.regs, re.S):
            value = re.search(rf"\b{signal}(?:\[\w+\])?\s*<=\s*([^;]+);", block)
            if value:
                text = value.group(1).strip()
                if text == "'0":
                    return 0
                if text in self.local:
                    return self.local[text]
                return sv_number(text)
        self.check.fail(REGS, f"reset value of {signal} not found")
        return None


def doc_fields(registers, register):
    same = re.match(r"Same bits as ``(\w+)``", register.text)
    if same:
        return next((doc_fields(registers, r) for r in registers if r.name == same.group(1)), set())
    return bit_ranges(register.text)


def check_registers(check, tables, text, header, rtl):
    print("checking the register map", flush=True)
    registers = doc_registers(check, tables, text)
    rtl_registers = RtlRegisters(check, rtl)
    layouts = rtl.read_mux_layouts()
    layouts["CONFIG"] = rtl.parameter_layout("CONFIG_VALUE")
    layouts.update(rtl.channel_layouts())
    unchecked_resets = []
    for register in registers:
        name, where = register.name, register.where
        fields = doc_fields(registers, register)

        # Addresses in the RTL and the header
        if name not in rtl_registers.addresses:
            check.fail(where, f"{name} is not decoded by the register file")
        else:
            check.expect(where, f"{name} addresses in the RTL",
                         rtl_registers.addresses[name], register.addresses)
        arg = re.fullmatch(r"CMD_ARG(\d)", name)
        macro = "AZ_CMD_ARG" if arg else f"AZ_{name}"
        if macro not in header.defines:
            check.fail(where, f"the header has no {macro}")
        elif arg:
            check.expect(where, f"{macro}({arg.group(1)})",
                         header.value(macro, n=int(arg.group(1))), register.addresses[None])
        elif register.family:
            (param,) = header.params.get(macro, ["?"])
            if param not in INDEX_RANGES:
                check.fail(where, f"{macro} takes no index")
            else:
                check.expect(where, f"{macro} addresses",
                             {i: header.value(macro, **{param: i}) for i in register.addresses},
                             register.addresses)
        else:
            check.expect(where, macro, header.value(macro), register.addresses[None])

        # Access type and reset value
        check.expect(where, f"{name} access type in the RTL", rtl_registers.access.get(name),
                     register.access)
        reset = rtl_registers.reset_value(name, rtl)
        if register.access == "WO":
            check.expect(where, f"{name} reset column", register.reset, "\\-")
        elif reset is None:
            unchecked_resets.append(name)
        else:
            want = register.reset if register.reset == "build" else number(register.reset)
            check.expect(where, f"{name} reset value in the RTL", reset, want)

        # Fields in the header and in the RTL
        if name in REGISTER_FIELDS:
            if not fields:
                check.fail(where, f"{name} names no fields, but the header has {REGISTER_FIELDS[name]}*")
            check.expect(where, f"{name} fields in the header",
                         header.prefix_fields(REGISTER_FIELDS[name], where), fields)
        elif fields:
            check.fail(where, f"{name} has fields {show(fields)} that the header does not define")
        if name in layouts:
            check.expect(where, f"{name} fields in the RTL", layouts[name], fields)
        if name in rtl_registers.masks and rtl_registers.masks[name] is not None:
            mask = rtl_registers.masks[name]
            covered = bits_of(fields)
            mask_bits = {bit for bit in range(32) if mask >> bit & 1}
            check.expect(where, f"{name} writable bits outside the documented fields",
                         sorted(mask_bits - covered), [])
            check.expect(where, f"{name} fields that no writable bit holds",
                         sorted(f for f in fields if not bits_of({f}) & mask_bits), [])

    # Sticky error bits of the package
    errors = next((r for r in registers if r.name == "ERR_STATUS"), None)
    if errors:
        enum = rtl.enums.get("err_bit_e", {})
        bits = set()
        for name, value in enum.items():
            count = rtl.params["NUM_RINGS"] if name == "ERR_RING_WRITE" else 1
            bits.update((value + k, value + k) for k in range(count))
        check.expect(errors.where, "ERR_STATUS bits of err_bit_e", bits, doc_fields(registers, errors))
        check.expect(errors.where, "ERR_BITS", rtl.params.get("ERR_BITS"),
                     max(high for _, high in bit_ranges(errors.text)) + 1)

    # Registers of the RTL that the specification leaves out
    documented = {r.name for r in registers}
    for name in sorted(set(rtl_registers.addresses) - documented):
        check.fail(INTERFACE, f"register {name} of the RTL is not in the register map")
    print(f"  {len(registers)} registers; fields composed in the RTL: {', '.join(sorted(layouts))}; "
          f"write masks: {', '.join(sorted(rtl_registers.masks))}", flush=True)
    print(f"  reset values driven from outside the register file's own flops, left to the host "
          f"unit test: {', '.join(unchecked_resets)}", flush=True)
    return registers


def check_enumeration(check, table, columns, enum, rtl_prefix, header_prefix, rtl, header,
                      leave_out=()):
    if table is None:
        check.fail(INTERFACE, f"table of {enum} not found")
        return {}
    if table.rows[0][:2] != columns:
        check.fail(table.where, f"table header {table.rows[0]} not parsed")
        return {}
    values = {}
    for row in table.rows[1:]:
        name = literal(row[1])
        if name is None or not re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", row[0]):
            check.fail(table.where, f"row {row[:2]} not parsed")
            continue
        values[name] = number(row[0])
        where = f"{table.where} ({name})"
        rtl_values = rtl.enums.get(enum, {})
        if rtl_prefix + name not in rtl_values:
            check.fail(where, f"{rtl_prefix}{name} is not in {enum}")
        else:
            check.expect(where, f"{rtl_prefix}{name}", rtl_values[rtl_prefix + name], values[name])
        if header_prefix + name not in header.defines:
            check.fail(where, f"the header has no {header_prefix}{name}")
        else:
            check.expect(where, f"{header_prefix}{name}", header.value(header_prefix + name),
                         values[name])
    for name in rtl.enums.get(enum, {}):
        if name[len(rtl_prefix):] not in values and name not in leave_out:
            check.fail(table.where, f"{name} of {enum} is not in the table")
    return values


def record_rows(check, table):
    """Fields of each word of a record table."""
    words = {}
    copies = []
    if table.rows[0][:2] != ["Word", "Contents"]:
        check.fail(table.where, f"record table header {table.rows[0]} not parsed")
        return words
    for word_text, contents in table.rows[1:]:
        span = re.fullmatch(r"(\d+) to (\d+)", word_text)
        if span:
            indexes = list(range(int(span.group(1)), int(span.group(2)) + 1))
        elif re.fullmatch(r"\d+(, \d+)*", word_text):
            indexes = [int(w) for w in word_text.split(", ")]
        else:
            check.fail(table.where, f"word {word_text!r} not parsed")
            continue
        fields = bit_ranges(contents, split_families=False)
        same = re.search(r"as words (\d+) and (\d+)", contents)
        if same:
            copies.append((indexes, [int(same.group(1)), int(same.group(2))]))
        elif len(indexes) > 1 and fields:
            check.fail(table.where, f"words {word_text} share field ranges: {contents!r}")
        for index in indexes:
            if index in words:
                check.fail(table.where, f"word {index} is listed twice")
            reserved = re.fullmatch(r"reserved, 0", contents)
            words[index] = set() if reserved else fields or {(0, 31)}
    for indexes, sources in copies:
        for index, source in zip(indexes, sources):
            words[index] = set(words.get(source, set()))
    return words


def header_record_words(check, header, struct):
    """Fields of each word of a record struct, from its members' comments."""
    words = []
    if struct not in header.structs:
        check.fail(HEADER, f"struct {struct} not found")
    for name, _, comment, inner, count in header.structs.get(struct, []):
        for _ in range(count):
            if inner:
                for member, size, member_comment, _, _ in header.structs.get(inner, []):
                    words += [bit_ranges(member_comment, split_families=False) or {(0, 31)}] * size
            else:
                words.append(set() if name == "reserved" else
                             bit_ranges(comment, split_families=False) or {(0, 31)})
    return dict(enumerate(words))


def check_records(check, tables, text, header, rtl):
    print("checking the record and event layouts", flush=True)
    dma = read("rtl/az_dma.sv")
    function = re.search(r"function automatic int unsigned record_bytes_log2(.*?)endfunction", dma,
                         re.S)
    sizes = dict(re.findall(r"(\w+)_RING:\s+return (\d+);", function.group(1) if function else ""))
    default = re.search(r"default:\s+return (\d+);", function.group(1) if function else "")
    sizes["EVENT"] = default.group(1) if default else "0"
    for section, (struct, function, word0, word_macros) in RECORDS.items():
        table = next((t for t in tables if t.section and t.section.startswith(section)), None)
        if table is None:
            check.fail(INTERFACE, f"{section} table not found")
            continue
        size = re.search(r"\(ring (\d), (\d+) bytes\)", table.section)
        doc = record_rows(check, table)
        where = table.where
        kind = RECORD_TYPES[section]
        check.expect(where, f"{section} words", sorted(doc), list(range(number(size.group(2)) // 4)))
        check.expect(where, f"AZ_{kind}_RECORD_BYTES", header.value(f"AZ_{kind}_RECORD_BYTES"),
                     number(size.group(2)))
        check.expect(where, f"record size of the {kind} ring in the RTL",
                     1 << int(sizes.get(kind, 0)), number(size.group(2)))
        record_type = re.search(r"type (0x[0-9A-Fa-f]+)", table.rows[1][1])
        if not record_type:
            check.fail(where, "record type not stated in word 0")
        else:
            check.expect(where, f"REC_{kind}", rtl.enums["record_type_e"].get(f"REC_{kind}"),
                         number(record_type.group(1)))
            check.expect(where, f"AZ_REC_TYPE_{kind}", header.value(f"AZ_REC_TYPE_{kind}"),
                         number(record_type.group(1)))

        # Words in the header's struct and macros
        struct_words = header_record_words(check, header, struct)
        struct_words[0] = header.fields(word0, where)
        for word, macros in word_macros.items():
            check.expect(where, f"word {word} fields of the header's macros",
                         header.fields(macros, where), doc.get(word))
        check.expect(where, f"{struct} words", sorted(struct_words), sorted(doc))
        for word in sorted(doc):
            check.expect(where, f"word {word} fields in {struct}", struct_words.get(word),
                         doc[word])

        # Words that the ring writer packs
        packed = rtl.function_words(function)
        for word in sorted(doc):
            check.expect(where, f"word {word} fields in az_dma.{function}",
                         packed.get(word, set()), doc[word])
        extra = sorted(set(packed) - set(doc))
        if extra:
            check.fail(where, f"az_dma.{function} writes words {extra} that the table leaves out")

    # Events: header word, types and word 1
    table = next((t for t in tables if t.section and t.section.startswith("Event record")), None)
    if table is None:
        check.fail(INTERFACE, "event table not found")
        return
    section = text[text.index(table.section):]
    word0 = re.search(r"Word 0 is ([^.]*)\.", section)
    if not word0:
        check.fail(table.where, "the event header word is not stated")
    else:
        fields = bit_ranges(word0.group(1), split_families=False)
        check.expect(table.where, "event word 0 fields of the header's macros",
                     header.fields(["AZ_REC_SEQUENCE", "AZ_REC_TYPE", "AZ_REC_CHANNEL"], table.where),
                     fields)
        check.expect(table.where, "event word 0 fields in az_dma.pack_event",
                     rtl.function_words("pack_event").get(0), fields)
    values = check_enumeration(check, table, ["Type", "Name"], "event_type_e", "EV_", "AZ_EV_",
                               rtl, header)
    sources = event_sources(rtl)
    for row in table.rows[1:]:
        name = literal(row[1])
        if name not in values:
            continue
        word1 = re.split(r";? words 2 and 3", row[2])[0]
        where = f"{table.where} ({name})"
        if name not in EVENT_FIELDS:
            check.fail(where, f"no header fields are named for event {name}")
            continue
        fields = bit_ranges(word1, split_families=False)
        check.expect(where, f"{name} word 1 fields of the header's macros",
                     header.fields([f"AZ_EV_{stem}" for stem in EVENT_FIELDS[name]], where), fields)
        if f"EV_{name}" not in sources:
            check.fail(where, f"no place in the RTL raises EV_{name}")
        else:
            check.expect(where, f"{name} word 1 bits that the RTL sets",
                         bit_spans(sources[f"EV_{name}"]), bit_spans(bits_of(fields)))

        # Status values, where the RTL names them
        status = re.search(r"status \(([^)]*)\)", word1)
        if name == "BITSYNC" and status:
            bsync = read("rtl/az_bsync_pkg.sv")
            for value, word in re.findall(r"(\d+) (\w+)", status.group(1)):
                rtl_value = re.search(rf"STATUS_{word.upper()}\s*= 2'd(\d)", bsync)
                check.expect(where, f"STATUS_{word.upper()} of az_bsync_pkg",
                             int(rtl_value.group(1)) if rtl_value else None, int(value))
                check.expect(where, f"AZ_EV_BSYNC_{word.upper()}",
                             header.value(f"AZ_EV_BSYNC_{word.upper()}"), int(value))
        if name == "SECONDARY" and status:
            for value, word in re.findall(r"(\d+) (\w+)", status.group(1)):
                check.expect(where, f"AZ_EV_SEC_{word.upper()}",
                             header.value(f"AZ_EV_SEC_{word.upper()}")
                             if f"AZ_EV_SEC_{word.upper()}" in header.defines else None, int(value))


def check_interface(check, header, rtl):
    tables = rst_tables(check, INTERFACE)
    text = read(INTERFACE)
    check_registers(check, tables, text, header, rtl)
    print("checking opcodes and reject causes", flush=True)
    check_enumeration(check, next((t for t in tables if t.title == "Opcodes"), None),
                      ["Opcode", "Name"], "opcode_e", "OP_", "AZ_OP_", rtl, header)
    check_enumeration(check, next((t for t in tables if t.section == "Reject causes"), None),
                      ["Value", "Cause"], "reject_cause_e", "REJ_", "AZ_REJ_", rtl, header,
                      leave_out=("REJ_NONE",))
    check_records(check, tables, text, header, rtl)


# Tests named by the test plan and the design review
class Tests:
    def __init__(self):
        self.rows = {row["name"]: row for row in run_tests.load_table(os.path.join(ROOT, "dv",
                                                                                    "tests.txt"))}
        self.modules = {}
        self.row_tests = {}
        for name, row in self.rows.items():
            tests = set()
            for module in run_tests.row_modules(row):
                if module == "-":
                    continue
                found = self.module_tests(module)
                self.modules[os.path.splitext(os.path.basename(module))[0]] = found
                tests |= found
            self.row_tests[name] = tests
        self.covers = set(re.findall(r"`AZ_COVER\(\s*(\w+)", self.rtl_text()))
        self.asserts = set(re.findall(r"`AZ_ASSERT\w*\(\s*(\w+)", self.rtl_text()))

    @staticmethod
    def module_tests(path):
        text = open(path).read()
        tests = set(re.findall(r"^@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", text, re.M))
        tests |= set(re.findall(r"^@pyuvm\.test\([^)]*\)\s*\nclass (\w+)", text, re.M))
        if not run_tests.USES_COCOTB.search(text):
            tests |= set(re.findall(r"^def (test_\w+)", text, re.M))

        # Keep tests named in a loop as patterns
        for template in re.findall(r"\.__name__ = f\"(test_[^\"]+)\"", text):
            tests.add(re.sub(r"\{[^}]*\}", "{}", template))
        return tests

    @staticmethod
    def rtl_text():
        return "".join(open(path).read() for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv"))))

    def rows_matching(self, pattern):
        return [name for name in self.rows if re.fullmatch(pattern.replace("*", r"\w*"), name)]

    def top_modules(self):
        return {os.path.splitext(os.path.basename(path))[0]
                for path in glob.glob(os.path.join(ROOT, "dv", "tests", "test_top_*.py"))}


def make_targets():
    result = subprocess.run(["make", "-pRrq", "-f", "Makefile"], cwd=ROOT, capture_output=True,
                            text=True)
    targets = set()
    for line in result.stdout.split("\n"):
        match = re.match(r"([A-Za-z0-9_.%/-]+):(?!=)", line)
        if match and not line.startswith("#"):
            targets.add(match.group(1))
    return targets


def check_test_plan(check, tests):
    print("checking the test plan", flush=True)
    tables = rst_tables(check, TEST_PLAN)
    planned_rows = set()
    planned_modules = set()
    for table in tables:
        kind = table.rows[0][0]
        if kind == "Case":
            continue
        for row in table.rows[1:]:
            where = f"{table.where} ({row[0]})"
            names = re.findall(r"``([^`]+)``", row[0])
            if not names:
                check.fail(where, f"first cell {row[0]!r} names nothing")
            context = []
            for name in names:
                if kind == "Rows":
                    matched = tests.rows_matching(name)
                    if not matched:
                        check.fail(where, f"no row of dv/tests.txt matches {name}")
                    planned_rows.update(matched)
                    context += matched
                elif kind == "Module":
                    if name not in tests.modules:
                        check.fail(where, f"test module {name} is run by no row")
                    planned_modules.add(name)
                    context.append(name)
                elif kind == "Cover point":
                    check.fail(where, "cover points are listed in a table of their own")
                else:
                    check.fail(where, f"table {kind!r} not parsed")
            check_references(check, where, row[-1], tests, context, set())
    for table in tables:
        if table.rows[0][:2] == ["Case", "Cover point"]:
            for row in table.rows[1:]:
                match = re.fullmatch(r"``(\w+)`` in ``(rtl/)?(\w+\.sv)``", row[1])
                if not match:
                    check.fail(table.where, f"cover point {row[1]!r} not parsed")
                    continue
                path = os.path.join(ROOT, "rtl", match.group(3))
                if not os.path.exists(path) or not re.search(
                        rf"`AZ_COVER\(\s*{match.group(1)}\b", open(path).read()):
                    check.fail(table.where, f"cover point {match.group(1)} is not in {match.group(3)}")
    check_references(check, TEST_PLAN, read(TEST_PLAN), tests, [], set())
    for module in sorted(tests.top_modules() - planned_modules):
        check.fail(TEST_PLAN, f"top-level test module {module} is not in the plan")
    for row in sorted(set(tests.rows) - planned_rows - {"model"} - set(
            name for name, row in tests.rows.items() if row["top"] == "az_tb")):
        check.fail(TEST_PLAN, f"row {row} of dv/tests.txt is not in the plan")
    top_rows = [name for name, row in tests.rows.items() if row["top"] == "az_tb"]
    text = read(TEST_PLAN)
    for row in top_rows:
        if f"``{row}``" not in text:
            check.fail(TEST_PLAN, f"top-level row {row} of dv/tests.txt is not in the plan")
    if "model" not in planned_rows:
        check.fail(TEST_PLAN, "row model is not in the plan")


def check_references(check, where, text, tests, context, targets, need_one=False):
    """Every test, row, module, cover point and make target named in a cell exists."""
    found = 0
    groups = re.split(r";", text)
    for group in groups:
        group_context = list(context)
        top = any(name.startswith("test_top_") for name in group_context)
        tokens = re.findall(r"``[^`]+``|[A-Za-z_][\w*]*", group)
        for token in tokens:
            if token.startswith("``"):
                name = " ".join(token[2:-2].split())
                if name.startswith("make "):
                    target = name.split()[1]
                    if targets and target not in targets:
                        check.fail(where, f"make target {target} does not exist")
                    else:
                        found += 1
                    group_context = []
                    continue
                if not re.fullmatch(r"[\w*]+", name):
                    continue
                rows = tests.rows_matching(name) if re.fullmatch(r"[a-z][\w*]*", name) else []
                if rows:
                    group_context = rows
                    top = False
                    found += 1
                elif name in tests.modules:
                    group_context = [name]
                    top = name.startswith("test_top_")
                    found += 1
                elif name in tests.covers or name in tests.asserts:
                    found += 1
                elif any(name in tests.modules[m] for m in group_context if m in tests.modules) or \
                        any(name in tests.row_tests.get(r, ()) for r in group_context):
                    found += 1
                elif re.fullmatch(r"[a-z][a-z0-9]*|[a-z]\w*_\w*", name) and not re.fullmatch(
                        r"az_\w+|\w+_[io]", name) or top and re.fullmatch(CAMEL_CASE, name):
                    check.fail(where, f"{name} is no row, test, test module, cover point or assertion")
                continue
            if not group_context or re.fullmatch(r"az_\w+|\w+_[io]", token) or not (
                    re.fullmatch(r"[a-z][a-z0-9]*_[\w*]+", token)
                    or top and re.fullmatch(CAMEL_CASE, token)):
                continue
            pattern = re.compile(token.replace("*", r"\w*") + "$")
            sample = token.replace("*", "a_b")
            pool = set()
            for name in group_context:
                pool |= tests.modules.get(name, set()) | tests.row_tests.get(name, set())
                row = tests.rows.get(name)
                if row:
                    pool |= {os.path.splitext(os.path.basename(m))[0]
                             for m in run_tests.row_modules(row) if m != "-"}
            if not any(pattern.match(test) or "{}" in test and re.fullmatch(
                    re.escape(test).replace(r"\{\}", r"\w+"), sample) for test in pool):
                check.fail(where, f"{token} is no test of {', '.join(group_context)}")
            else:
                found += 1
    if need_one and not found:
        check.fail(where, "names no test or run")


def check_design_review(check, tests, targets):
    print("checking the design review", flush=True)
    tables = rst_tables(check, DESIGN_REVIEW)
    if len(tables) != 1 or tables[0].rows[0] != ["Id", "Failing case", "Severity", "Fix",
                                                 "Covered by"]:
        check.fail(DESIGN_REVIEW, "the review table was not found")
        return
    for row in tables[0].rows[1:]:
        if row[2] not in ("high", "medium", "low"):
            check.fail(f"{tables[0].where} ({row[0]})", f"severity {row[2]!r} not known")
        check_references(check, f"{tables[0].where} ({row[0]})", row[4], tests, [], targets,
                         need_one=True)


def check_make_targets(check, targets):
    print("checking the make targets named by the documents", flush=True)
    for path in ["README.rst"] + sorted(os.path.relpath(p, ROOT) for p in
                                        glob.glob(os.path.join(ROOT, "doc", "*.rst"))):
        text = read(path)
        for literal_text in re.findall(r"``([^`]+)``", text):
            words = literal_text.split()
            if len(words) >= 2 and words[0] == "make" and re.fullmatch(r"[a-z][\w.-]*", words[1]):
                check.checked += 1
                pattern = re.compile(re.sub(r"[A-Z]+", r"\\S+", re.escape(words[1])) + "$")
                if not any(pattern.match(target) for target in targets):
                    check.fail(path, f"make target {words[1]} does not exist ({literal_text!r})")


def main():
    parser = argparse.ArgumentParser(
        description="Check the reference documents against the RTL, the register header and the tests")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "check_docs"))
    args = parser.parse_args()
    check = Checker()
    header = Header(check)
    rtl = Rtl(check, os.path.abspath(args.build))
    try:
        check_interface(check, header, rtl)
    except (KeyError, ValueError, StopIteration, AttributeError) as error:
        check.fail(INTERFACE, f"check stopped: {error!r}")
    tests = Tests()
    targets = make_targets()
    if not targets:
        check.fail("Makefile", "make printed no targets")
    check_test_plan(check, tests)
    check_design_review(check, tests, targets)
    check_make_targets(check, targets)
    for problem in check.problems:
        print(f"FAIL {problem}")
    print(f"{check.checked} comparisons, {len(check.problems)} problems")
    return 1 if check.problems else 0


if __name__ == "__main__":
    sys.exit(main())
