// Stand-in for lrs_ram_sp in the equivalence proofs, reduced to its port signals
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
    output logic [Width-1:0] rdata_o
);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_clock;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_clock = clk_i ^ rst_ni;

  // The proof script makes cut_rdata an input of the unit and the others outputs.
  (* keep *) logic cut_req, cut_we;
  (* keep *) logic [AddrW-1:0] cut_addr;
  (* keep *) logic [Width-1:0] cut_wdata, cut_rdata;

  assign cut_req = req_i;
  assign cut_we = we_i;
  assign cut_addr = addr_i;
  assign cut_wdata = wdata_i;
  assign rdata_o = cut_rdata;

endmodule
