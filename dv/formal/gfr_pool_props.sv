// Free pool ownership properties

module gfr_pool_props #(
    parameter int unsigned ENTRIES     = 8,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned IDX_W       = 3,
    parameter int unsigned COUNT_W     = 3
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [ENTRIES-1:0]                  release_mask,
    input logic [ENTRIES-1:0]                  free_map,
    input logic [ENTRIES-1:0]                  in_use,
    input logic [ENTRIES-1:0]                  take_mask,
    input logic [QUEUE_DEPTH-1:0][IDX_W-1:0]   queue,
    input logic [COUNT_W-1:0]                  queued,
    input logic                                take0,
    input logic                                take1
);

  // Count owners of every entry
  logic owned_once;
  logic queue_bound;
  logic taken_free;
  logic release_owned;

  always_comb begin
    owned_once = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int owners = int'(free_map[e]) + int'(in_use[e]);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if ((COUNT_W'(i) < queued) && (queue[i] == IDX_W'(e))) begin
          owners++;
        end
      end
      if (owners != 1) begin
        owned_once = 1'b0;
      end
    end
  end

  assign queue_bound   = queued <= COUNT_W'(QUEUE_DEPTH);
  assign taken_free    = (take_mask & in_use) == '0;
  assign release_owned = (release_mask & ~in_use) == '0;

`ifdef FORMAL
  // Proof form, the user's releases are an assumption of the unit proof
`ifdef GFR_POOL_UNIT
  always_comb begin
    if (rst_n) begin
      pool_release_owned : assume (release_owned);
      if (take0 || take1) begin
        pool_take_queued : assume (queued != '0);
      end
      if (take0 && take1) begin
        pool_two_takes : assume (queued >= COUNT_W'(2));
      end
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p4_pool_release_owned : assert (release_owned);
    end
  end
`endif

`ifdef GFR_POOL_PROVED
  // Take the invariants that the pool job proves as given, to keep a larger proof shallow
  always_comb begin
    if (rst_n) begin
      pool_owned_once : assume (owned_once);
      pool_queue_bound : assume (queue_bound);
      pool_take_unowned : assume (taken_free);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p4_pool_owned_once : assert (owned_once);
      p4_pool_queue_bound : assert (queue_bound);
      p4_pool_take_unowned : assert (taken_free);
    end
  end
`endif
`else
  // Simulation form
  p4_pool_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n) owned_once)
  else $error("pool entry owned by other than exactly one of free map, queue and user");

  p4_pool_take_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) taken_free)
  else $error("pool entry handed out while in use");

  p4_pool_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_owned)
  else $error("pool entry freed while not in use");
`endif

endmodule
