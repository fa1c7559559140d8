// Statistics counter deltas

module ism_stats_deltas #(
    parameter  int ENTRIES = 96,
    parameter  int KINDS   = 1,
    parameter  int EVENT_W = 1,
    parameter  int DELTA_W = 8,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events of this cycle
    input logic [ENTRIES-1:0][KINDS-1:0][EVENT_W-1:0] i_events,

    // Drain of one entry, whose deltas restart from this cycle's events
    input  logic                            i_drain,
    input  logic [ENTRY_W-1:0]              i_drain_entry,
    output logic [  KINDS-1:0][DELTA_W-1:0] o_delta
);

  logic [ENTRIES-1:0][KINDS-1:0][DELTA_W-1:0] delta;
  logic [ENTRIES-1:0][KINDS-1:0][  DELTA_W:0] delta_sum;

  // Add the events, keeping the carry for the overflow check
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (i_drain && (i_drain_entry == ENTRY_W'(entry))) begin
          delta_sum[entry][kind] = (DELTA_W + 1)'(i_events[entry][kind]);
        end else begin
          delta_sum[entry][kind] = {1'b0, delta[entry][kind]} + (DELTA_W + 1)'(i_events[entry][kind]);
        end
      end
    end
  end

  // Clock an entry only in a cycle with one of its events, its drain or the reset, since its
  // deltas stay as they are in every other cycle
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic                          load;
    logic                          entry_clk;
    logic [KINDS-1:0][DELTA_W-1:0] delta_r;

    assign load = !i_rst_n || (i_events[entry] != '0) ||
        (i_drain && (i_drain_entry == ENTRY_W'(entry)));

    ism_clock_gate u_clock_gate (
        .i_clk        (i_clk),
        .i_enable     (load),
        .i_test_enable(1'b0),
        .o_gclk       (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (!i_rst_n) begin
        delta_r <= '0;
      end else begin
        for (int kind = 0; kind < KINDS; kind++) begin
          delta_r[kind] <= delta_sum[entry][kind][DELTA_W-1:0];
        end
      end
    end

    assign delta[entry] = delta_r;
  end

  // Select the drained entry
  always_comb begin
    o_delta = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_drain_entry == ENTRY_W'(entry)) begin
        o_delta = delta[entry];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;
  logic overflow;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  always_comb begin
    overflow = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        overflow = overflow || delta_sum[entry][kind][DELTA_W];
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !overflow)
  else $error("%m: a counter delta overflowed");

  a_drain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      32'(i_drain_entry) < ENTRIES)
  else $error("%m: drain of an entry that does not exist");
`endif

endmodule
