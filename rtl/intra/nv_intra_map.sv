module nv_intra_map
  import nv_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_clear,
  // a CU taken from the pred stream, in 4x4 units
  input  logic              i_cu_take,
  input  pred_mode_e        i_cu_mode,
  input  logic [3:0]        i_cu_x,
  input  logic [3:0]        i_cu_y,
  input  logic [2:0]        i_cu_log2,
  // an inter CU copied into the buffer
  input  logic              i_inter_done,
  input  logic [3:0]        i_inter_x,
  input  logic [3:0]        i_inter_y,
  input  logic [2:0]        i_inter_log2,
  // a luma intra block written, in luma samples
  input  logic              i_block_done,
  input  logic [5:0]        i_block_x,
  input  logic [5:0]        i_block_y,
  input  logic [2:0]        i_block_log2,
  output logic [15:0][15:0] o_decoded,
  output logic [15:0][15:0] o_intra
);

  logic [15:0][15:0] decoded_r;
  logic [15:0][15:0] intra_r;
  logic              cu_intra;

  assign o_decoded = decoded_r;
  assign o_intra   = intra_r;
  assign cu_intra  = i_cu_mode == PRED_INTRA || i_cu_mode == PRED_PCM;

  function automatic logic [15:0][15:0] region_mask(input logic [3:0] unit_x, input logic [3:0] unit_y,
                                                    input logic [2:0] log2);
    logic [15:0][15:0] mask;
    int units;
    units = 1 << (int'(log2) - 2);
    mask  = '0;
    for (int row = 0; row < 16; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (row >= int'(unit_y) && row < int'(unit_y) + units && column >= int'(unit_x) && column < int'(unit_x) + units) begin
          mask[row][column] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  logic [15:0][15:0] pcm_mark;
  logic [15:0][15:0] inter_mark;
  logic [15:0][15:0] block_mark;

  assign pcm_mark   = i_cu_take && i_cu_mode == PRED_PCM ? region_mask(i_cu_x, i_cu_y, i_cu_log2) : '0;
  assign inter_mark = i_inter_done ? region_mask(i_inter_x, i_inter_y, i_inter_log2) : '0;
  assign block_mark = i_block_done ? region_mask(i_block_x[5:2], i_block_y[5:2], i_block_log2) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoded_r <= '0;
      intra_r   <= '0;
    end else begin
      if (i_clear) begin
        decoded_r <= '0;
        intra_r   <= '0;
      end
      if (i_cu_take && cu_intra) begin
        intra_r <= intra_r | region_mask(i_cu_x, i_cu_y, i_cu_log2);
      end
      if (i_cu_take && !cu_intra) begin
        intra_r <= intra_r & ~region_mask(i_cu_x, i_cu_y, i_cu_log2);
      end
      // a PCM CU can be taken in the cycle in which an intra block is written, so the marks are merged
      if (!i_clear) begin
        decoded_r <= decoded_r | pcm_mark | inter_mark | block_mark;
      end
    end
  end

`ifndef SYNTHESIS
  property p_one_cu_event;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_clear && (i_cu_take || i_inter_done || i_block_done));
  endproperty
  assert property (p_one_cu_event);

  property p_block_inside_ctb;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_block_done |-> (int'(i_block_x) + (1 << int'(i_block_log2)) <= 64 && int'(i_block_y) + (1 << int'(i_block_log2)) <= 64);
  endproperty
  assert property (p_block_inside_ctb);
`endif

endmodule
