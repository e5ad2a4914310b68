// SECDED code tables

package psc_secded_pkg;

  // The (39,32) code of the state RAMs
  localparam int unsigned DATA_W = 32;
  localparam int unsigned HAMMING_W = 6;
  localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1;

  // Hamming check bits of a code over data_width data bits
  function automatic int unsigned hamming_width(input int unsigned data_width);
    int unsigned width;
    width = 1;
    while ((1 << width) < data_width + width + 1) begin
      width++;
    end
    return width;
  endfunction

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

  // Data bits covered by Hamming check bit k. A shorter code takes the low bits, because the
  // positions of its data bits are the same.
  function automatic logic [DATA_W-1:0] check_mask(input int unsigned k);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i) >> k) & 1) == 1;
    end
    return mask;
  endfunction

endpackage
