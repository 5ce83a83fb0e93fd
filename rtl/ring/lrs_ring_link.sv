// Link continuity of one ring port
//
// We sit between the port's egress unit and its MAC and hand the MAC a continuity frame of our own
// between two queued frames when no word has gone for 10 us, or at once when the port hears its
// neighbour again or the engine asks for an echo. Each frame shows the switch's topology-change
// sequence. While the engine runs, the port hears nothing after 30 us without a received word or
// after two bad frames in a row, and a flagged continuity frame from the neighbour makes it silent
// as well until an unflagged one arrives. We also pass the engine the sequence that every good
// continuity frame from the neighbour shows, and tell it while a frame is arriving on the port.
module lrs_ring_link
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic             run_i,
    input  logic             link_i,
    input  logic             tick_us_i,
    input  mac_addr_t        station_i,
    input  mac_addr_t        group_i,
    input  etype_t           etype_i,
    input  ring_seq_t        topo_seq_i,
    input  logic             echo_i,
    input  logic             queue_valid_i,
    input  logic             queue_pending_i,
    input  logic             queue_urgent_i,
    output logic             queue_ready_o,
    output logic             queue_held_o,
    input  tx_word_t         queue_word_i,
    output logic             mac_valid_o,
    input  logic             mac_ready_i,
    output tx_word_t         mac_word_o,
    input  logic             rx_word_i,
    input  logic      [31:0] rx_data_i,
    input  logic             rx_end_i,
    input  rx_err_t          rx_err_i,
    input  logic             rx_taken_i,
    output logic             silent_o,
    output logic             rx_busy_o,
    output logic             nbr_valid_o,
    output ring_seq_t        nbr_seq_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned WordBytes = 4;
  localparam int unsigned HeaderWords = 6;
  localparam int unsigned HeaderBytes = HeaderWords * WordBytes;
  localparam int unsigned HeaderIndexW = $clog2(HeaderWords);
  localparam int unsigned AddrBytes = 6;
  localparam int unsigned EtypeBytes = $bits(etype_t) / 8;
  localparam int unsigned OffsetStation = 6;
  localparam int unsigned SeqBytes = $bits(ring_seq_t) / 8;
  localparam int unsigned WordCountW = $clog2(RingFrameWords);
  localparam int unsigned IdleW = $clog2(ContinuityIdleUs + 1);
  localparam int unsigned QuietW = $clog2(ContinuityLossUs + 1);
  localparam int unsigned ErrorsW = $clog2(ContinuityErrors + 1);

  localparam logic [WordCountW-1:0] LastWord = WordCountW'(RingFrameWords - 1);
  localparam logic [IdleW-1:0] IdleDue = IdleW'(ContinuityIdleUs);
  localparam logic [QuietW-1:0] QuietLimit = QuietW'(ContinuityLossUs);
  localparam logic [ErrorsW-1:0] ErrorsLimit = ErrorsW'(ContinuityErrors);
  localparam logic [1:0] WholeWord = 2'(WordBytes - 1);

  typedef logic [WordCountW-1:0] word_count_t;

  // The flag sits in the last word that a received frame is matched on, and the sequence in the
  // word after it.
  localparam int unsigned FlagWord = OffsetFlags / WordBytes;
  localparam int unsigned FlagBit = 8 * (OffsetFlags % WordBytes) + FlagDeaf;
  localparam int unsigned MatchWords = FlagWord + 1;
  localparam int unsigned MatchBytes = MatchWords * WordBytes;
  localparam int unsigned MatchIndexW = $clog2(MatchWords);
  localparam int unsigned SeqWord = OffsetSeq / WordBytes;
  localparam int unsigned SeqWords = SeqWord + 1;
  localparam int unsigned MatchCountW = $clog2(SeqWords + 1);
  localparam logic [7:0] TypeMask = 8'({$bits(ring_type_e) {1'b1}});
  localparam word_count_t FlagLoad = word_count_t'(FlagWord - 1);

  typedef logic [MatchCountW-1:0] match_count_t;

  // frame header, byte 0 in bits [7:0], zero from byte 24 on
  logic      [HeaderWords-1:0][31:0] header;
  logic                              deaf_q;
  logic                              watch;
  logic                              rx_good;
  ring_seq_t                         shown_seq_q;

  always_comb begin
    logic [HeaderBytes-1:0][7:0] bytes;
    bytes = '0;
    for (int k = 0; k < AddrBytes; k++) begin
      bytes[k] = group_i[8*(AddrBytes-1-k)+:8];
      bytes[OffsetStation+k] = station_i[8*(AddrBytes-1-k)+:8];
    end
    for (int k = 0; k < EtypeBytes; k++) begin
      bytes[OffsetEtype+k] = etype_i[8*(EtypeBytes-1-k)+:8];
    end
    bytes[OffsetType] = 8'(RING_CONTINUITY);
    bytes[OffsetFlags][FlagDeaf] = deaf_q && watch;
    for (int k = 0; k < SeqBytes; k++) begin
      bytes[OffsetSeq+k] = shown_seq_q[8*(SeqBytes-1-k)+:8];
    end
    bytes[OffsetPort] = 8'(Port);
    header = bytes;
  end

  // transmit side
  logic                    sending_q;
  word_count_t             count_q;
  logic        [     31:0] data_q;
  logic                    queue_open_q;
  logic                    offer_q;
  logic                    owed_q;
  logic                    echo_q;
  logic                    echo_behind_q;
  logic        [IdleW-1:0] idle_q;
  logic                    sending_allowed;
  logic                    mac_fire;
  logic                    queue_fire;
  logic                    send_fire;
  logic                    due;
  logic                    between;
  logic                    start_ahead;
  logic                    start;
  logic                    first_fire;
  logic                    heard_again;
  logic                    flag_unloaded;
  logic                    first_unloaded;
  logic                    frame_waiting;
  ring_seq_t               seq_last_q;
  ring_seq_t               seq_before_q;
  ring_seq_t               seq_shown;
  word_count_t             next_count;
  logic        [     31:0] next_data;

  assign sending_allowed = enable_i && link_i;
  assign mac_fire = mac_valid_o && mac_ready_i;
  assign queue_fire = queue_valid_i && queue_ready_o;
  assign send_fire = sending_q && mac_ready_i;
  assign due = (idle_q == IdleDue);

  // A queued word that the MAC has been shown must stay until it is taken, so nothing starts
  // then. When the count runs out, a queued frame that is already offered goes first and its words
  // restart the count. A frame owed to a neighbour that we hear again, and an echo, go ahead of the
  // next one. The echo lets an urgent ring-control frame go first, while the egress offers it or
  // has it next, so an urgent frame waits behind one continuity frame at most.
  assign between = sending_allowed && !sending_q && !queue_open_q && !offer_q;
  assign start_ahead = between && (owed_q || (echo_q && !echo_behind_q && !queue_urgent_i));
  assign start = start_ahead || (between && due && !queue_valid_i);
  assign first_fire = send_fire && (count_q == '0);

  assign next_count = start ? '0 : count_q + 1'b1;
  assign next_data = (next_count < word_count_t'(HeaderWords))
      ? header[next_count[HeaderIndexW-1:0]] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_open_q <= 1'b0;
    end else if (queue_fire) begin
      queue_open_q <= !(queue_word_i.last || queue_word_i.abort);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= !sending_q && !start_ahead && queue_valid_i && !mac_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!sending_allowed || mac_fire || sending_q || queue_open_q) begin
      idle_q <= '0;
    end else if (tick_us_i && !due) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // A port that hears again owes its neighbour an unflagged frame, unless the frame being started
  // or handed over has not taken its flag yet and so goes out without it.
  assign heard_again = deaf_q && watch && rx_end_i && rx_good;
  assign flag_unloaded = start
      || (sending_q && (count_q < FlagLoad || (count_q == FlagLoad && !send_fire)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (!sending_allowed) begin
      owed_q <= 1'b0;
    end else if (heard_again) begin
      owed_q <= !flag_unloaded;
    end else if (start) begin
      owed_q <= 1'b0;
    end
  end

  // echo
  // The sequence is taken when the first word goes to the MAC, so a continuity frame that is
  // starting, or whose first word still waits, serves the request unless a queued frame waits too.
  // A frame that the egress reader has taken by the request cycle left its queue before the flush
  // that the echo follows, so it goes first. It counts from its take on, while the reader still
  // fetches its first word and nothing is offered yet (queue_pending_i), and also when it only
  // waits for a continuity frame to end. Sent after the echo, it could reach the neighbour after
  // the sequence that it must precede.
  assign first_unloaded = start || (sending_q && count_q == '0 && !send_fire);
  assign frame_waiting  = (queue_pending_i || queue_valid_i) && !queue_open_q && !queue_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_q <= 1'b0;
    end else if (!sending_allowed) begin
      echo_q <= 1'b0;
    end else if (echo_i) begin
      echo_q <= !first_unloaded || frame_waiting;
    end else if (start && !echo_behind_q) begin
      echo_q <= 1'b0;
    end
  end

  // A withdrawn frame clears the wait as well, because a cut takes it back whole.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_behind_q <= 1'b0;
    end else if (!sending_allowed) begin
      echo_behind_q <= 1'b0;
    end else if (echo_i) begin
      echo_behind_q <= frame_waiting;
    end else if (!frame_waiting) begin
      echo_behind_q <= 1'b0;
    end
  end

  // sequence shown
  // The engine moves the sequence in the cycle of the request, so a continuity frame handed over
  // ahead of the waiting frame (an owed frame, one already started, or one whose count ran out)
  // shows the sequence from before the request. The newer one would overtake that frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_last_q   <= '0;
      seq_before_q <= '0;
    end else begin
      seq_last_q <= topo_seq_i;
      if (!echo_behind_q) begin
        seq_before_q <= seq_last_q;
      end
    end
  end

  always_comb begin
    seq_shown = topo_seq_i;
    if (echo_behind_q) begin
      seq_shown = seq_before_q;
    end else if (echo_i && frame_waiting) begin
      seq_shown = seq_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_seq_q <= '0;
    end else if (first_fire) begin
      shown_seq_q <= seq_shown;
    end
  end

  // Once started, the frame is handed over whole, also when the enable or the link falls, so
  // the MAC never sees a frame without its end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      count_q   <= '0;
      data_q    <= '0;
    end else if (start || (send_fire && count_q != LastWord)) begin
      sending_q <= 1'b1;
      count_q   <= next_count;
      data_q    <= next_data;
    end else if (send_fire) begin
      sending_q <= 1'b0;
      count_q   <= '0;
      data_q    <= '0;
    end
  end

  assign mac_valid_o   = sending_q || (queue_valid_i && !start_ahead);
  assign queue_ready_o = !sending_q && !start_ahead && mac_ready_i;
  assign queue_held_o  = sending_q;

  always_comb begin
    mac_word_o = queue_word_i;
    if (sending_q) begin
      mac_word_o = '{
          data: data_q,
          bytes: WholeWord,
          last: (count_q == LastWord),
          abort: 1'b0,
          tstamp: 1'b0
      };
    end
  end

  // receive watch
  // Every word restarts the silence count, not only a frame end, because a 1518-byte frame takes
  // 121 us to arrive.
  // Errors are classed in the order of the MAC's counters, and only the RX_ER, alignment and FCS
  // classes count. A frame with a complemented FCS never counts, whatever its class, because the
  // data frames that urgent frames cut end that way.
  logic               rx_checksum;
  logic               rx_bad;
  logic [ QuietW-1:0] quiet_q;
  logic [ QuietW-1:0] quiet_d;
  logic [ErrorsW-1:0] errors_q;
  logic [ErrorsW-1:0] errors_d;
  logic               deaf_d;
  logic               silence_due;

  assign watch = run_i && link_i;
  assign rx_good = (rx_err_i == '0);
  assign rx_checksum = !rx_err_i.runt && !rx_err_i.oversize && (rx_err_i.align || rx_err_i.fcs);
  assign rx_bad = !rx_err_i.aborted && !rx_err_i.overflow && (rx_err_i.rx_er || rx_checksum);

  always_comb begin
    quiet_d  = quiet_q;
    errors_d = errors_q;
    if (rx_word_i) begin
      quiet_d = '0;
    end else if (tick_us_i && quiet_q != QuietLimit) begin
      quiet_d = quiet_q + 1'b1;
    end
    if (rx_end_i && rx_good) begin
      errors_d = '0;
    end else if (rx_end_i && rx_bad && errors_q != ErrorsLimit) begin
      errors_d = errors_q + 1'b1;
    end
    silence_due = (quiet_d == QuietLimit) || (errors_d == ErrorsLimit);
    deaf_d = !(rx_end_i && rx_good) && (deaf_q || silence_due);

    // engine stopped or link down
    if (!watch) begin
      quiet_d  = '0;
      errors_d = '0;
      deaf_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q  <= '0;
      errors_q <= '0;
      deaf_q   <= 1'b0;
    end else begin
      quiet_q  <= quiet_d;
      errors_q <= errors_d;
      deaf_q   <= deaf_d;
    end
  end

  // continuity frames from the neighbour
  // The group address, EtherType, type, flag and sequence sit in the first words, and the origin
  // is not compared, so the frame is judged at its end once the MAC has found it good.
  match_count_t                         match_count_q;
  logic         [MatchIndexW-1:0]       match_index;
  logic         [ MatchWords-1:0][31:0] match_mask;
  logic                                 match_q;
  logic                                 match_word;
  logic                                 flag_q;
  ring_seq_t                            seq_q;
  logic                                 flagged_q;
  logic                                 continuity_end;
  logic                                 nbr_valid_q;
  ring_seq_t                            nbr_seq_q;

  always_comb begin
    logic [MatchBytes-1:0][7:0] mask_bytes;
    mask_bytes = '0;
    for (int k = 0; k < AddrBytes; k++) begin
      mask_bytes[k] = '1;
    end
    for (int k = 0; k < EtypeBytes; k++) begin
      mask_bytes[OffsetEtype+k] = '1;
    end
    mask_bytes[OffsetType] = TypeMask;
    match_mask = mask_bytes;
  end

  assign match_index = match_count_q[MatchIndexW-1:0];
  assign match_word  = ((rx_data_i ^ header[match_index]) & match_mask[match_index]) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_count_q <= '0;
      match_q       <= 1'b0;
      flag_q        <= 1'b0;
      seq_q         <= '0;
    end else if (rx_end_i) begin
      match_count_q <= '0;
      match_q       <= 1'b0;
      flag_q        <= 1'b0;
      seq_q         <= '0;
    end else if (rx_word_i) begin
      if (match_count_q != match_count_t'(SeqWords)) begin
        match_count_q <= match_count_q + 1'b1;
      end
      if (match_count_q < match_count_t'(MatchWords)) begin
        match_q <= match_word && (match_q || match_count_q == '0);
      end
      if (match_count_q == match_count_t'(FlagWord)) begin
        flag_q <= rx_data_i[FlagBit];
      end
      if (match_count_q == match_count_t'(SeqWord)) begin
        for (int k = 0; k < SeqBytes; k++) begin
          seq_q[8*(SeqBytes-1-k)+:8] <= rx_data_i[8*k+:8];
        end
      end
    end
  end

  // Every good frame is far longer than the words we match, so requiring the sequence word as
  // well judges the same frames as the flag alone did.
  assign continuity_end = rx_end_i && rx_good && match_q
      && (match_count_q == match_count_t'(SeqWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q <= 1'b0;
    end else if (!watch) begin
      flagged_q <= 1'b0;
    end else if (continuity_end) begin
      flagged_q <= flag_q;
    end
  end

  // The registers lag a disable or a link loss by a cycle, which the gate hides.
  assign silent_o = (deaf_q || flagged_q) && watch;

  // shown sequence
  // The pulse comes in the cycle after the frame's last word, together with the flag that the
  // frame sets. It is given for every good continuity frame, and the engine judges it by its own
  // state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nbr_valid_q <= 1'b0;
      nbr_seq_q   <= '0;
    end else begin
      nbr_valid_q <= continuity_end;
      if (continuity_end) begin
        nbr_seq_q <= seq_q;
      end
    end
  end

  assign nbr_valid_o = nbr_valid_q;
  assign nbr_seq_o   = nbr_seq_q;

  // frame arriving
  // A frame counts as arriving from its first word until the classifier takes its record, and a
  // ring-control frame stays busy in the classifier after that until the engine has its fields.
  // The writer takes no word of the next frame before that take. The cycle in which the link
  // returns is flagged too, because the engine gates its take with its registered view of the
  // port, which keeps the port state off the generator's timing path. A silent port can only come
  // back at a frame's end.
  logic rx_pending_q;
  logic link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_pending_q <= 1'b0;
      link_q       <= 1'b0;
    end else begin
      link_q <= link_i;
      if (rx_taken_i) begin
        rx_pending_q <= 1'b0;
      end else if (rx_word_i) begin
        rx_pending_q <= 1'b1;
      end
    end
  end

  assign rx_busy_o = rx_word_i || rx_pending_q || (link_i && !link_q);

  // checks
`ifndef SYNTHESIS
  // words of the continuity frame handed over so far, counted apart from the frame's own count
  localparam logic [WordCountW:0] WordsBeforeLast = (WordCountW + 1)'(RingFrameWords - 1);
  localparam logic [WordCountW:0] WordsBeforeSeq = (WordCountW + 1)'(SeqWord);

  logic      [WordCountW:0] sent_words_q;
  logic                     sent_last;
  logic                     queue_waits;
  logic                     queue_behind;
  logic                     queue_shown;
  logic                     urgent_offered;
  logic                     flag_load;
  logic                     echo_wait_q;
  logic                     taken_now;
  logic                     taken_first_q;
  logic                     taken_waits;
  logic                     taken_seen;
  ring_seq_t                topo_seq_q;
  ring_seq_t                request_seq_q;
  ring_seq_t                allowed_seq;
  ring_seq_t                first_seq_q;
  logic                     seq_on_mac;
  logic      [        31:0] seq_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_words_q <= '0;
    end else if (start) begin
      sent_words_q <= '0;
    end else if (send_fire) begin
      sent_words_q <= sent_words_q + 1'b1;
    end
  end

  // An echo request waits for the first word of a continuity frame handed over after it and after
  // the first word of any frame that the egress had taken at the request. A first word handed
  // over in the request cycle is too early.
  assign taken_now   = (queue_pending_i || queue_valid_i) && !queue_open_q;
  assign taken_waits = taken_now && (taken_first_q || echo_i);
  assign taken_seen  = taken_first_q || (echo_i && taken_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_first_q <= 1'b0;
    end else if (!sending_allowed) begin
      taken_first_q <= 1'b0;
    end else if (echo_i) begin
      taken_first_q <= taken_now && !queue_fire;
    end else if (queue_fire || !taken_now) begin
      taken_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_wait_q <= 1'b0;
    end else if (!sending_allowed) begin
      echo_wait_q <= 1'b0;
    end else if (echo_i) begin
      echo_wait_q <= 1'b1;
    end else if (send_fire && sent_words_q == '0 && !taken_first_q) begin
      echo_wait_q <= 1'b0;
    end
  end

  // sequence of the cycle before the first request that found a taken frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      topo_seq_q <= '0;
      request_seq_q <= '0;
    end else begin
      topo_seq_q <= topo_seq_i;
      if (!taken_first_q) begin
        request_seq_q <= topo_seq_q;
      end
    end
  end

  assign allowed_seq = taken_first_q ? request_seq_q : topo_seq_q;

  // sequence at the first word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seq_q <= '0;
    end else if (send_fire && sent_words_q == '0) begin
      first_seq_q <= seq_shown;
    end
  end

  assign sent_last = send_fire && mac_word_o.last;
  assign queue_waits = queue_valid_i && !queue_ready_o && !sending_q;
  assign queue_behind = queue_valid_i && sending_q;
  assign flag_load = send_fire && (count_q == FlagLoad);
  assign queue_shown = mac_valid_o && !sending_q;
  assign urgent_offered = queue_valid_i && queue_urgent_i && !queue_open_q;
  assign seq_on_mac = sending_q && (sent_words_q == WordsBeforeSeq);
  assign seq_word = {16'h0000, first_seq_q[7:0], first_seq_q[15:8]};

  `LRS_ASSERT(ContinuityFrameLength, sent_last |-> sent_words_q == WordsBeforeLast, clk_i, rst_ni)
  `LRS_ASSERT(QueueHeldUntilTaken, queue_waits |=> queue_valid_i && $stable(queue_word_i), clk_i,
              rst_ni)
  `LRS_ASSERT(QueueWithdrawnWhole, queue_behind |=> !queue_valid_i || $stable(queue_word_i), clk_i,
              rst_ni)
  `LRS_ASSERT(FlagFollowsDeaf, flag_load |=> data_q[FlagBit] == $past(deaf_q && watch), clk_i,
              rst_ni)
  `LRS_ASSERT(SeqFromFirstWord, seq_on_mac |-> mac_word_o.data == seq_word, clk_i, rst_ni)
  `LRS_ASSERT(EchoGoesAhead,
              echo_wait_q && !taken_first_q && sending_allowed && queue_shown && !queue_urgent_i
              |-> queue_open_q || offer_q,
              clk_i, rst_ni)
  `LRS_ASSERT(EchoAtOnce, echo_wait_q && !taken_first_q && between && !queue_urgent_i |-> start,
              clk_i, rst_ni)
  `LRS_ASSERT(EchoYieldsToUrgent, echo_wait_q && start && !owed_q |-> !urgent_offered, clk_i,
              rst_ni)
  `LRS_ASSERT(NonUrgentBehindEcho,
              echo_wait_q && !taken_first_q && queue_fire && !queue_open_q |-> queue_urgent_i,
              clk_i, rst_ni)
  `LRS_ASSERT(EchoBehindWaitingFrame,
              echo_wait_q && taken_first_q && queue_valid_i && start |-> owed_q, clk_i, rst_ni)
  `LRS_ASSERT(EchoNotBeforeTakenFrame, taken_waits && start |=> echo_q, clk_i, rst_ni)
  `LRS_ASSERT(OldSeqBeforeTakenFrame,
              first_fire && taken_seen |=> shown_seq_q == $past(allowed_seq), clk_i, rst_ni)
  `LRS_ASSERT(SeqFromEngine, first_fire && !taken_seen |=> shown_seq_q == $past(topo_seq_i), clk_i,
              rst_ni)
`endif

  `LRS_ASSERT(AbortInsideFrame, queue_fire && queue_word_i.abort |-> queue_open_q, clk_i, rst_ni)
  `LRS_ASSERT(NoSendInsideQueuedFrame, sending_q |-> !queue_open_q, clk_i, rst_ni)
  `LRS_ASSERT(OwedGoesAhead,
              owed_q && sending_allowed && mac_valid_o && !sending_q |-> queue_open_q || offer_q,
              clk_i, rst_ni)
  `LRS_ASSERT(MacHeld, mac_valid_o && !mac_ready_i |=> mac_valid_o && $stable(mac_word_o), clk_i,
              rst_ni)
  `LRS_ASSERT(FrameNeverCut, sending_q && !send_fire |=> sending_q, clk_i, rst_ni)
  `LRS_ASSERT(IdleBounded, idle_q <= IdleDue, clk_i, rst_ni)
  `LRS_ASSERT(QuietBounded, quiet_q <= QuietLimit, clk_i, rst_ni)
  `LRS_ASSERT(ErrorsBounded, errors_q <= ErrorsLimit, clk_i, rst_ni)
  `LRS_ASSERT(WordRestartsQuiet, watch && rx_word_i |=> quiet_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(DeafEndsOnGoodFrame, rx_end_i && rx_good |=> !deaf_q, clk_i, rst_ni)
  `LRS_ASSERT(DeafHasCause, $rose(deaf_q) |-> $past(watch && silence_due), clk_i, rst_ni)
  `LRS_ASSERT(DeafAfterQuiet, watch && quiet_q == QuietLimit && !rx_word_i |=> deaf_q, clk_i,
              rst_ni)
  `LRS_ASSERT(FlaggedOnContinuity, $changed(flagged_q) |-> $past(continuity_end || !watch), clk_i,
              rst_ni)
  `LRS_ASSERT(MatchCountBounded, match_count_q <= match_count_t'(SeqWords), clk_i, rst_ni)
  `LRS_ASSERT(NeighbourOnContinuityEnd, nbr_valid_o |-> $past(rx_end_i && rx_good && match_q),
              clk_i, rst_ni)
  `LRS_ASSERT(NeighbourOnEveryContinuityFrame, continuity_end |=> nbr_valid_o, clk_i, rst_ni)
  `LRS_ASSERT(NeighbourWithFlag, nbr_valid_o |-> flagged_q == $past(flag_q) || !$past(watch),
              clk_i, rst_ni)
  `LRS_ASSERT(EndIsWord, rx_end_i |-> rx_word_i, clk_i, rst_ni)
  `LRS_ASSERT(TakenAfterFrame, rx_taken_i |-> rx_pending_q && !rx_word_i, clk_i, rst_ni)
  `LRS_ASSERT(HeardAgainWhileBusy, $fell(silent_o) && watch |-> rx_busy_o, clk_i, rst_ni)
  `LRS_ASSERT(DeafAfterErrors,
              watch && rx_end_i && rx_bad && errors_q == ErrorsLimit - 1'b1 |=> deaf_q, clk_i,
              rst_ni)
  `LRS_ASSERT_KNOWN(InputsKnown, {enable_i, run_i, link_i, tick_us_i, echo_i, queue_valid_i,
                                  queue_pending_i, queue_urgent_i, mac_ready_i, rx_word_i, rx_end_i,
                                  rx_taken_i}, clk_i, rst_ni)
  `LRS_ASSERT(SeqKnown, first_fire |-> !$isunknown(topo_seq_i), clk_i, rst_ni)
  `LRS_ASSERT(QueueWordKnown, queue_valid_i |-> !$isunknown(queue_word_i), clk_i, rst_ni)
  `LRS_ASSERT(RxEndKnown, rx_end_i |-> !$isunknown({rx_data_i, rx_err_i}), clk_i, rst_ni)

endmodule
