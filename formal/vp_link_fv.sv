// =============================================================================
// vp_link_fv.sv : formal harness of transmitter into receiver
// =============================================================================

module vp_link_fv
  import vp_pkg::*;
#(
    // Frame types the transmitter is offered, one bit per type
    parameter logic [3:0] TYPES = 4'b0111
) (
    input logic   clk_i,
    input logic   send_i,
    input frame_t frame_i
);

  logic clk;
  logic rst_n;

  assign clk = clk_i;

  vp_fv_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Coarse counter from any start value, so the wrap is reached
  coarse_t coarse_q;

  always_ff @(posedge clk) begin
    coarse_q <= coarse_q + 1'b1;
  end

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  logic    tx_ready;
  logic    line;
  logic    launch;
  coarse_t launch_coarse;

  vp_link_tx u_tx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .coarse_i       (coarse_q),
      .send_i         (send_i),
      .frame_i        (frame_i),
      .ready_o        (tx_ready),
      .line_o         (line),
      .launch_o       (launch),
      .launch_coarse_o(launch_coarse)
  );

  // ===========================================================================
  // Ideal TDC
  // ===========================================================================

  // The line changes just after a clock edge, so every rising transition has
  // code 0 and is reported TDC_LATENCY cycles later
  logic                   line_q;
  logic [TDC_LATENCY-1:0] report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q   <= 1'b0;
      report_q <= '0;
    end else begin
      line_q   <= line;
      report_q <= {report_q[TDC_LATENCY-2:0], line && !line_q};
    end
  end

  // ===========================================================================
  // Receiver
  // ===========================================================================

  logic       rx_edge;
  logic       rx_busy;
  logic       rx_done;
  rx_result_t rx_result;

  vp_link_rx u_rx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (1'b0),
      .rx_en_i    (1'b1),
      .line_i     (line),
      .tdc_valid_i(report_q[TDC_LATENCY-1]),
      .tdc_code_i (fine_t'(0)),
      .coarse_i   (coarse_q),
      .edge_o     (rx_edge),
      .busy_o     (rx_busy),
      .done_o     (rx_done),
      .result_o   (rx_result)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  m_types :
  assume property (@(posedge clk) !rst_n || !send_i || TYPES[frame_i.ftype]);

  vp_link_props u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .coarse_i       (coarse_q),
      .send_i         (send_i),
      .frame_i        (frame_i),
      .tx_ready_i     (tx_ready),
      .line_i         (line),
      .launch_i       (launch),
      .launch_coarse_i(launch_coarse),
      .rx_done_i      (rx_done),
      .rx_result_i    (rx_result)
  );

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================

  // With an ideal line the receiver runs exactly two cycles behind the
  // transmitter, so its decoder state follows from the transmitter's position
  // in the frame and from the frame in flight. These lemmas pin that relation
  // down, which makes the report properties provable by induction.
  localparam int unsigned FRAME_W = $bits(frame_t);
  localparam int unsigned HDR_W = $bits(frame_type_e) + 2 + SEQ_W;
  localparam int unsigned LOAD_W = PRE_BITS + FRAME_W;
  localparam int unsigned POS_W = 11;
  localparam int unsigned IDLE_RUN = BIT_CYCLES + 4;
  localparam int unsigned SYNC_LAG = 2;
  localparam int unsigned GAP_LAST = MIN_GAP_BITS * BIT_CYCLES - 2;

  // Unit states, as encoded in the transmitter and receiver
  localparam logic [1:0] TxIdle = 2'd0;
  localparam logic [1:0] TxSend = 2'd1;
  localparam logic [1:0] TxGap = 2'd2;
  localparam logic [2:0] RxOff = 3'd0;
  localparam logic [2:0] RxHunt = 3'd3;
  localparam logic [2:0] RxBit = 3'd4;
  localparam logic [2:0] RxGap = 3'd5;

  typedef logic [POS_W-1:0] pos_t;

  function automatic int payload_bits(frame_type_e frame_type);
    int count;

    count = FRAME_W;
    if (frame_type == FT_CAL_REQ) begin
      count = HDR_W;
    end else if (frame_type == FT_CAL_RESP) begin
      count = HDR_W + CORR_W;
    end
    return count;
  endfunction

  // Payload in the order sent, first bit at the top
  function automatic logic [FRAME_W-1:0] payload_of(frame_t frame);
    logic [FRAME_W-1:0] bits;

    bits = frame;
    if (frame.ftype == FT_CAL_REQ) begin
      bits = {bits[FRAME_W-1-:HDR_W], {(FRAME_W - HDR_W) {1'b0}}};
    end else if (frame.ftype == FT_CAL_RESP) begin
      bits = {bits[FRAME_W-1-:HDR_W], frame.corr, {(FRAME_W - HDR_W - CORR_W) {1'b0}}};
    end
    return bits;
  endfunction

  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] crc, logic bit_value);
    return {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ bit_value) ? CRC_POLY : '0);
  endfunction

  // CRC over the first count payload bits
  function automatic logic [CRC_W-1:0] crc_prefix(logic [FRAME_W-1:0] bits, int count);
    logic [CRC_W-1:0] crc;

    crc = CRC_INIT;
    for (int k = 0; k < FRAME_W; k++) begin
      if (k < count) begin
        crc = crc_step(crc, bits[FRAME_W-1-k]);
      end
    end
    return crc;
  endfunction

  // Bit index of the frame as sent: preamble and payload, then the CRC
  function automatic logic sent_bit(logic [LOAD_W-1:0] load_bits, logic [CRC_W-1:0] crc,
                                    int crc_start, int index);
    logic value;

    if (index < crc_start) begin
      value = load_bits[LOAD_W-1-index];
    end else begin
      value = crc[CRC_W-1-(index-crc_start)];
    end
    return value;
  endfunction

  // Transmitter and receiver fields
  logic        [1:0] tx_state;
  int                tx_bit;
  int                tx_phase;
  logic              tx_value;
  int                tx_gap;
  logic        [2:0] rx_state;
  frame_type_e       frame_type;

  assign tx_state   = u_tx.ser_q.state;
  assign tx_bit     = int'(u_tx.ser_q.bit_index);
  assign tx_phase   = int'(u_tx.ser_q.phase);
  assign tx_value   = u_tx.ser_q.bit_value;
  assign tx_gap     = int'(u_tx.ser_q.gap);
  assign rx_state   = u_rx.dec_q.state;
  assign frame_type = u_props.frame_q.ftype;

  // Frame in flight and positions in it
  logic               after_reset;
  int                 bits;
  int                 payload_count;
  int                 crc_start;
  pos_t               tx_pos;
  pos_t               pos;
  logic [FRAME_W-1:0] payload;
  logic [ LOAD_W-1:0] load;
  logic [  CRC_W-1:0] crc_full;

  assign after_reset   = (tx_state == TxGap) && (tx_bit == 0);
  assign payload_count = payload_bits(frame_type);
  assign bits          = PRE_BITS + payload_count + CRC_W;
  assign crc_start     = bits - CRC_W;
  assign tx_pos        = pos_t'(tx_bit * BIT_CYCLES + tx_phase);
  assign pos           = (tx_state == TxSend) ? tx_pos : pos_t'(bits * BIT_CYCLES + tx_gap);
  assign payload       = payload_of(u_props.frame_q);
  assign load          = {PREAMBLE, payload};
  assign crc_full      = crc_prefix(payload, payload_count);

  // What the receiver holds at its own position
  int               rx_bit;
  int               rx_phase;
  int               decided;
  int               stored;
  logic             rx_chip;
  logic [CRC_W-1:0] rx_crc;
  logic [CRC_W-1:0] tx_crc;

  always_comb begin
    rx_bit   = tx_bit;
    rx_phase = tx_phase - SYNC_LAG;
    if (tx_phase < SYNC_LAG) begin
      rx_bit   = tx_bit - 1;
      rx_phase = tx_phase + BIT_CYCLES - SYNC_LAG;
    end

    // Bits decided at the mid-bit transition, payload bits stored
    decided = rx_bit + ((rx_phase > CHIP_CYCLES) ? 1 : 0);
    stored  = decided - PRE_BITS;
    if (stored < 0) begin
      stored = 0;
    end else if (stored > payload_count) begin
      stored = payload_count;
    end

    // First chip, sampled in the middle of the chip
    rx_chip = 1'b0;
    if (rx_phase > CHIP_CYCLES / 2) begin
      rx_chip = sent_bit(load, crc_full, crc_start, rx_bit);
    end else if (rx_bit > 0) begin
      rx_chip = sent_bit(load, crc_full, crc_start, rx_bit - 1);
    end

    // Received CRC bits shift the remainder out
    rx_crc = crc_prefix(payload, stored);
    if (decided > crc_start) begin
      rx_crc = crc_full << (decided - crc_start);
    end

    // The transmitter folds in each payload bit as it starts it
    tx_crc = crc_prefix(payload, (tx_bit > PRE_BITS - 1) ? tx_bit - (PRE_BITS - 1) : 0);
    if (tx_bit >= crc_start) begin
      tx_crc = crc_full << (tx_bit - crc_start + 1);
    end
  end

  // Line history and the TDC report seen by the receiver
  logic line_d1_q;
  logic line_d2_q;
  logic line_d3_q;
  logic report_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_d1_q     <= 1'b0;
      line_d2_q     <= 1'b0;
      line_d3_q     <= 1'b0;
      report_seen_q <= 1'b0;
    end else begin
      line_d1_q     <= line;
      line_d2_q     <= line_d1_q;
      line_d3_q     <= line_d2_q;
      report_seen_q <= report_q[TDC_LATENCY-1];
    end
  end

  // Frame in flight: well formed and carrying only the fields of its type
  logic frame_clean;

  always_comb begin
    frame_clean = 1'b0;
    if (frame_type == FT_SYNC) begin
      frame_clean = (u_props.frame_q.n_active != '0) &&
          (u_props.frame_q.n_active <= nact_t'(MAX_N)) &&
          (!u_props.frame_q.cmd.valid || ((u_props.frame_q.cmd.n_new != '0) &&
                                          (u_props.frame_q.cmd.n_new <= nact_t'(MAX_N))));
    end else if (frame_type == FT_CAL_RESP) begin
      frame_clean = !u_props.frame_q.cal_follows &&
          (u_props.frame_q.n_active == '0) && (u_props.frame_q.cmd == '0);
    end else if (frame_type == FT_CAL_REQ) begin
      frame_clean = !u_props.frame_q.corr_valid && !u_props.frame_q.cal_follows &&
          (u_props.frame_q[FRAME_W-HDR_W-1:0] == '0);
    end
  end

  // Transmitter against the frame in flight
  logic tx_ok;
  logic send_ok;
  logic gap_ok;

  assign send_ok = (u_tx.ser_q.ftype == frame_type) && (tx_bit < bits) && (tx_phase < BIT_CYCLES) &&
      (tx_value == sent_bit(
      load, crc_full, crc_start, tx_bit
  )) && (u_tx.ser_q.line == ((tx_phase < CHIP_CYCLES) ? tx_value : !tx_value)) &&
      (u_tx.ser_q.data == (load[LOAD_W-2:0] << ((tx_bit < crc_start) ? tx_bit : crc_start - 1))) &&
      (u_tx.ser_q.crc == tx_crc) && (u_tx.ser_q.launch == (tx_pos == '0)) &&
      (launch_coarse == coarse_q - coarse_t'(tx_pos));

  assign gap_ok = !u_tx.ser_q.line && !u_tx.ser_q.launch && (tx_gap <= GAP_LAST) &&
      (after_reset || ((u_tx.ser_q.ftype == frame_type) && (tx_bit == bits - 1) &&
                       (tx_phase == 0) &&
                       (tx_value == sent_bit(
      load, crc_full, crc_start, bits - 1
  ))));

  always_comb begin
    unique case (tx_state)
      TxSend:  tx_ok = send_ok;
      TxGap:   tx_ok = gap_ok;
      TxIdle:  tx_ok = !u_tx.ser_q.line && !u_tx.ser_q.launch;
      default: tx_ok = 1'b0;
    endcase
  end

  // Receiver against the transmitter's position
  logic rx_ok;
  logic bit_ok;
  logic hunt_ok;
  logic rx_gap_ok;
  logic tdc_ok;
  int   low_floor;

  assign low_floor = (tx_gap - SYNC_LAG > IDLE_RUN) ? IDLE_RUN : tx_gap - SYNC_LAG;

  assign bit_ok = (rx_state == RxBit) && (int'(u_rx.dec_q.bit_index) == rx_bit) &&
      (int'(u_rx.dec_q.phase) == rx_phase) && (u_rx.dec_q.chip == rx_chip) &&
      (u_rx.dec_q.mid_seen == (rx_phase > CHIP_CYCLES)) &&
      (u_rx.dec_q.fields == (payload >> (FRAME_W - stored))) && (u_rx.dec_q.crc == rx_crc) &&
      (u_rx.dec_q.ftype == ((decided > PRE_BITS + 1) ? frame_type : FT_SYNC)) &&
      !u_rx.dec_q.partial && !u_rx.dec_q.pair_wait && u_rx.dec_q.ts_ok &&
      (u_rx.dec_q.ts == u_props.stamp_q) && (u_rx.dec_q.edge_seen == (tx_pos == pos_t'(3))) &&
      !u_rx.dec_q.done;

  assign hunt_ok = (u_rx.low_run_q == 5'(IDLE_RUN)) && !u_rx.dec_q.edge_seen &&
      !u_rx.dec_q.done && ((rx_state == RxHunt) || (after_reset && (rx_state == RxOff)));

  assign rx_gap_ok = (rx_state == RxGap) && (int'(u_rx.dec_q.gap) == tx_gap) &&
      (u_rx.dec_q.done == (tx_gap == 0)) && !u_rx.dec_q.edge_seen &&
      ((tx_gap < SYNC_LAG) || (int'(u_rx.low_run_q) >= low_floor));

  assign tdc_ok = (u_rx.dec_q.tdc_valid == report_seen_q) &&
      (!u_rx.dec_q.tdc_valid || (u_rx.dec_q.tdc_ts == {coarse_q - coarse_t'(3), FINE_W'(0)}));

  always_comb begin
    if ((tx_state == TxSend) && (tx_pos > pos_t'(SYNC_LAG))) begin
      rx_ok = bit_ok;
    end else if ((tx_state == TxSend) || (tx_state == TxIdle) || after_reset) begin
      rx_ok = hunt_ok;
    end else begin
      rx_ok = rx_gap_ok;
    end
    rx_ok = rx_ok && tdc_ok && (int'(u_rx.low_run_q) <= IDLE_RUN);
  end

  // Line samplers and the idle run follow the line
  logic sync_ok;

  assign sync_ok = (u_rx.u_line_sync.meta_q == line_d1_q) &&
      ((u_rx.low_run_q == '0) == line_d3_q) && (u_rx.u_line_sync.sync_q == line_d2_q) &&
      (line_q == line_d1_q) && (u_props.line_q == line_d1_q);

  // Reference registers follow the frame in flight
  logic props_ok;

  always_comb begin
    if (tx_state == TxSend) begin
      props_ok = frame_clean && u_props.pending_q && (u_props.led_q == (tx_pos != '0)) &&
          ((tx_pos == '0) || ((u_props.stamp_q == {coarse_q - coarse_t'(tx_pos), FINE_W'(0)}) &&
                              (int'(u_props.age_q) == int'(tx_pos) - 1)));
    end else if ((tx_state == TxGap) && !after_reset) begin
      props_ok = frame_clean && (u_props.pending_q == (tx_gap == 0)) &&
          (u_props.led_q == (tx_gap == 0)) &&
          ((tx_gap != 0) || ((u_props.stamp_q == {coarse_q - coarse_t'(pos), FINE_W'(0)}) &&
                             (int'(u_props.age_q) == int'(pos) - 1)));
    end else begin
      props_ok = !u_props.pending_q && !u_props.led_q;
    end
  end

  l_transmitter :
  assert property (@(posedge clk) !rst_n || tx_ok);

  l_receiver :
  assert property (@(posedge clk) !rst_n || rx_ok);

  l_samplers :
  assert property (@(posedge clk) !rst_n || sync_ok);

  l_reference :
  assert property (@(posedge clk) !rst_n || props_ok);

  // State behind each clock gate holds while the gate is closed
  l_gate_holds :
  assert property (@(posedge clk) !rst_n ||
      ((u_tx.ser_clk_en || (u_tx.ser_d == u_tx.ser_q)) &&
       (u_rx.idle_clk_en || (u_rx.low_run_d == u_rx.low_run_q)) &&
       (u_rx.dec_clk_en || (u_rx.dec_d == u_rx.dec_q))));

endmodule
