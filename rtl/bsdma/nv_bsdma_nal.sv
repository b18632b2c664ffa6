module nv_bsdma_nal (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_lanes_valid,
    input  nv_bsdma_pkg::lanes_t         i_lanes,
    output logic                   [2:0] o_take_bytes,
    output logic                         o_take_marker,
    output logic                         o_rec_valid,
    input  logic                         i_rec_ready,
    output nv_bsdma_pkg::nal_rec_t       o_rec
);

  import nv_pkg::*;
  import nv_bsdma_pkg::*;

  typedef enum logic {
    M_SEARCH,
    M_NAL
  } mode_e;

  mode_e                   mode_r;
  mode_e                   mode_nxt;
  logic     [         1:0] zeros_r;
  logic     [         1:0] zeros_nxt;
  logic                    epb_pending_r;
  logic                    epb_pending_nxt;
  logic     [OFFSET_W-1:0] offset_r;
  logic     [OFFSET_W-1:0] offset_nxt;
  logic     [OFFSET_W-1:0] offset_step     [LANES+1];

  logic                    rec_valid_r;
  nal_rec_t                rec_r;
  nal_rec_t                rec_nxt;
  logic                    advance;
  logic                    emit;
  logic     [         2:0] take;
  logic                    take_marker;

  assign advance = i_lanes_valid && (!rec_valid_r || i_rec_ready);

  // the offset after each possible number of bytes taken, so the late take only selects
  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      offset_step[k] = offset_r + OFFSET_W'(k);
    end
  end

  // bytes are examined in order and the group stops after a start code or a NAL unit's end,
  // so every record holds bytes of one NAL unit only
  always_comb begin
    logic       stop;
    logic [7:0] value;

    value           = '0;
    mode_nxt        = mode_r;
    zeros_nxt       = zeros_r;
    epb_pending_nxt = epb_pending_r;
    offset_nxt      = offset_r;
    rec_nxt         = '0;
    rec_nxt.job     = i_lanes.job;
    take            = '0;
    take_marker     = 1'b0;
    emit            = 1'b0;
    stop            = 1'b0;

    if (i_lanes.marker) begin
      emit = 1'b1;
      if (mode_r == M_NAL) begin
        rec_nxt.close         = 1'b1;
        rec_nxt.pending_zeros = zeros_r;
        mode_nxt              = M_SEARCH;
        zeros_nxt             = '0;
      end else begin
        rec_nxt.job_end = 1'b1;
        take_marker     = 1'b1;
        zeros_nxt       = '0;
        epb_pending_nxt = 1'b0;
        offset_nxt      = '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        value = i_lanes.bytes[8*lane+:8];
        if (!stop && 3'(lane) < i_lanes.count) begin
          take = 3'(lane + 1);
          if (mode_nxt == M_SEARCH) begin
            if (value == 8'h00) begin
              zeros_nxt = zeros_nxt == 2'd2 ? 2'd2 : zeros_nxt + 1'b1;
            end else if (value == 8'h01 && zeros_nxt == 2'd2) begin
              rec_nxt.open       = 1'b1;
              rec_nxt.nal_offset = offset_step[lane+1];
              mode_nxt           = M_NAL;
              zeros_nxt          = '0;
              epb_pending_nxt    = 1'b0;
              stop               = 1'b1;
            end else begin
              zeros_nxt = '0;
            end
          end else if (zeros_nxt == 2'd2 && value == 8'h00) begin
            // a third zero ends the NAL unit, and the zeros are trailing bytes of the byte stream
            rec_nxt.close         = 1'b1;
            rec_nxt.pending_zeros = 2'd2;
            mode_nxt              = M_SEARCH;
            stop                  = 1'b1;
          end else if (zeros_nxt == 2'd2 && value == 8'h01) begin
            rec_nxt.close         = 1'b1;
            rec_nxt.pending_zeros = 2'd2;
            rec_nxt.open          = 1'b1;
            rec_nxt.nal_offset    = offset_step[lane+1];
            zeros_nxt             = '0;
            epb_pending_nxt       = 1'b0;
            stop                  = 1'b1;
          end else if (zeros_nxt == 2'd2 && value == 8'h03) begin
            epb_pending_nxt = 1'b1;
            zeros_nxt       = '0;
          end else begin
            rec_nxt.bytes[8*rec_nxt.count+:8] = value;
            rec_nxt.epb[2'(rec_nxt.count)]    = epb_pending_nxt;
            rec_nxt.count                     = rec_nxt.count + 1'b1;
            epb_pending_nxt                   = 1'b0;
            zeros_nxt                         = value == 8'h00 ? zeros_nxt + 1'b1 : '0;
          end
        end
      end
      if (!rec_nxt.close) begin
        rec_nxt.pending_zeros = mode_nxt == M_NAL ? zeros_nxt : '0;
      end
      offset_nxt = offset_step[take];
      emit       = take != '0;
    end
  end

  assign o_take_bytes  = advance ? take : '0;
  assign o_take_marker = advance && take_marker;
  assign o_rec_valid   = rec_valid_r;
  assign o_rec         = rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r        <= M_SEARCH;
      zeros_r       <= '0;
      epb_pending_r <= 1'b0;
      offset_r      <= '0;
      rec_valid_r   <= 1'b0;
    end else begin
      if (advance) begin
        mode_r        <= mode_nxt;
        zeros_r       <= zeros_nxt;
        epb_pending_r <= epb_pending_nxt;
        offset_r      <= offset_nxt;
        rec_valid_r   <= emit;
      end else if (i_rec_ready) begin
        rec_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec_r <= rec_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_rec_hold;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
        o_rec
    );
  endproperty
  assert property (p_rec_hold);

  property p_zero_run;
    @(posedge i_clk) disable iff (!i_rst_n) zeros_r <= 2'd2;
  endproperty
  assert property (p_zero_run);

  property p_one_boundary;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> !(o_rec.job_end && (o_rec.open || o_rec.close || o_rec.count != '0));
  endproperty
  assert property (p_one_boundary);
`endif

endmodule
