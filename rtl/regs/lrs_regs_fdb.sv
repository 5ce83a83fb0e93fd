// Forwarding database commands and flushes of the register file
//
// A write of RegFdbCmd captures the address, port and static bit into a request that is held
// until the database takes it, and the command stays busy until its result returns. A read
// result loads RegFdbEntry. A write of RegFdbFlush sends its port mask as a one-cycle request.
module lrs_regs_fdb
  import lrs_pkg::*;
  import lrs_regs_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  reg_addr_t                   addr_i,
    input  logic                        write_i,
    input  logic                        byte0_en_i,
    input  logic         [NumPorts-1:0] pwdata_i,
    input  logic         [        31:0] wdata_i,
    input  mac_addr_t                   fdb_mac_i,
    output logic         [        31:0] entry_word_o,
    output logic         [        31:0] cmd_word_o,
    output logic                        fdb_cpu_valid_o,
    input  logic                        fdb_cpu_ready_i,
    output fdb_cpu_req_t                fdb_cpu_req_o,
    input  logic                        fdb_cpu_done_i,
    input  fdb_cpu_rsp_t                fdb_cpu_rsp_i,
    output logic                        fdb_flush_valid_o,
    output port_mask_t                  fdb_flush_mask_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam logic [1:0] CmdReserved = 2'd3;

  // A read command returns the address that software wrote itself, so it is dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rsp;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_rsp = ^fdb_cpu_rsp_i.entry.mac;

  logic fdb_busy_q, fdb_valid_q;
  fdb_cpu_req_t fdb_req_q;
  fdb_res_e fdb_res_q;
  port_id_t entry_port_q;
  logic entry_static_q, entry_age_q, entry_valid_q;
  epoch_t entry_epoch_q;

  logic flush_valid_q;
  port_mask_t flush_mask_q;

  // FDB commands
  logic fdb_start;

  assign fdb_start = write_i && addr_i == RegFdbCmd && byte0_en_i &&
      pwdata_i[1:0] != CmdReserved && !fdb_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fdb_busy_q <= 1'b0;
      fdb_valid_q <= 1'b0;
      fdb_req_q <= '0;
      fdb_res_q <= FDB_RES_OK;
      entry_port_q <= '0;
      entry_static_q <= 1'b0;
      entry_epoch_q <= '0;
      entry_age_q <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      if (fdb_start) begin
        fdb_busy_q <= 1'b1;
        fdb_valid_q <= 1'b1;
        fdb_req_q <= '{
            cmd: fdb_cmd_e'(pwdata_i[1:0]),
            mac: fdb_mac_i,
            port: entry_port_q,
            is_static: entry_static_q
        };
      end else if (fdb_valid_q && fdb_cpu_ready_i) begin
        fdb_valid_q <= 1'b0;
      end

      // a READ result loads the entry, then a write in the same cycle overrides its own bytes
      if (fdb_cpu_done_i && fdb_busy_q) begin
        fdb_busy_q <= 1'b0;
        fdb_res_q  <= fdb_cpu_rsp_i.res;
        if (fdb_req_q.cmd == FDB_CMD_READ) begin
          entry_port_q <= fdb_cpu_rsp_i.entry.port;
          entry_static_q <= fdb_cpu_rsp_i.entry.is_static;
          entry_epoch_q <= fdb_cpu_rsp_i.entry.epoch;
          entry_age_q <= fdb_cpu_rsp_i.entry.age;
          entry_valid_q <= fdb_cpu_rsp_i.entry.valid;
        end
      end
      if (write_i && addr_i == RegFdbEntry && byte0_en_i) begin
        entry_port_q   <= wdata_i[FdbEntryPort+:PortIdW];
        entry_static_q <= wdata_i[FdbEntryStatic];
      end
    end
  end

  assign fdb_cpu_valid_o = fdb_valid_q;
  assign fdb_cpu_req_o   = fdb_req_q;

  // read values
  always_comb begin
    entry_word_o = '0;
    entry_word_o[FdbEntryPort+:PortIdW] = entry_port_q;
    entry_word_o[FdbEntryStatic] = entry_static_q;
    entry_word_o[FdbEntryEpoch+:EpochW] = entry_epoch_q;
    entry_word_o[FdbEntryAge] = entry_age_q;
    entry_word_o[FdbEntryValid] = entry_valid_q;

    cmd_word_o = '0;
    cmd_word_o[FdbCmdBusy] = fdb_busy_q;
    cmd_word_o[1:0] = fdb_res_q;
  end

  // flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
      flush_mask_q  <= '0;
    end else begin
      flush_valid_q <= write_i && addr_i == RegFdbFlush && byte0_en_i;
      if (write_i && addr_i == RegFdbFlush && byte0_en_i) begin
        flush_mask_q <= pwdata_i;
      end
    end
  end

  assign fdb_flush_valid_o = flush_valid_q;
  assign fdb_flush_mask_o  = flush_mask_q;

  // checks
  `LRS_ASSERT(FdbDoneWhenBusy, fdb_cpu_done_i |-> fdb_busy_q && !fdb_valid_q, clk_i, rst_ni)
  `LRS_ASSERT(FdbReqHeld, fdb_cpu_valid_o && !fdb_cpu_ready_i |=> fdb_cpu_valid_o && $stable
                          (fdb_cpu_req_o), clk_i, rst_ni)

endmodule
