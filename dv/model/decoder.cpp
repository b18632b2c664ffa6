#include <algorithm>
#include <cstring>

#include "slice.h"

namespace nv {

void Picture::alloc(int w, int h, int bdl, int bdc) {
  width = w;
  height = h;
  bit_depth_luma = bdl;
  bit_depth_chroma = bdc;
  stride[0] = w;
  stride[1] = stride[2] = w / 2;
  plane[0].assign((size_t)w * h, (uint16_t)(1 << (bdl - 1)));
  plane[1].assign((size_t)(w / 2) * (h / 2), (uint16_t)(1 << (bdc - 1)));
  plane[2].assign((size_t)(w / 2) * (h / 2), (uint16_t)(1 << (bdc - 1)));
  col_stride = (w + 3) / 4;
  col.assign((size_t)col_stride * ((h + 3) / 4), ColMotion());
}

Decoder::Decoder(const Dumps &dumps) : dumps_(dumps) {}
Decoder::~Decoder() = default;

void Decoder::report_error(ErrClass c, const std::string &what, int ctb_addr) {
  errors++;
  int slice = slice_dec_ ? slice_dec_->sh_.slice_addr_rs : 0;
  // a header error names the segment once its address is known, and slice 0 and CTU 0 before
  if (!in_slice_data_) {
    slice = std::max(hdr_slice_addr_, 0);
    ctb_addr = std::max(hdr_segment_addr_, 0);
  }
  size_t bit = !cur_br_ ? 0 : in_slice_data_ ? cur_br_->pos() : cur_br_->element_start();
  if (record_bit_ >= 0) bit = (size_t)record_bit_;
  // a record carries 0 until the picture's first slice segment header reaches slice_pic_order_cnt_lsb, then the POC
  // that header gives, and the picture's own once it has started, so a picture concealed whole keeps the coded POC
  int poc = !poc_known_ ? 0 : cur_ && pic_active_ ? cur_->poc : coded_poc_;
  if (dumps_.errors)
    fprintf(dumps_.errors, "err %x 0 %x %x %x %x %x # %s\n", (unsigned)c, slice, ctb_addr < 0 ? 0u : (unsigned)ctb_addr,
            (unsigned)cur_nal_offset_, (unsigned)bit, (unsigned)poc, what.c_str());
  record_bit_ = -1;
  fprintf(stderr, "error class %d: %s\n", (int)c, what.c_str());
}

void Decoder::decode_stream(const std::vector<uint8_t> &stream) {
  std::vector<NalUnit> nals = split_nal_units(stream);
  nals_ = &nals;
  if (dumps_.nals) dump_nals(nals);
  job_index_ = 0;
  for (nal_index_ = 0; nal_index_ < nals.size(); nal_index_++) {
    const NalUnit &nal = nals[nal_index_];
    while (job_index_ < job_starts.size() && nal.offset >= job_starts[job_index_]) {
      if (job_index_ > 0) end_job();
      begin_job();
      job_index_++;
    }
    cur_nal_offset_ = nal.offset;
    cur_br_ = nullptr;
    hdr_segment_addr_ = hdr_slice_addr_ = -1;
    try {
      decode_nal(nal);
    } catch (const DecodeError &e) {
      int ctb = -1;
      if (slice_dec_ && in_slice_data_) ctb = slice_dec_->ctb_addr_rs_;
      report_error(e.err_class, e.what(), ctb);
    }
    in_slice_data_ = false;
  }
  cur_br_ = nullptr;
  if (job_index_ > 0) end_job();
  finish_picture();
  output_cvs();
  nals_ = nullptr;
}

void Decoder::decode_nal(const NalUnit &nal) {
  hdr_br_ = BitReader(&nal, 16);
  hdr_br_.set_traced();
  BitReader &br = hdr_br_;
  cur_br_ = &hdr_br_;
  // a unit whose NAL header fails is dropped before it counts as slice data
  if (nal.rbsp[0] & 0x80) fail(ERR_SYNTAX_RANGE, "forbidden_zero_bit is 1");
  if (vps_max_layer_id_ >= 0 && nal.layer_id > vps_max_layer_id_) {
    br.mark(7);
    fail(ERR_SYNTAX_RANGE, "nuh_layer_id %d above every vps_max_layer_id received", nal.layer_id);
  }
  if (nal.temporal_id_plus1 == 0) {
    br.mark(13);
    fail(ERR_SYNTAX_RANGE, "nuh_temporal_id_plus1 is 0");
  }
  if (nal.layer_id != 0) return;
  bool irap = nal.type >= NAL_BLA_W_LP && nal.type <= 23;
  bool sub_layer_switch = nal.type >= 2 && nal.type <= 5;
  int tid = nal.temporal_id_plus1 - 1;
  if (((irap || nal.type == NAL_VPS || nal.type == NAL_SPS) && tid != 0) || (sub_layer_switch && tid == 0)) {
    br.mark(13);
    fail(ERR_SYNTAX_RANGE, "TemporalId %d in a NAL unit of type %d", tid, nal.type);
  }
  switch (nal.type) {
    case NAL_VPS: parse_vps(br); return;
    case NAL_SPS: parse_sps(br); return;
    case NAL_PPS: parse_pps(br); return;
    case NAL_EOS:
      finish_picture();
      after_eos_ = true;
      return;
    default: break;
  }
  bool vcl = nal.type <= NAL_RASL_R || (nal.type >= NAL_BLA_W_LP && nal.type <= NAL_CRA);
  if (!vcl) return;

  SliceHeader sh;
  bool jobs = !job_starts.empty();
  bool first = br.u(1) != 0;
  br.seek(16);
  if (jobs) job_vcl_seen_ = true;
  // the RASL pictures of an IRAP picture with NoRaslOutputFlag 1 are skipped after first_slice_segment_in_pic_flag;
  // in a picture already started the segment is checked as any later one
  bool started = jobs ? job_pic_started_ : (!first && pic_active_);
  if ((nal.type == 8 || nal.type == NAL_RASL_R) && no_rasl_output_ && !first_picture_ && !started) {
    if (first && !(jobs && job_pic_started_)) finish_picture();
    skip_picture_ = true;
    if (jobs) job_header_ok_ = true;
    return;
  }
  if (first && !(jobs && job_pic_started_)) {
    finish_picture();
    poc_known_ = false;
  }
  cur_br_ = &br;
  try {
    parse_slice_header(br, nal, sh);
  } catch (const DecodeError &) {
    // a segment whose header fails is dropped; dependent segments that follow it are dropped too
    if (slice_dec_ && pic_active_) slice_dec_->slice_aborted_ = true;
    throw;
  }
  if (sh.first_slice_in_pic) {
    start_picture(nal, sh);
    if (jobs) job_pic_started_ = true;
  }
  if (jobs) job_header_ok_ = true;
  if (skip_picture_) return;
  if (sh.dependent && slice_dec_->slice_aborted_) return;
  flush_slice_dump(part_.rs_to_ts[sh.segment_addr]);
  if (part_.rs_to_ts[sh.segment_addr] < slice_dec_->next_expected_ts_) {
    slice_dec_->slice_aborted_ = true;
    br.mark(sh.addr_bit);
    fail(ERR_SLICE_ORDER, "slice segment at CTU %d starts before the next expected CTU", sh.segment_addr);
  }
  // after a segment that ended cleanly, a later start means a lost segment; the record is written and the segment
  // is decoded, so that decoding resumes at it
  if (!sh.first_slice_in_pic && !slice_dec_->slice_aborted_ &&
      part_.rs_to_ts[sh.segment_addr] > slice_dec_->next_expected_ts_) {
    record_bit_ = (long long)sh.addr_bit;
    report_error(ERR_SLICE_ORDER, "slice segment at CTU " + std::to_string(sh.segment_addr) +
                                      " leaves a gap after the previous segment");
  }
  count(sh.slice_type == SLICE_I ? "slice_I" : sh.slice_type == SLICE_P ? "slice_P" : "slice_B");
  if (sh.dependent) count("slice_dependent");
  if (!sh.first_slice_in_pic) count("slice_not_first");
  if (sh.num_long_term_sps + sh.num_long_term_pics) count("slice_long_term_refs");
  if (sh.list_mod_flag[0] || sh.list_mod_flag[1]) count("slice_list_modification");
  if (sh.deblocking_disabled) count("slice_deblocking_disabled");
  if (sps_active_.scaling_list_enabled) count("slice_scaling_lists");
  if (pps_active_.tiles) count("slice_tiles");
  if (pps_active_.entropy_coding_sync) count("slice_wpp");
  if (sh.temporal_mvp) count("slice_tmvp");
  if (!sh.dependent) build_ref_lists(sh);
  if (!sh.dependent && sh.slice_type != SLICE_I && sh.temporal_mvp && !pic_col_set_) {
    pic_col_set_ = true;
    pic_col_poc_ = ref_poc_[sh.collocated_from_l0 ? 0 : 1][sh.collocated_ref_idx];
  }
  if (dumps_.slices) dump_slice(sh);
  in_slice_data_ = true;
  cur_br_ = &slice_dec_->br_;
  slice_dec_->end_ts_ = next_segment_ts(pps_active_, sps_active_);
  slice_dec_->decode_segment(nal, sh);
}

// PicOrderCntVal of 8.3.1 for a picture about to start, without changing the POC state
int Decoder::picture_order_count(const SliceHeader &sh, const Sps &sps, bool new_cvs) const {
  if (new_cvs) return sh.poc_lsb;
  int max_lsb = 1 << sps.log2_max_poc_lsb;
  int prev_lsb = prev_poc_tid0_ & (max_lsb - 1);
  int prev_msb = prev_poc_tid0_ - prev_lsb;
  int msb = prev_msb;
  if (sh.poc_lsb < prev_lsb && prev_lsb - sh.poc_lsb >= max_lsb / 2)
    msb = prev_msb + max_lsb;
  else if (sh.poc_lsb > prev_lsb && sh.poc_lsb - prev_lsb > max_lsb / 2)
    msb = prev_msb - max_lsb;
  return msb + sh.poc_lsb;
}

// the order of a picture against its associated IRAP picture and the pictures of its coded video sequence, checked
// before the picture changes any state
void Decoder::check_picture_order(const NalUnit &nal, const SliceHeader &sh, const Sps &sps, bool new_cvs) {
  if (nal.type == NAL_IDR_W_RADL || nal.type == NAL_IDR_N_LP || new_cvs) return;
  int poc = picture_order_count(sh, sps, false);
  bool irap = nal.type >= NAL_BLA_W_LP && nal.type <= 23;
  bool leading = nal.type >= 6 && nal.type <= 9;
  hdr_br_.mark(sh.poc_bit);
  if (irap_seen_ && leading && poc >= irap_poc_)
    fail(ERR_SLICE_ORDER, "leading picture with POC %d not before its IRAP picture's %d", poc, irap_poc_);
  if (irap_seen_ && !leading && !irap && poc <= irap_poc_)
    fail(ERR_SLICE_ORDER, "trailing picture with POC %d not after its IRAP picture's %d", poc, irap_poc_);
  for (auto &p : dpb_)
    if (p->is_ref && !p->missing && !p->concealed_whole && p->cvs == cvs_index_ && p->poc == poc)
      fail(ERR_SLICE_ORDER, "POC %d is already in the DPB", poc);
}

void Decoder::start_picture(const NalUnit &nal, SliceHeader &sh) {
  cur_poc_lsb_ = sh.poc_lsb;
  pps_active_ = pps_[sh.pps_id];
  sps_active_ = sps_[pps_active_.sps_id];
  active_sps_rbsp_ = sps_rbsp_[pps_active_.sps_id];
  active_pps_rbsp_ = pps_rbsp_[sh.pps_id];
  pps_changed_in_pic_ = false;
  const Sps &sps = sps_active_;
  nal_type_cur_ = nal.type;
  bool irap = nal.type >= NAL_BLA_W_LP && nal.type <= 23;
  bool idr = nal.type == NAL_IDR_W_RADL || nal.type == NAL_IDR_N_LP;
  skip_picture_ = false;
  if (irap) {
    no_rasl_output_ = idr || nal.type <= NAL_BLA_N_LP || first_picture_ || after_eos_;
  } else if (first_picture_ && job_starts.empty()) {
    // a stream that does not start with an IRAP picture: decoding starts at the first one, except when the host
    // gives jobs, which decode it with its references missing
    skip_picture_ = true;
    return;
  }
  if ((nal.type == 8 || nal.type == NAL_RASL_R) && no_rasl_output_) {
    skip_picture_ = true;
    return;
  }

  // picture order count (8.3.1)
  int max_lsb = 1 << sps.log2_max_poc_lsb;
  int msb;
  if (irap && no_rasl_output_) {
    msb = 0;
  } else {
    int prev_lsb = prev_poc_tid0_ & (max_lsb - 1);
    int prev_msb = prev_poc_tid0_ - prev_lsb;
    if (sh.poc_lsb < prev_lsb && prev_lsb - sh.poc_lsb >= max_lsb / 2)
      msb = prev_msb + max_lsb;
    else if (sh.poc_lsb > prev_lsb && sh.poc_lsb - prev_lsb > max_lsb / 2)
      msb = prev_msb - max_lsb;
    else
      msb = prev_msb;
  }
  int poc = msb + sh.poc_lsb;
  bool sub_layer_non_ref = nal.type <= 14 && (nal.type % 2) == 0;
  bool rasl_radl = nal.type >= 6 && nal.type <= 9;
  if (nal.temporal_id_plus1 == 1 && !rasl_radl && !sub_layer_non_ref) prev_poc_tid0_ = poc;

  if (irap && no_rasl_output_) {
    // a new coded video sequence: pictures of the previous one are output first
    // C.5.2.2: a CRA after an end of sequence discards the pictures not yet output, as ffmpeg does
    bool no_output = nal.type == NAL_CRA ? after_eos_ : sh.no_output_of_prior_pics;
    if (!first_picture_ && !no_output) output_cvs();
    pending_output_.clear();
    for (auto &p : dpb_) p->is_ref = false;
    cvs_index_++;
  }
  first_picture_ = false;
  after_eos_ = false;
  if (irap) {
    irap_seen_ = true;
    irap_poc_ = poc;
  }

  // reference picture set (8.3.2)
  rps_st_curr_before_.clear();
  rps_st_curr_after_.clear();
  rps_lt_curr_.clear();
  rps_st_curr_before_missing_.clear();
  rps_st_curr_after_missing_.clear();
  rps_lt_curr_missing_.clear();
  std::vector<Picture *> keep;
  conceal_ref_ = nullptr;
  stand_ins_.clear();

  // NumPicTotalCurr of a BLA or CRA picture (7.4.7.2)
  if (irap && !idr && nal.type <= NAL_CRA && sh.num_pic_total_curr != 0) {
    // only recorded, as the picture's I slices read no reference; REF_MISSING of the same entries follows
    hdr_br_.mark(sh.rps_bit);
    report_error(ERR_SYNTAX_RANGE,
                 "NumPicTotalCurr " + std::to_string(sh.num_pic_total_curr) + " in a BLA or CRA picture");
  }

  if (!idr) {
    // entries: list 0 st-curr-before, 1 st-curr-after, 2 st-foll, 3 lt-curr, 4 lt-foll
    struct Entry {
      int poc;
      int list;
      bool lt;
      Picture *pic;
    };
    std::vector<Entry> entries;
    auto usable = [&](Picture *p) { return p->width == sps.width && p->height == sps.height; };
    int n_lt = sh.num_long_term_sps + sh.num_long_term_pics;
    for (int i = 0; i < n_lt; i++) {
      long long target = sh.lt_poc[i];
      bool full = sh.lt_msb_present[i];
      if (full) target = poc - sh.lt_cycle[i] * max_lsb - (poc & (max_lsb - 1)) + sh.lt_poc[i];
      Picture *found = nullptr;
      for (auto &p : dpb_)
        if (p->is_ref && (full ? p->poc == target : (p->poc & (max_lsb - 1)) == target)) found = p.get();
      entries.push_back({found ? found->poc : (int)target, sh.lt_used[i] ? 3 : 4, true, found});
    }
    for (int i = 0; i < sh.st_rps.num_pics(); i++) {
      int target = poc + sh.st_rps.delta_poc[i];
      Picture *found = nullptr;
      for (auto &p : dpb_)
        if (p->is_ref && !p->long_term && p->poc == target) found = p.get();
      for (const Entry &e : entries)
        if (e.pic == found && e.lt) found = nullptr;
      entries.push_back({target, !sh.st_rps.used[i] ? 2 : (i < sh.st_rps.num_negative ? 0 : 1), false, found});
    }
    // concealment reference: the present RPS picture nearest in POC, the earlier one on a tie
    std::vector<bool> above_tid(entries.size());
    for (size_t i = 0; i < entries.size(); i++)
      above_tid[i] = entries[i].pic && entries[i].list != 2 && entries[i].list != 4 &&
                     entries[i].pic->temporal_id > nal.temporal_id_plus1 - 1;
    for (size_t i = 0; i < entries.size(); i++) {
      const Entry &e = entries[i];
      // a current entry above the picture's TemporalId counts as missing, so it is no concealment reference
      if (!e.pic || !usable(e.pic) || above_tid[i]) continue;
      int d = std::abs(e.pic->poc - poc), best = conceal_ref_ ? std::abs(conceal_ref_->poc - poc) : INT32_MAX;
      if (d < best || (d == best && e.pic->poc < conceal_ref_->poc)) conceal_ref_ = e.pic;
    }
    for (Entry &e : entries) {
      // a held picture of another size or a higher TemporalId stays held, but is no list entry
      bool held = e.pic != nullptr;
      if (e.pic) keep.push_back(e.pic);
      if (e.pic && !usable(e.pic)) e.pic = nullptr;
      if (e.pic && e.list != 2 && e.list != 4 && e.pic->temporal_id > nal.temporal_id_plus1 - 1) e.pic = nullptr;
      bool stand_in = false;
      if (!e.pic && (e.list == 0 || e.list == 1 || e.list == 3)) {
        stand_in = true;
        // named at the start of the picture's RPS syntax, whichever entry is missing
        hdr_br_.mark(sh.rps_bit);
        report_error(ERR_REF_MISSING, "reference picture with POC " + std::to_string(e.poc) +
                                          (held ? " unusable" : " missing"));
        e.pic = conceal_ref_ ? conceal_ref_ : generate_missing(e.poc, e.lt, !held);
        keep.push_back(e.pic);
      }
      if (!e.pic) continue;
      if (e.list == 0) rps_st_curr_before_.push_back(e.pic);
      if (e.list == 1) rps_st_curr_after_.push_back(e.pic);
      if (e.list == 3) rps_lt_curr_.push_back(e.pic);
      if (e.list == 0) rps_st_curr_before_missing_.push_back(stand_in);
      if (e.list == 1) rps_st_curr_after_missing_.push_back(stand_in);
      if (e.list == 3) rps_lt_curr_missing_.push_back(stand_in);
      if (e.lt) e.pic->long_term = true;
    }
  }
  for (auto &p : dpb_)
    if (std::find(keep.begin(), keep.end(), p.get()) == keep.end()) p->is_ref = false;
  dpb_.erase(std::remove_if(dpb_.begin(), dpb_.end(), [](const std::shared_ptr<Picture> &p) { return !p->is_ref; }),
             dpb_.end());

  if (!(irap && no_rasl_output_)) bump_while_needed(true);

  cur_ = std::make_shared<Picture>();
  cur_->alloc(sps.width, sps.height, sps.bit_depth_luma, sps.bit_depth_chroma);
  cur_->poc = poc;
  cur_->cvs = cvs_index_;
  cur_->output_flag = sh.pic_output_flag;
  cur_->decode_index = decode_count_++;
  cur_->temporal_id = nal.temporal_id_plus1 - 1;
  // damaged only through the reference lists of its slices
  cur_->damaged = false;
  pic_first_sh_ = sh;
  pic_temporal_id_ = cur_->temporal_id;
  pic_col_set_ = false;
  part_.build(sps_active_, pps_active_);
  slice_dec_.reset(new SliceDecoder(*this, sps_active_, pps_active_, part_, *cur_, dumps_));
  pic_active_ = true;
  dump_pic();
  slice_dec_->dump_frame("pic");
}

// slice_segment_address of the next VCL NAL unit, from its first header bits as the look-ahead gives them,
// in tile scan; the picture size when it starts a new picture or there is none
int Decoder::next_segment_ts(const Pps &pps, const Sps &sps) {
  for (size_t i = nal_index_ + 1; i < nals_->size(); i++) {
    const NalUnit &n = (*nals_)[i];
    if (job_index_ < job_starts.size() && n.offset >= job_starts[job_index_]) break;
    bool vcl = n.type <= NAL_RASL_R || (n.type >= NAL_BLA_W_LP && n.type <= NAL_CRA);
    if (n.layer_id != 0 || !vcl) continue;
    try {
      BitReader br(&n, 16);
      if (br.flag()) return sps.size_ctbs;
      if (n.type >= NAL_BLA_W_LP && n.type <= 23) br.flag();
      br.ue("slice_pic_parameter_set_id", 63);
      if (pps.dependent_slices) br.flag();
      int addr = (int)br.u(ceil_log2(sps.size_ctbs));
      if (addr >= sps.size_ctbs) return sps.size_ctbs;
      return part_.rs_to_ts[addr];
    } catch (const DecodeError &) {
      return sps.size_ctbs;
    }
  }
  return sps.size_ctbs;
}

// a mid-grey picture for a missing RPS entry, held in the DPB; one that stands in for a held picture only fills the
// list entry
Picture *Decoder::generate_missing(int poc, bool lt, bool stored) {
  auto p = std::make_shared<Picture>();
  p->alloc(sps_active_.width, sps_active_.height, sps_active_.bit_depth_luma, sps_active_.bit_depth_chroma);
  p->poc = poc;
  p->is_ref = true;
  p->long_term = lt;
  p->missing = true;
  p->output_flag = false;
  if (stored)
    dpb_.push_back(p);
  else
    stand_ins_.push_back(p);
  return p.get();
}

// RefPicListTemp0 or RefPicListTemp1 of 8.3.4 with n entries; empty when the RPS has no current picture
std::vector<Picture *> Decoder::initial_list(int l, int n, std::vector<bool> *lt, std::vector<bool> *missing) {
  std::vector<Picture *> temp;
  int total = (int)(rps_st_curr_before_.size() + rps_st_curr_after_.size() + rps_lt_curr_.size());
  if (total == 0) return temp;
  const auto &first = l == 0 ? rps_st_curr_before_ : rps_st_curr_after_;
  const auto &second = l == 0 ? rps_st_curr_after_ : rps_st_curr_before_;
  const auto &first_missing = l == 0 ? rps_st_curr_before_missing_ : rps_st_curr_after_missing_;
  const auto &second_missing = l == 0 ? rps_st_curr_after_missing_ : rps_st_curr_before_missing_;
  auto add = [&](const std::vector<Picture *> &set, const std::vector<bool> &stand_in, bool is_lt) {
    for (size_t i = 0; i < set.size() && (int)temp.size() < n; i++) {
      temp.push_back(set[i]);
      lt->push_back(is_lt);
      if (missing) missing->push_back(stand_in[i]);
    }
  };
  while ((int)temp.size() < n) {
    add(first, first_missing, false);
    add(second, second_missing, false);
    add(rps_lt_curr_, rps_lt_curr_missing_, true);
  }
  return temp;
}

// POC of the picture that collocated_from_l0_flag and collocated_ref_idx of a segment select
int Decoder::collocated_poc(const SliceHeader &sh) {
  int l = sh.collocated_from_l0 ? 0 : 1;
  int total = (int)(rps_st_curr_before_.size() + rps_st_curr_after_.size() + rps_lt_curr_.size());
  std::vector<bool> lt;
  std::vector<Picture *> temp = initial_list(l, std::max(sh.num_ref_idx[l], total), &lt);
  if (temp.empty()) return INT32_MIN;
  int k = sh.list_mod_flag[l] ? sh.list_entry[l][sh.collocated_ref_idx] : sh.collocated_ref_idx;
  return temp[k]->poc;
}

void Decoder::build_ref_lists(SliceHeader &sh) {
  memset(ref_list_, 0, sizeof ref_list_);
  memset(ref_is_lt_, 0, sizeof ref_is_lt_);
  if (sh.slice_type == SLICE_I) return;
  int total = (int)(rps_st_curr_before_.size() + rps_st_curr_after_.size() + rps_lt_curr_.size());
  if (total == 0) fail(ERR_REF_MISSING, "no reference pictures for an inter slice");
  for (int l = 0; l < (sh.slice_type == SLICE_B ? 2 : 1); l++) {
    int n = std::max(sh.num_ref_idx[l], total);
    std::vector<bool> temp_lt, temp_missing;
    std::vector<Picture *> temp = initial_list(l, n, &temp_lt, &temp_missing);
    for (int i = 0; i < sh.num_ref_idx[l]; i++) {
      int k = sh.list_mod_flag[l] ? sh.list_entry[l][i] : i;
      ref_list_[l][i] = temp[k];
      ref_is_lt_[l][i] = temp_lt[k];
      ref_poc_[l][i] = temp[k]->poc;
      // a list entry that is damaged, or stands in for a missing picture, damages the picture
      if (temp[k]->damaged || temp[k]->missing || temp_missing[k]) cur_->damaged = true;
    }
  }
}

void Decoder::finish_picture() {
  if (!pic_active_) return;
  pic_active_ = false;
  flush_slice_dump(part_.size);
  if (dumps_.slices) record(dumps_.slices, "pic_end", {{cur_->poc, 32}});
  slice_dec_->dump_concealed(part_.size);
  slice_dec_->dump_frame("pic_end");
  cur_br_ = nullptr;
  int concealed = slice_dec_->conceal();
  if (concealed) cur_->damaged = true;
  // a picture finds no free slot when the stream's DPB is full, after a whole concealment or an RPS that keeps every
  // slot; it is written out but not stored, and no held picture is evicted
  int held = 0;
  for (auto &p : dpb_)
    if (p->is_ref) held++;
  cur_->not_stored = held >= kDpbSlots;
  if (dumps_.pictures)
    fprintf(dumps_.pictures, "pic %x %x %x %x %x %x %x %x %x\n", cur_->decode_index, (unsigned)cur_->poc,
            cur_->damaged, concealed, cur_->output_flag, cur_->width, cur_->height,
            std::max(sps_active_.bit_depth_luma, sps_active_.bit_depth_chroma), cur_->not_stored);
  write_stage("recon");
  if (!skip_loop_filter) {
    slice_dec_->deblock();
    write_stage("deblocked");
    slice_dec_->sao();
  }
  write_stage("sao");
  write_memory_format();
  write_motion_field();
  pictures_decoded++;
  if (!cur_->not_stored) {
    last_decoded_ = cur_;
    cur_->is_ref = true;
    cur_->long_term = false;
    dpb_.push_back(cur_);
  }
  if (cur_->output_flag) {
    for (auto &p : pending_output_) p->latency_count++;
    cur_->latency_count = 0;
    pending_output_.push_back(cur_);
  }
  bump_while_needed(false);
  if (!per_pic_dir.empty()) {
    char name[512];
    snprintf(name, sizeof name, "%s/pic_%04d_poc_%d.yuv", per_pic_dir.c_str(), cur_->decode_index, cur_->poc);
    FILE *f = fopen(name, "wb");
    if (f) {
      write_picture(*cur_, f);
      fclose(f);
    }
  }
  slice_dec_.reset();
}

void Decoder::begin_job() {
  job_pic_started_ = false;
  job_vcl_seen_ = false;
  job_header_ok_ = false;
  skip_picture_ = false;
  poc_known_ = false;
  coded_poc_ = 0;
}

void Decoder::end_job() {
  finish_picture();
  if (job_vcl_seen_ && !job_header_ok_) conceal_lost_picture();
}

// a job with slice data but no accepted slice header: the whole picture is concealed from the active SPS and
// the most recent decoded picture, with that picture's POC plus one; the POC state is left alone
void Decoder::conceal_lost_picture() {
  if (sps_active_.width == 0) return;
  const Sps &sps = sps_active_;
  Picture *ref = nullptr;
  for (auto &p : dpb_)
    if (p == last_decoded_ && p->width == sps.width && p->height == sps.height) ref = p.get();
  int poc = last_decoded_ ? last_decoded_->poc + 1 : prev_poc_tid0_ + 1;
  bump_while_needed(true);
  cur_ = std::make_shared<Picture>();
  cur_->alloc(sps.width, sps.height, sps.bit_depth_luma, sps.bit_depth_chroma);
  cur_->poc = poc;
  cur_->cvs = cvs_index_;
  cur_->output_flag = true;
  cur_->decode_index = decode_count_++;
  cur_->damaged = true;
  cur_->concealed_whole = true;
  conceal_ref_ = ref;
  part_.build(sps_active_, pps_active_);
  slice_dec_.reset(new SliceDecoder(*this, sps_active_, pps_active_, part_, *cur_, dumps_));
  pic_active_ = true;
  dump_pic();
  slice_dec_->dump_frame("pic");
  finish_picture();
}

// pictures of each loop-filter stage in decode order, uncropped, for the back-end unit tests
void Decoder::write_stage(const char *stage) {
  if (dumps_.stages.empty()) return;
  char name[512];
  snprintf(name, sizeof name, "%s/%s_%04d.yuv", dumps_.stages.c_str(), stage, cur_->decode_index);
  FILE *f = fopen(name, "wb");
  if (!f) return;
  bool wide = cur_->bit_depth_luma > 8 || cur_->bit_depth_chroma > 8;
  for (int c = 0; c < 3; c++)
    for (uint16_t v : cur_->plane[c]) {
      fputc(v & 0xff, f);
      if (wide) fputc(v >> 8, f);
    }
  fclose(f);
}

// NV12 (8-bit) or P010 (either bit depth above 8, samples in the upper bits of 16): the luma plane, then
// Cb and Cr interleaved, rows of the picture width
void Decoder::write_memory_format() {
  FILE *f = dumps_.memory;
  if (!f) return;
  const Picture &p = *cur_;
  bool p010 = p.bit_depth_luma > 8 || p.bit_depth_chroma > 8;
  auto put = [&](uint16_t v, int bd) {
    if (p010) {
      uint16_t w = (uint16_t)(v << (16 - bd));
      fputc(w & 0xff, f);
      fputc(w >> 8, f);
    } else {
      fputc(v, f);
    }
  };
  for (int y = 0; y < p.height; y++)
    for (int x = 0; x < p.width; x++) put(p.at(0, x, y), p.bit_depth_luma);
  for (int y = 0; y < p.height / 2; y++)
    for (int x = 0; x < p.width / 2; x++) {
      put(p.at(1, x, y), p.bit_depth_chroma);
      put(p.at(2, x, y), p.bit_depth_chroma);
    }
}

// the NAL units as the ring presents them, and the look-ahead record of each VCL NAL unit
void Decoder::dump_nals(const std::vector<NalUnit> &nals) {
  for (const NalUnit &n : nals) {
    record(dumps_.nals, "nal",
           {{(long long)n.offset, 32},
            {n.type, 6},
            {n.temporal_id_plus1, 3},
            {(long long)n.rbsp.size(), 32},
            {(long long)n.epb_rbsp_pos.size(), 32}});
    bool vcl = n.type <= NAL_RASL_R || (n.type >= NAL_BLA_W_LP && n.type <= NAL_CRA);
    if (!vcl || n.layer_id != 0) continue;
    unsigned long long bits = 0;
    for (size_t i = 0; i < 8; i++) bits = (bits << 8) | (i + 2 < n.rbsp.size() ? n.rbsp[i + 2] : 0);
    record(dumps_.nals, "la", {{0, 1}, {0, 4}, {n.type, 6}, {(long long)n.offset, 32}, {(long long)bits, 64}});
  }
  record(dumps_.nals, "la", {{1, 1}, {0, 4}, {0, 6}, {0, 32}, {0, 64}});
}

// output of the pending picture with the smallest POC (C.5.2.4)
void Decoder::bump() {
  auto it = std::min_element(pending_output_.begin(), pending_output_.end(),
                             [](const std::shared_ptr<Picture> &a, const std::shared_ptr<Picture> &b) {
                               return a->poc < b->poc;
                             });
  if (it == pending_output_.end()) return;
  if (out_yuv) write_picture(**it, out_yuv);
  pending_output_.erase(it);
}

// the bumping conditions of C.5.2.2 (before a picture, with the DPB fullness) and C.5.2.3 (after it)
void Decoder::bump_while_needed(bool check_fullness) {
  const Sps &s = sps_active_;
  int h = s.max_sub_layers - 1;
  int reorder = s.max_num_reorder[h];
  int latency = s.max_latency_increase_plus1[h];
  int max_latency = reorder + latency - 1;
  for (;;) {
    bool late = false;
    for (auto &p : pending_output_)
      if (latency && p->latency_count >= max_latency) late = true;
    size_t fullness = dpb_.size();
    for (auto &p : pending_output_)
      if (!p->is_ref) fullness++;
    bool full = check_fullness && (int)fullness >= s.max_dec_pic_buffering[h];
    if (pending_output_.empty() || !((int)pending_output_.size() > reorder || late || full)) break;
    bump();
  }
}

// the motion field in memory: 16-byte entries per 16x16 block, mf_entry_t little endian in the low 84 bits,
// rows of 64 x ceil(width / 64) bytes
void Decoder::write_motion_field() {
  FILE *f = dumps_.motion;
  if (!f) return;
  const Picture &p = *cur_;
  int cols = ((p.width + 63) / 64) * 4, rows = (p.height + 15) / 16;
  for (int y16 = 0; y16 < rows; y16++)
    for (int x16 = 0; x16 < cols; x16++) {
      uint8_t e[16] = {};
      if (x16 * 16 < p.width) {
        const ColMotion &m = p.col[(size_t)(y16 * 4) * p.col_stride + x16 * 4];
        bool p0 = !m.intra && m.pred[0], p1 = !m.intra && m.pred[1];
        auto put16 = [&](int byte, int v) {
          e[byte] = (uint8_t)(v & 0xff);
          e[byte + 1] = (uint8_t)((v >> 8) & 0xff);
        };
        if (p1) {
          put16(0, m.mv[1][0]);
          put16(2, m.mv[1][1]);
          e[8] = (uint8_t)clip3(-128, 127, p.poc - m.ref_poc[1]);
        }
        if (p0) {
          put16(4, m.mv[0][0]);
          put16(6, m.mv[0][1]);
          e[9] = (uint8_t)clip3(-128, 127, p.poc - m.ref_poc[0]);
        }
        e[10] = (uint8_t)((p1 && m.ref_lt[1]) | (p0 && m.ref_lt[0]) << 1 | p1 << 2 | p0 << 3);
      }
      fwrite(e, 1, 16, f);
    }
}

void Decoder::output_cvs() {
  std::sort(pending_output_.begin(), pending_output_.end(),
            [](const std::shared_ptr<Picture> &a, const std::shared_ptr<Picture> &b) { return a->poc < b->poc; });
  if (out_yuv)
    for (auto &p : pending_output_) write_picture(*p, out_yuv);
  pending_output_.clear();
}

// cropped to the conformance window, 8-bit samples as bytes, deeper samples as 16-bit little endian
void Decoder::write_picture(const Picture &pic, FILE *f) {
  const Sps &s = sps_active_;
  int left = s.conf_left * 2, right = s.conf_right * 2, top = s.conf_top * 2, bottom = s.conf_bottom * 2;
  bool wide = pic.bit_depth_luma > 8 || pic.bit_depth_chroma > 8;
  for (int c = 0; c < 3; c++) {
    int sc = c ? 2 : 1;
    int x0 = left / sc, x1 = (pic.width - right) / sc, y0 = top / sc, y1 = (pic.height - bottom) / sc;
    std::vector<uint8_t> row;
    for (int y = y0; y < y1; y++) {
      row.clear();
      for (int x = x0; x < x1; x++) {
        uint16_t v = pic.at(c, x, y);
        row.push_back((uint8_t)(v & 0xff));
        if (wide) row.push_back((uint8_t)(v >> 8));
      }
      fwrite(row.data(), 1, row.size(), f);
    }
  }
}

// slice_param_t with the reference lists as (grey, POC) pairs, then its AUX_WEIGHT and AUX_ENTRY records;
// held until the next segment's address gives end_addr_ts
void Decoder::dump_slice(const SliceHeader &sh) {
  const Partition &p = part_;
  int init_type = sh.slice_type == SLICE_I ? 0 : (sh.slice_type == SLICE_P ? (sh.cabac_init_flag ? 2 : 1)
                                                                            : (sh.cabac_init_flag ? 1 : 2));
  std::vector<Field> f = {{sh.slice_addr_rs, 16},
                          {p.rs_to_ts[sh.segment_addr], 16},
                          {p.size, 16},
                          {sh.dependent, 1},
                          {sh.slice_type, 2},
                          {sh.slice_qp, 7},
                          {sh.cb_qp_offset, 5},
                          {sh.cr_qp_offset, 5},
                          {init_type, 2},
                          {sh.sao_luma, 1},
                          {sh.sao_chroma, 1},
                          {sh.deblocking_disabled, 1},
                          {sh.beta_offset_div2, 4},
                          {sh.tc_offset_div2, 4},
                          {sh.loop_filter_across_slices, 1},
                          {sh.temporal_mvp, 1},
                          {sh.collocated_from_l0, 1},
                          {sh.collocated_ref_idx, 4},
                          {sh.mvd_l1_zero, 1},
                          {sh.max_num_merge_cand, 3},
                          {sh.num_ref_idx[0], 5},
                          {sh.num_ref_idx[1], 5}};
  for (int l = 0; l < 2; l++)
    for (int i = 15; i >= 0; i--) {
      Picture *r = i < sh.num_ref_idx[l] ? ref_list_[l][i] : nullptr;
      f.push_back({r ? r->missing : 0, 1});
      f.push_back({r ? r->poc : 0, 32});
    }
  f.push_back({sh.luma_log2_weight_denom, 3});
  f.push_back({sh.chroma_log2_weight_denom, 3});
  f.push_back({sh.weights_present, 1});
  f.push_back({sh.num_entry_points, 9});
  f.push_back({sh.offset_len ? sh.offset_len - 1 : 0, 5});
  pending_slice_.clear();
  pending_slice_.push_back({"slice", f});
  if (sh.weights_present)
    for (int l = 0; l < (sh.slice_type == SLICE_B ? 2 : 1); l++)
      for (int i = 0; i < sh.num_ref_idx[l]; i++) {
        const PredWeight &w = sh.weights[l][i];
        pending_slice_.push_back({"weight",
                                  {{16 * l + i, 8},
                                   {w.chroma_offset[1], 12},
                                   {w.chroma_weight[1], 9},
                                   {w.chroma_offset[0], 12},
                                   {w.chroma_weight[0], 9},
                                   {w.luma_offset, 11},
                                   {w.luma_weight, 9}}});
      }
  for (int i = 0; i < sh.num_entry_points; i++)
    pending_slice_.push_back({"entry", {{i, 8}, {sh.entry_point_offset[i], 32}}});
}

void Decoder::flush_slice_dump(int end_ts) {
  if (pending_slice_.empty() || !dumps_.slices) return;
  pending_slice_[0].second[2].value = end_ts;
  for (auto &r : pending_slice_) record(dumps_.slices, r.first.c_str(), r.second);
  pending_slice_.clear();
}

void Decoder::dump_pic() {
  if (!dumps_.slices) return;
  const Sps &s = sps_active_;
  const Pps &p = pps_active_;
  std::vector<Field> f = {{cur_->poc, 32},
                          {s.bit_depth_luma > 8 || s.bit_depth_chroma > 8, 1},
                          {s.width, 13},
                          {s.height, 12},
                          {s.width_ctbs, 9},
                          {s.height_ctbs, 8},
                          {s.size_ctbs, 16},
                          {s.log2_ctb, 3},
                          {s.log2_min_cb, 3},
                          {s.log2_min_tb, 3},
                          {s.log2_max_tb, 3},
                          {s.max_th_depth_inter, 3},
                          {s.max_th_depth_intra, 3},
                          {s.bit_depth_luma, 4},
                          {s.bit_depth_chroma, 4},
                          {s.pcm, 1},
                          {s.pcm_bit_depth_luma, 4},
                          {s.pcm_bit_depth_chroma, 4},
                          {s.log2_min_pcm, 3},
                          {s.log2_max_pcm, 3},
                          {s.pcm_loop_filter_disabled, 1},
                          {s.amp, 1},
                          {s.sao, 1},
                          {s.scaling_list_enabled, 1},
                          {s.strong_intra_smoothing, 1},
                          {p.constrained_intra_pred, 1},
                          {p.transform_skip, 1},
                          {p.transquant_bypass, 1},
                          {p.sign_data_hiding, 1},
                          {p.cu_qp_delta, 1},
                          {p.diff_cu_qp_delta_depth, 3},
                          {p.cb_qp_offset, 5},
                          {p.cr_qp_offset, 5},
                          {s.temporal_mvp, 1},
                          {p.log2_parallel_merge_level, 3},
                          {p.weighted_pred, 1},
                          {p.weighted_bipred, 1},
                          {p.entropy_coding_sync, 1},
                          {p.deblocking_override_enabled, 1},
                          {p.deblocking_disabled, 1},
                          {p.beta_offset_div2, 4},
                          {p.tc_offset_div2, 4},
                          {p.loop_filter_across_slices, 1},
                          {p.tiles, 1},
                          {p.loop_filter_across_tiles, 1},
                          {(int)part_.col_bd.size() - 1, 5},
                          {(int)part_.row_bd.size() - 1, 5}};
  for (size_t i = 0; i + 1 < part_.col_bd.size(); i++) f.push_back({part_.col_bd[i], 9});
  for (size_t i = 0; i + 1 < part_.row_bd.size(); i++) f.push_back({part_.row_bd[i], 8});
  record(dumps_.slices, "pic", f);

  // AUX_SCALING: the coded lists in force, 1,000 bytes in the order of the parameter-set record
  if (!s.scaling_list_enabled) return;
  const ScalingList &sl = p.scaling_list_present ? p.scaling : s.scaling;
  std::vector<uint8_t> bytes;
  for (int size = 0; size < 3; size++)
    for (int m = 0; m < 6; m++)
      for (int i = 0; i < (size == 0 ? 16 : 64); i++) bytes.push_back(sl.list[size][m][i]);
  for (int m : {0, 3})
    for (int i = 0; i < 64; i++) bytes.push_back(sl.list[3][m][i]);
  for (int m = 0; m < 6; m++) bytes.push_back(sl.dc[2][m]);
  for (int m : {0, 3}) bytes.push_back(sl.dc[3][m]);
  for (int beat = 0; beat < 125; beat++) {
    unsigned long long word = 0;
    for (int k = 7; k >= 0; k--) word = (word << 8) | bytes[beat * 8 + k];
    record(dumps_.slices, "scaling", {{beat, 8}, {(long long)word, 64}});
  }
}

}  // namespace nv
