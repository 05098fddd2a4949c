import math
from dataclasses import dataclass, field

# SIZES AND CODES
SYMBOLS = 14
SUBCARRIERS = 12
DESC_BYTES = 1024
DESC_HDR_BYTES = 64
ALLOC_REC_BYTES = 32
REPORT_BYTES = 128
CQE_BYTES = 32
ADDR_LIMIT = 1 << 40
TP_STORE_PRBS = 273

MOD_PI2BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256 = range(5)
QM = {MOD_PI2BPSK: 1, MOD_QPSK: 2, MOD_QAM16: 4, MOD_QAM64: 6, MOD_QAM256: 8}
NORM = {MOD_PI2BPSK: 2, MOD_QPSK: 2, MOD_QAM16: 10, MOD_QAM64: 42, MOD_QAM256: 170}
MOD_NAME = {MOD_PI2BPSK: "pi/2-bpsk", MOD_QPSK: "qpsk", MOD_QAM16: "16qam",
            MOD_QAM64: "64qam", MOD_QAM256: "256qam"}

RS_OK = 0
RS_BAD_PRB = 1
RS_BAD_LAYERS = 2
RS_BAD_MOD = 3
RS_BAD_BITMAP = 4
RS_BAD_ADDR = 5
RS_LAYER_CONFLICT = 16
RS_LAYER_REPEAT = 17
RS_BPSK_LAYERS = 18
RS_TP_LAYERS = 19
RS_TP_SIZE = 20
RS_TP_CAPACITY = 21
RS_SLOT_HEADER = 22
RS_ABORTED = 32

ST_OK = 0
ST_ABORTED = 1
ST_DESC_ERR = 2
ST_TOO_MANY = 3
ST_BAD_HEADER = 4

ACTIVE, ZFILL, MALFORMED = "active", "zfill", "malformed"

# REPORT FLAGS
RF_ABORTED = 1 << 0
RF_ZFILL = 1 << 1
RF_MALFORMED = 1 << 2
RF_ERASED = 1 << 3
RF_DROP_LO = 4
RF_NFLOOR = 1 << 8
RF_WRERR = 1 << 9
RF_POWER_BURST = 1 << 10
RF_DIST_BURST = 1 << 11
RF_FALLBACK = 1 << 12
RF_VIRTUAL_DROP = 1 << 13
RF_KP_LO = 16

# COMPLETION FLAGS
CF_ABORTED = 1 << 0
CF_ERASED = 1 << 1
CF_WRERR = 1 << 2
CF_DROPPED = 1 << 3
CF_ZFILL = 1 << 4
CF_MALFORMED = 1 << 5
CF_FALLBACK = 1 << 6

# REGISTERS
REG = {
    "ID": 0x000, "PARAM0": 0x004, "PARAM1": 0x008, "CTRL": 0x010, "STATUS": 0x014,
    "IRQ_STATUS": 0x018, "IRQ_ENABLE": 0x01C, "RING_BASE_LO": 0x020, "RING_BASE_HI": 0x024,
    "RING_SIZE": 0x028, "RING_HEAD": 0x02C, "RING_TAIL": 0x030, "CQ_BASE_LO": 0x040,
    "CQ_BASE_HI": 0x044, "CQ_SIZE": 0x048, "CQ_HEAD": 0x04C, "CQ_TAIL": 0x050,
    "CLIP_THRESH": 0x060, "DEAD_THRESH": 0x064, "BURST_THRESH": 0x068, "NOISE_FLOOR": 0x06C,
    "RD_TIMEOUT": 0x070, "EVM_THRESH": 0x074, "CYCLE_LO": 0x078, "CYCLE_HI": 0x07C,
    "SLOTS_DONE": 0x080, "SLOTS_ABORTED": 0x084, "LAST_DURATION": 0x088,
}
ID_VALUE = 0x434D0100


@dataclass
class Params:
    layers: int = 4
    antennas: int = 8
    prbs: int = 6
    allocs: int = 24

    @property
    def beat(self):
        return self.antennas

    @property
    def record_bytes(self):
        nl, na = self.layers, self.antennas
        return (4 * nl + nl // 2 + 2) * na


SMALL = Params(4, 8, 6, 24)
FEW_ALLOCS = Params(4, 8, 6, 4)
TWO_LAYERS = Params(2, 8, 6, 4)
PRODUCTION = Params(16, 64, 273, 24)


@dataclass
class Alloc:
    p0: int
    nprb: int
    layers: list
    mod: int
    bitmap: int
    llr_base: int
    report_addr: int
    tp: bool = False
    nu: int = None  # encoded layer count, defaults to len(layers)

    def __post_init__(self):
        self.layers = [int(layer) for layer in self.layers]
        if self.nu is None:
            self.nu = len(self.layers)


@dataclass
class Slot:
    slot_id: int
    allocs: list
    nupd: int = 1
    s0: int = 2
    s1: int = 11
    deadline: int = 0
    sample_base: int = 0
    exponent_base: int = 0
    estimate_base: int = 0
    health_address: int = 0
    nalloc: int = None  # encoded allocation count, defaults to len(allocs)
    residual_base: int = 0
    k_max: int = 0
    gamma: int = 0  # UQ4.12 code

    def __post_init__(self):
        if self.nalloc is None:
            self.nalloc = len(self.allocs)

    @property
    def irc(self):
        return self.k_max != 0 and self.gamma != 0


# ENCODING
def _put(buf, offset, value, nbytes):
    buf[offset:offset + nbytes] = (value & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "little")


def encode_alloc(alloc):
    rec = bytearray(ALLOC_REC_BYTES)
    layer_field = 0
    for position, layer in enumerate(alloc.layers[:4]):
        layer_field |= (layer & 0xF) << (4 * position)
    _put(rec, 0, (alloc.p0 & 0x1FF) | ((alloc.nprb & 0x1FF) << 16), 4)
    word1 = layer_field | ((alloc.nu & 7) << 16) | ((alloc.mod & 7) << 20) | (int(alloc.tp) << 24)
    _put(rec, 4, word1, 4)
    _put(rec, 8, alloc.bitmap & 0x3FFF, 4)
    _put(rec, 16, alloc.llr_base, 8)
    _put(rec, 24, alloc.report_addr, 8)
    return bytes(rec)


def encode_descriptor(slot, params):
    desc = bytearray(DESC_HDR_BYTES + params.allocs * ALLOC_REC_BYTES)
    _put(desc, 0, (slot.slot_id & 0xFFFF) | ((slot.nalloc & 0xFF) << 16) | ((slot.nupd & 0xF) << 24), 4)
    _put(desc, 4, (slot.s0 & 0xF) | ((slot.s1 & 0xF) << 8), 4)
    _put(desc, 8, slot.deadline, 8)
    _put(desc, 16, slot.sample_base, 8)
    _put(desc, 24, slot.exponent_base, 8)
    _put(desc, 32, slot.estimate_base, 8)
    _put(desc, 40, slot.health_address, 8)
    _put(desc, 48, slot.residual_base, 8)
    _put(desc, 56, (slot.k_max & 0xF) | ((slot.gamma & 0xFFFF) << 16), 4)
    for index, alloc in enumerate(slot.allocs[:params.allocs]):
        start = DESC_HDR_BYTES + index * ALLOC_REC_BYTES
        desc[start:start + ALLOC_REC_BYTES] = encode_alloc(alloc)
    return bytes(desc)


def decode_descriptor(data, params):
    word = lambda offset: int.from_bytes(data[offset:offset + 4], "little")
    dword = lambda offset: int.from_bytes(data[offset:offset + 8], "little")
    w0 = word(0)
    slot = Slot(slot_id=w0 & 0xFFFF, allocs=[], nupd=(w0 >> 24) & 0xF, s0=word(4) & 0xF,
                s1=(word(4) >> 8) & 0xF, deadline=dword(8), sample_base=dword(16) & (ADDR_LIMIT - 1),
                exponent_base=dword(24) & (ADDR_LIMIT - 1), estimate_base=dword(32) & (ADDR_LIMIT - 1),
                health_address=dword(40) & (ADDR_LIMIT - 1), nalloc=(w0 >> 16) & 0xFF,
                residual_base=dword(48) & (ADDR_LIMIT - 1), k_max=word(56) & 0xF, gamma=word(56) >> 16)
    for index in range(min(slot.nalloc, params.allocs)):
        base = DESC_HDR_BYTES + index * ALLOC_REC_BYTES
        a0, a1, a2 = word(base), word(base + 4), word(base + 8)
        nu = (a1 >> 16) & 7
        layers = [(a1 >> (4 * position)) & 0xF for position in range(4)]
        slot.allocs.append(Alloc(p0=a0 & 0x1FF, nprb=(a0 >> 16) & 0x1FF, layers=layers[:max(nu, 0)],
                                 mod=(a1 >> 20) & 7, bitmap=a2 & 0x3FFF,
                                 llr_base=dword(base + 16) & (ADDR_LIMIT - 1),
                                 report_addr=dword(base + 24) & (ADDR_LIMIT - 1),
                                 tp=bool((a1 >> 24) & 1), nu=nu))
    return slot


# COUNTS AND ADDRESSES
def popcount(value):
    return bin(value).count("1")


def data_symbols(bitmap):
    return [symbol for symbol in range(SYMBOLS) if (bitmap >> symbol) & 1]


def llr_count(alloc):
    return 12 * alloc.nprb * alloc.nu * QM[alloc.mod] * popcount(alloc.bitmap)


def chunk_bytes(alloc):
    if alloc.tp:
        return 12 * alloc.nprb * QM[alloc.mod]
    return 12 * alloc.nu * QM[alloc.mod]


def chunk_address(alloc, j, prb=None):
    """Address of the chunk of data symbol j (and PRB prb for CP-OFDM)."""
    if alloc.tp:
        return alloc.llr_base + j * chunk_bytes(alloc)
    return alloc.llr_base + (j * alloc.nprb + (prb - alloc.p0)) * chunk_bytes(alloc)


def update_of_symbol(slot, symbol):
    if slot.nupd == 1 or 2 * symbol <= slot.s0 + slot.s1:
        return 0
    return 1


def is_235_smooth(n):
    if n < 1:
        return False
    for factor in (2, 3, 5):
        while n % factor == 0:
            n //= factor
    return n == 1


# VALIDATION
@dataclass
class AllocResult:
    cls: str
    reason: int
    count: int


@dataclass
class SlotResult:
    status: int
    refused: bool
    header_fault: bool
    results: list = field(default_factory=list)


def malformed_reason(alloc, params):
    """Lowest malformed reason code that applies, 0 if the record is well formed."""
    if alloc.nprb == 0 or alloc.p0 + alloc.nprb > params.prbs:
        return RS_BAD_PRB
    if alloc.nu == 0 or alloc.nu > 4 or any(layer >= params.layers for layer in alloc.layers[:alloc.nu]):
        return RS_BAD_LAYERS
    if alloc.mod > 4:
        return RS_BAD_MOD
    if alloc.bitmap & 0x3FFF == 0 or popcount(alloc.bitmap & 0x3FFF) == 14:
        return RS_BAD_BITMAP
    if alloc.llr_base % 64 or alloc.report_addr % 64 or alloc.llr_base + llr_count(alloc) > ADDR_LIMIT:
        return RS_BAD_ADDR
    return 0


def header_fault(slot):
    if slot.nupd not in (1, 2) or slot.s0 > 13:
        return True
    if slot.irc and (slot.k_max > 12 or slot.residual_base & 0x3F):
        return True
    return slot.nupd == 2 and (slot.s1 > 13 or slot.s0 >= slot.s1)


def overlaps(a, b):
    return a.p0 < b.p0 + b.nprb and b.p0 < a.p0 + a.nprb


def validate(slot, params, desc_error=False):
    """Sort the allocations of a slot into classes with reason codes and LLR counts."""
    if desc_error:
        return SlotResult(ST_DESC_ERR, True, False)
    if slot.nalloc > params.allocs:
        return SlotResult(ST_TOO_MANY, True, False)
    bad_header = header_fault(slot)
    result = SlotResult(ST_BAD_HEADER if bad_header else ST_OK, False, bad_header)
    admitted = []
    tp_prbs = 0
    for alloc in slot.allocs:
        reason = malformed_reason(alloc, params)
        if reason:
            result.results.append(AllocResult(MALFORMED, reason, 0))
            continue
        count = llr_count(alloc)
        if bad_header:
            result.results.append(AllocResult(ZFILL, RS_SLOT_HEADER, count))
            continue
        conflicts = []
        own = alloc.layers[:alloc.nu]
        if any(other for other in admitted if overlaps(alloc, other) and set(own) & set(other.layers[:other.nu])):
            conflicts.append(RS_LAYER_CONFLICT)
        if len(set(own)) != len(own):
            conflicts.append(RS_LAYER_REPEAT)
        if alloc.mod == MOD_PI2BPSK and alloc.nu > 1:
            conflicts.append(RS_BPSK_LAYERS)
        if alloc.tp and alloc.nu > 1:
            conflicts.append(RS_TP_LAYERS)
        if alloc.tp and not is_235_smooth(alloc.nprb):
            conflicts.append(RS_TP_SIZE)
        if alloc.tp and tp_prbs + alloc.nprb > TP_STORE_PRBS:
            conflicts.append(RS_TP_CAPACITY)
        if conflicts:
            result.results.append(AllocResult(ZFILL, min(conflicts), count))
            continue
        admitted.append(alloc)
        if alloc.tp:
            tp_prbs += alloc.nprb
        result.results.append(AllocResult(ACTIVE, RS_OK, count))
    return result


def active_allocs(slot, result):
    return [(index, alloc) for index, (alloc, res) in enumerate(zip(slot.allocs, result.results))
            if res.cls == ACTIVE]


# PRB SCHEDULE
@dataclass
class PrbCommand:
    prb: int
    sym_map: int
    upd_mask: int
    layer_mask: int
    alloc_map: int
    owner: dict
    wseq: int
    first: bool = False
    last: bool = False


def prb_schedule(slot, result, wseq_base=0):
    """PRB commands of a slot in issue order, with W set sequence numbers."""
    active = active_allocs(slot, result)
    commands = []
    wseq = wseq_base
    for prb in range(max((a.p0 + a.nprb for _, a in active), default=0)):
        on_prb = [(index, alloc) for index, alloc in active if alloc.p0 <= prb < alloc.p0 + alloc.nprb]
        if not on_prb:
            continue
        sym_map = 0
        layer_mask = 0
        alloc_map = 0
        owner = {}
        for index, alloc in on_prb:
            sym_map |= alloc.bitmap
            alloc_map |= 1 << index
            for layer in alloc.layers[:alloc.nu]:
                layer_mask |= 1 << layer
                owner[layer] = index
        upd_mask = 0
        for symbol in data_symbols(sym_map):
            upd_mask |= 1 << update_of_symbol(slot, symbol)
        commands.append(PrbCommand(prb, sym_map, upd_mask, layer_mask, alloc_map, owner, wseq))
        wseq = (wseq + popcount(upd_mask)) & 0xFFFF
    if commands:
        commands[0].first = True
        commands[-1].last = True
    return commands


# SLOT INPUT ADDRESSES
def sample_address(params, sample_base, symbol, prb, subcarrier, antenna):
    return sample_base + ((symbol * params.prbs + prb) * 12 + subcarrier) * 4 * params.antennas + 4 * antenna


def prb_symbol_sample_range(params, sample_base, symbol, prb):
    start = sample_address(params, sample_base, symbol, prb, 0, 0)
    return start, 48 * params.antennas


def exponent_address(params, exponent_base, symbol, prb):
    return exponent_base + (symbol * params.prbs + prb) * params.antennas


def estimate_address(params, estimate_base, update, prb):
    return estimate_base + (update * params.prbs + prb) * params.record_bytes


def estimate_sizes(params):
    nl, na = params.layers, params.antennas
    return 4 * nl * na, nl * na // 2, 2 * na


def pack_estimate_record(params, h_mant, h_exp, noise_codes):
    """Record bytes from H mantissas [layer][antenna] complex ints, exponents and noise codes."""
    nl, na = params.layers, params.antennas
    record = bytearray(params.record_bytes)
    for k in range(nl):
        for a in range(na):
            re, im = h_mant[k][a]
            offset = (k * na + a) * 4
            _put(record, offset, re, 2)
            _put(record, offset + 2, im, 2)
            nib = (4 * nl * na) + (k * na + a) // 2
            record[nib] |= (h_exp[k][a] & 0xF) << (4 * (a & 1))
    for a in range(na):
        _put(record, 4 * nl * na + nl * na // 2 + 2 * a, noise_codes[a], 2)
    return bytes(record)


def noise_value(code):
    return (code & 0x7FF) * 4 ** ((code >> 11) & 0x1F)


def noise_code(variance):
    """Code M 4^E nearest to variance with the largest mantissa that fits."""
    if variance <= 0:
        return 0
    exponent = 0
    while variance / 4 ** exponent > 2047.5 and exponent < 31:
        exponent += 1
    mantissa = int(math.floor(variance / 4 ** exponent + 0.5))
    mantissa = min(mantissa, 2047)
    return (exponent << 11) | mantissa


# REPORTS AND COMPLETION ENTRIES
def report_header_words(slot_id, index, reason, flags, count, forced_zero):
    return ((slot_id & 0xFFFF) | ((index & 0x1F) << 16) | ((reason & 0xFF) << 24), flags, count, forced_zero)


def pack_words(words):
    return b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


def cqe_word0(slot_id, status, nalloc):
    return (slot_id & 0xFFFF) | ((status & 0xFF) << 16) | ((nalloc & 0x1F) << 24)


def ring_entry_address(base, index, size, stride):
    return base + (index % size) * stride
