// Ethernet CRC-32
package lrs_crc_pkg;

  // verilator lint_off UNUSEDPARAM
  // Not every user of the package needs every constant.
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;  // 0x04C11DB7 bit-reversed
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;  // register after a good frame and its FCS
  // verilator lint_on UNUSEDPARAM

  // Runs the register over the low nbits of data, bit 0 first as on the wire. The register is kept
  // in reflected form, so the FCS sent is ~crc with its bit 0 first. With a constant nbits the loop
  // folds into one XOR network.
  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [31:0] data,
                                             int unsigned nbits);
    logic [31:0] next;
    logic feedback;
    next = crc;
    for (int unsigned i = 0; i < 32; i++) begin
      if (i < nbits) begin
        feedback = next[0] ^ data[i];
        next = (next >> 1) ^ (feedback ? CrcPoly : 32'h0);
      end
    end
    return next;
  endfunction

endpackage
