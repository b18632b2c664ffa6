module formal_inter_cache
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_block_valid,
  input logic                  i_release,
  input logic [1:0]            i_release_valid,
  input logic [1:0][1:0]       i_release_id,
  input logic [1:0]            i_used,
  input logic [1:0]            i_grey,
  input logic [1:0][1:0]       i_pic,
  input logic [1:0]            i_in_flight,
  input logic [1:0][1:0]       i_ref_job,
  input logic [1:0][7:0]       i_mv_x,
  input logic [1:0][7:0]       i_mv_y,
  input logic                  i_wide,
  input logic                  i_tall,
  input logic [5:0]            i_abs_x,
  input logic [4:0]            i_abs_y,
  input logic [2:0]            i_width,
  input logic                  i_height,
  input logic                  i_p010,
  input logic [1:0]            i_job,
  input logic [1:0]            i_start,
  input logic [1:0]            i_unlock,
  input logic [1:0][PLANE_LINES-1:0] i_unlock_lines,
  input logic [1:0]            i_end,
  input logic                  i_req_ready,
  input logic                  i_data_valid,
  input logic [2:0]            i_data_id,
  input logic                  i_data_last,
  input logic                  i_data_error,
  input watermark_t            i_wm
);

  logic rst_n;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  // blocks of at most 8x8 luma samples in pictures of at most 64x16, so a footprint spans at most two tiles
  // each way and a block needs at most 2 lines of a set and 12 in all (the reduced SET_FOOTPRINT and
  // FOOTPRINT_MAX); four picture numbers
  block_t                block;
  logic [DPB_SIZE-1:0]   release_valid;
  pic_id_t [DPB_SIZE-1:0] release_id;

  always_comb begin
    block              = '0;
    block.release_rec  = i_release;
    block.w            = i_wide ? 6'd8 : 6'd4;
    block.h            = i_tall ? 5'd8 : 5'd4;
    block.abs_x        = X_W'(i_abs_x);
    block.abs_y        = Y_W'(i_abs_y);
    block.width        = X_W'({i_width, 3'd0}) + X_W'(8);
    block.height       = i_height ? Y_W'(16) : Y_W'(8);
    block.p010         = i_p010;
    block.job          = job_t'(i_job);
    for (int l = 0; l < 2; l++) begin
      block_list_t bl;
      bl           = '0;
      bl.used      = i_used[l];
      bl.grey      = i_grey[l];
      bl.pic_id    = pic_id_t'(i_pic[l]);
      bl.in_flight = i_in_flight[l];
      bl.ref_job   = job_t'(i_ref_job[l]);
      bl.mv.x      = mv_comp_t'($signed(i_mv_x[l]));
      bl.mv.y      = mv_comp_t'($signed(i_mv_y[l]));
      if (l == 0) begin
        block.l0 = bl;
      end else begin
        block.l1 = bl;
      end
    end
    release_valid = DPB_SIZE'(i_release_valid);
    release_id    = '0;
    for (int k = 0; k < 2; k++) begin
      release_id[k] = pic_id_t'(i_release_id[k]);
    end
  end

  // every block has a list
  always_comb begin
    assume (i_release || i_used != '0);
  end

  logic                          block_ready;
  logic [1:0][BLOCK_SLOTS-1:0]   slot_ready;
  block_t                        slot_block [BLOCK_SLOTS];
  footprint_t                    slot_fp [BLOCK_SLOTS][2][2];
  line_map_t                     slot_map [BLOCK_SLOTS][2][2];
  logic [LINES-1:0]              line_ready;
  logic                          req_valid;
  nv_axi_pkg::mem_rd_req_t       req;
  nv_axi_pkg::mem_rd_data_t      data;

  // filters: each plane takes the blocks in order, list 0 then list 1, and unlocks ready lines of its job at
  // any time, all of them at the job's end once every line of its footprint is ready
  logic [1:0]                  unlock_valid;
  logic [1:0][PLANE_LINES-1:0] unlock_lines;
  logic [1:0]                  unlock_end;
  logic [SLOT_IDX_W-1:0]       unlock_slot [2];
  logic [1:0]                  unlock_list;
  logic [1:0]                  unlock_last;

  for (genvar p = 0; p < 2; p++) begin : g_plane
    logic [SLOT_IDX_W-1:0] slot_r;
    logic                  list_r;
    logic                  busy_r;
    logic [SLOT_IDX_W-1:0] run_slot_r;
    logic                  run_list_r;
    logic                  run_last_r;
    block_t                blk;
    logic                  list;
    logic                  last_list;
    logic                  start;
    logic                  job_end;
    logic                  lines_ready;
    footprint_t            run_fp;
    line_map_t             run_map;

    assign blk       = slot_block[slot_r];
    assign list      = list_r || !blk.l0.used;
    assign last_list = list || !blk.l1.used;
    assign run_fp    = slot_fp[run_slot_r][run_list_r][p];
    assign run_map   = slot_map[run_slot_r][run_list_r][p];

    always_comb begin
      lines_ready = 1'b1;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          if (run_fp.used && 2'(r) <= run_fp.rows && 2'(c) <= run_fp.cols
              && !line_ready[p * PLANE_LINES + int'(run_map[4 * r + c])]) begin
            lines_ready = 1'b0;
          end
        end
      end
    end

    assign job_end = busy_r && i_end[p] && lines_ready;
    assign start   = slot_ready[p][slot_r] && (!busy_r || job_end) && i_start[p];

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        slot_r <= '0;
        list_r <= 1'b0;
        busy_r <= 1'b0;
      end else begin
        if (job_end) begin
          busy_r <= 1'b0;
        end
        if (start) begin
          busy_r     <= 1'b1;
          run_slot_r <= slot_r;
          run_list_r <= list;
          run_last_r <= last_list;
          if (last_list) begin
            slot_r <= slot_r + 1'b1;
            list_r <= 1'b0;
          end else begin
            list_r <= 1'b1;
          end
        end
      end
    end

    assign unlock_valid[p] = job_end || (busy_r && i_unlock[p]);
    assign unlock_lines[p] = i_unlock_lines[p] & line_ready[p * PLANE_LINES +: PLANE_LINES];
    assign unlock_end[p]   = job_end;
    assign unlock_slot[p]  = run_slot_r;
    assign unlock_list[p]  = run_list_r;
    assign unlock_last[p]  = run_last_r;
  end

  // memory: each ID answers its reads in order; a read may end after any number of beats, which covers the
  // eight of a tile and keeps fills short
  logic [2:0] reads_r [nv_inter_pkg::REF_IDS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < nv_inter_pkg::REF_IDS; k++) begin
      if (!rst_n) begin
        reads_r[k] <= '0;
      end else begin
        reads_r[k] <= reads_r[k] + 3'(req_valid && i_req_ready && req.sub_id == 3'(k))
                      - 3'(i_data_valid && i_data_last && i_data_id == 3'(k));
      end
    end
  end

  always_comb begin
    assume (!i_data_valid || reads_r[i_data_id] != '0);
    data        = '0;
    data.sub_id = i_data_id;
    data.last   = i_data_last;
    data.error  = i_data_error;
  end

  nv_inter_cache u_cache (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_block_valid(i_block_valid),
    .o_block_ready(block_ready),
    .i_block(block),
    .i_release_valid(release_valid),
    .i_release_id(release_id),
    .o_slot_ready(slot_ready),
    .o_slot_block(slot_block),
    .o_slot_fp(slot_fp),
    .o_slot_map(slot_map),
    .i_unlock_valid(unlock_valid),
    .i_unlock_lines(unlock_lines),
    .i_unlock_end(unlock_end),
    .i_unlock_slot(unlock_slot),
    .i_unlock_list(unlock_list),
    .i_unlock_last(unlock_last),
    .o_line_ready(line_ready),
    .i_rd_en_even('0),
    .i_rd_en_odd('0),
    .i_rd_addr_even('0),
    .i_rd_addr_odd('0),
    .o_rd_even(),
    .o_rd_odd(),
    .o_req_valid(req_valid),
    .i_req_ready(i_req_ready),
    .o_req(req),
    .i_data_valid(i_data_valid),
    .i_data(data),
    .i_wm(i_wm),
    .o_release(),
    .o_err_valid(),
    .o_err(),
    .o_idle()
  );

endmodule

bind nv_inter_cache formal_inter_cache_check u_check (.*, .state_r(state_r));
