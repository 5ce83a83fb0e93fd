// Drop window properties, bound into lrs_ring_window
//
// A shadow window per ring port follows the rules of the interface specification in microsecond
// ticks: it opens on a request, stays open while a hold or request is present and for W ticks
// after the last one, keeps its stop time after it closes, and is retired on the 256th tick after
// closing. The properties compare the windows of lrs_ring_window with it.
module lrs_ring_window_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            enable_i,
    input logic                            tick_us_i,
    input logic         [            31:0] time_i,
    input logic         [            15:0] margin_us_i,
    input logic         [NumRingPorts-1:0] open_i,
    input logic         [NumRingPorts-1:0] busy_i,
    input drop_window_t [NumRingPorts-1:0] window_o,
    // window countdowns, read by the induction lemma only
    input logic         [NumRingPorts-1:0][15:0] count_q
);

  localparam int unsigned RetireUs = 256;

  typedef logic [16:0] ticks_t;

  drop_window_t [NumRingPorts-1:0] s_window_q, s_window_d;
  ticks_t [NumRingPorts-1:0] idle_q, idle_d, margin_q, margin_d;
  logic [NumRingPorts-1:0][8:0] closed_q, closed_d;

  always_comb begin
    s_window_d = s_window_q;
    idle_d = idle_q;
    margin_d = margin_q;
    closed_d = closed_q;
    for (int p = 0; p < NumRingPorts; p++) begin
      if (!s_window_q[p].active) begin
        if (open_i[p]) begin
          s_window_d[p].valid = 1'b1;
          s_window_d[p].active = 1'b1;
          s_window_d[p].start = time_i;
          idle_d[p] = '0;
          margin_d[p] = ticks_t'(margin_us_i);
        end else if (s_window_q[p].valid && tick_us_i) begin
          closed_d[p] = closed_q[p] + 1'b1;
          if (closed_d[p] == 9'(RetireUs)) begin
            s_window_d[p].valid = 1'b0;
          end
        end
      end else if (busy_i[p] || open_i[p]) begin
        idle_d[p] = '0;
        margin_d[p] = ticks_t'(margin_us_i);
      end else if (idle_q[p] + ticks_t'(tick_us_i) >= margin_q[p]) begin
        s_window_d[p].active = 1'b0;
        s_window_d[p].stop = time_i;
        closed_d[p] = '0;
      end else begin
        idle_d[p] = idle_q[p] + ticks_t'(tick_us_i);
      end
    end
    if (!enable_i) begin
      s_window_d = '0;
      idle_d = '0;
      margin_d = '0;
      closed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_window_q <= '0;
      idle_q <= '0;
      margin_q <= '0;
      closed_q <= '0;
    end else begin
      s_window_q <= s_window_d;
      idle_q <= idle_d;
      margin_q <= margin_d;
      closed_q <= closed_d;
    end
  end

  // checks
  logic closed_early, open_late, times_wrong, valid_wrong;
  always_comb begin
    closed_early = 1'b0;
    open_late = 1'b0;
    times_wrong = 1'b0;
    valid_wrong = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      closed_early |= s_window_q[p].active && !window_o[p].active;
      open_late |= window_o[p].active && !s_window_q[p].active;
      valid_wrong |= window_o[p].valid != s_window_q[p].valid;
      times_wrong |= s_window_q[p].valid && (window_o[p].start != s_window_q[p].start
          || (!s_window_q[p].active && window_o[p].stop != s_window_q[p].stop));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      window_kept_open : assert (!closed_early);
      window_closed_on_time : assert (!open_late);
      window_times : assert (!times_wrong);
      window_retired : assert (!valid_wrong);
    end
  end

  // Lemma for the induction: each countdown holds what the shadow has left.
  logic count_apart;
  always_comb begin
    count_apart = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      if (s_window_q[p].active) begin
        count_apart |= !s_window_q[p].valid;
        count_apart |= idle_q[p] >= margin_q[p] && margin_q[p] != '0;
        count_apart |= ticks_t'(count_q[p]) != margin_q[p] - idle_q[p] && margin_q[p] != '0;
        count_apart |= margin_q[p] == '0 && (count_q[p] != '0 || idle_q[p] != '0);
        count_apart |= margin_q[p] > ticks_t'(16'hFFFF);
      end else if (s_window_q[p].valid) begin
        count_apart |= closed_q[p] >= 9'(RetireUs);
        count_apart |= count_q[p] != 16'(RetireUs) - 16'(closed_q[p]);
      end else begin
        count_apart |= count_q[p] != '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      lemma_window_count : assert (!count_apart);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_window_kept_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !closed_early)
  else $error("%m: drop window closed before its margin ran out");
  a_window_closed_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_late)
  else $error("%m: drop window open without a request, or past its margin");
  a_window_times :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !times_wrong)
  else $error("%m: drop window start or stop time differs from the rules");
  a_window_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_wrong)
  else $error("%m: drop window retired at the wrong time");
`endif

endmodule
