// Checker unit test reference model

package tb_check_pkg;
  import gfr_pkg::*;

  localparam int unsigned MAX_DATA_BITS = 1024;
  localparam int unsigned OUT_DELAY = 2;

  typedef logic [MAX_DATA_BITS-1:0] beat_t;

  typedef enum int {
    V_UNEXPECTED,
    V_LATE,
    V_WRONG_REQ,
    V_MISSIZED,
    V_END,
    V_ACCEPT
  } verdict_e;

  typedef enum int {
    M_FREE,
    M_ACTIVE,
    M_QUARANTINED
  } tag_state_e;

  typedef enum int {
    D_REISSUE,
    D_ABORT,
    D_QUARANTINE,
    D_QUAR_END,
    D_FENCE,
    D_CANCEL
  } outcome_kind_e;

  // One completion as the completer sends it
  class cpl_c;
    int           id;
    gfr_cpl_hdr_t hdr;
    beat_t        beats     [$];
    int           beat_cycle[$];
    bit           bogus;
    // Outcome from the model
    verdict_e     verdict;
    int           cause;
    int           slot;
    int           func;

    function int nbeats();
      return beats.size();
    endfunction
  endclass

  // Writer item the model expects for one completion beat
  class item_c;
    gfr_cw_t cw;
    cpl_c    cpl;
    int      beat;
  endclass

  // Event outcome the model expects
  class outcome_c;
    outcome_kind_e kind;
    int            tag;
    int            slot;
    int            func;
    int            stream;
    int            timeout_us;
    int            items_before;
    int            cycle;
    bit            end_item;
  endclass

  // Done the model expects from the scoreboard
  class done_c;
    int slot;
    int err;
    int err_off;
    bit poisoned;
  endclass

  // Message expected at an exact cycle
  class timed_c;
    int cycle;
    int tag;
    int slot;
    int cause;
    gfr_cpl_hdr_t hdr;
  endclass

  class tag_rec_c;
    tag_state_e state;
    int         remaining;
    int         slot;
    int         func;
    int         stream;
    int         addr_lo;
    int         length;
    bit         reissued;
    bit         received;
    bit         doomed;
    bit         abort_doom;
    int         zero_cycle;
  endclass

  class slot_rec_c;
    bit open;
    int length;
    int accepted;
    bit poisoned;
    int func;
  endclass

  // Transaction-level model of the tag table, written from the error table and the timeout rules
  class check_model;
    int        tags;
    int        funcs;
    int        streams;
    int        data_bytes;
    int        req_id           [];
    int        timeout_us       [];
    int        policy           [];
    bit        halted           [];

    tag_rec_c  tag_tab          [];
    slot_rec_c slot_tab         [];

    // Expected outputs
    item_c     exp_items        [$        ];
    outcome_c  exp_outcome      [$        ];
    timed_c    exp_early        [$        ];
    timed_c    exp_qend         [$        ];
    timed_c    exp_cap          [$        ];
    done_c     exp_done[int];
    gfr_evt_t  exp_evt[int];
    int        exp_evt_func[int]            [EVT_COUNT];

    // Last cycle a timer quarantine end was taken
    int        qend_event_cycle;

    // Completions with writer items so far, per slot and per function
    int        items_slot[int];
    int        items_func[int];

    // Counts for the coverage report
    int        verdicts         [verdict_e];
    int        causes[int];
    int        expiry_dropped;
    int        expiry_reissue;
    int        expiry_abort;
    int        expiry_doomed;
    int        late_quar_end;
    int        late_uncounted;
    int        late_held;
    int        late_met_expiry;
    int        late_met_quar_end;
    int        timer_quar_end;
    int        quar_end_dropped;
    int        fences;
    int        poisoned_accepts;
    int        swept_reset;
    int        swept_abort;
    int        sweep_dropped;
    int        doomed_at_issue;
    int        cancels;
    int        cancels_dropped;
    int        abort_ends;

    // Functions whose reset event has been taken and which are not yet freed
    bit        reset_taken[int];
    int        flush_tags;
    int        freed_tags;

    function new(int tags, int funcs, int streams, int data_bytes);
      this.tags        = tags;
      this.funcs       = funcs;
      this.streams     = streams;
      this.data_bytes  = data_bytes;
      qend_event_cycle = -10;
      req_id           = new[funcs];
      timeout_us       = new[funcs];
      policy           = new[streams];
      halted           = new[streams];
      tag_tab          = new[tags];
      slot_tab         = new[tags];
      foreach (tag_tab[i]) begin
        tag_tab[i] = new();
        tag_tab[i].state = M_FREE;
        tag_tab[i].zero_cycle = -1;
      end
      foreach (slot_tab[i]) begin
        slot_tab[i] = new();
      end
    endfunction

    // Expected counted event
    function void count(int cycle, int index, int func);
      gfr_evt_t bits;
      bits = exp_evt.exists(cycle) ? exp_evt[cycle] : '0;
      bits[index] = 1'b1;
      exp_evt[cycle] = bits;
      exp_evt_func[cycle][index] = func;
    endfunction

    function void expect_done(int slot, int err, int err_off, bit poisoned);
      done_c d;
      d = new();
      d.slot = slot;
      d.err = err;
      d.err_off = err_off;
      d.poisoned = poisoned;
      if (exp_done.exists(slot)) begin
        $error("model: slot %0d ends twice", slot);
      end
      exp_done[slot] = d;
    endfunction

    function void push_outcome(outcome_kind_e kind, int tag, int out);
      outcome_c d;
      d = new();
      d.kind = kind;
      d.tag = tag;
      d.slot = tag_tab[tag].slot;
      d.func = tag_tab[tag].func;
      d.stream = tag_tab[tag].stream;
      d.timeout_us = timeout_us[tag_tab[tag].func];
      d.items_before = 0;
      d.cycle = out;
      d.end_item = 1'b0;
      if (kind == D_REISSUE) begin
        d.items_before = items_slot.exists(d.slot) ? items_slot[d.slot] : 0;
      end
      exp_outcome.push_back(d);
    endfunction

    // End a read with the abort code from what its slot has received, behind its earlier items
    function void abort_end(outcome_c d);
      d.end_item = 1'b1;
      d.items_before = items_slot.exists(d.slot) ? items_slot[d.slot] : 0;
      expect_done(d.slot, ERR_ABORT, slot_tab[d.slot].accepted, slot_tab[d.slot].poisoned);
      slot_tab[d.slot].open = 1'b0;
      abort_ends++;
    endfunction

    // Doom every active tag of a stream that still waits for bytes, unless a reset doomed it
    function void abort_stream(int stream);
      halted[stream] = 1'b1;
      for (int i = 0; i < tags; i++) begin
        if (tag_tab[i].state == M_ACTIVE && !tag_tab[i].received && !tag_tab[i].doomed &&
            tag_tab[i].stream == stream) begin
          tag_tab[i].doomed = 1'b1;
          tag_tab[i].abort_doom = 1'b1;
        end
      end
    endfunction

    // Tag taken by the sweep in this cycle
    function void sweep(int tag, int cycle);
      tag_rec_c t;
      t = tag_tab[tag];
      if (t.state != M_ACTIVE || !t.doomed || t.received) begin
        sweep_dropped++;
        return;
      end
      t.state  = M_QUARANTINED;
      t.doomed = 1'b0;
      push_outcome(D_QUARANTINE, tag, cycle + OUT_DELAY);
      if (t.abort_doom) begin
        swept_abort++;
        abort_end(exp_outcome[$]);
      end else begin
        swept_reset++;
      end
    endfunction

    // Reissue of a slot cancelled by a stream abort, taken in this cycle. A cancel of a function
    // whose reset event has passed makes no item, and the slot is left to the free step.
    function bit cancel(int slot, int func, int cycle);
      outcome_c d;
      if (reset_taken.exists(func)) begin
        cancels_dropped++;
        return 1'b0;
      end
      d = new();
      d.kind = D_CANCEL;
      d.tag = -1;
      d.slot = slot;
      d.func = func;
      d.cycle = cycle + OUT_DELAY;
      exp_outcome.push_back(d);
      abort_end(d);
      cancels++;
      return 1'b1;
    endfunction

    // Function free: every active tag of the function becomes free
    function void func_free(int func);
      reset_taken.delete(func);
      for (int i = 0; i < tags; i++) begin
        if (tag_tab[i].state == M_ACTIVE && tag_tab[i].func == func) begin
          if (tag_tab[i].doomed) begin
            $error("model: function %0d freed with tag %0d still doomed", func, i);
          end
          tag_tab[i].state = M_FREE;
          freed_tags++;
        end
      end
    endfunction

    // A late completion takes its payload off its tag's count only when it is well formed for
    // the read, with its byte count held to the read's length
    function bit late_counts(cpl_c c, tag_rec_c t);
      int la;
      int bc;
      int len;
      int need;
      la   = c.hdr.lower_addr;
      bc   = c.hdr.byte_count;
      len  = c.hdr.length_dw;
      need = (la % 4 + bc + 3) / 4;
      return c.hdr.status == CPL_SC && c.hdr.req_id == req_id[t.func] &&
          la == (t.addr_lo + t.length - bc) % 128 && bc <= t.length && len <= need && len != 0 &&
          (len == need || (((la / 4) * 4 + len * 4) % 64) == 0);
    endfunction

    // Completion header seen at the port in this cycle
    function void completion(cpl_c c, int cycle);
      int       wire_tag;
      int       index;
      int       la;
      int       bc;
      int       len;
      int       need;
      int       payload;
      int       offset;
      int       bytes;
      bit       final_cpl;
      tag_rec_c t;
      timed_c   m;
      int       out;

      out      = cycle + OUT_DELAY;
      wire_tag = c.hdr.tag;
      index    = wire_tag - TAG_BASE;
      la       = c.hdr.lower_addr;
      bc       = c.hdr.byte_count;
      len      = c.hdr.length_dw;
      c.cause  = 0;
      c.slot   = -1;
      c.func   = 0;

      if (wire_tag < TAG_BASE || index >= tags || tag_tab[index].state == M_FREE) begin
        c.verdict = V_UNEXPECTED;
        c.cause   = CCAP_UNEXPECTED;
      end else begin
        t = tag_tab[index];
        c.slot = t.slot;
        c.func = t.func;
        if (t.state == M_QUARANTINED || t.doomed) begin
          c.verdict = V_LATE;
        end else if (c.hdr.req_id != req_id[t.func]) begin
          c.verdict = V_WRONG_REQ;
          c.cause   = CCAP_WRONG_REQ;
        end else if (c.hdr.status != CPL_SC) begin
          if (t.received) begin
            c.verdict = V_MISSIZED;
            c.cause   = CCAP_BYTE_COUNT;
          end else begin
            c.verdict = V_END;
          end
        end else begin
          offset = t.length - t.remaining;
          need   = (la % 4 + bc + 3) / 4;
          if (t.received || bc != t.remaining) begin
            c.cause = CCAP_BYTE_COUNT;
          end else if (la != (t.addr_lo + offset) % 128) begin
            c.cause = CCAP_LOWER_ADDR;
          end else if (len > need) begin
            c.cause = CCAP_PAYLOAD;
          end else if (len == 0) begin
            c.cause = CCAP_LENGTH;
          end else if (len < need && (((la / 4) * 4 + len * 4) % 64) != 0) begin
            c.cause = CCAP_BOUNDARY;
          end
          c.verdict = (c.cause != 0) ? V_MISSIZED : V_ACCEPT;
        end
      end
      verdicts[c.verdict]++;
      if (c.cause != 0) begin
        causes[c.cause]++;
        m = new();
        m.cycle = out;
        m.cause = c.cause;
        m.hdr = c.hdr;
        exp_cap.push_back(m);
      end

      case (c.verdict)
        V_UNEXPECTED: count(out, EVT_CPL_UNEXPECTED, 0);
        V_WRONG_REQ:  count(out, EVT_CPL_WRONG_REQ, c.func);
        V_MISSIZED:   count(out, EVT_CPL_MISSIZED, c.func);
        V_LATE: begin
          count(out, EVT_CPL_LATE, c.func);
          if (late_counts(c, t)) begin
            payload = len * 4 - la % 4;
            if (payload > bc) begin
              payload = bc;
            end
            t.remaining = (t.remaining > payload) ? t.remaining - payload : 0;
            // Whether this ends the quarantine depends on a timer quarantine end taken in the
            // same cycle, which resolve() learns in the next one
            if (t.state == M_QUARANTINED && t.remaining == 0 && t.zero_cycle < 0) begin
              t.zero_cycle = cycle;
            end
          end else begin
            late_uncounted++;
          end
        end
        V_END: begin
          item_c it;
          count(out, (c.hdr.status == CPL_UR) ? EVT_CPL_UR : EVT_CPL_CA, c.func);
          it = new();
          it.cw = '0;
          it.cw.kind = CW_END;
          it.cw.slot = MAX_SLOT_W'(t.slot);
          it.cw.func = MAX_FUNC_W'(t.func);
          it.cw.bytes = READ_LEN_W'(t.remaining);
          it.cw.first = 1'b1;
          it.cw.last = 1'b1;
          it.cw.err = (c.hdr.status == CPL_UR) ? ERR_UR : ERR_CA;
          it.cpl = c;
          it.beat = 0;
          exp_items.push_back(it);
          add_items(t.slot, t.func, 1);
          expect_done(t.slot, it.cw.err, slot_tab[t.slot].accepted, slot_tab[t.slot].poisoned);
          t.remaining = 0;
          t.received = 1'b1;
          m = new();
          m.cycle = out;
          m.tag = index;
          m.slot = t.slot;
          exp_early.push_back(m);
        end
        V_ACCEPT: begin
          count(out, EVT_CPL_ACCEPTED, c.func);
          if (c.hdr.poisoned) begin
            count(out, EVT_CPL_POISONED, c.func);
            poisoned_accepts++;
          end
          need = (la % 4 + bc + 3) / 4;
          final_cpl = (len == need);
          bytes = final_cpl ? bc : len * 4 - la % 4;
          offset = t.length - t.remaining;
          for (int b = 0; b < c.nbeats(); b++) begin
            item_c it;
            it = new();
            it.cw = '0;
            it.cw.kind = CW_DATA;
            it.cw.slot = MAX_SLOT_W'(t.slot);
            it.cw.func = MAX_FUNC_W'(t.func);
            it.cw.host_off = READ_LEN_W'(t.addr_lo % data_bytes + offset);
            it.cw.bytes = READ_LEN_W'(bytes);
            it.cw.first = (b == 0);
            it.cw.last = (b == c.nbeats() - 1);
            it.cw.poisoned = c.hdr.poisoned;
            it.cpl = c;
            it.beat = b;
            exp_items.push_back(it);
          end
          add_items(t.slot, t.func, 1);
          t.remaining -= bytes;
          slot_tab[t.slot].accepted += bytes;
          slot_tab[t.slot].poisoned |= c.hdr.poisoned;
          if (final_cpl) begin
            t.received = 1'b1;
            expect_done(t.slot, ERR_NONE, 0, slot_tab[t.slot].poisoned);
            m = new();
            m.cycle = out;
            m.tag = index;
            m.slot = t.slot;
            exp_early.push_back(m);
          end
        end
        default: begin
        end
      endcase
    endfunction

    // Settle the late completions of the previous cycle that used up a quarantined tag's count.
    // A timer quarantine end taken in the same cycle holds the port, and the tag then waits for
    // its own deadline.
    function void resolve(int cycle);
      timed_c m;
      for (int i = 0; i < tags; i++) begin
        if (tag_tab[i].zero_cycle >= 0 && tag_tab[i].zero_cycle == cycle - 1) begin
          tag_tab[i].zero_cycle = -1;
          if (qend_event_cycle != cycle - 1) begin
            tag_tab[i].state = M_FREE;
            late_quar_end++;
            m = new();
            m.cycle = cycle + 1;
            m.tag = i;
            exp_qend.push_back(m);
          end else begin
            late_held++;
          end
        end
      end
    endfunction

    function void add_items(int slot, int func, int n);
      items_slot[slot] = (items_slot.exists(slot) ? items_slot[slot] : 0) + n;
      items_func[func] = (items_func.exists(func) ? items_func[func] : 0) + n;
    endfunction

    // Timer event taken at the port in this cycle; returns 1 when it acts
    function bit timer(int kind, int tag, int cycle);
      tag_rec_c t;
      int out;
      out = cycle + OUT_DELAY;
      t   = tag_tab[tag];
      if (t.zero_cycle >= 0 && t.zero_cycle != cycle) begin
        $error("model: tag %0d used up its count at cycle %0d and was not settled", tag,
               t.zero_cycle);
      end
      if (kind != TMO_EXPIRE) begin
        qend_event_cycle = cycle;
      end

      // Meet the last late completion of the same tag. An expiry finds no read and leaves the
      // count to end the quarantine. A quarantine end frees the tag itself, once.
      if (t.zero_cycle == cycle) begin
        if (kind == TMO_EXPIRE) begin
          late_met_expiry++;
        end else begin
          late_met_quar_end++;
          t.zero_cycle = -1;
        end
      end

      if (kind == TMO_EXPIRE) begin
        if (t.state != M_ACTIVE || t.received) begin
          expiry_dropped++;
          return 0;
        end
        t.state = M_QUARANTINED;
        if (t.doomed) begin
          expiry_doomed++;
          t.doomed = 1'b0;
          push_outcome(D_QUARANTINE, tag, out);
          if (t.abort_doom) begin
            abort_end(exp_outcome[$]);
          end
        end else if (policy[t.stream] == POLICY_REISSUE && !t.reissued) begin
          expiry_reissue++;
          count(out, EVT_READ_TIMEOUT, t.func);
          push_outcome(D_REISSUE, tag, out);
          slot_tab[t.slot].accepted = 0;
          slot_tab[t.slot].poisoned = 1'b0;
        end else begin
          expiry_abort++;
          count(out, EVT_READ_TIMEOUT, t.func);
          count(out, EVT_STREAM_ABORT, t.func);
          push_outcome(D_ABORT, tag, out);
          abort_end(exp_outcome[$]);
          abort_stream(t.stream);
        end
        return 1;
      end
      if (t.state != M_QUARANTINED) begin
        quar_end_dropped++;
        return 0;
      end
      t.state = M_FREE;
      timer_quar_end++;
      push_outcome(D_QUAR_END, tag, out);
      return 1;
    endfunction

    // Function reset doom applied behind the completions of this cycle
    function void func_reset(int func, int cycle);
      reset_taken[func] = 1'b1;
      for (int i = 0; i < tags; i++) begin
        if (tag_tab[i].state == M_ACTIVE && !tag_tab[i].received && tag_tab[i].func == func) begin
          tag_tab[i].doomed = 1'b1;
          tag_tab[i].abort_doom = 1'b0;
          slot_tab[tag_tab[i].slot].open = 1'b0;
        end
      end
    endfunction

    // Function reset fence, taken after the doom in an item slot
    function void func_fence(int func, int cycle);
      outcome_c d;
      fences++;
      d = new();
      d.kind = D_FENCE;
      d.func = func;
      d.cycle = cycle + OUT_DELAY;
      d.items_before = items_func.exists(func) ? items_func[func] : 0;
      exp_outcome.push_back(d);
    endfunction

    function void release_tag(int tag);
      tag_tab[tag].state = M_FREE;
    endfunction

    // Read issued under a tag; a reissue keeps the slot's record
    function void issue(int tag, int slot, int func, int stream, int addr_lo, int length,
                        bit reissue, bit flush);
      tag_rec_c t;
      if (tag_tab[tag].state != M_FREE) begin
        $error("model: issue of tag %0d that is not free", tag);
      end
      t = tag_tab[tag];
      t.state = M_ACTIVE;
      t.remaining = length;
      t.slot = slot;
      t.func = func;
      t.stream = stream;
      t.addr_lo = addr_lo;
      t.length = length;
      t.reissued = reissue;
      t.received = flush;
      t.doomed = !flush && (halted[stream] || reset_taken.exists(func));
      t.abort_doom = !reset_taken.exists(func);
      doomed_at_issue += t.doomed;
      flush_tags += flush;
      if (!reissue) begin
        slot_tab[slot].open = 1'b1;
        slot_tab[slot].length = length;
        slot_tab[slot].accepted = 0;
        slot_tab[slot].poisoned = 1'b0;
        slot_tab[slot].func = func;
      end
      if (t.doomed && !t.abort_doom) begin
        slot_tab[slot].open = 1'b0;
      end
    endfunction

    // Flush read: done at once with the abort code
    function void flush(int slot);
      expect_done(slot, ERR_ABORT, 0, 1'b0);
    endfunction
  endclass

endpackage
