// SECDED code sizes and the data bits each check bit covers
package arr_secded_pkg;

  localparam int unsigned MAX_DATA_W = 1024;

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

  // Data bits take the Hamming positions that are not powers of two, in order, and check bit
  // b covers the data bits whose position has bit b set
  function automatic logic [MAX_DATA_W-1:0] check_mask(int unsigned data_w, int unsigned bit_index);
    logic [MAX_DATA_W-1:0] mask;
    int unsigned position;
    mask = '0;
    position = 2;
    for (int unsigned data_index = 0; data_index < data_w; data_index++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      mask[data_index] = 1'(position >> bit_index);
    end
    return mask;
  endfunction

endpackage
