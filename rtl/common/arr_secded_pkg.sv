// SECDED code sizes
package arr_secded_pkg;

  function automatic int unsigned parity_bits(int unsigned data_w);
    int unsigned parity;
    parity = 1;
    while ((1 << parity) < data_w + parity + 1) begin
      parity++;
    end
    return parity;
  endfunction

  function automatic int unsigned code_bits(int unsigned data_w);
    return data_w + parity_bits(data_w) + 1;
  endfunction

endpackage
