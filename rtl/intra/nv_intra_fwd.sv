module nv_intra_fwd
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_clear,
  // rows of 4x4 blocks as they are written into the CTB buffer
  input  logic                    i_wr_en,
  input  logic                    i_wr_small,
  input  comp_e                   i_wr_plane,
  input  logic [5:0]              i_wr_px,
  input  logic [5:0]              i_wr_py,
  input  logic [1:0]              i_wr_row,
  input  logic [3:0][SW-1:0]      i_wr_data,
  // per plane, the last 4x4 block written, this cycle's last row included
  output logic [2:0]              o_done,
  output logic [2:0][5:0]         o_px,
  output logic [2:0][5:0]         o_py,
  output logic [2:0][3:0][SW-1:0] o_column,
  output logic [2:0][3:0][SW-1:0] o_row
);

  typedef logic [SW-1:0] pix_t;

  logic [2:0]             done_r;
  logic [2:0][5:0]        px_r;
  logic [2:0][5:0]        py_r;
  pix_t [2:0][3:0]        column_r;
  pix_t [2:0][3:0]        row_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 3; p++) begin
      if (!i_rst_n || i_clear) begin
        done_r[p] <= 1'b0;
      end else if (i_wr_en && i_wr_small && int'(i_wr_plane) == p) begin
        if (i_wr_row == 2'd0) begin
          done_r[p] <= 1'b0;
        end
        if (i_wr_row == 2'd3) begin
          done_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 3; p++) begin
      if (i_wr_en && i_wr_small && int'(i_wr_plane) == p) begin
        column_r[p][i_wr_row] <= i_wr_data[3];
        if (i_wr_row == 2'd3) begin
          row_r[p] <= i_wr_data;
          px_r[p]  <= i_wr_px;
          py_r[p]  <= i_wr_py;
        end
      end
    end
  end

  // the last row is passed on in the cycle it is written
  always_comb begin
    o_done   = done_r;
    o_px     = px_r;
    o_py     = py_r;
    o_column = column_r;
    o_row    = row_r;
    for (int p = 0; p < 3; p++) begin
      if (i_wr_en && i_wr_small && i_wr_row == 2'd3 && int'(i_wr_plane) == p) begin
        o_done[p]      = 1'b1;
        o_px[p]        = i_wr_px;
        o_py[p]        = i_wr_py;
        o_column[p][3] = i_wr_data[3];
        o_row[p]       = i_wr_data;
      end
    end
  end

`ifndef SYNTHESIS
  logic written_plane_done;

  always_comb begin
    written_plane_done = 1'b0;
    for (int p = 0; p < 3; p++) begin
      if (int'(i_wr_plane) == p) begin
        written_plane_done = done_r[p];
      end
    end
  end

  // rows 1 to 3 of a 4x4 block follow its row 0, which clears the plane's done flag
  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && i_wr_small && i_wr_row != 2'd0 |-> !written_plane_done;
  endproperty
  assert property (p_rows_in_order);
`endif

endmodule
