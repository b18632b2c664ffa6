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

  // the list and footprint being walked are copied when the walk reaches them, to keep the slot select off
  // the tag compare
  block_list_t                   walk_list_r;
  footprint_t                    walk_fp_r;
  pitch_t [1:0]                  product_pitch_r;
  logic [1:0][1:0][TY_W-1:0]     product_ty0_r;

  assign cur_block = blk_r[cur_r];
  assign cur_plane = walk_r[0];
  assign cur_list  = walk_list_r;
  assign cur_fp    = walk_fp_r;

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

  // young-line caps
  nv_inter_caps u_caps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_enter(state_r == L_IDLE && i_block_valid && o_block_ready),
    .i_enter_slot(head_r),
    .i_measure(state_r == L_PRODUCT),
    .i_fp(fp_r[cur_r]),
    .i_cur(cur_r),
    .i_young(cur_young),
    .i_tail(tail_r),
    .i_slot_valid(slot_valid_r),
    .i_lock(lock_r),
    .i_tail_mask(mask_r[tail_r]),
    .i_set(set),
    .i_line(line),
    .i_hit(hit),
    .i_took(tile_done),
    .o_stall(cap_stall)
  );

  assign tile_done = state_r == L_TILE && !cap_stall && (hit || (victim_found && miss_ready));
  assign miss_push = tile_done && !hit;
  assign tile_last = tile_col_r == cur_fp.cols && tile_row_r == cur_fp.rows;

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
      for (int l = 0; l < 2; l++) begin
        product_pitch_r[l] <= l == 0 ? cur_block.l0.pitch : cur_block.l1.pitch;
        for (int p = 0; p < 2; p++) begin
          product_ty0_r[l][p] <= fp_nxt[l][p].ty0;
        end
      end
    end
    if (state_r == L_PRODUCT) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          product_r[l][p] <= 25'(product_pitch_r[l]) * 25'(product_ty0_r[l][p]);
        end
      end
    end
    if (state_r == L_START) begin
      walk_r      <= walk_first;
      walk_list_r <= walk_first[1] ? cur_block.l1 : cur_block.l0;
      walk_fp_r   <= fp_r[cur_r][walk_first[1]][walk_first[0]];
      row_addr_r  <= row_start[walk_first[1]][walk_first[0]];
      tile_row_r <= '0;
      tile_col_r <= '0;
    end
    if (tile_done) begin
      map_r[cur_r][walk_r[1]][walk_r[0]][{tile_row_r, tile_col_r}] <= line[PLINE_W-1:0];
      if (tile_last) begin
        walk_r      <= walk_next;
        walk_list_r <= walk_next[1] ? cur_block.l1 : cur_block.l0;
        walk_fp_r   <= fp_r[cur_r][walk_next[1]][walk_next[0]];
        row_addr_r  <= row_start[walk_next[1]][walk_next[0]];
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

  // reads of the misses, fills, data RAMs and BUS events
  logic fill_idle;

  nv_inter_fill u_fill (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_miss_valid(miss_push),
    .o_miss_ready(miss_ready),
    .i_miss(miss),
    .o_req_valid(o_req_valid),
    .i_req_ready(i_req_ready),
    .o_req(o_req),
    .i_data_valid(i_data_valid),
    .i_data(i_data),
    .i_wm(i_wm),
    .o_fill_done(fill_done),
    .o_fill_line(fill_line),
    .o_fill_error(fill_error),
    .i_fill_waiting(waiting_r[fill_line]),
    .i_rd_en_even(i_rd_en_even),
    .i_rd_en_odd(i_rd_en_odd),
    .i_rd_addr_even(i_rd_addr_even),
    .i_rd_addr_odd(i_rd_addr_odd),
    .o_rd_even(o_rd_even),
    .o_rd_odd(o_rd_odd),
    .o_err_valid(o_err_valid),
    .o_err(o_err),
    .o_idle(fill_idle)
  );

  assign o_idle = state_r == L_IDLE && fill_idle;

`ifndef SYNTHESIS
  // the walk's copies match the slot they were taken from
  property p_walk_copies;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == L_TILE |-> walk_fp_r == fp_r[cur_r][walk_r[1]][walk_r[0]]
                            && walk_list_r == (walk_r[1] ? cur_block.l1 : cur_block.l0);
  endproperty
  assert property (p_walk_copies);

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

`endif

endmodule
