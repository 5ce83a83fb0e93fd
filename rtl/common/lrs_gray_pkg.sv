// Gray code conversion
package lrs_gray_pkg;

  // Both functions work on any width up to GrayMaxW when the value is zero-extended, because
  // leading zeros map to leading zeros in either direction. Callers cast to and from their width.
  localparam int unsigned GrayMaxW = 32;

  typedef logic [GrayMaxW-1:0] gray_word_t;

  function automatic gray_word_t bin2gray(gray_word_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // prefix XOR in log depth, the ripple form is too slow for a 32-bit bus at 64 MHz
  function automatic gray_word_t gray2bin(gray_word_t gray);
    gray_word_t bin;
    bin = gray;
    for (int shift = 1; shift < GrayMaxW; shift = shift * 2) begin
      bin = bin ^ (bin >> shift);
    end
    return bin;
  endfunction

endpackage
