// Splitter reads held per stream

module gfr_split_count
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter int unsigned CUT_DEPTH = 8,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,

    // Read picked in the second stage
    input logic               read_go,
    input logic               pick_flush,
    input logic [STREAMS-1:0] pick_gnt,

    // Broadcast of the splitter's own output register
    input logic                      convert_pending,
    input logic       [STREAM_W-1:0] convert_stream,
    input logic                      issue_valid,
    // Only the stream and the kind of a broadcast are needed here
    // verilator lint_off UNUSEDSIGNAL
    input gfr_issue_t                issue,
    // verilator lint_on UNUSEDSIGNAL

    // Reissues, cancels and drops
    input logic                        reissue_valid,
    // Only the stream of a reissue is needed here
    // verilator lint_off UNUSEDSIGNAL
    input gfr_reissue_t                reissue,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        cancel_valid,
    input logic                        cancel_flush,
    input logic         [STREAM_W-1:0] cancel_stream,
    input logic                        ri_drop_valid,
    input logic         [STREAM_W-1:0] ri_drop_stream,

    // Slot and function frees
    input logic                            slot_free_valid,
    // The slot, function and tag flag of a freed read are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input gfr_slot_free_t                  slot_free,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            func_free_valid,
    input logic           [MAX_FUNC_W-1:0] func_free_func,

    // Per-stream results
    output logic [STREAMS-1:0] flush_room,
    output logic [STREAMS-1:0] reads_held
);

  localparam int unsigned FLUSH_LIMIT = 2;
  localparam int unsigned FLUSH_COUNT_W = 5;
  localparam int unsigned STREAM_BUSY_W = $clog2(CFG.tags + CUT_DEPTH + 16);

  logic [STREAMS-1:0][FLUSH_COUNT_W-1:0] flush_count;
  logic [STREAMS-1:0][STREAM_BUSY_W-1:0] stream_busy_count;

  // Flush room per stream
  // A read turned into a flush in this cycle raises the count in the next cycle, before a flush
  // read picked now is counted. Count it against the limit here, or the stream could be cut a
  // third flush read.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic converting;
      converting = convert_pending && (convert_stream == STREAM_W'(s));
      flush_room[s] = (32'(flush_count[s]) + 32'(converting)) < FLUSH_LIMIT;
    end
  end

  // Flush reads and held reads per stream
  // A flush read counts from its pick until its slot is freed. A normal read turned into a
  // flush broadcast at the output register counts from its broadcast, because its slot is
  // freed as a flush read too. The busy count covers every read that holds or will hold a
  // tag and every queued reissue, until it is broadcast or dropped.
  logic                issue_converted;
  logic                issue_held;
  logic [STREAM_W-1:0] issue_stream;

  assign issue_stream = issue.stream[STREAM_W-1:0];
  assign issue_converted = issue_valid && issue.flush && issue.has_tag && !issue.reissue;
  assign issue_held = issue_valid && issue.has_tag;

  // Count a cancel one cycle late, to keep the queue head's function lookup off the counts. The
  // count then stays busy one cycle longer, which only delays a halt clear.
  logic                cancel_count_q;
  logic [STREAM_W-1:0] cancel_count_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_count_q        <= 1'b0;
      cancel_count_stream_q <= '0;
    end else begin
      cancel_count_q        <= cancel_valid && !cancel_flush;
      cancel_count_stream_q <= cancel_stream;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count       <= '0;
      stream_busy_count <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic add_pick;
        logic add_converted;
        logic sub_free;
        logic add_read;
        logic add_reissue;
        logic sub_issue;
        logic sub_cancel;
        logic sub_drop;
        logic freed;

        add_pick = read_go && pick_flush && pick_gnt[s];
        add_converted = issue_converted && (issue_stream == STREAM_W'(s));
        sub_free = slot_free_valid && slot_free.flush &&
            (slot_free.stream[STREAM_W-1:0] == STREAM_W'(s));
        freed = func_free_valid && (func_free_func == MAX_FUNC_W'(stream_cfg[s].func[FUNC_W-1:0]));
        if (freed) begin
          flush_count[s] <= '0;
        end else begin
          flush_count[s] <= flush_count[s] + FLUSH_COUNT_W'(add_pick) +
              FLUSH_COUNT_W'(add_converted) - FLUSH_COUNT_W'(sub_free);
        end

        add_read = read_go && !pick_flush && pick_gnt[s];
        add_reissue = reissue_valid && (reissue.stream[STREAM_W-1:0] == STREAM_W'(s));
        sub_issue = issue_held && (issue_stream == STREAM_W'(s));
        sub_cancel = cancel_count_q && (cancel_count_stream_q == STREAM_W'(s));
        sub_drop = ri_drop_valid && (ri_drop_stream == STREAM_W'(s));
        stream_busy_count[s] <= stream_busy_count[s] + STREAM_BUSY_W'(add_read) +
            STREAM_BUSY_W'(add_reissue) - STREAM_BUSY_W'(sub_issue) -
            STREAM_BUSY_W'(sub_cancel) - STREAM_BUSY_W'(sub_drop);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      reads_held[s] = stream_busy_count[s] != '0;
    end
  end

`ifndef SYNTHESIS
  a_convert_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      convert_pending == issue_converted &&
      (!convert_pending || convert_stream == issue_stream))
  else $error("gfr_split_count: flush conversion flag differs from the broadcast");

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_flush_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_go && pick_flush && pick_gnt[s] |-> flush_count[s] < FLUSH_COUNT_W'(FLUSH_LIMIT))
    else $error("gfr_split_count: stream %0d cut a third flush read", s);

    a_flush_free_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_free_valid && slot_free.flush && (slot_free.stream[STREAM_W-1:0] == STREAM_W'(s)) |->
        flush_count[s] != '0)
    else $error("gfr_split_count: flush slot of stream %0d freed that was never counted", s);

    a_busy_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) stream_busy_count[s] != '1)
    else $error("gfr_split_count: busy count of stream %0d wrapped", s);
  end
`endif

endmodule
