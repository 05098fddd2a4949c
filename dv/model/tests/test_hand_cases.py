import glob
import os

import pytest

import cm_layout as lay

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def parse(path):
    memory, host, expect, params = {}, [], [], None
    for line in open(path):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if fields[0] == "P":
            params = lay.Params(*[int(v) for v in fields[1:5]])
        elif fields[0] == "M":
            base = int(fields[1], 16)
            for offset, value in enumerate(bytes.fromhex(fields[2])):
                memory[base + offset] = value
        elif fields[0] == "H":
            host.append(fields[1:])
        elif fields[0] == "E" and fields[1] == "B":
            expect.append((int(fields[2], 16), bytes.fromhex(fields[3])))
    return params, memory, host, expect


def slots_of(path):
    params, memory, host, expect = parse(path)
    regs, heads = {}, []
    for words in host:
        if words[0] == "W":
            offset, value = int(words[1], 16), int(words[2], 16)
            regs[offset] = value
            if offset == lay.REG["RING_HEAD"]:
                heads.append(value)
        if words[0] in ("SOFT_RESET", "HARD_RESET"):
            return params, [], expect
    base = regs.get(lay.REG["RING_BASE_LO"], 0) | (regs.get(lay.REG["RING_BASE_HI"], 0) << 32)
    size = regs.get(lay.REG["RING_SIZE"], 1)
    slots = []
    for index in range(max(heads, default=0)):
        addr = lay.ring_entry_address(base & ~0x3FF, index, size, lay.DESC_BYTES)
        data = bytes(memory.get(addr + i, 0) for i in range(lay.DESC_HDR_BYTES + params.allocs * 32))
        slots.append(lay.decode_descriptor(data, params))
    return params, slots, expect


@pytest.mark.parametrize("path", sorted(glob.glob(os.path.join(CASES, "*.txt"))), ids=os.path.basename)
def test_report_headers_agree_with_validation(path):
    params, slots, expect = slots_of(path)
    checked = 0
    expected_by_addr = dict(expect)
    for slot in slots:
        result = lay.validate(slot, params)
        if result.refused:
            continue
        for index, (alloc, res) in enumerate(zip(slot.allocs, result.results)):
            seen = expected_by_addr.get(alloc.report_addr)
            if seen is None or len(seen) < 16:
                continue
            word0 = int.from_bytes(seen[0:4], "little")
            count = int.from_bytes(seen[8:12], "little")
            # an admitted allocation of a slot with a deadline may report the abort instead
            reasons = {res.reason}
            if res.cls == lay.ACTIVE and slot.deadline:
                reasons.add(lay.RS_ABORTED)
            assert (word0 >> 24) in reasons, (os.path.basename(path), slot.slot_id, index)
            assert word0 & 0xFFFF == slot.slot_id
            assert count == res.count, (os.path.basename(path), slot.slot_id, index)
            checked += 1
    if not checked:
        pytest.skip("no report header expected in this case")
