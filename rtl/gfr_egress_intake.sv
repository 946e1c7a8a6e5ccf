// Egress grant intake

module gfr_egress_intake
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type job_t = logic,
    parameter int unsigned JOB_DEPTH = 4,
    localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1),
    localparam int unsigned DONE_LANES = 2
) (
    input logic clk,
    input logic rst_n,

    // Read life cycle
    input logic                        issue_valid,
    input gfr_issue_t                  issue,
    input logic       [DONE_LANES-1:0] done_valid,
    input gfr_done_t  [DONE_LANES-1:0] done,

    // Grants from the release sequencer
    input  logic       grant_valid,
    output logic       grant_ready,
    input  gfr_grant_t grant,
    output logic       grant_take,

    // Job queue
    input  logic [JOB_CNT_W-1:0] job_count,
    output logic                 lookup_valid,
    output job_t                 new_job,
    output logic                 new_lag_only,
    output logic                 new_first_single,
    output logic                 new_first_read,
    output logic                 new_first_ends,
    output logic                 new_single,
    output logic                 new_rest_single
);

  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DB_W = $clog2(DB);
  localparam int unsigned KEEP_W = DB_W + 1;
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);
  localparam int unsigned BPB_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BPB_W;
  localparam int unsigned PLACE_W = BPB_W;
  localparam int unsigned ROW_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned ROW_INDEX_W = clog2_min1(ROW_BLOCKS);
  localparam int unsigned HB_W = HOST_BEATS_W;
  localparam int unsigned OFF_W = READ_LEN_W + 1;
  localparam int unsigned SLOT_LO_W = SLOT_W / 2;
  localparam int unsigned SLOT_LO_N = 1 << SLOT_LO_W;
  localparam int unsigned SLOT_HI_N = 1 << (SLOT_W - SLOT_LO_W);
  // Issue-time facts about a read
  typedef struct packed {
    logic [DB_W-1:0]                    start;
    logic [DB_W-1:0]                    desc_off;
    logic [READ_LEN_W-1:0]              length;
    logic [HB_W-1:0]                    host_beats;
    logic                               desc_first;
    logic                               desc_last;
    logic                               irq_on_done;
    logic [USER_W-1:0]                  user;
    gfr_pi_t                            pi;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [PLACE_W-1:0]                 place;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
    logic                               lag;
    logic                               lag_only;
    logic                               has_blocks;
    logic                               one_token;
    logic                               read_flush;
    logic                               lone;
    logic [HB_W-1:0]                    skip_all;
  } slot_info_t;

  // Beat facts of the grant in lookup, worked out in its grant cycle
  typedef struct packed {
    logic [HB_W-1:0] first_beat;
    logic [HB_W-1:0] first_next;
    logic [HB_W-1:0] first_end;
    logic [HB_W-1:0] first_end_lag;
    logic            first_zero;
    logic            beats_zero;
    logic            beats_one;
    logic            beats_two;
  } beat_facts_t;

  // Outcome of a read, with the host beats below its error offset and the next two counts
  typedef struct packed {
    logic [ERR_W-1:0]      err;
    logic [READ_LEN_W-1:0] err_off;
    logic                  none;
    logic [HB_W-1:0]       err_beat;
    logic [HB_W-1:0]       err_beat_next;
    logic [HB_W-1:0]       err_beat_after;
  } done_info_t;

  // What the job takes from one done lane's copy of the outcome
  typedef struct packed {
    logic [OFF_W-1:0] zero_base;
    logic [HB_W-1:0]  skip_beat;
    logic             single;
    logic             rest_single;
  } lane_view_t;

  localparam int unsigned INFO_W = $bits(slot_info_t);
  localparam int unsigned DONE_W = $bits(done_info_t);

  logic        [    INFO_W-1:0]             info_rdata;
  logic        [DONE_LANES-1:0][DONE_W-1:0] done_rdata;
  logic        [     SLOTS-1:0]             done_lane;
  logic                                     lookup_lane;
  slot_info_t                               info;
  done_info_t                               outcome;
  slot_info_t                               issue_info;
  logic                                     issue_lag;
  logic        [    KEEP_W-1:0]             issue_end;
  done_info_t  [DONE_LANES-1:0]             done_info;
  gfr_grant_t                               lookup;
  logic        [   STREAMS-1:0][  HB_W-1:0] next_beat;
  logic                                     issue_flush;
  logic        [      HB_W-1:0]             issue_skip;
  logic        [ SLOT_HI_N-1:0]             slot_hi;
  logic        [ SLOT_LO_N-1:0]             slot_lo;
  done_info_t  [DONE_LANES-1:0]             copies;
  lane_view_t  [DONE_LANES-1:0]             lane_view;
  logic        [      HB_W-1:0]             next_write;
  logic                                     lag_start;
  logic                                     next_clear;
  logic                                     grant_same;
  beat_facts_t                              grant_facts;
  beat_facts_t                              facts;
  logic                                     iss_new;
  logic        [    SLOT_W-1:0]             iss_slot;
  slot_info_t                               iss_info;

  // Record issue-time facts
  function automatic logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row_of(input gfr_block_row_t full_row);
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
    for (int unsigned k = 0; k < ROW_BLOCKS; k++) begin
      row[k] = full_row[k][BLOCK_W-1:0];
    end
    return row;
  endfunction

  // Keep the facts that take a first token in the lookup cycle as single bits, because the bank
  // request is worked out from them in that cycle
  assign issue_lag = issue.desc_first && (issue.desc_off[DB_W-1:0] != '0);
  assign issue_end = KEEP_W'((KEEP_W'(issue.addr_lo[DB_W-1:0]) + KEEP_W'(issue.length - 1'b1))
      & KEEP_W'(DB - 1)) + 1'b1;
  assign issue_flush = issue.desc_last && (issue.desc_off[DB_W-1:0] != '0) &&
      (issue_end > KEEP_W'(issue.desc_off[DB_W-1:0]));
  assign issue_skip = (issue.length == '0) ? '0 : HB_W'((OFF_W'(issue.length) +
      OFF_W'(issue.addr_lo[DB_W-1:0]) + OFF_W'(DB - 1)) >> DB_W);

  assign issue_info = '{
          start: issue.addr_lo[DB_W-1:0],
          desc_off: issue.desc_off[DB_W-1:0],
          length: issue.length,
          host_beats: issue.host_beats,
          desc_first: issue.desc_first,
          desc_last: issue.desc_last,
          irq_on_done: issue.irq_on_done,
          user: issue.user,
          pi: issue.pi,
          nblocks: issue.nblocks,
          place: issue.place[PLACE_W-1:0],
          row: row_of(issue.row),
          lag: issue_lag,
          lag_only: issue_lag && !issue.desc_last && (issue.host_beats == HB_W'(1)),
          has_blocks: issue.nblocks != '0,
          one_token: (issue.host_beats == HB_W'(1)) && !issue_flush,
          read_flush: issue_flush,
          lone: issue_lag && issue_flush && (issue.host_beats == HB_W'(1)),
          skip_all: issue_skip
      };

  // Register the issue, and write its facts a cycle later
  // A slot is granted only after its done, which comes several cycles after its issue, so the
  // write in the cycle after the issue always lands before the grant's read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_new  <= 1'b0;
      iss_slot <= '0;
      iss_info <= '0;
    end else begin
      iss_new <= issue_valid && !issue.reissue;
      if (issue_valid && !issue.reissue) begin
        iss_slot <= issue.slot[SLOT_W-1:0];
        iss_info <= issue_info;
      end
    end
  end

  gfr_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(SLOTS)
  ) u_info_ram (
      .clk  (clk),
      .we   (iss_new),
      .waddr(iss_slot),
      .wdata(iss_info),
      .re   (grant_take),
      .raddr(grant.slot[SLOT_W-1:0]),
      .rdata(info_rdata)
  );

  // Record read outcomes, in one RAM copy per done lane. The two dones of a cycle always name
  // different slots, and a flop per slot keeps the lane that wrote the slot last.
  for (genvar lane = 0; lane < DONE_LANES; lane++) begin : g_done
    assign done_info[lane] = '{
            err: done[lane].err,
            err_off: done[lane].err_off,
            none: (done[lane].err != ERR_NONE) && (done[lane].err_off == '0),
            err_beat: HB_W'(done[lane].err_off >> DB_W),
            err_beat_next: HB_W'(done[lane].err_off >> DB_W) + HB_W'(1),
            err_beat_after: HB_W'(done[lane].err_off >> DB_W) + HB_W'(2)
        };

    gfr_ram_1r1w #(
        .WIDTH(DONE_W),
        .DEPTH(SLOTS)
    ) u_done_ram (
        .clk  (clk),
        .we   (done_valid[lane]),
        .waddr(done[lane].slot[SLOT_W-1:0]),
        .wdata(done_info[lane]),
        .re   (grant_take),
        .raddr(grant.slot[SLOT_W-1:0]),
        .rdata(done_rdata[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_lane <= '0;
    end else begin
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_valid[lane]) begin
          done_lane[done[lane].slot[SLOT_W-1:0]] <= 1'(lane);
        end
      end
    end
  end

  // Accept grants while the job queue has room
  assign grant_ready = (32'(job_count) + 32'(lookup_valid)) < JOB_DEPTH;
  assign grant_take  = grant_valid && grant_ready;

  // Work out a grant's beat sums and compares from its first host beat
  function automatic beat_facts_t facts_from(input logic [HB_W-1:0] first,
                                             input logic [OUT_BEATS_W-1:0] beats);
    beat_facts_t result;
    result.first_beat = first;
    result.first_next = first + HB_W'(1);
    result.first_end = first + HB_W'(beats);
    result.first_end_lag = first + HB_W'(beats) + HB_W'(1);
    result.first_zero = first == '0;
    result.beats_zero = beats == '0;
    result.beats_one = beats == OUT_BEATS_W'(1);
    result.beats_two = beats == OUT_BEATS_W'(2);
    return result;
  endfunction

  // Take the granted stream's next host beat a cycle ahead of lookup, with the write that the
  // lookup of this cycle makes to the same stream. The sums are made for every source of the beat
  // and picked last, because the lag flag of the write comes from the slot RAM late in the cycle.
  assign next_clear = lookup.read_last || lookup.close;
  assign next_write = next_clear ? '0 : lag_start ? facts.first_end_lag : facts.first_end;
  assign grant_same = lookup_valid && (lookup.stream[STREAM_W-1:0] == grant.stream[STREAM_W-1:0]);

  always_comb begin
    if (grant.read_first || (grant_same && next_clear)) begin
      grant_facts = facts_from('0, grant.beats);
    end else if (!grant_same) begin
      grant_facts = facts_from(next_beat[grant.stream[STREAM_W-1:0]], grant.beats);
    end else if (lag_start) begin
      grant_facts = facts_from(facts.first_end_lag, grant.beats);
    end else begin
      grant_facts = facts_from(facts.first_end, grant.beats);
    end
  end

  // Register the grant for lookup, beside its slot halves and beat facts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      lookup       <= '0;
      slot_hi      <= SLOT_HI_N'(1);
      slot_lo      <= SLOT_LO_N'(1);
      facts        <= '0;
    end else begin
      lookup_valid <= grant_take;
      if (grant_take) begin
        lookup  <= grant;
        slot_hi <= SLOT_HI_N'(1) << (grant.slot[SLOT_W-1:0] >> SLOT_LO_W);
        slot_lo <= SLOT_LO_N'(1) << (grant.slot[SLOT_W-1:0] & SLOT_W'(SLOT_LO_N - 1));
        facts   <= grant_facts;
      end
    end
  end

  // Locate a position of the block list. Host beat v of a read sits at position v + place.
  function automatic logic [BEAT_ADDR_W-1:0] beat_address(
      input logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row, input logic [HB_W-1:0] pos);
    logic [ROW_INDEX_W-1:0] index;
    index = ROW_INDEX_W'(pos >> BPB_W);
    return {row[index], pos[BPB_W-1:0]};
  endfunction

  // Build the job from the grant and the slot facts
  assign info = slot_info_t'(info_rdata);

  // Mark a lag read whose first host beat is still to come
  assign lag_start = info.lag && facts.first_zero;

  // Select the slot's done lane through the two one-hot halves of its number, decoded at the grant.
  // The select stays in the lookup cycle, because the grant's slot also drives the RAM macros'
  // addresses and has no time left, so each fact that the lane picks is worked out for both lanes
  // beside it.
  always_comb begin
    lookup_lane = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      lookup_lane = lookup_lane | (slot_hi[slot>>SLOT_LO_W] & slot_lo[slot&(SLOT_LO_N-1)] &
          done_lane[slot]);
    end
  end

  assign copies  = done_rdata;
  assign outcome = copies[lookup_lane];

  // Work out the job's outcome facts from each lane's copy
  always_comb begin
    logic lone;
    logic blocks_left;
    logic ends_next;
    logic ends_after;
    lone = lookup.read_first && lookup.read_last && info.lone;
    blocks_left = !lookup.close && info.has_blocks && !lone &&
        !(lookup.read_last && info.read_flush);

    // Flag a job that leaves in one token reading one host beat, as queued whole and as queued
    // after its first token was taken early. The early take starts from host beat 0 of a first
    // read, so the second flag takes the grant's beat sums from 0.
    ends_next = lookup.read_last ? (info.host_beats == facts.first_next) : facts.beats_one;
    ends_after = lookup.read_last ? (info.host_beats == HB_W'(2)) :
        info.lag ? facts.beats_one : facts.beats_two;

    for (int lane = 0; lane < DONE_LANES; lane++) begin
      logic [OFF_W-1:0] received;
      logic [KEEP_W-1:0] low_sum;
      logic past_one;
      logic past_beat;
      logic below;
      logic above_one;

      // Read nothing of a read without blocks, whatever its outcome says
      if (info.nblocks == '0) begin
        received = '0;
      end else if (copies[lane].err == ERR_NONE) begin
        received = OFF_W'(info.length);
      end else begin
        received = OFF_W'(copies[lane].err_off);
      end
      lane_view[lane].zero_base = received + OFF_W'(info.start);

      // Count the host beats that hold received bytes. Past an error offset these are the beats
      // below it, and one or two more by the offset's place in its beat and the read's start.
      low_sum = KEEP_W'(copies[lane].err_off[DB_W-1:0]) + KEEP_W'(info.start);
      past_one = low_sum != '0;
      past_beat = low_sum > KEEP_W'(DB);
      if (!info.has_blocks || copies[lane].none) begin
        lane_view[lane].skip_beat = '0;
        below = 1'b0;
        above_one = 1'b0;
      end else if (copies[lane].err == ERR_NONE) begin
        lane_view[lane].skip_beat = info.skip_all;
        below = facts.first_beat < info.skip_all;
        above_one = info.skip_all > HB_W'(1);
      end else if (past_beat) begin
        lane_view[lane].skip_beat = copies[lane].err_beat_after;
        below = facts.first_beat < copies[lane].err_beat_after;
        above_one = copies[lane].err_beat_after > HB_W'(1);
      end else if (past_one) begin
        lane_view[lane].skip_beat = copies[lane].err_beat_next;
        below = facts.first_beat < copies[lane].err_beat_next;
        above_one = copies[lane].err_beat_next > HB_W'(1);
      end else begin
        lane_view[lane].skip_beat = copies[lane].err_beat;
        below = facts.first_beat < copies[lane].err_beat;
        above_one = copies[lane].err_beat > HB_W'(1);
      end
      lane_view[lane].single = blocks_left && !lag_start && ends_next && below;
      lane_view[lane].rest_single = blocks_left && ends_after && above_one;
    end
  end

  always_comb begin
    logic [STREAM_W-1:0] stream;
    logic [KEEP_W-1:0] final_end;
    logic lag;
    logic lone;
    logic [HB_W-1:0] first_beat;
    logic [HB_W-1:0] first_pos;
    stream = lookup.stream[STREAM_W-1:0];

    final_end = KEEP_W'((DB_W + 1)'(info.start) + (DB_W + 1)'(info.length - 1'b1)
        & (DB_W + 1)'(DB - 1)) + 1'b1;
    lag = info.lag;
    first_beat = facts.first_beat;
    first_pos = first_beat + HB_W'(info.place);

    new_job.stream = stream;
    new_job.slot = lookup.slot[SLOT_W-1:0];
    new_job.func = lookup.func[FUNC_W-1:0];
    new_job.read_last = lookup.read_last;
    new_job.first_beat = first_beat;
    new_job.end_beat = lookup.read_last ? info.host_beats :
        lag_start ? facts.first_end_lag : facts.first_end;
    new_job.zero_base = lane_view[lookup_lane].zero_base;
    new_job.skip_beat = lane_view[lookup_lane].skip_beat;
    new_job.final_beat = info.host_beats - 1'b1;
    new_job.start = info.start;
    new_job.desc_off = info.desc_off;
    new_job.final_end = final_end;
    new_job.read_flush = info.read_flush;

    // Send the one host beat of an unaligned descriptor as its flush, in one token. Taken as a
    // lag beat, it would leave a cycle later from the residue.
    lone = lookup.read_first && lookup.read_last && info.lone;
    new_job.lag = lag && !lone;
    new_job.flush = lookup.read_last && info.read_flush && !lone;
    new_job.lone_beat = lone;
    new_job.close = 1'b0;
    new_job.desc_last = info.desc_last;
    new_job.err = outcome.err;
    new_job.user = info.user;
    new_job.pi = info.pi;
    new_job.irq_on_done = info.irq_on_done;
    new_job.nblocks = info.nblocks;
    new_job.row = info.row;
    new_job.place = info.place;
    new_job.first_pos = first_pos;
    new_job.first_addr = beat_address(info.row, first_pos);
    new_job.pair_addr = beat_address(info.row, HB_W'(info.place) + HB_W'(1));

    // Classify the job's first token for a take in the lookup cycle. A lag read of one host beat
    // that the descriptor's next read follows is its single lag token, and a grant that is not a
    // lag read starts with a single token of host beat 0.
    new_lag_only = !lookup.close && lookup.read_first && lookup.read_last && info.lag_only;
    new_first_single = !lookup.close && lookup.read_first && !info.lag &&
        (lookup.read_last || !facts.beats_zero);
    new_first_read = info.has_blocks && !outcome.none;
    new_first_ends = lookup.read_last ? info.one_token : facts.beats_one;

    // Pick the single flags of the slot's lane
    new_single = lane_view[lookup_lane].single;
    new_rest_single = lane_view[lookup_lane].rest_single;

    // Turn a close grant into a job of one null beat
    if (lookup.close) begin
      new_job.read_last = 1'b0;
      new_job.first_beat = '0;
      new_job.end_beat = '0;
      new_job.skip_beat = '0;
      new_job.start = '0;
      new_job.desc_off = '0;
      new_job.lag = 1'b0;
      new_job.lone_beat = 1'b0;
      new_job.read_flush = 1'b0;
      new_job.flush = 1'b0;
      new_job.close = 1'b1;
      new_job.desc_last = 1'b0;
      new_job.err = ERR_RESET;
      new_job.user = '0;
      new_job.pi = '0;
      new_job.irq_on_done = 1'b0;
      new_job.nblocks = '0;
    end
  end

  // Keep the next host beat of each stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat <= '0;
    end else if (lookup_valid) begin
      next_beat[lookup.stream[STREAM_W-1:0]] <= next_write;
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{issue, done, grant};

`ifndef SYNTHESIS
  // Track which slots are done
  logic [SLOTS-1:0] slot_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done <= '0;
    end else begin
      if (issue_valid && !issue.reissue) begin
        slot_done[issue.slot[SLOT_W-1:0]] <= 1'b0;
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_valid[lane]) begin
          slot_done[done[lane].slot[SLOT_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // A grant never reads a slot whose facts are still on their way to the RAM
  a_grant_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_take && !grant.close |->
      !(issue_valid && !issue.reissue && (issue.slot[SLOT_W-1:0] == grant.slot[SLOT_W-1:0])) &&
      !(iss_new && (iss_slot == grant.slot[SLOT_W-1:0])))
  else $error("gfr_egress_intake: grant of slot %0d within a cycle of its issue", grant.slot);

  // Grant handshake holds until taken
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(grant));
  // verilog_format: on

  // The two dones of a cycle name different slots, and no done is written in the cycle in which
  // a grant reads its slot
  assert property (@(posedge clk) disable iff (!rst_n)
      &done_valid |-> done[0].slot[SLOT_W-1:0] != done[1].slot[SLOT_W-1:0]);
  for (genvar lane = 0; lane < DONE_LANES; lane++) begin : g_done_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        done_valid[lane] && grant_take && !grant.close |->
        done[lane].slot[SLOT_W-1:0] != grant.slot[SLOT_W-1:0]);
  end

  // Only done reads are granted
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_take && !grant.close |-> slot_done[grant.slot[SLOT_W-1:0]]);

  // A read without blocks is a flush read, done with the abort code from offset 0
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close && (info.nblocks == '0) |->
      (outcome.err == ERR_ABORT) && (outcome.err_off == '0));

  // Jobs stay inside their read
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close |-> new_job.end_beat <= info.host_beats);
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close |->
      (outcome.err == ERR_NONE) || (outcome.err_off <= info.length));

  // The bits kept for the lookup cycle agree with the facts they stand for
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close |->
      (info.lag == (info.desc_first && (info.desc_off != '0))) &&
      (info.lag_only == (info.lag && !info.desc_last && (info.host_beats == HB_W'(1)))) &&
      (info.has_blocks == (info.nblocks != '0)) && (new_first_read == (new_job.skip_beat != '0)) &&
      (info.read_flush == (info.desc_last && (info.desc_off != '0) &&
      (new_job.final_end > KEEP_W'(info.desc_off)))) &&
      (info.lone == (info.lag && info.read_flush && (info.host_beats == HB_W'(1)))) &&
      (info.one_token == ((info.host_beats == HB_W'(1)) && !info.read_flush)));

  // The registers beside the grant in lookup agree with its slot, the stream's next host beat and
  // the sums they stand for
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_hi == SLOT_HI_N'(1) << (lookup.slot[SLOT_W-1:0] >> SLOT_LO_W)) &&
      (slot_lo == SLOT_LO_N'(1) << (lookup.slot[SLOT_W-1:0] & SLOT_W'(SLOT_LO_N - 1))) &&
      (lookup_lane == done_lane[lookup.slot[SLOT_W-1:0]]));
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |->
      (facts.first_beat == (lookup.read_first ? '0 : next_beat[lookup.stream[STREAM_W-1:0]])) &&
      (facts.first_next == facts.first_beat + HB_W'(1)) &&
      (facts.first_end == facts.first_beat + HB_W'(lookup.beats)) &&
      (facts.first_end_lag == facts.first_beat + HB_W'(lookup.beats) + HB_W'(1)) &&
      (facts.first_zero == (facts.first_beat == '0)) &&
      (facts.beats_zero == (lookup.beats == '0)) &&
      (facts.beats_one == (lookup.beats == OUT_BEATS_W'(1))) &&
      (facts.beats_two == (lookup.beats == OUT_BEATS_W'(2))));

  // Host beats that hold received bytes, counted from the received byte bound
  function automatic logic [HB_W-1:0] skip_count(input logic [OFF_W-1:0] received,
                                                 input logic [DB_W-1:0] start);
    return (received == '0) ? '0 : HB_W'((received + OFF_W'(start) + OFF_W'(DB - 1)) >> DB_W);
  endfunction

  // The counts kept for the lookup agree with the sums they stand for
  logic [OFF_W-1:0] check_received;

  assign check_received = (info.nblocks == '0) ? '0 :
      (outcome.err == ERR_NONE) ? OFF_W'(info.length) : OFF_W'(outcome.err_off);

  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close |->
      (new_job.skip_beat == skip_count(
      check_received, info.start
  )) && (info.skip_all == skip_count(
      OFF_W'(info.length), info.start
  )) && (outcome.err_beat == HB_W'(outcome.err_off >> DB_W)) &&
      (outcome.err_beat_next == HB_W'(outcome.err_off >> DB_W) + HB_W'(1)) &&
      (outcome.err_beat_after == HB_W'(outcome.err_off >> DB_W) + HB_W'(2)));

  // A job that starts single ends with its first token exactly when its first host beat is its
  // last and needs no flush
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && new_first_single |->
      new_first_ends == ((new_job.end_beat == HB_W'(1)) && !new_job.flush));

  // A lag-only job is one lag token that ends its read, and a job that starts single has host
  // beat 0 left to send
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && new_lag_only |->
      new_job.lag && (new_job.first_beat == '0) && (new_job.end_beat == HB_W'(1)) &&
      new_job.read_last && !new_job.flush && !new_job.lone_beat && !new_job.desc_last);
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && new_first_single |->
      !new_job.lag && !new_job.lone_beat && (new_job.first_beat == '0) &&
      (new_job.end_beat != '0));

  // The last host beat of a read stays inside its blocks
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup.close && (info.nblocks != '0) |->
      (int'(info.host_beats) + int'(info.place)) <= (int'(info.nblocks) << BPB_W));
`endif

endmodule
