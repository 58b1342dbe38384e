import pathlib

import numpy as np

BLOCK = 4096
BEAT = 32


class Memory:
    """Sparse byte memory in 4 KB blocks. Bytes never written read 0."""

    def __init__(self):
        self.blocks = {}

    def copy(self):
        other = Memory()
        other.blocks = {key: block.copy() for key, block in self.blocks.items()}
        return other

    def write(self, addr, data):
        if isinstance(data, np.ndarray):
            data = np.ascontiguousarray(data).reshape(-1).view(np.uint8)
        else:
            data = np.frombuffer(bytes(data), dtype=np.uint8)
        offset = 0
        while offset < data.size:
            block_addr = (addr + offset) // BLOCK
            start = (addr + offset) % BLOCK
            count = min(BLOCK - start, data.size - offset)
            block = self.blocks.setdefault(block_addr, np.zeros(BLOCK, dtype=np.uint8))
            block[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, addr, count):
        result = np.zeros(count, dtype=np.uint8)
        offset = 0
        while offset < count:
            block_addr = (addr + offset) // BLOCK
            start = (addr + offset) % BLOCK
            chunk = min(BLOCK - start, count - offset)
            block = self.blocks.get(block_addr)
            if block is not None:
                result[offset:offset + chunk] = block[start:start + chunk]
            offset += chunk
        return result

    def read_u32(self, addr, count=1):
        return self.read(addr, 4 * count).view("<u4")

    def write_u32(self, addr, values):
        self.write(addr, np.asarray(values, dtype="<u4"))

    def beats(self):
        """(address, 32 bytes) of every beat inside a written block that is not all zero."""
        for block_addr in sorted(self.blocks):
            rows = self.blocks[block_addr].reshape(-1, BEAT)
            for index in np.flatnonzero(rows.any(axis=1)):
                yield block_addr * BLOCK + int(index) * BEAT, rows[index]


class Expect:
    """Expected bytes of the memory at the end of a case, each with its own check bit."""

    def __init__(self):
        self.data = Memory()
        self.mask = Memory()

    def set(self, addr, data):
        data = np.ascontiguousarray(data).reshape(-1).view(np.uint8)
        self.data.write(addr, data)
        self.mask.write(addr, np.ones(data.size, dtype=np.uint8))

    def unset(self, addr, count):
        self.mask.write(addr, np.zeros(count, dtype=np.uint8))

    def lines(self):
        for addr, mask_bytes in self.mask.beats():
            data = self.data.read(addr, BEAT)
            mask = 0
            for i in np.flatnonzero(mask_bytes):
                mask |= 1 << int(i)
            yield addr, data, mask


def beat_hex(data):
    return bytes(np.asarray(data, dtype=np.uint8)[::-1]).hex().upper()


def write_case(folder, script, memory, expect, completions):
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "case.txt").write_text("\n".join(script) + "\n")
    with open(folder / "mem.hex", "w") as stream:
        for addr, data in memory.beats():
            stream.write(f"{addr:X} {beat_hex(data)}\n")
    with open(folder / "expect_mem.hex", "w") as stream:
        for addr, data, mask in expect.lines():
            stream.write(f"{addr:X} {beat_hex(data)} {mask:08X}\n")
    with open(folder / "expect_cmpl.hex", "w") as stream:
        for entry, mask in completions:
            stream.write(f"{beat_hex(entry)} {mask:08X}\n")


def read_case_memory(path):
    memory = Memory()
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        memory.write(int(fields[0], 16), bytes.fromhex(fields[1])[::-1])
    return memory
