int expected[3][MAX_H][MAX_W];

// one picture of the model's dumps as the dbk stream: the deblocked picture in the areas nv_dbf writes, the
// CTB records of lf.txt, and the model's SAO picture as the expected result
task automatic load_model_picture(input string dir, input int picture);
  string records[$];
  string words[$];
  string pic_words[$];
  string slices[$][$];
  pic_param_t pic;
  ctu_info_t info;
  nv_dbf_pkg::dbk_ctb_t ctb;
  nv_dbf_pkg::dbk_mask_t mask;
  bit ctu_open;
  int pcm_loop_filter_disabled;
  int tile_cols;
  int tile_rows;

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
  width = field(pic_words, 3);
  height = field(pic_words, 4);
  width_ctbs = field(pic_words, 5);
  height_ctbs = field(pic_words, 6);
  log2_ctb = field(pic_words, 8);
  bd_luma = field(pic_words, 14);
  bd_chroma = field(pic_words, 15);
  p010 = field(pic_words, 2);
  pcm_loop_filter_disabled = field(pic_words, 21);
  tile_cols = field(pic_words, 46);
  tile_rows = field(pic_words, 47);
  size = 1 << log2_ctb;
  if (width > MAX_W || height > MAX_H) begin
    $error("picture %0dx%0d is beyond the testbench", width, height);
    errors++;
    return;
  end

  pic = host_picture(job);
  pic.p010 = 1'(p010);
  pic.width = X_W'(width);
  pic.height = Y_W'(height);
  pic.width_ctbs = CTB_X_W'(width_ctbs);
  pic.height_ctbs = CTB_Y_W'(height_ctbs);
  pic.size_ctbs = CTB_ADDR_W'(field(pic_words, 7));
  pic.log2_ctb = 3'(log2_ctb);
  pic.bit_depth_luma = 4'(bd_luma);
  pic.bit_depth_chroma = 4'(bd_chroma);
  pic.sao_enabled = 1'(field(pic_words, 23));
  pic.pcm_loop_filter_disabled = 1'(pcm_loop_filter_disabled);
  pic.loop_filter_across_slices = 1'(field(pic_words, 43));
  pic.tiles_enabled = 1'(field(pic_words, 44));
  pic.loop_filter_across_tiles = 1'(field(pic_words, 45));
  pic.num_tile_cols = 5'(tile_cols);
  pic.num_tile_rows = 5'(tile_rows);
  for (int column = 0; column < tile_cols && column < MAX_TILE_COLS; column++) begin
    pic.tile_col_start[CTB_X_W*column+:CTB_X_W] = CTB_X_W'(field(pic_words, 48 + column));
  end
  for (int row = 0; row < tile_rows && row < MAX_TILE_ROWS; row++) begin
    pic.tile_row_start[CTB_Y_W*row+:CTB_Y_W] = CTB_Y_W'(field(pic_words, 48 + tile_cols + row));
  end
  push_pic_beats(pic);

  // the stage dumps hold 16 bits a sample in every plane when either depth exceeds 8
  read_planes($sformatf("%s/deblocked_%04d.yuv", dir, picture),
              bd_luma > bd_chroma ? bd_luma : bd_chroma, pic_in);
  read_planes($sformatf("%s/sao_%04d.yuv", dir, picture), bd_luma > bd_chroma ? bd_luma : bd_chroma,
              expected);

  // CTUs in stream order; a CTU's records go out at its end, once its mask is known
  read_records({dir, "/lf.txt"}, picture, records);
  ctu_open = 1'b0;
  foreach (records[index]) begin
    split_line(records[index], words);
    if (words.size() == 0) continue;
    case (words[0])
      "ctu": begin
        info = '0;
        info.job = job_t'(job);
        info.ctb_x = CTB_X_W'(field(words, 2));
        info.ctb_y = CTB_Y_W'(field(words, 3));
        info.addr_rs = ctb_addr_t'(field(words, 4));
        info.addr_ts = ctb_addr_t'(field(words, 5));
        info.slice_addr_rs = ctb_addr_t'(field(words, 6));
        info.tile_idx = 9'(field(words, 7));
        info.concealed = 1'(field(words, 8));
        ctb = '0;
        ctb.slice_addr_rs = info.slice_addr_rs;
        ctb.tile_idx = info.tile_idx;
        foreach (slices[s]) begin
          if (field(slices[s], 2) <= int'(info.addr_ts)) begin
            ctb.lf_across_slices = 1'(field(slices[s], 15));
          end
        end
        // nv_dbf sends a concealed CTB as a slice closed to filtering across its boundaries
        if (info.concealed) ctb.lf_across_slices = 1'b0;
        mask = '0;
        ctu_open = 1'b1;
      end
      "sao": begin
        for (int comp = 0; comp < 3; comp++) begin
          sao_comp_t value;
          value.type_idx = 2'(field(words, 1 + 7 * comp));
          value.band_position = 5'(field(words, 2 + 7 * comp));
          value.eo_class = 2'(field(words, 3 + 7 * comp));
          value.offset_0 = 6'(field(words, 4 + 7 * comp));
          value.offset_1 = 6'(field(words, 5 + 7 * comp));
          value.offset_2 = 6'(field(words, 6 + 7 * comp));
          value.offset_3 = 6'(field(words, 7 + 7 * comp));
          if (comp == 0) ctb.sao.cr = value;
          else if (comp == 1) ctb.sao.cb = value;
          else ctb.sao.luma = value;
        end
        if (info.concealed) ctb.sao = '0;
      end
      "cu": begin
        // PCM with the loop filter off and transquant bypass keep their samples
        int x = field(words, 1);
        int y = field(words, 2);
        int cu_size = 1 << field(words, 3);
        if ((field(words, 6) != 0 && pcm_loop_filter_disabled != 0) || field(words, 7) != 0) begin
          for (int row = y / 8; row < (y + cu_size) / 8; row++) begin
            for (int col = x / 8; col < (x + cu_size) / 8; col++) begin
              mask.keep[8*row+col] = 1'b1;
            end
          end
        end
      end
      "ctu_end": begin
        if (ctu_open) push_ctu(info, ctb, mask);
        ctu_open = 1'b0;
      end
      default: begin
      end
    endcase
  end
  push_pic_end();
endtask
