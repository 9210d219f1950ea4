# ============================================================================
# test_model.py : self-tests of the reference marker
# ============================================================================

import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbg_heap as sh
import sbg_model as sm

VA      = sh.HEAP_VA
MIB     = 1 << 20
BITMAP  = 0x0000_0020_0000_0000
LIVE    = 0x0000_0021_0000_0000
ROOTS   = 0x0000_0040_0000_0000
SATB    = 0x0000_0050_0000_0000
JOBRING = 0xF000_0000_0000


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def descriptor(heap, inst, root_count):
    return [heap.va,
            heap.pa | (int(heap.compressed) << 48),
            heap.limit,
            heap.tams,
            BITMAP,
            LIVE,
            (0x30_0000_0000 + inst * 0x10_0000) | (16 << 48),
            (ROOTS + inst * 0x1000) | (root_count << 48)]


def write_refs(heap, addr, refs):
    for i, value in enumerate(refs):
        if heap.compressed:
            heap.mem.write32(addr + 4 * i, value)
        else:
            heap.mem.write(addr + 8 * i, value)


def run(heap, roots, satb=None, patch=None):
    """roots and satb map an instance to raw reference values."""
    descs = []
    for inst in range(4):
        refs = roots.get(inst, [])
        write_refs(heap, ROOTS + inst * 0x1000, refs)
        descs.append(descriptor(heap, inst, len(refs)))
    for inst, word, value in patch or []:
        descs[inst][word] = value
    buffers = {}
    for inst, lists in (satb or {}).items():
        addr = SATB + inst * 0x1000
        buffers[inst] = []
        for index, refs in enumerate(lists):
            write_refs(heap, addr, refs)
            buffers[inst].append(sm.SatbBuffer(0xF000_0020_0000 + inst * 0x1_0000 + 16 * index,
                                               addr, len(refs)))
            addr += heap.slot_bytes * len(refs)
    job = sm.Job(descs=descs, desc_addrs=[JOBRING + i * 0x1_0000 for i in range(4)],
                 satb=buffers, satb_window=(SATB, 0x10000))
    return sm.run_job(heap.mem, job)


def marks(result):
    """Heap offsets whose mark is set in the expected bitmap."""
    bits = np.unpackbits(result.bitmap[1].view(np.uint8), bitorder="little")
    return [16 * int(g) for g in np.nonzero(bits)[0]]


def live(result, region):
    return int(result.live[1].view(np.uint32)[region])


def counts(result, inst):
    c = result.completions[inst]
    return (c.status, c.objects, c.bytes, c.bad_min, c.bad_max)


def new_heap(regions=4, compressed=False, tams=None):
    heap = sh.Heap(regions * MIB, compressed=compressed)
    if tams is not None:
        heap.tams = tams
    return heap


def leaf(heap, at):
    return heap.instance(heap.add_instance_type(1), 0, at=at)


# ----------------------------------------------------------------------------
# Reference decoding
# ----------------------------------------------------------------------------

def test_null_is_dropped():
    heap = new_heap()
    result = run(heap, {0: [0, 0]})
    assert counts(result, 0) == (0, 0, 0, 0, 0)
    assert marks(result) == []


def test_borrow_and_high_bits_are_bad():
    heap = new_heap()
    leaf(heap, 0x4000)
    refs = [VA - 16, VA + (1 << 40) + 0x4000, (VA + 0x4000) | (1 << 63), VA - (1 << 40) + 0x4000]
    result = run(heap, {2: refs})
    assert counts(result, 2) == (0, 0, 0, 4, 4)
    assert result.completions[2].faults == set(refs)
    assert marks(result) == []


def test_limit_and_alignment():
    heap = new_heap()
    leaf(heap, 0x4000)
    last = leaf(heap, heap.limit - 16)
    refs = [VA + heap.limit, VA + heap.limit + 16, VA + 0x4008, VA + 0x4004, VA + 0x4001, VA + last]
    result = run(heap, {1: refs})
    assert counts(result, 1) == (0, 0, 0, 5, 5)
    # the last granule is owned by instance 3 (region 3)
    assert counts(result, 3) == (0, 1, 16, 0, 0)
    assert marks(result) == [heap.limit - 16]


def test_at_and_above_tams_dropped_without_count():
    heap = new_heap(tams=0x200000)
    leaf(heap, 0x200000)
    leaf(heap, 0x250000)
    result = run(heap, {0: [VA + 0x200000, VA + 0x250000, VA + heap.limit - 16]})
    assert [counts(result, i) for i in range(4)] == [(0, 0, 0, 0, 0)] * 4
    assert marks(result) == []


def test_compressed_decoding():
    heap = new_heap(compressed=True)
    leaf(heap, 0x4000)
    result = run(heap, {0: [0x800, 0x801, 0xFFFF_FFFF, 0x8_0000]})
    # 0x801 is misaligned, 0xffffffff and 0x80000 (offset 4 MiB) are past the limit
    assert counts(result, 0) == (0, 1, 16, 3, 3)
    assert result.completions[0].faults == {0x801, 0xFFFF_FFFF, 0x8_0000}
    assert marks(result) == [0x4000]


def test_owner_is_region_modulo_four():
    heap = new_heap(regions=8)
    pair = heap.add_instance_type(2)
    heap.instance(pair, 5, at=0x500000)
    result = run(heap, {3: [VA + 0x500000]})
    assert counts(result, 1) == (0, 1, 32, 0, 0)
    assert counts(result, 3) == (0, 0, 0, 0, 0)
    assert live(result, 5) == 32 and live(result, 1) == 0
    bitmap = result.bitmap[1].view(np.uint8)
    assert bitmap[0x50000 // 8] == 1 and int(bitmap.sum()) == 1


# ----------------------------------------------------------------------------
# Objects and slots
# ----------------------------------------------------------------------------

def test_reference_bitmap_ignores_slots_past_size():
    heap = new_heap()
    node = heap.add_instance_type(2, slots=[1, 3, 5])
    a = heap.instance(node, 0, at=0x4000)
    targets = [leaf(heap, at) for at in (0x5000, 0x5010, 0x5020)]
    heap.point(a, 8, targets[0])
    heap.point(a, 24, targets[1])
    heap.point(a, 40, targets[2])
    result = run(heap, {0: [VA + a]})
    assert marks(result) == [0x4000, 0x5000, 0x5010]
    assert counts(result, 0) == (0, 3, 64, 0, 0)


def test_reference_bitmap_bit_zero_is_the_header_slot():
    heap = new_heap(compressed=True)
    node = heap.add_instance_type(2, slots=[2, 7, 8])
    a = heap.instance(node, 0, at=0x4000)
    targets = [leaf(heap, at) for at in (0x5000, 0x5010, 0x5020)]
    heap.point(a, 8, targets[0])
    heap.point(a, 28, targets[1])
    heap.point(a, 32, targets[2])
    result = run(heap, {0: [0x4000 >> 3]})
    assert marks(result) == [0x4000, 0x5000, 0x5010]


def test_offset_list_entries_past_size_ignored():
    heap = new_heap()
    node = heap.add_instance_type(3, offsets=[40, 16, 48, 8])
    a = heap.instance(node, 0, at=0x4000)
    for byte, at in ((40, 0x5000), (16, 0x5010), (48, 0x5020), (8, 0x5030)):
        heap.point(a, byte, leaf(heap, at))
    result = run(heap, {0: [VA + a]})
    assert marks(result) == [0x4000, 0x5000, 0x5010, 0x5030]
    assert counts(result, 0) == (0, 4, 48 + 3 * 16, 0, 0)


def test_object_sizes():
    heap = new_heap(compressed=True)
    objs = [heap.ref_array(0, length=3, at=0x4000),      # 16 + 12 -> 32
            heap.prim_array(0, 1, 5, at=0x4100),          # 16 + 10 -> 32
            heap.prim_array(0, 0, 0, at=0x4200),          # 16
            heap.prim_array(0, 3, 17, at=0x4300),         # 16 + 136 -> 160
            heap.ref_array(0, length=0, at=0x4400)]       # 16
    result = run(heap, {0: [o >> 3 for o in objs]})
    assert counts(result, 0) == (0, 5, 32 + 32 + 16 + 160 + 16, 0, 0)
    assert live(result, 0) == 256

    heap = new_heap()
    heap.ref_array(1, length=3, at=0x100000)             # 16 + 24 -> 48
    result = run(heap, {0: [VA + 0x100000]})
    assert counts(result, 1) == (0, 1, 48, 0, 0)


def test_long_array_every_element_scanned():
    heap = new_heap()
    leaves = [leaf(heap, 0x100000 + 16 * i) for i in range(600)]
    array = heap.ref_array(2, refs=leaves, at=0x200010)
    result = run(heap, {0: [VA + array]})
    assert counts(result, 0) == (0, 0, 0, 0, 0)
    assert counts(result, 1) == (0, 600, 600 * 16, 0, 0)
    assert counts(result, 2) == (0, 1, 16 + 600 * 8, 0, 0)
    assert marks(result) == [0x100000 + 16 * i for i in range(600)] + [0x200010]


def test_reserved_fields_and_header_flags_ignored():
    heap = new_heap()
    desc = heap.add_type_raw(0xDEAD_BEEF_0002_30C5, 0x2)
    a = 0x4000
    heap.write64(a, desc | (0x7F_FFFF << 41))
    heap.point(a, 8, leaf(heap, 0x5000))
    result = run(heap, {0: [VA + a]})
    assert marks(result) == [0x4000, 0x5000]
    assert counts(result, 0) == (0, 2, 48, 0, 0)


# ----------------------------------------------------------------------------
# Invalid headers
# ----------------------------------------------------------------------------

def test_invalid_headers_leave_no_mark():
    heap = new_heap(tams=0x380000)
    good = heap.add_instance_type(2)
    bad_code = heap.add_type_raw(0x0002_00C4, 0)
    bad_kind = heap.add_type_raw(0x0002_03C5, 0)
    no_size = heap.add_type_raw(0x0000_00C5, 0)
    list_odd = heap.add_type_raw(0x0002_04C5, 0x20)
    list_out = heap.add_type_raw(0x0002_04C5, heap.limit)
    heap.write64(heap.limit - 16, 0x0002_00C5)             # a valid descriptor ending at the limit
    headers = {0x10000: good + 8,                           # misaligned descriptor offset
               0x10020: heap.limit,                         # descriptor past the limit
               0x10040: bad_code,
               0x10060: bad_kind,
               0x10080: no_size,
               0x100A0: list_odd,
               0x100C0: list_out,
               0x37FFF0: good}                              # ends 16 bytes past TAMS
    for at, value in headers.items():
        heap.write64(at, value)
    ok_at_limit = 0x10100
    heap.write64(ok_at_limit, heap.limit - 16)
    ok_at_tams = 0x37FFC0
    heap.write64(ok_at_tams, good)

    refs = [VA + at for at in headers] + [VA + 0x10040, VA + 0x10040, VA + ok_at_limit, VA + ok_at_tams]
    result = run(heap, {1: refs})
    # the first seven lie in region 0, the TAMS one in region 3
    assert counts(result, 0) == (0, 1, 32, 7, 9)
    assert counts(result, 3) == (0, 1, 32, 1, 1)
    assert counts(result, 1) == (0, 0, 0, 0, 0)
    assert result.completions[0].faults == {VA + at for at in headers if at < 0x100000}
    assert result.completions[3].faults == {VA + 0x37FFF0}
    assert marks(result) == [ok_at_limit, ok_at_tams]


def test_invalid_header_fault_rebuilt_compressed():
    heap = new_heap(compressed=True)
    heap.write64(0x100000, heap.add_type_raw(0x0002_03C5, 0))
    result = run(heap, {0: [0x100000 >> 3]})
    assert counts(result, 1) == (0, 0, 0, 1, 1)
    assert result.completions[1].faults == {0x100000 >> 3}


def test_bad_count_bounds_follow_references():
    heap = new_heap()
    bad = heap.add_type_raw(0x0002_00C4, 0)
    heap.write64(0x300000, bad)
    node = heap.add_instance_type(2, slots=[1, 2, 3])
    a = heap.instance(node, 0, at=0x4000)
    heap.point(a, 8, 0x300000)
    heap.point(a, 16, 0x300000)
    heap.point(a, 24, 0x300000)
    result = run(heap, {0: [VA + a], 2: [VA + 0x300000]})
    assert counts(result, 3) == (0, 0, 0, 1, 4)
    assert counts(result, 0) == (0, 1, 32, 0, 0)


# ----------------------------------------------------------------------------
# Marking, bitmap and live bytes
# ----------------------------------------------------------------------------

def test_cycles_and_duplicates_scan_once():
    heap = new_heap()
    node = heap.add_instance_type(2, slots=[1])
    a = heap.instance(node, 0, at=0x4000)
    b = heap.instance(node, 1, at=0x100000)
    heap.point(a, 8, b)
    heap.point(b, 8, a)
    result = run(heap, {0: [VA + a, VA + a], 3: [VA + b]})
    assert counts(result, 0) == (0, 1, 32, 0, 0)
    assert counts(result, 1) == (0, 1, 32, 0, 0)
    assert marks(result) == [0x4000, 0x100000]


def test_preset_mark_ends_reference():
    heap = new_heap()
    node = heap.add_instance_type(2, slots=[1])
    a = heap.instance(node, 0, at=0x4000)
    heap.point(a, 8, leaf(heap, 0x5000))
    heap.mem.write(BITMAP + 0x400 // 8, 1)
    result = run(heap, {0: [VA + a]})
    assert counts(result, 0) == (0, 0, 0, 0, 0)
    assert marks(result) == [0x4000]


def test_live_bytes_add_to_table_and_saturate():
    heap = new_heap()
    pair = heap.add_instance_type(2)
    heap.instance(pair, 0, at=0x4000)
    heap.instance(pair, 1, at=0x100000)
    heap.mem.write(LIVE, 0x0000_0064_FFFF_FFF0)             # regions 0 and 1
    heap.mem.write(LIVE + 8, 0x0000_0000_0000_0007)         # region 2
    result = run(heap, {0: [VA + 0x4000, VA + 0x100000]})
    assert live(result, 0) == 0xFFFF_FFFF
    assert live(result, 1) == 0x64 + 32
    assert live(result, 2) == 7
    assert counts(result, 0) == (0, 1, 32, 0, 0)


def test_satb_refs_decoded_by_their_instance():
    heap = new_heap()
    leaf(heap, 0x4000)
    result = run(heap, {}, satb={2: [[VA + 0x4000, 0], [VA + 0x4008]]})
    assert counts(result, 2) == (0, 0, 0, 1, 1)
    assert counts(result, 0) == (0, 1, 16, 0, 0)


def test_satb_buffer_outside_window():
    heap = new_heap()
    job_descs = [descriptor(heap, i, 0) for i in range(4)]
    buffers = {1: [sm.SatbBuffer(0xF000_0021_0000, SATB, 1),
                   sm.SatbBuffer(0xF000_0021_0010, SATB + 0xFFF8, 2)]}
    job = sm.Job(descs=job_descs, desc_addrs=[0] * 4, satb=buffers, satb_window=(SATB, 0x10000))
    result = sm.run_job(heap.mem, job)
    assert [c.status for c in result.completions] == [9, 7, 9, 9]
    assert result.completions[1].faults == {0xF000_0021_0010}


# ----------------------------------------------------------------------------
# Descriptor checks
# ----------------------------------------------------------------------------

PA = sh.HEAP_PA
BAD_DESCRIPTORS = {
    "zero limit":              [(2, 0)],
    "limit above 1 TiB":       [(2, (1 << 40) + 16)],
    "limit misaligned":        [(2, 0x400008)],
    "limit reserved bit":      [(2, (1 << 41) | 0x400000)],
    "tams past limit":         [(3, 0x400010)],
    "tams misaligned":         [(3, 0x200008)],
    "tams reserved bit":       [(3, (1 << 63) | 0x200000)],
    "va misaligned":           [(0, VA + 8)],
    "pa misaligned":           [(1, PA + 8)],
    "word 1 reserved bit":     [(1, PA | (1 << 50))],
    "pa end past 2^48":        [(1, 0xFFFF_FFE0_0000)],
    "va end past 2^64":        [(0, 0xFFFF_FFFF_FFE0_0000)],
    "bitmap misaligned":       [(4, BITMAP + 32)],
    "bitmap past 2^48":        [(4, (1 << 48) - 0x4000)],
    "bitmap reserved bit":     [(4, BITMAP | (1 << 48))],
    "live misaligned":         [(5, LIVE + 16)],
    "live past 2^48":          [(2, 64 * MIB), (3, 64 * MIB), (5, (1 << 48) - 0x40)],
    "live reserved bit":       [(5, LIVE | (1 << 63))],
    "spill misaligned":        [(6, (0x30_0000_0000 + 8) | (16 << 48))],
    "spill size zero":         [(6, 0x30_0000_0000)],
    "spill past 2^48":         [(6, ((1 << 48) - 0x400) | (17 << 48))],
    "root misaligned":         [(7, (ROOTS + 4) | (1 << 48))],
    "root past 2^48":          [(7, ((1 << 48) - 8) | (2 << 48))],
}


@pytest.mark.parametrize("rule", sorted(BAD_DESCRIPTORS))
def test_rejected_descriptor(rule):
    heap = new_heap()
    leaf(heap, 0x4000)
    patch = [(2, word, value) for word, value in BAD_DESCRIPTORS[rule]]
    result = run(heap, {0: [VA + 0x4000]}, patch=patch)
    assert [c.status for c in result.completions] == [9, 9, 1, 9]
    assert result.completions[2].faults == {JOBRING + 2 * 0x1_0000}
    assert not result.completions[0].exact


def test_descriptor_boundaries_accepted():
    heap = new_heap()
    leaf(heap, 0x4000)
    patch = [(i, 4, (1 << 48) - 0x8000) for i in range(4)]         # bitmap ends at 2^48
    patch += [(i, 5, (1 << 48) - 0x40) for i in range(4)]          # table ends at 2^48
    result = run(heap, {0: [VA + 0x4000]}, patch=patch)
    assert counts(result, 0) == (0, 1, 16, 0, 0)

    heap = new_heap(compressed=True)
    leaf(heap, 0x4000)
    result = run(heap, {0: [0x800]}, patch=[(0, 7, (ROOTS + 4) | (1 << 48))])
    assert result.completions[0].status == 0


# ----------------------------------------------------------------------------
# Aborts and resets
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("reset", range(4))
def test_reset_neighbours_report_link_down(reset):
    statuses = sm.abort_statuses(resets={reset})
    assert statuses[reset] is None
    assert statuses[(reset + 1) % 4] == sm.STATUS_LINK_DOWN
    assert statuses[(reset + 3) % 4] == sm.STATUS_LINK_DOWN
    assert statuses[(reset + 2) % 4] == sm.STATUS_REMOTE_ABORT


def test_reset_never_leaves_ok_without_done():
    for reset in range(4):
        for done in ([], [(reset + 2) % 4], [(reset + 1) % 4, (reset + 3) % 4]):
            statuses = sm.abort_statuses(resets={reset}, done=done)
            for inst, status in enumerate(statuses):
                assert (status == sm.STATUS_OK) == (inst in done)


def test_earlier_cause_decides_at_a_neighbour():
    statuses = sm.abort_statuses(causes={1: sm.STATUS_HOST_ABORT}, resets={2})
    assert statuses == [sm.STATUS_REMOTE_ABORT, sm.STATUS_HOST_ABORT, None, sm.STATUS_LINK_DOWN]


def test_two_originators_keep_their_own_status():
    statuses = sm.abort_statuses(causes={0: sm.STATUS_HOST_ABORT, 2: sm.STATUS_AXI_ERROR})
    assert statuses == [sm.STATUS_HOST_ABORT, sm.STATUS_REMOTE_ABORT, sm.STATUS_AXI_ERROR,
                        sm.STATUS_REMOTE_ABORT]


def test_abort_needs_a_cause():
    with pytest.raises(sm.ModelError):
        sm.abort_statuses()
    with pytest.raises(sm.ModelError):
        sm.abort_statuses(causes={1: sm.STATUS_HOST_ABORT}, resets={1})


def test_next_fan_heap_points_into_the_next_instance():
    scenario = sh.next_fan_heap(3, fan=40, regions=8)
    heap = scenario.heap
    for inst in range(4):
        for root in scenario.roots[inst]:
            array = root - heap.va
            length = heap.read64(array + 8)
            targets = [heap.read64(array + 16 + 8 * k) - heap.va for k in range(length)]
            assert all((t >> 20) % 4 == (inst + 1) % 4 for t in targets)
            assert len({t >> 13 for t in targets}) == len(targets)
    roots = {i: scenario.roots[i] for i in range(4)}
    result = run(heap, roots)
    assert [c.objects for c in result.completions] == [42] * 4


# ----------------------------------------------------------------------------
# Cross-check against a per-reference marker
# ----------------------------------------------------------------------------

def slow_marker(mem, descs, satb):
    """One reference at a time, straight from the rules, for random heaps only."""
    d = sm.Descriptor.from_words(descs[0])
    s = d.ref_bytes

    def rd64(off):
        return mem.read(d.pa + off)

    def rd32(off):
        return mem.read32(d.pa + off)

    def rdref(addr):
        return mem.read(addr) if s == 8 else mem.read32(addr)

    work = []
    for inst, words in enumerate(descs):
        dd = sm.Descriptor.from_words(words)
        work += [(rdref(dd.root + s * i), inst) for i in range(dd.root_count)]
        for buf in satb.get(inst, []):
            work += [(rdref(buf.addr + s * i), inst) for i in range(buf.count)]

    marked, objects, nbytes, bad = set(), [0] * 4, [0] * 4, [0] * 4
    invalid_refs = {}
    while work:
        ref, inst = work.pop()
        if ref == 0:
            continue
        if s == 4:
            off = ref << 3
        else:
            if ref < d.va or (ref - d.va) >> 40:
                bad[inst] += 1
                continue
            off = ref - d.va
        if off >= d.limit or off % 16:
            bad[inst] += 1
            continue
        if off >= d.tams or off in marked:
            continue
        desc = rd64(off) & sh.MASK41
        size = None
        if desc % 16 == 0 and desc + 16 <= d.limit:
            w0, w1 = rd64(desc), rd64(desc + 8)
            kind = (w0 >> 8) & 3
            if w0 & 0xFF == 0xC5 and kind != 3:
                if kind == 0:
                    granules = (w0 >> 16) & 0xFFFF
                    listed = (w0 >> 10) & 1
                    size = 16 * granules or None
                    if listed and (w1 % 64 or w1 >= d.limit or w1 + 4 + 4 * rd32(w1) > d.limit):
                        size = None
                else:
                    elem = s if kind == 1 else 1 << ((w0 >> 12) & 3)
                    size = -(-(16 + (rd64(off + 8) & sh.MASK32) * elem) // 16) * 16
        if size is None or off + size > d.tams:
            invalid_refs[off] = invalid_refs.get(off, 0) + 1
            continue
        marked.add(off)
        owner = (off >> 20) & 3
        objects[owner] += 1
        nbytes[owner] += size
        if kind == 0 and not listed:
            slots = [i * s for i in range(64) if (w1 >> i) & 1 and i * s < size]
        elif kind == 0:
            slots = [rd32(w1 + 4 + 4 * j) for j in range(rd32(w1))]
            slots = [b for b in slots if b < size]
        elif kind == 1:
            slots = [16 + j * s for j in range(rd64(off + 8) & sh.MASK32)]
        else:
            slots = []
        work += [(rd64(off + b) if s == 8 else rd32(off + b), owner) for b in slots]
    return marked, objects, nbytes, bad, invalid_refs


@pytest.mark.parametrize("seed,compressed,tams_fraction", [(11, False, 1.0), (12, True, 0.8),
                                                            (13, False, 0.6), (14, True, 1.0)])
def test_matches_per_reference_marker(seed, compressed, tams_fraction):
    scenario = sh.random_heap(seed, regions=8, objects=700, compressed=compressed,
                              tams_fraction=tams_fraction, satb_buffers=10, long_arrays=0.05,
                              bad_slots=0.02, invalid_headers=0.03)
    heap = scenario.heap
    result = run(heap, scenario.roots, satb=scenario.satb)

    descs = [descriptor(heap, i, len(scenario.roots[i])) for i in range(4)]
    satb = {}
    for inst, lists in scenario.satb.items():
        addr, satb[inst] = SATB + inst * 0x1000, []
        for refs in lists:
            satb[inst].append(sm.SatbBuffer(0, addr, len(refs)))
            addr += heap.slot_bytes * len(refs)
    marked, objects, nbytes, bad, invalid_refs = slow_marker(heap.mem, descs, satb)

    assert marks(result) == sorted(marked)
    for inst in range(4):
        c = result.completions[inst]
        owned = [n for off, n in invalid_refs.items() if (off >> 20) & 3 == inst]
        assert (c.objects, c.bytes) == (objects[inst], nbytes[inst])
        assert c.bad_min == bad[inst] + len(owned)
        assert c.bad_max == bad[inst] + sum(owned)


# ----------------------------------------------------------------------------
# Marking under mutation
# ----------------------------------------------------------------------------

import copy

import sbg_gen as sg


def planned_case(tmp_path, compressed, seed, mutate):
    spec = {"mode": 32 if compressed else 64,
            "heap": {"recipe": "random", "seed": seed, "regions": 8, "objects": 700,
                     "tams_fraction": 0.8, "satb_buffers": 10, "bad_slots": 0.03,
                     "invalid_headers": 0.03},
            "jobs": [{"mutate": mutate}]}
    writer = sg.CaseWriter(spec, str(tmp_path), "mutation")
    writer.prepare()
    seq, _, job = writer.jobs[0]
    return writer, job, writer.plans[seq]


def with_log(writer, job, plan):
    """Memory holding the SATB log, and the job that hands it over."""
    mem = copy.deepcopy(writer.mem)
    ref_bytes = writer.heap.slot_bytes
    for addr, value in plan.log:
        if ref_bytes == 8:
            mem.write(addr, value)
        else:
            mem.write32(addr, value)
    satb = {i: list(job.satb.get(i, [])) + plan.buffers.get(i, []) for i in range(4)}
    logged = sm.Job(descs=job.descs, desc_addrs=job.desc_addrs, satb=satb,
                    satb_window=job.satb_window, mutated=plan.mutated)
    return mem, logged


def histories(plan, heap):
    """Every value each slot below TAMS held during the mark, snapshot first."""
    seen = {}
    for ops in plan.threads.values():
        for op in ops:
            if op[0] == "store":
                offset = op[1] - heap.pa
                seen.setdefault(offset, [op[3]]).append(op[4])
    return {k: v for k, v in seen.items() if k < heap.tams}


@pytest.mark.parametrize("compressed,seed", [(False, 41), (True, 42)])
def test_mutation_keeps_snapshot_marks(tmp_path, compressed, seed):
    writer, job, plan = planned_case(tmp_path, compressed, seed,
                                     {"seed": seed, "stores": 400, "buffer": 4})
    before = sm.run_job(writer.mem, job)
    mem, logged = with_log(writer, job, plan)
    after = sm.run_job(mem, logged)
    assert marks(after) == marks(before)
    for inst in range(4):
        a, b = after.completions[inst], before.completions[inst]
        assert (a.objects, a.bytes) == (b.objects, b.bytes)
    assert np.array_equal(after.live[1], before.live[1])


@pytest.mark.parametrize("compressed,seed", [(False, 43), (True, 44)])
def test_stores_only_reachable_or_new(tmp_path, compressed, seed):
    writer, job, plan = planned_case(tmp_path, compressed, seed, {"seed": seed, "stores": 300})
    heap = writer.heap
    reach = set(int(v) for v in sm.run_job(writer.mem, job).marked)
    d = sm.Descriptor.from_words(job.descs[0])
    logged = {addr for addr, _ in plan.log}
    owners = {}
    for thread, ops in plan.threads.items():
        for op in ops:
            if op[0] != "store":
                continue
            offsets, bad, good = sm.decode(np.array([op[4]], dtype=np.uint64), d)
            offset = int(offsets[0])
            assert not bad[0]
            assert op[4] == 0 or offset in reach or d.tams <= offset < d.limit
            assert (op[5] != 0) == (op[3] != 0)
            assert op[5] == 0 or op[5] in logged
            assert owners.setdefault(op[1], thread) == thread


@pytest.mark.parametrize("compressed,seed", [(False, 45), (True, 46)])
def test_any_interleaving_marks_the_snapshot(tmp_path, compressed, seed):
    """Each mutated slot is read once, holding any value of its history."""
    writer, job, plan = planned_case(tmp_path, compressed, seed,
                                     {"seed": seed, "stores": 500, "buffer": 8})
    heap = writer.heap
    mem, logged = with_log(writer, job, plan)
    expected = sm.run_job(mem, logged)
    rng = np.random.default_rng(seed)
    for _ in range(6):
        run_mem = copy.deepcopy(mem)
        for offset, values in histories(plan, heap).items():
            value = values[int(rng.integers(0, len(values)))]
            if heap.slot_bytes == 8:
                run_mem.write(heap.pa + offset, value)
            else:
                run_mem.write32(heap.pa + offset, value)
        marked, objects, nbytes, bad, invalid_refs = slow_marker(run_mem, logged.descs, logged.satb)
        assert marks(expected) == sorted(marked)
        for inst in range(4):
            c = expected.completions[inst]
            owned = [n for off, n in invalid_refs.items() if (off >> 20) & 3 == inst]
            assert (c.objects, c.bytes) == (objects[inst], nbytes[inst])
            assert c.bad_min <= bad[inst] + len(owned)
            assert bad[inst] + sum(owned) <= c.bad_max


def test_overwritten_bad_slot_may_go_uncounted():
    heap = new_heap()
    holder = heap.instance(heap.add_instance_type(2, slots=[1]), 1)
    bad_value = VA + (1 << 40)
    heap.write64(holder + 8, bad_value)
    write_refs(heap, SATB + 0x2000, [bad_value])
    descs = [descriptor(heap, i, 1 if i == 0 else 0) for i in range(4)]
    write_refs(heap, ROOTS, [VA + holder])
    log = {2: [sm.SatbBuffer(0, SATB + 0x2000, 1)]}
    job = sm.Job(descs=descs, desc_addrs=[JOBRING + i * 0x1_0000 for i in range(4)], satb=log,
                 satb_window=(SATB, 0x10000), mutated=np.array([holder + 8], dtype=np.uint64))
    result = sm.run_job(heap.mem, job)
    assert counts(result, 1) == (0, 1, 32, 0, 1)
    assert result.completions[1].faults == {0, bad_value}
    assert counts(result, 2)[3:] == (1, 1)
    assert result.completions[2].faults == {bad_value}


@pytest.mark.parametrize("close,tail", [
    ({"instance": 1, "when": "spill"}, [("close", "spill")]),
    ({"instance": 2, "when": "idle", "cycles": 32}, [("wait_idle", 32), ("close", "now")]),
    ({"instance": 3, "when": "marks", "marks": 1 << 30}, [("wait_marks", None), ("close", "now")]),
])
def test_close_point_ends_the_thread(tmp_path, close, tail):
    writer, job, plan = planned_case(tmp_path, False, 47, {"seed": 47, "stores": 40, "close": close})
    program = plan.threads[close["instance"]]
    reach = len(sm.run_job(writer.mem, job).marked)
    assert [op[0] for op in program[-len(tail):]] == [op[0] for op in tail]
    for op, want in zip(program[-len(tail):], tail):
        assert op[1] == (reach if want[1] is None else want[1])
    assert all(op[0] != "close" for op in program[:-1])


# ----------------------------------------------------------------------------
# SATB window and buffer placement of a case spec
# ----------------------------------------------------------------------------

def satb_case(tmp_path, job_spec):
    spec = {"mode": 64,
            "heap": {"recipe": "satb", "seed": 21, "buffers": [3, 4, 5, 3], "objects": 300},
            "jobs": [job_spec]}
    writer = sg.CaseWriter(spec, str(tmp_path), "window")
    writer.prepare()
    return writer, writer.jobs[0][2]


def test_window_edge_on_a_buffer_end(tmp_path):
    writer, job = satb_case(tmp_path, {"satb_window": {"end": [3, 0, "end", 0]}})
    first = job.satb[3][0]
    assert sum(job.satb_window) == first.addr + 8 * first.count
    result = sm.run_job(writer.mem, job)
    assert [c.status for c in result.completions] == [9, 9, 9, 7]
    assert result.completions[3].faults == {job.satb[3][1].entry}


def test_window_base_on_a_buffer_start(tmp_path):
    writer, job = satb_case(tmp_path, {"satb_window": {"base": [0, 0, "start", 0]}})
    assert job.satb_window[0] == job.satb[0][0].addr
    result = sm.run_job(writer.mem, job)
    assert [c.status for c in result.completions] == [0, 0, 0, 0]


def test_shifted_buffers_are_misaligned(tmp_path):
    writer, job = satb_case(tmp_path, {"satb_shift": {"2": 4}})
    buf = job.satb[2][0]
    assert buf.addr % 8 == 4
    refs = writer.scenario.satb[2][0]
    for i, value in enumerate(refs):
        low = writer.mem.read32(buf.addr + 8 * i)
        high = writer.mem.read32(buf.addr + 8 * i + 4)
        assert low | (high << 32) == value
    result = sm.run_job(writer.mem, job)
    assert [c.status for c in result.completions] == [9, 9, 7, 9]
    assert result.completions[2].faults == {buf.entry}


def test_window_edge_off_sixteen_bytes_refused(tmp_path):
    with pytest.raises(sm.ModelError):
        satb_case(tmp_path, {"satb_window": {"end": [3, 0, "end", 8]}})


# ----------------------------------------------------------------------------
# Two slots: memory windows and the second host's layout
# ----------------------------------------------------------------------------

WINDOW = (0x0010_0000_0000, 0xF000_0100_0000)


def window_job(heap, window, rings=None, patch=None):
    """The job of run() checked against a slot window, rings at the case layout."""
    descs = [descriptor(heap, inst, 0) for inst in range(4)]
    for inst, word, value in patch or []:
        descs[inst][word] = value
    job = sm.Job(descs=descs, desc_addrs=[JOBRING + i * 0x1_0000 for i in range(4)],
                 satb_window=(SATB, 0x10000), window=window,
                 rings=rings or [sg.rings(0, i) for i in range(4)])
    return sm.run_job(heap.mem, job)


def test_window_around_everything_passes():
    heap = new_heap()
    result = window_job(heap, WINDOW)
    assert [c.status for c in result.completions] == [0, 0, 0, 0]


def test_range_outside_window_rejects_that_instance():
    heap = new_heap()
    # instance 1's spill area in the other host's memory
    patch = [(1, 6, 0xF130_0000_0000 | (1 << 48))]
    result = window_job(heap, WINDOW, patch=patch)
    assert [c.status for c in result.completions] == [9, 0x0B, 9, 9]
    assert result.completions[1].faults == {JOBRING + 0x1_0000}
    assert result.completions[1].exact


def test_ranges_and_rings_on_the_window_edges():
    heap = new_heap()
    # the heap starts on the base and instance 3's SATB ring ends on the limit
    edges = (heap.pa, 0xF000_0023_1000)
    assert [c.status for c in window_job(heap, edges).completions] == [0, 0, 0, 0]
    result = window_job(heap, (edges[0], edges[1] - 0x1000))
    assert [c.status for c in result.completions] == [9, 9, 9, 0x0B]
    result = window_job(heap, (edges[0] + 0x1000, edges[1]))
    assert [c.status for c in result.completions] == [0x0B] * 4


def test_rings_checked_before_the_descriptor():
    heap = new_heap()
    # instance 3's completion ring starts on the limit, and the descriptor is bad too
    limit = 0xF000_0013_0000
    patch = [(3, 4, BITMAP + 32)]
    result = window_job(heap, (WINDOW[0], limit), patch=patch)
    assert result.completions[3].status == 0x0B
    # the other rings fit, but every SATB ring lies past the limit
    assert [c.status for c in result.completions[:3]] == [0x0B] * 3


def test_bad_descriptor_before_ranges():
    heap = new_heap()
    patch = [(2, 4, BITMAP + 32), (0, 6, 0xF130_0000_0000 | (1 << 48))]
    result = window_job(heap, WINDOW, patch=patch)
    assert [c.status for c in result.completions] == [0x0B, 9, 1, 9]


def test_empty_window_rejects_every_job():
    heap = new_heap()
    for window in ((0, 0), (WINDOW[1], WINDOW[0])):
        result = window_job(heap, window)
        assert [c.status for c in result.completions] == [0x0B] * 4


def test_empty_ranges_pass_anywhere():
    assert sm.inside((0x1000, 0x2000), 0xFFFF_0000_0000, 0)
    assert not sm.inside((0, 0), 0x1000, 16)
    assert sm.inside((0x1000, 0x2000), 0x1000, 0x1000)
    assert not sm.inside((0x1000, 0x2000), 0x1000, 0x1001)


def two_slot_writers(tmp_path, spec):
    writers = {}
    for slot, slot_spec in sg.slot_specs(spec).items():
        if slot_spec is not None:
            writers[slot] = sg.CaseWriter(slot_spec, str(tmp_path / str(slot)), "two", slot)
            writers[slot].run()
    return writers


def test_same_layout_at_two_bases_gives_the_same_marks(tmp_path):
    one = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 200},
           "jobs": [{}]}
    writers = two_slot_writers(tmp_path, {"slot0": one, "slot1": dict(one)})
    first, second = writers[0].results[0], writers[1].results[0]
    assert [c.objects for c in first.completions] == [c.objects for c in second.completions]
    assert second.bitmap[0] == first.bitmap[0] + sg.SLOT_DATA_OFFSET[1]
    assert np.array_equal(first.bitmap[1], second.bitmap[1])
    assert np.array_equal(first.live[1], second.live[1])


def test_second_slot_memory_lies_in_its_window(tmp_path):
    spec = {"slot": 1, "mode": 32, "heap": {"recipe": "satb", "seed": 9, "objects": 200},
            "jobs": [{}]}
    writers = two_slot_writers(tmp_path, spec)
    assert 0 not in writers
    writer = writers[1]
    addrs, _ = writer.mem.nonzero()
    low, high = sg.SLOT_WINDOW[1]
    assert low <= int(addrs[0]) and int(addrs[-1]) < high
    job = writer.jobs[0][2]
    for d in (sm.Descriptor.from_words(w) for w in job.descs):
        assert all(sm.inside(sg.SLOT_WINDOW[1], base, n) for _, base, n in d.ranges())
        assert not any(sm.inside(sg.SLOT_WINDOW[0], base, n) for _, base, n in d.ranges() if n)
    assert (tmp_path / "1" / "case.txt").read_text().count("window f11000000000 ff0001000000") == 1


def test_job_without_its_go_expects_aborts(tmp_path):
    spec = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 100},
            "jobs": [{"doorbells": [0, 1, 2]}, {}]}
    writer = sg.CaseWriter(spec, str(tmp_path), "go", 0)
    writer.run()
    text = (tmp_path / "case.txt").read_text()
    assert "ring 7" in text
    assert [c.status for c in writer.results[0].completions] == [8, 8, 8, 9]
    assert "check check_0.hex" not in text and "check check_1.hex" in text


def test_timing_lines(tmp_path):
    spec = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 100},
            "jobs": [{"start": {"after": "marks", "value": 300}, "hold_record": True}]}
    writer = sg.CaseWriter(spec, str(tmp_path), "timing", 1)
    writer.run()
    text = (tmp_path / "case.txt").read_text()
    assert "wait_other marks 12c" in text and "hold_record" in text


def test_abort_seq_and_repeat_lines(tmp_path):
    spec = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 100},
            "jobs": [{"seq": "0xFFFFFFFC", "doorbells": [0, 2, 3], "abort": {"instance": 2, "delay": 300}},
                     {"repeat": 3}]}
    writer = sg.CaseWriter(spec, str(tmp_path), "abort", 0)
    writer.run()
    text = (tmp_path / "case.txt").read_text()
    assert "seq fffffffc" in text and "abort 2 12c" in text and "ring d" in text
    assert "repeat 3" in text
    assert [c.status for c in writer.results[0].completions] == [9, 9, 8, 9]
    assert "check check_0.hex" not in text and "check check_1.hex" in text


def test_repeat_of_aborted_job_refused(tmp_path):
    spec = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 100},
            "jobs": [{"abort": {"instance": 1}, "repeat": 2}]}
    with pytest.raises(sm.ModelError):
        sg.CaseWriter(spec, str(tmp_path), "abort", 0).run()


def test_window_not_on_four_kib_refused(tmp_path):
    spec = {"mode": 64, "heap": {"recipe": "random", "seed": 5, "regions": 4, "objects": 100},
            "jobs": [{"window": ["0x0010_0000_0800", "0xF000_0100_0000"]}]}
    with pytest.raises(sm.ModelError):
        sg.CaseWriter(spec, str(tmp_path), "window", 0).run()


def test_spill_heap_spacing_spreads_lines():
    dense = sh.spill_heap(5, width=400, ring_refs=50).heap
    spread = sh.spill_heap(5, width=400, ring_refs=50, spacing=256).heap
    for region in (0, 4):
        assert spread.region_next[region] == dense.region_next[region] + 400 * 256


# ----------------------------------------------------------------------------
# Reference discovery
# ----------------------------------------------------------------------------

DISC = 0x0000_0060_0000_0000


def disc_job(heap, roots, size=1, clock=0, discover=True):
    descs = []
    for inst in range(4):
        refs = [heap.ref(r) if isinstance(r, int) and r < heap.limit else r for r in roots.get(inst, [])]
        write_refs(heap, ROOTS + inst * 0x1000, refs)
        words = descriptor(heap, inst, len(refs))
        words[1] |= int(discover) << 49
        descs.append(words)
    disc = [sm.DiscRegs(base=DISC + inst * 0x10000, size=size, clock=clock) for inst in range(4)]
    return sm.Job(descs=descs, desc_addrs=[JOBRING + i * 0x1_0000 for i in range(4)],
                  satb={}, satb_window=(SATB, 0x10000), disc=disc)


def ref_heap(compressed=False, tams=None):
    heap = sh.Heap(4 * MIB, compressed=compressed)
    if tams is not None:
        heap.tams = tams
    return heap


def weak_ref(heap, region, target, g=1, granules=2):
    return heap.instance(heap.add_reference_type(granules, sh.REF_WEAK, g), region, [target])


def soft_ref(heap, region, target, stamp, g=1, granules=2):
    obj = heap.instance(heap.add_reference_type(granules, sh.REF_SOFT, g), region, [target])
    heap.set_stamp(obj, stamp)
    return obj


def plain(heap, region):
    return heap.instance(heap.add_instance_type(1), region)


def written_of(result, job, tag=0):
    """Areas as a design that follows the model's own outcome writes them."""
    areas = {}
    for inst in range(4):
        lists = result.lists[inst]
        header = [len(lists[0].entries), len(lists[1].entries), lists[0].overflows,
                  lists[1].overflows, tag, 0, 0, 0]
        entries = [[sh.HEAP_VA + o for o in outcome.entries] for outcome in lists]
        areas[inst] = sm.Written(header=header, entries=entries)
    return areas


def test_weak_referent_listed_not_marked():
    heap = ref_heap()
    target = plain(heap, 1)
    holder = weak_ref(heap, 0, target)
    job = disc_job(heap, {0: [holder]})
    result = sm.run_job(heap.mem, job)
    assert result.lists[0][sm.LIST_WEAK].entries == [holder]
    assert holder in marks(result) and target not in marks(result)
    assert result.completions[0].objects == 1 and result.completions[1].objects == 0


def test_no_discovery_traces_referent():
    heap = ref_heap()
    target = plain(heap, 1)
    holder = weak_ref(heap, 0, target)
    result = sm.run_job(heap.mem, disc_job(heap, {0: [holder]}, discover=False))
    assert result.lists is None
    assert target in marks(result)


@pytest.mark.parametrize("stamp, listed", [(99, True), (100, False), (101, False)])
def test_soft_policy(stamp, listed):
    heap = ref_heap()
    target = plain(heap, 0)
    holder = soft_ref(heap, 0, target, stamp)
    result = sm.run_job(heap.mem, disc_job(heap, {0: [holder]}, clock=100))
    assert (result.lists[0][sm.LIST_SOFT].entries == [holder]) == listed
    assert (target in marks(result)) != listed


def test_soft_clock_unsigned():
    heap = ref_heap()
    target = plain(heap, 0)
    holder = soft_ref(heap, 0, target, 1 << 63)
    result = sm.run_job(heap.mem, disc_job(heap, {0: [holder]}, clock=(1 << 64) - 1))
    assert result.lists[0][sm.LIST_SOFT].entries == [holder]


def test_tagged_null_bad_and_above_tams():
    heap = ref_heap(tams=3 * MIB)
    above = 3 * MIB + 0x100
    null_holder = weak_ref(heap, 0, None)
    bad_holder = weak_ref(heap, 0, 0)
    heap.set_slot(bad_holder, 16, sh.HEAP_VA + 8)
    top_holder = weak_ref(heap, 1, above)
    job = disc_job(heap, {0: [null_holder, bad_holder], 1: [top_holder]})
    result = sm.run_job(heap.mem, job)
    for inst in range(4):
        for outcome in result.lists[inst]:
            assert not outcome.candidates and not outcome.entries and not outcome.overflows
    assert result.completions[0].bad_min == 1 and result.completions[0].faults == {sh.HEAP_VA + 8}
    assert result.completions[1].bad_max == 0


def test_remote_referent_listed_by_holder_owner():
    heap = ref_heap()
    target = plain(heap, 2)
    holder = weak_ref(heap, 1, target)
    result = sm.run_job(heap.mem, disc_job(heap, {3: [holder]}))
    assert result.lists[1][sm.LIST_WEAK].entries == [holder]
    assert not result.lists[2][sm.LIST_WEAK].candidates


def test_strong_path_keeps_referent_marked():
    heap = ref_heap()
    target = plain(heap, 0)
    holder = weak_ref(heap, 0, target)
    strong = heap.instance(heap.add_instance_type(2, slots=[2]), 3, [target])
    result = sm.run_job(heap.mem, disc_job(heap, {0: [holder, strong]}))
    assert result.lists[0][sm.LIST_WEAK].entries == [holder]
    assert target in marks(result)


def test_chain_of_references():
    heap = ref_heap()
    target = plain(heap, 0)
    inner = weak_ref(heap, 0, target)
    outer = weak_ref(heap, 0, inner)
    result = sm.run_job(heap.mem, disc_job(heap, {0: [outer]}))
    assert result.lists[0][sm.LIST_WEAK].entries == [outer]
    assert inner not in marks(result) and target not in marks(result)
    full = sm.run_job(heap.mem, disc_job(heap, {0: [outer]}, size=0))
    assert full.lists[0][sm.LIST_WEAK].overflows == 2
    assert inner in marks(full) and target in marks(full)


def test_zero_size_every_candidate_overflows():
    heap = ref_heap()
    target = plain(heap, 0)
    holder = soft_ref(heap, 0, target, 0)
    result = sm.run_job(heap.mem, disc_job(heap, {0: [holder]}, size=0, clock=1))
    assert result.lists[0][sm.LIST_SOFT].entries == []
    assert result.lists[0][sm.LIST_SOFT].overflows == 1
    assert target in marks(result)


@pytest.mark.parametrize("compressed", [False, True])
def test_referent_granules(compressed):
    heap = ref_heap(compressed)
    holders, targets = [], []
    for g in range(1, 8):
        target = plain(heap, 0)
        holders.append(weak_ref(heap, 0, target, g=g, granules=g + 1))
        targets.append(target)
    result = sm.run_job(heap.mem, disc_job(heap, {0: holders}))
    assert sorted(result.lists[0][sm.LIST_WEAK].entries) == sorted(holders)
    assert not set(targets) & set(marks(result))


def invalid_type(heap, word0, word1):
    desc = heap.add_type_raw(word0, word1)
    heap.types[desc] = (sh.KIND_INSTANCE, 16 * ((word0 >> 16) & 0xFFFF), [])
    return desc


@pytest.mark.parametrize("compressed, reftype, g, granules, bitmap, offsets", [
    (False, 3, 1, 2, 1 << 2, False),     # reference type 3
    (False, 2, 0, 2, 1 << 1, False),     # referent granule zero
    (False, 2, 2, 2, 1 << 4, False),     # referent past the object
    (False, 1, 1, 2, 1 << 3, False),     # bitmap does not name the referent
    (False, 2, 1, 2, 0, True),           # offset list
    (True, 2, 16, 17, 0, False),         # granule 16 with compressed references
])
def test_invalid_reference_headers(compressed, reftype, g, granules, bitmap, offsets):
    heap = ref_heap(compressed)
    table = heap.add_offset_list([16]) if offsets else 0
    word0 = (sh.TYPE_CODE | (granules << 16) | (reftype << 32) | (g << 34)
             | (sh.FLAG_OFFSET_LIST if offsets else 0))
    desc = invalid_type(heap, word0, table if offsets else bitmap)
    obj = heap.instance(desc, 0)
    on = sm.run_job(heap.mem, disc_job(heap, {0: [obj]}))
    off = sm.run_job(heap.mem, disc_job(heap, {0: [obj]}, discover=False))
    assert on.completions[0].bad_min == 1 and on.completions[0].objects == 0
    assert off.completions[0].bad_max == 0 and off.completions[0].objects == 1


def test_area_past_top_is_bad_desc():
    heap = ref_heap()
    job = disc_job(heap, {0: [plain(heap, 0)]}, size=2)
    job.disc[2] = sm.DiscRegs(base=(1 << 48) - 64 * 5 + 64, size=2)
    result = sm.run_job(heap.mem, job)
    assert result.completions[2].status == sm.STATUS_BAD_DESC
    job.disc[2] = sm.DiscRegs(base=(1 << 48) - 64 * 5, size=2)
    assert sm.run_job(heap.mem, job).completions[2].status == sm.STATUS_OK


def overflow_heap():
    """Nine weak holders in instance 0's list of eight, two of them on one referent."""
    heap = ref_heap()
    shared = plain(heap, 1)
    first = weak_ref(heap, 0, shared)
    second = weak_ref(heap, 0, shared)
    others = [weak_ref(heap, 0, plain(heap, 0)) for _ in range(7)]
    return heap, shared, first, second, others


def test_check_accepts_one_listed_one_overflowing():
    heap, shared, first, second, others = overflow_heap()
    job = disc_job(heap, {0: [first, second] + others}, size=1)
    result = sm.run_job(heap.mem, job, cut=set(others + [first]))
    areas = written_of(result, job)
    assert areas[0].header[1] == 8 and areas[0].header[3] == 1
    errors, checked = sm.check_lists(heap.mem, job, areas, 0)
    assert errors == []
    assert shared in marks(checked)
    assert checked.lists[0][sm.LIST_WEAK].overflows == 1


def test_check_fails_design_that_never_tags():
    heap, shared, first, second, others = overflow_heap()
    job = disc_job(heap, {0: [first, second] + others}, size=1)
    empty = {inst: sm.Written(header=[0] * 8, entries=[[0] * 8, [0] * 8]) for inst in range(4)}
    errors, _ = sm.check_lists(heap.mem, job, empty, 0)
    assert any("candidates" in e for e in errors)


def test_check_fails_overflow_in_open_list():
    heap, shared, first, second, others = overflow_heap()
    job = disc_job(heap, {0: [first, second] + others}, size=2)
    result = sm.run_job(heap.mem, job, cut=set(others))
    areas = written_of(result, job)
    errors, _ = sm.check_lists(heap.mem, job, areas, 0)
    assert any("overflows counted" in e for e in errors)


def test_check_fails_duplicate_foreign_and_tag():
    heap, shared, first, second, others = overflow_heap()
    job = disc_job(heap, {0: [first, second] + others}, size=2)
    result = sm.run_job(heap.mem, job)
    good = written_of(result, job, tag=5)
    assert sm.check_lists(heap.mem, job, good, 5)[0] == []
    assert sm.check_lists(heap.mem, job, good, 6)[0] != []

    twice = written_of(result, job, tag=5)
    twice[0].entries[1][1] = twice[0].entries[1][0]
    assert any("twice" in e for e in sm.check_lists(heap.mem, job, twice, 5)[0])

    foreign = written_of(result, job, tag=5)
    foreign[0].entries[1][0] = sh.HEAP_VA + shared
    assert any("not a candidate" in e for e in sm.check_lists(heap.mem, job, foreign, 5)[0])

    stray = written_of(result, job, tag=5)
    stray[0].entries[1] = stray[0].entries[1] + [0] * 5 + [sh.HEAP_VA + first]
    assert any("past the" in e for e in sm.check_lists(heap.mem, job, stray, 5)[0])

    moved = written_of(result, job, tag=5)
    moved[0].entries[0] = list(moved[0].entries[1])
    moved[0].header[0], moved[0].header[1] = moved[0].header[1], 0
    assert sm.check_lists(heap.mem, job, moved, 5)[0] != []


def test_fixed_outcome():
    heap, shared, first, second, others = overflow_heap()
    roots = {0: [first, second] + others}
    assert sm.lists_fixed(heap.mem, disc_job(heap, roots, size=2))
    assert sm.lists_fixed(heap.mem, disc_job(heap, roots, size=0))
    assert not sm.lists_fixed(heap.mem, disc_job(heap, roots, size=1))


# ----------------------------------------------------------------------------
# Check after the run, on a dump written as the testbench writes it
# ----------------------------------------------------------------------------

def fake_dump(path, folder, seq, cut=None, tag=0, statuses=None, skip_header=()):
    """Dump of a design that follows the model, with the given holders listed."""
    import pickle
    with open(os.path.join(folder, "disc_%d.pkl" % seq), "rb") as f:
        saved = pickle.load(f)
    mem, job = saved["mem"], saved["job"]
    result = sm.run_job(mem, job, cut=cut)
    d = sm.Descriptor.from_words(job.descs[0])
    lines = ["block 0 %d %02x" % (seq, tag)]
    for inst, cpl in enumerate(result.completions):
        status = (statuses or {}).get(inst, 0)
        lines.append("record %d %02x %x %x %x %016x 1" % (inst, status, cpl.objects, cpl.bytes, cpl.bad_min,
                                                           min(cpl.faults) if cpl.bad_min else 0))
    for base, words in (result.bitmap, result.live):
        lines += ["word %012x %016x" % (base + 8 * k, int(w)) for k, w in enumerate(words)]
    for inst in range(4):
        regs = job.disc_of(inst)
        words = [0] * (regs.area_bytes // 8)
        if result.lists is not None and inst not in skip_header:
            outcome = result.lists[inst]
            words[0:5] = [len(outcome[0].entries), len(outcome[1].entries), outcome[0].overflows,
                          outcome[1].overflows, tag]
            for which in (0, 1):
                for index, obj in enumerate(outcome[which].entries):
                    words[8 + 8 * regs.size * which + index] = d.va + obj
        else:
            words[0:8] = [0x5EED_0000_0000_0000 | inst << 8 | w for w in range(8)]
        lines += ["word %012x %016x" % (regs.base + 8 * k, w) for k, w in enumerate(words)]
    lines.append("end")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    return result


def build_case(tmp_path, spec):
    import json
    import subprocess
    spec_path = tmp_path / "case.json"
    spec_path.write_text(json.dumps(spec))
    folder = tmp_path / "case"
    subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "sbg_gen.py"), str(spec_path),
                    str(folder)], check=True, capture_output=True)
    return str(folder)


def test_post_check_on_dump(tmp_path):
    import sbg_disc_check as dc
    folder = build_case(tmp_path, {"mode": 64, "heap": {"recipe": "references", "seed": 7, "objects": 600,
                                                         "references": 0.5},
                                   "jobs": [{"discover": {"size": 1, "clock": "0x10000"}}]})
    dump = str(tmp_path / "run.disc")
    greedy = fake_dump(dump, folder, 0)
    assert [dc.check_block(folder, b) for b in dc.read_dump(dump)] == [[]]

    # another order of discovery: the last candidates listed instead of the first
    lists = greedy.lists
    overflowing = [inst for inst in range(4) if lists[inst][1].overflows]
    assert overflowing
    inst = overflowing[0]
    chosen = set()
    for i in range(4):
        for which in (0, 1):
            entries = lists[i][which].entries
            chosen |= set(entries)
    first = lists[inst][1].entries[0]
    spare = sorted(lists[inst][1].candidates - set(lists[inst][1].entries))
    swapped = (chosen - {first}) | {spare[0]}
    fake_dump(dump, folder, 0, cut=swapped)
    errors = [dc.check_block(folder, b) for b in dc.read_dump(dump)][0]
    reached = sm.run_job(*load_saved(folder), cut=swapped).lists[inst][1]
    if len(reached.candidates) == len(lists[inst][1].candidates):
        assert errors == []

    # a design that never tags
    fake_dump(dump, folder, 0, cut=set())
    assert [dc.check_block(folder, b) for b in dc.read_dump(dump)] != [[]]

    # an aborted job leaves the header, and one that wrote it fails
    fake_dump(dump, folder, 0, statuses={i: sm.STATUS_REMOTE_ABORT for i in range(4)}, skip_header=range(4))
    assert [dc.check_block(folder, b) for b in dc.read_dump(dump)] == [[]]
    fake_dump(dump, folder, 0, statuses={i: sm.STATUS_REMOTE_ABORT for i in range(4)})
    assert [dc.check_block(folder, b) for b in dc.read_dump(dump)] != [[]]


def load_saved(folder):
    import pickle
    with open(os.path.join(folder, "disc_0.pkl"), "rb") as f:
        saved = pickle.load(f)
    return saved["mem"], saved["job"]


@pytest.mark.parametrize("compressed", [False, True])
def test_reference_grid_lists_every_offset(compressed):
    scenario = sh.reference_grid_heap(compressed, clock=0x1000)
    heap = scenario.heap
    roots = {inst: [heap.ref(int(o)) for o in scenario.objects[inst::4]] for inst in range(4)}
    job = disc_job(heap, {}, size=16, clock=0x1000)
    for inst in range(4):
        write_refs(heap, ROOTS + inst * 0x1000, roots[inst])
        job.descs[inst][7] = (ROOTS + inst * 0x1000) | (len(roots[inst]) << 48)
    result = sm.run_job(heap.mem, job)
    for which in (sm.LIST_SOFT, sm.LIST_WEAK):
        listed = [o for inst in range(4) for o in result.lists[inst][which].entries]
        placed = {(o % 64, (heap.referent_of(o) - o) // 16) for o in listed}
        assert placed == {(offset, g) for offset in (0, 16, 32, 48) for g in range(1, 6)}
        assert sum(result.lists[inst][which].later_line for inst in range(4)) > 0
    assert sum(result.lists[inst][sm.LIST_SOFT].dropped["kept"] for inst in range(4)) == 80


def test_reference_heap_has_every_outcome():
    scenario = sh.reference_heap(501, objects=1200)
    heap = scenario.heap
    job = disc_job(heap, {}, size=64, clock=0x10000)
    for inst in range(4):
        write_refs(heap, ROOTS + inst * 0x1000, scenario.roots[inst])
        job.descs[inst][7] = (ROOTS + inst * 0x1000) | (len(scenario.roots[inst]) << 48)
    result = sm.run_job(heap.mem, job)
    for which in (sm.LIST_SOFT, sm.LIST_WEAK):
        outcomes = [result.lists[inst][which] for inst in range(4)]
        assert sum(len(o.entries) for o in outcomes)
        for name in ("null", "bad", "above"):
            assert sum(o.dropped[name] for o in outcomes), name


def test_stored_timestamp_takes_either_outcome():
    heap = ref_heap()
    target = plain(heap, 1)
    holder = soft_ref(heap, 0, target, 5)
    job = disc_job(heap, {0: [holder]}, size=1, clock=10)
    job.mutated = np.array([heap.referent_of(holder) + 8], dtype=np.uint64)
    listed = sm.run_job(heap.mem, job)
    assert listed.lists[0][sm.LIST_SOFT].entries == [holder]
    assert sm.check_lists(heap.mem, job, written_of(listed, job), 0)[0] == []
    kept = written_of(listed, job)
    kept[0].header[0], kept[0].entries[0] = 0, []
    errors, result = sm.check_lists(heap.mem, job, kept, 0)
    assert errors == [] and target in marks(result)
    assert not sm.lists_fixed(heap.mem, job)
