// Splitter reissue queue

module gfr_split_reissue
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned SLOT_W = clog2_min1(CFG.tags)
) (
    input logic clk,
    input logic rst_n,

    // Function and stream state
    input logic [  FUNCS-1:0] func_quiesce,
    input logic [STREAMS-1:0] stream_halted,

    // Requests from the checker
    // The stream of a reissue is taken from the slot's record.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         reissue_valid,
    input gfr_reissue_t reissue,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record of each read, written when it takes its slot
    input logic                    record_we,
    input logic [      SLOT_W-1:0] record_slot,
    input logic [      ADDR_W-1:0] record_addr,
    input logic [  READ_LEN_W-1:0] record_length,
    input logic [   TIMEOUT_W-1:0] record_timeout,
    input logic [MAX_STREAM_W-1:0] record_stream,
    input logic [  MAX_FUNC_W-1:0] record_func,

    // Room for the reissue to reach the skid, and new reads held back for it
    input  logic send_room,
    output logic send_claim,

    // New tag
    input  logic                     realloc_avail,
    input  logic [MAX_TAG_IDX_W-1:0] realloc_tag_head,
    output logic                     realloc_valid,
    output logic [   MAX_FUNC_W-1:0] realloc_func,
    output logic [   MAX_SLOT_W-1:0] realloc_slot,

    // Reissue ready for the output register
    output logic                     send_valid,
    input  logic                     send_take,
    output logic [MAX_TAG_IDX_W-1:0] send_tag,
    output logic [   MAX_SLOT_W-1:0] send_slot,
    output logic [       ADDR_W-1:0] send_addr,
    output logic [   READ_LEN_W-1:0] send_length,
    output logic [    TIMEOUT_W-1:0] send_timeout,
    output logic [ MAX_STREAM_W-1:0] send_stream,
    output logic [   MAX_FUNC_W-1:0] send_func,

    // Reissue left the output register
    input logic              sent_valid,
    input logic [FUNC_W-1:0] sent_func,

    // Reissue dropped before it takes a tag
    output logic                        drop_valid,
    output logic         [STREAM_W-1:0] drop_stream,
    output logic                        ri_cancel_valid,
    output gfr_reissue_t                ri_cancel,

    output logic [FUNCS-1:0] reissue_busy,
    output logic [FUNCS-1:0][QUOTA_W-1:0] reissue_untagged
);

  localparam int unsigned TAGS = CFG.tags;
  // Groups of 16 keep the group pick of the large build to 32 requesters, which closes timing
  localparam int unsigned REISSUE_GROUP = (TAGS < 16) ? TAGS : 16;
  localparam int unsigned PENDING_W = $clog2(TAGS + 1);

  // Request record kept per slot
  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic [READ_LEN_W-1:0]   length;
    logic [TIMEOUT_W-1:0]    timeout_us;
    logic [MAX_STREAM_W-1:0] stream;
    logic [MAX_FUNC_W-1:0]   func;
  } record_t;

  typedef enum logic [2:0] {
    RI_IDLE,
    RI_ADDR,
    RI_READ,
    RI_TAG,
    RI_SEND
  } reissue_state_e;

  localparam int unsigned RECORD_W = $bits(record_t);

  // Request records
  record_t                record_in;
  logic                   record_re;
  logic    [RECORD_W-1:0] record_rdata;
  logic    [  SLOT_W-1:0] reissue_slot;

  assign record_in.addr       = record_addr;
  assign record_in.length     = record_length;
  assign record_in.timeout_us = record_timeout;
  assign record_in.stream     = record_stream;
  assign record_in.func       = record_func;

  gfr_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(TAGS)
  ) u_record_ram (
      .clk  (clk),
      .we   (record_we),
      .waddr(record_slot),
      .wdata(record_in),
      .re   (record_re),
      .raddr(reissue_slot),
      .rdata(record_rdata)
  );

  // Pending reissues
  logic           [         TAGS-1:0] pending;
  logic                               pending_pick_valid;
  logic           [       SLOT_W-1:0] pending_pick;
  reissue_state_e                     reissue_state;
  record_t                            reissue_record;
  logic           [MAX_TAG_IDX_W-1:0] reissue_tag;
  logic                               reissue_take;
  logic           [       FUNC_W-1:0] reissue_func;
  logic           [     STREAM_W-1:0] reissue_stream;
  logic                               reset_drop;
  logic                               halt_drop;

  gfr_pick_tree #(
      .N    (TAGS),
      .GROUP(REISSUE_GROUP)
  ) u_reissue_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pending),
      .take (reissue_take),
      .valid(pending_pick_valid),
      .index(pending_pick)
  );

  assign reissue_take = (reissue_state == RI_IDLE) && pending_pick_valid;
  assign record_re = reissue_state == RI_ADDR;
  assign reissue_func = reissue_record.func[FUNC_W-1:0];
  assign reissue_stream = reissue_record.stream[STREAM_W-1:0];

  // Follow the reset and halt of the reissue's function and stream
  // Each flag is loaded from the unregistered inputs with the function and stream that the
  // reissue holds in the next cycle, so it equals the splitter's registered copy at that entry
  // and the drop below reads no 64-way select.
  record_t                read_record;
  logic    [  FUNC_W-1:0] next_func;
  logic    [STREAM_W-1:0] next_stream;
  logic                   reissue_quiesced;
  logic                   reissue_halted;

  assign read_record = record_t'(record_rdata);

  always_comb begin
    if (reissue_state == RI_READ) begin
      next_func   = read_record.func[FUNC_W-1:0];
      next_stream = read_record.stream[STREAM_W-1:0];
    end else begin
      next_func   = reissue_func;
      next_stream = reissue_stream;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_quiesced <= 1'b0;
      reissue_halted   <= 1'b0;
    end else begin
      reissue_quiesced <= func_quiesce[next_func];
      reissue_halted   <= stream_halted[next_stream];
    end
  end

  // Take the new tag only when the reissue can go on into the skid
  // A tag once taken can go back to the pool only through the read's release or a function
  // free, so a reissue that waited with its tag could not be cancelled when its stream halts.
  // The reissue therefore waits at its tag step, holding nothing, until the issue stages report
  // NP credit and skid room kept for it, and then enters the skid two cycles after the take.
  // New reads are held back from the output register from the record read on, so that room
  // stays free.
  assign send_claim = (reissue_state == RI_READ) || (reissue_state == RI_TAG);

  // Drop a reissue at its tag step when its function is reset or its stream halted
  // A halted stream's reissue is handed back to the checker, which ends the read with the
  // abort code. A reset frees the slot itself, so nothing is sent for it.
  assign reset_drop = (reissue_state == RI_TAG) && reissue_quiesced;
  assign halt_drop = (reissue_state == RI_TAG) && !reissue_quiesced && reissue_halted;
  assign drop_valid = reset_drop || halt_drop;
  assign drop_stream = reissue_stream;
  assign realloc_valid = (reissue_state == RI_TAG) && !drop_valid && send_room && realloc_avail;
  assign realloc_func = reissue_record.func;
  always_comb begin
    realloc_slot = '0;
    realloc_slot[SLOT_W-1:0] = reissue_slot;
  end

  assign ri_cancel_valid  = halt_drop;
  assign ri_cancel.slot   = realloc_slot;
  assign ri_cancel.func   = reissue_record.func;
  assign ri_cancel.stream = reissue_record.stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      reissue_state <= RI_IDLE;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (reissue_valid && (reissue.slot[SLOT_W-1:0] == SLOT_W'(i))) begin
          pending[i] <= 1'b1;
        end else if ((reissue_state == RI_ADDR) && (reissue_slot == SLOT_W'(i))) begin
          pending[i] <= 1'b0;
        end
      end
      case (reissue_state)
        RI_IDLE: begin
          if (reissue_take) begin
            reissue_state <= RI_ADDR;
          end
        end
        RI_ADDR: reissue_state <= RI_READ;
        RI_READ: reissue_state <= RI_TAG;
        RI_TAG: begin
          if (drop_valid) begin
            reissue_state <= RI_IDLE;
          end else if (realloc_valid) begin
            reissue_state <= RI_SEND;
          end
        end
        default: begin
          if (send_take) begin
            reissue_state <= RI_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reissue_take) begin
      reissue_slot <= pending_pick;
    end
    if (reissue_state == RI_READ) begin
      reissue_record <= read_record;
    end
    if (realloc_valid) begin
      reissue_tag <= realloc_tag_head;
    end
  end

  assign send_valid   = reissue_state == RI_SEND;
  assign send_tag     = reissue_tag;
  assign send_slot    = realloc_slot;
  assign send_addr    = reissue_record.addr;
  assign send_length  = reissue_record.length;
  assign send_timeout = reissue_record.timeout_us;
  assign send_stream  = reissue_record.stream;
  assign send_func    = reissue_record.func;

  // Count reissues held per function
  logic [FUNCS-1:0][PENDING_W-1:0] reissue_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_count <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        reissue_count[f] <= reissue_count[f] +
            PENDING_W'(reissue_valid && (reissue.func[FUNC_W-1:0] == FUNC_W'(f))) -
            PENDING_W'(drop_valid && (reissue_func == FUNC_W'(f))) -
            PENDING_W'(sent_valid && (sent_func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      reissue_busy[f] = reissue_count[f] != '0;
    end
  end

  // Count reissues still waiting for their new tag
  // The checker uncharges a reissued read's old tag as it quarantines it, so the read holds no
  // tag until its reissue takes one. The quota headroom adds these reads back, to keep new reads
  // of the function from taking the tag that the reissue will hold.
  logic [FUNCS-1:0][PENDING_W-1:0] untagged_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      untagged_count <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        untagged_count[f] <= untagged_count[f] +
            PENDING_W'(reissue_valid && (reissue.func[FUNC_W-1:0] == FUNC_W'(f))) -
            PENDING_W'(drop_valid && (reissue_func == FUNC_W'(f))) -
            PENDING_W'(realloc_valid && (reissue_func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      reissue_untagged[f] = QUOTA_W'(untagged_count[f]);
    end
  end

`ifndef SYNTHESIS
  a_realloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) realloc_valid |-> realloc_avail)
  else $error("gfr_split_reissue: reissue tag taken from an empty pool");

  a_reissue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reissue_valid |-> !pending[reissue.slot[SLOT_W-1:0]] &&
      !((reissue_state != RI_IDLE) && (reissue_slot == reissue.slot[SLOT_W-1:0])))
  else
    $error(
        "gfr_split_reissue: second reissue for slot %0d before the first was sent", reissue.slot
    );

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) send_take |-> send_valid)
  else $error("gfr_split_reissue: reissue taken before it holds a tag");

  a_cancel_no_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ri_cancel_valid |-> !realloc_valid)
  else $error("gfr_split_reissue: cancelled reissue of slot %0d took a tag", ri_cancel.slot);

  // The drop flags equal the registered reset and halt of the reissue's function and stream
  logic [  FUNCS-1:0] quiesce_seen;
  logic [STREAMS-1:0] halted_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_seen <= '0;
      halted_seen  <= '0;
    end else begin
      quiesce_seen <= func_quiesce;
      halted_seen  <= stream_halted;
    end
  end

  a_drop_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reissue_state == RI_TAG) |-> (reissue_quiesced == quiesce_seen[reissue_func]) &&
      (reissue_halted == halted_seen[reissue_stream]))
  else $error("gfr_split_reissue: reissue of slot %0d sees a stale reset or halt", reissue_slot);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) realloc_valid |-> send_room && send_claim)
  else $error("gfr_split_reissue: reissue of slot %0d took a tag without room", reissue_slot);

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    a_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(reissue_count[f]) <= TAGS)
    else $error("gfr_split_reissue: reissue count of function %0d out of range", f);

    a_untagged_within_held :
    assert property (@(posedge clk) disable iff (!rst_n) untagged_count[f] <= reissue_count[f])
    else $error("gfr_split_reissue: function %0d has more untagged reissues than held", f);
  end
`endif

endmodule
