// Statistics counters

module gfr_stats
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Event sources
    // verilator lint_off UNUSEDSIGNAL
    // Each source drives only the event bits it owns, the rest are ignored.
    input gfr_evt_t                       intake_evt,
    input gfr_evt_func_t                  intake_evt_func,
    input gfr_evt_t                       split_evt,
    input gfr_evt_func_t                  split_evt_func,
    input gfr_evt_t                       check_evt,
    input gfr_evt_func_t                  check_evt_func,
    input gfr_evt_t                       rel_evt,
    input gfr_evt_func_t                  rel_evt_func,
    input gfr_evt_t                       eg_evt,
    input gfr_evt_func_t                  eg_evt_func,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           guard_evt_valid,
    input logic          [MAX_FUNC_W-1:0] guard_evt_func,

    // Register read port
    input  logic                   cnt_rd_req,
    input  logic [CNT_INDEX_W-1:0] cnt_rd_index,
    output logic                   cnt_rd_ack,
    output logic [           31:0] cnt_rd_data
);

  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned BANKS = FUNCS + 1;
  localparam int unsigned TOTAL_BANK = FUNCS;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned EVT_W = $clog2(EVT_COUNT);
  localparam int unsigned BANK_W = CNT_INDEX_W - CNT_WORD_W;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = EVT_COUNT / GROUP;

  // Event owners
  localparam int unsigned SOURCE_INTAKE = 0;
  localparam int unsigned SOURCE_SPLIT = 1;
  localparam int unsigned SOURCE_CHECK = 2;
  localparam int unsigned SOURCE_RELEASE = 3;
  localparam int unsigned SOURCE_EGRESS = 4;

  function automatic int unsigned event_source(int unsigned index);
    case (index)
      EVT_DESC_ACCEPTED, EVT_DESC_MALFORMED: return SOURCE_INTAKE;
      EVT_READ_ISSUED, EVT_READ_REISSUED: return SOURCE_SPLIT;
      EVT_READ_RELEASED: return SOURCE_RELEASE;
      EVT_DESC_DONE: return SOURCE_EGRESS;
      default: return SOURCE_CHECK;
    endcase
  endfunction

  // Events with no function of their own are counted in the totals only
  function automatic logic bank_counts(int unsigned bank, int unsigned index);
    return bank == TOTAL_BANK || !(index == EVT_DESC_MALFORMED || index == EVT_CPL_UNEXPECTED);
  endfunction

  // Gather owned events
  logic          [EVT_COUNT-1:0] evt_in;
  gfr_evt_func_t                 evt_func_in;

  always_comb begin
    for (int e = 0; e < EVT_COUNT; e++) begin
      case (event_source(
          e
      ))
        SOURCE_INTAKE: begin
          evt_in[e]      = intake_evt[e];
          evt_func_in[e] = intake_evt_func[e];
        end
        SOURCE_SPLIT: begin
          evt_in[e]      = split_evt[e];
          evt_func_in[e] = split_evt_func[e];
        end
        SOURCE_RELEASE: begin
          evt_in[e]      = rel_evt[e];
          evt_func_in[e] = rel_evt_func[e];
        end
        SOURCE_EGRESS: begin
          evt_in[e]      = eg_evt[e];
          evt_func_in[e] = eg_evt_func[e];
        end
        default: begin
          evt_in[e]      = check_evt[e];
          evt_func_in[e] = check_evt_func[e];
        end
      endcase
    end
  end

  // Register events
  logic          [EVT_COUNT-1:0] evt_q;
  gfr_evt_func_t                 evt_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q      <= '0;
      evt_func_q <= '0;
    end else begin
      evt_q      <= evt_in;
      evt_func_q <= evt_func_in;
    end
  end

  // Steer each event to its function bank and the totals
  logic [BANKS-1:0][EVT_COUNT-1:0] increment;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < EVT_COUNT; e++) begin
        increment[b][e] = evt_q[e] && bank_counts(b, e) &&
            (b == TOTAL_BANK || evt_func_q[e] == MAX_FUNC_W'(b));
      end
    end
  end

  // Counters
  // Each counter is split into halves with a registered carry, so no stage holds a 32-bit
  // carry chain. A read adds the pending carry, so it always returns the exact count.
  logic [BANKS-1:0][EVT_COUNT-1:0][HALF_W-1:0] count_low_q;
  logic [BANKS-1:0][EVT_COUNT-1:0][HALF_W-1:0] count_high_q;
  logic [BANKS-1:0][EVT_COUNT-1:0]             carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low_q  <= '0;
      count_high_q <= '0;
      carry_q      <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int e = 0; e < EVT_COUNT; e++) begin
          count_low_q[b][e]  <= count_low_q[b][e] + HALF_W'(increment[b][e]);
          carry_q[b][e]      <= increment[b][e] && (&count_low_q[b][e]);
          count_high_q[b][e] <= count_high_q[b][e] + HALF_W'(carry_q[b][e]);
        end
      end
    end
  end

  // Guard failure counters, split like the others
  logic [     BANKS-1:0]             guard_increment;
  logic [     BANKS-1:0][HALF_W-1:0] guard_low_q;
  logic [     BANKS-1:0][HALF_W-1:0] guard_high_q;
  logic [     BANKS-1:0]             guard_carry_q;
  logic                              guard_evt_q;
  logic [MAX_FUNC_W-1:0]             guard_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_evt_q  <= 1'b0;
      guard_func_q <= '0;
    end else begin
      guard_evt_q  <= guard_evt_valid;
      guard_func_q <= guard_evt_func;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      guard_increment[b] = guard_evt_q && (b == TOTAL_BANK || guard_func_q == MAX_FUNC_W'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_low_q   <= '0;
      guard_high_q  <= '0;
      guard_carry_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        guard_low_q[b]   <= guard_low_q[b] + HALF_W'(guard_increment[b]);
        guard_carry_q[b] <= guard_increment[b] && (&guard_low_q[b]);
        guard_high_q[b]  <= guard_high_q[b] + HALF_W'(guard_carry_q[b]);
      end
    end
  end

  // Read request
  logic              read_q;
  logic [BANK_W-1:0] read_bank_q;
  logic [ EVT_W-1:0] read_evt_q;
  logic              read_guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      read_bank_q  <= '0;
      read_evt_q   <= '0;
      read_guard_q <= 1'b0;
    end else begin
      read_q <= cnt_rd_req;
      if (cnt_rd_req) begin
        read_bank_q  <= cnt_rd_index[CNT_INDEX_W-1:CNT_WORD_W];
        read_evt_q   <= cnt_rd_index[EVT_W-1:0];
        read_guard_q <= cnt_rd_index[CNT_WORD_W-1:0] == CNT_WORD_W'(CNT_GUARD_WORD);
      end
    end
  end

  // Select bank and group of four
  logic [ BANKS-1:0]             bank_hit;
  logic [ GROUP-1:0][HALF_W-1:0] group_low;
  logic [ GROUP-1:0][HALF_W-1:0] group_high;
  logic [ GROUP-1:0]             group_carry;
  logic [HALF_W-1:0]             guard_low;
  logic [HALF_W-1:0]             guard_high;
  logic                          guard_carry;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (b == TOTAL_BANK) begin
        bank_hit[b] = read_bank_q == BANK_W'(CNT_GLOBAL_BANK);
      end else begin
        bank_hit[b] = read_bank_q == BANK_W'(b);
      end
    end
    group_low   = '0;
    group_high  = '0;
    group_carry = '0;
    guard_low   = '0;
    guard_high  = '0;
    guard_carry = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_hit[b]) begin
        guard_low |= guard_low_q[b];
        guard_high |= guard_high_q[b];
        guard_carry |= guard_carry_q[b];
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (bank_hit[b] && read_evt_q[EVT_W-1:GROUP_W] == (EVT_W - GROUP_W)'(g)) begin
          for (int j = 0; j < GROUP; j++) begin
            group_low[j] |= count_low_q[b][g*GROUP+j];
            group_high[j] |= count_high_q[b][g*GROUP+j];
            group_carry[j] |= carry_q[b][g*GROUP+j];
          end
        end
      end
    end
  end

  logic                           select_q;
  logic [GROUP_W-1:0]             select_word_q;
  logic [  GROUP-1:0][HALF_W-1:0] select_low_q;
  logic [  GROUP-1:0][HALF_W-1:0] select_high_q;
  logic [  GROUP-1:0]             select_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
    end else begin
      select_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      select_word_q  <= read_evt_q[GROUP_W-1:0];
      select_low_q   <= group_low;
      select_high_q  <= group_high;
      select_carry_q <= group_carry;

      // Put the guard failure counter in place of the first word
      if (read_guard_q) begin
        select_word_q     <= '0;
        select_low_q[0]   <= guard_low;
        select_high_q[0]  <= guard_high;
        select_carry_q[0] <= guard_carry;
      end
    end
  end

  // Pick the word and fold in the pending carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_ack  <= 1'b0;
      cnt_rd_data <= '0;
    end else begin
      cnt_rd_ack <= select_q;
      if (select_q) begin
        cnt_rd_data <= {
          select_high_q[select_word_q] + HALF_W'(select_carry_q[select_word_q]),
          select_low_q[select_word_q]
        };
      end
    end
  end

`ifndef SYNTHESIS
  // Fixed read latency, one read at a time
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_req |-> ##3 cnt_rd_ack);
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_req |-> !read_q && !select_q);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    for (genvar e = 0; e < EVT_COUNT; e++) begin : g_event_check
      // A pending carry always follows a wrap of the low half
      assert property (@(posedge clk) disable iff (!rst_n)
          carry_q[b][e] |-> count_low_q[b][e] == '0);
      // No event is lost
      assert property (@(posedge clk) disable iff (!rst_n)
          increment[b][e] |=> count_low_q[b][e] == $past(
          count_low_q[b][e]
      ) + 1'b1);
    end
  end

  // Guard failures are counted in their function's bank and the totals
  for (genvar b = 0; b < BANKS; b++) begin : g_guard_check
    assert property (@(posedge clk) disable iff (!rst_n) guard_carry_q[b] |-> guard_low_q[b] == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        guard_increment[b] |=> guard_low_q[b] == $past(
        guard_low_q[b]
    ) + 1'b1);
  end
  assert property (@(posedge clk) disable iff (!rst_n) guard_evt_q |-> guard_increment[TOTAL_BANK]);

  // Every event reaches the totals
  for (genvar e = 0; e < EVT_COUNT; e++) begin : g_total_check
    assert property (@(posedge clk) disable iff (!rst_n) evt_q[e] |-> increment[TOTAL_BANK][e]);
  end
`endif

endmodule
