#!/usr/bin/env python3
# ============================================================================
# sbg_gen.py : builds a test case folder from a case spec
# ============================================================================

import argparse
import json
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbg_heap as sh
import sbg_model as sm

# ----------------------------------------------------------------------------
# Testbench memory map
# ----------------------------------------------------------------------------

JOB_RING_BASE  = 0xF000_0000_0000
CPL_RING_BASE  = 0xF000_0010_0000
SATB_RING_BASE = 0xF000_0020_0000
RING_STRIDE    = 0x1_0000
JOB_SLOTS      = 16
CPL_SLOTS      = 16
SATB_SLOTS     = 256
DEVICE_TOP     = 0xF000_0000_0000

# Host 1 keeps host 0's layout: its data one offset up, its rings another.
SLOT_DATA_OFFSET = (0, 0xF100_0000_0000)
SLOT_RING_OFFSET = (0, 0x0F00_0000_0000)
SLOT_WINDOW      = ((0x0010_0000_0000, 0xF000_0100_0000), (0xF110_0000_0000, 0xFF00_0100_0000))
WINDOW_ALIGN     = 0x1000

INJECT_KINDS = ("slverr", "decerr", "poison")

# Header words left before a discovering job, which an aborted job must not overwrite
DISC_SENTINEL = 0x5EED_0000_0000_0000


def desc_addr(slot, inst, seq):
    return JOB_RING_BASE + SLOT_RING_OFFSET[slot] + inst * RING_STRIDE + 64 * (seq % JOB_SLOTS)


def satb_entry_addr(slot, inst, index):
    return SATB_RING_BASE + SLOT_RING_OFFSET[slot] + inst * RING_STRIDE + 16 * (index % SATB_SLOTS)


def rings(slot, inst):
    at = SLOT_RING_OFFSET[slot] + inst * RING_STRIDE
    return sm.Rings(job=(JOB_RING_BASE + at, 64 * JOB_SLOTS), cpl=(CPL_RING_BASE + at, 32 * CPL_SLOTS),
                    satb=(SATB_RING_BASE + at, 16 * SATB_SLOTS))


def relocate(heap, offset):
    """Moves the heap image to another device base. References are host-virtual,
    so the image itself does not change."""
    mem = heap.mem
    mem.segments = [(base + offset, words) for base, words in mem.segments]
    mem.loose = {addr + offset: value for addr, value in mem.loose.items()}
    heap.pa += offset


def window_of(spec, slot):
    window = spec.get("window")
    if window is None:
        return SLOT_WINDOW[slot]
    base, limit = (sh.parse_int(v) for v in window)
    if base % WINDOW_ALIGN or limit % WINDOW_ALIGN:
        raise sm.ModelError("window %x to %x is not 4 KiB aligned" % (base, limit))
    return (base, limit)


# ----------------------------------------------------------------------------
# Hex output
# ----------------------------------------------------------------------------

HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def hex_lines(addrs, values):
    """'<addr> <word>' lines, twelve and sixteen digits, built without a Python loop."""
    addrs = np.asarray(addrs, dtype=np.uint64)
    values = np.asarray(values, dtype=np.uint64)
    out = np.empty((len(addrs), 30), dtype=np.uint8)
    for i in range(12):
        out[:, i] = HEX_DIGITS[(addrs >> np.uint64(4 * (11 - i))) & np.uint64(15)]
    out[:, 12] = ord(" ")
    for i in range(16):
        out[:, 13 + i] = HEX_DIGITS[(values >> np.uint64(4 * (15 - i))) & np.uint64(15)]
    out[:, 29] = ord("\n")
    return out.tobytes()


def write_hex(path, title, addrs, values):
    with open(path, "wb") as f:
        f.write(("# %s\n" % title).encode())
        f.write(hex_lines(addrs, values))


def h(value):
    return "%x" % value


# ----------------------------------------------------------------------------
# Scenario from the spec
# ----------------------------------------------------------------------------

def build_scenario(spec):
    heap_spec = dict(spec["heap"])
    recipe = heap_spec.pop("recipe")
    compressed = {64: False, 32: True}[spec["mode"]]
    seed = heap_spec.pop("seed", 1)
    if recipe == "explicit":
        return sh.explicit_heap(heap_spec, compressed)
    if recipe == "random":
        return sh.random_heap(seed, compressed=compressed, **heap_spec)
    if recipe == "bench":
        return sh.bench_heap(seed, heap_spec.pop("heap_mib") << 20, compressed=compressed, **heap_spec)
    if recipe == "bench_references":
        return sh.bench_reference_heap(seed, heap_spec.pop("heap_mib") << 20, compressed=compressed,
                                       **heap_spec)
    if recipe == "references":
        return sh.reference_heap(seed, compressed=compressed, **heap_spec)
    builders = {
        "cycles":        lambda: sh.cycles_heap(compressed),
        "long_array":    lambda: sh.long_array_heap(seed, compressed, **heap_spec),
        "same_object":   lambda: sh.same_object_heap(seed, compressed, **heap_spec),
        "packed":        lambda: sh.packed_heap(seed, compressed, **heap_spec),
        "spill":         lambda: sh.spill_heap(seed, compressed, **heap_spec),
        "next_fan":      lambda: sh.next_fan_heap(seed, compressed, **heap_spec),
        "last_remote":   lambda: sh.last_remote_heap(compressed, **heap_spec),
        "hop_chain":     lambda: sh.hop_chain_heap(compressed, **heap_spec),
        "satb":          lambda: sh.satb_heap(seed, compressed, **heap_spec),
        "last_header":   lambda: sh.last_header_heap(compressed, **heap_spec),
        "list_uncached": lambda: sh.list_uncached_heap(seed, compressed, **heap_spec),
        "nested_arrays": lambda: sh.nested_arrays_heap(seed, compressed, **heap_spec),
        "new_region":    lambda: sh.new_region_heap(compressed, **heap_spec),
        "reference_grid": lambda: sh.reference_grid_heap(compressed, **heap_spec),
    }
    return builders[recipe]()


def root_set(scenario, job_spec):
    """Roots per instance for one job: all, none, or a leading fraction of each list."""
    choice = job_spec.get("roots", "all")
    if choice == "all":
        return scenario.roots
    if choice == "none":
        return {i: [] for i in range(sh.NUM_INSTANCES)}
    fraction = float(choice)
    return {i: r[:int(len(r) * fraction)] for i, r in scenario.roots.items()}


def satb_set(scenario, job_spec):
    if job_spec.get("satb", "all") == "none":
        return {i: [] for i in range(sh.NUM_INSTANCES)}
    return scenario.satb


# ----------------------------------------------------------------------------
# Case
# ----------------------------------------------------------------------------

class CaseWriter:
    def __init__(self, spec, outdir, name, slot=0):
        self.spec = spec
        self.outdir = outdir
        self.name = name
        self.slot = slot
        self.offset = SLOT_DATA_OFFSET[slot]
        self.data_base = None
        if "data_base" in spec:
            # the slot's lowest address, its heap, moved to a given device address
            if slot != 1:
                raise sm.ModelError("only slot 1 may move its data base")
            self.data_base = sh.parse_int(spec["data_base"])
            self.offset = self.data_base - sh.HEAP_PA
        self.scenario = build_scenario(spec)
        self.heap = self.scenario.heap
        relocate(self.heap, self.offset)
        self.mem = self.heap.mem
        self.scenarios = [self.job_scenario(job_spec) for job_spec in spec.get("jobs", [{}])]
        self.satb_base = sh.SATB_WIN_BASE + self.offset
        self.window = window_of(spec, slot)
        self.lines = ["# case %s, slot %d" % (name, slot)]
        if "description" in spec:
            self.lines.append("# %s" % spec["description"])
        if self.data_base is not None:
            self.lines.append("data_base %s" % h(self.data_base))
        self.lines.append("window %s %s" % (h(self.window[0]), h(self.window[1])))
        self.lines.append("satb_win %s %s" % (h(self.satb_base), h(sh.SATB_WIN_SIZE)))
        self.satb_next = {i: self.satb_base + i * sh.SATB_STRIDE for i in range(sh.NUM_INSTANCES)}
        self.jobs = []
        self.results = []
        self.plans = {}

    def job_scenario(self, job_spec):
        """The slot's heap, or a heap of the job's own placed heap_shift above it
        in the same memory image."""
        if "heap" not in job_spec:
            return self.scenario
        if "mutate" in job_spec:
            raise sm.ModelError("a job on a heap of its own carries no mutator")
        spec = dict(self.spec, heap=job_spec["heap"])
        scenario = build_scenario(spec)
        if scenario.heap.compressed != self.heap.compressed:
            raise sm.ModelError("a job's own heap keeps the slot's reference size")
        shift = sh.parse_int(job_spec.get("heap_shift", "0x1_0000_0000"))
        relocate(scenario.heap, self.offset + shift)
        other = scenario.heap.mem
        for base, words in other.segments:
            for seg_base, seg in self.mem.segments:
                if base < seg_base + 8 * len(seg) and seg_base < base + 8 * len(words):
                    raise sm.ModelError("a job's own heap overlaps the slot's memory")
        self.mem.segments += other.segments
        self.mem.loose.update(other.loose)
        scenario.heap.mem = self.mem
        return scenario

    def place_refs(self, addr, refs):
        ref_bytes = self.heap.slot_bytes
        for i, value in enumerate(refs):
            if ref_bytes == 8 and addr % 8:
                # a misaligned SATB buffer, written in halves
                self.mem.write32(addr + 8 * i, value & sh.MASK32)
                self.mem.write32(addr + 8 * i + 4, value >> 32)
            elif ref_bytes == 8:
                self.mem.write(addr + 8 * i, value)
            else:
                self.mem.write32(addr + 4 * i, value)

    def descriptor(self, inst, seq, job_spec, roots):
        heap = self.scenarios[seq].heap
        tams = sh.parse_int(job_spec.get("tams", heap.tams))
        root_base = (sh.ROOT_BASE + self.offset + inst * sh.ROOT_STRIDE + seq * sh.ROOT_JOB
                     + job_spec.get("root_offset", 0))
        assert len(roots) <= 0xFFFF
        self.place_refs(root_base, roots)
        spill_blocks = job_spec.get("spill_blocks", sh.SPILL_BLOCKS)
        words = [
            heap.va,
            heap.pa | (int(heap.compressed) << 48),
            heap.limit,
            tams,
            sh.BITMAP_BASE + self.offset,
            sh.LIVE_BASE + self.offset,
            (sh.SPILL_BASE + self.offset + inst * sh.SPILL_STRIDE) | (spill_blocks << 48),
            root_base | (len(roots) << 48),
        ]
        if job_spec.get("discover", {}).get("descriptor", "discover" in job_spec):
            words[1] |= 1 << 49
        for change in job_spec.get("bad_desc", []):
            if change["instance"] == inst:
                words[change["word"]] = sh.parse_int(change["value"]) & sh.MASK64
        return words

    def prepare(self):
        """Places roots and SATB buffers of every job, so mem.hex holds them all."""
        for seq, job_spec in enumerate(self.spec.get("jobs", [{}])):
            assert seq < sh.ROOT_STRIDE // sh.ROOT_JOB, "too many job blocks"
            scenario = self.scenarios[seq]
            roots = root_set(scenario, job_spec)
            descs = [self.descriptor(i, seq, job_spec, roots[i]) for i in range(sh.NUM_INSTANCES)]
            satb = {}
            shifts = job_spec.get("satb_shift", {})
            for inst, buffers in satb_set(scenario, job_spec).items():
                satb[inst] = []
                self.satb_next[inst] += sh.parse_int(shifts.get(str(inst), 0))
                for index, refs in enumerate(buffers):
                    addr = self.satb_next[inst]
                    self.place_refs(addr, refs)
                    self.satb_next[inst] = addr + len(refs) * self.heap.slot_bytes
                    satb[inst].append(sm.SatbBuffer(satb_entry_addr(self.slot, inst, index), addr,
                                                    len(refs)))
            job = sm.Job(descs=descs,
                         desc_addrs=[desc_addr(self.slot, i, seq) for i in range(sh.NUM_INSTANCES)],
                         satb=satb, satb_window=self.satb_window(job_spec, satb),
                         window=window_of(job_spec, self.slot) if "window" in job_spec else self.window,
                         rings=[rings(self.slot, i) for i in range(sh.NUM_INSTANCES)],
                         disc=self.disc_regs(job_spec))
            self.jobs.append((seq, job_spec, job))

            # mutator program, planned on the snapshot, with its log after the case's buffers
            if "mutate" in job_spec:
                if seq != len(self.spec["jobs"]) - 1:
                    raise sm.ModelError("only the last job block may carry a mutator")
                mutator = sm.Mutator(self.mem, job, job_spec["mutate"], self.heap, self.satb_next)
                self.plans[seq] = mutator.plan()
                self.satb_next.update(mutator.log_next)

    def disc_regs(self, job_spec):
        """Discovery registers of each instance: the area in the slot's data, a
        size in blocks and a soft clock, each given once or per instance."""
        spec = job_spec.get("discover")
        if spec is None:
            return None

        def per_instance(key, default):
            value = spec.get(key, default)
            if isinstance(value, dict):
                return [sh.parse_int(value.get(str(i), default)) for i in range(sh.NUM_INSTANCES)]
            return [sh.parse_int(value)] * sh.NUM_INSTANCES

        sizes = per_instance("size", 4)
        clocks = per_instance("clock", 0)
        bases = per_instance("base", -1)
        regs = []
        for inst in range(sh.NUM_INSTANCES):
            base = bases[inst] if bases[inst] >= 0 else sh.DISC_BASE + self.offset + inst * sh.DISC_STRIDE
            if base % 64 or base >> 48 or not 0 <= sizes[inst] <= 0xFFFF:
                raise sm.ModelError("discovery area %x of %d blocks cannot be programmed" % (base, sizes[inst]))
            regs.append(sm.DiscRegs(base=base, size=sizes[inst], clock=clocks[inst] & sh.MASK64))
        return regs

    def disc_lines(self, job):
        """Register values, lists cleared, and a header block the job must
        overwrite or leave."""
        lines = []
        for inst, regs in enumerate(job.disc):
            lines.append("disc %d %s %s %s" % (inst, h(regs.base), h(regs.size), h(regs.clock)))
            if regs.size and regs.base + regs.area_bytes <= 1 << 48:
                lines.append("zero %s %s" % (h(regs.base + sm.DISC_HEADER), h(regs.area_bytes - sm.DISC_HEADER)))
            if regs.base + 64 <= 1 << 48:
                for word in range(8):
                    lines.append("poke %s %s" % (h(regs.base + 8 * word), h(DISC_SENTINEL | inst << 8 | word)))
        return lines

    def satb_window(self, job_spec, satb):
        """SATB window of one job. Each edge can be set against a buffer edge,
        given as [instance, buffer index, "start" or "end", bytes added]."""
        spec = job_spec.get("satb_window")
        if spec is None:
            return (self.satb_base, sh.SATB_WIN_SIZE)

        def edge(anchor):
            inst, index, side, delta = anchor
            buf = satb[inst][index]
            at = buf.addr if side == "start" else buf.addr + buf.count * self.heap.slot_bytes
            return at + sh.parse_int(delta)

        base = edge(spec["base"]) if "base" in spec else self.satb_base
        end = edge(spec["end"]) if "end" in spec else self.satb_base + sh.SATB_WIN_SIZE
        # The window registers hold bytes 47:4 of the base and of the size.
        if base % 16 or end % 16 or end <= base:
            raise sm.ModelError("SATB window %x to %x is empty or not 16-byte aligned" % (base, end))
        return (base, end - base)

    def host_writes(self, job_spec, d):
        """zero and poke lines before the doorbells, applied to the model memory too."""
        lines = []
        if job_spec.get("clear_bitmap", True):
            lines.append("zero %s %s" % (h(d.bitmap), h(d.bitmap_bytes)))
            self.mem.zero(d.bitmap, d.bitmap_bytes)
        if job_spec.get("clear_live", True):
            lines.append("zero %s %s" % (h(d.live), h(d.live_bytes)))
            self.mem.zero(d.live, d.live_bytes)
        for region, value in job_spec.get("live_seed", {}).items():
            addr = d.live + 4 * int(region)
            self.mem.write32(addr, sh.parse_int(value))
            lines.append("poke %s %s" % (h(addr & ~7), h(self.mem.read(addr & ~7))))
        return lines

    def run(self):
        os.makedirs(self.outdir, exist_ok=True)
        self.prepare()
        addrs, values = self.mem.nonzero()
        assert not len(addrs) or int(addrs[-1]) < DEVICE_TOP + SLOT_RING_OFFSET[self.slot]
        assert not len(addrs) or int(addrs[0]) >= max(self.offset, self.data_base or 0)
        write_hex(os.path.join(self.outdir, "mem.hex"), "initial memory of case %s" % self.name,
                  addrs, values)

        unknown = False
        window = (self.satb_base, sh.SATB_WIN_SIZE)
        slot_window = self.window
        for seq, job_spec, job in self.jobs:
            # host writes use an accepted descriptor's ranges
            descs = [sm.Descriptor.from_words(w) for w in job.descs]
            d = next((x for x in descs if not x.errors()), descs[0])
            if job.satb_window != window:
                window = job.satb_window
                self.lines.append("satb_win %s %s" % (h(window[0]), h(window[1])))
            if job.window != slot_window:
                slot_window = job.window
                self.lines.append("window %s %s" % (h(slot_window[0]), h(slot_window[1])))
            self.lines.append("job")
            self.lines += self.timing_lines(job_spec)
            self.lines += self.host_writes(job_spec, d)
            if job.disc is not None:
                self.lines += self.disc_lines(job)
            if unknown and not (job_spec.get("clear_bitmap", True) and job_spec.get("clear_live", True)):
                raise sm.ModelError("job %d keeps a bitmap or table left by an aborted job" % seq)

            for inst, words in enumerate(job.descs):
                self.lines.append("desc %d %s" % (inst, " ".join(h(w) for w in words)))
            for inst in range(sh.NUM_INSTANCES):
                for buf in job.satb.get(inst, []):
                    self.lines.append("satb %d %s %s" % (inst, h(buf.addr), h(buf.count)))
            plan = self.plans.get(seq)
            if plan is not None:
                self.mutator_lines(plan)
                for inst, buffers in plan.buffers.items():
                    job.satb.setdefault(inst, []).extend(buffers)
                job.mutated = plan.mutated
            result = sm.run_job(self.mem, job)
            if sum("slot_line" in inject for inject in job_spec.get("inject", [])) > 1:
                raise sm.ModelError("job %d: more than one slot line fault" % seq)
            for inject in job_spec.get("inject", []):
                assert inject["kind"] in INJECT_KINDS
                if "slot_line" in inject:
                    addr = self.slot_line(int(inject["slot_line"]), job, result)
                    fault_completions(result, int(inject["slot_line"]), inject["kind"], addr)
                else:
                    addr = self.inject_addr(inject)
                self.lines.append("inject %s %s" % (inject["kind"], h(addr)))
            predicted = all("slot_line" in inject for inject in job_spec.get("inject", []))

            idle = not any(sm.Descriptor.from_words(w).root_count for w in job.descs) \
                and not any(job.satb.values())
            for cpl in result.completions:
                if idle and cpl.status == sm.STATUS_REMOTE_ABORT:
                    cpl.exact = True
            if "abort" in job_spec:
                # A CTRL abort of one instance, whose ABORT reaches the others.
                target = int(job_spec["abort"]["instance"])
                for inst, cpl in enumerate(result.completions):
                    cpl.status = sm.STATUS_HOST_ABORT if inst == target else sm.STATUS_REMOTE_ABORT
                    cpl.exact, cpl.faults = True, set()
            elif "doorbells" in job_spec:
                # The go never comes, and the host aborts the rung instances.
                for inst, cpl in enumerate(result.completions):
                    cpl.status = sm.STATUS_HOST_ABORT if inst in job_spec["doorbells"] \
                        else sm.STATUS_REMOTE_ABORT
                    cpl.exact, cpl.faults = True, set()
            self.results.append(result)
            overrides = job_spec.get("expect", {})
            statuses = []
            for inst, cpl in enumerate(result.completions):
                if str(inst) in overrides:
                    cpl = override(cpl, overrides[str(inst)])
                elif not cpl.exact or not predicted:
                    raise sm.ModelError("job %d instance %d: counts are not predictable, "
                                        "give them under expect" % (seq, inst))
                statuses.append(cpl.status)
                self.lines.append("expect %d %s %s %s %s %s" % (
                    inst, h(cpl.status), h(cpl.objects), h(cpl.bytes), h(cpl.bad_min), h(cpl.bad_max)))
                for value in sorted(cpl.faults):
                    self.lines.append("fault %d %s" % (inst, h(value)))

            # An expected status may replace the model's, as for a full spill area.
            ok = all(status == sm.STATUS_OK for status in statuses) and not job_spec.get("inject") \
                and "doorbells" not in job_spec and "abort" not in job_spec
            fixed = True
            if job.disc is not None:
                fixed = not d.discover or result.lists is None or sm.lists_fixed(self.mem, job)
                self.write_discovery(seq, job, fixed)
            if ok and fixed:
                self.write_check(seq, result)
            unknown = not (ok and fixed)
            self.lines.append("end")

        with open(os.path.join(self.outdir, "case.txt"), "w") as f:
            f.write("\n".join(self.lines) + "\n")

    def timing_lines(self, job_spec):
        """Sequence index, doorbells rung, a CTRL abort, repeats, the other slot's
        point to start at, and a held record."""
        lines = []
        if "seq" in job_spec:
            lines.append("seq %x" % (sh.parse_int(job_spec["seq"]) & sh.MASK32))
        if "abort" in job_spec:
            abort = job_spec["abort"]
            lines.append("abort %x %x" % (int(abort["instance"]), sh.parse_int(abort.get("delay", 0))))
        if "repeat" in job_spec:
            if "abort" in job_spec or "doorbells" in job_spec or "mutate" in job_spec:
                raise sm.ModelError("only a plain job block repeats")
            lines.append("repeat %x" % sh.parse_int(job_spec["repeat"]))
        if "doorbells" in job_spec:
            mask = sum(1 << inst for inst in job_spec["doorbells"])
            if mask == (1 << sh.NUM_INSTANCES) - 1:
                raise sm.ModelError("a job without its go leaves out at least one doorbell")
            lines.append("ring %x" % mask)
        if "start" in job_spec:
            start = job_spec["start"]
            lines.append("wait_other %s %x" % (start["after"], sh.parse_int(start.get("value", 0))))
        if job_spec.get("hold_record"):
            lines.append("hold_record")
        return lines

    def mutator_lines(self, plan):
        """mut lines of every thread; the log reaches the model memory, not mem.hex."""
        for addr, value in plan.log:
            self.place_refs(addr, [value])
        for inst, ops in sorted(plan.threads.items()):
            for op in ops:
                if op[0] == "close":
                    args = [int(op[1] == "spill")]
                else:
                    args = op[1:]
                self.lines.append("mut %d %s %s" % (inst, op[0], " ".join(h(a) for a in args)))
        print("%s: %d stores, %d logged, %d log buffers" % (
            self.name, plan.stores, len(plan.log), sum(len(b) for b in plan.buffers.values())))

    def write_discovery(self, seq, job, fixed):
        """Job and memory for the check of the written lists after the run. With
        one outcome only, the host also compares the counts and the bitmap."""
        name = "disc_%d.pkl" % seq
        with open(os.path.join(self.outdir, name), "wb") as f:
            pickle.dump({"mem": self.mem, "job": job, "fixed": fixed}, f, protocol=4)
        self.lines.append("dump %d %d" % (seq, int(fixed)))

    def write_check(self, seq, result):
        name = "check_%d.hex" % seq
        addrs, values = [], []
        for base, words in (result.bitmap, result.live):
            addrs.append(np.uint64(base) + np.arange(len(words), dtype=np.uint64) * np.uint64(8))
            values.append(words)
            self.write_words(base, words)
        write_hex(os.path.join(self.outdir, name), "bitmap and live-byte table after job %d" % seq,
                  np.concatenate(addrs), np.concatenate(values))
        self.lines.append("check %s" % name)

    def write_words(self, base, words):
        index = np.nonzero(words)[0]
        self.mem.zero(base, 8 * len(words))
        for i in index.tolist():
            self.mem.write(base + 8 * i, int(words[i]))

    def slot_line(self, inst, job, result):
        """Device address of a line holding slots of an object that inst marks.

        Only slot reads may touch the line, so it holds no object header, and
        its first beat holds a slot, so a read of that beat is certain.
        """
        d = sm.Descriptor.from_words(job.descs[inst])
        view = sm.HeapView(self.mem, d)
        objs = result.marked
        ok, size, kind, listed, word1, length = view.check(objs)
        objs = objs[ok]
        positions, index = view.slots(objs, size[ok], kind[ok], listed[ok], word1[ok], length[ok])
        owner = (objs[index] >> np.uint64(sh.REGION_SHIFT)) & np.uint64(3)
        line_mask = ~np.uint64(sh.LINE_BYTES - 1)
        starts = [objs, np.asarray(getattr(self.scenario, "objects", []), dtype=np.uint64),
                  np.asarray(list(getattr(self.scenario, "names", {}).values()), dtype=np.uint64)]
        headers = np.unique(np.concatenate(starts) & line_mask)
        chosen = (owner == np.uint64(inst)) & ((positions & np.uint64(sh.LINE_BYTES - 1)) < 32)
        lines = np.unique(positions[chosen] & line_mask)
        lines = lines[~np.isin(lines, headers)]
        if not len(lines):
            raise sm.ModelError("instance %d marks no object with a slot line of its own" % inst)
        return d.pa + int(lines[len(lines) // 2])

    def inject_addr(self, inject):
        if "addr" in inject:
            return sh.parse_int(inject["addr"]) & ~31
        offset = self.scenario.names[inject["object"]] + sh.parse_int(inject.get("byte", 0))
        return (self.heap.pa + offset) & ~31


def fault_completions(result, inst, kind, addr):
    """A read fault at inst aborts the job there, and ABORT reaches the others."""
    for i, cpl in enumerate(result.completions):
        if i == inst:
            cpl.status = sm.STATUS_POISON if kind == "poison" else sm.STATUS_AXI_ERROR
            cpl.faults = {addr}
        else:
            cpl.status, cpl.faults = sm.STATUS_REMOTE_ABORT, set()
        cpl.exact = True


def override(cpl, fields):
    cpl = sm.Completion(status=cpl.status, objects=cpl.objects, bytes=cpl.bytes, bad_min=cpl.bad_min,
                        bad_max=cpl.bad_max, faults=set(cpl.faults), exact=True)
    for key in ("status", "objects", "bytes", "bad_min", "bad_max"):
        if key in fields:
            setattr(cpl, key, sh.parse_int(fields[key]))
    if "faults" in fields:
        cpl.faults = {sh.parse_int(v) for v in fields["faults"]}
    return cpl


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Build a test case folder from a case spec.")
    parser.add_argument("spec", help="case spec (JSON)")
    parser.add_argument("outdir", help="case folder to write")
    args = parser.parse_args()

    with open(args.spec) as f:
        spec = json.load(f)
    name = os.path.splitext(os.path.basename(args.spec))[0]
    for slot, slot_spec in slot_specs(spec).items():
        outdir = args.outdir if slot == 0 else os.path.join(args.outdir, "slot1")
        if slot_spec is None:
            write_empty(outdir, name)
            continue
        writer = CaseWriter(slot_spec, outdir, name, slot)
        writer.run()
        for seq, result in enumerate(writer.results):
            summary = " ".join("%d:%x/%d/%d" % (i, c.status, c.objects, c.bytes)
                               for i, c in enumerate(result.completions))
            print("%s slot %d job %d: %s" % (name, slot, seq, summary))


def slot_specs(spec):
    """The spec of each slot's host. A case for two hosts gives slot0 and slot1,
    a case for one gives its slot (0 unless named), and host 0 may have none."""
    if "slot0" in spec or "slot1" in spec:
        specs = {0: spec.get("slot0"), 1: spec.get("slot1")}
    else:
        specs = {spec.get("slot", 0): spec}
        specs.setdefault(0, None)
    for slot_spec in specs.values():
        if slot_spec is not None and "description" not in slot_spec and "description" in spec:
            slot_spec["description"] = spec["description"]
    return specs


def write_empty(outdir, name):
    """Folder of a host that runs no job."""
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "mem.hex"), "w") as f:
        f.write("# no memory of case %s in this slot\n" % name)
    with open(os.path.join(outdir, "case.txt"), "w") as f:
        f.write("# case %s: no job in this slot\n" % name)


if __name__ == "__main__":
    main()
