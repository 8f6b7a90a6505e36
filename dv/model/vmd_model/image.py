# =============================================================================
# image.py : memory images of descriptors, atoms, tables and lists
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import numeric

# -----------------------------------------------------------------------------
# Descriptor fields
# -----------------------------------------------------------------------------
DESC_BYTES  = 32
BEAT_BYTES  = 64

OP_LOAD_ATOMS     = 0x01
OP_LOAD_TABLE     = 0x02
OP_LOAD_TYPES     = 0x03
OP_RUN_PAIRS      = 0x04
OP_STORE_FORCES   = 0x05
OP_FENCE          = 0x06
OP_EXPORT_FORCES  = 0x07
OP_IMPORT_FORCES  = 0x08
OP_SPREAD_CHARGES = 0x0A
OP_STORE_GROUPS   = 0x0B

OPCODE_NAMES = {
    OP_LOAD_ATOMS: "LOAD_ATOMS",
    OP_LOAD_TABLE: "LOAD_TABLE",
    OP_LOAD_TYPES: "LOAD_TYPES",
    OP_RUN_PAIRS: "RUN_PAIRS",
    OP_STORE_FORCES: "STORE_FORCES",
    OP_FENCE: "FENCE",
    OP_EXPORT_FORCES: "EXPORT_FORCES",
    OP_IMPORT_FORCES: "IMPORT_FORCES",
    OP_SPREAD_CHARGES: "SPREAD_CHARGES",
    OP_STORE_GROUPS: "STORE_GROUPS",
}

IRQ_BIT     = 8
CLEAR_BIT   = 9
ENERGY_BIT  = 10
VIRIAL_BIT  = 11
GROUPS_BIT  = 13
ARG_LSB     = 16
ARG_BITS    = 7
COUNT_LSB   = 32
ADDRESS_LSB = 64
NPAIRS_LSB  = 128
FIRST_LSB   = 128
INDEX_LSB   = 192

FIELD_OPCODE  = 0xFF
FIELD_ARG     = ((1 << ARG_BITS) - 1) << ARG_LSB
FIELD_COUNT   = ((1 << 32) - 1) << COUNT_LSB
FIELD_ADDRESS = ((1 << 64) - 1) << ADDRESS_LSB
FIELD_NPAIRS  = ((1 << 32) - 1) << NPAIRS_LSB
FIELD_FIRST   = ((1 << 32) - 1) << FIRST_LSB
FIELD_INDEX   = ((1 << 64) - 1) << INDEX_LSB

# Bits each opcode uses; every other bit is reserved
USED_BITS = {
    OP_LOAD_ATOMS: FIELD_OPCODE | FIELD_COUNT | FIELD_ADDRESS,
    OP_LOAD_TABLE: FIELD_OPCODE | FIELD_ARG | FIELD_ADDRESS,
    OP_LOAD_TYPES: FIELD_OPCODE | FIELD_ARG | FIELD_ADDRESS,
    OP_RUN_PAIRS: FIELD_OPCODE | (1 << ENERGY_BIT) | (1 << VIRIAL_BIT) | (1 << GROUPS_BIT) | FIELD_COUNT
    | FIELD_ADDRESS | FIELD_NPAIRS,
    OP_STORE_FORCES: FIELD_OPCODE | (1 << CLEAR_BIT) | FIELD_ADDRESS,
    OP_FENCE: FIELD_OPCODE | (1 << IRQ_BIT),
    OP_EXPORT_FORCES: FIELD_OPCODE | (1 << CLEAR_BIT) | FIELD_COUNT | FIELD_ADDRESS | FIELD_FIRST,
    OP_IMPORT_FORCES: FIELD_OPCODE | FIELD_COUNT | FIELD_ADDRESS | FIELD_INDEX,
    OP_SPREAD_CHARGES: FIELD_OPCODE | FIELD_COUNT | FIELD_FIRST,
    OP_STORE_GROUPS: FIELD_OPCODE | (1 << CLEAR_BIT) | FIELD_ADDRESS,
}
HAS_ADDRESS = (OP_LOAD_ATOMS, OP_LOAD_TABLE, OP_LOAD_TYPES, OP_RUN_PAIRS, OP_STORE_FORCES, OP_EXPORT_FORCES,
               OP_IMPORT_FORCES, OP_STORE_GROUPS)


@dataclass(frozen=True)
class Descriptor:
    word: int

    @property
    def opcode(self):
        return self.word & FIELD_OPCODE

    def flag(self, bit):
        return bool((self.word >> bit) & 1)

    @property
    def irq(self):
        return self.flag(IRQ_BIT)

    @property
    def clear(self):
        return self.flag(CLEAR_BIT)

    @property
    def energy(self):
        return self.flag(ENERGY_BIT)

    @property
    def virial(self):
        return self.flag(VIRIAL_BIT)

    @property
    def groups(self):
        return self.flag(GROUPS_BIT)

    @property
    def arg(self):
        return (self.word >> ARG_LSB) & ((1 << ARG_BITS) - 1)

    @property
    def count(self):
        return (self.word >> COUNT_LSB) & 0xFFFFFFFF

    @property
    def address(self):
        return (self.word >> ADDRESS_LSB) & ((1 << 64) - 1)

    @property
    def npairs(self):
        return (self.word >> NPAIRS_LSB) & 0xFFFFFFFF

    @property
    def first(self):
        return (self.word >> FIRST_LSB) & 0xFFFFFFFF

    @property
    def index(self):
        return (self.word >> INDEX_LSB) & ((1 << 64) - 1)

    def to_bytes(self):
        return self.word.to_bytes(DESC_BYTES, "little")

    @classmethod
    def from_bytes(cls, data):
        return cls(int.from_bytes(bytes(data[:DESC_BYTES]), "little"))

    def __str__(self):
        name = OPCODE_NAMES.get(self.opcode, "0x%02x" % self.opcode)
        if self.opcode == OP_EXPORT_FORCES:
            return "%s first=%d count=%d address=0x%x clear=%d" % (name, self.first, self.count, self.address,
                                                                   self.clear)
        if self.opcode == OP_SPREAD_CHARGES:
            return "%s first=%d count=%d" % (name, self.first, self.count)
        if self.opcode == OP_IMPORT_FORCES:
            return "%s count=%d address=0x%x index=0x%x" % (name, self.count, self.address, self.index)
        if self.opcode == OP_STORE_GROUPS:
            return "%s address=0x%x clear=%d" % (name, self.address, self.clear)
        return "%s arg=%d count=%d address=0x%x npairs=%d flags=0x%x" % (
            name, self.arg, self.count, self.address, self.npairs, (self.word >> 8) & 0xFF)


def descriptor(opcode, irq=False, clear=False, energy=False, virial=False, arg=0, count=0, address=0,
               npairs=0, first=0, index=0, extra=0, groups=False):
    """Descriptor from fields; extra is ORed in raw, for reserved-bit cases."""
    word = opcode & FIELD_OPCODE
    word |= int(bool(irq)) << IRQ_BIT
    word |= int(bool(clear)) << CLEAR_BIT
    word |= int(bool(energy)) << ENERGY_BIT
    word |= int(bool(virial)) << VIRIAL_BIT
    word |= int(bool(groups)) << GROUPS_BIT
    word |= (arg & ((1 << ARG_BITS) - 1)) << ARG_LSB
    word |= (count & 0xFFFFFFFF) << COUNT_LSB
    word |= (address & ((1 << 64) - 1)) << ADDRESS_LSB
    word |= (npairs & 0xFFFFFFFF) << NPAIRS_LSB
    word |= (first & 0xFFFFFFFF) << FIRST_LSB
    word |= (index & ((1 << 64) - 1)) << INDEX_LSB
    return Descriptor(word | extra)


def load_atoms(address, count):
    return descriptor(OP_LOAD_ATOMS, count=count, address=address)


def load_table(slot, address):
    return descriptor(OP_LOAD_TABLE, arg=slot, address=address)


def load_types(address, ntypes):
    return descriptor(OP_LOAD_TYPES, arg=ntypes, address=address)


def run_pairs(address, count, npairs, energy=True, virial=True, groups=False):
    return descriptor(OP_RUN_PAIRS, energy=energy, virial=virial, count=count, address=address, npairs=npairs,
                      groups=groups)


def store_forces(address, clear=True):
    return descriptor(OP_STORE_FORCES, clear=clear, address=address)


def fence(irq=True):
    return descriptor(OP_FENCE, irq=irq)


def export_forces(address, first, count, clear=False):
    return descriptor(OP_EXPORT_FORCES, clear=clear, count=count, address=address, first=first)


def import_forces(address, index, count):
    return descriptor(OP_IMPORT_FORCES, count=count, address=address, index=index)


def spread_charges(first, count, extra=0):
    return descriptor(OP_SPREAD_CHARGES, count=count, first=first, extra=extra)


def store_groups(address, clear=True, extra=0):
    return descriptor(OP_STORE_GROUPS, clear=clear, address=address, extra=extra)


# -----------------------------------------------------------------------------
# Sparse memory
# -----------------------------------------------------------------------------
PAGE = 4096


class MemoryImage:
    """Byte-addressed sparse memory; unwritten bytes read as zero."""

    def __init__(self):
        self.pages = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page, start = divmod(address + offset, PAGE)
            size = min(PAGE - start, len(data) - offset)
            block = self.pages.setdefault(page, bytearray(PAGE))
            block[start:start + size] = data[offset:offset + size]
            offset += size

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            page, start = divmod(address, PAGE)
            size = min(PAGE - start, length)
            block = self.pages.get(page)
            out += block[start:start + size] if block is not None else bytes(size)
            address += size
            length -= size
        return bytes(out)


class Allocator:
    """Bump allocator for test buffers, aligned to 64 bytes or more."""

    def __init__(self, base=0x10000, limit=1 << 40):
        self.next = base
        self.limit = limit

    def alloc(self, size, align=BEAT_BYTES):
        address = -(-self.next // align) * align
        self.next = address + max(size, 1)
        if self.next > self.limit:
            raise MemoryError("test memory exhausted")
        return address


def beats(nbytes):
    return -(-nbytes // BEAT_BYTES)


# -----------------------------------------------------------------------------
# Atom, table and type images
# -----------------------------------------------------------------------------
ATOM_BYTES = 16
GROUP_LSB  = 6          # record bits 103:102, bits 7:6 of the fourth word
GROUP_MASK = 0x3
SPARE_LSB  = 8          # record bits 111:104, ignored
SPARE_MASK = 0xFF


def atom_image(frac, types, charges, groups=None, spare=None):
    """Atom records; spare fills the ignored bits 111:104."""
    count = len(types)
    record = np.zeros((count, 4), dtype=np.uint32)
    record[:, 0:3] = np.asarray(frac, dtype=np.uint64).astype(np.uint32)
    charge16 = (np.asarray(charges, dtype=np.int64) & 0xFFFF).astype(np.uint32)
    record[:, 3] = (np.asarray(types, dtype=np.uint32) & 0x3F) | (charge16 << 16)
    if groups is not None:
        record[:, 3] |= (np.asarray(groups, dtype=np.uint32) & GROUP_MASK) << GROUP_LSB
    if spare is not None:
        record[:, 3] |= (np.asarray(spare, dtype=np.uint32) & SPARE_MASK) << SPARE_LSB
    return record.astype("<u4").tobytes()


def parse_atoms(data, count):
    record = np.frombuffer(bytes(data[:count * ATOM_BYTES]), dtype="<u4").reshape(count, 4).astype(np.int64)
    frac = record[:, 0:3]
    types = record[:, 3] & 0x3F
    charge = (record[:, 3] >> 16) & 0xFFFF
    charge = np.where(charge >= 0x8000, charge - 0x10000, charge)
    return frac, types, charge


def parse_groups(data, count):
    record = np.frombuffer(bytes(data[:count * ATOM_BYTES]), dtype="<u4").reshape(count, 4).astype(np.int64)
    return (record[:, 3] >> GROUP_LSB) & GROUP_MASK


SEGMENT_BYTES = 32
TABLE_BYTES = SEGMENT_BYTES * numeric.SEG_COUNT


def table_image(segments):
    if len(segments) != numeric.SEG_COUNT:
        raise ValueError("a slot has 256 segments")
    return b"".join(seg.pack().to_bytes(SEGMENT_BYTES, "little") for seg in segments)


def parse_table(data):
    return [numeric.Segment.unpack(int.from_bytes(data[n * SEGMENT_BYTES:(n + 1) * SEGMENT_BYTES], "little"))
            for n in range(numeric.SEG_COUNT)]


TYPE_ENTRY_BYTES = 8


def type_entry_count(ntypes):
    return ntypes * (ntypes + 1) // 2


def type_image(entries):
    out = bytearray()
    for c6, c12 in entries:
        out += (c6 & 0xFFFFFFFF).to_bytes(4, "little") + (c12 & 0xFFFFFFFF).to_bytes(4, "little")
    return bytes(out)


def parse_types(data, ntypes):
    entries = []
    for k in range(type_entry_count(ntypes)):
        word = data[k * TYPE_ENTRY_BYTES:(k + 1) * TYPE_ENTRY_BYTES]
        c6 = numeric.to_signed(int.from_bytes(word[0:4], "little"), 32)
        c12 = numeric.to_signed(int.from_bytes(word[4:8], "little"), 32)
        entries.append((c6, c12))
    return entries


def type_entries_from_matrix(c6, c12, ntypes):
    return [(int(c6[low, high]), int(c12[low, high])) for high in range(ntypes) for low in range(high + 1)]


# -----------------------------------------------------------------------------
# Neighbor list words
# -----------------------------------------------------------------------------
HEADER_MARK = 3 << 14


def list_words(nlist):
    """16-bit words of the lists: header, count, then class and j per entry."""
    parts = []
    for i, j, classes in nlist.lists:
        j = np.asarray(j, dtype=np.int64)
        classes = np.asarray(classes, dtype=np.int64)
        parts.append(np.array([HEADER_MARK | (i & 0x3FFF), len(j)], dtype=np.int64))
        parts.append((classes << 14) | (j & 0x3FFF))
    if not parts:
        return np.zeros(0, dtype=np.uint16)
    return np.concatenate(parts).astype(np.uint16)


def words_image(words):
    return np.asarray(words, dtype="<u2").tobytes()


def list_image(nlist):
    return words_image(list_words(nlist))


# -----------------------------------------------------------------------------
# Force records and trailer
# -----------------------------------------------------------------------------
RECORD_BYTES = 32
TRAILER_BYTES = 64


def store_layout(address, atom_count):
    """Record region and trailer address of a STORE_FORCES."""
    return address, address + BEAT_BYTES * (-(-atom_count // 2))


def record_bytes(force, overflow):
    word = 0
    for axis in range(3):
        word |= (force[axis] & ((1 << 64) - 1)) << (64 * axis)
        word |= int(bool(overflow[axis])) << (192 + axis)
    return word.to_bytes(RECORD_BYTES, "little")


def parse_records(data, count):
    raw = np.frombuffer(bytes(data[:count * RECORD_BYTES]), dtype="<u8").reshape(count, 4)
    forces = raw[:, 0:3].view(np.int64).copy()
    flags = raw[:, 3]
    overflow = np.stack([(flags >> np.uint64(k)) & np.uint64(1) for k in range(3)], axis=1).astype(bool)
    upper = flags >> np.uint64(3)
    return forces, overflow, upper


def trailer_bytes(energy, virial):
    words = [energy] + list(virial) + [0]
    return b"".join((w & ((1 << 64) - 1)).to_bytes(8, "little") for w in words)


def pad_beats(data):
    return bytes(data) + bytes(-len(data) % BEAT_BYTES)


def force_records_image(values):
    """Records of (fx, fy, fz, flags); components modulo 2^64, flags in bits 194:192."""
    out = bytearray()
    for fx, fy, fz, flags in values:
        word = 0
        for axis, component in enumerate((fx, fy, fz)):
            word |= (int(component) & ((1 << 64) - 1)) << (64 * axis)
        word |= (int(flags) & 0x7) << 192
        out += word.to_bytes(RECORD_BYTES, "little")
    return pad_beats(out)


def parse_record_values(data, count):
    """(fx, fy, fz, flags) of raw records: unsigned 64-bit components and bits 194:192."""
    values = []
    for k in range(count):
        word = int.from_bytes(data[k * RECORD_BYTES:(k + 1) * RECORD_BYTES], "little")
        values.append(tuple((word >> (64 * axis)) & ((1 << 64) - 1) for axis in range(3)) + ((word >> 192) & 0x7,))
    return values


# -----------------------------------------------------------------------------
# Halo index lists
# -----------------------------------------------------------------------------
INDEX_WORD_BYTES = 2
INDEX_WORDS_PER_BEAT = BEAT_BYTES // INDEX_WORD_BYTES
RECORDS_PER_BEAT = BEAT_BYTES // RECORD_BYTES


def index_image(words):
    """16-bit little-endian index words, padded to whole beats."""
    return pad_beats(np.asarray([int(w) & 0xFFFF for w in words], dtype="<u2").tobytes())


def export_bytes(count):
    """Bytes an EXPORT_FORCES of count records covers, whole beats."""
    return BEAT_BYTES * (-(-count // RECORDS_PER_BEAT))


def parse_trailer(data):
    words = [numeric.to_signed(int.from_bytes(data[8 * k:8 * k + 8], "little"), 64) for k in range(8)]
    return words[0], tuple(words[1:7]), words[7]


# -----------------------------------------------------------------------------
# Group sums
# -----------------------------------------------------------------------------
GROUP_SUMS  = 20
GROUP_BEATS = 3
GROUP_BYTES = GROUP_BEATS * BEAT_BYTES


def group_sum_index(pair, coulomb):
    """Slot of a sum in the stored beats: 2p for Lennard-Jones, 2p + 1 for Coulomb."""
    return 2 * pair + int(bool(coulomb))


def group_bytes(sums):
    """The 192 bytes of STORE_GROUPS from the twenty sums in slot order."""
    data = b"".join((int(v) & ((1 << 64) - 1)).to_bytes(8, "little") for v in sums)
    return data + bytes(GROUP_BYTES - len(data))


def parse_group_bytes(data):
    """Twenty signed sums and the bytes past them."""
    sums = tuple(numeric.to_signed(int.from_bytes(data[8 * s:8 * s + 8], "little"), 64) for s in range(GROUP_SUMS))
    return sums, bytes(data[8 * GROUP_SUMS:GROUP_BYTES])
