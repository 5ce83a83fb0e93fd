// Ring engine model and the checker that compares one engine with it
package tb_ring_pkg;

  import lrs_pkg::*;
  import lrs_ring_pkg::*;

  `include "lrs_ring_engine_model.svh"

  localparam int NumChannels = 6 + NumRingCnt;
  localparam int ChanFlush = 0;
  localparam int ChanWindow = 1;
  localparam int ChanIrq = 3;
  localparam int ChanCount = 6;
  localparam int History = 128;
  localparam int MaxMessages = 30;
  localparam int RxDecideCycles = 2;

  typedef struct {
    ring_model_frame_t f;
    int                idle_wait;
    bit                done;
  } expected_frame_t;

  typedef struct {
    longint due;
    int     slack;
    bit     required;
    bit     hit;
    bit     timed;
  } expected_pulse_t;

  typedef struct {
    ring_model_status_t status;
    bit                 enabled;
    bit                 holding;
    bit                 fresh;     // enabled in this cycle or the one before
    bit                 manager;
    port_state_e        ports[2];
    bit                 waiting[2];
    bit                 wait_unsure[2];
  } model_view_t;

  typedef struct {
    ring_status_t status;
    port_state_e  ports[2];
    logic [1:0]   up;
    logic [1:0]   waiting;
    ring_seq_t    topo_out;
  } dut_view_t;

  function automatic string req_str(ring_tx_req_t r);
    return $sformatf(
        "%s flags %02h seq %0d topo %0d close %0d port %0d mask %b%s",
        r.kind.name(),
        r.flags,
        r.seq,
        r.topo_seq,
        r.close_seq,
        r.port,
        r.mask,
        r.urgent ? " urgent" : ""
    );
  endfunction

  localparam string CounterNames[NumRingCnt] = '{
      "test sent",
      "test returned",
      "test lost",
      "test late",
      "opened",
      "closed",
      "topology sent",
      "topology received",
      "link-down sent",
      "link-down received",
      "link-up sent",
      "link-up received",
      "stale report",
      "other manager",
      "window drop",
      "loss state"
  };

  function automatic string channel_name(int c);
    if (c == ChanFlush) return "flush";
    if (c < ChanIrq) return $sformatf("window %0d", c - ChanWindow);
    if (c < ChanCount) return $sformatf("irq %0d", c - ChanIrq);
    return $sformatf("counter %0d (%s)", c - ChanCount, CounterNames[c-ChanCount]);
  endfunction

  // Times are in core cycles. The engine may act up to `early` cycles before the model and up to
  // `late` cycles after it. Timers count microsecond ticks and may end one tick apart from the
  // model's, and the engine may add pipeline cycles, so the testbench sets both from the tick
  // period. A frame request may also wait while the generator is busy, which is not counted
  // against `late`.
  class ring_engine_checker;

    string name;
    lrs_ring_engine_model model;
    int early, late, spread;
    int errors, checks, messages;
    longint now;

    expected_frame_t frames[$];
    bit request_open;
    longint request_rise;
    ring_tx_req_t request;
    int request_match;  // index in frames, -1 while unmatched
    bit request_given_up;
    bit topo_presented;
    int requests_accepted;

    expected_pulse_t expected[NumChannels][$];
    longint seen[NumChannels][$];
    bit seen_free[NumChannels][$];  // a pulse that may come unexpected
    int pulse_counts[NumChannels];

    model_view_t model_views[History];
    dut_view_t dut_views[History];
    longint views;
    bit compare_status;
    bit trace;
    bit active = 1;
    longint disabled_at = -1;  // first cycle in which the engine sees the enable clear
    lrs_ring_window_model windows;  // drop windows fed with the model's open requests, if set
    logic [1:0] busy, busy_before;  // a frame arriving on the port, this cycle and the one before

    function new(string name, int early, int late);
      this.name = name;
      this.early = early;
      this.late = late;
      spread = 6;
      model = new(name);
      busy = '0;
      busy_before = '0;
      request_match = -1;
      compare_status = 1;
    endfunction

    function void fail(string text);
      errors++;
      if (messages < MaxMessages) $error("%s: cycle %0d: %s", name, now, text);
      else if (messages == MaxMessages) $error("%s: further messages suppressed", name);
      messages++;
    endfunction

    function void pass();
      checks++;
    endfunction

    // -------------------------------------------------------------------------------------
    // Inputs, in the order the engine sees them within one cycle
    // -------------------------------------------------------------------------------------

    function void on_config(ring_cfg_t cfg, longint at);
      bit was;
      now = at;
      was = model.enabled;
      model.configure(cfg, at);
      if (was && !model.enabled) begin
        disabled_at = at;
        resolve_pulses();

        // Frames not yet taken are dropped uncounted.
        foreach (frames[i]) frames[i].f.required = 0;

        // Counts, flushes and causes decided before the disable still come. A window is closed
        // by the disable, a repeat that waits for the generator is dropped, and a timer that ends
        // just before the disable in the model may end a tick later in the engine.
        foreach (expected[c, i]) begin
          if (expected[c][i].slack == model.OpenSlack) begin
            expected[c][i].slack = 0;
            expected[c][i].required = 0;
          end
          if (c >= ChanWindow && c < ChanIrq) expected[c][i].required = 0;
          if (expected[c][i].timed && expected[c][i].due + late >= at)
            expected[c][i].required = 0;
          // The engine decides a received frame a cycle or two after it arrives, so a frame that
          // arrives just before the disable may leave no trace.
          if (expected[c][i].due + RxDecideCycles >= at) expected[c][i].required = 0;
        end

        // An engine timer may also end a tick before the model's, so a pulse seen just before
        // the disable may have no counterpart.
        foreach (seen[c, i]) if (seen[c][i] + early >= at) seen_free[c][i] = 1;
      end
    endfunction

    // A core reset stops the engine as a disable would, and clears the enable.
    function void on_reset(longint at);
      ring_cfg_t c;
      now = at;
      if (model.want) begin
        c = model.cfg;
        c.enable = 1'b0;
        on_config(c, at);
      end
      model.core_reset(at);
    endfunction

    function void on_link(logic [1:0] up, longint at);
      now = at;
      if (up != model.up) model.link(up, at);
      if (model.enabled && !model.cfg.manager) drop_stranded_reports();
    endfunction

    // Once none of a report's ports is up, the copy offered to the generator may still be taken
    // and counted, and the copies behind it are dropped. Which copy is offered is not visible, so
    // the first waiting copy of each report becomes optional and the rest must not be sent.
    function void drop_stranded_reports();
      bit seen[longint];
      foreach (frames[i]) begin
        longint key;
        if (frames[i].done || !frames[i].f.required) continue;
        if (!(frames[i].f.req.kind inside {RING_LINK_DOWN, RING_LINK_UP})) continue;
        if ((frames[i].f.may_mask & model.up) != 0) continue;
        key = model.limit_key(frames[i].f.req);
        if (seen.exists(key)) begin
          frames[i].done = 1;
        end else begin
          seen[key] = 1;
          frames[i].f.required = 0;
        end
      end
    endfunction

    function void on_busy(logic [1:0] arriving);
      busy_before = busy;
      busy = arriving;
    endfunction

    // A report with flag bit 3 waits while a frame arrives on its port, and it may be withdrawn
    // or changed once a frame arrives there or the port comes up.
    function bit flagged(ring_tx_req_t r);
      return r.kind == RING_LINK_DOWN && r.flags[FlagUnknown];
    endfunction

    function bit gated(ring_tx_req_t r);
      int p;
      p = int'(r.port) & 1;
      return flagged(r) && (busy[p] || busy_before[p] || model.up[p]);
    endfunction

    function void on_rx(int port, ring_fields_t fields, logic [31:0] tstamp, longint at);
      now = at;
      model.receive(port, fields, tstamp, at);
    endfunction

    function void on_continuity(logic [1:0] valid, ring_seq_t seq[2], longint at);
      now = at;
      for (int p = 0; p < 2; p++) if (valid[p]) model.continuity(p, seq[p], at);
    endfunction

    function void on_tick(longint at);
      now = at;
      model.tick(at);
    endfunction

    function void end_inputs(longint at);
      expected_frame_t e;
      now = at;
      model.cycle_end(at);
      if (!active) begin
        model.frames.delete();
        model.pulses.delete();
        model.cancels.delete();
        model.slack_updates.delete();
        model.reseqs.delete();
        return;
      end
      while (model.frames.size() > 0) begin
        e.f = model.frames.pop_front();
        if (trace)
          $display(
              "%s %0d: model %s frame %s",
              name,
              now,
              e.f.required ? "expects" : "allows",
              req_str(
                  e.f.req
              )
          );
        e.idle_wait = 0;
        e.done = 0;
        frames.push_back(e);
      end
      while (model.pulses.size() > 0) begin
        ring_model_pulse_t p;
        expected_pulse_t x;
        int c;
        p = model.pulses.pop_front();
        case (p.kind)
          RING_PULSE_FLUSH: c = ChanFlush;
          RING_PULSE_WINDOW: begin
            c = ChanWindow + p.index;
            if (windows != null) windows.open(p.index, p.due);
          end
          RING_PULSE_IRQ: c = ChanIrq + p.index;
          default: c = ChanCount + p.index;
        endcase
        x.due = p.due;
        x.slack = p.slack;
        x.required = p.required;
        x.hit = 0;
        x.timed = p.timed;
        expected[c].push_back(x);
      end
      while (model.slack_updates.size() > 0) begin
        ring_model_pulse_t u;
        int c;
        u = model.slack_updates.pop_front();
        c = (u.kind == RING_PULSE_FLUSH) ? ChanFlush : ChanWindow + u.index;
        for (int i = 0; i < expected[c].size(); i++) begin
          if (expected[c][i].due == u.due && expected[c][i].slack == model.OpenSlack) begin
            expected[c][i].slack = u.slack;
            expected[c][i].required &= u.required;
          end
        end
      end
      while (model.cancels.size() > 0) begin
        ring_model_cancel_t k;
        k = model.cancels.pop_front();
        foreach (frames[i]) begin
          if (!frames[i].done && frames[i].f.req.kind == k.kind &&
              (k.port < 0 || int'(frames[i].f.req.port) == k.port) &&
              (k.seq < 0 || int'(frames[i].f.req.seq) == k.seq) &&
              (k.due_before < 0 || frames[i].f.due < k.due_before))
            frames[i].f.required = 0;
        end
      end
    endfunction

    // -------------------------------------------------------------------------------------
    // Frame requests
    // -------------------------------------------------------------------------------------

    function bit fits(ring_model_frame_t e, ring_tx_req_t r);
      if (r.kind != e.req.kind || r.seq != e.req.seq || r.port != e.req.port) return 0;
      if (r.urgent != e.req.urgent) return 0;
      // Test frames and changes carry the closing round of the moment they are offered.
      if (r.close_seq != e.req.close_seq &&
          !(r.kind inside {RING_TEST, RING_TOPO} && r.close_seq == model.last_close))
        return 0;
      // A test frame carries the ring state and sequence of the moment it is offered, which may
      // differ from those of its round's start. The locate flag follows the state of either.
      if ((r.flags != e.req.flags || r.topo_seq != e.req.topo_seq) &&
          !(r.kind == RING_TEST && r.topo_seq == model.status.topo_seq &&
            r.flags[7:3] == e.req.flags[7:3] && r.flags[FlagUrgent] == e.req.flags[FlagUrgent] &&
            r.flags[FlagOpen] == (model.status.state != RING_CLOSED) &&
            (r.flags[FlagLocate] == e.req.flags[FlagLocate] ||
             r.flags[FlagLocate] == model.locate_for(model.status.state))))
        return 0;
      // a port that went down or came up after the decision may go either way
      if ((r.mask & e.need_mask & model.up) != (e.need_mask & model.up)) return 0;
      if ((r.mask & ~e.may_mask) != 0) return 0;
      if (r.notify != e.req.notify) return 0;
      return 1;
    endfunction

    function bit same_fields(ring_tx_req_t a, ring_tx_req_t b);
      return a.kind == b.kind && a.flags == b.flags && a.seq == b.seq &&
          a.topo_seq == b.topo_seq && a.port == b.port && a.close_seq == b.close_seq;
    endfunction

    // Waiting copies of a report take new sequences and flags, except the one offered in this
    // cycle. The engine offers the copy ahead of the others, so the earliest one is kept when it is
    // offered.
    function void apply_reseq(ring_model_reseq_t r, logic valid, ring_tx_req_t req);
      bit keep;
      keep = valid && same_fields(req, r.from);
      foreach (frames[i]) begin
        if (frames[i].done || !same_fields(frames[i].f.req, r.from)) continue;
        if (keep) begin
          keep = 0;
          continue;
        end
        if (trace)
          $display("%s %0d: model takes new sequences for %s", name, now, req_str(frames[i].f.req));
        frames[i].f.req.flags = r.to.flags;
        frames[i].f.req.seq = r.to.seq;
        frames[i].f.req.topo_seq = r.to.topo_seq;
      end
    endfunction

    // Called every cycle with the request interface. Returns 1 once the generator may take it.
    function bit tx_cycle(logic valid, logic ready, ring_tx_req_t req, longint at);
      now = at;
      topo_presented = valid && req.kind == RING_TOPO;
      if (!active) return valid && !ready;
      while (model.reseqs.size() > 0) apply_reseq(model.reseqs.pop_front(), valid, req);
      foreach (frames[i]) begin
        if (frames[i].done) continue;
        // An optional copy is not kept waiting, or one left over would match a later equal one.
        if (frames[i].f.required && gated(frames[i].f.req)) begin
          frames[i].f.due = now;
          frames[i].idle_wait = 0;
        end else if (frames[i].f.due <= now && !valid) begin
          frames[i].idle_wait++;
        end
      end

      if (valid && request_open && req != request && !gated(request)) begin
        fail($sformatf("request changed while waiting: %s to %s", req_str(request), req_str(req)));
      end
      if (!valid && request_open && model.enabled && !gated(request)) begin
        fail($sformatf("request withdrawn before it was taken: %s", req_str(request)));
      end
      if (valid && request_open && req != request) begin
        request_open = 0;
        request_match = -1;
        request_given_up = 0;
      end
      if (!valid) begin
        request_open = 0;
        request_match = -1;
        request_given_up = 0;
        return 0;
      end

      // A generator takes whatever is offered, so a disabled engine must not offer at all.
      if (!model.enabled) begin
        if (ready)
          fail($sformatf(
               "request %s taken while the engine is disabled or held", req_str(req)));
        request_open = 0;
        request_match = -1;
        request_given_up = 0;
        return 1;
      end

      if (!request_open) begin
        request_open = 1;
        request_rise = now;
        request = req;
        request_match = -1;
        request_given_up = 0;
      end

      if (request_match < 0 && !request_given_up) begin
        int best;
        best = -1;
        foreach (frames[i]) begin
          if (frames[i].done || frames[i].f.due > now + early) continue;
          if (frames[i].idle_wait > late + frames[i].f.slack) continue;
          if (!fits(frames[i].f, req)) continue;
          if (best < 0 || frames[i].f.due < frames[best].f.due) best = i;
        end
        if (best >= 0) begin
          request_match = best;
          pass();
          foreach (frames[i]) begin
            if (!frames[i].done && frames[i].f.required && frames[i].f.rank < frames[best].f.rank &&
                frames[i].f.due + late < request_rise)
              fail($sformatf(
                   "request %s before %s, which was due at %0d",
                   req_str(
                       req
                   ),
                   req_str(
                       frames[i].f.req
                   ),
                   frames[i].f.due
                   ));
          end
        end else if (now - request_rise > early + late) begin
          fail($sformatf("unexpected request %s", req_str(req)));
          request_given_up = 1;
        end
      end

      if (ready) begin
        if (request_match >= 0) frames[request_match].done = 1;
        model.accepted(req, now);
        requests_accepted++;
        request_open = 0;
        request_match = -1;
        request_given_up = 0;
        return 0;
      end
      return request_match >= 0 || request_given_up;
    endfunction

    // -------------------------------------------------------------------------------------
    // Pulses
    // -------------------------------------------------------------------------------------

    function void note(int c);
      seen[c].push_back(now);
      seen_free[c].push_back(0);
    endfunction

    function void observe(logic flush, logic [1:0] window, ring_irq_t irq, ring_events_t events,
                          longint at);
      now = at;
      if (!active) return;
      if (flush) begin
        seen[ChanFlush].push_back(now);
        seen_free[ChanFlush].push_back(0);
      end
      // The engine may refresh the windows while its topology change waits for the generator, so
      // such a pulse need not be expected.
      for (int p = 0; p < 2; p++) begin
        if (window[p]) begin
          seen[ChanWindow+p].push_back(now);
          seen_free[ChanWindow+p].push_back(topo_presented);
        end
      end
      if (irq.state_change) note(ChanIrq + RingIrqState);
      if (irq.test_loss) note(ChanIrq + RingIrqLoss);
      if (irq.other_manager) note(ChanIrq + RingIrqOther);
      for (int k = 0; k < NumRingCnt; k++) if (events[k]) note(ChanCount + k);
    endfunction

    // Flushes, windows and interrupt causes may merge when two are due together. Counter
    // pulses are matched one to one.
    function void resolve_pulses();
      for (int c = 0; c < NumChannels; c++) begin
        bit counted;
        int slack;
        counted = (c >= ChanCount);
        slack   = counted ? spread : 0;
        while (seen[c].size() > 0 && seen[c][0] + early <= now) begin
          longint s;
          int hit;
          bit free;
          s = seen[c].pop_front();
          free = seen_free[c].pop_front();
          pulse_counts[c]++;
          hit = -1;
          for (int i = 0; i < expected[c].size(); i++) begin
            if (expected[c][i].due < s - late - slack - expected[c][i].slack ||
                expected[c][i].due > s + early)
              continue;
            if (counted && expected[c][i].hit) continue;
            hit = i;
            expected[c][i].hit = 1;
            if (counted) break;
          end
          if (hit < 0 && !free) fail($sformatf("unexpected %s pulse at %0d", channel_name(c), s));
          else if (hit >= 0) pass();
        end
        for (int i = expected[c].size() - 1; i >= 0; i--) begin
          if (expected[c][i].due + late + slack + expected[c][i].slack + early < now) begin
            if (expected[c][i].required && !expected[c][i].hit)
              fail($sformatf("missing %s pulse due at %0d", channel_name(c), expected[c][i].due));
            expected[c].delete(i);
          end
        end
      end

      while (frames.size() > 0 && (frames[0].done || (frames[0].f.due + early < now &&
             frames[0].idle_wait > late + frames[0].f.slack)) && request_match != 0) begin
        expected_frame_t e;
        e = frames.pop_front();
        if (request_match > 0) request_match--;
        if (!e.done && e.f.required)
          fail($sformatf("frame %s due at %0d was not requested", req_str(e.f.req), e.f.due));
      end
    endfunction

    // -------------------------------------------------------------------------------------
    // Status and port states
    // -------------------------------------------------------------------------------------

    function void record(ring_status_t status, port_state_e [1:0] state, logic [1:0] up,
                         logic [1:0] waiting, ring_seq_t topo_out);
      model_view_t m;
      dut_view_t d;
      int slot;
      m.status = model.view();
      m.enabled = model.enabled;
      m.holding = model.holding;
      m.fresh = model.enabled && (views < 2 || !model_views[int'((views - 1) % History)].enabled ||
                                  !model_views[int'((views - 2) % History)].enabled);
      m.manager = model.cfg.manager;
      for (int p = 0; p < 2; p++) begin
        m.ports[p] = model.port_state(p);
        m.waiting[p] = model.wait_on[p];
        m.wait_unsure[p] = model.wait_open_question(p);
      end
      d.status = status;
      d.up = up;
      d.waiting = waiting;
      d.topo_out = topo_out;
      for (int p = 0; p < 2; p++) d.ports[p] = state[p];
      slot = int'(views % History);
      model_views[slot] = m;
      dut_views[slot] = d;
      views++;
    endfunction

    localparam int NumFields = 21;

    // Returns 1 when the field is to be compared, and sets same when the engine agrees.
    function bit field_check(dut_view_t d, model_view_t m, int f, output bit same);
      same = 0;
      // A disabled engine shows the reset values, and its port states are not used. A held
      // manager blocks its ports.
      if (!m.enabled && !m.holding && f >= 16 && f < 18) return 0;
      case (f)
        // The engine starts closed, so it may show closed for a cycle before a port that is down
        // at the enable opens the ring.
        0:  same = d.status.state == m.status.state || (m.fresh && d.status.state == RING_CLOSED);
        1:  same = d.status.other_manager == m.status.other_manager;
        2:  same = d.status.one_way == m.status.one_way;
        3:  same = d.status.held == m.status.held;
        4:  same = d.status.test_seq == m.status.test_seq;
        5:  same = d.status.topo_seq == m.status.topo_seq;
        6:  same = int'(d.status.miss_shared) == m.status.miss_shared;
        7:  same = int'(d.status.miss_dir[0]) == m.status.miss_dir[0];
        8:  same = int'(d.status.miss_dir[1]) == m.status.miss_dir[1];
        9:  same = d.status.rtt_last[0] == m.status.rtt_last[0];
        10: same = d.status.rtt_last[1] == m.status.rtt_last[1];
        11: same = d.status.rtt_min[0] == m.status.rtt_min[0];
        12: same = d.status.rtt_min[1] == m.status.rtt_min[1];
        13: same = d.status.rtt_max[0] == m.status.rtt_max[0];
        14: same = d.status.rtt_max[1] == m.status.rtt_max[1];
        15: same = d.status.hold == m.status.hold;
        16, 17: begin
          int p;
          p = f - 16;
          if (m.ports[p] == PORT_DISABLED || !d.up[p]) return 0;
          same = d.ports[p] == m.ports[p];
        end
        // A disabled engine waits for nothing. A held manager shows sequence 0, and a disabled
        // engine's shown sequence is not used.
        18, 19: begin
          if (m.wait_unsure[f-18]) return 0;
          same = d.waiting[f-18] == m.waiting[f-18];
        end
        default: begin
          if (!m.enabled && !m.holding) return 0;
          same = d.topo_out == (m.holding ? '0 : m.status.topo_seq);
        end
      endcase
      return 1;
    endfunction

    function string field_text(dut_view_t d, model_view_t m, int f);
      case (f)
        0:
        return $sformatf(
            "state: engine %s, model %s", d.status.state.name(), m.status.state.name()
        );
        1:
        return $sformatf(
            "other manager: engine %0d, model %0d", d.status.other_manager, m.status.other_manager
        );
        2: return $sformatf("one-way: engine %0d, model %0d", d.status.one_way, m.status.one_way);
        3: return $sformatf("held: engine %b, model %b", d.status.held, m.status.held);
        4:
        return $sformatf(
            "test sequence: engine %0d, model %0d", d.status.test_seq, m.status.test_seq
        );
        5:
        return $sformatf(
            "topology sequence: engine %0d, model %0d", d.status.topo_seq, m.status.topo_seq
        );
        6:
        return $sformatf(
            "shared miss: engine %0d, model %0d", d.status.miss_shared, m.status.miss_shared
        );
        7, 8:
        return $sformatf(
            "miss of direction %0d: engine %0d, model %0d",
            f - 7,
            d.status.miss_dir[f-7],
            m.status.miss_dir[f-7]
        );
        9, 10:
        return $sformatf(
            "last round trip %0d: engine %0d, model %0d",
            f - 9,
            d.status.rtt_last[f-9],
            m.status.rtt_last[f-9]
        );
        11, 12:
        return $sformatf(
            "minimum round trip %0d: engine %0d, model %0d",
            f - 11,
            d.status.rtt_min[f-11],
            m.status.rtt_min[f-11]
        );
        13, 14:
        return $sformatf(
            "maximum round trip %0d: engine %0d, model %0d",
            f - 13,
            d.status.rtt_max[f-13],
            m.status.rtt_max[f-13]
        );
        15: return $sformatf("restart hold: engine %0d, model %0d", d.status.hold, m.status.hold);
        16, 17:
        return $sformatf(
            "port %0d state: engine %s, model %s",
            f - 16,
            d.ports[f-16].name(),
            m.ports[f-16].name()
        );
        18, 19:
        return $sformatf(
            "window wait of port %0d: engine %0d, model %0d", f - 18, d.waiting[f-18],
            m.waiting[f-18]);
        default:
        return $sformatf(
            "shown topology sequence: engine %0d, model %0d", d.topo_out,
            m.holding ? 0 : m.status.topo_seq);
      endcase
    endfunction

    // The engine's view at now - early must equal the model's somewhere from now - early - late
    // to now. Most cycles agree at once and skip the search.
    function void compare_views();
      longint at;
      dut_view_t d;
      model_view_t m;
      bit same;
      if (!compare_status || views < early + late + 2) return;
      at = views - 1 - early;
      d  = dut_views[int'(at%History)];
      m  = model_views[int'(at%History)];
      for (int f = 0; f < NumFields; f++) begin
        bit found, cared;
        if (!field_check(d, m, f, same)) continue;
        if (same) continue;
        found = 0;
        cared = 1;
        for (longint t = at - late; t < views && !found; t++) begin
          model_view_t w;
          w = model_views[int'(t%History)];
          if (!field_check(d, w, f, same)) cared = 0;
          else if (same) found = 1;
        end
        if (!found && cared) fail(field_text(d, m, f));
      end
      pass();
    endfunction

    function void end_cycle();
      if (!active) return;
      resolve_pulses();
      compare_views();
    endfunction

    // Stop comparing, for stimulus whose timing the model cannot follow to the tick. What was
    // already overdue is still checked, and what falls due later is let go.
    function void suspend(longint at);
      now = at;
      resolve_pulses();
      foreach (frames[i]) frames[i].f.required = 0;
      foreach (expected[c, i]) expected[c][i].required = 0;
      active = 0;
    endfunction

    // Everything owed must have arrived by the end of a test.
    function void drain(longint at);
      if (!active) return;
      now = at + early + late + spread + 1;
      resolve_pulses();
      foreach (frames[i]) begin
        if (!frames[i].done && frames[i].f.required)
          fail($sformatf(
               "frame %s due at %0d was not requested", req_str(frames[i].f.req), frames[i].f.due));
      end
      frames.delete();
      for (int c = 0; c < NumChannels; c++) begin
        for (int i = 0; i < expected[c].size(); i++) begin
          if (expected[c][i].required && !expected[c][i].hit)
            fail($sformatf("missing %s pulse due at %0d", channel_name(c), expected[c][i].due));
        end
        expected[c].delete();
      end
    endfunction

    function int count_of(ring_cnt_e k);
      return pulse_counts[ChanCount+int'(k)] + seen[ChanCount+int'(k)].size();
    endfunction

  endclass

endpackage
