module nv_hdr_seg
  import nv_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_start,
  input  ctb_addr_t   i_addr_rs,
  input  ctb_addr_t   i_size_ctbs,
  input  logic [4:0]  i_addr_bits,
  input  logic        i_dependent_slices,
  // look-ahead record of the next VCL NAL unit, read and left in place; its offsets are not needed
  input  logic        i_la_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  lookahead_t  i_la,
  /* verilator lint_on UNUSEDSIGNAL */
  // raster to tile scan
  output logic        o_conv_start,
  output ctb_addr_t   o_conv_addr_rs,
  input  ctb_addr_t   i_conv_addr_ts,
  input  logic        i_conv_busy,
  input  logic        i_conv_done,
  output logic        o_done,
  output ctb_addr_t   o_segment_ts,
  output ctb_addr_t   o_end_ts
);

  localparam logic [5:0] NAL_BLA_W_LP = 6'd16;
  localparam logic [5:0] NAL_CRA      = 6'd21;

  typedef enum logic [2:0] {
    G_IDLE,
    G_OWN,
    G_OWN_WAIT,
    G_LA,
    G_LA_PARSE,
    G_LA_ADDR,
    G_NEXT,
    G_NEXT_WAIT
  } seg_state_e;

  seg_state_e   state_r;
  seg_state_e   state_nxt;
  ctb_addr_t    addr_rs_r;
  ctb_addr_t    addr_rs_nxt;
  ctb_addr_t    seg_ts_r;
  ctb_addr_t    seg_ts_nxt;
  ctb_addr_t    end_ts_r;
  ctb_addr_t    end_ts_nxt;
  ctb_addr_t    next_rs_r;
  ctb_addr_t    next_rs_nxt;
  logic [5:0]   la_pos_r;
  logic [5:0]   la_pos_nxt;
  logic [63:0]  la_shifted;
  logic [5:0]   la_lz;

  // the next segment's slice_pic_parameter_set_id code and address
  assign la_shifted = i_la.header_bits << la_pos_r;
  always_comb begin
    la_lz = 6'd63;
    for (int b = 0; b < 12; b++) begin
      if (la_shifted[63 - b] && la_lz == 6'd63) begin
        la_lz = 6'(b);
      end
    end
  end

  always_comb begin
    state_nxt      = state_r;
    addr_rs_nxt    = addr_rs_r;
    seg_ts_nxt     = seg_ts_r;
    end_ts_nxt     = end_ts_r;
    next_rs_nxt    = next_rs_r;
    la_pos_nxt     = la_pos_r;
    o_conv_start   = 1'b0;
    o_conv_addr_rs = addr_rs_r;
    o_done         = 1'b0;

    case (state_r)
      G_IDLE: begin
        if (i_start) begin
          addr_rs_nxt = i_addr_rs;
          state_nxt   = G_OWN;
        end
      end

      // own address in tile scan
      G_OWN: begin
        if (!i_conv_busy) begin
          o_conv_start = 1'b1;
          state_nxt    = G_OWN_WAIT;
        end
      end
      G_OWN_WAIT: begin
        if (i_conv_done) begin
          seg_ts_nxt = i_conv_addr_ts;
          state_nxt  = G_LA;
        end
      end

      // the segment ends where the next one of the picture starts
      G_LA: begin
        if (i_la_valid) begin
          la_pos_nxt = i_la.nal_type >= NAL_BLA_W_LP && i_la.nal_type <= 6'd23 ? 6'd2 : 6'd1;
          if (i_la.job_end || i_la.header_bits[63] ||
              !(i_la.nal_type <= 6'd9 || (i_la.nal_type >= NAL_BLA_W_LP && i_la.nal_type <= NAL_CRA))) begin
            end_ts_nxt = i_size_ctbs;
            o_done     = 1'b1;
            state_nxt  = G_IDLE;
          end else begin
            state_nxt = G_LA_PARSE;
          end
        end
      end
      G_LA_PARSE: begin
        if (la_lz > 6'd5) begin
          end_ts_nxt = i_size_ctbs;
          o_done     = 1'b1;
          state_nxt  = G_IDLE;
        end else begin
          la_pos_nxt = la_pos_r + {la_lz[4:0], 1'b1} + (i_dependent_slices ? 6'd1 : 6'd0);
          state_nxt  = G_LA_ADDR;
        end
      end
      G_LA_ADDR: begin
        next_rs_nxt = i_addr_bits == '0 ? '0 : 16'(la_shifted[63:48] >> (5'd16 - i_addr_bits));
        state_nxt   = G_NEXT;
      end
      G_NEXT: begin
        o_conv_addr_rs = next_rs_r;
        if (next_rs_r >= i_size_ctbs) begin
          end_ts_nxt = i_size_ctbs;
          o_done     = 1'b1;
          state_nxt  = G_IDLE;
        end else if (!i_conv_busy) begin
          o_conv_start = 1'b1;
          state_nxt    = G_NEXT_WAIT;
        end
      end
      G_NEXT_WAIT: begin
        if (i_conv_done) begin
          end_ts_nxt = i_conv_addr_ts > seg_ts_r ? i_conv_addr_ts : i_size_ctbs;
          o_done     = 1'b1;
          state_nxt  = G_IDLE;
        end
      end

      default: begin
        state_nxt = G_IDLE;
      end
    endcase
  end

  assign o_segment_ts = seg_ts_r;
  assign o_end_ts     = end_ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= G_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_rs_r <= addr_rs_nxt;
    seg_ts_r  <= seg_ts_nxt;
    end_ts_r  <= end_ts_nxt;
    next_rs_r <= next_rs_nxt;
    la_pos_r  <= la_pos_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == G_IDLE;
  endproperty
  assert property (p_start_idle);

  // the segment never ends at or before its own start, and never past the picture
  property p_end_after_start;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |=> (o_end_ts > o_segment_ts && o_end_ts <= i_size_ctbs);
  endproperty
  assert property (p_end_after_start);
`endif

endmodule
