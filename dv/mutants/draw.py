#!/usr/bin/env python3
"""Draw mutant lines from the RTL units and append them to mutants.tsv.

Usage: draw.py [--filelist FILE] SEED [CONTROL DATA]

The lines come from the files of rtl/gec.f, or of FILE for another block,
whose own units alone are drawn from.

Every draw adds rows and never changes or removes an existing one. A seed
may be used once, and lines already in the table are not drawn again.
"""
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "seed", "waiver"]

# unit of each file and the test that first runs it
UNITS = [
    ("gec_act", "act", "make -C dv/unit/act test SEEDS=1 OPT_FAST=-O0"),
    ("gec_ram_", "act", "make -C dv/unit/act test SEEDS=1 OPT_FAST=-O0"),
    ("gec_ing", "ing", "MAKEFLAGS=OPT_FAST=-O0 dv/unit/ing/run.sh"),
    ("gec_out", "out", "make -C dv/unit/out test SEEDS=1 OPT_FAST=-O0"),
    ("gec_rul", "rul", "make -C dv/unit/crc rul"),
    ("gec_crt", "crt", "make -C dv/unit/crc crt"),
    ("gec_tcam", "crt", "make -C dv/unit/crc crt"),
    ("gec_csr", "csr", "make -C dv/unit/crc csr"),
    ("gec_prs", "prs", "make -C dv/unit/prs test STAGES=1 SEEDS=1 OPT_FAST=-O0"),
    ("gec_ptb", "ptb", "make -C dv/unit/prs test STAGES=1 SEEDS=1 OPT_FAST=-O0"),
    ("gec_pss_ing", "pss_ing", "make -C dv/pss/unit/ing test SEEDS=1"),
    ("gec_pss_tbl", "pss_tbl", "make -C dv/pss/unit/tbl test-full SEEDS=1"),
    ("gec_pss_csr", "pss_csr", "make -C dv/pss/unit/tbl test-full SEEDS=1"),
    ("gec_pss_cmp", "pss_cmp", "make -C dv/pss/unit/cmp test BUILDS=small SEEDS=1"),
    ("gec_pss_acc", "pss_acc", "make -C dv/pss/unit/acc test BUILDS=full SEEDS=1"),
    ("gec_pss_out", "pss_out", "make -C dv/pss/unit/acc test BUILDS=full SEEDS=1"),
]

# blocks: file list, the files left out of the draw, and the prefix of its own units
BLOCKS = {
    "rtl/gec.f": (("gec_pkg.sv", "gec_top.sv"), "gec_"),
    "rtl/gec_pss.f": (("gec_pss_pkg.sv", "gec_pss_top.sv"), "gec_pss_"),
}

# fault operators, each a pattern and its replacement
OPERATORS = [
    ("eq_ne", r" == ", " != "),
    ("ne_eq", r" != ", " == "),
    ("and_or", r" && ", " || "),
    ("or_and", r" \|\| ", " && "),
    ("add_sub", r" \+ ", " - "),
    ("sub_add", r" - ", " + "),
    ("lt_le", r" < ", " <= "),
    ("le_lt", r" <= ", " < "),
    ("gt_ge", r" > ", " >= "),
    ("ge_gt", r" >= ", " > "),
    ("band_bor", r" & ", " | "),
    ("bor_band", r" \| ", " & "),
    ("not_drop", r"!(?!=)", ""),
    ("inv_drop", r"~(?![&|^])", ""),
    ("const_flip", r"1'b0|1'b1|'0\b|'1\b", None),
    ("index_inc", r"\[([A-Za-z_]\w*|\d+)\]", None),
]

CONTROL_NAME = re.compile(
    r"(^|_)(\w*valid|\w*ready|vld|rdy|state|ptr|pointer|cnt|count|en|enable|sel|select|"
    r"req|done|tok|full|empty|push|pop|wr|rd|head|tail|credit|stall|busy|hit|ack|"
    r"last|first|grant|level|room|seq|age|pos|we|re|wen|ren|num|drop|lost|write|"
    r"clear|commit|flush|idle|active|mode|op)(_|$)")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|localparam|parameter|"
    r"typedef|genvar|import|module|endmodule|function|endfunction|automatic|"
    r"[a-z]\w*_t\b)")
LVALUE = re.compile(
    r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*)\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:if|unique\s+case|priority\s+case|case|casez)\s*\(")
PORT = re.compile(r"^\s*\.(\w+)\s*\(")


def unit_of(name):
    for prefix, unit, test in UNITS:
        if name.startswith(prefix):
            return unit, test
    raise SystemExit(f"no unit for {name}")


def mutations(text, start, control):
    """Every (operator, new line) for the part of text from start on."""
    body = text.split("//")[0]
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, body[start:]):
            at, end = start + match.start(), start + match.end()
            if name == "const_flip":
                # a fill constant of a data word is mostly a don't-care default
                if not control and match.group() in ("'0", "'1"):
                    continue
                new = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group()]
            elif name == "index_inc":
                index = match.group(1)
                if index.isupper():
                    continue
                new = f"[{int(index) + 1}]" if index.isdigit() else f"[{index} + 1]"
            else:
                new = replacement
            found.append((name, text[:at] + new + text[end:]))
    return found


def candidates(path):
    """(line number, class, text, mutations) of every line a fault can go on."""
    lines = path.read_text().splitlines()
    counts = {}
    for line in lines:
        counts[line.strip()] = counts.get(line.strip(), 0) + 1
    result = []
    in_header = True
    skip_depth = 0
    statement = None  # (kind, control) of a statement that runs past one line
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if in_header:
            in_header = not re.match(r"^\);", line)
            continue
        if "translate_off" in text or re.match(r"`ifn?def\s+SYNTHESIS", text):
            skip_depth += 1
            continue
        if skip_depth:
            if "translate_on" in text or text.startswith("`endif"):
                skip_depth -= 1
            continue
        if not text or text.startswith("//") or DECLARATION.match(line):
            statement = None
            continue
        if re.match(r"^\s*for\s*\(", line) or "$" in text or "unused" in text or "begin :" in text:
            statement = None
            continue
        start, control = None, None
        if statement:
            start, control = 0, statement[1]
        elif CONDITION.match(line):
            start, control = 0, True
        elif PORT.match(line):
            start = PORT.match(line).end()
            control = bool(CONTROL_NAME.search(PORT.match(line).group(1)))
        elif LVALUE.match(line):
            match = LVALUE.match(line)
            start = match.end()
            target = re.split(r"[\[.]", match.group(1))[0]
            fields = match.group(1).split(".")
            control = any(CONTROL_NAME.search(re.split(r"\[", f)[0]) for f in [target] + fields)
        body = text.split("//")[0]
        ends = body.endswith(";") or body.endswith("begin") or body.endswith(")")
        if PORT.match(line):
            statement = None
        elif CONDITION.match(line) and not ends:
            statement = ("condition", True)
        elif start is not None and not ends:
            statement = ("statement", control)
        elif ends:
            statement = None
        if start is None or counts[text] != 1:
            continue
        found = mutations(line, start, control)
        if found:
            result.append((number, "control" if control else "data", line, found))
    return result


def stream(seed):
    """Fixed random source for shuf, from the seed."""
    handle = tempfile.NamedTemporaryFile(delete=False)
    for block in range(4096):
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuffle(items, seed):
    source = stream(seed)
    text = "".join(f"{index}\n" for index in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    pathlib.Path(source).unlink()
    return [items[int(index)] for index in order]


def main():
    args = sys.argv[1:]
    filelist = "rtl/gec.f"
    if args[:1] == ["--filelist"] and len(args) > 1:
        filelist = args[1]
        args = args[2:]
    if len(args) not in (1, 3) or filelist not in BLOCKS:
        raise SystemExit(__doc__)
    skipped, prefix = BLOCKS[filelist]
    seed = args[0]
    wanted = {"control": 15, "data": 15}
    if len(args) == 3:
        wanted = {"control": int(args[1]), "data": int(args[2])}

    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    if any(row[7] == seed for row in rows):
        raise SystemExit(f"seed {seed} was used by an earlier draw")
    taken = {(row[1], row[4]) for row in rows}

    # the files of the block, without the package and the top level
    listed = [ROOT / line.strip() for line in (ROOT / filelist).read_text().splitlines()
              if line.strip()]
    pool = {"control": [], "data": []}
    for path in sorted(listed):
        if path.name in skipped or not path.name.startswith(prefix):
            continue
        unit, test = unit_of(path.name)
        name = f"rtl/{path.name}"
        for number, kind, line, found in candidates(path):
            if (name, line.strip()) not in taken:
                pool[kind].append((unit, name, number, line, found, test))

    # round robin over the units in shuffled order
    drawn = []
    for kind in ("control", "data"):
        ranks = {}
        ordered = []
        for item in shuffle(pool[kind], f"{seed}:{kind}"):
            ranks[item[0]] = ranks.get(item[0], 0) + 1
            ordered.append((ranks[item[0]], len(ordered), item))
        ordered.sort(key=lambda entry: entry[:2])
        drawn += [(kind, entry[2]) for entry in ordered[:wanted[kind]]]

    next_id = 1 + max([int(row[0][1:]) for row in rows], default=0)
    with TABLE.open("a") as table:
        if not rows:
            table.write("\t".join(COLUMNS) + "\n")
        for offset, (kind, (unit, name, number, line, found, test)) in enumerate(drawn):
            ident = f"m{next_id + offset:02d}"
            operator = shuffle(sorted({name for name, _ in found}), f"{seed}:{ident}")[0]
            new = shuffle([text for name, text in found if name == operator],
                          f"{seed}:{ident}:{operator}")[0]
            table.write("\t".join([ident, name, str(number), kind, line.strip(), new.strip(),
                                   test, seed, ""]) + "\n")
            print(f"{ident} {name}:{number} {kind} {operator}")


if __name__ == "__main__":
    main()
