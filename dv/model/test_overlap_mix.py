import numpy as np
import pytest

import gen_case
import gen_overlap
import hh_model as model

BEAT = gen_overlap.BEAT


def split_lines(case, folder):
    case.write(folder)
    lines = (folder / "case.txt").read_text().splitlines()
    return [line.split() for line in lines if line.split()[0] in ("mix", "outcome")]


def writes_of(result, first=0):
    return [(addr, bytes(np.asarray(data).view(np.uint8))) for addr, data in result[first:]]


@pytest.mark.parametrize("name", ["overlap_passes_mix", "overlap_earlier_mix"])
def test_split_names_the_old_first_beat_outcome(name, tmp_path):
    """The outcome that a split read must give is the model run on memory that holds the
    old value in the first beat of the range and the new value in the second."""
    case = gen_case.build(name)
    (_, low, high, nth), (_, group, choice) = split_lines(case, tmp_path)
    low, high, group, choice = int(low, 16), int(high, 16), int(group), int(choice)
    assert high - low + 1 == 2 * BEAT
    reader, writer, _, beats = case.races[group]
    assert beats == [low, low + BEAT]
    number = case.number(reader)
    result = case.results[number]
    image = case.mem.copy()
    for earlier in case.results[:number]:
        for addr, data in earlier.writes:
            image.write(addr, data)
    if writer is None:
        # the job's first pass writes the second beat before the second pass reads it
        assert nth == "2"
        per_pass = len(result.writes) // len(result.rows)
        written = image.copy()
        for addr, data in result.writes[:per_pass]:
            written.write(addr, data)
        image.write(low + BEAT, written.read(low + BEAT, BEAT))
    else:
        # the earlier job's output is new in the second beat and not yet in the first
        assert nth == "1" and case.number(writer) < number
        image.write(low, case.mem.read(low, BEAT))
        per_pass = 0
    mixed = model.run_job(reader.pack(), case.regs, image, number)
    number_seen, outcomes = case.groups[group]
    assert number_seen == number
    want = writes_of(mixed.writes, per_pass)
    assert writes_of(outcomes[choice], per_pass) == want
    assert all(writes_of(other, per_pass) != want
               for index, other in enumerate(outcomes) if index != choice)
