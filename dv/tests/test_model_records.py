# Reference model: records and duplicates

import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.records import REASON, STATUS, Record, apply_duplicates  # noqa: E402


def random_record(rng):
    size = int(rng.integers(1, 141))
    payload = [int(b) for b in rng.integers(0, 2, size)] + [0] * (140 - size)
    return Record(status=int(rng.integers(0, 6)), reason=int(rng.integers(0, 13)),
                  carrier=int(rng.integers(0, 4)), attempt=int(rng.integers(0, 48)),
                  candidate=int(rng.integers(0, 48)), size_index=int(rng.integers(0, 4)),
                  first_cce=int(rng.integers(0, 128)), last=int(rng.integers(0, 2)),
                  al_code=int(rng.integers(0, 5)), size=size,
                  rnti_index=int(rng.integers(0, 8)), duplicate_of=int(rng.integers(0, 48)),
                  list_log=int(rng.integers(0, 4)), reject_count=int(rng.integers(0, 256)),
                  timestamp=int(rng.integers(0, 1 << 32)), metric=int(rng.integers(0, 1 << 16)),
                  predicted=int(rng.integers(0, 1 << 14)), measured=int(rng.integers(0, 1 << 14)),
                  payload=payload)


def test_round_trip():
    rng = np.random.default_rng(1)
    for _ in range(500):
        record = random_record(rng)
        beats = record.pack()
        assert len(beats) == 5 and all(0 <= b < 1 << 64 for b in beats)
        assert Record.unpack(beats).same_fields(record)


def test_field_positions():
    record = Record(status=STATUS["DUPLICATE"], reason=REASON["SIZE"], carrier=2, attempt=33,
                    candidate=47, size_index=3, first_cce=100, last=1, al_code=4, size=140,
                    rnti_index=5, duplicate_of=17, list_log=3, reject_count=200,
                    timestamp=0xDEADBEEF, metric=0x1234, predicted=2410, measured=2409)
    record.payload = [0] * 140
    record.payload[0] = record.payload[47] = record.payload[48] = 1
    record.payload[111] = record.payload[112] = record.payload[139] = 1
    beats = record.pack()
    head = beats[0]
    assert head & 0xF == 3 and head >> 4 & 0xF == 11
    assert head >> 8 & 3 == 2 and head >> 10 & 0x3F == 33
    assert head >> 16 & 0x3F == 47 and head >> 22 & 3 == 3
    assert head >> 24 & 0x7F == 100 and head >> 31 & 1 == 1
    assert head >> 32 & 7 == 4 and head >> 35 & 0xFF == 140
    assert head >> 43 & 7 == 5 and head >> 46 & 1 == 0
    assert head >> 47 & 0x3F == 17 and head >> 53 & 7 == 3 and head >> 56 == 200
    assert beats[1] == 0xDEADBEEF | 0x1234 << 32 | 2410 << 48
    assert beats[2] == 2409 | 1 << 16 | 1 << 63
    assert beats[3] == 1 | 1 << 63
    assert beats[4] == 1 | 1 << 27


def detection(attempt, first_cce, al_code, payload, rnti_index=0, status="DETECTED"):
    return Record(status=STATUS[status], attempt=attempt, first_cce=first_cce, al_code=al_code,
                  size=len(payload), rnti_index=rnti_index, payload=list(payload))


def test_duplicate_rule():
    a = [1, 0, 1, 1] * 10
    b = [0, 0, 1, 1] * 10
    records = [
        detection(0, 0, 2, a),                        # kept, CCEs 0..3
        detection(1, 2, 1, a),                        # overlaps 0, duplicate of 0
        detection(2, 4, 2, a),                        # CCEs 4..7, no overlap, kept
        detection(3, 0, 3, a),                        # overlaps 0 and 2, lowest is 0
        detection(4, 0, 2, b),                        # other payload, kept
        detection(5, 0, 2, a, rnti_index=1),          # other RNTI, kept
        detection(6, 0, 2, a + [0]),                  # other size, kept
        detection(7, 8, 0, a, status="SCREENED"),     # never kept
        detection(8, 8, 1, a),                        # kept despite screened 7
        detection(9, 8, 0, a, status="SCREENED"),     # never checked
        detection(10, 3, 0, a, status="NOT_FOUND"),
    ]
    apply_duplicates(records)
    status = [r.status for r in records]
    assert status == [0, 3, 0, 3, 0, 0, 0, 2, 0, 2, 1]
    assert records[1].duplicate_of == 0 and records[3].duplicate_of == 0
    assert all(r.duplicate_of == 0 for r in records)


def test_duplicate_of_lowest_kept():
    a = [1] * 12
    records = [detection(0, 4, 0, a), detection(1, 0, 1, a), detection(2, 0, 3, a)]
    apply_duplicates(records)
    assert [r.status for r in records] == [0, 0, 3]
    assert records[2].duplicate_of == 0


def spec_codes(title):
    """{name: code} of the Status or Reason table of the interface specification."""
    text = (pathlib.Path(__file__).resolve().parents[2] / "doc" / "interface.rst").read_text()
    block = re.split(r"\n\n(?=\S)", text.split(f".. list-table:: {title}\n", 1)[1])[0]
    rows = re.findall(r"\* - (\d+)\n\s+- ``(\w+)``", block)
    return {name: int(code) for code, name in rows}


def test_codes_match_specification():
    assert spec_codes("Status") == STATUS
    reasons = spec_codes("Reason")
    assert len(reasons) == 13
    assert reasons == {name: code for name, code in REASON.items() if code}
