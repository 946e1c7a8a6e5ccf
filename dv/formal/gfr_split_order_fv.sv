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
    input logic [1:0][MAX_STREAM_W-1:0] pop_pipe_stream,
    input logic [    STREAM_W-1:0]      followed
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

  // Read at one place
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [AW-1:0]         addr;
    logic [READ_LEN_W-1:0] length;
    logic                  first;
    logic                  last;
  } place_t;

  // Descriptor in the property module's queue, by its entry, and a byte offset in it
  typedef struct packed {
    logic [QUEUE_W-1:0]    at;
    logic [DESC_LEN_W-1:0] offset;
  } mark_t;

  // Places by register: the output register, the ready queue entries, collection, the cut
  // queue entries, and the cut stages P4, P3 and P2
  localparam int unsigned OUT = 0;
  localparam int unsigned READY = 1;
  localparam int unsigned COLLECT = READY + READY_SLOTS;
  localparam int unsigned CUT = COLLECT + 1;
  localparam int unsigned P4 = CUT + CUT_SLOTS;
  localparam int unsigned P3 = P4 + 1;
  localparam int unsigned P2 = P3 + 1;

  place_t [PLACES-1:0] places;

  always_comb begin
    places = '0;

    places[OUT].valid = u_splitter.u_issue.out_valid && !u_splitter.u_issue.out_reissue;
    places[OUT].stream = u_splitter.u_issue.out_issue.stream[STREAM_W-1:0];
`ifdef GFR_SPLIT_PAGE_ONLY
    places[OUT].addr = u_splitter.u_issue.out_issue.addr_lo;
`else
    places[OUT].addr = u_splitter.u_issue.out_req.addr;
`endif
    places[OUT].length = u_splitter.u_issue.out_issue.length;
    places[OUT].first = u_splitter.u_issue.out_issue.desc_first;
    places[OUT].last = u_splitter.u_issue.out_issue.desc_last;

    for (int i = 0; i < READY_SLOTS; i++) begin
      places[READY+i].valid = 32'(1'(1'(i) - u_splitter.u_issue.u_ready_fifo.read_ptr)) <
          32'(u_splitter.u_issue.u_ready_fifo.count);
      places[READY+i].stream = u_splitter.u_issue.u_ready_fifo.entries[i].read.stream[STREAM_W-1:0];
      places[READY+i].addr = AW'(u_splitter.u_issue.u_ready_fifo.entries[i].read.addr);
      places[READY+i].length = u_splitter.u_issue.u_ready_fifo.entries[i].read.length;
      places[READY+i].first = u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_first;
      places[READY+i].last = u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_last;
    end

    places[COLLECT].valid = u_splitter.u_issue.collect_valid;
    places[COLLECT].stream = u_splitter.u_issue.collect_read.stream[STREAM_W-1:0];
    places[COLLECT].addr = AW'(u_splitter.u_issue.collect_read.addr);
    places[COLLECT].length = u_splitter.u_issue.collect_read.length;
    places[COLLECT].first = u_splitter.u_issue.collect_read.desc_first;
    places[COLLECT].last = u_splitter.u_issue.collect_read.desc_last;

    for (int i = 0; i < CUT_SLOTS; i++) begin
      places[CUT+i].valid = 32'(3'(3'(i) - u_splitter.u_issue.u_cut_fifo.read_ptr)) <
          32'(u_splitter.u_issue.u_cut_fifo.count);
      places[CUT+i].stream = u_splitter.u_issue.u_cut_fifo.entries[i].stream[STREAM_W-1:0];
      places[CUT+i].addr = AW'(u_splitter.u_issue.u_cut_fifo.entries[i].addr);
      places[CUT+i].length = u_splitter.u_issue.u_cut_fifo.entries[i].length;
      places[CUT+i].first = u_splitter.u_issue.u_cut_fifo.entries[i].desc_first;
      places[CUT+i].last = u_splitter.u_issue.u_cut_fifo.entries[i].desc_last;
    end

    // Cut stages, with the address as each stage will form it
    places[P4].valid = u_splitter.u_cut.p4_valid;
    places[P4].stream = u_splitter.u_cut.p4_stream;
    places[P4].addr = AW'({u_splitter.u_cut.p4_addr_high +
                           (ADDR_W - DESC_LEN_W)'(u_splitter.u_cut.p4_carry),
                           u_splitter.u_cut.p4_addr_low});
    places[P4].length = u_splitter.u_cut.p4_len;
    places[P4].first = u_splitter.u_cut.p4_first;
    places[P4].last = u_splitter.u_cut.p4_last;

    places[P3].valid = u_splitter.u_cut.p3_valid;
    places[P3].stream = u_splitter.u_cut.p3_stream;
    places[P3].addr = AW'(u_splitter.u_cut.p3_addr + ADDR_W'(u_splitter.u_cut.p3_off));
    places[P3].length = u_splitter.u_cut.p3_len;
    places[P3].first = u_splitter.u_cut.p3_first;
    places[P3].last = u_splitter.u_cut.p3_last;

    places[P2].valid = u_splitter.u_cut.p2_valid;
    places[P2].stream = u_splitter.u_cut.p2_stream;
    places[P2].addr = AW'(u_splitter.u_cut.stored_desc.addr + ADDR_W'(DESC_LEN_W'(
        u_splitter.u_cut.stored_desc.length - u_splitter.u_cut.p2_after -
        DESC_LEN_W'(u_splitter.u_cut.p2_len))));
    places[P2].length = u_splitter.u_cut.p2_len;
    places[P2].first = u_splitter.u_cut.p2_first;
    places[P2].last = u_splitter.u_cut.p2_last;
  end

  // Descriptor store word of a stream's entry
  function automatic gfr_qdesc_t stored(input logic [STREAM_W-1:0] stream,
                                        input logic [1:0] entry);
    return gfr_qdesc_t'(u_splitter.u_cut.u_desc_ram.g_flops.words[{stream, entry}]);
  endfunction

  // Next read of a held descriptor, with the step begun in the last cycle finished
  function automatic logic [READ_LEN_W-1:0] next_len(input logic [STREAM_W-1:0] s,
                                                    input int i);
    if ((i == 0) && u_splitter.step_valid && u_splitter.step_gnt[s]) begin
      return u_splitter.step_len;
    end
    return u_splitter.st_next[s][i].len;
  endfunction

  function automatic logic [DESC_LEN_W-1:0] next_after(input logic [STREAM_W-1:0] s,
                                                      input int i);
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
      rest = next_after(STREAM_W'(s), 0) + DESC_LEN_W'(next_len(STREAM_W'(s), 0));
      for (int i = 0; i < SPOTS; i++) begin
        if (i < 32'(u_splitter.st_count[s])) begin
          inv_lengths &= next_len(STREAM_W'(s), i) != '0;
          inv_lengths &= u_splitter.st_next[s][i].last == (next_after(STREAM_W'(s), i) == '0);
          inv_lengths &= 32'(next_after(STREAM_W'(s), i)) + 32'(next_len(STREAM_W'(s), i)) <=
              DESC_LEN_MAX;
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
      inv_quiet &= !pop_pipe[k] || (32'(pop_pipe_stream[k]) < STREAMS);
    end
  end

  // Streams that the walk follows
  // Where the walk is proved, it follows one stream, chosen freely at the start and held, which
  // covers every stream, because no invariant of one stream rests on those of another. Where
  // it is assumed, it follows every stream.
`ifdef GFR_SPLIT_PROVE_TILING
  localparam int unsigned TRACKS = STREAMS;
`else
  localparam int unsigned TRACKS = 1;
`endif

  logic [TRACKS-1:0][STREAM_W-1:0] track;

  // Next read of each followed stream as the pick of the read at each place left it, which for
  // a read of that stream is where the read itself starts
  mark_t [PLACES-1:0][TRACKS-1:0] marks;

  always_comb begin
    for (int n = 0; n < TRACKS; n++) begin
      track[n] = (TRACKS == 1) ? followed : STREAM_W'(n);
    end
  end

  // Where each followed stream's next read will be cut
  // The descriptors that the stream holds, loads and has on their way sit at the end of the
  // property module's queue, so the next read belongs to the first of them.
  logic  [TRACKS-1:0][ 1:0] held;
  logic  [TRACKS-1:0]       fin_here;
  logic  [TRACKS-1:0]       load_here;
  logic  [TRACKS-1:0][31:0] popping;
  logic  [TRACKS-1:0][31:0] behind;
  mark_t [TRACKS-1:0]       cursor;

  always_comb begin
    for (int n = 0; n < TRACKS; n++) begin
      logic [STREAM_W-1:0] s;
      s = track[n];
      held[n] = u_splitter.st_count[s];
      fin_here[n] = u_splitter.u_cut.fin_valid && !u_splitter.u_cut.fin_recut &&
          (u_splitter.u_cut.fin_stream == s);
      load_here[n] = u_splitter.u_cut.load_valid && (u_splitter.u_cut.load_stream == s);
      popping[n] = 32'(pop_pipe[0] && (pop_pipe_stream[0] == MAX_STREAM_W'(s))) +
          32'(pop_pipe[1] && (pop_pipe_stream[1] == MAX_STREAM_W'(s)));
      behind[n] = 32'(held[n]) + 32'(fin_here[n]) + 32'(load_here[n]);
      cursor[n].at = u_splitter.u_split_props.head[s] +
          QUEUE_W'(32'(u_splitter.u_split_props.count[s]) - behind[n]);
      cursor[n].offset = '0;
      if (held[n] != '0) begin
        cursor[n].offset = u_splitter.u_split_props.desc_length[s][cursor[n].at] -
            next_after(s, 0) - DESC_LEN_W'(next_len(s, 0));
      end
    end
  end

  // Count each stream's descriptors whose last read is between the pick and the issue port
  logic [STREAMS-1:0][QUEUE_W:0] ending;
  logic [STREAMS-1:0]            last_picked;
  logic [STREAMS-1:0]            last_issued;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      last_picked[s] = u_splitter.read_go && (u_splitter.p1_stream == STREAM_W'(s)) &&
          u_splitter.st_next[s][0].last;
      last_issued[s] = u_splitter.u_split_props.cut_issue &&
          (u_splitter.u_split_props.cut_stream == STREAM_W'(s)) &&
          u_splitter.u_split_props.ends_desc && (u_splitter.u_split_props.count[s] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ending <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        ending[s] <= ending[s] + (QUEUE_W + 1)'(last_picked[s]) - (QUEUE_W + 1)'(last_issued[s]);
      end
    end
  end

  // Carry the mark of every read from its pick to the output register, with the enables of the
  // registers that hold the read
  always_ff @(posedge clk) begin
    if (u_splitter.read_go || u_splitter.recut_go) begin
      marks[P2] <= cursor;
    end
    if (u_splitter.u_cut.p2_valid || u_splitter.u_cut.p2_recut) begin
      marks[P3] <= marks[P2];
    end
    if (u_splitter.u_cut.p3_valid) begin
      marks[P4] <= marks[P3];
    end
    for (int i = 0; i < CUT_SLOTS; i++) begin
      if (u_splitter.u_issue.u_cut_fifo.do_push &&
          (u_splitter.u_issue.u_cut_fifo.write_ptr == 3'(i))) begin
        marks[CUT+i] <= marks[P4];
      end
    end
    if (u_splitter.u_issue.start_valid) begin
      for (int i = 0; i < CUT_SLOTS; i++) begin
        if (u_splitter.u_issue.u_cut_fifo.read_ptr == 3'(i)) begin
          marks[COLLECT] <= marks[CUT+i];
        end
      end
    end
    for (int i = 0; i < READY_SLOTS; i++) begin
      if (u_splitter.u_issue.u_ready_fifo.do_push &&
          (u_splitter.u_issue.u_ready_fifo.write_ptr == 1'(i))) begin
        marks[READY+i] <= marks[COLLECT];
      end
    end
    if (u_splitter.u_issue.ready_pop) begin
      for (int i = 0; i < READY_SLOTS; i++) begin
        if (u_splitter.u_issue.u_ready_fifo.read_ptr == 1'(i)) begin
          marks[OUT] <= marks[READY+i];
        end
      end
    end
  end

  // Every read of a followed stream is the piece of its descriptor that its mark gives
  logic [PLACES-1:0] placed_at;
  logic [TRACKS-1:0] inv_placed;

  always_comb begin
    placed_at = '1;
    for (int n = 0; n < TRACKS; n++) begin
      logic [STREAM_W-1:0] s;
      s = track[n];
      for (int p = 0; p < PLACES; p++) begin
        if (places[p].valid && (places[p].stream == s)) begin
          logic [AW-1:0]         base;
          logic [DESC_LEN_W-1:0] length;
          logic [QUEUE_W-1:0]    age;
          logic [31:0]           ends;
          base = AW'(u_splitter.u_split_props.desc_addr[s][marks[p][n].at]);
          length = u_splitter.u_split_props.desc_length[s][marks[p][n].at];
          age = marks[p][n].at - u_splitter.u_split_props.head[s];
          ends = 32'(marks[p][n].offset) + 32'(places[p].length);
          placed_at[p] &= 32'(age) < 32'(u_splitter.u_split_props.count[s]);
          placed_at[p] &= places[p].addr == base + AW'(marks[p][n].offset);
          placed_at[p] &= places[p].length != '0;
          placed_at[p] &= ends <= 32'(length);
          placed_at[p] &= places[p].last == (ends == 32'(length));
          placed_at[p] &= places[p].first == (marks[p][n].offset == '0);
        end
      end
      inv_placed[n] = &placed_at;
    end
  end

  // Reads of each followed stream in order
  // Every read holds the mark that the read just older than it leaves: its own end for a read of
  // the followed stream, and its own mark for any other. A queue entry that is not the head
  // follows the entry below it, so the walk from the oldest read to the stream's next read is
  // checked one neighbour at a time.
  localparam int unsigned CUT_PTR_W = $clog2(CUT_SLOTS);

  logic [TRACKS-1:0] inv_walk;
  logic [TRACKS-1:0] inv_held;
  logic [TRACKS-1:0] inv_count;

  always_comb begin
    for (int n = 0; n < TRACKS; n++) begin
      logic [STREAM_W-1:0]                 s;
      mark_t [PLACES-1:0]                  left;
      mark_t                               due;
      logic  [31:0]                        lasts;
      logic                                ready_head;
      logic                                ready_tail;
      logic  [CUT_PTR_W-1:0]               cut_tail;

      s = track[n];
      inv_walk[n] = 1'b1;
      lasts = '0;

      // Mark that each read leaves behind it
      for (int p = 0; p < PLACES; p++) begin
        left[p] = marks[p][n];
        if (places[p].stream == s) begin
          if (places[p].last) begin
            left[p].at = marks[p][n].at + QUEUE_W'(1);
            left[p].offset = '0;
          end else begin
            left[p].offset = marks[p][n].offset + DESC_LEN_W'(places[p].length);
          end
        end
        if (places[p].valid && (places[p].stream == s)) begin
          lasts = lasts + 32'(places[p].last);
        end
      end

      // Output register, from the next byte that the property module expects
      due.at = u_splitter.u_split_props.head[s];
      due.offset = u_splitter.u_split_props.sent[s];
      if (places[OUT].valid) begin
        inv_walk[n] &= marks[OUT][n] == due;
        due = left[OUT];
      end

      // Ready queue
      ready_head = u_splitter.u_issue.u_ready_fifo.read_ptr;
      ready_tail = u_splitter.u_issue.u_ready_fifo.write_ptr - 1'b1;
      for (int i = 0; i < READY_SLOTS; i++) begin
        if (places[READY+i].valid) begin
          if (1'(i) == ready_head) begin
            inv_walk[n] &= marks[READY+i][n] == due;
          end else begin
            inv_walk[n] &= marks[READY+i][n] == left[READY+1-i];
          end
        end
      end
      if (u_splitter.u_issue.u_ready_fifo.count != '0) begin
        due = ready_tail ? left[READY+1] : left[READY];
      end

      // Collection
      if (places[COLLECT].valid) begin
        inv_walk[n] &= marks[COLLECT][n] == due;
        due = left[COLLECT];
      end

      // Cut queue
      cut_tail = u_splitter.u_issue.u_cut_fifo.write_ptr - CUT_PTR_W'(1);
      for (int i = 0; i < CUT_SLOTS; i++) begin
        if (places[CUT+i].valid) begin
          if (CUT_PTR_W'(i) == u_splitter.u_issue.u_cut_fifo.read_ptr) begin
            inv_walk[n] &= marks[CUT+i][n] == due;
          end else begin
            inv_walk[n] &= marks[CUT+i][n] == left[CUT+((i+CUT_SLOTS-1)%CUT_SLOTS)];
          end
        end
      end
      if (u_splitter.u_issue.u_cut_fifo.count != '0) begin
        for (int i = 0; i < CUT_SLOTS; i++) begin
          if (CUT_PTR_W'(i) == cut_tail) begin
            due = left[CUT+i];
          end
        end
      end

      // Cut stages, then the stream's next read
      for (int p = P4; p <= P2; p++) begin
        if (places[p].valid) begin
          inv_walk[n] &= marks[p][n] == due;
          due = left[p];
        end
      end
      inv_walk[n] &= due == cursor[n];

      // Descriptors ended in flight, then those held, loaded and on their way
      inv_held[n] = 1'b1;
      inv_held[n] &= 32'(u_splitter.u_split_props.count[s]) == 32'(ending[s]) + behind[n];
      inv_count[n] = (32'(ending[s]) == lasts) &&
          (32'(u_splitter.u_split_props.count[s]) + popping[n] < QUEUE);
      if (held[n] != '0) begin
        inv_held[n] &= 32'(cursor[n].offset) + 32'(next_after(s, 0)) + 32'(next_len(s, 0)) ==
            32'(u_splitter.u_split_props.desc_length[s][cursor[n].at]);
        inv_held[n] &= u_splitter.st_first[s] == (cursor[n].offset == '0);
      end
      for (int i = 0; i < SPOTS; i++) begin
        if (i < 32'(held[n])) begin
          gfr_qdesc_t         desc;
          logic [QUEUE_W-1:0] at;
          at = cursor[n].at + QUEUE_W'(i);
          desc = stored(s, u_splitter.st_next[s][i].entry);
          inv_held[n] &= AW'(desc.addr) == AW'(u_splitter.u_split_props.desc_addr[s][at]);
          inv_held[n] &= desc.length == u_splitter.u_split_props.desc_length[s][at];
          if (i != 0) begin
            inv_held[n] &= 32'(next_after(s, i)) + 32'(next_len(s, i)) == 32'(desc.length);
          end
        end
      end
      if (fin_here[n]) begin
        gfr_qdesc_t         desc;
        logic [QUEUE_W-1:0] at;
        at = cursor[n].at + QUEUE_W'(held[n]);
        desc = stored(s, u_splitter.u_cut.fin_entry);
        inv_held[n] &= AW'(desc.addr) == AW'(u_splitter.u_split_props.desc_addr[s][at]);
        inv_held[n] &= desc.length == u_splitter.u_split_props.desc_length[s][at];
        inv_held[n] &= u_splitter.u_cut.fin_rem == desc.length;
      end
      if (load_here[n]) begin
        logic [QUEUE_W-1:0] at;
        at = cursor[n].at + QUEUE_W'(held[n]) + QUEUE_W'(fin_here[n]);
        inv_held[n] &= AW'(u_splitter.u_cut.load_desc.addr) ==
            AW'(u_splitter.u_split_props.desc_addr[s][at]);
        inv_held[n] &= u_splitter.u_cut.load_desc.length ==
            u_splitter.u_split_props.desc_length[s][at];
      end
    end
  end

  // Parts of the walk at the last cycle
  // A job that proves one part of the walk assumes the others only as they were one cycle
  // earlier, which is all that the step of the induction needs, so no part rests on itself.
  logic walk_q;

  always_ff @(posedge clk) begin
    walk_q <= &inv_placed && &inv_walk && &inv_held && &inv_count;
  end

  // The lengths group rests on the order group only, each part of the walk on the lengths and
  // on every part one cycle earlier, and the cut properties on all of them. A part that compares
  // the full address has a label of its own.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef GFR_SPLIT_PROVE_LENGTHS
      split_inv_lengths : assert (inv_lengths && inv_room && inv_quiet);
`else
      assume (inv_lengths && inv_room && inv_quiet);
`endif
`ifdef GFR_SPLIT_PROVE_STAGES
`ifdef GFR_SPLIT_PAGE_ONLY
      split_inv_stages : assert (&placed_at[P2:P4]);
`else
      split_inv_stages_address : assert (&placed_at[P2:P4]);
`endif
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_QUEUED
`ifdef GFR_SPLIT_PAGE_ONLY
      split_inv_queued : assert (&placed_at[CUT+CUT_SLOTS-1:CUT]);
`else
      split_inv_queued_address : assert (&placed_at[CUT+CUT_SLOTS-1:CUT]);
`endif
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_BACKEND
`ifdef GFR_SPLIT_PAGE_ONLY
      split_inv_backend : assert (&placed_at[COLLECT:OUT]);
`else
      split_inv_backend_address : assert (&placed_at[COLLECT:OUT]);
`endif
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_LINKS
      split_inv_links : assert (&inv_walk);
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_HELD
`ifdef GFR_SPLIT_PAGE_ONLY
      split_inv_held : assert (&inv_held);
`else
      split_inv_held_address : assert (&inv_held);
`endif
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_COUNT
      split_inv_count : assert (&inv_count);
      assume (walk_q);
`elsif GFR_SPLIT_PROVE_TILING
      assume (&inv_placed && &inv_walk && &inv_held && &inv_count);
`endif
    end
  end
`endif

endmodule
