#!/usr/bin/env python3
# ============================================================================
# sbg_disc_check.py : checks discovery lists dumped by the testbench
# ============================================================================

import argparse
import os
import pickle
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbg_gen as sg
import sbg_heap as sh
import sbg_model as sm


# ----------------------------------------------------------------------------
# Dump file
# ----------------------------------------------------------------------------

class Block:
    def __init__(self, slot, seq, tag):
        self.slot = slot
        self.seq = seq
        self.tag = tag
        self.records = {}
        self.mem = sh.Memory()
        self.words = set()


def read_dump(path):
    blocks, block = [], None
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] == "block" and len(words) == 4 and block is None:
                block = Block(int(words[1]), int(words[2]), int(words[3], 16))
            elif words[0] == "record" and len(words) == 8 and block is not None:
                inst = int(words[1])
                block.records[inst] = [int(w, 16) for w in words[2:]]
            elif words[0] == "word" and len(words) == 3 and block is not None:
                addr = int(words[1], 16)
                block.mem.write(addr, int(words[2], 16))
                block.words.add(addr)
            elif words[0] == "end" and block is not None:
                blocks.append(block)
                block = None
            else:
                raise ValueError("%s line %d: cannot parse %r" % (path, number, raw.rstrip()))
    if block is not None:
        raise ValueError("%s: block without end" % path)
    return blocks


# ----------------------------------------------------------------------------
# One block
# ----------------------------------------------------------------------------

def sentinel(inst, word):
    return sg.DISC_SENTINEL | inst << 8 | word


def compare_words(errors, label, block, base, expected):
    wrong = 0
    for k, value in enumerate(expected.tolist()):
        addr = base + 8 * k
        if addr not in block.words:
            errors.append("%s: word %012x not dumped" % (label, addr))
            return
        seen = block.mem.read(addr)
        if seen != value:
            wrong += 1
            if wrong <= 8:
                errors.append("%s: word %012x expected %016x seen %016x" % (label, addr, value, seen))
    if wrong > 8:
        errors.append("%s: %d words differ" % (label, wrong))


def check_block(case, block):
    folder = case if block.slot == 0 else os.path.join(case, "slot1")
    with open(os.path.join(folder, "disc_%d.pkl" % block.seq), "rb") as f:
        saved = pickle.load(f)
    mem, job, fixed = saved["mem"], saved["job"], saved["fixed"]
    d = sm.Descriptor.from_words(job.descs[0])
    errors = []
    if sorted(block.records) != list(range(sh.NUM_INSTANCES)):
        return ["records of instances %s dumped, not all four" % sorted(block.records)]
    status = {i: block.records[i][0] for i in range(sh.NUM_INSTANCES)}
    ok = [i for i in range(sh.NUM_INSTANCES) if status[i] == sm.STATUS_OK]

    # A job that does not discover, or that aborts, leaves the header as it was.
    for inst in range(sh.NUM_INSTANCES):
        disc = job.disc_of(inst)
        if disc.base + disc.area_bytes > 1 << 48:
            continue
        if disc.base not in block.words:
            errors.append("instance %d: area at %012x not dumped" % (inst, disc.base))
            continue
        header = [block.mem.read(disc.base + 8 * w) for w in range(8)]
        untouched = header == [sentinel(inst, w) for w in range(8)]
        done = block.records[inst][5]
        aborted = status[inst] != sm.STATUS_OK and not (status[inst] == sm.STATUS_AXI_ERROR and done)
        if (not d.discover or aborted) and not untouched:
            errors.append("instance %d: header block written by a job %s (status %02x)"
                          % (inst, "that aborted" if d.discover else "that does not discover", status[inst]))
    if not d.discover or not ok:
        return errors

    # lists of the instances that completed OK
    written = {inst: sm.read_written(block.mem, job.disc_of(inst)) for inst in ok}
    if len(ok) < sh.NUM_INSTANCES and not fixed:
        return errors + ["instances %s failed in a job whose lists have several outcomes"
                         % sorted(set(range(sh.NUM_INSTANCES)) - set(ok))]
    # The lists of a failed instance are taken from the job's single outcome.
    others = set()
    if len(ok) < sh.NUM_INSTANCES:
        single = sm.run_job(mem, job).lists
        others = {obj for inst in range(sh.NUM_INSTANCES) if inst not in ok
                  for outcome in single[inst] for obj in outcome.entries}
    list_errors, result = sm.check_lists(mem, job, written, block.tag, fixed, others)
    errors += list_errors
    if result is None or len(ok) < sh.NUM_INSTANCES:
        return errors

    # counts, bitmap and live-byte table of the outcome the lists give
    for inst in ok:
        expected = result.completions[inst]
        _, objects, nbytes, bad, fault, _ = block.records[inst]
        label = "instance %d" % inst
        if objects != expected.objects or nbytes != expected.bytes:
            errors.append("%s: %d objects and %d bytes, expected %d and %d"
                          % (label, objects, nbytes, expected.objects, expected.bytes))
        if not expected.bad_min <= bad <= expected.bad_max:
            errors.append("%s: %d bad references, expected %d to %d"
                          % (label, bad, expected.bad_min, expected.bad_max))
        if (bad == 0) != (fault == 0) or (bad and fault not in expected.faults):
            errors.append("%s: fault address %016x with %d bad references" % (label, fault, bad))
    compare_words(errors, "bitmap", block, *result.bitmap)
    compare_words(errors, "live-byte table", block, *result.live)
    print_cover(block, job, result)
    return errors


def print_cover(block, job, result):
    """Outcomes of the tagged referents of the run, as the lists give them."""
    for which in (sm.LIST_SOFT, sm.LIST_WEAK):
        outcomes = [result.lists[inst][which] for inst in range(sh.NUM_INSTANCES)]
        counts = {
            "listed": sum(len(o.entries) for o in outcomes),
            "overflow": sum(o.overflows for o in outcomes),
            "later_line": sum(o.later_line for o in outcomes),
            "zero_size": sum(job.disc_of(i).size == 0 and bool(o.overflows) for i, o in enumerate(outcomes)),
        }
        for name in ("null", "bad", "above", "kept"):
            counts[name] = sum(o.dropped[name] for o in outcomes)
        print("COVER slot %d job %d %s list: %s" % (block.slot, block.seq, sm.LIST_NAMES[which],
                                                      " ".join("%s %d" % item for item in counts.items())))


def main():
    parser = argparse.ArgumentParser(description="Check the discovery lists a run left in its dump.")
    parser.add_argument("case", help="case folder")
    parser.add_argument("dump", help="dump file written by the testbench")
    args = parser.parse_args()

    if not os.path.exists(args.dump):
        print("FAIL no dump file %s" % args.dump)
        return 1
    blocks = read_dump(args.dump)
    folders = [args.case, os.path.join(args.case, "slot1")]
    expected = sum(1 for folder in folders if os.path.isdir(folder)
                   for name in os.listdir(folder) if name.startswith("disc_"))
    if not blocks or len(blocks) < expected:
        print("FAIL %d blocks dumped, the case has %d discovering jobs" % (len(blocks), expected))
        return 1
    failed = 0
    for block in blocks:
        errors = check_block(args.case, block)
        label = "slot %d job %d tag %02x" % (block.slot, block.seq, block.tag)
        for error in errors:
            print("FAIL %s: %s" % (label, error))
        if not errors:
            print("PASS %s: lists, records, bitmap and live-byte table" % label)
        failed += bool(errors)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
