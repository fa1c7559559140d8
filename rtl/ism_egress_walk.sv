// Egress chain walker

module ism_egress_walk
  import ism_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,

    // Grant
    input logic  i_walk_valid,
    input walk_t i_walk,
    input logic  i_lone_valid,
    input logic  i_lone,

    // Cut-through writers
    input writer_state_t [NUM_PORTS-1:0] i_writer_state,
    input logic                          i_writer_end_notify,
    // The pages a cut left uncharged are admission's
    /* verilator lint_off UNUSEDSIGNAL */
    input writer_end_t                   i_writer_end_notice,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data reads
    output logic       o_read_valid,
    output page_t      o_read_page,
    output read_prio_e o_read_prio,
    input  logic       i_read_ready,
    input  logic       i_read_rvalid,

    // Link reads
    output logic  o_link_valid,
    output page_t o_link_page,
    output logic  o_link_scheduled,
    input  logic  i_link_ready,
    input  logic  i_link_rvalid,
    input  page_t i_link_next,
    input  logic  i_link_uncorrectable,

    // Page frees
    output logic  o_free_valid,
    output page_t o_free_page,
    output logic  o_free_head,
    input  logic  i_free_ready,

    // Pages a lone walker leaves behind an uncorrectable link
    output logic        o_left_valid,
    output cell_count_t o_left_pages,

    // Finish of a shared copy
    output logic  o_finish_valid,
    output page_t o_finish_head,
    output logic  o_finish_aborted,
    output logic  o_finish_cut,
    output port_t o_finish_src,
    output logic  o_finish_lone,
    input  logic  i_finish_ready,

    // Room in the cell buffer and the stream
    input logic i_buffer_room,
    input logic i_stream_room,

    // Walk state for the stream
    output logic        o_walk_start,
    output logic        o_tag,
    output logic        o_end_known,
    output logic        o_writer_aborted,
    output logic        o_error,
    output length_t     o_length_m1,
    output stream_t     o_stream,
    output class_t      o_class,
    output cell_count_t o_commit,
    output logic        o_writer_open,
    output port_t       o_src_port,
    output cell_count_t o_ingress_cells,
    output logic        o_charge_cut,
    output cell_count_t o_charged_cells,
    output logic        o_owed,

    // Return of this walk's charges, and the pages still held then
    input  logic        i_return_taken,
    output logic        o_held_valid,
    output cell_count_t o_held_pages,
    output logic        o_held_free
);

  localparam int RING_DEPTH = 8;
  localparam int RING_PTR_W = $clog2(RING_DEPTH);
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef enum logic [1:0] {
    WALK_IDLE      = 2'd0,
    WALK_RUN       = 2'd1,
    WALK_FREE_HEAD = 2'd2,
    WALK_FINISH    = 2'd3
  } walk_state_e;

  typedef logic [LEN_W-CELL_SHIFT-1:0] cell_index_t;

  function automatic cell_count_t last_cell_of(length_t length_m1);
    return cell_count_t'(length_m1 >> CELL_SHIFT);
  endfunction


  // Walk registers

  walk_state_e   walk_state_r;
  walk_state_e   walk_state_nxt;
  logic          tag_r;
  logic          tag_nxt;
  page_t         head_r;
  page_t         head_nxt;
  port_t         src_r;
  port_t         src_nxt;
  stream_t       stream_r;
  stream_t       stream_nxt;
  class_t        class_r;
  class_t        class_nxt;
  logic          scheduled_r;
  logic          scheduled_nxt;
  logic          shared_r;
  logic          shared_nxt;
  logic          bound_r;
  logic          bound_nxt;
  logic          end_known_r;
  logic          end_known_nxt;
  length_t       length_r;
  length_t       length_nxt;
  length_t       last_byte;
  cell_index_t   last_index;
  logic          writer_aborted_r;
  logic          writer_aborted_nxt;
  logic          error_r;
  logic          error_nxt;
  logic          lone_known_r;
  logic          lone_known_nxt;
  logic          lone_r;
  logic          lone_nxt;
  cell_count_t   commit_r;
  cell_count_t   commit_nxt;
  logic          writer_live_r;
  logic          writer_live_nxt;
  logic          writer_open_r;
  logic          owed_r;
  logic          owed_nxt;
  cell_count_t   ingress_r;
  cell_count_t   ingress_nxt;
  writer_state_t writer_r;
  writer_state_t writer_select;
  cell_count_t   known_r;
  cell_count_t   known_nxt;
  cell_count_t   issued_r;
  cell_count_t   issued_nxt;
  cell_count_t   returned_r;
  cell_count_t   returned_nxt;
  logic          charge_cut_r;
  logic          charge_cut_nxt;
  cell_count_t   charged_r;
  cell_count_t   charged_nxt;
  cell_count_t   freed_r;
  cell_count_t   freed_nxt;
  logic          link_busy_r;
  logic          link_busy_nxt;
  page_t         link_page_r;
  page_t         link_page_nxt;
  page_t         ring_r                 [RING_DEPTH];

  logic          walk_start;
  logic          grant_notice;
  logic          start_notice;
  logic          start_notice_r;
  page_t         start_notice_head_r;
  logic          start_notice_cut_r;
  cell_count_t   start_notice_charged_r;
  cell_count_t   start_notice_ingress_r;
  logic          start_notice_hit;
  logic          grant_cut;
  length_t       start_length;
  logic          writer_cut;
  length_t       cut_length;
  logic          notice_match;
  logic          writer_match;
  cell_count_t   last_cell;
  cell_count_t   final_cells;
  cell_count_t   free_end;
  cell_count_t   retire;
  logic          ring_room;
  logic          link_limit_ok;
  logic          read_accept;
  logic          link_accept;
  logic          link_ok;
  logic          free_accept;
  logic          run_free_valid;
  logic          free_offer;
  page_t         free_offer_page;
  logic          free_offer_head;
  logic          free_load;
  logic          free_slot_valid_r;
  page_t         free_slot_page_r;
  logic          free_slot_head_r;
  logic          reads_done;
  logic          frees_done;
  logic          walk_done;
  logic          settling;
  logic          finish_cut;
  cell_count_t   notice_cells;
  length_t       notice_length;

  // Pages still to free when the copy's charges come back
  cell_count_t   held_pages;
  cell_count_t   held_r;
  logic          held_add;
  logic          held_free;
  logic          held_free_r;

  // Pages left behind a broken chain whose writer was still active, completed at its end
  logic          left_run;
  cell_count_t   left_run_pages;
  cell_count_t   left_counted;
  logic          left_arm;
  logic          left_hit_now;
  logic          left_hit_later;
  logic          left_run_hit;
  cell_count_t   left_run_top;
  cell_count_t   left_later_pages;
  logic          left_valid_r;
  cell_count_t   left_pages_r;
  logic          left_watch_r;
  logic          left_watch_nxt;
  page_t         left_watch_head_r;
  port_t         left_watch_src_r;
  cell_count_t   left_watch_counted_r;

  // Walk control

  // A grant comes only while the walker shows itself idle, so the grant alone starts the walk
  // and its late valid drives no gate ahead of the walk registers
  assign walk_start = i_walk_valid;

  // A writer end in the grant cycle gives the final length and abort flag,
  // whether or not the queue has already cleared the bound flag for it.
  assign grant_notice = i_writer_end_notify && i_walk.copy.cut_through
                      && (i_writer_end_notice.head == i_walk.copy.head);
  assign grant_cut = grant_notice && i_writer_end_notice.cut[PORT];

  // Keep a writer end of the grant cycle for the charges, which take it one cycle later. Their
  // head compare then uses the walk's registered head instead of the late granted one. Nothing
  // reads the charges before the last beat of the frame.
  assign start_notice = walk_start && i_writer_end_notify && i_walk.copy.cut_through;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_notice_r <= 1'b0;
    end else begin
      start_notice_r <= start_notice;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_notice) begin
      start_notice_head_r    <= i_writer_end_notice.head;
      start_notice_cut_r     <= i_writer_end_notice.cut[PORT];
      start_notice_charged_r <= i_writer_end_notice.charged_cells[PORT];
      start_notice_ingress_r <= i_writer_end_notice.ingress_cells[PORT];
    end
  end

  assign start_notice_hit = start_notice_r && (start_notice_head_r == head_r);

  always_comb begin
    if (grant_cut) begin
      start_length = length_t'(i_writer_end_notice.cut_cells[PORT]) << CELL_SHIFT;
    end else if (grant_notice) begin
      start_length = i_writer_end_notice.length;
    end else begin
      start_length = i_walk.copy.length;
    end
  end

  assign notice_match = i_writer_end_notify && (i_writer_end_notice.head == head_r);
  assign writer_match = writer_r.active && (writer_r.head == head_r);

  // A copy refused under an active writer ends at its own cell count, while the
  // other copies go on, so it stops waiting for the writer's end
  assign writer_cut = writer_match && writer_r.cut[PORT];
  assign cut_length = length_t'(writer_r.cut_cells[PORT]) << CELL_SHIFT;

  // Keep the length itself and subtract one from the register, because the granted length
  // arrives late in the grant cycle and has no time left for the subtraction. The last cell
  // steps down only the cell part of the length, after a zero test of the bytes below it, which
  // keeps the full-width subtraction off the count paths. The step is taken at the width of the
  // cell part, so that a zero length wraps to the same last cell as the full subtraction.
  assign last_byte = length_r - LEN_W'(1);
  assign last_index = cell_index_t'(length_r[LEN_W-1:CELL_SHIFT]) - cell_index_t'(length_r[CELL_SHIFT-1:0] == '0);
  assign last_cell = cell_count_t'(last_index);
  assign final_cells = error_r ? known_r : last_cell + cell_count_t'(1);
  assign free_end = error_r ? known_r - cell_count_t'(1) : last_cell + cell_count_t'(1);

  // Keep every page until its data read has gone out and, for a lone walker,
  // until it is freed. The head slot counts as freed from the start, so its
  // read must hold it too, or a deep link prefetch would overwrite it.
  assign retire = ((lone_known_r && !lone_r) || (issued_r < freed_r)) ? issued_r : freed_r;
  assign ring_room = (known_r - retire) < cell_count_t'(RING_DEPTH);

  // Read the link of cell i only once cell i + 1 is committed, also for a cut copy
  // whose writer is still placing the cells before its cut
  assign link_limit_ok = end_known_r ? ((known_r <= last_cell) && (!writer_live_r || (known_r < commit_r)))
                                     : (known_r < commit_r);

  assign o_link_valid = (walk_state_r == WALK_RUN) && !link_busy_r && !error_r
                      && link_limit_ok && ring_room;
  assign o_link_page = link_page_r;
  assign o_link_scheduled = scheduled_r;

  // Data of cell i follows its page, which is known only once cell i is committed
  assign o_read_valid = (walk_state_r == WALK_RUN) && (issued_r < known_r) && i_buffer_room;
  assign o_read_page = ring_r[issued_r[RING_PTR_W-1:0]];

  always_comb begin
    if (issued_r == '0) begin
      o_read_prio = READ_PRIO_FIRST;
    end else if (scheduled_r) begin
      o_read_prio = READ_PRIO_SCHEDULED;
    end else begin
      o_read_prio = READ_PRIO_BEST_EFFORT;
    end
  end

  // Free a page behind a lone walker once it has the data and next pointer
  assign run_free_valid = lone_known_r && lone_r && (freed_r < returned_r)
                        && ((freed_r + cell_count_t'(1) < known_r)
                            || (end_known_r && !error_r && (freed_r == last_cell)));

  assign free_offer = ((walk_state_r == WALK_RUN) && run_free_valid)
                    || (walk_state_r == WALK_FREE_HEAD);
  assign free_offer_page = (walk_state_r == WALK_FREE_HEAD) ? head_r : ring_r[freed_r[RING_PTR_W-1:0]];
  assign free_offer_head = (walk_state_r == WALK_FREE_HEAD);

  // Send every free from a one-entry slot, so the allocator's arbitration starts at a register.
  // The walk counts a page as freed once the slot takes it, and the slot refills in the cycle
  // the allocator takes its page, so a walker can still free a page every cycle.
  assign free_load = free_offer && (!free_slot_valid_r || i_free_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_slot_valid_r <= 1'b0;
    end else begin
      free_slot_valid_r <= free_load || (free_slot_valid_r && !i_free_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_load) begin
      free_slot_page_r <= free_offer_page;
      free_slot_head_r <= free_offer_head;
    end
  end

  assign o_free_valid = free_slot_valid_r;
  assign o_free_page = free_slot_page_r;
  assign o_free_head = free_slot_head_r;

  // Count the pages after the last one freed. While the writer is live only its committed cells
  // are known, so the rest is counted from its end notice.
  // A walk ends this way only after an uncorrectable link, where the reads stop at the known
  // cells and the frees one short of them. The done terms are written out for that case, so the
  // length takes no part in it.
  assign left_run       = (walk_state_r == WALK_RUN) && error_r && lone_r && lone_known_r
                        && (issued_r == known_r) && (returned_r == issued_r) && !link_busy_r
                        && (freed_r >= known_r - cell_count_t'(1)) && !free_slot_valid_r && !left_watch_r;
  assign left_counted = end_known_r ? last_cell + cell_count_t'(1) : commit_r;
  assign left_arm = left_run && writer_live_r;
  assign left_hit_now = left_arm && notice_match;
  assign left_hit_later = left_watch_r && i_writer_end_notify && (i_writer_end_notice.head == left_watch_head_r)
                        && (i_writer_end_notice.src_port == left_watch_src_r);

  // Length of this copy from a writer end
  assign notice_length = i_writer_end_notice.cut[PORT] ?
      length_t'(i_writer_end_notice.cut_cells[PORT]) << CELL_SHIFT : i_writer_end_notice.length;

  // Cells the writer stored, from its end notice
  assign notice_cells = (i_writer_end_notice.length == '0) ? '0 : last_cell_of(
      i_writer_end_notice.length - LEN_W'(1)
  ) + cell_count_t'(1);

  // Form both counts ahead of the end of the walk, which only picks one. An end notice in the
  // last cycle of the walk raises the top of the count to its cells, and a later one adds the
  // cells past those counted then.
  assign left_run_hit = writer_live_r && notice_match && (notice_cells > left_counted);
  assign left_run_top = left_run_hit ? notice_cells : left_counted;
  assign left_run_pages = left_run_top - freed_r;
  assign left_later_pages = (notice_cells > left_watch_counted_r) ? notice_cells - left_watch_counted_r : '0;

  // Report the count from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_valid_r <= 1'b0;
    end else begin
      left_valid_r <= left_run || left_hit_later;
    end
  end

  always_ff @(posedge i_clk) begin
    if (left_run) begin
      left_pages_r <= left_run_pages;
    end else if (left_hit_later) begin
      left_pages_r <= left_later_pages;
    end else begin
      left_pages_r <= '0;
    end
  end

  assign o_left_valid   = left_valid_r;
  assign o_left_pages   = left_pages_r;

  // Arm the watch, else hold it until the later notice
  assign left_watch_nxt = (left_arm && !left_hit_now) || (left_watch_r && !left_hit_later);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_watch_r <= 1'b0;
    end else begin
      left_watch_r <= left_watch_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (left_arm) begin
      left_watch_head_r    <= head_r;
      left_watch_src_r     <= src_r;
      left_watch_counted_r <= left_counted;
    end
  end

  // Count the pages a lone walker has not freed when its copy's charges return. A shared
  // frame's head is counted when its release is read, and a broken chain at its end. The page
  // in the free slot counts as held until the allocator takes it.
  // Add the terms from registers first, so that the last cell meets one adder
  logic [1:0] held_extra;

  assign held_extra = 2'(1) + 2'(!shared_r) + 2'(free_slot_valid_r);

  always_comb begin
    held_pages = '0;
    if (lone_known_r && lone_r && !error_r) begin
      if (walk_state_r == WALK_RUN) begin
        held_pages = last_cell + (cell_count_t'(held_extra) - freed_r);
      end else if (walk_state_r == WALK_FREE_HEAD) begin
        held_pages = cell_count_t'(1) + cell_count_t'(free_slot_valid_r);
      end else begin
        held_pages = cell_count_t'(free_slot_valid_r);
      end
    end
  end

  assign held_add     = i_return_taken && end_known_r && (held_pages != '0);
  assign held_free    = free_accept && ((held_r != '0) || held_add);
  assign o_held_valid = held_add;
  assign o_held_pages = held_pages;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || walk_start) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (held_add ? held_pages : '0) - cell_count_t'(held_free);
    end
  end

  // Report a held page's free in the cycle after the allocator takes it, from a register, so that
  // the allocator's ready does not pass through to admission. The walker stays busy until then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_free_r <= 1'b0;
    end else begin
      held_free_r <= held_free;
    end
  end

  assign o_held_free = held_free_r;

  assign o_finish_valid = (walk_state_r == WALK_FINISH);
  assign o_finish_head = head_r;
  assign o_finish_aborted = error_r || writer_aborted_r;

  // A copy that ends before its writer is cut at its finish, and its charges come back with
  // the writer end. Its end stays hidden from the stream until then, so the stream returns
  // the charges of a copy that is not cut and of no other.
  assign finish_cut = bound_r && writer_live_r && !notice_match;
  assign settling = bound_r && writer_live_r
                  && ((walk_state_r == WALK_RUN) || (walk_state_r == WALK_FINISH));
  assign o_finish_cut = finish_cut;
  assign o_finish_src = src_r;
  assign o_finish_lone = lone_r;

  assign read_accept = o_read_valid && i_read_ready;
  assign link_accept = o_link_valid && i_link_ready;
  assign link_ok = i_link_rvalid && !i_link_uncorrectable;
  assign free_accept = free_slot_valid_r && i_free_ready;

  assign reads_done = (end_known_r || error_r) && (issued_r == final_cells)
                    && (returned_r == issued_r) && !link_busy_r;
  // The last page must leave the free slot before the head is freed or the finish is sent
  assign frees_done = !lone_r || ((freed_r >= free_end) && !free_slot_valid_r);
  // A second lone walk over a broken chain waits until the first one's writer has ended
  assign walk_done = lone_known_r && reads_done && frees_done && !(left_watch_r && error_r && lone_r);

  always_comb begin
    walk_state_nxt     = walk_state_r;
    tag_nxt            = tag_r;
    head_nxt           = head_r;
    src_nxt            = src_r;
    stream_nxt         = stream_r;
    class_nxt          = class_r;
    scheduled_nxt      = scheduled_r;
    shared_nxt         = shared_r;
    bound_nxt          = bound_r;
    end_known_nxt      = end_known_r;
    length_nxt         = length_r;
    writer_aborted_nxt = writer_aborted_r;
    error_nxt          = error_r;
    lone_known_nxt     = lone_known_r;
    lone_nxt           = lone_r;
    commit_nxt         = commit_r;
    writer_live_nxt    = writer_live_r;
    owed_nxt           = owed_r;
    ingress_nxt        = ingress_r;
    known_nxt          = known_r;
    issued_nxt         = issued_r;
    returned_nxt       = returned_r;
    charge_cut_nxt     = charge_cut_r;
    charged_nxt        = charged_r;
    freed_nxt          = freed_r;
    link_busy_nxt      = link_busy_r;
    link_page_nxt      = link_page_r;

    case (walk_state_r)
      WALK_IDLE: begin
        // Take the grant and start from the cached head page
        if (walk_start) begin
          walk_state_nxt = WALK_RUN;
          tag_nxt = !tag_r;
          head_nxt = i_walk.copy.head;
          src_nxt = i_walk.copy.src_port;
          stream_nxt = i_walk.copy.stream;
          class_nxt = i_walk.class_id;
          scheduled_nxt = i_walk.scheduled;
          shared_nxt = i_walk.copy.shared;
          bound_nxt = i_walk.bound;
          end_known_nxt = !i_walk.bound || grant_notice;
          length_nxt = start_length;
          writer_aborted_nxt = i_walk.copy.aborted || (grant_notice && i_writer_end_notice.aborted)
                             || grant_cut;
          writer_live_nxt = i_walk.bound && !grant_notice;
          owed_nxt = 1'b0;
          ingress_nxt = i_walk.copy.ingress_cells;
          charge_cut_nxt = i_walk.copy.cut;
          charged_nxt = i_walk.copy.charged_cells;
          error_nxt = 1'b0;
          lone_known_nxt = !i_walk.copy.shared || i_lone_valid;
          lone_nxt = !i_walk.copy.shared || i_lone;
          commit_nxt = '0;
          known_nxt = cell_count_t'(1);
          issued_nxt = '0;
          returned_nxt = '0;
          freed_nxt = cell_count_t'(1);
          link_busy_nxt = 1'b0;
          link_page_nxt = i_walk.copy.head;
        end
      end

      WALK_RUN: begin
        // Take the charges of a writer end from the grant cycle
        if (start_notice_hit) begin
          ingress_nxt    = start_notice_ingress_r;
          charge_cut_nxt = start_notice_cut_r;
          if (start_notice_cut_r) begin
            charged_nxt = start_notice_charged_r;
          end
        end

        // Count reads, returns and frees
        if (read_accept) begin
          issued_nxt = issued_r + cell_count_t'(1);
        end
        if (i_read_rvalid) begin
          returned_nxt = returned_r + cell_count_t'(1);
        end
        if (free_load) begin
          freed_nxt = freed_r + cell_count_t'(1);
        end

        // Follow the chain one link at a time
        if (link_accept) begin
          link_busy_nxt = 1'b1;
        end
        if (i_link_rvalid) begin
          link_busy_nxt = 1'b0;
        end
        if (link_ok) begin
          known_nxt     = known_r + cell_count_t'(1);
          link_page_nxt = i_link_next;
        end
        if (i_link_rvalid && i_link_uncorrectable) begin
          error_nxt = 1'b1;
        end

        // Take the lone answer of a shared copy
        if (i_lone_valid && !lone_known_r) begin
          lone_known_nxt = 1'b1;
          lone_nxt       = i_lone;
        end

        // Track the writer until its end notice
        if (writer_live_r) begin
          if (writer_match) begin
            commit_nxt = writer_r.committed;
          end
          if (writer_cut && !end_known_r) begin
            end_known_nxt      = 1'b1;
            length_nxt         = cut_length;
            writer_aborted_nxt = 1'b1;
            ingress_nxt        = writer_r.cut_ingress_cells[PORT];
            charge_cut_nxt     = 1'b1;
            charged_nxt        = writer_r.cut_cells[PORT];
          end
          if (notice_match) begin
            writer_live_nxt = 1'b0;
            // Take the final charges of a cut copy, which grow until the writer ends
            if (i_writer_end_notice.cut[PORT]) begin
              charge_cut_nxt = 1'b1;
              charged_nxt    = i_writer_end_notice.charged_cells[PORT];
              ingress_nxt    = i_writer_end_notice.ingress_cells[PORT];
            end
            if (!end_known_r) begin
              end_known_nxt = 1'b1;
              ingress_nxt   = i_writer_end_notice.ingress_cells[PORT];
              if (i_writer_end_notice.cut[PORT]) begin
                length_nxt = length_t'(i_writer_end_notice.cut_cells[PORT]) << CELL_SHIFT;
                writer_aborted_nxt = 1'b1;
              end else begin
                length_nxt         = i_writer_end_notice.length;
                writer_aborted_nxt = i_writer_end_notice.aborted;
              end
            end
          end
        end

        // Return the head once the rest is done
        if (walk_done) begin
          walk_state_nxt = shared_r ? WALK_FINISH : WALK_FREE_HEAD;
        end
      end

      WALK_FREE_HEAD: begin
        if (free_load) begin
          walk_state_nxt = WALK_IDLE;
        end
      end

      WALK_FINISH: begin
        // Take a writer end that comes while the finish waits
        if (writer_live_r && notice_match) begin
          writer_live_nxt = 1'b0;
          if (i_writer_end_notice.cut[PORT]) begin
            charge_cut_nxt = 1'b1;
            charged_nxt    = i_writer_end_notice.charged_cells[PORT];
            ingress_nxt    = i_writer_end_notice.ingress_cells[PORT];
          end
          if (!end_known_r) begin
            end_known_nxt      = 1'b1;
            length_nxt         = notice_length;
            writer_aborted_nxt = 1'b1;
            ingress_nxt        = i_writer_end_notice.ingress_cells[PORT];
          end
        end
        if (i_finish_ready) begin
          walk_state_nxt = WALK_IDLE;
          owed_nxt       = finish_cut;
        end
      end

      default: begin
        walk_state_nxt = WALK_IDLE;
      end
    endcase
  end

  // Pick the source port's writer state, whose port count need not be a power of two
  always_comb begin
    writer_select = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (src_r == PORT_W'(port)) begin
        writer_select = i_writer_state[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r     <= WALK_IDLE;
      tag_r            <= 1'b0;
      head_r           <= '0;
      src_r            <= '0;
      stream_r         <= '0;
      class_r          <= '0;
      scheduled_r      <= 1'b0;
      shared_r         <= 1'b0;
      bound_r          <= 1'b0;
      end_known_r      <= 1'b0;
      length_r         <= LEN_W'(1);
      writer_aborted_r <= 1'b0;
      error_r          <= 1'b0;
      lone_known_r     <= 1'b0;
      lone_r           <= 1'b0;
      commit_r         <= '0;
      writer_live_r    <= 1'b0;
      owed_r           <= 1'b0;
      ingress_r        <= '0;
      writer_r         <= '0;
      known_r          <= '0;
      issued_r         <= '0;
      returned_r       <= '0;
      charge_cut_r     <= 1'b0;
      charged_r        <= '0;
      freed_r          <= '0;
      link_busy_r      <= 1'b0;
      link_page_r      <= '0;
    end else begin
      walk_state_r     <= walk_state_nxt;
      tag_r            <= tag_nxt;
      head_r           <= head_nxt;
      src_r            <= src_nxt;
      stream_r         <= stream_nxt;
      class_r          <= class_nxt;
      scheduled_r      <= scheduled_nxt;
      shared_r         <= shared_nxt;
      bound_r          <= bound_nxt;
      end_known_r      <= end_known_nxt;
      length_r         <= length_nxt;
      writer_aborted_r <= writer_aborted_nxt;
      error_r          <= error_nxt;
      lone_known_r     <= lone_known_nxt;
      lone_r           <= lone_nxt;
      commit_r         <= commit_nxt;
      writer_live_r    <= writer_live_nxt;
      owed_r           <= owed_nxt;
      ingress_r        <= ingress_nxt;
      writer_r         <= writer_select;
      known_r          <= known_nxt;
      issued_r         <= issued_nxt;
      returned_r       <= returned_nxt;
      charge_cut_r     <= charge_cut_nxt;
      charged_r        <= charged_nxt;
      freed_r          <= freed_nxt;
      link_busy_r      <= link_busy_nxt;
      link_page_r      <= link_page_nxt;
    end
  end

  // Note a writer that has not placed its frame's last cell. Its flag comes with the committed count
  // that the same cycle takes, so every cell the stream holds is then full and not the last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || walk_start) begin
      writer_open_r <= 1'b0;
    end else begin
      writer_open_r <= ((walk_state_r == WALK_RUN) || (walk_state_r == WALK_FINISH)) && writer_live_r
                     && writer_match && !writer_r.last_placed;
    end
  end

  // Page ring, slot = cell index modulo its depth
  always_ff @(posedge i_clk) begin
    if (walk_start) begin
      ring_r[0] <= i_walk.copy.head;
    end
    if (link_ok && (walk_state_r == WALK_RUN)) begin
      ring_r[known_r[RING_PTR_W-1:0]] <= i_link_next;
    end
  end

  // A new walk needs the previous frame's information slot and the free slot to be empty, and
  // its last held free reported
  assign o_idle           = (walk_state_r == WALK_IDLE) && i_stream_room && !free_slot_valid_r &&
                            !held_free_r;

  assign o_walk_start = walk_start;
  assign o_tag = tag_r;
  assign o_end_known = end_known_r && !settling;
  assign o_writer_aborted = writer_aborted_r;
  assign o_error = error_r && !settling;
  assign o_length_m1 = last_byte;
  assign o_stream = stream_r;
  assign o_class = class_r;
  assign o_commit = (end_known_r && settling) ? last_cell + cell_count_t'(1) : commit_r;
  assign o_writer_open = writer_open_r;
  assign o_src_port = src_r;
  assign o_ingress_cells = ingress_r;
  assign o_charge_cut = charge_cut_r;
  assign o_charged_cells = charged_r;
  assign o_owed = owed_r;


  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_grant_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_walk_valid |-> o_idle)
  else $error("%m: grant while the walker is busy");

  a_grant_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_walk_valid && !i_walk.bound |-> i_walk.copy.length != '0)
  else $error("%m: grant of a frame without bytes");

  a_bound_is_cut_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_walk_valid && i_walk.bound |-> i_walk.copy.cut_through && i_walk.copy.shared)
  else $error("%m: bound frame that is not a shared cut-through frame");

  // A writer end of the grant cycle reaches the charges in the first cycle of the walk
  a_start_notice_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    start_notice_r |-> (walk_state_r == WALK_RUN))
  else $error("%m: grant-cycle writer end outside the walk");

  a_lone_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_lone_valid |-> (i_walk_valid && i_walk.copy.shared)
                     || ((walk_state_r == WALK_RUN) && shared_r && !lone_known_r))
  else $error("%m: lone answer without a shared walk waiting for it");

  a_notice_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (walk_state_r == WALK_RUN) && writer_live_r && notice_match
    |-> i_writer_end_notice.src_port == src_r)
  else $error("%m: writer end notice from another port");

  a_notice_covers_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (walk_state_r == WALK_RUN) && bound_r && !end_known_r && notice_match
    |-> i_writer_end_notice.length != '0
        && last_cell_of(
      i_writer_end_notice.length - LEN_W'(1)
  ) + cell_count_t'(1) >= known_r)
  else $error("%m: writer end shorter than the cells already read");

  // Cut-through read rules
  a_data_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_read_valid && writer_live_r && (issued_r != '0) |-> issued_r < commit_r)
  else $error("%m: data read of a cell the writer has not committed");

  a_link_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_link_valid && writer_live_r |-> known_r < commit_r)
  else $error("%m: link read of a cell whose successor is not committed");

  a_link_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_link_valid && end_known_r |-> known_r <= last_cell)
  else $error("%m: link read past the last cell");

  // Request stability
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_read_valid && !i_read_ready |=> o_read_valid && $stable(
      o_read_page
  ))
  else $error("%m: data read dropped or changed before acceptance");

  a_link_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_link_valid && !i_link_ready |=> o_link_valid && $stable(
      o_link_page
  ))
  else $error("%m: link read dropped or changed before acceptance");

  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_page
  ))
  else $error("%m: free dropped or changed before acceptance");

  a_finish_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_finish_valid && !i_finish_ready |=> o_finish_valid && $stable(
      {o_finish_head, o_finish_aborted}
  ))
  else $error("%m: finish dropped or changed before acceptance");

  // Responses
  a_one_link_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_link_rvalid |-> link_busy_r)
  else $error("%m: link response without a request");

  a_read_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_read_rvalid |-> (walk_state_r == WALK_RUN) && (returned_r < issued_r))
  else $error("%m: data response without a request");

  // Frees
  a_free_shared_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_offer |-> !shared_r || (walk_state_r == WALK_RUN))
  else $error("%m: head page of a shared frame sent to the free port");

  a_free_slot_shared_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_free_valid && o_free_head |-> !shared_r)
  else $error("%m: head page of a shared frame waiting in the free slot");

  a_free_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_offer && (walk_state_r == WALK_RUN) |-> free_offer_page != head_r)
  else $error("%m: head page freed before the rest of the frame");

  a_free_slot_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_free_valid && !o_free_head |-> o_free_page != head_r)
  else $error("%m: head page in the free slot marked as a chain page");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_load && (walk_state_r == WALK_RUN)
    |-> freed_r != '0 && freed_r < returned_r && freed_r < known_r)
  else $error("%m: free of a page that was freed or not read");

  a_free_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_load && (walk_state_r == WALK_RUN) |=> freed_r == $past(
      freed_r
  ) + cell_count_t'(1))
  else $error("%m: free pointer did not step by one");

  // Free slot flow control
  logic [1:0] free_slot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_slot_count_r <= '0;
    end else begin
      free_slot_count_r <= free_slot_count_r + 2'(free_load) - 2'(free_accept);
    end
  end

  a_last_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) last_cell == last_cell_of(
      last_byte
  ))
  else $error("%m: last cell differs from the length less one");

  a_free_slot_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_load |-> !free_slot_valid_r || i_free_ready)
  else $error("%m: free slot loaded over a page not yet taken");

  a_free_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_slot_count_r == 2'(free_slot_valid_r))
  else $error("%m: free slot holds %0d pages loaded and not taken", free_slot_count_r);

  a_free_slot_not_doubled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    free_accept |=> !free_accept || !$stable(
      o_free_page
  ))
  else $error("%m: one page taken twice from the free slot");

  a_free_slot_empty_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    walk_start |-> !free_slot_valid_r)
  else $error("%m: walk started with a free of the last walk still waiting");


  // Take one charge return per walk
  logic return_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || walk_start) begin
      return_seen_r <= 1'b0;
    end else if (i_return_taken) begin
      return_seen_r <= 1'b1;
    end
  end

  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_return_taken |-> !return_seen_r)
  else $error("%m: second charge return taken by one walk");

  a_held_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) walk_start |-> held_r == '0)
  else $error("%m: walk started with %0d held pages not freed", held_r);

  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (walk_state_r == WALK_RUN) |-> (known_r - retire) <= cell_count_t'(RING_DEPTH))
  else $error("%m: page ring overrun");
`endif

endmodule
