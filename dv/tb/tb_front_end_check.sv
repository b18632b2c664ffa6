// one front-end stream against the reference model's dump of the same stream, record by record
module tb_stream_check #(
  parameter string       STREAM    = "cu",
  parameter string       FILE      = "cu.txt",
  parameter int unsigned PAYLOAD_W = 1024
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_valid,
  input logic                 i_ready,
  input logic [2:0]           i_kind,
  input logic [1:0]           i_beat_kind,
  input logic [PAYLOAD_W-1:0] i_payload
);
  import nv_pkg::*;

  `define TB_FIELD(n) add(`"n`", r.n, $bits(r.n))
  `define TB_SKIP(n) add(`"n`", r.n, $bits(r.n), 1'b1)

  bit           enabled = 1'b0;
  bit           failed = 1'b0;
  int           fd = 0;
  string        path;
  int unsigned  records = 0;
  string        poc = "-";
  string        ctu = "-";
  string        names [$];
  logic [127:0] values [$];
  bit           skipped [$];

  function automatic void add(string name, logic [127:0] value, int unsigned width, bit skip = 1'b0);
    if (width < 128) value &= (128'd1 << width) - 128'd1;
    names.push_back(name);
    values.push_back(value);
    skipped.push_back(skip);
  endfunction

  // record layouts, fields in declaration order as the dumps write them
  function automatic void ctu_fields(ctu_info_t r);
    `TB_SKIP(job);
    `TB_FIELD(ctb_x); `TB_FIELD(ctb_y); `TB_FIELD(addr_rs); `TB_FIELD(addr_ts); `TB_FIELD(slice_addr_rs);
    `TB_FIELD(tile_idx); `TB_FIELD(concealed); `TB_FIELD(first_in_slice); `TB_FIELD(first_in_tile);
    `TB_FIELD(last_in_pic); `TB_FIELD(avail_left); `TB_FIELD(avail_up); `TB_FIELD(avail_up_left);
    `TB_FIELD(avail_up_right); `TB_FIELD(filter_left); `TB_FIELD(filter_top); `TB_FIELD(tile_left);
    `TB_FIELD(tile_top);
  endfunction

  function automatic void cu_pu_fields(cu_pu_t r);
    `TB_FIELD(cu_x); `TB_FIELD(cu_y); `TB_FIELD(log2_cb); `TB_FIELD(pred_mode); `TB_FIELD(part_mode);
    `TB_FIELD(part_idx); `TB_FIELD(pu_x); `TB_FIELD(pu_y); `TB_FIELD(pu_w); `TB_FIELD(pu_h);
    `TB_FIELD(merge_flag); `TB_FIELD(merge_idx); `TB_FIELD(inter_dir); `TB_FIELD(ref_idx_l0);
    `TB_FIELD(ref_idx_l1); `TB_FIELD(mvd_l0.y); `TB_FIELD(mvd_l0.x); `TB_FIELD(mvd_l1.y); `TB_FIELD(mvd_l1.x);
    `TB_FIELD(mvp_l0); `TB_FIELD(mvp_l1); `TB_FIELD(last_in_cu);
  endfunction

  function automatic void tu_header_fields(tu_header_t r);
    `TB_FIELD(cmd.comp); `TB_FIELD(cmd.x); `TB_FIELD(cmd.y); `TB_FIELD(cmd.log2_size); `TB_FIELD(cmd.cbf);
    `TB_FIELD(cmd.intra); `TB_FIELD(cmd.intra_mode); `TB_FIELD(cmd.qp); `TB_FIELD(cmd.transquant_bypass);
    `TB_FIELD(cmd.pcm); `TB_FIELD(cmd.last_in_cu); `TB_FIELD(transform_skip); `TB_FIELD(num_groups);
  endfunction

  function automatic void tu_coeff_fields(tu_coeff_t r);
    `TB_FIELD(group_x); `TB_FIELD(group_y); `TB_FIELD(last);
    for (int k = 15; k >= 0; k--) add($sformatf("coeff[%0d]", k), r.coeff[k], $bits(r.coeff[k]));
  endfunction

  function automatic void tu_pcm_fields(tu_pcm_t r);
    `TB_FIELD(last);
    for (int k = 7; k >= 0; k--) add($sformatf("sample[%0d]", k), r.sample[k], $bits(r.sample[k]));
  endfunction

  function automatic void pred_cu_fields(pred_cu_t r);
    `TB_FIELD(x); `TB_FIELD(y); `TB_FIELD(log2_size); `TB_FIELD(pred_mode); `TB_FIELD(part_mode);
    `TB_FIELD(transquant_bypass); `TB_FIELD(luma_mode_0); `TB_FIELD(luma_mode_1); `TB_FIELD(luma_mode_2);
    `TB_FIELD(luma_mode_3);
    // no chroma mode is defined for an inter or PCM CU, and the dumps and nv_ctu write different values there
    add("chroma_mode", r.chroma_mode, $bits(r.chroma_mode), r.pred_mode inside {PRED_INTER, PRED_SKIP, PRED_PCM});
  endfunction

  function automatic void pred_tu_fields(pred_tu_t r);
    `TB_FIELD(comp); `TB_FIELD(x); `TB_FIELD(y); `TB_FIELD(log2_size); `TB_FIELD(intra_mode); `TB_FIELD(cbf);
  endfunction

  function automatic void sao_comp_fields(string prefix, sao_comp_t r);
    add({prefix, ".type_idx"}, r.type_idx, $bits(r.type_idx));
    add({prefix, ".band_position"}, r.band_position, $bits(r.band_position));
    add({prefix, ".eo_class"}, r.eo_class, $bits(r.eo_class));
    add({prefix, ".offset_0"}, r.offset_0, $bits(r.offset_0));
    add({prefix, ".offset_1"}, r.offset_1, $bits(r.offset_1));
    add({prefix, ".offset_2"}, r.offset_2, $bits(r.offset_2));
    add({prefix, ".offset_3"}, r.offset_3, $bits(r.offset_3));
  endfunction

  function automatic void lf_cu_fields(lf_cu_t r);
    `TB_FIELD(x); `TB_FIELD(y); `TB_FIELD(log2_size); `TB_FIELD(qp_y); `TB_FIELD(intra); `TB_FIELD(pcm);
    `TB_FIELD(transquant_bypass);
  endfunction

  function automatic void lf_tu_fields(lf_tu_t r);
    `TB_FIELD(x); `TB_FIELD(y); `TB_FIELD(log2_size); `TB_FIELD(cbf_luma);
  endfunction

  // the model names a reference by its POC where the design names a DPB slot, so the slot is not compared
  function automatic void mv_pu_fields(mv_pu_t r);
    `TB_FIELD(x); `TB_FIELD(y); `TB_FIELD(w); `TB_FIELD(h); `TB_FIELD(pred_l0); `TB_FIELD(pred_l1);
    `TB_FIELD(ref_l0.grey); `TB_SKIP(ref_l0.slot); `TB_FIELD(ref_l1.grey); `TB_SKIP(ref_l1.slot);
    `TB_FIELD(ref_idx_l0); `TB_FIELD(ref_idx_l1); `TB_FIELD(mv_l0.y); `TB_FIELD(mv_l0.x); `TB_FIELD(mv_l1.y);
    `TB_FIELD(mv_l1.x); `TB_FIELD(last_in_cu);
  endfunction

  function automatic void mf_fields(mf_entry_t r);
    `TB_FIELD(pred_l0); `TB_FIELD(pred_l1); `TB_FIELD(long_term_l0); `TB_FIELD(long_term_l1);
    `TB_FIELD(poc_diff_l0); `TB_FIELD(poc_diff_l1); `TB_FIELD(mv_l0.y); `TB_FIELD(mv_l0.x); `TB_FIELD(mv_l1.y);
    `TB_FIELD(mv_l1.x);
  endfunction

  `undef TB_FIELD
  `undef TB_SKIP

  // kind word of the dump and the fields of one design record; an empty word is a beat the dumps leave out
  function automatic string decode(logic [2:0] kind, logic [1:0] beat_kind, logic [PAYLOAD_W-1:0] payload);
    names.delete();
    values.delete();
    skipped.delete();
    case (rec_kind_e'(kind))
      K_PIC, K_SLICE, K_AUX: return "";
      K_CTU: begin
        ctu_info_t info = payload[CTU_INFO_W-1:0];
        ctu_fields(info);
        ctu = $sformatf("%0d (x %0d, y %0d)", info.addr_rs, info.ctb_x, info.ctb_y);
        return "ctu";
      end
      K_CTU_END: return "ctu_end";
      K_ABORT: return "abort";
      K_PIC_END: return "pic_end";
      default: ;
    endcase
    case (STREAM)
      "cu": begin
        cu_pu_fields(payload[$bits(cu_pu_t)-1:0]);
        return "pu";
      end
      "tu": case (tu_beat_e'(beat_kind))
        TU_HEADER: begin tu_header_fields(payload[$bits(tu_header_t)-1:0]); return "tu"; end
        TU_COEFF: begin tu_coeff_fields(payload[$bits(tu_coeff_t)-1:0]); return "coeff"; end
        TU_PCM: begin tu_pcm_fields(payload[$bits(tu_pcm_t)-1:0]); return "pcm"; end
        default: return $sformatf("tu beat %0d", beat_kind);
      endcase
      "pred": if (beat_kind[0] == PRED_CU) begin
        pred_cu_fields(payload[$bits(pred_cu_t)-1:0]);
        return "cu";
      end else begin
        pred_tu_fields(payload[$bits(pred_tu_t)-1:0]);
        return "tu";
      end
      "lf": case (lf_beat_e'(beat_kind))
        LF_SAO: begin
          sao_param_t sao = payload[$bits(sao_param_t)-1:0];
          sao_comp_fields("cr", sao.cr);
          sao_comp_fields("cb", sao.cb);
          sao_comp_fields("luma", sao.luma);
          return "sao";
        end
        LF_CU: begin lf_cu_fields(payload[$bits(lf_cu_t)-1:0]); return "cu"; end
        LF_TU: begin lf_tu_fields(payload[$bits(lf_tu_t)-1:0]); return "tu"; end
        default: return $sformatf("lf beat %0d", beat_kind);
      endcase
      "mv": begin
        mv_pu_fields(payload[$bits(mv_pu_t)-1:0]);
        return "pu";
      end
      "mf": begin
        mf_fields(payload[$bits(mf_entry_t)-1:0]);
        return "mf";
      end
      "edges": begin
        add("flags", payload[127:0], 128);
        case (edge_beat_e'(beat_kind))
          EDGE_V_PU: return "v_pu";
          EDGE_V_MV: return "v_mv";
          EDGE_H_PU: return "h_pu";
          default: return "h_mv";
        endcase
      end
      default: return "";
    endcase
  endfunction

  function automatic void fail(string what);
    failed = 1'b1;
    $error("stream check: %s stream, record %0d, POC %s, CTU %s: %s", STREAM, records, poc, ctu, what);
  endfunction

  // next record line of the dump, picture starts taken as the POC for messages
  function automatic bit next_line(output string tokens [$]);
    string line;
    tokens.delete();
    while ($fgets(line, fd) > 0) begin
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "pic") begin
        if (tokens.size() > 1) poc = tokens[1];
        continue;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void split(string line, output string tokens [$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] inside {8'h20, 8'h09, 8'h0a, 8'h0d}) begin
        if (start >= 0) tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic void check(string word);
    string tokens [$];
    records++;
    if (!next_line(tokens)) begin
      fail($sformatf("%s record after the end of %s", word, path));
      return;
    end
    if (tokens[0] != word) begin
      fail($sformatf("record kind %s expected, %s seen", tokens[0], word));
      return;
    end
    // framing records carry the job or the POC in the dumps, which the design's framing beats do not
    if (word inside {"ctu_end", "abort", "pic_end"}) return;
    if (tokens.size() - 1 != names.size()) begin
      fail($sformatf("%s: %0d fields in %s, %0d in the record type", word, tokens.size() - 1, path,
                     names.size()));
      return;
    end
    foreach (names[i]) begin
      logic [127:0] expected;
      if ($sscanf(tokens[i + 1], "%h", expected) != 1) begin
        fail($sformatf("%s: field %s not understood in %s: %s", word, names[i], path, tokens[i + 1]));
        return;
      end
      if (!skipped[i] && expected !== values[i]) begin
        fail($sformatf("%s field %s: expected %0h, seen %0h", word, names[i], expected, values[i]));
        return;
      end
    end
  endfunction

  initial begin
    string model_dir;
    string clip;
    if ($test$plusargs("check_streams")) begin
      if (!$value$plusargs("model=%s", model_dir) || !$value$plusargs("clips=%s", clip)) begin
        $error("stream check: +check_streams needs +model and +clips");
      end else begin
        path = {model_dir, "/", clip, "/", FILE};
        fd = $fopen(path, "r");
        if (fd == 0) $error("stream check: cannot read %s (one clip per test, dumps from the model target)", path);
        else enabled = 1'b1;
      end
    end
  end

  // records of the CTU in progress, compared at its end; an aborted CTU's records are dropped by every unit, so
  // the design and the model may stop it at different records and only the abort itself is compared
  bit           in_ctu = 1'b0;
  string        pending_word [$];
  int unsigned  pending_count [$];
  string        pending_names [$];
  logic [127:0] pending_values [$];
  bit           pending_skipped [$];

  function automatic void flush_pending();
    int unsigned base = 0;
    foreach (pending_word[k]) begin
      if (failed) break;
      names.delete();
      values.delete();
      skipped.delete();
      for (int unsigned i = base; i < base + pending_count[k]; i++) begin
        names.push_back(pending_names[i]);
        values.push_back(pending_values[i]);
        skipped.push_back(pending_skipped[i]);
      end
      base += pending_count[k];
      check(pending_word[k]);
    end
    pending_word.delete();
    pending_count.delete();
    pending_names.delete();
    pending_values.delete();
    pending_skipped.delete();
  endfunction

  function automatic void skip_to_abort();
    string tokens [$];
    records++;
    forever begin
      if (!next_line(tokens)) begin
        fail($sformatf("abort record after the end of %s", path));
        return;
      end
      if (tokens[0] == "abort") return;
      if (tokens[0] inside {"ctu", "ctu_end", "pic_end"}) begin
        fail($sformatf("record kind %s expected, abort seen", tokens[0]));
        return;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    if (enabled && !failed && i_rst_n && i_valid && i_ready) begin
      automatic string word = decode(i_kind, i_beat_kind, i_payload);
      if (word == "ctu") begin
        check(word);
        in_ctu = 1'b1;
      end else if (word == "ctu_end") begin
        flush_pending();
        if (!failed) check(word);
        in_ctu = 1'b0;
      end else if (word == "abort") begin
        pending_word.delete();
        pending_count.delete();
        pending_names.delete();
        pending_values.delete();
        pending_skipped.delete();
        skip_to_abort();
        in_ctu = 1'b0;
      end else if (word != "" && in_ctu && word != "pic_end") begin
        pending_word.push_back(word);
        pending_count.push_back(names.size());
        foreach (names[i]) begin
          pending_names.push_back(names[i]);
          pending_values.push_back(values[i]);
          pending_skipped.push_back(skipped[i]);
        end
      end else if (word != "") begin
        check(word);
      end
    end
  end

  final begin
    string tokens [$];
    if (enabled && !failed) begin
      if (next_line(tokens)) begin
        records++;
        fail($sformatf("the decoding ended with %s records of %s left, the first a %s", STREAM, path, tokens[0]));
      end else begin
        $display("stream check: %s stream, %0d records equal to %s", STREAM, records, path);
      end
    end
  end
endmodule

// the front end's streams and error events against the reference model's dumps, enabled by +check_streams;
// bound into nv_vdec, so its ports take the internal stream wires by name
module tb_front_end_check (
  input logic                                          i_clk,
  input logic                                          i_rst_n,
  input logic                                          cu_valid,
  input logic                                          cu_ready,
  input nv_pkg::cu_rec_t                               cu,
  input logic                                          tu_valid,
  input logic                                          tu_ready,
  input nv_pkg::tu_rec_t                               tu,
  input logic                                          pred_valid,
  input logic                                          pred_ready,
  input nv_pkg::pred_rec_t                             pred,
  input logic                                          lf_valid,
  input logic                                          lf_ready,
  input nv_pkg::lf_rec_t                               lf,
  input logic                                          mv_valid,
  input logic                                          mv_ready,
  input nv_pkg::mv_rec_t                               mv,
  input logic                                          mf_valid,
  input logic                                          mf_ready,
  input nv_pkg::mf_rec_t                               mf,
  input logic                                          motion_edge_valid,
  input logic                                          motion_edge_ready,
  input nv_pkg::edge_rec_t                             motion_edge,
  input logic [nv_pkg::NUM_ERR_SRC-1:0]                err_valid,
  input nv_pkg::err_event_t [nv_pkg::NUM_ERR_SRC-1:0]  err
);
  import nv_pkg::*;

  localparam int unsigned W = 1024;

  tb_stream_check #(.STREAM("cu"), .FILE("cu.txt"), .PAYLOAD_W(W)) u_cu (
    .i_clk, .i_rst_n, .i_valid(cu_valid), .i_ready(cu_ready), .i_kind(cu.kind), .i_beat_kind(2'd0),
    .i_payload(W'(cu.payload)));

  tb_stream_check #(.STREAM("tu"), .FILE("tu.txt"), .PAYLOAD_W(W)) u_tu (
    .i_clk, .i_rst_n, .i_valid(tu_valid), .i_ready(tu_ready), .i_kind(tu.kind), .i_beat_kind(tu.beat_kind),
    .i_payload(W'(tu.payload)));

  tb_stream_check #(.STREAM("pred"), .FILE("pred.txt"), .PAYLOAD_W(W)) u_pred (
    .i_clk, .i_rst_n, .i_valid(pred_valid), .i_ready(pred_ready), .i_kind(pred.kind),
    .i_beat_kind({1'b0, pred.beat_kind}), .i_payload(W'(pred.payload)));

  tb_stream_check #(.STREAM("lf"), .FILE("lf.txt"), .PAYLOAD_W(W)) u_lf (
    .i_clk, .i_rst_n, .i_valid(lf_valid), .i_ready(lf_ready), .i_kind(lf.kind), .i_beat_kind(lf.beat_kind),
    .i_payload(W'(lf.payload)));

  tb_stream_check #(.STREAM("mv"), .FILE("mv.txt"), .PAYLOAD_W(W)) u_mv (
    .i_clk, .i_rst_n, .i_valid(mv_valid), .i_ready(mv_ready), .i_kind(mv.kind), .i_beat_kind(2'd0),
    .i_payload(W'(mv.payload)));

  tb_stream_check #(.STREAM("mf"), .FILE("mf.txt"), .PAYLOAD_W(W)) u_mf (
    .i_clk, .i_rst_n, .i_valid(mf_valid), .i_ready(mf_ready), .i_kind(mf.kind), .i_beat_kind(2'd0),
    .i_payload(W'(mf.payload)));

  tb_stream_check #(.STREAM("edges"), .FILE("edges.txt"), .PAYLOAD_W(W)) u_edges (
    .i_clk, .i_rst_n, .i_valid(motion_edge_valid), .i_ready(motion_edge_ready), .i_kind(motion_edge.kind),
    .i_beat_kind(motion_edge.beat_kind), .i_payload(W'(motion_edge.payload)));

  // error events, in the order the units raise them (the lower source first within a cycle)
  bit          enabled = 1'b0;
  bit          failed = 1'b0;
  int          fd = 0;
  string       path;
  int unsigned events = 0;

  initial begin
    string model_dir;
    string clip;
    if ($test$plusargs("check_streams") && $value$plusargs("model=%s", model_dir) &&
        $value$plusargs("clips=%s", clip)) begin
      path = {model_dir, "/", clip, "/errors.txt"};
      fd = $fopen(path, "r");
      if (fd == 0) $error("stream check: cannot read %s", path);
      else enabled = 1'b1;
    end
  end

  // class, SliceAddrRs, CTU address and bit position; the model writes no detail code, and an event's NAL unit
  // offset counts from its job's buffer where the model counts from the clip's start
  always @(posedge i_clk) begin
    if (enabled && !failed && i_rst_n) begin
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (err_valid[s] && !failed) begin
          string line;
          logic [31:0] field [7];
          events++;
          if ($fgets(line, fd) <= 0) begin
            failed = 1'b1;
            $error("stream check: error event %0d from source %0d (class %0d, CTU %0d, bit %0d) not in %s", events,
                   s, err[s].err_class, err[s].ctb_addr, err[s].bit_offset, path);
          end else if ($sscanf(line, "err %h %h %h %h %h %h %h", field[0], field[1], field[2], field[3], field[4],
                               field[5], field[6]) != 7) begin
            failed = 1'b1;
            $error("stream check: line not understood in %s: %s", path, line);
          end else if (field[0] != 32'(err[s].err_class) || field[2] != 32'(err[s].slice_addr) ||
                       field[3] != 32'(err[s].ctb_addr) || field[5] != err[s].bit_offset) begin
            failed = 1'b1;
            $error("stream check: error event %0d from source %0d, POC %0d: %s", events, s, int'(signed'(field[6])),
                   $sformatf("expected class %0d, slice %0d, CTU %0d, NAL unit at %0d, bit %0d; %s", field[0],
                             field[2], field[3], field[4], field[5],
                             $sformatf("seen class %0d, slice %0d, CTU %0d, NAL unit at %0d, bit %0d",
                                       err[s].err_class, err[s].slice_addr, err[s].ctb_addr, err[s].nal_offset,
                                       err[s].bit_offset)));
          end
        end
      end
    end
  end

  final begin
    string line;
    if (enabled && !failed) begin
      if ($fgets(line, fd) > 0) $error("stream check: the decoding ended with error records of %s not raised: %s",
                                       path, line);
      else $display("stream check: %0d error events equal to %s", events, path);
    end
  end
endmodule

bind nv_vdec tb_front_end_check u_front_end_check (.*);
