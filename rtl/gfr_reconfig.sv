// Live configuration and function reset

module gfr_reconfig
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams
) (
    input logic clk,
    input logic rst_n,

    // Shadow settings and commit
    input  gfr_func_cfg_t   [  FUNCS-1:0] sh_func_cfg,
    input  gfr_stream_cfg_t [STREAMS-1:0] sh_stream_cfg,
    input  logic            [  FUNCS-1:0] commit_req,
    output logic            [  FUNCS-1:0] commit_pending,
    output logic            [  FUNCS-1:0] func_hold,
    input  logic            [  FUNCS-1:0] split_func_busy,
    input  logic            [  FUNCS-1:0] issue_func_busy,

    // Live settings
    output gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    output gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,

    // Function reset
    input  logic [     FUNCS-1:0] reset_req,
    output logic [     FUNCS-1:0] reset_busy,
    output logic [     FUNCS-1:0] reset_done,
    output logic [     FUNCS-1:0] func_quiesce,
    output logic [   STREAMS-1:0] stream_in_reset,
    output logic                  reset_evt_valid,
    output logic [MAX_FUNC_W-1:0] reset_evt_func,
    input  logic                  fence_done_valid,
    input  logic [MAX_FUNC_W-1:0] fence_done_func,
    input  logic [     FUNCS-1:0] eg_func_busy,
    output logic                  func_free_valid,
    output logic [MAX_FUNC_W-1:0] func_free_func,

    // Stream halt
    input  logic                    abort_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The message carries the widest stream index of any build.
    input  logic [MAX_STREAM_W-1:0] abort_stream,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [     STREAMS-1:0] halt_clear,
    output logic [     STREAMS-1:0] stream_halted,

    // Reset sweep, halt clear and stream close
    input logic [  FUNCS-1:0] sweep_busy,
    input logic [STREAMS-1:0] stream_reads_left,
    input logic [STREAMS-1:0] stream_closing,
    input logic [STREAMS-1:0] split_stream_busy,
    input logic [STREAMS-1:0] stream_queued
);

  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);

  // Reset values, equal to the shadow reset values
  localparam int unsigned MRRS_MAX_CODE = $clog2(CFG.max_mrrs / 128);
  localparam logic [QUOTA_W-1:0] TAG_QUOTA_RESET = QUOTA_W'(CFG.tags);
  localparam logic [QUOTA_W-1:0] BLK_QUOTA_RESET = QUOTA_W'(cfg_blocks(CFG));
  localparam logic [MRRS_CODE_W-1:0] MRRS_RESET =
      MRRS_CODE_W'((MRRS_MAX_CODE < MRRS_512) ? MRRS_MAX_CODE : MRRS_512);
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(1000);
  localparam logic [QUOTA_W-1:0] LIMIT_RESET = QUOTA_W'(cfg_blocks(CFG));

  // Commit
  logic [FUNCS-1:0] pending_q;
  logic [FUNCS-1:0] commit_fire;

  assign commit_fire = pending_q & ~split_func_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= commit_req | (pending_q & ~commit_fire);
    end
  end

  assign commit_pending = pending_q;

  // Hold new reads of a function while its commit waits
  // Under steady traffic the splitter always holds a read of a busy function, so the commit
  // would wait without bound. The hold stops new picks of the function and lets those
  // already picked drain. It drops with the commit, and other functions are never held.
  assign func_hold = pending_q;

  // Committed function settings
  logic [FUNCS-1:0][QUOTA_W-1:0] tag_quota_q;
  logic [FUNCS-1:0][QUOTA_W-1:0] blk_quota_q;
  logic [FUNCS-1:0][MRRS_CODE_W-1:0] mrrs_q;
  logic [FUNCS-1:0][WEIGHT_W-1:0] weight_q;
  logic [FUNCS-1:0][TIMEOUT_W-1:0] timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        tag_quota_q[f] <= TAG_QUOTA_RESET;
        blk_quota_q[f] <= BLK_QUOTA_RESET;
        mrrs_q[f]      <= MRRS_RESET;
        weight_q[f]    <= WEIGHT_RESET;
        timeout_q[f]   <= TIMEOUT_RESET;
      end
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (commit_fire[f]) begin
          tag_quota_q[f] <= sh_func_cfg[f].tag_quota;
          blk_quota_q[f] <= sh_func_cfg[f].blk_quota;
          mrrs_q[f]      <= sh_func_cfg[f].mrrs;
          weight_q[f]    <= sh_func_cfg[f].weight;
          timeout_q[f]   <= sh_func_cfg[f].timeout_us;
        end
      end
    end
  end

  // Committed stream settings, taken with the commit of the stream's function
  logic [STREAMS-1:0]              stream_fire;
  logic [STREAMS-1:0][QUOTA_W-1:0] limit_q;
  logic [STREAMS-1:0]              policy_q;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stream_fire[s] = commit_fire[sh_stream_cfg[s].func[FUNC_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        limit_q[s]  <= LIMIT_RESET;
        policy_q[s] <= POLICY_REISSUE;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_fire[s]) begin
          limit_q[s]  <= sh_stream_cfg[s].blk_limit;
          policy_q[s] <= sh_stream_cfg[s].policy;
        end
      end
    end
  end

  // Live settings
  // Enable, requester ID and stream function are not shadowed and pass straight through. A
  // stream stays disabled while its null beat waits, so its new descriptors cannot overtake it.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f].enable     = sh_func_cfg[f].enable;
      func_cfg[f].req_id     = sh_func_cfg[f].req_id;
      func_cfg[f].tag_quota  = tag_quota_q[f];
      func_cfg[f].blk_quota  = blk_quota_q[f];
      func_cfg[f].mrrs       = mrrs_q[f];
      func_cfg[f].weight     = weight_q[f];
      func_cfg[f].timeout_us = timeout_q[f];
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].enable    = sh_stream_cfg[s].enable && !stream_closing[s];
      stream_cfg[s].func      = sh_stream_cfg[s].func;
      stream_cfg[s].blk_limit = limit_q[s];
      stream_cfg[s].policy    = policy_q[s];
    end
  end

  // Function reset sequence
  typedef enum logic [3:0] {
    RESET_IDLE   = 4'd0,
    RESET_EVENT  = 4'd1,
    RESET_FENCE  = 4'd2,
    RESET_SPLIT  = 4'd3,
    RESET_EGRESS = 4'd4,
    RESET_DRAIN  = 4'd5,
    RESET_FREE   = 4'd6,
    RESET_REPORT = 4'd7
  } reset_state_e;

  reset_state_e                  reset_state_q [FUNCS];
  logic         [   DRAIN_W-1:0] drain_count_q [FUNCS];
  logic         [     FUNCS-1:0] drain_done;
  logic         [     FUNCS-1:0] event_request;
  logic         [     FUNCS-1:0] free_request;
  logic         [     FUNCS-1:0] event_grant;
  logic         [     FUNCS-1:0] free_grant;
  logic         [MAX_FUNC_W-1:0] event_index;
  logic         [MAX_FUNC_W-1:0] free_index;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      event_request[f] = reset_state_q[f] == RESET_EVENT;
      free_request[f]  = reset_state_q[f] == RESET_FREE;
      reset_busy[f]    = reset_state_q[f] != RESET_IDLE;
      drain_done[f]    = drain_count_q[f] == DRAIN_W'(DRAIN_CYCLES - 1);
    end
  end

  // Pick one function a cycle for the reset event and for the free
  // Each function asks once per reset, so a fixed priority cannot starve anyone.
  always_comb begin
    event_grant = '0;
    free_grant  = '0;
    event_index = '0;
    free_index  = '0;
    for (int f = FUNCS - 1; f >= 0; f--) begin
      if (event_request[f]) begin
        event_grant = '0;
        event_grant[f] = 1'b1;
        event_index = MAX_FUNC_W'(f);
      end
      if (free_request[f]) begin
        free_grant = '0;
        free_grant[f] = 1'b1;
        free_index = MAX_FUNC_W'(f);
      end
    end
  end

  // Advance each function
  // The reset event goes out at once and does not wait for the splitter. A read of the function
  // that the splitter issues after the event reaches the checker doomed, or as a flush that
  // expects no bytes, so only the free has to wait until the splitter holds none of its reads.
  // The drain covers the path from the egress's last eg_done of the function to the tag
  // manager's slot return, which the egress busy count does not see. The sweep of doomed tags
  // must also be over, so that the free never meets a tag still on its way to quarantine.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        reset_state_q[f] <= RESET_IDLE;
        drain_count_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        case (reset_state_q[f])
          RESET_IDLE: begin
            if (reset_req[f]) begin
              reset_state_q[f] <= RESET_EVENT;
            end
          end
          RESET_EVENT: begin
            if (event_grant[f]) begin
              reset_state_q[f] <= RESET_FENCE;
            end
          end
          RESET_FENCE: begin
            if (fence_done_valid && fence_done_func == MAX_FUNC_W'(f)) begin
              reset_state_q[f] <= RESET_SPLIT;
            end
          end
          RESET_SPLIT: begin
            if (!issue_func_busy[f]) begin
              reset_state_q[f] <= RESET_EGRESS;
            end
          end
          RESET_EGRESS: begin
            drain_count_q[f] <= '0;
            if (!eg_func_busy[f]) begin
              reset_state_q[f] <= RESET_DRAIN;
            end
          end
          RESET_DRAIN: begin
            if (!drain_done[f]) begin
              drain_count_q[f] <= drain_count_q[f] + DRAIN_W'(1);
            end else if (!sweep_busy[f]) begin
              reset_state_q[f] <= RESET_FREE;
            end
          end
          RESET_FREE: begin
            if (free_grant[f]) begin
              reset_state_q[f] <= RESET_REPORT;
            end
          end
          default: reset_state_q[f] <= RESET_IDLE;
        endcase
      end
    end
  end

  // Reset messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_evt_valid <= 1'b0;
      reset_evt_func  <= '0;
      func_free_valid <= 1'b0;
      func_free_func  <= '0;
      reset_done      <= '0;
    end else begin
      reset_evt_valid <= |event_grant;
      reset_evt_func  <= event_index;
      func_free_valid <= |free_grant;
      func_free_func  <= free_index;
      for (int f = 0; f < FUNCS; f++) begin
        reset_done[f] <= reset_state_q[f] == RESET_REPORT;
      end
    end
  end

  // Quiesce the function and its streams
  assign func_quiesce = reset_busy;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stream_in_reset[s] = reset_busy[sh_stream_cfg[s].func[FUNC_W-1:0]];
    end
  end

  // Stream halt
  // A clear request waits in clear_pending_q until the stream has no read from before the
  // abort left, in its list or in the splitter, and no queued descriptor, so that every
  // descriptor taken while halted is flushed. An abort in the same cycle wins and cancels
  // the waiting clear. The free step of a function reset ends the halts of its streams.
  logic [STREAMS-1:0] clear_pending_q;
  logic [STREAMS-1:0] clear_ready;
  logic [STREAMS-1:0] halt_set;
  logic [STREAMS-1:0] halt_drop;
  logic [STREAMS-1:0] halt_freed;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      halt_set[s]    = abort_valid && abort_stream[STREAM_W-1:0] == STREAM_W'(s);
      clear_ready[s] = !stream_reads_left[s] && !split_stream_busy[s] && !stream_queued[s];
      halt_freed[s]  = func_free_valid && sh_stream_cfg[s].func == func_free_func;
      halt_drop[s]   = halt_freed[s] || ((clear_pending_q[s] || halt_clear[s]) && clear_ready[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_halted   <= '0;
      clear_pending_q <= '0;
    end else begin
      stream_halted   <= halt_set | (stream_halted & ~halt_drop);
      clear_pending_q <= (clear_pending_q | halt_clear) & stream_halted & ~halt_drop & ~halt_set;
    end
  end


`ifndef SYNTHESIS
  logic [FUNCS-1:0][3:0] state_view;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      state_view[f] = reset_state_q[f];
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    // Live settings change only after a cycle with the splitter idle for the function
    assert property (@(posedge clk) disable iff (!rst_n) !commit_fire[f] |=> $stable(
        func_cfg[f].tag_quota
    ) && $stable(
        func_cfg[f].blk_quota
    ) && $stable(
        func_cfg[f].mrrs
    ) && $stable(
        func_cfg[f].weight
    ) && $stable(
        func_cfg[f].timeout_us
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_fire[f] |=> !commit_pending[f] || $past(
        commit_req[f]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_fire[f] |=> func_cfg[f].timeout_us == $past(
        sh_func_cfg[f].timeout_us
    ));

    // The splitter is held from the commit request until the copy, and no longer
    assert property (@(posedge clk) disable iff (!rst_n) commit_req[f] |=> func_hold[f]);
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_fire[f] && !commit_req[f] |=> !func_hold[f]);
    assert property (@(posedge clk) disable iff (!rst_n)
        func_hold[f] && !commit_fire[f] |=> func_hold[f]);

    // The function stays quiet from the request to reset done
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_req[f] && !reset_busy[f] |=> reset_busy[f] && func_quiesce[f]);
    assert property (@(posedge clk) disable iff (!rst_n) reset_done[f] |-> !reset_busy[f] && $past(
        reset_busy[f]
    ));
    // Blocks, slots and tags are freed only after the egress has been idle for the function
    // through the drain and the sweep has ended
    assert property (@(posedge clk) disable iff (!rst_n)
        free_grant[f] |-> !eg_func_busy[f] && !sweep_busy[f]);
    assert property (@(posedge clk) disable iff (!rst_n)
        state_view[f] == RESET_FREE && $past(state_view[f]) == RESET_DRAIN |->
        $past(state_view[f] == RESET_DRAIN, DRAIN_CYCLES) && $past(!sweep_busy[f]));

    // Steps are taken in order and none is skipped
    assert property (@(posedge clk) disable iff (!rst_n)
        state_view[f] != $past(state_view[f]) |->
        state_view[f] == $past(state_view[f]) + 4'd1 ||
        (state_view[f] == RESET_IDLE && $past(state_view[f]) == RESET_REPORT));
    assert property (@(posedge clk) disable iff (!rst_n)
        state_view[f] == RESET_EGRESS && $past(state_view[f]) == RESET_SPLIT |->
        $past(!issue_func_busy[f]));
    assert property (@(posedge clk) disable iff (!rst_n)
        state_view[f] == RESET_SPLIT && $past(state_view[f]) == RESET_FENCE |->
        $past(fence_done_valid && fence_done_func == MAX_FUNC_W'(f)));

    // The reset event leaves within one cycle per function ahead of it, whatever the splitter
    // holds, so the checker dooms the function's tags a few cycles after the register write
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_req[f] && !reset_busy[f] |-> ##[1:FUNCS] event_grant[f]);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    // A stream waiting for its null beat is never enabled
    assert property (@(posedge clk) disable iff (!rst_n) stream_closing[s] |-> !stream_cfg[s].enable);

    // A halt drops only with no old read left, or at the free step of its function
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_halted[s] && !halt_set[s] && !halt_freed[s] && !clear_ready[s] |=>
        stream_halted[s]);
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_halted[s] && !halt_set[s] && !halt_freed[s] && !clear_pending_q[s] &&
        !halt_clear[s] |=> stream_halted[s]);

    // A waiting clear acts in the first cycle the stream is ready
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_halted[s] && (clear_pending_q[s] || halt_clear[s]) && clear_ready[s] &&
        !halt_set[s] |=> !stream_halted[s]);

    // An abort wins over a clear and over the free in the same cycle
    assert property (@(posedge clk) disable iff (!rst_n) halt_set[s] |=> stream_halted[s] &&
        !clear_pending_q[s]);

    // A clear waits only while the stream is halted
    assert property (@(posedge clk) disable iff (!rst_n) clear_pending_q[s] |-> stream_halted[s]);

    // The free step of a function reset ends the halts of its streams
    assert property (@(posedge clk) disable iff (!rst_n)
        halt_freed[s] && !halt_set[s] |=> !stream_halted[s]);
  end

  // Reset messages name a function that is in reset
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_evt_valid |-> reset_busy[reset_evt_func[FUNC_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      func_free_valid |-> reset_busy[func_free_func[FUNC_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      event_grant
  ) && $onehot0(
      free_grant
  ));

`endif

endmodule
