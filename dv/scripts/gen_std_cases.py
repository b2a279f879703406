#!/usr/bin/env python3
import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "cases"))

SEED = 20261220
WINDOW = 256
MIN_FRAME = 60
STAGES = 10

# entry layouts from the table entry formats, as (field, lsb, width)
FIELD = [("cont", 0, 4), ("off", 4, 6), ("size", 10, 2), ("en", 12, 1)]
UCODE = [("fields", 0, 52), ("len_bias", 52, 8), ("len_scale", 60, 4), ("len_shift", 64, 3),
         ("len_mask", 67, 8), ("len_off", 75, 6), ("key_mask_lo", 81, 8), ("key_off_lo", 89, 6),
         ("key_mask_hi", 95, 8), ("key_off_hi", 103, 6), ("last", 109, 1), ("state", 110, 8),
         ("valid", 118, 1)]
JUMP = [("key", 0, 24), ("mask", 24, 24), ("next", 48, 6), ("valid", 54, 1)]
CRIT = [("value", 0, 32), ("mask", 32, 32), ("valid", 64, 1)]
RULE = [("value", 0, 512), ("mask", 512, 512), ("valid", 1024, 1)]
ACTION = [("port_mask", 0, 32), ("slice_len", 32, 14), ("queue_id", 46, 8), ("flags", 54, 8)]
ACTION_ENTRY = [("action", 0, 64), ("valid", 64, 1)]
START = [("index", 0, 6)]
WIDTH = {"start": 6, "jump": 55, "ucode": 119, "crit": 65, "rule": 1025, "action": 65, "default": 64}


def fail(message):
    sys.exit(f"gen_std_cases: {message}")


def pack(layout, **values):
    word = 0
    for name, lsb, width in layout:
        value = values.pop(name, 0)
        if not 0 <= value < 1 << width:
            fail(f"{name}={value:#x} does not fit {width} bits")
        word |= value << lsb
    if values:
        fail(f"unknown fields {sorted(values)}")
    return word


def unpack(layout, word):
    return {name: word >> lsb & ((1 << width) - 1) for name, lsb, width in layout}


# program

def compile_program(prog):
    names = [name for name, _ in prog.UCODE]
    conts = {name: i for i, name in enumerate(prog.CONTAINERS)}
    ucode = []
    for name, word in prog.UCODE:
        fields = 0
        for f, (cont, off, size) in enumerate(word["fields"]):
            fields |= pack(FIELD, cont=conts[cont], off=off, size=size - 1, en=1) << 13 * f
        length = word["length"]
        if isinstance(length, int):
            length = (0, 0, 0, 0, length)
        off, mask, shift, scale, bias = length
        hi_off, hi_mask = word.get("key_hi", (0, 0))
        lo_off, lo_mask = word.get("key_lo", (0, 0))
        ucode.append(pack(UCODE, fields=fields, len_bias=bias, len_scale=scale, len_shift=shift,
                          len_mask=mask, len_off=off, key_mask_lo=lo_mask, key_off_lo=lo_off,
                          key_mask_hi=hi_mask, key_off_hi=hi_off, last=int(word.get("last", False)),
                          state=prog.STATES[word["state"]], valid=1))
    jumps = [pack(JUMP, key=prog.STATES[state] << 16 | value, mask=0xFF << 16 | mask,
                  next=names.index(target), valid=1)
             for state, value, mask, target in prog.JUMPS]
    return ucode, jumps, names.index(prog.START)


# criteria and rules

def compile_rules(prog, rules):
    conts = {name: i for i, name in enumerate(prog.CONTAINERS)}
    index = {}
    used = [0] * len(prog.CONTAINERS)
    crit = []
    for name, (cont, value, mask) in rules.CRITERIA.items():
        bank = conts[cont]
        if used[bank] == 32:
            fail(f"bank {cont} has more than 32 criteria")
        index[name] = 32 * bank + used[bank]
        used[bank] += 1
        crit.append((index[name], pack(CRIT, value=value & mask, mask=mask, valid=1)))
    words = []
    for number, name, terms, _ in rules.RULES:
        value = mask = 0
        for term in terms:
            bit = 1 << index[term.lstrip("!")]
            mask |= bit
            value |= 0 if term.startswith("!") else bit
        words.append(pack(RULE, value=value, mask=mask, valid=1))
    numbers = [rule[0] for rule in rules.RULES]
    if numbers != sorted(set(numbers)) or not 0 <= numbers[0] <= numbers[-1] < 256:
        fail("rule numbers must rise from 0 to 255")
    return crit, words


# self-check of the layouts against the package, and of the encoder

def package_layouts(path):
    text = open(path).read()
    params = {}
    for name, expr in re.findall(r"localparam int (\w+)\s*=\s*([^;]+);", text):
        if "$bits" in expr:
            continue
        expr = re.sub(r"\$clog2\(([^)]*)\)", r"(int(\1)-1).bit_length()", expr)
        params[name] = eval(expr, {}, dict(params))
    types = {name: eval(f"({hi})-({lo})+1", {}, dict(params))
             for hi, lo, name in re.findall(r"typedef logic \[([^:\]]+):([^\]]+)\] (\w+);", text)}
    layouts = {}
    for body, name in re.findall(r"typedef struct packed \{(.*?)\} (\w+);", text, re.S):
        if name not in ("field_t", "ucode_t", "jump_t", "crit_t", "rule_t", "action_t"):
            continue
        members = []
        for line in body.strip().splitlines():
            dim = r"(?:\[([^:\]]+):([^\]]+)\])?\s*"
            kind, hi, lo, ahi, alo, field = re.match(r"\s*(\w+)\s*" + dim + dim + r"(\w+);", line).groups()
            width = types.get(kind, 1) if kind != "logic" else 1
            width = layouts[kind][1] if kind in layouts else width
            if hi is not None:
                count = eval(f"({hi})-({lo})+1", {}, dict(params))
                width = count if kind == "logic" else width * count
            if ahi is not None:
                width *= eval(f"({ahi})-({alo})+1", {}, dict(params))
            members.append((field, width))
        lsb = 0
        fields = []
        for field, width in reversed(members):
            fields.append((field, lsb, width))
            lsb += width
        layouts[name] = (fields, lsb)
    return layouts


def self_check(prog, rules, ucode, jumps, crit, words):
    pkg = package_layouts(os.path.join(ROOT, "rtl", "gec_pkg.sv"))
    for ours, theirs in [(UCODE, "ucode_t"), (JUMP, "jump_t"), (CRIT, "crit_t"), (RULE, "rule_t"),
                         (FIELD, "field_t"), (ACTION, "action_t")]:
        got = {field for field in pkg[theirs][0] if not field[0].startswith("rsvd")}
        if got != set(ours):
            fail(f"{theirs} layout differs from gec_pkg: {sorted(got ^ set(ours))}")
    for table in ("ucode", "jump", "crit", "rule"):
        if pkg[table + "_t"][1] != WIDTH[table]:
            fail(f"{table} width {pkg[table + '_t'][1]} is not {WIDTH[table]}")

    # entries encoded by hand from the bit positions
    if ucode[0] != 0x4046_7F9B_FE00_0000_E000_0000_001C20:
        fail(f"ethernet word is {ucode[0]:#x}")
    if jumps[0] != 0x45_FFFF_FF01_0800:
        fail(f"jump entry 0 is {jumps[0]:#x}")

    # decode every entry back to its source
    names = [name for name, _ in prog.UCODE]
    states = {value: name for name, value in prog.STATES.items()}
    for (name, source), entry in zip(prog.UCODE, ucode):
        e = unpack(UCODE, entry)
        fields = [unpack(FIELD, e["fields"] >> 13 * f) for f in range(4)]
        decoded = dict(state=states[e["state"]],
                       length=e["len_bias"] if e["len_scale"] == 0 else
                       (e["len_off"], e["len_mask"], e["len_shift"], e["len_scale"], e["len_bias"]),
                       fields=[(prog.CONTAINERS[f["cont"]], f["off"], f["size"] + 1)
                               for f in fields if f["en"]])
        if e["key_mask_hi"]:
            decoded["key_hi"] = (e["key_off_hi"], e["key_mask_hi"])
        if e["key_mask_lo"]:
            decoded["key_lo"] = (e["key_off_lo"], e["key_mask_lo"])
        if e["last"]:
            decoded["last"] = True
        if decoded != source or not e["valid"]:
            fail(f"microcode word {name} decodes as {decoded}")
    for source, entry in zip(prog.JUMPS, jumps):
        e = unpack(JUMP, entry)
        decoded = (states[e["key"] >> 16], e["key"] & 0xFFFF, e["mask"] & 0xFFFF, names[e["next"]])
        if decoded != source or e["mask"] >> 16 != 0xFF or not e["valid"]:
            fail(f"jump entry {source} decodes as {decoded}")
    by_index = {}
    for (name, (cont, value, mask)), (index, entry) in zip(rules.CRITERIA.items(), crit):
        e = unpack(CRIT, entry)
        by_index[index] = name
        if (prog.CONTAINERS[index // 32], e["value"], e["mask"], e["valid"]) != (cont, value, mask, 1):
            fail(f"criterion {name} decodes as {e}")
    for (_, name, terms, _), entry in zip(rules.RULES, words):
        e = unpack(RULE, entry)
        decoded = sorted(("" if e["value"] >> i & 1 else "!") + by_index.get(i, str(i))
                         for i in range(512) if e["mask"] >> i & 1)
        if decoded != sorted(terms) or e["value"] & ~e["mask"] or not e["valid"]:
            fail(f"rule {name} decodes as {decoded}")


# frames

# layers of a recipe that the program parses, and the byte where the last one ends
def extent(frame, known, tcp, udp, tunnel_ports):
    total = len(bytes(frame))
    layers = end = 0
    layer = frame
    while type(layer) in known:
        layers += 1
        if layers <= STAGES:
            end = total - len(bytes(layer.payload))
        if type(layer) is tcp or type(layer) is udp and layer.dport not in tunnel_ports:
            break
        layer = layer.payload
    return layers, end


def build_frames(frames_mod, rng):
    from scapy.layers.inet import TCP, UDP
    known = set(frames_mod.KNOWN)
    out = []
    for recipe, count, cut in frames_mod.RECIPES:
        d = frames_mod.Draw(rng)
        built = [recipe(d) for _ in range(count)]
        for position, frame in enumerate(built):
            layers, end = extent(frame, known, TCP, UDP, frames_mod.TUNNEL_PORTS)
            data = bytes(frame)
            exception = layers > STAGES or end > min(WINDOW, len(data))
            data += bytes(max(0, MIN_FRAME - len(data)))
            out.append((recipe.__name__, data, exception, frame))
            if position < cut:
                data = bytes(frame)[:rng.randrange(max(15, end // 2), end)]
                out.append((recipe.__name__ + "_cut", data, True, frame))
    return out


def tshark(pcap, *args):
    # an empty profile keeps personal preferences and decode-as entries out of the result
    with tempfile.TemporaryDirectory() as profile:
        env = dict(os.environ, WIRESHARK_CONFIG_DIR=profile)
        run = subprocess.run(["tshark", "-n", "-r", pcap, *args], capture_output=True, text=True, env=env)
    if run.returncode:
        fail(f"tshark {' '.join(args)} failed: {run.stderr.strip()}")
    return run.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    opts = parser.parse_args()
    if shutil.which("tshark") is None:
        fail("tshark not found on PATH (Debian package tshark)")
    try:
        from scapy.utils import RawPcapWriter
    except ImportError:
        fail("scapy is not installed (pip install scapy)")
    import std_frames
    import std_program
    import std_rules

    ucode, jumps, start = compile_program(std_program)
    crit, rules = compile_rules(std_program, std_rules)
    self_check(std_program, std_rules, ucode, jumps, crit, rules)

    os.makedirs(opts.out, exist_ok=True)
    frames = build_frames(std_frames, random.Random(opts.seed))
    pcap = os.path.join(opts.out, "std.pcap")
    with RawPcapWriter(pcap, linktype=1) as writer:
        for _, data, _, _ in frames:
            writer.write(data)

    # tshark decides every rule on every frame
    hits = []
    for _, _, _, display in std_rules.RULES:
        hits.append({int(n) - 1 for n in tshark(pcap, "-Y", display, "-T", "fields", "-e", "frame.number")})
    expect = []
    for i, (_, _, exception, _) in enumerate(frames):
        rule = next((rule[0] for rule, hit in zip(std_rules.RULES, hits) if i in hit), -1)
        expect.append("x" if exception else str(rule))

    # recipes and tshark must agree on the layers of every frame with an expectation
    stacks = tshark(pcap, "-T", "fields", "-e", "frame.protocols")
    mismatch = [i for i, (_, _, exception, frame) in enumerate(frames)
                if not exception and not std_frames.same_layers(frame, stacks[i])]
    if mismatch:
        fail(f"tshark dissects other layers than the recipe in frames {mismatch[:20]}")

    def line(table, addr, word):
        return f"{table} {addr} {word:0{(WIDTH[table] + 3) // 4}x}"

    prog = [f"# standard protocol program, seed {opts.seed}"]
    for i, w in enumerate(ucode):
        prog += [f"# {std_program.UCODE[i][0]}", line("ucode", i, w)]
    prog += [line("jump", i, w) for i, w in enumerate(jumps)]
    prog += [line("start", 0, pack(START, index=start))]
    prog += [line("crit", i, w) for i, w in crit]
    for (r, name, _, _), w in zip(std_rules.RULES, rules):
        prog += [f"# {name}", line("rule", r, w)]
    prog += [line("action", r, pack(ACTION_ENTRY, action=pack(ACTION, **std_rules.action(r)), valid=1))
             for r, _, _, _ in std_rules.RULES]
    prog += [line("default", 0, pack(ACTION, **std_rules.DEFAULT_ACTION))]
    with open(os.path.join(opts.out, "std.prog"), "w") as f:
        f.write("\n".join(prog) + "\n")
    with open(os.path.join(opts.out, "std.frames"), "w") as f:
        f.write("".join(data.hex() + "\n" for _, data, _, _ in frames))
    with open(os.path.join(opts.out, "std.expect"), "w") as f:
        f.write("".join(f"{i} {e}\n" for i, e in enumerate(expect)))
    with open(os.path.join(opts.out, "std.list"), "w") as f:
        f.write("".join(f"{i} {name} {len(data)}\n" for i, (name, data, _, _) in enumerate(frames)))

    print(f"frames {len(frames)}, rules {len(rules)}, criteria {len(crit)}, "
          f"no expectation {expect.count('x')}, no rule {expect.count('-1')}")
    checked = {i for i, e in enumerate(expect) if e != "x"}
    for (r, name, _, _), hit in zip(std_rules.RULES, hits):
        print(f"rule {r:3} {name:18} matches {len(hit & checked):4}, wins {expect.count(str(r)):4}")


if __name__ == "__main__":
    main()
