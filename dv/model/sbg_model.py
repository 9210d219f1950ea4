# ============================================================================
# sbg_model.py : transaction-level reference marker
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from sbg_heap import (GRANULE_BYTES, KIND_INSTANCE, KIND_INVALID, KIND_REF_ARRAY, LINE_BYTES,
                      MASK32, MASK41, MASK48, MASK64, NUM_INSTANCES, OFFSET_LIST_MAX, REGION_SHIFT, TYPE_CODE, round_up)

# ----------------------------------------------------------------------------
# Status codes
# ----------------------------------------------------------------------------

STATUS_OK           = 0x00
STATUS_BAD_DESC     = 0x01
STATUS_DESC_FAULT   = 0x02
STATUS_AXI_ERROR    = 0x03
STATUS_POISON       = 0x04
STATUS_RANGE_FAULT  = 0x05
STATUS_SPILL_FULL   = 0x06
STATUS_BAD_SATB     = 0x07
STATUS_HOST_ABORT   = 0x08
STATUS_REMOTE_ABORT = 0x09
STATUS_LINK_DOWN    = 0x0A
STATUS_WINDOW       = 0x0B

LIVE_MAX   = MASK32
DENSE_MAX  = 1 << 30
U64        = np.uint64


class ModelError(Exception):
    """Input outside what the specification defines."""


# ----------------------------------------------------------------------------
# Job descriptor
# ----------------------------------------------------------------------------

@dataclass
class Descriptor:
    va: int
    pa: int
    compressed: bool
    limit: int
    tams: int
    bitmap: int
    live: int
    spill: int
    spill_blocks: int
    root: int
    root_count: int
    reserved: int

    @classmethod
    def from_words(cls, words):
        w = [int(x) & MASK64 for x in words]
        reserved = ((w[1] >> 49) | (w[2] >> 41) | (w[3] >> 41) | (w[4] >> 48) | (w[5] >> 48))
        return cls(va=w[0], pa=w[1] & MASK48, compressed=bool((w[1] >> 48) & 1),
                   limit=w[2] & MASK41, tams=w[3] & MASK41, bitmap=w[4] & MASK48,
                   live=w[5] & MASK48, spill=w[6] & MASK48, spill_blocks=w[6] >> 48,
                   root=w[7] & MASK48, root_count=w[7] >> 48, reserved=reserved)

    @property
    def ref_bytes(self):
        return 4 if self.compressed else 8

    @property
    def bitmap_bytes(self):
        return -(-self.limit // 8192) * 64

    @property
    def live_bytes(self):
        return round_up(-(-self.limit // (1 << REGION_SHIFT)) * 4, LINE_BYTES)

    def errors(self):
        """Every descriptor rule that fails, empty when the descriptor is accepted."""
        top = 1 << 48
        rules = [
            (0 < self.limit <= 1 << 40 and self.limit % 64 == 0, "heap limit"),
            (self.tams <= self.limit and self.tams % 16 == 0, "tams"),
            (self.va % 16 == 0 and self.pa % 64 == 0, "heap base alignment"),
            (self.pa + self.limit <= top and self.va + self.limit <= 1 << 64, "heap end"),
            (self.bitmap % 64 == 0 and self.bitmap + self.bitmap_bytes <= top, "bitmap range"),
            (self.live % 64 == 0 and self.live + self.live_bytes <= top, "live range"),
            (self.spill % 64 == 0 and self.spill_blocks != 0
             and self.spill + 64 * self.spill_blocks <= top, "spill range"),
            (self.root % self.ref_bytes == 0
             and self.root + self.ref_bytes * self.root_count <= top, "root range"),
            (self.reserved == 0, "reserved bits"),
        ]
        return [name for ok, name in rules if not ok]

    def heap_key(self):
        return (self.va, self.pa, self.compressed, self.limit, self.tams, self.bitmap, self.live)

    def ranges(self):
        """(name, base, bytes) of every memory range of the job."""
        return [
            ("heap", self.pa, self.limit),
            ("bitmap", self.bitmap, self.bitmap_bytes),
            ("live", self.live, self.live_bytes),
            ("spill", self.spill, 64 * self.spill_blocks),
            ("root", self.root, self.ref_bytes * self.root_count),
        ]


# ----------------------------------------------------------------------------
# Memory window of a slot
# ----------------------------------------------------------------------------

@dataclass
class Rings:
    """Job, completion and SATB rings of one instance, as (base, bytes)."""
    job: tuple
    cpl: tuple
    satb: tuple


def inside(window, base, nbytes):
    """An empty range passes, anything in an empty window fails."""
    low, high = window
    if nbytes == 0:
        return True
    return low < high and low <= base and base + nbytes <= high


def window_status(window, rings, d, satb_window):
    """Status of one instance's job under its slot's window, None when it passes.

    The rings are checked before the descriptor fetch, the job's ranges only
    once the descriptor has passed its own check."""
    if not (inside(window, *rings.job) and inside(window, *rings.cpl)):
        return STATUS_WINDOW
    if d.errors():
        return STATUS_BAD_DESC
    checks = [inside(window, base, nbytes) for _, base, nbytes in d.ranges()]
    checks += [inside(window, *rings.satb), inside(window, *satb_window)]
    return None if all(checks) else STATUS_WINDOW


# ----------------------------------------------------------------------------
# Job input and expected result
# ----------------------------------------------------------------------------

@dataclass
class SatbBuffer:
    entry: int
    addr: int
    count: int


@dataclass
class Job:
    descs: list
    desc_addrs: list
    satb: dict = field(default_factory=dict)
    satb_window: tuple = (0, 0)
    mutated: np.ndarray = None
    window: tuple = None
    rings: list = None


@dataclass
class Completion:
    status: int = STATUS_OK
    objects: int = 0
    bytes: int = 0
    bad_min: int = 0
    bad_max: int = 0
    faults: set = field(default_factory=set)
    exact: bool = True


@dataclass
class Result:
    completions: list
    bitmap: tuple = None
    live: tuple = None
    marked: np.ndarray = None


def abort_statuses(causes=None, resets=(), done=()):
    """Status of each instance when a job ends in an abort, None for an instance
    that was reset and writes no record.

    causes maps an instance to the status of its own abort (a CTRL abort or a
    fault) that reached it first, resets holds the instances reset during the
    job, and done the instances that took DONE before any abort or reset
    reached them. A neighbour of a reset instance sees a link fall and reports
    LINK_DOWN, unless its own cause came first. Every other instance takes an
    ABORT and reports REMOTE_ABORT."""
    causes = dict(causes or {})
    resets, done = set(resets), set(done)
    if not causes and not resets:
        raise ModelError("an aborted job needs a cause or a reset")
    if resets & set(causes) or resets & done:
        raise ModelError("a reset instance has no cause of its own and no DONE")
    neighbours = {(r + step) % NUM_INSTANCES for r in resets for step in (1, -1)}
    statuses = []
    for inst in range(NUM_INSTANCES):
        if inst in resets:
            statuses.append(None)
        elif inst in done:
            statuses.append(STATUS_OK)
        elif inst in causes:
            statuses.append(causes[inst])
        elif inst in neighbours:
            statuses.append(STATUS_LINK_DOWN)
        else:
            statuses.append(STATUS_REMOTE_ABORT)
    return statuses


def _abort_all(origins, status, fault_of):
    """origins is a set of instances sharing status, or a map of instance to status."""
    causes = dict(origins) if isinstance(origins, dict) else {inst: status for inst in origins}
    result = []
    statuses = abort_statuses(causes)
    for inst, code in enumerate(statuses):
        if inst in causes:
            result.append(Completion(status=code, faults={fault_of(inst)} - {0},
                                     exact=code in (STATUS_BAD_DESC, STATUS_WINDOW)))
        else:
            result.append(Completion(status=code, exact=False))
    return Result(completions=result)


# ----------------------------------------------------------------------------
# Reference decoding
# ----------------------------------------------------------------------------

def decode(refs, d):
    """Returns (offsets, bad mask, good mask) for an array of references."""
    refs = refs.astype(U64)
    null = refs == 0
    if d.compressed:
        offsets = (refs & U64(MASK32)) << U64(3)
        bad = np.zeros(len(refs), dtype=bool)
    else:
        offsets = refs - U64(d.va)
        bad = (refs < U64(d.va)) | ((offsets >> U64(40)) != 0)
    bad |= (offsets >= U64(d.limit)) | ((offsets & U64(15)) != 0)
    bad &= ~null
    good = ~null & ~bad & (offsets < U64(d.tams))
    return offsets, bad, good


def encode(offsets, d):
    offsets = np.asarray(offsets, dtype=U64)
    if d.compressed:
        return offsets >> U64(3)
    return offsets + U64(d.va)


# ----------------------------------------------------------------------------
# Object checks and slots
# ----------------------------------------------------------------------------

class HeapView:
    def __init__(self, mem, d):
        if d.limit > DENSE_MAX:
            raise ModelError("heap limit 0x%x is beyond what the model holds densely" % d.limit)
        self.words = mem.dense(d.pa, round_up(d.limit, 8))
        self.u32 = self.words.view(np.uint32)
        self.d = d

    def check(self, objs):
        """Validity and size in bytes of the objects at heap offsets objs."""
        d, words = self.d, self.words
        n = len(objs)
        header = words[objs >> U64(3)]
        desc = header & U64(MASK41)
        ok = ((desc & U64(15)) == 0) & (desc + U64(16) <= U64(d.limit))
        desc = np.where(ok, desc, U64(0))
        word0 = words[desc >> U64(3)]
        word1 = words[(desc >> U64(3)) + U64(1)]
        kind = (word0 >> U64(8)) & U64(3)
        ok &= ((word0 & U64(0xFF)) == TYPE_CODE) & (kind != KIND_INVALID)

        granules = (word0 >> U64(16)) & U64(0xFFFF)
        instance = kind == KIND_INSTANCE
        listed = instance & (((word0 >> U64(10)) & U64(1)) == 1)
        ok &= ~(instance & (granules == 0))

        # offset list: 64-byte aligned and wholly below the limit
        list_ok = ((word1 & U64(63)) == 0) & (word1 < U64(d.limit))
        count = np.zeros(n, dtype=U64)
        index = listed & list_ok
        count[index] = self.u32[word1[index] >> U64(2)]
        list_ok &= word1 + U64(4) * (count + U64(1)) <= U64(d.limit)
        ok &= ~listed | list_ok

        length = words[(objs >> U64(3)) + U64(1)] & U64(MASK32)
        elem_log2 = np.where(kind == KIND_REF_ARRAY, U64(2 if d.compressed else 3),
                             (word0 >> U64(12)) & U64(3))
        array_size = (U64(16) + (length << elem_log2) + U64(15)) & ~U64(15)
        size = np.where(instance, granules * U64(16), array_size)
        ok &= objs + size <= U64(d.tams)

        bad_count = ok & listed & (count > U64(OFFSET_LIST_MAX))
        if bad_count.any():
            raise ModelError("offset list count above %d" % OFFSET_LIST_MAX)
        return ok, size, kind, listed, word1, length

    def slots(self, objs, size, kind, listed, word1, length):
        """Heap offsets of every slot of valid objects, with the object index."""
        slot = U64(self.d.ref_bytes)
        positions, owners = [], []

        # reference bitmap
        plain = np.nonzero((kind == KIND_INSTANCE) & ~listed)[0]
        for bit in range(64):
            byte = U64(bit) * slot
            sel = plain[(((word1[plain] >> U64(bit)) & U64(1)) == 1) & (byte < size[plain])]
            positions.append(objs[sel] + byte)
            owners.append(sel)

        # offset lists, grouped by list
        listed_idx = np.nonzero(listed)[0]
        for table in np.unique(word1[listed_idx]):
            sel = listed_idx[word1[listed_idx] == table]
            start = int(table >> U64(2)) + 1
            entries = self.u32[start:start + int(self.u32[start - 1])].astype(U64)
            if (entries % slot).any():
                raise ModelError("offset list at 0x%x holds a misaligned slot offset" % int(table))
            inside = entries[None, :] < size[sel][:, None]
            grid = objs[sel][:, None] + entries[None, :]
            positions.append(grid[inside])
            owners.append(np.broadcast_to(sel[:, None], grid.shape)[inside])

        # reference array elements
        arrays = np.nonzero(kind == KIND_REF_ARRAY)[0]
        counts = length[arrays].astype(np.int64)
        total = int(counts.sum())
        if total:
            which = np.repeat(arrays, counts)
            rank = np.arange(total, dtype=np.int64) - np.repeat(np.cumsum(counts) - counts, counts)
            positions.append(objs[which] + U64(16) + rank.astype(U64) * slot)
            owners.append(which)

        positions = np.concatenate(positions).astype(U64)
        owners = np.concatenate(owners).astype(np.int64)
        return positions, owners

    def read_slots(self, positions):
        if self.d.compressed:
            return self.u32[positions >> U64(2)].astype(U64)
        return self.words[positions >> U64(3)]


def read_refs(mem, addr, count, ref_bytes):
    """References of a root array or SATB buffer, as read."""
    if count == 0:
        return np.zeros(0, dtype=U64)
    base = addr & ~7
    words = mem.dense(base, round_up(addr + count * ref_bytes, 8) - base)
    if ref_bytes == 8:
        return words
    first = (addr - base) // 4
    return words.view(np.uint32)[first:first + count].astype(U64)


# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------

def run_job(mem, job):
    """Expected completions, bitmap and live-byte table of one job on mem."""
    descs = [Descriptor.from_words(words) for words in job.descs]

    if job.window is not None:
        failed = {i: window_status(job.window, job.rings[i], d, job.satb_window)
                  for i, d in enumerate(descs)}
        failed = {i: code for i, code in failed.items() if code is not None}
        if failed:
            return _abort_all(failed, None, lambda i: job.desc_addrs[i])
    rejected = [i for i, d in enumerate(descs) if d.errors()]
    if rejected:
        return _abort_all(rejected, STATUS_BAD_DESC, lambda i: job.desc_addrs[i])
    d = descs[0]
    if any(other.heap_key() != d.heap_key() for other in descs):
        raise ModelError("the four descriptors disagree on the heap")

    # SATB buffers outside the window or misaligned
    win_base, win_size = job.satb_window
    bad_satb = {}
    for inst, buffers in job.satb.items():
        for buf in buffers:
            inside = win_base <= buf.addr and buf.addr + buf.count * d.ref_bytes <= win_base + win_size
            if not inside or buf.addr % d.ref_bytes:
                bad_satb.setdefault(inst, buf.entry)
                break
    if bad_satb:
        return _abort_all(set(bad_satb), STATUS_BAD_SATB, lambda i: bad_satb[i])

    heap = HeapView(mem, d)
    granules = d.tams // GRANULE_BYTES
    regions = d.live_bytes // 4

    # initial bitmap and live-byte table
    bitmap_words = mem.dense(d.bitmap, d.bitmap_bytes)
    bitmap_bytes = bitmap_words.view(np.uint8)
    marked = np.unpackbits(bitmap_bytes, bitorder="little")[:granules].astype(bool)
    live_words = mem.dense(d.live, d.live_bytes)
    live_init = live_words.view(np.uint32).astype(np.int64)
    live_add = np.zeros(regions, dtype=np.int64)

    invalid = np.zeros(granules, dtype=bool)
    invalid_hits = np.zeros(granules, dtype=np.int64)
    objects = [0] * NUM_INSTANCES
    nbytes = [0] * NUM_INSTANCES
    bad = [0] * NUM_INSTANCES
    faults = [set() for _ in range(NUM_INSTANCES)]

    # roots and SATB entries, decoded by the instance they were given to
    refs, decoders = [], []
    for inst, dd in enumerate(descs):
        values = read_refs(mem, dd.root, dd.root_count, d.ref_bytes)
        refs.append(values)
        decoders.append(np.full(len(values), inst, dtype=np.int64))
        for buf in job.satb.get(inst, []):
            values = read_refs(mem, buf.addr, buf.count, d.ref_bytes)
            refs.append(values)
            decoders.append(np.full(len(values), inst, dtype=np.int64))
    refs = np.concatenate(refs).astype(U64)
    decoders = np.concatenate(decoders)

    # A slot that the mutator overwrites may be read after the store, so a bad
    # value held there at the snapshot is counted by its owner at most once.
    mutated = np.zeros(0, dtype=U64) if job.mutated is None else np.asarray(job.mutated, dtype=U64)
    soft = np.zeros(len(refs), dtype=bool)
    soft_bad = [0] * NUM_INSTANCES
    newly_marked = []

    while len(refs):
        offsets, is_bad, good = decode(refs, d)

        # bad references, counted by the decoding instance
        for inst in range(NUM_INSTANCES):
            sel = is_bad & (decoders == inst)
            bad[inst] += int(sel.sum())
            soft_bad[inst] += int((sel & soft).sum())
            faults[inst].update(int(v) for v in np.unique(refs[sel]))

        # test and set, invalid headers leave no mark
        target = (offsets[good] >> U64(4)).astype(np.int64)
        target = target[~marked[target]]
        known = invalid[target]
        np.add.at(invalid_hits, target[known], 1)
        target, hits = np.unique(target[~known], return_counts=True)
        objs = target.astype(U64) << U64(4)
        ok, size, kind, listed, word1, length = heap.check(objs)
        invalid[target[~ok]] = True
        invalid_hits[target[~ok]] += hits[~ok]

        # valid objects: count, add live bytes, scan
        target, objs = target[ok], objs[ok]
        size, kind, listed, word1, length = size[ok], kind[ok], listed[ok], word1[ok], length[ok]
        marked[target] = True
        newly_marked.append(objs)
        owner = ((objs >> U64(REGION_SHIFT)) & U64(3)).astype(np.int64)
        for inst in range(NUM_INSTANCES):
            sel = owner == inst
            objects[inst] += int(sel.sum())
            nbytes[inst] += int(size[sel].sum())
        np.add.at(live_add, (objs >> U64(REGION_SHIFT)).astype(np.int64), size.astype(np.int64))

        positions, index = heap.slots(objs, size, kind, listed, word1, length)
        refs = heap.read_slots(positions)
        decoders = owner[index]
        soft = np.isin(positions, mutated)

    # references to invalid headers, counted by the owner of the header
    bad_min = [bad[i] - soft_bad[i] for i in range(NUM_INSTANCES)]
    bad_max = list(bad)
    hit = np.nonzero(invalid_hits)[0]
    hit_owner = (hit >> (REGION_SHIFT - 4)) & 3
    rebuilt = encode(hit.astype(U64) << U64(4), d)
    for inst in range(NUM_INSTANCES):
        sel = hit_owner == inst
        bad_min[inst] += int(sel.sum())
        bad_max[inst] += int(invalid_hits[hit[sel]].sum())
        faults[inst].update(int(v) for v in rebuilt[sel])
        if bad_min[inst] == 0 and faults[inst]:
            faults[inst].add(0)

    # expected bitmap and live-byte table
    packed = np.packbits(marked, bitorder="little")
    final_bytes = bitmap_bytes.copy()
    final_bytes[:len(packed)] |= packed
    live_final = np.minimum(live_init + live_add, LIVE_MAX).astype(np.uint32)

    completions = [Completion(objects=objects[i], bytes=nbytes[i], bad_min=bad_min[i],
                              bad_max=bad_max[i], faults=faults[i])
                   for i in range(NUM_INSTANCES)]
    marked_objs = np.sort(np.concatenate(newly_marked)) if newly_marked else np.zeros(0, dtype=U64)
    return Result(completions=completions,
                  bitmap=(d.bitmap, final_bytes.view(U64).copy()),
                  live=(d.live, live_final.view(U64).copy()),
                  marked=marked_objs)


# ----------------------------------------------------------------------------
# Host mutator during the mark
# ----------------------------------------------------------------------------

NEW_OBJECT_SLOTS = 4
NEW_OBJECT_BYTES = round_up(16 + 8 * NEW_OBJECT_SLOTS, LINE_BYTES)


@dataclass
class Mutation:
    """Host program of every mutator thread and the SATB log it leaves."""
    threads: dict
    buffers: dict
    log: list
    mutated: np.ndarray
    stores: int = 0


class Mutator:
    """Plans stores by one mutator thread per instance against the snapshot.

    A thread stores only what a real mutator can reach: null, an object marked
    from the snapshot, or an object it allocated itself above TAMS. Each slot
    below TAMS belongs to one thread, so the old value of every store, and
    with it the SATB log, is fixed before the run.
    """

    def __init__(self, mem, job, spec, heap, log_base):
        self.d = Descriptor.from_words(job.descs[0])
        self.view = HeapView(mem, self.d)
        self.spec = spec
        self.heap = heap
        self.rng = np.random.default_rng(spec.get("seed", 1))
        self.threads = list(spec.get("threads", range(NUM_INSTANCES)))
        self.buffer = int(spec.get("buffer", 8))
        self.log_next = dict(log_base)
        self.ops = {t: [] for t in self.threads}
        self.pending = {t: [] for t in self.threads}
        self.buffers = {t: [] for t in self.threads}
        self.log = []
        self.current = {}
        self.owner_thread = {}
        self.news = {t: [] for t in self.threads}
        self.stores = 0

        reach = run_job(mem, job).marked
        ok, size, kind, listed, word1, length = self.view.check(reach)
        positions, index = self.view.slots(reach, size, kind, listed, word1, length)
        self.reach = reach
        self.slots = positions
        self.slot_object = reach[index]
        arrays = np.nonzero(kind == KIND_REF_ARRAY)[0]
        self.longest = int(reach[arrays[np.argmax(length[arrays])]]) if len(arrays) else None
        self.free = self.new_space()

    # new objects: reference arrays of four slots, 64-byte aligned above TAMS
    def new_space(self):
        d, heap = self.d, self.heap
        count = int(self.spec.get("new_objects", 8)) * len(self.threads)
        need = count * NEW_OBJECT_BYTES
        for region in range(-(-d.limit // (1 << REGION_SHIFT))):
            low = region << REGION_SHIFT
            start = max(heap.region_next.get(region, low), d.tams, heap.meta_end)
            start = round_up(start, LINE_BYTES)
            end = min(low + (1 << REGION_SHIFT), d.limit)
            if start + need <= end:
                return [start + NEW_OBJECT_BYTES * i for i in range(count)]
        raise ModelError("no room for %d new objects between TAMS and the heap limit" % count)

    def ref(self, offset):
        return int(encode([offset], self.d)[0])

    def read_slot(self, offset):
        if offset in self.current:
            return self.current[offset]
        if self.d.compressed:
            return int(self.view.u32[offset >> 2])
        return int(self.view.words[offset >> 3])

    # one thread's program
    def wait(self, thread, kind, value):
        self.ops[thread].append((kind, value))

    def alloc(self, thread):
        offset = self.free.pop()
        word0 = self.heap.add_array_type(KIND_REF_ARRAY)
        self.ops[thread].append(("alloc", self.d.pa + offset, word0, NEW_OBJECT_SLOTS))
        self.news[thread].append(offset)
        for k in range(NEW_OBJECT_SLOTS):
            self.current[offset + 16 + k * self.d.ref_bytes] = 0
        return offset

    def store(self, thread, slot, value):
        old = self.read_slot(slot)
        log = 0
        if old != 0:
            log = self.log_next[thread]
            self.log_next[thread] += self.d.ref_bytes
            self.log.append((log, old))
            self.pending[thread].append(log)
        self.ops[thread].append(("store", self.d.pa + slot, self.d.ref_bytes, old, value, log))
        self.current[slot] = value
        self.stores += 1
        if len(self.pending[thread]) == self.buffer:
            self.hand(thread)

    def hand(self, thread):
        if self.pending[thread]:
            addr, count = self.pending[thread][0], len(self.pending[thread])
            self.ops[thread].append(("hand", addr, count))
            self.buffers[thread].append(SatbBuffer(0, addr, count))
            self.pending[thread] = []

    def target(self, thread):
        """Value of a store: null, a snapshot object or a new object of the thread."""
        mix = self.spec.get("targets", {"null": 0.25, "old": 0.5, "new": 0.25})
        roll = self.rng.random() * sum(mix.values())
        if roll < mix.get("null", 0):
            return 0
        roll -= mix.get("null", 0)
        if roll < mix.get("old", 0) or not self.free and not self.news[thread]:
            return self.ref(int(self.reach[self.rng.integers(0, len(self.reach))]))
        fresh = self.free and (not self.news[thread]
                               or len(self.news[thread]) < self.spec.get("new_objects", 8)
                               and self.rng.random() < 0.3)
        offset = self.alloc(thread) if fresh else self.news[thread][self.rng.integers(0, len(self.news[thread]))]
        return self.ref(offset)

    def old_slot(self, thread, choices):
        """A slot below TAMS that belongs to this thread, or None."""
        for _ in range(16):
            slot = int(choices[self.rng.integers(0, len(choices))])
            if self.owner_thread.setdefault(slot, thread) == thread:
                return slot
        return None

    def gap(self, thread):
        low, high = self.spec.get("gap", [0, 20])
        cycles = int(self.rng.integers(low, high + 1))
        if cycles:
            self.wait(thread, "wait_cycles", cycles)

    def plan(self):
        weights = np.array(self.spec.get("weights", [1] * len(self.threads)), dtype=float)
        total = int(self.spec.get("stores", 100))
        per_thread = np.bincount(self.rng.choice(len(self.threads), total, p=weights / weights.sum()),
                                 minlength=len(self.threads))
        start = min(int(self.spec.get("start_marks", 1)), len(self.reach))
        for thread in self.threads:
            self.wait(thread, "wait_marks", start)

        # stores into the longest reference array while it is scanned
        scan = int(self.spec.get("scan_stores", 0))
        if scan:
            if self.longest is None:
                raise ModelError("no reference array is reached, so none can be mutated in its scan")
            thread = self.threads[0]
            self.ops[thread] = [("wait_read", self.d.pa + self.longest)]
            elements = self.slots[self.slot_object == self.longest]
            for _ in range(scan):
                slot = self.old_slot(thread, elements)
                if slot is not None:
                    self.store(thread, slot, self.target(thread))
                self.gap(thread)

            # the read of the last element's line, logged to show the overlap
            self.wait(thread, "wait_read", self.d.pa + int(elements.max()))

        for k, thread in enumerate(self.threads):
            for _ in range(int(per_thread[k])):
                news = self.news[thread]
                if news and self.rng.random() < self.spec.get("new_stores", 0.2):
                    obj = news[self.rng.integers(0, len(news))]
                    slot = obj + 16 + int(self.rng.integers(0, NEW_OBJECT_SLOTS)) * self.d.ref_bytes
                    self.store(thread, slot, self.target(thread))
                else:
                    slot = self.old_slot(thread, self.slots)
                    if slot is not None:
                        self.store(thread, slot, self.target(thread))
                self.gap(thread)
            self.hand(thread)

        close = self.spec.get("close")
        if close:
            program = self.ops.setdefault(close["instance"], [])
            when = close.get("when", "spill")
            if when == "marks":
                program.append(("wait_marks", min(int(close["marks"]), len(self.reach))))
                when = "now"
            elif when == "idle":
                program.append(("wait_idle", int(close.get("cycles", 64))))
                when = "now"
            program.append(("close", when))
        mutated = np.array(sorted(s for s in self.owner_thread), dtype=U64)
        return Mutation(threads=self.ops, buffers=self.buffers, log=self.log, mutated=mutated,
                        stores=self.stores)
