// =============================================================================
// vp_eq_m09_tb.sv : stimulus that tells mutant M09 from the planner
// =============================================================================

// Prints every event word and the final count. The original keeps a count of
// 32 and raises nothing. The mutant takes 4 with CMD_APPLY and CMD_LATE.
module vp_eq_m09_tb;
  import vp_pkg::*;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  sync_state_e           state = ST_OFF;
  logic                  locked = 1'b0;
  logic                  boundary = 1'b0;
  seq_t                  seq = '0;
  logic                  rpt_valid = 1'b0;
  frame_rpt_t            rpt = '0;

  logic                  off_valid;
  pint_t       [NPH-1:0] off;
  logic        [NPH-1:0] active;
  nact_t                 n;
  logic                  cmd_pending;
  cmd_t                  cmd;
  events_t               events;

  always #1 clk = !clk;

  vp_planner u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_en_i    (1'b0),
      .phase_base_i (5'd0),
      .state_i      (state),
      .locked_i     (locked),
      .rec_valid_i  (1'b0),
      .rec_i        ('0),
      .boundary_i   (boundary),
      .seq_i        (seq),
      .rpt_valid_i  (rpt_valid),
      .rpt_i        (rpt),
      .off_valid_o  (off_valid),
      .off_o        (off),
      .active_o     (active),
      .n_o          (n),
      .cmd_pending_o(cmd_pending),
      .cmd_o        (cmd),
      .events_o     (events)
  );

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (events != '0)) $display("cycle %0d: n %0d, events %05x", cycle, n, events);
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #0.1;
  endtask

  // One report, held for one cycle, then time for its delay line
  task automatic report(logic acquire, seq_t win_seq, nact_t n_active);
    rpt_valid    = 1'b1;
    rpt.acquire  = acquire;
    rpt.seq_jump = 1'b0;
    rpt.win_seq  = win_seq;
    rpt.n_active = n_active;
    rpt.cmd      = '0;
    wait_cycles(1);
    rpt_valid = 1'b0;
    wait_cycles(8);
  endtask

  initial begin
    // Reset falls after time 0, so that the asynchronous reset sees an edge
    // in a two-state simulator. It is released at sequence 0.
    #0.5 rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    // Step in ACQUIRE
    state = ST_ACQUIRE;
    wait_cycles(2);
    report(1'b1, 8'h00, 6'd32);

    // Locked report for the sequence held at reset
    state  = ST_TRACK;
    locked = 1'b1;
    wait_cycles(2);
    report(1'b0, 8'h00, 6'd4);

    // Next boundary
    seq      = 8'h01;
    boundary = 1'b1;
    wait_cycles(1);
    boundary = 1'b0;
    wait_cycles(8);

    $display("final: n %0d", n);
    $finish;
  end

endmodule
