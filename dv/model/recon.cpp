#include <algorithm>
#include <cstdlib>
#include <cstring>

#include "slice.h"

namespace nv {

enum PartMode { PART_2Nx2N, PART_2NxN, PART_Nx2N, PART_NxN, PART_2NxnU, PART_2NxnD, PART_nLx2N, PART_nRx2N };

// intra sample prediction (8.4.4.2)
void SliceDecoder::intra_predict(int c, int x0, int y0, int log2, int mode) {
  int n = 1 << log2;
  int bd = c ? sps_.bit_depth_chroma : sps_.bit_depth_luma;
  int scale = c ? 2 : 1;
  int xt = x0 * scale, yt = y0 * scale;
  int cw = pic_.cw(c), ch = pic_.ch(c);

  // linear reference array: L[0] = p[-1][2n-1] up to L[2n-1] = p[-1][0], L[2n] = p[-1][-1],
  // L[2n+1+x] = p[x][-1]
  int total = 4 * n + 1;
  int L[129], F[129];
  bool av[129];
  bool any = false;
  for (int i = 0; i < total; i++) {
    int xs, ys;
    if (i < 2 * n) {
      xs = x0 - 1;
      ys = y0 + (2 * n - 1 - i);
    } else if (i == 2 * n) {
      xs = x0 - 1;
      ys = y0 - 1;
    } else {
      xs = x0 + (i - 2 * n - 1);
      ys = y0 - 1;
    }
    bool a = xs >= 0 && ys >= 0 && xs < cw && ys < ch && available(xt, yt, xs * scale, ys * scale);
    if (a && pps_.constrained_intra_pred && pred_mode_[idx4(xs * scale, ys * scale)] != 1) a = false;
    av[i] = a;
    L[i] = a ? pic_.at(c, xs, ys) : 0;
    any |= a;
  }
  if (!any) {
    for (int i = 0; i < total; i++) L[i] = 1 << (bd - 1);
  } else {
    if (!av[0]) {
      for (int i = 1; i < total; i++)
        if (av[i]) {
          L[0] = L[i];
          break;
        }
    }
    for (int i = 1; i < total; i++)
      if (!av[i]) L[i] = L[i - 1];
  }

  // filtering of neighbouring samples (8.4.4.2.3), luma only for 4:2:0
  bool filter = false;
  if (c == 0 && mode != 1 && n != 4) {
    int dist = std::min(std::abs(mode - 26), std::abs(mode - 10));
    int thres = n == 8 ? 7 : (n == 16 ? 1 : 0);
    filter = dist > thres;
  }
  if (filter) {
    int corner = L[2 * n], bottom = L[0], right = L[4 * n];
    bool strong = sps_.strong_intra_smoothing && n == 32 &&
                  std::abs(corner + right - 2 * L[2 * n + n]) < (1 << (bd - 5)) &&
                  std::abs(corner + bottom - 2 * L[n]) < (1 << (bd - 5));
    if (strong) {
      F[2 * n] = corner;
      for (int y = 0; y < 63; y++) F[2 * n - 1 - y] = ((63 - y) * corner + (y + 1) * bottom + 32) >> 6;
      F[0] = bottom;
      for (int x = 0; x < 63; x++) F[2 * n + 1 + x] = ((63 - x) * corner + (x + 1) * right + 32) >> 6;
      F[4 * n] = right;
    } else {
      F[0] = L[0];
      F[total - 1] = L[total - 1];
      for (int i = 1; i < total - 1; i++) F[i] = (L[i - 1] + 2 * L[i] + L[i + 1] + 2) >> 2;
    }
    memcpy(L, F, sizeof(int) * total);
  }

  auto left = [&](int y) { return L[2 * n - 1 - y]; };  // p[-1][y], y = -1..2n-1
  auto top = [&](int x) { return L[2 * n + 1 + x]; };   // p[x][-1], x = -1..2n-1
  int maxv = (1 << bd) - 1;
  auto put = [&](int x, int y, int v) { pic_.at(c, x0 + x, y0 + y) = (uint16_t)v; };

  if (mode == 0) {
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++)
        put(x, y,
            ((n - 1 - x) * left(y) + (x + 1) * top(n) + (n - 1 - y) * top(x) + (y + 1) * left(n) + n) >>
                (log2 + 1));
  } else if (mode == 1) {
    int sum = n;
    for (int i = 0; i < n; i++) sum += top(i) + left(i);
    int dc = sum >> (log2 + 1);
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++) put(x, y, dc);
    if (c == 0 && n < 32) {
      put(0, 0, (left(0) + 2 * dc + top(0) + 2) >> 2);
      for (int x = 1; x < n; x++) put(x, 0, (top(x) + 3 * dc + 2) >> 2);
      for (int y = 1; y < n; y++) put(0, y, (left(y) + 3 * dc + 2) >> 2);
    }
  } else {
    int angle = kIntraPredAngle[mode];
    int ref_buf[3 * 64 + 1];
    int *ref = ref_buf + 64;
    bool vertical = mode >= 18;
    auto main_side = [&](int k) { return vertical ? top(k) : left(k); };
    auto side = [&](int k) { return vertical ? left(k) : top(k); };
    for (int x = 0; x <= n; x++) ref[x] = main_side(x - 1);
    if (angle < 0) {
      int last = (n * angle) >> 5;
      if (last < -1)
        for (int x = last; x <= -1; x++) ref[x] = side(-1 + ((x * kInvAngle[mode] + 128) >> 8));
    } else {
      for (int x = n + 1; x <= 2 * n; x++) ref[x] = main_side(x - 1);
    }
    for (int j = 0; j < n; j++) {
      int idx = ((j + 1) * angle) >> 5;
      int fact = ((j + 1) * angle) & 31;
      for (int i = 0; i < n; i++) {
        int v = fact ? ((32 - fact) * ref[i + idx + 1] + fact * ref[i + idx + 2] + 16) >> 5 : ref[i + idx + 1];
        if (vertical)
          put(i, j, v);
        else
          put(j, i, v);
      }
    }
    if (c == 0 && n < 32) {
      if (mode == 26)
        for (int y = 0; y < n; y++) put(0, y, clip3(0, maxv, top(0) + ((left(y) - left(-1)) >> 1)));
      if (mode == 10)
        for (int x = 0; x < n; x++) put(x, 0, clip3(0, maxv, left(0) + ((top(x) - top(-1)) >> 1)));
    }
  }
}

// scaling (8.6.2, 8.6.3), transformation (8.6.4) and reconstruction (8.6.7)
void SliceDecoder::reconstruct_block(int c, int x0, int y0, int log2, int16_t *coeff, bool transform_skip,
                                     bool dst, bool has_coeff) {
  if (!has_coeff) return;
  int n = 1 << log2;
  int bd = c ? sps_.bit_depth_chroma : sps_.bit_depth_luma;
  static int res[32 * 32];
  if (cu_bypass_) {
    for (int i = 0; i < n * n; i++) res[i] = coeff[i];
  } else {
    int qp;
    if (c == 0) {
      qp = qp_y_ + qp_bd_y_;
    } else {
      int off = c == 1 ? pps_.cb_qp_offset + sh_.cb_qp_offset : pps_.cr_qp_offset + sh_.cr_qp_offset;
      int qpi = clip3(-qp_bd_c_, 57, qp_y_ + off);
      int qpc = qpi < 0 ? qpi : kChromaQpTable[qpi];
      qp = qpc + qp_bd_c_;
    }
    static const int level_scale[6] = {40, 45, 51, 57, 64, 72};
    bool use_list = sps_.scaling_list_enabled && !(transform_skip && n > 4);
    const ScalingList &sl = pps_.scaling_list_present ? pps_.scaling : sps_.scaling;
    int matrix = (cu_intra_ ? 0 : 3) + c;
    const uint8_t *m = use_list ? sl.factor[log2 - 2][matrix].data() : nullptr;
    int bd_shift = bd + log2 - 5;
    static int d[32 * 32];
    for (int i = 0; i < n * n; i++) {
      if (!coeff[i]) {
        d[i] = 0;
        continue;
      }
      int64_t f = m ? m[i] : 16;
      int64_t v = (int64_t)coeff[i] * f * level_scale[qp % 6] * (1ll << (qp / 6));
      v = (v + (1ll << (bd_shift - 1))) >> bd_shift;
      d[i] = (int)std::max<int64_t>(-32768, std::min<int64_t>(32767, v));
    }
    int shift2 = 20 - bd;
    if (transform_skip) {
      for (int i = 0; i < n * n; i++) res[i] = (d[i] * 128 + (1 << (shift2 - 1))) >> shift2;
    } else {
      static int g[32 * 32];
      int step = 32 / n;
      // columns
      for (int x = 0; x < n; x++)
        for (int y = 0; y < n; y++) {
          int64_t e = 0;
          for (int k = 0; k < n; k++) {
            int coef = dst ? kDst4[k][y] : kTransMatrix[k * step][y];
            e += (int64_t)coef * d[k * n + x];
          }
          g[y * n + x] = (int)std::max<int64_t>(-32768, std::min<int64_t>(32767, (e + 64) >> 7));
        }
      // rows
      for (int y = 0; y < n; y++)
        for (int x = 0; x < n; x++) {
          int64_t r = 0;
          for (int k = 0; k < n; k++) {
            int coef = dst ? kDst4[k][x] : kTransMatrix[k * step][x];
            r += (int64_t)coef * g[y * n + k];
          }
          res[y * n + x] = (int)((r + (1 << (shift2 - 1))) >> shift2);
        }
    }
  }
  dump_resid(c, x0, y0, log2, res, false, false);
  int maxv = (1 << bd) - 1;
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) {
      uint16_t &s = pic_.at(c, x0 + x, y0 + y);
      s = (uint16_t)clip3(0, maxv, s + res[y * n + x]);
    }
}

static int scale_mv(int mv, int td, int tb) {
  td = clip3(-128, 127, td);
  tb = clip3(-128, 127, tb);
  if (td == 0) return mv;
  int tx = (16384 + (std::abs(td) >> 1)) / td;
  int f = clip3(-4096, 4095, (tb * tx + 32) >> 6);
  int64_t p = (int64_t)f * mv;
  int64_t a = (std::llabs(p) + 127) >> 8;
  return clip3(-32768, 32767, (int)(p < 0 ? -a : a));
}

bool SliceDecoder::temporal_mv(int xpb, int ypb, int w, int h, int list, int ref_idx, int mv[2]) {
  if (!sh_.temporal_mvp) return false;
  int col_list = (sh_.slice_type == SLICE_B && !sh_.collocated_from_l0) ? 1 : 0;
  Picture *col_pic = dec_.ref_list_[col_list][sh_.collocated_ref_idx];
  if (!col_pic || col_pic->col.empty()) return false;
  Picture *ref = dec_.ref_list_[list][ref_idx];
  bool ref_lt = dec_.ref_is_lt_[list][ref_idx];
  int cur_poc = pic_.poc;

  bool no_backward = true;
  for (int l = 0; l < 2; l++)
    for (int i = 0; i < sh_.num_ref_idx[l]; i++)
      if (dec_.ref_poc_[l][i] > cur_poc) no_backward = false;

  auto try_at = [&](int x, int y) -> bool {
    x = (x >> 4) << 4;
    y = (y >> 4) << 4;
    const ColMotion &cm = col_pic->col[(size_t)(y >> 2) * col_pic->col_stride + (x >> 2)];
    if (cm.intra) return false;
    int use;
    if (!cm.pred[0])
      use = 1;
    else if (!cm.pred[1])
      use = 0;
    else
      use = no_backward ? list : (sh_.collocated_from_l0 ? 1 : 0);
    if (cm.ref_lt[use] != ref_lt) return false;
    int col_diff = col_pic->poc - cm.ref_poc[use];
    int cur_diff = cur_poc - ref->poc;
    for (int k = 0; k < 2; k++)
      mv[k] = (ref_lt || col_diff == cur_diff) ? cm.mv[use][k] : scale_mv(cm.mv[use][k], col_diff, cur_diff);
    return true;
  };

  int xbr = xpb + w, ybr = ypb + h;
  if ((ypb >> sps_.log2_ctb) == (ybr >> sps_.log2_ctb) && ybr < sps_.height && xbr < sps_.width)
    if (try_at(xbr, ybr)) return true;
  return try_at(xpb + (w >> 1), ypb + (h >> 1));
}

static bool same_motion(const MotionInfo &a, const MotionInfo &b) {
  for (int l = 0; l < 2; l++) {
    if (a.pred[l] != b.pred[l]) return false;
    if (a.pred[l] && (a.ref_idx[l] != b.ref_idx[l] || a.mv[l][0] != b.mv[l][0] || a.mv[l][1] != b.mv[l][1]))
      return false;
  }
  return true;
}

void SliceDecoder::derive_merge(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx,
                                int merge_idx, MotionInfo &out) {
  int orig_w = w, orig_h = h;
  int pml = pps_.log2_parallel_merge_level;
  if (pml > 2 && ncbs == 8) {
    xpb = xcb;
    ypb = ycb;
    w = h = ncbs;
    part_idx = 0;
  }
  int pm = cu_part_mode_;
  std::vector<MotionInfo> list;

  auto fetch = [&](int xn, int yn, bool &avail) -> MotionInfo {
    avail = pu_available(xcb, ycb, ncbs, xpb, ypb, w, h, part_idx, xn, yn);
    if (avail && (xpb >> pml) == (xn >> pml) && (ypb >> pml) == (yn >> pml)) avail = false;
    return avail ? motion_[idx4(xn, yn)] : MotionInfo();
  };

  // comparisons use the availability after the partition rules, not after pruning
  bool a1, b1, b0, a0, b2;
  MotionInfo ma1 = fetch(xpb - 1, ypb + h - 1, a1);
  if (part_idx == 1 && (pm == PART_Nx2N || pm == PART_nLx2N || pm == PART_nRx2N)) a1 = false;
  MotionInfo mb1 = fetch(xpb + w - 1, ypb - 1, b1);
  if (part_idx == 1 && (pm == PART_2NxN || pm == PART_2NxnU || pm == PART_2NxnD)) b1 = false;
  MotionInfo mb0 = fetch(xpb + w, ypb - 1, b0);
  MotionInfo ma0 = fetch(xpb - 1, ypb + h, a0);
  MotionInfo mb2 = fetch(xpb - 1, ypb - 1, b2);
  bool fa1 = a1;
  bool fb1 = b1 && !(a1 && same_motion(ma1, mb1));
  bool fb0 = b0 && !(b1 && same_motion(mb1, mb0));
  bool fa0 = a0 && !(a1 && same_motion(ma1, ma0));
  bool fb2 = b2 && !(a1 && same_motion(ma1, mb2)) && !(b1 && same_motion(mb1, mb2)) && fa0 + fa1 + fb0 + fb1 != 4;
  if (fa1) list.push_back(ma1);
  if (fb1) list.push_back(mb1);
  if (fb0) list.push_back(mb0);
  if (fa0) list.push_back(ma0);
  if (fb2) list.push_back(mb2);

  if ((int)list.size() < sh_.max_num_merge_cand || merge_idx >= (int)list.size()) {
    MotionInfo col;
    int mv[2];
    if (temporal_mv(xpb, ypb, w, h, 0, 0, mv)) {
      col.pred[0] = 1;
      col.ref_idx[0] = 0;
      col.mv[0][0] = (int16_t)mv[0];
      col.mv[0][1] = (int16_t)mv[1];
    }
    if (sh_.slice_type == SLICE_B && temporal_mv(xpb, ypb, w, h, 1, 0, mv)) {
      col.pred[1] = 1;
      col.ref_idx[1] = 0;
      col.mv[1][0] = (int16_t)mv[0];
      col.mv[1][1] = (int16_t)mv[1];
    }
    if (col.pred[0] || col.pred[1]) {
      if (merge_idx == (int)list.size()) count("merge_temporal");
      list.push_back(col);
    }
  }
  if ((int)list.size() > sh_.max_num_merge_cand) list.resize(sh_.max_num_merge_cand);

  // combined bi-predictive candidates
  int num_orig = (int)list.size();
  if (sh_.slice_type == SLICE_B && num_orig > 1 && num_orig < sh_.max_num_merge_cand) {
    static const int l0_idx[12] = {0, 1, 0, 2, 1, 2, 0, 3, 1, 3, 2, 3};
    static const int l1_idx[12] = {1, 0, 2, 0, 2, 1, 3, 0, 3, 1, 3, 2};
    for (int comb = 0; comb < num_orig * (num_orig - 1) && (int)list.size() < sh_.max_num_merge_cand; comb++) {
      const MotionInfo &c0 = list[l0_idx[comb]];
      const MotionInfo &c1 = list[l1_idx[comb]];
      if (c0.pred[0] && c1.pred[1] &&
          (dec_.ref_list_[0][c0.ref_idx[0]] != dec_.ref_list_[1][c1.ref_idx[1]] || c0.mv[0][0] != c1.mv[1][0] ||
           c0.mv[0][1] != c1.mv[1][1])) {
        MotionInfo m;
        m.pred[0] = m.pred[1] = 1;
        m.ref_idx[0] = c0.ref_idx[0];
        m.ref_idx[1] = c1.ref_idx[1];
        m.mv[0][0] = c0.mv[0][0];
        m.mv[0][1] = c0.mv[0][1];
        m.mv[1][0] = c1.mv[1][0];
        m.mv[1][1] = c1.mv[1][1];
        list.push_back(m);
      }
    }
  }

  // zero candidates
  int num_ref = sh_.slice_type == SLICE_P ? sh_.num_ref_idx[0] : std::min(sh_.num_ref_idx[0], sh_.num_ref_idx[1]);
  int zero_idx = 0;
  while ((int)list.size() < sh_.max_num_merge_cand) {
    MotionInfo m;
    int r = zero_idx < num_ref ? zero_idx : 0;
    m.pred[0] = 1;
    m.ref_idx[0] = (int8_t)r;
    if (sh_.slice_type == SLICE_B) {
      m.pred[1] = 1;
      m.ref_idx[1] = (int8_t)r;
    }
    list.push_back(m);
    zero_idx++;
  }

  out = list[merge_idx];
  if (out.pred[0] && out.pred[1] && orig_w + orig_h == 12) {
    out.pred[1] = 0;
    out.ref_idx[1] = -1;
    out.mv[1][0] = out.mv[1][1] = 0;
  }
}

void SliceDecoder::derive_amvp(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx, int X,
                               int ref_idx, int mvp_flag, int mv[2]) {
  int Y = 1 - X;
  Picture *target = dec_.ref_list_[X][ref_idx];
  bool target_lt = dec_.ref_is_lt_[X][ref_idx];
  int cur_poc = pic_.poc;

  auto avail = [&](int xn, int yn) { return pu_available(xcb, ycb, ncbs, xpb, ypb, w, h, part_idx, xn, yn); };
  auto same_pic = [&](const MotionInfo &m, int out_mv[2]) -> bool {
    if (m.pred[X] && dec_.ref_list_[X][m.ref_idx[X]] == target) {
      out_mv[0] = m.mv[X][0];
      out_mv[1] = m.mv[X][1];
      return true;
    }
    if (m.pred[Y] && dec_.ref_list_[Y][m.ref_idx[Y]] == target) {
      out_mv[0] = m.mv[Y][0];
      out_mv[1] = m.mv[Y][1];
      return true;
    }
    return false;
  };
  auto scaled = [&](const MotionInfo &m, int out_mv[2]) -> bool {
    int l = -1;
    if (m.pred[X] && dec_.ref_is_lt_[X][m.ref_idx[X]] == target_lt)
      l = X;
    else if (m.pred[Y] && dec_.ref_is_lt_[Y][m.ref_idx[Y]] == target_lt)
      l = Y;
    if (l < 0) return false;
    out_mv[0] = m.mv[l][0];
    out_mv[1] = m.mv[l][1];
    Picture *rp = dec_.ref_list_[l][m.ref_idx[l]];
    bool rp_lt = dec_.ref_is_lt_[l][m.ref_idx[l]];
    if (!rp_lt && !target_lt && rp != target) count("amvp_spatial_scaled");
    if (!rp_lt && !target_lt) {
      int td = cur_poc - rp->poc, tb = cur_poc - target->poc;
      out_mv[0] = scale_mv(out_mv[0], td, tb);
      out_mv[1] = scale_mv(out_mv[1], td, tb);
    }
    return true;
  };

  int ax[2] = {xpb - 1, xpb - 1}, ay[2] = {ypb + h, ypb + h - 1};
  bool av_a[2] = {avail(ax[0], ay[0]), avail(ax[1], ay[1])};
  bool is_scaled = av_a[0] || av_a[1];
  bool flag_a = false, flag_b = false;
  int mva[2] = {0, 0}, mvb[2] = {0, 0};
  for (int k = 0; k < 2 && !flag_a; k++)
    if (av_a[k]) flag_a = same_pic(motion_[idx4(ax[k], ay[k])], mva);
  for (int k = 0; k < 2 && !flag_a; k++)
    if (av_a[k]) flag_a = scaled(motion_[idx4(ax[k], ay[k])], mva);

  int bx[3] = {xpb + w, xpb + w - 1, xpb - 1}, by[3] = {ypb - 1, ypb - 1, ypb - 1};
  bool av_b[3] = {avail(bx[0], by[0]), avail(bx[1], by[1]), avail(bx[2], by[2])};
  for (int k = 0; k < 3 && !flag_b; k++)
    if (av_b[k]) flag_b = same_pic(motion_[idx4(bx[k], by[k])], mvb);
  if (!is_scaled && flag_b) {
    flag_a = true;
    mva[0] = mvb[0];
    mva[1] = mvb[1];
  }
  if (!is_scaled) {
    flag_b = false;
    for (int k = 0; k < 3 && !flag_b; k++)
      if (av_b[k]) flag_b = scaled(motion_[idx4(bx[k], by[k])], mvb);
  }

  int cand[3][2];
  int num = 0;
  if (flag_a) {
    cand[num][0] = mva[0];
    cand[num++][1] = mva[1];
  }
  if (flag_b && !(flag_a && mva[0] == mvb[0] && mva[1] == mvb[1])) {
    cand[num][0] = mvb[0];
    cand[num++][1] = mvb[1];
  }
  if (num < 2) {
    int mvc[2];
    if (temporal_mv(xpb, ypb, w, h, X, ref_idx, mvc)) {
      if (mvp_flag == num) count("amvp_temporal");
      cand[num][0] = mvc[0];
      cand[num++][1] = mvc[1];
    }
  }
  while (num < 2) {
    cand[num][0] = 0;
    cand[num++][1] = 0;
  }
  mv[0] = cand[mvp_flag][0];
  mv[1] = cand[mvp_flag][1];
}

// fractional sample interpolation (8.5.3.3.3) and weighted prediction (8.5.3.3.4) of one PU into out
void predict_inter_samples(const InterPrediction &ip, Picture &out) {
  static int pred[2][64 * 64];
  int xpb = ip.x, ypb = ip.y, w = ip.w, h = ip.h;

  for (int c = 0; c < 3; c++) {
    int bd = c ? out.bit_depth_chroma : out.bit_depth_luma;
    int cw = c ? w / 2 : w, chh = c ? h / 2 : h;
    int xs = c ? xpb / 2 : xpb, ys = c ? ypb / 2 : ypb;
    int shift1 = std::min(4, bd - 8), shift3 = std::max(2, 14 - bd);
    for (int l = 0; l < 2; l++) {
      if (!ip.pred[l]) continue;
      const Picture *ref = ip.ref[l];
      int pw = ref->cw(c), ph = ref->ch(c);
      auto sample = [&](int x, int y) { return (int)ref->at(c, clip3(0, pw - 1, x), clip3(0, ph - 1, y)); };
      int mvx = ip.mv[l][0], mvy = ip.mv[l][1];
      int fx, fy, ix, iy;
      if (c == 0) {
        fx = mvx & 3;
        fy = mvy & 3;
        ix = xs + (mvx >> 2);
        iy = ys + (mvy >> 2);
      } else {
        fx = mvx & 7;
        fy = mvy & 7;
        ix = xs + (mvx >> 3);
        iy = ys + (mvy >> 3);
      }
      int taps = c ? 4 : 8, half = c ? 1 : 3;
      const int *hf = c ? kChromaFilter[fx] : kLumaFilter[fx];
      const int *vf = c ? kChromaFilter[fy] : kLumaFilter[fy];
      for (int y = 0; y < chh; y++)
        for (int x = 0; x < cw; x++) {
          int xi = ix + x, yi = iy + y;
          int v;
          if (!fx && !fy) {
            v = sample(xi, yi) << shift3;
          } else if (!fy) {
            v = 0;
            for (int i = 0; i < taps; i++) v += hf[i] * sample(xi + i - half, yi);
            v >>= shift1;
          } else if (!fx) {
            v = 0;
            for (int i = 0; i < taps; i++) v += vf[i] * sample(xi, yi + i - half);
            v >>= shift1;
          } else {
            int tmp[8];
            for (int j = 0; j < taps; j++) {
              int t = 0;
              for (int i = 0; i < taps; i++) t += hf[i] * sample(xi + i - half, yi + j - half);
              tmp[j] = t >> shift1;
            }
            v = 0;
            for (int i = 0; i < taps; i++) v += vf[i] * tmp[i];
            v >>= 6;
          }
          pred[l][y * cw + x] = v;
        }
    }

    int maxv = (1 << bd) - 1;
    int shift = 14 - bd;
    bool bi = ip.pred[0] && ip.pred[1];
    int l0 = ip.pred[0] ? 0 : 1;
    for (int y = 0; y < chh; y++)
      for (int x = 0; x < cw; x++) {
        int v;
        int i = y * cw + x;
        if (!ip.weighted) {
          if (bi)
            v = (pred[0][i] + pred[1][i] + (1 << shift)) >> (shift + 1);
          else
            v = (pred[l0][i] + (shift > 0 ? 1 << (shift - 1) : 0)) >> shift;
        } else {
          int denom = c ? ip.chroma_denom : ip.luma_denom;
          int log2wd = denom + shift;
          auto wt = [&](int l) {
            const PredWeight &pw = *ip.weight[l];
            return c ? pw.chroma_weight[c - 1] : pw.luma_weight;
          };
          auto of = [&](int l) {
            const PredWeight &pw = *ip.weight[l];
            return (c ? pw.chroma_offset[c - 1] : pw.luma_offset) * (1 << (bd - 8));
          };
          if (bi) {
            v = (pred[0][i] * wt(0) + pred[1][i] * wt(1) + ((of(0) + of(1) + 1) * (1 << log2wd))) >> (log2wd + 1);
          } else if (log2wd >= 1) {
            v = ((pred[l0][i] * wt(l0) + (1 << (log2wd - 1))) >> log2wd) + of(l0);
          } else {
            v = pred[l0][i] * wt(l0) + of(l0);
          }
        }
        out.at(c, xs + x, ys + y) = (uint16_t)clip3(0, maxv, v);
      }
  }
}

void SliceDecoder::inter_predict(int xpb, int ypb, int w, int h, const MotionInfo &mi) {
  InterPrediction ip;
  ip.x = xpb;
  ip.y = ypb;
  ip.w = w;
  ip.h = h;
  ip.weighted = (sh_.slice_type == SLICE_P && pps_.weighted_pred) || (sh_.slice_type == SLICE_B && pps_.weighted_bipred);
  ip.luma_denom = sh_.luma_log2_weight_denom;
  ip.chroma_denom = sh_.chroma_log2_weight_denom;
  for (int l = 0; l < 2; l++) {
    ip.pred[l] = mi.pred[l];
    ip.mv[l][0] = mi.mv[l][0];
    ip.mv[l][1] = mi.mv[l][1];
    if (mi.pred[l]) {
      ip.ref[l] = dec_.ref_list_[l][mi.ref_idx[l]];
      ip.weight[l] = &sh_.weights[l][mi.ref_idx[l]];
    }
  }
  predict_inter_samples(ip, pic_);

  // motion kept for TMVP of later pictures
  for (int y = ypb; y < ypb + h; y += 4)
    for (int x = xpb; x < xpb + w; x += 4) {
      ColMotion &cm = pic_.col[(size_t)(y >> 2) * pic_.col_stride + (x >> 2)];
      cm.intra = false;
      for (int l = 0; l < 2; l++) {
        cm.pred[l] = mi.pred[l];
        cm.mv[l][0] = mi.mv[l][0];
        cm.mv[l][1] = mi.mv[l][1];
        cm.ref_poc[l] = mi.pred[l] ? dec_.ref_list_[l][mi.ref_idx[l]]->poc : 0;
        cm.ref_lt[l] = mi.pred[l] ? dec_.ref_is_lt_[l][mi.ref_idx[l]] : false;
      }
    }
}

}  // namespace nv
