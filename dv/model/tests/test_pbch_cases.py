import functools
import operator

from dv.model.gen_pbch_cases import OUT, case_text
from dv.model.pbch_combine import difference_code_word


def test_case_file_is_current():
    assert OUT.read_text() == case_text(), "rerun python3 -m dv.model.gen_pbch_cases"


def test_case_file_content():
    rows = [line.split() for line in OUT.read_text().splitlines() if not line.startswith("#")]
    kinds = [row[0] for row in rows]
    assert kinds.count("interleaver") == 56 and kinds.count("position") == 56 and kinds.count("crc") == 32
    words = {int(row[1], 16): int(row[2], 16) for row in rows if row[0] == "word"}
    assert len(words) >= 300
    assert words[0] == 0
    assert {1 << i for i in range(32)} | {0xFFFFFFFF} <= set(words)

    # The example of the Decoding rules page
    first = words[1]
    assert bin(first).count("1") == 224
    assert [n for n in range(512) if first >> n & 1][:8] == [0, 1, 2, 3, 5, 8, 12, 13]
    crc = {int(row[1]): int(row[2], 16) for row in rows if row[0] == "crc"}
    assert crc[0] == 0b1110_0011_0001_1000_1100_0010

    # Linearity over the file
    assert words[0xFFFFFFFF] == functools.reduce(operator.xor, [words[1 << i] for i in range(32)])
    mask = difference_code_word(0x80000001)
    assert sum(1 << n for n in range(512) if mask[n]) == words[1] ^ words[1 << 31]
