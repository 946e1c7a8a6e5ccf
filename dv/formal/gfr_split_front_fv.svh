// Splitter front tracking for the induction

  // Shadow the next read of the followed descriptor store entry
  // The start and the bytes left are stepped alongside the pick, so the invariants below compare
  // registers and need no arithmetic on the descriptor store but the one tie of the shadow to it.
  page_t                 track_start;
  logic [DESC_LEN_W-1:0] track_rest;
  logic                  track_load;
  logic                  track_step;

  assign track_load = u_splitter.u_cut.load_valid && (u_splitter.u_cut.load_stream == inv_stream) &&
      (u_splitter.u_cut.load_entry[inv_stream] == inv_entry);
  assign track_step = u_splitter.read_go && (u_splitter.p1_stream == inv_stream) &&
      (u_splitter.cur.entry == inv_entry) && !u_splitter.cur.last;

  always_ff @(posedge clk) begin
    if (track_load) begin
      track_start <= u_splitter.u_cut.load_desc.addr[PAGE_BITS-1:0];
      track_rest  <= u_splitter.u_cut.load_desc.length;
    end else if (track_step) begin
      track_start <= track_start + PAGE_BITS'(u_splitter.cur.len);
      track_rest  <= u_splitter.cur.after;
    end
  end

  // Tie the followed entry's next read, wherever it is, to the shadow
  logic track_spot_ok;
  logic track_fin_ok;
  logic track_recut_ok;
  logic track_load_ok;
  logic track_store_ok;
  logic inv_track;

  always_comb begin
    gfr_qdesc_t            word;
    logic                  at_spot;
    logic                  at_fin;
    logic                  stepping;
    logic                  first;
    logic [           1:0] place;
    logic [DESC_LEN_W-1:0] len;
    logic [DESC_LEN_W-1:0] after;

    word = gfr_qdesc_t'(u_splitter.u_cut.u_desc_ram.g_flops.words[{inv_stream, inv_entry}]);
    stepping = 1'b0;
    first = 1'b0;
    len = '0;
    after = '0;
    track_spot_ok  = 1'b1;
    track_fin_ok   = 1'b1;
    track_recut_ok = 1'b1;
    track_load_ok  = 1'b1;
    track_store_ok = 1'b1;

    // Find the entry among the stream's held descriptors
    at_spot = 1'b0;
    place = '0;
    for (int i = 2; i >= 0; i--) begin
      if ((i < 32'(u_splitter.st_count[inv_stream])) &&
          (u_splitter.st_next[inv_stream][i].entry == inv_entry)) begin
        at_spot = 1'b1;
        place = 2'(i);
      end
    end
    at_fin = u_splitter.u_cut.fin_valid && (u_splitter.u_cut.fin_stream == inv_stream) &&
        (u_splitter.u_cut.fin_entry == inv_entry);

    // Keep the shadow on the store while the entry is held
    if (at_spot || at_fin) begin
      track_store_ok &= track_start == start_of(word, track_rest);
      track_store_ok &= track_rest <= word.length;
    end

    // Held descriptor, with the step of the current one
    if (at_spot) begin
      stepping = (place == '0) && u_splitter.step_valid && u_splitter.step_gnt[inv_stream];
      first = (place != '0) || u_splitter.st_first[inv_stream];
      len = DESC_LEN_W'(u_splitter.st_next[inv_stream][place].len);
      after = u_splitter.st_next[inv_stream][place].after;
      if (stepping) begin
        len = DESC_LEN_W'(u_splitter.step_len);
        after = u_splitter.step_rest;
      end
      track_spot_ok &= 32'(after) + 32'(len) == 32'(track_rest);
      track_spot_ok &= read_cut(track_start, READ_LEN_W'(len),
                                u_splitter.st_next[inv_stream][place].mrrs,
                                u_splitter.st_next[inv_stream][place].last, after);
      track_spot_ok &= read_blocks(track_start, READ_LEN_W'(len),
                                   u_splitter.st_next[inv_stream][place].nblocks);
      track_spot_ok &= first ? (track_rest == word.length) : (track_start[DB_W-1:0] == '0);
    end

    // First cut, or a cut again, on its way to the stream
    if (at_fin) begin
      track_fin_ok &= u_splitter.u_cut.fin_rem == track_rest;
      track_fin_ok &= u_splitter.u_cut.fin_low == track_start[DB_W-1:0];
      track_fin_ok &= u_splitter.u_cut.fin_rem >= DESC_LEN_W'(u_splitter.u_cut.fin_len);
      track_fin_ok &= read_cut(track_start, u_splitter.u_cut.fin_len, u_splitter.u_cut.fin_mrrs,
                               u_splitter.u_cut.fin_last, u_splitter.u_cut.fin_after);
      track_fin_ok &= u_splitter.u_cut.fin_first ? (track_rest == word.length) :
          (track_start[DB_W-1:0] == '0);
      track_fin_ok &= u_splitter.u_cut.fin_recut || u_splitter.u_cut.fin_first;
    end

    // Stages of a cut again
    if (u_splitter.u_cut.p2_recut && (u_splitter.u_cut.p2_stream == inv_stream) &&
        (u_splitter.u_cut.p2_entry == inv_entry)) begin
      track_recut_ok &= u_splitter.u_cut.p2_len == u_splitter.st_next[inv_stream][0].len;
      track_recut_ok &= u_splitter.u_cut.p2_after == u_splitter.st_next[inv_stream][0].after;
      track_recut_ok &= u_splitter.u_cut.stored_desc.addr == word.addr;
      track_recut_ok &= u_splitter.u_cut.stored_desc.length == word.length;
      track_recut_ok &= u_splitter.u_cut.p2_first == u_splitter.st_first[inv_stream];
    end
    if (u_splitter.u_cut.p3_recut && (u_splitter.u_cut.p3_stream == inv_stream) &&
        (u_splitter.u_cut.p3_entry == inv_entry)) begin
      track_recut_ok &= u_splitter.u_cut.p3_rem == track_rest;
      track_recut_ok &= u_splitter.u_cut.p3_addr[PAGE_BITS-1:0] +
          u_splitter.u_cut.p3_off[PAGE_BITS-1:0] == track_start;
      track_recut_ok &= u_splitter.u_cut.p3_first == u_splitter.st_first[inv_stream];
    end
    if (u_splitter.u_cut.recut_hold_valid && (u_splitter.u_cut.recut_hold_stream == inv_stream) &&
        (u_splitter.u_cut.recut_hold_entry == inv_entry)) begin
      track_recut_ok &= u_splitter.u_cut.recut_hold_rem == track_rest;
      track_recut_ok &= u_splitter.u_cut.recut_hold_low == track_start;
      track_recut_ok &= 32'(u_splitter.u_cut.recut_hold_mrrs) <= MRRS_CODE_TOP;
      track_recut_ok &= u_splitter.u_cut.recut_hold_first == u_splitter.st_first[inv_stream];
    end
    if (at_fin && u_splitter.u_cut.fin_recut) begin
      track_recut_ok &= u_splitter.u_cut.fin_first == u_splitter.st_first[inv_stream];
    end

    // Descriptor on its way into the store
    if (track_load) begin
      track_load_ok &= (u_splitter.u_cut.load_desc.length != '0) &&
          (32'(u_splitter.u_cut.load_desc.length) <= DESC_LEN_MAX);
      track_load_ok &= 32'(u_splitter.u_cut.load_mrrs) <= MRRS_CODE_TOP;
    end

    inv_track = track_spot_ok && track_fin_ok && track_recut_ok && track_load_ok && track_store_ok;
  end

  // Lanes of every read from the front to the broadcast
  // A descriptor's first read starts at the lane of the descriptor's address and every other read
  // at lane zero, and a read that is not the descriptor's last ends on a whole beat.
  function automatic logic lanes_ok(input logic [DB_W-1:0] start, input logic [READ_LEN_W-1:0] length,
                                    input logic [6:0] desc_off, input logic first,
                                    input logic last);
    return (32'(desc_off) < CFG.data_bytes) && (start == (first ? desc_off[DB_W-1:0] : '0)) &&
        (last || (DB_W'(start + DB_W'(length)) == '0));
  endfunction

  logic inv_front_lanes;
  logic inv_cut_lanes;
  logic inv_queue_lanes;

  always_comb begin
    inv_front_lanes = 1'b1;
    inv_cut_lanes   = 1'b1;
    inv_queue_lanes = 1'b1;

    // Current descriptor of each stream
    for (int s = 0; s < STREAMS; s++) begin
      gfr_qdesc_t            desc;
      logic [DESC_LEN_W-1:0] len;
      logic [DESC_LEN_W-1:0] after;
      page_t                 start;
      desc = stored(STREAM_W'(s), u_splitter.st_next[s][0].entry);
      len = DESC_LEN_W'(u_splitter.st_next[s][0].len);
      after = u_splitter.st_next[s][0].after;
      if (u_splitter.step_valid && u_splitter.step_gnt[s]) begin
        len = DESC_LEN_W'(u_splitter.step_len);
        after = u_splitter.step_rest;
      end
      start = start_of(desc, after + len);
      if ((u_splitter.st_count[s] != '0) && followed(STREAM_W'(s), u_splitter.st_next[s][0].entry))
      begin
        inv_front_lanes &= u_splitter.st_first[s] ? (32'(after) + 32'(len) == 32'(desc.length)) :
            (start[DB_W-1:0] == '0);
      end
    end

    // Cut stages
    if (u_splitter.u_cut.p2_valid) begin
      logic [DESC_LEN_W-1:0] rest;
      page_t                 start;
      rest = u_splitter.u_cut.p2_after + DESC_LEN_W'(u_splitter.u_cut.p2_len);
      start = start_of(u_splitter.u_cut.stored_desc, rest);
      inv_cut_lanes &= u_splitter.u_cut.p2_first ? (rest == u_splitter.u_cut.stored_desc.length) :
          (start[DB_W-1:0] == '0);
      inv_cut_lanes &= u_splitter.u_cut.p2_last ||
          (DB_W'(start[DB_W-1:0] + DB_W'(u_splitter.u_cut.p2_len)) == '0);
    end
    if (u_splitter.u_cut.p3_valid) begin
      page_t start;
      start = u_splitter.u_cut.p3_addr[PAGE_BITS-1:0] + u_splitter.u_cut.p3_off[PAGE_BITS-1:0];
      inv_cut_lanes &= u_splitter.u_cut.p3_first ? (u_splitter.u_cut.p3_off == '0) :
          (start[DB_W-1:0] == '0);
      inv_cut_lanes &= u_splitter.u_cut.p3_last ||
          (DB_W'(start[DB_W-1:0] + DB_W'(u_splitter.u_cut.p3_len)) == '0);
    end
    if (u_splitter.u_cut.p4_valid) begin
      inv_cut_lanes &= lanes_ok(u_splitter.u_cut.p4_addr_low[DB_W-1:0], u_splitter.u_cut.p4_len,
                                7'(u_splitter.u_cut.p4_desc_off), u_splitter.u_cut.p4_first,
                                u_splitter.u_cut.p4_last);
    end

    // Reads queued, collecting, ready and broadcast
    for (int i = 0; i < CUT_SLOTS; i++) begin
      logic [2:0] place;
      place = 3'(i) - u_splitter.u_issue.u_cut_fifo.read_ptr;
      if (32'(place) < 32'(u_splitter.u_issue.u_cut_fifo.count)) begin
        inv_queue_lanes &= lanes_ok(u_splitter.u_issue.u_cut_fifo.entries[i].addr[DB_W-1:0],
                                    u_splitter.u_issue.u_cut_fifo.entries[i].length,
                                    u_splitter.u_issue.u_cut_fifo.entries[i].desc_off,
                                    u_splitter.u_issue.u_cut_fifo.entries[i].desc_first,
                                    u_splitter.u_issue.u_cut_fifo.entries[i].desc_last);
      end
    end
    if (u_splitter.u_issue.collect_valid) begin
      inv_queue_lanes &= lanes_ok(u_splitter.u_issue.collect_read.addr[DB_W-1:0],
                                  u_splitter.u_issue.collect_read.length,
                                  u_splitter.u_issue.collect_read.desc_off,
                                  u_splitter.u_issue.collect_read.desc_first,
                                  u_splitter.u_issue.collect_read.desc_last);
    end
    for (int i = 0; i < READY_SLOTS; i++) begin
      logic place;
      place = 1'(i) - u_splitter.u_issue.u_ready_fifo.read_ptr;
      if (32'(place) < 32'(u_splitter.u_issue.u_ready_fifo.count)) begin
        inv_queue_lanes &= lanes_ok(u_splitter.u_issue.u_ready_fifo.entries[i].read.addr[DB_W-1:0],
                                    u_splitter.u_issue.u_ready_fifo.entries[i].read.length,
                                    u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_off,
                                    u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_first,
                                    u_splitter.u_issue.u_ready_fifo.entries[i].read.desc_last);
      end
    end
    if (u_splitter.u_issue.out_valid && !u_splitter.u_issue.out_issue.reissue) begin
      inv_queue_lanes &= lanes_ok(u_splitter.u_issue.out_issue.addr_lo[DB_W-1:0],
                                  u_splitter.u_issue.out_issue.length,
                                  u_splitter.u_issue.out_issue.desc_off,
                                  u_splitter.u_issue.out_issue.desc_first,
                                  u_splitter.u_issue.out_issue.desc_last);
    end
    if (u_splitter.u_issue.copy_valid[ISSUE_TO_CHECK] &&
        !u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].reissue) begin
      inv_queue_lanes &= lanes_ok(u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].addr_lo[DB_W-1:0],
                                  u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].length,
                                  u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].desc_off,
                                  u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].desc_first,
                                  u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].desc_last);
    end
  end

  // Block counts past collection against the blocks that collection took for the slot
  logic inv_issued;

  always_comb begin
    inv_issued = !u_splitter.u_issue.collect_dead;
    for (int i = 0; i < READY_SLOTS; i++) begin
      logic place;
      place = 1'(i) - u_splitter.u_issue.u_ready_fifo.read_ptr;
      if ((32'(place) < 32'(u_splitter.u_issue.u_ready_fifo.count)) &&
          !u_splitter.u_issue.u_ready_fifo.entries[i].read.flush) begin
        inv_issued &= u_splitter.u_split_props.slot_blocks[
            u_splitter.u_issue.u_ready_fifo.entries[i].slot[SLOT_W-1:0]] ==
            u_splitter.u_issue.u_ready_fifo.entries[i].read.nblocks;
      end
    end
    if (u_splitter.u_issue.out_valid && !u_splitter.u_issue.out_issue.reissue &&
        !u_splitter.u_issue.out_issue.flush) begin
      inv_issued &= u_splitter.u_split_props.slot_blocks[
          u_splitter.u_issue.out_issue.slot[SLOT_W-1:0]] == u_splitter.u_issue.out_issue.nblocks;
    end
  end
