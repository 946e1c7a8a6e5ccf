// Banked buffer unit test

module tb_buffer;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = DB / LANE_BYTES;
  localparam int unsigned LANE_BITS = LANE_BYTES * 8;
  localparam int unsigned BANK_ROWS = CFG.buf_bytes / DB / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);

  // Bank policy from the buffer description
  localparam int unsigned DEPTH = 3;
  localparam int unsigned WAIT_LIMIT = 8;

  // Run shape
  localparam int unsigned PHASE_CYCLES = 1000;
  localparam int unsigned HOT_ROWS = 16;
  localparam int unsigned RESET_CYCLES = 3;

  class write_c;
    int                   age;
    int                   row;
    logic [    LANES-1:0] lanes;
    logic [    LANES-1:0] poison;
    logic [DATA_BITS-1:0] data;
  endclass

  class read_c;
    int                   row;
    logic [DATA_BITS-1:0] data;
    logic [    LANES-1:0] known;
    logic [    LANES-1:0] poison;
  endclass

  logic                                            clk;
  logic                                            rst_n;
  logic         [          1:0]                    bwr_valid;
  gfr_bank_wr_t [          1:0]                    bwr;
  logic         [          1:0][    DATA_BITS-1:0] bwr_data;
  logic         [    BANKS-1:0]                    bwr_done;
  logic         [          1:0]                    bwr_next_valid;
  logic         [          1:0][$clog2(BANKS)-1:0] bwr_next_bank;
  gfr_bank_wr_t [          1:0]                    next_bwr;
  logic         [          1:0][    DATA_BITS-1:0] next_data;
  logic         [    BANKS-1:0]                    brd_valid;
  logic         [    BANKS-1:0][  BANK_ADDR_W-1:0] brd_addr;
  logic         [    BANKS-1:0]                    brd_gnt;
  logic         [    BANKS-1:0]                    brd_busy;
  logic         [    BANKS-1:0]                    brd_rvalid;
  logic         [    BANKS-1:0][    DATA_BITS-1:0] brd_data;
  logic         [    BANKS-1:0][        LANES-1:0] brd_poison;

  // Model of the macros and the queues
  logic         [DATA_BITS-1:0]                    mem_data        [BANKS] [BANK_ROWS];
  logic         [    LANES-1:0]                    mem_known       [BANKS] [BANK_ROWS];
  logic         [    LANES-1:0]                    mem_poison      [BANKS] [BANK_ROWS];
  write_c                                          pending         [BANKS] [        $];
  read_c                                           in_flight       [BANKS] [        $];
  int                                              due_cycle       [BANKS] [        $];
  int                                              pushed_last     [BANKS];
  bit                                              wrote_last      [BANKS];

  string                                           test_name;
  int                                              cycle;
  int                                              errors;
  int                                              total_cycles;
  int                                              reset_at;
  int                                              reset_left;
  int                                              pressure;
  int                                              write_rate;
  int                                              double_rate;

  int                                              n_writes;
  int                                              n_doubles;
  int                                              n_reads;
  int                                              n_checked_lanes;
  int                                              n_fill_wins;
  int                                              n_aged_wins;
  int                                              n_bypass;
  int                                              n_resets;
  int                                              max_queue;

  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .bwr_valid     (bwr_valid),
      .bwr           (bwr),
      .bwr_data      (bwr_data),
      .bwr_done      (bwr_done),
      .bwr_next_valid(bwr_next_valid),
      .bwr_next_bank (bwr_next_bank),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (brd_gnt),
      .brd_busy      (brd_busy),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int rand_pct();
    return int'($urandom_range(99, 0));
  endfunction

  // Rows are drawn mostly from a small set so reads find written data
  function automatic int pick_row();
    return (rand_pct() < 80) ? int'($urandom_range(HOT_ROWS - 1, 0)) :
        int'($urandom_range(BANK_ROWS - 1, 0));
  endfunction

  function automatic void forget_memory();
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < BANK_ROWS; r++) begin
        mem_known[b][r] = '0;
      end
    end
  endfunction

  function automatic void apply_write(input int b, input write_c w);
    for (int l = 0; l < LANES; l++) begin
      if (w.lanes[l]) begin
        mem_data[b][w.row][l*LANE_BITS+:LANE_BITS] = w.data[l*LANE_BITS+:LANE_BITS];
        mem_known[b][w.row][l] = 1'b1;
        mem_poison[b][w.row][l] = w.poison[l];
      end
    end
  endfunction

  // Arbitration, queue bound and performed writes
  function automatic void check_banks();
    bit bypass[BANKS];
    for (int b = 0; b < BANKS; b++) begin
      int queued;
      int arrivals;
      bit fill;
      bit urgent;
      bit busy;
      bit write_wins;
      queued = pending[b].size();
      if (queued > max_queue) begin
        max_queue = queued;
      end
      if (queued > int'(DEPTH)) begin
        fail($sformatf("bank %0d holds %0d writes", b, queued));
      end
      if (brd_gnt[b] && !brd_valid[b]) begin
        fail($sformatf("bank %0d granted without a read", b));
      end

      // Count this cycle's pushes and find a write that would miss its age limit
      arrivals = 0;
      for (int i = 0; i < 2; i++) begin
        if (bwr_valid[i] && (int'(bwr[i].addr) % BANKS == b)) begin
          arrivals++;
        end
      end
      fill   = queued + arrivals >= int'(DEPTH);
      urgent = 1'b0;
      for (int i = 0; i < queued; i++) begin
        if (pending[b][i].age > int'(WAIT_LIMIT)) begin
          fail($sformatf("bank %0d write %0d waited %0d cycles", b, i, pending[b][i].age));
        end
        if (pending[b][i].age + i >= int'(WAIT_LIMIT)) begin
          urgent = 1'b1;
        end
      end

      // Busy from the queue alone, a lone push written at once, done a cycle after the write
      busy = queued > 0 && (fill || urgent);
      write_wins = busy || (!brd_valid[b] && (queued > 0 || arrivals == 1));
      bypass[b] = write_wins && queued == 0;
      if (brd_busy[b] != busy) begin
        fail($sformatf(
             "bank %0d busy %0d with %0d queued, urgent %0d", b, brd_busy[b], queued, urgent));
      end
      if (bwr_done[b] != wrote_last[b] || (brd_valid[b] && brd_gnt[b] == write_wins)) begin
        fail($sformatf(
             "bank %0d with %0d queued, %0d arriving, urgent %0d, read %0d: gnt %0d done %0d",
             b,
             queued,
             arrivals,
             urgent,
             brd_valid[b],
             brd_gnt[b],
             bwr_done[b]
             ));
      end
      wrote_last[b] = write_wins;
      if (brd_valid[b] && fill) begin
        n_fill_wins++;
      end else if (brd_valid[b] && write_wins) begin
        n_aged_wins++;
      end
      if (bypass[b]) begin
        n_bypass++;
      end

      // Apply the performed write lane by lane
      if (write_wins && queued > 0) begin
        apply_write(b, pending[b].pop_front());
      end

      // Age the writes left behind
      foreach (pending[b][i]) begin
        pending[b][i].age++;
      end
    end

    // Queue this cycle's writes, port 0 first, less a push written at once
    for (int i = 0; i < 2; i++) begin
      if (bwr_valid[i]) begin
        write_c w;
        int address;
        w = new;
        w.age = 0;
        address = int'(bwr[i].addr);
        w.row = address / BANKS;
        w.lanes = bwr[i].lanes[LANES-1:0];
        w.poison = bwr[i].poison[LANES-1:0];
        w.data = bwr_data[i];
        if (bypass[address%BANKS]) begin
          apply_write(address % BANKS, w);
          bypass[address%BANKS] = 1'b0;
        end else begin
          pending[address%BANKS].push_back(w);
        end
      end
    end
  endfunction

  // Read data against the memory at the granted cycle
  function automatic void check_reads();
    for (int b = 0; b < BANKS; b++) begin
      if (due_cycle[b].size() != 0 && due_cycle[b][0] == cycle) begin
        read_c rd;
        void'(due_cycle[b].pop_front());
        rd = in_flight[b].pop_front();
        if (!brd_rvalid[b]) begin
          fail($sformatf("bank %0d read data missing", b));
        end else begin
          for (int l = 0; l < LANES; l++) begin
            if (rd.known[l]) begin
              n_checked_lanes++;
              if (brd_data[b][l*LANE_BITS+:LANE_BITS] !== rd.data[l*LANE_BITS+:LANE_BITS]) begin
                fail($sformatf("bank %0d row %0h lane %0d data differs", b, rd.row, l));
              end
              if (brd_poison[b][l] !== rd.poison[l]) begin
                fail($sformatf(
                     "bank %0d row %0h lane %0d poison %0d, expected %0d",
                     b,
                     rd.row,
                     l,
                     brd_poison[b][l],
                     rd.poison[l]
                     ));
              end
            end
          end
        end
      end else if (brd_rvalid[b]) begin
        fail($sformatf("bank %0d read data without a grant", b));
      end
      if (brd_valid[b] && brd_gnt[b]) begin
        read_c rd;
        int row;
        rd = new;
        row = int'(brd_addr[b]);
        rd.row = row;
        rd.data = mem_data[b][row];
        rd.known = mem_known[b][row];
        rd.poison = mem_poison[b][row];
        in_flight[b].push_back(rd);
        due_cycle[b].push_back(cycle + 2);
        n_reads++;
      end
    end
  endfunction

  // Plan the writes of the next cycle, which the banks see a cycle ahead as the writer shows
  // them. Two writes may share a bank only after a cycle without one, which keeps arrivals within
  // one more than the cycles of any run, as the writer guarantees.
  function automatic void drive_writes();
    int count;
    int bank[2];
    int pushes[BANKS];
    bwr_next_valid <= '0;
    for (int b = 0; b < BANKS; b++) begin
      pushes[b] = 0;
    end
    count = (rand_pct() < write_rate) ? ((rand_pct() < 50) ? 2 : 1) : 0;
    for (int i = 0; i < count; i++) begin
      gfr_bank_wr_t w;
      logic [LANES-1:0] lanes;
      int row;
      if (i == 1 && rand_pct() < double_rate) begin
        bank[i] = bank[0];
      end else begin
        bank[i] = int'($urandom_range(BANKS - 1, 0));
      end
      if (pushes[bank[i]] == 1 && pushed_last[bank[i]] != 0) begin
        bank[i] = (bank[i] + 1) % BANKS;
      end
      if (pushes[bank[i]] == 1 && pushed_last[bank[i]] != 0) begin
        continue;
      end
      pushes[bank[i]]++;
      row = pick_row();
      lanes = LANES'($urandom_range((1 << LANES) - 1, 1));
      w = '0;
      w.addr = MAX_BEAT_ADDR_W'(row * BANKS + bank[i]);
      w.lanes = MAX_LANES'(lanes);
      w.poison = MAX_LANES'(lanes & LANES'($urandom));
      bwr_next_valid[i] <= 1'b1;
      bwr_next_bank[i] <= bank[i][$clog2(BANKS)-1:0];
      next_bwr[i] <= w;
      next_data[i] <= {(DATA_BITS / 32) {$urandom}};
      n_writes++;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (pushes[b] == 2) begin
        n_doubles++;
      end
      pushed_last[b] = pushes[b];
    end
  endfunction

  function automatic void drive_reads();
    brd_valid <= '0;
    for (int b = 0; b < BANKS; b++) begin
      if (rand_pct() < pressure) begin
        brd_valid[b] <= 1'b1;
        brd_addr[b]  <= BANK_ADDR_W'(pick_row());
      end
    end
  endfunction

  function automatic void set_phase();
    if (cycle % PHASE_CYCLES != 0) begin
      return;
    end
    case ((cycle / PHASE_CYCLES) % 4)
      0: begin
        pressure = 100;
        write_rate = 90;
        double_rate = 80;
      end
      1: begin
        pressure = 50;
        write_rate = 70;
        double_rate = 50;
      end
      2: begin
        pressure = 0;
        write_rate = 100;
        double_rate = 80;
      end
      default: begin
        pressure = 90;
        write_rate = 20;
        double_rate = 50;
      end
    endcase
    $display("cycle %0d: read pressure %0d%%, write rate %0d%%, shared-bank pairs %0d%%", cycle,
             pressure, write_rate, double_rate);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      check_banks();
      check_reads();
    end
    bwr_valid <= bwr_next_valid;
    bwr <= next_bwr;
    bwr_data <= next_data;
    bwr_next_valid <= '0;
    brd_valid <= '0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
      end
    end else if (cycle == reset_at) begin
      $display("cycle %0d: reset in mid-traffic", cycle);
      rst_n <= 1'b0;
      bwr_valid <= '0;
      reset_left = RESET_CYCLES;
      n_resets++;
      for (int b = 0; b < BANKS; b++) begin
        pending[b].delete();
        in_flight[b].delete();
        due_cycle[b].delete();
        pushed_last[b] = 0;
        wrote_last[b]  = 1'b0;
      end

      // Data written before the reset is not checked again
      forget_memory();
    end else if (cycle < total_cycles) begin
      set_phase();
      drive_writes();
      drive_reads();
    end
  end

  initial begin
    total_cycles = 20000;
    test_name = "tb_buffer";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", total_cycles));
    $display("tb_buffer: build %0d, %0d banks of %0d rows, %0d lanes, %0d cycles", BUILD, BANKS,
             BANK_ROWS, LANES, total_cycles);
    rst_n = 1'b0;
    bwr_valid = '0;
    bwr = '0;
    bwr_data = '0;
    bwr_next_valid = '0;
    bwr_next_bank = '0;
    next_bwr = '0;
    next_data = '0;
    brd_valid = '0;
    brd_addr = '0;
    cycle = 0;
    errors = 0;
    reset_left = 4;
    reset_at = total_cycles / 2 + 7;
    for (int b = 0; b < BANKS; b++) begin
      pushed_last[b] = 0;
      wrote_last[b]  = 1'b0;
    end
    forget_memory();

    wait (cycle >= total_cycles + 40);
    for (int b = 0; b < BANKS; b++) begin
      if (pending[b].size() != 0 || in_flight[b].size() != 0) begin
        fail($sformatf(
             "bank %0d left %0d writes and %0d reads", b, pending[b].size(), in_flight[b].size()));
      end
    end

    $display("writes %0d, shared-bank pairs %0d, reads %0d, lanes checked %0d", n_writes,
             n_doubles, n_reads, n_checked_lanes);
    $display(
        "writes won at the mark %0d, on age %0d, written at once %0d, largest queue %0d, resets %0d",
        n_fill_wins, n_aged_wins, n_bypass, max_queue, n_resets);
    if (n_doubles < 100 || n_fill_wins < 100 || n_aged_wins < 20 || n_bypass < 100
        || n_checked_lanes < 1000 || max_queue != int'(DEPTH) || n_resets < 1) begin
      fail("run did not reach every case");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
