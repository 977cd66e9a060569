// SECDED code sizes and the Hamming position of each data bit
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

  // Data bits take the Hamming positions that are not powers of two, in order
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 3;
    count = 0;
    while (1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == index) begin
          return position;
        end
        count++;
      end
      position++;
    end
  endfunction

endpackage
