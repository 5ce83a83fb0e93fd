// Egress unit testbench: a ring port and a local port side by side
module tb_egress;

  localparam int unsigned MaxCycles = 2_000_000;

  logic clk;
  logic [1:0] done;
  int errors[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_egress_env #(
      .Port(0)
  ) ring_port (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_egress_env #(
      .Port(3)
  ) local_port (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // cycle watchdog
  initial begin
    int cycles;
    cycles = 0;
    while (done !== 2'b11) begin
      @(posedge clk);
      cycles++;
      if (cycles >= MaxCycles) begin
        $fatal(1, "watchdog: %0d cycles without finishing", cycles);
      end
    end
    if (errors[0] + errors[1] != 0) begin
      $fatal(1, "FAIL: %0d errors", errors[0] + errors[1]);
    end
    $display("PASSED: tb_egress after %0d cycles", cycles);
    $finish;
  end

endmodule
