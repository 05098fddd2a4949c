import numpy as np

import cm_layout as lay
import wpath_vectors


def test_small_vectors(tmp_path):
    path = tmp_path / "wpath.txt"
    sets = wpath_vectors.write_vectors(lay.SMALL, np.random.default_rng(1), str(path))
    lines = path.read_text().splitlines()
    assert lines[0] == f"P 4 8 {len(sets)} {wpath_vectors.THROUGHPUT_SETS}"
    kinds = [line.split()[0] for line in lines]
    assert kinds.count("SET") == len(sets)
    assert kinds.count("Q") == kinds.count("W") == 8 * len(sets)
    assert kinds.count("A") == kinds.count("L") == 4 * len(sets)
    # every layer count appears, and some sets are erased
    masks = {bin((item["info"] >> (3 + wpath_vectors.TAG_W)) & 0xF).count("1") for item in sets}
    assert masks == {1, 2, 3, 4}
    assert any(item["wset"].erased for item in sets)
    assert wpath_vectors.SC_W == 124


def test_scalar_packing():
    class Fake:
        wexp = [-2, 5]
        mu = [0xFFFF, 1]
        var = [0xABCDEF, 3]
        sinr = [0x12345678, 0]
        unb = [0x4000, 0x7FFF]
        uexp = [17, 63]
        llr_mult = [0x8000, 0]
        llr_shift = [9, 31]
        drop = 0b10
    word = wpath_vectors.scalar_word(Fake, 2)
    first = word & ((1 << 124) - 1)
    assert first & 0xFF == 0xFE
    assert (first >> 8) & 0xFFFF == 0xFFFF
    assert (first >> 24) & 0xFFFFFF == 0xABCDEF
    assert (first >> 48) & 0xFFFFFFFF == 0x12345678
    assert (first >> 123) & 1 == 0
    second = word >> 124
    assert (second >> 96) & 0x3F == 63 and (second >> 118) & 0x1F == 31 and (second >> 123) & 1 == 1
