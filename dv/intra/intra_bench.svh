logic       clk;
logic       rst_n;
logic       pred_valid;
logic       pred_ready;
pred_rec_t  pred;
logic       resid_valid;
logic       resid_ready;
resid_rec_t resid;
logic       ipred_valid;
logic       ipred_ready;
ipred_rec_t ipred;
logic       recon_valid;
logic       recon_ready;
recon_rec_t recon;
logic       err_valid;
err_event_t err;

nv_intra #(
  .NUM_STREAMS(16),
  .MAX_PIC_WIDTH(4096),
  .MAX_PIC_HEIGHT(2176),
  .MAX_BIT_DEPTH(10)
) dut (
  .i_clk(clk),
  .i_rst_n(rst_n),
  .i_pred_valid(pred_valid),
  .o_pred_ready(pred_ready),
  .i_pred(pred),
  .i_resid_valid(resid_valid),
  .o_resid_ready(resid_ready),
  .i_resid(resid),
  .i_ipred_valid(ipred_valid),
  .o_ipred_ready(ipred_ready),
  .i_ipred(ipred),
  .o_recon_valid(recon_valid),
  .i_recon_ready(recon_ready),
  .o_recon(recon),
  .o_err_valid(err_valid),
  .o_err(err)
);

initial clk = 1'b0;
always #1 clk = !clk;

pred_rec_t  pred_q[$];
resid_rec_t resid_q[$];
ipred_rec_t ipred_q[$];
recon_rec_t expect_q[$];
int         errors;
int         checked;
int         expected;
longint     cycle;
int         gap;
int         stall;

// cycle of each CTU end on recon
longint ctu_end_cycles[$];

function automatic string left_text();
  return $sformatf("%0d recon records still expected", expect_q.size());
endfunction

`include "tb_clip_watchdog.svh"

// drivers with random gaps
always @(posedge clk) begin
  if (!rst_n) begin
    pred_valid  <= 1'b0;
    resid_valid <= 1'b0;
    ipred_valid <= 1'b0;
  end else begin
    if (!pred_valid || pred_ready) begin
      pred_valid <= 1'b0;
      if (pred_q.size() > 0 && $urandom_range(99) >= gap) begin
        pred       <= pred_q.pop_front();
        pred_valid <= 1'b1;
      end
    end
    if (!resid_valid || resid_ready) begin
      resid_valid <= 1'b0;
      if (resid_q.size() > 0 && $urandom_range(99) >= gap) begin
        resid       <= resid_q.pop_front();
        resid_valid <= 1'b1;
      end
    end
    if (!ipred_valid || ipred_ready) begin
      ipred_valid <= 1'b0;
      if (ipred_q.size() > 0 && $urandom_range(99) >= gap) begin
        ipred       <= ipred_q.pop_front();
        ipred_valid <= 1'b1;
      end
    end
  end
end

// monitor; each testbench says which fields of a record it compares
always @(posedge clk) begin
  if (!rst_n) begin
    recon_ready <= 1'b0;
  end else begin
    recon_ready <= $urandom_range(99) >= stall;
    if (recon_valid && recon_ready) begin
      if (expect_q.size() == 0) begin
        $error("unexpected recon record kind %0d", recon.kind);
        errors++;
      end else begin
        recon_rec_t want;
        want = expect_q.pop_front();
        checked++;
        if (recon_differs(recon, want)) begin
          errors++;
          if (errors <= 20) begin
            $error("recon record %0d: got kind %0d payload %h, want kind %0d payload %h", checked, recon.kind,
                   recon.payload, want.kind, want.payload);
          end
        end
        if (recon.kind == K_CTU_END) begin
          ctu_end_cycles.push_back(cycle);
        end
      end
    end
    if (err_valid) begin
      $error("unexpected error event class %0d", err.err_class);
      errors++;
    end
  end
end

function automatic void push_pred(rec_kind_e kind, pred_beat_e beat_kind, wide_t payload);
  pred_rec_t rec;
  rec.kind      = kind;
  rec.beat_kind = beat_kind;
  rec.payload   = FRAME_W'(payload);
  pred_q.push_back(rec);
endfunction

function automatic void push_resid(rec_kind_e kind, resid_beat_e beat_kind, wide_t payload);
  resid_rec_t rec;
  rec.kind      = kind;
  rec.beat_kind = beat_kind;
  rec.payload   = (8*RESID_W)'(payload);
  resid_q.push_back(rec);
endfunction

function automatic void push_ipred(rec_kind_e kind, ipred_beat_e beat_kind, wide_t payload);
  ipred_rec_t rec;
  rec.kind      = kind;
  rec.beat_kind = beat_kind;
  rec.payload   = SAMPLE_PAYLOAD_W'(payload);
  ipred_q.push_back(rec);
endfunction

function automatic void expect_recon(rec_kind_e kind, logic [SAMPLE_PAYLOAD_W-1:0] payload);
  recon_rec_t rec;
  rec.kind    = kind;
  rec.payload = payload;
  expect_q.push_back(rec);
  expected++;
endfunction

// K_PIC beats of a picture's parameters on the pred stream
function automatic void push_picture(pic_param_t pic);
  param_beat_t beats[$];
  param_beats((PIC_PARAM_BEATS*PARAM_W)'(pic), PIC_PARAM_BEATS, beats);
  foreach (beats[i]) begin
    push_pred(K_PIC, PRED_CU, wide_t'(beats[i]));
  end
endfunction

// the recon records of one CTB: luma rows of 8, then chroma rows of 4 Cb and 4 Cr interleaved, with the samples
// of sample_at
function automatic void expect_ctb_records(input logic [SAMPLE_PAYLOAD_W-1:0] ctu_payload, input int ctb_x,
                                           input int ctb_y, input int log2_size);
  int size;
  int base_x;
  int base_y;
  logic [SAMPLE_PAYLOAD_W-1:0] payload;
  size   = 1 << log2_size;
  base_x = ctb_x << log2_size;
  base_y = ctb_y << log2_size;
  expect_recon(K_CTU, ctu_payload);
  for (int y = 0; y < size; y++) begin
    for (int x0 = 0; x0 < size; x0 += 8) begin
      payload = '0;
      for (int i = 0; i < 8; i++) begin
        payload[SAMPLE_W*i +: SAMPLE_W] = SAMPLE_W'(sample_at(0, base_x + x0 + i, base_y + y));
      end
      expect_recon(K_DATA, payload);
    end
  end
  for (int y = 0; y < size / 2; y++) begin
    for (int x0 = 0; x0 < size / 2; x0 += 4) begin
      payload = '0;
      for (int i = 0; i < 4; i++) begin
        payload[SAMPLE_W*(2*i) +: SAMPLE_W]   = SAMPLE_W'(sample_at(1, base_x / 2 + x0 + i, base_y / 2 + y));
        payload[SAMPLE_W*(2*i+1) +: SAMPLE_W] = SAMPLE_W'(sample_at(2, base_x / 2 + x0 + i, base_y / 2 + y));
      end
      expect_recon(K_DATA, payload);
    end
  end
  expect_recon(K_CTU_END, '0);
endfunction

task automatic run_to_end();
  int idle;
  idle = 0;
  while (idle < 400) begin
    @(posedge clk);
    if (expect_q.size() == 0 && pred_q.size() == 0 && resid_q.size() == 0 && ipred_q.size() == 0) begin
      idle++;
    end else begin
      idle = 0;
    end
  end
endtask

`include "tb_finish.svh"
