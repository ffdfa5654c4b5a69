# Error-rate targets of the test target: fixed point within 0.2 dB of float list-8 at FER 1e-2, in every mode and for PBCH combining
import os

from dv.model import fer


def test_fer_gap_levels_4_and_8(capsys):
    code = fer.main(["--adaptive", "--jobs", str(min(4, os.cpu_count() or 1))])
    with capsys.disabled():
        print("\n" + capsys.readouterr().out)
    assert code == 0


def test_fer_gap_pbch_combining(capsys):
    code = fer.main(["--configs", "none", "--combine", "--jobs", str(min(4, os.cpu_count() or 1))])
    with capsys.disabled():
        print("\n" + capsys.readouterr().out)
    assert code == 0
