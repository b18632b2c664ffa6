module formal_inter_cache_check
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_block_valid,
  input logic                        o_block_ready,
  input block_t                      i_block,
  input logic [DPB_SIZE-1:0]         i_release_valid,
  input pic_id_t [DPB_SIZE-1:0]      i_release_id,
  input logic                        o_req_valid,
  input logic                        i_req_ready,
  input nv_axi_pkg::mem_rd_req_t     o_req,
  input logic                        i_data_valid,
  input nv_axi_pkg::mem_rd_data_t    i_data,
  input logic [LINES-1:0]            tag_valid_r,
  input logic [LINES-1:0]            ready_r,
  input pic_id_t                     tag_pic_r [LINES],
  input logic [LOCK_W-1:0]           lock_r [LINES],
  input logic                        miss_push,
  input miss_t                       miss,
  input logic                        tile_done,
  input logic                        hit,
  input logic [LINE_W-1:0]           line,
  input logic [SET_W-1:0]            set,
  input block_list_t                 cur_list,
  input logic                        cap_stall,
  input logic                        victim_found,
  input logic                        cur_young,
  input logic                        fill_done,
  input logic                        fill_error,
  input logic [2:0]                  state_r
);

  localparam logic [2:0] LOOKUP_START = 3'd3;
  localparam logic [2:0] LOOKUP_TILE  = 3'd4;

  logic             request;
  logic             data_expected;
  logic             read_expected;
  logic             queue_room;
  logic             request_room;
  logic [LINES-1:0] clean;
  logic [LINES-1:0] stale;

  assign request = o_req_valid && i_req_ready;

  nv_inter_cache_track u_track (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_release(i_block_valid && o_block_ready && i_block.release_rec),
    .i_release_valid(i_release_valid),
    .i_release_id(i_release_id),
    .i_request(request),
    .i_request_id(o_req.sub_id),
    .i_data_valid(i_data_valid),
    .i_data(i_data),
    .i_miss_push(miss_push),
    .i_miss_line(miss.line),
    .i_tag_valid(tag_valid_r),
    .i_tag_pic(tag_pic_r),
    .o_data_expected(data_expected),
    .o_read_expected(read_expected),
    .o_queue_room(queue_room),
    .o_request_room(request_room),
    .o_clean(clean),
    .o_stale(stale)
  );

  // the block being looked up started its walk behind an older block
  logic walk_young_r;

  always_ff @(posedge i_clk) begin
    if (state_r == LOOKUP_START) begin
      walk_young_r <= cur_young;
    end
  end

  logic [LINES-1:0] same_pic;
  logic [WAYS-1:0]  set_locked;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      same_pic[i] = tag_pic_r[i] == cur_list.pic_id;
    end
    for (int w = 0; w < WAYS; w++) begin
      set_locked[w] = lock_r[{set, WAY_W'(w)}] != '0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // a miss never takes a line that a block holds
      a_victim_free: assert (!miss_push || lock_r[miss.line] == '0);
      // every read answers a queued miss, and a line is valid and ready only after a fill without error
      a_fill_order: assert ((!i_data_valid || data_expected) && (!request || (read_expected && request_room))
                            && (!miss_push || queue_room));
      a_valid_clean: assert ((tag_valid_r & ready_r & ~clean) == '0);
      // no hit on a line of a released picture number
      a_no_stale_hit: assert (!(tile_done && hit) || !stale[line]);
      // the oldest block never waits for the caps and finds a free way for every miss
      a_oldest_admitted: assert (!(state_r == LOOKUP_TILE && !cur_young) || (!cap_stall && (hit || victim_found)));
    end
  end

  // depth reached: a victim beside locked ways, a clean and an errored fill, a lookup of a released number,
  // a young block held by the caps, and a block that became the oldest during its walk
  always_comb begin
    if (i_rst_n) begin
      c_victim_beside_locked: cover (miss_push && set_locked != '0);
      c_clean_fill: cover (fill_done && !fill_error);
      c_errored_fill: cover (fill_done && fill_error);
      c_released_lookup: cover (tile_done && !hit && (stale & same_pic) != '0);
      c_cap_stall: cover (state_r == LOOKUP_TILE && cap_stall);
      c_oldest_in_walk: cover (state_r == LOOKUP_TILE && !cur_young && walk_young_r && !hit);
    end
  end

endmodule
