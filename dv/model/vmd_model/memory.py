"""Sparse byte memory and the hex image format of the case folders."""

BEAT = 64


class Memory:
    """Byte-addressed sparse memory held as 64-byte beats."""

    def __init__(self):
        self.beats = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            base = (address + offset) & ~(BEAT - 1)
            lane = (address + offset) - base
            count = min(BEAT - lane, len(data) - offset)
            beat = self.beats.setdefault(base, bytearray(BEAT))
            beat[lane:lane + count] = data[offset:offset + count]
            offset += count

    def read(self, address, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            base = (address + offset) & ~(BEAT - 1)
            lane = (address + offset) - base
            count = min(BEAT - lane, length - offset)
            beat = self.beats.get(base)
            if beat is not None:
                out[offset:offset + count] = beat[lane:lane + count]
            offset += count
        return bytes(out)

    def copy(self):
        other = Memory()
        other.beats = {k: bytearray(v) for k, v in self.beats.items()}
        return other

    def save_hex(self, path, comment=None, addresses=None):
        """Write the image: '@addr' lines and 128 hex digits per beat, byte 0 last."""
        keys = sorted(self.beats if addresses is None else addresses)
        with open(path, "w") as handle:
            if comment:
                handle.write(f"# {comment}\n")
            expected = None
            for base in keys:
                if base != expected:
                    handle.write(f"@{base:x}\n")
                handle.write(bytes(reversed(self.beats.get(base, bytes(BEAT)))).hex() + "\n")
                expected = base + BEAT

    @classmethod
    def load_hex(cls, path):
        memory = cls()
        address = 0
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                if line.startswith("@"):
                    address = int(line[1:], 16)
                    continue
                if len(line) != 2 * BEAT:
                    raise ValueError(f"{path}: beat line of {len(line)} digits")
                memory.beats[address] = bytearray(reversed(bytes.fromhex(line)))
                address += BEAT
        return memory


def beats_of(address, length):
    """64-byte aligned beat addresses that a byte range touches."""
    first = address & ~(BEAT - 1)
    last = (address + length - 1) & ~(BEAT - 1)
    return list(range(first, last + BEAT, BEAT))
