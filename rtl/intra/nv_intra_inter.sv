module nv_intra_inter
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  // the sequencer is copying an inter CU
  input  logic                         i_active,
  input  logic                         i_pu_valid,
  input  logic                         i_sample_valid,
  input  logic                         i_abort,
  input  ipred_pu_t                    i_pu,
  input  logic [SAMPLE_PAYLOAD_W-1:0]  i_payload,
  output logic                         o_pu_open,
  output logic                         o_cu_last,
  // sample rows into the current CTB buffer
  output logic                         o_wr_en,
  output comp_e                        o_wr_plane,
  output logic [5:0]                   o_wr_x,
  output logic [5:0]                   o_wr_y,
  output logic                         o_wr_pair,
  output logic [3:0]                   o_wr_len,
  output logic [7:0][SW-1:0]           o_wr_data
);

  typedef logic [SW-1:0] pix_t;

  ipred_pu_t   pu_r;
  logic        pu_open_r;
  logic        luma_r;
  logic [5:0]  row_r;
  logic [2:0]  seg_r;
  logic [5:0]  rows;
  logic [2:0]  seg_max;
  logic [6:0]  luma_left;
  logic [6:0]  chroma_left;

  assign o_wr_en   = i_active && i_sample_valid && pu_open_r;
  assign rows      = luma_r ? 6'(pu_r.h - 7'd1) : 6'((pu_r.h >> 1) - 7'd1);
  assign seg_max   = 3'((pu_r.w - 7'd1) >> 3);
  assign o_pu_open = pu_open_r;
  assign o_cu_last = !luma_r && row_r == rows && seg_r == seg_max && pu_r.last_in_cu;

  // samples left in the row from this beat on
  // a 12-wide AMP part ends inside its second beat, and a full-length write there would wrap into the CTB's
  // left columns
  assign luma_left   = pu_r.w - {1'b0, seg_r, 3'b000};
  assign chroma_left = (pu_r.w >> 1) - {2'b00, seg_r, 2'b00};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pu_open_r <= 1'b0;
    end else if (i_active) begin
      if (i_pu_valid && !pu_open_r && !i_abort) begin
        pu_open_r <= 1'b1;
        luma_r    <= 1'b1;
        row_r     <= '0;
        seg_r     <= '0;
      end else if (o_wr_en) begin
        if (seg_r == seg_max) begin
          seg_r <= '0;
          if (row_r == rows) begin
            row_r <= '0;
            if (luma_r) begin
              luma_r <= 1'b0;
            end else begin
              pu_open_r <= 1'b0;
            end
          end else begin
            row_r <= row_r + 1'b1;
          end
        end else begin
          seg_r <= seg_r + 1'b1;
        end
      end
    end else begin
      pu_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active && i_pu_valid && !pu_open_r) begin
      pu_r <= i_pu;
    end
  end

  always_comb begin
    o_wr_data = '0;
    if (luma_r) begin
      o_wr_plane = COMP_Y;
      o_wr_pair  = 1'b0;
      o_wr_x     = pu_r.x + {seg_r, 3'b000};
      o_wr_y     = pu_r.y + row_r;
      o_wr_len   = luma_left < 7'd8 ? 4'(luma_left) : 4'd8;
      for (int i = 0; i < 8; i++) begin
        o_wr_data[i] = pix_t'(i_payload[SAMPLE_W*i +: SAMPLE_W]);
      end
    end else begin
      // NV12 order in the beat: Cb in the even samples, Cr in the odd ones
      o_wr_plane = COMP_CB;
      o_wr_pair  = 1'b1;
      o_wr_x     = (pu_r.x >> 1) + {1'b0, seg_r, 2'b00};
      o_wr_y     = (pu_r.y >> 1) + row_r;
      o_wr_len   = chroma_left < 7'd4 ? 4'(chroma_left) : 4'd4;
      for (int i = 0; i < 4; i++) begin
        o_wr_data[i]     = pix_t'(i_payload[SAMPLE_W*(2*i) +: SAMPLE_W]);
        o_wr_data[i + 4] = pix_t'(i_payload[SAMPLE_W*(2*i+1) +: SAMPLE_W]);
      end
    end
  end

`ifndef SYNTHESIS
  property p_pu_inside_ctb;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_active && i_pu_valid && !pu_open_r)
        |-> (int'(i_pu.x) + int'(i_pu.w) <= 64 && int'(i_pu.y) + int'(i_pu.h) <= 64 && i_pu.w >= 7'd4);
  endproperty
  assert property (p_pu_inside_ctb);

  property p_sample_in_open_pu;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> pu_open_r && o_wr_len != '0;
  endproperty
  assert property (p_sample_in_open_pu);
`endif

endmodule
