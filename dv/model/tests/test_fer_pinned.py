from dv.model.fer import PINNED_CASES, PINNED_NAMES, PINNED_STREAM, pinned_found

# The frames of make fer-pinned at its default seed and frame count
FRAMES = 200
SEED = 1
FAST_SHARE_MIN = 0.97


def test_pinned_inputs_found_by_the_peer_and_the_fast_modes(capsys):
    for case, (A, E, share) in enumerate(PINNED_CASES):
        found = dict(zip(PINNED_NAMES, pinned_found((A, E, share, FRAMES, (SEED, PINNED_STREAM, case, 0)))))
        with capsys.disabled():
            print(f"\nA = {A}, E = {E}, signs wrong with probability {share}: "
                  + ", ".join(f"{name} {count} of {FRAMES}" for name, count in found.items()))
        assert found["float list-8"] == FRAMES
        assert min(found["fast"], found["adaptive fast"]) >= FAST_SHARE_MIN * FRAMES
