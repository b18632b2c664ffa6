module formal_axi_rd (
  input logic                           i_clk,
  input logic [4:0]                     i_req_valid,
  input logic [4:0]                     i_req_len,
  input logic                           i_ref_sub_id,
  input nv_pkg::job_t [4:0]             i_req_job,
  input logic                           i_m_axi_arready,
  input logic                           i_m_axi_rvalid,
  input nv_axi_pkg::axi_id_t            i_m_axi_rid,
  input nv_axi_pkg::axi_resp_e          i_m_axi_rresp
);
  import nv_axi_pkg::*;

  localparam int unsigned PORTS = 5;
  // streams of requests: bs, desc, ps, mf, and the reference port with sub_id 0 and 1
  localparam int unsigned STREAMS = 6;
  // IDs in use: 0, 1, 2, 8 and 9
  localparam int unsigned IDS = 5;
  localparam int unsigned QUEUE = 8;

  logic rst_n;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  function automatic logic [2:0] id_index(input axi_id_t id);
    case (id)
      4'd0:    return 3'd0;
      4'd1:    return 3'd1;
      4'd2:    return 3'd2;
      4'd8:    return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  function automatic int unsigned id_credits(input int unsigned index);
    case (index)
      0:       return CREDITS_BITSTREAM;
      1:       return CREDITS_CONTROL;
      2:       return CREDITS_MOTION;
      default: return CREDITS_PER_REF;
    endcase
  endfunction

  function automatic axi_id_t stream_id(input logic [2:0] stream);
    case (stream)
      3'd0:    return RID_BITSTREAM;
      3'd1:    return RID_CONTROL;
      3'd2:    return RID_CONTROL;
      3'd3:    return RID_MOTION;
      3'd4:    return RID_REF_BASE;
      default: return RID_REF_BASE + 4'd1;
    endcase
  endfunction

  function automatic logic [2:0] stream_port(input logic [2:0] stream);
    return stream > 3'd4 ? 3'd4 : stream;
  endfunction

  // each request names its stream and its number in that stream in the address (page number)
  logic [3:0]              request_number_r[STREAMS];
  logic [2:0]              req_stream[PORTS];
  nv_axi_pkg::mem_rd_req_t [PORTS-1:0] req;
  logic [PORTS-1:0]        req_ready;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      req_stream[p]    = p == 4 ? 3'd4 + 3'(i_ref_sub_id) : 3'(p);
      req[p]           = '0;
      req[p].job       = i_req_job[p];
      req[p].sub_id    = p == 4 ? 3'(i_ref_sub_id) : 3'd0;
      req[p].len       = {3'd0, i_req_len[p]};
      req[p].addr      = {20'd0, 1'b0, req_stream[p], request_number_r[req_stream[p]], 12'd0};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STREAMS; k++) begin
      if (!rst_n) begin
        request_number_r[k] <= '0;
      end
    end
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (i_req_valid[p] && req_ready[p]) begin
          request_number_r[req_stream[p]] <= request_number_r[req_stream[p]] + 1'b1;
        end
      end
    end
  end

  logic             arvalid;
  axi_ax_t          ar;
  logic             rready;
  axi_r_t           r;
  logic [PORTS-1:0] data_valid;
  mem_rd_data_t     data;
  logic             ar_fire;
  logic             r_fire;

  assign ar_fire = arvalid && i_m_axi_arready;
  assign r_fire  = i_m_axi_rvalid && rready;

  // the memory: per ID, the bursts in AR order and the beat reached in the oldest
  logic [7:0] burst_tag_r[IDS][QUEUE];
  logic       burst_len_r[IDS][QUEUE];
  logic [3:0] burst_count_r[IDS];
  logic       beat_r[IDS];
  logic [2:0] r_index;
  logic [7:0] r_tag;
  logic       r_len;

  assign r_index = id_index(i_m_axi_rid);
  assign r_tag   = burst_tag_r[r_index][0];
  assign r_len   = burst_len_r[r_index][0];

  always_comb begin
    assume (i_m_axi_rid inside {4'd0, 4'd1, 4'd2, 4'd8, 4'd9});
    assume (!i_m_axi_rvalid || (rready && burst_count_r[r_index] != '0));
    r      = '0;
    r.id   = i_m_axi_rid;
    r.resp = i_m_axi_rresp;
    r.last = beat_r[r_index] == r_len;
    r.data = 256'({beat_r[r_index], r_tag});
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < IDS; q++) begin
      if (!rst_n) begin
        burst_count_r[q] <= '0;
        beat_r[q]        <= 1'b0;
      end else begin
        automatic logic [3:0] count = burst_count_r[q];
        if (r_fire && r_index == 3'(q)) begin
          beat_r[q] <= r.last ? 1'b0 : 1'b1;
          if (r.last) begin
            for (int e = 0; e < QUEUE - 1; e++) begin
              burst_tag_r[q][e] <= burst_tag_r[q][e+1];
              burst_len_r[q][e] <= burst_len_r[q][e+1];
            end
            count = count - 1'b1;
          end
        end
        if (ar_fire && id_index(ar.id) == 3'(q) && count != 4'(QUEUE)) begin
          burst_tag_r[q][count[2:0]] <= ar.addr[19:12];
          burst_len_r[q][count[2:0]] <= ar.len[0];
          count = count + 1'b1;
        end
        burst_count_r[q] <= count;
      end
    end
  end

  // the requester side: next request number expected on the bus and at delivery, per stream
  logic [3:0] issue_next_r[STREAMS];
  logic [3:0] deliver_next_r[STREAMS];
  logic [2:0] ar_stream;
  logic [3:0] ar_number;

  assign ar_stream = ar.addr[18:16];
  assign ar_number = ar.addr[15:12];

  // beats taken from the bus, as they must reach the requesters two cycles later
  logic       expect_valid_r[2];
  logic [7:0] expect_tag_r[2];
  logic       expect_beat_r[2];
  logic       expect_last_r[2];
  logic       expect_error_r[2];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      expect_valid_r[0] <= 1'b0;
      expect_valid_r[1] <= 1'b0;
    end else begin
      expect_valid_r[0] <= r_fire;
      expect_valid_r[1] <= expect_valid_r[0];
    end
    expect_tag_r[0]   <= r_tag;
    expect_beat_r[0]  <= beat_r[r_index];
    expect_last_r[0]  <= r.last;
    expect_error_r[0] <= r.resp inside {RESP_SLVERR, RESP_DECERR};
    expect_tag_r[1]   <= expect_tag_r[0];
    expect_beat_r[1]  <= expect_beat_r[0];
    expect_last_r[1]  <= expect_last_r[0];
    expect_error_r[1] <= expect_error_r[0];
  end

  logic [2:0] expect_stream;
  logic [3:0] expect_number;

  assign expect_stream = expect_tag_r[1][6:4];
  assign expect_number = expect_tag_r[1][3:0];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STREAMS; k++) begin
      if (!rst_n) begin
        issue_next_r[k]   <= '0;
        deliver_next_r[k] <= '0;
      end else begin
        if (ar_fire && ar_stream == 3'(k)) begin
          issue_next_r[k] <= issue_next_r[k] + 1'b1;
        end
        if (expect_valid_r[1] && expect_last_r[1] && expect_stream == 3'(k)) begin
          deliver_next_r[k] <= deliver_next_r[k] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // outstanding bursts per ID within the credits of its class, so at most 64 over the 11 IDs
      for (int q = 0; q < IDS; q++) begin
        assert (int'(burst_count_r[q]) <= id_credits(q));
      end
      // each beat reaches the port that asked, two cycles after the bus, and only that port
      a_deliver_port: assert (data_valid == (expect_valid_r[1] ? 5'(1) << stream_port(expect_stream) : 5'd0));
    end
    if (rst_n && ar_fire) begin
      // per stream in request order, under the stream's ID
      a_issue_order: assert (ar_stream < 3'(STREAMS) && ar_number == issue_next_r[ar_stream]);
      a_issue_id: assert (ar.id == stream_id(ar_stream));
    end
    if (rst_n && expect_valid_r[1]) begin
      // in order per stream, the beats of a burst in order, errors marked and their data cleared
      a_deliver_order: assert (expect_number == deliver_next_r[expect_stream]);
      a_deliver_beat: assert (data.last == expect_last_r[1] && data.error == expect_error_r[1]
                              && data.sub_id == (expect_stream == 3'd5 ? 3'd1 : 3'd0));
      a_deliver_data: assert (data.data == (expect_error_r[1] ? '0 : 256'({expect_beat_r[1], expect_tag_r[1]})));
    end
  end

  // depth reached: a class at its credits, and beats of two IDs interleaved
  always_comb begin
    if (rst_n) begin
      c_credits: cover (burst_count_r[1] == 4'(CREDITS_CONTROL) && r_fire && r_index == 3'd1);
      c_interleave: cover (expect_valid_r[1] && expect_valid_r[0] && !expect_last_r[1]
                           && expect_tag_r[1][6:4] != expect_tag_r[0][6:4]);
    end
  end

  nv_axi_rd #(
    .PORTS(PORTS)
  ) u_rd (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_req_valid(i_req_valid),
    .o_req_ready(req_ready),
    .i_req(req),
    .o_data_valid(data_valid),
    .o_data(data),
    .o_m_axi_arvalid(arvalid),
    .i_m_axi_arready(i_m_axi_arready),
    .o_m_axi_ar(ar),
    .i_m_axi_rvalid(i_m_axi_rvalid),
    .o_m_axi_rready(rready),
    .i_m_axi_r(r),
    .o_err_valid(),
    .o_err()
  );

endmodule
