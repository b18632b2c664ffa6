#pragma once

#include <array>
#include <initializer_list>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

namespace nv {

// error classes, numbered as err_class_e of the RTL package
enum ErrClass {
  ERR_SYNTAX_RANGE = 0,
  ERR_CABAC_OFFSET = 1,
  ERR_END_OF_SLICE = 2,
  ERR_RBSP_LEFTOVER = 3,
  ERR_CTU_BITS = 4,
  ERR_TRUNCATED = 5,
  ERR_REF_MISSING = 6,
  ERR_PARAM_SET = 7,
  ERR_SLICE_ORDER = 8,
  ERR_UNSUPPORTED = 9,
  ERR_WATCHDOG = 10,
  ERR_BUS = 11
};

// a bitstream fault that ends the current slice segment
struct DecodeError : std::runtime_error {
  ErrClass err_class;
  DecodeError(ErrClass c, const std::string &what) : std::runtime_error(what), err_class(c) {}
};

[[noreturn]] void fail(ErrClass c, const char *fmt, ...);

// coverage counters of coding tools seen while decoding, printed with --stats
void count(const std::string &what);
void print_counts(FILE *f);

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }
inline int ceil_log2(uint32_t v) {
  int n = 0;
  while ((1u << n) < v) n++;
  return n;
}

// NAL unit types used by the decoder
enum NalType {
  NAL_TRAIL_N = 0,
  NAL_RASL_R = 9,
  NAL_BLA_W_LP = 16,
  NAL_BLA_W_RADL = 17,
  NAL_BLA_N_LP = 18,
  NAL_IDR_W_RADL = 19,
  NAL_IDR_N_LP = 20,
  NAL_CRA = 21,
  NAL_VPS = 32,
  NAL_SPS = 33,
  NAL_PPS = 34,
  NAL_AUD = 35,
  NAL_EOS = 36,
  NAL_EOB = 37,
  NAL_FD = 38,
  NAL_SEI_PREFIX = 39,
  NAL_SEI_SUFFIX = 40
};

// one NAL unit: its RBSP and the positions of the emulation-prevention bytes removed from it
struct NalUnit {
  size_t offset = 0;               // byte offset of the first header byte in the byte stream
  int type = 0;
  int layer_id = 0;
  int temporal_id_plus1 = 0;
  std::vector<uint8_t> rbsp;       // header bytes included
  std::vector<size_t> epb_rbsp_pos; // RBSP byte index that followed each removed 03
};

std::vector<NalUnit> split_nal_units(const std::vector<uint8_t> &stream);

class BitReader {
 public:
  BitReader() = default;
  BitReader(const NalUnit *nal, size_t start_bit) : nal_(nal), pos_(start_bit) {}

  uint32_t u(int n, const char *name = "");
  int flag(const char *name = "") { return (int)u(1, name); }
  uint32_t ue(const char *name = "", uint32_t max = 0xfffffffeu);
  int32_t se(const char *name = "", int32_t lo = INT32_MIN + 1, int32_t hi = INT32_MAX);
  bool byte_aligned() const { return (pos_ & 7) == 0; }
  size_t pos() const { return pos_; }
  void seek(size_t p) { pos_ = p; }
  // first bit of the element read last, which header error records give
  size_t element_start() const { return elem_; }
  void mark(size_t p) { elem_ = p; }
  size_t size_bits() const { return nal_->rbsp.size() * 8; }
  bool more_rbsp_data() const;
  // escaped byte position from the start of the NAL unit, counting removed bytes before pos
  size_t escaped_byte(size_t bitpos) const;
  const NalUnit *nal() const { return nal_; }
  // every named element read outside slice data: stream byte offset, bit mask, RBSP bit position, name, value
  static FILE *syntax_trace;
  void set_traced() { traced_ = true; }

 private:
  void trace(size_t start, const char *name, long long value) const;
  const NalUnit *nal_ = nullptr;
  int depth_ = 0;
  bool traced_ = false;
  size_t pos_ = 0;
  size_t elem_ = 0;
};

// parameter sets

struct ShortTermRps {
  int num_negative = 0;
  int num_positive = 0;
  int delta_poc[32] = {}; // negatives first (descending), then positives
  bool used[32] = {};
  int num_pics() const { return num_negative + num_positive; }
};

struct ScalingList {
  // coded lists in diagonal order: [sizeId][matrixId][i], DC for sizeId 2 and 3
  uint8_t list[4][6][64];
  uint8_t dc[4][6];
  void set_default();
  // expanded factors m[x][y] for log2 size 2..5, matrixId (3 * inter + cIdx)
  std::vector<uint8_t> factor[4][6];
  void expand();
};

struct Vps {
  bool valid = false;
};

struct Sps {
  bool valid = false;
  int id = 0;
  int vps_id = 0;
  int max_sub_layers = 1;
  int profile_idc = 0;
  int level_idc = 0;
  int chroma_format_idc = 1;
  int width = 0, height = 0;
  bool conf_window = false;
  int conf_left = 0, conf_right = 0, conf_top = 0, conf_bottom = 0;
  int bit_depth_luma = 8, bit_depth_chroma = 8;
  int log2_max_poc_lsb = 4;
  int max_dec_pic_buffering[8] = {}, max_num_reorder[8] = {}, max_latency_increase_plus1[8] = {};
  int log2_min_cb = 3, log2_ctb = 4, log2_min_tb = 2, log2_max_tb = 5;
  int max_th_depth_inter = 0, max_th_depth_intra = 0;
  bool scaling_list_enabled = false;
  ScalingList scaling;
  bool amp = false, sao = false;
  bool pcm = false;
  int pcm_bit_depth_luma = 8, pcm_bit_depth_chroma = 8;
  int log2_min_pcm = 3, log2_max_pcm = 3;
  bool pcm_loop_filter_disabled = false;
  std::vector<ShortTermRps> st_rps;
  bool long_term_present = false;
  std::vector<int> lt_poc_lsb;
  std::vector<bool> lt_used;
  bool temporal_mvp = false;
  bool strong_intra_smoothing = false;

  // derived
  int ctb_size = 16;
  int width_ctbs = 0, height_ctbs = 0, size_ctbs = 0;
  int min_cb_w = 0, min_cb_h = 0;
};

struct Pps {
  bool valid = false;
  int id = 0;
  int sps_id = 0;
  bool dependent_slices = false;
  bool output_flag_present = false;
  int num_extra_slice_header_bits = 0;
  bool sign_data_hiding = false;
  bool cabac_init_present = false;
  int num_ref_idx_l0_default = 1, num_ref_idx_l1_default = 1;
  int init_qp = 26;
  bool constrained_intra_pred = false;
  bool transform_skip = false;
  bool cu_qp_delta = false;
  int diff_cu_qp_delta_depth = 0;
  int cb_qp_offset = 0, cr_qp_offset = 0;
  bool slice_chroma_qp_offsets_present = false;
  bool weighted_pred = false, weighted_bipred = false;
  bool transquant_bypass = false;
  bool tiles = false;
  bool entropy_coding_sync = false;
  int num_tile_cols = 1, num_tile_rows = 1;
  bool uniform_spacing = true;
  std::vector<int> col_width_in, row_height_in;
  bool loop_filter_across_tiles = true;
  bool loop_filter_across_slices = false;
  bool deblocking_control_present = false;
  bool deblocking_override_enabled = false;
  bool deblocking_disabled = false;
  int beta_offset_div2 = 0, tc_offset_div2 = 0;
  bool scaling_list_present = false;
  ScalingList scaling;
  bool lists_modification_present = false;
  int log2_parallel_merge_level = 2;
  bool slice_header_extension_present = false;
};

// picture partition derived from an SPS and a PPS
struct Partition {
  int w_ctbs = 0, h_ctbs = 0, size = 0;
  std::vector<int> col_bd, row_bd;        // tile column and row starts in CTBs, plus the end
  std::vector<int> rs_to_ts, ts_to_rs, tile_id; // tile_id indexed by ts
  std::vector<int> tile_of_rs;
  void build(const Sps &sps, const Pps &pps);
};

struct PredWeight {
  int luma_weight = 0, luma_offset = 0;
  int chroma_weight[2] = {0, 0}, chroma_offset[2] = {0, 0};
  bool luma_flag = false, chroma_flag = false;
};

enum SliceType { SLICE_B = 0, SLICE_P = 1, SLICE_I = 2 };

struct SliceHeader {
  bool first_slice_in_pic = false;
  bool no_output_of_prior_pics = false;
  int pps_id = 0;
  bool dependent = false;
  int segment_addr = 0;       // slice_segment_address (raster scan)
  int slice_addr_rs = 0;      // SliceAddrRs of the slice the segment belongs to
  size_t addr_bit = 16;       // first bit of slice_segment_address, or of the header when it is absent
  size_t rps_bit = 0;         // first bit of short_term_ref_pic_set_sps_flag
  size_t poc_bit = 0;         // first bit of slice_pic_order_cnt_lsb
  std::vector<bool> rps_syntax; // the bits from short_term_ref_pic_set_sps_flag to the last long-term entry
  int slice_type = SLICE_I;
  bool pic_output_flag = true;
  int poc_lsb = 0;
  bool st_rps_sps_flag = false;
  int st_rps_idx = 0;
  ShortTermRps st_rps;
  int st_rps_bits = 0;
  int num_long_term_sps = 0, num_long_term_pics = 0;
  int lt_poc[32] = {};       // poc_lsb_lt, resolved to the full POC when the picture starts
  long long lt_cycle[32] = {}; // DeltaPocMsbCycleLt
  bool lt_used[32] = {};
  bool lt_msb_present[32] = {};
  bool temporal_mvp = false;
  bool sao_luma = false, sao_chroma = false;
  int num_ref_idx[2] = {0, 0};
  bool list_mod_flag[2] = {false, false};
  int list_entry[2][16] = {};
  bool mvd_l1_zero = false;
  bool cabac_init_flag = false;
  bool collocated_from_l0 = true;
  int collocated_ref_idx = 0;
  int luma_log2_weight_denom = 0, chroma_log2_weight_denom = 0;
  bool weights_present = false;
  PredWeight weights[2][16];
  int max_num_merge_cand = 5;
  int slice_qp_delta = 0;
  int slice_qp = 26;
  int cb_qp_offset = 0, cr_qp_offset = 0;
  bool deblocking_override = false;
  bool deblocking_disabled = false;
  int beta_offset_div2 = 0, tc_offset_div2 = 0;
  bool loop_filter_across_slices = false;
  int num_entry_points = 0;
  int offset_len = 0;
  std::vector<uint32_t> entry_point_offset; // entry_point_offset_minus1 + 1
  size_t data_bit = 0;                       // first bit of slice data in the RBSP
  int num_pic_total_curr = 0;
};

// motion of one 4x4 block
struct MotionInfo {
  int8_t pred[2] = {0, 0};
  int8_t ref_idx[2] = {-1, -1};
  int16_t mv[2][2] = {{0, 0}, {0, 0}};
};

// motion kept with a reference picture for TMVP
struct ColMotion {
  bool intra = true;
  bool pred[2] = {false, false};
  int16_t mv[2][2] = {{0, 0}, {0, 0}};
  int ref_poc[2] = {0, 0};
  bool ref_lt[2] = {false, false};
};

struct Picture {
  int width = 0, height = 0;
  int bit_depth_luma = 8, bit_depth_chroma = 8;
  std::vector<uint16_t> plane[3];
  int stride[3] = {0, 0, 0};
  int poc = 0;
  bool is_ref = false;      // used for short- or long-term reference
  bool long_term = false;
  bool output_pending = false;
  int latency_count = 0;
  bool output_flag = true;
  int decode_index = 0;
  int cvs = 0;
  std::vector<ColMotion> col;   // per 4x4 block
  int col_stride = 0;
  bool missing = false;
  bool damaged = false;
  int temporal_id = 0;
  bool concealed_whole = false;  // its POC was assigned by the decoder
  bool not_stored = false;       // concealed whole into a full DPB, so kept out of it

  void alloc(int w, int h, int bdl, int bdc);
  uint16_t &at(int c, int x, int y) { return plane[c][(size_t)y * stride[c] + x]; }
  uint16_t at(int c, int x, int y) const { return plane[c][(size_t)y * stride[c] + x]; }
  int cw(int c) const { return c ? width / 2 : width; }
  int ch(int c) const { return c ? height / 2 : height; }
};

// one PU of inter prediction, as the decoder and the --predict mode give it
struct InterPrediction {
  int x = 0, y = 0, w = 0, h = 0;
  bool pred[2] = {false, false};
  const Picture *ref[2] = {nullptr, nullptr};
  int mv[2][2] = {{0, 0}, {0, 0}};
  bool weighted = false;
  int luma_denom = 0, chroma_denom = 0;
  const PredWeight *weight[2] = {nullptr, nullptr};
};

void predict_inter_samples(const InterPrediction &ip, Picture &out);
int run_predict(const char *in, const char *out);
void dump_ipred(FILE *f, const Picture &pic, int x, int y, int w, int h);

// dump streams selected on the command line
struct Dumps {
  FILE *bins = nullptr;
  FILE *slices = nullptr;
  FILE *errors = nullptr;
  FILE *ctu = nullptr;
  FILE *cu = nullptr;
  FILE *tu = nullptr;
  FILE *pred = nullptr;
  FILE *lf = nullptr;
  FILE *mv = nullptr;
  FILE *ipred = nullptr;
  FILE *mf = nullptr;
  FILE *resid = nullptr;
  FILE *pictures = nullptr;
  FILE *edges = nullptr;
  FILE *nals = nullptr;
  std::string stages;  // directory for reconstructed, deblocked and SAO pictures
  FILE *memory = nullptr;  // every decoded picture in decode order, NV12 or P010, uncropped
  FILE *motion = nullptr;  // the motion field of every picture in decode order
  FILE *ctu_map = nullptr;
};

// one dump record: a kind word, then fields in hex, each masked to its width in the RTL package
struct Field {
  long long value;
  int width;
};
void record(FILE *f, const char *kind, std::initializer_list<Field> fields);
void record(FILE *f, const char *kind, const std::vector<Field> &fields);

class Cabac;
class SliceDecoder;

class Decoder {
 public:
  explicit Decoder(const Dumps &dumps);
  ~Decoder();
  void decode_stream(const std::vector<uint8_t> &stream);
  Picture *concealment_reference() const { return conceal_ref_; }
  void flush_output();

  // output: pictures in output order (yuv), and per picture in decode order
  FILE *out_yuv = nullptr;
  bool skip_loop_filter = false;  // to compare with ffmpeg -skip_loop_filter all
  std::string per_pic_dir;
  std::vector<size_t> job_starts;  // stream byte offsets where the host's jobs begin; empty without jobs
  int largest_width = 0, largest_height = 0;  // the job's largest picture, 0 when not given
  int pitch = 0;                              // the job's pitch in bytes, 0 when not given
  int pictures_decoded = 0;
  int errors = 0;

  void report_error(ErrClass c, const std::string &what, int ctb_addr = -1);
  // DPB slots of a stream, which every reference picture (a generated one included) holds
  static constexpr int kDpbSlots = 16;

 private:
  friend class SliceDecoder;
  void decode_nal(const NalUnit &nal);
  void parse_vps(BitReader &br);
  void parse_sps(BitReader &br);
  void parse_pps(BitReader &br);
  void check_pps_limits(const Pps &p, const Sps &s);
  void parse_slice_header(BitReader &br, const NalUnit &nal, SliceHeader &sh);
  void start_picture(const NalUnit &nal, SliceHeader &sh);
  void finish_picture();
  void build_ref_lists(SliceHeader &sh);
  std::vector<Picture *> initial_list(int l, int n, std::vector<bool> *lt, std::vector<bool> *missing = nullptr);
  int collocated_poc(const SliceHeader &sh);
  void check_picture_order(const NalUnit &nal, const SliceHeader &sh, const Sps &sps, bool new_cvs);
  int picture_order_count(const SliceHeader &sh, const Sps &sps, bool new_cvs) const;
  void output_cvs();
  void bump();
  void dump_nals(const std::vector<NalUnit> &nals);
  void bump_while_needed(bool check_fullness);
  void write_picture(const Picture &pic, FILE *f);
  Picture *generate_missing(int poc, bool lt, bool stored);
  void dump_slice(const SliceHeader &sh);
  void flush_slice_dump(int end_ts);
  void dump_pic();
  void write_stage(const char *stage);
  void write_memory_format();
  void write_motion_field();
  void begin_job();
  void end_job();
  void conceal_lost_picture();
  std::vector<std::pair<std::string, std::vector<Field>>> pending_slice_;

  Dumps dumps_;
  Vps vps_[16];
  int vps_max_layer_id_ = -1;  // the largest vps_max_layer_id received, -1 before the first VPS
  Sps sps_[16];
  Pps pps_[64];
  std::vector<uint8_t> pending_pps_[64];  // a PPS that came before its SPS, parsed when a slice names it
  NalUnit pending_pps_nal_[64];

  // current picture state
  std::shared_ptr<Picture> cur_;
  const Sps *sps_cur_ = nullptr;
  const Pps *pps_cur_ = nullptr;
  Sps sps_active_;
  Pps pps_active_;
  Partition part_;
  SliceHeader prev_indep_sh_;
  bool pic_active_ = false;
  bool skip_picture_ = false;
  bool in_slice_data_ = false;
  // addresses of the segment whose header is being parsed, once slice_segment_address is read
  int hdr_segment_addr_ = -1;
  int hdr_slice_addr_ = -1;
  // bit position that the next record gives in place of the arithmetic decoder's
  long long record_bit_ = -1;
  size_t cur_nal_offset_ = 0;
  const BitReader *cur_br_ = nullptr;
  BitReader hdr_br_;
  const std::vector<NalUnit> *nals_ = nullptr;
  size_t nal_index_ = 0;
  Picture *conceal_ref_ = nullptr;
  int next_segment_ts(const Pps &pps, const Sps &sps);
  int nal_type_cur_ = 0;
  std::unique_ptr<SliceDecoder> slice_dec_;

  // POC and DPB
  int prev_poc_tid0_ = 0;
  bool first_picture_ = true;
  bool after_eos_ = false;
  bool no_rasl_output_ = false;
  int cvs_index_ = 0;
  std::vector<std::shared_ptr<Picture>> dpb_;
  std::vector<std::shared_ptr<Picture>> stand_ins_;
  std::vector<std::shared_ptr<Picture>> pending_output_;
  int decode_count_ = 0;
  std::shared_ptr<Picture> last_decoded_;
  std::vector<uint8_t> sps_rbsp_[16];
  std::vector<uint8_t> active_sps_rbsp_;
  std::vector<uint8_t> pps_rbsp_[64];
  std::vector<uint8_t> active_pps_rbsp_;
  bool pps_changed_in_pic_ = false;
  int cur_poc_lsb_ = 0;
  // the picture's first segment, against which its later segments are compared
  SliceHeader pic_first_sh_;
  int pic_temporal_id_ = 0;
  bool pic_col_set_ = false;
  int pic_col_poc_ = 0;
  // the associated IRAP picture of leading and trailing pictures
  bool irap_seen_ = false;
  int irap_poc_ = 0;

  // POC of the records: 0 until the first slice segment header of the picture reaches slice_pic_order_cnt_lsb (an IDR
  // picture's from where it would be), then the POC that header gives
  bool poc_known_ = false;
  int coded_poc_ = 0;

  // job state when the host's jobs are given
  size_t job_index_ = 0;
  size_t job_end_nal_ = SIZE_MAX;
  bool job_pic_started_ = false;
  bool job_vcl_seen_ = false;
  bool job_header_ok_ = false;

 public:
  // reference lists of the current slice
  Picture *ref_list_[2][16] = {};
  bool ref_is_lt_[2][16] = {};
  int ref_poc_[2][16] = {};
  std::vector<Picture *> rps_st_curr_before_, rps_st_curr_after_, rps_lt_curr_;
  // the entries that stand in for a missing picture
  std::vector<bool> rps_st_curr_before_missing_, rps_st_curr_after_missing_, rps_lt_curr_missing_;
};

}  // namespace nv
