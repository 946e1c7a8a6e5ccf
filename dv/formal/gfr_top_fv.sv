// Top-level proof harness

module gfr_top_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG        = GFR_CFG_FORMAL,
    localparam int unsigned DATA_BITS  = CFG.data_bytes * 8,
    localparam int unsigned DATA_BYTES = CFG.data_bytes
) (
    input logic clk,

    // Producer
    input logic      s_desc_tvalid,
    input gfr_desc_t s_desc_tdata,

    // Controller and completer
    input logic                   rd_req_ready,
    input logic [NP_CREDIT_W-1:0] np_credit_limit,
    input logic                   cpl_valid,
    input gfr_cpl_hdr_t           cpl_hdr,
    input logic [  DATA_BITS-1:0] cpl_data,
    input logic                   cpl_last,

    // Consumer
    input logic                    m_axis_tready,
    input logic                    credit_valid,
    input logic [     TDEST_W-1:0] credit_stream,
    input logic [CREDIT_RET_W-1:0] credit_count,

    // Register driver
    input logic        s_axil_awvalid,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rready
);

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  assign rst_n = reset_count == 2'd2;

  // Design outputs
  logic                  s_desc_tready;
  logic                  rd_req_valid;
  gfr_rd_req_t           rd_req;
  logic                  cpl_ready;
  logic                  m_axis_tvalid;
  logic [ DATA_BITS-1:0] m_axis_tdata;
  logic [DATA_BYTES-1:0] m_axis_tkeep;
  logic                  m_axis_tlast;
  logic [   TDEST_W-1:0] m_axis_tdest;
  gfr_eg_user_t          m_axis_tuser;
  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_arready;
  logic                  s_axil_bvalid;

  // Inputs as the design sees them
  // With GFR_ENABLE_START the harness itself enables both functions and both streams after
  // initialization, with every other input idle, and lets the free inputs through only then.
  // GFR_READ_START goes on to return credits and offer one descriptor, and opens the inputs once
  // its read request has been sent.
  logic                    inputs_open;
  logic                    enables_done;
  logic                    design_desc_valid;
  gfr_desc_t               design_desc;
  logic                    design_rd_ready;
  logic [ NP_CREDIT_W-1:0] design_limit;
  logic                    design_cpl_valid;
  logic                    design_credit_valid;
  logic [     TDEST_W-1:0] design_credit_stream;
  logic [CREDIT_RET_W-1:0] design_credit_count;
  logic        design_awvalid;
  logic [15:0] design_awaddr;
  logic        design_wvalid;
  logic [31:0] design_wdata;
  logic [ 3:0] design_wstrb;
  logic        design_bready;
  logic        design_arvalid;

`ifdef GFR_ENABLE_START
  localparam int unsigned ENABLE_WRITES = 4;
  localparam logic [ENABLE_WRITES-1:0][15:0] ENABLE_ADDR = {
    16'h4020, 16'h4000, 16'h1080, 16'h1000
  };

  logic [2:0] enable_count;
  logic       enable_taken;

  // Write the enables back to back, one after each response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_count <= '0;
      enable_taken <= 1'b0;
    end else if (!enables_done) begin
      if (!enable_taken && s_axil_awready && s_axil_wready) begin
        enable_taken <= 1'b1;
      end
      if (enable_taken && s_axil_bvalid) begin
        enable_taken <= 1'b0;
        enable_count <= enable_count + 3'd1;
      end
    end
  end

  assign enables_done = enable_count == 3'(ENABLE_WRITES);
`else
  assign enables_done = 1'b1;
`endif

`ifdef GFR_READ_START
  localparam logic                    START_STREAM = 1'b0;
  localparam logic [      ADDR_W-1:0] START_ADDR = ADDR_W'('h2a5);
  localparam logic [            31:0] START_LENGTH = 32'd40;
  localparam logic [CREDIT_RET_W-1:0] START_CREDITS = CREDIT_RET_W'(2);
  localparam logic [ NP_CREDIT_W-1:0] START_LIMIT = NP_CREDIT_W'(1);

  logic credit_given;
  logic start_desc_taken;
  logic start_read_sent;

  // Return credits and offer the descriptor, then wait for its read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_given     <= 1'b0;
      start_desc_taken <= 1'b0;
      start_read_sent  <= 1'b0;
    end else if (enables_done && !inputs_open) begin
      credit_given <= 1'b1;
      if (s_desc_tready) begin
        start_desc_taken <= 1'b1;
      end
      if (rd_req_valid) begin
        start_read_sent <= 1'b1;
      end
    end
  end

  assign inputs_open = start_read_sent;
`else
  assign inputs_open = enables_done;
`endif

  always_comb begin
    design_desc_valid    = inputs_open && s_desc_tvalid;
    design_desc          = s_desc_tdata;
    design_rd_ready      = rd_req_ready;
    design_limit         = np_credit_limit;
    design_cpl_valid     = inputs_open && cpl_valid;
    design_credit_valid  = inputs_open && credit_valid;
    design_credit_stream = credit_stream;
    design_credit_count  = credit_count;
    design_arvalid       = inputs_open && s_axil_arvalid;
    design_awvalid      = s_axil_awvalid;
    design_awaddr       = s_axil_awaddr;
    design_wvalid       = s_axil_wvalid;
    design_wdata        = s_axil_wdata;
    design_wstrb        = s_axil_wstrb;
    design_bready       = s_axil_bready;
`ifdef GFR_ENABLE_START
    if (!inputs_open) begin
      design_awvalid = !enables_done && !enable_taken;
      design_awaddr  = ENABLE_ADDR[enable_count[1:0]];
      design_wvalid  = !enables_done && !enable_taken;
      design_wdata   = 32'd1;
      design_wstrb   = 4'hf;
      design_bready  = 1'b1;
    end
`endif
`ifdef GFR_READ_START
    if (!inputs_open) begin
      design_rd_ready = 1'b1;
      design_limit    = START_LIMIT;
    end
    if (enables_done && !inputs_open) begin
      design_credit_valid  = !credit_given;
      design_credit_stream = TDEST_W'(START_STREAM);
      design_credit_count  = START_CREDITS;
      design_desc_valid    = !start_desc_taken;
      design_desc          = '0;
      design_desc.addr     = START_ADDR;
      design_desc.length   = START_LENGTH;
      design_desc.stream   = 8'(START_STREAM);
    end
`endif
  end

  gfr_top #(
      .BUILD(BUILD_FORMAL)
  ) u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_desc_tvalid  (design_desc_valid),
      .s_desc_tready  (s_desc_tready),
      .s_desc_tdata   (design_desc),
      .desc_ret_valid (),
      .desc_ret_stream(),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (design_rd_ready),
      .rd_req         (rd_req),
      .np_credit_limit(design_limit),
      .cpl_valid      (design_cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_hdr        (cpl_hdr),
      .cpl_data       (cpl_data),
      .cpl_last       (cpl_last),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser),
      .credit_valid   (design_credit_valid),
      .credit_stream  (design_credit_stream),
      .credit_count   (design_credit_count),
      .s_axil_awvalid (design_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (design_awaddr),
      .s_axil_wvalid  (design_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (design_wdata),
      .s_axil_wstrb   (design_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (design_bready),
      .s_axil_bresp   (),
      .s_axil_arvalid (design_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (),
      .s_axil_rresp   (),
      .irq_func       (),
      .irq_global     ()
  );

  // Previous cycle of every held interface
  logic                   past_valid = 1'b0;
  logic                   past_desc_wait;
  gfr_desc_t              past_desc;
  logic                   past_aw_wait;
  logic [           15:0] past_awaddr;
  logic                   past_w_wait;
  logic [           31:0] past_wdata;
  logic [            3:0] past_wstrb;
  logic                   past_ar_wait;
  logic [           15:0] past_araddr;
  logic                   past_cpl_wait;
  gfr_cpl_hdr_t           past_hdr;
  logic                   past_last;
  logic [NP_CREDIT_W-1:0] past_limit;

  always_ff @(posedge clk) begin
    past_valid     <= 1'b1;
    past_desc_wait <= design_desc_valid && !s_desc_tready;
    past_desc      <= design_desc;
    past_aw_wait   <= design_awvalid && !s_axil_awready;
    past_awaddr    <= design_awaddr;
    past_w_wait    <= design_wvalid && !s_axil_wready;
    past_wdata     <= design_wdata;
    past_wstrb     <= design_wstrb;
    past_ar_wait   <= design_arvalid && !s_axil_arready;
    past_araddr    <= s_axil_araddr;
    past_cpl_wait  <= design_cpl_valid && !cpl_ready;
    past_hdr       <= cpl_hdr;
    past_last      <= cpl_last;
    past_limit     <= design_limit;
  end

  // Count requests sent, as the controller does
  logic [NP_CREDIT_W-1:0] sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (rd_req_valid && design_rd_ready) begin
      sent <= sent + NP_CREDIT_W'(1);
    end
  end

  // Track completion packets
  logic       in_packet;
  logic [7:0] beats_left;
  logic [7:0] first_beats;

  assign first_beats = (cpl_hdr.length_dw == '0) ? 8'd1 : 8'((cpl_hdr.length_dw + 11'd7) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beats_left <= '0;
    end else if (design_cpl_valid && cpl_ready) begin
      if (!in_packet) begin
        in_packet  <= !cpl_last;
        beats_left <= first_beats - 8'd1;
      end else begin
        in_packet  <= !cpl_last;
        beats_left <= beats_left - 8'd1;
      end
    end
  end

  // Hold every valid until its ready, with its payload stable
  always_comb begin
    if (past_valid && rst_n) begin
      if (past_desc_wait) begin
        desc_held : assume (design_desc_valid && (design_desc == past_desc));
      end
      if (past_aw_wait) begin
        aw_held : assume (design_awvalid && (design_awaddr == past_awaddr));
      end
      if (past_w_wait) begin
        w_held : assume (design_wvalid && (design_wdata == past_wdata) && (design_wstrb == past_wstrb));
      end
      if (past_ar_wait) begin
        ar_held : assume (design_arvalid && (s_axil_araddr == past_araddr));
      end
      if (past_cpl_wait) begin
        cpl_held : assume (design_cpl_valid && (cpl_hdr == past_hdr) && (cpl_last == past_last));
      end
    end
  end

  // Legal completion headers and framing
  always_comb begin
    if (design_cpl_valid && !in_packet) begin
      byte_count_range : assume ((cpl_hdr.byte_count >= 13'd1) && (cpl_hdr.byte_count <= 13'd4096));
      length_range : assume (cpl_hdr.length_dw <= 11'd1024);
      first_framing : assume (cpl_last == (first_beats == 8'd1));
    end
    if (design_cpl_valid && in_packet) begin
      next_framing : assume (cpl_last == (beats_left == 8'd1));
    end
  end

  // Cumulative NP credit limit, counted modulo 256
  always_comb begin
    limit_window : assume (8'(design_limit - sent) <= 8'd128);
    if (past_valid && rst_n) begin
      limit_steps : assume ((design_limit == past_limit) ||
                            (design_limit == past_limit + NP_CREDIT_W'(1)));
    end
  end

  // Credit returns of 1 to 255 beats
  always_comb begin
    if (design_credit_valid) begin
      credit_range : assume (design_credit_count != '0);
    end
  end

  // Symbolic byte, fixed from the start: a stream, a byte offset and the memory's value at the
  // byte's host address
  logic                  track_stream;
  logic [DESC_LEN_W-1:0] track_offset;
  logic [           7:0] track_value;

`ifdef GFR_READ_START
  assign track_stream = START_STREAM;
`else
  always_ff @(posedge clk) begin
    track_stream <= track_stream;
  end
`endif

  always_ff @(posedge clk) begin
    track_offset <= track_offset;
    track_value  <= track_value;
  end

  // Stop register writes once a descriptor of the stream is offered, so no reset or disable can
  // drop or cut the descriptor followed
  logic desc_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_offered <= 1'b0;
    end else if (design_desc_valid && (design_desc.stream == 8'(track_stream))) begin
      desc_offered <= 1'b1;
    end
  end

  always_comb begin
    if (desc_offered || (design_desc_valid && (design_desc.stream == 8'(track_stream)))) begin
      writes_stopped : assume (!design_awvalid && !design_wvalid);
    end
  end

  // Follow the first descriptor queued on the stream
  logic                  track_queued;
  logic [    ADDR_W-1:0] track_base;
  logic [    ADDR_W-1:0] track_addr;
  logic [DESC_LEN_W-1:0] track_length;
  logic                  queue_push;
  gfr_desc_t             queue_desc;

  assign queue_push = u_top.u_desc_intake.push &&
      (u_top.u_desc_intake.decide_stream == 1'(track_stream));
  assign queue_desc = u_top.u_desc_intake.decide_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_queued <= 1'b0;
    end else if (queue_push && !track_queued) begin
      track_queued <= 1'b1;
      track_base   <= queue_desc.addr;
      track_length <= queue_desc.length[DESC_LEN_W-1:0];
    end
  end

  assign track_addr = track_base + ADDR_W'(track_offset);

  always_comb begin
    if (queue_push && !track_queued) begin
      offset_inside : assume (32'(track_offset) < queue_desc.length);
    end
`ifdef GFR_READ_START
    // The descriptor was queued before the start, whose state leaves the offset free
    offset_kept : assume (32'(track_offset) < START_LENGTH);
`endif
  end

  // Record the address and length of every tag's last request
  logic [CFG.tags-1:0][ADDR_W-1:0] tag_addr;
  logic [CFG.tags-1:0][READ_LEN_W-1:0] tag_length;

  always_ff @(posedge clk) begin
    if (rd_req_valid && design_rd_ready) begin
      tag_addr[rd_req.tag[2:0]]   <= rd_req.addr;
      tag_length[rd_req.tag[2:0]] <= rd_req.length;
    end
  end

  // Give the followed byte its value in every completion that carries its address
  logic [    ADDR_W-1:0] cpl_base;
  logic [    ADDR_W-1:0] cpl_base_q;
  logic [           2:0] cpl_tag_idx;
  logic [    ADDR_W-1:0] byte_pos;
  logic [           7:0] beat_index;
  logic [           1:0] first_shift;
  logic [           1:0] first_shift_q;

  assign cpl_tag_idx = cpl_hdr.tag[2:0];
  assign cpl_base = tag_addr[cpl_tag_idx] + ADDR_W'(tag_length[cpl_tag_idx]) -
      ADDR_W'(cpl_hdr.byte_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (design_cpl_valid && cpl_ready) begin
      beat_index <= cpl_last ? 8'd0 : beat_index + 8'd1;
      if (!in_packet) begin
        cpl_base_q    <= cpl_base;
        first_shift_q <= cpl_hdr.lower_addr[1:0];
      end
    end
  end

  assign first_shift = in_packet ? first_shift_q : cpl_hdr.lower_addr[1:0];
  assign byte_pos = track_addr - (in_packet ? cpl_base_q : cpl_base) + ADDR_W'(first_shift);

  always_comb begin
    if (design_cpl_valid && track_queued && (byte_pos[ADDR_W-1:5] == ADDR_W'(beat_index)) &&
        (byte_pos < ADDR_W'(4096 + 4))) begin
      memory_value : assume (cpl_data[8*byte_pos[4:0]+:8] == track_value);
    end
  end

  // Find the byte on the output
  logic [7:0] out_desc;
  logic [DESC_LEN_W-1:0] out_beat;
  logic       out_fire;
  logic       out_here;
  logic       byte_ok;
  logic       frame_ok;
  logic [DESC_LEN_W-1:0] last_beat;
  logic [DATA_BYTES-1:0] last_keep;

  assign out_fire  = m_axis_tvalid && m_axis_tready && (m_axis_tdest == TDEST_W'(track_stream));
  assign out_here  = out_fire && track_queued && (out_desc == 8'd0);
  assign last_beat = (track_length - DESC_LEN_W'(1)) >> 5;
  assign last_keep = {DATA_BYTES{1'b1}} >> (DATA_BYTES - 1 - int'((track_length - 1) & 31));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_desc <= '0;
      out_beat <= '0;
    end else if (out_fire) begin
      out_desc <= m_axis_tlast ? out_desc + 8'd1 : out_desc;
      out_beat <= m_axis_tlast ? '0 : out_beat + DESC_LEN_W'(1);
    end
  end

  // Check the byte at its place, and the beats of its descriptor
  always_comb begin
    byte_ok  = 1'b1;
    frame_ok = 1'b1;
    if (out_here && (out_beat == (track_offset >> 5))) begin
      byte_ok = m_axis_tkeep[track_offset[4:0]] &&
          ((m_axis_tuser.err > ERR_POISON) ||
           (m_axis_tdata[8*track_offset[4:0]+:8] == track_value));
    end
    if (out_here) begin
      frame_ok = m_axis_tlast ? ((out_beat == last_beat) && (m_axis_tkeep == last_keep)) :
          ((out_beat < last_beat) && (m_axis_tkeep == '1));
    end
    if (out_fire && !track_queued) begin
      frame_ok = 1'b0;
    end
  end

  // Check the byte
  // A fault is also kept in a register, so a run that checks only its last step still sees a
  // fault of any earlier step. Every harness assumption can be met in every later step, so no
  // fault can hide behind a run that could not be continued.
`ifdef GFR_BYTE
  logic byte_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      byte_fault <= 1'b0;
    end else if (!(byte_ok && frame_ok)) begin
      byte_fault <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      p1_byte_once : assert (byte_ok && frame_ok && !byte_fault);
    end
  end
`endif

  // Show how deep a stage lies, as a failure of its negation
`ifdef GFR_REACH_REQUEST
  always_comb begin
    if (rst_n) begin
      reach_request : assert (!(rd_req_valid && design_rd_ready));
    end
  end
`endif

`ifdef GFR_REACH_OUTPUT
  logic output_reached;

  assign output_reached = out_here && (out_beat == (track_offset >> 5));

  always_comb begin
    if (rst_n) begin
`ifdef GFR_READ_START
      reach_read : assert (!output_reached);
`else
      reach_output : assert (!output_reached);
`endif
    end
  end

  // Steer the reach run to one short read that completes cleanly. These rules narrow only the
  // search for the output beat, never the byte check, whose inputs stay free.
  always_comb begin
    reach_quiet : assume (!design_arvalid && design_bready && (design_wstrb == 4'hf) &&
                          design_rd_ready && m_axis_tready);
    if (design_desc_valid) begin
      reach_short : assume ((design_desc.stream == 8'(track_stream)) &&
                            (design_desc.length <= 32'(DATA_BYTES)));
    end
    if (design_cpl_valid) begin
      reach_clean : assume ((cpl_hdr.status == CPL_SC) && !cpl_hdr.poisoned && cpl_last);
    end
`ifdef GFR_ENABLE_START
    if (inputs_open) begin
      reach_no_writes : assume (!design_awvalid && !design_wvalid);
    end
`endif
  end
`endif

  // Keep every port closed until initialization has ended
`ifdef GFR_INIT
  always_comb begin
    if (!u_top.init_done) begin
      init_ports_closed : assert (!s_desc_tready && !cpl_ready && !s_axil_awready &&
                                  !s_axil_wready && !s_axil_arready && !rd_req_valid &&
                                  !m_axis_tvalid);
    end
  end
`endif

  // Ignore credit returns until initialization has ended
`ifdef GFR_INIT_CREDITS
  always_comb begin
    if (!u_top.init_done) begin
      init_credits_ignored : assert (!u_top.u_release_seq.u_credits.return_valid &&
                                     (u_top.u_release_seq.u_credits.credits == '0));
    end
  end
`endif

  // Keep the completion ready once initialization has ended
`ifdef GFR_READY
  logic ready_seen;
  logic units_ready;

  always_ff @(posedge clk) begin
    ready_seen <= cpl_ready && u_top.rst_sync_n;
  end

  assign units_ready = u_top.intake_init_done && u_top.tag_init_done && u_top.alloc_init_done &&
      u_top.check_init_done && u_top.sb_init_done && u_top.rel_init_done &&
      u_top.eg_init_done && u_top.tmo_init_done;

  always_comb begin
    if (u_top.rst_sync_n) begin
      p3_cpl_ready_kept : assert (!ready_seen || cpl_ready);
      ready_units_done : assert (!u_top.init_done || units_ready);
    end
  end
`endif

endmodule
