module nv_sao_write
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_sao_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  job_t                 i_job,
    // byte commands
    input  logic                 i_cmd_valid,
    output logic                 o_cmd_ready,
    input  wr_cmd_t              i_cmd,
    // write port
    output logic                 o_wr_req_valid,
    input  logic                 i_wr_req_ready,
    output mem_wr_req_t          o_wr_req,
    output logic                 o_wr_data_valid,
    input  logic                 i_wr_data_ready,
    output mem_wr_data_t         o_wr_data,
    input  logic                 i_wr_rsp_valid,
    // nv_axi records error responses and dropped beats, and here a response only counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_wr_rsp_t          i_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // acknowledged rows
    output logic         [Y_W:0] o_rows,
    output logic                 o_done
);

  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned WINDOW_W = $clog2(WINDOW_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam addr_t BEAT_MASK = addr_t'(BEAT_BYTES) - addr_t'(1);
  localparam addr_t PAGE_MASK = (addr_t'(1) << PAGE_SHIFT) - addr_t'(1);

  // window over the current and the next beat
  logic         [WINDOW_BYTES-1:0][7:0] window_r;
  logic         [WINDOW_BYTES-1:0]      strobe_r;
  addr_t                                window_addr_r;
  addr_t                                next_addr_r;
  addr_t                                segment_end_r;
  logic                                 segment_open_r;
  logic                                 flush_r;

  // segment requests, split at 4 KB
  logic                                 req_push;
  mem_wr_req_t                          req_in;
  logic                                 req_ready;
  logic                                 req_push_second;
  mem_wr_req_t                          req_second_r;
  logic                                 req_second_pending_r;

  logic                                 data_push;
  mem_wr_data_t                         data_in;
  logic                                 data_ready;
  logic         [     COUNT_W-1:0]      data_count;
  logic                                 mark_push;
  logic                                 mark_ready;

  logic                                 take;
  logic                                 data_room;
  logic         [    WINDOW_W-1:0]      offset;
  logic                                 beat_full;
  logic                                 segment_last;
  logic         [WINDOW_BYTES-1:0][7:0] placed;
  logic         [WINDOW_BYTES-1:0]      placed_strobe;

  assign data_room = 32'(data_count) + 2 <= DATA_DEPTH;
  assign offset    = WINDOW_W'(next_addr_r - window_addr_r);

  // chunk placement
  always_comb begin
    placed        = window_r;
    placed_strobe = strobe_r;
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      if (k < int'(i_cmd.bytes)) begin
        placed[offset+WINDOW_W'(k)]        = i_cmd.data[k];
        placed_strobe[offset+WINDOW_W'(k)] = 1'b1;
      end
    end
  end

  // segment beats and 4 KB split
  addr_t segment_first;
  addr_t segment_last_beat;
  addr_t segment_boundary;
  logic  segment_split;

  assign segment_first = i_cmd.addr & ~BEAT_MASK;
  assign segment_last_beat = (i_cmd.addr + addr_t'(i_cmd.length) - 1'b1) & ~BEAT_MASK;
  assign segment_boundary = segment_last_beat & ~PAGE_MASK;
  assign segment_split     = segment_first[ADDR_W-1:PAGE_SHIFT] != segment_last_beat[ADDR_W-1:PAGE_SHIFT];

  assign beat_full = int'(offset) + int'(i_cmd.bytes) >= BEAT_BYTES;
  assign segment_last = next_addr_r + addr_t'(i_cmd.bytes) >= segment_end_r;

  always_comb begin
    take       = 1'b0;
    req_push   = 1'b0;
    mark_push  = 1'b0;
    data_push  = 1'b0;
    req_in     = '0;
    req_in.job = i_job;
    data_in    = '0;
    if (flush_r) begin
      // last partial beats
      data_push    = strobe_r[BEAT_BYTES-1:0] != '0 && data_ready;
      data_in.data = window_r[BEAT_BYTES-1:0];
      data_in.strb = strobe_r[BEAT_BYTES-1:0];
      data_in.last = 1'b1;
    end else if (i_cmd_valid) begin
      case (i_cmd.kind)
        WR_SEGMENT: begin
          take = !segment_open_r && req_ready && !req_second_pending_r;
          if (take) begin
            req_push    = 1'b1;
            req_in.addr = segment_first;
            if (segment_split) begin
              req_in.len = LEN_W'(((segment_boundary - segment_first) >> BEAT_SHIFT) - 1'b1);
            end else begin
              req_in.len = LEN_W'((segment_last_beat - segment_first) >> BEAT_SHIFT);
            end
          end
        end
        WR_DATA: begin
          take = segment_open_r && data_room;
          if (take && beat_full) begin
            data_push = 1'b1;
            data_in.data = placed[BEAT_BYTES-1:0];
            data_in.strb = placed_strobe[BEAT_BYTES-1:0];
            data_in.last = window_addr_r[PAGE_SHIFT-1:BEAT_SHIFT] == '1
                           || (segment_last && placed_strobe[WINDOW_BYTES-1:BEAT_BYTES] == '0);
          end
        end
        WR_MARK, WR_END: begin
          // a mark counts the requests before it, so it waits for a split segment's second request
          take      = !segment_open_r && mark_ready && !req_second_pending_r;
          mark_push = take;
        end
        default: take = 1'b1;
      endcase
    end
  end

  assign req_push_second = req_second_pending_r && req_ready && !req_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_open_r       <= 1'b0;
      flush_r              <= 1'b0;
      req_second_pending_r <= 1'b0;
      strobe_r             <= '0;
    end else begin
      if (take && i_cmd.kind == WR_SEGMENT) begin
        segment_open_r <= 1'b1;
        strobe_r       <= '0;
        if (segment_split) begin
          req_second_pending_r <= 1'b1;
        end
      end
      if (req_push_second) begin
        req_second_pending_r <= 1'b0;
      end
      if (take && i_cmd.kind == WR_DATA) begin
        if (beat_full) begin
          strobe_r <= {BEAT_BYTES'(0), placed_strobe[WINDOW_BYTES-1:BEAT_BYTES]};
        end else begin
          strobe_r <= placed_strobe;
        end
        if (segment_last) begin
          segment_open_r <= 1'b0;
          flush_r        <= beat_full ? placed_strobe[WINDOW_BYTES-1:BEAT_BYTES] != '0 : 1'b1;
        end
      end
      if (flush_r && (data_ready || strobe_r[BEAT_BYTES-1:0] == '0)) begin
        flush_r  <= 1'b0;
        strobe_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_cmd.kind == WR_SEGMENT) begin
      window_addr_r     <= segment_first;
      next_addr_r       <= i_cmd.addr;
      segment_end_r     <= i_cmd.addr + addr_t'(i_cmd.length);
      req_second_r.job  <= i_job;
      req_second_r.addr <= segment_boundary;
      req_second_r.len  <= LEN_W'((segment_last_beat - segment_boundary) >> BEAT_SHIFT);
    end
    if (take && i_cmd.kind == WR_DATA) begin
      next_addr_r <= next_addr_r + addr_t'(i_cmd.bytes);
      if (beat_full) begin
        window_r      <= {(8 * BEAT_BYTES)'(0), placed[WINDOW_BYTES-1:BEAT_BYTES]};
        window_addr_r <= window_addr_r + addr_t'(BEAT_BYTES);
      end else begin
        window_r <= placed;
      end
    end
  end

  nv_sao_burst #(
      .DATA_DEPTH(DATA_DEPTH)
  ) u_burst (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(req_push || req_push_second),
      .o_req_ready(req_ready),
      .i_req(req_push ? req_in : req_second_r),
      .i_data_valid(data_push),
      .o_data_ready(data_ready),
      .i_data(data_in),
      .o_data_count(data_count),
      .i_mark_valid(mark_push),
      .o_mark_ready(mark_ready),
      .i_mark_rows(i_cmd.rows),
      .i_mark_finish(i_cmd.kind == WR_END),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .o_rows(o_rows),
      .o_done(o_done)
  );

  assign o_cmd_ready = take;

`ifndef SYNTHESIS
  property p_segment_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      (take && i_cmd.kind == WR_SEGMENT) |-> (i_cmd.length != '0 && i_cmd.length <= 8'd192);
  endproperty
  assert property (p_segment_fits);
`endif

endmodule
