#!/usr/bin/env python3
"""Draws mutant lines from the unit RTL with shuf and appends them to mutants.tsv."""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["cfg", "rsmp", "cpc", "acq", "fft", "plt", "trk", "che", "eqz", "sbm", "out"]

# Generated tables and top-level wiring have no unit test of their own
SKIP_FILES = {"rtl/fft/erd_fft_twiddle_rom.sv", "rtl/top/erd_est.sv"}

UNIT_TEST = {
    "cfg": "cfg_unit",
    "rsmp": "rsmp_w13",
    "cpc": "cpc_2k_g8",
    "acq": "acq_2k_g16_breaks",
    "fft": "fft_mixed",
    "plt": "plt_pass1",
    "trk": "trk_track",
    "che": "che_unit_2k",
    "eqz": "eqz_unit",
    "sbm": "sbm_unit",
    "out": "out_unit",
}
FILE_TEST = {
    "rtl/rsmp/erd_rsmp_slip.sv": "rsmp_slip",
    "rtl/rsmp/erd_rsmp_rot.sv": "rsmp_derot",
}

HEADER = ("# Deliberate test bugs for mutation testing. Each row is a one-line fault that run.sh "
          "applies to a copy of rtl/, never to the product.")
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "operator"]

CONTROL_WORDS = set("""
    state step count cnt valid ready en enable start done busy req ack last first flag lock pend
    pending hold flush clear ptr addr address idx index slot push pop full empty release overrun
    drop gap timer wait kind commit irq error err active sel select bank epoch we go run owner
    cycle stage pass due write read wr rd hit issue advance load status mark pos position
    """.split())

DATA_NAMES = re.compile(r"data|metric|sum|prod|acc|_re\d*(_r)?\b|_im\d*(_r)?\b|mant|power|energy")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|input|output|inout|parameter|localparam|typedef|"
    r"import|module|endmodule|function|endfunction|task|endtask|package|endpackage|`include|"
    r"`define|always_ff|always_comb|always_latch|initial|generate|endgenerate|for\b|end|"
    r"begin|default|else\s+begin|else$|\)|assert|assume|cover|property)")
TYPED_DECL = re.compile(r"^\w+(::\w+)?(\s+signed)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*"
                        r"(\s*,\s*\w+)*\s*;$")
INSTANCE = re.compile(r"^(\.\w+\s*\(|\w+\s*#\s*\(|\)\s*\w+\s*\(|\w+\s+u_\w+\s*\()")


def strip_comment(text):
    return re.sub(r"//.*", "", text).rstrip()


def candidate_lines(path):
    """Yields (line number, text) of lines that hold logic."""
    lines = open(path).read().split("\n")
    in_ports = False
    depth_off = 0
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw).strip()
        if re.match(r"`(ifndef|ifdef)\s+SYNTHESIS", code) or (depth_off and
                                                             re.match(r"`(ifdef|ifndef)", code)):
            depth_off += 1
            continue
        if depth_off:
            if code.startswith("`endif"):
                depth_off -= 1
            continue
        if code.startswith("module"):
            in_ports = True
        if in_ports:
            if code.endswith(");"):
                in_ports = False
            continue
        if not code or code.startswith("`"):
            continue
        if DECLARATION.match(code) and not re.match(r"end\s+else\s+if\b", code):
            continue
        if TYPED_DECL.match(code) or INSTANCE.match(code):
            continue
        if re.search(r"\$(error|fatal|display|info|warning|clog2)|begin\s*:\s*g_|unused", code):
            continue
        if "(" in code and code.count("(") != code.count(")"):
            continue
        yield number, raw


def control_name(name):
    return bool(CONTROL_WORDS & set(re.split(r"[_\W\d]+", name.lower())))


def classify(code):
    """Control for conditions and control registers, datapath for the rest."""
    code = code.strip()
    if re.match(r"(end\s+)?(else\s+)?if\s*\(|(unique\s+)?case\s*\(", code):
        return "control"
    match = re.match(r"(assign\s+)?([\w\.\[\]:']+)\s*(<=|=)(?!=)", code)
    if match and control_name(match.group(2)) and not DATA_NAMES.search(match.group(2)) \
            and "*" not in code:
        return "control"
    if match and re.search(r"&&|\|\||==|!=|[^<>]<[^<=]|[^<>=-]>[^>=]|[<>]=", code[match.end():]):
        return "control"
    if not match and any(control_name(word) for word in re.findall(r"\w+", code)):
        return "control"
    return "datapath"


def split_assignment(code):
    """Returns the offset where the right-hand side starts, or 0 for no assignment."""
    match = re.match(r"\s*(assign\s+)?[\w\.\[\]:'\s]+?\s*(<=|=)(?!=)", code)
    if match and not re.match(r"\s*(if|case|unique|else|for)\b", code):
        return match.end()
    match = re.match(r"\s*\w+\s*:\s*(return\s+)?", code)
    if match and not re.match(r"\s*(if|else|for)\b", code):
        return match.end()
    return 0


def outside_brackets(code, start):
    """Marks the characters of code that lie outside [] selects."""
    depth = 0
    marks = []
    for position, char in enumerate(code):
        if char == "[":
            depth += 1
        marks.append(depth == 0 and position >= start)
        if char == "]":
            depth -= 1
    return marks


def find_all(pattern, code, start):
    marks = outside_brackets(code, start)
    return [m for m in re.finditer(pattern, code) if marks[m.start()]]


def matching_paren(code, open_at):
    depth = 0
    for position in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return position
    return -1


def op_eq_ne(code, start):
    return [(m.start(), m.end(), "!=" if m.group() == "==" else "==")
            for m in find_all(r"(?<![=!<>])(==|!=)(?!=)", code, start)]


def op_relational(code, start):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return [(m.start(), m.end(), swap[m.group()])
            for m in find_all(r"(?<![<>=\-|])(<=|>=|<|>)(?![<>=])", code, start)]


def op_add_sub(code, start):
    found = []
    for m in find_all(r"(?<=[\w\)\]'])\s*([+\-])(?![+\-:=>])", code, start):
        sign = m.group(1)
        found.append((m.start(1), m.end(1), "-" if sign == "+" else "+"))
    return found


def op_logic(code, start):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return [(m.start(), m.end(), swap[m.group()])
            for m in find_all(r"(?<=[\w\)\]'\s])(&&|\|\||&|\|)(?![&|\-=])", code, start)
            if re.search(r"[\w\)\]']\s*$", code[:m.start()])]


def op_invert_condition(code, start):
    match = re.match(r"\s*((end\s+)?(else\s+)?if\s*)\(", code)
    if not match:
        return []
    open_at = match.end() - 1
    close_at = matching_paren(code, open_at)
    if close_at < 0:
        return []
    inner = code[open_at + 1:close_at]
    return [(open_at, close_at + 1, f"(!({inner}))")]


def op_constant(code, start):
    found = []
    for m in find_all(r"(?<![\w'$])(\d+)?'(s?)([bdh])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)\b(?!')",
                      code, start):
        if m.group(5) is not None:
            value = int(m.group(5))
            found.append((m.start(), m.end(), str(value + 1)))
            continue
        width, signed, base, digits = m.group(1), m.group(2), m.group(3), m.group(4)
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
        bits = int(width) if width else 32
        value = (value + 1) % (1 << bits) if value + 1 < (1 << bits) else value - 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "X")}[base]
        found.append((m.start(), m.end(), f"{width or ''}'{signed}{base}{text}"))
    for m in find_all(r"(?<![\w\d])'([01])\b", code, start):
        found.append((m.start(), m.end(), "'1" if m.group(1) == "0" else "'0"))
    return found


OPERAND = r"[\w\.]+(\[[^\]]*\])*|\d*'[sbdh]*[0-9a-fA-F_]+|'[01]"


def op_ternary(code, start):
    match = re.search(rf"\?\s*({OPERAND})\s*:\s*({OPERAND})\s*(?=[;\),}}])", code[start:])
    if not match:
        return []
    first, second = match.group(1), match.group(3)
    begin = start + match.start()
    end = start + match.end()
    return [(begin, end, f"? {second} : {first}")]


def op_drop_not(code, start):
    return [(m.start(), m.end(), "") for m in find_all(r"[!~](?=[\w\(])", code, start)]


def op_stuck(code, start):
    if not start or not code.rstrip().endswith(";"):
        return []
    end = len(code.rstrip()) - 1
    if code[start:end].strip() in ("'0", "'1", "1'b0", "1'b1"):
        return []
    return [(start, end, "'0" if code[start - 1].isspace() else " '0")]


def op_shift(code, start):
    swap = {">>>": ">>", ">>": ">>>", "<<<": "<<", "<<": ">>"}
    return [(m.start(), m.end(), swap[m.group()])
            for m in find_all(r"(>>>|<<<|>>|<<)(?!=)", code, start)]


# Fixed operator list, in the order used to step past a fault that does not build
OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("relational", op_relational),
    ("add_sub", op_add_sub),
    ("and_or", op_logic),
    ("invert_condition", op_invert_condition),
    ("constant_off_by_one", op_constant),
    ("swap_ternary", op_ternary),
    ("drop_not", op_drop_not),
    ("stuck_at_zero", op_stuck),
    ("shift", op_shift),
]


def faults(raw):
    """Single faults on a line, as (operator, every new text it gives)."""
    comment_at = raw.find("//")
    code = raw if comment_at < 0 else raw[:comment_at]
    tail = "" if comment_at < 0 else raw[comment_at:]
    start = split_assignment(code)
    result = []
    for name, operator in OPERATORS:
        options = [code[:begin] + text + code[end:] + tail
                   for begin, end, text in operator(code, start)]
        options = [new for new in options if new != raw]
        if options:
            result.append((name, options))
    return result


def digest(*parts):
    return int(hashlib.sha256("\0".join(map(str, parts)).encode()).hexdigest(), 16)


def builds(root, unit, path, number, new):
    """Lints the unit with the fault in a scratch copy, so a fault that does not build is
    stepped over before it reaches the table. Acq needs the correlator, so the whole design
    is read."""
    files = []
    for name in open(os.path.join(root, "rtl/erd_top.f")).read().split() + \
            open(os.path.join(root, f"rtl/{unit}/files.f")).read().split():
        if name not in files:
            files.append(name)
    with tempfile.TemporaryDirectory() as scratch:
        paths = []
        for name in files:
            text = open(os.path.join(root, name)).read()
            if name == path:
                lines = text.split("\n")
                lines[number - 1] = new
                text = "\n".join(lines)
            target = os.path.join(scratch, os.path.basename(name))
            open(target, "w").write(text)
            paths.append(target)
        command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--top-module", f"erd_{unit}"] + paths
        return subprocess.run(command, capture_output=True).returncode == 0


def shuffled(items, seed, scratch):
    source = os.path.join(scratch, "random_source")
    with open(source, "wb") as handle:
        handle.write(hashlib.shake_256(seed.encode()).digest(1 << 20))
    output = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True).stdout
    return output.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    # Rows already drawn stay as they are
    rows = []
    if os.path.exists(args.table):
        rows = [line.split("\t") for line in open(args.table).read().split("\n")
                if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[1], row[2]) for row in rows}
    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1

    # Candidate lines by class, as unit:file:line
    pool = {"control": [], "datapath": []}
    text = {}
    for unit in UNITS:
        for path in open(os.path.join(args.root, f"rtl/{unit}/files.f")).read().split():
            if path in SKIP_FILES:
                continue
            for number, raw in candidate_lines(os.path.join(args.root, path)):
                if (path, str(number)) in taken or not faults(raw):
                    continue
                pool[classify(strip_comment(raw))].append(f"{unit}:{path}:{number}")
                text[(path, number)] = raw

    drawn = []
    with tempfile.TemporaryDirectory() as scratch:
        for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
            order = shuffled(pool[kind], f"{args.seed}/{kind}", scratch)

            # Round robin over units in drawn order, so every unit gets its share
            per_unit = {}
            picked = []
            while len(picked) < wanted and order:
                limit = min(per_unit.get(entry.split(":")[0], 0) for entry in order)
                rest = []
                for entry in order:
                    unit, path, number = entry.split(":")
                    if len(picked) == wanted or per_unit.get(unit, 0) > limit:
                        rest.append(entry)
                        continue
                    # Operator first, then the place on the line
                    raw = text[(path, int(number))]
                    options = faults(raw)
                    first = digest(args.seed, path, number) % len(options)
                    for step in range(len(options)):
                        name, places = options[(first + step) % len(options)]
                        new = places[digest(args.seed, path, number, name) % len(places)]
                        if builds(args.root, unit, path, int(number), new):
                            picked.append((unit, path, int(number), raw, new, kind, name))
                            per_unit[unit] = per_unit.get(unit, 0) + 1
                            break
                if rest == order:
                    break
                order = rest
            drawn += picked
            if len(picked) < wanted:
                print(f"only {len(picked)} {kind} lines could be drawn", file=sys.stderr)

    with open(args.table, "a" if rows else "w") as table:
        if not rows:
            table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for unit, path, number, raw, new, kind, name in drawn:
            test = FILE_TEST.get(path, UNIT_TEST[unit])
            table.write("\t".join([f"m{next_id:02d}", path, str(number), raw, new, kind, test,
                                   name]) + "\n")
            next_id += 1
    print(f"{len(drawn)} rows added to {args.table}")


if __name__ == "__main__":
    main()
