module nv_hdr_pwt
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_start,
  input  logic                i_abort,
  input  logic                i_b_slice,
  input  logic [4:0]          i_num_l0,
  input  logic [4:0]          i_num_l1,
  output logic                o_done,
  output logic                o_fail,
  output logic [7:0]          o_fail_detail,
  output logic [2:0]          o_luma_denom,
  output logic [2:0]          o_chroma_denom,
  // field reader
  output logic                o_rd_valid,
  output rd_kind_e            o_rd_kind,
  output logic [5:0]          o_rd_width,
  input  logic                i_rd_done,
  input  logic [31:0]         i_rd_value,
  // weights of list 0 then list 1, one reference index at a time
  output logic                o_weight_we,
  output logic [4:0]          o_weight_index,
  output weight_t             o_weight
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_LUMA_DENOM,
    W_CHROMA_DENOM,
    W_LUMA_FLAGS,
    W_CHROMA_FLAGS,
    W_ENTRY,
    W_DL,
    W_OL,
    W_DC,
    W_OC,
    W_STORE
  } pwt_state_e;

  pwt_state_e          state_r;
  pwt_state_e          state_nxt;
  logic                b_slice_r;
  logic                b_slice_nxt;
  logic [4:0]          num_l0_r;
  logic [4:0]          num_l0_nxt;
  logic [4:0]          num_l1_r;
  logic [4:0]          num_l1_nxt;
  logic [2:0]          luma_denom_r;
  logic [2:0]          luma_denom_nxt;
  logic [2:0]          chroma_denom_r;
  logic [2:0]          chroma_denom_nxt;
  logic                list_sel_r;
  logic                list_sel_nxt;
  logic [8:0]          loop_r;
  logic [8:0]          loop_nxt;
  logic [15:0]         luma_flags_r;
  logic [15:0]         luma_flags_nxt;
  logic [15:0]         chroma_flags_r;
  logic [15:0]         chroma_flags_nxt;
  logic                comp_r;
  logic                comp_nxt;
  weight_t             weight_r;
  weight_t             weight_nxt;
  logic                fail;
  logic signed [8:0]   chroma_weight;
  logic signed [12:0]  chroma_offset;
  logic signed [12:0]  chroma_sum;
  logic signed [11:0]  chroma_clipped;

  // explicit chroma weight and offset of the current component, 7-56
  assign chroma_weight  = 9'((32'sd1 <<< chroma_denom_r) + $signed(i_rd_value));
  assign chroma_offset  = 13'(32'sd128 - ((32'sd128 * 32'($signed(comp_r ? weight_r.cr_weight : weight_r.cb_weight)))
                                          >>> chroma_denom_r));
  assign chroma_sum     = chroma_offset + $signed(i_rd_value[12:0]);
  assign chroma_clipped = chroma_sum < -13'sd128 ? -12'sd128 : chroma_sum > 13'sd127 ? 12'sd127 : 12'(chroma_sum);

  always_comb begin
    state_nxt        = state_r;
    b_slice_nxt      = b_slice_r;
    num_l0_nxt       = num_l0_r;
    num_l1_nxt       = num_l1_r;
    luma_denom_nxt   = luma_denom_r;
    chroma_denom_nxt = chroma_denom_r;
    list_sel_nxt     = list_sel_r;
    loop_nxt         = loop_r;
    luma_flags_nxt   = luma_flags_r;
    chroma_flags_nxt = chroma_flags_r;
    comp_nxt         = comp_r;
    weight_nxt       = weight_r;
    fail             = 1'b0;
    o_done           = 1'b0;
    o_weight_we      = 1'b0;
    o_rd_valid       = 1'b0;
    o_rd_kind        = RD_U;
    o_rd_width       = 6'd1;

    case (state_r)
      W_IDLE: begin
        if (i_start) begin
          b_slice_nxt  = i_b_slice;
          num_l0_nxt   = i_num_l0;
          num_l1_nxt   = i_num_l1;
          list_sel_nxt = 1'b0;
          loop_nxt     = '0;
          state_nxt    = W_LUMA_DENOM;
        end
      end

      W_LUMA_DENOM: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail              = i_rd_value > 32'd7;
          luma_denom_nxt = i_rd_value[2:0];
          state_nxt         = W_CHROMA_DENOM;
        end
      end
      W_CHROMA_DENOM: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail = $signed(i_rd_value) + $signed({29'd0, luma_denom_r}) > 32'sd7 ||
                 $signed(i_rd_value) + $signed({29'd0, luma_denom_r}) < 32'sd0;
          chroma_denom_nxt = 3'(i_rd_value + 32'(luma_denom_r));
          state_nxt           = W_LUMA_FLAGS;
        end
      end
      // luma_weight_l0_flag[i] of every entry, then the chroma flags, one flag a read
      W_LUMA_FLAGS, W_CHROMA_FLAGS: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          if (state_r == W_LUMA_FLAGS) begin
            luma_flags_nxt[4'd15 - loop_r[3:0]] = i_rd_value[0];
          end else begin
            chroma_flags_nxt[4'd15 - loop_r[3:0]] = i_rd_value[0];
          end
          loop_nxt = loop_r + 9'd1;
          if (loop_r + 9'd1 == 9'(list_sel_r ? num_l1_r : num_l0_r)) begin
            loop_nxt  = '0;
            state_nxt = state_r == W_LUMA_FLAGS ? W_CHROMA_FLAGS : W_ENTRY;
          end
        end
      end
      // flags are MSB first: entry i at bit 15-i
      W_ENTRY: begin
        weight_nxt             = '0;
        weight_nxt.luma_weight = 9'(32'd1 << luma_denom_r);
        weight_nxt.cb_weight   = 9'(32'd1 << chroma_denom_r);
        weight_nxt.cr_weight   = 9'(32'd1 << chroma_denom_r);
        comp_nxt        = 1'b0;
        state_nxt = luma_flags_r[15] ? W_DL : chroma_flags_r[15] ? W_DC : W_STORE;
      end
      W_DL: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail               = $signed(i_rd_value) < -32'sd128 || $signed(i_rd_value) > 32'sd127;
          weight_nxt.luma_weight = 9'((32'sd1 <<< luma_denom_r) + $signed(i_rd_value));
          state_nxt          = W_OL;
        end
      end
      W_OL: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail               = $signed(i_rd_value) < -32'sd128 || $signed(i_rd_value) > 32'sd127;
          weight_nxt.luma_offset = 11'(i_rd_value);
          state_nxt          = chroma_flags_r[15] ? W_DC : W_STORE;
        end
      end
      W_DC: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail = $signed(i_rd_value) < -32'sd128 || $signed(i_rd_value) > 32'sd127;
          if (comp_r) begin
            weight_nxt.cr_weight = chroma_weight;
          end else begin
            weight_nxt.cb_weight = chroma_weight;
          end
          state_nxt = W_OC;
        end
      end
      W_OC: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail = $signed(i_rd_value) < -32'sd512 || $signed(i_rd_value) > 32'sd511;
          if (comp_r) begin
            weight_nxt.cr_offset = chroma_clipped;
            state_nxt = W_STORE;
          end else begin
            weight_nxt.cb_offset = chroma_clipped;
            comp_nxt = 1'b1;
            state_nxt   = W_DC;
          end
        end
      end
      W_STORE: begin
        o_weight_we         = 1'b1;
        luma_flags_nxt   = {luma_flags_r[14:0], 1'b0};
        chroma_flags_nxt = {chroma_flags_r[14:0], 1'b0};
        loop_nxt            = loop_r + 9'd1;
        state_nxt           = W_ENTRY;
        if (loop_r + 9'd1 == 9'(list_sel_r ? num_l1_r : num_l0_r)) begin
          loop_nxt = '0;
          if (!list_sel_r && b_slice_r) begin
            list_sel_nxt = 1'b1;
            state_nxt    = W_LUMA_FLAGS;
          end else begin
            o_done    = 1'b1;
            state_nxt = W_IDLE;
          end
        end
      end

      default: begin
        state_nxt = W_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = W_IDLE;
    end
  end

  assign o_fail         = fail && state_r != W_IDLE;
  assign o_fail_detail  = 8'd48 + 8'(state_r);
  assign o_luma_denom   = luma_denom_r;
  assign o_chroma_denom = chroma_denom_r;
  assign o_weight_index = {list_sel_r, loop_r[3:0]};
  assign o_weight       = weight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    b_slice_r      <= b_slice_nxt;
    num_l0_r       <= num_l0_nxt;
    num_l1_r       <= num_l1_nxt;
    luma_denom_r   <= luma_denom_nxt;
    chroma_denom_r <= chroma_denom_nxt;
    list_sel_r     <= list_sel_nxt;
    loop_r         <= loop_nxt;
    luma_flags_r   <= luma_flags_nxt;
    chroma_flags_r <= chroma_flags_nxt;
    comp_r         <= comp_nxt;
    weight_r       <= weight_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == W_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_index_in_list;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_weight_we |-> loop_r < 9'(list_sel_r ? num_l1_r : num_l0_r);
  endproperty
  assert property (p_index_in_list);
`endif

endmodule
