// =============================================================================
// hint_ref_pkg.sv : reference model of the hint scheduler
// =============================================================================

package hint_ref_pkg;
  import mrm_pkg::*;

  localparam int REF_TABLE = 16;
  localparam int REF_LOG = 32;
  localparam int REF_RANKS = 8;
  localparam longint REF_FAR = 64'sd1 <<< 46;
  localparam int REF_DROPS_MAX = 65535;

  typedef logic [REF_RANKS-1:0] rank_mask_t;

  typedef struct {
    int         id;
    hint_tag_t  tag;
    time_t      ts;
    time_t      fin;
    int         need;
    bit         fired;
    bit         done;
    bit         due;
    rank_mask_t due_short;
  } ref_hint_t;

  typedef struct {
    int            id;
    hint_tag_t     tag;
    hint_outcome_e outcome;
    longint        cycle;
  } ref_event_t;

  // Signed 48-bit difference a - b
  function automatic longint tdiff(time_t a, time_t b);
    time_t d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  // N_h from the load in 0.25 A and ADD_TH[2..8] in 1/64 A
  function automatic int hint_need(int load, int n_cfg, int add_th[2:8]);
    int need;
    need = 1;
    for (int n = 2; n <= 8; n++) begin
      if (n <= n_cfg && add_th[n] <= 16 * load) begin
        need++;
      end
    end
    return need;
  endfunction

  function automatic rank_mask_t need_mask(int need);
    rank_mask_t mask;
    for (int r = 0; r < REF_RANKS; r++) begin
      mask[r] = (r < need);
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Table and log, one step per clock cycle with no latency
  // ---------------------------------------------------------------------------
  class hint_ref;
    ref_hint_t  hints       [$];
    ref_event_t events      [$];
    int         drops;
    int         next_id;
    int         errors;
    longint     busy_cycle;
    int         late_rank;
    int         late_order;
    int         late_at_t;
    int         acted_count;

    function new();
      reset();
    endfunction

    function void reset();
      hints.delete();
      events.delete();
      drops       = 0;
      next_id     = 0;
      errors      = 0;
      busy_cycle  = -1000;
      late_rank   = 0;
      late_order  = 0;
      late_at_t   = 0;
      acted_count = 0;
    endfunction

    function int find(hint_tag_t tag);
      foreach (hints[i]) begin
        if (hints[i].tag == tag) begin
          return i;
        end
      end
      return -1;
    endfunction

    function int unlogged();
      int count;
      count = 0;
      foreach (hints[i]) begin
        if (!hints[i].done) begin
          count++;
        end
      end
      return count;
    endfunction

    function bit log_room();
      return events.size() + unlogged() < REF_LOG;
    endfunction

    // An outcome always finds its reserved entry, and an extra event is
    // dropped when only reserved entries are left.
    function void log_event(int id, hint_tag_t tag, hint_outcome_e outcome, bit extra,
                            longint cycle);
      busy_cycle = cycle;
      if (extra && !log_room()) begin
        if (drops < REF_DROPS_MAX) begin
          drops++;
        end
        return;
      end
      if (events.size() >= REF_LOG) begin
        errors++;
        $error("reference: outcome %s of tag %0d found no log entry", outcome.name(), tag);
        return;
      end
      events.push_back('{id: id, tag: tag, outcome: outcome, cycle: cycle});
    endfunction

    function void pop();
      if (events.size() != 0) begin
        void'(events.pop_front());
      end
    endfunction

    // Push checks in the order of the specification
    function hint_push_e push(time_t now, time_t ts, hint_tag_t tag, int need, int dur,
                              bit prefetch, longint cycle, output int id);
      ref_hint_t hint;
      int        position;
      id = -1;
      busy_cycle = cycle;
      if (!prefetch) begin
        return HPUSH_PREFETCH_OFF;
      end
      if (tdiff(ts, now) > REF_FAR) begin
        return HPUSH_TOO_FAR;
      end
      if (find(tag) >= 0) begin
        return HPUSH_TAG_LIVE;
      end
      if (!log_room()) begin
        return HPUSH_NO_LOG;
      end
      hint.tag   = tag;
      hint.ts    = ts;
      hint.fin   = ts + time_t'(dur) * 256;
      hint.need  = need;
      hint.fired = 1'b0;
      hint.done  = 1'b0;
      hint.due   = 1'b0;
      if (tdiff(hint.fin, now) < 0) begin
        id = next_id++;
        log_event(id, tag, HEV_EXPIRED, 1'b0, cycle);
        return HPUSH_EXPIRED;
      end
      if (hints.size() >= REF_TABLE) begin
        return HPUSH_FULL;
      end
      hint.id  = next_id++;
      id       = hint.id;
      position = hints.size();
      foreach (hints[i]) begin
        if (tdiff(hints[i].ts, ts) > 0) begin
          position = i;
          break;
        end
      end
      hints.insert(position, hint);
      return HPUSH_OK;
    endfunction

    function void cancel(hint_tag_t tag, longint cycle);
      int        index;
      ref_hint_t hint;
      index = find(tag);
      if (index < 0) begin
        log_event(-1, tag, HEV_CANCEL_MISS, 1'b1, cycle);
        return;
      end
      hint = hints[index];
      hints.delete(index);
      log_event(hint.id, tag, hint.fired ? HEV_RELEASED : HEV_CANCELLED, hint.done, cycle);
    endfunction

    function void flush(longint cycle);
      while (hints.size() != 0) begin
        ref_hint_t hint;
        hint = hints.pop_front();
        log_event(hint.id, hint.tag, hint.fired ? HEV_RELEASED : HEV_CANCELLED, hint.done, cycle);
      end
    endfunction

    // Entries held in reserve for a hint: one until its outcome is logged
    function int reserved(hint_tag_t tag);
      int index;
      index = find(tag);
      return (index >= 0 && !hints[index].done) ? 1 : 0;
    endfunction

    // Outcomes at T, then at most one fire, then retirement at T + D
    function void step(time_t now, longint lead[REF_RANKS], longint lead_max, rank_mask_t on,
                       longint cycle);
      int first;
      foreach (hints[i]) begin
        if (hints[i].fired && !hints[i].done && tdiff(hints[i].ts, now) <= 0) begin
          bit acted;
          acted = 1'b1;
          for (int r = 0; r < hints[i].need; r++) begin
            acted = acted && on[r];
          end
          hints[i].done = 1'b1;
          if (acted) begin
            acted_count++;
          end else begin
            late_at_t++;
          end
          log_event(hints[i].id, hints[i].tag, acted ? HEV_ACTED : HEV_ACTED_LATE, 1'b0, cycle);
        end
      end

      // A queued hint is judged on the time sample in which it became due
      first = -1;
      foreach (hints[i]) begin
        if (!hints[i].fired) begin
          if (tdiff(hints[i].ts, now) > lead_max) begin
            hints[i].due = 1'b0;
          end else if (!hints[i].due) begin
            hints[i].due = 1'b1;
            for (int r = 0; r < REF_RANKS; r++) begin
              hints[i].due_short[r] = tdiff(hints[i].ts, now) < lead[r];
            end
          end
          if (first < 0) begin
            first = i;
          end
        end
      end
      if (first >= 0 && hints[first].due) begin
        bit late;
        bit behind;
        late   = 1'b0;
        behind = 1'b0;
        for (int r = 0; r < hints[first].need; r++) begin
          if (!on[r] && hints[first].due_short[r]) begin
            late = 1'b1;
          end
        end
        foreach (hints[j]) begin
          if (hints[j].fired && tdiff(hints[j].ts, hints[first].ts) > 0) begin
            behind = 1'b1;
          end
        end
        late_rank += late;
        late_order += behind && !late;
        late               = late || behind;
        hints[first].fired = 1'b1;
        busy_cycle         = cycle;
        if (late) begin
          hints[first].done = 1'b1;
          log_event(hints[first].id, hints[first].tag, HEV_ACTED_LATE, 1'b0, cycle);
        end
      end

      for (int i = hints.size() - 1; i >= 0; i--) begin
        if (hints[i].fired && hints[i].done && tdiff(hints[i].fin, now) <= 0) begin
          hints.delete(i);
          busy_cycle = cycle;
        end
      end
    endfunction

    function rank_mask_t hold(time_t now);
      rank_mask_t mask;
      mask = '0;
      foreach (hints[i]) begin
        if (hints[i].fired && tdiff(hints[i].fin, now) > 0) begin
          mask |= need_mask(hints[i].need);
        end
      end
      return mask;
    endfunction

    function rank_mask_t prearm(time_t now, longint lead[REF_RANKS]);
      rank_mask_t mask;
      mask = '0;
      foreach (hints[i]) begin
        if (hints[i].fired && tdiff(hints[i].fin, now) > 0) begin
          for (int r = 0; r < hints[i].need; r++) begin
            if (tdiff(hints[i].ts, now) <= lead[r]) begin
              mask[r] = 1'b1;
            end
          end
        end
      end
      return mask;
    endfunction

    function bit is_fired(hint_tag_t tag);
      int index;
      index = find(tag);
      return index >= 0 && hints[index].fired;
    endfunction
  endclass

endpackage
