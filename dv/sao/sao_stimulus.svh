task automatic push_samples(int chroma, int x_start, int x_end, int y_start, int y_end);
  for (int y = y_start; y < y_end; y++) begin
    for (int x = x_start; x < x_end; x += chroma ? 4 : 8) begin
      dbk_rec_t rec;
      nv_dbf_pkg::dbk_samples_t beat;
      int count;
      beat = '0;
      beat.chroma = 1'(chroma);
      beat.x = X_W'(x);
      beat.y = Y_W'(y);
      count = chroma ? (x_end - x > 4 ? 4 : x_end - x) : (x_end - x > 8 ? 8 : x_end - x);
      beat.count = 4'(chroma ? 2 * count : count);
      for (int k = 0; k < count; k++) begin
        if (chroma) begin
          beat.sample[2*k]   = sample_t'(pic_in[1][y][x+k]);
          beat.sample[2*k+1] = sample_t'(pic_in[2][y][x+k]);
        end else begin
          beat.sample[k] = sample_t'(pic_in[0][y][x+k]);
        end
      end
      rec = '0;
      rec.kind = K_DATA;
      rec.beat_kind = 2'(DBK_SAMPLES);
      rec.payload = DBK_PAYLOAD_W'(beat);
      dbk_queue.push_back(rec);
    end
  end
endtask

// K_PIC beats of a picture's parameters
task automatic push_pic_beats(input pic_param_t pic);
  param_beat_t words[$];
  param_beats((PIC_PARAM_BEATS * PARAM_W)'(pic), PIC_PARAM_BEATS, words);
  foreach (words[index]) begin
    dbk_rec_t rec;
    rec = '0;
    rec.kind = K_PIC;
    rec.payload = DBK_PAYLOAD_W'(words[index]);
    dbk_queue.push_back(rec);
  end
endtask

// a CTU of the dbk stream as nv_dbf writes it, and its motion-field records
task automatic push_ctu(input ctu_info_t info, input nv_dbf_pkg::dbk_ctb_t ctb,
                        input nv_dbf_pkg::dbk_mask_t mask);
  dbk_rec_t rec;
  int cx = int'(info.ctb_x);
  int cy = int'(info.ctb_y);
  int x0 = cx * size;
  int y0 = cy * size;
  int first_col = cx == 0;
  int first_row = cy == 0;
  int last_col = cx == width_ctbs - 1;
  int last_row = cy == height_ctbs - 1;
  rec = '0;
  rec.kind = K_CTU;
  rec.payload = DBK_PAYLOAD_W'(info);
  dbk_queue.push_back(rec);
  rec = '0;
  rec.kind = K_DATA;
  rec.beat_kind = 2'(DBK_CTB);
  rec.payload = DBK_PAYLOAD_W'(ctb);
  dbk_queue.push_back(rec);
  rec = '0;
  rec.kind = K_DATA;
  rec.beat_kind = 2'(DBK_MASK);
  rec.payload = DBK_PAYLOAD_W'(mask);
  dbk_queue.push_back(rec);
  // the deblocked area of this CTB, shifted by 4 luma and 2 chroma samples
  push_samples(0, first_col ? 0 : x0 - 4, last_col ? width : x0 + size - 4, first_row ? 0 : y0 - 4,
               last_row ? height : y0 + size - 4);
  push_samples(1, first_col ? 0 : x0 / 2 - 2, last_col ? width / 2 : (x0 + size) / 2 - 2,
               first_row ? 0 : y0 / 2 - 2, last_row ? height / 2 : (y0 + size) / 2 - 2);
  rec = '0;
  rec.kind = K_CTU_END;
  dbk_queue.push_back(rec);

  // random motion-field entries: the unit writes them as they come
  push_mf_ctu(info, 1'b1);
endtask

task automatic push_pic_end();
  dbk_rec_t rec;
  rec = '0;
  rec.kind = K_PIC_END;
  dbk_queue.push_back(rec);
  push_mf_pic_end();
endtask
