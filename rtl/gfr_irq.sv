// Interrupt status and lines

module gfr_irq
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams
) (
    input logic clk,
    input logic rst_n,

    // Sources
    // verilator lint_off UNUSEDSIGNAL
    // Only the error events and the stream-to-function map are needed here.
    input gfr_evt_t                           intake_evt,
    input gfr_evt_func_t                      intake_evt_func,
    input gfr_evt_t                           check_evt,
    input gfr_evt_func_t                      check_evt_func,
    input logic                               desc_irq_valid,
    input logic            [  MAX_FUNC_W-1:0] desc_irq_func,
    input logic            [       FUNCS-1:0] reset_done,
    input logic                               abort_valid,
    input logic            [MAX_STREAM_W-1:0] abort_stream,
    input gfr_stream_cfg_t [     STREAMS-1:0] stream_cfg,
    input logic                               req_id_reject_valid,
    input logic            [  MAX_FUNC_W-1:0] req_id_reject_func,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               guard_evt_valid,
    input logic            [  MAX_FUNC_W-1:0] guard_evt_func,

    // Status, enables and clears
    output logic [     FUNCS-1:0][IRQ_W-1:0] irq_func_status,
    input  logic [     FUNCS-1:0][IRQ_W-1:0] irq_func_enable,
    output logic [     IRQ_W-1:0]            irq_glb_status,
    input  logic [     IRQ_W-1:0]            irq_glb_enable,
    input  logic                             irq_func_w1c_valid,
    input  logic [MAX_FUNC_W-1:0]            irq_func_w1c_func,
    input  logic [     IRQ_W-1:0]            irq_func_w1c_mask,
    input  logic                             irq_glb_w1c_valid,
    input  logic [     IRQ_W-1:0]            irq_glb_w1c_mask,

    // Lines
    output logic [FUNCS-1:0] irq_func,
    output logic             irq_global
);

  localparam int unsigned STREAM_W = clog2_min1(STREAMS);

  // Function of the aborted stream
  logic [MAX_FUNC_W-1:0] abort_func;

  assign abort_func = stream_cfg[abort_stream[STREAM_W-1:0]].func;

  // Function status sources
  logic [FUNCS-1:0][IRQ_W-1:0] func_set;
  logic [FUNCS-1:0][IRQ_W-1:0] func_clear;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_set[f] = '0;
      func_set[f][FIRQ_UR] = check_evt.cpl_ur && check_evt_func[EVT_CPL_UR] == MAX_FUNC_W'(f);
      func_set[f][FIRQ_CA] = check_evt.cpl_ca && check_evt_func[EVT_CPL_CA] == MAX_FUNC_W'(f);
      func_set[f][FIRQ_POISON] = check_evt.cpl_poisoned &&
          check_evt_func[EVT_CPL_POISONED] == MAX_FUNC_W'(f);
      func_set[f][FIRQ_TIMEOUT] = check_evt.read_timeout &&
          check_evt_func[EVT_READ_TIMEOUT] == MAX_FUNC_W'(f);
      func_set[f][FIRQ_HALTED] = abort_valid && abort_func == MAX_FUNC_W'(f);
      func_set[f][FIRQ_RESET_DONE] = reset_done[f];
      func_set[f][FIRQ_DESC_DONE] = desc_irq_valid && desc_irq_func == MAX_FUNC_W'(f);
      func_set[f][FIRQ_REQ_ID_REJECT] = req_id_reject_valid && req_id_reject_func == MAX_FUNC_W'(f);
      func_set[f][FIRQ_GUARD] = guard_evt_valid && guard_evt_func == MAX_FUNC_W'(f);

      func_clear[f] = (irq_func_w1c_valid && irq_func_w1c_func == MAX_FUNC_W'(f)) ?
          irq_func_w1c_mask : '0;
    end
  end

  // Global status sources
  logic [IRQ_W-1:0] glb_set;
  logic [IRQ_W-1:0] glb_clear;

  always_comb begin
    glb_set = '0;
    glb_set[GIRQ_UNEXPECTED] = check_evt.cpl_unexpected;
    glb_set[GIRQ_WRONG_REQ] = check_evt.cpl_wrong_req;
    glb_set[GIRQ_MISSIZED] = check_evt.cpl_missized;
    glb_set[GIRQ_MALFORMED] = intake_evt.desc_malformed;

    glb_clear = irq_glb_w1c_valid ? irq_glb_w1c_mask : '0;
  end

  // Status registers
  // A set and a W1C of one bit in the same cycle leave the bit set, so an event that races
  // the software clear is still reported.
  logic [FUNCS-1:0][IRQ_W-1:0] func_status_q;
  logic [IRQ_W-1:0] glb_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_status_q <= '0;
      glb_status_q  <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        func_status_q[f] <= (func_status_q[f] & ~func_clear[f]) | func_set[f];
      end
      glb_status_q <= (glb_status_q & ~glb_clear) | glb_set;
    end
  end

  assign irq_func_status = func_status_q;
  assign irq_glb_status  = glb_status_q;

  // Interrupt lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_func   <= '0;
      irq_global <= 1'b0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        irq_func[f] <= |(func_status_q[f] & irq_func_enable[f]);
      end
      irq_global <= |(glb_status_q & irq_glb_enable);
    end
  end

`ifndef SYNTHESIS
  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    for (genvar b = 0; b < IRQ_W; b++) begin : g_bit_check
      // Set wins over a clear in the same cycle
      assert property (@(posedge clk) disable iff (!rst_n) func_set[f][b] |=> func_status_q[f][b]);
      // A clear without a set takes effect
      assert property (@(posedge clk) disable iff (!rst_n)
          func_clear[f][b] && !func_set[f][b] |=> !func_status_q[f][b]);
    end

    // Level line follows the enabled status
    assert property (@(posedge clk) disable iff (!rst_n) irq_func[f] == $past(
        |(func_status_q[f] & irq_func_enable[f])
    ));
  end

  for (genvar b = 0; b < IRQ_W; b++) begin : g_glb_bit_check
    assert property (@(posedge clk) disable iff (!rst_n) glb_set[b] |=> glb_status_q[b]);
    assert property (@(posedge clk) disable iff (!rst_n)
        glb_clear[b] && !glb_set[b] |=> !glb_status_q[b]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) irq_global == $past(
      |(glb_status_q & irq_glb_enable)
  ));
`endif

endmodule
