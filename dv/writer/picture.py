"""Random coding trees and slice segment data (7.3.8 of ITU-T H.265), coded with the CABAC encoder."""

from bits import BitWriter, escape
from cabac import CabacEncoder, init_contexts, copy_contexts
from params import SLICE_B, SLICE_I

SIG_CTX_4X4 = [0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8]


def diagonal_scan(size):
    order = []
    x = y = 0
    while len(order) < size * size:
        while y >= 0:
            if x < size and y < size:
                order.append((x, y))
            y -= 1
            x += 1
        y = x
        x = 0
    return order


def horizontal_scan(size):
    return [(x, y) for y in range(size) for x in range(size)]


def vertical_scan(size):
    return [(x, y) for x in range(size) for y in range(size)]


# SCAN[log2 of block size][scanIdx]
SCAN = [[diagonal_scan(1 << k), horizontal_scan(1 << k), vertical_scan(1 << k)] for k in range(4)]


def chroma_mode(chroma_idx, luma_mode):
    if chroma_idx == 4:
        return luma_mode
    mode = (0, 26, 10, 1)[chroma_idx]
    return 34 if mode == luma_mode else mode


def last_prefix_suffix(value):
    if value < 4:
        return value, 0, 0
    prefix = 4
    while True:
        nxt = prefix + 1
        base = (1 << ((nxt >> 1) - 1)) * (2 + (nxt & 1))
        if base > value:
            break
        prefix = nxt
    base = (1 << ((prefix >> 1) - 1)) * (2 + (prefix & 1))
    return prefix, value - base, (prefix >> 1) - 1


class Geometry:
    """CTB raster and tile scans of 6.5.1."""

    def __init__(self, sps, pps):
        self.log2_ctb = sps.log2_ctb
        self.ctb = 1 << sps.log2_ctb
        self.width_ctbs = -(-sps.width // self.ctb)
        self.height_ctbs = -(-sps.height // self.ctb)
        self.size_ctbs = self.width_ctbs * self.height_ctbs
        tiles = pps.tiles
        if tiles is None:
            widths, heights = [self.width_ctbs], [self.height_ctbs]
        elif tiles.uniform:
            widths = [((i + 1) * self.width_ctbs) // tiles.cols - (i * self.width_ctbs) // tiles.cols
                      for i in range(tiles.cols)]
            heights = [((j + 1) * self.height_ctbs) // tiles.rows - (j * self.height_ctbs) // tiles.rows
                       for j in range(tiles.rows)]
        else:
            widths = list(tiles.col_widths[:-1])
            widths.append(self.width_ctbs - sum(widths))
            heights = list(tiles.row_heights[:-1])
            heights.append(self.height_ctbs - sum(heights))
        if min(widths) < 1 or min(heights) < 1:
            raise ValueError("tile sizes do not fit the picture")
        col_bd = [0]
        for w in widths:
            col_bd.append(col_bd[-1] + w)
        row_bd = [0]
        for h in heights:
            row_bd.append(row_bd[-1] + h)
        self.rs_to_ts = [0] * self.size_ctbs
        self.tile_of_rs = [0] * self.size_ctbs
        ts = 0
        tile = 0
        for j in range(len(heights)):
            for i in range(len(widths)):
                for y in range(row_bd[j], row_bd[j + 1]):
                    for x in range(col_bd[i], col_bd[i + 1]):
                        rs = y * self.width_ctbs + x
                        self.rs_to_ts[rs] = ts
                        self.tile_of_rs[rs] = tile
                        ts += 1
                tile += 1
        self.ts_to_rs = [0] * self.size_ctbs
        for rs, t in enumerate(self.rs_to_ts):
            self.ts_to_rs[t] = rs
        self.tile_starts = set()
        for j in range(len(heights)):
            for i in range(len(widths)):
                self.tile_starts.add(self.rs_to_ts[row_bd[j] * self.width_ctbs + col_bd[i]])
        self.num_tiles = len(widths) * len(heights)


class PictureCoder:
    def __init__(self, sps, pps, pic, draw, rng):
        self.sps = sps
        self.pps = pps
        self.pic = pic
        self.draw = draw
        self.rng = rng
        self.geo = Geometry(sps, pps)
        self.grid_w = sps.width >> 2
        self.grid_h = sps.height >> 2
        cells = self.grid_w * self.grid_h
        self.g_slice = [-1] * cells
        self.g_tile = [0] * cells
        self.g_depth = [0] * cells
        self.g_skip = [0] * cells
        self.g_intra = [0] * cells
        self.g_pcm = [0] * cells
        self.g_mode = [1] * cells
        self.wpp_store = None
        self.ds_store = None
        self.pcm_blocks = []
        self.log2_min_qg = sps.log2_ctb - pps.diff_cu_qp_delta_depth
        self.qp_bd_offset = 6 * (sps.bit_depth_luma - 8)
        self.stats = {"ctus": 0, "cus": 0, "pcm": 0, "bypass": 0, "skip": 0, "tus": 0, "qp_deltas": 0}

    # neighbour bookkeeping
    def cell(self, x, y):
        return (y >> 2) * self.grid_w + (x >> 2)

    def available(self, x, y):
        if x < 0 or y < 0 or x >= self.sps.width or y >= self.sps.height:
            return False
        c = self.cell(x, y)
        return self.g_slice[c] == self.slice_addr and self.g_tile[c] == self.tile

    def fill(self, x0, y0, w, h, **fields):
        for y in range(y0, min(y0 + h, self.sps.height), 4):
            for x in range(x0, min(x0 + w, self.sps.width), 4):
                c = self.cell(x, y)
                for name, value in fields.items():
                    getattr(self, "g_" + name)[c] = value

    def chance(self, p):
        return self.rng.random() < p

    # slice segment data
    def code_segment(self, sl, seg, seg_end):
        geo = self.geo
        self.sl = sl
        self.slice_addr = sl.address
        self.slice_type = sl.slice_type
        if sl.slice_type == SLICE_I:
            self.init_type = 0
        elif sl.slice_type == SLICE_B:
            self.init_type = 1 if sl.cabac_init_flag else 2
        else:
            self.init_type = 2 if sl.cabac_init_flag else 1
        self.slice_qp = self.pps.init_qp + sl.qp_delta
        self.bw = BitWriter()
        self.enc = CabacEncoder(self.bw)
        substreams = []
        start_byte = 0
        start_ts = geo.rs_to_ts[seg.address]
        for ts in range(start_ts, seg_end):
            rs = geo.ts_to_rs[ts]
            self.tile = geo.tile_of_rs[rs]
            x_ctb = (rs % geo.width_ctbs) << geo.log2_ctb
            y_ctb = (rs // geo.width_ctbs) << geo.log2_ctb
            row_start = self.pps.wpp and rs % geo.width_ctbs == 0
            if ts in geo.tile_starts:
                self.ctx = init_contexts(self.init_type, self.slice_qp)
            elif row_start:
                if self.available(x_ctb + geo.ctb, y_ctb - geo.ctb):
                    self.ctx = copy_contexts(self.wpp_store)
                else:
                    self.ctx = init_contexts(self.init_type, self.slice_qp)
            elif ts == start_ts:
                if seg.dependent:
                    self.ctx = copy_contexts(self.ds_store)
                else:
                    self.ctx = init_contexts(self.init_type, self.slice_qp)
            self.coding_tree_unit(rs, x_ctb, y_ctb)
            self.stats["ctus"] += 1
            if self.pps.wpp and geo.width_ctbs > 1 and rs % geo.width_ctbs == 1:
                self.wpp_store = copy_contexts(self.ctx)
            last = ts == seg_end - 1
            if last and seg_end == geo.size_ctbs and self.breaks("last_ctu"):
                # end_of_slice_segment_flag 0 at the picture's last CTU, then the flag the segment needs
                self.enc.terminate(0)
            self.enc.terminate(1 if last else 0)
            if last:
                self.bw.align_zero()
                if self.pps.dependent_slices:
                    self.ds_store = copy_contexts(self.ctx)
                break
            next_rs = geo.ts_to_rs[ts + 1]
            new_tile = self.pps.tiles is not None and geo.tile_of_rs[next_rs] != self.tile
            new_row = self.pps.wpp and next_rs % geo.width_ctbs == 0
            if new_tile or new_row:
                if self.breaks("end_of_subset"):
                    self.enc.terminate(0)
                self.enc.terminate(1)
                self.bw.align_zero()
                end = len(self.bw.out)
                substreams.append(bytes(self.bw.out[start_byte:end]))
                start_byte = end
                self.enc.start()
        data = self.bw.data()
        substreams.append(data[start_byte:])
        sizes = []
        epb = []
        for sub in substreams:
            escaped, inserted = escape(sub)
            sizes.append(len(escaped))
            epb.append(len(inserted))
        return data, sizes[:-1], epb

    def coding_tree_unit(self, rs, x_ctb, y_ctb):
        if self.sl.sao_luma or self.sl.sao_chroma:
            self.sao(rs, x_ctb >> self.geo.log2_ctb, y_ctb >> self.geo.log2_ctb)
        self.coding_quadtree(x_ctb, y_ctb, self.sps.log2_ctb, 0)

    # sample adaptive offset (7.3.8.3)
    def sao(self, rs, rx, ry):
        enc, ctx, geo, draw = self.enc, self.ctx, self.geo, self.draw
        merge_left = merge_up = False
        if rx > 0 and rs > self.slice_addr and geo.tile_of_rs[rs - 1] == self.tile:
            merge_left = self.chance(draw.p_sao_merge)
            enc.decision(ctx["sao_merge"][0], merge_left)
        if ry > 0 and not merge_left:
            up = rs - geo.width_ctbs
            if up >= self.slice_addr and geo.tile_of_rs[up] == self.tile:
                merge_up = self.chance(draw.p_sao_merge)
                enc.decision(ctx["sao_merge"][0], merge_up)
        if merge_left or merge_up:
            return
        chroma_type = 0
        for cidx in range(3):
            if (cidx == 0 and not self.sl.sao_luma) or (cidx > 0 and not self.sl.sao_chroma):
                continue
            if cidx < 2:
                sao_type = self.rng.choice((0, 1, 2)) if self.chance(draw.p_sao) else 0
                enc.decision(ctx["sao_type_idx"][0], sao_type != 0)
                if sao_type:
                    enc.bypass(sao_type == 2)
                chroma_type = sao_type
            else:
                sao_type = chroma_type
            if sao_type == 0:
                continue
            depth = self.sps.bit_depth_luma if cidx == 0 else self.sps.bit_depth_chroma
            cmax = (1 << (min(depth, 10) - 5)) - 1
            offsets = [self.rng.randint(0, cmax) for _ in range(4)]
            for value in offsets:
                enc.truncated_rice_bypass(value, cmax)
            if sao_type == 1:
                for value in offsets:
                    if value:
                        enc.bypass(self.rng.randint(0, 1))
                enc.bypass_bits(self.rng.randint(0, 31), 5)
            elif cidx < 2:
                enc.bypass_bits(self.rng.randint(0, 3), 2)

    # coding quadtree and coding unit (7.3.8.4, 7.3.8.5)
    def coding_quadtree(self, x0, y0, log2, depth):
        sps, enc = self.sps, self.enc
        size = 1 << log2
        if x0 + size <= sps.width and y0 + size <= sps.height and log2 > sps.log2_min_cb:
            split = self.chance(self.draw.p_split[min(depth, len(self.draw.p_split) - 1)])
            inc = 0
            if self.available(x0 - 1, y0) and self.g_depth[self.cell(x0 - 1, y0)] > depth:
                inc += 1
            if self.available(x0, y0 - 1) and self.g_depth[self.cell(x0, y0 - 1)] > depth:
                inc += 1
            enc.decision(self.ctx["split_cu_flag"][inc], split)
        else:
            split = log2 > sps.log2_min_cb
        if self.pps.cu_qp_delta and log2 >= self.log2_min_qg:
            self.qp_delta_coded = False
        if split:
            half = size >> 1
            for dy in (0, half):
                for dx in (0, half):
                    if x0 + dx < sps.width and y0 + dy < sps.height:
                        self.coding_quadtree(x0 + dx, y0 + dy, log2 - 1, depth + 1)
        else:
            self.coding_unit(x0, y0, log2, depth)

    def coding_unit(self, x0, y0, log2, depth):
        sps, pps, enc, ctx, draw = self.sps, self.pps, self.enc, self.ctx, self.draw
        size = 1 << log2
        self.stats["cus"] += 1
        bypass = False
        if pps.transquant_bypass:
            bypass = self.chance(draw.p_bypass)
            enc.decision(ctx["cu_transquant_bypass_flag"][0], bypass)
            self.stats["bypass"] += bypass
        skip = False
        if self.slice_type != SLICE_I:
            skip = self.chance(draw.p_skip)
            inc = 0
            if self.available(x0 - 1, y0) and self.g_skip[self.cell(x0 - 1, y0)]:
                inc += 1
            if self.available(x0, y0 - 1) and self.g_skip[self.cell(x0, y0 - 1)]:
                inc += 1
            enc.decision(ctx["cu_skip_flag"][inc], skip)
        intra = not skip and (self.slice_type == SLICE_I or self.chance(draw.p_intra_in_p))
        self.fill(x0, y0, size, size, slice=self.slice_addr, tile=self.tile, depth=depth,
                  skip=int(skip), intra=int(intra), pcm=0, mode=1)
        if skip:
            self.stats["skip"] += 1
            self.prediction_unit(x0, y0, size, size, True, depth)
            return
        if self.slice_type != SLICE_I:
            enc.decision(ctx["pred_mode_flag"][0], intra)
        cu = {"intra": intra, "bypass": bypass, "intra_split": False, "inter_split": False, "chroma_mode": 0}
        merge_2nx2n = False
        if intra:
            nxn = False
            if log2 == sps.log2_min_cb:
                nxn = self.chance(draw.p_nxn)
                enc.decision(ctx["part_mode"][0], not nxn)
            pcm = False
            if not nxn and sps.pcm is not None and sps.pcm.log2_min <= log2 <= sps.pcm.log2_max:
                pcm = self.chance(draw.p_pcm)
                enc.terminate(pcm)
            if pcm:
                self.fill(x0, y0, size, size, pcm=1)
                self.pcm_sample(x0, y0, log2)
                return
            self.intra_modes(x0, y0, log2, nxn, cu)
            cu["intra_split"] = nxn
            max_depth = sps.max_th_depth_intra + (1 if nxn else 0)
        else:
            part, units = self.inter_part_mode(log2)
            for ux, uy, uw, uh in units:
                merged = self.prediction_unit(x0 + ux, y0 + uy, uw, uh, False, depth)
                if part == "2Nx2N":
                    merge_2nx2n = merged
            cu["inter_split"] = sps.max_th_depth_inter == 0 and part != "2Nx2N"
            max_depth = sps.max_th_depth_inter
            if not merge_2nx2n:
                root = self.chance(draw.p_root_cbf)
                enc.decision(ctx["rqt_root_cbf"][0], root)
                if not root:
                    return
        cu["max_depth"] = max_depth
        self.transform_tree(x0, y0, x0, y0, log2, 0, 0, cu, True, True)

    def pcm_sample(self, x0, y0, log2):
        sps = self.sps
        self.stats["pcm"] += 1
        self.bw.align_zero()
        zero = self.chance(self.draw.p_pcm_zero)
        size = 1 << log2
        planes = []
        for count, depth in ((size * size, sps.pcm.bit_depth_luma),
                             (size * size // 2, sps.pcm.bit_depth_chroma)):
            values = [0 if zero else self.rng.getrandbits(depth) for _ in range(count)]
            for value in values:
                self.bw.u(depth, value)
            planes.append(values)
        half = len(planes[1]) // 2
        self.pcm_blocks.append((x0, y0, size, planes[0], planes[1][:half], planes[1][half:]))
        self.enc.start()

    def mpm_list(self, x, y):
        def candidate(xn, yn, above):
            if not self.available(xn, yn):
                return 1
            c = self.cell(xn, yn)
            if not self.g_intra[c] or self.g_pcm[c]:
                return 1
            if above and yn < ((y >> self.sps.log2_ctb) << self.sps.log2_ctb):
                return 1
            return self.g_mode[c]
        a = candidate(x - 1, y, False)
        b = candidate(x, y - 1, True)
        if a == b:
            if a < 2:
                return [0, 1, 26]
            return [a, 2 + ((a + 29) % 32), 2 + ((a - 2 + 1) % 32)]
        if a != 0 and b != 0:
            third = 0
        elif a != 1 and b != 1:
            third = 1
        else:
            third = 26
        return [a, b, third]

    def intra_modes(self, x0, y0, log2, nxn, cu):
        enc, ctx = self.enc, self.ctx
        half = 1 << (log2 - 1)
        units = [(x0, y0), (x0 + half, y0), (x0, y0 + half), (x0 + half, y0 + half)] if nxn else [(x0, y0)]
        size = half if nxn else 1 << log2
        coded = []
        for x, y in units:
            candidates = self.mpm_list(x, y)
            if self.chance(0.4):
                mode = self.rng.choice(candidates)
            else:
                mode = self.rng.randint(0, 34)
            if mode in candidates:
                coded.append((True, candidates.index(mode)))
            else:
                coded.append((False, mode - sum(1 for c in candidates if c < mode)))
            self.fill(x, y, size, size, mode=mode)
        for in_list, _ in coded:
            enc.decision(ctx["prev_intra_luma_pred_flag"][0], in_list)
        for in_list, value in coded:
            if in_list:
                enc.truncated_rice_bypass(value, 2)
            else:
                enc.bypass_bits(value, 5)
        chroma = self.rng.randint(0, 4)
        enc.decision(ctx["intra_chroma_pred_mode"][0], chroma != 4)
        if chroma != 4:
            enc.bypass_bits(chroma, 2)
        cu["chroma_mode"] = chroma_mode(chroma, self.g_mode[self.cell(x0, y0)])

    # inter prediction units (7.3.8.6, 7.3.8.9)
    def inter_part_mode(self, log2):
        sps, enc, ctx = self.sps, self.enc, self.ctx
        s = 1 << log2
        h, q = s >> 1, s >> 2
        at_min = log2 == sps.log2_min_cb
        choices = ["2Nx2N", "2NxN", "Nx2N"]
        if at_min and log2 > 3:
            choices.append("NxN")
        if sps.amp and not at_min:
            choices += ["2NxnU", "2NxnD", "nLx2N", "nRx2N"]
        part = "2Nx2N" if self.chance(0.5) else self.rng.choice(choices)
        third = ctx["part_mode"][2] if at_min else ctx["part_mode"][3]
        bins = {
            "2Nx2N": [1],
            "2NxN": [0, 1, 1] if sps.amp and not at_min else [0, 1],
            "Nx2N": [0, 0, 1] if (sps.amp and not at_min) or (at_min and log2 > 3) else [0, 0],
            "NxN": [0, 0, 0],
            "2NxnU": [0, 1, 0, 0], "2NxnD": [0, 1, 0, 1], "nLx2N": [0, 0, 0, 0], "nRx2N": [0, 0, 0, 1],
        }[part]
        for i, b in enumerate(bins):
            if i < 2:
                enc.decision(ctx["part_mode"][i], b)
            elif i == 2:
                enc.decision(third, b)
            else:
                enc.bypass(b)
        units = {
            "2Nx2N": [(0, 0, s, s)],
            "2NxN": [(0, 0, s, h), (0, h, s, h)],
            "Nx2N": [(0, 0, h, s), (h, 0, h, s)],
            "NxN": [(0, 0, h, h), (h, 0, h, h), (0, h, h, h), (h, h, h, h)],
            "2NxnU": [(0, 0, s, q), (0, q, s, s - q)],
            "2NxnD": [(0, 0, s, s - q), (0, s - q, s, q)],
            "nLx2N": [(0, 0, q, s), (q, 0, s - q, s)],
            "nRx2N": [(0, 0, s - q, s), (s - q, 0, q, s)],
        }[part]
        return part, units

    def prediction_unit(self, x, y, w, h, skip, depth):
        enc, ctx, pic, draw = self.enc, self.ctx, self.pic, self.draw
        merge = skip
        if not skip:
            merge = self.chance(draw.p_merge)
            enc.decision(ctx["merge_flag"][0], merge)
        if merge:
            if pic.max_merge_cand > 1:
                index = self.rng.randint(0, pic.max_merge_cand - 1)
                for i in range(min(index + 1, pic.max_merge_cand - 1)):
                    b = 1 if i < index else 0
                    if i == 0:
                        enc.decision(ctx["merge_idx"][0], b)
                    else:
                        enc.bypass(b)
            return True
        lists = (0,)
        if self.slice_type == SLICE_B:
            # inter_pred_idc: bi-prediction is not allowed for 8x4 and 4x8 units
            if w + h == 12:
                lists = self.rng.choice(((0,), (1,)))
                enc.decision(ctx["inter_pred_idc"][4], lists == (1,))
            else:
                lists = self.rng.choice(((0,), (1,), (0, 1)))
                enc.decision(ctx["inter_pred_idc"][depth], lists == (0, 1))
                if lists != (0, 1):
                    enc.decision(ctx["inter_pred_idc"][4], lists == (1,))
        for lx in lists:
            count = pic.num_ref_l1 if lx else pic.num_ref_l0
            if count > 1:
                index = self.rng.randint(0, count - 1)
                for i in range(min(index + 1, count - 1)):
                    b = 1 if i < index else 0
                    if i < 2:
                        enc.decision(ctx["ref_idx"][i], b)
                    else:
                        enc.bypass(b)
            if not (lx == 1 and pic.mvd_l1_zero and lists == (0, 1)):
                self.mvd_coding()
            enc.decision(ctx["mvp_flag"][0], self.rng.randint(0, 1))
        return False

    def breaks(self, rule):
        """True once in the stream for the rule that the draw breaks on purpose."""
        if self.draw.break_rule != rule or self.draw.broken:
            return False
        self.draw.broken = True
        return True

    def mvd_coding(self):
        enc, ctx = self.enc, self.ctx
        mvd = [self.draw_mvd(), self.draw_mvd()]
        if self.breaks("mvd"):
            mvd[0] = 1 << 15
        for v in mvd:
            enc.decision(ctx["abs_mvd_greater0_flag"][0], v != 0)
        for v in mvd:
            if v != 0:
                enc.decision(ctx["abs_mvd_greater1_flag"][0], abs(v) > 1)
        for v in mvd:
            if v != 0:
                if abs(v) > 1:
                    enc.exp_golomb_bypass(abs(v) - 2, 1)
                enc.bypass(v < 0)

    def draw_mvd(self):
        r = self.rng.random()
        if r < 0.3:
            return 0
        if r < 0.8:
            return self.rng.randint(-8, 8)
        return self.rng.randint(-self.draw.mvd_max, self.draw.mvd_max)

    # transform tree and unit (7.3.8.8, 7.3.8.10)
    def transform_tree(self, x0, y0, xb, yb, log2, depth, blk, cu, parent_cb, parent_cr):
        sps, enc, ctx, draw = self.sps, self.enc, self.ctx, self.draw
        if (log2 <= sps.log2_max_tb and log2 > sps.log2_min_tb and depth < cu["max_depth"]
                and not (cu["intra_split"] and depth == 0)):
            split = self.chance(draw.p_split_tu)
            enc.decision(ctx["split_transform_flag"][5 - log2], split)
        else:
            split = (log2 > sps.log2_max_tb or (cu["intra_split"] and depth == 0)
                     or (cu["inter_split"] and depth == 0))
        cb = cr = False
        if log2 > 2:
            if depth == 0 or parent_cb:
                cb = self.chance(draw.p_cbf_chroma)
                enc.decision(ctx["cbf_chroma"][depth], cb)
            if depth == 0 or parent_cr:
                cr = self.chance(draw.p_cbf_chroma)
                enc.decision(ctx["cbf_chroma"][depth], cr)
        if split:
            half = 1 << (log2 - 1)
            for i, (dx, dy) in enumerate(((0, 0), (half, 0), (0, half), (half, half))):
                self.transform_tree(x0 + dx, y0 + dy, x0, y0, log2 - 1, depth + 1, i, cu, cb, cr)
            return
        if log2 == 2:
            cb, cr = parent_cb, parent_cr
        if cu["intra"] or depth != 0 or cb or cr:
            luma = self.chance(draw.p_cbf_luma)
            enc.decision(ctx["cbf_luma"][1 if depth == 0 else 0], luma)
        else:
            luma = True
        self.stats["tus"] += 1
        if not (luma or cb or cr):
            return
        if self.pps.cu_qp_delta and not self.qp_delta_coded:
            self.cu_qp_delta()
            self.qp_delta_coded = True
        if luma:
            self.residual_coding(x0, y0, log2, 0, cu)
        if log2 > 2:
            if cb:
                self.residual_coding(x0, y0, log2 - 1, 1, cu)
            if cr:
                self.residual_coding(x0, y0, log2 - 1, 2, cu)
        elif blk == 3:
            if cb:
                self.residual_coding(xb, yb, 2, 1, cu)
            if cr:
                self.residual_coding(xb, yb, 2, 2, cu)

    def cu_qp_delta(self):
        enc, ctx = self.enc, self.ctx
        low = -(26 + self.qp_bd_offset // 2)
        high = 25 + self.qp_bd_offset // 2
        r = self.rng.random()
        if r < 0.3:
            value = 0
        elif r < 0.85:
            value = self.rng.randint(-4, 4)
        else:
            value = self.rng.randint(low, high)
        if self.breaks("cu_qp_delta_range"):
            value = high + 1
        self.stats["qp_deltas"] += 1
        magnitude = abs(value)
        prefix = min(magnitude, 5)
        for i in range(prefix):
            enc.decision(ctx["cu_qp_delta_abs"][0 if i == 0 else 1], 1)
        if prefix < 5:
            enc.decision(ctx["cu_qp_delta_abs"][0 if prefix == 0 else 1], 0)
        else:
            enc.exp_golomb_bypass(magnitude - 5, 0)
        if magnitude:
            enc.bypass(value < 0)

    # residual coding (7.3.8.11, 9.3.4.2.4 to 9.3.4.2.7)
    def draw_level(self):
        # no draw is taken when p_large is 0, so the committed streams keep their bytes
        if self.draw.p_large and self.chance(self.draw.p_large):
            return self.rng.randint(self.draw.max_level // 2, self.draw.max_level)
        r = self.rng.random()
        if r < 0.55 or self.draw.max_level == 1:
            return 1
        if r < 0.8:
            return 2
        if r < 0.93:
            return min(self.rng.randint(3, 8), self.draw.max_level)
        return min(self.rng.randint(9, max(9, self.draw.max_level)), self.draw.max_level)

    def residual_coding(self, x0, y0, log2, cidx, cu):
        enc, ctx, draw = self.enc, self.ctx, self.draw
        size = 1 << log2
        if self.pps.transform_skip and not cu["bypass"] and log2 == 2:
            enc.decision(ctx["transform_skip_flag"][0 if cidx == 0 else 1], self.chance(draw.p_tskip))
        scan_idx = 0
        if cu["intra"] and (log2 == 2 or (log2 == 3 and cidx == 0)):
            mode = self.g_mode[self.cell(x0, y0)] if cidx == 0 else cu["chroma_mode"]
            if 6 <= mode <= 14:
                scan_idx = 2
            elif 22 <= mode <= 30:
                scan_idx = 1
        sub_scan = SCAN[log2 - 2][scan_idx]
        pos_scan = SCAN[2][scan_idx]
        total = size * size
        last_k = int(total * (self.rng.random() ** draw.last_power))
        last_k = min(last_k, total - 1)
        levels = [0] * total
        for k in range(last_k):
            if self.chance(draw.density):
                levels[k] = self.draw_level() * (1 if self.chance(0.5) else -1)
        levels[last_k] = self.draw_level() * (1 if self.chance(0.5) else -1)
        # the first level coded takes cRiceParam 0 and base level 3: 32,773 needs a prefix of 18 ones, and
        # 32,768 fits a prefix of 17 but not TransCoeffLevel
        if self.breaks("level_prefix"):
            levels[last_k] = 32773
        elif self.breaks("level_range"):
            levels[last_k] = 32768
        coeff = {}
        for k, value in enumerate(levels):
            xs, ys = sub_scan[k >> 4]
            xp, yp = pos_scan[k & 15]
            coeff[((xs << 2) + xp, (ys << 2) + yp)] = value
        last_sb, last_n = last_k >> 4, last_k & 15
        xs, ys = sub_scan[last_sb]
        xp, yp = pos_scan[last_n]
        last_x, last_y = (xs << 2) + xp, (ys << 2) + yp
        if scan_idx == 2:
            last_x, last_y = last_y, last_x
        self.last_position(last_x, last_y, log2, cidx)
        sbw = size >> 2
        csbf = [[0] * sbw for _ in range(sbw)]
        greater1_state = 1
        first_subblock = True
        for i in range(last_sb, -1, -1):
            xs, ys = sub_scan[i]
            values = [coeff[((xs << 2) + pos_scan[n][0], (ys << 2) + pos_scan[n][1])] for n in range(16)]
            infer_dc = False
            if 0 < i < last_sb:
                flag = any(values)
                right = csbf[ys][xs + 1] if xs + 1 < sbw else 0
                below = csbf[ys + 1][xs] if ys + 1 < sbw else 0
                enc.decision(ctx["coded_sub_block_flag"][min(1, right + below) + (2 if cidx else 0)], flag)
                csbf[ys][xs] = int(flag)
                infer_dc = True
            else:
                csbf[ys][xs] = 1
            if not csbf[ys][xs]:
                continue
            right = csbf[ys][xs + 1] if xs + 1 < sbw else 0
            below = csbf[ys + 1][xs] if ys + 1 < sbw else 0
            prev_csbf = right | (below << 1)
            start = last_n - 1 if i == last_sb else 15
            for n in range(start, -1, -1):
                if n > 0 or not infer_dc:
                    xc = (xs << 2) + pos_scan[n][0]
                    yc = (ys << 2) + pos_scan[n][1]
                    sig = values[n] != 0
                    inc = self.sig_ctx(xc, yc, log2, cidx, scan_idx, prev_csbf)
                    enc.decision(ctx["sig_coeff_flag"][inc], sig)
                    if sig:
                        infer_dc = False
            sig_positions = [n for n in range(15, -1, -1) if values[n] != 0]
            if not sig_positions:
                continue
            ctx_set = 0 if (i == 0 or cidx > 0) else 2
            if not first_subblock and greater1_state == 0:
                ctx_set += 1
            first_subblock = False
            greater1_state = 1
            g1 = {}
            g2_pos = -1
            for n in sig_positions[:8]:
                flag = abs(values[n]) > 1
                enc.decision(ctx["coeff_abs_level_greater1_flag"][ctx_set * 4 + min(3, greater1_state)
                                                                  + (16 if cidx else 0)], flag)
                g1[n] = flag
                if flag:
                    greater1_state = 0
                    if g2_pos < 0:
                        g2_pos = n
                elif greater1_state > 0:
                    greater1_state += 1
            if g2_pos >= 0:
                enc.decision(ctx["coeff_abs_level_greater2_flag"][ctx_set + (4 if cidx else 0)],
                             abs(values[g2_pos]) > 2)
            first_sig, last_sig = sig_positions[-1], sig_positions[0]
            hidden = self.pps.sign_hiding and not cu["bypass"] and last_sig - first_sig > 3
            for n in sig_positions:
                if not (hidden and n == first_sig):
                    enc.bypass(values[n] < 0)
            rice = 0
            for count, n in enumerate(sig_positions):
                magnitude = abs(values[n])
                base = 1 + (1 if g1.get(n) else 0) + (1 if n == g2_pos and magnitude > 2 else 0)
                threshold = (3 if n == g2_pos else 2) if count < 8 else 1
                if base == threshold:
                    remaining = magnitude - base
                    enc.coeff_abs_level_remaining(remaining, rice)
                    if base + remaining > 3 * (1 << rice):
                        rice = min(rice + 1, 4)

    def last_position(self, last_x, last_y, log2, cidx):
        enc, ctx = self.enc, self.ctx
        if cidx == 0:
            offset, shift = 3 * (log2 - 2) + ((log2 - 1) >> 2), (log2 + 1) >> 2
        else:
            offset, shift = 15, log2 - 2
        cmax = (log2 << 1) - 1
        parts = [last_prefix_suffix(last_x), last_prefix_suffix(last_y)]
        for (prefix, _, _), name in zip(parts, ("last_sig_coeff_prefix", "last_sig_coeff_y_prefix")):
            for b in range(prefix):
                enc.decision(ctx[name][offset + (b >> shift)], 1)
            if prefix < cmax:
                enc.decision(ctx[name][offset + (prefix >> shift)], 0)
        for prefix, suffix, bits in parts:
            if prefix > 3:
                enc.bypass_bits(suffix, bits)

    @staticmethod
    def sig_ctx(xc, yc, log2, cidx, scan_idx, prev_csbf):
        if log2 == 2:
            sig = SIG_CTX_4X4[(yc << 2) + xc]
        elif xc + yc == 0:
            sig = 0
        else:
            xp, yp = xc & 3, yc & 3
            if prev_csbf == 0:
                sig = 2 if xp + yp == 0 else 1 if xp + yp < 3 else 0
            elif prev_csbf == 1:
                sig = 2 if yp == 0 else 1 if yp == 1 else 0
            elif prev_csbf == 2:
                sig = 2 if xp == 0 else 1 if xp == 1 else 0
            else:
                sig = 2
            if cidx == 0 and ((xc >> 2) or (yc >> 2)):
                sig += 3
            if log2 == 3:
                sig += 9 if scan_idx == 0 else 15
            else:
                sig += 21 if cidx == 0 else 12
        return sig if cidx == 0 else 27 + sig
