#!/usr/bin/env python3
"""Runs damaged streams at the top level and scores them against the reference model and ffmpeg.

usage: campaign.py --out DIR [--seed N] [--count N] [--per-kind K] [--sims N] [--batch N] [--name NAME]
                   [--known KEY] [--score-only]
"""
import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
JOB_LIMIT = 400000
HANDLED_CYCLES = 20000
CLASSES = ["SYNTAX_RANGE", "CABAC_OFFSET", "END_OF_SLICE", "RBSP_LEFTOVER", "CTU_BITS", "TRUNCATED",
           "REF_MISSING", "PARAM_SET", "SLICE_ORDER", "UNSUPPORTED", "WATCHDOG", "BUS"]
SLICE_KINDS = ("flip_data", "flip_slice_header", "truncate_unit", "truncate_stream", "duplicate_nal")

COMPLETION = re.compile(r"\[(\d+)\] completion: tag (\w+) stream (\d+) status (\d+) damaged (\d+) poc (-?\d+) .*"
                        r"errors (\d+) concealed (\d+) cycles (\d+)")
RECORD = re.compile(r"\[(\d+)\] error record: class (\w+) stream (\d+) tag (\w+) poc (-?\d+) slice (\d+) ctu (\d+) "
                    r"nal (\d+) bit (\d+) detail (\d+) source (\d+)")
OUTPUT = re.compile(r"output (\S+) picture (\d+) POC (-?\d+) tag (\w+): (.*)")
BEGIN = re.compile(r"campaign stream (\S+) begins at cycle (\d+), JOB_LIMIT (\d+), first tag (\w+)")
END = re.compile(r"campaign stream (\S+) ends at cycle (\d+): ERR_DROPPED (\d+), (\d+) testbench errors")
WRITE_ONCE = re.compile(r"never written|written more than once")
OUTSIDE = re.compile(r"outside every buffer")


def run(command, **kwargs):
    return subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, **kwargs)


def signed(value):
    value = int(value, 16)
    return value - (1 << 32) if value >= 1 << 31 else value


def nal_headers(data):
    headers = []
    i = 0
    while i + 2 < len(data):
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            headers.append(i + 3)
            i += 3
        else:
            i += 1
    return headers


def nal_at(headers, offset):
    """Header offset of the NAL unit that holds a byte offset."""
    best = None
    for h in headers:
        if h - 3 <= offset:
            best = h
    return best


def read_jobs(path):
    return [tuple(int(v) for v in line.split()) for line in open(path) if line.strip()]


def frame_bytes(width, height, depth):
    return (width * height + 2 * ((width + 1) // 2) * ((height + 1) // 2)) * (2 if depth > 8 else 1)


def prepare(entry, out, model, top_ref):
    """Model decode of one damaged stream, and its geometry file for the testbench."""
    name = entry["name"]
    stream = os.path.join(out, "streams", name + ".hevc")
    folder = os.path.join(out, "model", name)
    os.makedirs(folder, exist_ok=True)
    info = open(os.path.join(top_ref, entry["source"] + ".info")).read().split()
    width, height, depth = int(info[0]), int(info[1]), int(info[2])
    # the job's buffers as the testbench sizes them (from the coded size), for a model that knows them
    largest = []
    usage = run([model]).stderr.decode(errors="replace")
    buffer_width, buffer_height = -(-int(info[4]) // 64) * 64, -(-int(info[5]) // 64) * 64
    if "--largest" in usage:
        largest = ["--largest", str(buffer_width), str(buffer_height)]
    if "--pitch" in usage:
        largest += ["--pitch", str(-(-buffer_width * (2 if depth > 8 else 1) // 64) * 64)]
    result = run([model, "--jobs", os.path.join(out, "streams", name + ".jobs"), "--errors",
                  os.path.join(folder, "errors.txt"), "--pictures", os.path.join(folder, "pictures.txt"), "-o",
                  os.path.join(folder, "out.yuv")] + largest + [stream])
    if result.returncode > 1:
        return "the model fails: " + result.stderr.decode(errors="replace")[-200:]
    size = os.path.getsize(os.path.join(folder, "out.yuv"))
    os.makedirs(os.path.join(out, "ref"), exist_ok=True)
    with open(os.path.join(folder, "out.yuv"), "rb") as source, open(os.path.join(out, "ref", name + ".yuv"),
                                                                      "wb") as target:
        target.write(source.read())
    open(os.path.join(out, "ref", name + ".info"), "w").write(
        "%d %d %d %d %s %s\n" % (width, height, depth, size // frame_bytes(width, height, depth), info[4], info[5]))
    return None


def simulate(batch, names, limits, out):
    folder = os.path.join(out, "sim", "batch%03d" % batch)
    os.makedirs(os.path.join(folder, "out"), exist_ok=True)
    listing = os.path.join(folder, "list.txt")
    open(listing, "w").write("".join("%s %d\n" % (n, limits[n]) for n in names))
    sim = os.environ.get("SIM")
    sim_args = os.environ.get("SIM_ARGS")
    if not sim or not sim_args:
        return folder, 2, "SIM or SIM_ARGS is not set"
    options = run([sim_args, "seed=%d" % (batch + 1)], text=True).stdout.split()
    command = sim.split() + ["-F", os.path.join(ROOT, "dv/top/tb.f"), "--top", "tb_nv_vdec"] + options + [
        "+test=campaign", "+list=" + listing, "+cases=" + os.path.join(out, "streams"),
        "+refs=" + os.path.join(out, "ref"), "+model=" + os.path.join(out, "model"), "+refs_model",
        "+out=" + os.path.join(folder, "out"), "+max_cycles=4000000000"]
    with open(os.path.join(folder, "sim.log"), "w") as log:
        rc = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT).returncode
    return folder, rc, None


def parse_log(path):
    streams = {}
    current = None
    for line in open(path, errors="replace"):
        m = BEGIN.search(line)
        if m:
            current = {"name": m.group(1), "limit": int(m.group(3)), "first_tag": int(m.group(4), 16),
                       "completions": [], "records": [], "outputs": [], "write_once": 0, "outside": 0,
                       "ended": False, "tb_errors": None, "dropped": 0}
            streams[current["name"]] = current
            continue
        if current is None:
            continue
        m = COMPLETION.search(line)
        if m:
            current["completions"].append({"cycle": int(m.group(1)), "tag": int(m.group(2), 16),
                                           "status": int(m.group(4)), "damaged": int(m.group(5)),
                                           "poc": int(m.group(6)), "errors": int(m.group(7)),
                                           "concealed": int(m.group(8)), "cycles": int(m.group(9))})
            continue
        m = RECORD.search(line)
        if m:
            current["records"].append({"cycle": int(m.group(1)), "class": m.group(2), "tag": int(m.group(4), 16),
                                       "poc": int(m.group(5)), "slice": int(m.group(6)), "ctu": int(m.group(7)),
                                       "nal": int(m.group(8)), "bit": int(m.group(9)), "source": int(m.group(11))})
            continue
        m = OUTPUT.search(line)
        if m:
            current["outputs"].append({"index": int(m.group(2)), "poc": int(m.group(3)), "tag": int(m.group(4), 16),
                                       "result": m.group(5).strip()})
            continue
        if WRITE_ONCE.search(line):
            current["write_once"] += 1
        if OUTSIDE.search(line):
            current["outside"] += 1
        m = END.search(line)
        if m and m.group(1) == current["name"]:
            current["ended"] = True
            current["dropped"] = int(m.group(3))
            current["tb_errors"] = int(m.group(4))
            current = None
    return streams


def model_records(out, name):
    records = []
    for line in open(os.path.join(out, "model", name, "errors.txt")):
        word = line.split()
        if len(word) >= 8 and word[0] == "err":
            records.append({"class": CLASSES[int(word[1], 16)], "slice": int(word[3], 16), "ctu": int(word[4], 16),
                            "nal": int(word[5], 16), "bit": int(word[6], 16), "poc": signed(word[7])})
    return records


def model_pictures(out, name):
    pictures = []
    for line in open(os.path.join(out, "model", name, "pictures.txt")):
        word = line.split()
        if len(word) >= 6 and word[0] == "pic":
            pictures.append({"poc": signed(word[2]), "damaged": int(word[3], 16), "concealed": int(word[4], 16)})
    return pictures


class Score:
    def __init__(self, model, top_ref):
        self.count = {}
        self.kinds = {}
        self.misses = []
        self.model = model
        self.top_ref = top_ref
        self.clips = {}

    def kind(self, kind, column, passed):
        row = self.kinds.setdefault(kind, {})
        hit, total = row.get(column, (0, 0))
        row[column] = (hit + (1 if passed else 0), total + 1)

    def add(self, figure, passed):
        hit, total = self.count.get(figure, (0, 0))
        self.count[figure] = (hit + (1 if passed else 0), total + 1)

    def miss(self, entry, picture, slice_, why):
        self.misses.append("%s seed %d %s (%s) picture %s slice %s: %s" % (
            entry["name"], entry["seed"], entry["kind"], entry["edit"], picture, slice_, why))


def score_stream(entry, log, out, score):
    name = entry["name"]
    data = open(os.path.join(out, "streams", name + ".hevc"), "rb").read()
    jobs = read_jobs(os.path.join(out, "streams", name + ".jobs"))
    headers = nal_headers(data)
    if log is None or not log["ended"]:
        score.add("streams run to their end", False)
        score.miss(entry, "-", "-", "the simulation did not finish this stream")
        return
    score.add("streams run to their end", True)
    tag_job = {log["first_tag"] + j: j for j in range(len(jobs))}
    completions = log["completions"]
    by_tag = {c["tag"]: c for c in completions}
    limit = log["limit"]

    # jobs completed, each within JOB_LIMIT plus the handling time
    for j in range(len(jobs)):
        c = by_tag.get(log["first_tag"] + j)
        ok = c is not None and c["cycles"] <= limit + HANDLED_CYCLES
        score.add("jobs completed within their bound", ok)
        if not ok:
            score.miss(entry, "job %d" % j, "-", "no completion" if c is None else
                       "completed after %d cycles, JOB_LIMIT %d" % (c["cycles"], limit))

    # watchdog expiries
    for r in log["records"]:
        if r["class"] != "WATCHDOG":
            continue
        c = by_tag.get(r["tag"])
        if r["source"] == 12 and c is not None:
            late = c["cycles"] - limit
        elif c is not None:
            late = c["cycle"] - r["cycle"]
        else:
            late = None
        ok = late is not None and late <= HANDLED_CYCLES
        score.add("watchdog expiries handled within 20,000 cycles", ok)
        if not ok:
            score.miss(entry, r["poc"], r["slice"], "watchdog expiry (source %d) not handled within %d cycles (%s)" % (
                r["source"], HANDLED_CYCLES, late))

    # error counts and window checks
    for c in completions:
        seen = sum(1 for r in log["records"] if r["tag"] == c["tag"])
        ok = seen == c["errors"] or log["dropped"] != 0
        score.add("completions counting their error records", ok)
        if not ok:
            score.miss(entry, c["poc"], "-", "completion counts %d errors, %d records" % (c["errors"], seen))
    decoded = [c for c in completions if c["status"] == 0]
    for _ in decoded:
        score.add("pictures with every CTU written exactly once", True)
    if log["write_once"]:
        score.count["pictures with every CTU written exactly once"] = (
            score.count["pictures with every CTU written exactly once"][0] - log["write_once"],
            score.count["pictures with every CTU written exactly once"][1])
        score.miss(entry, "-", "-", "%d pictures not written exactly once" % log["write_once"])
    score.add("streams with no write outside the job's buffers", log["outside"] == 0)
    if log["outside"]:
        score.miss(entry, "-", "-", "%d writes outside the job's buffers" % log["outside"])

    # every output picture against the model's, damaged ones included; no target, listed for tracing
    for o in log["outputs"]:
        if o["result"].startswith("matches") or o["result"].startswith("differs"):
            same = o["result"].startswith("matches")
            score.add("output pictures equal to the model's", same)
            if not same:
                score.miss(entry, o["poc"], "-", "output picture %d differs from the model's (no target)" % o["index"])

    if entry["kind"] == "job_limit":
        return

    # concealment and damage marking against the model, picture by picture in decode order
    pictures = model_pictures(out, name)
    for k, c in enumerate(decoded):
        if k >= len(pictures):
            score.add("pictures concealed and marked as the model does", False)
            score.miss(entry, c["poc"], "-", "decoded picture %d, the model decodes %d" % (k, len(pictures)))
            continue
        p = pictures[k]
        ok = (c["poc"], c["damaged"], c["concealed"]) == (p["poc"], p["damaged"], p["concealed"])
        score.add("pictures concealed and marked as the model does", ok)
        if not ok:
            score.miss(entry, c["poc"], "-", "POC %d damaged %d concealed %d, the model %d %d %d" % (
                c["poc"], c["damaged"], c["concealed"], p["poc"], p["damaged"], p["concealed"]))
    if len(decoded) < len(pictures):
        score.add("pictures concealed and marked as the model does", False)
        score.miss(entry, "-", "-", "%d pictures decoded, the model decodes %d" % (len(decoded), len(pictures)))

    # damaged slices: flagged, located, and the first record against the model's
    model = model_records(out, name)
    for target in entry["targets"]:
        job = target["job"]
        if job >= len(jobs):
            continue
        slice_kind = entry["kind"] in SLICE_KINDS

        def located(nal_offset):
            nal = nal_at(headers, nal_offset)
            if nal is None:
                return False
            if slice_kind:
                return nal == target["nal_offset"]
            return jobs[job][0] <= nal <= target["nal_offset"]

        design = [r for r in log["records"] if tag_job.get(r["tag"]) == job and located(jobs[job][0] + r["nal"])]
        expected = [r for r in model if jobs[job][0] <= r["nal"] < jobs[job][1] and located(r["nal"])]
        picture = target["poc"]
        score.add("damaged slices flagged", bool(design))
        score.add("damaged slices flagged by the model", bool(expected))
        score.kind(entry["kind"], "flagged", bool(design))
        score.kind(entry["kind"], "model", bool(expected))
        if not design:
            why = "no record for the damaged slice"
            why += "; the model raises %s" % expected[0]["class"] if expected else "; the model raises none either"
            score.miss(entry, picture, target["nal_offset"], why)
            continue
        first = design[0]
        if target["ctu"] is None:
            score.add("flagged slices with the first record within 2 CTUs", False)
            score.miss(entry, picture, target["nal_offset"], "first damaged CTU unknown")
        else:
            near = abs(first["ctu"] - target["ctu"]) <= 2
            score.add("flagged slices with the first record within 2 CTUs", near)
            score.kind(entry["kind"], "near", near)
            if not near:
                score.miss(entry, picture, target["nal_offset"], "first record %s at CTU %d, damage starts at CTU %d"
                           % (first["class"], first["ctu"], target["ctu"]))
        if expected:
            e = expected[0]
            same = (first["class"], first["poc"], first["slice"], first["ctu"], jobs[job][0] + first["nal"],
                    first["bit"]) == (e["class"], e["poc"], e["slice"], e["ctu"], e["nal"], e["bit"])
            score.add("first records equal to the model's (class, POC, slice, CTU, NAL, bit)", same)
            if not same:
                score.miss(entry, picture, target["nal_offset"], "first record %s POC %d slice %d CTU %d NAL %d bit %d, "
                           "the model %s POC %d slice %d CTU %d NAL %d bit %d" % (
                               first["class"], first["poc"], first["slice"], first["ctu"], jobs[job][0] + first["nal"],
                               first["bit"], e["class"], e["poc"], e["slice"], e["ctu"], e["nal"], e["bit"]))

    # recovery against the campaign's own record of what it damaged
    compare_outputs(entry, log, out, jobs, data, by_tag, pictures, score, score.clips)


VPS, SPS, PPS = 32, 33, 34
IDR_BLA = range(16, 21)


def nal_units(data):
    """(type, bytes from the NAL unit header to the next start code) of every NAL unit."""
    headers = nal_headers(data)
    units = []
    for k, h in enumerate(headers):
        end = headers[k + 1] - 3 if k + 1 < len(headers) else len(data)
        body = data[h:end].rstrip(b"\0")
        if body:
            units.append(((body[0] >> 1) & 0x3F, body))
    return units


class Clip:
    """A base stream's access units, the parameter sets each carries, and the model's reference lists."""

    def __init__(self, out, name, model, top_ref):
        base = os.path.join(out, "base", name)
        info = open(os.path.join(top_ref, name + ".info")).read().split()
        self.width, self.height, self.depth = int(info[0]), int(info[1]), int(info[2])
        data = open(base + ".hevc", "rb").read()
        self.units = [data[first:last] for first, last in read_jobs(base + ".jobs")]
        self.sets = [[body for t, body in nal_units(u) if t in (VPS, SPS, PPS)] for u in self.units]
        self.first_vcl = [next((t for t, _ in nal_units(u) if t < 32), None) for u in self.units]
        folder = base + ".pics"
        self.pictures = sorted(os.listdir(folder)) if os.path.isdir(folder) else []
        self.folder = folder
        slices = base + ".slices"
        if not os.path.exists(slices):
            result = run([model, "--slices", slices, "-o", os.devnull, base + ".hevc"])
            if result.returncode != 0:
                raise RuntimeError("the model fails on the base stream %s" % name)
        refs = {}
        current = None
        for line in open(slices):
            word = line.split()
            if word[0] == "pic":
                current = refs.setdefault(signed(word[1]), set())
            elif word[0] == "slice" and current is not None:
                for lst in range(2):
                    for i in range(int(word[21 + lst], 16)):
                        current.add(signed(word[24 + 32 * lst + 2 * (15 - i)]))
        # the picture of each access unit from the model's CTU map; a skipped RASL unit has none
        jobs = read_jobs(base + ".jobs")
        self.poc = [None] * len(jobs)
        for line in open(base + ".ctus"):
            word = line.split()
            offset = int(word[2], 16)
            for a, (first, last) in enumerate(jobs):
                if first <= offset < last:
                    self.poc[a] = signed(word[1])
        self.refs = [refs.get(poc, set()) for poc in self.poc]

    def picture(self, unit):
        """ffmpeg's picture of an access unit (the model's, equal to ffmpeg's on every base stream)."""
        prefix = "pic_%04d_" % sum(1 for poc in self.poc[:unit] if poc is not None)
        for name in self.pictures:
            if name.startswith(prefix):
                return open(os.path.join(self.folder, name), "rb").read()
        return None


def ground_truth(entry, out, jobs, data, clips):
    """Per job of a damaged stream: the clean access unit it comes from, and whether it must decode clean.

    A job is clean when its bytes are those of its clean access unit, the parameter sets received since the last
    first access unit of a clip are those the clean stream gives, and every picture of its reference lists (from
    the model's dump of the clean stream) is a clean job decoded since the last IDR or BLA picture. A spliced
    picture larger than the job's buffers cannot be decoded and is not clean."""
    source = clips[entry["source"]]
    origins = [(entry["source"], a) for a in range(len(source.units))]
    if entry["kind"] == "splice_idr":
        after = int(re.search(r"after unit (\d+)", entry["edit"]).group(1))
        origins.insert(after + 1, (entry["donor"], 0))
    truth = []
    received, available = [], {}
    for j, (first, last) in enumerate(jobs):
        if j >= len(origins):
            truth.append({"origin": None, "clean": False, "why": "no clean access unit"})
            continue
        name, a = origins[j]
        clip = clips[name]
        unit = data[first:last]
        if a == 0:
            received = []
        received += [body for t, body in nal_units(unit) if t in (VPS, SPS, PPS)]
        if a == 0 or clip.first_vcl[a] in IDR_BLA:
            available = {}
        why = []
        if unit != clip.units[a]:
            why.append("access unit changed")
        if received != [body for sets in clip.sets[:a + 1] for body in sets]:
            why.append("parameter sets changed")
        # the testbench sizes the job's buffers for the stream's own clip, and a larger picture is refused
        buffer_width = -(-entry["width"] // 64) * 64
        if clip.width > buffer_width or clip.height > -(-entry["height"] // 64) * 64:
            why.append("larger than the job's buffers")
        elif clip.width * (2 if clip.depth > 8 else 1) > -(-buffer_width * (2 if entry["depth"] > 8 else 1) // 64) * 64:
            why.append("rows beyond the job's pitch")
        lost = sorted(p for p in clip.refs[a] if not available.get((name, p)))
        if lost:
            why.append("references POC %s" % ",".join(str(p) for p in lost))
        available[(name, clip.poc[a])] = not why
        truth.append({"origin": (name, a), "clean": not why, "why": "; ".join(why)})
    return truth


def top_left(frame, width, height, inner_width, inner_height, depth):
    """The top-left inner_width x inner_height picture of a frame written at width x height."""
    step = 2 if depth > 8 else 1
    planes = [(width, height, inner_width, inner_height)] + [((width + 1) // 2, (height + 1) // 2,
                                                             (inner_width + 1) // 2, (inner_height + 1) // 2)] * 2
    picture = b""
    start = 0
    for outer_w, outer_h, inner_w, inner_h in planes:
        for y in range(inner_h):
            row = start + y * outer_w * step
            picture += frame[row:row + inner_w * step]
        start += outer_w * outer_h * step
    return picture


def compare_outputs(entry, log, out, jobs, data, by_tag, pictures, score, clips):
    """Recovery: every clean job's picture equal to ffmpeg's picture of the clean stream, and not marked damaged."""
    name = entry["name"]
    for clip in (entry["source"], entry["donor"]):
        if clip and clip not in clips:
            clips[clip] = Clip(out, clip, score.model, score.top_ref)
    truth = ground_truth(entry, out, jobs, data, clips)
    size = frame_bytes(entry["width"], entry["height"], entry["depth"])
    design_yuv = os.path.join(out, "sim", log["batch"], "out", name + ".yuv")
    design = open(design_yuv, "rb").read() if os.path.exists(design_yuv) else b""
    decoded_tags = [c["tag"] for c in log["completions"] if c["status"] == 0]
    shown = {}
    for o in log["outputs"]:
        shown.setdefault(o["tag"], o)
    for j, t in enumerate(truth):
        if not t["clean"]:
            continue
        clip_name, a = t["origin"]
        if clips[clip_name].poc[a] is None:
            continue
        reference = clips[clip_name].picture(a)
        if reference is None:
            continue
        tag = log["first_tag"] + j
        c = by_tag.get(tag)
        o = shown.get(tag)
        poc = clips[clip_name].poc[a]
        if o is None:
            ok = False
            why = "no output picture" if c is None or c["status"] == 0 else "job refused (status %d)" % c["status"]
        else:
            seen = design[o["index"] * size:(o["index"] + 1) * size]
            clip = clips[clip_name]
            if (clip.width, clip.height, clip.depth) != (entry["width"], entry["height"], entry["depth"]):
                if clip.depth != entry["depth"] or clip.width > entry["width"] or clip.height > entry["height"]:
                    score.add("clean pictures of another format, not compared", True)
                    continue
                seen = top_left(seen, entry["width"], entry["height"], clip.width, clip.height, clip.depth)
            ok = seen == reference
            why = "picture missing from the output file" if not seen else "differs from ffmpeg's picture"
        score.add("clean pictures equal to ffmpeg's", ok)
        score.kind(entry["kind"], "recovered", ok)
        if not ok:
            score.miss(entry, poc, "-", "clean picture (job %d): %s" % (j, why))
        if c is not None and c["status"] == 0:
            score.add("clean pictures not marked damaged", not c["damaged"])
            if c["damaged"]:
                score.miss(entry, poc, "-", "clean picture (job %d) marked damaged, %d CTUs concealed" % (
                    j, c["concealed"]))
            k = decoded_tags.index(tag)
            if k < len(pictures) and pictures[k]["poc"] == c["poc"]:
                score.add("clean pictures the model does not mark damaged", not pictures[k]["damaged"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--out", required=True)
    parser.add_argument("--per-kind", type=int, default=0)
    parser.add_argument("--sims", type=int, default=4)
    parser.add_argument("--batch", type=int, default=10)
    parser.add_argument("--name", default="campaign")
    parser.add_argument("--model", default=os.path.join(ROOT, "build/model/nv_model"))
    parser.add_argument("--top-ref", default=os.path.join(ROOT, "build/top/ref"))
    parser.add_argument("--known", default="")
    parser.add_argument("--score-only", action="store_true", help="score the logs of an earlier run again")
    parser.add_argument("--resume", action="store_true", help="run the batches that an earlier run left unfinished")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    start = time.time()

    if args.score_only:
        rescore(args, out, start)
        return
    if args.resume:
        resume(args, out, start)
        return
    generated = run([sys.executable, os.path.join(ROOT, "dv/damage/generate.py"), "--seed", str(args.seed),
                     "--count", str(args.count), "--out", out, "--cases", os.path.join(ROOT, "dv/tests/cases"),
                     "--model", args.model, "--known", os.path.join(ROOT, "dv/known_issues")], text=True)
    if generated.returncode != 0:
        sys.exit("generate.py failed:\n" + generated.stdout + generated.stderr)
    entries = [json.loads(line) for line in open(os.path.join(out, "manifest.jsonl"))]
    if args.per_kind:
        chosen = []
        for kind in dict.fromkeys(e["kind"] for e in sorted(entries, key=lambda e: e["index"])):
            chosen += [e for e in entries if e["kind"] == kind][:args.per_kind]
        entries = sorted(chosen, key=lambda e: e["index"])

    score = Score(args.model, args.top_ref)
    usable = []
    prepared = []
    for entry in entries:
        problem = prepare(entry, out, args.model, args.top_ref)
        if problem:
            score.add("streams run to their end", False)
            score.miss(entry, "-", "-", problem)
        else:
            usable.append(entry)
    open(os.path.join(out, args.name + ".streams"), "w").write("".join(e["name"] + "\n" for e in usable))

    limits = {e["name"]: e["job_limit"] or JOB_LIMIT for e in usable}
    batches = [[e["name"] for e in usable[i:i + args.batch]] for i in range(0, len(usable), args.batch)]
    with ThreadPoolExecutor(max_workers=args.sims) as pool:
        results = list(pool.map(lambda b: simulate(b[0], b[1], limits, out), enumerate(batches)))
    logs = {}
    for folder, rc, problem in results:
        if problem:
            sys.exit(problem)
        for stream_name, log in parse_log(os.path.join(folder, "sim.log")).items():
            log["batch"] = os.path.basename(folder)
            logs[stream_name] = log
    report(args, out, score, usable, logs, entries, len(batches), time.time() - start)


def resume(args, out, start):
    entries = {e["name"]: e for e in (json.loads(line) for line in open(os.path.join(out, "manifest.jsonl")))}
    usable = [entries[n.strip()] for n in open(os.path.join(out, args.name + ".streams")) if n.strip()]
    limits = {e["name"]: e["job_limit"] or JOB_LIMIT for e in usable}
    batches = [[e["name"] for e in usable[i:i + args.batch]] for i in range(0, len(usable), args.batch)]
    todo = []
    for number, names in enumerate(batches):
        log = os.path.join(out, "sim", "batch%03d" % number, "sim.log")
        ended = parse_log(log) if os.path.exists(log) else {}
        if not all(ended.get(n, {}).get("ended") for n in names):
            todo.append((number, names))
    print("resuming %d of %d batches" % (len(todo), len(batches)), flush=True)
    with ThreadPoolExecutor(max_workers=args.sims) as pool:
        list(pool.map(lambda b: simulate(b[0], b[1], limits, out), todo))
    rescore(args, out, start)


def rescore(args, out, start):
    entries = {e["name"]: e for e in (json.loads(line) for line in open(os.path.join(out, "manifest.jsonl")))}
    usable = [entries[n.strip()] for n in open(os.path.join(out, args.name + ".streams")) if n.strip()]
    logs = {}
    folders = sorted(os.listdir(os.path.join(out, "sim")))
    for folder in folders:
        for stream_name, log in parse_log(os.path.join(out, "sim", folder, "sim.log")).items():
            log["batch"] = folder
            logs[stream_name] = log
    report(args, out, Score(args.model, args.top_ref), usable, logs, usable, len(folders), time.time() - start)


def report(args, out, score, usable, logs, entries, batches, elapsed):
    for entry in usable:
        score_stream(entry, logs.get(entry["name"]), out, score)

    targets = {
        "damaged slices flagged": 0.95,
        "flagged slices with the first record within 2 CTUs": 0.90,
        "watchdog expiries handled within 20,000 cycles": 1.0,
        "pictures with every CTU written exactly once": 1.0,
        "jobs completed within their bound": 1.0,
        "pictures concealed and marked as the model does": 1.0,
        "clean pictures equal to ffmpeg's": 1.0,
        "clean pictures not marked damaged": 1.0,
        "streams with no write outside the job's buffers": 1.0,
        "streams run to their end": 1.0,
    }
    lines = ["damage campaign %s: seed %d, %d streams, %d simulations of %d streams, %d at a time, %.0f s" % (
        args.name, args.seed, len(entries), batches, args.batch, args.sims, elapsed)]
    missed = {}
    for figure, (hit, total) in sorted(score.count.items()):
        ratio = hit / total if total else 0.0
        target = targets.get(figure)
        if target is None:
            lines.append("FIGURE %-72s %5.1f %% (%d of %d), no target" % (figure, 100 * ratio, hit, total))
            continue
        met = total > 0 and ratio >= target
        if not met:
            missed[figure] = round(100 * ratio, 1)
        lines.append("FIGURE %-72s %5.1f %% (%d of %d) target at least %.0f %%: %s" % (
            figure, 100 * ratio, hit, total, 100 * target, "MET" if met else "MISSED"))
    # a run without a watchdog expiry has nothing to time, any other target must be measured
    for figure in targets:
        if figure in score.count:
            continue
        if figure == "watchdog expiries handled within 20,000 cycles":
            lines.append("FIGURE watchdog expiries handled within 20,000 cycles: no expiry seen")
        else:
            missed[figure] = None
            lines.append("FIGURE %-72s not measured: MISSED" % figure)
    lines.append("per kind: damaged slices flagged, flagged by the model, first record within 2 CTUs, clean pictures "
                 "equal to ffmpeg's")
    for kind, row in sorted(score.kinds.items()):
        cells = []
        for column in ("flagged", "model", "near", "recovered"):
            hit, total = row.get(column, (0, 0))
            cells.append("%d of %d" % (hit, total))
        lines.append("  %-18s %-12s %-12s %-12s %s" % (kind, cells[0], cells[1], cells[2], cells[3]))
    lines.append("misses (%d):" % len(score.misses))
    lines += ["  " + m for m in score.misses]
    report = "\n".join(lines) + "\n"
    open(os.path.join(out, args.name + ".txt"), "w").write(report)
    print(report, end="")
    # a simulation that stopped before the end of its streams is a run that could not be scored, listed or not
    unfinished = score.count.get("streams run to their end", (0, 0))
    if unfinished[0] != unfinished[1]:
        sys.exit("%d streams were not run to their end" % (unfinished[1] - unfinished[0]))
    if args.known:
        problems = check_waiver(args.known, missed, targets, os.path.join(ROOT, "dv/known_issues"))
        if problems:
            sys.exit("\n".join(problems))
        for figure in sorted(missed):
            print("KNOWN %s: %s %.1f %%, listed in dv/known_issues" % (args.known, figure, missed[figure]))
        return
    if missed:
        sys.exit("%d targets missed: %s" % (len(missed), ", ".join(sorted(missed))))


WAIVED = re.compile(r"\{([^{}]*)\}")
WAIVED_FIGURE = re.compile(r"^\s*([a-z0-9 ,']+?)\s*:\s*(\d+(?:\.\d)?)\s*%\s*$")


def check_waiver(key, missed, targets, path):
    """Problems with the known-issues lines of key against the missed targets.

    Each line names the figures it waives as {figure: value %}, by the name the campaign prints and with the value
    measured when it was listed. A missed figure that no line names, a group that does not parse or names no
    target, a named figure that is now met and one that measures below its listed value are each a problem."""
    problems = []
    waived = {}
    lines = [line.rstrip("\n") for line in open(path) if line.startswith(key + " ")]
    for line in lines:
        groups = WAIVED.findall(line)
        if not groups:
            problems.append("%s: the line names no figure as {figure: value %%}" % key)
        for group in groups:
            m = WAIVED_FIGURE.match(group)
            if not m or m.group(1) not in targets:
                problems.append("%s: {%s} does not name a figure with a target as {figure: value %%}" % (key, group))
                continue
            waived[m.group(1)] = float(m.group(2))
    for figure in sorted(missed):
        value = missed[figure]
        if figure not in waived:
            problems.append("%s: %s missed (%s), not listed in dv/known_issues" % (
                key, figure, "not measured" if value is None else "%.1f %%" % value))
        elif value is None:
            problems.append("%s: %s listed at %.1f %%, not measured in this run" % (key, figure, waived[figure]))
        elif value < waived[figure]:
            problems.append("%s: %s %.1f %%, below the %.1f %% that dv/known_issues lists" % (
                key, figure, value, waived[figure]))
        elif value > waived[figure]:
            print("NOTE %s: %s %.1f %%, above the %.1f %% that dv/known_issues lists" % (
                key, figure, value, waived[figure]))
    for figure in sorted(set(waived) - set(missed)):
        problems.append("%s: %s is met, so its line in dv/known_issues must be taken off" % (key, figure))
    return problems


if __name__ == "__main__":
    main()
