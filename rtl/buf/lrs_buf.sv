// Shared cell data RAM
//
// Eleven requesters share one single-port RAM of 16,384 words. A round-robin arbiter grants one
// request per cycle, and the granted request is registered and applied to the RAM in the next
// cycle. Read data comes back from the RAM wrapper two cycles after that, so rvalid_o follows the
// grant by BufReadLatency cycles.
module lrs_buf
  import lrs_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic     [NumBufReq-1:0] req_i,
    input  buf_req_t [NumBufReq-1:0] req_data_i,
    output logic     [NumBufReq-1:0] gnt_o,
    output logic     [NumBufReq-1:0] rvalid_o,
    output logic     [         31:0] rdata_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned RamLatency = 2;
  localparam int unsigned ReadStages = BufReadLatency - 1;

  logic arb_valid;

  logic access_q;
  buf_req_t access_data_d, access_data_q;
  logic [NumBufReq-1:0] access_id_q;

  logic [ReadStages-1:0] read_valid_q;
  logic [ReadStages-1:0][NumBufReq-1:0] read_id_q;

  // arbitration
  lrs_buf_arb #(
      .N(NumBufReq)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .take_i  (1'b1),
      .valid_o (arb_valid),
      .choice_o(gnt_o)
  );

  // registered access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      access_id_q <= '0;
    end else begin
      access_q <= arb_valid;
      access_id_q <= gnt_o;
    end
  end

  always_comb begin
    access_data_d = '0;
    for (int unsigned r = 0; r < NumBufReq; r++) begin
      if (gnt_o[r]) begin
        access_data_d |= req_data_i[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_valid) begin
      access_data_q <= access_data_d;
    end
  end

  // data RAM
  lrs_ram_sp #(
      .Depth(BufWords),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (access_q),
      .we_i   (access_data_q.we),
      .addr_i (access_data_q.addr),
      .wdata_i(access_data_q.wdata),
      .rdata_o(rdata_o)
  );

  // read return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_id_q <= '0;
    end else begin
      read_valid_q[0] <= access_q && !access_data_q.we;
      read_id_q[0] <= access_id_q;
      for (int unsigned i = 1; i < ReadStages; i++) begin
        read_valid_q[i] <= read_valid_q[i-1];
        read_id_q[i] <= read_id_q[i-1];
      end
    end
  end

  assign rvalid_o = read_valid_q[ReadStages-1] ? read_id_q[ReadStages-1] : '0;

  // checks
  if (BufReadLatency != RamLatency + 1) begin : gen_latency_check
    $error("lrs_buf: BufReadLatency must be the RAM latency plus the arbiter register");
  end

`ifndef SYNTHESIS
  logic [NumBufReq-1:0] read_grant;

  always_comb begin
    for (int unsigned r = 0; r < NumBufReq; r++) begin
      read_grant[r] = gnt_o[r] && !req_data_i[r].we;
    end
  end

  // Count the cycles each requester has waited with its request up.
  localparam int unsigned WaitW = $clog2(NumBufReq) + 1;

  logic [NumBufReq-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumBufReq; r++) begin
        wait_q[r] <= (req_i[r] && !gnt_o[r]) ? wait_q[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < NumBufReq; r++) begin : gen_req_checks
    `LRS_ASSERT(ServedWithinEleven, wait_q[r] < WaitW'(NumBufReq), clk_i, rst_ni)
    `LRS_ASSERT(RequestHeld, req_i[r] && !gnt_o[r] |=> req_i[r] && $stable(req_data_i[r]), clk_i,
                rst_ni)
    `LRS_ASSERT(GrantedRequestApplied,
                gnt_o[r] |=> access_q && access_id_q[r] && access_data_q == $past(req_data_i[r]),
                clk_i, rst_ni)
  end

  `LRS_ASSERT(ReadReturnsOnTime, rvalid_o == $past(read_grant, BufReadLatency), clk_i, rst_ni)
`endif

  `LRS_ASSERT(GrantOneHot, $onehot0(gnt_o), clk_i, rst_ni)
  `LRS_ASSERT(ReturnOneHot, $onehot0(rvalid_o), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(RequestKnown, req_i, clk_i, rst_ni)

endmodule
