module nv_sao
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_dbf_pkg::*;
  import nv_sao_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dbk_valid,
    output logic o_dbk_ready,
    input nv_pkg::dbk_rec_t i_dbk,
    input logic i_mf_valid,
    output logic o_mf_ready,
    input nv_pkg::mf_rec_t i_mf,
    output logic o_pic_wr_req_valid,
    input logic i_pic_wr_req_ready,
    output nv_axi_pkg::mem_wr_req_t o_pic_wr_req,
    output logic o_pic_wr_data_valid,
    input logic i_pic_wr_data_ready,
    output nv_axi_pkg::mem_wr_data_t o_pic_wr_data,
    input logic i_pic_wr_rsp_valid,
    input nv_axi_pkg::mem_wr_rsp_t i_pic_wr_rsp,
    output logic o_mfw_wr_req_valid,
    input logic i_mfw_wr_req_ready,
    output nv_axi_pkg::mem_wr_req_t o_mfw_wr_req,
    output logic o_mfw_wr_data_valid,
    input logic i_mfw_wr_data_ready,
    output nv_axi_pkg::mem_wr_data_t o_mfw_wr_data,
    input logic i_mfw_wr_rsp_valid,
    input nv_axi_pkg::mem_wr_rsp_t i_mfw_wr_rsp,
    output nv_pkg::watermark_t o_wm,
    output logic o_pic_done_valid,
    output nv_pkg::job_t o_pic_done,
    output logic o_err_valid,
    output nv_pkg::err_event_t o_err
);

  localparam int unsigned DBK_DEPTH = 8;
  localparam int unsigned MF_DEPTH = 8;
  localparam int unsigned PIC_DEPTH = 2;

  // input FIFOs

  logic     dbk_valid;
  logic     dbk_pop;
  dbk_rec_t dbk;
  logic     mf_valid;
  logic     mf_pop;
  mf_rec_t  mf;

  nv_fifo #(
      .WIDTH($bits(dbk_rec_t)),
      .DEPTH(DBK_DEPTH)
  ) u_dbk_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_dbk_valid),
      .o_push_ready(o_dbk_ready),
      .i_push_data(i_dbk),
      .o_pop_valid(dbk_valid),
      .i_pop_ready(dbk_pop),
      .o_pop_data(dbk),
      .o_count()
  );

  nv_fifo #(
      .WIDTH($bits(mf_rec_t)),
      .DEPTH(MF_DEPTH)
  ) u_mf_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_mf_valid),
      .o_push_ready(o_mf_ready),
      .i_push_data(i_mf),
      .o_pop_valid(mf_valid),
      .i_pop_ready(mf_pop),
      .o_pop_data(mf),
      .o_count()
  );

  // SAO of the deblocked areas

  logic       region_dbk_pop;
  logic       pic_valid;
  // picture record of the region
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t pic;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       region_valid;
  logic       region_ready;
  out_beat_t  region_beat;
  logic       out_valid;
  logic       out_ready;
  // hold flag, used by the align stage
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t  out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       pic_room;

  // room for a new picture
  assign dbk_pop = region_dbk_pop;

  nv_sao_region #(
      .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT)
  ) u_region (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dbk_valid(dbk_valid && (dbk.kind != K_PIC || pic_room)),
      .o_dbk_pop(region_dbk_pop),
      .i_dbk(dbk),
      .o_pic_valid(pic_valid),
      .o_pic(pic),
      .o_out_valid(region_valid),
      .i_out_ready(region_ready),
      .o_out(region_beat)
  );

  // pictures in flight

  logic     pic_valid_r;
  logic     pic_push;
  pic_out_t pic_out;
  // each side reads its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_out_t pix_desc;
  pic_out_t mf_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     pix_desc_valid;
  logic     pix_desc_pop;
  logic     mf_desc_valid;
  logic     mf_desc_pop;
  logic     job_valid;
  logic     job_pop;
  job_t     job_head;
  logic     pix_ready;
  logic     mf_ready;
  logic     job_ready;

  assign pic_push = pic_valid && !pic_valid_r;
  assign pic_room = pix_ready && mf_ready && job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pic_valid_r <= 1'b0;
    end else begin
      pic_valid_r <= pic_valid;
    end
  end

  always_comb begin
    pic_out                  = '0;
    pic_out.job              = pic.job;
    pic_out.luma_base        = pic.luma_base;
    pic_out.chroma_base      = pic.chroma_base;
    pic_out.mf_base          = pic.mf_base;
    pic_out.ref_luma_base    = pic.ref_luma_base;
    pic_out.ref_chroma_base  = pic.ref_chroma_base;
    pic_out.pitch            = pic.pitch;
    pic_out.p010             = pic.p010;
    pic_out.bit_depth_luma   = pic.bit_depth_luma;
    pic_out.bit_depth_chroma = pic.bit_depth_chroma;
    pic_out.width            = pic.width;
    pic_out.height           = pic.height;
    pic_out.width_ctbs       = pic.width_ctbs;
    pic_out.log2_ctb         = pic.log2_ctb;
  end

  nv_fifo #(
      .WIDTH($bits(pic_out_t)),
      .DEPTH(PIC_DEPTH)
  ) u_pix_desc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(pic_push),
      .o_push_ready(pix_ready),
      .i_push_data(pic_out),
      .o_pop_valid(pix_desc_valid),
      .i_pop_ready(pix_desc_pop),
      .o_pop_data(pix_desc),
      .o_count()
  );

  nv_fifo #(
      .WIDTH($bits(pic_out_t)),
      .DEPTH(PIC_DEPTH)
  ) u_mf_desc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(pic_push),
      .o_push_ready(mf_ready),
      .i_push_data(pic_out),
      .o_pop_valid(mf_desc_valid),
      .i_pop_ready(mf_desc_pop),
      .o_pop_data(mf_desc),
      .o_count()
  );

  nv_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(PIC_DEPTH)
  ) u_jobs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(pic_push),
      .o_push_ready(job_ready),
      .i_push_data(pic.job),
      .o_pop_valid(job_valid),
      .i_pop_ready(job_pop),
      .o_pop_data(job_head),
      .o_count()
  );

  // bus beats of the picture's format

  nv_sao_align u_align (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_p010 (pix_desc.p010),
      .i_valid(region_valid),
      .o_ready(region_ready),
      .i_beat (region_beat),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_beat (out_beat)
  );

  // picture samples to byte commands

  logic    pix_cmd_valid;
  logic    pix_cmd_ready;
  wr_cmd_t pix_cmd;
  logic    pix_skid_ready;

  // P010 holds each sample in the upper bits of 16
  always_comb begin
    logic [3:0] depth;
    logic [4:0] bytes_per_sample;
    depth            = out_beat.chroma ? pix_desc.bit_depth_chroma : pix_desc.bit_depth_luma;
    bytes_per_sample = pix_desc.p010 ? 5'd2 : 5'd1;
    pix_cmd          = '0;
    case (out_beat.kind)
      OUT_ROW: begin
        pix_cmd.kind = WR_SEGMENT;
        pix_cmd.addr   = (out_beat.chroma ? pix_desc.chroma_base : pix_desc.luma_base)
                         + addr_t'(out_beat.y) * addr_t'(pix_desc.pitch)
                         + (addr_t'(out_beat.x) << (32'(out_beat.chroma) + 32'(pix_desc.p010)));
        pix_cmd.length = pix_desc.p010 ? out_beat.count << 1 : out_beat.count;
      end
      OUT_SAMPLES: begin
        pix_cmd.kind  = WR_DATA;
        pix_cmd.bytes = 5'(out_beat.count) * bytes_per_sample;
        for (int k = 0; k < 8; k++) begin
          if (pix_desc.p010) begin
            logic [15:0] word;
            word                = 16'(out_beat.sample[k]) << (5'd16 - 5'(depth));
            pix_cmd.data[2*k]   = word[7:0];
            pix_cmd.data[2*k+1] = word[15:8];
          end else begin
            pix_cmd.data[k] = out_beat.sample[k][7:0];
          end
        end
      end
      OUT_MARK: begin
        pix_cmd.kind = WR_MARK;
        pix_cmd.rows = out_beat.y;
      end
      default: begin
        pix_cmd.kind = WR_END;
        pix_cmd.rows = (Y_W + 1)'(pix_desc.height);
      end
    endcase
  end

  // the reference copy takes the same bytes. A segment goes to the tile of its first beat, with its phase in
  // that beat in the low address bits and its row in rows.
  wr_cmd_t copy_cmd;

  always_comb begin
    addr_t row_offset;
    addr_t band_base;
    copy_cmd = pix_cmd;
    row_offset = addr_t'(out_beat.x) << (32'(out_beat.chroma) + 32'(pix_desc.p010));
    band_base  = (out_beat.chroma ? pix_desc.ref_chroma_base : pix_desc.ref_luma_base)
                 + ((addr_t'(out_beat.y[Y_W:3]) * addr_t'(pix_desc.pitch)) << 3);
    if (out_beat.kind == OUT_ROW) begin
      copy_cmd.addr = band_base + ((row_offset >> 5) << 8) + (row_offset & addr_t'(31));
      copy_cmd.rows = out_beat.y;
    end
  end

  logic    pix_wr_valid;
  wr_cmd_t pix_wr_cmd;
  logic    pix_wr_ready;
  logic    copy_skid_ready;
  logic    copy_cmd_valid;
  logic    copy_cmd_ready;
  wr_cmd_t copy_wr_cmd;

  // both skids take each beat
  assign out_ready = pix_skid_ready && copy_skid_ready && pix_desc_valid;

  nv_skid #(
      .WIDTH($bits(wr_cmd_t))
  ) u_pix_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid && out_ready),
      .o_ready(pix_skid_ready),
      .i_data (pix_cmd),
      .o_valid(pix_wr_valid),
      .i_ready(pix_wr_ready),
      .o_data (pix_wr_cmd)
  );

  nv_skid #(
      .WIDTH($bits(wr_cmd_t))
  ) u_copy_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid && out_ready),
      .o_ready(copy_skid_ready),
      .i_data (copy_cmd),
      .o_valid(copy_cmd_valid),
      .i_ready(copy_cmd_ready),
      .o_data (copy_wr_cmd)
  );

  assign pix_cmd_valid = pix_wr_valid;
  assign pix_wr_ready  = pix_cmd_ready;

  logic         [Y_W:0] pix_rows;
  logic                 pix_done;
  logic         [Y_W:0] copy_rows;
  logic                 copy_done;
  logic         [  1:0] source_req_valid;
  logic         [  1:0] source_req_ready;
  mem_wr_req_t  [  1:0] source_req;
  logic         [  1:0] source_data_valid;
  logic         [  1:0] source_data_ready;
  mem_wr_data_t [  1:0] source_data;
  logic         [  1:0] source_rsp_valid;

  nv_sao_write u_pix_write (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(pix_desc.job),
      .i_cmd_valid(pix_cmd_valid),
      .o_cmd_ready(pix_cmd_ready),
      .i_cmd(pix_wr_cmd),
      .o_wr_req_valid(source_req_valid[0]),
      .i_wr_req_ready(source_req_ready[0]),
      .o_wr_req(source_req[0]),
      .o_wr_data_valid(source_data_valid[0]),
      .i_wr_data_ready(source_data_ready[0]),
      .o_wr_data(source_data[0]),
      .i_wr_rsp_valid(source_rsp_valid[0]),
      .i_wr_rsp(i_pic_wr_rsp),
      .o_rows(pix_rows),
      .o_done(pix_done)
  );

  nv_sao_copy u_copy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(pix_desc.job),
      .i_cmd_valid(copy_cmd_valid),
      .o_cmd_ready(copy_cmd_ready),
      .i_cmd(copy_wr_cmd),
      .o_wr_req_valid(source_req_valid[1]),
      .i_wr_req_ready(source_req_ready[1]),
      .o_wr_req(source_req[1]),
      .o_wr_data_valid(source_data_valid[1]),
      .i_wr_data_ready(source_data_ready[1]),
      .o_wr_data(source_data[1]),
      .i_wr_rsp_valid(source_rsp_valid[1]),
      .o_rows(copy_rows),
      .o_done(copy_done)
  );

  // output and copy on write ID 0
  nv_sao_wr_arb #(
      .SOURCES(2)
  ) u_wr_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(source_req_valid),
      .o_req_ready(source_req_ready),
      .i_req(source_req),
      .i_data_valid(source_data_valid),
      .o_data_ready(source_data_ready),
      .i_data(source_data),
      .o_rsp_valid(source_rsp_valid),
      .o_wr_req_valid(o_pic_wr_req_valid),
      .i_wr_req_ready(i_pic_wr_req_ready),
      .o_wr_req(o_pic_wr_req),
      .o_wr_data_valid(o_pic_wr_data_valid),
      .i_wr_data_ready(i_pic_wr_data_ready),
      .o_wr_data(o_pic_wr_data),
      .i_wr_rsp_valid(i_pic_wr_rsp_valid)
  );

  // descriptor release
  assign pix_desc_pop = out_valid && out_ready && out_beat.kind == OUT_PIC_END;

  // motion field, held per CTU

  typedef enum logic [2:0] {
    M_IDLE,
    M_ENTRIES,
    M_SEGMENT,
    M_DATA,
    M_MARK,
    M_END
  } mf_state_e;

  mf_state_e               mf_state_r;
  // CTB position
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_info_t               mf_info_r;
  /* verilator lint_on UNUSEDSIGNAL */
  mf_entry_t [       15:0] mf_entries_r;
  logic      [        4:0] mf_count_r;
  logic      [        1:0] mf_row_r;
  logic      [        2:0] mf_col_r;
  logic      [        3:0] mf_index_r;
  logic                    mf_cmd_valid;
  logic                    mf_cmd_ready;
  wr_cmd_t                 mf_cmd;

  logic      [        2:0] mf_per_row;
  logic      [CTB_X_W+2:0] mf_x16;
  logic      [CTB_Y_W+2:0] mf_y16;
  logic      [CTB_X_W+2:0] mf_width16;
  logic      [CTB_Y_W+2:0] mf_height16;
  logic      [        2:0] mf_row_entries;
  addr_t                   mf_pitch;
  logic                    mf_last_col;

  assign mf_per_row     = 3'(1 << (mf_desc.log2_ctb - 3'd4));
  assign mf_x16         = (CTB_X_W + 3)'(mf_info_r.ctb_x) << (mf_desc.log2_ctb - 3'd4);
  assign mf_y16         = (CTB_Y_W + 3)'((CTB_Y_W + 3)'(mf_info_r.ctb_y) << (mf_desc.log2_ctb - 3'd4)) + (CTB_Y_W + 3)'(mf_row_r);
  assign mf_width16     = (CTB_X_W + 3)'(((X_W + 1)'(mf_desc.width) + (X_W + 1)'(15)) >> 4);
  assign mf_height16    = (CTB_Y_W + 3)'(((Y_W + 1)'(mf_desc.height) + (Y_W + 1)'(15)) >> 4);
  assign mf_row_entries = mf_x16 + (CTB_X_W + 3)'(mf_per_row) > mf_width16 ? 3'(mf_width16 - mf_x16) : mf_per_row;
  assign mf_pitch       = ((addr_t'(mf_desc.width) + addr_t'(63)) >> 6) << 6;
  assign mf_last_col    = mf_info_r.ctb_x == mf_desc.width_ctbs - 1'b1;

  always_comb begin
    mf_pop       = 1'b0;
    mf_cmd_valid = 1'b0;
    mf_cmd       = '0;
    case (mf_state_r)
      M_IDLE: begin
        mf_pop = mf_valid && mf_desc_valid && mf.kind != K_PIC_END;
      end
      M_ENTRIES: mf_pop = mf_valid;
      M_SEGMENT: begin
        mf_cmd_valid  = mf_y16 < mf_height16;
        mf_cmd.kind   = WR_SEGMENT;
        mf_cmd.addr   = mf_desc.mf_base + addr_t'(mf_y16) * mf_pitch + (addr_t'(mf_x16) << 4);
        mf_cmd.length = 8'(mf_row_entries) << 4;
      end
      M_DATA: begin
        mf_cmd_valid = 1'b1;
        mf_cmd.kind  = WR_DATA;
        mf_cmd.bytes = 5'd16;
        mf_cmd.data  = 128'(mf_entries_r[mf_index_r]);
      end
      M_MARK: begin
        mf_cmd_valid = 1'b1;
        mf_cmd.kind = WR_MARK;
        mf_cmd.rows  = ((Y_W + 1)'(mf_y16) << 4) > (Y_W + 1)'(mf_desc.height) ? (Y_W + 1)'(mf_desc.height)
                                                                              : ((Y_W + 1)'(mf_y16) << 4);
      end
      M_END: begin
        mf_pop       = mf_cmd_ready;
        mf_cmd_valid = 1'b1;
        mf_cmd.kind  = WR_END;
        mf_cmd.rows  = (Y_W + 1)'(mf_desc.height);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mf_state_r <= M_IDLE;
      mf_count_r <= '0;
      mf_row_r   <= '0;
      mf_col_r   <= '0;
      mf_index_r <= '0;
    end else begin
      case (mf_state_r)
        M_IDLE: begin
          if (mf_valid && mf_desc_valid) begin
            if (mf.kind == K_CTU) begin
              mf_state_r <= M_ENTRIES;
              mf_count_r <= '0;
            end else if (mf.kind == K_PIC_END) begin
              mf_state_r <= M_END;
            end
          end
        end
        M_ENTRIES: begin
          if (mf_valid) begin
            if (mf.kind == K_DATA) begin
              mf_count_r <= mf_count_r + 5'd1;
            end else if (mf.kind == K_CTU_END) begin
              mf_state_r <= M_SEGMENT;
              mf_row_r   <= '0;
              mf_col_r   <= '0;
              mf_index_r <= '0;
            end else if (mf.kind == K_ABORT) begin
              mf_state_r <= M_IDLE;
            end
          end
        end
        M_SEGMENT: begin
          if (!mf_cmd_valid) begin
            mf_state_r <= mf_last_col ? M_MARK : M_IDLE;
          end else if (mf_cmd_ready) begin
            mf_state_r <= M_DATA;
            mf_col_r   <= '0;
          end
        end
        M_DATA: begin
          if (mf_cmd_ready) begin
            // the stream holds only the blocks inside the picture, so a clipped CTB has shorter rows
            mf_index_r <= mf_index_r + 4'd1;
            if (mf_col_r + 3'd1 == mf_row_entries) begin
              if (3'(mf_row_r) + 3'd1 == mf_per_row) begin
                mf_state_r <= mf_last_col ? M_MARK : M_IDLE;
                mf_row_r   <= mf_row_r + 2'd1;
              end else begin
                mf_row_r   <= mf_row_r + 2'd1;
                mf_state_r <= M_SEGMENT;
              end
            end else begin
              mf_col_r <= mf_col_r + 3'd1;
            end
          end
        end
        M_MARK:  if (mf_cmd_ready) mf_state_r <= M_IDLE;
        M_END:   if (mf_cmd_ready) mf_state_r <= M_IDLE;
        default: mf_state_r <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (mf_state_r == M_IDLE && mf_pop && mf.kind == K_CTU) begin
      mf_info_r <= ctu_info_t'(mf.payload[CTU_INFO_W-1:0]);
    end
    if (mf_state_r == M_ENTRIES && mf_valid && mf.kind == K_DATA) begin
      mf_entries_r[mf_count_r[3:0]] <= mf_entry_t'(mf.payload[$bits(mf_entry_t)-1:0]);
    end
  end

  logic [Y_W:0] mf_rows;
  logic         mf_done;

  nv_sao_write u_mf_write (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(mf_desc.job),
      .i_cmd_valid(mf_cmd_valid),
      .o_cmd_ready(mf_cmd_ready),
      .i_cmd(mf_cmd),
      .o_wr_req_valid(o_mfw_wr_req_valid),
      .i_wr_req_ready(i_mfw_wr_req_ready),
      .o_wr_req(o_mfw_wr_req),
      .o_wr_data_valid(o_mfw_wr_data_valid),
      .i_wr_data_ready(i_mfw_wr_data_ready),
      .o_wr_data(o_mfw_wr_data),
      .i_wr_rsp_valid(i_mfw_wr_rsp_valid),
      .i_wr_rsp(i_mfw_wr_rsp),
      .o_rows(mf_rows),
      .o_done(mf_done)
  );

  assign mf_desc_pop = mf_state_r == M_END && mf_cmd_ready;

  // completion and watermarks

  logic [  1:0] pix_finished_r;
  logic [  1:0] copy_finished_r;
  logic [  1:0] mf_finished_r;
  logic [Y_W:0] pix_wm_rows;
  logic [Y_W:0] copy_wm_rows;

  assign job_pop = job_valid && pix_finished_r != '0 && copy_finished_r != '0 && mf_finished_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_finished_r  <= '0;
      copy_finished_r <= '0;
      mf_finished_r   <= '0;
    end else begin
      pix_finished_r  <= pix_finished_r + 2'(pix_done) - 2'(job_pop);
      copy_finished_r <= copy_finished_r + 2'(copy_done) - 2'(job_pop);
      mf_finished_r   <= mf_finished_r + 2'(mf_done) - 2'(job_pop);
    end
  end

  // rows written by both writers
  assign pix_wm_rows  = pix_finished_r != '0 ? '1 : pix_rows;
  assign copy_wm_rows = copy_finished_r != '0 ? '1 : copy_rows;

  always_comb begin
    o_wm             = '0;
    o_wm.active      = job_valid;
    o_wm.job         = job_head;
    o_wm.sample_rows = pix_wm_rows < copy_wm_rows ? pix_wm_rows : copy_wm_rows;
    o_wm.mf_rows     = mf_finished_r != '0 ? '1 : mf_rows;
  end

  assign o_pic_done_valid = job_pop;
  assign o_pic_done       = job_head;

  // nv_axi records write errors and dropped beats, and the error manager sees a stall here
  assign o_err_valid      = 1'b0;
  assign o_err            = '0;

`ifndef SYNTHESIS
  property p_finished_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      pix_finished_r <= 2'd2 && copy_finished_r <= 2'd2 && mf_finished_r <= 2'd2;
  endproperty
  assert property (p_finished_bound);

  property p_mf_entries_bound;
    @(posedge i_clk) disable iff (!i_rst_n) mf_count_r <= 5'd16;
  endproperty
  assert property (p_mf_entries_bound);

  property p_pic_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) pic_push |-> pic_room;
  endproperty
  assert property (p_pic_push_room);
`endif

endmodule
