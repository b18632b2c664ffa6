module tb_nv_ram;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned failures = 0;
  int unsigned checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  // one-port RAM against a reference array: a read returns the word one cycle later and holds it

  task automatic note_failure(input string msg);
    failures++;
    $error("%0d: %s", cycle, msg);
  endtask

  // random data is drawn into whole 32-bit pieces and then cut to width, because Verilator keeps the bits of a
  // part-select that runs past the top of a vector, and they then fail the compare against the trimmed RAM output
  `define RAM_1P_CHECK(NAME, W, D) \
    if (1) begin : NAME \
      logic en; \
      logic we; \
      logic [$clog2(D)-1:0] addr; \
      logic [W-1:0] wdata; \
      logic [W-1:0] rdata; \
      logic [W-1:0] model [D]; \
      logic [W-1:0] expect_data; \
      logic [(W+31)/32*32-1:0] random_bits; \
      logic [D-1:0] written; \
      logic pending; \
      nv_ram_1p #( \
          .WIDTH(W), \
          .DEPTH(D) \
      ) u_ram ( \
          .i_clk(clk), \
          .i_en(en), \
          .i_we(we), \
          .i_addr(addr), \
          .i_wdata(wdata), \
          .o_rdata(rdata) \
      ); \
      initial begin \
        en = 0; \
        we = 0; \
        addr = '0; \
        wdata = '0; \
        written = '0; \
        pending = 0; \
        repeat (2) @(negedge clk); \
        for (int n = 0; n < 6000; n++) begin \
          if (pending && rdata !== expect_data) note_failure($sformatf("%s: read %0d mismatch", `"NAME`", n)); \
          if (pending) checked++; \
          en = $urandom_range(0, 3) != 0; \
          addr = $clog2(D)'($urandom_range(0, D - 1)); \
          we = !written[addr] || $urandom_range(0, 1); \
          for (int b = 0; b < W; b += 32) random_bits[b +: 32] = $urandom(); \
          wdata = W'(random_bits); \
          if (en && we) begin \
            model[addr] = wdata; \
            written[addr] = 1'b1; \
          end \
          if (en && !we) begin \
            expect_data = model[addr]; \
            pending = 1'b1; \
          end \
          @(negedge clk); \
        end \
        en = 0; \
      end \
    end

  `define RAM_1R1W_CHECK(NAME, W, D) \
    if (1) begin : NAME \
      logic rd_en; \
      logic wr_en; \
      logic [$clog2(D)-1:0] rd_addr; \
      logic [$clog2(D)-1:0] wr_addr; \
      logic [W-1:0] wr_data; \
      logic [W-1:0] rd_data; \
      logic [W-1:0] model [D]; \
      logic [W-1:0] expect_data; \
      logic [(W+31)/32*32-1:0] random_bits; \
      logic [D-1:0] written; \
      logic pending; \
      nv_ram_1r1w #( \
          .WIDTH(W), \
          .DEPTH(D) \
      ) u_ram ( \
          .i_clk(clk), \
          .i_rd_en(rd_en), \
          .i_rd_addr(rd_addr), \
          .o_rd_data(rd_data), \
          .i_wr_en(wr_en), \
          .i_wr_addr(wr_addr), \
          .i_wr_data(wr_data) \
      ); \
      initial begin \
        rd_en = 0; \
        wr_en = 0; \
        rd_addr = '0; \
        wr_addr = '0; \
        wr_data = '0; \
        written = '0; \
        pending = 0; \
        repeat (2) @(negedge clk); \
        for (int n = 0; n < 6000; n++) begin \
          if (pending && rd_data !== expect_data) note_failure($sformatf("%s: read %0d mismatch", `"NAME`", n)); \
          if (pending) checked++; \
          wr_en = $urandom_range(0, 1); \
          wr_addr = $clog2(D)'($urandom_range(0, D - 1)); \
          for (int b = 0; b < W; b += 32) random_bits[b +: 32] = $urandom(); \
          wr_data = W'(random_bits); \
          rd_addr = $clog2(D)'($urandom_range(0, D - 1)); \
          rd_en = written[rd_addr] && !(wr_en && wr_addr == rd_addr) && $urandom_range(0, 3) != 0; \
          if (rd_en) begin \
            expect_data = model[rd_addr]; \
            pending = 1'b1; \
          end \
          if (wr_en) begin \
            model[wr_addr] = wr_data; \
            written[wr_addr] = 1'b1; \
          end \
          @(negedge clk); \
        end \
        rd_en = 0; \
        wr_en = 0; \
      end \
    end

  // sizes that fall on every macro kind, an odd tiling and the behavioural model
  generate
    `RAM_1P_CHECK(p_small, 20, 16)
    `RAM_1P_CHECK(p_256x32, 32, 256)
    `RAM_1P_CHECK(p_64x300, 300, 64)
    `RAM_1P_CHECK(p_512x256, 256, 512)
    `RAM_1P_CHECK(p_2048x39, 39, 2048)
    `RAM_1P_CHECK(p_128x64, 64, 128)
    `RAM_1P_CHECK(p_600x40, 40, 600)
    `RAM_1R1W_CHECK(r_small, 24, 8)
    `RAM_1R1W_CHECK(r_64x192, 192, 64)
    `RAM_1R1W_CHECK(r_128x64, 64, 128)
    `RAM_1R1W_CHECK(r_32x289, 289, 32)
    `RAM_1R1W_CHECK(r_200x50, 50, 200)
  endgenerate

  initial begin
    repeat (6100) @(negedge clk);
    $display("%0d reads checked", checked);
    if (checked < 12 * 2000) note_failure("too few reads checked");
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
