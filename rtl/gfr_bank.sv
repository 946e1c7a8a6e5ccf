// Buffer bank

module gfr_bank
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WAIT_LIMIT = 8,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned LANES = cfg_lanes(CFG),
    localparam int unsigned ROWS = cfg_bank_beats(CFG),
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Writes from the writer, port 0 first
    input  logic [1:0]                push,
    input  logic [1:0]                push_next,
    input  logic [1:0][    ROW_W-1:0] push_row,
    input  logic [1:0][    LANES-1:0] push_lanes,
    input  logic [1:0][    LANES-1:0] push_poison,
    input  logic [1:0][DATA_BITS-1:0] push_data,
    output logic                      done,

    // Egress reads
    input  logic                 rd_valid,
    input  logic [    ROW_W-1:0] rd_row,
    output logic                 rd_gnt,
    output logic                 rd_busy,
    output logic                 rd_rvalid,
    output logic [DATA_BITS-1:0] rd_data,
    output logic [    LANES-1:0] rd_poison
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned LANE_BITS = LANE_BYTES * 8;
  localparam int unsigned MARK = DEPTH - 1;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [LANES-1:0] lanes;
    logic [LANES-1:0] poison;
  } write_ctl_t;

  // Write queue, head in entry 0
  write_ctl_t                                queue_ctl     [DEPTH];
  logic       [DATA_BITS-1:0]                queue_data    [DEPTH];
  logic       [  COUNT_W-1:0]                queue_count;
  logic       [   WAIT_W-1:0]                age           [DEPTH];
  logic       [  COUNT_W-1:0]                count_next;
  logic       [   WAIT_W-1:0]                age_next      [DEPTH];
  logic                                      urgent;
  logic                                      urgent_next;
  logic                                      must_write;
  logic                                      busy_q;
  logic                                      done_q;
  logic       [  COUNT_W-1:0]                fill_slot;
  logic                                      lead_valid;
  logic                                      trail_valid;
  logic                                      first_valid;
  logic                                      second_valid;
  logic                                      lone_push;
  write_ctl_t                                lead_ctl;
  write_ctl_t                                trail_ctl;
  logic       [DATA_BITS-1:0]                lead_data;
  logic                                      queued;
  logic                                      write_go;
  logic                                      head_write;
  logic                                      bypass;
  write_ctl_t                                write_ctl;
  logic       [DATA_BITS-1:0]                write_data;

  // Macros and poison bits
  logic       [    LANES-1:0]                lane_ce;
  logic       [    ROW_W-1:0]                ram_addr;
  logic       [    LANES-1:0][LANE_BITS-1:0] lane_rdata;
  logic       [    LANES-1:0]                poison_bits   [ ROWS];

  // Read return
  logic                                      read_stage1;
  logic                                      read_stage2;
  logic       [    LANES-1:0]                poison_stage1;
  logic       [    LANES-1:0]                poison_stage2;
  logic       [DATA_BITS-1:0]                data_stage2;

  // Hold the write while a read wants the bank, unless the queue would pass its mark with this
  // cycle's writes or a queued write would miss its age limit. The writer shows each write a cycle
  // before it arrives, so the busy flag still leaves a register and no push of this cycle reaches
  // the egress read request. Under the writer's rate of at most one write more than there are
  // cycles over any run, the count never passes the depth.
  // A queue at the mark lets reads win while no write arrives. A stream's back-to-back grants can
  // read one bank in three consecutive cycles, and with no job of another stream queued each
  // refused read costs an output cycle.
  assign queued     = queue_count != '0;
  assign must_write = (32'(queue_count) + 32'(push[0]) + 32'(push[1])) > MARK;

  // Age each entry from its push. Entry i needs i + 1 writes, so it is urgent once its age plus i
  // reaches the limit, and every write is performed by age WAIT_LIMIT.
  always_comb begin
    urgent = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((i < int'(queue_count)) && ((int'(age[i]) + i) >= WAIT_LIMIT)) begin
        urgent = 1'b1;
      end
    end
  end

  // Write the head, or a lone push that finds the queue empty, whenever the egress does not read.
  // A push written in its own cycle takes the place of the cycle it would have waited in the queue,
  // which pays for the register on the write done. Two pushes into one bank are both queued, so
  // the read request reaches only the slot enables of the queue, not its data selects.
  assign write_go     = busy_q || (!rd_valid && (queued || lone_push));
  assign head_write   = write_go && queued;
  assign bypass       = write_go && !queued;
  assign rd_gnt       = rd_valid && !busy_q;
  assign rd_busy      = busy_q;
  assign done         = done_q;

  // Queue the pushes that are not written at once, port 0 first
  assign lead_valid   = push[0] || push[1];
  assign trail_valid  = push[0] && push[1];
  assign lone_push    = lead_valid && !trail_valid;
  assign first_valid  = lead_valid && !bypass;
  assign second_valid = trail_valid;
  assign fill_slot    = queue_count - COUNT_W'(head_write);
  assign count_next   = fill_slot + COUNT_W'(first_valid) + COUNT_W'(second_valid);

  always_comb begin
    if (push[0]) begin
      lead_ctl  = '{row: push_row[0], lanes: push_lanes[0], poison: push_poison[0]};
      lead_data = push_data[0];
    end else begin
      lead_ctl  = '{row: push_row[1], lanes: push_lanes[1], poison: push_poison[1]};
      lead_data = push_data[1];
    end
    trail_ctl = '{row: push_row[1], lanes: push_lanes[1], poison: push_poison[1]};
  end

  // Shift out the performed write and append the new ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        queue_ctl[i] <= '0;
      end
      queue_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (first_valid && (fill_slot == COUNT_W'(i))) begin
          queue_ctl[i] <= lead_ctl;
        end else if (second_valid && (fill_slot + COUNT_W'(1) == COUNT_W'(i))) begin
          queue_ctl[i] <= trail_ctl;
        end else if (head_write && (i + 1 < DEPTH)) begin
          queue_ctl[i] <= queue_ctl[(i+1)%DEPTH];
        end
      end
      queue_count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (first_valid && (fill_slot == COUNT_W'(i))) begin
        queue_data[i] <= lead_data;
      end else if (second_valid && (fill_slot + COUNT_W'(1) == COUNT_W'(i))) begin
        queue_data[i] <= push_data[1];
      end else if (head_write && (i + 1 < DEPTH)) begin
        queue_data[i] <= queue_data[(i+1)%DEPTH];
      end
    end
  end

  // Shift ages with their writes, new writes start at zero
  always_comb begin
    urgent_next = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [WAIT_W-1:0] kept;
      kept = (head_write && (i + 1 < DEPTH)) ? age[(i+1)%DEPTH] : age[i];
      if ((first_valid && (fill_slot == COUNT_W'(i)))
          || (second_valid && (fill_slot + COUNT_W'(1) == COUNT_W'(i)))) begin
        age_next[i] = '0;
      end else if (kept != WAIT_W'(WAIT_LIMIT)) begin
        age_next[i] = kept + WAIT_W'(1);
      end else begin
        age_next[i] = kept;
      end
      if ((i < int'(count_next)) && ((int'(age_next[i]) + i) >= WAIT_LIMIT)) begin
        urgent_next = 1'b1;
      end
    end
  end

  // Decide next cycle's busy flag and report this cycle's write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        age[i] <= '0;
      end
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        age[i] <= age_next[i];
      end
      busy_q <= ((32'(count_next) + 32'(push_next[0]) + 32'(push_next[1])) > MARK) || urgent_next;
      done_q <= write_go;
    end
  end

  // One macro per lane, enabled only for the lanes a write covers
  assign write_ctl  = queued ? queue_ctl[0] : lead_ctl;
  assign write_data = queued ? queue_data[0] : lead_data;
  assign ram_addr   = write_go ? write_ctl.row : rd_row;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_ce[l] = rd_gnt || (write_go && write_ctl.lanes[l]);

    gfr_ram_sp #(
        .WIDTH(LANE_BITS),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .ce   (lane_ce[l]),
        .we   (write_go),
        .addr (ram_addr),
        .wdata(write_data[l*LANE_BITS+:LANE_BITS]),
        .rdata(lane_rdata[l])
    );
  end

  // Write poison with its lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        poison_bits[r] <= '0;
      end
    end else if (write_go) begin
      for (int l = 0; l < LANES; l++) begin
        if (write_ctl.lanes[l]) begin
          poison_bits[write_ctl.row][l] <= write_ctl.poison[l];
        end
      end
    end
  end

  // Return read data two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage1   <= 1'b0;
      read_stage2   <= 1'b0;
      poison_stage1 <= '0;
      poison_stage2 <= '0;
    end else begin
      read_stage1 <= rd_gnt;
      read_stage2 <= read_stage1;
      if (rd_gnt) begin
        poison_stage1 <= poison_bits[rd_row];
      end
      if (read_stage1) begin
        poison_stage2 <= poison_stage1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_stage1) begin
      data_stage2 <= lane_rdata;
    end
  end

  assign rd_rvalid = read_stage2;
  assign rd_data   = data_stage2;
  assign rd_poison = poison_stage2;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(fill_slot) + int'(first_valid) + int'(second_valid)) <= DEPTH)
  else $error("gfr_bank: write queue overflow, %0d queued", queue_count);

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= DEPTH)
  else $error("gfr_bank: write queue above its bound");

  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == (must_write || urgent))
  else $error("gfr_bank: busy flag differs from the queue's state");

  a_fill_wins :
  assert property (@(posedge clk) disable iff (!rst_n) must_write |-> (write_go && !rd_gnt))
  else $error("gfr_bank: read granted with the queue at its mark");

  a_urgent_wins :
  assert property (@(posedge clk) disable iff (!rst_n) urgent |-> (write_go && !rd_gnt))
  else $error("gfr_bank: read granted over an urgent write");

  a_write_age :
  assert property (@(posedge clk) disable iff (!rst_n) queued |-> (int'(age[0]) <= WAIT_LIMIT))
  else $error("gfr_bank: head write past its age limit");

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt |-> rd_valid)
  else $error("gfr_bank: grant without a read");

  a_busy_queued :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> queued)
  else $error("gfr_bank: busy with an empty queue");

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) write_go |-> (queued || lone_push))
  else $error("gfr_bank: write performed with nothing to write");

  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> (!queued && !rd_valid))
  else $error("gfr_bank: push written past a queued write or a read");

  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(write_go))
  else $error("gfr_bank: write done without a write");

  a_done_reported :
  assert property (@(posedge clk) disable iff (!rst_n) write_go |=> done)
  else $error("gfr_bank: write performed without its done");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_go && rd_gnt))
  else $error("gfr_bank: read and write in one cycle");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt |-> ##2 rd_rvalid)
  else $error("gfr_bank: read data late");

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid |-> $past(rd_gnt, 2))
  else $error("gfr_bank: read data without a grant");

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n) queued |-> ##[0:WAIT_LIMIT] head_write)
  else $error("gfr_bank: queued write starved");
`endif

endmodule
