"""Register header against the interface specification"""

import os
import pathlib
import re
import subprocess

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tk_regs.h"
BUILD = ROOT / os.environ.get("TK_TEST_BUILD", "build/tests") / "test_regs_header"

OFFSET_SUFFIXES = ("", "_OFFSET", "_OFS", "_ADDR", "_REG")
MASK_SUFFIXES = ("_MASK", "_MSK")
SHIFT_SUFFIXES = ("_SHIFT", "_POS", "_LSB")
INTEGER = re.compile(r"^[\s()0-9a-fA-FxXuUlL+\-*/%<>|&^~]*$")


def list_tables(text):
    """{title: rows} of every list-table, each row a list of cell strings."""
    tables = {}
    for block in re.split(r"\n(?=\.\. list-table::)", text)[1:]:
        title = block.splitlines()[0].split("::", 1)[1].strip()
        rows, cell = [], None
        for line in block.splitlines()[1:]:
            if line and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] += " " + stripped
        tables[title or f"untitled {len(tables)}"] = rows
    return tables


def spec_tables():
    tables = list_tables(SPEC.read_text())
    named = {}
    for title, rows in tables.items():
        named[title] = rows
    return named


def bit_range(text):
    m = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    assert m, f"bit range {text!r} does not parse"
    high = int(m.group(1))
    low = int(m.group(2)) if m.group(2) else high
    return high, low


def fields_of(description):
    """Named fields ``[h:l]`` ``NAME`` in a register description."""
    return [(name, *bit_range(bits))
            for bits, name in re.findall(r"``\[(\d+(?::\d+)?)\]``\s+``(\w+)``", description)]


def unnamed_fields(description):
    """Bit ranges ``[h:l]`` that carry no field name."""
    ranges = []
    for m in re.finditer(r"``\[(\d+(?::\d+)?)\]``(\s+``\w+``)?", description):
        if not m.group(2):
            ranges.append(bit_range(m.group(1)))
    return ranges


def spec_registers():
    tables = spec_tables()
    registers = []
    for offset, name, _access, description in tables["Global registers"][1:]:
        registers.append(dict(name=name.strip("`"), offset=offset, fields=fields_of(description),
                              unnamed=unnamed_fields(description), carrier=False))
    settings = [t for t in tables if t.startswith("Per-carrier settings")]
    assert settings, "no per-carrier settings table in the specification"
    for offset, name, description in tables[settings[0]][1:]:
        registers.append(dict(name=name.strip("`"), offset=offset, fields=fields_of(description),
                              unnamed=unnamed_fields(description), carrier=True))
    return registers


def spec_id_value():
    rows = [row for row in spec_tables()["Global registers"][1:] if row[1] == "``ID``"]
    assert len(rows) == 1, f"{len(rows)} ID rows in the global register table"
    m = re.fullmatch(r"(0x[0-9A-Fa-f]+)\.?", rows[0][3].strip())
    assert m, f"ID value {rows[0][3]!r} does not parse"
    return int(m.group(1), 16)


def spec_record_fields():
    tables = spec_tables()
    fields = []
    for bits, name, _ in tables["Beat 0"][1:]:
        fields.append((0, name.strip("`"), *bit_range(bits)))
    for beat, bits, name, _ in tables["Beats 1 to 4"][1:]:
        fields.append((int(beat), name.strip("`"), *bit_range(bits)))
    return fields


def spec_codes(title):
    return {name.strip("`"): int(code) for code, name, _ in spec_tables()[title][1:]}


def header_values():
    """Every integer macro of the header, with function-like ones at sample arguments."""
    assert HEADER.is_file(), f"no register header {HEADER.relative_to(ROOT)}"
    BUILD.mkdir(parents=True, exist_ok=True)
    empty = BUILD / "empty.c"
    empty.write_text("")
    probe = BUILD / "defines.c"
    probe.write_text(f'#include "{HEADER.name}"\n')
    base = subprocess.run(["gcc", "-dM", "-E", str(empty)], capture_output=True, text=True,
                          check=True).stdout
    out = subprocess.run(["gcc", "-dM", "-E", f"-I{HEADER.parent}", str(probe)],
                         capture_output=True, text=True)
    assert out.returncode == 0, f"header does not preprocess: {out.stderr}"
    builtin = set(base.splitlines())

    calls = []
    for line in out.stdout.splitlines():
        if line in builtin:
            continue
        m = re.match(r"#define (\w+)(\(([^)]*)\))?\s*(.*)$", line)
        if not m:
            continue
        name, params, body = m.group(1), m.group(3), m.group(4)
        if params is None:
            if body and INTEGER.match(re.sub(r"\b[A-Za-z_]\w*\b", "1", body)):
                calls.append((name, name))
            continue
        count = len([p for p in params.split(",") if p.strip()])
        if count == 1:
            calls += [(f"{name}({c})", f"{name}({c})") for c in range(4)]
        elif count == 2:
            calls += [(f"{name}({c},{i})", f"{name}({c}, {i})") for c in range(4)
                      for i in (0, 1, 7)]

    # Compile once, dropping whatever is not an integer constant
    while True:
        program = BUILD / "values.c"
        lines = [f'#include "{HEADER.name}"', "#include <stdio.h>", "int main(void) {"]
        lines += [f'  printf("%s %llu\\n", "{label}", (unsigned long long)({expr}));'
                  for label, expr in calls]
        lines += ["  return 0;", "}"]
        program.write_text("\n".join(lines) + "\n")
        binary = BUILD / "values"
        built = subprocess.run(["gcc", "-std=c99", f"-I{HEADER.parent}", str(program), "-o",
                                str(binary)], capture_output=True, text=True)
        if built.returncode == 0:
            break
        bad = {int(n) - 4 for n in re.findall(r"values\.c:(\d+):\d+: error", built.stderr)}
        bad = {i for i in bad if 0 <= i < len(calls)}
        assert bad, f"value program does not build: {built.stderr[:2000]}"
        calls = [c for i, c in enumerate(calls) if i not in bad]
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        label, value = line.rsplit(" ", 1)
        values[label] = int(value)
    return values


@pytest.fixture(scope="module")
def values():
    return header_values()


def lookup(values, names):
    for name in names:
        if name in values:
            return name, values[name]
    return None, None


def offset_names(register):
    token = register.replace("[c]", "").replace("[r]", "").replace("[i]", "")
    return [f"TK_{infix}{token}{suffix}" for infix in ("", "REG_", "R_")
            for suffix in OFFSET_SUFFIXES]


def field_value(values, register, field, kinds):
    token = register.split("[")[0]
    names = [f"TK_{infix}{token}_{field}{suffix}" for infix in ("", "REG_", "R_")
             for suffix in kinds]
    return lookup(values, names)


def check_field(values, owner, field, high, low, problems, prefixes=None):
    width = high - low + 1
    if prefixes is None:
        mask_name, mask = field_value(values, owner, field, MASK_SUFFIXES)
        shift_name, shift = field_value(values, owner, field, SHIFT_SUFFIXES)
    else:
        mask_name, mask = lookup(values, [f"{p}{field}{s}" for p in prefixes for s in MASK_SUFFIXES])
        shift_name, shift = lookup(values, [f"{p}{field}{s}" for p in prefixes for s in SHIFT_SUFFIXES])
    where = f"{owner}.{field} [{high}:{low}]"
    if (mask_name is None or shift_name is None) and high == low and prefixes is None:
        token = owner.split("[")[0]
        flags = [f"TK_{token}_{field}"] + ([f"TK_IRQ_{field}"] if token.startswith("IRQ") else [])
        flag_name, flag = lookup(values, flags)
        if flag_name is not None:
            if flag != 1 << low:
                problems.append(f"{where}: {flag_name} = {flag:#x}")
            return
    if mask_name is None or shift_name is None:
        problems.append(f"{where}: no mask and shift macros found")
        return
    if shift != low:
        problems.append(f"{where}: {shift_name} = {shift}")
    field_mask = (1 << width) - 1
    if mask not in (field_mask << low, field_mask):
        problems.append(f"{where}: {mask_name} = {mask:#x}")


def check_unnamed(values, owner, high, low, problems):
    """Some shift and mask pair of the register must give the range."""
    token = owner.split("[")[0]
    width = high - low + 1
    for name, shift in values.items():
        if not (name.startswith(f"TK_{token}_") and name.endswith("_SHIFT")) or shift != low:
            continue
        mask = values.get(name[:-len("_SHIFT")] + "_MASK")
        if mask in (((1 << width) - 1) << low, (1 << width) - 1):
            return
    if low == 0:
        lone = [f"TK_{token}_MASK"] + (["TK_IRQ_ALL", "TK_IRQ_MASK"] if token.startswith("IRQ") else [])
        if any(values.get(name) == (1 << width) - 1 for name in lone):
            return
    problems.append(f"{owner} [{high}:{low}]: no shift and mask pair gives this range")


def test_global_registers(values):
    problems = []
    checked = 0
    for reg in spec_registers():
        if reg["carrier"]:
            continue
        name = reg["name"]
        m = re.fullmatch(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*4c)?", reg["offset"])
        assert m, f"offset {reg['offset']!r} of {name} does not parse"
        base = int(m.group(1), 16)
        if "[c]" in name:
            token = name.split("[")[0]
            found = False
            for candidate in offset_names(token):
                if all(f"{candidate}({c})" in values for c in range(4)):
                    found = True
                    for c in range(4):
                        got = values[f"{candidate}({c})"]
                        if got != base + 4 * c:
                            problems.append(f"{name}: {candidate}({c}) = {got:#x}, "
                                            f"want {base + 4 * c:#x}")
                    break
            if not found:
                problems.append(f"{name}: no per-carrier offset macro found")
        else:
            macro, got = lookup(values, offset_names(name))
            if macro is None:
                problems.append(f"{name}: no offset macro found")
            elif got != base:
                problems.append(f"{name}: {macro} = {got:#x}, want {base:#x}")
        for field, high, low in reg["fields"]:
            check_field(values, name.split("[")[0], field, high, low, problems)
        for high, low in reg["unnamed"]:
            check_unnamed(values, name, high, low, problems)
        checked += 1
    assert checked >= 15, f"only {checked} global registers found in the specification"
    ident = spec_id_value()
    if "TK_ID_VALUE" not in values:
        problems.append("ID: no macro TK_ID_VALUE")
    elif values["TK_ID_VALUE"] != ident:
        problems.append(f"ID: TK_ID_VALUE = {values['TK_ID_VALUE']:#x}, want {ident:#x}")
    assert not problems, "\n".join(problems)


def test_carrier_settings(values):
    problems = []
    checked = 0
    bases = [k for k in values if re.fullmatch(r"TK_\w*CARRIER\w*\(0\)", k)]
    base_ok = [k[:-3] for k in bases
               if all(values.get(f"{k[:-3]}({c})") == 0x1000 + 0x400 * c for c in range(4))]
    if not base_ok:
        problems.append("no per-carrier base macro gives 0x1000 + 0x400 c")
    if not any(v == 0x200 and ("ACTIVE" in k) for k, v in values.items()):
        problems.append("no macro gives the active-copy offset 0x200")
    for reg in spec_registers():
        if not reg["carrier"]:
            continue
        name = reg["name"]
        token = name.split("[")[0]
        m = re.fullmatch(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*4([ri]))?", reg["offset"])
        assert m, f"offset {reg['offset']!r} of {name} does not parse"
        relative, indexed = int(m.group(1), 16), m.group(2)
        names = offset_names(token) + [f"TK_C_{token}", f"TK_CARRIER_{token}",
                                       f"TK_C_{token}_OFFSET", f"TK_CARRIER_{token}_OFFSET"]
        found = False
        for candidate in names:
            if indexed and all(f"{candidate}({c},{i})" in values for c in range(4) for i in (0, 1, 7)):
                found = True
                for c in range(4):
                    for i in (0, 1, 7):
                        want = 0x1000 + 0x400 * c + relative + 4 * i
                        got = values[f"{candidate}({c},{i})"]
                        if got != want:
                            problems.append(f"{name}: {candidate}({c}, {i}) = {got:#x}, "
                                            f"want {want:#x}")
                break
            if indexed and all(f"{candidate}({i})" in values for i in (0, 1)):
                found = True
                for i in range(4):
                    got = values[f"{candidate}({i})"]
                    if got not in (relative + 4 * i, 0x1000 + relative + 4 * i):
                        problems.append(f"{name}: {candidate}({i}) = {got:#x}, "
                                        f"want {relative + 4 * i:#x} from the carrier base")
                break
            if not indexed and all(f"{candidate}({c})" in values for c in range(4)):
                found = True
                for c in range(4):
                    want = 0x1000 + 0x400 * c + relative
                    got = values[f"{candidate}({c})"]
                    if got != want:
                        problems.append(f"{name}: {candidate}({c}) = {got:#x}, want {want:#x}")
                break
            if not indexed and candidate in values:
                found = True
                if values[candidate] not in (relative, 0x1000 + relative):
                    problems.append(f"{name}: {candidate} = {values[candidate]:#x}, "
                                    f"want {relative:#x} from the carrier base")
                break
        if not found:
            problems.append(f"{name}: no offset macro found")
        for field, high, low in reg["fields"]:
            check_field(values, token, field, high, low, problems)
        for high, low in reg["unnamed"]:
            check_unnamed(values, token, high, low, problems)
        checked += 1
    assert checked >= 7, f"only {checked} per-carrier settings found in the specification"
    assert not problems, "\n".join(problems)


def test_record_fields(values):
    problems = []
    fields = spec_record_fields()
    assert len(fields) >= 20, f"only {len(fields)} record fields found in the specification"
    payload = [(beat, high, low) for beat, name, high, low in fields if name.startswith("PAYLOAD")]
    if payload:
        first = min(payload)
        last = max(payload)
        bits = 64 * (last[0] - first[0]) + last[1] + 1 - first[2]
        offset_name, offset = lookup(values, ["TK_REC_PAYLOAD_BIT_OFFSET", "TK_REC_PAYLOAD_SHIFT"])
        if offset_name is None or offset not in (first[2], 64 * first[0] + first[2]):
            problems.append(f"payload starts at beat {first[0]} bit {first[2]}: "
                            f"{offset_name} = {offset}")
        count_name, count = lookup(values, ["TK_REC_PAYLOAD_BITS_MAX", "TK_REC_PAYLOAD_BITS"])
        if count != bits:
            problems.append(f"payload has {bits} bits: {count_name} = {count}")
    for beat, name, high, low in fields:
        if name.startswith("PAYLOAD"):
            continue
        prefixes = [f"TK_{stem}{b}_" for stem in ("REC_BEAT", "RECORD_BEAT", "BEAT", "REC",
                                                   "RECORD_", "REC_B", "RES_BEAT")
                    for b in (str(beat), f"{beat}_")]
        if beat == 0:
            prefixes += ["TK_RECORD_", "TK_HEAD_", "TK_REC_HEAD_"]
        prefixes.append("TK_REC_")
        check_field(values, f"beat {beat}", name, high, low, problems, prefixes=prefixes)
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("title,stems", [("Status", ("REC_STATUS_", "STATUS_", "ST_")),
                                         ("Reason", ("REC_REASON_", "REASON_", "RSN_"))])
def test_codes(values, title, stems):
    problems = []
    codes = spec_codes(title)
    assert len(codes) >= 6, f"only {len(codes)} codes in the {title} table"
    for name, code in codes.items():
        macro, got = lookup(values, [f"TK_{stem}{name}" for stem in stems])
        if macro is None:
            problems.append(f"{title} {name}: no macro found")
        elif got != code:
            problems.append(f"{title} {name}: {macro} = {got}, want {code}")
    assert not problems, "\n".join(problems)


def test_header_builds_strict():
    assert HEADER.is_file(), f"no register header {HEADER.relative_to(ROOT)}"
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / "strict.c"
    source.write_text(f'#include "{HEADER.name}"\n#include "{HEADER.name}"\n'
                      "int main(void) { return 0; }\n")
    built = subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                            f"-I{HEADER.parent}", str(source), "-o", str(BUILD / "strict")],
                           capture_output=True, text=True)
    assert built.returncode == 0, f"header fails a strict build twice included: {built.stderr}"
