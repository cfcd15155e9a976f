// =============================================================================
// vp_master_time.sv : shared serial conversion of local time to master time
// =============================================================================

`include "vp_assert.svh"

module vp_master_time
  import vp_pkg::*;
#(
    parameter int unsigned PORTS = 3,
    parameter logic [PORTS-1:0] LONG = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Clients, port 0 first
    input  mt_req_t [PORTS-1:0] req_i,
    output mt_rsp_t [PORTS-1:0] rsp_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned FREQ_W = MT_FREQ_W;
  localparam int unsigned SHORT_W = MT_SHORT_W;
  localparam int unsigned LONG_W = MT_LONG_W;
  localparam int unsigned RESULT_W = MT_RESULT_W;
  localparam int unsigned CORR_SHIFT = CORR_FRAC - FINE_W;
  localparam int unsigned ACC_W = FREQ_W + 1;
  localparam int unsigned PROD_W = ACC_W + LONG_W;
  localparam int unsigned SHORT_PROD_W = ACC_W + SHORT_W;
  localparam int unsigned DROP = 28 - CORR_SHIFT;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned STEP_W = $clog2(LONG_W + 1);
  localparam int unsigned LOW_W = RESULT_W / 2;

  localparam logic [STEP_W-1:0] SHORT_LAST = STEP_W'(SHORT_W - 1);
  localparam logic [STEP_W-1:0] LONG_LAST = STEP_W'(LONG_W - 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic              busy;
    logic              align;
    logic              final_step;
    logic              long_op;
    logic [PORT_W-1:0] owner;
    logic [STEP_W-1:0] step;
    logic [PORTS-1:0]  done;
  } ctl_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  ctl_t                                         ctl_d;
  ctl_t                                         ctl_q;
  logic                                         gate_en;
  logic                                         clk_gated;

  logic        [         PORTS-1:0]             req;
  logic        [         PORTS-1:0][LONG_W-1:0] x;
  logic        [         PORTS-1:0][FREQ_W-1:0] y;
  mt_result_t  [         PORTS-1:0]             offset;
  logic        [         PORTS-1:0]             free;
  logic        [         PORTS-1:0]             grant;
  logic                                         start;
  logic        [        PORT_W-1:0]             start_port;
  logic                                         last_step;
  logic                                         multiply;

  // Operands and product, in data flops without reset that every job loads
  logic        [        LONG_W-1:0]             x_q;
  logic signed [        FREQ_W-1:0]             y_q;
  mt_result_t                                   offset_q;
  mt_result_t                                   base_q;
  logic        [         LOW_W-1:0]             low_q;
  logic                                         carry_q;
  logic        [RESULT_W-LOW_W-1:0]             high_inv_q;
  mt_result_t                                   dropped;
  logic        [           LOW_W:0]             low_sum;
  logic        [        PROD_W-1:0]             prod_q;
  mt_result_t                                   result_q;

  logic signed [         ACC_W-1:0]             acc_next;
  logic signed [        PROD_W-1:0]             product;
  logic signed [      RESULT_W-1:0]             scaled;
  logic signed [        PROD_W-1:0]             short_product;
  logic signed [        PROD_W-1:0]             long_product;
  mt_result_t                                   result_d;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // A port may start when the unit is free, in its last cycle, or running a
  // port of lower priority, whose job is abandoned and started again later
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      req[p]    = req_i[p].req;
      x[p]      = req_i[p].x;
      y[p]      = req_i[p].y;
      offset[p] = req_i[p].offset;
      free[p]   = !ctl_q.busy || ctl_q.final_step || (PORT_W'(p) < ctl_q.owner);
    end
  end

  always_comb begin
    grant      = '0;
    start_port = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (req[p] && free[p] && !ctl_q.done[p] && !(ctl_q.busy && (ctl_q.owner == PORT_W'(p)))) begin
        grant      = '0;
        grant[p]   = 1'b1;
        start_port = PORT_W'(p);
      end
    end
  end

  assign start = |grant;

  assign multiply = ctl_q.busy && !ctl_q.align && !ctl_q.final_step;
  assign last_step = ctl_q.step == (ctl_q.long_op ? LONG_LAST : SHORT_LAST);

  // ===========================================================================
  // Shift-add product, low bit of the operand first
  // ===========================================================================

  assign acc_next = $signed(prod_q[PROD_W-1-:ACC_W]) + (prod_q[0] ? ACC_W'(y_q) : ACC_W'(0));

  // A short operand leaves its product in the top bits
  assign product = ctl_q.long_op ? long_product : short_product;

  // ===========================================================================
  // Result: x scaled to correction units, minus the rounded product, plus offset
  // ===========================================================================

  // The scaled operand and the offset are added in the first step. The rounded
  // product is then subtracted over two cycles, low half first, because one
  // adder of the full width does not fit a cycle after the alignment select.
  assign scaled = RESULT_W'({x_q, {CORR_SHIFT{1'b0}}});
  assign short_product = PROD_W'($signed(prod_q[PROD_W-1-:SHORT_PROD_W]));
  assign long_product = $signed(prod_q);
  assign dropped = RESULT_W'(product >>> DROP);
  assign low_sum = {1'b0, base_q[LOW_W-1:0]} + {1'b0, ~dropped[LOW_W-1:0]} +
      (LOW_W + 1)'(!product[DROP-1]);
  assign result_d = {base_q[RESULT_W-1:LOW_W] + high_inv_q + (RESULT_W - LOW_W)'(carry_q), low_q};

  always_ff @(posedge clk_gated) begin
    if (start) begin
      x_q      <= x[start_port];
      y_q      <= y[start_port];
      offset_q <= offset[start_port];
      prod_q   <= PROD_W'(x[start_port]);
    end else if (multiply) begin
      prod_q <= {acc_next[ACC_W-1], acc_next, prod_q[LONG_W-1:1]};
    end
    if (multiply && (ctl_q.step == '0)) begin
      base_q <= scaled + offset_q;
    end
    if (ctl_q.align) begin
      low_q      <= low_sum[LOW_W-1:0];
      carry_q    <= low_sum[LOW_W];
      high_inv_q <= ~dropped[RESULT_W-1:LOW_W];
    end
    if (ctl_q.final_step) begin
      result_q <= result_d;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  always_comb begin
    ctl_d      = ctl_q;
    ctl_d.done = '0;

    if (ctl_q.final_step) begin
      ctl_d.busy              = 1'b0;
      ctl_d.final_step        = 1'b0;
      ctl_d.done[ctl_q.owner] = 1'b1;
    end else if (ctl_q.align) begin
      ctl_d.align      = 1'b0;
      ctl_d.final_step = 1'b1;
    end else if (ctl_q.busy) begin
      ctl_d.step = ctl_q.step + 1'b1;
      if (last_step) begin
        ctl_d.align = 1'b1;
      end
    end

    if (start) begin
      ctl_d.busy       = 1'b1;
      ctl_d.align      = 1'b0;
      ctl_d.final_step = 1'b0;
      ctl_d.long_op    = LONG[start_port];
      ctl_d.owner      = start_port;
      ctl_d.step       = '0;
    end
  end

  // Flops that synthesis keeps behind the gate. ctl_q.long_op is merged into
  // a decode of ctl_q.owner. The product's top two bits stay equal, so one is
  // merged, and only HIGH_KEPT bits above the low half of the dropped product
  // differ from its sign. The offsets of the three clients are half a fine
  // step, shifted left by LOG2 at most for the requester, so OFFSET_KEPT bits
  // of offset_q are not sign copies.
  localparam int unsigned CTL_KEPT = $bits(ctl_t) - 1;
  localparam int unsigned HIGH_KEPT = PROD_W - 1 - DROP - LOW_W;
  localparam int unsigned OFFSET_KEPT = CORR_SHIFT + 8;
  localparam int unsigned PROD_KEPT = PROD_W - 1;
  localparam int unsigned GATED_FLOPS = CTL_KEPT + LONG_W + FREQ_W + 2 * RESULT_W + LOW_W + 1 +
      HIGH_KEPT + OFFSET_KEPT + PROD_KEPT;

  assign gate_en = ctl_q.busy || (|req) || (|ctl_q.done);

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
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rsp_o[p].grant  = grant[p];
      rsp_o[p].done   = ctl_q.done[p];
      rsp_o[p].result = result_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  logic                     abandon;
  logic                     product_exact;
  logic signed [PROD_W-1:0] expected;

  assign abandon = start && ctl_q.busy && !ctl_q.final_step;
  assign expected = PROD_W'($signed({1'b0, x_q}) * y_q);
  assign product_exact = (product == expected);
`endif

  `VP_ASSERT_KNOWN(GrantKnown_A, grant, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(DoneKnown_A, ctl_q.done, clk_i, rst_ni)
  `VP_ASSERT(ResultKnown_A, |ctl_q.done |-> !$isunknown(result_q), clk_i, rst_ni)
  `VP_ASSERT(OneGrant_A, $onehot0(grant), clk_i, rst_ni)
  `VP_ASSERT(OneDone_A, $onehot0(ctl_q.done), clk_i, rst_ni)
  `VP_ASSERT(ShortFits_A, start && !LONG[start_port] |-> (x[start_port][LONG_W-1:SHORT_W] == '0),
             clk_i, rst_ni)
  `VP_ASSERT(ProductExact_A, ctl_q.align |-> product_exact, clk_i, rst_ni)
  `VP_ASSERT(OnlyLastAbandoned_A, abandon |-> ctl_q.owner == PORT_W'(PORTS - 1), clk_i, rst_ni)
  `VP_ASSERT(GateHolds_A, !gate_en |-> ctl_d == ctl_q, clk_i, rst_ni)
  `VP_COVER(Abandoned_C, abandon, clk_i, rst_ni)
  `VP_COVER(StartOnFinal_C, start && ctl_q.final_step, clk_i, rst_ni)

endmodule
