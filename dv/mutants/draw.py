#!/usr/bin/env python3
"""Draw one unit's share of mutants and append it to the mutant table."""

import argparse
import dataclasses
import fnmatch
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "table.tsv"
OPERATORS = HERE / "operators.txt"
RANDOM_SOURCE = HERE / "random_source.bin"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "operator", "test"]

# Each shuf call reads its own slice of the random source, so a draw never
# depends on how many bytes an earlier call used.
SLICE_BYTES = 1024
LINE_SLICES = 0
OPERATOR_SLICES = 64


@dataclasses.dataclass
class Unit:
    files: list
    share: int
    control: int
    tests: dict
    exclude: list = dataclasses.field(default_factory=list)


# The first 30 mutants go 4 each to the sequencer, DMA and matcher, 3 each to the ALU
# and the communicator table and 2 to every other unit, 15 of them on control lines.
# The FP8 widening and narrowing units came later and take 4 each, half on control lines.
# The DMA pattern leaves them out, so a DMA refill never lands in them. The DMA engine's four
# FP8 wrappers came after that and take 3 each, 2 on control lines, and the DMA unit excludes
# them for the same reason.
UNITS = {
    "sq": Unit(["rtl/sq/*.sv"], 2, 1, {"": "unit/sq/tb_sq/1"}),
    "cq": Unit(["rtl/cq/*.sv"], 2, 1, {"": "unit/cq/tb_cq/1"}),
    "comm": Unit(["rtl/comm/*.sv"], 3, 2, {"": "unit/comm/tb_comm/1"}),
    "seq": Unit(["rtl/seq/*.sv"], 4, 2, {"": "unit/seq/tb_seq/1"}),
    "dma": Unit(["rtl/dma/erm_dma*.sv"], 4, 2, {"": "unit/dma/tb_dma/1"},
                exclude=["rtl/dma/erm_dma_fp8_*.sv"]),
    "scratch": Unit(["rtl/scratch/*.sv"], 2, 1, {
        "erm_combine": "unit/scratch/tb_combine/1",
        "": "unit/scratch/tb_scratch/1"}),
    "uxp": Unit(["rtl/uxp/*.sv"], 4, 2, {"": "unit/uxp/tb_uxp/1"}),
    "alu": Unit(["rtl/alu/*.sv"], 3, 1, {"": "unit/alu/tb_alu/1"}),
    "pkt_tx": Unit(["rtl/pkt/erm_pkt_tx*.sv"], 2, 1, {"": "unit/pkt/tb_pkt_tx/1"}),
    "pkt_rx": Unit(["rtl/pkt/erm_pkt_rx*.sv"], 2, 1, {"": "unit/pkt/tb_pkt_rx/1"}),
    "regs": Unit(["rtl/regs/*.sv"], 2, 1, {
        "erm_counters": "unit/regs/tb_counters/1",
        "erm_watchdog": "unit/regs/tb_watchdog/1",
        "": "unit/regs/tb_regs/1"}),
    "fp8_widen": Unit(["rtl/dma/erm_fp8_widen.sv"], 4, 2, {"": "unit/fp8/tb_fp8_widen/2/ERM_BUILD_AI"}),
    "fp8_narrow": Unit(["rtl/dma/erm_fp8_narrow.sv"], 4, 2, {"": "unit/fp8/tb_fp8_narrow/2/ERM_BUILD_AI"}),
    "dma_fp8_load": Unit(["rtl/dma/erm_dma_fp8_load.sv"], 3, 2,
                         {"": "unit/fp8/tb_dma_fp8_load/1/ERM_BUILD_AI"}),
    # its only datapath lines were the source-line counter, which moved into the widening
    # unit, so its refill draws control lines only
    "dma_fp8_tx": Unit(["rtl/dma/erm_dma_fp8_tx.sv"], 3, 3,
                       {"": "unit/fp8/tb_dma_fp8_tx/1/ERM_BUILD_AI"}),
    "dma_fp8_wb": Unit(["rtl/dma/erm_dma_fp8_wb.sv"], 3, 2,
                       {"": "unit/fp8/tb_dma_fp8_wb/1/ERM_BUILD_AI"}),
    "dma_fp8_hostwr": Unit(["rtl/dma/erm_dma_fp8_hostwr.sv"], 3, 2,
                           {"": "unit/fp8/tb_dma_fp8_hostwr/1/ERM_BUILD_AI"}),
}

CONTROL_WORDS = re.compile(
    r"(?<![A-Za-z])(valid|ready|fire|state|en|enable|count|cnt|ptr|credit|busy|full|empty|done|"
    r"start|stall|req|gnt|grant|pend|pending|push|pop|accept|abort|commit|timer|wait|hold|idle|"
    r"kill|retry|alloc|free|head|tail|first|last|drain|issue|claim|ack|quota|phase|step|turn|"
    r"slot|lock|gen)(s|ed|er|ers|ing)?(?![A-Za-z])")
SKIP_START = re.compile(
    r"^(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|int|"
    r"integer|typedef|localparam|parameter|genvar|function|endfunction|task|endtask|begin|end|"
    r"endcase|endgenerate|always_ff|always_comb|always_latch|initial|`)\b")
DECLARATION = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,=]")
STATEMENT_WORDS = {"assign", "if", "else", "return", "case", "unique", "priority", "for"}
CONSTANT = re.compile(r"^('[01]|\d+'[bdh][0-9a-fA-F_]+|[A-Z][A-Z0-9_]*|'\{.*\})$")


def is_control(code):
    """Conditions, one-bit flags and lines that name handshakes, states or counters."""
    return bool(CONTROL_WORDS.search(code) or re.match(r"^(end else )?if \(", code) or
                re.search(r"(<=|=) 1'b[01];", code))


def load_operators():
    operators = []
    for text in OPERATORS.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        name, pattern, replacement = text.split("\t")
        operators.append((name, re.compile(pattern), replacement))
    return operators


def declared_type(lines, base):
    for text in lines:
        found = re.match(rf"^\s*(?:input\s+|output\s+)?([\w:]+)(\s*\[[^\]]*\])*\s+{base}\b", text)
        if found:
            return found.group(1)
    return None


def reset_value(lines, target):
    """The target's constant reset value, '0 if it has none, or None for an enum
    without one, since '0 would not build there."""
    base = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", target).group(1)
    in_reset = False
    for text in lines:
        if re.search(r"\bif \(!rst_n\)", text):
            in_reset = True
        elif re.match(r"^\s*end else\b", text):
            in_reset = False
        found = re.match(rf"^\s*{base}(\[[^\]]*\])* <= ([^;]+);", text)
        if in_reset and found and CONSTANT.match(found.group(2).strip()):
            return found.group(2).strip()
    kind = declared_type(lines, base)
    if kind and kind.endswith("_e"):
        return None
    return "'0"


def mutate(text, lines, operator):
    _, pattern, replacement = operator
    code_end = text.find("//")
    found = pattern.search(text, 0, len(text) if code_end < 0 else code_end)
    if not found:
        return None

    def expand(item):
        group, body = item.groups()
        if group:
            return found.group(int(group)) or ""
        if body == "reset":
            value = reset_value(lines, found.group(1))
            if value is None:
                raise LookupError
            return value
        if body.startswith("!"):
            return "0" if found.group(int(body[1:])) == "1" else "1"
        number, step = body.split("+")
        return str(int(found.group(int(number))) + int(step))

    try:
        new = re.sub(r"\\(\d)|\{(reset|!\d|\d\+\d+)\}", expand, replacement)
    except LookupError:
        return None
    result = text[:found.start()] + new + text[found.end():]
    return result if result != text else None


def candidate(text):
    code = text.split("//", 1)[0].strip()
    if not code or SKIP_START.match(code) or "rst_n" in code:
        return None
    if code.startswith("for (") or re.match(r"^[A-Z][A-Z0-9_]*\s*=", code):
        return None
    # lint sinks for unused inputs
    if re.match(r"^assign unused\w*\s*=", code):
        return None
    if re.search(r"\$(error|display|fatal|warning|info)", code):
        return None
    words = code.split()
    if DECLARATION.match(code) and words[0] not in STATEMENT_WORDS:
        return None
    return code


def unit_lines(unit, revision):
    tracked = subprocess.run(["git", "ls-tree", "-r", "--name-only", revision, "rtl/"], cwd=ROOT,
                             check=True, capture_output=True, text=True).stdout.split()
    for path in tracked:
        name = pathlib.PurePosixPath(path).name
        if not any(fnmatch.fnmatch(path, pattern) for pattern in unit.files):
            continue
        if any(fnmatch.fnmatch(path, pattern) for pattern in unit.exclude):
            continue
        if name.endswith("_chk.sv") or name.endswith("_bind.sv"):
            continue
        text = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT, check=True,
                              capture_output=True, text=True).stdout
        yield path, text.splitlines()


def shuf(items, count, slice_index):
    data = RANDOM_SOURCE.read_bytes()
    start = slice_index * SLICE_BYTES
    if start + SLICE_BYTES > len(data):
        sys.exit(f"draw: random source too short for slice {slice_index}")
    with tempfile.NamedTemporaryFile() as source:
        source.write(data[start:])
        source.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input="".join(f"{item}\n" for item in items), check=True,
                             capture_output=True, text=True).stdout
    return out.splitlines()


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("--revision", default="HEAD")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--refill", action="store_true",
                        help="draw again for rows of the unit that left the table")
    args = parser.parse_args()

    rows = read_table()
    own = [row for row in rows if row["unit"] == args.unit]
    if own and not args.refill:
        sys.exit(f"draw: {args.unit} already has rows in the table, later draws only add units")
    unit = UNITS[args.unit]
    taken = {(row["file"], row["old"]) for row in own}
    operators = load_operators()

    # every line with at least one applicable operator, split by class
    pools = {"control": [], "datapath": []}
    sources = {}
    for path, lines in unit_lines(unit, args.revision):
        sources[path] = lines
        for number, text in enumerate(lines, 1):
            code = candidate(text)
            if code is None:
                continue
            if not any(mutate(text, lines, operator) for operator in operators):
                continue
            if (path, text.strip()) in taken:
                continue
            kind = "control" if is_control(code) else "datapath"
            pools[kind].append(f"{path}:{number}")

    first_id = max((int(row["id"]) for row in rows), default=0) + 1
    wanted = {"control": unit.control, "datapath": unit.share - unit.control}
    for row in own:
        wanted[row["class"]] -= 1
    drawn = []
    for offset, kind in enumerate(("control", "datapath")):
        if wanted[kind] <= 0:
            continue
        if len(pools[kind]) < wanted[kind]:
            sys.exit(f"draw: only {len(pools[kind])} {kind} lines in {args.unit}")
        picks = shuf(pools[kind], wanted[kind], LINE_SLICES + 2 * (first_id - 1) + offset)
        drawn += [(kind, pick) for pick in picks]

    new_rows = []
    for index, (kind, pick) in enumerate(drawn):
        mutant_id = first_id + index
        path, number = pick.rsplit(":", 1)
        lines = sources[path]
        text = lines[int(number) - 1]
        applicable = [op[0] for op in operators if mutate(text, lines, op)]
        name = shuf(applicable, 1, OPERATOR_SLICES + mutant_id)[0]
        operator = next(op for op in operators if op[0] == name)
        test = next(test for prefix, test in unit.tests.items()
                    if pathlib.Path(path).name.startswith(prefix))
        new_rows.append(dict(id=str(mutant_id), unit=args.unit, **{"class": kind}, file=path,
                             line=number, old=text.strip(),
                             new=mutate(text, lines, operator).strip(), operator=name,
                             test=test))

    for kind in pools:
        print(f"{args.unit}: {len(pools[kind])} {kind} lines")
    for row in new_rows:
        print("\t".join(row[column] for column in COLUMNS))
    if args.dry_run:
        return 0
    with TABLE.open("a") as table:
        for row in new_rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
