#include "slice.h"

namespace nv {

void record(FILE *f, const char *kind, const std::vector<Field> &fields) {
  if (!f) return;
  fputs(kind, f);
  for (const Field &x : fields) {
    unsigned long long mask = x.width >= 64 ? ~0ull : ((1ull << x.width) - 1);
    fprintf(f, " %llx", (unsigned long long)x.value & mask);
  }
  fputc('\n', f);
}

void record(FILE *f, const char *kind, std::initializer_list<Field> fields) {
  record(f, kind, std::vector<Field>(fields));
}

// predicted samples of an inter PU: its luma rows, then its chroma rows as Cb and Cr pairs
static std::string ipred_line(const Picture &pic, int x, int y, int w, int h) {
  std::string line = "ipred";
  char word[16];
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) {
      snprintf(word, sizeof word, " %x", pic.at(0, x + i, y + j));
      line += word;
    }
  for (int j = 0; j < h / 2; j++)
    for (int i = 0; i < w / 2; i++) {
      snprintf(word, sizeof word, " %x %x", pic.at(1, x / 2 + i, y / 2 + j), pic.at(2, x / 2 + i, y / 2 + j));
      line += word;
    }
  return line + "\n";
}

void dump_ipred(FILE *f, const Picture &pic, int x, int y, int w, int h) {
  if (f) fputs(ipred_line(pic, x, y, w, h).c_str(), f);
}

// ctu_info_t of the RTL package, fields in declaration order
std::vector<Field> SliceDecoder::ctu_info(int rs, int ts, bool concealed, bool first_in_slice) {
  int w = part_.w_ctbs;
  int x = rs % w, y = rs / w;
  auto same = [&](int n) { return ctb_slice_addr_[n] == ctb_slice_addr_[rs] && part_.tile_of_rs[n] == part_.tile_of_rs[rs]; };
  auto open = [&](int n) { return ctb_slice_idx_[n] >= 0 || n == rs; };
  bool left = x > 0 && same(rs - 1);
  bool up = y > 0 && same(rs - w);
  bool up_left = x > 0 && y > 0 && same(rs - w - 1);
  bool up_right = x + 1 < w && y > 0 && same(rs - w + 1);
  bool tile_left = x > 0 && part_.tile_of_rs[rs - 1] != part_.tile_of_rs[rs];
  bool tile_top = y > 0 && part_.tile_of_rs[rs - w] != part_.tile_of_rs[rs];
  bool filter_left = !concealed && x > 0 && open(rs - 1) && (pps_.loop_filter_across_tiles || !tile_left) &&
                     (sh_.loop_filter_across_slices || ctb_slice_addr_[rs - 1] == ctb_slice_addr_[rs]);
  bool filter_top = !concealed && y > 0 && open(rs - w) && (pps_.loop_filter_across_tiles || !tile_top) &&
                    (sh_.loop_filter_across_slices || ctb_slice_addr_[rs - w] == ctb_slice_addr_[rs]);
  if (concealed) left = up = up_left = up_right = false;
  bool first_in_tile = ts == 0 || part_.tile_id[ts] != part_.tile_id[ts - 1];
  return {{0, 4},
          {x, 8},
          {y, 8},
          {rs, 16},
          {ts, 16},
          {concealed ? 0xffff : ctb_slice_addr_[rs], 16},
          {part_.tile_of_rs[rs], 9},
          {concealed, 1},
          {first_in_slice, 1},
          {first_in_tile, 1},
          {ts == part_.size - 1, 1},
          {left, 1},
          {up, 1},
          {up_left, 1},
          {up_right, 1},
          {filter_left, 1},
          {filter_top, 1},
          {tile_left, 1},
          {tile_top, 1}};
}

// CTU frames of the CTUs that will be concealed, in the order the front end issues them
void SliceDecoder::dump_concealed(int upto_ts) {
  for (int ts = next_expected_ts_; ts < upto_ts; ts++) {
    int rs = part_.ts_to_rs[ts];
    if (ctb_slice_idx_[rs] >= 0) continue;
    dump_frame("ctu", rs, ts, false, true);
    int n = sps_.ctb_size, l2 = sps_.log2_ctb;
    int x0 = (rs % part_.w_ctbs) << l2, y0 = (rs / part_.w_ctbs) << l2;
    int w = std::min(n, sps_.width - x0), h = std::min(n, sps_.height - y0);
    Picture *ref = dec_.concealment_reference();
    record(dumps_.cu, "pu", {{0, 6}, {0, 6}, {l2, 3}, {0, 2}, {0, 3}, {0, 2}, {0, 6}, {0, 6}, {n, 7}, {n, 7}, {0, 1},
                             {0, 3}, {1, 2}, {0, 4}, {0, 4}, {0, 16}, {0, 16}, {0, 16}, {0, 16}, {0, 1}, {0, 1},
                             {1, 1}});
    record(dumps_.pred, "cu", {{0, 6}, {0, 6}, {l2, 3}, {0, 2}, {0, 3}, {0, 1}, {1, 6}, {1, 6}, {1, 6}, {1, 6}, {0, 6}});
    dump_sao(SaoParams());
    record(dumps_.lf, "cu", {{0, 6}, {0, 6}, {l2, 3}, {sh_.slice_qp, 7}, {0, 1}, {0, 1}, {0, 1}});

    // the CU's part inside the picture
    record(dumps_.mv, "pu", {{0, 6}, {0, 6}, {w, 7}, {h, 7}, {1, 1}, {0, 1}, {ref == nullptr, 1}, {ref ? ref->poc : 0, 32},
                             {0, 1}, {0, 32}, {0, 4}, {0, 4}, {0, 16}, {0, 16}, {0, 16}, {0, 16}, {1, 1}});
    if (dumps_.ipred) {
      Picture grey, pred;
      grey.alloc(sps_.width, sps_.height, sps_.bit_depth_luma, sps_.bit_depth_chroma);
      pred.alloc(x0 + w, y0 + h, sps_.bit_depth_luma, sps_.bit_depth_chroma);
      InterPrediction ip;
      ip.x = x0;
      ip.y = y0;
      ip.w = w;
      ip.h = h;
      ip.pred[0] = true;
      ip.ref[0] = ref ? ref : &grey;
      predict_inter_samples(ip, pred);
      fputs(ipred_line(pred, x0, y0, w, h).c_str(), dumps_.ipred);
    }
    if (dumps_.mf)
      for (int y = y0; y < y0 + h; y += 16)
        for (int x = x0; x < x0 + w; x += 16) record(dumps_.mf, "mf", std::vector<Field>(10, Field{0, 1}));

    // no edge of a concealed CTB is flagged
    if (dumps_.edges) write_edges({0, 0}, {0, 0}, {0, 0}, {0, 0});
    dump_frame("ctu_end");
  }
}

void SliceDecoder::dump_frame(const char *kind, int rs, int ts, bool first_in_slice, bool concealed) {
  FILE *files[] = {dumps_.cu, dumps_.tu, dumps_.pred, dumps_.lf, dumps_.mv, dumps_.mf, dumps_.resid, dumps_.edges};
  std::vector<Field> info;
  if (rs >= 0) info = ctu_info(rs, ts, concealed, first_in_slice);
  for (FILE *f : files) {
    if (!f) continue;
    if (rs >= 0)
      record(f, kind, info);
    else
      record(f, kind, {{pic_.poc, 32}});
  }
}

static void flush(FILE *f, std::vector<SliceDecoder::Rec> &buf, bool cu_complete = true) {
  int last = -1;
  for (int i = 0; i < (int)buf.size(); i++)
    if (buf[i].last_field >= 0) last = i;
  if (last >= 0 && cu_complete) buf[last].fields[buf[last].last_field].value = 1;
  for (auto &r : buf) record(f, r.kind.c_str(), r.fields);
  buf.clear();
}

// the TU headers of a CU cut by an abort were sent before it, as were their residuals, so they stay without
// last_in_cu; its PUs are dropped with their mv and ipred records
void SliceDecoder::drop_cu_dumps() {
  if (dumps_.tu) flush(dumps_.tu, tu_buf_, false);
  tu_buf_.clear();
  cu_buf_.clear();
  mv_buf_.clear();
  ipred_buf_.clear();
}

void SliceDecoder::flush_cu_dumps() {
  if (dumps_.tu) flush(dumps_.tu, tu_buf_);
  if (dumps_.cu) flush(dumps_.cu, cu_buf_);
  if (dumps_.mv) flush(dumps_.mv, mv_buf_);
  if (dumps_.ipred)
    for (auto &line : ipred_buf_) fputs(line.c_str(), dumps_.ipred);
  ipred_buf_.clear();
  tu_buf_.clear();
  cu_buf_.clear();
  mv_buf_.clear();
}

// pred_cu_t
void SliceDecoder::dump_pred_cu() {
  if (!dumps_.pred) return;
  int mask = sps_.ctb_size - 1;
  int mode = cu_pcm_ ? 3 : (cu_intra_ ? 1 : (skip_[idx4(cu_x_, cu_y_)] ? 2 : 0));
  bool nxn = cu_intra_ && !cu_pcm_ && cu_part_mode_ == 3;
  record(dumps_.pred, "cu",
         {{cu_x_ & mask, 6},
          {cu_y_ & mask, 6},
          {cu_log2_, 3},
          {mode, 2},
          {cu_part_mode_, 3},
          {cu_bypass_, 1},
          {cu_intra_ && !cu_pcm_ ? intra_modes_[0] : 1, 6},
          {nxn ? intra_modes_[1] : 1, 6},
          {nxn ? intra_modes_[2] : 1, 6},
          {nxn ? intra_modes_[3] : 1, 6},
          {cu_intra_ && !cu_pcm_ ? intra_chroma_mode_ : 1, 6}});
}

// tu_header_t and its tu_coeff_t groups; pred_tu_t; lf_tu_t for luma
void SliceDecoder::dump_tb(int c, int xc, int yc, int log2, bool cbf, int mode, const int16_t *coeff, bool ts,
                           const std::vector<int> &groups) {
  int mask = sps_.ctb_size - 1;
  int xl = c ? xc * 2 : xc, yl = c ? yc * 2 : yc;
  if (cu_pcm_) mode = 1;
  int qp;
  if (c == 0) {
    qp = qp_y_ + qp_bd_y_;
  } else {
    int off = c == 1 ? pps_.cb_qp_offset + sh_.cb_qp_offset : pps_.cr_qp_offset + sh_.cr_qp_offset;
    int qpi = clip3(-qp_bd_c_, 57, qp_y_ + off);
    qp = (qpi < 30 ? qpi : (qpi > 43 ? qpi - 6 : kChromaQpTable[qpi])) + qp_bd_c_;
  }
  int n = 1 << log2;
  if (dumps_.tu) {
    Rec r{"tu",
          {{c, 2},
           {xl & mask, 6},
           {yl & mask, 6},
           {log2, 3},
           {cbf, 1},
           {cu_intra_, 1},
           {cu_intra_ ? mode : 0, 6},
           {qp, 7},
           {cu_bypass_, 1},
           {cu_pcm_, 1},
           {0, 1},
           {ts, 1},
           {cbf ? (long long)std::min<size_t>(groups.size(), 31) : 0, 5}},
          10};
    tu_buf_.push_back(r);
    if (cbf)
      for (size_t g = 0; g < groups.size(); g++) {
        int gx = groups[g] & 7, gy = groups[g] >> 3;
        Rec cr{"coeff", {{gx, 3}, {gy, 3}, {g + 1 == groups.size(), 1}}, -1};
        for (int k = 15; k >= 0; k--) cr.fields.push_back({coeff[(gy * 4 + k / 4) * n + gx * 4 + (k % 4)], 16});
        tu_buf_.push_back(cr);
      }
    if (cu_pcm_) {
      int bits = c ? sps_.pcm_bit_depth_chroma : sps_.pcm_bit_depth_luma;
      int bd = c ? sps_.bit_depth_chroma : sps_.bit_depth_luma;
      for (int i = 0; i < n * n; i += 8) {
        Rec pr{"pcm", {{i + 8 >= n * n, 1}}, -1};
        for (int k = 7; k >= 0; k--) {
          int pos = i + k;
          pr.fields.push_back({pic_.at(c, xc + pos % n, yc + pos / n) >> (bd - bits), 10});
        }
        tu_buf_.push_back(pr);
      }
    }
  }
  if (dumps_.pred)
    record(dumps_.pred, "tu", {{c, 2}, {xl & mask, 6}, {yl & mask, 6}, {log2, 3}, {cu_intra_ ? mode : 0, 6}, {cbf, 1}});
  if (dumps_.lf && c == 0) record(dumps_.lf, "tu", {{xl & mask, 6}, {yl & mask, 6}, {log2, 3}, {cbf, 1}});
}

// resid_tu_t and beats of 8 residuals in raster order (two rows of a 4x4 block)
void SliceDecoder::dump_resid(int c, int xc, int yc, int log2, const int *res, bool zero, bool pcm) {
  if (!dumps_.resid) return;
  int mask = sps_.ctb_size - 1;
  int n = 1 << log2;
  record(dumps_.resid, "tu",
         {{c, 2}, {(c ? xc * 2 : xc) & mask, 6}, {(c ? yc * 2 : yc) & mask, 6}, {log2, 3}, {zero, 1}, {pcm, 1}});
  if (zero) return;
  for (int i = 0; i < n * n; i += 8) {
    std::vector<Field> f;
    for (int k = 7; k >= 0; k--) f.push_back({res[i + k], 16});
    record(dumps_.resid, "row", f);
  }
}

// cu_pu_t and mv_pu_t
void SliceDecoder::dump_pu(int x0, int y0, int w, int h, int part_idx, bool merge, int merge_idx, int idc,
                           const int ref_idx[2], const int mvd[2][2], const int mvp[2], const MotionInfo &mi) {
  int mask = sps_.ctb_size - 1;
  int mode = cu_intra_ ? (cu_pcm_ ? 3 : 1) : (skip_[idx4(cu_x_, cu_y_)] ? 2 : 0);
  if (dumps_.cu)
    cu_buf_.push_back({"pu",
                       {{cu_x_ & mask, 6},
                        {cu_y_ & mask, 6},
                        {cu_log2_, 3},
                        {mode, 2},
                        {cu_part_mode_, 3},
                        {part_idx, 2},
                        {x0 & mask, 6},
                        {y0 & mask, 6},
                        {w, 7},
                        {h, 7},
                        {merge, 1},
                        {merge_idx, 3},
                        {merge || cu_intra_ ? 0 : idc + 1, 2},
                        {ref_idx[0] < 0 ? 0 : ref_idx[0], 4},
                        {ref_idx[1] < 0 ? 0 : ref_idx[1], 4},
                        {mvd[0][1], 16},
                        {mvd[0][0], 16},
                        {mvd[1][1], 16},
                        {mvd[1][0], 16},
                        {mvp[0], 1},
                        {mvp[1], 1},
                        {0, 1}},
                       21});
  // kept with the CU's mv records, so a CU cut by an abort leaves neither
  if (!cu_intra_ && dumps_.ipred) ipred_buf_.push_back(ipred_line(pic_, x0, y0, w, h));
  if (dumps_.mv && !cu_intra_) {
    auto ref_poc = [&](int l) -> long long { return mi.pred[l] ? dec_.ref_list_[l][mi.ref_idx[l]]->poc : 0; };
    auto grey = [&](int l) -> long long { return mi.pred[l] ? dec_.ref_list_[l][mi.ref_idx[l]]->missing : 0; };
    mv_buf_.push_back({"pu",
                       {{x0 & mask, 6},
                        {y0 & mask, 6},
                        {w, 7},
                        {h, 7},
                        {mi.pred[0], 1},
                        {mi.pred[1], 1},
                        {grey(0), 1},
                        {ref_poc(0), 32},
                        {grey(1), 1},
                        {ref_poc(1), 32},
                        {mi.pred[0] ? mi.ref_idx[0] : 0, 4},
                        {mi.pred[1] ? mi.ref_idx[1] : 0, 4},
                        {mi.mv[0][1], 16},
                        {mi.mv[0][0], 16},
                        {mi.mv[1][1], 16},
                        {mi.mv[1][0], 16},
                        {0, 1}},
                       16});
  }
}

void SliceDecoder::write_edges(const EdgeBeat &v_pu, const EdgeBeat &v_mv, const EdgeBeat &h_pu,
                               const EdgeBeat &h_mv) {
  fprintf(dumps_.edges, "v_pu %016llx%016llx\n", v_pu[1], v_pu[0]);
  fprintf(dumps_.edges, "v_mv %016llx%016llx\n", v_mv[1], v_mv[0]);
  fprintf(dumps_.edges, "h_pu %016llx%016llx\n", h_pu[1], h_pu[0]);
  fprintf(dumps_.edges, "h_mv %016llx%016llx\n", h_mv[1], h_mv[0]);
}

// motion_edge beats: bit 16 * c + s is edge column (row) c of the CTB's 8x8 grid, 4-sample segment s; PU beats
// flag prediction and coding block edges, MV beats the edges of those where the motion rule of 8.7.2.4 gives 1
// with both sides inter
void SliceDecoder::dump_edges(int rs) {
  if (!dumps_.edges) return;
  int x0 = (rs % part_.w_ctbs) << sps_.log2_ctb, y0 = (rs / part_.w_ctbs) << sps_.log2_ctb;
  EdgeBeat pu[2] = {{0, 0}, {0, 0}}, mv[2] = {{0, 0}, {0, 0}};
  for (int dir = 0; dir < 2; dir++) {
    for (int c = 0; c < (sps_.ctb_size >> 3); c++)
      for (int s = 0; s < (sps_.ctb_size >> 2); s++) {
        int x = dir == 0 ? x0 + 8 * c : x0 + 4 * s, y = dir == 0 ? y0 + 4 * s : y0 + 8 * c;
        if (x >= sps_.width || y >= sps_.height || (dir == 0 ? x == 0 : y == 0)) continue;
        int xp = dir == 0 ? x - 1 : x, yp = dir == 0 ? y : y - 1;
        bool edge = ((dir == 0 ? edge_v_ : edge_h_)[idx4(x, y)] & 2) != 0;
        if (!edge) continue;
        int bit = 16 * c + s;
        pu[dir][bit >> 6] |= 1ull << (bit & 63);
        if (pred_mode_[idx4(x, y)] == 0 && pred_mode_[idx4(xp, yp)] == 0 && motion_bs(xp, yp, x, y))
          mv[dir][bit >> 6] |= 1ull << (bit & 63);
      }
  }
  write_edges(pu[0], mv[0], pu[1], mv[1]);
}

// mf_entry_t per 16x16 block of the CTB inside the picture, raster order
void SliceDecoder::dump_mf(int rs) {
  if (!dumps_.mf) return;
  int x0 = (rs % part_.w_ctbs) << sps_.log2_ctb, y0 = (rs / part_.w_ctbs) << sps_.log2_ctb;
  for (int y = y0; y < std::min(y0 + sps_.ctb_size, sps_.height); y += 16)
    for (int x = x0; x < std::min(x0 + sps_.ctb_size, sps_.width); x += 16) {
      const ColMotion &m = pic_.col[(size_t)(y >> 2) * pic_.col_stride + (x >> 2)];
      auto diff = [&](int l) { return m.pred[l] && !m.intra ? clip3(-128, 127, pic_.poc - m.ref_poc[l]) : 0; };
      bool p0 = !m.intra && m.pred[0], p1 = !m.intra && m.pred[1];
      record(dumps_.mf, "mf",
             {{p0, 1},
              {p1, 1},
              {p0 && m.ref_lt[0], 1},
              {p1 && m.ref_lt[1], 1},
              {diff(0), 8},
              {diff(1), 8},
              {p0 ? m.mv[0][1] : 0, 16},
              {p0 ? m.mv[0][0] : 0, 16},
              {p1 ? m.mv[1][1] : 0, 16},
              {p1 ? m.mv[1][0] : 0, 16}});
    }
}

}  // namespace nv
