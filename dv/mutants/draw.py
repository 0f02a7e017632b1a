#!/usr/bin/env python3
"""Draw RTL lines for mutants and append their rows to the mutant table."""

import argparse
import os
import re
import subprocess
import sys

# Unit, its files and the test-list entry that must catch its mutants. Lines inside the
# synthesis branch of an `ifndef SYNTHESIS ... `else region go to the second entry.
UNITS = {
    "adc_inq": (["rtl/adc_inq.sv"], "tb_inq unit ingress 1 0", None),
    "adc_fifo": (["rtl/adc_fifo.sv"], "tb_inq unit ingress 1 0", None),
    "adc_dsp": (["rtl/adc_dsp.sv", "rtl/adc_dsp_pool.sv"], "tb_dsp unit ingress 1 0", None),
    "adc_rr_arb": (["rtl/adc_rr_arb.sv"], "tb_sem unit ingress 1 0", None),
    "adc_enq": (["rtl/adc_enq.sv"], "tb_enq unit egress 1 0", None),
    "adc_regs": (["rtl/adc_regs.sv"], "tb_regs unit ingress 1 0", None),
    "adc_err": (["rtl/adc_err.sv"], "tb_err unit ingress 1 0", None),
    "adc_err_wdog": (["rtl/adc_err_wdog.sv"], "tb_err unit ingress 1 0", None),
    "adc_err_log": (["rtl/adc_err_log.sv"], "tb_err unit ingress 1 0", None),
    "adc_ram_1r1w": (["rtl/adc_ram_1r1w.sv"], "tb_ram unit ingress 1 0",
                     "tb_ram:ram_macro unit ingress 1 0"),
    "adc_trk": (["rtl/adc_trk.sv", "rtl/adc_trk_qry.sv", "rtl/adc_trk_tab.sv",
                 "rtl/adc_trk_dom.sv", "rtl/adc_trk_dom_look.sv", "rtl/adc_trk_dom_write.sv",
                 "rtl/adc_trk_cmp.sv", "rtl/adc_trk_rel.sv",
                 "rtl/adc_trk_chain.sv",
                 "rtl/adc_trk_commit.sv", "rtl/adc_trk_slot.sv", "rtl/adc_trk_cand.sv", "rtl/adc_trk_pick.sv",
                 "rtl/adc_trk_rtg.sv", "rtl/adc_trk_turn.sv", "rtl/adc_trk_flush.sv"],
                "tb_trk all egress 2 0", None),
    "adc_sem": (["rtl/adc_sem.sv", "rtl/adc_sem_table.sv", "rtl/adc_sem_pick.sv",
                 "rtl/adc_sem_unlink.sv", "rtl/adc_sem_grant.sv", "rtl/adc_sem_log.sv",
                 "rtl/adc_sem_join.sv", "rtl/adc_sem_lookup.sv",
                 "rtl/adc_sem_release.sv"],
                "tb_sem unit ingress 1 0", None),
}

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
HEADER = """\
# Mutant table. Every row is a deliberate bug, planted in a copy of the RTL under the build
# folder to show that the named test catches it. None of them is ever part of the design.
# Rows are appended by dv/mutants/draw.py and never rewritten, and run.py reports a status.
# A row is removed only when its mutant does not build or its line is gone from the RTL.
"""

# Signal name parts that make an assignment control logic
CONTROL_WORDS = {
    "valid", "ready", "enable", "en", "fire", "issue", "accept", "push", "pop", "full", "empty",
    "count", "ptr", "pointer", "cursor", "state", "hold", "open", "credit", "grant", "armed",
    "due", "aged", "hit", "sel", "write", "writes", "capture", "load", "done", "wait", "urgent",
    "avail", "pick", "overflow", "blocked", "irq", "mask", "free", "eligible", "we", "re",
    "tvalid", "tready", "used", "enabled", "room", "left",
}

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|"
    r"module|endmodule|import|package|endpackage|endfunction|\w+_[te])\b")
STRUCTURE = re.compile(r"^(for\b|begin\b|endcase\b|(end\s+)?else\s+begin\b|end\b(?!\s+else\s+if))")
BINARY_LEFT = r"(?:(?<=[a-z0-9_\)\]])|(?<=[a-z0-9_\)\]]\s))"


def constant_left(code, position):
    """True when the operand left of position is an upper-case constant or a number."""
    match = re.search(r"([A-Za-z0-9_']+)\s*$", code[:position])
    return bool(match) and re.fullmatch(r"[A-Z0-9_]+|\d+", match.group(1)) is not None


def sub_first(pattern, replacement, skip=None):
    def apply(code):
        for match in re.finditer(pattern, code):
            if skip and skip(code, match):
                continue
            return code[:match.start()] + replacement + code[match.end():]
        return None
    return apply


def invert_condition(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[match.end():index]
            return f"{match.group(1)}(!({inner})){code[index + 1:]}"
    return None


def nonblocking(code, match):
    before = code[:match.start()]
    return "(" not in before and "=" not in before and "?" not in before


# Fault operators, scanned in this order from a starting point that moves with the row number
OPERATORS = [
    ("== to !=", sub_first(r"==", "!=")),
    ("!= to ==", sub_first(r"!=", "==")),
    ("< to <=", sub_first(r"(?<![<])<(?![<=])", "<=")),
    ("<= to <", sub_first(r"(?<![<])<=", "<", nonblocking)),
    ("> to >=", sub_first(r"(?<![->|=])>(?![>=])", ">=")),
    (">= to >", sub_first(r"(?<![>])>=", ">")),
    ("&& to ||", sub_first(r"&&", "||")),
    ("|| to &&", sub_first(r"\|\|", "&&")),
    ("invert condition", invert_condition),
    ("drop !", sub_first(r"!(?!=)", "")),
    ("+ to -", sub_first(BINARY_LEFT + r"\+(?![+:=])", "-",
                         lambda code, match: constant_left(code, match.start()))),
    ("- to +", sub_first(BINARY_LEFT + r"-(?![-:>=])", "+",
                         lambda code, match: constant_left(code, match.start()))),
    ("bit 0 to 1", sub_first(r"\[0\]", "[1]")),
    ("bit 1 to 0", sub_first(r"\[1\]", "[0]")),
    ("1'b1 to 1'b0", sub_first(r"1'b1", "1'b0")),
    ("1'b0 to 1'b1", sub_first(r"1'b0", "1'b1")),
    ("'0 to '1", sub_first(r"(?<![\w'])'0\b", "'1")),
    ("'1 to '0", sub_first(r"(?<![\w'])'1\b", "'0")),
    ("drop ~", sub_first(r"~", "")),
    ("& to |", sub_first(r"(?<=[\w\)\]]\s)&(?![&=])", "|")),
    ("| to &", sub_first(r"(?<=[\w\)\]]\s)\|(?![|=-])", "&")),
]


def assigned_name(code):
    match = re.match(r"^(?:assign\s+)?([A-Za-z_][\w\.\[\]\+\-*/%:' ]*?)\s*(?:<=|=)(?!=)", code)
    return match.group(1) if match else None


def is_control(statement, function):
    if re.match(r"^((end\s+)?(else\s+)?if|(unique\s+)?case)\b", statement):
        return True
    name = function if statement.startswith("return") else assigned_name(statement)
    if not name:
        return False
    base = re.match(r"\w*", name).group(0)
    parts = [part for part in base.lower().split("_") if part not in ("q", "d", "i", "o")]
    return any(part in CONTROL_WORDS or part.rstrip("s") in CONTROL_WORDS for part in parts)


def candidates(path):
    """Yield (line number, text, class, synthesis branch) for every line of logic."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")

    # Simulation-only regions without a synthesis branch hold checkers, not design
    regions = []
    stack = []
    for number, text in enumerate(lines, 1):
        word = text.strip().split(" ")[0]
        if word in ("`ifdef", "`ifndef"):
            stack.append([number, None, text.strip() == "`ifndef SYNTHESIS"])
        elif word == "`else" and stack:
            stack[-1][1] = number
        elif word == "`endif" and stack:
            start, middle, synthesis = stack.pop()
            if synthesis:
                regions.append((start, middle, number))

    def region_of(number):
        for start, middle, end in regions:
            if start < number < end:
                if middle is None:
                    return "checker"
                return "synthesis" if number > middle else "simulation"
        return "design"

    block = 0
    function = None
    statement = None
    macro_depth = 0
    for number, text in enumerate(lines, 1):
        code = re.sub(r"/\*.*?\*/", "", text.split("//", 1)[0]).strip()
        if macro_depth > 0 or code.startswith("`ADC_"):
            macro_depth += code.count("(") - code.count(")")
            macro_depth = max(macro_depth, 0)
            continue
        if not code or code.startswith("`"):
            continue

        # Procedural blocks and functions
        if function is None and block == 0:
            found = re.match(r"^function\s+(?:automatic\s+)?[\w\[\]:\-\s]*?(\w+)\s*\(", code)
            if found:
                function = found.group(1)
                continue
            if re.match(r"^always", code):
                block = len(re.findall(r"\bbegin\b", code))
                continue
        elif function is not None and code.startswith("endfunction"):
            function = None
            continue
        elif block > 0:
            block += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))

        inside = function is not None or block > 0
        code = re.sub(r"^(default|[A-Z][A-Z0-9_]*)\s*:\s*", "", code)
        if statement is None and (DECLARATION.match(code) or STRUCTURE.match(code)):
            continue

        # Statements, with continuation lines belonging to the statement they continue
        if statement is None:
            starts = (code.startswith("assign ") or
                      (inside and (re.match(r"^((end\s+)?(else\s+)?if|(unique\s+)?case)\s*\(",
                                            code) or code.startswith("return ")
                                   or assigned_name(code))))
            if not starts:
                continue
            statement = code
        where = region_of(number)
        if where != "checker":
            yield number, text.strip(), ("control" if is_control(statement, function)
                                         else "data"), where == "synthesis"
        if code.endswith(";") or code.endswith("begin") or code.endswith(")") and \
                statement.startswith(("if", "else", "end", "unique", "case")):
            statement = None


def mutate(text, start):
    code, marker, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        name, apply = OPERATORS[(start + step) % len(OPERATORS)]
        changed = apply(code)
        if changed is not None and changed != code:
            return name, (changed + marker + comment).strip()
    return None, None


def quotas(sizes, total):
    """Largest-remainder split of total in proportion to sizes."""
    whole = sum(sizes.values())
    exact = {key: total * size / whole for key, size in sizes.items()}
    share = {key: int(value) for key, value in exact.items()}
    for key in sorted(exact, key=lambda k: share[k] - exact[k])[:total - sum(share.values())]:
        share[key] += 1
    return share


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    # Rows already drawn stay as they are
    rows = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#")][1:]
    taken = {(row[2], row[3]) for row in rows}
    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1

    pool = {}
    for unit in args.units:
        for path in UNITS[unit][0]:
            for number, text, kind, synthesis in candidates(path):
                if (path, str(number)) not in taken:
                    pool[f"{path}:{number}"] = (unit, path, number, text, kind, synthesis)
    sizes = {unit: sum(1 for entry in pool.values() if entry[0] == unit) for unit in args.units}
    unit_left = quotas(sizes, args.count)
    class_left = {"control": (args.count + 1) // 2, "data": args.count // 2}

    # One shuffle over the candidate lines of every unit, fixed by the seed
    order = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
        input="\n".join(sorted(pool)) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()

    # Take a line while its unit and class have room and the rest of the draw can still fill
    # every unit with the classes left, so that half the rows end up in control logic
    remaining = {}
    for key in order:
        unit, _, _, text, kind, _ = pool[key]
        if mutate(text, 0)[0] is not None:
            remaining[unit, kind] = remaining.get((unit, kind), 0) + 1

    def feasible():
        low = high = 0
        for unit, left in unit_left.items():
            control = remaining.get((unit, "control"), 0)
            data = remaining.get((unit, "data"), 0)
            if control + data < left:
                return False
            low += max(0, left - data)
            high += min(left, control)
        return low <= class_left["control"] <= high

    new_rows = []
    for key in order:
        unit, path, number, text, kind, synthesis = pool[key]
        operator, changed = mutate(text, next_id + len(new_rows))
        if operator is None:
            continue
        remaining[unit, kind] -= 1
        if unit_left[unit] == 0 or class_left[kind] == 0:
            continue
        unit_left[unit] -= 1
        class_left[kind] -= 1
        if not feasible():
            unit_left[unit] += 1
            class_left[kind] += 1
            continue
        units_test = UNITS[unit][2] if synthesis and UNITS[unit][2] else UNITS[unit][1]
        new_rows.append([f"m{next_id + len(new_rows):02d}", unit, path, str(number), kind, text,
                         changed, units_test, "pending"])
    if len(new_rows) != args.count:
        sys.exit(f"drew {len(new_rows)} of {args.count} rows, quotas left {unit_left} {class_left}")

    new_table = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if new_table:
            handle.write(HEADER + "\t".join(COLUMNS) + "\n")
        handle.write(f"# draw --count {args.count} --seed {args.seed} {' '.join(args.units)}\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


if __name__ == "__main__":
    main()
