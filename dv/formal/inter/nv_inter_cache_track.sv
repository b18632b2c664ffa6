module nv_inter_cache_track
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_release,
  input  logic [DPB_SIZE-1:0]      i_release_valid,
  input  pic_id_t [DPB_SIZE-1:0]   i_release_id,
  input  logic                     i_request,
  input  logic [2:0]               i_request_id,
  input  logic                     i_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_data,
  input  logic                     i_miss_push,
  input  logic [LINE_W-1:0]        i_miss_line,
  input  logic [LINES-1:0]         i_tag_valid,
  input  pic_id_t                  i_tag_pic [LINES],
  output logic                     o_data_expected,
  output logic                     o_read_expected,
  output logic                     o_queue_room,
  output logic                     o_request_room,
  output logic [LINES-1:0]         o_clean,
  output logic [LINES-1:0]         o_stale
);

  // misses not yet on the bus: four in the miss FIFO and one in the request register
  localparam int unsigned QUEUED  = 8;
  localparam int unsigned COUNT_W = $clog2(ID_CREDITS + 1);

  // fills as the memory sees them: misses in queue order, then the lines of each ID in read order
  logic [LINE_W-1:0]  queued_r [QUEUED];
  logic [3:0]         queued_count_r;
  logic [LINE_W-1:0]  reading_r [REF_IDS][ID_CREDITS];
  logic [COUNT_W-1:0] reading_count_r [REF_IDS];
  logic [LINES-1:0]   clean_r;
  logic [LINES-1:0]   errored_r;
  logic [LINES-1:0]   stale_r;

  logic [LINE_W-1:0]  queued_nxt [QUEUED];
  logic [3:0]         queued_count_nxt;
  logic [LINE_W-1:0]  reading_nxt [REF_IDS][ID_CREDITS];
  logic [COUNT_W-1:0] reading_count_nxt [REF_IDS];
  logic [LINES-1:0]   clean_nxt;
  logic [LINES-1:0]   errored_nxt;
  logic [LINES-1:0]   stale_nxt;

  assign o_data_expected = reading_count_r[i_data.sub_id] != '0;
  assign o_read_expected = queued_count_r != '0;
  assign o_queue_room    = queued_count_r != 4'(QUEUED);
  assign o_clean         = clean_r;
  assign o_stale         = stale_r;

  always_comb begin
    logic [LINE_W-1:0] filled;
    logic              failed;
    queued_nxt        = queued_r;
    queued_count_nxt  = queued_count_r;
    reading_nxt       = reading_r;
    reading_count_nxt = reading_count_r;
    clean_nxt         = clean_r;
    errored_nxt       = errored_r;
    stale_nxt         = stale_r;

    // a beat of the oldest read of its ID
    filled = reading_r[i_data.sub_id][0];
    failed = errored_r[filled] || i_data.error;
    if (i_data_valid && o_data_expected) begin
      errored_nxt[filled] = failed;
      if (i_data.last) begin
        for (int e = 0; e < ID_CREDITS - 1; e++) begin
          reading_nxt[i_data.sub_id][e] = reading_r[i_data.sub_id][e + 1];
        end
        reading_count_nxt[i_data.sub_id] = reading_count_r[i_data.sub_id] - 1'b1;
        clean_nxt[filled]                = !failed;
      end
    end

    // a read on the bus takes the oldest queued miss
    o_request_room = reading_count_nxt[i_request_id] != COUNT_W'(ID_CREDITS);
    if (i_request && o_read_expected && o_request_room) begin
      reading_nxt[i_request_id][reading_count_nxt[i_request_id]] = queued_r[0];
      reading_count_nxt[i_request_id] = reading_count_nxt[i_request_id] + 1'b1;
      for (int e = 0; e < QUEUED - 1; e++) begin
        queued_nxt[e] = queued_r[e + 1];
      end
      queued_count_nxt = queued_count_nxt - 1'b1;
    end

    if (i_miss_push && queued_count_nxt != 4'(QUEUED)) begin
      queued_nxt[queued_count_nxt[2:0]] = i_miss_line;
      queued_count_nxt                  = queued_count_nxt + 1'b1;
    end
    if (i_miss_push) begin
      clean_nxt[i_miss_line]   = 1'b0;
      errored_nxt[i_miss_line] = 1'b0;
      stale_nxt[i_miss_line]   = 1'b0;
    end

    // lines of a released picture number, until they take a new tag
    if (i_release) begin
      for (int i = 0; i < LINES; i++) begin
        for (int k = 0; k < DPB_SIZE; k++) begin
          if (i_release_valid[k] && i_tag_valid[i] && i_tag_pic[i] == i_release_id[k]) begin
            stale_nxt[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_count_r <= '0;
      for (int k = 0; k < REF_IDS; k++) begin
        reading_count_r[k] <= '0;
      end
      clean_r   <= '0;
      errored_r <= '0;
      stale_r   <= '0;
    end else begin
      queued_r        <= queued_nxt;
      queued_count_r  <= queued_count_nxt;
      reading_r       <= reading_nxt;
      reading_count_r <= reading_count_nxt;
      clean_r         <= clean_nxt;
      errored_r       <= errored_nxt;
      stale_r         <= stale_nxt;
    end
  end

endmodule
