logic       clk;
logic       rst_n;
logic       tu_valid;
logic       tu_ready;
tu_rec_t    tu;
logic       resid_valid;
logic       resid_ready;
resid_rec_t resid;
logic       err_valid;
err_event_t err;

nv_itq #(
  .NUM_STREAMS(16),
  .MAX_PIC_WIDTH(4096),
  .MAX_PIC_HEIGHT(2176),
  .MAX_BIT_DEPTH(10)
) dut (
  .i_clk(clk),
  .i_rst_n(rst_n),
  .i_tu_valid(tu_valid),
  .o_tu_ready(tu_ready),
  .i_tu(tu),
  .o_resid_valid(resid_valid),
  .i_resid_ready(resid_ready),
  .o_resid(resid),
  .o_err_valid(err_valid),
  .o_err(err)
);

initial clk = 1'b0;
always #1 clk = !clk;

tu_rec_t    stim_q[$];
resid_rec_t expect_q[$];
int         errors;
int         checked;
int         expected;
longint     cycle;
int         gap;
int         stall;

// cycle of each CTU end on resid
longint ctu_end_cycles[$];

function automatic string left_text();
  return $sformatf("%0d records still expected", expect_q.size());
endfunction

`include "tb_clip_watchdog.svh"

// driver with random gaps
always @(posedge clk) begin
  if (!rst_n) begin
    tu_valid <= 1'b0;
  end else if (!tu_valid || tu_ready) begin
    if (stim_q.size() > 0 && $urandom_range(99) >= gap) begin
      tu       <= stim_q.pop_front();
      tu_valid <= 1'b1;
    end else begin
      tu_valid <= 1'b0;
    end
  end
end

// monitor
always @(posedge clk) begin
  if (!rst_n) begin
    resid_ready <= 1'b0;
  end else begin
    resid_ready <= $urandom_range(99) >= stall;
    if (resid_valid && resid_ready) begin
      if (expect_q.size() == 0) begin
        $error("unexpected record kind %0d", resid.kind);
        errors++;
      end else begin
        resid_rec_t want;
        want = expect_q.pop_front();
        checked++;
        if (resid !== want) begin
          errors++;
          if (errors <= 20) begin
            $error("record %0d: got kind %0d beat %0d payload %h, want kind %0d beat %0d payload %h", checked,
                   resid.kind, resid.beat_kind, resid.payload, want.kind, want.beat_kind, want.payload);
          end
        end
        if (resid.kind == K_CTU_END) begin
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

function automatic void push_rec(rec_kind_e kind, tu_beat_e beat_kind, logic [TU_PAYLOAD_W-1:0] payload);
  tu_rec_t rec;
  rec.kind      = kind;
  rec.beat_kind = beat_kind;
  rec.payload   = payload;
  stim_q.push_back(rec);
endfunction

function automatic void expect_rec(rec_kind_e kind, resid_beat_e beat_kind, logic [8*RESID_W-1:0] payload);
  resid_rec_t rec;
  rec.kind      = kind;
  rec.beat_kind = beat_kind;
  rec.payload   = payload;
  expect_q.push_back(rec);
  expected++;
endfunction

// K_PIC beats of a picture's parameters
function automatic void push_picture(pic_param_t pic);
  param_beat_t beats[$];
  param_beats((PIC_PARAM_BEATS*PARAM_W)'(pic), PIC_PARAM_BEATS, beats);
  foreach (beats[i]) begin
    push_rec(K_PIC, TU_HEADER, TU_PAYLOAD_W'(beats[i]));
  end
endfunction

// runs until nothing is left to send or expect for quiet_cycles; with input_taken the last input record
// must also have been taken
task automatic run_to_end(input int quiet_cycles = 400, input bit input_taken = 1'b0);
  int idle;
  idle = 0;
  while (idle < quiet_cycles) begin
    @(posedge clk);
    if (expect_q.size() == 0 && stim_q.size() == 0 && (!input_taken || !tu_valid)) begin
      idle++;
    end else begin
      idle = 0;
    end
  end
endtask

`include "tb_finish.svh"
