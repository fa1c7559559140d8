// SECDED decoder with inline correction

module ism_secded_decode #(
    parameter  int DATA_W    = ism_pkg::PAGE_W,
    localparam int CHECK_W   = ism_pkg::secded_check_bits(DATA_W),
    localparam int HAMMING_W = CHECK_W - 1,
    localparam int CODE_LAST = DATA_W + HAMMING_W
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  // Same codeword layout as ism_secded_encode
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

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;
  logic                 syndrome_zero;
  logic                 syndrome_in_range;

  // Compute syndrome and overall parity
  always_comb begin
    for (int check = 0; check < HAMMING_W; check++) begin
      syndrome[check] = i_check[check] ^ (^(i_data & check_mask(check)));
    end
  end

  assign parity_error      = ^{i_data, i_check};
  assign syndrome_zero     = (syndrome == '0);
  assign syndrome_in_range = ({1'b0, syndrome} <= (HAMMING_W + 1)'(CODE_LAST));

  // Flip the data bit the syndrome points at
  always_comb begin
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      o_data[data_bit] = i_data[data_bit] ^
          (parity_error && (syndrome == HAMMING_W'(data_position(data_bit))));
    end
  end

  // Classify the error
  assign o_corrected = parity_error && syndrome_in_range;
  assign o_uncorrectable = parity_error ? !syndrome_in_range : !syndrome_zero;

endmodule
