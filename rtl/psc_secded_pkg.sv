// SECDED (39,32) code tables

package psc_secded_pkg;

  localparam int unsigned DATA_W = 32;
  localparam int unsigned HAMMING_W = 6;
  localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1;

  // Hamming position of data bit i: the i-th position from 3 up that is not a power of two
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    while (1) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (count == index) begin
          return position;
        end
        count++;
      end
    end
  endfunction

  // Data bits covered by Hamming check bit k
  function automatic logic [DATA_W-1:0] check_mask(input int unsigned k);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i) >> k) & 1) == 1;
    end
    return mask;
  endfunction

endpackage
