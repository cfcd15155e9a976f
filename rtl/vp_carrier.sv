// =============================================================================
// vp_carrier.sv : phase valleys, commit points and period data
// =============================================================================

`include "vp_assert.svh"

module vp_carrier
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Time base
    input coarse_t  coarse_i,
    input logic     rec_valid_i,
    input ref_rec_t rec_i,

    // Planner
    input logic            off_valid_i,
    input pint_t [NPH-1:0] off_i,
    input logic  [NPH-1:0] active_i,

    // Phase events
    output logic [NPH-1:0] commit_o,
    output logic [NPH-1:0] valley_o,
    output logic [NPH-1:0] skip_o,

    // Period at the head of each phase
    output logic  [NPH-1:0] per_valid_o,
    output time_t [NPH-1:0] per_valley_o,
    output time_t [NPH-1:0] per_next_o,
    output pint_t [NPH-1:0] per_len_o,
    output logic  [NPH-1:0] per_active_o
);

  // ===========================================================================
  // Queue shape and leads
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = 2;

  // A period's length is known once the next valley follows it, so the tail
  // entry holds none
  localparam int unsigned LEN_DEPTH = QUEUE_DEPTH - 1;

  // Shadows load at the end of the cycle SHADOW_LEAD cycles before the valley
  // cycle, which is the cycle in which the gate outputs choose an edge at the
  // valley. The period in force then changes together with its first edge.
  localparam int unsigned SHADOW_LEAD = 3;

  // ===========================================================================
  // Lead counters
  // ===========================================================================

  coarse_t commit_cycle_q;
  coarse_t shadow_cycle_q;

  // Coarse count plus each lead, taken one cycle ahead so that the valley
  // compares start from flops. The reset values match a coarse count of 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_cycle_q <= COARSE_W'(COMMIT_LEAD);
      shadow_cycle_q <= COARSE_W'(SHADOW_LEAD);
    end else begin
      commit_cycle_q <= coarse_i + COARSE_W'(COMMIT_LEAD + 1);
      shadow_cycle_q <= coarse_i + COARSE_W'(SHADOW_LEAD + 1);
    end
  end

  // ===========================================================================
  // Reference record and next valleys
  // ===========================================================================

  time_t           rec_z_cur_q;
  time_t           rec_z_next_q;
  pint_t           rec_len_q;
  time_t           z_last_q;
  logic            z_last_ok_q;
  logic            resync;

  logic            offset_valid_q;
  logic            offset_resync_q;
  pint_t           offset_len_q;
  pint_t [NPH-1:0] offset_q;
  logic  [NPH-1:0] offset_active_q;

  logic            append_valid_q;
  logic            insert_valid_q;
  logic  [NPH-1:0] insert_late_q;
  logic            append_resync_q;
  pint_t           append_len_q;
  time_t [NPH-1:0] append_time_q;
  logic  [NPH-1:0] append_active_q;

  // A record that does not continue the last one follows a phase step
  assign resync = !z_last_ok_q || (rec_z_cur_q != z_last_q);

  // ===========================================================================
  // Valley queues
  // ===========================================================================

  time_t [NPH-1:0][  QUEUE_DEPTH-1:0] valley_time_d;
  time_t [NPH-1:0][  QUEUE_DEPTH-1:0] valley_time_q;
  pint_t [NPH-1:0][    LEN_DEPTH-1:0] valley_len_d;
  pint_t [NPH-1:0][    LEN_DEPTH-1:0] valley_len_q;
  logic  [NPH-1:0][  QUEUE_DEPTH-1:0] valley_active_d;
  logic  [NPH-1:0][  QUEUE_DEPTH-1:0] valley_active_q;
  logic  [NPH-1:0][QUEUE_COUNT_W-1:0] valley_count_d;
  logic  [NPH-1:0][QUEUE_COUNT_W-1:0] valley_count_q;
  logic  [NPH-1:0]                    committed_d;
  logic  [NPH-1:0]                    committed_q;

  logic  [NPH-1:0][  QUEUE_DEPTH-1:0] entry_late;
  logic  [NPH-1:0]                    stale;
  logic  [NPH-1:0]                    pop;
  logic  [NPH-1:0]                    flush;
  logic  [NPH-1:0]                    overflow;
  logic  [NPH-1:0]                    leave_out;
  logic  [NPH-1:0]                    tail_late;
  logic  [NPH-1:0]                    skip_q;
  logic  [NPH-1:0]                    stale_q;

  // Head compare, and every entry against the reference valley that starts
  // the new valley's period
  for (genvar i = 0; i < NPH; i++) begin : g_head
    coarse_t head_cycle;
    coarse_t commit_gap;
    logic    has_head;

    assign head_cycle = valley_time_q[i][0][TIME_W-1:FINE_W];
    assign commit_gap = commit_cycle_q - head_cycle;
    assign has_head = valley_count_q[i] != '0;

    assign commit_o[i] = has_head && !committed_q[i] && (commit_cycle_q == head_cycle);
    assign valley_o[i] = has_head && committed_q[i] && (shadow_cycle_q == head_cycle);
    assign pop[i] = stale_q[i] || valley_o[i];

    // A head whose commit point has passed is dropped in the next cycle
    assign stale[i] = has_head && !committed_q[i] && !stale_q[i] && !commit_gap[COARSE_W-1] &&
        (commit_gap != '0);

    for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry
      assign entry_late[i][k] = time_le(z_last_q, valley_time_q[i][k]);
    end
  end

  // Tail against the new valley's reference valley, a cycle ahead of the insert
  always_comb begin
    tail_late = '0;
    for (int i = 0; i < NPH; i++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (int'(valley_count_q[i]) == k + 1) begin
          tail_late[i] = entry_late[i][k];
        end
      end
    end
  end

  // Pop, flush and append. A record that does not continue the last one, as
  // after a phase step, restarts the queue.
  //
  // A tail at or after the new valley's reference valley is left by a period
  // word that shrank below the tail's offset. The new valley is then left out,
  // so the tail's period runs to a later valley. Every entry but the tail then
  // lies before the reference valley of the record after it, which keeps the
  // queue within three entries.
  always_comb begin
    valley_time_d   = valley_time_q;
    valley_len_d    = valley_len_q;
    valley_active_d = valley_active_q;
    valley_count_d  = valley_count_q;
    committed_d     = committed_q;
    flush           = '0;
    overflow        = '0;
    leave_out       = '0;
    for (int i = 0; i < NPH; i++) begin
      if (pop[i]) begin
        for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
          valley_time_d[i][k]   = valley_time_q[i][k+1];
          valley_active_d[i][k] = valley_active_q[i][k+1];
        end
        for (int k = 0; k < LEN_DEPTH - 1; k++) begin
          valley_len_d[i][k] = valley_len_q[i][k+1];
        end
        valley_len_d[i][LEN_DEPTH-1] = '0;
        valley_count_d[i] = valley_count_q[i] - 1'b1;
        committed_d[i] = 1'b0;
      end
      if (commit_o[i]) begin
        committed_d[i] = 1'b1;
      end

      // The tail compared a cycle earlier stays the tail until it pops
      if (insert_valid_q) begin
        leave_out[i] = !append_resync_q && insert_late_q[i] && (valley_count_d[i] != '0);
        overflow[i] = !append_resync_q && !leave_out[i] && (int'(valley_count_d[i]) == QUEUE_DEPTH);
      end
      if (insert_valid_q && !leave_out[i]) begin
        if (append_resync_q || overflow[i]) begin
          flush[i]          = valley_count_d[i] != '0;
          valley_count_d[i] = '0;
          committed_d[i]    = 1'b0;
        end
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          if (int'(valley_count_d[i]) == k) begin
            valley_time_d[i][k]   = append_time_q[i];
            valley_active_d[i][k] = append_active_q[i];
          end
        end
        for (int k = 0; k < LEN_DEPTH; k++) begin
          if (int'(valley_count_d[i]) == k + 1) begin
            valley_len_d[i][k] = append_len_q;
          end
          if (int'(valley_count_d[i]) == k) begin
            valley_len_d[i][k] = '0;
          end
        end
        valley_count_d[i] = valley_count_d[i] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  localparam int unsigned CARRIER_FLOPS = $bits(
      {
        rec_z_cur_q,
        rec_z_next_q,
        rec_len_q,
        z_last_q,
        z_last_ok_q,
        offset_valid_q,
        offset_resync_q,
        offset_len_q,
        offset_q,
        offset_active_q,
        append_valid_q,
        insert_valid_q,
        insert_late_q,
        append_resync_q,
        append_len_q,
        append_time_q,
        append_active_q,
        valley_time_q,
        valley_len_q,
        valley_active_q,
        valley_count_q,
        committed_q,
        skip_q,
        stale_q
      }
  );

  logic carrier_clk;

  vp_clock_gate #(
      .FLOPS(CARRIER_FLOPS)
  ) u_carrier_gate (
      .clk_i(clk_i),
      .en_i(rec_valid_i || off_valid_i || offset_valid_q || append_valid_q || insert_valid_q ||
            |commit_o || |pop || |stale || |skip_q),
      .test_en_i(test_en_i),
      .clk_o(carrier_clk)
  );

  always_ff @(posedge carrier_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      z_last_ok_q    <= 1'b0;
      offset_valid_q <= 1'b0;
      append_valid_q <= 1'b0;
      insert_valid_q <= 1'b0;
      valley_count_q <= '0;
      committed_q    <= '0;
      skip_q         <= '0;
      stale_q        <= '0;
    end else begin
      if (off_valid_i) begin
        z_last_ok_q <= 1'b1;
      end
      offset_valid_q <= off_valid_i;
      append_valid_q <= offset_valid_q;
      insert_valid_q <= append_valid_q;
      valley_count_q <= valley_count_d;
      committed_q    <= committed_d;
      stale_q        <= stale & ~flush;
      skip_q         <= stale_q | flush;
    end
  end

  // Record and valley data, read only under their valid state
  always_ff @(posedge carrier_clk) begin
    if (rec_valid_i) begin
      rec_z_cur_q  <= rec_i.z_cur;
      rec_z_next_q <= rec_i.z_next;
      rec_len_q    <= rec_i.p_int;
    end
    if (off_valid_i) begin
      z_last_q        <= rec_z_next_q;
      offset_resync_q <= resync;
      offset_len_q    <= rec_len_q;
      offset_q        <= off_i;
      offset_active_q <= active_i;
    end

    // The add runs from flops, a cycle after the offsets arrive
    if (offset_valid_q) begin
      append_resync_q <= offset_resync_q;
      append_len_q    <= offset_len_q;
      append_active_q <= offset_active_q;
      for (int i = 0; i < NPH; i++) begin
        append_time_q[i] <= z_last_q + TIME_W'(offset_q[i]);
      end
    end

    if (append_valid_q) begin
      insert_late_q <= tail_late;
    end

    valley_time_q   <= valley_time_d;
    valley_len_q    <= valley_len_d;
    valley_active_q <= valley_active_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Registered, so no input reaches an output in the same cycle
  assign skip_o = skip_q;

  for (genvar i = 0; i < NPH; i++) begin : g_period
    assign per_valid_o[i]  = int'(valley_count_q[i]) >= 2;
    assign per_valley_o[i] = valley_time_q[i][0];
    assign per_next_o[i]   = valley_time_q[i][1];
    assign per_len_o[i]    = valley_len_q[i][0];
    assign per_active_o[i] = valley_active_q[i][0];
  end

  logic unused_rec;
  assign unused_rec = ^{rec_i.pidx, rec_i.boundary, rec_i.next_boundary, rec_i.seq};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar i = 0; i < NPH; i++) begin : g_checks
    `VP_ASSERT(a_no_overflow, !overflow[i], clk_i, rst_ni)
    `VP_ASSERT(a_valley_not_missed,
               (valley_count_q[i] != '0 && committed_q[i]) |-> time_le(
                   {shadow_cycle_q, FINE_W'(0)}, {g_head[i].head_cycle, FINE_W'(0)}
               ),
               clk_i, rst_ni)
    `VP_ASSERT(
        a_valleys_ordered,
        (int'(valley_count_q[i]) >= 2) |-> !time_le(valley_time_q[i][1], valley_time_q[i][0]),
        clk_i, rst_ni)
    `VP_ASSERT(a_commit_valley_exclusive, !(commit_o[i] && valley_o[i]), clk_i, rst_ni)
  end

  // The offset, append and insert stages hold one record each
  `VP_ASSERT(a_offsets_spaced, off_valid_i |=> !off_valid_i, clk_i, rst_ni)
  `VP_ASSERT(a_lead_counter, commit_cycle_q == coarse_i + COARSE_W'(COMMIT_LEAD), clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_commit_known, commit_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_valley_known, valley_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_skip_known, skip_o, clk_i, rst_ni)

endmodule
