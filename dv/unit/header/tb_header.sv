// Every define of sw/lrs_regs.h against the RTL register package
`timescale 1ns / 1ps
module tb_header;

  import "DPI-C" function int lrs_header_count();
  import "DPI-C" function int lrs_header_find(input string name);
  import "DPI-C" function longint unsigned lrs_header_value(input int index);

  int checked;
  int spec_checked;
  int errors;

  function automatic longint unsigned field_mask(longint unsigned position,
                                                 longint unsigned width);
    return ((64'd1 << width) - 1) << position;
  endfunction

  function automatic void check(string name, longint unsigned expected);
    int index = lrs_header_find(name);
    longint unsigned value;
    checked++;
    if (index < 0) begin
      $display("ERROR: %s is not in the header table", name);
      errors++;
      return;
    end
    value = lrs_header_value(index);
    if (value != expected) begin
      $display("ERROR: %s is 0x%0h in the header and 0x%0h in the package", name, value,
               expected);
      errors++;
    end
  endfunction

  // A value that the register tables of the interface specification give, typed in from there
  // rather than taken from the package.
  function automatic void check_spec(string name, longint unsigned expected);
    int index = lrs_header_find(name);
    spec_checked++;
    if (index < 0) begin
      $display("ERROR: %s is not in the header table", name);
      errors++;
    end else if (lrs_header_value(index) != expected) begin
      $display("ERROR: %s is 0x%0h in the header and 0x%0h in the specification", name,
               lrs_header_value(index), expected);
      errors++;
    end
  endfunction

  initial begin
    `include "header_checks.svh"

    // restart hold
    check_spec("LRS_REG_RING_HOLD", 64'h380);
    check_spec("LRS_RING_HOLD_RESET", 64'd2400);
    check_spec("LRS_REG_RING_STATUS", 64'h314);
    check_spec("LRS_RING_STATUS_HOLD_POS", 64'd6);
    check_spec("LRS_RING_STATUS_HOLD_MASK", 64'h40);

    if (checked != lrs_header_count()) begin
      $display("ERROR: %0d checks for %0d defines", checked, lrs_header_count());
      errors++;
    end
    if (checked == 0) begin
      $display("ERROR: nothing was checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d header values differ", errors);
    $display("PASSED: tb_header, %0d defines, %0d against the specification", checked,
             spec_checked);
    $finish;
  end

endmodule
