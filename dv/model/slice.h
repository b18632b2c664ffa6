#pragma once

#include "cabac.h"
#include "nv_model.h"

namespace nv {

struct SaoParams {
  int type[3] = {0, 0, 0};
  int band_position[3] = {0, 0, 0};
  int eo_class[3] = {0, 0, 0};
  int offset[3][4] = {};
};

// everything of one picture that the syntax, reconstruction and loop filters share
class SliceDecoder {
 public:
  SliceDecoder(Decoder &dec, const Sps &sps, const Pps &pps, const Partition &part, Picture &pic, const Dumps &dumps);

  void decode_segment(const NalUnit &nal, const SliceHeader &sh);
  void deblock();
  void sao();
  // conceals every CTU not decoded; returns their number
  int conceal();
  bool slice_aborted_ = false;
  int end_ts_ = 0;
  int next_expected_ts_ = 0;
  std::vector<uint8_t> concealed_;
  bool concealed_at(int x, int y) const {
    return concealed_[(y >> sps_.log2_ctb) * part_.w_ctbs + (x >> sps_.log2_ctb)];
  }

 private:
  // slice data (slice.cpp)
  void init_segment_contexts(int ctb_rs, bool dependent);
  void decode_segment_data(const NalUnit &nal, const SliceHeader &sh, int rs, int ts);
  void coding_tree_unit(int ctb_rs);
  void parse_sao(int rx, int ry, int ctb_rs);
  void coding_quadtree(int x0, int y0, int log2, int depth);
  void coding_unit(int x0, int y0, int log2);
  void prediction_unit(int x0, int y0, int w, int h, int xcb, int ycb, int log2cb, int part_idx, bool skip);
  void transform_tree(int x0, int y0, int xbase, int ybase, int log2cb, int log2, int depth, int blk, int max_depth,
                      bool intra_split, bool parent_cbf_cb, bool parent_cbf_cr);
  void transform_unit(int x0, int y0, int xbase, int ybase, int log2, int blk, bool cbf_luma, bool cbf_cb,
                      bool cbf_cr);
  void residual_coding(int x0, int y0, int log2, int c, int16_t *coeff, bool *transform_skip);
  void parse_cu_qp_delta();
  void mvd_coding(int mvd[2]);
  int chroma_mode_of(int luma_mode, int chroma_syntax);
  void set_qp(int x0, int y0, int log2cb);
  void update_qp();

  // availability (6.4.1, 6.4.2)
  int zscan(int x, int y) const;
  bool available(int xc, int yc, int xn, int yn) const;
  bool pu_available(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx, int xn, int yn) const;

  // reconstruction (recon.cpp)
  void intra_predict(int c, int x0, int y0, int log2, int mode);
  void reconstruct_block(int c, int x0, int y0, int log2, int16_t *coeff, bool transform_skip, bool intra_mode_dst,
                         bool has_coeff);
  void derive_merge(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx, int merge_idx,
                    MotionInfo &out);
  void derive_amvp(int xcb, int ycb, int ncbs, int xpb, int ypb, int w, int h, int part_idx, int list, int ref_idx,
                   int mvp_flag, int mv[2]);
  bool temporal_mv(int xpb, int ypb, int w, int h, int list, int ref_idx, int mv[2]);
  void inter_predict(int xpb, int ypb, int w, int h, const MotionInfo &mi);

  // deblocking support (filter.cpp)
  void compute_edges(int x0, int y0, int log2cb);
  int motion_bs(int xp, int yp, int xq, int yq) const;
  using EdgeBeat = std::array<unsigned long long, 2>;
  void dump_edges(int rs);
  void write_edges(const EdgeBeat &v_pu, const EdgeBeat &v_mv, const EdgeBeat &h_pu, const EdgeBeat &h_mv);

 public:
  Decoder &dec_;
  const Sps &sps_;
  const Pps &pps_;
  const Partition &part_;
  Picture &pic_;
  Cabac cabac_;
  FILE *ctu_trace_;
  const Dumps &dumps_;

  // dump support (dump.cpp)
  std::vector<Field> ctu_info(int rs, int ts, bool concealed, bool first_in_slice);
  void dump_frame(const char *kind, int rs = -1, int ts = -1, bool first_in_slice = false, bool concealed = false);
  void dump_concealed(int upto_ts);
  void dump_pred_cu();
  void dump_tb(int c, int xc, int yc, int log2, bool cbf, int mode, const int16_t *coeff, bool ts,
               const std::vector<int> &groups);
  void dump_resid(int c, int xc, int yc, int log2, const int *res, bool zero, bool pcm);
  void dump_pu(int x0, int y0, int w, int h, int part_idx, bool merge, int merge_idx, int idc, const int ref_idx[2],
               const int mvd[2][2], const int mvp[2], const MotionInfo &mi);
  void dump_mf(int rs);
  void dump_sao(const SaoParams &p);
  void flush_cu_dumps();
  void drop_cu_dumps();
  struct Rec {
    std::string kind;
    std::vector<Field> fields;
    int last_field;  // index of last_in_cu, or -1
  };
  std::vector<Rec> tu_buf_, cu_buf_, mv_buf_;
  std::vector<std::string> ipred_buf_;
  std::vector<int> last_groups_;   // non-zero 4x4 groups of the last residual block, in parse order
  int intra_modes_[4] = {1, 1, 1, 1};

  // slice state
  SliceHeader sh_;
  std::vector<SliceHeader> slices_;
  int slice_idx_ = -1;
  int ctb_addr_rs_ = 0, ctb_addr_ts_ = 0;
  BitReader br_;
  ContextSet wpp_store_, dep_store_;
  bool wpp_stored_ = false, dep_stored_ = false;

  // QP state
  int qp_y_ = 26, qp_y_pred_ = 26, last_cu_qp_y_ = 26;
  bool first_qg_in_slice_ = true;
  int cu_qp_delta_val_ = 0;
  bool is_cu_qp_delta_coded_ = false;
  int log2_min_cu_qp_delta_ = 6;
  int qp_bd_y_ = 0, qp_bd_c_ = 0;

  // current CU
  bool cu_bypass_ = false;
  bool cu_intra_ = false;
  bool cu_pcm_ = false;
  int cu_x_ = 0, cu_y_ = 0, cu_log2_ = 3;
  int cu_part_mode_ = 0;
  int intra_chroma_mode_ = 0;  // IntraPredModeC of the CU
  bool merge_flag_ = false;

  // per 4x4 block maps of the picture
  int w4_ = 0, h4_ = 0;
  std::vector<int8_t> pred_mode_;  // -1 not decoded, 0 inter, 1 intra
  std::vector<uint8_t> skip_, depth_, intra_mode_, pcm_, bypass_, nz_coeff_;
  std::vector<int8_t> qp_map_;
  std::vector<MotionInfo> motion_;
  std::vector<uint8_t> edge_v_, edge_h_;  // bit 0 transform edge, bit 1 prediction edge
  std::vector<uint8_t> bs_v_, bs_h_;
  // per CTB
  std::vector<int> ctb_slice_addr_;   // SliceAddrRs, -1 while not decoded
  std::vector<int> ctb_slice_idx_;
  std::vector<SaoParams> ctb_sao_;
  std::vector<int> min_tb_zs_;        // MinTbAddrZs per minimum transform block
  int min_tb_w_ = 0;

  int idx4(int x, int y) const { return (y >> 2) * w4_ + (x >> 2); }
};

}  // namespace nv
