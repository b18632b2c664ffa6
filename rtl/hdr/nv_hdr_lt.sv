module nv_hdr_lt
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_clear,
  input  logic                     i_start,
  input  logic                     i_abort,
  input  logic [5:0]               i_num_lt_sps,
  input  logic [4:0]               i_log2_max_poc_lsb,
  input  logic [4:0]               i_num_neg,
  input  logic [4:0]               i_num_pos,
  input  logic [3:0]               i_max_dec_minus1,
  input  poc_t                     i_poc,
  input  poc_t                     i_lsb_mask,
  output logic                     o_done,
  output logic                     o_fail,
  output logic [7:0]               o_fail_detail,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value,
  // long-term entries of the active SPS
  output logic                     o_ram_en,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  input  word_t                    i_ram_rdata,
  // long-term pictures of the slice: entries 0 to total - 1
  output logic [4:0]               o_total,
  output poc_t [15:0]              o_poc,
  output logic [15:0]              o_used,
  output logic [15:0]              o_msb
);

  typedef enum logic [3:0] {
    L_IDLE,
    L_NUM_SPS,
    L_NUM_PICS,
    L_IDX,
    L_READ,
    L_LSB,
    L_USED,
    L_MSB_FLAG,
    L_MSB,
    L_NEXT
  } lt_state_e;

  lt_state_e    state_r;
  lt_state_e    state_nxt;
  logic [3:0]   sps_count_r;
  logic [3:0]   sps_count_nxt;
  logic [4:0]   total_r;
  logic [4:0]   total_nxt;
  logic [3:0]   index_r;
  logic [3:0]   index_nxt;
  poc_t [15:0]  poc_r;
  poc_t [15:0]  poc_nxt;
  logic [15:0]  used_r;
  logic [15:0]  used_nxt;
  logic [15:0]  msb_r;
  logic [15:0]  msb_nxt;
  poc_t         cycle_r;
  poc_t         cycle_nxt;
  logic [31:0]  msb_cycle_r;
  logic [31:0]  msb_cycle_nxt;
  logic [31:0]  msb_cycle_max;
  logic [2:0]   word_slot_r;
  logic [2:0]   word_slot_nxt;
  logic [5:0]   idx_bits;
  logic         fail;

  // 7.4.7.1 bounds delta_poc_msb_cycle_lt by 2^(32 - log2_max_pic_order_cnt_lsb_minus4 - 4)
  assign msb_cycle_max = 32'd1 << (6'd32 - 6'(i_log2_max_poc_lsb));

  // bits of lt_idx_sps
  always_comb begin
    idx_bits = '0;
    for (int b = 0; b < 6; b++) begin
      if (i_num_lt_sps > (6'd1 << b)) begin
        idx_bits = 6'(b + 1);
      end
    end
  end

  always_comb begin
    state_nxt     = state_r;
    sps_count_nxt = sps_count_r;
    total_nxt     = total_r;
    index_nxt     = index_r;
    poc_nxt       = poc_r;
    used_nxt      = used_r;
    msb_nxt       = msb_r;
    cycle_nxt     = cycle_r;
    msb_cycle_nxt = msb_cycle_r;
    word_slot_nxt = word_slot_r;
    fail          = 1'b0;
    o_done        = 1'b0;
    o_rd_valid    = 1'b0;
    o_rd_kind     = RD_U;
    o_rd_width    = 6'd1;
    o_ram_en      = 1'b0;
    o_ram_addr    = PS_RAM_AW'(PS_RAM_SPS + SPS_W_LT);

    if (i_clear) begin
      total_nxt     = '0;
      sps_count_nxt = '0;
      used_nxt      = '0;
    end

    case (state_r)
      L_IDLE: begin
        if (i_start) begin
          cycle_nxt = '0;
          index_nxt = '0;
          state_nxt = i_num_lt_sps != '0 ? L_NUM_SPS : L_NUM_PICS;
        end
      end

      L_NUM_SPS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail             = i_rd_value > 32'(i_num_lt_sps) || i_rd_value > 32'd16;
          sps_count_nxt = i_rd_value[3:0];
          state_nxt     = L_NUM_PICS;
        end
      end
      L_NUM_PICS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          // the whole RPS within sps_max_dec_pic_buffering_minus1
          if (i_rd_value + 32'(sps_count_r) + 32'(i_num_neg) + 32'(i_num_pos) > 32'(i_max_dec_minus1)) begin
            fail = 1'b1;
          end else begin
            total_nxt = 5'(i_rd_value) + 5'(sps_count_r);
            if (i_rd_value + 32'(sps_count_r) == '0) begin
              o_done    = 1'b1;
              state_nxt = L_IDLE;
            end else begin
              state_nxt = sps_count_r != '0 ? L_IDX : L_LSB;
            end
          end
        end
      end
      L_IDX: begin
        o_rd_valid = idx_bits != '0;
        o_rd_width = idx_bits;
        if (i_rd_done || idx_bits == '0) begin
          if (idx_bits != '0 && i_rd_value >= 32'(i_num_lt_sps)) begin
            fail = 1'b1;
          end else begin
            o_ram_en      = 1'b1;
            o_ram_addr    = PS_RAM_AW'(PS_RAM_SPS + SPS_W_LT) + PS_RAM_AW'(idx_bits == '0 ? 2'd0 : i_rd_value[4:3]);
            word_slot_nxt = idx_bits == '0 ? '0 : 3'(i_rd_value[2:0]);
            state_nxt     = L_READ;
          end
        end
      end
      L_READ: begin
        poc_nxt[index_r]  = 32'(i_ram_rdata[32*word_slot_r +: 16]);
        used_nxt[index_r] = i_ram_rdata[32*word_slot_r + 16];
        state_nxt         = L_MSB_FLAG;
      end
      L_LSB: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'(i_log2_max_poc_lsb);
        if (i_rd_done) begin
          poc_nxt[index_r] = i_rd_value;
          state_nxt        = L_USED;
        end
      end
      L_USED: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          used_nxt[index_r] = i_rd_value[0];
          state_nxt         = L_MSB_FLAG;
        end
      end
      L_MSB_FLAG: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          msb_nxt[index_r] = i_rd_value[0];
          if (index_r == '0 || 5'(index_r) == 5'(sps_count_r)) begin
            cycle_nxt = '0;
          end
          state_nxt = i_rd_value[0] ? L_MSB : L_NEXT;
        end
      end
      L_MSB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          cycle_nxt     = cycle_r + i_rd_value;
          msb_cycle_nxt = i_rd_value;
          state_nxt     = L_NEXT;
        end
      end
      // the full POC is formed from the registered cycle count, and delta_poc_msb_cycle_lt checked, off the
      // reader's path
      L_NEXT: begin
        fail = msb_r[index_r] && msb_cycle_r > msb_cycle_max;
        if (msb_r[index_r]) begin
          poc_nxt[index_r] = i_poc - (cycle_r << i_log2_max_poc_lsb) - (i_poc & i_lsb_mask) + poc_r[index_r];
        end
        index_nxt = index_r + 4'd1;
        if (5'(index_r) + 5'd1 == total_r) begin
          o_done    = !fail;
          state_nxt = L_IDLE;
        end else begin
          state_nxt = 5'(index_r) + 5'd1 < 5'(sps_count_r) ? L_IDX : L_LSB;
        end
      end

      default: begin
        state_nxt = L_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = L_IDLE;
    end
  end

  assign o_fail        = fail && state_r != L_IDLE;
  assign o_fail_detail = 8'd32 + 8'(state_r);
  assign o_total       = total_r;
  assign o_poc         = poc_r;
  assign o_used        = used_r;
  assign o_msb         = msb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= L_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sps_count_r <= sps_count_nxt;
    total_r     <= total_nxt;
    index_r     <= index_nxt;
    poc_r       <= poc_nxt;
    used_r      <= used_nxt;
    msb_r       <= msb_nxt;
    cycle_r     <= cycle_nxt;
    msb_cycle_r <= msb_cycle_nxt;
    word_slot_r <= word_slot_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == L_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_entries_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == L_NEXT |-> total_r <= 5'd16 && 5'(index_r) < total_r;
  endproperty
  assert property (p_entries_bounded);
`endif

endmodule
