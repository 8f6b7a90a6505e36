# =============================================================================
# scenario.py : rings and step buffers in a memory image
# =============================================================================

from dataclasses import dataclass, field

from . import image, numeric, system as water, tables

DEFAULT_CUTOFF2 = 0x00A3D70A
DEFAULT_CLASS_MAP = 0x005F3015

# smallest reduced box that holds the default cutoff in both skewed shapes
SKEWED_REDUCED_ATOMS = 820


class Ring:
    """Descriptor ring in memory, written ahead of the doorbell."""

    def __init__(self, memory, base, size):
        self.memory = memory
        self.base = base
        self.size = size
        self.tail = 0

    def address(self, index):
        return self.base + image.DESC_BYTES * index

    def put(self, descriptors):
        """Write descriptors from the tail on and return the new tail."""
        placed = []
        for desc in descriptors:
            self.memory.write(self.address(self.tail), desc.to_bytes())
            placed.append(self.tail)
            self.tail = (self.tail + 1) % self.size
        return self.tail, placed

    def restart(self):
        self.tail = 0


@dataclass
class StepBuffers:
    atoms: int = 0
    slots: dict = field(default_factory=dict)
    types: int = 0
    lists: list = field(default_factory=list)     # (address, count, npairs)
    store: int = 0


def write_atoms(memory, alloc, frac, types, charges, groups=None, spare=None):
    data = image.atom_image(frac, types, charges, groups, spare)
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address


def write_slot(memory, alloc, segments):
    data = image.table_image(segments)
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address


def write_types(memory, alloc, entries):
    data = image.type_image(entries)
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address


def write_list(memory, alloc, nlist):
    data = image.list_image(nlist)
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address, nlist.count, nlist.npairs


def write_words(memory, alloc, words):
    data = image.words_image(words)
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address


def store_size(atom_count):
    return image.store_layout(0, atom_count)[1] + image.TRAILER_BYTES


def write_step_inputs(memory, alloc, box, table_set, lists, slots=None):
    """Atoms, tables, types and lists of a water box step."""
    buffers = StepBuffers()
    buffers.atoms = write_atoms(memory, alloc, box.frac, box.types, box.charges, getattr(box, "groups", None))
    for slot in (slots if slots is not None else sorted(table_set.slots)):
        buffers.slots[slot] = write_slot(memory, alloc, table_set.segments(slot))
    buffers.types = write_types(memory, alloc, box.type_entries())
    for nlist in lists:
        buffers.lists.append(write_list(memory, alloc, nlist))
    buffers.store = alloc.alloc(store_size(box.count))
    return buffers


def load_descriptors(buffers, atom_count, ntypes):
    descs = [image.load_atoms(buffers.atoms, atom_count)]
    descs += [image.load_table(slot, address) for slot, address in sorted(buffers.slots.items())]
    descs.append(image.load_types(buffers.types, ntypes))
    return descs


def step_descriptors(buffers, atom_count, ntypes, energy=True, virial=True, clear=True, irq=True, groups=False,
                     group_store=None):
    """Loads, one RUN_PAIRS per list, STORE_FORCES, with group_store STORE_GROUPS there, and FENCE."""
    descs = load_descriptors(buffers, atom_count, ntypes)
    descs += [image.run_pairs(address, count, npairs, energy, virial, groups)
              for address, count, npairs in buffers.lists]
    descs.append(image.store_forces(buffers.store, clear))
    if group_store is not None:
        descs.append(image.store_groups(group_store, clear))
    descs.append(image.fence(irq))
    return descs


def water_step(atoms, seed, cutoff2=DEFAULT_CUTOFF2, list_cutoff=0.8, shape="ortho"):
    """Water box of a shape in system.SHAPES, its half list and tables for the given cutoff."""
    box_reg, tilt_reg = water.shape_registers(shape, atoms / water.ATOM_DENSITY)
    if shape != "ortho" and not water.within_limits(box_reg, tilt_reg, list_cutoff, cutoff2):
        raise ValueError("a %s box of %d atoms is too small for the cutoff" % (shape, atoms))
    box = water.water_box(atoms, seed=seed, shape=shape)
    nlist = water.half_list(box, list_cutoff)
    table_set = tables.generate(cutoff2, c6_unit=box.c6_unit, c12_unit=box.c12_unit)
    return box, nlist, table_set


def used_slots(class_map=DEFAULT_CLASS_MAP):
    return sorted(numeric.slots_in_use(class_map))


def box_register_writes(box):
    """(register, value) writes of every box register of a water box, off-diagonals included."""
    names = ("BOX_X", "BOX_Y", "BOX_Z", "BOX_BX", "BOX_CX", "BOX_CY")
    return list(zip(names, tuple(box.box_reg) + box.tilt_register_words()))
