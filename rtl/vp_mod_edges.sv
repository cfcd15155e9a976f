// =============================================================================
// vp_mod_edges.sv : clamp and edge pipeline of the modulator
// =============================================================================

`include "vp_assert.svh"

module vp_mod_edges
  import vp_pkg::*;
#(
    parameter int unsigned DUTY_W = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Time base, read by the checks
    input coarse_t coarse_i,

    // Picked job
    input logic                  pick_valid_i,
    input mod_job_t              pick_job_i,
    input time_t                 pick_next_i,
    input pint_t                 pick_len_i,
    input logic     [DUTY_W-1:0] pick_duty_i,
    input logic     [  DT_W-1:0] pick_minp_i,
    input time_t                 pick_low_on_i,

    // Phase state
    input logic [NPH-1:0]           run_i,
    input logic [NPH-1:0]           kill_i,
    input logic [NPH-1:0][DT_W-1:0] dt_h_i,
    input logic [NPH-1:0][DT_W-1:0] dt_l_i,

    // Job done, with the state carried to the next period
    output logic  [NPH-1:0] done_o,
    output logic            done_high_o,
    output time_t           done_low_on_o,

    // Edges to the gate outputs
    output logic  [NPH-1:0] push_o,
    output logic  [    1:0] push_high_count_o,
    output edge_t [    1:0] push_high_o,
    output logic  [    1:0] push_low_count_o,
    output edge_t [    2:0] push_low_o
);

  // ===========================================================================
  // Widths and leads
  // ===========================================================================

  localparam int unsigned SUM_W = DT_W + 1;
  localparam int unsigned HIGH_EDGES = 2;
  localparam int unsigned LOW_EDGES = 3;

  // A period with its offset steps is under twice the period word, so its
  // length is taken from the low bits of the valley difference
  localparam int unsigned LEN_W = PERIOD_INT_W + 1;

  // Edge times are worked out relative to the valley. Every such offset, and
  // every difference that is compared, stays within a period and a half plus
  // a dead time, below 2^(NEAR_W - 1).
  localparam int unsigned NEAR_W = PERIOD_INT_W + 3;
  localparam int unsigned UPPER_W = TIME_W - NEAR_W;

  typedef logic signed [NEAR_W-1:0] near_t;

  // The lowest bit of the upper part plus or minus one is the inverted valley
  // bit, and the next bit of the down value is the inverted bit of the up
  // value, so neither is registered
  typedef logic [UPPER_W-1:1] up_t;
  typedef logic [UPPER_W-1:2] down_t;

  localparam logic [DT_W-1:0] COARSE_STEP = DT_W'(1) << FINE_W;
  localparam logic [DT_W-1:0] MINP_FLOOR = DT_W'(2) << FINE_W;

  // A low-side turn-on older than this lies before V - MINP for every MINP,
  // so it clamps as any older one. Keeping it no older holds the modular
  // compares valid through long runs at 0 %.
  localparam time_t LOW_AGE_MAX = TIME_W'(1) << DT_W;
  localparam near_t LOW_AGE_BACK = -near_t'(LOW_AGE_MAX);

  // ===========================================================================
  // Time arithmetic
  // ===========================================================================

  // Valley plus an offset. The upper bits come from a carry select between
  // values registered ahead, so no carry runs through all 32 bits.
  function automatic time_t add_valley(time_t valley, up_t up, down_t down, near_t offset);
    logic [   NEAR_W:0] low;
    logic [UPPER_W-1:0] upper;
    low = {1'b0, valley[NEAR_W-1:0]} + {1'b0, offset};
    if (low[NEAR_W] && !offset[NEAR_W-1]) begin
      upper = {up, !valley[NEAR_W]};
    end else if (!low[NEAR_W] && offset[NEAR_W-1]) begin
      upper = {down, !up[1], !valley[NEAR_W]};
    end else begin
      upper = valley[TIME_W-1:NEAR_W];
    end
    return {upper, low[NEAR_W-1:0]};
  endfunction

  // Each stage is clocked only in the cycle that loads a job into it
  logic                  a_clk;
  logic                  b_clk;
  logic                  c_clk;
  logic                  d_clk;
  logic                  e_clk;
  logic                  g_clk;
  logic                  push_clk;
  logic                  valid_clk;

  // ===========================================================================
  // Stage A: operands
  // ===========================================================================

  logic                  a_valid_q;
  mod_job_t              a_q;
  logic     [ LEN_W-1:0] a_next_q;
  pint_t                 a_len_q;
  logic     [DUTY_W-1:0] a_duty_q;
  logic     [  DT_W-1:0] a_minp_q;
  time_t                 a_low_on_q;

  always_ff @(posedge a_clk) begin
    a_q        <= pick_job_i;
    a_next_q   <= pick_next_i[LEN_W-1:0];
    a_len_q    <= pick_len_i;
    a_duty_q   <= pick_duty_i;
    a_minp_q   <= pick_minp_i;
    a_low_on_q <= pick_low_on_i;
  end

  // ===========================================================================
  // Stage B: period length, dead times, multiply
  // ===========================================================================

  mod_job_t b_job;

  // A start takes the low-side turn-on at the valley
  always_comb begin
    b_job      = a_q;
    b_job.dt_h = (a_q.dt_h < COARSE_STEP) ? COARSE_STEP : a_q.dt_h;
    b_job.dt_l = (a_q.dt_l < COARSE_STEP) ? COARSE_STEP : a_q.dt_l;
    b_job.high = a_q.high && !a_q.start;
  end

  logic                   b_valid_q;
  mod_job_t               b_q;
  up_t                    b_valley_up_q;
  down_t                  b_valley_down_q;
  logic     [  LEN_W-1:0] b_len_q;
  logic     [   DT_W-1:0] b_minp_q;
  time_t                  b_age_q;

  logic     [UPPER_W-1:0] a_valley_up;
  logic     [UPPER_W-1:0] a_valley_down;

  assign a_valley_up   = a_q.valley[TIME_W-1:NEAR_W] + 1'b1;
  assign a_valley_down = a_q.valley[TIME_W-1:NEAR_W] - 1'b1;

  always_ff @(posedge b_clk) begin
    b_q             <= b_job;
    b_valley_up_q   <= a_valley_up[UPPER_W-1:1];
    b_valley_down_q <= a_valley_down[UPPER_W-1:2];
    b_len_q         <= a_next_q - a_q.valley[LEN_W-1:0];
    b_minp_q        <= (a_minp_q < MINP_FLOOR) ? MINP_FLOOR : a_minp_q;
    b_age_q         <= a_q.start ? '0 : a_q.valley - a_low_on_q;
  end

  pint_t c_width;

  vp_mult_duty #(
      .DUTY_W(DUTY_W)
  ) u_mult (
      .clk_i       (clk_i),
      .test_en_i   (test_en_i),
      .product_en_i(a_valid_q),
      .sum_en_i    (b_valid_q),
      .duty_i      (a_duty_q),
      .len_i       (a_len_q),
      .width_o     (c_width)
  );

  // ===========================================================================
  // Stage C: clamp thresholds, low-side turn-on
  // ===========================================================================

  logic                 c_valid_q;
  mod_job_t             c_q;
  up_t                  c_valley_up_q;
  down_t                c_valley_down_q;
  logic     [LEN_W-1:0] c_len_q;
  logic     [ DT_W-1:0] c_minp_q;
  logic     [SUM_W-1:0] c_high_min_q;
  logic     [SUM_W-1:0] c_low_min_q;
  near_t                c_low_on_q;

  always_ff @(posedge c_clk) begin
    c_q <= b_q;
    c_valley_up_q <= b_valley_up_q;
    c_valley_down_q <= b_valley_down_q;
    c_len_q <= b_len_q;
    c_minp_q <= b_minp_q;
    c_high_min_q <= SUM_W'(b_q.dt_h) + SUM_W'(b_minp_q);
    c_low_min_q <= SUM_W'(b_q.dt_l) + SUM_W'(b_minp_q);
    c_low_on_q <= ($signed(
        b_age_q
    ) > $signed(
        LOW_AGE_MAX
    )) ? LOW_AGE_BACK : -near_t'(b_age_q[NEAR_W-1:0]);
  end

  // ===========================================================================
  // Stage D: 0 % test, off-time, low-side guard
  // ===========================================================================

  logic                         d_valid_q;
  mod_job_t                     d_q;
  up_t                          d_valley_up_q;
  down_t                        d_valley_down_q;
  logic        [     SUM_W-1:0] d_low_min_q;
  pint_t                        d_width_q;
  logic        [PERIOD_INT_W:0] d_width_dt_l_q;
  logic                         d_zero_q;
  logic signed [       LEN_W:0] d_off_q;
  near_t                        d_guard_q;
  near_t                        d_low_on_q;

  always_ff @(posedge d_clk) begin
    d_q             <= c_q;
    d_valley_up_q   <= c_valley_up_q;
    d_valley_down_q <= c_valley_down_q;
    d_low_min_q     <= c_low_min_q;
    d_width_q       <= c_width;
    d_width_dt_l_q  <= (PERIOD_INT_W + 1)'(c_width) + (PERIOD_INT_W + 1)'(c_q.dt_l);
    d_zero_q        <= TIME_W'(c_width) < TIME_W'(c_high_min_q);
    d_off_q         <= $signed({1'b0, c_len_q}) - $signed((LEN_W + 1)'(c_width));
    d_guard_q       <= c_low_on_q + near_t'(c_minp_q);
    d_low_on_q      <= c_low_on_q;
  end

  // ===========================================================================
  // Stage E: 100 % tests, rise and fall
  // ===========================================================================

  near_t d_rise;

  // Triangle rise relative to the valley
  assign d_rise = near_t'(d_off_q) >>> 1;

  logic                         e_valid_q;
  mod_job_t                     e_q;
  up_t                          e_valley_up_q;
  down_t                        e_valley_down_q;
  logic                         e_zero_q;
  logic                         e_full_q;
  logic                         e_short_gap_q;
  logic                         e_guard_late_q;
  near_t                        e_guard_q;
  near_t                        e_guard_dt_h_q;
  near_t                        e_low_on_q;
  logic signed [     LEN_W-1:0] e_rise_q;
  logic signed [       LEN_W:0] e_rise_dt_h_q;
  logic        [     LEN_W-1:0] e_tri_fall_q;
  near_t                        e_tri_fall_dt_l_q;
  pint_t                        e_saw_fall_q;
  logic        [PERIOD_INT_W:0] e_saw_fall_dt_l_q;

  always_ff @(posedge e_clk) begin
    e_q               <= d_q;
    e_valley_up_q     <= d_valley_up_q;
    e_valley_down_q   <= d_valley_down_q;
    e_zero_q          <= d_zero_q;
    e_full_q          <= d_off_q < $signed((LEN_W + 1)'(d_low_min_q));
    e_short_gap_q     <= d_rise < d_guard_q;
    e_guard_late_q    <= d_guard_q > near_t'(0);
    e_guard_q         <= d_guard_q;
    e_guard_dt_h_q    <= d_guard_q + near_t'(d_q.dt_h);
    e_low_on_q        <= d_low_on_q;
    e_rise_q          <= d_rise[LEN_W-1:0];
    e_rise_dt_h_q     <= (LEN_W + 1)'(d_rise + near_t'(d_q.dt_h));
    e_tri_fall_q      <= LEN_W'(d_rise + near_t'(d_width_q));
    e_tri_fall_dt_l_q <= d_rise + near_t'(d_width_dt_l_q);
    e_saw_fall_q      <= d_width_q;
    e_saw_fall_dt_l_q <= d_width_dt_l_q;
  end

  // ===========================================================================
  // Stage G: clamp and edge lists
  // ===========================================================================

  near_t                  e_dt_h;
  near_t                  e_dt_l;
  logic                   g_start_low_off;
  logic                   g_guard_late;
  logic                   g_zero;
  logic                   g_full;
  near_t                  g_rise;
  near_t                  g_rise_dt_h;
  logic  [     LEN_W-1:0] g_fall;
  near_t                  g_fall_dt_l;
  logic  [ LOW_EDGES-1:0] low_valid;
  near_t [ LOW_EDGES-1:0] low_time;
  logic  [ LOW_EDGES-1:0] low_level;
  logic  [HIGH_EDGES-1:0] high_valid;
  near_t [HIGH_EDGES-1:0] high_time;
  logic  [HIGH_EDGES-1:0] high_level;
  near_t                  g_low_on_next;

  assign e_dt_h = near_t'(e_q.dt_h);
  assign e_dt_l = near_t'(e_q.dt_l);

  always_comb begin
    // A start keeps its low side off when the low-side pulse from the valley
    // to the rise would be under MINP, so the first pulse is not clamped
    g_start_low_off = e_q.start && !e_zero_q && (e_q.saw ? e_guard_late_q : e_short_gap_q);
    g_guard_late = e_guard_late_q && !g_start_low_off;

    g_zero = e_zero_q;
    g_full = !e_zero_q && (e_full_q ||
        (!e_q.high && !e_q.start && (e_q.saw ? e_guard_late_q : e_short_gap_q)));

    // Rise and fall of the switch command
    if (g_full) begin
      g_rise      = g_guard_late ? e_guard_q : '0;
      g_rise_dt_h = g_guard_late ? e_guard_dt_h_q : e_dt_h;
    end else if (e_q.saw) begin
      g_rise      = '0;
      g_rise_dt_h = e_dt_h;
    end else begin
      g_rise      = near_t'(e_rise_q);
      g_rise_dt_h = near_t'(e_rise_dt_h_q);
    end
    if (g_zero) begin
      g_fall      = '0;
      g_fall_dt_l = e_dt_l;
    end else if (e_q.saw) begin
      g_fall = LEN_W'(e_saw_fall_q);
      g_fall_dt_l = near_t'(e_saw_fall_dt_l_q);
    end else begin
      g_fall      = e_tri_fall_q;
      g_fall_dt_l = e_tri_fall_dt_l_q;
    end

    // Low side: start turn-on, turn-off at the rise, turn-on after the fall.
    // A start that keeps the low side off sends no turn-off at the rise.
    low_valid[0]  = e_q.start && !g_start_low_off;
    low_time[0]   = '0;
    low_level[0]  = 1'b1;
    low_valid[1]  = !g_zero && !e_q.high && !g_start_low_off;
    low_time[1]   = g_rise;
    low_level[1]  = 1'b0;
    low_valid[2]  = !g_full && (!g_zero || e_q.high);
    low_time[2]   = g_fall_dt_l;
    low_level[2]  = 1'b1;

    // High side: turn-on after the rise, turn-off at the fall
    high_valid[0] = !g_zero && !e_q.high;
    high_time[0]  = g_rise_dt_h;
    high_level[0] = 1'b1;
    high_valid[1] = !g_full && (!g_zero || e_q.high);
    high_time[1]  = near_t'(g_fall);
    high_level[1] = 1'b0;

    // Low-side turn-on carried to the next period
    g_low_on_next = low_valid[2] ? g_fall_dt_l : e_low_on_q;
  end

  // Pack the valid edges to the front, in time order. The second high-side
  // edge, when there is one, is always the turn-off at the fall, so only the
  // first is packed.
  logic  [          1:0] high_count;
  logic  [          1:0] low_count;
  near_t                 high_first;
  logic                  high_first_level;
  near_t [LOW_EDGES-1:0] low_packed;
  logic  [LOW_EDGES-1:0] low_packed_level;

  assign high_count       = 2'(high_valid[0]) + 2'(high_valid[1]);
  assign high_first       = high_valid[0] ? high_time[0] : high_time[1];
  assign high_first_level = high_valid[0] ? high_level[0] : high_level[1];

  always_comb begin
    low_count        = '0;
    low_packed       = '0;
    low_packed_level = '0;
    for (int k = 0; k < LOW_EDGES; k++) begin
      if (low_valid[k]) begin
        low_packed[low_count]       = low_time[k];
        low_packed_level[low_count] = low_level[k];
        low_count                   = low_count + 1'b1;
      end
    end
  end

  logic                  g_valid_q;
  logic  [      NPH-1:0] g_phase_q;
  time_t                 g_valley_q;
  up_t                   g_valley_up_q;
  down_t                 g_valley_down_q;
  logic  [          1:0] g_high_count_q;
  near_t                 g_high_first_q;
  logic                  g_high_first_level_q;
  logic  [    LEN_W-1:0] g_high_fall_q;
  logic  [          1:0] g_low_count_q;
  near_t [LOW_EDGES-1:0] g_low_q;
  logic  [LOW_EDGES-1:0] g_low_level_q;
  logic                  g_high_next_q;
  near_t                 g_low_on_next_q;

  always_ff @(posedge g_clk) begin
    g_phase_q            <= e_q.phase;
    g_valley_q           <= e_q.valley;
    g_valley_up_q        <= e_valley_up_q;
    g_valley_down_q      <= e_valley_down_q;
    g_high_count_q       <= high_count;
    g_high_first_q       <= high_first;
    g_high_first_level_q <= high_first_level;
    g_high_fall_q        <= g_fall;
    g_low_count_q        <= low_count;
    g_low_q              <= low_packed;
    g_low_level_q        <= low_packed_level;
    g_high_next_q        <= g_full;
    g_low_on_next_q      <= g_low_on_next;
  end

  // ===========================================================================
  // Stage H: edge times and push
  // ===========================================================================

  logic                   h_keep;
  edge_t [HIGH_EDGES-1:0] h_high;
  edge_t [ LOW_EDGES-1:0] h_low;
  time_t                  h_low_on_next;

  assign h_keep = g_valid_q && |(g_phase_q & run_i & ~kill_i);

  always_comb begin
    h_high[0].t = add_valley(g_valley_q, g_valley_up_q, g_valley_down_q, g_high_first_q);
    h_high[0].level = g_high_first_level_q;
    h_high[1].t = add_valley(g_valley_q, g_valley_up_q, g_valley_down_q, near_t'(g_high_fall_q));
    h_high[1].level = 1'b0;
    for (int k = 0; k < LOW_EDGES; k++) begin
      h_low[k].t = add_valley(g_valley_q, g_valley_up_q, g_valley_down_q, g_low_q[k]);
      h_low[k].level = g_low_level_q[k];
    end
    h_low_on_next = add_valley(g_valley_q, g_valley_up_q, g_valley_down_q, g_low_on_next_q);
  end

  always_ff @(posedge valid_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      push_o <= '0;
    end else begin
      push_o <= h_keep ? g_phase_q : '0;
    end
  end

  edge_t push_high_first_q;
  time_t push_high_fall_q;

  always_ff @(posedge push_clk) begin
    push_high_count_o <= g_high_count_q;
    push_high_first_q <= h_high[0];
    push_high_fall_q  <= h_high[1].t;
    push_low_count_o  <= g_low_count_q;
    push_low_o        <= h_low;
  end

  assign push_high_o = {edge_t'{t: push_high_fall_q, level: 1'b0}, push_high_first_q};

  // ===========================================================================
  // Stage valid bits
  // ===========================================================================

  always_ff @(posedge valid_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      g_valid_q <= 1'b0;
    end else begin
      a_valid_q <= pick_valid_i;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      g_valid_q <= e_valid_q;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic busy;

  assign done_o = h_keep ? g_phase_q : '0;
  assign done_high_o = g_high_next_q;
  assign done_low_on_o = h_low_on_next;
  assign busy          = a_valid_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q ||
      g_valid_q || (push_o != '0);

  // ===========================================================================
  // Clock gates
  // ===========================================================================

  localparam int unsigned GATES = 8;
  localparam int unsigned GATE_FLOPS[GATES] = '{
      $bits({a_q, a_next_q, a_len_q, a_duty_q, a_minp_q, a_low_on_q}),
      $bits({b_q, b_valley_up_q, b_valley_down_q, b_len_q, b_minp_q, b_age_q}),
      $bits(
          {
            c_q,
            c_valley_up_q,
            c_valley_down_q,
            c_len_q,
            c_minp_q,
            c_high_min_q,
            c_low_min_q,
            c_low_on_q
          }
      ),
      $bits(
          {
            d_q,
            d_valley_up_q,
            d_valley_down_q,
            d_low_min_q,
            d_width_q,
            d_width_dt_l_q,
            d_zero_q,
            d_off_q,
            d_guard_q,
            d_low_on_q
          }
      ),
      $bits(
          {
            e_q,
            e_valley_up_q,
            e_valley_down_q,
            e_zero_q,
            e_full_q,
            e_short_gap_q,
            e_guard_late_q,
            e_guard_q,
            e_guard_dt_h_q,
            e_low_on_q,
            e_rise_q,
            e_rise_dt_h_q,
            e_tri_fall_q,
            e_tri_fall_dt_l_q,
            e_saw_fall_q,
            e_saw_fall_dt_l_q
          }
      ),
      $bits(
          {
            g_phase_q,
            g_valley_q,
            g_valley_up_q,
            g_valley_down_q,
            g_high_count_q,
            g_high_first_q,
            g_high_first_level_q,
            g_high_fall_q,
            g_low_count_q,
            g_low_q,
            g_low_level_q,
            g_high_next_q,
            g_low_on_next_q
          }
      ),
      $bits({push_high_count_o, push_high_first_q, push_high_fall_q, push_low_count_o, push_low_o}),
      $bits({a_valid_q, b_valid_q, c_valid_q, d_valid_q, e_valid_q, g_valid_q, push_o})
  };

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[0])
  ) u_a_gate (
      .clk_i    (clk_i),
      .en_i     (pick_valid_i),
      .test_en_i(test_en_i),
      .clk_o    (a_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[1])
  ) u_b_gate (
      .clk_i    (clk_i),
      .en_i     (a_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (b_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[2])
  ) u_c_gate (
      .clk_i    (clk_i),
      .en_i     (b_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (c_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[3])
  ) u_d_gate (
      .clk_i    (clk_i),
      .en_i     (c_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (d_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[4])
  ) u_e_gate (
      .clk_i    (clk_i),
      .en_i     (d_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (e_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[5])
  ) u_g_gate (
      .clk_i    (clk_i),
      .en_i     (e_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (g_clk)
  );

  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[6])
  ) u_push_gate (
      .clk_i    (clk_i),
      .en_i     (h_keep),
      .test_en_i(test_en_i),
      .clk_o    (push_clk)
  );

  // The valid bits and the push strobe run while any job is in flight
  vp_clock_gate #(
      .FLOPS(GATE_FLOPS[7])
  ) u_valid_gate (
      .clk_i    (clk_i),
      .en_i     (pick_valid_i || busy),
      .test_en_i(test_en_i),
      .clk_o    (valid_clk)
  );

  // Only the low bits of the next valley are read, and the coarse count and
  // committed dead times by the checks. The low bits of the up and down values
  // are rebuilt from the valley.
  logic unused_inputs;
  assign unused_inputs = ^{pick_next_i, coarse_i, dt_h_i, dt_l_i, a_valley_up[0], a_valley_down[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  // Edges reach the gate queues two cycles after the push stage, and an edge
  // at the valley is chosen two cycles before the valley cycle
  localparam int unsigned PUSH_LEAD = 4;

  coarse_t push_slack;

  // Edges of a period are queued before the gate outputs choose its valley
  assign push_slack = g_valley_q[TIME_W-1:FINE_W] - coarse_i - COARSE_W'(PUSH_LEAD);

  `VP_ASSERT(a_commit_lead_sufficient, h_keep |-> !push_slack[COARSE_W-1], clk_i, rst_ni)
  `VP_COVER(c_zero_clamp, e_valid_q && g_zero, clk_i, rst_ni)
  `VP_COVER(c_full_clamp_entry, e_valid_q && g_full && !e_q.high, clk_i, rst_ni)
  `VP_COVER(c_full_from_guard, e_valid_q && g_full && !e_q.high && g_guard_late, clk_i, rst_ni)
  `VP_COVER(c_start, e_valid_q && e_q.start, clk_i, rst_ni)
  `VP_COVER(c_start_low_off_saw, e_valid_q && g_start_low_off && e_q.saw, clk_i, rst_ni)
  `VP_COVER(c_start_low_off_triangle, e_valid_q && g_start_low_off && !e_q.saw, clk_i, rst_ni)
  `VP_COVER(c_start_low_off_full, e_valid_q && g_start_low_off && g_full, clk_i, rst_ni)

  vp_dead_time_check #(
      .HIGH_EDGES(HIGH_EDGES),
      .LOW_EDGES (LOW_EDGES)
  ) u_dead_time (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .coarse_i    (coarse_i),
      .push_i      (h_keep),
      .phase_i     (g_phase_q),
      .high_count_i(g_high_count_q),
      .high_i      (h_high),
      .low_count_i (g_low_count_q),
      .low_i       (h_low),
      .kill_i      (kill_i),
      .dt_h_i      (dt_h_i),
      .dt_l_i      (dt_l_i)
  );
`endif

  `VP_ASSERT(a_push_onehot, $onehot0(push_o), clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_push_known, push_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_pushed_edges_known, push_o != '0 ? {push_high_o, push_low_o} : '0, clk_i,
                   rst_ni)

endmodule
