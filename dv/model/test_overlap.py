import numpy as np
import pytest

import gen_case
import gen_overlap
import hh_model as model
from hh_desc import Descriptor


def built(name):
    case = gen_case.build(name)
    case.expected_lines = case.expect_lines(case.results)
    return case


def written_bytes(result):
    covered = set()
    for addr, data in result.writes:
        covered.update(range(addr, addr + np.asarray(data).view(np.uint8).size))
    return covered


def kept_bytes(case):
    return {addr + i for addr, size in case.kept for i in range(size)}


def expected_byte(case, addr):
    beat = addr - addr % gen_overlap.BEAT
    data, mask = case.expected_lines[beat]
    offset = addr - beat
    assert mask >> offset & 1
    return bytes.fromhex(data)[::-1][offset]


def test_own_jobs_write_over_what_they_read():
    case = built("overlap_own")
    kept = kept_bytes(case)
    for number, result in enumerate(case.results):
        assert not result.code
        assert written_bytes(result) & kept, f"job {number} writes over nothing it reads"


def test_own_jobs_read_what_was_there_before_their_writes():
    """Each job of overlap_own, run alone with its outputs moved to unused memory, writes
    the same values, so no write of a job reaches its own reads in the model."""
    case = built("overlap_own")
    image = case.mem.copy()
    for number, (desc, result) in enumerate(zip(case.descs, case.results)):
        moved = Descriptor.unpack(desc.pack())
        moved.out_addr = 0x0000_7000_0000 + 0x10_0000 * number
        alone = model.run_job(moved.pack(), case.regs, image.copy(), number)
        assert alone.code == result.code
        shift = moved.out_addr - desc.out_addr
        assert [(addr + shift, bytes(data)) for addr, data in result.writes] == [
            (addr, bytes(data)) for addr, data in alone.writes]


@pytest.mark.parametrize("name", list(gen_overlap.SCENARIOS))
def test_expected_memory_holds_writes_over_reads(name):
    case = built(name)
    written = set()
    for result in case.results:
        written |= written_bytes(result)
        for addr, data in result.writes[:2]:
            data = np.asarray(data).view(np.uint8)
            for offset in (0, data.size - 1):
                assert expected_byte(case, addr + offset) == data[offset]
    untouched = sorted(kept_bytes(case) - written)
    for addr in untouched[::7]:
        assert expected_byte(case, addr) == case.mem.read(addr, 1)[0]


@pytest.mark.parametrize("name", ["overlap_passes", "overlap_earlier"])
def test_free_orders_list_distinct_outcomes(name):
    case = built(name)
    assert len(case.groups) == len(case.races) == 4
    for (number, outcomes), race in zip(case.groups, case.races):
        assert case.descs[number] is race[0]
        assert len(outcomes) >= 2
        first = [(addr, bytes(data)) for addr, data in outcomes[0]]
        assert first == [(addr, bytes(data)) for addr, data in case.results[number].writes]


def test_later_pass_outcome_is_the_model_on_written_beats():
    """In the frequency race of overlap_passes, the outcome with both beats new equals the
    model run on memory that holds the first pass's outputs."""
    case = built("overlap_passes")
    number, outcomes = case.groups[1]
    result = case.results[number]
    desc = case.descs[number]
    image = case.mem.copy()
    per_pass = len(result.writes) // len(result.rows)
    for addr, data in result.writes[:per_pass]:
        image.write(addr, data)
    late = model.run_job(desc.pack(), case.regs, image, number)
    want = [(addr, bytes(data)) for addr, data in late.writes[per_pass:]]
    assert any([(addr, bytes(data)) for addr, data in writes[per_pass:]] == want
               for writes in outcomes)


def test_written_alternatives_share_beats(tmp_path):
    case = built("overlap_earlier")
    case.write(tmp_path)
    groups = {}
    for line in (tmp_path / "expect_mem.hex").read_text().splitlines():
        fields = line.split()
        assert len(fields) in (3, 5)
        if len(fields) == 5:
            groups.setdefault(int(fields[3]), {}).setdefault(int(fields[4]), set()).add(
                fields[0])
    assert sorted(groups) == [0, 1, 2, 3]
    for choices in groups.values():
        assert len(choices) >= 2
        assert all(beats == choices[0] for beats in choices.values())

