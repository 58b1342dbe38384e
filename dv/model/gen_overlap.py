import dataclasses
import itertools

import numpy as np

import hh_model as model
from gen_case import BF16, FP8, INT8, CaseBuilder
from hh_mem import Memory, beat_hex
from hh_params import P
from tree_mask import random_tree

PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
INTERLEAVED = P["RMODE_INTERLEAVED"]
HALF = P["RMODE_HALF"]
FULL = P["RDIM_FULL"]
HALF_WIDTH = P["RDIM_HALF"]
QUARTER = P["RDIM_QUARTER"]
BEAT = model.BEAT_BYTES
ROPE_RECORDS = 1 << P["D_ROPE_INDEX_W"]
MASK_RECORDS = 1 << P["D_TINDEX_W"]
PHASE_STEPS = 1 << 48


class OverlapCase(CaseBuilder):
    """Case whose jobs read queries, scale tables, bitmaps and frequencies from beats that
    jobs of the case write. The expected memory holds every write over the initial memory,
    and read bytes that no write covers keep their value. Where the interface leaves the
    order of a read and a write free, every outcome that the model gives for a mix of
    old and new beats is listed as an alternative of one memory group."""

    def __init__(self, seed, **options):
        super().__init__(seed, **options)
        table = self.alloc(4096, 4096)
        self.regs.mask_base = table
        self.regs.rope_base = table
        self.kept = []  # (address, bytes) that jobs read
        self.races = []  # (reader, writer or None, last pass that writes first, beats)
        self.groups = []  # (job number, writes of each outcome)
        self.splits = {}  # race number to the read burst that the memory splits
        self.choices = []  # alternative of each mix, per race

    # PLACEMENT

    def area(self, size):
        return self.alloc(size, 4096)

    def move_queries(self, desc, addr):
        size = desc.kvheads * desc.tokens * desc.group * 2 * desc.head_dim
        self.mem.write(addr, self.mem.read(desc.q_addr, size))
        desc.q_addr = addr
        self.kept.append((addr, size))

    def move_scales(self, desc, addr):
        size = 8 * (desc.kvfirst + desc.kvheads)
        self.mem.write(addr, self.mem.read(desc.aux_addr, size))
        desc.aux_addr = addr
        self.kept.append((addr, size))

    def freqs_at(self, desc, addr, style, width):
        """Makes desc a RoPE job whose record starts at addr, with random steps."""
        index, rest = divmod(addr - self.regs.rope_table, model.ROPE_RECORD)
        if rest or not 0 <= index < ROPE_RECORDS:
            raise ValueError(f"no frequency record starts at {addr:X}")
        desc.rope_mode = style
        desc.rope_dim = width
        desc.rope_index = index
        pairs = desc.rope_width // 2
        steps = self.rng.integers(0, PHASE_STEPS, size=pairs, dtype=np.uint64)
        self.mem.write(addr, steps.astype("<u8"))
        self.kept.append((addr, 8 * pairs))

    def bitmaps_at(self, desc, addr):
        """Gives the tree job desc a random tree in the record that starts at addr."""
        index, rest = divmod(addr - self.regs.mask_table, model.MASK_RECORD)
        if rest or not 0 <= index < MASK_RECORDS:
            raise ValueError(f"no tree-mask record starts at {addr:X}")
        desc.tindex = index
        words = random_tree(self.rng, desc.tsize)
        self.mem.write(addr, np.array(words, dtype="<u8"))
        self.kept.append((addr, 8 * desc.tsize))

    def positive_values(self, length, dtype, head_dim, heads):
        """Positive V, so that outputs read back as scales are positive and finite."""
        return np.abs(self.random_elements((heads, length, head_dim), dtype))

    def race(self, reader, beats, writer=None, after_pass=0, split=0):
        """reader may read each of beats before or after writer's write of it, or without
        writer before or after the write of pass after_pass of its own. With split N the
        memory sends the first beat of the Nth read burst over beats before the write and
        the others after it."""
        if split:
            self.splits[len(self.races)] = split
        self.races.append((reader, writer, after_pass, [beat - beat % BEAT for beat in beats]))

    # MODEL

    def number(self, desc):
        return next(i for i, job in enumerate(self.descs) if job is desc)

    def run(self):
        super().run()
        images = []
        image = self.mem.copy()
        for result in self.results:
            images.append(image.copy())
            for addr, data in result.writes:
                image.write(addr, data)
        self.choices = []
        self.groups = [self.outcomes(images, *race) for race in self.races]
        return self.results

    def outcomes(self, images, reader, writer, after_pass, beats):
        """Writes of the reader for every mix of the beats' two values, the model's first."""
        number = self.number(reader)
        base = self.results[number]
        seen = images[number]
        held = 0
        if writer is None:
            # The passes up to the writing one read the job's own image in every outcome.
            held = len(base.writes) // len(base.rows) * (after_pass + 1)
            other = seen.copy()
            for addr, data in base.writes[:held]:
                other.write(addr, data)
        else:
            other = images[self.number(writer)]
        for beat in beats:
            if np.array_equal(seen.read(beat, BEAT), other.read(beat, BEAT)):
                raise ValueError(f"beat {beat:X} holds one value either way")
        found = []
        choice = {}
        for mix in itertools.product((False, True), repeat=len(beats)):
            image = seen.copy()
            for flip, beat in zip(mix, beats):
                if flip:
                    image.write(beat, other.read(beat, BEAT))
            result = model.run_job(reader.pack(), self.regs, image, number)
            if (result.code, result.nonfinite) != (base.code, base.nonfinite):
                raise ValueError(f"job {number} completes differently with beats {mix}")
            writes = base.writes[:held] + result.writes[held:]
            key = [(addr, bytes(np.asarray(data).view(np.uint8))) for addr, data in writes]
            if key not in [known for known, _ in found]:
                found.append((key, writes))
            choice[mix] = [known for known, _ in found].index(key)
        if len(found) < 2:
            raise ValueError(f"job {number} writes the same whatever it reads")
        self.choices.append(choice)
        return number, [writes for _, writes in found]

    # SPLIT READS

    def script(self, timeout):
        lines = super().script(timeout)
        settings = []
        for race, nth in sorted(self.splits.items()):
            beats = self.races[race][3]
            if len(beats) < 2 or beats != list(range(beats[0], beats[-1] + BEAT, BEAT)):
                raise ValueError(f"race {race} has no run of beats to split")
            # A mix flips a beat to the writer's old value, or to the new one of the job's
            # own earlier pass.
            old = self.races[race][1] is not None
            mix = (old,) + (not old,) * (len(beats) - 1)
            settings += [f"mix {beats[0]:X} {beats[-1] + BEAT - 1:X} {nth}",
                         f"outcome {race} {self.choices[race][mix]}"]
        return lines[:2] + settings + lines[2:]

    # EXPECTED MEMORY

    def expected(self):
        expect = super().expected()
        written = Memory()
        for result in self.results:
            if not result.code:
                for addr, data in result.writes:
                    written.write(addr, np.ones(np.asarray(data).view(np.uint8).size, np.uint8))
        for addr, size in self.kept:
            initial = self.mem.read(addr, size)
            for offset in np.flatnonzero(written.read(addr, size) == 0):
                expect.set(addr + int(offset), initial[offset:offset + 1])
        return expect

    def expect_lines(self, results):
        saved = self.results
        self.results = results
        try:
            lines = {addr: (beat_hex(data), mask) for addr, data, mask in self.expected().lines()}
        finally:
            self.results = saved
        return lines

    def write(self, folder, timeout=None):
        super().write(folder, timeout)
        if not self.groups:
            return
        base = self.expect_lines(self.results)
        groups = []
        claimed = set()
        for number, outcomes in self.groups:
            options = []
            for writes in outcomes:
                results = list(self.results)
                results[number] = dataclasses.replace(results[number], writes=writes)
                lines = self.expect_lines(results)
                if lines.keys() != base.keys():
                    raise ValueError(f"outcomes of job {number} check different beats")
                options.append(lines)
            beats = {addr for addr in base if any(lines[addr] != base[addr] for lines in options)}
            if not beats or beats & claimed:
                raise ValueError(f"outcomes of job {number} check no beats of their own")
            claimed |= beats
            groups.append((beats, options))
        with open(f"{folder}/expect_mem.hex", "w") as stream:
            for addr in sorted(base):
                for group, (beats, options) in enumerate(groups):
                    if addr in beats:
                        for choice, lines in enumerate(options):
                            data, mask = lines[addr]
                            stream.write(f"{addr:X} {data} {mask:08X} {group} {choice}\n")
                        break
                else:
                    data, mask = base[addr]
                    stream.write(f"{addr:X} {data} {mask:08X}\n")


# SCENARIOS


def scenario_overlap_own(seed):
    """Jobs whose outputs or partial states land on their own queries, scale tables, bitmaps
    and frequencies, written by the pass that reads them or by a later pass of the job."""
    case = OverlapCase(seed)

    # outputs over the queries
    seq = case.add_sequence(150, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=8))
    desc.out_addr = desc.q_addr
    case.kept.append((desc.q_addr, 8 * 2 * 128))

    # outputs over the frequency record
    seq = case.add_sequence(200, 32, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=4))
    area = case.area(1024)
    case.freqs_at(desc, area, HALF, FULL)
    desc.out_addr = area

    # outputs over the bitmaps of nodes 1 and 2
    seq = case.add_sequence(90, 16, INT8, 64, heads=1)
    desc = case.submit(case.job(seq, opcode=PREFILL, group=4, tokens=2, qpos=90 - 6 + 1,
                                tsize=6))
    area = case.area(1024)
    case.bitmaps_at(desc, area)
    desc.out_addr = area

    # outputs over the per-head scale table
    seq = case.add_sequence(120, 16, FP8, 128, heads=3)
    desc = case.submit(case.job(seq, group=2, kvfirst=2))
    area = case.area(512)
    case.move_scales(desc, area + 160)
    desc.out_addr = area

    # the second pass's outputs over the scale table, bitmaps and frequencies that both
    # passes read, with RoPE on a tree
    seq = case.add_sequence(70, 16, FP8, 64, heads=2)
    desc = case.submit(case.job(seq, opcode=PREFILL, group=4, tokens=2, kvheads=2,
                                qpos=70 - 5 + 2, tsize=5))
    area = case.area(2048)
    case.freqs_at(desc, area + 1024, INTERLEAVED, HALF_WIDTH)
    case.bitmaps_at(desc, area + 1536)
    case.move_scales(desc, area + 1280)
    desc.out_addr = area

    # the second pass's outputs over the first pass's queries
    seq = case.add_sequence(180, 32, BF16, 128, heads=2)
    desc = case.submit(case.job(seq, group=2, kvheads=2))
    area = case.area(1536)
    case.move_queries(desc, area + 512)
    desc.out_addr = area

    # partial states over the queries but their first beat, and over the scale table
    seq = case.add_sequence(100, 16, FP8, 64, heads=1)
    desc = case.submit(case.job(seq, opcode=PARTITION, group=8, part_pages=8, part_count=1))
    area = case.area(4096)
    case.move_queries(desc, area)
    case.move_scales(desc, area + 1088)
    desc.out_addr = area + 32
    return case


def scenario_overlap_passes(seed, split=False):
    """Two-pass jobs whose second pass reads beats that the first pass writes, in an order
    the interface leaves free. With split the memory sends the second pass the first beat of
    the frequency record before the first pass's write and the second beat after it."""
    case = OverlapCase(seed)

    # KV head 4's scales on the first output beat of KV head 3
    seq = case.add_sequence(130, 16, FP8, 128, heads=5,
                            values=case.positive_values(130, FP8, 128, 5))
    desc = case.submit(case.job(seq, group=2, kvheads=2, kvfirst=3))
    area = case.area(2048)
    case.move_scales(desc, area + 480)
    desc.out_addr = area + 512
    case.race(desc, [area + 512])

    # both beats of the frequency record under the first pass's outputs
    seq = case.add_sequence(160, 16, INT8, 64, heads=2)
    desc = case.submit(case.job(seq, group=1, kvheads=2))
    area = case.area(1024)
    case.freqs_at(desc, area, HALF, QUARTER)
    desc.out_addr = area
    case.race(desc, [area, area + BEAT], split=2 if split else 0)

    # the bitmaps of nodes 2 and 3 under the first pass's outputs
    seq = case.add_sequence(60, 16, FP8, 64, heads=2)
    desc = case.submit(case.job(seq, opcode=PREFILL, group=1, tokens=2, kvheads=2,
                                qpos=60 - 8 + 2, tsize=8))
    area = case.area(1024)
    case.bitmaps_at(desc, area)
    desc.out_addr = area
    case.race(desc, [area])

    # the last query beat under the empty state of partition 0, which the window leaves
    # without a key, so that only partition 1 reads the queries
    seq = case.add_sequence(64, 16, FP8, 64, heads=1)
    desc = case.submit(case.job(seq, opcode=PARTITION, group=1, window=20, part_pages=2,
                                part_count=2))
    area = case.area(8192)
    case.move_queries(desc, area + 512)
    desc.out_addr = area + 512 + 96
    case.race(desc, [area + 512 + 96])
    return case


def scenario_overlap_later(seed):
    """A long RoPE tree job over two KV heads reads queries, scales, bitmaps and frequencies
    that two later jobs without FENCE overwrite with outputs and partial states."""
    case = OverlapCase(seed)
    seq = case.add_sequence(900, 32, FP8, 128, heads=2)
    reader = case.submit(case.job(seq, opcode=PREFILL, group=2, tokens=2, kvheads=2,
                                  qpos=900 - 4 + 1, tsize=4))
    queries = case.area(2048)
    case.move_queries(reader, queries)
    table = case.area(4096)
    case.freqs_at(reader, table, INTERLEAVED, HALF_WIDTH)
    case.bitmaps_at(reader, table + 512)
    case.move_scales(reader, table + 1056)

    seq = case.add_sequence(40, 16, FP8, 128, heads=1)
    writer = case.submit(case.job(seq, group=8))
    writer.out_addr = queries
    seq = case.add_sequence(50, 16, INT8, 64, heads=1)
    writer = case.submit(case.job(seq, opcode=PARTITION, group=8, part_pages=4, part_count=1))
    writer.out_addr = table
    return case


def scenario_overlap_earlier(seed, split=False):
    """Jobs without FENCE read scales, frequencies, bitmaps and queries from beats that
    earlier jobs in flight write, in an order the interface leaves free, and a fenced job
    reads the outputs of the first one as its queries. The first reader loads while the
    writer's pass runs and the later ones about when its writes leave. With split the memory
    sends the frequency reader its first beat before the first job's write and its second
    after it."""
    case = OverlapCase(seed)
    seq = case.add_sequence(300, 16, FP8, 64, heads=1,
                            values=case.positive_values(300, FP8, 64, 1))
    outputs = case.submit(case.job(seq, group=8))
    area = case.area(4096)
    outputs.out_addr = area

    seq = case.add_sequence(80, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=4))
    case.move_scales(desc, area + 64)
    case.race(desc, [area + 64], outputs)

    seq = case.add_sequence(120, 32, INT8, 64, heads=1)
    desc = case.submit(case.job(seq, group=2))
    case.freqs_at(desc, area, INTERLEAVED, QUARTER)
    case.race(desc, [area, area + BEAT], outputs, split=1 if split else 0)

    seq = case.add_sequence(40, 16, BF16, 64, heads=1)
    desc = case.submit(case.job(seq, opcode=PREFILL, group=4, tokens=2, qpos=40 - 6 + 2,
                                tsize=6))
    case.bitmaps_at(desc, area + 512)
    case.race(desc, [area + 512], outputs)

    # partial states whose first row's header, empty because the window leaves partition 0
    # without a key, lands on a query beat of the next job
    seq = case.add_sequence(64, 16, FP8, 64, heads=1)
    states = case.submit(case.job(seq, opcode=PARTITION, group=1, window=20, part_pages=2,
                                  part_count=2))
    queries = case.area(8192)
    states.out_addr = queries + 96

    seq = case.add_sequence(70, 16, FP8, 64, heads=1)
    desc = case.submit(case.job(seq, group=1))
    case.move_queries(desc, queries)
    case.race(desc, [queries + 96], states)

    seq = case.add_sequence(100, 16, FP8, 64, heads=1)
    desc = case.submit(case.job(seq, group=8, fence=1))
    desc.q_addr = area
    return case


def scenario_overlap_passes_mix(seed):
    return scenario_overlap_passes(seed, split=True)


def scenario_overlap_earlier_mix(seed):
    return scenario_overlap_earlier(seed, split=True)


SCENARIOS = {
    "overlap_own": (scenario_overlap_own, 91),
    "overlap_passes": (scenario_overlap_passes, 92),
    "overlap_later": (scenario_overlap_later, 93),
    "overlap_earlier": (scenario_overlap_earlier, 94),
    "overlap_passes_mix": (scenario_overlap_passes_mix, 99),
    "overlap_earlier_mix": (scenario_overlap_earlier_mix, 100),
}
