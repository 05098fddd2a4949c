import numpy as np
import pytest

import cm_channel as chan
import cm_layout as lay


def qpsk(p0, nprb, layers, bitmap=0x3FFB, base=0x1000, report=0x8000, **fields):
    return lay.Alloc(p0=p0, nprb=nprb, layers=layers, mod=fields.pop("mod", lay.MOD_QPSK), bitmap=bitmap,
                     llr_base=base, report_addr=report, **fields)


def test_llr_counts():
    assert lay.llr_count(qpsk(1, 2, [0])) == 624  # 12 x 2 x 1 x 2 x 13
    assert lay.llr_count(qpsk(0, 273, [0, 1, 2, 3], mod=lay.MOD_QAM256)) == 12 * 273 * 4 * 8 * 13
    assert lay.llr_count(qpsk(0, 1, [0], bitmap=0b11, mod=lay.MOD_PI2BPSK)) == 24


def test_chunk_addresses():
    alloc = qpsk(3, 4, [2, 0], mod=lay.MOD_QAM16, base=0x10000)
    # chunk 12 nu Qm = 96 bytes, data symbol j = 2 and PRB 5: (2 x 4 + 2) x 96 = 960
    assert lay.chunk_bytes(alloc) == 96
    assert lay.chunk_address(alloc, 2, 5) == 0x10000 + 960
    tp = qpsk(0, 5, [1], mod=lay.MOD_QAM64, base=0x20000, tp=True)
    assert lay.chunk_bytes(tp) == 360
    assert lay.chunk_address(tp, 3) == 0x20000 + 1080


def test_descriptor_encoding_roundtrip():
    params = lay.SMALL
    allocs = [qpsk(1, 2, [3, 1], mod=lay.MOD_QAM64, base=0x12_3456_7840, report=0xFF_0000_0040, tp=False),
              qpsk(0, 6, [2], bitmap=0x1555, mod=lay.MOD_PI2BPSK, tp=True)]
    slot = lay.Slot(slot_id=0xBEEF, allocs=allocs, nupd=2, s0=3, s1=10, deadline=0x1_2345_6789,
                    sample_base=0xAB_0000_0000, exponent_base=0x40, estimate_base=0x1000, health_address=0x88)
    data = lay.encode_descriptor(slot, params)
    assert len(data) == 64 + 24 * 32
    # word 0: slot id, allocation count, update count
    assert data[0:4] == bytes([0xEF, 0xBE, 0x02, 0x02])
    assert data[4:8] == bytes([0x03, 0x0A, 0x00, 0x00])
    assert int.from_bytes(data[8:16], "little") == 0x1_2345_6789
    # allocation 0 word 1: layers 3 and 1, two layers, 64QAM
    assert int.from_bytes(data[64 + 4:64 + 8], "little") == 0x13 | (2 << 16) | (3 << 20)
    assert int.from_bytes(data[64:68], "little") == 1 | (2 << 16)
    assert int.from_bytes(data[96 + 4:96 + 8], "little") == 0x2 | (1 << 16) | (1 << 24)
    back = lay.decode_descriptor(data, params)
    assert back.slot_id == 0xBEEF and back.nupd == 2 and (back.s0, back.s1) == (3, 10)
    assert back.sample_base == 0xAB_0000_0000 and back.health_address == 0x88
    assert [a.layers for a in back.allocs] == [[3, 1], [2]]
    assert back.allocs[0].llr_base == 0x12_3456_7840 and back.allocs[1].tp


def reasons(slot, params=lay.SMALL):
    return [(r.cls, r.reason) for r in lay.validate(slot, params).results]


def test_malformed_reasons():
    allocs = [
        qpsk(5, 2, [0]),  # p0 + N above PRBS
        qpsk(0, 0, [0]),  # N zero
        qpsk(0, 1, [0], nu=0),
        qpsk(0, 1, [0, 1, 2, 3], nu=5),
        qpsk(0, 1, [4]),
        qpsk(0, 1, [0], mod=5),
        qpsk(0, 1, [0], bitmap=0),
        qpsk(0, 1, [0], bitmap=0x3FFF),
        qpsk(0, 1, [0], base=0x1010),
        qpsk(0, 1, [0], report=0x8020),
        qpsk(0, 1, [0], base=(1 << 40) - 256),  # base + 312 above 2^40
        qpsk(0, 6, [0], bitmap=0x2000),
    ]
    slot = lay.Slot(slot_id=1, allocs=allocs)
    assert reasons(slot) == [("malformed", 1), ("malformed", 1), ("malformed", 2), ("malformed", 2),
                             ("malformed", 2), ("malformed", 3), ("malformed", 4), ("malformed", 4),
                             ("malformed", 5), ("malformed", 5), ("malformed", 5), ("active", 0)]
    assert [r.count for r in lay.validate(slot, lay.SMALL).results][:2] == [0, 0]


def test_rejections_in_descriptor_order():
    allocs = [
        qpsk(0, 3, [0, 1]),
        qpsk(2, 2, [1]),  # layer 1 taken on PRB 2
        qpsk(3, 1, [1]),  # PRB 3 is free of layer 1
        qpsk(4, 1, [2, 2]),  # repeated
        qpsk(4, 1, [2, 3], mod=lay.MOD_PI2BPSK),
        qpsk(5, 1, [2, 3], tp=True),
        qpsk(4, 2, [3], tp=True),
    ]
    slot = lay.Slot(slot_id=2, allocs=allocs)
    assert reasons(slot) == [("active", 0), ("zfill", 16), ("active", 0), ("zfill", 17), ("zfill", 18),
                             ("zfill", 19), ("active", 0)]
    counts = [r.count for r in lay.validate(slot, lay.SMALL).results]
    assert counts[1] == 12 * 2 * 1 * 2 * 13


def test_transform_precoding_size_and_capacity():
    params = lay.PRODUCTION
    allocs = [qpsk(0, 7, [0], tp=True), qpsk(0, 270, [1], tp=True), qpsk(270, 3, [2], tp=True),
              qpsk(270, 2, [3], tp=True)]
    slot = lay.Slot(slot_id=3, allocs=allocs)
    # 7 is not 2^a 3^b 5^c; 270 + 3 = 273 fits the store; 2 more PRBs do not
    assert reasons(slot, params) == [("zfill", 20), ("active", 0), ("active", 0), ("zfill", 21)]


@pytest.mark.parametrize("nupd,s0,s1,bad", [(1, 2, 0, False), (2, 2, 11, False), (2, 7, 7, True),
                                            (2, 11, 2, True), (3, 2, 11, True), (0, 2, 11, True),
                                            (1, 14, 0, True), (2, 2, 14, True), (1, 13, 15, False)])
def test_header_faults(nupd, s0, s1, bad):
    slot = lay.Slot(slot_id=4, allocs=[qpsk(0, 1, [0]), qpsk(0, 1, [5])], nupd=nupd, s0=s0, s1=s1)
    result = lay.validate(slot, lay.SMALL)
    assert result.header_fault == bad
    if bad:
        assert result.status == lay.ST_BAD_HEADER
        assert reasons(slot) == [("zfill", 22), ("malformed", 2)]
    else:
        assert result.status == lay.ST_OK


def test_refused_slots():
    slot = lay.Slot(slot_id=5, allocs=[qpsk(0, 1, [0])], nalloc=25)
    result = lay.validate(slot, lay.SMALL)
    assert result.refused and result.status == lay.ST_TOO_MANY and not result.results
    assert lay.validate(slot, lay.SMALL, desc_error=True).status == lay.ST_DESC_ERR


def test_update_selection_and_schedule():
    slot = lay.Slot(slot_id=6, nupd=2, s0=1, s1=2, allocs=[
        qpsk(0, 1, [0], bitmap=0b1111111111000),  # symbols 3..12: update 1 only
        qpsk(2, 1, [1], bitmap=0b11),  # symbols 0 and 1: update 0 only
        qpsk(3, 2, [2], bitmap=0b1001),  # both updates
    ])
    assert [lay.update_of_symbol(slot, s) for s in range(4)] == [0, 0, 1, 1]
    result = lay.validate(slot, lay.SMALL)
    commands = lay.prb_schedule(slot, result, wseq_base=0xFFFF)
    assert [c.prb for c in commands] == [0, 2, 3, 4]
    assert [c.upd_mask for c in commands] == [2, 1, 3, 3]
    assert [c.wseq for c in commands] == [0xFFFF, 0, 1, 3]
    assert commands[0].first and commands[-1].last
    assert commands[2].owner == {2: 2} and commands[2].alloc_map == 4
    one = lay.Slot(slot_id=7, nupd=1, s0=13, s1=0, allocs=[])
    assert all(lay.update_of_symbol(one, s) == 0 for s in range(14))


def test_memory_addresses():
    small, prod = lay.SMALL, lay.PRODUCTION
    assert small.record_bytes == 160 and prod.record_bytes == 74 * 64
    assert lay.sample_address(small, 0x1000, 2, 3, 4, 5) == 0x1000 + ((2 * 6 + 3) * 12 + 4) * 32 + 20
    assert lay.prb_symbol_sample_range(prod, 0, 1, 0)[1] == 48 * 64
    assert lay.exponent_address(prod, 0x40, 13, 272) == 0x40 + (13 * 273 + 272) * 64
    assert lay.estimate_address(prod, 0, 1, 5) == (273 + 5) * 4736


def test_estimate_record_packing():
    params = lay.SMALL
    h = [[(k * 100 + a, -(k * 100 + a)) for a in range(8)] for k in range(4)]
    exps = [[(k + a) % 16 for a in range(8)] for k in range(4)]
    codes = [0x0800 | a for a in range(8)]
    record = lay.pack_estimate_record(params, h, exps, codes)
    assert len(record) == 160
    # H of layer 2, antenna 5 at (2 x 8 + 5) x 4 = 84
    assert int.from_bytes(record[84:86], "little", signed=True) == 205
    assert int.from_bytes(record[86:88], "little", signed=True) == -205
    # exponent nibble of layer 2, antenna 5 at 128 + 21 / 2, high half
    assert record[128 + 10] >> 4 == 7
    assert record[128 + 10] & 0xF == 6
    assert int.from_bytes(record[144 + 6:146 + 6], "little") == 0x0803


def test_noise_codes():
    assert lay.noise_value(0x0800 | 5) == 5 * 4
    assert lay.noise_value(lay.noise_code(65536.0)) == 65536
    for variance in (1.0, 3.3, 1234.0, 65536.0 * 7.7, 2.0 ** 40):
        value = lay.noise_value(lay.noise_code(variance))
        assert abs(value - variance) <= max(0.5, variance / 2048)


def test_front_end_exponents():
    rng = np.random.default_rng(5)
    front = chan.FrontEnd(lay.SMALL, rng)
    y = np.zeros((12, 8), complex)
    y[:, 0] = 1000.0
    y[:, 1] = 40000.0 - 70000.0j
    front.write(3, 2, y)
    assert list(front.exp[3, 2, :2]) == [0, 2]
    beat = front.exponent_bytes(3, 2)
    assert beat[0] == 0x20 and len(beat) == 8
    raw = front.sample_bytes(3, 2)
    assert int.from_bytes(raw[4:6], "little", signed=True) == 10000
    assert int.from_bytes(raw[6:8], "little", signed=True) == -17500


def test_report_and_completion_words():
    words = lay.report_header_words(0x1234, 23, lay.RS_ABORTED, lay.RF_ABORTED, 624, 100)
    assert lay.pack_words(words)[:4] == bytes([0x34, 0x12, 0x17, 0x20])
    assert lay.cqe_word0(0x55, lay.ST_BAD_HEADER, 24) == 0x55 | (4 << 16) | (24 << 24)
    assert lay.ring_entry_address(0x400, 17, 16, 1024) == 0x400 + 1024
