"""Bit writer, Exp-Golomb codes and Annex B NAL unit packing (7.3.1, 7.4.2, B.2 of ITU-T H.265)."""


class BitWriter:
    def __init__(self):
        self.out = bytearray()
        self.acc = 0
        self.count = 0
        self.marks = {}

    def mark(self, name):
        """Notes the position of the element written next, the first time the name is given."""
        self.marks.setdefault(name, self.bits_written())

    def u(self, n, value):
        if n == 0:
            return
        if value < 0 or value >= (1 << n):
            raise ValueError("value %d does not fit in %d bits" % (value, n))
        for i in range(n - 1, -1, -1):
            self.bit((value >> i) & 1)

    def bit(self, b):
        self.acc = (self.acc << 1) | (b & 1)
        self.count += 1
        if self.count == 8:
            self.out.append(self.acc)
            self.acc = 0
            self.count = 0

    def flag(self, value):
        self.bit(1 if value else 0)

    def ue(self, value):
        if value < 0:
            raise ValueError("ue(v) of negative value %d" % value)
        value += 1
        n = value.bit_length()
        self.u(n - 1, 0)
        self.u(n, value)

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def aligned(self):
        return self.count == 0

    def bits_written(self):
        return 8 * len(self.out) + self.count

    def align_zero(self):
        while self.count:
            self.bit(0)

    def trailing_bits(self):
        self.bit(1)
        self.align_zero()

    def append_bytes(self, data):
        if self.count:
            raise ValueError("byte append on an unaligned writer")
        self.out += data

    def data(self):
        if self.count:
            raise ValueError("writer is not byte aligned")
        return bytes(self.out)


def escape(rbsp):
    """Inserts emulation-prevention bytes and returns (payload, positions of the inserted bytes in rbsp)."""
    out = bytearray()
    inserted = []
    zeros = 0
    for i, b in enumerate(rbsp):
        if zeros >= 2 and b <= 3:
            out.append(3)
            inserted.append(i)
            zeros = 0
        out.append(b)
        zeros = zeros + 1 if b == 0 else 0
    return bytes(out), inserted


def nal_header(nal_type, temporal_id=0, layer_id=0):
    return bytes([(nal_type << 1) | (layer_id >> 5), ((layer_id & 31) << 3) | (temporal_id + 1)])


def nal_unit(nal_type, rbsp, temporal_id=0):
    """An Annex B NAL unit with a 4-byte start code. A trailing zero byte of the RBSP gets a 0x03 after it."""
    payload, _ = escape(nal_header(nal_type, temporal_id) + rbsp)
    if payload[-1] == 0:
        payload += b"\x03"
    return b"\x00\x00\x00\x01" + payload
