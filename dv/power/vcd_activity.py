"""Toggle counts and high time of every bit of a VCD inside a window"""

import argparse
import json
import re
import sys

VAR = re.compile(r"\$var\s+\S+\s+(\d+)\s+(\S+)\s+(.*?)\s*\$end")
RANGE = re.compile(r"^(.*?)\s*\[(-?\d+)(?::(-?\d+))?\]$")


def bit_names(path, reference, width):
    """Names of a variable's bits, least significant first."""
    match = RANGE.match(reference)
    if match:
        name, left = match.group(1), int(match.group(2))
        right = left if match.group(3) is None else int(match.group(3))
        step = 1 if left >= right else -1
        indices = list(range(right, left + step, step))
        if len(indices) == width:
            return [f"{path}{name}[{i}]" for i in indices]
    if width == 1:
        return [f"{path}{reference}"]
    return [f"{path}{reference}[{i}]" for i in range(width)]


def read_vcd(path, top, begin, end):
    """Count the 0/1 changes of each bit in [begin, end) and the time it spends at 1."""
    codes = {}
    names = []
    scopes = []
    scale = 1.0
    value = {}
    toggles = []
    high = []
    since = []
    now = 0.0
    started = False

    def settle(index, bits, time):
        # Close the interval of every bit of one variable whose value changes
        old = value[index]
        if old == bits:
            return
        changed = old ^ bits
        base, width = codes_base[index]
        position = 0
        while changed:
            if changed & 1:
                bit = base + position
                was_high = old >> position & 1
                lo = max(since[bit], begin)
                if was_high and time > lo:
                    high[bit] += min(time, end) - lo
                if begin <= time < end:
                    toggles[bit] += 1
                since[bit] = time
            changed >>= 1
            position += 1
        value[index] = bits

    codes_base = {}
    with open(path) as vcd:
        header = True
        for line in vcd:
            if header:
                line = line.strip()
                if line.startswith("$timescale"):
                    text = line
                    while "$end" not in text:
                        text += " " + next(vcd).strip()
                    unit = re.search(r"(\d+)\s*(s|ms|us|ns|ps|fs)", text)
                    factor = {"s": 1e9, "ms": 1e6, "us": 1e3, "ns": 1.0, "ps": 1e-3, "fs": 1e-6}
                    scale = int(unit.group(1)) * factor[unit.group(2)]
                elif line.startswith("$scope"):
                    scopes.append(line.split()[2])
                elif line.startswith("$upscope"):
                    scopes.pop()
                elif line.startswith("$var"):
                    match = VAR.match(line)
                    width, code, reference = int(match.group(1)), match.group(2), match.group(3)
                    if code in codes or not scopes or scopes[0] != top:
                        continue
                    prefix = ".".join(scopes[1:])
                    index = len(codes)
                    codes[code] = index
                    codes_base[index] = (len(names), width)
                    names.extend(bit_names(prefix + "." if prefix else "", reference, width))
                    value[index] = 0
                elif line.startswith("$enddefinitions"):
                    header = False
                    toggles = [0] * len(names)
                    high = [0.0] * len(names)
                    since = [0.0] * len(names)
                continue
            char = line[0]
            if char == "#":
                now = int(line[1:]) * scale
                if now >= end:
                    break
                started = True
            elif char in "01xzXZ":
                code = line[1:].strip()
                if code in codes:
                    settle(codes[code], 1 if char == "1" else 0, now)
            elif char in "bB":
                bits, code = line[1:].split()
                if code in codes:
                    settle(codes[code], int(bits.translate(ZERO_XZ), 2), now)
            elif char in "rR":
                continue
    if not started or not names:
        raise SystemExit(f"vcd_activity: {path} has no value changes under {top}")

    # Close every bit at the end of the window
    for index, (base, width) in codes_base.items():
        bits = value[index]
        for position in range(width):
            bit = base + position
            if bits >> position & 1:
                lo = max(since[bit], begin)
                if end > lo:
                    high[bit] += end - lo
    return names, toggles, high


ZERO_XZ = str.maketrans("xzXZ", "0000")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="tk_core", help="scope of the design in the VCD")
    parser.add_argument("vcd")
    parser.add_argument("window", help="window.json of the activity run")
    parser.add_argument("out", help="activity table to write")
    args = parser.parse_args()

    window = json.load(open(args.window))
    begin, end, cycles = float(window["begin_ns"]), float(window["end_ns"]), int(window["cycles"])
    if cycles <= 0 or end <= begin:
        raise SystemExit(f"vcd_activity: empty window in {args.window}")
    print(f"vcd_activity: reading {args.vcd}, {cycles} cycles from {begin} ns to {end} ns",
          flush=True)
    names, toggles, high = read_vcd(args.vcd, args.top, begin, end)
    span = end - begin
    with open(args.out, "w") as out:
        out.write(f"# cycles {cycles}\n")
        for name, count, time in zip(names, toggles, high):
            out.write(f"{name}\t{count / cycles:.6g}\t{time / span:.6g}\n")
    moving = sum(1 for count in toggles if count)
    print(f"vcd_activity: {len(names)} bits, {moving} of them switch, written to {args.out}")


if __name__ == "__main__":
    sys.exit(main())
