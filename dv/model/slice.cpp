#include <algorithm>
#include <cstring>

#include "slice.h"

namespace nv {

enum PartMode { PART_2Nx2N, PART_2NxN, PART_Nx2N, PART_NxN, PART_2NxnU, PART_2NxnD, PART_nLx2N, PART_nRx2N };

SliceDecoder::SliceDecoder(Decoder &dec, const Sps &sps, const Pps &pps, const Partition &part, Picture &pic,
                           const Dumps &dumps)
    : dec_(dec), sps_(sps), pps_(pps), part_(part), pic_(pic), cabac_(dumps.bins), ctu_trace_(dumps.ctu),
      dumps_(dumps) {
  w4_ = (sps.width + 3) >> 2;
  h4_ = (sps.height + 3) >> 2;
  size_t n = (size_t)w4_ * h4_;
  pred_mode_.assign(n, -1);
  skip_.assign(n, 0);
  depth_.assign(n, 0);
  intra_mode_.assign(n, 1);
  pcm_.assign(n, 0);
  bypass_.assign(n, 0);
  nz_coeff_.assign(n, 0);
  qp_map_.assign(n, 0);
  motion_.assign(n, MotionInfo());
  edge_v_.assign(n, 0);
  edge_h_.assign(n, 0);
  bs_v_.assign(n, 0);
  bs_h_.assign(n, 0);
  ctb_slice_addr_.assign(part.size, -1);
  ctb_slice_idx_.assign(part.size, -1);
  ctb_sao_.assign(part.size, SaoParams());
  concealed_.assign(part.size, 0);

  // MinTbAddrZs (6.5.2)
  int shift = sps.log2_ctb - sps.log2_min_tb;
  min_tb_w_ = part.w_ctbs << shift;
  int min_tb_h = part.h_ctbs << shift;
  min_tb_zs_.assign((size_t)min_tb_w_ * min_tb_h, 0);
  for (int y = 0; y < min_tb_h; y++)
    for (int x = 0; x < min_tb_w_; x++) {
      int ctb_rs = part.w_ctbs * (y >> shift) + (x >> shift);
      int v = part.rs_to_ts[ctb_rs] << (shift * 2);
      for (int i = 0; i < shift; i++) {
        int m = 1 << i;
        v += (m & x ? m * m : 0) + (m & y ? 2 * m * m : 0);
      }
      min_tb_zs_[(size_t)y * min_tb_w_ + x] = v;
    }

  qp_bd_y_ = 6 * (sps.bit_depth_luma - 8);
  qp_bd_c_ = 6 * (sps.bit_depth_chroma - 8);
  log2_min_cu_qp_delta_ = sps.log2_ctb - pps.diff_cu_qp_delta_depth;
}

int SliceDecoder::zscan(int x, int y) const {
  return min_tb_zs_[(size_t)(y >> sps_.log2_min_tb) * min_tb_w_ + (x >> sps_.log2_min_tb)];
}

bool SliceDecoder::available(int xc, int yc, int xn, int yn) const {
  if (xn < 0 || yn < 0 || xn >= sps_.width || yn >= sps_.height) return false;
  if (zscan(xn, yn) > zscan(xc, yc)) return false;
  int ctb_n = (yn >> sps_.log2_ctb) * part_.w_ctbs + (xn >> sps_.log2_ctb);
  int ctb_c = (yc >> sps_.log2_ctb) * part_.w_ctbs + (xc >> sps_.log2_ctb);
  if (ctb_slice_addr_[ctb_n] != ctb_slice_addr_[ctb_c] || ctb_slice_addr_[ctb_n] < 0) return false;
  if (part_.tile_of_rs[ctb_n] != part_.tile_of_rs[ctb_c]) return false;
  return true;
}

bool SliceDecoder::pu_available(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx, int xn,
                                int yn) const {
  bool same_cb = xcb <= xn && ycb <= yn && xcb + ncbs > xn && ycb + ncbs > yn;
  bool avail;
  if (!same_cb) {
    avail = available(xpb, ypb, xn, yn);
  } else {
    avail = !((w << 1) == ncbs && (h << 1) == ncbs && part_idx == 1 && ycb + h <= yn && xcb + w > xn);
  }
  if (avail && pred_mode_[idx4(xn, yn)] != 0) avail = false;
  return avail;
}

void SliceDecoder::init_segment_contexts(int ctb_rs, bool dependent) {
  int ts = part_.rs_to_ts[ctb_rs];
  int init_type = sh_.slice_type == SLICE_I ? 0 : (sh_.slice_type == SLICE_P ? (sh_.cabac_init_flag ? 2 : 1)
                                                                                : (sh_.cabac_init_flag ? 1 : 2));
  bool tile_start = ts == 0 || part_.tile_id[ts] != part_.tile_id[ts - 1];
  bool row_start = pps_.entropy_coding_sync &&
                   (ctb_rs % part_.w_ctbs == 0 || part_.tile_of_rs[ctb_rs] != part_.tile_of_rs[ctb_rs - 1]);
  if (tile_start) {
    cabac_.init_contexts(init_type, sh_.slice_qp);
    first_qg_in_slice_ = true;
  } else if (row_start) {
    int x0 = (ctb_rs % part_.w_ctbs) << sps_.log2_ctb, y0 = (ctb_rs / part_.w_ctbs) << sps_.log2_ctb;
    if (available(x0, y0, x0 + sps_.ctb_size, y0 - sps_.ctb_size) && wpp_stored_)
      cabac_.ctx = wpp_store_;
    else
      cabac_.init_contexts(init_type, sh_.slice_qp);
    first_qg_in_slice_ = true;
  } else if (dependent) {
    if (!dep_stored_) fail(ERR_SLICE_ORDER, "dependent slice segment without a preceding segment");
    cabac_.ctx = dep_store_;
  } else {
    cabac_.init_contexts(init_type, sh_.slice_qp);
  }
}

void SliceDecoder::decode_segment(const NalUnit &nal, const SliceHeader &sh) {
  int rs = sh.segment_addr;
  int ts = part_.rs_to_ts[rs];
  if (!sh.dependent) slice_aborted_ = false;
  dump_concealed(ts);
  try {
    decode_segment_data(nal, sh, rs, ts);
  } catch (const DecodeError &) {
    slice_aborted_ = true;
    throw;
  }
}

void SliceDecoder::decode_segment_data(const NalUnit &nal, const SliceHeader &sh, int rs, int ts) {
  sh_ = sh;
  slices_.push_back(sh);
  slice_idx_ = (int)slices_.size() - 1;
  if (!sh.dependent) {
    first_qg_in_slice_ = true;
    last_cu_qp_y_ = sh.slice_qp;
  }
  br_ = BitReader(&nal, sh.data_bit);
  ctb_addr_rs_ = rs;
  ctb_slice_addr_[rs] = sh_.slice_addr_rs;
  next_expected_ts_ = ts;
  init_segment_contexts(rs, sh.dependent);
  cabac_.start(&br_);
  size_t data_start = br_.escaped_byte(sh.data_bit);
  int substream = 0;
  size_t entry = 0;
  int raw_ctu_bits = (sps_.ctb_size * sps_.ctb_size) * sps_.bit_depth_luma +
                     2 * (sps_.ctb_size / 2) * (sps_.ctb_size / 2) * sps_.bit_depth_chroma;

  for (;;) {
    ctb_addr_rs_ = rs;
    ctb_addr_ts_ = ts;
    size_t ctu_start = br_.pos();
    dump_frame("ctu", rs, ts, rs == sh.segment_addr);
    try {
      coding_tree_unit(rs);
      // the limit of A.4.2 on the bits of one coding tree unit
      // the record names the CTU's first bit, whenever a decoder finds the excess
      if ((br_.pos() - ctu_start) * 3 > (size_t)raw_ctu_bits * 5) {
        dec_.record_bit_ = (long long)ctu_start;
        fail(ERR_CTU_BITS, "CTU %d too many bits", rs);
      }
    } catch (const DecodeError &) {
      // the CTU in progress is dropped and concealed with the rest of the slice
      drop_cu_dumps();
      dump_frame("abort");
      ctb_slice_addr_[rs] = -1;
      ctb_slice_idx_[rs] = -1;
      throw;
    }
    if (ctu_trace_) fprintf(ctu_trace_, "%x %x %x\n", ts, rs, (unsigned)(br_.pos() - ctu_start));
    if (dumps_.ctu_map)
      fprintf(dumps_.ctu_map, "ctu %x %x %x %x %x %x\n", (unsigned)pic_.poc, (unsigned)nal.offset, ts, rs,
              (unsigned)br_.escaped_byte(ctu_start), (unsigned)br_.escaped_byte(br_.pos()));
    dump_mf(rs);
    dump_edges(rs);
    dump_frame("ctu_end");
    next_expected_ts_ = ts + 1;

    if (pps_.entropy_coding_sync) {
      bool store = (rs % part_.w_ctbs == 1) ||
                   (rs > 1 && part_.tile_id[ts] != part_.tile_id[part_.rs_to_ts[rs - 2]]);
      if (store) {
        wpp_store_ = cabac_.ctx;
        wpp_stored_ = true;
      }
    }
    int end = cabac_.terminate();
    ts++;
    if (end) {
      if (pps_.dependent_slices) {
        dep_store_ = cabac_.ctx;
        dep_stored_ = true;
      }
      // rbsp_slice_segment_trailing_bits: the stop bit was the last bit the engine read, so the alignment and
      // cabac_zero_words hold zeros only; a 1 among them is recorded at the engine's position after the flag
      const auto &b = nal.rbsp;
      size_t p = br_.pos();
      for (; p & 7; p++)
        if ((b[p >> 3] >> (7 - (p & 7))) & 1) fail(ERR_RBSP_LEFTOVER, "rbsp_alignment_zero_bit is 1");
      for (size_t q = p; q < br_.size_bits(); q += 16) {
        size_t byte = q >> 3;
        if (br_.size_bits() - q < 16 || b[byte] != 0 || b[byte + 1] != 0)
          fail(ERR_RBSP_LEFTOVER, "data after the end of slice segment");
      }
      cabac_.align_zero("rbsp_alignment_zero_bit");
      if (substream != sh.num_entry_points)
        fail(ERR_RBSP_LEFTOVER, "slice ended after %d of %d entry points", substream, sh.num_entry_points);
      break;
    }
    if (ts >= part_.size) fail(ERR_END_OF_SLICE, "picture ends without end_of_slice_segment_flag");
    if (ts == end_ts_) fail(ERR_END_OF_SLICE, "slice reaches the next segment without end_of_slice_segment_flag");
    rs = part_.ts_to_rs[ts];
    if (ctb_slice_addr_[rs] >= 0) fail(ERR_END_OF_SLICE, "slice runs into decoded CTU %d", rs);
    // a substream's last bit lies in its own bytes, so a read into the next one fails at once
    if (substream < sh.num_entry_points && br_.pos() > 0 &&
        br_.escaped_byte(br_.pos() - 1) - data_start >= entry + sh.entry_point_offset[substream])
      fail(ERR_RBSP_LEFTOVER, "substream %d read into the next one", substream);
    bool new_tile = pps_.tiles && part_.tile_id[ts] != part_.tile_id[ts - 1];
    bool new_row = pps_.entropy_coding_sync &&
                   (rs % part_.w_ctbs == 0 || part_.tile_id[ts] != part_.tile_id[part_.rs_to_ts[rs - 1]]);
    if (new_tile || new_row) {
      count(new_tile ? "substream_tile" : "substream_wpp");
      if (cabac_.terminate() != 1) fail(ERR_END_OF_SLICE, "end_of_subset_one_bit is 0");
      cabac_.align_zero("alignment_bit_equal_to_zero");
      if (substream >= sh.num_entry_points) fail(ERR_RBSP_LEFTOVER, "substream without an entry point");
      entry += sh.entry_point_offset[substream];
      substream++;
      if (br_.escaped_byte(br_.pos()) - data_start != entry)
        fail(ERR_RBSP_LEFTOVER, "substream %d ends off its entry point", substream);
      ctb_slice_addr_[rs] = sh_.slice_addr_rs;
      init_segment_contexts(rs, false);
      cabac_.start(&br_);
    } else {
      ctb_slice_addr_[rs] = sh_.slice_addr_rs;
    }
  }
}

void SliceDecoder::coding_tree_unit(int rs) {
  int x0 = (rs % part_.w_ctbs) << sps_.log2_ctb;
  int y0 = (rs / part_.w_ctbs) << sps_.log2_ctb;
  ctb_slice_addr_[rs] = sh_.slice_addr_rs;
  ctb_slice_idx_[rs] = slice_idx_;
  ctb_sao_[rs] = SaoParams();
  if (sh_.sao_luma || sh_.sao_chroma) parse_sao(rs % part_.w_ctbs, rs / part_.w_ctbs, rs);
  dump_sao(ctb_sao_[rs]);
  coding_quadtree(x0, y0, sps_.log2_ctb, 0);
}

void SliceDecoder::parse_sao(int rx, int ry, int rs) {
  SaoParams p;
  bool merge_left = false, merge_up = false;
  if (rx > 0 && rs - 1 >= sh_.slice_addr_rs && part_.tile_of_rs[rs] == part_.tile_of_rs[rs - 1] &&
      ctb_slice_addr_[rs - 1] == sh_.slice_addr_rs)
    merge_left = cabac_.decode(CTX_SAO_MERGE);
  if (!merge_left && ry > 0 && rs - part_.w_ctbs >= sh_.slice_addr_rs &&
      part_.tile_of_rs[rs] == part_.tile_of_rs[rs - part_.w_ctbs] &&
      ctb_slice_addr_[rs - part_.w_ctbs] == sh_.slice_addr_rs)
    merge_up = cabac_.decode(CTX_SAO_MERGE);
  if (merge_left) {
    p = ctb_sao_[rs - 1];
  } else if (merge_up) {
    p = ctb_sao_[rs - part_.w_ctbs];
  } else {
    for (int c = 0; c < 3; c++) {
      if (!((sh_.sao_luma && c == 0) || (sh_.sao_chroma && c > 0))) {
        p.type[c] = 0;
        continue;
      }
      if (c < 2) {
        int t = 0;
        if (cabac_.decode(CTX_SAO_TYPE)) t = cabac_.bypass() ? 2 : 1;
        p.type[c] = t;
        if (t) count(t == 1 ? "sao_band" : "sao_edge");
      } else {
        p.type[2] = p.type[1];
      }
      if (p.type[c] == 0) continue;
      int bd = c ? sps_.bit_depth_chroma : sps_.bit_depth_luma;
      int cmax = (1 << (std::min(bd, 10) - 5)) - 1;
      int abs[4];
      for (int i = 0; i < 4; i++) {
        abs[i] = 0;
        while (abs[i] < cmax && cabac_.bypass()) abs[i]++;
      }
      if (p.type[c] == 1) {
        for (int i = 0; i < 4; i++) p.offset[c][i] = (abs[i] && cabac_.bypass()) ? -abs[i] : abs[i];
        p.band_position[c] = (int)cabac_.bypass_bits(5);
      } else {
        p.offset[c][0] = abs[0];
        p.offset[c][1] = abs[1];
        p.offset[c][2] = -abs[2];
        p.offset[c][3] = -abs[3];
        if (c == 0) p.eo_class[0] = (int)cabac_.bypass_bits(2);
        if (c == 1) p.eo_class[1] = (int)cabac_.bypass_bits(2);
        if (c == 2) p.eo_class[2] = p.eo_class[1];
      }
    }
  }
  ctb_sao_[rs] = p;
}

void SliceDecoder::dump_sao(const SaoParams &p) {
  if (!dumps_.lf) return;
  std::vector<Field> f;
  for (int c = 2; c >= 0; c--) {
    f.push_back({p.type[c], 2});
    f.push_back({p.band_position[c], 5});
    f.push_back({p.eo_class[c], 2});
    for (int i = 0; i < 4; i++) f.push_back({p.offset[c][i], 6});
  }
  record(dumps_.lf, "sao", f);
}

void SliceDecoder::coding_quadtree(int x0, int y0, int log2, int depth) {
  int size = 1 << log2;
  bool split;
  if (x0 + size <= sps_.width && y0 + size <= sps_.height && log2 > sps_.log2_min_cb) {
    int inc = 0;
    if (available(x0, y0, x0 - 1, y0) && depth_[idx4(x0 - 1, y0)] > depth) inc++;
    if (available(x0, y0, x0, y0 - 1) && depth_[idx4(x0, y0 - 1)] > depth) inc++;
    split = cabac_.decode(CTX_SPLIT_CU + inc);
  } else {
    split = log2 > sps_.log2_min_cb;
  }
  if (log2 >= log2_min_cu_qp_delta_) {
    is_cu_qp_delta_coded_ = false;
    cu_qp_delta_val_ = 0;
    // qPY_PRED of the quantization group (8.6.1)
    if (first_qg_in_slice_) last_cu_qp_y_ = sh_.slice_qp;
    first_qg_in_slice_ = false;
    int prev = last_cu_qp_y_;
    int mask = sps_.ctb_size - 1;
    int qa = (x0 & mask) ? qp_map_[idx4(x0 - 1, y0)] : prev;
    int qb = (y0 & mask) ? qp_map_[idx4(x0, y0 - 1)] : prev;
    qp_y_pred_ = (qa + qb + 1) >> 1;
  }
  if (split) {
    int half = size >> 1;
    int x1 = x0 + half, y1 = y0 + half;
    coding_quadtree(x0, y0, log2 - 1, depth + 1);
    if (x1 < sps_.width) coding_quadtree(x1, y0, log2 - 1, depth + 1);
    if (y1 < sps_.height) coding_quadtree(x0, y1, log2 - 1, depth + 1);
    if (x1 < sps_.width && y1 < sps_.height) coding_quadtree(x1, y1, log2 - 1, depth + 1);
  } else {
    for (int y = y0; y < std::min(y0 + size, sps_.height); y += 4)
      for (int x = x0; x < std::min(x0 + size, sps_.width); x += 4) depth_[idx4(x, y)] = (uint8_t)depth;
    coding_unit(x0, y0, log2);
  }
}

void SliceDecoder::update_qp() {
  qp_y_ = ((qp_y_pred_ + cu_qp_delta_val_ + 52 + 2 * qp_bd_y_) % (52 + qp_bd_y_)) - qp_bd_y_;
}

void SliceDecoder::parse_cu_qp_delta() {
  int prefix = 0;
  while (prefix < 5 && cabac_.decode(CTX_CU_QP_DELTA + (prefix ? 1 : 0))) prefix++;
  int value = prefix;
  if (prefix == 5) {
    int k = 0;
    while (cabac_.bypass()) {
      value += 1 << k;
      k++;
      if (k > 16) fail(ERR_SYNTAX_RANGE, "cu_qp_delta_abs suffix too long");
    }
    value += (int)cabac_.bypass_bits(k);
  }
  int delta = value;
  if (value && cabac_.bypass()) delta = -value;
  if (delta < -(26 + qp_bd_y_ / 2) || delta > 25 + qp_bd_y_ / 2) fail(ERR_SYNTAX_RANGE, "CuQpDeltaVal %d", delta);
  cu_qp_delta_val_ = delta;
  if (delta) count("cu_qp_delta_nonzero");
  is_cu_qp_delta_coded_ = true;
  update_qp();
}

int SliceDecoder::chroma_mode_of(int luma_mode, int syntax) {
  if (syntax == 4) return luma_mode;
  static const int modes[4] = {0, 26, 10, 1};
  int m = modes[syntax];
  return m == luma_mode ? 34 : m;
}

void SliceDecoder::coding_unit(int x0, int y0, int log2) {
  int n = 1 << log2;
  cu_x_ = x0;
  cu_y_ = y0;
  cu_log2_ = log2;
  cu_bypass_ = false;
  cu_pcm_ = false;
  merge_flag_ = false;
  if (pps_.transquant_bypass) cu_bypass_ = cabac_.decode(CTX_TRANSQUANT_BYPASS);
  if (cu_bypass_) count("cu_transquant_bypass");
  bool skip = false;
  if (sh_.slice_type != SLICE_I) {
    int inc = 0;
    if (available(x0, y0, x0 - 1, y0) && skip_[idx4(x0 - 1, y0)]) inc++;
    if (available(x0, y0, x0, y0 - 1) && skip_[idx4(x0, y0 - 1)]) inc++;
    skip = cabac_.decode(CTX_SKIP + inc);
  }
  update_qp();

  int xe = std::min(x0 + n, sps_.width), ye = std::min(y0 + n, sps_.height);
  auto fill = [&](std::vector<uint8_t> &map, uint8_t v) {
    for (int y = y0; y < ye; y += 4)
      for (int x = x0; x < xe; x += 4) map[idx4(x, y)] = v;
  };
  fill(skip_, skip);
  fill(bypass_, cu_bypass_);
  fill(pcm_, 0);
  fill(nz_coeff_, 0);
  fill(intra_mode_, 1);

  int part_mode = PART_2Nx2N;
  bool intra = false;
  if (skip) count("cu_skip");
  if (skip) {
    for (int y = y0; y < ye; y += 4)
      for (int x = x0; x < xe; x += 4) pred_mode_[idx4(x, y)] = 0;
    cu_intra_ = false;
    cu_part_mode_ = PART_2Nx2N;
    prediction_unit(x0, y0, n, n, x0, y0, log2, 0, true);
  } else {
    intra = sh_.slice_type == SLICE_I ? true : cabac_.decode(CTX_PRED_MODE);
    cu_intra_ = intra;
    for (int y = y0; y < ye; y += 4)
      for (int x = x0; x < xe; x += 4) pred_mode_[idx4(x, y)] = intra ? 1 : 0;
    if (!intra || log2 == sps_.log2_min_cb) {
      if (intra) {
        part_mode = cabac_.decode(CTX_PART_MODE) ? PART_2Nx2N : PART_NxN;
      } else if (cabac_.decode(CTX_PART_MODE)) {
        part_mode = PART_2Nx2N;
      } else {
        int b1 = cabac_.decode(CTX_PART_MODE + 1);
        if (log2 == sps_.log2_min_cb) {
          if (b1)
            part_mode = PART_2NxN;
          else if (log2 == 3)
            part_mode = PART_Nx2N;
          else
            part_mode = cabac_.decode(CTX_PART_MODE + 2) ? PART_Nx2N : PART_NxN;
        } else if (!sps_.amp) {
          part_mode = b1 ? PART_2NxN : PART_Nx2N;
        } else {
          int b2 = cabac_.decode(CTX_PART_MODE + 3);
          if (b1)
            part_mode = b2 ? PART_2NxN : (cabac_.bypass() ? PART_2NxnD : PART_2NxnU);
          else
            part_mode = b2 ? PART_Nx2N : (cabac_.bypass() ? PART_nRx2N : PART_nLx2N);
        }
      }
    }
    cu_part_mode_ = part_mode;
    static const char *names[8] = {"2Nx2N", "2NxN", "Nx2N", "NxN", "2NxnU", "2NxnD", "nLx2N", "nRx2N"};
    count(std::string(intra ? "cu_intra_" : "cu_inter_") + names[part_mode]);

    if (intra) {
      if (part_mode == PART_2Nx2N && sps_.pcm && log2 >= sps_.log2_min_pcm && log2 <= sps_.log2_max_pcm)
        cu_pcm_ = cabac_.terminate();
      if (cu_pcm_) count("cu_pcm");
      if (cu_pcm_) {
        fill(pcm_, 1);
        cabac_.align_zero("pcm_alignment_zero_bit");
        for (int c = 0; c < 3; c++) {
          int sz = c ? n / 2 : n;
          int xs = c ? x0 / 2 : x0, ys = c ? y0 / 2 : y0;
          int pbd = c ? sps_.pcm_bit_depth_chroma : sps_.pcm_bit_depth_luma;
          int bd = c ? sps_.bit_depth_chroma : sps_.bit_depth_luma;
          for (int y = 0; y < sz; y++)
            for (int x = 0; x < sz; x++) pic_.at(c, xs + x, ys + y) = (uint16_t)(cabac_.raw_bits(pbd) << (bd - pbd));
        }
        cabac_.start(&br_);
        for (int i = 0; i < 4; i++) intra_modes_[i] = 0;
      } else {
        int nparts = part_mode == PART_NxN ? 4 : 1;
        int pb = part_mode == PART_NxN ? n / 2 : n;
        int prev_flag[4], mpm_idx[4] = {0, 0, 0, 0}, rem[4] = {0, 0, 0, 0};
        for (int j = 0; j < nparts; j++) prev_flag[j] = cabac_.decode(CTX_PREV_INTRA_LUMA);
        for (int j = 0; j < nparts; j++) {
          if (prev_flag[j]) {
            mpm_idx[j] = 0;
            if (cabac_.bypass()) mpm_idx[j] = cabac_.bypass() ? 2 : 1;
          } else {
            rem[j] = (int)cabac_.bypass_bits(5);
          }
        }
        int first_mode = 0;
        for (int j = 0; j < nparts; j++) {
          int xp = x0 + (j & 1) * pb, yp = y0 + (j >> 1) * pb;
          int cand_a = 1, cand_b = 1;
          if (available(xp, yp, xp - 1, yp) && pred_mode_[idx4(xp - 1, yp)] == 1 && !pcm_[idx4(xp - 1, yp)])
            cand_a = intra_mode_[idx4(xp - 1, yp)];
          if (available(xp, yp, xp, yp - 1) && pred_mode_[idx4(xp, yp - 1)] == 1 && !pcm_[idx4(xp, yp - 1)] &&
              yp - 1 >= ((yp >> sps_.log2_ctb) << sps_.log2_ctb))
            cand_b = intra_mode_[idx4(xp, yp - 1)];
          int cand[3];
          if (cand_a == cand_b) {
            if (cand_a < 2) {
              cand[0] = 0;
              cand[1] = 1;
              cand[2] = 26;
            } else {
              cand[0] = cand_a;
              cand[1] = 2 + ((cand_a + 29) % 32);
              cand[2] = 2 + ((cand_a - 2 + 1) % 32);
            }
          } else {
            cand[0] = cand_a;
            cand[1] = cand_b;
            if (cand_a != 0 && cand_b != 0)
              cand[2] = 0;
            else if (cand_a != 1 && cand_b != 1)
              cand[2] = 1;
            else
              cand[2] = 26;
          }
          int mode;
          if (prev_flag[j]) {
            mode = cand[mpm_idx[j]];
          } else {
            std::sort(cand, cand + 3);
            mode = rem[j];
            for (int i = 0; i < 3; i++)
              if (mode >= cand[i]) mode++;
          }
          for (int y = yp; y < std::min(yp + pb, sps_.height); y += 4)
            for (int x = xp; x < std::min(xp + pb, sps_.width); x += 4) intra_mode_[idx4(x, y)] = (uint8_t)mode;
          if (j == 0) first_mode = mode;
          intra_modes_[j] = mode;
          if (nparts == 1)
            for (int i = 1; i < 4; i++) intra_modes_[i] = mode;
        }
        int chroma_syntax = 4;
        if (cabac_.decode(CTX_INTRA_CHROMA)) chroma_syntax = (int)cabac_.bypass_bits(2);
        intra_chroma_mode_ = chroma_mode_of(first_mode, chroma_syntax);
      }
    } else {
      int h = n / 2, q = n / 4;
      struct Pu {
        int x, y, w, h;
      } pus[4];
      int np = 2;
      switch (part_mode) {
        case PART_2Nx2N: pus[0] = {0, 0, n, n}; np = 1; break;
        case PART_2NxN: pus[0] = {0, 0, n, h}; pus[1] = {0, h, n, h}; break;
        case PART_Nx2N: pus[0] = {0, 0, h, n}; pus[1] = {h, 0, h, n}; break;
        case PART_2NxnU: pus[0] = {0, 0, n, q}; pus[1] = {0, q, n, n - q}; break;
        case PART_2NxnD: pus[0] = {0, 0, n, n - q}; pus[1] = {0, n - q, n, q}; break;
        case PART_nLx2N: pus[0] = {0, 0, q, n}; pus[1] = {q, 0, n - q, n}; break;
        case PART_nRx2N: pus[0] = {0, 0, n - q, n}; pus[1] = {n - q, 0, q, n}; break;
        default:
          pus[0] = {0, 0, h, h};
          pus[1] = {h, 0, h, h};
          pus[2] = {0, h, h, h};
          pus[3] = {h, h, h, h};
          np = 4;
          break;
      }
      for (int i = 0; i < np; i++)
        prediction_unit(x0 + pus[i].x, y0 + pus[i].y, pus[i].w, pus[i].h, x0, y0, log2, i, false);
    }
  }

  if (cu_intra_) {
    for (int y = y0; y < ye; y += 4) edge_v_[idx4(x0, y)] |= 2;
    for (int x = x0; x < xe; x += 4) edge_h_[idx4(x, y0)] |= 2;
    int none[2] = {-1, -1}, zero2[2][2] = {{0, 0}, {0, 0}}, zero[2] = {0, 0};
    dump_pu(x0, y0, n, n, 0, false, 0, 0, none, zero2, zero, MotionInfo());
  }
  dump_pred_cu();
  if (cu_pcm_) {
    std::vector<int> none;
    for (int c = 0; c < 3; c++) {
      int xc = c ? x0 / 2 : x0, yc = c ? y0 / 2 : y0, l2 = c ? log2 - 1 : log2;
      dump_tb(c, xc, yc, l2, false, 0, nullptr, false, none);
      if (dumps_.resid) {
        int sz = 1 << l2;
        std::vector<int> samples(sz * sz);
        for (int i = 0; i < sz * sz; i++) samples[i] = pic_.at(c, xc + i % sz, yc + i / sz);
        dump_resid(c, xc, yc, l2, samples.data(), false, true);
      }
    }
  }

  if (!cu_pcm_) {
    bool root_cbf = true;
    if (!skip && !intra && !(part_mode == PART_2Nx2N && merge_flag_)) root_cbf = cabac_.decode(CTX_RQT_ROOT_CBF);
    if (skip) root_cbf = false;
    if (root_cbf) {
      bool intra_split = intra && part_mode == PART_NxN;
      int max_depth = intra ? sps_.max_th_depth_intra + (intra_split ? 1 : 0) : sps_.max_th_depth_inter;
      transform_tree(x0, y0, x0, y0, log2, log2, 0, 0, max_depth, intra_split, false, false);
    } else {
      // the CU is one transform block without coefficients
      for (int y = y0; y < ye; y += 4) edge_v_[idx4(x0, y)] |= 1;
      for (int x = x0; x < xe; x += 4) edge_h_[idx4(x, y0)] |= 1;
    }
  } else {
    for (int y = y0; y < ye; y += 4) edge_v_[idx4(x0, y)] |= 1;
    for (int x = x0; x < xe; x += 4) edge_h_[idx4(x, y0)] |= 1;
  }

  for (int y = y0; y < ye; y += 4)
    for (int x = x0; x < xe; x += 4) qp_map_[idx4(x, y)] = (int8_t)qp_y_;
  last_cu_qp_y_ = qp_y_;
  compute_edges(x0, y0, log2);
  if (dumps_.lf)
    record(dumps_.lf, "cu",
           {{x0 & (sps_.ctb_size - 1), 6}, {y0 & (sps_.ctb_size - 1), 6}, {log2, 3}, {qp_y_, 7}, {cu_intra_, 1},
            {cu_pcm_, 1}, {cu_bypass_, 1}});
  flush_cu_dumps();
}

void SliceDecoder::mvd_coding(int mvd[2]) {
  int gt0[2], gt1[2] = {0, 0};
  gt0[0] = cabac_.decode(CTX_MVD_GT0);
  gt0[1] = cabac_.decode(CTX_MVD_GT0);
  if (gt0[0]) gt1[0] = cabac_.decode(CTX_MVD_GT1);
  if (gt0[1]) gt1[1] = cabac_.decode(CTX_MVD_GT1);
  for (int c = 0; c < 2; c++) {
    mvd[c] = 0;
    if (!gt0[c]) continue;
    int abs = 1;
    if (gt1[c]) {
      int k = 1, v = 0;
      while (cabac_.bypass()) {
        v += 1 << k;
        k++;
        if (k > 16) fail(ERR_SYNTAX_RANGE, "abs_mvd_minus2 too long");
      }
      v += (int)cabac_.bypass_bits(k);
      abs = v + 2;
    }
    mvd[c] = cabac_.bypass() ? -abs : abs;
    if (mvd[c] < -32768 || mvd[c] > 32767) fail(ERR_SYNTAX_RANGE, "mvd %d", mvd[c]);
  }
}

void SliceDecoder::prediction_unit(int x0, int y0, int w, int h, int xcb, int ycb, int log2cb, int part_idx,
                                   bool skip) {
  MotionInfo mi;
  int ncbs = 1 << log2cb;
  bool merge = skip ? true : cabac_.decode(CTX_MERGE_FLAG);
  if (part_idx == 0) merge_flag_ = merge;
  int merge_idx = 0, idc = 0;
  int ref_idx[2] = {-1, -1}, mvd[2][2] = {{0, 0}, {0, 0}}, mvp[2] = {0, 0};
  if (merge) {
    if (sh_.max_num_merge_cand > 1) {
      if (cabac_.decode(CTX_MERGE_IDX)) {
        merge_idx = 1;
        while (merge_idx < sh_.max_num_merge_cand - 1 && cabac_.bypass()) merge_idx++;
      }
    }
    derive_merge(xcb, ycb, ncbs, x0, y0, w, h, part_idx, merge_idx, mi);
  } else {
    if (sh_.slice_type == SLICE_B) {
      if (w + h != 12) {
        int ct_depth = depth_[idx4(xcb, ycb)];
        if (cabac_.decode(CTX_INTER_PRED_IDC + ct_depth))
          idc = 2;
        else
          idc = cabac_.decode(CTX_INTER_PRED_IDC + 4);
      } else {
        idc = cabac_.decode(CTX_INTER_PRED_IDC + 4);
      }
    }
    for (int l = 0; l < 2; l++) {
      bool used = l == 0 ? idc != 1 : idc != 0;
      if (!used) continue;
      ref_idx[l] = 0;
      int cmax = sh_.num_ref_idx[l] - 1;
      while (ref_idx[l] < cmax) {
        int bin = ref_idx[l] < 2 ? cabac_.decode(CTX_REF_IDX + ref_idx[l]) : cabac_.bypass();
        if (!bin) break;
        ref_idx[l]++;
      }
      if (l == 1 && sh_.mvd_l1_zero && idc == 2) {
        mvd[1][0] = mvd[1][1] = 0;
      } else {
        mvd_coding(mvd[l]);
      }
      mvp[l] = cabac_.decode(CTX_MVP_FLAG);
    }
    for (int l = 0; l < 2; l++) {
      if (ref_idx[l] < 0) continue;
      int pred[2];
      derive_amvp(xcb, ycb, ncbs, x0, y0, w, h, part_idx, l, ref_idx[l], mvp[l], pred);
      mi.pred[l] = 1;
      mi.ref_idx[l] = (int8_t)ref_idx[l];
      for (int c = 0; c < 2; c++) {
        int u = (pred[c] + mvd[l][c] + 65536) & 0xffff;
        mi.mv[l][c] = (int16_t)(u >= 32768 ? u - 65536 : u);
      }
    }
  }
  count(merge ? "pu_merge" : "pu_amvp");
  if (mi.pred[0] && mi.pred[1]) count("pu_bi");
  for (int y = y0; y < y0 + h; y += 4)
    for (int x = x0; x < x0 + w; x += 4) motion_[idx4(x, y)] = mi;
  // prediction-block edges
  for (int y = y0; y < y0 + h; y += 4) edge_v_[idx4(x0, y)] |= 2;
  for (int x = x0; x < x0 + w; x += 4) edge_h_[idx4(x, y0)] |= 2;
  inter_predict(x0, y0, w, h, mi);
  dump_pu(x0, y0, w, h, part_idx, merge, merge_idx, idc, ref_idx, mvd, mvp, mi);
}

void SliceDecoder::transform_tree(int x0, int y0, int xbase, int ybase, int log2cb, int log2, int depth, int blk,
                                  int max_depth, bool intra_split, bool parent_cbf_cb, bool parent_cbf_cr) {
  bool split;
  if (log2 <= sps_.log2_max_tb && log2 > sps_.log2_min_tb && depth < max_depth && !(intra_split && depth == 0)) {
    split = cabac_.decode(CTX_SPLIT_TRANSFORM + 5 - log2);
  } else {
    bool inter_split = sps_.max_th_depth_inter == 0 && !cu_intra_ && cu_part_mode_ != PART_2Nx2N && depth == 0;
    split = log2 > sps_.log2_max_tb || (intra_split && depth == 0) || inter_split;
  }
  bool cbf_cb = false, cbf_cr = false;
  if (log2 > 2) {
    if (depth == 0 || parent_cbf_cb) cbf_cb = cabac_.decode(CTX_CBF_CHROMA + depth);
    if (depth == 0 || parent_cbf_cr) cbf_cr = cabac_.decode(CTX_CBF_CHROMA + depth);
  } else {
    cbf_cb = parent_cbf_cb;
    cbf_cr = parent_cbf_cr;
  }
  if (split) {
    int half = 1 << (log2 - 1);
    transform_tree(x0, y0, x0, y0, log2cb, log2 - 1, depth + 1, 0, max_depth, intra_split, cbf_cb, cbf_cr);
    transform_tree(x0 + half, y0, x0, y0, log2cb, log2 - 1, depth + 1, 1, max_depth, intra_split, cbf_cb, cbf_cr);
    transform_tree(x0, y0 + half, x0, y0, log2cb, log2 - 1, depth + 1, 2, max_depth, intra_split, cbf_cb, cbf_cr);
    transform_tree(x0 + half, y0 + half, x0, y0, log2cb, log2 - 1, depth + 1, 3, max_depth, intra_split, cbf_cb,
                   cbf_cr);
  } else {
    bool cbf_luma = true;
    if (cu_intra_ || depth != 0 || cbf_cb || cbf_cr) cbf_luma = cabac_.decode(CTX_CBF_LUMA + (depth == 0 ? 1 : 0));
    transform_unit(x0, y0, xbase, ybase, log2, blk, cbf_luma, cbf_cb, cbf_cr);
  }
}

void SliceDecoder::transform_unit(int x0, int y0, int xbase, int ybase, int log2, int blk, bool cbf_luma,
                                  bool cbf_cb, bool cbf_cr) {
  int n = 1 << log2;
  for (int i = 0; i < n; i += 4) {
    if (y0 + i < sps_.height) edge_v_[idx4(x0, y0 + i)] |= 1;
    if (x0 + i < sps_.width) edge_h_[idx4(x0 + i, y0)] |= 1;
  }
  for (int y = y0; y < y0 + n; y += 4)
    for (int x = x0; x < x0 + n; x += 4) nz_coeff_[idx4(x, y)] = cbf_luma;

  if ((cbf_luma || cbf_cb || cbf_cr) && pps_.cu_qp_delta && !is_cu_qp_delta_coded_) parse_cu_qp_delta();

  static int16_t coeff[32 * 32];
  bool ts = false;
  std::vector<int> no_groups;
  if (cu_intra_) intra_predict(0, x0, y0, log2, intra_mode_[idx4(x0, y0)]);
  if (cbf_luma) {
    residual_coding(x0, y0, log2, 0, coeff, &ts);
    dump_tb(0, x0, y0, log2, true, intra_mode_[idx4(x0, y0)], coeff, ts, last_groups_);
    reconstruct_block(0, x0, y0, log2, coeff, ts, cu_intra_ && log2 == 2, true);
  } else {
    dump_tb(0, x0, y0, log2, false, intra_mode_[idx4(x0, y0)], nullptr, false, no_groups);
    dump_resid(0, x0, y0, log2, nullptr, true, false);
  }
  if (log2 > 2 || blk == 3) {
    int xc = (log2 > 2 ? x0 : xbase) / 2, yc = (log2 > 2 ? y0 : ybase) / 2;
    int log2c = log2 > 2 ? log2 - 1 : 2;
    for (int c = 1; c < 3; c++) {
      if (cu_intra_) intra_predict(c, xc, yc, log2c, intra_chroma_mode_);
      if (c == 1 ? cbf_cb : cbf_cr) {
        residual_coding(xc * 2, yc * 2, log2c, c, coeff, &ts);
        dump_tb(c, xc, yc, log2c, true, intra_chroma_mode_, coeff, ts, last_groups_);
        reconstruct_block(c, xc, yc, log2c, coeff, ts, false, true);
      } else {
        dump_tb(c, xc, yc, log2c, false, intra_chroma_mode_, nullptr, false, no_groups);
        dump_resid(c, xc, yc, log2c, nullptr, true, false);
      }
    }
  }
}

void SliceDecoder::residual_coding(int x0, int y0, int log2, int c, int16_t *coeff, bool *transform_skip) {
  int n = 1 << log2;
  memset(coeff, 0, sizeof(int16_t) * n * n);
  *transform_skip = false;
  if (pps_.transform_skip && !cu_bypass_ && log2 == 2)
    *transform_skip = cabac_.decode(CTX_TRANSFORM_SKIP + (c ? 1 : 0));
  if (*transform_skip) count("transform_skip");

  // last significant position
  int ctx_offset, ctx_shift;
  if (c == 0) {
    ctx_offset = 3 * (log2 - 2) + ((log2 - 1) >> 2);
    ctx_shift = (log2 + 1) >> 2;
  } else {
    ctx_offset = 15;
    ctx_shift = log2 - 2;
  }
  int cmax = (log2 << 1) - 1;
  int last_x_prefix = 0, last_y_prefix = 0;
  while (last_x_prefix < cmax && cabac_.decode(CTX_LAST_X_PREFIX + ctx_offset + (last_x_prefix >> ctx_shift)))
    last_x_prefix++;
  while (last_y_prefix < cmax && cabac_.decode(CTX_LAST_Y_PREFIX + ctx_offset + (last_y_prefix >> ctx_shift)))
    last_y_prefix++;
  int last_x = last_x_prefix, last_y = last_y_prefix;
  if (last_x_prefix > 3) {
    int bits = (last_x_prefix >> 1) - 1;
    last_x = (1 << bits) * (2 + (last_x_prefix & 1)) + (int)cabac_.bypass_bits(bits);
  }
  if (last_y_prefix > 3) {
    int bits = (last_y_prefix >> 1) - 1;
    last_y = (1 << bits) * (2 + (last_y_prefix & 1)) + (int)cabac_.bypass_bits(bits);
  }

  // scan order
  int scan_idx = 0;
  if (cu_intra_ && (log2 == 2 || (log2 == 3 && c == 0))) {
    int mode = c == 0 ? intra_mode_[idx4(x0, y0)] : intra_chroma_mode_;
    if (mode >= 6 && mode <= 14)
      scan_idx = 2;
    else if (mode >= 22 && mode <= 30)
      scan_idx = 1;
  }
  if (scan_idx == 2) std::swap(last_x, last_y);

  int log2_sb = log2 - 2;
  const ScanPos *scan_sb = scan_order(log2_sb, scan_idx);
  const ScanPos *scan_pos = scan_order(2, scan_idx);
  int num_sb = 1 << (log2_sb * 2);

  // locate the last sub-block and position
  int last_sb = num_sb - 1, last_pos = 15;
  for (;;) {
    int xs = scan_sb[last_sb].x, ys = scan_sb[last_sb].y;
    bool found = false;
    for (last_pos = 15; last_pos >= 0; last_pos--) {
      if (xs * 4 + scan_pos[last_pos].x == last_x && ys * 4 + scan_pos[last_pos].y == last_y) {
        found = true;
        break;
      }
    }
    if (found) break;
    if (last_sb == 0) fail(ERR_SYNTAX_RANGE, "last significant position outside the block");
    last_sb--;
  }

  last_groups_.clear();
  uint8_t csbf[8][8];
  memset(csbf, 0, sizeof csbf);
  int greater1_ctx_prev = 1;  // greater1Ctx left by the previous sub-block with coefficients
  bool first_sb_done = false;
  bool sign_hiding = pps_.sign_data_hiding && !cu_bypass_;
  static const uint8_t ctx_idx_map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};

  for (int i = last_sb; i >= 0; i--) {
    int xs = scan_sb[i].x, ys = scan_sb[i].y;
    bool infer_sb_dc = false;
    if (i < last_sb && i > 0) {
      int right = (xs + 1 < (1 << log2_sb)) ? csbf[xs + 1][ys] : 0;
      int below = (ys + 1 < (1 << log2_sb)) ? csbf[xs][ys + 1] : 0;
      int inc = std::min(1, right + below) + (c ? 2 : 0);
      csbf[xs][ys] = (uint8_t)cabac_.decode(CTX_CODED_SUB_BLOCK + inc);
      infer_sb_dc = true;
    } else {
      csbf[xs][ys] = 1;
    }

    bool sig[16];
    memset(sig, 0, sizeof sig);
    int start = (i == last_sb) ? last_pos - 1 : 15;
    if (i == last_sb) sig[last_pos] = true;
    int prev_csbf = 0;
    if (xs + 1 < (1 << log2_sb)) prev_csbf += csbf[xs + 1][ys];
    if (ys + 1 < (1 << log2_sb)) prev_csbf += 2 * csbf[xs][ys + 1];
    for (int p = start; p >= 0; p--) {
      int xc = xs * 4 + scan_pos[p].x, yc = ys * 4 + scan_pos[p].y;
      if (csbf[xs][ys] && (p > 0 || !infer_sb_dc)) {
        int sig_ctx;
        if (log2 == 2) {
          sig_ctx = ctx_idx_map[(yc << 2) + xc];
        } else if (xc + yc == 0) {
          sig_ctx = 0;
        } else {
          int xp = xc & 3, yp = yc & 3;
          if (prev_csbf == 0)
            sig_ctx = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
          else if (prev_csbf == 1)
            sig_ctx = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
          else if (prev_csbf == 2)
            sig_ctx = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
          else
            sig_ctx = 2;
          if (c == 0 && (xs > 0 || ys > 0)) sig_ctx += 3;
          if (log2 == 3)
            sig_ctx += (scan_idx == 0) ? 9 : 15;
          else
            sig_ctx += (c == 0) ? 21 : 12;
        }
        int inc = c == 0 ? sig_ctx : 27 + sig_ctx;
        sig[p] = cabac_.decode(CTX_SIG_COEFF + inc);
        if (sig[p]) infer_sb_dc = false;
      } else if (p == 0 && infer_sb_dc && csbf[xs][ys]) {
        sig[p] = true;
      }
    }

    // levels
    int first_sig = 16, last_sig = -1, num_g1 = 0, last_g1_pos = -1;
    bool g1[16], g2[16];
    memset(g1, 0, sizeof g1);
    memset(g2, 0, sizeof g2);
    int ctx_set = (i == 0 || c > 0) ? 0 : 2;
    bool any = false;
    for (int p = 15; p >= 0; p--)
      if (sig[p]) any = true;
    if (any) {
      last_groups_.push_back(ys * 8 + xs);
      if (first_sb_done && greater1_ctx_prev == 0) ctx_set++;
      first_sb_done = true;
      int greater1_ctx = 1;
      for (int p = 15; p >= 0; p--) {
        if (!sig[p]) continue;
        if (num_g1 < 8) {
          int inc = ctx_set * 4 + std::min(3, greater1_ctx) + (c ? 16 : 0);
          g1[p] = cabac_.decode(CTX_GREATER1 + inc);
          num_g1++;
          if (g1[p]) {
            greater1_ctx = 0;
            if (last_g1_pos == -1) last_g1_pos = p;
          } else if (greater1_ctx > 0) {
            greater1_ctx++;
          }
        }
        if (last_sig == -1) last_sig = p;
        first_sig = p;
      }
      greater1_ctx_prev = greater1_ctx;
      bool sign_hidden = sign_hiding && (last_sig - first_sig > 3);
      if (sign_hidden) count("sign_hidden");
      if (last_g1_pos != -1) g2[last_g1_pos] = cabac_.decode(CTX_GREATER2 + ctx_set + (c ? 4 : 0));
      bool sign[16];
      memset(sign, 0, sizeof sign);
      for (int p = 15; p >= 0; p--)
        if (sig[p] && (!sign_hidden || p != first_sig)) sign[p] = cabac_.bypass();
      int num_sig = 0, sum_abs = 0, rice = 0;
      for (int p = 15; p >= 0; p--) {
        if (!sig[p]) continue;
        int base = 1 + g1[p] + g2[p];
        int abs = base;
        if (base == ((num_sig < 8) ? ((p == last_g1_pos) ? 3 : 2) : 1)) {
          int prefix = 0;
          while (cabac_.bypass()) {
            prefix++;
            // 18 ones give a level beyond 16 bits whatever the Rice parameter and the suffix
            if (prefix >= 18) fail(ERR_SYNTAX_RANGE, "coeff_abs_level_remaining prefix too long");
          }
          int rem;
          if (prefix <= 3) {
            rem = (prefix << rice) + (int)cabac_.bypass_bits(rice);
          } else {
            int bits = prefix - 3 + rice;
            if (bits > 31) fail(ERR_SYNTAX_RANGE, "coeff_abs_level_remaining too large");
            rem = (int)((((1u << (prefix - 3)) + 2u) << rice) + cabac_.bypass_bits(bits));
          }
          abs = base + rem;
          if (abs > 3 * (1 << rice)) rice = std::min(rice + 1, 4);
        }
        int xc = xs * 4 + scan_pos[p].x, yc = ys * 4 + scan_pos[p].y;
        int v = sign[p] ? -abs : abs;
        if (sign_hidden) {
          sum_abs += abs;
          if (p == first_sig && (sum_abs & 1)) v = -v;
        }
        if (v < -32768 || v > 32767) fail(ERR_SYNTAX_RANGE, "coefficient level %d", v);
        coeff[yc * n + xc] = (int16_t)v;
        num_sig++;
      }
    }
  }
}

}  // namespace nv
