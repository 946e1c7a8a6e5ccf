// Splitter headroom and reservations

module gfr_split_room
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter int unsigned CUT_DEPTH = 8,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Live settings and pool counts
    input gfr_func_cfg_t   [  FUNCS-1:0]              func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0]              stream_cfg,
    input logic            [  FUNCS-1:0]              func_quiesce,
    input logic            [  FUNCS-1:0]              func_quiesce_q,
    input logic            [  FUNCS-1:0]              func_hold,
    input logic            [  FUNCS-1:0][QUOTA_W-1:0] func_tags_used,
    input logic            [  FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    input logic            [STREAMS-1:0][QUOTA_W-1:0] stream_blks_used,

    // Stream progress
    input logic [STREAMS-1:0][READ_BLOCKS_W-1:0] st_nblocks,
    input logic [STREAMS-1:0][  MRRS_CODE_W-1:0] st_mrrs_next,

    // Read in the second pick stage
    input logic                     p1_read,
    input logic                     p1_charge,
    input logic [       FUNC_W-1:0] p1_func,
    input logic [      STREAMS-1:0] p1_gnt,
    input logic [READ_BLOCKS_W-1:0] p1_nblocks,

    // Back end
    input logic                                  start_valid,
    input logic                                  cancel_valid,
    input logic [       FUNC_W-1:0]              head_func,
    input logic [     STREAM_W-1:0]              head_stream,
    input logic [READ_BLOCKS_W-1:0]              head_nblocks,
    input logic                                  head_flush,
    input logic                                  fire_valid,
    input logic [       FUNC_W-1:0]              fire_func,
    input logic [        FUNCS-1:0]              reissue_busy,
    input logic [        FUNCS-1:0][QUOTA_W-1:0] reissue_untagged,

    // Reads of each function in the cut queue
    input logic [FUNCS-1:0][CUT_COUNT_W-1:0] func_queued,

    // To the pick
    output logic [  FUNCS-1:0]                func_ok,
    output logic [STREAMS-1:0][   FUNC_W-1:0] st_func_q,
    output logic [STREAMS-1:0][    FUNCS-1:0] st_func_sel_q,
    output logic [STREAMS-1:0]                st_enable_q,
    output logic [STREAMS-1:0]                mrrs_ok_q,
    output logic [STREAMS-1:0]                read_fits,
    output logic [  FUNCS-1:0][TIMEOUT_W-1:0] timeout_q,
    output logic [  FUNCS-1:0]                func_busy,
    output logic [  FUNCS-1:0]                func_issue_busy,
    output logic [  FUNCS-1:0]                func_two_reads
);

  localparam int unsigned ROOM_W = QUOTA_W + 2;
  localparam int unsigned FIT_W = 2 * MAX_READ_BLOCKS;
  localparam int unsigned TAG_INFL_W = 5;
  localparam int unsigned BLK_INFL_W = 8;
  localparam int unsigned BUSY_W = 5;
  localparam int unsigned RELEASE_DELAY = 2;

  // Reservations not yet seen in the pools' counts. A function's counts are kept less the
  // reservations that the pools take over in the current cycle, so that its headroom is worked
  // out from registers alone.
  logic [  FUNCS-1:0][TAG_INFL_W-1:0] tag_infl_base;
  logic [  FUNCS-1:0][BLK_INFL_W-1:0] func_blk_infl_base;
  logic [STREAMS-1:0][BLK_INFL_W-1:0] stream_blk_infl;
  logic [  FUNCS-1:0][    BUSY_W-1:0] held;
  logic [  FUNCS-1:0][TAG_INFL_W-1:0] tag_infl_base_next;
  logic [  FUNCS-1:0][BLK_INFL_W-1:0] func_blk_infl_base_next;
  logic [STREAMS-1:0][BLK_INFL_W-1:0] stream_blk_infl_next;
  logic [STREAMS-1:0][BLK_INFL_W-1:0] stream_blk_infl_plain;
  logic [STREAMS-1:0][BLK_INFL_W-1:0] stream_blk_infl_added;
  logic [STREAMS-1:0]                 stream_add;

  // Headroom and settings
  // Headroom is registered from the next reservation counts, so it covers every read picked
  // up to the last cycle. The read in the second pick stage is not in it yet, and its charge
  // is taken off its function's headroom below. A stream limit changed in the last cycle is
  // not in the registers, so its stream waits for one cycle.
  logic [  FUNCS-1:0]                 func_live_q;
  logic [  FUNCS-1:0]                 tag_ok_q;
  logic [  FUNCS-1:0]                 tag_ok_more_q;
  logic [  FUNCS-1:0]                 two_reads_q;
  logic [  FUNCS-1:0][     FIT_W-1:0] func_fit_q;
  logic [STREAMS-1:0][    ROOM_W-1:0] stream_room_q;
  logic [  FUNCS-1:0]                 func_empty_q;
  logic [STREAMS-1:0]                 stream_empty_q;
  logic [STREAMS-1:0][   QUOTA_W-1:0] limit_q;

  // Work out headroom with and without the read in the second stage
  // Both are worked out from registers, and that read's function match only picks one of them,
  // so the pick of this cycle stays off the count arithmetic.
  logic [  FUNCS-1:0][     FIT_W-1:0] plain_fit;
  logic [  FUNCS-1:0][     FIT_W-1:0] charged_fit;
  logic [  FUNCS-1:0][           2:0] base_tag_ok;
  logic [  FUNCS-1:0]                 func_charged;
  logic [  FUNCS-1:0]                 two_reads;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic [ROOM_W-1:0] room;
      logic [ROOM_W-1:0] room_charged;
      logic [ROOM_W-1:0] tags_held;
      room = ROOM_W'(func_cfg[f].blk_quota) - ROOM_W'(func_blks_used[f]) -
          ROOM_W'(func_blk_infl_base[f]);
      room_charged = ROOM_W'(func_cfg[f].blk_quota) - ROOM_W'(func_blks_used[f]) -
          ROOM_W'(func_blk_infl_base[f]) - ROOM_W'(p1_nblocks);
      for (int k = 0; k < FIT_W; k++) begin
        plain_fit[f][k]   = !room[ROOM_W-1] && (room > ROOM_W'(k));
        charged_fit[f][k] = !room_charged[ROOM_W-1] && (room_charged > ROOM_W'(k));
      end
      tags_held = ROOM_W'(func_tags_used[f]) + ROOM_W'(tag_infl_base[f]) +
          ROOM_W'(reissue_untagged[f]);
      for (int n = 0; n < 3; n++) begin
        base_tag_ok[f][n] = (tags_held + ROOM_W'(n)) < ROOM_W'(func_cfg[f].tag_quota);
      end
      func_charged[f] = p1_charge && (p1_func == FUNC_W'(f));
    end
  end

  // Flag room for two reads of the largest size at each function's MRRS
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic [FIT_W-1:0] fit;
      int unsigned largest;
      largest = (32'(mrrs_bytes(func_cfg[f].mrrs)) >> $clog2(CFG.block_bytes)) + 1;
      if (largest > MAX_READ_BLOCKS) begin
        largest = MAX_READ_BLOCKS;
      end
      fit = func_charged[f] ? charged_fit[f] : plain_fit[f];
      two_reads[f] = fit[2*largest-1] && (func_charged[f] ? base_tag_ok[f][2] : base_tag_ok[f][1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ok_q       <= '0;
      tag_ok_more_q  <= '0;
      two_reads_q    <= '0;
      func_fit_q     <= '0;
      func_empty_q   <= '0;
      stream_empty_q <= '0;
      stream_room_q  <= '0;
      limit_q        <= '0;
      func_live_q    <= '0;
      st_func_q      <= '0;
      st_func_sel_q  <= {STREAMS{FUNCS'(1)}};
      st_enable_q    <= '0;
      mrrs_ok_q      <= '0;
      timeout_q      <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (func_charged[f]) begin
          func_fit_q[f]    <= charged_fit[f];
          tag_ok_q[f]      <= base_tag_ok[f][1];
          tag_ok_more_q[f] <= base_tag_ok[f][2];
        end else begin
          func_fit_q[f]    <= plain_fit[f];
          tag_ok_q[f]      <= base_tag_ok[f][0];
          tag_ok_more_q[f] <= base_tag_ok[f][1];
        end
        two_reads_q[f] <= two_reads[f];
        func_empty_q[f] <= !func_charged[f] && (func_blks_used[f] == '0) &&
            (func_blk_infl_base[f] == '0);
        func_live_q[f] <= func_cfg[f].enable && !func_quiesce[f];
        timeout_q[f] <= func_cfg[f].timeout_us;
      end
      for (int s = 0; s < STREAMS; s++) begin
        logic [FUNC_W-1:0] f;
        f = stream_cfg[s].func[FUNC_W-1:0];
        stream_room_q[s] <= stream_add[s] ?
            ROOM_W'(stream_cfg[s].blk_limit) - ROOM_W'(stream_blks_used[s]) -
            ROOM_W'(stream_blk_infl_added[s]) :
            ROOM_W'(stream_cfg[s].blk_limit) - ROOM_W'(stream_blks_used[s]) -
            ROOM_W'(stream_blk_infl_plain[s]);
        stream_empty_q[s] <= (stream_blks_used[s] == '0) && (stream_blk_infl_next[s] == '0);
        limit_q[s] <= stream_cfg[s].blk_limit;
        st_func_q[s] <= f;
        st_func_sel_q[s] <= FUNCS'(1) << f;
        st_enable_q[s] <= stream_cfg[s].enable;
        mrrs_ok_q[s] <= st_mrrs_next[s] == func_cfg[f].mrrs;
      end
    end
  end

  assign func_two_reads = two_reads_q;

  // Hold a function for one more cycle after its hold drops
  // A commit changes the function's quotas and MRRS only while it is held, and the hold drops
  // in the cycle in which the new settings appear. Headroom and the MRRS flags are registered
  // from the settings of the cycle before, so the extra cycle keeps the pick off stale values
  // without comparing the live settings, which missed the clock on the way into the pick.
  logic [FUNCS-1:0] func_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_hold_q <= '0;
    end else begin
      func_hold_q <= func_hold;
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_ok[f] = func_live_q[f] && !func_hold[f] && !func_hold_q[f];
    end
  end

  // Check each stream's pending read
  // A read larger than its function's block quota or its stream's limit would never fit, so a
  // function or stream that holds no blocks takes its next read whatever its size. The P1 read
  // is never taken this way, because it charges its function, and its stream is not picked.
  // Block headroom is a thermometer (bit k set while more than k blocks are free). A stream
  // whose function has the read in the second stage is taken only on the registered flag for
  // two reads of the largest size, which keeps the add of that read's blocks off the pick, so a
  // function near its quota is picked at most every other cycle. The stream in the second stage
  // is not picked again in this cycle, so its own block limit needs no forwarding. The
  // function's headroom is selected by the registered one-hot function, because decoding the
  // function index for every stream missed the clock on the way into the pick.
  localparam int unsigned FIT_IDX_W = $clog2(FIT_W);

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FIT_W-1:0] fit_row;
      logic empty;
      logic tag_plain;
      logic two_ok;
      logic [READ_BLOCKS_W-2:0] last_block;
      logic [FIT_IDX_W-1:0] index;
      logic charged;
      logic fits;
      logic fit_plain;
      fit_row   = '0;
      empty     = 1'b0;
      tag_plain = 1'b0;
      two_ok    = 1'b0;
      for (int f = 0; f < FUNCS; f++) begin
        fit_row   = fit_row | (func_fit_q[f] & {FIT_W{st_func_sel_q[s][f]}});
        empty     = empty || (st_func_sel_q[s][f] && func_empty_q[f]);
        tag_plain = tag_plain || (st_func_sel_q[s][f] && tag_ok_q[f]);
        two_ok    = two_ok || (st_func_sel_q[s][f] && two_reads_q[f]);
      end
      last_block = st_nblocks[s][READ_BLOCKS_W-2:0] - (READ_BLOCKS_W - 1)'(1);
      index = FIT_IDX_W'(last_block);
      charged = p1_charge && (p1_func == st_func_q[s]);
      fit_plain = (fit_row[index] || empty) && tag_plain;
      fits = (st_nblocks[s] != '0) &&
          ((!stream_room_q[s][ROOM_W-1] && (stream_room_q[s] >= ROOM_W'(st_nblocks[s]))) ||
           stream_empty_q[s]) &&
          (stream_cfg[s].blk_limit == limit_q[s]);
      read_fits[s] = fits && (charged ? (two_ok && fit_plain) : fit_plain);
    end
  end

  // Keep a reservation until the pools' counts have taken it over
  // The pools update their counts within two cycles of a take. A dropped read gives its
  // reservation back from the registered cancel, one cycle after the cancel, to keep the
  // queue head's function lookup off the count adders. That only delays headroom.
  logic [RELEASE_DELAY-1:0]                    start_q;
  logic [RELEASE_DELAY-1:0][       FUNC_W-1:0] start_func_q;
  logic [RELEASE_DELAY-1:0][     STREAM_W-1:0] start_stream_q;
  logic [RELEASE_DELAY-1:0][READ_BLOCKS_W-1:0] start_nblocks_q;
  logic                                        cancel_q;
  logic [       FUNC_W-1:0]                    cancel_func_q;
  logic [     STREAM_W-1:0]                    cancel_stream_q;
  logic [READ_BLOCKS_W-1:0]                    cancel_nblocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q          <= '0;
      start_func_q     <= '0;
      start_stream_q   <= '0;
      start_nblocks_q  <= '0;
      cancel_q         <= 1'b0;
      cancel_func_q    <= '0;
      cancel_stream_q  <= '0;
      cancel_nblocks_q <= '0;
    end else begin
      start_q[0]         <= start_valid && !head_flush;
      start_func_q[0]    <= head_func;
      start_stream_q[0]  <= head_stream;
      start_nblocks_q[0] <= head_nblocks;
      for (int i = 1; i < RELEASE_DELAY; i++) begin
        start_q[i]         <= start_q[i-1];
        start_func_q[i]    <= start_func_q[i-1];
        start_stream_q[i]  <= start_stream_q[i-1];
        start_nblocks_q[i] <= start_nblocks_q[i-1];
      end
      cancel_q         <= cancel_valid && !head_flush;
      cancel_func_q    <= head_func;
      cancel_stream_q  <= head_stream;
      cancel_nblocks_q <= head_nblocks;
    end
  end

  // Next reservation counts
  logic                     release_valid;
  logic [       FUNC_W-1:0] release_func;
  logic [     STREAM_W-1:0] release_stream;
  logic [READ_BLOCKS_W-1:0] release_nblocks;
  logic                     release_soon;
  logic [       FUNC_W-1:0] release_soon_func;
  logic [READ_BLOCKS_W-1:0] release_soon_nblocks;

  assign release_valid        = start_q[RELEASE_DELAY-1];
  assign release_func         = start_func_q[RELEASE_DELAY-1];
  assign release_stream       = start_stream_q[RELEASE_DELAY-1];
  assign release_nblocks      = start_nblocks_q[RELEASE_DELAY-1];

  // Take off the release of the next cycle, one stage ahead
  assign release_soon         = start_q[RELEASE_DELAY-2];
  assign release_soon_func    = start_func_q[RELEASE_DELAY-2];
  assign release_soon_nblocks = start_nblocks_q[RELEASE_DELAY-2];

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic add_here;
      logic release_next;
      logic cancel_next;

      add_here = p1_charge && (p1_func == FUNC_W'(f));
      release_next = release_soon && (release_soon_func == FUNC_W'(f));
      cancel_next = cancel_q && (cancel_func_q == FUNC_W'(f));

      tag_infl_base_next[f] = tag_infl_base[f] + TAG_INFL_W'(add_here) -
          TAG_INFL_W'(release_next) - TAG_INFL_W'(cancel_next);
      func_blk_infl_base_next[f] = func_blk_infl_base[f] +
          (add_here ? BLK_INFL_W'(p1_nblocks) : '0) -
          (release_next ? BLK_INFL_W'(release_soon_nblocks) : '0) -
          (cancel_next ? BLK_INFL_W'(cancel_nblocks_q) : '0);
    end

    // Work out each stream's count with and without the P1 read
    // The grant only selects one of the two, to keep it off the count arithmetic on the way into
    // the stream's headroom.
    for (int s = 0; s < STREAMS; s++) begin
      logic release_here;
      logic cancel_here;

      release_here = release_valid && (release_stream == STREAM_W'(s));
      cancel_here = cancel_q && (cancel_stream_q == STREAM_W'(s));

      stream_add[s] = p1_charge && p1_gnt[s];
      stream_blk_infl_plain[s] = stream_blk_infl[s] -
          (release_here ? BLK_INFL_W'(release_nblocks) : '0) -
          (cancel_here ? BLK_INFL_W'(cancel_nblocks_q) : '0);
      stream_blk_infl_added[s] = stream_blk_infl_plain[s] + BLK_INFL_W'(p1_nblocks);
      stream_blk_infl_next[s] = stream_add[s] ? stream_blk_infl_added[s] : stream_blk_infl_plain[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_infl_base      <= '0;
      func_blk_infl_base <= '0;
      stream_blk_infl    <= '0;
      held               <= '0;
    end else begin
      tag_infl_base      <= tag_infl_base_next;
      func_blk_infl_base <= func_blk_infl_base_next;
      stream_blk_infl    <= stream_blk_infl_next;
      for (int f = 0; f < FUNCS; f++) begin
        held[f] <= held[f] + BUSY_W'(p1_read && (p1_func == FUNC_W'(f))) -
            BUSY_W'(fire_valid && (fire_func == FUNC_W'(f))) -
            BUSY_W'(cancel_valid && (head_func == FUNC_W'(f)));
      end
    end
  end

  // Commit and reset safe point
  // Under a hold, the reads of the function still to leave are at most the 8 of the cut queue
  // and its front stages, one collecting, 2 ready and one in the output register. With NP
  // credit, free blocks and a ready controller, each leaves at most 17 cycles after the one
  // ahead (16 blocks of a 4 KiB read one a cycle, plus its start), so busy falls within about
  // 220 cycles of the hold. A reissue sends a recorded read and uses no shadowed setting, so
  // only a function reset, which must cancel its reissues, waits for them.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_busy[f] = (p1_read && (p1_func == FUNC_W'(f))) || (held[f] != '0) ||
          (reissue_busy[f] && func_quiesce_q[f]);
    end
  end

  // Reset safe point
  // A function reset waits only for the reads that have left the cut queue or not yet reached
  // it. The queued ones hold nothing and are dropped at the queue head.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_issue_busy[f] = (p1_read && (p1_func == FUNC_W'(f))) ||
          (held[f] != BUSY_W'(func_queued[f])) || (reissue_busy[f] && func_quiesce_q[f]);
    end
  end

`ifndef SYNTHESIS
  // Work out the headroom from the full next counts, charge included, as a reference for the
  // selected bits
  logic                        expect_armed;
  logic [FUNCS-1:0][FIT_W-1:0] fit_expect;
  logic [FUNCS-1:0]            tag_ok_expect;
  logic [FUNCS-1:0]            tag_ok_more_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_armed <= 1'b0;
    end else begin
      expect_armed <= 1'b1;
    end
  end

  // Count every reservation not yet seen, the second-stage read's included
  logic [FUNCS-1:0][TAG_INFL_W-1:0] tag_infl;
  logic [FUNCS-1:0][BLK_INFL_W-1:0] func_blk_infl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_infl      <= '0;
      func_blk_infl <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        logic add_here;
        logic release_here;
        logic cancel_here;
        add_here = p1_charge && (p1_func == FUNC_W'(f));
        release_here = release_valid && (release_func == FUNC_W'(f));
        cancel_here = cancel_q && (cancel_func_q == FUNC_W'(f));
        tag_infl[f] <= tag_infl[f] + TAG_INFL_W'(add_here) - TAG_INFL_W'(release_here) -
            TAG_INFL_W'(cancel_here);
        func_blk_infl[f] <= func_blk_infl[f] + (add_here ? BLK_INFL_W'(p1_nblocks) : '0) -
            (release_here ? BLK_INFL_W'(release_nblocks) : '0) -
            (cancel_here ? BLK_INFL_W'(cancel_nblocks_q) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FUNCS; f++) begin
      logic [ROOM_W-1:0] room;
      logic [ROOM_W-1:0] tags_held;
      logic              add_here;
      add_here = p1_charge && (p1_func == FUNC_W'(f));
      room = ROOM_W'(func_cfg[f].blk_quota) - ROOM_W'(func_blks_used[f]) -
          ROOM_W'(func_blk_infl_base[f]) - (add_here ? ROOM_W'(p1_nblocks) : '0);
      for (int k = 0; k < FIT_W; k++) begin
        fit_expect[f][k] <= !room[ROOM_W-1] && (room > ROOM_W'(k));
      end
      tags_held = ROOM_W'(func_tags_used[f]) + ROOM_W'(tag_infl_base[f]) +
          ROOM_W'(reissue_untagged[f]) + ROOM_W'(add_here);
      tag_ok_expect[f] <= tags_held < ROOM_W'(func_cfg[f].tag_quota);
      tag_ok_more_expect[f] <= (tags_held + ROOM_W'(1)) < ROOM_W'(func_cfg[f].tag_quota);
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    // The kept counts trail the full ones by exactly this cycle's releases
    a_base_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tag_infl_base[f] == tag_infl[f] -
         TAG_INFL_W'(release_valid && (release_func == FUNC_W'(f)))) &&
        (func_blk_infl_base[f] == func_blk_infl[f] -
         ((release_valid && (release_func == FUNC_W'(f))) ? BLK_INFL_W'(release_nblocks) : '0)))
    else $error("gfr_split_room: kept reservation counts of function %0d are off", f);

    a_headroom_covers_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_armed |-> ((func_fit_q[f] == fit_expect[f]) && (tag_ok_q[f] == tag_ok_expect[f]) &&
                          (tag_ok_more_q[f] == tag_ok_more_expect[f])))
    else $error("gfr_split_room: headroom of function %0d disagrees with its counts", f);

    a_counts_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(tag_infl[f]) <= CUT_DEPTH + 4) && (int'(held[f]) <= CUT_DEPTH + 8) &&
        (int'(func_blk_infl[f]) <= (CUT_DEPTH + 4) * MAX_READ_BLOCKS))
    else $error("gfr_split_room: reservation count of function %0d out of range", f);

    a_queued_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(func_queued[f]) <= int'(held[f]))
    else $error("gfr_split_room: function %0d has more reads queued than held", f);

    // A function held since two cycles back takes on no new read
    a_hold_no_growth :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        func_hold[f], 2
    ) |-> held[f] <= $past(
        held[f]
    ))
    else $error("gfr_split_room: held function %0d took on a read", f);

    a_fit_thermometer :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((func_fit_q[f] + FIT_W'(1)) & func_fit_q[f]) == '0)
    else $error("gfr_split_room: block headroom of function %0d is not a thermometer", f);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_func_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_func_sel_q[s] == (FUNCS'(1) << st_func_q[s]))
    else $error("gfr_split_room: one-hot function of stream %0d disagrees with its index", s);

    a_stream_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(stream_blk_infl[s]) <= (CUT_DEPTH + 4) * MAX_READ_BLOCKS)
    else $error("gfr_split_room: block reservation of stream %0d out of range", s);
  end
`endif

endmodule
