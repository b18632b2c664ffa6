module tb_nv_vdec_cover #(
  parameter int unsigned NUM_STREAMS = 16
) (
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_awvalid,
  input logic         i_awready,
  input logic [15:0]  i_awaddr,
  input logic         i_wvalid,
  input logic         i_wready,
  input logic [31:0]  i_wdata,
  input logic         i_arvalid,
  input logic         i_arready,
  input logic [15:0]  i_araddr,
  input logic         i_rvalid,
  input logic         i_rready,
  input logic [31:0]  i_rdata,
  input logic         i_m_arvalid,
  input logic         i_m_arready,
  input logic [3:0]   i_m_arid,
  input logic [39:0]  i_m_araddr,
  input logic [7:0]   i_m_arlen,
  input logic         i_m_rvalid,
  input logic         i_m_rready,
  input logic [3:0]   i_m_rid,
  input logic [255:0] i_m_rdata,
  input logic [1:0]   i_m_rresp,
  input logic         i_m_rlast,
  input int unsigned  i_nv12_pictures,
  input int unsigned  i_p010_pictures,
  input int unsigned  i_cropped_pictures
);

  import tb_nv_pkg::*;

  localparam int unsigned DESC_ID = 1;
  localparam longint unsigned DESC_END = BITS_REGION;

  // nv_hdr's UNSUPPORTED details: SPS width and height (9, 10) and the activation check against the job's
  // buffers (165) for the picture size, SPS luma and chroma bit depth (13, 14)
  localparam logic [7:0] DETAIL_WIDTH = 8'd9;
  localparam logic [7:0] DETAIL_HEIGHT = 8'd10;
  localparam logic [7:0] DETAIL_BUFFERS = 8'd165;
  localparam logic [7:0] DETAIL_DEPTH_LUMA = 8'd13;
  localparam logic [7:0] DETAIL_DEPTH_CHROMA = 8'd14;
  localparam int unsigned SOURCE_HDR = 2;
  localparam int unsigned SOURCE_JOB_LIMIT = 12;

  logic rst_n_r = 1'b0;
  logic [15:0] read_addr [$];
  logic [15:0] write_addr [$];
  logic [31:0] write_data [$];
  logic [31:0] comp_word [8];
  logic [31:0] err_word [6];

  longint unsigned desc_addr [$];
  int unsigned desc_beats [$];
  int unsigned reads_in_flight = 0;
  bit burst_open = 1'b0;
  logic [3:0] burst_id = '0;

  bit [NUM_STREAMS-1:0] streams_seen = '0;
  int last_poc [NUM_STREAMS];
  bit poc_valid [NUM_STREAMS];

  bit first;
  logic [15:0] addr;

  int unsigned nv12_seen = 0;
  int unsigned p010_seen = 0;
  int unsigned cropped_seen = 0;

  typedef enum int { NONE, BUFFER_SIZE, BIT_DEPTH } unsupported_e;

  // host register traffic
  covergroup cg_host with function sample(bit same_cycle, bit first_access, bit first_commit, bit reset_reads);
    same_cycle: coverpoint same_cycle {
      bins read_and_write = {1'b1};
    }
    first_access: coverpoint first_access {
      bins access = {1'b1};
    }
    first_commit: coverpoint first_commit {
      bins commit = {1'b1};
    }
    reset_reads: coverpoint reset_reads {
      bins in_flight = {1'b1};
    }
  endgroup

  covergroup cg_status with function sample(bit refused, bit dropped);
    refused: coverpoint refused {
      bins commit_refused = {1'b1};
    }
    dropped: coverpoint dropped {
      bins counted = {1'b1};
    }
  endgroup

  // completion records, at their COMP_POP
  covergroup cg_completion with function sample(logic [1:0] status, bit concealed, bit reordered, bit all_streams);
    status_kind: coverpoint status {
      bins decoded = {2'd0};
      bins no_picture = {2'd1};
      bins skipped_rasl = {2'd2};
      bins aborted = {2'd3};
    }
    concealment: coverpoint concealed {
      bins damaged_concealed = {1'b1};
    }
    reorder: coverpoint reordered {
      bins earlier_poc = {1'b1};
    }
    streams: coverpoint all_streams {
      bins every_stream = {1'b1};
    }
  endgroup

  // error records, at their ERR_POP
  covergroup cg_error with function sample(unsupported_e unsupported, bit job_limit);
    unsupported: coverpoint unsupported {
      bins buffer_size = {BUFFER_SIZE};
      bins bit_depth = {BIT_DEPTH};
    }
    job_limit: coverpoint job_limit {
      bins expired = {1'b1};
    }
  endgroup

  // master read data
  covergroup cg_read with function sample(bit interleaved);
    interleaved: coverpoint interleaved {
      bins other_id = {1'b1};
    }
  endgroup

  covergroup cg_descriptor with function sample(bit decerr, bit more, bit odd);
    decerr: coverpoint decerr {
      bins decerr = {1'b1};
    }
    more: coverpoint more {
      bins not_last = {1'b1};
    }
    start: coverpoint odd {
      bins odd = {1'b1};
    }
    layout: cross more, start;
  endgroup

  // pictures written out by the host model
  covergroup cg_output with function sample(bit p010);
    format: coverpoint p010 {
      bins nv12 = {1'b0};
      bins p010 = {1'b1};
    }
  endgroup

  covergroup cg_window with function sample(bit cropped);
    window: coverpoint cropped {
      bins cropped = {1'b1};
    }
  endgroup

  cg_host host_cover = new;
  cg_status status_cover = new;
  cg_completion completion_cover = new;
  cg_error error_cover = new;
  cg_read read_cover = new;
  cg_descriptor descriptor_cover = new;
  cg_output output_cover = new;
  cg_window window_cover = new;

  function automatic void completion_popped();
    logic [3:0] stream = comp_word[0][7:4];
    bit reordered = 1'b0;
    bit concealed = comp_word[0][2:1] == 2'd0 && comp_word[0][3] && comp_word[6][31:16] != 0;
    if (!comp_word[0][0]) return;
    if (comp_word[2][5]) poc_valid[stream] = 1'b0;
    if (comp_word[0][2:1] == 2'd0) begin
      reordered = poc_valid[stream] && $signed(comp_word[1]) < last_poc[stream];
      last_poc[stream] = $signed(comp_word[1]);
      poc_valid[stream] = 1'b1;
    end
    if (stream < NUM_STREAMS) streams_seen[stream] = 1'b1;
    completion_cover.sample(comp_word[0][2:1], concealed, reordered, &streams_seen);
  endfunction

  function automatic void error_popped();
    logic [3:0] err_class = err_word[0][4:1];
    logic [7:0] detail = err_word[0][23:16];
    logic [7:0] source = err_word[0][31:24];
    unsupported_e unsupported = NONE;
    if (!err_word[0][0]) return;
    if (err_class == 4'(ERR_UNSUPPORTED) && source == 8'(SOURCE_HDR)) begin
      if (detail inside {DETAIL_WIDTH, DETAIL_HEIGHT, DETAIL_BUFFERS}) unsupported = BUFFER_SIZE;
      if (detail inside {DETAIL_DEPTH_LUMA, DETAIL_DEPTH_CHROMA}) unsupported = BIT_DEPTH;
    end
    error_cover.sample(unsupported, source == 8'(SOURCE_JOB_LIMIT));
  endfunction

  always @(posedge i_clk) begin
    first = i_rst_n && !rst_n_r;
    host_cover.sample(i_rst_n && i_arvalid && i_arready && i_awvalid && i_awready && i_araddr[15:2] == i_awaddr[15:2],
                      first && (i_arvalid && i_arready || i_awvalid && i_awready),
                      first && i_awvalid && i_awready && i_wvalid && i_wready && i_awaddr[15:2] == REG_JOB_COMMIT[15:2],
                      !i_rst_n && rst_n_r && reads_in_flight > 0);
    rst_n_r <= i_rst_n;

    if (!i_rst_n) begin
      read_addr.delete();
      write_addr.delete();
      write_data.delete();
      desc_addr.delete();
      desc_beats.delete();
      reads_in_flight = 0;
      burst_open = 1'b0;
      streams_seen = '0;
      foreach (poc_valid[i]) poc_valid[i] = 1'b0;
    end else begin
      // register reads and writes, in handshake order
      if (i_arvalid && i_arready) read_addr.push_back(i_araddr);
      if (i_rvalid && i_rready && read_addr.size() > 0) begin
        addr = read_addr.pop_front();
        if (addr[15:2] == REG_STATUS[15:2]) status_cover.sample(i_rdata[25], 1'b0);
        if (addr[15:2] == REG_ERR_DROPPED[15:2]) status_cover.sample(1'b0, i_rdata != 0);
        if (addr >= REG_COMP_W0 && addr < REG_COMP_POP) comp_word[addr[4:2]] = i_rdata;
        if (addr >= REG_ERR_W0 && addr < REG_ERR_POP) err_word[addr[4:2]] = i_rdata;
      end
      if (i_awvalid && i_awready) write_addr.push_back(i_awaddr);
      if (i_wvalid && i_wready) write_data.push_back(i_wdata);
      while (write_addr.size() > 0 && write_data.size() > 0) begin
        addr = write_addr.pop_front();
        void'(write_data.pop_front());
        if (addr[15:2] == REG_COMP_POP[15:2]) completion_popped();
        if (addr[15:2] == REG_ERR_POP[15:2]) error_popped();
      end

      // master reads; a descriptor is told by its ID and the testbench's descriptor region
      if (i_m_rvalid && i_m_rready) begin
        read_cover.sample(burst_open && i_m_rid != burst_id);
        if (i_m_rlast && reads_in_flight > 0) reads_in_flight--;
        burst_open = !i_m_rlast;
        burst_id = i_m_rid;
        if (i_m_rid == 4'(DESC_ID) && desc_addr.size() > 0) begin
          if (desc_addr[0] >= DESC_REGION && desc_addr[0] < DESC_END)
            descriptor_cover.sample(i_m_rresp == 2'(RESP_DECERR), !i_m_rdata[96], i_m_rdata[0]);
          desc_addr[0] += 32;
          desc_beats[0]--;
          if (desc_beats[0] == 0) begin
            void'(desc_addr.pop_front());
            void'(desc_beats.pop_front());
          end
        end
      end
      if (i_m_arvalid && i_m_arready) begin
        reads_in_flight++;
        if (i_m_arid == 4'(DESC_ID)) begin
          desc_addr.push_back(longint'(i_m_araddr));
          desc_beats.push_back(int'(i_m_arlen) + 1);
        end
      end
    end

    // pictures written out by the host model
    while (nv12_seen < i_nv12_pictures) begin
      nv12_seen++;
      output_cover.sample(1'b0);
    end
    while (p010_seen < i_p010_pictures) begin
      p010_seen++;
      output_cover.sample(1'b1);
    end
    while (cropped_seen < i_cropped_pictures) begin
      cropped_seen++;
      window_cover.sample(1'b1);
    end
  end

endmodule
