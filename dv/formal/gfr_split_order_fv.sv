// Splitter cut order invariants

module gfr_split_order_fv
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [1:0]                   pop_pipe,
    input logic [1:0][MAX_STREAM_W-1:0] pop_pipe_stream
);

  localparam int unsigned MRRS_CODE_TOP = $clog2(CFG.max_mrrs) - 7;
  localparam int unsigned CUT_SLOTS = 8;
  localparam int unsigned READY_SLOTS = 2;
  localparam int unsigned SPOTS = 3;
  // Places between the pick and the issue port: the output register, the ready queue,
  // collection, the cut queue and the three cut stages
  localparam int unsigned PLACES = 1 + READY_SLOTS + 1 + CUT_SLOTS + 3;
  // Depth of the queue of descriptors that gfr_split_props keeps per stream
  localparam int unsigned QUEUE = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  // Compare the full request address, or only its page offset where the job leaves the
  // full address out
`ifdef GFR_SPLIT_PAGE_ONLY
  localparam int unsigned AW = PAGE_BITS;
`else
  localparam int unsigned AW = ADDR_W;
`endif

  // Read at one place, oldest place first
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [AW-1:0]         addr;
    logic [READ_LEN_W-1:0] length;
    logic                  first;
    logic                  last;
  } place_t;

  place_t [PLACES-1:0] places;

  always_comb begin
    places = '0;

    // Output register, unless it holds a reissue
    places[0].valid = u_splitter.u_issue.out_valid && !u_splitter.u_issue.out_reissue;
    places[0].stream = u_splitter.u_issue.out_issue.stream[STREAM_W-1:0];
`ifdef GFR_SPLIT_PAGE_ONLY
    places[0].addr = u_splitter.u_issue.out_issue.addr_lo;
`else
    places[0].addr = u_splitter.u_issue.out_req.addr;
`endif
    places[0].length = u_splitter.u_issue.out_issue.length;
    places[0].first = u_splitter.u_issue.out_issue.desc_first;
    places[0].last = u_splitter.u_issue.out_issue.desc_last;

    // Ready queue from its head
    for (int k = 0; k < READY_SLOTS; k++) begin
      places[1+k].valid = 32'(k) < 32'(u_splitter.u_issue.u_ready_fifo.count);
      for (int i = 0; i < READY_SLOTS; i++) begin
        if (1'(i) == 1'(u_splitter.u_issue.u_ready_fifo.read_ptr + 1'(k))) begin
          places[1+k].stream =
              u_splitter.u_issue.u_ready_fifo.entries[i].read.stream[STREAM_W-1:0];
          places[1+k].addr = AW'(u_splitter.u_issue.u_ready_fifo.entries[i].read.addr);
          places[1+k].length = u_splitter.u_issue.u_ready_fifo.entries[i].read.length;
          places[1+k].first = u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_first;
          places[1+k].last = u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_last;
        end
      end
    end

    // Collection
    places[3].valid = u_splitter.u_issue.collect_valid;
    places[3].stream = u_splitter.u_issue.collect_read.stream[STREAM_W-1:0];
    places[3].addr = AW'(u_splitter.u_issue.collect_read.addr);
    places[3].length = u_splitter.u_issue.collect_read.length;
    places[3].first = u_splitter.u_issue.collect_read.desc_first;
    places[3].last = u_splitter.u_issue.collect_read.desc_last;

    // Cut queue from its head
    for (int k = 0; k < CUT_SLOTS; k++) begin
      places[4+k].valid = 32'(k) < 32'(u_splitter.u_issue.u_cut_fifo.count);
      for (int i = 0; i < CUT_SLOTS; i++) begin
        if (3'(i) == 3'(u_splitter.u_issue.u_cut_fifo.read_ptr + 3'(k))) begin
          places[4+k].stream = u_splitter.u_issue.u_cut_fifo.entries[i].stream[STREAM_W-1:0];
          places[4+k].addr = AW'(u_splitter.u_issue.u_cut_fifo.entries[i].addr);
          places[4+k].length = u_splitter.u_issue.u_cut_fifo.entries[i].length;
          places[4+k].first = u_splitter.u_issue.u_cut_fifo.entries[i].desc_first;
          places[4+k].last = u_splitter.u_issue.u_cut_fifo.entries[i].desc_last;
        end
      end
    end

    // Cut stages, the address as each stage will form it
    places[12].valid = u_splitter.u_cut.p4_valid;
    places[12].stream = u_splitter.u_cut.p4_stream;
    places[12].addr = AW'({u_splitter.u_cut.p4_addr_high + (ADDR_W - DESC_LEN_W)'(u_splitter.u_cut.p4_carry),
                           u_splitter.u_cut.p4_addr_low});
    places[12].length = u_splitter.u_cut.p4_len;
    places[12].first = u_splitter.u_cut.p4_first;
    places[12].last = u_splitter.u_cut.p4_last;

    places[13].valid = u_splitter.u_cut.p3_valid;
    places[13].stream = u_splitter.u_cut.p3_stream;
    places[13].addr = AW'(u_splitter.u_cut.p3_addr + ADDR_W'(u_splitter.u_cut.p3_off));
    places[13].length = u_splitter.u_cut.p3_len;
    places[13].first = u_splitter.u_cut.p3_first;
    places[13].last = u_splitter.u_cut.p3_last;

    places[14].valid = u_splitter.u_cut.p2_valid;
    places[14].stream = u_splitter.u_cut.p2_stream;
    places[14].addr = AW'(u_splitter.u_cut.stored_desc.addr + ADDR_W'(
        u_splitter.u_cut.stored_desc.length - u_splitter.u_cut.p2_after -
        DESC_LEN_W'(u_splitter.u_cut.p2_len)));
    places[14].length = u_splitter.u_cut.p2_len;
    places[14].first = u_splitter.u_cut.p2_first;
    places[14].last = u_splitter.u_cut.p2_last;
  end

  // Descriptor store word of a stream's entry
  function automatic gfr_qdesc_t stored(input logic [STREAM_W-1:0] stream,
                                        input logic [1:0] entry);
    return gfr_qdesc_t'(u_splitter.u_cut.u_desc_ram.g_flops.words[{stream, entry}]);
  endfunction

  // Next read of a held descriptor, with the step begun in the last cycle finished
  function automatic logic [READ_LEN_W-1:0] next_len(input int s, input int i);
    if ((i == 0) && u_splitter.step_valid && u_splitter.step_gnt[s]) begin
      return u_splitter.step_len;
    end
    return u_splitter.st_next[s][i].len;
  endfunction

  function automatic logic [DESC_LEN_W-1:0] next_after(input int s, input int i);
    if ((i == 0) && u_splitter.step_valid && u_splitter.step_gnt[s]) begin
      return u_splitter.step_rest;
    end
    return u_splitter.st_next[s][i].after;
  endfunction

  // Lengths of the held descriptors and of the cuts on their way
  logic inv_lengths;
  logic inv_room;
  logic inv_quiet;

  always_comb begin
    inv_lengths = 1'b1;
    inv_room = 1'b1;
    inv_quiet = 1'b1;

    for (int s = 0; s < STREAMS; s++) begin
      logic [DESC_LEN_W-1:0] rest;
      rest = next_after(s, 0) + DESC_LEN_W'(next_len(s, 0));
      for (int i = 0; i < SPOTS; i++) begin
        if (i < 32'(u_splitter.st_count[s])) begin
          inv_lengths &= next_len(s, i) != '0;
          inv_lengths &= u_splitter.st_next[s][i].last == (next_after(s, i) == '0);
          inv_lengths &= 32'(next_after(s, i)) + 32'(next_len(s, i)) <= DESC_LEN_MAX;
          inv_lengths &= 32'(u_splitter.st_next[s][i].mrrs) <= MRRS_CODE_TOP;
        end
      end

      // A cut again keeps the bytes left and the first flag of the stream's next read
      if (u_splitter.u_cut.p2_recut && (u_splitter.u_cut.p2_stream == STREAM_W'(s))) begin
        inv_lengths &= u_splitter.u_cut.p2_after + DESC_LEN_W'(u_splitter.u_cut.p2_len) == rest;
        inv_lengths &= u_splitter.u_cut.p2_first == u_splitter.st_first[s];
      end
      if (u_splitter.u_cut.p3_recut && (u_splitter.u_cut.p3_stream == STREAM_W'(s))) begin
        inv_lengths &= u_splitter.u_cut.p3_rem == rest;
        inv_lengths &= u_splitter.u_cut.p3_first == u_splitter.st_first[s];
      end
      if (u_splitter.u_cut.recut_hold_valid &&
          (u_splitter.u_cut.recut_hold_stream == STREAM_W'(s))) begin
        inv_lengths &= u_splitter.u_cut.recut_hold_rem == rest;
        inv_lengths &= u_splitter.u_cut.recut_hold_first == u_splitter.st_first[s];
      end
      if (u_splitter.u_cut.fin_valid && u_splitter.u_cut.fin_recut &&
          (u_splitter.u_cut.fin_stream == STREAM_W'(s))) begin
        inv_lengths &= u_splitter.u_cut.fin_rem == rest;
        inv_lengths &= u_splitter.u_cut.fin_first == u_splitter.st_first[s];
      end
    end

    // First cuts and cuts again
    if (u_splitter.u_cut.load_valid) begin
      inv_lengths &= (u_splitter.u_cut.load_desc.length != '0) &&
          (32'(u_splitter.u_cut.load_desc.length) <= DESC_LEN_MAX);
      inv_lengths &= 32'(u_splitter.u_cut.load_mrrs) <= MRRS_CODE_TOP;
    end
    if (u_splitter.u_cut.recut_hold_valid) begin
      inv_lengths &= 32'(u_splitter.u_cut.recut_hold_mrrs) <= MRRS_CODE_TOP;
    end
    if (u_splitter.u_cut.fin_valid) begin
      inv_lengths &= u_splitter.u_cut.fin_len != '0;
      inv_lengths &= 32'(u_splitter.u_cut.fin_len) <= 32'(u_splitter.u_cut.fin_rem);
      inv_lengths &= u_splitter.u_cut.fin_last ==
          (32'(u_splitter.u_cut.fin_len) == 32'(u_splitter.u_cut.fin_rem));
      inv_lengths &= 32'(u_splitter.u_cut.fin_rem) <= DESC_LEN_MAX;
      inv_lengths &= 32'(u_splitter.u_cut.fin_mrrs) <= MRRS_CODE_TOP;
      inv_lengths &= u_splitter.u_cut.fin_recut || u_splitter.u_cut.fin_first;
    end

    // Reads from the pick to the cut queue fit in it
    inv_room &= 32'(u_splitter.u_issue.u_cut_fifo.count) + 32'(u_splitter.read_go) +
        32'(u_splitter.u_cut.p2_valid) + 32'(u_splitter.u_cut.p3_valid) +
        32'(u_splitter.u_cut.p4_valid) <= CUT_SLOTS;

    // No function reset reaches the issue stages or the property module
    inv_quiet &= u_splitter.func_quiesce_q == '0;
    inv_quiet &= u_splitter.u_issue.drop_left == '0;
    inv_quiet &= u_splitter.u_split_props.lost == '0;
    for (int k = 0; k < 2; k++) begin
      inv_quiet &= 32'(pop_pipe_stream[k]) < STREAMS;
    end
  end

  // Reads of each stream in order against the descriptors that gfr_split_props follows
  // Walk the places from the oldest, starting at the next byte that the property module
  // expects, and step past each read of the stream. The walk must end where the stream's
  // next read will be cut.
  logic [STREAMS-1:0] inv_chain;
  logic [STREAMS-1:0] inv_held;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [         4:0] ended;
      logic [DESC_LEN_W-1:0] offset;
      logic [   QUEUE_W-1:0] next;
      logic [         1:0] held;
      logic                fin_here;
      logic                load_here;
      logic [        31:0] popping;

      inv_chain[s] = 1'b1;
      inv_held[s] = 1'b1;
      ended = '0;
      offset = u_splitter.u_split_props.sent[s];

      for (int p = 0; p < PLACES; p++) begin
        if (places[p].valid && (places[p].stream == STREAM_W'(s))) begin
          logic [   QUEUE_W-1:0] at;
          logic [        AW-1:0] base;
          logic [DESC_LEN_W-1:0] length;
          logic [          31:0] ends;
          at = u_splitter.u_split_props.head[s] + QUEUE_W'(ended);
          base = AW'(u_splitter.u_split_props.desc_addr[s][at]);
          length = u_splitter.u_split_props.desc_length[s][at];
          ends = 32'(offset) + 32'(places[p].length);
          inv_chain[s] &= 32'(ended) < 32'(u_splitter.u_split_props.count[s]);
          inv_chain[s] &= places[p].addr == base + AW'(offset);
          inv_chain[s] &= places[p].length != '0;
          inv_chain[s] &= ends <= 32'(length);
          inv_chain[s] &= places[p].last == (ends == 32'(length));
          inv_chain[s] &= places[p].first == (offset == '0);
          if (places[p].last) begin
            ended = ended + 5'd1;
            offset = '0;
          end else begin
            offset = DESC_LEN_W'(ends);
          end
        end
      end

      // Descriptors held, loaded and on their way follow the last one with reads in flight
      held = u_splitter.st_count[s];
      fin_here = u_splitter.u_cut.fin_valid && !u_splitter.u_cut.fin_recut &&
          (u_splitter.u_cut.fin_stream == STREAM_W'(s));
      load_here = u_splitter.u_cut.load_valid && (u_splitter.u_cut.load_stream == STREAM_W'(s));
      popping = 32'(pop_pipe[0] && (pop_pipe_stream[0] == MAX_STREAM_W'(s))) +
          32'(pop_pipe[1] && (pop_pipe_stream[1] == MAX_STREAM_W'(s)));
      next = u_splitter.u_split_props.head[s] + QUEUE_W'(ended);
      inv_held[s] &= 32'(u_splitter.u_split_props.count[s]) ==
          32'(ended) + 32'(held) + 32'(fin_here) + 32'(load_here);
      inv_held[s] &= 32'(u_splitter.u_split_props.count[s]) + popping < QUEUE;
      if (held != '0) begin
        inv_held[s] &= 32'(offset) + 32'(next_after(s, 0)) + 32'(next_len(s, 0)) ==
            32'(u_splitter.u_split_props.desc_length[s][next]);
        inv_held[s] &= u_splitter.st_first[s] == (offset == '0);
      end else begin
        inv_held[s] &= offset == '0;
      end
      for (int i = 0; i < SPOTS; i++) begin
        if (i < 32'(held)) begin
          gfr_qdesc_t            desc;
          logic [   QUEUE_W-1:0] at;
          at = next + QUEUE_W'(i);
          desc = stored(STREAM_W'(s), u_splitter.st_next[s][i].entry);
          inv_held[s] &= AW'(desc.addr) == AW'(u_splitter.u_split_props.desc_addr[s][at]);
          inv_held[s] &= desc.length == u_splitter.u_split_props.desc_length[s][at];
          if (i != 0) begin
            inv_held[s] &= 32'(next_after(s, i)) + 32'(next_len(s, i)) == 32'(desc.length);
          end
        end
      end
      if (fin_here) begin
        gfr_qdesc_t            desc;
        logic [   QUEUE_W-1:0] at;
        at = next + QUEUE_W'(held);
        desc = stored(STREAM_W'(s), u_splitter.u_cut.fin_entry);
        inv_held[s] &= AW'(desc.addr) == AW'(u_splitter.u_split_props.desc_addr[s][at]);
        inv_held[s] &= desc.length == u_splitter.u_split_props.desc_length[s][at];
        inv_held[s] &= u_splitter.u_cut.fin_rem == desc.length;
      end
      if (load_here) begin
        logic [QUEUE_W-1:0] at;
        at = next + QUEUE_W'(held) + QUEUE_W'(fin_here);
        inv_held[s] &= AW'(u_splitter.u_cut.load_desc.addr) ==
            AW'(u_splitter.u_split_props.desc_addr[s][at]);
        inv_held[s] &= u_splitter.u_cut.load_desc.length ==
            u_splitter.u_split_props.desc_length[s][at];
      end
    end
  end

  // The lengths group rests on the order group only, and the walk on both
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef GFR_SPLIT_PROVE_LENGTHS
      split_inv_lengths : assert (inv_lengths && inv_room && inv_quiet);
`else
      assume (inv_lengths && inv_room && inv_quiet);
`endif
`ifdef GFR_SPLIT_PROVE_CHAIN
      split_inv_chain : assert (&inv_chain);
      split_inv_held : assert (&inv_held);
`endif
    end
  end
`endif

endmodule
