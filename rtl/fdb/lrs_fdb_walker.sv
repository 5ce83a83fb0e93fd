// Set walker for the reset clear, the scrub passes and aging
//
// After reset the walker writes every set to zero, one set a cycle, while the table holds its
// ports off. Later it issues one scrub read a set in idle pipeline slots, from set 0 to the last
// set, whenever a flush is outstanding or an aging period has begun. A pass that starts with an
// aging period pending also ages, and a new pass starts only after the last set of the previous
// one has been written back, so the epoch state sees clean pass boundaries.
module lrs_fdb_walker
  import lrs_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            scrub_needed_i,
    input  logic            tick_us_i,
    input  logic     [19:0] age_period_i,
    input  logic            issue_i,
    input  logic            pass_end_i,
    output logic            init_busy_o,
    output logic            want_o,
    output logic            urgent_o,
    output fdb_set_t        set_o,
    output logic            last_o,
    output logic            aging_o,
    output logic            pass_start_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned WaitW = 4;
  localparam fdb_set_t LastSet = fdb_set_t'(FdbSets - 1);
  localparam int unsigned UsW = 10;
  localparam logic [UsW-1:0] LastUs = UsW'(999);

  logic init_q;
  fdb_set_t set_q;
  logic active_q, issued_all_q;
  logic [WaitW-1:0] wait_q;
  logic [UsW-1:0] us_q;
  logic [19:0] ms_q;
  logic age_due_q, aging_q;
  logic aging_on, ms_tick, period_end;

  assign init_busy_o = init_q;
  assign set_o = set_q;
  assign last_o = (set_q == LastSet);
  assign want_o = !init_q && (active_q ? !issued_all_q : (scrub_needed_i || age_due_q));
  assign pass_start_o = issue_i && !active_q;
  assign aging_o = active_q ? aging_q : age_due_q;

  // aging period
  // A period ends on the millisecond that reaches the period, so a period written lower than
  // the time already run ends the current one at the next millisecond.
  assign aging_on = (age_period_i != '0);
  assign ms_tick = tick_us_i && (us_q == LastUs);
  assign period_end = aging_on && ms_tick && (ms_q >= age_period_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_q <= '0;
      ms_q <= '0;
      age_due_q <= 1'b0;
      aging_q <= 1'b0;
    end else begin
      if (!aging_on) begin
        us_q <= '0;
        ms_q <= '0;
      end else if (tick_us_i) begin
        us_q <= ms_tick ? '0 : us_q + 1'b1;
        if (ms_tick) begin
          ms_q <= period_end ? '0 : ms_q + 1'b1;
        end
      end

      // A pass that is already running keeps aging when aging is turned off, but a pending
      // one is dropped.
      if (pass_start_o) begin
        aging_q <= age_due_q;
      end
      age_due_q <= aging_on && ((age_due_q && !pass_start_o) || period_end);
    end
  end

  // Requests and software commands go first, but after this many lost slots the walker takes
  // the next one, so a pass ends even under a steady request stream.
  assign urgent_o = (wait_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      set_q <= '0;
      active_q <= 1'b0;
      issued_all_q <= 1'b0;
      wait_q <= '0;
    end else begin
      // reset clear
      if (init_q) begin
        set_q <= set_q + 1'b1;
        if (set_q == LastSet) begin
          init_q <= 1'b0;
        end
      end

      // scrub pass
      if (issue_i) begin
        set_q <= set_q + 1'b1;
        active_q <= 1'b1;
        if (set_q == LastSet) begin
          issued_all_q <= 1'b1;
        end
      end
      if (pass_end_i) begin
        active_q <= 1'b0;
        issued_all_q <= 1'b0;
      end

      // slot starvation count
      if (!want_o || issue_i) begin
        wait_q <= '0;
      end else if (!urgent_o) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  `LRS_ASSERT(a_issue_wanted, issue_i |-> want_o, clk_i, rst_ni)
  `LRS_ASSERT(a_end_in_pass, pass_end_i |-> active_q && issued_all_q, clk_i, rst_ni)
  `LRS_ASSERT(a_start_at_zero, pass_start_o |-> set_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(a_us_bounded, us_q <= LastUs, clk_i, rst_ni)

endmodule
