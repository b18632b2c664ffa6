#!/usr/bin/env python3
"""Writes a copy of an Annex B clip with one edit.

usage: damage_clip.py IN.hevc OUT.hevc MODE ARG

truncate UNIT cuts access unit UNIT in the middle of the bytes from its first VCL NAL unit on; flip UNIT inverts
bit 4 of the byte three quarters of the way through them. Access units are split as H.265 section 7.4.2.4.4
does, the same way the testbench splits them into jobs. xor OFFSET-MASK inverts the bits of a hexadecimal mask in
the byte at a stream offset, set OFFSET-BYTES writes hexadecimal bytes there, and drop K and dup K remove or
repeat the K-th NAL unit of the stream. keep N ends the stream after its first N access units. OUT.jobs beside it
gives the clean clip's access units as they lie in the copy, one byte range a line, so the testbench and the model
keep the host's job boundaries.
"""
import sys


def nal_starts(data):
    i = 0
    while i + 3 < len(data):
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            yield i, i + 3
            i += 3
        else:
            i += 1


def starts_unit(nal_type):
    return 32 <= nal_type <= 35 or nal_type == 39 or 41 <= nal_type <= 44 or 48 <= nal_type <= 55


def picture_follows(data, header):
    """Whether the next VCL NAL unit after the one at header starts a picture, or there is none."""
    for _, other in nal_starts(data[header:]):
        if (data[header + other] >> 1) & 0x3F < 32:
            return header + other + 2 >= len(data) or bool(data[header + other + 2] >> 7)
    return True


def access_units(data):
    # a unit between two slice segments of one picture starts no access unit
    units = []
    begin = 0
    seen_vcl = False
    for code, header in nal_starts(data):
        start = code
        while start > begin and data[start - 1] == 0:
            start -= 1
        nal_type = (data[header] >> 1) & 0x3F
        vcl = nal_type < 32
        first_slice = header + 2 < len(data) and data[header + 2] >> 7
        if seen_vcl and ((vcl and first_slice) or
                         (not vcl and starts_unit(nal_type) and picture_follows(data, header))):
            units.append((begin, start))
            begin = start
            seen_vcl = False
        if vcl:
            seen_vcl = True
    units.append((begin, len(data)))
    return units


def first_vcl(data, first, last):
    for code, header in nal_starts(data[first:last]):
        if (data[first + header] >> 1) < 32:
            start = first + code
            while start > first and data[start - 1] == 0:
                start -= 1
            return start
    return last


def nal_ranges(data):
    """Each NAL unit with the zero bytes and start code in front of it."""
    starts = []
    previous = 0
    for code, header in nal_starts(data):
        start = code
        while start > previous and data[start - 1] == 0:
            start -= 1
        starts.append(start)
        previous = header
    return [(s, starts[k + 1] if k + 1 < len(starts) else len(data)) for k, s in enumerate(starts)]


def moved_units(units, at, delta):
    """Access units of the clean clip after delta bytes are inserted (or removed) at offset at."""
    moved = []
    for first, last in units:
        if first >= at:
            first, last = first + delta, last + delta
        elif last >= at:
            last += delta
        if last > first:
            moved.append((first, last))
    return moved


def edit(data, mode, argument):
    """The edited stream and its jobs: the clean clip's access units where they now lie."""
    units = access_units(data)
    if mode in ("xor", "set"):
        offset, value = argument.split("-")
        offset = int(offset)
        if mode == "xor":
            data[offset] ^= int(value, 16)
        else:
            value = bytes.fromhex(value)
            data[offset:offset + len(value)] = value
        return data, units
    if mode == "keep":
        count = int(argument)
        end = units[count][0] if count < len(units) else len(data)
        return data[:end], units[:count]
    first, last = nal_ranges(data)[int(argument)]
    if mode == "drop":
        return data[:first] + data[last:], moved_units(units, last, first - last)
    return data[:last] + data[first:last] + data[last:], moved_units(units, last, last - first)


def write(target, data, units):
    open(target, "wb").write(data)
    open(target[:-len(".hevc")] + ".jobs", "w").write("".join("%d %d\n" % u for u in units))


def main():
    if len(sys.argv) != 5 or sys.argv[3] not in ("truncate", "flip", "xor", "set", "drop", "dup", "keep"):
        sys.exit(__doc__)
    source, target, mode = sys.argv[1], sys.argv[2], sys.argv[3]
    data = bytearray(open(source, "rb").read())
    if mode not in ("truncate", "flip"):
        write(target, *edit(data, mode, sys.argv[4]))
        return
    unit = int(sys.argv[4])
    units = access_units(data)
    if unit >= len(units):
        sys.exit(f"{source}: {len(units)} access units, no unit {unit}")
    first, last = units[unit]
    vcl = first_vcl(data, first, last)
    if mode == "truncate":
        cut = vcl + (last - vcl) // 2
        data = data[:cut] + data[last:]
        units = moved_units(units, last, cut - last)
    else:
        data[vcl + (last - vcl) * 3 // 4] ^= 0x10
    write(target, data, units)


if __name__ == "__main__":
    main()
