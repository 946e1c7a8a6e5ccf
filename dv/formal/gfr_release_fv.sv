// Release sequencer proof harness

module gfr_release_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG        = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS    = CFG.streams,
    localparam int unsigned FUNCS      = CFG.funcs,
    localparam int unsigned SLOT_W     = clog2_min1(CFG.tags),
    localparam int unsigned STREAM_W   = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W     = clog2_min1(FUNCS),
    localparam int unsigned WEIGHT_MAX = 1,
    localparam int unsigned BEATS_MAX  = 3,
    localparam int unsigned CREDIT_MAX = 7
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [  FUNCS-1:0][WEIGHT_W-1:0] func_weight,
    input logic [STREAMS-1:0][  FUNC_W-1:0] stream_func,
    input logic [  FUNCS-1:0]               func_quiesce,
    input logic [STREAMS-1:0]               stream_open,

    // Splitter, scoreboard and checker
    input logic                   issue_valid,
    input logic                   issue_reissue,
    input logic                   issue_flush,
    input logic                   issue_has_tag,
    input logic [     SLOT_W-1:0] issue_slot,
    input logic [   STREAM_W-1:0] issue_stream,
    input logic [OUT_BEATS_W-1:0] issue_beats,
    input logic                   issue_first,
    input logic                   early_valid,
    input logic [     SLOT_W-1:0] early_slot,
    input logic                   done_valid,
    input logic [     SLOT_W-1:0] done_slot,
    input logic [      ERR_W-1:0] done_err,

    // Consumer and egress
    input logic                    credit_valid,
    input logic [    STREAM_W-1:0] credit_stream,
    input logic [CREDIT_RET_W-1:0] credit_count,
    input logic                    grant_ready,
    input logic                    eg_done_valid,
    input logic [      SLOT_W-1:0] eg_done_slot,

    // Reconfiguration
    input logic              func_free_valid,
    input logic [FUNC_W-1:0] func_free_func
);

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  // Hold the stream to function map, and keep weights small so the bound stays short
  logic [STREAMS-1:0][FUNC_W-1:0] stream_func_held;

  always_ff @(posedge clk) begin
    stream_func_held <= stream_func;
  end

  always_comb begin
    if (!first) begin
      stream_func_stable : assume (stream_func == stream_func_held);
    end
    for (int unsigned f = 0; f < FUNCS; f++) begin
      assume (32'(func_weight[f]) <= WEIGHT_MAX);
    end
  end

  // Keep reads short and the consumer buffer small, which bounds every count of the proof
  logic [STREAMS-1:0][CREDIT_W-1:0] stream_credits;
  logic                             credit_pending;
  logic [       STREAM_W-1:0]       credit_pending_stream;
  logic [   CREDIT_RET_W-1:0]       credit_pending_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending        <= 1'b0;
      credit_pending_stream <= '0;
      credit_pending_count  <= '0;
    end else begin
      credit_pending        <= credit_valid;
      credit_pending_stream <= credit_stream;
      credit_pending_count  <= credit_count;
    end
  end

  always_comb begin
    if (issue_valid) begin
      assume (32'(issue_beats) <= BEATS_MAX);
    end
    if (credit_valid) begin
      assume (32'(stream_credits[credit_stream]) + 32'(credit_count) +
          ((credit_pending && (credit_pending_stream == credit_stream)) ?
           32'(credit_pending_count) : 0) <= CREDIT_MAX);
    end
  end

  // Build the port structures
  gfr_func_cfg_t   [  FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg;
  gfr_issue_t                    issue;
  gfr_early_t                    early;
  gfr_done_t                     done;
  gfr_eg_done_t                  eg_done;

  always_comb begin
    func_cfg   = '0;
    stream_cfg = '0;
    for (int unsigned f = 0; f < FUNCS; f++) begin
      func_cfg[f].enable = 1'b1;
      func_cfg[f].weight = func_weight[f];
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func   = MAX_FUNC_W'(stream_func[s]);
    end

    issue            = '0;
    issue.reissue    = issue_reissue;
    issue.flush      = issue_flush;
    issue.has_tag    = issue_has_tag;
    issue.slot       = MAX_SLOT_W'(issue_slot);
    issue.stream     = MAX_STREAM_W'(issue_stream);
    issue.func       = MAX_FUNC_W'(stream_func[issue_stream]);
    issue.out_beats  = issue_beats;
    issue.desc_first = issue_first;

    early      = '0;
    early.slot = MAX_SLOT_W'(early_slot);

    done      = '0;
    done.slot = MAX_SLOT_W'(done_slot);
    done.err  = done_err;

    eg_done      = '0;
    eg_done.slot = MAX_SLOT_W'(eg_done_slot);
  end

  gfr_release_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    ('0),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       (done_valid),
      .done             (done),
      .credit_valid     (credit_valid),
      .credit_stream    (TDEST_W'(credit_stream)),
      .credit_count     (credit_count),
      .stream_credits   (stream_credits),
      .grant_valid      (),
      .grant_ready      (grant_ready),
      .grant            (),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (),
      .slot_free        (),
      .func_free_valid  (func_free_valid),
      .func_free_func   (MAX_FUNC_W'(func_free_func)),
      .grant_func_queued(),
      .evt              (),
      .evt_func         (),
      .stream_open      (stream_open),
      .stream_reads_left(),
      .stream_closing   ()
  );

endmodule
