// Pipelined sum of many values

module ism_csr_sum
  import ism_csr_pkg::*;
#(
    parameter int COUNT = 96,
    parameter int WIDTH = 16,
    parameter int SUM_W = WIDTH + $clog2(COUNT + 1)
) (
    input  logic                        i_clk,
    input  logic [COUNT-1:0][WIDTH-1:0] i_value,
    output logic [SUM_W-1:0]            o_sum
);

  localparam int LEVELS = sum_levels(COUNT);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int ENTRIES = sum_entries(COUNT, level);
    logic [ENTRIES-1:0][SUM_W-1:0] partial;

    if (level == 0) begin : g_input
      for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
        assign partial[entry] = SUM_W'(i_value[entry]);
      end
    end else begin : g_stage
      localparam int BELOW = sum_entries(COUNT, level - 1);
      for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
        localparam int FIRST = entry * SUM_RADIX;
        localparam int LAST = (FIRST + SUM_RADIX < BELOW ? FIRST + SUM_RADIX : BELOW) - 1;
        logic [SUM_W-1:0] total;

        // Add up to four entries of the level below
        always_comb begin
          total = '0;
          for (int index = FIRST; index <= LAST; index++) begin
            total = total + g_level[level-1].partial[index];
          end
        end

        always_ff @(posedge i_clk) begin
          partial[entry] <= total;
        end
      end
    end
  end

  assign o_sum = g_level[LEVELS].partial[0];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (COUNT >= 1)
    else $error("ism_csr_sum needs at least one value");
  end
`endif

endmodule
