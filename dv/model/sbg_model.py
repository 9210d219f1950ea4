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

# reference types and lists
REF_NONE      = 0
REF_SOFT      = 1
REF_WEAK      = 2
REF_INVALID   = 3
LIST_SOFT     = 0
LIST_WEAK     = 1
LIST_NAMES    = ("soft", "weak")
DISC_HEADER   = 64
BLOCK_ENTRIES = 8
OVERFLOW_MAX  = MASK32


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
    discover: bool = False

    @classmethod
    def from_words(cls, words):
        w = [int(x) & MASK64 for x in words]
        reserved = ((w[1] >> 50) | (w[2] >> 41) | (w[3] >> 41) | (w[4] >> 48) | (w[5] >> 48))
        return cls(va=w[0], pa=w[1] & MASK48, compressed=bool((w[1] >> 48) & 1),
                   limit=w[2] & MASK41, tams=w[3] & MASK41, bitmap=w[4] & MASK48,
                   live=w[5] & MASK48, spill=w[6] & MASK48, spill_blocks=w[6] >> 48,
                   root=w[7] & MASK48, root_count=w[7] >> 48, reserved=reserved,
                   discover=bool((w[1] >> 49) & 1))

    @property
    def ref_bytes(self):
        return 4 if self.compressed else 8

    @property
    def bitmap_bytes(self):
        return -(-self.limit // 8192) * 64

    @property
    def live_bytes(self):
        return round_up(-(-self.limit // (1 << REGION_SHIFT)) * 4, LINE_BYTES)

    def errors(self, disc=None):
        """Every descriptor rule that fails, empty when the descriptor is accepted."""
        top = 1 << 48
        disc = disc or DiscRegs()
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
            (not self.discover or disc.base + disc.area_bytes <= top, "discovery area"),
            (self.reserved == 0, "reserved bits"),
        ]
        return [name for ok, name in rules if not ok]

    def heap_key(self):
        return (self.va, self.pa, self.compressed, self.limit, self.tams, self.bitmap, self.live,
                self.discover)

    def ranges(self, disc=None):
        """(name, base, bytes) of every memory range of the job."""
        ranges = [
            ("heap", self.pa, self.limit),
            ("bitmap", self.bitmap, self.bitmap_bytes),
            ("live", self.live, self.live_bytes),
            ("spill", self.spill, 64 * self.spill_blocks),
            ("root", self.root, self.ref_bytes * self.root_count),
        ]
        if self.discover:
            disc = disc or DiscRegs()
            ranges.append(("disc", disc.base, disc.area_bytes))
        return ranges


# ----------------------------------------------------------------------------
# Discovery registers of one instance's slot
# ----------------------------------------------------------------------------

@dataclass
class DiscRegs:
    base: int = 0
    size: int = 0
    clock: int = 0

    @property
    def area_bytes(self):
        return 64 * (1 + 2 * self.size)

    @property
    def room(self):
        return BLOCK_ENTRIES * self.size

    def entry_addr(self, which, index):
        return self.base + DISC_HEADER + 64 * self.size * which + 8 * index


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


def window_status(window, rings, d, satb_window, disc=None):
    """Status of one instance's job under its slot's window, None when it passes.

    The rings are checked before the descriptor fetch, the job's ranges only
    once the descriptor has passed its own check."""
    if not (inside(window, *rings.job) and inside(window, *rings.cpl)):
        return STATUS_WINDOW
    if d.errors(disc):
        return STATUS_BAD_DESC
    checks = [inside(window, base, nbytes) for _, base, nbytes in d.ranges(disc)]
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
    disc: list = None

    def disc_of(self, inst):
        return self.disc[inst] if self.disc else DiscRegs()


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
class ListOutcome:
    """Candidates, entries and overflows of one instance's list."""
    candidates: set = field(default_factory=set)
    optional: set = field(default_factory=set)
    entries: list = field(default_factory=list)
    overflows: int = 0
    dropped: dict = field(default_factory=lambda: {"null": 0, "bad": 0, "above": 0, "kept": 0})
    later_line: int = 0


@dataclass
class Result:
    completions: list
    bitmap: tuple = None
    live: tuple = None
    marked: np.ndarray = None
    lists: list = None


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

    def check(self, objs, discover=False):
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

        # reference types, read only in a discovering job
        if discover:
            reftype, referent = self.ref_fields(word0)
            holder = instance & ((reftype == REF_SOFT) | (reftype == REF_WEAK))
            bit = referent * U64(GRANULE_BYTES // self.d.ref_bytes)
            named = (bit < U64(64)) & (((word1 >> np.minimum(bit, U64(63))) & U64(1)) == 1)
            ok &= ~(instance & (reftype == REF_INVALID))
            ok &= ~(holder & (listed | (referent == 0) | (referent >= granules) | ~named))

        bad_count = ok & listed & (count > U64(OFFSET_LIST_MAX))
        if bad_count.any():
            raise ModelError("offset list count above %d" % OFFSET_LIST_MAX)
        return ok, size, kind, listed, word1, length

    @staticmethod
    def ref_fields(word0):
        """Reference type and referent granule of type descriptor words."""
        return (word0 >> U64(32)) & U64(3), (word0 >> U64(34)) & U64(31)

    def holders(self, objs, kind):
        """Reference type and referent granule of each object, type 0 for arrays."""
        desc = self.words[objs >> U64(3)] & U64(MASK41)
        reftype, referent = self.ref_fields(self.words[desc >> U64(3)])
        reftype = np.where(kind == KIND_INSTANCE, reftype, U64(REF_NONE))
        return reftype, referent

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

CUT_ALL = "all"


def run_job(mem, job, cut=None):
    """Expected completions, bitmap and live-byte table of one job on mem.

    In a discovering job, cut decides which candidates are listed: None fills
    each list in the order of discovery, a set of holder heap offsets lists
    exactly those holders, and CUT_ALL lists every candidate."""
    descs = [Descriptor.from_words(words) for words in job.descs]

    if job.window is not None:
        failed = {i: window_status(job.window, job.rings[i], d, job.satb_window, job.disc_of(i))
                  for i, d in enumerate(descs)}
        failed = {i: code for i, code in failed.items() if code is not None}
        if failed:
            return _abort_all(failed, None, lambda i: job.desc_addrs[i])
    rejected = [i for i, d in enumerate(descs) if d.errors(job.disc_of(i))]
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
    clocks = np.array([job.disc_of(i).clock for i in range(NUM_INSTANCES)], dtype=U64)
    lists = [[ListOutcome(), ListOutcome()] for _ in range(NUM_INSTANCES)]
    cut_holders = np.array(sorted(cut), dtype=U64) if isinstance(cut, (set, frozenset)) else None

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
        ok, size, kind, listed, word1, length = heap.check(objs, d.discover)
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
        if d.discover:
            refs, decoders, soft = discover(heap, job, objs, kind, owner, positions, refs, decoders,
                                            soft, mutated, clocks, lists, cut, cut_holders)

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
                  marked=marked_objs,
                  lists=lists if d.discover else None)


# ----------------------------------------------------------------------------
# Reference discovery
# ----------------------------------------------------------------------------

def discover(heap, job, objs, kind, owner, positions, refs, decoders, soft, mutated, clocks, lists,
             cut, cut_holders):
    """Takes the tagged referents of the scanned reference objects out of the
    ordinary slots, lists the candidates and returns the references to decode
    next: ordinary slots, bad referents and the referents of overflows."""
    d = heap.d
    reftype, referent = heap.holders(objs, kind)
    sel = np.nonzero((reftype == REF_SOFT) | (reftype == REF_WEAK))[0]
    if not len(sel):
        return refs, decoders, soft
    holder = objs[sel]
    where = holder + referent[sel] * U64(GRANULE_BYTES)
    stamp = heap.words[(where + U64(8)) >> U64(3)]
    holder_owner = owner[sel]
    weak = reftype[sel] == REF_WEAK
    tagged = weak | (stamp < clocks[holder_owner])
    optional = np.isin(where, mutated) | np.isin(where + U64(8), mutated)
    if cut_holders is not None:
        tagged |= np.isin(holder, cut_holders)

    for k in np.nonzero(~tagged)[0].tolist():
        lists[int(holder_owner[k])][LIST_SOFT].dropped["kept"] += 1

    # A holder whose referent or timestamp is stored during the job may be read
    # with either value, so it may be a candidate whatever its snapshot gives.
    for k in np.nonzero(optional)[0].tolist():
        lists[int(holder_owner[k])][LIST_WEAK if weak[k] else LIST_SOFT].optional.add(int(holder[k]))

    # tagged referents leave the ordinary slots
    keep = ~np.isin(positions, where[tagged])
    holder, where, holder_owner = holder[tagged], where[tagged], holder_owner[tagged]
    which = np.where(weak[tagged], LIST_WEAK, LIST_SOFT)
    optional = optional[tagged]
    values = heap.read_slots(where)
    offsets, bad, good = decode(values, d)

    # candidates, in the order of their holders
    follow = bad.copy()
    above = ~bad & (values != 0) & ~good
    for name, sel in (("null", values == 0), ("bad", bad), ("above", above)):
        for k in np.nonzero(sel)[0].tolist():
            lists[int(holder_owner[k])][int(which[k])].dropped[name] += 1
    for k in np.nonzero(good)[0].tolist():
        inst, index, obj = int(holder_owner[k]), int(which[k]), int(holder[k])
        outcome = lists[inst][index]
        (outcome.optional if optional[k] else outcome.candidates).add(obj)
        if cut == CUT_ALL:
            listed = True
        elif cut is not None:
            listed = obj in cut
        else:
            listed = len(outcome.entries) < job.disc_of(inst).room
        if listed:
            outcome.entries.append(obj)
            outcome.later_line += int(where[k]) // LINE_BYTES != obj // LINE_BYTES
        else:
            outcome.overflows += 1
            follow[k] = True

    return (np.concatenate([refs[keep], values[follow]]),
            np.concatenate([decoders[keep], holder_owner[follow]]),
            np.concatenate([soft[keep], np.isin(where[follow], mutated)]))


def lists_fixed(mem, job):
    """True when no list can overflow or every list is empty, and no holder's
    referent or timestamp is stored during the job, so that the lists, the
    bitmap and the counts have one outcome only."""
    result = run_job(mem, job, cut=set())
    if any(outcome.optional for inst in result.lists for outcome in inst):
        return False
    return all(job.disc_of(i).size == 0 or job.disc_of(i).room >= len(outcome.candidates)
               for i in range(NUM_INSTANCES) for outcome in result.lists[i])


# ----------------------------------------------------------------------------
# Check of the written lists
# ----------------------------------------------------------------------------

@dataclass
class Written:
    """Header block and list entries that one instance left in its area."""
    header: list
    entries: list


def read_written(mem, disc):
    """Header and list words of one area, as found in mem."""
    header = [mem.read(disc.base + 8 * w) for w in range(8)]
    entries = [[mem.read(disc.entry_addr(which, i)) for i in range(disc.room)] for which in (0, 1)]
    return Written(header=header, entries=entries)


def check_lists(mem, job, written, tag, fixed=False, others=()):
    """Checks the areas written by a discovering job.

    written maps each instance whose job completed OK to its Written. The
    entries are checked as a set: each is a candidate of its list, none is
    listed twice, the entries plus the overflow count equal the candidates,
    and an overflow is counted only in a full list. The returned result is
    the job marked with exactly the listed holders cut, against which the
    bitmap, live-byte table and counts are then compared. The host clears the
    lists before the job, so every word past a list's entries must still be
    zero. With fixed set, the lists must also hold exactly the model's single
    outcome. others holds the listed holders of the instances whose areas are
    not given, which only a job with one outcome can supply."""
    errors = []
    d = Descriptor.from_words(job.descs[0])
    listed = {}
    for inst, area in sorted(written.items()):
        disc = job.disc_of(inst)
        header = area.header
        counts, overflows = header[0:2], header[2:4]
        if header[4] & 0xFF != tag or header[4] >> 8 or any(header[5:8]):
            errors.append("instance %d: header words 4 to 7 are %s, expected tag %02x and zeros"
                          % (inst, " ".join("%x" % w for w in header[4:8]), tag))
        for which in (LIST_SOFT, LIST_WEAK):
            name = "instance %d %s list" % (inst, LIST_NAMES[which])
            if counts[which] > disc.room:
                errors.append("%s: %d entries in a list of %d" % (name, counts[which], disc.room))
                continue
            stray = [i for i, value in enumerate(area.entries[which]) if i >= counts[which] and value]
            if stray:
                errors.append("%s: %d words past the %d entries written, the first at index %d"
                              % (name, len(stray), counts[which], stray[0]))
            for index, value in enumerate(area.entries[which][:counts[which]]):
                offset = (value - d.va) & MASK64
                if value < d.va or offset >= d.limit or offset % GRANULE_BYTES:
                    errors.append("%s: entry %d is %016x, not a heap object" % (name, index, value))
                    continue
                if offset in listed:
                    errors.append("%s: entry %d (%016x) is listed twice" % (name, index, value))
                listed[offset] = (inst, which, index)
    if errors:
        return errors, None

    result = run_job(mem, job, cut=set(listed) | set(others))
    single = run_job(mem, job).lists if fixed else None
    for offset, (inst, which, index) in sorted(listed.items()):
        outcome = result.lists[inst][which]
        if offset not in outcome.candidates and offset not in outcome.optional:
            errors.append("instance %d %s list: entry %d (%016x) is not a candidate of the list"
                          % (inst, LIST_NAMES[which], index, d.va + offset))
    for inst, area in sorted(written.items()):
        disc = job.disc_of(inst)
        for which in (LIST_SOFT, LIST_WEAK):
            name = "instance %d %s list" % (inst, LIST_NAMES[which])
            outcome = result.lists[inst][which]
            entries, overflows = area.header[which], area.header[2 + which]
            listed_optional = {o for o in outcome.optional if listed.get(o, (None, None))[:2] == (inst, which)}
            low = len(outcome.candidates) + len(listed_optional)
            high = len(outcome.candidates) + len(outcome.optional)
            if not low <= entries + overflows <= high:
                errors.append("%s: %d entries and %d overflows, %d candidates%s"
                              % (name, entries, overflows, low,
                                 "" if low == high else " to %d" % high))
            if overflows and entries != disc.room:
                errors.append("%s: %d overflows counted with %d of %d entries"
                              % (name, overflows, entries, disc.room))
            if fixed:
                expected = single[inst][which]
                if sorted(expected.entries) != sorted(o for o, w in listed.items() if w[:2] == (inst, which)):
                    errors.append("%s: the entries differ from the single outcome of %d entries"
                                  % (name, len(expected.entries)))
    return errors, result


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
        self.stored = set()
        self.news = {t: [] for t in self.threads}
        self.stores = 0

        reach = run_job(mem, job, cut=CUT_ALL).marked
        ok, size, kind, listed, word1, length = self.view.check(reach)
        positions, index = self.view.slots(reach, size, kind, listed, word1, length)
        self.reach = reach
        self.slots = positions
        self.slot_object = reach[index]
        arrays = np.nonzero(kind == KIND_REF_ARRAY)[0]
        self.longest = int(reach[arrays[np.argmax(length[arrays])]]) if len(arrays) else None
        self.free = self.new_space()

        # reference objects, whose referent the program may get or whose stamp it may store
        self.referents = []
        self.stamped = []
        if self.d.discover:
            reftype, referent = self.view.holders(reach, kind)
            holder = ok & ((reftype == REF_SOFT) | (reftype == REF_WEAK))
            self.referents = (reach[holder] + referent[holder] * U64(GRANULE_BYTES)).tolist()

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
        self.stored.add(slot)
        self.stores += 1
        if len(self.pending[thread]) == self.buffer:
            self.hand(thread)

    def get(self, thread, slot):
        """The program reads a referent, which the host logs first."""
        value = self.read_slot(slot)
        if value == 0:
            return
        log = self.log_next[thread]
        self.log_next[thread] += self.d.ref_bytes
        self.log.append((log, value))
        self.pending[thread].append(log)
        self.ops[thread].append(("get", self.d.pa + slot, self.d.ref_bytes, value, log))
        if len(self.pending[thread]) == self.buffer:
            self.hand(thread)

    def stamp(self, thread, word):
        """An aligned 8-byte store of a soft reference's timestamp."""
        old = self.current.get(word, int(self.view.words[word >> 3]))
        new = int(self.rng.integers(0, 1 << 63)) if self.rng.random() < 0.5 else old ^ 1
        self.ops[thread].append(("stamp", self.d.pa + word, old, new))
        self.current[word] = new
        self.stamped.append(word)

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
            for _ in range(int(self.spec.get("gets", 0)) // len(self.threads) if self.referents else 0):
                slot = self.old_slot(thread, np.array(self.referents, dtype=U64))
                if slot is not None:
                    self.get(thread, slot)
                self.gap(thread)
            for _ in range(int(self.spec.get("stamps", 0)) // len(self.threads) if self.referents else 0):
                word = self.old_slot(thread, np.array(self.referents, dtype=U64) + U64(8))
                if word is not None:
                    self.stamp(thread, word)
                self.gap(thread)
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
        referents = set(self.referents)
        mutated = np.array(sorted(set(s for s in self.owner_thread if s not in referents
                                      or s in self.stored) | set(self.stamped)), dtype=U64)
        return Mutation(threads=self.ops, buffers=self.buffers, log=self.log, mutated=mutated,
                        stores=self.stores)
