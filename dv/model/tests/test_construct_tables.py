"""The constructor's expected node types against the model's type map."""

from pathlib import Path

from dv.model import fast
from dv.model.polar import downlink_code

ROOT = Path(__file__).resolve().parents[3]
TABLES = ROOT / "dv/tests/cases/construct/tables.txt"
TYPE_BITS = 3


def read_tables():
    for line in TABLES.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        yield int(fields[0]), int(fields[1]), int(fields[3]), int(fields[7], 16), int(fields[10], 16)


def test_constructor_node_types_follow_the_model():
    checked = 0
    for A, E, error, frozen, packed in read_tables():
        code = downlink_code(A, E)
        assert code.usable != bool(error), (A, E)
        if error:
            mask = [bool(frozen >> q & 1) for q in range(fast.N_MAX)]
        else:
            mask = code.frozen
        expected = fast.node_types(mask)
        got = [packed >> (TYPE_BITS * i) & ((1 << TYPE_BITS) - 1) for i in range(fast.NODE_COUNT)]
        assert got == [int(t) for t in expected], (A, E)
        checked += 1
    assert checked > 1000
