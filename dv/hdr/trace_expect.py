#!/usr/bin/env python3
"""Expected slice-stream values for the nv_hdr testbench.

Reads the header trace that ffmpeg prints with
  ffmpeg -i clip.hevc -c copy -bsf:v trace_headers -f null -
and derives, from the parsed syntax elements and the HEVC standard (ITU-T H.265 clauses 7.4, 8.3.1,
8.3.2 and 8.3.4), the picture and slice parameters that nv_hdr must send. Usage:
  trace_expect.py TRACE_LOG OUTPUT
Output lines (decimal fields, one record per line):
  P poc width height log2_ctb log2_min_cb bd_luma bd_chroma scaling sao amp pcm tiles wpp sign_hiding
    cu_qp_delta transform_skip transquant_bypass cip weighted_pred weighted_bipred tmvp strong size_ctbs
    log2_min_tb log2_max_tb max_th_depth_inter max_th_depth_intra
  X <2000 hex digits>                      coded scaling lists, when enabled
  T cols rows col_start... row_start...    tile starts in CTBs, when tiles are enabled
  S first addr_ts dependent type qp cb cr sao_luma sao_chroma dbk_disabled beta tc lf_across tmvp col_l0
    col_idx mvd_l1_zero cabac_init_type max_merge num_l0 num_l1 num_entry offset_len end_addr data_bit
  L list count poc...                      reference list as POCs
  R count poc present...                   RefPicSetStCurrBefore, StCurrAfter and LtCurr, with 0 for a missing picture
  W list idx luma_weight luma_offset cb_weight cb_offset cr_weight cr_offset
  E count offset...                        entry_point_offset_minus1 + 1
  K count                                  pictures skipped as RASL pictures of a CRA that starts the stream
"""
import re
import sys

LINE = re.compile(r'^\[trace_headers @ [0-9a-fx]+\]\s+(\d+)\s+(\S+)\s+[01]+\s+=\s+(-?\d+)\s*$')
HEAD = re.compile(r'^\[trace_headers @ [0-9a-fx]+\]\s+([A-Za-z].*)$')

DEFAULT_INTRA = [16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 17, 16, 17, 16, 17, 18, 17, 18, 18, 17, 18, 21, 19,
                 20, 21, 20, 19, 21, 24, 22, 22, 24, 24, 22, 22, 24, 25, 25, 27, 30, 27, 25, 25, 29, 31, 35,
                 35, 31, 29, 36, 41, 44, 41, 36, 47, 54, 54, 47, 65, 70, 65, 88, 88, 115]
DEFAULT_INTER = [16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 17, 17, 17, 17, 17, 18, 18, 18, 18, 18, 18, 20, 20,
                 20, 20, 20, 20, 20, 24, 24, 24, 24, 24, 24, 24, 24, 25, 25, 25, 25, 25, 25, 25, 28, 28, 28,
                 28, 28, 28, 33, 33, 33, 33, 33, 41, 41, 41, 41, 54, 54, 54, 71, 71, 91]


def read_units(path):
    """List of (kind, [(bit, name, value)]) for every header after the first packet."""
    units = []
    started = False
    current = None
    with open(path, errors='replace') as log:
        for raw in log:
            raw = raw.rstrip('\n')
            if raw.startswith('Packet:') or ' Packet:' in raw:
                started = True
                continue
            m = LINE.match(raw)
            if m:
                if current is not None:
                    current[1].append((int(m.group(1)), m.group(2), int(m.group(3))))
                continue
            h = HEAD.match(raw)
            if h:
                title = h.group(1).strip()
                if not started or title.startswith('Extradata'):
                    current = None
                    continue
                current = (title, [])
                units.append(current)
    return units


class Cursor:
    def __init__(self, fields):
        self.fields = fields
        self.i = 0

    def peek(self):
        return self.fields[self.i][1] if self.i < len(self.fields) else None

    def take(self, name=None):
        bit, field, value = self.fields[self.i]
        base = field.split('[')[0]
        if name is not None and base != name:
            raise ValueError(f'expected {name}, found {field} at bit {bit}')
        self.i += 1
        return value

    def take_any(self, names):
        base = self.peek().split('[')[0] if self.peek() else None
        if base not in names:
            raise ValueError(f'expected one of {names}, found {self.peek()}')
        return self.take()

    def opt(self, name, default=0):
        if self.peek() is not None and self.peek().split('[')[0] == name:
            return self.take(name)
        return default

    def last_bit(self):
        return self.fields[self.i - 1][0]


def st_rps(cur, idx, num_sets, sets, in_slice):
    inter = cur.take('inter_ref_pic_set_prediction_flag') if idx != 0 else 0
    if inter:
        delta_idx = cur.take('delta_idx_minus1') + 1 if idx == num_sets else 1
        sign = cur.take('delta_rps_sign')
        delta_rps = (1 - 2 * sign) * (cur.take('abs_delta_rps_minus1') + 1)
        ref = sets[idx - delta_idx]
        n_ref = len(ref['s0']) + len(ref['s1'])
        used = []
        use_delta = []
        for _ in range(n_ref + 1):
            u = cur.take('used_by_curr_pic_flag')
            d = cur.take('use_delta_flag') if not u else 1
            used.append(u)
            use_delta.append(d)
        nneg = len(ref['s0'])
        s0, s1 = [], []
        for j in range(len(ref['s1']) - 1, -1, -1):
            d = ref['s1'][j][0] + delta_rps
            if d < 0 and use_delta[nneg + j]:
                s0.append((d, used[nneg + j]))
        if delta_rps < 0 and use_delta[n_ref]:
            s0.append((delta_rps, used[n_ref]))
        for j in range(nneg):
            d = ref['s0'][j][0] + delta_rps
            if d < 0 and use_delta[j]:
                s0.append((d, used[j]))
        for j in range(nneg - 1, -1, -1):
            d = ref['s0'][j][0] + delta_rps
            if d > 0 and use_delta[j]:
                s1.append((d, used[j]))
        if delta_rps > 0 and use_delta[n_ref]:
            s1.append((delta_rps, used[n_ref]))
        for j in range(len(ref['s1'])):
            d = ref['s1'][j][0] + delta_rps
            if d > 0 and use_delta[nneg + j]:
                s1.append((d, used[nneg + j]))
        return {'s0': s0, 's1': s1}
    nneg = cur.take('num_negative_pics')
    npos = cur.take('num_positive_pics')
    s0, s1 = [], []
    poc = 0
    for _ in range(nneg):
        poc -= cur.take('delta_poc_s0_minus1') + 1
        s0.append((poc, cur.take('used_by_curr_pic_s0_flag')))
    poc = 0
    for _ in range(npos):
        poc += cur.take('delta_poc_s1_minus1') + 1
        s1.append((poc, cur.take('used_by_curr_pic_s1_flag')))
    return {'s0': s0, 's1': s1}


def scaling_data(cur):
    lists = {}
    dcs = {}
    for size in range(4):
        for matrix in range(0, 6, 3 if size == 3 else 1):
            num = 16 if size == 0 else 64
            if not cur.take('scaling_list_pred_mode_flag'):
                delta = cur.take('scaling_list_pred_matrix_id_delta')
                if delta == 0:
                    lists[(size, matrix)] = default_list(size, matrix)
                    dcs[(size, matrix)] = 16
                else:
                    ref = matrix - delta * (3 if size == 3 else 1)
                    lists[(size, matrix)] = list(lists[(size, ref)])
                    dcs[(size, matrix)] = dcs.get((size, ref), 16)
            else:
                nxt = 8
                if size > 1:
                    dc = cur.take_any(['scaling_list_dc_coef_minus8']) + 8
                    dcs[(size, matrix)] = dc
                    nxt = dc
                coefs = []
                for _ in range(num):
                    nxt = (nxt + cur.take_any(['scaling_list_delta_coef', 'scaling_list_delta_coeff']) + 256) % 256
                    coefs.append(nxt)
                lists[(size, matrix)] = coefs
    return lists, dcs


def boundaries(count, total, uniform, sizes):
    """Tile column or row starts of 6.5.1, one per tile."""
    starts = []
    for i in range(count):
        if uniform:
            starts.append(i * total // count)
        else:
            starts.append(sum(sizes[:i]))
    return starts


def rs_to_ts(addr, sps, pps):
    """CtbAddrRsToTs of 6.5.1."""
    w = sps['wctb']
    cols = boundaries(pps['cols'], sps['wctb'], pps['uniform'], pps['col_w']) + [sps['wctb']]
    rows = boundaries(pps['rows'], sps['hctb'], pps['uniform'], pps['row_h']) + [sps['hctb']]
    x, y = addr % w, addr // w
    tx = max(i for i in range(pps['cols']) if cols[i] <= x)
    ty = max(j for j in range(pps['rows']) if rows[j] <= y)
    ts = 0
    for i in range(tx):
        ts += (rows[ty + 1] - rows[ty]) * (cols[i + 1] - cols[i])
    for j in range(ty):
        ts += w * (rows[j + 1] - rows[j])
    ts += (y - rows[ty]) * (cols[tx + 1] - cols[tx]) + x - cols[tx]
    return ts


def default_list(size, matrix):
    if size == 0:
        return [16] * 16
    return list(DEFAULT_INTRA if matrix < 3 else DEFAULT_INTER)


def default_lists():
    lists, dcs = {}, {}
    for size in range(4):
        for matrix in range(0, 6, 3 if size == 3 else 1):
            lists[(size, matrix)] = default_list(size, matrix)
            dcs[(size, matrix)] = 16
    return lists, dcs


def coded_bytes(lists, dcs):
    out = []
    for size in range(4):
        for matrix in range(0, 6, 3 if size == 3 else 1):
            out += lists[(size, matrix)]
    for matrix in range(6):
        out.append(dcs[(2, matrix)])
    out.append(dcs[(3, 0)])
    out.append(dcs[(3, 3)])
    return out


def skip_ptl(cur, max_sub):
    for name in ['general_profile_space', 'general_tier_flag', 'general_profile_idc']:
        cur.take(name)
    while cur.peek() is not None and cur.peek().split('[')[0] != 'general_level_idc':
        cur.take()
    cur.take('general_level_idc')
    present = []
    for _ in range(max_sub):
        present.append((cur.take('sub_layer_profile_present_flag'), cur.take('sub_layer_level_present_flag')))
    while cur.peek() is not None and cur.peek().split('[')[0] not in ('sps_seq_parameter_set_id',):
        if cur.peek().startswith('sub_layer') or cur.peek().startswith('reserved_zero_2bits'):
            cur.take()
        else:
            break


def parse_sps(fields):
    cur = Cursor(fields)
    while cur.peek().split('[')[0] != 'sps_max_sub_layers_minus1':
        cur.take()
    max_sub = cur.take('sps_max_sub_layers_minus1')
    cur.take('sps_temporal_id_nesting_flag')
    skip_ptl(cur, max_sub)
    sps = {}
    sps['id'] = cur.take('sps_seq_parameter_set_id')
    cur.take('chroma_format_idc')
    sps['width'] = cur.take('pic_width_in_luma_samples')
    sps['height'] = cur.take('pic_height_in_luma_samples')
    if cur.take('conformance_window_flag'):
        for _ in range(4):
            cur.take()
    sps['bd_luma'] = cur.take('bit_depth_luma_minus8') + 8
    sps['bd_chroma'] = cur.take('bit_depth_chroma_minus8') + 8
    sps['log2_max_poc_lsb'] = cur.take('log2_max_pic_order_cnt_lsb_minus4') + 4
    ordering = cur.take('sps_sub_layer_ordering_info_present_flag')
    for i in range(0 if ordering else max_sub, max_sub + 1):
        sps['max_dec_minus1'] = cur.take('sps_max_dec_pic_buffering_minus1')
        cur.take('sps_max_num_reorder_pics')
        cur.take('sps_max_latency_increase_plus1')
    sps['log2_min_cb'] = cur.take('log2_min_luma_coding_block_size_minus3') + 3
    sps['log2_ctb'] = sps['log2_min_cb'] + cur.take('log2_diff_max_min_luma_coding_block_size')
    sps['log2_min_tb'] = cur.take('log2_min_luma_transform_block_size_minus2') + 2
    sps['log2_max_tb'] = sps['log2_min_tb'] + cur.take('log2_diff_max_min_luma_transform_block_size')
    sps['th_inter'] = cur.take('max_transform_hierarchy_depth_inter')
    sps['th_intra'] = cur.take('max_transform_hierarchy_depth_intra')
    sps['scaling'] = cur.take('scaling_list_enabled_flag')
    sps['lists'] = None
    if sps['scaling']:
        if cur.take('sps_scaling_list_data_present_flag'):
            sps['lists'] = scaling_data(cur)
        else:
            sps['lists'] = default_lists()
    sps['amp'] = cur.take('amp_enabled_flag')
    sps['sao'] = cur.take('sample_adaptive_offset_enabled_flag')
    sps['pcm'] = cur.take('pcm_enabled_flag')
    if sps['pcm']:
        for _ in range(5):
            cur.take()
    num = cur.take('num_short_term_ref_pic_sets')
    sps['sets'] = []
    for i in range(num):
        sps['sets'].append(st_rps(cur, i, num, sps['sets'], False))
    sps['lt'] = []
    sps['lt_present'] = cur.take('long_term_ref_pics_present_flag')
    if sps['lt_present']:
        for _ in range(cur.take('num_long_term_ref_pics_sps')):
            sps['lt'].append((cur.take('lt_ref_pic_poc_lsb_sps'), cur.take('used_by_curr_pic_lt_sps_flag')))
    sps['tmvp'] = cur.take('sps_temporal_mvp_enabled_flag')
    sps['strong'] = cur.take('strong_intra_smoothing_enabled_flag')
    ctb = 1 << sps['log2_ctb']
    sps['wctb'] = (sps['width'] + ctb - 1) // ctb
    sps['hctb'] = (sps['height'] + ctb - 1) // ctb
    sps['size'] = sps['wctb'] * sps['hctb']
    return sps


def parse_pps(fields):
    cur = Cursor(fields)
    while cur.peek() != 'pps_pic_parameter_set_id':
        cur.take()
    p = {}
    p['id'] = cur.take('pps_pic_parameter_set_id')
    p['sps'] = cur.take('pps_seq_parameter_set_id')
    p['dep'] = cur.take('dependent_slice_segments_enabled_flag')
    p['output_flag'] = cur.take('output_flag_present_flag')
    p['extra'] = cur.take('num_extra_slice_header_bits')
    p['sdh'] = cur.take('sign_data_hiding_enabled_flag')
    p['cabac_init'] = cur.take('cabac_init_present_flag')
    p['l0'] = cur.take('num_ref_idx_l0_default_active_minus1') + 1
    p['l1'] = cur.take('num_ref_idx_l1_default_active_minus1') + 1
    p['init_qp'] = cur.take('init_qp_minus26') + 26
    p['cip'] = cur.take('constrained_intra_pred_flag')
    p['tskip'] = cur.take('transform_skip_enabled_flag')
    p['cuqpd'] = cur.take('cu_qp_delta_enabled_flag')
    if p['cuqpd']:
        cur.take('diff_cu_qp_delta_depth')
    p['cb'] = cur.take('pps_cb_qp_offset')
    p['cr'] = cur.take('pps_cr_qp_offset')
    p['chroma_offsets'] = cur.take('pps_slice_chroma_qp_offsets_present_flag')
    p['wp'] = cur.take('weighted_pred_flag')
    p['wbp'] = cur.take('weighted_bipred_flag')
    p['tqb'] = cur.take('transquant_bypass_enabled_flag')
    p['tiles'] = cur.take('tiles_enabled_flag')
    p['wpp'] = cur.take('entropy_coding_sync_enabled_flag')
    p['cols'] = p['rows'] = 1
    p['uniform'] = 1
    p['col_w'] = []
    p['row_h'] = []
    if p['tiles']:
        p['cols'] = cur.take('num_tile_columns_minus1') + 1
        p['rows'] = cur.take('num_tile_rows_minus1') + 1
        p['uniform'] = cur.take('uniform_spacing_flag')
        if not p['uniform']:
            p['col_w'] = [cur.take('column_width_minus1') + 1 for _ in range(p['cols'] - 1)]
            p['row_h'] = [cur.take('row_height_minus1') + 1 for _ in range(p['rows'] - 1)]
        cur.take('loop_filter_across_tiles_enabled_flag')
    p['lf_across'] = cur.take('pps_loop_filter_across_slices_enabled_flag')
    p['dbk_override'] = 0
    p['dbk_disabled'] = 0
    p['beta'] = 0
    p['tc'] = 0
    if cur.take('deblocking_filter_control_present_flag'):
        p['dbk_override'] = cur.take('deblocking_filter_override_enabled_flag')
        p['dbk_disabled'] = cur.take('pps_deblocking_filter_disabled_flag')
        if not p['dbk_disabled']:
            p['beta'] = cur.take('pps_beta_offset_div2')
            p['tc'] = cur.take('pps_tc_offset_div2')
    p['lists'] = scaling_data(cur) if cur.take('pps_scaling_list_data_present_flag') else None
    p['lists_mod'] = cur.take('lists_modification_present_flag')
    cur.take('log2_parallel_merge_level_minus2')
    p['ext'] = cur.take('slice_segment_header_extension_present_flag')
    return p


class Decoder:
    def __init__(self, out):
        self.out = out
        self.sps = {}
        self.pps = {}
        self.prev_tid0 = 0
        self.first = True
        self.dpb = []
        self.pic = None
        self.pending = None
        self.skipped = 0

    def flush_slice(self, end_addr):
        if self.pending is not None:
            line, rest = self.pending
            self.out.append(line.replace('END', str(end_addr)))
            self.out.extend(rest)
            self.pending = None

    def slice(self, nal_type, tid, fields):
        if 16 <= nal_type <= 23:
            self.rasl_skip = (nal_type in (16, 17, 18, 19, 20)) or (nal_type == 21 and self.first)
        if nal_type in (8, 9) and getattr(self, 'rasl_skip', False):
            if any(n == 'first_slice_segment_in_pic_flag' and v == 1 for _, n, v in fields):
                self.skipped += 1
            return
        cur = Cursor(fields)
        while cur.peek() != 'first_slice_segment_in_pic_flag':
            cur.take()
        first = cur.take('first_slice_segment_in_pic_flag')
        irap = 16 <= nal_type <= 23
        if irap:
            cur.take('no_output_of_prior_pics_flag')
        pps = self.pps[cur.take('slice_pic_parameter_set_id')]
        sps = self.sps[pps['sps']]
        addr = 0
        dep = 0
        if not first:
            if pps['dep']:
                dep = cur.take('dependent_slice_segment_flag')
            addr = cur.take('slice_segment_address')
        if first:
            self.flush_slice(self.pic['size'] if self.pic else 0)
        else:
            self.flush_slice(rs_to_ts(addr, sps, pps))
        if dep:
            sh = dict(self.last_sh)
        else:
            sh = {}
            for _ in range(pps['extra']):
                cur.take()
            sh['type'] = cur.take('slice_type')
            if pps['output_flag']:
                cur.take('pic_output_flag')
            idr = nal_type in (19, 20)
            lsb = 0
            sets = []
            lts = []
            sh['tmvp'] = 0
            if not idr:
                lsb = cur.take('slice_pic_order_cnt_lsb')
                if not cur.take('short_term_ref_pic_set_sps_flag'):
                    rps = st_rps(cur, len(sps['sets']), len(sps['sets']), sps['sets'], True)
                else:
                    idx = cur.opt('short_term_ref_pic_set_idx', 0)
                    rps = sps['sets'][idx]
                sets = rps
                if sps['lt_present']:
                    n_sps = cur.take('num_long_term_sps') if sps['lt'] else 0
                    n_pics = cur.take('num_long_term_pics')
                    cycle = 0
                    for i in range(n_sps + n_pics):
                        if i < n_sps:
                            lsb_lt, used = sps['lt'][cur.opt('lt_idx_sps', 0)]
                        else:
                            lsb_lt = cur.take('poc_lsb_lt')
                            used = cur.take('used_by_curr_pic_lt_flag')
                        msb = cur.take('delta_poc_msb_present_flag')
                        if i == 0 or i == n_sps:
                            cycle = 0
                        if msb:
                            cycle += cur.take('delta_poc_msb_cycle_lt')
                        lts.append((lsb_lt, used, msb, cycle))
                if sps['tmvp']:
                    sh['tmvp'] = cur.take('slice_temporal_mvp_enabled_flag')
            # 8.3.1
            max_lsb = 1 << sps['log2_max_poc_lsb']
            no_rasl = idr or 16 <= nal_type <= 18 or (nal_type == 21 and self.first)
            if irap and no_rasl:
                msb_poc = 0
            else:
                prev_lsb = self.prev_tid0 & (max_lsb - 1)
                prev_msb = self.prev_tid0 - prev_lsb
                if lsb < prev_lsb and prev_lsb - lsb >= max_lsb // 2:
                    msb_poc = prev_msb + max_lsb
                elif lsb > prev_lsb and lsb - prev_lsb > max_lsb // 2:
                    msb_poc = prev_msb - max_lsb
                else:
                    msb_poc = prev_msb
            poc = msb_poc + lsb
            if first:
                self.new_picture(nal_type, tid, sps, pps, poc, sets, lts, irap and no_rasl, idr, max_lsb)
            sh['sao_l'] = sh['sao_c'] = 0
            if sps['sao']:
                sh['sao_l'] = cur.take('slice_sao_luma_flag')
                sh['sao_c'] = cur.take('slice_sao_chroma_flag')
            sh['l0'] = sh['l1'] = 0
            sh['mvd_l1_zero'] = sh['cabac_init'] = sh['col_idx'] = 0
            sh['col_l0'] = 1
            sh['weights'] = []
            sh['merge'] = 5
            n_curr = len(self.curr)
            mod = [None, None]
            if sh['type'] != 2:
                sh['l0'] = pps['l0']
                sh['l1'] = pps['l1'] if sh['type'] == 0 else 0
                if cur.take('num_ref_idx_active_override_flag'):
                    sh['l0'] = cur.take('num_ref_idx_l0_active_minus1') + 1
                    if sh['type'] == 0:
                        sh['l1'] = cur.take('num_ref_idx_l1_active_minus1') + 1
                if pps['lists_mod'] and n_curr > 1:
                    if cur.take('ref_pic_list_modification_flag_l0'):
                        mod[0] = [cur.take('list_entry_l0') for _ in range(sh['l0'])]
                    if sh['type'] == 0 and cur.take('ref_pic_list_modification_flag_l1'):
                        mod[1] = [cur.take('list_entry_l1') for _ in range(sh['l1'])]
                if sh['type'] == 0:
                    sh['mvd_l1_zero'] = cur.take('mvd_l1_zero_flag')
                if pps['cabac_init']:
                    sh['cabac_init'] = cur.take('cabac_init_flag')
                if sh['tmvp']:
                    if sh['type'] == 0:
                        sh['col_l0'] = cur.take('collocated_from_l0_flag')
                    if (sh['l0'] if sh['col_l0'] else sh['l1']) > 1:
                        sh['col_idx'] = cur.take('collocated_ref_idx')
                if (pps['wp'] and sh['type'] == 1) or (pps['wbp'] and sh['type'] == 0):
                    sh['weights'] = self.weights(cur, sh)
                sh['merge'] = 5 - cur.take('five_minus_max_num_merge_cand')
            sh['lists'] = self.lists(sh, mod)
            sh['qp'] = pps['init_qp'] + cur.take('slice_qp_delta')
            sh['cb'] = sh['cr'] = 0
            if pps['chroma_offsets']:
                sh['cb'] = cur.take('slice_cb_qp_offset')
                sh['cr'] = cur.take('slice_cr_qp_offset')
            override = cur.take('deblocking_filter_override_flag') if pps['dbk_override'] else 0
            sh['dbk_disabled'], sh['beta'], sh['tc'] = pps['dbk_disabled'], pps['beta'], pps['tc']
            if override:
                sh['dbk_disabled'] = cur.take('slice_deblocking_filter_disabled_flag')
                if not sh['dbk_disabled']:
                    sh['beta'] = cur.take('slice_beta_offset_div2')
                    sh['tc'] = cur.take('slice_tc_offset_div2')
            sh['lf_across'] = pps['lf_across']
            if pps['lf_across'] and (sh['sao_l'] or sh['sao_c'] or not sh['dbk_disabled']):
                sh['lf_across'] = cur.take('slice_loop_filter_across_slices_enabled_flag')
            sh['addr'] = addr
            self.last_sh = sh
        entries = []
        offset_len = 0
        if pps['tiles'] or pps['wpp']:
            n = cur.take('num_entry_point_offsets')
            if n:
                offset_len = cur.take('offset_len_minus1')
                entries = [cur.take('entry_point_offset_minus1') + 1 for _ in range(n)]
        if pps['ext']:
            for _ in range(cur.take('slice_segment_header_extension_length')):
                cur.take()
        cur.take('alignment_bit_equal_to_one')
        while cur.peek() == 'alignment_bit_equal_to_zero':
            cur.take()
        data_bit = cur.last_bit() + 1
        cabac_init_type = 0 if sh['type'] == 2 else (
            (2 if sh['cabac_init'] else 1) if sh['type'] == 1 else (1 if sh['cabac_init'] else 2))
        line = ' '.join(str(v) for v in [
            'S', first, rs_to_ts(addr, sps, pps), dep, sh['type'], sh['qp'], sh['cb'], sh['cr'], sh['sao_l'], sh['sao_c'],
            sh['dbk_disabled'], sh['beta'], sh['tc'], sh['lf_across'], sh['tmvp'], sh['col_l0'], sh['col_idx'],
            sh['mvd_l1_zero'], cabac_init_type, sh['merge'], sh['l0'], sh['l1'], len(entries), offset_len,
            'END', data_bit])
        rest = []
        for lst in range(2):
            pocs = sh['lists'][lst]
            rest.append(' '.join(str(v) for v in ['L', lst, len(pocs)] + pocs))
        for lst, idx, w in sh['weights']:
            rest.append(' '.join(str(v) for v in ['W', lst, idx] + list(w)))
        rest.append(' '.join(str(v) for v in ['E', len(entries)] + entries))
        self.pending = (line, rest)

    def weights(self, cur, sh):
        denom = cur.take('luma_log2_weight_denom')
        cdenom = denom + cur.take('delta_chroma_log2_weight_denom')
        out = []
        for lst in range(2 if sh['type'] == 0 else 1):
            n = sh['l0'] if lst == 0 else sh['l1']
            lf = [cur.take(f'luma_weight_l{lst}_flag') for _ in range(n)]
            cf = [cur.take(f'chroma_weight_l{lst}_flag') for _ in range(n)]
            for i in range(n):
                lw, lo = 1 << denom, 0
                cw = [1 << cdenom, 1 << cdenom]
                co = [0, 0]
                if lf[i]:
                    lw += cur.take(f'delta_luma_weight_l{lst}')
                    lo = cur.take(f'luma_offset_l{lst}')
                if cf[i]:
                    for j in range(2):
                        cw[j] += cur.take(f'delta_chroma_weight_l{lst}')
                        delta = cur.take_any([f'delta_chroma_offset_l{lst}', f'chroma_offset_l{lst}'])
                        co[j] = max(-128, min(127, (128 - ((128 * cw[j]) >> cdenom)) + delta))
                out.append((lst, i, (lw, lo, cw[0], co[0], cw[1], co[1])))
        return out

    def new_picture(self, nal_type, tid, sps, pps, poc, rps, lts, no_rasl_irap, idr, max_lsb):
        self.flush_slice(self.pic['size'] if self.pic else 0)
        if self.pic is not None:
            self.dpb.append(self.pic['poc'])
        if no_rasl_irap:
            self.dpb = []
        before = [poc + d for d, u in (rps['s0'] if rps else []) if u]
        after = [poc + d for d, u in (rps['s1'] if rps else []) if u]
        foll = [poc + d for d, u in ((rps['s0'] + rps['s1']) if rps else []) if not u]
        lt_curr = []
        lt_missing = []
        keep = set(before + after + foll)
        for lsb_lt, used, msb, cycle in lts:
            value = lsb_lt
            if msb:
                value = poc - cycle * max_lsb - (poc & (max_lsb - 1)) + lsb_lt
            match = [p for p in self.dpb if (p if msb else p & (max_lsb - 1)) == value]
            if match:
                keep.add(match[0])
                if used:
                    lt_curr.append(match[0])
            elif used:
                lt_missing.append(value)
        if idr:
            before, after, lt_curr, lt_missing, keep = [], [], [], [], set()
        used_refs = [(p, int(p in self.dpb)) for p in before + after] + [(p, 1) for p in lt_curr] + \
                    [(p, 0) for p in lt_missing]
        self.dpb = [p for p in self.dpb if p in keep]
        self.curr_before = before
        self.curr_after = after
        self.curr_lt = lt_curr
        self.curr = before + after + lt_curr
        if tid == 0 and nal_type not in (6, 7, 8, 9) and not (nal_type <= 14 and nal_type % 2 == 0):
            self.prev_tid0 = poc
        self.first = False
        lists = pps['lists'] or sps['lists']
        self.pic = {'poc': poc, 'size': sps['size']}
        self.out.append(' '.join(str(v) for v in [
            'P', poc, sps['width'], sps['height'], sps['log2_ctb'], sps['log2_min_cb'], sps['bd_luma'],
            sps['bd_chroma'], sps['scaling'], sps['sao'], sps['amp'], sps['pcm'], pps['tiles'], pps['wpp'],
            pps['sdh'], pps['cuqpd'], pps['tskip'], pps['tqb'], pps['cip'], pps['wp'], pps['wbp'], sps['tmvp'],
            sps['strong'], sps['size'], sps['log2_min_tb'], sps['log2_max_tb'], sps['th_inter'], sps['th_intra']]))
        self.out.append(' '.join(str(v) for v in ['R', len(used_refs)] + [x for pair in used_refs for x in pair]))
        if sps['scaling']:
            self.out.append('X ' + ''.join(f'{b:02x}' for b in coded_bytes(*lists)))
        if pps['tiles']:
            self.out.append(' '.join(str(v) for v in ['T', pps['cols'], pps['rows']] +
                                     boundaries(pps['cols'], sps['wctb'], pps['uniform'], pps['col_w']) +
                                     boundaries(pps['rows'], sps['hctb'], pps['uniform'], pps['row_h'])))

    def lists(self, sh, mod):
        result = []
        n = len(self.curr)
        for lst in range(2):
            count = sh['l0'] if lst == 0 else sh['l1']
            temp = self.curr if lst == 0 else self.curr_after + self.curr_before + self.curr_lt
            pocs = []
            for i in range(count):
                k = mod[lst][i] if mod[lst] is not None else (i % n if n else 0)
                pocs.append(temp[k] if n else 0)
            result.append(pocs)
        return result


def main():
    units = read_units(sys.argv[1])
    out = []
    dec = Decoder(out)
    for title, fields in units:
        nal_type = next((v for _, n, v in fields if n == 'nal_unit_type'), None)
        tid = next((v for _, n, v in fields if n == 'nuh_temporal_id_plus1'), 1) - 1
        if title.startswith('Sequence Parameter Set'):
            sps = parse_sps(fields)
            dec.sps[sps['id']] = sps
        elif title.startswith('Picture Parameter Set'):
            pps = parse_pps(fields)
            dec.pps[pps['id']] = pps
        elif title.startswith('Slice Segment Header'):
            dec.slice(nal_type, tid, fields)
    dec.flush_slice(dec.pic['size'] if dec.pic else 0)
    if not out:
        raise SystemExit('no slice found in the trace')
    out.append(f'K {dec.skipped}')
    with open(sys.argv[2], 'w') as f:
        f.write('\n'.join(out) + '\n')


if __name__ == '__main__':
    main()
