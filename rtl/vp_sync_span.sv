// =============================================================================
// vp_sync_span.sv : boundary queue and window timing
// =============================================================================

`include "vp_assert.svh"

module vp_sync_span
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration, sampled when a window starts
    input logic [19:0] win_i,
    input logic [19:0] win_grow_i,
    input logic [15:0] guard_i,

    // Time base
    input coarse_t  coarse_i,
    input logic     rec_valid_i,
    input ref_rec_t rec_i,

    // Control from the sync state machine
    input logic          abort_i,
    input logic          active_i,
    input logic          ready_i,
    input logic          flush_i,
    input logic          move_i,
    input stime_t        step_val_i,
    input logic          fresh_i,
    input seq_t          step_seq_i,
    input logic          load_i,
    input logic          load_late_i,
    input seq_t          load_delta_i,
    input stime_t        arrival_i,
    input logic   [19:0] weff_i,

    // Report under judgement
    input logic  judge_i,
    input logic  sync_ok_i,
    input time_t ts_i,
    input logic  res_span_i,
    input logic  hold_i,

    // Window
    output logic         open_next_o,
    output logic         in_span_o,
    output logic         win_rej_o,
    output logic         done_o,
    output logic         accept_o,
    input  logic         ack_i,
    output time_t        zf_o,
    output seq_t         seq_o,
    output time_t        pred_o,
    output logic  [19:0] win_o,
    output logic  [19:0] weff_grow_o,
    output logic  [19:0] win_grow_o,
    output time_t        arrival_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned GUARD_W = 16;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = 2;
  localparam int unsigned HALF_W = TIME_W / 2;

  localparam logic [WIN_W-1:0] WIN_MAX = '1;
  localparam coarse_t RX_HOLD_LAST = coarse_t'(RX_HOLD - 1);
  localparam coarse_t START_TO_DIST = coarse_t'(4);

  typedef enum logic [3:0] {
    SP_IDLE    = 4'd0,
    SP_PRED    = 4'd1,
    SP_LIMITS  = 4'd2,
    SP_TARGETS = 4'd3,
    SP_DIST    = 4'd4,
    SP_CHECK   = 4'd5,
    SP_ARMED   = 4'd6,
    SP_OPEN    = 4'd7,
    SP_HOLD    = 4'd8,
    SP_DONE    = 4'd9,
    SP_PRIOR   = 4'd10
  } span_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  // Boundary queue
  time_t       [QUEUE_DEPTH-1:0] queue_zf_q;
  time_t       [QUEUE_DEPTH-1:0] queue_zf_d;
  seq_t        [QUEUE_DEPTH-1:0] queue_seq_q;
  seq_t        [QUEUE_DEPTH-1:0] queue_seq_d;
  logic        [QUEUE_CNT_W-1:0] queue_cnt_q;
  logic        [QUEUE_CNT_W-1:0] queue_cnt_d;
  seq_t                          tail_q;
  seq_t                          tail_d;
  logic                          flush_q;
  logic                          move_q;
  time_t                         step_off_q;
  time_t                         step_off_d;

  // Window in progress
  span_state_e                   state_q;
  span_state_e                   state_d;
  logic                          accept_q;
  logic                          accept_d;
  logic                          ack_q;
  time_t                         zf_q;
  time_t                         zf_d;
  seq_t                          seq_q;
  seq_t                          seq_d;
  time_t                         pred_q;
  time_t                         pred_d;
  time_t                         lo_q;
  time_t                         lo_d;
  time_t                         hi_q;
  time_t                         hi_d;
  coarse_t                       on_cycle_q;
  coarse_t                       on_cycle_d;
  coarse_t                       off_cycle_q;
  coarse_t                       off_cycle_d;
  coarse_t                       on_diff_q;
  coarse_t                       off_diff_q;
  coarse_t                       start_q;
  coarse_t                       start_d;

  // Configuration of the window, and the half-widths that may follow it
  logic        [      WIN_W-1:0] win_q;
  logic        [      WIN_W-1:0] win_d;
  logic        [      WIN_W-1:0] grow_q;
  logic        [      WIN_W-1:0] grow_d;
  logic        [    GUARD_W-1:0] guard_q;
  logic        [    GUARD_W-1:0] guard_d;
  logic        [      WIN_W-1:0] weff_grow_q;
  logic        [      WIN_W-1:0] weff_grow_d;
  logic        [      WIN_W-1:0] win_grow_q;
  logic        [      WIN_W-1:0] win_grow_d;

  // Arrival of the report under judgement, its lower half with the borrow
  logic        [       HALF_W:0] arr_lo_q;
  logic        [       HALF_W:0] arr_lo_d;

  // Flop count behind the gate, for the power figures
  // verilog_format: off
  localparam int unsigned QUEUE_FLOPS  = $bits(queue_zf_q) + $bits(queue_seq_q) +
                                         $bits(queue_cnt_q) + $bits(tail_q) + $bits(move_q) +
                                         $bits(step_off_q);
  localparam int unsigned SPAN_FLOPS   = $bits(state_q) + $bits(accept_q) + $bits(ack_q) +
                                         $bits(zf_q) + $bits(seq_q) + $bits(pred_q) + $bits(lo_q) +
                                         $bits(hi_q) + $bits(on_cycle_q) + $bits(off_cycle_q) +
                                         $bits(on_diff_q) + $bits(off_diff_q) + $bits(start_q);
  localparam int unsigned WIDTH_FLOPS  = $bits(win_q) + $bits(grow_q) + $bits(guard_q) +
                                         $bits(weff_grow_q) + $bits(win_grow_q) + $bits(arr_lo_q);
  localparam int unsigned GATED_FLOPS  = QUEUE_FLOPS + SPAN_FLOPS + WIDTH_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Compares
  // ===========================================================================

  logic    hit_on;
  logic    hit_off;
  coarse_t on_diff;
  coarse_t off_diff;
  logic    on_due;
  logic    off_due;
  logic    spanning;
  logic    in_span;
  logic    in_window;
  logic    accept;

  // Equality compares are the only logic that runs while a window is armed
  assign hit_on = (state_q == SP_ARMED) && (coarse_i == on_cycle_q);
  assign hit_off = (state_q inside {SP_OPEN, SP_PRIOR}) && (coarse_i == off_cycle_q);

  // Late window: signed distances registered once the targets are known, and
  // read a cycle later, when a distance of -1 means now. The time is taken from
  // the start of the window, a fixed number of cycles back.
  assign on_diff = start_q + START_TO_DIST - on_cycle_q;
  assign off_diff = start_q + START_TO_DIST - off_cycle_q;
  assign on_due = !on_diff_q[COARSE_W-1] || (on_diff_q == '1);
  assign off_due = !off_diff_q[COARSE_W-1] || (off_diff_q == '1);

  // A CRC-valid SYNC frame reported while the window or its hold runs. The
  // judgement comes a cycle after the report, when the window may already have
  // opened or ended, and takes the window state registered with the report.
  assign spanning = (state_q inside {SP_OPEN, SP_PRIOR, SP_HOLD});
  assign in_span = res_span_i;
  assign in_window = time_le(lo_q, ts_i) && time_le(ts_i, hi_q);
  assign accept = judge_i && sync_ok_i && in_span && in_window;

  // ===========================================================================
  // Window sequencer
  // ===========================================================================

  logic           queue_pop;
  logic [WIN_W:0] weff_grown;
  logic [WIN_W:0] win_grown;

  // Window growth saturates at the field width
  assign weff_grown = {1'b0, weff_i} + {1'b0, grow_q};
  assign win_grown  = {1'b0, win_q} + {1'b0, grow_q};

  always_comb begin
    state_d = state_q;
    accept_d = accept_q;
    zf_d = zf_q;
    seq_d = seq_q;
    pred_d = pred_q;
    lo_d = lo_q;
    hi_d = hi_q;
    on_cycle_d = on_cycle_q;
    off_cycle_d = off_cycle_q;
    start_d = start_q;
    win_d = win_q;
    grow_d = grow_q;
    guard_d = guard_q;
    weff_grow_d = weff_grow_q;
    win_grow_d = win_grow_q;
    arr_lo_d = {1'b0, ts_i[HALF_W-1:0]} - {1'b0, zf_q[HALF_W-1:0]};
    queue_pop = 1'b0;

    unique case (state_q)
      // Expected sequence and boundary time latched at the start
      SP_IDLE: begin
        if (active_i && ready_i && !flush_q && !move_q && (queue_cnt_q != '0)) begin
          queue_pop = 1'b1;
          start_d = coarse_i;
          zf_d = queue_zf_q[0];
          seq_d = queue_seq_q[0] + (load_i ? load_delta_i : '0);
          win_d = win_i;
          grow_d = win_grow_i;
          guard_d = guard_i;
          state_d = SP_PRED;
        end
      end

      SP_PRED: begin
        pred_d  = zf_q + time_t'(arrival_i);
        state_d = SP_LIMITS;
      end

      SP_LIMITS: begin
        lo_d = pred_q - time_t'(weff_i);
        hi_d = pred_q + time_t'(weff_i);
        state_d = SP_TARGETS;
      end

      // Receiver on GUARD cycles before the cycle of lo, off RX_HOLD after hi
      SP_TARGETS: begin
        on_cycle_d = lo_q[TIME_W-1:FINE_W] - coarse_t'(guard_q) - 1'b1;
        off_cycle_d = hi_q[TIME_W-1:FINE_W] + RX_HOLD_LAST;
        weff_grow_d = weff_grown[WIN_W] ? WIN_MAX : weff_grown[WIN_W-1:0];
        win_grow_d = win_grown[WIN_W] ? WIN_MAX : win_grown[WIN_W-1:0];
        state_d = SP_DIST;
      end

      SP_DIST: begin
        state_d = SP_CHECK;
      end

      // A frame already in decode when the window opens was taken before it,
      // so it never holds the window past its end
      SP_CHECK: begin
        if (off_due && hold_i) begin
          accept_d = 1'b0;
          state_d  = SP_DONE;
        end else if (off_due) begin
          state_d = SP_HOLD;
        end else if (on_due) begin
          state_d = hold_i ? SP_PRIOR : SP_OPEN;
        end else begin
          state_d = SP_ARMED;
        end
      end

      SP_ARMED: begin
        if (hit_on) begin
          state_d = hold_i ? SP_PRIOR : SP_OPEN;
        end
      end

      SP_PRIOR: begin
        if (accept || hit_off) begin
          accept_d = accept;
          state_d  = SP_DONE;
        end else if (!hold_i) begin
          state_d = SP_OPEN;
        end
      end

      SP_OPEN: begin
        if (accept || (hit_off && !hold_i)) begin
          accept_d = accept;
          state_d  = SP_DONE;
        end else if (hit_off) begin
          state_d = SP_HOLD;
        end
      end

      SP_HOLD: begin
        if (accept || !hold_i) begin
          accept_d = accept;
          state_d  = SP_DONE;
        end
      end

      // Outcome held until the state machine takes it
      SP_DONE: begin
        if (ack_q) begin
          state_d = SP_IDLE;
        end
      end

      default: begin
        state_d = SP_IDLE;
      end
    endcase

    if (abort_i) begin
      state_d = SP_IDLE;
    end
  end

  // ===========================================================================
  // Boundary queue
  // ===========================================================================

  logic queue_push;
  logic queue_push_own;
  seq_t load_adj;
  seq_t own_seq;
  seq_t push_seq;
  seq_t tail_rec;
  seq_t own_diff;
  logic own_ahead;
  logic own_take;
  logic push_take;
  time_t [QUEUE_DEPTH-1:0] queue_zf_moved;

  // A record whose next valley opens a frame announces that boundary
  assign queue_push = rec_valid_i && rec_i.next_boundary && active_i;

  // The first record after a step is the period in progress, and a boundary
  // that opens it may still need its window
  assign queue_push_own = rec_valid_i && fresh_i && rec_i.boundary && active_i;

  // A sequence load renumbers the queued boundaries. Records built before the
  // load reaches the time base arrive up to one cycle after the load pulse, so
  // they are renumbered as well.
  assign load_adj = (load_i || load_late_i) ? load_delta_i : '0;
  assign own_seq = rec_i.seq + load_adj;
  assign push_seq = rec_i.seq + 1'b1 + load_adj;

  // Boundaries are queued once and in order. After a step the records of the
  // period in progress and of the committed period announce boundaries that
  // are queued already, so only a sequence after the last one queued is taken.
  // The compare is made in the record's own numbering, with the last sequence
  // taken back over a load the record has not seen, to keep one subtraction
  // after the record.
  assign tail_rec = load_late_i ? tail_q - load_delta_i : tail_q;
  assign own_diff = rec_i.seq - tail_rec;
  assign own_ahead = (own_diff != '0) && !own_diff[SEQ_W-1];
  assign own_take = queue_push_own && own_ahead;
  assign push_take = queue_push &&
      (own_take || (!own_diff[SEQ_W-1] && (own_diff != {1'b0, {(SEQ_W - 1) {1'b1}}})));

  // A step keeps the queued windows where they were in absolute time. Their
  // boundaries move with the reference carrier, by the step value registered
  // in the cycle before, and no record or window start falls in that cycle.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_move
    assign queue_zf_moved[i] = move_q ? time_add_split(queue_zf_q[i], step_off_q) : queue_zf_q[i];
  end

  assign step_off_d = move_i ? time_t'(step_val_i) : step_off_q;

  always_comb begin
    queue_zf_d  = queue_zf_moved;
    queue_seq_d = queue_seq_q;
    queue_cnt_d = queue_cnt_q;
    tail_d      = tail_q;

    if (load_i) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_seq_d[i] = queue_seq_q[i] + load_delta_i;
      end
      tail_d = tail_q + load_delta_i;
    end

    // The flush is registered, to keep the decision off the queue. Only
    // boundaries after the stepping frame's follow it.
    if (flush_q || abort_i) begin
      queue_cnt_d = '0;
      tail_d = step_seq_i;
    end else begin
      if (queue_pop) begin
        queue_zf_d[0]  = queue_zf_d[1];
        queue_seq_d[0] = queue_seq_d[1];
        queue_cnt_d    = queue_cnt_d - 1'b1;
      end
      if (own_take && (queue_cnt_d < QUEUE_CNT_W'(QUEUE_DEPTH))) begin
        queue_zf_d[queue_cnt_d[0]] = rec_i.z_cur;
        queue_seq_d[queue_cnt_d[0]] = own_seq;
        queue_cnt_d = queue_cnt_d + 1'b1;
        tail_d = own_seq;
      end
      if (push_take && (queue_cnt_d < QUEUE_CNT_W'(QUEUE_DEPTH))) begin
        queue_zf_d[queue_cnt_d[0]] = rec_i.z_next;
        queue_seq_d[queue_cnt_d[0]] = push_seq;
        queue_cnt_d = queue_cnt_d + 1'b1;
        tail_d = push_seq;
      end
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic waiting;
  logic clk_gated;

  assign waiting = (state_q == SP_IDLE) || (state_q == SP_ARMED) || (state_q == SP_OPEN) ||
      (state_q == SP_PRIOR) || (state_q == SP_HOLD);

  // Open for records, reports, compare hits and restarts, and while an outcome
  // waits for its hand-over
  assign gate_en = !waiting || rec_valid_i || judge_i || hit_on || hit_off || flush_i || flush_q ||
      move_i || move_q ||
      ((state_q == SP_IDLE) && active_i && ready_i && !flush_q && !move_q && (queue_cnt_q != '0)) ||
      ((state_q inside {SP_PRIOR, SP_HOLD}) && !hold_i) || abort_i || load_i;

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_zf_q <= '0;
      queue_seq_q <= '0;
      queue_cnt_q <= '0;
      tail_q <= '0;
      flush_q <= 1'b0;
      move_q <= 1'b0;
      step_off_q <= '0;
      state_q <= SP_IDLE;
      accept_q <= 1'b0;
      ack_q <= 1'b0;
      zf_q <= '0;
      seq_q <= '0;
      pred_q <= '0;
      lo_q <= '0;
      hi_q <= '0;
      on_cycle_q <= '0;
      off_cycle_q <= '0;
      start_q <= '0;
      on_diff_q <= '0;
      off_diff_q <= '0;
      win_q <= '0;
      grow_q <= '0;
      guard_q <= '0;
      weff_grow_q <= '0;
      win_grow_q <= '0;
      arr_lo_q <= '0;
    end else begin
      queue_zf_q <= queue_zf_d;
      queue_seq_q <= queue_seq_d;
      queue_cnt_q <= queue_cnt_d;
      tail_q <= tail_d;
      flush_q <= flush_i;
      move_q <= move_i;
      step_off_q <= step_off_d;
      state_q <= state_d;
      accept_q <= accept_d;
      ack_q <= ack_i;
      zf_q <= zf_d;
      seq_q <= seq_d;
      pred_q <= pred_d;
      lo_q <= lo_d;
      hi_q <= hi_d;
      on_cycle_q <= on_cycle_d;
      off_cycle_q <= off_cycle_d;
      start_q <= start_d;
      on_diff_q <= on_diff;
      off_diff_q <= off_diff;
      win_q <= win_d;
      grow_q <= grow_d;
      guard_q <= guard_d;
      weff_grow_q <= weff_grow_d;
      win_grow_q <= win_grow_d;
      arr_lo_q <= arr_lo_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign open_next_o = (state_d inside {SP_OPEN, SP_PRIOR});
  assign in_span_o = spanning;
  assign win_rej_o = judge_i && sync_ok_i && in_span && !in_window;
  // The acknowledge is registered, and the outcome counts as taken from then on
  assign done_o = (state_q == SP_DONE) && !ack_q;
  assign accept_o = accept_q;
  assign zf_o = zf_q;
  assign seq_o = seq_q;
  assign pred_o = pred_q;
  assign win_o = win_q;
  assign weff_grow_o = weff_grow_q;
  assign win_grow_o = win_grow_q;

  // The upper half of the arrival is formed when it is read
  assign arrival_o = {
    ts_i[TIME_W-1:HALF_W] - zf_q[TIME_W-1:HALF_W] - HALF_W'(arr_lo_q[HALF_W]), arr_lo_q[HALF_W-1:0]
  };

  // Record fields the queue does not need
  logic unused_rec;

  assign unused_rec = ^{rec_i.p_int, rec_i.pidx};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic idle_stable;
  int   queue_fill;
  seq_t queue_last;

  // Entries after the pop and the pushes, none dropped for lack of room
  assign queue_fill = int'(queue_cnt_q) - int'(queue_pop) + int'(own_take) + int'(push_take);
  assign queue_last = (queue_cnt_q == QUEUE_CNT_W'(QUEUE_DEPTH)) ? queue_seq_q[1] : queue_seq_q[0];

  // A closed gate must not hide a change
  assign idle_stable = (state_d == state_q) && (queue_cnt_d == queue_cnt_q) && (tail_d == tail_q) &&
      (step_off_d == step_off_q);

  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)
  `VP_ASSERT(a_queue_no_overflow, !flush_q && !abort_i |-> (queue_fill <= QUEUE_DEPTH), clk_i,
             rst_ni)
  `VP_ASSERT(a_queue_count, queue_cnt_q <= QUEUE_CNT_W'(QUEUE_DEPTH), clk_i, rst_ni)

  // Every boundary after the stepping frame's is queued once, in order, and
  // none is skipped
  `VP_ASSERT(a_queue_no_gap, !flush_q && !abort_i && own_take |-> (own_diff == SEQ_W'(1)), clk_i,
             rst_ni)
  `VP_ASSERT(a_queue_no_gap_next,
             !flush_q && !abort_i && push_take && !own_take |-> (own_diff == '0), clk_i, rst_ni)
  `VP_ASSERT(a_queue_order,
             queue_cnt_q == QUEUE_CNT_W'(2) |-> (queue_seq_q[1] == queue_seq_q[0] + 1'b1), clk_i,
             rst_ni)
  `VP_ASSERT(a_queue_tail, queue_cnt_q != '0 |-> (tail_q == queue_last), clk_i, rst_ni)

  // The queue moves with a step while the window unit is idle, with no record
  // in the same cycle, and keeps every boundary it holds
  `VP_ASSERT(a_move_idle, move_q |-> (state_q == SP_IDLE) && !rec_valid_i && !flush_q, clk_i,
             rst_ni)
  `VP_ASSERT(a_move_keeps, move_q && !abort_i |=> (queue_cnt_q == $past(queue_cnt_q)), clk_i,
             rst_ni)
  `VP_ASSERT(a_ack_when_done, ack_i |-> done_o, clk_i, rst_ni)
  `VP_ASSERT(a_done_stable, done_o && !ack_i && !abort_i |=> done_o && $stable(accept_o), clk_i,
             rst_ni)
  `VP_ASSERT(a_state_legal, state_q <= SP_PRIOR, clk_i, rst_ni)
  `VP_ASSERT(a_prior_never_holds, state_q == SP_PRIOR |=> state_q != SP_HOLD, clk_i, rst_ni)
  `VP_ASSERT(a_dist_timing, (state_q == SP_DIST) |-> (coarse_i == start_q + START_TO_DIST), clk_i,
             rst_ni)

  `VP_ASSERT_KNOWN(a_outputs_known, {open_next_o, win_rej_o, done_o}, clk_i, rst_ni)

  `VP_COVER(c_window_late, (state_q == SP_CHECK) && on_due, clk_i, rst_ni)

endmodule
