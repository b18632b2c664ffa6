module nv_inter_cache
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_block_valid,
  output logic                          o_block_ready,
  input  block_t                        i_block,
  input  logic [DPB_SIZE-1:0]           i_release_valid,
  input  pic_id_t [DPB_SIZE-1:0]        i_release_id,
  output logic [1:0][BLOCK_SLOTS-1:0]   o_slot_ready,
  output block_t                        o_slot_block [BLOCK_SLOTS],
  output footprint_t                    o_slot_fp [BLOCK_SLOTS][2][2],
  output line_map_t                     o_slot_map [BLOCK_SLOTS][2][2],
  input  logic [1:0]                    i_unlock_valid,
  input  logic [1:0][PLANE_LINES-1:0]   i_unlock_lines,
  input  logic [1:0]                    i_unlock_end,
  input  logic [SLOT_IDX_W-1:0]         i_unlock_slot [2],
  input  logic [1:0]                    i_unlock_list,
  input  logic [1:0]                    i_unlock_last,
  output logic [LINES-1:0]              o_line_ready,
  input  logic [1:0]                    i_rd_en_even,
  input  logic [1:0]                    i_rd_en_odd,
  input  logic [1:0][BANK_ADDR_W-1:0]   i_rd_addr_even,
  input  logic [1:0][BANK_ADDR_W-1:0]   i_rd_addr_odd,
  output logic [1:0][255:0]             o_rd_even,
  output logic [1:0][255:0]             o_rd_odd,
  output logic                          o_req_valid,
  input  logic                          i_req_ready,
  output nv_axi_pkg::mem_rd_req_t       o_req,
  input  logic                          i_data_valid,
  input  nv_axi_pkg::mem_rd_data_t      i_data,
  input  watermark_t                    i_wm,
  output pic_release_t                  o_release,
  output logic                          o_err_valid,
  output err_event_t                    o_err,
  output logic                          o_idle
);

  // tags and line state
  logic [LINES-1:0]              tag_valid_r;
  logic [LINES-1:0]              ready_r;
  logic [LOCK_W-1:0]             lock_r [LINES];
  pic_id_t                       tag_pic_r [LINES];
  logic [TX_W-2:0]               tag_tx_r [LINES];
  logic [TY_W-2:0]               tag_ty_r [LINES];
  logic [WAY_W-1:0]              victim_r [SETS];
  // pictures whose blocks wait for a line's fill, so an errored fill damages each of them
  logic [MAX_JOBS-1:0]           waiting_r [LINES];

  // blocks looked up and not yet filtered, in registers because every slot is read at once
  block_t [BLOCK_SLOTS-1:0]                          blk_r;
  footprint_t [BLOCK_SLOTS-1:0][1:0][1:0]            fp_r;
  line_map_t [BLOCK_SLOTS-1:0][1:0][1:0]             map_r;
  logic [BLOCK_SLOTS-1:0][1:0][1:0][PLANE_LINES-1:0] mask_r;
  logic [BLOCK_SLOTS-1:0]        slot_valid_r;
  logic [BLOCK_SLOTS-1:0]        slot_ready_r;
  logic [1:0]                    slot_done_r [BLOCK_SLOTS];
  logic [SLOT_IDX_W-1:0]         head_r;
  logic [SLOT_IDX_W-1:0]         tail_r;

  typedef enum logic [2:0] {
    L_IDLE,
    L_FOOTPRINT,
    L_PRODUCT,
    L_START,
    L_TILE,
    L_RELEASE
  } lookup_state_e;

  lookup_state_e                 state_r;
  logic [SLOT_IDX_W-1:0]         cur_r;
  logic [1:0]                    walk_r;
  logic [1:0]                    tile_row_r;
  logic [1:0]                    tile_col_r;
  logic [24:0]                   product_r [2][2];
  addr_t                         row_start [2][2];
  addr_t                         row_addr_r;
  logic                          walk_found;
  logic [1:0]                    walk_first;
  logic                          walk_more;
  logic [1:0]                    walk_next;
  logic [DPB_SIZE-1:0]           release_left_r;
  pic_id_t [DPB_SIZE-1:0]        release_id_r;

  /* verilator lint_off UNUSEDSIGNAL */
  block_t                        cur_block;
  block_list_t                   cur_list;
  footprint_t                    cur_fp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          cur_plane;
  logic                          cur_young;

  assign cur_block = blk_r[cur_r];
  assign cur_plane = walk_r[0];
  assign cur_list  = walk_r[1] ? cur_block.l1 : cur_block.l0;
  assign cur_fp    = fp_r[cur_r][walk_r[1]][walk_r[0]];

  // the list and plane walked first, and the one after the current, skipping unused and grey lists
  always_comb begin
    walk_found = 1'b0;
    walk_first = '0;
    walk_more  = 1'b0;
    walk_next  = '0;
    for (int k = 3; k >= 0; k--) begin
      if (fp_r[cur_r][k / 2][k % 2].used) begin
        walk_found = 1'b1;
        walk_first = 2'(k);
        if (2'(k) > walk_r) begin
          walk_more = 1'b1;
          walk_next = 2'(k);
        end
      end
    end
  end

  // first tile row of each list and plane
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        block_list_t bl;
        /* verilator lint_on UNUSEDSIGNAL */
        bl = l == 0 ? cur_block.l0 : cur_block.l1;
        row_start[l][p] = (p == 1 ? bl.chroma_base : bl.luma_base) + addr_t'({product_r[l][p], 3'd0});
      end
    end
  end
  assign cur_young = cur_r != tail_r;

  // footprints of the block: clamped first and last sample of each list in each plane
  footprint_t [1:0][1:0] fp_nxt;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        block_list_t             bl;
        /* verilator lint_on UNUSEDSIGNAL */
        logic signed [POS_W-1:0] last_x;
        logic signed [POS_W-1:0] last_y;
        logic [X_W-1:0]          plane_w;
        logic [Y_W-1:0]          plane_h;
        logic [X_W-1:0]          cx0;
        logic [X_W-1:0]          cx1;
        logic [Y_W-1:0]          cy0;
        logic [Y_W-1:0]          cy1;
        logic [X_W+2:0]          byte0;
        logic [X_W+2:0]          byte1;
        bl = l == 0 ? cur_block.l0 : cur_block.l1;
        fp_nxt[l][p].used = bl.used && !bl.grey;
        if (p == 1) begin
          plane_w            = cur_block.width >> 1;
          plane_h            = cur_block.height >> 1;
          fp_nxt[l][p].x0    = $signed(POS_W'(cur_block.abs_x >> 1)) + POS_W'(bl.mv.x >>> 3) - POS_W'(1);
          fp_nxt[l][p].y0    = $signed(POS_W'(cur_block.abs_y >> 1)) + POS_W'(bl.mv.y >>> 3) - POS_W'(1);
          last_x             = fp_nxt[l][p].x0 + POS_W'(cur_block.w >> 1) + POS_W'(2);
          last_y             = fp_nxt[l][p].y0 + POS_W'(cur_block.h >> 1) + POS_W'(2);
        end else begin
          plane_w            = cur_block.width;
          plane_h            = cur_block.height;
          fp_nxt[l][p].x0    = $signed(POS_W'(cur_block.abs_x)) + POS_W'(bl.mv.x >>> 2) - POS_W'(3);
          fp_nxt[l][p].y0    = $signed(POS_W'(cur_block.abs_y)) + POS_W'(bl.mv.y >>> 2) - POS_W'(3);
          last_x             = fp_nxt[l][p].x0 + POS_W'(cur_block.w) + POS_W'(6);
          last_y             = fp_nxt[l][p].y0 + POS_W'(cur_block.h) + POS_W'(6);
        end
        cx0 = clamp_x(fp_nxt[l][p].x0, plane_w);
        cx1 = clamp_x(last_x, plane_w);
        cy0 = clamp_y(fp_nxt[l][p].y0, plane_h);
        cy1 = clamp_y(last_y, plane_h);
        // bytes of the first and last sample: chroma samples come in CbCr pairs, P010 in 16 bits
        byte0 = (X_W + 3)'(cx0) << (p + int'(cur_block.p010));
        byte1 = ((X_W + 3)'(cx1 + 1'b1) << (p + int'(cur_block.p010))) - 1'b1;
        fp_nxt[l][p].tx0  = TX_W'(byte0 >> 5);
        fp_nxt[l][p].ty0  = TY_W'(cy0 >> 3);
        fp_nxt[l][p].cols = 2'((byte1 >> 5) - (byte0 >> 5));
        fp_nxt[l][p].rows = 2'((cy1 >> 3) - (cy0 >> 3));
      end
    end
  end

  // tile lookup
  logic [TX_W-1:0]      tile_x;
  logic [TY_W-1:0]      tile_y;
  logic [SET_W-1:0]     set;
  logic [WAYS-1:0]      way_hit;
  logic [WAYS-1:0]      way_free;
  logic [WAYS-1:0]      way_empty;
  logic                 hit;
  logic [WAY_W-1:0]     hit_way;
  logic                 victim_found;
  logic [WAY_W-1:0]     victim_way;
  logic [LINE_W-1:0]    line;
  logic                 new_young;
  logic                 cap_stall;
  logic                 miss_push;
  logic                 miss_ready;
  logic                 tile_done;
  logic                 tile_last;
  miss_t                miss;

  assign tile_x = cur_fp.tx0 + TX_W'(tile_col_r);
  assign tile_y = cur_fp.ty0 + TY_W'(tile_row_r);
  assign set    = {cur_plane, tile_y[0], tile_x[0]};

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic [LINE_W-1:0] i;
      i = {set, WAY_W'(w)};
      way_hit[w]   = tag_valid_r[i] && tag_pic_r[i] == cur_list.pic_id && tag_tx_r[i] == tile_x[TX_W-1:1]
                     && tag_ty_r[i] == tile_y[TY_W-1:1];
      way_free[w]  = lock_r[i] == '0;
      way_empty[w] = way_free[w] && !tag_valid_r[i];
    end
    hit     = way_hit != '0;
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_way = WAY_W'(w);
      end
    end
    // an empty way first, then the first free way from the set's rotating pointer
    victim_found = way_free != '0;
    victim_way   = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      logic [WAY_W-1:0] k;
      k = WAY_W'(w) + victim_r[set];
      if (way_free[k]) begin
        victim_way = k;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_empty[w]) begin
        victim_way = WAY_W'(w);
      end
    end
  end

  assign line = {set, hit ? hit_way : victim_way};

  // lines a block can need in one set and in all, from its footprints
  logic [3:0]           need_set_r [BLOCK_SLOTS][SETS];
  logic [5:0]           need_total_r [BLOCK_SLOTS];
  logic [3:0]           need_set_nxt [SETS];
  logic [5:0]           need_total_nxt;
  logic [3:0]           older_set_max [SETS];
  logic [5:0]           older_total_max;
  logic [WAY_W:0]       set_cap_r [SETS];
  logic [LINE_W:0]      total_cap_r;

  // a footprint of n tile columns from tx0 has (n + 1) / 2 of them with the parity of tx0 and n / 2 with the
  // other, and the same for rows, so each set's need is a product of two such counts
  always_comb begin
    need_total_nxt = '0;
    for (int k = 0; k < SETS; k++) begin
      need_set_nxt[k] = '0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < 2; l++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        footprint_t fp;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [2:0] cols_n;
        logic [2:0] rows_n;
        fp     = fp_r[cur_r][l][p];
        cols_n = 3'(fp.cols) + 3'd1;
        rows_n = 3'(fp.rows) + 3'd1;
        if (fp.used) begin
          need_total_nxt += 6'(cols_n * rows_n);
          for (int r = 0; r < 2; r++) begin
            for (int c = 0; c < 2; c++) begin
              logic [1:0] in_cols;
              logic [1:0] in_rows;
              in_cols = 1'(c) == fp.tx0[0] ? 2'((cols_n + 3'd1) >> 1) : 2'(cols_n >> 1);
              in_rows = 1'(r) == fp.ty0[0] ? 2'((rows_n + 3'd1) >> 1) : 2'(rows_n >> 1);
              need_set_nxt[{1'(p), 1'(r), 1'(c)}] += 4'(in_cols) * 4'(in_rows);
            end
          end
        end
      end
    end
  end

  // a young block leaves room in every set for the largest need of the blocks ahead of it, because any of them
  // becomes the oldest before it and then looks up without waiting for the caps
  always_comb begin
    older_total_max = '0;
    for (int s = 0; s < SETS; s++) begin
      older_set_max[s] = '0;
    end
    for (int k = 0; k < BLOCK_SLOTS; k++) begin
      if (slot_valid_r[k] && SLOT_IDX_W'(k) != cur_r) begin
        for (int s = 0; s < SETS; s++) begin
          if (need_set_r[k][s] > older_set_max[s]) begin
            older_set_max[s] = need_set_r[k][s];
          end
        end
        if (need_total_r[k] > older_total_max) begin
          older_total_max = need_total_r[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == L_IDLE && i_block_valid && o_block_ready) begin
      for (int k = 0; k < SETS; k++) begin
        need_set_r[head_r][k] <= 4'(SET_FOOTPRINT);
      end
      need_total_r[head_r] <= 6'(FOOTPRINT_MAX);
    end
    if (state_r == L_PRODUCT) begin
      need_set_r[cur_r]   <= need_set_nxt;
      need_total_r[cur_r] <= need_total_nxt;
    end
    // blocks only leave the table during a walk, so a cap a cycle old is never above the true one
    for (int k = 0; k < SETS; k++) begin
      set_cap_r[k] <= (WAY_W + 1)'(WAYS) - (WAY_W + 1)'(older_set_max[k]);
    end
    total_cap_r <= (LINE_W + 1)'(LINES) - (LINE_W + 1)'(older_total_max);
  end

  // young lines per set are registered, so the lookup adds the line it took in the last cycle
  logic [LINES-1:0]     young_line;
  logic [WAY_W:0]       young_set_r [SETS];
  logic [LINE_W:0]      young_total_r;
  logic                 took_young_r;
  logic [SET_W-1:0]     took_set_r;
  logic [WAY_W:0]       young_set_now;
  logic [LINE_W:0]      young_total_now;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      logic [1:0] held;
      held = 2'(mask_r[tail_r][0][i / PLANE_LINES][i % PLANE_LINES] && slot_valid_r[tail_r])
             + 2'(mask_r[tail_r][1][i / PLANE_LINES][i % PLANE_LINES] && slot_valid_r[tail_r]);
      young_line[i] = lock_r[i] > LOCK_W'(held);
    end
  end

  assign young_set_now   = young_set_r[set] + (WAY_W + 1)'(took_young_r && took_set_r == set);
  assign young_total_now = young_total_r + (LINE_W + 1)'(took_young_r);
  assign new_young       = cur_young && (!hit || !young_line[line]);
  assign cap_stall       = new_young && (young_total_now >= total_cap_r || young_set_now >= set_cap_r[set]);
  assign tile_done       = state_r == L_TILE && !cap_stall && (hit || (victim_found && miss_ready));
  assign miss_push       = tile_done && !hit;
  assign tile_last       = tile_col_r == cur_fp.cols && tile_row_r == cur_fp.rows;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_young_r  <= 1'b0;
      young_total_r <= '0;
    end else begin
      logic [LINE_W:0] total;
      took_young_r <= tile_done && new_young;
      total = '0;
      for (int s = 0; s < SETS; s++) begin
        logic [WAY_W:0] n;
        n = '0;
        for (int w = 0; w < WAYS; w++) begin
          n += (WAY_W + 1)'(young_line[s * WAYS + w]);
        end
        young_set_r[s] <= n;
        total += (LINE_W + 1)'(n);
      end
      young_total_r <= total;
    end
  end

  always_ff @(posedge i_clk) begin
    took_set_r <= set;
  end

  // the read of a missing tile
  always_comb begin
    miss             = '0;
    miss.line        = line;
    miss.addr        = row_addr_r + addr_t'({tile_x, 8'd0});
    miss.in_flight   = cur_list.in_flight;
    miss.ref_job     = cur_list.ref_job;
    // a chroma row covers two luma rows
    miss.rows_needed = cur_plane ? (Y_W + 2)'({tile_y, 4'd0}) + (Y_W + 2)'(16)
                                 : (Y_W + 2)'({tile_y, 3'd0}) + (Y_W + 2)'(8);
    miss.job         = cur_block.job;
    miss.slice_addr  = cur_block.slice_addr;
    miss.ctb_addr    = cur_block.ctb_addr;
  end

  // lookup sequence
  logic [LINES-1:0] unlock [2];
  logic [LINES-1:0] drop;
  pic_id_t          drop_id;
  logic             drop_valid;
  logic [$clog2(DPB_SIZE)-1:0] drop_index;

  always_comb begin
    drop_valid = release_left_r != '0;
    drop_index = '0;
    for (int k = DPB_SIZE - 1; k >= 0; k--) begin
      if (release_left_r[k]) begin
        drop_index = ($clog2(DPB_SIZE))'(k);
      end
    end
    drop_id = release_id_r[drop_index];
    for (int i = 0; i < LINES; i++) begin
      drop[i] = state_r == L_RELEASE && drop_valid && tag_pic_r[i] == drop_id;
    end
  end

  assign o_block_ready = state_r == L_IDLE && !slot_valid_r[head_r] && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= L_IDLE;
      head_r         <= '0;
      release_left_r <= '0;
    end else begin
      case (state_r)
        L_IDLE: begin
          if (i_block_valid && o_block_ready) begin
            if (i_block.release_rec) begin
              release_left_r <= i_release_valid;
              state_r        <= L_RELEASE;
            end else begin
              head_r  <= head_r + 1'b1;
              state_r <= L_FOOTPRINT;
            end
          end
        end
        L_FOOTPRINT: begin
          state_r <= L_PRODUCT;
        end
        L_PRODUCT: begin
          state_r <= L_START;
        end
        L_START: begin
          state_r <= walk_found ? L_TILE : L_IDLE;
        end
        L_TILE: begin
          if (tile_done && tile_last && !walk_more) begin
            state_r <= L_IDLE;
          end
        end
        L_RELEASE: begin
          if (!drop_valid) begin
            state_r <= L_IDLE;
          end else begin
            release_left_r[drop_index] <= 1'b0;
          end
        end
        default: state_r <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == L_IDLE && i_block_valid && o_block_ready) begin
      cur_r        <= head_r;
      release_id_r <= i_release_id;
    end
    // slot by slot, so that the table stays registers and is not taken for a memory
    for (int s = 0; s < BLOCK_SLOTS; s++) begin
      if (state_r == L_IDLE && i_block_valid && o_block_ready && head_r == SLOT_IDX_W'(s)) begin
        blk_r[s] <= i_block;
      end
    end
    if (state_r == L_FOOTPRINT) begin
      fp_r[cur_r] <= fp_nxt;
      walk_r      <= '0;
    end
    if (state_r == L_PRODUCT) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          product_r[l][p] <= 25'(l == 0 ? cur_block.l0.pitch : cur_block.l1.pitch) * 25'(fp_r[cur_r][l][p].ty0);
        end
      end
    end
    if (state_r == L_START) begin
      walk_r     <= walk_first;
      row_addr_r <= row_start[walk_first[1]][walk_first[0]];
      tile_row_r <= '0;
      tile_col_r <= '0;
    end
    if (tile_done) begin
      map_r[cur_r][walk_r[1]][walk_r[0]][{tile_row_r, tile_col_r}] <= line[PLINE_W-1:0];
      if (tile_last) begin
        walk_r     <= walk_next;
        row_addr_r <= row_start[walk_next[1]][walk_next[0]];
        tile_row_r <= '0;
        tile_col_r <= '0;
      end else if (tile_col_r == cur_fp.cols) begin
        tile_col_r <= '0;
        tile_row_r <= tile_row_r + 1'b1;
        row_addr_r <= row_addr_r + addr_t'({cur_list.pitch, 3'd0});
      end else begin
        tile_col_r <= tile_col_r + 1'b1;
      end
    end
    if (tile_done) begin
      if (!hit) begin
        waiting_r[line] <= MAX_JOBS'(1) << cur_block.job;
      end else if (!ready_r[line]) begin
        waiting_r[line] <= waiting_r[line] | (MAX_JOBS'(1) << cur_block.job);
      end
    end
    if (miss_push) begin
      tag_pic_r[line] <= cur_list.pic_id;
      tag_tx_r[line]  <= tile_x[TX_W-1:1];
      tag_ty_r[line]  <= tile_y[TY_W-1:1];
    end
  end

  // line state: locks, masks and the blocks in flight
  logic                  fill_done;
  logic [LINE_W-1:0]     fill_line;
  logic                  fill_error;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      // lines whose last row was read, and at the end of the job whatever it still holds
      unlock[p] = '0;
      if (i_unlock_valid[p]) begin
        unlock[p][p * PLANE_LINES +: PLANE_LINES] = mask_r[i_unlock_slot[p]][i_unlock_list[p]][p]
                                                    & (i_unlock_end[p] ? '1 : i_unlock_lines[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r  <= '0;
      ready_r      <= '0;
      slot_valid_r <= '0;
      slot_ready_r <= '0;
      tail_r       <= '0;
      for (int i = 0; i < LINES; i++) begin
        lock_r[i] <= '0;
      end
      for (int s = 0; s < SETS; s++) begin
        victim_r[s] <= '0;
      end
      for (int k = 0; k < BLOCK_SLOTS; k++) begin
        slot_done_r[k] <= '0;
        for (int l = 0; l < 2; l++) begin
          mask_r[k][l][0] <= '0;
          mask_r[k][l][1] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < LINES; i++) begin
        lock_r[i] <= lock_r[i] + LOCK_W'(tile_done && line == LINE_W'(i)) - LOCK_W'(unlock[0][i])
                     - LOCK_W'(unlock[1][i]);
      end
      tag_valid_r <= tag_valid_r & ~drop;
      if (miss_push) begin
        tag_valid_r[line] <= 1'b1;
        ready_r[line]     <= 1'b0;
        victim_r[set]     <= victim_r[set] + 1'b1;
      end
      // an errored fill leaves its zeros to the blocks waiting for it and is never found again
      if (fill_done) begin
        ready_r[fill_line] <= 1'b1;
        if (fill_error) begin
          tag_valid_r[fill_line] <= 1'b0;
        end
      end
      if (state_r == L_IDLE && i_block_valid && o_block_ready && !i_block.release_rec) begin
        slot_valid_r[head_r] <= 1'b1;
        slot_ready_r[head_r] <= 1'b0;
        slot_done_r[head_r]  <= '0;
      end
      if (tile_done) begin
        mask_r[cur_r][walk_r[1]][walk_r[0]][line[PLINE_W-1:0]] <= 1'b1;
      end
      if ((state_r == L_START && !walk_found) || (tile_done && tile_last && !walk_more)) begin
        slot_ready_r[cur_r] <= 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (i_unlock_valid[p]) begin
          mask_r[i_unlock_slot[p]][i_unlock_list[p]][p] <= mask_r[i_unlock_slot[p]][i_unlock_list[p]][p]
                                                           & ~unlock[p][p * PLANE_LINES +: PLANE_LINES];
          if (i_unlock_end[p] && i_unlock_last[p]) begin
            slot_done_r[i_unlock_slot[p]][p] <= 1'b1;
          end
        end
      end
      if (slot_valid_r[tail_r] && slot_done_r[tail_r] == 2'b11) begin
        slot_valid_r[tail_r] <= 1'b0;
        slot_ready_r[tail_r] <= 1'b0;
        tail_r               <= tail_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < BLOCK_SLOTS; k++) begin
      for (int p = 0; p < 2; p++) begin
        o_slot_ready[p][k] = slot_ready_r[k] && slot_valid_r[k] && !slot_done_r[k][p];
      end
    end
  end
  assign o_line_ready = ready_r;

  always_comb begin
    for (int k = 0; k < BLOCK_SLOTS; k++) begin
      o_slot_block[k] = blk_r[k];
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          o_slot_fp[k][l][p]  = fp_r[k][l][p];
          o_slot_map[k][l][p] = map_r[k][l][p];
        end
      end
    end
  end

  // released picture numbers, reported one a cycle after their lines are dropped
  pic_release_t release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r.valid  <= state_r == L_RELEASE && drop_valid;
      release_r.pic_id <= drop_id;
    end
  end

  assign o_release = release_r;

  // misses wait for the watermark and a credit of one reference ID
  logic  miss_valid;
  logic  miss_pop;
  miss_t miss_head;

  nv_fifo #(
    .WIDTH($bits(miss_t)),
    .DEPTH(4)
  ) u_miss (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(miss_push),
    .o_push_ready(miss_ready),
    .i_push_data(miss),
    .o_pop_valid(miss_valid),
    .i_pop_ready(miss_pop),
    .o_pop_data(miss_head),
    .o_count()
  );

  logic                         wm_block;
  logic [2:0]                   id_pick;
  logic                         id_found;
  logic [2:0]                   id_next_r;
  logic [2:0]                   credits_r [REF_IDS];
  logic [REF_IDS-1:0]           fill_push;
  logic [REF_IDS-1:0]           fill_pop;
  logic [REF_IDS-1:0]           fill_valid;
  fill_t                        fill_head [REF_IDS];
  logic                         req_valid_r;
  nv_axi_pkg::mem_rd_req_t      req_r;
  fill_t                        req_fill;

  assign wm_block = miss_head.in_flight && i_wm.active && i_wm.job == miss_head.ref_job
                    && (Y_W + 2)'(i_wm.sample_rows) < miss_head.rows_needed;

  // reads go to the ID after the last one used that has a credit left
  always_comb begin
    id_found = 1'b0;
    id_pick  = '0;
    for (int k = REF_IDS - 1; k >= 0; k--) begin
      logic [2:0] id;
      id = id_next_r + 3'(k);
      if (credits_r[id] != 3'(ID_CREDITS)) begin
        id_found = 1'b1;
        id_pick  = id;
      end
    end
  end

  assign miss_pop = miss_valid && !wm_block && id_found && (!req_valid_r || i_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      id_next_r   <= '0;
    end else begin
      if (miss_pop) begin
        req_valid_r <= 1'b1;
        id_next_r   <= id_pick + 1'b1;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (miss_pop) begin
      req_r.job    <= miss_head.job;
      req_r.sub_id <= id_pick;
      req_r.addr   <= nv_axi_pkg::axi_addr_t'(miss_head.addr);
      req_r.len    <= 4'd7;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req       = req_r;

  // a read takes its credit when it is queued for the bus and returns it with its last beat
  always_comb begin
    req_fill.line       = miss_head.line;
    req_fill.slice_addr = miss_head.slice_addr;
    req_fill.ctb_addr   = miss_head.ctb_addr;
  end

  logic [2:0] beat_r [REF_IDS];
  logic       err_seen_r [REF_IDS];

  for (genvar g = 0; g < REF_IDS; g++) begin : g_id
    assign fill_push[g] = miss_pop && id_pick == 3'(g);
    assign fill_pop[g]  = i_data_valid && i_data.sub_id == 3'(g) && i_data.last;

    nv_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(ID_CREDITS)
    ) u_fill (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(fill_push[g]),
      .o_push_ready(),
      .i_push_data(req_fill),
      .o_pop_valid(fill_valid[g]),
      .i_pop_ready(fill_pop[g]),
      .o_pop_data(fill_head[g]),
      .o_count()
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credits_r[g]  <= '0;
        beat_r[g]     <= '0;
        err_seen_r[g] <= 1'b0;
      end else begin
        credits_r[g] <= credits_r[g] + 3'(fill_push[g]) - 3'(fill_pop[g]);
        if (i_data_valid && i_data.sub_id == 3'(g)) begin
          beat_r[g]     <= i_data.last ? '0 : beat_r[g] + 1'b1;
          err_seen_r[g] <= !i_data.last && (err_seen_r[g] || i_data.error);
        end
      end
    end
  end

  // fill writes, an errored beat as zeros
  logic              wr_valid_r;
  logic [1:0]        wr_bank_r;
  logic [BANK_ADDR_W-1:0] wr_addr_r;
  logic [255:0]      wr_data_r;
  logic              wr_last_r;
  logic              wr_error_r;
  logic [LINE_W-1:0] wr_line_r;
  fill_t             wr_fill_r;
  fill_t             data_fill;

  assign data_fill = fill_head[i_data.sub_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_last_r  <= 1'b0;
    end else begin
      wr_valid_r <= i_data_valid;
      wr_last_r  <= i_data_valid && i_data.last;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_bank_r  <= {data_fill.line[LINE_W-1], data_fill.line[WAY_W]};
    wr_addr_r  <= bank_word(data_fill.line[PLINE_W-1:0], beat_r[i_data.sub_id]);
    wr_data_r  <= i_data.error ? '0 : i_data.data;
    wr_error_r <= i_data.error || err_seen_r[i_data.sub_id];
    wr_line_r  <= data_fill.line;
    wr_fill_r  <= data_fill;
  end

  assign fill_done  = wr_valid_r && wr_last_r;
  assign fill_line  = wr_line_r;
  assign fill_error = wr_error_r;

  for (genvar b = 0; b < 4; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] rd_addr;
    logic [255:0]           rd_data;
    assign rd_addr = b[0] ? i_rd_addr_odd[b / 2] : i_rd_addr_even[b / 2];

    nv_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(BANK_WORDS)
    ) u_bank (
      .i_clk(i_clk),
      .i_rd_en(b[0] ? i_rd_en_odd[b / 2] : i_rd_en_even[b / 2]),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en(wr_valid_r && wr_bank_r == 2'(b)),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r)
    );

    if (b[0]) begin : g_odd
      assign o_rd_odd[b / 2] = rd_data;
    end else begin : g_even
      assign o_rd_even[b / 2] = rd_data;
    end
  end

  // one BUS event per errored fill and picture waiting for it, at the position of the block that missed
  typedef struct packed {
    logic [MAX_JOBS-1:0] jobs;
    ctb_addr_t           slice_addr;
    ctb_addr_t           ctb_addr;
  } bus_error_t;

  logic                err_q_push;
  logic                err_q_ready;
  logic                err_q_valid;
  logic                err_q_pop;
  bus_error_t          err_q_data;
  bus_error_t          err_q_head;
  logic [MAX_JOBS-1:0] err_left_r;
  logic                err_busy_r;
  job_t                err_job;
  logic                err_valid_r;
  err_event_t          err_r;

  assign err_q_push = fill_done && fill_error;
  assign err_q_data = '{jobs: waiting_r[fill_line], slice_addr: wr_fill_r.slice_addr, ctb_addr: wr_fill_r.ctb_addr};

  nv_fifo #(
    .WIDTH($bits(bus_error_t)),
    .DEPTH(4)
  ) u_err_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(err_q_push),
    .o_push_ready(err_q_ready),
    .i_push_data(err_q_data),
    .o_pop_valid(err_q_valid),
    .i_pop_ready(err_q_pop),
    .o_pop_data(err_q_head),
    .o_count()
  );

  always_comb begin
    err_job = '0;
    for (int k = MAX_JOBS - 1; k >= 0; k--) begin
      if (err_left_r[k]) begin
        err_job = job_t'(k);
      end
    end
  end

  assign err_q_pop = err_q_valid && !err_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_busy_r  <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_busy_r && err_left_r != '0;
      if (err_q_pop) begin
        err_busy_r <= 1'b1;
      end else if (err_busy_r && (err_left_r & (err_left_r - 1'b1)) == '0) begin
        err_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_q_pop) begin
      err_left_r       <= err_q_head.jobs;
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.slice_addr <= err_q_head.slice_addr;
      err_r.ctb_addr   <= err_q_head.ctb_addr;
    end else if (err_busy_r) begin
      err_left_r[err_job] <= 1'b0;
      err_r.job           <= err_job;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  logic any_credit;

  always_comb begin
    any_credit = 1'b0;
    for (int g = 0; g < REF_IDS; g++) begin
      any_credit |= credits_r[g] != '0;
    end
  end

  assign o_idle = state_r == L_IDLE && !miss_valid && !req_valid_r && !any_credit && !wr_valid_r;

  logic unused_bits;
  assign unused_bits = ^{i_wm.mf_rows, fill_valid, wr_fill_r.line, i_data.sub_id};

`ifndef SYNTHESIS
  // lines locked by the blocks behind the oldest stay below the cap, in all and in every set
  logic [LINE_W:0] young_count;

  always_comb begin
    young_count = '0;
    for (int i = 0; i < LINES; i++) begin
      young_count += (LINE_W + 1)'(young_line[i]);
    end
  end

  property p_young_cap;
    @(posedge i_clk) disable iff (!i_rst_n) slot_valid_r[tail_r] |->
      young_count <= (LINE_W + 1)'(LINES) - (LINE_W + 1)'(need_total_r[tail_r]);
  endproperty
  assert property (p_young_cap);

  property p_need_bound;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == L_PRODUCT |->
      (need_total_nxt <= 6'(FOOTPRINT_MAX) && need_set_nxt[0] <= 4'(SET_FOOTPRINT) && need_set_nxt[1] <= 4'(SET_FOOTPRINT)
       && need_set_nxt[2] <= 4'(SET_FOOTPRINT) && need_set_nxt[3] <= 4'(SET_FOOTPRINT)
       && need_set_nxt[4] <= 4'(SET_FOOTPRINT) && need_set_nxt[5] <= 4'(SET_FOOTPRINT)
       && need_set_nxt[6] <= 4'(SET_FOOTPRINT) && need_set_nxt[7] <= 4'(SET_FOOTPRINT));
  endproperty
  assert property (p_need_bound);

  for (genvar s = 0; s < SETS; s++) begin : g_set_cap
    property p_young_set_cap;
      @(posedge i_clk) disable iff (!i_rst_n) slot_valid_r[tail_r] |->
        $countones(young_line[s * WAYS +: WAYS]) <= WAYS - int'(need_set_r[tail_r][s]);
    endproperty
    assert property (p_young_set_cap);
  end

  // the oldest block always finds a line
  property p_oldest_finds_line;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == L_TILE && !cur_young && !hit) |-> victim_found;
  endproperty
  assert property (p_oldest_finds_line);

  // a locked line is never taken for another tile, and an unlocked one is never pending
  property p_victim_free;
    @(posedge i_clk) disable iff (!i_rst_n) miss_push |-> lock_r[line] == '0;
  endproperty
  assert property (p_victim_free);

  property p_unlock_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_unlock_valid[0] || i_unlock_valid[1]) |->
      ((unlock[0] | unlock[1]) & ~ready_r) == '0;
  endproperty
  assert property (p_unlock_held);

  // every line of a job is unlocked by the read of its last row, so nothing is left for the end of the job
  for (genvar p = 0; p < 2; p++) begin : g_unlock_rows
    property p_unlocked_by_rows;
      @(posedge i_clk) disable iff (!i_rst_n) (i_unlock_valid[p] && i_unlock_end[p]) |->
        (mask_r[i_unlock_slot[p]][i_unlock_list[p]][p] & ~i_unlock_lines[p]) == '0;
    endproperty
    assert property (p_unlocked_by_rows);
  end

  property p_fill_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> fill_valid[i_data.sub_id];
  endproperty
  assert property (p_fill_expected);

  // errored fills are rare and take at least eight cycles each, so the event queue never overflows
  property p_error_queue;
    @(posedge i_clk) disable iff (!i_rst_n) err_q_push |-> err_q_ready;
  endproperty
  assert property (p_error_queue);

  property p_credit_bound;
    @(posedge i_clk) disable iff (!i_rst_n) miss_pop |-> credits_r[id_pick] < 3'(ID_CREDITS);
  endproperty
  assert property (p_credit_bound);
`endif

endmodule
