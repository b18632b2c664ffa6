module tb_nv_param_shadow;
  import nv_pkg::*;

  localparam int unsigned PIC_W       = $bits(pic_param_t);
  localparam int unsigned SLICE_W     = $bits(slice_param_t);
  localparam int unsigned PIC_BEATS   = (PIC_W + PARAM_W - 1) / PARAM_W;
  localparam int unsigned SLICE_BEATS = (SLICE_W + PARAM_W - 1) / PARAM_W;
  localparam int unsigned WRITES      = 4000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  int     errors = 0;
  int     checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) begin
      $error("watchdog: %0d writes checked", checked);
      $display("TEST FAILED");
      $finish;
    end
  end

  logic                   pic_wr;
  logic                   slice_wr;
  logic [PARAM_IDX_W-1:0] index;
  logic [PARAM_W-1:0]     word;
  logic [PIC_W-1:0]       pic;
  logic [SLICE_W-1:0]     slice;

  nv_param_shadow #(
    .RECORD_W(PIC_W)
  ) u_pic (
    .i_clk(clk),
    .i_wr(pic_wr),
    .i_index(index),
    .i_word(word),
    .o_record(pic)
  );

  nv_param_shadow #(
    .RECORD_W(SLICE_W)
  ) u_slice (
    .i_clk(clk),
    .i_wr(slice_wr),
    .i_index(index),
    .i_word(word),
    .o_record(slice)
  );

  // reference records: beat i is bits [64 i +: 64] of the record, the part past its top is dropped, and so is a
  // beat whose index lies past the record
  logic [PIC_BEATS*PARAM_W-1:0]   pic_model;
  logic [SLICE_BEATS*PARAM_W-1:0] slice_model;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $error("%s", msg);
    end
  endfunction

  initial begin
    pic_wr   = 1'b0;
    slice_wr = 1'b0;
    index    = '0;
    word     = '0;

    // every beat of both records once, so that the models hold no unknown bits
    for (int b = 0; b < PIC_BEATS; b++) begin
      @(negedge clk);
      pic_wr = 1'b1;
      index  = PARAM_IDX_W'(b);
      word   = {$urandom(), $urandom()};
      pic_model[PARAM_W * b +: PARAM_W] = word;
    end
    for (int b = 0; b < SLICE_BEATS; b++) begin
      @(negedge clk);
      pic_wr   = 1'b0;
      slice_wr = 1'b1;
      index    = PARAM_IDX_W'(b);
      word     = {$urandom(), $urandom()};
      slice_model[PARAM_W * b +: PARAM_W] = word;
    end

    // random beats in any order, indices past either record among them, with idle cycles between
    for (int n = 0; n < WRITES; n++) begin
      @(negedge clk);
      pic_wr   = $urandom_range(2) == 0;
      slice_wr = !pic_wr && $urandom_range(2) == 0;
      index    = PARAM_IDX_W'($urandom_range(PIC_BEATS + 3));
      word     = {$urandom(), $urandom()};
      if (pic_wr && int'(index) < PIC_BEATS) begin
        pic_model[PARAM_W * index +: PARAM_W] = word;
      end
      if (slice_wr && int'(index) < SLICE_BEATS) begin
        slice_model[PARAM_W * index +: PARAM_W] = word;
      end
      @(posedge clk);
      #0.5;
      checked++;
      if (pic !== pic_model[PIC_W-1:0]) begin
        fail($sformatf("write %0d: picture record differs from the beats written", n));
      end
      if (slice !== slice_model[SLICE_W-1:0]) begin
        fail($sformatf("write %0d: slice record differs from the beats written", n));
      end
    end

    $display("%0d writes checked, %0d picture beats, %0d slice beats", checked, PIC_BEATS, SLICE_BEATS);
    if (errors == 0 && checked == WRITES) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
