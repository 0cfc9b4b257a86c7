#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""

import argparse
import collections
import csv
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "result", "note"]
NOTICE = ("# Deliberate test bugs. Each row is applied to a copy of the committed tree by make mutants "
          "and never to the product, which has no switch for any of them.")
UNITS = ["prg_ingress", "prg_ref", "prg_check", "prg_egress", "prg_oot", "prg_ledger", "prg_rate", "prg_csr",
         "prg_fifo"]
UNIT_TESTS = {"prg_oot": "unit.oot.random_mixed", "prg_ledger": "unit.ledger.random_mixed"}
TOP_TEST = "test_random.random_mixed_traffic"

# Later draws aim at the control logic that random traffic reaches least. Each unit gets a fixed
# count, drawn only from lines under the named section comments ("*" takes the whole unit).
FOCUS = {
    2: {
        "prg_ledger": (5, ["LEDGER READ", "STAGE 6 FORWARDING", "STAGE 7 FORWARDING", "HISTORY", "WRITE PORT"]),
        "prg_oot": (5, ["STAGE 4 READ", "STAGE 5 ROW", "FORWARD MATCHES", "FORWARD MUX", "HISTORY SHIFT"]),
        "prg_ingress": (3, ["REPORT QUEUE", "SLOT MERGE"]),
        "prg_fifo": (2, ["*"]),
        "prg_ref": (4, ["PORT USE", "BANK SAMPLE", "COMMIT AND REFRESH", "INSTRUMENT LIMIT BANKS",
                        "ACCOUNT LIMIT BANKS"]),
        "prg_rate": (3, ["TIME BASE", "BUCKET READ AT STAGE 4", "REFILL CLAMP AT STAGE 6", "COMMIT AT STAGE 7"]),
        "prg_check": (2, ["KILL", "STAGE 7 VERDICT"]),
        "prg_csr": (6, ["WRITE CHANNEL", "WRITE DECODE", "WRITE RESPONSE", "COMMAND PULSES"]),
    },
}
# The frame builder's checksum, host and output stages are files of one unit with one bench, so they
# draw with prg_oe_txframe from one pool and share its quota.
OE_UNITS = {
    "prg_oe_txin": ["prg_oe_txin"],
    "prg_oe_txbuf": ["prg_oe_txbuf", "prg_oe_txbuf_walk"],
    "prg_oe_sched": ["prg_oe_sched"],
    "prg_oe_txframe": ["prg_oe_txframe", "prg_oe_txframe_csum", "prg_oe_txframe_host", "prg_oe_txframe_out"],
    "prg_oe_rxparse": ["prg_oe_rxparse"],
    "prg_oe_rxfifo": ["prg_oe_rxfifo"],
    "prg_oe_rxout": ["prg_oe_rxout"],
    "prg_oe_conn": ["prg_oe_conn", "prg_oe_conn_timer"],
    "prg_oe_csr": ["prg_oe_csr", "prg_oe_csr_counters"],
}
OE_UNIT_TESTS = {
    "prg_oe_txbuf": "oe_unit.txbuf",
    "prg_oe_sched": "oe_unit.connsched",
    "prg_oe_txframe": "oe_unit.txframe",
    "prg_oe_rxparse": "oe_unit.rxpath",
    "prg_oe_rxfifo": "oe_unit.rxpath",
    "prg_oe_rxout": "oe_unit.rxpath",
    "prg_oe_conn": "oe_unit.connsched",
}
OE_TOP_TEST = "oe.test_traffic.mixed_traffic@small"

# Engine names whose last word marks state, a pointer, a count or a frame event
OE_CONTROL_WORDS = set("state ptr count words end start grant discard dropped complete active due void emit wait flush "
                       "open opening aborted restored release late closed forced irq gnt urgent fetch deliver "
                       "accepted ok".split())

Block = collections.namedtuple("Block", "table prefix file_list top units unit_tests top_test focus control_words")
BLOCKS = {
    "gate": Block(HERE / "mutants.tsv", "M", "rtl/prg.f", "prg_top", {unit: [unit] for unit in UNITS}, UNIT_TESTS,
                  TOP_TEST, FOCUS, set()),
    "oe": Block(HERE / "oe_mutants.tsv", "OE", "rtl/prg_oe.f", "prg_oe_top", OE_UNITS, OE_UNIT_TESTS, OE_TOP_TEST,
                {}, OE_CONTROL_WORDS),
}

SECTION = re.compile(r"^\s*// ([A-Z][A-Z0-9 ,-]*)$")

# Names whose last word marks a flag, a handshake or a select rather than data
CONTROL_WORDS = set("valid ready first last pass empty full busy done pending hit kill bank enable write read advance "
                    "accept push pop install issue bypass take lookup sweep slot refused mapped wanted load rollover "
                    "fail kind match collision shifted exceeded moves changes select marks seen halt collar blocked "
                    "saturated clipped".split())
ENUM_MEMBERS = {"kind", "report_type", "reason"}
SIBLINGS = [("buy", "sell"), ("long", "short"), ("fwd", "rej"), ("low", "high"), ("first", "last"),
            ("read", "write"), ("ACCOUNT", "GLOBAL"), ("account", "global"), ("hl", "lh")]

IDENT = r"[A-Za-z_]\w*"
OPERAND = rf"!?{IDENT}(?:\[[^\]]*\])*(?:\.{IDENT})*"
DECLARATION = re.compile(rf"^(?:localparam|parameter|typedef|function|import|module|genvar|input|output"
                         rf"|return\s+{IDENT};)"
                         rf"|^{IDENT}(?:::{IDENT})?(?:\s+signed)?\s*(?:\[[^\]]*\]\s*)*{IDENT}\s*(?:\[[^\]]*\]\s*)*;")
# Loop headers are left out because their bounds are array sizes, and an extra pass only
# touches elements past the end, which the language ignores.
STRUCTURE = re.compile(r"^(?:end(?: else)?(?: begin)?(?:\s*:\s*\w+)?|begin\b.*|endcase|endfunction|endmodule"
                       r"|always_ff\b.*|always_comb\b.*|case\s*\(.*"
                       rf"|if \(!i_rst_n\) begin|for\b.*|{IDENT}\s*#\(|\)\s*{IDENT}\s*\(|\..*|[(){{}};,\s]*"
                       rf"|{IDENT}(?:,\s*{IDENT})*,?(?::\s*begin)?|{OPERAND},?)$")
ASSIGN = re.compile(rf"^((?:assign\s+)?{IDENT}(?:\[[^\]]*\]|\.{IDENT})*\s*)(<=|=)(\s*)(.*)$")


def logic_lines(text):
    """Line number and code of every line of logic outside the port list and the assertions."""
    lines = []
    in_header = in_assertions = in_typedef = False
    for number, raw in enumerate(text.splitlines(), 1):
        code = raw.split("//")[0].strip()
        if code.startswith("module "):
            in_header = True
        elif in_header:
            in_header = code != ");"
        elif code.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        elif in_assertions:
            in_assertions = not code.startswith("`endif")
        elif code.startswith("typedef") and code.endswith("{"):
            in_typedef = True
        elif in_typedef:
            in_typedef = not code.startswith("}")
        elif code and not code.startswith(("/*", "`")) and "unused" not in code and not DECLARATION.match(code) \
                and not STRUCTURE.match(code):
            lines.append((number, code))
    return lines


def sections(text):
    """Section comment above each line, by line number."""
    found = {}
    current = ""
    for number, raw in enumerate(text.splitlines(), 1):
        match = SECTION.match(raw)
        if match:
            current = match.group(1)
        found[number] = current
    return found


def split(code):
    """Split a line into a fixed prefix, the expression that operators may change, and a fixed suffix."""
    match = re.match(r"^((?:end else )?if \()(.*)(\)\s*begin)$", code)
    if match:
        return match.groups(), "condition"
    match = re.match(rf"^({IDENT}(?:,\s*{IDENT})*:\s*|return\s+)?(.*?)(;?)$", code)
    head, body, tail = match.groups()
    assign = ASSIGN.match(body)
    if assign:
        return (f"{head or ''}{''.join(assign.groups()[:3])}", assign.group(4), tail), "assignment"
    if head and head.startswith("return"):
        return (head, body, tail), "assignment"
    return ("", code, ""), "expression"


def target(prefix):
    """Names of the assigned variable, base first, without indices or a case label."""
    lhs = re.sub(r"\[[^\]]*\]", "", prefix).split(":")[-1]
    return [name for name in re.findall(IDENT, lhs) if name not in ("assign", "return")]


def is_control(prefix, body, form, extra_words=frozenset()):
    if form == "condition" or re.search(r"&&|\|\||[=!]=|(?<![<>])[<>](?![<>])|\?|^!|\(!", body):
        return True
    names = target(prefix)
    if not names:
        return False
    name = names[-1] if names[-1] not in ENUM_MEMBERS else names[0]
    word = re.sub(r"(_s\d)?(_r|_nxt)?$", "", name).split("_")[-1]
    return any(word.endswith(control) for control in CONTROL_WORDS | extra_words)


def outside_casts(body, position):
    """True when the character at position is not inside a width cast or a bit range."""
    before = body[:position]
    if before.count("[") > before.count("]"):
        return False
    return not re.match(r"^[^()]*\)'", body[position:])


def operators(code, text):
    """Every listed fault that applies to the line, as (operator, new line)."""
    (prefix, body, suffix), form = split(code)
    names = target(prefix)
    enum_target = form == "assignment" and names and (
        names[-1] in ENUM_MEMBERS or re.search(rf"\b\w+_e\s+{names[0]}\b", text))
    balanced = all(body.count(a) == body.count(b) for a, b in ("()", "{}", "[]"))
    found = []

    def add(name, new_body):
        if new_body != body:
            found.append((name, f"{prefix}{new_body}{suffix}"))

    boolean = re.search(r"&&|\|\||[=!]=|(?<![<>])[<>](?![<>])|^!", body)
    if form == "condition" or (form == "assignment" and boolean and suffix == ";"):
        add("invert", f"!({body})")
    match = re.search(r"&&|\|\|", body)
    if match:
        add("and_or", body[:match.start()] + ("||" if match.group() == "&&" else "&&") + body[match.end():])
    match = re.search(r"==|!=", body)
    if match:
        add("eq_ne", body[:match.start()] + ("!=" if match.group() == "==" else "==") + body[match.end():])
    match = re.search(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", body)
    if match:
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        add("relation", body[:match.start()] + swapped + body[match.end():])
    for match in re.finditer(r" ([+-]) ", body):
        if outside_casts(body, match.start()):
            add("add_sub", body[:match.start()] + (" - " if match.group(1) == "+" else " + ") + body[match.end():])
            break
    match = re.search(rf"\s*(?:&&|\|\|)\s*{OPERAND}(?=\s*(?:&&|\|\||\)|$))", body)
    if match:
        add("drop_term", body[:match.start()] + body[match.end():])
    if form == "assignment" and balanced and not enum_target and not re.fullmatch(r"[A-Z_][A-Z0-9_]*", body):
        zero = re.fullmatch(r"'0|1'b0|\d*'[bdh]0+", body)
        add("constant", "'1" if zero else "1'b0" if body == "1'b1" else "'0")
    elif re.search(r"\b1'b[01]\b", body):
        add("constant", re.sub(r"\b1'b([01])\b", lambda m: "1'b" + str(1 - int(m.group(1))), body, count=1))
    match = re.search(rf"(?<=\w)\[(\d+|[A-Z][A-Z0-9_]*)\]", body)
    if match:
        index = match.group(1)
        shifted = (str(int(index) - 1) if int(index) else "1") if index.isdigit() else f"{index} - 1"
        add("off_by_one", f"{body[:match.start(1)]}{shifted}{body[match.end(1):]}")
    known = set(re.findall(IDENT, text))
    for match in re.finditer(IDENT, body):
        name = match.group()
        options = [re.sub(rf"(?<![A-Za-z])s{d}(?![0-9])", f"s{d + step}", name, count=1)
                   for d in map(int, re.findall(r"(?<![A-Za-z])s(\d)(?![0-9])", name)) for step in (1, -1)]
        for first, second in SIBLINGS:
            for old, new in ((first, second), (second, first)):
                if re.search(rf"(?<![a-zA-Z]){old}(?![a-zA-Z])", name):
                    options.append(re.sub(rf"(?<![a-zA-Z]){old}(?![a-zA-Z])", new, name, count=1))
        options = [option for option in options if option != name and option in known]
        if options:
            add("swap", body[:match.start()] + options[0] + body[match.end():])
            break
    # A constant wipes out the whole expression, so it is kept for lines that no finer fault fits
    if len(found) > 1:
        found = [fault for fault in found if fault[0] != "constant"]
    return found


def seeded(path, seed):
    """Write a fixed stream of bytes for shuf --random-source."""
    with open(path, "wb") as stream:
        for block in range(8192):
            stream.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
    return path


def shuffled(items, seed, work):
    source = seeded(work / "random", seed)
    listing = work / "items"
    listing.write_text("".join(f"{item}\n" for item in items))
    order = subprocess.run(["shuf", f"--random-source={source}", str(listing)], check=True, capture_output=True,
                           text=True).stdout.split()
    return order


def builds(path, new_text, work, block):
    """Lint the whole block with one mutated file, as the test builds would see it."""
    tree = work / "tree"
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(work / "rtl", tree / "rtl")
    (tree / path).write_text(new_text)
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl", "-f",
                             block.file_list, "--top-module", block.top], cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def quotas(sizes, count):
    """Largest-remainder share of count by unit size."""
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda u: share[u] - exact[u])[:count - sum(share.values())]:
        share[unit] += 1
    return share


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", default="gate", choices=sorted(BLOCKS), help="block whose table is drawn")
    parser.add_argument("--count", type=int, default=30, help="rows to add, in a draw that has no FOCUS entry")
    parser.add_argument("--round", type=int, default=1, help="draw number, part of the random seed")
    parser.add_argument("--units", default="", help="units to draw from (default all units of the block)")
    args = parser.parse_args()
    block = BLOCKS[args.block]

    rows = []
    if block.table.exists():
        rows = list(csv.DictReader((line for line in block.table.read_text().splitlines()
                                    if not line.startswith("#")), delimiter="\t"))
    if args.round == 1 and rows:
        sys.exit("the first draw is already in the table; a later draw needs --round")
    taken = {(row["file"], row["old"]) for row in rows}

    work = Path(tempfile.mkdtemp(prefix="prg_draw_"))
    subprocess.run(f"git -C {ROOT} archive HEAD rtl | tar -x -C {work}", shell=True, check=True)
    units = args.units.split(",") if args.units else list(block.units)
    files = {unit: [f"rtl/{name}.sv" for name in block.units[unit]] for unit in units}
    texts = {path: (work / path).read_text() for unit in units for path in files[unit]}

    # A unit of one file lists its lines by number, a unit of several by file and number
    def item(unit, path, number):
        return str(number) if len(files[unit]) == 1 else f"{Path(path).stem}:{number}"

    candidates = {unit: {item(unit, path, number): (path, number, code) for path in files[unit]
                         for number, code in logic_lines(texts[path])} for unit in units}
    wanted = {}
    focus = block.focus.get(args.round)
    if focus:
        # A focused draw takes its counts and sections from FOCUS and does not split by kind
        for unit in units:
            count, names = focus.get(unit, (0, []))
            above = {path: sections(texts[path]) for path in files[unit]}
            candidates[unit] = {key: (path, number, code) for key, (path, number, code) in candidates[unit].items()
                                if "*" in names or above[path][number] in names}
            wanted[(unit, "any")] = count
    else:
        share = quotas({unit: len(lines) for unit, lines in candidates.items()}, args.count)

        # Each unit splits its share evenly, and odd shares alternate so the whole draw is half control
        extra_kind = "control"
        for unit in sorted(units, key=lambda u: -share[u]):
            half = share[unit] // 2
            wanted[(unit, "control")] = wanted[(unit, "data")] = half
            if share[unit] % 2:
                wanted[(unit, extra_kind)] += 1
                extra_kind = "data" if extra_kind == "control" else "control"

    def label(code):
        (prefix, body, _), form = split(code)
        return "control" if is_control(prefix, body, form, block.control_words) else "data"

    drawn = []
    for unit in units:
        for kind in ("any",) if focus else ("control", "data"):
            pool = [key for key, (path, _, code) in candidates[unit].items()
                    if (path, code) not in taken and kind in ("any", label(code))]
            need = wanted[(unit, kind)]
            for key in shuffled(pool, f"albany-ptr/{args.round}/{unit}/{kind}", work):
                if need == 0:
                    break
                path, number, code = candidates[unit][key]
                faults = dict(operators(code, texts[path]))
                if not faults:
                    continue
                name = shuffled(sorted(faults), f"albany-ptr/{args.round}/{path}:{number}", work)[0]
                source = texts[path].splitlines(keepends=True)
                source[number - 1] = source[number - 1].replace(code, faults[name], 1)
                if not builds(path, "".join(source), work, block):
                    print(f"{path}:{number} {name} does not build, skipped")
                    continue
                # The kind written here is a guess from the line's form and names, and is corrected in
                # the table after reading the line
                drawn.append((path, number, label(code), code, faults[name],
                              block.unit_tests.get(unit, block.top_test)))
                need -= 1
            if need:
                print(f"{unit}: only {wanted[(unit, kind)] - need} {kind} lines could be drawn")
    shutil.rmtree(work)

    # Numbers go on from the highest in the table, because a row whose line is gone leaves it
    first = max((int(re.sub(r"\D", "", row["id"])) for row in rows), default=0) + 1
    for offset, (path, number, kind, old, new, test) in enumerate(drawn):
        rows.append(dict(zip(COLUMNS, [f"{block.prefix}{first + offset:02d}", path, str(number), kind, old, new,
                                       test, "", ""])))
    with block.table.open("w", newline="") as table:
        table.write(NOTICE + "\n")
        writer = csv.DictWriter(table, COLUMNS, delimiter="\t", lineterminator="\n", quoting=csv.QUOTE_NONE,
                                escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")
    print("lines of logic: " + ", ".join(f"{unit} {len(candidates[unit])}" for unit in units))

if __name__ == "__main__":
    main()
