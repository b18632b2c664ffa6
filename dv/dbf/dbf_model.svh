int expected_luma[MAX_H][MAX_W];
int expected_chroma[2][MAX_H/2][MAX_W/2];

// the three planes of a dump picture, then copied into the testbench's input or expected arrays
int dump_planes[3][MAX_H][MAX_W];


// host fields of the picture record (job, buffers, pitch) come from the testbench
task automatic load_model_picture(input string dir, input int picture, input pic_param_t host);
  string records[$];
  string words[$];
  string pic_words[$];
  string slices[$][$];
  pic_param_t pic;
  int tile_cols;
  int tile_rows;
  lf_rec_t rec;
  edge_rec_t edge_rec;
  ctu_info_t info;
  // a CTU's records wait for its end, because an aborted CTU is dropped and sent again concealed
  lf_rec_t lf_pending[$];
  edge_rec_t edge_pending[$];
  int edge_beats;

  // picture and slice parameters
  read_records({dir, "/slices.txt"}, picture, records);
  foreach (records[index]) begin
    split_line(records[index], words);
    if (words.size() == 0) continue;
    if (words[0] == "pic") pic_words = words;
    if (words[0] == "slice") slices.push_back(words);
  end
  if (pic_words.size() < 48 || slices.size() == 0) begin
    $error("no picture or slice record for picture %0d in %s", picture, dir);
    errors++;
    return;
  end
  // field k of pic_param_t from width on is word k - 2 after the POC and p010 words
  width = field(pic_words, 3);
  height = field(pic_words, 4);
  width_ctbs = field(pic_words, 5);
  height_ctbs = field(pic_words, 6);
  log2_ctb = field(pic_words, 8);
  bd_luma = field(pic_words, 14);
  bd_chroma = field(pic_words, 15);
  cb_offset = signed_field(pic_words, 32, 5);
  cr_offset = signed_field(pic_words, 33, 5);
  tile_cols = field(pic_words, 46);
  tile_rows = field(pic_words, 47);
  size = 1 << log2_ctb;
  if (width > MAX_W || height > MAX_H) begin
    $error("picture %0dx%0d is larger than the testbench's %0dx%0d", width, height, MAX_W, MAX_H);
    errors++;
    return;
  end
  pic = host;
  pic.p010 = 1'(field(pic_words, 2));
  pic.width = X_W'(width);
  pic.height = Y_W'(height);
  pic.width_ctbs = CTB_X_W'(width_ctbs);
  pic.height_ctbs = CTB_Y_W'(height_ctbs);
  pic.size_ctbs = CTB_ADDR_W'(field(pic_words, 7));
  pic.log2_ctb = 3'(log2_ctb);
  pic.bit_depth_luma = 4'(bd_luma);
  pic.bit_depth_chroma = 4'(bd_chroma);
  pic.pcm_enabled = 1'(field(pic_words, 16));
  pic.pcm_loop_filter_disabled = 1'(field(pic_words, 21));
  pic.transquant_bypass_enabled = 1'(field(pic_words, 28));
  pic.cb_qp_offset = 5'(cb_offset);
  pic.cr_qp_offset = 5'(cr_offset);
  pic.loop_filter_across_slices = 1'(field(pic_words, 43));
  pic.tiles_enabled = 1'(field(pic_words, 44));
  pic.loop_filter_across_tiles = 1'(field(pic_words, 45));
  pic.num_tile_cols = 5'(tile_cols);
  pic.num_tile_rows = 5'(tile_rows);
  for (int column = 0; column < tile_cols && column < MAX_TILE_COLS; column++) begin
    pic.tile_col_start[CTB_X_W * column +: CTB_X_W] = CTB_X_W'(field(pic_words, 48 + column));
  end
  for (int row = 0; row < tile_rows && row < MAX_TILE_ROWS; row++) begin
    pic.tile_row_start[CTB_Y_W * row +: CTB_Y_W] = CTB_Y_W'(field(pic_words, 48 + tile_cols + row));
  end
  push_param_beats((PIC_PARAM_BEATS*PARAM_W)'(pic), PIC_PARAM_BEATS, K_PIC);

  // samples
  read_planes($sformatf("%s/recon_%04d.yuv", dir, picture), bd_luma, dump_planes);
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      luma_in[y][x] = dump_planes[0][y][x];
    end
  end
  for (int c = 0; c < 2; c++) begin
    for (int y = 0; y < height / 2; y++) begin
      for (int x = 0; x < width / 2; x++) begin
        chroma_in[c][y][x] = dump_planes[c + 1][y][x];
      end
    end
  end
  read_planes($sformatf("%s/deblocked_%04d.yuv", dir, picture), bd_luma, dump_planes);
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      expected_luma[y][x] = dump_planes[0][y][x];
    end
  end
  for (int c = 0; c < 2; c++) begin
    for (int y = 0; y < height / 2; y++) begin
      for (int x = 0; x < width / 2; x++) begin
        expected_chroma[c][y][x] = dump_planes[c + 1][y][x];
      end
    end
  end

  // lf stream, each CTU after the parameters of its slice segment
  read_records({dir, "/lf.txt"}, picture, records);
  lf_pending.delete();
  foreach (records[index]) begin
    split_line(records[index], words);
    if (words.size() == 0) continue;
    rec = '0;
    case (words[0])
      "ctu": begin
        slice_param_t slice;
        info = '0;
        info.job = job_t'(field(words, 1));
        info.ctb_x = CTB_X_W'(field(words, 2));
        info.ctb_y = CTB_Y_W'(field(words, 3));
        info.addr_rs = ctb_addr_t'(field(words, 4));
        info.addr_ts = ctb_addr_t'(field(words, 5));
        info.slice_addr_rs = ctb_addr_t'(field(words, 6));
        info.tile_idx = 9'(field(words, 7));
        info.concealed = 1'(field(words, 8));
        info.first_in_slice = 1'(field(words, 9));
        info.first_in_tile = 1'(field(words, 10));
        info.last_in_pic = 1'(field(words, 11));
        info.avail_left = 1'(field(words, 12));
        info.avail_up = 1'(field(words, 13));
        info.avail_up_left = 1'(field(words, 14));
        info.avail_up_right = 1'(field(words, 15));
        info.filter_left = 1'(field(words, 16));
        info.filter_top = 1'(field(words, 17));
        info.tile_left = 1'(field(words, 18));
        info.tile_top = 1'(field(words, 19));
        // the segment holding the CTU; a concealed CTU keeps the parameters of the segment before it
        slice = '0;
        foreach (slices[s]) begin
          if (field(slices[s], 2) <= int'(info.addr_ts)) begin
            slice.deblocking_disabled = 1'(field(slices[s], 12));
            slice.beta_offset_div2 = 4'(field(slices[s], 13));
            slice.tc_offset_div2 = 4'(field(slices[s], 14));
            slice.loop_filter_across_slices = 1'(field(slices[s], 15));
          end
        end
        for (int beat_index = 0; beat_index < SLICE_PARAM_BEATS; beat_index++) begin
          param_beat_t beat;
          beat = '0;
          beat.index = PARAM_IDX_W'(beat_index);
          beat.word = ((SLICE_PARAM_BEATS*PARAM_W)'(slice) >> (PARAM_W * beat_index));
          rec = '0;
          rec.kind = K_SLICE;
          rec.payload = LF_PAYLOAD_W'(beat);
          lf_pending.push_back(rec);
        end
        rec = '0;
        rec.kind = K_CTU;
        rec.payload = LF_PAYLOAD_W'(info);
        lf_pending.push_back(rec);
      end
      "sao": begin
        sao_param_t sao;
        for (int comp = 0; comp < 3; comp++) begin
          sao_comp_t value;
          value.type_idx = 2'(field(words, 1 + 7 * comp));
          value.band_position = 5'(field(words, 2 + 7 * comp));
          value.eo_class = 2'(field(words, 3 + 7 * comp));
          value.offset_0 = 6'(field(words, 4 + 7 * comp));
          value.offset_1 = 6'(field(words, 5 + 7 * comp));
          value.offset_2 = 6'(field(words, 6 + 7 * comp));
          value.offset_3 = 6'(field(words, 7 + 7 * comp));
          if (comp == 0) sao.cr = value;
          else if (comp == 1) sao.cb = value;
          else sao.luma = value;
        end
        ctbs[info.ctb_y][info.ctb_x].sao = sao;
        rec.kind = K_DATA;
        rec.beat_kind = LF_SAO;
        rec.payload = LF_PAYLOAD_W'(sao);
        lf_pending.push_back(rec);
      end
      "tu": begin
        lf_tu_t tu;
        tu.x = 6'(field(words, 1));
        tu.y = 6'(field(words, 2));
        tu.log2_size = 3'(field(words, 3));
        tu.cbf_luma = 1'(field(words, 4));
        rec.kind = K_DATA;
        rec.beat_kind = LF_TU;
        rec.payload = LF_PAYLOAD_W'(tu);
        lf_pending.push_back(rec);
      end
      "cu": begin
        lf_cu_t cu;
        cu.x = 6'(field(words, 1));
        cu.y = 6'(field(words, 2));
        cu.log2_size = 3'(field(words, 3));
        cu.qp_y = QP_W'(field(words, 4));
        cu.intra = 1'(field(words, 5));
        cu.pcm = 1'(field(words, 6));
        cu.transquant_bypass = 1'(field(words, 7));
        rec.kind = K_DATA;
        rec.beat_kind = LF_CU;
        rec.payload = LF_PAYLOAD_W'(cu);
        lf_pending.push_back(rec);
      end
      "ctu_end": begin
        rec.kind = K_CTU_END;
        lf_pending.push_back(rec);
        foreach (lf_pending[k]) lf_queue.push_back(lf_pending[k]);
        lf_pending.delete();
        ctu_order.push_back(int'(info.addr_rs));
        ctbs[info.ctb_y][info.ctb_x].concealed = int'(info.concealed);
        build_model_recon(info);
      end
      "abort": lf_pending.delete();
      default: begin
      end
    endcase
  end
  rec = '0;
  rec.kind = K_PIC_END;
  lf_queue.push_back(rec);
  begin
    recon_rec_t recon_rec;
    recon_rec = '0;
    recon_rec.kind = K_PIC_END;
    recon_queue.push_back(recon_rec);
  end

  // motion edges, four beats a CTU
  read_records({dir, "/edges.txt"}, picture, records);
  edge_pending.delete();
  edge_beats = 0;
  foreach (records[index]) begin
    split_line(records[index], words);
    if (words.size() == 0) continue;
    edge_rec = '0;
    case (words[0])
      "ctu": begin
        info = '0;
        info.ctb_x = CTB_X_W'(field(words, 2));
        info.ctb_y = CTB_Y_W'(field(words, 3));
        info.addr_rs = ctb_addr_t'(field(words, 4));
        edge_rec.kind = K_CTU;
        edge_rec.payload = EDGE_PAYLOAD_W'(info);
        edge_pending.delete();
        edge_pending.push_back(edge_rec);
        edge_beats = 0;
      end
      "v_pu", "v_mv", "h_pu", "h_mv": begin
        logic [127:0] bits;
        bits = wide_field(words, 1);
        edge_rec.kind = K_DATA;
        edge_rec.beat_kind = words[0] == "v_pu" ? EDGE_V_PU : words[0] == "v_mv" ? EDGE_V_MV
                           : words[0] == "h_pu" ? EDGE_H_PU : EDGE_H_MV;
        edge_rec.payload = EDGE_PAYLOAD_W'(bits);
        edge_pending.push_back(edge_rec);
        edge_beats++;
      end
      "ctu_end": begin
        if (edge_beats != 4) begin
          $error("edges dump of %s: a CTU with %0d motion-edge beats, 4 expected", dir, edge_beats);
          errors++;
        end
        edge_rec = '0;
        edge_rec.kind = K_CTU_END;
        edge_pending.push_back(edge_rec);
        foreach (edge_pending[k]) edge_queue.push_back(edge_pending[k]);
        edge_pending.delete();
      end
      "abort": edge_pending.delete();
      default: begin
      end
    endcase
  end
  edge_rec = '0;
  edge_rec.kind = K_PIC_END;
  edge_queue.push_back(edge_rec);
endtask

// the reconstructed CTB of the model's picture, padded outside the picture
task automatic build_model_recon(input ctu_info_t ctu);
  recon_rec_t recon_rec;
  ctu_info_t info;
  int cx = int'(ctu.ctb_x);
  int cy = int'(ctu.ctb_y);
  info = '0;
  info.ctb_x = ctu.ctb_x;
  info.ctb_y = ctu.ctb_y;
  info.addr_rs = ctu.addr_rs;
  recon_rec = '0;
  recon_rec.kind = K_CTU;
  recon_rec.payload = SAMPLE_PAYLOAD_W'(info);
  recon_queue.push_back(recon_rec);
  for (int y = 0; y < size; y++) begin
    for (int beat = 0; beat < size / 8; beat++) begin
      sample_t [7:0] samples;
      for (int k = 0; k < 8; k++) begin
        int px = cx * size + 8 * beat + k;
        int py = cy * size + y;
        samples[k] = px < width && py < height ? sample_t'(luma_in[py][px]) : sample_t'($urandom);
      end
      recon_rec = '0;
      recon_rec.kind = K_DATA;
      recon_rec.payload = SAMPLE_PAYLOAD_W'(samples);
      recon_queue.push_back(recon_rec);
    end
  end
  for (int y = 0; y < size / 2; y++) begin
    for (int beat = 0; beat < size / 8; beat++) begin
      sample_t [7:0] samples;
      for (int k = 0; k < 4; k++) begin
        int px = (cx * size) / 2 + 4 * beat + k;
        int py = (cy * size) / 2 + y;
        for (int c = 0; c < 2; c++) begin
          samples[2 * k + c] = px < width / 2 && py < height / 2 ? sample_t'(chroma_in[c][py][px])
                                                                   : sample_t'($urandom);
        end
      end
      recon_rec = '0;
      recon_rec.kind = K_DATA;
      recon_rec.payload = SAMPLE_PAYLOAD_W'(samples);
      recon_queue.push_back(recon_rec);
    end
  end
  recon_rec = '0;
  recon_rec.kind = K_CTU_END;
  recon_queue.push_back(recon_rec);
endtask
