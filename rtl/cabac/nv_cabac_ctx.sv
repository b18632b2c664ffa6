module nv_cabac_ctx
  import nv_cabac_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // regular bin port
    input  logic            [nv_pkg::CTX_IDX_W-1:0] i_rd_idx,
    output ctx_t                                    o_rd_ctx,
    input  logic                                    i_wr_en,
    input  ctx_t                                    i_wr_ctx,
    // whole-set operations, held until o_done
    input  logic                                    i_op_valid,
    input  nv_pkg::bin_op_e                         i_op,
    input  logic            [     nv_pkg::QP_W-1:0] i_slice_qp,
    input  logic            [                  1:0] i_init_type,
    output logic                                    o_done
);

  localparam int unsigned STORE_DEPTH = 2 * NUM_GROUPS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned STEP_W = $clog2(NUM_GROUPS + 1);
  localparam int unsigned LAST_GROUP = NUM_GROUPS - 1;

  ctx_t ctx_r[nv_pkg::NUM_CTX];

  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;

  // context read for the regular engine
  assign o_rd_ctx = ctx_r[i_rd_idx];

  // initialization of one group of contexts (9.3.2.2)
  logic [            5:0] qp_clip;
  logic [GROUP_IDX_W-1:0] init_group;
  ctx_t                   init_ctx   [CTX_PER_GROUP];

  always_comb begin
    logic signed [nv_pkg::QP_W-1:0] qp_signed;
    qp_signed = $signed(i_slice_qp);
    if (qp_signed < 0) begin
      qp_clip = '0;
    end else if (qp_signed > 51) begin
      qp_clip = 6'd51;
    end else begin
      qp_clip = 6'(qp_signed);
    end
  end

  assign init_group = step_r > STEP_W'(LAST_GROUP) ? GROUP_IDX_W'(LAST_GROUP) : GROUP_IDX_W'(step_r);

  always_comb begin
    for (int j = 0; j < CTX_PER_GROUP; j++) begin
      logic        [ 7:0] value;
      logic signed [ 7:0] slope;
      logic signed [ 7:0] intercept;
      logic signed [14:0] product;
      logic signed [14:0] pre;
      logic        [ 1:0] type_sel;
      type_sel  = i_init_type > 2'd2 ? 2'd2 : i_init_type;
      value     = INIT_VALUE[type_sel][int'(init_group)*CTX_PER_GROUP+j];
      slope     = $signed({4'd0, value[7:4]}) * 8'sd5 - 8'sd45;
      intercept = $signed({1'b0, value[3:0], 3'b000}) - 8'sd16;
      product   = 15'(slope * $signed({1'b0, qp_clip}));
      pre       = (product >>> 4) + 15'(intercept);
      if (pre < 15'sd1) begin
        pre = 15'sd1;
      end else if (pre > 15'sd126) begin
        pre = 15'sd126;
      end
      if (pre <= 15'sd63) begin
        init_ctx[j].state = STATE_W'(15'sd63 - pre);
        init_ctx[j].mps   = 1'b0;
      end else begin
        init_ctx[j].state = STATE_W'(pre - 15'sd64);
        init_ctx[j].mps   = 1'b1;
      end
    end
  end

  // store of the WPP and dependent-slice sets, one word per group
  logic                    is_init;
  logic                    is_save;
  logic                    is_load;
  logic                    is_dep;
  logic                    store_en;
  logic                    store_we;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [     GROUP_W-1:0] store_wdata;
  logic [     GROUP_W-1:0] store_rdata;
  logic [ GROUP_IDX_W-1:0] load_group;
  logic                    last_step;

  assign is_init    = i_op_valid && i_op == nv_pkg::BIN_INIT_CTX;
  assign is_save    = i_op_valid && (i_op == nv_pkg::BIN_SAVE_WPP || i_op == nv_pkg::BIN_SAVE_DEP);
  assign is_load    = i_op_valid && (i_op == nv_pkg::BIN_LOAD_WPP || i_op == nv_pkg::BIN_LOAD_DEP);
  assign is_dep     = i_op == nv_pkg::BIN_SAVE_DEP || i_op == nv_pkg::BIN_LOAD_DEP;

  assign last_step  = is_load ? step_r == STEP_W'(NUM_GROUPS) : step_r == STEP_W'(LAST_GROUP);
  assign o_done     = i_rst_n && (is_init || is_save || is_load) && last_step;
  assign load_group = GROUP_IDX_W'(step_r - 1'b1);

  assign store_en   = i_rst_n && (is_save || (is_load && !last_step));
  assign store_we   = is_save;
  assign store_addr = STORE_ADDR_W'(step_r) + (is_dep ? STORE_ADDR_W'(NUM_GROUPS) : '0);

  always_comb begin
    for (int j = 0; j < CTX_PER_GROUP; j++) begin
      store_wdata[j*nv_pkg::CTX_STATE_W +: nv_pkg::CTX_STATE_W] = ctx_r[int'(init_group) * CTX_PER_GROUP + j];
    end
  end

  nv_ram_1p #(
      .WIDTH(GROUP_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .i_clk(i_clk),
      .i_en(store_en),
      .i_we(store_we),
      .i_addr(store_addr),
      .i_wdata(store_wdata),
      .o_rdata(store_rdata)
  );

  // step counter of the whole-set operations
  always_comb begin
    step_nxt = '0;
    if ((is_init || is_save || is_load) && !last_step) begin
      step_nxt = step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= step_nxt;
    end
  end

  // context registers are datapath: every slice initializes or loads them before use
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      ctx_r[i_rd_idx] <= i_wr_ctx;
    end
    if (is_init && i_rst_n) begin
      for (int j = 0; j < CTX_PER_GROUP; j++) begin
        ctx_r[int'(init_group)*CTX_PER_GROUP+j] <= init_ctx[j];
      end
    end
    if (is_load && i_rst_n && step_r != '0) begin
      for (int j = 0; j < CTX_PER_GROUP; j++) begin
        ctx_r[int'(load_group) * CTX_PER_GROUP + j] <= store_rdata[j*nv_pkg::CTX_STATE_W +: nv_pkg::CTX_STATE_W];
      end
    end
  end

`ifndef SYNTHESIS
  property p_rd_idx_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> int'(i_rd_idx) < nv_pkg::NUM_CTX;
  endproperty
  assert property (p_rd_idx_range);

  property p_no_update_during_set_op;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !(is_init || is_save || is_load);
  endproperty
  assert property (p_no_update_during_set_op);

  property p_op_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((is_init || is_save || is_load) && !o_done) |=> (i_op_valid && i_op == $past(
        i_op
    ));
  endproperty
  assert property (p_op_held);
`endif

endmodule
