module sao_writer_bench
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_sao_pkg::*;
#(
    parameter bit COPY = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_finished,
    output int   o_errors
);

  localparam int WATCHDOG_CYCLES = 200_000;

  int errors = 0;

  assign o_errors = errors;

  logic                 cmd_valid;
  logic                 cmd_ready;
  wr_cmd_t              cmd;
  logic                 req_valid;
  logic                 req_ready;
  mem_wr_req_t          req;
  logic                 data_valid;
  logic                 data_ready;
  mem_wr_data_t         data;
  logic                 rsp_valid;
  mem_wr_rsp_t          rsp;
  logic         [Y_W:0] rows;
  logic                 done;
  job_t                 job;

  assign job = '0;
  assign rsp = '0;

  if (COPY) begin : g_copy
    nv_sao_copy u_dut (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_job(job),
        .i_cmd_valid(cmd_valid),
        .o_cmd_ready(cmd_ready),
        .i_cmd(cmd),
        .o_wr_req_valid(req_valid),
        .i_wr_req_ready(req_ready),
        .o_wr_req(req),
        .o_wr_data_valid(data_valid),
        .i_wr_data_ready(data_ready),
        .o_wr_data(data),
        .i_wr_rsp_valid(rsp_valid),
        .o_rows(rows),
        .o_done(done)
    );
  end else begin : g_write
    nv_sao_write u_dut (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_job(job),
        .i_cmd_valid(cmd_valid),
        .o_cmd_ready(cmd_ready),
        .i_cmd(cmd),
        .o_wr_req_valid(req_valid),
        .i_wr_req_ready(req_ready),
        .o_wr_req(req),
        .o_wr_data_valid(data_valid),
        .i_wr_data_ready(data_ready),
        .o_wr_data(data),
        .i_wr_rsp_valid(rsp_valid),
        .i_wr_rsp(rsp),
        .o_rows(rows),
        .o_done(done)
    );
  end

  // command list: every data byte carries its picture's number, so each write names its picture
  wr_cmd_t commands  [$];
  int      pictures;
  int      hold;
  int      max_delay;

  function automatic wr_cmd_t command(input wr_kind_e kind, input addr_t addr, input int length,
                                      input int bytes, input int picture, input int row);
    wr_cmd_t c;
    c        = '0;
    c.kind   = kind;
    c.addr   = addr;
    c.length = 8'(length);
    c.bytes  = 5'(bytes);
    c.rows   = (Y_W + 1)'(row);
    for (int k = 0; k < 16; k++) c.data[k] = 8'(picture);
    return c;
  endfunction

  // one picture of bands: a band is 1 to 8 rows of one tile row, each row a segment at the same address
  task automatic make_picture(input int picture, input int bands, input bit random_shape);
    int    row;
    int    length;
    int    count;
    addr_t addr;
    row = 0;
    for (int b = 0; b < bands; b++) begin
      length = random_shape ? 32 * $urandom_range(1, 5) : 32;
      count  = random_shape ? $urandom_range(1, 8) : 1;
      addr   = addr_t'(picture) << 20 | addr_t'(b) << 12;
      for (int r = 0; r < count; r++) begin
        commands.push_back(command(WR_SEGMENT, addr, length, 0, picture, row + r));
        for (int chunk = 0; chunk < length; chunk += 16) begin
          commands.push_back(command(WR_DATA, '0, 0, 16, picture, 0));
        end
      end
      row += 8;
      if (b + 1 < bands) commands.push_back(command(WR_MARK, '0, 0, 0, picture, row));
    end
    commands.push_back(command(WR_MARK, '0, 0, 0, picture, row));
    commands.push_back(command(WR_END, '0, 0, 0, picture, row));
  endtask

  initial begin
    bit random_shape;
    if (!$value$plusargs("pictures=%d", pictures)) pictures = 2;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 0;
    random_shape = $test$plusargs("random");
    for (int p = 1; p <= pictures; p++) begin
      make_picture(p, random_shape ? $urandom_range(1, 3) : 1, random_shape);
    end
  end

  // command driver with random gaps
  int issued_commands;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid       <= 1'b0;
      issued_commands <= 0;
    end else if (!cmd_valid || cmd_ready) begin
      if (issued_commands < commands.size() && $urandom_range(0, 9) < 8) begin
        cmd_valid       <= 1'b1;
        cmd             <= commands[issued_commands];
        issued_commands <= issued_commands + 1;
      end else begin
        cmd_valid <= 1'b0;
      end
    end
  end

  // write port: 20 % backpressure on requests and data; a write completes with its last beat
  typedef struct {
    int picture;
    int beats;
  } write_t;

  write_t completed   [$];
  longint release_at  [$];
  int     beats_taken;
  int     pending     [int];
  int     done_count;
  longint cycle;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ready  <= 1'b0;
      data_ready <= 1'b0;
    end else begin
      req_ready  <= $urandom_range(0, 4) != 0;
      data_ready <= $urandom_range(0, 4) != 0;
    end
  end

  // write data may lead its request, so bursts and requests are paired in order
  write_t bursts        [$];
  int     lengths       [$];
  int     burst_picture;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_taken   = 0;
      burst_picture = -1;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (req_valid && req_ready) begin
        lengths.push_back(int'(req.len) + 1);
      end
      if (data_valid && data_ready) begin
        int picture;
        picture = -1;
        for (int k = 0; k < 32; k++) if (data.strb[k]) picture = int'(data.data[k*8+:8]);
        if (burst_picture < 0) burst_picture = picture;
        if (picture >= 0 && picture != burst_picture) begin
          $error("%s: one burst carries pictures %0d and %0d", COPY ? "copy" : "write",
                 burst_picture, picture);
          errors++;
        end
        if (picture >= 0 && picture <= done_count) begin
          $error("%s: a write of picture %0d after its pic_done", COPY ? "copy" : "write", picture);
          errors++;
        end
        beats_taken++;
        if (data.last) begin
          bursts.push_back('{picture: burst_picture, beats: beats_taken});
          beats_taken   = 0;
          burst_picture = -1;
        end
      end
      while (bursts.size() > 0 && lengths.size() > 0) begin
        write_t w;
        int     length;
        w      = bursts.pop_front();
        length = lengths.pop_front();
        if (w.beats != length) begin
          $error("%s: a burst of %0d beats for a request of %0d", COPY ? "copy" : "write", w.beats,
                 length);
          errors++;
        end
        completed.push_back(w);
        release_at.push_back(cycle + longint'($urandom_range(0, max_delay)));
        if (!pending.exists(w.picture)) pending[w.picture] = 0;
        pending[w.picture] = pending[w.picture] + 1;
      end
    end
  end

  // acknowledges in order, one a cycle; with hold set, none until that many writes are complete (or the
  // oldest has waited 1,000 cycles), then all of them back to back
  logic holding;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid <= 1'b0;
      holding   <= hold > 0;
    end else begin
      rsp_valid <= 1'b0;
      if (holding && (completed.size() >= hold || (completed.size() > 0 && release_at[0] + 1000 <= cycle))) begin
        holding <= 1'b0;
      end
      if (!holding && completed.size() > 0 && release_at[0] <= cycle) begin
        write_t w;
        w = completed.pop_front();
        void'(release_at.pop_front());
        pending[w.picture] = pending[w.picture] - 1;
        rsp_valid <= 1'b1;
        if (hold > 0 && completed.size() == 0) holding <= 1'b1;
      end
    end
  end

  // pic_done: every write of the picture acknowledged, none still to come
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_count <= 0;
    end else if (done) begin
      int picture;
      picture = done_count + 1;
      if (pending.exists(picture) && pending[picture] != 0) begin
        $error("%s: pic_done of picture %0d with %0d writes not acknowledged",
               COPY ? "copy" : "write", picture, pending[picture]);
        errors++;
      end
      foreach (bursts[i]) begin
        if (bursts[i].picture == picture) begin
          $error("%s: pic_done of picture %0d with a write still in flight",
                 COPY ? "copy" : "write", picture);
          errors++;
        end
      end
      done_count <= picture;
    end
  end

  initial begin
    o_finished = 1'b0;
    wait (i_rst_n);
    fork
      wait (done_count == pictures);
      repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    join_any
    disable fork;
    if (done_count != pictures) begin
      $error("%s: watchdog, pic_done of %0d of %0d pictures, o_rows %0d", COPY ? "copy" : "write",
             done_count, pictures, rows);
      errors++;
    end
    o_finished = 1'b1;
  end

endmodule

module tb_sao_writers;

  `include "bench_util.svh"

  logic write_finished;
  logic copy_finished;
  int   write_errors;
  int   copy_errors;

  sao_writer_bench #(
      .COPY(1'b0)
  ) u_write (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_finished(write_finished),
      .o_errors(write_errors)
  );

  sao_writer_bench #(
      .COPY(1'b1)
  ) u_copy (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_finished(copy_finished),
      .o_errors(copy_errors)
  );

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (write_finished && copy_finished);
    if (write_errors == 0 && copy_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in the output writer, %0d in the reference copy's",
               write_errors, copy_errors);
    end
    $finish;
  end

endmodule
