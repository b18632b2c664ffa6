module nv_cabac_engine
  import nv_cabac_pkg::*;
(
    input  nv_pkg::bin_op_e               i_op,
    input  logic            [        2:0] i_count,
    input  logic            [RANGE_W-1:0] i_range,
    input  logic            [RANGE_W-1:0] i_offset,
    input  ctx_t                          i_ctx,
    input  logic            [       31:0] i_bits,
    output logic            [        3:0] o_value,
    output logic            [        2:0] o_count,
    output logic            [RANGE_W-1:0] o_range,
    output logic            [RANGE_W-1:0] o_offset,
    output ctx_t                          o_ctx,
    output logic            [        2:0] o_need,
    output logic                          o_terminated
);

  localparam int unsigned BYPASS_MAX = 4;

  // regular decision: all four rLPS of the state are looked up, the range picks one
  logic [        7:0] lps_row        [4];
  logic [        7:0] range_lps;
  logic [        2:0] shift_lps;
  logic [RANGE_W-1:0] range_mps;
  logic               is_lps;
  logic               reg_bin;
  logic [        2:0] reg_shift;
  logic [RANGE_W-1:0] reg_range;
  logic [RANGE_W-1:0] reg_offset_sub;
  logic [RANGE_W-1:0] reg_offset;
  ctx_t               reg_ctx;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      lps_row[q] = RANGE_LPS[i_ctx.state][q];
    end
    range_lps = lps_row[i_range[7:6]];
    shift_lps = lps_shift(range_lps);
    range_mps = i_range - RANGE_W'(range_lps);
    is_lps    = i_offset >= range_mps;

    if (is_lps) begin
      reg_bin        = !i_ctx.mps;
      reg_shift      = shift_lps;
      reg_range      = RANGE_W'(range_lps) << shift_lps;
      reg_offset_sub = i_offset - range_mps;
      reg_ctx.state  = NEXT_LPS[i_ctx.state];
      reg_ctx.mps    = i_ctx.state == '0 ? !i_ctx.mps : i_ctx.mps;
    end else begin
      reg_bin        = i_ctx.mps;
      reg_shift      = {2'b00, !range_mps[RANGE_W-1]};
      reg_range      = range_mps[RANGE_W-1] ? range_mps : {range_mps[RANGE_W-2:0], 1'b0};
      reg_offset_sub = i_offset;
      reg_ctx.state  = i_ctx.state >= STATE_W'(62) ? i_ctx.state : i_ctx.state + 1'b1;
      reg_ctx.mps    = i_ctx.mps;
    end

    // single-step renormalization: shift in up to six window bits at once
    reg_offset = RANGE_W'(({reg_offset_sub, i_bits[31:26]} << reg_shift) >> 6);
  end

  // bypass: four chained compare-subtract steps, each taking one window bit
  logic [RANGE_W-1:0] byp_offset[BYPASS_MAX+1];
  logic [BYPASS_MAX-1:0] byp_bin;
  logic [RANGE_W:0] byp_trial[BYPASS_MAX];

  always_comb begin
    byp_offset[0] = i_offset;
    for (int i = 0; i < BYPASS_MAX; i++) begin
      byp_trial[i] = {byp_offset[i], i_bits[31-i]};
      byp_bin[i] = byp_trial[i] >= {1'b0, i_range};
      byp_offset[i+1] = byp_bin[i] ? RANGE_W'(byp_trial[i] - {1'b0, i_range})
                                   : byp_trial[i][RANGE_W-1:0];
    end
  end

  // unary mode: the bins up to and including the first 0
  logic [2:0] unary_count;

  always_comb begin
    unary_count = i_count;
    for (int i = BYPASS_MAX - 1; i >= 0; i--) begin
      if (!byp_bin[i] && 3'(i) < i_count) begin
        unary_count = 3'(i + 1);
      end
    end
  end

  // terminate
  logic [RANGE_W-1:0] term_range;
  logic               term_bin;

  assign term_range = i_range - RANGE_W'(2);
  assign term_bin   = i_offset >= term_range;

  // result select
  logic [2:0] byp_count;

  always_comb begin
    byp_count    = i_op == nv_pkg::BIN_BYPASS_UNARY ? unary_count : i_count;
    o_value      = '0;
    o_count      = 3'd1;
    o_range      = i_range;
    o_offset     = i_offset;
    o_ctx        = i_ctx;
    o_need       = '0;
    o_terminated = 1'b0;
    unique case (i_op)
      nv_pkg::BIN_REGULAR: begin
        o_value  = {3'b000, reg_bin};
        o_range  = reg_range;
        o_offset = reg_offset;
        o_ctx    = reg_ctx;
        o_need   = reg_shift;
      end
      nv_pkg::BIN_BYPASS, nv_pkg::BIN_BYPASS_UNARY: begin
        o_count = byp_count;
        o_value = 4'({byp_bin[0], byp_bin[1], byp_bin[2], byp_bin[3]} >> (3'd4 - byp_count));
        unique case (byp_count)
          3'd1:    o_offset = byp_offset[1];
          3'd2:    o_offset = byp_offset[2];
          3'd3:    o_offset = byp_offset[3];
          default: o_offset = byp_offset[4];
        endcase
        o_need = byp_count;
      end
      nv_pkg::BIN_TERMINATE: begin
        o_value = {3'b000, term_bin};
        if (term_bin) begin
          o_terminated = 1'b1;
        end else if (!term_range[RANGE_W-1]) begin
          o_range  = {term_range[RANGE_W-2:0], 1'b0};
          o_offset = {i_offset[RANGE_W-2:0], i_bits[31]};
          o_need   = 3'd1;
        end else begin
          o_range = term_range;
        end
      end
      default: begin
      end
    endcase
  end

endmodule
