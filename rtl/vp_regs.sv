// =============================================================================
// vp_regs.sv : APB4 register file, counters and events
// =============================================================================

`include "vp_assert.svh"

module vp_regs
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // APB4 slave
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Configuration out
    output cfg_t           cfg_o,
    output logic [NPH-1:0] fault_clr_o,

    // Status, events and capture in
    input status_t  status_i,
    input events_t  events_i,
    input logic     cap_valid_i,
    input capture_t cap_i,

    // Interrupt
    output logic irq_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = ADDR_W - WORD_LSB;

  typedef logic [ADDR_W-1:0] offset_t;
  typedef logic [WORD_W-1:0] word_t;

  localparam offset_t OFF_ID = 12'h000;
  localparam offset_t OFF_CTRL = 12'h004;
  localparam offset_t OFF_STATUS = 12'h008;
  localparam offset_t OFF_CMD_STATUS = 12'h00C;
  localparam offset_t OFF_P_NOM_FRAC = 12'h010;
  localparam offset_t OFF_P_NOM_INT = 12'h014;
  localparam offset_t OFF_FRAME = 12'h018;
  localparam offset_t OFF_WIN = 12'h01C;
  localparam offset_t OFF_WIN_GROW = 12'h020;
  localparam offset_t OFF_GUARD = 12'h024;
  localparam offset_t OFF_HOLDOVER = 12'h028;
  localparam offset_t OFF_LOCK = 12'h02C;
  localparam offset_t OFF_KP_ACQ = 12'h030;
  localparam offset_t OFF_KI_ACQ = 12'h034;
  localparam offset_t OFF_KP_TRK = 12'h038;
  localparam offset_t OFF_KI_TRK = 12'h03C;
  localparam offset_t OFF_I_MAX = 12'h040;
  localparam offset_t OFF_RECIP = 12'h044;
  localparam offset_t OFF_PHASE_CFG = 12'h048;
  localparam offset_t OFF_DEADTIME = 12'h04C;
  localparam offset_t OFF_MIN_PULSE = 12'h050;
  localparam offset_t OFF_CAL_CTRL = 12'h054;
  localparam offset_t OFF_HOP_DEFAULT = 12'h058;
  localparam offset_t OFF_HOP_DELAY = 12'h05C;
  localparam offset_t OFF_PHASE_ERR = 12'h080;
  localparam offset_t OFF_PERIOD_INT = 12'h084;
  localparam offset_t OFF_PERIOD_FRAC = 12'h088;
  localparam offset_t OFF_INTEG = 12'h08C;
  localparam offset_t OFF_FREQ_EST = 12'h090;
  localparam offset_t OFF_ARRIVAL = 12'h094;
  localparam offset_t OFF_PHASE_STATUS = 12'h098;
  localparam offset_t OFF_FAULT = 12'h09C;
  localparam offset_t OFF_MISS_CNT = 12'h0A0;
  localparam offset_t OFF_CRC_CNT = 12'h0A4;
  localparam offset_t OFF_CODE_CNT = 12'h0A8;
  localparam offset_t OFF_WINREJ_CNT = 12'h0AC;
  localparam offset_t OFF_SEQJUMP_CNT = 12'h0B0;
  localparam offset_t OFF_TDCMISS_CNT = 12'h0B4;
  localparam offset_t OFF_CAP_TS = 12'h0C0;
  localparam offset_t OFF_CAP_SEQ = 12'h0C4;
  localparam offset_t OFF_CAP_ERR = 12'h0C8;
  localparam offset_t OFF_EVENT = 12'h0E0;
  localparam offset_t OFF_EVENT_EN = 12'h0E4;
  localparam offset_t OFF_VERSION = 12'h0FC;

  localparam logic [15:0] ID_MAGIC = 16'h5650;

  // Counters, in map order
  localparam int unsigned CNT_W = 16;
  localparam int unsigned NCNT = 6;

  typedef logic [CNT_W-1:0] count_t;

  localparam offset_t CNT_OFFSET[NCNT] = '{
      OFF_MISS_CNT,
      OFF_CRC_CNT,
      OFF_CODE_CNT,
      OFF_WINREJ_CNT,
      OFF_SEQJUMP_CNT,
      OFF_TDCMISS_CNT
  };

  localparam int unsigned CNT_EVENT[NCNT] = '{
      EV_MISS,
      EV_CRC_ERR,
      EV_CODE_ERR,
      EV_WIN_REJ,
      EV_SEQ_JUMP,
      EV_TDC_MISS
  };

  // Field widths
  localparam int unsigned GAIN_MANT_W = 18;
  localparam int unsigned GAIN_SHIFT_LSB = 24;
  localparam int unsigned GAIN_SHIFT_W = 6;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam cfg_t CFG_RESET = '{
      en: 1'b0,
      gate_en: 1'b0,
      p_nom: P_NOM_RESET,
      frame_m: 8'd16,
      win: 20'(16 << FINE_W),
      win_grow: 20'(1 << FINE_W),
      guard: 16'd96,
      holdover_limit: 8'd32,
      lock_thresh: 16'(1 << FINE_W),
      lock_count: 4'd4,
      kp_acq: '{shift: 6'd17, mant: 18'h20000},
      ki_acq: '{shift: 6'd19, mant: 18'h20000},
      kp_trk: '{shift: 6'd20, mant: 18'h31EB8},
      ki_trk: '{shift: 6'd25, mant: 18'h28F5C},
      i_max: 31'h2000_0000,
      recip: '{shift: 6'(8 + FINE_W), mant: 18'd139810},
      phase_base: 5'd0,
      mode: 8'd0,
      dt_h: 16'(16 << FINE_W),
      dt_l: 16'(16 << FINE_W),
      min_pulse: 16'(4 << FINE_W),
      cal_start: 1'b0,
      cal_log2: 3'd3,
      cal_retry: 4'd8,
      cal_timeout: 16'd2048,
      hop_default: '0
  };

  // Flops behind the clock gate
  localparam int unsigned CFG_FLOPS = $bits(cfg_t);
  localparam int unsigned CAP_FLOPS = $bits(capture_t);
  localparam int unsigned GATED_FLOPS = CFG_FLOPS + PERIOD_FRAC_W + NCNT * CNT_W + 2 * EV_W
      + CAP_FLOPS + NPH + 2;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Byte-masked write of a register image
  function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data,
                                             logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] gain_image(gain_t gain);
    logic [31:0] image;
    image = '0;
    image[GAIN_MANT_W-1:0] = gain.mant;
    image[GAIN_SHIFT_LSB+:GAIN_SHIFT_W] = gain.shift;
    return image;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  cfg_t                         cfg_d;
  cfg_t                         cfg_q;
  logic     [PERIOD_FRAC_W-1:0] frac_stage_d;
  logic     [PERIOD_FRAC_W-1:0] frac_stage_q;
  count_t   [         NCNT-1:0] count_d;
  count_t   [         NCNT-1:0] count_q;
  events_t                      event_d;
  events_t                      event_q;
  events_t                      event_en_d;
  events_t                      event_en_q;
  capture_t                     cap_d;
  capture_t                     cap_q;
  logic     [          NPH-1:0] fault_clr_d;
  logic     [          NPH-1:0] fault_clr_q;
  logic                         irq_d;
  logic                         irq_q;
  logic                         ready_q;

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                         access;
  logic                         wr_access;
  logic                         rd_access;
  word_t                        word;

  assign access    = psel_i & penable_i & ready_q;
  assign wr_access = access & pwrite_i;
  assign rd_access = access & ~pwrite_i;
  assign word      = paddr_i[ADDR_W-1:WORD_LSB];

  logic [31:0] strobe_mask;

  assign strobe_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};

  // ===========================================================================
  // Register images
  // ===========================================================================

  logic [31:0] img_ctrl;
  logic [31:0] img_p_nom_frac;
  logic [31:0] img_p_nom_int;
  logic [31:0] img_frame;
  logic [31:0] img_win;
  logic [31:0] img_win_grow;
  logic [31:0] img_guard;
  logic [31:0] img_holdover;
  logic [31:0] img_lock;
  logic [31:0] img_i_max;
  logic [31:0] img_phase_cfg;
  logic [31:0] img_deadtime;
  logic [31:0] img_min_pulse;
  logic [31:0] img_cal_ctrl;
  logic [31:0] img_hop_default;

  assign img_ctrl        = {30'd0, cfg_q.gate_en, cfg_q.en};
  assign img_p_nom_frac  = 32'(frac_stage_q);
  assign img_p_nom_int   = 32'(cfg_q.p_nom[PERIOD_W-1:PERIOD_FRAC_W]);
  assign img_frame       = 32'(cfg_q.frame_m);
  assign img_win         = 32'(cfg_q.win);
  assign img_win_grow    = 32'(cfg_q.win_grow);
  assign img_guard       = 32'(cfg_q.guard);
  assign img_holdover    = 32'(cfg_q.holdover_limit);
  assign img_lock        = {12'd0, cfg_q.lock_count, cfg_q.lock_thresh};
  assign img_i_max       = 32'(cfg_q.i_max);
  assign img_phase_cfg   = {16'd0, cfg_q.mode, 3'd0, cfg_q.phase_base};
  assign img_deadtime    = {cfg_q.dt_l, cfg_q.dt_h};
  assign img_min_pulse   = 32'(cfg_q.min_pulse);
  assign img_cal_ctrl    = {cfg_q.cal_timeout, 8'd0, cfg_q.cal_retry, cfg_q.cal_log2, 1'b0};
  assign img_hop_default = 32'(cfg_q.hop_default);

  // ===========================================================================
  // Configuration writes
  // ===========================================================================

  logic [31:0] wr_value;

  always_comb begin
    cfg_d           = cfg_q;
    cfg_d.cal_start = 1'b0;
    frac_stage_d    = frac_stage_q;
    event_en_d      = event_en_q;
    fault_clr_d     = '0;
    wr_value        = '0;

    if (wr_access) begin
      case (word)
        OFF_CTRL[ADDR_W-1:WORD_LSB]: begin
          wr_value      = byte_merge(img_ctrl, pwdata_i, pstrb_i);
          cfg_d.en      = wr_value[0];
          cfg_d.gate_en = wr_value[1];
        end
        OFF_P_NOM_FRAC[ADDR_W-1:WORD_LSB]: begin
          wr_value     = byte_merge(img_p_nom_frac, pwdata_i, pstrb_i);
          frac_stage_d = wr_value[PERIOD_FRAC_W-1:0];
        end
        OFF_P_NOM_INT[ADDR_W-1:WORD_LSB]: begin
          wr_value    = byte_merge(img_p_nom_int, pwdata_i, pstrb_i);
          cfg_d.p_nom = {wr_value[PERIOD_INT_W-1:0], frac_stage_q};
        end
        OFF_FRAME[ADDR_W-1:WORD_LSB]: begin
          wr_value      = byte_merge(img_frame, pwdata_i, pstrb_i);
          cfg_d.frame_m = wr_value[7:0];
        end
        OFF_WIN[ADDR_W-1:WORD_LSB]: begin
          wr_value  = byte_merge(img_win, pwdata_i, pstrb_i);
          cfg_d.win = wr_value[19:0];
        end
        OFF_WIN_GROW[ADDR_W-1:WORD_LSB]: begin
          wr_value       = byte_merge(img_win_grow, pwdata_i, pstrb_i);
          cfg_d.win_grow = wr_value[19:0];
        end
        OFF_GUARD[ADDR_W-1:WORD_LSB]: begin
          wr_value    = byte_merge(img_guard, pwdata_i, pstrb_i);
          cfg_d.guard = wr_value[15:0];
        end
        OFF_HOLDOVER[ADDR_W-1:WORD_LSB]: begin
          wr_value             = byte_merge(img_holdover, pwdata_i, pstrb_i);
          cfg_d.holdover_limit = wr_value[7:0];
        end
        OFF_LOCK[ADDR_W-1:WORD_LSB]: begin
          wr_value          = byte_merge(img_lock, pwdata_i, pstrb_i);
          cfg_d.lock_thresh = wr_value[15:0];
          cfg_d.lock_count  = wr_value[19:16];
        end
        OFF_KP_ACQ[ADDR_W-1:WORD_LSB]: begin
          wr_value           = byte_merge(gain_image(cfg_q.kp_acq), pwdata_i, pstrb_i);
          cfg_d.kp_acq.mant  = wr_value[GAIN_MANT_W-1:0];
          cfg_d.kp_acq.shift = wr_value[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
        end
        OFF_KI_ACQ[ADDR_W-1:WORD_LSB]: begin
          wr_value           = byte_merge(gain_image(cfg_q.ki_acq), pwdata_i, pstrb_i);
          cfg_d.ki_acq.mant  = wr_value[GAIN_MANT_W-1:0];
          cfg_d.ki_acq.shift = wr_value[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
        end
        OFF_KP_TRK[ADDR_W-1:WORD_LSB]: begin
          wr_value           = byte_merge(gain_image(cfg_q.kp_trk), pwdata_i, pstrb_i);
          cfg_d.kp_trk.mant  = wr_value[GAIN_MANT_W-1:0];
          cfg_d.kp_trk.shift = wr_value[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
        end
        OFF_KI_TRK[ADDR_W-1:WORD_LSB]: begin
          wr_value           = byte_merge(gain_image(cfg_q.ki_trk), pwdata_i, pstrb_i);
          cfg_d.ki_trk.mant  = wr_value[GAIN_MANT_W-1:0];
          cfg_d.ki_trk.shift = wr_value[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
        end
        OFF_I_MAX[ADDR_W-1:WORD_LSB]: begin
          wr_value    = byte_merge(img_i_max, pwdata_i, pstrb_i);
          cfg_d.i_max = wr_value[30:0];
        end
        OFF_RECIP[ADDR_W-1:WORD_LSB]: begin
          wr_value    = byte_merge(gain_image(cfg_q.recip), pwdata_i, pstrb_i);
          cfg_d.recip.mant = wr_value[GAIN_MANT_W-1:0];
          cfg_d.recip.shift = wr_value[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
        end
        OFF_PHASE_CFG[ADDR_W-1:WORD_LSB]: begin
          wr_value         = byte_merge(img_phase_cfg, pwdata_i, pstrb_i);
          cfg_d.phase_base = wr_value[4:0];
          cfg_d.mode       = wr_value[15:8];
        end
        OFF_DEADTIME[ADDR_W-1:WORD_LSB]: begin
          wr_value   = byte_merge(img_deadtime, pwdata_i, pstrb_i);
          cfg_d.dt_h = wr_value[15:0];
          cfg_d.dt_l = wr_value[31:16];
        end
        OFF_MIN_PULSE[ADDR_W-1:WORD_LSB]: begin
          wr_value        = byte_merge(img_min_pulse, pwdata_i, pstrb_i);
          cfg_d.min_pulse = wr_value[15:0];
        end
        OFF_CAL_CTRL[ADDR_W-1:WORD_LSB]: begin
          wr_value          = byte_merge(img_cal_ctrl, pwdata_i, pstrb_i);
          cfg_d.cal_start   = wr_value[0];
          cfg_d.cal_log2    = wr_value[3:1];
          cfg_d.cal_retry   = wr_value[7:4];
          cfg_d.cal_timeout = wr_value[31:16];
        end
        OFF_HOP_DEFAULT[ADDR_W-1:WORD_LSB]: begin
          wr_value          = byte_merge(img_hop_default, pwdata_i, pstrb_i);
          cfg_d.hop_default = wr_value[CORR_W-1:0];
        end
        OFF_FAULT[ADDR_W-1:WORD_LSB]: begin
          fault_clr_d = pwdata_i[NPH-1:0] & {NPH{pstrb_i[0]}};
        end
        OFF_EVENT_EN[ADDR_W-1:WORD_LSB]: begin
          wr_value   = byte_merge(32'(event_en_q), pwdata_i, pstrb_i);
          event_en_d = wr_value[EV_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Events, capture and interrupt
  // ===========================================================================

  logic    event_wr;
  events_t event_clear;
  events_t event_set;
  logic    cap_load;

  assign event_wr    = wr_access && (word == OFF_EVENT[ADDR_W-1:WORD_LSB]);
  assign event_clear = event_wr ? events_t'(pwdata_i & strobe_mask) : '0;

  // A W1C of EVENT.CAP arms the capture in the same cycle, so a frame that
  // meets the clearing write is still loaded and CAP stays set.
  assign cap_load    = cap_valid_i & (~event_q[EV_CAP] | event_clear[EV_CAP]);

  always_comb begin
    event_set         = events_i;
    event_set[EV_CAP] = events_i[EV_CAP] | cap_load;
  end

  assign event_d = (event_q & ~event_clear) | event_set;
  assign cap_d   = cap_load ? cap_i : cap_q;
  assign irq_d   = |(event_q & event_en_q);

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NCNT; i++) begin
      logic count_inc;
      logic count_clear;

      count_inc   = events_i[CNT_EVENT[i]];
      count_clear = wr_access && (word == CNT_OFFSET[i][ADDR_W-1:WORD_LSB]);
      count_d[i]  = count_q[i];

      if (count_clear) begin
        count_d[i] = count_t'(count_inc);
      end else if (count_inc && (count_q[i] != '1)) begin
        count_d[i] = count_q[i] + count_t'(1);
      end
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic clk_gated;

  assign gate_en = wr_access | (|events_i) | cap_valid_i | cfg_q.cal_start | (|fault_clr_q)
      | (irq_q ^ irq_d) | ~ready_q;

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= CFG_RESET;
      frac_stage_q <= '0;
      count_q      <= '0;
      event_q      <= '0;
      event_en_q   <= '0;
      cap_q        <= '0;
      fault_clr_q  <= '0;
      irq_q        <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      cfg_q        <= cfg_d;
      frac_stage_q <= frac_stage_d;
      count_q      <= count_d;
      event_q      <= event_d;
      event_en_q   <= event_en_d;
      cap_q        <= cap_d;
      fault_clr_q  <= fault_clr_d;
      irq_q        <= irq_d;
      ready_q      <= 1'b1;
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [31:0] rd_value;
  logic        mapped;

  always_comb begin
    rd_value = '0;
    mapped   = 1'b1;

    case (word)
      OFF_ID[ADDR_W-1:WORD_LSB]: rd_value = {ID_MAGIC, 8'(NPH), 8'(FINE_W)};
      OFF_CTRL[ADDR_W-1:WORD_LSB]: rd_value = img_ctrl;
      OFF_STATUS[ADDR_W-1:WORD_LSB]: begin
        rd_value = {
          status_i.pidx,
          status_i.seq,
          2'd0,
          status_i.n,
          status_i.cal_busy,
          status_i.cal_done,
          status_i.freq_settled,
          status_i.stepped,
          status_i.locked,
          status_i.state
        };
      end
      OFF_CMD_STATUS[ADDR_W-1:WORD_LSB]: begin
        rd_value = {
          8'd0, status_i.cmd_apply_seq, 2'd0, status_i.cmd_n_new, 7'd0, status_i.cmd_pending
        };
      end
      OFF_P_NOM_FRAC[ADDR_W-1:WORD_LSB]: rd_value = img_p_nom_frac;
      OFF_P_NOM_INT[ADDR_W-1:WORD_LSB]: rd_value = img_p_nom_int;
      OFF_FRAME[ADDR_W-1:WORD_LSB]: rd_value = img_frame;
      OFF_WIN[ADDR_W-1:WORD_LSB]: rd_value = img_win;
      OFF_WIN_GROW[ADDR_W-1:WORD_LSB]: rd_value = img_win_grow;
      OFF_GUARD[ADDR_W-1:WORD_LSB]: rd_value = img_guard;
      OFF_HOLDOVER[ADDR_W-1:WORD_LSB]: rd_value = img_holdover;
      OFF_LOCK[ADDR_W-1:WORD_LSB]: rd_value = img_lock;
      OFF_KP_ACQ[ADDR_W-1:WORD_LSB]: rd_value = gain_image(cfg_q.kp_acq);
      OFF_KI_ACQ[ADDR_W-1:WORD_LSB]: rd_value = gain_image(cfg_q.ki_acq);
      OFF_KP_TRK[ADDR_W-1:WORD_LSB]: rd_value = gain_image(cfg_q.kp_trk);
      OFF_KI_TRK[ADDR_W-1:WORD_LSB]: rd_value = gain_image(cfg_q.ki_trk);
      OFF_I_MAX[ADDR_W-1:WORD_LSB]: rd_value = img_i_max;
      OFF_RECIP[ADDR_W-1:WORD_LSB]: rd_value = gain_image(cfg_q.recip);
      OFF_PHASE_CFG[ADDR_W-1:WORD_LSB]: rd_value = img_phase_cfg;
      OFF_DEADTIME[ADDR_W-1:WORD_LSB]: rd_value = img_deadtime;
      OFF_MIN_PULSE[ADDR_W-1:WORD_LSB]: rd_value = img_min_pulse;
      OFF_CAL_CTRL[ADDR_W-1:WORD_LSB]: rd_value = img_cal_ctrl;
      OFF_HOP_DEFAULT[ADDR_W-1:WORD_LSB]: rd_value = img_hop_default;
      OFF_HOP_DELAY[ADDR_W-1:WORD_LSB]: rd_value = 32'(status_i.hop_delay);
      OFF_PHASE_ERR[ADDR_W-1:WORD_LSB]: rd_value = status_i.phase_err;
      OFF_PERIOD_INT[ADDR_W-1:WORD_LSB]: begin
        rd_value = 32'(status_i.period[PERIOD_W-1:PERIOD_FRAC_W]);
      end
      OFF_PERIOD_FRAC[ADDR_W-1:WORD_LSB]: begin
        rd_value = 32'(status_i.period[PERIOD_FRAC_W-1:0]);
      end
      OFF_INTEG[ADDR_W-1:WORD_LSB]: rd_value = status_i.integ;
      OFF_FREQ_EST[ADDR_W-1:WORD_LSB]: rd_value = {14'd0, status_i.freq_est};
      OFF_ARRIVAL[ADDR_W-1:WORD_LSB]: rd_value = status_i.arrival;
      OFF_PHASE_STATUS[ADDR_W-1:WORD_LSB]: begin
        rd_value = {8'd0, status_i.fault_in, status_i.running, status_i.active};
      end
      OFF_FAULT[ADDR_W-1:WORD_LSB]: begin
        rd_value = 32'(status_i.fault_latch[NPH-1:0]);
      end
      OFF_MISS_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[0]);
      OFF_CRC_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[1]);
      OFF_CODE_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[2]);
      OFF_WINREJ_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[3]);
      OFF_SEQJUMP_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[4]);
      OFF_TDCMISS_CNT[ADDR_W-1:WORD_LSB]: rd_value = 32'(count_q[5]);
      OFF_CAP_TS[ADDR_W-1:WORD_LSB]: rd_value = cap_q.ts;
      OFF_CAP_SEQ[ADDR_W-1:WORD_LSB]: rd_value = {23'd0, cap_q.corr_valid, cap_q.seq};
      OFF_CAP_ERR[ADDR_W-1:WORD_LSB]: rd_value = cap_q.e_full;
      OFF_EVENT[ADDR_W-1:WORD_LSB]: rd_value = 32'(event_q);
      OFF_EVENT_EN[ADDR_W-1:WORD_LSB]: rd_value = 32'(event_en_q);
      OFF_VERSION[ADDR_W-1:WORD_LSB]: rd_value = 32'(VERSION);
      default: mapped = 1'b0;
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign prdata_o    = rd_access ? rd_value : '0;
  assign pready_o    = ready_q;
  assign pslverr_o   = access & ~mapped;
  assign cfg_o       = cfg_q;
  assign fault_clr_o = fault_clr_q;
  assign irq_o       = irq_q;

  logic unused_inputs;

  assign unused_inputs = ^{pprot_i, paddr_i[WORD_LSB-1:0], status_i.fault_latch, wr_value};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(ApbEnableHasSelect, penable_i |-> psel_i, clk_i, rst_ni)
  `VP_ASSERT(ApbAccessFollowsSetup, (psel_i && !penable_i) |=> (psel_i && penable_i), clk_i, rst_ni)
  `VP_ASSERT(ApbStableInAccess, (psel_i && penable_i) |-> $stable({paddr_i, pwrite_i}), clk_i,
             rst_ni)
  `VP_ASSERT(ReadyStaysHigh, ready_q |=> ready_q, clk_i, rst_ni)
  `VP_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access, clk_i, rst_ni)
  `VP_ASSERT(CalStartPulse, cfg_q.cal_start |=> !cfg_q.cal_start, clk_i, rst_ni)
  `VP_ASSERT(CaptureOnlyWhenArmed, cap_load |-> (!event_q[EV_CAP] || event_clear[EV_CAP]), clk_i,
             rst_ni)
  `VP_ASSERT(CaptureSetsEvent, cap_load |=> event_q[EV_CAP], clk_i, rst_ni)
  `VP_ASSERT(EventSetWins, (event_set != '0) |=> ((event_q & $past(event_set)) == $past(event_set)),
             clk_i, rst_ni)
  `VP_ASSERT(IrqFollowsEvents, irq_q == $past(|(event_q & event_en_q)), clk_i, rst_ni)
  `VP_ASSERT(GateCoversWork,
             (cfg_d != cfg_q || count_d != count_q || event_d != event_q) |-> gate_en, clk_i,
             rst_ni)

  `VP_ASSERT_KNOWN(PrdataKnown, prdata_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PreadyKnown, pready_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PslverrKnown, pslverr_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CfgKnown, cfg_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(FaultClearKnown, fault_clr_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)

  `VP_COVER(CoverCaptureMeetsClear, cap_valid_i && event_q[EV_CAP] && event_clear[EV_CAP], clk_i,
            rst_ni)
  `VP_COVER(CoverCounterClearMeetsIncrement, wr_access && |events_i, clk_i, rst_ni)

endmodule
