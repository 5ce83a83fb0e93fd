// Single-port RAM wrapper with a two-cycle read
//
// A read issued in cycle t is in rdata_o from cycle t+2 and stays there until the next read
// lands. Synthesis maps arrays over 4,096 bits onto the SG13G2 SRAM macros, side by side for
// width and in banks for depth. Smaller arrays, and every array in simulation, are flops with
// the same timing.
module lrs_ram_sp #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o   // flop, read issued in cycle t appears in cycle t+2
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned Bits = Depth * Width;
  localparam int unsigned FlopLimit = 4096;
  localparam bit UseMacro = (Bits > FlopLimit);

  // macro choice
  localparam int unsigned MacroWidth =
      (Depth == 512) ? ((Width <= 16) ? 16 : (Width <= 32) ? 32 : 64) :
      (Depth == 4096) ? 16 :
      (Depth == 8192 || Depth == 16384) ? 32 : 0;
  localparam bit Supported = !UseMacro || (MacroWidth != 0);

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif

  logic read, read_q;
  logic [Width-1:0] rdata_q, rdata_d;

  assign read = req_i && !we_i;
  assign rdata_o = rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      rdata_q <= '0;
    end else begin
      read_q <= read;
      if (read_q) begin
        rdata_q <= rdata_d;
      end
    end
  end

  if (!Supported) begin : gen_unsupported
    $error("lrs_ram_sp: no SRAM macro for %0d x %0d", Depth, Width);
  end else if (UseMacro && Synthesis) begin : gen_macro
    localparam int unsigned MacroDepth = (Depth == 16384) ? 8192 : Depth;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = Depth / MacroDepth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW = Slices * MacroWidth;

    logic [BankW-1:0] bank, bank_q;
    logic [PadW-1:0] wdata_pad;
    logic [Banks-1:0][PadW-1:0] bank_rdata;
    // verilator lint_off UNUSEDSIGNAL
    // The pad bits of the last slice are written as zero and never read.
    logic [PadW-1:0] rdata_pad;
    // verilator lint_on UNUSEDSIGNAL

    if (Banks > 1) begin : gen_bank_select
      assign bank = addr_i[AddrW-1-:BankW];
    end else begin : gen_one_bank
      assign bank = '0;
    end

    // The bank select waits a cycle beside the macro's own output register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (read) begin
        bank_q <= bank;
      end
    end

    assign wdata_pad = PadW'(wdata_i);
    if (Banks > 1) begin : gen_bank_mux
      assign rdata_pad = bank_rdata[bank_q];
    end else begin : gen_bank_only
      assign rdata_pad = bank_rdata[0];
    end
    assign rdata_d = rdata_pad[Width-1:0];

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic enable, write, read_bank;

      assign enable = req_i && (bank == BankW'(b));
      assign write = enable && we_i;
      assign read_bank = enable && !we_i;

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        logic [MacroWidth-1:0] macro_wdata, macro_rdata;

        assign macro_wdata = wdata_pad[s*MacroWidth+:MacroWidth];
        assign bank_rdata[b][s*MacroWidth+:MacroWidth] = macro_rdata;

        if (MacroDepth == 512 && MacroWidth == 16) begin : gen_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
              .A_CLK      (clk_i),
              .A_MEN      (enable),
              .A_WEN      (write),
              .A_REN      (read_bank),
              .A_ADDR     (addr_i[MacroAddrW-1:0]),
              .A_DIN      (macro_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MacroDepth == 512 && MacroWidth == 32) begin : gen_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
              .A_CLK      (clk_i),
              .A_MEN      (enable),
              .A_WEN      (write),
              .A_REN      (read_bank),
              .A_ADDR     (addr_i[MacroAddrW-1:0]),
              .A_DIN      (macro_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MacroDepth == 512 && MacroWidth == 64) begin : gen_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK      (clk_i),
              .A_MEN      (enable),
              .A_WEN      (write),
              .A_REN      (read_bank),
              .A_ADDR     (addr_i[MacroAddrW-1:0]),
              .A_DIN      (macro_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MacroDepth == 4096 && MacroWidth == 16) begin : gen_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
              .A_CLK      (clk_i),
              .A_MEN      (enable),
              .A_WEN      (write),
              .A_REN      (read_bank),
              .A_ADDR     (addr_i[MacroAddrW-1:0]),
              .A_DIN      (macro_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MacroDepth == 8192 && MacroWidth == 32) begin : gen_8192x32
          RM_IHPSG13_1P_8192x32_c4 u_sram (
              .A_CLK (clk_i),
              .A_MEN (enable),
              .A_WEN (write),
              .A_REN (read_bank),
              .A_ADDR(addr_i[MacroAddrW-1:0]),
              .A_DIN (macro_wdata),
              .A_DLY (1'b1),
              .A_DOUT(macro_rdata)
          );
        end else begin : gen_no_macro
          $error("lrs_ram_sp: macro %0d x %0d missing", MacroDepth, MacroWidth);
        end
      end
    end
  end else begin : gen_flops
    logic [Width-1:0] mem_q  [Depth];
    logic [AddrW-1:0] addr_q;

    // The address is held instead of the data, so a flop array needs no output register of its
    // own. A write in cycle t+1 lands at the edge that samples the read, after it.
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (read) begin
        addr_q <= addr_i;
      end
    end

    assign rdata_d = mem_q[addr_q];
  end

  // checks
  `LRS_ASSERT_KNOWN(ReqKnown, req_i, clk_i, rst_ni)
  `LRS_ASSERT(CommandKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, rst_ni)
  `LRS_ASSERT(AddressInRange, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
