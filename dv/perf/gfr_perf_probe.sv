// Cycle accounting probe

import gfr_pkg::*;

// Counts where the output cycles go and prints the running totals every +perf=N cycles. The
// counters are cumulative, so a window is the difference of two lines.
module gfr_perf_probe #(
    parameter int unsigned BANKS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             beat_out,
    input logic             req_offer,
    input logic             req_take,
    input logic             split_head_valid,
    input logic             split_collect_free,
    input logic             split_slot_avail,
    input logic             split_tag_avail,
    input logic             split_blk_wait,
    input logic             split_ready_empty,
    input logic             split_np_ok,
    input logic             grant_valid,
    input logic             grant_ready,
    input logic             lookup_valid,
    input logic             job_empty,
    input logic             token_take,
    input logic             alt_take,
    input logic             token_emit,
    input logic             x_need,
    input logic             x_request,
    input logic             x_granted,
    input logic             y_need,
    input logic             y_request,
    input logic             y_granted,
    input logic             space_ok,
    input logic             host_left,
    input logic [BANKS-1:0] bank_read_req,
    input logic [BANKS-1:0] bank_read_gnt,
    input logic [BANKS-1:0] bank_write
);

  localparam int unsigned N = 25;

  longint unsigned cycles;
  longint unsigned count[N];
  int unsigned every;
  bit enabled;

  string names[N] = '{
      "beat_out",
      "req_take",
      "req_offer_wait",
      "req_none",
      "req_none_queue_empty",
      "req_none_no_slot",
      "req_none_no_tag",
      "req_none_blk_wait",
      "req_none_other",
      "req_none_np",
      "token_emit",
      "seq_idle",
      "seq_idle_lookup",
      "seq_idle_no_grant",
      "seq_idle_grant_blocked",
      "seq_bank_wait",
      "seq_bank_wait_x",
      "seq_bank_wait_y",
      "seq_space_wait",
      "seq_other",
      "bank_read",
      "bank_read_lost",
      "bank_write",
      "token_second_job",
      "req_none_ready_waiting"
  };

  initial begin
    enabled = $value$plusargs("perf=%d", every) != 0;
    cycles  = 0;
    for (int i = 0; i < N; i++) count[i] = 0;
  end

  always_ff @(posedge clk) begin
    logic seq_stall;
    cycles <= cycles + 1;
    if (rst_n) begin
      // Output and read requests
      count[0] <= count[0] + longint'(beat_out);
      count[1] <= count[1] + longint'(req_take);
      count[2] <= count[2] + longint'(req_offer && !req_take);
      if (!req_offer) begin
        count[3] <= count[3] + 1;
        if (split_ready_empty) begin
          if (split_blk_wait) count[7] <= count[7] + 1;
          else if (!split_head_valid) count[4] <= count[4] + 1;
          else if (!split_slot_avail) count[5] <= count[5] + 1;
          else if (!split_tag_avail) count[6] <= count[6] + 1;
          else count[8] <= count[8] + 1;
        end else if (!split_np_ok) begin
          count[9] <= count[9] + 1;
        end else begin
          count[24] <= count[24] + 1;
        end
      end

      // Egress sequencer, one class a cycle
      seq_stall = !job_empty && !token_take && !alt_take;
      count[10] <= count[10] + longint'((token_take || alt_take) && token_emit);
      count[23] <= count[23] + longint'(alt_take);
      if (job_empty) begin
        count[11] <= count[11] + 1;
        if (lookup_valid) count[12] <= count[12] + 1;
        else if (!grant_valid) count[13] <= count[13] + 1;
        else count[14] <= count[14] + 1;
      end else if (seq_stall && ((x_request && !x_granted) || (y_request && !y_granted))) begin
        count[15] <= count[15] + 1;
        if (x_request && !x_granted) count[16] <= count[16] + 1;
        if (y_request && !y_granted) count[17] <= count[17] + 1;
      end else if (seq_stall && host_left && !space_ok) begin
        count[18] <= count[18] + 1;
      end else if (seq_stall || ((token_take || alt_take) && !token_emit)) begin
        count[19] <= count[19] + 1;
      end

      // Banks
      count[20] <= count[20] + longint'($countones(bank_read_gnt));
      count[21] <= count[21] + longint'($countones(bank_read_req & ~bank_read_gnt));
      count[22] <= count[22] + longint'($countones(bank_write));
    end
  end

  always_ff @(posedge clk) begin
    if (enabled && (every != 0) && (cycles % longint'(every) == 0)) begin
      $write("perf cycle %0d", cycles);
      for (int i = 0; i < N; i++) $write(" %s=%0d", names[i], count[i]);
      $write("\n");
    end
  end

endmodule

// Bank arbitration, one line per bank
module gfr_perf_bank #(
    parameter int unsigned COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rd_valid,
    input logic               rd_gnt,
    input logic               write_go,
    input logic [COUNT_W-1:0] queue_count,
    input logic               forced_full,
    input logic               forced_aged
);

  localparam int unsigned N = 9;

  longint unsigned cycles;
  longint unsigned count[N];
  int unsigned every;
  bit enabled;

  string names[N] = '{
      "read",
      "read_lost",
      "lost_full",
      "lost_aged",
      "write",
      "queued0",
      "queued1",
      "queued2",
      "queued3"
  };

  initial begin
    enabled = $value$plusargs("perf=%d", every) != 0;
    cycles  = 0;
    for (int i = 0; i < N; i++) count[i] = 0;
  end

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n) begin
      count[0] <= count[0] + longint'(rd_gnt);
      count[1] <= count[1] + longint'(rd_valid && !rd_gnt);
      count[2] <= count[2] + longint'(rd_valid && !rd_gnt && forced_full);
      count[3] <= count[3] + longint'(rd_valid && !rd_gnt && !forced_full && forced_aged);
      count[4] <= count[4] + longint'(write_go);
      for (int q = 0; q < 4; q++) begin
        if (int'(queue_count) == q) count[5+q] <= count[5+q] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enabled && (every != 0) && (cycles % longint'(every) == 0)) begin
      $write("perf bank %m cycle %0d", cycles);
      for (int i = 0; i < N; i++) $write(" %s=%0d", names[i], count[i]);
      $write("\n");
    end
  end

endmodule

bind gfr_bank gfr_perf_bank #(
    .COUNT_W(COUNT_W)
) u_perf_bank (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_valid   (rd_valid),
    .rd_gnt     (rd_gnt),
    .write_go   (write_go),
    .queue_count(queue_count),
    .forced_full(must_write),
    .forced_aged(urgent)
);

bind gfr_top gfr_perf_probe #(
    .BANKS(BANKS)
) u_perf_probe (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .beat_out          (m_axis_tvalid && m_axis_tready),
    .req_offer         (rd_req_valid),
    .req_take          (rd_req_valid && rd_req_ready),
    .split_head_valid  (u_req_splitter.u_issue.head_valid),
    .split_collect_free(u_req_splitter.u_issue.collect_free),
    .split_slot_avail  (u_req_splitter.u_issue.slot_avail),
    .split_tag_avail   (u_req_splitter.u_issue.tag_avail),
    .split_blk_wait    (u_req_splitter.u_issue.collect_valid && !u_req_splitter.u_issue.blk_avail),
    .split_ready_empty (u_req_splitter.u_issue.ready_empty),
    .split_np_ok       (u_req_splitter.u_issue.np_ok),
    .grant_valid       (u_egress.grant_valid),
    .grant_ready       (u_egress.grant_ready),
    .lookup_valid      (u_egress.lookup_valid),
    .job_empty         (u_egress.job_empty),
    .token_take        (u_egress.token_take),
    .alt_take          (u_egress.take_alt),
    .token_emit        (u_egress.token.emit),
    .x_need            (u_egress.x_need),
    .x_request         (u_egress.x_request),
    .x_granted         (u_egress.brd_gnt[u_egress.x_bank]),
    .y_need            (u_egress.y_need),
    .y_request         (u_egress.y_request),
    .y_granted         (u_egress.brd_gnt[u_egress.y_bank]),
    .space_ok          (u_egress.space_ok),
    .host_left         (u_egress.host_left),
    .bank_read_req     (brd_valid),
    .bank_read_gnt     (brd_gnt),
    .bank_write        (bwr_done)
);
