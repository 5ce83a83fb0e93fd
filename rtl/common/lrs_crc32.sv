// Ethernet CRC-32 over DataW bits, bit 0 first
module lrs_crc32 #(
    parameter int unsigned DataW = 8
) (
    input  logic [     31:0] crc_i,
    input  logic [DataW-1:0] data_i,
    output logic [     31:0] crc_o
);

  assign crc_o = lrs_crc_pkg::crc32_step(crc_i, 32'(data_i), DataW);

  if (DataW != 2 && DataW != 8 && DataW != 32) begin : gen_width_check
    $error("lrs_crc32 takes 2, 8 or 32 data bits");
  end

endmodule
