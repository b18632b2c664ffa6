#!/usr/bin/env python3
"""Makes damaged HEVC streams from the clean clips, reproducibly from a seed.

usage: generate.py --seed N --count N --out DIR [--cases DIR] [--model BIN] [--known FILE]
"""
import argparse
import json
import os
import random
import subprocess
import sys

MAX_UNITS = 2
MAX_SAMPLES = 128 * 96
MULTI_SLICE_SOURCES = ("b8_slices",)
ONE_UNIT_KINDS = ("flip_data", "flip_slice_header", "truncate_unit")

# damage kinds and their share of the streams, in parts per thousand
MIX = [
    ("flip_data", 320),
    ("flip_slice_header", 100),
    ("flip_param_set", 80),
    ("truncate_unit", 80),
    ("truncate_stream", 40),
    ("drop_nal", 100),
    ("duplicate_nal", 80),
    ("swap_param_set", 60),
    ("splice_param_set", 50),
    ("splice_idr", 60),
    ("job_limit", 30),
]

VPS, SPS, PPS = 32, 33, 34


def is_vcl(nal_type):
    return nal_type < 32


def nal_chunks(data):
    """Annex B bytes to NAL units, each with the zero bytes and start code in front of it."""
    codes = []
    i = 0
    while i + 2 < len(data):
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            codes.append(i)
            i += 3
        else:
            i += 1
    starts = []
    previous_end = 0
    for code in codes:
        start = code
        while start > previous_end and data[start - 1] == 0:
            start -= 1
        starts.append((start, code + 3))
        previous_end = code + 3
    chunks = []
    for k, (start, header) in enumerate(starts):
        end = starts[k + 1][0] if k + 1 < len(starts) else len(data)
        chunks.append({"bytes": bytearray(data[start:end]), "header": header - start})
    return chunks


def nal_type(nal):
    return (nal["bytes"][nal["header"]] >> 1) & 0x3F


def first_slice_flag(nal):
    at = nal["header"] + 2
    return at < len(nal["bytes"]) and nal["bytes"][at] >> 7


def starts_unit(t):
    return 32 <= t <= 35 or t == 39 or 41 <= t <= 44 or 48 <= t <= 55


def access_units(chunks):
    """Splits NAL units into access units as H.265 section 7.4.2.4.4 does (the testbench's rule)."""
    units = [[]]
    seen_vcl = False
    for nal in chunks:
        t = nal_type(nal)
        vcl = is_vcl(t)
        if seen_vcl and ((vcl and first_slice_flag(nal)) or (not vcl and starts_unit(t))):
            units.append([])
            seen_vcl = False
        units[-1].append(nal)
        if vcl:
            seen_vcl = True
    return [u for u in units if u]


def serialize(units):
    """Bytes, job ranges, and the header offset of every NAL unit (by identity)."""
    out = bytearray()
    jobs = []
    where = {}
    for unit in units:
        if not unit:
            continue
        first = len(out)
        for nal in unit:
            where[id(nal)] = (len(out) + nal["header"], len(jobs))
            out += nal["bytes"]
        jobs.append((first, len(out)))
    return bytes(out), jobs, where


def copy_units(units):
    return [[{"bytes": bytearray(n["bytes"]), "header": n["header"], "base": n.get("base")} for n in u] for u in units]


def run(command, **kwargs):
    return subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, **kwargs)


class Source:
    def __init__(self, name, units, info, ctu_map, pictures):
        self.name = name
        self.units = units
        self.width, self.height, self.depth = info
        self.ctus = ctu_map  # header offset in the base stream -> [(poc, ts, rs, first byte, end byte)]
        self.pictures = pictures


def known_clips(path):
    names = set()
    if os.path.exists(path):
        for line in open(path):
            key = line.split(" ", 1)[0]
            if key.startswith("model/") or key.startswith("top/full/"):
                names.add(key.split("/")[-1])
    return names


def make_base(name, cases, out, model, excluded):
    data = open(os.path.join(cases, name + ".hevc"), "rb").read()
    if name in excluded:
        return None, "listed in the known issues"
    units = access_units(nal_chunks(data))[:MAX_UNITS]
    for unit in units:
        for nal in unit:
            nal["base"] = True
    stream, jobs, where = serialize(units)
    folder = os.path.join(out, "base")
    path = os.path.join(folder, name + ".hevc")
    open(path, "wb").write(stream)
    open(os.path.join(folder, name + ".jobs"), "w").write("".join("%d %d\n" % j for j in jobs))
    probe = run(["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries", "stream=width,height,pix_fmt",
                 "-of", "csv=p=0", path], text=True)
    fields = probe.stdout.strip().split(",")
    if probe.returncode != 0 or len(fields) != 3 or fields[2] not in ("yuv420p", "yuv420p10le"):
        return None, "ffprobe gives no 8- or 10-bit 4:2:0 format"
    pix_fmt = fields[2]
    if int(fields[0]) * int(fields[1]) > MAX_SAMPLES and name not in MULTI_SLICE_SOURCES:
        return None, "larger than %d samples" % MAX_SAMPLES
    reference = os.path.join(folder, name + ".yuv")
    if run(["ffmpeg", "-v", "error", "-y", "-i", path, "-fps_mode", "passthrough", "-f", "rawvideo", "-pix_fmt",
            pix_fmt, reference]).returncode != 0:
        return None, "ffmpeg refuses the base stream"
    ctu_map_path = os.path.join(folder, name + ".ctus")
    model_yuv = os.path.join(folder, name + ".model.yuv")
    pictures = os.path.join(folder, name + ".pics")
    os.makedirs(pictures, exist_ok=True)
    result = run([model, "--jobs", os.path.join(folder, name + ".jobs"), "--ctu-map", ctu_map_path, "--errors",
                  os.path.join(folder, name + ".errors"), "--pics", pictures, "-o", model_yuv, path])
    if result.returncode != 0:
        return None, "the model finds errors in the base stream"
    if open(model_yuv, "rb").read() != open(reference, "rb").read():
        return None, "the model's pictures differ from ffmpeg's"
    ctus = {}
    pictures = set()
    for line in open(ctu_map_path):
        word = line.split()
        poc = int(word[1], 16)
        if poc >= 1 << 31:
            poc -= 1 << 32
        offset, ts, rs, first, end = (int(v, 16) for v in word[2:])
        ctus.setdefault(offset, []).append((poc, ts, rs, first, end))
        pictures.add(poc)
    # header offsets of the base's NAL units, so the map can be found from a NAL unit
    for nal in (n for u in units for n in u):
        nal["base_offset"] = where[id(nal)][0]
    depth = 10 if pix_fmt == "yuv420p10le" else 8
    return Source(name, units, (int(fields[0]), int(fields[1]), depth), ctus, pictures), None


def ctu_of(source, nal, byte):
    """(poc, rs) of the CTU whose slice data holds the byte, the slice's first CTU before its data."""
    entries = source.ctus.get(nal.get("base_offset"), [])
    if not entries:
        return None
    relative = byte - nal["header"]
    hit = entries[0]
    for entry in entries:
        if entry[3] <= relative:
            hit = entry
    return hit[0], hit[2]


def first_ctu(source, nal):
    entries = source.ctus.get(nal.get("base_offset"), [])
    return (entries[0][0], entries[0][2]) if entries else None


class Stream:
    def __init__(self, kind, source, rng):
        self.kind = kind
        self.source = source
        self.rng = rng
        self.units = copy_units(source.units)
        if kind in ONE_UNIT_KINDS and rng.random() < 0.5:
            del self.units[1:]
        for unit_copy, unit in zip(self.units, source.units[:len(self.units)]):
            for nal_copy, nal in zip(unit_copy, unit):
                nal_copy["base_offset"] = nal["base_offset"]
        self.donor = None
        self.edit = ""
        self.targets = []
        self.job_limit = 0

    def nals(self, predicate=lambda u, k, n: True):
        return [(u, k) for u in range(len(self.units)) for k, n in enumerate(self.units[u]) if predicate(u, k, n)]

    def target(self, nal, ctu):
        self.targets.append({"nal": nal, "ctu": ctu})

    def next_vcl(self, u, k):
        for uu in range(u, len(self.units)):
            for kk in range(k + 1 if uu == u else 0, len(self.units[uu])):
                if is_vcl(nal_type(self.units[uu][kk])) and self.units[uu][kk].get("base_offset") is not None:
                    return self.units[uu][kk]
        return None


def coded_vcl(u, k, n):
    return is_vcl(nal_type(n))


def damage(stream, sources):
    rng = stream.rng
    src = stream.source
    kind = stream.kind

    if kind == "flip_data":
        choices = stream.nals(lambda u, k, n: coded_vcl(u, k, n) and src.ctus.get(n["base_offset"]))
        u, k = rng.choice(choices)
        nal = stream.units[u][k]
        entries = src.ctus[nal["base_offset"]]
        poc, ts, rs, first, end = rng.choice(entries)
        byte = nal["header"] + rng.randrange(first, max(end, first + 1))
        byte = min(byte, len(nal["bytes"]) - 1)
        bit = rng.randrange(8)
        nal["bytes"][byte] ^= 1 << bit
        stream.edit = "unit %d NAL %d byte %d bit %d" % (u, k, byte - nal["header"], bit)
        stream.target(nal, ctu_of(src, nal, byte))

    elif kind == "flip_slice_header":
        choices = stream.nals(lambda u, k, n: coded_vcl(u, k, n) and src.ctus.get(n["base_offset"]))
        u, k = rng.choice(choices)
        nal = stream.units[u][k]
        data_start = src.ctus[nal["base_offset"]][0][3]
        byte = nal["header"] + rng.randrange(0, max(data_start - 1, 1))
        bit = rng.randrange(8)
        nal["bytes"][byte] ^= 1 << bit
        stream.edit = "unit %d NAL %d header byte %d bit %d" % (u, k, byte - nal["header"], bit)
        stream.target(nal, first_ctu(src, nal))

    elif kind == "flip_param_set":
        weights = {VPS: 1, SPS: 2, PPS: 2}
        choices = stream.nals(lambda u, k, n: nal_type(n) in weights and stream.next_vcl(u, k))
        u, k = rng.choice([c for c in choices for _ in range(weights[nal_type(stream.units[c[0]][c[1]])])])
        nal = stream.units[u][k]
        byte = nal["header"] + rng.randrange(2, len(nal["bytes"]) - nal["header"])
        bit = rng.randrange(8)
        nal["bytes"][byte] ^= 1 << bit
        stream.edit = "unit %d NAL %d (type %d) byte %d bit %d" % (u, k, nal_type(nal), byte - nal["header"], bit)
        after = stream.next_vcl(u, k)
        stream.target(after, first_ctu(src, after))

    elif kind in ("truncate_unit", "truncate_stream"):
        choices = stream.nals(lambda u, k, n: coded_vcl(u, k, n) and src.ctus.get(n["base_offset"]))
        u, k = rng.choice(choices)
        nal = stream.units[u][k]
        cut = rng.randrange(nal["header"] + 3, len(nal["bytes"]))
        location = ctu_of(src, nal, cut)
        del nal["bytes"][cut:]
        del stream.units[u][k + 1:]
        if kind == "truncate_stream":
            del stream.units[u + 1:]
        stream.edit = "unit %d NAL %d cut at byte %d" % (u, k, cut - nal["header"])
        stream.target(nal, location)

    elif kind == "drop_nal":
        choices = stream.nals(lambda u, k, n: (nal_type(n) in (SPS, PPS) or coded_vcl(u, k, n)) and
                              stream.next_vcl(u, k))
        u, k = rng.choice(choices)
        after = stream.next_vcl(u, k)
        dropped = stream.units[u].pop(k)
        stream.edit = "unit %d NAL %d (type %d) dropped" % (u, k, nal_type(dropped))
        stream.target(after, first_ctu(src, after))

    elif kind == "duplicate_nal":
        choices = stream.nals(lambda u, k, n: coded_vcl(u, k, n) and src.ctus.get(n["base_offset"]))
        u, k = rng.choice(choices)
        nal = stream.units[u][k]
        copy = {"bytes": bytearray(nal["bytes"]), "header": nal["header"], "base_offset": nal["base_offset"]}
        stream.units[u].insert(k + 1, copy)
        stream.edit = "unit %d NAL %d repeated" % (u, k)
        stream.target(copy, first_ctu(src, nal))

    elif kind == "swap_param_set":
        choices = stream.nals(lambda u, k, n: nal_type(n) in (SPS, PPS) and stream.next_vcl(u, k))
        u, k = rng.choice(choices)
        nal = stream.units[u][k]
        donors = []
        for other in sources:
            for n in (n for unit in other.units for n in unit):
                if nal_type(n) == nal_type(nal) and n["bytes"][n["header"]:] != nal["bytes"][nal["header"]:]:
                    donors.append((other, n))
        other, n = rng.choice(donors)
        stream.units[u][k] = {"bytes": bytearray(n["bytes"]), "header": n["header"]}
        stream.donor = other.name
        stream.edit = "unit %d NAL %d (type %d) replaced by %s's" % (u, k, nal_type(nal), other.name)
        after = stream.next_vcl(u, k)
        stream.target(after, first_ctu(src, after))

    elif kind == "splice_param_set":
        if len(stream.units) < 2:
            return False
        u = rng.randrange(1, len(stream.units))
        other = rng.choice([s for s in sources if s is not src])
        sets = [{"bytes": bytearray(n["bytes"]), "header": n["header"]} for n in other.units[0]
                if nal_type(n) in (VPS, SPS, PPS)]
        stream.units[u][0:0] = sets
        stream.donor = other.name
        stream.edit = "parameter sets of %s put in front of unit %d" % (other.name, u)
        after = stream.next_vcl(u, len(sets) - 1)
        stream.target(after, first_ctu(src, after))

    elif kind == "splice_idr":
        if len(stream.units) < 2:
            return False
        u = rng.randrange(0, len(stream.units) - 1)
        same = [s for s in sources if s is not src and (s.width, s.height, s.depth) ==
                (src.width, src.height, src.depth)]
        other = rng.choice(same or [s for s in sources if s is not src])
        spliced = [{"bytes": bytearray(n["bytes"]), "header": n["header"]} for n in other.units[0]]
        stream.units.insert(u + 1, spliced)
        stream.donor = other.name
        stream.edit = "first access unit of %s spliced in after unit %d" % (other.name, u)
        after = stream.next_vcl(u + 2, -1)
        stream.target(after, first_ctu(src, after))

    elif kind == "job_limit":
        stream.job_limit = rng.randrange(4000, 20000)
        stream.edit = "JOB_LIMIT %d cycles" % stream.job_limit

    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--model", default="build/model/nv_model")
    parser.add_argument("--known", default="dv/known_issues")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.out, "base"), exist_ok=True)
    os.makedirs(os.path.join(args.out, "streams"), exist_ok=True)
    excluded = known_clips(args.known)
    # writer streams that break a rule on purpose are no clean sources, and leaving them out keeps the draw
    with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "writer", "with_records")) as f:
        deliberate = {"writer_" + profile for profile in f.read().split()}
    sources = []
    for name in sorted(f[:-5] for f in os.listdir(args.cases) if f.endswith(".hevc")):
        if name in deliberate:
            print("source %s left out: it breaks a rule on purpose (dv/writer/with_records)" % name)
            continue
        source, why = make_base(name, args.cases, args.out, args.model, excluded)
        if source:
            sources.append(source)
        else:
            print("source %s left out: %s" % (name, why))
    if len(sources) < 2:
        sys.exit("fewer than two usable source clips")

    # kinds in exact shares, shuffled once by the seed
    kinds = []
    for kind, share in MIX:
        kinds += [kind] * round(share * args.count / 1000)
    while len(kinds) < args.count:
        kinds.append(MIX[0][0])
    kinds = kinds[:args.count]
    random.Random(args.seed).shuffle(kinds)

    manifest = open(os.path.join(args.out, "manifest.jsonl"), "w")
    for index, kind in enumerate(kinds):
        rng = random.Random(args.seed * 1000003 + index)
        while True:
            stream = Stream(kind, rng.choice(sources), rng)
            if damage(stream, sources):
                break
        name = "d%04d_%s" % (index, kind)
        data, jobs, where = serialize(stream.units)
        path = os.path.join(args.out, "streams", name)
        open(path + ".hevc", "wb").write(data)
        open(path + ".jobs", "w").write("".join("%d %d\n" % j for j in jobs))
        targets = []
        for target in stream.targets:
            offset, job = where[id(target["nal"])]
            poc, ctu = target["ctu"] if target["ctu"] else (None, None)
            targets.append({"nal_offset": offset, "job": job, "poc": poc, "ctu": ctu})
        entry = {"name": name, "index": index, "seed": args.seed, "kind": kind, "source": stream.source.name,
                 "donor": stream.donor, "edit": stream.edit, "targets": targets, "jobs": len(jobs),
                 "job_limit": stream.job_limit, "width": stream.source.width, "height": stream.source.height,
                 "depth": stream.source.depth}
        manifest.write(json.dumps(entry) + "\n")
    manifest.close()
    print("%d streams from %d sources in %s" % (len(kinds), len(sources), args.out))


if __name__ == "__main__":
    main()
