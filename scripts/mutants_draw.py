#!/usr/bin/env python3
# FAULT OPERATORS
# Tried in this order on the code of a line. The first one that fits makes the
# fault, and a line that none fits is never drawn.
#
#   1. eq_ne       swap == and !=
#   2. relation    swap < and >=, or > and <=
#   3. invert      if (x) becomes if (!(x))
#   4. logic_op    swap && and ||
#   5. constant    a literal or an int parameter one higher (one lower at the top of its width)
#   6. bit_op      swap & and |
#   7. drop_not    drop a bitwise ~
#   8. negate      a 1-bit assignment takes the negation of its right side
#   9. xor_or      ^ becomes |
#  10. add_sub     swap + and -
#  11. drop_lnot   drop a logical !
#
# Only code outside selects and cast widths is changed, so a fault never moves
# a select out of range or changes a width. A bare reset test is left alone.
# Only logic that reaches the netlist is drawn. Declarations, loop headers,
# localparams, generate conditions and functions called only from those (or
# from other such functions) run at elaboration, where a fault stops the build
# or changes a constant.

import argparse
import pathlib
import re
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parent.parent
TABLE = REPO / "mutants" / "table.tsv"
RANDOM_SOURCE = REPO / "scripts" / "mutants_random_source"
UNIT_DIRECTORIES = ("rtl/front", "rtl/decoder", "rtl/output", "rtl/control")
PACKAGES = ("rtl/cfec_pkg.sv", "rtl/decoder/cfec_gf_pkg.sv")
INTERFACES = "rtl/if"

TABLE_NOTE = ("# Deliberate test bugs. Each row is applied only to a copy of the tree "
              "under build/mutants by scripts/mutants.sh, never to the design itself.")
COLUMNS = ("id", "file", "line", "class", "old", "new", "test", "state")

# Test that must catch a fault in each file
TESTS = {
    "rtl/front/cfec_combiner.sv": "combiner_n32",
    "rtl/front/cfec_tracker.sv": "combiner_n32",
    "rtl/front/cfec_aligner.sv": "aligner_n32",
    "rtl/front/cfec_deskew.sv": "deskew_n32",
    "rtl/front/cfec_deskew_lane.sv": "deskew_n32",
    "rtl/front/cfec_deskew_read.sv": "deskew_n32",
    "rtl/front/cfec_deskew_remap.sv": "deskew_n32",
    "rtl/front/cfec_interleaver.sv": "interleaver_n32",
    "rtl/decoder/cfec_bdd_engine.sv": "engine_n32",
    "rtl/decoder/cfec_engine_bank.sv": "engine_bank_n32",
    "rtl/decoder/cfec_window.sv": "window_n32",
    "rtl/decoder/cfec_window_fill.sv": "window_n32",
    "rtl/decoder/cfec_window_drain.sv": "window_n32",
    "rtl/decoder/cfec_window_lookup.sv": "window_n32",
    "rtl/decoder/cfec_window_slot.sv": "window_n32",
    "rtl/decoder/cfec_window_xbar.sv": "window_n32",
    "rtl/decoder/cfec_synd_store.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_synd_store_fill.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_synd_store_decode.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_synd_store_read.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_sched.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_commit_arbiter.sv": "arbiter_n32",
    "rtl/decoder/cfec_decoder.sv": "decoder_errors_n32",
    "rtl/output/cfec_deframer.sv": "output_n32",
    "rtl/output/cfec_output_stage.sv": "output_n32",
    "rtl/control/cfec_regs.sv": "regs",
    "rtl/control/cfec_regs_counter.sv": "regs",
    "rtl/front/cfec_aligner_offset.sv": "aligner_n32",
    "rtl/front/cfec_aligner_shift.sv": "aligner_n32",
    "rtl/front/cfec_interleaver_select.sv": "interleaver_n32",
    "rtl/decoder/cfec_window_flip_row.sv": "window_n32",
    "rtl/decoder/cfec_window_select.sv": "window_n32",
    "rtl/decoder/cfec_synd_store_slot.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_synd_store_entry.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_synd_store_bypass.sv": "decoder_errors_n32",
    "rtl/decoder/cfec_arbiter_budget.sv": "arbiter_budget",
    "rtl/decoder/cfec_arbiter_budget_lane.sv": "arbiter_budget",
    "rtl/decoder/cfec_arbiter_commit_ports.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_flip_decode.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_popcount.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_prefix_count.sv": "arbiter_budget",
    "rtl/decoder/cfec_arbiter_stale_route.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_stale_lanes.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_check_stage.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_budget_stage.sv": "arbiter_n32",
    "rtl/decoder/cfec_arbiter_select_stage.sv": "arbiter_n32",
    "rtl/output/cfec_deframer_shifter.sv": "output_n32",
}

# Units of the design, by file stem
UNITS = {
    "cfec_combiner": "combiner",
    "cfec_tracker": "tracker",
    "cfec_aligner": "aligner",
    "cfec_deskew": "deskew",
    "cfec_deskew_lane": "deskew",
    "cfec_deskew_read": "deskew",
    "cfec_deskew_remap": "deskew",
    "cfec_interleaver": "interleaver",
    "cfec_window": "window",
    "cfec_window_fill": "window",
    "cfec_window_drain": "window",
    "cfec_window_lookup": "window",
    "cfec_window_slot": "window",
    "cfec_window_xbar": "window",
    "cfec_synd_store": "syndrome store",
    "cfec_synd_store_fill": "syndrome store",
    "cfec_synd_store_decode": "syndrome store",
    "cfec_synd_store_read": "syndrome store",
    "cfec_bdd_engine": "engines",
    "cfec_engine_bank": "engines",
    "cfec_sched": "scheduler",
    "cfec_commit_arbiter": "scheduler",
    "cfec_decoder": "scheduler",
    "cfec_deframer": "deframer",
    "cfec_output_stage": "deframer",
    "cfec_regs": "control",
    "cfec_regs_counter": "control",
    "cfec_aligner_offset": "aligner",
    "cfec_aligner_shift": "aligner",
    "cfec_interleaver_select": "interleaver",
    "cfec_window_flip_row": "window",
    "cfec_window_select": "window",
    "cfec_synd_store_slot": "syndrome store",
    "cfec_synd_store_entry": "syndrome store",
    "cfec_synd_store_bypass": "syndrome store",
    "cfec_arbiter_budget": "scheduler",
    "cfec_arbiter_budget_lane": "scheduler",
    "cfec_arbiter_commit_ports": "scheduler",
    "cfec_arbiter_flip_decode": "scheduler",
    "cfec_arbiter_popcount": "scheduler",
    "cfec_arbiter_prefix_count": "scheduler",
    "cfec_arbiter_stale_route": "scheduler",
    "cfec_arbiter_stale_lanes": "scheduler",
    "cfec_arbiter_check_stage": "scheduler",
    "cfec_arbiter_budget_stage": "scheduler",
    "cfec_arbiter_select_stage": "scheduler",
    "cfec_deframer_shifter": "deframer",
}

# The proof harness stands in for units around the store and is no part of the design
HARNESSES = ("rtl/decoder/cfec_proof_top.sv",)

# Name parts that make an assignment or a test control logic
CONTROL_WORDS = (
    "valid", "ready", "enable", "state", "count", "index", "pointer", "address", "flag",
    "start", "last", "first", "lock", "unlock", "busy", "done", "issu", "gate", "held", "hold",
    "advance", "stall", "full", "empty", "clear", "phase", "slot", "select", "apply", "alarm",
    "timer", "pending", "open", "drop", "request", "grant", "active", "wait", "interrupt",
    "irq", "overflow", "sync", "early", "retire", "shift", "position", "psel", "penable",
    "pready", "tlast", "lost", "emit", "tick", "strobe", "run", "fault", "three", "qam",
    "mode", "discontinuity", "erased", "substituted", "flagged", "uncorrectable", "block",
    "stop", "resync", "store", "base", "source", "pick", "fits", "eligible", "admit", "stale",
    "hit", "conflict", "write", "read", "restart", "frame", "found", "condition")

# Name parts that keep an assignment in the datapath whatever else it names
DATA_WORDS = (
    "data", "bits", "syndrome", "soft", "payload", "sum", "total", "value", "word", "sample",
    "amplitude", "threshold", "distance", "error", "variance", "mean", "ewma", "sigma",
    "factor", "reciprocal", "keep", "tdata", "pwdata", "prdata")


def is_control(target):
    parts = re.split(r"[^a-z0-9]+", re.sub(r"\[[^\]]*\]", "", target.lower()))
    if any(part.startswith(word) for part in parts for word in DATA_WORDS):
        return False
    return any(part.startswith(word) for part in parts for word in CONTROL_WORDS)


SKIPPED_LINE = re.compile(
    r"^\s*(`|//|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|localparam\b|"
    r"parameter\b|typedef\b|input\b|output\b|inout\b|module\b|endmodule\b|import\b|"
    r"function\b|endfunction\b|task\b|for\s*\(|while\s*\(|assert\b|assume\b|cover\b|\$|"
    r"\.\w+\s*\(|(\w+::)?\w+_t\b|(\w+::)?\w+_e\b)")
GENERATE_IF = re.compile(r"\bbegin\s*:\s*g_")
CONSTANT_STATEMENT = re.compile(r"^\s*(localparam|parameter)\b|^\s*for\s*\(\s*genvar\b")
FUNCTION_START = re.compile(r"^\s*function\b")
FUNCTION_END = re.compile(r"^\s*endfunction\b")
RESET_CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*(rst_n|presetn)\s*\)")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
ASSIGN_LINE = re.compile(r"^\s*assign\s+([\w.\[\]:+\-*' ]+?)\s*=(?!=)")
NONBLOCKING_LINE = re.compile(r"^\s*([\w.\[\]:+\-*' ]+?)\s*<=")
BLOCKING_LINE = re.compile(r"^\s*([\w.\[\]:+\-*' ]+?)\s*=(?!=)")
CASE_LINE = re.compile(r"^\s*(unique\s+|priority\s+)?case\b")
INT_PARAMETER = re.compile(r"\b(?:localparam|parameter)\s+int\s+(\w+)\s*=")
ONE_BIT = re.compile(r"^\s*(?:output\s+|input\s+)?logic\s+(\w+(?:\s*,\s*\w+)*)\s*[;,)]")
WIDE = re.compile(r"^\s*(?:output\s+|input\s+)?logic\s*\[[^\]]*\]\s*(?:\[[^\]]*\]\s*)*(\w+)")


def git_text(path):
    return subprocess.run(["git", "-C", str(REPO), "show", f"HEAD:{path}"], check=True,
                          capture_output=True, text=True).stdout


def unit_files():
    listed = subprocess.run(["git", "-C", str(REPO), "ls-tree", "-r", "--name-only", "HEAD"],
                            check=True, capture_output=True, text=True).stdout.split()
    return [path for path in listed
            if path.startswith(UNIT_DIRECTORIES) and path.endswith(".sv")
            and path not in PACKAGES and path not in HARNESSES]


def int_parameters(texts):
    names = set()
    for text in texts:
        names.update(INT_PARAMETER.findall(text))
    return names


def one_bit_names(texts):
    single = set()
    wide = set()
    for text in texts:
        for line in text.splitlines():
            match = ONE_BIT.match(line)
            if match:
                single.update(name.strip() for name in match.group(1).split(","))
            match = WIDE.match(line)
            if match:
                wide.add(match.group(1))
    return single - wide


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def depths(code):
    # Square-bracket depth in front of every character, with the width of a
    # cast such as (W + 1)'(x) counted as bracketed too
    result = []
    depth = 0
    for character in code:
        if character == "]":
            depth -= 1
        result.append(depth)
        if character == "[":
            depth += 1
    for match in re.finditer(r"\)'", code):
        level = 0
        for index in range(match.start(), -1, -1):
            level += {")": 1, "(": -1}.get(code[index], 0)
            result[index] += 1
            if level == 0:
                break
    return result


def expression_start(code):
    if IF_LINE.match(code):
        return 0
    for pattern in (ASSIGN_LINE, NONBLOCKING_LINE, BLOCKING_LINE):
        match = pattern.match(code)
        if match:
            return match.end()
    return 0


def first_free(code, pattern, start):
    # First match outside square brackets and at or after start
    level = depths(code)
    for match in re.finditer(pattern, code):
        if match.start() >= start and level[match.start()] == 0:
            return match
    return None


def swap(code, start, pattern, table):
    match = first_free(code, pattern, start)
    if not match:
        return None
    return code[:match.start()] + table[match.group(0)] + code[match.end():]


def op_eq_ne(code, start, context):
    return swap(code, start, r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})


def op_relation(code, start, context):
    return swap(code, start, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])",
                {"<": ">=", ">=": "<", ">": "<=", "<=": ">"})


def op_invert(code, start, context):
    match = IF_LINE.match(code)
    if not match or RESET_CONDITION.match(code):
        return None
    open_index = match.end() - 1
    level = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            level += 1
        elif code[index] == ")":
            level -= 1
            if level == 0:
                condition = code[open_index + 1:index]
                return code[:open_index] + "(!(" + condition + "))" + code[index + 1:]
    return None


def op_logic(code, start, context):
    return swap(code, start, r"&&|\|\|", {"&&": "||", "||": "&&"})


def op_constant(code, start, context):
    names = "|".join(sorted(context["parameters"], key=len, reverse=True)) or "(?!)"
    pattern = (r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)|(?<!['\w.])(\d+)(?!['\w.{])|"
               rf"\b({names})\b(?!\s*['{{(])")
    match = first_free(code, pattern, start)
    if not match:
        return None
    if match.group(1):
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
        value = int(match.group(3).replace("_", ""), base)
        value = value + 1 if value + 1 < 2**width else value - 1
        length = len(match.group(3))
        digits = {2: format(value, f"0{width}b"), 10: str(value),
                  16: format(value, f"0{length}x")}[base]
        text = f"{width}'{match.group(2)}{digits}"
    elif match.group(4):
        text = str(int(match.group(4)) + 1)
    elif code[match.start() - 1:match.start()] == "(" and code[match.end():match.end() + 1] == ")":
        text = f"{match.group(5)} + 1"
    else:
        text = f"({match.group(5)} + 1)"
    return code[:match.start()] + text + code[match.end():]


def op_bit(code, start, context):
    return swap(code, start, r"(?<![&|])(&|\|)(?![&|=])", {"&": "|", "|": "&"})


def op_drop_not(code, start, context):
    match = first_free(code, r"~", start)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def op_negate(code, start, context):
    match = (ASSIGN_LINE.match(code) or NONBLOCKING_LINE.match(code)
             if not IF_LINE.match(code) else None)
    if not match or not code.rstrip().endswith(";"):
        return None
    target = match.group(1).strip()
    name = re.split(r"[.\[]", target.split(".")[-1])[0]
    if "[" in target or name not in context["one_bit"]:
        return None
    right = code[match.end():].rstrip()[:-1].strip()
    if "_e'(" in right:
        return None
    return code[:match.end()] + " !(" + right + ");"


def op_xor(code, start, context):
    return swap(code, start, r"(?<!~)\^(?!~)", {"^": "|"})


def op_add_sub(code, start, context):
    return swap(code, start, r"(?<![+\-])(\+|-)(?![+\-:>])", {"+": "-", "-": "+"})


def op_drop_lnot(code, start, context):
    match = first_free(code, r"!(?!=)(?!\s*(rst_n|presetn)\b)", start)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


OPERATORS = (op_eq_ne, op_relation, op_invert, op_logic, op_constant, op_bit, op_drop_not,
             op_negate, op_xor, op_add_sub, op_drop_lnot)


def statement_open(code):
    stripped = code.strip()
    open_statement = not (stripped.endswith(";") or stripped.endswith("begin")
                          or stripped.endswith("end") or stripped.endswith(":")
                          or re.search(r"\bend\b|\bbegin\b\s*(:\s*\w+)?$", stripped)
                          or re.match(r"end\w+\b", stripped))
    if IF_LINE.match(code) and not stripped.endswith(")") and "begin" not in stripped:
        open_statement = not stripped.endswith(";")
    return open_statement


def statements(text):
    """Yield the (line number, code) pairs of every statement, comments removed."""
    current = []
    for number, line in enumerate(text.splitlines(), 1):
        code, _ = split_comment(line)
        if not code.strip():
            continue
        current.append((number, code))
        if not statement_open(code):
            yield current
            current = []
    if current:
        yield current


def function_name(code):
    flat = code
    while re.search(r"\[[^\[\]]*\]", flat):
        flat = re.sub(r"\[[^\[\]]*\]", " ", flat)
    match = re.search(r"(\w+)\s*\(", flat)
    return match.group(1) if match else None


def constant_lines(text):
    """Line numbers of code that is evaluated at elaboration only."""
    grouped = list(statements(text))

    # Function bodies, from the header to endfunction
    bodies = {}
    header = None
    for statement in grouped:
        number, code = statement[0]
        if header is None and FUNCTION_START.match(code):
            header = (function_name(" ".join(line for _, line in statement)), number)
        elif header is not None and FUNCTION_END.match(code):
            if header[0]:
                bodies[header[0]] = range(header[1], number + 1)
            header = None

    # Functions reached from logic, directly or through other functions
    calls = {name: [] for name in bodies}
    for statement in grouped:
        code = " ".join(line for _, line in statement)
        number = statement[0][0]
        constant = bool(CONSTANT_STATEMENT.match(code) or GENERATE_IF.search(statement[-1][1]))
        caller = next((other for other, lines in bodies.items() if number in lines), None)
        for name in bodies:
            if caller != name and re.search(rf"\b{name}\s*\(", code):
                calls[name].append((constant, caller))
    in_logic = set()
    changed = True
    while changed:
        changed = False
        for name in set(bodies) - in_logic:
            if any(not constant and (caller is None or caller in in_logic)
                   for constant, caller in calls[name]):
                in_logic.add(name)
                changed = True

    lines = set()
    for name in set(bodies) - in_logic:
        lines.update(bodies[name])
    for statement in grouped:
        code = " ".join(line for _, line in statement)
        if CONSTANT_STATEMENT.match(code) or GENERATE_IF.search(statement[-1][1]):
            lines.update(number for number, _ in statement)
    return lines


def candidates(path, text, context):
    """Yield (line number, class, old line, new line) for every line a fault fits."""
    source = text.splitlines()
    constant = constant_lines(text)
    for statement in statements(text):
        first_code = statement[0][1]

        # Statement owner for continuation lines
        if SKIPPED_LINE.match(first_code):
            continue
        if IF_LINE.match(first_code) or CASE_LINE.match(first_code):
            target = "condition"
        else:
            match = (ASSIGN_LINE.match(first_code) or NONBLOCKING_LINE.match(first_code)
                     or BLOCKING_LINE.match(first_code))
            target = match.group(1) if match else ""

        for number, code in statement:
            if number in constant or SKIPPED_LINE.match(code):
                continue
            comment = split_comment(source[number - 1])[1]
            start = expression_start(code)
            for operator in OPERATORS:
                new_code = operator(code, start, context)
                if new_code is not None and new_code != code:
                    yield (number, "control" if is_control(target) else "datapath",
                           source[number - 1].strip(), (new_code + comment).strip())
                    break


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def largest_remainder(weights, total):
    # Ties go to the unit listed first
    size = sum(weights.values())
    if size == 0 or total == 0:
        return {name: 0 for name in weights}
    exact = {name: total * weight / size for name, weight in weights.items()}
    share = {name: int(value) for name, value in exact.items()}
    order = sorted(weights, key=lambda name: share[name] - exact[name])
    for name in order[:total - sum(share.values())]:
        share[name] += 1
    return share


def quotas(pools, control, datapath):
    """Rows per unit and class: every unit gets one, the rest follow pool size."""
    units = sorted({unit for kind in pools for unit in pools[kind]})
    size = {unit: sum(len(pools[kind].get(unit, [])) for kind in pools) for unit in units}
    total = control + datapath
    floor = 1 if total >= len(units) else 0
    extra = largest_remainder(size, total - floor * len(units))
    rows = {unit: floor + extra[unit] for unit in units}

    expected = {unit: rows[unit] * len(pools["control"].get(unit, [])) / size[unit]
                for unit in units}
    control_rows = largest_remainder(expected, control)

    # Keep each class within what the unit has
    for _ in range(total):
        over = [unit for unit in units
                if control_rows[unit] > min(rows[unit], len(pools["control"].get(unit, [])))]
        under = [unit for unit in units
                 if rows[unit] - control_rows[unit] > len(pools["datapath"].get(unit, []))]
        if not over and not under:
            break
        if over:
            spare = [unit for unit in units if control_rows[unit] < min(
                rows[unit], len(pools["control"].get(unit, [])))]
            control_rows[over[0]] -= 1
            control_rows[spare[0]] += 1
        else:
            spare = [unit for unit in units
                     if control_rows[unit] > 0 and rows[unit] - control_rows[unit] < len(
                         pools["datapath"].get(unit, []))]
            control_rows[under[0]] += 1
            control_rows[spare[0]] -= 1
    return {unit: (control_rows[unit], rows[unit] - control_rows[unit]) for unit in units}


def shuffled(items, count):
    if count == 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}"],
                            input="\n".join(items) + "\n", check=True, capture_output=True,
                            text=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--datapath", type=int, required=True)
    parser.add_argument("--list", action="store_true", help="print the pools and draw nothing")
    parser.add_argument("files", nargs="*", help="draw only from these files")
    arguments = parser.parse_args()

    files = arguments.files or unit_files()
    missing = [path for path in files
               if path not in TESTS or pathlib.Path(path).stem not in UNITS]
    if missing:
        sys.exit(f"no unit or test is named for {' '.join(missing)}")

    listed = {line.split("|")[0].strip() for line in git_text("dv/tests.list").splitlines()
              if "|" in line and not line.startswith("#")}
    unknown = sorted({TESTS[path] for path in files} - listed)
    if unknown:
        sys.exit(f"tests not in dv/tests.list: {' '.join(unknown)}")

    package_texts = [git_text(path) for path in PACKAGES]
    interface_texts = [git_text(f"{INTERFACES}/{name.name}")
                       for name in sorted((REPO / INTERFACES).glob("*.sv"))
                       if subprocess.run(["git", "-C", str(REPO), "cat-file", "-e",
                                          f"HEAD:{INTERFACES}/{name.name}"]).returncode == 0]
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}

    found = {}
    pools = {"control": {}, "datapath": {}}
    for path in files:
        text = git_text(path)
        context = {"parameters": int_parameters(package_texts + [text]),
                   "one_bit": one_bit_names([text] + interface_texts)}
        for number, kind, old, new in candidates(path, text, context):
            key = f"{path}:{number}"
            if (path, str(number)) in taken:
                continue
            found[key] = (path, number, kind, old, new)
            pools[kind].setdefault(UNITS[pathlib.Path(path).stem], []).append(key)

    if arguments.list:
        for key, (path, number, kind, old, new) in found.items():
            print(f"{kind:8} {key}\n    {old}\n    {new}")
        for unit, (control, datapath) in quotas(pools, arguments.control,
                                                arguments.datapath).items():
            print(f"{unit:16} control {len(pools['control'].get(unit, [])):4} lines, "
                  f"{control} drawn, datapath {len(pools['datapath'].get(unit, [])):4} lines, "
                  f"{datapath} drawn")
        return 0

    drawn = []
    for unit, counts in quotas(pools, arguments.control, arguments.datapath).items():
        for kind, count in zip(("control", "datapath"), counts):
            drawn.extend(shuffled(pools[kind].get(unit, []), count))

    drawn.sort(key=lambda key: (found[key][0], found[key][1]))
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    if not TABLE.exists():
        TABLE.parent.mkdir(parents=True, exist_ok=True)
        TABLE.write_text(TABLE_NOTE + "\n" + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for key in drawn:
            path, number, kind, old, new = found[key]
            fields = (f"m{next_id:02d}", path, str(number), kind, old, new, TESTS[path], "open")
            table.write("\t".join(fields) + "\n")
            print("\t".join(fields))
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
