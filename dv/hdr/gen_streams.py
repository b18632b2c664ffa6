#!/usr/bin/env python3
"""Directed header streams for the nv_hdr testbench.

Writes Annex B streams whose parameter sets and slice headers exercise the parameter-set store and the
rules of the interface specification that clean encoder output never reaches. Slice data after the
header is filler: nv_hdr hands it over untouched. For each stream NAME it writes NAME.hevc (the stream
the testbench plays), NAME.ref.hevc (the same stream before any damage, which ffmpeg traces for the
expected values) and NAME.adj (what the damage changes in those expectations). Usage:
  gen_streams.py OUTDIR
.adj lines:
  drop PIC           the PIC-th picture of the trace (from 0) is not decoded
  err CLASS [BIT [SLICE CTU [NAL [DETAIL]]]]   an error record of class CLASS is expected, in this order, at RBSP
                     bit BIT, with slice segment address SLICE and CTU address CTU, at the byte offset of the
                     NAL-th NAL unit of the played stream (from 0) and with detail DETAIL, when given
  endaddr SLICE ADDR the SLICE-th slice segment sent (from 0) ends at ADDR in tile scan, where the look-ahead
                     shows a segment that the reference stream leaves out
  status JOB STATUS  pic_info status of job JOB (0 decoded, 1 no picture, 2 skipped)
  conceal JOB POC REF_POC   job JOB sends a whole concealed picture with POC, copied from REF_POC
  max_width JOB W    the job's buffers hold pictures up to W samples wide
  nowrite_sps ID     no write reaches the slot of SPS ID
  listpoc POC LIST IDX VALUE   in the picture of POC, the list entry refers to the picture of POC VALUE
  greypoc POC LIST IDX VALUE LT   in the picture of POC, the list entry is grey and stands for a picture of POC
                     VALUE, long-term when LT is 1
  absent POC         the picture of POC is missing from the played stream, so an RPS entry that names it damages
                     the picture whose lists use it
  unstored JOB       job JOB finds no free DPB slot: its picture is not stored and pic_info says so
"""
import os
import random
import sys

ERR_SYNTAX_RANGE = 0
ERR_RBSP_LEFTOVER = 3
ERR_TRUNCATED = 5
ERR_REF_MISSING = 6
ERR_PARAM_SET = 7
ERR_SLICE_ORDER = 8
ERR_UNSUPPORTED = 9

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'tests', 'cases')


class Bits:
    """Each call of u, ue or se writes one syntax element, whose first bit is kept in starts."""
    def __init__(self):
        self.bits = []
        self.starts = []
        self.inner = False

    def u(self, n, v):
        if not self.inner:
            self.starts.append(len(self.bits))
        for i in range(n - 1, -1, -1):
            self.bits.append((v >> i) & 1)

    def ue(self, v):
        self.starts.append(len(self.bits))
        self.inner = True
        v += 1
        n = v.bit_length()
        self.u(n - 1, 0)
        self.u(n, v)
        self.inner = False

    def se(self, v):
        self.ue(2 * v - 1 if v > 0 else -2 * v)

    def trailing(self):
        self.bits.append(1)
        while len(self.bits) % 8:
            self.bits.append(0)

    def align(self):
        self.bits.append(1)
        while len(self.bits) % 8:
            self.bits.append(0)

    def extension(self, ext, flags='', data_flags=''):
        """The extension flag, the flags the parser reads, and what follows: 'data' gives data_flags and some
        extension data with the trailing bits, 'last' leaves the last flag read the last 1 bit of the unit.
        Returns the bit after the flags read, counting the NAL unit header."""
        self.u(1, 1)
        for b in flags:
            self.u(1, int(b))
        after = 16 + len(self.bits)
        if ext == 'data':
            for b in data_flags + '10110010111000101':
                self.u(1, int(b))
            self.trailing()
        else:
            while len(self.bits) % 8:
                self.bits.append(0)
        return after

    def data(self):
        out = bytearray()
        for i in range(0, len(self.bits), 8):
            byte = 0
            for b in self.bits[i:i + 8]:
                byte = (byte << 1) | b
            out.append(byte)
        return bytes(out)


def nal(nal_type, payload, tid=0):
    rbsp = bytes([(nal_type << 1) & 0x7e, tid + 1]) + payload
    out = bytearray()
    zeros = 0
    for b in rbsp:
        if zeros >= 2 and b <= 3:
            out.append(3)
            zeros = 0
        out.append(b)
        zeros = zeros + 1 if b == 0 else 0
    return b'\x00\x00\x00\x01' + bytes(out)


def ptl(w, max_sub=0, level=123, compat=0x60000000):
    w.u(2, 0)
    w.u(1, 0)
    w.u(5, 1)
    runs.append((16 + len(w.bits), 32))
    for j in range(32):
        w.u(1, (compat >> (31 - j)) & 1)
    for b in (1, 0, 0, 1):
        w.u(1, b)
    w.u(32, 0)
    w.u(11, 0)
    w.u(1, 0)
    element_bit['level'] = 16 + len(w.bits)
    w.u(8, level)
    if max_sub:
        for _ in range(max_sub):
            w.u(1, 0)
            w.u(1, 1)
        for _ in range(max_sub, 8):
            w.u(2, 0)
        for _ in range(max_sub):
            w.u(8, 120)


def hrd(w, common, max_sub, nal_hrd=1, vcl_hrd=1, sub_pic=1, layers=((1, 1, 0, 1),), bad_cpb=False, bad_order=None):
    """hrd_parameters( ); layers holds (fixed_pic_rate_general, fixed_pic_rate_within_cvs, low_delay, cpb_cnt)
    of each sub-layer, the last entry repeated. Bit rates rise and CPB sizes fall from one CPB to the next;
    bad_order 'rate' or 'size' breaks that at the second CPB of the first sub-layer, whose element is left in
    element_bit['hrd_order']."""
    if common:
        runs.append((16 + len(w.bits), 2))
        w.u(1, nal_hrd)
        w.u(1, vcl_hrd)
        if nal_hrd or vcl_hrd:
            w.u(1, sub_pic)
            if sub_pic:
                runs.append((16 + len(w.bits), 19))
                w.u(8, 23)
                w.u(5, 7)
                w.u(1, 1)
                w.u(5, 9)
            runs.append((16 + len(w.bits), 8))
            w.u(4, 3)
            w.u(4, 5)
            if sub_pic:
                w.u(4, 2)
            runs.append((16 + len(w.bits), 15))
            w.u(5, 23)
            w.u(5, 15)
            w.u(5, 4)
    for i in range(max_sub + 1):
        general, within, low_delay, cpb_cnt = layers[min(i, len(layers) - 1)]
        w.u(1, general)
        if not general:
            w.u(1, within)
        within = within or general
        if within:
            w.ue(100 * i + 1)
            low_delay = 0
        else:
            w.u(1, low_delay)
        if not low_delay:
            w.ue(32 if bad_cpb else cpb_cnt)
        else:
            cpb_cnt = 0
        for k, present in enumerate((nal_hrd, vcl_hrd)):
            if present:
                for j in range(cpb_cnt + 1):
                    broken = i == 0 and j == 1 and k == 0
                    if broken and bad_order == 'rate':
                        element_bit['hrd_order'] = 16 + len(w.bits)
                        w.ue(1000 * j)
                    else:
                        w.ue(1000 * (j + 1))
                    if broken and bad_order == 'size':
                        element_bit['hrd_order'] = 16 + len(w.bits)
                        w.ue(3000 * (cpb_cnt + 1) + 1)
                    else:
                        w.ue(3000 * (cpb_cnt + 1 - j))
                    if sub_pic:
                        w.ue(500 * (cpb_cnt + 1 - j))
                        w.ue(700 * (j + 1))
                    w.u(1, j & 1)


def vps(max_sub=0, timing=False, tail=b'', ext=None, nesting=1, level=123, ordering=None, bad_order=None):
    """ordering gives vps_max_dec_pic_buffering_minus1 and vps_max_num_reorder_pics of each sub-layer; the bit
    of the last one of each is left in element_bit."""
    global after_bit, last_writer
    w = Bits()
    last_writer = w
    w.u(4, 0)
    w.u(1, 1)
    w.u(1, 1)
    w.u(6, 0)
    w.u(3, max_sub)
    element_bit['nesting'] = 16 + len(w.bits)
    w.u(1, nesting)
    w.u(16, 0xffff)
    ptl(w, max_sub, level)
    w.u(1, 1)
    for i in range(max_sub + 1):
        dec_buf, reorder = ordering[i] if ordering else (15, 0)
        element_bit['vps_dec_buf'] = 16 + len(w.bits)
        w.ue(dec_buf)
        element_bit['vps_reorder'] = 16 + len(w.bits)
        w.ue(reorder)
        w.ue(0)
    if timing:
        # two layer sets of layers 0 and 1, with timing and two HRDs
        w.u(6, 1)
        w.ue(2)
        for flag in (1, 1, 0, 1):
            w.u(1, flag)
        w.u(1, 1)
        w.u(32, 1001)
        w.u(32, 60000)
        w.u(1, 1)
        w.ue(1)
        w.ue(2)
        w.ue(0)
        hrd(w, 1, max_sub, layers=((1, 1, 0, 2), (0, 0, 0, 1)), bad_order=bad_order)
        w.ue(2)
        w.u(1, 1)
        hrd(w, 1, max_sub, vcl_hrd=0, sub_pic=0, layers=((0, 1, 0, 0), (0, 0, 1, 0)))
    else:
        w.u(6, 0)
        w.ue(0)
        w.u(1, 0)
    if ext:
        after_bit = w.extension(ext)
    else:
        w.u(1, 0)
        w.trailing()
    return nal(32, w.data() + tail)


def vui_hrd(max_sub, bad_denom=False, bad_cpb=False, time_scale=30000, sar=None, mv_lengths=(15, 15),
            bad_order=None):
    """vui_parameters( ) with timing, hrd_parameters( ) and the bitstream restrictions."""
    def write_vui(w):
        if sar:
            w.u(1, 1)
            w.u(8, 255)
            runs.append((16 + len(w.bits), 32))
            w.u(16, sar[0])
            w.u(16, sar[1])
        else:
            w.u(1, 0)
        w.u(1, 0)
        w.u(1, 0)
        w.u(1, 0)
        for _ in range(3):
            w.u(1, 0)
        w.u(1, 0)
        w.u(1, 1)
        w.u(32, 1001)
        w.u(32, time_scale)
        w.u(1, 0)
        w.u(1, 1)
        hrd(w, 1, max_sub, layers=((0, 0, 0, 3), (1, 1, 0, 0)), bad_cpb=bad_cpb, bad_order=bad_order)
        w.u(1, 1)
        for flag in (0, 1, 1):
            w.u(1, flag)
        w.ue(0)
        w.ue(2)
        w.ue(17 if bad_denom else 1)
        element_bit['mv_horizontal'] = 16 + len(w.bits)
        w.ue(mv_lengths[0])
        element_bit['mv_vertical'] = 16 + len(w.bits)
        w.ue(mv_lengths[1])
    return write_vui


def scaling_data(w, rng):
    """Coded lists: explicit coefficients, copies and defaults mixed."""
    for size in range(4):
        for matrix in range(0, 6, 3 if size == 3 else 1):
            choice = rng.randrange(3) if matrix else 0
            if choice == 1 and matrix:
                w.u(1, 0)
                w.ue(1 if size == 3 else rng.randrange(1, matrix + 1))
            elif choice == 2:
                w.u(1, 0)
                w.ue(0)
            else:
                w.u(1, 1)
                nxt = 8
                if size > 1:
                    dc = rng.randrange(1, 255)
                    w.se(dc - 8)
                    nxt = dc
                for _ in range(16 if size == 0 else 64):
                    target = rng.randrange(1, 256)
                    delta = (target - nxt + 128) % 256 - 128
                    w.se(delta)
                    nxt = (nxt + delta + 256) % 256


def sps(sps_id=0, width=64, height=64, log2_ctb=4, sets=(), lt=(), scaling=None, max_dec_minus1=15,
        log2_poc=8, scaling_enabled=False, log2_min_cb=3, log2_min_tb=2, log2_max_tb=None, th_inter=1, th_intra=1,
        max_sub=0, vui=None, tail=b'', ext=None, tmvp=0, level=123, conf=None, nesting=1, bit_depth=8,
        ext_flags='00000001', pcm=None, compat=0x60000000):
    """The bit of each element that a limit of the level or a cross-field limit checks is left in
    element_bit. pcm gives pcm_sample_bit_depth_luma_minus1 and pcm_sample_bit_depth_chroma_minus1, with
    8x8 PCM blocks."""
    global after_bit, last_writer
    w = Bits()
    last_writer = w
    w.u(4, 0)
    w.u(3, max_sub)
    element_bit['nesting'] = 16 + len(w.bits)
    w.u(1, nesting)
    ptl(w, max_sub, level, compat)
    w.ue(sps_id)
    w.ue(1)
    element_bit['width'] = 16 + len(w.bits)
    w.ue(width)
    element_bit['height'] = 16 + len(w.bits)
    w.ue(height)
    w.u(1, 1 if conf else 0)
    if conf:
        for name, offset in zip(('left', 'right', 'top', 'bottom'), conf):
            element_bit['conf_' + name] = 16 + len(w.bits)
            w.ue(offset)
    w.ue(bit_depth - 8)
    element_bit['bd_chroma'] = 16 + len(w.bits)
    w.ue(bit_depth - 8)
    w.ue(log2_poc - 4)
    w.u(1, 1)
    for _ in range(max_sub + 1):
        element_bit['dec_buf'] = 16 + len(w.bits)
        w.ue(max_dec_minus1)
        w.ue(0)
        w.ue(0)
    w.ue(log2_min_cb - 3)
    element_bit['diff_cb'] = 16 + len(w.bits)
    w.ue(log2_ctb - log2_min_cb)
    w.ue(log2_min_tb - 2)
    w.ue((min(log2_ctb, 5) if log2_max_tb is None else log2_max_tb) - log2_min_tb)
    w.ue(th_inter)
    w.ue(th_intra)
    if scaling is None:
        w.u(1, 1 if scaling_enabled else 0)
        if scaling_enabled:
            w.u(1, 0)
    else:
        w.u(1, 1)
        w.u(1, 1)
        scaling_data(w, random.Random(scaling))
    w.u(1, 0)
    w.u(1, 0)
    w.u(1, 1 if pcm else 0)
    if pcm:
        element_bit['pcm_luma'] = 16 + len(w.bits)
        w.u(4, pcm[0])
        element_bit['pcm_chroma'] = 16 + len(w.bits)
        w.u(4, pcm[1])
        w.ue(0)
        w.ue(0)
        w.u(1, 0)
    w.ue(len(sets))
    for idx, rps in enumerate(sets):
        st_rps(w, idx, len(sets), rps)
    w.u(1, 1 if lt else 0)
    if lt:
        w.ue(len(lt))
        for lsb, used in lt:
            w.u(log2_poc, lsb)
            w.u(1, used)
    w.u(1, tmvp)
    w.u(1, 0)
    element_bit['vui'] = 16 + len(w.bits)
    w.u(1, 1 if vui else 0)
    if vui:
        vui(w)
    if ext:
        after_bit = w.extension(ext, flags=ext_flags)
    else:
        w.u(1, 0)
        w.trailing()
    return nal(33, w.data() + tail)


def st_rps(w, idx, num, rps):
    """rps is ('explicit', s0, s1) with (delta, used) pairs, or ('inter', delta_idx, delta_rps, flags)."""
    if idx != 0:
        w.u(1, 1 if rps[0] == 'inter' else 0)
    if rps[0] == 'inter':
        _, delta_idx, delta_rps, flags = rps
        if idx == num:
            w.ue(delta_idx - 1)
        w.u(1, 1 if delta_rps < 0 else 0)
        w.ue(abs(delta_rps) - 1)
        for used, use_delta in flags:
            w.u(1, used)
            if not used:
                w.u(1, use_delta)
        return
    _, s0, s1 = rps
    w.ue(len(s0))
    w.ue(len(s1))
    prev = 0
    for delta, used in s0:
        w.ue(prev - delta - 1)
        w.u(1, used)
        prev = delta
    prev = 0
    for delta, used in s1:
        w.ue(delta - prev - 1)
        w.u(1, used)
        prev = delta


def pps(pps_id=0, sps_id=0, tiles=None, scaling=None, lists_mod=0, dependent=0, uniform=False, init_qp=0,
        tail=b'', ext=None, output_flag=0, stop=None, tskip=0, range_ext=None, other_ext=False, extra_bits=0,
        weighted=0, sh_ext=0):
    """range_ext gives pps_range_extension( ) as (log2_max_transform_skip_block_size_minus2,
    cross_component_prediction_enabled_flag, chroma_qp_offset_list_enabled_flag, log2_sao_offset_scale_luma,
    log2_sao_offset_scale_chroma); the first bit of each of its elements is left in element_bit. other_ext
    sets pps_extension_4bits to 1 after it, so extension data follows."""
    global after_bit
    w = Bits()
    w.ue(pps_id)
    w.ue(sps_id)
    element_bit['pps_flags1'] = 16 + len(w.bits)
    w.u(1, dependent)
    w.u(1, output_flag)
    w.u(3, extra_bits)
    w.u(1, 0)
    w.u(1, 0)
    w.ue(0)
    w.ue(0)
    w.se(init_qp)
    w.u(1, 0)
    w.u(1, tskip)
    w.u(1, 0)
    w.se(0)
    w.se(0)
    element_bit['pps_flags3'] = 16 + len(w.bits)
    w.u(1, 0)
    w.u(1, weighted)
    w.u(1, 0)
    w.u(1, 0)
    w.u(1, 1 if tiles else 0)
    w.u(1, 0)
    if tiles:
        cols, rows = tiles
        w.ue(len(cols))
        w.ue(len(rows))
        w.u(1, 1 if uniform else 0)
        if not uniform:
            for c in cols:
                w.ue(c - 1)
            for r in rows:
                w.ue(r - 1)
        w.u(1, 1)
    w.u(1, 0)
    w.u(1, 0)
    if scaling is None:
        w.u(1, 0)
    else:
        w.u(1, 1)
        scaling_data(w, random.Random(scaling))
    w.u(1, lists_mod)
    w.ue(0)
    w.u(1, sh_ext)
    if range_ext is not None:
        w.u(1, 1)
        w.u(8, 0x81 if other_ext else 0x80)
        names = ('tskip', 'ccp', 'cqo', 'sao_luma', 'sao_chroma')
        for name, value in zip(names, range_ext):
            if name == 'tskip' and not tskip:
                continue
            element_bit['rx_' + name] = 16 + len(w.bits)
            if name in ('ccp', 'cqo'):
                w.u(1, value)
            else:
                w.ue(value)
            # the offset list is not written, as the unit is refused at the flag
            if name == 'cqo' and value:
                break
        after_bit = 16 + len(w.bits)
        if other_ext:
            for b in '10110010111000101':
                w.u(1, int(b))
        w.trailing()
    elif ext:
        after_bit = w.extension(ext, data_flags='00000001')
    else:
        w.u(1, 0)
        # stop gives the bits in place of the trailing bits
        after_bit = 16 + len(w.bits)
        if stop is None:
            w.trailing()
        else:
            for b in stop:
                w.u(1, int(b))
            while len(w.bits) % 8:
                w.bits.append(0)
    return nal(34, w.data() + tail)


def slice_nal(nal_type, pps_id, poc_lsb, slice_type, log2_poc=8, rps=None, rps_idx=0, num_sets=0,
              lt_present=False, num_lt_sps=0, lt=(), lt_sps_count=0, num_refs=1, lists_mod=False, num_curr=1,
              lists=None, num_entry=None, qp_delta=0, address=0, addr_bits=0, dependent=None, align=None,
              no_output=0, output=None, tmvp=None, col_idx=0, extra=None, weights=False, ext_bytes=None):
    """output and tmvp are written when given, as pic_output_flag and slice_temporal_mvp_enabled_flag; the bit
    of each element is left in element_bit."""
    global align_fault_bit, last_writer
    w = Bits()
    last_writer = w
    w.u(1, 1 if address == 0 else 0)
    if 16 <= nal_type <= 23:
        w.u(1, no_output)
    w.ue(pps_id)
    if address != 0:
        if dependent is not None:
            w.u(1, dependent)
        w.u(addr_bits, address)
        if dependent:
            if num_entry is not None:
                w.ue(num_entry)
            w.align()
            return nal(nal_type, w.data() + bytes([0xa5, 0x5a, 0xc3, 0x3c] * 8))
    if extra:
        runs.append((16 + len(w.bits), len(extra)))
        for flag in extra:
            w.u(1, flag)
    w.ue(slice_type)
    if output is not None:
        element_bit['output'] = 16 + len(w.bits)
        w.u(1, output)
    if nal_type not in (19, 20):
        element_bit['poc_lsb'] = 16 + len(w.bits)
        w.u(log2_poc, poc_lsb)
        element_bit['rps'] = 16 + len(w.bits)
        if rps is not None:
            w.u(1, 0)
            st_rps(w, num_sets, num_sets, rps)
        else:
            w.u(1, 1)
            if num_sets > 1:
                w.u((num_sets - 1).bit_length(), rps_idx)
        if lt_present:
            if num_lt_sps > 0:
                w.ue(lt_sps_count)
            element_bit['num_lt_pics'] = 16 + len(w.bits)
            w.ue(len(lt) - lt_sps_count)
            for i, entry in enumerate(lt):
                if i < lt_sps_count:
                    if num_lt_sps > 1:
                        w.u((num_lt_sps - 1).bit_length(), entry[0])
                else:
                    w.u(log2_poc, entry[0])
                    w.u(1, entry[1])
                # a third value is delta_poc_msb_cycle_lt
                w.u(1, 1 if len(entry) > 2 else 0)
                if len(entry) > 2:
                    element_bit['msb_cycle'] = 16 + len(w.bits)
                    w.ue(entry[2])
        if tmvp is not None:
            element_bit['tmvp'] = 16 + len(w.bits)
            w.u(1, tmvp)
    if slice_type != 2:
        w.u(1, 1)
        w.ue(num_refs - 1)
        if lists_mod and num_curr > 1:
            w.u(1, 1 if lists is not None else 0)
            if lists is not None:
                for e in lists:
                    w.u((num_curr - 1).bit_length(), e)
        # collocated_ref_idx of a P slice with TMVP
        element_bit['col_idx'] = 16 + len(w.bits)
        if tmvp and num_refs > 1:
            w.ue(col_idx)
        # pred_weight_table( ) of a P slice: every other entry weighted in luma, every third in chroma
        if weights:
            w.ue(6)
            w.se(-1)
            runs.append((16 + len(w.bits), 2 * num_refs))
            for i in range(num_refs):
                w.u(1, 1 - i % 2)
            for i in range(num_refs):
                w.u(1, 1 if i % 3 == 0 else 0)
            for i in range(num_refs):
                if i % 2 == 0:
                    w.se(3 - i)
                    w.se(i - 5)
                if i % 3 == 0:
                    for j in range(2):
                        w.se(j - i)
                        w.se(2 * i - 7)
        w.ue(0)
    w.se(qp_delta)
    if num_entry is not None:
        w.ue(num_entry)
        if num_entry:
            w.ue(15)
            for k in range(num_entry):
                w.u(16, 100 + k)
    if ext_bytes is not None:
        w.ue(len(ext_bytes))
        runs.append((16 + len(w.bits), 8 * len(ext_bytes)))
        for byte in ext_bytes:
            w.u(8, byte)
    start = len(w.bits)
    w.align()
    # a broken byte_alignment( ): the alignment bit cleared, or the last zero bit set
    if align == 'one':
        w.bits[start] = 0
        align_fault_bit = 16 + start
    elif align == 'zero':
        assert len(w.bits) - start > 1
        w.bits[-1] = 1
        align_fault_bit = 16 + len(w.bits) - 1
    return nal(nal_type, w.data() + bytes([0xa5, 0x5a, 0xc3, 0x3c] * 8))


element_bit = {}


# the element runs that the parser once read as one field, as (first bit, length) from the NAL unit header
runs = []


def replace(path, data):
    # tests of a suite can run at once and read these files, so each one is written whole under a new name first
    temp = '%s.%d' % (path, os.getpid())
    with open(temp, 'wb') as f:
        f.write(data)
    os.replace(temp, path)


def write(outdir, name, units, damaged=None, adj=()):
    replace(os.path.join(outdir, name + '.ref.hevc'), b''.join(units))
    replace(os.path.join(outdir, name + '.hevc'), b''.join(damaged if damaged is not None else units))
    replace(os.path.join(outdir, name + '.adj'), ''.join(line + '\n' for line in adj).encode())


def sps_largest(outdir):
    """SPS at the largest short-term RPS table, long-term table and coded scaling lists."""
    rng = random.Random(11)
    sets = [('explicit', [(-1, 1)], []),
            ('explicit', [(-1, 1), (-2, 1)], []),
            ('inter', 1, -1, [(1, 1), (1, 1), (0, 0)]),
            ('explicit', [(-2, 1), (-4, 0)], [])]
    while len(sets) < 64:
        idx = len(sets)
        if idx % 3 == 0:
            nneg = rng.randrange(1, 15)
            npos = 15 - nneg
            s0 = sorted({-rng.randrange(1, 200) for _ in range(nneg)}, reverse=True)
            s1 = sorted({rng.randrange(1, 200) for _ in range(npos)})
            sets.append(('explicit', [(d, rng.randrange(2)) for d in s0], [(d, rng.randrange(2)) for d in s1]))
        else:
            sets.append(('explicit', [(-k - 1, k % 2) for k in range(8)], [(k + 1, 1) for k in range(7)]))
    lt = [(k * 5 % 256, k % 2) for k in range(32)]
    lt[0] = (0, 1)
    units = [vps(), sps(sets=sets, lt=lt, scaling=5), pps(lists_mod=1)]
    common = dict(num_sets=64, lt_present=True, num_lt_sps=32, lists_mod=True)
    units.append(slice_nal(19, 0, 0, 2, **common))
    units.append(slice_nal(1, 0, 1, 1, rps_idx=0, num_curr=1, **common))
    units.append(slice_nal(1, 0, 2, 1, rps_idx=1, num_refs=2, num_curr=2, **common))
    units.append(slice_nal(1, 0, 3, 1, rps_idx=2, num_refs=3, num_curr=2, lists=[1, 0, 1], **common))
    units.append(slice_nal(1, 0, 4, 1, rps=('inter', 62, -1, [(1, 1), (1, 1), (1, 1)]), num_refs=2, num_curr=3,
                           **common))
    units.append(slice_nal(1, 0, 6, 1, rps=('explicit', [(-2, 1)], []), lt=[(0, 1)], lt_sps_count=1,
                           num_refs=2, num_curr=2, **common))
    units.append(slice_nal(1, 0, 7, 1, rps=('explicit', [(-1, 1)], []), lt=[(0, 1, 0)], lt_sps_count=1,
                           num_refs=2, num_curr=2, **common))
    write(outdir, 'sps_largest', units)


def pps_neighbour(outdir):
    """A PPS with scaling lists written to the slot next to the PPS in use."""
    s = sps(scaling_enabled=True, sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0)]
    units.append(slice_nal(19, 0, 0, 2, num_sets=1))
    units.append(slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1))
    units.append(pps(1, scaling=9))
    units.append(slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1))
    units.append(slice_nal(1, 1, 3, 1, rps_idx=0, num_sets=1))
    units.append(slice_nal(1, 0, 4, 1, rps_idx=0, num_sets=1))
    units.append(slice_nal(1, 1, 5, 1, rps_idx=0, num_sets=1))
    write(outdir, 'pps_neighbour', units)


def sps_too_big(outdir):
    """An SPS larger than the job's buffers is refused and never written."""
    units = [vps(), sps(width=128, height=64), pps(0), slice_nal(19, 0, 0, 2)]
    write(outdir, 'sps_too_big', units,
          adj=['max_width 0 96', 'err %d -1 0 0 1' % ERR_UNSUPPORTED, 'err %d -1 0 0 3' % ERR_PARAM_SET, 'drop 0',
               'status 0 1', 'nowrite_sps 0'])


def tiles_sps_change(outdir):
    """A PPS whose tile columns fit the first SPS and not its replacement. The IDR picture that would activate the
    replacement fails, and is concealed whole from the SPS still active."""
    units = [vps(), sps(width=480, height=64, log2_ctb=4), pps(0, tiles=([10, 10], [2]))]
    units.append(slice_nal(19, 0, 0, 2, num_entry=0))
    units.append(sps(width=208, height=64, log2_ctb=4))
    units.append(slice_nal(19, 0, 0, 2, num_entry=0))
    units.append(pps(0, tiles=([4, 4], [2])))
    units.append(slice_nal(19, 0, 0, 2, num_entry=0))
    write(outdir, 'tiles_sps_change', units,
          adj=['err %d 18 0 0 5' % ERR_PARAM_SET, 'drop 1', 'conceal 1 1 0'])


def lost_header(outdir):
    """The only slice of the last picture names a PPS that was never received."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)]
    damaged = list(units)
    damaged[-1] = slice_nal(1, 5, 2, 1, rps_idx=0, num_sets=1)
    write(outdir, 'lost_header', units, damaged=damaged,
          adj=['err %d 17 0 0 5' % ERR_PARAM_SET, 'drop 2', 'conceal 2 2 1'])


def missing_ref(outdir):
    """A reference picture is lost, and its list entry takes the concealment reference."""
    s = sps(sets=[('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=2),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=2),
             slice_nal(1, 0, 2, 1, rps_idx=1, num_sets=2, num_refs=2)]
    damaged = units[:4] + units[5:]
    write(outdir, 'missing_ref', units, damaged=damaged,
          adj=['drop 1', 'err %d %d 0 0 4' % (ERR_REF_MISSING, rps_flag_bit(1, 0, 1)), 'listpoc 2 0 0 0'])


def grey_entries(outdir):
    """The first three pictures are lost, so the third P picture starts the stream with both pictures of its RPS
    missing and nothing in the DPB (one REF_MISSING record for each): its two list 0 entries are grey, and each
    stands for its own RPS entry (POC 2 and POC 1, short-term) in the distances that the slice's pictures
    carry."""
    s = sps(sets=[('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=2),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=2),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=2),
             slice_nal(1, 0, 3, 1, rps_idx=1, num_sets=2, num_refs=2)]
    damaged = units[:3] + units[6:]
    missing = 'err %d %d 0 0 3' % (ERR_REF_MISSING, rps_flag_bit(1, 0, 1))
    write(outdir, 'grey_entries', units, damaged=damaged,
          adj=['drop 0', 'drop 1', 'drop 2', missing, missing, 'greypoc 3 0 0 2 0', 'greypoc 3 0 1 1 0'])


def generated_kept(outdir):
    """The stream starts at a P picture of POC 2 whose RPS names the lost POC 1, so POC 1 is generated and stays in
    the DPB: POC 3, whose RPS names POC 2 and POC 1, finds it (no second REF_MISSING record, a grey entry that stands
    for POC 1, damaged). POC 4 leaves it out, so POC 5, which names POC 1 again, records REF_MISSING and takes its
    concealment reference, POC 4."""
    s = sps(sets=[('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], []),
                  ('explicit', [(-1, 1), (-4, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=3),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=3),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=3),
             slice_nal(1, 0, 3, 1, rps_idx=1, num_sets=3, num_refs=2),
             slice_nal(1, 0, 4, 1, rps_idx=0, num_sets=3),
             slice_nal(1, 0, 5, 1, rps_idx=2, num_sets=3, num_refs=2)]
    damaged = units[:3] + units[5:]
    bit = rps_flag_bit(1, 0, 1)
    write(outdir, 'generated_kept', units, damaged=damaged,
          adj=['drop 0', 'drop 1', 'absent 1', 'err %d %d 0 0 3' % (ERR_REF_MISSING, bit),
               'err %d %d 0 0 6' % (ERR_REF_MISSING, bit), 'greypoc 2 0 0 1 0', 'greypoc 3 0 1 1 0',
               'listpoc 5 0 1 4'])


def full_dpb_conceal(outdir):
    """Pictures of POC 0 to 15 whose RPSs keep every earlier picture fill all 16 DPB slots. The first segment of
    POC 16 is lost, so its second segment gives SLICE_ORDER and the picture is concealed whole with no free slot: it
    is not stored and names no slot. POC 18 keeps POC 0 and 2 to 15, predicts from POC 0 and takes the slot of
    POC 1, which its RPS releases."""
    units = [aud(), vps(), sps(width=48, height=16, log2_ctb=4, max_dec_minus1=15), pps(0), slice_nal(19, 0, 0, 2)]
    for poc in range(1, 16):
        rps = ('explicit', [(-1, 1)] + [(-d, 0) for d in range(2, poc + 1)], [])
        units += [aud(), slice_nal(1, 0, poc, 1, rps=rps)]
    rps = ('explicit', [(-1, 1)] + [(-d, 0) for d in range(2, 15)] + [(-16, 0)], [])
    first = slice_nal(1, 0, 16, 1, rps=rps)
    second = slice_nal(1, 0, 16, 1, rps=rps, address=1, addr_bits=2)
    rps = ('explicit', [(-d, 0) for d in range(3, 17)] + [(-18, 1)], [])
    last = [aud(), slice_nal(1, 0, 18, 1, rps=rps)]
    damaged = units + [aud(), second] + last
    units += [aud(), first, second] + last
    write(outdir, 'full_dpb_conceal', units, damaged=damaged,
          adj=['err %d 16 0 0 36' % ERR_SLICE_ORDER, 'drop 16', 'conceal 16 16 15', 'unstored 16'])


def full_dpb_decoded(outdir):
    """Pictures of POC 0 to 15 whose RPSs keep every earlier picture fill all 16 DPB slots, and POC 16 keeps all 16
    through a short-term RPS that inter RPS prediction derives with 16 entries in an SPS without long-term
    pictures, which the standard forbids: POC 16 is decoded but not stored and names no slot. POC 17 keeps only
    POC 15 and takes a slot that its RPS releases. ffmpeg refuses that RPS, so the reference stream gives POC 16
    an explicit RPS of 13 entries with the same current entry and the same length, and the same lists follow."""
    sets = [('explicit', [(-d, 1 if d == 1 else 0) for d in range(1, 16)], [])]
    units = [aud(), vps(), sps(width=48, height=16, log2_ctb=4, max_dec_minus1=15, sets=sets), pps(0),
             slice_nal(19, 0, 0, 2, num_sets=1)]
    for poc in range(1, 16):
        rps = ('explicit', [(-1, 1)] + [(-d, 0) for d in range(2, poc + 1)], [])
        units += [aud(), slice_nal(1, 0, poc, 1, rps=rps, num_sets=1)]
    last = [aud(), slice_nal(1, 0, 17, 1, rps=('explicit', [(-2, 1)], []), num_sets=1)]
    legal = ('explicit', [(-1, 1)] + [(-d, 0) for d in range(2, 14)], [])
    damaged = units + [aud(), slice_nal(1, 0, 16, 1, rps=('inter', 1, -1, [(0, 1)] * 15 + [(1, 1)]), num_sets=1)]
    units += [aud(), slice_nal(1, 0, 16, 1, rps=legal, num_sets=1)]
    write(outdir, 'full_dpb_decoded', units + last, damaged=damaged + last, adj=['unstored 16'])


def ue_bits(v):
    return 2 * (v + 1).bit_length() - 1


def rps_flag_bit(nal_type, pps_id, slice_type, log2_poc=8):
    """RBSP bit of short_term_ref_pic_set_sps_flag in a picture's first slice segment, after the NAL unit header,
    first_slice_segment_in_pic_flag, no_output_of_prior_pics_flag, the PPS id, slice_type and the POC LSB."""
    return 16 + 1 + (1 if 16 <= nal_type <= 23 else 0) + ue_bits(pps_id) + ue_bits(slice_type) + log2_poc


def aud():
    w = Bits()
    w.u(3, 2)
    w.trailing()
    return nal(35, w.data())


def duplicate_slice(outdir):
    """A second copy of a picture's first slice segment inside its job is recorded and skipped."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [aud(), vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1),
             aud(), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             aud(), slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)]
    damaged = units[:7] + [units[6]] + units[7:]
    write(outdir, 'duplicate_slice', units, damaged=damaged, adj=['err %d -1 -1 -1 7' % ERR_SLICE_ORDER])


def split_units(data):
    starts = []
    i = 0
    while i + 2 < len(data):
        if data[i:i + 3] == b'\x00\x00\x01':
            start = i
            while start > 0 and data[start - 1] == 0 and (not starts or start - 1 > starts[-1][1]):
                start -= 1
            starts.append((start, i + 3))
            i += 3
        else:
            i += 1
    return [(data[s:starts[k + 1][0] if k + 1 < len(starts) else len(data)], h - s)
            for k, (s, h) in enumerate(starts)]


def truncated_header(outdir):
    """The second slice of p10_weighted ends 4 bytes into its NAL unit, inside the slice's own st_ref_pic_set( )."""
    with open(os.path.join(CASES, 'p10_weighted.hevc'), 'rb') as f:
        units = split_units(f.read())
    damaged = [u for u, _ in units]
    slices = [k for k, (u, h) in enumerate(units) if (u[h] >> 1) & 0x3f < 32]
    unit, header = units[slices[1]]
    damaged[slices[1]] = unit[:header + 4]
    write(outdir, 'truncated_header', [u for u, _ in units], damaged=damaged,
          adj=['err %d -1 -1 -1 %d' % (ERR_TRUNCATED, slices[1]), 'drop 1', 'conceal 1 1 0'])


class Reader:
    def __init__(self, unit, header):
        rbsp = bytearray()
        zeros = 0
        for b in unit[header:]:
            if zeros >= 2 and b == 3:
                zeros = 0
                continue
            rbsp.append(b)
            zeros = zeros + 1 if b == 0 else 0
        self.data = bytes(rbsp)
        self.pos = 0

    def u(self, n):
        v = 0
        for _ in range(n):
            v = (v << 1) | ((self.data[self.pos >> 3] >> (7 - (self.pos & 7))) & 1)
            self.pos += 1
        return v

    def ue(self, n=0):
        while not self.u(1):
            n += 1
        return (1 << n) - 1 + self.u(n)


def sps_ctbs(reader):
    """PicSizeInCtbsY of an SPS with one sub-layer, read up to log2_diff_max_min_luma_coding_block_size."""
    reader.u(16)
    reader.u(4)
    assert reader.u(3) == 0
    reader.u(1)
    reader.u(96)
    reader.ue()
    if reader.ue() == 3:
        reader.u(1)
    width, height = reader.ue(), reader.ue()
    if reader.u(1):
        for _ in range(4):
            reader.ue()
    reader.ue()
    reader.ue()
    reader.ue()
    reader.u(1)
    for _ in range(3):
        reader.ue()
    ctb = 1 << (reader.ue() + 3 + reader.ue())
    return ((width + ctb - 1) // ctb) * ((height + ctb - 1) // ctb)


def segment_address(units, index):
    """RBSP bit of slice_segment_address in the non-first segment units[index], and its value, read with the
    stream's first SPS and PPS."""
    types = [(u[h] >> 1) & 0x3f for u, h in units]
    ctbs = sps_ctbs(Reader(*units[types.index(33)]))
    pps_reader = Reader(*units[types.index(34)])
    pps_reader.u(16)
    pps_reader.ue()
    pps_reader.ue()
    dependent_enabled = pps_reader.u(1)
    reader = Reader(*units[index])
    reader.u(16)
    assert reader.u(1) == 0
    if 16 <= types[index] <= 23:
        reader.u(1)
    reader.ue()
    dependent = reader.u(1) if dependent_enabled else 0
    bit = reader.pos
    return bit, reader.u((ctbs - 1).bit_length()), dependent


def repeated_segment(outdir):
    """b8_slices with its NAL unit 6, the second slice segment of a picture, played twice: the copy's address is
    not after the previous segment's, so it fails at its slice_segment_address."""
    with open(os.path.join(CASES, 'b8_slices.hevc'), 'rb') as f:
        split = split_units(f.read())
    units = [u for u, _ in split]
    bit, address, dependent = segment_address(split, 6)
    assert not dependent
    damaged = units[:7] + [units[6]] + units[7:]
    write(outdir, 'repeated_segment', units, damaged=damaged,
          adj=['err %d %d %d %d 7' % (ERR_SLICE_ORDER, bit, address, address)])


def segments(outdir):
    """Several slices and dependent segments in tiled pictures, addresses converted to tile scan."""
    s = sps(width=128, height=96, log2_ctb=4, sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0, tiles=([3, 2], [2]), dependent=1), pps(1, tiles=([1, 1, 1], [1, 1]), uniform=True,
                                                                   dependent=1)]
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0))
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0, address=3, addr_bits=6, dependent=0))
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0, address=27, addr_bits=6, dependent=1))
    units.append(slice_nal(1, 1, 1, 1, rps_idx=0, num_sets=1, num_entry=0))
    units.append(slice_nal(1, 1, 1, 1, rps_idx=0, num_sets=1, num_entry=0, address=19, addr_bits=6, dependent=1))
    units.append(slice_nal(1, 1, 1, 1, rps_idx=0, num_sets=1, num_entry=0, address=45, addr_bits=6, dependent=0))
    write(outdir, 'segments', units)


def tb_sizes(outdir):
    """Transform block limits other than the encoder's: 8x8 to 16x16 in 32x32 CTBs, then 4x4 to 4x4."""
    units = [vps(), sps(width=128, height=64, log2_ctb=5, log2_min_cb=4, log2_min_tb=3, log2_max_tb=4, th_inter=0,
                        th_intra=2), pps(0), slice_nal(19, 0, 0, 2)]
    units += [sps(width=64, height=64, log2_ctb=4, log2_min_tb=2, log2_max_tb=2, th_inter=2, th_intra=0),
              slice_nal(19, 0, 0, 2)]
    write(outdir, 'tb_sizes', units)


def hrd_vps(outdir):
    """VPSs with timing and two hrd_parameters( ) over two sub-layers; the second one of the played stream carries
    a byte after its trailing bits."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [vps(max_sub=1, timing=True), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1),
             vps(max_sub=1, timing=True), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    damaged = list(units)
    damaged[4] = vps(max_sub=1, timing=True, tail=b'\x80')
    write(outdir, 'hrd_vps', units, damaged=damaged, adj=['err %d -1 0 0 4' % ERR_RBSP_LEFTOVER])


def hrd_vui(outdir):
    """SPSs whose VUI has hrd_parameters( ) over two sub-layers; in the played stream an unused SPS has a field
    out of range after its HRD, another one a cpb_cnt_minus1 out of range, a third a byte after its trailing
    bits."""
    sets = [('explicit', [(-1, 1)], [])]
    units = [vps(max_sub=1), sps(sets=sets, max_sub=1, vui=vui_hrd(1)), sps(sps_id=1, max_sub=1, vui=vui_hrd(1)),
             sps(sps_id=2, max_sub=1, vui=vui_hrd(1)), sps(sps_id=3, vui=vui_hrd(0)), pps(0),
             slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    damaged = list(units)
    damaged[2] = sps(sps_id=1, max_sub=1, vui=vui_hrd(1, bad_denom=True))
    damaged[3] = sps(sps_id=2, max_sub=1, vui=vui_hrd(1, bad_cpb=True))
    damaged[4] = sps(sps_id=3, vui=vui_hrd(0), tail=b'\x00\x01')
    write(outdir, 'hrd_vui', units, damaged=damaged,
          adj=['err %d -1 0 0 2' % ERR_SYNTAX_RANGE, 'err %d -1 0 0 3' % ERR_SYNTAX_RANGE,
               'err %d -1 0 0 4' % ERR_RBSP_LEFTOVER])


def wide_sps(outdir):
    """4096 samples wide in 16x16 CTBs: 256 CTB columns, three tile columns, a slice starting past column 255."""
    s = sps(width=4096, height=32, log2_ctb=4, sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0, tiles=([100, 100], [1]))]
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0))
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0, address=300, addr_bits=9))
    units.append(slice_nal(19, 0, 0, 2, num_sets=1, num_entry=0, address=458, addr_bits=9))
    units.append(slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, num_entry=0))
    units.append(slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, num_entry=0, address=455, addr_bits=9))
    write(outdir, 'wide_sps', units)


def sps_change_mid_cvs(outdir):
    """The active SPS is sent again with another picture size before a P picture, and an IDR picture activates it.
    The P picture is concealed from the active SPS, so its concealment reference has its size. In the reference
    stream the new SPS comes with the IDR picture."""
    sets = [('explicit', [(-1, 1)], [])]
    old, new = sps(sets=sets), sps(sets=sets, width=96, th_inter=2)
    head = [vps(), old, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    p2 = slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    write(outdir, 'sps_change_mid_cvs', head + [p2, new, idr], damaged=head + [new, p2, idr],
          adj=['err %d 17 0 0 6' % ERR_PARAM_SET, 'drop 2', 'conceal 2 2 1'])


def sps_resent(outdir):
    """The active SPS is sent again with the same content before a P picture."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             s, slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)]
    write(outdir, 'sps_resent', units)


def sps_change_at_idr(outdir):
    """The active SPS is sent with other content in the access unit of an IDR picture, which activates it."""
    sets = [('explicit', [(-1, 1)], [])]
    units = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1), sps(sets=sets, th_inter=2, log2_poc=6),
             slice_nal(19, 0, 0, 2, num_sets=1, log2_poc=6), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, log2_poc=6)]
    write(outdir, 'sps_change_at_idr', units)


def segment_after_failed_first(outdir):
    """The first slice of a P picture names a PPS that was never received, so its second slice has no first
    segment: PARAM_SET at the PPS id, then SLICE_ORDER at first_slice_segment_in_pic_flag."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    head = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    second = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4)
    units = head + [slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1), second]
    damaged = head + [slice_nal(1, 5, 1, 1, rps_idx=0, num_sets=1), second]
    write(outdir, 'segment_after_failed_first', units, damaged=damaged,
          adj=['err %d 17 0 0 4' % ERR_PARAM_SET, 'err %d 16 0 0 5' % ERR_SLICE_ORDER, 'drop 1', 'conceal 1 1 0'])


def first_flag_cleared(outdir):
    """After an IDR picture of two slices, an unused SPS fails and the P picture's first segment has
    first_slice_segment_in_pic_flag cleared. Every record is made before slice_segment_address or from a parameter
    set, so none may name the IDR picture's second slice."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1),
            slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4)]
    second = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=12, addr_bits=4)
    units = head + [sps(sps_id=1, vui=vui_hrd(0)), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1), second]
    damaged = head + [sps(sps_id=1, vui=vui_hrd(0, bad_cpb=True)),
                      slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=4, addr_bits=4), second]
    write(outdir, 'first_flag_cleared', units, damaged=damaged,
          adj=['err %d -1 0 0 5' % ERR_SYNTAX_RANGE, 'err %d 16 0 0 6' % ERR_SLICE_ORDER,
               'err %d 16 0 0 7' % ERR_SLICE_ORDER, 'drop 1', 'conceal 1 1 0'])


def temporal_id_zero(outdir):
    """A P slice NAL unit with nuh_temporal_id_plus1 = 0 is refused at that element (bit 13) and dropped, and
    with no other slice in its job the picture is not decoded."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    bad = bytearray(units[4])
    bad[5] = 0
    write(outdir, 'temporal_id_zero', units, damaged=units[:4] + [bytes(bad)],
          adj=['err %d 13 0 0 4' % ERR_SYNTAX_RANGE, 'drop 1', 'status 1 1'])


def with_header(unit, nal_type=None, tid=None):
    out = bytearray(unit)
    if nal_type is not None:
        out[4] = (out[4] & 0x81) | (nal_type << 1)
    if tid is not None:
        out[5] = (out[5] & 0xf8) | (tid + 1)
    return bytes(out)


def with_layer(unit, layer):
    out = bytearray(unit)
    out[4] = (out[4] & 0xfe) | (layer >> 5)
    out[5] = (out[5] & 0x07) | ((layer & 0x1f) << 3)
    return bytes(out)


def layer_id(outdir):
    """nuh_layer_id against the largest vps_max_layer_id received: a PPS with nuh_layer_id 1 before the first
    VPS is ignored, a copy of a P slice with nuh_layer_id 1 after a VPS whose vps_max_layer_id is 0 is
    SYNTAX_RANGE at bit 7 and dropped, and after a VPS whose vps_max_layer_id is 1 another such copy is ignored.
    Each copy comes in front of its own picture, which is decoded, and is a job of its own that completes without
    a picture."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    head = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    p2 = slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)
    wide = vps(timing=True)
    damaged = [with_layer(pps(0), 1)] + head + [with_layer(p1, 1), p1, wide, with_layer(p2, 1), p2]
    write(outdir, 'layer_id', head + [p1, wide, p2], damaged=damaged,
          adj=['err %d 7 0 0 5' % ERR_SYNTAX_RANGE, 'status 1 1', 'status 3 1'])


def vps_missing(outdir):
    """An SPS whose VPS was never received: the IDR picture that activates it gives PARAM_SET at
    slice_pic_parameter_set_id and is decoded, the P picture after it records nothing, and once the VPS has come
    the next IDR picture records nothing either."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    p2 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    # first_slice_segment_in_pic_flag and no_output_of_prior_pics_flag come before the PPS id
    write(outdir, 'vps_missing', [vps(), s, pps(0), idr, p1, vps(), idr, p2],
          damaged=[s, pps(0), idr, p1, vps(), idr, p2], adj=['err %d 18 0 0 2' % ERR_PARAM_SET])


def temporal_id_rules(outdir):
    """A VPS and an SPS with TemporalId 1, a TSA_N picture with TemporalId 0 and an IDR picture with TemporalId
    1: each is SYNTAX_RANGE at nuh_temporal_id_plus1 and dropped. The reference stream has neither parameter set,
    a TRAIL_R picture for the TSA_N one and the IDR picture with TemporalId 0."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    head = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    p2 = slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    damaged = head + [with_header(vps(), tid=1), with_header(s, tid=1), p1, with_header(p2, nal_type=2),
                      with_header(idr, tid=1)]
    write(outdir, 'temporal_id_rules', head + [p1, p2, idr], damaged=damaged,
          adj=['err %d 13 0 0 4' % ERR_SYNTAX_RANGE, 'err %d 13 0 0 5' % ERR_SYNTAX_RANGE,
               'err %d 13 0 0 7' % ERR_SYNTAX_RANGE, 'err %d 13 0 0 8' % ERR_SYNTAX_RANGE,
               'drop 2', 'drop 3', 'status 2 1', 'status 3 1'])


def slice_alignment(outdir):
    """The second segment of an IDR picture has alignment_bit_equal_to_one cleared, and the second segment of a P
    picture has its last alignment zero bit set: SYNTAX_RANGE at the failing bit, the segment not sent."""
    sets = [('explicit', [(-1, 1)], [])]
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    p2 = slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)
    bad_idr = slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4, align='one')
    idr_bit = align_fault_bit
    bad_p = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4, qp_delta=1, align='zero')
    p_bit = align_fault_bit
    head = [aud(), vps(), sps(sets=sets), pps(0)]
    damaged = head + [idr, bad_idr, aud(), p1, bad_p, aud(), p2]
    write(outdir, 'slice_alignment', head + [idr, aud(), p1, aud(), p2], damaged=damaged,
          adj=['err %d %d 8 8 5' % (ERR_SYNTAX_RANGE, idr_bit), 'err %d %d 8 8 8' % (ERR_SYNTAX_RANGE, p_bit),
               'endaddr 0 8', 'endaddr 1 8'])


def trailing_bits(outdir):
    """Parameter sets sent again with their content, each RBSP_LEFTOVER and writing nothing: a PPS with a byte
    after its trailing bits, a PPS whose stop bit is 0 and followed by a 1 bit, and a PPS that ends where its
    stop bit should be (its zero byte is not part of the unit), all recorded at the stop bit; and a VPS and an SPS
    whose extension flag is the last 1 bit of the unit, recorded at the bit after the flags read. A PPS whose
    pps_extension_present_flag is the last 1 bit ends inside the extension flags that follow it, so it is
    TRUNCATED there. A VPS, an SPS and a PPS with extension data and trailing bits, sent ahead of the
    IDR picture, raise nothing."""
    sets = [('explicit', [(-1, 1)], [])]
    s = sps(sets=sets)
    head = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    bad = [pps(0, tail=b'\x80')]
    bits = [after_bit]
    for stop in ('01', '0'):
        bad.append(pps(0, stop=stop))
        bits.append(after_bit)
    for make in (vps, lambda ext: sps(sets=sets, ext=ext), lambda ext: pps(0, ext=ext)):
        bad.append(make(ext='last'))
        bits.append(after_bit)
    # pps_range_extension_flag is read alone and the other seven flags as one element, which the unit ends in
    if bits[-1] % 8:
        bits[-1] += 1
    good = [vps(ext='data'), sps(sets=sets, ext='data'), pps(0, ext='data')]
    # the PPS ends inside its extension flags, which are read before its extension data
    classes = [ERR_RBSP_LEFTOVER] * (len(bits) - 1) + [ERR_TRUNCATED]
    adj = ['err %d %d 0 0 %d' % (cls, bit, len(head) + 3 + i) for i, (cls, bit) in enumerate(zip(classes, bits))]
    write(outdir, 'trailing_bits', head + [p1], damaged=head[:3] + good + head[3:] + bad + [p1], adj=adj)


def pps_range_extension(outdir):
    """PPSs sent again with a range extension. One with every tool off, one with every tool off and extension data
    after it, and one with transform skip whose largest transform-skip size is the default raise nothing. Each
    tool turned on is UNSUPPORTED at its element: a larger transform-skip size, cross-component prediction, the
    chroma QP offset list and the two SAO offset scales. The one before the last ends with a cleared stop bit
    after a range extension with every tool off (RBSP_LEFTOVER at the bit after it)."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    off = (0, 0, 0, 0, 0)
    good = [pps(1, range_ext=off), pps(2, range_ext=off, other_ext=True), pps(3, tskip=1, range_ext=off)]
    bad = []
    adj = []
    for tools, element in (((1, 0, 0, 0, 0), 'rx_tskip'), ((0, 1, 0, 0, 0), 'rx_ccp'), ((0, 0, 1, 0, 0), 'rx_cqo'),
                           ((0, 0, 0, 1, 0), 'rx_sao_luma'), ((0, 0, 0, 0, 2), 'rx_sao_chroma')):
        bad.append(pps(4, tskip=1, range_ext=tools))
        adj.append('err %d %d 0 0 %d' % (ERR_UNSUPPORTED, element_bit[element], len(head) + 3 + len(bad) - 1))
    leftover = bytearray(pps(5, range_ext=off))
    # the stop bit is the lowest 1 bit of the last byte
    last = leftover[-1]
    leftover[-1] = 0 if last & (last - 1) == 0 else last & (last - 1)
    bad.append(bytes(leftover))
    adj.append('err %d %d 0 0 %d' % (ERR_RBSP_LEFTOVER, after_bit, len(head) + 3 + len(bad) - 1))
    write(outdir, 'pps_range_extension', head + [p1], damaged=head[:3] + good + head[3:] + bad + [p1], adj=adj)


def pps_truncated_flags(outdir):
    """PPSs that end inside a run of flags read one element a cycle: TRUNCATED at the first flag missing, the
    byte boundary after the last byte kept, inside the run that begins with dependent_slice_segments_enabled_flag
    and inside the one that begins with pps_slice_chroma_qp_offsets_present_flag. The PPS id and init_qp_minus26
    are chosen so that a byte boundary falls on a 1-bit flag of each run."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    bad = []
    adj = []
    # dependent_slice_segments_enabled_flag, output_flag_present_flag, three bits, and two flags
    flag_offsets = {'pps_flags1': (0, 1, 5, 6), 'pps_flags3': (0, 1, 2, 3, 4, 5)}
    for run in ('pps_flags1', 'pps_flags3'):
        found = None
        for pps_id in range(1, 64):
            for init_qp in range(-10, 11):
                unit = pps(pps_id, init_qp=init_qp)
                start = element_bit[run]
                for offset in flag_offsets[run][1:]:
                    bit = start + offset
                    # the unit keeps the bytes before the boundary, after its 4-byte start code, and must not
                    # end in a zero byte, which the stream would drop
                    if bit % 8 == 0 and unit[4 + bit // 8 - 1] != 0 and 3 not in unit[4:4 + bit // 8]:
                        found = (unit[:4 + bit // 8], bit)
                        break
                if found:
                    break
            if found:
                break
        bad.append(found[0])
        adj.append('err %d %d 0 0 %d' % (ERR_TRUNCATED, found[1], len(head) + len(bad) - 1))
    write(outdir, 'pps_truncated_flags', head + [p1], damaged=head + bad + [p1], adj=adj)


def cut_at_bit(unit, bit):
    """The unit cut after RBSP bit BIT (a multiple of 8, counted from the NAL unit header), with its emulation
    prevention bytes."""
    kept = 0
    zeros = 0
    for pos in range(4, len(unit)):
        if kept == bit // 8:
            return unit[:pos]
        if zeros >= 2 and unit[pos] == 3:
            zeros = 0
            continue
        kept += 1
        zeros = zeros + 1 if unit[pos] == 0 else 0
    return unit


def ptl_truncated(outdir):
    """SPSs that end inside profile_tier_level( ): where the four source flags begin (TRUNCATED at bit 64),
    in the first and in the last 32 bits of general_reserved_zero_43bits (both at its first bit, 68, although
    the 43 bits take two reads) and where general_level_idc begins (112). The reserved bits are ones and the
    last compatibility flag is set, so that no cut falls after a zero byte."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    w = Bits()
    w.u(4, 0)
    w.u(3, 0)
    w.u(1, 1)
    w.u(2, 0)
    w.u(1, 0)
    w.u(5, 1)
    w.u(32, 0x60000001)
    w.u(4, 0b1001)
    w.u(32, 0xffffffff)
    w.u(11, 0x7ff)
    w.u(1, 0)
    w.u(8, 123)
    w.u(8, 0xa5)
    whole = nal(33, w.data())
    cuts = [(64, 64), (72, 68), (104, 68), (112, 112)]
    bad = [cut_at_bit(whole, bit) for bit, _ in cuts]
    adj = ['err %d %d 0 0 %d' % (ERR_TRUNCATED, at, len(head) + k) for k, (_, at) in enumerate(cuts)]
    write(outdir, 'ptl_truncated', head + [p1], damaged=head + bad + [p1], adj=adj)


def sps_range_flags(outdir):
    """SPSs with sps_range_extension_flag set, read one element a cycle: one that ends after the first tool flag,
    which is 1 (UNSUPPORTED at that flag), one that ends after the first of the seven flags after
    sps_range_extension_flag (TRUNCATED at that element), and a whole one whose third tool flag is the only one
    set (UNSUPPORTED at the third flag). The SPS id and the number of long-term pictures of the SPS are chosen so
    that the first two units end at a byte boundary."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    bad = []
    adj = []

    def aligned(flags):
        for sps_id in (1, 3, 7, 15):
            for lt in ((), ((0, 1),), ((0, 1), (2, 1))):
                unit = sps(sps_id, sets=sets, lt=lt, ext='last', ext_flags=flags)
                if after_bit % 8 == 0:
                    return unit, after_bit
        raise RuntimeError('no SPS ends at a byte boundary')

    unit, after = aligned('1' + '0000000' + '1')
    bad.append(unit)
    adj.append('err %d %d 0 0 %d' % (ERR_UNSUPPORTED, after - 1, len(head) + len(bad) - 1))
    unit, after = aligned('1' + '1')
    bad.append(unit)
    adj.append('err %d %d 0 0 %d' % (ERR_TRUNCATED, after - 1, len(head) + len(bad) - 1))
    bad.append(sps(1, sets=sets, ext='data', ext_flags='1' + '0000000' + '001000000'))
    adj.append('err %d %d 0 0 %d' % (ERR_UNSUPPORTED, after_bit - 7, len(head) + len(bad) - 1))
    write(outdir, 'sps_range_flags', head + [p1], damaged=head + bad + [p1], adj=adj)


def run_cuts(unit, writer, found):
    """Copies of UNIT cut at a byte boundary inside one of the runs in found, each with the first bit of the
    element that the cut falls in, where that is not the first bit of the run. A copy whose last byte is 0 is
    left out, since the stream would drop that byte."""
    starts = [16 + b for b in writer.starts]
    rbsp = bytes([0, 0]) + writer.data()
    cuts = []
    for first, length in found:
        for bit in range(first + 1, first + length):
            at = max(b for b in starts if b <= bit)
            if bit % 8 == 0 and at != first and rbsp[bit // 8 - 1] != 0:
                cuts.append((cut_at_bit(unit, bit), at))
                break
    return cuts


def element_runs(outdir):
    """Parameter sets whose element runs were read as one field: an SPS whose pcm_sample_bit_depth_chroma_minus1
    is above BitDepthC - 1 (SYNTAX_RANGE at that element, not at the luma element before it), an SPS that ends
    inside pcm_sample_bit_depth_chroma_minus1, and copies of a VPS with two hrd_parameters( ) and of an SPS with
    a VUI, its sample aspect ratio and hrd_parameters( ), cut inside the compatibility flags of
    profile_tier_level( ), the present flags, sub-picture fields, scales and lengths of hrd_parameters( ) and
    sar_width with sar_height: each TRUNCATED at the element that the unit ends in."""
    global runs
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(max_sub=1, timing=True), sps(sets=sets, max_sub=1), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    bad = []
    adj = []

    def add(unit, err, bit):
        bad.append(unit)
        adj.append('err %d %d 0 0 %d' % (err, bit, len(head) + len(bad) - 1))

    add(sps(1, sets=sets, pcm=(7, 9)), ERR_SYNTAX_RANGE, element_bit['pcm_chroma'])
    # an SPS id and width that put a byte boundary inside the chroma element, after a nonzero byte
    found = None
    for sps_id in range(1, 16):
        for width in (64, 128, 256, 512):
            unit = sps(sps_id, width=width, sets=sets, pcm=(3, 7))
            rbsp = bytes([0, 0]) + last_writer.data()
            chroma = element_bit['pcm_chroma']
            for bit in range(chroma, chroma + 4):
                if bit % 8 == 0 and rbsp[bit // 8 - 1] != 0:
                    found = (cut_at_bit(unit, bit), chroma)
                    break
            if found:
                break
        if found:
            break
    add(found[0], ERR_TRUNCATED, found[1])
    runs = []
    unit = vps(max_sub=1, timing=True)
    for cut, bit in run_cuts(unit, last_writer, runs):
        add(cut, ERR_TRUNCATED, bit)
    runs = []
    unit = sps(1, sets=sets, max_sub=1, vui=vui_hrd(1, sar=(0x1234, 0x5678)), compat=0x7fffffff)
    for cut, bit in run_cuts(unit, last_writer, runs):
        add(cut, ERR_TRUNCATED, bit)
    write(outdir, 'element_runs', head + [p1], damaged=head + bad + [p1], adj=adj)


def slice_runs(outdir):
    """P pictures whose only slice segment header ends inside slice_reserved_flag[ ] (seven of them), inside
    luma_weight_l0_flag[ ] and chroma_weight_l0_flag[ ] (eight entries) and inside
    slice_segment_header_extension_data_byte[ ] (five bytes): each TRUNCATED at the element that the unit ends
    in, and each picture concealed whole from the one before."""
    global runs
    sets = [('explicit', [(-1, 1)], [])]
    common = dict(num_sets=1, extra=[1, 0, 1, 1, 0, 1, 1], ext_bytes=[0x5a, 0xc3, 0x81, 0x7e, 0x24])
    head = [vps(), sps(sets=sets), pps(0, extra_bits=7, weighted=1, sh_ext=1),
            slice_nal(19, 0, 0, 2, **common)]
    units = list(head)
    damaged = list(head)
    adj = []
    for k in range(3):
        poc = k + 1
        whole = slice_nal(1, 0, poc, 1, rps_idx=0, num_refs=8, weights=True, **common)
        units.append(whole)
        runs = []
        slice_nal(1, 0, poc, 1, rps_idx=0, num_refs=8, weights=True, **common)
        cut, bit = run_cuts(whole, last_writer, [runs[k]])[0]
        damaged.append(cut)
        adj += ['err %d %d 0 0 %d' % (ERR_TRUNCATED, bit, len(damaged) - 1), 'drop %d' % poc,
                'conceal %d %d %d' % (poc, poc, poc - 1)]
    write(outdir, 'slice_runs', units, damaged=damaged, adj=adj)


def element_ranges(outdir):
    """Exp-Golomb elements whose range the standard bounds. With log2_max_pic_order_cnt_lsb_minus4 4, P pictures
    whose only long-term entry has delta_poc_msb_cycle_lt 2^30 and 2^24 + 1 (SYNTAX_RANGE at that element, a
    long code whose suffix the reader takes in a second cycle, and each picture concealed whole), and one at the
    bound of 2^24 that decodes. VPSs whose vps_max_dec_pic_buffering_minus1 or vps_max_num_reorder_pics falls
    from sub-layer 0 to sub-layer 1 (SYNTAX_RANGE at the value of sub-layer 1), and an SPS whose VUI has
    log2_max_mv_length_horizontal 16 and log2_max_mv_length_vertical 15, which passes, next to one whose
    vertical length is 16. A VPS whose second CPB has a bit rate no higher than the first's, and an SPS whose
    VUI gives its second CPB a larger size than the first (SYNTAX_RANGE at that element)."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(max_sub=1), sps(sets=sets, lt=[(0, 1)]), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    common = dict(num_sets=1, rps_idx=0, lt_present=True, num_lt_sps=1, lt_sps_count=0)
    units = list(head)
    damaged = list(head)
    adj = []
    for poc, cycle in ((1, 1 << 30), (2, (1 << 24) + 1)):
        units.append(slice_nal(1, 0, poc, 1, lt=[(5, 0, 1)], **common))
        damaged.append(slice_nal(1, 0, poc, 1, lt=[(5, 0, cycle)], **common))
        adj += ['err %d %d 0 0 %d' % (ERR_SYNTAX_RANGE, element_bit['msb_cycle'], len(damaged) - 1),
                'drop %d' % poc, 'conceal %d %d %d' % (poc, poc, poc - 1)]
    bound = slice_nal(1, 0, 3, 1, lt=[(5, 0, 1 << 24)], **common)
    units.append(bound)
    damaged.append(bound)
    checks = [(lambda: vps(max_sub=1, ordering=((4, 0), (3, 0))), 'vps_dec_buf'),
              (lambda: vps(max_sub=1, ordering=((4, 2), (4, 1))), 'vps_reorder'),
              (lambda: sps(1, sets=sets, vui=vui_hrd(0, mv_lengths=(15, 16))), 'mv_vertical'),
              (lambda: vps(max_sub=1, timing=True, bad_order='rate'), 'hrd_order'),
              (lambda: sps(1, sets=sets, vui=vui_hrd(0, bad_order='size')), 'hrd_order')]
    for make, element in checks:
        damaged.insert(len(head), make())
        adj = [line if not line.startswith('err') else
               ' '.join(line.split()[:-1] + [str(int(line.split()[-1]) + 1)]) for line in adj]
        adj.insert(0, 'err %d %d 0 0 %d' % (ERR_SYNTAX_RANGE, element_bit[element], len(head)))
    damaged.insert(len(head), sps(2, sets=sets, vui=vui_hrd(0, mv_lengths=(16, 15))))
    adj = [line if not line.startswith('err') else
           ' '.join(line.split()[:-1] + [str(int(line.split()[-1]) + 1)]) for line in adj]
    write(outdir, 'element_ranges', units, damaged=damaged, adj=adj)


def sps_pitch(outdir):
    """A 10-bit SPS 128 samples wide in a job whose pitch holds 128 bytes a row is UNSUPPORTED at
    bit_depth_chroma_minus8 and never written, so its picture names an SPS never received (PARAM_SET). Another SPS
    of that size arrives with a pitch of 256 bytes and is written, and the next job, whose pitch of 192 bytes is
    short again, refuses its picture at activation (UNSUPPORTED at slice_pic_parameter_set_id)."""
    refused = sps(sps_id=1, width=128, height=64, bit_depth=10)
    bit = element_bit['bd_chroma']
    s = sps(width=128, height=64, bit_depth=10)
    units = [vps(), refused, pps(1, sps_id=1), slice_nal(19, 1, 0, 2), vps(), s, pps(0), slice_nal(19, 0, 0, 2),
             slice_nal(19, 0, 0, 2)]
    write(outdir, 'sps_pitch', units,
          adj=['pitch 0 128', 'err %d %d 0 0 1' % (ERR_UNSUPPORTED, bit), 'err %d 18' % ERR_PARAM_SET, 'drop 0',
               'status 0 1', 'nowrite_sps 1', 'pitch 1 256', 'pitch 2 192', 'err %d 18' % ERR_UNSUPPORTED,
               'drop 2', 'status 2 1'])


def picture_constants(outdir):
    """Six pictures of two segments each, whose second segment differs from the first in one value that 7.4.7.1
    requires to be the same: no_output_of_prior_pics_flag, nal_unit_type, TemporalId, the RPS coded explicitly
    in place of the SPS set, pic_output_flag and slice_temporal_mvp_enabled_flag. Each is SLICE_ORDER and the
    segment is not sent. The reference stream has the first segments only."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [aud(), vps(), sps(sets=sets, tmvp=1), pps(0, output_flag=1)]

    def first(nal_type, poc, out=1, tmvp=1):
        if nal_type == 19:
            return slice_nal(19, 0, 0, 2, num_sets=1, output=out)
        return slice_nal(nal_type, 0, poc, 1, rps_idx=0, num_sets=1, output=out, tmvp=tmvp)

    def second(nal_type, poc, **kw):
        if nal_type == 19:
            return slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4, output=1, **kw)
        args = dict(rps_idx=0, num_sets=1, output=1, tmvp=1)
        args.update(kw)
        return slice_nal(nal_type, 0, poc, 1, address=8, addr_bits=4, **args)

    bad = [second(19, 0, no_output=1), with_header(second(1, 1), nal_type=0), with_header(second(1, 2), tid=1)]
    bits = [17, 1, 13]
    bad.append(second(1, 3, rps=sets[0]))
    bits.append(element_bit['rps'])
    bad.append(second(1, 4, output=0))
    bits.append(element_bit['output'])
    bad.append(second(1, 5, tmvp=0))
    bits.append(element_bit['tmvp'])
    firsts = [first(19, 0)] + [first(1, poc) for poc in range(1, 6)]
    units = list(head)
    damaged = list(head)
    adj = []
    for pic, (one, two, bit) in enumerate(zip(firsts, bad, bits)):
        if pic:
            units.append(aud())
            damaged.append(aud())
        units.append(one)
        damaged += [one, two]
        at = 0 if bit in (1, 13, 17) else 8
        adj += ['err %d %d %d %d %d' % (ERR_SLICE_ORDER, bit, at, at, len(damaged) - 1), 'endaddr %d 8' % pic]
    write(outdir, 'picture_constants', units, damaged=damaged, adj=adj)


def dependent_after_refused(outdir):
    """An IDR picture of segments at 0, 4 (dependent), 8 and 12 (dependent). Its first segment is repeated and
    the copy refused (SLICE_ORDER at bit 16), so the dependent segment at 4 is dropped without a record and the
    segments at 8 and 12 are decoded. In a P picture the independent segment at 8 names another PPS (SLICE_ORDER
    at slice_pic_parameter_set_id), so the dependent one at 12 is dropped. The reference stream has neither
    the copy nor the dropped segments."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [aud(), vps(), sps(sets=sets), pps(0, dependent=1), pps(1, dependent=1)]

    def seg(nal_type, poc, address, pps_id=0, dependent=None):
        if nal_type == 19:
            return slice_nal(19, pps_id, 0, 2, num_sets=1, address=address, addr_bits=4, dependent=dependent)
        return slice_nal(1, pps_id, poc, 1, rps_idx=0, num_sets=1, address=address, addr_bits=4,
                         dependent=dependent)

    idr = [seg(19, 0, 0), seg(19, 0, 4, dependent=1), seg(19, 0, 8, dependent=0), seg(19, 0, 12, dependent=1)]
    p1 = [seg(1, 1, 0), seg(1, 1, 4, dependent=1), seg(1, 1, 8, pps_id=1, dependent=0),
          seg(1, 1, 12, dependent=1)]
    units = head + [idr[0], idr[2], idr[3], aud(), p1[0], p1[1]]
    damaged = head + [idr[0], idr[0], idr[1], idr[2], idr[3], aud(), p1[0], p1[1], p1[2], p1[3]]
    write(outdir, 'dependent_after_refused', units, damaged=damaged,
          adj=['err %d 16 0 0 6' % ERR_SLICE_ORDER, 'err %d 17 0 0 13' % ERR_SLICE_ORDER,
               'endaddr 0 16', 'endaddr 4 8'])


def level_limits(outdir):
    """SPSs of an unused id that break a limit of their level or a cross-field limit, and VPSs that break theirs,
    each SYNTAX_RANGE at the element named and writing nothing: an undefined general_level_idc (in a VPS and an
    SPS), a width above the largest side of level 1, a picture above its MaxLumaPs, a DPB above its MaxDpbSize,
    conformance windows as wide and as high as the picture, CtbSizeY 8 and a cleared temporal_id_nesting_flag
    (in a VPS and an SPS) with one sub-layer."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1)]
    cases = [(lambda: vps(level=100), 'level'), (lambda: sps(1, sets=sets, level=100), 'level'),
             (lambda: sps(1, width=560, sets=sets, level=30), 'width'),
             (lambda: sps(1, width=256, height=160, sets=sets, level=30), 'height'),
             (lambda: sps(1, width=192, height=192, max_dec_minus1=6, sets=sets, level=30), 'dec_buf'),
             (lambda: sps(1, sets=sets, conf=(16, 16, 0, 0)), 'conf_right'),
             (lambda: sps(1, sets=sets, conf=(0, 0, 20, 12)), 'conf_bottom'),
             (lambda: sps(1, sets=sets, log2_ctb=3), 'diff_cb'),
             (lambda: vps(nesting=0), 'nesting'), (lambda: sps(1, sets=sets, nesting=0), 'nesting')]
    bad = []
    adj = []
    for make, element in cases:
        bad.append(make())
        adj.append('err %d %d 0 0 %d' % (ERR_SYNTAX_RANGE, element_bit[element], len(head) + len(bad) - 1))
    # the same limits met: level 1 at its largest picture, with a DPB of 6
    good = [sps(1, width=192, height=192, max_dec_minus1=5, sets=sets, level=30),
            sps(2, width=536, height=64, max_dec_minus1=5, sets=sets, level=30, conf=(8, 23, 4, 27))]
    p1 = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    write(outdir, 'level_limits', head + [p1], damaged=head + bad + good + [p1], adj=adj)


def first_header_fails(outdir):
    """The only slice of a stream's first picture fails at slice_type, after its PPS and SPS were activated, so
    the picture is concealed whole: mid-grey, with POC 1. The next IDR picture decodes. In the reference stream
    the first picture is the same IDR picture."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    head = [aud(), vps(), s, pps(0)]
    damaged = head + [slice_nal(19, 0, 0, 5, num_sets=1), aud(), idr]
    write(outdir, 'first_header_fails', head + [idr, aud(), idr], damaged=damaged,
          adj=['err %d 19 0 0 4' % ERR_SYNTAX_RANGE, 'drop 0', 'conceal_grey 0 1'])


def poc_in_dpb(outdir):
    """A P picture repeats the POC of the picture before it, which is still in the DPB: SLICE_ORDER at
    slice_pic_order_cnt_lsb, and the picture is concealed whole with the POC of the last picture plus one."""
    s = sps(sets=[('explicit', [(-1, 1)], [])])
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)]
    damaged = list(units)
    damaged[-1] = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)
    write(outdir, 'poc_in_dpb', units, damaged=damaged,
          adj=['err %d %d 0 0 5' % (ERR_SLICE_ORDER, element_bit['poc_lsb']), 'drop 2', 'conceal 2 2 1'])


def reference_temporal_id(outdir):
    """A picture of TemporalId 0 names in RefPicSetStCurrBefore a picture of TemporalId 1: REF_MISSING at
    short_term_ref_pic_set_sps_flag, and its list entry takes the concealment reference, which is not the
    picture of TemporalId 1. The reference stream has the same pictures; only the lists differ."""
    sets = [('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], [])]
    units = [vps(max_sub=1), sps(sets=sets, max_sub=1), pps(0), slice_nal(19, 0, 0, 2, num_sets=2),
             with_header(slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=2), tid=1),
             slice_nal(1, 0, 2, 1, rps_idx=1, num_sets=2, num_refs=2)]
    write(outdir, 'reference_temporal_id', units,
          adj=['err %d %d 0 0 5' % (ERR_REF_MISSING, rps_flag_bit(1, 0, 1)), 'listpoc 2 0 0 0'])


def collocated_picture(outdir):
    """The second segment of a P picture with TMVP names another collocated picture than the first:
    SLICE_ORDER at collocated_ref_idx, and the segment is not sent."""
    sets = [('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], [])]
    head = [aud(), vps(), sps(sets=sets, tmvp=1), pps(0), slice_nal(19, 0, 0, 2, num_sets=2), aud(),
            slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=2, tmvp=1), aud()]
    first = slice_nal(1, 0, 2, 1, rps_idx=1, num_sets=2, num_refs=2, tmvp=1, col_idx=0)
    second = slice_nal(1, 0, 2, 1, rps_idx=1, num_sets=2, num_refs=2, tmvp=1, col_idx=1, address=8, addr_bits=4)
    write(outdir, 'collocated_picture', head + [first], damaged=head + [first, second],
          adj=['err %d %d 8 8 %d' % (ERR_SLICE_ORDER, element_bit['col_idx'], len(head) + 1), 'endaddr 2 8'])


def leading_trailing_poc(outdir):
    """After a CRA picture of POC 8 that starts the stream, a trailing picture of POC 5 and a RADL picture of
    POC 9 break the order of POCs around their IRAP picture: SLICE_ORDER at slice_pic_order_cnt_lsb for each,
    and each is concealed whole, with the POC of the last picture plus one. All pictures are intra."""
    empty = ('explicit', [], [])
    head = [aud(), vps(), sps(), pps(0), slice_nal(21, 0, 8, 2, rps=empty), aud()]
    trailing = slice_nal(1, 0, 5, 2, rps=empty)
    bit = element_bit['poc_lsb']
    leading = slice_nal(7, 0, 9, 2, rps=empty)
    units = head + [slice_nal(1, 0, 9, 2, rps=empty), aud(), slice_nal(1, 0, 10, 2, rps=empty)]
    damaged = head + [trailing, aud(), leading]
    write(outdir, 'leading_trailing_poc', units, damaged=damaged,
          adj=['err %d %d 0 0 6' % (ERR_SLICE_ORDER, bit), 'err %d %d 0 0 8' % (ERR_SLICE_ORDER, bit),
               'drop 1', 'drop 2', 'conceal 1 9 8', 'conceal 2 10 9'])


def rps_size(outdir):
    """With sps_max_dec_pic_buffering_minus1 2, a P picture names two short-term pictures and one long-term
    picture: SYNTAX_RANGE at num_long_term_pics, and the picture is concealed whole. In the reference stream it
    has the two short-term pictures only."""
    sets = [('explicit', [(-1, 1)], []), ('explicit', [(-1, 1), (-2, 1)], [])]
    s = sps(sets=sets, lt=[(0, 1)], max_dec_minus1=2)
    common = dict(num_sets=2, lt_present=True, num_lt_sps=1)
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=2),
             slice_nal(1, 0, 1, 1, rps_idx=0, **common),
             slice_nal(1, 0, 2, 1, rps_idx=1, num_refs=2, **common)]
    damaged = list(units)
    damaged[-1] = slice_nal(1, 0, 2, 1, rps_idx=1, num_refs=2, lt=[(0, 1)], **common)
    write(outdir, 'rps_size', units, damaged=damaged,
          adj=['err %d %d 0 0 5' % (ERR_SYNTAX_RANGE, element_bit['num_lt_pics']), 'drop 2', 'conceal 2 2 1'])


def irap_stream(irap_type, irap_rps=None, sets=(), lt_sps=(), lt=(), lt_sps_count=0, start=False, split=False):
    """16x16 pictures with MaxPicOrderCntLsb 16: an IDR picture of POC 0, a TRAIL_R P picture of POC 4, the I
    picture of POC 8 with nal_unit_type irap_type and the RPS given (the SPS's first set when irap_rps is None),
    and a TRAIL_R P picture of POC 12. The P pictures use {-4, used} from the slice header. With start the stream
    begins at the picture of POC 8. With split the pictures are 32x16, and the picture of POC 8 is two slices, one
    for each CTB. Returns the units and the index of that picture's first unit."""
    previous = ('explicit', [(-4, 1)], [])
    common = dict(log2_poc=4, num_sets=len(sets))
    if lt_sps:
        common.update(lt_present=True, num_lt_sps=len(lt_sps))
    head = [vps(), sps(width=32 if split else 16, height=16, log2_poc=4, sets=sets, lt=lt_sps), pps(0)]
    if not start:
        head += [slice_nal(19, 0, 0, 2, **common), slice_nal(1, 0, 4, 1, rps=previous, **common)]
    irap = [slice_nal(irap_type, 0, 8, 2, rps=irap_rps, lt=lt, lt_sps_count=lt_sps_count, **common)]
    if split:
        irap.append(slice_nal(irap_type, 0, 8, 2, rps=irap_rps, lt=lt, lt_sps_count=lt_sps_count, address=1,
                              addr_bits=1, **common))
    return head + irap + [slice_nal(1, 0, 12, 1, rps=previous, **common)], len(head)


# detail of the record of a BLA or CRA picture with a current reference, as the Errors section of the nv_hdr
# document gives it
IRAP_REFS_DETAIL = 80


def irap_used(outdir, name, irap_type, missing=None, **stream):
    """A BLA or CRA picture whose RPS marks an entry as used: SYNTAX_RANGE at its short_term_ref_pic_set_sps_flag,
    followed by REF_MISSING at the same bit when the picture holds nothing for the entry of POC missing, and the
    picture is decoded."""
    units, at = irap_stream(irap_type, **stream)
    bit = rps_flag_bit(irap_type, 0, 2, log2_poc=4)
    adj = ['err %d %d 0 0 %d %d' % (ERR_SYNTAX_RANGE, bit, at, IRAP_REFS_DETAIL)]
    if missing is not None:
        adj.append('err %d %d 0 0 %d %d' % (ERR_REF_MISSING, bit, at, missing & 0xff))
    write(outdir, name, units, adj=adj)


def irap_current(outdir):
    """NumPicTotalCurr of BLA and CRA pictures: streams whose picture of POC 8 has an entry used by it, and two
    without one."""
    used = ('explicit', [(-4, 1)], [])
    irap_used(outdir, 'cra_used_slice_rps', 21, irap_rps=used)
    irap_used(outdir, 'cra_used_sps_rps', 21, sets=[used])
    irap_used(outdir, 'bla_used', 16, missing=4, irap_rps=used)
    irap_used(outdir, 'bla_w_radl_used', 17, missing=4, irap_rps=used)
    irap_used(outdir, 'bla_n_lp_used', 18, missing=4, irap_rps=used)
    irap_used(outdir, 'cra_first_used', 21, missing=4, irap_rps=used, start=True)
    irap_used(outdir, 'cra_used_two_entries', 21, irap_rps=('explicit', [(-4, 1), (-8, 1)], []))

    # one record for the picture, from its first slice, though the second slice repeats the RPS
    irap_used(outdir, 'cra_used_two_slices', 21, irap_rps=used, split=True)

    # long-term entries for POC 4, with POC 0 kept short-term and not used. sps() sets long_term_ref_pics_present_flag
    # only with candidates, so the first candidate is one that no slice names.
    unused = ('explicit', [(-8, 0)], [])
    irap_used(outdir, 'cra_used_long_term', 21, irap_rps=unused, lt_sps=[(2, 0)], lt=[(4, 1)])
    irap_used(outdir, 'cra_used_long_term_sps', 21, irap_rps=unused, lt_sps=[(2, 0), (4, 1)], lt=[(1, 1)],
              lt_sps_count=1)

    # every entry not used, short-term and long-term alike
    units, _ = irap_stream(21, irap_rps=unused, lt_sps=[(2, 0)], lt=[(4, 0)])
    write(outdir, 'cra_none_used', units)

    # an IDR picture in place of the CRA picture, so the P picture after it has POC 4
    units, at = irap_stream(21, irap_rps=unused)
    units[at] = slice_nal(19, 0, 0, 2, log2_poc=4)
    units[at + 1] = slice_nal(1, 0, 4, 1, log2_poc=4, rps=('explicit', [(-4, 1)], []))
    write(outdir, 'idr_mid_stream', units)


def pps_change_in_picture(outdir):
    """The picture's PPS is sent with another init_qp after the first of three segments of a P picture. The second
    segment fails at its slice_pic_parameter_set_id, the third, which names another PPS, fails there as
    SLICE_ORDER, and the next picture decodes with the new content. In the reference stream the new PPS follows
    the P picture's first segment, which is then its last."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [aud(), vps(), sps(sets=sets), pps(0), pps(1), slice_nal(19, 0, 0, 2, num_sets=1),
            slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4), aud(),
            slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    second = slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4)
    third = slice_nal(1, 1, 1, 1, rps_idx=0, num_sets=1, address=12, addr_bits=4)
    tail = [aud(), slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1),
            slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4)]
    units = head + [pps(0, init_qp=3)] + tail
    damaged = head + [pps(0, init_qp=3), second, third] + tail
    write(outdir, 'pps_change_in_picture', units, damaged=damaged,
          adj=['err %d 17 0 0 %d' % (ERR_PARAM_SET, len(head) + 1),
               'err %d 17 0 0 %d' % (ERR_SLICE_ORDER, len(head) + 2), 'endaddr 2 8'])


def pps_change_in_idr(outdir):
    """The picture's PPS is sent with scaling lists between the first and second of three segments of an IDR
    picture, and once more with its first content before the third, a dependent segment. Both later segments
    fail, at bit 18 after no_output_of_prior_pics_flag."""
    sets = [('explicit', [(-1, 1)], [])]
    head = [aud(), vps(), sps(sets=sets, scaling_enabled=True), pps(0, dependent=1),
            slice_nal(19, 0, 0, 2, num_sets=1)]
    second = slice_nal(19, 0, 0, 2, num_sets=1, address=4, addr_bits=4, dependent=0)
    third = slice_nal(19, 0, 0, 2, num_sets=1, address=12, addr_bits=4, dependent=1)
    tail = [aud(), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    units = head + [pps(0, scaling=5, dependent=1), pps(0, dependent=1)] + tail
    damaged = head + [pps(0, scaling=5, dependent=1), second, pps(0, dependent=1), third] + tail
    write(outdir, 'pps_change_in_idr', units, damaged=damaged,
          adj=['err %d 18 0 0 %d' % (ERR_PARAM_SET, len(head) + 1),
               'err %d 18 0 0 %d' % (ERR_PARAM_SET, len(head) + 3), 'endaddr 0 4'])


def pps_resent_in_picture(outdir):
    """The picture's PPS is sent again with the same content between the segments of an IDR and a P picture."""
    sets = [('explicit', [(-1, 1)], [])]
    same = pps(0, scaling=7)
    units = [aud(), vps(), sps(sets=sets, scaling_enabled=True), same, slice_nal(19, 0, 0, 2, num_sets=1), same,
             slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4), aud(),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1), same, same,
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4)]
    write(outdir, 'pps_resent_in_picture', units)


def pps_change_between_pictures(outdir):
    """The picture's PPS is sent with other content after the last segment of a P picture in its access unit,
    and again at the start of the next one: no error, and each following picture decodes with the new content."""
    sets = [('explicit', [(-1, 1)], [])]
    units = [aud(), vps(), sps(sets=sets), pps(0), slice_nal(19, 0, 0, 2, num_sets=1),
             slice_nal(19, 0, 0, 2, num_sets=1, address=8, addr_bits=4), aud(),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4), pps(0, init_qp=-4), aud(),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1),
             slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4), aud(), pps(0, init_qp=5),
             slice_nal(1, 0, 3, 1, rps_idx=0, num_sets=1),
             slice_nal(1, 0, 3, 1, rps_idx=0, num_sets=1, address=8, addr_bits=4)]
    write(outdir, 'pps_change_between_pictures', units)


def sps_vui_change_mid_cvs(outdir):
    """The active SPS is sent again before a P picture with another vui_time_scale and nothing else changed:
    PARAM_SET, and the P picture concealed. In the reference stream the new SPS comes with the IDR picture."""
    sets = [('explicit', [(-1, 1)], [])]
    old, new = sps(sets=sets, vui=vui_hrd(0)), sps(sets=sets, vui=vui_hrd(0, time_scale=25000))
    head = [vps(), old, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1)]
    p2 = slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)
    idr = slice_nal(19, 0, 0, 2, num_sets=1)
    write(outdir, 'sps_vui_change_mid_cvs', head + [p2, new, idr], damaged=head + [new, p2, idr],
          adj=['err %d 17 0 0 6' % ERR_PARAM_SET, 'drop 2', 'conceal 2 2 1'])


def sps_vui_resent(outdir):
    """The active SPS, with a VUI and its hrd_parameters( ), is sent again with the same content before a P
    picture."""
    s = sps(sets=[('explicit', [(-1, 1)], [])], vui=vui_hrd(0))
    units = [vps(), s, pps(0), slice_nal(19, 0, 0, 2, num_sets=1), slice_nal(1, 0, 1, 1, rps_idx=0, num_sets=1),
             s, slice_nal(1, 0, 2, 1, rps_idx=0, num_sets=1)]
    write(outdir, 'sps_vui_resent', units)


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    sps_largest(outdir)
    pps_neighbour(outdir)
    sps_too_big(outdir)
    tiles_sps_change(outdir)
    lost_header(outdir)
    missing_ref(outdir)
    duplicate_slice(outdir)
    truncated_header(outdir)
    repeated_segment(outdir)
    segments(outdir)
    tb_sizes(outdir)
    hrd_vps(outdir)
    hrd_vui(outdir)
    wide_sps(outdir)
    sps_change_mid_cvs(outdir)
    sps_resent(outdir)
    sps_change_at_idr(outdir)
    segment_after_failed_first(outdir)
    first_flag_cleared(outdir)
    temporal_id_zero(outdir)
    temporal_id_rules(outdir)
    slice_alignment(outdir)
    trailing_bits(outdir)
    picture_constants(outdir)
    pps_range_extension(outdir)
    sps_pitch(outdir)
    pps_truncated_flags(outdir)
    layer_id(outdir)
    vps_missing(outdir)
    ptl_truncated(outdir)
    sps_range_flags(outdir)
    element_runs(outdir)
    slice_runs(outdir)
    element_ranges(outdir)
    grey_entries(outdir)
    generated_kept(outdir)
    full_dpb_conceal(outdir)
    full_dpb_decoded(outdir)
    dependent_after_refused(outdir)
    level_limits(outdir)
    first_header_fails(outdir)
    poc_in_dpb(outdir)
    reference_temporal_id(outdir)
    collocated_picture(outdir)
    leading_trailing_poc(outdir)
    rps_size(outdir)
    pps_change_in_picture(outdir)
    pps_change_in_idr(outdir)
    pps_resent_in_picture(outdir)
    pps_change_between_pictures(outdir)
    sps_vui_change_mid_cvs(outdir)
    sps_vui_resent(outdir)
    irap_current(outdir)


if __name__ == '__main__':
    main()
