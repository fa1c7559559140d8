// Candidate shared use scan

module ism_admit_candidate
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input setting_t [  NUM_QUEUES-1:0] i_queue_depth,
    input setting_t [  NUM_QUEUES-1:0] i_candidate_reservation,
    input logic     [PAGE_COUNT_W-1:0] i_uncharged,

    output setting_t o_candidate_use,
    output logic     o_candidate_valid
);

  localparam int TOTAL_W = SETTING_W + QUEUE_W + 1;

  typedef logic [TOTAL_W-1:0] total_t;

  queue_t   index_r;
  queue_t   index_nxt;
  logic     last;
  setting_t depth_r;
  setting_t reservation_r;
  logic     sample_last_r;
  setting_t term_nxt;
  setting_t term_r;
  logic     term_last_r;
  total_t   total_r;
  total_t   total_nxt;
  total_t   pass_total;
  setting_t use_r;
  setting_t use_nxt;
  logic     valid_r;
  setting_t sampled_depth;
  setting_t sampled_reservation;

  // Step through the queues, one a cycle
  assign last = (index_r == queue_t'(NUM_QUEUES - 1));
  assign index_nxt = last ? '0 : index_r + queue_t'(1);

  // Sample the indexed queue by comparing every queue, so that no index reads past the last queue
  always_comb begin
    sampled_depth       = '0;
    sampled_reservation = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (index_r == QUEUE_W'(queue)) begin
        sampled_depth       = i_queue_depth[queue];
        sampled_reservation = i_candidate_reservation[queue];
      end
    end
  end

  // Take the sampled queue's shared part, and add it in the next cycle
  assign term_nxt = (depth_r > reservation_r) ? depth_r - reservation_r : '0;

  always_comb begin
    pass_total = total_r + total_t'(term_r);
    total_nxt = term_last_r ? '0 : pass_total;
    use_nxt = use_r;
    if (term_last_r) begin
      pass_total = pass_total + total_t'(i_uncharged);
      use_nxt = (pass_total > total_t'({SETTING_W{1'b1}})) ? '1 : setting_t'(pass_total);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      depth_r <= '0;
      reservation_r <= '0;
      sample_last_r <= 1'b0;
      term_r <= '0;
      term_last_r <= 1'b0;
      total_r <= '0;
      use_r <= '0;
      valid_r <= 1'b0;
    end else begin
      index_r <= index_nxt;
      depth_r <= sampled_depth;
      reservation_r <= sampled_reservation;
      sample_last_r <= last;
      term_r <= term_nxt;
      term_last_r <= sample_last_r;
      total_r <= total_nxt;
      use_r <= use_nxt;
      valid_r <= term_last_r;
    end
  end

  assign o_candidate_use   = use_r;
  assign o_candidate_valid = valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) int'(index_r) < NUM_QUEUES)
  else $error("%m: scan index outside the queues");

  a_valid_at_pass_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_candidate_valid |-> index_r == queue_t'(2 % NUM_QUEUES))
  else $error("%m: candidate use reported away from the end of a pass");
`endif

endmodule
