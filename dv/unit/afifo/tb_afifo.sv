// Testbench for the asynchronous FIFO: random traffic with per-side resets
`timescale 1ns / 1ps

module tb_afifo;

  // verilator lint_off BLKSEQ
  // The monitors update the scoreboard in place at each edge.
  // verilator lint_off ZERODLY
  // Clock periods and reset times are random, so their delays are not constants.

  localparam int unsigned Width = 32;
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth) + 1;
  localparam int unsigned SyncWindow = 3;  // edges before a side sees the other side's reset
  localparam int unsigned NumEpisodes = 1000;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned StallLimit = 20_000;

  // clocks
  realtime wperiod, rperiod;
  logic wclk = 1'b0, rclk = 1'b0;
  logic wrst_n = 1'b1, rrst_n = 1'b1;

  // DUT ports
  logic in_valid, in_ready, out_valid, out_ready;
  logic [Width-1:0] in_data, out_data;
  logic [PtrW-1:0] wr_free, rd_count;
  logic wr_held, rd_held;

  lrs_afifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .wclk_i     (wclk),
      .wrst_ni    (wrst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .wr_free_o  (wr_free),
      .wr_held_o  (wr_held),
      .rclk_i     (rclk),
      .rrst_ni    (rrst_n),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .rd_count_o (rd_count),
      .rd_held_o  (rd_held)
  );

  // scoreboard state
  realtime push_time [$];  // indexed by sequence number
  realtime hold_start[$];  // write side, each rise of wr_held
  realtime wrst_fall, rrst_fall;
  int unsigned next_seq;  // next word the writer offers
  int unsigned expected;  // next word the reader should see
  int unsigned pops, drops, errors;
  int unsigned wrst_count, rrst_count, both_count;
  int unsigned first_push_checks, first_pop_checks;
  int unsigned window_pushes, window_pops;
  int unsigned p_valid, p_ready;
  bit traffic_on, force_valid, force_ready;
  bit w_held_prev, r_held_prev;
  longint unsigned wcycles;
  int unsigned stall;

  initial begin
    string dump_file;
    if ($value$plusargs("dump=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb_afifo);
    end
  end

  initial begin
    int ppm;
    int wfast;
    ppm = int'($urandom_range(200)) - 100;
    if (!$value$plusargs("wfast=%d", wfast)) wfast = int'($urandom_range(1));
    if (wfast != 0) begin
      wperiod = 15.625;
      rperiod = 20.0 * (1.0 + ppm * 1.0e-6);
    end else begin
      wperiod = 20.0 * (1.0 + ppm * 1.0e-6);
      rperiod = 15.625;
    end
    $display("tb_afifo: write period %0.6f ns, read period %0.6f ns", wperiod, rperiod);
  end

  initial begin
    #(3.1);
    forever #(wperiod / 2) wclk = ~wclk;
  end

  initial begin
    #($urandom_range(9000) / 1000.0);
    forever #(rperiod / 2) rclk = ~rclk;
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_afifo: %s", msg);
  endfunction

  // first hold start after time t, or -1
  function automatic realtime hold_after(realtime t);
    for (int i = hold_start.size() - 1; i >= 0; i--) begin
      if (hold_start[i] <= t) begin
        return (i + 1 < hold_start.size()) ? hold_start[i+1] : -1.0;
      end
    end
    return (hold_start.size() > 0) ? hold_start[0] : -1.0;
  endfunction

  // writer and write-side monitor
  always @(posedge wclk) begin
    wcycles++;
    if (wcycles > WatchdogCycles) $fatal(1, "tb_afifo: watchdog after %0d write cycles", wcycles);

    if (!wrst_n && in_ready) fail("in_ready high during write reset");

    if (wr_held && !w_held_prev) hold_start.push_back($realtime);
    if (!wr_held && w_held_prev) begin
      if (wr_free != PtrW'(Depth)) fail($sformatf("wr_free %0d after release", wr_free));
      if (in_valid) begin
        first_push_checks++;
        if (!in_ready) fail("first write after release refused");
      end
    end

    if (in_valid && in_ready) begin
      if (!wrst_n || wr_held) fail("push accepted while write side held");
      if (!rrst_n) begin
        window_pushes++;
        if ($realtime - rrst_fall > SyncWindow * wperiod) fail("push accepted in read reset");
      end
      if (in_data != next_seq) fail("writer data mismatch");
      push_time.push_back($realtime);
      next_seq++;
    end
    w_held_prev <= wr_held;

    in_valid <= force_valid || (traffic_on && ($urandom_range(99) < p_valid));
    in_data <= (in_valid && in_ready) ? next_seq : in_data;
  end

  initial in_data = '0;

  // reader and read-side monitor
  always @(posedge rclk) begin
    if (!rrst_n && out_valid) fail("out_valid high during read reset");
    if (rd_held && out_valid) fail("out_valid while read side held");
    if (rd_held && rd_count != '0) fail("rd_count nonzero while read side held");
    if (rd_count > PtrW'(Depth)) fail($sformatf("rd_count %0d over depth", rd_count));
    if (out_valid != (rd_count != '0)) fail("out_valid disagrees with rd_count");
    if (!rd_held && r_held_prev && out_ready) first_pop_checks++;

    if (out_valid && out_ready) begin
      realtime hold_time;
      int unsigned word;
      word = out_data;
      pops++;
      stall = 0;
      if (!wrst_n) begin
        window_pops++;
        if ($realtime - wrst_fall > SyncWindow * rperiod) fail("pop accepted in write reset");
      end
      if (word >= next_seq) begin
        fail($sformatf("popped %0d, never written", word));
      end else if (word < expected) begin
        fail($sformatf("popped %0d again, expected %0d", word, expected));
      end else begin
        // A word pushed before a write-side hold is gone once the read side has had time to
        // see that hold's reset.
        hold_time = hold_after(push_time[word]);
        if (hold_time >= 0 && $realtime > hold_time + SyncWindow * rperiod) begin
          fail($sformatf("popped %0d from before a reset", word));
        end
        // a gap needs a write-side hold between its last word and this one
        if (word != expected) begin
          realtime gap_hold;
          gap_hold = hold_after(push_time[word-1]);
          if (gap_hold < 0 || gap_hold > push_time[word]) begin
            fail($sformatf("words %0d to %0d lost without a reset", expected, word - 1));
          end
          drops += word - expected;
        end
        expected = word + 1;
      end
    end else if (expected < next_seq) begin
      stall++;
      if (stall > StallLimit) $fatal(1, "tb_afifo: no word read for %0d cycles", stall);
    end

    r_held_prev <= rd_held;
    out_ready   <= force_ready || ($urandom_range(99) < p_ready);
  end

  // resets
  task automatic pulse_wrst();
    int unsigned cycles;
    cycles = $urandom_range(1, 6);
    // assert between write edges so the monitors sample a settled value
    @(negedge wclk);
    #(wperiod * $urandom_range(5, 45) / 100.0);
    wrst_n = 1'b0;
    wrst_fall = $realtime;
    repeat (cycles) @(posedge wclk);
    #(0.3) wrst_n = 1'b1;
  endtask

  task automatic pulse_rrst();
    int unsigned cycles;
    cycles = $urandom_range(1, 6);
    @(negedge rclk);
    #(rperiod * $urandom_range(5, 45) / 100.0);
    rrst_n = 1'b0;
    rrst_fall = $realtime;
    repeat (cycles) @(posedge rclk);
    #(0.3) rrst_n = 1'b1;
  endtask

  task automatic wait_settled();
    do begin
      repeat (4) @(posedge wclk);
    end while (wr_held || rd_held || !wrst_n || !rrst_n);
  endtask

  task automatic new_phase();
    int unsigned rates[4] = '{10, 50, 90, 100};
    p_valid = rates[$urandom_range(3)];
    p_ready = rates[$urandom_range(3)];
  endtask

  initial begin
    in_valid = 1'b0;
    out_ready = 1'b0;
    traffic_on = 1'b0;
    force_valid = 1'b0;
    force_ready = 1'b0;
    p_valid = 50;
    p_ready = 50;

    // power-up, sides released at different times
    #(1.0);
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    wrst_fall = $realtime;
    rrst_fall = $realtime;
    #(25.0);
    fork
      begin
        repeat ($urandom_range(2, 10)) @(posedge wclk);
        #(0.3) wrst_n = 1'b1;
      end
      begin
        repeat ($urandom_range(2, 10)) @(posedge rclk);
        #(0.3) rrst_n = 1'b1;
      end
    join
    wait_settled();
    traffic_on = 1'b1;

    for (int episode = 0; episode < NumEpisodes; episode++) begin
      int unsigned scenario;
      new_phase();
      #($urandom_range(300, 4000) * 1.0);

      // keep both sides busy across the reset so the first cycle after it is exercised
      force_valid = 1'($urandom_range(1));
      force_ready = 1'($urandom_range(1));
      #($urandom_range(0, 20000) / 1000.0);

      scenario = $urandom_range(10);
      case (scenario)
        0, 1, 2: begin
          wrst_count++;
          pulse_wrst();
        end
        3, 4, 5: begin
          rrst_count++;
          pulse_rrst();
        end
        6: begin
          both_count++;
          fork
            pulse_wrst();
            begin
              #($urandom_range(0, 60000) / 1000.0);
              pulse_rrst();
            end
          join
        end
        7: begin
          // read reset while the write side's handshake runs
          both_count++;
          pulse_wrst();
          repeat ($urandom_range(1, 12)) @(posedge rclk);
          pulse_rrst();
        end
        8: begin
          // write reset while the read side's handshake runs
          both_count++;
          pulse_rrst();
          repeat ($urandom_range(1, 12)) @(posedge wclk);
          pulse_wrst();
        end
        9: begin
          // Write reset just after the write side has cleared for a read reset, while the read
          // side may still see the old write pointer.
          both_count++;
          pulse_rrst();
          wait (dut.w_ack_q);
          repeat ($urandom_range(2)) @(posedge wclk);
          pulse_wrst();
        end
        default: begin
          // the same with the sides swapped
          both_count++;
          pulse_wrst();
          wait (dut.r_ack_q);
          repeat ($urandom_range(2)) @(posedge rclk);
          pulse_rrst();
        end
      endcase
      wait_settled();
      force_valid = 1'b0;
      force_ready = 1'b0;
    end

    // drain
    traffic_on = 1'b0;
    p_ready = 100;
    repeat (200) @(posedge rclk);

    if (expected != next_seq) begin
      realtime tail_hold;
      tail_hold = hold_after(push_time[next_seq-1]);
      if (tail_hold < 0) fail($sformatf("%0d words never read", next_seq - expected));
    end
    if (first_push_checks == 0) fail("no write in the first cycle after a release was tried");
    if (first_pop_checks == 0) fail("no read in the first cycle after a release was tried");
    if (pops < 1000) fail($sformatf("only %0d words read", pops));

    $display("tb_afifo: %0d written, %0d read, %0d dropped at resets", next_seq, pops, drops);
    $display(
        "tb_afifo: resets: %0d write, %0d read, %0d both; %0d pushes and %0d pops in a sync window",
        wrst_count, rrst_count, both_count, window_pushes, window_pops);
    $display("tb_afifo: first-cycle checks: %0d writes, %0d reads", first_push_checks,
             first_pop_checks);
    if (errors != 0) $fatal(1, "tb_afifo: FAILED with %0d errors", errors);
    $display("tb_afifo: PASSED");
    $finish;
  end

endmodule
