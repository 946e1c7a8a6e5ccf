// Descriptor intake

module gfr_desc_intake
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type desc_t = gfr_desc_t,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    input  logic all_init_done,

    // Descriptor stream
    input  logic  s_desc_tvalid,
    output logic  s_desc_tready,
    input  desc_t s_desc_tdata,

    // Live settings and function reset
    input gfr_func_cfg_t   [     FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [   STREAMS-1:0] stream_cfg,
    input logic            [   STREAMS-1:0] stream_in_reset,
    input logic                             func_free_valid,
    input logic            [MAX_FUNC_W-1:0] func_free_func,

    // Queue heads to the splitter
    output logic       [     STREAMS-1:0] q_nonempty,
    input  logic                          pop_valid,
    input  logic       [MAX_STREAM_W-1:0] pop_stream,
    output logic                          pop_rd_valid,
    output logic       [MAX_STREAM_W-1:0] pop_rd_stream,
    output gfr_qdesc_t                    pop_rd_desc,

    // Slot return
    output logic               desc_ret_valid,
    output logic [TDEST_W-1:0] desc_ret_stream,

    // Events and capture
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,
    output logic          cap_valid,
    output gfr_capture_t  cap
);

  localparam int unsigned DEPTH = CFG.desc_depth;
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned PTR_W = clog2_min1(DEPTH);
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned QADDR_W = STREAM_W + PTR_W;
  localparam int unsigned QDESC_W = $bits(gfr_qdesc_t);
  localparam int unsigned LOW_W = DESC_LEN_W;
  localparam int unsigned RETURN_GROUP = (STREAMS < 8) ? STREAMS : 8;

  // Initialization
  // The queues need no walk, because every entry is written before it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Per-stream queue state
  logic [ STREAMS-1:0][PTR_W-1:0] wr_ptr;
  logic [ STREAMS-1:0][PTR_W-1:0] rd_ptr;
  logic [ STREAMS-1:0][OCC_W-1:0] count;
  logic [ STREAMS-1:0][OCC_W-1:0] occupancy;
  logic [ STREAMS-1:0][OCC_W-1:0] owed;
  logic [ STREAMS-1:0]            full_q;

  // Accept
  logic                           in_range;
  logic [STREAM_W-1:0]            in_stream;
  logic                           accept;

  assign in_range = int'(s_desc_tdata.stream) < STREAMS;
  assign in_stream = s_desc_tdata.stream[STREAM_W-1:0];
  assign s_desc_tready = all_init_done && (!in_range || !full_q[in_stream]);
  assign accept = s_desc_tvalid && s_desc_tready;

  // Check stage
  logic                 check_valid;
  desc_t                check_desc;
  logic                 check_in_range;
  logic  [STREAM_W-1:0] check_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      check_desc     <= s_desc_tdata;
      check_in_range <= in_range;
      check_stream   <= in_stream;
    end
  end

  logic                  len_zero;
  logic                  len_large;
  logic                  pi_len_bad;
  logic                  func_mismatch;
  logic                  disabled;
  logic                  in_reset;
  logic [       LOW_W:0] low_sum;
  logic [MAX_FUNC_W-1:0] stream_func;

  assign stream_func = stream_cfg[check_stream].func;
  assign len_zero = check_desc.length == '0;
  assign len_large = check_desc.length > DESC_LEN_MAX;
  assign func_mismatch = check_desc.func != 8'(stream_func);
  assign in_reset = stream_in_reset[check_stream];
  assign low_sum = {1'b0, check_desc.addr[LOW_W-1:0]} + {1'b0, check_desc.length[LOW_W-1:0]};

  // Test a length of at most 1 MiB for whole extended blocks without a divider. Both block
  // sizes are 8 times an odd number: 520 = 8 x 65 and 4,104 = 8 x 513. Since 64 is -1 modulo
  // 65 and 512 is -1 modulo 513, the eighths are split into 6-bit or 9-bit digits whose
  // alternating sum keeps the remainder.
  function automatic logic whole_blocks(input logic [LOW_W-1:0] length, input logic long_interval);
    logic [LOW_W-4:0] eighths;
    logic signed [8:0] short_sum;
    eighths = length[LOW_W-1:3];
    short_sum = $signed({3'b000, eighths[5:0]}) - $signed({3'b000, eighths[11:6]}) +
        $signed({3'b000, eighths[17:12]});
    if (length[2:0] != '0) begin
      return 1'b0;
    end else if (long_interval) begin
      return eighths[8:0] == eighths[17:9];
    end
    return (short_sum == 9'sd0) || (short_sum == 9'sd65);
  endfunction

  assign pi_len_bad = check_desc.pi.check && !whole_blocks(
      check_desc.length[LOW_W-1:0], check_desc.pi.long_interval
  );

  always_comb begin
    disabled = !stream_cfg[check_stream].enable;
    if (int'(stream_func) >= FUNCS) begin
      disabled = 1'b1;
    end else if (!func_cfg[stream_func[FUNC_W-1:0]].enable) begin
      disabled = 1'b1;
    end
  end

  // Decide stage
  logic                 decide_valid;
  desc_t                decide_desc;
  logic                 decide_in_range;
  logic  [STREAM_W-1:0] decide_stream;
  logic                 decide_len_zero;
  logic                 decide_len_large;
  logic                 decide_pi_len_bad;
  logic                 decide_func_mismatch;
  logic                 decide_disabled;
  logic                 decide_in_reset;
  logic                 decide_low_carry;
  logic                 decide_low_nonzero;
  logic                 decide_high_ones;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      decide_desc          <= check_desc;
      decide_in_range      <= check_in_range;
      decide_stream        <= check_stream;
      decide_len_zero      <= len_zero;
      decide_len_large     <= len_large;
      decide_pi_len_bad    <= pi_len_bad;
      decide_func_mismatch <= func_mismatch;
      decide_disabled      <= disabled;
      decide_in_reset      <= in_reset;
      decide_low_carry     <= low_sum[LOW_W];
      decide_low_nonzero   <= |low_sum[LOW_W-1:0];
      decide_high_ones     <= &check_desc.addr[ADDR_W-1:LOW_W];
    end
  end

  // Rank the causes
  // Only the low 21 bits of the length matter here, because a longer length is already
  // malformed. The end is then past 2^64 when the low part carries into all-ones high bits
  // and the sum is not exactly 2^64. A function reset clears the enables, so the reset is
  // ranked above a disabled stream, or its cause would never be reported.
  logic       addr_wrap;
  logic [3:0] cause;
  logic       drop;
  logic       push;

  assign addr_wrap = decide_low_carry && decide_high_ones && decide_low_nonzero;

  always_comb begin
    cause = '0;
    if (decide_len_zero) begin
      cause = DCAP_LEN_ZERO;
    end else if (decide_len_large) begin
      cause = DCAP_LEN_LARGE;
    end else if (addr_wrap) begin
      cause = DCAP_ADDR_WRAP;
    end else if (decide_pi_len_bad) begin
      cause = DCAP_PI_LENGTH;
    end else if (!decide_in_range) begin
      cause = DCAP_STREAM_RANGE;
    end else if (decide_func_mismatch) begin
      cause = DCAP_FUNC_MISMATCH;
    end else if (decide_in_reset) begin
      cause = DCAP_STREAM_RESET;
    end else if (decide_disabled) begin
      cause = DCAP_STREAM_DISABLED;
    end
  end

  assign drop = decide_valid && (cause != '0);
  assign push = decide_valid && (cause == '0);

  // Queue memory
  gfr_qdesc_t                push_entry;
  logic       [ QADDR_W-1:0] push_addr;
  logic                      read_valid;
  logic       [ QADDR_W-1:0] read_addr;
  logic       [STREAM_W-1:0] read_stream;
  logic       [ QDESC_W-1:0] read_data;
  logic                      pop_in_range;
  logic       [STREAM_W-1:0] pop_index;

  assign push_entry.user = decide_desc.user;
  assign push_entry.pi = decide_desc.pi;
  assign push_entry.irq_on_done = decide_desc.irq_on_done;
  assign push_entry.length = decide_desc.length[DESC_LEN_W-1:0];
  assign push_entry.addr = decide_desc.addr;
  assign push_addr = {decide_stream, wr_ptr[decide_stream]};
  assign pop_index = pop_stream[STREAM_W-1:0];
  assign pop_in_range = int'(pop_stream) < STREAMS;

  // Latch the head address, because the pop moves the read pointer at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      pop_rd_valid <= 1'b0;
    end else begin
      read_valid   <= pop_valid;
      pop_rd_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      read_addr   <= {pop_index, rd_ptr[pop_index]};
      read_stream <= pop_index;
    end
    if (read_valid) begin
      pop_rd_stream <= '0;
      pop_rd_stream[STREAM_W-1:0] <= read_stream;
    end
  end

  gfr_ram_1r1w #(
      .WIDTH(QDESC_W),
      .DEPTH(STREAMS * DEPTH)
  ) u_queue_ram (
      .clk  (clk),
      .we   (push),
      .waddr(push_addr),
      .wdata(push_entry),
      .re   (read_valid),
      .raddr(read_addr),
      .rdata(read_data)
  );

  assign pop_rd_desc = gfr_qdesc_t'(read_data);

  // Slot returns owed by drops and discards
  logic                return_pick_valid;
  logic [STREAM_W-1:0] return_pick;
  logic                return_take;
  logic [ STREAMS-1:0] owed_any;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      owed_any[s] = owed[s] != '0;
    end
  end

  gfr_pick_tree #(
      .N    (STREAMS),
      .GROUP(RETURN_GROUP)
  ) u_return_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (owed_any),
      .take (return_take),
      .valid(return_pick_valid),
      .index(return_pick)
  );

  // Send pulses, the pop first
  assign return_take = return_pick_valid && !pop_valid;
  assign desc_ret_valid = pop_valid || return_take;
  always_comb begin
    desc_ret_stream = '0;
    if (pop_valid) begin
      desc_ret_stream = pop_stream;
    end else begin
      desc_ret_stream[STREAM_W-1:0] = return_pick;
    end
  end

  // Update queue state
  logic [STREAMS-1:0] freed;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      freed[s] = func_free_valid && (stream_cfg[s].func == func_free_func);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      occupancy <= '0;
      owed      <= '0;
      full_q    <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic             push_here;
        logic             pop_here;
        logic             drop_here;
        logic             accept_here;
        logic             return_here;
        logic [PTR_W-1:0] next_wr;
        logic [PTR_W-1:0] next_rd;
        logic [OCC_W-1:0] next_count;
        logic [OCC_W-1:0] next_owed;
        logic [OCC_W-1:0] next_occupancy;

        push_here = push && (decide_stream == STREAM_W'(s));
        pop_here = pop_valid && pop_in_range && (pop_index == STREAM_W'(s));
        drop_here = drop && decide_in_range && (decide_stream == STREAM_W'(s));
        accept_here = s_desc_tvalid && all_init_done && in_range &&
            (in_stream == STREAM_W'(s)) && !full_q[s];
        return_here = (pop_here) || (return_take && (return_pick == STREAM_W'(s)));

        next_wr = push_here ? wr_ptr[s] + PTR_W'(1) : wr_ptr[s];
        next_rd = pop_here ? rd_ptr[s] + PTR_W'(1) : rd_ptr[s];
        next_count = count[s] + OCC_W'(push_here) - OCC_W'(pop_here);
        next_owed = owed[s] + OCC_W'(drop_here) -
            OCC_W'(return_take && (return_pick == STREAM_W'(s)));
        next_occupancy = occupancy[s] + OCC_W'(accept_here) - OCC_W'(return_here);

        // Discard the queue of a function being reset
        if (freed[s]) begin
          next_owed  = next_owed + next_count;
          next_count = '0;
          next_rd    = next_wr;
        end

        wr_ptr[s]    <= next_wr;
        rd_ptr[s]    <= next_rd;
        count[s]     <= next_count;
        owed[s]      <= next_owed;
        occupancy[s] <= next_occupancy;
        full_q[s]    <= next_occupancy == OCC_W'(DEPTH);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      q_nonempty[s] = count[s] != '0;
    end
  end

  // Events and capture
  always_comb begin
    evt = '0;
    evt_func = '0;
    evt.desc_accepted = push;
    evt.desc_malformed = drop;
    evt_func[EVT_DESC_ACCEPTED] = decide_desc.func[MAX_FUNC_W-1:0];
  end

  assign cap_valid = drop;
  assign cap.cause = cause;
  assign cap.data  = decide_desc;

`ifndef SYNTHESIS
  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_tvalid && !s_desc_tready |=> s_desc_tvalid && $stable(
      s_desc_tdata
  ))
  else $error("gfr_desc_intake: descriptor changed while stalled");

  a_ready_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_init_done && !s_desc_tready |-> in_range && (occupancy[in_stream] == OCC_W'(DEPTH)))
  else $error("gfr_desc_intake: ready low for a queue that is not full");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> count[decide_stream] < OCC_W'(DEPTH))
  else $error("gfr_desc_intake: push into full queue of stream %0d", decide_stream);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_in_range && q_nonempty[pop_index])
  else $error("gfr_desc_intake: pop of empty stream %0d", pop_stream);

  a_pop_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> ##2 pop_rd_valid)
  else $error("gfr_desc_intake: pop data not returned two cycles later");

  a_pi_whole_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && decide_desc.pi.check |->
      (decide_desc.length % (decide_desc.pi.long_interval ? 32'd4104 : 32'd520)) == 0)
  else $error("gfr_desc_intake: checked length %0d is not whole blocks", decide_desc.length);

  a_free_func_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_free_valid |-> int'(func_free_func) < FUNCS)
  else $error("gfr_desc_intake: reset of function %0d out of range", func_free_func);

  for (genvar s = 0; s < STREAMS; s++) begin : g_check
    a_slots_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(count[s]) + 32'(owed[s]) <= 32'(occupancy[s])) && (occupancy[s] <= OCC_W'(DEPTH)))
    else
      $error(
          "gfr_desc_intake: stream %0d holds %0d queued and %0d owed against %0d slots",
          s,
          count[s],
          owed[s],
          occupancy[s]
      );

    a_pointers_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((int'(wr_ptr[s]) - int'(rd_ptr[s]) + DEPTH) % DEPTH) == (int'(count[s]) % DEPTH))
    else $error("gfr_desc_intake: pointers of stream %0d disagree with its count", s);
  end
`endif

endmodule
