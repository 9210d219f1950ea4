# ============================================================================
# sbg_heap.py : heap image builder and heap generators
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

MASK32 = (1 << 32) - 1
MASK41 = (1 << 41) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

GRANULE_BYTES = 16
LINE_BYTES    = 64
REGION_SHIFT  = 20
REGION_BYTES  = 1 << REGION_SHIFT
NUM_INSTANCES = 4

TYPE_CODE       = 0xC5
KIND_INSTANCE   = 0
KIND_REF_ARRAY  = 1
KIND_PRIM_ARRAY = 2
KIND_INVALID    = 3

FLAG_OFFSET_LIST = 1 << 10
OFFSET_LIST_MAX  = 4095

REF_SOFT       = 1
REF_WEAK       = 2
REF_TYPE_SHIFT = 32
REFERENT_SHIFT = 34

# ----------------------------------------------------------------------------
# Case memory map
# ----------------------------------------------------------------------------

HEAP_VA       = 0x0000_7F3A_0000_0000
HEAP_PA       = 0x0000_0010_0000_0000
BITMAP_BASE   = 0x0000_0020_0000_0000
LIVE_BASE     = 0x0000_0021_0000_0000
SPILL_BASE    = 0x0000_0030_0000_0000
SPILL_STRIDE  = 0x0000_0000_0100_0000
SPILL_BLOCKS  = 0x1000
ROOT_BASE     = 0x0000_0040_0000_0000
ROOT_STRIDE   = 0x0000_0000_0100_0000
ROOT_JOB      = 0x0000_0000_0010_0000
SATB_WIN_BASE = 0x0000_0050_0000_0000
SATB_WIN_SIZE = 0x0000_0000_1000_0000
SATB_STRIDE   = 0x0000_0000_0100_0000
DISC_BASE     = 0x0000_0060_0000_0000
DISC_STRIDE   = 0x0000_0000_0100_0000
META_BYTES    = 0x4000


def round_up(value, step):
    return (value + step - 1) // step * step


# ----------------------------------------------------------------------------
# Memory image
# ----------------------------------------------------------------------------

class Memory:
    """Sparse 64-bit word image: dense NumPy segments plus loose words."""

    def __init__(self):
        self.segments = []
        self.loose = {}

    def add_segment(self, base, nbytes):
        assert base % 8 == 0 and nbytes % 8 == 0
        for seg_base, seg in self.segments:
            assert base + nbytes <= seg_base or base >= seg_base + 8 * len(seg)
        words = np.zeros(nbytes // 8, dtype=np.uint64)
        for addr in [a for a in self.loose if base <= a < base + nbytes]:
            words[(addr - base) >> 3] = self.loose.pop(addr)
        self.segments.append((base, words))
        return words

    def _find(self, addr):
        for base, words in self.segments:
            if base <= addr < base + 8 * len(words):
                return words, (addr - base) >> 3
        return None, None

    def read(self, addr):
        assert addr % 8 == 0
        words, index = self._find(addr)
        if words is not None:
            return int(words[index])
        return self.loose.get(addr, 0)

    def write(self, addr, value):
        assert addr % 8 == 0
        value &= MASK64
        words, index = self._find(addr)
        if words is not None:
            words[index] = value
        elif value:
            self.loose[addr] = value
        else:
            self.loose.pop(addr, None)

    def read32(self, addr):
        assert addr % 4 == 0
        return (self.read(addr & ~7) >> (8 * (addr & 4))) & MASK32

    def write32(self, addr, value):
        assert addr % 4 == 0
        shift = 8 * (addr & 4)
        word = self.read(addr & ~7) & ~(MASK32 << shift)
        self.write(addr & ~7, word | ((value & MASK32) << shift))

    def dense(self, base, nbytes):
        """Copy of the words in [base, base + nbytes)."""
        assert base % 8 == 0 and nbytes % 8 == 0
        out = np.zeros(nbytes // 8, dtype=np.uint64)
        end = base + nbytes
        for seg_base, seg in self.segments:
            seg_end = seg_base + 8 * len(seg)
            lo, hi = max(base, seg_base), min(end, seg_end)
            if lo < hi:
                out[(lo - base) >> 3:(hi - base) >> 3] = seg[(lo - seg_base) >> 3:(hi - seg_base) >> 3]
        for addr, value in self.loose.items():
            if base <= addr < end:
                out[(addr - base) >> 3] = value
        return out

    def zero(self, base, nbytes):
        for seg_base, seg in self.segments:
            seg_end = seg_base + 8 * len(seg)
            lo, hi = max(base, seg_base), min(base + nbytes, seg_end)
            if lo < hi:
                seg[(lo - seg_base) >> 3:(hi - seg_base) >> 3] = 0
        for addr in [a for a in self.loose if base <= a < base + nbytes]:
            del self.loose[addr]

    def nonzero(self):
        """Sorted addresses and values of every nonzero word."""
        addrs, values = [], []
        for base, seg in self.segments:
            index = np.nonzero(seg)[0]
            addrs.append(np.uint64(base) + 8 * index.astype(np.uint64))
            values.append(seg[index])
        if self.loose:
            items = sorted(self.loose.items())
            addrs.append(np.array([a for a, _ in items], dtype=np.uint64))
            values.append(np.array([v for _, v in items], dtype=np.uint64))
        if not addrs:
            return np.zeros(0, np.uint64), np.zeros(0, np.uint64)
        addrs = np.concatenate(addrs)
        values = np.concatenate(values)
        order = np.argsort(addrs, kind="stable")
        return addrs[order], values[order]


# ----------------------------------------------------------------------------
# Heap builder
# ----------------------------------------------------------------------------

class Heap:
    """Places type descriptors and objects into a heap held in a Memory."""

    def __init__(self, limit, tams=None, compressed=False, va=HEAP_VA, pa=HEAP_PA,
                 mem=None, meta_bytes=META_BYTES, image_bytes=None):
        self.limit = limit
        self.tams = limit if tams is None else tams
        self.compressed = compressed
        self.va = va
        self.pa = pa
        self.mem = Memory() if mem is None else mem
        self.slot_bytes = 4 if compressed else 8
        self.words = self.mem.add_segment(pa, round_up(limit if image_bytes is None else image_bytes, 8))
        self.u32 = self.words.view(np.uint32)
        self.meta_next = 0
        self.meta_end = meta_bytes
        self.region_next = {}
        self.types = {}
        self.type_cache = {}

    # references in the job format
    def ref(self, offset):
        if self.compressed:
            assert offset % 8 == 0 and (offset >> 3) <= MASK32
            return offset >> 3
        return (self.va + offset) & MASK64

    def refs(self, offsets):
        offsets = np.asarray(offsets, dtype=np.uint64)
        if self.compressed:
            return offsets >> np.uint64(3)
        return offsets + np.uint64(self.va)

    # raw heap access
    def read64(self, offset):
        return int(self.words[offset >> 3])

    def write64(self, offset, value):
        self.words[offset >> 3] = value & MASK64

    def write32(self, offset, value):
        self.u32[offset >> 2] = value & MASK32

    def set_slot(self, obj, byte, value):
        """Write a raw slot value (a reference already in the job format)."""
        if self.compressed:
            self.write32(obj + byte, value)
        else:
            self.write64(obj + byte, value)

    def point(self, obj, byte, target):
        self.set_slot(obj, byte, 0 if target is None else self.ref(target))

    # metadata area: type descriptors and offset lists
    def meta_alloc(self, nbytes, align):
        offset = round_up(self.meta_next, align)
        assert offset + nbytes <= self.meta_end, "metadata area full"
        self.meta_next = offset + nbytes
        return offset

    def add_type_raw(self, word0, word1):
        offset = self.meta_alloc(16, 16)
        self.write64(offset, word0)
        self.write64(offset + 8, word1)
        return offset

    def add_instance_type(self, granules, slots=None, offsets=None):
        """Instance type with a slot bitmap (slot indices) or an offset list (bytes)."""
        key = ("instance", granules, tuple(slots or ()), None if offsets is None else tuple(offsets))
        if key in self.type_cache:
            return self.type_cache[key]
        word0 = TYPE_CODE | (KIND_INSTANCE << 8) | (granules << 16)
        if offsets is None:
            bitmap = 0
            for index in slots or ():
                bitmap |= 1 << index
            desc = self.add_type_raw(word0, bitmap)
            slot_bytes = [i * self.slot_bytes for i in sorted(set(slots or ()))]
        else:
            table = self.add_offset_list(offsets)
            desc = self.add_type_raw(word0 | FLAG_OFFSET_LIST, table)
            slot_bytes = list(offsets)
        size = GRANULE_BYTES * granules
        self.types[desc] = (KIND_INSTANCE, size, [b for b in slot_bytes if b < size])
        self.type_cache[key] = desc
        return desc

    def add_reference_type(self, granules, reftype, referent, slots=()):
        """Soft or weak reference type whose referent is the slot at byte 16 g.
        The referent comes first among the type's slots."""
        key = ("reference", granules, reftype, referent, tuple(slots))
        if key in self.type_cache:
            return self.type_cache[key]
        per_granule = GRANULE_BYTES // self.slot_bytes
        indices = [referent * per_granule] + [i for i in slots if i != referent * per_granule]
        bitmap = 0
        for index in indices:
            bitmap |= 1 << index
        word0 = (TYPE_CODE | (KIND_INSTANCE << 8) | (granules << 16) | (reftype << REF_TYPE_SHIFT)
                 | (referent << REFERENT_SHIFT))
        desc = self.add_type_raw(word0, bitmap)
        size = GRANULE_BYTES * granules
        self.types[desc] = (KIND_INSTANCE, size, [i * self.slot_bytes for i in indices
                                                  if i * self.slot_bytes < size])
        self.type_cache[key] = desc
        return desc

    def referent_of(self, obj):
        """Byte offset of the referent slot of a reference object."""
        word0 = self.read64(self.read64(obj) & MASK41)
        return obj + GRANULE_BYTES * ((word0 >> REFERENT_SHIFT) & 31)

    def set_stamp(self, obj, value):
        self.write64(self.referent_of(obj) + 8, value)

    def add_offset_list(self, offsets):
        assert len(offsets) <= OFFSET_LIST_MAX
        table = self.meta_alloc(4 * (len(offsets) + 1), LINE_BYTES)
        self.write32(table, len(offsets))
        for i, byte in enumerate(offsets):
            self.write32(table + 4 * (i + 1), byte)
        return table

    def add_array_type(self, kind, elem_log2=0):
        key = ("array", kind, elem_log2)
        if key not in self.type_cache:
            word0 = TYPE_CODE | (kind << 8) | (elem_log2 << 12)
            desc = self.add_type_raw(word0, 0)
            self.types[desc] = (kind, None, None)
            self.type_cache[key] = desc
        return self.type_cache[key]

    # object placement
    def alloc(self, region, nbytes, align=GRANULE_BYTES):
        start = region * REGION_BYTES
        if region == 0:
            start = max(start, self.meta_end)
        offset = round_up(self.region_next.get(region, start), align)
        assert offset + nbytes <= min((region + 1) * REGION_BYTES, len(self.words) * 8), \
            "region %d full" % region
        self.region_next[region] = offset + nbytes
        return offset

    def instance(self, desc, region, refs=(), at=None, align=GRANULE_BYTES):
        """Instance of type desc; refs fill its slots in order (None is null)."""
        kind, size, slot_bytes = self.types[desc]
        assert kind == KIND_INSTANCE
        obj = self.alloc(region, size, align) if at is None else at
        self.write64(obj, desc)
        for byte, target in zip(slot_bytes, refs):
            self.point(obj, byte, target)
        return obj

    def ref_array(self, region, refs=None, length=None, at=None, align=GRANULE_BYTES):
        refs = [] if refs is None else list(refs)
        length = len(refs) if length is None else length
        size = round_up(16 + length * self.slot_bytes, GRANULE_BYTES)
        obj = self.alloc(region, size, align) if at is None else at
        self.write64(obj, self.add_array_type(KIND_REF_ARRAY))
        self.write64(obj + 8, length)
        for i, target in enumerate(refs):
            self.point(obj, 16 + i * self.slot_bytes, target)
        return obj

    def prim_array(self, region, elem_log2, length, at=None):
        size = round_up(16 + (length << elem_log2), GRANULE_BYTES)
        obj = self.alloc(region, size) if at is None else at
        self.write64(obj, self.add_array_type(KIND_PRIM_ARRAY, elem_log2))
        self.write64(obj + 8, length)
        return obj


# ----------------------------------------------------------------------------
# Scenario: heap plus roots and SATB buffers per instance
# ----------------------------------------------------------------------------

class Scenario:
    def __init__(self, heap):
        self.heap = heap
        self.roots = {i: [] for i in range(NUM_INSTANCES)}
        self.satb = {i: [] for i in range(NUM_INSTANCES)}

    def add_roots(self, inst, offsets):
        self.roots[inst].extend(int(v) for v in self.heap.refs(offsets))

    def add_satb(self, inst, offsets):
        self.satb[inst].append([int(v) for v in self.heap.refs(offsets)])


# ----------------------------------------------------------------------------
# Random heaps
# ----------------------------------------------------------------------------

# (size, reference counts) of the benchmark object mix: three references on average
BENCH_MIX = ((32, (1, 2, 3)), (48, (2, 3, 4)), (64, (3, 4, 5)))


def bench_heap(seed, heap_bytes, compressed=False, remote_fraction=0.25,
               roots_per_instance=64, mix=BENCH_MIX):
    """Instances of 32, 48 and 64 bytes filling every region, random edges."""
    rng = np.random.default_rng(seed)
    heap = Heap(heap_bytes, compressed=compressed)
    regions = heap_bytes >> REGION_SHIFT
    slot = heap.slot_bytes

    # one type per (size, reference count), references in the last slots
    type_of = {}
    for size, counts in mix:
        capacity = size // slot
        for count in counts:
            slots = list(range(capacity - count, capacity))
            type_of[(size, count)] = heap.add_instance_type(size // GRANULE_BYTES, slots=slots)

    # lay out every region with objects of random size
    sizes = np.array([s for s, _ in mix], dtype=np.int64)
    offsets, obj_sizes = [], []
    for region in range(regions):
        start = max(region * REGION_BYTES, heap.meta_end if region == 0 else 0)
        end = (region + 1) * REGION_BYTES
        draw = sizes[rng.integers(0, len(sizes), (end - start) // int(sizes.min()) + 1)]
        pos = start + np.concatenate(([0], np.cumsum(draw)[:-1]))
        keep = pos + draw <= end
        offsets.append(pos[keep])
        obj_sizes.append(draw[keep])
    offsets = np.concatenate(offsets)
    obj_sizes = np.concatenate(obj_sizes)
    count = len(offsets)

    # reference count and header per object
    ref_counts = np.zeros(count, dtype=np.int64)
    headers = np.zeros(count, dtype=np.uint64)
    for size, counts in mix:
        sel = np.nonzero(obj_sizes == size)[0]
        pick = np.array(counts)[rng.integers(0, len(counts), len(sel))]
        ref_counts[sel] = pick
        for c in counts:
            headers[sel[pick == c]] = type_of[(size, c)]
    heap.words[offsets >> 3] = headers

    # targets: a quarter to other owners, the rest to the same owner
    owners = (offsets >> REGION_SHIFT) & 3
    by_owner = [np.nonzero(owners == o)[0] for o in range(NUM_INSTANCES)]
    src = np.repeat(np.arange(count), ref_counts)
    total = len(src)
    remote = rng.random(total) < remote_fraction
    target_owner = np.where(remote, (owners[src] + rng.integers(1, NUM_INSTANCES, total)) % NUM_INSTANCES,
                            owners[src])
    targets = np.zeros(total, dtype=np.int64)
    for o in range(NUM_INSTANCES):
        sel = np.nonzero(target_owner == o)[0]
        targets[sel] = by_owner[o][rng.integers(0, len(by_owner[o]), len(sel))]

    # slot positions: the last ref_count slots of each object
    first = np.repeat(np.cumsum(ref_counts) - ref_counts, ref_counts)
    rank = np.arange(total) - first
    capacity = obj_sizes[src] // slot
    slot_pos = offsets[src] + (capacity - ref_counts[src] + rank) * slot
    values = heap.refs(offsets[targets])
    if compressed:
        heap.u32[slot_pos >> 2] = values.astype(np.uint32)
    else:
        heap.words[slot_pos >> 3] = values

    # roots spread over the four instances, pointing anywhere
    scenario = Scenario(heap)
    for inst in range(NUM_INSTANCES):
        scenario.add_roots(inst, offsets[rng.integers(0, count, roots_per_instance)])
    scenario.objects = offsets
    return scenario


def random_heap(seed, regions=8, objects=1500, compressed=False, tams_fraction=1.0,
                satb_buffers=0, roots_per_instance=8, long_arrays=0.1, bad_slots=0.0,
                invalid_headers=0.0, types=10, long_length=(250, 700), gap_bytes=0):
    """Small mixed heap: bitmap and offset-list instances, reference and primitive arrays."""
    rng = np.random.default_rng(seed)
    limit = regions * REGION_BYTES
    heap = Heap(limit, compressed=compressed)
    slot = heap.slot_bytes
    broken = heap.add_type_raw(0x0002_00C4, 0x6)

    # a handful of types, or more than the descriptor cache holds
    type_count, types = types, []
    for _ in range(type_count):
        granules = int(rng.integers(1, 9))
        capacity = granules * GRANULE_BYTES // slot
        first = 1 if not compressed else 2
        nslots = int(rng.integers(0, min(6, capacity - first) + 1))
        picks = sorted(rng.choice(np.arange(first, capacity), nslots, replace=False).tolist())
        # a few bits past the object size, which must be ignored
        if rng.random() < 0.3 and capacity < 64:
            picks.append(int(rng.integers(capacity, 64)))
        if rng.random() < 0.4:
            offs = [p * slot for p in picks]
            if rng.random() < 0.5:
                offs.append(granules * GRANULE_BYTES + 8 * int(rng.integers(0, 4)))
            rng.shuffle(offs)
            types.append(heap.add_instance_type(granules, offsets=[int(o) for o in offs]))
        else:
            types.append(heap.add_instance_type(granules, slots=picks))

    # place objects, remembering every slot to fill afterwards
    objs, pending = [], []
    for _ in range(objects):
        region = int(rng.integers(0, regions))
        roll = rng.random()
        if roll < 0.75:
            desc = types[int(rng.integers(0, len(types)))]
            obj = heap.instance(desc, region)
            pending += [(obj, b) for b in heap.types[desc][2]]
            if rng.random() < invalid_headers:
                heap.write64(obj, broken)
        elif roll < 0.9:
            length = int(rng.integers(*long_length)) if rng.random() < long_arrays else int(rng.integers(0, 40))
            obj = heap.ref_array(region, length=length)
            pending += [(obj, 16 + i * slot) for i in range(length)]
        else:
            obj = heap.prim_array(region, int(rng.integers(0, 4)), int(rng.integers(0, 50)))
        objs.append(obj)
        # free space after the object spreads the marks over more bitmap lines
        if gap_bytes:
            gap = GRANULE_BYTES * int(rng.integers(0, gap_bytes // GRANULE_BYTES + 1))
            heap.region_next[region] = min(heap.region_next[region] + gap,
                                           (region + 1) * REGION_BYTES - 0x8000)
    objs = np.array(objs, dtype=np.int64)

    for obj, byte in pending:
        if rng.random() < 0.1:
            continue
        target = int(objs[rng.integers(0, len(objs))])
        if rng.random() < bad_slots:
            heap.set_slot(obj, byte, random_bad_ref(rng, heap, target))
        else:
            heap.point(obj, byte, target)

    # TAMS through the middle of an object near the given fraction
    if tams_fraction < 1.0:
        ordered = np.sort(objs)
        heap.tams = int(ordered[int(len(ordered) * tams_fraction)]) + GRANULE_BYTES

    scenario = Scenario(heap)
    for inst in range(NUM_INSTANCES):
        scenario.add_roots(inst, objs[rng.integers(0, len(objs), roots_per_instance)])
    for i in range(satb_buffers):
        inst = int(rng.integers(0, NUM_INSTANCES))
        scenario.add_satb(inst, objs[rng.integers(0, len(objs), int(rng.integers(1, 9)))])
    scenario.objects = objs
    return scenario


def random_bad_ref(rng, heap, target):
    """Misaligned, past the limit, below the base or 2^40 away, in the job format."""
    choice = int(rng.integers(0, 4))
    if heap.compressed:
        return [heap.ref(target) + 1, (heap.limit >> 3) + int(rng.integers(0, 1 << 10)),
                MASK32, heap.ref(target) | (1 << 31)][choice] & MASK32
    return [heap.ref(target) + 8, heap.va + heap.limit, heap.va - GRANULE_BYTES,
            heap.ref(target) + (1 << 40)][choice] & MASK64


# ----------------------------------------------------------------------------
# Directed heaps
# ----------------------------------------------------------------------------

def leaf_type(heap):
    return heap.add_instance_type(1)


def pair_type(heap):
    """Two granules with two slots, 64-bit slots 1 and 2 or compressed slots 2 and 3."""
    first = 2 if heap.compressed else 1
    return heap.add_instance_type(2, slots=[first, first + 1])


def pair_slot(heap, index):
    return ((2 if heap.compressed else 1) + index) * heap.slot_bytes


def cycles_heap(compressed=False):
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    pair = pair_type(heap)
    listed = heap.add_instance_type(3, offsets=[40, 8 if not compressed else 12, 16])
    scenario = Scenario(heap)

    # self-reference, two-cycle and a cycle through every owner
    selfie = heap.instance(pair, 0)
    heap.point(selfie, pair_slot(heap, 0), selfie)
    left, right = heap.instance(pair, 1), heap.instance(pair, 2)
    heap.point(left, pair_slot(heap, 0), right)
    heap.point(right, pair_slot(heap, 0), left)
    ring = [heap.instance(pair, r) for r in (0, 1, 2, 3, 0, 1, 2, 3)]
    for i, obj in enumerate(ring):
        heap.point(obj, pair_slot(heap, 0), ring[(i + 1) % len(ring)])
        heap.point(obj, pair_slot(heap, 1), ring[(i + 3) % len(ring)])

    # local cycle of ten and an offset-list object pointing at itself
    local = [heap.instance(pair, 3) for _ in range(10)]
    for i, obj in enumerate(local):
        heap.point(obj, pair_slot(heap, 0), local[(i + 1) % 10])
        heap.point(obj, pair_slot(heap, 1), local[(3 * i) % 10])
    olist = heap.instance(listed, 2)
    heap.point(olist, 40, olist)
    heap.point(olist, 16, local[4])

    # array holding itself, its own elements and the other cycles
    array = heap.ref_array(1, length=12)
    members = [array, selfie, left, array, ring[5], olist, None, local[7], array, right, ring[0], selfie]
    for i, target in enumerate(members):
        heap.point(array, 16 + i * heap.slot_bytes, target)

    # unreachable cycle, left unmarked
    lost_a, lost_b = heap.instance(pair, 0), heap.instance(pair, 3)
    heap.point(lost_a, pair_slot(heap, 0), lost_b)
    heap.point(lost_b, pair_slot(heap, 0), lost_a)

    scenario.add_roots(0, [selfie, ring[2], selfie])
    scenario.add_roots(1, [left])
    scenario.add_roots(2, [array])
    scenario.add_roots(3, [local[0], ring[2]])
    return scenario


def long_array_heap(seed, compressed=False, lengths=(2000, 257, 256, 0, 771, 1)):
    """Reference arrays many chunks long, chunk boundaries at byte 16 or 48 of a line."""
    rng = np.random.default_rng(seed)
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)

    leaves = []
    for i in range(1200):
        region = i % 4
        leaves.append(heap.instance(leaf if i % 3 else pair, region))
    arrays = []
    for i, length in enumerate(lengths):
        region = (i + 1) % 4
        arrays.append(heap.ref_array(region, length=length,
                                     at=heap.alloc(region, round_up(16 + length * heap.slot_bytes, 16) + 48,
                                                   LINE_BYTES) + (32 if i % 2 else 0)))
    for obj in leaves[::3]:
        heap.point(obj, pair_slot(heap, 0), leaves[int(rng.integers(0, len(leaves)))])
        heap.point(obj, pair_slot(heap, 1), arrays[int(rng.integers(0, len(arrays)))])
    for array, length in zip(arrays, lengths):
        for j in range(length):
            roll = rng.random()
            target = (None if roll < 0.05 else array if roll < 0.07 else
                      arrays[int(rng.integers(0, len(arrays)))] if roll < 0.1 else
                      leaves[int(rng.integers(0, len(leaves)))])
            heap.point(array, 16 + j * heap.slot_bytes, target)

    scenario.add_roots(0, [arrays[0]])
    scenario.add_roots(2, [arrays[1], arrays[2]])
    scenario.add_roots(3, [arrays[4], arrays[3], arrays[5]])
    return scenario


def same_object_heap(seed, compressed=False, per_instance=300):
    """Objects in instances 0 to 2 all referencing two objects owned by instance 3."""
    rng = np.random.default_rng(seed)
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)

    hot = [heap.instance(pair, 3), heap.instance(leaf, 3)]
    heap.point(hot[0], pair_slot(heap, 0), hot[1])
    locals_3 = [heap.instance(pair, 3, refs=[hot[i % 2], None]) for i in range(40)]
    scenario.add_roots(3, locals_3)

    for region in range(3):
        objs = []
        for i in range(per_instance):
            local = heap.instance(leaf, region)
            objs.append(heap.instance(pair, region, refs=[hot[int(rng.integers(0, 2))], local]))
        scenario.add_roots(region, [heap.ref_array(region, refs=objs)])
    return scenario


def packed_heap(seed, compressed=False, owner=3, objects=400, refs=300, owner_refs=0):
    """The objects of one instance packed at the start of its region, so that
    they lie in one or two bitmap lines, each pointing at two others and named
    from an array on each other instance, so mark requests meet on those lines.
    With owner_refs the owner names them from an array of its own, placed two
    bitmap lines further on, as local requests."""
    rng = np.random.default_rng(seed)
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    pair = pair_type(heap)
    scenario = Scenario(heap)

    packed = [heap.instance(pair, owner) for _ in range(objects)]
    for obj in packed:
        for index in range(2):
            heap.point(obj, pair_slot(heap, index), packed[int(rng.integers(0, objects))])
    # the owner's array two lines further on, so its own fill comes first
    heap.region_next[owner] += 2 * 8192
    for inst in range(NUM_INSTANCES):
        count = owner_refs if inst == owner else refs
        if count:
            named = [packed[int(rng.integers(0, objects))] for _ in range(count)]
            scenario.add_roots(inst, [heap.ref_array(inst, refs=named)])
    return scenario


def spill_heap(seed, compressed=False, width=3000, ring_refs=600, spacing=0):
    """One wide array owned by instance 0, with every other instance sending it references.
    A spacing leaves free bytes after each node and its leaves, so they spread
    over more bitmap lines."""
    rng = np.random.default_rng(seed)
    heap = Heap(8 * REGION_BYTES, compressed=compressed)
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)

    nodes, leaves = [], []
    for i in range(width):
        kids = [heap.instance(leaf, 0), heap.instance(leaf, 4)]
        leaves += kids
        nodes.append(heap.instance(pair, 0 if i % 2 else 4, refs=kids))
        for region in (0, 4) if spacing else ():
            heap.region_next[region] += spacing
    wide = heap.ref_array(0, refs=nodes)
    scenario.add_roots(0, [wide])

    # extra objects of instance 0 reached only over the ring
    extra = [heap.instance(pair, 4) for _ in range(ring_refs)]
    for obj in extra:
        heap.point(obj, pair_slot(heap, 0), leaves[int(rng.integers(0, len(leaves)))])
    pool = nodes + leaves + extra
    for inst in (1, 2, 3):
        refs = [pool[int(rng.integers(0, len(pool)))] for _ in range(ring_refs)]
        refs[inst::3] = extra[inst::3][:len(refs[inst::3])]
        scenario.add_roots(inst, [heap.ref_array(inst, refs=refs)])
    return scenario


def next_fan_heap(seed, compressed=False, fan=640, regions=24, arrays=2, spacing=8192):
    """Every instance holds arrays of references to leaves of the next instance,
    one leaf per bitmap line, so a slow next instance soon fills its ingress buffer."""
    rng = np.random.default_rng(seed)
    heap = Heap(regions * REGION_BYTES, compressed=compressed)
    leaf = leaf_type(heap)
    scenario = Scenario(heap)
    for inst in range(NUM_INSTANCES):
        owner = (inst + 1) % NUM_INSTANCES
        owned = [r for r in range(regions) if r % NUM_INSTANCES == owner]
        leaves = [heap.instance(leaf, owned[k % len(owned)], align=spacing) for k in range(fan)]
        rng.shuffle(leaves)
        step = -(-fan // arrays)
        scenario.add_roots(inst, [heap.ref_array(inst, refs=leaves[k:k + step])
                                  for k in range(0, fan, step)])
    return scenario


def last_remote_heap(compressed=False, chain=40):
    """Chains of local objects, each ending in a reference to the next owner's chain."""
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)

    tail = heap.instance(leaf, 0)
    head = tail
    for region in (3, 2, 1, 0):
        for _ in range(chain):
            head = heap.instance(pair, region, refs=[head])
    scenario.add_roots(0, [head])
    return scenario


def hop_chain_heap(compressed=False, hops=160):
    """One chain whose every reference leads to the next owner, so work restarts
    at each instance after the token has passed it."""
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)

    head = heap.instance(leaf, hops % NUM_INSTANCES)
    for hop in range(hops - 1, -1, -1):
        head = heap.instance(pair, hop % NUM_INSTANCES, refs=[head])
    scenario.add_roots(0, [head])
    return scenario


def satb_heap(seed, compressed=False, buffers=(1, 300, 40, 0), objects=800):
    """Few roots, most of the heap reached from SATB buffers, ring wrap on instance 1."""
    rng = np.random.default_rng(seed)
    scenario = random_heap(seed, regions=4, objects=objects, compressed=compressed,
                           roots_per_instance=1, long_arrays=0.0)
    heap, objs = scenario.heap, scenario.objects
    for inst, count in enumerate(buffers):
        for _ in range(count):
            length = int(rng.integers(1, 9))
            offsets = [int(objs[int(rng.integers(0, len(objs)))]) for _ in range(length)]
            refs = [heap.ref(o) for o in offsets]
            if rng.random() < 0.1:
                refs[0] = 0
            scenario.satb[inst].append(refs)
    return scenario


# ----------------------------------------------------------------------------
# Heaps for the scanner's termination and read-id cases
# ----------------------------------------------------------------------------

def last_header_heap(compressed=False, listed=False, chain=12):
    """A chain of one instance ending in an object whose three slots share its header line."""
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    slot = heap.slot_bytes
    leaf = leaf_type(heap)
    offsets = [slot * k for k in (2, 3, 4)] if compressed else [8, 16, 24]
    if listed:
        node = heap.add_instance_type(4, offsets=offsets)
    else:
        node = heap.add_instance_type(4, slots=[b // slot for b in offsets])
    scenario = Scenario(heap)

    # every node is 64-byte aligned, so its slots lie in its header line
    nodes = [heap.instance(node, 0, align=LINE_BYTES) for _ in range(chain)]
    for obj, following in zip(nodes, nodes[1:]):
        heap.point(obj, offsets[0], following)
        heap.point(obj, offsets[1], heap.instance(leaf, 0))
    last = nodes[-1]
    for byte in offsets:
        heap.point(last, byte, heap.instance(leaf, 0))
    scenario.add_roots(0, [nodes[0]])
    return scenario


def list_uncached_heap(seed, compressed=False, hubs=(200, 160, 120, 100), leaves=2000):
    """Hub arrays of offset-list objects, each of a type of its own."""
    rng = np.random.default_rng(seed)
    heap = Heap(8 * REGION_BYTES, compressed=compressed, meta_bytes=0x40000)
    slot = heap.slot_bytes
    leaf = leaf_type(heap)
    scenario = Scenario(heap)
    pool = [heap.instance(leaf, i % 8) for i in range(leaves)]

    listed = []
    for inst, count in enumerate(hubs):
        members = []
        for _ in range(count):
            granules = int(rng.integers(2, 9))
            capacity = granules * GRANULE_BYTES // slot
            picks = rng.choice(np.arange(2, capacity), int(rng.integers(1, min(8, capacity - 2) + 1)),
                               replace=False)
            offsets = [int(p) * slot for p in picks]
            table = heap.add_offset_list(offsets)
            word0 = TYPE_CODE | (KIND_INSTANCE << 8) | FLAG_OFFSET_LIST | (granules << 16)
            desc = heap.add_type_raw(word0, table)
            heap.types[desc] = (KIND_INSTANCE, granules * GRANULE_BYTES, offsets)
            members.append((heap.instance(desc, inst + 4 * int(rng.integers(0, 2))), offsets))
        listed += members
        scenario.add_roots(inst, [heap.ref_array(inst, refs=[m for m, _ in members])])

    # slots to leaves anywhere and to other listed objects
    for obj, offsets in listed:
        for byte in offsets:
            roll = rng.random()
            target = listed[int(rng.integers(0, len(listed)))][0] if roll < 0.2 else \
                pool[int(rng.integers(0, len(pool)))]
            heap.point(obj, byte, None if roll > 0.95 else target)
    return scenario


def nested_arrays_heap(seed, compressed=False, outer=(1500, 1100, 900, 700), inner=900,
                       long_inner=0.05, leaves=3000):
    """Reference arrays many chunks long whose elements are reference arrays."""
    rng = np.random.default_rng(seed)
    heap = Heap(8 * REGION_BYTES, compressed=compressed)
    slot = heap.slot_bytes
    leaf, pair = leaf_type(heap), pair_type(heap)
    scenario = Scenario(heap)
    pool = [heap.instance(leaf if i % 4 else pair, i % 8) for i in range(leaves)]

    lengths = [int(rng.integers(257, 800)) if rng.random() < long_inner else int(rng.integers(0, 40))
               for _ in range(inner)]
    arrays = [heap.ref_array(int(rng.integers(0, 8)), length=n) for n in lengths]
    for array, length in zip(arrays, lengths):
        for j in range(length):
            roll = rng.random()
            target = None if roll < 0.05 else arrays[int(rng.integers(0, len(arrays)))] if roll < 0.2 \
                else pool[int(rng.integers(0, len(pool)))]
            heap.point(array, 16 + j * slot, target)
    for obj in pool[::4]:
        heap.point(obj, pair_slot(heap, 0), arrays[int(rng.integers(0, len(arrays)))])

    for inst, length in enumerate(outer):
        refs = [arrays[int(rng.integers(0, len(arrays)))] for _ in range(length)]
        scenario.add_roots(inst, [heap.ref_array(inst + 4, refs=refs)])
    return scenario


def new_region_heap(compressed=False, regions=80, order=(64, 72, 76) + tuple(range(0, 52, 4)),
                    last=68):
    """One chain of instance 0 through 16 regions, its last object alone in a 17th."""
    heap = Heap(regions * REGION_BYTES, compressed=compressed)
    pair = pair_type(heap)
    scenario = Scenario(heap)
    chain = [heap.instance(pair, region) for region in order]
    chain.append(heap.instance(leaf_type(heap), last))
    for obj, following in zip(chain, chain[1:]):
        heap.point(obj, pair_slot(heap, 0), following)
    scenario.add_roots(0, [chain[0]])
    return scenario


# ----------------------------------------------------------------------------
# Heaps with weak and soft references
# ----------------------------------------------------------------------------

REFERENT_KINDS = ("plain", "strong", "null", "bad", "above", "remote", "chain", "shared")


def reference_grid_heap(compressed=False, clock=0x1000, granules_max=6, extra_granules=(0, 2)):
    """One reference object for every reference kind, line offset and referent
    granule: weak, soft below the clock and soft at it, at byte 0, 16, 32 and 48
    of a line, with g from 1 to granules_max - 1, so the referent lies in the
    header line or a later one. Each referent is a leaf of its own, owned by
    the next instance, and each object also has one strong slot."""
    clock = parse_int(clock)
    heap = Heap(4 * REGION_BYTES, compressed=compressed)
    heap.tams = 4 * REGION_BYTES - 0x10000
    scenario = Scenario(heap)
    leaf = leaf_type(heap)
    per_granule = GRANULE_BYTES // heap.slot_bytes
    stamps = ((REF_WEAK, 0), (REF_SOFT, clock - 1), (REF_SOFT, clock))
    holders = []
    for inst in range(NUM_INSTANCES):
        for reftype, stamp in stamps:
            for line_offset in range(0, LINE_BYTES, GRANULE_BYTES):
                for g in range(1, granules_max):
                    extra = extra_granules[(g + line_offset // 16) % len(extra_granules)]
                    granules = g + 1 + extra
                    strong = (g + 1) * per_granule if extra else 8 // heap.slot_bytes
                    desc = heap.add_reference_type(granules, reftype, g, slots=[strong])
                    referent = heap.instance(leaf, (inst + 1) % NUM_INSTANCES)
                    other = heap.instance(leaf, inst)
                    start = round_up(heap.region_next[inst], LINE_BYTES)
                    heap.region_next[inst] = start + line_offset
                    obj = heap.instance(desc, inst, [referent, other])
                    assert obj % LINE_BYTES == line_offset
                    heap.set_stamp(obj, stamp)
                    holders.append(obj)
    for k, obj in enumerate(holders):
        scenario.add_roots(k % NUM_INSTANCES, [obj])
    scenario.objects = np.array(holders, dtype=np.int64)
    return scenario


def reference_heap(seed, compressed=False, regions=4, objects=1200, references=0.35, soft=0.5,
                   clock=0x10000, stamp_spread=64, kinds=None, roots_per_instance=12,
                   granules_max=6, tams_gap=0x10000):
    """Random heap in which a share of the instances are weak or soft
    references. kinds weighs the referent of each reference object:

    plain   a leaf reached only through references
    strong  any object, which may also be reached through a strong slot
    null    a null referent
    bad     a misaligned reference
    above   an offset at or above TAMS
    remote  a leaf reached only through references, owned by another instance
    chain   another reference object
    shared  the referent of an earlier reference object
    """
    rng = np.random.default_rng(seed)
    clock = parse_int(clock)
    weights = dict(kinds or {"plain": 3, "strong": 3, "null": 1, "bad": 1, "above": 1,
                             "remote": 2, "chain": 2, "shared": 2})
    names = [k for k in REFERENT_KINDS if weights.get(k)]
    mix = np.array([weights[k] for k in names], dtype=float)
    heap = Heap(regions * REGION_BYTES, compressed=compressed)
    heap.tams = regions * REGION_BYTES - tams_gap
    scenario = Scenario(heap)
    slot = heap.slot_bytes
    per_granule = GRANULE_BYTES // slot
    leaf = leaf_type(heap)

    first = 8 // slot
    plain_types = []
    for granules in (1, 2, 3, 4):
        capacity = granules * GRANULE_BYTES // slot
        picks = sorted(set(int(x) for x in rng.integers(first, capacity, 2)))
        plain_types.append(heap.add_instance_type(granules, slots=picks))
    ref_types = []
    for reftype in (REF_SOFT, REF_WEAK):
        for g in range(1, granules_max):
            granules = g + 1 + int(rng.integers(0, 3))
            capacity = granules * GRANULE_BYTES // slot
            free = [i for i in range(first, capacity) if not g * per_granule <= i < (g + 1) * per_granule]
            strong = [int(rng.choice(free))] if rng.random() < 0.7 else []
            ref_types.append((reftype, heap.add_reference_type(granules, reftype, g, slots=strong)))

    # objects in random regions, some with a gap before them so every line offset occurs
    objs, holders, pending = [], [], []
    for _ in range(objects):
        region = int(rng.integers(0, regions))
        if rng.random() < 0.5:
            start = heap.region_next.get(region, max(region * REGION_BYTES, heap.meta_end))
            heap.region_next[region] = start + GRANULE_BYTES * int(rng.integers(0, 4))
        if rng.random() < references:
            reftype, desc = ref_types[int(rng.integers(0, len(ref_types)))]
            if (reftype == REF_SOFT) != (rng.random() < soft):
                reftype, desc = ref_types[(ref_types.index((reftype, desc)) + len(ref_types) // 2)
                                          % len(ref_types)]
            obj = heap.instance(desc, region)
            heap.set_stamp(obj, (clock + int(rng.integers(-stamp_spread, stamp_spread + 1))) & MASK64)
            holders.append(obj)
            pending += [(obj, b) for b in heap.types[desc][2][1:]]
        else:
            desc = plain_types[int(rng.integers(0, len(plain_types)))]
            obj = heap.instance(desc, region)
            pending += [(obj, b) for b in heap.types[desc][2]]
        objs.append(obj)
    objs = np.array(objs, dtype=np.int64)

    # strong slots point at ordinary objects and reference objects alike
    for obj, byte in pending:
        if rng.random() < 0.15:
            continue
        heap.point(obj, byte, int(objs[rng.integers(0, len(objs))]))

    # referents
    given = []
    for obj in holders:
        kind = names[int(rng.choice(len(names), p=mix / mix.sum()))]
        where = heap.referent_of(obj)
        owner = (obj >> REGION_SHIFT) % NUM_INSTANCES
        if kind == "shared" and not given:
            kind = "plain"
        if kind in ("plain", "remote"):
            choices = [r for r in range(regions) if (r % NUM_INSTANCES == owner) == (kind == "plain")]
            target = heap.instance(leaf, int(choices[int(rng.integers(0, len(choices)))]))
            value = heap.ref(target)
        elif kind == "strong":
            value = heap.ref(int(objs[rng.integers(0, len(objs))]))
        elif kind == "null":
            value = 0
        elif kind == "bad":
            value = heap.ref(int(objs[rng.integers(0, len(objs))])) + (1 if compressed else 8)
        elif kind == "above":
            value = heap.ref(heap.tams + GRANULE_BYTES * int(rng.integers(0, tams_gap // GRANULE_BYTES)))
        elif kind == "chain":
            value = heap.ref(int(holders[int(rng.integers(0, len(holders)))]))
        else:
            value = given[int(rng.integers(0, len(given)))]
        heap.set_slot(where, 0, value & (MASK32 if compressed else MASK64))
        if value:
            given.append(value)

    for inst in range(NUM_INSTANCES):
        picks = np.concatenate([np.array(holders, dtype=np.int64)[rng.integers(0, len(holders), roots_per_instance)],
                                objs[rng.integers(0, len(objs), roots_per_instance)]])
        scenario.add_roots(inst, picks)
    scenario.objects = objs
    return scenario


def bench_reference_heap(seed, heap_bytes, compressed=False, share=8, clock=0x10000, **options):
    """The benchmark heap with one object in share a weak or soft reference.
    Each such object's referent is its first reference slot, and its
    timestamp the word after it, below the clock for half the soft ones."""
    scenario = bench_heap(seed, heap_bytes, compressed=compressed, **options)
    heap = scenario.heap
    rng = np.random.default_rng(seed + 1)
    slot = heap.slot_bytes

    # objects whose type has a slot on a granule boundary past the header
    referent_of, eligible = {}, []
    for obj in scenario.objects.tolist():
        desc = heap.read64(obj)
        if desc not in referent_of:
            kind, size, slot_bytes = heap.types[desc]
            referent_of[desc] = next((b for b in slot_bytes if b % GRANULE_BYTES == 0
                                      and GRANULE_BYTES <= b < size), None)
        if referent_of[desc] is not None:
            eligible.append(obj)
    eligible = np.array(eligible, dtype=np.int64)
    chosen = eligible[rng.random(len(eligible)) < len(scenario.objects) / (share * max(len(eligible), 1))]

    retyped = {}
    for obj in chosen.tolist():
        desc = heap.read64(obj)
        kind, size, slot_bytes = heap.types[desc]
        referent = referent_of[desc]
        reftype = REF_WEAK if rng.random() < 0.5 else REF_SOFT
        if (desc, reftype) not in retyped:
            slots = [b // slot for b in slot_bytes if not referent + 8 <= b < referent + 16]
            retyped[(desc, reftype)] = heap.add_reference_type(size // GRANULE_BYTES, reftype,
                                                               referent // GRANULE_BYTES, slots=slots)
        heap.write64(obj, retyped[(desc, reftype)])
        heap.write64(obj + referent + 8, clock - 1 if rng.random() < 0.5 else clock)
    return scenario


# ----------------------------------------------------------------------------
# Heap written out object by object in a case file
# ----------------------------------------------------------------------------

def parse_int(value):
    if isinstance(value, int):
        return value
    text = value.strip().replace("_", "")
    sign = -1 if text.startswith("-") else 1
    return sign * int(text.lstrip("-+"), 0)


def explicit_heap(spec, compressed=False):
    regions = spec.get("regions", 4)
    limit = parse_int(spec.get("limit", regions * REGION_BYTES))
    heap = Heap(limit, compressed=compressed, image_bytes=regions * REGION_BYTES)
    heap.tams = parse_int(spec.get("tams", limit))
    scenario = Scenario(heap)
    names = {}

    # types
    types = {}
    for name, t in spec.get("types", {}).items():
        if "word0" in t:
            types[name] = heap.add_type_raw(parse_int(t["word0"]), parse_int(t.get("word1", 0)))
            heap.types[types[name]] = (KIND_INSTANCE, 16 * ((parse_int(t["word0"]) >> 16) & 0xFFFF),
                                       [parse_int(b) for b in t.get("slot_bytes", [])])
        elif t.get("kind", "instance") == "instance":
            types[name] = heap.add_instance_type(t["granules"], slots=t.get("slots"),
                                                 offsets=t.get("offsets"))
        names["type:" + name] = types[name]

    # objects, references resolved once every object is placed
    fills = []
    for obj in spec["objects"]:
        at = parse_int(obj["at"]) if "at" in obj else None
        region = obj.get("region", 0)
        kind = obj.get("kind", "instance")
        if "header" in obj:
            size = parse_int(obj.get("size", 16))
            offset = heap.alloc(region, size) if at is None else at
            fills.append((offset, 0, obj["header"], "header"))
        elif kind == "refarray":
            length = obj.get("length", len(obj.get("refs", [])))
            offset = heap.ref_array(region, length=length, at=at)
            fills += [(offset, 16 + i * heap.slot_bytes, r, "slot") for i, r in enumerate(obj.get("refs", []))]
        elif kind == "primarray":
            offset = heap.prim_array(region, obj.get("elem_log2", 0), obj.get("length", 0), at=at)
        else:
            desc = types[obj["type"]]
            offset = heap.instance(desc, region, at=at)
            slot_bytes = heap.types[desc][2]
            fills += [(offset, b, r, "slot") for b, r in zip(slot_bytes, obj.get("refs", []))]
        for byte, r in obj.get("slots", {}).items():
            fills.append((offset, parse_int(byte), r, "slot"))
        names[obj["name"]] = offset

    def resolve(r):
        if r is None:
            return 0
        if isinstance(r, str):
            return heap.ref(names[r])
        if "raw" in r:
            return parse_int(r["raw"]) & MASK64
        if "va_plus" in r:
            return (heap.va + parse_int(r["va_plus"])) & MASK64
        if "offset" in r:
            return heap.ref(parse_int(r["offset"]))
        base = names[r["to"]] + parse_int(r.get("plus", 0))
        return (heap.va + base) & MASK64 if not compressed else (base >> 3) & MASK32

    for offset, byte, r, what in fills:
        if what == "header":
            value = parse_int(r) if isinstance(r, (str, int)) and not (isinstance(r, str) and r in names) \
                else None
            if value is None:
                value = names[r] if isinstance(r, str) else names[r["to"]] + parse_int(r.get("plus", 0))
            heap.write64(offset, value)
        else:
            heap.set_slot(offset, byte, resolve(r))

    for inst, refs in spec.get("roots", {}).items():
        scenario.roots[int(inst)] += [resolve(r) for r in refs]
    for inst, buffers in spec.get("satb", {}).items():
        scenario.satb[int(inst)] += [[resolve(r) for r in buf] for buf in buffers]
    scenario.names = names
    return scenario
