// picture numbers taken and released, from the K_PIC records of the mv stream
module tb_pic_number_check #(
  parameter int unsigned MAX_GAP = 1
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             mv_valid,
  input logic             mv_ready,
  input nv_pkg::mv_rec_t  mv
);
  import nv_pkg::*;

  logic [PIC_PARAM_BEATS*PARAM_W-1:0] bits;
  int  owner[int];
  int  released_at[int];
  int  pictures;
  int  reuses;
  int  cross_stream;
  int  close_cross_stream;

  initial begin
    pictures           = 0;
    reuses             = 0;
    cross_stream       = 0;
    close_cross_stream = 0;
    bits               = '0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && mv_valid && mv_ready && mv.kind == K_PIC) begin
      param_beat_t beat;
      beat = param_beat_t'(mv.payload[$bits(param_beat_t)-1:0]);
      bits[PARAM_W*beat.index +: PARAM_W] = beat.word;
      if (int'(beat.index) == PIC_PARAM_BEATS - 1) begin
        pic_param_t pic;
        int id;
        string text;
        pic = pic_param_t'(bits[$bits(pic_param_t)-1:0]);
        id  = int'(pic.pic_id);

        // releases carried by this record
        text = "";
        for (int i = 0; i < DPB_SIZE; i++) begin
          if (pic.release_valid[i]) begin
            released_at[int'(pic.release_id[i])] = pictures;
            text = $sformatf("%s %0d", text, pic.release_id[i]);
          end
        end
        $display("picture start %0d: stream %0d POC %0d number %0d, releases%s", pictures, pic.stream, $signed(pic.poc),
                 id, text == "" ? " none" : text);

        // the number this picture took
        if (owner.exists(id)) begin
          reuses++;
          if (owner[id] != int'(pic.stream)) begin
            cross_stream++;
            if (released_at.exists(id) && pictures - released_at[id] <= MAX_GAP) begin
              close_cross_stream++;
              $display("picture number %0d: held by stream %0d, released %0d picture starts ago, taken by stream %0d POC %0d",
                       id, owner[id], pictures - released_at[id], pic.stream, $signed(pic.poc));
            end
          end
        end
        owner[id] = int'(pic.stream);
        released_at.delete(id);
        pictures++;
        bits = '0;
      end
    end
  end

  // the test exists for this reuse, so a run without it fails
  final begin
    $display("picture numbers: %0d pictures, %0d numbers reused, %0d by another stream, %0d within %0d picture starts of the release",
             pictures, reuses, cross_stream, close_cross_stream, MAX_GAP);
    if (close_cross_stream == 0) begin
      $error("no picture number was taken by another stream within %0d picture starts of its release", MAX_GAP);
      $display("TEST FAILED");
    end
  end
endmodule

// the top-level testbench with fewer picture numbers, so a number comes back within a few pictures
module tb_nv_vdec_reuse #(
  parameter int unsigned PIC_IDS = 10
);
  tb_nv_vdec u_tb ();

  defparam u_tb.u_dut.u_hdr.PIC_IDS = PIC_IDS;

  tb_pic_number_check u_numbers (
    .i_clk(u_tb.u_dut.i_clk),
    .i_rst_n(u_tb.u_dut.i_rst_n),
    .mv_valid(u_tb.u_dut.mv_valid),
    .mv_ready(u_tb.u_dut.mv_ready),
    .mv(u_tb.u_dut.mv)
  );
endmodule
