#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import random
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "pss", "tests", "cases"))

SEED = 20261220
SCAN_BYTES = 16384
SIG_BYTES = 16
SIG_NUM = 32
HANDLE_W = 16
WORKERS = min(8, os.cpu_count() or 1)
OUTPUTS = ("pss_std.txt", "pss_std.pcap", "pss_std.list")


def fail(message):
    sys.exit(f"gen_pss_cases: {message}")


# signatures

def check_signatures(signatures):
    if not 0 < len(signatures) <= SIG_NUM:
        fail(f"{len(signatures)} signatures, the table holds 1 to {SIG_NUM}")
    names = [sig[0] for sig in signatures]
    if len(set(names)) != len(names):
        fail("signature names repeat")
    for name, data, nocase, (start, end) in signatures:
        if not 1 <= len(data) <= SIG_BYTES:
            fail(f"{name} is {len(data)} bytes long")
        if not 0 <= start <= end < SCAN_BYTES:
            fail(f"{name} has the window [{start}, {end}]")
        if not isinstance(nocase, bool):
            fail(f"{name} needs a boolean case flag")


# right-aligned slots, slot 0 first
def encode(data):
    unused = SIG_BYTES - len(data)
    value = bytes(unused) + data
    mask = bytes(unused) + b"\xff" * len(data)
    return value.hex(), mask.hex()


def display_filter(data, nocase, start, end):
    escaped = "".join(f"\\x{b:02x}" for b in data)
    test = f'matches r"(?i){escaped}"' if nocase else f'contains "{escaped}"'

    # a slice that runs past the end of the frame is false rather than clipped, so a
    # frame that ends inside the window is sliced to its end
    limit = min(end + len(data), SCAN_BYTES)
    return (f"(frame.len >= {limit} && frame[{start}:{limit - start}] {test}) || "
            f"(frame.len < {limit} && frame[{start}:] {test})")


# frames

def build_frames(frames_mod, rng):
    d = frames_mod.Draw(rng)
    frames = []
    for name, recipe, calls in frames_mod.RECIPES:
        for _ in range(calls):
            built = recipe(d)
            for data in built if isinstance(built, list) else [built]:
                if not 1 <= len(data) <= frames_mod.FRAME_MAX:
                    fail(f"{name} built a frame of {len(data)} bytes")
                frames.append((name, data))
    return frames


# tshark

def tshark(pcap, *args):
    # an empty profile keeps personal preferences out of the result
    with tempfile.TemporaryDirectory() as profile:
        env = dict(os.environ, WIRESHARK_CONFIG_DIR=profile)
        run = subprocess.run(["tshark", "-n", "-r", pcap, *args], capture_output=True, text=True, env=env)
    if run.returncode:
        fail(f"tshark {' '.join(args)} failed: {run.stderr.strip()}")
    return run.stdout.splitlines()


def tshark_matches(pcap, filters):
    def run(display):
        return {int(n) - 1 for n in tshark(pcap, "-Y", display, "-T", "fields", "-e", "frame.number")}

    with concurrent.futures.ThreadPoolExecutor(WORKERS) as pool:
        return list(pool.map(run, filters))


def write_pcap(path, frames):
    from scapy.utils import RawPcapWriter
    with RawPcapWriter(path, linktype=1, sync=True) as writer:
        for data in frames:
            writer.write(data)


def check_pcap(pcap, frames):
    rows = tshark(pcap, "-T", "fields", "-e", "frame.len", "-e", "frame.cap_len")
    lengths = [tuple(map(int, row.split())) for row in rows]
    if lengths != [(len(data), len(data)) for _, data in frames]:
        fail("tshark reads other frames than were written")


def check_protocols(pcap, frames, protocols):
    stacks = tshark(pcap, "-T", "fields", "-e", "frame.protocols")
    wrong = [i for i, (name, _) in enumerate(frames)
             if name in protocols and protocols[name] not in stacks[i].split(":")]
    if wrong:
        fail(f"tshark does not dissect the recipe's protocol in frames {wrong[:20]}")


# reference matcher for --check

def fold(byte):
    return byte | 0x20 if 0x41 <= byte <= 0x5A else byte


def reference_match(frame, value, mask, length, nocase, start, end):
    scanned = min(len(frame), SCAN_BYTES)
    f = fold if nocase else (lambda byte: byte)
    for q in range(start, end + 1):
        if q + length > scanned:
            return False
        if all((f(frame[q + i - (SIG_BYTES - length)]) ^ f(value[i])) & mask[i] == 0
               for i in range(SIG_BYTES - length, SIG_BYTES)):
            return True
    return False


def parse_signature(line):
    _, index, length, nocase, start, end, value, mask = line.split()
    return (int(index), bytes.fromhex(value), bytes.fromhex(mask), int(length), nocase == "1",
            int(start), int(end))


# for every pattern byte p, a frame holding every byte that must not match p
# and one frame per byte that must. Byte 0 of each frame tags p, so one filter
# run covers all 256 patterns.
def check_folding(work):
    errors = []
    for nocase in (False, True):
        frames = []
        for p in range(256):
            want = {b for b in range(256) if (fold(b) == fold(p) if nocase else b == p)}
            frames.append((p, bytes(b for b in range(256) if b not in want), False))
            frames += [(p, bytes([b]), True) for b in sorted(want)]
        pcap = os.path.join(work, f"fold{int(nocase)}.pcap")
        write_pcap(pcap, [bytes([p]) + subject for p, subject, _ in frames])
        tests = [f'frame[1:] matches r"(?i)\\x{p:02x}"' if nocase else f'frame[1:] contains "\\x{p:02x}"'
                 for p in range(256)]
        display = " || ".join(f"(frame[0] == 0x{p:02x} && {test})" for p, test in enumerate(tests))
        hit = tshark_matches(pcap, [display])[0]
        for i, (p, subject, match) in enumerate(frames):
            if (i in hit) != match:
                errors.append(f"{tests[p]} {'misses' if match else 'matches'} {subject.hex()[:64]}")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--check", action="store_true",
                        help="compare tshark with a reference matcher and probe its case folding")
    opts = parser.parse_args()

    for name in OUTPUTS:
        if os.path.exists(os.path.join(opts.out, name)):
            os.remove(os.path.join(opts.out, name))
    if shutil.which("tshark") is None:
        fail("tshark not found on PATH (Debian package tshark)")
    try:
        import scapy.utils  # noqa: F401
    except ImportError:
        fail("scapy is not installed (pip install scapy)")
    import pss_frames
    import pss_signatures

    signatures = pss_signatures.SIGNATURES
    check_signatures(signatures)
    for name in list(pss_signatures.EDGES) + list(pss_signatures.CROSSINGS):
        if name not in {sig[0] for sig in signatures}:
            fail(f"{name} is not a signature")

    rng = random.Random(opts.seed)
    frames = build_frames(pss_frames, rng)
    handles = rng.sample(range(1 << HANDLE_W), len(frames))

    os.makedirs(opts.out, exist_ok=True)
    with tempfile.TemporaryDirectory(dir=opts.out) as work:
        pcap = os.path.join(work, "pss_std.pcap")
        write_pcap(pcap, [data for _, data in frames])
        check_pcap(pcap, frames)
        check_protocols(pcap, frames, pss_frames.PROTOCOLS)

        filters = [display_filter(data, nocase, start, end) for _, data, nocase, (start, end) in signatures]
        hits = tshark_matches(pcap, filters)
        vectors = [sum(1 << s for s, hit in enumerate(hits) if i in hit) for i in range(len(frames))]

        lines = []
        for index, (_, data, nocase, (start, end)) in enumerate(signatures):
            value, mask = encode(data)
            lines.append(f"sig {index} {len(data)} {int(nocase)} {start} {end} {value} {mask}")
        for handle, (_, data) in zip(handles, frames):
            lines.append(f"frame {handle:04x} {data.hex()}")
        for i, vector in enumerate(vectors):
            lines.append(f"expect {i} {vector:08x}")

        if opts.check:
            errors = check_folding(work)
            table = [parse_signature(line) for line in lines if line.startswith("sig ")]
            for i, (name, data) in enumerate(frames):
                for index, value, mask, length, nocase, start, end in table:
                    want = reference_match(data, value, mask, length, nocase, start, end)
                    if want != bool(vectors[i] >> index & 1):
                        errors.append(f"frame {i} ({name}, {len(data)} bytes) signature {index} "
                                      f"({signatures[index][0]}): tshark {int(not want)}, "
                                      f"reference {int(want)}")
            if errors:
                fail("check failed:\n  " + "\n  ".join(errors))

        listing = "".join(f"{i} {name} {len(data)} {handle:04x} {vectors[i]:08x}\n"
                          for i, ((name, data), handle) in enumerate(zip(frames, handles)))
        with open(os.path.join(work, "pss_std.list"), "w") as f:
            f.write(listing)
        with open(os.path.join(work, "pss_std.txt"), "w") as f:
            f.write("\n".join(lines) + "\n")
        for name in OUTPUTS:
            os.replace(os.path.join(work, name), os.path.join(opts.out, name))

    print(f"frames {len(frames)}, signatures {len(signatures)}, "
          f"matched pairs {sum(bin(v).count('1') for v in vectors)}, "
          f"frames with no match {vectors.count(0)}" + (", check passed" if opts.check else ""))
    for index, (name, data, nocase, (start, end)) in enumerate(signatures):
        print(f"sig {index:2} {name:16} {len(data):2} bytes {'nocase' if nocase else 'exact '} "
              f"[{start:5}, {end:5}] matches {len(hits[index]):4}")


if __name__ == "__main__":
    main()
