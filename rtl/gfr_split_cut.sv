// Splitter cut stages

module gfr_split_cut
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type cut_t = gfr_rd_req_t,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned ENTRY_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Live settings
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,

    // Picked read, or a pending read to cut again
    input logic                     read_go,
    input logic                     recut_go,
    input logic [     STREAM_W-1:0] pick_stream,
    input logic [      ENTRY_W-1:0] pick_entry,
    input logic [       FUNC_W-1:0] pick_func,
    input logic                     pick_flush,
    input logic [   READ_LEN_W-1:0] pick_len,
    input logic [READ_BLOCKS_W-1:0] pick_nblocks,
    input logic                     pick_first,
    input logic                     pick_last,
    input logic [   DESC_LEN_W-1:0] pick_after,
    input logic [    TIMEOUT_W-1:0] pick_timeout,

    // Descriptors from the queues
    input logic                      pop_rd_valid,
    input logic       [STREAM_W-1:0] pop_rd_stream,
    input gfr_qdesc_t                pop_rd_desc,

    // Reads to the issue stages
    output logic       push_valid,
    output cut_t       push_read,
    output logic [1:0] cut_reads,

    // First cut of a descriptor, or a pending read cut again
    output logic                     fin_valid,
    output logic                     fin_recut,
    output logic [      STREAMS-1:0] fin_take_sel,
    output logic [      STREAMS-1:0] fin_recut_sel,
    output logic [      ENTRY_W-1:0] fin_entry,
    output logic [   READ_LEN_W-1:0] fin_len,
    output logic [   DESC_LEN_W-1:0] fin_after,
    output logic [READ_BLOCKS_W-1:0] fin_nblocks,
    output logic                     fin_first,
    output logic                     fin_last,
    output logic [  MRRS_CODE_W-1:0] fin_mrrs
);

  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DB_W = $clog2(DB);
  localparam int unsigned BLOCK_SHIFT = $clog2(CFG.block_bytes);
  localparam int unsigned SUM_W = DESC_LEN_W;
  localparam int unsigned HIGH_W = ADDR_W - SUM_W;
  localparam int PAGE_BYTES = 1 << PAGE_BITS;
  localparam logic [MRRS_CODE_W-1:0] MRRS_CODE_MAX = MRRS_CODE_W'($clog2(CFG.max_mrrs) - 7);

  function automatic logic [READ_BLOCKS_W-1:0] blocks_of(input logic [READ_LEN_W:0] span);
    return READ_BLOCKS_W'(span >> BLOCK_SHIFT) + READ_BLOCKS_W'(span[BLOCK_SHIFT-1:0] != '0);
  endfunction

  // Stage registers
  logic                                             p2_valid;
  logic                                             p2_recut;
  logic       [          STREAM_W-1:0]              p2_stream;
  logic       [           ENTRY_W-1:0]              p2_entry;
  logic       [            FUNC_W-1:0]              p2_func;
  logic                                             p2_flush;
  logic       [        READ_LEN_W-1:0]              p2_len;
  logic       [     READ_BLOCKS_W-1:0]              p2_nblocks;
  logic                                             p2_first;
  logic                                             p2_last;
  logic       [        DESC_LEN_W-1:0]              p2_after;
  logic       [         TIMEOUT_W-1:0]              p2_timeout;

  logic                                             p3_valid;
  logic                                             p3_recut;
  logic       [          STREAM_W-1:0]              p3_stream;
  logic       [           ENTRY_W-1:0]              p3_entry;
  logic       [            FUNC_W-1:0]              p3_func;
  logic                                             p3_flush;
  logic       [        READ_LEN_W-1:0]              p3_len;
  logic       [     READ_BLOCKS_W-1:0]              p3_nblocks;
  logic                                             p3_first;
  logic                                             p3_last;
  logic       [        DESC_LEN_W-1:0]              p3_rem;
  logic       [        DESC_LEN_W-1:0]              p3_off;
  logic       [         TIMEOUT_W-1:0]              p3_timeout;
  logic       [            ADDR_W-1:0]              p3_addr;
  logic                                             p3_irq;
  logic       [            USER_W-1:0]              p3_user;

  logic                                             p4_valid;
  logic       [          STREAM_W-1:0]              p4_stream;
  logic       [            FUNC_W-1:0]              p4_func;
  logic                                             p4_flush;
  logic       [        READ_LEN_W-1:0]              p4_len;
  logic       [     READ_BLOCKS_W-1:0]              p4_nblocks;
  logic                                             p4_first;
  logic                                             p4_last;
  logic       [              DB_W-1:0]              p4_out_pos;
  logic       [             SUM_W-1:0]              p4_addr_low;
  logic                                             p4_carry;
  logic       [            HIGH_W-1:0]              p4_addr_high;
  logic       [            HIGH_W-1:0]              p4_addr_high_up;
  logic       [              DB_W-1:0]              p4_desc_off;
  logic                                             p4_irq;
  logic       [            USER_W-1:0]              p4_user;
  logic       [         TIMEOUT_W-1:0]              p4_timeout;
  gfr_pi_t                                          p3_pi;
  gfr_pi_t                                          p4_pi;

  // Descriptor store
  // Each stream has four entries, used in turn. A stream holds at most three descriptors
  // between its pop and the read of its last cut, so a load never meets an entry in use.
  logic       [$bits(gfr_qdesc_t)-1:0]              desc_rdata;
  gfr_qdesc_t                                       stored_desc;
  logic                                             load_valid;
  logic       [          STREAM_W-1:0]              load_stream;
  gfr_qdesc_t                                       load_desc;
  logic       [           STREAMS-1:0][ENTRY_W-1:0] load_entry;

  gfr_ram_1r1w #(
      .WIDTH($bits(gfr_qdesc_t)),
      .DEPTH(STREAMS << ENTRY_W)
  ) u_desc_ram (
      .clk  (clk),
      .we   (load_valid),
      .waddr({load_stream, load_entry[load_stream]}),
      .wdata(load_desc),
      .re   (read_go || recut_go),
      .raddr({pick_stream, pick_entry}),
      .rdata(desc_rdata)
  );

  // Step the stream's entry at each load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_entry <= '0;
    end else if (load_valid) begin
      load_entry[load_stream] <= load_entry[load_stream] + ENTRY_W'(1);
    end
  end

  assign stored_desc = gfr_qdesc_t'(desc_rdata);

  // Offset of the read in its descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_recut <= 1'b0;
    end else begin
      p2_valid <= read_go;
      p2_recut <= recut_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go || recut_go) begin
      p2_stream  <= pick_stream;
      p2_entry   <= pick_entry;
      p2_func    <= pick_func;
      p2_flush   <= pick_flush;
      p2_len     <= pick_len;
      p2_nblocks <= pick_nblocks;
      p2_first   <= pick_first;
      p2_last    <= pick_last;
      p2_after   <= pick_after;
      p2_timeout <= pick_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_recut <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
      p3_recut <= p2_recut;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid || p2_recut) begin
      p3_stream  <= p2_stream;
      p3_entry   <= p2_entry;
      p3_func    <= p2_func;
      p3_flush   <= p2_flush;
      p3_len     <= p2_len;
      p3_nblocks <= p2_nblocks;
      p3_first   <= p2_first;
      p3_last    <= p2_last;
      p3_rem     <= p2_after + DESC_LEN_W'(p2_len);
      p3_off     <= stored_desc.length - p2_after - DESC_LEN_W'(p2_len);
      p3_timeout <= p2_timeout;
      p3_addr    <= stored_desc.addr;
      p3_irq     <= stored_desc.irq_on_done;
      p3_user    <= stored_desc.user;
      p3_pi      <= stored_desc.pi;
    end
  end

  // Low address bits
  logic [SUM_W:0] low_sum;

  assign low_sum = {1'b0, p3_addr[SUM_W-1:0]} + {1'b0, p3_off};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid) begin
      p4_stream       <= p3_stream;
      p4_func         <= p3_func;
      p4_flush        <= p3_flush;
      p4_len          <= p3_len;
      p4_nblocks      <= p3_nblocks;
      p4_first        <= p3_first;
      p4_last         <= p3_last;
      p4_out_pos      <= p3_off[DB_W-1:0];
      p4_addr_low     <= low_sum[SUM_W-1:0];
      p4_carry        <= low_sum[SUM_W];
      p4_addr_high    <= p3_addr[ADDR_W-1:SUM_W];
      p4_addr_high_up <= p3_addr[ADDR_W-1:SUM_W] + HIGH_W'(1);
      p4_desc_off     <= p3_addr[DB_W-1:0];
      p4_irq          <= p3_irq;
      p4_user         <= p3_user;
      p4_pi           <= p3_pi;
      p4_timeout      <= p3_timeout;
    end
  end

  // Page number and beat counts
  logic [READ_LEN_W:0] host_span;
  logic [READ_LEN_W:0] out_span;

  assign host_span = (READ_LEN_W + 1)'(p4_addr_low[DB_W-1:0]) + (READ_LEN_W + 1)'(p4_len);
  assign out_span  = (READ_LEN_W + 1)'(p4_out_pos) + (READ_LEN_W + 1)'(p4_len);

  always_comb begin
    push_read = '0;
    push_read.flush = p4_flush;
    push_read.stream[STREAM_W-1:0] = p4_stream;
    push_read.func[FUNC_W-1:0] = p4_func;
    // Take the high bits incremented a stage early, to keep the carry off a long add
    push_read.addr = {p4_carry ? p4_addr_high_up : p4_addr_high, p4_addr_low};
    push_read.length = p4_len;
    push_read.nblocks = p4_flush ? '0 : p4_nblocks;
    push_read.host_beats = HOST_BEATS_W'((host_span + (READ_LEN_W + 1)'(DB - 1)) >> DB_W);
    push_read.out_beats   = OUT_BEATS_W'(out_span >> DB_W) +
        OUT_BEATS_W'(p4_last && (out_span[DB_W-1:0] != '0));
    push_read.desc_off[DB_W-1:0] = p4_desc_off;
    push_read.desc_first = p4_first;
    push_read.desc_last = p4_last;
    push_read.irq_on_done = p4_irq;
    push_read.user = p4_user;
    push_read.pi = p4_pi;
    push_read.timeout_us = p4_timeout;
  end

  // Cut again after an MRRS change
  // The function's MRRS is looked up one stage early, with the stream, to keep the two table
  // reads off the cut. A cut made with an MRRS that changed in between records the code it
  // used, so the pick cuts it again.
  logic                   recut_hold_valid;
  logic [   STREAM_W-1:0] recut_hold_stream;
  logic [    ENTRY_W-1:0] recut_hold_entry;
  logic [  PAGE_BITS-1:0] recut_hold_low;
  logic [ DESC_LEN_W-1:0] recut_hold_rem;
  logic                   recut_hold_first;
  logic [MRRS_CODE_W-1:0] recut_hold_mrrs;
  logic [MRRS_CODE_W-1:0] load_mrrs;

  // First cut of a descriptor, or a cut again
  logic                   prep_valid;
  logic                   prep_recut;
  logic [   STREAM_W-1:0] prep_stream;
  logic [    ENTRY_W-1:0] prep_entry;
  logic [  PAGE_BITS-1:0] prep_low;
  logic [ DESC_LEN_W-1:0] prep_rem;
  logic                   prep_first;
  logic [MRRS_CODE_W-1:0] prep_mrrs;
  logic [ READ_LEN_W-1:0] prep_mrrs_bytes;
  logic [ READ_LEN_W-1:0] prep_to_edge;
  logic                   prep_last;

  assign prep_valid = load_valid || recut_hold_valid;
  assign prep_recut = !load_valid;
  assign prep_stream = load_valid ? load_stream : recut_hold_stream;
  assign prep_entry = load_valid ? load_entry[load_stream] : recut_hold_entry;
  assign prep_low = load_valid ? load_desc.addr[PAGE_BITS-1:0] : recut_hold_low;
  assign prep_rem = load_valid ? load_desc.length : recut_hold_rem;
  assign prep_first = load_valid || recut_hold_first;
  assign prep_mrrs = load_valid ? load_mrrs : recut_hold_mrrs;
  assign prep_mrrs_bytes = mrrs_bytes(prep_mrrs);
  assign prep_to_edge = prep_mrrs_bytes -
      READ_LEN_W'(prep_low & PAGE_BITS'(prep_mrrs_bytes - READ_LEN_W'(1)));
  assign prep_last = prep_rem <= DESC_LEN_W'(prep_to_edge);

  // Work out the bytes after the cut and its blocks a stage early
  // Both fan out to every stream's spots, so they leave registers.
  logic [   DESC_LEN_W-1:0] prep_after;
  logic [READ_BLOCKS_W-1:0] prep_edge_nblocks;
  logic [READ_BLOCKS_W-1:0] prep_tail_nblocks;

  assign prep_after = prep_last ? '0 : prep_rem - DESC_LEN_W'(prep_to_edge);
  assign prep_edge_nblocks = blocks_of(
      (READ_LEN_W + 1)'(prep_low[DB_W-1:0]) + (READ_LEN_W + 1)'(prep_to_edge)
  );
  assign prep_tail_nblocks = blocks_of(
      (READ_LEN_W + 1)'(prep_low[DB_W-1:0]) + (READ_LEN_W + 1)'(prep_rem[READ_LEN_W-1:0])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid       <= 1'b0;
      recut_hold_valid <= 1'b0;
    end else begin
      load_valid <= pop_rd_valid;
      if (p3_recut) begin
        recut_hold_valid <= 1'b1;
      end else if (!load_valid) begin
        recut_hold_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_rd_valid) begin
      load_stream <= pop_rd_stream;
      load_desc   <= pop_rd_desc;
      load_mrrs   <= func_cfg[stream_cfg[pop_rd_stream].func[FUNC_W-1:0]].mrrs;
    end
    if (p3_recut) begin
      recut_hold_stream <= p3_stream;
      recut_hold_entry  <= p3_entry;
      recut_hold_low    <= low_sum[PAGE_BITS-1:0];
      recut_hold_rem    <= p3_rem;
      recut_hold_first  <= p3_first;
      recut_hold_mrrs   <= func_cfg[stream_cfg[p3_stream].func[FUNC_W-1:0]].mrrs;
    end
  end

  // Finish the cut
  // The stream progress takes a first cut or a cut again through one-hot copies of the stream,
  // because decoding the index for every stream missed the clock on the way into its spots. The
  // stream index, the bytes left and the start lane only check the registered results.
  logic [  STREAM_W-1:0] fin_stream;
  logic [      DB_W-1:0] fin_low;
  logic [DESC_LEN_W-1:0] fin_rem;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid     <= 1'b0;
      fin_recut     <= 1'b0;
      fin_take_sel  <= '0;
      fin_recut_sel <= '0;
    end else begin
      fin_valid     <= prep_valid;
      fin_recut     <= prep_recut;
      fin_take_sel  <= (prep_valid && !prep_recut) ? STREAMS'(1) << prep_stream : '0;
      fin_recut_sel <= (prep_valid && prep_recut) ? STREAMS'(1) << prep_stream : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      fin_stream  <= prep_stream;
      fin_entry   <= prep_entry;
      fin_low     <= prep_low[DB_W-1:0];
      fin_rem     <= prep_rem;
      fin_len     <= prep_last ? prep_rem[READ_LEN_W-1:0] : prep_to_edge;
      fin_after   <= prep_after;
      fin_nblocks <= prep_last ? prep_tail_nblocks : prep_edge_nblocks;
      fin_last    <= prep_last;
      fin_first   <= prep_first;
      fin_mrrs    <= prep_mrrs;
    end
  end

  assign push_valid = p4_valid;
  assign cut_reads  = 2'(p2_valid) + 2'(p3_valid) + 2'(p4_valid);

`ifndef SYNTHESIS
  a_mrrs_range :
  assert property (@(posedge clk) disable iff (!rst_n) prep_valid |-> prep_mrrs <= MRRS_CODE_MAX)
  else $error("gfr_req_splitter: MRRS code %0d past the build's largest", prep_mrrs);

  a_read_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_valid |-> (int'(p4_addr_low[PAGE_BITS-1:0]) + int'(p4_len) <= PAGE_BYTES) &&
      (p4_len != '0))
  else
    $error(
        "gfr_req_splitter: read of %0d bytes at %h crosses a page",
        p4_len,
        p4_addr_low[PAGE_BITS-1:0]
    );

  a_inner_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_valid && !p4_first |-> p4_addr_low[DB_W-1:0] == '0)
  else $error("gfr_req_splitter: inner read of stream %0d starts off a beat", p4_stream);

  a_blocks_match :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid |-> p4_nblocks == blocks_of(
      host_span
  ))
  else
    $error(
        "gfr_req_splitter: reserved %0d blocks for a read that needs %0d",
        p4_nblocks,
        blocks_of(
            host_span
        )
    );

  a_fin_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fin_take_sel == ((fin_valid && !fin_recut) ? STREAMS'(1) << fin_stream : '0)) &&
      (fin_recut_sel == ((fin_valid && fin_recut) ? STREAMS'(1) << fin_stream : '0)))
  else $error("gfr_split_cut: one-hot stream of the cut disagrees with stream %0d", fin_stream);

  a_fin_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> fin_after == fin_rem - DESC_LEN_W'(fin_len))
  else $error("gfr_split_cut: bytes after the cut of stream %0d are off", fin_stream);

  a_fin_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> fin_nblocks == blocks_of(
      (READ_LEN_W + 1)'(fin_low) + (READ_LEN_W + 1)'(fin_len)
  ))
  else $error("gfr_split_cut: blocks of the cut of stream %0d are off", fin_stream);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_go && recut_go))
  else $error("gfr_split_cut: read and cut again in one cycle");
`endif

endmodule
