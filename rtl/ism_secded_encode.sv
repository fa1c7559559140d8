// SECDED check bit encoder

module ism_secded_encode #(
    parameter  int DATA_W    = ism_pkg::PAGE_W,
    localparam int CHECK_W   = ism_pkg::secded_check_bits(DATA_W),
    localparam int HAMMING_W = CHECK_W - 1
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // Data bit j sits at the (j+1)-th codeword position that is not a power of two. Check bit c
  // covers the positions with bit c set, and the top check bit is the parity of everything else.
  function automatic int data_position(int data_bit);
    int position;
    int placed;
    position = 0;
    placed   = -1;
    while (placed < data_bit) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        placed++;
      end
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(int check);
    logic [DATA_W-1:0] mask;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      mask[data_bit] = ((data_position(data_bit) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;

  // Compute Hamming checks
  always_comb begin
    for (int check = 0; check < HAMMING_W; check++) begin
      hamming[check] = ^(i_data & check_mask(check));
    end
  end

  // Append overall parity
  assign o_check = {^{i_data, hamming}, hamming};

endmodule
