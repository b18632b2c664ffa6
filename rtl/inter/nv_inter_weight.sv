module nv_inter_weight
  import nv_pkg::*;
  import nv_inter_pkg::*;
#(
  parameter bit CHROMA = 1'b0,
  parameter int unsigned FIRST_DEPTH = 64,
  parameter int unsigned FINAL_DEPTH = 1024
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_job_push,
  output logic                             o_job_ready,
  input  weigh_job_t                       i_job,
  input  logic                             i_valid,
  input  logic [3:0]                       i_row,
  input  logic [1:0]                       i_strip,
  input  inter_row_t                       i_values,
  input  logic                             i_done,
  output logic                             o_plane_done,
  output logic [PU_SLOT_W-1:0]             o_plane_slot,
  input  logic                             i_rd_en,
  input  logic [$clog2(FINAL_DEPTH)-1:0]   i_rd_addr,
  output logic [LANES*SAMPLE_W-1:0]        o_rd_data,
  output logic                             o_idle
);

  localparam int unsigned FIRST_W = $clog2(FIRST_DEPTH);
  localparam int unsigned FINAL_W = $clog2(FINAL_DEPTH);

  logic       job_valid;
  weigh_job_t job;
  logic [2:0] job_count;

  nv_fifo #(
    .WIDTH($bits(weigh_job_t)),
    .DEPTH(4)
  ) u_jobs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_job_push),
    .o_push_ready(o_job_ready),
    .i_push_data(i_job),
    .o_pop_valid(job_valid),
    .i_pop_ready(i_valid && i_done),
    .o_pop_data(job),
    .o_count(job_count)
  );

  // stage 0: the first list's result of a bi-predicted block is read back
  logic [FIRST_W-1:0] first_addr;

  assign first_addr = FIRST_W'({i_row, i_strip});

  // stage 1: products
  logic               w1_valid_r;
  logic               w1_last_r;
  weigh_job_t         w1_job_r;
  logic [FIRST_W-1:0] w1_first_addr_r;
  logic [3:0]         w1_row_r;
  logic [1:0]         w1_strip_r;
  inter_row_t         w1_values_r;
  inter_row_t         first_q;
  logic signed [26:0] product_a_nxt [LANES];
  logic signed [26:0] product_b_nxt [LANES];

  nv_ram_1r1w #(
    .WIDTH(LANES * INTER_W),
    .DEPTH(FIRST_DEPTH)
  ) u_first (
    .i_clk(i_clk),
    .i_rd_en(i_valid && job.second),
    .i_rd_addr(first_addr),
    .o_rd_data(first_q),
    .i_wr_en(w1_valid_r && w1_job_r.first),
    .i_wr_addr(w1_first_addr_r),
    .i_wr_data(w1_values_r)
  );

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic                comp;
      logic signed [9:0]   weight_a;
      logic signed [9:0]   weight_b;
      comp     = CHROMA ? i[0] : 1'b0;
      weight_a = $signed(w1_job_r.weight_a[comp]);
      weight_b = $signed(w1_job_r.weight_b[comp]);
      if (w1_job_r.second) begin
        product_a_nxt[i] = 27'(first_q[i]) * 27'(weight_a);
        product_b_nxt[i] = 27'(w1_values_r[i]) * 27'(weight_b);
      end else begin
        product_a_nxt[i] = 27'(w1_values_r[i]) * 27'(weight_a);
        product_b_nxt[i] = '0;
      end
    end
  end

  // stage 2: sum, rounding and offsets, shift
  logic               w2_valid_r;
  logic               w2_last_r;
  weigh_job_t         w2_job_r;
  logic [3:0]         w2_row_r;
  logic [1:0]         w2_strip_r;
  logic signed [26:0] product_a_r [LANES];
  logic signed [26:0] product_b_r [LANES];
  logic signed [28:0] shifted_nxt [LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [28:0] sum;
      logic               comp;
      comp           = CHROMA ? i[0] : 1'b0;
      sum            = 29'(product_a_r[i]) + 29'(product_b_r[i]) + 29'($signed(w2_job_r.round[comp]));
      shifted_nxt[i] = sum >>> w2_job_r.shift;
    end
  end

  // stage 3: clip to the sample range and write
  logic               w3_valid_r;
  logic               w3_last_r;
  weigh_job_t         w3_job_r;
  logic [FINAL_W-1:0] w3_addr_r;
  logic signed [28:0] shifted_r [LANES];
  logic [LANES*SAMPLE_W-1:0] final_wr;

  always_comb begin
    logic signed [28:0] max_value;
    max_value = (29'sd1 <<< w3_job_r.bit_depth) - 29'sd1;
    for (int i = 0; i < LANES; i++) begin
      if (shifted_r[i] < 0) begin
        final_wr[SAMPLE_W*i +: SAMPLE_W] = '0;
      end else if (shifted_r[i] > max_value) begin
        final_wr[SAMPLE_W*i +: SAMPLE_W] = SAMPLE_W'(max_value);
      end else begin
        final_wr[SAMPLE_W*i +: SAMPLE_W] = SAMPLE_W'(shifted_r[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w3_valid_r <= 1'b0;
      w1_last_r  <= 1'b0;
      w2_last_r  <= 1'b0;
      w3_last_r  <= 1'b0;
    end else begin
      w1_valid_r <= i_valid;
      w1_last_r  <= i_valid && i_done;
      w2_valid_r <= w1_valid_r && !w1_job_r.first;
      w2_last_r  <= w1_last_r && !w1_job_r.first;
      w3_valid_r <= w2_valid_r;
      w3_last_r  <= w2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_job_r        <= job;
    w1_first_addr_r <= first_addr;
    w1_row_r        <= i_row;
    w1_strip_r      <= i_strip;
    w1_values_r     <= i_values;
    w2_job_r        <= w1_job_r;
    w2_row_r        <= w1_row_r;
    w2_strip_r      <= w1_strip_r;
    for (int i = 0; i < LANES; i++) begin
      product_a_r[i] <= product_a_nxt[i];
      product_b_r[i] <= product_b_nxt[i];
      shifted_r[i]   <= shifted_nxt[i];
    end
    w3_job_r <= w2_job_r;
    if (CHROMA) begin
      w3_addr_r <= FINAL_W'({6'(6'(w2_job_r.row0) + 6'(w2_row_r)), 3'(3'(w2_job_r.x >> 3) + 3'(w2_strip_r))});
    end else begin
      w3_addr_r <= FINAL_W'({7'(w2_job_r.row0 + 7'(w2_row_r)), 3'(3'(w2_job_r.x >> 3) + 3'(w2_strip_r))});
    end
  end

  nv_ram_1r1w #(
    .WIDTH(LANES * SAMPLE_W),
    .DEPTH(FINAL_DEPTH)
  ) u_final (
    .i_clk(i_clk),
    .i_rd_en(i_rd_en),
    .i_rd_addr(i_rd_addr),
    .o_rd_data(o_rd_data),
    .i_wr_en(w3_valid_r),
    .i_wr_addr(w3_addr_r),
    .i_wr_data(final_wr)
  );

  assign o_plane_done = w3_valid_r && w3_last_r && w3_job_r.plane_done;
  assign o_plane_slot = w3_job_r.pu_slot;
  assign o_idle       = job_count == '0 && !w1_valid_r && !w2_valid_r && !w3_valid_r;

  logic unused_bits;
  assign unused_bits = ^{w3_job_r, w1_row_r, w1_strip_r};

`ifndef SYNTHESIS
  property p_values_have_job;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> job_valid;
  endproperty
  assert property (p_values_have_job);
`endif

endmodule
