# Result records

from dataclasses import dataclass, field, fields

STATUS = {"DETECTED": 0, "NOT_FOUND": 1, "SCREENED": 2, "DUPLICATE": 3, "INVALID": 4,
          "REJECTED": 5}
REASON = {"NONE": 0, "NO_SLOT": 1, "LATE_TRIGGER": 2, "DEADLINE": 3, "IN_FLIGHT": 4,
          "WINDOW": 5, "EMPTY": 6, "TOO_MANY": 7, "K_OVER_E": 8, "CCE_RANGE": 9, "AL": 10,
          "SIZE": 11, "INCOMPLETE": 12, "UNDECIDED": 13}
STATUS_NAME = {v: k for k, v in STATUS.items()}
REASON_NAME = {v: k for k, v in REASON.items()}
PAYLOAD_MAX = 140
MASK64 = (1 << 64) - 1

# Beat 0 fields as (name, low bit, width)
HEAD = [("status", 0, 4), ("reason", 4, 4), ("carrier", 8, 2), ("attempt", 10, 6),
        ("candidate", 16, 6), ("size_index", 22, 2), ("first_cce", 24, 7), ("last", 31, 1),
        ("al_code", 32, 3), ("size", 35, 8), ("rnti_index", 43, 3), ("duplicate_of", 47, 6),
        ("list_log", 53, 3), ("reject_count", 56, 8)]


@dataclass
class Record:
    status: int = 0
    reason: int = 0
    carrier: int = 0
    attempt: int = 0
    candidate: int = 0
    size_index: int = 0
    first_cce: int = 0
    last: int = 0
    al_code: int = 0
    size: int = 0
    rnti_index: int = 0
    duplicate_of: int = 0
    list_log: int = 0
    reject_count: int = 0
    timestamp: int = 0
    metric: int = 0
    predicted: int = 0
    measured: int = 0
    payload: list = field(default_factory=list)

    def pack(self):
        head = 0
        for name, low, width in HEAD:
            value = int(getattr(self, name))
            if value >> width:
                raise ValueError(f"{name}={value} does not fit {width} bits")
            head |= value << low

        # Payload bits a_i from bit 16 of beat 2 upward
        payload = 0
        for i, bit in enumerate(self.payload[:PAYLOAD_MAX]):
            payload |= (int(bit) & 1) << i
        stream = (self.measured & 0xFFFF) | payload << 16
        beat1 = (self.timestamp & 0xFFFFFFFF) | (self.metric & 0xFFFF) << 32 \
            | (self.predicted & 0xFFFF) << 48
        return [head, beat1, stream & MASK64, stream >> 64 & MASK64, stream >> 128 & MASK64]

    @classmethod
    def unpack(cls, beats):
        if len(beats) != 5:
            raise ValueError("a record is five beats")
        record = cls()
        for name, low, width in HEAD:
            setattr(record, name, beats[0] >> low & ((1 << width) - 1))
        record.timestamp = beats[1] & 0xFFFFFFFF
        record.metric = beats[1] >> 32 & 0xFFFF
        record.predicted = beats[1] >> 48 & 0xFFFF
        stream = beats[2] | beats[3] << 64 | beats[4] << 128
        record.measured = stream & 0xFFFF
        record.payload = [(stream >> (16 + i)) & 1 for i in range(PAYLOAD_MAX)]
        return record

    def cce_range(self):
        return self.first_cce, self.first_cce + (1 << self.al_code)

    def same_fields(self, other):
        return all(getattr(self, f.name) == getattr(other, f.name) for f in fields(self))


def overlap(first, second):
    return first[0] < second[1] and second[0] < first[1]


def apply_duplicates(records):
    """Mark duplicate detections of one list, records in attempt order."""
    kept = []
    for record in records:
        if record.status != STATUS["DETECTED"]:
            continue
        payload = list(record.payload[:record.size])
        earlier = [k for k in kept
                   if k.rnti_index == record.rnti_index and k.size == record.size
                   and list(k.payload[:k.size]) == payload
                   and overlap(k.cce_range(), record.cce_range())]
        if earlier:
            record.status = STATUS["DUPLICATE"]
            record.duplicate_of = min(k.attempt for k in earlier)
        else:
            kept.append(record)
    return records
