// RAM stand-in for the proofs: every read returns a value chosen by the solver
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

  (* anyseq *) logic [Width-1:0] rdata;

  assign rdata_o = rdata;

endmodule
