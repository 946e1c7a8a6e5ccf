// Egress datapath

module gfr_egress_pack
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type eg_user_t = gfr_eg_user_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned DATA_BYTES = CFG.data_bytes,
    localparam int unsigned DB_W = $clog2(CFG.data_bytes),
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned BANK_W = clog2_min1(CFG.banks),
    localparam int unsigned LANES = cfg_lanes(CFG),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs),
    localparam int unsigned HB_W = HOST_BEATS_W,
    localparam int unsigned OFF_W = READ_LEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Token entering the mask stage
    input logic                   token_valid,
    input logic    [STREAM_W-1:0] token_stream,
    input logic    [    HB_W-1:0] token_beat,
    input logic                   token_use_residue,
    input logic                   token_b_from_y,
    input logic                   token_b_zero,
    input logic                   token_write_residue,
    input logic                   token_emit,
    input logic                   token_x_read,
    input logic                   token_y_read,
    input logic    [  BANK_W-1:0] token_x_bank,
    input logic    [  BANK_W-1:0] token_y_bank,
    input logic                   token_is_flush,
    input logic                   token_close,
    input logic                   token_final_host,
    input logic    [    HB_W-1:0] token_final_beat,
    input logic    [    DB_W-1:0] token_start,
    input logic    [    DB_W-1:0] token_desc_off,
    input logic    [      DB_W:0] token_final_end,
    input logic    [   OFF_W-1:0] token_zero_base,
    input logic    [   ERR_W-1:0] token_err,
    input logic    [  USER_W-1:0] token_user,
    input gfr_pi_t                token_pi,
    input logic                   token_irq_on_done,
    input logic    [  FUNC_W-1:0] token_func,

    // Buffer read data
    input logic [BANKS-1:0]                brd_rvalid,
    input logic [BANKS-1:0][DATA_BITS-1:0] brd_data,
    input logic [BANKS-1:0][    LANES-1:0] brd_poison,

    // Output stream
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic     [ DATA_BITS-1:0] m_axis_tdata,
    output logic     [DATA_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic     [   TDEST_W-1:0] m_axis_tdest,
    output eg_user_t                  m_axis_tuser,
    output logic                      beat_sent,
    output logic     [    FUNC_W-1:0] beat_func,
    output logic                      beat_close,

    // Descriptors that left
    output logic                           desc_irq_valid,
    output logic          [MAX_FUNC_W-1:0] desc_irq_func,
    output gfr_evt_t                       evt,
    output gfr_evt_func_t                  evt_func,

    // Guard failures that left
    output logic                         guard_evt_valid,
    output logic        [MAX_FUNC_W-1:0] guard_evt_func,
    output logic                         guard_cap_valid,
    output gfr_pi_cap_t                  guard_cap
);

  localparam int unsigned DB = DATA_BYTES;
  localparam int unsigned KEEP_W = DB_W + 1;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned GROUPS = DB / PI_BYTES;

  // Byte masks and error facts of one host beat
  typedef struct packed {
    logic [DB-1:0]     received;
    logic [LANES-1:0]  low_lanes;
    logic [LANES-1:0]  high_lanes;
    logic              low_missing;
    logic              high_missing;
    logic [KEEP_W-1:0] low;
    logic [KEEP_W-1:0] low_end;
    logic [KEEP_W-1:0] high_start;
    logic [KEEP_W-1:0] high;
  } beat_view_t;

  // Token after mask preparation
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                use_residue;
    logic                b_from_y;
    logic                b_zero;
    logic                write_residue;
    logic                emit;
    logic                x_read;
    logic                y_read;
    logic [BANK_W-1:0]   x_bank;
    logic [BANK_W-1:0]   y_bank;
    logic [DB-1:0]       high_part;
    beat_view_t          x_view;
    beat_view_t          y_view;
    logic [ERR_W-1:0]    err;
    logic                close;
    logic [DB_W-1:0]     desc_off;
    logic [KEEP_W-1:0]   keep;
    logic                last;
    logic [USER_W-1:0]   user;
    gfr_pi_t             pi;
    logic                irq_on_done;
    logic [FUNC_W-1:0]   func;
  } mix_t;

  // Sideband of an output beat waiting for its final rotation
  typedef struct packed {
    logic [2:0]          fine;
    logic [KEEP_W-1:0]   keep;
    logic                last;
    logic [STREAM_W-1:0] dest;
    logic [USER_W-1:0]   user;
    logic [ERR_W-1:0]    err;
    logic                close;
    logic                irq_on_done;
    logic [FUNC_W-1:0]   func;
    gfr_pi_t             pi;
    gfr_guard_verdict_t  guard;
  } side_t;

  // Residue of a stream, the last host beat in host alignment
  typedef struct packed {
    logic [DB-1:0]        marked;
    logic [ERR_W-1:0]     code;
    logic [DATA_BITS-1:0] data;
  } residue_t;

  localparam int unsigned RESIDUE_W = $bits(residue_t);

  // Lanes of 32 bytes that overlap the byte range [first, last)
  function automatic logic [LANES-1:0] lanes_in(input logic [KEEP_W-1:0] first,
                                                input logic [KEEP_W-1:0] last);
    logic [LANES-1:0] lanes;
    for (int unsigned q = 0; q < LANES; q++) begin
      lanes[q] = (first < last) && (32'(first) < (q + 1) * LANE_BYTES) &&
          (32'(last) > q * LANE_BYTES);
    end
    return lanes;
  endfunction

  // Bytes below a bound
  function automatic logic [DB-1:0] bytes_below(input logic [KEEP_W-1:0] bound);
    logic [DB-1:0] mask;
    for (int unsigned j = 0; j < DB; j++) begin
      mask[j] = (32'(bound) > j);
    end
    return mask;
  endfunction

  // Widen a byte mask to bits
  function automatic logic [DATA_BITS-1:0] bits_of(input logic [DB-1:0] mask);
    logic [DATA_BITS-1:0] bits;
    for (int unsigned j = 0; j < DB; j++) begin
      bits[j*8+:8] = {8{mask[j]}};
    end
    return bits;
  endfunction

  // Error code of a part of a beat
  function automatic logic [ERR_W-1:0] part_code(input logic missing, input logic poisoned,
                                                 input logic [ERR_W-1:0] err);
    if (missing) begin
      return err;
    end else if (poisoned) begin
      return ERR_POISON;
    end
    return ERR_NONE;
  endfunction

  // Larger of two codes
  function automatic logic [ERR_W-1:0] max_code(input logic [ERR_W-1:0] a,
                                                input logic [ERR_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Bytes in the range [first, last)
  function automatic logic [DB-1:0] bytes_in(input logic [KEEP_W-1:0] first,
                                             input logic [KEEP_W-1:0] last);
    return bytes_below(last) & ~bytes_below(first);
  endfunction

  // Widen 32-byte lane flags to bytes
  function automatic logic [DB-1:0] lane_bytes(input logic [LANES-1:0] lanes);
    logic [DB-1:0] mask;
    for (int unsigned j = 0; j < DB; j++) begin
      mask[j] = lanes[j/LANE_BYTES];
    end
    return mask;
  endfunction

  // Bytes of a part that carry an error code: bytes never received, when the read has an error,
  // and bytes in a poisoned lane
  function automatic logic [DB-1:0] part_marks(
      input logic [DB-1:0] part, input logic [DB-1:0] received, input logic [LANES-1:0] poison,
      input logic [ERR_W-1:0] err);
    logic [DB-1:0] missing;
    missing = (err != ERR_NONE) ? ~received : '0;
    return part & (missing | lane_bytes(poison));
  endfunction

  // Masks of one host beat, whose bytes [low, high) split at the descriptor offset
  function automatic beat_view_t view_beat(
      input logic read, input logic [HB_W-1:0] beat, input logic [HB_W-1:0] final_beat,
      input logic [DB_W-1:0] start, input logic [KEEP_W-1:0] final_end,
      input logic [OFF_W-1:0] zero_base, input logic [DB_W-1:0] desc_off);
    beat_view_t view;
    logic [KEEP_W-1:0] low;
    logic [KEEP_W-1:0] high;
    logic [KEEP_W-1:0] split;
    logic [KEEP_W-1:0] low_end;
    logic [KEEP_W-1:0] high_start;
    logic [KEEP_W-1:0] bound;
    logic signed [OFF_W+1:0] threshold;
    low = (beat == '0) ? KEEP_W'(start) : '0;
    high = (beat == final_beat) ? final_end : KEEP_W'(DB);
    split = KEEP_W'(desc_off);
    low_end = (split < high) ? split : high;
    high_start = (split > low) ? split : low;
    threshold = $signed({2'b00, zero_base}) - $signed((OFF_W + 2)'(beat) << DB_W);
    if (threshold < 0) begin
      bound = '0;
    end else if (threshold > $signed((OFF_W + 2)'(DB))) begin
      bound = KEEP_W'(DB);
    end else begin
      bound = KEEP_W'(threshold);
    end
    view.received = read ? bytes_below(bound) : '0;
    view.low_lanes = lanes_in(low, low_end);
    view.high_lanes = lanes_in(high_start, high);
    view.low_missing = (low_end > low) && (low_end > bound);
    view.high_missing = (high > high_start) && (high > bound);
    view.low = low;
    view.low_end = low_end;
    view.high_start = high_start;
    view.high = high;
    return view;
  endfunction

  // Mask stage
  mix_t                               mix_next;

  // Mix stage
  logic                               mx_valid;
  mix_t                               mx;
  logic               [  STREAMS-1:0] mx_select;
  logic                               mx_same;
  logic               [DATA_BITS-1:0] x_data;
  logic               [DATA_BITS-1:0] y_data;
  logic               [    LANES-1:0] x_poison;
  logic               [    LANES-1:0] y_poison;
  logic               [    ERR_W-1:0] x_low_code;
  logic               [    ERR_W-1:0] x_high_code;
  logic               [    ERR_W-1:0] y_low_code;
  logic               [    ERR_W-1:0] y_high_code;
  logic               [RESIDUE_W-1:0] residue_rdata;
  residue_t                           residue;
  logic                               live_hit;
  residue_t                           live;
  residue_t                           residue_new;
  logic               [DATA_BITS-1:0] a_data;
  logic               [DATA_BITS-1:0] b_data;
  logic               [DATA_BITS-1:0] mixed;
  logic               [    ERR_W-1:0] a_code;
  logic               [    ERR_W-1:0] b_code;
  logic               [       DB-1:0] x_low_marks;
  logic               [       DB-1:0] x_high_marks;
  logic               [       DB-1:0] y_low_marks;
  logic               [       DB-1:0] y_high_marks;
  logic               [       DB-1:0] a_marks;
  logic               [       DB-1:0] b_marks;
  logic               [       DB-1:0] mixed_marks;
  side_t                              side_in;

  // Mixed beat
  logic                               mb_valid;
  logic               [DATA_BITS-1:0] mb_data;
  logic               [     DB_W-4:0] mb_coarse;
  side_t                              mb_side;
  logic               [DATA_BITS-1:0] coarse_rotated;
  logic                               bypass;

  // Guard check
  logic               [       DB-1:0] mb_marks;
  logic               [DATA_BITS-1:0] guard_data;
  logic               [       DB-1:0] guard_marks;
  logic               [   GROUPS-1:0] group_marked;
  gfr_guard_verdict_t                 verdict;
  side_t                              mb_side_checked;
  gfr_pi_t                            o_pi;
  gfr_guard_verdict_t                 o_guard;
  logic                               o_guard_fail;

  // Output
  logic                               out_push;
  logic                               out_pop;
  logic               [DATA_BITS-1:0] out_data;
  side_t                              out_side;
  logic                               out_empty;
  logic                               out_full;
  logic               [OUT_CNT_W-1:0] out_count;
  logic                               side_empty;
  logic                               side_full;
  logic               [OUT_CNT_W-1:0] side_count;
  logic                               o_valid;
  logic               [DATA_BITS-1:0] o_data;
  logic               [       DB-1:0] o_keep;
  logic                               o_last;
  logic               [ STREAM_W-1:0] o_dest;
  logic               [   USER_W-1:0] o_user;
  logic               [    ERR_W-1:0] o_err;
  logic                               o_irq;
  logic                               o_close;
  logic               [   FUNC_W-1:0] o_func;
  logic                               o_load;
  logic                               o_pop;
  logic               [DATA_BITS-1:0] next_data;
  side_t                              next_side;
  logic               [DATA_BITS-1:0] fine_rotated;

  // Prepare byte masks, keep and last
  always_comb begin
    logic [KEEP_W-1:0] offset;
    offset = KEEP_W'(token_desc_off);
    mix_next.stream = token_stream;
    mix_next.use_residue = token_use_residue;
    mix_next.b_from_y = token_b_from_y;
    mix_next.b_zero = token_b_zero;
    mix_next.write_residue = token_write_residue;
    mix_next.emit = token_emit;
    mix_next.x_read = token_x_read;
    mix_next.y_read = token_y_read;
    mix_next.x_bank = token_x_bank;
    mix_next.y_bank = token_y_bank;
    mix_next.high_part = ~bytes_below(offset);
    mix_next.x_view = view_beat(
      token_x_read,
      token_beat,
      token_final_beat,
      token_start,
      token_final_end,
      token_zero_base,
      token_desc_off
    );
    mix_next.y_view = view_beat(
      token_y_read,
      HB_W'(1),
      token_final_beat,
      token_start,
      token_final_end,
      token_zero_base,
      token_desc_off
    );
    mix_next.err = token_err;
    mix_next.close = token_close;
    mix_next.desc_off = token_desc_off;
    if (token_close) begin
      mix_next.keep = '0;
      mix_next.last = 1'b1;
    end else if (token_is_flush) begin
      mix_next.keep = token_final_end - offset;
      mix_next.last = 1'b1;
    end else if (token_final_host) begin
      mix_next.keep = (offset == '0) ? token_final_end : KEEP_W'(DB) - offset + token_final_end;
      mix_next.last = 1'b1;
    end else begin
      mix_next.keep = KEEP_W'(DB);
      mix_next.last = 1'b0;
    end
    mix_next.user = token_user;
    mix_next.pi = token_pi;
    mix_next.irq_on_done = token_irq_on_done;
    mix_next.func = token_func;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mx_valid <= 1'b0;
      mx       <= '0;
    end else begin
      mx_valid <= token_valid;
      if (token_valid) begin
        mx <= mix_next;
      end
    end
  end

  // Decode the stream for the guard's state select, and compare it with the beat ahead. The
  // stream register alone would drive the select of every state bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mx_select <= '0;
      mx_same   <= 1'b0;
    end else if (token_valid) begin
      for (int s = 0; s < STREAMS; s++) begin
        mx_select[s] <= token_stream == STREAM_W'(s);
      end
      mx_same <= mx.stream == token_stream;
    end
  end

  // Fetch the stream residue one cycle ahead of the mix
  gfr_ram_1r1w #(
      .WIDTH(RESIDUE_W),
      .DEPTH(STREAMS)
  ) u_residue_ram (
      .clk  (clk),
      .we   (mx_valid && mx.write_residue),
      .waddr(mx.stream),
      .wdata(residue_new),
      .re   (token_valid && token_use_residue),
      .raddr(token_stream),
      .rdata(residue_rdata)
  );

  // Forward the residue written in the cycle of the RAM read, which the read missed. The match is
  // registered with the read because its select drives every bit of the residue.
  assign residue = live_hit ? live : residue_t'(residue_rdata);

  // Select and mask host beats
  assign x_poison = mx.x_read ? brd_poison[mx.x_bank] : '0;
  assign y_poison = mx.y_read ? brd_poison[mx.y_bank] : '0;
  assign x_data = brd_data[mx.x_bank] & bits_of(mx.x_view.received);
  assign y_data = brd_data[mx.y_bank] & bits_of(mx.y_view.received);

  assign x_low_code = part_code(mx.x_view.low_missing, |(x_poison & mx.x_view.low_lanes), mx.err);
  assign x_high_code = part_code(
      mx.x_view.high_missing, |(x_poison & mx.x_view.high_lanes), mx.err
  );
  assign y_low_code = part_code(mx.y_view.low_missing, |(y_poison & mx.y_view.low_lanes), mx.err);
  assign y_high_code = part_code(
      mx.y_view.high_missing, |(y_poison & mx.y_view.high_lanes), mx.err
  );

  // Mark bytes that carry an error code, for the guard check
  assign x_low_marks = part_marks(
      bytes_in(mx.x_view.low, mx.x_view.low_end), mx.x_view.received, x_poison, mx.err
  );
  assign x_high_marks = part_marks(
      bytes_in(mx.x_view.high_start, mx.x_view.high), mx.x_view.received, x_poison, mx.err
  );
  assign y_low_marks = part_marks(
      bytes_in(mx.y_view.low, mx.y_view.low_end), mx.y_view.received, y_poison, mx.err
  );
  assign y_high_marks = part_marks(
      bytes_in(mx.y_view.high_start, mx.y_view.high), mx.y_view.received, y_poison, mx.err
  );

  // Clear the residue at a null beat so the stream's next descriptor starts clean
  assign residue_new.data = mx.close ? '0 : (mx.b_from_y ? y_data : x_data);
  assign residue_new.code = mx.close ? ERR_NONE : (mx.b_from_y ? y_high_code : x_high_code);
  assign residue_new.marked = mx.close ? '0 : (mx.b_from_y ? y_high_marks : x_high_marks);

  // Merge bytes at and above the offset from A with bytes below it from B. The residue is the
  // last host beat of the stream kept unrotated, so one rotation by the offset aligns both parts.
  assign a_data = mx.use_residue ? residue.data : x_data;
  assign b_data = mx.b_zero ? '0 : (mx.b_from_y ? y_data : x_data);
  assign mixed = (a_data & bits_of(mx.high_part)) | (b_data & ~bits_of(mx.high_part));
  assign a_code = mx.use_residue ? residue.code : x_high_code;
  assign b_code = mx.b_zero ? ERR_NONE : (mx.b_from_y ? y_low_code : x_low_code);
  assign a_marks = mx.use_residue ? residue.marked : x_high_marks;
  assign b_marks = mx.b_zero ? '0 : (mx.b_from_y ? y_low_marks : x_low_marks);
  assign mixed_marks = (a_marks & mx.high_part) | (b_marks & ~mx.high_part);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_hit <= 1'b0;
    end else begin
      live_hit <= mx_valid && mx.write_residue && (mx.stream == token_stream);
    end
  end

  always_ff @(posedge clk) begin
    if (mx_valid && mx.write_residue) begin
      live <= residue_new;
    end
  end

  // Register the mixed beat. The bank data arrives late in the mix stage, so the rotation and
  // the output queue write are left to the next cycle.
  assign side_in = '{
          fine: mx.desc_off[2:0],
          keep: mx.keep,
          last: mx.last,
          dest: mx.stream,
          user: mx.user,
          err: mx.close ? ERR_RESET : max_code(a_code, b_code),
          close: mx.close,
          irq_on_done: mx.irq_on_done,
          func: mx.func,
          pi: mx.close ? '0 : mx.pi,
          guard: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_valid  <= 1'b0;
      mb_coarse <= '0;
      mb_side   <= '0;
    end else begin
      mb_valid <= mx_valid && mx.emit;
      if (mx_valid && mx.emit) begin
        mb_coarse <= mx.desc_off[DB_W-1:3];
        mb_side   <= side_in;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mx_valid && mx.emit) begin
      mb_data  <= mixed;
      mb_marks <= mixed_marks;
    end
  end

  // Rotate by whole groups of eight bytes
  always_comb begin
    logic [2*DATA_BITS-1:0] doubled;
    doubled = {mb_data, mb_data};
    coarse_rotated = doubled[32'({mb_coarse, 3'b000})*8+:DATA_BITS];
  end

  // Check the guard on the beat in output lane order. The verdict is registered with the beat,
  // in the output queue or the output register, and tested as the beat leaves, so the check
  // adds no cycle to the beat's path.
  always_comb begin
    logic [2*DATA_BITS-1:0] doubled;
    logic [2*DB-1:0] doubled_marks;
    logic [DB_W-1:0] offset;
    doubled = {coarse_rotated, coarse_rotated};
    guard_data = doubled[32'(mb_side.fine)*8+:DATA_BITS];
    offset = {mb_coarse, mb_side.fine};
    doubled_marks = {mb_marks, mb_marks};
    guard_marks = doubled_marks[32'(offset)+:DB];
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_marked[g] = |guard_marks[g*PI_BYTES+:PI_BYTES];
    end
  end

  gfr_eg_guard #(
      .CFG(CFG)
  ) u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_select    (mx_select),
      .next_same      (mx_same),
      .next_long      (side_in.pi.long_interval),
      .beat_valid     (mb_valid),
      .beat_stream    (mb_side.dest),
      .beat_pi        (mb_side.pi),
      .beat_last      (mb_side.last),
      .beat_data      (guard_data),
      .beat_marked    (group_marked),
      .verdict        (verdict),
      .fail_valid     (o_pop && o_guard_fail),
      .fail_verdict   (o_guard),
      .fail_stream    (o_dest),
      .fail_func      (o_func),
      .fail_user      (o_user),
      .fail_long      (o_pi.long_interval),
      .guard_cap_valid(guard_cap_valid),
      .guard_cap      (guard_cap)
  );

  always_comb begin
    mb_side_checked = mb_side;
    mb_side_checked.guard = verdict;
  end

  // Queue output beats, or pass a beat straight to the output register while the queue is
  // empty, which saves the cycle that the mixed beat register takes. The large build's data
  // queue holds exactly the 4,096 bits allowed in flops, so the sideband has a queue of its own.
  assign bypass   = mb_valid && out_empty && (!o_valid || m_axis_tready);
  assign out_push = mb_valid && !bypass;

  gfr_fifo #(
      .T    (logic [DATA_BITS-1:0]),
      .DEPTH(OUT_DEPTH)
  ) u_out_data_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (out_push),
      .din  (coarse_rotated),
      .pop  (out_pop),
      .dout (out_data),
      .empty(out_empty),
      .full (out_full),
      .count(out_count)
  );

  gfr_fifo #(
      .T    (side_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_side_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (out_push),
      .din  (mb_side_checked),
      .pop  (out_pop),
      .dout (out_side),
      .empty(side_empty),
      .full (side_full),
      .count(side_count)
  );

  // Finish the rotation into the output register
  assign next_data = out_empty ? coarse_rotated : out_data;
  assign next_side = out_empty ? mb_side_checked : out_side;

  always_comb begin
    logic [2*DATA_BITS-1:0] doubled;
    doubled = {next_data, next_data};
    fine_rotated = doubled[32'(next_side.fine)*8+:DATA_BITS];
  end

  assign o_pop = o_valid && m_axis_tready;
  assign beat_sent = o_pop;
  assign beat_func = o_func;
  assign beat_close = o_close;
  assign out_pop = !out_empty && (!o_valid || m_axis_tready);
  assign o_load = out_pop || bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
      o_last  <= 1'b0;
      o_dest  <= '0;
      o_user  <= '0;
      o_err   <= '0;
      o_irq   <= 1'b0;
      o_close <= 1'b0;
      o_func  <= '0;
      o_keep  <= '0;
      o_pi    <= '0;
      o_guard <= '0;
    end else begin
      if (o_load) begin
        o_valid <= 1'b1;
        o_last  <= next_side.last;
        o_dest  <= next_side.dest;
        o_user  <= next_side.user;
        o_err   <= next_side.err;
        o_irq   <= next_side.irq_on_done;
        o_close <= next_side.close;
        o_func  <= next_side.func;
        o_keep  <= bytes_below(next_side.keep);
        o_pi    <= next_side.pi;
        o_guard <= next_side.guard;
      end else if (o_pop) begin
        o_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (o_load) begin
      o_data <= fine_rotated & bits_of(bytes_below(next_side.keep));
    end
  end

  assign m_axis_tvalid = o_valid;
  assign m_axis_tdata  = o_data;
  assign m_axis_tkeep  = o_keep;
  assign m_axis_tlast  = o_last;
  assign m_axis_tdest  = TDEST_W'(o_dest);
  assign o_guard_fail  = o_guard.test && (o_guard.syndrome != '0);
  assign m_axis_tuser  = eg_user_t'(gfr_eg_user_t'{guard: o_guard_fail, user: o_user, err: o_err});

  // Report descriptors that left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_irq_valid  <= 1'b0;
      desc_irq_func   <= '0;
      evt             <= '0;
      evt_func        <= '0;
      guard_evt_valid <= 1'b0;
      guard_evt_func  <= '0;
    end else begin
      desc_irq_valid          <= o_pop && o_last && o_irq;
      desc_irq_func           <= MAX_FUNC_W'(o_func);
      evt.desc_done           <= o_pop && o_last && !o_close;
      evt_func[EVT_DESC_DONE] <= MAX_FUNC_W'(o_func);
      guard_evt_valid         <= o_pop && o_guard_fail;
      guard_evt_func          <= MAX_FUNC_W'(o_func);
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{brd_rvalid, out_full, out_count, side_empty, side_full, side_count};

`ifndef SYNTHESIS
  // Output handshake holds until taken
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tkeep) && $stable(m_axis_tlast) && $stable(m_axis_tdest) &&
      $stable(m_axis_tuser));
  // verilog_format: on

  // Output queues never overflow and move together
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full || out_pop);
  assert property (@(posedge clk) disable iff (!rst_n) out_empty == side_empty);

  // A mixed beat always finds room, in the queue or the output register, and never passes a
  // queued beat
  assert property (@(posedge clk) disable iff (!rst_n) mb_valid |-> bypass || !out_full);
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> out_empty && !out_pop);
  assert property (@(posedge clk) disable iff (!rst_n) !out_empty |-> o_valid);

  // Bank data returns two cycles after the grant
  assert property (@(posedge clk) disable iff (!rst_n)
      mx_valid && mx.x_read |-> brd_rvalid[mx.x_bank]);
  assert property (@(posedge clk) disable iff (!rst_n)
      mx_valid && mx.y_read |-> brd_rvalid[mx.y_bank]);

  // Kept bytes of a beat that is not the last are all of it
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep);

  // Only a null beat has no kept byte, and it carries the reset code and nothing else
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && (m_axis_tkeep == '0) |-> o_close);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && o_close |-> m_axis_tlast && (m_axis_tkeep == '0) && (m_axis_tdata == '0) &&
      (o_err == ERR_RESET) && (o_user == '0) && !o_guard_fail);

  // Only a beat of a checked descriptor can carry a guard failure
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && o_guard_fail |-> o_pi.check);

  // A guard failure is reported once, when its beat leaves
  assert property (@(posedge clk) disable iff (!rst_n) guard_evt_valid |-> $past(o_pop));
`endif

endmodule
