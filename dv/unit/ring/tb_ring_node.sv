// One ring engine with its checker and the request side of a frame generator
module tb_ring_node
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
  import tb_ring_pkg::*;
#(
    parameter string Name = "engine",
    parameter int    Early = 8,
    parameter int    Late = 16
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  longint                          cycle_i,
    input  ring_cfg_t                       cfg_i,
    input  logic                            tick_us_i,
    input  logic         [NumRingPorts-1:0] link_i,
    input  logic         [NumRingPorts-1:0] rx_busy_i,
    input  logic                            rx_valid_i,
    input  port_id_t                        rx_port_i,
    input  ring_fields_t                    rx_i,
    input  logic         [            31:0] rx_tstamp_i,
    input  logic                            gen_free_i,
    input  int                              accept_delay_i,
    input  logic                            take_i,          // generator ready whatever is due
    output logic                            tx_valid_o,
    output logic                            tx_ready_o,
    output ring_tx_req_t                    tx_o,
    output port_state_e  [NumRingPorts-1:0] state_o,
    output logic                            flush_o,
    output logic         [NumRingPorts-1:0] window_open_o,
    output logic         [NumRingPorts-1:0] window_wait_o,
    output ring_seq_t                       topo_seq_o,
    output logic         [NumRingPorts-1:0] echo_o,
    input  logic         [NumRingPorts-1:0] nbr_valid_i,
    input  ring_seq_t    [NumRingPorts-1:0] nbr_seq_i,
    output ring_status_t                    status_o,
    output ring_events_t                    events_o,
    output ring_irq_t                       irq_o
);

  // verilator lint_off BLKSEQ

  ring_engine_checker chk;
  bit allow;
  int wait_cycles, delay;
  logic ready_q;

  assign tx_ready_o = ready_q || take_i;

  initial begin
    chk = new(Name, Early, Late);
    ready_q = 1'b0;
    allow = 0;
    wait_cycles = 0;
    delay = 0;
  end

  lrs_ring dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .tick_us_i    (tick_us_i),
      .time_i       (cycle_i[31:0]),
      .link_i       (link_i),
      .rx_busy_i    (rx_busy_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i),
      .rx_i         (rx_i),
      .rx_tstamp_i  (rx_tstamp_i),
      .tx_valid_o   (tx_valid_o),
      .tx_ready_i   (tx_ready_o),
      .tx_o         (tx_o),
      .state_o      (state_o),
      .flush_o      (flush_o),
      .window_open_o(window_open_o),
      .window_wait_o(window_wait_o),
      .topo_seq_o   (topo_seq_o),
      .echo_o       (echo_o),
      .nbr_valid_i  (nbr_valid_i),
      .nbr_seq_i    (nbr_seq_i),
      .status_o     (status_o),
      .events_o     (events_o),
      .irq_o        (irq_o),
      .run_o        ()
  );

  // monitor, inputs first in the order the engine takes them
  always @(posedge clk_i) begin
    if (!rst_ni) chk.on_reset(cycle_i);
    else chk.on_config(cfg_i, cycle_i);
    chk.on_link(link_i, cycle_i);
    chk.on_busy(rx_busy_i);
    if (rx_valid_i) chk.on_rx(int'(rx_port_i), rx_i, rx_tstamp_i, cycle_i);
    if (nbr_valid_i != '0) chk.on_continuity(nbr_valid_i, '{nbr_seq_i[0], nbr_seq_i[1]}, cycle_i);
    if (tick_us_i) chk.on_tick(cycle_i);
    chk.end_inputs(cycle_i);
    allow = chk.tx_cycle(tx_valid_o, tx_ready_o, tx_o, cycle_i);
    chk.observe(flush_o, window_open_o, irq_o, events_o, cycle_i);
    chk.record(status_o, state_o, link_i, window_wait_o, topo_seq_o);
    chk.end_cycle();
  end

  // +ring_trace=<name> logs one engine's requests and pulses
  string trace_name;
  bit trace;
  initial begin
    trace = $value$plusargs("ring_trace=%s", trace_name) && trace_name == Name;
    #1 chk.trace = trace;
  end

  always @(posedge clk_i) begin
    if (trace && rst_ni) begin
      if (tx_valid_o && tx_ready_o) $display("%s %0d: taken %s", Name, cycle_i, req_str(tx_o));
      if (flush_o) $display("%s %0d: flush", Name, cycle_i);
      if (window_open_o != '0) $display("%s %0d: window %b", Name, cycle_i, window_open_o);
      if (irq_o != '0) $display("%s %0d: irq %b", Name, cycle_i, irq_o);
      if (rx_valid_i)
        $display(
            "%s %0d: received on %0d %s seq %0d topo %0d close %0d flags %02h",
            Name,
            cycle_i,
            rx_port_i,
            rx_i.kind.name(),
            rx_i.seq,
            rx_i.topo_seq,
            rx_i.close_seq,
            rx_i.flags
        );
      for (int p = 0; p < 2; p++)
        if (nbr_valid_i[p]) $display("%s %0d: continuity on %0d topo %0d", Name, cycle_i, p,
                                     nbr_seq_i[p]);
      if (echo_o != '0) $display("%s %0d: echo %b", Name, cycle_i, echo_o);
      if (window_wait_o != $past(window_wait_o))
        $display("%s %0d: window wait %b", Name, cycle_i, window_wait_o);
      if (link_i != $past(link_i)) $display("%s %0d: link %b", Name, cycle_i, link_i);
      if (state_o != $past(state_o))
        $display("%s %0d: state %s %s", Name, cycle_i, state_o[0].name(), state_o[1].name());
      if (status_o.state != $past(status_o.state) || status_o.held != $past(status_o.held))
        $display("%s %0d: status %s held %b", Name, cycle_i, status_o.state.name(), status_o.held);
      if (tick_us_i && chk.model.ticks % 50 == 0)
        $display("%s %0d: model tick %0d", Name, cycle_i, chk.model.ticks);
    end
  end

  // generator acceptance, after a random delay once the checker has matched the request
  always @(negedge clk_i) begin
    if (tx_ready_o || !tx_valid_o) begin
      ready_q = 1'b0;
      wait_cycles = 0;
      delay = (accept_delay_i > 0) ? $urandom_range(accept_delay_i) : 0;
    end else if (allow && gen_free_i) begin
      if (wait_cycles >= delay) ready_q = 1'b1;
      else wait_cycles++;
    end
  end

  // interface rules
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!$isunknown({tx_valid_o, flush_o, window_open_o, window_wait_o, echo_o, irq_o,
                           events_o}))
      else chk.fail("control output unknown");
      if (tx_valid_o) begin
        assert (!$isunknown(tx_o))
        else chk.fail("request unknown while valid");
      end
    end
  end

  // The register file shows the engine's state as soon as the link is up, so a port must already
  // read Blocking in the cycle its link comes up.
  logic [1:0] link_before = '0;

  always @(posedge clk_i) begin
    if (rst_ni && chk.model.enabled) begin
      for (int p = 0; p < 2; p++) begin
        if (link_i[p] && !link_before[p]) begin
          if (state_o[p] == PORT_BLOCKING) chk.pass();
          else
            chk.fail($sformatf("port %0d %s in the cycle its link came up", p, state_o[p].name()));
        end
      end
    end
    link_before = link_i;
  end

  // A report with flag bit 3 is taken only while its port is Disabled and no frame arrives there,
  // and it may be withdrawn or changed as soon as either stops holding.
  function automatic bit flagged_gate(ring_tx_req_t r);
    int p;
    p = int'(r.port) & 1;
    return r.kind == RING_LINK_DOWN && r.flags[FlagUnknown] && (link_i[p] || rx_busy_i[p]);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && tx_valid_o && tx_ready_o && tx_o.kind == RING_LINK_DOWN &&
        tx_o.flags[FlagUnknown]) begin
      if (flagged_gate(tx_o))
        chk.fail($sformatf("%s taken while port %0d is %s", req_str(tx_o), tx_o.port & 8'd1,
                           link_i[tx_o.port&8'd1] ? "up" : "receiving a frame"));
      else chk.pass();
    end
  end

  // Every flush asks each ring port whose link is up for a continuity frame, no earlier than the
  // cycle after the flush, so that the frame follows the data frames taken before it. Each echo
  // must belong to a flush within the lag.
  localparam int EchoLagMin = 1;
  localparam int EchoLagMax = 16;
  longint flush_at[$];
  logic [1:0] flush_up[$];
  longint echo_at[2][$];
  int echo_lags[EchoLagMax+1];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_at.delete();
      flush_up.delete();
      echo_at[0].delete();
      echo_at[1].delete();
    end else begin
      if (flush_o) begin
        flush_at.push_back(cycle_i);
        flush_up.push_back(link_i);
      end
      for (int p = 0; p < 2; p++) begin
        if (!echo_o[p]) continue;
        echo_at[p].push_back(cycle_i);
        begin
          int lag;
          lag = -1;
          foreach (flush_at[i])
            if (cycle_i - flush_at[i] >= EchoLagMin && cycle_i - flush_at[i] <= EchoLagMax)
              lag = int'(cycle_i - flush_at[i]);
          if (lag < 0) chk.fail($sformatf("echo on port %0d with no flush %0d to %0d cycles before",
                                          p, EchoLagMin, EchoLagMax));
          else begin
            chk.pass();
            echo_lags[lag]++;
          end
        end
      end

      // a flush whose time is up must have had its echoes
      while (flush_at.size() > 0 && cycle_i - flush_at[0] > EchoLagMax) begin
        for (int p = 0; p < 2; p++) begin
          bit found;
          found = 0;
          foreach (echo_at[p][i])
            if (echo_at[p][i] - flush_at[0] >= EchoLagMin &&
                echo_at[p][i] - flush_at[0] <= EchoLagMax)
              found = 1;
          if (flush_up[0][p] && !found)
            chk.fail($sformatf("no echo on port %0d for the flush at %0d", p, flush_at[0]));
          else if (flush_up[0][p]) chk.pass();
        end
        void'(flush_at.pop_front());
        void'(flush_up.pop_front());
      end
      for (int p = 0; p < 2; p++)
        while (echo_at[p].size() > 0 && cycle_i - echo_at[p][0] > 2 * EchoLagMax)
          void'(echo_at[p].pop_front());
    end
  end

  // a request not taken stays as it is, except a flagged report that the gate above stops
  logic waiting_q = 1'b0;
  ring_tx_req_t waiting_req;

  always @(posedge clk_i) begin
    if (rst_ni && cfg_i.enable && waiting_q && !flagged_gate(waiting_req)) begin
      if (tx_valid_o && tx_o == waiting_req) chk.pass();
      else chk.fail($sformatf("request %s withdrawn or changed before it was taken",
                              req_str(waiting_req)));
    end
    waiting_q = rst_ni && cfg_i.enable && tx_valid_o && !tx_ready_o;
    waiting_req = tx_o;
  end

endmodule
