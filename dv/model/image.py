# Memory images and expect files

LINE = 64
FULL_MASK = (1 << LINE) - 1


class Memory:
    """Sparse byte memory in 64-byte lines. Missing lines read as zero."""

    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        done = 0
        while done < len(data):
            offset = (addr + done) % LINE
            take = min(len(data) - done, LINE - offset)
            line = self.lines.setdefault(addr + done - offset, bytearray(LINE))
            line[offset : offset + take] = data[done : done + take]
            done += take

    def read(self, addr, length):
        out = bytearray()
        while length:
            line = self.lines.get(addr & ~(LINE - 1))
            offset = addr % LINE
            take = min(length, LINE - offset)
            out += line[offset : offset + take] if line else bytes(take)
            addr += take
            length -= take
        return bytes(out)

    def dump(self, path):
        with open(path, "w") as handle:
            for addr in sorted(self.lines):
                line = self.lines[addr]
                if any(line):
                    handle.write("%012x %0128x\n" % (addr, int.from_bytes(line, "little")))

    @classmethod
    def load(cls, path):
        memory = cls()
        with open(path) as handle:
            for text in handle:
                addr, data = text.split()
                memory.lines[int(addr, 16)] = bytearray(int(data, 16).to_bytes(LINE, "little"))
        return memory


class Expect:
    """Expected lines after a case: data, bytes that must match and bytes that may be written."""

    def __init__(self):
        self.lines = {}

    def _line(self, addr):
        return self.lines.setdefault(addr, [bytearray(LINE), 0, 0])

    def put(self, addr, data, match=True):
        done = 0
        while done < len(data):
            offset = (addr + done) % LINE
            take = min(len(data) - done, LINE - offset)
            line = self._line(addr + done - offset)
            line[0][offset : offset + take] = data[done : done + take]
            bits = ((1 << take) - 1) << offset
            line[2] |= bits
            line[1] = line[1] | bits if match else line[1] & ~bits
            done += take

    def put_line(self, addr, data, match, write):
        assert addr % LINE == 0 and len(data) == LINE
        self.lines[addr] = [bytearray(data), match, write]

    def dump(self, path):
        with open(path, "w") as handle:
            for addr in sorted(self.lines):
                data, match, write = self.lines[addr]
                handle.write("%012x %0128x %016x %016x\n" % (
                    addr, int.from_bytes(data, "little"), match, write))
