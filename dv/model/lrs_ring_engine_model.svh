// Transaction-level model of one ring engine, manager or client

// what the engine is expected to do, stamped with the cycle of the call that caused it
typedef enum int {
  RING_PULSE_FLUSH,
  RING_PULSE_WINDOW,
  RING_PULSE_IRQ,
  RING_PULSE_COUNT
} ring_pulse_e;

localparam int RingIrqState = 0;
localparam int RingIrqLoss = 1;
localparam int RingIrqOther = 2;

typedef struct {
  ring_pulse_e kind;
  int          index;     // port, interrupt cause or counter
  longint      due;
  int          slack;     // extra lateness allowed, see repeats
  bit          required;  // an optional pulse may be missing
  bit          timed;     // decided by a timer, which may end a tick apart from the engine's
} ring_model_pulse_t;

// A request matches when every field agrees and its mask holds every port of need_mask and none
// outside may_mask. Ports that are down may be left out, because the generator skips them.
typedef struct {
  ring_tx_req_t req;
  logic [1:0]   need_mask;
  logic [1:0]   may_mask;
  longint       due;
  int           slack;
  bit           required;
  int           rank;       // sending order when several are due, lowest first
} ring_model_frame_t;

// frames of this kind, port byte and sequence (any when -1) not yet sent that the engine may drop
typedef struct {
  ring_type_e kind;
  int         port;
  int         seq;
  longint     due_before; // only copies due before this cycle, or all when -1
} ring_model_cancel_t;

// waiting copies of a report that go out with new sequences, all but the one offered
typedef struct {
  ring_tx_req_t from;
  ring_tx_req_t to;
} ring_model_reseq_t;

typedef struct {
  ring_state_e state;
  bit          hold;
  bit          other_manager;
  bit          one_way;
  logic [1:0]  held;
  ring_seq_t   test_seq;
  ring_seq_t   topo_seq;
  int          miss_shared;
  int          miss_dir[2];
  logic [31:0] rtt_last[2];
  logic [31:0] rtt_min[2];
  logic [31:0] rtt_max[2];
} ring_model_status_t;

class lrs_ring_engine_model;

  string name;
  ring_cfg_t cfg;
  bit enabled;
  logic [1:0] up;
  longint now;
  int ticks;

  // restart hold
  localparam int QuietMax = 65_535;
  bit want;  // the enable as written
  bit holding;  // a manager enabled and waiting for the hold
  int quiet;  // ticks since the last disable or core reset
  bit reached;  // the compare of the cycle before found quiet at least the hold
  bit fell;  // the enable fell, or a core reset, in this cycle, which makes no compare

  // expected outputs, taken by the testbench as they appear
  ring_model_frame_t frames[$];
  ring_model_pulse_t pulses[$];
  ring_model_cancel_t cancels[$];
  ring_model_pulse_t slack_updates[$];
  ring_model_reseq_t reseqs[$];

  // copies requested and not yet taken by the generator, by report (see limit_key)
  int waiting[longint];
  logic [1:0] waiting_mask[longint];
  localparam int MaxCopies = 4;
  bit in_tick;

  // A stop that meets a repeat timer within this many ticks may go either way, because the
  // engine's timers may end one tick away from ours and its pipeline adds a cycle or two. A copy
  // that has not been sent yet may be dropped by a stop.
  int race_ticks = 2;

  // Repeats fall due every S us from the previous copy's due time. The pulses of a repeat stay
  // open (OpenSlack) until the copy is sent, because the engine may flush at either time.
  localparam int OpenSlack = 1_000_000_000;
  int slack;
  bit soft_send;  // the next frame may be left out
  bit topo_repeat;

  // shared state
  ring_model_status_t status;

  // manager
  int primary, secondary;
  bit round_active, round_urgent, round_linkup, round_lost_any;
  bit round_sent[2], round_back[2];
  int round_start, round_end, next_round;
  ring_seq_t round_seq;
  int last_urgent;
  bit urgent_seen;
  bit urgent_wanted;  // a return or a link-up report asks for the next urgent round
  bit linkup_wanted;
  bit returned[2];
  int returned_at[2];  // tick of the return
  bit round_after_open;  // the round started while the ring was open
  bit round_asked;  // a return or a link-up report asked for this urgent round
  bit round_locate;
  bit round_indicated;  // a current report naming this round or a later one has arrived
  bit locate_seen;  // a round with the locate flag has started since the enable
  ring_seq_t first_locate;
  bit restart;  // no round has returned both ways since the enable
  ring_seq_t last_close, closing_seq;
  int rounds_since_close;
  longint ends[$];  // ends that reported a failure in the loss state
  int other_clear;
  bit loss_armed;
  bit topo_pending;
  int topo_left, topo_next;
  longint topo_due;
  bit topo_open;  // a copy whose send sets the slack is waiting
  ring_tx_req_t topo_req;
  bit close_step;  // closing finishes in the next cycle
  longint close_step_at;
  bit at_enable;

  // client
  localparam int HeldRoundsMax = 16_384;
  ring_seq_t noted_test[2], noted_topo[2];
  int held_rounds[2];  // test rounds seen since the port's sequences were noted
  bit test_seen;  // a test frame from another station has arrived since the enable
  int up_next[2];
  bit down_active[2];
  bit down_soft[2];  // stopped by a test frame acting as a change, later sends optional
  int down_left[2], down_next[2];
  ring_seq_t down_test[2], down_topo[2];
  logic [7:0] down_flags[2];  // sequences unknown for reports written before the first test frame

  // neighbour-shown sequences and window waits, per ring port
  bit nbr_known[2];
  ring_seq_t nbr_seq[2];
  bit wait_on[2];
  ring_seq_t wait_seq[2];
  // The engine may start a wait at either of two moments, or may not start it at all where the
  // rules leave it open, so the wait is not compared until the neighbour shows unsure_seq.
  bit wait_unsure[2];
  ring_seq_t unsure_seq[2];
  bit repeat_wait;  // a repeat's wait starts when its timer ends or when it is taken
  bit returning[2];  // a manager port that came back and has not forwarded since
  // A continuity frame and another showing frame on one port in one cycle may be taken in either
  // order, and the engine starts a wait a cycle or two after the frame that causes it, so a frame
  // shown in between may or may not count. The model takes the continuity frame last and the
  // wait at once, and leaves the wait uncompared until the port's next showing frame.
  longint shown_at[2];
  longint wait_started_at[2];
  bit order_unsure[2];
  localparam int WaitRace = 4;
  // A wait for a sequence already shown may still show for a cycle or two while the engine
  // compares.
  longint settle_until[2];
  localparam int WaitSettle = 2;

  function new(string name = "ring engine model");
    this.name = name;
    cfg = '0;
    enabled = 0;
    up = '0;
    want = 0;
    holding = 0;
    quiet = 0;
    reached = 0;
    fell = 0;
    reset_state();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Output helpers
  // ---------------------------------------------------------------------------------------

  function void pulse(ring_pulse_e kind, int index, bit required = 1, int delay = 0);
    ring_model_pulse_t p;
    p.kind = kind;
    p.index = index;
    p.due = now + delay;
    p.slack = slack;
    p.required = required;
    p.timed = in_tick;
    pulses.push_back(p);
  endfunction

  function void count(ring_cnt_e counter, bit required = 1);
    pulse(RING_PULSE_COUNT, int'(counter), required);
  endfunction

  function int rank_of(ring_type_e kind);
    case (kind)
      RING_LINK_DOWN: return 0;
      RING_TOPO: return 1;
      RING_TEST: return 2;
      default: return 3;
    endcase
  endfunction

  // A frame that falls due with none of its ports up is dropped, not sent later.
  function void send(ring_type_e kind, logic [7:0] flags, ring_seq_t seq, ring_seq_t topo,
                     logic [7:0] port, logic [1:0] ports, bit urgent, ring_seq_t close = '0);
    ring_model_frame_t f;
    f.req = '0;
    f.req.kind = kind;
    f.req.flags = flags;
    f.req.seq = seq;
    f.req.topo_seq = topo;
    f.req.port = port;
    f.req.close_seq = close;
    f.req.mask = ports;
    f.req.urgent = urgent;
    f.req.notify = (kind == RING_TEST || kind == RING_TOPO);
    f.need_mask = ports & up;
    f.may_mask = ports;
    f.due = now;
    f.slack = slack;
    f.required = !soft_send;
    f.rank = rank_of(kind);
    if (f.need_mask == 0) return;

    // A copy due while equal ones wait queues behind them. One beyond four is dropped uncounted.
    if (f.required) begin
      if (!waiting.exists(limit_key(f.req))) waiting[limit_key(f.req)] = 0;
      if (waiting[limit_key(f.req)] >= MaxCopies) return;
      waiting[limit_key(f.req)]++;
      waiting_mask[limit_key(f.req)] = ports;
    end
    frames.push_back(f);
  endfunction

  function longint key_of(ring_tx_req_t r);
    return longint'({r.kind, r.flags, r.seq, r.topo_seq, r.port});
  endfunction

  // The copies of one report share the limit of four even after a restart frame has changed the
  // sequences of those behind the offered one, so reports are counted by kind and port, and
  // topology changes by kind, since a newer change drops the copies of the older one.
  function longint limit_key(ring_tx_req_t r);
    ring_tx_req_t k;
    k = '0;
    k.kind = r.kind;
    if (r.kind == RING_TEST) begin
      k.flags = r.flags;
      k.seq = r.seq;
      k.topo_seq = r.topo_seq;
    end
    if (r.kind != RING_TOPO) k.port = r.port;
    return key_of(k);
  endfunction

  function logic [7:0] sent_counter(ring_type_e kind);
    case (kind)
      RING_TEST: return RCNT_TEST_SENT;
      RING_TOPO: return RCNT_TOPO_SENT;
      RING_LINK_DOWN: return RCNT_DOWN_SENT;
      default: return RCNT_UP_SENT;
    endcase
  endfunction

  // Give the open pulses of the waiting repeat their final slack, or let them go.
  function void close_slack(int final_slack, bit required);
    ring_model_pulse_t u;
    u.due = topo_due;
    u.slack = final_slack;
    u.required = required;
    u.kind = RING_PULSE_FLUSH;
    u.index = 0;
    slack_updates.push_back(u);
    u.kind = RING_PULSE_WINDOW;
    slack_updates.push_back(u);
    u.index = 1;
    slack_updates.push_back(u);
    topo_repeat = 0;
  endfunction

  // a topology change that the manager has decided and the generator has not taken yet
  function bit change_waiting();
    ring_tx_req_t k;
    k = '0;
    k.kind = RING_TOPO;
    return enabled && cfg.manager && waiting.exists(limit_key(k));
  endfunction

  function int waited(longint due);
    return (now > due) ? int'(now - due) : 0;
  endfunction

  // the generator took a request that the testbench matched to one of ours
  function void accepted(ring_tx_req_t req, longint at);
    int p;
    now = at;
    count(ring_cnt_e'(sent_counter(req.kind)));
    begin
      ring_tx_req_t r;
      r = '0;
      r.kind = req.kind;
      r.flags = req.flags;
      r.seq = req.seq;
      r.topo_seq = req.topo_seq;
      r.port = req.port;
      if (waiting.exists(limit_key(r))) begin
        waiting[limit_key(r)]--;
        if (waiting[limit_key(r)] <= 0) waiting.delete(limit_key(r));
      end
    end
    if (!enabled) return;
    p = int'(req.port) & 1;
    case (req.kind)
      RING_TEST:
      if (cfg.manager && round_active && req.seq == round_seq)
        for (int d = 0; d < 2; d++) round_sent[d] = up[d] && req.mask[d];
      RING_TOPO: begin
        if (topo_open && topo_req.flags == req.flags && topo_req.seq == req.seq &&
            topo_req.topo_seq == req.topo_seq) begin
          if (topo_repeat) close_slack(waited(topo_due), 1);
          topo_open = 0;
          if (repeat_wait) begin
            repeat_wait = 0;
            for (int q = 0; q < 2; q++) begin
              wait_unsure[q] = 0;
              start_wait(q, topo_req.seq);
            end
          end
        end
        // an engine may flush again when a copy is sent
        pulse(RING_PULSE_FLUSH, 0, 0);
        pulse(RING_PULSE_WINDOW, 0, 0);
        pulse(RING_PULSE_WINDOW, 1, 0);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Enable, configuration and links
  // ---------------------------------------------------------------------------------------

  function void reset_state();
    status.state = RING_DISABLED;
    status.hold = 0;
    status.other_manager = 0;
    status.one_way = 0;
    status.held = '0;
    status.test_seq = '0;
    status.topo_seq = '0;
    status.miss_shared = 0;
    status.miss_dir = '{0, 0};
    status.rtt_last = '{0, 0};
    status.rtt_min = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};
    status.rtt_max = '{0, 0};
    ticks = 0;
    waiting.delete();
    round_active = 0;
    round_urgent = 0;
    round_linkup = 0;
    round_lost_any = 0;
    round_sent = '{0, 0};
    round_back = '{0, 0};
    round_seq = '0;
    next_round = 1;
    urgent_seen = 0;
    last_urgent = 0;
    urgent_wanted = 0;
    linkup_wanted = 0;
    returned = '{0, 0};
    returned_at = '{0, 0};
    round_after_open = 0;
    round_asked = 0;
    round_locate = 0;
    round_indicated = 0;
    locate_seen = 0;
    first_locate = '0;
    restart = 1;
    last_close = '0;
    closing_seq = '0;
    rounds_since_close = 0;
    ends.delete();
    other_clear = 0;
    loss_armed = 1;
    topo_pending = 0;
    topo_left = 0;
    topo_next = 0;
    topo_due = 0;
    topo_open = 0;
    topo_repeat = 0;
    slack = 0;
    soft_send = 0;
    topo_req = '0;
    close_step = 0;
    at_enable = 0;
    noted_test = '{'0, '0};
    noted_topo = '{'0, '0};
    held_rounds = '{0, 0};
    test_seen = 0;
    up_next = '{0, 0};
    down_active = '{0, 0};
    down_soft = '{0, 0};
    down_left = '{0, 0};
    down_next = '{0, 0};
    down_test = '{'0, '0};
    down_topo = '{'0, '0};
    down_flags = '{'0, '0};
    nbr_known = '{0, 0};
    nbr_seq = '{'0, '0};
    wait_on = '{0, 0};
    wait_seq = '{'0, '0};
    wait_unsure = '{0, 0};
    unsure_seq = '{'0, '0};
    repeat_wait = 0;
    settle_until = '{-1, -1};
    returning = '{0, 0};
    shown_at = '{-1, -1};
    wait_started_at = '{-100, -100};
    order_unsure = '{0, 0};
  endfunction

  // Configuration other than the enable and the hold must only change while disabled. A manager
  // starts in the cycle after a compare finds the quiet count at least the hold. The count is
  // compared at the end of every cycle but one in which the enable falls or the core is in reset,
  // so an enable one cycle after a disable or a core reset waits at least a cycle.
  function void configure(ring_cfg_t new_cfg, longint at);
    bit was;
    now = at;
    was = want;
    want = new_cfg.enable;
    cfg = new_cfg;
    primary = cfg.swap ? 1 : 0;
    secondary = 1 - primary;
    if (want && !was) begin
      if (!cfg.manager || reached) start_engine();
      else holding = 1;
    end else if (!want && was) begin
      quiet = 0;
      fell = 1;
      holding = 0;
      if (enabled) begin
        enabled = 0;
        reset_state();
      end
    end else if (holding && reached) begin
      start_engine();
    end
  endfunction

  function void start_engine();
    holding = 0;
    reset_state();
    enabled = 1;
    status.state = RING_CLOSED;
    // A port counts as up at the enable, so one that is down then fails at once.
    begin
      logic [1:0] actual;
      actual = up;
      up = 2'b11;
      at_enable = 1;
      link(actual, now);
      at_enable = 0;
    end
  endfunction

  // A core reset clears the enable and starts the quiet count again.
  function void core_reset(longint at);
    now = at;
    want = 0;
    holding = 0;
    quiet = 0;
    fell = 1;
    reached = 0;
    if (enabled) begin
      enabled = 0;
      reset_state();
    end
  endfunction

  function void link(logic [1:0] new_up, longint at);
    logic [1:0] old_up;
    now = at;
    old_up = up;
    up = new_up;
    if (!enabled) return;
    if (!cfg.manager) drop_stranded();
    for (int p = 0; p < 2; p++) begin
      if (old_up[p] && !new_up[p]) begin
        wait_on[p] = 0;
        wait_unsure[p] = 0;
        if (cfg.manager) manager_port_down(p);
        else client_port_down(p);
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (!old_up[p] && new_up[p]) begin
        if (cfg.manager) manager_port_up(p);
        else client_port_up(p);
      end
    end
  endfunction

  function void tick(longint at);
    now = at;
    if (quiet < QuietMax) quiet++;
    if (!enabled) return;
    ticks++;
    in_tick = 1;
    if (cfg.manager) manager_tick();
    else client_tick();
    in_tick = 0;
  endfunction

  function void receive(int port, ring_fields_t f, logic [31:0] rx_tstamp, longint at);
    now = at;
    if (!enabled) return;
    // Every test frame and topology change shows a sequence, whatever its origin. Reports never
    // do.
    if (f.kind == RING_TOPO) neighbour(port, f.seq);
    else if (f.kind == RING_TEST) neighbour(port, f.topo_seq);
    if (cfg.manager) manager_receive(port, f, rx_tstamp);
    else client_receive(port, f);
  endfunction

  // a good continuity frame received on the port
  function void continuity(int port, ring_seq_t seq, longint at);
    bit both;
    now = at;
    if (!enabled) return;
    both = (shown_at[port] == now);
    neighbour(port, seq);
    order_unsure[port] |= both;
  endfunction

  function bit wait_open_question(int p);
    return wait_unsure[p] || order_unsure[p] || (!wait_on[p] && now <= settle_until[p]);
  endfunction

  // The value last shown must lie between k and the switch's own sequence.
  function bit shown(int p, ring_seq_t k);
    return nbr_known[p] && !seq_newer(k, nbr_seq[p]) && !seq_newer(nbr_seq[p], status.topo_seq);
  endfunction

  // Every showing frame replaces the value, newer or not. Waits are judged at the end of the cycle,
  // against the value last shown in it.
  function void neighbour(int p, ring_seq_t k);
    nbr_known[p] = 1;
    nbr_seq[p] = k;
    order_unsure[p] = now > wait_started_at[p] && now - wait_started_at[p] <= WaitRace;
    shown_at[p] = now;
  endfunction

  // The switch's own sequence moves too, so the waits are judged again after every step.
  function void end_shown_waits();
    for (int p = 0; p < 2; p++) begin
      if (wait_on[p] && shown(p, wait_seq[p])) wait_on[p] = 0;
      if (wait_unsure[p] && shown(p, unsure_seq[p])) wait_unsure[p] = 0;
    end
  endfunction

  // A port waits for the newest sequence it has been opened for. A Disabled port does not wait.
  function void start_wait(int p, ring_seq_t k);
    if (!up[p]) return;
    wait_started_at[p] = now;
    if (shown(p, k)) settle_until[p] = now + WaitSettle;
    if (wait_on[p] && !seq_newer(k, wait_seq[p])) return;
    wait_on[p]  = 1;
    wait_seq[p] = k;
  endfunction

  function void open_window(int p, ring_seq_t k);
    pulse(RING_PULSE_WINDOW, p);
    start_wait(p, k);
  endfunction

  // a wait that the engine may or may not start
  function void maybe_wait(int p, ring_seq_t k);
    if (!up[p]) return;
    wait_started_at[p] = now;
    if (shown(p, k)) settle_until[p] = now + WaitSettle;
    if (wait_on[p] && !seq_newer(k, wait_seq[p])) return;
    if (!wait_unsure[p] || seq_newer(k, unsure_seq[p])) unsure_seq[p] = k;
    wait_unsure[p] = 1;
  endfunction

  function void end_waits();
    wait_on = '{0, 0};
    wait_unsure = '{0, 0};
    repeat_wait = 0;
  endfunction

  // Called every cycle after the other calls, for steps that finish one cycle later. A close
  // decided in one cycle is finished in the next, after that cycle's links and frames, which can
  // still call it off.
  function void cycle_end(longint at);
    now = at;
    reached = !fell && quiet >= int'(cfg.hold_us);
    fell = 0;
    if (!enabled) return;
    if (close_step && now > close_step_at) begin
      close_step = 0;
      finish_close();
    end
    if (cfg.manager) first_forward();
    end_shown_waits();
  endfunction

  // A manager port that starts to forward after its return, when its mark clears or later, opens
  // its window and waits for the current sequence.
  function void first_forward();
    for (int p = 0; p < 2; p++) begin
      if (returning[p] && port_state(p) == PORT_FORWARDING) begin
        returning[p] = 0;
        open_window(p, status.topo_seq);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Expected port states, Disabled where the port is down and its state is forced outside
  // ---------------------------------------------------------------------------------------

  function port_state_e port_state(int p);
    if (holding && up[p]) return PORT_BLOCKING;
    if (!enabled || !up[p]) return PORT_DISABLED;
    if (cfg.manager) begin
      if (returned[p]) return PORT_BLOCKING;
      if (p == primary) return PORT_FORWARDING;
      if (secondary_blocks()) return PORT_BLOCKING;
      return PORT_FORWARDING;
    end
    return status.held[p] ? PORT_BLOCKING : PORT_FORWARDING;
  endfunction

  // status as the engine shows it, bits 4 and 5 being a manager's returned ports
  function ring_model_status_t view();
    ring_model_status_t v;
    v = status;
    v.hold = holding;
    if (cfg.manager && enabled) v.held = {returned[1], returned[0]};
    return v;
  endfunction

  function bit secondary_blocks();
    return status.state != RING_OPEN || status.other_manager || close_step;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Manager
  // ---------------------------------------------------------------------------------------

  function bit spacing_allows();
    return !urgent_seen || (ticks - last_urgent >= UrgentSpacingUs);
  endfunction

  function void manager_tick();
    if (round_active && round_urgent && ticks == round_end) end_round();
    if (ticks == next_round) begin
      if (round_active) end_round();
      start_round();
    end
    if (topo_pending && ticks == topo_next) begin
      send_topo_copy();
    end
    // Indications kept in the loss state open the ring once no other manager is seen.
    if (status.other_manager && ticks >= other_clear) begin
      status.other_manager = 0;
      if (status.state == RING_LOSS) open_on_ends();
      update_returned();
    end
  endfunction

  // An urgent round lasts U = max(P/2, 60) us, and the next round starts P us after it or at
  // its end, whichever is later. A direction counts as sent when the generator takes the frame.
  function void start_round();
    bit loss_urgent;
    int wait_us;
    loss_urgent = round_lost_any;
    round_seq = round_seq + 1'b1;
    status.test_seq = round_seq;
    round_urgent = 0;
    round_linkup = 0;
    round_asked = 0;
    if ((loss_urgent || urgent_wanted || linkup_wanted) && spacing_allows()) begin
      round_urgent  = 1;
      round_linkup  = linkup_wanted;
      round_asked   = urgent_wanted || linkup_wanted;
      urgent_wanted = 0;
      linkup_wanted = 0;
      urgent_seen   = 1;
      last_urgent   = ticks;
    end
    round_active = 1;
    round_start = ticks;
    round_after_open = (status.state == RING_OPEN);
    if (rounds_since_close < StaleAgeRounds) rounds_since_close++;
    wait_us = int'(cfg.interval_us) / 2;
    if (wait_us < UrgentWaitMinUs) wait_us = UrgentWaitMinUs;
    round_end  = ticks + wait_us;
    next_round = ticks + int'(cfg.interval_us);
    if (round_urgent && round_end > next_round) next_round = round_end;
    round_lost_any = 0;
    round_sent = '{0, 0};
    round_back = '{0, 0};
    round_indicated = 0;
    round_locate = locate_for(status.state);
    if (round_locate && !locate_seen) begin
      locate_seen  = 1;
      first_locate = round_seq;
    end
    send(RING_TEST, test_flags(status.state), round_seq, status.topo_seq, 8'd0, 2'b11,
         round_urgent, last_close);
  endfunction

  // The locate flag asks clients to report a Disabled ring port again with the round's sequences.
  function bit locate_for(ring_state_e state);
    return state == RING_LOSS || (round_urgent && (state == RING_CLOSED || round_asked));
  endfunction

  function logic [7:0] test_flags(ring_state_e state);
    return {4'd0, restart, locate_for(state), round_urgent, state != RING_CLOSED};
  endfunction

  function int sat_add(int value);
    return (value >= 15) ? 15 : value + 1;
  endfunction

  function bit any_count_at_n();
    return status.miss_shared >= cfg.threshold || status.miss_dir[0] >= cfg.threshold ||
        status.miss_dir[1] >= cfg.threshold;
  endfunction

  // The specification does not say whether a round's test frame that the generator has not taken
  // by the end of the round is still sent, so it may be left out.
  function void end_round();
    bit lost[2];
    bit lost_any, failed, indicated;
    ring_model_cancel_t unsent;
    unsent.kind = RING_TEST;
    unsent.port = -1;
    unsent.seq = int'(round_seq);
    unsent.due_before = -1;
    cancels.push_back(unsent);
    round_active = 0;
    lost_any = 0;
    for (int d = 0; d < 2; d++) begin
      lost[d] = round_sent[d] && !round_back[d];
      if (lost[d]) begin
        count(RCNT_TEST_LOST);
        status.miss_shared = sat_add(status.miss_shared);
        status.miss_dir[d] = sat_add(status.miss_dir[d]);
        lost_any = 1;
      end
    end
    round_lost_any = lost_any;

    // test-loss cause, armed again once all three counts are below N
    if (loss_armed && any_count_at_n()) begin
      pulse(RING_PULSE_IRQ, RingIrqLoss);
      loss_armed = 0;
    end

    // Loss never opens the ring. Another manager does not keep the state from entering loss.
    if (round_urgent && lost_any) begin
      if (status.state == RING_CLOSED) begin
        if (status.miss_shared >= cfg.threshold) begin
          enter_loss(0);
        end else begin
          for (int d = 0; d < 2; d++)
            if (status.state == RING_CLOSED && lost[d] && status.miss_dir[d] >= cfg.threshold)
              enter_loss(1);
        end
      end else if (status.state == RING_LOSS && status.one_way &&
                   status.miss_shared >= cfg.threshold) begin
        status.one_way = 0;
        open_on_ends();
      end
    end

    // A failed urgent round frees returned ports and sends a release only while a ring port is
    // known to be Disabled.
    failed = round_urgent && (!round_sent[0] || lost[0]) && (!round_sent[1] || lost[1]);
    indicated = round_indicated || up != 2'b11;
    if (failed && indicated) begin
      for (int p = 0; p < 2; p++) begin
        if (returned[p] && round_start > returned_at[p]) clear_returned(p);
      end
    end

    // release after a link-up report to an open manager
    if (round_linkup && status.state == RING_OPEN && failed && indicated) begin
      status.topo_seq = status.topo_seq + 1'b1;
      start_topo(8'h05, status.topo_seq, round_seq, 1'b1);
    end
  endfunction

  function void enter_loss(bit one_way);
    status.state   = RING_LOSS;
    status.one_way = one_way;
    ends.delete();
    count(RCNT_LOSS);
    pulse(RING_PULSE_IRQ, RingIrqLoss);
    loss_armed = 0;
    update_returned();
  endfunction

  // Loss in both directions opens on one end, one-way loss on two.
  function void open_on_ends();
    if (status.other_manager) return;
    if (ends.size() >= 2 || (ends.size() >= 1 && !status.one_way)) open_ring();
  endfunction

  function void open_ring();
    status.state   = RING_OPEN;
    status.one_way = 0;
    ends.delete();
    round_after_open = 0;
    status.topo_seq  = status.topo_seq + 1'b1;
    pulse(RING_PULSE_IRQ, RingIrqState);
    count(RCNT_OPENED);
    start_topo(8'h01, status.topo_seq, status.topo_seq, 1'b1);
    update_returned();
  endfunction

  // A topology change is sent R times, the first at once. Every copy flushes and opens both
  // drop windows. A newer change takes over the remaining copies.
  function void start_topo(logic [7:0] flags, ring_seq_t seq, ring_seq_t topo, bit urgent);
    // A newer change replaces every unsent copy of the older one, also its last copy when no
    // repeat is left.
    if (topo_pending) begin
      stop_race(RING_TOPO, -1, topo_next, topo_req);
    end else if (change_waiting()) begin
      stop_race(RING_TOPO, -1, ticks + race_ticks + 1, topo_req);
    end
    if (topo_open && topo_repeat) close_slack(0, 0);
    if (repeat_wait) begin
      repeat_wait = 0;
      wait_unsure = '{0, 0};
    end
    topo_req = '0;
    topo_req.kind = RING_TOPO;
    topo_req.flags = flags;
    topo_req.seq = seq;
    topo_req.topo_seq = topo;
    topo_req.urgent = urgent;
    topo_req.notify = 1'b1;
    topo_pending = 1;
    topo_left = int'(cfg.repeats);
    topo_open = 0;
    send_topo_copy();
  endfunction

  // The first copy flushes when the change is decided. A later copy may flush when its timer
  // ends or when the generator takes it, so its pulses stay open until then. A copy that can go
  // out on no port may leave out its flush.
  // The first copy flushes when the change is decided. A later copy may flush when its timer
  // ends or when the generator takes it, so its pulses stay open until then. A copy that falls
  // due with no port up is dropped and still counts, and its flush may be left out.
  function void send_topo_copy();
    bit first;
    first = (topo_left == int'(cfg.repeats));
    if (topo_open && topo_repeat) close_slack(0, 0);
    send(RING_TOPO, topo_req.flags, topo_req.seq, topo_req.topo_seq, 8'd0, 2'b11, topo_req.urgent,
         last_close);

    // Both ports wait at the decision. A repeat's wait starts when its timer ends or when the
    // generator takes it, so it is not compared in between.
    if (first) begin
      for (int q = 0; q < 2; q++) start_wait(q, topo_req.seq);
    end else if (up != 0) begin
      repeat_wait = 1;
      for (int q = 0; q < 2; q++) maybe_wait(q, topo_req.seq);
    end

    if (!first && up != 0) slack = OpenSlack;
    pulse(RING_PULSE_FLUSH, 0, first || up != 0);
    pulse(RING_PULSE_WINDOW, 0, first || up != 0);
    pulse(RING_PULSE_WINDOW, 1, first || up != 0);
    slack = 0;
    topo_repeat = !first && up != 0;
    topo_due = now;
    topo_open = (up != 0);
    topo_left--;
    topo_pending = (topo_left > 0);
    topo_next = ticks + int'(cfg.spacing_us);
  endfunction

  // A repeat that a stop has just overtaken may still have been requested by the engine, and
  // one due very soon may already be.
  function void stop_race(ring_type_e kind, int port, int next_due, ring_tx_req_t req);
    ring_model_cancel_t c;
    c.kind = kind;
    c.port = port;
    c.seq = -1;
    c.due_before = -1;
    cancels.push_back(c);
    begin
      longint stale[$];
      foreach (waiting[k]) begin
        ring_tx_req_t r;
        r = '0;
        {r.kind, r.flags, r.seq, r.topo_seq, r.port} = k[51:0];
        if (r.kind == kind && (port < 0 || int'(r.port) == port)) stale.push_back(k);
      end
      foreach (stale[i]) waiting.delete(stale[i]);
    end
    if (next_due - ticks <= race_ticks) begin
      ring_model_frame_t f;
      f.req = req;
      f.need_mask = '0;
      f.may_mask = req.mask;
      f.due = now;
      f.slack = slack;
      f.required = 0;
      f.rank = rank_of(req.kind);
      frames.push_back(f);
    end
  endfunction

  function ring_tx_req_t up_req(int p);
    ring_tx_req_t r;
    r = '0;
    r.kind = RING_LINK_UP;
    r.seq = noted_test[p];
    r.topo_seq = noted_topo[p];
    r.port = 8'(p);
    r.mask = 2'b11;
    return r;
  endfunction

  function ring_tx_req_t down_req(int p);
    ring_tx_req_t r;
    r = '0;
    r.kind = RING_LINK_DOWN;
    r.flags = down_flags[p];
    r.seq = down_test[p];
    r.topo_seq = down_topo[p];
    r.port = 8'(p);
    r.mask = 2'b11 ^ (2'b01 << p);
    r.urgent = 1;
    return r;
  endfunction

  // A closing change releases every port reported so far, so it withdraws the urgent round that
  // link-up reports asked for.
  function void finish_close();
    status.state = RING_CLOSED;
    status.one_way = 0;
    last_close = closing_seq;
    rounds_since_close = 0;
    linkup_wanted = 0;
    status.topo_seq = status.topo_seq + 1'b1;
    pulse(RING_PULSE_IRQ, RingIrqState);
    count(RCNT_CLOSED);
    start_topo(8'h00, status.topo_seq, status.topo_seq, 1'b0);
    update_returned();
  endfunction

  // A returned secondary keeps the primary's mark from clearing only while it is up, because a
  // Disabled secondary does not count as Blocking.
  function void update_returned();
    if (secondary_blocks()) clear_returned(secondary);
    if (up[secondary] && (secondary_blocks() || returned[secondary])) clear_returned(primary);
  endfunction

  function void clear_returned(int p);
    returned[p] = 0;
  endfunction

  // A port that goes down between blocking the secondary and the close step calls the close off.
  function void manager_port_down(int p);
    returned[p] = 0;
    returning[p] = 0;
    if (close_step) close_step = 0;
    if (status.state == RING_CLOSED && !status.other_manager) open_ring();
    else if (status.state == RING_LOSS) link_down_indication({cfg.station, 8'(p)});
    update_returned();
  endfunction

  function void manager_port_up(int p);
    returned[p] = 1;
    returning[p] = 1;
    returned_at[p] = ticks;
    urgent_wanted = 1;
    update_returned();
  endfunction

  // Indications from one end (origin and failed port) count once.
  function void link_down_indication(logic [55:0] end_key);
    bit known;
    known = 0;
    foreach (ends[i]) if (ends[i] == longint'(end_key)) known = 1;
    if (!known) ends.push_back(longint'(end_key));
    open_on_ends();
  endfunction

  // During the restart a report counts only without flag bit 3 and with a test sequence from the
  // first locate round since the enable to the current round. Otherwise a flagged report is
  // current, and any other is stale when older than the round that last closed the ring.
  function bit stale_report(ring_fields_t f);
    if (restart)
      return f.flags[FlagUnknown] || !locate_seen || seq_newer(first_locate, f.seq) ||
          seq_newer(f.seq, round_seq);
    if (f.flags[FlagUnknown]) return 0;
    return rounds_since_close < StaleAgeRounds && seq_newer(last_close, f.seq);
  endfunction

  function void manager_receive(int port, ring_fields_t f, logic [31:0] rx_tstamp);
    bit own;
    own = (f.origin == cfg.station);
    case (f.kind)
      RING_TEST: begin
        if (!own) begin
          count(RCNT_OTHER_MANAGER);
          if (!status.other_manager) pulse(RING_PULSE_IRQ, RingIrqOther);
          status.other_manager = 1;
          other_clear = ticks + int'(cfg.threshold) * int'(cfg.interval_us);
          update_returned();
        end else begin
          int d;
          d = 1 - port;
          if (round_active && f.seq == round_seq && round_sent[d] && !round_back[d]) begin
            own_return(d, rx_tstamp - f.tstamp);
          end else begin
            count(RCNT_TEST_LATE);
          end
        end
      end
      RING_TOPO: begin
        count(RCNT_TOPO_RECEIVED);
        pulse(RING_PULSE_FLUSH, 0);
      end
      RING_LINK_DOWN: begin
        count(RCNT_DOWN_RECEIVED);
        if (stale_report(f)) begin
          count(RCNT_STALE_REPORT);
        end else begin
          // a flagged report may name a port that has come back since, so it is no indication
          if (round_active && !f.flags[FlagUnknown] && !seq_newer(round_seq, f.seq))
            round_indicated = 1;
          // A report that meets the close step wins, and the ring stays open.
          if (close_step) begin
            close_step = 0;
            update_returned();
          end else if (status.state == RING_CLOSED && !status.other_manager) open_ring();
          else if (status.state == RING_LOSS) link_down_indication({f.origin, f.port});
        end
      end
      // A closed manager ignores a report noted before its closing round, which releases it.
      RING_LINK_UP: begin
        count(RCNT_UP_RECEIVED);
        if (status.state != RING_CLOSED || rounds_since_close >= StaleAgeRounds ||
            !seq_newer(last_close, f.seq))
          linkup_wanted = 1;
      end
      default: ;
    endcase
  endfunction

  function void own_return(int d, logic [31:0] rtt);
    round_back[d] = 1;
    count(RCNT_TEST_RETURNED);
    status.rtt_last[d] = rtt;
    if (rtt < status.rtt_min[d]) status.rtt_min[d] = rtt;
    if (rtt > status.rtt_max[d]) status.rtt_max[d] = rtt;
    status.miss_shared = 0;
    status.miss_dir[d] = 0;
    if (!any_count_at_n()) loss_armed = 1;

    if (round_back[0] && round_back[1]) begin
      if (restart) begin
        last_close = round_seq;
        rounds_since_close = 0;
      end
      restart = 0;
      // With a manager port down the loss state stays, and that port is one of its ends.
      if (status.state == RING_LOSS) begin
        if (up == 2'b11) begin
          status.state   = RING_CLOSED;
          status.one_way = 0;
          ends.delete();
          update_returned();
        end
      end else if (status.state == RING_OPEN && round_after_open && up == 2'b11 &&
                   !close_step) begin
        // The secondary blocks in this cycle, the rest follows in the next one.
        close_step  = 1;
        close_step_at = now;
        closing_seq = round_seq;
        update_returned();
      end else if (status.state == RING_CLOSED && round_linkup) begin
        last_close = round_seq;
        rounds_since_close = 0;
        linkup_wanted = 0;
        status.topo_seq = status.topo_seq + 1'b1;
        start_topo(8'h00, status.topo_seq, status.topo_seq, 1'b0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Client
  // ---------------------------------------------------------------------------------------

  function void client_tick();
    for (int p = 0; p < 2; p++) begin
      if (status.held[p] && ticks == up_next[p]) send_link_up(p);
      if (down_active[p] && ticks == down_next[p]) send_link_down(p);
    end
  endfunction

  function void send_link_up(int p);
    send(RING_LINK_UP, 8'd0, noted_test[p], noted_topo[p], 8'(p), 2'b11, 1'b0);
    up_next[p] = ticks + int'(cfg.spacing_us);
  endfunction

  // A copy with flag bit 3 that falls due while its port is not Disabled is dropped uncounted.
  function void send_link_down(int p);
    soft_send = down_soft[p];
    if (!down_flags[p][FlagUnknown] || !up[p])
      send(RING_LINK_DOWN, down_flags[p], down_test[p], down_topo[p], 8'(p), 2'b11 ^ (2'b01 << p),
           1'b1);
    soft_send = 0;
    down_left[p]--;
    down_active[p] = (down_left[p] > 0);
    down_next[p]   = ticks + int'(cfg.spacing_us);
  endfunction

  // Reports go out only if the other port is up when the port fails. A port that is down at the
  // enable flushes and reports only on those terms too.
  // Copies waiting behind the one offered to the generator are dropped uncounted once none of
  // their ports is up, so they no longer count against the limit of four.
  function void drop_stranded();
    foreach (waiting[key])
      if ((waiting_mask[key] & up) == 0) waiting.delete(key);
  endfunction

  function void client_port_down(int p);
    int other;
    other = 1 - p;
    pulse(RING_PULSE_FLUSH, 0, !at_enable || up[other]);
    status.held[p] = 0;
    down_active[p] = 0;
    if (up[other]) begin
      down_active[p] = 1;
      down_soft[p]   = 0;
      down_left[p]   = int'(cfg.repeats);
      down_test[p]   = status.test_seq;
      down_topo[p]   = status.topo_seq;
      down_flags[p]  = test_seen ? 8'd0 : 8'd1 << FlagUnknown;
      send_link_down(p);
    end
    if (status.held[other])
      send(RING_LINK_UP, 8'd0, noted_test[other], noted_topo[other], 8'(other), 2'b11, 1'b0);
  endfunction

  function void client_port_up(int p);
    // flagged copies not yet taken are dropped uncounted
    if (down_flags[p][FlagUnknown]) drop_flagged(p);
    status.held[p] = 1;
    noted_test[p]  = status.test_seq;
    noted_topo[p]  = status.topo_seq;
    held_rounds[p] = 0;
    pulse(RING_PULSE_IRQ, RingIrqState);
    send_link_up(p);
  endfunction

  function void drop_flagged(int p);
    ring_model_cancel_t c;
    c.kind = RING_LINK_DOWN;
    c.port = p;
    c.seq = -1;
    c.due_before = -1;
    cancels.push_back(c);
    begin
      longint stale[$];
      foreach (waiting[k]) begin
        ring_tx_req_t r;
        r = '0;
        {r.kind, r.flags, r.seq, r.topo_seq, r.port} = k[51:0];
        if (r.kind == RING_LINK_DOWN && int'(r.port) == p) stale.push_back(k);
      end
      foreach (stale[i]) waiting.delete(stale[i]);
    end
  endfunction

  // A locate frame from another station that arrives on an up port has the other port, if it is
  // Disabled, reported again with the frame's sequences, in place of the reports of that port
  // still repeating. Nothing is flushed.
  function void answer_locate(int port, ring_fields_t f);
    for (int p = 0; p < 2; p++) begin
      if (up[p] || !up[1-p] || port != 1 - p) continue;
      if (down_active[p]) begin
        stop_race(RING_LINK_DOWN, p, down_next[p], down_req(p));
        cancels[$].due_before = now;
      end
      down_active[p] = 1;
      down_soft[p]   = 0;
      down_left[p]   = int'(cfg.repeats);
      down_test[p]   = f.seq;
      down_topo[p]   = f.topo_seq;
      down_flags[p]  = '0;
      send_link_down(p);
    end
  endfunction

  // A released port starts to forward, so it opens its window and waits for the current sequence.
  function void release_port(int p);
    stop_race(RING_LINK_UP, p, up_next[p], up_req(p));
    status.held[p] = 0;
    pulse(RING_PULSE_IRQ, RingIrqState);
    open_window(p, status.topo_seq);
  endfunction

  // A closing round newer than the port's noted test sequence shows that both frames of that round
  // passed the client after the port came back.
  function bit closes_port(int h, ring_seq_t close);
    return seq_newer(close, noted_test[h]) || held_rounds[h] >= HeldRoundsMax;
  endfunction

  // a topology change, or a test frame acting as one (as_test)
  function void client_change(int port, bit open, bit release_flag, ring_seq_t seq,
                              ring_seq_t ref_seq, bit as_test, ring_seq_t close,
                              bit restart = 0);
    pulse(RING_PULSE_FLUSH, 0);
    // the client's ring state follows the newest change seen
    if (seq_newer(seq, status.topo_seq)) begin
      status.topo_seq = seq;
      status.state = open ? RING_OPEN : RING_CLOSED;
    end
    open_window(1 - port, seq);
    // Before the first test frame the sequences to compare with are not known, so a change
    // releases nothing and stops nothing.
    if (!test_seen) return;
    for (int h = 0; h < 2; h++) begin
      if (!status.held[h] || restart) continue;
      if (!open && !release_flag && closes_port(h, close)) release_port(h);
      else if (release_flag && (seq_newer(ref_seq, noted_test[h]) ||
                                held_rounds[h] >= HeldRoundsMax))
        release_port(h);
    end
    for (int f = 0; f < 2; f++) begin
      if (down_active[f] && open && seq_newer(seq, down_topo[f])) begin
        // A test frame acting as an open change may or may not stop the reports.
        if (as_test) begin
          down_soft[f] = 1;
        end else begin
          stop_race(RING_LINK_DOWN, f, down_next[f], down_req(f));
          down_active[f] = 0;
        end
      end
    end
  endfunction

  // The first test frame after the enable sets both sequences, whatever their values, and notes
  // them for the held ports and the reports still repeating, with the test sequence one less. It
  // acts as no change, releases nothing and leaves the ring state.
  function void client_first_test(int port, ring_fields_t f);
    bit moved;
    moved = (f.topo_seq != status.topo_seq);
    test_seen = 1;
    status.test_seq = f.seq;
    status.topo_seq = f.topo_seq;
    if (moved) begin
      pulse(RING_PULSE_FLUSH, 0);
      open_window(1 - port, f.topo_seq);
    end
    for (int h = 0; h < 2; h++) begin
      if (status.held[h]) begin
        noted_test[h]  = f.seq - 1'b1;
        noted_topo[h]  = f.topo_seq;
        held_rounds[h] = 0;
      end
    end
    for (int d = 0; d < 2; d++) begin
      if (down_active[d]) begin
        ring_model_reseq_t r;
        r.from = down_req(d);
        down_test[d] = f.seq - 1'b1;
        down_topo[d] = f.topo_seq;
        down_flags[d] = '0;
        r.to = down_req(d);
        if (r.to != r.from) reseqs.push_back(r);
      end
    end
  endfunction

  function void client_receive(int port, ring_fields_t f);
    if (f.origin == cfg.station) return;
    if (f.kind == RING_TEST && !test_seen) begin
      client_first_test(port, f);
      if (f.flags[FlagLocate]) answer_locate(port, f);
      return;
    end
    case (f.kind)
      RING_TEST: begin
        bit acts, same_round;
        ring_seq_t topo_before;
        topo_before = status.topo_seq;
        same_round = (f.seq == status.test_seq);
        // A restart frame ends every wait. Its own wait may start again below.
        if (f.flags[FlagRestart]) end_waits();
        acts = seq_newer(f.topo_seq, status.topo_seq);
        if (seq_newer(f.seq, status.test_seq)) begin
          status.test_seq = f.seq;
          for (int h = 0; h < 2; h++)
            if (status.held[h] && held_rounds[h] < HeldRoundsMax) held_rounds[h]++;
        end
        if (acts)
          client_change(port, f.flags[FlagOpen], 1'b0, f.topo_seq, '0, 1'b1, f.close_seq,
                        f.flags[FlagRestart]);

        // A test frame marked closed releases by its closing round, whether or not it acts as a
        // change. A restart frame releases nothing.
        if (!f.flags[FlagOpen] && !f.flags[FlagRestart]) begin
          for (int h = 0; h < 2; h++)
            if (status.held[h] && closes_port(h, f.close_seq)) release_port(h);
        end

        // A restarted manager's sequences are taken even when older, and noted again for the
        // held ports with the test sequence one less. When the client has already taken this
        // round from its other frame, the note is the round itself, because that frame may have
        // passed before the port failed and the round's closing must then not free the port.
        if (f.flags[FlagRestart]) begin
          status.test_seq = f.seq;
          status.topo_seq = f.topo_seq;
          if (f.topo_seq != topo_before) begin
            pulse(RING_PULSE_FLUSH, 0);
            open_window(1 - port, f.topo_seq);
          end
          for (int h = 0; h < 2; h++) begin
            if (status.held[h]) begin
              noted_test[h]  = same_round ? f.seq : f.seq - 1'b1;
              noted_topo[h]  = f.topo_seq;
              held_rounds[h] = 0;
            end
          end
          // Reports still repeating stay stale after the round that returns, and so do their
          // copies waiting behind the one offered to the generator.
          for (int d = 0; d < 2; d++) begin
            if (down_active[d]) begin
              ring_model_reseq_t r;
              r.from = down_req(d);
              down_test[d] = f.seq - 1'b1;
              down_topo[d] = f.topo_seq;
              r.to = down_req(d);
              if (r.to != r.from) reseqs.push_back(r);
            end
          end
        end
        if (f.flags[FlagLocate]) answer_locate(port, f);
      end
      RING_TOPO: begin
        count(RCNT_TOPO_RECEIVED);
        client_change(port, f.flags[FlagOpen], f.flags[FlagRelease], f.seq, f.topo_seq, 1'b0,
                      f.close_seq);
      end
      RING_LINK_DOWN: begin
        count(RCNT_DOWN_RECEIVED);
        pulse(RING_PULSE_FLUSH, 0);
      end
      RING_LINK_UP: count(RCNT_UP_RECEIVED);
      default: ;
    endcase
  endfunction

endclass

// Drop windows of the two ring ports, in core cycles. An open request opens a closed window with
// its time as the start and restarts the count of an open one. A hold restarts the count of an
// open window and never opens a closed one. The window closes at the W-th microsecond tick
// without either, so W - 1 to W us after the last of them.
class lrs_ring_window_model;

  int margin;
  int tick_cycles;
  int spread;  // cycles by which the engine's window may lead or lag ours
  bit active[2];
  longint start[2];
  int quiet[2];
  longint closed_at[2];
  longint unsure_until[2];

  function new(int margin, int tick_cycles, int spread);
    this.margin = (margin < 1) ? 1 : margin;
    this.tick_cycles = tick_cycles;
    this.spread = spread;
    for (int p = 0; p < 2; p++) begin
      active[p] = 0;
      start[p] = 0;
      quiet[p] = 0;
      closed_at[p] = -1_000_000;
      unsure_until[p] = -1;
    end
  endfunction

  function void open(int p, longint at);
    if (!active[p]) begin
      active[p] = 1;
      start[p]  = at;
    end
    quiet[p] = 0;
  endfunction

  // A hold in the last tick before the close, or just after it, may find the engine's window
  // either way, and the two may then differ until the longer one closes.
  function void hold(int p, longint at);
    if (active[p]) begin
      if (quiet[p] >= margin - 1) unsure(p, at);
      quiet[p] = 0;
    end else if (at - closed_at[p] <= spread) begin
      unsure(p, at);
    end
  endfunction

  function void unsure(int p, longint at);
    longint last;
    last = at + longint'(margin + 1) * tick_cycles + spread;
    if (last > unsure_until[p]) unsure_until[p] = last;
  endfunction

  function void tick(longint at);
    for (int p = 0; p < 2; p++) begin
      if (!active[p]) continue;
      quiet[p]++;
      if (quiet[p] >= margin) begin
        active[p] = 0;
        closed_at[p] = at;
      end
    end
  endfunction

  function bit is_unsure(int p, longint at);
    return at <= unsure_until[p];
  endfunction

endclass
