// Gray code conversion
package lrs_gray_pkg;

  // Both functions work on any width up to GrayMaxW when the value is zero-extended, because
  // leading zeros map to leading zeros in either direction. Callers cast to and from their width.
  localparam int unsigned GrayMaxW = 32;

  typedef logic [GrayMaxW-1:0] gray_word_t;

  function automatic gray_word_t bin2gray(gray_word_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic gray_word_t gray2bin(gray_word_t gray);
    gray_word_t bin;
    bin[GrayMaxW-1] = gray[GrayMaxW-1];
    for (int i = GrayMaxW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

endpackage
