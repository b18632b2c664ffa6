module nv_inter_cache_sva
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
  input logic                        cap_stall,
  input logic                        victim_found,
  input logic                        cur_young,
  input logic [2:0]                  state_r
);

  localparam logic [2:0] LOOKUP_TILE = 3'd4;
  localparam int unsigned REF_IDS = 8;

  // fills as the memory sees them: misses in queue order, then the lines of each ID in read order
  logic [LINE_W-1:0] queued[$];
  logic [LINE_W-1:0] reading[REF_IDS][$];
  logic [LINES-1:0]  clean;
  logic [LINES-1:0]  stale;
  logic [LINES-1:0]  errored;
  logic              fill_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued.delete();
      for (int k = 0; k < REF_IDS; k++) begin
        reading[k].delete();
      end
      clean   <= '0;
      stale   <= '0;
      errored <= '0;
      fill_ok <= 1'b1;
    end else begin
      fill_ok <= 1'b1;
      if (i_data_valid) begin
        if (reading[i_data.sub_id].size() == 0) begin
          fill_ok <= 1'b0;
        end else begin
          automatic logic [LINE_W-1:0] filled = reading[i_data.sub_id][0];
          automatic logic failed = errored[filled] || i_data.error;
          errored[filled] <= failed;
          if (i_data.last) begin
            void'(reading[i_data.sub_id].pop_front());
            clean[filled] <= !failed;
          end
        end
      end
      if (o_req_valid && i_req_ready) begin
        if (queued.size() == 0) begin
          fill_ok <= 1'b0;
        end else begin
          reading[o_req.sub_id].push_back(queued.pop_front());
        end
      end
      if (miss_push) begin
        queued.push_back(miss.line);
        clean[miss.line]   <= 1'b0;
        errored[miss.line] <= 1'b0;
        stale[miss.line]   <= 1'b0;
      end

      // lines of a released picture number, until they take a new tag
      if (i_block_valid && o_block_ready && i_block.release_rec) begin
        for (int i = 0; i < LINES; i++) begin
          for (int k = 0; k < DPB_SIZE; k++) begin
            if (i_release_valid[k] && tag_valid_r[i] && tag_pic_r[i] == i_release_id[k]) begin
              stale[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // a miss never takes a line that a block holds
  a_victim_free: assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_push |-> lock_r[miss.line] == '0);
  // every read answers a queued miss, and a line is valid and ready only after a fill without error
  a_fill_order: assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_ok);
  a_valid_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n) (tag_valid_r & ready_r & ~clean) == '0);
  // no hit on a line of a released picture number
  a_no_stale_hit: assert property (@(posedge i_clk) disable iff (!i_rst_n) (tile_done && hit) |-> !stale[line]);
  // the oldest block never waits for the caps and finds a free way for every miss
  a_oldest_admitted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LOOKUP_TILE && !cur_young) |-> !cap_stall && (hit || victim_found));

endmodule

bind nv_inter_cache nv_inter_cache_sva u_cache_sva (.*);
