// =============================================================================
// vp_link_sim.sv : link proof harness driven by random frames in simulation
// =============================================================================

module vp_link_sim
  import vp_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  logic   clk = 1'b0;
  logic   send;
  frame_t frame;

  always #1 clk = !clk;

  vp_link_fv u_fv (
      .clk_i  (clk),
      .send_i (send),
      .frame_i(frame)
  );

  // Well-formed frames of the harness's types, offered at random
  function automatic frame_t random_frame();
    frame_t f;
    f            = frame_t'({$urandom, $urandom, $urandom});
    f.ftype      = frame_type_e'($urandom_range(2, 0));
    f.n_active   = nact_t'($urandom_range(MAX_N, 1));
    f.cmd.n_new  = nact_t'($urandom_range(MAX_N, 1));
    return f;
  endfunction

  int unsigned sent;

  initial begin
    send  = 1'b0;
    frame = '0;
    sent  = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      send  = ($urandom_range(63, 0) == 0);
      frame = random_frame();
      if (send && u_fv.tx_ready) sent++;
    end
    $display("link simulation: %0d cycles, %0d frames accepted", CYCLES, sent);
    if (sent < 100) $error("only %0d frames accepted", sent);
    $finish;
  end

endmodule
