module nv_hdr_bits
  import nv_hdr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_valid,
  input  logic [31:0] i_window,
  input  logic [5:0]  i_avail,
  input  logic        i_nal_end,
  input  logic        i_flush,
  input  logic        i_req_valid,
  input  rd_kind_e    i_kind,
  input  logic [5:0]  i_width,
  output logic        o_done,
  output logic [31:0] o_value,
  output logic        o_trunc,
  output logic        o_overflow,
  output logic [5:0]  o_advance,
  // the suffix of a long Exp-Golomb code is being read
  output logic        o_long,
  // what is left of the NAL unit: alignment zero bits only, or more
  output logic        o_tail_ok,
  output logic        o_tail_bad
);

  logic        long_r;
  logic        long_nxt;
  logic [4:0]  long_lz_r;
  logic [4:0]  long_lz_nxt;

  logic [31:0] valid_mask;
  logic [31:0] window;
  logic [5:0]  avail;
  logic [5:0]  lz;
  logic [5:0]  need;
  logic [31:0] field;
  logic [31:0] code;
  logic [31:0] code_num;

  assign avail = i_valid ? i_avail : 6'd0;
  assign valid_mask = avail >= 6'd32 ? '1 : ~(32'hffff_ffff >> avail[4:0]);
  assign window = i_window & valid_mask;

  // below 32 bits the window holds the whole rest of a NAL unit that has ended
  assign o_tail_ok  = i_valid && i_nal_end && avail < 6'd8 && window == '0;
  assign o_tail_bad = i_valid && !o_tail_ok && (i_nal_end || avail == 6'd32);

  // leading zeros of the valid bits
  always_comb begin
    lz = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (window[i]) begin
        lz = 6'(31 - i);
      end
    end
  end

  function automatic logic [31:0] top_bits(input logic [31:0] value, input logic [5:0] count);
    logic [31:0] result;
    if (count == 6'd0) begin
      result = '0;
    end else if (count >= 6'd32) begin
      result = value;
    end else begin
      result = value >> (6'd32 - count);
    end
    return result;
  endfunction

  always_comb begin
    o_done      = 1'b0;
    o_value     = '0;
    o_trunc     = 1'b0;
    o_overflow  = 1'b0;
    o_advance   = '0;
    long_nxt    = long_r;
    long_lz_nxt = long_lz_r;
    need        = '0;
    field       = '0;
    code        = '0;
    code_num    = '0;

    if (i_req_valid) begin
      if (long_r) begin
        // suffix of a long Exp-Golomb code
        need  = {1'b0, long_lz_r};
        field = top_bits(window, need);
        if (need <= avail) begin
          code_num  = (32'd1 << long_lz_r) - 32'd1 + field;
          o_done    = 1'b1;
          o_advance = need;
          long_nxt  = 1'b0;
        end else if (i_nal_end) begin
          o_trunc  = 1'b1;
          long_nxt = 1'b0;
        end
      end else if (i_kind == RD_U || i_kind == RD_SKIP) begin
        need  = i_width;
        field = top_bits(window, need);
        if (need <= avail) begin
          code_num  = field;
          o_done    = 1'b1;
          o_advance = need;
        end else if (i_nal_end) begin
          o_trunc = 1'b1;
        end
      end else begin
        if (lz >= avail) begin
          if (avail == 6'd32) begin
            o_overflow = 1'b1;
          end else if (i_nal_end) begin
            o_trunc = 1'b1;
          end
        end else if (lz <= 6'd15) begin
          need = {lz[4:0], 1'b1};
          code = top_bits(window, need);
          if (need <= avail) begin
            code_num  = code - 32'd1;
            o_done    = 1'b1;
            o_advance = need;
          end else if (i_nal_end) begin
            o_trunc = 1'b1;
          end
        end else begin
          // prefix and its stop bit now, suffix next cycle
          o_advance   = lz + 6'd1;
          long_nxt    = 1'b1;
          long_lz_nxt = lz[4:0];
        end
      end

      if (i_kind == RD_SE) begin
        o_value = code_num[0] ? (code_num >> 1) + 32'd1 : -(code_num >> 1);
      end else begin
        o_value = code_num;
      end
    end
  end

  assign o_long = long_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      long_r    <= 1'b0;
      long_lz_r <= '0;
    end else if (i_flush) begin
      long_r    <= 1'b0;
    end else begin
      long_r    <= long_nxt;
      long_lz_r <= long_lz_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_advance_in_window;
    @(posedge i_clk) disable iff (!i_rst_n) o_advance <= avail;
  endproperty
  assert property (p_advance_in_window);

  property p_done_or_error;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_done && (o_trunc || o_overflow));
  endproperty
  assert property (p_done_or_error);
`endif

endmodule
